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
  localparam int unsigned WIN1_LEN = 28;
  localparam int unsigned WIN2_LEN = 16;
  localparam int unsigned SPACING_LOG2 = 5;
  localparam int unsigned SPACING = 1 << SPACING_LOG2;
  localparam int unsigned WIN2_START = (WIN1_LEN - WIN2_LEN) / 2 + SPACING;
  localparam int unsigned WIN2_END = WIN2_START + WIN2_LEN - 1;
  localparam int unsigned MARK_BIT = WIN2_START + WIN2_LEN / 2;
  localparam int unsigned AIDED_END = 128;
  localparam int unsigned WINDOW = LANES + 3;
  localparam int unsigned SIDE_W = 3;
  localparam int unsigned DECISION_DELAY = 14;
  localparam int unsigned Z_W = 2 * Y_W + 1;
  localparam int unsigned ZSUM_W = Z_W + 2;
  localparam int unsigned ZGAIN = 4;
  localparam int unsigned LATE_FREQ = 2;
  localparam int unsigned LATE_LOAD = 3;
  localparam int unsigned LATE_KICK = 4;
  localparam int unsigned LATE_JUMP = 5;

  typedef logic signed [FE_W-1:0] x_t;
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
    logic                  epoch;
    logic                  first;
    logic [LANES-1:0]      aided;
    logic [LANES-1:0][1:0] quarter;
    logic [LANES-1:0]      win1;
    logic [LANES-1:0]      win2;
    logic                  end1;
    logic                  end2;
  } side_t;

  set_t set_in;
  assign set_in = set_bank[in.marker.bank];

  // Preamble symbol at a quarter position
  function automatic logic preamble_bit(logic [1:0] position);
    return position < 2'd2;
  endfunction


  logic acq_begin;
  assign acq_begin = in.marker.start && set_in.acq_enable;

  // Sample history
  in_t in_q;
  in_t in_q2;
  // Only the last sample of the oldest block enters the window
  // verilator lint_off UNUSEDSIGNAL
  in_t in_q3;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q  <= '0;
      in_q2 <= '0;
      in_q3 <= '0;
    end else begin
      in_q  <= in;
      in_q2 <= in_q;
      in_q3 <= in_q2;
    end
  end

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
  assign jump_now = acquiring_done || late_step == 3'(LATE_JUMP);
  logic signed [F_W-1:0] freq_step;
  logic signed [F_W-1:0] freq_preset;
  logic                  solve_valid;
  logic signed [F_W-1:0] freq_start;
  logic signed [F_W-1:0] last_freq;
  logic                  estimate;
  logic                  missed;
  assign freq_step = acquiring && solve_valid || late_step == 3'(LATE_FREQ) ? freq_start : freq;
  logic [PH_W+1:0] step_mult[LANES+2];
  logic            epoch;

  // Step multiples for the next block
  // Block J takes the preset frequency in the clock in which the register loads it.
  always_ff @(posedge clk) begin
    logic signed [PH_W+1:0] step_now;
    step_now = (PH_W + 2)'({1'b0, set_in.step});
    if (!acq_begin) step_now = step_now + (PH_W + 2)'(freq_step >>> F_DROP);
    for (int i = 0; i < LANES + 2; i++) step_mult[i] <= (PH_W + 2)'(i) * step_now;
  end

  // Step multiples of the first block after reset
  // The multiples above have no reset and are unknown after a reset that spans no clock edge. Bank
  // 0's step stands in for them in the first clock, which the NCO skips, to keep the lane positions known.
  logic            step_loaded;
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
  logic [IDX_W-1:0] block_count;
  logic             start_pending;
  logic             fall_pending;
  ph_t              lane_pos      [LANES];
  logic [      2:0] nco_count;
  logic             nco_slip;
  logic             nco_first;
  logic [IDX_W-1:0] nco_base_bit;
  logic [IDX_W-1:0] nco_block;
  logic [      1:0] nco_turn;
  logic             nco_aided;

  logic [ PH_W-1:0] phase_next;

  always_comb begin
    ph_t q;
    ph_t position[LANES+1];
    q = ph_t'({1'b0, phase}) + ph_t'(kick);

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

    nco_first = in_q.marker.start && set_bank[in_q.marker.bank].acq_enable;
    nco_base_bit = nco_first ? '0 : bit_count;
    nco_block = nco_first ? '0 : block_count;
    nco_turn = jump_now ? seed_turn + 2'(nco_slip) : preamble_turn;
    nco_aided = !acquiring && aid_enable && (jump_now || aided_run);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase         <= '0;
      bit_count     <= IDX_W'(BIT_MAX);
      block_count   <= IDX_W'(BIT_MAX);
      start_pending <= 1'b0;
      fall_pending  <= 1'b0;
      epoch         <= 1'b0;
      preamble_turn <= '0;
      aided_run     <= 1'b0;
    end else begin
      logic [IDX_W:0] bits_next;
      phase <= phase_next;
      bits_next = (IDX_W + 1)'(nco_base_bit) + (IDX_W + 1)'(nco_count);
      bit_count <= bits_next > (IDX_W + 1)'(BIT_MAX) ? IDX_W'(BIT_MAX) : IDX_W'(bits_next);
      block_count <= nco_block == IDX_W'(BIT_MAX) ? nco_block : nco_block + 1'b1;
      start_pending <= nco_count == '0 && (start_pending || in_q.marker.start);
      fall_pending <= nco_count == '0 && (fall_pending || in_q.marker.fall);
      if (acq_begin) epoch <= !epoch;
      preamble_turn <= nco_turn;
      aided_run <= nco_aided;
    end
  end

  // Lane set-up for the interpolators
  side_t                         side1;
  logic  [LANES-1:0][BASE_W-1:0] base1;
  logic  [LANES-1:0][  MU_W-1:0] mu1;
  logic  [IDX_W-1:0]             mark_block;
  logic  [ PH_W-1:0]             mark_pos;
  logic  [IDX_W-1:0]             last_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side1      <= '0;
      base1      <= '0;
      mu1        <= '0;
      mark_block <= '0;
      mark_pos   <= '0;
      last_block <= '0;
    end else begin
      side_t side;
      side = '0;
      side.count = nco_count;
      side.bank = in_q.marker.bank;
      side.tracked = !acquiring;
      side.epoch = epoch;
      side.first = nco_first;
      for (int i = 0; i < LANES; i++) begin
        logic [IDX_W:0] index;
        index = (IDX_W + 1)'(nco_base_bit) + (IDX_W + 1)'(i);
        if (3'(i) < nco_count) begin
          base1[i] <= BASE_W'(lane_pos[i] >>> PH_FRAC);
          mu1[i]   <= MU_W'(lane_pos[i] >>> (PH_FRAC - MU_W));
          side.quarter[i] = index[1:0];
          side.aided[i] = nco_aided && index < (IDX_W + 1)'(AIDED_END);
          side.win1[i] = index < (IDX_W + 1)'(WIN1_LEN);
          side.win2[i] = index >= (IDX_W + 1)'(WIN2_START) && index <= (IDX_W + 1)'(WIN2_END);
          if (index == (IDX_W + 1)'(WIN1_LEN - 1)) side.end1 = 1'b1;
          if (index == (IDX_W + 1)'(WIN2_END)) begin
            side.end2 = 1'b1;
            last_block <= nco_block;
          end
          if (index == (IDX_W + 1)'(MARK_BIT)) begin
            mark_block <= nco_block;
            mark_pos   <= PH_W'(lane_pos[i]);
          end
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

  // Sample selection
  x_t                 window       [WINDOW];
  logic  [WINDOW-1:0] window_erase;
  x_t                 taps         [ LANES] [4];
  side_t              side2;

  always_comb begin
    window[0] = $signed(in_q3.x[LANES-1]);
    window_erase[0] = in_q3.erase[LANES-1];
    for (int j = 0; j < LANES; j++) begin
      window[j+1] = $signed(in_q2.x[j]);
      window_erase[j+1] = in_q2.erase[j];
    end
    window[LANES+1] = $signed(in_q.x[0]);
    window[LANES+2] = $signed(in_q.x[1]);
    window_erase[LANES+1] = in_q.erase[0];
    window_erase[LANES+2] = in_q.erase[1];
    for (int i = 0; i < LANES; i++) begin
      for (int k = 0; k < 4; k++) taps[i][k] = window[int'(base1[i])+k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side2 <= '0;
    end else begin
      side_t side;
      side = side1;
      for (int i = 0; i < LANES; i++) begin
        side.erase[i] = 3'(i) < side1.count && window_erase[int'(base1[i])+:4] != '0;
      end
      side2 <= side;
    end
  end

  // Interpolators
  y_t y5[LANES];

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    sol_itr_farrow #(
        .X_W (FE_W),
        .MU_W(MU_W),
        .Y_W (Y_W)
    ) u_farrow (
        .clk(clk),
        .x  (taps[i]),
        .mu (mu1[i]),
        .y  (y5[i])
    );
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

  // Acquisition
  logic signed [KICK_W-1:0] jump_kick;
  logic        [       1:0] data_turn;
  logic                     skip_estimate;
  logic                     first_only;
  logic signed [KICK_W-1:0] late_kick;
  logic        [       1:0] late_shift;
  logic        [       1:0] first_turn;

  sol_itr_acq #(
      .IDX_W (IDX_W),
      .PH_W  (PH_W),
      .STEP_W(STEP_W),
      .KICK_W(KICK_W),
      .F_W   (F_W)
  ) u_acq (
      .clk          (clk),
      .rst_n        (rst_n),
      .acq_begin    (acq_begin),
      .step         (set_in.step),
      .nominal      (set_in.nominal),
      .epoch        (epoch),
      .mark_block   (mark_block),
      .mark_pos     (mark_pos),
      .last_block   (last_block),
      .bits_epoch   (side5.epoch),
      .bits_first   (side5.first),
      .win1         (side5.win1),
      .win2         (side5.win2),
      .end1         (side5.end1),
      .end2         (side5.end2),
      .quarter      (side5.quarter),
      .erase        (side5.erase),
      .y            (y_lanes),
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

  // Frequency of block J without an estimate of its own
  // The source's estimate wins, then the lowest-numbered reader's, then the last sector's. A reader
  // that keeps window 1 takes it in block J + 2 instead, when readers that acquired with it offer
  // theirs.
  always_comb begin
    freq_start = last_freq;
    for (int r = CFG.READERS - 1; r >= 0; r--) begin
      if (r != int'(READER) && peer[r].estimate) freq_start = peer[r].freq;
    end
    if (follow && leader.estimate) freq_start = leader.freq;
    if (acquiring && first_only) freq_start = '0;
    if (!skip_estimate) freq_start = freq_preset;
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
      kick_next = -(scaled >>> (z_preamble ? set_loop.kp_pre_shift : set_loop.kp_shift));
      freq_next = (F_W + 1)'(freq)
          - (F_W + 1)'(scaled >>> (z_preamble ? set_loop.ki_pre_shift : set_loop.ki_shift));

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
        if (solve_valid) begin
          freq       <= freq_start;
          kick       <= skip_estimate ? '0 : jump_kick;
          seed_turn  <= data_turn + jump_shift;
          aid_enable <= !skip_estimate;
          acquiring  <= 1'b0;
          estimate   <= !skip_estimate;
          missed     <= skip_estimate;
          late_step  <= 3'(skip_estimate && first_only);
        end
      end else if (late_step != '0 && late_step < 3'(LATE_JUMP)) begin
        // Hold the loop until the kick from window 1, taking the frequency of block J + 2
        kick <= '0;
        if (late_step == 3'(LATE_FREQ)) freq <= freq_start;
        if (late_step == 3'(LATE_KICK)) begin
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

  // Preamble levels of the next block's bank
  // The table is formed a clock ahead, so that the aided detector only selects a level before its
  // products.
  logic signed [Y_W-1:0] preamble_level[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preamble_level <= '{default: '0};
    end else begin
      logic signed [Y_W+2:0] h0;
      logic signed [Y_W+2:0] h1;
      logic signed [Y_W+2:0] h2;
      logic signed [Y_W+2:0] level;
      h0 = (Y_W + 3)'($signed(set_bank[side4.bank].nominal[0]));
      h1 = (Y_W + 3)'($signed(set_bank[side4.bank].nominal[1]));
      h2 = (Y_W + 3)'($signed(set_bank[side4.bank].nominal[2]));
      for (int pattern = 0; pattern < 8; pattern++) begin
        level = (pattern[0] ? h0 : -h0) + (pattern[1] ? h1 : -h1) + (pattern[2] ? h2 : -h2);
        if (level > 2 ** (Y_W - 1) - 1) level = (Y_W + 3)'(2 ** (Y_W - 1) - 1);
        else if (level < -(2 ** (Y_W - 1))) level = (Y_W + 3)'(-(2 ** (Y_W - 1)));
        preamble_level[pattern] <= Y_W'(level);
      end
    end
  end

  // Aided Mueller-Muller detector on the preamble symbols
  logic                  aided_clock;
  logic                  aided_any;
  logic [1:0]            aided_known;
  y_t                    aided_y;
  y_t                    aided_level;
  logic                  aided_ok;
  logic signed [Z_W-1:0] aided_term [LANES];

  assign aided_any = side5.aided != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aided_clock <= 1'b0;
      aided_known <= '0;
      aided_y     <= '0;
      aided_level <= '0;
      aided_ok    <= 1'b0;
      aided_term  <= '{default: '0};
    end else begin
      logic [1:0] past;
      y_t         prev_y;
      y_t         prev_level;
      logic       prev_ok;
      y_t         level;
      logic       ok;
      past = aided_known;
      prev_y = aided_y;
      prev_level = aided_level;
      prev_ok = aided_ok;
      for (int i = 0; i < LANES; i++) begin
        level = preamble_level[{past, known[i]}];
        ok = side5.aided[i] && !side5.erase[i];
        aided_term[i] <= (3'(i) < side5.count && ok && prev_ok) ?
            Z_W'(prev_y) * Z_W'(level) - Z_W'(y5[i]) * Z_W'(prev_level) : '0;
        if (3'(i) < side5.count) begin
          past = {past[0], known[i]};
          prev_y = y5[i];
          prev_level = level;
          prev_ok = ok;
        end
      end
      aided_known <= past;
      aided_y <= prev_y;
      aided_level <= prev_level;
      aided_ok <= prev_ok;
      aided_clock <= aided_any;
    end
  end

  // Mueller-Muller detector
  y_t                    last_y;
  y_t                    last_level;
  logic                  last_ok;
  logic signed [Z_W-1:0] z_term     [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_y     <= '0;
      last_level <= '0;
      last_ok    <= 1'b0;
      z_term     <= '{default: '0};
      z_sum      <= '0;
      z_preamble <= 1'b0;
    end else begin
      y_t                       prev_y;
      y_t                       prev_level;
      logic                     prev_ok;
      logic                     ok;
      y_t                       this_y;
      y_t                       this_level;
      logic signed [   Z_W-1:0] early;
      logic signed [   Z_W-1:0] late;
      logic signed [ZSUM_W-1:0] total;
      prev_y = last_y;
      prev_level = last_level;
      prev_ok = last_ok;
      for (int i = 0; i < LANES; i++) begin
        this_y = out.y[i];
        this_level = loop_err.level[i];
        ok = loop_err.valid[i];
        early = Z_W'(prev_y) * Z_W'(this_level);
        late = Z_W'(this_y) * Z_W'(prev_level);
        z_term[i] <= (3'(i) < out.count && ok && prev_ok && !aided_clock && !out_aided[i]) ?
            early - late : '0;
        if (3'(i) < out.count) begin
          prev_y = this_y;
          prev_level = this_level;
          prev_ok = ok;
        end
      end
      last_y <= prev_y;
      last_level <= prev_level;
      last_ok <= prev_ok;
      // Take the aided sum of a preamble block and the slicer's sum otherwise
      total = '0;
      for (int i = 0; i < LANES; i++) begin
        total = total + ZSUM_W'(aided_clock ? aided_term[i] : z_term[i]);
      end
      z_sum <= total;
      z_preamble <= aided_clock;
    end
  end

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
`endif

endmodule
