dv/checkers/kvr_enum_checker.sv
dv/tests/tb_enum_bus.sv
dv/tests/tb_enum.sv
formal/kvr_enum_props.sv
