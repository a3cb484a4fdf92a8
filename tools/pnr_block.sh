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
# BLOCKS reaches this make from the project's command line, and the flow reads it as a list of
# sub-blocks to lay out, so it is cleared here; the block count comes in as SMG_BLOCKS
flow=(make --no-print-directory -f "$flow_home/Makefile" DESIGN_CONFIG="$config"
  DESIGN_NAME="$block" WORK_HOME="$work" NUM_CORES="$cores" BLOCKS=)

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

# PNR_REUSE=1 keeps a finished layout of the same block and runs sign-off and the proofs again
reuse=0
if [ "${PNR_REUSE:-0}" = 1 ] && [ -f "$results/6_final.v" ] && [ -f "$work/layout_s" ]; then
  reuse=1
fi
if [ $reuse = 0 ]; then
  rm -rf "$work"
fi
rm -rf "$work/eq"
mkdir -p "$work/synth" "$work/eq"
"${flow[@]}" PRESERVE_PATHS=1 vars > "$work/vars.log" 2>&1 || fail "flow set-up" "$work/vars.log"

# synthesis at the slow corner; the kept modules keep the ports of their text and are built
# where they stand, so that each can be proved alone after layout
keep=$(in_flow bash -c 'echo $SYNTH_KEEP_MODULES')
hier=$(in_flow bash -c 'echo ${OPENROAD_HIERARCHICAL:-0}')
keep_args=()
if [ -n "$keep" ]; then
  keep_args=(SYNTH_KEEP_MODULES="-in_place $keep" SYNTH_GATESYN_TCL="$tools_dir/synth_keep.tcl"
    SYNTH_GATESYN_ARGS=-provable)
fi
if [ $reuse = 0 ]; then
  in_flow env RESULTS_DIR="$work/synth" REPORTS_DIR="$work/synth" "${keep_args[@]}" gatesyn --orfs > "$work/synth/synth.log" 2>&1 ||
    fail synthesis "$work/synth/synth.log"
fi

# placement, clock tree, routing
start=$(date +%s)
# With the hierarchy kept, no step gives a module new ports or moves logic across one. The setting
# is stored in the design before the floorplan's first repair, logic is kept as it stands from the
# clock tree on, and the pins of the kept instances are checked after each repair.
keep_ports=()
if [ "$hier" = 1 ]; then
  keep_ports=(PRE_FLOORPLAN_TCL="$tools_dir/pnr_keep_ports.tcl" PRE_CTS_TCL="$tools_dir/pnr_cts_hook.tcl"
    POST_RESIZE_TCL="$tools_dir/pnr_port_check.tcl" POST_CTS_TCL="$tools_dir/pnr_port_check.tcl"
    POST_GLOBAL_ROUTE_TCL="$tools_dir/pnr_port_check.tcl")
fi
if [ $reuse = 0 ]; then
  "${flow[@]}" OPENROAD_EXE="$laypnr" POST_FLOORPLAN_TCL="$tools_dir/pnr_hook.tcl" \
    POST_DETAIL_ROUTE_TCL="$tools_dir/pnr_route_hook.tcl" "${keep_ports[@]}" \
    SYNTH_NETLIST_FILES="$work/synth/1_2_yosys.v" > "$work/flow.log" 2>&1 ||
    fail layout "$work/flow.log"
  echo $(($(date +%s) - start)) > "$work/layout_s"
fi
layout_s=$(cat "$work/layout_s")

# sign-off timing at both corners, wiring and the design rule check of the final layout
drc_report=$work/reports/$base/6_drc.rpt
rm -f "$drc_report"
(cd "$flow_home" && in_flow "$laypnr" -exit -no_init "$syn_dir/signoff.tcl") > "$work/signoff.log" 2>&1 ||
  fail sign-off "$work/signoff.log"

