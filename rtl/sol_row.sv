// Row detector

module sol_row #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type in_t = sol_pkg::sol_row_in_t,
    parameter type out_t = sol_pkg::sol_row_out_t
) (
    input  logic                                            clk,
    // The assertions sample rst_n through disable iff, which lint takes for a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input  logic                                            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  in_t                                             in        [CFG.WINDOWS],
    input  logic [CFG.ISI_MEM-1:0][sol_pkg::GPR_COEF_W-1:0] target,
    input  logic [            7:0]                          llr_scale,
    input  logic [CFG.ISI_MEM-1:0]                          init_state,
    output out_t                                            out       [CFG.WINDOWS]
);

  localparam int unsigned MEM = CFG.ISI_MEM;
  localparam int unsigned STATES = 2 ** MEM;
  localparam int unsigned BRANCHES = 2 * STATES;
  localparam int unsigned TARGET_ONE = 32;
  localparam int unsigned IDEAL_W = $clog2(
      TARGET_ONE + MEM * 2 ** (sol_pkg::GPR_COEF_W - 1) + 1
  ) + 1;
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
  logic [1:0][BRANCHES-1:0][IDEAL_W-1:0] ideal_q;
  logic [1:0][7:0] scale_q;
  logic [1:0][MEM-1:0] init_q;

  always_ff @(posedge clk) begin
    if (pass_start) begin
      for (int branch = 0; branch < BRANCHES; branch++) begin
        logic signed [IDEAL_W-1:0] ideal;
        ideal = (branch % 2 == 1) ? IDEAL_W'(TARGET_ONE) : -IDEAL_W'(TARGET_ONE);
        for (int i = 1; i <= MEM; i++) begin
          if (((branch >> i) & 1) == 1) ideal += IDEAL_W'($signed(target[i-1]));
          else ideal -= IDEAL_W'($signed(target[i-1]));
        end
        ideal_q[bank][branch] <= ideal;
      end
      scale_q[bank] <= llr_scale;
      init_q[bank]  <= init_state;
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
        .valid     (in[0].valid),
        .seg       (seg),
        .pass_first(pass_start),
        .seg_first (seg_first),
        .par       (par_q),
        .bank      (bank),
        .phase     (phase),
        .z         (in[w].z),
        .erase     (in[w].erase),
        .void_pos  (in[w].void_pos),
        .apriori   (in[w].apriori),
        .ideal     (ideal_q),
        .scale     (scale_q),
        .init      (init_q),
        .out       (out[w])
    );
  end

`ifndef SYNTHESIS
  a_pass_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass_q |-> in[0].valid);

  a_pass_starts_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) in[0].valid && !in_pass_q |-> pass_start);

  for (genvar w = 1; w < CFG.WINDOWS; w++) begin : g_lockstep
    a_lanes_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
        {in[w].valid, in[w].head, in[w].tail} == {in[0].valid, in[0].head, in[0].tail});
  end
`endif

endmodule
