// Scheduler pass engine

module sol_itc_engine
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic           [     SLOTS-1:0]            needs_pass,
    input  sol_pass_desc_t                             next_desc,
    input  logic           [     SLOTS-1:0]            slot_cut,
    input  logic           [     SLOTS-1:0][PASS_W-1:0] slot_round_passes,
    input  logic           [     SLOTS-1:0][PASS_W-1:0] slot_budget,
    input  sol_pass_rsp_t  [CFG.TRACKS-1:0]            pass_rsp,
    output logic                                       eng_busy,
    output logic           [    SLOT_W-1:0]            eng_slot,
    output logic           [CFG.TRACKS-1:0]            done_seen,
    output logic                                       eng_start,
    output logic                                       eng_end,
    output logic                                       round_end,
    output logic           [    PASS_W-1:0]            next_round_passes,
    output sol_pass_cmd_t                              pass_cmd,
    output sol_pass_desc_t                             pass_desc
);

  localparam int unsigned NTRK = CFG.TRACKS;

  logic [NTRK-1:0] done_now;
  logic changed_any, changed_now;

  // Start and end of a pass, and the round end
  always_comb begin
    changed_now = 1'b0;
    for (int t = 0; t < NTRK; t++) begin
      done_now[t] = done_seen[t] || pass_rsp[t].done;
      changed_now |= pass_rsp[t].done && pass_rsp[t].changed;
    end
    eng_start = !eng_busy && (|needs_pass);
    eng_end = eng_busy && (&done_now);
    next_round_passes = slot_round_passes[eng_slot] + 1'b1;
    round_end = slot_cut[eng_slot] || (next_round_passes >= slot_budget[eng_slot]) ||
        (next_round_passes >= PASS_W'(2) && !(changed_any || changed_now));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_busy <= 1'b0;
      eng_slot <= '0;
      done_seen <= '0;
      changed_any <= 1'b0;
      pass_cmd <= '0;
      pass_desc <= '0;
    end else begin
      pass_cmd.start <= 1'b0;

      // Start a pass on the oldest slot that needs one
      if (eng_start) begin
        eng_busy <= 1'b1;
        eng_slot <= next_desc.slot;
        done_seen <= '0;
        changed_any <= 1'b0;
        pass_cmd.start <= 1'b1;
        pass_cmd.slot <= next_desc.slot;
        pass_cmd.first_pass <= next_desc.first_pass;
        pass_cmd.seg <= next_desc.seg;
        pass_cmd.bits <= next_desc.bits;
        pass_desc <= next_desc;
      end

      // Collect the pass responses
      if (eng_busy) begin
        done_seen <= done_now;
        if (changed_now) begin
          changed_any <= 1'b1;
        end
      end
      if (eng_end) begin
        eng_busy <= 1'b0;
        pass_desc.active <= 1'b0;
      end
    end
  end

endmodule
