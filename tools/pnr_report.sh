#!/usr/bin/env bash
# Summary of one layout run; fails on any violation or a missing report
# Usage: pnr_report.sh PNR_DIR SECONDS NEIGHBOUR_LATENCY DESIGN CLOCK_PERIOD_PS
set -uo pipefail

dir=$1
seconds=$2
neighbour_latency=${3:-}
design=${4:-}
stated_period=${5:-}
platform=asap7
reports=$dir/reports/$platform/$design/base
logs=$dir/logs/$platform/$design/base
signoff=$reports/signoff
corners="WC BC"
status=0
timing_faults=()

# Faults are also kept in a file, since many checks run in a subshell
fault_file=$(mktemp)
trap 'rm -f "$fault_file"' EXIT

fail() {
  echo "pnr: $*" >&2
  echo "$*" >>"$fault_file"
  status=1
}

[ -n "$design" ] || { echo "pnr: no design name given" >&2; exit 1; }

# One value from a "name value" line of design.txt
figure() {
  local value
  value=$(awk -v n="$1" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$signoff/design.txt" 2>/dev/null)
  if [ -z "$value" ]; then
    fail "no figure '$1' in $signoff/design.txt"
    echo "?"
    return
  fi
  echo "$value"
}

# Slack of the one path in a full report
worst_slack() {
  local file=$1 value
  if [ ! -s "$file" ]; then
    fail "report $file is missing or empty"
    echo "?"
    return
  fi
  value=$(awk '/slack \((MET|VIOLATED)\)/ { print $1; exit }' "$file")
  if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    fail "no slack in $file"
    echo "?"
    return
  fi
  echo "$value"
}

# Earliest and latest clock arrival at the register pins, rising edge
insertion() {
  awk '/^rise -> rise/ { rise = 1 } rise && NF == 3 && $3 == "latency" { print $1, $2; exit }' "$1" 2>/dev/null
}

# Count and sum of the failing ends of an end-format report
failing() {
  local file=$1
  if [ ! -f "$file" ]; then
    fail "report $file is missing"
    echo "? ?"
    return
  fi
  awk '/\(VIOLATED\)$/ { n++; s += $(NF - 1) } END { printf "%d %.1f\n", n, s }' "$file"
}

# Names that one check_setup report lists. Each heading gives a count,
# which must match the names below it, and any other line fails.
setup_finds() {
  local file=$1 count
  if [ ! -f "$file" ]; then
    fail "report $file is missing"
    echo "?"
    return
  fi
  count=$(awk '
    /^Warning: There (is|are) [0-9]+ / { heading += $4; next }
    /^  [^ ]/ { names++; next }
    /^\[(WARNING|INFO) [A-Z]+-[0-9]+\]/ || /^[[:space:]]*$/ { next }
    { unparsed++ }
    END { if (unparsed || heading != names) print "?"; else print names + 0 }
  ' "$file")
  [ "$count" = "?" ] && fail "$file holds a line that is not understood, or a count that does not match its names"
  echo "$count"
}

# First few names of a check_setup report, for the fault message
setup_names() {
  awk '/^  [^ ]/ { if (++n <= 5) printf "%s%s", (n > 1 ? ", " : ""), $1 } END { if (n > 5) printf ", ..." }' "$1" 2>/dev/null
}

if [ ! -s "$signoff/design.txt" ]; then
  echo "pnr: no sign-off report in $signoff" >&2
  exit 1
fi

step=$(figure step)
[ "$step" = "6_final" ] || fail "the flow stopped before the end, figures are of $step"

# Routing
nets=$(figure nets)
routed_nets=$(figure routed_nets)
routed=$(figure routed)
[ "$routed" = "1" ] || fail "the design is not fully routed"
[ "$nets" = "$routed_nets" ] || fail "$routed_nets of $nets nets carry wires"

# Router DRC, from its last report and its log
drc_report=$reports/5_route_drc.rpt
route_log=$logs/5_2_route.log
drc="?"
if [ -f "$drc_report" ]; then
  drc=$(grep -c '^ *violation type' "$drc_report")
else
  fail "router DRC report $drc_report is missing"
fi
drc_log="?"
if [ -f "$route_log" ]; then
  drc_log=$(grep -o 'Number of violations = [0-9]*' "$route_log" | tail -n 1 | grep -o '[0-9]*$')
  [ -n "$drc_log" ] || { fail "no violation count in $route_log"; drc_log="?"; }
else
  fail "router log $route_log is missing"
fi
[ "$drc" = "0" ] || fail "the router leaves $drc DRC violations"
[ "$drc_log" = "$drc" ] || fail "the router's log counts $drc_log violations, its report $drc"

echo "pnr: $dir, $seconds s, figures of step $step"
printf '  %-30s %s\n' "parasitics" "$(figure parasitics | tr -d '"')"
printf '  %-30s %s of %s\n' "routed nets" "$routed_nets" "$nets"
printf '  %-30s %s\n' "router DRC violations" "$drc"
printf '  %-30s %s\n' "cells (no macros, fill, taps)" "$(figure logic_cells)"
printf '  %-30s %s\n' "of which hold buffers" "$(figure hold_buffers)"
printf '  %-30s %s\n' "macros" "$(figure macros)"
printf '  %-30s %s\n' "fill, decap and tap cells" "$(figure physical_cells)"
echo
printf '  %-6s %12s %14s %8s %12s %14s %8s\n' corner "setup worst" "setup TNS" "ends" "hold worst" "hold TNS" "ends"
for corner in $corners; do
  setup_worst=$(worst_slack "$signoff/${corner}_setup_worst.txt")
  hold_worst=$(worst_slack "$signoff/${corner}_hold_worst.txt")
  read -r setup_count setup_tns < <(failing "$signoff/${corner}_setup_failing.txt")
  read -r hold_count hold_tns < <(failing "$signoff/${corner}_hold_failing.txt")
  printf '  %-6s %9s ps %11s ps %8s %9s ps %11s ps %8s\n' "$corner" \
    "$setup_worst" "$setup_tns" "$setup_count" "$hold_worst" "$hold_tns" "$hold_count"
  [[ $setup_worst =~ ^- || $setup_worst = "?" ]] && timing_faults+=("setup fails at $corner ($setup_count ends, worst $setup_worst ps)")
  [[ $hold_worst =~ ^- || $hold_worst = "?" ]] && timing_faults+=("hold fails at $corner ($hold_count ends, worst $hold_worst ps)")
  [[ $setup_count = 0 || $setup_worst =~ ^- ]] || timing_faults+=("setup ends and worst slack disagree at $corner")
  [[ $hold_count = 0 || $hold_worst =~ ^- ]] || timing_faults+=("hold ends and worst slack disagree at $corner")
done
echo "  Worst slacks are shown met or not, and TNS sums the failing ends."

# Clock insertion delay against the neighbours' latency in the constraints
echo
printf '  %-6s %16s %16s\n' corner "insertion min" "insertion max"
smallest=""
for corner in $corners; do
  file=$signoff/${corner}_clock_latency.txt
  read -r insertion_min insertion_max < <(insertion "$file")
  if ! [[ ${insertion_min:-} =~ ^[0-9]+(\.[0-9]+)?$ && ${insertion_max:-} =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
    fail "no clock insertion delay in $file"
    insertion_min="?"
    insertion_max="?"
  elif [ -z "$smallest" ] || awk -v a="$insertion_min" -v b="$smallest" 'BEGIN { exit !(a < b) }'; then
    smallest=$insertion_min
  fi
  printf '  %-6s %13s ps %13s ps\n' "$corner" "$insertion_min" "$insertion_max"
done
if ! [[ $neighbour_latency =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
  fail "no neighbour clock latency figure given ('$neighbour_latency')"
elif [ -z "$smallest" ]; then
  fail "no clock insertion delay to check the neighbour latency of $neighbour_latency ps against"
else
  echo "  Neighbour clock latency in the constraints: $neighbour_latency ps, smallest insertion $smallest ps."
  awk -v a="$neighbour_latency" -v b="$smallest" 'BEGIN { exit !(a <= b) }' \
    || timing_faults+=("the neighbour clock latency of $neighbour_latency ps exceeds the smallest insertion delay, $smallest ps")
fi

# Clock against the stated period, which comes from the make include
echo
time_unit=$(figure time_unit)
clock_count=$(figure clocks)
[ "$time_unit" = "ps" ] || fail "the timer reports times in '$time_unit', the checks expect ps"
if ! [[ $stated_period =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
  fail "no stated clock period given ('$stated_period')"
elif [ "$clock_count" != "1" ]; then
  fail "the constraints define $clock_count clocks, the check expects one"
elif [ ! -s "$signoff/clocks.txt" ]; then
  fail "report $signoff/clocks.txt is missing or empty"
else
  read -r clock_name clock_period clock_sources <"$signoff/clocks.txt"
  if ! [[ ${clock_period:-} =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
    fail "no clock period in $signoff/clocks.txt"
  else
    printf '  %-30s %s on %s, %s ps (stated %s ps)\n' "clock" "$clock_name" "${clock_sources:-no port}" \
      "$clock_period" "$stated_period"
    awk -v a="$clock_period" -v b="$stated_period" 'BEGIN { exit !(a == b) }' \
      || timing_faults+=("the clock $clock_name is timed at $clock_period ps, the stated period is $stated_period ps")
  fi
fi
printf '  %-30s %s\n' "constraints" "$(figure constraints)"

# Minimum and maximum delays at every port, and no end left untimed
inputs_without=$(setup_finds "$signoff/inputs_without_delay.txt")
outputs_without=$(setup_finds "$signoff/outputs_without_delay.txt")
unconstrained=$(setup_finds "$signoff/unconstrained_endpoints.txt")
constant_ports="?"
if [ -f "$signoff/constant_ports.txt" ]; then
  constant_ports=$(grep -c . "$signoff/constant_ports.txt")
else
  fail "report $signoff/constant_ports.txt is missing"
fi
printf '  %-30s %s\n' "inputs missing a delay" "$inputs_without"
printf '  %-30s %s\n' "outputs missing a delay" "$outputs_without"
printf '  %-30s %s\n' "unconstrained endpoints" "$unconstrained"
printf '  %-30s %s\n' "ports held constant" "$constant_ports"
echo "  Every port but the clock needs a minimum and a maximum delay."
[ "$inputs_without" = "0" ] \
  || timing_faults+=("$inputs_without input port(s) lack a minimum or maximum delay ($(setup_names "$signoff/inputs_without_delay.txt"))")
[ "$outputs_without" = "0" ] \
  || timing_faults+=("$outputs_without output port(s) lack a minimum or maximum delay ($(setup_names "$signoff/outputs_without_delay.txt"))")
[ "$unconstrained" = "0" ] \
  || timing_faults+=("$unconstrained endpoint(s) are unconstrained ($(setup_names "$signoff/unconstrained_endpoints.txt"))")
[ "$constant_ports" = "0" ] \
  || timing_faults+=("$constant_ports port(s) are held constant by the constraints, see $signoff/constant_ports.txt")

# Failing ends, the worst few of each corner and side
for corner in $corners; do
  for side in setup hold; do
    file=$signoff/${corner}_${side}_failing.txt
    [ -f "$file" ] || continue
    if grep -q '(VIOLATED)$' "$file"; then
      echo
      echo "Failing $side ends at $corner (worst 10, paths in ${file%.txt}_paths.txt)"
      awk '/\(VIOLATED\)$/ { printf "  %9s  %s\n", $(NF - 1), $1 }' "$file" | sort -g | head -n 10
    fi
  done
done

if [ -s "$signoff/limits.txt" ] && grep -q 'VIOLATED' "$signoff/limits.txt"; then
  echo
  echo "Slew, capacitance or fanout limits are violated, see $signoff/limits.txt"
fi

echo
for fault in "${timing_faults[@]}"; do
  fail "$fault"
done
if [ "$status" -ne 0 ] || [ -s "$fault_file" ]; then
  echo "pnr: sign-off FAILED" >&2
  exit 1
fi
echo "pnr: sign-off passed"
