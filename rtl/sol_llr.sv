// LLR and verdict streams of one track

module sol_llr
  import sol_pkg::*;
#(
    parameter sol_pkg::sol_cfg_t CFG = sol_pkg::SOL_CFG,
    parameter type send_t = sol_pkg::sol_send_t,
    parameter type out_req_t = sol_pkg::sol_out_req_t,
    parameter type out_rsp_t = sol_pkg::sol_out_rsp_t,
    parameter type ext_wr_t = sol_pkg::sol_ext_wr_t,
    parameter type verdict_t = sol_pkg::sol_verdict_t,
    parameter type llr_user_t = sol_pkg::sol_llr_user_t,
    parameter type ext_user_t = sol_pkg::sol_ext_user_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  send_t                               send,
    output logic                                send_ready,
    output logic                                sent,
    output out_req_t                            out_req,
    input  out_rsp_t                            out_rsp,
    output logic                                llr_tvalid,
    input  logic                                llr_tready,
    output logic      [BEAT_W-1:0]              llr_tdata,
    output llr_user_t                           llr_tuser,
    output logic                                llr_tlast,
    input  logic                                ext_tvalid,
    output logic                                ext_tready,
    input  logic      [BEAT_W-1:0]              ext_tdata,
    input  ext_user_t                           ext_tuser,
    input  logic                                ext_tlast,
    input  logic      [ SLOTS-1:0]              slot_open,
    input  logic      [ SLOTS-1:0][  TAG_W-1:0] slot_tag,
    input  logic      [ SLOTS-1:0][ROUND_W-1:0] slot_round,
    output ext_wr_t                             ext_wr,
    output verdict_t                            verdict
);

  localparam int unsigned BEAT_CNT_W = POS_W - 3;
  // Two places beyond the responses in flight keep one beat per clock, because the credit
  // check uses the registered FIFO count and not the pop of the same clock.
  localparam int unsigned SKID_DEPTH = OUT_LAT + 2;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned PENDING_W = 2;

  typedef struct packed {
    logic              valid;
    logic              fetch;
    logic              last;
    logic [SLOT_W-1:0] slot;
    llr_user_t         user;
  } meta_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              fetch;
    logic              last;
    logic [SLOT_W-1:0] slot;
    llr_user_t         user;
  } beat_t;

  typedef struct packed {
    logic              first;
    logic              last;
    logic [BEAT_W-1:0] data;
    ext_user_t         user;
  } ext_beat_t;

  // Command state
  logic                                      active_q;
  logic                                      one_beat_q;
  logic      [    SLOT_W-1:0]                slot_q;
  logic      [BEAT_CNT_W-1:0]                beats_q;
  logic      [BEAT_CNT_W-1:0]                next_beat_q;
  llr_user_t                                 user_q;
  logic                                      issue;
  logic                                      last_request;
  logic                                      take;

  // Response tracking and skid FIFO
  meta_t                                     meta_q          [   OUT_LAT];
  logic      [SKID_CNT_W-1:0]                skid_count;
  logic                                      skid_empty;
  // Only the FIFO's own assertions use the full flag, because the request credit keeps room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      skid_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [SKID_CNT_W-1:0]                in_flight;
  logic                                      push;
  logic                                      pop;
  beat_t                                     arriving;
  beat_t                                     head;
  logic      [     SLOTS-1:0][PENDING_W-1:0] pending_q;

  // Verdict path
  logic                                      ext_ready_q;
  logic                                      accept;
  logic                                      in_message_q;
  logic                                      stage1_valid_q;
  logic                                      stage2_valid_q;
  ext_beat_t                                 stage1_q;
  ext_beat_t                                 stage2_q;
  logic                                      ext_wr_valid_q;
  logic                                      verdict_valid_q;
  logic      [    BEAT_W-1:0]                ext_wr_data_q;
  logic                                      ext_wr_last_q;
  logic      [    SLOT_W-1:0]                ext_wr_slot_q;
  logic      [     TAG_W-1:0]                verdict_tag_q;
  logic      [   ROUND_W-1:0]                verdict_round_q;
  logic                                      verdict_pass_q;
  logic                                      verdict_full_q;
  logic      [     SLOTS-1:0]                slot_hit;
  logic                                      matched_q;
  logic      [    SLOT_W-1:0]                matched_slot_q;
  logic                                      matched;
  logic      [    SLOT_W-1:0]                matched_slot;
  logic      [     TAG_W-1:0]                first_tag_q;
  logic      [   ROUND_W-1:0]                first_round_q;
  logic      [     TAG_W-1:0]                message_tag;
  logic      [   ROUND_W-1:0]                message_round;

  // Issue one request per clock while the skid FIFO has room
  always_comb begin
    in_flight = '0;
    for (int i = 0; i < OUT_LAT; i++) in_flight = in_flight + SKID_CNT_W'(meta_q[i].valid);
  end

  assign issue = active_q && (skid_count + in_flight < SKID_CNT_W'(SKID_DEPTH));
  assign last_request = one_beat_q || (next_beat_q == beats_q - 1'b1);
  assign send_ready = !active_q || (issue && last_request);
  assign take = send.valid && send_ready;

  always_comb begin
    out_req = '0;
    out_req.valid = issue && !one_beat_q;
    out_req.slot = slot_q;
    out_req.beat = next_beat_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      one_beat_q <= 1'b0;
      slot_q <= '0;
      beats_q <= '0;
      next_beat_q <= '0;
      user_q <= '0;
    end else if (take) begin
      active_q <= 1'b1;
      one_beat_q <= send.one_beat;
      slot_q <= send.slot;
      beats_q <= send.beats;
      next_beat_q <= '0;
      user_q <= send.user;
    end else if (issue) begin
      next_beat_q <= next_beat_q + 1'b1;
      if (last_request) active_q <= 1'b0;
    end
  end

  // Track each request until its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < OUT_LAT; i++) meta_q[i] <= '0;
    end else begin
      meta_q[0].valid <= issue;
      meta_q[0].fetch <= !one_beat_q;
      meta_q[0].last  <= last_request;
      meta_q[0].slot  <= slot_q;
      meta_q[0].user  <= user_q;
      for (int i = 1; i < OUT_LAT; i++) meta_q[i] <= meta_q[i-1];
    end
  end

  // Fill the skid FIFO with responses and one-beat messages
  always_comb begin
    arriving.data  = meta_q[OUT_LAT-1].fetch ? out_rsp.data : '0;
    arriving.fetch = meta_q[OUT_LAT-1].fetch;
    arriving.last  = meta_q[OUT_LAT-1].last;
    arriving.slot  = meta_q[OUT_LAT-1].slot;
    arriving.user  = meta_q[OUT_LAT-1].user;
  end

  assign push = meta_q[OUT_LAT-1].valid;
  assign pop  = llr_tvalid && llr_tready;

  sol_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(beat_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(arriving),
      .pop      (pop),
      .head     (head),
      .count    (skid_count),
      .empty    (skid_empty),
      .full     (skid_full)
  );

  // Drive the LLR stream from the FIFO head
  assign llr_tvalid = !skid_empty;
  assign llr_tdata  = head.data;
  assign llr_tuser  = head.user;
  assign llr_tlast  = head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent <= 1'b0;
    else sent <= pop && head.last;
  end

  // Count data messages of each slot that are not yet sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (take && !send.one_beat && send.slot == SLOT_W'(s)) begin
          if (!(pop && head.last && head.fetch && head.slot == SLOT_W'(s))) begin
            pending_q[s] <= pending_q[s] + 1'b1;
          end
        end else if (pop && head.last && head.fetch && head.slot == SLOT_W'(s)) begin
          pending_q[s] <= pending_q[s] - 1'b1;
        end
      end
    end
  end

  // Take verdict beats whenever out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ext_ready_q <= 1'b0;
    else ext_ready_q <= 1'b1;
  end

  assign ext_tready = ext_ready_q;
  assign accept = ext_tvalid && ext_ready_q;

  // Register accepted beats twice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_message_q   <= 1'b0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      if (accept) in_message_q <= !ext_tlast;
      stage1_valid_q <= accept;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    stage1_q.first <= !in_message_q;
    stage1_q.last <= ext_tlast;
    stage1_q.data <= ext_tdata;
    stage1_q.user <= ext_tuser;
    stage2_q <= stage1_q;
  end

  // Match the first beat against the open slots
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_hit[s] = slot_open[s] && (pending_q[s] == '0)
          && (slot_tag[s] == stage2_q.user.tag) && (slot_round[s] == stage2_q.user.round);
    end
  end

  always_comb begin
    matched = matched_q;
    matched_slot = matched_slot_q;
    if (stage2_q.first) begin
      matched = |slot_hit;
      matched_slot = '0;
      for (int s = 0; s < SLOTS; s++) if (slot_hit[s]) matched_slot = SLOT_W'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matched_q <= 1'b0;
      matched_slot_q <= '0;
      first_tag_q <= '0;
      first_round_q <= '0;
    end else if (stage2_valid_q) begin
      matched_q <= matched && !stage2_q.last;
      matched_slot_q <= matched_slot;
      if (stage2_q.first) begin
        first_tag_q   <= stage2_q.user.tag;
        first_round_q <= stage2_q.user.round;
      end
    end
  end

  assign message_tag   = stage2_q.first ? stage2_q.user.tag : first_tag_q;
  assign message_round = stage2_q.first ? stage2_q.user.round : first_round_q;

  // Forward full verdicts and summarize every message
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_wr_valid_q  <= 1'b0;
      verdict_valid_q <= 1'b0;
    end else begin
      ext_wr_valid_q  <= stage2_valid_q && matched && !(stage2_q.first && stage2_q.last);
      verdict_valid_q <= stage2_valid_q && stage2_q.last;
    end
  end

  always_ff @(posedge clk) begin
    ext_wr_data_q   <= stage2_q.data;
    ext_wr_last_q   <= stage2_q.last;
    ext_wr_slot_q   <= matched_slot;
    verdict_tag_q   <= message_tag;
    verdict_round_q <= message_round;
    verdict_pass_q  <= stage2_q.user.pass;
    verdict_full_q  <= !stage2_q.first;
  end

  always_comb begin
    ext_wr = '0;
    ext_wr.valid = ext_wr_valid_q;
    ext_wr.data = ext_wr_data_q;
    ext_wr.last = ext_wr_last_q;
    ext_wr.slot = ext_wr_slot_q;
    verdict = '0;
    verdict.valid = verdict_valid_q;
    verdict.tag = verdict_tag_q;
    verdict.round = verdict_round_q;
    verdict.pass = verdict_pass_q;
    verdict.full = verdict_full_q;
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG == SOL_CFG)
    else $fatal(1, "sol_llr: CFG differs from the package build");
  end

  // Check the stream protocol
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      llr_tdata
  ) && $stable(
      llr_tuser
  ) && $stable(
      llr_tlast
  ));
  assert property (@(posedge clk) !rst_n |-> !llr_tvalid && !ext_tready);

  // Check the response timing and the FIFO
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rsp.valid == (meta_q[OUT_LAT-1].valid && meta_q[OUT_LAT-1].fetch));
  assert property (@(posedge clk) disable iff (!rst_n) take && !send.one_beat |-> send.beats != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      stage2_valid_q && stage2_q.first |-> $onehot0(
      slot_hit
  ));
`endif

endmodule
