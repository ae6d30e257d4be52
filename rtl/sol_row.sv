// Row detector

module sol_row #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type in_t = sol_pkg::sol_row_in_t,
    parameter type out_t = sol_pkg::sol_row_out_t
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  in_t                                             in        [CFG.WINDOWS],
    input  logic [CFG.ISI_MEM-1:0][sol_pkg::GPR_COEF_W-1:0] target,
    input  logic [            7:0]                          llr_scale,
    input  logic [CFG.ISI_MEM-1:0]                          init_state,
    output out_t                                            out       [CFG.WINDOWS]
);

  localparam int unsigned MEM = CFG.ISI_MEM;
  localparam int unsigned STATES = 2 ** MEM;
  localparam int unsigned TARGET_ONE = 32;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned BM_SHIFT = 12;
  localparam int unsigned SAMPLE_MAX = 2 ** (sol_pkg::EQ_W - 1);
  localparam int unsigned IDEAL_MAX = TARGET_ONE + MEM * 2 ** (sol_pkg::GPR_COEF_W - 1);
  localparam int unsigned IDEAL_W = $clog2(IDEAL_MAX + 1) + 1;
  localparam int unsigned SCALE_MAX = 2 ** SCALE_W - 1;
  localparam int unsigned LEAD_TAPS = MEM / 2;
  localparam int unsigned TRAIL_TAPS = MEM - LEAD_TAPS;
  localparam int unsigned LEAD_SUMS = 2 ** LEAD_TAPS;
  localparam int unsigned TRAIL_SUMS = 2 ** (TRAIL_TAPS - 1);
  localparam int unsigned COEF_W = $clog2(SCALE_MAX * IDEAL_MAX + 1) + 1;
  localparam int unsigned TOTAL_W = $clog2(
      SCALE_MAX * (SAMPLE_MAX + IDEAL_MAX) ** 2 + 2 ** (BM_SHIFT - 1) + 1
  );
  localparam int unsigned IDEAL_SQUARE_W = 2 * IDEAL_W - 2;
  localparam int unsigned PHASE_W = $clog2(sol_pkg::SUB_BLOCK);
  localparam int unsigned LAST_PHASE = sol_pkg::SUB_BLOCK - 1;

  // Frame passes from lane 0's flags
  logic head_seen_q;
  logic in_pass_q;
  logic [PHASE_W-1:0] phase_q;
  logic par_q;
  logic bank_q;
  logic pass_start;
  logic seg;
  logic seg_first;
  logic [PHASE_W-1:0] phase;
  logic bank;

  assign pass_start = in[0].valid && in[0].head && !head_seen_q;
  assign seg = in[0].valid && !in[0].head && !in[0].tail;
  assign seg_first = seg && head_seen_q;
  assign phase = pass_start ? '0 : phase_q;
  assign bank = pass_start ? !bank_q : bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q <= 1'b0;
      in_pass_q <= 1'b0;
      phase_q <= '0;
      par_q <= 1'b0;
      bank_q <= 1'b0;
    end else begin
      head_seen_q <= in[0].valid && in[0].head;
      bank_q <= bank;
      if (in[0].valid) begin
        phase_q   <= phase + 1'b1;
        in_pass_q <= !(in[0].tail && phase == PHASE_W'(LAST_PHASE));
        if (phase == PHASE_W'(LAST_PHASE)) par_q <= !par_q;
      end
    end
  end

  // Capture the pass settings into the next bank
  logic [1:0][SCALE_W-1:0] scale_q;
  logic [1:0][MEM-1:0] init_q;
  logic [1:0][LEAD_SUMS-1:0][COEF_W-1:0] lead_coef_q;
  logic [1:0][TRAIL_SUMS-1:0][COEF_W-1:0] trail_coef_q;
  logic [1:0][STATES-1:0][TOTAL_W-1:0] offset_q;
  logic [LEAD_SUMS-1:0][IDEAL_W-1:0] lead_sum_q;
  logic [TRAIL_SUMS-1:0][IDEAL_W-1:0] trail_sum_q;
  logic [STATES-1:0][IDEAL_W-1:0] ideal_q;
  logic [SCALE_W-1:0] setup_scale_q;
  logic setup_bank_q;

  always_ff @(posedge clk) begin
    if (pass_start) begin
      scale_q[bank] <= llr_scale;
      init_q[bank]  <= init_state;
      setup_scale_q <= llr_scale;
      setup_bank_q  <= bank;

      // Sum the main tap and the leading taps
      for (int u = 0; u < LEAD_SUMS; u++) begin
        logic signed [IDEAL_W-1:0] sum;
        sum = IDEAL_W'(TARGET_ONE);
        for (int i = 1; i <= LEAD_TAPS; i++) begin
          if (((u >> (i - 1)) & 1) == 1) sum += IDEAL_W'($signed(target[i-1]));
          else sum -= IDEAL_W'($signed(target[i-1]));
        end
        lead_sum_q[u] <= sum;
      end

      // Sum the trailing taps with the last one taken positive
      for (int w = 0; w < TRAIL_SUMS; w++) begin
        logic signed [IDEAL_W-1:0] sum;
        sum = IDEAL_W'($signed(target[MEM-1]));
        for (int i = LEAD_TAPS + 1; i < MEM; i++) begin
          if (((w >> (i - LEAD_TAPS - 1)) & 1) == 1) sum += IDEAL_W'($signed(target[i-1]));
          else sum -= IDEAL_W'($signed(target[i-1]));
        end
        trail_sum_q[w] <= sum;
      end

      // Find the ideal sample of the branch into each state with bit 1
      for (int p = 0; p < STATES; p++) begin
        logic signed [IDEAL_W-1:0] ideal;
        ideal = IDEAL_W'(TARGET_ONE);
        for (int i = 1; i <= MEM; i++) begin
          if (((p >> (i - 1)) & 1) == 1) ideal += IDEAL_W'($signed(target[i-1]));
          else ideal -= IDEAL_W'($signed(target[i-1]));
        end
        ideal_q[p] <= ideal;
      end
    end
  end

  // Step through the per-pass products after each first head entry
  logic setup_coef_q;
  logic setup_active_q;
  logic [MEM-1:0] setup_count_q;
  logic [2:1] setup_valid_q;
  logic [2:1][MEM-1:0] setup_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_coef_q   <= 1'b0;
      setup_active_q <= 1'b0;
      setup_count_q  <= '0;
      setup_valid_q  <= '0;
      setup_index_q  <= '0;
    end else begin
      setup_coef_q <= pass_start;
      if (pass_start) begin
        setup_active_q <= 1'b1;
        setup_count_q  <= '0;
      end else if (setup_active_q) begin
        setup_active_q <= setup_count_q != MEM'(STATES - 1);
        setup_count_q  <= setup_count_q + 1'b1;
      end
      setup_valid_q <= {setup_valid_q[1], setup_active_q};
      setup_index_q <= {setup_index_q[1], setup_count_q};
    end
  end

  // Scale the tap sums
  always_ff @(posedge clk) begin
    if (setup_coef_q) begin
      for (int u = 0; u < LEAD_SUMS; u++) begin
        lead_coef_q[setup_bank_q][u] <= COEF_W'($signed(lead_sum_q[u])) * COEF_W'(setup_scale_q);
      end
      for (int w = 0; w < TRAIL_SUMS; w++) begin
        trail_coef_q[setup_bank_q][w] <= COEF_W'($signed(trail_sum_q[w])) * COEF_W'(setup_scale_q);
      end
    end
  end

  // Form each state's scaled ideal energy plus the rounding half, one state per clock
  logic [IDEAL_SQUARE_W-1:0] ideal_square_q;
  logic [TOTAL_W-1:0] ideal_energy_q;

  always_ff @(posedge clk) begin
    logic signed [IDEAL_SQUARE_W-1:0] ideal;
    ideal = IDEAL_SQUARE_W'($signed(ideal_q[setup_count_q]));
    if (setup_active_q) ideal_square_q <= ideal * ideal;
    if (setup_valid_q[1]) ideal_energy_q <= TOTAL_W'(ideal_square_q) * TOTAL_W'(setup_scale_q);
    if (setup_valid_q[2]) begin
      offset_q[setup_bank_q][setup_index_q[2]] <= ideal_energy_q + TOTAL_W'(2 ** (BM_SHIFT - 1));
    end
  end

  // Register the lane inputs. The pass start and phase decode of the port
  // entry would otherwise run on into the warm-up window's sample select and
  // products in the same clock. The combine gives the clock back.
  logic lane_valid_q;
  logic lane_keep_q;
  logic lane_pass_first_q;
  logic lane_seg_first_q;
  logic lane_par_q;
  logic lane_bank_q;
  logic [PHASE_W-1:0] lane_phase_q;
  logic [sol_pkg::EQ_W-1:0] lane_z_q[CFG.WINDOWS];
  logic lane_erase_q[CFG.WINDOWS];
  logic lane_void_q[CFG.WINDOWS];
  logic [CFG.LLR_W:0] lane_apriori_q[CFG.WINDOWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      lane_keep_q <= 1'b0;
      lane_pass_first_q <= 1'b0;
      lane_seg_first_q <= 1'b0;
    end else begin
      lane_valid_q <= in[0].valid;
      lane_keep_q <= in[0].valid && !in[0].tail;
      lane_pass_first_q <= pass_start;
      lane_seg_first_q <= seg_first;
    end
  end

  always_ff @(posedge clk) begin
    lane_par_q <= par_q;
    lane_bank_q <= bank;
    lane_phase_q <= phase;
    for (int w = 0; w < CFG.WINDOWS; w++) begin
      lane_z_q[w] <= in[w].z;
      lane_erase_q[w] <= in[w].erase;
      lane_void_q[w] <= in[w].void_pos;
      lane_apriori_q[w] <= in[w].apriori;
    end
  end

  // Run one lane per segment
  for (genvar w = 0; w < CFG.WINDOWS; w++) begin : g_lane
    sol_row_lane #(
        .CFG  (CFG),
        .out_t(out_t)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .first_lane(w == 0),
        .valid     (lane_valid_q),
        .keep      (lane_keep_q),
        .pass_first(lane_pass_first_q),
        .seg_first (lane_seg_first_q),
        .par       (lane_par_q),
        .bank      (lane_bank_q),
        .phase     (lane_phase_q),
        .z         (lane_z_q[w]),
        .erase     (lane_erase_q[w]),
        .void_pos  (lane_void_q[w]),
        .apriori   (lane_apriori_q[w]),
        .lead_coef (lead_coef_q),
        .trail_coef(trail_coef_q),
        .scale     (scale_q),
        .offset    (offset_q),
        .init      (init_q),
        .out       (out[w])
    );
  end

`ifndef SYNTHESIS
  a_pass_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass_q |-> in[0].valid);

  a_pass_starts_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) in[0].valid && !in_pass_q |-> pass_start);

  a_setup_done :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !setup_active_q
      && setup_valid_q == '0);

  for (genvar w = 1; w < CFG.WINDOWS; w++) begin : g_lockstep
    a_lanes_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
        {in[w].valid, in[w].head, in[w].tail} == {in[0].valid, in[0].head, in[0].tail});
  end
`endif

endmodule
