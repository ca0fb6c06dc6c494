#!/usr/bin/env bash
# Reset check of the request ingress netlist in Icarus, against its RTL on the same stimulus.
set -euo pipefail
netlist="$1"
out="$2"
seed="${3:-1}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
[ -s "$netlist" ] || { echo "gate: no netlist $netlist" >&2; exit 1; }
[ -d "$cells" ] || { echo "gate: no asap7 cell models in $cells" >&2; exit 1; }
mkdir -p "$out"

iverilog -g2012 -Irtl -o "$out/rtl.vvp" -s mhn_gate_ingress_tb dv/gate/mhn_gate_ingress_tb.sv \
  rtl/mhn_req_ingress.v rtl/mhn_req_decode.v rtl/mhn_req_credit.v > "$out/rtl_build.log" 2>&1 \
  || { cat "$out/rtl_build.log"; exit 1; }
iverilog -g2012 -Irtl -o "$out/gate.vvp" -s mhn_gate_ingress_tb dv/gate/mhn_gate_ingress_tb.sv \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" > "$out/gate_build.log" 2>&1 \
  || { cat "$out/gate_build.log"; exit 1; }

# RUNS
# The netlist run must pass and count the same handshakes as the RTL run.
# The run without reset must see unknown outputs, or the check is blind.
timeout 600 vvp -n "$out/rtl.vvp" +SEED="$seed" > "$out/rtl.log" 2>&1 || true
timeout 600 vvp -n "$out/gate.vvp" +SEED="$seed" > "$out/gate.log" 2>&1 || true
timeout 600 vvp -n "$out/gate.vvp" +SEED="$seed" +RESET_CYCLES=0 > "$out/no_reset.log" 2>&1 || true

status=0
grep -q '^gate: PASS' "$out/rtl.log" || { echo "gate: the RTL run did not pass"; status=1; }
grep -q '^gate: PASS' "$out/gate.log" || { echo "gate: the netlist run did not pass"; status=1; }
rtl_counts=$(grep -m1 '^gate: [0-9]* cycles' "$out/rtl.log" || true)
gate_counts=$(grep -m1 '^gate: [0-9]* cycles' "$out/gate.log" || true)
[ -n "$gate_counts" ] || { echo "gate: no counts in the netlist run"; status=1; }
[ "$rtl_counts" = "$gate_counts" ] || { echo "gate: netlist and RTL counts differ"; status=1; }
grep -q '^gate: FAIL, control outputs unknown' "$out/no_reset.log" \
  || { echo "gate: the run without reset saw no unknown output"; status=1; }

echo "rtl:      ${rtl_counts#gate: }"
echo "netlist:  ${gate_counts#gate: }"
echo "no reset: $(grep -m1 '^gate: FAIL' "$out/no_reset.log" | sed 's/^gate: //')"
[ "$status" -eq 0 ] && echo "gate: PASS"
exit "$status"
