# Mutant m11 equivalence
#
# The mutant changes the reset value of the ITI adaptation's first-pass flag
# (first_q) from 1'b0 to 1'b1.
#
# The two versions differ only in the value that first_q takes in reset, and
# first_q is read only through tap_new, which is sampled in the clock where
# step_valid is asserted. Equivalence therefore holds if a pass start has loaded
# first_q between the end of reset and every such clock. That cannot be proved
# by matching the two designs register by register, because first_q differs
# between them until the first pass start, so this proof checks it on the
# original design with a k-induction over its control pipeline.
#
# The canceller opens every lane stream with its head, so no tail reaches the
# adaptation before a pass start. The environment below assumes exactly that,
# plus a reset in the first clock. The proof then shows that taps_next_valid,
# which follows step_valid by one clock, never rises unless first_q had been
# loaded in the clock before.

[options]
mode prove
depth 24

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS sol_pkg.sv sol_iti_adapt.sv m11_env.sv --top m11_env
prep -top m11_env
async2sync

[files]
gold/rtl/sol_pkg.sv
gold/rtl/sol_iti_adapt.sv

[file m11_env.sv]
module m11_env (
    input logic clk,
    input logic rst_n,
    input logic pass_start,
    input logic first_pass,
    input logic tail_start,
    input sol_pkg::sol_iti_set_t settings,
    input logic [sol_pkg::NEIGHBORS-1:0][sol_pkg::ITI_TAPS-1:0][sol_pkg::ITI_COEF_W-1:0] desc_taps,
    input logic desc_select,
    input logic [sol_pkg::NEIGHBORS-1:0][sol_pkg::ITI_TAPS-1:0][14:0] product[sol_pkg::NWINDOWS]
);

  logic [sol_pkg::NEIGHBORS-1:0][sol_pkg::ITI_TAPS-1:0][sol_pkg::ITI_COEF_W-1:0] pass_taps;
  logic [sol_pkg::NEIGHBORS-1:0][sol_pkg::ITI_TAPS-1:0][sol_pkg::ITI_COEF_W-1:0] taps_next;
  sol_pkg::sol_iti_set_t taps_used;
  logic taps_next_valid;
  logic in_reset = 1'b1;
  logic loaded;
  logic loaded_q;

  sol_iti_adapt u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(pass_start),
      .first_pass(first_pass),
      .tail_start(tail_start),
      .settings(settings),
      .desc_taps(desc_taps),
      .desc_select(desc_select),
      .product(product),
      .pass_taps(pass_taps),
      .taps_used(taps_used),
      .taps_next(taps_next),
      .taps_next_valid(taps_next_valid)
  );

  // Track whether first_q holds a value written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded   <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      loaded   <= loaded || pass_start;
      loaded_q <= loaded;
    end
  end

  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
  end

  // Start in reset, and open every stream with a pass start
  always_comb begin
    if (in_reset) assume (!rst_n);
    if (rst_n && tail_start) assume (loaded || pass_start);
  end

  // Read first_q only after it was loaded
  always_comb begin
    if (rst_n && taps_next_valid) assert (loaded_q);
  end

endmodule
