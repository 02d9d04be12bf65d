#!/usr/bin/env bash
# Runs every "test seed" line of a list through run_test.sh, in parallel.
set -uo pipefail
cd "$(dirname "$0")/.."
list=${1:-dv/tests.list}
jobs=${JOBS:-$(nproc)}
results=$(grep -v '^\s*\(#\|$\)' "$list" | xargs -P "$jobs" -L 1 scripts/run_test.sh)
echo "$results" | sort
failed=$(echo "$results" | grep -c '^FAIL' || true)
total=$(echo "$results" | grep -c '^\(PASS\|FAIL\)' || true)
echo "$((total - failed)) of $total passed"
[ "$failed" = 0 ] && [ "$total" -gt 0 ]
