+incdir+rtl/include
dv/bfm/kvr_frame_pkg.sv
dv/bfm/kvr_line_model.sv
dv/bfm/kvr_frame_encoder.sv
dv/bfm/kvr_frame_decoder.sv
dv/checkers/kvr_frame_checker.sv
dv/tests/tb_die_selftest.sv
