#!/usr/bin/env bash
# Runs every "test seed [known]" line of a list through run_test.sh, in parallel.
# A line marked known is a listed failure: it is run and reported, and does
# not fail the list, but a pass is reported so that the mark can be removed.
set -uo pipefail
cd "$(dirname "$0")/.."
list=${1:-dv/tests.list}
jobs=${JOBS:-$(nproc)}
run_line() {
  local test=$1 seed=$2 mark=${3:-}
  local result
  result=$(scripts/run_test.sh "$test" "$seed")
  if [ "$mark" = known ]; then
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
