// Sector buffer verdict port

module sol_sbuf_ext
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type ext_wr_t = sol_ext_wr_t,
    parameter int unsigned AW = 8,
    parameter int unsigned BANK_W = 3
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  ext_wr_t                                       ext_wr,
    input  sol_geom_t       [   SLOTS-1:0]                geom,
    input  sol_slot_state_e [   SLOTS-1:0]                slot_state,
    output logic                                          write,
    output logic            [  SLOT_W-1:0]                slot,
    output logic            [  BANK_W-1:0]                bank,
    output logic            [      AW-1:0]                addr,
    output logic            [WORD_POS-1:0][CFG.LLR_W-1:0] word,
    output logic            [   SLOTS-1:0]                dec_valid
);

  localparam int unsigned NWIN = CFG.WINDOWS;
  localparam int unsigned LLR = CFG.LLR_W;
  localparam int unsigned HALF_POS = WORD_POS / 2;
  localparam int unsigned BEAT_IDX_W = POS_W - 3;

  logic [BEAT_IDX_W-1:0] beat, beats;
  logic [BANK_W-1:0] next_bank;
  logic [AW-1:0] next_addr;
  logic [HALF_POS-1:0][LLR-1:0] gather;
  logic open, keep, pending;
  logic [SLOTS-1:0] dec_set, slot_open;
  sol_slot_state_e [SLOTS-1:0] state_q;

  // Take beats only for a slot that has sent its round, and drop beats past the sector
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_open[s] = (slot_state[s] inside {SLOT_SEND, SLOT_WAIT});
    end
    beats = BEAT_IDX_W'(geom[ext_wr.slot].bits >> 3);
    open  = ext_wr.valid && slot_open[ext_wr.slot];
    keep  = open && (beat < beats);
    write = pending && slot_open[slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
      next_bank <= '0;
      next_addr <= '0;
      pending <= 1'b0;
      slot <= '0;
      bank <= '0;
      addr <= '0;
      dec_set <= '0;
    end else begin
      pending <= 1'b0;
      dec_set <= '0;

      // Write each pair of beats as one word
      if (keep && beat[0]) begin
        pending <= 1'b1;
        slot <= ext_wr.slot;
        bank <= next_bank;
        addr <= next_addr;
        if (32'(next_addr) == 2 * 32'(geom[ext_wr.slot].seg) - 1) begin
          next_addr <= '0;
          if (32'(next_bank) < NWIN - 1) begin
            next_bank <= next_bank + 1'b1;
          end
        end else begin
          next_addr <= next_addr + 1'b1;
        end
      end

      // Count beats, and mark a full-length verdict at its last beat
      if (ext_wr.valid) begin
        if (ext_wr.last) begin
          beat <= '0;
          next_bank <= '0;
          next_addr <= '0;
          if (open && beat == beats - 1'b1) begin
            dec_set[ext_wr.slot] <= 1'b1;
          end
        end else begin
          beat <= beat + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      if (!beat[0]) begin
        gather <= ext_wr.data;
      end else begin
        word <= {ext_wr.data, gather};
      end
    end
  end

  // Clear a valid bit when its slot enters FILL or SEND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid <= '0;
      state_q   <= {SLOTS{SLOT_FREE}};
    end else begin
      state_q <= slot_state;
      for (int s = 0; s < SLOTS; s++) begin
        if (dec_set[s]) begin
          dec_valid[s] <= 1'b1;
        end
        if (slot_state[s] != state_q[s] &&
            (slot_state[s] == SLOT_FILL || slot_state[s] == SLOT_SEND)) begin
          dec_valid[s] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> slot_state[slot] inside {SLOT_SEND, SLOT_WAIT})
  else $error("sol_sbuf_ext: decoder plane write to slot %0d outside SEND or WAIT", slot);
`endif

endmodule
