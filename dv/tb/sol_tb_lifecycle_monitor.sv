// Scheduler scenario monitor

module sol_tb_lifecycle_monitor (
    input logic clk,
    input logic rst_n,
    input logic read_gate,
    input logic sector_pulse
);

  localparam int unsigned SLOTS = 3;
  localparam int FREE = 0;
  localparam int FILL = 1;
  localparam int READY = 2;
  localparam int ITER = 3;
  localparam int SEND = 4;
  localparam int WAIT = 5;

  typedef enum int {
    WAIT_RELEASE,
    GATE_IN_RETRY,
    PULSE_IN_RETRY,
    CUT,
    PRESSURE_RELEASE,
    SCENARIOS
  } scenario_e;

  string       names       [SCENARIOS] = '{
      "wait_release", "gate_in_retry", "pulse_in_retry", "cut", "pressure_release"
  };
  int          seen        [SCENARIOS];
  string       wanted;
  int          state       [SLOTS];
  int          last_state  [SLOTS];
  int          round       [SLOTS];
  logic        last_fill;
  logic        last_gate;
  bit          all_sent;
  bit          any_waiting;
  bit          in_retry;
  bit          filling;
  bit          freed;

  initial begin
    foreach (seen[k]) seen[k] = 0;
    if (!$value$plusargs("expect_scenarios=%s", wanted)) begin
      wanted = "";
    end
  end

  // Watch the slot states that the scheduler shows at its ports
  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      state[s] = int'(sol_tb.u_dut.u_itc.slot_state[s]);
      round[s] = int'(sol_tb.u_dut.u_itc.slot_round[s]);
    end
    if (rst_n) begin
      all_sent = 1'b1;
      any_waiting = 1'b0;
      in_retry = 1'b0;
      filling = 1'b0;
      freed = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        filling |= (last_state[s] == FILL);
        freed |= (last_state[s] == WAIT && state[s] == FREE);
        all_sent &= (last_state[s] == SEND || last_state[s] == WAIT);
        any_waiting |= (last_state[s] == WAIT);
        in_retry |= (round[s] != 0 && (state[s] == READY || state[s] == ITER));
      end

      // Count an allocation while every slot was sent or waiting
      if (sol_tb.u_dut.u_itc.fill.valid && !last_fill && all_sent && any_waiting) begin
        seen[WAIT_RELEASE]++;
        $display("monitor: a waiting slot was released for a new sector at time %0t", $time);
      end
      if (last_gate && !read_gate && in_retry) begin
        seen[GATE_IN_RETRY]++;
        $display("monitor: read gate fell during a retry round at time %0t", $time);
      end
      if (sector_pulse && read_gate && in_retry) begin
        seen[PULSE_IN_RETRY]++;
        $display("monitor: sector pulse during a retry round at time %0t", $time);
      end
      // Count a waiting slot freed while another fills
      // A verdict can free it too, so a case that expects this holds its verdicts back.
      if (filling && freed) begin
        seen[PRESSURE_RELEASE]++;
        $display("monitor: a waiting slot was freed while a sector fills at time %0t", $time);
      end
      if (sol_tb.u_dut.u_itc.evt.cut) begin
        seen[CUT]++;
      end
    end
    last_fill <= sol_tb.u_dut.u_itc.fill.valid;
    last_gate <= read_gate;
    for (int s = 0; s < SLOTS; s++) begin
      last_state[s] <= state[s];
    end
  end

  function automatic bit listed(input string name);
    string list = {",", wanted, ","};
    string item = {",", name, ","};
    for (int k = 0; k + item.len() <= list.len(); k++) begin
      if (list.substr(k, k + item.len() - 1) == item) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check at the end that every expected scenario happened
  task automatic finish(output int passed, output int failed);
    passed = 0;
    failed = 0;
    for (int k = 0; k < SCENARIOS; k++) begin
      if (listed(names[k])) begin
        if (seen[k] != 0) begin
          passed++;
          $display("monitor: %s seen %0d times", names[k], seen[k]);
        end else begin
          failed++;
          $display("monitor: FAIL %s never happened", names[k]);
        end
      end else if (seen[k] != 0) begin
        $display("monitor: %s seen %0d times", names[k], seen[k]);
      end
    end
  endtask

endmodule
