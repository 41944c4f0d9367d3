#!/usr/bin/env bash
# Coverage run on Verilator
#   sim_verilator.sh MODEL_DIR RUN_DIR TOPLEVEL TEST_MODULES [Verilator arguments...]
set -euo pipefail

model=$(realpath -m "$1")
run=$(realpath -m "$2")
top=$3
modules=$4
shift 4

for tool in verilator cocotb-config flock; do
  command -v "$tool" >/dev/null || { echo "sim_verilator: $tool not found" >&2; exit 2; }
done
mkdir -p "$model" "$run"

# Build the model once per argument set, one builder at a time
lib_dir=$(cocotb-config --lib-dir)
harness=$(cocotb-config --share)/lib/verilator/verilator.cpp
args=(--cc --exe --top-module "$top" --prefix Vtop -o Vtop
  --vpi --public-flat-rw --timescale 1ns/1ps
  --assert --coverage-line --coverage-user
  --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style
  -LDFLAGS "-Wl,-rpath,$lib_dir -L$lib_dir -lcocotbvpi_verilator"
  "$@" "$harness")
signature=$(printf '%s\n' "${args[@]}" | sha1sum | cut -d' ' -f1)
jobs=${ETQ_VERILATOR_JOBS:-2}

# A model is stale when its arguments changed or a file that Verilator read is newer
stale() {
  [ "$(cat "$model/signature" 2>/dev/null)" != "$signature" ] && return 0
  local inputs
  inputs=$(sed -e 's/^[^:]*://' -e 's/\\$//' "$model/obj/Vtop__ver.d" | tr ' ' '\n')
  for input in $inputs; do
    [ "$input" -nt "$model/signature" ] && return 0
  done
  return 1
}

# Optimize the evaluation code lightly and leave the large symbol tables unoptimized,
# because their compile dominates the build and they run once
build=(make -C "$model/obj" -j "$jobs" -f Vtop.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

# Compile Verilator's own runtime once for every model that compiles it the same way,
# keyed by the compile commands and the tool versions, and copy it into the others
share_runtime() {
  local objects key cache
  objects=$(sed -n '/^VM_GLOBAL_\(FAST\|SLOW\) +=/,/^$/p' "$model/obj/Vtop_classes.mk" |
    sed -e '/+=/d' -e 's/[ \\]//g' -e '/^$/d' -e 's/$/.o/')
  [ -n "$objects" ] || return 0
  key=$( { verilator --version; c++ --version | head -n 1
    "${build[@]}" -n --no-print-directory $objects; } | sha1sum | cut -c1-12)
  cache=$(dirname "$model")/runtime/$key
  mkdir -p "$cache"
  (
    flock 8
    if [ -f "$cache/complete" ]; then
      echo "sim_verilator: reusing the Verilator runtime in $cache"
      for object in $objects; do
        cp "$cache/$object" "$cache/${object%.o}.d" "$model/obj/"
      done
    else
      echo "sim_verilator: compiling the Verilator runtime into $cache"
      "${build[@]}" $objects > "$model/runtime.log" 2>&1 || {
        tail -n 40 "$model/runtime.log" >&2; exit 3; }
      for object in $objects; do
        cp "$model/obj/$object" "$model/obj/${object%.o}.d" "$cache/"
      done
      touch "$cache/complete"
    fi
  ) 8> "$cache.lock"
}

(
  flock 9
  if stale; then
    echo "sim_verilator: compiling $top in $model"
    rm -rf "$model/obj"
    start=$SECONDS
    verilator -Mdir "$model/obj" "${args[@]}" > "$model/verilate.log" 2>&1 || {
      cat "$model/verilate.log" >&2; exit 3; }
    share_runtime
    "${build[@]}" > "$model/make.log" 2>&1 || {
      tail -n 40 "$model/make.log" >&2; exit 3; }
    echo "$signature" > "$model/signature"
    echo "sim_verilator: compiled $top in $((SECONDS - start)) s"
  else
    echo "sim_verilator: reusing the model in $model"
  fi
) 9> "$model/lock"

if [ -n "${ETQ_VERILATOR_BUILD_ONLY:-}" ]; then
  exit 0
fi

export COCOTB_TEST_MODULES=$modules
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$run/results.xml
export COCOTB_RANDOM_SEED=${COCOTB_RANDOM_SEED:-1}
PYGPI_PYTHON_BIN=$(cocotb-config --python-bin)
export PYGPI_PYTHON_BIN
GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
export GPI_USERS

# ETQ_RANDOM_INIT asks for a random start of every variable
random_init=()
if [ -n "${ETQ_RANDOM_INIT:-}" ]; then
  random_init=(+verilator+rand+reset+2 "+verilator+seed+$ETQ_RANDOM_INIT")
fi

rm -f "$COCOTB_RESULTS_FILE" "$run/coverage.dat"
echo "sim_verilator: $top with $modules in $run"
cd "$run"
# Keep the points of each instance apart, so every generate iteration of a cover counts alone
"$model/obj/Vtop" --coverage-per-instance ${random_init[@]+"${random_init[@]}"} \
  "+verilator+coverage+file+$run/coverage.dat"
