#!/usr/bin/env bash
# ============================================================================
# pnr_equiv.sh : routed netlist against the RTL in eqcheck
# ============================================================================
# Usage: tools/pnr_equiv.sh PNR_BUILD NUM_CHANNELS THREADS ROUTED_NETLIST
set -u
build=$1
channels=$2
threads=$3
routed=$4
libs=$PDK_ROOT/ihp-sg13g2/libs.ref
work=$build/equiv
rm -rf "$work"
mkdir -p "$work/in"
result=$work/result.txt

fail() {
  echo "equivalence FAIL $1" > "$result"
  echo "pnr_equiv: $1"
  exit 1
}

[ -f "$routed" ] || fail "no routed netlist $routed"
[ -d "$build/synth/stages" ] || fail "no synthesis stages in $build/synth"

# Slow-corner libraries, macros last
lib_list=("$libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$libs"/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib; do
  lib_list+=("$lib")
done
lib_flags=()
lib_yaml=""
for lib in "${lib_list[@]}"; do
  lib_flags+=(--lib "$lib")
  lib_yaml="$lib_yaml${lib_yaml:+, }'$lib'"
done

# Reference from the synthesized copy of the RTL, at the same channel count
[ -d "$build/src/rtl" ] || fail "no copy of the sources in $build/src"
(cd "$build/src" && gatesyn ref --top mtk_rx_top -G NUM_CHANNELS="$channels" "${lib_flags[@]}" \
  --empty-blackboxes --findings "$work/in/ref.found" -o "$work/in/ref.v" -I rtl \
  -f rtl/mtk_rx_top.f dv/models/macros_blackbox.v) > "$work/ref.log" 2>&1 ||
  fail "reference not written"
cp "$build/synth/mtk_rx_top.v" "$work/in/synth.v"
cp "$routed" "$work/in/routed.v"
cp -r "$build/synth/stages" "$work/in/stages"

# An x of the RTL (an index past an array's end) may take any value
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

# The routed netlist is proved in two jobs, because a direct job gave no answer
# within 30 minutes: the RTL against the synthesized netlist with the stages
# as hints, then that netlist against the routed one, register by register.
cat > "$work/rtl_synth.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/synth.v', 'in/ref.v.boxes']
verilog_design1_top: 'mtk_rx_top'
verilog_design2_top: 'mtk_rx_top'
liberty_files: [$lib_yaml]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: 'rtl_synth.json'
log_file: 'rtl_synth.log'
JOB

cat > "$work/synth_routed.yaml" <<JOB
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: 'mtk_rx_top'
verilog_design2_top: 'mtk_rx_top'
liberty_files: [$lib_yaml]
mode: strict
clock: ['clk']
threads: $threads
budget_wall_s: 3600
report_json: 'synth_routed.json'
log_file: 'synth_routed.log'
JOB

verdicts=""
for job in rtl_synth synth_routed; do
  (cd "$work" && eqcheck --config "$job.yaml") > "$work/$job.out" 2>&1
  code=$?
  tail -2 "$work/$job.out"
  case $code in
    0) verdicts="$verdicts $job=0" ;;
    1) fail "$job not equivalent (exit 1)" ;;
    2) fail "$job no answer (exit 2)" ;;
    *) fail "$job refused or could not run (exit $code)" ;;
  esac
done
echo "equivalence PASS golden_x=$golden_x$verdicts" > "$result"
cat "$result"
