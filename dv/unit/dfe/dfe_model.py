"""Front-end reference model, written from the Front end section of the interface specification."""

import math

SAMPLE_MAX = 2047
HIST_WINDOW = 40000


def sine_table():
    return [round(32767 * math.sin(2 * math.pi * k / 1024)) for k in range(1025)]


TABLE = sine_table()


def sat(value, limit):
    return max(-limit, min(limit, value))


def sine(theta):
    k = (theta >> 10) & 0x3FF
    f = theta & 0x3FF
    low = TABLE[k]
    high = TABLE[k + 1]
    return low + (((high - low) * f + 512) >> 10)


def coefficient(phase):
    theta = (phase >> 4) & 0xFFFFF
    return sine((theta + (1 << 18)) & 0xFFFFF), sine(theta)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Notch:
    def __init__(self):
        self.enable = False
        self.adapt = False
        self.rho_shift = 5
        self.step = 64
        self.phase = 0
        self.coef = coefficient(0)
        self.w = (0, 0)

    def filter(self, x):
        self.x = x
        if not self.enable:
            self.y = x
            return x
        c, s = self.coef
        wr, wi = self.w
        self.k = ((c * wr - s * wi + (1 << 17)) >> 18, (c * wi + s * wr + (1 << 17)) >> 18)
        self.y = (sat(x[0] + self.k[0], SAMPLE_MAX), sat(x[1] + self.k[1], SAMPLE_MAX))
        return self.y

    def update(self, e, blanked):
        """Adapt on the cascade output e, then form the state and the next coefficient."""
        phase_in = self.phase
        if not self.enable:
            self.w = (0, 0)
        else:
            if self.adapt and not blanked:
                g = e[1] * self.k[0] - e[0] * self.k[1]
                if g > 0:
                    self.phase = (self.phase - self.step) & 0xFFFFFF
                elif g < 0:
                    self.phase = (self.phase + self.step) & 0xFFFFFF
            r = self.rho_shift
            self.w = tuple(
                8 * yv - ((8 * yv) >> r) - 8 * xv for yv, xv in zip(self.y, self.x))
        self.coef = coefficient(phase_in)


class Dfe:
    def __init__(self):
        self.dc_enable = True
        self.dc_shift = 16
        self.dc = [0, 0]
        self.blank_enable = False
        self.blank_thresh = 0xFFF
        self.holdoff = 0
        self.holdoff_count = 0
        self.blank_count = 0
        self.notch = [Notch(), Notch()]
        self.thresh = [32, 96, 160]
        self.hist_enable = False
        self.hist_live = [[0] * 8, [0] * 8]
        self.hist_snap = [[0] * 8, [0] * 8]
        self.hist_window = 0
        self.hist_seq = 0

    def histogram(self, raw):
        if not self.hist_enable:
            self.hist_live = [[0] * 8, [0] * 8]
            self.hist_window = 0
            return False
        for comp in range(2):
            v = raw[comp]
            self.hist_live[comp][v if v >= 0 else -1 - v] += 1
        self.hist_window += 1
        if self.hist_window == HIST_WINDOW:
            self.hist_snap = [list(b) for b in self.hist_live]
            self.hist_live = [[0] * 8, [0] * 8]
            self.hist_window = 0
            self.hist_seq = (self.hist_seq + 1) & 0xFFFFFFFF
            return True
        return False

    def dc_removal(self, raw):
        out = []
        for comp in range(2):
            if not self.dc_enable:
                self.dc[comp] = 0
                out.append(raw[comp] * 64)
                continue
            diff = raw[comp] * (1 << 24) - self.dc[comp]
            out.append((diff + (1 << 17)) >> 18)
            self.dc[comp] += diff >> self.dc_shift
        return out

    def blanker(self, x):
        if not self.blank_enable:
            self.holdoff_count = 0
            return False
        over = abs(x[0]) + abs(x[1]) >= self.blank_thresh
        if over:
            self.holdoff_count = self.holdoff
            blanked = True
        elif self.holdoff_count > 0:
            self.holdoff_count -= 1
            blanked = True
        else:
            blanked = False
        if blanked:
            self.blank_count = (self.blank_count + 1) & 0xFFFFFFFF
        return blanked

    def requantize(self, v):
        out = []
        for comp in v:
            mag = sum(1 for t in self.thresh if abs(comp) >= t)
            out.append(-mag if comp < 0 else mag)
        return out

    def step(self, raw):
        """Process one raw sample (I, Q) in -8..7; return ((I, Q), hist_done)."""
        done = self.histogram(raw)
        x = self.dc_removal(raw)
        blanked = self.blanker(x)
        if blanked:
            x = [0, 0]
        y = tuple(x)
        for notch in self.notch:
            y = notch.filter(y)
        for notch in self.notch:
            notch.update(y, blanked)
        out = [0, 0] if blanked else self.requantize(y)
        return tuple(out), done


