#!/usr/bin/env bash
# Run the listed proof tasks side by side, each under its own time limit. A task passes only
# when SymbiYosys finishes it with DONE (PASS); a time-out, an undecided or failed proof, a
# missing tool or a log without that line fails the run.
set -u
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
out="$repo/build/formal"
limit=${FORMAL_SECONDS:-420}
jobs=${FORMAL_JOBS:-4}

for tool in sby yosys yosys-abc; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; exit 1; }
done
[ $# -gt 0 ] || { echo "formal: no proofs named"; exit 1; }
mkdir -p "$out"

# each argument is folder/task, for example bank/bmc
one() {
  local proof=$1
  local dir=${proof%/*} task=${proof#*/}
  local file
  file=$(ls "$here/$dir"/*.sby 2>/dev/null | head -1)
  local log="$out/${dir}_$task.log"
  if [ -z "$file" ]; then
    echo "formal $proof: FAIL, no .sby file in dv/formal/$dir"
    return 1
  fi
  local start took rc
  start=$(date +%s)
  (cd "$here/$dir" && timeout "$limit" sby -f -d "$out/${dir}_$task" "$(basename "$file")" "$task") \
    > "$log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  local engine depth mode
  engine=$(sed -n 's/.*summary: engine_0 (\(.*\)) returned.*/\1/p' "$log" | head -1)
  depth=$(awk -v t="$task" '($1 == t ":" && $2 == "depth") {print $3} ($1 == "depth") {print $2}' "$file" | head -1)
  mode=$(awk -v t="$task" '($1 == t ":" && $2 == "mode") {print $3} ($1 == "mode") {print $2}' "$file" | head -1)

  # an unbounded task lists each property it left undecided or failed, also after a time-out
  if [ "$mode" = prove ]; then
    local states total proved
    states=$(sby --status "$out/${dir}_$task" 2>/dev/null | awk 'NF >= 2 {print $NF, $(NF-1)}')
    total=$(printf '%s\n' "$states" | grep -c -E '^(PASS|FAIL|UNKNOWN) ')
    proved=$(printf '%s\n' "$states" | grep -c '^PASS ')
    echo "formal $proof: $proved of $total properties proved"
    printf '%s\n' "$states" | awk -v p="$proof" '$1 != "PASS" && NF == 2 {print "formal " p ": " ($1 == "FAIL" ? "failed " : "undecided ") $2}'
    if [ $rc -eq 0 ] && { [ "$total" -eq 0 ] || [ "$proved" -ne "$total" ]; }; then
      rc=1
    fi
  fi
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$log"; then
    if [ "$mode" = prove ] && [ -n "$depth" ]; then
      echo "formal $proof: pass, $engine, unbounded by $depth-induction, $took s"
    elif [ -n "$depth" ]; then
      echo "formal $proof: pass, $engine, bounded at depth $depth, $took s"
    else
      echo "formal $proof: pass, $engine, unbounded, $took s"
    fi
    return 0
  fi
  if [ $rc -eq 124 ]; then
    echo "formal $proof: FAIL, time-out after $took s (log $log)"
  else
    echo "formal $proof: FAIL (exit $rc, $took s, log $log)"
    grep -m5 -e 'failed assertion' -e 'DONE' -e 'ERROR' -e 'error:' "$log" | sed 's/^/  /'
  fi
  return 1
}
export -f one
export here out limit

start=$(date +%s)
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'one "$@"' _ {} > "$out/summary.txt"
rc=$?
sort "$out/summary.txt"
echo "formal: $# proofs in $(($(date +%s) - start)) s"
[ $rc -eq 0 ] && [ "$(grep -c ': pass,' "$out/summary.txt")" -eq $# ]
