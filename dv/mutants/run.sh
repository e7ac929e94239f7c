#!/usr/bin/env bash
# apply each mutant to a copy of the tree and run its catching test; these are
# deliberate test bugs and never touch the product files
set -u
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work="$repo/build/mutants"
table="$here/mutants.tsv"
limit=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-4}

if [ ! -f "$table" ]; then
  echo "mutants: table missing"
  exit 1
fi
mkdir -p "$work"

one() {
  local id=$1 unit=$2 file=$3 drawn=$4 old=$5 new=$6 test=$7
  local copy="$work/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$repo" && tar --exclude=./build -cf - .) | (cd "$copy" && tar -xf -)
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
' "$copy/$file")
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
  if ! make -C "$copy" -s lint-verilator > "$copy/lint.out" 2>&1; then
    echo "mutant $id ($unit $file:$line): does not build"
    return 3
  fi
  timeout "$limit" make -C "$copy" -s "$test" > "$copy/test.out" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "mutant $id ($unit $file:$line): wall-clock time-out, not a kill"
    return 2
  elif [ $rc -ne 0 ]; then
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
      gold="$gold $repo/$f"
      gate="$gate $copy/$f"
    done
    mkdir -p "$copy/equiv"
    printf '[gold]\nread_slang%s --top %s --ignore-assertions\nprep -top %s\n\n[gate]\nread_slang%s --top %s --ignore-assertions\nprep -top %s\n\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n' \
      "$gold" "$top" "$top" "$gate" "$top" "$top" > "$copy/equiv/m$id.eqy"
    if (cd "$copy/equiv" && timeout "$limit" eqy -f "m$id.eqy" > eqy.out 2>&1) && grep -q "DONE (PASS" "$copy/equiv/eqy.out"; then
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
export work repo limit here

results="$work/results.txt"
: > "$results"
grep -v -e '^#' -e '^id	' "$table" | awk -F'\t' 'NF >= 8' | while IFS=$'\t' read -r id unit kind file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'one "$@"; echo "rc $? $1" >> "'"$results"'"' _

killed=$(grep -c "^rc 0 " "$results")
broken=$(grep -c "^rc 3 " "$results")
survived=0
waived=0
for id in $(awk '$2 == 2 {print $3}' "$results"); do
  if [ -f "$here/waivers.tsv" ] && awk -F'\t' -v id="$id" '$1 == id' "$here/waivers.tsv" | grep -q .; then
    waived=$((waived + 1))
  else
    survived=$((survived + 1))
  fi
done
equivalent=$(grep -c "^rc 4 " "$results")
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $broken need attention"
[ "$broken" -eq 0 ] && [ "$survived" -eq 0 ]
