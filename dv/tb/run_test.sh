#!/usr/bin/env bash
# Run one top-level test and record its verdict

set -u
binary=$1
build=$2
test=$3
seed_name=$4
seed=$5
result=$6
log=${result%.result}.log
coverage=${result%.result}.dat

# run from random initial state under the named seed
mkdir -p "$(dirname "$result")"
rm -f "$coverage"
start=$SECONDS
if [ ! -x "$binary" ]; then
  printf '%-4s %-5s %-20s %-11s %s\n' FAIL "$build" "$test" "$seed_name" "not built" | tee "$result"
  exit 0
fi

# Stop a listed known failure at a fixed cycle cap, because most of them hang
# until a progress check fires; KNOWN_FAILURE_CYCLE_CAP=0 runs them in full.
cap=0
known=$(dirname "$0")/../tests/cases/known_failures.txt
if grep -q "^$test " "$known"; then cap=${KNOWN_FAILURE_CYCLE_CAP:-150000}; fi

timeout "${TB_TIMEOUT:-600}" "$binary" +TEST="$test" +SEED_NAME="$seed_name" +SEED="$seed" \
  +CYCLE_CAP="$cap" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$coverage" >"$log" 2>&1
status=$?

# pass only on a clean exit with a PASSED verdict
summary=$(grep -m1 '^RESULT ' "$log")
if [ "$status" -eq 0 ] && [[ "$summary" == *": PASSED"* ]]; then
  verdict=PASS
  detail=${summary#*PASSED }
else
  verdict=FAIL
  if [ "$status" -eq 124 ]; then
    detail="timed out, log $log"
  else
    first_error=$(grep -m1 -E '^(ERROR|%Error)' "$log")
    detail="exit $status, ${first_error:-no verdict}, log $log"
  fi
fi

# show the measured figures now, because the suite stops at a failed target
grep '^PERF' "$log"
printf '%-4s %-5s %-20s %-11s %s (%d s)\n' "$verdict" "$build" "$test" "$seed_name" "$detail" \
  $((SECONDS - start)) | tee "$result"
