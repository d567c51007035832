dv/model/kvr_pid_tlm.sv
dv/tests/tb_vloop_tlm.sv
