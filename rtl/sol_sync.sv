// Sync mark resolution and deskew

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
    input  logic                          skew_load,
    input  logic     [CFG.READERS-1:0][sol_pkg::SKEW_W-1:0] skew_value,
    output logic     [CFG.READERS-1:0][sol_pkg::SKEW_W-1:0] skew_stored,
    output logic     [CFG.READERS-1:0]                      skew_valid,
    output aligned_t                      out,
    output evt_t                          evt
);

  import sol_pkg::*;

  localparam int unsigned READERS = CFG.READERS;
  // Hold a missing reader's oldest phase window from 122 bits before the earliest mark to 11 bits
  // past the deadline, and two bits of count disagreement
  localparam int unsigned RING_BITS = 204;
  localparam int unsigned DIST_W = $clog2(SYNC_W + 1);
  localparam int unsigned SETTING_W = 10;  // open and window fields of sol_sync_set_t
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
  // Read no phase window before the first bit that timing recovery leaves unaided
  localparam int unsigned AIDED_BITS = 128;
  localparam int unsigned PERIOD = 4;
  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam int unsigned EXTRA_WORDS = (PRE_BITS + POST_BITS) / LANES;
  // Report a found sector with word 4, because that word makes the equalizer emit the first
  // data word and the scheduler must hear of the sector before the writer does.
  localparam int unsigned REPORT_WORD = 4;
  localparam int unsigned GAP_CLOCKS = 16;
  localparam int unsigned GAP_W = $clog2(GAP_CLOCKS + 1);
  localparam int unsigned WORD_W = POS_W;

  typedef logic [APOS_W-1:0] apos_t;
  typedef logic signed [CALC_W-1:0] calc_t;

  // Sector context
  logic a_active;
  logic a_bank;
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
  logic [PHASE_W-1:0] reference_anchor;
  logic reference_phased;
  calc_t reference_origin;
  calc_t res_predicted[READERS];
  logic [DIST_W-1:0] res_dist[READERS];
  calc_t res_implied[READERS];
  apos_t res_mark[READERS];
  logic [PHASE_W-1:0] res_phase[READERS];
  logic [READERS-1:0] res_phased;
  logic [READERS-1:0] res_down;
  logic [READERS-1:0] res_up;
  apos_t res_start[READERS][3];
  apos_t lowest;

  // Delivery context
  logic d_active;
  logic d_bank;
  logic d_popped;
  logic d_reported;
  logic [WORD_W-1:0] d_word;
  logic [WORD_W-1:0] d_quarter;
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

  // Reader outputs
  logic [READERS-1:0] has_start;
  logic [READERS-1:0] marker_bank;
  logic [READERS-1:0] search_kill;
  logic [READERS-1:0] delivery_kill;
  logic [READERS-1:0] a_overflow;
  logic [READERS-1:0] reached;
  logic [READERS-1:0] a_started;
  logic [READERS-1:0] a_found;
  apos_t a_mark[READERS];
  logic [DIST_W-1:0] a_dist[READERS];
  apos_t a_pos[READERS];
  logic [PHASE_W-1:0] a_tail_phase[READERS];
  logic [READERS-1:0] a_tail_phased;
  logic [PHASE_W-1:0] missing_phase[READERS];
  logic [READERS-1:0] missing_phased;
  logic [READERS-1:0] windows_held;
  logic [READERS-1:0] found_next;
  logic [READERS-1:0] found_kept;
  calc_t bit_count[READERS];
  logic [READERS-1:0] a_no_estimate;
  logic [READERS-1:0] word_ready;
  logic [LANES-1:0][Y_W:0] rd_data[READERS];

  // Global decisions
  logic a_kill;
  logic d_kill;
  logic start_bank;
  logic hold;
  logic place;
  apos_t limit_now[READERS];
  apos_t deadline_now[READERS];
  calc_t implied_now[READERS];
  logic [READERS-1:0] candidates;
  logic [READER_W-1:0] ref_now;
  logic check_now;
  logic [PHASE_W-1:0] lead_anchor;
  logic lead_phased;
  calc_t lead_origin;
  calc_t predict_now[READERS];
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
  logic first_mark;
  logic signed [SKEW_W-1:0] count_offset[READERS];
  logic [READERS-1:0] stage2_fix;
  logic [READERS-1:0] stage2_far;
  logic [READERS-1:0] stage2_down;
  logic [READERS-1:0] stage2_up;
  apos_t stage2_start[READERS][3];
  apos_t start_now[READERS];
  logic [READERS-1:0][SKEW_W-1:0] stage3_skew;
  logic signed [SKEW_W-1:0] stage3_net[READERS];
  calc_t measured[READERS];
  logic d_evt_valid;
  logic a_evt_valid;
  evt_t d_evt;
  evt_t a_evt;

  logic [SETTING_W-1:0] window;
  assign window = set_bank[a_bank].window;

  // Show the stored skews to the registers
  always_comb begin
    for (int r = 0; r < READERS; r++) skew_stored[r] = stored_skew[r];
  end
  assign skew_valid = stored_valid;

  function automatic logic signed [SKEW_W-1:0] sat_skew(input calc_t value);
    if (value > calc_t'((1 << (SKEW_W - 1)) - 1)) return SKEW_W'((1 << (SKEW_W - 1)) - 1);
    if (value < -calc_t'(1 << (SKEW_W - 1))) return SKEW_W'(-(1 << (SKEW_W - 1)));
    return SKEW_W'(value);
  endfunction

  // Search every reader and fill its ring
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    sol_sync_reader #(
        .bits_t   (bits_t),
        .set_t    (set_t),
        .RING_BITS(RING_BITS),
        .APOS_W   (APOS_W),
        .PRE_BITS (PRE_BITS),
        .POST_BITS(POST_BITS)
    ) u_reader (
        .clk          (clk),
        .rst_n        (rst_n),
        .bits         (bits[r]),
        .start_set    (set_bank[start_bank]),
        .window       (set_bank[a_bank].window),
        .pattern      (set_bank[a_bank].pattern),
        .threshold    (set_bank[a_bank].threshold),
        .resolved     (a_resolved),
        .frozen       (a_stage1 || a_stage2 || a_stage3),
        .hold         (hold),
        .place        (place),
        .capture      (a_stage2),
        .start        (start_now[r]),
        .sector_bits  (sector_bits_bank[a_bank]),
        .predicted    (res_predicted[r]),
        .lowest       (lowest),
        .d_active     (d_active),
        .handover     (handover),
        .pop_ready    (pop_ready),
        .pop          (pop),
        .has_start    (has_start[r]),
        .start_bank   (marker_bank[r]),
        .search_kill  (search_kill[r]),
        .delivery_kill(delivery_kill[r]),
        .overflow     (a_overflow[r]),
        .reached      (reached[r]),
        .started      (a_started[r]),
        .found        (a_found[r]),
        .mark         (a_mark[r]),
        .distance     (a_dist[r]),
        .pos          (a_pos[r]),
        .tail_phase   (a_tail_phase[r]),
        .tail_phased  (a_tail_phased[r]),
        .missing_phase (missing_phase[r]),
        .missing_phased(missing_phased[r]),
        .windows_held (windows_held[r]),
        .found_next   (found_next[r]),
        .found_kept   (found_kept[r]),
        .bit_count    (bit_count[r]),
        .no_estimate  (a_no_estimate[r]),
        .word_ready   (word_ready[r]),
        .rd_data      (rd_data[r])
    );
  end

  // Pick the bank of a new sector
  always_comb begin
    start_bank = a_bank;
    for (int r = READERS - 1; r >= 0; r--) begin
      if (has_start[r]) start_bank = marker_bank[r];
    end
    if (a_active && !(|search_kill)) start_bank = a_bank;
  end

  // Count every reader's bits in the clock of the sector's first mark
  always_comb begin
    first_mark = |found_next && !(|found_kept);
    for (int r = 0; r < READERS; r++) count_offset[r] = sat_skew(bit_count[r] - bit_count[0]);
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

  // Keep the judged readers that agree in phase with most of the others
  always_comb begin
    logic [READERS-1:0] voters;
    logic [READERS-1:0] majority;
    logic [PHASE_W-1:0] anchor[READERS];
    int votes;
    voters = res_judged & res_phased;
    for (int r = 0; r < READERS; r++) anchor[r] = PHASE_W'(res_mark[r]) + res_phase[r];
    for (int r = 0; r < READERS; r++) begin
      votes = 0;
      for (int j = 0; j < READERS; j++) begin
        if (voters[j] && anchor[j] == anchor[r]) votes++;
      end
      majority[r] = voters[r] && votes >= 2 && 2 * votes > $countones(voters);
    end
    candidates = (|majority) ? majority : res_judged;
  end

  // Choose the reference reader
  always_comb begin
    int judged;
    int middle;
    int rank;
    logic picked;
    logic [DIST_W-1:0] best;
    judged = $countones(res_judged);
    middle = ($countones(candidates) - 1) / 2;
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

      // Three or four: the median of the candidates, or the lower middle one
      rank = 0;
      for (int j = 0; j < READERS; j++) begin
        if (j != r && candidates[j] && (res_implied[j] < res_implied[r] ||
            (res_implied[j] == res_implied[r] && (res_dist[j] < res_dist[r] ||
            (res_dist[j] == res_dist[r] && j < r)))))
          rank++;
      end
      if (judged > 2 && candidates[r] && rank == middle) ref_now = READER_W'(r);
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

  // Gather the reference reader's values and every start predicted from it
  // ref_now always names a reader (a_reference), and the guard keeps the read inside the array for
  // reader counts that are not a power of two. Every reader's prediction from every possible
  // reference is added before the choice, so the clock ends with a selection.
  always_comb begin
    logic chosen;
    calc_t candidate[READERS][READERS];
    chosen = int'(ref_now) < READERS;
    for (int k = 0; k < READERS; k++) begin
      for (int r = 0; r < READERS; r++) candidate[k][r] = calc_t'(res_mark[k]) + pair_lead[k][r];
    end
    lead_anchor = chosen ? PHASE_W'(res_mark[ref_now]) + res_phase[ref_now] : '0;
    lead_phased = chosen ? res_phased[ref_now] : 1'b0;
    lead_origin = chosen ? res_implied[ref_now] : '0;
    for (int r = 0; r < READERS; r++) predict_now[r] = chosen ? candidate[ref_now][r] : '0;
  end

  // Judge the marks, find the steps of found readers and limit every start a step can give
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      calc_t error;
      logic [PHASE_W-1:0] residue;
      logic [PHASE_W-1:0] agreement;

      // Correct a judged reader off its prediction or off the reference's phase
      error = calc_t'(res_mark[r]) - res_predicted[r];
      agreement = PHASE_W'(res_mark[r]) + res_phase[r] - reference_anchor;
      stage2_far[r] = res_check && res_judged[r] &&
          (error > calc_t'(JUDGE_SLACK) || error < -calc_t'(JUDGE_SLACK));
      stage2_fix[r] = stage2_far[r] ||
          (res_check && res_judged[r] && res_phased[r] && reference_phased && agreement != '0);

      // Step a found reader's prediction by one bit onto the reference reader's preamble phase
      residue = PHASE_W'(res_predicted[r]) + res_phase[r] - reference_anchor;
      stage2_down[r] = res_phased[r] && reference_phased && residue == PHASE_W'(1);
      stage2_up[r] = res_phased[r] && reference_phased && residue == PHASE_W'(PERIOD - 1);

      // Limit the start one bit early, unmoved and one bit late
      for (int d = 0; d < 3; d++) begin
        calc_t derived;
        derived = res_predicted[r] + calc_t'(d) - calc_t'(1);
        if (derived > calc_t'(res_limit[r])) derived = calc_t'(res_limit[r]);
        if (derived < calc_t'(PRE_BITS)) derived = calc_t'(PRE_BITS);
        stage2_start[r][d] = apos_t'(derived);
      end
    end
  end

  // Derive the starts, stepping missing and far readers by the windows read in the clock before
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      logic [PHASE_W-1:0] residue;
      logic down;
      logic up;
      residue = PHASE_W'(res_predicted[r]) + missing_phase[r] - reference_anchor;
      down = (res_found[r] && !res_far[r]) ? res_down[r] :
          missing_phased[r] && reference_phased && residue == PHASE_W'(1);
      up = (res_found[r] && !res_far[r]) ? res_up[r] :
          missing_phased[r] && reference_phased && residue == PHASE_W'(PERIOD - 1);
      if (res_found[r] && !res_fix[r]) start_now[r] = res_mark[r];
      else if (down) start_now[r] = res_start[r][0];
      else if (up) start_now[r] = res_start[r][2];
      else start_now[r] = res_start[r][1];
    end
  end

  // Measure skews
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      stage3_skew[r] = sat_skew(calc_t'(start_now[r]) - calc_t'(start_now[0]));
      if (res_found[r] && !res_fix[r]) begin
        measured[r] = calc_t'(res_mark[r]) - calc_t'(a_offset[r]) - reference_origin;
      end else begin
        measured[r] = calc_t'(stored_skew[r]);
      end
    end

    // Bring reader 0 back to zero, keeping every difference
    for (int r = 0; r < READERS; r++) stage3_net[r] = sat_skew(measured[r] - measured[0]);
  end

  // Decide kills, handover and pop
  always_comb begin
    pop_ready = d_active && &word_ready;
    a_kill = |search_kill || |a_overflow;
    fail = a_stage3 && !res_any && !a_kill;
    handover = a_resolved && !a_kill && !d_active && gap == '0;

    // Wait until every ring reaches its start, since a corrected start can lie ahead of the writes
    if (!(&reached)) handover = 1'b0;
    hold = !a_kill && !fail && !handover;
    place = a_stage3 && !a_kill;
    d_kill = |delivery_kill;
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

  // Update the sector context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_active <= 1'b0;
      a_bank <= 1'b0;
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
      reference_anchor <= '0;
      reference_phased <= 1'b0;
      reference_origin <= '0;
      res_any <= 1'b0;
      res_found <= '0;
      res_judged <= '0;
      res_fix <= '0;
      res_far <= '0;
      res_phased <= '0;
      res_down <= '0;
      res_up <= '0;
      lowest <= '0;
      stored_valid <= '0;
      for (int r = 0; r < READERS; r++) begin
        res_phase[r] <= '0;
        res_start[r] <= '{default: '0};
        res_dist[r] <= '0;
        res_implied[r] <= '0;
        res_predicted[r] <= '0;
        res_mark[r] <= '0;
        res_limit[r] <= '0;
        a_offset[r] <= '0;
        stored_skew[r] <= '0;
      end
    end else begin
      if (first_mark) begin
        for (int r = 0; r < READERS; r++) a_offset[r] <= count_offset[r];
      end

      // Keep the lowest position of a phase window, registered off the bank select
      if (set_bank[a_bank].open >= SETTING_W'(AIDED_BITS)) lowest <= '0;
      else lowest <= apos_t'(AIDED_BITS) - apos_t'(set_bank[a_bank].open);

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
        res_phased <= derived_found & a_tail_phased;
        for (int r = 0; r < READERS; r++) begin
          res_mark[r]  <= a_mark[r];
          res_dist[r] <= a_dist[r];
          res_implied[r] <= implied_now[r];
          res_phase[r] <= a_tail_phase[r];
          res_limit[r] <= limit_now[r];
        end
      end
      if (a_stage1) begin
        res_ref <= ref_now;
        res_check <= check_now;
        reference_anchor <= lead_anchor;
        reference_phased <= lead_phased;
        reference_origin <= lead_origin;
        for (int r = 0; r < READERS; r++) res_predicted[r] <= predict_now[r];
      end
      if (a_stage2) begin
        res_fix <= stage2_fix;
        res_far <= stage2_far;
        res_down <= stage2_down;
        res_up <= stage2_up;
        res_start <= stage2_start;
      end
      if (place) begin
        a_missing <= ~res_found;
        a_fix <= res_fix;
        a_skew <= stage3_skew;
      end

      // Store the measured skews, or the firmware's skews, which win in the same clock
      if (skew_load) begin
        for (int r = 0; r < READERS; r++) stored_skew[r] <= (r == 0) ? '0 : skew_value[r];
      end else if (place) begin
        for (int r = 0; r < READERS; r++) stored_skew[r] <= stage3_net[r];
      end

      // Mark measured skews valid, unless firmware clears them in the same clock
      // A reader corrected for distance loses its valid bit, because its stored skew may come from a false
      // mark, and the next sector measures it again at the reader's own mark.
      if (skew_load) stored_valid <= '1;
      else if (skew_clear) stored_valid <= '0;
      else if (place) stored_valid <= (stored_valid | (res_found & ~res_fix)) & ~res_far;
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
      end else begin
        if (final_pop || d_kill) d_active <= 1'b0;
        if (pop) begin
          d_popped <= 1'b1;
          d_word   <= d_word + 1'b1;
          if (d_word == WORD_W'(REPORT_WORD)) d_reported <= 1'b1;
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

`ifndef SYNTHESIS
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
  for (genvar r = 0; r < READERS; r++) begin : g_check
    a_windows_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      a_stage2 && res_any && !res_found[r] &&
      res_predicted[r] <= calc_t'(res_limit[r]) + calc_t'(1) |-> windows_held[r]);
  end
`endif

endmodule
