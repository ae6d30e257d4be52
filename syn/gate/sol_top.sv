// Netlist stand-in for the testbench

module sol_top
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [  NREADERS-1:0][     LANES-1:0][ADC_W-1:0] adc_data,
    input  logic                                             read_gate,
    input  logic                                             sector_pulse,
    output logic [   NTRACKS-1:0]                            llr_tvalid,
    input  logic [   NTRACKS-1:0]                            llr_tready,
    output logic [   NTRACKS-1:0][    BEAT_W-1:0]            llr_tdata,
    output logic [   NTRACKS-1:0][LLR_USER_W-1:0]            llr_tuser,
    output logic [   NTRACKS-1:0]                            llr_tlast,
    input  logic [   NTRACKS-1:0]                            ext_tvalid,
    output logic [   NTRACKS-1:0]                            ext_tready,
    input  logic [   NTRACKS-1:0][    BEAT_W-1:0]            ext_tdata,
    input  logic [   NTRACKS-1:0][EXT_USER_W-1:0]            ext_tuser,
    input  logic [   NTRACKS-1:0]                            ext_tlast,
    input  logic                                             psel,
    input  logic                                             penable,
    input  logic                                             pwrite,
    input  logic [APB_ADDR_W-1:0]                            paddr,
    input  logic [           2:0]                            pprot,
    input  logic [APB_DATA_W-1:0]                            pwdata,
    input  logic [           3:0]                            pstrb,
    output logic [APB_DATA_W-1:0]                            prdata,
    output logic                                             pready,
    output logic                                             pslverr,
    output logic                                             irq
);

  // The netlist's own top, renamed when it is read
  sol_top_netlist u_netlist (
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

  // Hold the testbench's internal probes idle, because the netlist is flat. A
  // case that needs them (an expected scheduler scenario, the activity at a
  // reset or the canceller's tap write-backs) fails on the netlist.
  if (1) begin : u_itc
    sol_slot_state_e [SLOTS-1:0] slot_state;
    logic [SLOTS-1:0][ROUND_W-1:0] slot_round;
    sol_fill_t fill;
    sol_itc_evt_t evt;
    assign slot_state = sol_slot_state_e'('0);
    assign slot_round = '0;
    assign fill = '0;
    assign evt = '0;
  end

  for (genvar t = 0; t < NTRACKS; t++) begin : g_track
    if (1) begin : u_eq2d
      struct packed {logic valid;} out;
      assign out = '0;
    end
    if (1) begin : u_row
      struct packed {logic valid;} in[NWINDOWS];
      for (genvar w = 0; w < NWINDOWS; w++) begin : g_window
        assign in[w] = '0;
      end
    end
    if (NTRACKS > 1) begin : g_2d
      if (1) begin : u_iti
        logic [NEIGHBORS-1:0][ITI_TAPS-1:0][ITI_COEF_W-1:0] taps_next;
        logic taps_next_valid;
        assign taps_next = '0;
        assign taps_next_valid = 1'b0;
      end
    end
  end

  // Control outputs known out of reset
  logic [2*NTRACKS+2:0] control;
  assign control = {llr_tvalid, ext_tready, pready, pslverr, irq};

  assert property (@(posedge clk) rst_n |-> !$isunknown(control))
  else $error("sol_top: control output unknown out of reset (%b)", control);

endmodule
