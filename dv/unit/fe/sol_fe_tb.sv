// Front-end acquisition, erasure and loop testbench

module sol_fe_tb;

  import sol_pkg::*;

  localparam int FE_LAT = 10;
  localparam int LEAD = 15;
  localparam int WINDOW = 16;
  localparam int APPLY = 32;
  localparam int SECTOR_BLOCKS = 90;
  localparam int SECTORS = 40;
  localparam int BLOCKS = (SECTORS + 1) * SECTOR_BLOCKS;
  localparam int SETTLE = 8;
  localparam int BURST_BLOCK = 5;
  localparam int RESTART_AT = 20;
  localparam int TAIL_BLOCKS = 24;
  localparam int HOLD_BLOCKS = 64;
  localparam int SPAN_BLOCKS = 40;
  localparam int SPAN_AT = 4 * 20 + 2;
  localparam int SPAN_WIDTH = 12;
  localparam int SPAN_LEVEL = 31;
  localparam int SPAN_FIRST = SPAN_AT - 12;
  localparam int SPAN_LAST = SPAN_AT + 29;
  localparam int QUIET_LEN = 24;
  localparam int PREAMBLE_BLOCKS = 96;
  localparam int PREAMBLE_LEVEL = 12;
  localparam real PREAMBLE_RATE = 0.9375;
  localparam int TAIL_AT = 40;
  localparam int TAIL_LENGTH = 60;
  localparam int TAIL_LEVEL = 80;
  localparam int RELEASE_SLACK = 40;
  localparam int TA_LEAD_MIN = 8;
  localparam int LAG_MIN = 40;
  localparam int LAG_MAX = 46;
  localparam int FROZEN_BLOCKS = 60;
  localparam int ADAPT_BLOCKS = 160;
  localparam int ADAPT_SHIFT = 4;
  localparam int ONES_ADC = 20;
  localparam int ONES_LEVEL = 64;
  localparam int PRESET_BLOCKS = 140;
  localparam int PRESET_LEVEL = 29;
  localparam int PRESET_ERROR = 10;
  localparam int TONE_BLOCKS = 4;
  localparam int PRESET_FIRST_MOVE = 71;
  localparam int RESET_SHIFT = 8;
  localparam int STABLE_BLOCKS = 12000;
  localparam int STABLE_START_BASE = -16;
  localparam real STABLE_OFFSET = 12.0;
  localparam int STABLE_HOLD = 2000;
  localparam real STABLE_OVERSHOOT = 7.0;
  localparam int REBASE_SPAN = ITR_LOOKAHEAD - 1;
  localparam int FAST_GAIN_SHIFT = 4;
  localparam int FAST_BASE_SHIFT = 6;
  localparam int FAST_BLOCKS = 3000;
  localparam int FAST_SETTLE = 300;
  localparam real FAST_OVERSHOOT = 12.0;
  localparam int FAST_SWINGS = 2;
  localparam int FAST_LAG_HIGH = 41;
  localparam int FAST_KEEP_HIGH = 15;
  localparam int FAST_LAG_LOW = 44;
  localparam int FAST_KEEP_LOW = 8;
  localparam int SPAN_WINDOW = 16;
  localparam int SPAN_APPLY = SPAN_WINDOW + 1;
  localparam int MIDDLE_BLOCKS = 130;
  localparam int MIDDLE_BURST = 30;
  localparam int MIDDLE_OFFSET = 6;
  localparam int MIDDLE_STEP = 4;
  localparam int MIDDLE_HIGH = 16;
  localparam int MIDDLE_LOW = -2;
  localparam int MIDDLE_OUTSIDE = -6;
  localparam int MIDDLE_SECOND = 8;
  localparam int MIDDLE_START = 9;
  localparam int MIDDLE_THIRD = 70;
  localparam int MIDDLE_LEVEL = 36;
  localparam int MIDDLE_NARROW = 37;
  localparam int MIDDLE_WIDE = 70;
  localparam int MIDDLE_STRAY = 100;
  localparam int MIDDLE_BEFORE = 20;
  localparam int MIDDLE_LATER = 62;
  localparam int MIDDLE_ERROR_BEFORE = 3;
  localparam int MIDDLE_ERROR_AFTER = 5;
  localparam int MIDDLE_ERROR_LATER = -4;
  localparam int MIDDLE_EARLY = 29;
  localparam int ERR_AGE = 46;
  localparam int LEVEL_AGE = 8;
  localparam int SECTOR_LEVELS[8] = '{0, 24, 64, 127, 24, 127, 40, 127};
  localparam int STABLE_LEVELS[5][LANES] = '{
      '{64, -32, 32, -64},
      '{0, 64, -64, 0},
      '{-32, 32, 64, -64},
      '{32, 0, -32, 0},
      '{-64, 64, -32, 32}
  };

  typedef enum int {
    CASE_PLAIN,
    CASE_OFF,
    CASE_ERASED,
    CASE_RESTART,
    CASE_FROZEN
  } case_e;

  typedef struct {
    case_e kind;
    int bank;
    sol_fe_set_t set;
  } sector_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES-1:0][ADC_W-1:0] adc = '0;
  logic read_gate = 1'b1;
  logic sector_pulse = 1'b0;
  logic start_bank = 1'b0;
  sol_fe_set_t set_bank[2];
  sol_loop_err_t loop_err = '0;
  sol_fe_out_t out;

  int samples[BLOCKS][LANES];
  bit flags[BLOCKS][LANES];
  bit over[BLOCKS][LANES];
  int edges_flagged = 0;
  int edges = 0;
  int replaced = 0;
  int kept = 0;
  int hang = 0;
  bit hold = 0;
  bit hold_positive = 0;
  int hold_blocks = 0;
  int hold_away = 0;
  int hold_quiet = 0;
  int tail_held = 0;
  int hold_limited = 0;
  int quiet_released = 0;
  int pulse_bank[BLOCKS];
  sector_t sectors[SECTORS];
  int rebase_moved = 0;
  int base_expected[BLOCKS];
  int span_count = -1;
  int span_high = 0;
  int span_low = 0;
  bit span_flagged = 0;
  bit span_set = 0;
  int span_base = 0;
  int span_from = 0;
  int span_peak = 0;
  int span_floor = 0;
  int span_ceiling = 0;
  int span_reach = 0;
  int spans_used = 0;
  int spans_middle = 0;
  int spans_moved = 0;
  int spans_kept = 0;
  int spans_unleveled = 0;
  bit span_restart[BLOCKS];
  int err_level[BLOCKS][LANES];
  bit err_valid[BLOCKS][LANES];
  int passed = 0;
  int failed = 0;

  sol_fe u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .adc(adc),
      .read_gate(read_gate),
      .sector_pulse(sector_pulse),
      .start_bank(start_bank),
      .set_bank(set_bank),
      .loop_err(loop_err),
      .out(out)
  );

  always #1 clk = !clk;

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int saturate(longint value, int width);
    longint top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return int'(top);
    if (value < -top - 1) return int'(-top - 1);
    return int'(value);
  endfunction

  // Bound the baseline after a span by the window's range and the outer level
  function automatic void span_bounds(input int high, input int low, input int peak, output int floor,
                                      output int ceiling);
    if (high - low >= 2 * peak) begin
      floor   = saturate((high + low) >>> 1, 8);
      ceiling = floor;
    end else begin
      floor   = saturate(high - peak, 8);
      ceiling = saturate(low + peak, 8);
    end
  endfunction

  function automatic int corrected(int a, int asym);
    return 4 * a + int'((longint'(asym) * a * a + 512) >>> 10);
  endfunction

  // Draw every sector's settings and its preamble tone
  task automatic build_stimulus();
    for (int n = 0; n < BLOCKS; n++) begin
      pulse_bank[n] = -1;
      span_restart[n] = 0;
      for (int k = 0; k < LANES; k++) begin
        samples[n][k] = 0;
        err_valid[n][k] = 1'b0;
        err_level[n][k] = 0;
      end
    end
    for (int i = 0; i < SECTORS; i++) begin
      sector_t sector;
      real amplitude, offset, rate, phase;
      int first;
      first = (i + 1) * SECTOR_BLOCKS;
      sector.kind = case_e'(i % 5);
      sector.bank = i % 2;
      sector.set = '0;
      sector.set.asym = 8'(random_range(-48, 48));
      sector.set.gain = 12'(random_range(500, 2000));
      sector.set.gain_shift = 4'(random_range(0, 15));
      sector.set.baseline = 8'(random_range(-20, 20));
      sector.set.baseline_shift = 4'(random_range(0, 15));
      sector.set.preamble_level = 8'(random_range(8, 60));
      sector.set.ta_threshold = 10'd100;
      sector.set.ta_hangover = 10'd4;
      if (sector.kind == CASE_OFF) sector.set.preamble_level = '0;
      if (sector.kind == CASE_ERASED) sector.set.ta_enable = 1'b1;
      if (sector.kind == CASE_FROZEN) begin
        sector.set.gain_freeze = 1'((i / 5) % 2);
        sector.set.baseline_freeze = !sector.set.gain_freeze;
      end
      sectors[i] = sector;
      pulse_bank[first] = sector.bank;
      if (sector.kind == CASE_RESTART) pulse_bank[first+RESTART_AT] = sector.bank;

      amplitude = real'(random_range(4, 26));
      offset = real'(random_range(-8, 8));
      rate = real'(random_range(500, 940)) / 1000.0;
      phase = real'(random_range(0, 359)) * 3.14159265 / 180.0;
      for (int n = first; n < first + SECTOR_BLOCKS; n++) begin
        for (int k = 0; k < LANES; k++) begin
          real angle;
          int value;
          angle = 2.0 * 3.14159265 * rate * real'(4 * (n - first) + k) / 4.0 + phase;
          value = $rtoi(amplitude * $sin(angle) + offset + 64.5) - 64;
          if (value > 31) value = 31;
          if (value < -32) value = -32;
          samples[n][k] = value;
        end
      end
      // Follow the burst with a tail that decays over TAIL_BLOCKS, of either polarity, or with a
      // small constant offset that outlasts the longest hold
      if (sector.kind == CASE_ERASED) begin
        int polarity;
        polarity = (i % 4 < 2) ? 1 : -1;
        for (int n = first + BURST_BLOCK; n < first + BURST_BLOCK + 3; n++) begin
          for (int k = 0; k < LANES; k++) samples[n][k] = (polarity > 0) ? 31 : -32;
        end
        if (i % 4 == 3) begin
          for (int n = first + BURST_BLOCK + 3; n < first + SECTOR_BLOCKS; n++) begin
            for (int k = 0; k < LANES; k++) samples[n][k] = polarity * 8;
          end
        end else begin
          for (int n = first + BURST_BLOCK + 3; n < first + BURST_BLOCK + 3 + TAIL_BLOCKS; n++) begin
            for (int k = 0; k < LANES; k++) begin
              int value;
              value = samples[n][k] + polarity * (24 * (first + BURST_BLOCK + 3 + TAIL_BLOCKS - n)) / TAIL_BLOCKS;
              if (value > 31) value = 31;
              if (value < -32) value = -32;
              samples[n][k] = value;
            end
          end
        end
      end
    end

    // Return levels with zero errors, up to a ceiling that changes every five sectors
    // The largest level sits in the clock of the start marker's update, whose errors the loop drops.
    for (int i = 0; i < SECTORS; i++) begin
      int first;
      first = (i + 1) * SECTOR_BLOCKS;
      for (int c = first; c < first + SECTOR_BLOCKS; c++) begin
        for (int k = 0; k < LANES; k++) begin
          err_valid[c][k] = $urandom_range(1) == 1;
          err_level[c][k] = random_range(-SECTOR_LEVELS[(i/5)%8], SECTOR_LEVELS[(i/5)%8]);
        end
      end
      err_valid[first+LEVEL_AGE][0] = 1'b1;
      err_level[first+LEVEL_AGE][0] = -128;
    end
  endtask

  // Gain and baseline that the specification gives for block n
  task automatic expected_loop(input int n, output int gain, output int baseline);
    int start;
    int index;
    sector_t sector;
    longint sum, magnitude;
    int level;
    gain = 1024;
    baseline = 0;
    start = -1;
    for (int m = n; m >= 0 && start < 0; m--) if (pulse_bank[m] >= 0) start = m;
    if (start < 0) return;
    index = start / SECTOR_BLOCKS - 1;
    sector = sectors[index];
    gain = sector.set.gain;
    baseline = $signed(sector.set.baseline);
    if (n < start + APPLY) return;
    level = sector.set.preamble_level;
    if (level == 0 || sector.kind == CASE_ERASED) return;
    sum = 0;
    magnitude = 0;
    for (int m = start; m < start + WINDOW; m++) begin
      for (int k = 0; k < LANES; k++) begin
        int u;
        u = corrected(samples[m][k], $signed(sector.set.asym));
        sum += u;
        magnitude += (u < 0) ? -u : u;
      end
    end
    begin
      longint quotient;
      quotient = (magnitude <= 16 * level) ? 4095 : (longint'(level) * 65536) / magnitude;
      if (!sector.set.gain_freeze) gain = int'(quotient);
      if (!sector.set.baseline_freeze) baseline = saturate((sum * gain + 32768) >>> 16, 8);
    end
  endtask

  // Largest level magnitude of the valid loop errors driven in clock c
  function automatic int level_max(int c);
    int largest;
    largest = 0;
    if (c < 0 || c >= BLOCKS) return 0;
    for (int k = 0; k < LANES; k++)
      if (err_valid[c][k] && (err_level[c][k] < 0 ? -err_level[c][k] : err_level[c][k]) > largest)
        largest = err_level[c][k] < 0 ? -err_level[c][k] : err_level[c][k];
    return largest;
  endfunction

  // Whether any sample of block n is flagged
  function automatic bit block_flagged(int n);
    bit flagged;
    flagged = 0;
    if (n < 0 || n >= BLOCKS) return 0;
    for (int k = 0; k < LANES; k++) flagged |= erased(n, k);
    return flagged;
  endfunction

  // Whether a restart begins at block n, from a start marker, a used preamble estimate or a used span estimate
  function automatic bit restart_at(int n);
    int start;
    if (n < 0 || n >= BLOCKS) return 0;
    if (pulse_bank[n] >= 0 || span_restart[n]) return 1;
    start = n - APPLY;
    if (start < SECTOR_BLOCKS || pulse_bank[start] < 0) return 0;
    for (int m = start + 1; m < n; m++) if (pulse_bank[m] >= 0) return 0;
    if (sectors[start/SECTOR_BLOCKS-1].set.preamble_level == 0) return 0;
    for (int m = start; m < start + WINDOW; m++) if (block_flagged(m)) return 0;
    return 1;
  endfunction

  // Whether the baseline loop uses the errors of the update in which block n has its x computed
  // Those errors belong to block n - 38, and the restart check reaches block n + 1, whose p is computed then.
  function automatic bit errors_used(int n);
    int a;
    a = n + LEVEL_AGE - ERR_AGE;
    if (block_flagged(a)) return 0;
    for (int m = a + 1; m <= n + 1; m++) if (restart_at(m)) return 0;
    return 1;
  endfunction

  // Follow the baseline estimate after a flagged span up to block n, which must come in order
  // The loops of this run see zero errors, so the estimate holds until the next start marker.
  task automatic span_estimate(input int n, input int gain, inout int baseline);
    bit flagged, start;
    flagged = 0;
    for (int k = 0; k < LANES; k++) flagged |= erased(n, k);
    start = pulse_bank[n] >= 0;
    if (start) span_set = 0;
    if (span_set && n >= span_from) baseline = span_base;
    if (flagged || start) span_count = -1;
    else if (span_flagged) span_count = 0;
    else if (span_count >= 0) span_count++;
    span_flagged = flagged;

    // Track the range of the window
    if (span_count >= 0 && span_count < SPAN_WINDOW) begin
      for (int k = 0; k < LANES; k++) begin
        int u, r;
        u = corrected(samples[n][k], $signed(set_bank[current_bank(n)].asym));
        r = int'((longint'(u) * gain + 512) >>> 10);
        if (span_count == 0 && k == 0 || r > span_high) span_high = r;
        if (span_count == 0 && k == 0 || r < span_low) span_low = r;
      end
    end

    // Form the bounds with the peak before this block's update
    if (span_count == SPAN_WINDOW) begin
      span_reach = span_peak;
      span_bounds(span_high, span_low, span_peak, span_floor, span_ceiling);
    end

    // Clamp the held baseline into the bounds
    if (span_count == SPAN_APPLY) begin
      span_count = -1;
      if (span_reach == 0) begin
        spans_unleveled++;
      end else if (!set_bank[current_bank(n)].baseline_freeze) begin
        span_set = 1;
        span_base = (baseline < span_floor) ? span_floor : (baseline > span_ceiling) ? span_ceiling : baseline;
        span_from = n + 1;
        span_restart[n-SPAN_APPLY] = 1;
        spans_used++;
        if (span_floor == span_ceiling) spans_middle++;
        else if (span_base != baseline) spans_moved++;
        else spans_kept++;
      end
    end

    // Update the peak with the used levels of clock n + 8
    if (start) span_peak = 0;
    else if (errors_used(n) && level_max(n + LEVEL_AGE) > span_peak) span_peak = level_max(n + LEVEL_AGE);
  endtask

  // Flag the thermal asperities of block n as the specification gives them
  task automatic reference_flags(input int n);
    sol_fe_set_t set;
    bit raw_seen;
    set = set_bank[current_bank(n)];
    raw_seen = 0;
    for (int k = 0; k < LANES; k++) begin
      int sum;
      bit raw, same, quiet;
      sum = 0;
      for (int j = 0; j < 8; j++) begin
        int position;
        position = 4 * n + k - j;
        if (position >= 0) sum += samples[position/LANES][position%LANES];
      end
      raw = set.ta_enable && ((sum < 0) ? -sum : sum) > int'(set.ta_threshold);
      over[n][k] = raw;
      if (raw) hold_positive = sum > 0;
      same = hold_positive ? sum > 0 : sum < 0;
      hold_away = (raw || same) ? 0 : (hold_away < 8) ? hold_away + 1 : 8;
      quiet = !raw && ((sum < 0) ? -sum : sum) <= int'(set.ta_threshold) / 4;
      hold_quiet = !quiet ? 0 : (hold_quiet < QUIET_LEN) ? hold_quiet + 1 : QUIET_LEN;
      if (!raw && hold && hold_away < 8 && hold_quiet < QUIET_LEN) begin
        if (raw_seen || hold_blocks < HOLD_BLOCKS) tail_held++;
        else hold_limited++;
      end
      if (!raw && hold && hold_away < 8 && hold_quiet == QUIET_LEN
          && (raw_seen || hold_blocks < HOLD_BLOCKS))
        quiet_released++;
      hold = raw || (hold && hold_away < 8 && hold_quiet < QUIET_LEN
                     && (raw_seen || hold_blocks < HOLD_BLOCKS));
      raw_seen |= raw;
      flags[n][k] = hold || hang > 0;
      if (hold) hang = set.ta_hangover;
      else if (hang > 0) hang--;
    end
    if (!set.ta_enable) begin
      for (int k = 0; k < LANES; k++) flags[n][k] = 0;
      hang = 0;
      hold = 0;
      hold_away = 0;
      hold_quiet = 0;
    end
    hold_blocks = raw_seen ? 0 : (hold_blocks < HOLD_BLOCKS) ? hold_blocks + 1 : HOLD_BLOCKS;
  endtask

  // Flag a sample that is held, in the hangover, or up to LEAD samples before a raw flag
  function automatic bit erased(int n, int k);
    bit flag;
    flag = flags[n][k];
    for (int j = 1; j <= LEAD; j++) begin
      int position;
      position = 4 * n + k + j;
      if (position / LANES < BLOCKS && over[position/LANES][position%LANES]) flag = 1;
    end
    return flag;
  endfunction

  // Compare one output block with the reference
  task automatic check_block(input int n);
    int gain, baseline, old_gain, old_baseline, rebase;
    bit bad;
    expected_loop(n, gain, baseline);
    span_estimate(n, gain, baseline);
    base_expected[n] = baseline;
    old_baseline = 0;
    if (n - REBASE_SPAN >= SETTLE) old_baseline = base_expected[n-REBASE_SPAN];
    else if (n >= REBASE_SPAN) expected_loop(n - REBASE_SPAN, old_gain, old_baseline);
    rebase = baseline - old_baseline;
    bad = 0;
    for (int k = 0; k < LANES; k++) begin
      int u, want;
      u = corrected(samples[n][k], $signed(set_bank[current_bank(n)].asym));
      want = erased(n, k) ? 0 : saturate(((longint'(u) * gain + 512) >>> 10) - baseline, FE_W);
      if ($signed(out.x[k]) != want) bad = 1;
    end
    if (out.marker.start != (pulse_bank[n] >= 0)) bad = 1;
    for (int k = 0; k < LANES; k++) if (out.erase[k] != erased(n, k)) bad = 1;
    if ($signed(out.rebase) != rebase) bad = 1;
    if (rebase != 0) rebase_moved++;

    // Count the bursts flagged from their first sample and the flagged samples left at zero
    if (n % SECTOR_BLOCKS == BURST_BLOCK && n >= SECTOR_BLOCKS
        && sectors[n/SECTOR_BLOCKS-1].kind == CASE_ERASED) begin
      edges++;
      if (out.erase[0]) edges_flagged++;
    end
    for (int k = 0; k < LANES; k++) begin
      if (out.erase[k] && out.x[k] == '0) replaced++;
      else if (out.erase[k]) kept++;
    end
    if (bad) begin
      failed++;
      if (failed <= 10)
        $error("block %0d: x %0d %0d %0d %0d rebase %0d, expected gain %0d baseline %0d rebase %0d", n,
               $signed(out.x[0]), $signed(out.x[1]), $signed(out.x[2]), $signed(out.x[3]),
               $signed(out.rebase), gain, baseline, rebase);
    end else begin
      passed++;
    end
  endtask

  function automatic int current_bank(int n);
    for (int m = n; m >= 0; m--) if (pulse_bank[m] >= 0) return pulse_bank[m];
    return 0;
  endfunction

  // Unit gain with the asperity detector on
  function automatic sol_fe_set_t asperity_set();
    sol_fe_set_t set;
    set = '0;
    set.gain = 12'd1024;
    set.ta_enable = 1'b1;
    set.ta_threshold = 10'd100;
    set.ta_hangover = 10'd4;
    return set;
  endfunction

  // Play a stimulus FE_LAT blocks longer than the capture and capture the output aligned to it
  task automatic play_burst(input int stimulus[], output bit out_erase[], output int out_x[]);
    int blocks;
    blocks = stimulus.size() / LANES - FE_LAT;
    out_erase = new[blocks*LANES];
    out_x = new[blocks*LANES];
    for (int c = 0; c < blocks + FE_LAT; c++) begin
      @(negedge clk);
      if (c >= FE_LAT) begin
        for (int k = 0; k < LANES; k++) begin
          out_erase[LANES*(c-FE_LAT)+k] = out.erase[k];
          out_x[LANES*(c-FE_LAT)+k] = $signed(out.x[k]);
        end
      end
      sector_pulse = c == 0;
      start_bank = 1'b0;
      for (int k = 0; k < LANES; k++) adc[k] = ADC_W'(stimulus[LANES*c+k]);
    end
    sector_pulse = 1'b0;
    adc = '0;
  endtask

  // Find the first and last flagged sample and count the flagged ones not set to zero
  function automatic void flagged_span(input bit out_erase[], input int out_x[], output int first,
                                       output int last, output int count, output int nonzero);
    first = -1;
    last = -1;
    count = 0;
    nonzero = 0;
    foreach (out_erase[i]) begin
      if (out_erase[i]) begin
        if (first < 0) first = i;
        last = i;
        count++;
        if (out_x[i] != 0) nonzero++;
      end
    end
  endfunction

  // Send one burst on a quiet input and measure the flagged span at the output
  task automatic run_span();
    int first, last, count, nonzero;
    int stimulus[];
    bit out_erase[];
    int out_x[];
    set_bank[0] = asperity_set();
    $display("sol_fe_tb: burst of %0d samples at %0d from sample %0d on a quiet input", SPAN_WIDTH,
             SPAN_LEVEL, SPAN_AT);

    // Build the burst
    stimulus = new[(SPAN_BLOCKS + FE_LAT) * LANES];
    foreach (stimulus[position])
      stimulus[position] = (position >= SPAN_AT && position < SPAN_AT + SPAN_WIDTH) ? SPAN_LEVEL : 0;

    play_burst(stimulus, out_erase, out_x);
    flagged_span(out_erase, out_x, first, last, count, nonzero);
    $display("sol_fe_tb: flagged samples %0d to %0d, %0d in all, %0d of them not zero", first, last,
             count, nonzero);
    if (first == SPAN_FIRST && last == SPAN_LAST && count == SPAN_LAST - SPAN_FIRST + 1 && nonzero == 0)
    begin
      passed++;
    end else begin
      failed++;
      $error("sol_fe_tb: flagged span %0d to %0d (%0d samples), expected %0d to %0d", first, last,
             count, SPAN_FIRST, SPAN_LAST);
    end
  endtask

  // Send an asperity with a decaying tail on a 2T preamble and check that the hold ends after the tail
  // The polarity rule alone would hold these flags for the 64 blocks after the last raw flag.
  task automatic run_preamble(input int polarity);
    int first, last, count, nonzero;
    int stimulus[];
    bit out_erase[];
    int out_x[];
    set_bank[0] = asperity_set();
    $display("sol_fe_tb: asperity of %0d decaying over %0d samples from sample %0d on a 2T preamble, polarity %0d",
             TAIL_LEVEL, TAIL_LENGTH, TAIL_AT, polarity);

    // Build the preamble and add the tail, clipped to the ADC range
    stimulus = new[(PREAMBLE_BLOCKS + FE_LAT) * LANES];
    foreach (stimulus[position]) begin
      int value;
      value = $rtoi($floor(real'(PREAMBLE_LEVEL) * $sin(2.0 * 3.14159265 * PREAMBLE_RATE * position / 4.0 + 0.5)
                           + 0.5));
      if (position < PREAMBLE_BLOCKS * LANES && position >= TAIL_AT && position < TAIL_AT + TAIL_LENGTH)
        value += polarity * $rtoi($floor(real'(TAIL_LEVEL) * (1.0 - real'(position - TAIL_AT) / TAIL_LENGTH) + 0.5));
      if (value > 31) value = 31;
      if (value < -32) value = -32;
      stimulus[position] = value;
    end

    play_burst(stimulus, out_erase, out_x);
    repeat (HOLD_BLOCKS) @(negedge clk);
    flagged_span(out_erase, out_x, first, last, count, nonzero);
    $display("sol_fe_tb: flagged samples %0d to %0d, tail ends at %0d", first, last, TAIL_AT + TAIL_LENGTH - 1);
    if (first >= 0 && first <= TAIL_AT - TA_LEAD_MIN && last >= TAIL_AT + TAIL_LENGTH - 1
        && last <= TAIL_AT + TAIL_LENGTH + RELEASE_SLACK && nonzero == 0) begin
      passed++;
    end else begin
      failed++;
      $error("sol_fe_tb: flags %0d to %0d on the preamble, expected from %0d or before to %0d to %0d", first,
             last, TAIL_AT - TA_LEAD_MIN, TAIL_AT + TAIL_LENGTH - 1, TAIL_AT + TAIL_LENGTH + RELEASE_SLACK);
    end
  endtask

  // Return each block's loop errors lag clocks after the block arrives, as sol_itr does through its
  // delay line, and record the outputs and the gain and baseline in use
  // sol_itr measures a block after the rebase of the block 19 later, so the errors of block j are
  // formed when block j + 19 leaves. keep of every 16 samples return an error, which stands for
  // the bits per sample of the rate.
  typedef enum int {
    ERR_CLOSED,
    ERR_FIXED
  } err_mode_e;

  task automatic play_loop(input int stim[], input int level[], input bit pulse[], input bit bank[],
                           input err_mode_e mode[], input int fixed, input int lag, input int keep,
                           output int out_x[], output real gain_trace[], output real base_trace[]);
    int blocks;
    bit out_erase[];
    sol_loop_err_t schedule[];
    blocks = pulse.size();
    out_x = new[blocks*LANES];
    out_erase = new[blocks*LANES];
    gain_trace = new[blocks];
    base_trace = new[blocks];
    schedule = new[blocks + lag + 1];
    foreach (schedule[c]) schedule[c] = '0;
    if (lag <= FE_LAT + REBASE_SPAN) $fatal(1, "sol_fe_tb: lag %0d is shorter than the rebase", lag);
    for (int c = 0; c < blocks + FE_LAT + REBASE_SPAN; c++) begin
      @(negedge clk);

      // Take block n from the output
      if (c >= FE_LAT && c < blocks + FE_LAT) begin
        int n;
        n = c - FE_LAT;
        gain_trace[n] = real'(u_fe.gain_acc >> 8);
        base_trace[n] = real'($signed(u_fe.base_acc) >>> 8);
        for (int k = 0; k < LANES; k++) begin
          out_x[LANES*n+k] = $signed(out.x[k]);
          out_erase[LANES*n+k] = out.erase[k];
        end
      end

      // Rebase block j with the block on the output and send its errors back
      if (c >= FE_LAT + REBASE_SPAN) begin
        int j;
        j = c - FE_LAT - REBASE_SPAN;
        for (int k = 0; k < LANES; k++) begin
          int seen, e, position;
          position = LANES * j + k;
          seen = out_x[position];
          if (!out_erase[position]) seen = saturate(longint'(seen) - $signed(out.rebase), FE_W);
          e = (mode[j] == ERR_FIXED) ? fixed : seen - level[position];
          schedule[j+lag].err[k] = ERR_W'(saturate(e, ERR_W));
          schedule[j+lag].level[k] = Y_W'(level[position]);
          schedule[j+lag].valid[k] = (position * keep) % 16 < keep;
        end
      end

      // Drive the next block and this clock's errors
      if (c < blocks) begin
        for (int k = 0; k < LANES; k++) adc[k] = ADC_W'(stim[LANES*c+k]);
        sector_pulse = pulse[c];
        start_bank = bank[c];
      end else begin
        adc = '0;
        sector_pulse = 1'b0;
      end
      loop_err = (c < schedule.size()) ? schedule[c] : '0;
    end
    loop_err = '0;
    adc = '0;
    sector_pulse = 1'b0;
  endtask

  // Bank with both loops at one shift and freeze, and the detector off
  function automatic sol_fe_set_t loop_set(int shift, bit freeze, int level);
    sol_fe_set_t set;
    set = '0;
    set.gain = 12'd1024;
    set.gain_shift = 4'(shift);
    set.baseline_shift = 4'(shift);
    set.gain_freeze = freeze;
    set.baseline_freeze = freeze;
    set.preamble_level = 8'(level);
    set.ta_threshold = 10'd100;
    return set;
  endfunction

  // Run a frozen sector of all-ones data into an adapting sector whose own errors are zero
  // The second sector must keep its start gain and baseline, so every output equals 4 * a.
  task automatic run_frozen_then_adapting(input int lag);
    int blocks, stim[], level[], out_x[], wrong, first_wrong;
    bit pulse[], bank[];
    err_mode_e mode[];
    real gain_trace[], base_trace[];
    blocks = FROZEN_BLOCKS + ADAPT_BLOCKS;
    stim = new[blocks*LANES];
    level = new[blocks*LANES];
    pulse = new[blocks];
    bank = new[blocks];
    mode = new[blocks];
    set_bank[0] = loop_set(ADAPT_SHIFT, 1'b1, 0);
    set_bank[1] = loop_set(ADAPT_SHIFT, 1'b0, 0);
    $display("sol_fe_tb: frozen sector of all-ones data, then an adapting sector, errors back after %0d clocks",
             lag);

    // Build the two sectors
    for (int n = 0; n < blocks; n++) begin
      pulse[n] = n == 0 || n == FROZEN_BLOCKS;
      bank[n] = n >= FROZEN_BLOCKS;
      mode[n] = ERR_CLOSED;
      for (int k = 0; k < LANES; k++) begin
        int a;
        a = (n < FROZEN_BLOCKS) ? ONES_ADC : 8 * random_range(-2, 2);
        stim[LANES*n+k] = a;
        level[LANES*n+k] = (n < FROZEN_BLOCKS) ? ONES_LEVEL : 4 * a;
      end
    end

    play_loop(stim, level, pulse, bank, mode, 0, lag, 16, out_x, gain_trace, base_trace);

    // Compare the adapting sector with its start values
    wrong = 0;
    first_wrong = -1;
    for (int n = FROZEN_BLOCKS; n < blocks; n++) begin
      for (int k = 0; k < LANES; k++) begin
        if (out_x[LANES*n+k] != 4 * stim[LANES*n+k]) begin
          wrong++;
          if (first_wrong < 0) first_wrong = n - FROZEN_BLOCKS;
        end
      end
    end
    $display("sol_fe_tb: adapting sector ends at gain %0.0f baseline %0.0f, %0d samples moved",
             gain_trace[blocks-1], base_trace[blocks-1], wrong);
    if (wrong == 0) begin
      passed++;
    end else begin
      $display("sol_fe_tb: first sample moved in block s + %0d", first_wrong);
      failed++;
      $error("sol_fe_tb: the adapting sector integrated the frozen sector's errors (lag %0d)", lag);
    end
  endtask

  // Preset the loops from a periodic preamble with errors of +10 on every block
  // The errors of blocks s to s + 31 were measured before the preset and must be dropped, so the
  // outputs repeat with the tone until the first errors of block s + 32 act on block s + 71.
  task automatic run_preset_restart(input int lag);
    int stim[], level[], out_x[], first_change;
    bit pulse[], bank[];
    err_mode_e mode[];
    real gain_trace[], base_trace[];
    stim = new[PRESET_BLOCKS*LANES];
    level = new[PRESET_BLOCKS*LANES];
    pulse = new[PRESET_BLOCKS];
    bank = new[PRESET_BLOCKS];
    mode = new[PRESET_BLOCKS];
    set_bank[0] = loop_set(ADAPT_SHIFT, 1'b0, PRESET_LEVEL);
    $display("sol_fe_tb: preamble preset with errors of %0d on every block, errors back after %0d clocks",
             PRESET_ERROR, lag);

    // Build a tone of 16 samples per period
    for (int n = 0; n < PRESET_BLOCKS; n++) begin
      pulse[n] = n == 0;
      bank[n] = 1'b0;
      mode[n] = ERR_FIXED;
      for (int k = 0; k < LANES; k++) begin
        stim[LANES*n+k] = $rtoi($floor(12.0 * $sin(2.0 * 3.14159265 * real'(LANES * n + k) / 16.0) + 2.5));
        level[LANES*n+k] = ONES_LEVEL;
      end
    end

    play_loop(stim, level, pulse, bank, mode, PRESET_ERROR, lag, 16, out_x, gain_trace, base_trace);

    // Find the first block after the preset that does not repeat the block a period before
    first_change = -1;
    for (int n = APPLY + TONE_BLOCKS; n < PRESET_BLOCKS && first_change < 0; n++) begin
      for (int k = 0; k < LANES; k++)
        if (out_x[LANES*n+k] != out_x[LANES*(n-TONE_BLOCKS)+k]) first_change = n;
    end
    $display("sol_fe_tb: preset gain %0.0f baseline %0.0f, first block to move is s + %0d, expected s + %0d",
             gain_trace[APPLY], base_trace[APPLY], first_change, PRESET_FIRST_MOVE);
    if (first_change == PRESET_FIRST_MOVE) begin
      passed++;
    end else begin
      failed++;
      $error("sol_fe_tb: errors from before the preset acted, or the first errors after it did not (lag %0d)", lag);
    end
  endtask

  // Close both loops with a gain and a baseline error
  // The samples are 3/4 of the levels plus 3 ADC steps, so the gain must settle at 4096 / 3, and the
  // baseline must follow 12 * g / 1024.
  task automatic close_loops(input int gain_shift, input int base_shift, input int lag, input int keep,
                             input int blocks, output real gain_trace[], output real base_trace[]);
    int stim[], level[], out_x[];
    bit pulse[], bank[];
    err_mode_e mode[];
    stim = new[blocks*LANES];
    level = new[blocks*LANES];
    pulse = new[blocks];
    bank = new[blocks];
    mode = new[blocks];
    set_bank[0] = loop_set(gain_shift, 1'b0, 0);
    set_bank[0].baseline_shift = 4'(base_shift);
    set_bank[0].baseline = 8'(STABLE_START_BASE);
    $display("sol_fe_tb: gain shift %0d and baseline shift %0d from gain 1024 and baseline %0d, errors of %0d in 16 samples back after %0d clocks",
             gain_shift, base_shift, STABLE_START_BASE, keep, lag);

    // Repeat five blocks that hold every level of the nominal target and sum to zero each
    for (int n = 0; n < blocks; n++) begin
      pulse[n] = n == 0;
      bank[n] = 1'b0;
      mode[n] = ERR_CLOSED;
      for (int k = 0; k < LANES; k++) begin
        int l;
        l = STABLE_LEVELS[n%5][k];
        level[LANES*n+k] = l;
        stim[LANES*n+k] = 3 * l / 16 + 3;
      end
    end

    play_loop(stim, level, pulse, bank, mode, 0, lag, keep, out_x, gain_trace, base_trace);
  endtask

  // Measure the overshoot past the goals and the last block outside the bands
  // A swing is a change of side of the baseline error outside the band.
  function automatic void settling(input real gain_trace[], input real base_trace[], input int hold,
                                   output real gain_peak, output real base_peak, output real base_worst,
                                   output int gain_settle, output int base_settle, output int swings);
    real gain_goal;
    int blocks, side;
    blocks = gain_trace.size();
    gain_goal = 4096.0 / 3.0;
    gain_peak = 0.0;
    base_peak = 0.0;
    base_worst = 0.0;
    gain_settle = 0;
    base_settle = 0;
    swings = 0;
    side = 0;
    for (int n = 0; n < blocks; n++) begin
      real gain_error, base_error;
      gain_error = gain_trace[n] - gain_goal;
      base_error = base_trace[n] - STABLE_OFFSET * gain_trace[n] / 1024.0;
      if (gain_error > gain_peak) gain_peak = gain_error;
      if (base_error > base_peak) base_peak = base_error;
      if (gain_error > 0.01 * gain_goal || gain_error < -0.01 * gain_goal) gain_settle = n + 1;
      if (base_error > 1.0 || base_error < -1.0) base_settle = n + 1;
      if (base_error > 1.0 && side < 0 || base_error < -1.0 && side > 0) swings++;
      if (base_error > 1.0) side = 1;
      if (base_error < -1.0) side = -1;
      if (n >= blocks - hold && (base_error > base_worst || -base_error > base_worst))
        base_worst = (base_error > 0.0) ? base_error : -base_error;
    end
  endfunction

  // Close both loops at the reset shifts, errors one per sample
  task automatic run_stability(input int lag);
    real gain_trace[], base_trace[];
    real gain_goal, gain_peak, base_peak, base_worst;
    int gain_settle, base_settle, swings;
    gain_goal = 4096.0 / 3.0;
    close_loops(RESET_SHIFT, RESET_SHIFT, lag, 16, STABLE_BLOCKS, gain_trace, base_trace);
    settling(gain_trace, base_trace, STABLE_HOLD, gain_peak, base_peak, base_worst, gain_settle,
             base_settle, swings);
    $display("sol_fe_tb: gain %0.0f to %0.0f (goal %0.2f), within 1%% from block %0d, overshoot %0.2f",
             gain_trace[0], gain_trace[STABLE_BLOCKS-1], gain_goal, gain_settle, gain_peak);
    $display("sol_fe_tb: baseline %0.0f to %0.0f, within 1 of 12 * g / 1024 from block %0d, overshoot %0.2f, last %0d blocks within %0.2f",
             base_trace[0], base_trace[STABLE_BLOCKS-1], base_settle, base_peak, STABLE_HOLD, base_worst);
    if (gain_settle < STABLE_BLOCKS - STABLE_HOLD && base_settle < STABLE_BLOCKS - STABLE_HOLD
        && gain_peak < 0.01 * gain_goal && base_peak < STABLE_OVERSHOOT) begin
      passed++;
    end else begin
      failed++;
      $error("sol_fe_tb: the loops did not settle at lag %0d", lag);
    end
  endtask

  // Close the baseline loop at shift 6 with the errors of the top level at a rate
  // Without the rebase the loop carries the delay line and is unstable at this shift.
  task automatic run_fast_baseline(input int lag, input int keep);
    real gain_trace[], base_trace[];
    real gain_peak, base_peak, base_worst;
    int gain_settle, base_settle, swings;
    close_loops(FAST_GAIN_SHIFT, FAST_BASE_SHIFT, lag, keep, FAST_BLOCKS, gain_trace, base_trace);
    settling(gain_trace, base_trace, FAST_BLOCKS - FAST_SETTLE, gain_peak, base_peak, base_worst,
             gain_settle, base_settle, swings);
    $display("sol_fe_tb: baseline %0.0f to %0.0f, within 1 of 12 * g / 1024 from block %0d, overshoot %0.2f, %0d swings past the band, within %0.2f from block %0d on",
             base_trace[0], base_trace[FAST_BLOCKS-1], base_settle, base_peak, swings, base_worst,
             FAST_SETTLE);
    $display("sol_fe_tb: gain %0.0f to %0.0f, within 1%% from block %0d", gain_trace[0],
             gain_trace[FAST_BLOCKS-1], gain_settle);
    if (base_settle < FAST_SETTLE && base_peak < FAST_OVERSHOOT && swings <= FAST_SWINGS) begin
      passed++;
    end else begin
      failed++;
      $error("sol_fe_tb: the baseline loop at shift %0d rang or did not settle by block %0d (lag %0d)",
             FAST_BASE_SHIFT, FAST_SETTLE, lag);
    end
  endtask

  // Play blocks with a start marker where pulse is set and capture each block's output
  // Lane 0 of loop_err carries the error of each clock and lane 1 its level, each valid when not 0.
  task automatic play_blocks(input int stimulus[], input bit pulse[], input int level[], input int error[],
                             output bit out_erase[], output int out_x[], output int out_rebase[]);
    int blocks;
    blocks = pulse.size();
    out_erase = new[blocks*LANES];
    out_x = new[blocks*LANES];
    out_rebase = new[blocks];
    for (int c = 0; c < blocks + FE_LAT; c++) begin
      @(negedge clk);
      if (c >= FE_LAT) begin
        out_rebase[c-FE_LAT] = $signed(out.rebase);
        for (int k = 0; k < LANES; k++) begin
          out_erase[LANES*(c-FE_LAT)+k] = out.erase[k];
          out_x[LANES*(c-FE_LAT)+k] = $signed(out.x[k]);
        end
      end
      sector_pulse = c < blocks && pulse[c];
      start_bank = 1'b0;
      for (int k = 0; k < LANES; k++) adc[k] = (c < blocks) ? ADC_W'(stimulus[LANES*c+k]) : '0;
      loop_err = '0;
      if (c < level.size()) begin
        loop_err.err[0] = ERR_W'(error[c]);
        loop_err.valid[0] = error[c] != 0;
        loop_err.level[1] = Y_W'(level[c]);
        loop_err.valid[1] = level[c] != 0;
      end
    end
    sector_pulse = 1'b0;
    adc = '0;
    loop_err = '0;
  endtask

  // Write a burst of 12 samples at the lowest ADC value from the first sample of block n
  function automatic void add_burst(ref int stimulus[], input int n);
    for (int position = LANES * n; position < LANES * n + SPAN_WIDTH; position++) stimulus[position] = -32;
  endfunction

  // First block after the last flagged block that follows block n, or -1
  function automatic int span_end(input bit out_erase[], input int n);
    int last;
    last = -1;
    for (int position = LANES * n; position < out_erase.size(); position++)
      if (out_erase[position]) last = position / LANES;
    return (last < 0) ? -1 : last + 1;
  endfunction

  // Baseline of every block by the rule for the blocks after a flagged span, at unit gain
  // The baseline loop runs at shift 0, so an error that is used moves the baseline by its own value.
  function automatic void span_reference(input int stimulus[], input bit pulse[], input bit out_erase[],
                                         input bit freeze, input int level[], input int error[],
                                         output int base[], output int peak_at_bounds);
    int count, high, low, current, peak, floor, ceiling, reach;
    int restarts[$];
    bit previous;
    bit flagged[];
    base = new[pulse.size()];
    flagged = new[pulse.size()];
    foreach (flagged[n]) begin
      flagged[n] = 0;
      for (int k = 0; k < LANES; k++) flagged[n] |= out_erase[LANES*n+k];
    end
    count = -1;
    previous = 0;
    current = 0;
    high = 0;
    low = 0;
    peak = 0;
    reach = 0;
    floor = 0;
    ceiling = 0;
    peak_at_bounds = -1;
    foreach (base[n]) begin
      bit span_used, used;
      int m, a, magnitude;
      if (pulse[n]) begin
        current = 0;
        restarts.push_back(n);
      end
      base[n] = current;
      if (flagged[n] || pulse[n]) count = -1;
      else if (previous) count = 0;
      else if (count >= 0) count++;
      previous = flagged[n];

      // Track the range and form the bounds
      if (count >= 0 && count < SPAN_WINDOW) begin
        for (int k = 0; k < LANES; k++) begin
          int r;
          r = 4 * stimulus[LANES*n+k];
          if (count == 0 && k == 0 || r > high) high = r;
          if (count == 0 && k == 0 || r < low) low = r;
        end
      end
      if (count == SPAN_WINDOW) begin
        reach = peak;
        peak_at_bounds = peak;
        span_bounds(high, low, peak, floor, ceiling);
      end
      span_used = 0;
      if (count == SPAN_APPLY) begin
        count = -1;
        span_used = reach != 0 && !freeze;
      end

      // Find whether the loop uses the errors of clock n + 8, which belong to block n - 38
      m = n + LEVEL_AGE;
      a = m - ERR_AGE;
      if (span_used) restarts.push_back(n - SPAN_APPLY);
      used = a >= 0 && !flagged[a] && !(n + 1 < pulse.size() && pulse[n+1]);
      foreach (restarts[i]) if (restarts[i] > a && restarts[i] <= n + 1) used = 0;

      // Update the peak and the baseline
      magnitude = (m < level.size()) ? ((level[m] < 0) ? -level[m] : level[m]) : 0;
      if (pulse[n]) peak = 0;
      else if (used && magnitude > peak) peak = magnitude;
      if (pulse[n]) current = 0;
      else if (span_used) current = (current < floor) ? floor : (current > ceiling) ? ceiling : current;
      else if (!freeze && used && m < error.size()) current = saturate(current + error[m], 8);
    end
  endfunction

  // Take the baseline from the samples after a span and the outer level, or drop it
  // The data need a baseline of 4 * MIDDLE_OFFSET against the start baseline of 0. Block f holds
  // the lowest sample and block f + 15 the highest, and block f + 16 a lower one outside the window.
  // One level counts towards the peak, in the last clock before the bounds, and a larger one lies
  // just outside on either side. Errors of blocks MIDDLE_BEFORE, f and MIDDLE_LATER show which
  // restarts the loop has seen. A drop case returns no level, adds a second burst or a start
  // marker within blocks f + 1 to f + 17, or freezes the baseline. Two more drop cases return their
  // only level with errors that the loop drops, in the 38 blocks after the start marker or from a
  // block of the first span ahead of the bounds of a second span, and must keep the held baseline.
  task automatic run_span_baseline();
    typedef enum int {
      MIDDLE_RANGE,
      MIDDLE_CLAMP_MOVED,
      MIDDLE_CLAMP_KEPT,
      MIDDLE_NO_LEVEL,
      MIDDLE_FLAGGED,
      MIDDLE_MARKER,
      MIDDLE_START_LEVEL,
      MIDDLE_FLAGGED_LEVEL,
      MIDDLE_FROZEN
    } middle_e;
    int stimulus[], out_x[], out_rebase[], base[], level[], error[];
    bit pulse[], out_erase[];
    int f, moved_at, wrong, expected_at, expected_rebase, middle, peak;
    set_bank[0] = asperity_set();
    stimulus = new[MIDDLE_BLOCKS * LANES];
    pulse = new[MIDDLE_BLOCKS];
    level = new[MIDDLE_BLOCKS + FE_LAT];
    error = new[MIDDLE_BLOCKS + FE_LAT];
    foreach (pulse[n]) pulse[n] = n == 0;
    foreach (level[c]) level[c] = 0;
    foreach (error[c]) error[c] = 0;
    foreach (stimulus[position]) stimulus[position] = MIDDLE_OFFSET + MIDDLE_STEP * random_range(-1, 1);
    add_burst(stimulus, MIDDLE_BURST);

    // Find the end of the span, which the samples after it do not move
    play_blocks(stimulus, pulse, level, error, out_erase, out_x, out_rebase);
    f = span_end(out_erase, MIDDLE_BURST);
    stimulus[LANES*f+1] = MIDDLE_LOW;
    stimulus[LANES*(f+SPAN_WINDOW-1)+2] = MIDDLE_HIGH;
    stimulus[LANES*(f+SPAN_WINDOW)] = MIDDLE_OUTSIDE;
    middle = (4 * MIDDLE_HIGH + 4 * MIDDLE_LOW) >>> 1;
    $display("sol_fe_tb: span of a burst at block %0d ends before block %0d, samples %0d to %0d after it",
             MIDDLE_BURST, f, 4 * MIDDLE_LOW, 4 * MIDDLE_HIGH);

    for (int i = 0; i <= MIDDLE_FROZEN; i++) begin
      middle_e kind;
      int case_stimulus[], case_level[], case_error[];
      bit case_pulse[];
      int f_case, first_change;
      kind = middle_e'(i);
      case_stimulus = stimulus;
      case_pulse = pulse;
      case_level = level;
      case_error = error;
      set_bank[0] = asperity_set();

      // Place the levels and errors of the case
      case_level[LEVEL_AGE] = MIDDLE_STRAY;
      case_level[f+SPAN_WINDOW+LEVEL_AGE] = MIDDLE_STRAY;
      case (kind)
        MIDDLE_CLAMP_MOVED: case_level[f+SPAN_WINDOW+LEVEL_AGE-1] = -MIDDLE_NARROW;
        MIDDLE_CLAMP_KEPT: case_level[f+SPAN_WINDOW+LEVEL_AGE-1] = -MIDDLE_WIDE;
        MIDDLE_NO_LEVEL: ;
        MIDDLE_START_LEVEL: case_level[MIDDLE_EARLY+LEVEL_AGE] = -MIDDLE_LEVEL;
        MIDDLE_FLAGGED_LEVEL: begin
          case_level[f+SPAN_WINDOW+LEVEL_AGE] = 0;
          case_level[MIDDLE_BURST+1+ERR_AGE] = -MIDDLE_LEVEL;
        end
        MIDDLE_MARKER: begin
          case_level[f+SPAN_WINDOW+LEVEL_AGE] = 0;
          case_level[f+MIDDLE_SECOND] = -MIDDLE_LEVEL;
          case_level[f+MIDDLE_START+LEVEL_AGE] = MIDDLE_STRAY;
        end
        default: case_level[f+SPAN_WINDOW+LEVEL_AGE-1] = -MIDDLE_LEVEL;
      endcase
      case_error[MIDDLE_BEFORE+ERR_AGE] = MIDDLE_ERROR_BEFORE;
      case_error[f+ERR_AGE] = MIDDLE_ERROR_AFTER;
      case_error[MIDDLE_LATER+ERR_AGE] = MIDDLE_ERROR_LATER;
      if (kind == MIDDLE_FLAGGED || kind == MIDDLE_FLAGGED_LEVEL) add_burst(case_stimulus, f + MIDDLE_SECOND);
      if (kind == MIDDLE_MARKER) begin
        case_pulse[f+MIDDLE_START] = 1'b1;
        add_burst(case_stimulus, MIDDLE_THIRD);
      end
      if (kind == MIDDLE_FROZEN) set_bank[0].baseline_freeze = 1'b1;

      play_blocks(case_stimulus, case_pulse, case_level, case_error, out_erase, out_x, out_rebase);
      f_case = span_end(out_erase, MIDDLE_BURST);
      span_reference(case_stimulus, case_pulse, out_erase, kind == MIDDLE_FROZEN, case_level, case_error, base,
                     peak);

      // Compare every block with the rule and find the first block whose baseline moves
      wrong = 0;
      moved_at = -1;
      foreach (base[n]) begin
        for (int k = 0; k < LANES; k++) begin
          int want;
          want = out_erase[LANES*n+k] ? 0 : saturate(4 * case_stimulus[LANES*n+k] - base[n], FE_W);
          if (out_x[LANES*n+k] != want) wrong++;
        end
        if (n >= REBASE_SPAN && out_rebase[n] != base[n] - base[n-REBASE_SPAN]) wrong++;
        if (n >= REBASE_SPAN && moved_at < 0 && out_rebase[n] != 0) moved_at = n;
      end

      // Give the first change that the case must show
      case (kind)
        MIDDLE_RANGE: begin
          expected_at = f + SPAN_APPLY + 1;
          expected_rebase = middle;
        end
        MIDDLE_CLAMP_MOVED: begin
          expected_at = f + SPAN_APPLY + 1;
          expected_rebase = 4 * MIDDLE_HIGH - MIDDLE_NARROW;
        end
        MIDDLE_CLAMP_KEPT: begin
          expected_at = f + ERR_AGE - LEVEL_AGE + 1;
          expected_rebase = MIDDLE_ERROR_AFTER;
        end
        MIDDLE_NO_LEVEL, MIDDLE_FLAGGED, MIDDLE_START_LEVEL, MIDDLE_FLAGGED_LEVEL: begin
          expected_at = MIDDLE_BEFORE + ERR_AGE - LEVEL_AGE + 1;
          expected_rebase = MIDDLE_ERROR_BEFORE;
        end
        MIDDLE_MARKER: begin
          expected_at = MIDDLE_LATER + ERR_AGE - LEVEL_AGE + 1;
          expected_rebase = MIDDLE_ERROR_LATER;
        end
        default: begin
          expected_at = -1;
          expected_rebase = 0;
        end
      endcase
      first_change = (moved_at < 0) ? 0 : out_rebase[moved_at];
      $display("sol_fe_tb: %s, last span ends before block %0d, peak %0d at the bounds, first baseline change at block %0d (rebase %0d), expected at %0d (rebase %0d), %0d samples or rebases off the rule",
               kind.name(), f_case, peak, moved_at, first_change, expected_at, expected_rebase, wrong);
      if (wrong == 0 && moved_at == expected_at && first_change == expected_rebase && f_case >= f && base[f-1] == 0
          && (kind == MIDDLE_FLAGGED || kind == MIDDLE_FLAGGED_LEVEL || kind == MIDDLE_MARKER || f_case == f)
          && (kind != MIDDLE_FLAGGED || f_case > f + MIDDLE_SECOND)
          && (kind != MIDDLE_MARKER || f_case > MIDDLE_THIRD && peak == 0)
          && (kind != MIDDLE_START_LEVEL || peak == 0)
          && (kind != MIDDLE_FLAGGED_LEVEL || peak == 0 && out_erase[LANES*(MIDDLE_BURST+1)]
              && f_case + SPAN_WINDOW > MIDDLE_BURST + 1 + ERR_AGE - LEVEL_AGE)) begin
        passed++;
      end else begin
        failed++;
        $error("sol_fe_tb: baseline after the span wrong in case %s", kind.name());
      end
    end
  endtask

  initial begin
    build_stimulus();
    set_bank[0] = '0;
    set_bank[1] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < BLOCKS + FE_LAT; c++) begin
      @(negedge clk);
      if (c - FE_LAT >= SETTLE && c - FE_LAT < BLOCKS) check_block(c - FE_LAT);

      // Load a sector's bank ahead of its pulse, while the other bank is in use
      if (c % SECTOR_BLOCKS == SECTOR_BLOCKS / 2 && c / SECTOR_BLOCKS < SECTORS) begin
        sector_t next;
        next = sectors[c/SECTOR_BLOCKS];
        set_bank[next.bank] = next.set;
        $display("sol_fe_tb: sector %0d, case %s, level %0d", c / SECTOR_BLOCKS, next.kind.name(),
                 next.set.preamble_level);
      end
      if (c < BLOCKS) begin
        reference_flags(c);
        for (int k = 0; k < LANES; k++) begin
          adc[k] = ADC_W'(samples[c][k]);
          loop_err.err[k] = '0;
          loop_err.level[k] = Y_W'(err_level[c][k]);
          loop_err.valid[k] = err_valid[c][k];
        end
        sector_pulse = pulse_bank[c] >= 0;
        start_bank = (pulse_bank[c] > 0);
      end else begin
        adc = '0;
        loop_err = '0;
        sector_pulse = 1'b0;
      end
    end
    // Count the tail holds and the holds ended by the limit, which the stimulus must reach
    $display("sol_fe_tb: %0d samples held through a tail, %0d holds ended by the limit, %0d by small sums",
             tail_held, hold_limited, quiet_released);
    if (tail_held == 0 || hold_limited == 0) begin
      failed++;
      $error("sol_fe_tb: the stimulus missed a tail hold or the hold limit");
    end
    $display("sol_fe_tb: %0d of %0d bursts flagged from their first sample", edges_flagged, edges);
    $display("sol_fe_tb: %0d flagged samples left as zero, %0d kept their value", replaced, kept);
    $display("sol_fe_tb: %0d blocks checked with a rebase other than 0, %0d baselines taken after a span",
             rebase_moved, spans_used);
    $display("sol_fe_tb: after a span %0d middles, %0d clamps that moved the baseline, %0d that kept it, %0d dropped without a level",
             spans_middle, spans_moved, spans_kept, spans_unleveled);
    if (rebase_moved == 0 || spans_used == 0) begin
      failed++;
      $error("sol_fe_tb: the stimulus never moved the baseline within the rebase span or after a span");
    end
    if (edges == 0 || edges_flagged != edges || replaced == 0 || kept != 0) begin
      failed++;
      $error("sol_fe_tb: a burst's first sample went unflagged or a flagged sample kept its value");
    end
    run_span();
    run_preamble(1);
    run_preamble(-1);
    run_span_baseline();
    run_frozen_then_adapting(LAG_MIN);
    run_frozen_then_adapting(LAG_MAX);
    run_preset_restart(LAG_MIN);
    run_preset_restart(LAG_MAX);
    run_stability(LAG_MIN);
    run_stability(LAG_MAX);
    run_fast_baseline(FAST_LAG_HIGH, FAST_KEEP_HIGH);
    run_fast_baseline(FAST_LAG_LOW, FAST_KEEP_LOW);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("sol_fe_tb: %0d checks failed", failed);
    $finish;
  end

endmodule
