#!/usr/bin/env bash
# Equivalence of one routed unit with eqcheck
set -euo pipefail

unit=${1:?usage: pnr_equiv.sh UNIT}
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/pnr/$unit
work=$out/equiv
cores=${PNR_CORES:-4}
budget=${PNR_EQUIV_BUDGET:-3600}

fail() {
  echo "equiv: $unit: $*" >&2
  echo "equiv_status none $*" >"$work/result.txt"
  exit 2
}

rm -rf "$work"
mkdir -p "$work/in"

# Check the tools and inputs
for tool in gatesyn eqcheck; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
for name in WC_LIB_FILES ADDITIONAL_LIBS VERILOG_DEFINES; do
  [ -n "${!name:-}" ] || fail "$name is not set"
done
netlist=$out/flow/results/asap7/$unit/base/6_final.v
[ -f "$netlist" ] || fail "no routed netlist $netlist"
[ -d "$out/synth/stages" ] || fail "no synthesis stages in $out/synth/stages"
read -r _ top parameters _ _ sources _ < <(awk -v unit="$unit" '$1 == unit' "$root/syn/pnr_units.txt") ||
  fail "not in syn/pnr_units.txt"
[ -f "$root/rtl/${sources:-}" ] || fail "no file list rtl/${sources:-} in its row of syn/pnr_units.txt"

# Write the reference from the RTL, with the macros as boxes compared at their pins
options=(--top "$top" --threads "$cores")
for lib in $ADDITIONAL_LIBS; do options+=(--lib "$lib"); done
for define in $VERILOG_DEFINES; do options+=(-D "${define#-D}"); done
[ "$parameters" = "-" ] || for parameter in ${parameters//,/ }; do options+=(-G "$parameter"); done
echo "equiv: $unit: reference of $top ($parameters)"
gatesyn ref "${options[@]}" -o "$work/in/ref.v" --findings "$work/in/ref.found" \
  -F "$root/rtl/$sources" >"$work/ref.log" 2>&1 || {
  tail -n 20 "$work/ref.log"
  fail "reference not written"
}

# List the findings beyond names. The job keeps golden_x free, under which the netlist must
# agree whatever value an x of the reference takes, so a finding never weakens the check.
grep -Ev '^(wire|module|file|box|memory) ' "$work/in/ref.found" >"$work/findings.txt" || true
findings=$(wc -l <"$work/findings.txt")
if [ "$findings" -ne 0 ]; then
  echo "equiv: $unit: $findings findings of the reference, in $work/findings.txt:"
  cat "$work/findings.txt"
fi

# Gather the inputs one folder below the working folder
cp "$netlist" "$work/in/net.v"
cp -r "$out/synth/stages" "$work/in/stages"
libs=""
for lib in $WC_LIB_FILES $ADDITIONAL_LIBS; do libs="$libs${libs:+, }'$lib'"; done
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
threads: $cores
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Prove, in the real folder and never through a link
echo "equiv: $unit: proving, log in $work/eqcheck.log"
start=$(date +%s)
set +e
(cd "$(realpath "$work")" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1
status=$?
set -e
seconds=$(($(date +%s) - start))
verdict=$(grep -o 'Verdict: .*' "$work/eqcheck.out" | tail -n 1 | cut -c1-200)
echo "equiv_status $status seconds $seconds findings $findings ${verdict:-no verdict}" >"$work/result.txt"
echo "equiv: $unit: exit status $status after $seconds s: ${verdict:-no verdict}"
exit "$status"
