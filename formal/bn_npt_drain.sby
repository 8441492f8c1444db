[tasks]
deliver
smoke
tight

[options]
deliver: mode prove
tight: mode prove
smoke: mode bmc
smoke: depth 20

[engines]
deliver: abc pdr
tight: abc pdr
smoke: smtbmc --nomem bitwuzla

[script]
~tight: read_slang --top bn_npt_drain_fv -U SYNTHESIS -f files.f -y rtl --libext .sv
tight: read_slang --top bn_npt_drain_fv -G SLACK=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_npt_drain_fv

[files]
files.f bn_npt_drain.f
bn_npt_drain_fv.sv
rtl ../rtl
