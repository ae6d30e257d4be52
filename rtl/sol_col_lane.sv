// Column stage lane

module sol_col_lane #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type lane_rd_t = sol_pkg::sol_lane_rd_t,
    parameter type row_out_t = sol_pkg::sol_row_out_t,
    parameter type iti_set_t = sol_pkg::sol_iti_set_t,
    parameter type wb_t = sol_pkg::sol_wb_t,
    parameter bit FIRST_LANE = 1'b0,
    localparam int unsigned COMBOS = 8,
    localparam int unsigned ENERGY_W = 26
) (
    input logic clk,
    input logic rst_n,
    input row_out_t row_out[CFG.TRACKS],
    // The late copy needs no first_pass flag
    // verilator lint_off UNUSEDSIGNAL
    input lane_rd_t rd_late[CFG.TRACKS],
    // verilator lint_on UNUSEDSIGNAL
    input logic [CFG.ISI_MEM-1:0][sol_pkg::GPR_COEF_W-1:0] target[CFG.TRACKS],
    // Only the taps of offsets -2 to +2 on present neighbours are read
    // verilator lint_off UNUSEDSIGNAL
    input iti_set_t taps[CFG.TRACKS],
    // verilator lint_on UNUSEDSIGNAL
    input logic [7:0] llr_scale,
    // Only the first lane reads the start state
    // verilator lint_off UNUSEDSIGNAL
    input logic [CFG.ISI_MEM-1:0] start,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ENERGY_W-1:0] energy[CFG.TRACKS][COMBOS],
    output wb_t wb[CFG.TRACKS]
);

  localparam int unsigned TRACKS = CFG.TRACKS;
  localparam int unsigned MEM = CFG.ISI_MEM;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned APRI_W = LLR_W + 1;
  localparam int unsigned EQ_W = sol_pkg::EQ_W;
  localparam int unsigned NEIGHBORS = sol_pkg::NEIGHBORS;
  localparam int unsigned SOFT_W = 6;
  localparam int unsigned PRODUCT_W = 14;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned OBS_W = 11;
  localparam int unsigned SCALED_W = 20;
  localparam int unsigned CORR_W = 28;
  localparam int unsigned CH_W = 32;
  localparam int unsigned METRIC_W = 36;
  localparam int unsigned DIFF_W = METRIC_W + 2;
  localparam int unsigned PATHS = 1 << TRACKS;
  localparam int unsigned HALF = PATHS / 2;
  localparam int unsigned APRI_SHIFT = 16;
  localparam int unsigned OBS_SHIFT = 4;
  localparam int unsigned ISI_SHIFT = 2;
  localparam int unsigned Z_SHIFT = 6;
  localparam int unsigned ROW_DELAY = 2;
  localparam logic signed [SOFT_W-1:0] SOFT_ONE = SOFT_W'(16);

  // The target entry sits two places behind the newest one in the window
  localparam int unsigned NOW = 2;
  localparam int unsigned DEPTH = NOW + MEM + 1;

  // Stages from the window to the write-back register
  localparam int unsigned STAGES = 11;
  localparam int unsigned AT_SUM = 1;
  localparam int unsigned AT_CHANNEL = 5;
  localparam int unsigned AT_EXTRINSIC = 9;
  localparam int unsigned AT_OUTPUT = 10;

  localparam int unsigned TAP_CENTER = 2;
  localparam int unsigned SIDE_TAPS = 4;
  localparam logic signed [CORR_W-1:0] MAIN_QUARTERS = CORR_W'(4 * 32);

  localparam int unsigned BIT_LEFT = 0;
  localparam int unsigned BIT_OWN = 1;
  localparam int unsigned BIT_RIGHT = 2;

  localparam logic signed [SUM_W-1:0] OBS_MAX = SUM_W'((1 <<< (OBS_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] OBS_MIN = SUM_W'(-(1 <<< (OBS_W - 1)));
  localparam logic signed [APRI_W+1:0] APRI_MAX = (APRI_W + 2)'((1 <<< (APRI_W - 1)) - 1);
  localparam logic signed [APRI_W+1:0] APRI_MIN = (APRI_W + 2)'(-(1 <<< (APRI_W - 1)));
  localparam logic signed [DIFF_W-1:0] LLR_MAX = DIFF_W'((1 <<< (LLR_W - 1)) - 1);
  localparam logic signed [LLR_W:0] OUT_MAX = (LLR_W + 1)'((1 <<< (LLR_W - 1)) - 1);

  typedef struct packed {
    logic              erase;
    logic [APRI_W-1:0] apriori;
    logic [LLR_W-1:0]  le_row;
    logic [LLR_W-1:0]  l_out_prev;
  } info_t;

  // Index of the j-th path whose bit t is b
  function automatic int unsigned path_of(int unsigned t, int unsigned b, int unsigned j);
    return ((j >> t) << (t + 1)) | (b << t) | (j & ((1 << t) - 1));
  endfunction

  logic signed [SOFT_W-1:0] window[TRACKS][DEPTH];
  logic [ROW_DELAY-1:0] row_valid_q[TRACKS];
  logic [NOW+STAGES-1:0] write_q[TRACKS];
  info_t info_q[TRACKS][NOW+STAGES];
  logic signed [EQ_W-1:0] z_q[TRACKS][NOW+AT_SUM+1];
  logic signed [CH_W-1:0] channel_q[TRACKS][COMBOS];
  logic signed [METRIC_W-1:0] prior_q[PATHS];
  logic signed [METRIC_W-1:0] metric_q[PATHS];
  logic signed [METRIC_W-1:0] half_q[TRACKS][2][2];
  logic signed [METRIC_W-1:0] best_q[TRACKS][2];
  logic signed [LLR_W-1:0] extrinsic_q[TRACKS];

  // Process each track
  for (genvar t = 0; t < TRACKS; t++) begin : g_track
    logic [LLR_W-1:0] row_q[ROW_DELAY];
    logic signed [LLR_W-1:0] le_row_now;
    logic signed [APRI_W+1:0] llr_wide;
    logic signed [APRI_W-1:0] llr_now;
    logic signed [SOFT_W-1:0] table_symbol;
    logic in_segment;
    logic use_symbol;
    logic head_before;
    logic mark_load;
    info_t info_now;
    logic signed [PRODUCT_W-1:0] isi_q[MEM];
    logic signed [PRODUCT_W-1:0] side_q[NEIGHBORS][SIDE_TAPS];
    logic signed [SUM_W-1:0] sum_q;
    logic signed [SUM_W-1:0] rounded;
    logic signed [OBS_W-1:0] obs_q;
    logic signed [SCALED_W-1:0] scaled_q;
    logic signed [CORR_W-1:0] own_q;
    logic signed [CORR_W-1:0] left_q;
    logic signed [CORR_W-1:0] right_q;

    // Align the row output with the late copy
    always_ff @(posedge clk) begin
      row_q[0] <= row_out[t].le_row;
      for (int i = 1; i < ROW_DELAY; i++) begin
        row_q[i] <= row_q[i-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_valid_q[t] <= '0;
        head_before <= 1'b0;
      end else begin
        row_valid_q[t] <= {row_valid_q[t][ROW_DELAY-2:0], row_out[t].valid};
        head_before <= rd_late[t].valid && rd_late[t].head;
      end
    end

    assign le_row_now = row_q[ROW_DELAY-1];
    assign in_segment = rd_late[t].valid && !rd_late[t].head && !rd_late[t].tail;
    assign use_symbol = rd_late[t].valid && !rd_late[t].void_pos;
    assign mark_load  = FIRST_LANE && head_before && in_segment;

    // Pick this pass's a-posteriori LLR up to the segment end, the previous pass's in the tail
    always_comb begin
      if (!rd_late[t].tail) begin
        llr_wide = (APRI_W + 2)'(le_row_now) + (APRI_W + 2)'($signed(rd_late[t].le_col)) +
            (APRI_W + 2)'($signed(rd_late[t].le_dec));
      end else begin
        llr_wide = (APRI_W + 2)'($signed(rd_late[t].l_out)) +
            (APRI_W + 2)'($signed(rd_late[t].le_dec));
      end
      if (llr_wide > APRI_MAX) begin
        llr_now = APRI_MAX[APRI_W-1:0];
      end else if (llr_wide < APRI_MIN) begin
        llr_now = APRI_MIN[APRI_W-1:0];
      end else begin
        llr_now = llr_wide[APRI_W-1:0];
      end
    end

    sol_iti_soft #(
        .CFG(CFG)
    ) u_soft (
        .llr   (llr_now),
        .symbol(table_symbol)
    );

    // Shift the symbol window
    // The first segment entry of the first lane overwrites the void head
    // symbols behind it with the sync mark's bits, so no mux sits after the table.
    always_ff @(posedge clk) begin
      window[t][0] <= use_symbol ? table_symbol : '0;
      for (int i = 1; i < DEPTH; i++) begin
        window[t][i] <= window[t][i-1];
      end
      if (mark_load) begin
        for (int i = 1; i <= MEM; i++) begin
          window[t][i] <= start[i-1] ? SOFT_ONE : -SOFT_ONE;
        end
      end
    end

    // Carry the entry fields down the pipeline
    always_comb begin
      info_now.erase = rd_late[t].erase;
      info_now.apriori = APRI_W'(le_row_now) + APRI_W'($signed(rd_late[t].le_dec));
      info_now.le_row = le_row_now;
      info_now.l_out_prev = rd_late[t].l_out;
    end

    always_ff @(posedge clk) begin
      info_q[t][0] <= info_now;
      z_q[t][0] <= rd_late[t].z;
      for (int s = 1; s < NOW + STAGES; s++) begin
        info_q[t][s] <= info_q[t][s-1];
      end
      for (int s = 1; s <= NOW + AT_SUM; s++) begin
        z_q[t][s] <= z_q[t][s-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q[t] <= '0;
      end else begin
        write_q[t] <= {write_q[t][NOW+STAGES-2:0], in_segment && !rd_late[t].void_pos};
      end
    end

    // Weight the own history by the target
    always_ff @(posedge clk) begin
      for (int k = 1; k <= MEM; k++) begin
        isi_q[k-1] <= PRODUCT_W'($signed(target[t][k-1])) * PRODUCT_W'(window[t][NOW+k]);
      end
    end

    // Weight the neighbours by their off-centre taps
    for (genvar n = 0; n < NEIGHBORS; n++) begin : g_side
      localparam int NEIGHBOR = (n == 0) ? t - 1 : t + 1;

      if (NEIGHBOR >= 0 && NEIGHBOR < TRACKS) begin : g_present
        always_ff @(posedge clk) begin
          for (int m = 0; m < SIDE_TAPS; m++) begin
            // Tap m skips the centre, and tap k weights position p + k - 2
            side_q[n][m] <= PRODUCT_W'($signed(
                taps[t].taps[n][m+(m>=TAP_CENTER)]
            )) * PRODUCT_W'(window[NEIGHBOR][NOW+TAP_CENTER-m-(m>=TAP_CENTER)]);
          end
        end
      end else begin : g_absent
        always_ff @(posedge clk) begin
          for (int m = 0; m < SIDE_TAPS; m++) begin
            side_q[n][m] <= '0;
          end
        end
      end
    end

    // Remove downtrack ISI and off-centre ITI
    always_ff @(posedge clk) begin
      logic signed [SUM_W-1:0] isi_sum;
      logic signed [SUM_W-1:0] side_sum;
      isi_sum  = '0;
      side_sum = '0;
      for (int k = 0; k < MEM; k++) begin
        isi_sum = isi_sum + SUM_W'(isi_q[k]);
      end
      for (int n = 0; n < NEIGHBORS; n++) begin
        for (int m = 0; m < SIDE_TAPS; m++) begin
          side_sum = side_sum + SUM_W'(side_q[n][m]);
        end
      end
      sum_q <= (SUM_W'(z_q[t][NOW+AT_SUM]) <<< Z_SHIFT) - (isi_sum <<< ISI_SHIFT) - side_sum;
    end

    // Round to quarter LSBs and saturate
    assign rounded = (sum_q + SUM_W'(1 << (OBS_SHIFT - 1))) >>> OBS_SHIFT;

    always_ff @(posedge clk) begin
      if (rounded > OBS_MAX) begin
        obs_q <= OBS_MAX[OBS_W-1:0];
      end else if (rounded < OBS_MIN) begin
        obs_q <= OBS_MIN[OBS_W-1:0];
      end else begin
        obs_q <= rounded[OBS_W-1:0];
      end
    end

    // Scale, then correlate with the main and centre taps
    always_ff @(posedge clk) begin
      scaled_q <= SCALED_W'(obs_q) * SCALED_W'({1'b0, llr_scale});
      own_q <= CORR_W'(scaled_q) * MAIN_QUARTERS;
      left_q <= (t > 0) ? CORR_W'(scaled_q) * CORR_W'($signed(taps[t].taps[0][TAP_CENTER])) : '0;
      right_q <= (t < TRACKS - 1) ? CORR_W'(scaled_q) * CORR_W'($signed(
          taps[t].taps[1][TAP_CENTER]
      )) : '0;
    end

    // Form every channel term
    // The square of the observation is the same on every path, so it is left
    // out, and -(y - yhat)^2 becomes 2 y yhat - yhat^2.
    for (genvar v = 0; v < COMBOS; v++) begin : g_combo
      localparam bit OWN_ONE = ((v >> BIT_OWN) & 1) == 1;
      localparam bit LEFT_ONE = ((v >> BIT_LEFT) & 1) == 1;
      localparam bit RIGHT_ONE = ((v >> BIT_RIGHT) & 1) == 1;

      always_ff @(posedge clk) begin
        if (info_q[t][NOW+AT_CHANNEL].erase) begin
          channel_q[t][v] <= '0;
        end else begin
          channel_q[t][v] <= (((OWN_ONE ? CH_W'(own_q) : -CH_W'(own_q)) +
                               (LEFT_ONE ? CH_W'(left_q) : -CH_W'(left_q)) +
                               (RIGHT_ONE ? CH_W'(right_q) : -CH_W'(right_q))) <<< 1) -
              CH_W'({1'b0, energy[t][v]});
        end
      end
    end
  end

  // Add the a-priori terms
  always_ff @(posedge clk) begin
    for (int h = 0; h < PATHS; h++) begin
      logic signed [METRIC_W-1:0] prior;
      prior = '0;
      for (int t = 0; t < TRACKS; t++) begin
        if (((h >> t) & 1) == 1) begin
          prior = prior + (METRIC_W'($signed(info_q[t][NOW+AT_CHANNEL].apriori)) <<< APRI_SHIFT);
        end
      end
      prior_q[h] <= prior;
    end
  end

  // Sum the path metrics
  always_ff @(posedge clk) begin
    for (int h = 0; h < PATHS; h++) begin
      logic signed [METRIC_W-1:0] metric;
      metric = prior_q[h];
      for (int t = 0; t < TRACKS; t++) begin
        int unsigned combo;
        combo = ((h >> t) & 1) << BIT_OWN;
        if (t > 0) begin
          combo = combo | (((h >> (t - 1)) & 1) << BIT_LEFT);
        end
        if (t + 1 < TRACKS) begin
          combo = combo | (((h >> (t + 1)) & 1) << BIT_RIGHT);
        end
        metric = metric + METRIC_W'(channel_q[t][combo]);
      end
      metric_q[h] <= metric;
    end
  end

  // Find the best path for each bit
  // Fewer than four candidates are repeated to fill the tree, so the depth
  // does not change with the number of tracks.
  always_ff @(posedge clk) begin
    for (int t = 0; t < TRACKS; t++) begin
      for (int b = 0; b < 2; b++) begin
        for (int i = 0; i < 2; i++) begin
          logic signed [METRIC_W-1:0] first;
          logic signed [METRIC_W-1:0] second;
          first  = metric_q[path_of(t, b, (2*i)%HALF)];
          second = metric_q[path_of(t, b, (2*i+1)%HALF)];
          half_q[t][b][i] <= (first > second) ? first : second;
        end
        best_q[t][b] <= (half_q[t][b][0] > half_q[t][b][1]) ? half_q[t][b][0] : half_q[t][b][1];
      end
    end
  end

  // Form the extrinsic value and write back
  for (genvar t = 0; t < TRACKS; t++) begin : g_out
    logic signed [DIFF_W-1:0] difference;
    logic signed [DIFF_W-1:0] rounded;
    logic signed [LLR_W:0] total;
    logic [APRI_W-1:0] apriori_ext;
    logic [LLR_W-1:0] le_row_out;
    logic [LLR_W-1:0] l_out_prev;
    wb_t wb_q;

    assign apriori_ext = info_q[t][NOW+AT_EXTRINSIC].apriori;
    assign le_row_out = info_q[t][NOW+AT_OUTPUT].le_row;
    assign l_out_prev = info_q[t][NOW+AT_OUTPUT].l_out_prev;
    assign difference = DIFF_W'(best_q[t][1]) - DIFF_W'(best_q[t][0]) - (DIFF_W'($signed(
        apriori_ext
    )) <<< APRI_SHIFT) + DIFF_W'(1 << (APRI_SHIFT - 1));
    assign rounded = difference >>> APRI_SHIFT;

    always_ff @(posedge clk) begin
      if (rounded > LLR_MAX) begin
        extrinsic_q[t] <= LLR_MAX[LLR_W-1:0];
      end else if (rounded < -LLR_MAX) begin
        extrinsic_q[t] <= LLR_W'(-LLR_MAX);
      end else begin
        extrinsic_q[t] <= rounded[LLR_W-1:0];
      end
    end

    assign total = (LLR_W + 1)'($signed(le_row_out)) + (LLR_W + 1)'(extrinsic_q[t]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wb_q <= '0;
      end else begin
        wb_q.valid  <= write_q[t][NOW+AT_OUTPUT];
        wb_q.le_col <= extrinsic_q[t];
        if (total > OUT_MAX) begin
          wb_q.l_out <= OUT_MAX[LLR_W-1:0];
        end else if (total < -OUT_MAX) begin
          wb_q.l_out <= LLR_W'(-OUT_MAX);
        end else begin
          wb_q.l_out <= total[LLR_W-1:0];
        end
        wb_q.changed <= (total > 0) != ($signed(l_out_prev) > 0);
      end
    end

    assign wb[t] = wb_q;
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < TRACKS; t++) begin : g_check
    a_row_output_present :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_late[t].valid && !rd_late[t].tail && !rd_late[t].void_pos
      |-> row_valid_q[t][ROW_DELAY-1])
    else $error("sol_col: track %0d has no row output for a head or segment entry", t);

    a_tracks_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n) write_q[t] == write_q[0])
    else $error("sol_col: track %0d out of lockstep", t);
  end
`endif

endmodule
