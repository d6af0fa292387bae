#!/usr/bin/env bash
set -uo pipefail

dir=$1
shift

# Verilator skips unchanged work, but C objects do not see flag changes.
if [[ $(cat "$dir/command" 2> /dev/null) != "$*" ]]; then
  rm -rf "$dir"
fi
mkdir -p "$dir"
echo "$*" > "$dir/command"

if ! "$@" > "$dir/build.log" 2>&1; then
  rm -f "$dir/sim"
  echo "build of $(basename "$dir") failed, see $dir/build.log"
fi
