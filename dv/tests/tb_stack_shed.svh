task automatic run_shed_scenario(output bit handled);
  handled = 1'b0;
endtask
