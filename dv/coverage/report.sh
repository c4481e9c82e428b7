#!/usr/bin/env bash
set -u
out=$1
exclusions=$2
cover_waivers=$3
limit=$4
shift 4
report=$out/report
rm -rf "$report"
failures=()
for tool in verilator_coverage lcov; do
  command -v $tool >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
[ -f "$exclusions" ] || { echo "missing exclusion list $exclusions"; exit 1; }
[ -f "$cover_waivers" ] || { echo "missing cover point waiver list $cover_waivers"; exit 1; }
[[ $limit =~ ^[0-9]+$ ]] || { echo "limit $limit is not a whole percentage"; exit 1; }
lcov_options=(--quiet --rc branch_coverage=1)

# BLOCKS AND BUILDS
# Each block is gated on the runs of its own tests. The files that both blocks
# ship (rtl/common and csw_fetch) therefore count in each block, with that
# block's runs alone.
blocks=(hist ccl)
declare -A block_title=([hist]=Coswig-HIST [ccl]=Coswig-CCL)
declare -A block_builds=([hist]="large small" [ccl]="ccl")
declare -A block_figures=([hist]="large small both" [ccl]="ccl")
declare -A block_of=([large]=hist [small]=hist [both]=hist [ccl]=ccl)
declare -A figure_title=([large]="Coswig-HIST large build" [small]="Coswig-HIST small build"
  [both]="Coswig-HIST both builds together" [ccl]="Coswig-CCL")
for block in "${blocks[@]}"; do
  mkdir -p "$report/$block"
  : >"$report/$block/summary.txt"
  : >"$report/$block/failures.txt"
  : >"$report/$block/tests.txt"
done

# Each block's figures and failures are kept apart, and printed block by block at the end.
say() {
  echo "$2" >>"$report/$1/summary.txt"
}
fail() {
  echo "$2" >>"$report/$1/failures.txt"
}
dat() {
  echo "$report/${block_of[$1]}/$1"
}

# PASSING TESTS
# The ccl- and formal-sim-ccl- tests count for Coswig-CCL, the others for the HIST build whose
# parameters they use.
declare -A data=([large]="" [small]="" [ccl]="")
for name in "$@"; do
  case $name in
    ccl-* | formal-sim-ccl-*) build=ccl ;;
    *-small | top-small-*) build=small ;;
    *) build=large ;;
  esac
  block=${block_of[$build]}
  grep -q '^PASS' "$out/logs/$name.result" 2>/dev/null || continue
  file=$(sed -n 's/^CSW_COVERAGE_DATA //p' "$out/logs/$name.log" | head -n 1)
  if [ ! -s "$file" ]; then
    fail "$block" "no coverage data from passing test $name"
    continue
  fi
  if [ "$block" = hist ] && grep -a -q -P '\x01f\x02rtl/csw_ccl' "$file"; then
    fail hist "test $name runs CCL RTL, so its name must begin with ccl- or formal-sim-ccl-"
    continue
  fi
  data[$build]+=" $file"
  echo "$name" >>"$report/$block/tests.txt"
done

# MERGE
# Line and branch points lose their instance and module names, so the merge adds up
# every instance and parameter set of a source point. A lane's code then counts as
# covered when any lane ran it.
for build in large small ccl; do
  block=${block_of[$build]}
  if [ -z "${data[$build]}" ]; then
    fail "$block" "no coverage data for the $build build"
    continue
  fi
  # shellcheck disable=SC2086
  verilator_coverage --write "$(dat $build)-instances.dat" ${data[$build]} ||
    fail "$block" "merge of the $build build failed"
  sed -E "/\x01t\x02(line|branch)\x01/{s/\x01h\x02[^']*//;s/\x01page\x02[^\x01]*//}" \
    "$(dat $build)-instances.dat" >"$(dat $build)-points.dat"
  verilator_coverage --write "$(dat $build).dat" "$(dat $build)-points.dat" ||
    fail "$block" "merge of the $build build failed"
done

