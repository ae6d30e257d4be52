// One-port RAM wrapper

module sol_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    parameter  bit          PORT_STAGE = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NMACROS = 7;

  // ASAP7 fakeram shapes, in the order of the generate case below
  localparam int unsigned MACRO_DEPTH[NMACROS] = '{2048, 256, 256, 256, 64, 128, 256};
  localparam int unsigned MACRO_WIDTH[NMACROS] = '{39, 256, 128, 64, 256, 64, 32};

  // LEF footprints in units of 0.001 um2
  localparam longint unsigned MACRO_AREA[NMACROS] = '{
      3386978,
      2793000,
      1404480,
      702240,
      1556100,
      361152,
      351120
  };

  // Only the low bits of m index the shape tables
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned macro_count(int unsigned m);
    return ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) *
        ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]);
  endfunction

  function automatic longint unsigned macro_area(int unsigned m);
    return longint'(macro_count(m)) * MACRO_AREA[m];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the shape with the smallest total area, then the fewest instances
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    for (int unsigned m = 1; m < NMACROS; m++) begin
      longint unsigned area = macro_area(m);
      longint unsigned best_area = macro_area(best);
      if (area < best_area || (area == best_area && macro_count(m) < macro_count(best))) begin
        best = m;
      end
    end
    return best;
  endfunction

  // Compare only the row bits that tell a row apart from the other valid rows.
  // Row indices past ROWS - 1 never occur, and the shorter compare keeps the
  // decode in front of ce_in shallow.
  function automatic int unsigned row_care(int unsigned row, int unsigned rows, int unsigned bits);
    int unsigned care = (1 << bits) - 1;
    for (int bit_index = int'(bits) - 1; bit_index >= 0; bit_index--) begin
      int unsigned trial = care & ~(1 << bit_index);
      bit distinct = 1'b1;
      for (int unsigned other = 0; other < rows; other++) begin
        if (other != row && ((other ^ row) & trial) == 0) begin
          distinct = 1'b0;
        end
      end
      if (distinct) begin
        care = trial;
      end
    end
    return care;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned CHOICE = pick_macro();
    localparam int unsigned MD = MACRO_DEPTH[CHOICE];
    localparam int unsigned MW = MACRO_WIDTH[CHOICE];
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MW-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MW-1:0] rdata_row;
    // The pad bits of the last macro column are read but never used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*MW-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROW_W-1:0] row;
    logic [ROWS-1:0] row_enable;
    logic [MAW-1:0] macro_addr;

    // Split the address into row select and macro address
    always_comb begin
      wdata_wide = '0;
      wdata_wide[WIDTH-1:0] = wdata;
      macro_addr = MAW'(addr);
      row = '0;
      if (ROWS > 1) begin
        row = ROW_W'(addr >> MAW);
      end
    end

    // Decode the row enables
    for (genvar r = 0; r < ROWS; r++) begin : g_enable
      localparam logic [ROW_W-1:0] CARE = ROW_W'(row_care(r, ROWS, ROW_W));
      assign row_enable[r] = en && ((row ^ ROW_W'(r)) & CARE) == '0;
    end

    // Select the row of the last read
    if (ROWS > 1) begin : g_read_select
      localparam int unsigned SELECT_COPIES = PORT_STAGE ? COLS : 1;

      // With PORT_STAGE every macro column gets its own copy of the read row,
      // to keep each select bit to one column of read data. The keep stops
      // synthesis from joining the copies.
      (* keep *) logic [SELECT_COPIES-1:0][ROWS-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= {SELECT_COPIES{row_enable}};
        end
      end

      always_comb begin
        for (int c = 0; c < COLS; c++) begin
          rdata_wide[c*MW+:MW] = '0;
          for (int r = 0; r < ROWS; r++) begin
            rdata_wide[c*MW+:MW] |= rdata_row[r][c*MW+:MW] &
                {MW{read_row_q[PORT_STAGE ? c : 0][r]}};
          end
        end
      end
    end else begin : g_single_row
      assign rdata_wide = rdata_row[0];
    end

    assign rdata = rdata_wide[WIDTH-1:0];

    // Drive the port of each macro column
    logic [COLS-1:0][ROWS-1:0] col_ce;
    logic [COLS-1:0] col_we;
    logic [COLS-1:0][MAW-1:0] col_addr;
    logic [COLS-1:0][MW-1:0] col_data;

    for (genvar c = 0; c < COLS; c++) begin : g_port
      if (PORT_STAGE) begin : g_port_stage
        // Register the whole port once per column on the falling edge, beside
        // its macros. The macros still capture at the next rising edge, so
        // reads and writes keep their latency, and the launch half a cycle
        // ahead of the macro needs no hold repair. The keep stops synthesis
        // from joining the equal copies of one RAM back into one register.
        (* keep *) logic [ROWS-1:0] port_ce_q;
        (* keep *) logic port_we_q;
        (* keep *) logic [MAW-1:0] port_addr_q;
        (* keep *) logic [MW-1:0] port_data_q;

        always_ff @(negedge clk) begin
          port_ce_q <= row_enable;
          port_we_q <= we;
          port_addr_q <= macro_addr;
          port_data_q <= wdata_wide[c*MW+:MW];
        end

        assign col_ce[c] = port_ce_q;
        assign col_we[c] = port_we_q;
        assign col_addr[c] = port_addr_q;
        assign col_data[c] = port_data_q;
      end else begin : g_direct
        assign col_ce[c] = row_enable;
        assign col_we[c] = we;
        assign col_addr[c] = macro_addr;
        assign col_data[c] = wdata_wide[c*MW+:MW];
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic ce;
        logic [MW-1:0] wd;
        logic [MW-1:0] rd;
        assign ce = col_ce[c][r];
        assign wd = col_data[c];
        assign rdata_row[r][c*MW+:MW] = rd;
        if (CHOICE == 0) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (CHOICE == 1) begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (CHOICE == 2) begin : g_m
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (CHOICE == 3) begin : g_m
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (CHOICE == 4) begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (CHOICE == 5) begin : g_m
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (col_we[c]),
              .addr_in(col_addr[c]),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

  end

`ifndef SYNTHESIS
  // Address range
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("sol_ram_sp: address %0d past depth %0d", addr, DEPTH);
`endif

endmodule
