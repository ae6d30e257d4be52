// RAM wrapper with free read data

module sol_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          PORT_STAGE = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Contents never steer the handoff, so read data is left to the solver
  (* anyseq *) logic [WIDTH-1:0] contents;

  assign rdata = contents;

endmodule