# EXCLUSIONS
# FILE LINE TYPE OBJECT BUILD REASON, where TYPE and OBJECT are the point's type
# (line or branch) and object (block, if, else, case and so on), and BUILD is
# large, small, both (the two HIST builds) or ccl
line_number=0
while read -r file line type object build reason; do
  line_number=$((line_number + 1))
  case $file in '' | '#'*) continue ;; esac
  where="$exclusions:$line_number"
  if ! [[ $line =~ ^[0-9]+$ && $type =~ ^(line|branch)$ && $build =~ ^(large|small|both|ccl)$ && -n $reason ]]; then
    failures+=("$where: expected FILE LINE line|branch OBJECT large|small|both|ccl REASON")
    continue
  fi
  pattern="^(?=.*\x01f\x02\Q$file\E\x01)(?=.*\x01l\x02$line\x01)(?=.*\x01t\x02$type\x01)"
  pattern+="(?=.*\x01o\x02\Q$object\E\x01)"
  matched=0
  case $build in
    both) targets="large small" ;;
    *) targets=$build ;;
  esac
  for target in $targets; do
    [ -f "$(dat $target).dat" ] || continue
    # A pattern that grep refuses must be caught here, since a failed arithmetic
    # expansion would silently end the whole loop.
    count=$(grep -a -c -P "$pattern" "$(dat $target).dat")
    if ! [[ $count =~ ^[0-9]+$ ]]; then
      failures+=("$where: grep refused the pattern of this exclusion")
      continue
    fi
    matched=$((matched + count))
    hits=$(grep -a -P "$pattern" "$(dat $target).dat" | awk '{sum += $NF} END {print sum + 0}')
    [ "$hits" -eq 0 ] || failures+=("$where: excluded point was hit $hits times in the $target build")
    grep -a -v -P "$pattern" "$(dat $target).dat" >"$(dat $target).tmp"
    mv "$(dat $target).tmp" "$(dat $target).dat"
  done
  [ "$matched" -gt 0 ] || failures+=("$where: exclusion matches no coverage point")
done <"$exclusions"
if [ -f "$(dat large).dat" ] && [ -f "$(dat small).dat" ]; then
  verilator_coverage --write "$(dat both).dat" "$(dat large).dat" "$(dat small).dat" ||
    fail hist "merge of both builds failed"
fi

# FIGURES
for block in "${blocks[@]}"; do
  for build in ${block_figures[$block]}; do
    title=${figure_title[$build]}
    base=$(dat $build)
    if [ ! -f "$base.dat" ]; then
      fail "$block" "no line or branch figures for $title"
      continue
    fi
    verilator_coverage --write-info "$base-all.info" "$base.dat" &&
      lcov "${lcov_options[@]}" --extract "$base-all.info" 'rtl/*' \
        --output-file "$base.info" >"$base-extract.log" 2>&1 &&
      lcov "${lcov_options[@]}" --list "$base.info" >"$base-files.txt" 2>&1 &&
      lcov --rc branch_coverage=1 --summary "$base.info" >"$base-summary.txt" 2>&1 ||
      { fail "$block" "no lcov summary of $title"; continue; }
    for kind in lines branches; do
      figure=$(sed -nE "s/^ *$kind\.+: ([0-9.]+)% \(([0-9]+) of ([0-9]+) $kind\)$/\2 \3 \1/p" \
        "$base-summary.txt")
      if [ -z "$figure" ]; then
        fail "$block" "no $kind figure of $title in the lcov summary"
        continue
      fi
      read -r hit total percent <<<"$figure"
      say "$block" "$title, $kind $hit/$total, $percent%"
      [ "$total" -gt 0 ] || fail "$block" "no $kind counted for $title"
      [ $((hit * 100)) -ge $((total * limit)) ] || fail "$block" "$title, $kind $percent%, below $limit%"
    done
  done
  annotated=$(dat "${block_figures[$block]##* }").dat
  if [ -f "$annotated" ]; then
    verilator_coverage --annotate "$report/$block/annotated" --annotate-min 1 "$annotated" >/dev/null 2>&1 ||
      fail "$block" "annotation failed"
  fi
done

