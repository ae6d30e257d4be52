// Scheduler message queues and ring

module sol_itc_msg
  import sol_pkg::*;
  import sol_itc_pkg::*;
#(
    parameter sol_cfg_t CFG = SOL_CFG,
    parameter type send_t = sol_send_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         one_push,
    input  logic           [     TAG_W-1:0]              one_tag,
    input  sol_one_flags_t                               one_flags,
    input  logic                                         done_push,
    input  logic           [    SLOT_W-1:0]              done_slot,
    input  logic           [     SLOTS-1:0][  TAG_W-1:0] slot_tag,
    input  logic           [     SLOTS-1:0][ROUND_W-1:0] slot_round,
    input  logic           [     SLOTS-1:0][  POS_W-1:0] slot_bits,
    input  logic           [     SLOTS-1:0]              slot_missing,
    input  logic           [     SLOTS-1:0]              slot_cut,
    output send_t          [CFG.TRACKS-1:0]              send,
    input  logic           [CFG.TRACKS-1:0]              send_ready,
    input  logic           [CFG.TRACKS-1:0]              sent,
    output logic                                         retire,
    output logic                                         retire_one_beat,
    output logic           [    SLOT_W-1:0]              retire_slot,
    output logic           [   ROUND_W-1:0]              retire_round
);

  localparam int unsigned NTRK = CFG.TRACKS;
  localparam int unsigned ONE_FULL = 4;
  localparam int unsigned ONE_DEPTH = ONE_FULL + SLOTS;
  localparam int unsigned ONE_W = $clog2(ONE_DEPTH);
  localparam int unsigned RING_DEPTH = MSG_RING_DEPTH;
  localparam int unsigned RING_W = MSG_RING_W;
  localparam int unsigned SENDQ_W = $clog2(SLOTS + 1);
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned BEATS_W = POS_W - 3;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [COUNT_W-1:0] count;
    sol_one_flags_t     flags;
  } one_entry_t;

  typedef struct packed {
    logic               one_beat;
    logic [SLOT_W-1:0]  slot;
    logic [BEATS_W-1:0] beats;
    sol_llr_user_t      user;
  } ring_entry_t;

  one_entry_t [ONE_DEPTH-1:0] one_q;
  logic [ONE_W-1:0] one_head, one_tail, one_last;
  logic [ONE_W:0] one_level;
  logic one_merge;

  logic [SLOTS-1:0][SLOT_W-1:0] sendq;
  logic [SENDQ_W-1:0] sendq_level;
  logic [SLOT_W-1:0] send_head;

  ring_entry_t [RING_DEPTH-1:0] ring;
  logic [RING_W:0] ring_wr, ring_rd;
  logic [NTRK-1:0][RING_W:0] cmd_ptr, done_ptr;
  logic ring_full;
  logic issue_data, issue_one;
  logic [TAG_W-1:0] next_tag;

  always_comb begin
    one_last = (one_tail == '0) ? ONE_W'(ONE_DEPTH - 1) : one_tail - 1'b1;

    // Merge into the youngest entry once four entries wait and the tags run on
    one_merge = one_push && (32'(one_level) >= ONE_FULL) &&
        (one_tag == one_q[one_last].tag + TAG_W'(one_q[one_last].count)) &&
        (32'(one_q[one_last].count) < COUNT_MAX);

    send_head = sendq[0];
    ring_full = (ring_wr - ring_rd) == (RING_W + 1)'(RING_DEPTH);
    issue_data = !ring_full && (sendq_level != '0) &&
        ((slot_round[send_head] != '0) || (slot_tag[send_head] == next_tag));
    issue_one = !ring_full && !issue_data && (one_level != '0) && (one_q[one_head].tag == next_tag);

    retire_one_beat = ring[ring_rd[RING_W-1:0]].one_beat;
    retire_slot = ring[ring_rd[RING_W-1:0]].slot;
    retire_round = ring[ring_rd[RING_W-1:0]].user.round;

    // Hold a retirement while a one-beat record takes the statistics port
    retire = (ring_rd != ring_wr) && !one_push;
    for (int t = 0; t < NTRK; t++) begin
      if (done_ptr[t] == ring_rd) retire = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      one_head <= '0;
      one_tail <= '0;
      one_level <= '0;
      sendq <= '0;
      sendq_level <= '0;
      ring_wr <= '0;
      ring_rd <= '0;
      cmd_ptr <= '0;
      done_ptr <= '0;
      next_tag <= '0;
    end else begin
      // Send queue in completion order
      if (done_push) begin
        sendq[sendq_level-(issue_data?1 : 0)] <= done_slot;
      end
      if (issue_data) begin
        for (int i = 0; i < SLOTS - 1; i++) begin
          sendq[i] <= sendq[i+1];
        end
        if (done_push) begin
          sendq[sendq_level-1] <= done_slot;
        end
      end
      sendq_level <= sendq_level + SENDQ_W'(done_push) - SENDQ_W'(issue_data);

      // One-beat queue
      if (one_push) begin
        if (one_merge) begin
          one_q[one_last].count <= one_q[one_last].count + 1'b1;
          one_q[one_last].flags <= one_q[one_last].flags | one_flags;
        end else begin
          one_q[one_tail].tag <= one_tag;
          one_q[one_tail].count <= COUNT_W'(1);
          one_q[one_tail].flags <= one_flags;
          one_tail <= (32'(one_tail) == ONE_DEPTH - 1) ? '0 : one_tail + 1'b1;
        end
      end
      if (issue_one) begin
        one_head <= (32'(one_head) == ONE_DEPTH - 1) ? '0 : one_head + 1'b1;
      end
      one_level <= one_level + (ONE_W + 1)'(one_push && !one_merge) - (ONE_W + 1)'(issue_one);

      // Issue into the ring
      if (issue_data) begin
        ring[ring_wr[RING_W-1:0]].one_beat <= 1'b0;
        ring[ring_wr[RING_W-1:0]].slot <= send_head;
        ring[ring_wr[RING_W-1:0]].beats <= BEATS_W'(slot_bits[send_head] >> 3);
        ring[ring_wr[RING_W-1:0]].user <= '{
            count: COUNT_W'(1),
            missing: slot_missing[send_head],
            overrun: 1'b0,
            sync_fail: 1'b0,
            aborted: 1'b0,
            cut: slot_cut[send_head],
            round: slot_round[send_head],
            tag: slot_tag[send_head]
        };
        ring_wr <= ring_wr + 1'b1;
        if (slot_round[send_head] == '0) begin
          next_tag <= next_tag + 1'b1;
        end
      end else if (issue_one) begin
        ring[ring_wr[RING_W-1:0]].one_beat <= 1'b1;
        ring[ring_wr[RING_W-1:0]].slot <= '0;
        ring[ring_wr[RING_W-1:0]].beats <= BEATS_W'(1);
        ring[ring_wr[RING_W-1:0]].user <= '{
            count: one_q[one_head].count,
            missing: 1'b0,
            overrun: one_q[one_head].flags.overrun,
            sync_fail: one_q[one_head].flags.sync_fail,
            aborted: one_q[one_head].flags.aborted,
            cut: 1'b0,
            round: '0,
            tag: one_q[one_head].tag
        };
        ring_wr <= ring_wr + 1'b1;
        next_tag <= next_tag + one_q[one_head].count;
      end

      // Move the track pointers
      for (int t = 0; t < NTRK; t++) begin
        if (send_ready[t] && cmd_ptr[t] != ring_wr) begin
          cmd_ptr[t] <= cmd_ptr[t] + 1'b1;
        end
        if (sent[t]) begin
          done_ptr[t] <= done_ptr[t] + 1'b1;
        end
      end

      if (retire) begin
        ring_rd <= ring_rd + 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NTRK; t++) begin
      send[t] = '0;
      send[t].valid = (cmd_ptr[t] != ring_wr);
      send[t].slot = ring[cmd_ptr[t][RING_W-1:0]].slot;
      send[t].one_beat = ring[cmd_ptr[t][RING_W-1:0]].one_beat;
      send[t].beats = ring[cmd_ptr[t][RING_W-1:0]].beats;
      send[t].user = ring[cmd_ptr[t][RING_W-1:0]].user;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      one_push && !one_merge |-> 32'(one_level) < ONE_DEPTH)
  else $error("sol_itc_msg: one-beat queue overflow, a sector is lost");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_push |-> 32'(sendq_level) < SLOTS || issue_data)
  else $error("sol_itc_msg: send queue overflow");

  for (genvar t = 0; t < CFG.TRACKS; t++) begin : g_track_check
    assert property (@(posedge clk) disable iff (!rst_n) sent[t] |-> done_ptr[t] != cmd_ptr[t])
    else $error("sol_itc_msg: track %0d reports a message it never took", t);

    assert property (@(posedge clk) disable iff (!rst_n)
        send[t].valid && !send_ready[t] |=> $stable(
        send[t]
    ))
    else $error("sol_itc_msg: send command of track %0d changed while waiting", t);
  end
`endif

endmodule
