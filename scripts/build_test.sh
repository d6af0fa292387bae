#!/usr/bin/env bash
set -uo pipefail

dir=$1
shift

# Verilator rewrites every C++ file on each run, so it writes them into gen/
# and only the files whose text changed are copied beside the objects. Make
# then compiles only those, also in a build copied from another tree.
args=()
jobs=1
while (($#)); do
  case $1 in
    --binary) args+=(--cc --exe --main) ;;
    -Mdir)
      args+=(-Mdir "$dir/gen")
      shift
      ;;
    -j)
      jobs=$2
      shift
      ;;
    *) args+=("$1") ;;
  esac
  shift
done
args+=(-j "$jobs")

# Verilator skips unchanged work, but C objects do not see flag changes. The
# job count changes no object.
if [[ $(cat "$dir/command" 2> /dev/null) != "${args[*]:0:${#args[@]}-2}" ]]; then
  rm -rf "$dir"
fi
mkdir -p "$dir/gen"
echo "${args[*]:0:${#args[@]}-2}" > "$dir/command"

build() {
  local file makefile
  "${args[@]}" || return 1
  for file in "$dir"/gen/*; do
    [[ -f $file ]] || continue
    cmp -s "$file" "$dir/${file##*/}" || cp -p "$file" "$dir/"
  done
  makefile=$(find "$dir/gen" -maxdepth 1 -name 'V*.mk' ! -name '*_classes.mk' | head -n 1)
  [[ -n $makefile ]] || return 1
  make -C "$dir" -f "${makefile##*/}" -j "$jobs"
}

if ! build > "$dir/build.log" 2>&1; then
  rm -f "$dir/sim"
  echo "build of $(basename "$dir") failed, see $dir/build.log"
fi
