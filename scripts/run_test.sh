#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

usage() {
  echo "usage: scripts/run_test.sh [-v] [-r] [-b BENCH] TEST [SEED [+PLUSARG=VALUE ...]]" >&2
  echo "  -v  run in Verilator instead of the simulator" >&2
  echo "  -r  start the design from a random state" >&2
  echo "  -b  bench: channel (the default), retry, sys or servo" >&2
  exit 2
}

use_verilator=0
random_start=0
bench=channel
while getopts "vrb:" option; do
  case $option in
    v) use_verilator=1 ;;
    r) random_start=1 ;;
    b) bench=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -ge 1 ] || usage
test=$1
seed=${2:-1}
shift $(($# < 2 ? $# : 2))
for plusarg in "$@"; do
  case $plusarg in
    +*=*) ;;
    *) usage ;;
  esac
done
build=${BUILD:-build}
out=$build/sim

# BENCH
case $bench in
  channel)
    rtl_f=${RTL_F:-rtl/tcr_sim.f}
    tb_f=dv/tb.f
    top=tb
    start_module=tcr_top
    tb_sources="dv/tb dv/tb.f"
    verilator_dir=verilator
    ;;
  retry)
    rtl_f=${RTL_F:-rtl/tcr_retry_sim.f}
    tb_f=dv/retry.f
    top=tb_retry
    start_module=tcr_retry_top
    tb_sources="dv/retry dv/retry.f"
    verilator_dir=verilator-retry
    out=$out/retry
    ;;
  sys)
    rtl_f=${RTL_F:-rtl/tcr_sim.f}
    tb_f=dv/sys.f
    top=tb
    start_module=tcr_top
    tb_sources="dv/tb dv/tb.f dv/sys.f"
    verilator_dir=verilator-sys
    out=$out/sys
    ;;
  servo)
    rtl_f=${RTL_F:-rtl/tcr_servo_sim.f}
    tb_f=dv/servo.f
    top=tb_servo
    start_module=tcr_servo_top
    tb_sources="dv/servo dv/servo.f"
    verilator_dir=verilator-servo
    out=$out/servo
    ;;
  *) usage ;;
esac
mkdir -p "$out"

# SIM and SIM_OPTS come from the Makefile, or from the tool include when the
# script runs alone.
tools_var() {
  make -s --no-print-directory -f tools/tools.mk BUILD="$build" --eval "print: ; @echo $1" print
}

model_c=$(ls dv/model/*.c | grep -v -e '_selftest\.c$' -e '_check\.c$')
suffix=""
[ $use_verilator = 1 ] && suffix=.verilator
[ $random_start = 1 ] && suffix=$suffix.random
# Plusargs of the test go into the log name, so that runs of one test at
# different settings can share the build folder.
tag=""
[ $# -gt 0 ] && tag=$(printf '.%s' "$@" | tr -d '+' | tr '=' '-')
log=$out/$test.$seed$tag$suffix.log
label="$test seed $seed"
[ $# -gt 0 ] && label="$label ($*)"
[ $random_start = 1 ] && label="$label, random start"

if [ $use_verilator = 1 ]; then
  # BUILD ONCE
  # The model is compiled as C into an archive because Verilator builds
  # its inputs as C++.
  # The lock lets runs started together wait for one build.
  binary=$out/$verilator_dir/V$top
  sources="rtl dv/checkers dv/model $tb_sources"
  exec 9>"$out/$verilator_dir.lock"
  flock 9
  if [ ! -x "$binary" ] || [ -n "$(find $sources -newer "$binary" -print -quit)" ]; then
    if ! (
      set -e
      rm -rf "$out/model" "$binary"
      mkdir -p "$out/model"
      for file in $model_c; do
        ${CC:-gcc} -O2 -c "$file" -o "$out/model/$(basename "$file" .c).o"
      done
      ar rcs "$out/model/libtcr_model.a" "$out"/model/*.o
      verilator --binary --timing --assert -Wno-fatal ${VERILATOR_FLAGS:-} --top-module $top \
        -f "$rtl_f" -f $tb_f "$(realpath "$out/model/libtcr_model.a")" -LDFLAGS -lm \
        -Mdir "$out/$verilator_dir" -j "$(nproc)"
    ) >"$out/$verilator_dir-build.log" 2>&1; then
      echo "FAIL $label: Verilator build, see $out/$verilator_dir-build.log"
      exit 1
    fi
  fi
  flock -u 9
  plusargs="+verilator+error+limit+20"
  [ $random_start = 1 ] && plusargs="$plusargs +verilator+rand+reset+2 +verilator+seed+$seed"
  run=("$binary" +TEST="$test" +SEED="$seed" $plusargs "$@")
else
  sim=${SIM:-$(tools_var '$(SIM)')}
  sim_opts=${SIM_OPTS:-$(tools_var '$(SIM_OPTS)')}
  random_opts=""
  # The tool include names the channel's top as the random start module.
  [ $random_start = 1 ] && random_opts=$(tools_var "\$(call SIM_RAND,$seed)")
  random_opts=${random_opts//tcr_top/$start_module}
  run=($sim $sim_opts -f "$rtl_f" -f $tb_f $model_c --top $top $random_opts +TEST="$test" +SEED="$seed" "$@")
fi

# RUN
# The twin reports its own inconsistencies on standard error, and the servo
# channel a wedge scheduled too late, which fail the test as well.
start=$(date +%s)
status=0
"${run[@]}" >"$log" 2>&1 || status=$?
if grep -q -e "^tcr_twin: " -e "^tcr_sv_chan: " "$log"; then status=1; fi
# Verilator goes on after an assertion's $error below its error limit and
# exits 0, so its error lines fail the test here.
if [ $use_verilator = 1 ] && grep -q "%Error" "$log"; then status=1; fi
if ! grep -q "^TEST $test SEED $seed PASSED" "$log"; then status=1; fi
if [ $status = 0 ]; then
  echo "PASS $label ($(($(date +%s) - start)) s)"
else
  echo "FAIL $label ($(($(date +%s) - start)) s), see $log"
fi
exit $status
