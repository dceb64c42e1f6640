#!/usr/bin/env python3
"""Front-end unit tests: drive the RTL testbench and compare with the reference model."""

import argparse
import math
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from dfe_model import DfeRegs  # noqa: E402

BAND_BASE = 0x300


class Case:
    """Command list for the testbench and the model's expected results."""

    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.seed = seed
        self.commands = []
        self.expected = []
        self.model = DfeRegs()
        self.time = 0
        self.tones = []
        self.dc = (0.0, 0.0)
        self.sigma = 1.5
        self.pulse_rate = 0.0
        self.pulse_left = 0
        self.sent = 0
        self.nearest = False

    def write(self, offset, data):
        self.commands.append(f"W {BAND_BASE + offset:x} {data:x}")
        self.expected.append(f"W {self.model.write(offset, data)}")

    def read(self, offset):
        self.commands.append(f"R {BAND_BASE + offset:x}")
        value, err = self.model.read(offset)
        self.expected.append(f"R {value:08x} {err}")

    def reset(self, cycles):
        self.commands.append(f"X {cycles}")
        self.model.reset()
        self.expected.append("X")

    def raw(self):
        z = complex(*self.dc)
        for amp, freq in self.tones:
            z += amp * complex(math.cos(2 * math.pi * freq * self.time / 40e6),
                               math.sin(2 * math.pi * freq * self.time / 40e6))
        z += complex(self.rng.gauss(0, self.sigma), self.rng.gauss(0, self.sigma))
        if self.pulse_left == 0 and self.rng.random() < self.pulse_rate:
            self.pulse_left = self.rng.randint(1, 20)
        if self.pulse_left:
            self.pulse_left -= 1
            z += complex(self.rng.choice([-9, 9]), self.rng.choice([-9, 9]))
        self.time += 1
        if self.nearest:
            z = complex(math.copysign(math.floor(abs(z.real) + 0.5), z.real),
                        math.copysign(math.floor(abs(z.imag) + 0.5), z.imag))
        return (max(-8, min(7, math.floor(z.real))), max(-8, min(7, math.floor(z.imag))))

    def sample(self, raw=None):
        raw = raw if raw is not None else self.raw()
        self.commands.append(f"S {raw[0]} {raw[1]}")
        out, done = self.model.dfe.step(raw)
        self.sent += 1
        if done:
            self.expected.append(f"H {self.sent}")
        self.expected.append(f"O {out[0]} {out[1]}")

    def timed_write(self, offset, data, late, chained=None):
        """Write whose ready cycle holds the next raw_valid, or one cycle after it when late.

        A chained write follows at once, while the sample is still in flight.
        """
        raw = self.raw()
        op = "U" if late else "T"
        command = f"{op} {BAND_BASE + offset:x} {data:x} {raw[0]} {raw[1]}"
        if late:
            in_flight = [n.enable for n in self.model.dfe.notch]
            out, done = self.model.dfe.step(raw)
            err = self.model.write(offset, data)
        else:
            err = self.model.write(offset, data)
            in_flight = [n.enable for n in self.model.dfe.notch]
            out, done = self.model.dfe.step(raw)
        self.sent += 1
        # The write responses come before the sample leaves the front end
        self.expected.append(f"W {err}")
        if chained is not None:
            next_offset, next_data = chained
            command += f" {BAND_BASE + next_offset:x} {next_data:x}"
            section = (next_offset - 0x20) >> 4
            if next_offset in (0x28, 0x38) and in_flight[section]:
                self.expected.append("W 1")
            else:
                self.expected.append(f"W {self.model.write(next_offset, next_data)}")
        self.commands.append(command)
        if done:
            self.expected.append(f"H {self.sent}")
        self.expected.append(f"O {out[0]} {out[1]}")

    def samples(self, count):
        for _ in range(count):
            self.sample()


def case_main_path(seed):
    case = Case("main_path", seed)
    case.dc = (1.3, -0.7)
    case.sigma = 2.0
    case.read(0x00)
    case.samples(400)
    case.read(0x04)
    case.read(0x08)
    for shift in (4, 10, 0, 24, 16):
        case.write(0x00, (shift << 8) | 1)
        case.samples(300)
        case.read(0x04)
        case.read(0x08)
    case.write(0x00, (25 << 8) | 1)
    case.write(0x00, 31 << 8)
    case.read(0x00)
    case.write(0x00, 0)
    case.samples(200)
    case.read(0x04)
    case.write(0x00, (12 << 8) | 1)
    for _ in range(6):
        t = sorted(case.rng.randint(0, 400) for _ in range(3))
        if case.rng.random() < 0.3:
            case.rng.shuffle(t)
        case.write(0x40, t[0] | (t[1] << 10) | (t[2] << 20))
        case.samples(200)
    case.write(0x40, 0)
    case.samples(50)
    case.write(0x40, 0x3FFFFFFF)
    case.samples(50)
    return case


