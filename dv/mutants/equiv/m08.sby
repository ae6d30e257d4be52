# Mutant m08 equivalence
#
# The mutant changes the condition under which the single-track pass-through
# copies a read entry's sample and a-priori sum into its row entry, from
# rd.valid && !rd.void_pos to rd.valid || !rd.void_pos.
#
# The two conditions differ only for an entry that is not valid or is void.
# In the top level the pass-through's rd port is the sector buffer's rd port of
# the same track, unchanged, and the buffer clears the sample, column
# extrinsic and decoder fields of every such entry. The row entry then carries
# zeros either way, so the mutant is equivalent in the design. This proof
# checks the buffer's side with a k-induction, through a checker bound into
# the buffer. The buffer's read data are cut to free inputs, which only widens
# what the proof covers. The macro ports are registered on the falling edge, so
# the proof runs with both clock edges modelled.

[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS -f files.f m08_check.sv --top sol_sbuf
prep -top sol_sbuf
flatten
cutpoint w:lane_smp w:lane_wrk w:lane_dec
opt_clean

[files]
gold/rtl

[file files.f]
rtl/macros/sol_macro_model.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/sol_pkg.sv
rtl/sol_itc_pkg.sv
rtl/sol_ram_sp.sv
rtl/sol_sbuf_stream.sv
rtl/sol_sbuf_writer.sv
rtl/sol_sbuf_out.sv
rtl/sol_sbuf_ext.sv
rtl/sol_sbuf.sv

[file m08_check.sv]
module m08_check (
    input logic clk,
    input logic rst_n,
    input sol_pkg::sol_lane_rd_t [sol_pkg::NWINDOWS-1:0] rd
);

  logic in_reset = 1'b1;

  always_ff @(posedge clk) begin
    in_reset <= 1'b0;
  end

  // Start in reset
  always_comb begin
    if (in_reset) assume (!rst_n);
  end

  // Clear the data of every entry that is not valid or is void
  always_comb begin
    for (int w = 0; w < sol_pkg::NWINDOWS; w++) begin
      if (rst_n && (!rd[w].valid || rd[w].void_pos)) begin
        assert (rd[w].z == '0);
        assert (rd[w].le_col == '0);
        assert (rd[w].le_dec == '0);
      end
    end
  end

endmodule

bind sol_sbuf m08_check u_check (
    .clk(clk),
    .rst_n(rst_n),
    .rd(rd)
);
