// Row detector lane

module sol_row_lane #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type out_t = sol_pkg::sol_row_out_t,
    localparam int unsigned MEM = CFG.ISI_MEM,
    localparam int unsigned STATES = 2 ** MEM,
    localparam int unsigned BRANCHES = 2 * STATES,
    localparam int unsigned TARGET_ONE = 32,
    localparam int unsigned SCALE_W = 8,
    localparam int unsigned BM_SHIFT = 12,
    localparam int unsigned SAMPLE_MAX = 2 ** (sol_pkg::EQ_W - 1),
    localparam int unsigned IDEAL_MAX = TARGET_ONE + MEM * 2 ** (sol_pkg::GPR_COEF_W - 1),
    localparam int unsigned SCALE_MAX = 2 ** SCALE_W - 1,
    localparam int unsigned LEAD_TAPS = MEM / 2,
    localparam int unsigned LEAD_SUMS = 2 ** LEAD_TAPS,
    localparam int unsigned TRAIL_SUMS = 2 ** (MEM - LEAD_TAPS - 1),
    localparam int unsigned COEF_W = $clog2(SCALE_MAX * IDEAL_MAX + 1) + 1,
    localparam int unsigned TOTAL_W = $clog2(
        SCALE_MAX * (SAMPLE_MAX + IDEAL_MAX) ** 2 + 2 ** (BM_SHIFT - 1) + 1
    ),
    localparam int unsigned PHASE_W = $clog2(sol_pkg::SUB_BLOCK)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  first_lane,
    input  logic                                                  valid,
    input  logic                                                  keep,
    input  logic                                                  pass_first,
    input  logic                                                  seg_first,
    input  logic                                                  par,
    input  logic                                                  bank,
    input  logic [      PHASE_W-1:0]                              phase,
    input  logic [sol_pkg::EQ_W-1:0]                              z,
    input  logic                                                  erase,
    input  logic                                                  void_pos,
    input  logic [      CFG.LLR_W:0]                              apriori,
    input  logic [              1:0][ LEAD_SUMS-1:0][ COEF_W-1:0] lead_coef,
    input  logic [              1:0][TRAIL_SUMS-1:0][ COEF_W-1:0] trail_coef,
    input  logic [              1:0][   SCALE_W-1:0]              scale,
    input  logic [              1:0][    STATES-1:0][TOTAL_W-1:0] offset,
    input  logic [              1:0][       MEM-1:0]              init,
    output out_t                                                  out
);

  localparam int unsigned SUB_BLOCK = sol_pkg::SUB_BLOCK;
  localparam int unsigned LAST_PHASE = SUB_BLOCK - 1;
  localparam int unsigned AP_W = CFG.LLR_W + 1;
  localparam int unsigned AP_MAX = 2 ** CFG.LLR_W;
  localparam int unsigned CH_MAX = 2 ** (CFG.LLR_W + 2) - 1;
  localparam int unsigned BM_MAX = CH_MAX + AP_MAX;
  localparam int unsigned BM_W = $clog2(BM_MAX + 1);
  localparam int unsigned PM_W = $clog2(2 * MEM * BM_MAX + 1) + 1;
  localparam int unsigned SUM_W = PM_W + 2;
  localparam int unsigned PENALTY = MEM * BM_MAX;
  localparam int unsigned FORWARD_SPREAD = (2 * MEM - 1) * BM_MAX;
  localparam int unsigned BACKWARD_SPREAD = MEM * BM_MAX;

  // Size the line and its read ages in clocks
  localparam int unsigned LINE_DEPTH = 128;
  localparam int unsigned LINE_AW = $clog2(LINE_DEPTH);
  localparam int unsigned BACKWARD_LAG = 63;
  localparam int unsigned FORWARD_LAG = 123;
  localparam int unsigned BM_STAGES = 3;
  localparam int unsigned FORWARD_STAGES = BM_STAGES + 2;

  typedef struct packed {
    logic               valid;
    logic               keep;
    logic               void_pos;
    logic               pass_first;
    logic               seg_first;
    logic               par;
    logic               bank;
    logic [PHASE_W-1:0] phase;
  } tag_t;

  typedef struct packed {
    logic                     erase;
    logic [sol_pkg::EQ_W-1:0] z;
    logic [AP_W-1:0]          apriori;
  } data_t;

  typedef struct packed {
    logic               active;
    logic               par;
    logic [PHASE_W-1:0] step;
  } window_t;

  typedef logic [STATES-1:0][PM_W-1:0] metrics_t;
  typedef logic [BRANCHES-1:0][BM_W-1:0] lambdas_t;

  tag_t tag_in;
  data_t data_in;
  tag_t tag_q[LINE_DEPTH];
  data_t data_q[LINE_DEPTH];

  assign tag_in = '{
          valid: valid,
          keep: keep,
          void_pos: void_pos,
          pass_first: pass_first,
          seg_first: seg_first,
          par: par,
          bank: bank,
          phase: phase
      };
  assign data_in = '{erase: erase, z: z, apriori: apriori};

  // Write every clock's entry into the line
  logic [LINE_AW-1:0] write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      for (int k = 0; k < LINE_DEPTH; k++) tag_q[k] <= '0;
    end else begin
      write_q <= write_q + 1'b1;
      tag_q[write_q] <= tag_in;
    end
  end

  always_ff @(posedge clk) begin
    data_q[write_q] <= data_in;
  end

  // Address the line by the age of an entry in clocks
  logic [LINE_AW-1:0] warm_addr;
  logic [LINE_AW-1:0] back_tap_addr;
  logic [LINE_AW-1:0] back_addr;
  logic [LINE_AW-1:0] fwd_addr;

  // Open a warm-up window at the last entry of each sub-block
  logic warm_start;
  logic [PHASE_W-1:0] warm_step;
  logic warm_active_q;
  logic [PHASE_W-1:0] warm_count_q;
  logic [BM_STAGES:1] warm_active_p;
  logic [BM_STAGES:1] warm_first_p;
  logic warm_void_q;
  logic warm_bank_q;
  data_t warm_data_q;
  logic warm_void;
  logic warm_bank;
  data_t warm_data;

  assign warm_start = tag_in.valid && tag_in.phase == PHASE_W'(LAST_PHASE);
  assign warm_step  = warm_start ? '0 : warm_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_active_q <= 1'b0;
      warm_count_q  <= '0;
      warm_active_p <= '0;
      warm_first_p  <= '0;
    end else begin
      warm_active_q <= (warm_start || warm_active_q) && warm_step != PHASE_W'(LAST_PHASE);
      warm_count_q  <= warm_step + 1'b1;
      warm_active_p <= {warm_active_p[BM_STAGES-1:1], warm_start || warm_active_q};
      warm_first_p  <= {warm_first_p[BM_STAGES-1:1], warm_start};
    end
  end

  // Fetch the entry for the next warm-up step
  always_ff @(posedge clk) begin
    warm_void_q <= tag_q[warm_addr].void_pos;
    warm_bank_q <= tag_q[warm_addr].bank;
    warm_data_q <= data_q[warm_addr];
  end

  // The first step takes the newest entry straight from the port.
  assign warm_void = warm_start ? tag_in.void_pos : warm_void_q;
  assign warm_bank = warm_start ? tag_in.bank : warm_bank_q;
  assign warm_data = warm_start ? data_in : warm_data_q;

  // Open a backward window when that sub-block reaches its tap
  logic back_start;
  logic [PHASE_W-1:0] back_step;
  logic back_active_q;
  logic [PHASE_W-1:0] back_count_q;
  window_t back_p[BM_STAGES+1];
  logic back_void_q;
  logic back_bank_q;
  data_t back_data_q;
  logic back_start_next;
  logic [PHASE_W-1:0] back_step_next;
  logic back_start_q;
  logic [LINE_AW-1:0] back_addr_q;

  assign back_start = back_start_q;
  assign back_step = back_start ? '0 : back_count_q;
  assign back_addr = back_addr_q;

  assign warm_addr = write_q - LINE_AW'(2 * warm_step + 1);
  assign back_tap_addr = write_q - LINE_AW'(BACKWARD_LAG - 1);
  assign fwd_addr = write_q - LINE_AW'(FORWARD_LAG);

  // Decide the window start and the read address one clock ahead. The entry
  // that reaches the tap next is already in the line, and two line reads in
  // one clock miss timing at the slow corner.
  assign back_start_next = tag_q[back_tap_addr].valid
      && tag_q[back_tap_addr].phase == PHASE_W'(LAST_PHASE);
  assign back_step_next = back_start_next ? '0 : back_step + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_start_q <= 1'b0;
      back_addr_q  <= LINE_AW'(LINE_DEPTH - BACKWARD_LAG);
    end else begin
      back_start_q <= back_start_next;
      back_addr_q  <= write_q - LINE_AW'(BACKWARD_LAG - 1 + 2 * back_step_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_active_q <= 1'b0;
      back_count_q  <= '0;
      for (int k = 0; k <= BM_STAGES; k++) back_p[k] <= '0;
    end else begin
      back_active_q <= (back_start || back_active_q) && back_step != PHASE_W'(LAST_PHASE);
      back_count_q <= back_step + 1'b1;
      back_p[0] <= '{
          active: back_start || back_active_q,
          par: tag_q[back_addr].par,
          step: back_step
      };
      for (int k = 1; k <= BM_STAGES; k++) back_p[k] <= back_p[k-1];
    end
  end

  // Fetch the entry for the next backward step
  always_ff @(posedge clk) begin
    back_void_q <= tag_q[back_addr].void_pos;
    back_bank_q <= tag_q[back_addr].bank;
    back_data_q <= data_q[back_addr];
  end

  // Fetch the entry for the next forward step
  tag_t  fwd_read_tag_q;
  data_t fwd_read_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_read_tag_q <= '0;
    else fwd_read_tag_q <= tag_q[fwd_addr];
  end

  always_ff @(posedge clk) begin
    fwd_read_data_q <= data_q[fwd_addr];
  end

  // Delay the tags along the forward pipeline
  tag_t fwd_tag_q[1:FORWARD_STAGES];
  logic [AP_W-1:0] fwd_apriori_q[1:BM_STAGES+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k <= FORWARD_STAGES; k++) fwd_tag_q[k] <= '0;
    end else begin
      fwd_tag_q[1] <= fwd_read_tag_q;
      for (int k = 2; k <= FORWARD_STAGES; k++) fwd_tag_q[k] <= fwd_tag_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    fwd_apriori_q[1] <= fwd_read_data_q.apriori;
    for (int k = 2; k <= BM_STAGES + 1; k++) fwd_apriori_q[k] <= fwd_apriori_q[k-1];
  end

  // Compute branch metrics, one pipeline per recursion
  lambdas_t warm_lambda;
  lambdas_t back_lambda;
  lambdas_t fwd_lambda;

  sol_row_bm #(
      .CFG(CFG)
  ) u_warm_bm (
      .clk       (clk),
      .z         (warm_data.z),
      .erase     (warm_data.erase),
      .void_pos  (warm_void),
      .apriori   (warm_data.apriori),
      .bank      (warm_bank),
      .lead_coef (lead_coef),
      .trail_coef(trail_coef),
      .scale     (scale),
      .offset    (offset),
      .lambda    (warm_lambda)
  );

  sol_row_bm #(
      .CFG(CFG)
  ) u_back_bm (
      .clk       (clk),
      .z         (back_data_q.z),
      .erase     (back_data_q.erase),
      .void_pos  (back_void_q),
      .apriori   (back_data_q.apriori),
      .bank      (back_bank_q),
      .lead_coef (lead_coef),
      .trail_coef(trail_coef),
      .scale     (scale),
      .offset    (offset),
      .lambda    (back_lambda)
  );

  sol_row_bm #(
      .CFG(CFG)
  ) u_fwd_bm (
      .clk       (clk),
      .z         (fwd_read_data_q.z),
      .erase     (fwd_read_data_q.erase),
      .void_pos  (fwd_read_tag_q.void_pos),
      .apriori   (fwd_read_data_q.apriori),
      .bank      (fwd_read_tag_q.bank),
      .lead_coef (lead_coef),
      .trail_coef(trail_coef),
      .scale     (scale),
      .offset    (offset),
      .lambda    (fwd_lambda)
  );

  // Run the warm-up recursion from equal metrics
  metrics_t warm_q;
  metrics_t warm_in;
  metrics_t warm_next;

  assign warm_in = warm_first_p[BM_STAGES] ? '0 : warm_q;

  sol_row_acs #(
      .CFG     (CFG),
      .BACKWARD(1'b1)
  ) u_warm_acs (
      .metric(warm_in),
      .lambda(warm_lambda),
      .next  (warm_next)
  );

  always_ff @(posedge clk) begin
    if (warm_active_p[BM_STAGES]) warm_q <= warm_next;
  end

  // Run the backward recursion from the warm-up result
  window_t  back_window;
  metrics_t back_q;
  metrics_t back_in;
  metrics_t back_next;

  assign back_window = back_p[BM_STAGES];
  assign back_in = (back_window.step == '0) ? warm_q : back_q;

  sol_row_acs #(
      .CFG     (CFG),
      .BACKWARD(1'b1)
  ) u_back_acs (
      .metric(back_in),
      .lambda(back_lambda),
      .next  (back_next)
  );

  always_ff @(posedge clk) begin
    if (back_window.active) back_q <= back_next;
  end

  // Run the forward recursion across the head and the segment
  metrics_t fwd_q;
  metrics_t fwd_in;
  metrics_t fwd_next;
  metrics_t start_metrics;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      start_metrics[s] = (MEM'(s) == init[fwd_tag_q[BM_STAGES].bank]) ? '0 : PM_W'(PENALTY);
    end
    if (fwd_tag_q[BM_STAGES].pass_first) fwd_in = '0;
    else if (first_lane && fwd_tag_q[BM_STAGES].seg_first) fwd_in = start_metrics;
    else fwd_in = fwd_q;
  end

  sol_row_acs #(
      .CFG     (CFG),
      .BACKWARD(1'b0)
  ) u_fwd_acs (
      .metric(fwd_in),
      .lambda(fwd_lambda),
      .next  (fwd_next)
  );

  always_ff @(posedge clk) begin
    if (fwd_tag_q[BM_STAGES].valid) fwd_q <= fwd_next;
  end

  // Take forward metrics relative to state 0 and fold in the a-priori
  logic [STATES-1:0][SUM_W-1:0] relative_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < STATES; s++) begin
      logic signed [PM_W-1:0] relative;
      relative = $signed(fwd_q[s] - fwd_q[0]);
      relative_q[s] <= SUM_W'(relative) + ((s % 2 == 1) ? SUM_W'($signed(
          fwd_apriori_q[BM_STAGES+1]
      )) : '0);
    end
  end

  // Keep backward metrics in two banks used ping-pong per sub-block
  logic [1:0][STATES*PM_W-1:0] bank_rdata;
  logic [1:0] bank_write;
  logic [1:0] bank_read;

  for (genvar k = 0; k < 2; k++) begin : g_bank
    // The first entry's metrics go straight to the combine, so they are never stored.
    assign bank_write[k] = back_window.active && back_window.step != PHASE_W'(LAST_PHASE)
        && back_window.par == 1'(k);
    assign bank_read[k] = fwd_tag_q[BM_STAGES+1].valid && fwd_tag_q[BM_STAGES+1].phase != '0
        && fwd_tag_q[BM_STAGES+1].par == 1'(k);

    sol_ram_sp #(
        .DEPTH(SUB_BLOCK),
        .WIDTH(STATES * PM_W)
    ) u_ram (
        .clk(clk),
        .en(bank_write[k] || bank_read[k]),
        .we(bank_write[k]),
        .addr (bank_write[k] ? PHASE_W'(LAST_PHASE) - back_window.step
                             : fwd_tag_q[BM_STAGES+1].phase),
        .wdata(back_in),
        .rdata(bank_rdata[k])
    );
  end

  // Combine with the backward metrics of the same entry
  metrics_t combine_backward;
  logic combine_keep;

  assign combine_backward = (fwd_tag_q[FORWARD_STAGES].phase == '0) ? back_q
      : bank_rdata[fwd_tag_q[FORWARD_STAGES].par];
  assign combine_keep = fwd_tag_q[FORWARD_STAGES].valid && fwd_tag_q[FORWARD_STAGES].keep
      && !fwd_tag_q[FORWARD_STAGES].void_pos;

  sol_row_combine #(
      .CFG  (CFG),
      .out_t(out_t)
  ) u_combine (
      .clk     (clk),
      .rst_n   (rst_n),
      .keep    (combine_keep),
      .forward (relative_q),
      .backward(combine_backward),
      .out     (out)
  );

