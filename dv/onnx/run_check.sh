#!/usr/bin/env bash
# Usage: run_check.sh <python> <test folder> <check script> [arguments]
set -euo pipefail

python=$1
folder=$2
shift 2

mkdir -p "$folder/cases"
rm -f "$folder"/cases/*.json
"$python" dv/onnx/gen_shapes.py "$folder/cases"
for generated in "$folder"/cases/*.json; do
  name=$(basename "$generated")
  if ! cmp -s "$generated" "dv/tests/cases/$name"; then
    echo "FAIL dv/tests/cases/$name differs from the output of dv/onnx/gen_shapes.py"
    exit 1
  fi
done

exec "$python" "$@" --model "$folder/libbz_model.so"
