// Latch register file against its cycle model, on a clock that changes phase in every step.
module rf_latch_harness #(
  parameter  int unsigned WIDTH  = 3,
  parameter  int unsigned DEPTH  = 4,
  parameter  int unsigned LATCHES_PER_GATE = 2,  // two gates for each word
  localparam int unsigned ADDR_W = $clog2(DEPTH),
  localparam int unsigned GATES  = (WIDTH + LATCHES_PER_GATE - 1) / LATCHES_PER_GATE
) (
  input logic i_we,
  input logic [ADDR_W-1:0] i_waddr,
  input logic [WIDTH-1:0] i_wdata,
  input logic [ADDR_W-1:0] i_raddr
);

  // CLOCK AND INPUTS
  // The inputs reach both arrays through registers on clk, so they change only in the step in
  // which clk rises, as the outputs of a synchronous design do.
  logic clk;
  logic we_r;
  logic [ADDR_W-1:0] waddr_r;
  logic [WIDTH-1:0] wdata_r;
  logic [ADDR_W-1:0] raddr_r;
  logic started_r;  // clk has risen

  rf_latch_clock u_clock (.clk(clk));

  initial started_r = 1'b0;

  always_ff @(posedge clk) begin
    we_r <= i_we;
    waddr_r <= i_waddr;
    wdata_r <= i_wdata;
    raddr_r <= i_raddr;
    started_r <= 1'b1;
  end

  // DESIGN
  logic [WIDTH-1:0] latch_rdata;
  logic [WIDTH-1:0] cycle_rdata;

  shk_rf_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LATCHES_PER_GATE(LATCHES_PER_GATE)
  ) u_latch (
    .clk(clk),
    .i_we(we_r),
    .i_waddr(waddr_r),
    .i_wdata(wdata_r),
    .i_raddr(raddr_r),
    .o_rdata(latch_rdata)
  );

  shk_rf_1r1w_cycle #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_cycle (
    .clk(clk),
    .i_we(we_r),
    .i_waddr(waddr_r),
    .i_wdata(wdata_r),
    .i_raddr(raddr_r),
    .o_rdata(cycle_rdata)
  );

  // START
  // The arrays have no reset. Both start with the same content, and every gate starts closed,
  // so no word opens before the first write. The assumption is on the gate's output, which is
  // low in a first high phase only if the gate's latch holds 0, and low in a low phase
  // whatever the latch holds. Nothing changes in either array before clk first rises.
  for (genvar w = 0; w < DEPTH; w++) begin : g_start
    always_comb begin
      if (!started_r) assume (u_latch.words[w] == u_cycle.mem_r[w]);
    end

    for (genvar g = 0; g < GATES; g++) begin : g_gate
      always_comb begin
        if (!started_r) assume (!u_latch.g_word[w].g_gate[g].u_gate.o_gclk);
      end
    end
  end

  // READ DATA
  // The clocked assertion takes the read data of the step before the edge, as a register does.
  always_ff @(posedge clk) begin
    a_rdata_edge : assert (latch_rdata == cycle_rdata);
  end

  always_comb begin
    if (clk) a_rdata_high : assert (latch_rdata == cycle_rdata);
  end

  // INDUCTION
  // Every word equals its cycle model's word in every step.
  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    always_comb begin
      inv_word : assert (u_latch.words[w] == u_cycle.mem_r[w]);
    end
  end

endmodule
