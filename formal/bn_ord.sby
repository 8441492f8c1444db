[tasks]
reach
one_clock
two_clock
stopped_clock
contain

[options]
mode bmc
reach: depth 34
reach: expect fail
one_clock: depth 39
two_clock: depth 54
two_clock: multiclock on
stopped_clock: depth 50
stopped_clock: multiclock on
contain: depth 38

[engines]
reach: smtbmc yices
~reach: abc bmc3

[script]
reach: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=0 -G REACH=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
one_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
two_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G CONTAIN=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
stopped_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -G CONTAIN=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
contain: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_fv

[files]
files.f bn_ord.f
bn_ord_fv.sv
rtl ../rtl
