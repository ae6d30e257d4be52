// ITI tap adaptation

module sol_iti_adapt #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type iti_set_t = sol_pkg::sol_iti_set_t,
    localparam int unsigned NEIGHBORS = sol_pkg::NEIGHBORS,
    localparam int unsigned TAPS = sol_pkg::ITI_TAPS,
    localparam int unsigned COEF_W = sol_pkg::ITI_COEF_W,
    localparam int unsigned PRODUCT_W = 15,
    parameter type iti_taps_t = logic [NEIGHBORS-1:0][TAPS-1:0][COEF_W-1:0]
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               pass_start,
    input  logic                                               first_pass,
    input  logic                                               tail_start,
    input  iti_set_t                                           settings,
    input  iti_taps_t                                          desc_taps,
    input  logic                                               desc_select,
    input  logic      [NEIGHBORS-1:0][TAPS-1:0][PRODUCT_W-1:0] product        [CFG.WINDOWS],
    output iti_taps_t                                          pass_taps,
    output iti_set_t                                           taps_used,
    output iti_taps_t                                          taps_next,
    output logic                                               taps_next_valid
);

  localparam int unsigned WINDOWS = CFG.WINDOWS;
  localparam int unsigned LEVELS = $clog2(WINDOWS);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned TREE_W = PRODUCT_W + LEVELS;
  localparam int unsigned ACC_W = PRODUCT_W + sol_pkg::POS_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SHIFT_BASE = 8;
  localparam int unsigned STEP_W = COEF_W + 2;
  localparam int unsigned SUM_W = STEP_W + 1;

  // Products leave the lanes six clocks after their row port entry
  localparam int unsigned PRODUCT_LAT = 6;
  localparam int unsigned ALIGN = PRODUCT_LAT + LEVELS;

  localparam logic signed [SUM_W-1:0] COEF_MAX = SUM_W'((1 <<< (COEF_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] COEF_MIN = SUM_W'(-(1 <<< (COEF_W - 1)));
  localparam logic signed [ACC_W-1:0] STEP_MAX = ACC_W'((1 <<< (STEP_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] STEP_MIN = ACC_W'(-(1 <<< (STEP_W - 1)));

  iti_taps_t running;
  logic [3:0] shift_q;
  logic freeze_q;
  logic first_q;
  logic [ALIGN-1:0] start_line;
  logic [ALIGN-1:0] tail_line;
  logic start_aligned;
  logic tail_aligned;
  logic scale_valid;
  logic step_valid;
  logic [SHIFT_W-1:0] scale_shift;
  iti_taps_t tap_new;

  // Load the pass taps at the stream start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_taps <= '0;
      shift_q   <= '0;
      freeze_q  <= 1'b0;
      first_q   <= 1'b0;
    end else if (pass_start) begin
      if (first_pass) begin
        pass_taps <= settings.load ? settings.taps : running;
      end else begin
        pass_taps <= desc_select ? desc_taps : running;
      end
      shift_q  <= settings.shift;
      freeze_q <= settings.freeze;
      first_q  <= first_pass;
    end
  end

  always_comb begin
    taps_used = '0;
    taps_used.taps = pass_taps;
    taps_used.shift = shift_q;
    taps_used.freeze = freeze_q;
  end

  // Align pass marks with the tree output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_line  <= '0;
      tail_line   <= '0;
      scale_valid <= 1'b0;
      step_valid  <= 1'b0;
    end else begin
      start_line  <= {start_line[ALIGN-2:0], pass_start};
      tail_line   <= {tail_line[ALIGN-2:0], tail_start};
      scale_valid <= tail_aligned;
      step_valid  <= scale_valid;
    end
  end

  assign start_aligned = start_line[ALIGN-1];
  assign tail_aligned  = tail_line[ALIGN-1];
  assign scale_shift   = SHIFT_W'(SHIFT_BASE - 1) + SHIFT_W'(shift_q);

  for (genvar n = 0; n < NEIGHBORS; n++) begin : g_neighbor
    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      logic signed [TREE_W-1:0] node[1:2*LEAVES-1];
      logic signed [ACC_W-1:0] acc;
      logic signed [ACC_W-1:0] scaled;
      logic signed [ACC_W-1:0] rounded;
      logic signed [STEP_W-1:0] step;
      logic signed [SUM_W-1:0] sum;

      // Fill the leaves, padding to a power of two
      for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
        if (i < WINDOWS) begin : g_lane
          assign node[LEAVES+i] = TREE_W'($signed(product[i][n][k]));
        end else begin : g_pad
          assign node[LEAVES+i] = '0;
        end
      end

      // Add one tree level per clock
      for (genvar i = 1; i < LEAVES; i++) begin : g_node
        always_ff @(posedge clk) begin
          node[i] <= node[2*i] + node[2*i+1];
        end
      end

      // Accumulate over the pass
      // Select the start after the adder to keep its wide fanout off the front of the carry chain.
      always_ff @(posedge clk) begin
        acc <= start_aligned ? ACC_W'(node[1]) : acc + ACC_W'(node[1]);
      end

      // Round by halves in two steps
      assign rounded = (scaled + ACC_W'(1)) >>> 1;

      always_ff @(posedge clk) begin
        if (tail_aligned) begin
          scaled <= acc >>> scale_shift;
        end
        if (scale_valid) begin
          if (rounded > STEP_MAX) begin
            step <= STEP_MAX[STEP_W-1:0];
          end else if (rounded < STEP_MIN) begin
            step <= STEP_MIN[STEP_W-1:0];
          end else begin
            step <= rounded[STEP_W-1:0];
          end
        end
      end

      // Saturate the updated tap
      assign sum = SUM_W'($signed(pass_taps[n][k])) + SUM_W'(step);

      always_comb begin
        if (first_q || freeze_q) begin
          tap_new[n][k] = pass_taps[n][k];
        end else if (sum > COEF_MAX) begin
          tap_new[n][k] = COEF_MAX[COEF_W-1:0];
        end else if (sum < COEF_MIN) begin
          tap_new[n][k] = COEF_MIN[COEF_W-1:0];
        end else begin
          tap_new[n][k] = sum[COEF_W-1:0];
        end
      end
    end
  end

  // Write back the running set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= '0;
      taps_next <= '0;
      taps_next_valid <= 1'b0;
    end else begin
      taps_next_valid <= step_valid;
      if (step_valid) begin
        running   <= tap_new;
        taps_next <= tap_new;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_after_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_start |-> !(|tail_line) && !scale_valid && !step_valid)
  else $error("sol_iti_adapt: pass started before the previous update was written");

  a_update_once :
  assert property (@(posedge clk) disable iff (!rst_n) taps_next_valid |-> !step_valid)
  else $error("sol_iti_adapt: two updates in successive clocks");
`endif

endmodule
