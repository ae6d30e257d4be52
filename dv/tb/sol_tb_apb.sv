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
    input  logic                  irq,
    output logic                  done,
    output int                    passed,
    output int                    failed
);

  typedef enum int {
    OP_WRITE = 0,
    OP_CHECK = 1,
    OP_POLL  = 2,
    OP_PRINT = 3,
    OP_STAT  = 4,
    OP_IRQ   = 5
  } op_e;

  localparam logic [APB_ADDR_W-1:0] STAT_LEVEL = 'h040;
  localparam logic [APB_ADDR_W-1:0] STAT_INFO = 'h044;
  localparam int unsigned STAT_WORDS = 5;

  typedef logic [STAT_WORDS-1:0][APB_DATA_W-1:0] record_t;

  localparam int unsigned POLL_LIMIT = 100000;
  localparam int unsigned WAIT_LIMIT = 1000;

  string                  path;
  int                     fd;
  string                  stat_path;
  int                     stat_fd;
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
  record_t                stat_want  [$];
  int                     stat_group [$];
  bit                     group_used [int];
  record_t                record;
  int                     group;
  int                     found;

  // Drive one access and return the read data
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] address,
                         input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strobes,
                         output logic [APB_DATA_W-1:0] result, output logic slave_error);
    int waits;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? wdata : '0;
    pstrb   <= write ? strobes : 4'h0;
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
  endtask

  // Return the bus to idle before a clock without an access
  // An access leaves the bus as it is, so that a following access sets each signal once in its
  // time step. Verilator can let a clear made later in a loop body win over a set made after it.
  task automatic idle_bus();
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    pstrb   <= 4'h0;
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] address,
                           input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strobes);
    logic [APB_DATA_W-1:0] unused;
    logic slave_error;
    access (1'b1, address, wdata, strobes, unused, slave_error);
    if (slave_error) begin
      $display("apb: write %h = %h answered with pslverr at cycle %0d", address, wdata, cycle);
    end
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] address,
                          output logic [APB_DATA_W-1:0] result);
    logic slave_error;
    access (1'b0, address, '0, 4'h0, result, slave_error);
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
    if ($value$plusargs("stats=%s", stat_path)) begin
      stat_fd = $fopen(stat_path, "r");
      if (stat_fd == 0) begin
        $fatal(1, "apb: cannot open %s", stat_path);
      end
      while ($fscanf(
          stat_fd, "%d %h %h %h %h %h\n", group, record[0], record[1], record[2], record[3], record[4]
      ) == 6) begin
        stat_want.push_back(record);
        stat_group.push_back(group);
      end
      $fclose(stat_fd);
      $display("apb: %0d expected statistics records", stat_want.size());
    end
  end

  // Wait for a statistics record, read it and match it with an unused expected one
  // A record may have several candidates under one group number, and any one of them matches it.
  task automatic check_record();
    tries = 0;
    do begin
      read_reg(STAT_LEVEL, rdata);
      tries++;
    end while (rdata[2:0] == 0 && tries < POLL_LIMIT);
    if (tries >= POLL_LIMIT) begin
      $display("apb: FAIL no statistics record arrived");
      failed++;
      return;
    end
    for (int word = 0; word < STAT_WORDS; word++) begin
      read_reg(STAT_INFO + APB_ADDR_W'(4 * word), record[word]);
    end
    found = -1;
    for (int k = 0; k < stat_want.size(); k++) begin
      if (!group_used.exists(stat_group[k]) && stat_want[k] == record) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      $display("apb: FAIL statistics record %h %h %h %h %h (tag %0d) matches no expected record at cycle %0d",
               record[0], record[1], record[2], record[3], record[4], record[0][7:0], cycle);
      failed++;
    end else begin
      group_used[stat_group[found]] = 1'b1;
      $display("apb: statistics record of tag %0d matched (info %h) at cycle %0d", record[0][7:0],
               record[0], cycle);
      passed++;
    end
  endtask

  // Run the script
  initial begin
    #0;
    if (fd != 0) begin
      $display("apb: running %s", path);
      while ($fscanf(
          fd, "%d %d %h %h %h\n", at_cycle, op, addr, data, mask
      ) == 5) begin

        // Wait for the access cycle, and start the setup phase in reset when told to
        idle_bus();
        @(posedge clk);
        while (int'(cycle) < at_cycle) begin
          @(posedge clk);
        end

        case (op)
          OP_WRITE: begin
            // Strobe the byte lanes that the mask covers
            write_reg(addr, data, {|mask[31:24], |mask[23:16], |mask[15:8], |mask[7:0]});

            // Read back a write that was held through reset
            // The target must be a plain read-write register for the comparison to hold.
            if (held) begin
              read_reg(addr, readback);
              if ((readback & mask) == (data & mask)) begin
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
          OP_STAT: check_record();
          OP_IRQ: begin
            @(posedge clk);
            if (irq === data[0]) begin
              passed++;
            end else begin
              $display("apb: FAIL irq %b, expected %b at cycle %0d", irq, data[0], cycle);
              failed++;
            end
          end
          default: $fatal(1, "apb: unknown operation %0d", op);
        endcase
      end
      idle_bus();
      $fclose(fd);
      $display("apb: script done at cycle %0d", cycle);
      done = 1'b1;
    end
  end

endmodule
