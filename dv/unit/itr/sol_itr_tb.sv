// Front end and timing recovery acquisition test

module sol_itr_tb;
  import sol_pkg::*;
  import sol_tb_random_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam int unsigned PHASES = 16;
  localparam int unsigned RUN_BITS = 1100;
  localparam int unsigned RMS_FROM = 400;
  localparam int unsigned ACQ_LIMIT = 100;
  localparam real ACQ_THRESHOLD = 0.05;
  localparam real RMS_LIMIT = 0.02;
  localparam int unsigned PULSE_CLOCK = 40;
  localparam int unsigned PREAMBLE_AFTER = 144;
  localparam int unsigned DECIDED_FROM = 128;
  localparam int unsigned FORCE_BIT = 600;
  localparam int unsigned RECOVER_BITS = 24;
  localparam int unsigned UPSET_METRIC = 1024;
  localparam int unsigned JUMP_BLOCKS = 12;
  localparam int unsigned LAST_WINDOW_BIT = 89;
  localparam int unsigned RESTART_PHASE = 3;
  localparam int OTHER_H0 = 8;
  localparam int OTHER_H2 = 24;
  localparam int unsigned IDX_W = 8;
  localparam int unsigned NCO_DELAY = 11 + ITR_LOOKAHEAD;
  localparam int unsigned PULSE_SPAN = 10;
  localparam int unsigned FALL_AFTER = 200;
  localparam int unsigned TABLE_RES = 256;
  localparam int unsigned TABLE_SIZE = 2 * PULSE_SPAN * TABLE_RES + 1;
  localparam real ROLL_OFF = 0.3;
  localparam real NOISE_SIGMA = 0.4;
  localparam real JITTER_SIGMA = 0.02;
  localparam real ADC_SCALE = 4.0;
  localparam int unsigned WATCHDOG = 4000;
  localparam int NOMINAL_H0 = 16;
  localparam int NOMINAL_H1 = 32;
  localparam int NOMINAL_H2 = 16;
  localparam int unsigned ZERO_CLOCKS = 1500;
  localparam int unsigned PHASE_LIMIT = 4 << 16;
  localparam int unsigned PRESET_CLOCKS = 8;
  localparam int unsigned WINDOW_2_HIT = 19;
  localparam int unsigned WINDOW_1_HIT = 2;
  localparam real LATE_LIMIT = 0.1;
  localparam int LEND_FREQ = 200000;
  localparam int unsigned DUMP_CLOCKS = 300;
  localparam int unsigned LEND_CLOCKS = 16;
  localparam int unsigned REBASE_CLOCKS = 2000;

  logic                                 clk;
  logic                                 rst_n;
  logic          [LANES-1:0][ADC_W-1:0] adc;
  logic                                 read_gate;
  logic                                 sector_pulse;
  logic                                 start_bank;
  sol_fe_set_t                          fe_set       [         2];
  sol_itr_set_t                         itr_set      [         2];
  sol_loop_err_t                        loop_err;
  sol_fe_out_t                          fe_out;
  sol_fe_out_t                          itr_in;
  sol_fe_out_t                          direct_in;
  bit                                   direct;
  sol_bits_t                            bits;

  int                                   passed;
  int                                   failed;
  int unsigned                          acq_limit;
  real                                  rms_limit;
  real                                  noise_sigma;
  real                                  jitter_sigma;
  real                                  preset_ratio;
  logic signed [23:0]                   preset_value;
  int                                   dump_fd;
  bit                                   skip_upset;
  bit                                   period_six;
  int                                   cycle;
  bit                                   zero_input;
  int                                   asperity_from;
  int                                   aided_clocks;
  int                                   aided_early;
  bit                                   late_seen;
  bit                                   late_aided;
  logic signed [23:0]                   late_freq;
  logic signed [19:0]                   late_expected;
  logic signed [19:0]                   late_loaded;
  real                                  late_error;
  int                                   follow_source;
  int                                   first_za_clock;
  logic signed [18:0]                   first_za;
  bit                                   lend_late;
  int                                   lend_clocks;
  int                                   lend_changed;
  int                                   lend_moved;
  logic signed [23:0]                   lend_held;
  logic signed [16:0]                   offered_kick;
  bit                                   peer_drive;
  int                                   follow_clocks;
  int                                   follow_errors;
  int                                   held_clocks;
  int                                   own_clocks;
  int                                   missed_pulses;
  int                                   jump_first_bit;
  int                                   main_restart_at;
  real                                  jump_error;
  real                                  jump_worst;
  real                                  worst_error  [2][ACQ_LIMIT + 1];
  int                                   wide_runs    [2][ACQ_LIMIT + 1];
  int                                   earliest_jump[2];
  int                                   kp_shifts    [2] = '{4, 5};
  int                                   ki_shifts    [2] = '{4, 5};
  int                                   kp_pre_shifts[2] = '{3, 5};
  int                                   ki_pre_shifts[2] = '{2, 4};

  // Stimulus state of the current run
  real                                  bit_period;
  real                                  collide_offset = 0.005;
  logic signed [9:0]                    solve_drift;
  real                                  first_centre;
  int                                   data_from;
  int                                   symbols      [         $];
  real                                  jitters      [         $];
  real                                  pulse_table  [TABLE_SIZE];

  sol_fe u_fe (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc         (adc),
      .read_gate   (read_gate),
      .sector_pulse(sector_pulse),
      .start_bank  (start_bank),
      .set_bank    (fe_set),
      .loop_err    (loop_err),
      .out         (fe_out)
  );

  // The unit runs as reader 0, and the testbench drives the other readers' corrections
  sol_itr_corr_t peer[NREADERS] = '{default: '0};
  // verilator lint_off UNUSEDSIGNAL
  sol_itr_corr_t corr;
  // verilator lint_on UNUSEDSIGNAL

  // Drive the unit from the front end, or directly for the delay line run
  assign itr_in = direct ? direct_in : fe_out;

  sol_itr u_itr (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (itr_in),
      .set_bank(itr_set),
      .peer    (peer),
      .corr    (corr),
      .out     (bits),
      .loop_err(loop_err)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  // Raised-cosine Nyquist pulse
  function automatic real nyquist(real t);
    real denominator;
    real sinc;
    if (t == 0.0) return 1.0;
    sinc = $sin(PI * t) / (PI * t);
    denominator = 1.0 - (2.0 * ROLL_OFF * t) ** 2;
    if (denominator > -1e-9 && denominator < 1e-9) return sinc * PI / 4.0;
    return sinc * $cos(PI * ROLL_OFF * t) / denominator;
  endfunction

  // Tabulate the target-shaped pulse in bit units
  task automatic build_pulse();
    for (int i = 0; i < TABLE_SIZE; i++) begin
      real t;
      t = real'(i) / TABLE_RES - PULSE_SPAN;
      pulse_table[i] = NOMINAL_H0 * nyquist(t) + NOMINAL_H1 * nyquist(t - 1.0) +
          NOMINAL_H2 * nyquist(t - 2.0);
    end
  endtask

  function automatic real pulse(real t);
    real position;
    int  index;
    real fraction;
    position = (t + PULSE_SPAN) * TABLE_RES;
    if (position < 0.0 || position >= TABLE_SIZE - 1) return 0.0;
    index = int'($floor(position));
    fraction = position - index;
    return pulse_table[index] * (1.0 - fraction) + pulse_table[index+1] * fraction;
  endfunction

  // Generator state of this testbench's draws
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int symbol(int m);
    if (m < 0) return (((m % 4) + 4) % 4) < 2 ? 1 : -1;
    while (symbols.size() <= m) begin
      int next;
      next = symbols.size();
      if (next < data_from) symbols.push_back((next % 4) < 2 ? 1 : -1);
      else if (period_six) symbols.push_back(((next - data_from) % 6) < 3 ? 1 : -1);
      else symbols.push_back(draw(rng_state, 0, 1) ? 1 : -1);
      jitters.push_back(jitter_sigma * gauss(rng_state));
    end
    return symbols[m];
  endfunction

  function automatic real jitter(int m);
    return m < 0 ? 0.0 : jitters[m];
  endfunction

  // Channel output at one sample time
  function automatic real channel(real sample_time);
    real bit_time;
    int  centre;
    real value;
    bit_time = (sample_time - first_centre) / bit_period;
    centre = int'($floor(bit_time));
    value = 0.0;
    for (int m = centre - PULSE_SPAN + 1; m <= centre + PULSE_SPAN; m++) begin
      int a;
      a = symbol(m);
      value += a * pulse(bit_time - m - jitter(m));
    end
    return value;
  endfunction

  function automatic logic [ADC_W-1:0] quantize(real value);
    int code;
    code = int'($floor(value / ADC_SCALE + noise_sigma * gauss(rng_state) + 0.5));
    if (code > 31) code = 31;
    if (code < -32) code = -32;
    return ADC_W'(code);
  endfunction

  // Drive the ADC lanes for one clock
  always @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      adc[k] <= zero_input ? '0 :
          asperity_from > 0 && cycle >= asperity_from && cycle < asperity_from + 2 ? ADC_W'(31) :
          quantize(channel(4.0 * cycle + k));
    end
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // Drive reader 1 as a leader, with a stretch in which it still acquires
  always @(negedge clk) begin
    if (peer_drive) begin
      peer[1].estimate <= !(cycle >= PULSE_CLOCK + 120 && cycle < PULSE_CLOCK + 130);
      peer[1].tracking <= !(cycle >= PULSE_CLOCK + 120 && cycle < PULSE_CLOCK + 130);
      peer[1].kick <= 17'(int'(draw(rng_state, 0, 600)) - 300);
      peer[1].freq <= peer[1].freq + 24'(int'(draw(rng_state, 0, 40)) - 20);
    end
  end

  // Offer reader 1's estimate only from the clock after block J + 2, and watch the borrowed frequency
  // The offer lands after the edge that loaded the substitute, so the unit first sees it in J + 3.
  always @(negedge clk) begin
    if (lend_late && lend_clocks > 0) begin
      logic signed [23:0] moved;
      moved = u_itr.freq - lend_held;
      if (moved < 0) moved = -moved;
      if (u_itr.late_step != '0 && moved != 0) lend_changed++;
      if (int'(moved) > lend_moved) lend_moved = int'(moved);
      lend_clocks--;
    end
    if (lend_late && u_itr.late_step == 3'd3 && !peer[1].estimate) begin
      peer[1].estimate <= 1'b1;
      peer[1].freq <= 24'(LEND_FREQ);
      lend_held = u_itr.freq;
      lend_clocks = LEND_CLOCKS;
      lend_changed = 0;
      lend_moved = 0;
    end
  end

  // Check every clock that a following unit loaded the leader's corrections of the clock before
  // The driver's updates land after this block reads peer, which still holds what the last edge saw.
  logic signed [23:0] seen_own_freq;
  bit                 seen_follow;
  bit                 seen_freeze;

  always @(negedge clk) begin
    if (peer_drive && seen_follow) begin
      follow_clocks++;
      if (!peer[1].tracking || !peer[1].estimate) begin
        own_clocks++;
      end else if (!seen_freeze) begin
        if (u_itr.kick != 20'(peer[1].kick) || u_itr.freq != peer[1].freq) follow_errors++;
      end else begin
        held_clocks++;
        if (u_itr.kick != '0 || u_itr.freq != seen_own_freq) follow_errors++;
      end
    end
    if (bits.no_estimate) missed_pulses++;
    seen_own_freq = u_itr.freq;
    seen_freeze = u_itr.set_loop.loop_freeze;
    seen_follow = rst_n && u_itr.follow && !u_itr.acquiring && !u_itr.acq_begin;
  end

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("ERROR: %s", what);
    end
  endtask

  // Reset the unit and open the read gate
  task automatic reset_with_gate();
    sector_pulse = 1'b0;
    read_gate = 1'b0;
    start_bank = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    read_gate = 1'b1;
  endtask

  task automatic configure(real ratio, int kp, int ki, int kp_pre, int ki_pre);
    for (int b = 0; b < 2; b++) begin
      fe_set[b] = '0;
      fe_set[b].gain = 12'd1024;
      fe_set[b].gain_shift = 4'd12;
      fe_set[b].baseline_shift = 4'd10;
      fe_set[b].ta_threshold = 10'd300;
      fe_set[b].ta_hangover = 10'd8;
      fe_set[b].ta_enable = 1'b1;
      itr_set[b] = '0;
      itr_set[b].step = 18'($rtoi(65536.0 / ratio + 0.5));
      itr_set[b].nominal[0] = 8'(NOMINAL_H0);
      itr_set[b].nominal[1] = 8'(NOMINAL_H1);
      itr_set[b].nominal[2] = 8'(NOMINAL_H2);
      itr_set[b].kp_shift = 4'(kp);
      itr_set[b].ki_shift = 4'(ki);
      itr_set[b].kp_pre_shift = 4'(kp_pre);
      itr_set[b].ki_pre_shift = 4'(ki_pre);
    end
    if (follow_source >= 0) begin
      for (int b = 0; b < 2; b++) itr_set[b].source[0] = 2'(follow_source);
    end
    fe_set[0].gain_freeze = 1'b1;
    fe_set[0].baseline_freeze = 1'b1;
    itr_set[0].loop_freeze = 1'b1;
    itr_set[1].acq_enable = 1'b1;
  endtask

  // All-zero samples from power-up through a sector pulse
  // The reset pulse falls between two clock edges, so the unreset pipeline stages still hold their
  // power-up values when the loops start. Every loop state must stay known and the NCO phase below
  // four samples.
  task automatic zero_run();
    int bad_phase;
    int unknown_out;
    int markers;

    $display("zero input: reset without a clock edge, sector pulse at cycle %0d", PULSE_CLOCK);
    configure(0.94, 4, 3, 4, 3);
    zero_input = 1'b1;
    sector_pulse = 1'b0;
    read_gate = 1'b0;
    start_bank = 1'b0;
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    #0.4 rst_n = 1'b1;
    read_gate = 1'b1;

    bad_phase = 0;
    missed_pulses = 0;
    unknown_out = 0;
    markers = 0;
    for (int c = 0; c < ZERO_CLOCKS; c++) begin
      @(negedge clk);
      sector_pulse = cycle == PULSE_CLOCK;
      start_bank   = sector_pulse;
      if (cycle == PULSE_CLOCK + FALL_AFTER) read_gate = 1'b0;

      // Check the loop state and the outputs every clock
      if ($isunknown(u_itr.phase) || u_itr.phase >= PHASE_LIMIT) bad_phase++;
      if ($isunknown({fe_out, bits, loop_err, u_itr.freq, u_itr.kick})) unknown_out++;
      if (bits.start != '0) markers++;
      if (c % 500 == 0) $display("zero input: clock %0d, phase 0x%05h", c, u_itr.phase);
    end
    check(bad_phase == 0, $sformatf(
          "zero input: NCO phase unknown or out of range in %0d clocks", bad_phase));
    check(unknown_out == 0, $sformatf(
          "zero input: unknown outputs or loop state in %0d clocks", unknown_out));
    check(markers == 1, $sformatf("zero input: %0d start markers", markers));
    check(missed_pulses == 1, $sformatf("zero input: no estimate flagged %0d times", missed_pulses));

    // Clear the cycle count in reset before noise returns, so the later runs draw the same stimulus
    rst_n = 1'b0;
    @(posedge clk);
    #0.1 zero_input = 1'b0;
  endtask

  // One acquisition run
  task automatic run(real ratio, real offset, int phase_step, int kp, int ki, int kp_pre,
                     int ki_pre, bit disturb,
                     int restart_at, output int acquired, output real rms, output int wrong,
                     output int window_end, output int begin_delay);
    real errors[$];
    bit truth[$];
    bit decisions[$];
    bit sending;
    int forced_at;
    bit collided;
    int bit_number;
    int markers;
    int falls;
    int clocks;
    int total_bits;
    bit counting;
    real square_sum;
    int square_count;
    int ahead_blocks;
    int last_window_block;
    int main_blocks;

    configure(ratio, kp, ki, kp_pre, ki_pre);
    ahead_blocks = -1;
    last_window_block = -1;
    main_blocks = 0;
    jump_first_bit = -1;

    // Acquire first on bank 0 with another target, so that a restart must load bank 1's target
    if (restart_at > 0) begin
      itr_set[0].acq_enable = 1'b1;
      itr_set[0].nominal[0] = 8'(OTHER_H0);
      itr_set[0].nominal[2] = 8'(OTHER_H2);
    end
    bit_period = (1.0 / ratio) * (1.0 + offset);
    symbols.delete();
    jitters.delete();
    first_centre = phase_step * bit_period / PHASES - 40.0 * bit_period;
    data_from = int'((4.0 * (restart_at > 0 ? restart_at : PULSE_CLOCK) - first_centre) / bit_period)
        + PREAMBLE_AFTER;
    window_end = -1;
    begin_delay = -1;
    collided = 1'b0;
    reset_with_gate();

    bit_number = 0;
    markers = 0;
    falls = 0;
    clocks = 0;
    total_bits = 0;
    counting = 1'b0;
    sending = 1'b0;
    forced_at = -1;
    while (bit_number < RUN_BITS && clocks < WATCHDOG) begin
      @(negedge clk);
      clocks++;
      sector_pulse = cycle == PULSE_CLOCK || (restart_at > 0 && cycle == restart_at);
      start_bank   = sector_pulse && (restart_at == 0 || cycle == restart_at);
      if (cycle == PULSE_CLOCK + FALL_AFTER) read_gate = 1'b0;

      // Note when window 1 of the look-ahead completes and when a restart loads the target then
      if (begin_delay < 0 && u_itr.begin_ahead) begin_delay = cycle - PULSE_CLOCK;
      if (window_end < 0 && u_itr.u_lookahead.side5.end1
          && u_itr.u_lookahead.side5.epoch == u_itr.u_lookahead.epoch)
        window_end = cycle;
      if (u_itr.u_acq.target_load && u_itr.u_acq.done1) collided = 1'b1;

      // Count the look-ahead's blocks up to the one that holds the last bit of window 2
      if (u_itr.u_lookahead.nco_first) begin
        ahead_blocks = 0;
        last_window_block = -1;
      end
      if (ahead_blocks >= 0) begin
        if (last_window_block < 0 && int'(u_itr.u_lookahead.nco_base_bit)
            + int'(u_itr.u_lookahead.nco_count) > LAST_WINDOW_BIT)
          last_window_block = ahead_blocks;
        ahead_blocks++;
      end

      // Phase error of every bit the NCO places, from the last acquisition on
      if (u_itr.nco_first) begin
        counting = 1'b1;
        errors.delete();
        truth.delete();
        bit_number = 0;
        main_blocks = 0;
      end

      // Compare the frequency preset with the true offset of the step
      if (u_itr.acquiring && u_itr.solve_valid) begin
        preset_ratio = real'(u_itr.freq_preset)
            / ((bit_period - real'(itr_set[1].step) / 65536.0) * 16777216.0);
        preset_value = u_itr.freq_preset;
      end

      // Write the front end's blocks up to well past block J, so the models can replay them
      if (dump_fd != 0 && restart_at == 0 && clocks <= DUMP_CLOCKS) begin
        string line;
        line = $sformatf("fe %0d", cycle);
        for (int k = 0; k < LANES; k++) begin
          int sample;
          sample = int'($signed(fe_out.x[k]));
          line = {line, $sformatf(" %0d", sample)};
        end
        line = {line, $sformatf(" %b %b %b %b", fe_out.erase, fe_out.marker.start, fe_out.marker.fall,
                                fe_out.marker.bank)};
        $fdisplay(dump_fd, "%s %0d", line, int'($signed(fe_out.rebase)));
      end

      // The kick must reach block J, JUMP_BLOCKS after window 2's last block less the look-ahead,
      // at the bit the look-ahead found for it
      if (u_itr.acquiring_done) begin
        jump_first_bit = int'(u_itr.nco_base_bit);
        check(main_blocks == last_window_block + JUMP_BLOCKS - ITR_LOOKAHEAD
              && u_itr.nco_base_bit == u_itr.jump_bit, $sformatf(
              "kick on block %0d at bit %0d, window 2 ended in look-ahead block %0d, bit %0d expected",
              main_blocks, u_itr.nco_base_bit, last_window_block, u_itr.jump_bit));
      end
      if (counting) main_blocks++;
      if (counting) begin
        for (int i = 0; i < int'(u_itr.nco_count); i++) begin
          real instant;
          real position;
          instant  = 4.0 * (cycle - 1 - NCO_DELAY) + real'(u_itr.lane_pos[i]) / 65536.0;
          position = (instant - first_centre) / bit_period;
          errors.push_back(position - $floor(position + 0.5));
          truth.push_back(symbol(int'($floor(position + 0.5))) > 0);
          bit_number++;
        end
      end

      // Decisions from the start marker's bit on, whatever lane it takes
      for (int i = 0; i < int'(bits.count); i++) begin
        if (bits.start[i]) begin
          sending = 1'b1;
          decisions.delete();
        end
        if (sending) decisions.push_back(bits.dec[i]);
      end

      // Give the state opposite the best one the lowest metric once, which the trellis must
      // recover from within its decision delay
      if (disturb && forced_at < 0 && decisions.size() >= FORCE_BIT + 3) begin
        logic [1:0] opposite;
        logic [14:0] lowered;
        opposite = ~u_itr.u_trellis.best;
        lowered = u_itr.u_trellis.metric[u_itr.u_trellis.best] - 15'(UPSET_METRIC);
        case (opposite)
          2'd0: begin
            force u_itr.u_trellis.metric[0] = lowered;
            #1.0 release u_itr.u_trellis.metric[0];
          end
          2'd1: begin
            force u_itr.u_trellis.metric[1] = lowered;
            #1.0 release u_itr.u_trellis.metric[1];
          end
          2'd2: begin
            force u_itr.u_trellis.metric[2] = lowered;
            #1.0 release u_itr.u_trellis.metric[2];
          end
          default: begin
            force u_itr.u_trellis.metric[3] = lowered;
            #1.0 release u_itr.u_trellis.metric[3];
          end
        endcase
        check(u_itr.u_trellis.best == opposite, "forced trellis metric not held after release");
        forced_at = decisions.size() - 1;
        $display("trellis state upset after bit %0d", forced_at);
      end

      // Count and marker invariants
      if (bits.count > 3'(LANES)) check(1'b0, "more than four bits in a clock");
      if ((bits.start | bits.fall) & ~((4'b1 << bits.count) - 4'b1)) begin
        check(1'b0, "marker on an empty lane");
      end
      if (bits.start != '0) begin
        markers++;
        check(
            $onehot(bits.start),
            $sformatf("start marker at cycle %0d lanes %b", cycle - 1, bits.start));
        check(bits.bank == (restart_at == 0 || markers == 2), "start marker without its bank");
      end
      if (bits.fall != '0) falls++;
      if (counting) total_bits += int'(bits.count);
    end
    check(clocks < WATCHDOG, "watchdog expired");
    check(markers == (restart_at > 0 ? 2 : 1), $sformatf("%0d start markers", markers));
    if (restart_at > 0) check(collided, "the restart missed the end of window 1");
    check(falls == 1, $sformatf("%0d fall markers", falls));

    acquired = 0;
    for (int b = 0; b < errors.size(); b++) begin
      if (errors[b] > ACQ_THRESHOLD || errors[b] < -ACQ_THRESHOLD) acquired = b + 1;
    end
    square_sum   = 0.0;
    square_count = 0;
    for (int b = RMS_FROM; b < errors.size(); b++) begin
      square_sum += errors[b] ** 2;
      square_count++;
    end
    rms   = square_count > 0 ? $sqrt(square_sum / square_count) : 1.0;
    jump_error = jump_first_bit >= 0 && jump_first_bit < errors.size() ? errors[jump_first_bit] : 1.0;
    if (dump_fd != 0 && restart_at == 0) begin
      $fdisplay(dump_fd, "run %0.2f %0.3f %0d step %0d period %0.12f preset %0d", ratio, offset,
                phase_step, itr_set[1].step, bit_period, preset_value);
    end

    // Keep the worst phase error of every bit from block J to the acquisition bound
    jump_worst = 0.0;
    for (int b = jump_first_bit < 0 ? ACQ_LIMIT + 1 : jump_first_bit; b <= ACQ_LIMIT
         && b < errors.size(); b++) begin
      if (errors[b] > jump_worst) jump_worst = errors[b];
      if (-errors[b] > jump_worst) jump_worst = -errors[b];
    end
    if (restart_at == 0) begin
      int side;
      side = ratio > 0.7 ? 1 : 0;
      if (jump_first_bit >= 0 && jump_first_bit < earliest_jump[side])
        earliest_jump[side] = jump_first_bit;
      for (int b = jump_first_bit < 0 ? ACQ_LIMIT + 1 : jump_first_bit; b <= ACQ_LIMIT
           && b < errors.size(); b++) begin
        real size;
        size = errors[b] < 0.0 ? -errors[b] : errors[b];
        if (size > worst_error[side][b]) worst_error[side][b] = size;
        if (size > ACQ_THRESHOLD) wide_runs[side][b]++;
      end
    end

    // Compare the decisions with the true symbols, allowing the recovery bits after the upset
    wrong = 0;
    for (int k = DECIDED_FROM + 1; k < decisions.size() && k - 1 < truth.size(); k++) begin
      if (forced_at >= 0 && k - 1 > forced_at && k - 1 <= forced_at + RECOVER_BITS) continue;
      if (decisions[k-1] != truth[k-1]) begin
        if (wrong < 4) $display("ERROR: wrong decision at bit %0d", k - 1);
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%0d wrong decisions from bit %0d", wrong, DECIDED_FROM));
    if (disturb) check(forced_at >= 0, "trellis state never upset");
    if ($test$plusargs("trace")) begin
      for (int b = 0; b < errors.size(); b += 4) $display("trace %0d %0.4f", b, errors[b]);
    end
  endtask

  // Acquisition at 0.94 with a second sector pulse at second_at, if any
  // Bank 1 acquires with the nominal target. Bank 0 has another target, a frozen loop and
  // acquisition disabled, and a second pulse selects it unless second_acq is set.
  task automatic collide(int second_at, bit second_acq, output int begin_at, output int solve_at,
                         output bit solve_restarted, output logic [9:0] theta,
                         output logic signed [23:0] preset, output logic signed [19:0] jump,
                         output logic signed [23:0] freq_after, output logic signed [19:0] kick_after,
                         output bit acquiring_after, output int preset_held);
    bit epoch_at_solve;
    configure(0.94, kp_shifts[1], ki_shifts[1], kp_pre_shifts[1], ki_pre_shifts[1]);
    if (asperity_from > 0) begin
      fe_set[0].ta_threshold = 10'd150;
      fe_set[1].ta_threshold = 10'd150;
    end
    itr_set[0].nominal[0] = 8'(OTHER_H0);
    itr_set[0].nominal[2] = 8'(OTHER_H2);
    bit_period = (1.0 / 0.94) * (1.0 + collide_offset);
    symbols.delete();
    jitters.delete();
    first_centre = -40.0 * bit_period;
    data_from = int'((4.0 * PULSE_CLOCK - first_centre) / bit_period) + PREAMBLE_AFTER;
    reset_with_gate();

    begin_at = -1;
    solve_at = -1;
    solve_restarted = 1'b0;
    preset_held = 0;
    first_za_clock = -1;
    first_za = '0;
    aided_clocks = 0;
    aided_early = 0;
    late_seen = 1'b0;
    late_aided = 1'b0;
    late_freq = '0;
    late_expected = '0;
    late_loaded = '0;
    late_error = 1.0;
    epoch_at_solve = 1'b0;
    main_restart_at = -1;
    for (int c = 0; c < PULSE_CLOCK + 160; c++) begin
      @(negedge clk);
      sector_pulse = cycle == PULSE_CLOCK || cycle == second_at;
      start_bank   = cycle == PULSE_CLOCK || (second_acq && cycle == second_at);

      // Take the solution in block J's clock, and the loop state after its edge
      if (begin_at < 0 && u_itr.acq_begin) begin_at = cycle;
      if (begin_at >= 0 && cycle > begin_at && u_itr.acq_begin) main_restart_at = cycle;
      if (solve_at >= 0 && cycle == solve_at + 1) begin
        freq_after = u_itr.freq;
        kick_after = u_itr.kick;
        acquiring_after = u_itr.acquiring;
        offered_kick = u_itr.corr.kick;
        solve_restarted = solve_restarted && u_itr.u_lookahead.epoch != epoch_at_solve;
      end
      if (solve_at >= 0 && cycle > solve_at && cycle <= solve_at + 9 && u_itr.freq == preset)
        preset_held++;
      if (solve_at >= 0 && first_za_clock < 0 && cycle > solve_at && u_itr.z_preamble) begin
        first_za_clock = cycle - solve_at;
        first_za = u_itr.z_sum;
      end

      // Follow a kick from window 1 alone: frequency of block J + 2, kick and phase of block J + 4
      if (u_itr.late_step == 3'd3) late_freq = u_itr.freq;
      if (u_itr.late_step == 3'd4) late_expected = u_itr.late_kick;
      if (u_itr.late_step == 3'd5) begin
        real position;
        late_seen = 1'b1;
        late_loaded = u_itr.kick;
        late_aided = u_itr.nco_aided;
        position = (4.0 * (cycle - 1 - NCO_DELAY) + real'(u_itr.lane_pos[0]) / 65536.0 - first_centre)
            / bit_period;
        late_error = position - $floor(position + 0.5);
      end
      if (solve_at >= 0 && u_itr.side1.aided != '0) begin
        aided_clocks++;
        if (!late_seen) aided_early++;
      end
      if (u_itr.u_acq.angle_valid && u_itr.u_acq.angle_tag == 2'd2)
        solve_drift = u_itr.u_acq.drift_early;
      if (solve_at < 0 && u_itr.acquiring && u_itr.solve_valid) begin
        solve_at = cycle;
        solve_restarted = u_itr.begin_ahead;
        epoch_at_solve = u_itr.u_lookahead.epoch;
        theta = u_itr.u_acq.theta_target;
        preset = u_itr.freq_preset;
        jump = u_itr.jump_kick;
      end
    end
  endtask

  // Collisions at the end of an acquisition
  task automatic collision_runs();
    int begin_ref;
    int solve_ref;
    int begin_at;
    int solve_at;
    int held;
    int delay;
    bit restarted;
    bit acquiring_after;
    logic [9:0] theta_ref;
    logic [9:0] theta;
    logic signed [23:0] preset_ref;
    logic signed [23:0] preset;
    logic signed [23:0] freq_after;
    logic signed [19:0] jump;
    logic signed [19:0] kick_after;

    // Reference: the preset holds until the Z of block J arrives
    collide(0, 1'b0, begin_ref, solve_ref, restarted, theta_ref, preset_ref, jump, freq_after,
            kick_after, acquiring_after, held);
    delay = begin_ref - PULSE_CLOCK;
    $display("collisions: block J in clock %0d, marker delay %0d clocks", solve_ref, delay);
    check(solve_ref > 0 && freq_after == preset_ref && kick_after == jump && !acquiring_after,
          "collisions: block J did not take the preset and kick");
    check(offered_kick == '0 && u_itr.corr.estimate, $sformatf(
          "collisions: acquisition kick offered as %0d, estimate %0b", offered_kick,
          u_itr.corr.estimate));
    // A zero sum from block J leaves the preset one clock longer
    check(first_za_clock == PRESET_CLOCKS && held == PRESET_CLOCKS + (first_za == '0 ? 1 : 0),
          $sformatf("collisions: preset held for %0d of %0d clocks, first aided sum %0d in clock %0d",
                    held, PRESET_CLOCKS, first_za, first_za_clock));
    check(aided_clocks > 0 && !u_itr.u_acq.window_erased[0] && !u_itr.u_acq.window_erased[1],
          "collisions: reference run not aided");

    // A start marker on the look-ahead in block J's clock drops the estimate, and the NCO restarts
    // when the marker leaves the delay line
    collide(solve_ref - (delay - ITR_LOOKAHEAD), 1'b1, begin_at, solve_at, restarted, theta, preset,
            jump, freq_after, kick_after, acquiring_after, held);
    check(solve_at == solve_ref && restarted, "collisions: the start marker missed block J");
    check(freq_after == '0 && kick_after == '0 && acquiring_after && held == 0, $sformatf(
          "collisions: restart in block J left frequency %0d, kick %0d, acquiring %0b",
          freq_after, kick_after, acquiring_after));
    check(main_restart_at == solve_ref + ITR_LOOKAHEAD, $sformatf(
          "collisions: the NCO restarted in clock %0d, expected %0d", main_restart_at,
          solve_ref + ITR_LOOKAHEAD));

    // A start marker one clock later comes after block J and keeps its estimate
    collide(solve_ref - (delay - ITR_LOOKAHEAD) + 1, 1'b1, begin_at, solve_at, restarted, theta,
            preset, jump, freq_after, kick_after, acquiring_after, held);
    check(solve_at == solve_ref && !restarted && freq_after == preset && kick_after == jump
          && !acquiring_after, "collisions: a start marker after block J dropped its estimate");

    // A marker without acquisition keeps the target of block c0's bank
    collide(PULSE_CLOCK + 10, 1'b0, begin_at, solve_at, restarted, theta, preset, jump,
            freq_after, kick_after, acquiring_after, held);
    check(solve_at > 0 && theta == theta_ref && !acquiring_after, $sformatf(
          "collisions: plain marker during acquisition gave target angle %0d, expected %0d",
          $signed(theta), $signed(theta_ref)));

    // A plain marker into block J selects a frozen loop, but the preset and kick still load
    collide(solve_ref - delay, 1'b0, begin_at, solve_at, restarted, theta, preset, jump,
            freq_after, kick_after, acquiring_after, held);
    check(solve_at == solve_ref && u_itr.set_bank[0].loop_freeze, "collisions: no frozen bank");
    check(freq_after == preset && kick_after == jump && !acquiring_after, $sformatf(
          "collisions: frozen bank in block J left frequency %0d against preset %0d",
          freq_after, preset));

    // An asperity over window 2 leaves block J without a kick, and window 1 gives the kick of J + 4
    // A peer offers the reference run's frequency from block J + 2 on.
    peer[1].estimate = 1'b1;
    peer[1].freq = preset_ref;
    asperity_from = PULSE_CLOCK + WINDOW_2_HIT;
    collide(0, 1'b0, begin_at, solve_at, restarted, theta, preset, jump, freq_after, kick_after,
            acquiring_after, held);
    asperity_from = 0;
    peer = '{default: '0};
    $display("asperity over window 2: %0d groups of window 1 kept, kick %0d, phase error %0.4f bit",
             u_itr.u_acq.prefix_groups, late_loaded, late_error);
    check(u_itr.u_acq.window_erased[1] && !u_itr.u_acq.window_erased[0] && u_itr.u_acq.first_only
          && solve_at == solve_ref, "asperity: window 2 alone not erased");
    check(freq_after == '0 && kick_after == '0 && !acquiring_after, $sformatf(
          "asperity: block J took frequency %0d and kick %0d", freq_after, kick_after));
    check(late_seen && late_freq == preset_ref && late_loaded == late_expected && late_aided
          && aided_early == 0 && aided_clocks > 0, $sformatf(
          "asperity: frequency %0d against %0d, kick %0d against %0d, %0d aided clocks before J + 4",
          late_freq, preset_ref, late_loaded, late_expected, aided_early));
    check(late_error < LATE_LIMIT && late_error > -LATE_LIMIT, $sformatf(
          "asperity: phase error %0.4f bit after the kick from window 1", late_error));

    // An asperity over window 1 as well drops the kick, the preset and the aiding
    asperity_from = PULSE_CLOCK + WINDOW_1_HIT;
    collide(0, 1'b0, begin_at, solve_at, restarted, theta, preset, jump, freq_after, kick_after,
            acquiring_after, held);
    asperity_from = 0;
    $display("asperity over window 1: %0d groups kept", u_itr.u_acq.prefix_groups);
    check(u_itr.u_acq.window_erased[0] && !u_itr.u_acq.first_only && solve_at == solve_ref,
          "asperity: window 1 not erased");
    check(freq_after == '0 && kick_after == '0 && !acquiring_after && aided_clocks == 0
          && late_seen && late_loaded == '0 && !late_aided, $sformatf(
          "asperity: frequency %0d, kick %0d and %0d in block J + 4, %0d aided clocks after block J",
          freq_after, kick_after, late_loaded, aided_clocks));
  endtask

  // Leaders, followers and readers without an estimate of their own
  task automatic follow_runs();
    int begin_at;
    int solve_at;
    int held;
    bit restarted;
    bit acquiring_after;
    logic [9:0] theta;
    logic signed [23:0] preset;
    logic signed [23:0] freq_after;
    logic signed [19:0] jump;
    logic signed [19:0] kick_after;

    // A follower takes its own preset and kick in block J, then its leader's corrections
    $display("follower: reader 0 follows reader 1");
    follow_source = 1;
    follow_clocks = 0;
    follow_errors = 0;
    held_clocks = 0;
    own_clocks = 0;
    peer[1] = '0;
    peer[1].freq = 24'(-5000);
    peer_drive = 1'b1;
    collide(0, 1'b0, begin_at, solve_at, restarted, theta, preset, jump, freq_after, kick_after,
            acquiring_after, held);
    peer_drive = 1'b0;
    follow_source = -1;
    check(freq_after == preset && kick_after == jump && !acquiring_after,
          "follower: block J did not take its own preset and kick");
    $display("follower: %0d clocks checked, %0d held, %0d on its own loop, %0d wrong",
             follow_clocks, held_clocks, own_clocks, follow_errors);
    check(follow_clocks > 100 && held_clocks > 0 && own_clocks == 10 && follow_errors == 0,
          $sformatf("follower: %0d of %0d clocks did not follow the leader", follow_errors,
                    follow_clocks));
    check(u_itr.corr.estimate && u_itr.corr.tracking, "follower: corrections not offered");

    // Without an estimate the unit takes the lowest-numbered reader's, or its source's
    for (int choice = 0; choice < 3; choice++) begin
      int expected;
      peer = '{default: '0};
      peer[1].estimate = 1'b1;
      peer[1].freq = 24'(-3000);
      if (NREADERS > 2) begin
        peer[2].estimate = 1'b1;
        peer[2].freq = 24'(7000);
      end
      if (choice == 2) peer[1].estimate = 1'b0;
      follow_source = choice == 1 && NREADERS > 2 ? 2 : 0;
      expected = choice == 1 && NREADERS > 2 ? 7000 : choice == 2 ? (NREADERS > 2 ? 7000 : 0) : -3000;
      missed_pulses = 0;
      asperity_from = PULSE_CLOCK + WINDOW_1_HIT;
      collide(0, 1'b0, begin_at, solve_at, restarted, theta, preset, jump, freq_after,
              kick_after, acquiring_after, held);
      asperity_from = 0;
      $display("no estimate: source %0d, frequency %0d in block J and %0d in J + 2, expected %0d",
               follow_source, freq_after, late_freq, expected);
      follow_source = -1;
      check(freq_after == '0 && late_freq == 24'(expected) && kick_after == '0
            && missed_pulses == 1 && !u_itr.corr.estimate, $sformatf(
            "no estimate: frequency %0d then %0d against %0d, kick %0d, %0d flags", freq_after,
            late_freq, expected, kick_after, missed_pulses));
    end

    // A lender that offers its estimate only after block J + 2 is not taken
    begin
      int expected;
      peer = '{default: '0};
      if (NREADERS > 2) begin
        peer[2].estimate = 1'b1;
        peer[2].freq = 24'(-3000);
      end
      expected = NREADERS > 2 ? -3000 : 0;
      follow_source = 0;
      missed_pulses = 0;
      lend_late = 1'b1;
      lend_clocks = 0;
      lend_held = '0;
      lend_changed = -1;
      asperity_from = PULSE_CLOCK + WINDOW_1_HIT;
      collide(0, 1'b0, begin_at, solve_at, restarted, theta, preset, jump, freq_after,
              kick_after, acquiring_after, held);
      asperity_from = 0;
      lend_late = 1'b0;
      follow_source = -1;
      $display(
          "late lender: F %0d from J + 2, %0d offered later, %0d changes, moved %0d in %0d clocks",
          late_freq, LEND_FREQ, lend_changed, lend_moved, LEND_CLOCKS);
      check(late_freq == 24'(expected) && lend_held == late_freq && lend_changed == 0
            && lend_moved < (LEND_FREQ - expected) / 4 && missed_pulses == 1
            && !u_itr.corr.estimate, $sformatf(
            "late lender: frequency %0d against %0d, %0d clocks changed before J + 5, moved by %0d",
            late_freq, expected, lend_changed, lend_moved));
    end
    peer = '{default: '0};
  endtask

  // A drift beyond the pull-in range counts as a lost window 2
  // The offset of 0.75 % gives a drift of about 490/1024 bit, above the limit of 448.
  task automatic drift_run();
    int begin_at;
    int solve_at;
    int held;
    bit restarted;
    bit acquiring_after;
    logic [9:0] theta;
    logic signed [23:0] preset;
    logic signed [23:0] freq_after;
    logic signed [19:0] jump;
    logic signed [19:0] kick_after;
    logic signed [9:0] drift;

    // Offer reader 1's frequency for the borrow
    peer = '{default: '0};
    peer[1].estimate = 1'b1;
    peer[1].freq = 24'(-3000);
    follow_source = 0;
    missed_pulses = 0;
    collide_offset = 0.0075;
    collide(0, 1'b0, begin_at, solve_at, restarted, theta, preset, jump, freq_after, kick_after,
            acquiring_after, held);
    collide_offset = 0.005;
    follow_source = -1;
    peer = '{default: '0};
    drift = solve_drift;
    $display("wide drift: drift %0d, frequency %0d in block J and %0d in J + 2, %0d flags, kick %0d in J + 4",
             drift, freq_after, late_freq, missed_pulses, late_loaded);

    // Check the window 2 loss and the borrowed frequency
    check(!u_itr.u_acq.window_erased[1] && !u_itr.u_acq.window_weak[1]
          && (drift > 10'sd448 || drift < -10'sd448), $sformatf(
          "wide drift: drift %0d not beyond the limit, or window 2 erased or weak", drift));
    check(freq_after == '0 && kick_after == '0 && !acquiring_after && missed_pulses == 1
          && late_freq == 24'(-3000) && !u_itr.corr.estimate, $sformatf(
          "wide drift: frequency %0d then %0d against -3000, kick %0d, %0d flags", freq_after,
          late_freq, kick_after, missed_pulses));

    // Check the kick of block J + 4 from window 1 alone
    check(u_itr.u_acq.first_only && late_seen && late_loaded == late_expected && late_aided,
          $sformatf("wide drift: kick %0d against %0d from window 1, first only %0b", late_loaded,
                    late_expected, u_itr.u_acq.first_only));
  endtask

  // Send random blocks straight into the delay line and follow them to its output
  // Every clock carries another rebase, and flagged samples are 0 as the front end sends them, so a
  // rebase that is dropped, taken a clock off or applied to a flagged sample changes in_d.
  task automatic rebase_run();
    sol_fe_out_t model[ITR_LOOKAHEAD+1];
    sol_fe_out_t next[ITR_LOOKAHEAD+1];
    int rebased, saturated, flagged, markers, wrong;

    $display("delay line: %0d random blocks with random rebase, flags and markers", REBASE_CLOCKS);
    configure(0.94, 4, 4, 3, 2);
    direct = 1'b1;
    direct_in = '0;
    model = '{default: '0};
    reset_with_gate();
    @(negedge clk);
    rebased = 0;
    saturated = 0;
    flagged = 0;
    markers = 0;
    wrong = 0;
    for (int c = 0; c < REBASE_CLOCKS; c++) begin
      sol_fe_out_t block;

      // Draw the next block, with large samples and rebases now and then
      block = '0;
      for (int j = 0; j < LANES; j++) begin
        block.erase[j] = draw(rng_state, 0, 3) == 0;
        if (!block.erase[j])
          block.x[j] = FE_W'(draw(rng_state, 0, 3) == 0 ? (draw(rng_state, 0, 1) ? 127 : -128)
                                                         : int'(draw(rng_state, 0, 255)) - 128);
      end
      block.marker.start = draw(rng_state, 0, 63) == 0;
      block.marker.fall = draw(rng_state, 0, 63) == 0;
      block.marker.bank = 1'(draw(rng_state, 0, 1));
      block.rebase = REBASE_W'(draw(rng_state, 0, 3) == 0 ? int'(draw(rng_state, 0, 511)) - 256
                                                          : int'(draw(rng_state, 0, 16)) - 8);
      direct_in = block;
      @(negedge clk);

      // Follow the edge that took the block
      next[0] = direct_in;
      for (int k = 1; k <= ITR_LOOKAHEAD; k++) next[k] = model[k-1];
      for (int j = 0; j < LANES; j++) begin
        int shifted;
        if (model[ITR_LOOKAHEAD-2].erase[j]) begin
          if (direct_in.rebase != '0) flagged++;
          continue;
        end
        shifted = int'($signed(model[ITR_LOOKAHEAD-2].x[j])) - int'($signed(direct_in.rebase));
        if (shifted != int'($signed(model[ITR_LOOKAHEAD-2].x[j]))) rebased++;
        if (shifted > 127 || shifted < -128) saturated++;
        if (shifted > 127) shifted = 127;
        if (shifted < -128) shifted = -128;
        next[ITR_LOOKAHEAD-1].x[j] = FE_W'(shifted);
      end
      model = next;
      if (model[ITR_LOOKAHEAD-1].marker.start || model[ITR_LOOKAHEAD-1].marker.fall) markers++;

      // Compare the last stage and the one after it
      if (u_itr.in_d != model[ITR_LOOKAHEAD-1] || u_itr.in_q != model[ITR_LOOKAHEAD]) begin
        wrong++;
        if (wrong <= 5)
          $display("ERROR: delay line clock %0d: in_d x %h erase %b marker %h, expected x %h erase %b marker %h",
                   c, u_itr.in_d.x, u_itr.in_d.erase, u_itr.in_d.marker,
                   model[ITR_LOOKAHEAD-1].x, model[ITR_LOOKAHEAD-1].erase,
                   model[ITR_LOOKAHEAD-1].marker);
      end
    end
    direct = 1'b0;
    $display("delay line: %0d samples rebased, %0d of them saturated, %0d flagged samples left with a rebase on in, %0d markers, %0d clocks wrong",
             rebased, saturated, flagged, markers, wrong);
    check(wrong == 0, $sformatf("delay line: %0d clocks with a wrong block at the output", wrong));
    check(rebased > 0 && saturated > 0 && flagged > 0 && markers > 0,
          "delay line: the stimulus missed a rebase, a saturation, a flagged sample or a marker");
  endtask

  initial begin
    automatic real ratios[2] = '{0.5, 0.94};
    automatic real offsets[2] = '{-0.005, 0.005};
    int worst_acquired;
    real worst_rms;
    int acquired_runs;
    int restart_at;
    int unsigned stimulus_seed;

    passed = 0;
    failed = 0;
    follow_source = -1;
    peer_drive = 1'b0;

    // Take a looser acquisition bound where the mutant runs ask for one
    if (!$value$plusargs("acq_limit=%d", acq_limit)) acq_limit = ACQ_LIMIT;
    if (acq_limit != ACQ_LIMIT) $display("acquisition bound %0d bits", acq_limit);
    if (!$value$plusargs("rms_limit=%f", rms_limit)) rms_limit = RMS_LIMIT;
    // Take other ADC noise and jitter where asked, to separate their share of the estimate errors
    if (!$value$plusargs("noise=%f", noise_sigma)) noise_sigma = NOISE_SIGMA;
    if (!$value$plusargs("jitter=%f", jitter_sigma)) jitter_sigma = JITTER_SIGMA;
    if (noise_sigma != NOISE_SIGMA || jitter_sigma != JITTER_SIGMA)
      $display("ADC noise %0.2f LSB, jitter %0.3f bit", noise_sigma, jitter_sigma);
    if (rms_limit != RMS_LIMIT) $display("rms phase-error bound %0.4f bit", rms_limit);
    skip_upset = $test$plusargs("no_upset");
    // Write every run's front-end blocks to a file where asked, for a replay in the models
    begin
      string dump_name;
      dump_fd = 0;
      if ($value$plusargs("dump_fe=%s", dump_name)) dump_fd = $fopen(dump_name, "w");
    end
    if (skip_upset) $display("no trellis state upset");
    // Send data of period six (111000), which gives the detector its largest gain, where asked
    period_six = $test$plusargs("period_six");
    if (period_six) $display("data 111000 repeated");
    // Take other preamble gains at a ratio of 0.5 or 0.94 where asked
    void'($value$plusargs("kp_pre_low=%d", kp_pre_shifts[0]));
    void'($value$plusargs("ki_pre_low=%d", ki_pre_shifts[0]));
    void'($value$plusargs("kp_pre_high=%d", kp_pre_shifts[1]));
    void'($value$plusargs("ki_pre_high=%d", ki_pre_shifts[1]));
    // Take other tracking gains, or another stimulus seed, where asked
    void'($value$plusargs("kp_low=%d", kp_shifts[0]));
    void'($value$plusargs("ki_low=%d", ki_shifts[0]));
    void'($value$plusargs("kp_high=%d", kp_shifts[1]));
    void'($value$plusargs("ki_high=%d", ki_shifts[1]));
    if (kp_shifts[0] != 4 || ki_shifts[0] != 4 || kp_shifts[1] != 5 || ki_shifts[1] != 5)
      $display("tracking shifts %0d/%0d at 0.5 and %0d/%0d at 0.94", kp_shifts[0], ki_shifts[0],
               kp_shifts[1], ki_shifts[1]);
    if ($value$plusargs("stimulus_seed=%d", stimulus_seed)) begin
      rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(stimulus_seed) * 64'h0000_0100_0000_01b3);
      $display("stimulus seed %0d", stimulus_seed);
    end
    worst_acquired = 0;
    acquired_runs = 0;
    worst_error = '{default: '{default: 0.0}};
    wide_runs = '{default: '{default: 0}};
    earliest_jump = '{ACQ_LIMIT, ACQ_LIMIT};
    worst_rms = 0.0;
    adc = '0;
    build_pulse();

    // Run the zero case first, while the datapath still holds its power-up values
    zero_run();
    for (int r = 0; r < 2; r++) begin
      for (int o = 0; o < 2; o++) begin
        for (int p = 0; p < PHASES; p++) begin
          int  acquired;
          real rms;
          int  wrong;
          int  window_end;
          int  begin_delay;
          run(ratios[r], offsets[o], p, kp_shifts[r], ki_shifts[r], kp_pre_shifts[r],
              ki_pre_shifts[r], p == 0 && !skip_upset, 0, acquired, rms, wrong,
              window_end, begin_delay);
          if (r == 1 && o == 1 && p == RESTART_PHASE) restart_at = window_end - begin_delay;
          $display(
              "ratio %0.2f offset %0.3f phase %2d/16: acquired at bit %0d, block J at bit %0d with phase error %0.4f bit, worst %0.4f bit to bit %0d, rms %0.4f bit, %0d wrong decisions, preset %0.2f of the offset",
              ratios[r], offsets[o], p, acquired, jump_first_bit, jump_error, jump_worst,
              ACQ_LIMIT, rms, wrong, preset_ratio);
          check(acquired <= acq_limit, $sformatf("acquisition took %0d bits", acquired));
          check(rms < rms_limit, $sformatf("steady-state rms %0.4f bit", rms));
          if (acquired <= acq_limit) acquired_runs++;
          if (acquired > worst_acquired) worst_acquired = acquired;
          if (rms > worst_rms) worst_rms = rms;
        end
      end
    end
    $display(
        "%0d of 64 runs acquired within %0d bits, worst acquisition %0d bits, worst rms %0.4f bit",
        acquired_runs, acq_limit, worst_acquired, worst_rms);

    // Print the worst phase error over the 32 runs of each ratio at every bit from block J on
    $display("phase error from block J to bit %0d, worst of 32 runs and runs outside %0.2f bit",
             ACQ_LIMIT, ACQ_THRESHOLD);
    $display("  bit  ratio 0.50        ratio 0.94");
    for (int b = earliest_jump[0] < earliest_jump[1] ? earliest_jump[0] : earliest_jump[1];
         b <= ACQ_LIMIT; b++) begin
      $display("  %3d  %0.4f  %2d runs   %0.4f  %2d runs", b, worst_error[0][b], wide_runs[0][b],
               worst_error[1][b], wide_runs[1][b]);
    end

    // Restart acquisition in the clock in which window 1 of the first one completes
    // The NCO runs open loop until block J, so the same run meets window 1 at the same clock again.
    begin
      int  acquired;
      real rms;
      int  wrong;
      int  window_end;
      int  begin_delay;
      $display("restart: second sector pulse at cycle %0d", restart_at);
      run(0.94, 0.005, RESTART_PHASE, kp_shifts[1], ki_shifts[1], kp_pre_shifts[1],
          ki_pre_shifts[1], 1'b0, restart_at, acquired, rms,
          wrong, window_end, begin_delay);
      $display("restart: acquired at bit %0d, rms %0.4f bit, %0d wrong decisions", acquired, rms,
               wrong);
      check(rms < rms_limit, $sformatf("restart: steady-state rms %0.4f bit", rms));
    end

    // Run the collisions last, so that their draws leave the stimulus of the runs above alone
    collision_runs();
    follow_runs();
    rebase_run();
    drift_run();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sol_itr_tb failed");
    $finish;
  end

endmodule
