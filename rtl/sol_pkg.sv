// Solingen-TDMR shared definitions

`ifndef SOL_READERS
`define SOL_READERS 3
`endif
`ifndef SOL_TRACKS
`define SOL_TRACKS 3
`endif
`ifndef SOL_ISI_MEM
`define SOL_ISI_MEM 4
`endif
`ifndef SOL_WINDOWS
`define SOL_WINDOWS 8
`endif
`ifndef SOL_LLR_W
`define SOL_LLR_W 6
`endif
`ifndef SOL_MAX_SECTOR_BITS
`define SOL_MAX_SECTOR_BITS 36864
`endif

package sol_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned READERS;
    int unsigned TRACKS;
    int unsigned ISI_MEM;
    int unsigned WINDOWS;
    int unsigned LLR_W;
    int unsigned MAX_SECTOR_BITS;
  } sol_cfg_t;

  localparam sol_cfg_t SOL_CFG = '{
      READERS: `SOL_READERS,
      TRACKS: `SOL_TRACKS,
      ISI_MEM: `SOL_ISI_MEM,
      WINDOWS: `SOL_WINDOWS,
      LLR_W: `SOL_LLR_W,
      MAX_SECTOR_BITS: `SOL_MAX_SECTOR_BITS
  };

  // Build shorthands
  localparam int unsigned NREADERS = SOL_CFG.READERS;
  localparam int unsigned NTRACKS = SOL_CFG.TRACKS;
  localparam int unsigned MEM = SOL_CFG.ISI_MEM;
  localparam int unsigned NWINDOWS = SOL_CFG.WINDOWS;
  localparam int unsigned LLRW = SOL_CFG.LLR_W;
  localparam int unsigned SECTOR_MAX = SOL_CFG.MAX_SECTOR_BITS;
  localparam int unsigned STATES = 1 << MEM;

  // Fixed widths
  localparam int unsigned LANES = 4;  // samples or bits per clock on the sample path
  localparam int unsigned ITR_LOOKAHEAD = 20;  // clocks the timing acquisition runs ahead of the NCO
  localparam int unsigned ADC_W = 6;
  localparam int unsigned FE_W = 8;
  localparam int unsigned REBASE_W = FE_W + 1;
  localparam int unsigned Y_W = 8;
  localparam int unsigned ERR_W = 8;
  localparam int unsigned EQ_W = 8;
  localparam int unsigned EQ_TAPS = 10;
  localparam int unsigned EQ_COEF_W = 10;
  localparam int unsigned GPR_COEF_W = 8;
  localparam int unsigned NOM_TAPS = 3;
  localparam int unsigned ITI_TAPS = 5;
  localparam int unsigned ITI_COEF_W = 8;
  localparam int unsigned SYNC_W = 16;
  localparam int unsigned SKEW_W = 8;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned ROUND_W = 3;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PASS_W = 4;
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned SUB_BLOCK = 32;
  localparam int unsigned BEAT_LLRS = 8;
  localparam int unsigned ENERGY_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Derived widths
  localparam int unsigned POS_W = $clog2(SECTOR_MAX + 1);
  localparam int unsigned LANE_W = (NWINDOWS > 1) ? $clog2(NWINDOWS) : 1;
  localparam int unsigned READER_W = $clog2(NREADERS);
  localparam int unsigned TRACK_W = (NTRACKS > 1) ? $clog2(NTRACKS) : 1;
  localparam int unsigned APRI_W = LLRW + 1;
  localparam int unsigned BEAT_W = BEAT_LLRS * LLRW;
  localparam int unsigned NEIGHBORS = 2;

  // Pass pipeline constants
  localparam int unsigned HEAD = SUB_BLOCK;
  localparam int unsigned TAIL = SUB_BLOCK;
  localparam int unsigned ROW_LAT = 4 * SUB_BLOCK + 4;
  localparam int unsigned ITI_LAT = 4;
  localparam int unsigned COL_LOOK = 2;
  localparam int unsigned LATE_DELAY = ITI_LAT + ROW_LAT + COL_LOOK;
  localparam int unsigned OUT_LAT = 2;

  // Stream sideband layouts
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic               missing;
    logic               overrun;
    logic               sync_fail;
    logic               aborted;
    logic               cut;
    logic [ROUND_W-1:0] round;
    logic [TAG_W-1:0]   tag;
  } sol_llr_user_t;

  typedef struct packed {
    logic               pass;
    logic [ROUND_W-1:0] round;
    logic [TAG_W-1:0]   tag;
  } sol_ext_user_t;

  localparam int unsigned LLR_USER_W = $bits(sol_llr_user_t);
  localparam int unsigned EXT_USER_W = $bits(sol_ext_user_t);

  // Markers that travel with the samples
  typedef struct packed {
    logic start;
    logic fall;
    logic bank;
  } sol_marker_t;

  // Per-sector settings, one bank
  typedef struct packed {
    logic signed [7:0] asym;
    logic [11:0]       gain;
    logic [3:0]        gain_shift;
    logic              gain_freeze;
    logic signed [7:0] baseline;
    logic [3:0]        baseline_shift;
    logic              baseline_freeze;
    logic [9:0]        ta_threshold;
    logic [9:0]        ta_hangover;
    logic              ta_enable;
    logic [7:0]        preamble_level;
  } sol_fe_set_t;

  typedef struct packed {
    logic [17:0]                                    step;
    logic [NOM_TAPS-1:0][GPR_COEF_W-1:0]            nominal;
    logic [3:0]                                     kp_shift;
    logic [3:0]                                     ki_shift;
    logic                                           loop_freeze;
    logic                                           acq_enable;
    logic [3:0]                                     kp_pre_shift;
    logic [3:0]                                     ki_pre_shift;
    logic [NREADERS-1:0][1:0]                       source;
  } sol_itr_set_t;

  typedef struct packed {
    logic [SYNC_W-1:0] pattern;
    logic [1:0]        threshold;
    logic [9:0]        open;
    logic [9:0]        window;
  } sol_sync_set_t;

  typedef struct packed {
    logic [NREADERS-1:0][EQ_TAPS-1:0][EQ_COEF_W-1:0] taps;
    logic [MEM-1:0][GPR_COEF_W-1:0]             target;
    logic [3:0]                                     tap_shift;
    logic [3:0]                                     target_shift;
    logic                                           tap_freeze;
    logic                                           target_freeze;
    logic [NREADERS-1:0]                            readers;
  } sol_eq_set_t;

  typedef struct packed {
    logic [NEIGHBORS-1:0][ITI_TAPS-1:0][ITI_COEF_W-1:0] taps;
    logic                                               load;
    logic [3:0]                                         shift;
    logic                                               freeze;
  } sol_iti_set_t;

  typedef struct packed {
    logic [POS_W-1:0]  sector_bits;
    logic [7:0]        llr_scale;
    logic [PASS_W-1:0] otf_passes;
    logic [PASS_W-1:0] retry_passes;
    logic [PASS_W-1:0] retry_round;
    logic              retry_enable;
  } sol_det_set_t;

  typedef struct packed {
    sol_fe_set_t                fe;
    sol_itr_set_t               itr;
    sol_sync_set_t              sync;
    sol_eq_set_t [NTRACKS-1:0]   eq;
    sol_iti_set_t [NTRACKS-1:0]  iti;
    sol_det_set_t               det;
  } sol_set_t;

  // Reader front end to timing recovery, one clock of samples
  typedef struct packed {
    logic [LANES-1:0][FE_W-1:0] x;
    logic [LANES-1:0]           erase;
    sol_marker_t                marker;
    logic signed [REBASE_W-1:0] rebase;
  } sol_fe_out_t;

  // Timing recovery loop error back to the front end
  typedef struct packed {
    logic [LANES-1:0]            valid;
    logic [LANES-1:0][ERR_W-1:0] err;
    logic [LANES-1:0][Y_W-1:0]   level;
  } sol_loop_err_t;

  // Loop corrections that one reader's timing recovery offers the others
  typedef struct packed {
    logic                     estimate;
    logic                     tracking;
    logic signed [16:0]       kick;
    logic signed [23:0]       freq;
  } sol_itr_corr_t;

  // Timing recovery to sync, up to four bits, lowest lanes first
  typedef struct packed {
    logic                      no_estimate;
    logic [2:0]                count;
    logic [LANES-1:0][Y_W-1:0] y;
    logic [LANES-1:0]          dec;
    logic [LANES-1:0]          erase;
    logic [LANES-1:0]          start;
    logic [LANES-1:0]          fall;
    logic                      bank;
  } sol_bits_t;

  // Sync to equalizers, four aligned bits of every reader
  typedef struct packed {
    logic                                   valid;
    logic [NREADERS-1:0][LANES-1:0][Y_W-1:0] y;
    logic [NREADERS-1:0][LANES-1:0]          erase;
    logic                                   first;
    logic                                   data;
    logic                                   last;
    logic                                   aborted;
    logic                                   bank;
  } sol_aligned_t;

  // Sync outcome of one sector
  typedef struct packed {
    logic                              valid;
    logic                              sync_fail;
    logic                              aborted;
    logic [NREADERS-1:0]                missing;
    logic [NREADERS-1:0]                skew_fix;
    logic [NREADERS-1:0]                no_estimate;
    logic [NREADERS-1:0][SKEW_W-1:0]    skew;
  } sol_sync_evt_t;

  // Equalizer to sector buffer writer, four positions
  typedef struct packed {
    logic                        valid;
    logic [LANES-1:0][EQ_W-1:0]  z;
    logic [LANES-1:0]            erase;
    logic                        first;
    logic                        last;
    logic                        aborted;
  } sol_wr_req_t;

  // Equalizer results captured into the slot descriptor
  typedef struct packed {
    logic                                valid;
    logic [MEM-1:0][GPR_COEF_W-1:0]  target;
    logic [ENERGY_W-1:0]                 err_energy;
    logic [ENERGY_W-1:0]                 sig_energy;
    logic [POS_W-1:0]                    erasures;
  } sol_eq_desc_t;

  // Sector buffer row port, one lane, one position
  typedef struct packed {
    logic              valid;
    logic              head;
    logic              tail;
    logic              void_pos;
    logic              first_pass;
    logic [EQ_W-1:0]   z;
    logic              erase;
    logic [LLRW-1:0]  le_col;
    logic [LLRW-1:0]  l_out;
    logic [LLRW-1:0]  le_dec;
  } sol_lane_rd_t;

  // Canceller to row lane, one position
  typedef struct packed {
    logic              valid;
    logic              head;
    logic              tail;
    logic              void_pos;
    logic [EQ_W-1:0]   z;
    logic              erase;
    logic [APRI_W-1:0] apriori;
  } sol_row_in_t;

  // Row lane output, one position of the segment
  typedef struct packed {
    logic             valid;
    logic [LLRW-1:0] le_row;
  } sol_row_out_t;

  // Column stage write-back, one lane, one position
  typedef struct packed {
    logic             valid;
    logic [LLRW-1:0] le_col;
    logic [LLRW-1:0] l_out;
    logic             changed;
  } sol_wb_t;

  // Verdict beat toward the decoder plane
  typedef struct packed {
    logic                  valid;
    logic [BEAT_W-1:0]     data;
    logic                  last;
    logic [SLOT_W-1:0]     slot;
  } sol_ext_wr_t;

  // Send command from the scheduler to one track's stream
  typedef struct packed {
    logic                  valid;
    logic [SLOT_W-1:0]     slot;
    logic                  one_beat;
    logic [POS_W-4:0]      beats;
    sol_llr_user_t         user;
  } sol_send_t;

  // Output port of the sector buffer, one beat of eight positions
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [POS_W-4:0]  beat;
  } sol_out_req_t;

  typedef struct packed {
    logic              valid;
    logic [BEAT_W-1:0] data;
  } sol_out_rsp_t;

  // Verdict summary from one track's stream to the scheduler
  typedef struct packed {
    logic               valid;
    logic [TAG_W-1:0]   tag;
    logic [ROUND_W-1:0] round;
    logic               pass;
    logic               full;
  } sol_verdict_t;

  // Per-sector statistics record
  typedef struct packed {
    logic [TAG_W-1:0]                tag;
    logic [7:0]                      flags;
    logic [PASS_W-1:0]               passes;
    logic [POS_W-1:0]                erasures;
    logic [NREADERS-1:0][SKEW_W-1:0]  skew;
    logic [ENERGY_W-1:0]             err_energy;
    logic [ENERGY_W-1:0]             sig_energy;
  } sol_stat_t;

  // Reader layout of the build, as the specification's reader layout table gives it
  function automatic logic [NREADERS-1:0] track_readers(int unsigned t);
    logic [NREADERS-1:0] carry;
    carry = '0;
    if (NTRACKS == 1) begin
      carry = '1;
    end else if (NREADERS == NTRACKS) begin
      carry[t] = 1'b1;
    end else if (NTRACKS == 2 && NREADERS == 3) begin
      carry = (t == 0) ? NREADERS'(3'b011) : NREADERS'(3'b110);
    end else if (NTRACKS == 2) begin
      carry = (t == 0) ? NREADERS'(4'b0111) : NREADERS'(4'b1110);
    end else begin
      carry = (t == 0) ? NREADERS'(4'b0011) : (t == 1) ? NREADERS'(4'b0110) : NREADERS'(4'b1100);
    end
    return carry;
  endfunction

  function automatic int unsigned track_centre_reader(int unsigned t);
    if (NTRACKS == 1) return (NREADERS - 1) / 2;
    if (NREADERS == NTRACKS) return t;
    return (t == 0) ? 0 : (t == NTRACKS - 1) ? NREADERS - 1 : 1;
  endfunction

  function automatic logic [1:0] reader_source(int unsigned r);
    if (NREADERS > NTRACKS && NTRACKS > 1 && r > 0 && r < NREADERS - 1)
      return (2 * r < NREADERS) ? 2'd0 : 2'(NREADERS - 1);
    return 2'(r);
  endfunction

endpackage
