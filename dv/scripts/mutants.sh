#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the design and runs its test.
# A mutant is killed when its test fails. Rows whose test is not in the test
# list are reported as not run, and waived rows name their reason. Proved rows
# are left to formal/mutants/run.sh.
set -u

# FIRST ERROR
# As the simulator of a mutant's test, runs the simulation in its own process group and ends it at
# its first ERROR or TEST FAILED line, which already fails the test. Once one simulation of the
# test has failed, the test's later simulations are not run and report an error instead, so a
# script test such as encbin fails at its first failing bench and not after all of them.
if [ "${1:-}" = --sim ]; then
  shift
  failed=$MUTANT_DIR/failed
  if [ -e "$failed" ]; then
    echo "ERROR not run, an earlier simulation of this test failed ($(cat "$failed"))"
    exit 1
  fi
  output=$MUTANT_DIR/sim.out
  # Made empty before the simulation starts, because tail gives up on a file that does not exist yet.
  : >"$output"
  setsid "$@" >"$output" 2>&1 &
  sim=$!
  trap 'kill -- -"$sim" 2>/dev/null; exit 143' TERM INT HUP
  tail -n +1 --pid="$sim" -f "$output" | awk -v group="$sim" '{ print }
    /^ERROR|TEST FAILED/ {
      system("kill -- -" group " 2>/dev/null")
      print "stopped at the first reported error"
      exit 1
    }' &
  wait $!
  stopped=$?
  wait "$sim"
  status=$?
  [ "$stopped" = 0 ] || status=1
  [ "$status" = 0 ] || echo "$*" >"$failed"
  exit "$status"
fi

table=$1
build=${BUILD:-build}/mutants
jobs=${JOBS:-4}
: "${SIM:?SIM must name the simulator command}"
# A mutant can make its test report an error every cycle up to the watchdog, so the simulator's
# output is cut to its head and tail as it is written. Unit tests and the script tests that fail on
# an ERROR line stop at their first failure. A top-level test passes on TEST PASSED alone, so
# it runs to its end.
fail_fast_scripts="dv/unit/encbin/run.sh"
SIM_TOP="$PWD/dv/scripts/log_cap.sh $SIM"
SIM="$PWD/dv/scripts/log_cap.sh $PWD/dv/scripts/mutants.sh --sim $SIM"
mkdir -p "$build"

run_mutant() {
  local id=$1 file=$2 number=$3 old=$4 new=$5 test=$6
  local dir=$build/$id
  # The mutant holds one job slot, and its test runs on that slot alone.
  unset SLOT_DIR
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r rtl dv "$dir"/
  local current
  current=$(sed -n "${number}p" "$file")
  if [ "$current" != "$old" ]; then
    echo "GONE $id $file:$number"
    return
  fi
  awk -v n="$number" -v text="$new" 'NR == n { print text; next } { print }' "$file" > "$dir/$file"
  local entry
  entry=$(grep -E "^$test\s" dv/tests.list | head -n 1)
  local sim=$SIM
  if [ "$(awk '{ print $2 }' <<< "$entry")" = "!" ] &&
    ! grep -q -F -w "$(awk '{ print $4 }' <<< "$entry")" <<< "$fail_fast_scripts"; then
    sim=$SIM_TOP
  fi
  if [ -n "$entry" ]; then
    (cd "$dir" && printf '%s\n' "$entry" > one.list && \
       MUTANT_DIR=$PWD SIM="$sim" BUILD=run JOBS=1 bash dv/scripts/regress.sh one.list) > "$dir/result.txt" 2>&1
  elif grep -q -E "^$test\s" dv/tb/tests.list; then
    (cd "$dir" && SIM="$SIM_TOP" TB_OUT=run JOBS=1 bash dv/scripts/run_tests.sh "$test") > "$dir/result.txt" 2>&1
    sed -i -E 's/^(PASS|FAIL) ([a-z0-9_]+) seed [0-9]+/\1 \2/' "$dir/result.txt"
  else
    echo "NOTRUN $id (test $test is in no test list)"
    return
  fi
  if grep -q "^PASS $test" "$dir/result.txt"; then
    echo "SURVIVED $id $test"
  elif grep -q "time-out" "$dir/result.txt"; then
    echo "NOTRUN $id (time-out is no kill)"
  else
    echo "KILLED $id $test"
  fi
}
export -f run_mutant
export build SIM SIM_TOP fail_fast_scripts

results=$(grep '^M' "$table" | awk -F'\t' '$9 == "yes"' |
  while IFS=$'\t' read -r id unit class file number old new test ci reason; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$number" "$old" "$new" "$test"
  done | xargs -0 -r -n 6 -P "$jobs" dv/scripts/slot.sh bash -c 'run_mutant "$@"' _)
echo "$results" | sort

killed=$(grep -c '^KILLED' <<< "$results")
survived=$(grep -c '^SURVIVED' <<< "$results")
gone=$(grep -c -E '^(GONE|NOTRUN)' <<< "$results")
waived=$(grep '^M' "$table" | awk -F'\t' '$9 == "waived"' | wc -l)
proved=$(grep '^M' "$table" | awk -F'\t' '$9 == "proved"' | wc -l)
echo "mutants: $killed killed, $survived survived, $gone not run, $waived waived, $proved proved"
# Waived rows are known survivors and are not run, but each needs its reason,
# and no more than two may be waived.
unexplained=$(grep '^M' "$table" | awk -F'\t' '$9 == "waived" && $10 == ""' | wc -l)
[ "$waived" -le 2 ] || echo "more than two rows waived"
[ "$unexplained" -eq 0 ] || echo "$unexplained waived rows give no reason"
echo "$killed passed, $((survived + gone)) failed"
[ "$survived" -eq 0 ] && [ "$gone" -eq 0 ] && [ "$waived" -le 2 ] && [ "$unexplained" -eq 0 ]
