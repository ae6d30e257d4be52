// Hard-decision check against the written bits for one track

module sol_tb_bit_check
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
    output int                    errors,
    output int                    below_floor,
    output int                    bits,
    output int                    messages,
    output int                    unmatched,
    output int                    undelivered
);

  localparam int unsigned EPOCH_KEYS = 1 << TAG_W;
  localparam int MAX_SHIFT = 3;
  localparam int MAX_LISTED = 4;

  logic          [     7:0] written        [$];
  int                       first_beat     [int];
  int                       sector_beats   [int];
  bit                       due            [int];
  bit                       delivered      [int];
  int                       due_flag;
  string                    path;
  string                    token;
  int                       fd;
  int                       epoch;
  int                       tag;
  int                       beats;
  logic          [     7:0] beat_bits;
  bit                       in_reset;
  bit                       skipping;
  int                       key;
  int                       beat;
  int                       message_errors;
  int                       message_below_floor;
  int                       listed;
  string                    faults;
  int                       llr_floor;
  int                       magnitude;
  sol_llr_user_t            user;
  logic signed   [LLRW-1:0] llr;
  bit                       decided        [$];
  bit                       check_shifts;
  int                       shift_errors   [2*MAX_SHIFT+1];
  int                       best_shift;
  int                       position;
  string                    shift_line;

  // Load the written bits of every sector, keyed by reset epoch and tag
  initial begin
    errors      = 0;
    below_floor = 0;
    bits        = 0;
    messages    = 0;
    unmatched   = 0;
    undelivered = 0;
    epoch       = 0;
    beat        = 0;
    skipping    = 1'b0;
    in_reset    = 1'b1;
    check_shifts = $test$plusargs("check_alignment");
    llr_floor   = 0;
    if ($value$plusargs("llr_floor=%d", llr_floor)) begin
      $display("bit check %0d: every decision needs an LLR magnitude of at least %0d", TRACK, llr_floor);
    end
    fd = open_expected($sformatf("bit check %0d", TRACK), $sformatf("bits_t%0d.txt", TRACK), path);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token != "S" || $fscanf(fd, "%d %d %d %d\n", epoch, tag, beats, due_flag) != 4) begin
        $fatal(1, "bit check %0d: %s is malformed near sector %0d", TRACK, path, first_beat.num());
      end
      key               = epoch * EPOCH_KEYS + tag;
      first_beat[key]   = written.size();
      sector_beats[key] = beats;
      due[key]          = due_flag != 0;
      undelivered += due_flag != 0 ? 1 : 0;
      for (int k = 0; k < beats; k++) begin
        if ($fscanf(fd, "%h\n", beat_bits) != 1) begin
          $fatal(1, "bit check %0d: %s ends inside a sector", TRACK, path);
        end
        written.push_back(beat_bits);
      end
    end
    $fclose(fd);
    epoch = 0;
    $display("bit check %0d: written bits of %0d sectors loaded, %0d due to deliver decisions",
             TRACK, first_beat.num(), undelivered);
  end

  // Count the wrong hard decisions of every data message
  always @(posedge clk) begin

    // Start a new epoch of tags at every reset and drop a partly seen message
    if (!rst_n && !in_reset) begin
      epoch++;
      beat     = 0;
      skipping = 1'b0;
    end
    in_reset = !rst_n;

    if (rst_n && tvalid && tready) begin
      if (beat == 0) begin
        user           = sol_llr_user_t'(tuser);
        key            = epoch * EPOCH_KEYS + int'(user.tag);
        message_errors = 0;
        message_below_floor = 0;
        listed         = 0;
        faults         = "";
        decided.delete();
        skipping       = user.aborted || user.sync_fail || user.overrun;
        if (!skipping && !first_beat.exists(key)) begin
          $display("bit check %0d: FAIL tag %0d round %0d has no written sector", TRACK, user.tag,
                   user.round);
          unmatched++;
          skipping = 1'b1;
        end
      end

      if (!skipping && beat < sector_beats[key]) begin
        beat_bits = written[first_beat[key]+beat];
        for (int i = 0; i < BEAT_LLRS; i++) begin
          llr       = tdata[LLRW*i+:LLRW];
          magnitude = llr < 0 ? -int'(llr) : int'(llr);
          if ((llr > 0) != beat_bits[i]) begin
            message_errors++;
          end else if (magnitude < llr_floor) begin
            message_below_floor++;
          end

          // List the first wrong or unconfident decisions with their LLRs
          if (((llr > 0) != beat_bits[i] || magnitude < llr_floor) && listed < MAX_LISTED) begin
            faults = $sformatf("%s bit %0d (written %0d, llr %0d)", faults, BEAT_LLRS * beat + i,
                               beat_bits[i], llr);
            listed++;
          end
          decided.push_back(llr > 0);
        end
      end

      if (tlast) begin
        if (!skipping) begin
          if (beat + 1 != sector_beats[key]) begin
            $display("bit check %0d: FAIL tag %0d round %0d has %0d beats, the written sector %0d",
                     TRACK, user.tag, user.round, beat + 1, sector_beats[key]);
            unmatched++;
          end
          $display("bit check %0d: tag %0d round %0d, %0d bit errors in %0d bits at cycle %0d",
                   TRACK, user.tag, user.round, message_errors, BEAT_LLRS * (beat + 1), cycle);
          if (message_below_floor != 0) begin
            $display("bit check %0d: FAIL tag %0d round %0d has %0d right decisions below the LLR floor %0d",
                     TRACK, user.tag, user.round, message_below_floor, llr_floor);
          end
          if (listed != 0) begin
            $display("bit check %0d: tag %0d round %0d first faults:%s", TRACK, user.tag, user.round, faults);
          end

          // Count the errors against the written bits moved by up to three bits either way
          if (check_shifts) begin
            shift_line = "";
            best_shift = 0;
            for (int s = -MAX_SHIFT; s <= MAX_SHIFT; s++) begin
              shift_errors[s+MAX_SHIFT] = 0;
              for (int i = 0; i < decided.size(); i++) begin
                position = i + s;
                if (position >= 0 && position < BEAT_LLRS * sector_beats[key]
                    && decided[i] != written[first_beat[key]+position/BEAT_LLRS][position%BEAT_LLRS]) begin
                  shift_errors[s+MAX_SHIFT]++;
                end
              end
              shift_line = $sformatf("%s %0d", shift_line, shift_errors[s+MAX_SHIFT]);
            end
            for (int s = -MAX_SHIFT; s <= MAX_SHIFT; s++) begin
              if (s != 0 && shift_errors[s+MAX_SHIFT] <= shift_errors[MAX_SHIFT]) begin
                best_shift = s;
              end
            end
            if (best_shift != 0) begin
              $display("bit check %0d: FAIL tag %0d round %0d is not aligned, errors at shifts -3 to 3:%s",
                       TRACK, user.tag, user.round, shift_line);
              unmatched++;
            end else begin
              $display("bit check %0d: tag %0d round %0d aligned, errors at shifts -3 to 3:%s", TRACK,
                       user.tag, user.round, shift_line);
            end
          end
          if (due[key] && !delivered.exists(key)) begin
            undelivered--;
          end
          delivered[key] = 1'b1;
          errors += message_errors;
          below_floor += message_below_floor;
          bits += BEAT_LLRS * (beat + 1);
          messages++;
        end
        beat     = 0;
        skipping = 1'b0;
      end else begin
        beat++;
      end
    end
  end

endmodule
