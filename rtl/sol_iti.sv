// ITI canceller

module sol_iti #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type lane_rd_t = sol_pkg::sol_lane_rd_t,
    parameter type row_in_t = sol_pkg::sol_row_in_t,
    parameter type iti_set_t = sol_pkg::sol_iti_set_t,
    parameter type iti_taps_t = logic [sol_pkg::NEIGHBORS-1:0][sol_pkg::ITI_TAPS-1:0][sol_pkg::ITI_COEF_W-1:0]
) (
    input logic clk,
    input logic rst_n,
    input lane_rd_t rd[CFG.WINDOWS],
    input lane_rd_t nbr_rd[sol_pkg::NEIGHBORS][CFG.WINDOWS],
    input logic nbr_present[sol_pkg::NEIGHBORS],
    input iti_set_t taps,
    input logic [CFG.ISI_MEM-1:0][sol_pkg::GPR_COEF_W-1:0] target = '0,
    // Only the last two mark bits reach the estimate
    // verilator lint_off UNUSEDSIGNAL
    input logic [CFG.ISI_MEM-1:0] start = '0,
    // verilator lint_on UNUSEDSIGNAL
    input iti_taps_t desc_taps = '0,
    input logic desc_select = 1'b0,
    output row_in_t row_in[CFG.WINDOWS],
    output iti_set_t taps_used,
    output iti_taps_t taps_next,
    output logic taps_next_valid
);

  localparam int unsigned WINDOWS = CFG.WINDOWS;
  localparam int unsigned NEIGHBORS = sol_pkg::NEIGHBORS;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned APRI_W = LLR_W + 1;
  localparam int unsigned EQ_W = sol_pkg::EQ_W;
  localparam int unsigned TAPS = sol_pkg::ITI_TAPS;
  localparam int unsigned COEF_W = sol_pkg::ITI_COEF_W;
  localparam int unsigned SOFT_W = 6;
  localparam int unsigned PRODUCT_W = COEF_W + SOFT_W;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned FRAC = 6;
  localparam int unsigned STAGES = sol_pkg::ITI_LAT - 1;
  localparam int unsigned MEM = CFG.ISI_MEM;
  localparam int unsigned GPR_W = sol_pkg::GPR_COEF_W;
  localparam int unsigned RESID_W = 12;
  localparam int unsigned REF_W = GPR_W + 4;
  localparam int unsigned DIFF_W = REF_W + 1;
  localparam int unsigned ERR_W = 10;
  localparam int unsigned LMS_PRODUCT_W = ERR_W + SOFT_W - 1;
  localparam int unsigned SYMBOL_LINE = TAPS + 1;
  localparam int unsigned HEAD = sol_pkg::HEAD;
  localparam int unsigned COUNT_W = $clog2(HEAD);
  localparam int unsigned MARK_BITS = 2;
  localparam logic signed [SOFT_W-1:0] SOFT_ONE = SOFT_W'(16);
  localparam logic signed [REF_W-1:0] MAIN_TAP = REF_W'(32);
  localparam logic signed [DIFF_W-1:0] ERR_MAX = DIFF_W'((1 <<< (ERR_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] ERR_MIN = DIFF_W'(-(1 <<< (ERR_W - 1)));
  localparam logic signed [SUM_W-1:0] EQ_MAX = SUM_W'((1 <<< (EQ_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] EQ_MIN = SUM_W'(-(1 <<< (EQ_W - 1)));

  // Offsets -2 to +2 sit at tap indices 0 to 4
  localparam int unsigned TAP_BEFORE2 = 0;
  localparam int unsigned TAP_BEFORE1 = 1;
  localparam int unsigned TAP_CENTER = 2;
  localparam int unsigned TAP_AFTER1 = 3;
  localparam int unsigned TAP_AFTER2 = 4;

  typedef struct packed {
    logic              valid;
    logic              head;
    logic              tail;
    logic              void_pos;
    logic              first_pass;
    logic              erase;
    logic              decision;
    logic [EQ_W-1:0]   z;
    logic [APRI_W-1:0] apriori;
  } entry_t;

  iti_taps_t pass_taps;
  logic [MEM-1:0][GPR_W-1:0] target_q;
  logic [NEIGHBORS-1:0][TAPS-1:0][LMS_PRODUCT_W-1:0] product[WINDOWS];
  logic tail_before;
  logic tail_start;
  logic [MARK_BITS-1:0] mark_q;
  logic [COUNT_W-1:0] head_count;
  logic mark_now;
  logic signed [SOFT_W-1:0] mark_symbol;

  // Hold the target and the mark bits for the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
      mark_q <= '0;
      tail_before <= 1'b0;
    end else begin
      if (g_lane[0].start_now) begin
        target_q <= target;
        mark_q   <= start[MARK_BITS-1:0];
      end
      tail_before <= rd[0].valid && rd[0].tail;
    end
  end

  // Count the head entries of the first lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count <= '0;
    end else begin
      head_count <= (rd[0].valid && rd[0].head) ? head_count + 1'b1 : '0;
    end
  end

  // Place the mark bits on the last two head entries
  assign mark_now = rd[0].valid && rd[0].head && (head_count >= COUNT_W'(HEAD - MARK_BITS));
  assign mark_symbol = (head_count[0] ? mark_q[0] : mark_q[1]) ? SOFT_ONE : -SOFT_ONE;

  assign tail_start = rd[0].valid && rd[0].tail && !tail_before;

  sol_iti_adapt #(
      .CFG(CFG),
      .iti_set_t(iti_set_t),
      .iti_taps_t(iti_taps_t)
  ) u_adapt (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(g_lane[0].start_now),
      .first_pass(rd[0].first_pass),
      .tail_start(tail_start),
      .settings(taps),
      .desc_taps(desc_taps),
      .desc_select(desc_select),
      .product(product),
      .pass_taps(pass_taps),
      .taps_used(taps_used),
      .taps_next(taps_next),
      .taps_next_valid(taps_next_valid)
  );

  for (genvar w = 0; w < WINDOWS; w++) begin : g_lane
    logic signed [SOFT_W-1:0] symbol_now[NEIGHBORS];
    logic signed [SOFT_W-1:0] symbol_q[NEIGHBORS];
    logic signed [PRODUCT_W:0] term[TAPS];
    logic signed [SUM_W-1:0] chain1;
    logic signed [SUM_W-1:0] chain2;
    logic signed [SUM_W-1:0] chain3;
    logic signed [SUM_W-1:0] chain4;
    logic signed [SUM_W-1:0] residual;
    logic signed [SUM_W-1:0] z_clean;
    logic prev_valid_head;
    logic start_now;
    logic start_q;
    logic start_qq;
    entry_t entry_now;
    entry_t entry_pipe[STAGES];
    entry_t entry_last;
    row_in_t out_q;
    logic [MEM-1:0] decision_history;
    logic [MEM-1:0] good_history;
    logic signed [REF_W-1:0] reference;
    logic use_now;
    logic signed [RESID_W-1:0] residual_q;
    logic signed [REF_W-1:0] reference_q;
    logic use_q;
    logic signed [DIFF_W-1:0] difference;
    logic signed [ERR_W-1:0] error_q;
    logic use_qq;
    logic signed [SOFT_W-1:0] symbol_line[NEIGHBORS][SYMBOL_LINE];

    // Look up neighbour symbols
    for (genvar n = 0; n < NEIGHBORS; n++) begin : g_neighbor
      logic signed [APRI_W-1:0] nbr_llr;
      logic signed [SOFT_W-1:0] table_symbol;
      logic use_symbol;

      assign nbr_llr = $signed(
          {nbr_rd[n][w].l_out[LLR_W-1], nbr_rd[n][w].l_out}
      ) + $signed(
          {nbr_rd[n][w].le_dec[LLR_W-1], nbr_rd[n][w].le_dec}
      );
      assign use_symbol = nbr_present[n] && nbr_rd[n][w].valid && !nbr_rd[n][w].void_pos;

      sol_iti_soft #(
          .CFG(CFG)
      ) u_soft (
          .llr   (nbr_llr),
          .symbol(table_symbol)
      );

      // Take the mark bits in the first lane
      if (w == 0) begin : g_mark
        assign symbol_now[n] = (nbr_present[n] && mark_now) ? mark_symbol :
            use_symbol ? table_symbol : '0;
      end else begin : g_table
        assign symbol_now[n] = use_symbol ? table_symbol : '0;
      end
    end

    // Find stream starts
    assign start_now = rd[w].valid && rd[w].head && !prev_valid_head;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_valid_head <= 1'b0;
        start_q <= 1'b0;
        start_qq <= 1'b0;
      end else begin
        prev_valid_head <= rd[w].valid && rd[w].head;
        start_q <= start_now;
        start_qq <= start_q;
      end
    end

    always_ff @(posedge clk) begin
      symbol_q <= symbol_now;
    end

    // Weight the newest symbols by every tap
    for (genvar k = 0; k < TAPS; k++) begin : g_term
      assign term[k] = $signed(
          pass_taps[0][k]
      ) * symbol_q[0] + $signed(
          pass_taps[1][k]
      ) * symbol_q[1];
    end

    // Accumulate in transposed form
    // A stream start clears the sums of later positions and drops the newest
    // symbol from the sums of earlier positions, so no estimate reaches across
    // two streams that follow each other without a gap.
    always_ff @(posedge clk) begin
      chain1 <= SUM_W'(term[TAP_BEFORE2]);
      chain2 <= (start_q ? '0 : chain1) + SUM_W'(term[TAP_BEFORE1]);
      chain3 <= (start_q ? '0 : chain2) + SUM_W'(term[TAP_CENTER]);
      chain4 <= chain3 + (start_q ? '0 : SUM_W'(term[TAP_AFTER1]));
    end

    // Delay this track's entry
    always_comb begin
      entry_now = '0;
      entry_now.valid = rd[w].valid;
      entry_now.head = rd[w].head;
      entry_now.tail = rd[w].tail;
      entry_now.void_pos = rd[w].void_pos;
      entry_now.first_pass = rd[w].first_pass;
      entry_now.erase = rd[w].erase;
      entry_now.decision = !rd[w].l_out[LLR_W-1] && (|rd[w].l_out);
      entry_now.z = rd[w].z;
      entry_now.apriori = $signed({rd[w].le_col[LLR_W-1], rd[w].le_col}) +
          $signed({rd[w].le_dec[LLR_W-1], rd[w].le_dec});
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < STAGES; s++) begin
          entry_pipe[s] <= '0;
        end
      end else begin
        entry_pipe[0] <= entry_now;
        for (int s = 1; s < STAGES; s++) begin
          entry_pipe[s] <= entry_pipe[s-1];
        end
      end
    end

    // Subtract the estimate with its rounding folded in
    assign residual = (SUM_W'($signed(
        entry_last.z
    )) <<< FRAC) + SUM_W'((1 << (FRAC - 1)) - 1) - chain4 -
        ((start_q || start_qq) ? '0 : SUM_W'(term[TAP_AFTER2]));
    assign z_clean = residual >>> FRAC;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_q <= '0;
      end else begin
        out_q.valid <= entry_last.valid;
        out_q.head <= entry_last.head;
        out_q.tail <= entry_last.tail;
        out_q.void_pos <= entry_last.void_pos;
        out_q.erase <= entry_last.erase;
        out_q.apriori <= entry_last.apriori;
        out_q.z <= entry_last.z;
        if (!entry_last.valid || entry_last.void_pos) begin
          out_q.z <= '0;
          out_q.apriori <= '0;
        end else if (!entry_last.first_pass) begin
          if (z_clean > EQ_MAX) begin
            out_q.z <= EQ_MAX[EQ_W-1:0];
          end else if (z_clean < EQ_MIN) begin
            out_q.z <= EQ_MIN[EQ_W-1:0];
          end else begin
            out_q.z <= z_clean[EQ_W-1:0];
          end
        end
      end
    end

    assign row_in[w]  = out_q;

    // Compare the residual with the previous decisions
    assign entry_last = entry_pipe[STAGES-1];

    always_comb begin
      reference = entry_last.decision ? MAIN_TAP : -MAIN_TAP;
      for (int k = 0; k < MEM; k++) begin
        if (decision_history[k]) begin
          reference = reference + REF_W'($signed(target_q[k]));
        end else begin
          reference = reference - REF_W'($signed(target_q[k]));
        end
      end
    end

    assign use_now = entry_last.valid && !entry_last.head && !entry_last.tail &&
        !entry_last.void_pos && !entry_last.erase && !entry_last.first_pass && (&good_history);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        good_history <= '0;
        use_q <= 1'b0;
        use_qq <= 1'b0;
      end else begin
        good_history <= {good_history[MEM-2:0], entry_last.valid && !entry_last.void_pos};
        use_q <= use_now;
        use_qq <= use_q;
      end
    end

    always_ff @(posedge clk) begin
      decision_history <= {decision_history[MEM-2:0], entry_last.decision};
      residual_q <= RESID_W'(z_clean);
      reference_q <= reference;
    end

    // Saturate the error
    assign difference = DIFF_W'(residual_q) - DIFF_W'(reference_q);

    always_ff @(posedge clk) begin
      if (difference > ERR_MAX) begin
        error_q <= ERR_MAX[ERR_W-1:0];
      end else if (difference < ERR_MIN) begin
        error_q <= ERR_MIN[ERR_W-1:0];
      end else begin
        error_q <= difference[ERR_W-1:0];
      end
    end

    // Weight the error by every symbol
    always_ff @(posedge clk) begin
      for (int n = 0; n < NEIGHBORS; n++) begin
        symbol_line[n][0] <= symbol_q[n];
        for (int j = 1; j < SYMBOL_LINE; j++) begin
          symbol_line[n][j] <= symbol_line[n][j-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int n = 0; n < NEIGHBORS; n++) begin
        for (int k = 0; k < TAPS; k++) begin
          product[w][n][k] <= use_qq ? LMS_PRODUCT_W'(LMS_PRODUCT_W'(error_q) *
                                                      LMS_PRODUCT_W'(symbol_line[n][TAPS-k])) : '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_head_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    g_lane[0].prev_valid_head && !(rd[0].valid && rd[0].head) |-> head_count == '0)
  else $error("sol_iti: lane 0 head is not %0d entries long", HEAD);

  for (genvar w = 0; w < WINDOWS; w++) begin : g_check
    logic prev_valid;
    logic prev_tail;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_valid <= 1'b0;
        prev_tail  <= 1'b0;
      end else begin
        prev_valid <= rd[w].valid;
        prev_tail  <= rd[w].tail;
      end
    end

    a_stream_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd[w].valid && !g_lane[w].start_now |-> prev_valid)
    else $error("sol_iti: lane %0d stream has a gap", w);

    a_stream_ends_in_tail :
    assert property (@(posedge clk) disable iff (!rst_n) !rd[w].valid && prev_valid |-> prev_tail)
    else $error("sol_iti: lane %0d stream ended outside its tail", w);

    a_lanes_start_together :
    assert property (@(posedge clk) disable iff (!rst_n) g_lane[w].start_now == g_lane[0].start_now)
    else $error("sol_iti: lane %0d started its stream apart from lane 0", w);

    for (genvar n = 0; n < NEIGHBORS; n++) begin : g_lockstep
      a_neighbor_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n)
        nbr_present[n] |-> nbr_rd[n][w].valid == rd[w].valid &&
                           (!rd[w].valid || nbr_rd[n][w].head == rd[w].head))
      else $error("sol_iti: lane %0d neighbour %0d out of lockstep", w, n);
    end
  end
`endif

endmodule
