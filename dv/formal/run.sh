#!/usr/bin/env bash
# run every SymbiYosys proof; an undecided or failed proof fails the target
set -euo pipefail
cd "$(dirname "$0")/../.."
shopt -s nullglob
proofs=(dv/formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "no proofs found"
  exit 1
fi
status=0
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  work="build/formal/$name"
  rm -rf "$work"
  mkdir -p build/formal
  if sby -f -d "$work" "$sby_file" > "build/formal/$name.log" 2>&1 && grep -q "DONE (PASS" "build/formal/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see build/formal/$name.log)"
    status=1
  fi
done
exit $status
