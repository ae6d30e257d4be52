// Canceller tap write-back monitor

module sol_tb_taps_monitor
  import sol_pkg::*;
#(
    parameter int unsigned TRACK = 0
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic [          31:0]                               cycle,
    input  logic [NEIGHBORS-1:0][ITI_TAPS-1:0][ITI_COEF_W-1:0] taps,
    input  logic                                                valid,
    output int                                                  passed,
    output int                                                  failed,
    output int                                                  left
);

  localparam int unsigned TAPS_W = NEIGHBORS * ITI_TAPS * ITI_COEF_W;

  logic  [TAPS_W-1:0] expected [$];
  logic  [TAPS_W-1:0] word;
  string              dir;
  string              path;
  string              shown;
  int                 fd;
  int                 updates;
  bit                 active;

  // Load the model's updates when the case asks for them
  initial begin
    passed  = 0;
    failed  = 0;
    left    = 0;
    updates = 0;
    active  = 1'b0;
    if ($value$plusargs("taps=%s", dir)) begin
      path = $sformatf("%s/taps_t%0d.txt", dir, TRACK);
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "taps %0d: cannot open %s", TRACK, path);
      end
      while ($fscanf(fd, "%h\n", word) == 1) begin
        expected.push_back(word);
      end
      $fclose(fd);
      left   = expected.size();
      active = 1'b1;
      $display("taps %0d: checking %0d updates from %s", TRACK, left, path);
    end
  end

  function automatic string show(input logic [NEIGHBORS-1:0][ITI_TAPS-1:0][ITI_COEF_W-1:0] value);
    string text;
    text = "";
    for (int n = 0; n < NEIGHBORS; n++) begin
      text = {text, $sformatf(" n%0d", n)};
      for (int k = 0; k < ITI_TAPS; k++) begin
        text = {text, $sformatf(" %0d", $signed(value[n][k]))};
      end
    end
    return text;
  endfunction

  // Print every write-back and compare it with the model's in order
  always @(posedge clk) begin
    if (active && rst_n === 1'b1 && valid === 1'b1) begin
      shown = show(taps);
      $display("taps: track %0d update %0d at cycle %0d:%s", TRACK, updates, cycle, shown);
      if (expected.size() == 0) begin
        $display("taps %0d: FAIL update %0d beyond the model's", TRACK, updates);
        failed++;
      end else begin
        word = expected.pop_front();
        if (taps !== word) begin
          $display("taps %0d: FAIL update %0d is%s, model%s", TRACK, updates, shown, show(word));
          failed++;
        end else begin
          passed++;
        end
      end
      left = expected.size();
      updates++;
    end
  end

endmodule
