import os
from collections import deque

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from eqmodel import fixed
from eqmodel.fixed import EqConfig, Geometry
from eqmodel.regs import Bank, pack_banks

LANES = int(os.environ.get("EQ_LANES", "8"))
SYM_W = 9
ERR_W = 12
FREQ_W = 16
EPM_W = 28
CONFIG = EqConfig()
GEOMETRY = Geometry.of(LANES)
ADAPT = GEOMETRY.adapt_lanes

# cycles after the filter output
LAT_ERR = 27
FREQ_WRITE = CONFIG.freq_write - CONFIG.freq_read
BANK_LEAD = 7
BANK_TAIL = CONFIG.tap_write - CONFIG.freq_read
EPM_LATENCY = CONFIG.epm_write - CONFIG.freq_read
# other update latencies are tracked too, so that a mismatch names the one the unit has
EPM_CANDIDATES = list(range(LAT_ERR - 4, LAT_ERR + 8))


def pack(values, width):
    mask = (1 << width) - 1
    word = 0
    for value in reversed(list(values)):
        word = (word << width) | (int(value) & mask)
    return word


def unpack(word, width, count):
    word = int(word)
    mask = (1 << width) - 1
    out = np.array([(word >> (width * i)) & mask for i in range(count)], dtype=np.int64)
    return np.where(out >> (width - 1), out - (1 << width), out)


