// Scheduler and sector buffer handoff proofs

module sol_handoff_formal
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter bit BUFFER = 1'b0,
    parameter int unsigned SECTOR_BITS = 64,
    parameter int unsigned FILL_CLOCKS = 2,
    parameter int unsigned PASS_MAX = 6,
    parameter logic [PASS_W-1:0] SETTING_MASK = '1,
    parameter int unsigned SEND_MAX = 4,
    parameter int unsigned VERDICT_MAX = 4,
    parameter int unsigned DESC_MAX = 3,
    parameter int unsigned WRITER_GAP = 4,
    parameter int unsigned SLOT_BOUND = 120,
    parameter int unsigned TAG_BOUND = 200,
    parameter int unsigned QUIET_BY = 0,
    parameter bit QUIET_EXACT = 1'b0,
    parameter logic [20:0] ORDER_CHECK = 21'h1f8000,
    parameter logic [19:0] WATCH_CHECK = 20'hfffff,
    parameter logic [19:0] WATCH_HELD = 20'hfffff
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pulse_pick,
    input logic                       gate_pick,
    input logic                       sync_pick,
    input logic         [        1:0] outcome_pick,
    input logic                       missing_pick,
    input logic                       first_pick,
    input logic                       valid_pick,
    input logic                       abort_pick,
    input logic                       desc_pick,
    input sol_det_set_t               det_pick,
    input logic                       done_pick,
    input logic                       changed_pick,
    input logic                       ready_pick,
    input logic                       sent_pick,
    input logic                       out_pick,
    input logic         [  POS_W-4:0] beat_pick,
    input logic                       ext_pick,
    input logic                       ext_last_pick,
    input logic         [ SLOT_W-1:0] ext_slot_pick,
    input logic                       verdict_pick,
    input logic                       junk_pick,
    input logic                       pass_pick,
    input logic         [  TAG_W-1:0] junk_tag,
    input logic         [ROUND_W-1:0] junk_round,
    input logic                       quiet_pick,
    input logic                       track_pick,
    input logic         [1:0][TAG_W-1:0] watch_pick
);

  localparam int unsigned NTRK = CFG.TRACKS;
  localparam int unsigned NWIN = CFG.WINDOWS;
  localparam int unsigned BEATS = SECTOR_BITS / BEAT_LLRS;
  localparam int unsigned ACQ_DEPTH = 4;
  localparam int unsigned ACQ_PTR_W = $clog2(ACQ_DEPTH) + 1;
  localparam int unsigned TAKEN_DEPTH = 4;
  localparam int unsigned TAKEN_PTR_W = $clog2(TAKEN_DEPTH) + 1;
  localparam int unsigned MAX_PASSES = 8;
  localparam int unsigned FILL_W = $clog2(FILL_CLOCKS + 1);
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned AGE_W = 9;
  localparam int unsigned ONE_DEPTH = 7;
  localparam int unsigned TAG_HALF = 1 << (TAG_W - 1);
  localparam logic [1:0] OUTCOME_FAIL = 2'd2;
  localparam logic [1:0] OUTCOME_ABORT = 2'd3;

  // ---------------------------------------------------------------------------
  // Reset and quiet phase

  logic started = 1'b0;
  logic quiet;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end
