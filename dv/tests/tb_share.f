dv/checkers/kvr_share_checker.sv
dv/tests/tb_share.sv
