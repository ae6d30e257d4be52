// Tentative decision slicer

module sol_itr_slicer
  import sol_pkg::*;
#(
    // The unit does not depend on the build, but takes CFG like every other unit
    // verilator lint_off UNUSEDPARAM
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned SIDE_W = 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [           2:0]                     count,
    input  logic [     LANES-1:0][       Y_W-1:0]     y,
    input  logic [     LANES-1:0]                     erase,
    input  logic [     LANES-1:0]                     aided,
    input  logic [     LANES-1:0]                     known,
    input  logic [     LANES-1:0][    SIDE_W-1:0]     side,
    input  logic                                      tracked,
    input  logic [  NOM_TAPS-1:0][GPR_COEF_W-1:0]     nominal,
    output logic [           2:0]                     out_count,
    output logic [     LANES-1:0][       Y_W-1:0]     out_y,
    output logic [     LANES-1:0]                     out_dec,
    output logic [     LANES-1:0]                     out_erase,
    output logic [     LANES-1:0][    SIDE_W-1:0]     out_side,
    output logic [     LANES-1:0]                     out_valid_err,
    output logic [     LANES-1:0][     ERR_W-1:0]     out_err,
    output logic [     LANES-1:0][       Y_W-1:0]     out_level
);

  localparam int unsigned LEVEL_W = Y_W + 3;

  typedef logic signed [Y_W-1:0] y_t;

  // Signed tap for a symbol
  function automatic logic signed [LEVEL_W-1:0] tap_term(logic signed [LEVEL_W-1:0] tap,
                                                         logic symbol);
    return symbol ? tap : -tap;
  endfunction

  // history[0] is the symbol before the pending bit and history[1] the one before that
  logic [1:0]        history;
  y_t                pending_y;
  logic              pending_erase;
  logic [SIDE_W-1:0] pending_side;

  // known_history[0] is the known symbol of the pending bit, [1] and [2] those of the two before
  logic [2:0]        known_history;

  // Slice every lane for all four histories ahead of the decision chain
  logic [LANES-1:0][3:0] candidate;

  always_comb begin
    y_t                        previous_y;
    logic signed [LEVEL_W-1:0] h1;
    logic signed [LEVEL_W-1:0] h2;
    logic signed [LEVEL_W-1:0] slice;
    h1 = LEVEL_W'($signed(nominal[1]));
    h2 = LEVEL_W'($signed(nominal[2]));
    previous_y = pending_y;
    for (int i = 0; i < LANES; i++) begin
      for (int guess = 0; guess < 4; guess++) begin
        slice = LEVEL_W'($signed(y[i])) + LEVEL_W'(previous_y) - tap_term(h1 + h2, guess[0]) -
            tap_term(h2, guess[1]);
        candidate[i][guess] = slice >= 0;
      end
      previous_y = y[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history       <= '0;
      known_history <= '0;
      pending_y     <= '0;
      pending_erase <= 1'b0;
      pending_side  <= '0;
      out_count     <= '0;
      out_y         <= '0;
      out_dec       <= '0;
      out_erase     <= '0;
      out_side      <= '0;
      out_valid_err <= '0;
      out_err       <= '0;
      out_level     <= '0;
    end else begin
      logic        [        1:0] past;
      logic        [        2:0] known_past;
      y_t                        held_y;
      logic                      held_erase;
      logic        [SIDE_W-1:0]  held_side;
      logic signed [LEVEL_W-1:0] level;
      logic signed [LEVEL_W-1:0] error;
      logic                      decision;
      logic signed [LEVEL_W-1:0] h0;
      logic signed [LEVEL_W-1:0] h1;
      logic signed [LEVEL_W-1:0] h2;
      h0 = LEVEL_W'($signed(nominal[0]));
      h1 = LEVEL_W'($signed(nominal[1]));
      h2 = LEVEL_W'($signed(nominal[2]));
      past = history;
      known_past = known_history;
      held_y = pending_y;
      held_erase = pending_erase;
      held_side = pending_side;
      out_count <= count;
      out_y <= '0;
      out_dec <= '0;
      out_erase <= '0;
      out_side <= '0;
      out_valid_err <= '0;
      out_err <= '0;
      out_level <= '0;
      for (int i = 0; i < LANES; i++) begin
        if (3'(i) < count) begin
          // Decide the pending bit from its sample and this one, or from the known symbols
          if (aided[i]) begin
            past[0]  = known_past[1];
            past[1]  = known_past[2];
            decision = known_past[0];
          end else begin
            decision = candidate[i][past];
          end

          // Level and error of the pending bit
          level = tap_term(h0, decision) + tap_term(h1, past[0]) + tap_term(h2, past[1]);
          if (level > 2 ** (Y_W - 1) - 1) level = LEVEL_W'(2 ** (Y_W - 1) - 1);
          else if (level < -(2 ** (Y_W - 1))) level = LEVEL_W'(-(2 ** (Y_W - 1)));
          error = LEVEL_W'(held_y) - level;
          if (error > 2 ** (ERR_W - 1) - 1) error = LEVEL_W'(2 ** (ERR_W - 1) - 1);
          else if (error < -(2 ** (ERR_W - 1))) error = LEVEL_W'(-(2 ** (ERR_W - 1)));

          // Send the pending bit in this lane
          out_y[i] <= held_y;
          out_dec[i] <= decision;
          out_erase[i] <= held_erase;
          out_side[i] <= held_side;
          out_valid_err[i] <= tracked && !held_erase;
          out_err[i] <= ERR_W'(error);
          out_level[i] <= Y_W'(level);

          // Shift the histories and hold this bit
          past = {past[0], decision};
          known_past = {known_past[1:0], known[i]};
          held_y = y[i];
          held_erase = erase[i];
          held_side = side[i];
        end
      end
      history       <= past;
      known_history <= known_past;
      pending_y     <= held_y;
      pending_erase <= held_erase;
      pending_side  <= held_side;
    end
  end

endmodule
