// Handoff harness under random stimulus

module sol_handoff_sim
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter bit BUFFER = 1'b0,
    parameter int unsigned FILL_CLOCKS = 2,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned QUIET_AT = 16000
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pulse_pick, gate_pick, sync_pick, missing_pick, first_pick, valid_pick, abort_pick;
  logic desc_pick, done_pick, changed_pick, ready_pick, sent_pick, out_pick, ext_pick;
  logic ext_last_pick, verdict_pick, junk_pick, pass_pick, quiet_pick, track_pick;
  logic [1:0] outcome_pick;
  logic [1:0][TAG_W-1:0] watch_pick;
  sol_det_set_t det_pick;
  logic [POS_W-4:0] beat_pick;
  logic [SLOT_W-1:0] ext_slot_pick;
  logic [TAG_W-1:0] junk_tag;
  logic [ROUND_W-1:0] junk_round;

  sol_handoff_formal #(
      .BUFFER     (BUFFER),
      .FILL_CLOCKS(FILL_CLOCKS)
  ) u_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .pulse_pick   (pulse_pick),
      .gate_pick    (gate_pick),
      .sync_pick    (sync_pick),
      .outcome_pick (outcome_pick),
      .missing_pick (missing_pick),
      .first_pick   (first_pick),
      .valid_pick   (valid_pick),
      .abort_pick   (abort_pick),
      .desc_pick    (desc_pick),
      .det_pick     (det_pick),
      .done_pick    (done_pick),
      .changed_pick (changed_pick),
      .ready_pick   (ready_pick),
      .sent_pick    (sent_pick),
      .out_pick     (out_pick),
      .beat_pick    (beat_pick),
      .ext_pick     (ext_pick),
      .ext_last_pick(ext_last_pick),
      .ext_slot_pick(ext_slot_pick),
      .verdict_pick (verdict_pick),
      .junk_pick    (junk_pick),
      .pass_pick    (pass_pick),
      .junk_tag     (junk_tag),
      .junk_round   (junk_round),
      .quiet_pick   (quiet_pick),
      .track_pick   (track_pick),
      .watch_pick   (watch_pick)
  );

  always #1 clk = !clk;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw every choice of the harness after each rising edge
  task automatic draw(int unsigned cycle);
    pulse_pick = chance(6);
    gate_pick = chance(95);
    sync_pick = chance(50);
    outcome_pick = 2'($urandom);
    missing_pick = chance(10);
    first_pick = chance(50);
    valid_pick = chance(80);
    abort_pick = chance(2);
    desc_pick = chance(50);
    det_pick = sol_det_set_t'({$urandom, $urandom});
    done_pick = chance(40);
    changed_pick = chance(60);
    ready_pick = chance(90);
    sent_pick = chance(30);
    out_pick = chance(50);
    beat_pick = (POS_W - 3)'($urandom);
    ext_pick = chance(20);
    ext_last_pick = chance(30);
    ext_slot_pick = SLOT_W'($urandom);
    verdict_pick = chance(30);
    junk_pick = chance(5);
    pass_pick = chance(50);
    junk_tag = TAG_W'($urandom);
    junk_round = ROUND_W'($urandom);
    quiet_pick = (cycle >= QUIET_AT);
    track_pick = chance(3);
    watch_pick = {TAG_W'($urandom), TAG_W'($urandom)};
  endtask

  int unsigned data_sent, retry_sent, one_beat_sent, tracked_sent, watched_pairs, violations;

  // Count the traffic and every property miss
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.round0_take && !u_harness.send[0].one_beat) data_sent++;
      if (u_harness.take && !u_harness.send[0].one_beat && u_harness.send[0].user.round != '0)
        retry_sent++;
      if (u_harness.take && u_harness.send[0].one_beat) one_beat_sent++;
      if (u_harness.covers_tracked) tracked_sent++;
      if (u_harness.watch_older && u_harness.watch_covered[0]) watched_pairs++;
      if (!(u_harness.order_ok && u_harness.count_ok && u_harness.pushed_ok &&
            u_harness.round_ok && u_harness.tracked_once_ok && u_harness.one_queue_ok &&
            u_harness.fill_owner_ok && u_harness.pass_owner_ok && u_harness.send_owner_ok &&
            u_harness.taken_owner_ok && u_harness.owners_apart_ok && u_harness.buffer_ok &&
            u_harness.budget_ok && u_harness.slot_progress_ok && u_harness.tag_progress_ok &&
            u_harness.inv_ring_ok && u_harness.inv_sink_ok && u_harness.inv_queue_ok &&
            u_harness.inv_slot_ok && u_harness.inv_engine_ok && u_harness.inv_count_ok &&
            u_harness.write_read_ok && u_harness.inv_buffer_ok && u_harness.inv_tag_ok &&
            u_harness.one_count_ok && (&u_harness.watch_place_ok) &&
            (&u_harness.watch_window_ok) && u_harness.watch_older_ok &&
            (&u_harness.watch_once_ok) && u_harness.watch_order_ok && u_harness.tags_single_ok &&
            u_harness.ends_ok && u_harness.slots_ok && u_harness.entries_after_ok &&
            u_harness.entries_before_ok && u_harness.entry_order_ok && u_harness.gap_ok)) begin
        violations++;
      end
    end
  end

  initial begin
    automatic int unsigned passed = 0;
    automatic int unsigned failed = 0;

    draw(0);
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (int unsigned cycle = 1; cycle <= CYCLES; cycle++) begin
      @(posedge clk);
      #0.5 draw(cycle);
      if (cycle % 5000 == 0) begin
        $display("handoff sim: cycle %0d, %0d data, %0d retry, %0d one-beat, %0d watched, %0d misses",
                 cycle, data_sent, retry_sent, one_beat_sent, watched_pairs, violations);
      end
    end

    // Score the run
    if (violations == 0) passed++;
    else begin
      failed++;
      $error("handoff sim: %0d clocks with a property miss", violations);
    end
    if (data_sent > 0 && retry_sent > 0 && one_beat_sent > 0) passed++;
    else begin
      failed++;
      $error("handoff sim: traffic did not reach data, retry and one-beat messages");
    end
    if (tracked_sent > 0) passed++;
    else begin
      failed++;
      $error("handoff sim: no tracked sector left");
    end
    if (watched_pairs > 0) passed++;
    else begin
      failed++;
      $error("handoff sim: no older watched sector left before a younger one");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "handoff sim failed");
    $finish;
  end

endmodule
