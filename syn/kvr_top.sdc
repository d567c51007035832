# Die clock, 425 MHz
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays. The sample buses and APB are synchronous to clk. The shared
# lines and RIN are asynchronous and enter through synchronizers, so their
# budget only keeps the first flop's input path short.
set sync_inputs [list paddr* psel penable pwrite pwdata* isense_i* isense_valid_i* verr_i* verr_valid_i]
set async_inputs [list data_i sync_i alert_i rin_i]
set all_outs [all_outputs]

set_input_delay -clock clk -max 700 [get_ports $sync_inputs]
set_input_delay -clock clk -min 50 [get_ports $sync_inputs]
set_input_delay -clock clk -max 700 [get_ports $async_inputs]
set_input_delay -clock clk -min 50 [get_ports $async_inputs]
set_input_delay -clock clk -max 700 [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
set_output_delay -clock clk -max 700 $all_outs
set_output_delay -clock clk -min 50 $all_outs

# The reset is asynchronous and released through the reset synchronizer, so
# its port delays are given only to keep every port constrained.
set_false_path -from [get_ports rst_n]

# Port drive and load. Every input but the clock is taken as driven by the
# platform's BUFx2, a weak driver, so that input transitions are no sharper
# than on-chip ones. Every output is taken to drive 20 fF, an I/O cell's input
# and some 100 um of route to it at about 0.17 fF/um. The clock port has no
# driving cell, because the clock tree places its root cell at the port.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk]]
set_load 20 $all_outs