def case_blanker(seed):
    case = Case("blanker", seed)
    case.pulse_rate = 0.01
    case.write(0x10, (600 << 16) | 1)
    case.write(0x14, 5)
    case.samples(2000)
    case.read(0x18)
    case.write(0x14, 0)
    case.samples(1000)
    case.read(0x18)
    case.write(0x14, 300)
    case.samples(1500)
    case.read(0x18)
    case.write(0x10, 600 << 16)
    case.samples(500)
    case.read(0x18)
    # Blank every sample with the notches running
    case.tones = [(3.0, 2.3e6)]
    case.write(0x20, (5 << 8) | 3)
    case.write(0x10, 1)
    case.samples(600)
    case.read(0x18)
    case.read(0x28)
    case.write(0x10, (0xFFF << 16) | 1)
    case.write(0x14, 0)
    case.samples(300)
    for _ in range(4):
        case.write(0x10, (case.rng.randint(100, 1200) << 16) | 1)
        case.write(0x14, case.rng.randint(0, 40))
        case.samples(500)
        case.read(0x18)
    return case


def case_histogram(seed):
    case = Case("histogram", seed)
    case.sigma = 2.5
    case.dc = (0.4, -0.3)
    case.read(0x54)
    case.write(0x50, 1)
    for window in range(2):
        case.samples(40000)
        case.read(0x54)
        for b in range(8):
            case.read(0x60 + 4 * b)
    case.samples(12345)
    case.write(0x50, 0)
    case.samples(10)
    case.write(0x50, 1)
    case.sigma = 6.0
    case.samples(40000)
    case.read(0x54)
    for b in range(8):
        case.read(0x60 + 4 * b)
    case.write(0x64, 0)
    case.write(0x54, 0)
    return case


