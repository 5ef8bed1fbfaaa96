import collections
import dataclasses
import math

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from ncmodel.config import LEVELS, fmt_code

from .fixed import EqConfig

TAPS = 15
CENTRE = 7
HIST = TAPS - 2
ACC_ONE = float(1 << 22)
CAR_PHASES = 32
CAR_N_MAX = 7
TAP_READ = EqConfig().tap_read
TAP_WRITE = EqConfig().tap_write
FREQ_READ = EqConfig().freq_read
FREQ_WRITE = EqConfig().freq_write
MODES = ("cma", "rde", "dd")


@dataclasses.dataclass
class Settings:
    mode: str = "cma"
    fmt: str = "qam16"
    freeze: bool = False
    car_n: int = 5
    grid: float = 48.0
    r2: float = 30413.0
    mu_cma: int = 10
    mu_rde: int = 10
    mu_dd: int = 8
    leak: int = 0
    errsh_cma: int = 12
    errsh_rde: int = 12
    errsh_dd: int = 0
    favg: int = 4
    fhold: bool = False
    los_thr: float = 1024.0

    def mu(self):
        return {"cma": self.mu_cma, "rde": self.mu_rde, "dd": self.mu_dd}[self.mode]

    def errsh(self):
        return {"cma": self.errsh_cma, "rde": self.errsh_rde, "dd": self.errsh_dd}[self.mode]


def lane_ranges(lanes):
    adapt = min(lanes, 16)
    a0 = (lanes - adapt) // 2
    a1 = a0 + adapt - 1
    s0 = max(a0 - CAR_N_MAX, 0)
    s1 = min(a1 + CAR_N_MAX, lanes - 1)
    return a0, a1, s0, s1, lanes // 2


def ring_radii(fmt):
    levels = LEVELS[fmt_code(fmt)]
    odd = 2 * np.arange(levels) + 1
    return np.unique((odd[:, None] ** 2 + odd[None, :] ** 2).reshape(-1)).astype(float)


def slice_grid(w, fmt, grid):
    """Nearest grid point of every component, as the carrier search slices."""
    levels = LEVELS[fmt_code(fmt)]
    out = []
    for part in (w.real, w.imag):
        level = np.zeros(part.shape)
        for j in range(1, levels):
            level += np.abs(part) >= 2.0 * grid * j
        out.append(np.where(part < 0, -1.0, 1.0) * (2.0 * level + 1.0) * grid)
    return out[0] + 1j * out[1]


