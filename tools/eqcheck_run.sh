#!/usr/bin/env bash
# Proves one synthesized netlist equal to the RTL with eqcheck, called by make equivalence
#
# Arguments: the work folder, which holds synth/ (netlist and stages of the
# same synthesis run). The reference goes to ref/ and the job file and logs
# to the work folder itself, because eqcheck refuses inputs in the folder it
# runs in and paths through symbolic links.
set -u

work=$1
: "${SYNTHESIS:?}" "${EQUIVALENCE:?}" "${EQ_TOP:?}" "${EQ_FILE_LIST:?}" "${EQ_LIBS:?}" \
  "${EQ_MACRO_LIBS:?}" "${EQ_CLOCKS:?}" "${EQ_BUDGET_S:?}"
EQ_DEFINES=${EQ_DEFINES:-}
EQ_PARAMETERS=${EQ_PARAMETERS:-}
EQ_THREADS=${EQ_THREADS:-}

netlist=synth/$EQ_TOP.v
stages=synth/stages
for need in "$work/$netlist" "$work/$stages/hints.lec"; do
  [[ -f $need ]] || { echo "eqcheck: $need is missing" >&2; exit 1; }
done
work=$(realpath "$work")

# Reference, with the RAM macros as Liberty cells so they are compared at their pins
rm -rf "$work/ref"
mkdir -p "$work/ref"
ref_options=(--top "$EQ_TOP" -o "$work/ref/ref.v" --findings "$work/ref/ref.findings")
for lib in $EQ_MACRO_LIBS; do
  ref_options+=(--lib "$lib")
done
for define in $EQ_DEFINES; do
  ref_options+=(-D "$define")
done
for parameter in $EQ_PARAMETERS; do
  ref_options+=(-G "$parameter")
done
start=$(date +%s)
if ! $SYNTHESIS ref "${ref_options[@]}" -f "$EQ_FILE_LIST" >"$work/ref/ref.log" 2>&1; then
  tail -n 20 "$work/ref/ref.log" >&2
  echo "eqcheck: the reference could not be written, see $work/ref/ref.log" >&2
  exit 1
fi
if grep -q '^stop' "$work/ref/ref.findings"; then
  grep '^stop' "$work/ref/ref.findings" >&2
  echo "eqcheck: the reference was refused" >&2
  exit 1
fi
echo "eqcheck: reference written in $(($(date +%s) - start)) s"

# Job: every x of the reference must hold for any value, and registers may be
# merged or moved, as the synthesis run reports in its stages.
quote_list() {
  local out="" item
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  echo "[$out]"
}
# shellcheck disable=SC2086
{
  echo "input_paths:"
  echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"
  echo "  - ['$netlist', 'ref/ref.v.boxes']"
  echo "verilog_design1_top: '$EQ_TOP'"
  echo "verilog_design2_top: '$EQ_TOP'"
  echo "liberty_files: $(quote_list $EQ_LIBS)"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: $(quote_list $EQ_CLOCKS)"
  echo "hints: ['$stages']"
  echo "budget_wall_s: $EQ_BUDGET_S"
  [[ -n $EQ_THREADS ]] && echo "threads: $EQ_THREADS"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

# Only exit 0 is a proof: 1 is a difference and 2 no answer
start=$(date +%s)
(cd "$work" && $EQUIVALENCE --config job.yaml >run.log 2>&1)
status=$?
elapsed=$(($(date +%s) - start))
grep -h 'Verdict' "$work/run.log" | sed 's/^.*\] //'
if [[ $status -ne 0 ]]; then
  tail -n 20 "$work/run.log" >&2
  echo "eqcheck: no proof (exit $status) after $elapsed s, see $work/run.log" >&2
  exit 1
fi
echo "eqcheck: proved equal in $elapsed s"
