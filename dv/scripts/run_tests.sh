#!/usr/bin/env bash
# Runs the top-level test list, or the named tests of it, through the regression runner.
# usage: run_tests.sh [-v] [-j JOBS] [TEST...]   (-v: Verilator with coverage)
# TEST_LIST names another test list. TB_OUT, FILELIST and RANDOM_INIT are read by regress.sh.
set -u
cd "$(dirname "$0")/../.."
options=()
jobs=${JOBS:-4}
while getopts "vj:" option; do
  case $option in
    v) options+=(-v) ;;
    j) jobs=$OPTARG ;;
    *)
      echo "usage: $0 [-v] [-j JOBS] [TEST...]   (-v: Verilator with coverage)" >&2
      exit 2
      ;;
  esac
done
shift $((OPTIND - 1))
for name in "$@"; do options+=(-t "$name"); done
exec dv/scripts/regress.sh "${options[@]}" -j "$jobs" "${TEST_LIST:-dv/tb/tests.list}"
