// Error counting, the end of a test, the watchdog and the system reset.

int tb_error_count = 0;

function automatic void tb_error(string msg); /*verilator no_inline_task*/
  tb_error_count++;
  $error("[%0t] %s", $time, msg);
endfunction

task automatic tb_finish(); /*verilator no_inline_task*/
  if (tb_error_count == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED (%0d errors)", tb_error_count);
  end
  $finish;
endtask

task automatic wait_cycles(int n); /*verilator no_inline_task*/
  repeat (n) @(posedge clk);
endtask

// WATCHDOG
initial begin : watchdog
  int limit;
  limit = 2_000_000;
  void'($value$plusargs("WATCHDOG=%d", limit));
  repeat (limit) @(posedge clk);
  $fatal(1, "watchdog expired after %0d cycles", limit);
end

// SYSTEM RESET
// The release is a nonblocking write on a rising edge, so the DUT samples
// the reset low at that edge and high from the next one. A caller already on a
// rising edge sets now, so that the reset is sampled at the next one.
task automatic sys_reset(int cycles, bit now = 1'b0); /*verilator no_inline_task*/
  if (!now) @(posedge clk);
  i_rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  i_rst_n <= 1'b1;
  tap_model_reset_all();
  net_model_reset();
endtask