class DfeRegs:
    """Register view of one front end; offsets are the low 8 bits of the address."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.dfe = Dfe()

    def _notch(self, offset):
        if 0x20 <= offset < 0x40:
            return self.dfe.notch[(offset - 0x20) >> 4], offset & 0xF
        return None, None

    def read(self, addr):
        d = self.dfe
        offset = addr & 0xFC
        notch, sub = self._notch(offset)
        if offset == 0x00:
            return (d.dc_shift << 8) | int(d.dc_enable), 0
        if offset in (0x04, 0x08):
            return d.dc[(offset >> 2) - 1] & 0xFFFFFFFF, 0
        if offset == 0x10:
            return (d.blank_thresh << 16) | int(d.blank_enable), 0
        if offset == 0x14:
            return d.holdoff, 0
        if offset == 0x18:
            return d.blank_count, 0
        if notch is not None:
            if sub == 0x0:
                return (notch.rho_shift << 8) | (int(notch.adapt) << 1) | int(notch.enable), 0
            if sub == 0x4:
                return notch.step, 0
            if sub == 0x8:
                return notch.phase, 0
            c, s = notch.coef
            return ((s & 0xFFFF) << 16) | (c & 0xFFFF), 0
        if offset == 0x40:
            t = d.thresh
            return t[0] | (t[1] << 10) | (t[2] << 20), 0
        if offset == 0x50:
            return int(d.hist_enable), 0
        if offset == 0x54:
            return d.hist_seq, 0
        if 0x60 <= offset < 0x80:
            b = (offset - 0x60) >> 2
            return d.hist_snap[0][b] | (d.hist_snap[1][b] << 16), 0
        return 0, 1

    def write(self, addr, data):
        d = self.dfe
        offset = addr & 0xFC
        notch, sub = self._notch(offset)
        if offset == 0x00:
            shift = (data >> 8) & 0x1F
            if shift > 24:
                return 1
            d.dc_enable = bool(data & 1)
            d.dc_shift = shift
            return 0
        if offset == 0x10:
            d.blank_enable = bool(data & 1)
            d.blank_thresh = (data >> 16) & 0xFFF
            return 0
        if offset == 0x14:
            d.holdoff = data & 0xFFFF
            return 0
        if notch is not None:
            if sub == 0x0:
                rho = (data >> 8) & 0xF
                if rho < 1 or rho > 8:
                    return 1
                notch.enable = bool(data & 1)
                notch.adapt = bool(data & 2)
                notch.rho_shift = rho
                return 0
            if sub == 0x4:
                notch.step = data & 0xFFFF
                return 0
            if sub == 0x8:
                if notch.enable:
                    return 1
                notch.phase = data & 0xFFFFFF
                return 0
            return 1
        if offset == 0x40:
            d.thresh = [data & 0x3FF, (data >> 10) & 0x3FF, (data >> 20) & 0x3FF]
            return 0
        if offset == 0x50:
            d.hist_enable = bool(data & 1)
            return 0
        return 1
