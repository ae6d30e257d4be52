# Mutant m04 equivalence
#
# The mutant changes the reset value of the equalizer's abort flag (abort_q)
# from 1'b0 to 1'b1.
#
# abort_q is read only where the first stage samples abort_q && first_sent in
# a step, and every step also writes abort_q. first_sent is cleared by reset
# and set only in a step. Equivalence therefore holds if abort_q has been
# written in a step whenever first_sent is set. This proof checks that on the
# original design with a k-induction, through a checker bound into the
# equalizer, so the reset value of abort_q never reaches an output.

[options]
mode prove
depth 8

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS sol_pkg.sv sol_eq2d.sv m04_env.sv --top m04_env
prep -top m04_env
flatten
opt_clean
async2sync

[files]
gold/rtl/sol_pkg.sv
gold/rtl/sol_eq2d.sv

[file m04_env.sv]
module m04_check (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic first_sent
);

  logic written;
  logic in_reset = 1'b1;

  // Track whether abort_q holds a value written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written <= 1'b0;
    else if (step) written <= 1'b1;
  end

  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
  end

  // Start in reset
  always_comb begin
    if (in_reset) assume (!rst_n);
  end

  // Set first_sent only after a step wrote abort_q
  always_comb begin
    if (rst_n && first_sent) assert (written);
  end

endmodule

bind sol_eq2d m04_check u_check (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .first_sent(first_sent)
);

module m04_env (
    input logic clk,
    input logic rst_n,
    input sol_pkg::sol_aligned_t in,
    input sol_pkg::sol_eq_set_t set_bank[2]
);

  sol_pkg::sol_wr_req_t out;
  sol_pkg::sol_eq_desc_t desc;

  sol_eq2d u_eq2d (
      .clk(clk),
      .rst_n(rst_n),
      .in(in),
      .set_bank(set_bank),
      .out(out),
      .desc(desc)
  );

endmodule
