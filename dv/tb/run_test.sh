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
cases=$(dirname "$0")/../tests/cases

# write the verdict line
report() {
  printf '%-5s %-5s %-20s %-11s %s (%d s)\n' "$1" "$build" "$test" "$seed_name" "$2" \
    $((SECONDS - start)) | tee "$result"
}

mkdir -p "$(dirname "$result")"
rm -f "$coverage"
start=$SECONDS
if [ ! -x "$binary" ]; then
  report FAIL "not built"
  exit 0
fi

# find this run's known-failure line: number, cap, limit and failure text
known=$(awk -v test="$test" -v build="$build" -v seed="$seed_name" '
  /^#/ || !NF { next }
  !($2 ~ /^(large|small)$/ && $4 ~ /^[0-9]+$/ && ($5 ~ /^[0-9]+$/ || $5 == "-") &&
    match($0, /"[^"]+"/)) { bad = FNR; exit }
  $1 == test && $2 == build && ($3 == seed || $3 == "*") && !found {
    found = FNR " " $4 " " $5 " " substr($0, RSTART + 1, RLENGTH - 2)
  }
  END {
    if (bad) { print "line " bad " unparsed"; exit 1 }
    if (found) print found
  }' "$cases/known_failures.txt")
if [ $? -ne 0 ]; then
  report FAIL "known_failures.txt: ${known:-not found}"
  exit 0
fi
known_line= cap=0 limit=- failure=
if [ -n "$known" ]; then read -r known_line cap limit failure <<<"$known"; fi

# A listed run is stopped at its line's cap, because most of these tests run
# until a progress check fires. KNOWN_FAILURE_CYCLE_CAP=0 runs them in full.
if [ "${KNOWN_FAILURE_CYCLE_CAP:-}" = 0 ]; then cap=0; fi

# take the longer of TB_TIMEOUT and the run's own limit
if [ -z "$known_line" ]; then
  limit=$(awk -v test="$test" -v seed="$seed_name" \
    '!/^#/ && $1 == test && $2 == seed && $4 ~ /^[0-9]+$/ {print $4; exit}' \
    "$cases/tests.txt" "$cases/perf.txt")
fi
timeout=${TB_TIMEOUT:-600}
if [[ "$limit" =~ ^[0-9]+$ ]] && [ "$limit" -gt "$timeout" ]; then timeout=$limit; fi

# run from random initial state under the named seed
timeout "$timeout" "$binary" +TEST="$test" +SEED_NAME="$seed_name" +SEED="$seed" \
  +CYCLE_CAP="$cap" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$coverage" >"$log" 2>&1
status=$?

# Take the scoreboard's lines as errors only when the run counted them. A test
# that changes DRAM behind the scoreboard expects its errors.
error_lines='^(ERROR|%Error)'
if grep -q -E '^ERROR .*: scoreboard found [0-9]+ errors' "$log"; then
  error_lines='^(ERROR|%Error|cie_scoreboard: ERROR)'
fi
first_error=$(grep -m1 -E "$error_lines" "$log")

# pass only on a clean exit with a PASSED verdict
summary=$(grep -m1 '^RESULT ' "$log")
if [ "$status" -eq 0 ] && [[ "$summary" == *": PASSED"* ]]; then
  verdict=PASS
  detail=${summary#*PASSED }
elif [ "$status" -eq 124 ]; then
  verdict=FAIL
  detail="timed out, log $log"
else
  verdict=FAIL
  detail="exit $status, ${first_error:-no verdict}, log $log"
fi

# A listed run is known only when it fails the way its line records
if [ -n "$known_line" ] && [ "$verdict" = FAIL ] && [ "$status" -ne 124 ] &&
  [[ "$first_error" == *"$failure"* ]]; then
  verdict=KNOWN
fi

# show the measured figures now, because the suite stops at a failed target
grep '^PERF' "$log"
report "$verdict" "$detail"

# note a listed run that passed or failed another way, so the list can be mended
if [ -n "$known_line" ] && [ "$verdict" = PASS ]; then
  note="passed, so known_failures.txt line $known_line no longer matches a failure"
elif [ -n "$known_line" ] && [ "$verdict" = FAIL ]; then
  note="failed without \"$failure\" in its first error, which known_failures.txt line $known_line expects"
fi
if [ -n "$known_line" ] && [ "$verdict" != KNOWN ]; then echo "LISTED $note" | tee -a "$result"; fi
