[tasks]
cover
cover_two
recover_wr
recover_rd
single
one_clock
single_two
two_clock
stopped_clock
duration

[options]
cover: mode cover
cover: depth 40
cover_two: mode cover
cover_two: depth 40
cover_two: multiclock on
recover_wr: mode bmc
recover_wr: depth 60
recover_wr: multiclock on
recover_wr: expect fail
recover_rd: mode bmc
recover_rd: depth 60
recover_rd: multiclock on
recover_rd: expect fail
single: mode prove
single: depth 26
one_clock: mode prove
one_clock: depth 26
single_two: mode bmc
single_two: depth 48
single_two: multiclock on
two_clock: mode bmc
two_clock: depth 48
two_clock: multiclock on
stopped_clock: mode prove
stopped_clock: multiclock on
duration: mode prove
duration: multiclock on

[engines]
cover: smtbmc yices
cover_two: smtbmc yices
recover_wr: abc bmc3
recover_rd: abc bmc3
single: smtbmc yices
one_clock: smtbmc yices
single_two: abc bmc3
two_clock: abc bmc3
stopped_clock: abc pdr
duration: abc pdr

[script]
cover: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
cover_two: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G COVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
single: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
one_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
single_two: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G SINGLE=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
two_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
recover_wr: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -G COVER=1 -G RECOVER=1 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
recover_rd: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -G COVER=1 -G RECOVER=2 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
stopped_clock: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
duration: read_slang --top bn_ord_hold_fv -G ONE_CLOCK=0 -U SYNTHESIS bn_ord_hold_fv.sv rtl/bn_ord_hold.sv rtl/bn_sync.sv rtl/bn_rst_sync.sv rtl/bn_catch.sv
prep -top bn_ord_hold_fv
# Step the harness's sampling register on every solver step
formalff -clk2ff w:step_clk %co1 c:* %i

[files]
bn_ord_hold_fv.sv
bn_fv_clocks.svh
bn_fv_rst_catch.svh
rtl/bn_ord_hold.sv ../rtl/bn_ord_hold.sv
rtl/bn_sync.sv ../rtl/bn_sync.sv
rtl/bn_rst_sync.sv ../rtl/bn_rst_sync.sv
rtl/bn_catch.sv ../rtl/bn_catch.sv
