#!/usr/bin/env bash
# Summary of one synthesis run; fails where a report is missing or unreadable
# Usage: synth_report.sh REPORT_DIR LOG SECONDS [SETUP_CHECK [BLOCK [MARGIN_PS]]]
# BLOCK is top (the issue stage), lsu (the load-store unit) or mma (the
# matrix-multiply-accumulate unit), and the setup check asks for a worst
# slack of at least MARGIN_PS.
set -euo pipefail

dir=$1
log=$2
seconds=$3
setup_check=${4:-1}
block=${5:-top}
margin=${6:-0}
status=0

fail() {
  echo "synth: $*" >&2
  status=1
}

# One number from a "name value" line of a report
figure() {
  local file=$1 name=$2 value
  if [ ! -s "$dir/$file" ]; then
    fail "report $file is missing or empty"
    echo "?"
    return
  fi
  value=$(awk -v n="$name" '$1 == n && NF == 2 { print $2; exit }' "$dir/$file")
  if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    fail "no figure '$name' in $file"
    echo "?"
    return
  fi
  echo "$value"
}

# Slack, start, end and logic depth of each path of a report_checks file.
# Depth counts the cells after the launching register or macro.
paths() {
  awk '
    /^Endpoint / { end = $2; sub(/,$/, "", end); slack = $NF; n++; depth[n] = 0; seen = "" ; first = 1
                   ends[n] = end; slacks[n] = slack; next }
    /^Startpoint / { starts[n] = $2; sub(/,$/, "", starts[n]); next }
    / -> / { for (i = 1; i < NF; i++) if ($(i + 1) == "->") pin = $i
             cell = pin; sub(/\/[^\/]*$/, "", cell)
             if (first) { first = 0; launch = cell; next }
             if (cell != launch && index(seen, " " cell " ") == 0) { depth[n]++; seen = seen " " cell " " } }
    END { for (i = 1; i <= n; i++) printf "%9s  %4d  %s -> %s\n", slacks[i], depth[i], starts[i], ends[i] }
  ' "$1"
}

path_section() {
  local file=$1 title=$2 count=$3
  if [ ! -s "$dir/$file" ] || ! grep -q '^Endpoint ' "$dir/$file"; then
    fail "report $file is missing or holds no path"
    return
  fi
  echo "$title"
  echo "    slack  depth  start -> end"
  paths "$dir/$file" | head -n "$count"
}

wns=$(figure wns.txt wns)
tns=$(figure tns.txt tns)
cells=$(figure results.txt cells)
area=$(figure results.txt area)
registers=$(figure results.txt registers)
flops=$(figure registers.txt flops)
latches=$(figure registers.txt latches)
macros=$(figure registers.txt macros)
[ -s "$dir/cells.txt" ] || fail "report cells.txt is missing or empty"
[ -f "$dir/drv.txt" ] || fail "report drv.txt is missing"
[ -f "$dir/failing_ends.txt" ] || fail "report failing_ends.txt is missing"

# The register count excludes macros, the register query includes them
if [[ $flops =~ ^[0-9]+$ && $macros =~ ^[0-9]+$ && $registers =~ ^[0-9]+$ ]]; then
  flops=$((flops - macros))
  [ "$flops" -eq "$registers" ] || fail "flop counts disagree ($flops and $registers)"
fi

# Failing endpoints and the layout estimate from the log
failing=$(grep -c '^Endpoint .*slack -' "$dir/failing_ends.txt" || true)
estimate=$(grep -o 'the clock of .*' "$log" | head -n 1 || true)
[ -n "$estimate" ] || fail "no layout estimate of the clock in the log"

echo "synth: $dir, $seconds s"
printf '  %-28s %s ps\n' "WNS (setup)" "$wns"
printf '  %-28s %s ps\n' "TNS (setup)" "$tns"
printf '  %-28s %s\n' "failing endpoints" "$failing"
printf '  %-28s %s\n' "cells (macros included)" "$cells"
printf '  %-28s %s um2\n' "area (macros included)" "$area"
printf '  %-28s %s\n' "flops" "$flops"
printf '  %-28s %s\n' "macros" "$macros"
printf '  %-28s %s\n' "latches" "$latches"
printf '  %-28s %s\n' "layout estimate" "$estimate"
echo "  Slacks are by ideal clock and fan-out wires, hold is not timed."
echo
path_section paths.txt "Worst paths" 5
echo
case $block in
  top)
    path_section path_issue_pick.txt "Issue pick, from the scheduler" 1
    path_section path_issue_pick_in.txt "Issue pick, registers into the scheduler" 1
    echo
    path_section path_bank_request.txt "Operand read, requests into the banks" 1
    path_section path_operand_read.txt "Operand read, from the banks" 1
    path_section path_operand_dispatch.txt "Operand read, collectors to port registers" 1
    ;;
  lsu)
    path_section path_a3_l1.txt "A3 lookup, into the L1's registers" 1
    path_section path_a3_memq.txt "A3 lookup, into the memory request queue" 1
    echo
    path_section path_a5_array.txt "A5 line select, from the L1 data macros" 1
    path_section path_a5_line.txt "A5 line select, from the L1 into the PMT" 1
    ;;
  mma)
    path_section path_m1_products.txt "M1 gather and products, from the skid buffer head" 1
    path_section path_m2_sum.txt "M2 add of C, within the dot-product lanes" 1
    path_section path_m3_clamp.txt "M3 clamp, into the join register" 1
    ;;
  *)
    fail "unknown block '$block'"
    ;;
esac
echo
path_section path_inputs.txt "From the input ports" 1
echo
path_section path_units.txt "Worst path into each unit" 100

if [ "$status" -ne 0 ]; then
  echo "synth: FAILED, reports incomplete" >&2
  exit 1
fi
if [[ $wns =~ ^- ]]; then
  if [ "$setup_check" = "0" ]; then
    echo "synth: worst setup slack is $wns ps, not checked in this run (SYNTH_SETUP_CHECK=0)" >&2
    exit 0
  fi
  echo "synth: FAILED, setup timing is violated at the constrained clock" >&2
  exit 1
fi
# The margin is checked on the worst path, since the WNS report stops at zero
if [ "$margin" != "0" ]; then
  worst=$(awk '/^Endpoint / { print $NF; exit }' "$dir/paths.txt")
  if ! [[ $worst =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "synth: FAILED, no worst slack in paths.txt to check the $margin ps margin against" >&2
    exit 1
  fi
  if awk -v w="$worst" -v m="$margin" 'BEGIN { exit !(w < m) }'; then
    if [ "$setup_check" = "0" ]; then
      echo "synth: worst setup slack is $worst ps, short of the $margin ps margin, not checked in this run (SYNTH_SETUP_CHECK=0)" >&2
      exit 0
    fi
    echo "synth: FAILED, worst setup slack $worst ps is short of the $margin ps margin" >&2
    exit 1
  fi
  echo "synth: worst setup slack $worst ps, margin of $margin ps met"
fi
