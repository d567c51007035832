dv/checkers/kvr_apb_checker.sv
dv/tests/tb_regs.sv
