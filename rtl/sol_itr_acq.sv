// Timing acquisition on the preamble

module sol_itr_acq
  import sol_pkg::*;
#(
    parameter int unsigned IDX_W  = 8,
    parameter int unsigned STEP_W = 18,
    parameter int unsigned KICK_W = 20,
    parameter int unsigned F_W    = 24
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   acq_begin,
    input  logic        [      STEP_W-1:0]         step,
    input  logic        [    NOM_TAPS-1:0][GPR_COEF_W-1:0] nominal,
    input  logic                                   epoch,
    input  logic        [       IDX_W-1:0]         jump_bit,
    input  logic                                   bits_epoch,
    input  logic                                   bits_first,
    input  logic        [       LANES-1:0]         win1,
    input  logic        [       LANES-1:0]         win2,
    input  logic                                   end1,
    input  logic                                   end2,
    input  logic        [       LANES-1:0][1:0]    quarter,
    input  logic        [       LANES-1:0]         erase,
    input  logic        [       LANES-1:0][Y_W-1:0] y,
    input  logic                                   late_load,
    input  logic        [       IDX_W-1:0]         late_bit,
    input  logic signed [         F_W-1:0]         late_freq,
    output logic                                   solve_valid,
    output logic signed [         F_W-1:0]         freq_preset,
    output logic signed [      KICK_W-1:0]         jump_kick,
    output logic        [             1:0]         jump_shift,
    output logic        [             1:0]         data_turn,
    output logic                                   skip_estimate,
    output logic                                   first_only,
    output logic signed [      KICK_W-1:0]         late_kick,
    output logic        [             1:0]         late_shift,
    output logic        [             1:0]         first_turn
);

  localparam int unsigned PH_FRAC = 16;
  localparam int signed F_LIMIT = 1 << 20;
  localparam int unsigned SPACING_LOG2 = 6;
  localparam int unsigned FREQ_SHIFT = SPACING_LOG2 + 2;
  localparam int unsigned EXTRA_SHIFT = SPACING_LOG2 + 11;
  localparam int signed WIN2_TWICE_CENTRE = 155;
  localparam int unsigned ACC_W = 13;
  localparam int unsigned TH_W = 11;
  localparam int unsigned PHASE_W = 10;
  localparam int unsigned HALF_BIT = 1 << (PHASE_W - 1);
  localparam logic signed [PHASE_W-1:0] DRIFT_LIMIT = 448;
  localparam int unsigned SPAN_W = STEP_W + IDX_W + 3;
  localparam int unsigned TAG_R = 0;
  localparam int unsigned TAG_W1 = 1;
  localparam int unsigned TAG_W2 = 2;
  localparam logic signed [ACC_W-1:0] FLOOR = 32;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned GROUPS_MIN = 4;
  localparam int unsigned LATE_W = IDX_W + 2;
  localparam int unsigned LATE_SHIFT = 9;

  typedef logic signed [PHASE_W-1:0] phase_t;

  // One when the phase error of a window wrapped into the next bit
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

  // Bring a correction within half a bit, counting the bit it moves, and clamp it
  function automatic logic signed [KICK_W-1:0] fold(logic signed [KICK_W+8:0] raw,
                                                    logic [STEP_W-1:0] bit_step,
                                                    output logic [1:0] moved);
    logic signed [KICK_W+8:0] correction;
    logic signed [KICK_W+8:0] half;
    correction = raw;
    half = (KICK_W + 9)'({1'b0, bit_step}) >>> 1;
    moved = 2'd0;
    if (correction > half) begin
      correction = correction - (KICK_W + 9)'({1'b0, bit_step});
      moved = 2'd1;
    end else if (correction < -half) begin
      correction = correction + (KICK_W + 9)'({1'b0, bit_step});
      moved = 2'd3;
    end
    if (correction > (1 << PH_FRAC)) correction = (1 << PH_FRAC);
    else if (correction < -(1 << PH_FRAC)) correction = -(1 << PH_FRAC);
    return KICK_W'(correction);
  endfunction

  // Preamble DFT windows
  // Window 1 also keeps its sums over the groups of four bits before its first erased bit.
  logic signed [ACC_W-1:0] acc_i         [2];
  logic signed [ACC_W-1:0] acc_q         [2];
  logic                    done1;
  logic                    done2;
  logic                    done_epoch;
  logic                    window_erased [2];
  logic signed [ACC_W-1:0] prefix_i;
  logic signed [ACC_W-1:0] prefix_q;
  logic        [GROUP_W-1:0] prefix_groups;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i         <= '{default: '0};
      acc_q         <= '{default: '0};
      done1         <= 1'b0;
      done2         <= 1'b0;
      done_epoch    <= 1'b0;
      window_erased <= '{default: '0};
      prefix_i      <= '0;
      prefix_q      <= '0;
      prefix_groups <= '0;
    end else begin
      logic signed [  ACC_W-1:0] sum_i   [2];
      logic signed [  ACC_W-1:0] sum_q   [2];
      logic                      erased  [2];
      logic signed [  ACC_W-1:0] kept_i;
      logic signed [  ACC_W-1:0] kept_q;
      logic        [GROUP_W-1:0] groups;
      logic                      live;
      logic                      second;
      live = bits_epoch == epoch;
      for (int w = 0; w < 2; w++) begin
        sum_i[w]  = bits_first ? '0 : acc_i[w];
        sum_q[w]  = bits_first ? '0 : acc_q[w];
        erased[w] = bits_first ? 1'b0 : window_erased[w];
      end
      kept_i = bits_first ? '0 : prefix_i;
      kept_q = bits_first ? '0 : prefix_q;
      groups = bits_first ? '0 : prefix_groups;
      for (int i = 0; i < LANES; i++) begin
        second = win2[i];
        if (live && (win1[i] || win2[i])) begin
          if (erase[i]) erased[second] = 1'b1;
          case (quarter[i])
            2'd0: sum_i[second] = sum_i[second] + ACC_W'($signed(y[i]));
            2'd1: sum_q[second] = sum_q[second] - ACC_W'($signed(y[i]));
            2'd2: sum_i[second] = sum_i[second] - ACC_W'($signed(y[i]));
            default: sum_q[second] = sum_q[second] + ACC_W'($signed(y[i]));
          endcase

          // Close a group of window 1 while no bit of the window is erased
          if (!second && !erased[0] && quarter[i] == 2'd3) begin
            kept_i = sum_i[0];
            kept_q = sum_q[0];
            groups = groups + 1'b1;
          end
        end
      end
      acc_i <= sum_i;
      acc_q <= sum_q;
      window_erased <= erased;
      prefix_i <= kept_i;
      prefix_q <= kept_q;
      prefix_groups <= groups;
      done1 <= live && end1;
      done2 <= live && end2;
      done_epoch <= bits_epoch;
    end
  end

  // Windows below the magnitude floor, window 1 judged on its kept groups
  logic window_weak[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_weak <= '{default: '0};
    end else begin
      logic faint_first;
      logic faint_second;
      faint_first = prefix_i > -FLOOR && prefix_i < FLOOR
          && prefix_q > -FLOOR && prefix_q < FLOOR;
      faint_second = acc_i[1] > -FLOOR && acc_i[1] < FLOOR
          && acc_q[1] > -FLOOR && acc_q[1] < FLOOR;
      if (bits_first) begin
        window_weak <= '{default: '0};
      end else if (done_epoch == epoch) begin
        if (done1 && faint_first) window_weak[0] <= 1'b1;
        if (done2 && faint_second) window_weak[1] <= 1'b1;
      end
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
        target_re <= ACC_W'($signed(nominal[0])) - ACC_W'($signed(nominal[2]));
        target_im <= -ACC_W'($signed(nominal[1]));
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
  // Only the phase bits of the early angle are read
  // verilator lint_off UNUSEDSIGNAL
  logic signed [ TH_W-1:0] angle_theta_next;
  // verilator lint_on UNUSEDSIGNAL
  logic        [      1:0] angle_tag;
  logic        [      1:0] angle_quadrant;

  always_comb begin
    angle_in_valid = target_load || ((done1 || done2) && done_epoch == epoch);
    angle_re = target_re;
    angle_im = target_im;
    angle_in_tag = 2'(TAG_R);
    // A window that completes as a restart loads the target belongs to the old acquisition
    if (!target_load && done1) begin
      angle_re = prefix_i;
      angle_im = prefix_q;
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
      .theta_next(angle_theta_next),
      .out_tag  (angle_tag),
      .quadrant (angle_quadrant)
  );

  // Phase and drift of window 2
  phase_t                         theta_target;
  logic        [             1:0] turn_target;
  phase_t                         theta_first;
  logic signed [      KICK_W+8:0] first_phase;
  logic signed [      KICK_W+8:0] jump_phase;
  logic signed [SPAN_W+PHASE_W:0] jump_extra;
  logic signed [        STEP_W:0] step_negated;
  logic signed [      SPAN_W-1:0] jump_span;
  logic        [      STEP_W-1:0] acq_step;
  logic        [      STEP_W-1:0] solve_step;
  logic        [     GROUP_W-1:0] solve_groups;
  phase_t                         drift_early;

  // Take the drift from the angle before its register, against window 1's phase as it will stand
  // The subtraction then leaves the clock of the window 2 products. A window 1 angle in the same
  // clock is the phase that the next clock's drift must use.
  always_ff @(posedge clk) begin
    phase_t first;
    first = (angle_valid && !acq_begin && angle_tag == 2'(TAG_W1)) ? PHASE_W'(angle_theta)
                                                                   : theta_first;
    drift_early <= PHASE_W'(angle_theta_next) - first;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_target  <= '0;
      turn_target   <= '0;
      data_turn     <= '0;
      theta_first   <= '0;
      first_phase   <= '0;
      first_turn    <= '0;
      first_only    <= 1'b0;
      solve_valid   <= 1'b0;
      jump_phase    <= '0;
      jump_extra    <= '0;
      freq_preset   <= '0;
      step_negated  <= '0;
      jump_span     <= '0;
      acq_step      <= '0;
      solve_step    <= '0;
      solve_groups  <= '0;
      skip_estimate <= 1'b0;
    end else begin
      logic signed [   IDX_W+1:0] span;
      phase_t                     phase_error;
      phase_t                     drift;
      logic signed [F_W+STEP_W:0] preset;
      logic                       lost_first;
      logic                       lost_second;
      if (acq_begin) begin
        acq_step     <= step;
        step_negated <= -(STEP_W + 1)'({1'b0, step});
      end

      // Scale the span from window 2's centre to block J while the angle pipeline runs
      span = ((IDX_W + 2)'(jump_bit) <<< 1) - (IDX_W + 2)'(WIN2_TWICE_CENTRE);
      jump_span <= SPAN_W'(span) * SPAN_W'({1'b0, acq_step});

      // Form the products of the correction as the angle of window 2 arrives
      // The rounding constants ride in the products, and the frequency preset uses -step, because
      // -((x + 64) >> 7) equals (-x + 63) >> 7.
      solve_valid <= 1'b0;
      if (angle_valid && !acq_begin) begin
        if (angle_tag == 2'(TAG_R)) begin
          theta_target <= PHASE_W'(angle_theta);
          turn_target  <= angle_quadrant;
        end
        if (angle_tag == 2'(TAG_W1)) begin
          theta_first <= PHASE_W'(angle_theta);
          phase_error = PHASE_W'(angle_theta) - theta_target + PHASE_W'(HALF_BIT);
          first_phase <= (KICK_W + 9)'(phase_error) * (KICK_W + 9)'({1'b0, acq_step})
              + (KICK_W + 9)'(1 << 9);
          first_turn <= angle_quadrant - turn_target + 2'(phase_wrapped(angle_theta, theta_target));
        end
        if (angle_tag == 2'(TAG_W2)) begin
          phase_error = PHASE_W'(angle_theta) - theta_target + PHASE_W'(HALF_BIT);
          drift = drift_early;
          solve_valid <= 1'b1;
          jump_phase <= (KICK_W + 9)'(phase_error) * (KICK_W + 9)'({1'b0, acq_step})
              + (KICK_W + 9)'(1 << 9);
          jump_extra <= (SPAN_W + PHASE_W + 1)'(drift) * (SPAN_W + PHASE_W + 1)'(jump_span)
              + (SPAN_W + PHASE_W + 1)'(1 << (EXTRA_SHIFT - 1));
          preset = ((F_W + STEP_W + 1)'(drift) * (F_W + STEP_W + 1)'(step_negated)
              + (F_W + STEP_W + 1)'((1 << (FREQ_SHIFT - 1)) - 1)) >>> FREQ_SHIFT;
          if (preset > (F_W + STEP_W + 1)'(F_LIMIT)) freq_preset <= F_W'(F_LIMIT);
          else if (preset < -(F_W + STEP_W + 1)'(F_LIMIT)) freq_preset <= F_W'(-F_LIMIT);
          else freq_preset <= F_W'(preset);

          // Drop the estimate of a window that holds an erased bit, keeping window 1 alone if it can
          // Window 2 also counts as lost when its drift lies beyond the pull-in range, because such a
          // drift may have wrapped past half a bit and would give a preset of the wrong sign.
          lost_first = window_erased[0] || window_weak[0];
          lost_second = window_erased[1] || window_weak[1] || drift > DRIFT_LIMIT
              || drift < -DRIFT_LIMIT;
          skip_estimate <= lost_first || lost_second;
          if (lost_first || lost_second) freq_preset <= '0;
          first_only <= lost_second && !window_weak[0] && prefix_groups >= GROUP_W'(GROUPS_MIN);

          // Keep what the kick from window 1 needs, because a restart may reuse the windows before it
          solve_step <= acq_step;
          solve_groups <= prefix_groups;
          data_turn <= angle_quadrant - turn_target + 2'(phase_wrapped(angle_theta, theta_target));
        end
      end
    end
  end

  // Kick of block J, within half a bit
  always_comb begin
    jump_kick = -fold((jump_phase >>> 10) + (KICK_W + 9)'(jump_extra >>> EXTRA_SHIFT), acq_step,
                      jump_shift);
  end

  // Drift from the centre of window 1's kept groups to block J + 2, at that block's frequency
  logic signed [LATE_W+F_W-1:0] late_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_product <= '0;
    end else if (late_load) begin
      logic signed [LATE_W-1:0] span;
      span = (LATE_W'(late_bit) <<< 1) - (LATE_W'(solve_groups) <<< 2) + LATE_W'(1);
      late_product <= (LATE_W + F_W)'(span) * (LATE_W + F_W)'(late_freq)
          + (LATE_W + F_W)'(1 << (LATE_SHIFT - 1));
    end
  end

  // Kick from window 1 alone, within half a bit
  always_comb begin
    late_kick = -fold((first_phase >>> 10) - (KICK_W + 9)'(late_product >>> LATE_SHIFT), solve_step,
                      late_shift);
  end

endmodule
