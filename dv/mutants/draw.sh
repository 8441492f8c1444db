#!/bin/bash
# Mutant draw
#
# Usage: dv/mutants/draw.sh [count [unit kind]]
# Appends count one-line faults (default 30) to dv/mutants/mutants.tsv, shared
# across the units, or all from one unit and kind when a row that left the
# table is replaced. A row that left stays in the table as a comment line
# (#id and its fields), so its line is never drawn again.

set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=${1:-30}
only_unit=${2:-}
only_kind=${3:-}

# Units, the run that should catch a fault in them, and their files
units="rx small/sweep bn_rx.sv bn_rx_dec.sv
xlat small/sweep bn_xlat.sv
ord small/sweep bn_ord.sv bn_ord_clr.sv bn_ord_gray.sv bn_ord_gray_sync.sv bn_ord_hold.sv bn_ord_ido.sv bn_ord_rd_cpl.sv bn_ord_rd_np.sv bn_ord_rd_out.sv bn_ord_rd_p.sv bn_ord_wr.sv bn_ord_wr_cpl.sv
credit default/credits bn_credit.sv
npt test-npt bn_npt.sv bn_npt_cbuf.sv bn_npt_drain.sv bn_npt_ingress.sv bn_npt_tags.sv bn_npt_timer.sv
tx small/sweep bn_tx.sv bn_tx_arb.sv bn_tx_gen.sv bn_tx_hold.sv
regs default/regs bn_regs.sv bn_regs_err.sv bn_regs_irq.sv
pm default/power bn_pm.sv"

# Shuffle with a fixed key stream, so every draw is repeatable
shuffle() {
  shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:bernina -nosalt -pbkdf2 </dev/zero 2>/dev/null) "$@"
}

