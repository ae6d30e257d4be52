// Row branch metrics

module sol_row_bm #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    localparam int unsigned MEM = CFG.ISI_MEM,
    localparam int unsigned STATES = 2 ** MEM,
    localparam int unsigned BRANCHES = 2 * STATES,
    localparam int unsigned TARGET_ONE = 32,
    localparam int unsigned SCALE_W = 8,
    localparam int unsigned BM_SHIFT = 12,
    localparam int unsigned SAMPLE_MAX = 2 ** (sol_pkg::EQ_W - 1),
    localparam int unsigned IDEAL_MAX = TARGET_ONE + MEM * 2 ** (sol_pkg::GPR_COEF_W - 1),
    localparam int unsigned SCALE_MAX = 2 ** SCALE_W - 1,
    localparam int unsigned LEAD_TAPS = MEM / 2,
    localparam int unsigned LEAD_SUMS = 2 ** LEAD_TAPS,
    localparam int unsigned TRAIL_SUMS = 2 ** (MEM - LEAD_TAPS - 1),
    localparam int unsigned COEF_W = $clog2(SCALE_MAX * IDEAL_MAX + 1) + 1,
    localparam int unsigned TOTAL_W = $clog2(
        SCALE_MAX * (SAMPLE_MAX + IDEAL_MAX) ** 2 + 2 ** (BM_SHIFT - 1) + 1
    ),
    localparam int unsigned AP_MAX = 2 ** CFG.LLR_W,
    localparam int unsigned CH_MAX = 2 ** (CFG.LLR_W + 2) - 1,
    localparam int unsigned BM_MAX = CH_MAX + AP_MAX,
    localparam int unsigned BM_W = $clog2(BM_MAX + 1)
) (
    input  logic                                                  clk,
    input  logic [sol_pkg::EQ_W-1:0]                              z,
    input  logic                                                  erase,
    input  logic                                                  void_pos,
    input  logic [      CFG.LLR_W:0]                              apriori,
    input  logic                                                  bank,
    input  logic [              1:0][ LEAD_SUMS-1:0][ COEF_W-1:0] lead_coef,
    input  logic [              1:0][TRAIL_SUMS-1:0][ COEF_W-1:0] trail_coef,
    input  logic [              1:0][   SCALE_W-1:0]              scale,
    input  logic [              1:0][    STATES-1:0][TOTAL_W-1:0] offset,
    output logic [     BRANCHES-1:0][      BM_W-1:0]              lambda
);

  localparam int unsigned CROSS_W = $clog2(SCALE_MAX * IDEAL_MAX * SAMPLE_MAX + 1) + 1;
  localparam int unsigned SQUARE_W = 2 * sol_pkg::EQ_W - 1;
  localparam int unsigned ENERGY_W = SQUARE_W + SCALE_W;
  localparam int unsigned CH_W = CFG.LLR_W + 2;
  localparam int unsigned AP_W = CFG.LLR_W + 1;

  logic [LEAD_SUMS-1:0][CROSS_W-1:0] lead_q;
  logic [TRAIL_SUMS-1:0][CROSS_W-1:0] trail_q;
  logic [SQUARE_W-1:0] square_q;
  logic [1:0][AP_W-1:0] cost_q;
  logic bank_q;
  logic erase_q;
  logic void_q;

  logic [STATES-1:0][CROSS_W-1:0] cross_q;
  logic [ENERGY_W-1:0] energy_q;
  logic [1:0][AP_W-1:0] cost2_q;
  logic bank2_q;
  logic erase2_q;
  logic void2_q;

  // Multiply the sample by the scaled tap sums and by itself
  always_ff @(posedge clk) begin
    logic signed [CROSS_W-1:0] sample;
    logic signed [ SQUARE_W:0] narrow;
    sample = CROSS_W'($signed(z));
    narrow = (SQUARE_W + 1)'($signed(z));
    for (int u = 0; u < LEAD_SUMS; u++) begin
      lead_q[u] <= sample * CROSS_W'($signed(lead_coef[bank][u]));
    end
    for (int w = 0; w < TRAIL_SUMS; w++) begin
      trail_q[w] <= sample * CROSS_W'($signed(trail_coef[bank][w]));
    end
    square_q <= SQUARE_W'(narrow * narrow);
    bank_q <= bank;
    erase_q <= erase;
    void_q <= void_pos;

    // Charge the a-priori magnitude to the opposed hypothesis
    cost_q[0] <= $signed(apriori) > 0 ? apriori : '0;
    cost_q[1] <= $signed(apriori) < 0 ? -apriori : '0;
  end

  // Scale the sample energy and add up each state's cross term
  always_ff @(posedge clk) begin
    energy_q <= ENERGY_W'(square_q) * ENERGY_W'(scale[bank_q]);
    for (int p = 0; p < STATES; p++) begin
      int unsigned lead;
      int unsigned trail;
      lead  = p % LEAD_SUMS;
      trail = p / LEAD_SUMS;
      if (trail >= TRAIL_SUMS) cross_q[p] <= lead_q[lead] + trail_q[trail-TRAIL_SUMS];
      else cross_q[p] <= lead_q[lead] - trail_q[TRAIL_SUMS-1-trail];
    end
    cost2_q  <= cost_q;
    bank2_q  <= bank_q;
    erase2_q <= erase_q;
    void2_q  <= void_q;
  end

  // Complete each distance, saturate and add the a-priori cost
  // The exact sum is never negative and fits in TOTAL_W bits, so the wrapped sum equals it.
  always_ff @(posedge clk) begin
    for (int k = 0; k < BRANCHES; k++) begin
      int unsigned pair;
      logic [TOTAL_W-1:0] twice_cross;
      // The bits below the shift only carry into the kept bits.
      // verilator lint_off UNUSEDSIGNAL
      logic [TOTAL_W-1:0] total;
      // verilator lint_on UNUSEDSIGNAL
      logic [CH_W-1:0] channel;
      pair = (k % 2 == 1) ? k / 2 : STATES - 1 - k / 2;
      twice_cross = TOTAL_W'($signed(cross_q[pair])) << 1;
      if (k % 2 == 1) total = TOTAL_W'(energy_q) + offset[bank2_q][pair] - twice_cross;
      else total = TOTAL_W'(energy_q) + offset[bank2_q][pair] + twice_cross;
      if (total[TOTAL_W-1:BM_SHIFT+CH_W] != '0) channel = CH_W'(CH_MAX);
      else channel = total[BM_SHIFT+CH_W-1:BM_SHIFT];
      if (erase2_q) channel = '0;
      if (void2_q) lambda[k] <= '0;
      else lambda[k] <= BM_W'(channel) + BM_W'(cost2_q[k%2]);
    end
  end

endmodule
