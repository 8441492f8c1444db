[tasks]
queues
long
short
bound_pn
bound_cpl

[options]
queues: mode prove
queues: depth 1
long: mode bmc
long: depth 58
long: expect fail
long: vcd off
bound_pn: mode bmc
bound_pn: depth 67
bound_cpl: mode bmc
bound_cpl: depth 67
short: mode bmc
short: depth 40
short: expect fail
short: vcd off

[engines]
queues: smtbmc bitwuzla
long: abc bmc3
short: abc bmc3
bound_pn: abc bmc3
bound_cpl: abc bmc3

[script]
queues: read_slang --top bn_ord_drain_fv -G CHECKS=3 -U SYNTHESIS -f files.f -y rtl --libext .sv
long: read_slang --top bn_ord_drain_fv -G CHECKS=4 -G CHECK_CYCLES=36 -U SYNTHESIS -f files.f -y rtl --libext .sv
bound_pn: read_slang --top bn_ord_drain_fv -G FROM_DOWN=1 -G CHECKS=5 -G LANES=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
bound_cpl: read_slang --top bn_ord_drain_fv -G FROM_DOWN=1 -G CHECKS=5 -G LANES=2 -U SYNTHESIS -f files.f -y rtl --libext .sv
short: read_slang --top bn_ord_drain_fv -G FROM_DOWN=1 -G CHECKS=5 -G CHECK_CYCLES=36 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_drain_fv
memory_map
opt -fast

[files]
files.f bn_ord_drain.f
bn_ord_drain_fv.sv
bn_ord_drain_inv.svh
rtl ../rtl
