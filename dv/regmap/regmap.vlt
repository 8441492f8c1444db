`verilator_config

// The test reads only constants and widths from these shared files
lint_off -rule UNUSEDSIGNAL -file "*rtl/bn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/bn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bn_cfg_if.sv"
