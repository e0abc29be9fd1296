#!/usr/bin/env bash
# Equivalence of a unit netlist with its RTL
set -euo pipefail

unit=$1
synth_dir=$2
netlist=$3
work=$4
wall=${5:-1800}
rss=${6:-12}
threads=${7:-2}

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Copy the inputs one folder below the job, because eqcheck refuses links and inputs beside it
rm -rf "$work"
mkdir -p "$work/in"
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/netlist.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# Write the job
# Synthesis keeps the registers of the source under their names, so they are paired one to one
# and each register's input cone is compared alone. The ASAP7 flip-flops have only an inverted
# output, and without polarity either the pairing fails on the first register output.
libs=""
for lib in asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
           asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
           asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_256x256.lib fakeram7_2048x39.lib \
           fakeram7_256x32.lib fakeregfile_128x64.lib; do
  libs="$libs${libs:+, }'$lib_dir/$lib'"
done
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
registers: paired
polarity: either
controls: plain
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
budget_rss_gb: $rss
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

# Prove it, keeping the exit status
echo "pnr_equiv: $unit netlist $(basename "$netlist") against its RTL"
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
echo $status > "$work/equiv.rc"
grep -h "Verdict" "$work/run.log" | tail -n 1 | sed 's/^.*Verdict/Verdict/' || true
exit $status
