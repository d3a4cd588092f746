#!/usr/bin/env bash
# ============================================================================
# gate_sim.sh : synthesized netlist in Poppy, smoke test and reset from X
# ============================================================================
# Usage: tools/gate_sim.sh PNR_BUILD NUM_CHANNELS
set -u
build=$1
channels=$2
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
gate=$build/gate
rm -rf "$gate"
mkdir -p "$gate"
results=$gate/results.txt

if [ ! -f "$build/synth/mtk_rx_top.v" ]; then
  echo "gate_sim: no synthesized netlist in $build/synth"
  echo "smoke FAIL no netlist" > "$results"
  echo "reset_x FAIL no netlist" >> "$results"
  exit 1
fi

# Netlist copy that takes the testbench's channel parameter
python3 - "$build/synth/mtk_rx_top.v" "$gate/netlist.v" "$channels" <<'PYTHON'
import re, sys
text = open(sys.argv[1]).read()
header = re.search(r"module mtk_rx_top\s*\(.*?\);", text, re.S)
if not header:
    sys.exit("gate_sim: no mtk_rx_top header in the netlist")
insert = f"\n  parameter NUM_CHANNELS = {sys.argv[3]};"
open(sys.argv[2], "w").write(text[:header.end()] + insert + text[header.end():])
PYTHON
[ $? -eq 0 ] || { echo "smoke FAIL netlist copy" > "$results"; echo "reset_x FAIL netlist copy" >> "$results"; exit 1; }

# File lists: netlist, cell models without timing, SRAM models
cat > "$gate/design.f" <<LIST
-nospecify
+incdir+rtl
+incdir+dv/tb
$gate/netlist.v
$cells/sg13g2_udp.v
$cells/sg13g2_stdcell.v
-f dv/models/models.f
LIST

cat > "$gate/tb.f" <<LIST
-f $gate/design.f
dv/tb/mtk_reset_if.sv
dv/tb/mtk_axis_if.sv
dv/tb/mtk_apb_if.sv
dv/tb/mtk_tb_pkg.sv
dv/checkers/mtk_axis_checker.sv
dv/checkers/mtk_apb_checker.sv
dv/tb/mtk_frame_cover.sv
dv/tb/tb_top.sv
LIST

# Smoke test of the top-level list, at the netlist's channel count
line=$(grep -E '^smoke[[:space:]]' dv/top/tests.list)
if [ -z "$line" ]; then
  echo "smoke FAIL no smoke line in dv/top/tests.list" > "$results"
else
  echo "$line -GNUM_CHANNELS=$channels" > "$gate/tests.list"
  python3 tools/run_tests.py --build "$gate/run" --jobs 1 --known "$gate/no_known_issues.txt" \
    "$gate/tests.list" | tee "$gate/smoke.log"
  if grep -q "^PASS   gate/smoke " "$gate/smoke.log"; then
    echo "smoke PASS" > "$results"
  else
    echo "smoke FAIL $(grep -m1 '^FAIL' "$gate/smoke.log")" > "$results"
  fi
fi

# Reset from an unknown state
poppy sim -f "$gate/design.f" dv/gate/tb_gate_reset.sv --top tb_gate_reset --seed 1 \
  > "$gate/reset_x.log" 2>&1
code=$?
tail -3 "$gate/reset_x.log"
if [ $code -eq 0 ] && grep -q "TEST PASSED" "$gate/reset_x.log"; then
  echo "reset_x PASS" >> "$results"
else
  echo "reset_x FAIL exit $code" >> "$results"
fi

cat "$results"
! grep -q FAIL "$results"
