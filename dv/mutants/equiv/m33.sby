# Mutant m33 equivalence
#
# The mutant changes the upper clamp of the tracking loop's kick from
# (kick_next > kick_limit) to (kick_next >= kick_limit), where the limit is
# KICK_LIMIT on the aided preamble and DATA_KICK_LIMIT otherwise.
#
# The two versions can differ only in the kick that a tracking update writes.
# This proof checks on the original design, with a k-induction through a
# checker bound into sol_itr, that the kick written by every tracking update
# equals the mutant's clamp of kick_next. The checker forms kick_next and the
# clamp from the mutant's own lines. The loop filter sum z_sum is cut to a free
# value, which only widens the set of traces checked, and both proportional
# gains come from the free setting banks, so every value of both is covered.
# A follower's update takes its leader's kick, so it is left out like a frozen
# loop's, and so are the updates that hold the loop for a kick from window 1.

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS sol_pkg.sv sol_itr_farrow.sv sol_itr_resample.sv sol_itr_angle.sv sol_itr_acq.sv sol_itr_lookahead.sv sol_itr_detector.sv sol_itr_trellis.sv sol_itr.sv m33_env.sv --top m33_env
prep -top m33_env
flatten
cutpoint w:u_itr.z_sum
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

[file m33_env.sv]
module m33_check #(
    parameter int unsigned KICK_W     = 20,
    parameter int signed   KICK_LIMIT = 1 << 15,
    parameter int signed   DATA_KICK_LIMIT = 1 << 10,
    parameter int unsigned ZSUM_W     = 17,
    parameter int unsigned ZGAIN      = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     acq_begin,
    input logic                     acquiring,
    input logic                     leader_ok,
    input logic                     late_hold,
    input logic                     loop_freeze,
    input logic                     z_preamble,
    input logic        [       3:0] kp_shift,
    input logic        [       3:0] kp_pre_shift,
    input logic signed [ZSUM_W-1:0] z_sum,
    input logic signed [KICK_W-1:0] kick
);

  logic                     in_reset = 1'b1;
  logic                     updated;
  logic signed [KICK_W-1:0] expected;

  // Form the mutant's kick for every tracking update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updated  <= 1'b0;
      expected <= '0;
    end else begin
      logic signed [ZSUM_W+ZGAIN:0] scaled;
      logic signed [ZSUM_W+ZGAIN:0] kick_next;
      logic signed [ZSUM_W+ZGAIN:0] kick_limit;
      scaled = (ZSUM_W + ZGAIN + 1)'(z_sum) <<< ZGAIN;
      kick_limit = (ZSUM_W + ZGAIN + 1)'(z_preamble ? KICK_LIMIT : DATA_KICK_LIMIT);
      kick_next = -(scaled >>> (z_preamble ? kp_pre_shift : kp_shift));
      updated <= !acq_begin && !acquiring && !late_hold && !leader_ok && !loop_freeze;
      if (kick_next >= kick_limit) expected <= KICK_W'(kick_limit);
      else if (kick_next < -kick_limit) expected <= KICK_W'(-kick_limit);
      else expected <= KICK_W'(kick_next);
    end
  end

  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
  end

  // Start in reset
  always_comb begin
    if (in_reset) assume (!rst_n);
  end

  // Match the original's kick after every update
  always_comb begin
    if (rst_n && updated) assert (kick == expected);
  end

endmodule

bind sol_itr m33_check #(
    .KICK_W    (KICK_W),
    .KICK_LIMIT(KICK_LIMIT),
    .DATA_KICK_LIMIT(DATA_KICK_LIMIT),
    .ZSUM_W    (ZSUM_W),
    .ZGAIN     (ZGAIN)
) u_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .acq_begin  (acq_begin),
    .acquiring  (acquiring),
    .leader_ok  (leader_ok),
    .late_hold  (late_step != '0 && late_step < 3'd5),
    .loop_freeze(set_loop.loop_freeze),
    .z_preamble (z_preamble),
    .kp_shift   (set_early.kp_shift),
    .kp_pre_shift(set_early.kp_pre_shift),
    .z_sum      (z_sum),
    .kick       (kick)
);

module m33_env (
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
