#!/usr/bin/env python3
"""Check sw/olt_regs.h against rtl/olt_pkg.sv and run its C layout check."""

import re
import subprocess
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
out = root / "build" / "platform"
out.mkdir(parents=True, exist_ok=True)

pkg = (root / "rtl" / "olt_pkg.sv").read_text()
header = (root / "sw" / "olt_regs.h").read_text()


def pkg_value(name):
    match = re.search(rf"localparam\s+[^=]*\b{name}\s*=\s*([^;]+);", pkg)
    if not match:
        raise SystemExit(f"FAIL: {name} not found in olt_pkg.sv")
    text = match.group(1).strip().replace("_", "")
    sized = re.fullmatch(r"\d+'h([0-9A-Fa-f]+)", text)
    if sized:
        return int(sized.group(1), 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    # Products and sums of other constants
    return eval(re.sub(r"[A-Za-z]\w*", lambda m: str(pkg_value(m.group(0))), text))


def header_value(name):
    match = re.search(rf"#define\s+{name}\s+\(?([0-9xXa-fA-F]+)u(?:\s*<<\s*(\d+)\))?", header)
    if not match:
        raise SystemExit(f"FAIL: {name} not found in olt_regs.h")
    value = int(match.group(1), 0)
    return value << int(match.group(2)) if match.group(2) else value


pairs = {
    "TimeBase": "OLT_TIME_BASE", "DmaBase": "OLT_DMA_BASE", "Dfe0Base": "OLT_DFE0_BASE",
    "Dfe1Base": "OLT_DFE1_BASE", "AcqBase": "OLT_ACQ_BASE", "CtxBase": "OLT_CTX_BASE",
    "LoopBase": "OLT_LOOP_BASE", "DescBase": "OLT_DESC_BASE", "DescStride": "OLT_DESC_STRIDE",
    "CodeRamBase": "OLT_CODE_RAM_BASE", "CodeWords": "OLT_CODE_WORDS",
    "SecondaryBase": "OLT_SECONDARY_BASE", "MaxCodeRate": "OLT_MAX_CODE_RATE",
    "FrameLatency": "OLT_FRAME_LATENCY", "CtrlLatency": "OLT_CTRL_LATENCY",
    "MeasRecordBytes": "OLT_MEAS_RECORD_BYTES", "DumpRecordBytes": "OLT_DUMP_RECORD_BYTES",
}
irq = {
    "IrqSlip": "OLT_IRQ_SLIP", "IrqLateStart": "OLT_IRQ_LATE_START",
    "IrqDumpRing": "OLT_IRQ_DUMP_RING", "IrqMeasRing": "OLT_IRQ_MEAS_RING",
    "IrqDumpError": "OLT_IRQ_DUMP_ERROR", "IrqMeasError": "OLT_IRQ_MEAS_ERROR",
    "IrqEpochDrop": "OLT_IRQ_EPOCH_DROP", "IrqAcqDone": "OLT_IRQ_ACQ_DONE",
    "IrqHandoffFail": "OLT_IRQ_HANDOFF_FAIL", "IrqHist0": "OLT_IRQ_HIST0",
    "IrqHist1": "OLT_IRQ_HIST1", "IrqTimeMark": "OLT_IRQ_TIME_MARK",
    "IrqDumpDrop": "OLT_IRQ_DUMP_DROP", "IrqRefused": "OLT_IRQ_REFUSED",
    "SrstTrack": "OLT_SRST_TRACK",
    "SrstAcq": "OLT_SRST_ACQ", "SrstDumpRing": "OLT_SRST_DUMP_RING",
    "SrstMeasRing": "OLT_SRST_MEAS_RING",
}

errors = 0
print("regs_h: constants against olt_pkg.sv")
for sv_name, c_name in pairs.items():
    if pkg_value(sv_name) != header_value(c_name):
        print(f"ERROR {c_name} = {header_value(c_name):#x}, olt_pkg {sv_name} = {pkg_value(sv_name):#x}")
        errors += 1
for sv_name, c_name in irq.items():
    if 1 << pkg_value(sv_name) != header_value(c_name):
        print(f"ERROR {c_name} is not bit {pkg_value(sv_name)}")
        errors += 1

print("regs_h: compiling the layout check")
binary = out / "regs_h_check"
subprocess.run(["cc", "-std=c11", "-Wall", "-Wextra", "-pedantic", "-Werror", "-O1",
                f"-I{root / 'sw'}", str(Path(__file__).with_name("regs_h_check.c")),
                "-o", str(binary)], check=True)
result = subprocess.run([str(binary)])
if errors or result.returncode:
    print(f"FAIL: regs_h, {errors} constant mismatches")
    sys.exit(1)
print("PASS: regs_h constants")
