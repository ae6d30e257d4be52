// Top-level cover points

module sol_cover_top
  import sol_pkg::*;
  import sol_itc_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [NTRACKS-1:0]                        llr_tvalid,
    input logic [NTRACKS-1:0]                        llr_tready,
    input logic [NTRACKS-1:0][LLR_USER_W-1:0]        llr_tuser,
    input logic [NTRACKS-1:0]                        llr_tlast,
    input logic [NTRACKS-1:0]                        ext_tvalid,
    input logic [NTRACKS-1:0]                        ext_tready,
    input logic [NTRACKS-1:0][EXT_USER_W-1:0]        ext_tuser,
    input logic [NTRACKS-1:0]                        ext_tlast,
    input logic                                      psel,
    input logic                                      penable,
    input logic                                      pwrite,
    input logic                                      pready,
    input logic                                      pslverr,
    input logic                                      irq,
    input logic                                      read_gate,
    input logic [NREADERS-1:0][LANES-1:0][ADC_W-1:0] adc_data,
    input logic                                      sector_start,
    input logic                                      start_bank,
    input logic                                      writer_bank,
    input sol_set_t                                  bank [2],
    input sol_aligned_t                              aligned,
    input sol_sync_evt_t                             sync_evt,
    input sol_eq_desc_t [NTRACKS-1:0]                eq_desc,
    input sol_slot_state_e [SLOTS-1:0]               slot_state,
    input logic [SLOTS-1:0][ROUND_W-1:0]             slot_round,
    input sol_pass_cmd_t                             pass_cmd,
    input logic                                      stat_valid,
    input logic [NTRACKS-1:0]                        iti_next_valid,
    input sol_row_out_t                              row_out [NTRACKS][NWINDOWS],
    input sol_wb_t [NWINDOWS-1:0]                    lane_wb [NTRACKS]
);

  // Reset release
  logic reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  COVER_RESET :
  cover property (@(posedge clk) rst_n && reset_seen && psel);
  COVER_IRQ :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  COVER_REGS :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite && pready && !pslverr);
  COVER_STAT :
  cover property (@(posedge clk) disable iff (!rst_n) stat_valid);

  // Sample path
  sol_set_t start_set;
  logic     started;
  logic     started_bank;
  logic     erased;
  logic     skewed;

  // Read the sector's bank one clock after its start, because the pulse copies the shadow set into it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      started_bank <= 1'b0;
    end else begin
      started <= sector_start;
      started_bank <= start_bank;
    end
  end

  assign start_set = bank[started_bank];
  assign erased = aligned.valid && (aligned.erase != '0);
  assign skewed = sync_evt.skew != '0;

  COVER_ADC :
  cover property (@(posedge clk) disable iff (!rst_n) read_gate && adc_data != '0);
  COVER_FE :
  cover property (@(posedge clk) disable iff (!rst_n)
    started && !start_set.fe.gain_freeze && !start_set.fe.baseline_freeze && start_set.fe.asym != '0);
  COVER_FREEZE :
  cover property (@(posedge clk) disable iff (!rst_n)
    started && start_set.fe.gain_freeze && start_set.fe.baseline_freeze
    && start_set.eq[0].tap_freeze && start_set.eq[0].target_freeze);
  COVER_TA :
  cover property (@(posedge clk) disable iff (!rst_n) erased);
  COVER_SYNC :
  cover property (@(posedge clk) disable iff (!rst_n) sync_evt.valid && !sync_evt.sync_fail && !sync_evt.aborted);
  COVER_SKEW :
  cover property (@(posedge clk) disable iff (!rst_n) sync_evt.valid && !sync_evt.sync_fail && skewed);

  // Slots and passes
  logic all_busy;

  always_comb begin
    all_busy = 1'b1;
    for (int s = 0; s < SLOTS; s++) if (slot_state[s] == SLOT_FREE) all_busy = 1'b0;
  end

  COVER_SBUF :
  cover property (@(posedge clk) disable iff (!rst_n) all_busy);
  COVER_OTF :
  cover property (@(posedge clk) disable iff (!rst_n) pass_cmd.start && !pass_cmd.first_pass);
  COVER_RETRY :
  cover property (@(posedge clk) disable iff (!rst_n) pass_cmd.start && slot_round[pass_cmd.slot] != '0);

  // Message flags per track
  for (genvar t = 0; t < NTRACKS; t++) begin : g_track
    sol_llr_user_t llr_user;
    sol_ext_user_t ext_user;
    logic          llr_beat;
    logic          llr_end;
    logic          ext_end;

    assign llr_user = sol_llr_user_t'(llr_tuser[t]);
    assign ext_user = sol_ext_user_t'(ext_tuser[t]);
    assign llr_beat = llr_tvalid[t] && llr_tready[t];
    assign llr_end  = llr_beat && llr_tlast[t];
    assign ext_end  = ext_tvalid[t] && ext_tready[t] && ext_tlast[t];

    COVER_EQ :
    cover property (@(posedge clk) disable iff (!rst_n) eq_desc[t].valid && !bank[writer_bank].eq[t].tap_freeze);
    COVER_GPR :
    cover property (@(posedge clk) disable iff (!rst_n)
      eq_desc[t].valid && !bank[writer_bank].eq[t].target_freeze
      && eq_desc[t].target != bank[writer_bank].eq[t].target);
    COVER_ROW :
    cover property (@(posedge clk) disable iff (!rst_n) row_out[t][NWINDOWS-1].valid);
    COVER_COL :
    cover property (@(posedge clk) disable iff (!rst_n) lane_wb[t][0].valid && lane_wb[t][0].changed);

    COVER_LLR :
    cover property (@(posedge clk) disable iff (!rst_n) llr_tvalid[t] && !llr_tready[t]);
    COVER_1 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.aborted);
    COVER_2 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.missing);
    COVER_3 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.round != '0);
    COVER_11 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.count > 1);
    COVER_SYNC_FAIL :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.sync_fail);
    COVER_OVERRUN :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.overrun);
    COVER_CUT :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.cut);
    COVER_EXT :
    cover property (@(posedge clk) disable iff (!rst_n) ext_end && !ext_user.pass);
    COVER_PASS :
    cover property (@(posedge clk) disable iff (!rst_n) ext_end && ext_user.pass);
  end

  // Canceller taps written back, which a single-track build has none of
  if (NTRACKS > 1) begin : g_iti
    COVER_ITI :
    cover property (@(posedge clk) disable iff (!rst_n) iti_next_valid != '0);
  end

endmodule

bind sol_top sol_cover_top u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .llr_tvalid    (llr_tvalid),
    .llr_tready    (llr_tready),
    .llr_tuser     (llr_tuser),
    .llr_tlast     (llr_tlast),
    .ext_tvalid    (ext_tvalid),
    .ext_tready    (ext_tready),
    .ext_tuser     (ext_tuser),
    .ext_tlast     (ext_tlast),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .read_gate     (read_gate_q),
    .adc_data      (adc_q),
    .sector_start  (sector_start),
    .start_bank    (start_bank),
    .writer_bank   (writer_bank_q),
    .bank          (bank),
    .aligned       (aligned),
    .sync_evt      (sync_evt),
    .eq_desc       (eq_desc),
    .slot_state    (slot_state),
    .slot_round    (slot_round),
    .pass_cmd      (pass_cmd),
    .stat_valid    (stat_valid),
    .iti_next_valid(iti_next_valid),
    .row_out       (row_out),
    .lane_wb       (lane_wb)
);