# COVER POINTS
# Covergroups keep their instance names, which carry the bin names. Every cover point of a
# block must be hit by some test of that block, in any instance, or be waived with its
# reason. A point is named by the file that declares it, then its covergroup, coverpoint
# and bin (csw_ccl_tb_pkg.job_cg.kind_cp.clean) or its cover property label
# (csw_ccl_walk_checker.stack_depth_16). The simulator names a covergroup of a class
# __vlAnonCG_NAME, and that prefix is dropped.
waivers=$(grep -v '^#' "$cover_waivers" | awk -F'\t' 'NF == 2 {print $1}')
for block in "${blocks[@]}"; do
  title=${block_title[$block]}
  dir=$report/$block
  instances=()
  for build in ${block_builds[$block]}; do
    [ -f "$(dat $build)-instances.dat" ] && instances+=("$(dat $build)-instances.dat")
  done
  if [ ${#instances[@]} -eq 0 ]; then
    fail "$block" "no cover point data"
    continue
  fi
  for type in covergroup user; do
    verilator_coverage --filter-type $type --write "$dir/cover-$type.dat" "${instances[@]}" ||
      fail "$block" "no $type points"
  done
  verilator_coverage --write "$dir/cover.dat" "$dir/cover-covergroup.dat" "$dir/cover-user.dat" &&
    verilator_coverage --report summary,hier --levels 1 "$dir/cover.dat" \
      >"$dir/cover_points.txt" 2>&1 ||
    fail "$block" "no cover point report"
  cover_figures=$(sed -n '/^Coverage Summary/,/^Hierarchy/p' "$dir/cover_points.txt" 2>/dev/null |
    grep -E '^ +(covergroup|user) +:')
  for type in covergroup user; do
    grep -q -E "^ +$type +:" <<<"$cover_figures" || fail "$block" "no $type figure in the cover point report"
  done
  [ -z "$cover_figures" ] || while read -r line; do
    say "$block" "$title, cover points, $line"
  done <<<"$cover_figures"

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
      sub(/^.*\//, "", file); sub(/\.sv$/, "", file)
      if (type == "covergroup") { sub(/^__vlAnonCG_/, "", hier); name = hier }
      else name = label
      if (file == "" || name == "" || count !~ /^[0-9]+$/) { print "UNPARSED " NR; next }
      hits[file "." name] += count
    }
    END { for (point in hits) print hits[point], point }' "$dir/cover.dat" \
    | sort -k 2 >"$dir/cover_hits.txt"
  if grep -q '^UNPARSED' "$dir/cover_hits.txt" || [ ! -s "$dir/cover_hits.txt" ]; then
    fail "$block" "cover point data not parsed, see $dir/cover_hits.txt"
  fi
  points=$(wc -l <"$dir/cover_hits.txt")
  missed=0
  waived=0
  : >"$dir/cover_missed.txt"
  while read -r count point; do
    [ "$count" = 0 ] || continue
    missed=$((missed + 1))
    if grep -q -F -x "$point" <<<"$waivers"; then
      waived=$((waived + 1))
      echo "waived $point" >>"$dir/cover_missed.txt"
    else
      echo "never hit $point" >>"$dir/cover_missed.txt"
      fail "$block" "cover point $point never hit"
    fi
  done <"$dir/cover_hits.txt"
  say "$block" "$title, cover points, $((points - missed)) of $points hit, $waived waived, $((missed - waived)) never hit"
done

# A waiver must name a point that some block counted and never hit.
while IFS=$'\t' read -r point reason; do
  case $point in \#* | "") continue ;; esac
  [ -n "$reason" ] || failures+=("cover point waiver $point gives no reason")
  cat "$report"/*/cover_hits.txt 2>/dev/null | grep -q -F -x "0 $point" ||
    failures+=("cover point waiver $point names a point that was hit or does not exist")
done <"$cover_waivers"

# VERDICT
status=0
for block in "${blocks[@]}"; do
  title=${block_title[$block]}
  summary=$report/$block/summary.txt
  if [ -s "$report/$block/failures.txt" ]; then
    echo "$title coverage failed:" >>"$summary"
    sed 's/^/  /' "$report/$block/failures.txt" >>"$summary"
    status=1
  else
    echo "$title coverage passed" >>"$summary"
  fi
  cat "$summary"
  echo "details in $report/$block"
done
if [ ${#failures[@]} -gt 0 ]; then
  echo "exclusion and waiver lists failed:"
  printf '  %s\n' "${failures[@]}"
  status=1
fi
[ $status -eq 0 ] && echo "coverage passed" || echo "coverage failed"
exit $status
