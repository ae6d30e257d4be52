// Row add-compare-select

module sol_row_acs #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter bit BACKWARD = 1'b0,
    localparam int unsigned MEM = CFG.ISI_MEM,
    localparam int unsigned STATES = 2 ** MEM,
    localparam int unsigned BRANCHES = 2 * STATES,
    localparam int unsigned AP_MAX = 2 ** CFG.LLR_W,
    localparam int unsigned CH_MAX = 2 ** (CFG.LLR_W + 2) - 1,
    localparam int unsigned BM_MAX = CH_MAX + AP_MAX,
    localparam int unsigned BM_W = $clog2(BM_MAX + 1),
    localparam int unsigned PM_W = $clog2(2 * MEM * BM_MAX + 1) + 1
) (
    input  logic [  STATES-1:0][PM_W-1:0] metric,
    input  logic [BRANCHES-1:0][BM_W-1:0] lambda,
    output logic [  STATES-1:0][PM_W-1:0] next
);

  // Select the smaller candidate through the wrapped difference
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      logic [PM_W-1:0] cand0;
      logic [PM_W-1:0] cand1;
      logic [PM_W-1:0] diff;
      if (BACKWARD) begin
        cand0 = PM_W'(lambda[2*s]) + metric[(2*s)%STATES];
        cand1 = PM_W'(lambda[2*s+1]) + metric[(2*s+1)%STATES];
      end else begin
        cand0 = metric[s/2] + PM_W'(lambda[2*(s/2)+s%2]);
        cand1 = metric[s/2+STATES/2] + PM_W'(lambda[2*(s/2+STATES/2)+s%2]);
      end
      diff = cand0 - cand1;
      next[s] = (!diff[PM_W-1] && diff != '0) ? cand1 : cand0;
    end
  end

endmodule
