// Clock gate with the enable latched while the clock is low.
module shk_clock_gate (
  input  logic clk,
  input  logic i_enable,
  output logic o_gclk
);

`ifdef SYNTHESIS
  // Synthesis builds the latch and AND below from a plain latch and an AND cell, which the
  // clock tree would not treat as a gate, so the library's integrated gate is placed here.
  sg13g2_lgcp_1 u_cell (
    .CLK(clk),
    .GATE(i_enable),
    .GCLK(o_gclk)
  );
`else
  logic enable_l;

  always_latch begin
    if (!clk) begin
      enable_l = i_enable;
    end
  end

  // The gated clock rises in the same step as clk, because the latch is closed by then.
  assign o_gclk = clk & enable_l;
`endif

endmodule
