// Equalizer slicer and adaptation testbench

module sol_eq2d_tb;

  import sol_pkg::*;

  localparam int N = 1024;
  localparam int WORDS = (N + 16) / LANES;
  localparam int LEAD = 8;
  localparam int LEVEL = 32;
  localparam int FIRST_TAP = 48;
  localparam int SECOND_TAP = 24;
  localparam int SPIKE_AT = 100;
  localparam int SPIKE = 90;
  localparam int GAP_CLOCKS = 40;
  localparam int DESC_LIMIT = 200;
  localparam int DRAIN_CLOCKS = 12;
  localparam int DRIFT_LIMIT = 1;
  localparam int ADAPT_SHIFT = 4;
  localparam int ADAPT_SECTORS = 12;
  localparam int ADAPT_REACH = 9;
  localparam int SPAN_BEFORE = 4;
  localparam int SPAN_AFTER = 5;

  typedef enum int {
    DATA_RANDOM,
    DATA_1T,
    DATA_2T
  } data_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sol_aligned_t in = '0;
  sol_eq_set_t set_bank[2];
  sol_wr_req_t out;
  sol_eq_desc_t desc;

  int passed = 0;
  int failed = 0;
  logic [LANES-1:0][EQ_W-1:0] written[$];
  logic [LANES-1:0] written_erase[$];
  int erase_reader[$];
  int erase_position[$];
  sol_eq_desc_t last_desc;
  bit add_noise = 1'b0;
  bit add_gaps = 1'b1;
  bit check_drift = 1'b1;

  sol_eq2d u_eq2d (
      .clk(clk),
      .rst_n(rst_n),
      .in(in),
      .set_bank(set_bank),
      .out(out),
      .desc(desc)
  );

  always #1 clk = !clk;

  // Record the equalized words
  always @(posedge clk) begin
    if (rst_n && out.valid) begin
      written.push_back(out.z);
      written_erase.push_back(out.erase);
    end
    if (rst_n && desc.valid) last_desc <= desc;
  end

  // The pattern also runs before the stream, where the slicer assumes zeros
  function automatic int symbol(data_e kind, int position, bit random_bits[], int phase);
    case (kind)
      DATA_1T: return ((position + LEAD + phase) % 2 == 0) ? 1 : -1;
      DATA_2T: return ((position + LEAD + phase) % 4 < 2) ? 1 : -1;
      default: return (position < -LEAD || !random_bits[position+LEAD]) ? -1 : 1;
    endcase
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("sol_eq2d_tb: %s", what);
    end
  endtask

  // Send one sector through the target itself, with an optional spike, and check the descriptor
  task automatic run_sector(input data_e kind, input bit spike, input bit bank, input int phase);
    bit random_bits[];
    int y[];
    int clocks;
    random_bits = new[N + 2 * LEAD];
    y = new[N + 2 * LEAD];
    foreach (random_bits[i]) random_bits[i] = 1'($urandom_range(1));
    for (int n = -LEAD; n < N + LEAD; n++) begin
      int value;
      value = LEVEL * symbol(kind, n, random_bits, phase) + FIRST_TAP * symbol(
          kind, n - 1, random_bits, phase) + SECOND_TAP * symbol(kind, n - 2, random_bits, phase);
      if (spike && n == SPIKE_AT) value += SPIKE;
      if (add_noise) value += (n * 7919 % 13) - 6;
      y[n+LEAD] = (value > 127) ? 127 : value;
    end
    $display("sol_eq2d_tb: sector of %s data, phase %0d%s, bank %0d", kind.name(), phase,
             spike ? ", with a spike" : "", bank);

    written.delete();
    written_erase.delete();
    for (int w = 0; w < WORDS; w++) begin
      // Leave a gap before some words, as a slower bit rate does
      if (add_gaps && $urandom_range(3) == 0) begin
        in = '0;
        @(negedge clk);
      end
      in = '0;
      in.valid = 1'b1;
      in.first = w == 0;
      in.data = w >= 2 && w <= N / LANES + 1;
      in.last = w == N / LANES + 1;
      in.bank = bank;
      for (int i = 0; i < LANES; i++) begin
        in.y[0][i] = Y_W'(y[LANES*w+i]);
        foreach (erase_position[e]) begin
          if (erase_position[e] == LANES * w - LEAD + i) in.erase[erase_reader[e]][i] = 1'b1;
        end
      end
      @(negedge clk);
    end
    in = '0;

    // Wait for the descriptor
    clocks = 0;
    while (!desc.valid && clocks < DESC_LIMIT) begin
      @(negedge clk);
      clocks++;
    end
    check(desc.valid, "no descriptor after the sector");
    check(clocks <= DRAIN_CLOCKS, $sformatf(
          "descriptor %0d clocks after the final word, past the %0d drain clocks", clocks, DRAIN_CLOCKS));
    check(written.size() == N / LANES, $sformatf(
          "%0d equalized words for %0d data words", written.size(), N / LANES));
    begin
      logic signed [GPR_COEF_W-1:0] first_tap, second_tap;
      first_tap  = desc.target[0];
      second_tap = desc.target[1];
      $display("sol_eq2d_tb: error energy %0d, target %0d %0d", desc.err_energy, first_tap,
               second_tap);
    end
    if (kind == DATA_RANDOM && !spike && !add_noise && check_drift) begin
      check(desc.err_energy == 0, $sformatf(
            "error energy %0d on noise-free random data", desc.err_energy));
    end
    for (int i = 0; i < MEM && !add_noise && check_drift; i++) begin
      int start, drift;
      start = (i == 0) ? FIRST_TAP : (i == 1) ? SECOND_TAP : 0;
      drift = $signed(desc.target[i]) - start;
      check(drift >= -DRIFT_LIMIT && drift <= DRIFT_LIMIT, $sformatf(
            "target tap %0d moved from %0d to %0d", i + 1, start, $signed(desc.target[i])));
    end
    repeat (GAP_CLOCKS) @(negedge clk);
  endtask

  initial begin
    for (int b = 0; b < 2; b++) begin
      set_bank[b] = '0;
      set_bank[b].taps[0][4] = EQ_COEF_W'(256);
      set_bank[b].target[0] = GPR_COEF_W'(FIRST_TAP);
      set_bank[b].target[1] = GPR_COEF_W'(SECOND_TAP);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Alternate the banks so that every sector starts from the bank's values
    run_sector(DATA_RANDOM, 1'b0, 1'b0, 0);
    for (int phase = 0; phase < 4; phase++) begin
      run_sector(DATA_1T, 1'b0, 1'b1, phase);
      run_sector(DATA_2T, 1'b0, 1'b0, phase);
      run_sector(DATA_1T, 1'b1, 1'b1, phase);
      run_sector(DATA_2T, 1'b1, 1'b0, phase);
    end
    run_sector(DATA_RANDOM, 1'b1, 1'b1, 0);

    // Repeat a noisy sector without and with gaps, which must not change the result
    begin
      logic [LANES-1:0][EQ_W-1:0] first_run[$];
      sol_eq_desc_t first_desc;
      add_noise = 1'b1;
      add_gaps  = 1'b0;
      process::self().srandom(7);
      run_sector(DATA_RANDOM, 1'b0, 1'b0, 0);
      first_run  = written;
      first_desc = last_desc;
      add_gaps   = 1'b1;
      process::self().srandom(7);
      run_sector(DATA_RANDOM, 1'b0, 1'b1, 0);
      check(written == first_run, "equalized samples depend on gaps in the aligned stream");
      check(last_desc.err_energy == first_desc.err_energy && last_desc.target == first_desc.target,
            "sector results depend on gaps in the aligned stream");

      // Check that zero-mean noise leaves the target where it was loaded
      check($signed(first_desc.target[0]) == FIRST_TAP && $signed(first_desc.target[1]) == SECOND_TAP,
            $sformatf("target moved from %0d %0d to %0d %0d under noise", FIRST_TAP, SECOND_TAP,
                      $signed(first_desc.target[0]), $signed(first_desc.target[1])));
    end

    // Adapt a target loaded one LSB below the channel, whose gradient of 4 a word no rounding may drop
    begin
      int reached;
      reached = 0;
      add_noise = 1'b0;
      check_drift = 1'b0;
      set_bank[0].target[0] = GPR_COEF_W'(FIRST_TAP - 1);
      set_bank[0].target_shift = 4'(ADAPT_SHIFT);
      set_bank[0].tap_freeze = 1'b1;
      $display("sol_eq2d_tb: target loaded at %0d %0d, channel %0d %0d, target shift %0d",
               FIRST_TAP - 1, SECOND_TAP, FIRST_TAP, SECOND_TAP, ADAPT_SHIFT);
      for (int sector = 1; sector <= ADAPT_SECTORS; sector++) begin
        int first_tap;
        run_sector(DATA_RANDOM, 1'b0, 1'b0, 0);
        first_tap = $signed(last_desc.target[0]);
        check(first_tap == FIRST_TAP - 1 || first_tap == FIRST_TAP, $sformatf(
              "adapted target tap 1 is %0d after sector %0d", first_tap, sector));
        check(reached == 0 || first_tap == FIRST_TAP, $sformatf(
              "adapted target tap 1 left %0d in sector %0d", FIRST_TAP, sector));
        if (reached == 0 && first_tap == FIRST_TAP) reached = sector;
      end
      $display("sol_eq2d_tb: target tap 1 reached %0d in sector %0d of %0d", FIRST_TAP, reached,
               ADAPT_SECTORS);
      check(reached == ADAPT_REACH, $sformatf(
            "target tap 1 reached %0d in sector %0d, expected %0d", FIRST_TAP, reached, ADAPT_REACH));
    end

    // Flag a lone bit and a run of 20 on a carried reader, and a bit on one that is not carried
    begin
      bit expected[N];
      int flagged, wrong;
      set_bank[1].readers = '0;
      set_bank[1].readers[1] = 1'b1;
      erase_reader = '{0, 1};
      erase_position = '{200, 500};
      for (int n = 700; n < 720; n++) begin
        erase_reader.push_back(1);
        erase_position.push_back(n);
      end
      foreach (expected[n]) expected[n] = 1'b0;
      foreach (erase_position[e]) begin
        if (erase_reader[e] == 1) begin
          for (int n = erase_position[e] - SPAN_BEFORE; n <= erase_position[e] + SPAN_AFTER; n++)
            expected[n] = 1'b1;
        end
      end
      $display("sol_eq2d_tb: erasures on reader 0 at 200 and on reader 1 at 500 and 700 to 719, track carried by reader 1");
      run_sector(DATA_RANDOM, 1'b0, 1'b1, 0);
      flagged = 0;
      wrong = 0;
      foreach (written_erase[w]) begin
        for (int i = 0; i < LANES; i++) begin
          if (written_erase[w][i]) flagged++;
          if (written_erase[w][i] != expected[LANES*w+i]) wrong++;
        end
      end
      $display("sol_eq2d_tb: %0d positions flagged, %0d counted, %0d differ from the support rule",
               flagged, last_desc.erasures, wrong);
      check(wrong == 0 && flagged == 39, $sformatf(
            "%0d flagged positions, %0d of them against the rule, expected 39", flagged, wrong));
      check(last_desc.erasures == 39, $sformatf("%0d erasures counted, expected 39",
                                                last_desc.erasures));
      erase_reader.delete();
      erase_position.delete();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("sol_eq2d_tb: %0d checks failed", failed);
    $finish;
  end

endmodule
