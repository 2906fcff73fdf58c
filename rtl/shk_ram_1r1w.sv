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

  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] rdata_r;

  // STORAGE
  shk_rf_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_array (
    .clk(clk),
    .i_we(i_we),
    .i_waddr(i_waddr),
    .i_wdata(i_wdata),
    .i_raddr(i_raddr),
    .o_rdata(array_rdata)
  );

  // A read of the address being written returns the old word.
  always_ff @(posedge clk) begin
    if (i_re) begin
      rdata_r <= array_rdata;
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
  a_raddr_range :
  assert property (@(posedge clk) i_re |-> 32'(i_raddr) < DEPTH);

endmodule
