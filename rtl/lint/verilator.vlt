`verilator_config
// Macro models are trusted simulation views
lint_off -rule UNUSEDSIGNAL -file "*/dv/macros/*"
// Every module includes the shared constant files and uses only a few of them; Verilator
// reports the unused ones against the including file, so the rule is off for the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/*"
// The synchronizer's flops take the raw reset asynchronously and drive the synchronized
// reset of every unit, which is the intended structure of the wrapper
lint_off -rule SYNCASYNCNET -file "*rtl/common/jc_rst_sync.v"
// The APB port flops and the error interrupt flop of jc_biu take the synchronized reset at a
// clock edge, so that those outputs never change between edges, and every other flop takes it
// asynchronously. In the lint of jc_core the net is the synchronizer's output, waived above.
lint_off -rule SYNCASYNCNET -file "*rtl/jc_biu/jc_biu.v" -match "*'rst_ni'*"
// jc_rob's sleep_o stays wired in jc_core for the checkers bound there, and jc_dc takes
// sleep_next_o instead, so no RTL reads the net
lint_off -rule UNUSEDSIGNAL -file "*rtl/jc_core.v" -match "*'rob_sleep'*"
