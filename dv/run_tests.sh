#!/usr/bin/env bash
# Builds and runs every testbench of the issue stage and its companion units, called by make test
set -u

cd "$(dirname "$0")/.."
out=${BUILD_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-2}
# Builds at once, at most one for every 10 GB of memory
build_memory_gb=${BUILD_MEMORY_GB:-10}
memory_gb=$(awk '/^MemTotal:/ { print int($2 / 1048576) }' /proc/meminfo)
build_limit=$((memory_gb / build_memory_gb))
((build_limit >= 1)) || build_limit=1
timeout_s=${TEST_TIMEOUT:-1200}
: "${VERILATOR_BUILD:?set by make test}" "${VERILATOR_RUN:?set by make test}" "${SIM_TEST:?set by make test}"

known_file=dv/tests/known_issues.txt
lsu_list=rtl/cws_lsu.f
declare -A unit_lists=([lsu]=$lsu_list [mma]=rtl/cws_mma.f)

# Builds: folder, simulator run (sim or -), top, file lists, test list,
# defines and Verilator options. The units' proof checkers are bound into
# every build of the unit. The list "lsu" or "mma" is the unit's list less
# the files that the issue stage's list already holds, so no package is
# read twice. A known issue of an attached build is listed as
# attached/NAME. The units' cover points sit in generate loops, so their
# standalone builds keep every instance's counts apart. Options that
# start with -- go to Verilator only.
lsu_flags=--coverage-per-instance
lsu_sva=formal/cws_lsu_sva.f,formal/cws_lsu_split_sva.f
mma_flags=--coverage-per-instance
# The coverage report reads no attached run, so those builds count nothing
attach_lists=lsu,mma,formal/cws_sva.f,$lsu_sva,formal/cws_mma_sva.f,dv/attach/files.f,dv/tb/files.f
attach_flags="--no-coverage-line --no-coverage-user"
builds=(
  "stack sim tb_top rtl/cws_stack.f,formal/cws_sva.f,dv/tb/files.f dv/tests/tests.txt"
  "barrier sim tb_top rtl/cws_barrier.f,formal/cws_sva.f,dv/tb/files.f dv/tests/tests_barrier.txt +define+CWS_DIV_BARRIER"
  "lsu/full sim tb_lsu $lsu_list,$lsu_sva,dv/lsu/files.f dv/lsu/tests.txt $lsu_flags"
  "lsu/proof sim tb_lsu $lsu_list,$lsu_sva,dv/lsu/files.f dv/lsu/tests_proof.txt $lsu_flags +define+CWS_SIZE_PROOF"
  "attached-stack - tb_top rtl/cws_stack.f,$attach_lists dv/attach/tests_stack.txt +define+CWS_TB_ATTACHED $attach_flags"
  "attached-barrier - tb_top rtl/cws_barrier.f,$attach_lists dv/attach/tests_barrier.txt +define+CWS_TB_ATTACHED +define+CWS_DIV_BARRIER $attach_flags"
  "mma/full sim tb_mma rtl/cws_mma.f,formal/cws_mma_sva.f,dv/mma/files.f dv/mma/tests.txt $mma_flags"
  "mma/layout sim tb_mma rtl/cws_mma.f,formal/cws_mma_sva.f,dv/mma/files.f dv/mma/tests_layout.txt $mma_flags +define+CWS_SIZE_LAYOUT"
)

