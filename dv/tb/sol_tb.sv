// Top-level testbench

module sol_tb;
  import sol_pkg::*;

  localparam int unsigned DEFAULT_TIMEOUT = 2_000_000;
  localparam int unsigned DEFAULT_DRAIN = 2000;
  localparam int unsigned PROGRESS_EVERY = 50_000;

  logic                                             clk;
  logic                                             rst_n;
  logic [          31:0]                            cycle;
  logic [  NREADERS-1:0][     LANES-1:0][ADC_W-1:0] adc_data;
  logic                                             read_gate;
  logic                                             sector_pulse;
  logic [   NTRACKS-1:0]                            llr_tvalid;
  logic [   NTRACKS-1:0]                            llr_tready;
  logic [   NTRACKS-1:0][    BEAT_W-1:0]            llr_tdata;
  logic [   NTRACKS-1:0][LLR_USER_W-1:0]            llr_tuser;
  logic [   NTRACKS-1:0]                            llr_tlast;
  logic [   NTRACKS-1:0]                            ext_tvalid;
  logic [   NTRACKS-1:0]                            ext_tready;
  logic [   NTRACKS-1:0][    BEAT_W-1:0]            ext_tdata;
  logic [   NTRACKS-1:0][EXT_USER_W-1:0]            ext_tuser;
  logic [   NTRACKS-1:0]                            ext_tlast;
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic [APB_ADDR_W-1:0]                            paddr;
  logic [           2:0]                            pprot;
  logic [APB_DATA_W-1:0]                            pwdata;
  logic [           3:0]                            pstrb;
  logic [APB_DATA_W-1:0]                            prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             irq;

  logic                                             stim_done;
  logic                                             apb_done;
  int                                               apb_passed;
  int                                               apb_failed;
  logic [   NTRACKS-1:0]                            board_done;
  logic [   NTRACKS-1:0]                            verdicts_done;
  logic [   NTRACKS-1:0]                            msg_done;
  logic [   NTRACKS-1:0][     TAG_W-1:0]            msg_tag;
  logic [   NTRACKS-1:0][   ROUND_W-1:0]            msg_round;
  int                                               board_passed  [NTRACKS];
  int                                               board_failed  [NTRACKS];
  int                                               board_extra   [NTRACKS];
  int                                               verdicts_lost [NTRACKS];
  int                                               bit_errors    [NTRACKS];
  int                                               bit_below_floor [NTRACKS];
  int                                               bits_checked  [NTRACKS];
  int                                               bit_messages  [NTRACKS];
  int                                               bit_unmatched [NTRACKS];
  int                                               bit_missing   [NTRACKS];
  int                                               bit_limit;
  string                                            bit_limit_from;

  int                                               reset_passed;
  int                                               reset_failed;
  int                                               resets;
  logic                                             was_in_reset;
  logic                                             in_wait_state;
  logic                                             first_clock;
  logic                                             has_operated;
  bit                                               offer_after_reset;
  logic [   NTRACKS-1:0]                            writing;
  logic [   NTRACKS-1:0][  NWINDOWS-1:0]            passing;
  logic [           7:0]                            fill_history;
  logic [           7:0]                            pass_history;
  string                                            activity;
  string                                            wanted;

  int                                               latency_expected;
  int                                               latency_measured;
  int                                               latency_failed;
  int                                               latency_worst;
  longint                                           latency_total;
  int                                               latency_limit;
  int                                               sector_clocks;

  int                                               taps_passed   [NTRACKS];
  int                                               taps_failed   [NTRACKS];
  int                                               taps_left     [NTRACKS];

  int                                               scenario_passed;
  int                                               scenario_failed;
  int                                               timeout;
  int                                               drain;
  int                                               total_passed;
  int                                               total_failed;

  // Generate the 400 MHz clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  sol_top #(
      .CFG(SOL_CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc_data    (adc_data),
      .read_gate   (read_gate),
      .sector_pulse(sector_pulse),
      .llr_tvalid  (llr_tvalid),
      .llr_tready  (llr_tready),
      .llr_tdata   (llr_tdata),
      .llr_tuser   (llr_tuser),
      .llr_tlast   (llr_tlast),
      .ext_tvalid  (ext_tvalid),
      .ext_tready  (ext_tready),
      .ext_tdata   (ext_tdata),
      .ext_tuser   (ext_tuser),
      .ext_tlast   (ext_tlast),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pprot       (pprot),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq)
  );

  // Sample source and register master
  sol_tb_adc u_adc (
      .clk         (clk),
      .cycle       (cycle),
      .rst_n       (rst_n),
      .adc_data    (adc_data),
      .read_gate   (read_gate),
      .sector_pulse(sector_pulse),
      .done        (stim_done)
  );

  sol_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pprot  (pprot),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .done   (apb_done),
      .passed (apb_passed),
      .failed (apb_failed)
  );

  sol_tb_lifecycle_monitor u_lifecycle (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_gate   (read_gate),
      .sector_pulse(sector_pulse)
  );

  // Decoder, scoreboard and checks per track
  for (genvar t = 0; t < NTRACKS; t++) begin : g_track
    sol_tb_decoder #(
        .TRACK(t)
    ) u_decoder (
        .clk       (clk),
        .rst_n     (rst_n),
        .cycle     (cycle),
        .llr_tvalid(llr_tvalid[t]),
        .llr_tready(llr_tready[t]),
        .msg_done  (msg_done[t]),
        .msg_tag   (msg_tag[t]),
        .msg_round (msg_round[t]),
        .ext_tvalid(ext_tvalid[t]),
        .ext_tready(ext_tready[t]),
        .ext_tdata (ext_tdata[t]),
        .ext_tuser (ext_tuser[t]),
        .ext_tlast (ext_tlast[t]),
        .done      (verdicts_done[t]),
        .lost      (verdicts_lost[t])
    );

    sol_tb_scoreboard #(
        .TRACK(t)
    ) u_scoreboard (
        .clk      (clk),
        .rst_n    (rst_n),
        .cycle    (cycle),
        .tvalid   (llr_tvalid[t]),
        .tready   (llr_tready[t]),
        .tdata    (llr_tdata[t]),
        .tuser    (llr_tuser[t]),
        .tlast    (llr_tlast[t]),
        .msg_done (msg_done[t]),
        .msg_tag  (msg_tag[t]),
        .msg_round(msg_round[t]),
        .done     (board_done[t]),
        .passed   (board_passed[t]),
        .failed   (board_failed[t]),
        .extra    (board_extra[t])
    );

    sol_tb_bit_check #(
        .TRACK(t)
    ) u_bit_check (
        .clk        (clk),
        .rst_n      (rst_n),
        .cycle      (cycle),
        .tvalid     (llr_tvalid[t]),
        .tready     (llr_tready[t]),
        .tdata      (llr_tdata[t]),
        .tuser      (llr_tuser[t]),
        .tlast      (llr_tlast[t]),
        .errors     (bit_errors[t]),
        .below_floor(bit_below_floor[t]),
        .bits       (bits_checked[t]),
        .messages   (bit_messages[t]),
        .unmatched  (bit_unmatched[t]),
        .undelivered(bit_missing[t])
    );

    sol_tb_axis_check #(
        .DATA_W          (BEAT_W),
        .USER_W          (LLR_USER_W),
        .DESIGN_IS_MASTER(1'b1),
        .NAME            ($sformatf("llr%0d", t))
    ) u_llr_check (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(llr_tvalid[t]),
        .tready(llr_tready[t]),
        .tdata (llr_tdata[t]),
        .tuser (llr_tuser[t]),
        .tlast (llr_tlast[t])
    );

    sol_tb_axis_check #(
        .DATA_W          (BEAT_W),
        .USER_W          (EXT_USER_W),
        .DESIGN_IS_MASTER(1'b0),
        .NAME            ($sformatf("ext%0d", t))
    ) u_ext_check (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(ext_tvalid[t]),
        .tready(ext_tready[t]),
        .tdata (ext_tdata[t]),
        .tuser (ext_tuser[t]),
        .tlast (ext_tlast[t])
    );
  end

  // Time every sector from its last sample to its last beat
  sol_tb_latency u_latency (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .tvalid       (llr_tvalid),
      .tready       (llr_tready),
      .tuser        (llr_tuser),
      .tlast        (llr_tlast),
      .expected     (latency_expected),
      .measured     (latency_measured),
      .failed       (latency_failed),
      .worst        (latency_worst),
      .total        (latency_total),
      .limit        (latency_limit),
      .sector_clocks(sector_clocks)
  );

  // Compare the canceller's tap write-backs with the model
  if (NTRACKS > 1) begin : g_taps
    for (genvar t = 0; t < NTRACKS; t++) begin : g_track
      sol_tb_taps_monitor #(
          .TRACK(t)
      ) u_taps_monitor (
          .clk   (clk),
          .rst_n (rst_n),
          .cycle (cycle),
          .taps  (u_dut.g_track[t].g_2d.u_iti.taps_next),
          .valid (u_dut.g_track[t].g_2d.u_iti.taps_next_valid),
          .passed(taps_passed[t]),
          .failed(taps_failed[t]),
          .left  (taps_left[t])
      );
    end
  end else begin : g_no_taps
    assign taps_passed[0] = 0;
    assign taps_failed[0] = 0;
    assign taps_left[0]   = 0;
  end

