#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: tools/eqcheck.sh OUT NETLIST STAGES [THREADS [TOP FILE_LIST]]" >&2
  exit 2
fi

out=$1
netlist=$2
stages=$3
threads=${4:-$(nproc)}
top=${5:-tcr_top}
file_list=${6:-rtl/tcr.f}
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7

for input in "$netlist" "$stages" "$file_list"; do
  if [ ! -e "$input" ]; then
    echo "eqcheck.sh: $input is missing" >&2
    exit 1
  fi
done

# eqcheck refuses paths through symbolic links and inputs in its own folder,
# so it runs in the real path with every input one folder below.
rm -rf "$out"
mkdir -p "$out/in/lib"
out=$(realpath "$out")

# LIBRARIES
# Slow corner cells, unpacked, and the views of the macros that the netlist
# holds, which stay black boxes.
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
            OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
            SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  source=$platform/lib/NLDM/asap7sc7p5t_$name
  target=in/lib/asap7sc7p5t_${name%.gz}
  if [ "${name%.gz}" != "$name" ]; then
    gunzip -c "$source" > "$out/$target"
  else
    cp "$source" "$out/$target"
  fi
  libs+=("$target")
done
boxes=()
for macro in fakeram_256x128 fakeram7_64x256; do
  if grep -q "^ *$macro " "$netlist"; then
    cp "$platform/lib/NLDM/$macro.lib" "$out/in/lib/"
    libs+=("in/lib/$macro.lib")
    boxes+=(--lib "$out/in/lib/$macro.lib" --blackbox "$macro")
  fi
done

# REFERENCE AND NETLIST
gatesyn ref --top "$top" "${boxes[@]}" \
  --findings "$out/in/ref_findings.txt" -o "$out/in/ref.v" -f "$file_list"
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# JOB
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: $top
verilog_design2_top: $top
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 5400
report_json: report.json
log_file: eqcheck.log
JOB

cd "$out"
status=0
eqcheck --config job.yaml || status=$?
if [ $status -eq 0 ]; then
  echo "eqcheck.sh: routed netlist of $top equivalent to the RTL"
else
  echo "eqcheck.sh: failed with exit $status, see $out/eqcheck.log" >&2
fi
exit $status
