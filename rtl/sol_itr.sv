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
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned READER = 0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic  clk,
    input  logic  rst_n,
    input  in_t   in,
    input  set_t  set_bank[2],
    // verilator lint_off UNUSEDSIGNAL
    input  corr_t peer    [CFG.READERS],
    // verilator lint_on UNUSEDSIGNAL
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
  localparam int unsigned FREQ_SHIFT = SPACING_LOG2 + 2;
  localparam int unsigned EXTRA_SHIFT = SPACING_LOG2 + 10;
  localparam int unsigned JUMP_DELAY = 12;
  localparam int unsigned AIDED_END = 128;
  localparam int unsigned WINDOW = LANES + 3;
  localparam int unsigned LEVEL_W = Y_W + 3;
  localparam int unsigned Z_W = 2 * Y_W + 1;
  localparam int unsigned ZSUM_W = Z_W + 2;
  localparam int unsigned ZGAIN = 4;
  localparam int unsigned ACC_W = 13;
  localparam int unsigned TH_W = 11;
  localparam int unsigned PHASE_W = 10;
  localparam int unsigned HALF_BIT = 1 << (PHASE_W - 1);
  localparam int unsigned DIST_W = 26;
  localparam int unsigned TAG_R = 0;
  localparam int unsigned TAG_W1 = 1;
  localparam int unsigned TAG_W2 = 2;

  typedef logic signed [FE_W-1:0] x_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [PH_W+1:0] ph_t;
  typedef logic signed [PHASE_W-1:0] phase_t;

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
    logic [1:0]            offset;
    logic [LANES-1:0]      aided;
    logic [LANES-1:0][1:0] quarter;
    logic [LANES-1:0]      win1;
    logic [LANES-1:0]      win2;
    logic                  end1;
    logic                  end2;
  } side_t;

  set_t set_in;
  assign set_in = set_bank[in.marker.bank];

  // One when the phase error of window 2 wrapped into the next bit
  function automatic logic phase_wrapped(logic signed [TH_W-1:0] window_theta,
                                         logic signed [PHASE_W-1:0] target_theta);
    logic signed [PHASE_W+2:0] unwrapped;
    logic signed [PHASE_W+2:0] half;
    // Keep the half bit signed, because an unsigned operand turns the compare unsigned and a
    // window angle just below the target's, less half a bit, would then count as wrapped.
    half = (PHASE_W + 3)'(signed'(HALF_BIT));
    unwrapped = (PHASE_W + 3)'(window_theta) - (PHASE_W + 3)'(target_theta) + half;
    return unwrapped >= half;
  endfunction

  // Preamble symbol at a quarter position
  function automatic logic preamble_bit(logic [1:0] position);
    return position < 2'd2;
  endfunction

  // Signed tap for a symbol
  function automatic logic signed [LEVEL_W-1:0] tap_term(logic signed [LEVEL_W-1:0] tap,
                                                         logic symbol);
    return symbol ? tap : -tap;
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

  assign acquiring_done = acquiring_q && !acquiring;
  logic signed [F_W-1:0] freq_step;
  logic signed [F_W-1:0] freq_preset;
  logic                  solve_valid;
  assign freq_step = acquiring && solve_valid ? freq_preset : freq;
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
    nco_slip = q < 0 && acquiring_done;
    if (q < 0 && !acquiring_done) q = '0;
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
    nco_turn = acquiring_done ? seed_turn + 2'(nco_slip) : preamble_turn;
    nco_aided = !acquiring && aid_enable && (acquiring_done || aided_run);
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
      side.offset = nco_turn;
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
        side.erase[i] = 3'(i) < side1.count
            && (window_erase[int'(base1[i])+1] || window_erase[int'(base1[i])+2]);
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

  // Slicer
  // history[0] is the symbol before the pending bit and history[1] the one before that
  logic [1:0] history;
  y_t         pending_y;
  logic       pending_erase;
  // Each stage reads only its own fields of a bank
  // verilator lint_off UNUSEDSIGNAL
  set_t       set5;
  // verilator lint_on UNUSEDSIGNAL
  assign set5 = set_bank[side5.bank];

  // The detector needs only the tracked flag of the side information
  // verilator lint_off UNUSEDSIGNAL
  side_t side6;
  // verilator lint_on UNUSEDSIGNAL

  // Slice every lane for all four histories ahead of the decision chain
  logic [LANES-1:0][3:0] candidate;

  always_comb begin
    y_t                        previous_y;
    logic signed [LEVEL_W-1:0] h1;
    logic signed [LEVEL_W-1:0] h2;
    logic signed [LEVEL_W-1:0] slice;
    h1 = LEVEL_W'($signed(set5.nominal[1]));
    h2 = LEVEL_W'($signed(set5.nominal[2]));
    previous_y = pending_y;
    for (int i = 0; i < LANES; i++) begin
      for (int guess = 0; guess < 4; guess++) begin
        slice = LEVEL_W'(y5[i]) + LEVEL_W'(previous_y) - tap_term(h1 + h2, guess[0]) -
            tap_term(h2, guess[1]);
        candidate[i][guess] = slice >= 0;
      end
      previous_y = y5[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history       <= '0;
      pending_y     <= '0;
      pending_erase <= 1'b0;
      out           <= '0;
      loop_err      <= '0;
      side6         <= '0;
    end else begin
      logic        [        1:0] past;
      y_t                        held_y;
      logic                      held_erase;
      logic        [        1:0] position;
      logic signed [LEVEL_W-1:0] level;
      logic signed [LEVEL_W-1:0] error;
      logic                      decision;
      logic signed [LEVEL_W-1:0] h0;
      logic signed [LEVEL_W-1:0] h1;
      logic signed [LEVEL_W-1:0] h2;
      h0 = LEVEL_W'($signed(set5.nominal[0]));
      h1 = LEVEL_W'($signed(set5.nominal[1]));
      h2 = LEVEL_W'($signed(set5.nominal[2]));
      past = history;
      held_y = pending_y;
      held_erase = pending_erase;
      out <= '0;
      loop_err <= '0;
      out.count <= side5.count;
      out.bank <= side5.bank;
      for (int i = 0; i < LANES; i++) begin
        if (3'(i) < side5.count) begin
          // Decide the pending bit from its sample and this one, or from the preamble while aided
          position = side5.quarter[i] + side5.offset;
          if (side5.aided[i]) begin
            past[0]  = preamble_bit(position - 2'd2);
            past[1]  = preamble_bit(position - 2'd3);
            decision = preamble_bit(position - 2'd1);
          end else begin
            decision = candidate[i][past];
          end

          // Level and error of the pending bit
          level = tap_term(h0, decision) + tap_term(h1, past[0]) + tap_term(h2, past[1]);
          if (level > 2 ** (Y_W - 1) - 1) level = LEVEL_W'(2 ** (Y_W - 1) - 1);
          else if (level < -(2 ** (Y_W - 1))) level = LEVEL_W'(-(2 ** (Y_W - 1)));
          error = LEVEL_W'(held_y) - level;
          if (error > 2 ** (ERR_W - 1) - 1) error = LEVEL_W'(2 ** (ERR_W - 1) - 1);
          else if (error < -(2 ** (ERR_W - 1))) error = LEVEL_W'(-(2 ** (ERR_W - 1)));

          // Send the pending bit in this lane
          out.y[i] <= held_y;
          out.dec[i] <= decision;
          out.erase[i] <= held_erase;
          out.start[i] <= side5.start[i];
          out.fall[i] <= side5.fall[i];
          loop_err.valid[i] <= side5.tracked && !held_erase;
          loop_err.err[i] <= ERR_W'(error);
          loop_err.level[i] <= Y_W'(level);

          // Shift the history and hold this bit
          past = {past[0], decision};
          held_y = y5[i];
          held_erase = side5.erase[i];
        end
      end
      history       <= past;
      pending_y     <= held_y;
      pending_erase <= held_erase;
      side6         <= side5;
    end
  end

  // Preamble DFT windows
  logic signed [ACC_W-1:0] acc_i      [2];
  logic signed [ACC_W-1:0] acc_q      [2];
  logic                    done1;
  logic                    done2;
  logic                    done_epoch;
  logic                    window_erased;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i         <= '{default: '0};
      acc_q         <= '{default: '0};
      done1         <= 1'b0;
      done2         <= 1'b0;
      done_epoch    <= 1'b0;
      window_erased <= 1'b0;
    end else begin
      logic signed [ACC_W-1:0] sum_i  [2];
      logic signed [ACC_W-1:0] sum_q  [2];
      logic                    live;
      logic                    second;
      logic                    erased;
      live = side5.epoch == epoch;
      for (int w = 0; w < 2; w++) begin
        sum_i[w] = side5.first ? '0 : acc_i[w];
        sum_q[w] = side5.first ? '0 : acc_q[w];
      end
      erased = side5.first ? 1'b0 : window_erased;
      for (int i = 0; i < LANES; i++) begin
        second = side5.win2[i];
        if (live && (side5.win1[i] || side5.win2[i])) begin
          if (side5.erase[i]) erased = 1'b1;
          case (side5.quarter[i])
            2'd0: sum_i[second] = sum_i[second] + ACC_W'(y5[i]);
            2'd1: sum_q[second] = sum_q[second] - ACC_W'(y5[i]);
            2'd2: sum_i[second] = sum_i[second] - ACC_W'(y5[i]);
            default: sum_q[second] = sum_q[second] + ACC_W'(y5[i]);
          endcase
        end
      end
      acc_i <= sum_i;
      acc_q <= sum_q;
      window_erased <= erased;
      done1 <= live && side5.end1;
      done2 <= live && side5.end2;
      done_epoch <= side5.epoch;
    end
  end

  // Target tone captured at the start marker
  logic signed [ACC_W-1:0] target_re;
  logic signed [ACC_W-1:0] target_im;
  logic                    target_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_re   <= '0;
      target_im   <= '0;
      target_load <= 1'b0;
    end else begin
      target_load <= acq_begin;
      if (acq_begin) begin
        target_re <= ACC_W'($signed(set_in.nominal[0])) - ACC_W'($signed(set_in.nominal[2]));
        target_im <= -ACC_W'($signed(set_in.nominal[1]));
      end
    end
  end

  // Angle pipeline
  logic                    angle_in_valid;
  logic signed [ACC_W-1:0] angle_re;
  logic signed [ACC_W-1:0] angle_im;
  logic        [      1:0] angle_in_tag;
  logic                    angle_valid;
  logic signed [ TH_W-1:0] angle_theta;
  logic        [      1:0] angle_tag;
  logic        [      1:0] angle_quadrant;

  always_comb begin
    angle_in_valid = target_load || ((done1 || done2) && done_epoch == epoch);
    angle_re = target_re;
    angle_im = target_im;
    angle_in_tag = 2'(TAG_R);
    // A window that completes as a restart loads the target belongs to the old acquisition
    if (!target_load && done1) begin
      angle_re = acc_i[0];
      angle_im = acc_q[0];
      angle_in_tag = 2'(TAG_W1);
    end else if (!target_load && done2) begin
      angle_re = acc_i[1];
      angle_im = acc_q[1];
      angle_in_tag = 2'(TAG_W2);
    end
  end

  sol_itr_angle #(
      .IN_W (ACC_W),
      .TAG_W(2),
      .TH_W (TH_W)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (acq_begin),
      .in_valid (angle_in_valid && !acq_begin),
      .re       (angle_re),
      .im       (angle_im),
      .in_tag   (angle_in_tag),
      .out_valid(angle_valid),
      .theta    (angle_theta),
      .out_tag  (angle_tag),
      .quadrant (angle_quadrant)
  );

  // Phase and drift of window 2
  phase_t                         theta_target;
  logic        [             1:0] turn_target;
  logic        [             1:0] data_turn;
  phase_t                         theta_first;
  logic signed [      KICK_W+8:0] jump_phase;
  logic signed [DIST_W+PHASE_W:0] jump_extra;
  logic signed [        STEP_W:0] step_negated;
  logic signed [      DIST_W-1:0] jump_dist;
  logic        [      STEP_W-1:0] acq_step;
  logic                           skip_estimate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_target <= '0;
      turn_target  <= '0;
      data_turn    <= '0;
      theta_first  <= '0;
      solve_valid  <= 1'b0;
      jump_phase   <= '0;
      jump_extra   <= '0;
      freq_preset  <= '0;
      step_negated <= '0;
      jump_dist    <= '0;
      acq_step     <= '0;
      skip_estimate <= 1'b0;
    end else begin
      logic signed [   IDX_W+1:0] blocks;
      phase_t                     phase_error;
      phase_t                     drift;
      logic signed [F_W+STEP_W:0] preset;
      if (acq_begin) begin
        acq_step     <= set_in.step;
        step_negated <= -(STEP_W + 1)'({1'b0, set_in.step});
      end

      // Track the distance from window 2 to block J while the windows fill
      blocks = (IDX_W + 2)'(last_block) - (IDX_W + 2)'(mark_block) + (IDX_W + 2)'(JUMP_DELAY);
      jump_dist <= (DIST_W'(blocks) <<< (PH_FRAC + 2)) + DIST_W'({1'b0, acq_step})
          - DIST_W'({1'b0, mark_pos});

      // Form the products of the correction as the angle of window 2 arrives
      // The rounding constants ride in the products, and the frequency preset uses -step, because
      // -((x + 64) >> 7) equals (-x + 63) >> 7.
      solve_valid <= 1'b0;
      if (angle_valid && !acq_begin) begin
        if (angle_tag == 2'(TAG_R)) begin
          theta_target <= PHASE_W'(angle_theta);
          turn_target  <= angle_quadrant;
        end
        if (angle_tag == 2'(TAG_W1)) theta_first <= PHASE_W'(angle_theta);
        if (angle_tag == 2'(TAG_W2)) begin
          phase_error = PHASE_W'(angle_theta) - theta_target + PHASE_W'(HALF_BIT);
          drift = PHASE_W'(angle_theta) - theta_first;
          solve_valid <= 1'b1;
          jump_phase <= (KICK_W + 9)'(phase_error) * (KICK_W + 9)'({1'b0, acq_step})
              + (KICK_W + 9)'(1 << 9);
          jump_extra <= (DIST_W + PHASE_W + 1)'(drift) * (DIST_W + PHASE_W + 1)'(jump_dist)
              + (DIST_W + PHASE_W + 1)'(1 << (EXTRA_SHIFT - 1));
          preset = ((F_W + STEP_W + 1)'(drift) * (F_W + STEP_W + 1)'(step_negated)
              + (F_W + STEP_W + 1)'((1 << (FREQ_SHIFT - 1)) - 1)) >>> FREQ_SHIFT;
          if (preset > (F_W + STEP_W + 1)'(F_LIMIT)) freq_preset <= F_W'(F_LIMIT);
          else if (preset < -(F_W + STEP_W + 1)'(F_LIMIT)) freq_preset <= F_W'(-F_LIMIT);
          else freq_preset <= F_W'(preset);

          // Drop the estimate of a window that holds an erased bit
          skip_estimate <= window_erased;
          if (window_erased) freq_preset <= '0;
          data_turn <= angle_quadrant - turn_target + 2'(phase_wrapped(angle_theta, theta_target));
        end
      end
    end
  end

  // Loop filter and acquisition control
  logic signed [ZSUM_W-1:0] z_sum;
  // verilator lint_off UNUSEDSIGNAL
  set_t                     set_loop;
  // verilator lint_on UNUSEDSIGNAL
  assign set_loop = set_in;

  logic signed [KICK_W-1:0] jump_kick;

  always_comb begin
    logic signed [KICK_W+8:0] correction;
    logic signed [KICK_W+8:0] half;
    correction = (jump_phase >>> 10) + (KICK_W + 9)'(jump_extra >>> EXTRA_SHIFT);
    half = (KICK_W + 9)'({1'b0, acq_step}) >>> 1;
    jump_shift = 2'd0;
    if (correction > half) begin
      correction = correction - (KICK_W + 9)'({1'b0, acq_step});
      jump_shift = 2'd1;
    end else if (correction < -half) begin
      correction = correction + (KICK_W + 9)'({1'b0, acq_step});
      jump_shift = 2'd3;
    end
    if (correction > (1 << PH_FRAC)) correction = (1 << PH_FRAC);
    else if (correction < -(1 << PH_FRAC)) correction = -(1 << PH_FRAC);
    jump_kick = -KICK_W'(correction);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq        <= '0;
      kick        <= '0;
      acquiring   <= 1'b0;
      acquiring_q <= 1'b0;
      seed_turn   <= '0;
      aid_enable  <= 1'b0;
    end else begin
      logic signed [ZSUM_W+ZGAIN:0] scaled;
      logic signed [ZSUM_W+ZGAIN:0] kick_next;
      logic signed [         F_W:0] freq_next;
      acquiring_q <= acquiring;
      scaled = (ZSUM_W + ZGAIN + 1)'(z_sum) <<< ZGAIN;
      kick_next = -(scaled >>> set_loop.kp_shift);
      freq_next = (F_W + 1)'(freq) - (F_W + 1)'(scaled >>> set_loop.ki_shift);
      if (acq_begin) begin
        freq      <= '0;
        kick      <= '0;
        acquiring <= 1'b1;
      end else if (acquiring) begin
        kick <= '0;
        if (solve_valid) begin
          freq       <= freq_preset;
          kick       <= skip_estimate ? '0 : jump_kick;
          seed_turn  <= data_turn + jump_shift;
          aid_enable <= !skip_estimate;
          acquiring  <= 1'b0;
        end
      end else if (!set_loop.loop_freeze) begin
        if (kick_next > (ZSUM_W + ZGAIN + 1)'(KICK_LIMIT)) kick <= KICK_W'(KICK_LIMIT);
        else if (kick_next < -(ZSUM_W + ZGAIN + 1)'(KICK_LIMIT)) kick <= KICK_W'(-KICK_LIMIT);
        else kick <= KICK_W'(kick_next);
        if (freq_next > (F_W + 1)'(F_LIMIT)) freq <= F_W'(F_LIMIT);
        else if (freq_next < -(F_W + 1)'(F_LIMIT)) freq <= F_W'(-F_LIMIT);
        else freq <= F_W'(freq_next);
      end else begin
        kick <= '0;
      end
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
        ok = side6.tracked && !out.erase[i];
        early = Z_W'(prev_y) * Z_W'(this_level);
        late = Z_W'(this_y) * Z_W'(prev_level);
        z_term[i] <= (3'(i) < out.count && ok && prev_ok) ? early - late : '0;
        if (3'(i) < out.count) begin
          prev_y = this_y;
          prev_level = this_level;
          prev_ok = ok;
        end
      end
      last_y <= prev_y;
      last_level <= prev_level;
      last_ok <= prev_ok;
      total = '0;
      for (int i = 0; i < LANES; i++) total = total + ZSUM_W'(z_term[i]);
      z_sum <= total;
    end
  end

  // Offer the loop corrections to the other readers
  always_comb begin
    corr = '0;
    corr.tracking = !acquiring;
    corr.kick = 17'(kick);
    corr.freq = freq;
  end

`ifndef SYNTHESIS
  // Output invariants
  assert property (@(posedge clk) disable iff (!rst_n) out.count <= 3'(LANES))
  else $error("sol_itr: more than four bits in a clock");

  assert property (@(posedge clk) disable iff (!rst_n) (out.start | out.fall) == '0 || out.count
      != '0)
  else $error("sol_itr: marker on a clock without bits");

  assert property (@(posedge clk) disable iff (!rst_n) (out.start & ~4'b0001) == '0)
  else $error("sol_itr: start marker off lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) phase < PH_W'(PH_FOUR))
  else $error("sol_itr: NCO phase out of range");
`endif

endmodule