# Unit testbenches: a folder named div_<build> belongs to that build, one
# named lsu_* to the load-store unit, and every other one to both issue
# stage builds. The first runs again under the
# simulator.
unit_dirs=()
for list in dv/unit/*/files.f; do
  [[ -f $list ]] && unit_dirs+=("$(basename "$(dirname "$list")")")
done

unit_groups() {
  case $1 in
    div_*) echo "${1#div_}" ;;
    lsu_*) echo lsu/units ;;
    *) echo "stack barrier" ;;
  esac
}

rm -rf "$out/results" "$out/logs" "$out/units" "$out/stack" "$out/barrier" "$out/lsu" "$out/mma" "$out/attached-stack" "$out/attached-barrier" "$out/jobs.txt"
mkdir -p "$out/results" "$out/units/logs" "$out/units/data" "$out/lsu/units/logs" "$out/lsu/units/data"
: >"$out/lsu/units/jobs.txt"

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

fill() {
  local text=$1
  text=${text//\{files\}/$2}
  text=${text//\{top\}/$3}
  echo "${text//\{seed\}/$4}"
}

# Work items. A build takes build_jobs slots and queues its runs when it
# succeeds, a run takes one slot.
b_label=() b_dir=() b_top=() b_command=() b_runs=() b_seconds=()
r_name=() r_label=() r_stem=() r_command=() r_seconds=()

add_run() {
  r_name+=("$1")
  r_label+=("$2")
  r_stem+=("$3")
  r_command+=("$4")
}

add_build() {
  b_label+=("$1")
  b_dir+=("$2")
  b_top+=("$3")
  b_command+=("$4")
  b_runs+=("$5")
}

read_tests() {
  local file=$1 name seed extra
  tests=()
  if [[ ! -f $file ]]; then
    error "$file is missing"
    return
  fi
  while read -r name seed extra; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    if [[ ! $seed =~ ^[0-9]+$ || -n ${extra:-} ]]; then
      error "$file: line '$name $seed $extra' is not 'NAME SEED'"
      continue
    fi
    tests+=("$name $seed")
  done <"$file"
  ((${#tests[@]})) || error "$file lists no test"
}

sim_runs=()

for build_line in "${builds[@]}"; do
  read -r folder sim top lists tests_file defines <<<"$build_line"
  defines=${defines:-}
  dir=$out/$folder
  mkdir -p "$dir/logs" "$dir/data"
  : >"$dir/jobs.txt"
  top_list=$dir/top.f
  : >"$top_list"
  ok=1
  IFS=, read -ra parts <<<"$lists"
  for list in "${parts[@]}"; do
    if [[ -n ${unit_lists[$list]:-} ]]; then
      unit_list=${unit_lists[$list]}
      if [[ -f ${parts[0]} && -f $unit_list ]]; then
        grep -vxF -f "${parts[0]}" "$unit_list" >"$dir/$list.f"
        list=$dir/$list.f
      else
        list=$unit_list
      fi
    elif [[ $list == \[*\] ]]; then
      list=${list:1:-1}
      [[ -f $list ]] || continue
    fi
    if [[ -f $list ]]; then
      echo "-f $list" >>"$top_list"
    else
      error "$folder build: $list is missing"
      ok=0
    fi
  done
  read_tests "$tests_file"
  ((ok && ${#tests[@]})) || continue

  key_prefix=
  [[ $folder == attached-* ]] && key_prefix=attached/
  first_run=${#r_name[@]}
  for test in "${tests[@]}"; do
    read -r name seed <<<"$test"
    label=$name-$seed
    add_run "$key_prefix$name" "$name seed $seed, $folder" "$dir/logs/$label" \
      "$dir/$top/$top $(fill "$VERILATOR_RUN" "" "" "$seed") +verilator+coverage+file+$dir/data/$label.dat +test=$name +seed=$seed"
    echo "$label $seed $dir/$top/$top +test=$name +seed=$seed" >>"$dir/jobs.txt"
  done
  add_build "$top, $folder" "$dir" "$top" \
    "$VERILATOR_BUILD -j $build_jobs -f $top_list $defines --top-module $top --Mdir $dir/$top -o $top" \
    "$(seq -s ' ' "$first_run" $((${#r_name[@]} - 1)))"

  if [[ $sim == sim ]]; then
    read -r name seed <<<"${tests[0]}"
    sim_runs+=(${#r_name[@]})
    sim_defines=$(tr ' ' '\n' <<<"$defines" | grep -v '^--' | tr '\n' ' ')
    add_run "$key_prefix$name" "$name seed $seed, $folder (simulator)" "$dir/logs/$name-simulator" \
      "$(fill "$SIM_TEST" "$top_list" "$top" "$seed") $sim_defines+test=$name +seed=$seed"
  fi
done

for unit in "${unit_dirs[@]}"; do
  top=tb_$unit
  flags=
  [[ $unit == lsu_* ]] && flags=$lsu_flags
  stem=$out/units/logs/$top
  add_run "$top" "$top" "$stem" \
    "$out/units/$top/$top $(fill "$VERILATOR_RUN" "" "" 1) +verilator+coverage+file+$out/units/data/$top.dat +seed=1"
  add_build "$top" "$out/units" "$top" \
    "$VERILATOR_BUILD -j $build_jobs $flags -f dv/unit/$unit/files.f --top-module $top --Mdir $out/units/$top -o $top" \
    $((${#r_name[@]} - 1))
done
if ((${#unit_dirs[@]})); then
  top=tb_${unit_dirs[0]}
  sim_runs+=(${#r_name[@]})
  add_run "$top" "$top (simulator)" "$out/units/logs/$top-simulator" \
    "$(fill "$SIM_TEST" "dv/unit/${unit_dirs[0]}/files.f" "$top" 1) +seed=1"
fi

# One build or run, in the background
do_build() {
  local index=$1 start=$SECONDS
  ${b_command[$index]} >"${b_dir[$index]}/${b_top[$index]}.build.log" 2>&1
  local status=$?
  echo "$((SECONDS - start))" >"${b_dir[$index]}/${b_top[$index]}.seconds"
  return $status
}

do_run() {
  local index=$1 start=$SECONDS
  local name=${r_name[$index]} stem=${r_stem[$index]} command=${r_command[$index]}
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
  echo "$name|${r_label[$index]}|$verdict|$log|$((SECONDS - start))" >"$out/results/$(printf %04d "$index")"
}

# Scheduling. Every waiting item has a rank, and the loop starts the items
# in rank order while they fit in the free slots. The testbench builds of
# the table come first, largest first as listed, since they take longest and
# every run waits for one. The long runs of a built testbench (random, long
# and perf tests) follow, so that the last of them does not start late, then
# the unit testbench builds and then every other run.
queue=()
sort_queue=0
declare -A queued=()

enqueue() {
  local rank=$1 kind=$2 index=$3
  queue+=("$rank $kind $index")
  sort_queue=1
  [[ $kind == r ]] && queued[$index]=1
  return 0
}

run_rank() {
  local name=${r_name[$1]##*/}
  case $name in
    *random* | *long* | *perf*) echo 1 ;;
    *) echo 3 ;;
  esac
}

