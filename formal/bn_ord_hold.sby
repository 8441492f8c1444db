[tasks]
cover
cover_two
cover_stopped
single
one_clock
single_two
two_clock
stopped_clock

[options]
cover: mode cover
cover: depth 40
cover_two: mode cover
cover_two: depth 40
cover_two: multiclock on
cover_stopped: mode cover
cover_stopped: depth 64
cover_stopped: multiclock on
single: mode prove
single: depth 20
one_clock: mode prove
one_clock: depth 20
single_two: mode bmc
single_two: depth 48
single_two: multiclock on
two_clock: mode bmc
two_clock: depth 48
two_clock: multiclock on
stopped_clock: mode bmc
stopped_clock: depth 40
stopped_clock: multiclock on

[engines]
cover: smtbmc yices
cover_two: smtbmc yices
cover_stopped: smtbmc yices
single: smtbmc yices
one_clock: smtbmc yices
single_two: abc bmc3
two_clock: abc bmc3
stopped_clock: abc bmc3

[script]
cover: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
cover_two: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
single: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
one_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
single_two: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
two_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
cover_stopped: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
stopped_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv
prep -top bn_ord_hold_fv
# Step the harness's sampling register on every solver step
formalff -clk2ff w:step_clk %co1 c:* %i

[files]
bn_ord_hold_fv.sv
bn_fv_clocks.svh
rtl/bn_ord_hold.sv ../rtl/bn_ord_hold.sv
rtl/bn_sync.sv ../rtl/bn_sync.sv
rtl/bn_rst_sync.sv ../rtl/bn_rst_sync.sv
