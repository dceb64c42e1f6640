#!/usr/bin/env bash
# Build and run the tracking engine debug bench
set -euo pipefail
cd "$(dirname "$0")/../../.."
out=${BUILD:-build}/track/tb
mkdir -p "$out"
echo "track: building debug bench in $out"
verilator --binary --timing --assert -O1 -CFLAGS -O1 -j 2 --build-jobs 2 -Wno-fatal -Wno-lint \
  -Wno-style -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND --top-module tb_track -Mdir "$out" \
  -f rtl/olt_ctx.f dv/unit/track/tb_track.sv -o tb_track > "$out/build.log" 2>&1 || {
  tail -40 "$out/build.log"
  exit 1
}
status=0
for run in directed stress; do
  args=("+verilator+seed+${SEED:-1}")
  [ "$run" = stress ] && args+=("+stress")
  echo "track: running the $run sequence"
  "$out/tb_track" "${args[@]}" > "$out/$run.log" 2>&1 || true
  grep -E "^track:|ERROR|%Error|passed" "$out/$run.log" | grep -v "checked" || true
  if grep -q "ERROR\|%Error" "$out/$run.log" || ! grep -q " passed, 0 failed$" "$out/$run.log"; then
    status=1
  fi
done
exit $status
