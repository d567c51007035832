[tasks]
start
ring
lose
reset
start_long
faults_long
reelect
reelect_lose
unique

[options]
start: mode bmc
start: depth 30
start: timeout 1500
ring: mode bmc
ring: depth 32
ring: timeout 1500
lose: mode bmc
lose: depth 32
lose: timeout 1500
reset: mode bmc
reset: depth 32
reset: timeout 1500
start_long: mode bmc
start_long: depth 52
start_long: timeout 7200
faults_long: mode bmc
faults_long: depth 44
faults_long: timeout 7200
reelect: mode bmc
reelect: depth 84
reelect: timeout 7200
reelect_lose: mode bmc
reelect_lose: depth 84
reelect_lose: timeout 7200
unique: mode prove
unique: timeout 7200
multiclock off

[engines]
start: abc bmc3
ring: abc bmc3
lose: abc bmc3
reset: abc bmc3
start_long: abc bmc3
faults_long: abc bmc3
reelect: abc bmc3
reelect_lose: abc bmc3
unique: abc pdr

[script]
start: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G RELEASE_MAX=6
ring: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G STUCK_RING=1
lose: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G LOSE_FRAME=1
reset: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G RESET_MAX=12
start_long: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G RELEASE_MAX=6 -G FINISH_CYCLES=44
faults_long: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G STUCK_RING=1 -G LOSE_FRAME=1 -G RESET_MAX=12
reelect: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G TICK_CYCLES=4 -G LEADER_LOSS=1 -G ELECT_CYCLES=48
reelect_lose: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G TICK_CYCLES=4 -G LEADER_LOSS=1 -G ELECT_CYCLES=48 -G LOSE_FRAME=1
unique: read_slang -I . kvr_widths.vh kvr_frames.vh kvr_states.vh kvr_enum_entropy.v kvr_enum_start.v kvr_enum_hear.v kvr_enum_commit.v kvr_enum_run.v kvr_enum_join.v kvr_enum_fault.v kvr_enum.v kvr_enum_formal.sv --top kvr_enum_formal -G HOP_MAX=1 -G SEQ_MAX=1 -G RELEASE_MAX=6
prep -top kvr_enum_formal
abstract -state kvr_enum_formal/*entropy_lfsr_q
abstract -state kvr_enum_formal/*run_tick_q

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
