`verilator_config
// The package carries widths and encodings that some builds leave unused.
lint_off -rule UNUSEDPARAM -file "*/pc_pkg.sv"
// The observation interface is read only by the testbench monitors, which a shipped build omits.
lint_off -rule UNUSEDSIGNAL -file "*/pc_obs_if.sv"
