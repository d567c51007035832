[tasks]
rise
fall
cover_run

[options]
rise: mode bmc
fall: mode bmc
cover_run: mode cover
depth 60
multiclock off
timeout 1500

[engines]
rise: abc bmc3
fall: abc bmc3
cover_run: smtbmc yices

[script]
rise: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G RANKING=0
fall: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G RANKING=1
cover_run: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G RANKING=0
prep -top kvr_enum_formal
abstract -state -initstates 1 kvr_enum_formal/*enum_timer_q
abstract -state kvr_enum_formal/*entropy_lfsr_q

[files]
../rtl/include/kvr_widths.vh
../rtl/include/kvr_frames.vh
../rtl/include/kvr_states.vh
../rtl/kvr_enum_entropy.v
../rtl/kvr_enum_start.v
../rtl/kvr_enum_hear.v
../rtl/kvr_enum_commit.v
../rtl/kvr_enum_run.v
../rtl/kvr_enum_join.v
../rtl/kvr_enum_fault.v
../rtl/kvr_enum.v
kvr_enum_formal.sv
