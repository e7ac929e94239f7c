#!/usr/bin/env bash
# Every row of mutants.tsv is a deliberate test bug. It is applied to its own copy of the tree,
# never to the product, and the row's test is run there.
#
# A row ends killed (its test fails, or the testbench's cycle watchdog fires), equivalent
# (survived and proved equal to the product as equivalent.tsv lists), waived (survived, with
# its reason in waived.tsv, at most two rows) or live (survived). A build error, a wall-clock
# time-out or a test that fails on the unmutated tree gives no result. The run fails unless
# every row is killed, equivalent or waived.
set -u
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
work="$repo/build/mutants"
table="$here/mutants.tsv"
proofs="$here/equivalent.tsv"
waivers="$here/waived.tsv"
# at most this many survivors may be waived, each with its reason in waived.tsv
maximum_waived=2
# rows side by side; MUTANT_IDS="4 22" runs only those rows
jobs=${MUTANT_JOBS:-3}
[ "$jobs" -ge 1 ] || jobs=1
minimum_rows=30

if [ -z "${SIM_VERILATE:-}" ]; then
  echo "mutants: SIM_VERILATE is not set; run make mutants"
  exit 1
fi
for tool in make python3 yosys timeout ${SIM_VERILATE%% *}; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found"; exit 1; }
done
for file in "$table" "$proofs" "$waivers"; do
  [ -f "$file" ] || { echo "mutants: $file missing"; exit 1; }
done

# every line of the tables is a comment, the heading or a full row
bad=$(awk -F'\t' '!/^#/ && !/^id\t/ && !(NF == 8 && $1 ~ /^[0-9]+$/) {print NR}' "$table" | paste -sd, -)
bad_proofs=$(awk -F'\t' '!/^#/ && !(NF == 4 && $1 ~ /^[0-9]+$/) {print NR}' "$proofs" | paste -sd, -)
bad_waivers=$(awk -F'\t' '!/^#/ && !(NF == 2 && $1 ~ /^[0-9]+$/ && length($2) > 0) {print NR}' "$waivers" | paste -sd, -)
if [ -n "$bad$bad_proofs$bad_waivers" ]; then
  echo "mutants: lines that do not parse: mutants.tsv ${bad:-none}, equivalent.tsv ${bad_proofs:-none}, waived.tsv ${bad_waivers:-none}"
  exit 1
fi
waived_rows=$(awk -F'\t' '!/^#/' "$waivers" | wc -l)
if [ "$waived_rows" -gt "$maximum_waived" ]; then
  echo "mutants: waived.tsv lists $waived_rows rows, more than $maximum_waived"
  exit 1
fi
rows() {
  awk -F'\t' -v only="${MUTANT_IDS:-}" '
    !/^#/ && !/^id\t/ && (only == "" || index(" " only " ", " " $1 " ")) {print}
  ' "$table"
}
row_count=$(rows | wc -l)
if [ "$row_count" -eq 0 ]; then
  echo "mutants: no rows selected"
  exit 1
fi

