// Testbench of the register-file wrapper at the engines' size and two small ones.
`timescale 1ns / 1ps

module shk_rf_tb;
  import shk_rf_tb_pkg::*;

  localparam realtime CLK_PERIOD = 15.625ns;
  localparam int LANES = 3;
  localparam string SIZES[LANES] = '{"234 x 8", "8 x 16", "5 x 3"};

  logic clk = 1'b0;
  pattern_e pattern = PAT_IDLE;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // LANES
  int errors[LANES];
  int checks[LANES];
  int next_cycle_reads[LANES];
  int same_cycle_reads[LANES];
  int idle_write_reads[LANES];

  shk_rf_lane #(
      .WIDTH(234),
      .DEPTH(8),
      .CLK_PERIOD(CLK_PERIOD)
  ) u_engine_size (
      .clk(clk),
      .pattern(pattern),
      .errors(errors[0]),
      .checks(checks[0]),
      .next_cycle_reads(next_cycle_reads[0]),
      .same_cycle_reads(same_cycle_reads[0]),
      .idle_write_reads(idle_write_reads[0])
  );

  shk_rf_lane #(
      .WIDTH(8),
      .DEPTH(16),
      .CLK_PERIOD(CLK_PERIOD)
  ) u_default_size (
      .clk(clk),
      .pattern(pattern),
      .errors(errors[1]),
      .checks(checks[1]),
      .next_cycle_reads(next_cycle_reads[1]),
      .same_cycle_reads(same_cycle_reads[1]),
      .idle_write_reads(idle_write_reads[1])
  );

  shk_rf_lane #(
      .WIDTH(5),
      .DEPTH(3),
      .CLK_PERIOD(CLK_PERIOD)
  ) u_odd_size (
      .clk(clk),
      .pattern(pattern),
      .errors(errors[2]),
      .checks(checks[2]),
      .next_cycle_reads(next_cycle_reads[2]),
      .same_cycle_reads(same_cycle_reads[2]),
      .idle_write_reads(idle_write_reads[2])
  );

  // PATTERNS
  task automatic run_pattern(pattern_e next, int cycles);
    @(posedge clk);
    pattern <= next;
    repeat (cycles - 1) @(posedge clk);
  endtask

  task automatic test_directed();
    run_pattern(PAT_FILL, 32);
    run_pattern(PAT_IDLE, 8);
    run_pattern(PAT_NEXT_CYCLE, 400);
    run_pattern(PAT_SAME_CYCLE, 400);
    run_pattern(PAT_IDLE_WRITE, 200);
    run_pattern(PAT_HAMMER, 400);
    run_pattern(PAT_FILL, 16);
    run_pattern(PAT_HAMMER, 50);
    run_pattern(PAT_IDLE_WRITE, 50);
    run_pattern(PAT_RANDOM, 1000);
  endtask

  task automatic test_random();
    pattern_e choice;
    run_pattern(PAT_FILL, 16);
    repeat (400) begin
      choice = pattern_e'($urandom_range(PAT_MIXED));
      if ($urandom_range(1)) choice = PAT_MIXED;
      run_pattern(choice, $urandom_range(60, 1));
    end
  endtask

  // TEST DISPATCH
  initial begin : main
    string name;
    int failed;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    failed = 0;
    case (name)
      "rf_directed": test_directed();
      "rf_random": test_random();
      default: begin
        $error("no test named '%s'", name);
        failed++;
      end
    endcase
    run_pattern(PAT_IDLE, 4);
    for (int lane = 0; lane < LANES; lane++) begin
      $display("%s: %0d checks, %0d of a word written in the cycle before, %0d of the word being written, %0d after a cycle with the write enable low, %0d errors",
               SIZES[lane], checks[lane], next_cycle_reads[lane], same_cycle_reads[lane],
               idle_write_reads[lane], errors[lane]);
      failed += errors[lane];
      if (checks[lane] == 0 || next_cycle_reads[lane] == 0 || same_cycle_reads[lane] == 0 ||
          idle_write_reads[lane] == 0) begin
        $display("%s: a kind of read was never checked", SIZES[lane]);
        failed++;
      end
    end
    if (failed == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", failed);
    $finish;
  end

endmodule
