dv/checkers/kvr_seq_checker.sv
dv/tests/tb_seq_model.sv
dv/tests/tb_seq_order.sv
