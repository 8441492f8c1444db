[tasks]
reach
tags
contain

[options]
mode bmc
reach: depth 24
reach: expect fail
tags: depth 32
contain: depth 32

[engines]
reach: smtbmc yices
~reach: abc bmc3

[script]
reach: read_slang --top bn_npt_fv -G CONTAIN=0 -G REACH=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
tags: read_slang --top bn_npt_fv -G CONTAIN=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
contain: read_slang --top bn_npt_fv -G CONTAIN=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_npt_fv

[files]
files.f bn_npt.f
bn_npt_fv.sv
rtl ../rtl
