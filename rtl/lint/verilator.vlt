`verilator_config
// Macro models are trusted simulation views
lint_off -rule UNUSEDSIGNAL -file "*/dv/macros/*"
// Shared constants: each module uses only a few of them
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*"
