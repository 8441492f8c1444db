[tasks]
local
long

[options]
local: mode prove
long: mode bmc
long: depth 54
long: expect fail
long: vcd off

[engines]
local: abc pdr
long: abc bmc3

[script]
local: read_slang --top bn_ord_drain_fv -U SYNTHESIS -f files.f -y rtl --libext .sv
long: read_slang --top bn_ord_drain_fv -G CHECK_CYCLES=36 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_drain_fv
memory_map
opt -fast

[files]
files.f bn_ord_drain.f
bn_ord_drain_fv.sv
rtl ../rtl
