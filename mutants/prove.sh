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
cat >"$work/$id.eqy" <<EQY
[gold]
read_verilog -I $include gold.v
prep -top $module

[gate]
read_verilog -I $include gate.v
prep -top $module

[strategy sat]
use sat
depth 5
EQY
(cd "$work" && timeout 900 eqy -f "$id.eqy" >"$id.log" 2>&1)
grep -q 'Successfully proved designs equivalent' "$work/$id.log"
