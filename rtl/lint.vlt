`verilator_config

// Every module includes the whole shared include files, so most of their
// localparams are unused in any one module.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh"
