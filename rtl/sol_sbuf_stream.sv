// Lane stream sequencer

module sol_sbuf_stream #(
    localparam int unsigned SEG_W = sol_itc_pkg::SEG_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [SEG_W-1:0] seg,
    output logic             rd_en,
    output logic [      1:0] rd_part,
    output logic [  SEG_W:0] rd_word,
    output logic             ld_en,
    output logic [      1:0] ld_part,
    output logic [  SEG_W:0] ld_word,
    output logic             shift_en,
    output logic [SEG_W+5:0] shift_entry,
    output logic             busy
);

  localparam int unsigned WORD_BITS = 4;
  localparam int unsigned CNT_W = SEG_W + 7;
  localparam int unsigned LOAD_TO_SHIFT = 2;

  localparam logic [1:0] PART_HEAD = 2'd0;
  localparam logic [1:0] PART_SEG = 2'd1;
  localparam logic [1:0] PART_TAIL = 2'd2;

  logic [CNT_W-1:0] count;
  logic [SEG_W-1:0] seg_q;
  logic [CNT_W-1:0] words;
  logic [CNT_W-1:0] entries;
  logic busy_next;
  logic [CNT_W-1:0] count_next;
  logic [SEG_W-1:0] seg_next;
  logic [CNT_W-1:0] words_next;
  logic [CNT_W-1:0] word_next;

  // Stream length in words and entries
  assign words   = CNT_W'(2 * seg_q) + CNT_W'(4);
  assign entries = words << WORD_BITS;

  // Step the counter, a start taking priority
  always_comb begin
    busy_next  = busy;
    count_next = count;
    seg_next   = seg_q;
    if (start) begin
      busy_next  = 1'b1;
      count_next = '0;
      seg_next   = seg;
    end else if (busy) begin
      count_next = count + 1'b1;
      if (count == entries + CNT_W'(LOAD_TO_SHIFT) - 1'b1) begin
        busy_next = 1'b0;
      end
    end
    words_next = CNT_W'(2 * seg_next) + CNT_W'(4);
    word_next  = count_next >> WORD_BITS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      count <= '0;
      seg_q <= '0;
    end else begin
      busy  <= busy_next;
      count <= count_next;
      seg_q <= seg_next;
    end
  end

  // Read one word every 16 clocks, giving the word within the bank that holds it. The read
  // outputs are decided a clock ahead and registered, because they drive the macro enables and
  // addresses across the die.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en   <= 1'b0;
      rd_part <= PART_SEG;
      rd_word <= '0;
    end else begin
      rd_en <= busy_next && (count_next[WORD_BITS-1:0] == '0) && (word_next < words_next);
      if (word_next < CNT_W'(2)) begin
        rd_part <= PART_HEAD;
        rd_word <= (SEG_W + 1)'(CNT_W'(2 * seg_next) - CNT_W'(2) + word_next);
      end else if (word_next >= CNT_W'(2 * seg_next) + CNT_W'(2)) begin
        rd_part <= PART_TAIL;
        rd_word <= (SEG_W + 1)'(word_next - CNT_W'(2 * seg_next) - CNT_W'(2));
      end else begin
        rd_part <= PART_SEG;
        rd_word <= (SEG_W + 1)'(word_next - CNT_W'(2));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_en <= 1'b0;
    end else begin
      ld_en <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    ld_part <= rd_part;
    ld_word <= rd_word;
  end

  // Entry e leaves the word register at count 2 + e
  assign shift_en = busy && (count >= CNT_W'(LOAD_TO_SHIFT));
  assign shift_entry = (SEG_W + 6)'(count - CNT_W'(LOAD_TO_SHIFT));

endmodule
