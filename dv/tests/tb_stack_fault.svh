task automatic run_fault_scenario(output bit handled);
  handled = 1'b0;
endtask
