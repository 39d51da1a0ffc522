#!/usr/bin/env bash
# Builds and runs the unit and top-level tests, called by make test
set -u

cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-1200}
: "${VERILATOR_BUILD:?set by make test}" "${VERILATOR_RUN:?set by make test}" "${SIM_TEST:?set by make test}"

tests_file=dv/tests/tests.txt
known_file=dv/tests/known_issues.txt
top_files=(rtl/cws_stack.f formal/cws_sva.f dv/tb/files.f)

rm -rf "$out/results" "$out/logs"
mkdir -p "$out/results"

errors=()
error() {
  echo "ERROR: $*"
  errors+=("$*")
}

# Known issues, one "NAME reason" a line
declare -A known
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=${reason:-no reason given}
  done <"$known_file"
fi

# Test list: "name|label|command" lines, run in parallel below
jobs_file=$out/jobs.txt
: >"$jobs_file"

add_job() {
  echo "$1|$2|$3" >>"$jobs_file"
}

fill() {
  local text=$1
  text=${text//\{files\}/$2}
  text=${text//\{top\}/$3}
  echo "${text//\{seed\}/$4}"
}

# Unit testbenches
unit_dirs=()
for list in dv/unit/*/files.f; do
  [[ -f $list ]] && unit_dirs+=("$(basename "$(dirname "$list")")")
done

for dir in "${unit_dirs[@]}"; do
  top=tb_$dir
  echo "build $top"
  if $VERILATOR_BUILD -f "dv/unit/$dir/files.f" --top-module "$top" \
    --Mdir "$out/$top" -o "$top" >"$out/$top.build.log" 2>&1; then
    add_job "$top" "$top" "$out/$top/$top $(fill "$VERILATOR_RUN" "" "" 1) +seed=1"
  else
    error "$top does not build, see $out/$top.build.log"
  fi
done

# Top-level testbench
top_list=$out/top.f
top_ok=1
for list in "${top_files[@]}" "$tests_file"; do
  if [[ ! -f $list ]]; then
    error "$list is missing"
    top_ok=0
  fi
done
printf -- '-f %s\n' "${top_files[@]}" >"$top_list"

top_tests=()
if [[ -f $tests_file ]]; then
  while read -r name seed extra; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    if [[ ! $seed =~ ^[0-9]+$ || -n ${extra:-} ]]; then
      error "$tests_file: line '$name $seed $extra' is not 'NAME SEED'"
      continue
    fi
    top_tests+=("$name $seed")
  done <"$tests_file"
fi

if ((top_ok && ${#top_tests[@]} == 0)); then
  error "$tests_file lists no test"
  top_ok=0
fi

if ((top_ok)); then
  echo "build tb_top"
  if $VERILATOR_BUILD -f "$top_list" --top-module tb_top \
    --Mdir "$out/tb_top" -o tb_top >"$out/tb_top.build.log" 2>&1; then
    for test in "${top_tests[@]}"; do
      read -r name seed <<<"$test"
      add_job "$name" "$name seed $seed" \
        "$out/tb_top/tb_top $(fill "$VERILATOR_RUN" "" "" "$seed") +test=$name +seed=$seed"
    done
  else
    error "tb_top does not build, so ${#top_tests[@]} tests did not run, see $out/tb_top.build.log"
  fi
fi

# A short subset under the simulator
if ((${#unit_dirs[@]})); then
  dir=${unit_dirs[0]}
  add_job "tb_$dir" "tb_$dir (simulator)" "$(fill "$SIM_TEST" "dv/unit/$dir/files.f" "tb_$dir" 1) +seed=1"
fi
if ((top_ok && ${#top_tests[@]})); then
  read -r name seed <<<"${top_tests[0]}"
  add_job "$name" "$name seed $seed (simulator)" \
    "$(fill "$SIM_TEST" "$top_list" tb_top "$seed") +test=$name +seed=$seed"
fi

# Run
run_one() {
  local index=$1 name=$2 label=$3 command=$4
  local log=$out/logs/$index.log verdict status
  echo "$command" >"$log"
  timeout "$timeout_s" $command >>"$log" 2>&1
  status=$?
  case $status in
    0) verdict=PASS ;;
    124) verdict="timeout after ${timeout_s}s" ;;
    *) verdict="exit $status" ;;
  esac
  if [[ $verdict == PASS ]] && grep -qE '(^|] )%(Error|Fatal)' "$log"; then
    verdict="error message in the log"
  fi
  echo "$name|$label|$verdict|$log" >"$out/results/$index"
}

mkdir -p "$out/logs"
count=$(wc -l <"$jobs_file")
echo "run $count tests, $jobs at a time"
index=0
while IFS='|' read -r name label command; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  index=$((index + 1))
  run_one "$(printf %04d $index)" "$name" "$label" "$command" &
done <"$jobs_file"
wait

# Report
passed=0
failed=0
known_failed=0
for result in "$out"/results/*; do
  [[ -f $result ]] || continue
  IFS='|' read -r name label verdict log <"$result"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS  $label"
    [[ -n ${known[$name]:-} ]] && echo "      $name passes and can leave $known_file"
  elif [[ -n ${known[$name]:-} ]]; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $label: $verdict, known issue: ${known[$name]}"
  else
    failed=$((failed + 1))
    echo "FAIL  $label: $verdict, see $log"
  fi
done

total=$((passed + failed + known_failed))
if ((total == 0)); then
  error "no test was found"
fi
for message in "${errors[@]}"; do
  echo "ERROR: $message"
done
((known_failed)) && echo "$known_failed known issues failed"
echo "$passed passed, $failed failed"
((failed == 0 && ${#errors[@]} == 0))
