// Deskew ring of one reader

module sol_sync_ring #(
    parameter  int unsigned DEPTH   = 204,
    parameter  int unsigned WIDTH   = 9,
    parameter  int unsigned PORTS   = 4,
    parameter  int unsigned TAPS    = 40,
    localparam int unsigned IDX_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(PORTS + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [COUNT_W-1:0]            wr_count,
    input  logic [  PORTS-1:0][WIDTH-1:0] wr_data,
    input  logic [  PORTS-1:0]            wr_dec,
    input  logic [  IDX_W-1:0]            rd_idx,
    output logic [  PORTS-1:0][WIDTH-1:0] rd_data,
    input  logic [  IDX_W-1:0]            tap_idx,
    output logic [   TAPS-1:0]            tap_dec,
    output logic [   TAPS-1:0]            tap_top,
    output logic [  IDX_W-1:0]            wr_idx,
    output logic [  IDX_W-1:0]            wr_idx_next
);

  // The ring takes four writes and four reads per clock, which no one-port
  // macro offers, so it is kept in flops (under 4,096 bits for every build).
  logic [WIDTH:0] mem[DEPTH];
  logic [DEPTH-1:0] decisions;
  logic [DEPTH-1:0] tops;

  function automatic logic [IDX_W-1:0] wrap(input logic [IDX_W:0] index);
    if (index >= (IDX_W + 1)'(DEPTH)) return IDX_W'(index - (IDX_W + 1)'(DEPTH));
    return IDX_W'(index);
  endfunction

  // Advance write pointer
  assign wr_idx_next = wrap({1'b0, wr_idx} + (IDX_W + 1)'(wr_count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_idx <= '0;
    else wr_idx <= wr_idx_next;
  end

  // Store written bits
  always_ff @(posedge clk) begin
    for (int i = 0; i < PORTS; i++) begin
      if (i < int'(wr_count)) mem[wrap({1'b0, wr_idx}+(IDX_W+1)'(i))] <= {wr_dec[i], wr_data[i]};
    end
  end

  // Read four consecutive bits
  // The index is below DEPTH whenever rd_idx is (a_depth), so the guard never acts. It only keeps
  // a read past the end of the ring out of the netlist.
  always_comb begin
    for (int i = 0; i < PORTS; i++) begin
      logic [IDX_W-1:0] index;
      index = wrap({1'b0, rd_idx} + (IDX_W + 1)'(i));
      rd_data[i] = (index < IDX_W'(DEPTH)) ? mem[index][WIDTH-1:0] : '0;
    end
  end

  // Gather the decisions and the top data bits
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      decisions[j] = mem[j][WIDTH];
      tops[j] = mem[j][WIDTH-1];
    end
  end

  // Read the decisions and top bits of consecutive entries
  // A shift of the ring extended by its first bits costs far less than one full selection per tap,
  // because each shift stage keeps only the bits that reach a tap.
  assign tap_dec = TAPS'({decisions[TAPS-1:0], decisions} >> tap_idx);
  assign tap_top = TAPS'({tops[TAPS-1:0], tops} >> tap_idx);

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count <= COUNT_W'(PORTS));
  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_idx < IDX_W'(DEPTH) && rd_idx < IDX_W'(DEPTH) && tap_idx < IDX_W'(DEPTH));
`endif

endmodule
