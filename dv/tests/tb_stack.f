+incdir+rtl/include
+incdir+dv/tests
dv/bfm/kvr_frame_pkg.sv
dv/model/kvr_stack_tlm.sv
dv/bfm/kvr_line_model.sv
dv/bfm/kvr_stage_model.sv
dv/bfm/kvr_plant.sv
dv/bfm/kvr_adc_model.sv
dv/bfm/kvr_apb_bfm.sv
dv/bfm/kvr_frame_decoder.sv
dv/checkers/kvr_pwm_checker.sv
dv/checkers/kvr_frame_checker.sv
dv/checkers/kvr_enum_checker.sv
dv/tests/tb_stack.sv
