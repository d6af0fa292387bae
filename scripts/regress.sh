#!/usr/bin/env bash
# Usage: regress.sh <test dir> <regress dir> <jobs> <time limit> "<seeds>" "<known failures>" <test>...
# The arguments of each test are read from stdin as "<test> <plusargs>" lines.
set -uo pipefail

test_dir=$1
dir=$2
jobs=$3
limit=$4
seeds=$5
known=" $6 "
shift 6

rm -rf "$dir"
mkdir -p "$dir"

declare -A args
while read -r name rest; do
  args[$name]=$rest
done

# One run folder per test and seed with a link to the test's sim
: > "$dir/jobs"
for name in "$@"; do
  if [[ ! -v args[$name] ]]; then
    echo "FAIL regress: no arguments found for $name"
    exit 1
  fi
  for seed in $seeds; do
    run=${name}_s$seed
    mkdir -p "$dir/$run"
    if [[ -x $test_dir/$name/sim ]]; then
      ln -s "$(readlink -f "$test_dir/$name/sim")" "$dir/$run/sim"
    fi
    echo "$run $dir $limit +seed=$seed +verilator+seed+$seed +chain_seed=$seed ${args[$name]}" \
      "+verilator+rand+reset+2 +verilator+coverage+file+$dir/$run/coverage.dat" >> "$dir/jobs"
  done
done

# A missing sim gets a FAIL verdict from run_test.sh, so a failed build fails every seed.
xargs -P "$jobs" -L 1 scripts/run_test.sh < "$dir/jobs"

runs=0
failed=0
known_failed=0
for name in "$@"; do
  for seed in $seeds; do
    runs=$((runs + 1))
    line=$(cat "$dir/${name}_s$seed.result" 2> /dev/null || echo "FAIL ${name}_s$seed (no result)")
    [[ $line == PASS* ]] && continue
    if [[ $known == *" $name "* ]]; then
      known_failed=$((known_failed + 1))
      echo "known-fail $name seed $seed: $line"
    else
      failed=$((failed + 1))
      echo "FAIL $name seed $seed: $line"
    fi
  done
done
echo "regress: $runs runs of $# tests on seeds $seeds"
echo "regress: $failed failed, $known_failed failed as known failures"
[[ $failed == 0 ]]
