// Scheduler verdict matching

module sol_itc_verdict
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type verdict_t = sol_verdict_t
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  verdict_t        [CFG.TRACKS-1:0]              verdict,
    input  sol_slot_state_e [     SLOTS-1:0]              slot_state,
    input  logic            [     SLOTS-1:0][  TAG_W-1:0] slot_tag,
    input  logic            [     SLOTS-1:0][ROUND_W-1:0] slot_round,
    input  logic            [     SLOTS-1:0]              clear,
    input  logic                                          retry_mode,
    output logic            [     SLOTS-1:0]              all_seen,
    output logic            [     SLOTS-1:0]              any_fail,
    output logic                                          mismatch
);

  localparam int unsigned NTRK = CFG.TRACKS;

  verdict_t [NTRK-1:0] verdict_q;
  logic [SLOTS-1:0][NTRK-1:0] seen;
  logic [SLOTS-1:0] fail;
  logic [NTRK-1:0][SLOTS-1:0] hit;
  logic [NTRK-1:0] unmatched;

  // Match each verdict by tag and round against the open slots
  always_comb begin
    for (int t = 0; t < NTRK; t++) begin
      for (int s = 0; s < SLOTS; s++) begin
        hit[t][s] = verdict_q[t].valid && !seen[s][t] &&
            (slot_state[s] inside {SLOT_SEND, SLOT_WAIT}) &&
            (slot_tag[s] == verdict_q[t].tag) && (slot_round[s] == verdict_q[t].round);
      end
      unmatched[t] = verdict_q[t].valid && (hit[t] == '0);
    end
    for (int s = 0; s < SLOTS; s++) begin
      all_seen[s] = &seen[s];
      any_fail[s] = fail[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= '0;
      seen <= '0;
      fail <= '0;
      mismatch <= 1'b0;
    end else begin
      for (int t = 0; t < NTRK; t++) begin
        verdict_q[t] <= verdict[t];
      end
      mismatch <= retry_mode && (unmatched != '0);
      for (int s = 0; s < SLOTS; s++) begin
        for (int t = 0; t < NTRK; t++) begin
          if (hit[t][s]) begin
            seen[s][t] <= 1'b1;
            if (!verdict_q[t].pass) begin
              fail[s] <= 1'b1;
            end
          end
        end
        if (clear[s]) begin
          seen[s] <= '0;
          fail[s] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar t = 0; t < CFG.TRACKS; t++) begin : g_track_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit[t]))
    else $error("sol_itc_verdict: verdict of track %0d matches more than one slot", t);
  end
`endif

endmodule
