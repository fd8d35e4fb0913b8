// Whole-port tests: every feature on, frames in both directions

task automatic run_sys_test(input string name, output bit found);
  found = 1'b0;
endtask
