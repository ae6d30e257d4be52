// Scheduler and sector buffer handoff testbench

module sol_itc_tb;

  import sol_pkg::*;
  import sol_itc_pkg::*;

  localparam int unsigned NTRK = NTRACKS;
  localparam int unsigned NWIN = NWINDOWS;
  localparam int unsigned MIN_BITS = SUB_BLOCK * ((NWIN - 1) * (NWIN - 1) + 1);
  localparam int unsigned N = (MIN_BITS > 2048) ? ((MIN_BITS + 31) / 32) * 32 : 2048;
  localparam int unsigned BEATS = N / BEAT_LLRS;
  localparam int unsigned WB_DELAY = 4;
  // Leave room for three passes per sector, so that a ready sink sees no cut
  localparam int unsigned SPACING = 3 * (N / NWIN + 250);
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned MAX_TAGS = 256;

  typedef enum int {
    KIND_GOOD,
    KIND_SYNC_FAIL,
    KIND_ACQ_ABORT,
    KIND_FILL_ABORT
  } kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus signals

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

  sol_lane_rd_t [NTRK-1:0][NWIN-1:0] rd, rd_late;
  sol_wb_t [NTRK-1:0][NWIN-1:0] wb;
  sol_out_req_t [NTRK-1:0] out_req;
  sol_out_rsp_t [NTRK-1:0] out_rsp;
  sol_ext_wr_t [NTRK-1:0] ext_wr;
  logic [NTRK-1:0][SLOTS-1:0] dec_valid;

  // ---------------------------------------------------------------------------
  // Units under test

  sol_itc u_itc (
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

  for (genvar t = 0; t < NTRK; t++) begin : g_track
    sol_sbuf u_sbuf (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr        (wr[t]),
        .fill      (fill),
        .pass_cmd  (pass_cmd),
        .geom      (geom),
        .slot_state(slot_state),
        .rd        (rd[t]),
        .rd_late   (rd_late[t]),
        .wb        (wb[t]),
        .pass_rsp  (pass_rsp[t]),
        .out_req   (out_req[t]),
        .out_rsp   (out_rsp[t]),
        .ext_wr    (ext_wr[t]),
        .dec_valid (dec_valid[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Reference values

  function automatic int unsigned mix(int unsigned a);
    a ^= a >> 16;
    a *= 32'h7feb352d;
    a ^= a >> 15;
    a *= 32'h846ca68b;
    a ^= a >> 16;
    return a;
  endfunction

  function automatic int unsigned sample_of(int tag, int t, int pos);
    return mix({8'(tag), 4'(t), 20'(pos)});
  endfunction

  function automatic logic [LLRW-1:0] le_col_of(int tag, int t, int pos, int pass);
    return LLRW'(mix({8'(tag), 4'(t), 16'(pos), 4'(pass)} ^ 32'h5bd1e995));
  endfunction

  function automatic logic [LLRW-1:0] l_out_of(int tag, int t, int pos, int pass);
    return LLRW'(mix({8'(tag), 4'(t), 16'(pos), 4'(pass)} ^ 32'h1b873593));
  endfunction

  function automatic logic [LLRW-1:0] le_dec_of(int tag, int t, int pos, int round);
    return LLRW'(mix({8'(tag), 4'(t), 16'(pos), 4'(round)} ^ 32'hcc9e2d51));
  endfunction

  // Settings that the writer's bank gives each tag
  function automatic sol_set_t settings_of(sol_set_t base, int tag);
    sol_set_t result = base;
    int unsigned bits = mix(32'(tag) ^ 32'h2545f491);
    result.det.llr_scale = 8'(bits);
    result.sync.pattern[MEM-1:0] = MEM'(bits >> 8);
    for (int t = 0; t < NTRK; t++) begin
      result.iti[t].taps = sol_iti_taps_t'({3{mix(bits + 32'(t))}});
      result.iti[t].load = bits[16+t];
      result.iti[t].shift = 4'(bits >> (20 + t));
      result.iti[t].freeze = bits[28+t];
    end
    return result;
  endfunction

  int settings_errors = 0;
  int settings_checks = 0;

  // Check that a pass carries its own sector's settings, however the bank has changed since
  task automatic check_settings();
    sol_set_t want;
    want = settings_of(set, int'(pass_desc.tag));
    settings_checks++;
    if (pass_desc.det.llr_scale !== want.det.llr_scale ||
        pass_desc.start_state !== want.sync.pattern[MEM-1:0]) begin
      settings_errors++;
      if (settings_errors < 10)
        $error("tag %0d pass %0d: detector settings of another sector", pass_desc.tag,
               pass_desc.pass_index);
    end
    for (int t = 0; t < NTRK; t++) begin
      if (pass_desc.iti_ctrl[t].load !== want.iti[t].load ||
          pass_desc.iti_ctrl[t].shift !== want.iti[t].shift ||
          pass_desc.iti_ctrl[t].freeze !== want.iti[t].freeze ||
          (pass_desc.first_pass && pass_desc.iti_taps[t] !== want.iti[t].taps)) begin
        settings_errors++;
        if (settings_errors < 10)
          $error("tag %0d pass %0d track %0d: canceller settings of another sector",
                 pass_desc.tag, pass_desc.pass_index, t);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard state

  int passed = 0;
  int failed = 0;
  kind_e kind_of[MAX_TAGS];
  int last_pass[MAX_TAGS];
  bit stop_early[MAX_TAGS];
  bit stress = 1'b0;
  int sectors_made = 0;
  int next_expected[NTRK];
  int messages[NTRK];
  int cuts_seen = 0;
  int overruns_seen = 0;
  int merged_seen = 0;
  int stats_seen = 0;
  int passes_run = 0;
  int ready_percent = 90;

  // Retry reference: rounds and passes that the rules give for each tag
  localparam int unsigned MAX_ROUNDS = 8;
  bit retry_on = 1'b0;
  bit abort_source = 1'b0;
  int otf_set = 3, round_set = 0, retry_set = 0;
  int fail_until[MAX_TAGS][NTRK];
  int exp_rounds[MAX_TAGS];
  int exp_passes[MAX_TAGS][MAX_ROUNDS];
  int passes_in[MAX_TAGS][MAX_ROUNDS];
  int rounds_sent[NTRK][MAX_TAGS];
  bit dec_full[MAX_TAGS][NTRK][MAX_ROUNDS];
  int data_expected = 0;
  int data_seen = 0;
  int mismatches = 0;
  int retry_rounds_seen = 0;
  int dec_before = 0;

  function automatic void plan_rounds(int tag, bit early);
    int used, budget, round;
    bit any_fail;
    used = (otf_set == 0) ? 1 : (otf_set > 8 ? 8 : otf_set);
    if (early && used > 2) used = 2;
    exp_rounds[tag] = 1;
    exp_passes[tag][0] = used;
    round = 0;
    while (retry_on) begin
      any_fail = 0;
      for (int t = 0; t < NTRK; t++) any_fail |= (round < fail_until[tag][t]);
      if (!any_fail || used >= (retry_set > 8 ? 8 : retry_set)) break;
      budget = (round_set == 0) ? 1 : round_set;
      if (budget > (retry_set > 8 ? 8 : retry_set) - used)
        budget = (retry_set > 8 ? 8 : retry_set) - used;
      used += budget;
      round++;
      exp_passes[tag][round] = budget;
      exp_rounds[tag]++;
    end
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lane stub: check both copies, turn the late copy into write-back

  int stream_entry[2][NTRK][NWIN];
  sol_wb_t wb_pipe[NTRK][NWIN][WB_DELAY];
  int lane_errors = 0;
  int dec_checks = 0;

  task automatic check_entry(int copy, int t, int w, sol_lane_rd_t e, int index);
    int pos;
    bit void_exp;
    int tag;
    int pi;
    pos = int'(SUB_BLOCK * pass_desc.seg * w) + index - int'(SUB_BLOCK);
    void_exp = (pos < 0) || (pos >= int'(pass_desc.bits));
    tag = int'(pass_desc.tag);
    pi = int'(pass_desc.pass_index);
    if (e.head !== (index < int'(SUB_BLOCK)) ||
        e.tail !== (index >= int'(SUB_BLOCK * (pass_desc.seg + 1))) ||
        e.void_pos !== void_exp || e.first_pass !== pass_desc.first_pass) begin
      lane_errors++;
      if (lane_errors < 10)
        $error(
            "copy %0d track %0d lane %0d entry %0d: flags h%0d t%0d v%0d",
            copy,
            t,
            w,
            index,
            e.head,
            e.tail,
            e.void_pos
        );
      return;
    end
    if (void_exp) begin
      if (e.z !== '0 || e.erase !== 1'b0 || e.le_col !== '0 || e.l_out !== '0 || e.le_dec !== '0) begin
        lane_errors++;
        if (lane_errors < 10) $error("void entry carries data");
      end
      return;
    end
    begin
      int unsigned smp = sample_of(tag, t, pos);
      logic [LLRW-1:0] col_exp, out_exp;
      logic [LLRW-1:0] dec_exp;
      int round;
      round = int'(pass_desc.round);
      col_exp = (pi == 0) ? '0 : le_col_of(tag, t, pos, pi - 1);
      dec_exp = (round > 0 && pi > 0 && dec_full[tag][t][round-1]) ?
          le_dec_of(tag, t, pos, round - 1) : '0;
      out_exp = (pi == 0) ? '0 : l_out_of(tag, t, pos, pi - 1);
      if (dec_exp != '0) dec_checks++;

      // Compare four-state so that a read of a never-written word fails
      if (e.z !== EQ_W'(smp) || e.erase !== smp[EQ_W] || e.le_col !== col_exp ||
          e.l_out !== out_exp || e.le_dec !== dec_exp) begin
        lane_errors++;
        if (lane_errors < 10)
          $error(
              "copy %0d track %0d lane %0d pos %0d pass %0d: z %0h/%0h col %0h/%0h out %0h/%0h dec %0h/%0h",
              copy,
              t,
              w,
              pos,
              pi,
              e.z,
              EQ_W'(smp),
              e.le_col,
              col_exp,
              e.l_out,
              out_exp,
              e.le_dec,
              dec_exp
          );
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NTRK; t++)
      for (int w = 0; w < NWIN; w++) for (int d = 0; d < WB_DELAY; d++) wb_pipe[t][w][d] <= '0;
    end else begin
      lane_step();
    end
  end

  task automatic lane_step();
    if (pass_cmd.start) begin
      for (int c = 0; c < 2; c++)
      for (int t = 0; t < NTRK; t++) for (int w = 0; w < NWIN; w++) stream_entry[c][t][w] = 0;
      passes_run++;
      check_settings();
      last_pass[pass_desc.tag] = int'(pass_desc.pass_index);
      if (pass_desc.round < MAX_ROUNDS) passes_in[pass_desc.tag][pass_desc.round]++;
    end
    for (int t = 0; t < NTRK; t++) begin
      for (int w = 0; w < NWIN; w++) begin
        sol_wb_t next;
        if (rd[t][w].valid) begin
          check_entry(0, t, w, rd[t][w], stream_entry[0][t][w]);
          stream_entry[0][t][w]++;
        end
        next = '0;
        if (rd_late[t][w].valid) begin
          int index;
          int pos;
          index = stream_entry[1][t][w];
          pos   = int'(SUB_BLOCK * pass_desc.seg * w) + index - int'(SUB_BLOCK);
          check_entry(1, t, w, rd_late[t][w], index);
          stream_entry[1][t][w]++;
          if (!rd_late[t][w].head && !rd_late[t][w].tail && !rd_late[t][w].void_pos) begin
            next.valid   = 1'b1;
            next.le_col  = le_col_of(pass_desc.tag, t, pos, pass_desc.pass_index);
            next.l_out   = l_out_of(pass_desc.tag, t, pos, pass_desc.pass_index);
            next.changed = !(stop_early[pass_desc.tag] && pass_desc.pass_index >= 1);
          end
        end
        for (int d = WB_DELAY - 1; d > 0; d--) wb_pipe[t][w][d] <= wb_pipe[t][w][d-1];
        wb_pipe[t][w][0] <= next;
      end
    end
  endtask

  always_comb begin
    for (int t = 0; t < NTRK; t++)
    for (int w = 0; w < NWIN; w++) wb[t][w] = rst_n ? wb_pipe[t][w][WB_DELAY-1] : '0;
  end

  // ---------------------------------------------------------------------------
  // Stream stub per track: random ready, beat requests, data check

  logic [NTRK-1:0] busy;
  sol_send_t cmd[NTRK];
  int beat_req[NTRK], beat_rsp[NTRK];
  logic [NTRK-1:0] ready_bit, sink_bit;

  always_comb begin
    for (int t = 0; t < NTRK; t++) send_ready[t] = rst_n && !busy[t] && ready_bit[t];
  end

  task automatic log_message(int t, sol_send_t c);
    int tag = int'(c.user.tag);
    int count = int'(c.user.count);
    bit exp_abort = 0, exp_fail = 0, has_good = 0;
    messages[t]++;
    if (!c.one_beat && c.user.round != 0) begin
      int round = int'(c.user.round);
      check(round == rounds_sent[t][tag] && round < exp_rounds[tag], $sformatf(
            "track %0d: tag %0d round %0d after %0d rounds, %0d expected",
            t,
            tag,
            round,
            rounds_sent[t][tag],
            exp_rounds[tag]
            ));
      check(c.beats == BEATS && !c.user.cut, $sformatf("track %0d: retry message of tag %0d", t, tag
            ));
      check(passes_in[tag][round] == exp_passes[tag][round], $sformatf(
            "tag %0d round %0d ran %0d passes, expected %0d",
            tag,
            round,
            passes_in[tag][round],
            exp_passes[tag][round]
            ));
      rounds_sent[t][tag]++;
      data_seen++;
      if (t == 0) retry_rounds_seen++;
      queue_verdict(t, tag, round);
      return;
    end
    check(tag == next_expected[t] % MAX_TAGS, $sformatf(
          "track %0d: message tag %0d, expected %0d", t, tag, next_expected[t] % MAX_TAGS));
    check(count >= 1, $sformatf("track %0d: message with count 0", t));
    for (int i = 0; i < count; i++) begin
      kind_e k = kind_of[(tag+i)%MAX_TAGS];
      exp_abort |= (k == KIND_ACQ_ABORT || k == KIND_FILL_ABORT);
      exp_fail |= (k == KIND_SYNC_FAIL);
      has_good |= (k == KIND_GOOD);
    end
    if (c.one_beat) begin
      check(
          c.user.aborted == exp_abort && c.user.sync_fail == exp_fail &&
            c.user.overrun == has_good && !c.user.cut,
          $sformatf(
          "track %0d: one-beat tag %0d count %0d flags a%0d s%0d o%0d",
          t,
          tag,
          count,
          c.user.aborted,
          c.user.sync_fail,
          c.user.overrun
          ));
      check(stress || !has_good, $sformatf("track %0d: overrun of tag %0d outside stress", t, tag));
      for (int i = 0; i < count; i++)
        if (kind_of[(tag+i)%MAX_TAGS] == KIND_GOOD) data_expected -= exp_rounds[(tag+i)%MAX_TAGS];
      if (t == 0 && count > 1) merged_seen++;
      if (t == 0 && c.user.overrun) overruns_seen++;
    end else begin
      check(
          count == 1 && kind_of[tag] == KIND_GOOD && !c.user.aborted && !c.user.sync_fail &&
            !c.user.overrun,
          $sformatf("track %0d: data message for tag %0d", t, tag));
      check(c.beats == BEATS, $sformatf("track %0d: %0d beats", t, c.beats));
      check(rounds_sent[t][tag] == 0, $sformatf("track %0d: tag %0d round 0 sent twice", t, tag));
      if (!stress)
        check(passes_in[tag][0] == exp_passes[tag][0], $sformatf(
              "tag %0d round 0 ran %0d passes, expected %0d",
              tag,
              passes_in[tag][0],
              exp_passes[tag][0]
              ));
      rounds_sent[t][tag]++;
      data_seen++;
      queue_verdict(t, tag, 0);
      check(stress || !c.user.cut, $sformatf("track %0d: cut of tag %0d outside stress", t, tag));
      if (t == 0 && c.user.cut) cuts_seen++;
    end
    next_expected[t] += count;
  endtask

  for (genvar t = 0; t < NTRK; t++) begin : g_stream
    logic out_valid_q;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy[t] <= 1'b0;
        sent[t] <= 1'b0;
        out_req[t] <= '0;
        ready_bit[t] <= 1'b0;
        sink_bit[t] <= 1'b0;
        beat_req[t] <= 0;
        beat_rsp[t] <= 0;
      end else begin
        sent[t] <= 1'b0;
        out_req[t] <= '0;
        ready_bit[t] <= ($urandom_range(99) < ready_percent);
        sink_bit[t] <= ($urandom_range(99) < ready_percent);
        if (send[t].valid && send_ready[t]) begin
          busy[t] <= 1'b1;
          cmd[t] <= send[t];
          beat_req[t] <= 0;
          beat_rsp[t] <= 0;
        end else if (busy[t]) begin
          if (cmd[t].one_beat) begin
            if (sink_bit[t]) begin
              log_message(t, cmd[t]);
              sent[t] <= 1'b1;
              busy[t] <= 1'b0;
            end
          end else begin
            if (beat_req[t] < int'(cmd[t].beats) && sink_bit[t]) begin
              out_req[t].valid <= 1'b1;
              out_req[t].slot <= cmd[t].slot;
              out_req[t].beat <= (POS_W - 3)'(beat_req[t]);
              beat_req[t] <= beat_req[t] + 1;
            end
            if (out_rsp[t].valid) begin
              int tag;
              logic [BEAT_LLRS-1:0][LLRW-1:0] beat_data;
              tag = int'(cmd[t].user.tag);
              beat_data = out_rsp[t].data;
              for (int i = 0; i < BEAT_LLRS; i++) begin
                int pos;
                logic [LLRW-1:0] exp_llr;
                pos = BEAT_LLRS * beat_rsp[t] + i;
                exp_llr = l_out_of(tag, t, pos, last_pass[tag]);
                if (beat_data[i] !== exp_llr) begin
                  lane_errors++;
                  if (lane_errors < 10)
                    $error(
                        "track %0d tag %0d pos %0d: sent %0h, written %0h",
                        t,
                        tag,
                        pos,
                        beat_data[i],
                        exp_llr
                    );
                end
              end
              beat_rsp[t] <= beat_rsp[t] + 1;
              if (beat_rsp[t] + 1 == int'(cmd[t].beats)) begin
                log_message(t, cmd[t]);
                sent[t] <= 1'b1;
                busy[t] <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics and verdict inputs

  always @(posedge clk) begin
    if (stat_valid) stats_seen++;
  end

  always_comb begin
    iti_taps = '0;
    iti_taps_valid = '0;
  end

  always @(posedge clk) begin
    if (rst_n && evt.mismatch) mismatches++;
  end

  // Check the slot rule at every first data bit: a free slot, else the oldest waiting one
  int wait_takes = 0;
  bit first_q = 1'b0;
  bit room_q, from_wait_q;
  int oldest_wait_q;
  int alloc_order[SLOTS];
  int allocations = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      for (int s = 0; s < SLOTS; s++) alloc_order[s] = 0;
    end else begin
      if (first_q) begin
        check(fill.valid == room_q, $sformatf("slot taken %0d with room %0d at a first data bit",
                                              fill.valid, room_q));
        if (from_wait_q) begin
          wait_takes++;
          check(fill.valid && int'(fill.slot) == oldest_wait_q, $sformatf(
                "new sector took slot %0d, oldest waiting slot is %0d", fill.slot, oldest_wait_q));
        end
        if (fill.valid) alloc_order[fill.slot] = ++allocations;
      end
      first_q <= wr[0].valid && wr[0].first;
      if (wr[0].valid && wr[0].first) begin
        bit any_free, any_wait;
        int oldest;
        any_free = 1'b0;
        any_wait = 1'b0;
        oldest = -1;
        for (int s = 0; s < SLOTS; s++) begin
          any_free |= (slot_state[s] == SLOT_FREE);
          if (slot_state[s] == SLOT_WAIT) begin
            any_wait = 1;
            if (oldest < 0 || alloc_order[s] < alloc_order[oldest]) oldest = s;
          end
        end
        room_q <= any_free || any_wait;
        from_wait_q <= !any_free && any_wait;
        oldest_wait_q <= oldest;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decoder stub: one verdict per message and track, full-length when it fails

  localparam int unsigned VERDICT_DELAY = 40;

  typedef struct {
    int tag;
    int round;
    bit fail;
  } verdict_job_t;

  verdict_job_t verdict_jobs[NTRK][$];
  bit verdict_hold = 1'b0;
  bit verdict_busy[NTRK];
  verdict_job_t verdict_now[NTRK];
  int verdict_wait[NTRK];
  int verdict_beat[NTRK];
  int verdict_slot[NTRK];

  function automatic void queue_verdict(int t, int tag, int round);
    verdict_job_t job;
    if (!retry_on) return;
    job.tag   = tag;
    job.round = round;
    job.fail  = (round < fail_until[tag][t]);
    verdict_jobs[t].push_back(job);
  endfunction

  // Find the slot that a verdict belongs to, as the stream does, or -1
  function automatic int slot_of(int tag, int round);
    for (int s = 0; s < SLOTS; s++)
    if ((slot_state[s] == SLOT_SEND || slot_state[s] == SLOT_WAIT) &&
        int'(slot_tag[s]) == tag && int'(slot_round[s]) == round)
      return s;
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict <= '0;
      ext_wr  <= '0;
      for (int t = 0; t < NTRK; t++) begin
        verdict_jobs[t].delete();
        verdict_busy[t] = 1'b0;
        verdict_wait[t] = 0;
      end
    end else begin
      for (int t = 0; t < NTRK; t++) begin
        verdict[t] <= '0;
        ext_wr[t]  <= '0;
        if (!verdict_busy[t] && verdict_jobs[t].size() > 0 && !verdict_hold) begin
          if (verdict_wait[t] < int'(VERDICT_DELAY) + 7 * t) begin
            verdict_wait[t]++;
          end else begin
            verdict_wait[t] = 0;
            verdict_now[t]  = verdict_jobs[t].pop_front();
            verdict_busy[t] = 1'b1;
            verdict_beat[t] = 0;
            verdict_slot[t] = slot_of(verdict_now[t].tag, verdict_now[t].round);
          end
        end
        if (verdict_busy[t]) begin
          int beats;
          bit last;
          beats = verdict_now[t].fail ? int'(BEATS) : 1;
          last  = (verdict_beat[t] == beats - 1);
          if (verdict_now[t].fail && verdict_slot[t] >= 0) begin
            logic [BEAT_LLRS-1:0][LLRW-1:0] data;
            for (int i = 0; i < BEAT_LLRS; i++)
            data[i] = le_dec_of(verdict_now[t].tag, t, BEAT_LLRS * verdict_beat[t] + i,
                                verdict_now[t].round);
            ext_wr[t].valid <= 1'b1;
            ext_wr[t].data  <= data;
            ext_wr[t].last  <= last;
            ext_wr[t].slot  <= SLOT_W'(verdict_slot[t]);
          end
          if (last) begin
            verdict[t].valid <= 1'b1;
            verdict[t].tag   <= TAG_W'(verdict_now[t].tag);
            verdict[t].round <= ROUND_W'(verdict_now[t].round);
            verdict[t].pass  <= !verdict_now[t].fail;
            verdict[t].full  <= verdict_now[t].fail;
            if (verdict_now[t].fail && verdict_slot[t] >= 0)
              dec_full[verdict_now[t].tag][t][verdict_now[t].round] = 1'b1;
            verdict_busy[t] = 1'b0;
          end
          verdict_beat[t]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sector source: formatter, sync outcome and equalizer writer

  int next_fail[NTRK];

  task automatic idle(int clocks);
    repeat (clocks) begin
      if (abort_source) return;
      @(posedge clk);
    end
  endtask

  task automatic set_budget(int otf, bit retry, int round, int total);
    otf_set = otf;
    retry_on = retry;
    round_set = round;
    retry_set = total;
    set.det.otf_passes = PASS_W'(otf);
    set.det.retry_enable = retry;
    set.det.retry_round = PASS_W'(round);
    set.det.retry_passes = PASS_W'(total);
  endtask

  task automatic sector(kind_e kind, int gap, bit early);
    int tag = sectors_made % MAX_TAGS;
    if (abort_source) return;
    kind_of[tag] = kind;
    stop_early[tag] = early;
    last_pass[tag] = 0;
    for (int t = 0; t < NTRK; t++) begin
      fail_until[tag][t]  = next_fail[t];
      rounds_sent[t][tag] = 0;
      for (int r = 0; r < MAX_ROUNDS; r++) dec_full[tag][t][r] = 1'b0;
    end
    for (int r = 0; r < MAX_ROUNDS; r++) passes_in[tag][r] = 0;
    plan_rounds(tag, early);
    if (kind == KIND_GOOD) data_expected += exp_rounds[tag] * NTRK;
    sectors_made++;

    // Change the bank while older sectors still iterate
    set = settings_of(set, tag);
    sector_pulse <= 1'b1;
    @(posedge clk);
    sector_pulse <= 1'b0;
    idle(20);
    sync_evt <= '0;
    sync_evt.valid <= 1'b1;
    sync_evt.sync_fail <= (kind == KIND_SYNC_FAIL);
    sync_evt.aborted <= (kind == KIND_ACQ_ABORT);
    sync_evt.skew[0] <= SKEW_W'(tag);
    @(posedge clk);
    sync_evt <= '0;
    if (kind == KIND_GOOD || kind == KIND_FILL_ABORT) begin
      idle(20);
      for (int c = 0; c < int'(N / LANES); c++) begin
        if (abort_source) break;
        if (kind == KIND_FILL_ABORT && c == int'(N / LANES) / 2) begin
          for (int t = 0; t < NTRK; t++) begin
            wr[t] <= '0;
            wr[t].aborted <= 1'b1;
          end
          @(posedge clk);
          break;
        end
        for (int t = 0; t < NTRK; t++) begin
          wr[t] <= '0;
          wr[t].valid <= 1'b1;
          wr[t].first <= (c == 0);
          wr[t].last <= (c == int'(N / LANES) - 1);
          for (int i = 0; i < LANES; i++) begin
            int unsigned smp = sample_of(tag, t, LANES * c + i);
            wr[t].z[i] <= EQ_W'(smp);
            wr[t].erase[i] <= smp[EQ_W];
          end
          eq_desc[t] <= '0;
          if (c == int'(N / LANES) - 1) begin
            eq_desc[t].valid <= 1'b1;
            eq_desc[t].err_energy <= 32'(100 + t);
            eq_desc[t].sig_energy <= 32'(5000 + t);
            eq_desc[t].erasures <= POS_W'(t);
          end
        end
        @(posedge clk);
        // Leave a gap now and then, as the equalizer does at 3.75 bits per clock
        if (c % 16 == 15) begin
          for (int t = 0; t < NTRK; t++) begin
            wr[t] <= '0;
            eq_desc[t] <= '0;
          end
          @(posedge clk);
        end
      end
      for (int t = 0; t < NTRK; t++) begin
        wr[t] <= '0;
        eq_desc[t] <= '0;
      end
    end
    idle(gap);
  endtask

  task automatic drain(string name, int limit);
    int waited = 0;
    while (waited < limit) begin
      bit done = 1;
      for (int t = 0; t < NTRK; t++) if (next_expected[t] != sectors_made) done = 0;
      if (retry_on && data_seen != data_expected) done = 0;
      for (int s = 0; s < SLOTS; s++) if (retry_on && slot_state[s] != SLOT_FREE) done = 0;
      if (done) break;
      @(posedge clk);
      waited++;
    end
    // Let the last release and its record come through
    idle(20);
    for (int t = 0; t < NTRK; t++)
      check(next_expected[t] == sectors_made, $sformatf(
            "%s: track %0d accounted for %0d of %0d tags", name, t, next_expected[t], sectors_made
            ));
    check(lane_errors == 0, $sformatf("%s: %0d data errors", name, lane_errors));
    check(settings_errors == 0, $sformatf("%s: %0d passes with foreign settings", name,
                                          settings_errors));
    if (retry_on)
      check(data_seen == data_expected, $sformatf(
            "%s: %0d data messages of %0d expected", name, data_seen, data_expected));
    for (int s = 0; s < SLOTS; s++)
      check(slot_state[s] == SLOT_FREE, $sformatf("%s: slot %0d not released", name, s));
    $display("[%0t] %s: %0d sectors, %0d passes, %0d cuts, %0d overruns, %0d merged, %0d records",
             $time, name, sectors_made, passes_run, cuts_seen, overruns_seen, merged_seen,
             stats_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  initial begin
    sector_pulse = 1'b0;
    read_gate = 1'b1;
    sync_evt = '0;
    wr = '0;
    eq_desc = '0;
    set = '0;
    set.det.sector_bits = POS_W'(N);
    set_budget(3, 0, 0, 0);
    for (int t = 0; t < NTRK; t++) next_fail[t] = 0;
    set.sync.pattern = 16'h069D;
    for (int t = 0; t < NTRK; t++) next_expected[t] = 0;
    $display("itc handoff test: TRACKS %0d WINDOWS %0d LLR_W %0d, sector of %0d bits", NTRK, NWIN,
             LLRW, N);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("[%0t] spaced sectors, three passes and one early stop", $time);
    for (int i = 0; i < 5; i++) sector(KIND_GOOD, SPACING, i == 2);
    drain("spaced", 30000);
    check(cuts_seen == 0 && overruns_seen == 0, "cut or overrun with a ready sink");
    check(passes_run == 14, $sformatf("%0d passes, expected 14 with one early stop", passes_run));
    set_budget(2, 0, 0, 0);
    check(stats_seen == sectors_made, $sformatf(
          "%0d records for %0d sectors", stats_seen, sectors_made));

    $display("[%0t] abort in FILL and sync failures", $time);
    sector(KIND_GOOD, 50, 0);
    sector(KIND_FILL_ABORT, 50, 0);
    sector(KIND_SYNC_FAIL, 50, 0);
    sector(KIND_ACQ_ABORT, 50, 0);
    sector(KIND_GOOD, 50, 0);
    drain("abort and sync failure", 20000);
    check(stats_seen == sectors_made, $sformatf(
          "%0d records for %0d sectors", stats_seen, sectors_made));

    $display("[%0t] one-beat merging under a stalled sink", $time);
    stress = 1'b1;
    ready_percent = 0;
    sector(KIND_GOOD, 20, 0);
    for (int i = 0; i < 10; i++) sector(i % 3 == 0 ? KIND_ACQ_ABORT : KIND_SYNC_FAIL, 20, 0);
    idle(2000);
    ready_percent = 50;
    drain("merging", 50000);
    check(merged_seen > 0, "no message was merged");

    $display("[%0t] overrun and cuts under a stalled sink", $time);
    merged_seen   = 0;
    ready_percent = 0;
    for (int i = 0; i < 8; i++) sector(KIND_GOOD, 10, 0);
    ready_percent = 70;
    drain("overrun", 100000);
    check(overruns_seen > 0, "no overrun");
    check(cuts_seen > 0, "no cut");

    check(mismatches == 0, $sformatf("%0d mismatches with retry off", mismatches));

    $display("[%0t] retry: older sector fails, younger passes", $time);
    stress = 1'b0;
    ready_percent = 90;
    merged_seen = 0;
    set_budget(2, 1, 2, 6);
    data_expected = 0;
    data_seen = 0;
    for (int t = 0; t < NTRK; t++) next_fail[t] = 1;
    sector(KIND_GOOD, 50, 0);
    for (int t = 0; t < NTRK; t++) next_fail[t] = 0;
    sector(KIND_GOOD, 50, 0);
    drain("retry older", 60000);
    check(retry_rounds_seen == 1, $sformatf("%0d retry rounds, expected 1", retry_rounds_seen));
    check(dec_checks > 0, "retry round read no decoder values");
    $display("[%0t] retry older: %0d decoder values checked", $time, dec_checks);

    $display("[%0t] retry: track 0 fails in full, the others pass in one beat", $time);
    retry_rounds_seen = 0;
    dec_before = dec_checks;
    next_fail[0] = 1;
    sector(KIND_GOOD, 50, 0);
    next_fail[0] = 0;
    drain("retry mixed", 60000);
    check(retry_rounds_seen == 1, $sformatf("%0d retry rounds, expected 1", retry_rounds_seen));
    check(dec_checks > dec_before, "mixed retry round read no decoder values");
    $display("[%0t] retry mixed: %0d decoder values checked", $time, dec_checks - dec_before);

    $display("[%0t] retry: every verdict fails, R 4 against 5 passes left", $time);
    retry_rounds_seen = 0;
    set_budget(2, 1, 4, 7);
    for (int t = 0; t < NTRK; t++) next_fail[t] = MAX_ROUNDS;
    sector(KIND_GOOD, 50, 0);
    for (int t = 0; t < NTRK; t++) next_fail[t] = 0;
    drain("retry budget", 80000);
    check(retry_rounds_seen == 2, $sformatf("%0d retry rounds, expected 2", retry_rounds_seen));
    check(mismatches == 0, $sformatf("%0d mismatches on matched verdicts", mismatches));

    $display("[%0t] verdict that matches no slot", $time);
    begin
      verdict_job_t job;
      job.tag   = (sectors_made + 100) % MAX_TAGS;
      job.round = 5;
      job.fail  = 1'b1;
      verdict_jobs[0].push_back(job);
    end
    idle(int'(VERDICT_DELAY) + int'(BEATS) + 50);
    check(mismatches == 1, $sformatf("%0d mismatches, expected 1", mismatches));
    for (int s = 0; s < SLOTS; s++)
    check(slot_state[s] == SLOT_FREE, $sformatf("slot %0d taken by a stray verdict", s));

    $display("[%0t] retry on under a slow sink: new sectors take waiting slots", $time);
    stress = 1'b1;
    data_expected = 0;
    data_seen = 0;
    set_budget(2, 1, 2, 6);
    // Send the oldest sector through the third one's FILL, so that it waits only afterwards
    for (int round = 0; round < 3; round++) begin
      ready_percent = 24 + 2 * round;
      verdict_hold  = 1'b1;
      for (int i = 0; i < 4; i++) sector(KIND_GOOD, N / 8 + 44 + 25 * round, 0);
      verdict_hold  = 1'b0;
      ready_percent = 90;
      idle(3000);
    end

    // Hold two sectors in SEND through a third one's FILL, so that both wait when the fourth comes
    verdict_hold  = 1'b1;
    ready_percent = 0;
    sector(KIND_GOOD, 3 * N / 4, 0);
    sector(KIND_GOOD, 3 * N / 4, 0);
    sector(KIND_GOOD, 0, 0);
    ready_percent = 100;
    idle(2 * int'(BEATS) + 100);
    sector(KIND_GOOD, 100, 0);
    verdict_hold  = 1'b0;
    ready_percent = 90;
    drain("waiting slots", 200000);
    check(wait_takes > 0, "no sector found only a waiting slot");
    $display("[%0t] waiting slots: %0d sectors took a waiting slot", $time, wait_takes);
    stress = 1'b0;

    $display("[%0t] reset in mid-traffic, sector pulse right after it", $time);
    ready_percent = 30;
    fork
      begin
        for (int i = 0; i < 4; i++) sector(KIND_GOOD, 10, 0);
      end
      begin
        idle(int'(N / LANES) * 2 + 300);
        abort_source = 1'b1;
      end
    join
    begin
      int busy_slots;
      busy_slots = 0;
      for (int s = 0; s < SLOTS; s++) busy_slots += int'(slot_state[s] != SLOT_FREE);
      check(busy_slots > 0, "reset came with every slot free");
      $display("[%0t] reset with %0d slots in use", $time, busy_slots);
    end
    rst_n <= 1'b0;
    sector_pulse <= 1'b0;
    sync_evt <= '0;
    wr <= '0;
    eq_desc <= '0;
    repeat (3) @(posedge clk);
    sectors_made = 0;
    data_expected = 0;
    data_seen = 0;
    for (int t = 0; t < NTRK; t++) next_expected[t] = 0;
    abort_source  = 1'b0;
    ready_percent = 90;
    rst_n <= 1'b1;
    // The task raises the pulse for the first clock edge after reset
    sector(KIND_GOOD, 50, 0);
    sector(KIND_SYNC_FAIL, 50, 0);
    sector(KIND_GOOD, 50, 0);
    drain("after reset", 60000);

    $display("[%0t] settings of %0d passes checked against their own sectors", $time,
             settings_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "itc handoff test failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: test hung");
  end

endmodule
