`verilator_config

// Coverage exclusions. Each group has its reason above it. A line range also has the text
// expected on its first line after "match:", so the report fails once the source has moved.

// The testbenches, their tests and property checkers are not part of the design.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/chk/*"

// The cover checkers only feed their cover points, which are user points and stay counted.
coverage_off -file "*dv/coverage/*"

// The assertion checkers bound into the units are not part of the design. Their cover
// properties are user points and stay counted.
coverage_off -file "*rtl/*_chk.sv"

// The mailbox and semaphore classes of Verilator's own std package serve the testbench.
coverage_off -file "*verilated_std.sv"

// Coverage in Verilator 5.052 never counts an if or case arm of a function that returns,
// so these arms of hdr_left read 0 however often they run.
// match: if (infinite) begin
coverage_off -file "*rtl/bn_credit.sv" -lines 46-52

// Coverage in Verilator 5.052 never counts an if or case arm of a function that returns,
// so these arms of data_left read 0 however often they run.
// match: if (infinite) begin
coverage_off -file "*rtl/bn_credit.sv" -lines 60-66

// Coverage in Verilator 5.052 never counts an if or case arm of a function that returns,
// so these arms of counter_of read 0 however often they run.
// match: ERR_UR: return IDX_UR;
coverage_off -file "*rtl/bn_regs_err.sv" -lines 74-79

// Every two-bit code is a named hold state, so the default arm cannot be reached.
// match: default: state_next = HOLD_STOP;
coverage_off -file "*rtl/bn_ord_hold.sv" -lines 164

// A tag state is only ever loaded with reset or one of its six named values, so the
// default arm cannot be reached.
// match: default: state_q[index] <= TAG_QUAR;
coverage_off -file "*rtl/bn_npt_tags.sv" -lines 350
