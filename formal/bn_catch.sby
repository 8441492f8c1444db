[tasks]
register
reset
cover
cover_register
short

[options]
register: mode prove
register: multiclock on
reset: mode prove
reset: multiclock on
cover: mode cover
cover: depth 30
cover: multiclock on
cover_register: mode cover
cover_register: depth 30
cover_register: multiclock on
short: mode bmc
short: depth 40
short: multiclock on
short: expect fail

[engines]
register: abc pdr
reset: abc pdr
cover: smtbmc yices
cover_register: smtbmc yices
short: abc bmc3

[script]
register: read_slang --top bn_catch_fv -G REGISTER=1 -U SYNTHESIS bn_catch_fv.sv rtl/bn_catch.sv rtl/bn_rst_sync.sv rtl/bn_sync.sv
reset: read_slang --top bn_catch_fv -G REGISTER=0 -U SYNTHESIS bn_catch_fv.sv rtl/bn_catch.sv rtl/bn_rst_sync.sv rtl/bn_sync.sv
cover: read_slang --top bn_catch_fv -G REGISTER=0 -G COVER=1 -U SYNTHESIS bn_catch_fv.sv rtl/bn_catch.sv rtl/bn_rst_sync.sv rtl/bn_sync.sv
cover_register: read_slang --top bn_catch_fv -G REGISTER=1 -G COVER=1 -U SYNTHESIS bn_catch_fv.sv rtl/bn_catch.sv rtl/bn_rst_sync.sv rtl/bn_sync.sv
short: read_slang --top bn_catch_fv -G REGISTER=0 -G CATCH_STAGES=2 -U SYNTHESIS bn_catch_fv.sv rtl/bn_catch.sv rtl/bn_rst_sync.sv rtl/bn_sync.sv
prep -top bn_catch_fv
# Step the harness's sampling registers on every solver step
formalff -clk2ff w:step_clk %co1 c:* %i

[files]
bn_catch_fv.sv
rtl/bn_catch.sv ../rtl/bn_catch.sv
rtl/bn_rst_sync.sv ../rtl/bn_rst_sync.sv
rtl/bn_sync.sv ../rtl/bn_sync.sv
