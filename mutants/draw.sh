#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
unit=$1
control_count=$2
data_count=$3
test=$4
seed=$5
table=mutants/table.tsv
operators=mutants/operators.txt
control_pattern='valid|ready|state|count|pointer|_ptr|marker|busy|done|full|empty|fire|release|retire'

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in rtl/csw_"$unit"*.v; do
  grep -n -v -E '^\s*//' "$file" | while IFS= read -r numbered; do
    number=${numbered%%:*}
    text=${numbered#*:}
    case "$text" in *'$'*|*'`'*|*'//'*) continue ;; esac
    while IFS=$'\t' read -r name old new; do
      [ -z "$name" ] && continue
      case "$name" in \#*) continue ;; esac
      if [[ "$text" == *"$old"* ]]; then
        stripped=$(echo "$text" | sed 's/^ *//')
        if cut -f2,5 "$table" mutants/removed.tsv | grep -q -F -x -e "$file"$'\t'"$stripped"; then
          break
        fi
        kind=data
        if echo "$text" | grep -q -E "$control_pattern"; then kind=control; fi
        printf '%s\t%s\t%s\t%s\n' "$file" "$number" "$name" "$kind" >>"$candidates"
        break
      fi
    done <"$operators"
  done
done

for kind in control data; do
  last_id=$(grep -v '^#' "$table" | cut -f1 | sed 's/^M0*//' | sort -n | tail -1)
  next_id=$((${last_id:-0} + 1))
  count=$control_count
  [ "$kind" = data ] && count=$data_count
  [ "$count" -gt 0 ] || continue
  grep -P "\t$kind\$" "$candidates" |
    shuf --random-source=<(yes "$seed") -n "$count" |
    while IFS=$'\t' read -r file number name kind; do
      old=$(grep -P "^$name\t" "$operators" | cut -f2)
      new=$(grep -P "^$name\t" "$operators" | cut -f3)
      line=$(sed -n "${number}p" "$file")
      mutated=${line/"$old"/"$new"}
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$number" "$kind" \
        "$(echo "$line" | sed 's/^ *//')" "$(echo "$mutated" | sed 's/^ *//')" "$test" >>"$table"
      next_id=$((next_id + 1))
    done
done