`ifndef SYNTHESIS
  function automatic bit spread_ok(metrics_t metrics, logic [PM_W-1:0] bound);
    for (int s = 0; s < STATES; s++) begin
      logic signed [PM_W-1:0] relative;
      relative = $signed(metrics[s] - metrics[0]);
      if (relative > $signed(bound) || relative < -$signed(bound)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_warm_spread :
  assert property (@(posedge clk) disable iff (!rst_n) warm_active_p[BM_STAGES] |-> spread_ok(
      warm_next, PM_W'(BACKWARD_SPREAD)
  ));

  a_back_spread :
  assert property (@(posedge clk) disable iff (!rst_n) back_window.active |-> spread_ok(
      back_next, PM_W'(BACKWARD_SPREAD)
  ));

  a_fwd_spread :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_tag_q[BM_STAGES].valid |-> spread_ok(
      fwd_next, PM_W'(FORWARD_SPREAD)
  ));

  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read) == '0);

  a_back_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_addr_q == write_q - LINE_AW'(BACKWARD_LAG + 2 * back_step)
      && back_start_q == (tag_q[write_q-LINE_AW'(BACKWARD_LAG)].valid
      && tag_q[write_q-LINE_AW'(BACKWARD_LAG)].phase == PHASE_W'(LAST_PHASE)));

  a_windows_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) warm_start |-> !warm_active_q);
`endif

endmodule
