// Lane output monitor at a unit boundary

module sol_tb_lane_monitor
  import sol_pkg::*;
#(
    parameter int unsigned VALUE_W = LLRW,
    parameter string       NAME    = "lane",
    parameter string       FILE    = "trace.txt"
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [NWINDOWS-1:0]              valid,
    input  logic [NWINDOWS-1:0][VALUE_W-1:0] value,
    output int                               passed,
    output int                               failed
);

  localparam int unsigned SHOW_LIMIT = 4;

  logic  [VALUE_W-1:0] expected    [NWINDOWS] [$];
  string               dir;
  string               path;
  int                  fd;
  int                  lane;
  logic  [VALUE_W-1:0] word;
  bit                  active;
  bit                  after_reset;
  bit                  operating;
  int                  seen        [NWINDOWS];

  // Load the model trace when one is given
  initial begin
    passed = 0;
    failed = 0;
    active = 1'b0;
    operating = 1'b0;
    after_reset = $test$plusargs("traces_after_reset");
    for (int w = 0; w < NWINDOWS; w++) begin
      seen[w] = 0;
    end
    if ($value$plusargs("traces=%s", dir)) begin
      path = {dir, "/", FILE};
      fd   = $fopen(path, "r");
      if (fd != 0) begin
        while ($fscanf(
            fd, "%d %h\n", lane, word
        ) == 2) begin
          expected[lane].push_back(word);
        end
        $fclose(fd);
        active = 1'b1;
        $display("%s: checking %0d lane outputs from %s", NAME, expected[0].size(), path);
      end
    end
  end

  // Skip the outputs before a reset in mid-traffic when the trace starts after it
  always @(posedge clk) begin
    if (after_reset && rst_n === 1'b0 && operating) begin
      after_reset = 1'b0;
      $display("%s: comparing from the reset at this clock on", NAME);
    end
    operating = operating || rst_n === 1'b1;
  end

  // Compare every valid lane output in order
  always @(posedge clk) begin
    if (active && rst_n && !after_reset) begin
      for (int w = 0; w < NWINDOWS; w++) begin
        if (valid[w] === 1'b1) begin
          if (expected[w].size() == 0) begin
            if (failed < SHOW_LIMIT) begin
              $display("%s: FAIL lane %0d output %0d beyond the trace", NAME, w, seen[w]);
            end
            failed++;
          end else begin
            word = expected[w].pop_front();
            if (value[w] !== word) begin
              if (failed < SHOW_LIMIT) begin
                $display("%s: FAIL lane %0d output %0d is %h, model %h", NAME, w, seen[w],
                         value[w], word);
              end
              failed++;
            end else begin
              passed++;
            end
          end
          seen[w]++;
        end
      end
    end
  end

endmodule
