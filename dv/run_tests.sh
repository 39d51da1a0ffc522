#!/usr/bin/env bash
# Builds and runs the unit and top-level tests of both builds, called by make test
set -u

cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-1200}
: "${VERILATOR_BUILD:?set by make test}" "${VERILATOR_RUN:?set by make test}" "${SIM_TEST:?set by make test}"

known_file=dv/tests/known_issues.txt
tb_files=(formal/cws_sva.f dv/tb/files.f)

# Builds: name, RTL file list, test list, defines
builds=(
  "stack rtl/cws_stack.f dv/tests/tests.txt"
  "barrier rtl/cws_barrier.f dv/tests/tests_barrier.txt +define+CWS_DIV_BARRIER"
)

# The binaries are built with coverage, so every run also leaves its
# coverage data in the build's folder for make coverage.
rm -rf "$out/results" "$out/logs" "$out/units" "$out/stack" "$out/barrier" "$out/jobs.txt"
mkdir -p "$out/results" "$out/logs" "$out/units/logs" "$out/units/data"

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

# Jobs as "name|label|log stem|command" lines, run in parallel below
jobs_file=$out/jobs.txt
: >"$jobs_file"

add_job() {
  echo "$1|$2|$3|$4" >>"$jobs_file"
}

fill() {
  local text=$1
  text=${text//\{files\}/$2}
  text=${text//\{top\}/$3}
  echo "${text//\{seed\}/$4}"
}

coverage_file() {
  echo "+verilator+coverage+file+$1.dat"
}

# Unit testbenches
# A unit folder named div_<build> belongs to that build alone, every other
# one counts for both.
unit_dirs=()
for list in dv/unit/*/files.f; do
  [[ -f $list ]] && unit_dirs+=("$(basename "$(dirname "$list")")")
done

for dir in "${unit_dirs[@]}"; do
  top=tb_$dir
  echo "build $top"
  if $VERILATOR_BUILD -f "dv/unit/$dir/files.f" --top-module "$top" \
    --Mdir "$out/units/$top" -o "$top" >"$out/units/$top.build.log" 2>&1; then
    stem=$out/units/data/$top
    add_job "$top" "$top" "$out/units/logs/$top" \
      "$out/units/$top/$top $(fill "$VERILATOR_RUN" "" "" 1) $(coverage_file "$stem") +seed=1"
  else
    error "$top does not build, see $out/units/$top.build.log"
  fi
done

# Top-level testbench, once a build
first_top=
for build_line in "${builds[@]}"; do
  read -r build rtl_list tests_file defines <<<"$build_line"
  dir=$out/$build
  mkdir -p "$dir/logs" "$dir/data"
  : >"$dir/jobs.txt"
  top_list=$dir/top.f
  top_ok=1
  for list in "$rtl_list" "${tb_files[@]}" "$tests_file"; do
    if [[ ! -f $list ]]; then
      error "$build build: $list is missing"
      top_ok=0
    fi
  done
  printf -- '-f %s\n' "$rtl_list" "${tb_files[@]}" >"$top_list"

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
  ((top_ok)) || continue

  echo "build tb_top, $build build"
  if $VERILATOR_BUILD -f "$top_list" ${defines:-} --top-module tb_top \
    --Mdir "$dir/tb_top" -o tb_top >"$dir/tb_top.build.log" 2>&1; then
    for test in "${top_tests[@]}"; do
      read -r name seed <<<"$test"
      label=$name-$seed
      add_job "$name" "$name seed $seed, $build build" "$dir/logs/$label" \
        "$dir/tb_top/tb_top $(fill "$VERILATOR_RUN" "" "" "$seed") $(coverage_file "$dir/data/$label") +test=$name +seed=$seed"
      echo "$label $seed $dir/tb_top/tb_top +test=$name +seed=$seed" >>"$dir/jobs.txt"
    done
  else
    error "tb_top of the $build build does not build, so ${#top_tests[@]} tests did not run, see $dir/tb_top.build.log"
  fi

  # The first test again under the simulator
  read -r name seed <<<"${top_tests[0]}"
  add_job "$name" "$name seed $seed, $build build (simulator)" "$dir/logs/$name-simulator" \
    "$(fill "$SIM_TEST" "$top_list" tb_top "$seed") ${defines:-} +test=$name +seed=$seed"
  [[ -z $first_top ]] && first_top=$build
done

# A short unit run under the simulator
if ((${#unit_dirs[@]})); then
  dir=${unit_dirs[0]}
  add_job "tb_$dir" "tb_$dir (simulator)" "$out/units/logs/tb_$dir-simulator" \
    "$(fill "$SIM_TEST" "dv/unit/$dir/files.f" "tb_$dir" 1) +seed=1"
fi

# Run
run_one() {
  local index=$1 name=$2 label=$3 stem=$4 command=$5
  local log=$stem.log verdict status
  echo "$command" >"$log"
  timeout "$timeout_s" $command >>"$log" 2>&1
  status=$?
  echo "$status" >"$stem.status"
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

count=$(wc -l <"$jobs_file")
echo "run $count tests, $jobs at a time"
index=0
while IFS='|' read -r name label stem command; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  index=$((index + 1))
  run_one "$(printf %04d $index)" "$name" "$label" "$stem" "$command" &
done <"$jobs_file"
wait

# Unit runs count for the builds they belong to
for build_line in "${builds[@]}"; do
  read -r build _ <<<"$build_line"
  dir=$out/$build
  [[ -f $dir/jobs.txt ]] || continue
  for unit in "${unit_dirs[@]}"; do
    [[ $unit == div_* && $unit != "div_$build" ]] && continue
    top=tb_$unit
    for kind in log status; do
      [[ -f $out/units/logs/$top.$kind ]] && cp "$out/units/logs/$top.$kind" "$dir/logs/"
    done
    [[ -f $out/units/data/$top.dat ]] && cp "$out/units/data/$top.dat" "$dir/data/"
    echo "$top 1 $out/units/$top/$top +seed=1" >>"$dir/jobs.txt"
  done
done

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
