#!/bin/sh
# Check one Murphi model: run.sh BUILD_DIR NAME MODEL EXPECT [CONSTANT=VALUE,...]
# EXPECT is pass (no error, every state explored) or error (a planted bug or
# a rule as the plan first stated it, which the checker must reject).

set -u
build=$1
name=$2
model=$3
expect=$4
settings=${5:-}

: "${RUMUR:=rumur}"
: "${CC:=cc}"
: "${MODEL_THREADS:=2}"
: "${MODEL_TIMEOUT:=300}"

mkdir -p "$build" || exit 1
source_file=$build/$name.m
cp "$model" "$source_file" || exit 1
# A constant that is not found would silently check the clean model
for setting in $(echo "$settings" | tr ',' ' '); do
  constant=${setting%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant : [0-9]*;" "$source_file"; then
    echo "model: $name ERROR (no constant $constant in $model)"
    exit 1
  fi
  sed -i "s/^  $constant : [0-9]*;/  $constant : $value;/" "$source_file" || exit 1
done

if ! "$RUMUR" --quiet --colour off --threads "$MODEL_THREADS" --pack-state off \
     --output "$build/$name.c" "$source_file" >"$build/$name.rumur.log" 2>&1; then
  echo "model: $name ERROR (rumur failed, see $build/$name.rumur.log)"
  exit 1
fi
if ! "$CC" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
  echo "model: $name ERROR (C compile failed, see $build/$name.cc.log)"
  exit 1
fi

log=$build/$name.log
start=$(date +%s)
timeout "$MODEL_TIMEOUT" "$build/$name" >"$log" 2>&1 </dev/null
status=$?
seconds=$(( $(date +%s) - start ))
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)
states=${states:-unknown}

if [ $status -eq 124 ]; then
  echo "model: $name TIMEOUT after ${MODEL_TIMEOUT} s"
  exit 1
fi

if grep -q "No error found" "$log" && [ $status -eq 0 ]; then
  result=pass
  detail="no error, $states states"
elif grep -q "error(s) found" "$log"; then
  result=error
  detail=$(grep -m 1 -E "failed|deadlock|Assertion|undefined" "$log" | sed -e 's/^[[:space:]]*//' -e 's/[^ ]*\.m:[0-9.-]*: //')
else
  echo "model: $name ERROR (checker exit $status without a verdict, see $log)"
  exit 1
fi

if [ "$result" = "$expect" ]; then
  echo "model: $name PASS ($detail, ${seconds} s)"
  exit 0
fi
echo "model: $name FAIL (expected $expect, got: $detail, ${seconds} s)"
exit 1
