#!/usr/bin/env bash
# usage: log_cap.sh COMMAND...
# Runs the command with its output and errors joined, and keeps the first and last LOG_KEEP lines of
# them (5000 unless set). Of the lines between, the pass lines and the first LOG_KEEP fail lines are
# kept as well, so that a test's verdict reads the same from the shortened output. The command's
# own exit status is returned.
set -u
"$@" 2>&1 | awk -v keep="${LOG_KEEP:-5000}" '
  NR <= keep { print; next }

  # LINES BETWEEN HEAD AND TAIL
  {
    slot = NR % keep
    if (NR > 2 * keep) {
      line = tail[slot]
      if (line ~ /PASSED|passed/ || (fails < keep && line ~ /FAIL|ERROR|Error|time-out/ && ++fails))
        print line
      else
        cut++
    }
    tail[slot] = $0
  }

  END {
    if (cut) print "[" cut " lines left out]"
    for (n = (NR > 2 * keep ? NR - keep + 1 : keep + 1); n <= NR; n++) print tail[n % keep]
  }'
exit "${PIPESTATUS[0]}"
