// Transparent latch for the TAP output pins.
module shk_latch (
  input  logic i_en,  // transparent while high
  input  logic i_d,
  output logic o_q
);

  always_latch begin
    if (i_en) begin
      o_q = i_d;
    end
  end

endmodule
