`verilator_config

// Every module includes the whole shared include files, so most of their
// localparams are unused in any one module.
lint_off -rule UNUSEDPARAM -file "*" -match "*'KVR_*"

// Register words reach the top level whole, and their reserved bits are
// left unread on purpose.
lint_off -rule UNUSEDSIGNAL -file "*kvr_top.v" -match "*'regs_*"

// Unit outputs that no unit reads in this build: the phase averages and
// the share heartbeat, and the trimmed on-times, which are for checkers.
lint_off -rule UNUSEDSIGNAL -file "*kvr_top.v" -match "*'share_phase_avg'*"
lint_off -rule UNUSEDSIGNAL -file "*kvr_top.v" -match "*'share_heartbeat'*"
lint_off -rule UNUSEDSIGNAL -file "*kvr_top.v" -match "*'dpwm_ontime_s5'*"

// The count of the wait for the mark is read by the lock checker only.
lint_off -rule UNUSEDSIGNAL -file "*kvr_lock.v" -match "*'lock_mark_wait'*"
