// Solingen-TDMR read detector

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

  // Formatter and ADC registers
  logic                                                   read_gate_q;
  logic                                                   sector_pulse_q;
  logic                                                   sector_start;
  logic            [NREADERS-1:0][  LANES-1:0][ADC_W-1:0] adc_q;

  // Settings
  sol_set_t                                               bank             [       2];
  logic                                                   start_bank;
  sol_fe_set_t                                            fe_bank          [       2];
  sol_itr_set_t                                           itr_bank         [       2];
  sol_sync_set_t                                          sync_bank        [       2];
  logic            [   POS_W-1:0]                         sector_bits_bank [       2];
  logic                                                   writer_bank_q;

  // Sample path
  sol_bits_t                                              reader_bits      [NREADERS];
  sol_itr_corr_t                                          reader_corr      [NREADERS];
  sol_itr_corr_t                                          reader_corr_q    [NREADERS];
  logic                                                   skew_clear;
  logic                                                   skew_load;
  logic            [NREADERS-1:0][ SKEW_W-1:0]            skew_value;
  logic            [NREADERS-1:0][ SKEW_W-1:0]            skew_stored;
  logic            [NREADERS-1:0]                         skew_valid;
  logic            [ NTRACKS-1:0]                         eq_target_valid;
  logic            [ NTRACKS-1:0][MEM-1:0][GPR_COEF_W-1:0] eq_target;
  sol_aligned_t                                           aligned;
  sol_sync_evt_t                                          sync_evt;
  sol_wr_req_t     [ NTRACKS-1:0]                         wr;
  sol_eq_desc_t    [ NTRACKS-1:0]                         eq_desc;

  // Sector buffers and lanes
  sol_lane_rd_t    [NWINDOWS-1:0]                         lane_rd          [ NTRACKS];
  sol_lane_rd_t    [NWINDOWS-1:0]                         lane_rd_late     [ NTRACKS];
  sol_wb_t         [NWINDOWS-1:0]                         lane_wb          [ NTRACKS];
  // These feed the canceller and the column stage, which a single-track build leaves out.
  /* verilator lint_off UNUSEDSIGNAL */
  sol_lane_rd_t                                           lane_rd_late_list[ NTRACKS] [NWINDOWS];
  sol_iti_set_t                                           pass_iti         [ NTRACKS];
  sol_iti_set_t                                           iti_used         [ NTRACKS];
  /* verilator lint_on UNUSEDSIGNAL */
  sol_row_out_t                                           row_out          [ NTRACKS] [NWINDOWS];
  sol_pass_rsp_t   [ NTRACKS-1:0]                         pass_rsp;
  // The decoder valid bits act inside each sector buffer and are kept here for probing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [   SLOTS-1:0]                         dec_valid        [ NTRACKS];
  /* verilator lint_on UNUSEDSIGNAL */

  // Scheduler
  sol_fill_t                                              fill;
  sol_pass_cmd_t                                          pass_cmd;
  sol_geom_t       [   SLOTS-1:0]                         geom;
  sol_slot_state_e [   SLOTS-1:0]                         slot_state;
  logic            [   SLOTS-1:0][  TAG_W-1:0]            slot_tag;
  logic            [   SLOTS-1:0][ROUND_W-1:0]            slot_round;
  logic            [   SLOTS-1:0]                         slot_open;
  // The top reads only the descriptor fields that the lane stages need.
  /* verilator lint_off UNUSEDSIGNAL */
  sol_pass_desc_t                                         pass_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  sol_iti_taps_t   [ NTRACKS-1:0]                         iti_next;
  logic            [ NTRACKS-1:0]                         iti_next_valid;
  sol_target_t                                            pass_target      [ NTRACKS];
  sol_send_t       [ NTRACKS-1:0]                         send;
  logic            [ NTRACKS-1:0]                         send_ready;
  logic            [ NTRACKS-1:0]                         sent;
  sol_verdict_t    [ NTRACKS-1:0]                         verdict;
  logic            [ NTRACKS-1:0]                         verdict_valid;
  sol_stat_t                                              stat;
  logic                                                   stat_valid;
  // The verdict count is taken from the streams directly.
  /* verilator lint_off UNUSEDSIGNAL */
  sol_itc_evt_t                                           itc_evt;
  /* verilator lint_on UNUSEDSIGNAL */

  // Refuse fewer readers than tracks
  if (CFG.TRACKS > CFG.READERS) begin : g_layout_check
    $fatal(1, "sol_top: TRACKS %0d exceeds READERS %0d, and a build needs at least as many readers as tracks",
           CFG.TRACKS, CFG.READERS);
  end

  // Register the formatter inputs and the samples together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gate_q <= 1'b0;
      sector_pulse_q <= 1'b0;
      adc_q <= '0;
    end else begin
      read_gate_q <= read_gate;
      sector_pulse_q <= sector_pulse;
      adc_q <= adc_data;
    end
  end

  // Count a sector pulse only while the gate is high, for every unit
  assign sector_start = sector_pulse_q && read_gate_q;

  // Registers
  sol_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pprot(pprot),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pulse(sector_start),
      .bank(bank),
      .start_bank(start_bank),
      .stat_valid(stat_valid),
      .stat(stat),
      .evt_overrun(itc_evt.overrun),
      .evt_sync_fail(itc_evt.sync_fail),
      .evt_abort(itc_evt.aborted),
      .evt_cut(itc_evt.cut),
      .evt_mismatch(itc_evt.mismatch),
      .verdict(verdict_valid),
      .eq_target_valid(eq_target_valid),
      .eq_target(eq_target),
      .skew_clear(skew_clear),
      .skew_load(skew_load),
      .skew_value(skew_value),
      .skew_stored(skew_stored),
      .skew_valid(skew_valid),
      .irq(irq)
  );

  // Split the banks per unit
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign fe_bank[b] = bank[b].fe;
    assign itr_bank[b] = bank[b].itr;
    assign sync_bank[b] = bank[b].sync;
    assign sector_bits_bank[b] = bank[b].det.sector_bits;
  end

  // Reader front ends and timing recovery
  for (genvar r = 0; r < NREADERS; r++) begin : g_reader
    sol_fe_out_t   fe_out;
    sol_loop_err_t loop_err;

    sol_fe #(
        .CFG(CFG)
    ) u_fe (
        .clk(clk),
        .rst_n(rst_n),
        .adc(adc_q[r]),
        .read_gate(read_gate_q),
        .sector_pulse(sector_start),
        .start_bank(start_bank),
        .set_bank(fe_bank),
        .loop_err(loop_err),
        .out(fe_out)
    );

    sol_itr #(
        .CFG(CFG),
        .READER(r)
    ) u_itr (
        .clk(clk),
        .rst_n(rst_n),
        .in(fe_out),
        .set_bank(itr_bank),
        .peer(reader_corr_q),
        .corr(reader_corr[r]),
        .out(reader_bits[r]),
        .loop_err(loop_err)
    );
  end

  // Register the loop corrections between readers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NREADERS; r++) reader_corr_q[r] <= '0;
    end else begin
      for (int r = 0; r < NREADERS; r++) reader_corr_q[r] <= reader_corr[r];
    end
  end

  // Sync and deskew
  sol_sync #(
      .CFG(CFG)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .bits(reader_bits),
      .set_bank(sync_bank),
      .sector_bits_bank(sector_bits_bank),
      .skew_clear(skew_clear),
      .skew_load(skew_load),
      .skew_value(skew_value),
      .skew_stored(skew_stored),
      .skew_valid(skew_valid),
      .out(aligned),
      .evt(sync_evt)
  );

  // Follow the bank of the sector at the writer. The next sector's first aligned word comes
  // long after the current sector has left the equalizers, so one register is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writer_bank_q <= 1'b0;
    else if (aligned.valid && aligned.first) writer_bank_q <= aligned.bank;
  end

  // Scheduler
  sol_itc #(
      .CFG(CFG)
  ) u_itc (
      .clk(clk),
      .rst_n(rst_n),
      .sector_start(sector_start),
      .sync_evt(sync_evt),
      .wr(wr),
      .eq_desc(eq_desc),
      .set(bank[writer_bank_q]),
      .iti_taps(iti_next),
      .iti_taps_valid(iti_next_valid),
      .fill(fill),
      .pass_cmd(pass_cmd),
      .geom(geom),
      .slot_state(slot_state),
      .slot_tag(slot_tag),
      .slot_round(slot_round),
      .pass_rsp(pass_rsp),
      .pass_desc(pass_desc),
      .send(send),
      .send_ready(send_ready),
      .sent(sent),
      .verdict(verdict),
      .stat(stat),
      .stat_valid(stat_valid),
      .evt(itc_evt)
  );

  // Open a slot to verdict beats while it is sent or waits for them
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign slot_open[s] = (slot_state[s] == SLOT_SEND) || (slot_state[s] == SLOT_WAIT);
  end

  // Per-track pass settings, all from the slot descriptor
  for (genvar t = 0; t < NTRACKS; t++) begin : g_pass
    assign pass_iti[t].taps = pass_desc.iti_taps[t];
    assign pass_iti[t].load = pass_desc.iti_ctrl[t].load;
    assign pass_iti[t].shift = pass_desc.iti_ctrl[t].shift;
    assign pass_iti[t].freeze = pass_desc.iti_ctrl[t].freeze;
    assign pass_target[t] = pass_desc.target[t];
    assign verdict_valid[t] = verdict[t].valid;
    assign eq_target_valid[t] = eq_desc[t].valid;
    assign eq_target[t] = eq_desc[t].target;
  end

  // Tracks
  for (genvar t = 0; t < NTRACKS; t++) begin : g_track
    sol_eq_set_t  eq_bank [       2];
    sol_lane_rd_t rd      [NWINDOWS];
    sol_row_in_t  row_in  [NWINDOWS];
    sol_out_req_t out_req;
    sol_out_rsp_t out_rsp;
    sol_ext_wr_t  ext_wr;

    assign eq_bank[0] = bank[0].eq[t];
    assign eq_bank[1] = bank[1].eq[t];

    for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
      assign rd[w] = lane_rd[t][w];
      assign lane_rd_late_list[t][w] = lane_rd_late[t][w];
    end

    sol_eq2d #(
        .CFG(CFG)
    ) u_eq2d (
        .clk(clk),
        .rst_n(rst_n),
        .in(aligned),
        .set_bank(eq_bank),
        .out(wr[t]),
        .desc(eq_desc[t])
    );

    sol_sbuf #(
        .CFG(CFG)
    ) u_sbuf (
        .clk(clk),
        .rst_n(rst_n),
        .wr(wr[t]),
        .fill(fill),
        .pass_cmd(pass_cmd),
        .geom(geom),
        .slot_state(slot_state),
        .rd(lane_rd[t]),
        .rd_late(lane_rd_late[t]),
        .wb(lane_wb[t]),
        .pass_rsp(pass_rsp[t]),
        .out_req(out_req),
        .out_rsp(out_rsp),
        .ext_wr(ext_wr),
        .dec_valid(dec_valid[t])
    );

    // Canceller, or the plain lane path of a single track
    if (NTRACKS > 1) begin : g_2d
      sol_lane_rd_t nbr_rd     [NEIGHBORS] [NWINDOWS];
      logic         nbr_present[NEIGHBORS];

      for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
        assign nbr_rd[0][w] = (t > 0) ? lane_rd[(t>0)?t-1 : 0][w] : '0;
        assign nbr_rd[1][w] = (t < NTRACKS - 1) ? lane_rd[(t<NTRACKS-1)?t+1 : t][w] : '0;
      end
      assign nbr_present[0] = (t > 0);
      assign nbr_present[1] = (t < NTRACKS - 1);

      sol_iti #(
          .CFG(CFG)
      ) u_iti (
          .clk(clk),
          .rst_n(rst_n),
          .rd(rd),
          .nbr_rd(nbr_rd),
          .nbr_present(nbr_present),
          .taps(pass_iti[t]),
          .target(pass_target[t]),
          .start(pass_desc.start_state),
          .desc_taps(pass_desc.iti_taps[t]),
          .desc_select(pass_desc.iti_valid),
          .row_in(row_in),
          .taps_used(iti_used[t]),
          .taps_next(iti_next[t]),
          .taps_next_valid(iti_next_valid[t])
      );
    end else begin : g_1d
      sol_lane_rd_t rd_late[NWINDOWS];
      sol_wb_t      wb     [NWINDOWS];

      assign iti_used[t] = '0;
      assign iti_next[t] = '0;
      assign iti_next_valid[t] = 1'b0;

      for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
        assign rd_late[w] = lane_rd_late[t][w];
        assign lane_wb[t][w] = wb[w];
      end

      sol_pass1d #(
          .CFG(CFG)
      ) u_pass1d (
          .clk(clk),
          .rst_n(rst_n),
          .rd(rd),
          .rd_late(rd_late),
          .row_in(row_in),
          .row_out(row_out[t]),
          .wb(wb)
      );
    end

    sol_row #(
        .CFG(CFG)
    ) u_row (
        .clk(clk),
        .rst_n(rst_n),
        .in(row_in),
        .target(pass_target[t]),
        .llr_scale(pass_desc.det.llr_scale),
        .init_state(pass_desc.start_state),
        .out(row_out[t])
    );

    sol_llr #(
        .CFG(CFG)
    ) u_llr (
        .clk(clk),
        .rst_n(rst_n),
        .send(send[t]),
        .send_ready(send_ready[t]),
        .sent(sent[t]),
        .out_req(out_req),
        .out_rsp(out_rsp),
        .llr_tvalid(llr_tvalid[t]),
        .llr_tready(llr_tready[t]),
        .llr_tdata(llr_tdata[t]),
        .llr_tuser(llr_tuser[t]),
        .llr_tlast(llr_tlast[t]),
        .ext_tvalid(ext_tvalid[t]),
        .ext_tready(ext_tready[t]),
        .ext_tdata(ext_tdata[t]),
        .ext_tuser(ext_tuser[t]),
        .ext_tlast(ext_tlast[t]),
        .slot_open(slot_open),
        .slot_tag(slot_tag),
        .slot_round(slot_round),
        .ext_wr(ext_wr),
        .verdict(verdict[t])
    );
  end

  // Column stage across the tracks
  if (NTRACKS > 1) begin : g_2d
    sol_wb_t wb[NTRACKS][NWINDOWS];

    for (genvar t = 0; t < NTRACKS; t++) begin : g_track
      for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
        assign lane_wb[t][w] = wb[t][w];
      end
    end

    sol_col #(
        .CFG(CFG)
    ) u_col (
        .clk(clk),
        .rst_n(rst_n),
        .row_out(row_out),
        .rd_late(lane_rd_late_list),
        .target(pass_target),
        .taps(iti_used),
        .llr_scale(pass_desc.det.llr_scale),
        .start(pass_desc.start_state),
        .wb(wb)
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG == SOL_CFG)
    else $fatal(1, "sol_top: CFG differs from the package build");
  end

  // Check that every control output is known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(llr_tvalid));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ext_tready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pslverr));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));
`endif

endmodule
