#!/usr/bin/env bash
# Formal proof runner

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
formal_dir="$root/dv/formal"
build_dir="$root/build/formal"
time_limit=${FORMAL_TIMEOUT:-600}
jobs=${FORMAL_JOBS:-2}
# Optional command put in front of every proof, such as a job slot wrapper
read -r -a wrapper <<< "${FORMAL_WRAPPER:-}"

mkdir -p "$build_dir"

# Check the tools first, so a missing one fails rather than skips
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla timeout /usr/bin/time; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL    (all)  $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
if ! [[ $jobs =~ ^[1-9][0-9]*$ && $time_limit =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL    (all)  FORMAL_JOBS and FORMAL_TIMEOUT must be positive integers"
  echo "0 passed, 1 failed"
  exit 1
fi

# Longest proofs first, by the processor times in doc/formal.rst, so that the
# last proofs to start are short ones. A proof not listed here runs after these.
longest_first=(
  fz_mesh2x2_traffic
  fz_mesh2x2_delivery
  fz_router_order_resp
  fz_router_order_unicast
  fz_lz_roundtrip_decode
  fz_router_order_escape
  fz_router
  fz_router_order_mcast
  fz_router_order
  fz_governor_pausing
  fz_governor_charged
  fz_governor_totals_bmc
  fz_ra_cam
  fz_ra_cover
  fz_router_credits
  fz_lz_roundtrip_encode
  fz_governor_both
  fz_governor_live
  fz_governor_structure
  fz_governor_budget
)

# Collect the proofs, and fail on a name in FORMAL_ONLY that has no .sby file
shopt -s nullglob
proofs=()
unknown=()
ordered=()
for name in "${longest_first[@]}"; do
  if [ -f "$formal_dir/$name.sby" ]; then
    ordered+=("$name")
  fi
done
for sby_file in "$formal_dir"/*.sby; do
  name=$(basename "$sby_file" .sby)
  if [[ ! " ${longest_first[*]} " =~ " $name " ]]; then
    ordered+=("$name")
  fi
done
for name in "${ordered[@]}"; do
  if [ -n "${FORMAL_ONLY:-}" ] && [[ ! " $FORMAL_ONLY " =~ " $name " ]]; then
    continue
  fi
  proofs+=("$name")
done
for name in ${FORMAL_ONLY:-}; do
  if [ ! -f "$formal_dir/$name.sby" ]; then
    unknown+=("$name")
  fi
done
if [ ${#proofs[@]} -eq 0 ] && [ ${#unknown[@]} -eq 0 ]; then
  echo "FAIL    (all)  no .sby files in dv/formal"
  echo "0 passed, 1 failed"
  exit 1
fi

# Describe a proof by its mode, engine and depth
scope_of() {
  local sby_file=$1 mode depth
  mode=$(awk '$1 == "mode" { print $2; exit }' "$sby_file")
  depth=$(awk '$1 == "depth" { print $2; exit }' "$sby_file")
  depth=${depth:-20}
  if [ "$mode" = "prove" ] && grep -q '^abc pdr' "$sby_file"; then
    echo "unbounded, pdr"
  elif [ "$mode" = "prove" ]; then
    echo "unbounded, k-induction length $depth"
  else
    echo "bounded, depth $depth"
  fi
}

# A proof may set a longer time limit of its own in its options.
# A proof with its own limit stops itself and writes a TIMEOUT status.
own_limit_of() {
  awk '$1 == "timeout" { print $2; exit }' "$1"
}

# Run one proof and write its result line
run_proof() {
  local name=$1 work="$build_dir/$1" start code seconds verdict note scope limit outer own memory
  local usage processor
  scope=$(scope_of "$formal_dir/$name.sby")
  limit=$time_limit
  outer=$time_limit
  own=$(own_limit_of "$formal_dir/$name.sby")
  if [ -n "$own" ] && [ "$own" -gt "$time_limit" ]; then
    limit=$own
    # Leave SymbiYosys a minute past its own limit to write its status
    outer=$((own + 60))
  fi
  start=$(date +%s)
  rm -f "$build_dir/$name.usage"
  (cd "$formal_dir" \
    && "${wrapper[@]}" /usr/bin/time -q -f '%U %S %M' -o "$build_dir/$name.usage" \
      timeout "$outer" sby -f -d "$work" "$name.sby") > "$build_dir/$name.out" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  # Processor time is user plus system time of sby and every process it waited for
  usage=$(tail -n 1 "$build_dir/$name.usage" 2>/dev/null)
  if [[ $usage =~ ^([0-9.]+)\ ([0-9.]+)\ ([0-9]+)$ ]]; then
    processor=$(awk -v user="${BASH_REMATCH[1]}" -v kernel="${BASH_REMATCH[2]}" \
      'BEGIN { printf "%d", user + kernel + 0.5 }')
    memory="$((BASH_REMATCH[3] / 1024)) MB"
  else
    processor="?"
    memory="? MB"
  fi
  echo "$processor" > "$build_dir/$name.cpu"

  # Read the verdict SymbiYosys writes, and treat anything else as a failure
  verdict=UNKNOWN
  if [ $code -eq 124 ]; then
    note="time-out after ${limit} s"
  elif [ -f "$work/status" ]; then
    verdict=$(awk '{ print $1; exit }' "$work/status")
    note="log build/formal/$name.out"
    if [ "$verdict" = TIMEOUT ]; then
      note="time-out after ${limit} s"
    fi
  else
    note="no status written (exit $code), log build/formal/$name.out"
  fi
  case "$verdict" in
    PASS | FAIL) ;;
    *) verdict=UNKNOWN ;;
  esac
  printf '%-7s %-28s %-34s %5d s wall %5s s cpu %7s  %s\n' "$verdict" "$name" "$scope" \
    "$seconds" "$processor" "$memory" "$note" > "$build_dir/$name.result"
  cat "$build_dir/$name.result"
}

echo "running ${#proofs[@]} proofs, $jobs at a time, ${time_limit} s each unless a proof sets more"
start_all=$(date +%s)
for name in "${proofs[@]}"; do
  rm -f "$build_dir/$name.result" "$build_dir/$name.cpu"
done

# Share the cores with make's job server where make passes one. The first proof
# runs on the slot make gave this script, and every further proof takes a token
# and gives it back when it ends. FORMAL_JOBS caps the proofs at once either way.
jobserver=""
if [[ ${MAKEFLAGS:-} =~ --jobserver-auth=fifo:([^ ]+) ]] && [ -p "${BASH_REMATCH[1]}" ]; then
  exec {jobserver}<> "${BASH_REMATCH[1]}"
  echo "proofs take tokens of the job server, at most $jobs at a time"
fi
declare -A slot_of=()
own_slot_busy=0

# Give back the slot of every proof that has ended
reap_proofs() {
  local pid slot
  for pid in "${!slot_of[@]}"; do
    if ! kill -0 "$pid" 2> /dev/null; then
      wait "$pid"
      slot=${slot_of[$pid]}
      unset "slot_of[$pid]"
      if [ "$slot" = own ]; then
        own_slot_busy=0
      elif [ "$slot" != local ]; then
        printf '%s' "${slot#token}" >&"$jobserver"
      fi
    fi
  done
}

# Wait for a free slot and name it in the variable slot
take_slot() {
  local token
  while :; do
    reap_proofs
    if [ $own_slot_busy -eq 0 ]; then
      own_slot_busy=1
      slot=own
      return
    fi
    if [ ${#slot_of[@]} -lt "$jobs" ]; then
      if [ -z "$jobserver" ]; then
        slot=local
        return
      fi
      if IFS= read -r -N 1 -t 1 token <&"$jobserver"; then
        slot="token$token"
        return
      fi
    else
      sleep 1
    fi
  done
}

# Run the proofs side by side and print each line as its proof ends
for name in "${proofs[@]}"; do
  take_slot
  run_proof "$name" &
  slot_of[$!]=$slot
done
while [ ${#slot_of[@]} -gt 0 ]; do
  sleep 1
  reap_proofs
done

# Count the verdicts again from the result files
passed=0
failed=0
processor_all=0
echo "summary:"
for name in "${unknown[@]}"; do
  echo "UNKNOWN $name  no such proof"
  failed=$((failed + 1))
done
for name in "${proofs[@]}"; do
  if [ -f "$build_dir/$name.result" ]; then
    line=$(cat "$build_dir/$name.result")
  else
    line="UNKNOWN $name  no result written"
  fi
  echo "$line"
  processor=$(cat "$build_dir/$name.cpu" 2>/dev/null)
  if [[ $processor =~ ^[0-9]+$ ]]; then
    processor_all=$((processor_all + processor))
  fi
  if [[ $line == PASS* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "wall time $(( $(date +%s) - start_all )) s, processor time ${processor_all} s"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
