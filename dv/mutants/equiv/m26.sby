# Mutant m26 equivalence
#
# The mutant changes the valid input of the angle pipeline in sol_itr_acq from
# (angle_in_valid && !acq_begin) to (angle_in_valid || !acq_begin). The flush
# at acq_begin clears the pipeline in that clock either way, so the mutant
# differs only in the entries that it adds in clocks without acq_begin and
# without angle_in_valid. The data path of the pipeline ignores the valid
# bits, so these entries change nothing but the pipeline's valid output. At
# that output only an entry with tag TAG_R loads theta_target and turn_target.
#
# This proof checks on the original design, with a k-induction through a
# checker bound into sol_itr_acq, that every added entry carries tag TAG_R and
# leaves the pipeline with the angle and quadrant that theta_target and
# turn_target already hold. The mutant's loads therefore write the values
# that these registers hold, and the two designs keep the same state.
#
# The checker follows the mutant's valid bits beside the original's. For each
# stage it keeps the stage's data for the current target, loaded when the
# target is loaded, and checks that every entry with tag TAG_R holds it. An
# added entry can carry another tag only when a window completes in the
# clock after its epoch changed, and then target_load is set, because the
# epoch changes only with acq_begin. The stage functions below repeat those of
# sol_itr_angle, so that the solver compares one stage at a time.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS sol_pkg.sv sol_itr_farrow.sv sol_itr_resample.sv sol_itr_angle.sv sol_itr_acq.sv sol_itr_lookahead.sv sol_itr_detector.sv sol_itr_trellis.sv sol_itr.sv m26_env.sv --top m26_env
prep -top m26_env
flatten
opt_clean
async2sync

[files]
gold/rtl/sol_pkg.sv
gold/rtl/sol_itr_farrow.sv
gold/rtl/sol_itr_resample.sv
gold/rtl/sol_itr_angle.sv
gold/rtl/sol_itr_acq.sv
gold/rtl/sol_itr_lookahead.sv
gold/rtl/sol_itr_detector.sv
gold/rtl/sol_itr_trellis.sv
gold/rtl/sol_itr.sv

