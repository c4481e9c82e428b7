#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
module=$2
work=$3
file=$(grep -P "^$id\t" mutants/table.tsv | cut -f2)
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.v"
cp "$file" "$work/gate.v"
python3 mutants/apply.py "$id" "$work/gate.v"
include=$(pwd)/rtl/include
# Every other RTL file is read unchanged on both sides, so that MODULE may be
# the mutated file's own module or one that instantiates it. Macro models are
# read as black boxes.
others=$(ls "$(pwd)"/rtl/*.v "$(pwd)"/rtl/common/*.v | grep -v -x -F "$(pwd)/$file" | tr '\n' ' ')
macros=$(ls "$(pwd)"/dv/macros/*.v | tr '\n' ' ')
cat >"$work/$id.eqy" <<EQY
[gold]
read_verilog -I $include gold.v $others
read_verilog -lib $macros
prep -top $module

[gate]
read_verilog -I $include gate.v $others
read_verilog -lib $macros
prep -top $module

[strategy sat]
use sat
depth 5
EQY
(cd "$work" && timeout 900 eqy -f "$id.eqy" >"$id.log" 2>&1)
grep -q 'Successfully proved designs equivalent' "$work/$id.log"
