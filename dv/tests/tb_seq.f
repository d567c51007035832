dv/checkers/kvr_seq_checker.sv
dv/tests/tb_seq.sv
