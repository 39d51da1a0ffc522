#!/usr/bin/env bash
# Runs the planted bugs of mutants/proof_strength.tsv against their proofs (usage: proof_strength.sh [ID...])
#
# Each bug goes into its own copy of rtl/ and formal/, and its proof runs on
# that copy. A bug is caught only when the proof fails with a counterexample.
# A pass, an old text that is gone or found twice, an error or a time-out is
# not a catch, and the run then fails.
set -u

cd "$(dirname "$0")/.."
table=mutants/proof_strength.tsv
out=${BUILD_DIR:-build/proof_strength}
sby=${SBY:-sby}

# One bug: prints its verdict
run_one() {
  local id=$1 file=$2 old=$3 new=$4 proof=$5
  local dir=$out/$id proof_file proof_task hits result

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl formal "$dir/"

  hits=$(sed 's/^[[:space:]]*//;s/[[:space:]]*$//' "$dir/$file" | grep -cxF -- "$old")
  if ((hits != 1)); then
    echo "not run: $file holds the old text $hits times"
    return
  fi
  OLD_TEXT=$old NEW_TEXT=$new awk '
    {
      line = $0
      gsub(/^[ \t]+|[ \t]+$/, "", line)
      if (line == ENVIRON["OLD_TEXT"]) {
        match($0, /^[ \t]*/)
        $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]
      }
      print
    }
  ' "$dir/$file" >"$dir/mutated.sv" && mv "$dir/mutated.sv" "$dir/$file"

  proof_file=${proof%%.*}
  proof_task=
  [[ $proof == *.* ]] && proof_task=${proof#*.}
  if [[ ! -f $dir/formal/$proof_file.sby ]]; then
    echo "not run: no proof formal/$proof_file.sby"
    return
  fi
  (cd "$dir" && $sby -f -d run "formal/$proof_file.sby" $proof_task) >"$dir/run.log" 2>&1
  result=$(cut -d ' ' -f 1 "$dir/run/status" 2>/dev/null || echo ERROR)
  case $result in
    FAIL) echo "caught" ;;
    PASS) echo "missed: the proof passed" ;;
    *) echo "not run: proof ended with $result, see $dir/run.log" ;;
  esac
}

mkdir -p "$out"
status=0
caught=0
missed=0
while IFS=$'\t' read -r id file old new proof expected; do
  [[ -z $id || $id == \#* ]] && continue
  if (($# > 0)) && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  if [[ $expected != fail ]]; then
    echo "ERROR: $table: $id expects '$expected', only fail is allowed"
    status=1
    continue
  fi
  start=$(date +%s)
  verdict=$(run_one "$id" "$file" "$old" "$new" "$proof")
  seconds=$(($(date +%s) - start))
  if [[ $verdict == caught ]]; then
    caught=$((caught + 1))
  else
    missed=$((missed + 1))
    status=1
  fi
  printf '%-4s %-22s %-16s %s (%s s)\n' "$id" "${file#rtl/}" "$proof" "$verdict" "$seconds"
done <"$table"

echo "$caught caught, $missed not caught"
if ((caught + missed == 0)); then
  echo "ERROR: no planted bug was run"
  status=1
fi
exit $status
