#!/usr/bin/env bash
# Applies one row of mutants.txt to a copy of rtl/ and runs its proof, which must fail.
set -euo pipefail

name=$1
build=$2
MUTANT_DEPTH=${MUTANT_DEPTH:-16}
row=$(grep -v '^#' dv/formal/mutants.txt | awk -F'|' -v n="$name" '$1 == n')
[[ -n $row ]] || { echo "FAIL formal mutant $name: no such row"; exit 1; }

# The table escapes the bar inside a field as \|
IFS=$'\t' read -r _ task file line old new < <(sed 's/\\|/\x01/g; s/|/\t/g; s/\x01/|/g' <<< "$row")

dir=$build/formal/mutant/$name
rm -rf "$dir"
mkdir -p "$dir"
cp -r rtl "$dir/rtl"

OLD=$old NEW=$new LINE=$line FILE=$dir/$file python3 - << 'PY'
import os
path, line = os.environ["FILE"], int(os.environ["LINE"])
old, new = os.environ["OLD"], os.environ["NEW"]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    raise SystemExit(f"old text not on line {line} of {path}")
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(text))
PY

proof=${task%%-*}
subtask=${task#*-}
[[ $subtask == "$task" ]] && subtask=
# Only the copied sources change, the file lists inside the run stay as they
# are. The run is a plain BMC of the same assertions, so that a caught fault
# comes with a trace from reset rather than a failed induction step.
sed -E -e "/^\[files\]/,\$ s#^rtl(/|\$)#$dir/rtl\1#" -e "s/^mode prove/mode bmc\ndepth $MUTANT_DEPTH/" -e "s/smtbmc bitwuzla|abc pdr/abc bmc3/" \
  -e "s/^((\w+: )?depth) [0-9]+/\1 $MUTANT_DEPTH/" "dv/formal/$proof.sby" > "$dir/$proof.sby"

status=0
TMPDIR=/tmp sby -f -d "$dir/run" "$dir/$proof.sby" $subtask > "$dir/run.log" 2>&1 || status=$?
if grep -q 'DONE (FAIL' "$dir/run.log"; then
  echo "PASS formal mutant $name: formal-$task fails on it"
else
  echo "FAIL formal mutant $name: formal-$task did not fail (sby status $status)"
  exit 1
fi
