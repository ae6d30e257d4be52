// Single-track pass-through

module sol_pass1d #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type lane_rd_t = sol_pkg::sol_lane_rd_t,
    parameter type row_in_t = sol_pkg::sol_row_in_t,
    parameter type row_out_t = sol_pkg::sol_row_out_t,
    parameter type wb_t = sol_pkg::sol_wb_t
) (
    input  logic     clk,
    input  logic     rst_n,
    // Only the fields the row lane and write-back need are read
    // verilator lint_off UNUSEDSIGNAL
    input  lane_rd_t rd     [CFG.WINDOWS],
    input  lane_rd_t rd_late[CFG.WINDOWS],
    // verilator lint_on UNUSEDSIGNAL
    output row_in_t  row_in [CFG.WINDOWS],
    input  row_out_t row_out[CFG.WINDOWS],
    output wb_t      wb     [CFG.WINDOWS]
);

  localparam int unsigned WINDOWS = CFG.WINDOWS;
  localparam int unsigned LLR_W = CFG.LLR_W;
  localparam int unsigned APRI_W = LLR_W + 1;
  localparam int unsigned STAGES = sol_pkg::ITI_LAT;
  localparam int unsigned ROW_DELAY = 2;

  for (genvar w = 0; w < WINDOWS; w++) begin : g_lane
    row_in_t entry_now;
    row_in_t entry_q[STAGES];
    logic [LLR_W-1:0] row_q[ROW_DELAY];
    logic signed [LLR_W-1:0] le_row_now;
    logic write_now;
    wb_t wb_q;

    // Build the row lane entry
    always_comb begin
      entry_now = '0;
      entry_now.valid = rd[w].valid;
      entry_now.head = rd[w].head;
      entry_now.tail = rd[w].tail;
      entry_now.void_pos = rd[w].void_pos;
      entry_now.erase = rd[w].erase;
      if (rd[w].valid && !rd[w].void_pos) begin
        entry_now.z = rd[w].z;
        entry_now.apriori = APRI_W'($signed(rd[w].le_col)) + APRI_W'($signed(rd[w].le_dec));
      end
    end

    // Delay it by the canceller latency
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < STAGES; s++) begin
          entry_q[s] <= '0;
        end
      end else begin
        entry_q[0] <= entry_now;
        for (int s = 1; s < STAGES; s++) begin
          entry_q[s] <= entry_q[s-1];
        end
      end
    end

    assign row_in[w] = entry_q[STAGES-1];

    // Align the row output with the late copy
    always_ff @(posedge clk) begin
      row_q[0] <= row_out[w].le_row;
      for (int i = 1; i < ROW_DELAY; i++) begin
        row_q[i] <= row_q[i-1];
      end
    end

    assign le_row_now = row_q[ROW_DELAY-1];
    assign write_now = rd_late[w].valid && !rd_late[w].head && !rd_late[w].tail &&
        !rd_late[w].void_pos;

    // Write back the row output as it is
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wb_q <= '0;
      end else begin
        wb_q.valid   <= write_now;
        wb_q.le_col  <= '0;
        wb_q.l_out   <= le_row_now;
        wb_q.changed <= (le_row_now > 0) != ($signed(rd_late[w].l_out) > 0);
      end
    end

    assign wb[w] = wb_q;
  end

`ifndef SYNTHESIS
  for (genvar w = 0; w < WINDOWS; w++) begin : g_check
    logic [ROW_DELAY-1:0] row_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_valid_q <= '0;
      end else begin
        row_valid_q <= {row_valid_q[ROW_DELAY-2:0], row_out[w].valid};
      end
    end

    a_row_output_present :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_lane[w].write_now |-> row_valid_q[ROW_DELAY-1])
    else $error("sol_pass1d: lane %0d has no row output for a segment entry", w);
  end
`endif

endmodule
