// Sector latency monitor

module sol_tb_latency
  import sol_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [          31:0]               cycle,
    input  logic [   NTRACKS-1:0]               tvalid,
    input  logic [   NTRACKS-1:0]               tready,
    input  logic [   NTRACKS-1:0][LLR_USER_W-1:0] tuser,
    input  logic [   NTRACKS-1:0]               tlast,
    output int                                  expected,
    output int                                  measured,
    output int                                  failed,
    output int                                  worst,
    output longint                              total,
    output int                                  limit,
    output int                                  sector_clocks
);

  string                       path;
  int                          fd;
  int                          line_tag;
  int                          line_clock;
  int                          last_sample  [int];
  logic          [NTRACKS-1:0] tracks_done  [int];
  sol_llr_user_t               user;
  int                          latency;

  // Load the last-sample clock of every data sector
  initial begin
    expected      = 0;
    measured      = 0;
    failed        = 0;
    worst         = 0;
    total         = 0;
    limit         = 0;
    sector_clocks = 1;
    void'($value$plusargs("latency_limit=%d", limit));
    void'($value$plusargs("sector_clocks=%d", sector_clocks));
    if ($value$plusargs("last_sample=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "latency: cannot open %s", path);
      end
      while ($fscanf(fd, "%d %d\n", line_tag, line_clock) == 2) begin
        last_sample[line_tag] = line_clock;
      end
      $fclose(fd);
      expected = last_sample.num();
      $display("latency: %0d sectors to measure, limit %0d clocks", expected, limit);
    end
  end

  // Time the last beat of every round-0 data message against the sector's last sample
  // The stimulus line of a clock is driven after that clock's edge, so the design takes it one clock later.
  always @(posedge clk) begin
    if (rst_n && expected != 0) begin
      for (int t = 0; t < NTRACKS; t++) begin
        if (tvalid[t] && tready[t]) begin
          user = sol_llr_user_t'(tuser[t]);
          if (user.round == 0 && last_sample.exists(int'(user.tag))) begin
            if (tlast[t] && (user.cut || user.overrun || user.aborted || user.sync_fail)) begin
              $display("latency: FAIL tag %0d on track %0d carries flags cut %b overrun %b aborted %b sync_fail %b",
                       user.tag, t, user.cut, user.overrun, user.aborted, user.sync_fail);
              failed++;
            end
            if (tlast[t] && !(user.overrun || user.aborted || user.sync_fail)) begin
              if (!tracks_done.exists(int'(user.tag))) begin
                tracks_done[int'(user.tag)] = '0;
              end
              tracks_done[int'(user.tag)][t] = 1'b1;
              if (&tracks_done[int'(user.tag)]) begin
                latency = int'(cycle) - (last_sample[int'(user.tag)] + 1);
                measured++;
                total += latency;
                if (latency > worst) begin
                  worst = latency;
                end
                $display("latency: tag %0d last beat at cycle %0d, %0d clocks after its last sample (%.3f T)",
                         user.tag, cycle, latency, real'(latency) / sector_clocks);
                if (limit != 0 && latency > limit) begin
                  $display("latency: FAIL tag %0d took %0d clocks, above the limit of %0d", user.tag,
                           latency, limit);
                  failed++;
                end
              end
            end
          end
        end
      end
    end
  end

endmodule
