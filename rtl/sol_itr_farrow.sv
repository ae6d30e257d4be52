// Cubic Farrow interpolator lane

module sol_itr_farrow #(
    parameter int unsigned X_W  = sol_pkg::FE_W,
    parameter int unsigned MU_W = 8,
    parameter int unsigned Y_W  = sol_pkg::Y_W
) (
    input  logic                   clk,
    input  logic signed [ X_W-1:0] x  [4],
    input  logic        [MU_W-1:0] mu,
    output logic signed [ Y_W-1:0] y
);

  localparam int unsigned V_W = X_W + 4;
  localparam int unsigned T1_W = V_W + 1;
  localparam int unsigned T2_W = V_W + 2;
  localparam int unsigned SIXTH = 2731;
  localparam int unsigned SIXTH_SHIFT = 6;
  localparam int unsigned MU6_W = 14;
  localparam int unsigned LAST_SHIFT = 16;
  localparam int unsigned PROD_W = T2_W + MU6_W + 1;

  typedef logic signed [V_W-1:0] v_t;

  // Farrow coefficients, six times scaled
  v_t                      v1;
  v_t                      v2;
  v_t                      v3;
  logic signed [  X_W-1:0] x0_v;
  logic        [ MU_W-1:0] mu_v;
  logic        [MU6_W-1:0] mu6_v;

  always_ff @(posedge clk) begin
    v_t xm1;
    v_t xp0;
    v_t xp1;
    v_t xp2;
    xm1 = v_t'(x[0]);
    xp0 = v_t'(x[1]);
    xp1 = v_t'(x[2]);
    xp2 = v_t'(x[3]);
    v3    <= -xm1 + 3 * xp0 - 3 * xp1 + xp2;
    v2    <= 3 * xm1 - 6 * xp0 + 3 * xp1;
    v1    <= -2 * xm1 - 3 * xp0 + 6 * xp1 - xp2;
    x0_v  <= x[1];
    mu_v  <= mu;
    mu6_v <= MU6_W'((32'(mu) * SIXTH + (1 << (SIXTH_SHIFT - 1))) >> SIXTH_SHIFT);
  end

  // Horner step one
  logic signed [ T1_W-1:0] t1;
  v_t                      v1_h;
  logic signed [  X_W-1:0] x0_h;
  logic        [ MU_W-1:0] mu_h;
  logic        [MU6_W-1:0] mu6_h;

  always_ff @(posedge clk) begin
    logic signed [V_W+MU_W:0] product;
    product = (V_W + MU_W + 1)'(v3) * (V_W + MU_W + 1)'({1'b0, mu_v});
    t1    <= T1_W'(v2) + T1_W'((product + (V_W + MU_W + 1)'(1 << (MU_W - 1))) >>> MU_W);
    v1_h  <= v1;
    x0_h  <= x0_v;
    mu_h  <= mu_v;
    mu6_h <= mu6_v;
  end

  // Horner step two
  logic signed [ T2_W-1:0] t2;
  logic signed [  X_W-1:0] x0_t;
  logic        [MU6_W-1:0] mu6_t;

  always_ff @(posedge clk) begin
    logic signed [T1_W+MU_W:0] product;
    product = (T1_W + MU_W + 1)'(t1) * (T1_W + MU_W + 1)'({1'b0, mu_h});
    t2    <= T2_W'(v1_h) + T2_W'((product + (T1_W + MU_W + 1)'(1 << (MU_W - 1))) >>> MU_W);
    x0_t  <= x0_h;
    mu6_t <= mu6_h;
  end

  // Last step with the factor of one sixth
  always_ff @(posedge clk) begin
    logic signed [PROD_W-1:0] product;
    logic signed [PROD_W-1:0] sum;
    product = PROD_W'(t2) * PROD_W'({1'b0, mu6_t});
    sum = PROD_W'(x0_t) + ((product + PROD_W'(1 << (LAST_SHIFT - 1))) >>> LAST_SHIFT);
    if (sum > 2 ** (Y_W - 1) - 1) y <= Y_W'(2 ** (Y_W - 1) - 1);
    else if (sum < -(2 ** (Y_W - 1))) y <= Y_W'(-(2 ** (Y_W - 1)));
    else y <= Y_W'(sum);
  end

endmodule
