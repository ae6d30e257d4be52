// APB4 master with access script

module sol_tb_apb
  import sol_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [          31:0] cycle,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr,
    output logic                  done,
    output int                    passed,
    output int                    failed
);

  typedef enum int {
    OP_WRITE = 0,
    OP_CHECK = 1,
    OP_POLL  = 2,
    OP_PRINT = 3
  } op_e;

  localparam int unsigned POLL_LIMIT = 100000;
  localparam int unsigned WAIT_LIMIT = 1000;

  string                  path;
  int                     fd;
  int                     at_cycle;
  int                     op;
  logic  [APB_ADDR_W-1:0] addr;
  logic  [APB_DATA_W-1:0] data;
  logic  [APB_DATA_W-1:0] mask;
  logic  [APB_DATA_W-1:0] rdata;
  logic                   error;
  int                     tries;
  logic                   held;
  logic  [APB_DATA_W-1:0] readback;

  // Drive one access and return the read data
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] address,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] result,
                         output logic slave_error);
    int waits;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? wdata : '0;
    pstrb   <= write ? 4'hf : 4'h0;
    pprot   <= 3'b000;
    @(posedge clk);
    held = !rst_n;
    penable <= 1'b1;
    waits = 0;
    @(posedge clk);

    // Count the wait states outside reset only, and note a reset that falls inside the access
    held = held || !rst_n;
    while (!pready && waits < WAIT_LIMIT) begin
      @(posedge clk);
      held = held || !rst_n;
      if (rst_n) begin
        waits++;
      end
    end
    if (!pready) begin
      $error("apb: no pready within %0d clocks at address %h", WAIT_LIMIT, address);
      failed++;
    end
    result      = prdata;
    slave_error = pslverr;
    if (!rst_n) begin
      $display("apb: FAIL access to %h completed in reset at cycle %0d", address, cycle);
      failed++;
    end else if (held) begin
      $display("apb: access to %h started in reset completed at cycle %0d", address, cycle);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    pstrb   <= 4'h0;
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] wdata);
    logic [APB_DATA_W-1:0] unused;
    logic slave_error;
    access (1'b1, address, wdata, unused, slave_error);
    if (slave_error) begin
      $display("apb: write %h = %h answered with pslverr at cycle %0d", address, wdata, cycle);
    end
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] address,
                          output logic [APB_DATA_W-1:0] result);
    logic slave_error;
    access (1'b0, address, '0, result, slave_error);
    if (slave_error) begin
      $display("apb: read %h answered with pslverr at cycle %0d", address, cycle);
    end
  endtask

  // Idle bus until the script starts
  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pprot   = '0;
    pwdata  = '0;
    pstrb   = '0;
    done    = 1'b0;
    passed  = 0;
    failed  = 0;
    fd      = 0;
    if ($value$plusargs("apb=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "apb: cannot open %s", path);
      end
    end else begin
      $display("apb: no script given");
      done = 1'b1;
    end
  end

  // Run the script
  initial begin
    #0;
    if (fd != 0) begin
      $display("apb: running %s", path);
      while ($fscanf(
          fd, "%d %d %h %h %h\n", at_cycle, op, addr, data, mask
      ) == 5) begin

        // Wait for the access cycle, and start the setup phase in reset when told to
        @(posedge clk);
        while (int'(cycle) < at_cycle) begin
          @(posedge clk);
        end

        case (op)
          OP_WRITE: begin
            write_reg(addr, data);

            // Read back a write that was held through reset
            // The target must be a plain read-write register for the comparison to hold.
            if (held) begin
              read_reg(addr, readback);
              if (readback == data) begin
                passed++;
              end else begin
                $display("apb: FAIL write %h = %h held through reset reads back %h at cycle %0d",
                         addr, data, readback, cycle);
                failed++;
              end
            end
          end
          OP_CHECK: begin
            read_reg(addr, rdata);
            if ((rdata & mask) == (data & mask)) begin
              passed++;
            end else begin
              $display("apb: FAIL read %h = %h, expected %h under mask %h at cycle %0d", addr,
                       rdata, data, mask, cycle);
              failed++;
            end
          end
          OP_POLL: begin
            tries = 0;
            do begin
              read_reg(addr, rdata);
              tries++;
            end while ((rdata & mask) != (data & mask) && tries < POLL_LIMIT);
            if (tries >= POLL_LIMIT) begin
              $display("apb: FAIL poll %h never reached %h under mask %h", addr, data, mask);
              failed++;
            end else begin
              passed++;
            end
          end
          OP_PRINT: begin
            read_reg(addr, rdata);
            $display("apb: read %h = %h at cycle %0d", addr, rdata, cycle);
          end
          default: $fatal(1, "apb: unknown operation %0d", op);
        endcase
      end
      $fclose(fd);
      $display("apb: script done at cycle %0d", cycle);
      done = 1'b1;
    end
  end

endmodule