class Harness:
    """Drives on the falling edge and checks every registered output after the rising edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.banks = [Bank(), Bank()]
        self.cycle = 0
        self.failures = []
        self.checked_beats = 0
        self.checked_cycles = 0
        self.reset_state()
        self.epm_alive = set(EPM_CANDIDATES)
        self.last_use = [-1000, -1000]
        self.bank_changed = [-1000, -1000]
        self.phase = 0.0
        self.wrong = [0, 0]
        self.decided = 0

    def reset_state(self):
        self.freq = [0, 0]
        self.freq_acc = [(0, 0), (0, 0)]
        self.freq_updates = deque()
        self.expected = deque()
        self.epm = {cand: [0, 0] for cand in EPM_CANDIDATES}
        self.epm_updates = deque()

    def fail(self, text):
        if len(self.failures) < 50:
            self.dut._log.error(text)
        self.failures.append(text)

    async def start(self):
        dut = self.dut
        Clock(dut.i_clk, 2, unit="ns").start()
        await self.idle_inputs(reset=True)
        for _ in range(3):
            await self.step(reset=True)

    async def idle_inputs(self, reset=False):
        dut = self.dut
        dut.i_rst_n.value = 0 if reset else 1
        dut.i_valid.value = 0
        dut.i_bank.value = 0
        dut.i_freq_wr.value = 0
        dut.i_freq_wr_data.value = 0
        dut.i_epm_clear.value = 0
        dut.i_banks.value = pack_banks(*self.banks)

    def usable(self, tag):
        """A bank tag may carry a beat when its bank has been stable long enough."""
        return self.cycle - self.bank_changed[tag] > BANK_LEAD

    def change_bank(self, tag, bank):
        if self.cycle - self.last_use[tag] <= BANK_TAIL:
            raise RuntimeError("bank changed while in use")
        self.banks[tag] = bank
        self.bank_changed[tag] = self.cycle

    async def step(self, beat=None, tag=0, freq_wr=0, freq_data=0, epm_clear=False, reset=False):
        """One clock. beat is (y_x_i, y_x_q, y_y_i, y_y_q) or None for a gap."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0 if reset else 1
        dut.i_banks.value = pack_banks(*self.banks)
        dut.i_freq_wr.value = freq_wr
        dut.i_freq_wr_data.value = freq_data & 0xFFFF
        dut.i_epm_clear.value = int(epm_clear)
        if beat is None:
            dut.i_valid.value = 0
            dut.i_bank.value = int(self.rng.integers(0, 2))
            junk = self.rng.integers(-256, 256, (4, LANES))
            for name, values in zip(("i_x_sym_i", "i_x_sym_q", "i_y_sym_i", "i_y_sym_q"), junk):
                getattr(dut, name).value = pack(values, SYM_W)
        else:
            dut.i_valid.value = 1
            dut.i_bank.value = tag
            for name, values in zip(("i_x_sym_i", "i_x_sym_q", "i_y_sym_i", "i_y_sym_q"), beat):
                getattr(dut, name).value = pack(values, SYM_W)
        await RisingEdge(dut.i_clk)
        now = self.cycle
        if reset:
            self.reset_state()
        else:
            if beat is not None:
                self.model_beat(now, beat, tag)
            self.model_end_of_cycle(now, freq_wr, freq_data, epm_clear)
        self.cycle += 1
        await ReadOnly()
        self.check(reset)

    def model_beat(self, now, beat, tag):
        bank = self.banks[tag]
        self.last_use[tag] = now
        y_x, y_y = (beat[0], beat[1]), (beat[2], beat[3])
        result = fixed.error_beat(y_x, y_y, bank, tuple(self.freq), LANES, CONFIG)
        self.expected.append((now + LAT_ERR, tag, result))
        if bank.mode == 2:
            self.decided += 1
        if not bank.fhold:
            values = []
            for pol, (sym_i, sym_q) in enumerate((y_x, y_y)):
                acc_re, acc_im = self.freq_acc[pol]
                acc_re, acc_im, freq = fixed.freq_update(acc_re, acc_im, sym_i, sym_q,
                                                         bank.favg, bank.zsh, GEOMETRY, CONFIG)
                self.freq_acc[pol] = (acc_re, acc_im)
                values.append(freq)
            self.freq_updates.append((now + FREQ_WRITE, values))
        power = ((result.err_i ** 2 + result.err_q ** 2).sum(axis=1) >> (ADAPT.bit_length() - 1))
        self.epm_updates.append((now, power.tolist()))

    def model_end_of_cycle(self, now, freq_wr, freq_data, epm_clear):
        while self.freq_updates and self.freq_updates[0][0] <= now:
            self.freq = list(self.freq_updates.popleft()[1])
        for pol in range(2):
            if freq_wr >> pol & 1:
                self.freq[pol] = fixed.signed(freq_data, FREQ_W)

        for lat in EPM_CANDIDATES:
            epm = self.epm[lat]
            for entry, power in self.epm_updates:
                if entry + lat == now:
                    for pol in range(2):
                        epm[pol] += (power[pol] - epm[pol]) >> 8
            if epm_clear:
                epm[:] = [0, 0]
        oldest = max(EPM_CANDIDATES)
        while self.epm_updates and self.epm_updates[0][0] + oldest < now:
            self.epm_updates.popleft()

    def read(self, name, width, count):
        try:
            return unpack(getattr(self.dut, name).value.to_unsigned(), width, count)
        except ValueError:
            self.fail(f"cycle {self.cycle}: {name} is not known")
            return None

    def check(self, reset):
        dut = self.dut
        now = self.cycle
        self.checked_cycles += 1
        try:
            valid = int(dut.o_valid.value)
        except ValueError:
            self.fail(f"cycle {now}: o_valid is not known")
            return
        due = bool(self.expected) and self.expected[0][0] == now
        if reset and valid:
            self.fail(f"cycle {now}: o_valid high after a reset edge")
        elif not reset and valid != due:
            self.fail(f"cycle {now}: o_valid {valid}, expected {int(due)}")
        if due and not reset:
            _, tag, result = self.expected.popleft()
            self.check_errors(now, tag, result)

        freq = self.read("o_freq", FREQ_W, 2)
        if freq is not None and list(freq) != self.freq:
            self.fail(f"cycle {now}: o_freq {list(freq)}, expected {self.freq}")
        epm = self.read("o_epm", EPM_W, 2)
        if epm is not None:
            epm = [int(v) & ((1 << EPM_W) - 1) for v in epm]
            if epm != self.epm[EPM_LATENCY] and EPM_LATENCY in self.epm_alive:
                self.fail(f"cycle {now}: o_epm {epm}, expected {self.epm[EPM_LATENCY]}")
            self.epm_alive = {c for c in self.epm_alive if self.epm[c] == epm}

    def check_errors(self, now, tag, result):
        dut = self.dut
        try:
            bank = int(dut.o_bank.value)
        except ValueError:
            bank = None
        if bank != tag:
            self.fail(f"cycle {now}: o_bank {bank}, expected {tag}")
        seen = [self.read(n, ERR_W, ADAPT) for n in ("o_err_x_i", "o_err_x_q", "o_err_y_i", "o_err_y_q")]
        want = [result.err_i[0], result.err_q[0], result.err_i[1], result.err_q[1]]
        names = ("x_i", "x_q", "y_i", "y_q")
        for name, s, w in zip(names, seen, want):
            if s is not None and not np.array_equal(s, w):
                lane = int(np.argmax(s != w))
                self.fail(f"cycle {now}: err_{name} lane {lane} is {s[lane]}, expected {w[lane]} "
                          f"(bank {self.banks[tag]}, seen {list(s)}, expected {list(w)})")
        self.checked_beats += 1

    async def drain(self):
        for _ in range(LAT_ERR + 4):
            await self.step()
        if self.expected:
            self.fail(f"{len(self.expected)} beats never left")

    def finish(self):
        log = self.dut._log
        log.info(f"{self.checked_beats} beats and {self.checked_cycles} cycles checked")
        log.info(f"error power monitor latencies that match: {sorted(self.epm_alive)}")
        assert self.checked_beats > 0, "no beat was checked"
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"


