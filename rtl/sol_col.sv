// Column stage

module sol_col #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type lane_rd_t = sol_pkg::sol_lane_rd_t,
    parameter type row_out_t = sol_pkg::sol_row_out_t,
    parameter type iti_set_t = sol_pkg::sol_iti_set_t,
    parameter type wb_t = sol_pkg::sol_wb_t
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  row_out_t                                            row_out  [CFG.TRACKS][CFG.WINDOWS],
    input  lane_rd_t                                            rd_late  [CFG.TRACKS][CFG.WINDOWS],
    input  logic     [CFG.ISI_MEM-1:0][sol_pkg::GPR_COEF_W-1:0] target   [CFG.TRACKS],
    input  iti_set_t                                            taps     [CFG.TRACKS],
    input  logic     [            7:0]                          llr_scale,
    input  logic     [CFG.ISI_MEM-1:0]                          start,
    output wb_t                                                 wb       [CFG.TRACKS][CFG.WINDOWS]
);

  localparam int unsigned TRACKS = CFG.TRACKS;
  localparam int unsigned WINDOWS = CFG.WINDOWS;
  localparam int unsigned COMBOS = 8;
  localparam int unsigned ENERGY_W = 26;

  logic [ENERGY_W-1:0] energy[TRACKS][COMBOS];

  // Compute the expected levels once
  sol_col_level #(
      .CFG(CFG),
      .iti_set_t(iti_set_t)
  ) u_level (
      .clk      (clk),
      .taps     (taps),
      .llr_scale(llr_scale),
      .energy   (energy)
  );

  // Detect each lane
  for (genvar w = 0; w < WINDOWS; w++) begin : g_lane
    row_out_t lane_row_out[TRACKS];
    lane_rd_t lane_rd_late[TRACKS];
    wb_t lane_wb[TRACKS];

    for (genvar t = 0; t < TRACKS; t++) begin : g_track
      assign lane_row_out[t] = row_out[t][w];
      assign lane_rd_late[t] = rd_late[t][w];
      assign wb[t][w] = lane_wb[t];
    end

    sol_col_lane #(
        .CFG(CFG),
        .lane_rd_t(lane_rd_t),
        .row_out_t(row_out_t),
        .iti_set_t(iti_set_t),
        .wb_t(wb_t),
        .FIRST_LANE(w == 0)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .row_out  (lane_row_out),
        .rd_late  (lane_rd_late),
        .target   (target),
        .taps     (taps),
        .llr_scale(llr_scale),
        .start    (start),
        .energy   (energy),
        .wb       (lane_wb)
    );
  end

`ifndef SYNTHESIS
  logic in_stream;

  assign in_stream = rd_late[0][0].valid && !rd_late[0][0].tail;

  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      in_stream
  ) && in_stream |-> $stable(
      start
  ))
  else $error("sol_col: start state changed inside a pass");
`endif

endmodule
