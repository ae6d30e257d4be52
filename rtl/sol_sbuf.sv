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
    // The assertions read rst_n in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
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
  localparam int unsigned HALF_POS = WORD_POS / 2;
  localparam int unsigned BEAT_IDX_W = POS_W - 3;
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
          .WIDTH(WORD_POS * SMP_F)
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
          .WIDTH(WORD_POS * WRK_F)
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
          .WIDTH(WORD_POS * DEC_F)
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

  wr_req_t wr_q;
  logic wr_active;
  logic [SLOT_W-1:0] wr_slot;
  logic [1:0] wr_group;
  logic [BANK_W-1:0] wr_bank;
  logic [AW-1:0] wr_addr;
  smp_word_t wr_gather;

  logic wr_live, wr_take, wr_write;
  logic [SLOT_W-1:0] wr_slot_now;
  logic [1:0] wr_group_now;
  logic [BANK_W-1:0] wr_bank_now;
  logic [AW-1:0] wr_addr_now;
  smp_word_t wr_word;

  // Delay the stream by one clock to line up with the slot from the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
    end else begin
      wr_q <= wr;
    end
  end

  always_comb begin
    wr_live = wr_active;
    wr_slot_now = wr_slot;
    wr_group_now = wr_group;
    wr_bank_now = wr_bank;
    wr_addr_now = wr_addr;
    if (wr_q.valid && wr_q.first) begin
      wr_live = fill.valid;
      wr_slot_now = fill.slot;
      wr_group_now = '0;
      wr_bank_now = '0;
      wr_addr_now = '0;
    end
    wr_take  = wr_q.valid && wr_live && !wr_q.aborted;
    wr_write = wr_take && (wr_group_now == 2'd3);

    // Merge the last four positions into the gathered word
    wr_word  = wr_gather;
    for (int i = 0; i < LANES; i++) begin
      wr_word[3*LANES+i] = {wr_q.erase[i], wr_q.z[i]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active <= 1'b0;
      wr_slot   <= '0;
      wr_group  <= '0;
      wr_bank   <= '0;
      wr_addr   <= '0;
    end else begin
      wr_slot <= wr_slot_now;
      if (wr_q.aborted || (wr_q.valid && wr_q.last)) begin
        wr_active <= 1'b0;
      end else if (wr_q.valid && wr_q.first) begin
        wr_active <= fill.valid;
      end

      if (wr_take) begin
        wr_group <= wr_group_now + 1'b1;
        wr_bank  <= wr_bank_now;
        wr_addr  <= wr_addr_now;
        if (wr_write) begin
          if (32'(wr_addr_now) == 2 * 32'(fill.seg) - 1) begin
            wr_addr <= '0;
            if (32'(wr_bank_now) < NWIN - 1) begin
              wr_bank <= wr_bank_now + 1'b1;
            end
          end else begin
            wr_addr <= wr_addr_now + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_take) begin
      for (int i = 0; i < LANES; i++) begin
        wr_gather[LANES*wr_group_now+i] <= {wr_q.erase[i], wr_q.z[i]};
      end
    end
  end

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
    if (pass_rd_part == PART_HEAD) begin
      pass_rd_addr = AW'(2 * 32'(pass_seg) - 2 + 32'(pass_rd_word));
    end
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
  // Output port

  logic [SLOTS-1:0][NWIN-1:0][BEAT_IDX_W-1:0] seg_start;
  logic out1_valid, out2_valid;
  logic [SLOT_W-1:0] out1_slot, out2_slot;
  logic [BANK_W-1:0] out1_bank, out2_bank;
  logic [BEAT_IDX_W-1:0] out1_beat, out1_offset;
  logic out2_half;
  logic [BANK_W-1:0] out_bank;

  // Segment starts in beats, four beats per sub-block
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < NWIN; w++) begin
        seg_start[s][w] <= BEAT_IDX_W'(4 * w * 32'(geom[s].seg));
      end
    end
  end

  always_comb begin
    out_bank = '0;
    for (int w = 1; w < NWIN; w++) begin
      if (out_req.beat >= seg_start[out_req.slot][w]) begin
        out_bank = BANK_W'(w);
      end
    end
    out1_offset = out1_beat - seg_start[out1_slot][out1_bank];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out1_valid <= 1'b0;
      out2_valid <= 1'b0;
      out1_slot  <= '0;
      out1_bank  <= '0;
      out1_beat  <= '0;
      out2_slot  <= '0;
      out2_bank  <= '0;
      out2_half  <= 1'b0;
    end else begin
      out1_valid <= out_req.valid;
      out2_valid <= out1_valid;
      if (out_req.valid) begin
        out1_slot <= out_req.slot;
        out1_bank <= out_bank;
        out1_beat <= out_req.beat;
      end
      if (out1_valid) begin
        out2_slot <= out1_slot;
        out2_bank <= out1_bank;
        out2_half <= out1_offset[0];
      end
    end
  end

  wrk_word_t out_word;
  logic [HALF_POS-1:0][WRK_F-1:0] out_half;

  always_comb begin
    out_word = wrk_rdata[out2_slot][out2_bank];
    out_half = out2_half ? out_word[WORD_POS-1:HALF_POS] : out_word[HALF_POS-1:0];
    out_rsp = '0;
    out_rsp.valid = out2_valid;
    for (int i = 0; i < BEAT_LLRS; i++) begin
      out_rsp.data[LLR*i+:LLR] = out_half[i][LLR-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict port

  logic [BEAT_IDX_W-1:0] ext_beat;
  logic [BANK_W-1:0] ext_bank;
  logic [AW-1:0] ext_addr;
  logic [HALF_POS-1:0][DEC_F-1:0] ext_gather;
  logic ext_pend;
  logic [SLOT_W-1:0] ext_slot;
  logic [BANK_W-1:0] ext_pend_bank;
  logic [AW-1:0] ext_pend_addr;
  dec_word_t ext_word;
  logic [BEAT_IDX_W-1:0] ext_beats;
  logic ext_keep;
  logic [SLOTS-1:0] dec_set;
  sol_slot_state_e [SLOTS-1:0] state_q;

  assign ext_beats = BEAT_IDX_W'(geom[ext_wr.slot].bits >> 3);
  assign ext_keep  = ext_wr.valid && (ext_beat < ext_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_beat <= '0;
      ext_bank <= '0;
      ext_addr <= '0;
      ext_pend <= 1'b0;
      ext_slot <= '0;
      ext_pend_bank <= '0;
      ext_pend_addr <= '0;
      dec_set <= '0;
    end else begin
      ext_pend <= 1'b0;
      dec_set  <= '0;
      if (ext_keep && ext_beat[0]) begin
        ext_pend <= 1'b1;
        ext_slot <= ext_wr.slot;
        ext_pend_bank <= ext_bank;
        ext_pend_addr <= ext_addr;
        if (32'(ext_addr) == 2 * 32'(geom[ext_wr.slot].seg) - 1) begin
          ext_addr <= '0;
          if (32'(ext_bank) < NWIN - 1) begin
            ext_bank <= ext_bank + 1'b1;
          end
        end else begin
          ext_addr <= ext_addr + 1'b1;
        end
      end
      if (ext_wr.valid) begin
        if (ext_wr.last) begin
          ext_beat <= '0;
          ext_bank <= '0;
          ext_addr <= '0;
          if (ext_beat == ext_beats - 1'b1) begin
            dec_set[ext_wr.slot] <= 1'b1;
          end
        end else begin
          ext_beat <= ext_beat + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ext_keep) begin
      if (!ext_beat[0]) begin
        ext_gather <= ext_wr.data;
      end else begin
        ext_word <= {ext_wr.data, ext_gather};
      end
    end
  end

  // Decoder valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= '0;
      state_q   <= {SLOTS{SLOT_FREE}};
    end else begin
      state_q <= slot_state;
      for (int s = 0; s < SLOTS; s++) begin
        if (dec_set[s]) begin
          dec_valid[s] <= 1'b1;
        end
        if (slot_state[s] != state_q[s] &&
            (slot_state[s] == SLOT_FILL || slot_state[s] == SLOT_SEND)) begin
          dec_valid[s] <= 1'b0;
        end
      end
    end
  end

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
          wrk_addr[s][b] = AW'(out1_offset >> 1);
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

  assert property (@(posedge clk) disable iff (!rst_n)
      ext_wr.valid |-> slot_state[ext_wr.slot] inside {SLOT_SEND, SLOT_WAIT})
  else $error("sol_sbuf: verdict write to slot %0d outside SEND or WAIT", ext_wr.slot);

  assert property (@(posedge clk) disable iff (!rst_n) (wrk_out_en & wrk_pass_en) == '0)
  else $error("sol_sbuf: output port and pass on one working RAM");

  assert property (@(posedge clk) disable iff (!rst_n) pass_cmd.start |-> !pass_busy)
  else $error("sol_sbuf: pass start while a pass runs");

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
