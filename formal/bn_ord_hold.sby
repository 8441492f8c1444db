[tasks]
cover
single
single_two
one_clock
two_clock
stopped_clock

[options]
cover: mode cover
cover: depth 60
single: mode prove
single_two: mode bmc
single_two: depth 80
single_two: multiclock on
one_clock: mode prove
two_clock: mode bmc
two_clock: depth 80
two_clock: multiclock on
stopped_clock: mode bmc
stopped_clock: depth 80
stopped_clock: multiclock on

[engines]
cover: smtbmc yices
single: abc pdr
one_clock: abc pdr
single_two: abc bmc3
two_clock: abc bmc3
stopped_clock: abc bmc3

[script]
cover: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
single: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
single_two: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
one_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
two_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
stopped_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv
prep -top bn_ord_hold_fv
# Step the harness's sampling register on every solver step
formalff -clk2ff w:step_clk %co1 c:* %i

[files]
bn_ord_hold_fv.sv
bn_fv_clocks.svh
rtl/bn_ord_hold.sv ../rtl/bn_ord_hold.sv
rtl/bn_sync.sv ../rtl/bn_sync.sv
