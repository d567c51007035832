dv/checkers/kvr_enum_checker.sv
dv/tests/tb_enum_bus.sv
dv/tests/tb_enum.sv
dv/checkers/kvr_enum_stack_checker.sv
