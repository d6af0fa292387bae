#!/usr/bin/env bash
set -euo pipefail

work=$1
size=$2
shift 2

stat_of() {
  echo "$work/reports/asap7/$1/$size/synth_stat.txt"
}

cells_of() {
  local count
  count=$(awk '/ cells$/ { print $1; exit }' "$(stat_of "$1")")
  [[ -n $count ]] || { echo "no cell count for $1" >&2; exit 1; }
  echo "$count"
}

# A black box counts as one cell in its parent's statistics, so it is
# replaced by its own total.
total_of() {
  local count count_bb name
  count=$(cells_of "$1")
  while read -r count_bb name; do
    count=$((count + count_bb * ($(total_of "$name") - 1)))
  done < <(awk '$NF ~ /^bz_/ && $1 ~ /^[0-9]+$/ { print $1, $NF }' "$(stat_of "$1")")
  echo "$count"
}

slack_of() {
  local slack
  slack=$(awk '/^worst slack max/ { print $4; exit }' "$work/logs/asap7/$1/$size/synth_timing.log")
  [[ -n $slack ]] || { echo "no slack for $1" >&2; exit 1; }
  echo "$slack"
}

printf "%-8s %10s %12s %12s\n" design cells "with blocks" "worst slack"
for design in "$@"; do
  cells=$(cells_of "$design")
  total=$(total_of "$design")
  slack=$(slack_of "$design")
  printf "%-8s %10s %12s %12s\n" "$design" "$cells" "$total" "$slack"
done
