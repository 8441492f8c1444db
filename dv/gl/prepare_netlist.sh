#!/usr/bin/env bash
# Prepare a bn_top netlist for the gate-level testbenches

set -euo pipefail

# Take the netlist, the output and the NAME=VALUE parameters
netlist=$1
output=$2
shift 2

fail() {
  echo "prepare_netlist: $*" >&2
  exit 1
}

# Check the netlist
[ -f "$netlist" ] || fail "missing $netlist"
[ "$(grep -c '^module ' "$netlist")" = 1 ] || fail "$netlist is not one flat module"
grep -q '^module bn_top(' "$netlist" || fail "no bn_top module in $netlist"

# Give the module the testbench parameters
params=""
for assignment in "$@"; do
  params="$params parameter ${assignment%%=*} = ${assignment#*=},"
done
params=${params%,}

# Probe the last stage of each reset synchronizer
# Synthesis keeps no net for the synchronized reset that the testbench watches, and the flop
# has only an inverted output, so the probe is a plain wire on the complement of that net.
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

# Write the netlist with its parameters and probes
[ "$(tail -1 "$netlist")" = endmodule ] || fail "$netlist does not end with endmodule"
echo "prepare_netlist: $netlist to $output"
sed -e "s/^module bn_top(/module bn_top #($params) (/" -e '$d' "$netlist" > "$output"
printf '%s' "$probes" >> "$output"
echo endmodule >> "$output"
