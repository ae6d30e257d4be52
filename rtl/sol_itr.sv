// Reader timing recovery

module sol_itr #(
    // The unit does not depend on the build, but takes CFG like every other unit
    // verilator lint_off UNUSEDPARAM
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type in_t = sol_pkg::sol_fe_out_t,
    parameter type set_t = sol_pkg::sol_itr_set_t,
    parameter type bits_t = sol_pkg::sol_bits_t,
    parameter type err_t = sol_pkg::sol_loop_err_t,
    parameter type corr_t = sol_pkg::sol_itr_corr_t,
    parameter int unsigned READER = 0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  in_t   in,
    input  set_t  set_bank[2],
    input  corr_t peer    [CFG.READERS],
    output corr_t corr,
    output bits_t out,
    output err_t  loop_err
);
  import sol_pkg::*;

  localparam int unsigned PH_W = 19;
  localparam int unsigned PH_FRAC = 16;
  localparam int unsigned PH_FOUR = 4 << PH_FRAC;
  localparam int unsigned KICK_W = 20;
  localparam int signed KICK_LIMIT = 1 << 15;
  localparam int signed DATA_KICK_LIMIT = 1 << 10;
  localparam int unsigned STEP_W = 18;
  localparam int unsigned F_W = 24;
  localparam int signed F_LIMIT = 1 << 20;
  localparam int unsigned F_DROP = 8;
  localparam int unsigned MU_W = 8;
  localparam int unsigned BASE_W = 2;
  localparam int unsigned IDX_W = 8;
  localparam int unsigned BIT_MAX = (1 << IDX_W) - 1;
  localparam int unsigned LOOKAHEAD = ITR_LOOKAHEAD;
  localparam int unsigned ESTIMATE_LATENCY = 12;
  localparam int unsigned AIDED_END = 128;
  localparam int unsigned SIDE_W = 3;
  localparam int unsigned DECISION_DELAY = 14;
  localparam int unsigned ZSUM_W = 2 * Y_W + 3;
  localparam int unsigned ZGAIN = 4;
  localparam int unsigned LATE_FREQ = 2;
  localparam int unsigned LATE_LOAD = 3;
  localparam int unsigned LATE_KICK = 4;
  localparam int unsigned LATE_JUMP = 5;

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [PH_W+1:0] ph_t;

  // Per-block side information through the interpolator
  typedef struct packed {
    logic [2:0]            count;
    logic [LANES-1:0]      erase;
    logic [LANES-1:0]      start;
    logic [LANES-1:0]      fall;
    logic                  bank;
    logic                  tracked;
    logic [LANES-1:0]      aided;
    logic [LANES-1:0][1:0] quarter;
  } side_t;

  // Preamble symbol at a quarter position
  function automatic logic preamble_bit(logic [1:0] position);
    return position < 2'd2;
  endfunction


  // Delay line
  // Stage k holds the block on in from k + 1 clocks ago. The look-ahead reads stages 0 to 2, and the
  // NCO reads stages LOOKAHEAD - 1 to LOOKAHEAD + 2, which hold the same blocks LOOKAHEAD clocks
  // later. Stage LOOKAHEAD - 2 is read for the rebase and its bank, and of the stages after it only
  // the markers of in_d and the last sample of in_q3 are read.
  // verilator lint_off UNUSEDSIGNAL
  in_t line[LOOKAHEAD+3];
  in_t in_d;
  in_t in_q2;
  in_t in_q3;
  // verilator lint_on UNUSEDSIGNAL
  in_t in_q;
  in_t rebased;

  // Give the block entering the last stage the baseline of the block on in
  // A flagged sample keeps its zero, which stands for a sample that is not there.
  always_comb begin
    rebased = line[LOOKAHEAD-2];
    for (int j = 0; j < LANES; j++) begin
      logic signed [REBASE_W:0] shifted;
      shifted = (REBASE_W + 1)'($signed(rebased.x[j])) - (REBASE_W + 1)'($signed(in.rebase));
      if (!rebased.erase[j]) begin
        if (shifted > (REBASE_W + 1)'(2 ** (FE_W - 1) - 1)) rebased.x[j] = FE_W'(2 ** (FE_W - 1) - 1);
        else if (shifted < -(REBASE_W + 1)'(2 ** (FE_W - 1))) rebased.x[j] = FE_W'(-(2 ** (FE_W - 1)));
        else rebased.x[j] = FE_W'(shifted);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '{default: '0};
    end else begin
      line[0] <= in;
      for (int k = 1; k < LOOKAHEAD + 3; k++) line[k] <= line[k-1];
      line[LOOKAHEAD-1] <= rebased;
    end
  end

  assign in_d  = line[LOOKAHEAD-1];
  assign in_q  = line[LOOKAHEAD];
  assign in_q2 = line[LOOKAHEAD+1];
  assign in_q3 = line[LOOKAHEAD+2];

  set_t set_in;
  logic acq_begin;
  assign set_in = set_bank[in_d.marker.bank];
  assign acq_begin = in_d.marker.start && set_in.acq_enable;

  // Select the bank of in_d a clock early, from the stage before it
  // A bank is written only at its sector pulse, many clocks before the pulse's block reaches the
  // delay line, so the copy equals the bank when in_d reads it. The register keeps the bank select
  // and the settings port out of the step multiples and the loop filter, and only those read it.
  // verilator lint_off UNUSEDSIGNAL
  set_t set_early;
  // verilator lint_on UNUSEDSIGNAL
  logic acq_begin_early;
  logic acq_begin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_early   <= '0;
      acq_begin_q <= 1'b0;
    end else begin
      set_early   <= set_bank[line[LOOKAHEAD-2].marker.bank];
      acq_begin_q <= acq_begin;
    end
  end

  // In the first clock after reset in_d holds no start, so the reset bank agrees here too
  assign acq_begin_early = in_d.marker.start && set_early.acq_enable;

  // Loop state
  logic signed [   F_W-1:0] freq;
  logic signed [KICK_W-1:0] kick;
  logic                     acquiring;
  logic                     acquiring_q;
  logic                     acquiring_done;
  logic        [       1:0] seed_turn;
  logic        [       1:0] jump_shift;
  logic        [       1:0] preamble_turn;
  logic                     aided_run;
  logic                     aid_enable;
  logic        [       2:0] late_step;
  logic                     jump_now;

  assign acquiring_done = acquiring_q && !acquiring;
  logic signed [F_W-1:0] freq_step;
  logic signed [F_W-1:0] freq_preset;
  logic                  skip_estimate;
  logic                  solve_valid;
  logic                  solve_take;
  logic                  first_only;
  logic                  begin_ahead;
  assign jump_now = acquiring_done || late_step == 3'(LATE_JUMP) && first_only;
  logic signed [F_W-1:0] freq_start;
  logic signed [F_W-1:0] last_freq;
  logic                  estimate;
  logic                  missed;
  logic [PH_W+1:0] step_mult[LANES+2];
  logic            step_loaded;

  // Step multiples for the next block
  // Block J takes the preset frequency in the clock in which the register loads it. In the first
  // clock after reset set_early holds zeros, so bank 0's step, which in_d then selects, is taken
  // from the port. Each multiple is summed from a multiple of the step and one of the frequency,
  // which wraps as the multiple of their sum does and leaves one carry chain.
  always_ff @(posedge clk) begin
    logic signed [PH_W+1:0] step_now;
    logic signed [PH_W+1:0] freq_now;
    step_now = (PH_W + 2)'({1'b0, step_loaded ? set_early.step : set_bank[0].step});
    freq_now = (PH_W + 2)'(freq_step >>> F_DROP);
    for (int i = 0; i < LANES + 2; i++) begin
      if (acq_begin_early) step_mult[i] <= (PH_W + 2)'(i) * step_now;
      else step_mult[i] <= (PH_W + 2)'(i) * step_now + (PH_W + 2)'(i) * freq_now;
    end
  end

  // Step multiples of the first block after reset
  // The multiples above have no reset and are unknown after a reset that spans no clock edge. Bank
  // 0's step stands in for them in the first clock, which the NCO skips, to keep the lane positions known.
  logic [PH_W+1:0] step_use    [LANES+2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_loaded <= 1'b0;
    else step_loaded <= 1'b1;
  end

  always_comb begin
    for (int i = 0; i < LANES + 2; i++) begin
      step_use[i] = step_loaded ? step_mult[i] : (PH_W + 2)'(i) * (PH_W + 2)'({1'b0, set_bank[0].step});
    end
  end

  // NCO
  logic [ PH_W-1:0] phase;
  logic [IDX_W-1:0] bit_count;
  logic             start_pending;
  logic             fall_pending;
  ph_t              lane_pos      [LANES];
  logic [      2:0] nco_count;
  logic             nco_slip;
  logic             nco_first;
  logic [IDX_W-1:0] nco_base_bit;
  logic [      1:0] nco_turn;
  logic             nco_aided;

  logic [ PH_W-1:0] phase_next;

  always_comb begin
    ph_t q;
    ph_t position[LANES+1];

    // Start an acquisition at phase 0, the same instant as the look-ahead's first bit
    // The block of in_q was in_d a clock ago, so the registered acq_begin is its start.
    nco_first = acq_begin_q;
    q = nco_first ? '0 : ph_t'({1'b0, phase}) + ph_t'(kick);

    // Clamp a negative phase while tracking, so that no bit is dropped. Only the acquisition
    // kick may move the first instant a whole bit, which the preamble offset accounts for.
    nco_slip = q < 0 && jump_now;
    if (q < 0 && !jump_now) q = '0;
    for (int j = 0; j <= LANES; j++) begin
      position[j] = q + ph_t'(step_use[q<0?j+1 : j]);
    end
    nco_count = '0;
    for (int i = 0; i < LANES; i++) begin
      lane_pos[i] = position[i];
      if (position[i] < ph_t'(PH_FOUR)) nco_count = 3'(i + 1);
    end
    // Park the phase when the step is below one sample, which is outside the legal range
    if (position[nco_count] < ph_t'(PH_FOUR)) phase_next = '0;
    else phase_next = PH_W'(position[nco_count] - ph_t'(PH_FOUR));

    // Skip the reset value of in_q, which is no block on in, so that block 0 starts at p = 0
    if (!step_loaded) begin
      nco_count  = '0;
      phase_next = '0;
    end

    nco_base_bit = nco_first ? '0 : bit_count;
    nco_turn = jump_now ? seed_turn + 2'(nco_slip) : preamble_turn;
    nco_aided = !acquiring && aid_enable && (jump_now || aided_run);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= '0;
      bit_count     <= IDX_W'(BIT_MAX);
      start_pending <= 1'b0;
      fall_pending  <= 1'b0;
      preamble_turn <= '0;
      aided_run     <= 1'b0;
    end else begin
      logic [IDX_W:0] bits_next;
      phase <= phase_next;
      bits_next = (IDX_W + 1)'(nco_base_bit) + (IDX_W + 1)'(nco_count);
      bit_count <= bits_next > (IDX_W + 1)'(BIT_MAX) ? IDX_W'(BIT_MAX) : IDX_W'(bits_next);
      start_pending <= nco_count == '0 && (start_pending || in_q.marker.start);
      fall_pending <= nco_count == '0 && (fall_pending || in_q.marker.fall);
      preamble_turn <= nco_turn;
      aided_run <= nco_aided;
    end
  end

  // Lane set-up for the interpolators
  side_t                         side1;
  logic  [LANES-1:0][BASE_W-1:0] base1;
  logic  [LANES-1:0][  MU_W-1:0] mu1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side1      <= '0;
      base1      <= '0;
      mu1        <= '0;
    end else begin
      side_t side;
      side = '0;
      side.count = nco_count;
      side.bank = in_q.marker.bank;
      side.tracked = !acquiring;
      for (int i = 0; i < LANES; i++) begin
        logic [IDX_W:0] index;
        index = (IDX_W + 1)'(nco_base_bit) + (IDX_W + 1)'(i);
        if (3'(i) < nco_count) begin
          base1[i] <= BASE_W'(lane_pos[i] >>> PH_FRAC);
          mu1[i]   <= MU_W'(lane_pos[i] >>> (PH_FRAC - MU_W));
          side.quarter[i] = index[1:0];
          side.aided[i] = nco_aided && index < (IDX_W + 1)'(AIDED_END);
        end else begin
          base1[i] <= '0;
          mu1[i]   <= '0;
        end
      end
      if (nco_count != '0) begin
        side.start[0] = start_pending || in_q.marker.start;
        side.fall[0]  = fall_pending || in_q.marker.fall;
      end
      side1 <= side;
    end
  end

  // Resampling
  side_t            side2;
  logic [LANES-1:0] lane_erase;
  y_t y5[LANES];

  sol_itr_resample #(
      .in_t  (in_t),
      .BASE_W(BASE_W),
      .MU_W  (MU_W)
  ) u_resample (
      .clk  (clk),
      .in_q (in_q),
      .in_q2(in_q2),
      .in_q3(in_q3),
      .count(side1.count),
      .base (base1),
      .mu   (mu1),
      .erase(lane_erase),
      .y    (y5)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side2 <= '0;
    end else begin
      side_t side;
      side = side1;
      side.erase = lane_erase;
      side2 <= side;
    end
  end

  side_t side3;
  side_t side4;
  side_t side5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side3 <= '0;
      side4 <= '0;
      side5 <= '0;
    end else begin
      side3 <= side2;
      side4 <= side3;
      side5 <= side4;
    end
  end

  // Tentative decisions
  // Each stage reads only its own fields of a bank
  // verilator lint_off UNUSEDSIGNAL
  set_t set5;
  // verilator lint_on UNUSEDSIGNAL
  assign set5 = set_bank[side5.bank];

  // Preamble symbols of the bits at the trellis
  // They use the newest offset, which block J's NCO clock sets five clocks before its bits arrive,
  // so the symbols of the bits just before block J already follow its offset.
  logic [LANES-1:0] known;

  always_comb begin
    for (int i = 0; i < LANES; i++) known[i] = preamble_bit(side5.quarter[i] + preamble_turn);
  end

  logic [            2:0]                  slice_count;
  logic [      LANES-1:0][    Y_W-1:0]     slice_y;
  logic [      LANES-1:0]                  slice_dec;
  logic [      LANES-1:0]                  slice_erase;
  logic [      LANES-1:0]                  slice_valid;
  logic [      LANES-1:0][  ERR_W-1:0]     slice_err;
  logic [      LANES-1:0][    Y_W-1:0]     slice_level;
  logic [      LANES-1:0][SIDE_W-1:0]      slice_side;
  logic [      LANES-1:0][    Y_W-1:0]     y_lanes;
  logic [      LANES-1:0][SIDE_W-1:0]      markers;

  // Carry the markers and the aided flag with their bits through the decision delay, so that a
  // fall marker keeps its distance to the last bits of a sector and the detector counts an
  // aided bit only once
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      y_lanes[i] = y5[i];
      markers[i] = {side5.aided[i], side5.fall[i], side5.start[i]};
    end
  end

  sol_itr_trellis #(
      .CFG   (CFG),
      .SIDE_W(SIDE_W),
      .DELAY (DECISION_DELAY)
  ) u_trellis (
      .clk          (clk),
      .rst_n        (rst_n),
      .count        (side5.count),
      .y            (y_lanes),
      .erase        (side5.erase),
      .aided        (side5.aided),
      .known        (known),
      .side         (markers),
      .tracked      (side5.tracked),
      .nominal      (set5.nominal),
      .out_count    (slice_count),
      .out_y        (slice_y),
      .out_dec      (slice_dec),
      .out_erase    (slice_erase),
      .out_side     (slice_side),
      .out_valid_err(slice_valid),
      .out_err      (slice_err),
      .out_level    (slice_level)
  );

  // Keep the bank with its clock
  logic [LANES-1:0] out_start;
  logic [LANES-1:0] out_fall;
  logic [LANES-1:0] out_aided;
  logic             out_bank;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      out_start[i] = slice_side[i][0];
      out_fall[i]  = slice_side[i][1];
      out_aided[i] = slice_side[i][2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_bank <= 1'b0;
    else out_bank <= side5.bank;
  end

  always_comb begin
    out = '0;
    out.no_estimate = missed;
    out.count = slice_count;
    out.y = slice_y;
    out.dec = slice_dec;
    out.erase = slice_erase;
    out.start = out_start;
    out.fall = out_fall;
    out.bank = out_bank;
    loop_err.valid = slice_valid;
    loop_err.err = slice_err;
    loop_err.level = slice_level;
  end

  // Look-ahead resampler on the undelayed blocks
  logic                             ahead_epoch;
  logic                             ahead_bits_epoch;
  logic                             ahead_bits_first;
  logic [LANES-1:0]                 ahead_win1;
  logic [LANES-1:0]                 ahead_win2;
  logic                             ahead_end1;
  logic                             ahead_end2;
  logic [LANES-1:0][         1:0]   ahead_quarter;
  logic [LANES-1:0]                 ahead_erase;
  logic [LANES-1:0][     Y_W-1:0]   ahead_y;
  logic [IDX_W-1:0]                 jump_bit;

  sol_itr_lookahead #(
      .in_t     (in_t),
      .set_t    (set_t),
      .PH_W     (PH_W),
      .IDX_W    (IDX_W),
      .JUMP_BACK(LOOKAHEAD - ESTIMATE_LATENCY)
  ) u_lookahead (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (in),
      .in_q       (line[0]),
      .in_q2      (line[1]),
      .in_q3      (line[2]),
      .set_bank   (set_bank),
      .begin_ahead(begin_ahead),
      .epoch      (ahead_epoch),
      .bits_epoch (ahead_bits_epoch),
      .bits_first (ahead_bits_first),
      .win1       (ahead_win1),
      .win2       (ahead_win2),
      .end1       (ahead_end1),
      .end2       (ahead_end2),
      .quarter    (ahead_quarter),
      .erase      (ahead_erase),
      .y          (ahead_y),
      .jump_bit   (jump_bit)
  );

  // Acquisition
  // A start marker on in in the clock of the estimate drops it, as the look-ahead restarts.
  // verilator lint_off UNUSEDSIGNAL
  set_t set_ahead;
  // verilator lint_on UNUSEDSIGNAL
  assign set_ahead = set_bank[in.marker.bank];
  assign solve_take = solve_valid && !begin_ahead;

  logic signed [KICK_W-1:0] jump_kick;
  logic        [       1:0] data_turn;
  logic signed [KICK_W-1:0] late_kick;
  logic        [       1:0] late_shift;
  logic        [       1:0] first_turn;

  sol_itr_acq #(
      .IDX_W (IDX_W),
      .STEP_W(STEP_W),
      .KICK_W(KICK_W),
      .F_W   (F_W)
  ) u_acq (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_begin    (begin_ahead),
      .step         (set_ahead.step),
      .nominal      (set_ahead.nominal),
      .epoch        (ahead_epoch),
      .jump_bit     (jump_bit),
      .bits_epoch   (ahead_bits_epoch),
      .bits_first   (ahead_bits_first),
      .win1         (ahead_win1),
      .win2         (ahead_win2),
      .end1         (ahead_end1),
      .end2         (ahead_end2),
      .quarter      (ahead_quarter),
      .erase        (ahead_erase),
      .y            (ahead_y),
      .late_load    (late_step == 3'(LATE_LOAD)),
      .late_bit     (bit_count),
      .late_freq    (freq),
      .solve_valid  (solve_valid),
      .freq_preset  (freq_preset),
      .jump_kick    (jump_kick),
      .jump_shift   (jump_shift),
      .data_turn    (data_turn),
      .skip_estimate(skip_estimate),
      .first_only   (first_only),
      .late_kick    (late_kick),
      .late_shift   (late_shift),
      .first_turn   (first_turn)
  );

  // Loop filter and acquisition control
  logic signed [ZSUM_W-1:0] z_sum;
  logic                     z_preamble;
  // verilator lint_off UNUSEDSIGNAL
  set_t                     set_loop;
  // verilator lint_on UNUSEDSIGNAL
  assign set_loop = set_in;

  // Timing source
  logic [1:0] source;
  logic       follow;
  logic       leader_ok;
  corr_t      leader;

  always_comb begin
    source = set_loop.source[READER];
    follow = source != 2'(READER) && 32'(source) < CFG.READERS;
    leader = '0;
    for (int r = 0; r < CFG.READERS; r++) if (2'(r) == source) leader = peer[r];
    leader_ok = follow && leader.tracking && leader.estimate;
  end

  // Frequency of block J, and of block J + 2 without an estimate of its own
  // The source's estimate wins, then the lowest-numbered reader's, then the last sector's. It is
  // taken in block J + 2, when readers that acquired in the same clock offer theirs, and kept.
  always_comb begin
    freq_start = last_freq;
    for (int r = CFG.READERS - 1; r >= 0; r--) begin
      if (r != int'(READER) && peer[r].estimate) freq_start = peer[r].freq;
    end
    if (follow && leader.estimate) freq_start = leader.freq;
    if (acquiring) freq_start = skip_estimate ? '0 : freq_preset;
  end

  // Frequency of the step multiples, chosen as above with the early bank's source
  // The source counts only in block J + 2, after a start marker has passed, when both banks agree.
  always_comb begin
    logic [1:0] early_source;
    logic signed [F_W-1:0] step_start;
    early_source = set_early.source[READER];
    step_start = last_freq;
    for (int r = CFG.READERS - 1; r >= 0; r--) begin
      if (r != int'(READER) && peer[r].estimate) step_start = peer[r].freq;
    end
    for (int r = 0; r < CFG.READERS; r++) begin
      if (r != int'(READER) && 2'(r) == early_source && peer[r].estimate) step_start = peer[r].freq;
    end
    if (acquiring) step_start = skip_estimate ? '0 : freq_preset;
    freq_step = acquiring && solve_take || late_step == 3'(LATE_FREQ) ? step_start : freq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq        <= '0;
      kick        <= '0;
      acquiring   <= 1'b0;
      acquiring_q <= 1'b0;
      seed_turn   <= '0;
      aid_enable  <= 1'b0;
      estimate    <= 1'b0;
      last_freq   <= '0;
      missed      <= 1'b0;
      late_step   <= '0;
    end else begin
      logic signed [ZSUM_W+ZGAIN:0] scaled;
      logic signed [ZSUM_W+ZGAIN:0] kick_next;
      logic signed [         F_W:0] freq_next;
      logic signed [ZSUM_W+ZGAIN:0] kick_limit;
      acquiring_q <= acquiring;
      scaled = (ZSUM_W + ZGAIN + 1)'(z_sum) <<< ZGAIN;

      // Shift by the early bank's gains, whose zeros after reset meet only the reset sum of zero
      kick_next = -(scaled >>> (z_preamble ? set_early.kp_pre_shift : set_early.kp_shift));
      freq_next = (F_W + 1)'(freq)
          - (F_W + 1)'(scaled >>> (z_preamble ? set_early.ki_pre_shift : set_early.ki_shift));

      // Hold a data kick to 1/64 sample, so that a burst of wrong tentative decisions cannot
      // throw the phase. The aided preamble keeps half a sample for the pull-in after block J.
      kick_limit = (ZSUM_W + ZGAIN + 1)'(z_preamble ? KICK_LIMIT : DATA_KICK_LIMIT);
      missed <= 1'b0;
      late_step <= late_step == '0 || late_step == 3'(LATE_JUMP) ? '0 : late_step + 1'b1;
      if (acq_begin) begin
        freq      <= '0;
        kick      <= '0;
        acquiring <= 1'b1;
        estimate  <= 1'b0;
        last_freq <= freq;
        late_step <= '0;
      end else if (acquiring) begin
        kick <= '0;
        if (solve_take) begin
          freq       <= freq_start;
          kick       <= skip_estimate ? '0 : jump_kick;
          seed_turn  <= data_turn + jump_shift;
          aid_enable <= !skip_estimate;
          acquiring  <= 1'b0;
          estimate   <= !skip_estimate;
          missed     <= skip_estimate;
          late_step  <= 3'(skip_estimate);
        end
      end else if (late_step != '0 && late_step < 3'(LATE_JUMP)) begin
        // Hold the loop until block J + 4, taking the frequency of block J + 2 and the kick of
        // window 1 if it was kept
        kick <= '0;
        if (late_step == 3'(LATE_FREQ)) freq <= freq_start;
        if (late_step == 3'(LATE_KICK) && first_only) begin
          kick       <= late_kick;
          seed_turn  <= first_turn + late_shift;
          aid_enable <= 1'b1;
        end
      end else if (leader_ok) begin
        // Apply the leader's corrections in place of this reader's own
        kick <= set_loop.loop_freeze ? '0 : KICK_W'(leader.kick);
        if (!set_loop.loop_freeze) freq <= leader.freq;
      end else if (!set_loop.loop_freeze) begin
        if (kick_next > kick_limit) kick <= KICK_W'(kick_limit);
        else if (kick_next < -kick_limit) kick <= KICK_W'(-kick_limit);
        else kick <= KICK_W'(kick_next);
        if (freq_next > (F_W + 1)'(F_LIMIT)) freq <= F_W'(F_LIMIT);
        else if (freq_next < -(F_W + 1)'(F_LIMIT)) freq <= F_W'(-F_LIMIT);
        else freq <= F_W'(freq_next);
      end else begin
        kick <= '0;
      end
    end
  end

  // Timing error detectors
  logic [NOM_TAPS-1:0][GPR_COEF_W-1:0] nominal_next;
  assign nominal_next = set_bank[side4.bank].nominal;

  sol_itr_detector #(
      .ZSUM_W(ZSUM_W)
  ) u_detector (
      .clk         (clk),
      .rst_n       (rst_n),
      .count       (side5.count),
      .y           (y_lanes),
      .erase       (side5.erase),
      .aided       (side5.aided),
      .known       (known),
      .nominal_next(nominal_next),
      .out_count   (out.count),
      .out_y       (out.y),
      .out_level   (loop_err.level),
      .out_valid   (loop_err.valid),
      .out_aided   (out_aided),
      .z_sum       (z_sum),
      .z_preamble  (z_preamble)
  );

  // Offer the loop corrections to the other readers
  always_comb begin
    corr = '0;
    corr.estimate = estimate;
    corr.tracking = !acquiring;
    corr.kick = jump_now ? '0 : 17'(kick);
    corr.freq = freq;
  end

`ifndef SYNTHESIS
  // Output invariants
  assert property (@(posedge clk) disable iff (!rst_n) out.count <= 3'(LANES))
  else $error("sol_itr: more than four bits in a clock");

  assert property (@(posedge clk) disable iff (!rst_n) (out.start | out.fall) == '0 || out.count
      != '0)
  else $error("sol_itr: marker on a clock without bits");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(out.start))
  else $error("sol_itr: two start markers in a clock");

  assert property (@(posedge clk) disable iff (!rst_n) phase < PH_W'(PH_FOUR))
  else $error("sol_itr: NCO phase out of range");

  // The look-ahead runs at the same instants as the NCO until block J
  assert property (@(posedge clk) disable iff (!rst_n) acquiring_done && aid_enable |-> nco_base_bit
      == jump_bit)
  else $error("sol_itr: block J starts at another bit than the look-ahead found");
`endif

endmodule
