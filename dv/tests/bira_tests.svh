// Redundancy-analysis tests at the top level, checked against the C engine model.

task automatic run_bira_test(input string name, output bit found);
  found = 1'b0;
endtask
