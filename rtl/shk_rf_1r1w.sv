// Flop register file with one write port and one combinational read port.
module shk_rf_1r1w #(
  parameter  int unsigned WIDTH  = 8,
  parameter  int unsigned DEPTH  = 16,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk,

  // write port
  input logic i_we,
  input logic [ADDR_W-1:0] i_waddr,
  input logic [WIDTH-1:0] i_wdata,

  // read port
  input logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  // Arrays above this size would need an SRAM macro, which a combinational read rules out.
  localparam int unsigned MAX_FLOP_BITS = 4096;

  if (WIDTH * DEPTH > MAX_FLOP_BITS) begin : g_too_large
    $error(
        "shk_rf_1r1w: %0d x %0d bits exceed the %0d-bit limit for flop arrays",
        DEPTH,
        WIDTH,
        MAX_FLOP_BITS
    );
  end

  logic [WIDTH-1:0] mem_r[DEPTH];

  // STORAGE
  always_ff @(posedge clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // A read of the address being written returns the old word until the end of the cycle.
  assign o_rdata = mem_r[i_raddr];

  // ASSERTIONS
  a_waddr_range :
  assert property (@(posedge clk) i_we |-> 32'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) 32'(i_raddr) < DEPTH);

endmodule
