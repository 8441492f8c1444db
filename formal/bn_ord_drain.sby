[tasks]
local
local128
small
small_bmc
small_cover

[options]
local: mode prove
local128: mode prove
small: mode prove
small_bmc: mode bmc
small_bmc: depth 70
small_cover: mode cover
small_cover: depth 50
small_cover: vcd off

[engines]
local: abc pdr
local128: abc pdr
small: abc pdr
small_bmc: abc bmc3
small_cover: smtbmc --nomem bitwuzla

[script]
local: read_slang --top bn_ord_drain_fv -G DATA_W=512 -G P_DATA_BEATS=16 -G CPL_DATA_BEATS=12 -U SYNTHESIS -f files.f -y rtl --libext .sv
local128: read_slang --top bn_ord_drain_fv -U SYNTHESIS -f files.f -y rtl --libext .sv
small: read_slang --top bn_ord_drain_fv -G DATA_W=512 -G NUM_RIDS=2 -G P_HDR_DEPTH=2 -G P_DATA_BEATS=8 -G NP_DEPTH=2 -G CPL_HDR_DEPTH=2 -G CPL_DATA_BEATS=8 -U SYNTHESIS -f files.f -y rtl --libext .sv
small_bmc: read_slang --top bn_ord_drain_fv -G DATA_W=512 -G NUM_RIDS=2 -G P_HDR_DEPTH=2 -G P_DATA_BEATS=8 -G NP_DEPTH=2 -G CPL_HDR_DEPTH=2 -G CPL_DATA_BEATS=8 -U SYNTHESIS -f files.f -y rtl --libext .sv
small_cover: read_slang --top bn_ord_drain_fv -G DATA_W=512 -G NUM_RIDS=2 -G P_HDR_DEPTH=2 -G P_DATA_BEATS=8 -G NP_DEPTH=2 -G CPL_HDR_DEPTH=2 -G CPL_DATA_BEATS=8 -G COVER=1 -G COVER_CYCLES=30 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_drain_fv

[files]
files.f bn_ord_drain.f
bn_ord_drain_fv.sv
rtl ../rtl
