// Tentative decision trellis

module sol_itr_trellis
  import sol_pkg::*;
#(
    // The unit does not depend on the build, but takes CFG like every other unit
    // verilator lint_off UNUSEDPARAM
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned SIDE_W = 4,
    parameter int unsigned DELAY = 14
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [                 2:0]         count,
    input  logic [           LANES-1:0][Y_W-1:0] y,
    input  logic [           LANES-1:0]         erase,
    input  logic [           LANES-1:0]         aided,
    input  logic [           LANES-1:0]         known,
    input  logic [           LANES-1:0][SIDE_W-1:0] side,
    input  logic                                tracked,
    input  logic [        NOM_TAPS-1:0][GPR_COEF_W-1:0] nominal,
    output logic [                 2:0]         out_count,
    output logic [           LANES-1:0][Y_W-1:0] out_y,
    output logic [           LANES-1:0]         out_dec,
    output logic [           LANES-1:0]         out_erase,
    output logic [           LANES-1:0][SIDE_W-1:0] out_side,
    output logic [           LANES-1:0]         out_valid_err,
    output logic [           LANES-1:0][ERR_W-1:0] out_err,
    output logic [           LANES-1:0][Y_W-1:0] out_level
);

  localparam int unsigned STATE_COUNT = 4;
  localparam int unsigned BRANCH_COUNT = 8;
  localparam int unsigned SUM_W = Y_W + 3;
  localparam int unsigned SQUARE_W = 2 * Y_W - 1;
  localparam int unsigned TOTAL_W = 2 * Y_W + 3;
  localparam int unsigned OFFSET = 1 << (2 * Y_W - 2);
  localparam int unsigned BM_SHIFT = 6;
  localparam int unsigned CHANNEL_W = 2 * Y_W + 1 - BM_SHIFT;
  localparam int unsigned PENALTY = 2048;
  localparam int unsigned BRANCH_W = 12;
  localparam int unsigned PM_W = 15;
  localparam int unsigned SPREAD = 6136;
  localparam int unsigned DEPTH_W = $clog2(DELAY);

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic [BRANCH_W-1:0] branch_t;
  typedef logic [PM_W-1:0] metric_t;
  typedef logic [DELAY-1:0] path_t;

  // Bit waiting for its decision
  typedef struct packed {
    logic              valid;
    logic [Y_W-1:0]    y;
    logic              erase;
    logic [SIDE_W-1:0] side;
    logic              tracked;
  } entry_t;

  if (DELAY < 2 * LANES || DELAY > 32) begin : g_delay_check
    $error("sol_itr_trellis: DELAY must lie in 8 .. 32");
  end

  // Signed tap for a symbol
  function automatic logic signed [SUM_W-1:0] tap_term(logic [GPR_COEF_W-1:0] tap, logic symbol);
    return symbol ? SUM_W'($signed(tap)) : -SUM_W'($signed(tap));
  endfunction

  // Target levels, two clocks behind the nominal input
  y_t                      level_early[BRANCH_COUNT];
  y_t                      level      [BRANCH_COUNT];
  logic [SQUARE_W-1:0]     energy     [BRANCH_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_early <= '{default: '0};
      level       <= '{default: '0};
      energy      <= '{default: '0};
    end else begin
      for (int b = 0; b < BRANCH_COUNT; b++) begin
        logic signed [SUM_W-1:0] sum;
        sum = tap_term(nominal[0], b[0]) + tap_term(nominal[1], b[1]) + tap_term(nominal[2], b[2]);
        if (sum > 2 ** (Y_W - 1) - 1) level_early[b] <= y_t'(2 ** (Y_W - 1) - 1);
        else if (sum < -(2 ** (Y_W - 1))) level_early[b] <= y_t'(-(2 ** (Y_W - 1)));
        else level_early[b] <= y_t'(sum);
        energy[b] <= SQUARE_W'(level_early[b] * level_early[b]);
      end
      level <= level_early;
    end
  end

  // Branch metrics
  logic    [2:0]                      count_a;
  branch_t [LANES-1:0][BRANCH_COUNT-1:0]  branch_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_a  <= '0;
      branch_a <= '0;
    end else begin
      count_a <= count;
      for (int i = 0; i < LANES; i++) begin
        for (int b = 0; b < BRANCH_COUNT; b++) begin
          // The sum lies in 0 .. 65280, so only the kept bits can be set
          // verilator lint_off UNUSEDSIGNAL
          logic signed [TOTAL_W-1:0] total;
          // verilator lint_on UNUSEDSIGNAL
          logic        [CHANNEL_W-1:0] channel;
          // Drop the sample energy, which every branch of the bit shares, and offset the rest
          // to keep it positive. The products and the sum then map onto one multiplier tree.
          total = TOTAL_W'(energy[b]) - TOTAL_W'(2 * $signed(y[i]) * level[b]) + TOTAL_W'(OFFSET);
          channel = erase[i] ? '0 : total[BM_SHIFT+:CHANNEL_W];
          branch_a[i][b] <= BRANCH_W'(channel)
              + ((aided[i] && b[0] != known[i]) ? BRANCH_W'(PENALTY) : '0);
        end
      end
    end
  end

  // Add-compare-select with register exchange
  metric_t metric[STATE_COUNT];
  path_t   path  [STATE_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric <= '{default: '0};
      path   <= '{default: '0};
    end else begin
      metric_t next_metric[STATE_COUNT];
      path_t   next_path  [STATE_COUNT];
      metric_t step_metric[STATE_COUNT];
      path_t   step_path  [STATE_COUNT];
      step_metric = metric;
      step_path   = path;
      for (int i = 0; i < LANES; i++) begin
        if (3'(i) < count_a) begin
          for (int s = 0; s < STATE_COUNT; s++) begin
            metric_t candidate0;
            metric_t candidate1;
            metric_t difference;
            logic    pick;
            candidate0 = step_metric[{1'b0, s[1]}] + PM_W'(branch_a[i][{1'b0, 2'(s)}]);
            candidate1 = step_metric[{1'b1, s[1]}] + PM_W'(branch_a[i][{1'b1, 2'(s)}]);
            difference = candidate0 - candidate1;
            pick = !difference[PM_W-1] && difference != '0;
            next_metric[s] = pick ? candidate1 : candidate0;
            next_path[s] = {step_path[{pick, s[1]}][DELAY-2:0], s[0]};
          end
          step_metric = next_metric;
          step_path   = next_path;
        end
      end
      metric <= step_metric;
      path   <= step_path;
    end
  end

  // Best state by wrapped differences, the lower index on a tie
  logic [1:0] best;

  always_comb begin
    logic [STATE_COUNT-1:0] beaten;
    beaten = '0;
    for (int s = 0; s < STATE_COUNT; s++) begin
      for (int t = 0; t < STATE_COUNT; t++) begin
        metric_t difference;
        difference = metric[s] - metric[t];
        if (t < s && !difference[PM_W-1]) beaten[s] = 1'b1;
        if (t > s && !difference[PM_W-1] && difference != '0) beaten[s] = 1'b1;
      end
    end
    best = 2'd3;
    for (int s = STATE_COUNT - 1; s >= 0; s--) begin
      if (!beaten[s]) best = 2'(s);
    end
  end

  // Bits waiting for their decisions, oldest first
  entry_t line[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line <= '{default: '0};
    end else begin
      for (int j = 0; j < DELAY; j++) begin
        int source;
        source = j + int'(count);
        if (source < DELAY) begin
          line[j] <= line[source];
        end else begin
          line[j].valid   <= 1'b1;
          line[j].y       <= y[source-DELAY];
          line[j].erase   <= erase[source-DELAY];
          line[j].side    <= side[source-DELAY];
          line[j].tracked <= tracked;
        end
      end
    end
  end

  // Decide the oldest bits and form their levels and errors
  logic [1:0] history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history       <= '0;
      out_count     <= '0;
      out_y         <= '0;
      out_dec       <= '0;
      out_erase     <= '0;
      out_side      <= '0;
      out_valid_err <= '0;
      out_err       <= '0;
      out_level     <= '0;
    end else begin
      logic        [       1:0] past;
      path_t                    chosen;
      logic                     decision;
      logic        [DEPTH_W-1:0] depth;
      y_t                       expected;
      logic signed [   Y_W:0]   error;
      past = history;
      chosen = path[best];
      out_count     <= count;
      out_y         <= '0;
      out_dec       <= '0;
      out_erase     <= '0;
      out_side      <= '0;
      out_valid_err <= '0;
      out_err       <= '0;
      out_level     <= '0;
      for (int k = 0; k < LANES; k++) begin
        if (3'(k) < count) begin
          decision = 1'b0;
          if (line[k].valid) begin
            // Step the depth back by the bits in the branch stage, which the exchange lacks yet
            depth = DEPTH_W'(DELAY - 1 - k) - DEPTH_W'(count_a);
            decision = chosen[depth];
            expected = level[{past, decision}];
            error = (Y_W + 1)'($signed(line[k].y)) - (Y_W + 1)'(expected);
            if (error > 2 ** (ERR_W - 1) - 1) error = (Y_W + 1)'(2 ** (ERR_W - 1) - 1);
            else if (error < -(2 ** (ERR_W - 1))) error = (Y_W + 1)'(-(2 ** (ERR_W - 1)));
            out_y[k]         <= line[k].y;
            out_dec[k]       <= decision;
            out_erase[k]     <= line[k].erase;
            out_side[k]      <= line[k].side;
            out_valid_err[k] <= line[k].tracked && !line[k].erase;
            out_err[k]       <= ERR_W'(error);
            out_level[k]     <= expected;
          end
          past = {past[0], decision};
        end
      end
      history <= past;
    end
  end

`ifndef SYNTHESIS
  function automatic bit spread_ok(metric_t metrics[STATE_COUNT]);
    for (int s = 1; s < STATE_COUNT; s++) begin
      logic signed [PM_W-1:0] relative;
      relative = $signed(metrics[s] - metrics[0]);
      if (relative > $signed(PM_W'(SPREAD)) || relative < -$signed(PM_W'(SPREAD))) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 3'(LANES));
  a_metric_spread :
  assert property (@(posedge clk) disable iff (!rst_n) spread_ok(metric));
`endif

endmodule
