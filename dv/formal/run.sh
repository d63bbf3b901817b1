#!/usr/bin/env bash
# run the SymbiYosys proofs named as arguments, or else every proof in dv/formal, JOBS at a
# time; an undecided or failed proof fails the target
# a proof file with tasks runs each task as a proof of its own
set -euo pipefail
cd "$(dirname "$0")/../.."
shopt -s nullglob
if [ $# -gt 0 ]; then
  proofs=("$@")
else
  proofs=(dv/formal/*.sby)
fi
if [ ${#proofs[@]} -eq 0 ]; then
  echo "no proofs found"
  exit 1
fi
mkdir -p build/formal

jobs=()
for proof in "${proofs[@]}"; do
  tasks=$(sby --dumptasks "$proof")
  if [ -z "$tasks" ]; then
    jobs+=("$proof")
  else
    for task in $tasks; do jobs+=("$proof $task"); done
  fi
done

prove() {
  local file task name work
  file=${1% *}
  task=""
  [ "$file" != "$1" ] && task=${1#* }
  name=$(basename "$file" .sby)${task:+_$task}
  work="build/formal/$name"
  rm -rf "$work"
  if sby -f -d "$work" "$file" $task > "build/formal/$name.log" 2>&1 && grep -q "DONE (PASS" "build/formal/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see build/formal/$name.log)"
    return 1
  fi
}
export -f prove

printf '%s\n' "${jobs[@]}" | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'prove "$1"' _ {}
