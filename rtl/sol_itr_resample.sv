// Four-lane cubic resampler

module sol_itr_resample
  import sol_pkg::*;
#(
    parameter type in_t = sol_pkg::sol_fe_out_t,
    parameter int unsigned BASE_W = 2,
    parameter int unsigned MU_W = 8
) (
    input  logic                             clk,
    // Only the last sample of the oldest block and the first two of the newest are read
    // verilator lint_off UNUSEDSIGNAL
    input  in_t                              in_q,
    input  in_t                              in_q2,
    input  in_t                              in_q3,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [               2:0]        count,
    input  logic [LANES-1:0][BASE_W-1:0]     base,
    input  logic [LANES-1:0][  MU_W-1:0]     mu,
    output logic [LANES-1:0]                 erase,
    output logic signed     [   Y_W-1:0]     y       [LANES]
);

  localparam int unsigned WINDOW = LANES + 3;

  typedef logic signed [FE_W-1:0] x_t;

  // Sample window of the block, one sample before it and two after
  x_t                taps        [LANES][4];
  x_t                window      [WINDOW];
  logic [WINDOW-1:0] window_erase;

  always_comb begin
    window[0] = $signed(in_q3.x[LANES-1]);
    window_erase[0] = in_q3.erase[LANES-1];
    for (int j = 0; j < LANES; j++) begin
      window[j+1] = $signed(in_q2.x[j]);
      window_erase[j+1] = in_q2.erase[j];
    end
    window[LANES+1] = $signed(in_q.x[0]);
    window[LANES+2] = $signed(in_q.x[1]);
    window_erase[LANES+1] = in_q.erase[0];
    window_erase[LANES+2] = in_q.erase[1];
    for (int i = 0; i < LANES; i++) begin
      for (int k = 0; k < 4; k++) taps[i][k] = window[int'(base[i])+k];
      erase[i] = 3'(i) < count && window_erase[int'(base[i])+:4] != '0;
    end
  end

  // Interpolators
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    sol_itr_farrow #(
        .X_W (FE_W),
        .MU_W(MU_W),
        .Y_W (Y_W)
    ) u_farrow (
        .clk(clk),
        .x  (taps[i]),
        .mu (mu[i]),
        .y  (y[i])
    );
  end

endmodule