`ifdef SOL_TB_BOUNDARY
  // Compare unit boundaries with the model traces
  localparam int unsigned BOUNDARIES = 3;
  localparam int unsigned ROW_IN_W = 1 + EQ_W + APRI_W;

  int boundary_passed[BOUNDARIES*NTRACKS];
  int boundary_failed[BOUNDARIES*NTRACKS];

  for (genvar t = 0; t < NTRACKS; t++) begin : g_boundary
    logic [NWINDOWS-1:0]               in_valid;
    logic [NWINDOWS-1:0][ROW_IN_W-1:0] in_value;
    logic [NWINDOWS-1:0]               row_valid;
    logic [NWINDOWS-1:0][    LLRW-1:0] row_value;
    logic [NWINDOWS-1:0]               wb_valid;
    logic [NWINDOWS-1:0][  2*LLRW-1:0] wb_value;

    always_comb begin
      for (int w = 0; w < NWINDOWS; w++) begin
        in_valid[w] = u_dut.g_track[t].u_row.in[w].valid;
        in_value[w] = {
          u_dut.g_track[t].u_row.in[w].erase,
          u_dut.g_track[t].u_row.in[w].z,
          u_dut.g_track[t].u_row.in[w].apriori
        };
      end
    end

    for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
      assign row_valid[w] = u_dut.g_track[t].u_row.out[w].valid;
      assign row_value[w] = u_dut.g_track[t].u_row.out[w].le_row;
`ifdef SOL_TB_COL_BOUNDARY
      if (NTRACKS > 1) begin : g_col
        assign wb_valid[w] = u_dut.u_col.wb[t][w].valid;
        assign wb_value[w] = {u_dut.u_col.wb[t][w].le_col, u_dut.u_col.wb[t][w].l_out};
      end else begin : g_no_col
        assign wb_valid[w] = 1'b0;
        assign wb_value[w] = '0;
      end
