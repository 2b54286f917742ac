#!/bin/sh
# ============================================================================
# run_model.sh
# Build and run one Murphi model configuration
# ============================================================================
#
# usage: run_model.sh NAME MODEL EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or the assertion text the counterexample must report.

set -u

name=$1
model=$2
expect=$3
shift 3

src=dv/murphi/$model.m
out=${MODEL_BUILD:-build/murphi}
limit=${MODEL_LIMIT:-300}
mkdir -p "$out"

# constant overrides
script=""
for pair in "$@"; do
  key=${pair%%=*}
  value=${pair#*=}
  grep -q "^  $key *: " "$src" || { echo "$name: no constant $key in $src"; exit 1; }
  script="$script s/^\\(  $key *: *\\)[^;]*;/\\1$value;/;"
done
sed "$script" "$src" > "$out/$name.m"

# generate and compile
rumur --quiet --deadlock-detection off --counterexample-trace full \
  ${MODEL_THREADS:+--threads "$MODEL_THREADS"} --output "$out/$name.c" "$out/$name.m" || exit 1
${CC:-cc} -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || exit 1

# run
start=$(date +%s)
timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$out/$name.log" | tail -n 1)

if [ "$status" -eq 124 ]; then
  echo "FAIL $name: ran past $limit s"
  exit 1
fi
if [ "$expect" = "pass" ]; then
  if [ "$status" -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: ${states:-?} states, $seconds s"
    exit 0
  fi
  echo "FAIL $name: $(grep -m 1 -E 'failed|violated|overflow|error:' "$out/$name.log")"
  echo "     trace in $out/$name.log"
  exit 1
fi
if [ "$status" -eq 1 ] && grep -q "$expect" "$out/$name.log"; then
  echo "PASS $name: counterexample found as expected ($expect), ${states:-?} states, $seconds s"
  exit 0
fi
echo "FAIL $name: expected the counterexample \"$expect\", exit $status"
exit 1
