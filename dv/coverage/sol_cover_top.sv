// Top-level cover points

module sol_cover_top
  import sol_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [NTRACKS-1:0]                 llr_tvalid,
    input logic [NTRACKS-1:0]                 llr_tready,
    input logic [NTRACKS-1:0][LLR_USER_W-1:0] llr_tuser,
    input logic [NTRACKS-1:0]                 llr_tlast,
    input logic [NTRACKS-1:0]                 ext_tvalid,
    input logic [NTRACKS-1:0]                 ext_tready,
    input logic [NTRACKS-1:0][EXT_USER_W-1:0] ext_tuser,
    input logic [NTRACKS-1:0]                 ext_tlast,
    input logic                               psel,
    input logic                               irq
);

  // Reset release
  logic reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= 1'b0;
  end

  COVER_RESET :
  cover property (@(posedge clk) rst_n && reset_seen && psel);
  COVER_IRQ :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // Message flags per track
  for (genvar t = 0; t < NTRACKS; t++) begin : g_track
    sol_llr_user_t llr_user;
    sol_ext_user_t ext_user;
    logic          llr_beat;
    logic          llr_end;
    logic          ext_end;

    assign llr_user = sol_llr_user_t'(llr_tuser[t]);
    assign ext_user = sol_ext_user_t'(ext_tuser[t]);
    assign llr_beat = llr_tvalid[t] && llr_tready[t];
    assign llr_end  = llr_beat && llr_tlast[t];
    assign ext_end  = ext_tvalid[t] && ext_tready[t] && ext_tlast[t];

    COVER_LLR :
    cover property (@(posedge clk) disable iff (!rst_n) llr_tvalid[t] && !llr_tready[t]);
    COVER_1 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.aborted);
    COVER_2 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.missing);
    COVER_3 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.round != '0);
    COVER_11 :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.count > 1);
    COVER_SYNC_FAIL :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.sync_fail);
    COVER_OVERRUN :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.overrun);
    COVER_CUT :
    cover property (@(posedge clk) disable iff (!rst_n) llr_end && llr_user.cut);
    COVER_EXT :
    cover property (@(posedge clk) disable iff (!rst_n) ext_end && !ext_user.pass);
    COVER_PASS :
    cover property (@(posedge clk) disable iff (!rst_n) ext_end && ext_user.pass);
  end

endmodule

bind sol_top sol_cover_top u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .llr_tvalid(llr_tvalid),
    .llr_tready(llr_tready),
    .llr_tuser (llr_tuser),
    .llr_tlast (llr_tlast),
    .ext_tvalid(ext_tvalid),
    .ext_tready(ext_tready),
    .ext_tuser (ext_tuser),
    .ext_tlast (ext_tlast),
    .psel      (psel),
    .irq       (irq)
);
