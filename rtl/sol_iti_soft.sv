// Soft symbol table

module sol_iti_soft #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    localparam int unsigned LLR_IN_W = CFG.LLR_W + 1,
    localparam int unsigned SOFT_W = 6
) (
    input  logic signed [LLR_IN_W-1:0] llr,
    output logic signed [  SOFT_W-1:0] symbol
);

  localparam int unsigned MAG_W = LLR_IN_W + 1;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned INDEX_MAX = (1 << INDEX_W) - 1;
  localparam int unsigned QUARTER_SHIFT = 6;
  localparam int unsigned TABLE_LAST = 16;
  localparam logic [SOFT_W-1:0] SOFT_ONE = 6'd16;

  // Entries 0 to 16 of floor(16 tanh(i / 8) + 1/2), printed by dv/unit/col/model.py
  localparam logic [TABLE_LAST:0][SOFT_W-1:0] TANH_TABLE = {
    6'd15,
    6'd15,
    6'd15,
    6'd15,
    6'd14,
    6'd14,
    6'd14,
    6'd13,
    6'd12,
    6'd11,
    6'd10,
    6'd9,
    6'd7,
    6'd6,
    6'd4,
    6'd2,
    6'd0
  };

  logic [  MAG_W-1:0] magnitude;
  logic [  MAG_W-1:0] quarters;
  logic [INDEX_W-1:0] index;
  logic [ SOFT_W-1:0] level;

  // Take the magnitude in quarter log units
  assign magnitude = llr[LLR_IN_W-1] ? MAG_W'(-$signed(
      {llr[LLR_IN_W-1], llr}
  )) : MAG_W'({1'b0, llr});

  if (CFG.LLR_W <= QUARTER_SHIFT) begin : g_scale_up
    assign quarters = magnitude << (QUARTER_SHIFT - CFG.LLR_W);
  end else begin : g_scale_down
    localparam int unsigned DROP = CFG.LLR_W - QUARTER_SHIFT;
    assign quarters = (magnitude + MAG_W'(1 << (DROP - 1))) >> DROP;
  end

  assign index = (quarters > MAG_W'(INDEX_MAX)) ? INDEX_W'(INDEX_MAX) : quarters[INDEX_W-1:0];

  // Look up and restore the sign
  always_comb begin
    level  = (index > INDEX_W'(TABLE_LAST)) ? SOFT_ONE : TANH_TABLE[index];
    symbol = llr[LLR_IN_W-1] ? -$signed(level) : $signed(level);
  end

endmodule
