// Sequencer and register tests over the AXI memory model and the APB driver.

task automatic run_ist_test(input string name, output bit found);
  found = 1'b0;
endtask
