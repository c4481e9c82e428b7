#!/usr/bin/env bash
# Only exit 0 is a pass: 1 is a difference, and 2 or more is no answer.
# EQUIV_BUDGET_S sets the wall-clock budget in seconds (900 by default).
# EQUIV_RESET names an active-low reset that both designs are held in for
# two cycles before they are compared. It is needed when the netlist comes
# from other RTL, whose registers the synthesis hints do not relate.
set -u
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
shift 5

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeregfile_128x64.lib"
  "$lib_dir/fakeram7_2048x39.lib"
)
macro_libs=("$lib_dir/fakeregfile_128x64.lib" "$lib_dir/fakeram7_2048x39.lib")

[ -s "$netlist" ] || { echo "missing netlist $netlist"; exit 5; }
[ -d "$stages" ] || { echo "missing synthesis stages $stages"; exit 5; }

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs go one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

parameters=()
for parameter in "$@"; do parameters+=(-G "$parameter"); done
macro_args=()
for lib in "${macro_libs[@]}"; do macro_args+=(--lib "$lib"); done
gatesyn ref --top "$top" "${macro_args[@]}" "${parameters[@]}" \
  -f "$file_list" -o "$work/in/ref.v" --findings "$work/findings.txt" > "$work/ref.log" 2>&1 \
  || { echo "reference of $top not written, see $work/ref.log"; exit 4; }
[ -f "$work/in/ref.v.boxes" ] || : > "$work/in/ref.v.boxes"

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQUIV_BUDGET_S:-900}
report_json: 'report.json'
log_file: 'equiv.log'
EOF
if [ -n "${EQUIV_RESET:-}" ]; then
  printf "reset: {%s: 0}\nreset_cycles: 2\n" "$EQUIV_RESET" >> "$work/job.yaml"
fi

cd "$work" && eqcheck --config job.yaml > run.log 2>&1
status=$?
tail -n 5 run.log
exit $status
