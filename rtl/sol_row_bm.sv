// Row branch metrics

module sol_row_bm #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    localparam int unsigned MEM = CFG.ISI_MEM,
    localparam int unsigned BRANCHES = 2 ** (MEM + 1),
    localparam int unsigned TARGET_ONE = 32,
    localparam int unsigned IDEAL_W = $clog2(
        TARGET_ONE + MEM * 2 ** (sol_pkg::GPR_COEF_W - 1) + 1
    ) + 1,
    localparam int unsigned AP_MAX = 2 ** CFG.LLR_W,
    localparam int unsigned CH_MAX = 2 ** (CFG.LLR_W + 2) - 1,
    localparam int unsigned BM_MAX = CH_MAX + AP_MAX,
    localparam int unsigned BM_W = $clog2(BM_MAX + 1)
) (
    input  logic                                                clk,
    input  logic [sol_pkg::EQ_W-1:0]                            z,
    input  logic                                                erase,
    input  logic                                                void_pos,
    input  logic [      CFG.LLR_W:0]                            apriori,
    input  logic                                                bank,
    input  logic [              1:0][BRANCHES-1:0][IDEAL_W-1:0] ideal,
    input  logic [              1:0][         7:0]              scale,
    output logic [     BRANCHES-1:0][    BM_W-1:0]              lambda
);

  localparam int unsigned DIFF_W = ((IDEAL_W > sol_pkg::EQ_W) ? IDEAL_W : sol_pkg::EQ_W) + 1;
  localparam int unsigned MAG_W = DIFF_W - 1;
  localparam int unsigned SQ_W = 2 * MAG_W;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned BM_SHIFT = 12;
  localparam int unsigned PROD_W = SQ_W + SCALE_W + 1;
  localparam int unsigned AP_W = CFG.LLR_W + 1;
  localparam logic [PROD_W-1:0] ROUND = PROD_W'(2 ** (BM_SHIFT - 1));
  localparam logic [PROD_W-BM_SHIFT-1:0] CH_LIMIT = (PROD_W - BM_SHIFT)'(CH_MAX);

  logic [BRANCHES-1:0][SQ_W-1:0] square_q;
  logic [SCALE_W-1:0] scale_q;
  logic [1:0][AP_W-1:0] cost_q;
  logic erase_q;
  logic void_q;

  logic [BRANCHES-1:0][PROD_W-1:0] product_q;
  logic [1:0][AP_W-1:0] cost2_q;
  logic erase2_q;
  logic void2_q;

  // Square the distance to every ideal sample
  always_ff @(posedge clk) begin
    for (int k = 0; k < BRANCHES; k++) begin
      logic signed [DIFF_W-1:0] diff;
      logic signed [  SQ_W-1:0] square;
      diff   = DIFF_W'($signed(z)) - DIFF_W'($signed(ideal[bank][k]));
      square = diff * diff;
      square_q[k] <= square;
    end
    scale_q <= scale[bank];
    erase_q <= erase;
    void_q <= void_pos;

    // Charge the a-priori magnitude to the opposed hypothesis
    cost_q[0] <= $signed(apriori) > 0 ? apriori : '0;
    cost_q[1] <= $signed(apriori) < 0 ? -apriori : '0;
  end

  // Scale and add the rounding half
  always_ff @(posedge clk) begin
    for (int k = 0; k < BRANCHES; k++) begin
      product_q[k] <= PROD_W'(square_q[k]) * PROD_W'(scale_q) + ROUND;
    end
    cost2_q  <= cost_q;
    erase2_q <= erase_q;
    void2_q  <= void_q;
  end

  // Saturate and add the a-priori cost
  always_ff @(posedge clk) begin
    for (int k = 0; k < BRANCHES; k++) begin
      logic [PROD_W-BM_SHIFT-1:0] channel;
      channel = product_q[k][PROD_W-1:BM_SHIFT];
      if (channel > CH_LIMIT) channel = CH_LIMIT;
      if (erase2_q) channel = '0;
      if (void2_q) lambda[k] <= '0;
      else lambda[k] <= BM_W'(channel) + BM_W'(cost2_q[k%2]);
    end
  end

endmodule
