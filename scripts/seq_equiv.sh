#!/usr/bin/env bash
# Sequential equivalence of two RTL versions of one module with Yosys and
# ABC's dsec. Both designs start with every register at 0, which is the reset
# value of every reset register of the register units, and outputs are
# compared for every input sequence, resets included.
# usage: scripts/seq_equiv.sh TOP WORK_DIR "NAME=VALUE .." GOLD_FILES -- GATE_FILES
# Only the line "Networks are equivalent" from dsec is a pass.
set -euo pipefail
top=$1
work=$2
parameters=$3
shift 3

gold=()
while [ $# -gt 0 ] && [ "$1" != -- ]; do gold+=("$1"); shift; done
[ $# -gt 0 ] || { echo "no -- between the gold and gate files"; exit 2; }
shift
gate=("$@")
[ ${#gold[@]} -gt 0 ] && [ ${#gate[@]} -gt 0 ] || { echo "missing gold or gate files"; exit 2; }

chparam=()
for parameter in $parameters; do chparam+=(-chparam "${parameter%%=*}" "${parameter#*=}"); done

rm -rf "$work"
mkdir -p "$work"

# AIGER of one side, with ports in the same order on both sides
write_side() {
  local side=$1
  shift
  local include=()
  local file
  for file in "$@"; do include+=("-I$(dirname "$file")/include"); done
  cat >"$work/$side.ys" <<YS
read_verilog ${include[*]} $*
hierarchy -top $top ${chparam[*]}
proc; flatten; opt_clean
memory -nomap; memory_map
opt -fast
setundef -init -zero
techmap; opt -fast
dffunmap
delete t:\$scopeinfo
setundef -zero
aigmap
opt_clean
write_aiger -map $work/$side.map $work/$side.aig
YS
  yosys -q -l "$work/$side.log" "$work/$side.ys" >/dev/null
}
write_side gold "${gold[@]}"
write_side gate "${gate[@]}"

# The port lists have to agree, or dsec would pair unlike ports.
if ! diff <(grep -E '^(input|output)' "$work/gold.map") <(grep -E '^(input|output)' "$work/gate.map") \
  >"$work/ports.diff"; then
  echo "the ports of $top differ, see $work/ports.diff"
  exit 2
fi

timeout "${SEQ_EQUIV_SECONDS:-1800}" yosys-abc -c "dsec -v $work/gold.aig $work/gate.aig" >"$work/dsec.log" 2>&1 || true
tail -n 1 "$work/dsec.log"
grep -q 'Networks are equivalent' "$work/dsec.log"
