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
    // The assertions read rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          sector_pulse,
    input  logic                                          read_gate,
    input  sync_evt_t                                     sync_evt,
    input  wr_req_t         [CFG.TRACKS-1:0]              wr,
    input  eq_desc_t        [CFG.TRACKS-1:0]              eq_desc,
    // Only the detection settings and the sync pattern of the bank are used here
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
  localparam int unsigned ACQ_DEPTH = 4;
  localparam int unsigned ACQ_W = $clog2(ACQ_DEPTH);
  localparam int unsigned ONE_FULL = 4;
  localparam int unsigned ONE_DEPTH = ONE_FULL + SLOTS;
  localparam int unsigned ONE_W = $clog2(ONE_DEPTH);
  localparam int unsigned RING_DEPTH = 4;
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned SENDQ_W = $clog2(SLOTS + 1);
  localparam int unsigned MAX_PASSES = 8;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned DRAIN = 2;
  localparam int unsigned BEATS_W = POS_W - 3;
  localparam int unsigned SUM_W = ENERGY_W + 2;
  localparam int unsigned ERASE_SUM_W = POS_W + 2;

  typedef enum logic [1:0] {
    ACQ_PEND,
    ACQ_GOOD,
    ACQ_FAIL,
    ACQ_ABORT
  } acq_status_e;

  typedef struct packed {
    logic aborted;
    logic sync_fail;
    logic overrun;
  } one_flags_t;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [COUNT_W-1:0] count;
    one_flags_t         flags;
  } one_entry_t;

  typedef struct packed {
    logic               one_beat;
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    sol_llr_user_t      user;
  } ring_entry_t;

  // ---------------------------------------------------------------------------
  // Acquisition queue

  logic [TAG_W-1:0] tag_count;
  logic [ACQ_DEPTH-1:0][TAG_W-1:0] acq_tag;
  acq_status_e [ACQ_DEPTH-1:0] acq_status;
  logic [ACQ_DEPTH-1:0] acq_missing;
  logic [ACQ_DEPTH-1:0][NREADERS-1:0][SKEW_W-1:0] acq_skew;
  logic [ACQ_W:0] acq_head, acq_tail, acq_res;
  logic acq_push, acq_pop_bad;
  logic [ACQ_W-1:0] acq_head_idx;
  logic acq_empty;

  logic writer_busy;
  logic wr_first, wr_last, wr_abort;

  assign wr_first = wr[0].valid && wr[0].first;
  assign wr_last = wr[0].valid && wr[0].last;
  assign wr_abort = wr[0].aborted;
  assign acq_push = sector_pulse && read_gate;
  assign acq_head_idx = acq_head[ACQ_W-1:0];
  assign acq_empty = (acq_head == acq_res);

  // Hand failed sectors on only when no older sector is at the writer, to keep tag order
  assign acq_pop_bad = !acq_empty && !writer_busy && !wr_first &&
      (acq_status[acq_head_idx] inside {ACQ_FAIL, ACQ_ABORT});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count <= '0;
      acq_head <= '0;
      acq_tail <= '0;
      acq_res <= '0;
      acq_status <= {ACQ_DEPTH{ACQ_PEND}};
    end else begin
      if (acq_push) begin
        tag_count <= tag_count + 1'b1;
        acq_tail <= acq_tail + 1'b1;
        acq_status[acq_tail[ACQ_W-1:0]] <= ACQ_PEND;
      end
      if (sync_evt.valid && acq_res != acq_tail) begin
        acq_res <= acq_res + 1'b1;
        if (sync_evt.sync_fail) begin
          acq_status[acq_res[ACQ_W-1:0]] <= ACQ_FAIL;
        end else if (sync_evt.aborted) begin
          acq_status[acq_res[ACQ_W-1:0]] <= ACQ_ABORT;
        end else begin
          acq_status[acq_res[ACQ_W-1:0]] <= ACQ_GOOD;
        end
      end
      if ((wr_first && !acq_empty) || acq_pop_bad) begin
        acq_head <= acq_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq_push) begin
      acq_tag[acq_tail[ACQ_W-1:0]] <= tag_count;
    end
    if (sync_evt.valid) begin
      acq_missing[acq_res[ACQ_W-1:0]] <= |sync_evt.missing;
      acq_skew[acq_res[ACQ_W-1:0]] <= sync_evt.skew;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots

  sol_slot_state_e [SLOTS-1:0] state;
  logic [SLOTS-1:0][TAG_W-1:0] s_tag;
  logic [SLOTS-1:0][ROUND_W-1:0] s_round;
  logic [SLOTS-1:0][PASS_W-1:0] s_passes, s_round_passes;
  logic [SLOTS-1:0] s_cut, s_missing, s_last_seen, s_iti_valid;
  logic [SLOTS-1:0][$clog2(DRAIN+1)-1:0] s_drain;
  logic [SLOTS-1:0][NTRK-1:0] s_desc_seen;
  logic [SLOTS-1:0][SEG_W-1:0] s_seg;
  logic [SLOTS-1:0][POS_W-1:0] s_bits;
  sol_det_set_t [SLOTS-1:0] s_det;
  logic [SLOTS-1:0][MEM-1:0] s_start;
  sol_target_t [SLOTS-1:0][NTRK-1:0] s_target;
  sol_iti_taps_t [SLOTS-1:0][NTRK-1:0] s_iti;
  logic [SLOTS-1:0][NREADERS-1:0][SKEW_W-1:0] s_skew;
  logic [SLOTS-1:0][ENERGY_W-1:0] s_err, s_sig;
  logic [SLOTS-1:0][POS_W-1:0] s_erasures;
  logic [SLOTS-1:0][SLOTS-1:0] older;

  // Writer tracking and segment size count
  logic fill_slot_mode;
  logic [SLOT_W-1:0] fill_slot;
  logic [SEG_W-1:0] seg_count;
  logic [SEG_W-1:0] seg_acc;
  logic [SEG_W-1:0] fill_nsb;
  logic [SLOTS-1:0] free_vec;
  logic any_free;
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    free_vec  = '0;
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      free_vec[s] = (state[s] == SLOT_FREE);
      if (free_vec[s]) begin
        free_slot = SLOT_W'(s);
      end
    end
    any_free = |free_vec;
  end

  // Oldest occupied slot and oldest slot that needs a pass
  logic [SLOTS-1:0] occupied, needs_pass, oldest_occ, oldest_need;
  logic [SLOT_W-1:0] need_slot;
  logic pressure;

  always_comb begin
    need_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      occupied[s]   = (state[s] != SLOT_FREE);
      needs_pass[s] = (state[s] == SLOT_READY) || (state[s] == SLOT_ITER && !s_cut[s]);
    end
    for (int s = 0; s < SLOTS; s++) begin
      oldest_occ[s]  = occupied[s];
      oldest_need[s] = needs_pass[s];
      for (int j = 0; j < SLOTS; j++) begin
        if (j != s && older[j][s] && occupied[j]) oldest_occ[s] = 1'b0;
        if (j != s && older[j][s] && needs_pass[j]) oldest_need[s] = 1'b0;
      end
      if (oldest_need[s]) begin
        need_slot = SLOT_W'(s);
      end
    end
    pressure = !any_free && (state[0] == SLOT_FILL || state[1] == SLOT_FILL ||
                             state[2] == SLOT_FILL);
  end

  // ---------------------------------------------------------------------------
  // Equalizer descriptor sums

  logic desc_valid;
  logic [SLOT_W-1:0] desc_slot;
  logic sum1_valid, sum2_valid;
  logic [SLOT_W-1:0] sum1_slot, sum2_slot;
  logic [SUM_W-1:0] sum1_err, sum1_sig, sum1_err_last, sum1_sig_last;
  logic [ERASE_SUM_W-1:0] sum1_era, sum1_era_last;
  logic [SUM_W-1:0] sum2_err, sum2_sig;
  logic [ERASE_SUM_W-1:0] sum2_era;

  always_comb begin
    desc_valid = 1'b0;
    desc_slot  = fill_slot;
    for (int s = 0; s < SLOTS; s++) begin
      if (state[s] == SLOT_FILL && (s_last_seen[s] || (wr_last && fill_slot_mode &&
                                                       fill_slot == SLOT_W'(s)))) begin
        desc_slot  = SLOT_W'(s);
        desc_valid = eq_desc[0].valid;
      end
    end
  end

  // Add the tracks in two steps, one adder per step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum1_valid <= 1'b0;
      sum2_valid <= 1'b0;
    end else begin
      sum1_valid <= desc_valid;
      sum2_valid <= sum1_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum1_slot <= desc_slot;
    sum1_err <= SUM_W'(eq_desc[0].err_energy) + ((NTRK > 1) ? SUM_W'(eq_desc[NTRK>1?1:0].err_energy) : '0);
    sum1_sig <= SUM_W'(eq_desc[0].sig_energy) + ((NTRK > 1) ? SUM_W'(eq_desc[NTRK>1?1:0].sig_energy) : '0);
    sum1_era <= ERASE_SUM_W'(eq_desc[0].erasures) + ((NTRK > 1) ? ERASE_SUM_W'(eq_desc[NTRK>1?1:0].erasures) : '0);
    sum1_err_last <= (NTRK > 2) ? SUM_W'(eq_desc[NTRK-1].err_energy) : '0;
    sum1_sig_last <= (NTRK > 2) ? SUM_W'(eq_desc[NTRK-1].sig_energy) : '0;
    sum1_era_last <= (NTRK > 2) ? ERASE_SUM_W'(eq_desc[NTRK-1].erasures) : '0;
    sum2_slot <= sum1_slot;
    sum2_err <= sum1_err + sum1_err_last;
    sum2_sig <= sum1_sig + sum1_sig_last;
    sum2_era <= sum1_era + sum1_era_last;
  end

  // ---------------------------------------------------------------------------
  // Pass engine

  logic eng_busy;
  logic [SLOT_W-1:0] eng_slot;
  logic [NTRK-1:0] done_seen;
  logic changed_any;
  logic eng_start, eng_end;
  logic [NTRK-1:0] done_now;
  logic round_end;
  logic [PASS_W-1:0] budget;
  logic [PASS_W-1:0] next_round_passes;

  always_comb begin
    for (int t = 0; t < NTRK; t++) begin
      done_now[t] = done_seen[t] || pass_rsp[t].done;
    end
    eng_start = !eng_busy && (|needs_pass);
    eng_end = eng_busy && (&done_now);
    budget = s_det[eng_slot].otf_passes;
    if (budget == '0) begin
      budget = PASS_W'(1);
    end else if (budget > PASS_W'(MAX_PASSES)) begin
      budget = PASS_W'(MAX_PASSES);
    end
    next_round_passes = s_round_passes[eng_slot] + 1'b1;
    round_end = s_cut[eng_slot] || (next_round_passes >= budget) ||
        (next_round_passes >= PASS_W'(2) && !(changed_any || pass_changed_now()));
  end

  function automatic logic pass_changed_now();
    logic any = 1'b0;
    for (int t = 0; t < NTRK; t++) begin
      any |= pass_rsp[t].done && pass_rsp[t].changed;
    end
    return any;
  endfunction

  // ---------------------------------------------------------------------------
  // One-beat queue, send queue and message ring

  one_entry_t [ONE_DEPTH-1:0] one_q;
  logic [ONE_W-1:0] one_head, one_tail;
  logic [ONE_W:0] one_level;
  logic one_push;
  logic [TAG_W-1:0] one_push_tag;
  one_flags_t one_push_flags;
  logic one_merge;
  logic [ONE_W-1:0] one_last;

  logic [SLOTS-1:0][SLOT_W-1:0] sendq;
  logic [SENDQ_W-1:0] sendq_level;
  logic sendq_push;
  logic [SLOT_W-1:0] sendq_push_slot;

  ring_entry_t [RING_DEPTH-1:0] ring;
  logic [RING_W:0] ring_wr, ring_rd;
  logic [NTRK-1:0][RING_W:0] cmd_ptr, done_ptr;
  logic ring_full;
  logic issue_data, issue_one;
  logic retire;
  logic [TAG_W-1:0] next_tag;
  logic [SLOT_W-1:0] send_head;
  logic retire_one_beat;
  logic [SLOT_W-1:0] retire_slot;
  logic [ROUND_W-1:0] retire_round;

  // Cut of an iterating slot that has no pass running
  logic [SLOTS-1:0] cut_now;
  logic idle_cut;
  logic [SLOT_W-1:0] idle_cut_slot;

  always_comb begin
    cut_now = '0;
    idle_cut = 1'b0;
    idle_cut_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (pressure && oldest_occ[s] && !s_cut[s] &&
          (state[s] inside {SLOT_READY, SLOT_ITER, SLOT_WAIT})) begin
        cut_now[s] = 1'b1;
      end
      if (state[s] == SLOT_ITER && s_cut[s] && !(eng_busy && eng_slot == SLOT_W'(s))) begin
        idle_cut = 1'b1;
        idle_cut_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    one_push = 1'b0;
    one_push_tag = acq_tag[acq_head_idx];
    one_push_flags = '0;
    if (acq_pop_bad) begin
      one_push = 1'b1;
      one_push_flags.sync_fail = (acq_status[acq_head_idx] == ACQ_FAIL);
      one_push_flags.aborted = (acq_status[acq_head_idx] == ACQ_ABORT);
    end else if (wr_first && !any_free) begin
      one_push = 1'b1;
      one_push_flags.overrun = 1'b1;
    end else if (wr_abort && fill_slot_mode) begin
      one_push = 1'b1;
      one_push_tag = s_tag[fill_slot];
      one_push_flags.aborted = 1'b1;
    end
    one_last = (one_tail == '0) ? ONE_W'(ONE_DEPTH - 1) : one_tail - 1'b1;
    one_merge = one_push && (32'(one_level) >= ONE_FULL) &&
        (one_q[one_last].tag + TAG_W'(one_q[one_last].count) == one_push_tag) &&
        (32'(one_q[one_last].count) < COUNT_MAX);

    send_head = sendq[0];
    ring_full = (ring_wr[RING_W-1:0] == ring_rd[RING_W-1:0]) && (ring_wr[RING_W] != ring_rd[RING_W]);
    issue_data = !ring_full && (sendq_level != '0) &&
        ((s_round[send_head] != '0) || (s_tag[send_head] == next_tag));
    issue_one = !ring_full && !issue_data && (one_level != '0) && (one_q[one_head].tag == next_tag);

    retire_one_beat = ring[ring_rd[RING_W-1:0]].one_beat;
    retire_slot = ring[ring_rd[RING_W-1:0]].slot;
    retire_round = ring[ring_rd[RING_W-1:0]].user.round;
    retire = (ring_rd != ring_wr) && !one_push;
    for (int t = 0; t < NTRK; t++) begin
      if (done_ptr[t] == ring_rd) retire = 1'b0;
    end

    sendq_push = 1'b0;
    sendq_push_slot = eng_slot;
    if (eng_end && round_end) begin
      sendq_push = 1'b1;
    end else if (idle_cut) begin
      sendq_push = 1'b1;
      sendq_push_slot = idle_cut_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequential state

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {SLOTS{SLOT_FREE}};
      s_tag <= '0;
      s_round <= '0;
      s_passes <= '0;
      s_round_passes <= '0;
      s_cut <= '0;
      s_missing <= '0;
      s_last_seen <= '0;
      s_iti_valid <= '0;
      s_drain <= '0;
      s_desc_seen <= '0;
      s_seg <= '0;
      s_bits <= '0;
      s_det <= '0;
      older <= '0;
      writer_busy <= 1'b0;
      fill_slot_mode <= 1'b0;
      fill_slot <= '0;
      seg_count <= '0;
      seg_acc <= '0;
      fill_nsb <= '0;
      eng_busy <= 1'b0;
      eng_slot <= '0;
      done_seen <= '0;
      changed_any <= 1'b0;
      pass_cmd <= '0;
      pass_desc <= '0;
      one_head <= '0;
      one_tail <= '0;
      one_level <= '0;
      sendq <= '0;
      sendq_level <= '0;
      ring_wr <= '0;
      ring_rd <= '0;
      cmd_ptr <= '0;
      done_ptr <= '0;
      next_tag <= '0;
      stat_valid <= 1'b0;
      evt <= '0;
    end else begin
      pass_cmd.start <= 1'b0;
      stat_valid <= 1'b0;
      evt <= '0;

      // Writer start: allocate a slot or overrun
      if (wr_first) begin
        writer_busy <= 1'b1;
        seg_count <= SEG_W'(1);
        seg_acc <= SEG_W'(NWIN);
        fill_nsb <= SEG_W'(set.det.sector_bits >> 5);
        if (any_free) begin
          fill_slot_mode <= 1'b1;
          fill_slot <= free_slot;
          state[free_slot] <= SLOT_FILL;
          s_tag[free_slot] <= acq_tag[acq_head_idx];
          s_round[free_slot] <= '0;
          s_passes[free_slot] <= '0;
          s_round_passes[free_slot] <= '0;
          s_cut[free_slot] <= 1'b0;
          s_missing[free_slot] <= acq_missing[acq_head_idx];
          s_last_seen[free_slot] <= 1'b0;
          s_iti_valid[free_slot] <= 1'b0;
          s_desc_seen[free_slot] <= '0;
          for (int j = 0; j < SLOTS; j++) begin
            older[j][free_slot] <= (j != 32'(free_slot));
            older[free_slot][j] <= 1'b0;
          end
        end else begin
          fill_slot_mode <= 1'b0;
          evt.overrun <= 1'b1;
        end
      end else if (writer_busy && seg_acc < fill_nsb) begin
        seg_count <= seg_count + 1'b1;
        seg_acc   <= seg_acc + SEG_W'(NWIN);
      end

      // Writer end
      if (writer_busy && (wr_last || wr_abort)) begin
        writer_busy <= 1'b0;
        fill_slot_mode <= 1'b0;
        if (fill_slot_mode && wr_abort) begin
          state[fill_slot] <= SLOT_FREE;
          evt.aborted <= 1'b1;
        end else if (fill_slot_mode) begin
          s_last_seen[fill_slot] <= 1'b1;
          s_drain[fill_slot] <= 2'(DRAIN);
          s_seg[fill_slot] <= seg_count;
          s_bits[fill_slot] <= set.det.sector_bits;
          s_det[fill_slot] <= set.det;
        end
      end

      if (acq_pop_bad) begin
        evt.sync_fail <= (acq_status[acq_head_idx] == ACQ_FAIL);
        evt.aborted   <= (acq_status[acq_head_idx] == ACQ_ABORT);
      end

      // Equalizer descriptors, then READY after the writer's last word
      if (desc_valid) begin
        s_desc_seen[desc_slot] <= '1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (s_drain[s] != '0) begin
          s_drain[s] <= s_drain[s] - 1'b1;
        end
        if (state[s] == SLOT_FILL && s_last_seen[s] && s_drain[s] == '0 && (&s_desc_seen[s])) begin
          state[s] <= SLOT_READY;
        end
      end

      // Pressure cut
      for (int s = 0; s < SLOTS; s++) begin
        if (cut_now[s]) begin
          s_cut[s] <= 1'b1;
          evt.cut  <= 1'b1;
        end
      end

      // Pass start
      if (eng_start) begin
        eng_busy <= 1'b1;
        eng_slot <= need_slot;
        done_seen <= '0;
        changed_any <= 1'b0;
        state[need_slot] <= SLOT_ITER;
        pass_cmd.start <= 1'b1;
        pass_cmd.slot <= need_slot;
        pass_cmd.first_pass <= (s_passes[need_slot] == '0);
        pass_cmd.seg <= s_seg[need_slot];
        pass_cmd.bits <= s_bits[need_slot];
        pass_desc.active <= 1'b1;
        pass_desc.slot <= need_slot;
        pass_desc.tag <= s_tag[need_slot];
        pass_desc.round <= s_round[need_slot];
        pass_desc.pass_index <= s_passes[need_slot];
        pass_desc.first_pass <= (s_passes[need_slot] == '0);
        pass_desc.seg <= s_seg[need_slot];
        pass_desc.bits <= s_bits[need_slot];
        pass_desc.det <= s_det[need_slot];
        pass_desc.start_state <= s_start[need_slot];
        pass_desc.target <= s_target[need_slot];
        pass_desc.iti_taps <= s_iti[need_slot];
        pass_desc.iti_valid <= s_iti_valid[need_slot];
      end

      // Pass end
      if (eng_busy) begin
        done_seen <= done_now;
        for (int t = 0; t < NTRK; t++) begin
          if (pass_rsp[t].done && pass_rsp[t].changed) begin
            changed_any <= 1'b1;
          end
        end
        for (int t = 0; t < NTRK; t++) begin
          if (iti_taps_valid[t]) begin
            s_iti_valid[eng_slot] <= 1'b1;
          end
        end
      end
      if (eng_end) begin
        eng_busy <= 1'b0;
        pass_desc.active <= 1'b0;
        s_passes[eng_slot] <= s_passes[eng_slot] + 1'b1;
        s_round_passes[eng_slot] <= next_round_passes;
        if (round_end) begin
          state[eng_slot] <= SLOT_SEND;
        end
      end else if (idle_cut) begin
        state[idle_cut_slot] <= SLOT_SEND;
      end

      // Send queue
      if (sendq_push) begin
        sendq[sendq_level-(issue_data?1 : 0)] <= sendq_push_slot;
      end
      if (issue_data) begin
        for (int i = 0; i < SLOTS - 1; i++) begin
          sendq[i] <= sendq[i+1];
        end
        if (sendq_push) begin
          sendq[sendq_level-1] <= sendq_push_slot;
        end
      end
      sendq_level <= sendq_level + SENDQ_W'(sendq_push) - SENDQ_W'(issue_data);

      // One-beat queue
      if (one_push) begin
        if (one_merge) begin
          one_q[one_last].count <= one_q[one_last].count + 1'b1;
          one_q[one_last].flags <= one_q[one_last].flags | one_push_flags;
        end else begin
          one_q[one_tail].tag <= one_push_tag;
          one_q[one_tail].count <= COUNT_W'(1);
          one_q[one_tail].flags <= one_push_flags;
          one_tail <= (32'(one_tail) == ONE_DEPTH - 1) ? '0 : one_tail + 1'b1;
        end
      end
      if (issue_one) begin
        one_head <= (32'(one_head) == ONE_DEPTH - 1) ? '0 : one_head + 1'b1;
      end
      one_level <= one_level + (ONE_W + 1)'(one_push && !one_merge) - (ONE_W + 1)'(issue_one);

      // Issue into the ring
      if (issue_data) begin
        ring[ring_wr[RING_W-1:0]].one_beat <= 1'b0;
        ring[ring_wr[RING_W-1:0]].slot <= send_head;
        ring[ring_wr[RING_W-1:0]].beats <= BEATS_W'(s_bits[send_head] >> 3);
        ring[ring_wr[RING_W-1:0]].user <= '{
            count: COUNT_W'(1),
            missing: s_missing[send_head],
            overrun: 1'b0,
            sync_fail: 1'b0,
            aborted: 1'b0,
            cut: s_cut[send_head],
            round: s_round[send_head],
            tag: s_tag[send_head]
        };
        ring_wr <= ring_wr + 1'b1;
        if (s_round[send_head] == '0) begin
          next_tag <= next_tag + 1'b1;
        end
      end else if (issue_one) begin
        ring[ring_wr[RING_W-1:0]].one_beat <= 1'b1;
        ring[ring_wr[RING_W-1:0]].slot <= '0;
        ring[ring_wr[RING_W-1:0]].beats <= BEATS_W'(1);
        ring[ring_wr[RING_W-1:0]].user <= '{
            count: one_q[one_head].count,
            missing: 1'b0,
            overrun: one_q[one_head].flags.overrun,
            sync_fail: one_q[one_head].flags.sync_fail,
            aborted: one_q[one_head].flags.aborted,
            cut: 1'b0,
            round: '0,
            tag: one_q[one_head].tag
        };
        ring_wr <= ring_wr + 1'b1;
        next_tag <= next_tag + one_q[one_head].count;
      end

      // Track pointers
      for (int t = 0; t < NTRK; t++) begin
        if (send_ready[t] && cmd_ptr[t] != ring_wr) begin
          cmd_ptr[t] <= cmd_ptr[t] + 1'b1;
        end
        if (sent[t]) begin
          done_ptr[t] <= done_ptr[t] + 1'b1;
        end
      end

      // Retire and release; one-beat records go out when the sector becomes one-beat
      if (one_push) begin
        stat_valid <= 1'b1;
      end else if (retire) begin
        ring_rd <= ring_rd + 1'b1;
        if (!retire_one_beat) begin
          state[retire_slot] <= SLOT_FREE;
          stat_valid <= (retire_round == '0);
        end
      end

      evt.verdicts <= 2'(count_verdicts());
    end
  end

  function automatic int unsigned count_verdicts();
    int unsigned n = 0;
    for (int t = 0; t < NTRK; t++) begin
      n += int'(verdict[t].valid);
    end
    return n;
  endfunction

  // Datapath parts of the descriptor
  always_ff @(posedge clk) begin
    if (wr_first && any_free) begin
      s_skew[free_slot] <= acq_skew[acq_head_idx];
      s_err[free_slot] <= '0;
      s_sig[free_slot] <= '0;
      s_erasures[free_slot] <= '0;
    end
    if (writer_busy && wr_last && fill_slot_mode) begin
      s_start[fill_slot] <= set.sync.pattern[MEM-1:0];
    end
    if (desc_valid) begin
      for (int t = 0; t < NTRK; t++) begin
        s_target[desc_slot][t] <= eq_desc[t].target;
      end
    end
    if (sum2_valid) begin
      s_err[sum2_slot] <= (sum2_err > SUM_W'({ENERGY_W{1'b1}})) ? '1 : ENERGY_W'(sum2_err);
      s_sig[sum2_slot] <= (sum2_sig > SUM_W'({ENERGY_W{1'b1}})) ? '1 : ENERGY_W'(sum2_sig);
      s_erasures[sum2_slot] <= (sum2_era > ERASE_SUM_W'({POS_W{1'b1}})) ? '1 : POS_W'(sum2_era);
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
      stat.tag <= one_push_tag;
      stat.flags <= {5'd0, one_push_flags.overrun, one_push_flags.sync_fail, one_push_flags.aborted} << 1;
    end else if (retire && !retire_one_beat) begin
      stat.tag <= s_tag[retire_slot];
      stat.flags <= {3'd0, s_missing[retire_slot], 3'd0, s_cut[retire_slot]};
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
    for (int t = 0; t < NTRK; t++) begin
      send[t] = '0;
      send[t].valid = (cmd_ptr[t] != ring_wr);
      send[t].slot = ring[cmd_ptr[t][RING_W-1:0]].slot;
      send[t].one_beat = ring[cmd_ptr[t][RING_W-1:0]].one_beat;
      send[t].beats = ring[cmd_ptr[t][RING_W-1:0]].beats;
      send[t].user = ring[cmd_ptr[t][RING_W-1:0]].user;
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  logic [SLOTS-1:0] in_fill;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) in_fill[s] = (state[s] == SLOT_FILL);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_fill))
  else $error("sol_itc: more than one slot in FILL");

  assert property (@(posedge clk) disable iff (!rst_n)
      acq_push |-> (acq_tail - acq_head) < (ACQ_W + 1)'(ACQ_DEPTH))
  else $error("sol_itc: acquisition queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) sync_evt.valid |-> acq_res != acq_tail)
  else $error("sol_itc: sync outcome without a sector");

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_first |-> !acq_empty && acq_status[acq_head_idx] == ACQ_GOOD && !writer_busy)
  else $error("sol_itc: first data bit without a synchronized sector");

  assert property (@(posedge clk) disable iff (!rst_n)
      one_push && !one_merge |-> 32'(one_level) < ONE_DEPTH)
  else $error("sol_itc: one-beat queue overflow, a sector is lost");

  assert property (@(posedge clk) disable iff (!rst_n)
      sendq_push |-> 32'(sendq_level) < SLOTS || issue_data)
  else $error("sol_itc: send queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start |-> s_round_passes[need_slot] < budget_of(
      need_slot
  ) && 32'(s_passes[need_slot]) < MAX_PASSES)
  else $error("sol_itc: pass past the round budget on slot %0d", need_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_start |-> state[need_slot] inside {SLOT_READY, SLOT_ITER})
  else $error("sol_itc: pass on a slot that does not need one");

  assert property (@(posedge clk) disable iff (!rst_n)
      retire && !retire_one_beat |-> state[retire_slot] == SLOT_SEND)
  else $error("sol_itc: release of a slot outside SEND");

  for (genvar t = 0; t < CFG.TRACKS; t++) begin : g_track_check
    assert property (@(posedge clk) disable iff (!rst_n) sent[t] |-> done_ptr[t] != cmd_ptr[t])
    else $error("sol_itc: track %0d reports a message it never took", t);

    assert property (@(posedge clk) disable iff (!rst_n)
        send[t].valid && !send_ready[t] |=> $stable(
        send[t]
    ))
    else $error("sol_itc: send command of track %0d changed while waiting", t);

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

  function automatic logic [PASS_W-1:0] budget_of(logic [SLOT_W-1:0] s);
    logic [PASS_W-1:0] b = s_det[s].otf_passes;
    if (b == '0) b = PASS_W'(1);
    if (b > PASS_W'(MAX_PASSES)) b = PASS_W'(MAX_PASSES);
    return b;
  endfunction
`endif

endmodule
