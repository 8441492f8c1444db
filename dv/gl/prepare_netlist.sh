#!/usr/bin/env bash
# Prepare a bn_top netlist for the gate-level testbenches
# Usage: prepare_netlist.sh NETLIST OUTPUT NAME=VALUE...

set -euo pipefail
netlist=$1
output=$2
shift 2

fail() {
  echo "prepare_netlist: $*" >&2
  exit 1
}

[ -f "$netlist" ] || fail "missing $netlist"
[ "$(grep -c '^module ' "$netlist")" = 1 ] || fail "$netlist is not one flat module"
grep -q '^module bn_top(' "$netlist" || fail "no bn_top module in $netlist"

# Give the module the parameters the testbench sets, at the values it was built with
params=""
for assignment in "$@"; do
  params="$params parameter ${assignment%%=*} = ${assignment#*=},"
done
params=${params%,}

# Find the output net of the last stage of each reset synchronizer
# The testbench watches the synchronized resets, and synthesis keeps no net of that name.
# The flop has only an inverted output, so the reset is the complement of its net. The probe
# is a plain wire, so the netlist can still be flattened.
probes=""
for side in a b; do
  net=$(cell="\\u_rst_sync_$side.chain_q[2]" awk '
    index($0, ENVIRON["cell"]) && /\($/ { inside = 1; next }
    inside && /\.QN\(/ { sub(/^ *\.QN\(/, ""); sub(/\),?$/, ""); print; exit }
    inside && /\);/ { exit }
  ' "$netlist")
  [ -n "$net" ] || fail "no reset synchronizer of side $side in $netlist"
  probes="$probes  wire ${side}_rst = ~$net;"$'\n'
done

# Check the other watched nets
for net in a_ing_en a_egr_en b_ing_en b_egr_en ab_quarantine_sync ba_quarantine_sync b_rst_in_a a_rst_in_b; do
  grep -Eq "^ *wire $net;" "$netlist" || fail "no net $net in $netlist"
done

# Rebuild the masked read quarantine, which synthesis folds into its loads
probes="$probes  wire ab_quarantine_in_a = ab_quarantine_sync | b_rst_in_a;"$'\n'
probes="$probes  wire ba_quarantine_in_b = ba_quarantine_sync | a_rst_in_b;"$'\n'

# Write the netlist with the parameters, and the probes ahead of its last line
[ "$(tail -1 "$netlist")" = endmodule ] || fail "$netlist does not end with endmodule"
echo "prepare_netlist: $netlist to $output"
sed -e "s/^module bn_top(/module bn_top #($params) (/" -e '$d' "$netlist" > "$output"
printf '%s' "$probes" >> "$output"
echo endmodule >> "$output"
