#!/usr/bin/env bash
# run every SymbiYosys proof, JOBS at a time; an undecided or failed proof fails the target
set -euo pipefail
cd "$(dirname "$0")/../.."
shopt -s nullglob
proofs=(dv/formal/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "no proofs found"
  exit 1
fi
mkdir -p build/formal

prove() {
  local name work
  name=$(basename "$1" .sby)
  work="build/formal/$name"
  rm -rf "$work"
  if sby -f -d "$work" "$1" > "build/formal/$name.log" 2>&1 && grep -q "DONE (PASS" "build/formal/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see build/formal/$name.log)"
    return 1
  fi
}
export -f prove

printf '%s\n' "${proofs[@]}" | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'prove "$1"' _ {}
