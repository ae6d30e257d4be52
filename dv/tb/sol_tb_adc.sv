// ADC and formatter replay

module sol_tb_adc
  import sol_pkg::*;
(
    input  logic                                      clk,
    input  logic [        31:0]                       cycle,
    output logic                                      rst_n,
    output logic [NREADERS-1:0][LANES-1:0][ADC_W-1:0] adc_data,
    output logic                                      read_gate,
    output logic                                      sector_pulse,
    output logic                                      done
);

  localparam int unsigned ADC_WORD_W = NREADERS * LANES * ADC_W;
  localparam realtime RESET_AT = 0.5ns;
  localparam realtime ASSERT_DELAY = 0.6ns;

  string                  path;
  int                     fd;
  int                     lines;
  logic                   line_rst_n;
  logic                   line_gate;
  logic                   line_pulse;
  logic  [ADC_WORD_W-1:0] line_adc;

  // Assert reset before the first clock edge
  // Drive rst_n high first and then low, because a register that starts from a random two-state value
  // sees no falling edge when rst_n merely starts at 0.
  initial begin
    rst_n = 1'b1;
    #(RESET_AT);
    rst_n = 1'b0;
  end

  // Open the stimulus
  initial begin
    adc_data     = '0;
    read_gate    = 1'b0;
    sector_pulse = 1'b0;
    done         = 1'b0;
    lines        = 0;
    fd           = 0;
    if (!$value$plusargs("stim=%s", path)) begin
      $fatal(1, "adc: no +stim file given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "adc: cannot open %s", path);
    end
    $display("adc: replaying %s", path);
  end

  // Apply one line per clock
  always @(posedge clk) begin
    if (!done) begin
      if ($fscanf(fd, "%h %h %h %h\n", line_rst_n, line_gate, line_pulse, line_adc) == 4) begin
        // Assert reset between clock edges, because assertion is asynchronous, and release it at the edge
        if (rst_n === 1'b1 && line_rst_n === 1'b0) begin
          rst_n <= #(ASSERT_DELAY) 1'b0;
        end else begin
          rst_n <= line_rst_n;
        end
        read_gate    <= line_gate;
        sector_pulse <= line_pulse;
        adc_data     <= line_adc;
        lines        <= lines + 1;
        if (lines % 20000 == 0 && lines != 0) begin
          $display("adc: %0d clocks replayed at cycle %0d", lines, cycle);
        end
      end else begin
        // Hold the gate low and the reset released once the file ends.
        rst_n        <= 1'b1;
        read_gate    <= 1'b0;
        sector_pulse <= 1'b0;
        adc_data     <= '0;
        done         <= 1'b1;
        $fclose(fd);
        $display("adc: stimulus ended after %0d clocks at cycle %0d", lines, cycle);
      end
    end
  end

endmodule
