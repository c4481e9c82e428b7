#!/usr/bin/env bash
set -u
out=$1
exclusions=$2
cover_waivers=$3
limit=$4
shift 4
report=$out/report
rm -rf "$report"
mkdir -p "$report"
failures=()
for tool in verilator_coverage lcov; do
  command -v $tool >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
[ -f "$exclusions" ] || { echo "missing exclusion list $exclusions"; exit 1; }
[ -f "$cover_waivers" ] || { echo "missing cover point waiver list $cover_waivers"; exit 1; }
[[ $limit =~ ^[0-9]+$ ]] || { echo "limit $limit is not a whole percentage"; exit 1; }
lcov_options=(--quiet --rc branch_coverage=1)

# PASSING TESTS
declare -A data=([large]="" [small]="")
for name in "$@"; do
  grep -q '^PASS' "$out/logs/$name.result" 2>/dev/null || continue
  file=$(sed -n 's/^CSW_COVERAGE_DATA //p' "$out/logs/$name.log" | head -n 1)
  case $name in
    *-small | top-small-*) build=small ;;
    *) build=large ;;
  esac
  if [ -s "$file" ]; then
    data[$build]+=" $file"
  else
    failures+=("no coverage data from passing test $name")
  fi
done

# MERGE
# Line and branch points lose their instance and module names, so the merge adds up
# every instance and parameter set of a source point. A lane's code then counts as
# covered when any lane ran it.
for build in large small; do
  if [ -z "${data[$build]}" ]; then
    failures+=("no coverage data for the $build build")
    continue
  fi
  # shellcheck disable=SC2086
  verilator_coverage --write "$report/$build-instances.dat" ${data[$build]} ||
    failures+=("merge of the $build build failed")
  sed -E "/\x01t\x02(line|branch)\x01/{s/\x01h\x02[^']*//;s/\x01page\x02[^\x01]*//}" \
    "$report/$build-instances.dat" >"$report/$build-points.dat"
  verilator_coverage --write "$report/$build.dat" "$report/$build-points.dat" ||
    failures+=("merge of the $build build failed")
done

# EXCLUSIONS
# FILE LINE TYPE OBJECT BUILD REASON, where TYPE and OBJECT are the point's type
# (line or branch) and object (block, if, else, case and so on)
line_number=0
while read -r file line type object build reason; do
  line_number=$((line_number + 1))
  case $file in '' | '#'*) continue ;; esac
  where="$exclusions:$line_number"
  if ! [[ $line =~ ^[0-9]+$ && $type =~ ^(line|branch)$ && $build =~ ^(large|small|both)$ && -n $reason ]]; then
    failures+=("$where: expected FILE LINE line|branch OBJECT large|small|both REASON")
    continue
  fi
  pattern="^(?=.*\x01f\x02\Q$file\E\x01)(?=.*\x01l\x02$line\x01)(?=.*\x01t\x02$type\x01)"
  pattern+="(?=.*\x01o\x02\Q$object\E\x01)"
  matched=0
  for target in large small; do
    [ "$build" = both ] || [ "$build" = "$target" ] || continue
    [ -f "$report/$target.dat" ] || continue
    # A pattern that grep refuses must be caught here, since a failed arithmetic
    # expansion would silently end the whole loop.
    count=$(grep -a -c -P "$pattern" "$report/$target.dat")
    if ! [[ $count =~ ^[0-9]+$ ]]; then
      failures+=("$where: grep refused the pattern of this exclusion")
      continue
    fi
    matched=$((matched + count))
    hits=$(grep -a -P "$pattern" "$report/$target.dat" | awk '{sum += $NF} END {print sum + 0}')
    [ "$hits" -eq 0 ] || failures+=("$where: excluded point was hit $hits times in the $target build")
    grep -a -v -P "$pattern" "$report/$target.dat" >"$report/$target.tmp"
    mv "$report/$target.tmp" "$report/$target.dat"
  done
  [ "$matched" -gt 0 ] || failures+=("$where: exclusion matches no coverage point")
done <"$exclusions"
if [ -f "$report/large.dat" ] && [ -f "$report/small.dat" ]; then
  verilator_coverage --write "$report/both.dat" "$report/large.dat" "$report/small.dat" ||
    failures+=("merge of both builds failed")
fi

