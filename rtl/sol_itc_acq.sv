// Scheduler acquisition queue

module sol_itc_acq
  import sol_pkg::*;
#(
    parameter type sync_evt_t = sol_sync_evt_t
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 sector_start,
    input  sync_evt_t                            sync_evt,
    input  logic                                 wr_first,
    input  logic                                 writer_busy,
    output logic                                 head_valid,
    output logic                                 head_good,
    output logic      [   TAG_W-1:0]             head_tag,
    output logic                                 head_missing,
    output logic      [         1:0]             head_reader_flags,
    output logic      [NREADERS-1:0][SKEW_W-1:0] head_skew,
    output logic                                 pop_bad,
    output logic                                 pop_sync_fail,
    output logic                                 pop_aborted
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef enum logic [1:0] {
    ACQ_PEND,
    ACQ_GOOD,
    ACQ_FAIL,
    ACQ_ABORT
  } acq_status_e;

  logic [TAG_W-1:0] tag_count;
  logic [DEPTH-1:0][TAG_W-1:0] entry_tag;
  acq_status_e [DEPTH-1:0] entry_status;
  logic [DEPTH-1:0] entry_missing;
  logic [DEPTH-1:0][1:0] entry_reader_flags;
  logic [DEPTH-1:0][NREADERS-1:0][SKEW_W-1:0] entry_skew;
  logic [PTR_W:0] head, tail, resolved;
  logic [PTR_W-1:0] head_index;
  logic push;

  assign push = sector_start;
  assign head_index = head[PTR_W-1:0];
  assign head_valid = (head != resolved);
  assign head_good = head_valid && (entry_status[head_index] == ACQ_GOOD);
  assign head_tag = entry_tag[head_index];
  assign head_missing = entry_missing[head_index];
  assign head_reader_flags = entry_reader_flags[head_index];
  assign head_skew = entry_skew[head_index];
  assign pop_sync_fail = (entry_status[head_index] == ACQ_FAIL);
  assign pop_aborted = (entry_status[head_index] == ACQ_ABORT);

  // Hand a failed sector on only when no older sector is at the writer, to keep tag order
  assign pop_bad = head_valid && !writer_busy && !wr_first && (pop_sync_fail || pop_aborted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count <= '0;
      head <= '0;
      tail <= '0;
      resolved <= '0;
      entry_status <= {DEPTH{ACQ_PEND}};
    end else begin
      if (push) begin
        tag_count <= tag_count + 1'b1;
        tail <= tail + 1'b1;
        entry_status[tail[PTR_W-1:0]] <= ACQ_PEND;
      end

      // Record the sync outcome of the oldest unresolved sector
      if (sync_evt.valid && resolved != tail) begin
        resolved <= resolved + 1'b1;
        if (sync_evt.sync_fail) begin
          entry_status[resolved[PTR_W-1:0]] <= ACQ_FAIL;
        end else if (sync_evt.aborted) begin
          entry_status[resolved[PTR_W-1:0]] <= ACQ_ABORT;
        end else begin
          entry_status[resolved[PTR_W-1:0]] <= ACQ_GOOD;
        end
      end

      if ((wr_first && head_valid) || pop_bad) begin
        head <= head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_tag[tail[PTR_W-1:0]] <= tag_count;
    end
    if (sync_evt.valid) begin
      entry_missing[resolved[PTR_W-1:0]] <= |sync_evt.missing;
      entry_reader_flags[resolved[PTR_W-1:0]] <= {|sync_evt.no_estimate, |sync_evt.skew_fix};
      entry_skew[resolved[PTR_W-1:0]] <= sync_evt.skew;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (tail - head) < (PTR_W + 1)'(DEPTH))
  else $error("sol_itc_acq: acquisition queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) sync_evt.valid |-> resolved != tail)
  else $error("sol_itc_acq: sync outcome without a sector");

  assert property (@(posedge clk) disable iff (!rst_n) wr_first |-> head_good && !writer_busy)
  else $error("sol_itc_acq: first data bit without a synchronized sector");
`endif

endmodule
