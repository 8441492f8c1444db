[tasks]
queues
bound
short

[options]
queues: mode prove
queues: depth 1
bound: mode bmc
bound: depth 66
short: mode bmc
short: depth 40
short: expect fail
short: vcd off

[engines]
queues: smtbmc bitwuzla
bound: abc bmc3
short: abc bmc3

[script]
queues: read_slang --top bn_ord_drain_fv -G CHECKS=3 -U SYNTHESIS -f files.f -y rtl --libext .sv
bound: read_slang --top bn_ord_drain_fv -G FROM_DOWN=1 -G CHECKS=5 -U SYNTHESIS -f files.f -y rtl --libext .sv
short: read_slang --top bn_ord_drain_fv -G FROM_DOWN=1 -G CHECKS=5 -G CHECK_CYCLES=36 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_drain_fv
memory_map
opt -fast

[files]
files.f bn_ord_drain.f
bn_ord_drain_fv.sv
bn_ord_drain_inv.svh
rtl ../rtl
