// Look-ahead resampler for timing acquisition

module sol_itr_lookahead
  import sol_pkg::*;
#(
    parameter type in_t = sol_pkg::sol_fe_out_t,
    parameter type set_t = sol_pkg::sol_itr_set_t,
    parameter int unsigned PH_W = 19,
    parameter int unsigned IDX_W = 8,
    parameter int unsigned JUMP_BACK = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the marker of the newest block and the samples of the older ones are read
    // verilator lint_off UNUSEDSIGNAL
    input  in_t                        in,
    input  in_t                        in_q,
    input  in_t                        in_q2,
    input  in_t                        in_q3,
    // verilator lint_on UNUSEDSIGNAL
    input  set_t                       set_bank  [2],
    output logic                       begin_ahead,
    output logic                       epoch,
    output logic                       bits_epoch,
    output logic                       bits_first,
    output logic [LANES-1:0]           win1,
    output logic [LANES-1:0]           win2,
    output logic                       end1,
    output logic                       end2,
    output logic [LANES-1:0][     1:0] quarter,
    output logic [LANES-1:0]           erase,
    output logic [LANES-1:0][ Y_W-1:0] y,
    output logic [IDX_W-1:0]           jump_bit
);

  localparam int unsigned PH_FRAC = 16;
  localparam int unsigned PH_FOUR = 4 << PH_FRAC;
  localparam int unsigned MU_W = 8;
  localparam int unsigned BASE_W = 2;
  localparam int unsigned BIT_MAX = (1 << IDX_W) - 1;
  localparam int unsigned WIN1_LEN = 28;
  localparam int unsigned WIN2_START = 66;
  localparam int unsigned WIN2_LEN = 24;
  localparam int unsigned WIN2_END = WIN2_START + WIN2_LEN - 1;

  typedef logic signed [PH_W+1:0] ph_t;

  typedef struct packed {
    logic [2:0]            count;
    logic [LANES-1:0]      erase;
    logic                  epoch;
    logic                  first;
    logic [LANES-1:0][1:0] quarter;
    logic [LANES-1:0]      win1;
    logic [LANES-1:0]      win2;
    logic                  end1;
    logic                  end2;
  } side_t;

  // verilator lint_off UNUSEDSIGNAL
  set_t set_in;
  // verilator lint_on UNUSEDSIGNAL
  assign set_in = set_bank[in.marker.bank];
  assign begin_ahead = in.marker.start && set_in.acq_enable;

  // Step multiples of the next block's bank
  // The register is reset, and the first clock after reset is skipped, because in_q then holds no
  // block of in.
  logic [PH_W+1:0] step_mult[LANES+2];
  logic            step_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_mult   <= '{default: '0};
      step_loaded <= 1'b0;
    end else begin
      for (int i = 0; i < LANES + 2; i++) begin
        step_mult[i] <= (PH_W + 2)'(i) * (PH_W + 2)'({1'b0, set_in.step});
      end
      step_loaded <= 1'b1;
    end
  end

  // NCO at the nominal step
  logic [ PH_W-1:0] phase;
  logic [ PH_W-1:0] phase_next;
  logic [IDX_W-1:0] bit_count;
  ph_t              lane_pos       [LANES];
  logic [      2:0] nco_count;
  logic             nco_first;
  logic [IDX_W-1:0] nco_base_bit;
  logic [IDX_W-1:0] first_bits     [JUMP_BACK];
  logic             begin_q;

  // Keep the start of the block that moves to in_q
  // The settings port and the bank select then stay out of the NCO update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin_q <= 1'b0;
    else begin_q <= begin_ahead;
  end

  always_comb begin
    ph_t q;
    ph_t position[LANES+1];
    nco_first = begin_q;
    q = nco_first ? '0 : ph_t'({1'b0, phase});
    for (int j = 0; j <= LANES; j++) position[j] = q + ph_t'(step_mult[j]);
    nco_count = '0;
    for (int i = 0; i < LANES; i++) begin
      lane_pos[i] = position[i];
      if (position[i] < ph_t'(PH_FOUR)) nco_count = 3'(i + 1);
    end
    if (position[nco_count] < ph_t'(PH_FOUR)) phase_next = '0;
    else phase_next = PH_W'(position[nco_count] - ph_t'(PH_FOUR));
    if (!step_loaded) begin
      nco_count  = '0;
      phase_next = '0;
    end
    nco_base_bit = nco_first ? '0 : bit_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase      <= '0;
      bit_count  <= IDX_W'(BIT_MAX);
      epoch      <= 1'b0;
      first_bits <= '{default: '0};
    end else begin
      logic [IDX_W:0] bits_next;
      phase <= phase_next;
      bits_next = (IDX_W + 1)'(nco_base_bit) + (IDX_W + 1)'(nco_count);
      bit_count <= bits_next > (IDX_W + 1)'(BIT_MAX) ? IDX_W'(BIT_MAX) : IDX_W'(bits_next);
      if (begin_ahead) epoch <= !epoch;

      // Keep the first bit of the last blocks, for the block that takes the correction
      first_bits[0] <= nco_base_bit;
      for (int k = 1; k < JUMP_BACK; k++) first_bits[k] <= first_bits[k-1];
    end
  end

  // Lane set-up
  side_t                         side1;
  logic  [LANES-1:0][BASE_W-1:0] base1;
  logic  [LANES-1:0][  MU_W-1:0] mu1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side1    <= '0;
      base1    <= '0;
      mu1      <= '0;
      jump_bit <= '0;
    end else begin
      side_t side;
      side = '0;
      side.count = nco_count;
      side.epoch = epoch;
      side.first = nco_first;
      for (int i = 0; i < LANES; i++) begin
        logic [IDX_W:0] index;
        index = (IDX_W + 1)'(nco_base_bit) + (IDX_W + 1)'(i);
        base1[i] <= '0;
        mu1[i]   <= '0;
        if (3'(i) < nco_count) begin
          base1[i] <= BASE_W'(lane_pos[i] >>> PH_FRAC);
          mu1[i]   <= MU_W'(lane_pos[i] >>> (PH_FRAC - MU_W));
          side.quarter[i] = index[1:0];
          side.win1[i] = index < (IDX_W + 1)'(WIN1_LEN);
          side.win2[i] = index >= (IDX_W + 1)'(WIN2_START) && index <= (IDX_W + 1)'(WIN2_END);
          if (index == (IDX_W + 1)'(WIN1_LEN - 1)) side.end1 = 1'b1;

          // Take the first bit of block J, JUMP_BACK blocks before the last bit of window 2
          if (index == (IDX_W + 1)'(WIN2_END)) begin
            side.end2 = 1'b1;
            jump_bit  <= first_bits[JUMP_BACK-1];
          end
        end
      end
      side1 <= side;
    end
  end

  // Resampling
  side_t            side2;
  logic [LANES-1:0] lane_erase;
  logic signed [Y_W-1:0] y5[LANES];

  sol_itr_resample #(
      .in_t  (in_t),
      .BASE_W(BASE_W),
      .MU_W  (MU_W)
  ) u_resample (
      .clk  (clk),
      .in_q (in_q),
      .in_q2(in_q2),
      .in_q3(in_q3),
      .count(side1.count),
      .base (base1),
      .mu   (mu1),
      .erase(lane_erase),
      .y    (y5)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side2 <= '0;
    end else begin
      side_t side;
      side = side1;
      side.erase = lane_erase;
      side2 <= side;
    end
  end

  side_t side3;
  side_t side4;
  // verilator lint_off UNUSEDSIGNAL
  side_t side5;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side3 <= '0;
      side4 <= '0;
      side5 <= '0;
    end else begin
      side3 <= side2;
      side4 <= side3;
      side5 <= side4;
    end
  end

  always_comb begin
    bits_epoch = side5.epoch;
    bits_first = side5.first;
    win1 = side5.win1;
    win2 = side5.win2;
    end1 = side5.end1;
    end2 = side5.end2;
    quarter = side5.quarter;
    erase = side5.erase;
    for (int i = 0; i < LANES; i++) y[i] = y5[i];
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) phase < PH_W'(PH_FOUR))
  else $error("sol_itr_lookahead: NCO phase out of range");
`endif

endmodule
