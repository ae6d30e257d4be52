// Canceller and column stage testbench

module sol_col_tb;
  import sol_pkg::*;

  localparam int LEN_HEAD = 32;
  localparam int SEG_LEN = 64;
  localparam int STREAM_LEN = LEN_HEAD + SEG_LEN + LEN_HEAD;
  localparam int SECTOR_BITS = SEG_LEN * NWINDOWS - LEN_HEAD;
  localparam int RUNS = 5;
  localparam int PASSES = 3;
  localparam int CONVERGE_RUN = RUNS - 1;
  localparam int CONVERGE_PASSES = 8;
  localparam int LEAD = 8;
  localparam int GAP = 5;
  localparam int DRAIN = 200;
  localparam int RUN_CLOCKS = LEAD + CONVERGE_PASSES * (STREAM_LEN + GAP) + DRAIN;
  localparam int ADAPT_LAT = 9 + $clog2(NWINDOWS);
  localparam int TAP_MAX = (1 << (ITI_COEF_W - 1)) - 1;
  localparam int ERR_MAX = 511;
  localparam int TRUE_TAP_MAX = 16;
  localparam int TRUE_CENTER_MAX = 24;
  localparam int NOISE_MAX = 2;
  localparam int CONVERGE_TOLERANCE = 2;
  localparam int CLOCKS = RUNS * RUN_CLOCKS;
  localparam int RESET_CLOCKS = 4;
  localparam int WATCHDOG = CLOCKS + 1000;
  localparam int COL_LAT = 14;
  localparam int COL_SETUP = 8;
  localparam int COL_LAST_WB = LEN_HEAD + SEG_LEN - 1 + LATE_DELAY + COL_LAT;
  localparam int ITI_START_DEPTH = 2;
  localparam int WB_DELAY = (NTRACKS > 1) ? LATE_DELAY + COL_LAT : LATE_DELAY + 1;
  localparam int ROW_DELAY = ITI_LAT + ROW_LAT;
  localparam int LLR_MAX = (1 << (LLRW - 1)) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int dump = 0;

  sol_lane_rd_t stim[CLOCKS][NTRACKS][NWINDOWS];
  logic signed [LLRW-1:0] le_row_plane[CLOCKS][NTRACKS][NWINDOWS];
  sol_row_in_t expect_row_in[CLOCKS][NTRACKS][NWINDOWS];
  sol_wb_t expect_wb[CLOCKS][NTRACKS][NWINDOWS];

  sol_lane_rd_t rd[NTRACKS][NWINDOWS];
  sol_lane_rd_t rd_late[NTRACKS][NWINDOWS];
  sol_row_out_t row_out[NTRACKS][NWINDOWS];
  sol_row_in_t row_in[NTRACKS][NWINDOWS];
  sol_wb_t wb[NTRACKS][NWINDOWS];
  sol_iti_set_t taps[NTRACKS];
  logic [MEM-1:0][GPR_COEF_W-1:0] target[NTRACKS];
  logic [7:0] llr_scale;

  sol_iti_set_t run_taps[RUNS][NTRACKS];
  logic [MEM-1:0][GPR_COEF_W-1:0] run_target[RUNS][NTRACKS];
  logic [7:0] run_scale[RUNS];

  // Canceller settings per run and the expected tap sets
  typedef logic [NEIGHBORS-1:0][ITI_TAPS-1:0][ITI_COEF_W-1:0] taps_t;
  sol_iti_set_t run_set[RUNS][NTRACKS];
  taps_t run_desc[RUNS][NTRACKS];
  bit run_select[RUNS];
  int run_passes[RUNS];
  int pass_first[RUNS][CONVERGE_PASSES];
  taps_t true_taps[NTRACKS];
  taps_t running_ref[NTRACKS];
  taps_t pass_ref[CLOCKS][NTRACKS];
  sol_iti_set_t used_ref[CLOCKS][NTRACKS];
  bit used_check[CLOCKS];
  bit is_start_clock[CLOCKS];
  bit next_expected[CLOCKS];
  taps_t next_ref[CLOCKS][NTRACKS];
  taps_t converged[NTRACKS];

  // Start state of every pass and its coverage
  logic [MEM-1:0] pass_start[CLOCKS];
  logic [MEM-1:0] col_start_plane[CLOCKS];
  bit col_start_held[CLOCKS];
  int col_reached = 0;
  int iti_reached = 0;
  int col_bins[MEM][2];
  int iti_bins[MEM][2];

  sol_iti_set_t iti_set[NTRACKS];
  logic [MEM-1:0][GPR_COEF_W-1:0] iti_target[NTRACKS];
  taps_t iti_desc[NTRACKS];
  logic iti_select;
  logic [MEM-1:0] iti_start;
  logic [MEM-1:0] col_start;
  sol_iti_set_t taps_used[NTRACKS];
  taps_t taps_next[NTRACKS];
  logic taps_next_valid[NTRACKS];

  always #1.25 clk = ~clk;

  // Devices under test
  if (NTRACKS > 1) begin : g_multi
    for (genvar t = 0; t < NTRACKS; t++) begin : g_track
      sol_lane_rd_t nbr_rd[NEIGHBORS][NWINDOWS];
      logic nbr_present[NEIGHBORS];

      for (genvar w = 0; w < NWINDOWS; w++) begin : g_lane
        assign nbr_rd[0][w] = (t > 0) ? rd[(t>0)?t-1 : 0][w] : '0;
        assign nbr_rd[1][w] = (t < NTRACKS - 1) ? rd[(t<NTRACKS-1)?t+1 : t][w] : '0;
      end
      assign nbr_present[0] = (t > 0);
      assign nbr_present[1] = (t < NTRACKS - 1);

      sol_iti u_iti (
          .clk            (clk),
          .rst_n          (rst_n),
          .rd             (rd[t]),
          .nbr_rd         (nbr_rd),
          .nbr_present    (nbr_present),
          .taps           (iti_set[t]),
          .target         (iti_target[t]),
          .start          (iti_start),
          .desc_taps      (iti_desc[t]),
          .desc_select    (iti_select),
          .row_in         (row_in[t]),
          .taps_used      (taps_used[t]),
          .taps_next      (taps_next[t]),
          .taps_next_valid(taps_next_valid[t])
      );
    end

    sol_col u_col (
        .clk      (clk),
        .rst_n    (rst_n),
        .row_out  (row_out),
        .rd_late  (rd_late),
        .target   (target),
        .taps     (taps),
        .llr_scale(llr_scale),
        .start    (col_start),
        .wb       (wb)
    );
  end else begin : g_single
    assign taps_used[0] = '0;
    assign taps_next[0] = '0;
    assign taps_next_valid[0] = 1'b0;

    sol_pass1d u_pass1d (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd     (rd[0]),
        .rd_late(rd_late[0]),
        .row_in (row_in[0]),
        .row_out(row_out[0]),
        .wb     (wb[0])
    );
  end

  // Reference arithmetic
  function automatic longint sat(longint x, int width);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    return (x > high) ? high : (x < low) ? low : x;
  endfunction

  function automatic longint satl(longint x, int width);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    return (x > high) ? high : (x < -high) ? -high : x;
  endfunction

  function automatic longint rnd(longint x, int shift);
    return (shift == 0) ? x : (x + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int soft_symbol(longint llr);
    longint magnitude = (llr < 0) ? -llr : llr;
    longint index;
    real level;
    if (LLRW <= 6) index = magnitude <<< (6 - LLRW);
    else index = rnd(magnitude, LLRW - 6);
    if (index > 63) index = 63;
    level = $floor(16.0 * $tanh(real'(index) / 8.0) + 0.5);
    return (llr < 0) ? -int'(level) : int'(level);
  endfunction

  function automatic longint sx(logic [15:0] value, int width);
    return longint'(signed'(value << (16 - width))) >>> (16 - width);
  endfunction

  function automatic bit is_segment(sol_lane_rd_t entry);
    return entry.valid && !entry.head && !entry.tail;
  endfunction

  function automatic bit has_row_output(sol_lane_rd_t entry);
    return entry.valid && !entry.tail && !entry.void_pos;
  endfunction

  // Find the start bit that a lane-0 head position stands for, or -1
  function automatic int start_bit(int clock, int first, int lane, int depth);
    int position = SEG_LEN * lane - LEN_HEAD + clock - first;
    if (lane != 0 || position >= 0 || position < -depth) return -1;
    return -position - 1;
  endfunction

  function automatic int start_symbol(int first, int index);
    return pass_start[first][index] ? 16 : -16;
  endfunction

  function automatic int iti_start_bit(int clock, int first, int track, int lane);
    sol_lane_rd_t entry;
    if (track < 0 || track >= NTRACKS) return -1;
    if (clock < first || clock >= first + STREAM_LEN) return -1;
    entry = stim[clock][track][lane];
    if (!entry.valid || !entry.void_pos) return -1;
    return start_bit(clock, first, lane, ITI_START_DEPTH);
  endfunction

  // Neighbour symbol seen by the canceller, zero outside the stream
  function automatic int iti_symbol(int clock, int first, int track, int lane);
    sol_lane_rd_t entry;
    int index = iti_start_bit(clock, first, track, lane);
    if (index >= 0) return start_symbol(first, index);
    if (track < 0 || track >= NTRACKS) return 0;
    if (clock < first || clock >= first + STREAM_LEN) return 0;
    entry = stim[clock][track][lane];
    if (!entry.valid || entry.void_pos) return 0;
    return soft_symbol(sat(sx(entry.l_out, LLRW) + sx(entry.le_dec, LLRW), LLRW + 1));
  endfunction

  // Symbol seen by the column stage
  function automatic int col_symbol(int clock, int first, int track, int lane);
    sol_lane_rd_t entry = stim[clock][track][lane];
    longint llr;
    int index = start_bit(clock, first, lane, MEM);
    if (index >= 0) return start_symbol(first, index);
    if (!entry.valid || entry.void_pos) return 0;
    if (entry.tail) llr = sx(entry.l_out, LLRW) + sx(entry.le_dec, LLRW);
    else
      llr = longint'(le_row_plane[clock][track][lane]) + sx(
          entry.le_col, LLRW
      ) + sx(
          entry.le_dec, LLRW
      );
    return soft_symbol(sat(llr, LLRW + 1));
  endfunction

  // Count an output that a start bit reaches through a nonzero coefficient
  function automatic void count_start(bit canceller, logic [MEM-1:0] reach, logic [MEM-1:0] state);
    if (reach == '0) return;
    if (canceller) iti_reached++;
    else col_reached++;
    for (int b = 0; b < MEM; b++) begin
      if (!reach[b]) continue;
      if (canceller) iti_bins[b][state[b]]++;
      else col_bins[b][state[b]]++;
    end
  endfunction

  function automatic void reference_iti(int clock, int first, int track, int lane);
    sol_lane_rd_t entry = stim[clock][track][lane];
    sol_row_in_t result = '0;
    longint sum = 0;
    longint z;
    logic [MEM-1:0] reach = '0;
    result.valid = entry.valid;
    result.head = entry.head;
    result.tail = entry.tail;
    result.void_pos = entry.void_pos;
    result.erase = entry.erase;
    if (entry.valid && !entry.void_pos) begin
      for (int n = 0; n < NEIGHBORS; n++) begin
        for (int k = 0; k < ITI_TAPS; k++) begin
          int neighbor = (n == 0) ? track - 1 : track + 1;
          int index = iti_start_bit(clock + k - 2, first, neighbor, lane);
          sum += sx(pass_ref[first][track][n][k], ITI_COEF_W) *
              iti_symbol(clock + k - 2, first, neighbor, lane);
          if (index >= 0 && pass_ref[first][track][n][k] != '0) reach[index] = 1'b1;
        end
      end
      z = sx(entry.z, EQ_W);
      if (!entry.first_pass && NTRACKS > 1) begin
        z = sat(z - rnd(sum, 6), EQ_W);
        count_start(1'b1, reach, pass_start[first]);
      end
      result.z = EQ_W'(z);
      result.apriori = APRI_W'(sx(entry.le_col, LLRW) + sx(entry.le_dec, LLRW));
    end
    expect_row_in[clock+ITI_LAT][track][lane] = result;
  endfunction

  function automatic void reference_col(int run, int first, int clock, int lane);
    longint obs[NTRACKS];
    longint prior[NTRACKS];
    longint metric[1<<NTRACKS];
    for (int t = 0; t < NTRACKS; t++) begin
      sol_lane_rd_t entry = stim[clock][t][lane];
      longint sum = 64 * sx(entry.z, EQ_W);
      logic [MEM-1:0] reach = '0;
      for (int k = 1; k <= MEM; k++) begin
        int index = start_bit(clock - k, first, lane, MEM);
        sum -= 4 * sx(run_target[run][t][k-1], GPR_COEF_W) * col_symbol(clock - k, first, t, lane);
        if (index >= 0 && run_target[run][t][k-1] != '0) reach[index] = 1'b1;
      end
      for (int n = 0; n < NEIGHBORS; n++) begin
        int neighbor = (n == 0) ? t - 1 : t + 1;
        if (neighbor < 0 || neighbor >= NTRACKS) continue;
        for (int k = 0; k < ITI_TAPS; k++) begin
          int index = start_bit(clock + k - 2, first, lane, MEM);
          if (k == 2) continue;
          sum -= sx(
              run_taps[run][t].taps[n][k], ITI_COEF_W
          ) * col_symbol(
              clock + k - 2, first, neighbor, lane
          );
          if (index >= 0 && run_taps[run][t].taps[n][k] != '0) reach[index] = 1'b1;
        end
      end
      count_start(1'b0, reach, pass_start[first]);
      obs[t]   = sat(rnd(sum, 4), 11);
      prior[t] = sat(longint'(le_row_plane[clock][t][lane]) + sx(entry.le_dec, LLRW), LLRW + 1);
    end
    for (int h = 0; h < (1 << NTRACKS); h++) begin
      metric[h] = 0;
      for (int t = 0; t < NTRACKS; t++) begin
        longint level = 4 * 32 * (((h >> t) & 1) ? 1 : -1);
        for (int n = 0; n < NEIGHBORS; n++) begin
          int neighbor = (n == 0) ? t - 1 : t + 1;
          if (neighbor < 0 || neighbor >= NTRACKS) continue;
          level += sx(run_taps[run][t].taps[n][2], ITI_COEF_W) * (((h >> neighbor) & 1) ? 1 : -1);
        end
        if (!stim[clock][t][lane].erase) begin
          metric[h] -= longint'(run_scale[run]) * (obs[t] - level) * (obs[t] - level);
        end
        if ((h >> t) & 1) metric[h] += prior[t] <<< 16;
      end
    end
    for (int t = 0; t < NTRACKS; t++) begin
      longint best[2] = '{-(longint'(1) <<< 62), -(longint'(1) <<< 62)};
      longint extrinsic;
      longint total;
      sol_wb_t result = '0;
      for (int h = 0; h < (1 << NTRACKS); h++) begin
        int b = (h >> t) & 1;
        if (metric[h] > best[b]) best[b] = metric[h];
      end
      extrinsic = satl(rnd(best[1] - best[0] - (prior[t] <<< 16), 16), LLRW);
      total = satl(longint'(le_row_plane[clock][t][lane]) + extrinsic, LLRW);
      result.valid = 1'b1;
      result.le_col = LLRW'(extrinsic);
      result.l_out = LLRW'(total);
      result.changed = (total > 0) != (sx(stim[clock][t][lane].l_out, LLRW) > 0);
      expect_wb[clock+WB_DELAY][t][lane] = result;
    end
  endfunction

  function automatic void reference_pass1d(int clock, int lane);
    sol_wb_t result = '0;
    longint  le_row = longint'(le_row_plane[clock][0][lane]);
    result.valid = 1'b1;
    result.le_col = '0;
    result.l_out = LLRW'(le_row);
    result.changed = (le_row > 0) != (sx(stim[clock][0][lane].l_out, LLRW) > 0);
    expect_wb[clock+WB_DELAY][0][lane] = result;
  endfunction

  // Draw a coefficient, redrawing zero where it must weigh a start symbol
  function automatic logic [7:0] draw_coef(int low, int high, bit nonzero);
    int value;
    do value = low + int'($urandom_range(high - low)); while (nonzero && value == 0);
    return 8'(value);
  endfunction

  function automatic logic [LLRW-1:0] random_llr();
    return LLRW'(int'($urandom_range(2 * LLR_MAX)) - LLR_MAX);
  endfunction

  // Build one pass stream on every lane and track
  // A convergence pass takes its samples and decisions from a channel with known ITI, the others are random.
  function automatic void build_pass(int first, bit first_pass, bit converge, int bits[NTRACKS][]);
    for (int t = 0; t < NTRACKS; t++) begin
      for (int w = 0; w < NWINDOWS; w++) begin
        for (int j = 0; j < STREAM_LEN; j++) begin
          sol_lane_rd_t entry = '0;
          int position = SEG_LEN * w - LEN_HEAD + j;
          entry.valid = 1'b1;
          entry.head = (j < LEN_HEAD);
          entry.tail = (j >= LEN_HEAD + SEG_LEN);
          entry.first_pass = first_pass;
          if (position < 0 || position >= SECTOR_BITS) begin
            entry.void_pos = 1'b1;
          end else begin
            if (converge) begin
              entry.z = EQ_W'(bits[t][SECTOR_BITS+position]);
              if (!first_pass)
                entry.l_out = (bits[t][position] > 0) ? LLRW'(LLR_MAX) : LLRW'(-LLR_MAX);
            end else begin
              entry.z = EQ_W'($urandom_range(255));
              entry.erase = ($urandom_range(7) == 0);
              if (!first_pass) begin
                entry.le_col = random_llr();
                entry.l_out  = random_llr();
                entry.le_dec = random_llr();
              end
            end
            if (!entry.tail) begin
              le_row_plane[first+j][t][w] = random_llr();
            end
          end
          stim[first+j][t][w] = entry;
        end
      end
    end
  endfunction

  function automatic int decision(int clock, int track, int lane);
    return (sx(stim[clock][track][lane].l_out, LLRW) > 0) ? 1 : -1;
  endfunction

  // Choose the pass taps at a stream start
  function automatic void start_pass(int run, int first, bit first_pass);
    is_start_clock[first] = 1'b1;
    for (int t = 0; t < NTRACKS; t++) begin
      taps_t chosen;
      if (first_pass) chosen = run_set[run][t].load ? run_set[run][t].taps : running_ref[t];
      else chosen = run_select[run] ? run_desc[run][t] : running_ref[t];
      pass_ref[first][t] = chosen;
      for (int c = first + 1; c <= first + STREAM_LEN; c++) begin
        used_ref[c][t] = '0;
        used_ref[c][t].taps = chosen;
        used_ref[c][t].shift = run_set[run][t].shift;
        used_ref[c][t].freeze = run_set[run][t].freeze;
        used_check[c] = 1'b1;
      end
    end
  endfunction

  // Sum the LMS products of a pass and update the taps
  function automatic void adapt_pass(int run, int first, bit first_pass);
    int tail_clock = first + LEN_HEAD + SEG_LEN;
    for (int t = 0; t < NTRACKS; t++) begin
      longint acc[NEIGHBORS][ITI_TAPS];
      taps_t taps_now = pass_ref[first][t];
      taps_t updated;
      foreach (acc[n, k]) acc[n][k] = 0;
      for (int w = 0; w < NWINDOWS; w++) begin
        for (int j = LEN_HEAD; j < LEN_HEAD + SEG_LEN; j++) begin
          int clock = first + j;
          sol_lane_rd_t entry = stim[clock][t][w];
          bit good = entry.valid && !entry.void_pos && !entry.erase && !entry.first_pass;
          longint sum = 0;
          longint reference;
          longint error;
          for (int k = 1; k <= MEM; k++) begin
            if (!stim[clock-k][t][w].valid || stim[clock-k][t][w].void_pos) good = 1'b0;
          end
          if (!good) continue;
          for (int n = 0; n < NEIGHBORS; n++) begin
            for (int k = 0; k < ITI_TAPS; k++) begin
              sum += sx(taps_now[n][k], ITI_COEF_W) *
                  iti_symbol(clock + k - 2, first, (n == 0) ? t - 1 : t + 1, w);
            end
          end
          reference = 32 * decision(clock, t, w);
          for (int k = 1; k <= MEM; k++) begin
            reference += sx(run_target[run][t][k-1], GPR_COEF_W) * decision(clock - k, t, w);
          end
          error = sat(sx(entry.z, EQ_W) - rnd(sum, 6) - reference, 10);
          for (int n = 0; n < NEIGHBORS; n++) begin
            for (int k = 0; k < ITI_TAPS; k++) begin
              acc[n][k] += error * iti_symbol(clock + k - 2, first, (n == 0) ? t - 1 : t + 1, w);
            end
          end
        end
      end
      for (int n = 0; n < NEIGHBORS; n++) begin
        for (int k = 0; k < ITI_TAPS; k++) begin
          if (first_pass || run_set[run][t].freeze) updated[n][k] = taps_now[n][k];
          else
            updated[n][k] = ITI_COEF_W'(sat(
                sx(
                    taps_now[n][k], ITI_COEF_W
                ) + rnd(
                    acc[n][k], 8 + run_set[run][t].shift
                ),
                ITI_COEF_W
            ));
        end
      end
      running_ref[t] = updated;
      next_ref[tail_clock+ADAPT_LAT][t] = updated;
    end
    next_expected[tail_clock+ADAPT_LAT] = 1'b1;
  endfunction

  // Draw channel bits and samples: bits[t][p] is the symbol, bits[t][N + p] the sample
  function automatic void draw_channel(int run, ref int bits[NTRACKS][]);
    for (int t = 0; t < NTRACKS; t++) begin
      bits[t] = new[2 * SECTOR_BITS];
      for (int p = 0; p < SECTOR_BITS; p++) bits[t][p] = $urandom_range(1) ? 1 : -1;
    end
    for (int t = 0; t < NTRACKS; t++) begin
      for (int p = 0; p < SECTOR_BITS; p++) begin
        longint quarter = 4 * 32 * bits[t][p];
        for (int k = 1; k <= MEM; k++) begin
          if (p - k >= 0) quarter += 4 * sx(run_target[run][t][k-1], GPR_COEF_W) * bits[t][p-k];
        end
        for (int n = 0; n < NEIGHBORS; n++) begin
          int neighbor = (n == 0) ? t - 1 : t + 1;
          if (neighbor < 0 || neighbor >= NTRACKS) continue;
          for (int k = 0; k < ITI_TAPS; k++) begin
            int q = p + k - 2;
            if (q >= 0 && q < SECTOR_BITS)
              quarter += sx(true_taps[t][n][k], ITI_COEF_W) * bits[neighbor][q];
          end
        end
        quarter += 4 * (int'($urandom_range(2 * NOISE_MAX)) - NOISE_MAX);
        bits[t][SECTOR_BITS+p] = int'(sat(rnd(quarter, 2), EQ_W));
      end
    end
  endfunction

  // Pick the shift that gives about 0.6 of the least-squares step
  function automatic int converge_shift();
    real used = real'(SECTOR_BITS - MEM);
    real best_distance = 1.0e9;
    int  best = 0;
    for (int shift = 0; shift < 16; shift++) begin
      real mu = 4.0 * used / (2.0 ** (8 + shift));
      real distance = (mu > 0.6) ? mu - 0.6 : 0.6 - mu;
      if (distance < best_distance) begin
        best_distance = distance;
        best = shift;
      end
    end
    return best;
  endfunction

  // Compute every expected output of a pass
  function automatic void expect_pass(int run, int first);
    for (int w = 0; w < NWINDOWS; w++) begin
      for (int j = 0; j < STREAM_LEN; j++) begin
        for (int t = 0; t < NTRACKS; t++) begin
          reference_iti(first + j, first, t, w);
        end
        if (is_segment(stim[first+j][0][w]) && !stim[first+j][0][w].void_pos) begin
          if (NTRACKS > 1) reference_col(run, first, first + j, w);
          else reference_pass1d(first + j, w);
        end
      end
    end
  endfunction

  initial begin
    for (int c = 0; c < CLOCKS; c++) begin
      is_start_clock[c] = 1'b0;
      used_check[c] = 1'b0;
      next_expected[c] = 1'b0;
      pass_start[c] = '0;
      col_start_plane[c] = '0;
      col_start_held[c] = 1'b0;
      for (int t = 0; t < NTRACKS; t++) begin
        for (int w = 0; w < NWINDOWS; w++) begin
          stim[c][t][w] = '0;
          pass_ref[c][t] = '0;
          next_ref[c][t] = '0;
          le_row_plane[c][t][w] = '0;
          expect_row_in[c][t][w] = '0;
          expect_wb[c][t][w] = '0;
        end
      end
    end
    foreach (running_ref[t]) running_ref[t] = '0;
    for (int r = 0; r < RUNS; r++) begin
      int bits[NTRACKS][];
      bit converge;
      converge = (r == CONVERGE_RUN);
      run_scale[r] = (r == 0 || converge) ? 8'd128 : 8'($urandom_range(255));
      run_select[r] = (r == 3);
      run_passes[r] = converge ? CONVERGE_PASSES : PASSES;
      for (int t = 0; t < NTRACKS; t++) begin
        run_taps[r][t] = '0;
        for (int n = 0; n < NEIGHBORS; n++) begin
          for (int k = 0; k < ITI_TAPS; k++) begin
            int limit = (k == 2) ? TRUE_CENTER_MAX : TRUE_TAP_MAX;
            if (converge)
              run_taps[r][t].taps[n][k] = ITI_COEF_W'(int'($urandom_range(2 * limit)) - limit);
            else
              run_taps[r][t].taps[n][k] = (r == 0) ? draw_coef(-32, 32, k < 2) :
                  draw_coef(0, 255, k < 2);
            run_desc[r][t][n][k] = draw_coef(0, 255, k < 2);
          end
        end
        for (int k = 0; k < MEM; k++) begin
          if (converge) run_target[r][t][k] = (k == 0) ? 8'd16 : (k == 1) ? 8'd8 : 8'd0;
          else
            run_target[r][t][k] = (r == 0) ? draw_coef(-16, 16, 1'b1) : draw_coef(0, 255, 1'b1);
        end
        run_set[r][t] = '0;
        run_set[r][t].load = (r == 0 || r == 2 || converge);
        run_set[r][t].taps = (r == 0 || r == 2) ? run_taps[r][t].taps :
            converge ? '0 : taps_t'({3{$urandom()}});
        run_set[r][t].shift = (r == 0) ? 4'd3 :
            converge ? 4'(converge_shift()) : 4'($urandom_range(7));
        run_set[r][t].freeze = (r == 2);
        if (converge) true_taps[t] = run_taps[r][t].taps;
      end
      if (converge) draw_channel(r, bits);
      for (int p = 0; p < run_passes[r]; p++) begin
        if (converge) pass_first[r][p] = r * RUN_CLOCKS + LEAD + p * (STREAM_LEN + GAP);
        else if (p == 0) pass_first[r][p] = r * RUN_CLOCKS + LEAD;
        else if (p == 1) pass_first[r][p] = pass_first[r][0] + STREAM_LEN + GAP;
        else pass_first[r][p] = pass_first[r][p-1] + STREAM_LEN;
        build_pass(pass_first[r][p], p == 0, converge, bits);
      end

      // Draw the start state of every pass and hold it on the column stage
      // The third pass of a random run takes the complement of the second, so
      // that every start bit takes both values in passes that subtract ITI.
      for (int p = 0; p < run_passes[r]; p++) begin
        int first;
        first = pass_first[r][p];
        if (p == 2 && !converge) pass_start[first] = ~pass_start[pass_first[r][1]];
        else pass_start[first] = MEM'($urandom());
        for (int c = first + LATE_DELAY - COL_SETUP; c <= first + COL_LAST_WB; c++) begin
          col_start_plane[c] = pass_start[first];
          col_start_held[c]  = 1'b1;
        end
      end
      for (int p = 0; p < run_passes[r]; p++) begin
        if (NTRACKS > 1) start_pass(r, pass_first[r][p], p == 0);
        expect_pass(r, pass_first[r][p]);
        if (NTRACKS > 1) adapt_pass(r, pass_first[r][p], p == 0);
      end
    end
    $display("sol_col_tb: %0d tracks, %0d lanes, ISI_MEM %0d, LLR_W %0d, %0d runs of %0d passes",
             NTRACKS, NWINDOWS, MEM, LLRW, RUNS, PASSES);
    dump_settings();
  end

  // Write settings, stimulus and outputs for the Python model
  function automatic void dump_settings();
    string path;
    if (!$value$plusargs("dump=%s", path)) return;
    dump = $fopen(path, "w");
    if (dump == 0) $fatal(1, "sol_col_tb: cannot open %s", path);
    $display("sol_col_tb: writing %s", path);
    $fdisplay(dump, "cfg %0d %0d %0d %0d %0d", NTRACKS, NWINDOWS, MEM, LLRW, RUN_CLOCKS);
    for (int r = 0; r < RUNS; r++) begin
      $fdisplay(dump, "scale %0d %0d", r, run_scale[r]);
      for (int t = 0; t < NTRACKS; t++) begin
        for (int n = 0; n < NEIGHBORS; n++) begin
          for (int k = 0; k < ITI_TAPS; k++) begin
            $fdisplay(dump, "tap %0d %0d %0d %0d %0d", r, t, n, k, run_taps[r][t].taps[n][k]);
          end
        end
        for (int k = 0; k < MEM; k++) begin
          $fdisplay(dump, "target %0d %0d %0d %0d", r, t, k, run_target[r][t][k]);
        end
      end
    end
  endfunction

  always @(negedge clk) begin
    if (dump != 0 && cycle < CLOCKS) begin
      if (is_start_clock[cycle]) $fdisplay(dump, "istart %0d %0d", cycle, iti_start);
      if (rd_late[0][0].valid) $fdisplay(dump, "cstart %0d %0d", cycle, col_start);
      for (int t = 0; t < NTRACKS; t++) begin
        if (is_start_clock[cycle]) begin
          $fdisplay(dump, "set %0d %0d %0d %0d %0d %0d", cycle, t, iti_set[t].load,
                    iti_set[t].shift, iti_set[t].freeze, iti_select);
          for (int n = 0; n < NEIGHBORS; n++) begin
            for (int k = 0; k < ITI_TAPS; k++) begin
              $fdisplay(dump, "stap %0d %0d %0d %0d %0d", cycle, t, n, k, iti_set[t].taps[n][k]);
              $fdisplay(dump, "dtap %0d %0d %0d %0d %0d", cycle, t, n, k, iti_desc[t][n][k]);
            end
          end
          for (int k = 0; k < MEM; k++) begin
            $fdisplay(dump, "gpr %0d %0d %0d %0d", cycle, t, k, iti_target[t][k]);
          end
        end
        if (rst_n && taps_next_valid[t]) begin
          for (int n = 0; n < NEIGHBORS; n++) begin
            for (int k = 0; k < ITI_TAPS; k++) begin
              $fdisplay(dump, "next %0d %0d %0d %0d %0d", cycle, t, n, k, taps_next[t][n][k]);
            end
          end
        end
        for (int w = 0; w < NWINDOWS; w++) begin
          if (rd[t][w].valid) begin
            $fdisplay(dump, "in %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle, t, w,
                      rd[t][w].head, rd[t][w].tail, rd[t][w].void_pos, rd[t][w].first_pass,
                      rd[t][w].z, rd[t][w].erase, rd[t][w].le_col, rd[t][w].l_out, rd[t][w].le_dec,
                      le_row_plane[cycle][t][w]);
          end
          if (rst_n && (row_in[t][w].valid || wb[t][w].valid)) begin
            $fdisplay(dump, "out %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                      t, w, row_in[t][w].valid, row_in[t][w].head, row_in[t][w].tail,
                      row_in[t][w].void_pos, row_in[t][w].z, row_in[t][w].erase,
                      row_in[t][w].apriori, wb[t][w].valid, wb[t][w].le_col, wb[t][w].l_out,
                      wb[t][w].changed);
          end
        end
      end
    end
  end

  // Track the convergence run
  int converge_updates = 0;

  function automatic int tap_error(int t);
    int worst = 0;
    for (int n = 0; n < NEIGHBORS; n++) begin
      int neighbor = (n == 0) ? t - 1 : t + 1;
      if (neighbor < 0 || neighbor >= NTRACKS) continue;
      for (int k = 0; k < ITI_TAPS; k++) begin
        int distance = int'(sx(
            taps_next[t][n][k], ITI_COEF_W
        ) - sx(
            true_taps[t][n][k], ITI_COEF_W
        ));
        if (distance < 0) distance = -distance;
        if (distance > worst) worst = distance;
      end
    end
    return worst;
  endfunction

  function automatic void report_convergence();
    converge_updates++;
    for (int t = 0; t < NTRACKS; t++) begin
      converged[t] = taps_next[t];
      $display("sol_col_tb: convergence pass %0d track %0d, largest tap error %0d",
               converge_updates, t, tap_error(t));
    end
  endfunction

  function automatic void check_convergence();
    if (NTRACKS == 1) begin
      $display("sol_col_tb: convergence not checked, the build has one track");
      return;
    end
    if (converge_updates != CONVERGE_PASSES) begin
      failed++;
      $error("sol_col_tb: %0d convergence updates seen, expected %0d", converge_updates,
             CONVERGE_PASSES);
    end
    for (int t = 0; t < NTRACKS; t++) begin
      if (tap_error(t) <= CONVERGE_TOLERANCE) begin
        passed++;
      end else begin
        failed++;
        $error("sol_col_tb: track %0d taps did not converge, largest error %0d", t, tap_error(t));
      end
    end
  endfunction

  // Report the outputs that the start state reaches and fail on a bit value that reaches none
  function automatic void check_start();
    if (NTRACKS == 1) begin
      $display("sol_col_tb: start state not checked, the build has one track");
      return;
    end
    $display("sol_col_tb: start state reaches %0d write-backs and %0d canceller outputs",
             col_reached, iti_reached);
    for (int b = 0; b < MEM; b++) begin
      $display("sol_col_tb: start bit %0d clear reaches %0d write-backs and %0d canceller outputs",
               b, col_bins[b][0], iti_bins[b][0]);
      $display("sol_col_tb: start bit %0d set reaches %0d write-backs and %0d canceller outputs", b,
               col_bins[b][1], iti_bins[b][1]);
      for (int v = 0; v < 2; v++) begin
        if (col_bins[b][v] > 0 && (b >= ITI_START_DEPTH || iti_bins[b][v] > 0)) begin
          passed++;
        end else begin
          failed++;
          $error("sol_col_tb: start bit %0d %s misses the write-backs or the canceller outputs", b,
                 v ? "set" : "clear");
        end
      end
    end
  endfunction

  // Drive the streams
  // The canceller settings carry filler outside the stream starts, because the
  // unit must sample them only there. The column stage's start state carries
  // filler outside the clocks in which it must be stable, for the same reason.
  always_comb begin
    int run;
    sol_lane_rd_t entry;
    logic [127:0] filler;
    bit start;
    run = cycle / RUN_CLOCKS;
    if (run >= RUNS) run = RUNS - 1;
    llr_scale = run_scale[run];
    start = (cycle < CLOCKS) && is_start_clock[cycle];
    filler = {4{cycle * 32'h9E3779B1}};
    iti_select = start ? run_select[run] : filler[0];
    iti_start = start ? pass_start[cycle] : filler[40+:MEM];
    col_start = (cycle < CLOCKS && col_start_held[cycle]) ? col_start_plane[cycle] : filler[72+:MEM];
    for (int t = 0; t < NTRACKS; t++) begin
      iti_set[t] = start ? run_set[run][t] : filler[$bits(sol_iti_set_t)-1:0];
      iti_target[t] = start ? run_target[run][t] : filler[t+:$bits(iti_target[t])];
      iti_desc[t] = start ? run_desc[run][t] : filler[2*t+:$bits(taps_t)];
    end
    for (int t = 0; t < NTRACKS; t++) begin
      taps[t]   = run_taps[run][t];
      target[t] = run_target[run][t];
      for (int w = 0; w < NWINDOWS; w++) begin
        rd[t][w] = (cycle < CLOCKS) ? stim[cycle][t][w] : '0;
        rd_late[t][w] = (cycle >= LATE_DELAY && cycle - LATE_DELAY < CLOCKS) ?
            stim[cycle-LATE_DELAY][t][w] : '0;
        row_out[t][w] = '0;
        if (cycle >= ROW_DELAY && cycle - ROW_DELAY < CLOCKS) begin
          entry = stim[cycle-ROW_DELAY][t][w];
          if (has_row_output(entry)) begin
            row_out[t][w].valid  = 1'b1;
            row_out[t][w].le_row = le_row_plane[cycle-ROW_DELAY][t][w];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CLOCKS) rst_n <= 1'b1;
  end

  // Count one compare and report the first mismatches
  function automatic void tally(input bit match, input bit counted, input string mismatch);
    if (!match) begin
      failed++;
      if (failed < 20) $error("%s", mismatch);
    end else if (counted) begin
      passed++;
    end
  endfunction

  // Compare every output clock
  always @(negedge clk) begin
    if (rst_n && cycle < CLOCKS) begin
      for (int t = 0; t < NTRACKS; t++) begin
        for (int w = 0; w < NWINDOWS; w++) begin
          tally(row_in[t][w] === expect_row_in[cycle][t][w], 1'b1,
                $sformatf("cycle %0d track %0d lane %0d: row_in %h, expected %h", cycle, t, w,
                          row_in[t][w], expect_row_in[cycle][t][w]));
          tally(wb[t][w].valid === expect_wb[cycle][t][w].valid &&
                    !(expect_wb[cycle][t][w].valid && wb[t][w] !== expect_wb[cycle][t][w]),
                expect_wb[cycle][t][w].valid,
                $sformatf("cycle %0d track %0d lane %0d: wb %h, expected %h", cycle, t, w,
                          wb[t][w], expect_wb[cycle][t][w]));
        end
      end
      for (int t = 0; t < NTRACKS; t++) begin
        tally(taps_next_valid[t] === next_expected[cycle] &&
                  !(next_expected[cycle] && taps_next[t] !== next_ref[cycle][t]),
              next_expected[cycle],
              $sformatf("cycle %0d track %0d: taps_next %0b %h, expected %0b %h", cycle, t,
                        taps_next_valid[t], taps_next[t], next_expected[cycle], next_ref[cycle][t]));
        if (used_check[cycle] && NTRACKS > 1)
          tally(taps_used[t] === used_ref[cycle][t], 1'b1,
                $sformatf("cycle %0d track %0d: taps_used %h, expected %h", cycle, t, taps_used[t],
                          used_ref[cycle][t]));
      end
      if (next_expected[cycle] && cycle / RUN_CLOCKS == CONVERGE_RUN) report_convergence();
      if (cycle % RUN_CLOCKS == RUN_CLOCKS - 1) begin
        $display("sol_col_tb: run %0d done at cycle %0d, %0d checks passed, %0d failed",
                 cycle / RUN_CLOCKS, cycle, passed, failed);
      end
    end
    if (cycle == CLOCKS) begin
      if (dump != 0) $fclose(dump);
      check_convergence();
      check_start();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "sol_col_tb: mismatches");
      $finish;
    end
    if (cycle > WATCHDOG) $fatal(1, "sol_col_tb: watchdog expired");
  end

endmodule
