// Sector buffer output port

module sol_sbuf_out
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type out_req_t = sol_out_req_t,
    parameter type out_rsp_t = sol_out_rsp_t,
    parameter int unsigned AW = 8,
    parameter int unsigned BANK_W = 3
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    input  out_req_t                                                               out_req,
    output out_rsp_t                                                               out_rsp,
    input  sol_geom_t [ SLOTS-1:0]                                                 geom,
    output logic                                                                   read,
    output logic      [SLOT_W-1:0]                                                 slot,
    output logic      [BANK_W-1:0]                                                 bank,
    output logic      [    AW-1:0]                                                 addr,
    input  logic      [ SLOTS-1:0][CFG.WINDOWS-1:0][WORD_POS-1:0][2*CFG.LLR_W-1:0] rdata
);

  localparam int unsigned NWIN = CFG.WINDOWS;
  localparam int unsigned LLR = CFG.LLR_W;
  localparam int unsigned HALF_POS = WORD_POS / 2;
  localparam int unsigned BEAT_IDX_W = POS_W - 3;

  logic [SLOTS-1:0][NWIN-1:0][BEAT_IDX_W-1:0] seg_start;
  logic [NWIN-1:0][BEAT_IDX_W-1:0] bank_offset;
  logic [BANK_W-1:0] req_bank;
  logic [BEAT_IDX_W-1:0] req_offset;
  logic read_half, rsp_valid, rsp_half;
  logic [SLOT_W-1:0] rsp_slot;
  logic [BANK_W-1:0] rsp_bank;
  logic [WORD_POS-1:0][2*LLR-1:0] word;
  logic [HALF_POS-1:0][2*LLR-1:0] half;

  // Segment starts in beats, four beats per sub-block
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < NWIN; w++) begin
        seg_start[s][w] <= BEAT_IDX_W'(4 * w * 32'(geom[s].seg));
      end
    end
  end

  // Find the bank and word offset of the requested beat.
  // The offset is registered with the request, because the RAM's falling-edge
  // column registers leave half a clock for the address and its row decode.
  always_comb begin
    req_bank = '0;
    for (int w = 0; w < NWIN; w++) begin
      bank_offset[w] = out_req.beat - seg_start[out_req.slot][w];
      if (w > 0 && out_req.beat >= seg_start[out_req.slot][w]) begin
        req_bank = BANK_W'(w);
      end
    end
    req_offset = bank_offset[req_bank];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read      <= 1'b0;
      rsp_valid <= 1'b0;
      slot      <= '0;
      bank      <= '0;
      addr      <= '0;
      read_half <= 1'b0;
      rsp_slot  <= '0;
      rsp_bank  <= '0;
      rsp_half  <= 1'b0;
    end else begin
      read <= out_req.valid;
      rsp_valid <= read;
      if (out_req.valid) begin
        slot      <= out_req.slot;
        bank      <= req_bank;
        addr      <= AW'(req_offset >> 1);
        read_half <= req_offset[0];
      end
      if (read) begin
        rsp_slot <= slot;
        rsp_bank <= bank;
        rsp_half <= read_half;
      end
    end
  end

  // Pick the half word of the beat
  always_comb begin
    word = rdata[rsp_slot][rsp_bank];
    half = rsp_half ? word[WORD_POS-1:HALF_POS] : word[HALF_POS-1:0];
    out_rsp = '0;
    out_rsp.valid = rsp_valid;
    for (int i = 0; i < BEAT_LLRS; i++) begin
      out_rsp.data[LLR*i+:LLR] = half[i][LLR-1:0];
    end
  end

endmodule
