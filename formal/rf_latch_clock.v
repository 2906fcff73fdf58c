// Clock of the latch register-file proof, which changes phase in every step of the global clock.
module rf_latch_clock (
  output reg clk
);

  always @($global_clock) begin
    clk <= !clk;
  end

endmodule
