#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal and report one line per proof.

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
formal_dir="$root/dv/formal"
build_dir="$root/build/formal"
time_limit=${FORMAL_TIMEOUT:-3600}
failures=0

mkdir -p "$build_dir"

# Check the tools first, so a missing one fails rather than skips
for tool in sby yosys yosys-smtbmc; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL  (all)  $tool not found"
    exit 1
  fi
done

shopt -s nullglob
proofs=("$formal_dir"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL  (all)  no .sby files in dv/formal"
  exit 1
fi

for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  work="$build_dir/$name"
  mode=$(awk '$1 == "mode" { print $2; exit }' "$sby_file")
  depth=$(awk '$1 == "depth" { print $2; exit }' "$sby_file")
  depth=${depth:-20}
  if [ "$mode" = "prove" ] && grep -q '^abc pdr' "$sby_file"; then
    scope="unbounded, property directed reachability"
  elif [ "$mode" = "prove" ]; then
    scope="k-induction depth $depth"
  else
    scope="bounded depth $depth"
  fi

  # Run the proof from its own folder, since the file lists are relative to it
  echo "running $name ($scope)"
  start=$(date +%s)
  (cd "$formal_dir" && timeout "$time_limit" sby -f -d "$work" "$name.sby" > "$build_dir/$name.out" 2>&1)
  code=$?
  seconds=$(( $(date +%s) - start ))

  # Read the verdict SymbiYosys writes, and treat anything else as undecided
  verdict=UNKNOWN
  if [ $code -eq 124 ]; then
    note="time-out after ${time_limit} s"
  elif [ -f "$work/status" ]; then
    verdict=$(awk '{ print $1; exit }' "$work/status")
    note="see build/formal/$name.out"
  else
    note="no status written (exit $code), see build/formal/$name.out"
  fi
  case "$verdict" in
    PASS | FAIL) ;;
    *) verdict=UNKNOWN ;;
  esac

  echo "$verdict  $name  $scope  ${seconds} s  $note"
  if [ "$verdict" != "PASS" ]; then
    failures=$((failures + 1))
  fi
done

echo "formal: $(( ${#proofs[@]} - failures )) of ${#proofs[@]} proofs passed"
[ $failures -eq 0 ]
