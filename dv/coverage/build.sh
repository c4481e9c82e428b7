#!/usr/bin/env bash
set -u
label=$1
top=$2
out=$3
shift 3

VERILATOR_FLAGS=(--cc --exe --main --timing --assert --coverage-line --coverage-user
  --timescale 1ns/1ps -Wno-fatal --output-split 20000 --output-split-cfuncs 2000)
# Runs are short, so trade run speed for compile time.
OPT_FLAGS=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
RUNTIME_OBJECTS="verilated verilated_cov verilated_covergroup verilated_timing verilated_random verilated_threads"

# RUNTIME OBJECTS
# Every build has the same coverage and timing defines, so the runtime library is
# compiled once and copied into each build folder.
if [ "$label" = runtime ]; then
  dir=$out/runtime
  rm -rf "$dir"
  mkdir -p "$dir"
  printf 'module tb;\n  initial begin\n    #1;\n    $finish;\n  end\nendmodule\n' >"$dir/tb.sv"
  verilator "${VERILATOR_FLAGS[@]}" --top-module tb -Mdir "$dir/obj" "$dir/tb.sv" >"$dir/build.log" 2>&1 &&
    ${MAKE:-make} --no-print-directory -C "$dir/obj" -f Vtb.mk "${OPT_FLAGS[@]}" \
      $(for object in $RUNTIME_OBJECTS; do echo "$object.o"; done) >>"$dir/build.log" 2>&1 ||
    { echo "FAIL coverage runtime library, see $dir/build.log"; exit 1; }
  touch "$dir/stamp"
  exit 0
fi

# TESTBENCH
dir=$out/bin/$label
mkdir -p "$dir"
log=$dir/build.log
echo "build $label"
rm -f "$dir/V$top"
if ! verilator "${VERILATOR_FLAGS[@]}" --top-module "$top" -Mdir "$dir" "$@" >"$log" 2>&1; then
  echo "FAIL build $label, see $log"
  grep -m 10 '%Error' "$log" | sed 's/^/    /'
  exit 1
fi
for object in $RUNTIME_OBJECTS; do
  cp -p "$out/runtime/obj/$object.o" "$out/runtime/obj/$object.d" "$dir/"
  touch "$dir/$object.o"
done
# A testbench whose tasks inline into one initial block gives a single coroutine
# of several megabytes, which takes gcc many minutes at -O1, so build it at -O0.
if [ -n "$(find "$dir" -maxdepth 1 -name '*.cpp' -size +3M)" ]; then
  OPT_FLAGS[0]=OPT_FAST=-O0
fi
built=0
${MAKE:-make} --no-print-directory -C "$dir" -f "V$top.mk" "${OPT_FLAGS[@]}" "V$top" >>"$log" 2>&1 && built=1
echo "build took $SECONDS s" >>"$log"

# CLEAN UP
# A build folder holds about 250 MB of generated C++, objects and precompiled headers, and
# a full run makes over sixty of them, so only the binary and the build log are kept.
find "$dir" -mindepth 1 -maxdepth 1 ! -name "V$top" ! -name build.log -exec rm -rf {} +
if [ $built -eq 0 ]; then
  echo "FAIL build $label, see $log"
  grep -m 10 -E '%Error|error:' "$log" | sed 's/^/    /'
  exit 1
fi
