// Recovery counter, stream gate change replacement and sequence wrap tests

task automatic run_frer_test(input string name, output bit found);
  found = 1'b0;
endtask
