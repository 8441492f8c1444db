[tasks]
cover
single
single_two
one_clock

[options]
cover: mode cover
cover: vcd off
cover: depth 60
single: mode prove
single_two: mode bmc
single_two: depth 60
single_two: multiclock on
one_clock: mode prove

[engines]
cover: smtbmc yices
single: abc pdr
single_two: abc bmc3
one_clock: abc pdr

[script]
cover: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G SINGLE=1 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
single_two: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
single: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
one_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
prep -top bn_ord_hold_fv

[files]
bn_ord_hold_fv.sv
bn_fv_clocks.svh
rtl/bn_ord_hold.sv ../rtl/bn_ord_hold.sv
rtl/bn_sync.sv ../rtl/bn_sync.sv
