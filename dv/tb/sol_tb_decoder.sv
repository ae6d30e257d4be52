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
    output logic                  done
);

  localparam int unsigned KEYS = 1 << (TAG_W + ROUND_W);

  int                          ready_pct;
  int                          stall_from;
  int                          stall_cycles;
  int                          stall_every;
  string                       dir;
  string                       path;
  int                          fd;
  int                          sent;
  bit                          received      [KEYS];
  logic          [  TAG_W-1:0] verdict_tag;
  logic          [ROUND_W-1:0] verdict_round;
  logic                        verdict_pass;
  int                          verdict_beats;
  logic          [ BEAT_W-1:0] beat_data;
  sol_ext_user_t               user;

  // Read the sink settings
  initial begin
    ready_pct    = 100;
    stall_from   = -1;
    stall_cycles = 0;
    stall_every  = 32'h7fff_ffff;
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("stall_from=%d", stall_from));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("stall_every=%d", stall_every));
    for (int k = 0; k < KEYS; k++) begin
      received[k] = 1'b0;
    end
  end

  // Drive a random ready with an optional stall window, repeated every stall_every cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_tready <= 1'b0;
    end else if (stall_from >= 0 && int'(cycle) >= stall_from
                 && (int'(cycle) - stall_from) % stall_every < stall_cycles) begin
      llr_tready <= 1'b0;
    end else begin
      llr_tready <= ($urandom_range(99) < ready_pct);
    end
  end

  // Record finished messages
  always @(posedge clk) begin
    if (msg_done) begin
      received[{msg_tag, msg_round}] <= 1'b1;
    end
  end

  // Send each scripted verdict after its message has left
  initial begin
    ext_tvalid = 1'b0;
    ext_tdata  = '0;
    ext_tuser  = '0;
    ext_tlast  = 1'b0;
    done       = 1'b0;
    sent       = 0;
    fd         = 0;
    if ($value$plusargs("verdicts=%s", dir)) begin
      path = $sformatf("%s/verdict_t%0d.txt", dir, TRACK);
      fd   = $fopen(path, "r");
    end
    if (fd == 0) begin
      done = 1'b1;
    end else begin
      $display("decoder %0d: verdicts from %s", TRACK, path);
      while ($fscanf(
          fd, "V %h %h %h %d\n", verdict_tag, verdict_round, verdict_pass, verdict_beats
      ) == 4) begin
        while (!received[{
          verdict_tag, verdict_round
        }]) begin
          @(posedge clk);
        end
        received[{verdict_tag, verdict_round}] = 1'b0;
        user.tag = verdict_tag;
        user.round = verdict_round;
        user.pass = verdict_pass;
        for (int beat = 0; beat < verdict_beats; beat++) begin
          if ($fscanf(fd, "%h\n", beat_data) != 1) begin
            $fatal(1, "decoder %0d: verdict file ends inside a message", TRACK);
          end
          ext_tvalid <= 1'b1;
          ext_tdata  <= beat_data;
          ext_tuser  <= user;
          ext_tlast  <= (beat == verdict_beats - 1);
          @(posedge clk);
          while (!(ext_tready && rst_n)) begin
            @(posedge clk);
          end
          ext_tvalid <= 1'b0;
          ext_tlast  <= 1'b0;
        end
        sent++;
        $display("decoder %0d: verdict tag %0d round %0d pass %0d sent at cycle %0d", TRACK,
                 verdict_tag, verdict_round, verdict_pass, cycle);
      end
      $fclose(fd);
      done = 1'b1;
    end
  end

endmodule
