// Row detector unit testbench

module sol_row_tb;
  import sol_pkg::*;

  localparam int unsigned WINDOWS = SOL_CFG.WINDOWS;
  localparam int unsigned MEM = SOL_CFG.ISI_MEM;
  localparam int unsigned LLR_W = SOL_CFG.LLR_W;
  localparam int unsigned LANE_FIELDS = 6;
  localparam int unsigned HEAD_FIELDS = 6 + MEM;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned REPORT_EVERY = 250;
  localparam int unsigned SHOW_MISMATCHES = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sol_row_in_t in[WINDOWS];
  sol_row_out_t out[WINDOWS];
  logic [MEM-1:0][GPR_COEF_W-1:0] target;
  logic [7:0] llr_scale;
  logic [MEM-1:0] init_state;

  int vectors[][];
  int clocks;
  int passed = 0;
  int failed = 0;

  sol_row #(
      .CFG(SOL_CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in        (in),
      .target    (target),
      .llr_scale (llr_scale),
      .init_state(init_state),
      .out       (out)
  );

  always #1 clk = ~clk;

  // Read the vector file written by the model
  task automatic load(string path);
    int fd;
    int windows;
    int isi_mem;
    int llr_w;
    int fields;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "row: cannot open %s", path);
    if ($fscanf(fd, "%d %d %d %d", clocks, windows, isi_mem, llr_w) != 4) begin
      $fatal(1, "row: bad header in %s", path);
    end
    if (windows != WINDOWS || isi_mem != MEM || llr_w != LLR_W) begin
      $fatal(1, "row: vectors are for WINDOWS %0d ISI_MEM %0d LLR_W %0d, build is %0d %0d %0d",
             windows, isi_mem, llr_w, WINDOWS, MEM, LLR_W);
    end
    fields  = HEAD_FIELDS + LANE_FIELDS * WINDOWS;
    vectors = new[clocks];
    for (int c = 0; c < clocks; c++) begin
      vectors[c] = new[fields];
      for (int k = 0; k < fields; k++) begin
        if ($fscanf(fd, "%d", vectors[c][k]) != 1)
          $fatal(1, "row: short vector file at clock %0d", c);
      end
    end
    $fclose(fd);
    $display("row: loaded %0d clocks from %s", clocks, path);
  endtask

  // Drive the inputs of one clock
  task automatic apply(int c);
    int base;
    rst_n = vectors[c][0][0];
    llr_scale = 8'(vectors[c][4]);
    init_state = MEM'(vectors[c][5]);
    for (int i = 0; i < MEM; i++) target[i] = GPR_COEF_W'(vectors[c][6+i]);
    for (int w = 0; w < WINDOWS; w++) begin
      base = HEAD_FIELDS + LANE_FIELDS * w;
      in[w].valid = vectors[c][1][0];
      in[w].head = vectors[c][2][0];
      in[w].tail = vectors[c][3][0];
      in[w].void_pos = vectors[c][base][0];
      in[w].erase = vectors[c][base+1][0];
      in[w].z = EQ_W'(vectors[c][base+2]);
      in[w].apriori = APRI_W'(vectors[c][base+3]);
    end
  endtask

  // Compare every lane with the model's output for the entry ROW_LAT clocks back
  task automatic check(int c);
    int source;
    int base;
    logic exp_valid;
    logic [LLR_W-1:0] exp_llr;
    source = c - int'(ROW_LAT);
    for (int w = 0; w < WINDOWS; w++) begin
      exp_valid = 1'b0;
      exp_llr   = '0;
      if (source >= 0) begin
        base = HEAD_FIELDS + LANE_FIELDS * w;
        exp_valid = vectors[source][base+4][0];
        exp_llr = LLR_W'(vectors[source][base+5]);
      end
      if (out[w].valid !== exp_valid || out[w].le_row !== exp_llr) begin
        failed++;
        if (failed <= SHOW_MISMATCHES) begin
          $display(
              "row: mismatch at clock %0d lane %0d: got valid %b llr %0d, expected valid %b llr %0d",
              c, w, out[w].valid, $signed(out[w].le_row), exp_valid, $signed(exp_llr));
        end
      end else if (exp_valid) begin
        passed++;
      end
    end
  endtask

  // Prefer vectors written by the runner, then the committed case of this build
  function automatic string find_vectors();
    string name;
    string path;
    int fd;
    if ($value$plusargs("vectors=%s", path)) return path;
    name = $sformatf("row_isi%0d_llr%0d_win%0d.txt", MEM, LLR_W, WINDOWS);
    path = {"build/row/", name};
    fd   = $fopen(path, "r");
    if (fd != 0) begin
      $fclose(fd);
      return path;
    end
    return {"dv/tests/cases/", name};
  endfunction

  initial begin
    load(find_vectors());
    for (int c = 0; c < clocks; c++) begin
      @(negedge clk);
      check(c);
      apply(c);
      if (c % REPORT_EVERY == 0) begin
        $display("row: clock %0d of %0d, %0d LLRs matched, %0d mismatches", c, clocks, passed,
                 failed);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "row: unit test failed");
    $finish;
  end

  // End a hung run as a failure
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "row: watchdog expired after %0d clocks", WATCHDOG);
  end

endmodule
