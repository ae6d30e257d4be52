// Small FIFO in flops

module sol_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  data_t              push_data,
    input  logic               pop,
    output data_t              head,
    output logic [COUNT_W-1:0] count,
    output logic               empty,
    output logic               full
);

  data_t entry[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  // Step a pointer around the ring
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (push) entry[write_ptr] <= push_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  assign head  = entry[read_ptr];
  assign empty = (count == '0);
  assign full  = (count == COUNT_W'(DEPTH));

`ifndef SYNTHESIS
  logic [PTR_W:0] ring_ptr;

  // Recompute the write pointer from the read pointer and the count
  always_comb begin
    ring_ptr = (PTR_W + 1)'(read_ptr) + (PTR_W + 1)'(count);
    if (ring_ptr >= (PTR_W + 1)'(DEPTH)) ring_ptr = ring_ptr - (PTR_W + 1)'(DEPTH);
  end

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("sol_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("sol_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("sol_fifo: count past the depth");

  assert property (@(posedge clk) disable iff (!rst_n) ring_ptr == (PTR_W + 1)'(write_ptr))
  else $error("sol_fifo: count out of step with the pointers");
`endif

endmodule
