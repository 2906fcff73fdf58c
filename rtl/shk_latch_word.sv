// Word of transparent latches that share one gate.
module shk_latch_word #(
  parameter int unsigned WIDTH = 8
) (
  input  logic i_gate,  // transparent while high
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  // A word that opens on a clock edge must change only after the registers on that edge have
  // sampled it, so the latch takes a nonblocking assignment. It is written with an event list
  // because Verilator runs a nonblocking assignment in always_latch as a blocking one.
  always @(i_gate or i_d) begin
    if (i_gate) begin
      o_q <= i_d;
    end
  end

endmodule