for index in "${!b_label[@]}"; do
  if [[ ${b_dir[$index]} == "$out/units" ]]; then
    enqueue 2 b "$index"
  else
    enqueue 0 b "$index"
  fi
done
for index in "${sim_runs[@]}"; do
  enqueue 3 r "$index"
done

declare -A running=()
free=$jobs
builds_running=0
start=$SECONDS
echo "${#b_label[@]} builds, ${#r_name[@]} runs, $jobs slots, $build_jobs a build, at most $build_limit builds at once"
while ((${#queue[@]} || ${#running[@]})); do
  if ((sort_queue)); then
    mapfile -t queue < <(printf '%s\n' "${queue[@]}" | sort -s -n -k 1,1)
    sort_queue=0
  fi
  waiting=()
  for ((position = 0; position < ${#queue[@]}; position++)); do
    item=${queue[$position]}
    index=${item##* }
    kind=${item#* }
    kind=${kind%% *}
    cost=1
    [[ $kind == b ]] && cost=$build_jobs
    # A build past the memory limit waits without holding up the runs, and
    # an item without room holds up every item behind it
    if [[ $kind == b ]] && ((builds_running >= build_limit)); then
      waiting+=("$item")
      continue
    fi
    if ((cost > free && ${#running[@]} > 0)); then
      waiting+=("${queue[@]:position}")
      break
    fi
    if [[ $kind == b ]]; then
      builds_running=$((builds_running + 1))
      do_build "$index" &
    else
      do_run "$index" &
    fi
    running[$!]="$kind $index $cost"
    free=$((free - cost))
  done
  queue=("${waiting[@]}")
  wait -n -p finished
  status=$?
  [[ -n ${running[$finished]:-} ]] || continue
  read -r kind index cost <<<"${running[$finished]}"
  unset "running[$finished]"
  free=$((free + cost))
  [[ $kind == b ]] || continue
  builds_running=$((builds_running - 1))
  log=${b_dir[$index]}/${b_top[$index]}.build.log
  if ((status == 0)); then
    echo "built ${b_label[$index]} in $(cat "${b_dir[$index]}/${b_top[$index]}.seconds") s"
    for run in ${b_runs[$index]}; do
      enqueue "$(run_rank "$run")" r "$run"
    done
  else
    count=$(wc -w <<<"${b_runs[$index]}")
    error "${b_label[$index]} does not build, so $count runs did not run, see $log"
  fi
done
echo "all builds and runs took $((SECONDS - start)) s"

# Unit runs count for the builds they belong to
for unit in "${unit_dirs[@]}"; do
  top=tb_$unit
  for group in $(unit_groups "$unit"); do
    dir=$out/$group
    [[ -f $dir/jobs.txt ]] || continue
    for kind in log status; do
      [[ -f $out/units/logs/$top.$kind ]] && cp "$out/units/logs/$top.$kind" "$dir/logs/"
    done
    [[ -f $out/units/data/$top.dat ]] && cp "$out/units/data/$top.dat" "$dir/data/"
    echo "$top 1 $out/units/$top/$top +seed=1" >>"$dir/jobs.txt"
  done
done

# Report, in the order of the runs
passed=0
failed=0
known_failed=0
for index in "${!r_name[@]}"; do
  result=$out/results/$(printf %04d "$index")
  if [[ ! -f $result ]]; then
    if [[ -n ${queued[$index]:-} ]]; then
      failed=$((failed + 1))
      echo "FAIL  ${r_label[$index]}: no result, see ${r_stem[$index]}.log"
    fi
    continue
  fi
  IFS='|' read -r name label verdict log seconds <"$result"
  grep -h '^PERF ' "$log" | sed 's/^/      /'
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    echo "PASS  $label ($seconds s)"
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
echo "$passed passed, $failed failed"
((failed == 0 && ${#errors[@]} == 0))
