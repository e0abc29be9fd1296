#!/usr/bin/env bash
# Equivalence of a routed unit netlist with its RTL
set -euo pipefail

unit=$1
synth_dir=$2
netlist=$3
work=$4
wall=${5:-1200}
reset_cycles=${6:-0}

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# Copy the inputs one folder below the job, because eqcheck refuses links and inputs beside it
rm -rf "$work"
mkdir -p "$work/in"
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/routed.v"
cp -r "$synth_dir/stages" "$work/in/stages"

# Write the job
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
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
report_json: report.json
log_file: eqcheck.log
JOB

# Start both designs from the reset when asked, which a large unit needs to relate its registers
if [ "$reset_cycles" -gt 0 ]; then
  printf "reset: {rst_n: 0}\nreset_cycles: %s\n" "$reset_cycles" >> "$work/job.yaml"
fi

# Prove it, keeping the exit status
echo "pnr_equiv: $unit routed netlist against its RTL"
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
echo $status > "$work/equiv.rc"
grep -h "Verdict" "$work/run.log" | tail -n 1 | sed 's/^.*Verdict/Verdict/' || true
exit $status
