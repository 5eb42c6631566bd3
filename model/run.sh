#!/usr/bin/env bash
# Link model checks

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/model
limit=300
models="link_msgs link_pipe"
failed=0

# Check for the model checker
if ! command -v rumur > /dev/null; then
  echo "model: rumur not found (apt package rumur)"
  exit 1
fi
mkdir -p "$out"

for name in $models; do
  src=$root/model/$name.m
  log=$out/$name.log
  echo "model $name: generating the verifier"
  if ! rumur --colour off "$src" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1; then
    echo "model $name: FAIL, rumur could not read the model (see $out/$name.gen.log)"
    failed=1
    continue
  fi

  echo "model $name: compiling"
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "model $name: FAIL, the verifier did not compile (see $out/$name.cc.log)"
    failed=1
    continue
  fi

  # Run with a time limit, printing the verifier's progress lines
  echo "model $name: checking (limit ${limit} s)"
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$log" 2>&1 &
  pid=$!
  tick=0
  while kill -0 "$pid" 2> /dev/null; do
    sleep 1
    tick=$((tick + 1))
    if [ $((tick % 20)) -eq 0 ] && kill -0 "$pid" 2> /dev/null; then
      last=$(grep -E "queue\.$|remaining$" "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
      echo "model $name: ${tick} s, ${last:-starting}"
    fi
  done
  wait "$pid"
  status=$?
  seconds=$(( $(date +%s) - start ))

  # Take the verdict only from the verifier's own summary
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .* rules fired.*/\1/p' "$log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    echo "model $name: FAIL, time-out after ${limit} s"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$log" || [ -z "$states" ]; then
    echo "model $name: FAIL after ${seconds} s (exit $status), first lines of the report:"
    grep -E -A 3 "error trace for|violated|not hit|Assertion|failed" "$log" | head -n 12
    failed=1
  else
    echo "model $name: PASS, $states states in ${seconds} s"
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "model: FAILED"
  exit 1
fi
echo "model: all models passed"
