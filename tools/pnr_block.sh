#!/usr/bin/env bash
# one block through gatesyn, the stock flow on laypnr, sign-off timing and eqcheck
set -uo pipefail

block=$1
work=$2
config=$3
laypnr=$4
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cores=${PNR_CORES:-$(nproc)}
syn_dir=$(dirname "$config")
tools_dir=$(cd "$(dirname "$0")" && pwd)
base=asap7/$block/base
results=$work/results/$base
vars=$work/objects/$base/vars.sh
flow=(make --no-print-directory -f "$flow_home/Makefile" DESIGN_CONFIG="$config"
  DESIGN_NAME="$block" WORK_HOME="$work" NUM_CORES="$cores")

fail() {
  echo "$block: $1 failed, see $2"
  exit 1
}

in_flow() {
  (
    set +u
    source "$vars"
    export FLOW_HOME="$flow_home" NUM_CORES="$cores" PNR_TOOL=laypnr
    "$@"
  )
}

rm -rf "$work"
mkdir -p "$work/synth" "$work/eq/in"
"${flow[@]}" PRESERVE_PATHS=1 vars > "$work/vars.log" 2>&1 || fail "flow set-up" "$work/vars.log"

# synthesis at the slow corner
in_flow env RESULTS_DIR="$work/synth" REPORTS_DIR="$work/synth" \
  SYNTH_GATESYN_STAGES="$work/eq/in/stages" gatesyn --orfs > "$work/synth/synth.log" 2>&1 ||
  fail synthesis "$work/synth/synth.log"

# placement, clock tree, routing
start=$(date +%s)
"${flow[@]}" OPENROAD_EXE="$laypnr" POST_FLOORPLAN_TCL="$tools_dir/pnr_hook.tcl" \
  SYNTH_NETLIST_FILES="$work/synth/1_2_yosys.v" > "$work/flow.log" 2>&1 ||
  fail layout "$work/flow.log"
layout_s=$(($(date +%s) - start))

# sign-off timing at both corners, wiring and router DRC
(cd "$flow_home" && in_flow "$laypnr" -exit -no_init "$syn_dir/signoff.tcl") > "$work/signoff.log" 2>&1 ||
  fail sign-off "$work/signoff.log"
drc=$(grep -c "violation type" "$work/reports/$base/5_route_drc.rpt" 2> /dev/null || true)
timed=$(grep -c "^slack" "$work/signoff.log")
miss=$(awk '/^slack/ && $4 < 0 { n++ } END { print n + 0 }' "$work/signoff.log")
unrouted=$(awk '/^unrouted nets/ { print $3 }' "$work/signoff.log")

# the routed netlist against the RTL
in_flow env RESULTS_DIR="$work/synth" REPORTS_DIR="$work/synth" \
  gatesyn --orfs -ref "$work/eq/in/ref.v" > "$work/eq/ref.log" 2>&1 || fail reference "$work/eq/ref.log"
cp "$results/6_final.v" "$work/eq/in/"
libs=$(in_flow bash -c 'echo $WC_NLDM_LIB_FILES $ADDITIONAL_LIBS' | sed 's/ \+/, /g')
cat > "$work/eq/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/6_final.v', 'in/ref.v.boxes']
verilog_design1_top: $block
verilog_design2_top: $block
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: report.json
log_file: eq.log
budget_wall_s: 1800
JOB
(cd "$work/eq" && eqcheck --config job.yaml) > "$work/eq/run.log" 2>&1
equivalence=$?

grep -E "^slack|^unrouted|^instances" "$work/signoff.log" | sed "s/^/$block: /"
echo "$block: layout ${layout_s} s, router DRC violations ${drc:-missing}, eqcheck exit $equivalence"
grep Verdict "$work/eq/run.log" | sed "s/.*Verdict:/$block: eqcheck/" | cut -c1-160

# both corners, setup and hold, or the block fails
if [ "$timed" -lt 4 ] || [ "$miss" -ne 0 ] || [ "${unrouted:-1}" -ne 0 ] || [ "${drc:-1}" != 0 ] || [ $equivalence -ne 0 ]; then
  echo "$block: FAIL"
  exit 1
fi
echo "$block: pass"
