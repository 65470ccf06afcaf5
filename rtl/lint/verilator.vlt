`verilator_config
// Macro models are trusted simulation views
lint_off -rule UNUSEDSIGNAL -file "*/dv/macros/*"
// Every module includes the shared constant files and uses only a few of them; Verilator
// reports the unused ones against the including file, so the rule is off for the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/*"
// The synchronizer's flops take the raw reset asynchronously and drive the synchronized
// reset of every unit, which is the intended structure of the wrapper
lint_off -rule SYNCASYNCNET -file "*rtl/common/jc_rst_sync.v"
