#!/usr/bin/env bash
# Synthesize one build with gatesyn and summarize its reports
#   synth.sh BUILD FILE_LIST OUT_DIR
set -euo pipefail

build=$1
file_list=$2
out=$3
here=$(dirname "$0")

command -v gatesyn >/dev/null || { echo "synth: gatesyn not found" >&2; exit 2; }

# Clear the reports of an earlier run, so that a stale one is never summarized
mkdir -p "$out"
rm -f "$out"/*.rpt "$out"/synth.log "$out"/netlist.v "$out"/source.txt

# Note the sources that were built
{
  echo "commit $(git rev-parse --short HEAD 2>/dev/null || echo unknown)"
  git status --porcelain -- rtl syn 2>/dev/null | sed 's/^/changed /'
} > "$out/source.txt"

echo "synth: $build build, log in $out/synth.log"
start=$(date +%s)
set +e
gatesyn "$here/synth.tcl" "$build" "$file_list" "$out" 2>&1 | tee "$out/synth.log" \
  | grep --line-buffered -E '^(synth:|ERROR|Warning|Note: \[FLOW-040\])'
statuses=("${PIPESTATUS[@]}")
set -e
status=${statuses[0]}
echo "synth: $build build, gatesyn exit status $status after $(( $(date +%s) - start )) s"
if [ "$status" -ne 0 ]; then
  tail -n 20 "$out/synth.log"
  exit "$status"
fi

python3 "$here/synth_report.py" "$out"
