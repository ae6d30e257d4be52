// AXI4-Stream port checks

module sol_tb_axis_check #(
    parameter int unsigned DATA_W           = 8,
    parameter int unsigned USER_W           = 1,
    parameter bit          DESIGN_IS_MASTER = 1'b1,
    parameter string       NAME             = "axis"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic [USER_W-1:0] tuser,
    input logic              tlast
);

  // Hold valid and payload until accepted
  property p_hold;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty

  property p_stable;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tuser
    ) && $stable(
        tlast
    );
  endproperty

  property p_known;
    @(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
        {tdata, tuser, tlast}
    );
  endproperty

  property p_control_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {tvalid, tready}
    );
  endproperty

  generate
    if (DESIGN_IS_MASTER) begin : g_master
      a_hold :
      assert property (p_hold)
      else $error("%s: tvalid dropped before acceptance", NAME);
      a_stable :
      assert property (p_stable)
      else $error("%s: payload changed while stalled", NAME);
      a_known :
      assert property (p_known)
      else $error("%s: unknown payload while valid", NAME);
    end
  endgenerate

  a_control_known :
  assert property (p_control_known)
  else $error("%s: unknown tvalid or tready", NAME);

  // Accept nothing during reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (DESIGN_IS_MASTER && tvalid !== 1'b0) begin
        $error("%s: tvalid not low in reset", NAME);
      end
      if (!DESIGN_IS_MASTER && tready !== 1'b0) begin
        $error("%s: tready not low in reset", NAME);
      end
    end
  end

endmodule
