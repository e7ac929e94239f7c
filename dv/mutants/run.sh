#!/usr/bin/env bash
# Apply each row of mutants.tsv to its own copy of the tree and run the row's test there.
# The rows are deliberate test bugs: the product files are never changed.
set -u
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work="$repo/build/mutants"
table="$here/mutants.tsv"
limit=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1
build_jobs=${MUTANT_BUILD_JOBS:-2}
# MUTANT_IDS="4 22" runs only those rows

for tool in make python3 slang verilator eqy; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found"; exit 1; }
done
if [ ! -f "$table" ]; then
  echo "mutants: table missing"
  exit 1
fi
rm -rf "$work"
mkdir -p "$work/tree"
(cd "$repo" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$work/tree" && tar -xf -)

one() {
  local id=$1 unit=$2 file=$3 drawn=$4 old=$5 new=$6 test=$7
  local copy="$work/m$id"
  mkdir -p "$copy"
  cp -a "$work/tree/." "$copy/"
  local line
  # the drawn line number holds unless the file has moved; then the text must be unique
  line=$(OLD="$old" DRAWN="$drawn" python3 -c '
import os, sys
lines = open(sys.argv[1]).read().split("\n")
drawn = int(os.environ["DRAWN"]) - 1
if 0 <= drawn < len(lines) and lines[drawn].strip() == os.environ["OLD"]:
    print(drawn + 1)
else:
    hits = [n for n, text in enumerate(lines) if text.strip() == os.environ["OLD"]]
    print(hits[0] + 1 if len(hits) == 1 else (-len(hits)))
' "$copy/$file" 2>/dev/null || echo 0)
  if [ "$line" -le 0 ]; then
    echo "mutant $id ($unit $file): drawn text found $((-line)) times, row needs attention"
    return 3
  fi
  MUT_LINE="$line" MUT_NEW="$new" python3 -c '
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["MUT_LINE"]) - 1
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["MUT_NEW"]
open(path, "w").write("\n".join(lines))
' "$copy/$file"
  if ! make -C "$copy" -s lint-slang > "$copy/lint.out" 2>&1; then
    echo "mutant $id ($unit $file:$line): does not build"
    return 3
  fi
  timeout "$limit" make -C "$copy" -s JOBS="$build_jobs" TB_JOBS="$build_jobs" "$test" \
    > "$copy/test.out" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "mutant $id ($unit $file:$line): wall-clock time-out, not a kill"
    return 2
  fi
  # a failed compile of the testbench is no kill
  if [ $rc -ne 0 ] && grep -q -E '^%Error: Exiting due to|\.(cpp|h):[0-9]+:[0-9]+: error:' \
    "$copy/test.out"; then
    echo "mutant $id ($unit $file:$line): testbench does not build"
    return 3
  fi
  if [ $rc -ne 0 ]; then
    echo "mutant $id ($unit $file:$line): killed by $test"
    rm -rf "$copy"
    return 0
  fi
  # a survivor listed as equivalent must be proved so again on this copy
  local proof
  proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2 "\t" $3}' "$here/equivalent.tsv" 2>/dev/null)
  if [ -n "$proof" ]; then
    local top files gold gate
    top=${proof%%$'\t'*}
    files=${proof#*$'\t'}
    gold=""
    gate=""
    for f in $files; do
      gold="$gold $work/tree/$f"
      gate="$gate $copy/$f"
    done
    mkdir -p "$copy/equiv"
    printf '[gold]\nread_slang%s --top %s --ignore-assertions\nprep -top %s\n\n[gate]\nread_slang%s --top %s --ignore-assertions\nprep -top %s\n\n[strategy sat]\nuse sat\ndepth 2\n\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n' \
      "$gold" "$top" "$top" "$gate" "$top" "$top" > "$copy/equiv/m$id.eqy"
    if (cd "$copy/equiv" && timeout "$limit" eqy -j 2 -f "m$id.eqy" > eqy.out 2>&1) &&
      grep -q "DONE (PASS" "$copy/equiv/eqy.out"; then
      echo "mutant $id ($unit $file:$line): survived $test, proved equivalent by eqy"
      rm -rf "$copy"
      return 4
    fi
    echo "mutant $id ($unit $file:$line): survived $test, equivalence proof failed"
    return 2
  fi
  echo "mutant $id ($unit $file:$line): SURVIVED $test"
  return 2
}
export -f one
export work repo limit here build_jobs

# the longest tests start first
order() {
  awk -F'\t' '
    BEGIN {
      weight["test-fpu"] = 9; weight["test-lsu"] = 8; weight["test-window"] = 7
      weight["test-dispatch"] = 6; weight["test-perm"] = 5; weight["test-tcm"] = 4
    }
    !/^#/ && !/^id\t/ && NF >= 8 && (only == "" || index(" " only " ", " " $1 " ")) {
      print (weight[$8] + 0) "\t" $0
    }
  ' only="${MUTANT_IDS:-}" "$table" | sort -s -t$'\t' -k1,1nr | cut -f2-
}

start=$(date +%s)
results="$work/results.txt"
: > "$results"
order | while IFS=$'\t' read -r id unit kind file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'one "$@"; echo "rc $? $1" >> "'"$results"'"' _

rows=$(order | wc -l)
ids() { awk -v rc="$1" '$2 == rc {print $3}' "$results" | sort -n | paste -sd, -; }
killed=$(ids 0)
equivalent=$(ids 4)
broken=$(ids 3)
waived=""
survived=""
for id in $(awk '$2 == 2 {print $3}' "$results" | sort -n); do
  if [ -f "$here/waivers.tsv" ] && awk -F'\t' -v id="$id" '$1 == id' "$here/waivers.tsv" | grep -q .; then
    waived="$waived${waived:+,}$id"
  else
    survived="$survived${survived:+,}$id"
  fi
done
count() { [ -z "$1" ] && echo 0 || echo "$1" | tr ',' '\n' | wc -l; }
echo "mutants: $rows rows in $(( $(date +%s) - start )) s with $jobs jobs"
echo "  killed $(count "$killed"): $killed"
echo "  proved equivalent $(count "$equivalent"): $equivalent"
echo "  waived $(count "$waived"): $waived"
echo "  survived $(count "$survived"): $survived"
echo "  need attention $(count "$broken"): $broken"
[ "$(wc -l < "$results")" -eq "$rows" ] && [ -z "$broken" ] && [ -z "$survived" ] &&
  [ "$(count "$waived")" -le 2 ]