`endif

  logic [AGE_W-1:0] clock_count;

  // Stop new sectors for good once the solver picks the quiet phase, at the latest at QUIET_BY
  // With QUIET_EXACT the quiet phase starts at QUIET_BY and never earlier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 1'b0;
      clock_count <= '0;
    end else begin
      if (clock_count != '1) clock_count <= clock_count + 1'b1;
      if ((quiet_pick && !QUIET_EXACT) || (QUIET_BY != 0 && 32'(clock_count) >= QUIET_BY)) begin
        quiet <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Units and their connections

  logic sector_pulse, read_gate;
  sol_sync_evt_t sync_evt;
  sol_wr_req_t [NTRK-1:0] wr;
  sol_eq_desc_t [NTRK-1:0] eq_desc;
  sol_set_t set;
  sol_iti_taps_t [NTRK-1:0] iti_taps;
  logic [NTRK-1:0] iti_taps_valid;
  sol_fill_t fill;
  sol_pass_cmd_t pass_cmd;
  sol_geom_t [SLOTS-1:0] geom;
  sol_slot_state_e [SLOTS-1:0] slot_state;
  logic [SLOTS-1:0][TAG_W-1:0] slot_tag;
  logic [SLOTS-1:0][ROUND_W-1:0] slot_round;
  sol_pass_rsp_t [NTRK-1:0] pass_rsp;
  sol_pass_desc_t pass_desc;
  sol_send_t [NTRK-1:0] send;
  logic [NTRK-1:0] send_ready, sent;
  sol_verdict_t [NTRK-1:0] verdict;
  sol_stat_t stat;
  logic stat_valid;
  sol_itc_evt_t evt;

  assign iti_taps = '0;
  assign iti_taps_valid = '0;

  sol_itc #(
      .CFG(CFG)
  ) u_itc (
      .clk           (clk),
      .rst_n         (rst_n),
      .sector_start  (sector_pulse && read_gate),
      .sync_evt      (sync_evt),
      .wr            (wr),
      .eq_desc       (eq_desc),
      .set           (set),
      .iti_taps      (iti_taps),
      .iti_taps_valid(iti_taps_valid),
      .fill          (fill),
      .pass_cmd      (pass_cmd),
      .geom          (geom),
      .slot_state    (slot_state),
      .slot_tag      (slot_tag),
      .slot_round    (slot_round),
      .pass_rsp      (pass_rsp),
      .pass_desc     (pass_desc),
      .send          (send),
      .send_ready    (send_ready),
      .sent          (sent),
      .verdict       (verdict),
      .stat          (stat),
      .stat_valid    (stat_valid),
      .evt           (evt)
  );

  // ---------------------------------------------------------------------------
  // Acquisition queue mirror

  logic [ACQ_PTR_W-1:0] acq_head, acq_resolved, acq_tail;
  logic [ACQ_DEPTH-1:0] acq_good;
  // Distance between two tags, in tag width so that it wraps
  function automatic logic [TAG_W-1:0] tag_gap(logic [TAG_W-1:0] later, logic [TAG_W-1:0] earlier);
    return later - earlier;
  endfunction

  // Index of the entry offset places past a pointer into a queue of four
  function automatic logic [1:0] at4(logic [2:0] pointer, int unsigned offset);
    return 2'(pointer + 3'(offset));
  endfunction

  logic acq_push, acq_room, tag_room, acq_head_good, acq_resolve, bad_pop, fill_abort_q;
  logic [TAG_W-1:0] tag_count, next_tag;

  // A failed sector leaves the scheduler queue one clock before its event pulse, so the mirror lags
  assign bad_pop = evt.sync_fail || (evt.aborted && !fill_abort_q);
  assign acq_room = (acq_tail - acq_head) < ACQ_PTR_W'(ACQ_DEPTH);
  assign tag_room = 32'(tag_gap(tag_count, next_tag)) < TAG_HALF - 1;
  assign acq_head_good = (acq_head != acq_resolved) && acq_good[acq_head[ACQ_PTR_W-2:0]];
  assign acq_resolve = (acq_resolved != acq_tail) && (sync_pick || quiet);

  always_comb begin
    read_gate = gate_pick;
    sector_pulse = pulse_pick && (!gate_pick || (acq_room && tag_room && !quiet));
    acq_push = sector_pulse && read_gate;
    sync_evt = '0;
    sync_evt.valid = acq_resolve;
    sync_evt.sync_fail = !quiet && (outcome_pick == OUTCOME_FAIL);
    sync_evt.aborted = !quiet && (outcome_pick == OUTCOME_ABORT);
    sync_evt.missing = {NREADERS{missing_pick}};
  end

  // ---------------------------------------------------------------------------
  // Writer stream

  logic wr_busy, wr_first, wr_valid, wr_last, wr_abort, desc_wait;
  logic [FILL_W-1:0] wr_count;
  logic [WAIT_W-1:0] desc_count, gap_count;
  sol_det_set_t det_q, det_now;

  always_comb begin
    wr_first = started && rst_n && !wr_busy && !desc_wait && 32'(gap_count) >= WRITER_GAP &&
        acq_head_good && (first_pick || quiet);
    wr_abort = wr_busy && abort_pick && !quiet;
    wr_valid = wr_first || (wr_busy && !wr_abort && (valid_pick || quiet));
    wr_last = wr_busy && wr_valid && (32'(wr_count) == FILL_CLOCKS - 1);

    // Keep only the pass settings, narrowed by SETTING_MASK to shorten the traces
    det_now = '0;
    det_now.otf_passes = (wr_first ? det_pick.otf_passes : det_q.otf_passes) & SETTING_MASK;
    det_now.retry_passes = (wr_first ? det_pick.retry_passes : det_q.retry_passes) & SETTING_MASK;
    det_now.retry_round = (wr_first ? det_pick.retry_round : det_q.retry_round) & SETTING_MASK;
    det_now.retry_enable = wr_first ? det_pick.retry_enable : det_q.retry_enable;
    det_now.sector_bits = POS_W'(SECTOR_BITS);

    for (int t = 0; t < NTRK; t++) begin
      wr[t] = '0;
      wr[t].valid = wr_valid;
      wr[t].first = wr_first;
      wr[t].last = wr_last;
      wr[t].aborted = wr_abort;
      eq_desc[t] = '0;
      eq_desc[t].valid = (wr_last && desc_pick) ||
          (desc_wait && (desc_pick || quiet || 32'(desc_count) == DESC_MAX));
    end
    set = '0;
    set.det = det_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count <= '0;
      acq_head <= '0;
      acq_resolved <= '0;
      acq_tail <= '0;
      acq_good <= '0;
      fill_abort_q <= 1'b0;
      wr_busy <= 1'b0;
      wr_count <= '0;
      desc_wait <= 1'b0;
      desc_count <= '0;
      gap_count <= WAIT_W'(WRITER_GAP);
      det_q <= '0;
    end else begin
      fill_abort_q <= wr_abort && fill.valid;

      // Track the sectors in acquisition
      if (acq_push) begin
        tag_count <= tag_count + 1'b1;
        acq_tail  <= acq_tail + 1'b1;
      end
      if (acq_resolve) begin
        acq_resolved <= acq_resolved + 1'b1;
        acq_good[acq_resolved[ACQ_PTR_W-2:0]] <= !sync_evt.sync_fail && !sync_evt.aborted;
      end
      if (wr_first || bad_pop) begin
        acq_head <= acq_head + 1'b1;
      end

      // Stream exactly FILL_CLOCKS valid clocks per sector
      if (wr_first) begin
        wr_busy  <= 1'b1;
        wr_count <= FILL_W'(1);
        det_q    <= det_now;
      end else if (wr_abort || wr_last) begin
        wr_busy <= 1'b0;
      end else if (wr_valid) begin
        wr_count <= wr_count + 1'b1;
      end

      // Hold the next first bit WRITER_GAP clocks behind the last one
      if (wr_last || wr_abort) begin
        gap_count <= '0;
      end else if (32'(gap_count) < WRITER_GAP) begin
        gap_count <= gap_count + 1'b1;
      end

      // Deliver the equalizer descriptor within DESC_MAX clocks of the last bit
      if (wr_last && !eq_desc[0].valid) begin
        desc_wait  <= 1'b1;
        desc_count <= '0;
      end else if (desc_wait) begin
        desc_count <= desc_count + 1'b1;
        if (eq_desc[0].valid) desc_wait <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sink of the send commands

  typedef struct packed {
    logic               one_beat;
    logic [SLOT_W-1:0]  slot;
    logic [TAG_W-1:0]   tag;
    logic [ROUND_W-1:0] round;
  } taken_t;

  taken_t [TAKEN_DEPTH-1:0] taken;
  logic [TAKEN_PTR_W-1:0] taken_rd, taken_wr;
  logic [WAIT_W-1:0] sent_wait;
  logic take, taken_any;
  taken_t taken_head, take_entry;
  logic vq_full;

  always_comb begin
    taken_any = (taken_rd != taken_wr);
    taken_head = taken[taken_rd[TAKEN_PTR_W-2:0]];
    send_ready = '0;
    send_ready[0] = ready_pick || quiet;
    take = send[0].valid && send_ready[0];
    take_entry.one_beat = send[0].one_beat;
    take_entry.slot = send[0].slot;
    take_entry.tag = send[0].user.tag;
    take_entry.round = send[0].user.round;
    sent = '0;
    sent[0] = taken_any && (taken_head.one_beat || !vq_full) &&
        (sent_pick || (quiet && 32'(sent_wait) >= SEND_MAX));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_rd  <= '0;
      taken_wr  <= '0;
      sent_wait <= '0;
    end else begin
      if (take) begin
        taken_wr <= taken_wr + 1'b1;
      end
      if (sent[0]) begin
        taken_rd  <= taken_rd + 1'b1;
        sent_wait <= '0;
      end else if (taken_any && sent_wait != '1) begin
        sent_wait <= sent_wait + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      taken[taken_wr[TAKEN_PTR_W-2:0]] <= take_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder verdicts, one per sent data message and junk in between

  logic [TAKEN_DEPTH-1:0][TAG_W+ROUND_W-1:0] vq;
  logic [TAKEN_PTR_W-1:0] vq_rd, vq_wr;
  logic [WAIT_W-1:0] verdict_wait;
  logic vq_any, vq_push, vq_pop;

  always_comb begin
    vq_any = (vq_rd != vq_wr);
    vq_full = (vq_wr - vq_rd) == TAKEN_PTR_W'(TAKEN_DEPTH);
    vq_push = sent[0] && !taken_head.one_beat;
    vq_pop = vq_any && (verdict_pick || (quiet && 32'(verdict_wait) >= VERDICT_MAX));
    verdict = '0;
    verdict[0].valid = vq_pop || (junk_pick && !quiet);
    {verdict[0].tag, verdict[0].round} = vq_pop ? vq[vq_rd[TAKEN_PTR_W-2:0]] :
        {junk_tag, junk_round};
    verdict[0].pass = pass_pick;
    verdict[0].full = !pass_pick;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vq_rd <= '0;
      vq_wr <= '0;
      verdict_wait <= '0;
    end else begin
      if (vq_push) vq_wr <= vq_wr + 1'b1;
      if (vq_pop) begin
        vq_rd <= vq_rd + 1'b1;
        verdict_wait <= '0;
      end else if (vq_any && verdict_wait != '1) begin
        verdict_wait <= verdict_wait + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vq_push) vq[vq_wr[TAKEN_PTR_W-2:0]] <= {taken_head.tag, taken_head.round};
  end

  // ---------------------------------------------------------------------------
  // Pass engine responses

  logic pass_busy;
  logic [SLOT_W-1:0] pass_slot;

  if (BUFFER) begin : g_buffer

    sol_lane_rd_t [NWIN-1:0] rd, rd_late;
    sol_wb_t [NWIN-1:0] wb;
    sol_out_req_t out_req;
    sol_out_rsp_t out_rsp;
    sol_ext_wr_t ext_wr;
    logic [SLOTS-1:0] dec_valid;
    sol_pass_rsp_t buffer_rsp;

    sol_sbuf #(
        .CFG(CFG)
    ) u_sbuf (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr        (wr[0]),
        .fill      (fill),
        .pass_cmd  (pass_cmd),
        .geom      (geom),
        .slot_state(slot_state),
        .rd        (rd),
        .rd_late   (rd_late),
        .wb        (wb),
        .pass_rsp  (buffer_rsp),
        .out_req   (out_req),
        .out_rsp   (out_rsp),
        .ext_wr    (ext_wr),
        .dec_valid (dec_valid)
    );

    // Return one write-back per segment entry, one clock after its late copy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wb <= '0;
      end else begin
        for (int w = 0; w < NWIN; w++) begin
          wb[w] <= '0;
          wb[w].valid <= rd_late[w].valid && !rd_late[w].head && !rd_late[w].tail &&
              !rd_late[w].void_pos;
          wb[w].changed <= changed_pick;
        end
      end
    end

    always_comb begin
      pass_rsp = '0;
      pass_rsp[0] = buffer_rsp;
      pass_busy = u_sbuf.pass_busy;
      pass_slot = u_sbuf.pass_slot;

      // Read the oldest taken data message, and write verdict beats to any slot
      out_req = '0;
      out_req.valid = out_pick && taken_any && !taken_head.one_beat;
      out_req.slot = taken_head.slot;
      out_req.beat = (32'(beat_pick) < BEATS) ? beat_pick : '0;
      ext_wr = '0;
      ext_wr.valid = ext_pick;
      ext_wr.last = ext_last_pick;
      ext_wr.slot = (32'(ext_slot_pick) < SLOTS) ? ext_slot_pick : '0;
    end

  end else begin : g_abstract

    logic [WAIT_W-1:0] pass_count;

    // Answer every pass start within PASS_MAX clocks
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_busy  <= 1'b0;
        pass_slot  <= '0;
        pass_count <= '0;
      end else if (pass_cmd.start) begin
        pass_busy  <= 1'b1;
        pass_slot  <= pass_cmd.slot;
        pass_count <= '0;
      end else if (pass_rsp[0].done) begin
        pass_busy <= 1'b0;
      end else if (pass_busy) begin
        pass_count <= pass_count + 1'b1;
      end
    end

    always_comb begin
      pass_rsp = '0;
      pass_rsp[0].done = pass_busy && !pass_cmd.start &&
          (done_pick || 32'(pass_count) >= PASS_MAX - 1);
      pass_rsp[0].changed = changed_pick;
    end

  end

  // ---------------------------------------------------------------------------
  // Reference counts

  logic [SLOTS-1:0][PASS_W:0] passes, round_passes;
  logic [SLOTS-1:0][ROUND_W-1:0] round_sent;
  logic [SLOTS-1:0][  TAG_W-1:0] tag_sent;
  logic [SLOTS-1:0][PASS_W-1:0] budget_otf, budget_total, budget_round;
  logic [SLOTS-1:0][ROUND_W-1:0] round_mirror;
  logic [SLOTS-1:0] alloc_now, retry_now;
  logic tracked, tracked_left;
  logic [TAG_W-1:0] tracked_tag;
  logic [1:0] tracked_count;
  logic [AGE_W-1:0] tracked_age;
  logic [SLOTS-1:0][AGE_W-1:0] slot_age;
  logic round0_take, covers_tracked;
  logic [TAG_W-1:0] take_count;

  function automatic logic [PASS_W-1:0] clamp_passes(logic [PASS_W-1:0] value);
    if (value == '0) return PASS_W'(1);
    if (32'(value) > MAX_PASSES) return PASS_W'(MAX_PASSES);
    return value;
  endfunction

  // Take allocation and retry from the scheduler in the clock they happen, so that no mirror lags
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      alloc_now[s] = wr_first && u_itc.can_alloc && u_itc.alloc_slot == SLOT_W'(s);
      retry_now[s] = u_itc.wait_retry[s];
    end
  end

  always_comb begin
    round0_take = take && (send[0].one_beat || send[0].user.round == '0);
    take_count = send[0].one_beat ? send[0].user.count : TAG_W'(1);
    covers_tracked = round0_take && tracked && ((tracked_tag - send[0].user.tag) < take_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag <= '0;
      passes <= '0;
      round_passes <= '0;
      round_sent <= '0;
      tag_sent <= '0;
      budget_otf <= '0;
      budget_total <= '0;
      budget_round <= '0;
      round_mirror <= '0;
      tracked <= 1'b0;
      tracked_tag <= '0;
      tracked_count <= '0;
      tracked_age <= '0;
      slot_age <= '0;
    end else begin

      // Advance the expected tag by every round-0 message
      if (round0_take) begin
        next_tag <= next_tag + take_count;
      end
      if (take && !send[0].one_beat) begin
        round_sent[send[0].slot] <= send[0].user.round;
        tag_sent[send[0].slot]   <= send[0].user.tag;
      end

      // Count passes per slot from allocation, and rounds from each retry
      if (pass_cmd.start) begin
        passes[pass_cmd.slot] <= passes[pass_cmd.slot] + 1'b1;
        round_passes[pass_cmd.slot] <= round_passes[pass_cmd.slot] + 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_now[s]) begin
          passes[s] <= '0;
          round_passes[s] <= '0;
          round_mirror[s] <= '0;
        end
        if (retry_now[s]) begin
          round_passes[s] <= '0;
          round_mirror[s] <= round_mirror[s] + 1'b1;
          budget_round[s] <= clamp_passes(budget_round[s]);
        end
      end
      if (wr_last && fill.valid) begin
        budget_otf[fill.slot] <= clamp_passes(det_now.otf_passes);
        budget_total[fill.slot] <= (32'(det_now.retry_passes) > MAX_PASSES) ?
            PASS_W'(MAX_PASSES) : det_now.retry_passes;
        budget_round[fill.slot] <= det_now.retry_round;
      end

      // Follow one sector, chosen by the solver at its pulse
      // Drop a sector that has left once its tag is half the counter range old, because tags wrap
      if (acq_push && track_pick && !tracked) begin
        tracked <= 1'b1;
        tracked_tag <= tag_count;
      end else if (acq_push && tracked_left && tag_count == tracked_tag + TAG_W'(TAG_HALF)) begin
        tracked <= 1'b0;
        tracked_count <= '0;
        tracked_age <= '0;
      end
      if (covers_tracked) begin
        tracked_count <= tracked_count + 1'b1;
      end
      if (tracked && tracked_count == '0 && quiet && tracked_age != '1) begin
        tracked_age <= tracked_age + 1'b1;
      end

      // Age every occupied slot from the start of the quiet phase
      for (int s = 0; s < SLOTS; s++) begin
        if (!quiet || slot_state[s] == SLOT_FREE || alloc_now[s]) begin
          slot_age[s] <= '0;
        end else if (slot_age[s] != '1) begin
          slot_age[s] <= slot_age[s] + 1'b1;
        end
      end
    end
  end

  assign tracked_left = (tracked_count != '0);

  // ---------------------------------------------------------------------------
  // Properties

  logic order_ok, count_ok, pushed_ok, round_ok, tracked_once_ok;
  logic fill_owner_ok, pass_owner_ok, send_owner_ok, taken_owner_ok, owners_apart_ok;
  logic budget_ok, one_queue_ok, slot_progress_ok, tag_progress_ok;
  logic buffer_ok, write_read_ok, inv_buffer_ok;
  logic [SLOTS-1:0] taken_data_slots;
  logic [PASS_W:0] start_passes, start_round_passes;
  logic [PASS_W-1:0] start_round_limit;

  always_comb begin
    // Round 0 leaves in tag order, and every tag it names was pushed
    order_ok = !round0_take || (send[0].user.tag == next_tag);
    count_ok = !(take && send[0].one_beat) || (send[0].user.count != '0);
    pushed_ok = !round0_take || ((tag_count - next_tag) >= take_count);

    // Retry rounds follow their own round 0 one by one
    round_ok = !(take && !send[0].one_beat && send[0].user.round != '0) ||
        (send[0].user.round == round_sent[send[0].slot] + 1'b1 &&
         send[0].user.tag == tag_sent[send[0].slot]);
    tracked_once_ok = !(covers_tracked && tracked_left);

    // One stage per slot
    taken_data_slots = '0;
    for (int i = 0; i < TAKEN_DEPTH; i++) begin
      if (TAKEN_PTR_W'(i) < TAKEN_PTR_W'(taken_wr - taken_rd)) begin
        if (!taken[at4(taken_rd, i)].one_beat) begin
          taken_data_slots[taken[at4(taken_rd, i)].slot] = 1'b1;
        end
      end
    end
    fill_owner_ok = !fill.valid || (slot_state[fill.slot] == SLOT_FILL);
    pass_owner_ok = !pass_busy || pass_cmd.start || (slot_state[pass_slot] == SLOT_ITER);
    send_owner_ok = !(send[0].valid && !send[0].one_beat) ||
        (slot_state[send[0].slot] == SLOT_SEND);
    taken_owner_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (taken_data_slots[s] && slot_state[s] != SLOT_SEND) taken_owner_ok = 1'b0;
    end
    owners_apart_ok = !(fill.valid && pass_busy && fill.slot == pass_slot) &&
        !(fill.valid && taken_data_slots[fill.slot]) &&
        !(pass_busy && !pass_cmd.start && taken_data_slots[pass_slot]);

    // Passes per round and per sector stay inside the budget
    start_passes = passes[pass_cmd.slot];
    start_round_passes = round_passes[pass_cmd.slot];
    start_round_limit = (round_mirror[pass_cmd.slot] == '0) ? budget_otf[pass_cmd.slot] :
        budget_round[pass_cmd.slot];
    budget_ok = !pass_cmd.start ||
        (32'(start_round_passes) < 32'(start_round_limit) && 32'(start_passes) < MAX_PASSES &&
         (round_mirror[pass_cmd.slot] == '0 || start_passes < budget_total[pass_cmd.slot]));

    // A one-beat sector never finds its queue full
    one_queue_ok = !(u_itc.u_msg.one_push && !u_itc.u_msg.one_merge &&
                     32'(u_itc.u_msg.one_level) >= ONE_DEPTH);

    // Bounded progress once no new sector arrives
    slot_progress_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (32'(slot_age[s]) >= SLOT_BOUND) slot_progress_ok = 1'b0;
    end
    tag_progress_ok = tracked_left || 32'(tracked_age) <= TAG_BOUND;
  end

  // ---------------------------------------------------------------------------
  // Consistency invariants between the scheduler and the harness

  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH) + 1;
  localparam int unsigned DRAIN_CLOCKS = 2;

  logic inv_ring_ok, inv_sink_ok, inv_queue_ok, inv_slot_ok, inv_engine_ok, inv_count_ok;
  logic [RING_PTR_W-1:0] ring_used, ring_taken, ring_done;
  logic [SLOTS-1:0][SLOTS+RING_DEPTH-1:0] send_refs;
  logic [SLOTS-1:0] pass_pending, counted;

  function automatic logic [PASS_W-1:0] retry_limit(
      logic [PASS_W-1:0] round_setting, logic [PASS_W-1:0] total_setting, logic [PASS_W-1:0] used);
    logic [PASS_W-1:0] per_round = (round_setting == '0) ? PASS_W'(1) : round_setting;
    logic [PASS_W-1:0] total = (32'(total_setting) > MAX_PASSES) ? PASS_W'(MAX_PASSES) :
        total_setting;
    return (per_round < total - used) ? per_round : total - used;
  endfunction

  always_comb begin
    // Ring pointers in order: retired, reported, taken, issued
    ring_used = u_itc.u_msg.ring_wr - u_itc.u_msg.ring_rd;
    ring_taken = u_itc.u_msg.cmd_ptr[0] - u_itc.u_msg.ring_rd;
    ring_done = u_itc.u_msg.done_ptr[0] - u_itc.u_msg.ring_rd;
    inv_ring_ok = 32'(ring_used) <= RING_DEPTH && ring_taken <= ring_used &&
        ring_done <= ring_taken;

    // The sink holds exactly the taken and unreported ring entries
    inv_sink_ok = (taken_wr - taken_rd) == TAKEN_PTR_W'(ring_taken - ring_done);
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (RING_PTR_W'(i) < ring_taken - ring_done) begin
        if (taken[at4(taken_rd, i)].one_beat !=
            u_itc.u_msg.ring[at4(u_itc.u_msg.done_ptr[0], i)].one_beat ||
            taken[at4(taken_rd, i)].tag !=
            u_itc.u_msg.ring[at4(u_itc.u_msg.done_ptr[0], i)].user.tag ||
            taken[at4(taken_rd, i)].round !=
            u_itc.u_msg.ring[at4(u_itc.u_msg.done_ptr[0], i)].user.round ||
            (!u_itc.u_msg.ring[at4(u_itc.u_msg.done_ptr[0], i)].one_beat &&
             taken[at4(taken_rd, i)].slot !=
             u_itc.u_msg.ring[at4(u_itc.u_msg.done_ptr[0], i)].slot)) begin
          inv_sink_ok = 1'b0;
        end
      end
    end

    // Queue levels inside their depths
    inv_queue_ok = 32'(u_itc.u_msg.sendq_level) <= SLOTS &&
        (vq_wr - vq_rd) <= TAKEN_PTR_W'(TAKEN_DEPTH) &&
        (u_itc.u_acq.tail - u_itc.u_acq.head) <= 3'(ACQ_DEPTH) &&
        (u_itc.u_acq.resolved - u_itc.u_acq.head) <= (u_itc.u_acq.tail - u_itc.u_acq.head) &&
        u_itc.u_acq.tail == acq_tail && u_itc.u_acq.resolved == acq_resolved &&
        u_itc.u_acq.head == acq_head + ACQ_PTR_W'(bad_pop) && (!fill_abort_q || evt.aborted) &&
        u_itc.u_acq.tag_count == tag_count && !(fill_abort_q && evt.sync_fail) &&
        (!bad_pop || (acq_head != acq_resolved && !acq_good[acq_head[ACQ_PTR_W-2:0]]));

    // Outcomes of the acquisition mirror match the scheduler queue
    for (int i = 0; i < ACQ_DEPTH; i++) begin
      if (ACQ_PTR_W'(i) < acq_resolved - acq_head &&
          acq_good[at4(acq_head, i)] !=
          (u_itc.u_acq.entry_status[at4(acq_head, i)] == 2'd1)) begin
        inv_queue_ok = 1'b0;
      end
      if (ACQ_PTR_W'(i) < acq_resolved - u_itc.u_acq.head &&
          u_itc.u_acq.entry_status[at4(u_itc.u_acq.head, i)] == 2'd0) begin
        inv_queue_ok = 1'b0;
      end
    end

    // A slot in SEND sits once in the send queue or in the ring, with its own tag and round
    for (int s = 0; s < SLOTS; s++) begin
      for (int i = 0; i < SLOTS; i++) begin
        send_refs[s][i] = i < 32'(u_itc.u_msg.sendq_level) && u_itc.u_msg.sendq[i] == SLOT_W'(s);
      end
      for (int i = 0; i < RING_DEPTH; i++) begin
        send_refs[s][SLOTS+i] = RING_PTR_W'(i) < ring_used &&
            !u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].one_beat &&
            u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].slot == SLOT_W'(s);
      end
    end
    inv_slot_ok = 32'(gap_count) <= WRITER_GAP && !(wr_busy && desc_wait) &&
        (!wr_busy || 32'(gap_count) == WRITER_GAP) &&
        ((u_itc.in_fill & (u_itc.in_fill - 1'b1)) == '0) && (u_itc.writer_busy == wr_busy) &&
        (!u_itc.fill_slot_mode || u_itc.writer_busy);
    for (int s = 0; s < SLOTS; s++) begin
      if (32'(slot_state[s]) > 32'(SLOT_WAIT)) inv_slot_ok = 1'b0;
      if ((send_refs[s] & (send_refs[s] - 1'b1)) != '0 ||
          (send_refs[s] != '0) != (slot_state[s] == SLOT_SEND)) begin
        inv_slot_ok = 1'b0;
      end
      if (slot_state[s] == SLOT_FILL && u_itc.s_last_seen[s] &&
          (wr_busy || desc_wait == u_itc.s_desc_seen[s][0] || 32'(u_itc.s_drain[s]) > DRAIN_CLOCKS ||
           (u_itc.s_drain[s] != '0 && 32'(gap_count) + 32'(u_itc.s_drain[s]) > DRAIN_CLOCKS))) begin
        inv_slot_ok = 1'b0;
      end
      if (u_itc.s_drain[s] != '0 && !(slot_state[s] == SLOT_FILL && u_itc.s_last_seen[s])) begin
        inv_slot_ok = 1'b0;
      end
      if (slot_state[s] == SLOT_FILL && !u_itc.s_last_seen[s] && u_itc.s_desc_seen[s] != '0) begin
        inv_slot_ok = 1'b0;
      end
      if (slot_state[s] == SLOT_ITER && !(u_itc.eng_busy && u_itc.eng_slot == SLOT_W'(s)) &&
          u_itc.eng_busy && (u_itc.s_cut[s] || !u_itc.older[u_itc.eng_slot][s])) begin
        inv_slot_ok = 1'b0;
      end
      if (slot_state[s] == SLOT_FILL && !u_itc.s_last_seen[s] &&
          !(u_itc.fill_slot_mode && u_itc.fill_slot == SLOT_W'(s))) begin
        inv_slot_ok = 1'b0;
      end
    end
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (RING_PTR_W'(i) < ring_used &&
          !u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].one_beat &&
          (u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].user.tag !=
           slot_tag[u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].slot] ||
           u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].user.round !=
           slot_round[u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].slot])) begin
        inv_slot_ok = 1'b0;
      end
    end
    if (u_itc.fill_slot_mode && (slot_state[u_itc.fill_slot] != SLOT_FILL ||
                                 u_itc.s_last_seen[u_itc.fill_slot])) begin
      inv_slot_ok = 1'b0;
    end

    // Allocation age is a strict order over the occupied slots
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = 0; b < SLOTS; b++) begin
        if (a != b && slot_state[a] != SLOT_FREE && slot_state[b] != SLOT_FREE &&
            u_itc.older[a][b] == u_itc.older[b][a]) begin
          inv_slot_ok = 1'b0;
        end
        for (int c = 0; c < SLOTS; c++) begin
          if (a != b && b != c && a != c && slot_state[a] != SLOT_FREE &&
              slot_state[b] != SLOT_FREE && slot_state[c] != SLOT_FREE &&
              u_itc.older[a][b] && u_itc.older[b][c] && u_itc.older[c][a]) begin
            inv_slot_ok = 1'b0;
          end
        end
      end
    end

    // A cut slot is the oldest occupied slot, and it never waits for a retry
    for (int a = 0; a < SLOTS; a++) begin
      if (slot_state[a] != SLOT_FREE && u_itc.s_cut[a]) begin
        if (!(slot_state[a] inside {SLOT_READY, SLOT_ITER, SLOT_SEND})) inv_slot_ok = 1'b0;
        for (int b = 0; b < SLOTS; b++) begin
          if (a != b && slot_state[b] != SLOT_FREE && u_itc.older[b][a]) inv_slot_ok = 1'b0;
        end
      end
    end

    // Every slot number held in a queue or register names a slot that exists
    for (int i = 0; i < SLOTS; i++) begin
      if (i < 32'(u_itc.u_msg.sendq_level) && 32'(u_itc.u_msg.sendq[i]) >= SLOTS) begin
        inv_slot_ok = 1'b0;
      end
    end
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (RING_PTR_W'(i) < ring_used &&
          !u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].one_beat &&
          32'(u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].slot) >= SLOTS) begin
        inv_slot_ok = 1'b0;
      end
    end
    if (32'(u_itc.fill_slot) >= SLOTS || 32'(u_itc.eng_slot) >= SLOTS) inv_slot_ok = 1'b0;

    // The scheduler engine and the pass engine agree on the pass in flight
    inv_engine_ok = !u_itc.eng_busy || (slot_state[u_itc.eng_slot] == SLOT_ITER &&
                                        u_itc.done_seen == '0);
    if (!BUFFER) begin
      inv_engine_ok = inv_engine_ok && (u_itc.eng_busy == (pass_busy || pass_cmd.start)) &&
          !(pass_busy && pass_cmd.start) && (!pass_busy || pass_slot == u_itc.eng_slot) &&
          (!pass_cmd.start || pass_cmd.slot == u_itc.eng_slot);
    end

    // Pass counts of the harness run one pass ahead of the scheduler while a pass runs
    inv_count_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      pass_pending[s] = u_itc.eng_busy && !pass_cmd.start && u_itc.eng_slot == SLOT_W'(s);
      counted[s] = slot_state[s] inside {SLOT_READY, SLOT_ITER, SLOT_SEND, SLOT_WAIT};
      if (counted[s]) begin
        if (passes[s] != (PASS_W + 1)'(u_itc.s_passes[s]) + (PASS_W + 1)'(pass_pending[s]) ||
            round_passes[s] !=
            (PASS_W + 1)'(u_itc.s_round_passes[s]) + (PASS_W + 1)'(pass_pending[s]) ||
            round_mirror[s] != slot_round[s]) begin
          inv_count_ok = 1'b0;
        end
      end
      if (slot_state[s] != SLOT_FREE && !(slot_state[s] == SLOT_FILL && !u_itc.s_last_seen[s])) begin
        if (budget_otf[s] != clamp_passes(
                u_itc.s_det[s].otf_passes
            ) || budget_total[s] != ((32'(u_itc.s_det[s].retry_passes) > MAX_PASSES) ?
                                     PASS_W'(MAX_PASSES) : u_itc.s_det[s].retry_passes) ||
                (slot_round[s] == '0 && budget_round[s] != u_itc.s_det[s].retry_round) ||
                (slot_round[s] != '0 && budget_round[s] != clamp_passes(
                u_itc.s_det[s].retry_round
            ))) begin
          inv_count_ok = 1'b0;
        end
      end
      if (slot_state[s] == SLOT_FILL && u_itc.s_last_seen[s] && u_itc.s_budget[s] != clamp_passes(
              u_itc.s_det[s].otf_passes
          )) begin
        inv_count_ok = 1'b0;
      end
      if (slot_state[s] inside {SLOT_READY, SLOT_ITER}) begin
        if (u_itc.s_budget[s] != ((slot_round[s] == '0) ? clamp_passes(
                u_itc.s_det[s].otf_passes
            ) : retry_limit(
                u_itc.s_det[s].retry_round,
                u_itc.s_det[s].retry_passes,
                u_itc.s_passes[s] - u_itc.s_round_passes[s]
            )) || u_itc.s_round_passes[s] >= u_itc.s_budget[s] ||
                u_itc.s_round_passes[s] > u_itc.s_passes[s]) begin
          inv_count_ok = 1'b0;
        end
      end
      if (32'(u_itc.s_passes[s]) > MAX_PASSES) inv_count_ok = 1'b0;
      if (slot_state[s] == SLOT_FILL) begin
        if (u_itc.s_passes[s] != '0 || u_itc.s_round_passes[s] != '0 || slot_round[s] != '0 ||
            passes[s] != '0 || round_passes[s] != '0 || round_mirror[s] != '0) begin
          inv_count_ok = 1'b0;
        end
      end
      if (slot_state[s] != SLOT_FREE) begin
        if (32'(u_itc.s_passes[s] - u_itc.s_round_passes[s]) < 32'(slot_round[s]) ||
            (slot_state[s] inside {SLOT_SEND, SLOT_WAIT} && u_itc.s_round_passes[s] == '0) ||
            (slot_state[s] == SLOT_ITER && u_itc.s_round_passes[s] == '0 &&
             !(u_itc.eng_busy && u_itc.eng_slot == SLOT_W'(s))) ||
            u_itc.s_round_passes[s] > u_itc.s_passes[s] ||
            (slot_round[s] == '0 && u_itc.s_round_passes[s] != u_itc.s_passes[s]) ||
            (slot_round[s] != '0 && u_itc.s_passes[s] - u_itc.s_round_passes[s] >=
             ((32'(u_itc.s_det[s].retry_passes) > MAX_PASSES) ?
              PASS_W'(MAX_PASSES) : u_itc.s_det[s].retry_passes))) begin
          inv_count_ok = 1'b0;
        end
      end
    end
  end

  // Tags of the issued ring entries that the stream has not taken run on from the expected tag
  localparam int unsigned ONE_FULL = 4;
  localparam int unsigned ONE_W = $clog2(ONE_DEPTH);
  localparam int unsigned TAG_PARTS = 15;
  localparam int unsigned ORDER_PARTS = TAG_PARTS + 6;

  logic inv_tag_ok, inv_one_ptr_ok, inv_chain_ok, inv_ring_span_ok, inv_issued_ok, inv_backlog_ok;
  logic inv_tracked_ok, inv_acq_tag_ok, inv_young_ok, inv_one_span_ok, inv_one_apart_ok, inv_round_ok;
  logic inv_waiting_span_ok, inv_waiting_apart_ok, inv_gap_size_ok, inv_gap_held_ok;
  logic [TAG_PARTS-1:0] tag_parts;

  assign tag_parts = {inv_gap_held_ok, inv_gap_size_ok, inv_waiting_apart_ok, inv_waiting_span_ok,
                      inv_round_ok, inv_one_apart_ok, inv_one_span_ok, inv_young_ok, inv_acq_tag_ok,
                      inv_tracked_ok, inv_backlog_ok, inv_issued_ok, inv_ring_span_ok, inv_chain_ok,
                      inv_one_ptr_ok};
  logic [RING_PTR_W-1:0] ring_waiting;
  logic [RING_DEPTH-1:0] ring_pending, ring_counted;
  logic [RING_DEPTH-1:0][RING_PTR_W-2:0] ring_place;
  logic [RING_DEPTH-1:0][TAG_W-1:0] ring_step, ring_base;
  logic [ONE_DEPTH-1:0] one_valid;
  logic [ONE_DEPTH-1:0][ONE_W-1:0] one_place;
  logic [ONE_DEPTH-1:0][TAG_W-1:0] one_offset;
  logic [ONE_DEPTH-1:0][TAG_W:0] one_end;
  logic [ACQ_PTR_W-1:0] acq_used;
  logic [TAG_W-1:0] young_tag, young_gap;
  logic [SLOTS-1:0] round_taken, slot_waiting, slot_in_ring;
  logic [SLOTS-1:0][TAG_W-1:0] slot_offset;
  logic [ONE_DEPTH:0] gap_on;
  logic [ONE_DEPTH:0][TAG_W:0] gap_start, gap_end;
  logic [ONE_DEPTH:0][SLOTS-1:0] gap_held;

  // Record the issue tag of every ring entry as it is written
  always_ff @(posedge clk) begin
    if (u_itc.u_msg.issue_data || u_itc.u_msg.issue_one) begin
      ring_base[u_itc.u_msg.ring_wr[RING_PTR_W-2:0]] <= u_itc.u_msg.next_tag;
    end
  end

  // Mark the slots with a data message that the stream took and has not retired
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_in_ring[s] = 1'b0;
      for (int i = 0; i < RING_DEPTH; i++) begin
        if (RING_PTR_W'(i) < ring_taken &&
            !u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].one_beat &&
            u_itc.u_msg.ring[at4(u_itc.u_msg.ring_rd, i)].slot ==
            SLOT_W'(s)) begin
          slot_in_ring[s] = 1'b1;
        end
      end
    end
  end

  // Each check below names entries by their place in the RAM, not by their rank behind the head,
  // because the induction step stalls on sums whose terms rotate with the head
  always_comb begin
    ring_waiting = u_itc.u_msg.ring_wr - u_itc.u_msg.cmd_ptr[0];
    inv_one_ptr_ok =
        32'(u_itc.u_msg.one_level) <= ONE_DEPTH && 32'(u_itc.u_msg.one_head) < ONE_DEPTH &&
        32'(u_itc.u_msg.one_tail) < ONE_DEPTH &&
        (32'(u_itc.u_msg.one_head) + 32'(u_itc.u_msg.one_level) ==
         32'(u_itc.u_msg.one_tail) ||
         32'(u_itc.u_msg.one_head) + 32'(u_itc.u_msg.one_level) ==
         32'(u_itc.u_msg.one_tail) + ONE_DEPTH);

    // Untaken ring entries chain from the expected tag to the issue tag
    inv_chain_ok = 1'b1;
    inv_ring_span_ok = 1'b1;
    for (int r = 0; r < RING_DEPTH; r++) begin
      ring_place[r] = (RING_PTR_W - 1)'(r) - u_itc.u_msg.cmd_ptr[0][RING_PTR_W-2:0];
      ring_pending[r] = RING_PTR_W'(ring_place[r]) < ring_waiting;
      ring_counted[r] = u_itc.u_msg.ring[r].one_beat || u_itc.u_msg.ring[r].user.round == '0;
      ring_step[r] = !ring_counted[r] ? '0 :
          u_itc.u_msg.ring[r].one_beat ? u_itc.u_msg.ring[r].user.count : TAG_W'(1);
      if (ring_pending[r]) begin
        if ((ring_counted[r] && u_itc.u_msg.ring[r].user.tag != ring_base[r]) ||
            (u_itc.u_msg.ring[r].one_beat && u_itc.u_msg.ring[r].user.count == '0) ||
            (ring_place[r] == '0 && ring_base[r] != next_tag)) begin
          inv_chain_ok = 1'b0;
        end
        if ((TAG_W + 1)'(tag_gap(ring_base[r], next_tag)) + (TAG_W + 1)'(ring_step[r]) >
            (TAG_W + 1)'(tag_gap(u_itc.u_msg.next_tag, next_tag))) begin
          inv_ring_span_ok = 1'b0;
        end
        if (RING_PTR_W'(ring_place[r]) + 1'b1 < ring_waiting) begin
          if (ring_base[(r+1)%RING_DEPTH] != ring_base[r] + ring_step[r]) inv_chain_ok = 1'b0;
        end else if (u_itc.u_msg.next_tag != ring_base[r] + ring_step[r]) begin
          inv_chain_ok = 1'b0;
        end
      end
    end
    if (ring_waiting == '0 && u_itc.u_msg.next_tag != next_tag) inv_chain_ok = 1'b0;
    if (32'(ring_waiting) > RING_DEPTH) inv_chain_ok = 1'b0;

    // Issued tags were pushed, and the tracked sector lies ahead of the expected tag until it leaves
    inv_issued_ok = (u_itc.u_msg.next_tag - next_tag) <= (tag_count - next_tag);
    inv_backlog_ok = 32'(tag_gap(tag_count, next_tag)) < TAG_HALF;
    inv_tracked_ok = tracked_count <= 2'd1 && (tracked || tracked_count == '0);
    if (tracked && !tracked_left && (tracked_tag - next_tag) >= (tag_count - next_tag)) begin
      inv_tracked_ok = 1'b0;
    end
    if (tracked && tracked_left && ((next_tag - tracked_tag) == '0 ||
                                    (next_tag - tracked_tag) > (tag_count - tracked_tag) ||
                                    32'(tag_gap(tag_count, tracked_tag)) > TAG_HALF)) begin
      inv_tracked_ok = 1'b0;
    end

    // Acquisition tags run up to the tag counter, and the sector at the writer comes just before
    acq_used = u_itc.u_acq.tail - u_itc.u_acq.head;
    inv_acq_tag_ok = 1'b1;
    for (int i = 0; i < ACQ_DEPTH; i++) begin
      if (ACQ_PTR_W'(i) < acq_used &&
          u_itc.u_acq.entry_tag[at4(u_itc.u_acq.head, i)] !=
          tag_count - TAG_W'(acq_used) + TAG_W'(i)) begin
        inv_acq_tag_ok = 1'b0;
      end
    end
    young_tag = tag_count - TAG_W'(acq_used) - TAG_W'(u_itc.fill_slot_mode);
    young_gap = young_tag - u_itc.u_msg.next_tag;
    if (u_itc.fill_slot_mode && slot_tag[u_itc.fill_slot] != young_tag) inv_acq_tag_ok = 1'b0;
    inv_young_ok = young_gap <= tag_gap(tag_count, u_itc.u_msg.next_tag);

    // Queued one-beat entries cover pushed tags past the issued ones, in order and apart
    inv_one_span_ok = 1'b1;
    inv_one_apart_ok = 1'b1;
    for (int p = 0; p < ONE_DEPTH; p++) begin
      one_place[p] = (p >= 32'(u_itc.u_msg.one_head)) ? ONE_W'(p) - u_itc.u_msg.one_head :
          ONE_W'(p + ONE_DEPTH) - u_itc.u_msg.one_head;
      one_valid[p] = (ONE_W + 1)'(one_place[p]) < u_itc.u_msg.one_level;
      one_offset[p] = u_itc.u_msg.one_q[p].tag - u_itc.u_msg.next_tag;
      one_end[p] = (TAG_W + 1)'(one_offset[p]) + (TAG_W + 1)'(u_itc.u_msg.one_q[p].count);
    end
    for (int p = 0; p < ONE_DEPTH; p++) begin
      if (one_valid[p]) begin
        if (u_itc.u_msg.one_q[p].count == '0 || one_end[p] > (TAG_W + 1)'(young_gap) ||
            one_end[p] > (TAG_W + 1)'(tag_gap(tag_count, u_itc.u_msg.next_tag))) begin
          inv_one_span_ok = 1'b0;
        end
        // Start at or after the previous entry's end, and past it from the fifth entry on
        if (one_place[p] != '0 &&
            ((TAG_W + 1)'(one_offset[p]) < one_end[(p+ONE_DEPTH-1)%ONE_DEPTH] ||
             (32'(one_place[p]) >= ONE_FULL &&
              (TAG_W + 1)'(one_offset[p]) == one_end[(p+ONE_DEPTH-1)%ONE_DEPTH]))) begin
          inv_one_apart_ok = 1'b0;
        end
      end
    end


    // The sink has seen the previous round of every slot, and the current one once it is taken
    inv_round_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      round_taken[s] = slot_state[s] == SLOT_WAIT || slot_in_ring[s];
      if (slot_state[s] inside {SLOT_READY, SLOT_ITER, SLOT_SEND, SLOT_WAIT}) begin
        if (round_taken[s] && (round_sent[s] != slot_round[s] || tag_sent[s] != slot_tag[s])) begin
          inv_round_ok = 1'b0;
        end
        if (!round_taken[s] && slot_round[s] != '0 &&
            (round_sent[s] + 1'b1 != slot_round[s] || tag_sent[s] != slot_tag[s])) begin
          inv_round_ok = 1'b0;
        end
      end
    end

    // Round-0 slots that are not issued yet hold tags between the issued ones and the writer
    inv_waiting_span_ok = 1'b1;
    inv_waiting_apart_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      slot_waiting[s] = slot_round[s] == '0 &&
          !(u_itc.fill_slot_mode && u_itc.fill_slot == SLOT_W'(s)) &&
          (slot_state[s] inside {SLOT_FILL, SLOT_READY, SLOT_ITER} ||
           (slot_state[s] == SLOT_SEND && send_refs[s][SLOTS-1:0] != '0));
      slot_offset[s] = slot_tag[s] - u_itc.u_msg.next_tag;
      if (slot_waiting[s] && slot_offset[s] >= young_gap) inv_waiting_span_ok = 1'b0;
      for (int p = 0; p < ONE_DEPTH; p++) begin
        if (slot_waiting[s] && one_valid[p] && slot_offset[s] >= one_offset[p] &&
            (TAG_W + 1)'(slot_offset[s]) < one_end[p]) begin
          inv_waiting_apart_ok = 1'b0;
        end
      end
      for (int r = 0; r < SLOTS; r++) begin
        if (r != s && slot_waiting[s] && slot_waiting[r] && slot_tag[r] == slot_tag[s]) begin
          inv_waiting_apart_ok = 1'b0;
        end
      end
    end


    // Every tag in a gap before, between or after the one-beat entries is held by such a slot,
    // so a new one-beat entry past the fourth needs a slot in the gap before it
    inv_gap_size_ok = 1'b1;
    inv_gap_held_ok = 1'b1;
    for (int p = 0; p < ONE_DEPTH; p++) begin
      gap_on[p] = one_valid[p];
      gap_start[p] = (one_place[p] == '0) ? '0 : one_end[(p+ONE_DEPTH-1)%ONE_DEPTH];
      gap_end[p] = (TAG_W + 1)'(one_offset[p]);
    end
    gap_on[ONE_DEPTH] = 1'b1;
    gap_start[ONE_DEPTH] = (u_itc.u_msg.one_level == '0) ? '0 : one_end[u_itc.u_msg.one_last];
    gap_end[ONE_DEPTH] = (TAG_W + 1)'(young_gap);
    for (int g = 0; g <= ONE_DEPTH; g++) begin
      for (int k = 0; k < SLOTS; k++) begin
        gap_held[g][k] = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_waiting[s] && (TAG_W + 1)'(slot_offset[s]) == gap_start[g] + (TAG_W + 1)'(k)) begin
            gap_held[g][k] = 1'b1;
          end
        end
      end
      if (gap_on[g]) begin
        if (gap_end[g] < gap_start[g] || gap_end[g] > gap_start[g] + (TAG_W + 1)'(SLOTS)) begin
          inv_gap_size_ok = 1'b0;
        end
        for (int k = 0; k < SLOTS; k++) begin
          if (gap_start[g] + (TAG_W + 1)'(k) < gap_end[g] && !gap_held[g][k]) inv_gap_held_ok = 1'b0;
        end
      end
    end

    inv_tag_ok = &tag_parts;
  end

  // ---------------------------------------------------------------------------
  // Two watched tags

  // A watched tag is live from its pulse until a round-0 message that covers it is taken. Check
  // one place at a time against the tag, so that no invariant relates two places.

  localparam int unsigned PLACES = 4 + SLOTS + ONE_DEPTH + RING_DEPTH;

  logic [1:0][TAG_W-1:0] watch_tag;
  logic [1:0] watch_live, watch_covered, watch_window_ok, watch_once_ok;
  logic [1:0] watch_none_ok, watch_some_ok, watch_single_ok, watch_place_ok;
  logic [1:0][PLACES-1:0] places;
  logic watch_older, watch_older_ok, watch_order_ok, one_count_ok;

  // Pick the watched tags in reset
  // Simulation picks the next two tags again whenever neither is live, so that it watches many pairs.
  // No place holds a tag that is not pushed yet, so the invariants hold for the new pair.
  always_ff @(posedge clk) begin
    if (!rst_n) watch_tag <= watch_pick;
`ifndef FORMAL
    else if (watch_live == '0 && !acq_push) watch_tag <= {tag_count + 1'b1, tag_count};
