#!/usr/bin/env bash
# Runs every proof in this folder and prints one line per proof and a total.
set -uo pipefail
cd "$(dirname "$0")"

BUILD_DIR=${FORMAL_BUILD:-../build/formal}
JOBS=${JOBS:-4}
LIMIT=${FORMAL_LIMIT:-600}

proofs=()
for sby_file in *.sby; do
  proofs+=("${sby_file%.sby}")
done
if [ $# -gt 0 ]; then
  proofs=("$@")
fi

# MISSING TOOLS
missing=0
for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    missing=1
  fi
done
if [ "$missing" -ne 0 ]; then
  for name in "${proofs[@]}"; do
    echo "FAIL $name (tools missing)"
  done
  echo "0 passed, ${#proofs[@]} failed"
  exit 1
fi

mkdir -p "$BUILD_DIR"

# PROOFS
# Each proof runs with its own limit of LIMIT seconds of processor time for
# every solver process, and three times that on the clock, so that checks run
# side by side on a busy machine do not turn a slow proof into a failure. Only
# a PASS status from the prover counts, so a counterexample, an unknown result,
# a solver stopped at its limit or a time-out all fail.
run_one() {
  local name=$1
  local start end status
  start=$(date +%s)
  (ulimit -t "$LIMIT" && exec timeout $((3 * LIMIT)) sby -f -d "$BUILD_DIR/$name" "$name.sby") \
    >"$BUILD_DIR/$name.log" 2>&1
  status=$?
  end=$(date +%s)
  if [ "$status" -eq 0 ] && [ -f "$BUILD_DIR/$name/PASS" ]; then
    echo "PASS $name ($((end - start)) s)"
  elif [ "$status" -eq 124 ]; then
    echo "FAIL $name (no result after $((3 * LIMIT)) s)"
  else
    local reason
    reason=$(grep -m1 -E 'Assert failed|summary: failed|ERROR' "$BUILD_DIR/$name.log" | sed 's/^SBY [0-9:]* \[[^]]*\] //')
    echo "FAIL $name ($((end - start)) s, ${reason:-status $status}, see $BUILD_DIR/$name.log)"
  fi
}
export -f run_one
export BUILD_DIR LIMIT

results=$(printf '%s\n' "${proofs[@]}" |
  xargs -P "$JOBS" -I{} ../dv/scripts/slot.sh bash -c 'run_one {}')
printf '%s\n' "$results" | sort -k2

passed=$(printf '%s\n' "$results" | grep -c '^PASS ')
failed=$((${#proofs[@]} - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
