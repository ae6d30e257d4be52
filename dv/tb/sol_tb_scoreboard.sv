// LLR message scoreboard for one track

module sol_tb_scoreboard
  import sol_pkg::*;
  import sol_tb_pkg::*;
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

  localparam int unsigned SHOW_LIMIT = 4;
  localparam int unsigned KEY_W = TAG_W + ROUND_W;
  localparam int unsigned MAX_ALTS = 16;

  // Expected message and its chain of alternatives
  typedef struct {
    sol_llr_user_t user;
    int            beats;
    int            first;
    int            next_alt;
  } message_t;

  message_t                       expected     [$];
  logic          [    BEAT_W-1:0] expected_data[$];
  int                             order        [$];
  int                             retry        [logic [KEY_W-1:0]];
  bit                             finished     [logic [KEY_W-1:0]];
  string                          path;
  string                          token;
  bit                             in_reset;
  int                             lost;
  int                             fd;
  logic          [LLR_USER_W-1:0] header_user;
  int                             header_beats;
  logic          [    BEAT_W-1:0] beat_data;
  int                             head;
  int                             retry_left;
  int                             beat;
  int                             bad_beats;
  bit                             bad_user;
  int                             merged;
  bit                             from_order;
  int                             candidates   [$];
  bit                             cand_ok      [MAX_ALTS];
  bit                             beat_bad;
  int                             chosen;
  int                             alts;
  sol_llr_user_t                  seen;
  sol_llr_user_t                  want;

  // Load the expected messages
  initial begin
    passed     = 0;
    failed     = 0;
    extra      = 0;
    head       = 0;
    beat       = 0;
    bad_beats  = 0;
    bad_user   = 1'b0;
    merged     = 0;
    in_reset   = 1'b1;
    lost       = 0;
    retry_left = 0;
    fd = open_expected($sformatf("scoreboard %0d", TRACK), $sformatf("exp_t%0d.txt", TRACK), path);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token == "R") begin
        order.push_back(expected.size());
        expected.push_back('{user: '0, beats: 0, first: expected_data.size(), next_alt: -1});
        continue;
      end
      if ((token != "M" && token != "A") || $fscanf(fd, "%h %d\n", header_user, header_beats) != 2) begin
        $fatal(1, "scoreboard %0d: %s is malformed near message %0d", TRACK, path, expected.size());
      end
      want = sol_llr_user_t'(header_user);

      // Chain an alternative to the last message, file a retry round by its key
      if (token == "A") begin
        alts = expected.size() - 1;
        while (expected[alts].next_alt >= 0) begin
          alts = expected[alts].next_alt;
        end
        expected[alts].next_alt = expected.size();
      end else if (want.round != 0) begin
        retry[{want.tag, want.round}] = expected.size();
        retry_left++;
      end else begin
        order.push_back(expected.size());
      end
      expected.push_back('{user: header_user, beats: header_beats, first: expected_data.size(),
                           next_alt: -1});
      for (int k = 0; k < header_beats; k++) begin
        if ($fscanf(fd, "%h\n", beat_data) != 1) begin
          $fatal(1, "scoreboard %0d: %s ends inside a message", TRACK, path);
        end
        expected_data.push_back(beat_data);
      end
    end
    $fclose(fd);
    $display("scoreboard %0d: %0d messages in order and %0d retry rounds expected", TRACK,
             order.size(), retry_left);
  end

  assign done = (head >= order.size()) && (retry_left == 0);

  // Pick the expected message for a first beat
  // Round-0 and one-beat messages must come in tag order, and a retry round only after the round
  // before it has left on this track.
  function automatic int first_of(input sol_llr_user_t user, output bit ordered);
    ordered = 1'b0;
    if (user.round != 0) begin
      if (!retry.exists({user.tag, user.round})) begin
        $display("scoreboard %0d: FAIL unexpected round %0d of tag %0d at cycle %0d", TRACK,
                 user.round, user.tag, cycle);
        return -1;
      end
      if (finished.exists({user.tag, user.round})) begin
        $display("scoreboard %0d: FAIL round %0d of tag %0d leaves twice at cycle %0d", TRACK,
                 user.round, user.tag, cycle);
        return -1;
      end
      if (!finished.exists({user.tag, user.round - ROUND_W'(1)})) begin
        $display("scoreboard %0d: FAIL round %0d of tag %0d before its round %0d at cycle %0d",
                 TRACK, user.round, user.tag, user.round - 1, cycle);
        return -1;
      end
      return retry[{user.tag, user.round}];
    end
    ordered = 1'b1;
    return (head < order.size()) ? order[head] : -1;
  endfunction

  // Compare every accepted beat
  always @(posedge clk) begin
    msg_done <= 1'b0;

    // Skip to the messages after the reset mark when the design is reset
    if (!rst_n && !in_reset && head < order.size()) begin
      lost = 0;
      while (head + lost < order.size() && expected[order[head+lost]].beats != 0) begin
        lost++;
      end
      if (head + lost >= order.size()) begin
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
      candidates.delete();
    end
    in_reset = !rst_n;

    if (rst_n && tvalid && tready) begin
      seen = sol_llr_user_t'(tuser);

      // Find the candidates on the first beat
      if (beat == 0) begin
        candidates.delete();
        chosen = first_of(seen, from_order);
        if (chosen >= 0 && expected[chosen].beats == 0) begin
          if (extra < SHOW_LIMIT) begin
            $display("scoreboard %0d: FAIL beat before the expected reset at cycle %0d", TRACK,
                     cycle);
          end
          chosen = -1;
        end
        if (chosen < 0 && from_order && head >= order.size() && extra < SHOW_LIMIT) begin
          $display("scoreboard %0d: FAIL extra beat tag %0d round %0d at cycle %0d", TRACK,
                   seen.tag, seen.round, cycle);
        end
        for (int index = chosen; index >= 0; index = expected[index].next_alt) begin
          if (candidates.size() < MAX_ALTS) begin
            cand_ok[candidates.size()] = 1'b1;
            candidates.push_back(index);
          end
        end
        merged = 0;
      end

      if (candidates.size() == 0) begin
        extra <= extra + 1;
        beat = tlast ? 0 : beat + 1;
      end else begin
        want = expected[candidates[0]].user;

        // Expand a merged one-beat message over the expected ones it stands for
        if (beat == 0 && from_order && expected[candidates[0]].beats == 1 && seen.count > 1) begin
          merged = int'(seen.count) - 1;
          for (int k = 1; k <= merged; k++) begin
            if (head + k >= order.size() || expected[order[head+k]].beats != 1
                || expected[order[head+k]].user.tag != want.tag + TAG_W'(k)) begin
              $display(
                  "scoreboard %0d: FAIL merged count %0d at tag %0d covers no run of one-beat messages",
                  TRACK, seen.count, want.tag);
              bad_user = 1'b1;
              merged   = 0;
              break;
            end
          end
        end

        // Keep the candidates that still match
        beat_bad = 1'b0;
        for (int c = 0; c < candidates.size(); c++) begin
          want = expected[candidates[c]].user;
          if (merged != 0) begin
            for (int k = 1; k <= merged; k++) begin
              want.aborted |= expected[order[head+k]].user.aborted;
              want.sync_fail |= expected[order[head+k]].user.sync_fail;
              want.overrun |= expected[order[head+k]].user.overrun;
            end
            want.count = seen.count;
          end
          if (seen !== want || beat >= expected[candidates[c]].beats
              || tdata !== expected_data[expected[candidates[c]].first+beat]
              || tlast !== (beat == expected[candidates[c]].beats - 1)) begin
            cand_ok[c] = 1'b0;
            beat_bad |= (c == 0);
          end
        end
        chosen = -1;
        for (int c = candidates.size() - 1; c >= 0; c--) begin
          if (cand_ok[c]) begin
            chosen = c;
          end
        end
        want = expected[candidates[0]].user;
        if (beat_bad && chosen < 0) begin
          if (bad_beats < SHOW_LIMIT) begin
            $display(
                "scoreboard %0d: FAIL message tag %0d round %0d beat %0d tuser %h data %h tlast %b, expected tuser %h data %h at cycle %0d",
                TRACK, want.tag, want.round, beat, seen, tdata, tlast, want,
                (beat < expected[candidates[0]].beats) ?
                expected_data[expected[candidates[0]].first+beat] : '0, cycle);
          end
          bad_beats++;
        end

        // Close the message on its last beat
        if (tlast || beat >= expected[candidates[0]].beats - 1) begin
          if (chosen < 0 || bad_user) begin
            failed <= failed + 1;
            $display("scoreboard %0d: message tag %0d round %0d FAILED (%0d beats differ from %s)",
                     TRACK, want.tag, want.round, bad_beats,
                     candidates.size() > 1 ? "the first of its alternatives" : "the model");
          end else begin
            passed <= passed + 1;
            $display(
                "scoreboard %0d: message tag %0d round %0d matched%s, %0d beats, cycle %0d", TRACK,
                want.tag, want.round,
                candidates.size() > 1 ? $sformatf(" (alternative %0d of %0d)", chosen,
                                                  candidates.size()) : "", beat + 1, cycle);
          end
          finished[{want.tag, want.round}] = 1'b1;
          if (!from_order) begin
            retry_left--;
          end else begin
            head <= head + 1 + merged;
          end
          msg_done  <= 1'b1;
          msg_tag   <= want.tag;
          msg_round <= want.round;
          beat      = 0;
          bad_beats = 0;
          bad_user  = 1'b0;
          candidates.delete();
        end else begin
          beat = beat + 1;
        end
      end
    end
  end

endmodule