# stimulus

LEVELS = (1, 2, 4, 8)


def constellation(rng, fmt, grid, count):
    half = LEVELS[fmt]
    return (2 * rng.integers(-half, half, count) + 1) + 1j * (2 * rng.integers(-half, half, count) + 1)


def clip9(values):
    return np.clip(np.round(values), -256, 255).astype(np.int64)


class Source:
    """Filter outputs of one polarization pair: a rotated constellation, noise or corner values."""

    def __init__(self, rng):
        self.rng = rng
        self.phase = [0.0, 0.0]
        self.step = 0.0

    def beat(self, bank, kind, noise=2.0):
        rng = self.rng
        if kind == "uniform":
            return list(rng.integers(-256, 256, (4, LANES)))
        if kind == "corner":
            choices = np.array([-256, 255, 0, -1, 1, -255, 254])
            values = list(rng.choice(choices, (4, LANES)))
            if rng.random() < 0.5:
                values = [np.full(LANES, -256)] * 4
            return values
        out = []
        for pol in range(2):
            grid = max(bank.grid, 1)
            sym = constellation(rng, bank.fmt, grid, LANES) * grid
            turn = self.phase[pol] + 2 * np.pi * self.step * np.arange(LANES)
            y = sym * np.exp(1j * turn) + noise * (rng.standard_normal(LANES)
                                                   + 1j * rng.standard_normal(LANES))
            self.phase[pol] = (self.phase[pol] + 2 * np.pi * self.step * LANES
                               + rng.normal(0, 0.01)) % (2 * np.pi)
            out += [clip9(y.real), clip9(y.imag)]
        return out


def random_bank(rng, mode=None, fmt=None, car_n=None):
    fmt = int(rng.integers(0, 4)) if fmt is None else fmt
    grid = int(rng.choice([(48, 40, 20, 10)[fmt], int(rng.integers(0, 256)), 1, 255, 0],
                          p=[0.7, 0.15, 0.05, 0.05, 0.05]))
    return Bank(
        mode=int(rng.integers(0, 3)) if mode is None else mode,
        fmt=fmt,
        freeze=int(rng.integers(0, 2)),
        car_n=int(rng.integers(0, 8)) if car_n is None else car_n,
        grid=grid,
        r2=int(rng.choice([30413, int(rng.integers(0, 1 << 18)), (1 << 18) - 1])),
        mu_cma=int(rng.integers(0, 32)),
        mu_rde=int(rng.integers(0, 32)),
        mu_dd=int(rng.integers(0, 32)),
        leak=int(rng.integers(0, 32)),
        errsh_cma=int(rng.choice([12, int(rng.integers(0, 32))])),
        errsh_rde=int(rng.choice([12, int(rng.integers(0, 32))])),
        errsh_dd=int(rng.choice([0, int(rng.integers(0, 32))])),
        favg=int(rng.integers(0, 16)),
        zsh=int(rng.choice([5, 3, int(rng.integers(0, 16))])),
        fhold=int(rng.random() < 0.2),
        los_thr=int(rng.integers(0, 1 << 24)),
    )


async def traffic(harness, source, cycles, valid_prob=1.0, kinds=("qam",), freq_wr_prob=0.0,
                  clear_prob=0.0, tags=(0, 1)):
    rng = harness.rng
    for _ in range(cycles):
        freq_wr = int(rng.integers(1, 4)) if rng.random() < freq_wr_prob else 0
        freq_data = int(rng.choice([int(rng.integers(0, 1 << 16)), 0x8000, 0x7FFF, 0,
                                    int(rng.integers(-3000, 3000)) & 0xFFFF]))
        clear = rng.random() < clear_prob
        usable = [t for t in tags if harness.usable(t)]
        if usable and rng.random() < valid_prob:
            tag = int(rng.choice(usable))
            kind = str(rng.choice(list(kinds)))
            beat = source.beat(harness.banks[tag], kind)
            await harness.step(beat, tag, freq_wr, freq_data, clear)
        else:
            await harness.step(None, 0, freq_wr, freq_data, clear)


async def swap_bank(harness, source, tag, bank, **kwargs):
    """Stop using one tag, change its bank once its beats are done, and go on."""
    other = (tag ^ 1,)
    await traffic(harness, source, BANK_TAIL + 1, tags=other, **kwargs)
    harness.change_bank(tag, bank)
