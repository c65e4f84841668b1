`verilator_config
// The package carries widths and encodings that some builds leave unused.
lint_off -rule UNUSEDPARAM -file "*/pc_pkg.sv"
// The head-of-queue timeout is specified but not built yet, so nothing reads its register.
lint_off -rule UNUSEDSIGNAL -file "*/pc_cfg_if.sv" -match "*hol_timeout*"
