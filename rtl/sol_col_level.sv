// Column stage expected levels

module sol_col_level #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type iti_set_t = sol_pkg::sol_iti_set_t,
    localparam int unsigned COMBOS = 8,
    localparam int unsigned ENERGY_W = 26
) (
    input logic clk,
    // Only the centre taps couple the column hypotheses
    // verilator lint_off UNUSEDSIGNAL
    input iti_set_t taps[CFG.TRACKS],
    // verilator lint_on UNUSEDSIGNAL
    input logic [7:0] llr_scale,
    output logic [ENERGY_W-1:0] energy[CFG.TRACKS][COMBOS]
);

  localparam int unsigned TRACKS = CFG.TRACKS;
  localparam int unsigned LEVEL_W = 10;
  localparam int unsigned SQUARE_W = 2 * LEVEL_W - 2;
  localparam int unsigned TAP_CENTER = 2;
  localparam int unsigned LEFT = 0;
  localparam int unsigned RIGHT = 1;

  // Main tap in quarter sample LSBs
  localparam logic signed [LEVEL_W-1:0] MAIN_LEVEL = LEVEL_W'(4 * 32);

  // Combination bits: 0 is the left neighbour, 1 the track itself, 2 the right neighbour
  localparam int unsigned BIT_LEFT = 0;
  localparam int unsigned BIT_OWN = 1;
  localparam int unsigned BIT_RIGHT = 2;

  for (genvar t = 0; t < TRACKS; t++) begin : g_track
    logic signed [LEVEL_W-1:0] left_tap;
    logic signed [LEVEL_W-1:0] right_tap;

    if (t > 0) begin : g_left
      assign left_tap = LEVEL_W'($signed(taps[t].taps[LEFT][TAP_CENTER]));
    end else begin : g_no_left
      assign left_tap = '0;
    end

    if (t < TRACKS - 1) begin : g_right
      assign right_tap = LEVEL_W'($signed(taps[t].taps[RIGHT][TAP_CENTER]));
    end else begin : g_no_right
      assign right_tap = '0;
    end

    for (genvar v = 0; v < COMBOS; v++) begin : g_combo
      logic signed [LEVEL_W-1:0] level_q;
      logic [SQUARE_W-1:0] square_q;
      localparam bit OWN_ONE = ((v >> BIT_OWN) & 1) == 1;
      localparam bit LEFT_ONE = ((v >> BIT_LEFT) & 1) == 1;
      localparam bit RIGHT_ONE = ((v >> BIT_RIGHT) & 1) == 1;

      // Form the noiseless observation
      always_ff @(posedge clk) begin
        level_q <= (OWN_ONE ? MAIN_LEVEL : -MAIN_LEVEL) +
            (LEFT_ONE ? left_tap : -left_tap) + (RIGHT_ONE ? right_tap : -right_tap);
      end

      // Square and scale
      always_ff @(posedge clk) begin
        square_q <= SQUARE_W'(SQUARE_W'(level_q) * SQUARE_W'(level_q));
        energy[t][v] <= ENERGY_W'(square_q) * ENERGY_W'(llr_scale);
      end
    end
  end

endmodule