`else
      assign wb_valid[w] = 1'b0;
      assign wb_value[w] = '0;
`endif
    end

    sol_tb_lane_monitor #(
        .VALUE_W(ROW_IN_W),
        .NAME   ($sformatf("row_in%0d", t)),
        .FILE   ($sformatf("row_in_t%0d.txt", t))
    ) u_row_in_monitor (
        .clk   (clk),
        .rst_n (rst_n),
        .valid (in_valid),
        .value (in_value),
        .passed(boundary_passed[BOUNDARIES*t+2]),
        .failed(boundary_failed[BOUNDARIES*t+2])
    );

    sol_tb_lane_monitor #(
        .VALUE_W(LLRW),
        .NAME   ($sformatf("row%0d", t)),
        .FILE   ($sformatf("row_t%0d.txt", t))
    ) u_row_monitor (
        .clk   (clk),
        .rst_n (rst_n),
        .valid (row_valid),
        .value (row_value),
        .passed(boundary_passed[BOUNDARIES*t]),
        .failed(boundary_failed[BOUNDARIES*t])
    );

    sol_tb_lane_monitor #(
        .VALUE_W(2 * LLRW),
        .NAME   ($sformatf("col%0d", t)),
        .FILE   ($sformatf("wb_t%0d.txt", t))
    ) u_wb_monitor (
        .clk   (clk),
        .rst_n (rst_n),
        .valid (wb_valid),
        .value (wb_value),
        .passed(boundary_passed[BOUNDARIES*t+1]),
        .failed(boundary_failed[BOUNDARIES*t+1])
    );
  end
