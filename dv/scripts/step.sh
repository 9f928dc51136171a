#!/usr/bin/env bash
# usage: step.sh NAME COMMAND...
# Runs one step of the checks with every line of its output led by the step's name, so that steps
# run side by side stay readable. The unprefixed output goes to STEP_LOGS/NAME.log and the exit
# status to STEP_LOGS/NAME.status, which .ci/run reads for its summary.
name=$1
shift
logs=${STEP_LOGS:-build/steps}
mkdir -p "$logs"
rm -f "$logs/$name.status"

"$@" 2>&1 | tee "$logs/$name.log" | sed -u "s/^/$name: /"
status=${PIPESTATUS[0]}
echo "$status" >"$logs/$name.status"
echo "$name: took $SECONDS s"
exit "$status"