begin=$(date +%s)
rm -rf "$work"
mkdir -p "$work/tree" "$work/bin" "$work/base" "$work/logs"
(cd "$repo" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$work/tree" && tar -xf -)

# the unit makefiles call verilator; here it is the simulator's build, and a failed build leaves
# a mark so that it is never taken for a kill
cat > "$work/bin/verilator" <<'EOF'
#!/usr/bin/env bash
$SIM_VERILATE "$@" && exit 0
touch "$MUTANT_MARK"
exit 1
EOF
chmod +x "$work/bin/verilator"
export PATH="$work/bin:$PATH" SIM_VERILATE

# make arguments of a row's test column, one per line
make_args() {
  python3 -c 'import shlex, sys; print("\n".join(shlex.split(sys.argv[1])))' "$1"
}

# run a test in a tree; prints the exit status and seconds
run_test() {
  local tree=$1 test=$2 limit=$3 log=$4
  local args start rc
  mapfile -t args < <(make_args "$test")
  start=$(date +%s)
  MUTANT_MARK="$tree/build-failed" timeout "$limit" \
    make -C "$tree" -s VERILATOR=verilator COVERAGE=0 JOBS=1 UNIT_JOBS=1 FPU_JOBS=1 "${args[@]}" > "$log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))"
}
export -f make_args run_test

# each test once on the unmutated tree, for its time and to show that it passes there
base() {
  local number=$1 test=$2
  local tree="$work/base/$number"
  cp -a "$work/tree" "$tree"
  local rc seconds
  read -r rc seconds < <(run_test "$tree" "$test" "${MUTANT_TIMEOUT:-900}" "$tree/test.out")
  printf '%s\t%s\t%s\n' "$test" "$rc" "$seconds" >> "$work/base.tsv"
}
export -f base
export work
: > "$work/base.tsv"
rows | cut -f8 | sort -u | awk '{printf "%d\t%s\n", NR, $0}' |
  while IFS=$'\t' read -r number test; do printf '%s\0%s\0' "$number" "$test"; done |
  xargs -0 -r -n 2 -P "$jobs" bash -c 'base "$@"' _

one() {
  local id=$1 unit=$2 file=$3 drawn=$4 old=$5 new=$6 test=$7 limit=$8
  local copy="$work/m$id"
  cp -a "$work/tree" "$copy"

  # the drawn line holds unless the file has changed; then the text must be unique
  local line
  line=$(OLD="$old" DRAWN="$drawn" python3 -c '
import os, sys
lines = open(sys.argv[1]).read().split("\n")
drawn = int(os.environ["DRAWN"]) - 1
if 0 <= drawn < len(lines) and lines[drawn].strip() == os.environ["OLD"]:
    print(drawn + 1)
else:
    hits = [n for n, text in enumerate(lines) if text.strip() == os.environ["OLD"]]
    print(hits[0] + 1 if len(hits) == 1 else -len(hits))
' "$copy/$file" 2>/dev/null || echo 0)
  if [ "$line" -le 0 ]; then
    printf '%s\tno result\t0\t%s: drawn text found %s times\n' "$id" "$file" "$((-line))"
    return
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

  local where="$unit $file:$line" rc seconds
  read -r rc seconds < <(run_test "$copy" "$test" "$limit" "$work/logs/m$id.out")
  if [ -e "$copy/build-failed" ]; then
    printf '%s\tno result\t%s\t%s: testbench does not build\n' "$id" "$seconds" "$where"
    return
  fi
  if [ "$rc" -eq 124 ]; then
    printf '%s\tno result\t%s\t%s: wall-clock time-out after %s s\n' "$id" "$seconds" "$where" "$limit"
    return
  fi
  if [ "$rc" -ne 0 ]; then
    printf '%s\tkilled\t%s\t%s: %s fails\n' "$id" "$seconds" "$where" "$test"
    rm -rf "$copy"
    return
  fi

  # a survivor listed as equivalent is proved so again on this copy
  local proof
  proof=$(awk -F'\t' -v id="$id" '$1 == id {print $2 "\t" $3}' "$proofs")
  if [ -z "$proof" ]; then
    printf '%s\t%s\t%s\t%s: survives %s\n' "$id" "$(survivor "$id")" "$seconds" "$where" "$test"
    return
  fi
  local top=${proof%%$'\t'*} files=${proof#*$'\t'} f side tree
  mkdir -p "$copy/equiv"
  {
    for side in gold gate; do
      tree="$work/tree"
      [ "$side" = gold ] || tree="$copy"
      printf 'read_slang'
      for f in $files; do printf ' %s' "$tree/$f"; done
      echo " --top $top --ignore-assertions"
      echo "hierarchy -top $top"
      echo "proc"
      echo "memory"
      echo "blackbox A:top %n"
      echo "opt_clean"
      echo "rename $top $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "design -copy-from gold A:blackbox"
    echo "equiv_make gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_struct"
    echo "equiv_simple -seq 2"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } > "$copy/equiv/m$id.ys"
  local start
  start=$(date +%s)
  # MUTANT_PROOF_TIMEOUT seconds per proof
  if (cd "$copy/equiv" && timeout "${MUTANT_PROOF_TIMEOUT:-3600}" yosys -q -l proof.log "m$id.ys" > /dev/null 2>&1); then
    printf '%s\tequivalent\t%s\t%s: survives %s, proved equal\n' "$id" "$((seconds + $(date +%s) - start))" "$where" "$test"
    rm -rf "$copy"
    return
  fi
  printf '%s\t%s\t%s\t%s: survives %s, equivalence proof fails\n' "$id" "$(survivor "$id")" \
    "$((seconds + $(date +%s) - start))" "$where" "$test"
}

# a survivor is live unless waived.tsv gives its reason
survivor() {
  if awk -F'\t' -v id="$1" '!/^#/ && $1 == id {found = 1} END {exit !found}' "$waivers"; then
    echo waived
  else
    echo live
  fi
}
export -f one survivor
export proofs waivers

# rows whose test is broken on the unmutated tree get no result; the longest tests start first,
# each with three times its time on the unmutated tree plus a minute (or MUTANT_TIMEOUT seconds)
results="$work/results.tsv"
: > "$results"
rows | awk -F'\t' -v limit="${MUTANT_TIMEOUT:-}" '
  FILENAME == ARGV[1] {rc[$1] = $2; seconds[$1] = $3; next}
  {
    if (!($8 in rc) || rc[$8] != 0) {
      printf "%s\tno result\t0\t%s %s: %s fails on the unmutated tree\n", $1, $2, $4, $8 > "/dev/stderr"
      next
    }
    printf "%d\t%s\t%d\n", seconds[$8], $0, (limit != "" ? limit : 3 * seconds[$8] + 60)
  }
' "$work/base.tsv" - 2>> "$results" | sort -s -t$'\t' -k1,1nr | cut -f2- |
  while IFS=$'\t' read -r id unit kind file line old new test limit; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test" "$limit"
  done | xargs -0 -r -n 8 -P "$jobs" bash -c 'one "$@" >> "'"$results"'"' _

sort -t$'\t' -k1,1n "$results" | awk -F'\t' '{printf "row %s %s in %s s, %s\n", $1, $2, $3, $4}'
count() { awk -F'\t' -v outcome="$1" '$2 == outcome' "$results" | wc -l; }
ids() { awk -F'\t' -v outcome="$1" '$2 == outcome {print $1}' "$results" | sort -n | paste -sd, -; }
printf 'mutants: %d rows, %d killed, %d equivalent, %d waived, %d live, %d no result, %d s with %d jobs\n' \
  "$row_count" "$(count killed)" "$(count equivalent)" "$(count waived)" "$(count live)" "$(count 'no result')" \
  "$(($(date +%s) - begin))" "$jobs"
[ -z "$(ids live)" ] || echo "mutants: live rows $(ids live)"
[ -z "$(ids waived)" ] || echo "mutants: waived rows $(ids waived), reasons in waived.tsv"
[ -z "$(ids 'no result')" ] || echo "mutants: rows without a result $(ids 'no result')"
awk -F'\t' '$2 != 0 {print "mutants: " $1 " fails on the unmutated tree"}' "$work/base.tsv"

[ "$(wc -l < "$results")" -eq "$row_count" ] || { echo "mutants: some rows left no result line"; exit 1; }
if [ -z "${MUTANT_IDS:-}" ] && [ "$row_count" -lt "$minimum_rows" ]; then
  echo "mutants: the table holds $row_count rows, fewer than $minimum_rows"
  exit 1
fi
[ "$(($(count killed) + $(count equivalent) + $(count waived)))" -eq "$row_count" ]
