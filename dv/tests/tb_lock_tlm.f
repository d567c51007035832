dv/model/kvr_lock_tlm.sv
dv/tests/tb_lock_tlm.sv