`endif

  // Check the register port and interrupt
  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("apb: pready unknown in an access phase");

  a_apb_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("apb: read data unknown when ready");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq unknown");

  // Accept no transfer in reset
  for (genvar t = 0; t < NTRACKS; t++) begin : g_reset_check
    a_llr_none_in_reset :
    assert property (@(posedge clk) rst_n !== 1'b1 |-> !(llr_tvalid[t] && llr_tready[t]))
    else $error("llr%0d: beat transferred in reset", t);

    a_ext_none_in_reset :
    assert property (@(posedge clk) rst_n !== 1'b1 |-> !(ext_tvalid[t] && ext_tready[t]))
    else $error("ext%0d: verdict beat transferred in reset", t);
  end

  a_apb_none_in_reset :
  assert property (@(posedge clk) rst_n !== 1'b1 |-> !(psel && penable && pready))
  else $error("apb: access completed in reset");

  // Note what the block was doing when reset was asserted
  // The writer and the pass engine are seen at the equalizer outputs and the row detector inputs.
  for (genvar t = 0; t < NTRACKS; t++) begin : g_activity
    assign writing[t] = u_dut.g_track[t].u_eq2d.out.valid;
    for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
      assign passing[t][w] = u_dut.g_track[t].u_row.in[w].valid;
    end
  end

  always @(posedge clk) begin
    fill_history <= {fill_history[6:0], |writing};
    pass_history <= {pass_history[6:0], |passing};
  end

  always @(negedge rst_n) begin
    if (has_operated) begin
      activity = "";
      if (|fill_history || |writing) activity = {activity, " fill"};
      if (|pass_history || |passing) activity = {activity, " pass"};
      if (|(llr_tvalid & ~llr_tready)) activity = {activity, " send_stalled"};
      else if (|llr_tvalid) activity = {activity, " send"};
      if (psel && penable && pwrite) activity = {activity, " apb_write"};
      $display("tb: reset asserted at cycle %0d during:%s", cycle, activity == "" ? " nothing" : activity);
      if ($value$plusargs("reset_during=%s", wanted)) begin
        if (!has_word(activity, wanted)) begin
          $display("tb: FAIL reset at cycle %0d was meant to fall during %s", cycle, wanted);
          reset_failed++;
        end else begin
          reset_passed++;
        end
      end
    end
  end

  function automatic bit has_word(input string text, input string word);
    for (int i = 0; i + word.len() <= text.len(); i++) begin
      if (text.substr(i, i + word.len() - 1) == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check the ports in and after reset
  // An access that is in its access phase at the first clock after reset must see one wait state and
  // then complete, which is how the block holds an access that was started in reset.
  initial begin
    reset_passed  = 0;
    reset_failed  = 0;
    resets        = 0;
    was_in_reset  = 1'b0;
    in_wait_state = 1'b0;
    first_clock   = 1'b0;
    has_operated  = 1'b0;
    fill_history  = '0;
    pass_history  = '0;
    offer_after_reset = $test$plusargs("ready_in_reset");
  end

  // Check the streams in the first clocks after a reset in mid-traffic
  // The sink holds TREADY high through reset and the decoder offers a verdict beat from the first edge of
  // operation, so every LLR stream sees TREADY at that edge and every verdict stream takes the beat at the next.
  always @(posedge clk) begin
    first_clock  <= 1'b0;
    has_operated <= has_operated || rst_n === 1'b1;
    if (offer_after_reset && rst_n === 1'b1 && was_in_reset && has_operated) begin
      first_clock <= 1'b1;
      if (llr_tready !== '1) begin
        $display("tb: FAIL sink not ready in the first clock after reset (llr_tready %b)", llr_tready);
        reset_failed++;
      end
    end
    if (first_clock) begin
      for (int t = 0; t < NTRACKS; t++) begin
        if (ext_tvalid[t] === 1'b1 && ext_tready[t] === 1'b1) begin
          $display("tb: verdict beat of track %0d offered in the first clock after reset taken at cycle %0d",
                   t, cycle);
          reset_passed++;
        end else begin
          $display("tb: FAIL verdict beat of track %0d not taken at cycle %0d (tvalid %b tready %b)", t,
                   cycle, ext_tvalid[t], ext_tready[t]);
          reset_failed++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if ({pready, pslverr, irq, llr_tvalid, ext_tready} !== '0) begin
        if (reset_failed < 4) begin
          $display("tb: FAIL port active in reset at cycle %0d (pready %b pslverr %b irq %b)",
                   cycle, pready, pslverr, irq);
          $display("tb:   llr_tvalid %b ext_tready %b", llr_tvalid, ext_tready);
        end
        reset_failed++;
      end
    end
    was_in_reset <= (rst_n === 1'b0);
  end

  always @(posedge clk) begin
    in_wait_state <= 1'b0;
    if (rst_n === 1'b1 && was_in_reset) begin
      resets++;
      if (psel && penable) begin
        if (pready !== 1'b0) begin
          $display("tb: FAIL no wait state for the access to %h in the first clock after reset %0d",
                   paddr, resets);
          reset_failed++;
        end
        in_wait_state <= 1'b1;
      end else begin
        $display("tb: reset %0d ended at cycle %0d with %s", resets, cycle,
                 psel ? "an access in its setup phase" : "the register bus idle");
      end
    end
    if (in_wait_state) begin
      if (psel && penable && pready === 1'b1) begin
        $display("tb: access to %h in the first clock after reset %0d completed at cycle %0d",
                 paddr, resets, cycle);
        reset_passed++;
      end else begin
        $display("tb: FAIL access to %h in the first clock after reset %0d did not complete",
                 paddr, resets);
        reset_failed++;
      end
    end
  end

  // Report the results
  task automatic report(input bit timed_out);
    u_lifecycle.finish(scenario_passed, scenario_failed);
    total_passed = apb_passed + reset_passed + scenario_passed;
    total_failed = apb_failed + reset_failed + scenario_failed;
`ifdef SOL_TB_BOUNDARY
    for (int k = 0; k < BOUNDARIES * NTRACKS; k++) begin
      if (boundary_passed[k] + boundary_failed[k] != 0) begin
        $display("boundary %s of track %0d: %0d lane entries matched, %0d differed",
                 (k % BOUNDARIES == 0) ? "row out" : (k % BOUNDARIES == 1) ? "col wb" : "row in",
                 k / BOUNDARIES, boundary_passed[k], boundary_failed[k]);
      end
      total_passed += (boundary_failed[k] == 0 && boundary_passed[k] != 0) ? 1 : 0;
      total_failed += (boundary_failed[k] != 0) ? 1 : 0;
    end