# The DRC count is that of drt::check_drc over the whole final database. Its report must hold only
# whole entries of three lines (type, sources, box), and their number must equal the check's own
# count (DRT-9903, printed once at its end) and the markers that signoff.tcl counts in the
# database; otherwise the count is missing and the block fails.
drc_listed=$(awk '
  /^violation type: ./ { if (state != 0) bad++; n++; state = 1; next }
  /^\tsrcs:/ { if (state != 1) bad++; state = 2; next }
  /^\tbbox = \(.*\) - \(.*\) on Layer [^ ]+$/ { if (state != 2) bad++; state = 0; next }
  { bad++ }
  END { if (bad || state != 0) print "unparsed"; else print n + 0 }' "$drc_report" 2> /dev/null)
[ -f "$drc_report" ] || drc_listed=
drc_checked=$(grep "DRT-9903\] check_drc: [0-9]* violations\.$" "$work/signoff.log" | awk '{ print $(NF - 1) }')
drc_markers=$(awk '/^drc violations [0-9]+$/ { print $3 }' "$work/signoff.log")
drc_s=$(grep "LPN-0001\] drt::check_drc: wall" "$work/signoff.log" | awk '{ print $5 }')
drc=
if [[ "$drc_listed" =~ ^[0-9]+$ ]] && [ "$drc_checked" = "$drc_listed" ] && [ "$drc_markers" = "$drc_listed" ]; then
  drc=$drc_listed
fi
# the router's own last count, for the log only: repairs after routing and the fill can change the
# layout after it
route_drc=$(grep "DRT-0199" "$work/logs/$base/5_2_route.log" 2> /dev/null | tail -n 1 | awk '{ print $NF }' |
  tr -d .)
timed=$(grep -c "^slack" "$work/signoff.log")
miss=$(awk '/^slack/ && $4 < 0 { n++ } END { print n + 0 }' "$work/signoff.log")
unrouted=$(awk '/^unrouted nets/ { print $3 }' "$work/signoff.log")

# the routed netlist against the RTL, one proof for each kept module and set of parameters,
# each with the modules below it as black boxes
libs=$(in_flow bash -c 'echo $WC_NLDM_LIB_FILES $ADDITIONAL_LIBS')
params=$(in_flow bash -c 'echo $VERILOG_TOP_PARAMS')
sources=$(in_flow bash -c 'echo $VERILOG_FILES')
defines=$(in_flow bash -c 'echo $VERILOG_DEFINES' | sed 's/-D *//g')
eq_args=(--netlist "$results/6_final.v" --top "$block" --work "$work/eq/units"
  --budget "${EQ_BUDGET:-1800}" --threads "${EQ_THREADS:-2}" --parallel "${EQ_PARALLEL:-3}")
for lib in $libs; do eq_args+=(--lib "$lib"); done
# The debug unit clears its registers from its own reset synchronizers, and the control rule
# finds no partner in the RTL for a flip-flop that drives a clear, so the rule is turned off for
# that proof only. controls: plain is not asked for either: the core reset synchronizer samples
# the flop that clears the port reset beside rst_ni, which that check does not take for a
# synchronizer. The reset wiring is checked on the RTL by the port reset job of make formal.
eq_args+=(--rule-off smg_debug)
set -- $params
while [ $# -ge 2 ]; do
  eq_args+=(--param "$1=$2")
  shift 2
done
for define in $defines; do eq_args+=(--define "$define"); done
python3 "$tools_dir/eq_units.py" "${eq_args[@]}" $sources > "$work/eq/units.log" 2>&1
equivalence=$?

grep -E "^slack|^unrouted|^instances" "$work/signoff.log" | sed "s/^/$block: /"
echo "$block: layout ${layout_s} s, DRC violations of the final layout ${drc:-missing} (listed ${drc_listed:-none}," \
  "counted ${drc_checked:-none}, markers ${drc_markers:-none}, check ${drc_s:-?} s, see $drc_report)," \
  "router's last count ${route_drc:-missing}, eqcheck exit $equivalence"
sed "s/^/$block: /" "$work/eq/units.log"

# both corners, setup and hold, or the block fails
if [ "$timed" -lt 4 ] || [ "$miss" -ne 0 ] || [ "${unrouted:-1}" -ne 0 ] || [ "${drc:-1}" != 0 ] || [ $equivalence -ne 0 ]; then
  echo "$block: FAIL"
  exit 1
fi
echo "$block: pass"
