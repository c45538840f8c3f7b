#!/usr/bin/env bash
# ============================================================================
# mutants.sh
# Runs each mutant of a block against its test on a copy
# ============================================================================

# Usage: mutants.sh BLOCK "TOP:FILE_LIST ..." [ID ...]

set -uo pipefail

[ "$#" -ge 2 ] || { echo "mutants.sh: usage: mutants.sh BLOCK \"TOP:FILE_LIST ...\" [ID ...]"; exit 1; }
block="$1"
tops="$2"
shift 2

script_dir="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$script_dir/../.." && pwd)"
table="$root/dv/$block/mutants/mutants.csv"
waivers="$root/dv/$block/mutants/waivers.csv"
work="$root/${BUILD:-build}/$block/mutants"
timeout_s="${MUTANT_TIMEOUT:-900}"
waiver_max=2

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
[ -f "$table" ] || { echo "mutants.sh: missing $table"; exit 1; }
mkdir -p "$work"

# One row a line, fields parted by tabs: id file line old new test
rows="$(python3 - "$table" "$@" <<'EOF'
import csv, sys
path, wanted = sys.argv[1], set(sys.argv[2:])
columns = ["id", "file", "line", "old", "new", "unit", "test", "class"]
with open(path, newline="") as handle:
    reader = csv.DictReader(handle)
    if reader.fieldnames != columns:
        sys.exit(f"mutants.sh: {path} does not have the columns {','.join(columns)}")
    found = set()
    for row in reader:
        if wanted and row["id"] not in wanted:
            continue
        found.add(row["id"])
        if any("\t" in row[key] for key in columns):
            sys.exit(f"mutants.sh: row {row['id']} holds a tab")
        print("\t".join(row[key] for key in ("id", "file", "line", "old", "new", "test")))
    missing = wanted - found
    if missing:
        sys.exit(f"mutants.sh: no rows {' '.join(sorted(missing))}")
EOF
)" || exit 1
[ -n "$rows" ] || { echo "mutants.sh: $table holds no mutants"; exit 1; }

waived_ids=""
if [ -f "$waivers" ]; then
  waived_ids="$(tail -n +2 "$waivers" | cut -d, -f1)"
  if [ "$(printf '%s\n' "$waived_ids" | grep -c .)" -gt "$waiver_max" ]; then
    echo "mutants.sh: more than $waiver_max waivers in $waivers"
    exit 1
  fi
fi

# ----------------------------------------------------------------------------
# Copies
# ----------------------------------------------------------------------------
# A copy holds its own rtl/ and links to the rest of the repository, so the
# Makefile, which takes its root from the folder it runs in, builds the copy
make_copy() {
  local copy="$1"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$copy/rtl"
  local entry
  for entry in "$root"/* "$root"/.[!.]*; do
    case "$(basename "$entry")" in
      rtl | build | .git) ;;
      *) ln -s "$entry" "$copy/$(basename "$entry")" ;;
    esac
  done
}

apply_mutant() {
  python3 - "$@" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

def code(text):
    return text.split("//", 1)[0].strip()

matches = [index for index, text in enumerate(lines) if code(text) == old]
if number - 1 < len(lines) and code(lines[number - 1]) == old:
    index = number - 1
elif len(matches) == 1:
    index = matches[0]
    print(f"moved from line {number} to {index + 1}", file=sys.stderr)
else:
    sys.exit(3)
text = lines[index]
lines[index] = text.replace(old, new, 1)
if lines[index] == text:
    sys.exit(3)
open(path, "w").write("\n".join(lines))
EOF
}

elaborates() {
  local copy="$1" entry top
  for entry in $tops; do
    top="${entry%%:*}"
    AKS_ROOT="$copy" slang --quiet --top "$top" -f "$copy/${entry#*:}" \
      > "$copy/elab_$top.log" 2>&1 || return 1
  done
}

run_test() {
  local copy="$1" test="$2" log="$3" status rc_file
  timeout --kill-after=30 "$timeout_s" make -C "$copy" --no-print-directory BUILD=build "$test" > "$log" 2>&1
  status=$?
  # A run that the runner stopped on its own wall-clock limit is no kill
  rc_file="$copy/build/$block/dv/run/${test#check-}.rc"
  if [ "$status" -ne 0 ] && [ -f "$rc_file" ] && [ "$(cat "$rc_file")" = 124 ]; then
    status=124
  fi
  return "$status"
}

# ----------------------------------------------------------------------------
# Baselines, once per test
# ----------------------------------------------------------------------------
jobs_max="${MUTANT_JOBS:-4}"

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
    wait -n
  done
}

declare -A baseline
base_copy="$work/baseline"
make_copy "$base_copy"
while IFS=$'\t' read -r id file line old new test; do
  [ -n "$test" ] || continue
  [ -n "${baseline[$test]:-}" ] && continue
  baseline[$test]=started
  throttle
  (
    if run_test "$base_copy" "$test" "$work/baseline_$test.log"; then
      echo pass > "$work/baseline_$test.verdict"
    else
      echo fail > "$work/baseline_$test.verdict"
    fi
  ) &
done <<< "$rows"
wait
for test in "${!baseline[@]}"; do
  baseline[$test]="$(cat "$work/baseline_$test.verdict" 2> /dev/null || echo fail)"
done

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutate() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6"
  local copy="$work/$id" verdict="" status
  if [ -z "$test" ]; then
    verdict=notest
  elif [ "${baseline[$test]}" != pass ]; then
    verdict=baseline
  else
    make_copy "$copy"
    if ! apply_mutant "$copy/$file" "$line" "$old" "$new" 2> "$copy/apply.log"; then
      verdict=gone
    fi
    if [ -z "$verdict" ] && ! elaborates "$copy"; then
      verdict=build
    fi
    # A failing test or the testbench's cycle watchdog kills a mutant, a build
    # error or the wall-clock limit does not
    if [ -z "$verdict" ]; then
      run_test "$copy" "$test" "$copy/test.log"
      status=$?
      if [ "$status" -eq 0 ]; then
        verdict=survived
      elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
        verdict=timeout
      else
        verdict=killed
      fi
    fi
  fi
  if [ "$verdict" = survived ] && printf '%s\n' "$waived_ids" | grep -qx "$id"; then
    verdict=waived
  fi
  echo "$verdict" > "$work/$id.verdict"
}

while IFS=$'\t' read -r id file line old new test; do
  rm -f "$work/$id.verdict"
  throttle
  mutate "$id" "$file" "$line" "$old" "$new" "$test" &
done <<< "$rows"
wait

results="$work/results.csv"
echo "id,file,line,test,verdict" > "$results"
failures=0
while IFS=$'\t' read -r id file line old new test; do
  verdict="$(cat "$work/$id.verdict" 2> /dev/null || echo crashed)"
  # Every other verdict counts against the run
  case "$verdict" in
    killed | waived) ;;
    *) failures=$((failures + 1)) ;;
  esac
  printf '%-4s %-9s %s:%s %s\n' "$id" "$verdict" "$file" "$line" "$test"
  echo "$id,$file,$line,$test,$verdict" >> "$results"
done <<< "$rows"

echo "mutants.sh: $failures mutants not killed; verdicts in $results"
[ "$failures" -eq 0 ]
