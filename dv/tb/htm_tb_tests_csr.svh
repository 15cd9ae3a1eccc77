// REGISTER, COUNTER AND RESET TESTS
task automatic tests_csr(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
