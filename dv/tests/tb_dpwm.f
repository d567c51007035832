dv/checkers/kvr_dpwm_checker.sv
dv/tests/tb_dpwm_model.sv
dv/tests/tb_dpwm.sv
