// Latch register file with one write port and one combinational read port.
module shk_rf_1r1w #(
  parameter  int unsigned WIDTH  = 8,
  parameter  int unsigned DEPTH  = 16,
  parameter  int unsigned LATCHES_PER_GATE = 16,  // load of one clock gate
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
  localparam int unsigned MAX_LATCH_BITS = 4096;
  localparam int unsigned GATES = (WIDTH + LATCHES_PER_GATE - 1) / LATCHES_PER_GATE;

  if (WIDTH * DEPTH > MAX_LATCH_BITS) begin : g_too_large
    $error(
        "shk_rf_1r1w: %0d x %0d bits exceed the %0d-bit limit for latch arrays",
        DEPTH,
        WIDTH,
        MAX_LATCH_BITS
    );
  end

  if (LATCHES_PER_GATE == 0) begin : g_no_gate_load
    $error("shk_rf_1r1w: LATCHES_PER_GATE must be at least 1");
  end

  logic [WIDTH-1:0] wdata_r;
  logic [DEPTH-1:0] word_write;
  logic [DEPTH-1:0][WIDTH-1:0] words;

  // WRITE REGISTER
  // The data is held for the cycle after the write, in which the word's latches are open.
  always_ff @(posedge clk) begin
    wdata_r <= i_wdata;
  end

  // STORAGE
  // The gates take the decoded write while the clock is low, so a word written in one cycle
  // opens in the high phase of the next and closes on its falling edge with wdata_r steady.
  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    assign word_write[w] = i_we & (i_waddr == ADDR_W'(w));

    for (genvar g = 0; g < GATES; g++) begin : g_gate
      localparam int unsigned LOW = g * LATCHES_PER_GATE;
      localparam int unsigned BITS = (WIDTH - LOW < LATCHES_PER_GATE) ? WIDTH - LOW :
                                                                        LATCHES_PER_GATE;
      logic gclk;

      shk_clock_gate u_gate (
        .clk(clk),
        .i_enable(word_write[w]),
        .o_gclk(gclk)
      );

      shk_latch_word #(
        .WIDTH(BITS)
      ) u_latches (
        .i_gate(gclk),
        .i_d(wdata_r[LOW+:BITS]),
        .o_q(words[w][LOW+:BITS])
      );
    end
  end

  // A read of the word being written returns the old word until the end of the cycle, and the
  // new word in the next cycle through its open latches.
  assign o_rdata = words[i_raddr];

  // ASSERTIONS
  a_waddr_range :
  assert property (@(posedge clk) i_we |-> 32'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) 32'(i_raddr) < DEPTH);

  // An unwritten word is x, and a write in reset can copy it into another word, so the written
  // data is compared with its x bits.
  a_read_after_write :
  assert property (@(posedge clk) i_we |=>
    i_raddr != $past(i_waddr) || o_rdata === $past(i_wdata));

  for (genvar w = 0; w < DEPTH; w++) begin : g_check
    a_word_written :
    assert property (@(posedge clk) word_write[w] |=> words[w] === $past(i_wdata));

    a_word_held :
    assert property (@(posedge clk) !word_write[w] && !$isunknown(words[w]) |=>
      $stable(words[w]));
  end

endmodule
