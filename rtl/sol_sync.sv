// Sync mark search and deskew

module sol_sync #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type bits_t = sol_pkg::sol_bits_t,
    parameter type set_t = sol_pkg::sol_sync_set_t,
    parameter type aligned_t = sol_pkg::sol_aligned_t,
    parameter type evt_t = sol_pkg::sol_sync_evt_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  bits_t                         bits            [CFG.READERS],
    input  set_t                          set_bank        [          2],
    input  logic     [sol_pkg::POS_W-1:0] sector_bits_bank[          2],
    input  logic                          skew_clear,
    output aligned_t                      out,
    output evt_t                          evt
);

  import sol_pkg::*;

  localparam int unsigned READERS = CFG.READERS;
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned ENTRY_W = Y_W + 1;
  // Hold a placed start 66 bits before the reference, the deadline of 64 + BEST_WINDOW bits, the
  // resolution latency and two bits of count disagreement
  localparam int unsigned RING_BITS = 168;
  localparam int unsigned RING_W = $clog2(RING_BITS);
  localparam int unsigned OCC_W = RING_W + 2;
  // Read a found reader's phase from 8 decisions that end 2 bits before its first candidate
  localparam int unsigned TAIL_BITS = 8;
  localparam int unsigned TAIL_GAP = 1;
  localparam int unsigned TAIL_ERRORS = 1;
  localparam int unsigned TAIL_SPAN = SYNC_W + TAIL_GAP + TAIL_BITS;
  localparam int unsigned HIST_W = TAIL_SPAN - 1;
  localparam int unsigned EHIST_W = SYNC_W - 1;
  localparam int unsigned DIST_W = $clog2(SYNC_W + 1);
  localparam int unsigned SETTING_W = 10;  // open and window fields of sol_sync_set_t
  localparam int unsigned THRESHOLD_MAX = 2;
  localparam int unsigned APOS_W = 12;
  localparam int unsigned OWED_W = POS_W + 1;
  localparam int unsigned CALC_W = OWED_W + 1;
  // Allow one bit beyond the 64-bit reader spread, because positions of two readers can still be
  // one bit apart after their count offsets are taken out.
  localparam int unsigned SKEW_LIMIT = 65;
  localparam int unsigned BEST_WINDOW = 3;
  // Allow a bit of count disagreement in the stored skew and another in the sector
  localparam int unsigned JUDGE_SLACK = 2;
  localparam int unsigned PRE_BITS = 8;
  localparam int unsigned POST_BITS = 8;
  localparam int unsigned PHASE_BITS = 8;
  localparam int unsigned PERIOD = 4;
  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam int unsigned EXTRA_WORDS = (PRE_BITS + POST_BITS) / LANES;
  // Report a found sector with word 4, because that word makes the equalizer emit the first
  // data word and the scheduler must hear of the sector before the writer does.
  localparam int unsigned REPORT_WORD = 4;
  localparam int unsigned GAP_CLOCKS = 16;
  localparam int unsigned GAP_W = $clog2(GAP_CLOCKS + 1);
  localparam int unsigned WORD_W = POS_W;
  localparam logic [APOS_W-1:0] APOS_MAX = '1;

  typedef logic [APOS_W-1:0] apos_t;
  typedef logic [LANE_COUNT_W-1:0] lane_t;
  typedef logic signed [CALC_W-1:0] calc_t;

  // Search state of one reader after one clock
  typedef struct packed {
    logic [SETTING_W-1:0] skip;
    apos_t                pos;
    logic [HIST_W-1:0]    hist;
    logic [EHIST_W-1:0]   ehist;
    logic                 seen;
    logic                 found;
    apos_t                mark;
    logic [DIST_W-1:0]    distance;
    apos_t                window_end;
    logic [OWED_W-1:0]    owed;
    lane_t                first_lane;
    lane_t                length;
    logic [PHASE_W-1:0]   phase;
    logic                 phased;
    logic [PHASE_W-1:0]   tail_phase;
    logic                 tail_phased;
  } scan_t;

  // Input register
  bits_t bits_q[READERS];

  // Search context
  logic a_active;
  logic a_bank;
  logic [READERS-1:0] a_started;
  logic [SETTING_W-1:0] a_skip[READERS];
  apos_t a_pos[READERS];
  logic [HIST_W-1:0] a_hist[READERS];
  logic [EHIST_W-1:0] a_ehist[READERS];
  logic [PHASE_W-1:0] a_phase[READERS];
  logic [READERS-1:0] a_phased;
  logic [PHASE_W-1:0] a_tail_phase[READERS];
  logic [READERS-1:0] a_tail_phased;
  logic [READERS-1:0] a_seen;
  logic [READERS-1:0] a_found;
  apos_t a_mark[READERS];
  logic [DIST_W-1:0] a_dist[READERS];
  apos_t a_window_end[READERS];
  logic [READERS-1:0] a_no_estimate;
  logic [OWED_W-1:0] a_owed[READERS];
  apos_t a_first[READERS];
  logic a_stage1;
  logic a_stage2;
  logic a_stage3;
  logic a_resolved;
  logic [READERS-1:0] a_missing;
  logic [READERS-1:0] a_fix;
  logic [READERS-1:0][SKEW_W-1:0] a_skew;
  logic signed [SKEW_W-1:0] a_offset[READERS];

  // Resolution pipeline
  apos_t res_limit[READERS];
  logic [READER_W-1:0] res_earliest;
  logic res_any;
  logic [READERS-1:0] res_found;
  logic [READERS-1:0] res_judged;
  logic [READERS-1:0] res_fix;
  logic [READERS-1:0] res_far;
  logic [READER_W-1:0] res_ref;
  logic res_check;
  apos_t reference_mark;
  logic [PHASE_W-1:0] reference_phase;
  logic reference_phased;
  calc_t reference_origin;
  calc_t res_lead[READERS];
  logic [DIST_W-1:0] res_dist[READERS];
  calc_t res_implied[READERS];
  apos_t res_mark[READERS];
  logic [PHASE_W-1:0] res_phase[READERS];
  logic [READERS-1:0] res_phased;

  // Delivery context
  logic d_active;
  logic d_bank;
  logic d_popped;
  logic d_reported;
  logic [WORD_W-1:0] d_word;
  logic [WORD_W-1:0] d_quarter;
  logic [RING_W-1:0] d_rd[READERS];
  logic [OCC_W-1:0] d_occ[READERS];
  logic [OWED_W-1:0] d_owed[READERS];
  logic [READERS-1:0] d_missing;
  logic [READERS-1:0] d_fix;
  logic [READERS-1:0] d_no_estimate;
  logic [READERS-1:0][SKEW_W-1:0] d_skew;
  logic [GAP_W-1:0] gap;

  // Stored skews
  logic signed [SKEW_W-1:0] stored_skew[READERS];
  logic [READERS-1:0] stored_valid;

  // Event queue
  logic pend_valid;
  evt_t pend;

  // Per-reader marker view
  lane_t count[READERS];
  logic [READERS-1:0] has_start;
  logic [READERS-1:0] has_fall;
  lane_t start_lane[READERS];
  lane_t fall_lane[READERS];
  logic [READERS-1:0] a_fall_kill;
  logic [READERS-1:0] a_restart_kill;
  logic [READERS-1:0] d_fall_kill;
  logic [READERS-1:0] d_start_kill;
  lane_t d_writes[READERS];

  // Per-reader scan and ring
  scan_t scan[READERS];
  lane_t wr_count[READERS];
  logic [LANES-1:0][ENTRY_W-1:0] wr_data[READERS];
  logic [LANES-1:0][ENTRY_W-1:0] rd_data[READERS];
  logic [RING_W-1:0] wr_idx_next[READERS];
  logic [OCC_W-1:0] d_occ_next[READERS];
  logic [READERS-1:0] d_overflow;
  logic [READERS-1:0] a_overflow;
  logic [READERS-1:0] mark_kept;
  logic [READERS-1:0] reached;
  logic [OCC_W-1:0] handover_occ[READERS];
  logic [RING_W-1:0] handover_rd[READERS];

  // Global decisions
  logic a_marker_kill;
  logic a_kill;
  logic d_kill;
  logic start_bank;
  logic [SETTING_W-1:0] open_new;
  apos_t limit_now[READERS];
  apos_t deadline_now[READERS];
  calc_t implied_now[READERS];
  logic [READER_W-1:0] ref_now;
  logic check_now;
  apos_t lead_mark;
  logic [PHASE_W-1:0] lead_phase;
  logic lead_phased;
  calc_t lead_origin;
  calc_t lead_now[READERS];
  calc_t pair_lead[READERS][READERS];
  calc_t net_min;
  apos_t min_now;
  logic [READER_W-1:0] earliest_now;
  logic any_now;
  logic resolve;
  logic fail;
  logic handover;
  logic pop_ready;
  logic pop;
  logic final_pop;
  logic [READERS-1:0] derived_found;
  logic [READERS-1:0] a_keep;
  logic [READERS-1:0] found_next;
  logic first_mark;
  calc_t bit_count[READERS];
  logic signed [SKEW_W-1:0] count_offset[READERS];
  apos_t stage2_mark[READERS];
  logic [READERS-1:0] stage2_fix;
  logic [READERS-1:0] stage2_far;
  logic [READERS-1:0][SKEW_W-1:0] stage3_skew;
  logic signed [SKEW_W-1:0] stage3_net[READERS];
  calc_t measured[READERS];
  logic [OWED_W-1:0] stage3_owed[READERS];
  logic d_evt_valid;
  logic a_evt_valid;
  evt_t d_evt;
  evt_t a_evt;

  logic [SETTING_W-1:0] window;
  logic [SYNC_W-1:0] pattern;
  logic [1:0] threshold;
  assign window = set_bank[a_bank].window;
  assign pattern = set_bank[a_bank].pattern;
  assign threshold = (set_bank[a_bank].threshold > 2'(THRESHOLD_MAX)) ? 2'(THRESHOLD_MAX) :
      set_bank[a_bank].threshold;

  // Pop when every ring holds the next word
  always_comb begin
    pop_ready = d_active;
    for (int r = 0; r < READERS; r++) begin
      if (d_occ[r] < OCC_W'(LANES)) pop_ready = 1'b0;
    end
  end

  function automatic lane_t lane_min(input lane_t a, input logic [OWED_W-1:0] b);
    if (OWED_W'(a) < b) return a;
    return lane_t'(b);
  endfunction

  function automatic logic [RING_W-1:0] ring_back(input logic [RING_W-1:0] index,
                                                  input logic [OCC_W-1:0] distance);
    logic [OCC_W:0] wide;
    wide = (OCC_W + 1)'(index) + (OCC_W + 1)'(RING_BITS) - (OCC_W + 1)'(distance);
    if (wide >= (OCC_W + 1)'(RING_BITS)) wide = wide - (OCC_W + 1)'(RING_BITS);
    return RING_W'(wide);
  endfunction

  function automatic logic [RING_W-1:0] ring_step(input logic [RING_W-1:0] index);
    logic [RING_W:0] wide;
    wide = (RING_W + 1)'(index) + (RING_W + 1)'(LANES);
    if (wide >= (RING_W + 1)'(RING_BITS)) wide = wide - (RING_W + 1)'(RING_BITS);
    return RING_W'(wide);
  endfunction

  // Read the 2T phase from the decisions at positions 0 to 7, the newest in bit 0
  function automatic logic [PHASE_W:0] preamble_phase(input logic [PHASE_BITS-1:0] recent);
    logic [PHASE_W:0] result;
    result = '0;
    for (int phase = 0; phase < PERIOD; phase++) begin
      logic [PHASE_BITS-1:0] expected;
      for (int k = 0; k < PHASE_BITS; k++) begin
        expected[k] = ((PHASE_BITS - 1 - k + phase) % PERIOD) < PERIOD / 2;
      end
      if (recent == expected) result = {1'b1, PHASE_W'(phase)};
    end
    return result;
  endfunction

  // Read the 2T phase from the decisions before a first candidate, the newest in bit 0
  function automatic logic [PHASE_W:0] tail_phase(input logic [TAIL_BITS-1:0] recent,
                                                  input apos_t first);
    logic [PHASE_W:0] result;
    result = '0;
    for (int phase = 0; phase < PERIOD; phase++) begin
      logic [TAIL_BITS-1:0] expected;
      for (int k = 0; k < TAIL_BITS; k++) begin
        expected[k] = ((int'(first[PHASE_W-1:0]) + phase + PERIOD * TAIL_SPAN -
                        (SYNC_W + TAIL_GAP + 1 + k)) % PERIOD) < PERIOD / 2;
      end
      if ($countones(recent ^ expected) <= TAIL_ERRORS) result = {1'b1, PHASE_W'(phase)};
    end
    if (first < apos_t'(TAIL_SPAN)) result = '0;
    return result;
  endfunction

  // Skip the open region, write and search the rest of one reader's lanes
  function automatic scan_t scan_lanes(
      input lane_t lanes, input lane_t low, input scan_t init, input logic resolved,
      input logic frozen, input logic [LANES-1:0] dec, input logic [LANES-1:0] erase,
      input logic [SETTING_W-1:0] close,
      input logic [SYNC_W-1:0] mark_pattern, input logic [1:0] limit);
    scan_t result;
    lane_t avail;
    lane_t skipped;
    lane_t rest;
    logic [HIST_W+LANES-1:0] history;
    logic [EHIST_W+LANES-1:0] erased;
    logic [SYNC_W-1:0] candidate;
    logic clean;
    apos_t mark;
    logic [DIST_W-1:0] distance;
    int lane;
    result = init;
    avail = lanes - low;
    skipped = (init.skip < SETTING_W'(avail)) ? lane_t'(init.skip) : avail;
    result.skip = init.skip - SETTING_W'(skipped);
    result.first_lane = low + skipped;
    rest = lanes - result.first_lane;
    result.length = resolved ? lane_min(rest, init.owed) : rest;
    if (resolved) result.owed = init.owed - OWED_W'(result.length);
    history = {init.hist, LANES'(0)};
    erased = {init.ehist, LANES'(0)};
    // The scanned lanes end at or below the clock's bit count, which is at most LANES, so neither
    // the guard on dec nor the shift below ever drops a bit. They keep every read inside its vector.
    for (int j = 0; j < LANES; j++) begin
      if (j < int'(result.length)) begin
        lane = int'(result.first_lane) + j;
        history[LANES-1-j] = (lane < LANES) ? dec[lane] : 1'b0;
        erased[LANES-1-j] = (lane < LANES) ? erase[lane] : 1'b0;
        candidate = history[LANES-1-j+SYNC_W-1-:SYNC_W];
        clean = erased[LANES-1-j+SYNC_W-1-:SYNC_W] == '0;
        distance = DIST_W'($countones(candidate ^ mark_pattern));
        mark = init.pos + apos_t'(j + 1);
        if (!result.found && !frozen && !resolved && mark >= apos_t'(SYNC_W) &&
            mark <= apos_t'(close)) begin
          // Open the best-match window at the first acceptable candidate, passing over flagged bits
          if (!result.seen && clean && distance <= DIST_W'(limit)) begin
            result.seen  = 1'b1;
            result.mark  = mark;
            result.distance = distance;
            result.window_end = mark + apos_t'(BEST_WINDOW);
            {result.tail_phased, result.tail_phase} =
                tail_phase(history[LANES-1-j+TAIL_SPAN-1-:TAIL_BITS], mark);
          end else if (result.seen && clean && distance < result.distance) begin
            result.mark = mark;
            result.distance = distance;
          end
          if (result.seen && (mark >= result.window_end || mark >= apos_t'(close))) begin
            result.found = 1'b1;
          end
        end
        if (mark == apos_t'(PHASE_BITS)) begin
          {result.phased, result.phase} = preamble_phase(candidate[PHASE_BITS-1:0]);
        end
      end
    end
    result.hist = HIST_W'(history >> (lane_t'(LANES) - result.length));
    result.ehist = EHIST_W'(erased >> (lane_t'(LANES) - result.length));
    if (APOS_MAX - init.pos < apos_t'(result.length)) result.pos = APOS_MAX;
    else result.pos = init.pos + apos_t'(result.length);
    return result;
  endfunction

  // Find markers and the sectors they end
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      count[r] = (bits_q[r].count > 3'(LANES)) ? lane_t'(LANES) : lane_t'(bits_q[r].count);
      has_start[r] = 1'b0;
      has_fall[r] = 1'b0;
      start_lane[r] = count[r];
      fall_lane[r] = count[r];
      for (int i = LANES - 1; i >= 0; i--) begin
        if (i < int'(count[r]) && bits_q[r].start[i]) begin
          has_start[r]  = 1'b1;
          start_lane[r] = lane_t'(i);
        end
        if (i < int'(count[r]) && bits_q[r].fall[i]) begin
          has_fall[r]  = 1'b1;
          fall_lane[r] = lane_t'(i);
        end
      end
      // A fall is taken no later than the start lane because it ends the older sector.
      if (fall_lane[r] > start_lane[r]) fall_lane[r] = start_lane[r];
      a_fall_kill[r] = has_fall[r] && a_started[r] &&
          (!a_resolved || a_owed[r] > OWED_W'(fall_lane[r]));
      a_restart_kill[r] = has_start[r] && a_started[r];
      d_fall_kill[r] = has_fall[r] && !a_started[r] && d_active &&
          d_owed[r] > OWED_W'(fall_lane[r]);
      d_start_kill[r] = has_start[r] && !a_started[r] && d_active &&
          d_owed[r] > OWED_W'(start_lane[r]);
      d_writes[r] = (!a_started[r] && d_active) ? lane_min(start_lane[r], d_owed[r]) : '0;
    end
  end

  // Pick the bank of a new sector
  always_comb begin
    a_marker_kill = |{a_fall_kill, a_restart_kill};
    start_bank = a_bank;
    for (int r = READERS - 1; r >= 0; r--) begin
      if (has_start[r]) start_bank = bits_q[r].bank;
    end
    if (a_active && !a_marker_kill) start_bank = a_bank;
    open_new = set_bank[start_bank].open;
  end

  // Scan each reader's lanes
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      scan_t init;
      if (has_start[r]) begin
        init = '0;
        init.skip = open_new;
        scan[r] = scan_lanes(
          count[r],
          start_lane[r],
          init,
          1'b0,
          1'b0,
          bits_q[r].dec,
          bits_q[r].erase,
          set_bank[start_bank].window,
          set_bank[start_bank].pattern,
          (set_bank[start_bank].threshold > 2'(THRESHOLD_MAX)) ?
                                 2'(THRESHOLD_MAX) : set_bank[start_bank].threshold
        );
      end else begin
        init.skip = a_skip[r];
        init.pos = a_pos[r];
        init.hist = a_hist[r];
        init.ehist = a_ehist[r];
        init.seen = a_seen[r];
        init.found = a_found[r];
        init.mark = a_mark[r];
        init.distance = a_dist[r];
        init.window_end = a_window_end[r];
        init.owed = a_owed[r];
        init.phase = a_phase[r];
        init.phased = a_phased[r];
        init.tail_phase = a_tail_phase[r];
        init.tail_phased = a_tail_phased[r];
        init.first_lane = '0;
        init.length = '0;
        scan[r] = scan_lanes(
          count[r],
          '0,
          init,
          a_resolved,
          a_stage1 || a_stage2 || a_stage3,
          bits_q[r].dec,
          bits_q[r].erase,
          window,
          pattern,
          threshold
        );
        if (!a_started[r]) scan[r].length = '0;
      end

      // Compact the written lanes, older sector first
      wr_count[r] = d_writes[r] + scan[r].length;
      for (int k = 0; k < LANES; k++) begin
        int lane;
        lane = (k < int'(d_writes[r])) ? k : int'(scan[r].first_lane) + k - int'(d_writes[r]);
        if (lane >= LANES) lane = LANES - 1;
        wr_data[r][k] = {bits_q[r].erase[lane], bits_q[r].y[lane]};
      end

      // Check ring occupancy of both contexts
      d_occ_next[r]   = d_occ[r] + OCC_W'(wr_count[r]) - (pop_ready ? OCC_W'(LANES) : '0);
      d_overflow[r]   = d_active && d_occ_next[r] > OCC_W'(RING_BITS);
      handover_occ[r] = OCC_W'(scan[r].pos - a_first[r]);
      reached[r] = scan[r].pos >= a_first[r];
      a_overflow[r] = a_resolved && reached[r] && (scan[r].pos - a_first[r]) > apos_t'(RING_BITS);
    end
  end

  // Check that no write passes the first bit still to be delivered
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      logic searching;
      searching = a_started[r] && a_found[r] && !a_resolved && !a_kill && !fail;
      mark_kept[r] = !a_overflow[r] && !d_overflow[r] && !(searching &&
          calc_t'(scan[r].pos) - calc_t'(a_mark[r]) + calc_t'(PRE_BITS) > calc_t'(RING_BITS));
    end
  end

  function automatic logic signed [SKEW_W-1:0] sat_skew(input calc_t value);
    if (value > calc_t'((1 << (SKEW_W - 1)) - 1)) return SKEW_W'((1 << (SKEW_W - 1)) - 1);
    if (value < -calc_t'(1 << (SKEW_W - 1))) return SKEW_W'(-(1 << (SKEW_W - 1)));
    return SKEW_W'(value);
  endfunction

  // Count every reader's bits in the clock of the sector's first mark
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      a_keep[r] = a_started[r] && !a_kill && !fail && !handover;
      found_next[r] = (has_start[r] || a_keep[r]) && scan[r].found;
      bit_count[r] = (has_start[r] || a_keep[r]) ?
          calc_t'(open_new) + calc_t'(scan[r].pos) - calc_t'(scan[r].skip) : '0;
    end
    first_mark = |found_next && !(|(a_found & a_keep));
    for (int r = 0; r < READERS; r++) count_offset[r] = sat_skew(bit_count[r] - bit_count[0]);
  end

  // Find where delivery starts in each ring
  always_comb begin
    for (int r = 0; r < READERS; r++) handover_rd[r] = ring_back(wr_idx_next[r], handover_occ[r]);
  end

  // Find the earliest mark and the search limit
  always_comb begin
    min_now = '0;
    earliest_now = '0;
    any_now = 1'b0;
    for (int r = 0; r < READERS; r++) begin
      if (a_found[r] && (!any_now || a_mark[r] < min_now)) begin
        min_now = a_mark[r];
        earliest_now = READER_W'(r);
        any_now = 1'b1;
      end
    end
    net_min = '0;
    for (int r = 0; r < READERS; r++) begin
      if (int'(earliest_now) == r) net_min = calc_t'(min_now) - calc_t'(a_offset[r]);
    end
    resolve = a_active && !a_stage1 && !a_stage2 && !a_stage3 && !a_resolved && &a_started;
    for (int r = 0; r < READERS; r++) begin
      calc_t limit;
      calc_t deadline;

      // Shift each limit by the reader's count offset, so every limit falls at the same bit time
      limit = net_min + calc_t'(SKEW_LIMIT) + calc_t'(a_offset[r]);
      if (limit < 0) limit = '0;
      if (!any_now || limit > calc_t'(window)) limit = calc_t'(window);
      limit_now[r] = apos_t'(limit);

      // Wait the best-match window past the limit, so a mark at the limit is complete
      deadline = limit + calc_t'(BEST_WINDOW);
      if (deadline > calc_t'(window)) deadline = calc_t'(window);
      deadline_now[r] = apos_t'(deadline);
      derived_found[r] = a_found[r] && a_mark[r] <= limit_now[r];
      if (!a_found[r] && a_pos[r] < deadline_now[r]) resolve = 1'b0;

      // Imply reader 0's mark from this reader's mark
      implied_now[r] = calc_t'(a_mark[r]) - calc_t'(a_offset[r]) - calc_t'(stored_skew[r]);
    end
  end

  // Choose the reference reader
  always_comb begin
    int judged;
    int middle;
    int rank;
    logic picked;
    logic [DIST_W-1:0] best;
    judged = $countones(res_judged);
    middle = (judged - 1) / 2;
    ref_now = res_earliest;
    picked = 1'b0;
    best = '0;
    for (int r = 0; r < READERS; r++) begin
      // One or two readers: the smaller distance, the lower number on a tie
      if (judged <= 2 && res_judged[r] && (!picked || res_dist[r] < best)) begin
        ref_now = READER_W'(r);
        best = res_dist[r];
        picked = 1'b1;
      end

      // Three or four: the median, or the lower middle reader
      rank = 0;
      for (int j = 0; j < READERS; j++) begin
        if (j != r && res_judged[j] && (res_implied[j] < res_implied[r] ||
            (res_implied[j] == res_implied[r] && (res_dist[j] < res_dist[r] ||
            (res_dist[j] == res_dist[r] && j < r)))))
          rank++;
      end
      if (judged > 2 && res_judged[r] && rank == middle) ref_now = READER_W'(r);
    end
    check_now = judged >= 2;
  end

  // Keep every reader's lead over every other reader ready for the reference
  // The offsets and stored skews settle at least a clock before a resolution, so the register is
  // current when the reference is chosen and only a selection remains in that clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < READERS; k++) begin
        for (int r = 0; r < READERS; r++) pair_lead[k][r] <= '0;
      end
    end else begin
      for (int k = 0; k < READERS; k++) begin
        for (int r = 0; r < READERS; r++) begin
          calc_t spread;
          spread = calc_t'(stored_skew[r]) - calc_t'(stored_skew[k]);
          if (spread > calc_t'(SKEW_LIMIT)) spread = calc_t'(SKEW_LIMIT);
          if (spread < -calc_t'(SKEW_LIMIT)) spread = -calc_t'(SKEW_LIMIT);
          pair_lead[k][r] <= calc_t'(a_offset[r]) - calc_t'(a_offset[k]) + spread;
        end
      end
    end
  end

  // Gather the reference reader's values and each reader's lead over it
  // ref_now always names a reader (a_reference), and the guard keeps the read inside the array for
  // reader counts that are not a power of two.
  always_comb begin
    logic chosen;
    chosen = int'(ref_now) < READERS;
    lead_mark = chosen ? res_mark[ref_now] : '0;
    lead_phase = chosen ? res_phase[ref_now] : '0;
    lead_phased = chosen ? res_phased[ref_now] : 1'b0;
    lead_origin = chosen ? res_implied[ref_now] : '0;
    for (int r = 0; r < READERS; r++) lead_now[r] = chosen ? pair_lead[ref_now][r] : '0;
  end

  // Predict every start from the reference and judge the marks
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      calc_t place;
      calc_t error;
      logic [PHASE_W-1:0] residue;
      logic [PHASE_W-1:0] agreement;
      place = calc_t'(reference_mark) + res_lead[r];

      // Correct a judged reader off its prediction or off the reference's phase
      error = calc_t'(res_mark[r]) - place;
      agreement = PHASE_W'(res_mark[r]) + res_phase[r] - PHASE_W'(reference_mark) - reference_phase;
      stage2_far[r] = res_check && res_judged[r] &&
          (error > calc_t'(JUDGE_SLACK) || error < -calc_t'(JUDGE_SLACK));
      stage2_fix[r] = stage2_far[r] ||
          (res_check && res_judged[r] && res_phased[r] && reference_phased && agreement != '0);

      // Move the prediction by one bit to the reference reader's preamble phase
      residue = PHASE_W'(place) + res_phase[r] - PHASE_W'(reference_mark) - reference_phase;
      if (res_phased[r] && reference_phased) begin
        if (residue == PHASE_W'(1)) place = place - calc_t'(1);
        else if (residue == PHASE_W'(PERIOD - 1)) place = place + calc_t'(1);
      end

      // Limit the derived start
      if (place > calc_t'(res_limit[r])) place = calc_t'(res_limit[r]);
      if (place < calc_t'(PRE_BITS)) place = calc_t'(PRE_BITS);
      stage2_mark[r] = (res_found[r] && !stage2_fix[r]) ? res_mark[r] : apos_t'(place);
    end
  end

  // Measure skews and the bits still owed
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      calc_t owed;
      stage3_skew[r] = sat_skew(calc_t'(res_mark[r]) - calc_t'(res_mark[0]));
      if (res_found[r] && !res_fix[r]) begin
        measured[r] = calc_t'(res_mark[r]) - calc_t'(a_offset[r]) - reference_origin;
      end else begin
        measured[r] = calc_t'(stored_skew[r]);
      end
      owed = calc_t'(res_mark[r]) + calc_t'(sector_bits_bank[a_bank]) + calc_t'(POST_BITS) -
          calc_t'(scan[r].pos);
      stage3_owed[r] = (owed < 0) ? '0 : OWED_W'(owed);
    end

    // Bring reader 0 back to zero, keeping every difference
    for (int r = 0; r < READERS; r++) stage3_net[r] = sat_skew(measured[r] - measured[0]);
  end

  // Decide kills, handover and pop
  always_comb begin
    a_kill = a_marker_kill || |a_overflow;
    fail = a_stage3 && !res_any && !a_kill;
    handover = a_resolved && !a_kill && !d_active && gap == '0;

    // Wait until every ring reaches its start, since a corrected start can lie ahead of the writes
    if (!(&reached)) handover = 1'b0;
    d_kill = d_active && |{d_fall_kill, d_start_kill, d_overflow};
    pop = pop_ready && !d_kill;
    final_pop = pop && d_word == d_quarter + WORD_W'(EXTRA_WORDS - 1);

    d_evt_valid = (pop && d_word == WORD_W'(REPORT_WORD)) || (d_kill && !d_reported);
    d_evt = '0;
    d_evt.valid = d_evt_valid;
    d_evt.aborted = d_kill;
    d_evt.missing = d_missing;
    d_evt.skew_fix = d_fix;
    d_evt.no_estimate = d_no_estimate;
    d_evt.skew = d_skew;

    a_evt_valid = (a_active && a_kill) || fail;
    a_evt = '0;
    a_evt.valid = a_evt_valid;
    a_evt.aborted = a_kill;
    a_evt.sync_fail = fail;
    a_evt.no_estimate = a_no_estimate;
    if (a_kill && a_resolved) begin
      a_evt.missing = a_missing;
      a_evt.skew_fix = a_fix;
      a_evt.skew = a_skew;
    end
  end

  // Register the inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < READERS; r++) bits_q[r] <= '0;
    end else begin
      for (int r = 0; r < READERS; r++) bits_q[r] <= bits[r];
    end
  end

  // Update the search context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_active <= 1'b0;
      a_bank <= 1'b0;
      a_started <= '0;
      a_seen <= '0;
      a_found <= '0;
      a_no_estimate <= '0;
      a_stage1 <= 1'b0;
      a_stage2 <= 1'b0;
      a_stage3 <= 1'b0;
      a_resolved <= 1'b0;
      a_missing <= '0;
      a_fix <= '0;
      a_skew <= '0;
      res_earliest <= '0;
      res_ref <= '0;
      res_check <= 1'b0;
      reference_mark <= '0;
      reference_phase <= '0;
      reference_phased <= 1'b0;
      reference_origin <= '0;
      res_any <= 1'b0;
      res_found <= '0;
      res_judged <= '0;
      res_fix <= '0;
      res_far <= '0;
      res_phased <= '0;
      a_phased <= '0;
      a_tail_phased <= '0;
      stored_valid <= '0;
      for (int r = 0; r < READERS; r++) begin
        a_skip[r] <= '0;
        a_phase[r] <= '0;
        a_tail_phase[r] <= '0;
        res_phase[r] <= '0;
        a_pos[r] <= '0;
        a_hist[r] <= '0;
        a_ehist[r] <= '0;
        a_mark[r] <= '0;
        a_dist[r] <= '0;
        a_window_end[r] <= '0;
        res_dist[r] <= '0;
        res_implied[r] <= '0;
        res_lead[r] <= '0;
        a_owed[r] <= '0;
        a_first[r] <= '0;
        res_mark[r] <= '0;
        res_limit[r] <= '0;
        a_offset[r] <= '0;
        stored_skew[r] <= '0;
      end
    end else begin
      // Advance each reader
      for (int r = 0; r < READERS; r++) begin
        if (has_start[r] || (a_started[r] && !a_kill && !fail && !handover)) begin
          a_started[r] <= 1'b1;
          a_skip[r] <= scan[r].skip;
          a_pos[r] <= scan[r].pos;
          a_hist[r] <= scan[r].hist;
          a_ehist[r] <= scan[r].ehist;
          a_seen[r] <= scan[r].seen;
          a_found[r] <= scan[r].found;
          a_mark[r] <= scan[r].mark;
          a_dist[r] <= scan[r].distance;
          a_window_end[r] <= scan[r].window_end;
          a_owed[r] <= scan[r].owed;
          a_phase[r] <= scan[r].phase;
          a_phased[r] <= scan[r].phased;
          a_tail_phase[r] <= scan[r].tail_phase;
          a_tail_phased[r] <= scan[r].tail_phased;
        end else begin
          a_started[r] <= 1'b0;
          a_seen[r]    <= 1'b0;
          a_found[r]   <= 1'b0;
          a_phased[r]  <= 1'b0;
          a_tail_phased[r] <= 1'b0;
        end

        // Collect the reader's missing frequency estimates for its newest sector
        if (has_start[r]) a_no_estimate[r] <= bits_q[r].no_estimate;
        else if (a_keep[r]) a_no_estimate[r] <= a_no_estimate[r] | bits_q[r].no_estimate;
        else a_no_estimate[r] <= 1'b0;
      end

      if (first_mark) begin
        for (int r = 0; r < READERS; r++) a_offset[r] <= count_offset[r];
      end

      // Keep or replace the sector
      if (|has_start) begin
        a_active <= 1'b1;
        a_bank   <= start_bank;
      end else if (a_kill || fail || handover) begin
        a_active <= 1'b0;
      end

      // Resolve in four clocks
      a_stage1 <= resolve && !a_kill && !(|has_start);
      a_stage2 <= a_stage1 && !a_kill;
      a_stage3 <= a_stage2 && !a_kill;
      if (a_kill || fail || handover || |has_start) a_resolved <= 1'b0;
      else if (a_stage3) a_resolved <= 1'b1;
      if (resolve) begin
        res_earliest <= earliest_now;
        res_any <= any_now;
        res_found <= derived_found;
        res_judged <= derived_found & stored_valid;
        res_phased <= (derived_found & a_tail_phased) | (~derived_found & a_phased);
        for (int r = 0; r < READERS; r++) begin
          res_mark[r]  <= a_mark[r];
          res_dist[r] <= a_dist[r];
          res_implied[r] <= implied_now[r];
          res_phase[r] <= derived_found[r] ? a_tail_phase[r] : a_phase[r];
          res_limit[r] <= limit_now[r];
        end
      end
      if (a_stage1) begin
        res_ref <= ref_now;
        res_check <= check_now;
        reference_mark <= lead_mark;
        reference_phase <= lead_phase;
        reference_phased <= lead_phased;
        reference_origin <= lead_origin;
        for (int r = 0; r < READERS; r++) res_lead[r] <= lead_now[r];
      end
      if (a_stage2) begin
        res_fix <= stage2_fix;
        res_far <= stage2_far;
        for (int r = 0; r < READERS; r++) res_mark[r] <= stage2_mark[r];
      end
      if (a_stage3 && !a_kill) begin
        a_missing <= ~res_found;
        a_fix <= res_fix;
        a_skew <= stage3_skew;
        for (int r = 0; r < READERS; r++) begin
          a_owed[r]  <= stage3_owed[r];
          a_first[r] <= res_mark[r] - apos_t'(PRE_BITS);
          stored_skew[r] <= stage3_net[r];
        end
      end

      // Mark measured skews valid, unless firmware clears them in the same clock
      // A reader corrected for distance loses its valid bit, because its stored skew may come from a false
      // mark, and the next sector measures it again at the reader's own mark.
      if (skew_clear) stored_valid <= '0;
      else if (a_stage3 && !a_kill) stored_valid <= (stored_valid | (res_found & ~res_fix)) & ~res_far;
    end
  end

  // Update the delivery context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_active <= 1'b0;
      d_bank <= 1'b0;
      d_popped <= 1'b0;
      d_reported <= 1'b0;
      d_word <= '0;
      d_quarter <= '0;
      d_missing <= '0;
      d_fix <= '0;
      d_no_estimate <= '0;
      d_skew <= '0;
      gap <= '0;
      for (int r = 0; r < READERS; r++) begin
        d_rd[r]   <= '0;
        d_occ[r]  <= '0;
        d_owed[r] <= '0;
      end
    end else begin
      if (handover) begin
        d_active <= 1'b1;
        d_bank <= a_bank;
        d_popped <= 1'b0;
        d_reported <= 1'b0;
        d_word <= '0;
        d_quarter <= WORD_W'(sector_bits_bank[a_bank] >> 2);
        d_missing <= a_missing;
        d_fix <= a_fix;
        d_no_estimate <= a_no_estimate;
        d_skew <= a_skew;
        for (int r = 0; r < READERS; r++) begin
          d_rd[r]   <= handover_rd[r];
          d_occ[r]  <= handover_occ[r];
          d_owed[r] <= scan[r].owed;
        end
      end else begin
        if (final_pop || d_kill) d_active <= 1'b0;
        if (pop) begin
          d_popped <= 1'b1;
          d_word   <= d_word + 1'b1;
          if (d_word == WORD_W'(REPORT_WORD)) d_reported <= 1'b1;
        end
        for (int r = 0; r < READERS; r++) begin
          if (pop) d_rd[r] <= ring_step(d_rd[r]);
          d_occ[r]  <= d_active ? d_occ_next[r] : '0;
          d_owed[r] <= d_owed[r] - OWED_W'(d_writes[r]);
        end
      end
      if (final_pop || d_kill) gap <= GAP_W'(GAP_CLOCKS);
      else if (gap != '0) gap <= gap - 1'b1;
    end
  end

  // Drive the aligned stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out <= '0;
    end else begin
      out <= '0;
      if (pop) begin
        out.valid <= 1'b1;
        out.first <= d_word == '0;
        out.data  <= d_word >= WORD_W'(PRE_BITS / LANES) &&
            d_word <= d_quarter + WORD_W'(PRE_BITS / LANES - 1);
        out.last <= d_word == d_quarter + WORD_W'(PRE_BITS / LANES - 1);
        out.bank <= d_bank;
        for (int r = 0; r < READERS; r++) begin
          for (int i = 0; i < LANES; i++) begin
            out.y[r][i] <= rd_data[r][i][Y_W-1:0];
            out.erase[r][i] <= rd_data[r][i][Y_W];
          end
        end
      end else if (d_kill && d_popped) begin
        out.aborted <= 1'b1;
        out.bank <= d_bank;
      end
    end
  end

  // Report outcomes in sector order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= '0;
      pend_valid <= 1'b0;
      pend <= '0;
    end else if (d_evt_valid) begin
      evt <= d_evt;
      if (a_evt_valid) begin
        pend_valid <= 1'b1;
        pend <= a_evt;
      end
    end else if (pend_valid) begin
      evt <= pend;
      pend_valid <= a_evt_valid;
      pend <= a_evt;
    end else begin
      evt <= a_evt;
    end
  end

  // Instantiate the rings
  for (genvar r = 0; r < READERS; r++) begin : g_ring
    sol_sync_ring #(
        .DEPTH(RING_BITS),
        .WIDTH(ENTRY_W),
        .PORTS(LANES)
    ) u_ring (
        .clk        (clk),
        .rst_n      (rst_n),
        .wr_count   (wr_count[r]),
        .wr_data    (wr_data[r]),
        .rd_idx     (d_rd[r]),
        .rd_data    (rd_data[r]),
        .wr_idx_next(wr_idx_next[r])
    );
  end

`ifndef SYNTHESIS
  for (genvar r = 0; r < READERS; r++) begin : g_check
    a_bit_count :
    assert property (@(posedge clk) disable iff (!rst_n) bits[r].count <= 3'(LANES));
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n)
      d_active |-> d_occ[r] <= OCC_W'(RING_BITS));
    a_owes_one :
    assert property (@(posedge clk) disable iff (!rst_n)
      a_started[r] && d_active |-> d_owed[r] == '0);
  end
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid && d_evt_valid |-> !a_evt_valid);
  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt.valid |-> !(evt.sync_fail && evt.aborted));
  a_word_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    out.valid |-> !out.aborted && (!out.last || out.data));
  a_handover :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> !d_active);
  a_earliest :
  assert property (@(posedge clk) disable iff (!rst_n) int'(res_earliest) < READERS);
  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) int'(res_ref) < READERS);
  a_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n) &mark_kept);
`endif

endmodule