class FloatEq:
    """Floating-point equalizer with the lanes and loop delays of the block.

    Taps are held in accumulator units (the centre spike is 2^22), and
    every step keeps the scaling of the fixed-point datapath without its
    rounding and saturation.
    """

    def __init__(self, lanes=128, settings=None):
        self.lanes = lanes
        self.settings = settings or Settings()
        self.a0, self.a1, self.s0, self.s1, self.c = lane_ranges(lanes)
        self.pending = collections.deque()
        self.h = np.zeros((4, TAPS), dtype=complex)
        self.centre()
        self.history = np.zeros((2, HIST), dtype=complex)
        self.cycle = 0
        self.freq_pending = collections.deque()
        self.acc = np.zeros(2, dtype=complex)
        self.freq = np.zeros(2)

    def centre(self):
        self.h[:] = 0
        self.h[0, CENTRE] = ACC_ONE
        self.h[3, CENTRE] = ACC_ONE
        self.h_prev = self.h.copy()
        self.pending.clear()

    def _apply_due(self, cycle):
        while self.pending and self.pending[0][0] <= cycle + TAP_READ - 1:
            _, grad, mu, leak = self.pending.popleft()
            step = grad / 2.0**mu
            if leak:
                step = step + self.h_prev / 2.0**leak
            self.h_prev = self.h.copy()
            self.h = self.h - step
        while self.freq_pending and self.freq_pending[0][0] <= cycle + FREQ_READ - 1:
            _, total, favg = self.freq_pending.popleft()
            self.acc = self.acc + (total - self.acc) / 2.0**favg
            self.freq = np.where(np.abs(self.acc) > 0, np.angle(self.acc) / 4.0, 0.0)

    def _error(self, y, settings, pol):
        a0, a1, s0, s1, c = self.a0, self.a1, self.s0, self.s1, self.c
        ya = y[a0:a1 + 1]
        power = np.abs(ya) ** 2
        if settings.mode == "cma":
            return ya * (power - settings.r2) / 2.0**settings.errsh_cma
        if settings.mode == "rde":
            q = ring_radii(settings.fmt)
            edges = (q[:-1] + q[1:]) / 2.0 * settings.grid**2
            ring = np.searchsorted(edges, power, side="right")
            return ya * (power - q[ring] * settings.grid**2) / 2.0**settings.errsh_rde

        # carrier search over the derotated search lanes
        lanes = np.arange(s0, s1 + 1)
        ramp = (lanes - c) * self.freq[pol]
        v = y[s0:s1 + 1] * np.exp(-1j * ramp)
        test = np.arange(CAR_PHASES) * (math.pi / 2.0) / CAR_PHASES
        w = v[:, None] * np.exp(-1j * test)[None, :]
        point = slice_grid(w, settings.fmt, settings.grid)
        metric = np.abs(w - point) ** 2
        prefix = np.vstack([np.zeros(CAR_PHASES), np.cumsum(metric, axis=0)])
        n = settings.car_n
        index = np.arange(a0, a1 + 1) - s0
        lo = np.maximum(index - n, 0)
        hi = np.minimum(index + n, s1 - s0)
        best = np.argmin(prefix[hi + 1] - prefix[lo], axis=1)
        decision = point[index, best]
        phi = test[best] + ramp[index]
        target = decision * np.exp(1j * phi)
        return 16.0 * (ya - target) / 2.0**settings.errsh_dd

    def _freq_sum(self, y):
        ys = y[self.s0:self.s1 + 1]
        z = ys[1:] * np.conj(ys[:-1])
        return np.sum(z**4)

    def run(self, x, y, valid=None, settings=None):
        """Equalize beats of complex samples x, y (beats, 2*lanes).

        valid holds one flag per cycle, one beat per set flag, and is all
        high when None. Returns the outputs of both polarizations,
        (2, beats, lanes).
        """
        if settings is not None:
            self.settings = settings
        x = np.asarray(x, dtype=complex)
        y = np.asarray(y, dtype=complex)
        beats = x.shape[0]
        if valid is None:
            valid = np.ones(beats, dtype=bool)
        valid = np.asarray(valid, dtype=bool)
        if np.count_nonzero(valid) != beats:
            raise ValueError("one beat per valid cycle is needed")
        out = np.zeros((2, beats, self.lanes), dtype=complex)
        a0, a1 = self.a0, self.a1
        beat = 0
        for flag in valid:
            cycle = self.cycle
            self.cycle += 1
            if not flag:
                continue
            settings = self.settings
            self._apply_due(cycle)

            # filter
            ext = np.concatenate([self.history, np.stack([x[beat], y[beat]])], axis=1)
            self.history = ext[:, -HIST:]
            rows = sliding_window_view(ext, TAPS, axis=1)[:, ::2][:, :self.lanes, ::-1]
            taps = self.h / ACC_ONE
            out_x = rows[0] @ taps[0] + rows[1] @ taps[1]
            out_y = rows[0] @ taps[2] + rows[1] @ taps[3]
            out[0, beat] = out_x
            out[1, beat] = out_y

            # errors and frequency estimate
            err_x = self._error(out_x, settings, 0)
            err_y = self._error(out_y, settings, 1)
            if not settings.fhold:
                totals = np.array([self._freq_sum(out_x), self._freq_sum(out_y)])
                self.freq_pending.append((cycle + FREQ_WRITE, totals, settings.favg))

            # gradient and delayed update
            window = rows[:, a0:a1 + 1]
            power = np.sum(np.abs(window[:, :, 0]) ** 2 + np.abs(window[:, :, 1]) ** 2, axis=1)
            suspended = np.any(power < settings.los_thr)
            if not settings.freeze and not suspended:
                grad = np.empty((4, TAPS), dtype=complex)
                for a, err in enumerate((err_x, err_y)):
                    for b in range(2):
                        grad[2 * a + b] = (err @ np.conj(window[b]))
                self.pending.append((cycle + TAP_WRITE, grad, settings.mu(), settings.leak))
            beat += 1
        return out
