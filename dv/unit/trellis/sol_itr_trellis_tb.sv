// Tentative decision trellis test

module sol_trellis_tb;
  import sol_pkg::*;
  import sol_tb_random_pkg::*;

  localparam int unsigned DELAY = 14;
  localparam int unsigned SIDE_W = 20;
  localparam int unsigned SWEEP = 6;
  localparam int unsigned SWEEP_DELAY[SWEEP] = '{8, 10, 12, 13, 14, 16};
  localparam int unsigned REFERENCE_DEPTH = 48;
  localparam int unsigned PREAMBLE_BITS = 64;
  localparam int unsigned TAIL_BITS = 64;
  localparam int unsigned FORCE_BITS = 8;
  localparam int H0 = 16;
  localparam int H1 = 32;
  localparam int H2 = 16;
  localparam real CLEAN_SIGMA = 1.0;
  localparam real NOISY_SIGMA = 9.3;
  localparam real ERASE_SIGMA = 4.0;
  localparam real QUIET_SIGMA = 0.5;
  localparam int unsigned QUIET_BITS = 2_000;
  localparam int unsigned RECOVER_LIMIT = 8;
  localparam int unsigned CLEAN_BITS = 20_000;
  localparam int unsigned NOISY_BITS = 1_000_000;
  localparam int unsigned PERIODIC_BITS = 20_000;
  localparam int unsigned ERASE_BITS = 20_000;
  localparam int unsigned ERASE_GAP = 500;
  localparam int unsigned ERASE_LONGEST = 40;
  localparam real NOISY_BER_LIMIT = 2.0e-3;
  localparam real DELAY_LOSS_LIMIT = 1.25;
  localparam int unsigned EVENT_GAP = 4;
  localparam int unsigned EVENT_LIMIT = 16;
  localparam int unsigned PERIODIC_RUN_LIMIT = 4;
  localparam int unsigned REPORT_LIMIT = 5;

  typedef enum {
    RANDOM,
    PERIOD_110,
    PERIOD_100
  } data_t;

  logic                                         clk;
  logic                                         rst_n;
  logic                 [                  2:0] count;
  logic                 [        LANES-1:0][Y_W-1:0] y;
  logic                 [        LANES-1:0]     erase;
  logic                 [        LANES-1:0]     aided;
  logic                 [        LANES-1:0]     known;
  logic                 [        LANES-1:0][SIDE_W-1:0] side;
  logic                                         tracked;
  logic                 [     NOM_TAPS-1:0][GPR_COEF_W-1:0] nominal;

  logic                 [                  2:0] out_count;
  logic                 [        LANES-1:0][Y_W-1:0] out_y;
  logic                 [        LANES-1:0]     out_dec;
  logic                 [        LANES-1:0]     out_erase;
  logic                 [        LANES-1:0][SIDE_W-1:0] out_side;
  logic                 [        LANES-1:0]     out_valid_err;
  logic                 [        LANES-1:0][ERR_W-1:0] out_err;
  logic                 [        LANES-1:0][Y_W-1:0] out_level;

  logic                 [                  2:0] sweep_count   [SWEEP];
  logic                 [        LANES-1:0]     sweep_dec     [SWEEP];
  logic                 [        LANES-1:0][SIDE_W-1:0] sweep_side    [SWEEP];

  // Stream of every bit driven so far, by bit number
  int                                           symbol_of     [      $];
  int                                           sample_of     [      $];
  bit                                           erased_of     [      $];
  bit                                           aided_of      [      $];
  bit                                           known_of      [      $];
  bit                                           tracked_of    [      $];
  int                                           target_of     [      $] [3];
  bit                                           decision_of   [      $];
  bit                                           sweep_of      [SWEEP] [$];
  bit                                           slicer_of     [      $];
  bit                                           long_of       [      $];

  int                                           passed;
  int                                           failed;
  int                                           entered;
  int                                           mismatches;
  int                                           sweep_mismatches;
  int                                           target_now    [      3];
  logic                 [     NOM_TAPS-1:0][GPR_COEF_W-1:0] nominal_past  [2];
  bit                   [                  1:0] history;

  // Arithmetic model of the unit's decisions, as the specification gives it
  int                                           model_early   [      8];
  int                                           model_level   [      8];
  int                                           model_energy  [      8];
  int                                           model_count;
  int                                           model_branch  [  LANES] [8];
  int                                           model_metric  [      4];
  longint unsigned                              model_path    [      4];
  bit                   [        LANES-1:0]     model_dec;
  int                                           model_mismatches;

  sol_itr_trellis #(
      .SIDE_W(SIDE_W),
      .DELAY (DELAY)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .count        (count),
      .y            (y),
      .erase        (erase),
      .aided        (aided),
      .known        (known),
      .side         (side),
      .tracked      (tracked),
      .nominal      (nominal),
      .out_count    (out_count),
      .out_y        (out_y),
      .out_dec      (out_dec),
      .out_erase    (out_erase),
      .out_side     (out_side),
      .out_valid_err(out_valid_err),
      .out_err      (out_err),
      .out_level    (out_level)
  );

  // Same stream through other decision delays
  for (genvar g = 0; g < SWEEP; g++) begin : g_sweep
    // Only the decisions and their bit numbers are compared
    // verilator lint_off UNUSEDSIGNAL
    logic [LANES-1:0][Y_W-1:0] unused_y;
    logic [LANES-1:0] unused_erase;
    logic [LANES-1:0] unused_valid;
    logic [LANES-1:0][ERR_W-1:0] unused_err;
    logic [LANES-1:0][Y_W-1:0] unused_level;
    // verilator lint_on UNUSEDSIGNAL

    sol_itr_trellis #(
        .SIDE_W(SIDE_W),
        .DELAY (SWEEP_DELAY[g])
    ) u_sweep (
        .clk          (clk),
        .rst_n        (rst_n),
        .count        (count),
        .y            (y),
        .erase        (erase),
        .aided        (aided),
        .known        (known),
        .side         (side),
        .tracked      (tracked),
        .nominal      (nominal),
        .out_count    (sweep_count[g]),
        .out_y        (unused_y),
        .out_dec      (sweep_dec[g]),
        .out_erase    (unused_erase),
        .out_side     (sweep_side[g]),
        .out_valid_err(unused_valid),
        .out_err      (unused_err),
        .out_level    (unused_level)
    );
  end

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // Generator state of this testbench's draws
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int saturate(int value, int width);
    if (value > 2 ** (width - 1) - 1) return 2 ** (width - 1) - 1;
    if (value < -(2 ** (width - 1))) return -(2 ** (width - 1));
    return value;
  endfunction

  function automatic int sign(int bit_value);
    return bit_value != 0 ? 1 : -1;
  endfunction

  // Symbol of a bit, with -1 before the stream starts
  function automatic int symbol_at(int n);
    if (n < 0) return -1;
    return sign(symbol_of[n]);
  endfunction

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("ERROR: %s", what);
    end
  endtask

  // Append a segment of bits through the current target. A preamble is aided with its own
  // symbols. A forced stretch is aided with the symbol of the bit before each bit, which
  // leaves every survivor one bit late.
  function automatic void add_segment(data_t kind, int bits, real sigma, bit preamble,
                                      bit force_late, int erase_gap, output int first,
                                      output int data_first);
    int total;
    int erase_left;
    int preamble_end;
    first = symbol_of.size();
    preamble_end = first + (preamble ? PREAMBLE_BITS : 0);
    data_first = preamble_end + (force_late ? FORCE_BITS : 0);
    total = bits + data_first - first;
    erase_left = 0;
    for (int n = first; n < first + total; n++) begin
      int value;
      int level;
      bit is_preamble;
      is_preamble = n < preamble_end;
      if (is_preamble) value = ((n - first) % 4) < 2;
      else if (kind == PERIOD_110) value = ((n - preamble_end) % 3) != 2;
      else if (kind == PERIOD_100) value = ((n - preamble_end) % 3) == 0;
      else value = int'(draw(rng_state, 0, 1));
      symbol_of.push_back(value);
      target_of.push_back(target_now);
      level = target_now[0] * sign(value) + target_now[1] * symbol_at(n - 1)
          + target_now[2] * symbol_at(n - 2);
      sample_of.push_back(saturate(int'($floor(real'(level) + sigma * gauss(rng_state) + 0.5)), Y_W));
      aided_of.push_back(n < data_first);
      if (is_preamble) known_of.push_back(value[0]);
      else known_of.push_back(symbol_of[n-1][0]);

      // Erase a span of random length now and then
      if (erase_gap > 0 && !is_preamble && erase_left == 0 && (n - data_first) % erase_gap == erase_gap / 2)
        erase_left = int'(draw(rng_state, 1, ERASE_LONGEST));
      if (erase_left > 0) begin
        erased_of.push_back(1'b1);
        sample_of[n] = 0;
        erase_left--;
      end else begin
        erased_of.push_back(1'b0);
      end
    end
  endfunction

  // Level and error that the decisions on the stream imply
  function automatic void expected_level(bit [1:0] past, bit decision, int target[3], int sample,
                                         output int level, output int error);
    level = saturate(target[0] * sign(decision) + target[1] * sign(past[0])
        + target[2] * sign(past[1]), Y_W);
    error = saturate(sample - level, ERR_W);
  endfunction

  // Advance the model by one clock of inputs and give the decisions it sends
  function automatic void model_clock(int bits);
    int              best;
    int              early[8];
    int              metric[4];
    longint unsigned path[4];

    // Decide from the best state before this clock's update
    best = 0;
    for (int s = 1; s < 4; s++) begin
      int difference;
      difference = (model_metric[s] - model_metric[best]) & 32'h7fff;
      if (difference >= 32'h4000) best = s;
    end
    model_dec = '0;
    for (int k = 0; k < bits; k++) begin
      int depth;
      depth = int'(DELAY) - 1 - k - model_count;
      model_dec[k] = model_path[best][depth];
    end

    // Apply the bits registered in the clock before
    metric = model_metric;
    path   = model_path;
    for (int i = 0; i < model_count; i++) begin
      int              next_metric[4];
      longint unsigned next_path  [4];
      for (int s = 0; s < 4; s++) begin
        int candidate[2];
        int pick;
        for (int x = 0; x < 2; x++)
          candidate[x] = (metric[(s>>1)+2*x] + model_branch[i][s+4*x]) & 32'h7fff;
        pick = ((candidate[0] - candidate[1]) & 32'h7fff) inside {[1 : 32'h3fff]};
        next_metric[s] = candidate[pick];
        next_path[s] = ((path[(s>>1)+2*pick] << 1) | longint'(s & 1))
            & ((64'd1 << DELAY) - 1);
      end
      metric = next_metric;
      path   = next_path;
    end
    model_metric = metric;
    model_path   = path;

    // Branch metrics of this clock's bits
    model_count = bits;
    for (int i = 0; i < bits; i++) begin
      for (int b = 0; b < 8; b++) begin
        int t;
        int channel;
        t = model_energy[b] - 2 * int'($signed(y[i])) * model_level[b] + 16384;
        channel = erase[i] ? 0 : t >>> 6;
        model_branch[i][b] = channel + ((aided[i] && (b & 1) != int'(known[i])) ? 2048 : 0);
      end
    end

    // Levels from the nominal target, two clocks behind it
    for (int b = 0; b < 8; b++) begin
      early[b] = saturate(int'($signed(nominal[0])) * sign(b & 1)
          + int'($signed(nominal[1])) * sign((b >> 1) & 1)
          + int'($signed(nominal[2])) * sign((b >> 2) & 1), Y_W);
      model_energy[b] = model_early[b] * model_early[b];
    end
    model_level = model_early;
    model_early = early;
  endfunction

  // Compare one clock of outputs with the stream
  function automatic void check_outputs(int bits);
    int target[3];
    for (int t = 0; t < 3; t++) target[t] = int'($signed(nominal_past[1][t]));
    if (out_count != 3'(bits)) begin
      mismatches++;
      if (mismatches <= REPORT_LIMIT)
        $display("ERROR: out_count %0d after a clock of %0d bits", out_count, bits);
    end
    for (int k = 0; k < LANES; k++) begin
      int n;
      int level;
      int error;
      bit lane_ok;
      n = entered - int'(DELAY) + k;
      lane_ok = 1'b1;
      if (k >= bits || n < 0) begin
        lane_ok = out_y[k] == '0 && out_dec[k] == 1'b0 && out_erase[k] == 1'b0
            && out_side[k] == '0 && out_valid_err[k] == 1'b0 && out_err[k] == '0
            && out_level[k] == '0;
        if (k < bits) history = {history[0], 1'b0};
      end else begin
        expected_level(history, out_dec[k], target, sample_of[n], level, error);
        lane_ok = int'($signed(out_y[k])) == sample_of[n] && out_erase[k] == erased_of[n]
            && out_side[k] == SIDE_W'(n) && out_valid_err[k] == (tracked_of[n] && !erased_of[n])
            && int'($signed(out_level[k])) == level && int'($signed(out_err[k])) == error;
        decision_of.push_back(out_dec[k]);
        history = {history[0], out_dec[k]};
        if (out_dec[k] != model_dec[k]) begin
          model_mismatches++;
          if (model_mismatches <= REPORT_LIMIT)
            $display("ERROR: bit %0d decided %0d, the model decides %0d", n, out_dec[k],
                     model_dec[k]);
        end
      end
      if (!lane_ok) begin
        mismatches++;
        if (mismatches <= REPORT_LIMIT)
          $display("ERROR: lane %0d bit %0d: y %0d dec %0d erase %0d side %0d valid %0d err %0d level %0d",
                   k, n, $signed(out_y[k]), out_dec[k], out_erase[k], out_side[k],
                   out_valid_err[k], $signed(out_err[k]), $signed(out_level[k]));
      end
    end

    // Record the other delays' decisions and check their order
    for (int g = 0; g < SWEEP; g++) begin
      if (sweep_count[g] != 3'(bits)) sweep_mismatches++;
      for (int k = 0; k < bits; k++) begin
        int n;
        n = entered - int'(SWEEP_DELAY[g]) + k;
        if (n >= 0) begin
          if (sweep_side[g][k] != SIDE_W'(n)) sweep_mismatches++;
          sweep_of[g].push_back(sweep_dec[g][k]);
        end
      end
    end
  endfunction

  // Drive bits up to a bit number, 0 to 4 per clock, or 3 and 4 at the highest rate
  task automatic drive_to(int last, bit full_rate);
    while (entered < last) begin
      int bits;
      if (full_rate) bits = draw(rng_state, 0, 15) < 12 ? 4 : 3;
      else bits = int'(draw(rng_state, 0, LANES));
      if (bits > last - entered) bits = last - entered;
      count   = 3'(bits);
      tracked = draw(rng_state, 0, 3) != 0;
      y       = '0;
      erase   = '0;
      aided   = '0;
      known   = '0;
      side    = '0;
      for (int k = 0; k < bits; k++) begin
        int n;
        n = entered + k;
        y[k]     = Y_W'(sample_of[n]);
        erase[k] = erased_of[n];
        aided[k] = aided_of[n];
        known[k] = known_of[n];
        side[k]  = SIDE_W'(n);
        tracked_of.push_back(tracked);
      end
      for (int t = 0; t < 3; t++) nominal[t] = GPR_COEF_W'(target_now[t]);
      model_clock(bits);
      @(negedge clk);
      check_outputs(bits);
      nominal_past[1] = nominal_past[0];
      nominal_past[0] = nominal;
      entered += bits;
    end
  endtask

  // Decisions of the former slicer rule on the same samples
  function automatic void slicer_reference();
    int s1;
    int s2;
    s1 = -1;
    s2 = -1;
    slicer_of.delete();
    for (int n = 1; n < symbol_of.size(); n++) begin
      int a;
      int v;
      if (aided_of[n]) begin
        s1 = sign(known_of[n-2]);
        s2 = n >= 3 ? sign(known_of[n-3]) : -1;
        a  = sign(known_of[n-1]);
      end else begin
        v = (sample_of[n] - target_of[n][2] * s1)
            + (sample_of[n-1] - target_of[n][1] * s1 - target_of[n][2] * s2);
        a = v >= 0 ? 1 : -1;
      end
      slicer_of.push_back(a > 0);
      s2 = s1;
      s1 = a;
    end
  endfunction

  // Decisions of a trellis with exact squared distances and a long traceback
  function automatic void long_reference();
    longint          metric[4];
    longint unsigned path  [4];
    long_of.delete();
    metric = '{default: 0};
    path   = '{default: 0};
    for (int n = 0; n < symbol_of.size(); n++) begin
      longint          next_metric[4];
      longint unsigned next_path  [4];
      longint          smallest;
      int              best;
      for (int s = 0; s < 4; s++) begin
        longint candidate[2];
        for (int x = 0; x < 2; x++) begin
          int     expected;
          int     distance;
          int     previous;
          previous = (s >> 1) | (x << 1);
          expected = saturate(target_of[n][0] * sign(s & 1) + target_of[n][1] * sign(s >> 1)
              + target_of[n][2] * sign(x), Y_W);
          distance = sample_of[n] - expected;
          candidate[x] = metric[previous] + (erased_of[n] ? 0 : distance * distance);
          if (aided_of[n] && (s & 1) != int'(known_of[n])) candidate[x] += 64'd1_000_000_000;
        end
        if (candidate[1] < candidate[0]) begin
          next_metric[s] = candidate[1];
          next_path[s] = (path[(s>>1)|2] << 1) | longint'(s & 1);
        end else begin
          next_metric[s] = candidate[0];
          next_path[s] = (path[s>>1] << 1) | longint'(s & 1);
        end
      end
      smallest = next_metric[0];
      best = 0;
      for (int s = 1; s < 4; s++) begin
        if (next_metric[s] < smallest) begin
          smallest = next_metric[s];
          best = s;
        end
      end
      for (int s = 0; s < 4; s++) begin
        metric[s] = next_metric[s] - smallest;
        path[s]   = next_path[s];
      end
      if (n >= int'(REFERENCE_DEPTH)) long_of.push_back(path[best][REFERENCE_DEPTH]);
    end
  endfunction

  // Decision of a bit by the unit (source 0), the long reference (1), the slicer (2) or
  // another delay (3 on)
  function automatic bit decided(int source, int n);
    if (source == 0) return decision_of[n];
    if (source == 1) return long_of[n];
    if (source == 2) return slicer_of[n];
    return sweep_of[source-3][n];
  endfunction

  // Wrong decisions, the longest error event and the longest run of wrong decisions
  function automatic void score(int source, int first, int last, bit skip_erased,
                                output int wrong, output int longest_event,
                                output int longest_run);
    int event_first;
    int previous_wrong;
    int run;
    wrong = 0;
    longest_event = 0;
    longest_run = 0;
    event_first = -1;
    previous_wrong = -1;
    run = 0;
    for (int n = first; n < last; n++) begin
      bit is_wrong;
      is_wrong = decided(source, n) != symbol_of[n][0];
      if (skip_erased && erased_of[n]) is_wrong = 1'b0;
      if (is_wrong) begin
        wrong++;
        run++;
        if (run > longest_run) longest_run = run;
        if (previous_wrong < 0 || n - previous_wrong > int'(EVENT_GAP)) event_first = n;
        if (n - event_first + 1 > longest_event) longest_event = n - event_first + 1;
        previous_wrong = n;
      end else begin
        run = 0;
      end
    end
  endfunction

  // Reset the units with an idle input
  task automatic reset_units();
    rst_n   = 1'b0;
    count   = '0;
    y       = '0;
    erase   = '0;
    aided   = '0;
    known   = '0;
    side    = '0;
    tracked = 1'b0;
    for (int t = 0; t < 3; t++) nominal[t] = GPR_COEF_W'(target_now[t]);
    nominal_past = '{default: nominal};
    history = '0;
    entered = 0;
    model_early = '{default: 0};
    model_level = '{default: 0};
    model_energy = '{default: 0};
    model_count = 0;
    model_metric = '{default: 0};
    model_path = '{default: 0};
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int first[8];
    int data_first[8];
    int last[8];
    int wrong;
    int longest_event;
    int longest_run;
    int reference_wrong;
    int slicer_wrong;
    int reference_event;
    int reference_run;
    int slicer_event;
    int slicer_run;
    int noisy_bits;
    string names[8];

    names = '{"other target", "clean", "noisy", "110 data", "100 data", "erasures",
              "quiet 110 data", "quiet 100 data"};
    passed = 0;
    failed = 0;
    mismatches = 0;
    sweep_mismatches = 0;
    model_mismatches = 0;

    // Build the stream: a second target first, then the nominal target
    target_now = '{12, 36, 8};
    reset_units();
    add_segment(RANDOM, 2_000, CLEAN_SIGMA, 1'b1, 1'b0, 0, first[0], data_first[0]);
    $display("segment %s: bits %0d to %0d", names[0], first[0], symbol_of.size() - 1);
    drive_to(symbol_of.size(), 1'b0);
    last[0] = symbol_of.size();

    target_now = '{H0, H1, H2};
    add_segment(RANDOM, CLEAN_BITS, CLEAN_SIGMA, 1'b1, 1'b0, 0, first[1], data_first[1]);
    last[1] = symbol_of.size();
    add_segment(RANDOM, NOISY_BITS, NOISY_SIGMA, 1'b1, 1'b0, 0, first[2], data_first[2]);
    last[2] = symbol_of.size();
    add_segment(PERIOD_110, PERIODIC_BITS, NOISY_SIGMA, 1'b0, 1'b1, 0, first[3], data_first[3]);
    last[3] = symbol_of.size();
    add_segment(PERIOD_100, PERIODIC_BITS, NOISY_SIGMA, 1'b0, 1'b1, 0, first[4], data_first[4]);
    last[4] = symbol_of.size();
    add_segment(RANDOM, ERASE_BITS, ERASE_SIGMA, 1'b1, 1'b0, ERASE_GAP, first[5], data_first[5]);
    last[5] = symbol_of.size();
    add_segment(PERIOD_110, QUIET_BITS, QUIET_SIGMA, 1'b0, 1'b1, 0, first[6], data_first[6]);
    last[6] = symbol_of.size();
    add_segment(PERIOD_100, QUIET_BITS, QUIET_SIGMA, 1'b0, 1'b1, 0, first[7], data_first[7]);
    last[7] = symbol_of.size();
    begin
      int tail_first;
      int tail_data;
      add_segment(RANDOM, TAIL_BITS, CLEAN_SIGMA, 1'b0, 1'b0, 0, tail_first, tail_data);
    end
    for (int s = 1; s < 8; s++) begin
      $display("segment %s: bits %0d to %0d", names[s], first[s], last[s] - 1);
      drive_to(last[s], s == 2);
    end
    drive_to(symbol_of.size(), 1'b0);
    $display("driven %0d bits, %0d decided", entered, decision_of.size());

    // Every lane against the stream, levels and errors included
    check(mismatches == 0, $sformatf("%0d output lanes differ from the stream", mismatches));
    check(model_mismatches == 0,
          $sformatf("%0d decisions differ from the arithmetic model", model_mismatches));
    check(sweep_mismatches == 0,
          $sformatf("%0d lanes of the other delays out of order", sweep_mismatches));

    // References on the same samples
    slicer_reference();
    long_reference();

    // High SNR, both targets, from the first bit on
    for (int s = 0; s < 2; s++) begin
      score(0, first[s], last[s], 1'b0, wrong, longest_event, longest_run);
      $display("%s: %0d wrong decisions in %0d bits", names[s], wrong, last[s] - first[s]);
      check(wrong == 0, $sformatf("%s: %0d wrong decisions at sigma %0.1f", names[s], wrong,
                                  CLEAN_SIGMA));
    end

    // Noisy random data against the references and the other delays
    noisy_bits = last[2] - data_first[2];
    score(0, data_first[2], last[2], 1'b0, wrong, longest_event, longest_run);
    score(1, data_first[2], last[2], 1'b0, reference_wrong, reference_event,
          reference_run);
    score(2, data_first[2], last[2], 1'b0, slicer_wrong, slicer_event,
          slicer_run);
    $display("noisy: sigma %0.1f, %0d bits", NOISY_SIGMA, noisy_bits);
    $display("noisy: delay %0d: %0d wrong (BER %0.2e), longest event %0d bits", DELAY, wrong,
             real'(wrong) / noisy_bits, longest_event);
    $display("noisy: depth %0d reference: %0d wrong (BER %0.2e), longest event %0d bits",
             REFERENCE_DEPTH, reference_wrong, real'(reference_wrong) / noisy_bits,
             reference_event);
    $display("noisy: slicer: %0d wrong (BER %0.2e), longest event %0d bits", slicer_wrong,
             real'(slicer_wrong) / noisy_bits, slicer_event);
    for (int g = 0; g < SWEEP; g++) begin
      int sweep_wrong;
      int sweep_event;
      int sweep_run;
      score(3 + g, data_first[2], last[2], 1'b0, sweep_wrong, sweep_event, sweep_run);
      $display("noisy: delay %2d: %0d wrong (%0.2f of the reference), longest event %0d bits",
               SWEEP_DELAY[g], sweep_wrong, real'(sweep_wrong) / real'(reference_wrong),
               sweep_event);
    end
    check(real'(wrong) / noisy_bits <= NOISY_BER_LIMIT,
          $sformatf("noisy: BER %0.2e over %0.1e", real'(wrong) / noisy_bits, NOISY_BER_LIMIT));
    check(real'(wrong) <= DELAY_LOSS_LIMIT * real'(reference_wrong),
          $sformatf("noisy: %0d wrong against %0d of the long reference", wrong, reference_wrong));
    check(wrong < slicer_wrong,
          $sformatf("noisy: %0d wrong against %0d of the slicer", wrong, slicer_wrong));
    check(longest_event <= int'(EVENT_LIMIT),
          $sformatf("noisy: error event of %0d bits", longest_event));

    // Periodic data after the survivors were forced one bit late
    for (int s = 3; s < 5; s++) begin
      score(0, data_first[s], last[s], 1'b0, wrong, longest_event, longest_run);
      score(2, data_first[s], last[s], 1'b0, slicer_wrong, slicer_event, slicer_run);
      $display("%s: %0d wrong, longest run of wrong decisions %0d; slicer %0d wrong, longest run %0d",
               names[s], wrong, longest_run, slicer_wrong, slicer_run);
      check(longest_run <= int'(PERIODIC_RUN_LIMIT),
            $sformatf("%s: a run of %0d wrong decisions", names[s], longest_run));
      check(real'(wrong) / (last[s] - data_first[s]) <= NOISY_BER_LIMIT,
            $sformatf("%s: BER %0.2e", names[s], real'(wrong) / (last[s] - data_first[s])));
    end

    // Erased spans, which alone may hold wrong decisions
    score(0, first[5], last[5], 1'b1, wrong, longest_event, longest_run);
    begin
      int spans;
      int erased_bits;
      spans = 0;
      erased_bits = 0;
      for (int n = first[5]; n < last[5]; n++) begin
        if (erased_of[n]) erased_bits++;
        if (erased_of[n] && !erased_of[n-1]) spans++;
      end
      $display("erasures: %0d spans of %0d bits, %0d wrong decisions outside them", spans,
               erased_bits, wrong);
    end
    check(wrong == 0, $sformatf("erasures: %0d wrong decisions outside the spans", wrong));

    // Quiet periodic data after the survivors were forced one bit late, where the slicer has
    // no margin left
    for (int s = 6; s < 8; s++) begin
      score(0, data_first[s], last[s], 1'b0, wrong, longest_event, longest_run);
      score(2, data_first[s], last[s], 1'b0, slicer_wrong, slicer_event, slicer_run);
      $display("%s: %0d wrong, longest run %0d; slicer %0d wrong, longest run %0d", names[s],
               wrong, longest_run, slicer_wrong, slicer_run);
      check(wrong <= int'(RECOVER_LIMIT),
            $sformatf("%s: %0d wrong decisions after the forced stretch", names[s], wrong));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sol_trellis_tb failed");
    $finish;
  end

endmodule