# Operators: not, eq, and, cmp, const, bit, sign. The awk program lists the
# operators that apply to a line (OP empty) or applies OP to its first site.
mutate='
function cmp_at(s,   i, depth, c) {
  depth = 0
  for (i = 1; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "(") depth++
    if (c == ")") depth--
    if (substr(s, i, 3) ~ /^ [<>] $/ || substr(s, i, 4) == " >= ") return i
    if (substr(s, i, 4) == " <= " && depth > 0) return i
  }
  return 0
}
function swap(s, at, len, text) {
  return substr(s, 1, at - 1) text substr(s, at + len)
}
{
  s = $0
  lead = ""
  if (match(s, /^[A-Za-z_][][A-Za-z0-9_.:+]* <= /)) {
    lead = substr(s, 1, RLENGTH)
    s = substr(s, RLENGTH + 1)
  }
  bang = match(s, /![^=]/)
  cond = match(s, /(^|[^A-Za-z_])if \(/)
  eq = match(s, /==|!=/)
  logic_op = match(s, /&&|\|\|/)
  cmp = cmp_at(s)
  num = match(" " s, /[^0-9A-Za-z_'"'"'.$][0-9]+([^0-9A-Za-z_'"'"']|$)/)
  bit = match(s, /1'"'"'b[01]/)
  sign = match(s, / [-+] /)

  if (OP == "") {
    list = ""
    if (bang || cond) list = list " not"
    if (eq) list = list " eq"
    if (logic_op) list = list " and"
    if (cmp) list = list " cmp"
    if (num) list = list " const"
    if (bit) list = list " bit"
    if (sign) list = list " sign"
    print substr(list, 2)
    next
  }

  if (OP == "not" && bang) s = swap(s, bang, 1, "")
  else if (OP == "not") {
    match(s, /if \(/)
    open = RSTART + 3
    depth = 0
    for (i = open; i <= length(s); i++) {
      c = substr(s, i, 1)
      if (c == "(") depth++
      if (c == ")" && --depth == 0) break
    }
    s = substr(s, 1, open) "!(" substr(s, open + 1, i - open - 1) ")" substr(s, i)
  }
  if (OP == "eq") s = swap(s, eq, 2, substr(s, eq, 2) == "==" ? "!=" : "==")
  if (OP == "and") s = swap(s, logic_op, 2, substr(s, logic_op, 2) == "&&" ? "||" : "&&")
  if (OP == "cmp") {
    old = substr(s, cmp, 4)
    if (old ~ /^ [<>]= $/) s = swap(s, cmp, 4, " " substr(old, 2, 1) " ")
    else s = swap(s, cmp, 3, " " substr(old, 2, 1) "= ")
  }
  if (OP == "const") {
    match(substr(" " s, num + 1), /^[0-9]+/)
    value = substr(s, num, RLENGTH) + 0
    s = swap(s, num, RLENGTH, value > 0 ? value - 1 : value + 1)
  }
  if (OP == "bit") s = swap(s, bit, 4, substr(s, bit, 4) == "1'"'"'b1" ? "1'"'"'b0" : "1'"'"'b1")
  if (OP == "sign") s = swap(s, sign, 3, substr(s, sign, 3) == " + " ? " - " : " + ")
  print lead s
}'

# List the lines an operator can change, as file, line, kind and text
candidates() {
  awk -v OFS='\t' '
    { text = $0; sub(/^ +/, "", text) }
    text == "" || text ~ /\/\// { next }
    text ~ /^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|module|import|genvar|function|task|`)[^A-Za-z0-9_]/ { next }
    text ~ /^[.)]/ || text ~ /^[a-z_:]+_[te](\[| )[^=]*;$/ { next }
    text ~ /(assert|cover|assume|\$display|\$error|\$fatal|\$warning)/ { next }
    {
      kind = "logic"
      if (text ~ /(^|[^A-Za-z_])(if|case) \(| \? |valid|ready|_en([^A-Za-z0-9]|$)|enable|state|grant|stall/) kind = "control"
      print FILENAME, FNR, kind, text
    }' "$@" | while IFS=$'\t' read -r file line kind text; do
    if [ -n "$(awk -v OP= "$mutate" <<<"$text")" ]; then
      printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$text"
    fi
  done
}

# Start the table once
if [ ! -f "$table" ]; then
  {
    echo "# Mutant table. Every row is a deliberate test bug. run.sh applies it to a copy"
    echo "# of the tree under build/mutants, never to rtl/ itself."
    printf '# id\tfile\tline\tkind\told\tnew\ttest\n'
  } > "$table"
fi
# Number new rows after the highest id, because rows whose line is gone leave the table
next_id=$(awk -F'\t' '/^#?m[0-9]+\t/ { id = substr($1, index($1, "m") + 1) + 0; if (id > top) top = id } END { print top + 0 }' "$table")

# Lines already drawn, by place, and those of rows that left also by text
drawn=$(awk -F'\t' '/^#?m[0-9]+\t/ { print $2 "\t" $3 "\t" } /^#m[0-9]+\t/ { print $2 "\t" $5 }' "$table")

# Share the faults by unit size, largest remainders first
shares=$(while read -r unit test files; do
  set -- $files
  printf '%s %s\n' "$unit" "$(cat "${@/#/rtl/}" | wc -l)"
done <<<"$units" | awk -v count="$count" '
  { name[NR] = $1; size[NR] = $2; total += $2 }
  END {
    for (i = 1; i <= NR; i++) { exact = count * size[i] / total; share[i] = int(exact); left += share[i]; rest[i] = exact - share[i] }
    for (; left < count; left++) { best = 0; for (i = 1; i <= NR; i++) if (!best || rest[i] > rest[best]) best = i; share[best]++; rest[best] = -1 }
    for (i = 1; i <= NR; i++) print name[i], share[i]
  }')

# Draw each unit, alternating which kind gets the odd fault
odd_to_control=1
while read -r unit test files; do
  share=$(awk -v unit="$unit" '$1 == unit { print $2 }' <<<"$shares")
  control=$((share / 2))
  if [ $((share % 2)) -eq 1 ]; then
    control=$((control + odd_to_control))
    odd_to_control=$((1 - odd_to_control))
  fi
  if [ -n "$only_unit" ]; then
    [ "$unit" = "$only_unit" ] || continue
    share=$count
    control=$([ "$only_kind" = control ] && echo "$count" || echo 0)
  fi
  echo "draw: $unit gets $share faults, $control on control lines"
  [ "$share" -gt 0 ] || continue

  set -- $files
  pool=$(candidates "${@/#/rtl/}" | awk -F'\t' 'NR == FNR { seen[$0] = 1; next }
    !(($1 "\t" $2 "\t") in seen) && !(($1 "\t" $4) in seen)' <(echo "$drawn") - || true)
  picks=$({
    awk -F'\t' '$3 == "control"' <<<"$pool" | shuffle -n "$control"
    awk -F'\t' '$3 == "logic"' <<<"$pool" | shuffle -n "$((share - control))"
  })

  while IFS=$'\t' read -r file line kind text; do
    [ -n "$file" ] || continue
    op=$(awk -v OP= "$mutate" <<<"$text" | tr ' ' '\n' | shuffle -n 1)
    new=$(awk -v OP="$op" "$mutate" <<<"$text")
    next_id=$((next_id + 1))
    id=$(printf 'm%02d' "$next_id")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$kind" "$text" "$new" "$test" >> "$table"
    echo "draw: $id $file:$line $op"
  done <<<"$picks"
done <<<"$units"

echo "draw: table has $(grep -vc '^#' "$table") rows"
