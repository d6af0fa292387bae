#!/usr/bin/env bash
set -uo pipefail

name=$1
dir=$2
limit=$3
shift 3

log=$dir/$name.log
result=$dir/$name.result

verdict() {
  echo "$1" > "$result"
}

if [[ ! -x $dir/$name/sim ]]; then
  cp "$dir/$name/build.log" "$log" 2> /dev/null || : > "$log"
  verdict "FAIL $name (build failed)"
  exit 0
fi

timeout "$limit" "$dir/$name/sim" "$@" > "$log" 2>&1
status=$?

if [[ $status == 124 ]]; then
  verdict "FAIL $name (wall-clock time-out after ${limit}s)"
elif [[ $status != 0 ]]; then
  verdict "FAIL $name (exit status $status)"
elif grep -qE 'FAIL|Error|Assertion failed' "$log"; then
  verdict "FAIL $name (error line in log)"
elif ! grep -q '^PASS' "$log"; then
  verdict "FAIL $name (no PASS line)"
else
  verdict "PASS $name"
fi
