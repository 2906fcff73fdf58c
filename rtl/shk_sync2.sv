// Two-flop synchronizer for a single asynchronous input.
module shk_sync2 #(
  parameter bit RESET = 1'b0
) (
  input  logic clk,
  input  logic i_rst_n,
  input  logic i_d,
  output logic o_q
);

  logic meta_r;
  logic sync_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET;
      sync_r <= RESET;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

endmodule
