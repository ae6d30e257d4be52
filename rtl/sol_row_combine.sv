// Row LLR combine

module sol_row_combine #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type out_t = sol_pkg::sol_row_out_t,
    localparam int unsigned MEM = CFG.ISI_MEM,
    localparam int unsigned STATES = 2 ** MEM,
    localparam int unsigned AP_MAX = 2 ** CFG.LLR_W,
    localparam int unsigned CH_MAX = 2 ** (CFG.LLR_W + 2) - 1,
    localparam int unsigned BM_MAX = CH_MAX + AP_MAX,
    localparam int unsigned PM_W = $clog2(2 * MEM * BM_MAX + 1) + 1,
    localparam int unsigned SUM_W = PM_W + 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         keep,
    input  logic [STATES-1:0][SUM_W-1:0] forward,
    input  logic [STATES-1:0][ PM_W-1:0] backward,
    output out_t                         out
);

  localparam int unsigned HALF = STATES / 2;
  localparam int unsigned LLR_MAX = 2 ** (CFG.LLR_W - 1) - 1;
  localparam int unsigned COMB_MAX = (3 * MEM - 1) * BM_MAX + AP_MAX;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t min2(sum_t a, sum_t b);
    return (b < a) ? b : a;
  endfunction

  sum_t [STATES-1:0] sum_q;
  logic keep_q;

  // Add the relative backward metrics
  always_ff @(posedge clk) begin
    for (int s = 0; s < STATES; s++) begin
      logic signed [PM_W-1:0] relative;
      relative = $signed(backward[s] - backward[0]);
      sum_q[s] <= $signed(forward[s]) + SUM_W'(relative);
    end
  end

  // Take the minimum of each hypothesis and saturate the difference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= 1'b0;
      out <= '0;
    end else begin
      logic signed [SUM_W:0] llr;
      sum_t [1:0][HALF-1:0] best;
      keep_q <= keep;

      // Reduce each hypothesis as a tree
      for (int h = 0; h < 2; h++) begin
        for (int p = 0; p < HALF; p++) best[h][p] = sum_q[2*p+h];
        for (int width = HALF / 2; width >= 1; width /= 2) begin
          for (int p = 0; p < width; p++) best[h][p] = min2(best[h][2*p], best[h][2*p+1]);
        end
      end

      llr = (SUM_W + 1)'(best[0][0]) - (SUM_W + 1)'(best[1][0]);
      if (llr > $signed((SUM_W + 1)'(LLR_MAX))) llr = (SUM_W + 1)'(LLR_MAX);
      if (llr < -$signed((SUM_W + 1)'(LLR_MAX))) llr = -$signed((SUM_W + 1)'(LLR_MAX));
      out.valid  <= keep_q;
      out.le_row <= keep_q ? CFG.LLR_W'(llr) : '0;
    end
  end

`ifndef SYNTHESIS
  function automatic bit sums_in_range(sum_t [STATES-1:0] sums);
    for (int state = 0; state < STATES; state++) begin
      if (sums[state] > $signed(SUM_W'(COMB_MAX)) || sums[state] < -$signed(SUM_W'(COMB_MAX))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_combine_spread :
  assert property (@(posedge clk) disable iff (!rst_n) keep_q |-> sums_in_range(sum_q));
`endif

endmodule
