// LLR message scoreboard for one track

module sol_tb_scoreboard
  import sol_pkg::*;
#(
    parameter int unsigned TRACK = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [          31:0] cycle,
    input  logic                  tvalid,
    input  logic                  tready,
    input  logic [    BEAT_W-1:0] tdata,
    input  logic [LLR_USER_W-1:0] tuser,
    input  logic                  tlast,
    output logic                  msg_done,
    output logic [     TAG_W-1:0] msg_tag,
    output logic [   ROUND_W-1:0] msg_round,
    output logic                  done,
    output int                    passed,
    output int                    failed,
    output int                    extra
);

  typedef struct {
    sol_llr_user_t user;
    int            beats;
    int            first;
  } message_t;

  localparam int unsigned SHOW_LIMIT = 4;

  message_t                       expected     [$];
  logic          [    BEAT_W-1:0] expected_data[$];
  string                          dir;
  string                          path;
  string                          token;
  bit                             in_reset;
  int                             lost;
  int                             fd;
  logic          [LLR_USER_W-1:0] header_user;
  int                             header_beats;
  logic          [    BEAT_W-1:0] beat_data;
  int                             head;
  int                             beat;
  int                             bad_beats;
  bit                             bad_user;
  int                             merged;
  sol_llr_user_t                  seen;
  sol_llr_user_t                  want;

  // Load the expected messages
  initial begin
    passed    = 0;
    failed    = 0;
    extra     = 0;
    head      = 0;
    beat      = 0;
    bad_beats = 0;
    bad_user  = 1'b0;
    merged    = 0;
    in_reset  = 1'b1;
    lost      = 0;
    if (!$value$plusargs("expected=%s", dir)) begin
      $fatal(1, "scoreboard %0d: no +expected folder given", TRACK);
    end
    path = $sformatf("%s/exp_t%0d.txt", dir, TRACK);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "scoreboard %0d: cannot open %s", TRACK, path);
    end
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token == "R") begin
        expected.push_back('{user: '0, beats: 0, first: expected_data.size()});
        continue;
      end
      if (token != "M" || $fscanf(fd, "%h %d\n", header_user, header_beats) != 2) begin
        $fatal(1, "scoreboard %0d: %s is malformed near message %0d", TRACK, path, expected.size());
      end
      expected.push_back('{user: header_user, beats: header_beats, first: expected_data.size()});
      for (int k = 0; k < header_beats; k++) begin
        if ($fscanf(fd, "%h\n", beat_data) != 1) begin
          $fatal(1, "scoreboard %0d: %s ends inside a message", TRACK, path);
        end
        expected_data.push_back(beat_data);
      end
    end
    $fclose(fd);
    $display("scoreboard %0d: %0d messages expected", TRACK, expected.size());
  end

  assign done = (head >= expected.size());

  // Compare every accepted beat
  always @(posedge clk) begin
    msg_done <= 1'b0;

    // Skip to the messages after the reset mark when the design is reset
    if (!rst_n && !in_reset && head < expected.size()) begin
      lost = 0;
      while (head + lost < expected.size() && expected[head+lost].beats != 0) begin
        lost++;
      end
      if (head + lost >= expected.size()) begin
        $display("scoreboard %0d: FAIL reset at cycle %0d with no reset mark in the expected file",
                 TRACK, cycle);
        failed <= failed + 1;
      end else begin
        $display(
            "scoreboard %0d: reset at cycle %0d, %0d messages lost, %0d beats of a partial one",
            TRACK, cycle, lost, beat);
        head <= head + lost + 1;
      end
      beat = 0;
      bad_beats = 0;
      bad_user = 1'b0;
    end
    in_reset = !rst_n;

    if (rst_n && tvalid && tready && head < expected.size() && expected[head].beats == 0) begin
      if (extra < SHOW_LIMIT) begin
        $display("scoreboard %0d: FAIL beat before the expected reset at cycle %0d", TRACK, cycle);
      end
      extra <= extra + 1;
    end else if (rst_n && tvalid && tready) begin
      seen = sol_llr_user_t'(tuser);
      if (head >= expected.size()) begin
        if (extra < SHOW_LIMIT) begin
          $display("scoreboard %0d: FAIL extra beat tag %0d round %0d at cycle %0d", TRACK,
                   seen.tag, seen.round, cycle);
        end
        extra <= extra + 1;
      end else begin
        want   = expected[head].user;

        // A merged one-beat message stands for count consecutive expected ones
        merged = 0;
        if (expected[head].beats == 1 && seen.count > 1) begin
          merged = int'(seen.count) - 1;
          for (int k = 1; k <= merged; k++) begin
            if (head + k >= expected.size() || expected[head+k].beats != 1
                || expected[head+k].user.tag != want.tag + TAG_W'(k)) begin
              $display(
                  "scoreboard %0d: FAIL merged count %0d at tag %0d covers no run of one-beat messages",
                  TRACK, seen.count, want.tag);
              bad_user = 1'b1;
              merged   = 0;
              break;
            end
            want.aborted |= expected[head+k].user.aborted;
            want.sync_fail |= expected[head+k].user.sync_fail;
            want.overrun |= expected[head+k].user.overrun;
          end
          if (merged != 0) begin
            want.count = seen.count;
          end
        end

        if (seen !== want) begin
          if (!bad_user) begin
            $display("scoreboard %0d: FAIL message %0d beat %0d tuser %h, expected %h at cycle %0d",
                     TRACK, head, beat, seen, want, cycle);
          end
          bad_user = 1'b1;
        end
        if (tdata !== expected_data[expected[head].first+beat]) begin
          if (bad_beats < SHOW_LIMIT) begin
            $display(
                "scoreboard %0d: FAIL message %0d (tag %0d round %0d) beat %0d data %h, expected %h",
                TRACK, head, want.tag, want.round, beat, tdata,
                expected_data[expected[head].first+beat]);
          end
          bad_beats++;
        end
        if (tlast !== (beat == expected[head].beats - 1)) begin
          $display("scoreboard %0d: FAIL message %0d beat %0d tlast %b, expected %0d beats", TRACK,
                   head, beat, tlast, expected[head].beats);
          bad_user = 1'b1;
        end

        // Close the message on its last beat
        if (tlast || beat == expected[head].beats - 1) begin
          if (bad_user || bad_beats != 0) begin
            failed <= failed + 1;
            $display("scoreboard %0d: message %0d tag %0d round %0d FAILED (%0d bad beats)", TRACK,
                     head, want.tag, want.round, bad_beats);
          end else begin
            passed <= passed + 1;
            $display("scoreboard %0d: message %0d tag %0d round %0d matched, %0d beats, cycle %0d",
                     TRACK, head, want.tag, want.round, beat + 1, cycle);
          end
          msg_done  <= 1'b1;
          msg_tag   <= want.tag;
          msg_round <= want.round;
          head      <= head + 1 + merged;
          beat      = 0;
          bad_beats = 0;
          bad_user  = 1'b0;
        end else begin
          beat = beat + 1;
        end
      end
    end
  end

endmodule
