[tasks]
cover
one_clock
two_clock
stopped_clock
contain
hold

[options]
cover: mode cover
cover: vcd off
cover: depth 32
one_clock: mode bmc
one_clock: depth 35
two_clock: mode bmc
two_clock: depth 52
two_clock: multiclock on
stopped_clock: mode bmc
stopped_clock: depth 46
stopped_clock: multiclock on
contain: mode bmc
contain: depth 34
hold: mode bmc
hold: depth 40

[engines]
cover: smtbmc --nomem bitwuzla
~cover: abc bmc3

[script]
cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G COVER=1 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
one_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
two_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
stopped_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
contain: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
hold: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G HOLD=1 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_fv

[files]
files.f bn_ord.f
bn_ord_fv.sv
bn_fv_clocks.svh
rtl ../rtl
