// Sync and deskew unit testbench

module sol_sync_tb;

  import sol_pkg::*;

  localparam int READERS = NREADERS;
  localparam int PREAMBLE = 256;
  localparam int POSTAMBLE = 100;
  localparam int LEAD_IN = 300;
  localparam int PRE_BITS = 8;
  localparam int POST_BITS = 8;
  localparam int SKEW_SPREAD = 64;
  localparam int SKEW_LIMIT = SKEW_SPREAD + 1;
  localparam int BEST_WINDOW = 3;
  localparam int NO_ESTIMATE_AT = 4;
  localparam int ERASED = 420;
  localparam int DRIFT = 6;
  localparam int CLOCK_LIMIT = 400000;
  localparam int SETTLE_CLOCKS = 2000;
  localparam int REPORT_WORD = 4;
  localparam int PACE = 3;
  localparam int SLIP_AT = 12;
  localparam int LATE_SLIP_AT = 24;
  localparam int PULSE_LEAD = 208;
  localparam int AIDED_BITS = 128;
  localparam int WINDOWS = 9;

  typedef enum int {
    FALL_NONE,
    FALL_EARLY,
    FALL_MID,
    FALL_EXACT,
    FALL_SHORT
  } fall_e;

  typedef enum int {
    DRIVE_FULL,
    DRIVE_RANDOM,
    DRIVE_PACED
  } drive_e;

  typedef enum int {
    OUT_FOUND,
    OUT_FAIL,
    OUT_ABORTED
  } outcome_e;

  typedef struct {
    logic [Y_W-1:0] y;
    bit dec;
    bit erase;
    bit start;
    bit fall;
    bit bank;
    bit clear;
    int load;
    bit no_estimate;
    int at;
  } stream_bit_t;

  typedef struct {
    int    bank;
    int    skew[READERS];
    int    errors[READERS];
    int    slip[READERS];
    int    late_slip[READERS];
    int    skip_before[READERS];
    int    repeat_before[READERS];
    int    flip[READERS];
    int    decoy[READERS];
    bit    blank_tail[READERS];
    int    flag_before[READERS];
    int    spoil[READERS];
    bit    late[READERS];
    bit    no_estimate[READERS];
    bit    flagged[READERS];
    bit    garble[READERS];
    int    load_skew[READERS];
    bit    load;
    bit    load_at_store;
    bit    clear;
    bit    smudge;
    int    expect_fix;
    bit    expect_exact;
    int    lead;
    fall_e fall;
  } sector_spec_t;

  typedef struct {
    outcome_e outcome;
    outcome_e reported;
    bit resolved;
    bit [READERS-1:0] missing;
    bit [READERS-1:0] fix;
    bit [READERS-1:0] no_estimate;
    logic [READERS-1:0][SKEW_W-1:0] skew;
    int words;
    int base[READERS];
    int first[READERS];
    int stored[READERS];
    bit [READERS-1:0] valid;
    bit bank;
    int n;
    string name;
  } expect_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  sol_bits_t bits[READERS];
  sol_sync_set_t set_bank[2];
  logic [POS_W-1:0] sector_bits_bank[2];
  logic skew_clear = 1'b0;
  logic drive_load = 1'b0;
  logic store_load = 1'b0;
  logic [READERS-1:0][SKEW_W-1:0] drive_value = '0;
  logic [READERS-1:0][SKEW_W-1:0] store_value = '0;
  logic skew_load;
  logic [READERS-1:0][SKEW_W-1:0] skew_value;
  logic [READERS-1:0][SKEW_W-1:0] skew_stored;
  logic [READERS-1:0] skew_valid;
  sol_aligned_t out;
  sol_sync_evt_t evt;

  always #1 clk = ~clk;

  sol_sync u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bits            (bits),
      .set_bank        (set_bank),
      .sector_bits_bank(sector_bits_bank),
      .skew_clear      (skew_clear),
      .skew_load       (skew_load),
      .skew_value      (skew_value),
      .skew_stored     (skew_stored),
      .skew_valid      (skew_valid),
      .out             (out),
      .evt             (evt)
  );

  // Test state
  stream_bit_t stream[READERS][$];
  int due[READERS][$];
  int first_at[READERS][$];
  bit track_bits[$];
  sector_spec_t specs[$];
  expect_t expected[$];
  int start_time[$];
  int track_base[$];
  bit check_place = 1'b0;
  int stored_skew[READERS];
  bit stored_valid[READERS];
  int early_taken = 0;
  int ahead_waits = 0;
  int passed = 0;
  int failed = 0;
  int clocks = 0;
  bit checking = 1'b0;
  int evt_index = 0;
  int word_sector = 0;
  int word_index = 0;
  int lane_hits[4][4];
  int store_sector = -1;
  int farther_windows = 0;
  int passed_over = 0;
  int no_window = 0;
  int stage2_count = 0;
  int store_loads = 0;

  // Load firmware skews at a start marker or in the clock in which a sector stores its own
  assign skew_load  = drive_load || store_load;
  assign skew_value = store_load ? store_value : drive_value;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Count clocks in which a resolved sector waits for a start ahead of the writes
  always @(posedge clk) begin
    if (rst_n && u_dut.a_resolved && !(&u_dut.reached)) ahead_waits++;
  end

  // Load the skews of the armed sector in the clock in which the sector stores its own
  always @(posedge clk) begin
    store_load <= 1'b0;
    if (rst_n && checking && u_dut.a_stage2 && !u_dut.a_kill) begin
      if (stage2_count == store_sector) begin
        store_load <= 1'b1;
        for (int r = 0; r < READERS; r++) store_value[r] <= SKEW_W'(specs[store_sector].load_skew[r]);
        store_loads++;
      end
      stage2_count++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    clocks++;
    if (clocks > CLOCK_LIMIT) begin
      $error("watchdog: no progress after %0d clocks", clocks);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "hung");
    end
  end

  // Settings of both banks
  task automatic set_banks(input int n0, input int n1);
    set_bank[0].pattern = 16'hF0B2;
    set_bank[0].threshold = 2'd2;
    set_bank[0].open = 10'd40;
    set_bank[0].window = 10'd400;
    set_bank[1].pattern = 16'h9D1C;
    set_bank[1].threshold = 2'd1;
    set_bank[1].open = 10'd24;
    set_bank[1].window = 10'd360;
    sector_bits_bank[0] = POS_W'(n0);
    sector_bits_bank[1] = POS_W'(n1);
  endtask

  function automatic int max_skew(input sector_spec_t spec);
    int result = 0;
    for (int r = 0; r < READERS; r++) if (spec.skew[r] > result) result = spec.skew[r];
    return result;
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int saturate_skew(input int value);
    return clamp(value, -(1 << (SKEW_W - 1)), (1 << (SKEW_W - 1)) - 1);
  endfunction

  // Build the track and every reader's stream for a list of sectors
  task automatic build_streams();
    int base[$];
    int length;
    int total;
    track_bits.delete();
    start_time.delete();
    for (int r = 0; r < READERS; r++) stream[r].delete();

    // Lay out the sectors on the track
    length = LEAD_IN;
    repeat (LEAD_IN) track_bits.push_back(1'($urandom_range(0, 1)));
    foreach (specs[k]) begin
      int n = int'(sector_bits_bank[specs[k].bank]);
      logic [SYNC_W-1:0] pattern = set_bank[specs[k].bank].pattern;
      base.push_back(length);
      for (int i = 0; i < PREAMBLE; i++) track_bits.push_back((i % 4) < 2);
      for (int i = 0; i < SYNC_W; i++) track_bits.push_back(pattern[SYNC_W-1-i]);
      for (int i = 0; i < n; i++) track_bits.push_back(1'($urandom_range(0, 1)));
      for (int i = 0; i < POSTAMBLE; i++) track_bits.push_back((i % 4) < 2);
      length += PREAMBLE + SYNC_W + n + POSTAMBLE;
    end
    total = length + 2 * SKEW_LIMIT;

    // Start each sector when the latest reader is 208 bits before its mark, as the formatter does
    foreach (specs[k]) begin
      start_time.push_back(base[k] + max_skew(specs[k]) + PREAMBLE - PULSE_LEAD - specs[k].lead);
    end
    track_base = base;

    // Read the track through each reader's skew, dropping or repeating bits where a sector slips
    for (int r = 0; r < READERS; r++) begin
      int k = -1;
      first_at[r].delete();
      for (int t = 0; t < total; t++) begin
        stream_bit_t b;
        int index;
        int copies;
        while (k + 1 < specs.size() && t >= start_time[k+1]) k++;
        index = (k < 0) ? t : t - specs[k].skew[r];
        b.y = Y_W'($urandom);
        b.erase = ($urandom_range(0, 15) == 0);
        b.dec = (index >= 0 && index < track_bits.size()) ? track_bits[index] :
            1'($urandom_range(0, 1));
        b.start = 1'b0;
        b.fall = 1'b0;
        b.bank = 1'b0;
        b.clear = 1'b0;
        b.load = -1;
        b.no_estimate = 1'b0;
        b.at = t;
        copies = 1;
        // Keep two slips of a sector in different clocks of the paced drive
        for (int i = 0; k >= 0 && i < 2; i++) begin
          if (t == start_time[k] + SLIP_AT + LANES * i) begin
            if (specs[k].slip[r] > i) copies = 0;
            if (-specs[k].slip[r] > i) copies = 2;
          end
          if (t == base[k] + PREAMBLE + LATE_SLIP_AT + LANES * i && specs[k].late_slip[r] > i) begin
            copies = 0;
          end
        end
        // Drop one preamble bit and repeat a later one, the given numbers of bits before the mark
        if (k >= 0 && specs[k].skip_before[r] > 0 &&
            index == base[k] + PREAMBLE - specs[k].skip_before[r]) begin
          copies = 0;
        end
        if (k >= 0 && specs[k].repeat_before[r] > 0 &&
            index == base[k] + PREAMBLE - specs[k].repeat_before[r]) begin
          copies = 2;
        end
        first_at[r].push_back(stream[r].size());
        repeat (copies) stream[r].push_back(b);
      end
    end

    // Place markers and mark errors
    foreach (specs[k]) begin
      for (int r = 0; r < READERS; r++) begin
        int mark_time = first_at[r][base[k] + PREAMBLE + specs[k].skew[r]];
        stream[r][first_at[r][start_time[k]]].start = 1'b1;
        stream[r][first_at[r][start_time[k]]].bank  = 1'(specs[k].bank);
        stream[r][first_at[r][start_time[k]]].clear = specs[k].clear && r == 0;
        stream[r][first_at[r][start_time[k]]].load = (specs[k].load && r == 0) ? k : -1;
        stream[r][first_at[r][start_time[k]]+NO_ESTIMATE_AT].no_estimate = specs[k].no_estimate[r];
        if (specs[k].late[r]) begin
          // Write the mark one bit late, after one more preamble bit
          logic [SYNC_W-1:0] pattern = set_bank[specs[k].bank].pattern;
          stream[r][mark_time].dec = 1'b1;
          for (int i = 0; i < SYNC_W; i++) stream[r][mark_time+1+i].dec = pattern[SYNC_W-1-i];
          mark_time++;
        end
        if (specs[k].smudge) begin
          // Flip two of the first 8 decisions after the opening, as noise early in tracking would
          int opening = first_at[r][start_time[k]] + int'(set_bank[specs[k].bank].open);
          stream[r][opening+1].dec = !stream[r][opening+1].dec;
          stream[r][opening+5].dec = !stream[r][opening+5].dec;
        end
        if (specs[k].flip[r] >= 0) begin
          stream[r][mark_time+specs[k].flip[r]].dec = !stream[r][mark_time+specs[k].flip[r]].dec;
        end
        if (specs[k].garble[r]) begin
          // Move the preamble phase by one bit below bit 128, so a window read there is one bit off
          int opening = first_at[r][start_time[k]] + int'(set_bank[specs[k].bank].open);
          for (int q = 0; q < lowest_position(specs[k].bank); q++) begin
            stream[r][opening+q].dec = stream[r][opening+q+1].dec;
          end
        end

        // Keep the random erasure flags off the mark and its early and late shifts, so that the
        // mark cases stay found, and off the 8 bits before them, so that a missing reader reads
        // its phase there
        for (int i = -BEST_WINDOW - 9; i <= int'(SYNC_W) + BEST_WINDOW; i++) stream[r][mark_time+i].erase = 1'b0;
        if (specs[k].flagged[r]) stream[r][mark_time+SYNC_W/2].erase = 1'b1;
        for (int i = 1; i <= specs[k].flag_before[r]; i++) begin
          // Flag the bits before the mark and clear their decisions, as an asperity would
          stream[r][mark_time-i].erase = 1'b1;
          stream[r][mark_time-i].dec = 1'b0;
        end
        if (specs[k].spoil[r] > 0) begin
          // Flip unflagged decisions just before the flags, which look ahead into the replaced samples, and
          // keep random flags off the two windows there
          int flag_start = mark_time - specs[k].flag_before[r];
          for (int i = 1; i <= 16; i++) stream[r][flag_start-i].erase = 1'b0;
          for (int i = 1; i <= specs[k].spoil[r]; i++) stream[r][flag_start-i].dec = !stream[r][flag_start-i].dec;
        end
        if (specs[k].errors[r] >= SYNC_W) begin
          // Erase and flag the mark and the bits after it, as a thermal asperity would
          for (int i = 0; i < SYNC_W + ERASED; i++) begin
            stream[r][mark_time+i].dec = (i % 4) < 2;
            stream[r][mark_time+i].erase = 1'b1;
          end
        end else begin
          for (int e = 0; e < specs[k].errors[r]; e++) begin
            int bit_index = (r * 5 + e * 7) % SYNC_W;
            stream[r][mark_time+bit_index].dec = !stream[r][mark_time+bit_index].dec;
          end
        end

        // Write a copy of the mark with two errors the given number of bits after it
        if (specs[k].decoy[r] > 0) begin
          logic [SYNC_W-1:0] pattern = set_bank[specs[k].bank].pattern;
          int at = mark_time + specs[k].decoy[r];
          for (int i = 0; i < SYNC_W; i++) stream[r][at+i].dec = pattern[SYNC_W-1-i] ^ (i == 4 || i == 11);
          for (int i = -BEST_WINDOW - 1; i <= int'(SYNC_W) + BEST_WINDOW; i++) stream[r][at+i].erase = 1'b0;

          // Fill the 8 decisions before the copy's window with ones, which fit no phase
          if (specs[k].blank_tail[r]) for (int i = 2; i <= 9; i++) stream[r][at-i].dec = 1'b1;
        end
      end
    end
  endtask

  // First position of a phase window, at bit 128 of the sector
  function automatic int lowest_position(input int bank);
    return (int'(set_bank[bank].open) >= AIDED_BITS) ? 0 : AIDED_BITS - int'(set_bank[bank].open);
  endfunction

  // 2T phase of a missing or far reader from the nearest window before its predicted start that
  // holds at most one flagged bit, lies past bit 128, was driven by the resolution clock and fits a
  // phase with that bit left out, or -1 without one
  function automatic int window_phase(input int r, input int base, input int predicted, input int lowest,
                                      input int resolve_clock);
    for (int i = 0; i < WINDOWS; i++) begin
      int low = predicted - 24 - 4 * i;
      int flagged = 0;
      if (low < lowest) break;
      if (due[r][base+low+7] > resolve_clock) continue;
      for (int q = low; q < low + 8; q++) begin
        if (stream[r][base+q].erase) flagged++;
      end
      if ($test$plusargs("trace_model")) begin
        string text = "";
        for (int q = low; q < low + 8; q++) text = {text, $sformatf("%0d%s ", stream[r][base+q].dec, stream[r][base+q].erase ? "*" : "")};
        $display("window %0d of reader %0d at %0d: %s", i, r, low, text);
      end
      if (flagged <= 1) begin
        for (int phase = 0; phase < 4; phase++) begin
          int errors = 0;
          for (int q = low; q < low + 8; q++) begin
            if (!stream[r][base+q].erase && stream[r][base+q].dec != (((q + phase) % 4) < 2)) errors++;
          end
          if (errors <= 1) begin
            if (i > 0) farther_windows++;
            return phase;
          end
        end
        passed_over++;
      end
    end
    no_window++;
    return -1;
  endfunction

  // 2T phase of a marked reader from the 8 decisions ending 2 bits before its first candidate
  function automatic int tail_phase(input int r, input int base, input int first);
    if (first < 25) return -1;
    for (int phase = 0; phase < 4; phase++) begin
      int errors = 0;
      for (int q = first - 25; q < first - 17; q++) begin
        if (stream[r][base+q].dec != (((q + phase) % 4) < 2)) errors++;
      end
      if (errors <= 1) return phase;
    end
    return -1;
  endfunction

  // Reference model of one sector, written from the unit's rules
  function automatic expect_t model_sector(input int k);
    expect_t result;
    sector_spec_t spec = specs[k];
    int bank = spec.bank;
    int open = int'(set_bank[bank].open);
    int window = int'(set_bank[bank].window);
    int threshold = clamp(int'(set_bank[bank].threshold), 0, 2);
    logic [SYNC_W-1:0] pattern = set_bank[bank].pattern;
    int n = int'(sector_bits_bank[bank]);
    int base[READERS];
    int mark[READERS];
    int distance[READERS];
    int first_candidate[READERS];
    int phase[READERS];
    int known[READERS];
    bit has_mark[READERS];
    bit found[READERS];
    bit judged[READERS];
    bit far[READERS];
    int implied[READERS];
    int judged_count = 0;
    int reference;
    int earliest = -1;
    int limit[READERS];
    int fall_time = -1;
    int first_clock = -1;
    int offset[READERS];
    int intact_min = -1;
    int resolve_clock = -1;

    for (int r = 0; r < READERS; r++) base[r] = first_at[r][start_time[k]] + open;
    if (spec.clear) begin
      for (int r = 0; r < READERS; r++) stored_valid[r] = 1'b0;
    end
    if (spec.load) begin
      for (int r = 0; r < READERS; r++) begin
        stored_skew[r]  = (r == 0) ? 0 : saturate_skew(spec.load_skew[r]);
        stored_valid[r] = 1'b1;
      end
    end
    result.bank = 1'(bank);
    result.n = n;
    result.base = base;
    result.words = 0;
    result.resolved = 1'b0;
    result.missing = '0;
    result.fix = '0;
    result.skew = '0;
    for (int r = 0; r < READERS; r++) result.no_estimate[r] = spec.no_estimate[r];

    // Search each reader from the opening, then take the best match in the window
    for (int r = 0; r < READERS; r++) begin
      int first = -1;
      has_mark[r] = 1'b0;
      mark[r] = 0;
      distance[r] = SYNC_W + 1;
      for (int m = SYNC_W; m <= window && (first < 0 || m <= first + BEST_WINDOW); m++) begin
        int d = 0;
        bit clean = 1'b1;
        for (int i = 0; i < SYNC_W; i++) begin
          if (stream[r][base[r]+m-SYNC_W+i].dec != pattern[SYNC_W-1-i]) d++;
          if (stream[r][base[r]+m-SYNC_W+i].erase) clean = 1'b0;
        end

        // Pass over a candidate with a flagged bit
        if (clean && first < 0 && d <= threshold) first = m;
        if (clean && first >= 0 && d < distance[r]) begin
          has_mark[r] = 1'b1;
          mark[r] = m;
          distance[r] = d;
        end
      end
      if (has_mark[r] && mark[r] > first) early_taken++;
      first_candidate[r] = first;
      known[r] = (first + BEST_WINDOW < window) ? first + BEST_WINDOW : window;
      if (has_mark[r] && (earliest < 0 || mark[r] < mark[earliest])) earliest = r;
      if (has_mark[r] && (first_clock < 0 || due[r][base[r]+known[r]-1] < first_clock))
        first_clock = due[r][base[r]+known[r]-1];
    end

    // Count each reader's bits of the sector up to the clock of the first mark
    for (int r = 0; r < READERS; r++) begin
      int taken = 0;
      while (taken < due[r].size() && due[r][taken] <= first_clock) taken++;
      offset[r] = taken - (base[r] - open);
      if (offset[r] < 0) offset[r] = 0;
    end
    for (int r = READERS - 1; r >= 0; r--) offset[r] = saturate_skew(offset[r] - offset[0]);

    // Fall markers that belong to this sector
    case (spec.fall)
      FALL_EARLY: fall_time = stream[0][base[0]+8].at;
      FALL_MID: fall_time = stream[0][base[0]+n/2+200].at;
      FALL_EXACT, FALL_SHORT: begin
        for (int r = 0; r < READERS; r++) begin
          if (stream[r][base[r]+mark[r]+n+POST_BITS].at > fall_time)
            fall_time = stream[r][base[r]+mark[r]+n+POST_BITS].at;
        end
        if (spec.fall == FALL_SHORT) fall_time--;
      end
      default: fall_time = -1;
    endcase
    if (fall_time >= 0) begin
      for (int r = 0; r < READERS; r++) stream[r][first_at[r][fall_time]].fall = 1'b1;
    end

    if (spec.fall == FALL_EARLY) begin
      result.outcome = OUT_ABORTED;
      result.reported = OUT_ABORTED;
      result.name = "aborted while searching";
      return result;
    end
    if (earliest < 0) begin
      result.outcome = OUT_FAIL;
      result.reported = OUT_FAIL;
      result.name = "sync failure";
      return result;
    end

    // Resolve found and missing readers
    for (int r = 0; r < READERS; r++) begin
      limit[r] = clamp(mark[earliest] + SKEW_LIMIT + offset[r] - offset[earliest], 0, window);
      found[r] = has_mark[r] && mark[r] <= limit[r];
      if (spec.errors[r] == 0 && (intact_min < 0 || spec.skew[r] < intact_min))
        intact_min = spec.skew[r];
    end

    // Find the clock in which every reader has a mark or has written its deadline's bits
    for (int r = 0; r < READERS; r++) begin
      int deadline = (limit[r] + BEST_WINDOW < window) ? limit[r] + BEST_WINDOW : window;
      int ready = due[r][base[r]+deadline-1] + 2;
      if (has_mark[r] && due[r][base[r]+known[r]-1] + 2 < ready) ready = due[r][base[r]+known[r]-1] + 2;
      if (ready > resolve_clock) resolve_clock = ready;
    end

    // Read found readers' phases before their first candidates
    for (int r = 0; r < READERS; r++) begin
      phase[r] = found[r] ? tail_phase(r, base[r], first_candidate[r]) : -1;
    end

    // Choose the reference reader among the found readers with valid stored skews
    for (int r = 0; r < READERS; r++) begin
      judged[r] = found[r] && stored_valid[r];
      implied[r] = mark[r] - offset[r] - stored_skew[r];
      if (judged[r]) judged_count++;
    end
    reference = earliest;
    if (judged_count == 1 || judged_count == 2) begin
      reference = -1;
      for (int r = 0; r < READERS; r++) begin
        if (judged[r] && (reference < 0 || distance[r] < distance[reference])) reference = r;
      end
    end else if (judged_count > 2) begin
      bit candidate[READERS];
      int voters = 0;
      int candidates = 0;
      bit agreed = 1'b0;

      // Take the median among the judged readers that agree in phase with most of them
      for (int r = 0; r < READERS; r++) if (judged[r] && phase[r] >= 0) voters++;
      for (int r = 0; r < READERS; r++) begin
        int votes = 0;
        for (int j = 0; j < READERS; j++) begin
          if (judged[j] && phase[j] >= 0 && judged[r] && phase[r] >= 0 &&
              (mark[j] + phase[j]) % 4 == (mark[r] + phase[r]) % 4)
            votes++;
        end
        candidate[r] = votes >= 2 && 2 * votes > voters;
        if (candidate[r]) agreed = 1'b1;
      end
      for (int r = 0; r < READERS; r++) begin
        if (!agreed) candidate[r] = judged[r];
        if (candidate[r]) candidates++;
      end
      for (int r = 0; r < READERS; r++) begin
        int rank = 0;
        for (int j = 0; j < READERS; j++) begin
          if (j != r && candidate[j] && (implied[j] < implied[r] || (implied[j] == implied[r] &&
              (distance[j] < distance[r] || (distance[j] == distance[r] && j < r)))))
            rank++;
        end
        if (candidate[r] && rank == (candidates - 1) / 2) reference = r;
      end
    end

    // Where the drive keeps bit time, an intact mark is found exactly within the spread limit
    for (int r = 0; r < READERS; r++) begin
      if (check_place && spec.errors[r] == 0) begin
        check(found[r] == (spec.skew[r] - intact_min <= SKEW_LIMIT), $sformatf(
              "sector %0d: reader %0d %0d bits behind the earliest intact mark, found %0d", k, r,
              spec.skew[r] - intact_min, found[r]));
      end
    end
    // Print the model's resolution with +trace_model
    if ($test$plusargs("trace_model")) begin
      for (int r = 0; r < READERS; r++)
        $display("model %0d: reader %0d mark %0d found %0d offset %0d stored %0d valid %0d ref %0d",
                 k, r, mark[r], found[r], offset[r], stored_skew[r], stored_valid[r], reference);
    end

    // Predict every start from the reference and judge the marks against it
    begin
      int predicted[READERS];
      int reference_mark = mark[reference];
      int phase_k = phase[reference];
      for (int r = 0; r < READERS; r++) begin
        int phase_r;
        bit off_phase;
        predicted[r] = reference_mark + offset[r] - offset[reference] +
            clamp(stored_skew[r] - stored_skew[reference], -SKEW_LIMIT, SKEW_LIMIT);

        // Read a missing reader's phase before its predicted start
        phase_r = found[r] ? phase[r] :
            window_phase(r, base[r], predicted[r], lowest_position(bank), resolve_clock);
        off_phase = phase_r >= 0 && phase_k >= 0 &&
            ((mark[r] + phase_r - reference_mark - phase_k) % 4 + 4) % 4 != 0;
        far[r] = judged_count >= 2 && judged[r] && (mark[r] - predicted[r] > 2 || predicted[r] - mark[r] > 2);
        result.fix[r] = far[r] || (judged_count >= 2 && judged[r] && off_phase);

        // Read a far reader's phase before its predicted start too, since its own mark is false
        if (far[r]) phase_r = window_phase(r, base[r], predicted[r], lowest_position(bank), resolve_clock);
        if (phase_r >= 0 && phase_k >= 0) begin
          int residue;
          residue = ((predicted[r] + phase_r - reference_mark - phase_k) % 4 + 4) % 4;
          if (residue == 1) predicted[r]--;
          else if (residue == 3) predicted[r]++;
        end
      end
      for (int r = 0; r < READERS; r++) begin
        if (!found[r] || result.fix[r]) begin
          mark[r] = (predicted[r] > limit[r]) ? limit[r] : predicted[r];
          if (mark[r] < PRE_BITS) mark[r] = PRE_BITS;
        end
      end
    end
    if (spec.expect_fix >= 0) begin
      check(result.fix == READERS'(spec.expect_fix), $sformatf(
            "sector %0d: the reference rule gives corrections %b, meant %b", k, result.fix,
            READERS'(spec.expect_fix)));
    end

    for (int r = 0; r < READERS; r++) begin
      if (spec.expect_exact) begin
        int mark_end = track_base[k] + PREAMBLE + SYNC_W + spec.skew[r];
        check(mark[r] == first_at[r][mark_end] - base[r] && (found[r] || spec.errors[r] >= SYNC_W),
              $sformatf(
              "sector %0d: reader %0d starts at %0d, found %0d, its mark ends at %0d", k, r,
              mark[r], found[r], first_at[r][mark_end] - base[r]));
      end
      if (!found[r]) begin
        result.missing[r] = 1'b1;

        // Check the start against the mark that the reader missed, where the drive keeps bit time
        if (check_place && spec.errors[r] >= SYNC_W) begin
          int mark_end = track_base[k] + PREAMBLE + SYNC_W + spec.skew[r];
          check(mark[r] == first_at[r][mark_end] - base[r], $sformatf(
                "sector %0d: missing reader %0d placed at %0d, its mark ends at %0d", k, r, mark[r],
                first_at[r][mark_end] - base[r]));
        end
      end
      if (spec.flagged[r]) begin
        check(result.missing[r], $sformatf("sector %0d: reader %0d with a flagged bit in its mark is missing", k, r));
      end
      if (spec.errors[r] >= SYNC_W) begin
        check(result.missing[r], $sformatf(
              "sector %0d: reader %0d with an erased mark is missing", k, r));
      end
    end
    for (int r = 0; r < READERS; r++) begin
      result.skew[r]  = SKEW_W'(saturate_skew(mark[r] - mark[0]));
      result.first[r] = mark[r] - PRE_BITS;
    end
    begin
      int measured[READERS];
      for (int r = 0; r < READERS; r++) begin
        measured[r] = (found[r] && !result.fix[r]) ? mark[r] - offset[r] - implied[reference] :
            stored_skew[r];
      end
      for (int r = 0; r < READERS; r++) begin
        stored_skew[r] = saturate_skew(measured[r] - measured[0]);
        if (found[r] && !result.fix[r]) stored_valid[r] = 1'b1;

        // Measure a reader corrected for distance again in the next sector
        if (far[r]) stored_valid[r] = 1'b0;
      end

      // Let a load in the same clock win over the store
      if (spec.load_at_store) begin
        for (int r = 0; r < READERS; r++) begin
          stored_skew[r]  = (r == 0) ? 0 : saturate_skew(spec.load_skew[r]);
          stored_valid[r] = 1'b1;
        end
      end
    end
    result.resolved = 1'b1;
    result.words = (n + PRE_BITS + POST_BITS) / LANES;
    result.outcome = OUT_FOUND;
    result.reported = OUT_FOUND;
    result.name = (result.missing != 0) ? "found with missing readers" : "found";

    // Apply the fall rule per reader
    if (fall_time >= 0) begin
      for (int r = 0; r < READERS; r++) begin
        if (first_at[r][fall_time] - base[r] < mark[r] + n + POST_BITS) result.outcome = OUT_ABORTED;
      end
      // These falls come long after word 4, so the sector has already reported found
      if (result.outcome == OUT_ABORTED) result.name = "aborted while delivering";
    end

    // Note the lane of each found mark's last bit
    for (int r = 0; r < READERS && r < 4; r++) begin
      if (found[r]) lane_hits[spec.errors[r]][(base[r]+mark[r]-1)%4]++;
    end
    return result;
  endfunction

  // Give every bit the clock in which it is driven
  task automatic plan_drive(input drive_e mode);
    int taken[READERS];
    int reference = 0;
    int clock = 0;
    bit busy = 1'b1;
    for (int r = 0; r < READERS; r++) begin
      taken[r] = 0;
      due[r].delete();
    end
    if (mode == DRIVE_PACED) begin
      // Pace by bit time, so a dropped or repeated bit moves the count but not the clock
      for (int r = 0; r < READERS; r++) begin
        foreach (stream[r][i]) due[r].push_back(stream[r][i].at / PACE);
      end
      return;
    end
    while (busy) begin
      reference += (mode == DRIVE_FULL) ? LANES : $urandom_range(0, LANES);
      busy = 1'b0;
      for (int r = 0; r < READERS; r++) begin
        int count = (mode == DRIVE_FULL) ? LANES : $urandom_range(0, LANES);
        int length = stream[r].size();
        if (mode == DRIVE_RANDOM) begin
          if (taken[r] + count > reference + DRIFT)
            count = clamp(reference + DRIFT - taken[r], 0, LANES);
          if (taken[r] + count < reference - DRIFT)
            count = clamp(reference - DRIFT - taken[r], 0, LANES);
        end
        if (taken[r] + count > length) count = length - taken[r];
        repeat (count) due[r].push_back(clock);
        taken[r] += count;
        if (taken[r] < length) busy = 1'b1;
      end
      clock++;
    end
  endtask

  // Drive the streams on the planned clocks
  task automatic drive();
    int taken[READERS];
    int clock = 0;
    bit busy = 1'b1;
    for (int r = 0; r < READERS; r++) taken[r] = 0;
    while (busy) begin
      @(posedge clk);
      busy = 1'b0;
      skew_clear <= 1'b0;
      drive_load <= 1'b0;
      for (int r = 0; r < READERS; r++) begin
        sol_bits_t word;
        int count = 0;
        while (taken[r] + count < due[r].size() && due[r][taken[r]+count] == clock) count++;
        word.count = 3'(count);
        word.bank  = 1'($urandom_range(0, 1));
        word.no_estimate = 1'b0;
        for (int i = 0; i < LANES; i++) begin
          if (i < count) begin
            stream_bit_t b = stream[r][taken[r]+i];
            word.y[i] = b.y;
            word.dec[i] = b.dec;
            word.erase[i] = b.erase;
            word.start[i] = b.start;
            word.fall[i] = b.fall;
            if (b.start) word.bank = b.bank;
            if (b.no_estimate) word.no_estimate = 1'b1;
            if (b.clear) skew_clear <= 1'b1;
            if (b.load >= 0) begin
              drive_load <= 1'b1;
              for (int j = 0; j < READERS; j++) drive_value[j] <= SKEW_W'(specs[b.load].load_skew[j]);
            end
          end else begin
            // Unused lanes carry noise, including marker flags, to show they are ignored
            word.y[i] = Y_W'($urandom);
            word.dec[i] = 1'($urandom_range(0, 1));
            word.erase[i] = 1'($urandom_range(0, 1));
            word.start[i] = ($urandom_range(0, 7) == 0);
            word.fall[i] = ($urandom_range(0, 7) == 0);
          end
        end
        taken[r] += count;
        if (taken[r] < due[r].size()) busy = 1'b1;
        bits[r] <= word;
      end
      clock++;
    end
    @(posedge clk);
    skew_clear <= 1'b0;
    drive_load <= 1'b0;
    for (int r = 0; r < READERS; r++) bits[r] <= '0;
  endtask

  // Compare the aligned stream and the events with the model
  function automatic bit word_matches(input expect_t exp, input int w);
    for (int r = 0; r < READERS; r++) begin
      for (int i = 0; i < LANES; i++) begin
        stream_bit_t b = stream[r][exp.base[r]+exp.first[r]+LANES*w+i];
        if (out.y[r][i] !== b.y || out.erase[r][i] !== b.erase) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void skip_silent_sectors();
    while (word_sector < expected.size() && expected[word_sector].words == 0) word_sector++;
  endfunction

  always @(posedge clk) begin
    bit reporting;
    expect_t exp;
    int quarter;
    if (checking && rst_n) begin
      reporting = 1'b0;
      skip_silent_sectors();
      if (out.valid) begin
        if (word_sector >= expected.size()) begin
          check(1'b0, "aligned word with no sector expected");
        end else begin
          exp = expected[word_sector];
          quarter = exp.n / LANES;
          check(out.first == (word_index == 0), $sformatf(
                "sector %0d word %0d: first flag", word_sector, word_index));
          check(out.data == (word_index >= 2 && word_index <= quarter + 1), $sformatf(
                "sector %0d word %0d: data flag", word_sector, word_index));
          check(out.last == (word_index == quarter + 1), $sformatf(
                "sector %0d word %0d: last flag", word_sector, word_index));
          check(out.bank == exp.bank, $sformatf("sector %0d: bank", word_sector));
          check(word_matches(exp, word_index), $sformatf(
                "sector %0d word %0d: samples", word_sector, word_index));
          reporting = word_index == REPORT_WORD;
          word_index++;
          if (word_index == exp.words) begin
            check(exp.outcome == OUT_FOUND, $sformatf(
                  "sector %0d delivered in full but should abort", word_sector));
            word_sector++;
            word_index = 0;
          end
        end
      end
      if (out.aborted) begin
        check(
            word_sector < expected.size() && expected[word_sector].outcome == OUT_ABORTED && word_index > 0,
            $sformatf("unexpected abort on the aligned stream at sector %0d", word_sector));
        word_sector++;
        word_index = 0;
      end
      if (evt.valid) begin
        if (evt_index >= expected.size()) begin
          check(1'b0, "event with no sector expected");
        end else begin
          exp = expected[evt_index];
          check(
              evt.sync_fail == (exp.reported == OUT_FAIL) && evt.aborted == (exp.reported == OUT_ABORTED),
              $sformatf(
              "sector %0d: outcome %0d/%0d, expected %s",
              evt_index,
              evt.sync_fail,
              evt.aborted,
              exp.name
              ));
          check(evt.missing == exp.missing, $sformatf(
                "sector %0d: missing %b, expected %b", evt_index, evt.missing, exp.missing));
          check(evt.skew == exp.skew, $sformatf("sector %0d: skews differ", evt_index));
          check(evt.skew_fix == (exp.resolved ? exp.fix : '0), $sformatf(
                "sector %0d: skew_fix %b, expected %b", evt_index, evt.skew_fix, exp.fix));
          check(evt.no_estimate == exp.no_estimate, $sformatf(
                "sector %0d: no_estimate %b, expected %b", evt_index, evt.no_estimate,
                exp.no_estimate));
          for (int r = 0; r < READERS; r++) begin
            check(skew_stored[r] == SKEW_W'(exp.stored[r]) && skew_valid[r] == exp.valid[r], $sformatf(
                  "sector %0d: reader %0d stored skew %0d valid %0d, expected %0d valid %0d", evt_index, r,
                  $signed(skew_stored[r]), skew_valid[r], exp.stored[r], exp.valid[r]));
          end
          if (exp.reported == OUT_FOUND)
            check(reporting, $sformatf("sector %0d: event not with word 4", evt_index));
          $display("[%0d] sector %0d: %s, missing %b, skew_fix %b", clocks, evt_index, exp.name,
                   evt.missing, evt.skew_fix);
          evt_index++;
        end
      end
    end
  end

  // Run one list of sectors
  task automatic run_phase(input string name, input drive_e mode);
    $display("[%0d] phase: %s, %0d sectors", clocks, name, specs.size());
    build_streams();
    plan_drive(mode);
    expected.delete();
    foreach (specs[k]) begin
      expect_t exp = model_sector(k);
      for (int r = 0; r < READERS; r++) begin
        exp.stored[r] = stored_skew[r];
        exp.valid[r]  = stored_valid[r];
      end
      expected.push_back(exp);
    end
    store_sector = -1;
    foreach (specs[k]) if (specs[k].load_at_store) store_sector = k;
    stage2_count = 0;
    evt_index = 0;
    word_sector = 0;
    word_index = 0;
    checking = 1'b1;
    drive();
    for (int i = 0; i < SETTLE_CLOCKS && evt_index < expected.size(); i++) @(posedge clk);
    skip_silent_sectors();
    check(evt_index == expected.size(), $sformatf(
          "%s: %0d of %0d events seen", name, evt_index, expected.size()));
    check(word_sector == expected.size(), $sformatf(
          "%s: delivery stopped at sector %0d", name, word_sector));
    checking = 1'b0;
  endtask

  function automatic sector_spec_t plain(input int bank);
    sector_spec_t spec;
    spec.bank = bank;
    spec.lead = 0;
    spec.fall = FALL_NONE;
    spec.clear = 1'b0;
    spec.load = 1'b0;
    spec.load_at_store = 1'b0;
    spec.smudge = 1'b0;
    spec.expect_fix = -1;
    spec.expect_exact = 1'b0;
    for (int r = 0; r < READERS; r++) begin
      spec.skew[r] = 0;
      spec.errors[r] = 0;
      spec.slip[r] = 0;
      spec.late_slip[r] = 0;
      spec.skip_before[r] = 0;
      spec.repeat_before[r] = 0;
      spec.flip[r] = -1;
      spec.decoy[r] = 0;
      spec.blank_tail[r] = 1'b0;
      spec.flag_before[r] = 0;
      spec.spoil[r] = 0;
      spec.late[r] = 1'b0;
      spec.no_estimate[r] = 1'b0;
      spec.flagged[r] = 1'b0;
      spec.garble[r] = 1'b0;
      spec.load_skew[r] = 0;
    end
    return spec;
  endfunction

  task automatic apply_reset();
    rst_n <= 1'b0;
    for (int r = 0; r < READERS; r++) begin
      stored_skew[r]  = 0;
      stored_valid[r] = 1'b0;
    end
    repeat (3) begin
      @(posedge clk);
      check(out == '0 && evt == '0, "outputs clear in reset");
    end
    rst_n <= 1'b1;
  endtask

  initial begin
    sector_spec_t spec;
    for (int r = 0; r < READERS; r++) begin
      bits[r] = '0;
      stored_skew[r] = 0;
    end
    foreach (lane_hits[e, l]) lane_hits[e][l] = 0;
    set_banks(256, 512);
    apply_reset();

    // Mark errors at every lane offset, four bits every clock
    specs.delete();
    for (int errors = 0; errors < 4; errors++) begin
      for (int lead = 0; lead < 4; lead++) begin
        spec = plain(lead % 2);
        spec.lead = lead;
        for (int r = 0; r < READERS; r++) begin
          spec.skew[r]   = r + lead;
          spec.errors[r] = (errors + r) % 4;
        end
        specs.push_back(spec);
      end
    end
    foreach (specs[k]) specs[k].clear = 1'b1;
    run_phase("mark errors and lane offsets", DRIVE_FULL);
    for (int e = 0; e < 3; e++) begin
      $display("marks found with %0d errors, by lane of the last bit: %0d %0d %0d %0d", e,
               lane_hits[e][0], lane_hits[e][1], lane_hits[e][2], lane_hits[e][3]);
      for (int l = 0; l < 4; l++)
      check(lane_hits[e][l] > 0, $sformatf("mark with %0d errors ending in lane %0d", e, l));
    end

    // Skews, missing readers and sync failures with random bit counts
    apply_reset();
    specs.delete();
    spec = plain(0);
    for (int r = 0; r < READERS; r++) spec.skew[r] = 24 * r;
    spec.errors[1] = 16;
    specs.push_back(spec);  // missing reader after reset
    spec = plain(0);
    specs.push_back(spec);  // no skew
    spec = plain(0);
    spec.skew[1] = SKEW_SPREAD;
    if (READERS > 2) spec.skew[2] = 32;
    specs.push_back(spec);  // +64
    spec = plain(1);
    spec.skew[0] = SKEW_SPREAD;
    if (READERS > 2) spec.skew[2] = 20;
    specs.push_back(spec);  // -64
    spec = plain(0);
    spec.skew[1] = SKEW_LIMIT;
    specs.push_back(spec);  // +65
    spec = plain(1);
    spec.skew[0] = SKEW_LIMIT;
    if (READERS > 2) spec.skew[2] = 1;
    specs.push_back(spec);  // -65
    spec = plain(0);
    spec.skew[1] = SKEW_LIMIT + 1;
    specs.push_back(spec);  // +66
    spec = plain(0);
    for (int r = 0; r < READERS; r++) spec.skew[r] = (r == 0) ? 0 : 40 - 20 * (r % 2);
    specs.push_back(spec);  // measure skews
    spec.errors[1] = 16;
    specs.push_back(spec);  // missing reader after a measured sector
    spec.errors[1] = 0;
    spec.flagged[1] = 1'b1;
    specs.push_back(spec);  // intact mark with one flagged bit
    spec.flagged[1] = 1'b0;
    spec = plain(0);
    for (int r = 1; r < READERS; r++) spec.skew[r] = SKEW_LIMIT;
    specs.push_back(spec);  // measure the leading reader
    spec.errors[0] = 16;
    specs.push_back(spec);  // leading reader misses its mark at the limit
    spec = plain(1);
    for (int r = 0; r < READERS; r++) spec.errors[r] = 16;
    specs.push_back(spec);  // no mark anywhere
    spec = plain(0);
    specs.push_back(spec);  // recovers
    foreach (specs[k]) specs[k].clear = 1'b1;
    run_phase("skews and missing readers", DRIVE_RANDOM);

    // Missing readers whose stored skew is one or two bits off
    apply_reset();
    specs.delete();
    for (int shift = -2; shift <= 2; shift++) begin
      spec = plain(0);
      for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
      specs.push_back(spec);  // measure the skews
      spec.skew[1]   = 10 + shift;
      spec.errors[1] = 16;
      specs.push_back(spec);  // reader 1 moved by shift bits and misses its mark
    end
    foreach (specs[k]) specs[k].clear = 1'b1;
    run_phase("missing readers off their stored skew", DRIVE_RANDOM);

    // Missing readers after sectors whose acquisition dropped or repeated preamble bits
    apply_reset();
    specs.delete();
    for (int measured = -2; measured <= 2; measured++) begin
      for (int missed = -2; missed <= 2; missed++) begin
        if (measured != missed && (measured == 0 || missed == 0 || measured + missed == 0)) begin
          // Slips move the counts, so the stored skews hold and no mark is corrected
          spec = plain(0);
          spec.expect_fix = 0;
          for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
          spec.slip[1] = measured;
          if (READERS > 2) spec.slip[2] = -measured;
          specs.push_back(spec);  // measure the skews
          spec.slip[1] = missed;
          if (READERS > 2) spec.slip[2] = 0;
          spec.slip[0] = (missed + 1) % 2;
          spec.errors[1] = 16;
          specs.push_back(spec);  // reader 1 misses its mark
        end
      end
    end
    spec = plain(0);
    spec.clear = 1'b1;
    spec.skew[1] = SKEW_LIMIT;
    specs.push_back(spec);  // +65 is found
    spec.skew[1] = SKEW_LIMIT + 1;
    specs.push_back(spec);  // +66 is missing
    spec = plain(0);
    spec.clear = 1'b1;
    spec.skew[READERS-1] = SKEW_SPREAD;
    spec.slip[READERS-1] = -2;
    specs.push_back(spec);  // a reader at the full spread counts two bits more
    spec = plain(1);
    spec.clear = 1'b1;
    spec.skew[0] = SKEW_SPREAD;
    spec.slip[0] = -2;
    spec.slip[1] = 2;
    specs.push_back(spec);  // the same with reader 0 last
    spec = plain(1);
    spec.clear = 1'b1;
    for (int r = 1; r < READERS; r++) spec.skew[r] = SKEW_SPREAD - r;
    spec.slip[0] = 1;
    specs.push_back(spec);  // measure the leading reader
    spec.clear = 1'b0;
    spec.slip[0] = -1;
    spec.slip[1] = 1;
    spec.errors[0] = 16;
    specs.push_back(spec);  // leading reader misses its mark
    check_place = 1'b1;
    run_phase("missing readers after bit slips in acquisition", DRIVE_PACED);

    // Missing readers that slip after their first 8 decisions, before or after the first mark
    apply_reset();
    specs.delete();
    for (int repeated = 0; repeated < 2; repeated++) begin
      spec = plain(repeated);
      spec.clear = 1'b1;
      spec.expect_fix = 0;
      for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
      specs.push_back(spec);  // measure the skews
      spec.clear = 1'b0;
      spec.errors[1] = 16;
      if (repeated) spec.repeat_before[1] = 40;
      else spec.skip_before[1] = 40;
      specs.push_back(spec);  // reader 1 slips 40 bits before its mark, which it misses
      spec = plain(repeated);
      spec.clear = 1'b1;
      spec.expect_fix = 0;
      spec.skew[READERS-1] = 50;
      specs.push_back(spec);  // measure one reader 50 bits late
      spec.clear = 1'b0;
      spec.errors[READERS-1] = 16;
      if (repeated) spec.repeat_before[READERS-1] = 30;
      else spec.skip_before[READERS-1] = 30;
      specs.push_back(spec);  // it slips after the first mark and misses its own
      spec.errors[READERS-1] = 0;
      spec.skip_before[READERS-1] = 0;
      spec.repeat_before[READERS-1] = 0;
      spec.errors[0] = 16;
      if (repeated) spec.repeat_before[0] = 20;
      else spec.skip_before[0] = 20;
      specs.push_back(spec);  // reader 0 slips and misses its mark
    end
    run_phase("missing readers that slip after their first decisions", DRIVE_PACED);

    // Missing readers one bit off their stored skew whose flags reach the bits before the mark
    apply_reset();
    specs.delete();
    for (int shift = -1; shift <= 1; shift += 2) begin
      for (int flags = 12; flags <= 20; flags += 8) begin
        spec = plain(0);
        spec.clear = 1'b1;
        spec.expect_fix = 0;
        for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
        specs.push_back(spec);  // measure the skews
        spec.clear = 1'b0;
        spec.expect_exact = 1'b1;
        spec.skew[1] = 10 + shift;
        spec.errors[1] = 16;
        spec.flag_before[1] = flags;
        spec.garble[1] = 1'b1;
        specs.push_back(spec);  // reader 1 moves by one bit and reads its phase further back
      end
    end
    run_phase("missing readers with flags before their marks", DRIVE_PACED);

    // Missing readers whose first window clear of flags holds wrong decisions next to them
    apply_reset();
    specs.delete();
    for (int shift = -1; shift <= 1; shift += 2) begin
      spec = plain(0);
      spec.clear = 1'b1;
      spec.expect_fix = 0;
      for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
      specs.push_back(spec);  // measure the skews
      spec.clear = 1'b0;
      spec.expect_exact = 1'b1;
      spec.skew[1] = 10 + shift;
      spec.errors[1] = 16;
      spec.flag_before[1] = 20;
      spec.spoil[1] = 3;
      spec.garble[1] = 1'b1;
      specs.push_back(spec);  // reader 1 passes over that window and reads the next one
    end
    passed_over = 0;
    run_phase("missing readers with wrong decisions next to the flags", DRIVE_PACED);
    check(passed_over > 0, "a usable window that fits no phase is passed over");

    // Missing readers with no window clear of flags, or none past bit 128, have no phase
    apply_reset();
    specs.delete();
    spec = plain(0);
    spec.clear = 1'b1;
    spec.expect_fix = 0;
    for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
    specs.push_back(spec);  // measure the skews
    spec.clear = 1'b0;
    spec.expect_exact = 1'b1;
    spec.errors[1] = 16;
    spec.flag_before[1] = 44;
    spec.garble[1] = 1'b1;
    specs.push_back(spec);  // every window of reader 1 is flagged, so it stays at its prediction
    spec = plain(0);
    spec.clear = 1'b1;
    spec.expect_fix = 0;
    spec.skew[0] = 60;
    for (int r = 2; r < READERS; r++) spec.skew[r] = 30;
    specs.push_back(spec);  // measure reader 1, 60 bits ahead of reader 0
    spec.clear = 1'b0;
    spec.expect_exact = 1'b1;
    spec.errors[1] = 16;
    spec.flag_before[1] = 16;
    spec.garble[1] = 1'b1;
    specs.push_back(spec);  // its only windows clear of flags lie before bit 128
    run_phase("missing readers without a phase window", DRIVE_PACED);

    // A missing reader one bit off its stored skew with no window has no phase to correct it
    apply_reset();
    specs.delete();
    for (int shift = -1; shift <= 1; shift += 2) begin
      spec = plain(0);
      spec.clear = 1'b1;
      spec.expect_fix = 0;
      for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
      specs.push_back(spec);  // measure the skews
      spec.clear = 1'b0;
      spec.skew[1] = 10 + shift;
      spec.errors[1] = 16;
      spec.flag_before[1] = 44;
      specs.push_back(spec);  // reader 1 stays at its prediction, one bit off its mark
    end
    check_place = 1'b0;
    run_phase("a missing reader one bit off without a phase window", DRIVE_PACED);

    // Skews loaded after reset place a reader that misses the first mark
    apply_reset();
    specs.delete();
    spec = plain(0);
    spec.load = 1'b1;
    spec.expect_fix = 0;
    spec.expect_exact = 1'b1;
    for (int r = 0; r < READERS; r++) begin
      spec.skew[r] = 17 * r + 3;
      spec.load_skew[r] = 17 * r;
    end
    spec.errors[1] = 16;
    specs.push_back(spec);  // reader 1 misses the first mark after reset and is placed from the load
    spec.load = 1'b0;
    spec.errors[1] = 0;
    specs.push_back(spec);  // every reader agrees with the loaded skews
    spec = plain(1);
    spec.clear = 1'b1;
    spec.expect_fix = 0;
    for (int r = 0; r < READERS; r++) spec.skew[r] = 12 * r;
    spec.load_at_store = 1'b1;
    for (int r = 0; r < READERS; r++) spec.load_skew[r] = (r % 2) ? 40 - r : 5 * r;
    specs.push_back(spec);  // a load in the clock in which the sector stores its skews wins
    spec = plain(0);
    spec.expect_fix = 0;
    spec.expect_exact = 1'b1;
    for (int r = 0; r < READERS; r++) spec.skew[r] = (r % 2) ? 40 - r : 5 * r;
    spec.errors[READERS-1] = 16;
    specs.push_back(spec);  // the next sector is judged and placed from the loaded skews
    spec.errors[READERS-1] = 0;
    spec.clear = 1'b1;
    spec.load = 1'b1;
    for (int r = 0; r < READERS; r++) spec.load_skew[r] = 64 - 9 * r;
    spec.expect_fix = -1;
    spec.expect_exact = 1'b0;
    specs.push_back(spec);  // a load wins over a clear at the same marker and the marks are judged
    store_loads = 0;
    run_phase("stored skews loaded by firmware", DRIVE_FULL);
    check(store_loads == 1, "one load in the clock of a sector's store");
    check(farther_windows > 0 && no_window > 0, "missing readers with a farther window and with none");
    $display("missing readers with a phase window before window 0: %0d, with no window: %0d", farther_windows,
             no_window);

    // Gate falls
    specs.delete();
    spec = plain(0);
    for (int r = 0; r < READERS; r++) spec.skew[r] = 16 * r;
    spec.fall = FALL_EXACT;
    spec.clear = 1'b1;
    specs.push_back(spec);
    spec.clear = 1'b0;
    spec.fall = FALL_SHORT;
    specs.push_back(spec);
    spec.fall = FALL_MID;
    specs.push_back(spec);
    spec.fall = FALL_EARLY;
    specs.push_back(spec);
    spec.fall = FALL_NONE;
    spec.bank = 1;
    specs.push_back(spec);
    run_phase("gate falls", DRIVE_RANDOM);

    // Reset in mid-delivery, then a sector that starts in the first clock after it
    specs.delete();
    spec = plain(0);
    specs.push_back(spec);
    build_streams();
    plan_drive(DRIVE_RANDOM);
    fork
      drive();
      begin
        repeat (150) @(posedge clk);
      end
    join_any
    disable fork;
    apply_reset();
    specs.delete();
    spec = plain(1);
    for (int r = 0; r < READERS; r++) spec.skew[r] = 8 * (READERS - r);
    specs.push_back(spec);
    spec.bank = 0;
    specs.push_back(spec);
    run_phase("after a reset in mid-delivery", DRIVE_RANDOM);

    // Marks whose first acceptable candidate is early, up to the spread limit
    // The pattern 0FFF after the preamble's 00 matches two bits early with distance 2. A flipped
    // mark bit 10 leaves the true mark at distance 1 and one bit early at distance 2.
    apply_reset();
    specs.delete();
    set_bank[0].pattern = 16'h0FFF;
    early_taken = 0;
    spec = plain(0);
    spec.expect_exact = 1'b1;
    spec.skew[1] = SKEW_SPREAD;
    spec.flip[1] = 10;
    if (READERS > 2) spec.skew[2] = 32;
    specs.push_back(spec);  // reader 1 at the limit, first acceptable one bit early
    spec.no_estimate[0] = 1'b1;
    specs.push_back(spec);  // the same with valid stored skews
    spec = plain(0);
    spec.expect_exact = 1'b1;
    spec.clear = 1'b1;
    spec.skew[0] = SKEW_SPREAD;
    spec.flip[0] = 10;
    spec.flip[READERS-1] = 10;
    spec.no_estimate[READERS-1] = 1'b1;
    specs.push_back(spec);  // reader 0 at the limit
    run_phase("best match after an early candidate", DRIVE_FULL);
    check(early_taken > 0, "a mark later than its first acceptable candidate");
    $display("marks taken after their first acceptable candidate: %0d", early_taken);
    set_banks(256, 512);

    // Stored skews after reset, a late reference mark and a skew clear
    apply_reset();
    specs.delete();
    spec = plain(0);
    spec.expect_fix = 0;
    spec.expect_exact = 1'b1;
    spec.skew[1] = 40;
    if (READERS > 2) spec.skew[2] = 20;
    specs.push_back(spec);  // first sector after reset uses and stores the measured skews
    specs.push_back(spec);  // the same skews agree with the stored ones
    spec.late[0] = 1'b1;
    spec.flip[0] = 3;
    spec.expect_fix = 1;
    specs.push_back(spec);  // reader 0 one bit late is corrected, the others keep their marks
    spec.smudge = 1'b1;
    specs.push_back(spec);  // the same with no phase in the first 8 decisions
    spec.smudge = 1'b0;
    spec.late[0] = 1'b0;
    spec.flip[0] = -1;
    spec.skip_before[0] = 20;
    spec.repeat_before[0] = 8;
    spec.expect_fix = 0;
    specs.push_back(spec);  // reader 0 slips in its preamble and back 8 bits before its mark, and keeps it
    spec.skip_before[0] = 0;
    spec.repeat_before[0] = 0;
    spec.late[0] = 1'b1;
    spec.expect_fix = 1;
    if (READERS > 2) specs.push_back(spec);  // an exact mark one bit late is corrected too
    spec.late[0] = 1'b0;
    spec = plain(1);
    spec.expect_fix = 0;
    spec.expect_exact = 1'b1;
    spec.clear = 1'b1;
    spec.skew[1] = 30;
    if (READERS > 2) spec.skew[2] = 50;
    specs.push_back(spec);  // new skews after a clear are measured afresh
    spec.clear = 1'b0;
    specs.push_back(spec);  // and then agree
    spec.skew[1] = 31;
    specs.push_back(spec);  // a skew one bit off keeps the preamble phase with its mark
    spec.skew[1] = 35;
    spec.expect_fix = 2;
    spec.expect_exact = 1'b0;
    specs.push_back(spec);  // a changed skew without a clear is corrected
    spec.skew[1] = 31;
    spec.expect_fix = 0;
    spec.errors[1] = 16;
    spec.late[0] = 1'b1;
    spec.flip[0] = 3;
    if (READERS > 2) spec.expect_fix = 1;
    specs.push_back(spec);  // a missing reader with a late reader 0
    spec = plain(0);
    spec.clear = 1'b1;
    spec.expect_fix = 0;
    spec.skew[READERS-1] = 60;
    specs.push_back(spec);  // measure one reader 60 bits late
    spec = plain(0);
    spec.expect_fix = 1 << (READERS - 1);
    specs.push_back(spec);  // it moves to the others without a clear and is placed ahead
    spec = plain(0);
    spec.clear = 1'b1;
    spec.skew[1] = 37;
    if (READERS > 2) spec.skew[2] = 14;
    spec.errors[0] = 16;
    if (READERS > 2) specs.push_back(spec);  // reader 0 misses its mark while no skew is valid
    spec.clear = 1'b0;
    spec.expect_exact = 1'b1;
    spec.expect_fix = 0;
    spec.errors[0] = 0;
    spec.errors[1] = 16;
    if (READERS > 2) specs.push_back(spec);  // reader 1 placed from skews stored without reader 0
    spec.errors[1] = 0;
    if (READERS > 2) specs.push_back(spec);  // and every reader agrees
    spec = plain(0);
    spec.clear = 1'b1;
    spec.expect_fix = 0;
    spec.skew[READERS-1] = 48;
    specs.push_back(spec);  // measure one reader 48 bits late
    spec.clear = 1'b0;
    spec.expect_exact = 1'b1;
    spec.late_slip[READERS-1] = 2;
    specs.push_back(spec);  // it drops 2 bits after the first mark and keeps its own mark
    ahead_waits = 0;
    run_phase("stored skews and the reference", DRIVE_FULL);
    check(ahead_waits > 0, "delivery waits for a corrected start ahead of the writes");
    $display("clocks waiting for a corrected start ahead of the writes: %0d", ahead_waits);

    // A false mark taken after reset, when no reader is judged, is relearned
    apply_reset();
    specs.delete();
    spec = plain(0);
    spec.expect_fix = 0;
    for (int r = 0; r < READERS; r++) spec.skew[r] = 5 * r;
    spec.errors[READERS-1] = 3;
    spec.decoy[READERS-1] = 39;
    specs.push_back(spec);  // the last reader misses its own mark and takes a copy 39 bits late
    spec.errors[READERS-1] = 0;
    spec.decoy[READERS-1] = 0;
    spec.expect_fix = 1 << (READERS - 1);
    specs.push_back(spec);  // its right mark is corrected once
    spec.expect_fix = 0;
    spec.expect_exact = 1'b1;
    specs.push_back(spec);  // then it starts at its own mark and stores its skew again
    specs.push_back(spec);  // and agrees with the others
    specs.push_back(spec);
    run_phase("a false mark stored after reset", DRIVE_FULL);

    // A late mark whose implied position ties with a reader one bit off its stored skew
    if (READERS > 2) begin
      apply_reset();
      specs.delete();
      spec = plain(0);
      spec.clear = 1'b1;
      spec.expect_fix = 0;
      spec.expect_exact = 1'b1;
      for (int r = 0; r < READERS; r++) spec.skew[r] = 12 * r;
      specs.push_back(spec);  // measure the skews
      spec.clear = 1'b0;
      specs.push_back(spec);  // and judge them
      spec.skew[2] = 25;
      if (READERS > 3) spec.skew[3] = 37;
      spec.late[0] = 1'b1;
      spec.expect_fix = 1;
      specs.push_back(spec);  // readers 2 and up one bit later than stored, reader 0 one bit late
      spec.skew[2] = 26;
      spec.late[0] = 1'b0;
      spec.skew[1] = 11;
      spec.expect_fix = 0;
      specs.push_back(spec);  // two readers off their stored skews in opposite directions
      run_phase("a late mark against a stored skew one bit off", DRIVE_FULL);
    end

    // A reader that takes a false mark in its data is placed by the windows before its prediction
    apply_reset();
    specs.delete();
    for (int shift = -1; shift <= 1; shift += 2) begin
      spec = plain(0);
      spec.clear = 1'b1;
      spec.expect_fix = 0;
      for (int r = 0; r < READERS; r++) spec.skew[r] = 10 * r;
      specs.push_back(spec);  // measure the skews
      spec.clear = 1'b0;
      spec.expect_fix = 2;
      spec.expect_exact = 1'b1;
      spec.skew[1] = 10 + shift;
      spec.errors[1] = 3;
      spec.decoy[1] = 40;
      spec.blank_tail[1] = 1'b1;
      specs.push_back(spec);  // reader 1 moves by one bit and takes a copy 40 bits after its mark
    end
    run_phase("a false mark in the data placed by the phase windows", DRIVE_FULL);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sol_sync_tb failed");
    $finish;
  end

endmodule
