[tasks]
cover
one_clock
two_clock
stopped_clock
contain
hold
deep_two
deep_cover
legal_one
legal_two
legal_stopped
legal_contain
legal_hold
legal_cover
owed
owed_contain
owed_cover
owed_legal
busy
busy_two
busy_cover
busy_hold
down
down_deep
down_cover
level
level_cover

[options]
cover: mode cover
cover: vcd off
cover: depth 36
one_clock: mode prove
one_clock: depth 1
two_clock: mode bmc
two_clock: depth 52
two_clock: multiclock on
stopped_clock: mode bmc
stopped_clock: depth 46
stopped_clock: multiclock on
contain: mode bmc
contain: depth 34
hold: mode bmc
hold: depth 40
deep_two: mode bmc
deep_two: depth 150
deep_two: multiclock on
deep_cover: mode cover
deep_cover: vcd off
deep_cover: depth 150
deep_cover: multiclock on
legal_one: mode bmc
legal_one: depth 36
legal_two: mode bmc
legal_two: depth 52
legal_two: multiclock on
legal_stopped: mode bmc
legal_stopped: depth 46
legal_stopped: multiclock on
legal_contain: mode bmc
legal_contain: depth 34
legal_hold: mode bmc
legal_hold: depth 40
legal_cover: mode cover
legal_cover: vcd off
legal_cover: depth 48
owed: mode prove
owed: depth 1
owed_contain: mode bmc
owed_contain: depth 34
owed_cover: mode cover
owed_cover: vcd off
owed_cover: depth 30
owed_legal: mode bmc
owed_legal: depth 35
busy: mode prove
busy: depth 1
busy_two: mode bmc
busy_two: depth 52
busy_two: multiclock on
busy_cover: mode cover
busy_cover: vcd off
busy_cover: depth 40
busy_hold: mode bmc
busy_hold: depth 40
down: mode bmc
down: depth 36
down_deep: mode bmc
down_deep: depth 40
down_cover: mode cover
down_cover: vcd off
down_cover: depth 40
level: mode prove
level: depth 1
level_cover: mode cover
level_cover: vcd off
level_cover: depth 30

[engines]
cover: smtbmc --nomem bitwuzla
one_clock: smtbmc bitwuzla
two_clock: abc bmc3
stopped_clock: abc bmc3
contain: abc bmc3
hold: abc bmc3
deep_two: abc bmc3
deep_cover: smtbmc --nomem bitwuzla
legal_one: abc bmc3
legal_two: abc bmc3
legal_stopped: abc bmc3
legal_contain: abc bmc3
legal_hold: abc bmc3
legal_cover: smtbmc --nomem bitwuzla
owed: smtbmc bitwuzla
owed_contain: abc bmc3
owed_cover: smtbmc --nomem bitwuzla
owed_legal: abc bmc3
busy: smtbmc bitwuzla
busy_two: abc bmc3
busy_cover: smtbmc --nomem bitwuzla
busy_hold: abc bmc3
down: abc bmc3
down_deep: abc bmc3
down_cover: smtbmc --nomem bitwuzla
level: smtbmc bitwuzla
level_cover: smtbmc --nomem bitwuzla

[script]
cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G COVER=1 -G CHECKS=0 -G DATA_W=256 -G P_DATA_BEATS=16 -G CPL_DATA_BEATS=16 -U SYNTHESIS -f files.f -y rtl --libext .sv
one_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G INDUCT=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
two_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
stopped_clock: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
contain: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
hold: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G HOLD=1 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
deep_two: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G DATA_W=512 -G P_DATA_BEATS=16 -G CPL_DATA_BEATS=12 -U SYNTHESIS -f files.f -y rtl --libext .sv
deep_cover: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G COVER=2 -G CHECKS=0 -G DATA_W=512 -G P_DATA_BEATS=16 -G CPL_DATA_BEATS=12 -U SYNTHESIS -f files.f -y rtl --libext .sv
legal_one: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
legal_two: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
legal_stopped: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G CLOCK_FAIR=0 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
legal_contain: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=1 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
legal_hold: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G HOLD=1 -G CHECKS=0 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
legal_cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G COVER=1 -G CHECKS=0 -G DATA_W=256 -G P_DATA_BEATS=16 -G CPL_DATA_BEATS=16 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
owed: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G INDUCT=1 -G REFUSE_HOLD=1 -G OWED=1 -G CHECKS=5'b00100 -U SYNTHESIS -f files.f -y rtl --libext .sv
owed_contain: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G CONTAIN=1 -G REFUSE_HOLD=1 -G OWED=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
owed_cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G REFUSE_HOLD=1 -G OWED=2 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
owed_legal: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G REFUSE_HOLD=1 -G OWED=1 -G CHECKS=0 -G NP_DEPTH=8 -G CPL_HDR_DEPTH=6 -U SYNTHESIS -f files.f -y rtl --libext .sv
busy: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G INDUCT=1 -G REFUSE_HOLD=1 -G BUSY=1 -G CHECKS=5'b00100 -U SYNTHESIS -f files.f -y rtl --libext .sv
busy_two: read_slang --top bn_ord_fv -G ONE_CLOCK=0 -G REFUSE_HOLD=1 -G BUSY=1 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
busy_cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G REFUSE_HOLD=1 -G BUSY=2 -G CHECKS=0 -G DATA_W=512 -U SYNTHESIS -f files.f -y rtl --libext .sv
busy_hold: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G HOLD=1 -G CHECKS=0 -G BUSY=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
down: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G DOWN=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
down_deep: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G DOWN=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
down_cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G DOWN=2 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
level: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G INDUCT=1 -G LEVEL=1 -U SYNTHESIS -f files.f -y rtl --libext .sv
level_cover: read_slang --top bn_ord_fv -G ONE_CLOCK=1 -G LEVEL=2 -G CHECKS=0 -U SYNTHESIS -f files.f -y rtl --libext .sv
prep -top bn_ord_fv

[files]
files.f bn_ord.f
bn_ord_fv.sv
bn_fv_clocks.svh
bn_fv_rst_catch.svh
bn_ord_owed.svh
bn_ord_busy.svh
bn_ord_down.svh
bn_ord_level.svh
rtl ../rtl
