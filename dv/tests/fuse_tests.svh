// Fuse-manager tests: power-on load, Apply and Program against the C fuse model.

task automatic run_fuse_test(input string name, output bit found);
  found = 1'b0;
endtask
