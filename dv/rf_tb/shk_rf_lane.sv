// One register file under test, with its stimulus, a flop reference and the read checks.
`timescale 1ns / 1ps

module shk_rf_lane #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter realtime CLK_PERIOD = 15.625ns
) (
    input logic clk,
    input shk_rf_tb_pkg::pattern_e pattern,
    output int errors,
    output int checks,
    output int next_cycle_reads,
    output int same_cycle_reads,
    output int idle_write_reads
);
  import shk_rf_tb_pkg::*;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // DUT
  logic we = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [WIDTH-1:0] rdata;

  shk_rf_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rf (
      .clk(clk),
      .i_we(we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // REFERENCE
  // A word written in a cycle is seen from the next one, and a read in the write
  // cycle sees the old word. Words never written are not compared.
  logic [WIDTH-1:0] model [DEPTH];
  bit written [DEPTH] = '{default: 1'b0};

  always @(posedge clk) begin
    if (we) begin
      model[waddr] <= wdata;
      written[waddr] <= 1'b1;
    end
  end

  // STIMULUS
  // Inputs change by nonblocking assignment at the rising edge, as the registers
  // that drive the wrapper in the design do.
  int fill_next = 0;
  int hammer_word = 0;
  pattern_e pattern_last = PAT_IDLE;

  localparam int unsigned RANDOM_W = (WIDTH + 31) / 32 * 32;

  function automatic logic [WIDTH-1:0] random_word();
    logic [RANDOM_W-1:0] word;
    for (int bit_index = 0; bit_index < RANDOM_W; bit_index += 32) word[bit_index+:32] = $urandom;
    case ($urandom_range(7))
      0: word = '0;
      1: word = '1;
      default: ;
    endcase
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  always_ff @(posedge clk) begin
    logic next_we;
    logic [ADDR_W-1:0] next_waddr;
    logic [ADDR_W-1:0] next_raddr;
    int word;
    word = hammer_word;
    if (pattern == PAT_HAMMER && (pattern_last != PAT_HAMMER || $urandom_range(15) == 0))
      word = $urandom_range(DEPTH - 1);
    hammer_word <= word;
    next_we = 1'b0;
    next_waddr = random_address();
    next_raddr = random_address();
    case (pattern)
      PAT_FILL: begin
        next_we = 1'b1;
        next_waddr = ADDR_W'(fill_next % DEPTH);
        next_raddr = waddr;
        fill_next <= fill_next + 1;
      end
      PAT_RANDOM: next_we = $urandom_range(1);
      PAT_NEXT_CYCLE: begin
        next_we = 1'b1;
        next_raddr = waddr;
      end
      PAT_SAME_CYCLE: begin
        next_we = 1'b1;
        next_raddr = next_waddr;
      end
      PAT_HAMMER: begin
        next_we = 1'b1;
        next_waddr = ADDR_W'(word);
        next_raddr = ADDR_W'(word);
      end
      PAT_IDLE_WRITE: begin
        next_we = 1'b0;
        next_raddr = waddr;
      end
      PAT_MIXED: begin
        next_we = $urandom_range(3) != 0;
        if ($urandom_range(2) == 0) next_waddr = waddr;
        case ($urandom_range(3))
          0: next_raddr = next_waddr;
          1: next_raddr = waddr;
          default: ;
        endcase
      end
      default: ;
    endcase
    pattern_last <= pattern;
    we <= next_we;
    waddr <= next_waddr;
    wdata <= random_word();
    raddr <= next_raddr;
  end

  // READ CHECKS
  // The read data is taken by a flop at the edge that ends its cycle, the edge at
  // which a written word opens in a latch array. It is also compared just before
  // that edge, so that a value settled too late and a value taken too early are
  // told apart.
  logic [WIDTH-1:0] sampled;
  logic [WIDTH-1:0] sampled_expected;
  logic [ADDR_W-1:0] sampled_raddr;
  logic sampled_valid = 1'b0;
  logic sampled_next_cycle;
  logic sampled_same_cycle;
  logic sampled_idle_write;
  logic [WIDTH-1:0] sampled_wdata;
  logic [WIDTH-1:0] sampled_wdata_last;
  logic we_last = 1'b0;
  logic [ADDR_W-1:0] waddr_last = '0;
  logic [WIDTH-1:0] wdata_last;

  always_ff @(posedge clk) begin
    sampled <= rdata;
    sampled_expected <= model[raddr];
    sampled_raddr <= raddr;
    sampled_valid <= written[raddr];
    sampled_next_cycle <= we_last && waddr_last == raddr;
    sampled_same_cycle <= we && waddr == raddr;
    sampled_idle_write <= !we_last && waddr_last == raddr;
    sampled_wdata <= wdata;
    sampled_wdata_last <= wdata_last;
    we_last <= we;
    waddr_last <= waddr;
    wdata_last <= wdata;
  end

  initial begin
    errors = 0;
    checks = 0;
    next_cycle_reads = 0;
    same_cycle_reads = 0;
    idle_write_reads = 0;
  end

  always @(negedge clk) begin
    if (sampled_valid) begin
      checks++;
      if (sampled_next_cycle) next_cycle_reads++;
      if (sampled_same_cycle) same_cycle_reads++;
      if (sampled_idle_write) idle_write_reads++;
      if (sampled !== sampled_expected) begin
        errors++;
        if (errors <= 10)
          $display("ERROR [%0t] %0d x %0d: word %0d taken at the edge as %h, expected %h%s%h%s%h%s",
                 $time, WIDTH, DEPTH, sampled_raddr, sampled, sampled_expected,
                 sampled_same_cycle ? " (written in the read cycle with " : " (write data ",
                 sampled_wdata, sampled_same_cycle ? ", write data of the cycle before " :
                 ", of the cycle before ", sampled_wdata_last, ")");
      end
    end
  end

  always @(negedge clk) begin
    #(CLK_PERIOD / 2 - 0.01ns);
    if (written[raddr] && rdata !== model[raddr]) begin
      errors++;
      if (errors <= 10)
        $display("ERROR [%0t] %0d x %0d: word %0d reads %h before the edge, expected %h", $time, WIDTH,
               DEPTH, raddr, rdata, model[raddr]);
    end
  end

endmodule
