dv/checkers/kvr_prot_checker.sv
dv/tests/tb_prot.sv
