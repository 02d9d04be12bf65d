#!/usr/bin/env bash
# Runs the unit testbenches under dv/unit (all, or those named in UNITS); each
# folder holds NAME.f with top tcr_NAME_tb.
set -euo pipefail
: "${SIM:?SIM is set by the Makefile}"
BUILD=${BUILD:-build}
SEEDS=${SEEDS:-"1 2 3"}
status=0
for list in dv/unit/*/*.f; do
  name=$(basename "$list" .f)
  if [ -n "${UNITS:-}" ] && [[ " $UNITS " != *" $name "* ]]; then
    continue
  fi
  for seed in $SEEDS; do
    log="$BUILD/unit/$name-$seed.log"
    mkdir -p "$(dirname "$log")"
    if $SIM $SIM_OPTS -f "$list" --top "tcr_${name}_tb" --seed "$seed" >"$log" 2>&1; then
      echo "PASS unit $name seed $seed"
    else
      echo "FAIL unit $name seed $seed (see $log)"
      status=1
    fi
  done
done
exit $status
