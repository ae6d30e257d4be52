// Quarter-turn angle pipeline

module sol_itr_angle #(
    parameter int unsigned IN_W  = 12,
    parameter int unsigned TAG_W = 2,
    parameter int unsigned TH_W  = 11
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    in_valid,
    input  logic signed [ IN_W-1:0] re,
    input  logic signed [ IN_W-1:0] im,
    input  logic        [TAG_W-1:0] in_tag,
    output logic                    out_valid,
    output logic signed [ TH_W-1:0] theta,
    output logic signed [ TH_W-1:0] theta_next,
    output logic        [TAG_W-1:0] out_tag,
    output logic        [      1:0] quadrant
);

  localparam int unsigned IDX_W = 7;
  localparam int unsigned RECIP_SIZE = 1 << IDX_W;
  localparam int unsigned RECIP_W = 12;
  localparam int unsigned RECIP_ONE = 18;
  localparam int unsigned BN_W = 8;
  localparam int unsigned T_W = 11;
  localparam int unsigned T_ONE = 1024;
  localparam int unsigned W_W = 9;
  localparam int unsigned ATAN_K = 178;
  localparam int unsigned FRAC = 10;
  localparam int unsigned NORM_DROP = IN_W - BN_W;

  typedef logic [RECIP_SIZE-1:0][RECIP_W-1:0] recip_table_t;

  // Build the reciprocal table at elaboration
  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int i = 0; i < RECIP_SIZE; i++) begin
      int divisor;
      divisor = RECIP_SIZE + i;
      table_value[i] = RECIP_W'(((1 << RECIP_ONE) + divisor / 2) / divisor);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  logic [3:0]            valid;
  logic [1:0]            fold_turn;
  logic [3:0][TAG_W-1:0] tag;
  logic [3:0][      1:0] turn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      tag   <= '0;
      turn  <= '0;
    end else begin
      valid <= flush ? '0 : {valid[2:0], in_valid};
      tag   <= {tag[2:0], in_tag};
      turn  <= {turn[2:0], fold_turn};
    end
  end

  // Fold into the first octant pair
  logic [IN_W-1:0] fold_a;
  logic [IN_W-1:0] fold_b;
  logic            fold_neg;

  always_comb begin
    logic [IN_W-1:0] abs_re;
    logic [IN_W-1:0] abs_im;
    abs_re = re[IN_W-1] ? IN_W'(-re) : IN_W'(re);
    abs_im = im[IN_W-1] ? IN_W'(-im) : IN_W'(im);
    if (abs_re >= abs_im) begin
      fold_turn = re[IN_W-1] ? 2'd2 : 2'd0;
      fold_a = abs_re;
      fold_b = abs_im;
      fold_neg = re[IN_W-1] ? !im[IN_W-1] && im != '0 : im[IN_W-1];
    end else begin
      fold_turn = im[IN_W-1] ? 2'd3 : 2'd1;
      fold_a = abs_im;
      fold_b = abs_re;
      fold_neg = im[IN_W-1] ? re[IN_W-1] : !re[IN_W-1] && re != '0;
    end
  end

  // Normalize
  logic [IDX_W-1:0] norm_idx;
  logic [ BN_W-1:0] norm_b;
  logic             norm_zero;
  logic             norm_neg;

  always_ff @(posedge clk) begin
    logic [IN_W-1:0] a;
    logic [IN_W-1:0] b;
    a = fold_a;
    b = fold_b;
    for (int s = 0; s < IN_W - 1; s++) begin
      if (!a[IN_W-1]) begin
        a = a << 1;
        b = b << 1;
      end
    end
    norm_idx  <= IDX_W'(a >> NORM_DROP);
    norm_b    <= BN_W'(b >> NORM_DROP);
    norm_zero <= fold_a == '0;
    norm_neg  <= fold_neg;
  end

  // Ratio through the reciprocal table
  logic [T_W-1:0] ratio;
  logic           ratio_neg;

  always_ff @(posedge clk) begin
    logic [BN_W+RECIP_W-1:0] product;
    logic [BN_W+RECIP_W-1:0] rounded;
    product = (BN_W + RECIP_W)'(norm_b) * (BN_W + RECIP_W)'(RECIP[norm_idx]);
    rounded = (product + (BN_W + RECIP_W)'(1 << (BN_W - 1))) >> BN_W;
    if (norm_zero) ratio <= '0;
    else if (rounded > (BN_W + RECIP_W)'(T_ONE)) ratio <= T_W'(T_ONE);
    else ratio <= T_W'(rounded);
    ratio_neg <= norm_neg;
  end

  // Curvature term
  logic [T_W-1:0] ratio_w;
  logic [W_W-1:0] curve;
  logic           curve_neg;

  always_ff @(posedge clk) begin
    logic [2*T_W-1:0] product;
    product = (2 * T_W)'(ratio) * (2 * T_W)'(T_ONE - ratio);
    curve     <= W_W'((product + (2 * T_W)'(1 << (FRAC - 1))) >> FRAC);
    ratio_w   <= ratio;
    curve_neg <= ratio_neg;
  end

  // Angle
  always_comb begin
    logic [T_W+FRAC:0] sum;
    logic [  TH_W-1:0] magnitude;
    sum = (T_W + FRAC + 1)'(ratio_w) * (T_W + FRAC + 1)'(T_ONE / 2)
        + (T_W + FRAC + 1)'(curve) * (T_W + FRAC + 1)'(ATAN_K) + (T_W + FRAC + 1)'(1 << (FRAC - 1));
    magnitude = TH_W'(sum >> FRAC);
    theta_next = curve_neg ? -$signed(magnitude) : $signed(magnitude);
  end

  always_ff @(posedge clk) theta <= theta_next;

  assign out_valid = valid[3];
  assign out_tag   = tag[3];
  assign quadrant  = turn[3];

endmodule
