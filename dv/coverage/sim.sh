#!/usr/bin/env bash
set -u
: "${COV_DIR:?COV_DIR is not set}"

# ARGUMENTS
compile=()
run=()
top=
seed=
while [ $# -gt 0 ]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    -f) compile+=("$1" "$2"); shift 2 ;;
    +incdir+* | +define+* | -G*) compile+=("$1"); shift ;;
    +*) run+=("$1"); shift ;;
    -*) echo "unknown simulator option: $1"; exit 1 ;;
    *) compile+=("$1"); shift ;;
  esac
done
[ -n "$top" ] && [ -n "$seed" ] || { echo "no top or seed given"; exit 1; }

# BUILD
label=$(printf '%s\n' "$top" "${compile[@]}" | sha1sum | cut -c1-10)
dir=$COV_DIR/bin/$label
binary=$dir/V$top
mkdir -p "$dir"
exec 9>"$COV_DIR/bin/$label.lock"
flock 9
if [ -e "$dir/failed" ]; then
  echo "build $label failed before, see $dir/build.log"
  exit 1
fi
if [ ! -x "$binary" ]; then
  (
    exec 8>"$COV_DIR/bin/runtime.lock"
    flock 8
    [ -e "$COV_DIR/runtime/stamp" ] || dv/coverage/build.sh runtime - "$COV_DIR"
  ) || { touch "$dir/failed"; exit 1; }
  dv/coverage/build.sh "$label" "$top" "$COV_DIR" "${compile[@]}" || { touch "$dir/failed"; exit 1; }
fi
flock -u 9

# RUN
mkdir -p "$COV_DIR/data"
data=$(mktemp "$COV_DIR/data/$label-XXXXXX.dat")
echo "CSW_COVERAGE_DATA $data"
start=$(date +%s)
timeout "${COV_TIMEOUT:-900}" "$binary" +verilator+seed+"$seed" +verilator+coverage+file+"$data" "${run[@]}"
status=$?
echo "CSW_COVERAGE_RUN_SECONDS $(($(date +%s) - start))"
[ $status -eq 124 ] && echo "time-out after ${COV_TIMEOUT:-900}s"
exit $status
