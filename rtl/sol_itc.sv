// Sector scheduler

module sol_itc
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type sync_evt_t = sol_sync_evt_t,
    parameter type wr_req_t = sol_wr_req_t,
    parameter type eq_desc_t = sol_eq_desc_t,
    parameter type set_t = sol_set_t,
    parameter type send_t = sol_send_t,
    parameter type verdict_t = sol_verdict_t,
    parameter type stat_t = sol_stat_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          sector_start,
    input  sync_evt_t                                     sync_evt,
    input  wr_req_t         [CFG.TRACKS-1:0]              wr,
    input  eq_desc_t        [CFG.TRACKS-1:0]              eq_desc,
    // Only the detection, sync pattern and canceller settings of the bank are captured here
    /* verilator lint_off UNUSEDSIGNAL */
    input  set_t                                          set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sol_iti_taps_t   [CFG.TRACKS-1:0]              iti_taps,
    input  logic            [CFG.TRACKS-1:0]              iti_taps_valid,
    output sol_fill_t                                     fill,
    output sol_pass_cmd_t                                 pass_cmd,
    output sol_geom_t       [     SLOTS-1:0]              geom,
    output sol_slot_state_e [     SLOTS-1:0]              slot_state,
    output logic            [     SLOTS-1:0][  TAG_W-1:0] slot_tag,
    output logic            [     SLOTS-1:0][ROUND_W-1:0] slot_round,
    input  sol_pass_rsp_t   [CFG.TRACKS-1:0]              pass_rsp,
    output sol_pass_desc_t                                pass_desc,
    output send_t           [CFG.TRACKS-1:0]              send,
    input  logic            [CFG.TRACKS-1:0]              send_ready,
    input  logic            [CFG.TRACKS-1:0]              sent,
    input  verdict_t        [CFG.TRACKS-1:0]              verdict,
    output stat_t                                         stat,
    output logic                                          stat_valid,
    output sol_itc_evt_t                                  evt
);

  localparam int unsigned NTRK = CFG.TRACKS;
  localparam int unsigned NWIN = CFG.WINDOWS;
  localparam int unsigned DRAIN = 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  // ---------------------------------------------------------------------------
  // Acquisition queue

  logic writer_busy;
  logic wr_first, wr_last, wr_abort;
  logic acq_missing, acq_pop_bad, acq_sync_fail, acq_aborted;
  logic [1:0] acq_reader_flags;
  // The head status feeds the acquisition queue's own assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic acq_valid, acq_good;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAG_W-1:0] acq_tag;
  logic [NREADERS-1:0][SKEW_W-1:0] acq_skew;

  assign wr_first = wr[0].valid && wr[0].first;
  assign wr_last  = wr[0].valid && wr[0].last;
  assign wr_abort = wr[0].aborted;

  sol_itc_acq #(
      .sync_evt_t(sync_evt_t)
  ) u_acq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sector_start (sector_start),
      .sync_evt     (sync_evt),
      .wr_first     (wr_first),
      .writer_busy  (writer_busy),
      .head_valid   (acq_valid),
      .head_good    (acq_good),
      .head_tag     (acq_tag),
      .head_missing (acq_missing),
      .head_reader_flags(acq_reader_flags),
      .head_skew    (acq_skew),
      .pop_bad      (acq_pop_bad),
      .pop_sync_fail(acq_sync_fail),
      .pop_aborted  (acq_aborted)
  );

  // ---------------------------------------------------------------------------
  // Slot descriptors

  sol_slot_state_e [SLOTS-1:0] state;
  logic [SLOTS-1:0][TAG_W-1:0] s_tag;
  logic [SLOTS-1:0][ROUND_W-1:0] s_round;
  logic [SLOTS-1:0][PASS_W-1:0] s_passes, s_round_passes, s_budget;
  logic [SLOTS-1:0] s_cut, s_missing, s_last_seen, s_iti_valid;
  logic [SLOTS-1:0][1:0] s_reader_flags;
  logic [SLOTS-1:0][DRAIN_W-1:0] s_drain;
  logic [SLOTS-1:0][NTRK-1:0] s_desc_seen;
  logic [SLOTS-1:0][SEG_W-1:0] s_seg;
  logic [SLOTS-1:0][POS_W-1:0] s_bits;
  sol_det_set_t [SLOTS-1:0] s_det;
  logic [SLOTS-1:0][MEM-1:0] s_start;
  sol_target_t [SLOTS-1:0][NTRK-1:0] s_target;
  sol_iti_taps_t [SLOTS-1:0][NTRK-1:0] s_iti;
  sol_iti_ctrl_t [SLOTS-1:0][NTRK-1:0] s_iti_ctrl;
  logic [SLOTS-1:0][NREADERS-1:0][SKEW_W-1:0] s_skew;
  logic [SLOTS-1:0][ENERGY_W-1:0] s_err, s_sig;
  logic [SLOTS-1:0][POS_W-1:0] s_erasures;
  logic [SLOTS-1:0][SLOTS-1:0] older;

  // Writer tracking and segment size count
  logic fill_slot_mode;
  logic [SLOT_W-1:0] fill_slot;
  logic [SEG_W-1:0] seg_count, seg_acc, fill_nsb;

  // Slot classes and decisions
  logic [SLOTS-1:0] in_fill, needs_pass, cut_now, wait_release, wait_retry;
  logic [SLOTS-1:0] verdict_clear, all_seen, any_fail;
  logic any_free, can_alloc, alloc_from_wait, idle_cut, mismatch;
  logic [SLOT_W-1:0] need_slot, alloc_slot, idle_cut_slot;

  // ---------------------------------------------------------------------------
  // Equalizer descriptor sums

  logic desc_valid;
  logic [SLOT_W-1:0] desc_slot;
  logic sum_valid;
  logic [SLOT_W-1:0] sum_slot;
  logic [ENERGY_W-1:0] sum_err, sum_sig;
  logic [POS_W-1:0] sum_erasures;

  always_comb begin
    desc_valid = 1'b0;
    desc_slot  = fill_slot;
    for (int s = 0; s < SLOTS; s++) begin
      if (in_fill[s] && (s_last_seen[s] || (wr_last && fill_slot_mode &&
                                            fill_slot == SLOT_W'(s)))) begin
        desc_slot  = SLOT_W'(s);
        desc_valid = eq_desc[0].valid;
      end
    end
  end

  sol_itc_sums #(
      .CFG      (CFG),
      .eq_desc_t(eq_desc_t)
  ) u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (desc_valid),
      .in_slot   (desc_slot),
      .eq_desc   (eq_desc),
      .out_valid (sum_valid),
      .out_slot  (sum_slot),
      .err_energy(sum_err),
      .sig_energy(sum_sig),
      .erasures  (sum_erasures)
  );

  // ---------------------------------------------------------------------------
  // Slot choice and pass engine

  logic eng_busy, eng_start, eng_end, round_end;
  logic [SLOT_W-1:0] eng_slot;
  logic [NTRK-1:0] done_seen;
  logic [PASS_W-1:0] next_round_passes;
  sol_pass_desc_t next_desc;

  sol_itc_pick u_pick (
      .state          (state),
      .older          (older),
      .slot_cut       (s_cut),
      .slot_passes    (s_passes),
      .slot_det       (s_det),
      .all_seen       (all_seen),
      .any_fail       (any_fail),
      .eng_busy       (eng_busy),
      .eng_slot       (eng_slot),
      .in_fill        (in_fill),
      .needs_pass     (needs_pass),
      .need_slot      (need_slot),
      .any_free       (any_free),
      .can_alloc      (can_alloc),
      .alloc_from_wait(alloc_from_wait),
      .alloc_slot     (alloc_slot),
      .cut_now        (cut_now),
      .idle_cut       (idle_cut),
      .idle_cut_slot  (idle_cut_slot),
      .wait_release   (wait_release),
      .wait_retry     (wait_retry)
  );

  // Describe the slot that the next pass takes
  always_comb begin
    next_desc.active = 1'b1;
    next_desc.slot = need_slot;
    next_desc.tag = s_tag[need_slot];
    next_desc.round = s_round[need_slot];
    next_desc.pass_index = s_passes[need_slot];
    next_desc.first_pass = (s_passes[need_slot] == '0);
    next_desc.seg = s_seg[need_slot];
    next_desc.bits = s_bits[need_slot];
    next_desc.det = s_det[need_slot];
    next_desc.start_state = s_start[need_slot];
    next_desc.target = s_target[need_slot];
    next_desc.iti_taps = s_iti[need_slot];
    next_desc.iti_ctrl = s_iti_ctrl[need_slot];
    next_desc.iti_valid = s_iti_valid[need_slot];
  end

  sol_itc_engine #(
      .CFG(CFG)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .needs_pass       (needs_pass),
      .next_desc        (next_desc),
      .slot_cut         (s_cut),
      .slot_round_passes(s_round_passes),
      .slot_budget      (s_budget),
      .pass_rsp         (pass_rsp),
      .eng_busy         (eng_busy),
      .eng_slot         (eng_slot),
      .done_seen        (done_seen),
      .eng_start        (eng_start),
      .eng_end          (eng_end),
      .round_end        (round_end),
      .next_round_passes(next_round_passes),
      .pass_cmd         (pass_cmd),
      .pass_desc        (pass_desc)
  );

  // ---------------------------------------------------------------------------
  // Messages

  logic one_push, done_push;
  logic [TAG_W-1:0] one_tag;
  sol_one_flags_t one_flags;
  logic [SLOT_W-1:0] done_slot;
  logic retire, retire_one_beat;
  logic [ SLOT_W-1:0] retire_slot;
  logic [ROUND_W-1:0] retire_round;

  always_comb begin
    one_push  = 1'b0;
    one_tag   = acq_tag;
    one_flags = '0;
    if (acq_pop_bad) begin
      one_push = 1'b1;
      one_flags.sync_fail = acq_sync_fail;
      one_flags.aborted = acq_aborted;
    end else if (wr_first && !can_alloc) begin
      one_push = 1'b1;
      one_flags.overrun = 1'b1;
    end else if (wr_abort && fill_slot_mode) begin
      one_push = 1'b1;
      one_tag = s_tag[fill_slot];
      one_flags.aborted = 1'b1;
    end

    done_push = 1'b0;
    done_slot = eng_slot;
    if (eng_end && round_end) begin
      done_push = 1'b1;
    end else if (idle_cut) begin
      done_push = 1'b1;
      done_slot = idle_cut_slot;
    end
  end

  sol_itc_msg #(
      .CFG   (CFG),
      .send_t(send_t)
  ) u_msg (
      .clk            (clk),
      .rst_n          (rst_n),
      .one_push       (one_push),
      .one_tag        (one_tag),
      .one_flags      (one_flags),
      .done_push      (done_push),
      .done_slot      (done_slot),
      .slot_tag       (s_tag),
      .slot_round     (s_round),
      .slot_bits      (s_bits),
      .slot_missing   (s_missing),
      .slot_cut       (s_cut),
      .send           (send),
      .send_ready     (send_ready),
      .sent           (sent),
      .retire         (retire),
      .retire_one_beat(retire_one_beat),
      .retire_slot    (retire_slot),
      .retire_round   (retire_round)
  );

  // Verdicts count for a slot from the round it sends
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      verdict_clear[s] = (wr_first && can_alloc && alloc_slot == SLOT_W'(s)) ||
          (done_push && done_slot == SLOT_W'(s));
    end
  end

  sol_itc_verdict #(
      .CFG      (CFG),
      .verdict_t(verdict_t)
  ) u_verdict (
      .clk       (clk),
      .rst_n     (rst_n),
      .verdict   (verdict),
      .slot_state(state),
      .slot_tag  (s_tag),
      .slot_round(s_round),
      .clear     (verdict_clear),
      .retry_mode(set.det.retry_enable),
      .all_seen  (all_seen),
      .any_fail  (any_fail),
      .mismatch  (mismatch)
  );

  // ---------------------------------------------------------------------------
  // Control state

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {SLOTS{SLOT_FREE}};
      s_tag <= '0;
      s_round <= '0;
      s_passes <= '0;
      s_round_passes <= '0;
      s_budget <= '0;
      s_cut <= '0;
      s_missing <= '0;
      s_reader_flags <= '0;
      s_last_seen <= '0;
      s_iti_valid <= '0;
      s_drain <= '0;
      s_desc_seen <= '0;
      s_seg <= '0;
      s_bits <= '0;
      s_det <= '0;
      s_iti_ctrl <= '0;
      older <= '0;
      writer_busy <= 1'b0;
      fill_slot_mode <= 1'b0;
      fill_slot <= '0;
      seg_count <= '0;
      seg_acc <= '0;
      fill_nsb <= '0;
      stat_valid <= 1'b0;
      evt <= '0;
    end else begin
      stat_valid <= 1'b0;
      evt <= '0;

      // Allocate a slot at the first data bit, or overrun
      if (wr_first) begin
        writer_busy <= 1'b1;
        seg_count <= SEG_W'(1);
        seg_acc <= SEG_W'(NWIN);
        fill_nsb <= SEG_W'(set.det.sector_bits >> 5);
        if (can_alloc) begin
          fill_slot_mode <= 1'b1;
          fill_slot <= alloc_slot;
          state[alloc_slot] <= SLOT_FILL;
          s_tag[alloc_slot] <= acq_tag;
          s_round[alloc_slot] <= '0;
          s_passes[alloc_slot] <= '0;
          s_round_passes[alloc_slot] <= '0;
          s_cut[alloc_slot] <= 1'b0;
          s_missing[alloc_slot] <= acq_missing;
          s_reader_flags[alloc_slot] <= acq_reader_flags;
          s_last_seen[alloc_slot] <= 1'b0;
          s_iti_valid[alloc_slot] <= 1'b0;
          s_desc_seen[alloc_slot] <= '0;
          for (int j = 0; j < SLOTS; j++) begin
            older[j][alloc_slot] <= (j != 32'(alloc_slot));
            older[alloc_slot][j] <= 1'b0;
          end
        end else begin
          fill_slot_mode <= 1'b0;
          evt.overrun <= 1'b1;
        end
      end else if (writer_busy && seg_acc < fill_nsb) begin
        seg_count <= seg_count + 1'b1;
        seg_acc   <= seg_acc + SEG_W'(NWIN);
      end

      // Close the sector at the writer
      if (writer_busy && (wr_last || wr_abort)) begin
        writer_busy <= 1'b0;
        fill_slot_mode <= 1'b0;
        if (fill_slot_mode && wr_abort) begin
          state[fill_slot] <= SLOT_FREE;
          evt.aborted <= 1'b1;
        end else if (fill_slot_mode) begin
          s_last_seen[fill_slot] <= 1'b1;
          s_drain[fill_slot] <= DRAIN_W'(DRAIN);
          s_seg[fill_slot] <= seg_count;
          s_bits[fill_slot] <= set.det.sector_bits;
          s_det[fill_slot] <= set.det;
          s_budget[fill_slot] <= otf_budget(set.det.otf_passes);
          for (int t = 0; t < NTRK; t++) begin
            s_iti_ctrl[fill_slot][t].load <= set.iti[t].load;
            s_iti_ctrl[fill_slot][t].shift <= set.iti[t].shift;
            s_iti_ctrl[fill_slot][t].freeze <= set.iti[t].freeze;
          end
        end
      end

      if (acq_pop_bad) begin
        evt.sync_fail <= acq_sync_fail;
        evt.aborted   <= acq_aborted;
      end

      // Mark READY after the descriptors and the last word
      if (desc_valid) begin
        s_desc_seen[desc_slot] <= '1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (s_drain[s] != '0) begin
          s_drain[s] <= s_drain[s] - 1'b1;
        end
        if (in_fill[s] && s_last_seen[s] && s_drain[s] == '0 && (&s_desc_seen[s])) begin
          state[s] <= SLOT_READY;
        end
      end

      // Apply pressure cuts
      for (int s = 0; s < SLOTS; s++) begin
        if (cut_now[s]) begin
          s_cut[s] <= 1'b1;
          evt.cut  <= 1'b1;
        end
      end

      // Leave WAIT by release or by a new round
      for (int s = 0; s < SLOTS; s++) begin
        if (wait_release[s] && !(wr_first && alloc_from_wait && alloc_slot == SLOT_W'(s))) begin
          state[s] <= SLOT_FREE;
        end
        if (wait_retry[s]) begin
          state[s] <= SLOT_READY;
          s_round[s] <= s_round[s] + 1'b1;
          s_round_passes[s] <= '0;
          s_budget[s] <= retry_budget(s_det[s].retry_round, s_det[s].retry_passes, s_passes[s]);
        end
      end

      // Start a pass
      if (eng_start) begin
        state[need_slot] <= SLOT_ITER;
      end

      // Count the pass at its end
      if (eng_busy && iti_taps_valid != '0) begin
        s_iti_valid[eng_slot] <= 1'b1;
      end
      if (eng_end) begin
        s_passes[eng_slot] <= s_passes[eng_slot] + 1'b1;
        s_round_passes[eng_slot] <= next_round_passes;
        if (round_end) begin
          state[eng_slot] <= SLOT_SEND;
        end
      end

      // Send an idle cut slot whenever its message is queued, even in a pass's last clock
      if (idle_cut && !(eng_end && round_end)) begin
        state[idle_cut_slot] <= SLOT_SEND;
      end

      // Retire a message; one-beat records go out when the sector becomes one-beat
      if (one_push) begin
        stat_valid <= 1'b1;
      end else if (retire && !retire_one_beat) begin
        state[retire_slot] <= (s_det[retire_slot].retry_enable && !s_cut[retire_slot]) ?
            SLOT_WAIT : SLOT_FREE;
        stat_valid <= (retire_round == '0);
      end

      evt.verdicts <= 2'(count_verdicts());
      evt.mismatch <= mismatch;
    end
  end

  function automatic int unsigned count_verdicts();
    int unsigned count = 0;
    for (int t = 0; t < NTRK; t++) begin
      count += int'(verdict[t].valid);
    end
    return count;
  endfunction

  // Datapath parts of the descriptor
  always_ff @(posedge clk) begin
    if (wr_first && can_alloc) begin
      s_skew[alloc_slot] <= acq_skew;
      s_err[alloc_slot] <= '0;
      s_sig[alloc_slot] <= '0;
      s_erasures[alloc_slot] <= '0;
    end
    // Hold the bank's taps in the tap field until the first pass writes its own
    if (writer_busy && wr_last && fill_slot_mode) begin
      s_start[fill_slot] <= set.sync.pattern[MEM-1:0];
      for (int t = 0; t < NTRK; t++) begin
        s_iti[fill_slot][t] <= set.iti[t].taps;
      end
    end
    if (desc_valid) begin
      for (int t = 0; t < NTRK; t++) begin
        s_target[desc_slot][t] <= eq_desc[t].target;
      end
    end
    if (sum_valid) begin
      s_err[sum_slot] <= sum_err;
      s_sig[sum_slot] <= sum_sig;
      s_erasures[sum_slot] <= sum_erasures;
    end
    if (eng_busy) begin
      for (int t = 0; t < NTRK; t++) begin
        if (iti_taps_valid[t]) begin
          s_iti[eng_slot][t] <= iti_taps[t];
        end
      end
    end

    // Statistics record
    if (one_push) begin
      stat <= '0;
      stat.tag <= one_tag;
      stat.flags <= {5'd0, one_flags.overrun, one_flags.sync_fail, one_flags.aborted} << 1;
    end else if (retire && !retire_one_beat) begin
      stat.tag <= s_tag[retire_slot];
      stat.flags <= {1'b0, s_reader_flags[retire_slot], s_missing[retire_slot], 3'd0,
                     s_cut[retire_slot]};
      stat.passes <= s_passes[retire_slot];
      stat.erasures <= s_erasures[retire_slot];
      stat.skew <= s_skew[retire_slot];
      stat.err_energy <= s_err[retire_slot];
      stat.sig_energy <= s_sig[retire_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs

  always_comb begin
    fill.valid = fill_slot_mode;
    fill.slot  = fill_slot;
    fill.seg   = seg_count;
    for (int s = 0; s < SLOTS; s++) begin
      geom[s].seg  = s_seg[s];
      geom[s].bits = s_bits[s];
    end
    slot_state = state;
    slot_tag   = s_tag;
    slot_round = s_round;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic [PASS_W-1:0] start_used, start_limit;

  // Recompute the round budget from the settings at each pass start
  always_comb begin
    start_used = s_passes[need_slot] - s_round_passes[need_slot];
    start_limit = (s_round[need_slot] == '0) ? otf_budget(s_det[need_slot].otf_passes) :
        retry_budget(s_det[need_slot].retry_round, s_det[need_slot].retry_passes, start_used);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_fill))
  else $error("sol_itc: more than one slot in FILL");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start |-> s_round_passes[need_slot] < start_limit &&
      32'(s_passes[need_slot]) < PASS_LIMIT)
  else $error("sol_itc: pass past the round budget on slot %0d", need_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start && s_round[need_slot] != '0 |->
      s_passes[need_slot] < retry_total(
      s_det[need_slot].retry_passes
  ))
  else $error("sol_itc: retry pass past the retry budget on slot %0d", need_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start |-> state[need_slot] inside {SLOT_READY, SLOT_ITER})
  else $error("sol_itc: pass on a slot that does not need one");

  assert property (@(posedge clk) disable iff (!rst_n)
      retire && !retire_one_beat |-> state[retire_slot] == SLOT_SEND)
  else $error("sol_itc: release of a slot outside SEND");

  assert property (@(posedge clk) disable iff (!rst_n) (|wait_retry) |-> any_free)
  else $error("sol_itc: retry round started with no free slot");

  // Check that the writer, the pass and every data message in the ring use a slot in its own state
  localparam int unsigned RING_DEPTH = MSG_RING_DEPTH;
  localparam int unsigned RING_W = MSG_RING_W;

  logic ring_owner_ok;

  always_comb begin
    logic [RING_W:0] held;
    logic [RING_W-1:0] index;
    held = u_msg.ring_wr - u_msg.ring_rd;
    ring_owner_ok = 1'b1;
    for (int i = 0; i < RING_DEPTH; i++) begin
      index = RING_W'(u_msg.ring_rd + (RING_W + 1)'(i));
      if ((RING_W + 1)'(i) < held && !u_msg.ring[index].one_beat &&
          state[u_msg.ring[index].slot] != SLOT_SEND) begin
        ring_owner_ok = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fill.valid |-> state[fill.slot] == SLOT_FILL)
  else $error("sol_itc: writer on slot %0d outside FILL", fill.slot);

  assert property (@(posedge clk) disable iff (!rst_n) eng_busy |-> state[eng_slot] == SLOT_ITER)
  else $error("sol_itc: pass on slot %0d outside ITER", eng_slot);

  assert property (@(posedge clk) disable iff (!rst_n) ring_owner_ok)
  else $error("sol_itc: message in the ring for a slot outside SEND");

  // Follow the tag that each track must take next, and the round it last took per slot
  logic [NTRK-1:0][TAG_W-1:0] expect_tag;
  logic [NTRK-1:0][SLOTS-1:0][TAG_W-1:0] taken_tag;
  logic [NTRK-1:0][SLOTS-1:0][ROUND_W-1:0] taken_round;
  logic [NTRK-1:0] take, take_round0;
  logic [NTRK-1:0][TAG_W-1:0] take_count;

  always_comb begin
    for (int t = 0; t < NTRK; t++) begin
      take[t] = send[t].valid && send_ready[t];
      take_round0[t] = take[t] && (send[t].one_beat || send[t].user.round == '0);
      take_count[t] = send[t].one_beat ? TAG_W'(send[t].user.count) : TAG_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_tag <= '0;
      taken_tag <= '0;
      taken_round <= '0;
    end else begin
      for (int t = 0; t < NTRK; t++) begin
        if (take_round0[t]) begin
          expect_tag[t] <= expect_tag[t] + take_count[t];
        end
        if (take[t] && !send[t].one_beat) begin
          taken_tag[t][send[t].slot] <= send[t].user.tag;
          taken_round[t][send[t].slot] <= send[t].user.round;
        end
      end
    end
  end

  for (genvar t = 0; t < CFG.TRACKS; t++) begin : g_track_check
    assert property (@(posedge clk) disable iff (!rst_n)
        send[t].valid && !send[t].one_beat |-> state[send[t].slot] == SLOT_SEND)
    else $error("sol_itc: track %0d offered slot %0d outside SEND", t, send[t].slot);

    // Check that round 0 leaves in tag order, so that no tag is skipped or sent twice
    assert property (@(posedge clk) disable iff (!rst_n)
        take_round0[t] |-> send[t].user.tag == expect_tag[t] && take_count[t] != '0 &&
        TAG_W'(u_acq.tag_count - expect_tag[t]) >= take_count[t])
    else $error("sol_itc: track %0d took tag %0d count %0d, expected tag %0d", t,
                $sampled(send[t].user.tag), $sampled(take_count[t]), $sampled(expect_tag[t]));

    assert property (@(posedge clk) disable iff (!rst_n)
        take[t] && !send[t].one_beat && send[t].user.round != '0 |->
        send[t].user.round == taken_round[t][send[t].slot] + 1'b1 &&
        send[t].user.tag == taken_tag[t][send[t].slot])
    else $error("sol_itc: track %0d took round %0d of tag %0d out of turn", t,
                $sampled(send[t].user.round), $sampled(send[t].user.tag));

    assert property (@(posedge clk) disable iff (!rst_n)
        wr[t].valid == wr[0].valid && wr[t].first == wr[0].first && wr[t].last == wr[0].last &&
        wr[t].aborted == wr[0].aborted)
    else $error("sol_itc: writer of track %0d out of step", t);

    assert property (@(posedge clk) disable iff (!rst_n) eq_desc[t].valid == eq_desc[0].valid)
    else $error("sol_itc: equalizer descriptor of track %0d out of step", t);

    assert property (@(posedge clk) disable iff (!rst_n)
        pass_rsp[t].done |-> eng_busy && !done_seen[t])
    else $error("sol_itc: unexpected pass done from track %0d", t);
  end
`endif

endmodule
