`include "l2_smoke.svh"

task automatic run_test(input string name);
  case (name)
    "l2_smoke": test_l2_smoke();
    default: test_fail($sformatf("no test named %s", name));
  endcase
endtask
