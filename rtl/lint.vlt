`verilator_config

// Every module includes the whole shared include files, so most of their
// localparams are unused in any one module.
lint_off -rule UNUSEDPARAM -file "*" -match "*'KVR_*"

// Register words reach the top level whole, and their reserved bits are
// left unread on purpose.
lint_off -rule UNUSEDSIGNAL -file "*kvr_top.v" -match "*'regs_*"
