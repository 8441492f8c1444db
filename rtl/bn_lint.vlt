`verilator_config

// Field helpers in the package take the whole header and read a few bits of it
lint_off -rule UNUSEDSIGNAL -file "*/bn_pkg.sv"

// Register offsets and widths are also used by software and by the register map test
lint_off -rule UNUSEDPARAM -file "*/bn_pkg.sv"

// The datapath enables are read by the testbench to measure the clock-enable duty
lint_off -rule UNUSEDSIGNAL -file "*/bn_top.sv" -match "*_en'*"

// The end-of-TLP marker on payload writes is kept for the checkers and the testbench
lint_off -rule UNUSEDSIGNAL -file "*/bn_ingress_if.sv" -match "*beat_eop*"

// bn_catch sets a reset synchronizer chain from a register of the other domain, so
// the register is used asynchronously there and synchronously in its own domain
lint_off -rule SYNCASYNCNET -file "*/bn_rst_sync.sv"

// Only the reset catches use the chain output, which the link-down catches leave open
lint_off -rule PINCONNECTEMPTY -file "*/bn_top.sv" -match "*peer_held*"

// The platform models of the macro lint keep the platform's cell names
lint_off -rule DECLFILENAME -file "*dv/gl/*"
