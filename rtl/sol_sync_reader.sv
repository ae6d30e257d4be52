// Sync mark search and ring of one reader

module sol_sync_reader #(
    parameter type bits_t = sol_pkg::sol_bits_t,
    parameter type set_t = sol_pkg::sol_sync_set_t,
    parameter int unsigned RING_BITS = 204,
    parameter int unsigned APOS_W = 12,
    parameter int unsigned PRE_BITS = 8,
    parameter int unsigned POST_BITS = 8,
    localparam int unsigned LANE_COUNT_W = $clog2(sol_pkg::LANES + 1),
    localparam int unsigned RING_W = $clog2(RING_BITS),
    localparam int unsigned OWED_W = sol_pkg::POS_W + 1,
    localparam int unsigned CALC_W = OWED_W + 1,
    localparam int unsigned DIST_W = $clog2(sol_pkg::SYNC_W + 1),
    localparam int unsigned PHASE_W = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  bits_t                                             bits,
    input  set_t                                              start_set,
    input  logic        [                9:0]                 window,
    input  logic        [sol_pkg::SYNC_W-1:0]                 pattern,
    input  logic        [                1:0]                 threshold,
    input  logic                                              resolved,
    input  logic                                              frozen,
    input  logic                                              hold,
    input  logic                                              place,
    input  logic                                              capture,
    input  logic        [         APOS_W-1:0]                 start,
    input  logic        [ sol_pkg::POS_W-1:0]                 sector_bits,
    input  logic signed [         CALC_W-1:0]                 predicted,
    input  logic        [         APOS_W-1:0]                 lowest,
    input  logic                                              d_active,
    input  logic                                              handover,
    input  logic                                              pop_ready,
    input  logic                                              pop,
    output logic                                              has_start,
    output logic                                              start_bank,
    output logic                                              search_kill,
    output logic                                              delivery_kill,
    output logic                                              overflow,
    output logic                                              reached,
    output logic                                              started,
    output logic                                              found,
    output logic        [         APOS_W-1:0]                 mark,
    output logic        [         DIST_W-1:0]                 distance,
    output logic        [         APOS_W-1:0]                 pos,
    output logic        [        PHASE_W-1:0]                 tail_phase,
    output logic                                              tail_phased,
    output logic        [        PHASE_W-1:0]                 missing_phase,
    output logic                                              missing_phased,
    output logic                                              windows_held,
    output logic                                              found_next,
    output logic                                              found_kept,
    output logic signed [         CALC_W-1:0]                 bit_count,
    output logic                                              no_estimate,
    output logic                                              word_ready,
    output logic        [ sol_pkg::LANES-1:0][sol_pkg::Y_W:0] rd_data
);

  import sol_pkg::*;

  localparam int unsigned ENTRY_W = Y_W + 1;
  localparam int unsigned OCC_W = RING_W + 2;
  localparam int unsigned TAIL_BITS = 8;
  localparam int unsigned TAIL_GAP = 1;
  localparam int unsigned TAIL_ERRORS = 1;
  localparam int unsigned TAIL_SPAN = SYNC_W + TAIL_GAP + TAIL_BITS;
  localparam int unsigned HIST_W = TAIL_SPAN - 1;
  localparam int unsigned EHIST_W = SYNC_W - 1;
  localparam int unsigned SETTING_W = 10;  // open and window fields of sol_sync_set_t
  localparam int unsigned THRESHOLD_MAX = 2;
  localparam int unsigned BEST_WINDOW = 3;
  localparam int unsigned PERIOD = 4;
  localparam int unsigned WINDOWS = 9;
  localparam int unsigned WINDOW_STEP = PERIOD;
  localparam int unsigned WINDOW_BACK = SYNC_W + TAIL_BITS;
  localparam int unsigned SPAN_BITS = TAIL_BITS + WINDOW_STEP * (WINDOWS - 1);
  localparam int unsigned SPAN_BACK = WINDOW_BACK + WINDOW_STEP * (WINDOWS - 1);
  localparam logic [APOS_W-1:0] APOS_MAX = '1;

  typedef logic [APOS_W-1:0] apos_t;
  typedef logic [LANE_COUNT_W-1:0] lane_t;
  typedef logic signed [CALC_W-1:0] calc_t;

  // Search state after one clock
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
    logic [PHASE_W-1:0]   tail_phase;
    logic                 tail_phased;
  } scan_t;

  // Input register
  logic [LANES-1:0][Y_W-1:0] y_q;
  logic [LANES-1:0] dec_q;
  logic [LANES-1:0] erase_q;
  logic bank_q;
  logic no_estimate_q;

  // Search context
  logic a_started;
  logic [SETTING_W-1:0] a_skip;
  apos_t a_pos;
  logic [HIST_W-1:0] a_hist;
  logic [EHIST_W-1:0] a_ehist;
  logic [PHASE_W-1:0] a_tail_phase;
  logic a_tail_phased;
  logic a_seen;
  logic a_found;
  apos_t a_mark;
  logic [DIST_W-1:0] a_dist;
  apos_t a_window_end;
  logic a_no_estimate;
  logic [OWED_W-1:0] a_owed;
  apos_t a_first;

  // Delivery context
  logic [RING_W-1:0] d_rd;
  logic [OCC_W-1:0] d_occ;
  logic [OWED_W-1:0] d_owed;

  // Marker view
  lane_t count;
  logic has_fall;
  lane_t start_lane;
  lane_t fall_lane;
  lane_t count_next;
  logic has_start_next;
  logic has_fall_next;
  lane_t start_lane_next;
  lane_t fall_lane_next;
  logic a_fall_kill;
  logic a_restart_kill;
  logic d_fall_kill;
  logic d_start_kill;
  lane_t d_writes;

  // Scan and ring
  scan_t scan;
  logic keep;
  lane_t wr_count;
  logic [LANES-1:0][ENTRY_W-1:0] wr_data;
  logic [LANES-1:0] wr_dec;
  logic [RING_W-1:0] wr_idx;
  logic [RING_W-1:0] wr_idx_next;
  calc_t span_back;
  calc_t tap_base;
  logic [RING_W-1:0] tap_idx;
  logic [SPAN_BITS-1:0] tap_dec;
  logic [SPAN_BITS-1:0] tap_erase;
  logic [WINDOWS-1:0] window_open;
  logic [WINDOWS-1:0] window_open_q;
  logic [SPAN_BITS-1:0] span_dec_q;
  logic [SPAN_BITS-1:0] span_erase_q;
  logic [WINDOWS-1:0] window_usable;
  logic [WINDOWS-1:0] window_phased;
  logic [PHASE_W-1:0] window_phase[WINDOWS];
  logic [OCC_W-1:0] d_occ_next;
  logic d_overflow;
  logic mark_kept;
  logic [OCC_W-1:0] handover_occ;
  logic [RING_W-1:0] handover_rd;
  logic [OWED_W-1:0] owed_new;

  function automatic lane_t lane_min(input lane_t a, input logic [OWED_W-1:0] b);
    if (OWED_W'(a) < b) return a;
    return lane_t'(b);
  endfunction

  function automatic logic [RING_W-1:0] ring_back(input logic [RING_W-1:0] index,
                                                  input logic [OCC_W-1:0] back);
    logic [OCC_W:0] wide;
    wide = (OCC_W + 1)'(index) + (OCC_W + 1)'(RING_BITS) - (OCC_W + 1)'(back);
    if (wide >= (OCC_W + 1)'(RING_BITS)) wide = wide - (OCC_W + 1)'(RING_BITS);
    return RING_W'(wide);
  endfunction

  function automatic logic [RING_W-1:0] ring_step(input logic [RING_W-1:0] index);
    logic [RING_W:0] wide;
    wide = (RING_W + 1)'(index) + (RING_W + 1)'(LANES);
    if (wide >= (RING_W + 1)'(RING_BITS)) wide = wide - (RING_W + 1)'(RING_BITS);
    return RING_W'(wide);
  endfunction

  // Read the 2T phase from consecutive decisions that are not flagged, the oldest in bit 0
  function automatic logic [PHASE_W:0] phase_from(input logic [TAIL_BITS-1:0] taps,
                                                  input logic [TAIL_BITS-1:0] flags,
                                                  input logic [PHASE_W-1:0] oldest_position);
    logic [PHASE_W:0] result;
    result = '0;
    for (int phase = 0; phase < PERIOD; phase++) begin
      logic [TAIL_BITS-1:0] expected;
      for (int k = 0; k < TAIL_BITS; k++) begin
        expected[k] = ((int'(oldest_position) + k + phase) % PERIOD) < PERIOD / 2;
      end
      if ($countones((taps ^ expected) & ~flags) <= TAIL_ERRORS) result = {1'b1, PHASE_W'(phase)};
    end
    return result;
  endfunction

  // Read the 2T phase from the decisions before a first candidate, the newest in bit 0
  function automatic logic [PHASE_W:0] phase_before(input logic [TAIL_BITS-1:0] recent,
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

  // Skip the open region, write and search the rest of the lanes
  function automatic scan_t scan_lanes(
      input lane_t lanes, input lane_t low, input scan_t init, input logic done,
      input logic stopped, input logic [LANES-1:0] dec, input logic [LANES-1:0] erase,
      input logic [SETTING_W-1:0] close, input logic [SYNC_W-1:0] mark_pattern,
      input logic [1:0] limit);
    scan_t result;
    lane_t avail;
    lane_t skipped;
    lane_t rest;
    logic [HIST_W+LANES-1:0] history;
    logic [EHIST_W+LANES-1:0] erased;
    logic [SYNC_W-1:0] candidate;
    logic clean;
    apos_t here;
    logic [DIST_W-1:0] score;
    int lane;
    result = init;
    avail = lanes - low;
    skipped = (init.skip < SETTING_W'(avail)) ? lane_t'(init.skip) : avail;
    result.skip = init.skip - SETTING_W'(skipped);
    result.first_lane = low + skipped;
    rest = lanes - result.first_lane;
    result.length = done ? lane_min(rest, init.owed) : rest;
    if (done) result.owed = init.owed - OWED_W'(result.length);
    history = {init.hist, LANES'(0)};
    erased  = {init.ehist, LANES'(0)};
    // The scanned lanes end at or below the clock's bit count, which is at most LANES, so neither
    // the guard on dec nor the shift below ever drops a bit. They keep every read inside its vector.
    for (int j = 0; j < LANES; j++) begin
      if (j < int'(result.length)) begin
        lane = int'(result.first_lane) + j;
        history[LANES-1-j] = (lane < LANES) ? dec[lane] : 1'b0;
        erased[LANES-1-j] = (lane < LANES) ? erase[lane] : 1'b0;
        candidate = history[LANES-1-j+SYNC_W-1-:SYNC_W];
        clean = erased[LANES-1-j+SYNC_W-1-:SYNC_W] == '0;
        score = DIST_W'($countones(candidate ^ mark_pattern));
        here = init.pos + apos_t'(j + 1);
        if (!result.found && !stopped && !done && here >= apos_t'(SYNC_W) &&
            here <= apos_t'(close)) begin
          // Open the best-match window at the first acceptable candidate, passing over flagged bits
          if (!result.seen && clean && score <= DIST_W'(limit)) begin
            result.seen = 1'b1;
            result.mark = here;
            result.distance = score;
            result.window_end = here + apos_t'(BEST_WINDOW);
            {result.tail_phased, result.tail_phase} =
                phase_before(history[LANES-1-j+TAIL_SPAN-1-:TAIL_BITS], here);
          end else if (result.seen && clean && score < result.distance) begin
            result.mark = here;
            result.distance = score;
          end
          if (result.seen && (here >= result.window_end || here >= apos_t'(close))) begin
            result.found = 1'b1;
          end
        end
      end
    end
    result.hist  = HIST_W'(history >> (lane_t'(LANES) - result.length));
    result.ehist = EHIST_W'(erased >> (lane_t'(LANES) - result.length));
    if (APOS_MAX - init.pos < apos_t'(result.length)) result.pos = APOS_MAX;
    else result.pos = init.pos + apos_t'(result.length);
    return result;
  endfunction

  // Find the markers of the incoming bits
  // Decode them ahead of the input register, because the marker lanes steer the search, the bank
  // choice and the kills of every reader in the clock after it.
  always_comb begin
    count_next = (bits.count > 3'(LANES)) ? lane_t'(LANES) : lane_t'(bits.count);
    has_start_next = 1'b0;
    has_fall_next = 1'b0;
    start_lane_next = count_next;
    fall_lane_next = count_next;
    for (int i = LANES - 1; i >= 0; i--) begin
      if (i < int'(count_next) && bits.start[i]) begin
        has_start_next  = 1'b1;
        start_lane_next = lane_t'(i);
      end
      if (i < int'(count_next) && bits.fall[i]) begin
        has_fall_next  = 1'b1;
        fall_lane_next = lane_t'(i);
      end
    end
    // A fall is taken no later than the start lane because it ends the older sector.
    if (fall_lane_next > start_lane_next) fall_lane_next = start_lane_next;
  end

  // Find the sectors that the markers end
  always_comb begin
    a_fall_kill = has_fall && a_started && (!resolved || a_owed > OWED_W'(fall_lane));
    a_restart_kill = has_start && a_started;
    d_fall_kill = has_fall && !a_started && d_active && d_owed > OWED_W'(fall_lane);
    d_start_kill = has_start && !a_started && d_active && d_owed > OWED_W'(start_lane);
    d_writes = (!a_started && d_active) ? lane_min(start_lane, d_owed) : '0;
    search_kill = a_fall_kill || a_restart_kill;
    start_bank = bank_q;
  end

  // Scan the lanes
  always_comb begin
    scan_t init;
    if (has_start) begin
      init = '0;
      init.skip = start_set.open;
      scan = scan_lanes(
        count,
        start_lane,
        init,
        1'b0,
        1'b0,
        dec_q,
        erase_q,
        start_set.window,
        start_set.pattern,
        (start_set.threshold > 2'(THRESHOLD_MAX)) ? 2'(THRESHOLD_MAX) : start_set.threshold
      );
    end else begin
      init.skip = a_skip;
      init.pos = a_pos;
      init.hist = a_hist;
      init.ehist = a_ehist;
      init.seen = a_seen;
      init.found = a_found;
      init.mark = a_mark;
      init.distance = a_dist;
      init.window_end = a_window_end;
      init.owed = a_owed;
      init.tail_phase = a_tail_phase;
      init.tail_phased = a_tail_phased;
      init.first_lane = '0;
      init.length = '0;
      scan = scan_lanes(
        count,
        '0,
        init,
        resolved,
        frozen,
        dec_q,
        erase_q,
        window,
        pattern,
        (threshold > 2'(THRESHOLD_MAX)) ? 2'(THRESHOLD_MAX) : threshold
      );
      if (!a_started) scan.length = '0;
    end

    // Compact the written lanes, older sector first
    wr_count = d_writes + scan.length;
    for (int k = 0; k < LANES; k++) begin
      int lane;
      lane = (k < int'(d_writes)) ? k : int'(scan.first_lane) + k - int'(d_writes);
      if (lane >= LANES) lane = LANES - 1;
      wr_data[k] = {erase_q[lane], y_q[lane]};
      wr_dec[k] = dec_q[lane];
    end

    // Check ring occupancy of both contexts
    d_occ_next = d_occ + OCC_W'(wr_count) - (pop_ready ? OCC_W'(LANES) : '0);
    d_overflow = d_active && d_occ_next > OCC_W'(RING_BITS);
    handover_occ = OCC_W'(scan.pos - a_first);
    reached = scan.pos >= a_first;
    overflow = resolved && reached && (scan.pos - a_first) > apos_t'(RING_BITS);
    delivery_kill = d_active && (d_fall_kill || d_start_kill || d_overflow);
  end

  // Register the span's ring index less the predicted start
  // This is taken from the write index and position of the clock before the read, so that only the
  // predicted start is added in front of the ring. From the clock after the start marker both
  // advance by the same bits, so the two clocks give the same entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_base <= '0;
    else tap_base <= calc_t'(wr_idx) - calc_t'(a_pos) - calc_t'(SPAN_BACK);
  end

  // Point the tap at the oldest bit of the windows before the predicted start
  // The span can begin up to two ring depths behind the writes, so the sum is formed for each turn
  // of the ring and the one inside the ring is taken. A window that the ring does not hold is never
  // usable, so a span further back or ahead of the writes leaves the tap at entry 0.
  always_comb begin
    calc_t turn[4];
    for (int k = 0; k < 4; k++) turn[k] = tap_base + predicted + calc_t'((k - 1) * int'(RING_BITS));
    tap_idx = '0;
    for (int k = 1; k < 4; k++) begin
      if (turn[k] >= 0 && turn[k-1] < 0) tap_idx = RING_W'(turn[k]);
    end
  end

  // Measure how far the span reaches behind the writes
  assign span_back = calc_t'(a_pos) + calc_t'(SPAN_BACK) - predicted;

  // Find the windows that the ring holds at or after the lowest position
  always_comb begin
    windows_held = 1'b1;
    for (int i = 0; i < WINDOWS; i++) begin
      calc_t oldest;
      calc_t depth;
      logic held;
      oldest = predicted - calc_t'(WINDOW_BACK + WINDOW_STEP * i);
      depth = span_back - calc_t'(WINDOW_STEP * (WINDOWS - 1 - i));
      held = depth >= calc_t'(TAIL_BITS) && depth <= calc_t'(RING_BITS);
      if (oldest >= 0 && !held) windows_held = 1'b0;
      window_open[i] = held && oldest >= calc_t'(lowest);
    end
  end

  // Keep the windows for the clock in which the starts are derived
  // The ring read and the phase match would not fit one clock after the prediction, so the span is
  // registered between them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_dec_q <= '0;
      span_erase_q <= '0;
      window_open_q <= '0;
    end else if (capture) begin
      span_dec_q <= tap_dec;
      span_erase_q <= tap_erase;
      window_open_q <= window_open;
    end
  end

  // Judge every window and read its phase
  always_comb begin
    for (int i = 0; i < WINDOWS; i++) begin
      logic [TAIL_BITS-1:0] flags;
      flags = span_erase_q[WINDOW_STEP*(WINDOWS-1-i)+:TAIL_BITS];
      window_usable[i] = window_open_q[i] && $countones(flags) <= 1;
      {window_phased[i], window_phase[i]} = phase_from(
          span_dec_q[WINDOW_STEP*(WINDOWS-1-i)+:TAIL_BITS], flags, PHASE_W'(predicted));
    end
  end

  // Take the phase of the nearest usable window that gives one
  always_comb begin
    missing_phase  = '0;
    missing_phased = 1'b0;
    for (int i = WINDOWS - 1; i >= 0; i--) begin
      if (window_usable[i] && window_phased[i]) begin
        missing_phase  = window_phase[i];
        missing_phased = 1'b1;
      end
    end
  end

  // Find where delivery starts in the ring
  assign handover_rd = ring_back(wr_idx_next, handover_occ);
  assign word_ready  = d_occ >= OCC_W'(LANES);

  // Count the sector's bits and report the mark
  always_comb begin
    calc_t owed;
    keep = a_started && hold;
    found_next = (has_start || keep) && scan.found;
    found_kept = a_found && keep;
    bit_count = (has_start || keep) ?
        calc_t'(start_set.open) + calc_t'(scan.pos) - calc_t'(scan.skip) : '0;
    started = a_started;
    found = a_found;
    mark = a_mark;
    distance = a_dist;
    pos = a_pos;
    tail_phase = a_tail_phase;
    tail_phased = a_tail_phased;
    no_estimate = a_no_estimate;

    // Find the bits still owed from the placed start
    owed = calc_t'(start) + calc_t'(sector_bits) + calc_t'(POST_BITS) - calc_t'(scan.pos);
    owed_new = (owed < 0) ? '0 : OWED_W'(owed);
  end

  // Check that no write passes the first bit still to be delivered
  always_comb begin
    logic searching;
    searching = a_started && a_found && !resolved && hold;
    mark_kept = !overflow && !d_overflow && !(searching &&
        calc_t'(scan.pos) - calc_t'(a_mark) + calc_t'(PRE_BITS) > calc_t'(RING_BITS));
  end

  // Register the input and its markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_q <= '0;
      dec_q <= '0;
      erase_q <= '0;
      bank_q <= 1'b0;
      no_estimate_q <= 1'b0;
      count <= '0;
      has_start <= 1'b0;
      has_fall <= 1'b0;
      start_lane <= '0;
      fall_lane <= '0;
    end else begin
      y_q <= bits.y;
      dec_q <= bits.dec;
      erase_q <= bits.erase;
      bank_q <= bits.bank;
      no_estimate_q <= bits.no_estimate;
      count <= count_next;
      has_start <= has_start_next;
      has_fall <= has_fall_next;
      start_lane <= start_lane_next;
      fall_lane <= fall_lane_next;
    end
  end

  // Update the search context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_started <= 1'b0;
      a_seen <= 1'b0;
      a_found <= 1'b0;
      a_no_estimate <= 1'b0;
      a_tail_phased <= 1'b0;
      a_skip <= '0;
      a_tail_phase <= '0;
      a_pos <= '0;
      a_hist <= '0;
      a_ehist <= '0;
      a_mark <= '0;
      a_dist <= '0;
      a_window_end <= '0;
      a_owed <= '0;
      a_first <= '0;
    end else begin
      // Advance the search
      if (has_start || keep) begin
        a_started <= 1'b1;
        a_skip <= scan.skip;
        a_pos <= scan.pos;
        a_hist <= scan.hist;
        a_ehist <= scan.ehist;
        a_seen <= scan.seen;
        a_found <= scan.found;
        a_mark <= scan.mark;
        a_dist <= scan.distance;
        a_window_end <= scan.window_end;
        a_owed <= scan.owed;
        a_tail_phase <= scan.tail_phase;
        a_tail_phased <= scan.tail_phased;
      end else begin
        a_started <= 1'b0;
        a_seen <= 1'b0;
        a_found <= 1'b0;
        a_tail_phased <= 1'b0;
      end

      // Collect missing frequency estimates for the newest sector
      if (has_start) a_no_estimate <= no_estimate_q;
      else if (keep) a_no_estimate <= a_no_estimate | no_estimate_q;
      else a_no_estimate <= 1'b0;

      // Take the placed start
      if (place) begin
        a_owed  <= owed_new;
        a_first <= start - apos_t'(PRE_BITS);
      end
    end
  end

  // Update the delivery context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_rd   <= '0;
      d_occ  <= '0;
      d_owed <= '0;
    end else if (handover) begin
      d_rd   <= handover_rd;
      d_occ  <= handover_occ;
      d_owed <= scan.owed;
    end else begin
      if (pop) d_rd <= ring_step(d_rd);
      d_occ  <= d_active ? d_occ_next : '0;
      d_owed <= d_owed - OWED_W'(d_writes);
    end
  end

  sol_sync_ring #(
      .DEPTH(RING_BITS),
      .WIDTH(ENTRY_W),
      .PORTS(LANES),
      .TAPS (SPAN_BITS)
  ) u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_count   (wr_count),
      .wr_data    (wr_data),
      .wr_dec     (wr_dec),
      .rd_idx     (d_rd),
      .rd_data    (rd_data),
      .tap_idx    (tap_idx),
      .tap_dec    (tap_dec),
      .tap_top    (tap_erase),
      .wr_idx     (wr_idx),
      .wr_idx_next(wr_idx_next)
  );

`ifndef SYNTHESIS
  a_bit_count :
  assert property (@(posedge clk) disable iff (!rst_n) bits.count <= 3'(LANES));
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) d_active |-> d_occ <= OCC_W'(RING_BITS));
  a_owes_one :
  assert property (@(posedge clk) disable iff (!rst_n) a_started && d_active |-> d_owed == '0);
  a_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n) mark_kept);
  a_tap_index :
  assert property (@(posedge clk) disable iff (!rst_n) capture && |window_open |->
    tap_idx == ring_back(wr_idx, OCC_W'(span_back % calc_t'(RING_BITS))));
`endif

endmodule
