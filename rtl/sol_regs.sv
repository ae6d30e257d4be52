// Control and status registers

module sol_regs
  import sol_pkg::*;
#(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type set_t = sol_pkg::sol_set_t,
    parameter type stat_t = sol_pkg::sol_stat_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    // The byte offset within a word and the protection type carry no meaning here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [APB_ADDR_W-1:0] paddr,
    input  logic  [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [APB_DATA_W-1:0] pwdata,
    input  logic  [           3:0] pstrb,
    output logic  [APB_DATA_W-1:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    input  logic                   pulse,
    output set_t                   bank         [2],
    output logic                   start_bank,
    input  logic                   stat_valid,
    input  stat_t                  stat,
    input  logic                   evt_overrun,
    input  logic                   evt_sync_fail,
    input  logic                   evt_abort,
    input  logic                   evt_cut,
    input  logic                   evt_mismatch,
    input  logic  [   NTRACKS-1:0] verdict,
    input  logic  [   NTRACKS-1:0] eq_target_valid,
    input  logic  [   NTRACKS-1:0][MEM-1:0][GPR_COEF_W-1:0] eq_target,
    output logic                   skew_clear,
    output logic                   skew_load,
    output logic  [  NREADERS-1:0][SKEW_W-1:0] skew_value,
    input  logic  [  NREADERS-1:0][SKEW_W-1:0] skew_stored,
    input  logic  [  NREADERS-1:0]             skew_valid,
    output logic                   irq
);

  localparam int unsigned AW = APB_ADDR_W;
  localparam int unsigned DW = APB_DATA_W;

  // Block identity
  localparam logic [DW-1:0] ID_VALUE = 32'h534F_0100;

  // Register offsets
  localparam logic [AW-1:0] ID = 12'h000;
  localparam logic [AW-1:0] CONFIG = 12'h004;
  localparam logic [AW-1:0] SECTOR_MAX_REG = 12'h008;
  localparam logic [AW-1:0] ARM = 12'h010;
  localparam logic [AW-1:0] IRQ_STATUS = 12'h020;
  localparam logic [AW-1:0] IRQ_ENABLE = 12'h024;
  localparam logic [AW-1:0] SECTORS = 12'h030;
  localparam logic [AW-1:0] OVERRUNS = 12'h034;
  localparam logic [AW-1:0] VERDICTS = 12'h038;
  localparam logic [AW-1:0] STAT_DROPS = 12'h03C;
  localparam logic [AW-1:0] STAT_LEVEL = 12'h040;
  localparam logic [AW-1:0] STAT_INFO = 12'h044;
  localparam logic [AW-1:0] STAT_ERASURES = 12'h048;
  localparam logic [AW-1:0] STAT_SKEW = 12'h04C;
  localparam logic [AW-1:0] STAT_ERR = 12'h050;
  localparam logic [AW-1:0] STAT_SIG = 12'h054;
  localparam logic [AW-1:0] FE_GAIN = 12'h100;
  localparam logic [AW-1:0] FE_BASELINE = 12'h104;
  localparam logic [AW-1:0] FE_ASYM = 12'h108;
  localparam logic [AW-1:0] FE_TA = 12'h10C;
  localparam logic [AW-1:0] ITR_STEP = 12'h120;
  localparam logic [AW-1:0] ITR_NOMINAL = 12'h124;
  localparam logic [AW-1:0] ITR_LOOP = 12'h128;
  localparam logic [AW-1:0] ITR_PREAMBLE = 12'h12C;
  localparam logic [AW-1:0] ITR_SOURCE = 12'h130;
  localparam logic [AW-1:0] SYNC_PATTERN = 12'h140;
  localparam logic [AW-1:0] SYNC_THRESHOLD = 12'h144;
  localparam logic [AW-1:0] SYNC_WINDOW = 12'h148;
  localparam logic [AW-1:0] SYNC_SKEW_CLEAR = 12'h14C;
  localparam logic [AW-1:0] SYNC_SKEW = 12'h150;
  localparam logic [AW-1:0] SYNC_SKEW_VALID = 12'h154;
  localparam logic [AW-1:0] DET_SECTOR = 12'h160;
  localparam logic [AW-1:0] DET_LLR = 12'h164;
  localparam logic [AW-1:0] DET_PASSES = 12'h168;

  // Per-track block layout
  localparam int unsigned TRACK_BASE = 'h400;
  localparam int unsigned TRACK_STRIDE = 'h200;
  localparam int unsigned EQ_TAP_STRIDE = 'h40;
  localparam int unsigned EQ_TARGET_OFFSET = 'h100;
  localparam int unsigned EQ_LAST_OFFSET = 'h110;
  localparam int unsigned EQ_CTRL_OFFSET = 'h120;
  localparam int unsigned EQ_READERS_OFFSET = 'h124;
  localparam int unsigned ITI_TAP_OFFSET = 'h140;
  localparam int unsigned ITI_TAP_STRIDE = 'h20;
  localparam int unsigned ITI_CTRL_OFFSET = 'h180;
  localparam int unsigned WORD_BYTES = 4;

  // Interrupt status bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_STAT = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_SYNC_FAIL = 3;
  localparam int unsigned IRQ_ABORT = 4;
  localparam int unsigned IRQ_CUT = 5;
  localparam int unsigned IRQ_MISMATCH = 6;
  localparam int unsigned IRQ_BITS = 7;

  // Statistics queue
  localparam int unsigned STAT_DEPTH = 4;
  localparam int unsigned STAT_LEVEL_W = $clog2(STAT_DEPTH + 1);
  localparam int unsigned SKEW_BYTES = 4;

  // Shadow set reset values
  localparam logic [11:0] GAIN_UNITY = 12'h400;
  localparam logic [3:0] LOOP_SHIFT_DEFAULT = 4'd8;
  localparam logic [9:0] TA_THRESHOLD_DEFAULT = 10'd200;
  localparam logic [9:0] TA_HANGOVER_DEFAULT = 10'd16;
  localparam logic [17:0] STEP_DEFAULT = 18'h11111;
  localparam logic [GPR_COEF_W-1:0] NOMINAL_H0 = 8'h10;
  localparam logic [GPR_COEF_W-1:0] NOMINAL_H1 = 8'h20;
  localparam logic [GPR_COEF_W-1:0] NOMINAL_H2 = 8'h10;
  localparam logic [3:0] KP_SHIFT_DEFAULT = 4'd5;
  localparam logic [3:0] KI_SHIFT_DEFAULT = 4'd5;
  localparam logic [3:0] KP_PRE_DEFAULT = 4'd5;
  localparam logic [3:0] KI_PRE_DEFAULT = 4'd4;
  localparam logic [SYNC_W-1:0] SYNC_PATTERN_DEFAULT = 16'h069D;
  localparam logic [1:0] SYNC_THRESHOLD_DEFAULT = 2'd2;
  localparam logic [9:0] SYNC_OPEN_DEFAULT = 10'd128;
  localparam logic [9:0] SYNC_WINDOW_DEFAULT = 10'd256;
  localparam int unsigned EQ_CENTRE_TAP = 4;
  localparam logic [EQ_COEF_W-1:0] EQ_TAP_UNITY = 10'h100;
  localparam logic [GPR_COEF_W-1:0] TARGET_G1_DEFAULT = 8'h20;
  localparam logic [GPR_COEF_W-1:0] TARGET_G2_DEFAULT = 8'h10;
  localparam logic [3:0] EQ_SHIFT_DEFAULT = 4'd8;
  localparam logic [3:0] ITI_SHIFT_DEFAULT = 4'd10;
  localparam int unsigned SECTOR_BITS_DEFAULT = 2048;
  localparam logic [7:0] LLR_SCALE_DEFAULT = 8'd16;
  localparam logic [PASS_W-1:0] OTF_PASSES_DEFAULT = 4'd2;
  localparam logic [PASS_W-1:0] RETRY_PASSES_DEFAULT = 4'd8;
  localparam logic [PASS_W-1:0] RETRY_ROUND_DEFAULT = 4'd2;

  function automatic set_t default_set();
    set_t s;
    s = '0;
    s.fe.gain = GAIN_UNITY;
    s.fe.gain_shift = LOOP_SHIFT_DEFAULT;
    s.fe.baseline_shift = LOOP_SHIFT_DEFAULT;
    s.fe.ta_threshold = TA_THRESHOLD_DEFAULT;
    s.fe.ta_hangover = TA_HANGOVER_DEFAULT;
    s.itr.step = STEP_DEFAULT;
    s.itr.nominal[0] = NOMINAL_H0;
    s.itr.nominal[1] = NOMINAL_H1;
    s.itr.nominal[2] = NOMINAL_H2;
    s.itr.kp_shift = KP_SHIFT_DEFAULT;
    s.itr.ki_shift = KI_SHIFT_DEFAULT;
    s.itr.acq_enable = 1'b1;
    s.itr.kp_pre_shift = KP_PRE_DEFAULT;
    s.itr.ki_pre_shift = KI_PRE_DEFAULT;
    for (int r = 0; r < NREADERS; r++) s.itr.source[r] = reader_source(r);
    s.sync.pattern = SYNC_PATTERN_DEFAULT;
    s.sync.threshold = SYNC_THRESHOLD_DEFAULT;
    s.sync.open = SYNC_OPEN_DEFAULT;
    s.sync.window = SYNC_WINDOW_DEFAULT;
    for (int t = 0; t < NTRACKS; t++) begin
      s.eq[t].taps[track_centre_reader(t)][EQ_CENTRE_TAP] = EQ_TAP_UNITY;
      s.eq[t].readers = track_readers(t);
      s.eq[t].target[0] = TARGET_G1_DEFAULT;
      s.eq[t].target[1] = TARGET_G2_DEFAULT;
      s.eq[t].tap_shift = EQ_SHIFT_DEFAULT;
      s.eq[t].target_shift = EQ_SHIFT_DEFAULT;
      s.iti[t].shift = ITI_SHIFT_DEFAULT;
    end
    s.det.sector_bits = POS_W'(SECTOR_BITS_DEFAULT);
    s.det.llr_scale = LLR_SCALE_DEFAULT;
    s.det.otf_passes = OTF_PASSES_DEFAULT;
    s.det.retry_passes = RETRY_PASSES_DEFAULT;
    s.det.retry_round = RETRY_ROUND_DEFAULT;
    return s;
  endfunction

  localparam set_t SET_DEFAULT = default_set();

  function automatic logic [AW-1:0] track_addr(int unsigned t, int unsigned offset);
    return AW'(TRACK_BASE + TRACK_STRIDE * t + offset);
  endfunction

  set_t                                                  shadow;
  set_t                                                  bank_q        [         2];
  logic                                                  active_q;
  logic                                                  arm_q;
  logic  [    IRQ_BITS-1:0]                              status_q;
  logic  [    IRQ_BITS-1:0]                              status_view;
  logic  [    IRQ_BITS-1:0]                              enable_q;
  logic  [          DW-1:0]                              sectors_q;
  logic  [          DW-1:0]                              overruns_q;
  logic  [          DW-1:0]                              verdicts_q;
  logic  [          DW-1:0]                              drops_q;
  stat_t                                                 stat_fifo_head;
  logic  [STAT_LEVEL_W-1:0]                              stat_level;

  logic  [          AW-1:0]                              addr;
  logic                                                  access;
  logic                                                  write;
  logic  [          DW-1:0]                              strobe_mask;
  logic  [          DW-1:0]                              read_data;
  logic                                                  hit;
  logic                                                  capture;
  logic                                                  hit_q;
  logic                                                  pop_q;
  logic  [          DW-1:0]                              merged;
  logic  [    IRQ_BITS-1:0]                              w1c;
  stat_t                                                 stat_head;
  logic                                                  stat_empty;
  logic                                                  stat_full;
  logic                                                  stat_push;
  logic                                                  stat_pop;
  logic                                                  copy;

  logic  [     NTRACKS-1:0][ NREADERS-1:0][ EQ_TAPS-1:0] hit_eq_tap;
  logic  [     NTRACKS-1:0][      MEM-1:0]               hit_eq_target;
  logic  [     NTRACKS-1:0]                              hit_eq_ctrl;
  logic  [     NTRACKS-1:0]                              hit_eq_readers;
  logic  [     NTRACKS-1:0][      MEM-1:0]               hit_eq_last;
  logic  [     NTRACKS-1:0][      MEM-1:0][GPR_COEF_W-1:0] last_target_q;
  logic                                                  skew_clear_q;
  logic  [     NTRACKS-1:0][NEIGHBORS-1:0][ITI_TAPS-1:0] hit_iti_tap;
  logic  [     NTRACKS-1:0]                              hit_iti_ctrl;

  // Decode the access
  assign addr = {paddr[AW-1:2], 2'b00};
  assign access = psel && penable && pready;
  assign capture = psel && !access;
  assign write = access && pwrite && hit_q;

  always_comb begin
    for (int b = 0; b < DW / 8; b++) strobe_mask[8*b+:8] = {8{pstrb[b]}};
  end

  // Decode the per-track blocks
  always_comb begin
    for (int t = 0; t < NTRACKS; t++) begin
      for (int r = 0; r < NREADERS; r++) begin
        for (int k = 0; k < EQ_TAPS; k++) begin
          hit_eq_tap[t][r][k] = (addr == track_addr(t, EQ_TAP_STRIDE * r + WORD_BYTES * k));
        end
      end
      for (int m = 0; m < MEM; m++) begin
        hit_eq_target[t][m] = (addr == track_addr(t, EQ_TARGET_OFFSET + WORD_BYTES * m));
      end
      hit_eq_ctrl[t] = (addr == track_addr(t, EQ_CTRL_OFFSET));
      hit_eq_readers[t] = (addr == track_addr(t, EQ_READERS_OFFSET));
      for (int m = 0; m < MEM; m++) begin
        hit_eq_last[t][m] = (addr == track_addr(t, EQ_LAST_OFFSET + WORD_BYTES * m));
      end
      for (int n = 0; n < NEIGHBORS; n++) begin
        for (int k = 0; k < ITI_TAPS; k++) begin
          hit_iti_tap[t][n][k] = (
              addr == track_addr(t, ITI_TAP_OFFSET + ITI_TAP_STRIDE * n + WORD_BYTES * k));
        end
      end
      hit_iti_ctrl[t] = (addr == track_addr(t, ITI_CTRL_OFFSET));
    end
  end

  // Read back the addressed register
  always_comb begin
    read_data = '0;
    hit = 1'b1;
    unique case (addr)
      ID: read_data = ID_VALUE;
      CONFIG: begin
        read_data[3:0]   = 4'(CFG.READERS);
        read_data[7:4]   = 4'(CFG.TRACKS);
        read_data[11:8]  = 4'(CFG.ISI_MEM);
        read_data[15:12] = 4'(CFG.WINDOWS);
        read_data[19:16] = 4'(CFG.LLR_W);
      end
      SECTOR_MAX_REG: read_data = DW'(CFG.MAX_SECTOR_BITS);
      ARM: begin
        read_data[0] = arm_q;
        read_data[8] = active_q;
      end
      IRQ_STATUS: read_data[IRQ_BITS-1:0] = status_view;
      IRQ_ENABLE: read_data[IRQ_BITS-1:0] = enable_q;
      SECTORS: read_data = sectors_q;
      OVERRUNS: read_data = overruns_q;
      VERDICTS: read_data = verdicts_q;
      STAT_DROPS: read_data = drops_q;
      STAT_LEVEL: read_data[STAT_LEVEL_W-1:0] = stat_level;
      STAT_INFO: begin
        read_data[7:0] = stat_head.tag;
        read_data[15:8] = stat_head.flags;
        read_data[16+:PASS_W] = stat_head.passes;
      end
      STAT_ERASURES: read_data[POS_W-1:0] = stat_head.erasures;
      STAT_SKEW: begin
        for (int r = 0; r < NREADERS && r < SKEW_BYTES; r++) begin
          read_data[8*r+:SKEW_W] = stat_head.skew[r];
        end
      end
      STAT_ERR: read_data = stat_head.err_energy;
      STAT_SIG: read_data = stat_head.sig_energy;
      FE_GAIN: begin
        read_data[11:0] = shadow.fe.gain;
        read_data[19:16] = shadow.fe.gain_shift;
        read_data[24] = shadow.fe.gain_freeze;
      end
      FE_BASELINE: begin
        read_data[7:0] = shadow.fe.baseline;
        read_data[19:16] = shadow.fe.baseline_shift;
        read_data[24] = shadow.fe.baseline_freeze;
      end
      FE_ASYM: begin
        read_data[7:0]   = shadow.fe.asym;
        read_data[23:16] = shadow.fe.preamble_level;
      end
      FE_TA: begin
        read_data[9:0] = shadow.fe.ta_threshold;
        read_data[25:16] = shadow.fe.ta_hangover;
        read_data[31] = shadow.fe.ta_enable;
      end
      ITR_STEP: read_data[17:0] = shadow.itr.step;
      ITR_NOMINAL: begin
        for (int i = 0; i < NOM_TAPS; i++) read_data[8*i+:GPR_COEF_W] = shadow.itr.nominal[i];
      end
      ITR_LOOP: begin
        read_data[3:0]  = shadow.itr.kp_shift;
        read_data[11:8] = shadow.itr.ki_shift;
        read_data[16]   = shadow.itr.loop_freeze;
        read_data[24]   = shadow.itr.acq_enable;
      end
      ITR_PREAMBLE: begin
        read_data[3:0]  = shadow.itr.kp_pre_shift;
        read_data[11:8] = shadow.itr.ki_pre_shift;
      end
      ITR_SOURCE: begin
        for (int r = 0; r < NREADERS; r++) read_data[2*r+:2] = shadow.itr.source[r];
      end
      SYNC_SKEW_CLEAR: read_data = '0;
      SYNC_SKEW: begin
        for (int r = 0; r < NREADERS && r < SKEW_BYTES; r++) read_data[8*r+:SKEW_W] = skew_stored[r];
      end
      SYNC_SKEW_VALID: read_data[NREADERS-1:0] = skew_valid;
      SYNC_PATTERN: read_data[SYNC_W-1:0] = shadow.sync.pattern;
      SYNC_THRESHOLD: read_data[1:0] = shadow.sync.threshold;
      SYNC_WINDOW: begin
        read_data[9:0]   = shadow.sync.open;
        read_data[25:16] = shadow.sync.window;
      end
      DET_SECTOR: read_data[POS_W-1:0] = shadow.det.sector_bits;
      DET_LLR: read_data[7:0] = shadow.det.llr_scale;
      DET_PASSES: begin
        read_data[0+:PASS_W] = shadow.det.otf_passes;
        read_data[8+:PASS_W] = shadow.det.retry_passes;
        read_data[16+:PASS_W] = shadow.det.retry_round;
        read_data[24] = shadow.det.retry_enable;
      end
      default: begin
        hit = 1'b0;
        for (int t = 0; t < NTRACKS; t++) begin
          for (int r = 0; r < NREADERS; r++) begin
            for (int k = 0; k < EQ_TAPS; k++) begin
              if (hit_eq_tap[t][r][k]) begin
                hit = 1'b1;
                read_data[EQ_COEF_W-1:0] = shadow.eq[t].taps[r][k];
              end
            end
          end
          for (int m = 0; m < MEM; m++) begin
            if (hit_eq_target[t][m]) begin
              hit = 1'b1;
              read_data[GPR_COEF_W-1:0] = shadow.eq[t].target[m];
            end
          end
          if (hit_eq_ctrl[t]) begin
            hit = 1'b1;
            read_data[3:0] = shadow.eq[t].tap_shift;
            read_data[11:8] = shadow.eq[t].target_shift;
            read_data[16] = shadow.eq[t].tap_freeze;
            read_data[17] = shadow.eq[t].target_freeze;
          end
          if (hit_eq_readers[t]) begin
            hit = 1'b1;
            read_data[NREADERS-1:0] = shadow.eq[t].readers;
          end
          for (int m = 0; m < MEM; m++) begin
            if (hit_eq_last[t][m]) begin
              hit = 1'b1;
              read_data[GPR_COEF_W-1:0] = last_target_q[t][m];
            end
          end
          for (int n = 0; n < NEIGHBORS; n++) begin
            for (int k = 0; k < ITI_TAPS; k++) begin
              if (hit_iti_tap[t][n][k]) begin
                hit = 1'b1;
                read_data[ITI_COEF_W-1:0] = shadow.iti[t].taps[n][k];
              end
            end
          end
          if (hit_iti_ctrl[t]) begin
            hit = 1'b1;
            read_data[3:0] = shadow.iti[t].shift;
            read_data[16] = shadow.iti[t].freeze;
            read_data[24] = shadow.iti[t].load;
          end
        end
      end
    endcase
  end

  // Apply byte strobes to the current value
  assign merged = (prdata & ~strobe_mask) | (pwdata & strobe_mask);
  assign w1c = pwdata[IRQ_BITS-1:0] & strobe_mask[IRQ_BITS-1:0];

  // Drive the APB response, ready from the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready <= 1'b0;
    else pready <= 1'b1;
  end

  // Load the response in the setup phase. The address holds still until the access completes,
  // and loading early keeps the decode and read mux off the paths to the output pins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata  <= '0;
      pslverr <= 1'b0;
      hit_q   <= 1'b0;
      pop_q   <= 1'b0;
    end else begin
      prdata  <= capture ? read_data : '0;
      pslverr <= capture && !hit;
      hit_q   <= capture && hit;
      pop_q   <= capture && !pwrite && addr == STAT_SIG && !stat_empty;
    end
  end

  // Write the shadow set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow <= SET_DEFAULT;
    end else if (write) begin
      unique case (addr)
        FE_GAIN: begin
          shadow.fe.gain <= merged[11:0];
          shadow.fe.gain_shift <= merged[19:16];
          shadow.fe.gain_freeze <= merged[24];
        end
        FE_BASELINE: begin
          shadow.fe.baseline <= merged[7:0];
          shadow.fe.baseline_shift <= merged[19:16];
          shadow.fe.baseline_freeze <= merged[24];
        end
        FE_ASYM: begin
          shadow.fe.asym <= merged[7:0];
          shadow.fe.preamble_level <= merged[23:16];
        end
        FE_TA: begin
          shadow.fe.ta_threshold <= merged[9:0];
          shadow.fe.ta_hangover <= merged[25:16];
          shadow.fe.ta_enable <= merged[31];
        end
        ITR_STEP: shadow.itr.step <= merged[17:0];
        ITR_NOMINAL: begin
          for (int i = 0; i < NOM_TAPS; i++) shadow.itr.nominal[i] <= merged[8*i+:GPR_COEF_W];
        end
        ITR_LOOP: begin
          shadow.itr.kp_shift <= merged[3:0];
          shadow.itr.ki_shift <= merged[11:8];
          shadow.itr.loop_freeze <= merged[16];
          shadow.itr.acq_enable <= merged[24];
        end
        ITR_PREAMBLE: begin
          shadow.itr.kp_pre_shift <= merged[3:0];
          shadow.itr.ki_pre_shift <= merged[11:8];
        end
        ITR_SOURCE: begin
          for (int r = 0; r < NREADERS; r++) shadow.itr.source[r] <= merged[2*r+:2];
        end
        SYNC_PATTERN: shadow.sync.pattern <= merged[SYNC_W-1:0];
        SYNC_THRESHOLD: shadow.sync.threshold <= merged[1:0];
        SYNC_WINDOW: begin
          shadow.sync.open   <= merged[9:0];
          shadow.sync.window <= merged[25:16];
        end
        DET_SECTOR: shadow.det.sector_bits <= merged[POS_W-1:0];
        DET_LLR: shadow.det.llr_scale <= merged[7:0];
        DET_PASSES: begin
          shadow.det.otf_passes   <= merged[0+:PASS_W];
          shadow.det.retry_passes <= merged[8+:PASS_W];
          shadow.det.retry_round  <= merged[16+:PASS_W];
          shadow.det.retry_enable <= merged[24];
        end
        default: begin
          for (int t = 0; t < NTRACKS; t++) begin
            for (int r = 0; r < NREADERS; r++) begin
              for (int k = 0; k < EQ_TAPS; k++) begin
                if (hit_eq_tap[t][r][k]) shadow.eq[t].taps[r][k] <= merged[EQ_COEF_W-1:0];
              end
            end
            for (int m = 0; m < MEM; m++) begin
              if (hit_eq_target[t][m]) shadow.eq[t].target[m] <= merged[GPR_COEF_W-1:0];
            end
            if (hit_eq_ctrl[t]) begin
              shadow.eq[t].tap_shift <= merged[3:0];
              shadow.eq[t].target_shift <= merged[11:8];
              shadow.eq[t].tap_freeze <= merged[16];
              shadow.eq[t].target_freeze <= merged[17];
            end
            if (hit_eq_readers[t]) shadow.eq[t].readers <= merged[NREADERS-1:0];
            for (int n = 0; n < NEIGHBORS; n++) begin
              for (int k = 0; k < ITI_TAPS; k++) begin
                if (hit_iti_tap[t][n][k]) shadow.iti[t].taps[n][k] <= merged[ITI_COEF_W-1:0];
              end
            end
            if (hit_iti_ctrl[t]) begin
              shadow.iti[t].shift  <= merged[3:0];
              shadow.iti[t].freeze <= merged[16];
              shadow.iti[t].load   <= merged[24];
            end
          end
        end
      endcase
    end
  end

  // Pulse the stored-skew clear on a write of one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) skew_clear_q <= 1'b0;
    else skew_clear_q <= write && addr == SYNC_SKEW_CLEAR && pstrb[0] && pwdata[0];
  end

  assign skew_clear = skew_clear_q;

  // Load the stored skews at the end of a write access
  // The load leaves this unit unregistered, so the sync unit takes the skews at the same edge as
  // any other register takes its write.
  assign skew_load = write && addr == SYNC_SKEW;

  always_comb begin
    for (int r = 0; r < NREADERS; r++) skew_value[r] = merged[8*r+:SKEW_W];
  end

  // Keep the target of the last sector that left each equalizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_target_q <= '0;
    end else begin
      for (int t = 0; t < NTRACKS; t++) begin
        if (eq_target_valid[t]) last_target_q[t] <= eq_target[t];
      end
    end
  end

  // Copy an armed shadow set at the sector pulse
  assign copy = pulse && arm_q;
  assign start_bank = arm_q ? !active_q : active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q[0] <= SET_DEFAULT;
      bank_q[1] <= SET_DEFAULT;
      active_q  <= 1'b0;
    end else if (copy) begin
      if (active_q) bank_q[0] <= shadow;
      else bank_q[1] <= shadow;
      active_q <= !active_q;
    end
  end

  assign bank[0] = bank_q[0];
  assign bank[1] = bank_q[1];

  // Update the arm bit, an APB write winning over the pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
    end else if (write && addr == ARM && pstrb[0]) begin
      arm_q <= pwdata[0];
    end else if (pulse) begin
      arm_q <= 1'b0;
    end
  end

  // Keep the statistics queue
  assign stat_push = stat_valid && !stat_full;
  assign stat_pop  = access && !pwrite && pop_q;
  assign stat_head = stat_empty ? '0 : stat_fifo_head;

  sol_fifo #(
      .DEPTH (STAT_DEPTH),
      .data_t(stat_t)
  ) u_stat (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stat_push),
      .push_data(stat),
      .pop      (stat_pop),
      .head     (stat_fifo_head),
      .count    (stat_level),
      .empty    (stat_empty),
      .full     (stat_full)
  );

  // Count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sectors_q  <= '0;
      overruns_q <= '0;
      verdicts_q <= '0;
      drops_q    <= '0;
    end else begin
      if (stat_valid) sectors_q <= sectors_q + 1'b1;
      if (evt_overrun) overruns_q <= overruns_q + 1'b1;
      if (stat_valid && stat_full) drops_q <= drops_q + 1'b1;
      verdicts_q <= verdicts_q + DW'($countones(verdict));
    end
  end

  // Set and clear the interrupt status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
    end else begin
      if (write && addr == IRQ_ENABLE) enable_q <= merged[IRQ_BITS-1:0];
      if (write && addr == IRQ_STATUS) status_q <= status_q & ~w1c;
      if (stat_valid) status_q[IRQ_DONE] <= 1'b1;
      if (evt_overrun) status_q[IRQ_OVERRUN] <= 1'b1;
      if (evt_sync_fail) status_q[IRQ_SYNC_FAIL] <= 1'b1;
      if (evt_abort) status_q[IRQ_ABORT] <= 1'b1;
      if (evt_cut) status_q[IRQ_CUT] <= 1'b1;
      if (evt_mismatch) status_q[IRQ_MISMATCH] <= 1'b1;
      status_q[IRQ_STAT] <= 1'b0;
    end
  end

  // Show the queue level in place of a sticky bit
  always_comb begin
    status_view = status_q;
    status_view[IRQ_STAT] = !stat_empty;
  end

  assign irq = |(status_view & enable_q);

`ifndef SYNTHESIS
  initial begin
    assert (CFG == SOL_CFG)
    else $fatal(1, "sol_regs: CFG differs from the package build");
  end

  // Check the queue and the bus
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(capture));
  assert property (@(posedge clk) disable iff (!rst_n)
      copy && !(write && addr == ARM && pstrb[0]) |=> !arm_q);
  assert property (@(posedge clk) disable iff (!rst_n) status_q[IRQ_STAT] == 1'b0);
`endif

endmodule
