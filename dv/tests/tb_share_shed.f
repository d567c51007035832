dv/checkers/kvr_share_checker.sv
dv/tests/tb_share_shed.sv
