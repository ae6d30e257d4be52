// Reader front end

module sol_fe #(
    // The unit does not depend on the build, but takes CFG like every other unit
    // verilator lint_off UNUSEDPARAM
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type set_t = sol_pkg::sol_fe_set_t,
    parameter type err_t = sol_pkg::sol_loop_err_t,
    parameter type out_t = sol_pkg::sol_fe_out_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [sol_pkg::LANES-1:0][sol_pkg::ADC_W-1:0] adc,
    input  logic                                          read_gate,
    input  logic                                          sector_pulse,
    input  logic                                          start_bank,
    input  set_t                                          set_bank    [2],
    input  err_t                                          loop_err,
    output out_t                                          out
);
  import sol_pkg::*;

  localparam int unsigned SQ_W = 2 * ADC_W - 1;
  localparam int unsigned ASYM_W = 8;
  localparam int unsigned Q_W = SQ_W + ASYM_W;
  localparam int unsigned ASYM_SHIFT = 10;
  localparam int unsigned U_W = ADC_W + 4;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned GAIN_FRAC = 10;
  localparam int unsigned P_W = U_W + GAIN_W;
  localparam int unsigned G_W = 20;
  localparam int unsigned G_EXTRA = G_W - GAIN_W;
  localparam int unsigned BASE_W = 8;
  localparam int unsigned B_W = 16;
  localparam int unsigned B_EXTRA = B_W - BASE_W;
  localparam int unsigned SUM_W = ERR_W + 3;
  localparam int unsigned TA_LEN = 8;
  localparam int unsigned TA_SUM_W = ADC_W + $clog2(TA_LEN);
  localparam int unsigned HANG_W = 10;
  localparam int unsigned HOLD_BLOCKS = 64;
  localparam int unsigned HOLD_W = $clog2(HOLD_BLOCKS + 1);
  localparam int unsigned AWAY_W = $clog2(TA_LEN + 1);
  localparam int unsigned QUIET_LEN = 3 * TA_LEN;
  localparam int unsigned QUIET_W = $clog2(QUIET_LEN + 1);
  localparam int unsigned QUIET_SHIFT = 2;
  localparam int unsigned STEP_W = SUM_W + G_EXTRA + 1;
  localparam int unsigned RESULT_W = P_W - GAIN_FRAC + 1;
  // Flag two windows ahead, because data of the other polarity under a rise can delay the first
  // window over the threshold by a whole window
  localparam int unsigned LEAD = 2 * TA_LEN - 1;
  localparam int unsigned WAIT_BLOCKS = (LEAD + LANES - 1) / LANES;
  localparam int unsigned FE_LAT = 6 + WAIT_BLOCKS;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned ACQ_BLOCKS = 16;
  localparam int unsigned ACQ_COUNT_W = 6;
  localparam int unsigned ACQ_LOAD = ACQ_BLOCKS;
  localparam int unsigned QUOT_W = GAIN_W;
  localparam int unsigned ACQ_PRODUCT = ACQ_LOAD + QUOT_W + 1;
  localparam int unsigned ACQ_ROUND = ACQ_PRODUCT + 1;
  localparam int unsigned ACQ_APPLY = ACQ_ROUND + 1;
  localparam int unsigned ACQ_IDLE = 2 ** ACQ_COUNT_W - 1;
  localparam int unsigned ACQ_SUM_W = U_W + $clog2(ACQ_BLOCKS * LANES);
  localparam int unsigned MAG_W = U_W;
  localparam int unsigned NUM_SHIFT = 16;
  localparam int unsigned NUM_W = LEVEL_W + NUM_SHIFT;
  localparam int unsigned OVER_SHIFT = NUM_SHIFT - QUOT_W;
  localparam int unsigned DIV_W = ACQ_SUM_W + QUOT_W;
  localparam int unsigned ACQ_PROD_W = ACQ_SUM_W + QUOT_W + 1;
  localparam int unsigned FILL_STAGES = 4;
  // Loop errors of clock m belong to block m - 46, the earliest block that sol_itr can have measured
  // them on: 20 blocks of its delay line, 7 clocks to its output and up to 9 blocks of its 14-bit
  // decision delay. They reach the updates 39 clocks after that block's gain stage.
  localparam int unsigned ERR_LAG = sol_pkg::ITR_LOOKAHEAD + 19;
  localparam int unsigned AGE_W = $clog2(ERR_LAG + 1);
  localparam int unsigned REBASE_SPAN = sol_pkg::ITR_LOOKAHEAD - 1;
  localparam int unsigned SPAN_BLOCKS = 16;
  localparam int unsigned SPAN_APPLY = SPAN_BLOCKS + 1;
  localparam int unsigned SPAN_COUNT_W = $clog2(SPAN_APPLY + 3);
  localparam int unsigned SPAN_IDLE = 2 ** SPAN_COUNT_W - 1;
  localparam int unsigned SPAN_FLAGGED = 2 ** SPAN_COUNT_W - 2;
  localparam int unsigned SPAN_W = P_W - GAIN_FRAC;
  localparam int unsigned SPAN_AGE = SPAN_APPLY + 1;

  typedef logic signed [ADC_W-1:0] adc_t;
  typedef logic signed [FE_W-1:0] fe_t;

  function automatic logic signed [BASE_W-1:0] saturate_base(logic signed [SPAN_W+1:0] value);
    if (value > (SPAN_W + 2)'(2 ** (BASE_W - 1) - 1)) return BASE_W'(2 ** (BASE_W - 1) - 1);
    if (value < -(SPAN_W + 2)'(2 ** (BASE_W - 1))) return BASE_W'(-(2 ** (BASE_W - 1)));
    return BASE_W'(value);
  endfunction

  // Input stage
  logic        gate_q;
  logic        active_bank;
  logic        bank_in;
  adc_t        raw1        [LANES];
  adc_t        raw_wait    [WAIT_BLOCKS][LANES];
  sol_marker_t mark1;
  sol_marker_t mark_wait   [WAIT_BLOCKS];

  assign bank_in = sector_pulse ? start_bank : active_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q      <= 1'b0;
      active_bank <= 1'b0;
      mark1       <= '0;
      mark_wait   <= '{default: '0};
      raw1        <= '{default: '0};
      raw_wait    <= '{default: '0};
    end else begin
      gate_q      <= read_gate;
      active_bank <= bank_in;
      mark1.start <= sector_pulse;
      mark1.fall  <= gate_q & ~read_gate;
      mark1.bank  <= bank_in;
      mark_wait[0] <= mark1;
      raw_wait[0]  <= raw1;
      for (int b = 1; b < WAIT_BLOCKS; b++) begin
        mark_wait[b] <= mark_wait[b-1];
        raw_wait[b]  <= raw_wait[b-1];
      end
      for (int k = 0; k < LANES; k++) raw1[k] <= adc_t'(adc[k]);
    end
  end

  // Stages loaded since reset
  // The datapath stages below have no reset. A reset that spans fewer clock edges than the pipeline
  // leaves them unknown, and the loops downstream would hold that forever, so their first results
  // are read as zeros, which is what a long reset leaves in them.
  logic [FILL_STAGES-1:0] loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded <= '0;
    else loaded <= {loaded[FILL_STAGES-2:0], 1'b1};
  end

  // Square the delayed samples and sum the windows of the current ones
  logic        [    SQ_W-1:0] sq2    [  LANES];
  adc_t                       raw2   [  LANES];
  logic signed [TA_SUM_W-1:0] ta_sum2[  LANES];
  sol_marker_t                mark2;
  adc_t                       history[3*LANES];

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      history[k]         = raw_wait[1][k];
      history[LANES+k]   = raw_wait[0][k];
      history[2*LANES+k] = raw1[k];
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TA_SUM_W-1:0] sum;
    logic signed [SQ_W:0] wide;
    for (int k = 0; k < LANES; k++) begin
      wide = (SQ_W + 1)'(raw_wait[WAIT_BLOCKS-1][k]);
      sq2[k]  <= SQ_W'(wide * wide);
      raw2[k] <= raw_wait[WAIT_BLOCKS-1][k];
      sum = '0;
      for (int j = 0; j < TA_LEN; j++) sum = sum + TA_SUM_W'(history[2*LANES+k-j]);
      ta_sum2[k] <= sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark2 <= '0;
    else mark2 <= mark_wait[WAIT_BLOCKS-1];
  end

  // Asymmetry product and detector flags
  logic signed [   Q_W-1:0] q3     [LANES];
  adc_t                     raw3   [LANES];
  logic        [ LANES-1:0] erase3;
  logic        [ LANES-1:0] over3;
  logic        [HANG_W-1:0] hang;
  logic                     hold;
  logic                     hold_positive;
  logic        [AWAY_W-1:0] hold_away;
  logic       [QUIET_W-1:0] hold_quiet;
  logic        [HOLD_W-1:0] hold_blocks;
  sol_marker_t              mark3;
  // Each stage reads only its own fields of a bank
  // verilator lint_off UNUSEDSIGNAL
  set_t                     set2;
  set_t                     set_asym;
  // verilator lint_on UNUSEDSIGNAL

  assign set_asym = set_bank[mark2.bank];

  // Select the flag stage's bank a clock early
  // A bank is written only at its sector pulse, before the pulse's marker leaves mark1, so the copy
  // taken with mark1 equals the bank when mark_wait[0] reads it. The register keeps the bank select
  // and the settings port out of the hangover loop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set2 <= '0;
    else set2 <= set_bank[mark1.bank];
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [Q_W-1:0] coef;
      logic signed [Q_W-1:0] square;
      coef   = Q_W'(set_asym.asym);
      square = Q_W'({1'b0, sq2[k]});
      q3[k]   <= coef * square;
      raw3[k] <= raw2[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hang          <= '0;
      hold          <= 1'b0;
      hold_positive <= 1'b0;
      hold_away     <= '0;
      hold_quiet    <= '0;
      hold_blocks   <= '0;
      erase3        <= '0;
      over3         <= '0;
    end else begin
      logic [HANG_W-1:0] count;
      logic              holding;
      logic              positive;
      logic              raw_seen;
      logic [AWAY_W-1:0] away;
      logic [QUIET_W-1:0] quiet;
      logic [HANG_W-1:0] quiet_level;
      count    = hang;
      holding  = hold;
      positive = hold_positive;
      away     = hold_away;
      quiet    = hold_quiet;
      raw_seen = 1'b0;
      quiet_level = set2.ta_threshold >> QUIET_SHIFT;
      for (int k = 0; k < LANES; k++) begin
        logic        [TA_SUM_W-1:0] magnitude;
        logic                       raw_flag;
        logic                       same;
        logic                       in_time;
        logic signed [TA_SUM_W-1:0] window_sum;
        window_sum = loaded[0] ? ta_sum2[k] : '0;
        magnitude  = window_sum[TA_SUM_W-1] ? TA_SUM_W'(-window_sum) : TA_SUM_W'(window_sum);
        raw_flag   = set2.ta_enable && (HANG_W'(magnitude) > set2.ta_threshold);

        // Hold through the tail until the sum has lacked the polarity of the last raw flag for a window
        if (raw_flag) positive = !window_sum[TA_SUM_W-1];
        same      = positive ? (window_sum > 0) : window_sum[TA_SUM_W-1];
        if (raw_flag || same) away = '0;
        else if (away != AWAY_W'(TA_LEN)) away = away + 1'b1;

        // Release also after three windows of small sums, because the sum of a 2T preamble changes sign
        // every few samples and seldom lacks the polarity for a window
        if (raw_flag || HANG_W'(magnitude) > quiet_level) quiet = '0;
        else if (quiet != QUIET_W'(QUIET_LEN)) quiet = quiet + 1'b1;
        in_time   = raw_seen || (hold_blocks < HOLD_W'(HOLD_BLOCKS));
        holding   = raw_flag || (holding && away != AWAY_W'(TA_LEN) && quiet != QUIET_W'(QUIET_LEN)
                                 && in_time);
        raw_seen  = raw_seen || raw_flag;
        erase3[k] <= holding || (count != '0);
        over3[k]  <= raw_flag;
        if (holding) count = set2.ta_hangover;
        else if (count != '0) count = count - 1'b1;
      end
      hang          <= set2.ta_enable ? count : '0;
      hold          <= set2.ta_enable && holding;
      hold_positive <= positive;
      hold_away     <= set2.ta_enable ? away : '0;
      hold_quiet    <= set2.ta_enable ? quiet : '0;
      if (raw_seen) hold_blocks <= '0;
      else if (hold_blocks < HOLD_W'(HOLD_BLOCKS)) hold_blocks <= hold_blocks + 1'b1;
      if (!set2.ta_enable) erase3 <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark3 <= '0;
    else mark3 <= mark2;
  end

  // Reach back over every window above the threshold and the window before it
  logic [LANES-1:0] held_wait[WAIT_BLOCKS];
  logic [LANES-1:0] over_wait[WAIT_BLOCKS];
  logic [LANES-1:0] erase_lead;

  always_comb begin
    logic [(WAIT_BLOCKS+1)*LANES-1:0] over;
    over[WAIT_BLOCKS*LANES+:LANES] = over3;
    for (int b = 0; b < WAIT_BLOCKS; b++) over[b*LANES+:LANES] = over_wait[WAIT_BLOCKS-1-b];
    for (int k = 0; k < LANES; k++) begin
      erase_lead[k] = held_wait[WAIT_BLOCKS-1][k] || over[k+1+:LEAD] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_wait <= '{default: '0};
      over_wait <= '{default: '0};
    end else begin
      held_wait[0] <= erase3;
      over_wait[0] <= over3;
      for (int b = 1; b < WAIT_BLOCKS; b++) begin
        held_wait[b] <= held_wait[b-1];
        over_wait[b] <= over_wait[b-1];
      end
    end
  end

  // Asymmetry correction
  logic signed [  U_W-1:0] u4     [LANES];
  logic        [LANES-1:0] erase4;
  sol_marker_t             mark4;

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [Q_W-ASYM_SHIFT-1:0] rounded;
      rounded = (Q_W - ASYM_SHIFT)'((q3[k] + Q_W'(1 << (ASYM_SHIFT - 1))) >>> ASYM_SHIFT);
      u4[k] <= U_W'(signed'(raw3[k]) * 4) + U_W'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase4 <= '0;
      mark4  <= '0;
    end else begin
      erase4 <= erase_lead;
      mark4  <= mark3;
    end
  end

  // Preamble acquisition
  // verilator lint_off UNUSEDSIGNAL
  set_t                          set4;
  // verilator lint_on UNUSEDSIGNAL
  logic        [ACQ_COUNT_W-1:0] acq_count;
  logic        [ACQ_COUNT_W-1:0] acq_index;
  logic        [    LEVEL_W-1:0] acq_level;
  logic                          acq_erased;
  logic signed [  ACQ_SUM_W-1:0] acq_sum;
  logic        [  ACQ_SUM_W-1:0] acq_mag;
  logic        [      NUM_W-1:0] div_rem;
  logic        [      DIV_W-1:0] div_step;
  logic        [     QUOT_W-1:0] div_quot;
  logic                          div_over;
  logic signed [ ACQ_PROD_W-1:0] acq_product;
  logic        [     GAIN_W-1:0] acq_gain;
  logic signed [     BASE_W-1:0] acq_base;
  logic                          acq_ok;
  logic                          acq_gain_now;
  logic                          acq_base_now;

  // Select the acquisition and gain stage's bank a clock early, as for the flag stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set4 <= '0;
    else set4 <= set_bank[mark3.bank];
  end

  assign acq_index = mark4.start ? '0 : acq_count;
  assign acq_ok = acq_level != '0 && !acq_erased;
  assign acq_gain_now = acq_index == ACQ_COUNT_W'(ACQ_APPLY) && acq_ok;

  // Number the blocks after a start marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_count    <= ACQ_COUNT_W'(ACQ_IDLE);
      acq_base_now <= 1'b0;
    end else begin
      if (acq_index != ACQ_COUNT_W'(ACQ_IDLE)) acq_count <= acq_index + 1'b1;
      else acq_count <= acq_index;
      acq_base_now <= acq_gain_now;
    end
  end

  // Sum the samples and their magnitudes over the window
  always_ff @(posedge clk) begin
    if (acq_index < ACQ_COUNT_W'(ACQ_BLOCKS)) begin
      logic signed [ACQ_SUM_W-1:0] sum;
      logic [ACQ_SUM_W-1:0] mag;
      sum = (acq_index == '0) ? '0 : acq_sum;
      mag = (acq_index == '0) ? '0 : acq_mag;
      for (int k = 0; k < LANES; k++) begin
        logic [MAG_W-1:0] magnitude;
        magnitude = u4[k][U_W-1] ? MAG_W'(-u4[k]) : MAG_W'(u4[k]);
        sum = sum + ACQ_SUM_W'(u4[k]);
        mag = mag + ACQ_SUM_W'(magnitude);
      end
      acq_sum <= sum;
      acq_mag <= mag;
      acq_erased <= ((acq_index == '0) ? 1'b0 : acq_erased) || erase4 != '0;
      if (acq_index == '0) acq_level <= set4.preamble_level;
    end
  end

  // Divide the level by the mean magnitude, one quotient bit per clock
  always_ff @(posedge clk) begin
    if (acq_index == ACQ_COUNT_W'(ACQ_LOAD)) begin
      div_rem  <= {acq_level, NUM_SHIFT'(0)};
      div_step <= DIV_W'({acq_mag, (QUOT_W - 1)'(0)});
      div_quot <= '0;
      div_over <= (ACQ_SUM_W + 1)'(acq_mag) <= (ACQ_SUM_W + 1)'({acq_level, OVER_SHIFT'(0)});
    end else if (acq_index > ACQ_COUNT_W'(ACQ_LOAD) && acq_index < ACQ_COUNT_W'(ACQ_PRODUCT)) begin
      logic signed [DIV_W:0] trial;
      trial = (DIV_W + 1)'(div_rem) - (DIV_W + 1)'(div_step);
      if (!trial[DIV_W]) div_rem <= NUM_W'(trial);
      div_quot <= {div_quot[QUOT_W-2:0], !trial[DIV_W]};
      div_step <= div_step >> 1;
    end
  end

  // Scale the window's mean by the gain that follows the estimate
  // A frozen gain loop keeps the bank's start gain, so the baseline is taken at that gain.
  always_ff @(posedge clk) begin
    if (acq_index == ACQ_COUNT_W'(ACQ_PRODUCT)) begin
      logic [GAIN_W-1:0] gain;
      logic signed [ACQ_PROD_W-1:0] factor;
      gain   = div_over ? '1 : div_quot;
      factor = ACQ_PROD_W'({1'b0, set4.gain_freeze ? set4.gain : gain});
      acq_gain <= gain;
      acq_product <= ACQ_PROD_W'(acq_sum) * factor;
    end
    if (acq_index == ACQ_COUNT_W'(ACQ_ROUND)) begin
      logic signed [ACQ_PROD_W-NUM_SHIFT-1:0] mean;
      mean = (ACQ_PROD_W - NUM_SHIFT)'((acq_product + ACQ_PROD_W'(1 << (NUM_SHIFT - 1))) >>> NUM_SHIFT);
      if (mean > (ACQ_PROD_W - NUM_SHIFT)'(2 ** (BASE_W - 1) - 1))
        acq_base <= BASE_W'(2 ** (BASE_W - 1) - 1);
      else if (mean < -(ACQ_PROD_W - NUM_SHIFT)'(2 ** (BASE_W - 1)))
        acq_base <= BASE_W'(-(2 ** (BASE_W - 1)));
      else acq_base <= BASE_W'(mean);
    end
  end

  // Loop error sums and the largest level
  logic signed [SUM_W-1:0] gain_sum;
  logic signed [SUM_W-1:0] base_sum;
  logic        [  Y_W-1:0] level_max;
  logic        [  Y_W-1:0] level_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_sum  <= '0;
      base_sum  <= '0;
      level_max <= '0;
    end else begin
      logic signed [SUM_W-1:0] sum_g;
      logic signed [SUM_W-1:0] sum_b;
      logic        [  Y_W-1:0] largest;
      sum_g   = '0;
      sum_b   = '0;
      largest = '0;
      for (int i = 0; i < LANES; i++) begin
        if (loop_err.valid[i]) begin
          logic signed [ERR_W-1:0] e;
          logic signed [  Y_W-1:0] l;
          logic        [  Y_W-1:0] magnitude;
          e = loop_err.err[i];
          l = loop_err.level[i];
          magnitude = l[Y_W-1] ? Y_W'(-l) : Y_W'(l);
          sum_b = sum_b + SUM_W'(e);
          if (l > 0) sum_g = sum_g + SUM_W'(e);
          else if (l < 0) sum_g = sum_g - SUM_W'(e);
          if (magnitude > largest) largest = magnitude;
        end
      end
      gain_sum  <= sum_g;
      base_sum  <= sum_b;
      level_max <= largest;
    end
  end

  // Baseline after a flagged span
  // The index is formed with the block in the gain stage, so that the use of the estimate is a
  // register, as acq_base_now is. The freeze is read from the bank that set5 takes in that clock.
  logic        [SPAN_COUNT_W-1:0] span_index;
  logic        [SPAN_COUNT_W-1:0] span_next;
  logic signed [      SPAN_W-1:0] span_high;
  logic signed [      SPAN_W-1:0] span_low;
  logic signed [      BASE_W-1:0] span_floor;
  logic signed [      BASE_W-1:0] span_ceiling;
  logic                           span_used;

  // Number the blocks after the last flagged block
  always_comb begin
    if (erase4 != '0) span_next = SPAN_COUNT_W'(SPAN_FLAGGED);
    else if (mark4.start) span_next = SPAN_COUNT_W'(SPAN_IDLE);
    else if (span_index == SPAN_COUNT_W'(SPAN_FLAGGED)) span_next = '0;
    else if (span_index < SPAN_COUNT_W'(SPAN_APPLY)) span_next = span_index + 1'b1;
    else span_next = SPAN_COUNT_W'(SPAN_IDLE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_index <= SPAN_COUNT_W'(SPAN_IDLE);
      span_used  <= 1'b0;
    end else begin
      span_index <= span_next;
      span_used  <= span_next == SPAN_COUNT_W'(SPAN_APPLY) && !set_bank[mark4.bank].baseline_freeze
                    && level_peak != '0;
    end
  end

  // Blocks since the latest restart and flags of the blocks the errors belong to
  // The bank never changes without a restart, so errors that pass the age test share the banks of
  // the two stages and need no bank of their own.
  logic [  AGE_W-1:0] restart_age;
  logic [  AGE_W-1:0] age_now;
  logic [ERR_LAG-1:0] erased_record;
  logic               errors_used;

  // Date the estimate's restart back to block f, which the gain stage passed SPAN_AGE blocks ago
  always_comb begin
    logic [AGE_W-1:0] older;
    older = (restart_age == AGE_W'(ERR_LAG)) ? restart_age : restart_age + 1'b1;
    if (mark4.start || acq_base_now) age_now = '0;
    else if (span_used && older > AGE_W'(SPAN_AGE)) age_now = AGE_W'(SPAN_AGE);
    else age_now = older;
  end

  assign errors_used = age_now == AGE_W'(ERR_LAG) && !erased_record[ERR_LAG-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_age   <= AGE_W'(ERR_LAG);
      erased_record <= '0;
    end else begin
      restart_age   <= age_now;
      erased_record <= {erased_record[ERR_LAG-2:0], erase4 != '0};
    end
  end

  // Gain stage
  logic        [   G_W-1:0] gain_acc;
  logic        [GAIN_W-1:0] gain_use;
  logic signed [   P_W-1:0] p5       [LANES];
  logic        [ LANES-1:0] erase5;
  sol_marker_t              mark5;

  assign gain_use = mark4.start ? set4.gain : gain_acc[G_W-1-:GAIN_W];

  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [P_W-1:0] sample;
      logic signed [P_W-1:0] gain;
      sample = P_W'(u4[k]);
      gain   = P_W'({1'b0, gain_use});
      p5[k] <= sample * gain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc <= G_W'(1 << (GAIN_FRAC + G_EXTRA));
      erase5   <= '0;
      mark5    <= '0;
    end else begin
      erase5 <= erase4;
      mark5  <= mark4;
      if (mark4.start) begin
        gain_acc <= {set4.gain, G_EXTRA'(0)};
      end else if (acq_gain_now) begin
        if (!set4.gain_freeze) gain_acc <= {acq_gain, G_EXTRA'(0)};
      end else if (!set4.gain_freeze && errors_used) begin
        logic signed [STEP_W-1:0] delta;
        logic signed [   G_W+1:0] next;
        delta = (STEP_W'(gain_sum) <<< G_EXTRA) >>> set4.gain_shift;
        next  = $signed({2'b0, gain_acc}) - (G_W + 2)'(delta);
        if (next < 0) gain_acc <= '0;
        else if (next > $signed({2'b0, {G_W{1'b1}}})) gain_acc <= '1;
        else gain_acc <= G_W'(next);
      end
    end
  end

  // Baseline stage
  // verilator lint_off UNUSEDSIGNAL
  set_t                     set5;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [   B_W-1:0] base_acc;
  logic signed [BASE_W-1:0] base_use;
  logic signed [BASE_W-1:0] base_history[REBASE_SPAN];
  logic signed [RESULT_W-1:0] scaled[LANES];

  // Select the baseline stage's bank a clock early, as for the flag stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set5 <= '0;
    else set5 <= set_bank[mark4.bank];
  end

  assign base_use = mark5.start ? set5.baseline : base_acc[B_W-1-:BASE_W];

  // Round the products
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [P_W-1:0] product;
      product   = loaded[FILL_STAGES-1] ? p5[k] : '0;
      scaled[k] = RESULT_W'((product + P_W'(1 << (GAIN_FRAC - 1))) >>> GAIN_FRAC);
    end
  end

  // Keep the outer level of the used errors since the start marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_peak <= '0;
    else if (mark5.start) level_peak <= '0;
    else if (errors_used && level_max > level_peak) level_peak <= level_max;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_acc     <= '0;
      base_history <= '{default: '0};
      out          <= '0;
    end else begin
      if (mark5.start) begin
        base_acc <= {set5.baseline, B_EXTRA'(0)};
      end else if (acq_base_now) begin
        if (!set5.baseline_freeze) base_acc <= {acq_base, B_EXTRA'(0)};
      end else if (span_used) begin
        logic signed [BASE_W-1:0] held;
        held = base_acc[B_W-1-:BASE_W];
        if (held < span_floor) base_acc <= {span_floor, B_EXTRA'(0)};
        else if (held > span_ceiling) base_acc <= {span_ceiling, B_EXTRA'(0)};
        else base_acc <= {held, B_EXTRA'(0)};
      end else if (!set5.baseline_freeze && errors_used) begin
        logic signed [STEP_W-1:0] delta;
        logic signed [  STEP_W:0] next;
        delta = (STEP_W'(base_sum) <<< B_EXTRA) >>> set5.baseline_shift;
        next  = (STEP_W + 1)'(base_acc) + (STEP_W + 1)'(delta);
        if (next < -(STEP_W + 1)'(2 ** (B_W - 1))) base_acc <= B_W'(-(2 ** (B_W - 1)));
        else if (next > (STEP_W + 1)'(2 ** (B_W - 1) - 1)) base_acc <= B_W'(2 ** (B_W - 1) - 1);
        else base_acc <= B_W'(next);
      end
      for (int k = 0; k < LANES; k++) begin
        logic signed [RESULT_W-1:0] shifted;
        shifted = scaled[k] - RESULT_W'(base_use);
        // Replace a flagged sample by the zero that data average to after the baseline
        if (erase5[k]) out.x[k] <= '0;
        else if (shifted > 2 ** (FE_W - 1) - 1) out.x[k] <= fe_t'(2 ** (FE_W - 1) - 1);
        else if (shifted < -(2 ** (FE_W - 1))) out.x[k] <= fe_t'(-(2 ** (FE_W - 1)));
        else out.x[k] <= fe_t'(shifted);
      end
      out.erase  <= erase5;
      out.marker <= mark5;

      // Send the baseline change since the block that sol_itr adjusts with this one
      out.rebase <= REBASE_W'(base_use) - REBASE_W'(base_history[REBASE_SPAN-1]);
      base_history[0] <= base_use;
      for (int b = 1; b < REBASE_SPAN; b++) base_history[b] <= base_history[b-1];
    end
  end

  // Keep the range of the samples after a flagged span
  // The samples fit SPAN_W bits at any gain, because the rounding drops GAIN_FRAC bits of p.
  always_ff @(posedge clk) begin
    logic signed [SPAN_W-1:0] pair_high[2];
    logic signed [SPAN_W-1:0] pair_low [2];
    logic signed [SPAN_W-1:0] block_high;
    logic signed [SPAN_W-1:0] block_low;
    for (int i = 0; i < 2; i++) begin
      logic signed [SPAN_W-1:0] first;
      logic signed [SPAN_W-1:0] second;
      first  = SPAN_W'(scaled[2*i]);
      second = SPAN_W'(scaled[2*i+1]);
      pair_high[i] = (first > second) ? first : second;
      pair_low[i]  = (first < second) ? first : second;
    end
    block_high = (pair_high[0] > pair_high[1]) ? pair_high[0] : pair_high[1];
    block_low  = (pair_low[0] < pair_low[1]) ? pair_low[0] : pair_low[1];
    if (span_index < SPAN_COUNT_W'(SPAN_BLOCKS)) begin
      if (span_index == '0 || block_high > span_high) span_high <= block_high;
      if (span_index == '0 || block_low < span_low) span_low <= block_low;
    end
  end

  // Bound the baseline a clock before its use, to keep the adds and the saturation off the update
  // A range that holds both outer levels gives its middle. A narrower one allows every baseline from
  // its top less the level to its bottom plus the level.
  always_ff @(posedge clk) begin
    logic signed [SPAN_W+1:0] range;
    logic signed [SPAN_W+1:0] reach;
    logic signed [SPAN_W+1:0] floor;
    logic signed [SPAN_W+1:0] ceiling;
    range = (SPAN_W + 2)'(span_high) - (SPAN_W + 2)'(span_low);
    reach = (SPAN_W + 2)'({1'b0, level_peak});
    if (range >= reach + reach) begin
      floor   = ((SPAN_W + 2)'(span_high) + (SPAN_W + 2)'(span_low)) >>> 1;
      ceiling = floor;
    end else begin
      floor   = (SPAN_W + 2)'(span_high) - reach;
      ceiling = (SPAN_W + 2)'(span_low) + reach;
    end
    span_floor   <= saturate_base(floor);
    span_ceiling <= saturate_base(ceiling);
  end

`ifndef SYNTHESIS
  // Marker and flag invariants
  assert property (@(posedge clk) disable iff (!rst_n) sector_pulse |-> ##(FE_LAT) out.marker.start)
  else $error("sol_fe: start marker lost in the pipeline");

  assert property (@(posedge clk) disable iff (!rst_n) out.marker.start |-> $past(
      sector_pulse, FE_LAT
  ) && out.marker.bank == $past(
      start_bank, FE_LAT
  ))
  else $error("sol_fe: start marker or bank out of place");

  assert property (@(posedge clk) disable iff (!rst_n) !set2.ta_enable |=> erase3 == '0)
  else $error("sol_fe: erasure flagged with the detector off");

  // Acquisition invariants
  assert property (@(posedge clk) disable iff (!rst_n) acq_gain_now |-> acq_gain != '0)
  else $error("sol_fe: preamble acquisition produced a zero gain");
  assert property (@(posedge clk) disable iff (!rst_n) acq_base_now |-> !mark5.start)
  else $error("sol_fe: preamble acquisition applied to a start block");

  // Span estimate invariants
  assert property (@(posedge clk) disable iff (!rst_n) span_used |-> !mark5.start && !acq_base_now
                   && erase5 == '0)
  else $error("sol_fe: span estimate applied to a start block, a flagged block or with the preamble estimate");
  assert property (@(posedge clk) disable iff (!rst_n) span_used |-> !set5.baseline_freeze)
  else $error("sol_fe: span estimate applied under a frozen baseline");
  assert property (@(posedge clk) disable iff (!rst_n) span_used |-> span_floor <= span_ceiling)
  else $error("sol_fe: span estimate bounds out of order");
`endif

endmodule
