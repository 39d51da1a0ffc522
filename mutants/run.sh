#!/usr/bin/env bash
# Runs the mutants of mutants/mutants.tsv against their tests (usage: run.sh [ID...])
#
# Each mutant goes into its own copy of rtl/ and runs the one test of its row
# with seed 1. It is killed when the test ran and failed (a check, an
# assertion or the cycle watchdog) and survives when the test passed. A line
# that is gone, a missing test, a build error or a time-out is not a kill.
set -u

cd "$(dirname "$0")/.."
: "${SIM_TEST:?set by make mutants}"
table=${MUTANT_TABLE:-mutants/mutants.tsv}
waivers=mutants/waivers.txt
stack_tests=dv/tests/tests.txt
barrier_tests=dv/tests/tests_barrier.txt
lsu_tests=dv/lsu/tests.txt
mma_tests=dv/mma/tests.txt
out=${BUILD_DIR:-build/mutants}
limit=${MUTANT_TIMEOUT:-300}
seed=1

fill() {
  local text=$SIM_TEST
  text=${text//\{files\}/$1}
  text=${text//\{top\}/$2}
  echo "${text//\{seed\}/$seed}"
}

# Survivors waived with a reason, at most two
declare -A waived=()
status=0
if [[ -f $waivers ]]; then
  while read -r id reason; do
    [[ -z $id || $id == \#* ]] && continue
    if [[ -z ${reason:-} ]]; then
      echo "ERROR: $waivers: $id has no reason"
      status=1
    fi
    waived[$id]=${reason:-}
  done <"$waivers"
  if ((${#waived[@]} > 2)); then
    echo "ERROR: $waivers waives ${#waived[@]} mutants, at most two are allowed"
    status=1
  fi
fi

# One mutant: prints its verdict
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id log=$out/$id/run.log found top list code defines= build

  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  found=$(sed -n "${line}p" "$dir/$file" 2>/dev/null | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [[ $found != "$old" ]]; then
    echo "not run: line gone, $file:$line no longer holds the old text"
    return
  fi
  OLD_LINE=$line NEW_TEXT=$new awk '
    FNR == ENVIRON["OLD_LINE"] + 0 { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] }
    { print }
  ' "$dir/$file" >"$dir/mutated.sv" && mv "$dir/mutated.sv" "$dir/$file"

  # File lists pointed at the copy
  list=$dir/files.f
  case $test in
    -) echo "not run: no test named"; return ;;
    tb_*)
      top=$test
      if [[ ! -f dv/unit/${test#tb_}/files.f ]]; then
        echo "not run: no unit testbench $test"
        return
      fi
      sed -E "s#(^|[+ ])rtl/#\1$dir/rtl/#" "dv/unit/${test#tb_}/files.f" >"$list"
      ;;
    *)
      # A top-level test runs in the stack build, or in the barrier build
      # when only the barrier build lists it. A test of a companion unit's
      # list runs in its standalone testbench at the full size.
      top=tb_top
      if [[ -f $stack_tests ]] && grep -qE "^$test([[:space:]]|$)" "$stack_tests"; then
        build=stack
      elif [[ -f $barrier_tests ]] && grep -qE "^$test([[:space:]]|$)" "$barrier_tests"; then
        build=barrier
        defines=+define+CWS_DIV_BARRIER
      elif [[ -f $lsu_tests ]] && grep -qE "^$test([[:space:]]|$)" "$lsu_tests"; then
        build=lsu
        top=tb_lsu
      elif [[ -f $mma_tests ]] && grep -qE "^$test([[:space:]]|$)" "$mma_tests"; then
        build=mma
        top=tb_mma
      else
        echo "not run: $test is listed in none of $stack_tests, $barrier_tests, $lsu_tests and $mma_tests"
        return
      fi
      sed -E "s#(^|[+ ])rtl/#\1$dir/rtl/#" "rtl/cws_$build.f" >"$dir/$build.f"
      if [[ $build == lsu || $build == mma ]]; then
        printf -- '-f %s\n' "$dir/$build.f" "dv/$build/files.f" >"$list"
      else
        printf -- '-f %s\n' "$dir/$build.f" dv/tb/files.f >"$list"
      fi
      ;;
  esac

  echo "$(fill "$list" "$top") $defines +test=$test +seed=$seed" >"$log"
  timeout "$limit" $(fill "$list" "$top") $defines "+test=$test" "+seed=$seed" >>"$log" 2>&1
  code=$?

  # The testbench prints PASS or FAIL once it has run, so a run without
  # either line did not build or did not start
  if ((code == 124)); then
    echo "not run: time-out after ${limit}s, see $log"
  elif ! grep -qE '^(PASS|FAIL): ' "$log"; then
    echo "not run: does not build or did not start (exit $code), see $log"
  elif ((code != 0)); then
    echo "killed"
  elif grep -q '^FAIL: ' "$log"; then
    echo "not run: FAIL printed but exit 0, see $log"
  else
    echo "survived"
  fi
}

# Mutants run MUTANT_JOBS at a time, and their rows print in table order
mkdir -p "$out"
parallel=${MUTANT_JOBS:-1}
rows=()
while IFS=$'\t' read -r id file line old new class test; do
  [[ -z $id || $id == \#* ]] && continue
  if (($# > 0)) && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" >"$out/$id.verdict" </dev/null &
  rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$class"$'\t'"$test")
done <"$table"
wait

killed=0
survived=0
not_run=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line class test <<<"$row"
  verdict=$(cat "$out/$id.verdict" 2>/dev/null)
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [[ -n ${waived[$id]:-} ]]; then
        verdict="survived, waived: ${waived[$id]}"
      else
        status=1
      fi
      ;;
    *)
      not_run=$((not_run + 1))
      status=1
      [[ -n $verdict ]] || verdict="not run: no verdict"
      ;;
  esac
  printf '%-4s %-9s %-22s %-32s %s\n' "$id" "$class" "${file#rtl/}:$line" "$test" "$verdict"
done

echo "$killed killed, $survived survived, $not_run not run"
exit $status