`endif
    for (int t = 0; t < NTRACKS; t++) begin
      total_passed += taps_passed[t];
      total_failed += taps_failed[t];
      if (taps_left[t] != 0) begin
        $display("taps %0d: FAIL %0d of the model's updates never came", t, taps_left[t]);
        total_failed++;
      end
      total_passed += board_passed[t];
      total_failed += board_failed[t] + board_extra[t] + (verdicts_lost[t] != 0 ? 1 : 0);
      if (!board_done[t]) begin
        $display("scoreboard %0d: FAIL messages still missing at the end", t);
        total_failed++;
      end
    end
    if (latency_expected != 0) begin
      $display("latency: %0d of %0d sectors measured, worst %0d clocks (%.3f T), mean %.0f clocks (%.3f T), limit %0d",
               latency_measured, latency_expected, latency_worst,
               real'(latency_worst) / sector_clocks,
               real'(latency_total) / (latency_measured > 0 ? latency_measured : 1),
               real'(latency_total) / (latency_measured > 0 ? latency_measured : 1) / sector_clocks,
               latency_limit);
      total_passed += (latency_failed == 0 && latency_measured == latency_expected) ? 1 : 0;
      total_failed += latency_failed + (latency_expected - latency_measured);
    end

    // Hold every track's hard-decision errors to the case limit
    for (int t = 0; t < NTRACKS; t++) begin
      $display("bit errors of track %0d: %0d in %0d bits over %0d data messages, limit %0d (%s)%s",
               t, bit_errors[t], bits_checked[t], bit_messages[t], bit_limit, bit_limit_from,
               (bit_errors[t] > bit_limit) ? ", FAIL" : "");
      if (bit_missing[t] != 0) begin
        $display("bit check %0d: FAIL %0d written sectors delivered no decisions", t, bit_missing[t]);
      end
      if (bit_below_floor[t] != 0) begin
        $display("bit check %0d: FAIL %0d right decisions below the LLR floor", t, bit_below_floor[t]);
      end
      if (bit_errors[t] > bit_limit || bit_unmatched[t] != 0 || bit_missing[t] != 0
          || bit_below_floor[t] != 0) begin
        total_failed++;
      end else begin
        total_passed++;
      end
    end
    if (timed_out) begin
      total_failed++;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "test failed");
    end
    $finish;
  endtask

  // Finish when every source and scoreboard is done
  initial begin
    timeout = DEFAULT_TIMEOUT;
    drain   = DEFAULT_DRAIN;
    bit_limit      = 0;
    bit_limit_from = "default";
    if ($value$plusargs("bit_errors=%d", bit_limit)) begin
      bit_limit_from = "case";
    end
    $display("tb: at most %0d bit errors per track (%s limit)", bit_limit, bit_limit_from);
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("drain=%d", drain));
    wait (stim_done && apb_done && (&board_done) && (&verdicts_done));
    $display("tb: all messages seen at cycle %0d, draining %0d cycles", cycle, drain);
    repeat (drain) @(posedge clk);
    report(1'b0);
  end

  // Watchdog and progress
  always @(posedge clk) begin
    if (cycle != 0 && cycle % PROGRESS_EVERY == 0) begin
      $display("tb: cycle %0d, messages matched %0d", cycle, board_passed.sum());
    end
    if (int'(cycle) >= timeout) begin
      $display("tb: FAIL watchdog expired at cycle %0d", cycle);
      report(1'b1);
    end
  end

endmodule
