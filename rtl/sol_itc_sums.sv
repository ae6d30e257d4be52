// Equalizer descriptor sums

module sol_itc_sums
  import sol_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type eq_desc_t = sol_eq_desc_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic     [    SLOT_W-1:0] in_slot,
    input  eq_desc_t [CFG.TRACKS-1:0] eq_desc,
    output logic                      out_valid,
    output logic     [    SLOT_W-1:0] out_slot,
    output logic     [  ENERGY_W-1:0] err_energy,
    output logic     [  ENERGY_W-1:0] sig_energy,
    output logic     [     POS_W-1:0] erasures
);

  localparam int unsigned NTRK = CFG.TRACKS;
  localparam int unsigned SUM_W = ENERGY_W + 2;
  localparam int unsigned ERASE_SUM_W = POS_W + 2;
  localparam int unsigned SECOND = (NTRK > 1) ? 1 : 0;

  logic sum1_valid;
  logic [SLOT_W-1:0] sum1_slot;
  logic [SUM_W-1:0] sum1_err, sum1_sig, sum1_err_last, sum1_sig_last, sum2_err, sum2_sig;
  logic [ERASE_SUM_W-1:0] sum1_era, sum1_era_last, sum2_era;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum1_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      sum1_valid <= in_valid;
      out_valid  <= sum1_valid;
    end
  end

  // Add the tracks in two steps, one adder per step
  always_ff @(posedge clk) begin
    sum1_slot <= in_slot;
    sum1_err <= SUM_W'(eq_desc[0].err_energy) + ((NTRK > 1) ? SUM_W'(eq_desc[SECOND].err_energy) : '0);
    sum1_sig <= SUM_W'(eq_desc[0].sig_energy) + ((NTRK > 1) ? SUM_W'(eq_desc[SECOND].sig_energy) : '0);
    sum1_era <= ERASE_SUM_W'(eq_desc[0].erasures) + ((NTRK > 1) ? ERASE_SUM_W'(eq_desc[SECOND].erasures) : '0);
    sum1_err_last <= (NTRK > 2) ? SUM_W'(eq_desc[NTRK-1].err_energy) : '0;
    sum1_sig_last <= (NTRK > 2) ? SUM_W'(eq_desc[NTRK-1].sig_energy) : '0;
    sum1_era_last <= (NTRK > 2) ? ERASE_SUM_W'(eq_desc[NTRK-1].erasures) : '0;
    out_slot <= sum1_slot;
    sum2_err <= sum1_err + sum1_err_last;
    sum2_sig <= sum1_sig + sum1_sig_last;
    sum2_era <= sum1_era + sum1_era_last;
  end

  // Saturate to the record widths
  always_comb begin
    err_energy = (sum2_err > SUM_W'({ENERGY_W{1'b1}})) ? '1 : ENERGY_W'(sum2_err);
    sig_energy = (sum2_sig > SUM_W'({ENERGY_W{1'b1}})) ? '1 : ENERGY_W'(sum2_sig);
    erasures   = (sum2_era > ERASE_SUM_W'({POS_W{1'b1}})) ? '1 : POS_W'(sum2_era);
  end

endmodule
