#!/bin/sh
# Proves one routed netlist equal to its RTL.
# Usage: tools/equiv.sh BUILD TOP NETLIST STAGES_DIR OUT_DIR
set -eu
build=$1
top=$2
netlist=$3
stages=$4
out=$5
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros="fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39"

cells=""
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
            SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  cells="$cells $lib_dir/asap7sc7p5t_$name"
done
boxes=""
for macro in $macros; do
  boxes="$boxes $lib_dir/$macro.lib"
done

# eqcheck refuses symbolic links and inputs in its working folder.
rm -rf "$out"
mkdir -p "$out/in"
cd "$(realpath "$out")"

# A step that stops the script still leaves its exit code, so that no rc
# file means the check never started.
trap 'echo $? > rc' EXIT

cp "$netlist" in/net.v
cp -r "$stages" in/stages

lib_args=""
for lib in $boxes; do
  lib_args="$lib_args --lib $lib"
done
gatesyn ref --top "$top" $lib_args --findings in/findings.txt -I "$BZF_ROOT/rtl/include" \
  -f "$BZF_ROOT/rtl/bzf_$build.f" -o in/ref.v > ref.log 2>&1

quoted=""
for lib in $cells $boxes; do
  quoted="$quoted${quoted:+, }'$lib'"
done
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$quoted]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: ${EQUIV_THREADS:-1}
budget_wall_s: ${EQUIV_WALL_S:-1800}
report_json: 'report.json'
JOB

eqcheck --config job.yaml > equiv.log 2>&1
