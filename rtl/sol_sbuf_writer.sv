// Sector buffer writer port

module sol_sbuf_writer
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type wr_req_t = sol_wr_req_t,
    parameter int unsigned AW = 8,
    parameter int unsigned BANK_W = 3
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  wr_req_t                          wr,
    input  sol_fill_t                        fill,
    output logic                             write,
    output logic      [  SLOT_W-1:0]         slot,
    output logic      [  BANK_W-1:0]         bank,
    output logic      [      AW-1:0]         addr,
    output logic      [WORD_POS-1:0][EQ_W:0] word
);

  localparam int unsigned NWIN = CFG.WINDOWS;
  localparam int unsigned GROUPS = WORD_POS / LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  wr_req_t wr_q;
  logic active, live, take;
  logic [SLOT_W-1:0] slot_q;
  logic [GROUP_W-1:0] group_q, group;
  logic [BANK_W-1:0] bank_q;
  logic [AW-1:0] addr_q;
  logic [WORD_POS-1:0][EQ_W:0] gather;

  // Delay the stream by one clock to line up with the slot from the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= '0;
    end else begin
      wr_q <= wr;
    end
  end

  always_comb begin
    live  = active;
    slot  = slot_q;
    group = group_q;
    bank  = bank_q;
    addr  = addr_q;
    if (wr_q.valid && wr_q.first) begin
      live  = fill.valid;
      slot  = fill.slot;
      group = '0;
      bank  = '0;
      addr  = '0;
    end
    take  = wr_q.valid && live && !wr_q.aborted;
    write = take && (32'(group) == GROUPS - 1);

    // Merge the last four positions into the gathered word
    word  = gather;
    for (int i = 0; i < LANES; i++) begin
      word[(GROUPS-1)*LANES+i] = {wr_q.erase[i], wr_q.z[i]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= 1'b0;
      slot_q  <= '0;
      group_q <= '0;
      bank_q  <= '0;
      addr_q  <= '0;
    end else begin
      slot_q <= slot;
      if (wr_q.aborted || (wr_q.valid && wr_q.last)) begin
        active <= 1'b0;
      end else if (wr_q.valid && wr_q.first) begin
        active <= fill.valid;
      end

      // Step to the next word, and to the next bank after word 2*S-1
      if (take) begin
        group_q <= group + 1'b1;
        bank_q  <= bank;
        addr_q  <= addr;
        if (write) begin
          if (32'(addr) == 2 * 32'(fill.seg) - 1) begin
            addr_q <= '0;
            if (32'(bank) < NWIN - 1) begin
              bank_q <= bank + 1'b1;
            end
          end else begin
            addr_q <= addr + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int i = 0; i < LANES; i++) begin
        gather[LANES*group+i] <= {wr_q.erase[i], wr_q.z[i]};
      end
    end
  end

endmodule