[file m26_env.sv]
module m26_check #(
    parameter int unsigned IN_W  = 13,
    parameter int unsigned TH_W  = 11,
    parameter int unsigned PHASE_W = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   acq_begin,
    input logic                   target_load,
    input logic                   epoch,
    input logic                   done1,
    input logic                   done2,
    input logic                   done_epoch,
    input logic                   angle_in_valid,
    input logic        [     1:0] angle_in_tag,
    input logic signed [IN_W-1:0] angle_re,
    input logic signed [IN_W-1:0] angle_im,
    input logic signed [IN_W-1:0] target_re,
    input logic signed [IN_W-1:0] target_im,
    input logic        [     3:0] valid,
    input logic        [3:0][1:0] tag,
    input logic        [3:0][1:0] turn,
    input logic        [     6:0] norm_idx,
    input logic        [     7:0] norm_b,
    input logic                   norm_zero,
    input logic                   norm_neg,
    input logic        [    10:0] ratio,
    input logic                   ratio_neg,
    input logic        [     8:0] curve,
    input logic        [    10:0] ratio_w,
    input logic                   curve_neg,
    input logic signed [TH_W-1:0] theta,
    input logic signed [PHASE_W-1:0] theta_target,
    input logic        [     1:0] turn_target
);

  localparam logic [1:0] TAG_R = 2'd0;
  localparam int unsigned IDX_W = 7;
  localparam int unsigned RECIP_SIZE = 1 << IDX_W;
  localparam int unsigned RECIP_W = 12;
  localparam int unsigned RECIP_ONE = 18;
  localparam int unsigned BN_W = 8;
  localparam int unsigned T_W = 11;
  localparam int unsigned T_ONE = 1024;
  localparam int unsigned W_W = 9;
  localparam int unsigned ATAN_K = 178;
  localparam int unsigned FRAC = 10;
  localparam int unsigned NORM_DROP = IN_W - BN_W;

  typedef logic [RECIP_SIZE-1:0][RECIP_W-1:0] recip_table_t;

  typedef struct packed {
    logic [1:0]       turn;
    logic [IDX_W-1:0] idx;
    logic [BN_W-1:0]  b;
    logic             zero;
    logic             neg;
  } norm_t;

  typedef struct packed {
    logic [T_W-1:0] ratio;
    logic           neg;
  } ratio_t;

  typedef struct packed {
    logic [W_W-1:0] curve;
    logic [T_W-1:0] ratio;
    logic           neg;
  } curve_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int i = 0; i < RECIP_SIZE; i++) begin
      int divisor;
      divisor = RECIP_SIZE + i;
      table_value[i] = RECIP_W'(((1 << RECIP_ONE) + divisor / 2) / divisor);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // Fold and normalize, as the first stage
  function automatic norm_t stage_norm(logic signed [IN_W-1:0] re, logic signed [IN_W-1:0] im);
    logic [IN_W-1:0] abs_re, abs_im, a, b;
    logic neg;
    logic [1:0] turn_now;
    norm_t result;
    abs_re = re[IN_W-1] ? IN_W'(-re) : IN_W'(re);
    abs_im = im[IN_W-1] ? IN_W'(-im) : IN_W'(im);
    if (abs_re >= abs_im) begin
      turn_now = re[IN_W-1] ? 2'd2 : 2'd0;
      a = abs_re;
      b = abs_im;
      neg = re[IN_W-1] ? !im[IN_W-1] && im != '0 : im[IN_W-1];
    end else begin
      turn_now = im[IN_W-1] ? 2'd3 : 2'd1;
      a = abs_im;
      b = abs_re;
      neg = im[IN_W-1] ? re[IN_W-1] : !re[IN_W-1] && re != '0;
    end
    result.zero = a == '0;
    for (int s = 0; s < IN_W - 1; s++) begin
      if (!a[IN_W-1]) begin
        a = a << 1;
        b = b << 1;
      end
    end
    result.turn = turn_now;
    result.idx = IDX_W'(a >> NORM_DROP);
    result.b = BN_W'(b >> NORM_DROP);
    result.neg = neg;
    return result;
  endfunction

  // Ratio through the reciprocal table
  function automatic ratio_t stage_ratio(norm_t norm);
    logic [BN_W+RECIP_W-1:0] product, rounded;
    ratio_t result;
    product = (BN_W + RECIP_W)'(norm.b) * (BN_W + RECIP_W)'(RECIP[norm.idx]);
    rounded = (product + (BN_W + RECIP_W)'(1 << (BN_W - 1))) >> BN_W;
    if (norm.zero) result.ratio = '0;
    else if (rounded > (BN_W + RECIP_W)'(T_ONE)) result.ratio = T_W'(T_ONE);
    else result.ratio = T_W'(rounded);
    result.neg = norm.neg;
    return result;
  endfunction

  // Curvature term
  function automatic curve_t stage_curve(ratio_t ratio_in);
    logic [2*T_W-1:0] product;
    curve_t result;
    product = (2 * T_W)'(ratio_in.ratio) * (2 * T_W)'(T_ONE - ratio_in.ratio);
    result.curve = W_W'((product + (2 * T_W)'(1 << (FRAC - 1))) >> FRAC);
    result.ratio = ratio_in.ratio;
    result.neg = ratio_in.neg;
    return result;
  endfunction

  // Angle
  function automatic logic signed [TH_W-1:0] stage_theta(curve_t curve_in);
    logic [T_W+FRAC:0] sum;
    logic [TH_W-1:0] magnitude;
    sum = (T_W + FRAC + 1)'(curve_in.ratio) * (T_W + FRAC + 1)'(T_ONE / 2)
        + (T_W + FRAC + 1)'(curve_in.curve) * (T_W + FRAC + 1)'(ATAN_K)
        + (T_W + FRAC + 1)'(1 << (FRAC - 1));
    magnitude = TH_W'(sum >> FRAC);
    return curve_in.neg ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  logic in_reset = 1'b1;
  logic [3:0] shadow, added, target_at, target_entry;
  logic target_seen, first_epoch, refs_loaded, epoch_q;
  norm_t ref_norm, norm_now;
  ratio_t ref_ratio, ratio_now;
  curve_t ref_curve, curve_now;
  logic signed [TH_W-1:0] ref_theta;

  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
  end

  // Start in reset
  always_comb begin
    if (in_reset) assume (!rst_n);
  end

  // Stage data of the current target, and of the entries now in the pipeline
  always_comb begin
    norm_now = '{turn: turn[0], idx: norm_idx, b: norm_b, zero: norm_zero, neg: norm_neg};
    ratio_now = '{ratio: ratio, neg: ratio_neg};
    curve_now = '{curve: curve, ratio: ratio_w, neg: curve_neg};
    added = shadow & ~valid;
    for (int k = 0; k < 4; k++) begin
      target_entry[k] = shadow[k] && tag[k] == TAG_R;
    end
  end

  // Follow the mutant's valid bits, the target's own entry, and the stage data of the target
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= '0;
      target_at <= '0;
      target_seen <= 1'b0;
      first_epoch <= 1'b1;
      refs_loaded <= 1'b0;
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= epoch;
      shadow <= acq_begin ? '0 : {shadow[2:0], 1'b1};
      target_at <= acq_begin ? '0 : {target_at[2:0], target_load};
      target_seen <= !acq_begin && (target_seen || target_at[3]);
      if (acq_begin) first_epoch <= 1'b0;
      if (target_load || !refs_loaded) begin
        refs_loaded <= 1'b1;
        ref_norm <= stage_norm(target_re, target_im);
        ref_ratio <= stage_ratio(stage_norm(target_re, target_im));
        ref_curve <= stage_curve(stage_ratio(stage_norm(target_re, target_im)));
        ref_theta <= stage_theta(stage_curve(stage_ratio(stage_norm(target_re, target_im))));
      end
    end
  end

  always_comb begin
    if (rst_n && !in_reset) begin
      // A window completes out of its epoch only in the clock after acq_begin
      assert (!(done1 || done2) || done_epoch == epoch_q);
      assert (epoch == epoch_q || target_load);

      // Every entry that only the mutant adds carries tag TAG_R and the target
      assert (acq_begin || angle_in_valid || angle_in_tag == TAG_R);
      assert (angle_in_tag != TAG_R || (angle_re == target_re && angle_im == target_im));
      for (int k = 0; k < 4; k++) begin
        assert (!valid[k] || shadow[k]);
        assert (!added[k] || tag[k] == TAG_R);
        assert (!target_at[k] || (valid[k] && tag[k] == TAG_R));
      end

      // Every entry follows the target's own entry, except before the first acq_begin
      for (int k = 0; k < 4; k++) begin
        assert (!shadow[k] || first_epoch || target_seen || (target_at >> k) != '0);
      end
      assert (!first_epoch || (target_re == '0 && target_im == '0));

      // The stage data of the target follow from each other, and every target entry holds them
      if (refs_loaded) begin
        assert (ref_ratio == stage_ratio(ref_norm));
        assert (ref_curve == stage_curve(ref_ratio));
        assert (ref_theta == stage_theta(ref_curve));
        assert (target_load || acq_begin || ref_norm == stage_norm(target_re, target_im));
        assert (!target_entry[0] || norm_now == ref_norm);
        assert (!target_entry[1] || (ratio_now == ref_ratio && turn[1] == ref_norm.turn));
        assert (!target_entry[2] || (curve_now == ref_curve && turn[2] == ref_norm.turn));
        assert (!target_entry[3] || (theta == ref_theta && turn[3] == ref_norm.turn));
        assert (!(target_seen || first_epoch) ||
                (theta_target == PHASE_W'(ref_theta) && turn_target == ref_norm.turn));
      end

      // An added entry leaves with the angle and quadrant that are already held
      assert (!(added[3] && !acq_begin) ||
              (tag[3] == TAG_R && PHASE_W'(theta) == theta_target && turn[3] == turn_target));
    end
  end

endmodule

bind sol_itr_acq m26_check u_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .acq_begin     (acq_begin),
    .target_load   (target_load),
    .epoch         (epoch),
    .done1         (done1),
    .done2         (done2),
    .done_epoch    (done_epoch),
    .angle_in_valid(angle_in_valid),
    .angle_in_tag  (angle_in_tag),
    .angle_re      (angle_re),
    .angle_im      (angle_im),
    .target_re     (target_re),
    .target_im     (target_im),
    .valid         (u_angle.valid),
    .tag           (u_angle.tag),
    .turn          (u_angle.turn),
    .norm_idx      (u_angle.norm_idx),
    .norm_b        (u_angle.norm_b),
    .norm_zero     (u_angle.norm_zero),
    .norm_neg      (u_angle.norm_neg),
    .ratio         (u_angle.ratio),
    .ratio_neg     (u_angle.ratio_neg),
    .curve         (u_angle.curve),
    .ratio_w       (u_angle.ratio_w),
    .curve_neg     (u_angle.curve_neg),
    .theta         (angle_theta),
    .theta_target  (theta_target),
    .turn_target   (turn_target)
);

module m26_env (
    input logic                  clk,
    input logic                  rst_n,
    input sol_pkg::sol_fe_out_t  in,
    input sol_pkg::sol_itr_set_t set_bank[2],
    input sol_pkg::sol_itr_corr_t peer[sol_pkg::NREADERS]
);

  sol_pkg::sol_bits_t      out;
  sol_pkg::sol_loop_err_t  loop_err;
  sol_pkg::sol_itr_corr_t  corr;

  sol_itr u_itr (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in),
      .set_bank(set_bank),
      .peer    (peer),
      .corr    (corr),
      .out     (out),
      .loop_err(loop_err)
  );

endmodule
