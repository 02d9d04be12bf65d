#!/usr/bin/env bash
# Runs every "test seed [mark ...]" line of a list through run_test.sh, in
# parallel. A line marked known is a listed failure: it is run and reported,
# and does not fail the list, but a pass is reported so that the mark can be
# removed. A line marked random-start starts the design from a random state.
# With -b retry, -b sys or -b servo the lines run on the retry decoder's
# bench, the system bench or the servo demodulator's bench, each from its own
# list.
set -uo pipefail
cd "$(dirname "$0")/.."
bench=channel
if [ "${1:-}" = -b ]; then
  bench=${2:?usage: scripts/run_tests.sh [-b BENCH] [LIST]}
  shift 2
fi
default_list=dv/tests.list
[ "$bench" = retry ] && default_list=dv/retry_tests.list
[ "$bench" = sys ] && default_list=dv/sys_tests.list
[ "$bench" = servo ] && default_list=dv/servo_tests.list
list=${1:-$default_list}
export bench
jobs=${JOBS:-$(nproc)}
run_line() {
  local test=$1 seed=$2
  shift 2
  local known=0 options=(-b "$bench") result mark
  for mark in "$@"; do
    case $mark in
      known) known=1 ;;
      random-start) options+=(-r) ;;
      *)
        echo "FAIL $test seed $seed: unknown mark '$mark' in the list"
        return
        ;;
    esac
  done
  result=$(scripts/run_test.sh "${options[@]}" "$test" "$seed")
  if [ $known = 1 ]; then
    case $result in
      PASS*) echo "KNOWN-NOW-PASSES ${result#PASS }" ;;
      *) echo "KNOWN-FAIL ${result#FAIL }" ;;
    esac
  else
    echo "$result"
  fi
}
export -f run_line
results=$(grep -v '^\s*\(#\|$\)' "$list" | xargs -P "$jobs" -L 1 bash -c 'run_line "$@"' _)
echo "$results" | sort
failed=$(echo "$results" | grep -c '^FAIL' || true)
total=$(echo "$results" | grep -c '^\(PASS\|FAIL\)' || true)
known=$(echo "$results" | grep -c '^KNOWN' || true)
echo "$((total - failed)) of $total passed, $known listed as known failures"
[ "$failed" = 0 ] && [ "$total" -gt 0 ]
