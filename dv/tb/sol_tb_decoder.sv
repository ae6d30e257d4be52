// LDPC decoder model for one track

module sol_tb_decoder
  import sol_pkg::*;
#(
    parameter int unsigned TRACK = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cycle,

    // LLR stream from the design
    input  logic llr_tvalid,
    output logic llr_tready,

    // Messages completed by the scoreboard
    input logic               msg_done,
    input logic [  TAG_W-1:0] msg_tag,
    input logic [ROUND_W-1:0] msg_round,

    // Verdict stream to the design
    output logic                  ext_tvalid,
    input  logic                  ext_tready,
    output logic [    BEAT_W-1:0] ext_tdata,
    output logic [EXT_USER_W-1:0] ext_tuser,
    output logic                  ext_tlast,
    output logic                  done,
    output int                    lost
);

  localparam int unsigned KEY_W = TAG_W + ROUND_W;

  typedef struct {
    logic [KEY_W-1:0]   trigger;
    sol_ext_user_t      user;
    int                 beats;
    int                 first;
    int                 not_before;
    bit                 after_reset;
  } verdict_t;

  int                           ready_pct;
  bit                           ready_in_reset;
  int                           releases;
  logic                         was_operating;
  string                        kind;
  int                           gap_pct;
  int                           stall_from;
  int                           stall_cycles;
  int                           stall_every;
  string                        dir;
  string                        path;
  int                           fd;
  int                           sent;
  int                           offered;
  int                           taken = 0;
  verdict_t                     script     [$];
  logic          [BEAT_W-1:0]   script_data[$];
  bit                           used       [];
  logic          [ KEY_W-1:0]   finished   [$];
  logic          [ TAG_W-1:0]   trigger_tag;
  logic          [ROUND_W-1:0]  trigger_round;
  logic          [ TAG_W-1:0]   verdict_tag;
  logic          [ROUND_W-1:0]  verdict_round;
  logic                         verdict_pass;
  int                           verdict_beats;
  int                           not_before;
  logic          [ BEAT_W-1:0]  beat_data;
  logic          [ KEY_W-1:0]   key;

  // Read the sink settings and the verdict script
  initial begin
    ready_pct    = 100;
    gap_pct      = 0;
    stall_from   = -1;
    stall_cycles = 0;
    stall_every  = 32'h7fff_ffff;
    fd           = 0;
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("verdict_gap_pct=%d", gap_pct));
    void'($value$plusargs("stall_from=%d", stall_from));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("stall_every=%d", stall_every));
    ready_in_reset = $test$plusargs("ready_in_reset");
    releases       = 0;
    was_operating  = 1'b0;
    if ($value$plusargs("verdicts=%s", dir)) begin
      path = $sformatf("%s/verdict_t%0d.txt", dir, TRACK);
      fd   = $fopen(path, "r");
    end
    if (fd != 0) begin
      while ($fscanf(
          fd,
          "%s %h %h %h %h %h %d %d\n",
          kind,
          trigger_tag,
          trigger_round,
          verdict_tag,
          verdict_round,
          verdict_pass,
          verdict_beats,
          not_before
      ) == 8) begin
        script.push_back('{trigger: {trigger_tag, trigger_round},
                           user: '{tag: verdict_tag, round: verdict_round, pass: verdict_pass},
                           beats: verdict_beats, first: script_data.size(), not_before: not_before,
                           after_reset: (kind == "R")});
        for (int beat = 0; beat < verdict_beats; beat++) begin
          if ($fscanf(fd, "%h\n", beat_data) != 1) begin
            $fatal(1, "decoder %0d: %s ends inside a verdict", TRACK, path);
          end
          script_data.push_back(beat_data);
        end
      end
      $fclose(fd);
      $display("decoder %0d: %0d verdicts from %s", TRACK, script.size(), path);
    end
    used = new[script.size()];
  end

  // Drive a random ready with an optional stall window, repeated every stall_every cycles
  // A sink may hold TREADY high in reset, which makes a transfer in reset visible to the checks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_tready <= ready_in_reset;
    end else if (stall_from >= 0 && int'(cycle) >= stall_from
                 && (int'(cycle) - stall_from) % stall_every < stall_cycles) begin
      llr_tready <= 1'b0;
    end else begin
      llr_tready <= ($urandom_range(99) < ready_pct);
    end
  end

  // Count the first clock edges of operation after each reset
  always @(posedge clk) begin
    was_operating <= (rst_n === 1'b1);
    if (rst_n === 1'b1 && !was_operating) begin
      releases <= releases + 1;
    end
  end

  // Count the beats that the stream takes
  always @(posedge clk) begin
    if (rst_n === 1'b1 && ext_tvalid === 1'b1 && ext_tready === 1'b1) begin
      taken <= taken + 1;
    end
  end

  // Queue finished messages in the order they left
  always @(posedge clk) begin
    if (msg_done) begin
      finished.push_back({msg_tag, msg_round});
    end
  end

  // Drop the stream's valid before a clock in which no beat is offered
  task automatic idle_stream();
    ext_tvalid <= 1'b0;
    ext_tlast  <= 1'b0;
  endtask

  // Send one verdict, with random gaps between its beats
  // A beat's valid stays set into the next beat, because Verilator can let a clear made
  // later in the loop body win over a set made after it in the same time step.
  task automatic send_verdict(input int index);
    for (int beat = 0; beat < script[index].beats; beat++) begin
      while ($urandom_range(99) < gap_pct) begin
        idle_stream();
        @(posedge clk);
      end
      ext_tvalid <= 1'b1;
      ext_tdata  <= script_data[script[index].first+beat];
      ext_tuser  <= script[index].user;
      ext_tlast  <= (beat == script[index].beats - 1);
      @(posedge clk);
      while (!(ext_tready && rst_n)) begin
        @(posedge clk);
      end
      offered++;
    end
    sent++;
    $display("decoder %0d: verdict tag %0d round %0d pass %0d (%0d beats) sent at cycle %0d", TRACK,
             script[index].user.tag, script[index].user.round, script[index].user.pass,
             script[index].beats, cycle);
  endtask

  // Answer every finished message with the verdicts that it triggers, in script order
  initial begin
    ext_tvalid = 1'b0;
    ext_tdata  = '0;
    ext_tuser  = '0;
    ext_tlast  = 1'b0;
    done       = 1'b0;
    lost       = 0;
    sent       = 0;
    offered    = 0;
    #0;
    while (sent < script.size()) begin
      idle_stream();
      @(posedge clk);

      // Offer the R verdicts from the first clock edge of operation after a reset in mid-traffic
      if (rst_n === 1'b1 && !was_operating && releases > 0) begin
        for (int index = 0; index < script.size(); index++) begin
          if (!used[index] && script[index].after_reset) begin
            used[index] = 1'b1;
            $display("decoder %0d: offering verdict tag %0d in the first clock after reset at cycle %0d",
                     TRACK, script[index].user.tag, cycle);
            send_verdict(index);
          end
        end
      end
      if (finished.size() == 0) begin
        continue;
      end
      key = finished.pop_front();
      for (int index = 0; index < script.size(); index++) begin
        if (!used[index] && !script[index].after_reset && script[index].trigger == key) begin
          used[index] = 1'b1;
          while (int'(cycle) < script[index].not_before) begin
            idle_stream();
            @(posedge clk);
          end
          send_verdict(index);
        end
      end
    end
    idle_stream();

    // Check that the stream took every beat that was offered
    @(posedge clk);
    lost = offered - taken;
    if (lost != 0) begin
      $display("decoder %0d: FAIL %0d verdict beats offered, %0d taken on the stream", TRACK, offered, taken);
    end
    done = 1'b1;
  end

endmodule
