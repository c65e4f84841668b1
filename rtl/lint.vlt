`verilator_config
// The package carries widths and encodings that some builds leave unused.
lint_off -rule UNUSEDPARAM -file "*/pc_pkg.sv"
