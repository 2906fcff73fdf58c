// Cycle model of the register-file wrapper: the flop array of release 1.4.
module shk_rf_1r1w_cycle #(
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

  logic [WIDTH-1:0] mem_r[DEPTH];

  // STORAGE
  always_ff @(posedge clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // A read of the address being written returns the old word until the end of the cycle.
  assign o_rdata = mem_r[i_raddr];

endmodule