# FIGURES
for build in large small both; do
  [ -f "$report/$build.dat" ] || continue
  verilator_coverage --write-info "$report/$build-all.info" "$report/$build.dat" &&
    lcov "${lcov_options[@]}" --extract "$report/$build-all.info" 'rtl/*' \
      --output-file "$report/$build.info" >"$report/$build-extract.log" 2>&1 &&
    lcov "${lcov_options[@]}" --list "$report/$build.info" >"$report/$build-files.txt" 2>&1 &&
    lcov --rc branch_coverage=1 --summary "$report/$build.info" >"$report/$build-summary.txt" 2>&1 ||
    { failures+=("no lcov summary of the $build build"); continue; }
  echo "$build build$([ $build = both ] && echo 's together')"
  for kind in lines branches; do
    figure=$(sed -nE "s/^ *$kind\.+: ([0-9.]+)% \(([0-9]+) of ([0-9]+) $kind\)$/\2 \3 \1/p" \
      "$report/$build-summary.txt")
    if [ -z "$figure" ]; then
      failures+=("$build: no $kind figure in the lcov summary")
      continue
    fi
    read -r hit total percent <<<"$figure"
    echo "  $kind $hit/$total, $percent%"
    [ "$total" -gt 0 ] || failures+=("$build: no $kind counted")
    [ $((hit * 100)) -ge $((total * limit)) ] || failures+=("$build: $kind $percent%, below $limit%")
  done
done
verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$report/both.dat" >/dev/null 2>&1 ||
  failures+=("annotation failed")

# COVER POINTS
# Covergroups keep their instance names, which carry the bin names.
if [ -f "$report/both.dat" ]; then
  for type in covergroup user; do
    verilator_coverage --filter-type $type --write "$report/cover-$type.dat" \
      "$report/large-instances.dat" "$report/small-instances.dat" ||
      failures+=("no $type points")
  done
  verilator_coverage --write "$report/cover.dat" "$report/cover-covergroup.dat" "$report/cover-user.dat" &&
    verilator_coverage --report summary,hier --levels 1 "$report/cover.dat" \
      >"$report/cover_points.txt" 2>&1 ||
    failures+=("no cover point report")
  cover_figures=$(sed -n '/^Coverage Summary/,/^Hierarchy/p' "$report/cover_points.txt" 2>/dev/null |
    grep -E '^ +(covergroup|user) +:')
  for type in covergroup user; do
    grep -q -E "^ +$type +:" <<<"$cover_figures" || failures+=("no $type figure in the cover point report")
  done
  [ -z "$cover_figures" ] || sed 's/^ */cover points, /' <<<"$cover_figures"

  # Every cover point must be hit by some test of either build, in any instance, or be
  # waived with its reason. A covergroup bin is named covergroup.coverpoint.bin, and a
  # cover property by its file's name and its label.
  awk -F'\001' '
    /^C / {
      count = $NF; sub(/^.*\047 /, "", count)
      file = ""; label = ""; type = ""; hier = ""
      for (i = 1; i <= NF; i++) {
        split($i, pair, "\002")
        if (pair[1] == "f") file = pair[2]
        else if (pair[1] == "o") label = pair[2]
        else if (pair[1] == "t") type = pair[2]
        else if (pair[1] == "h") { hier = pair[2]; sub(/\047.*$/, "", hier) }
      }
      if (type == "covergroup") point = hier
      else { sub(/^.*\//, "", file); sub(/\.sv$/, "", file); point = file "." label }
      if (point == "" || count !~ /^[0-9]+$/) { print "UNPARSED " NR; next }
      hits[point] += count
    }
    END { for (point in hits) print hits[point], point }' "$report/cover.dat" \
    | sort -k 2 >"$report/cover_hits.txt"
  if grep -q '^UNPARSED' "$report/cover_hits.txt" || [ ! -s "$report/cover_hits.txt" ]; then
    failures+=("cover point data not parsed, see $report/cover_hits.txt")
  fi
  points=$(wc -l <"$report/cover_hits.txt")
  missed=0
  waived=0
  while read -r count point; do
    [ "$count" = 0 ] || continue
    missed=$((missed + 1))
    if grep -q -F -x "$point" <(grep -v '^#' "$cover_waivers" | awk -F'\t' 'NF == 2 {print $1}'); then
      waived=$((waived + 1))
    else
      failures+=("cover point $point never hit")
    fi
  done <"$report/cover_hits.txt"
  while IFS=$'\t' read -r point reason; do
    case $point in \#* | "") continue ;; esac
    [ -n "$reason" ] || failures+=("cover point waiver $point gives no reason")
    grep -q -F -x "0 $point" "$report/cover_hits.txt" ||
      failures+=("cover point waiver $point names a point that was hit or does not exist")
  done <"$cover_waivers"
  echo "cover points, $((points - missed)) of $points hit over both builds, $waived of the others waived"
fi

echo "details in $report"
if [ ${#failures[@]} -gt 0 ]; then
  echo "coverage failed:"
  printf '  %s\n' "${failures[@]}"
  exit 1
fi
echo "coverage passed"
