#!/usr/bin/env bash
# Runs scheduler jobs against a copy of bzf_sched_admit under build/ whose leaver keeps its
# level for one more update (a deliberate test bug, never a switch of the product).
# Usage: formal/late_clear.sh JOB...   (logs in build/formal/late_clear/<job>.log)
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/formal/late_clear
mkdir -p "$out/rtl/sched" "$out/rtl/include"
cp "$root/rtl/include/bzf_assert.svh" "$out/rtl/include/"

# The clear of a leaver lands one update late. The apply cycle sees the clear of its select as
# cleared_q, because clear itself is zero there.
sed 's/^      level_d\[c\] = '"'"'0;$/      level_d[c] = cleared_q[c] ? level_q[c] : '"'"'0;/' \
  "$root/rtl/sched/bzf_sched_admit.sv" > "$out/rtl/sched/bzf_sched_admit.sv"
if cmp -s "$root/rtl/sched/bzf_sched_admit.sv" "$out/rtl/sched/bzf_sched_admit.sv"; then
  echo "late_clear: the line of the clear was not found" >&2
  exit 1
fi

for job in "$@"; do
  sed -e "s|^rtl/sched/bzf_sched_admit.sv .*|rtl/sched/bzf_sched_admit.sv $out/rtl/sched/bzf_sched_admit.sv|" \
      -e "s|^rtl/include/bzf_assert.svh .*|rtl/include/bzf_assert.svh $out/rtl/include/bzf_assert.svh|" \
      "$root/formal/$job.sby" > "$out/$job.sby"
  for name in bzf_fv_admit.sv bzf_fv_reset.sv; do
    sed -i "s|^formal/$name $name|formal/$name $root/formal/$name|" "$out/$job.sby"
  done
  (cd "$out" && timeout 1200 sby -f -d "$out/$job" "$job.sby" > "$out/$job.log" 2>&1 || true)
  echo "$job: $(grep -h -m1 'DONE' "$out/$job.log") $(grep -h -m1 -E 'failed assertion|Assert failed' "$out/$job.log")"
done
