#!/bin/sh
# ============================================================================
# summary.sh
# Result table of the proofs and assertion runs
# ============================================================================
# Usage: summary.sh OUT "TASKS" "SEEDS"
out=$1
tasks=$2
seeds=$3
failed=0

printf '%-14s %-10s %8s\n' "Proof" "Status" "Seconds"
for task in $tasks; do
  status=$(cat "$out/task-$task.rc" 2>/dev/null || echo MISSING)
  seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$out/task-$task.log" 2>/dev/null | tail -1)
  printf '%-14s %-10s %8s\n' "$task" "$status" "${seconds:--}"
  if [ "$status" != PASS ]; then
    failed=1
    grep -E 'failed assertion|ERROR|Unreached cover|timeout' "$out/task-$task.log" 2>/dev/null | head -5
  fi
done

printf '\n%-14s %-10s\n' "Assertions" "Status"
for seed in $seeds; do
  rc=$(cat "$out/sva-$seed.rc" 2>/dev/null || echo missing)
  if [ "$rc" = 0 ] && grep -q '^[0-9]* cycles, [0-9]* resets' "$out/sva-$seed.log"; then
    status=PASS
  else
    status=FAIL
    failed=1
  fi
  printf '%-14s %-10s\n' "seed $seed" "$status"
  [ "$status" = PASS ] || grep -E 'ERROR|error' "$out/sva-$seed.log" | head -5
done

if [ "$failed" != 0 ]; then
  echo "formal FAILED"
  exit 1
fi
echo "formal PASSED"
