// Register block testbench

module sol_regs_tb;
  timeunit 1ns; timeprecision 1ps;

  import sol_pkg::*;

  localparam realtime PERIOD = 2.5ns;
  localparam realtime DRIVE_DELAY = 0.25ns;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned STAT_DEPTH = 4;

  // Register map as documented
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CONFIG = 12'h004;
  localparam logic [11:0] SECTOR_MAX_REG = 12'h008;
  localparam logic [11:0] ARM = 12'h010;
  localparam logic [11:0] IRQ_STATUS = 12'h020;
  localparam logic [11:0] IRQ_ENABLE = 12'h024;
  localparam logic [11:0] SECTORS = 12'h030;
  localparam logic [11:0] OVERRUNS = 12'h034;
  localparam logic [11:0] VERDICTS = 12'h038;
  localparam logic [11:0] STAT_DROPS = 12'h03C;
  localparam logic [11:0] STAT_LEVEL = 12'h040;
  localparam logic [11:0] STAT_INFO = 12'h044;
  localparam logic [11:0] STAT_ERASURES = 12'h048;
  localparam logic [11:0] STAT_SKEW = 12'h04C;
  localparam logic [11:0] STAT_ERR = 12'h050;
  localparam logic [11:0] STAT_SIG = 12'h054;
  localparam logic [11:0] FE_GAIN = 12'h100;
  localparam logic [11:0] SYNC_PATTERN = 12'h140;
  localparam logic [11:0] DET_SECTOR = 12'h160;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_desc_t;

  // Global shadow registers: offset, reset value, writable bits
  localparam int unsigned GLOBAL_REGS = 15;
  reg_desc_t global_regs[GLOBAL_REGS] = '{
      '{12'h100, 32'h0008_0400, 32'h010F_0FFF},
      '{12'h104, 32'h0008_0000, 32'h010F_00FF},
      '{12'h108, 32'h0000_0000, 32'h00FF_00FF},
      '{12'h10C, 32'h0010_00C8, 32'h83FF_03FF},
      '{12'h120, 32'h0001_1111, 32'h0003_FFFF},
      '{12'h124, 32'h0010_2010, 32'h00FF_FFFF},
      '{12'h128, 32'h0100_0505, 32'h0101_0F0F},
      '{12'h12C, 32'h0000_0405, 32'h0000_0F0F},
      '{12'h130, source_reset(), 32'((1 << (2 * NREADERS)) - 1)},
      '{12'h140, 32'h0000_069D, 32'h0000_FFFF},
      '{12'h144, 32'h0000_0002, 32'h0000_0003},
      '{12'h148, 32'h0100_0080, 32'h03FF_03FF},
      '{12'h160, 32'h0000_0800, 32'h0000_FFFF},
      '{12'h164, 32'h0000_0010, 32'h0000_00FF},
      '{12'h168, 32'h0002_0802, 32'h010F_0F0F}
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic pulse = 1'b0;
  sol_set_t bank[2];
  logic start_bank;
  logic stat_valid = 1'b0;
  sol_stat_t stat = '0;
  logic evt_overrun = 1'b0;
  logic evt_sync_fail = 1'b0;
  logic evt_abort = 1'b0;
  logic evt_cut = 1'b0;
  logic evt_mismatch = 1'b0;
  logic [NTRACKS-1:0] verdict = '0;
  logic [NTRACKS-1:0] eq_target_valid = '0;
  logic [NTRACKS-1:0][MEM-1:0][GPR_COEF_W-1:0] eq_target = '0;
  logic skew_clear;
  logic skew_load;
  logic [NREADERS-1:0][SKEW_W-1:0] skew_value;
  logic [NREADERS-1:0][SKEW_W-1:0] skew_stored = '0;
  logic [NREADERS-1:0] skew_valid = '0;
  logic irq;

  int passed = 0;
  int failed = 0;

  sol_regs u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pprot(pprot),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .pulse(pulse),
      .bank(bank),
      .start_bank(start_bank),
      .stat_valid(stat_valid),
      .stat(stat),
      .evt_overrun(evt_overrun),
      .evt_sync_fail(evt_sync_fail),
      .evt_abort(evt_abort),
      .evt_cut(evt_cut),
      .evt_mismatch(evt_mismatch),
      .verdict(verdict),
      .eq_target_valid(eq_target_valid),
      .eq_target(eq_target),
      .skew_clear(skew_clear),
      .skew_load(skew_load),
      .skew_value(skew_value),
      .skew_stored(skew_stored),
      .skew_valid(skew_valid),
      .irq(irq)
  );

  always #(PERIOD / 2) clk = !clk;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "watchdog expired");
  end

  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: got %08h, want %08h", what, got, want);
    end
  endtask

  // Drive one APB transfer, with an optional sector pulse in its access phase
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input logic with_pulse, output logic [31:0] rdata,
                     output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
    pulse   = with_pulse;
    @(negedge clk);
    while (pready !== 1'b1) @(negedge clk);
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pulse = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, strb, 1'b0, unused, err);
    check($sformatf("write %03h error", addr), 32'(err), 0);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, 4'h0, 1'b0, data, err);
    check($sformatf("read %03h error", addr), 32'(err), 0);
  endtask

  task automatic expect_reg(input string what, input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    read_reg(addr, data);
    check(what, data, want);
  endtask

  task automatic sector_pulse();
    @(posedge clk);
    #(DRIVE_DELAY);
    pulse = 1'b1;
    @(posedge clk);
    #(DRIVE_DELAY);
    pulse = 1'b0;
  endtask

  function automatic logic [11:0] track_base(int t);
    return 12'(12'h400 + 12'h200 * t);
  endfunction

  // Reader layout of the specification: the reader nearest each track centre
  function automatic int centre_reader(int t);
    if (NTRACKS == 1) return (NREADERS == 2) ? 0 : 1;
    if (NREADERS == NTRACKS) return t;
    if (t == 0) return 0;
    return (t == NTRACKS - 1) ? NREADERS - 1 : 1;
  endfunction

  // Readers whose erasure flags mark each track
  function automatic logic [31:0] readers_reset(int t);
    case ({4'(NREADERS), 4'(NTRACKS)})
      8'h21, 8'h31, 8'h41: return 32'((1 << NREADERS) - 1);
      8'h32: return (t == 0) ? 32'h3 : 32'h6;
      8'h42: return (t == 0) ? 32'h7 : 32'hE;
      8'h43: return (t == 0) ? 32'h3 : (t == 1) ? 32'h6 : 32'hC;
      default: return 32'(1 << t);
    endcase
  endfunction

  // Timing sources: inner readers of a head with more readers than tracks follow an outer one
  function automatic logic [31:0] source_reset();
    logic [31:0] value;
    value = '0;
    for (int r = 0; r < NREADERS; r++) begin
      if (NTRACKS > 1 && NREADERS > NTRACKS && r > 0 && r < NREADERS - 1)
        value[2*r+:2] = (2 * r < NREADERS) ? 2'd0 : 2'(NREADERS - 1);
      else value[2*r+:2] = 2'(r);
    end
    return value;
  endfunction

  function automatic logic [31:0] eq_tap_reset(int t, int r, int k);
    return (r == centre_reader(t) && k == 4) ? 32'h100 : 32'h0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // Check identity and every reset value
  task automatic test_reset_values();
    logic [31:0] config_word;
    $display("test: reset values");
    config_word = {12'h0, 4'(LLRW), 4'(NWINDOWS), 4'(MEM), 4'(NTRACKS), 4'(NREADERS)};
    expect_reg("ID", ID, 32'h534F_0100);
    expect_reg("CONFIG", CONFIG, config_word);
    expect_reg("SECTOR_MAX", SECTOR_MAX_REG, 32'(SECTOR_MAX));
    expect_reg("ARM", ARM, 0);
    for (int i = 0; i < GLOBAL_REGS; i++) begin
      expect_reg($sformatf("reset %03h", global_regs[i].addr), global_regs[i].addr,
                 global_regs[i].reset);
    end
    for (int t = 0; t < NTRACKS; t++) begin
      for (int r = 0; r < NREADERS; r++) begin
        for (int k = 0; k < EQ_TAPS; k++) begin
          expect_reg($sformatf("reset EQ_TAP t%0d r%0d k%0d", t, r, k), track_base(t
                     ) + 12'(64 * r + 4 * k), eq_tap_reset(t, r, k));
        end
      end
      for (int m = 0; m < MEM; m++) begin
        expect_reg($sformatf("reset EQ_TARGET t%0d m%0d", t, m), track_base(t) + 12'(256 + 4 * m),
                   (m == 0) ? 32'h20 : (m == 1) ? 32'h10 : 32'h0);
      end
      expect_reg("reset EQ_CTRL", track_base(t) + 12'h120, 32'h808);
      expect_reg("reset EQ_READERS", track_base(t) + 12'h124, readers_reset(t));
      for (int m = 0; m < MEM; m++) begin
        expect_reg($sformatf("reset EQ_TARGET_LAST t%0d m%0d", t, m), track_base(t) + 12'(16'h110 + 4 * m),
                   0);
      end
      expect_reg("reset ITI_TAP", track_base(t) + 12'h164, 32'h0);
      expect_reg("reset ITI_CTRL", track_base(t) + 12'h180, 32'hA);
    end
    check("bank 0 gain", 32'(bank[0].fe.gain), 32'h400);
    check("bank 1 sector bits", 32'(bank[1].det.sector_bits), 32'd2048);
    check("bank 0 sync open", 32'(bank[0].sync.open), 32'd128);
    check("start bank", 32'(start_bank), 0);
  endtask

  // Write every shadow register with each byte strobe alone
  task automatic test_strobes();
    logic [31:0] want;
    $display("test: byte strobes");
    for (int i = 0; i < GLOBAL_REGS; i++) begin
      want = global_regs[i].reset;
      for (int b = 0; b < 4; b++) begin
        logic [ 3:0] strb;
        logic [31:0] data;
        strb = 4'(1 << b);
        data = 32'hA5C3_96F0 ^ (32'h1111_1111 * (i + b));
        write_reg(global_regs[i].addr, data, strb);
        want = ((want & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & global_regs[i].mask;
        expect_reg($sformatf("strobe %0d at %03h", b, global_regs[i].addr), global_regs[i].addr,
                   want);
      end
      write_reg(global_regs[i].addr, 32'hFFFF_FFFF, 4'h0);
      expect_reg($sformatf("no strobe at %03h", global_regs[i].addr), global_regs[i].addr, want);
    end
    for (int t = 0; t < NTRACKS; t++) begin
      write_reg(track_base(t) + 12'h004, 32'hFFFF_FFFF, 4'h2);
      expect_reg("EQ_TAP upper byte", track_base(t) + 12'h004, 32'h300);
      write_reg(track_base(t) + 12'h120, 32'hFFFF_FFFF, 4'h4);
      expect_reg("EQ_CTRL byte 2", track_base(t) + 12'h120, 32'h0003_0808);
      write_reg(track_base(t) + 12'h170, 32'h0000_00C3);
      expect_reg("ITI_TAP n1 k4", track_base(t) + 12'h170, 32'hC3);
      write_reg(track_base(t) + 12'h180, 32'hFFFF_FFFF);
      expect_reg("ITI_CTRL", track_base(t) + 12'h180, 32'h0101_000F);
    end
  endtask

  // Check the error response on undefined addresses
  task automatic test_errors();
    logic [11:0] bad[$];
    logic [31:0] data;
    logic [31:0] gain_before;
    logic err;
    $display("test: undefined addresses");
    read_reg(FE_GAIN, gain_before);
    bad = '{
        12'h00C,
        12'h014,
        12'h028,
        12'h058,
        12'h0FC,
        12'h118,
        12'h134,
        12'h16C,
        12'h200,
        12'h3FC,
        12'hA00,
        12'hFFC
    };
    for (int t = 0; t < NTRACKS; t++) begin
      bad.push_back(track_base(t) + 12'h028);
      bad.push_back(track_base(t) + 12'h128);
      bad.push_back(track_base(t) + 12'h154);
      bad.push_back(track_base(t) + 12'h184);
      if (NREADERS < 4) bad.push_back(track_base(t) + 12'(64 * NREADERS));
      if (MEM < 4) bad.push_back(track_base(t) + 12'(256 + 4 * MEM));
    end
    if (NTRACKS < 3) bad.push_back(track_base(NTRACKS));
    foreach (bad[i]) begin
      apb(1'b0, bad[i], '0, 4'h0, 1'b0, data, err);
      check($sformatf("read error at %03h", bad[i]), 32'(err), 1);
      check($sformatf("read data at %03h", bad[i]), data, 0);
      apb(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, 1'b0, data, err);
      check($sformatf("write error at %03h", bad[i]), 32'(err), 1);
    end

    // Leave read-only registers unchanged and without error
    apb(1'b1, ID, 32'h0, 4'hF, 1'b0, data, err);
    check("read-only write error", 32'(err), 0);
    expect_reg("ID after write", ID, 32'h534F_0100);
    apb(1'b1, SECTORS, 32'hFFFF, 4'hF, 1'b0, data, err);
    check("counter write error", 32'(err), 0);
    expect_reg("SECTORS after write", SECTORS, 0);
    expect_reg("FE_GAIN untouched", FE_GAIN, gain_before);
  endtask

  // Check the copy into the banks at the sector pulse
  task automatic test_banks();
    logic [31:0] data;
    logic err;
    logic [11:0] tap;
    $display("test: setting banks");
    tap = track_base(NTRACKS - 1) + 12'(64 * (NREADERS - 1) + 4 * 9);
    write_reg(FE_GAIN, 32'h0000_0123);
    write_reg(tap, 32'h0000_02AB);
    write_reg(DET_SECTOR, 32'h0000_1000);

    // Copy nothing without the arm bit
    sector_pulse();
    check("no arm: bank 0 gain", 32'(bank[0].fe.gain), 32'h400);
    check("no arm: bank 1 gain", 32'(bank[1].fe.gain), 32'h400);
    expect_reg("no arm: ARM", ARM, 0);

    // Copy into bank 1 when armed
    write_reg(ARM, 1);
    expect_reg("armed", ARM, 1);
    @(posedge clk);
    #(DRIVE_DELAY);
    pulse = 1'b1;
    #(DRIVE_DELAY);
    check("armed: start bank", 32'(start_bank), 1);
    @(posedge clk);
    #(DRIVE_DELAY);
    pulse = 1'b0;
    check("armed: bank 1 gain", 32'(bank[1].fe.gain), 32'h123);
    check("armed: bank 1 tap", 32'(bank[1].eq[NTRACKS-1].taps[NREADERS-1][9]), 32'h2AB);
    check("armed: bank 1 sector", 32'(bank[1].det.sector_bits), 32'h1000);
    check("armed: bank 0 gain", 32'(bank[0].fe.gain), 32'h400);
    check("armed: start bank after", 32'(start_bank), 1);
    expect_reg("armed: ARM cleared, bank 1", ARM, 32'h100);

    // Keep the active bank on an unarmed pulse
    sector_pulse();
    check("unarmed: bank 1 kept", 32'(bank[1].fe.gain), 32'h123);
    expect_reg("unarmed: bank", ARM, 32'h100);

    // Arm in the pulse clock while clear: no copy, armed after
    write_reg(FE_GAIN, 32'h0000_0456);
    apb(1'b1, ARM, 32'h1, 4'h1, 1'b1, data, err);
    check("arm at pulse: bank 0 kept", 32'(bank[0].fe.gain), 32'h400);
    check("arm at pulse: bank 1 kept", 32'(bank[1].fe.gain), 32'h123);
    expect_reg("arm at pulse: ARM set", ARM, 32'h101);

    // Shadow write in the pulse clock is not copied
    apb(1'b1, FE_GAIN, 32'h0000_0789, 4'hF, 1'b1, data, err);
    check("write at pulse: bank 0 gets old", 32'(bank[0].fe.gain), 32'h456);
    expect_reg("write at pulse: ARM cleared, bank 0", ARM, 32'h000);
    expect_reg("write at pulse: shadow", FE_GAIN, 32'h0000_0789);

    // Arm while set in the pulse clock: copy and stay armed
    write_reg(ARM, 1);
    apb(1'b1, ARM, 32'h1, 4'h1, 1'b1, data, err);
    check("rearm at pulse: bank 1 copied", 32'(bank[1].fe.gain), 32'h789);
    expect_reg("rearm at pulse: still armed", ARM, 32'h101);

    // Disarm in the pulse clock does not stop the copy
    write_reg(FE_GAIN, 32'h0000_0abc);
    apb(1'b1, ARM, 32'h0, 4'h1, 1'b1, data, err);
    check("disarm at pulse: bank 0 copied", 32'(bank[0].fe.gain), 32'habc);
    expect_reg("disarm at pulse: ARM clear", ARM, 32'h000);
  endtask

  task automatic pulse_events(input logic [6:0] which);
    @(posedge clk);
    #(DRIVE_DELAY);
    stat_valid = which[0];
    evt_overrun = which[2];
    evt_sync_fail = which[3];
    evt_abort = which[4];
    evt_cut = which[5];
    evt_mismatch = which[6];
    @(posedge clk);
    #(DRIVE_DELAY);
    stat_valid = 1'b0;
    evt_overrun = 1'b0;
    evt_sync_fail = 1'b0;
    evt_abort = 1'b0;
    evt_cut = 1'b0;
    evt_mismatch = 1'b0;
  endtask

  // Check status, enable, W1C and the interrupt line
  task automatic test_interrupts();
    logic [31:0] data;
    logic err;
    $display("test: interrupts");
    expect_reg("status clear", IRQ_STATUS, 0);
    pulse_events(7'b1111100);
    expect_reg("status set", IRQ_STATUS, 32'h7C);
    check("irq disabled", 32'(irq), 0);
    write_reg(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg("enable", IRQ_ENABLE, 32'h7F);
    check("irq enabled", 32'(irq), 1);
    write_reg(IRQ_STATUS, 32'h0000_0014);
    expect_reg("w1c two bits", IRQ_STATUS, 32'h68);
    write_reg(IRQ_STATUS, 32'h0000_0068, 4'h0);
    expect_reg("w1c no strobe", IRQ_STATUS, 32'h68);
    write_reg(IRQ_STATUS, 32'h0000_0000);
    expect_reg("w1c zeros", IRQ_STATUS, 32'h68);

    // Event wins over a clear in the same clock
    fork
      apb(1'b1, IRQ_STATUS, 32'h0000_0020, 4'hF, 1'b0, data, err);
      pulse_events(7'b0100000);
    join
    expect_reg("event beats clear", IRQ_STATUS, 32'h68);
    write_reg(IRQ_STATUS, 32'h0000_007F);
    expect_reg("all cleared", IRQ_STATUS, 0);
    check("irq low", 32'(irq), 0);
    write_reg(IRQ_ENABLE, 0);
  endtask

  function automatic sol_stat_t make_record(int i);
    sol_stat_t s;
    s = '0;
    s.tag = 8'(8'h40 + i);
    s.flags = 8'(1 << (i % 5));
    s.passes = PASS_W'(i + 1);
    s.erasures = POS_W'(100 * i + 7);
    for (int r = 0; r < NREADERS; r++) s.skew[r] = SKEW_W'(r * 3 - i);
    s.err_energy = 32'h1000_0000 + 32'(i);
    s.sig_energy = 32'h2000_0000 + 32'(i);
    return s;
  endfunction

  task automatic push_record(input sol_stat_t s);
    @(posedge clk);
    #(DRIVE_DELAY);
    stat_valid = 1'b1;
    stat = s;
    @(posedge clk);
    #(DRIVE_DELAY);
    stat_valid = 1'b0;
  endtask

  task automatic expect_record(input string what, input sol_stat_t s);
    logic [31:0] skew_word;
    skew_word = '0;
    for (int r = 0; r < NREADERS; r++) skew_word[8*r+:8] = s.skew[r];
    expect_reg({what, " info"}, STAT_INFO, {12'h0, 4'(s.passes), s.flags, s.tag});
    expect_reg({what, " erasures"}, STAT_ERASURES, 32'(s.erasures));
    expect_reg({what, " skew"}, STAT_SKEW, skew_word);
    expect_reg({what, " err"}, STAT_ERR, s.err_energy);
    expect_reg({what, " sig"}, STAT_SIG, s.sig_energy);
  endtask

  // Pop the queue head with a read of its last word while a record is pushed in the same clock
  task automatic pop_while_pushing(input sol_stat_t s, output logic [31:0] data);
    logic err;
    fork
      apb(1'b0, STAT_SIG, '0, 4'h0, 1'b0, data, err);
      push_record(s);
    join
  endtask

  // Check the statistics queue and the counters
  task automatic test_statistics();
    logic [31:0] data;
    $display("test: statistics queue");
    write_reg(IRQ_ENABLE, 32'h2);
    expect_reg("empty level", STAT_LEVEL, 0);
    expect_reg("empty sig", STAT_SIG, 0);
    check("no irq when empty", 32'(irq), 0);
    for (int i = 0; i < 5; i++) push_record(make_record(i));
    expect_reg("full level", STAT_LEVEL, STAT_DEPTH);
    expect_reg("one dropped", STAT_DROPS, 1);
    check("irq on queue", 32'(irq), 1);
    expect_reg("stat bit", IRQ_STATUS, 32'h3);
    write_reg(IRQ_STATUS, 32'h2);
    expect_reg("stat bit ignores w1c", IRQ_STATUS, 32'h3);

    // Reading the other words pops nothing
    expect_reg("peek info", STAT_INFO, {12'h0, 4'(1), 8'h01, 8'h40});
    expect_reg("peek keeps level", STAT_LEVEL, STAT_DEPTH);
    expect_record("record 0", make_record(0));
    expect_reg("level after pop", STAT_LEVEL, STAT_DEPTH - 1);

    // Push and pop in one clock on a queue with room
    pop_while_pushing(make_record(7), data);
    check("pop with push data", data, make_record(1).sig_energy);
    expect_reg("push and pop level", STAT_LEVEL, STAT_DEPTH - 1);

    // A push into a full queue is dropped even with a pop
    push_record(make_record(8));
    expect_reg("refilled", STAT_LEVEL, STAT_DEPTH);
    pop_while_pushing(make_record(9), data);
    expect_reg("full push dropped", STAT_DROPS, 2);
    expect_reg("level after drop", STAT_LEVEL, STAT_DEPTH - 1);
    expect_record("record 3", make_record(3));
    expect_record("record 7", make_record(7));
    expect_record("record 8", make_record(8));
    expect_reg("drained", STAT_LEVEL, 0);
    check("irq after drain", 32'(irq), 0);
    expect_reg("empty info", STAT_INFO, 0);

    // Count sectors, overruns and verdicts
    expect_reg("sectors", SECTORS, 8);
    expect_reg("overruns", OVERRUNS, 1);
    @(posedge clk);
    #(DRIVE_DELAY);
    verdict = '1;
    evt_overrun = 1'b1;
    @(posedge clk);
    #(DRIVE_DELAY);
    verdict = '0;
    evt_overrun = 1'b0;
    expect_reg("verdicts", VERDICTS, NTRACKS);
    expect_reg("overruns again", OVERRUNS, 2);
    write_reg(IRQ_STATUS, 32'h7F);
    write_reg(IRQ_ENABLE, 0);
  endtask

  // Reset in mid-traffic and access in the first clock after it
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    logic err;
    $display("test: reset under traffic");
    write_reg(FE_GAIN, 32'h0000_0777);
    write_reg(ARM, 1);
    push_record(make_record(2));
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = SYNC_PATTERN;
    pwdata = 32'h1234;
    pstrb = 4'hF;
    stat_valid = 1'b1;
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    @(posedge clk);
    penable = 1'b1;
    pulse   = 1'b1;
    @(posedge clk);
    #(DRIVE_DELAY);
    check("irq low in reset", 32'(irq), 0);
    check("pready low in reset", 32'(pready), 0);
    check("pslverr low in reset", 32'(pslverr), 0);
    check("no copy in reset", 32'(bank[1].fe.gain), 32'h400);
    psel = 1'b0;
    penable = 1'b0;
    pulse = 1'b0;
    stat_valid = 1'b0;

    // Release reset on a falling edge and write in the first clock
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b1;
    paddr = DET_SECTOR;
    pwdata = 32'h0000_0400;
    #(DRIVE_DELAY);
    check("pready low before the first edge", 32'(pready), 0);
    @(posedge clk);
    #(DRIVE_DELAY);
    check("pready high after the first edge", 32'(pready), 1);
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    expect_reg("first-clock write", DET_SECTOR, 32'h400);
    expect_reg("pattern reset", SYNC_PATTERN, 32'h069D);
    expect_reg("gain reset", FE_GAIN, 32'h0008_0400);
    expect_reg("arm reset", ARM, 0);
    expect_reg("queue reset", STAT_LEVEL, 0);
    expect_reg("counter reset", SECTORS, 0);
    apb(1'b0, ID, '0, 4'h0, 1'b0, data, err);
    check("ID after reset", data, 32'h534F_0100);
  endtask

  // Hold a read through reset, asserted in its setup or its access phase, and check what it returns
  task automatic hold_read_in_reset(input string what, input logic [11:0] addr, input logic [31:0] want,
                                    input bit in_setup);
    int waits;

    // Start the read and assert reset in the chosen phase
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = 4'h0;
    if (in_setup) begin
      #(DRIVE_DELAY);
      rst_n = 1'b0;
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
    if (!in_setup) begin
      #(DRIVE_DELAY);
      rst_n = 1'b0;
    end
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    check({what, ": pready low in reset"}, 32'(pready), 0);
    check({what, ": prdata low in reset"}, prdata, 0);

    // Release reset with the access held and count its wait states
    @(negedge clk);
    rst_n = 1'b1;
    waits = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waits < 8) begin
      waits++;
      @(negedge clk);
    end
    check({what, ": one wait state after reset"}, 32'(waits), 0);
    check({what, ": value after reset"}, prdata, want);
    check({what, ": no error"}, 32'(pslverr), 0);
    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    check({what, ": prdata low after the access"}, prdata, 0);
  endtask

  // Read across reset, which returns the register's value after reset
  task automatic test_read_across_reset();
    $display("test: read held across reset");
    write_reg(FE_GAIN, 32'h0000_0777);
    expect_reg("gain before reset", FE_GAIN, 32'h0000_0777);
    hold_read_in_reset("gain, reset in access phase", FE_GAIN, 32'h0008_0400, 1'b0);

    push_record(make_record(1));
    push_record(make_record(2));
    expect_reg("sectors before reset", SECTORS, 2);
    hold_read_in_reset("sectors, reset in setup phase", SECTORS, 0, 1'b1);

    push_record(make_record(1));
    expect_reg("record before reset", STAT_INFO, 32'h0002_0241);
    hold_read_in_reset("record, reset in access phase", STAT_INFO, 0, 1'b0);
    expect_reg("queue empty after reset", STAT_LEVEL, 0);
    expect_reg("no count after reset", SECTORS, 0);
  endtask

  // Capture each equalizer's last target and pulse the stored-skew clear
  task automatic test_target_and_skew_clear();
    int pulses;
    $display("test: last target and stored-skew clear");
    for (int t = 0; t < NTRACKS; t++) begin
      write_reg(track_base(t) + 12'h124, 32'hFFFF_FFFF);
      expect_reg("EQ_READERS written", track_base(t) + 12'h124, 32'((1 << NREADERS) - 1));
      check("EQ_READERS in bank", 32'(bank[0].eq[t].readers), readers_reset(t));
      @(posedge clk);
      #(DRIVE_DELAY);
      for (int m = 0; m < MEM; m++) eq_target[t][m] = GPR_COEF_W'(8'h31 + 16 * t + m);
      eq_target_valid[t] = 1'b1;
      @(posedge clk);
      #(DRIVE_DELAY);
      eq_target_valid[t] = 1'b0;
      eq_target[t] = '0;
      for (int m = 0; m < MEM; m++) begin
        expect_reg($sformatf("EQ_TARGET_LAST t%0d m%0d", t, m), track_base(t) + 12'(16'h110 + 4 * m),
                   32'(8'h31 + 16 * t + m));
      end
      write_reg(track_base(t) + 12'h110, 32'hFF);
      expect_reg("EQ_TARGET_LAST read only", track_base(t) + 12'h110, 32'(8'h31 + 16 * t));
    end

    // Count clear pulses over a write of zero and a write of one
    pulses = 0;
    fork
      begin
        repeat (40) begin
          @(posedge clk);
          if (skew_clear) pulses++;
        end
      end
      begin
        write_reg(12'h14C, 32'h0);
        write_reg(12'h14C, 32'h1, 4'h2);
        write_reg(12'h14C, 32'h1);
      end
    join
    check("stored-skew clear pulses", 32'(pulses), 1);
    expect_reg("SYNC_SKEW_CLEAR reads zero", 12'h14C, 0);
  endtask

  // Pack per-reader bytes as SYNC_SKEW shows them, with 0 above the build's readers
  function automatic logic [31:0] skew_word(input logic [NREADERS-1:0][SKEW_W-1:0] skews);
    logic [31:0] word = '0;
    for (int r = 0; r < NREADERS; r++) word[8*r+:8] = skews[r];
    return word;
  endfunction

  // Read back the stored skews and their valid bits, and load new skews
  task automatic test_stored_skews();
    logic [NREADERS-1:0][SKEW_W-1:0] stored;
    logic [NREADERS-1:0][SKEW_W-1:0] loaded[$];
    int loads;
    int load_clock;
    int access_clock;
    int clock;
    $display("test: stored skews");
    expect_reg("SYNC_SKEW after reset", 12'h150, 0);
    expect_reg("SYNC_SKEW_VALID after reset", 12'h154, 0);

    // Read back what the sync unit stores
    for (int r = 0; r < NREADERS; r++) stored[r] = SKEW_W'(r == 0 ? 0 : 8'hC3 - 8'(37 * r));
    @(posedge clk);
    #(DRIVE_DELAY);
    skew_stored = stored;
    skew_valid = NREADERS'('b1010);
    expect_reg("SYNC_SKEW reads the stored skews", 12'h150, skew_word(stored));
    expect_reg("SYNC_SKEW_VALID reads the valid bits", 12'h154, 32'(NREADERS'('b1010)));
    write_reg(12'h154, 32'hFFFF_FFFF);
    expect_reg("SYNC_SKEW_VALID read only", 12'h154, 32'(NREADERS'('b1010)));

    // Take every load pulse with its value and clock
    loads = 0;
    clock = 0;
    load_clock = -1;
    access_clock = -1;
    fork
      begin
        repeat (60) begin
          @(posedge clk);
          clock++;
          if (skew_load) begin
            loads++;
            loaded.push_back(skew_value);
            load_clock = clock;
          end
          if (psel && penable && pwrite && paddr == 12'h150) access_clock = clock;
        end
      end
      begin
        write_reg(12'h150, 32'h11_22_33_44);
        write_reg(12'h154, 32'h0);
        write_reg(12'h14C, 32'h1);
        write_reg(12'h150, 32'h55_66_77_88, 4'b0010);
      end
    join
    check("SYNC_SKEW writes load twice", 32'(loads), 2);
    check("load in the clock that ends the access", 32'(load_clock), 32'(access_clock));
    for (int r = 0; r < NREADERS && loaded.size() == 2; r++) begin
      check($sformatf("full write loads reader %0d", r), 32'(loaded[0][r]), 32'(8'(32'h11_22_33_44 >> (8 * r))));
      check($sformatf("byte write loads reader %0d", r), 32'(loaded[1][r]),
            r == 1 ? 32'h77 : 32'(stored[r]));
    end
    check("no load after the writes", 32'(skew_load), 0);
    skew_stored = '0;
    skew_valid = '0;
  endtask

  initial begin
    $display("sol_regs_tb: READERS %0d TRACKS %0d ISI_MEM %0d", NREADERS, NTRACKS, MEM);
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    check("pslverr in reset", 32'(pslverr), 0);
    check("irq in reset", 32'(irq), 0);
    rst_n = 1'b1;
    @(posedge clk);
    test_reset_values();
    test_strobes();
    test_errors();
    test_banks();
    test_interrupts();
    test_statistics();
    test_reset_in_traffic();
    test_read_across_reset();
    test_target_and_skew_clear();
    test_stored_skews();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sol_regs_tb failed");
    $finish;
  end

endmodule
