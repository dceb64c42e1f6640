#!/bin/bash
# Build and run the register file, time base and code SRAM testbench
set -euo pipefail
cd "$(dirname "$0")/../../.."
out=build/platform/tb
mkdir -p "$out"
echo "platform tb: building"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j 2 \
  --Mdir "$out" -o olt_platform_tb --top-module olt_platform_tb \
  -f rtl/olt_regs.f rtl/time/olt_time_pkg.sv rtl/time/olt_time_seq.sv rtl/time/olt_pps.sv \
  rtl/time/olt_time_mark.sv rtl/time/olt_time.sv rtl/codemem/olt_code_arbiter.sv \
  rtl/codemem/olt_codemem.sv dv/unit/platform/olt_platform_tb.sv > "$out/build.log" 2>&1 ||
  { tail -40 "$out/build.log"; exit 1; }
if [[ -n ${PLATFORM_BUILD_ONLY:-} ]]; then exit 0; fi
echo "platform tb: running"
"$out/olt_platform_tb" | tee "$out/run.log"
grep -q "^PASS" "$out/run.log"
