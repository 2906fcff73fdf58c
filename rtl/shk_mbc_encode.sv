// Lowest and highest failing I/O and the more-than-two flag of one failing read.
module shk_mbc_encode #(
  parameter int unsigned WIDTH = 64,
  localparam int unsigned INDEX_W = $clog2(WIDTH),
  localparam int unsigned PAD_W = 1 << INDEX_W
) (
  input  logic [WIDTH-1:0] i_bits,
  output logic [INDEX_W-1:0] o_first,
  output logic [INDEX_W-1:0] o_last,
  output logic o_more
);

  // BALANCED TREE
  // Node n covers nodes 2n and 2n+1, and the leaves sit at PAD_W to 2 PAD_W - 1.
  logic any_set[2*PAD_W];
  logic two_set[2*PAD_W];
  logic three_set[2*PAD_W];
  logic [INDEX_W-1:0] low[2*PAD_W];
  logic [INDEX_W-1:0] high[2*PAD_W];

  always_comb begin
    for (int unsigned n = 0; n < PAD_W; n++) begin
      any_set[PAD_W+n] = (n < WIDTH) ? i_bits[n] : 1'b0;
      two_set[PAD_W+n] = 1'b0;
      three_set[PAD_W+n] = 1'b0;
      low[PAD_W+n] = '0;
      high[PAD_W+n] = '0;
    end
    any_set[0] = 1'b0;
    two_set[0] = 1'b0;
    three_set[0] = 1'b0;
    low[0] = '0;
    high[0] = '0;

    for (int unsigned height = 1; height <= INDEX_W; height++) begin
      for (int unsigned n = PAD_W >> height; n < (PAD_W >> (height - 1)); n++) begin
        any_set[n] = any_set[2*n] | any_set[2*n+1];
        two_set[n] = two_set[2*n] | two_set[2*n+1] | (any_set[2*n] & any_set[2*n+1]);
        three_set[n] = three_set[2*n] | three_set[2*n+1] | (two_set[2*n] & any_set[2*n+1]) |
            (any_set[2*n] & two_set[2*n+1]);
        low[n] = any_set[2*n] ? low[2*n] : (low[2*n+1] | INDEX_W'(1 << (height - 1)));
        high[n] = any_set[2*n+1] ? (high[2*n+1] | INDEX_W'(1 << (height - 1))) : high[2*n];
      end
    end
  end

  assign o_first = low[1];
  assign o_last = high[1];
  assign o_more = three_set[1];

endmodule
