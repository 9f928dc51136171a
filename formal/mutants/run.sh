#!/usr/bin/env bash
# Proves the mutants that have a proof here equivalent to the design they were cut from.
set -uo pipefail
shopt -s nullglob
cd "$(dirname "$0")"

root=$(cd ../.. && pwd)
table=$root/dv/mutants.tsv
BUILD_DIR=${FORMAL_BUILD:-$root/build/formal_mutants}
JOBS=${JOBS:-4}
LIMIT=${FORMAL_LIMIT:-1200}

proofs=()
for proof_file in M*.sby M*.ys; do
  proofs+=("${proof_file%.*}")
done
if [ $# -gt 0 ]; then
  proofs=("$@")
fi

# MISSING TOOLS
missing=0
for tool in sby yosys yosys-abc timeout; do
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

# PROOFS
# The original file is staged as gold.v and the file with the row applied as
# gate.v. A row whose old text is no longer on its line fails, because the
# proof would then be about a different design.
run_one() {
  local id=$1
  local dir=$BUILD_DIR/$id
  local row proof file number old new start end status
  rm -rf "$dir" && mkdir -p "$dir"
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -f "$id.sby" ]; then
    proof=$id.sby
  else
    proof=$id.ys
  fi
  if [ -z "$row" ] || [ ! -f "$proof" ]; then
    echo "FAIL $id (no row or no proof)"
    return
  fi
  IFS=$'\t' read -r _ _ _ file number old new _ <<<"$row"
  if [ "$(sed -n "${number}p" "$root/$file")" != "$old" ]; then
    echo "FAIL $id ($file:$number no longer holds the old text)"
    return
  fi

  cp "$root"/rtl/*.v "$root"/rtl/*.vh "$proof" "$dir"/
  cp "$root/$file" "$dir/gold.v"
  awk -v n="$number" -v text="$new" 'NR == n { print text; next } { print }' \
    "$root/$file" >"$dir/gate.v"

  # A SymbiYosys proof must leave its PASS file, a Yosys equivalence script
  # must exit cleanly from its closing equiv_status -assert.
  start=$(date +%s)
  if [ "$proof" = "$id.sby" ]; then
    (cd "$dir" && ulimit -t "$LIMIT" && timeout $((3 * LIMIT)) sby -f -d work "$proof" >proof.log 2>&1)
    status=$?
    [ "$status" -eq 0 ] && [ ! -f "$dir/work/PASS" ] && status=1
  else
    (cd "$dir" && ulimit -t "$LIMIT" && timeout $((3 * LIMIT)) yosys -q -l proof.log -s "$proof" >/dev/null 2>&1)
    status=$?
  fi
  end=$(date +%s)
  if [ "$status" -eq 0 ]; then
    echo "PASS $id ($((end - start)) s)"
  elif [ "$status" -eq 124 ]; then
    echo "FAIL $id (no result after $((3 * LIMIT)) s)"
  else
    echo "FAIL $id ($((end - start)) s, status $status, see $dir/proof.log)"
  fi
}
export -f run_one
export BUILD_DIR LIMIT root table

results=$(printf '%s\n' "${proofs[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one {}')
printf '%s\n' "$results" | sort -k2

passed=$(printf '%s\n' "$results" | grep -c '^PASS ')
failed=$((${#proofs[@]} - passed))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
