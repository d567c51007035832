dv/model/kvr_lock_tlm.sv
dv/checkers/kvr_lock_checker.sv
dv/tests/tb_lock.sv
dv/tests/tb_lock_model.sv
