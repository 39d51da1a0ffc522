#!/usr/bin/env bash
# Builds and runs the load-store unit's standalone tests
set -u

cd "$(dirname "$0")/../.."
out=${BUILD_DIR:-build/test}/lsu
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-1200}
: "${VERILATOR_BUILD:?set by make test}" "${VERILATOR_RUN:?set by make test}" "${SIM_TEST:?set by make test}"

known_file=dv/tests/known_issues.txt
rtl_list=rtl/cws_lsu.f
tb_list=dv/lsu/files.f
defines=

rm -rf "$out"
mkdir -p "$out/results"

errors=()
error() {
  echo "ERROR: $*"
  errors+=("$*")
}

fill() {
  local text=$1
  text=${text//\{files\}/$2}
  text=${text//\{top\}/$3}
  echo "${text//\{seed\}/$4}"
}

# Known issues, one "NAME reason" a line, shared with the issue stage's list
declare -A known
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=${reason:-no reason given}
  done <"$known_file"
fi

# Builds: name, test list, defines. The proof size shrinks every table, so
# full tables, replacements and stalls come often.
builds=(
  "full dv/lsu/tests.txt"
  "proof dv/lsu/tests_proof.txt +define+CWS_SIZE_PROOF"
)

for list in "$rtl_list" "$tb_list"; do
  [[ -f $list ]] || error "$list is missing"
done
top_list=$out/top.f
printf -- '-f %s\n' "$rtl_list" "$tb_list" >"$top_list"
runs=()

for build_line in "${builds[@]}"; do
  read -r build tests_file build_defines <<<"$build_line"
  build_defines="$defines ${build_defines:-}"
  dir=$out/$build
  mkdir -p "$dir/logs" "$dir/data"
  jobs_file=$dir/jobs.txt
  : >"$jobs_file"
  tests=()
  if [[ -f $tests_file ]]; then
    while read -r name seed extra; do
      [[ -z ${name:-} || $name == \#* ]] && continue
      if [[ ! $seed =~ ^[0-9]+$ || -n ${extra:-} ]]; then
        error "$tests_file: line '$name $seed $extra' is not 'NAME SEED'"
        continue
      fi
      tests+=("$name $seed")
    done <"$tests_file"
  else
    error "$tests_file is missing"
  fi
  if ((${#tests[@]} == 0)); then
    error "$tests_file lists no test"
    continue
  fi
  [[ -f $rtl_list && -f $tb_list ]] || continue

  echo "build tb_lsu, $build size"
  if $VERILATOR_BUILD -f "$top_list" $build_defines --top-module tb_lsu --Mdir "$dir/tb_lsu" \
    -o tb_lsu >"$dir/tb_lsu.build.log" 2>&1; then
    for test in "${tests[@]}"; do
      read -r name seed <<<"$test"
      label=$name-$seed
      runs+=("$name|$name seed $seed, $build size|$dir/logs/$label|$dir/tb_lsu/tb_lsu $(fill "$VERILATOR_RUN" "" "" "$seed") +verilator+coverage+file+$dir/data/$label.dat +test=$name +seed=$seed")
      echo "$label $seed $dir/tb_lsu/tb_lsu +test=$name +seed=$seed" >>"$jobs_file"
    done
  else
    error "tb_lsu at the $build size does not build, so ${#tests[@]} tests did not run, see $dir/tb_lsu.build.log"
  fi
  # The first test again under the simulator
  read -r name seed <<<"${tests[0]}"
  runs+=("$name|$name seed $seed, $build size (simulator)|$dir/logs/$name-simulator|$(fill "$SIM_TEST" "$top_list" tb_lsu "$seed") $build_defines +test=$name +seed=$seed")
done

# Attached build: the issue stage's testbench with the unit on its LSU port,
# in both divergence builds. Files of the unit's list that the issue stage's
# list already holds are left out, so no package is read twice.
attached=(
  "stack rtl/cws_stack.f dv/lsu/tests_attached.txt"
  "barrier rtl/cws_barrier.f dv/lsu/tests_attached_barrier.txt +define+CWS_DIV_BARRIER"
)
for build_line in "${attached[@]}"; do
  read -r build issue_list tests_file build_defines <<<"$build_line"
  build_defines="$defines +define+CWS_TB_LSU_ATTACHED ${build_defines:-}"
  dir=$out/attached-$build
  mkdir -p "$dir/logs" "$dir/data"
  jobs_file=$dir/jobs.txt
  : >"$jobs_file"
  for list in "$issue_list" "$tests_file" formal/cws_sva.f dv/tb/files.f dv/lsu/attach.f; do
    [[ -f $list ]] || error "$list is missing"
  done
  [[ -f $issue_list && -f $rtl_list && -f $tests_file ]] || continue
  grep -vxF -f "$issue_list" "$rtl_list" >"$dir/unit.f"
  printf -- '-f %s\n' "$issue_list" "$dir/unit.f" formal/cws_sva.f dv/lsu/attach.f dv/tb/files.f \
    >"$dir/top.f"
  tests=()
  while read -r name seed extra; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    if [[ ! $seed =~ ^[0-9]+$ || -n ${extra:-} ]]; then
      error "$tests_file: line '$name $seed $extra' is not 'NAME SEED'"
      continue
    fi
    tests+=("$name $seed")
  done <"$tests_file"
  if ((${#tests[@]} == 0)); then
    error "$tests_file lists no test"
    continue
  fi

  echo "build tb_top with the unit attached, $build build"
  if $VERILATOR_BUILD -f "$dir/top.f" $build_defines --top-module tb_top --Mdir "$dir/tb_top" \
    -o tb_top >"$dir/tb_top.build.log" 2>&1; then
    for test in "${tests[@]}"; do
      read -r name seed <<<"$test"
      label=$name-$seed
      runs+=("attached/$name|$name seed $seed, attached $build build|$dir/logs/$label|$dir/tb_top/tb_top $(fill "$VERILATOR_RUN" "" "" "$seed") +verilator+coverage+file+$dir/data/$label.dat +test=$name +seed=$seed")
      echo "$label $seed $dir/tb_top/tb_top +test=$name +seed=$seed" >>"$jobs_file"
    done
  else
    error "tb_top with the unit attached, $build build, does not build, see $dir/tb_top.build.log"
  fi
done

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
  if [[ $verdict == PASS ]] && ! grep -q "^PASS: ${name#attached/}\$" "$log"; then
    verdict="no PASS line in the log"
  fi
  if [[ $verdict == PASS ]] && grep -qE '(^|] )%(Error|Fatal)' "$log"; then
    verdict="error message in the log"
  fi
  echo "$name|$label|$verdict|$log" >"$out/results/$index"
}

echo "run ${#runs[@]} tests, $jobs at a time"
index=0
for run in "${runs[@]}"; do
  IFS='|' read -r name label stem command <<<"$run"
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  index=$((index + 1))
  run_one "$(printf %04d $index)" "$name" "$label" "$stem" "$command" &
done
wait

passed=0
failed=0
known_failed=0
for result in "$out"/results/*; do
  [[ -f $result ]] || continue
  IFS='|' read -r name label verdict log <"$result"
  grep -h '^PERF ' "$log" | sed 's/^/      /'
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

((passed + failed + known_failed)) || error "no test ran"
for message in "${errors[@]}"; do
  echo "ERROR: $message"
done
((known_failed)) && echo "$known_failed known issues failed"
echo "load-store unit: $passed passed, $failed failed"
((failed == 0 && ${#errors[@]} == 0))