`endif
  end

  // Find the places that hold each watched tag
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int i = 0; i < 4; i++) begin
        places[w][i] = ACQ_PTR_W'(i) < acq_used &&
            u_itc.u_acq.entry_tag[at4(u_itc.u_acq.head, i)] == watch_tag[w];
      end
      for (int s = 0; s < SLOTS; s++) begin
        places[w][4+s] = slot_round[s] == '0 && slot_tag[s] == watch_tag[w] &&
            (slot_state[s] inside {SLOT_FILL, SLOT_READY, SLOT_ITER} ||
             (slot_state[s] == SLOT_SEND && send_refs[s][SLOTS-1:0] != '0));
      end
      for (int p = 0; p < ONE_DEPTH; p++) begin
        places[w][4+SLOTS+p] = one_valid[p] &&
            tag_gap(watch_tag[w], u_itc.u_msg.one_q[p].tag) < TAG_W'(u_itc.u_msg.one_q[p].count);
      end
      for (int r = 0; r < RING_DEPTH; r++) begin
        places[w][4+SLOTS+ONE_DEPTH+r] = ring_pending[r] && ring_counted[r] &&
            tag_gap(watch_tag[w], u_itc.u_msg.ring[r].user.tag) < ring_step[r];
      end

      watch_covered[w] = round0_take && tag_gap(watch_tag[w], send[0].user.tag) < take_count;
      watch_none_ok[w] = watch_live[w] || places[w] == '0;
      watch_some_ok[w] = !watch_live[w] || places[w] != '0;
      watch_single_ok[w] = (places[w] & (places[w] - 1'b1)) == '0;
      watch_place_ok[w] = watch_none_ok[w] && watch_some_ok[w] && watch_single_ok[w];
      watch_window_ok[w] = !watch_live[w] ||
          tag_gap(watch_tag[w], next_tag) < tag_gap(tag_count, next_tag);
      watch_once_ok[w] = !watch_covered[w] || watch_live[w];
    end

    // Count every queued one-beat entry from 1
    one_count_ok = 1'b1;
    for (int p = 0; p < ONE_DEPTH; p++) begin
      if (one_valid[p] && u_itc.u_msg.one_q[p].count == '0) one_count_ok = 1'b0;
    end

    // Keep the older tag nearer the expected tag, and never take the younger one first
    watch_older_ok = !watch_older ||
        (watch_live == 2'b11 && tag_gap(watch_tag[0], next_tag) < tag_gap(watch_tag[1], next_tag));
    watch_order_ok = !(watch_covered[1] && watch_older && !watch_covered[0]);
  end

  // ---------------------------------------------------------------------------
  // One-beat queue without overflow

  // Every one-beat entry from the fifth on has a gap before it, and a round-0 slot holds the first tag
  // of each gap, so a full queue would need more slots than there are. The entries, the slots and
  // the issue tag are ordered by their distance from the expected tag.

  localparam int unsigned TAG_CHECKS = 1 + SLOTS + ONE_DEPTH;

  logic [SLOTS-1:0] waiting;
  logic [TAG_W:0] issue_depth, young_depth, count_depth;
  logic [ONE_DEPTH-1:0][TAG_W:0] entry_start, entry_end;
  logic [ONE_DEPTH-1:0][TAG_W-1:0] entry_next;
  logic [TAG_CHECKS-1:0][TAG_W-1:0] check_tag;
  logic [TAG_CHECKS-1:0][PLACES-1:0] check_places;
  logic ends_ok, slots_ok, entries_after_ok, entries_before_ok, entry_order_ok, gap_ok;
  logic tags_single_ok, gap_taken, tail_taken;
  logic [TAG_W-1:0] last_next;

  function automatic logic [TAG_W:0] depth(logic [TAG_W-1:0] tag, logic [TAG_W-1:0] expected);
    return {1'b0, tag_gap(tag, expected)};
  endfunction

  // Find the places of the issue tag, of every slot's tag and of every one-beat entry's first tag
  always_comb begin
    check_tag[0] = u_itc.u_msg.next_tag;
    for (int s = 0; s < SLOTS; s++) check_tag[1+s] = slot_tag[s];
    for (int p = 0; p < ONE_DEPTH; p++) check_tag[1+SLOTS+p] = u_itc.u_msg.one_q[p].tag;
    tags_single_ok = 1'b1;
    for (int k = 0; k < TAG_CHECKS; k++) begin
      for (int i = 0; i < 4; i++) begin
        check_places[k][i] = ACQ_PTR_W'(i) < acq_used &&
            u_itc.u_acq.entry_tag[at4(u_itc.u_acq.head, i)] == check_tag[k];
      end
      for (int s = 0; s < SLOTS; s++) begin
        check_places[k][4+s] = slot_round[s] == '0 && slot_tag[s] == check_tag[k] &&
            (slot_state[s] inside {SLOT_FILL, SLOT_READY, SLOT_ITER} ||
             (slot_state[s] == SLOT_SEND && send_refs[s][SLOTS-1:0] != '0));
      end
      for (int p = 0; p < ONE_DEPTH; p++) begin
        check_places[k][4+SLOTS+p] = one_valid[p] &&
            tag_gap(check_tag[k], u_itc.u_msg.one_q[p].tag) < TAG_W'(u_itc.u_msg.one_q[p].count);
      end
      for (int r = 0; r < RING_DEPTH; r++) begin
        check_places[k][4+SLOTS+ONE_DEPTH+r] = ring_pending[r] && ring_counted[r] &&
            tag_gap(check_tag[k], u_itc.u_msg.ring[r].user.tag) < ring_step[r];
      end
      if ((check_places[k] & (check_places[k] - 1'b1)) != '0) tags_single_ok = 1'b0;
    end
  end

  // Order the issue tag, the entries, the slots and the sector at the writer
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      waiting[s] = slot_round[s] == '0 &&
          (slot_state[s] inside {SLOT_FILL, SLOT_READY, SLOT_ITER} ||
           (slot_state[s] == SLOT_SEND && send_refs[s][SLOTS-1:0] != '0));
    end
    issue_depth = depth(u_itc.u_msg.next_tag, next_tag);
    young_depth = depth(young_tag, next_tag);
    count_depth = depth(tag_count, next_tag);
    ends_ok = issue_depth <= young_depth && young_depth <= count_depth;
    for (int p = 0; p < ONE_DEPTH; p++) begin
      entry_start[p] = depth(u_itc.u_msg.one_q[p].tag, next_tag);
      entry_end[p] = entry_start[p] + (TAG_W + 1)'(u_itc.u_msg.one_q[p].count);
      entry_next[p] = u_itc.u_msg.one_q[p].tag + TAG_W'(u_itc.u_msg.one_q[p].count);
    end
    entries_after_ok = 1'b1;
    entries_before_ok = 1'b1;
    entry_order_ok = 1'b1;
    for (int p = 0; p < ONE_DEPTH; p++) begin
      if (one_valid[p]) begin
        if (entry_start[p] < issue_depth) entries_after_ok = 1'b0;
        if (entry_end[p] > young_depth) entries_before_ok = 1'b0;
        if (one_place[p] != '0 &&
            (entry_end[(p+ONE_DEPTH-1)%ONE_DEPTH] > entry_start[p] ||
             (32'(one_place[p]) >= ONE_FULL &&
              entry_end[(p+ONE_DEPTH-1)%ONE_DEPTH] == entry_start[p]))) begin
          entry_order_ok = 1'b0;
        end
      end
    end
    slots_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (waiting[s] && !(u_itc.fill_slot_mode && u_itc.fill_slot == SLOT_W'(s)) &&
          (depth(slot_tag[s], next_tag) < issue_depth ||
           depth(slot_tag[s], next_tag) >= young_depth)) begin
        slots_ok = 1'b0;
      end
    end

    // A waiting slot holds the first tag of the gap before every entry from the fifth on
    gap_ok = 1'b1;
    for (int p = 0; p < ONE_DEPTH; p++) begin
      gap_taken = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (waiting[s] && slot_tag[s] == entry_next[(p+ONE_DEPTH-1)%ONE_DEPTH]) gap_taken = 1'b1;
      end
      if (one_valid[p] && 32'(one_place[p]) >= ONE_FULL && !gap_taken) gap_ok = 1'b0;
    end

    // And the first tag after the youngest entry, once four entries wait
    last_next = entry_next[u_itc.u_msg.one_last];
    tail_taken = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (waiting[s] && slot_tag[s] == last_next) tail_taken = 1'b1;
    end
    if (32'(u_itc.u_msg.one_level) >= ONE_FULL && last_next != young_tag && !tail_taken) begin
      gap_ok = 1'b0;
    end
  end

  logic [AGE_W-1:0] watch_age;
  logic watch_progress_ok, issue_waiting;

  // Count the quiet clocks of the first watched tag while it is live

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_age <= '0;
    end else if (!watch_live[0] || watch_covered[0]) begin
      watch_age <= '0;
    end else if (quiet && watch_age != '1) begin
      watch_age <= watch_age + 1'b1;
    end
  end

  // Spot a message that waits only for room in the ring
  always_comb begin
    watch_progress_ok = !watch_live[0] || 32'(watch_age) <= TAG_BOUND;
    issue_waiting = (u_itc.u_msg.sendq_level != '0 &&
                     (slot_round[u_itc.u_msg.sendq[0]] != '0 ||
                      slot_tag[u_itc.u_msg.sendq[0]] == u_itc.u_msg.next_tag)) ||
        (u_itc.u_msg.one_level != '0 &&
         u_itc.u_msg.one_q[u_itc.u_msg.one_head].tag == u_itc.u_msg.next_tag);
  end

  // Follow each watched tag from its pulse, and mark the first as older at the second's pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_live <= '0;
      watch_older <= 1'b0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        watch_live[w] <= (watch_live[w] && !watch_covered[w]) ||
            (acq_push && tag_count == watch_tag[w]);
      end
      watch_older <= watch_live[0] && !watch_covered[0] &&
          ((watch_older && watch_live[1] && !watch_covered[1]) ||
           (acq_push && tag_count == watch_tag[1]));
    end
  end

  if (BUFFER) begin : g_buffer_check
    logic [SLOTS-1:0] writer_use, pass_use, out_use, verdict_use, pass_on, read_on, back_use;

    // Every request of a buffer port goes to a slot in its own state, and one stage uses a slot
    always_comb begin
      buffer_ok = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        writer_use[s] = g_buffer.u_sbuf.wr_write && g_buffer.u_sbuf.wr_slot_now == SLOT_W'(s);
        pass_use[s] = g_buffer.u_sbuf.pass_busy && g_buffer.u_sbuf.pass_slot == SLOT_W'(s) &&
            (g_buffer.u_sbuf.pass_rd || g_buffer.u_sbuf.prefetch_rd ||
             (g_buffer.u_sbuf.pend_valid != '0));
        out_use[s] = g_buffer.u_sbuf.out1_valid && g_buffer.u_sbuf.out1_slot == SLOT_W'(s);
        verdict_use[s] = g_buffer.u_sbuf.ext_pend && g_buffer.u_sbuf.ext_slot == SLOT_W'(s);
        if (writer_use[s] && slot_state[s] != SLOT_FILL) buffer_ok = 1'b0;
        if (out_use[s] && slot_state[s] != SLOT_SEND) buffer_ok = 1'b0;
        if (verdict_use[s] && !(slot_state[s] inside {SLOT_SEND, SLOT_WAIT})) buffer_ok = 1'b0;
        if (32'(writer_use[s]) + 32'(pass_use[s]) + 32'(out_use[s] || verdict_use[s]) > 1) begin
          buffer_ok = 1'b0;
        end
      end
      if (g_buffer.u_sbuf.pass_cmd.start && g_buffer.u_sbuf.pass_busy) buffer_ok = 1'b0;
    end

    // The buffer's writer, pass and output port follow the scheduler
    always_comb begin
      inv_buffer_ok = (u_itc.eng_busy == (g_buffer.u_sbuf.pass_busy || pass_cmd.start ||
                                          g_buffer.buffer_rsp.done)) &&
          !(g_buffer.u_sbuf.pass_busy && (pass_cmd.start || g_buffer.buffer_rsp.done)) &&
          !(pass_cmd.start && g_buffer.buffer_rsp.done) &&
          (!g_buffer.u_sbuf.pass_busy || g_buffer.u_sbuf.pass_slot == u_itc.eng_slot) &&
          (!pass_cmd.start || pass_cmd.slot == u_itc.eng_slot);

      // Writer slot, while the sector streams and in the clock of its delayed last bit
      if (g_buffer.u_sbuf.u_writer.active && !g_buffer.u_sbuf.u_writer.wr_q.aborted) begin
        if (g_buffer.u_sbuf.u_writer.wr_q.valid && g_buffer.u_sbuf.u_writer.wr_q.last) begin
          if (slot_state[g_buffer.u_sbuf.u_writer.slot_q] != SLOT_FILL ||
              !u_itc.s_last_seen[g_buffer.u_sbuf.u_writer.slot_q] ||
              32'(u_itc.s_drain[g_buffer.u_sbuf.u_writer.slot_q]) != DRAIN_CLOCKS ||
              wr_busy || gap_count != '0 || u_itc.fill_slot_mode) begin
            inv_buffer_ok = 1'b0;
          end
        end else if (!wr_busy || !u_itc.fill_slot_mode ||
                     g_buffer.u_sbuf.u_writer.slot_q != u_itc.fill_slot) begin
          inv_buffer_ok = 1'b0;
        end
      end

      // The output port reads only a slot whose message the stream took and has not retired
      if (g_buffer.u_sbuf.out1_valid && !slot_in_ring[g_buffer.u_sbuf.out1_slot]) inv_buffer_ok = 1'b0;
    end

    // No slot is written while another stage reads it
    always_comb begin
      write_read_ok = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        pass_on[s] = g_buffer.u_sbuf.pass_busy && g_buffer.u_sbuf.pass_slot == SLOT_W'(s);
        read_on[s] = out_use[s] || taken_data_slots[s];
        back_use[s] = pass_on[s] && (g_buffer.u_sbuf.pend_valid != '0) &&
            !g_buffer.u_sbuf.write_block;
        if (writer_use[s] && (pass_on[s] || read_on[s])) write_read_ok = 1'b0;
        if (verdict_use[s] && pass_on[s]) write_read_ok = 1'b0;
        if (back_use[s] && read_on[s]) write_read_ok = 1'b0;
      end
    end
  end else begin : g_no_buffer_check
    assign buffer_ok = 1'b1;
    assign write_read_ok = 1'b1;
    assign inv_buffer_ok = 1'b1;
  end

`ifdef FORMAL
  logic [ORDER_PARTS-1:0] order_parts;
  logic [ORDER_PARTS-1:0] order_held = '1;

  localparam logic [ORDER_PARTS-1:0] ORDER_BELOW = (ORDER_CHECK & (~ORDER_CHECK + 1'b1)) - 1'b1;

  // Hold the order parts of the previous clock. A proof of some parts assumes every other part in
  // earlier clocks and only the parts listed below its own in the current clock, so that the parts
  // can be proved one at a time without circular reasoning.
  always_comb begin
    order_parts = {one_queue_ok, tracked_once_ok, round_ok, pushed_ok, count_ok, order_ok,
                   inv_ring_span_ok, inv_gap_held_ok, inv_gap_size_ok, inv_waiting_apart_ok,
                   inv_one_apart_ok, inv_waiting_span_ok, inv_one_span_ok, inv_round_ok, inv_young_ok,
                   inv_acq_tag_ok, inv_tracked_ok, inv_backlog_ok, inv_issued_ok, inv_chain_ok,
                   inv_one_ptr_ok};
  end

  always_ff @(posedge clk) begin
    order_held <= order_parts | {ORDER_PARTS{!(started && rst_n)}};
  end

  // Hold the witness goals of the previous clock, as for the order parts
  logic [19:0] watch_parts;
  logic [19:0] watch_held = '1;

  localparam logic [19:0] WATCH_BELOW = (WATCH_CHECK & (~WATCH_CHECK + 1'b1)) - 1'b1;

  always_comb begin
    watch_parts = {one_queue_ok, gap_ok, entry_order_ok, entries_before_ok, entries_after_ok,
                   slots_ok, ends_ok,
                   inv_ring_span_ok, inv_backlog_ok, inv_acq_tag_ok,
                   &watch_once_ok && watch_order_ok, watch_older_ok, &watch_single_ok,
                   &watch_some_ok, &watch_none_ok, &watch_window_ok, order_ok, inv_chain_ok,
                   one_count_ok, inv_one_ptr_ok};
  end

  always_ff @(posedge clk) begin
    watch_held <= watch_parts | {20{!(started && rst_n)}};
  end

`ifdef ASSUME_WITNESS
  always_comb begin
    assume ((watch_held | WATCH_CHECK | ~WATCH_HELD) == '1);
    if (started && rst_n) assume ((watch_parts | ~WATCH_BELOW) == '1);

    // A goal of one tag holds for every tag, so assume it also where the tasks above bit 7 need it
`ifndef SKIP_TAG_CHECKS
    if (started && rst_n && WATCH_BELOW[7]) assume (tags_single_ok);
`endif
  end
`endif

`ifdef ASSUME_ORDER
  always_comb begin
    assume ((order_held | ORDER_CHECK) == '1);
    if (started && rst_n) assume ((order_parts | ~ORDER_BELOW) == '1);
  end
`endif

  always_comb begin
    if (started && rst_n) begin
`ifdef CHECK_ORDER
      if (ORDER_CHECK[0]) assert (inv_one_ptr_ok);
      if (ORDER_CHECK[1]) assert (inv_chain_ok);
      if (ORDER_CHECK[2]) assert (inv_issued_ok);
      if (ORDER_CHECK[3]) assert (inv_backlog_ok);
      if (ORDER_CHECK[4]) assert (inv_tracked_ok);
      if (ORDER_CHECK[5]) assert (inv_acq_tag_ok);
      if (ORDER_CHECK[6]) assert (inv_young_ok);
      if (ORDER_CHECK[7]) assert (inv_round_ok);
      if (ORDER_CHECK[8]) assert (inv_one_span_ok);
      if (ORDER_CHECK[9]) assert (inv_waiting_span_ok);
      if (ORDER_CHECK[10]) assert (inv_one_apart_ok);
      if (ORDER_CHECK[11]) assert (inv_waiting_apart_ok);
      if (ORDER_CHECK[12]) assert (inv_gap_size_ok);
      if (ORDER_CHECK[13]) assert (inv_gap_held_ok);
      if (ORDER_CHECK[14]) assert (inv_ring_span_ok);
      if (ORDER_CHECK[15]) assert (order_ok);
      if (ORDER_CHECK[16]) assert (count_ok);
      if (ORDER_CHECK[17]) assert (pushed_ok);
      if (ORDER_CHECK[18]) assert (round_ok);
      if (ORDER_CHECK[19]) assert (tracked_once_ok);
      if (ORDER_CHECK[20]) assert (one_queue_ok);
`endif
`ifdef CHECK_WITNESS
      if (WATCH_CHECK[0]) assert (inv_one_ptr_ok);
      if (WATCH_CHECK[1]) assert (one_count_ok);
      if (WATCH_CHECK[2]) assert (inv_chain_ok);
      if (WATCH_CHECK[3]) assert (order_ok);
      if (WATCH_CHECK[4]) assert (&watch_window_ok);
      if (WATCH_CHECK[5]) assert (&watch_none_ok);
      if (WATCH_CHECK[6]) assert (&watch_some_ok);
      if (WATCH_CHECK[7]) assert (&watch_single_ok);
      if (WATCH_CHECK[8]) assert (watch_older_ok);
      if (WATCH_CHECK[9]) assert (&watch_once_ok && watch_order_ok);
      if (WATCH_CHECK[10]) assert (inv_acq_tag_ok);
      if (WATCH_CHECK[11]) assert (inv_backlog_ok);
      if (WATCH_CHECK[12]) assert (inv_ring_span_ok);
      if (WATCH_CHECK[13]) assert (ends_ok);
      if (WATCH_CHECK[14]) assert (slots_ok);
      if (WATCH_CHECK[15]) assert (entries_after_ok);
      if (WATCH_CHECK[16]) assert (entries_before_ok);
      if (WATCH_CHECK[17]) assert (entry_order_ok);
      if (WATCH_CHECK[18]) assert (gap_ok);
      if (WATCH_CHECK[19]) assert (one_queue_ok);
`endif
`ifdef ASSUME_OWNER
      assume (fill_owner_ok && pass_owner_ok && send_owner_ok && taken_owner_ok && owners_apart_ok);
      assume (budget_ok && inv_ring_ok && inv_sink_ok && inv_queue_ok && inv_slot_ok &&
              inv_engine_ok && inv_count_ok && inv_buffer_ok);
`endif
`ifdef CHECK_OWNER
      assert (fill_owner_ok);
      assert (pass_owner_ok);
      assert (send_owner_ok);
      assert (taken_owner_ok);
      assert (owners_apart_ok);
`endif
`ifdef CHECK_BUFFER
      assert (buffer_ok);
      assert (write_read_ok);
`endif
`ifdef CHECK_BUDGET
      assert (budget_ok);
`endif
`ifdef CHECK_INVARIANTS
      assert (inv_ring_ok);
      assert (inv_sink_ok);
      assert (inv_queue_ok);
      assert (inv_slot_ok);
      assert (inv_engine_ok);
      assert (inv_count_ok);
      assert (inv_buffer_ok);
`endif
`ifdef COVER_DATA
      cover (round0_take && !send[0].one_beat);
`endif
`ifdef COVER_WATCH
      cover (watch_older && watch_covered[0] && !watch_covered[1] && !send[0].one_beat);
`endif
`ifdef COVER_PROGRESS
      cover (tracked && !tracked_left && 32'(tracked_age) == TAG_BOUND);
`endif
`ifdef CHECK_TAG_PROGRESS
      assert (tag_progress_ok);
`endif
`ifdef CHECK_WATCH_PROGRESS
      assert (watch_progress_ok);
`endif
`ifdef ASSUME_RING_ROOM
      // The progress bound holds while every message finds room in the ring when it is issued
      assume (!(quiet && u_itc.u_msg.ring_full && issue_waiting));
`endif
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("handoff: round-0 message out of tag order");
  assert property (@(posedge clk) disable iff (!rst_n) count_ok)
  else $error("handoff: one-beat message with count 0");
  assert property (@(posedge clk) disable iff (!rst_n) pushed_ok)
  else $error("handoff: message names a tag that was never pushed");
  assert property (@(posedge clk) disable iff (!rst_n) round_ok)
  else $error("handoff: retry round out of order");
  assert property (@(posedge clk) disable iff (!rst_n) tracked_once_ok)
  else $error("handoff: tracked sector left twice");
  assert property (@(posedge clk) disable iff (!rst_n) one_queue_ok)
  else $error("handoff: one-beat queue full");
  assert property (@(posedge clk) disable iff (!rst_n) &watch_once_ok && watch_order_ok)
  else $error("handoff: watched tag taken twice, before its pulse or after a younger one");
  assert property (@(posedge clk) disable iff (!rst_n)
      &watch_place_ok && &watch_window_ok && watch_older_ok)
  else $error("handoff: watched tag not held in exactly one place");
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_owner_ok && pass_owner_ok && send_owner_ok && taken_owner_ok && owners_apart_ok)
  else $error("handoff: slot owned outside its state");
  assert property (@(posedge clk) disable iff (!rst_n) buffer_ok)
  else $error("handoff: buffer port used outside its slot state");
  assert property (@(posedge clk) disable iff (!rst_n) write_read_ok)
  else $error("handoff: slot written while another stage reads it");
  assert property (@(posedge clk) disable iff (!rst_n) budget_ok)
  else $error("handoff: pass past its budget");
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_ring_ok && inv_sink_ok && inv_queue_ok && inv_slot_ok && inv_engine_ok && inv_count_ok &&
      inv_buffer_ok && inv_tag_ok)
  else $error("handoff: induction invariant broken");
  assert property (@(posedge clk) disable iff (!rst_n) slot_progress_ok && tag_progress_ok)
  else $error("handoff: no progress within the bound");
`endif

endmodule
