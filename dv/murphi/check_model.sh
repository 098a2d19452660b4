#!/bin/sh
# Murphi model check
#
# usage: check_model.sh MODEL NAME BUILD_DIR EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or text of the error that a faulty variant must produce.
set -eu

model=$1
name=$2
build=$3
expect=$4
shift 4

# Set the constants of this configuration
mkdir -p "$build"
source="$build/$name.m"
cp "$model" "$source"
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant: " "$source"; then
    echo "$name: FAIL, no constant $constant in $model"
    exit 1
  fi
  sed -i "s/^  $constant: .*;/  $constant: $value;/" "$source"
done

# Generate and compile the verifier
echo "$name: generating verifier"
rumur --quiet --threads "${MODEL_THREADS:-4}" --deadlock-detection stuck \
  --output "$build/$name.c" "$source"
echo "$name: compiling"
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

# Run it within the time limit
echo "$name: exploring"
start=$(date +%s)
status=0
timeout "${MODEL_TIMEOUT:-300}" "$build/$name" > "$build/$name.log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
states=$(grep -o "[0-9]* states, [0-9]* rules fired" "$build/$name.log" | tail -n 1 || true)
found=$(grep -A 2 "error trace for the error\|violated" "$build/$name.log" \
  | grep -v "error trace for the error\|^--$\|^\s*$" | head -n 1 | sed 's/^\s*//' || true)
grep "Rule .* fired" "$build/$name.log" > "$build/$name.trace" || true

# Compare with the expectation
if [ "$status" -eq 124 ]; then
  echo "$name: FAIL, time limit reached after $elapsed s"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    echo "$name: PASS, $states in $elapsed s"
    exit 0
  fi
  echo "$name: FAIL, ${found:-verifier exit $status} ($build/$name.log)"
  exit 1
fi
case "$found" in
  *"$expect"*)
    echo "$name: counterexample reproduced, $found, $states in $elapsed s"
    ;;
  *)
    echo "$name: FAIL, expected \"$expect\", got \"${found:-no error}\""
    exit 1
    ;;
esac
