// Sector buffer of one track

module sol_sbuf
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type wr_req_t = sol_wr_req_t,
    parameter type lane_rd_t = sol_lane_rd_t,
    parameter type wb_t = sol_wb_t,
    parameter type out_req_t = sol_out_req_t,
    parameter type out_rsp_t = sol_out_rsp_t,
    parameter type ext_wr_t = sol_ext_wr_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  wr_req_t                           wr,
    input  sol_fill_t                         fill,
    input  sol_pass_cmd_t                     pass_cmd,
    input  sol_geom_t       [      SLOTS-1:0] geom,
    input  sol_slot_state_e [      SLOTS-1:0] slot_state,
    output lane_rd_t        [CFG.WINDOWS-1:0] rd,
    output lane_rd_t        [CFG.WINDOWS-1:0] rd_late,
    input  wb_t             [CFG.WINDOWS-1:0] wb,
    output sol_pass_rsp_t                     pass_rsp,
    input  out_req_t                          out_req,
    output out_rsp_t                          out_rsp,
    input  ext_wr_t                           ext_wr,
    output logic            [      SLOTS-1:0] dec_valid
);

  localparam int unsigned NWIN = CFG.WINDOWS;
  localparam int unsigned LLR = CFG.LLR_W;
  localparam int unsigned SEG_MAX = (CFG.MAX_SECTOR_BITS / SUB_BLOCK + NWIN - 1) / NWIN;
  localparam int unsigned DEPTH = 2 * SEG_MAX;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned BANK_W = (NWIN > 1) ? $clog2(NWIN) : 1;
  localparam int unsigned SMP_F = EQ_W + 1;
  localparam int unsigned WRK_F = 2 * LLR;
  localparam int unsigned DEC_F = LLR;
  localparam int unsigned COPIES = 2;
  localparam int unsigned EARLY = 0;
  localparam int unsigned LATE = 1;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned EARLY_PHASE = 1;
  localparam int unsigned LATE_PHASE = (EARLY_PHASE + LATE_DELAY) % WORD_POS;
  localparam int unsigned DELAY_W = $clog2(LATE_DELAY + 1);
  localparam logic [1:0] PART_HEAD = 2'd0;
  localparam logic [1:0] PART_TAIL = 2'd2;

  typedef logic [WORD_POS-1:0][SMP_F-1:0] smp_word_t;
  typedef logic [WORD_POS-1:0][WRK_F-1:0] wrk_word_t;
  typedef logic [WORD_POS-1:0][DEC_F-1:0] dec_word_t;

  // RAM ports, per slot and bank
  logic [SLOTS-1:0][NWIN-1:0] smp_en, smp_we, wrk_en, wrk_we, dec_en, dec_we;
  logic [SLOTS-1:0][NWIN-1:0][AW-1:0] smp_addr, wrk_addr, dec_addr;
  smp_word_t [SLOTS-1:0][NWIN-1:0] smp_wdata, smp_rdata;
  wrk_word_t [SLOTS-1:0][NWIN-1:0] wrk_wdata, wrk_rdata;
  dec_word_t [SLOTS-1:0][NWIN-1:0] dec_wdata, dec_rdata;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar b = 0; b < NWIN; b++) begin : g_bank
      sol_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_POS * SMP_F),
          .PORT_STAGE(1'b1)
      ) u_sample (
          .clk  (clk),
          .en   (smp_en[s][b]),
          .we   (smp_we[s][b]),
          .addr (smp_addr[s][b]),
          .wdata(smp_wdata[s][b]),
          .rdata(smp_rdata[s][b])
      );

      sol_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_POS * WRK_F),
          .PORT_STAGE(1'b1)
      ) u_working (
          .clk  (clk),
          .en   (wrk_en[s][b]),
          .we   (wrk_we[s][b]),
          .addr (wrk_addr[s][b]),
          .wdata(wrk_wdata[s][b]),
          .rdata(wrk_rdata[s][b])
      );

      sol_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_POS * DEC_F),
          .PORT_STAGE(1'b1)
      ) u_decoder (
          .clk  (clk),
          .en   (dec_en[s][b]),
          .we   (dec_we[s][b]),
          .addr (dec_addr[s][b]),
          .wdata(dec_wdata[s][b]),
          .rdata(dec_rdata[s][b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Writer

  logic wr_write;
  logic [SLOT_W-1:0] wr_slot_now;
  logic [BANK_W-1:0] wr_bank_now;
  logic [AW-1:0] wr_addr_now;
  smp_word_t wr_word;

  sol_sbuf_writer #(
      .CFG     (CFG),
      .wr_req_t(wr_req_t),
      .AW      (AW),
      .BANK_W  (BANK_W)
  ) u_writer (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (wr),
      .fill (fill),
      .write(wr_write),
      .slot (wr_slot_now),
      .bank (wr_bank_now),
      .addr (wr_addr_now),
      .word (wr_word)
  );

  // ---------------------------------------------------------------------------
  // Pass control

  logic pass_busy;
  logic [SLOT_W-1:0] pass_slot;
  logic pass_first;
  logic [SEG_W-1:0] pass_seg;
  logic [POS_W-1:0] last_len;
  logic pass_dec;
  logic [PHASE_W-1:0] phase;
  logic [DELAY_W-1:0] late_wait;
  logic late_start;
  logic [1:0] prefetch_step;
  logic prefetch_rd, prefetch_ld;
  logic prefetch_word, prefetch_ld_word;
  logic pass_changed;
  logic write_block;

  assign late_start = (late_wait == DELAY_W'(1));
  // Copy the boundary words in clocks 2 and 3, between the first early read and any write
  assign prefetch_rd = pass_busy && !pass_first && (prefetch_step >= 2'd2);
  assign prefetch_word = (prefetch_step == 2'd3);
  assign write_block = (phase == PHASE_W'(EARLY_PHASE)) || (phase == PHASE_W'(LATE_PHASE)) ||
      (prefetch_step != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_slot <= '0;
      pass_first <= 1'b0;
      pass_seg <= '0;
      last_len <= '0;
      pass_dec <= 1'b0;
      phase <= '0;
      late_wait <= '0;
      prefetch_step <= '0;
      prefetch_ld <= 1'b0;
      prefetch_ld_word <= 1'b0;
    end else begin
      prefetch_ld <= prefetch_rd;
      prefetch_ld_word <= prefetch_word;
      phase <= phase + 1'b1;
      if (late_wait != '0) begin
        late_wait <= late_wait - 1'b1;
      end
      if (prefetch_step != '0) begin
        prefetch_step <= (prefetch_step == 2'd3) ? 2'd0 : prefetch_step + 1'b1;
      end
      if (pass_cmd.start) begin
        pass_slot <= pass_cmd.slot;
        pass_first <= pass_cmd.first_pass;
        pass_seg <= pass_cmd.seg;
        last_len <= pass_cmd.bits - POS_W'(SUB_BLOCK * (NWIN - 1) * pass_cmd.seg);
        pass_dec <= dec_valid[pass_cmd.slot] && !pass_cmd.first_pass;
        phase <= PHASE_W'(EARLY_PHASE);
        late_wait <= DELAY_W'(LATE_DELAY);
        prefetch_step <= 2'd1;
      end
    end
  end

  // Early and late sequencers
  logic [COPIES-1:0] seq_start, seq_rd, seq_ld, seq_shift, seq_busy;
  logic [COPIES-1:0][1:0] seq_rd_part, seq_ld_part;
  logic [COPIES-1:0][SEG_W:0] seq_rd_word, seq_ld_word;
  logic [COPIES-1:0][SEG_W+5:0] seq_entry;

  assign seq_start[EARLY] = pass_cmd.start;
  assign seq_start[LATE]  = late_start;

  for (genvar c = 0; c < COPIES; c++) begin : g_seq
    sol_sbuf_stream u_stream (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (seq_start[c]),
        .seg        (c == EARLY ? pass_cmd.seg : pass_seg),
        .rd_en      (seq_rd[c]),
        .rd_part    (seq_rd_part[c]),
        .rd_word    (seq_rd_word[c]),
        .ld_en      (seq_ld[c]),
        .ld_part    (seq_ld_part[c]),
        .ld_word    (seq_ld_word[c]),
        .shift_en   (seq_shift[c]),
        .shift_entry(seq_entry[c]),
        .busy       (seq_busy[c])
    );
  end

  // Read address and bank enables of the pass
  logic pass_rd;
  logic [1:0] pass_rd_part;
  logic [SEG_W:0] pass_rd_word;
  logic [AW-1:0] pass_rd_addr;
  logic [NWIN-1:0] pass_rd_bank;

  always_comb begin
    pass_rd = seq_rd[EARLY] || seq_rd[LATE];
    pass_rd_part = seq_rd[EARLY] ? seq_rd_part[EARLY] : seq_rd_part[LATE];
    pass_rd_word = seq_rd[EARLY] ? seq_rd_word[EARLY] : seq_rd_word[LATE];
    pass_rd_addr = AW'(pass_rd_word);
    for (int b = 0; b < NWIN; b++) begin
      unique case (pass_rd_part)
        PART_HEAD: pass_rd_bank[b] = (b < NWIN - 1);
        PART_TAIL: pass_rd_bank[b] = (b > 0);
        default:   pass_rd_bank[b] = 1'b1;
      endcase
    end
  end

  // Boundary copy of words 0 and 1 of every bank
  wrk_word_t [NWIN-1:0][1:0] boundary;

  always_ff @(posedge clk) begin
    if (prefetch_ld) begin
      for (int b = 0; b < NWIN; b++) begin
        boundary[b][prefetch_ld_word] <= wrk_rdata[pass_slot][b];
      end
    end
  end

  // Lane word registers and outputs
  smp_word_t [COPIES-1:0][NWIN-1:0] lane_smp;
  wrk_word_t [COPIES-1:0][NWIN-1:0] lane_wrk;
  dec_word_t [COPIES-1:0][NWIN-1:0] lane_dec;
  lane_rd_t  [COPIES-1:0][NWIN-1:0] lane_out;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    for (genvar w = 0; w < NWIN; w++) begin : g_lane
      localparam int unsigned SRC_HEAD = (w > 0) ? w - 1 : 0;
      localparam int unsigned SRC_TAIL = (w < NWIN - 1) ? w + 1 : w;

      logic entry_head, entry_tail, entry_void;
      logic [SEG_W+5:0] seg_entry;

      // Load a new word or shift out one position
      always_ff @(posedge clk) begin
        if (seq_ld[c]) begin
          unique case (seq_ld_part[c])
            PART_HEAD: begin
              lane_smp[c][w] <= smp_rdata[pass_slot][SRC_HEAD];
              lane_wrk[c][w] <= wrk_rdata[pass_slot][SRC_HEAD];
              lane_dec[c][w] <= dec_rdata[pass_slot][SRC_HEAD];
            end
            PART_TAIL: begin
              lane_smp[c][w] <= smp_rdata[pass_slot][SRC_TAIL];
              lane_wrk[c][w] <= boundary[SRC_TAIL][seq_ld_word[c][0]];
              lane_dec[c][w] <= dec_rdata[pass_slot][SRC_TAIL];
            end
            default: begin
              lane_smp[c][w] <= smp_rdata[pass_slot][w];
              lane_wrk[c][w] <= wrk_rdata[pass_slot][w];
              lane_dec[c][w] <= dec_rdata[pass_slot][w];
            end
          endcase
          if (pass_first) begin
            lane_wrk[c][w] <= '0;
          end
          if (!pass_dec) begin
            lane_dec[c][w] <= '0;
          end
        end else if (seq_shift[c]) begin
          lane_smp[c][w] <= lane_smp[c][w] >> SMP_F;
          lane_wrk[c][w] <= lane_wrk[c][w] >> WRK_F;
          lane_dec[c][w] <= lane_dec[c][w] >> DEC_F;
        end
      end

      // Entry flags
      always_comb begin
        seg_entry  = seq_entry[c] - (SEG_W + 6)'(SUB_BLOCK);
        entry_head = (seq_entry[c] < (SEG_W + 6)'(SUB_BLOCK));
        entry_tail = (32'(seq_entry[c]) >= SUB_BLOCK * (32'(pass_seg) + 1));
        entry_void = 1'b0;
        if (w == 0 && entry_head) begin
          entry_void = 1'b1;
        end
        if (w == NWIN - 1 && !entry_head && (entry_tail || 32'(seg_entry) >= 32'(last_len))) begin
          entry_void = 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_out[c][w] <= '0;
        end else begin
          lane_out[c][w] <= '0;
          if (seq_shift[c]) begin
            lane_out[c][w].valid <= 1'b1;
            lane_out[c][w].head <= entry_head;
            lane_out[c][w].tail <= entry_tail;
            lane_out[c][w].void_pos <= entry_void;
            lane_out[c][w].first_pass <= pass_first;
            if (!entry_void) begin
              lane_out[c][w].z <= lane_smp[c][w][0][EQ_W-1:0];
              lane_out[c][w].erase <= lane_smp[c][w][0][EQ_W];
              lane_out[c][w].l_out <= lane_wrk[c][w][0][LLR-1:0];
              lane_out[c][w].le_col <= lane_wrk[c][w][0][WRK_F-1:LLR];
              lane_out[c][w].le_dec <= lane_dec[c][w][0];
            end
          end
        end
      end
    end
  end

  assign rd = lane_out[EARLY];
  assign rd_late = lane_out[LATE];

  // ---------------------------------------------------------------------------
  // Write-back

  logic [NWIN-1:0][POS_W-1:0] wb_count;
  wrk_word_t [NWIN-1:0] wb_gather;
  logic [NWIN-1:0] pend_valid;
  wrk_word_t [NWIN-1:0] pend_word;
  logic [NWIN-1:0][AW-1:0] pend_addr;
  logic [NWIN-1:0][SEG_W:0] words_done;
  logic [NWIN-1:0] lane_done;
  logic pass_done;

  always_comb begin
    for (int w = 0; w < NWIN; w++) begin
      if (w == NWIN - 1) begin
        lane_done[w] = (32'(words_done[w]) == 32'(last_len) / WORD_POS) && !pend_valid[w];
      end else begin
        lane_done[w] = (32'(words_done[w]) == 2 * 32'(pass_seg)) && !pend_valid[w];
      end
    end
    pass_done = pass_busy && (&lane_done) && !seq_busy[EARLY] && !seq_busy[LATE] &&
        (late_wait == '0) && !pass_cmd.start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_busy <= 1'b0;
      pass_changed <= 1'b0;
      wb_count <= '0;
      pend_valid <= '0;
      words_done <= '0;
      pass_rsp <= '0;
    end else begin
      pass_rsp.done <= pass_done;
      pass_rsp.changed <= pass_changed;
      if (pass_done) begin
        pass_busy <= 1'b0;
      end
      for (int w = 0; w < NWIN; w++) begin
        if (pend_valid[w] && !write_block) begin
          pend_valid[w] <= 1'b0;
          words_done[w] <= words_done[w] + 1'b1;
        end
        if (wb[w].valid) begin
          wb_count[w] <= wb_count[w] + 1'b1;
          if (wb[w].changed) begin
            pass_changed <= 1'b1;
          end
          if (wb_count[w][3:0] == 4'hF) begin
            pend_valid[w] <= 1'b1;
          end
        end
      end
      if (pass_cmd.start) begin
        pass_busy <= 1'b1;
        pass_changed <= 1'b0;
        wb_count <= '0;
        pend_valid <= '0;
        words_done <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NWIN; w++) begin
      if (wb[w].valid) begin
        wb_gather[w][wb_count[w][3:0]] <= {wb[w].le_col, wb[w].l_out};
        if (wb_count[w][3:0] == 4'hF) begin
          pend_word[w] <= wb_gather[w];
          pend_word[w][WORD_POS-1] <= {wb[w].le_col, wb[w].l_out};
          pend_addr[w] <= AW'(wb_count[w] >> 4);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output and verdict ports

  logic out1_valid;
  logic [SLOT_W-1:0] out1_slot;
  logic [BANK_W-1:0] out1_bank;
  logic [AW-1:0] out1_addr;

  sol_sbuf_out #(
      .CFG      (CFG),
      .out_req_t(out_req_t),
      .out_rsp_t(out_rsp_t),
      .AW       (AW),
      .BANK_W   (BANK_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .out_req(out_req),
      .out_rsp(out_rsp),
      .geom   (geom),
      .read   (out1_valid),
      .slot   (out1_slot),
      .bank   (out1_bank),
      .addr   (out1_addr),
      .rdata  (wrk_rdata)
  );

  logic ext_pend;
  logic [SLOT_W-1:0] ext_slot;
  logic [BANK_W-1:0] ext_pend_bank;
  logic [AW-1:0] ext_pend_addr;
  dec_word_t ext_word;

  sol_sbuf_ext #(
      .CFG     (CFG),
      .ext_wr_t(ext_wr_t),
      .AW      (AW),
      .BANK_W  (BANK_W)
  ) u_ext (
      .clk       (clk),
      .rst_n     (rst_n),
      .ext_wr    (ext_wr),
      .geom      (geom),
      .slot_state(slot_state),
      .write     (ext_pend),
      .slot      (ext_slot),
      .bank      (ext_pend_bank),
      .addr      (ext_pend_addr),
      .word      (ext_word),
      .dec_valid (dec_valid)
  );

  // ---------------------------------------------------------------------------
  // RAM port selection

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < NWIN; b++) begin
        // Sample plane: writer or pass
        smp_en[s][b] = 1'b0;
        smp_we[s][b] = 1'b0;
        smp_addr[s][b] = pass_rd_addr;
        smp_wdata[s][b] = wr_word;
        if (wr_write && wr_slot_now == SLOT_W'(s) && wr_bank_now == BANK_W'(b)) begin
          smp_en[s][b]   = 1'b1;
          smp_we[s][b]   = 1'b1;
          smp_addr[s][b] = wr_addr_now;
        end else if (pass_rd && pass_busy && pass_slot == SLOT_W'(s) && pass_rd_bank[b]) begin
          smp_en[s][b] = 1'b1;
        end

        // Working plane: pass reads, boundary copy, write-back or output port
        wrk_en[s][b] = 1'b0;
        wrk_we[s][b] = 1'b0;
        wrk_addr[s][b] = pass_rd_addr;
        wrk_wdata[s][b] = pend_word[b];
        if (pass_busy && pass_slot == SLOT_W'(s)) begin
          if (pend_valid[b] && !write_block) begin
            wrk_en[s][b]   = 1'b1;
            wrk_we[s][b]   = 1'b1;
            wrk_addr[s][b] = pend_addr[b];
          end else if (prefetch_rd && b > 0) begin
            wrk_en[s][b]   = 1'b1;
            wrk_addr[s][b] = AW'(prefetch_word);
          end else if (pass_rd && !pass_first && pass_rd_part != PART_TAIL && pass_rd_bank[b]) begin
            wrk_en[s][b] = 1'b1;
          end
        end else if (out1_valid && out1_slot == SLOT_W'(s) && out1_bank == BANK_W'(b)) begin
          wrk_en[s][b]   = 1'b1;
          wrk_addr[s][b] = out1_addr;
        end

        // Decoder plane: pass reads or verdict writes
        dec_en[s][b] = 1'b0;
        dec_we[s][b] = 1'b0;
        dec_addr[s][b] = pass_rd_addr;
        dec_wdata[s][b] = ext_word;
        if (ext_pend && ext_slot == SLOT_W'(s) && ext_pend_bank == BANK_W'(b)) begin
          dec_en[s][b]   = 1'b1;
          dec_we[s][b]   = 1'b1;
          dec_addr[s][b] = ext_pend_addr;
        end else if (pass_rd && pass_busy && pass_dec && pass_slot == SLOT_W'(s) &&
                     pass_rd_bank[b]) begin
          dec_en[s][b] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions

  assert property (@(posedge clk) disable iff (!rst_n)
      pass_rd |-> 32'(pass_rd_word) < DEPTH)
  else $error("sol_sbuf: pass read past the bank");

  logic [SLOTS-1:0][NWIN-1:0] wrk_out_en;
  logic [SLOTS-1:0][NWIN-1:0] wrk_pass_en;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < NWIN; b++) begin
        wrk_out_en[s][b] = out1_valid && out1_slot == SLOT_W'(s) && out1_bank == BANK_W'(b);
        wrk_pass_en[s][b] = pass_busy && pass_slot == SLOT_W'(s) &&
            ((pend_valid[b] && !write_block) || prefetch_rd ||
             (pass_rd && !pass_first && pass_rd_part != PART_TAIL));
      end
    end
  end

  initial begin
    assert (LATE_PHASE != EARLY_PHASE && LATE_PHASE != EARLY_PHASE + 1 &&
            LATE_PHASE + 1 != EARLY_PHASE)
    else $fatal(1, "sol_sbuf: read phases collide");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_write |-> slot_state[wr_slot_now] == SLOT_FILL)
  else $error("sol_sbuf: writer writes slot %0d outside FILL", wr_slot_now);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_write && pass_busy && pass_rd && wr_slot_now == pass_slot))
  else $error("sol_sbuf: writer and pass share a slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      pass_busy && !pass_cmd.start |-> slot_state[pass_slot] == SLOT_ITER)
  else $error("sol_sbuf: pass on slot %0d outside ITER", pass_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      out1_valid |-> slot_state[out1_slot] == SLOT_SEND)
  else $error("sol_sbuf: output read of slot %0d outside SEND", out1_slot);

  assert property (@(posedge clk) disable iff (!rst_n) (wrk_out_en & wrk_pass_en) == '0)
  else $error("sol_sbuf: output port and pass on one working RAM");

  assert property (@(posedge clk) disable iff (!rst_n) pass_cmd.start |-> !pass_busy)
  else $error("sol_sbuf: pass start while a pass runs");

  // Check that no slot is written while another stage reads it
  logic back_write;

  assign back_write = pass_busy && (pend_valid != '0) && !write_block;

  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_write && pass_busy && wr_slot_now == pass_slot) &&
      !(wr_write && out1_valid && wr_slot_now == out1_slot))
  else $error("sol_sbuf: writer writes slot %0d while it is read", wr_slot_now);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(ext_pend && pass_busy && ext_slot == pass_slot))
  else $error("sol_sbuf: decoder plane write to slot %0d in a pass", ext_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      !(back_write && out1_valid && pass_slot == out1_slot))
  else $error("sol_sbuf: write-back to slot %0d while the output port reads it", pass_slot);

  for (genvar w = 0; w < NWIN; w++) begin : g_wb_check
    assert property (@(posedge clk) disable iff (!rst_n)
        wb[w].valid |-> pass_busy && (w == NWIN - 1 ?
        32'(wb_count[w]) < 32'(last_len) : 32'(wb_count[w]) < SUB_BLOCK * 32'(pass_seg)))
    else $error("sol_sbuf: write-back on lane %0d outside the pass or past its segment", w);

    assert property (@(posedge clk) disable iff (!rst_n)
        wb[w].valid && wb_count[w][3:0] == 4'hF |-> !pend_valid[w] || !write_block)
    else $error("sol_sbuf: write-back word overtakes a pending write on lane %0d", w);
  end
`endif

endmodule