def case_notch(seed):
    case = Case("notch", seed)
    case.tones = [(3.0, 2.3e6), (2.0, -4.1e6)]
    case.sigma = 1.0
    case.pulse_rate = 0.002
    case.write(0x10, (900 << 16) | 1)
    case.write(0x14, 3)
    case.write(0x38, (-4000000 * (1 << 24) // 40000000) & 0xFFFFFF)
    case.write(0x24, 128)
    case.write(0x34, 128)
    case.write(0x20, (5 << 8) | 3)
    case.write(0x30, (6 << 8) | 3)
    case.write(0x28, 0x123456)
    for block in range(20):
        case.samples(1000)
        for offset in (0x28, 0x2C, 0x38, 0x3C):
            case.read(offset)
    case.write(0x30, (4 << 8) | 2)
    case.samples(20)
    case.write(0x38, 0xF00000)
    case.read(0x38)
    case.samples(5)
    case.write(0x30, (8 << 8) | 1)
    case.samples(200)
    case.write(0x30, (2 << 8) | 3)
    case.write(0x34, 4000)
    case.samples(2000)
    for offset in (0x28, 0x2C, 0x38, 0x3C):
        case.read(offset)

    # Section 1 alone adapts on its own output while section 0 passes its input
    case.write(0x20, (5 << 8) | 2)
    case.write(0x30, (5 << 8) | 3)
    case.write(0x34, 128)
    case.samples(3000)
    for offset in (0x28, 0x2C, 0x38, 0x3C):
        case.read(offset)
    return case


def case_registers(seed):
    case = Case("registers", seed)
    offsets = list(range(0, 0x100, 4))
    for offset in offsets:
        case.read(offset)
    for offset in offsets:
        case.write(offset, case.rng.getrandbits(32))
    for offset in offsets:
        case.read(offset)
    for rho in (0, 1, 8, 9, 15):
        case.write(0x20, rho << 8)
        case.write(0x30, (rho << 8) | 1)
    case.write(0x20, (5 << 8) | 1)
    case.samples(3)
    case.write(0x28, 0x1000)
    case.write(0x20, 5 << 8)
    case.write(0x28, 0x1000)
    case.read(0x28)
    case.samples(3)
    case.read(0x2C)
    case.read(0x3C)
    # Decode the low 8 bits only, whatever the band base
    case.commands.append("R 404")
    value, err = case.model.read(0x04)
    case.expected.append(f"R {value:08x} {err}")
    return case


def case_reset(seed):
    case = Case("reset", seed)
    case.tones = [(2.5, 1.1e6)]
    case.pulse_rate = 0.005
    case.write(0x20, (5 << 8) | 3)
    case.write(0x10, (800 << 16) | 1)
    case.write(0x14, 2)
    case.write(0x50, 1)
    case.samples(1500)
    case.reset(3)
    case.read(0x28)
    case.read(0x00)
    case.samples(50)
    case.write(0x20, (5 << 8) | 3)
    case.samples(500)
    case.read(0x28)
    case.reset(1)
    case.write(0x40, 0x12345)
    case.samples(100)
    case.read(0x40)
    return case


def case_timing(seed):
    case = Case("timing", seed)
    case.tones = [(3.0, -1.7e6)]
    case.sigma = 1.2
    case.samples(100)
    for _ in range(60):
        late = case.rng.random() < 0.5
        choice = case.rng.randrange(6)
        if choice == 0:
            case.timed_write(0x00, (case.rng.choice([0, 3, 16, 24]) << 8) | case.rng.randint(0, 1),
                             late)
        elif choice == 1:
            case.timed_write(0x10, (case.rng.randint(0, 700) << 16) | case.rng.randint(0, 1), late)
        elif choice == 2:
            case.timed_write(0x20, (case.rng.randint(1, 8) << 8) | case.rng.randint(0, 3), late)
        elif choice == 3:
            case.timed_write(0x40, case.rng.getrandbits(30) & 0x0FF3FCFF, late)
        elif choice == 4:
            case.timed_write(0x50, case.rng.randint(0, 1), late)
        else:
            case.timed_write(0x24, case.rng.randint(0, 2000), late)
        case.samples(case.rng.randint(0, 3))
    case.read(0x28)
    case.read(0x18)
    # Phase writes while the last enabled sample is still in flight
    for section in range(2):
        base = 0x20 + 0x10 * section
        for late in (True, False):
            case.write(base, (5 << 8) | 3)
            case.samples(2)
            case.timed_write(base, 5 << 8, late, chained=(base + 0x8, 0x0ABCDE))
            case.read(base + 0x8)
            case.samples(2)
            case.write(base + 0x8, 0x054321)
            case.read(base + 0x8)
    return case


CASES = {
    "main_path": case_main_path,
    "blanker": case_blanker,
    "histogram": case_histogram,
    "notch": case_notch,
    "registers": case_registers,
    "reset": case_reset,
    "timing": case_timing,
}


def run_case(case, simulator, build):
    commands = os.path.join(build, f"{case.name}.cmd")
    results = os.path.join(build, f"{case.name}.out")
    with open(commands, "w") as handle:
        handle.write("\n".join(case.commands) + "\n")
    proc = subprocess.run(
        [simulator, commands, results, "+verilator+rand+reset+2", f"+verilator+seed+{case.seed}"],
        capture_output=True, text=True, timeout=600)
    if proc.returncode != 0:
        print((proc.stdout + proc.stderr).strip())
        print(f"  {case.name}: FAIL (testbench exit {proc.returncode})")
        return False
    if proc.stderr.strip() or proc.stdout.strip():
        print((proc.stdout + proc.stderr).strip())
        print(f"  {case.name}: FAIL (assertion or warning output)")
        return False
    with open(results) as handle:
        got = [line.strip() for line in handle if line.strip()]
    expected = case.expected
    for index, (g, e) in enumerate(zip(got, expected)):
        if g != e:
            print(f"  {case.name}: FAIL at result {index}: got '{g}', expected '{e}'")
            return False
    if len(got) != len(expected):
        print(f"  {case.name}: FAIL, {len(got)} results, expected {len(expected)}")
        return False
    samples = sum(1 for e in expected if e.startswith("O"))
    accesses = sum(1 for e in expected if e[0] in "RW")
    print(f"  {case.name}: PASS ({samples} samples, {accesses} register accesses)")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", action="append")
    args = parser.parse_args()
    names = args.case or list(CASES)
    failed = []
    for name in names:
        print(f"dfe_test: {name} seed {args.seed}")
        case = CASES[name](args.seed)
        if not run_case(case, args.sim, args.build):
            failed.append(name)
    if failed:
        print(f"dfe_test: FAILED {' '.join(failed)}")
        sys.exit(1)
    print(f"dfe_test: all {len(names)} cases passed")


if __name__ == "__main__":
    main()
