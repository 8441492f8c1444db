[tasks]
cover
tags
age
contain

[options]
cover: mode cover
cover: vcd off
cover: depth 26
tags: mode prove
tags: depth 4
age: mode bmc
age: vcd off
age: depth 46
contain: mode bmc
contain: depth 36

[engines]
cover: smtbmc --nomem bitwuzla
tags: smtbmc yices
age: abc bmc3
contain: abc bmc3

[script]
cover: read_slang --top bn_npt_fv -G CONTAIN=0 -G COVER=1 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
tags: read_slang --top bn_npt_fv -G CONTAIN=0 -G CHECKS=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
age: read_slang --top bn_npt_fv -G CONTAIN=0 -G CHECKS=2 -U SYNTHESIS -f files.f -y rtl --libext .sv
contain: read_slang --top bn_npt_fv -G CONTAIN=1 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_npt_fv

[files]
files.f bn_npt.f
bn_npt_fv.sv
bn_fv_tx_reads.svh
rtl ../rtl
