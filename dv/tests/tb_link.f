dv/checkers/kvr_link_checker.sv
dv/tests/tb_link_line.sv
dv/tests/tb_link.sv
