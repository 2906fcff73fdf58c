// Register-file RAM with one write and one registered read port.
module shk_ram_1r1w #(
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
  input logic i_re,
  input logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  // Arrays above this size would go to an SRAM macro, which this wrapper does not yet map.
  localparam int unsigned MAX_FLOP_BITS = 4096;

  if (WIDTH * DEPTH > MAX_FLOP_BITS) begin : g_too_large
    $error(
        "shk_ram_1r1w: %0d x %0d bits exceed the %0d-bit limit for flop arrays",
        DEPTH,
        WIDTH,
        MAX_FLOP_BITS
    );
  end

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // STORAGE
  always_ff @(posedge clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // A read of the address being written returns the old word.
  always_ff @(posedge clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
  a_waddr_range :
  assert property (@(posedge clk) i_we |-> 32'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) i_re |-> 32'(i_raddr) < DEPTH);

endmodule
