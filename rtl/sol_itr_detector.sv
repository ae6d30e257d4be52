// Timing error detectors

module sol_itr_detector
  import sol_pkg::*;
#(
    parameter int unsigned ZSUM_W = 2 * Y_W + 3
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [         2:0]                  count,
    input  logic        [   LANES-1:0][        Y_W-1:0] y,
    input  logic        [   LANES-1:0]                  erase,
    input  logic        [   LANES-1:0]                  aided,
    input  logic        [   LANES-1:0]                  known,
    input  logic        [NOM_TAPS-1:0][GPR_COEF_W-1:0]  nominal_next,
    input  logic        [         2:0]                  out_count,
    input  logic        [   LANES-1:0][        Y_W-1:0] out_y,
    input  logic        [   LANES-1:0][        Y_W-1:0] out_level,
    input  logic        [   LANES-1:0]                  out_valid,
    input  logic        [   LANES-1:0]                  out_aided,
    output logic signed [  ZSUM_W-1:0]                  z_sum,
    output logic                                        z_preamble
);

  localparam int unsigned Z_W = 2 * Y_W + 1;

  typedef logic signed [Y_W-1:0] y_t;

  // Preamble levels of the next block's bank
  // The table is formed a clock ahead, so that the aided detector only selects a level before its
  // products.
  logic signed [Y_W-1:0] preamble_level[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preamble_level <= '{default: '0};
    end else begin
      logic signed [Y_W+2:0] h0;
      logic signed [Y_W+2:0] h1;
      logic signed [Y_W+2:0] h2;
      logic signed [Y_W+2:0] level;
      h0 = (Y_W + 3)'($signed(nominal_next[0]));
      h1 = (Y_W + 3)'($signed(nominal_next[1]));
      h2 = (Y_W + 3)'($signed(nominal_next[2]));
      for (int pattern = 0; pattern < 8; pattern++) begin
        level = (pattern[0] ? h0 : -h0) + (pattern[1] ? h1 : -h1) + (pattern[2] ? h2 : -h2);
        if (level > 2 ** (Y_W - 1) - 1) level = (Y_W + 3)'(2 ** (Y_W - 1) - 1);
        else if (level < -(2 ** (Y_W - 1))) level = (Y_W + 3)'(-(2 ** (Y_W - 1)));
        preamble_level[pattern] <= Y_W'(level);
      end
    end
  end

  // Aided Mueller-Muller detector on the preamble symbols
  logic                  aided_clock;
  logic                  aided_any;
  logic [1:0]            aided_known;
  y_t                    aided_y;
  y_t                    aided_level;
  logic                  aided_ok;
  logic signed [Z_W-1:0] aided_term [LANES];

  assign aided_any = aided != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aided_clock <= 1'b0;
      aided_known <= '0;
      aided_y     <= '0;
      aided_level <= '0;
      aided_ok    <= 1'b0;
      aided_term  <= '{default: '0};
    end else begin
      logic [1:0] past;
      y_t         prev_y;
      y_t         prev_level;
      logic       prev_ok;
      y_t         level;
      logic       ok;
      past = aided_known;
      prev_y = aided_y;
      prev_level = aided_level;
      prev_ok = aided_ok;
      for (int i = 0; i < LANES; i++) begin
        level = preamble_level[{past, known[i]}];
        ok = aided[i] && !erase[i];
        aided_term[i] <= (3'(i) < count && ok && prev_ok) ?
            Z_W'(prev_y) * Z_W'(level) - Z_W'($signed(y[i])) * Z_W'(prev_level) : '0;
        if (3'(i) < count) begin
          past = {past[0], known[i]};
          prev_y = y[i];
          prev_level = level;
          prev_ok = ok;
        end
      end
      aided_known <= past;
      aided_y <= prev_y;
      aided_level <= prev_level;
      aided_ok <= prev_ok;
      aided_clock <= aided_any;
    end
  end

  // Mueller-Muller detector
  y_t                    last_y;
  y_t                    last_level;
  logic                  last_ok;
  logic signed [Z_W-1:0] z_term     [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_y     <= '0;
      last_level <= '0;
      last_ok    <= 1'b0;
      z_term     <= '{default: '0};
      z_sum      <= '0;
      z_preamble <= 1'b0;
    end else begin
      y_t                       prev_y;
      y_t                       prev_level;
      logic                     prev_ok;
      logic                     ok;
      y_t                       this_y;
      y_t                       this_level;
      logic signed [   Z_W-1:0] early;
      logic signed [   Z_W-1:0] late;
      logic signed [ZSUM_W-1:0] total;
      prev_y = last_y;
      prev_level = last_level;
      prev_ok = last_ok;
      for (int i = 0; i < LANES; i++) begin
        this_y = out_y[i];
        this_level = out_level[i];
        ok = out_valid[i];
        early = Z_W'(prev_y) * Z_W'(this_level);
        late = Z_W'(this_y) * Z_W'(prev_level);
        z_term[i] <= (3'(i) < out_count && ok && prev_ok && !aided_clock && !out_aided[i]) ?
            early - late : '0;
        if (3'(i) < out_count) begin
          prev_y = this_y;
          prev_level = this_level;
          prev_ok = ok;
        end
      end
      last_y <= prev_y;
      last_level <= prev_level;
      last_ok <= prev_ok;
      // Take the aided sum of a preamble block and the slicer's sum otherwise
      total = '0;
      for (int i = 0; i < LANES; i++) begin
        total = total + ZSUM_W'(aided_clock ? aided_term[i] : z_term[i]);
      end
      z_sum <= total;
      z_preamble <= aided_clock;
    end
  end

endmodule
