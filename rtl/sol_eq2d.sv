// Two-dimensional equalizer of one track

module sol_eq2d #(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type aligned_t = sol_pkg::sol_aligned_t,
    parameter type set_t = sol_pkg::sol_eq_set_t,
    parameter type wr_req_t = sol_pkg::sol_wr_req_t,
    parameter type desc_t = sol_pkg::sol_eq_desc_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  aligned_t in,
    input  set_t     set_bank[2],
    output wr_req_t  out,
    output desc_t    desc
);

  import sol_pkg::*;

  localparam int unsigned READERS = CFG.READERS;
  localparam int unsigned ORDER = CFG.ISI_MEM;
  localparam int unsigned COMBOS = 1 << ORDER;
  localparam int unsigned WINDOW_WORDS = 5;
  localparam int unsigned SAMPLES = WINDOW_WORDS * LANES;
  localparam int unsigned CENTER = 4;
  // Window index of the sample under tap 0 for lane 0 of the launched word
  localparam int unsigned LAUNCH_BASE = 2 * LANES + CENTER;
  localparam int unsigned SIGN_LOW = LAUNCH_BASE - (EQ_TAPS - 1);
  localparam int unsigned SIGNS = LANES + EQ_TAPS - 1;
  // Room below the step of shift 15 for every gradient at any shift
  localparam int unsigned MAX_SHIFT = 15;
  localparam int unsigned TAP_FRAC = 10 + MAX_SHIFT;
  localparam int unsigned TAP_ACC_W = EQ_COEF_W + TAP_FRAC;
  localparam int unsigned TARGET_FRAC = 10 + MAX_SHIFT;
  localparam int unsigned TARGET_ACC_W = GPR_COEF_W + TARGET_FRAC;
  // Load the fractions at one half, so that the truncated taps in use round the accumulators
  localparam logic [TAP_FRAC-1:0] TAP_HALF = {1'b1, (TAP_FRAC - 1)'(0)};
  localparam logic [TARGET_FRAC-1:0] TARGET_HALF = {1'b1, (TARGET_FRAC - 1)'(0)};
  localparam int unsigned PRODUCT_W = Y_W + EQ_COEF_W;
  localparam int unsigned READER_SUM_W = PRODUCT_W + $clog2(EQ_TAPS);
  localparam int unsigned FIR_W = READER_SUM_W + 2;
  localparam int unsigned Z_SHIFT = 8;
  localparam int unsigned ISI_W = 12;
  localparam int unsigned DIFF_W = 12;
  localparam int unsigned LEVEL = 32;  // leading target tap 1.0 in Q2.5
  localparam int unsigned GRAD_W = DIFF_W + 2;
  localparam int unsigned STEP_W = GRAD_W + MAX_SHIFT;
  localparam int unsigned SQUARE_W = 2 * DIFF_W;
  localparam int unsigned SQUARE_SUM_W = SQUARE_W + 2;
  localparam int unsigned DRAIN_STEPS = 12;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_STEPS + 1);
  localparam int unsigned ERASE_COUNT_W = $clog2(LANES + 1);

  typedef logic signed [Y_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [READER_SUM_W-1:0] reader_sum_t;
  typedef logic signed [EQ_W-1:0] z_t;
  typedef logic signed [ISI_W-1:0] isi_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [TAP_ACC_W-1:0] tap_acc_t;
  typedef logic signed [TARGET_ACC_W-1:0] target_acc_t;

  // Word flags that travel down the pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic data;
    logic first_data;
    logic last;
  } tag_t;

  typedef struct packed {
    logic first;
    logic data;
    logic first_data;
    logic last;
  } word_flags_t;

  typedef struct packed {
    logic valid;
    logic data;
    logic first_data;
    logic last;
  } late_tag_t;

  // Sample window
  sample_t win_y[READERS][SAMPLES];
  logic [LANES-1:0] win_erase[WINDOW_WORDS];
  word_flags_t win_flags[WINDOW_WORDS];
  logic [1:0] seen;
  logic seen_data;
  logic launch_q;
  logic abort_q;
  logic first_sent;
  logic [1:0] tail;
  logic [DRAIN_W-1:0] drain;
  logic step;
  logic arrival;
  logic [LANES-1:0] erase_in;
  logic [LANES-1:0] erase_span;
  logic [READERS-1:0] carried;

  // Running taps and target
  tap_acc_t tap_acc[READERS][EQ_TAPS];
  target_acc_t target_acc[ORDER];
  logic cur_bank;
  logic loaded;
  isi_t isi_q[COMBOS];
  logic signed [EQ_COEF_W-1:0] tap_now[READERS][EQ_TAPS];
  logic signed [GPR_COEF_W-1:0] target_now[ORDER];
  logic [3:0] tap_shift;
  logic [3:0] target_shift;
  logic tap_freeze;
  logic target_freeze;

  // Stage registers
  tag_t tag1, tag2, tag3, tag4;
  logic aborted1, aborted2, aborted3;
  late_tag_t tag5, tag6, tag7, tag8;
  logic last9;
  product_t product1[READERS][LANES][EQ_TAPS];
  logic [SIGNS-1:0] sign1[READERS];
  logic [SIGNS-1:0] sign2[READERS];
  logic [SIGNS-1:0] sign3[READERS];
  logic [SIGNS-1:0] sign4[READERS];
  logic [SIGNS-1:0] sign5[READERS];
  logic [SIGNS-1:0] sign6[READERS];
  logic [LANES-1:0] erase1, erase2, erase3, erase4, erase5, erase6;
  reader_sum_t reader_sum2[READERS][LANES];
  z_t z3[LANES];
  z_t z4[LANES];
  z_t z5[LANES];
  logic [COMBOS-1:0] above4[LANES];
  isi_t isi4[COMBOS];
  isi_t isi5[COMBOS];
  logic [ORDER-1:0] history;
  logic [LANES-1:0] bit5;
  logic [ORDER-1:0] combo5[LANES];
  logic [ORDER-1:0] combo6[LANES];
  diff_t target6[LANES];
  diff_t error6[LANES];
  logic [LANES-1:0] mask6;
  logic [LANES-1:0] bit_prev;
  logic fresh6;
  grad_t tap_grad7[READERS][EQ_TAPS];
  grad_t target_grad7[ORDER];
  logic [SQUARE_W-1:0] err_square7[LANES];
  logic [SQUARE_W-1:0] sig_square7[LANES];
  logic [ERASE_COUNT_W-1:0] erase_count7;
  logic [SQUARE_SUM_W-1:0] err_sum8;
  logic [SQUARE_SUM_W-1:0] sig_sum8;
  logic [ERASE_COUNT_W-1:0] erase_count8;
  logic [ENERGY_W-1:0] err_energy;
  logic [ENERGY_W-1:0] sig_energy;
  logic [POS_W-1:0] erasures;

  // Combinational results
  logic [LANES-1:0] bit_next;
  logic [ORDER-1:0] combo_next[LANES];
  logic [ORDER-1:0] history_next;
  isi_t isi_next[COMBOS];

  assign tap_shift = set_bank[cur_bank].tap_shift;
  assign target_shift = set_bank[cur_bank].target_shift;
  assign tap_freeze = set_bank[cur_bank].tap_freeze;
  assign target_freeze = set_bank[cur_bank].target_freeze;

  assign arrival = in.valid;
  assign step = in.valid || in.aborted || drain != '0;

  // Drop the fractions of the running taps
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int k = 0; k < EQ_TAPS; k++) tap_now[r][k] = tap_acc[r][k][TAP_ACC_W-1:TAP_FRAC];
    end
    for (int i = 0; i < ORDER; i++) target_now[i] = target_acc[i][TARGET_ACC_W-1:TARGET_FRAC];
  end

  function automatic logic [ENERGY_W-1:0] add_saturate(input logic [ENERGY_W-1:0] acc,
                                                       input logic [SQUARE_SUM_W-1:0] term);
    logic [ENERGY_W:0] sum;
    sum = (ENERGY_W + 1)'(acc) + (ENERGY_W + 1)'(term);
    return sum[ENERGY_W] ? '1 : sum[ENERGY_W-1:0];
  endfunction

  // Count arrivals, find the final word and drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
      seen_data <= 1'b0;
      launch_q <= 1'b0;
      abort_q <= 1'b0;
      first_sent <= 1'b0;
      tail <= '0;
      drain <= '0;
    end else begin
      if (step) begin
        launch_q <= arrival && !in.first && seen == 2'd2;
        abort_q  <= in.aborted;
      end
      if (arrival) begin
        if (in.first) seen <= 2'd1;
        else if (seen != 2'd2) seen <= seen + 1'b1;
        if (in.first) seen_data <= in.data;
        else if (in.data) seen_data <= 1'b1;
      end
      if (arrival && in.first) first_sent <= 1'b0;
      else if (step && launch_q && win_flags[2].first_data) first_sent <= 1'b1;
      if (arrival && in.last) tail <= 2'd2;
      else if (arrival && tail != '0) tail <= tail - 1'b1;
      if ((arrival && tail == 2'd1 && !in.last) || in.aborted) drain <= DRAIN_W'(DRAIN_STEPS);
      else if (drain != '0) drain <= drain - 1'b1;
    end
  end

  // Shift the sample window on every arrival
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WINDOW_WORDS; w++) begin
        win_erase[w] <= '0;
        win_flags[w] <= '0;
      end
    end else if (arrival) begin
      for (int w = 0; w < WINDOW_WORDS - 1; w++) begin
        win_erase[w] <= in.first ? '0 : win_erase[w+1];
        win_flags[w] <= in.first ? '0 : win_flags[w+1];
      end
      win_erase[WINDOW_WORDS-1] <= erase_in;
      win_flags[WINDOW_WORDS-1].first <= in.first;
      win_flags[WINDOW_WORDS-1].data <= in.data;
      win_flags[WINDOW_WORDS-1].first_data <= in.data && (in.first || !seen_data);
      win_flags[WINDOW_WORDS-1].last <= in.last;
    end
  end

  // Merge the erasure flags of the readers that carry the track
  assign carried = READERS'(set_bank[in.first ? in.bank : cur_bank].readers);

  always_comb begin
    erase_in = '0;
    for (int r = 0; r < READERS; r++) if (carried[r]) erase_in = erase_in | in.erase[r];
  end

  // Spread the merged flags over the FIR's support
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      erase_span[j] = 1'b0;
      for (int k = 0; k < EQ_TAPS; k++) begin
        erase_span[j] = erase_span[j] || win_erase[(LAUNCH_BASE+j-k)/LANES][(LAUNCH_BASE+j-k)%LANES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrival) begin
      for (int r = 0; r < READERS; r++) begin
        for (int s = 0; s < SAMPLES - LANES; s++) win_y[r][s] <= in.first ? '0 : win_y[r][s+LANES];
        for (int i = 0; i < LANES; i++) win_y[r][SAMPLES-LANES+i] <= sample_t'(in.y[r][i]);
      end
    end
  end

  // Load or keep the running taps at a sector's first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_bank <= 1'b0;
      loaded   <= 1'b0;
    end else if (arrival && in.first) begin
      cur_bank <= in.bank;
      loaded   <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (arrival && in.first && (!loaded || in.bank != cur_bank)) begin
      for (int r = 0; r < READERS; r++) begin
        for (int k = 0; k < EQ_TAPS; k++) begin
          tap_acc[r][k] <= {set_bank[in.bank].taps[r][k], TAP_HALF};
        end
      end
      for (int i = 0; i < ORDER; i++)
      target_acc[i] <= {set_bank[in.bank].target[i], TARGET_HALF};
    end else if (step && tag7.valid && tag7.data) begin
      // Apply the word's gradients
      if (!tap_freeze) begin
        for (int r = 0; r < READERS; r++) begin
          for (int k = 0; k < EQ_TAPS; k++) begin
            logic signed [TAP_ACC_W:0] sum;
            sum = (TAP_ACC_W + 1)'(tap_acc[r][k]) -
                (TAP_ACC_W + 1)'(step_t'(tap_grad7[r][k]) <<< (4'(MAX_SHIFT) - tap_shift));
            if (sum[TAP_ACC_W] != sum[TAP_ACC_W-1])
              tap_acc[r][k] <= sum[TAP_ACC_W] ?
                {1'b1, (TAP_ACC_W - 1)'(0)} : {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
            else tap_acc[r][k] <= sum[TAP_ACC_W-1:0];
          end
        end
      end
      if (!target_freeze) begin
        for (int i = 0; i < ORDER; i++) begin
          logic signed [TARGET_ACC_W:0] sum;
          sum = (TARGET_ACC_W + 1)'(target_acc[i]) +
              (TARGET_ACC_W + 1)'(step_t'(target_grad7[i]) <<< (4'(MAX_SHIFT) - target_shift));
          if (sum[TARGET_ACC_W] != sum[TARGET_ACC_W-1])
            target_acc[i] <= sum[TARGET_ACC_W] ?
              {1'b1, (TARGET_ACC_W - 1)'(0)} : {1'b0, {(TARGET_ACC_W - 1) {1'b1}}};
          else target_acc[i] <= sum[TARGET_ACC_W-1:0];
        end
      end
    end
  end

  // Tabulate the ISI of every decision history
  always_comb begin
    for (int c = 0; c < COMBOS; c++) begin
      isi_t sum;
      sum = '0;
      for (int i = 0; i < ORDER; i++) begin
        if (c[i]) sum = sum + isi_t'(target_now[i]);
        else sum = sum - isi_t'(target_now[i]);
      end
      isi_next[c] = sum;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int c = 0; c < COMBOS; c++) isi_q[c] <= isi_next[c];
    end
  end

  // Decide the four bits of a word in one clock
  always_comb begin
    logic [ORDER-1:0] past;
    past = tag4.first ? '0 : history;
    for (int j = 0; j < LANES; j++) begin
      combo_next[j] = past;
      bit_next[j] = above4[j][past];
      past = {past[ORDER-2:0], bit_next[j]};
    end
    history_next = past;
  end

  // Advance the stage flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag1 <= '0;
      aborted1 <= 1'b0;
      aborted2 <= 1'b0;
      aborted3 <= 1'b0;
      tag2 <= '0;
      tag3 <= '0;
      tag4 <= '0;
      tag5 <= '0;
      tag6 <= '0;
      tag7 <= '0;
      tag8 <= '0;
      last9 <= 1'b0;
      history <= '0;
    end else if (step) begin
      tag1.valid <= launch_q;
      // Report an abort only for a sector whose first data word went out
      aborted1 <= abort_q && first_sent;
      aborted2 <= aborted1;
      aborted3 <= aborted2;
      tag1.first <= launch_q && win_flags[2].first;
      tag1.data <= launch_q && win_flags[2].data;
      tag1.first_data <= launch_q && win_flags[2].first_data;
      tag1.last <= launch_q && win_flags[2].last;
      tag2 <= tag1;
      tag3 <= tag2;
      tag4 <= tag3;
      tag5 <= '{tag4.valid, tag4.data, tag4.first_data, tag4.last};
      tag6 <= tag5;
      tag7 <= tag6;
      tag8 <= tag7;
      last9 <= tag8.valid && tag8.last;
      if (tag4.valid) history <= history_next;
    end
  end

  // Run the datapath stages
  always_ff @(posedge clk) begin
    if (step) begin
      // Multiply samples by taps
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < LANES; j++) begin
          for (int k = 0; k < EQ_TAPS; k++) begin
            product1[r][j][k] <= product_t'(tap_now[r][k]) * product_t'(win_y[r][LAUNCH_BASE+j-k]);
          end
        end
        for (int s = 0; s < SIGNS; s++) sign1[r][s] <= !win_y[r][SIGN_LOW+s][Y_W-1];
      end
      erase1 <= erase_span;

      // Sum each reader's taps
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < LANES; j++) begin
          reader_sum_t sum;
          sum = '0;
          for (int k = 0; k < EQ_TAPS; k++) sum = sum + reader_sum_t'(product1[r][j][k]);
          reader_sum2[r][j] <= sum;
        end
      end
      sign2  <= sign1;
      erase2 <= erase1;

      // Sum the readers, round and saturate
      for (int j = 0; j < LANES; j++) begin
        logic signed [FIR_W-1:0] sum;
        sum = FIR_W'(1 << (Z_SHIFT - 1));
        for (int r = 0; r < READERS; r++) sum = sum + FIR_W'(reader_sum2[r][j]);
        sum = sum >>> Z_SHIFT;
        if (sum > FIR_W'(2 ** (EQ_W - 1) - 1)) z3[j] <= z_t'(2 ** (EQ_W - 1) - 1);
        else if (sum < -FIR_W'(2 ** (EQ_W - 1))) z3[j] <= z_t'(-(2 ** (EQ_W - 1)));
        else z3[j] <= z_t'(sum);
      end
      sign3  <= sign2;
      erase3 <= erase2;

      // Compare against every ISI level
      for (int j = 0; j < LANES; j++) begin
        for (int c = 0; c < COMBOS; c++) above4[j][c] <= isi_t'(z3[j]) >= isi_q[c];
        z4[j] <= z3[j];
      end
      for (int c = 0; c < COMBOS; c++) isi4[c] <= isi_q[c];
      sign4  <= sign3;
      erase4 <= erase3;

      // Keep the decisions
      bit5   <= bit_next;
      for (int j = 0; j < LANES; j++) combo5[j] <= combo_next[j];
      z5 <= z4;
      isi5 <= isi4;
      sign5 <= sign4;
      erase5 <= erase4;

      // Form target output and error
      for (int j = 0; j < LANES; j++) begin
        diff_t level;
        level = bit5[j] ? diff_t'(LEVEL) : -diff_t'(LEVEL);
        target6[j] <= level + diff_t'(isi5[combo5[j]]);
        error6[j]  <= diff_t'(z5[j]) - level - diff_t'(isi5[combo5[j]]);
        combo6[j]  <= combo5[j];
      end
      mask6  <= tag5.data ? ~erase5 : '0;

      // Hold the update of a word that repeats the one before, as a held slip does on 1T or 2T data
      fresh6 <= bit5 != bit_prev;
      if (tag5.valid) bit_prev <= bit5;
      sign6  <= sign5;
      erase6 <= erase5;

      // Form gradients and squares
      for (int r = 0; r < READERS; r++) begin
        for (int k = 0; k < EQ_TAPS; k++) begin
          grad_t sum;
          sum = '0;
          for (int j = 0; j < LANES; j++) begin
            if (mask6[j] && fresh6) begin
              if (sign6[r][j+EQ_TAPS-1-k]) sum = sum + grad_t'(error6[j]);
              else sum = sum - grad_t'(error6[j]);
            end
          end
          tap_grad7[r][k] <= sum;
        end
      end
      for (int i = 0; i < ORDER; i++) begin
        grad_t sum;
        sum = '0;
        for (int j = 0; j < LANES; j++) begin
          if (mask6[j] && fresh6) begin
            if (combo6[j][i]) sum = sum + grad_t'(error6[j]);
            else sum = sum - grad_t'(error6[j]);
          end
        end
        target_grad7[i] <= sum;
      end
      for (int j = 0; j < LANES; j++) begin
        err_square7[j] <= mask6[j] ? SQUARE_W'(square_t'(error6[j]) * square_t'(error6[j])) : '0;
        sig_square7[j] <= mask6[j] ? SQUARE_W'(square_t'(target6[j]) * square_t'(target6[j])) : '0;
      end
      erase_count7 <= tag6.data ? ERASE_COUNT_W'($countones(erase6)) : '0;

      // Sum the squares
      err_sum8 <= SQUARE_SUM_W'(err_square7[0]) + SQUARE_SUM_W'(err_square7[1]) +
          SQUARE_SUM_W'(err_square7[2]) + SQUARE_SUM_W'(err_square7[3]);
      sig_sum8 <= SQUARE_SUM_W'(sig_square7[0]) + SQUARE_SUM_W'(sig_square7[1]) +
          SQUARE_SUM_W'(sig_square7[2]) + SQUARE_SUM_W'(sig_square7[3]);
      erase_count8 <= erase_count7;
    end
  end

  // Accumulate the sector's energies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_energy <= '0;
      sig_energy <= '0;
      erasures   <= '0;
    end else if (step && tag8.valid && tag8.data) begin
      if (tag8.first_data) begin
        err_energy <= ENERGY_W'(err_sum8);
        sig_energy <= ENERGY_W'(sig_sum8);
        erasures   <= POS_W'(erase_count8);
      end else begin
        err_energy <= add_saturate(err_energy, err_sum8);
        sig_energy <= add_saturate(sig_energy, sig_sum8);
        erasures   <= erasures + POS_W'(erase_count8);
      end
    end
  end

  // Drive the writer and the descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out  <= '0;
      desc <= '0;
    end else begin
      out <= '0;
      if (step && tag3.valid && tag3.data) begin
        out.valid <= 1'b1;
        out.first <= tag3.first_data;
        out.last  <= tag3.last;
        for (int j = 0; j < LANES; j++) out.z[j] <= z3[j];
        out.erase <= erase3;
      end else if (step && aborted3) begin
        out.aborted <= 1'b1;
      end
      desc <= '0;
      if (step && last9) begin
        desc.valid <= 1'b1;
        for (int i = 0; i < ORDER; i++) desc.target[i] <= target_now[i];
        desc.err_energy <= err_energy;
        desc.sig_energy <= sig_energy;
        desc.erasures   <= erasures;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(in.valid && in.aborted));
  a_quiet_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in.valid && in.first |-> drain == '0);
  a_abort_order :
  assert property (@(posedge clk) disable iff (!rst_n) out.aborted |-> !out.valid);
`endif

endmodule
