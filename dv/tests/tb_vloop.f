dv/checkers/kvr_vloop_checker.sv
dv/tests/tb_vloop.sv
