#!/usr/bin/env bash
# Layout of one unit: gatesyn, then laypnr under the stock flow
set -euo pipefail

unit=${1:?usage: pnr.sh UNIT}
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/pnr/$unit
cores=${PNR_CORES:-4}

fail() {
  echo "pnr: $unit: $*" >&2
  exit 2
}

# Check the tools and settings
for tool in gatesyn laypnr make; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
for name in FLOW_HOME WC_LIB_FILES ADDITIONAL_LIBS TECH_LEF SC_LEF ADDITIONAL_LEFS DONT_USE_CELLS VERILOG_DEFINES; do
  [ -n "${!name:-}" ] || fail "$name is not set"
done
[ -f "$FLOW_HOME/Makefile" ] || fail "no flow Makefile in $FLOW_HOME"
read -r _ top parameters _ _ sources _ < <(awk -v unit="$unit" '$1 == unit' "$root/syn/pnr_units.txt") ||
  fail "not in syn/pnr_units.txt"
[ -f "$root/rtl/${sources:-}" ] || fail "no file list rtl/${sources:-} in its row of syn/pnr_units.txt"

# Build the synthesis options
options=(--top "$top" --same-polarity --reset i_rst_n --threads "$cores" --sdc "$root/syn/etq.sdc"
  --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H)
for lib in $WC_LIB_FILES $ADDITIONAL_LIBS; do options+=(--lib "$lib"); done
for lef in $TECH_LEF $SC_LEF $ADDITIONAL_LEFS; do options+=(--lef "$lef"); done
for pattern in $DONT_USE_CELLS; do options+=(--dont-use "$pattern"); done
for define in $VERILOG_DEFINES; do options+=(-D "${define#-D}"); done
[ "$parameters" = "-" ] || for parameter in ${parameters//,/ }; do options+=(-G "$parameter"); done

# Start from empty folders, so that no report of an older run is read
rm -rf "$out/synth" "$out/flow" "$out/run.txt" "$out/equiv" "$out/wiring.txt"
mkdir -p "$out/synth"
{
  echo "commit $(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)"
  git -C "$root" status --porcelain -- rtl syn 2>/dev/null | sed 's/^/changed /'
} >"$out/source.txt"

# Synthesize
echo "pnr: $unit: synthesis of $top ($parameters), log in $out/synth/synth.log"
start=$(date +%s)
set +e
gatesyn "${options[@]}" --stages "$out/synth/stages" --stat "$out/synth/stat.txt" \
  -o "$out/synth/netlist.v" -F "$root/rtl/$sources" >"$out/synth/synth.log" 2>&1
status=$?
set -e
synth_seconds=$(($(date +%s) - start))
grep -E '^(Error|Note: \[FLOW-040\])' "$out/synth/synth.log" || true
if [ "$status" -ne 0 ]; then
  tail -n 20 "$out/synth/synth.log"
  fail "synthesis exit status $status"
fi
echo "pnr: $unit: synthesis done in $synth_seconds s"

# Lay out under the stock flow
echo "pnr: $unit: layout on $cores cores, log in $out/flow.log"
start=$(date +%s)
set +e
(
  cd "$out"
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PNR_UNIT="$unit" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores"
) >"$out/flow.log" 2>&1
status=$?
set -e
flow_seconds=$(($(date +%s) - start))
{
  echo "synth_seconds $synth_seconds"
  echo "flow_seconds $flow_seconds"
  echo "flow_status $status"
} >"$out/run.txt"
if [ "$status" -ne 0 ]; then
  grep -E '^(\[ERROR|Error)' "$out/flow.log" | tail -n 10 || true
  tail -n 20 "$out/flow.log"
  fail "layout exit status $status after $flow_seconds s"
fi
echo "pnr: $unit: layout done in $flow_seconds s"

# Check the routed wiring by metal alone, which the router's DRC count does not cover
echo "pnr: $unit: wiring check, log in $out/wiring.log"
status=0
PNR_ODB="$out/flow/results/asap7/$unit/base/6_final.odb" PNR_WIRING_REPORT="$out/wiring.txt" \
  laypnr -exit "$root/tools/pnr_wiring.tcl" >"$out/wiring.log" 2>&1 || status=$?
[ "$status" -eq 0 ] || fail "wiring check exit status $status"
cat "$out/wiring.txt"
