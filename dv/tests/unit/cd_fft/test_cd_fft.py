import os
from collections import deque

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from cdmodel.fixed import CdConfig, transform

WORD_W = 14
INVERSE = int(os.environ.get("CD_FFT_INVERSE", "0"))
FRAMES = {32: 400, 512: 160}
KINDS = ("samples", "moderate", "full range", "extremes", "dc")


def pack_frame(re, im):
    """cd_cplx_t [N-1:0]: element j at bits [28j +: 28], re in its upper half."""
    mask = (1 << WORD_W) - 1
    words = ((np.asarray(re, dtype=np.int64) & mask) << WORD_W) | (np.asarray(im, dtype=np.int64) & mask)
    bits = ((words[:, None] >> np.arange(2 * WORD_W)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack_frame(value, points):
    width = 2 * WORD_W
    nbytes = (points * width + 7) // 8
    raw = np.frombuffer(value.to_bytes(nbytes, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: points * width].reshape(points, width).astype(np.int64)
    weights = np.int64(1) << np.arange(WORD_W, dtype=np.int64)
    im = bits[:, :WORD_W] @ weights
    re = bits[:, WORD_W:] @ weights
    sign = 1 << (WORD_W - 1)
    return np.where(re >= sign, re - 2 * sign, re), np.where(im >= sign, im - 2 * sign, im)


def random_frame(rng, points, kind, in_shift):
    if kind == "samples":
        return rng.integers(-256, 256, (2, points)) << in_shift
    if kind == "moderate":
        return np.clip(np.round(rng.normal(0, 900, (2, points))), -8192, 8191).astype(np.int64)
    if kind == "full range":
        return rng.integers(-8192, 8192, (2, points))
    if kind == "extremes":
        return rng.choice(np.array([-8192, 8191]), (2, points))
    value = int(rng.choice([-8192, 8191, -4096, 4080]))
    return np.full((2, points), value, dtype=np.int64)


class FftBench:
    """Drives frames on the falling edge and checks every output frame against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.points = len(dut.i_data) // (2 * WORD_W)
        self.config = CdConfig(lanes=self.points // 4)
        self.latency = self.config.fft_lat
        self.queue = deque()
        self.expected = deque()
        self.cycle = 0
        self.failures = []
        self.frames_in = 0
        self.frames_out = 0
        self.saturated = 0
        self.reset_left = 0
        self.reset_edge_before = False
        self.reset_done = None

    def fail(self, text):
        if len(self.failures) < 30:
            self.log.error(text)
        self.failures.append(text)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 2083, unit="ps", period_high=1041).start())
        self.dut.i_rst_n.value = 0
        self.dut.i_valid.value = 0
        self.dut.i_data.value = 0
        cocotb.start_soon(self.loop())
        await self.reset(3)

    async def reset(self, cycles):
        """Reset from the next cycle on for the given cycles; queued frames wait."""
        self.reset_left = cycles
        self.reset_done = Event()
        await self.reset_done.wait()

    def send(self, frames, valid):
        index = 0
        for flag in valid:
            if flag:
                self.queue.append(frames[index])
                index += 1
            else:
                self.queue.append(None)

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            resetting = self.reset_left > 0
            if resetting:
                self.reset_left -= 1
            elif self.reset_done is not None:
                self.reset_done.set()
                self.reset_done = None
            dut.i_rst_n.value = int(not resetting)
            frame = self.queue.popleft() if self.queue and not resetting else None
            dut.i_valid.value = int(frame is not None)
            if frame is not None:
                dut.i_data.value = pack_frame(*frame)
            await ReadOnly()
            if self.reset_edge_before:
                if str(dut.o_valid.value) != "0":
                    self.fail(f"cycle {self.cycle}: o_valid is {dut.o_valid.value} after a reset edge")
            elif self.cycle > 0:
                self.check_output()
            await RisingEdge(dut.i_clk)
            self.reset_edge_before = resetting
            if resetting:
                self.expected.clear()
            elif frame is not None:
                re, im, sat = transform(frame[0][None, :], frame[1][None, :], bool(INVERSE), self.config)
                self.expected.append((self.cycle + self.latency, re[0], im[0], bool(sat[0])))
                self.frames_in += 1
            self.cycle += 1

    def check_output(self):
        dut = self.dut
        valid = dut.o_valid.value
        if not valid.is_resolvable:
            self.fail(f"cycle {self.cycle}: o_valid is {valid}")
            return
        due = self.expected and self.expected[0][0] == self.cycle
        if int(valid) != int(bool(due)):
            self.fail(f"cycle {self.cycle}: o_valid {int(valid)}, the model has {'a' if due else 'no'} frame")
        if not due:
            return
        _, want_re, want_im, want_sat = self.expected.popleft()
        if int(valid) == 0:
            return
        self.frames_out += 1
        self.saturated += want_sat
        try:
            re, im = unpack_frame(dut.o_data.value.to_unsigned(), self.points)
            sat = int(dut.o_sat.value)
        except ValueError:
            self.fail(f"cycle {self.cycle}: o_data or o_sat unknown with o_valid high")
            return
        if sat != int(want_sat):
            self.fail(f"cycle {self.cycle}: o_sat {sat}, model {int(want_sat)}")
        for part, seen, want in (("re", re, want_re), ("im", im, want_im)):
            differ = np.flatnonzero(seen != want)
            if differ.size:
                bin_index = int(differ[0])
                self.fail(f"cycle {self.cycle}: bin {bin_index} {part} is {int(seen[bin_index])}, model "
                          f"{int(want[bin_index])} ({differ.size} bins differ)")

    async def wait_idle(self, extra=4):
        while self.queue:
            await RisingEdge(self.dut.i_clk)
        for _ in range(self.latency + extra):
            await RisingEdge(self.dut.i_clk)

    def result(self, name):
        self.log.info(f"measured: {name}, {self.points} points, {'inverse' if INVERSE else 'forward'}, "
                      f"{self.frames_in} frames in, {self.frames_out} out, {self.saturated} saturated")
        if self.expected:
            self.fail(f"{len(self.expected)} frames never left")
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"


def make_frames(bench, rng, count, kinds=KINDS):
    return [tuple(random_frame(rng, bench.points, kinds[index % len(kinds)], bench.config.in_shift))
            for index in range(count)]


def gappy(rng, count, share, longest):
    flags = []
    for _ in range(count):
        while rng.random() > share and len(flags) < 8 * count:
            flags.extend([False] * int(rng.integers(1, longest + 1)))
        flags.append(True)
    return flags


@cocotb.test()
async def test_full_rate(dut):
    """Random, sample-like, full-range and extreme frames back to back, against the model's transform."""
    bench = FftBench(dut)
    await bench.start()
    rng = np.random.default_rng(11 + INVERSE)
    count = FRAMES[bench.points]
    bench.send(make_frames(bench, rng, count), [True] * count)
    await bench.wait_idle()
    if bench.saturated == 0 or bench.saturated == bench.frames_out:
        bench.fail(f"{bench.saturated} of {bench.frames_out} frames saturated, so o_sat was not tested both ways")
    bench.result("full rate")


@cocotb.test()
async def test_gaps(dut):
    """Frames with gaps of every length up to twice the latency, and a reset with frames inside."""
    bench = FftBench(dut)
    await bench.start()
    rng = np.random.default_rng(21 + INVERSE)
    count = FRAMES[bench.points] // 2
    bench.send(make_frames(bench, rng, count), gappy(rng, count, 0.5, 2 * bench.latency))
    await bench.wait_idle()

    # frames inside the pipeline at a reset never leave
    bench.send(make_frames(bench, rng, 6), [True] * 6)
    while bench.queue:
        await RisingEdge(dut.i_clk)
    await bench.reset(2)
    bench.send(make_frames(bench, rng, 8, ("moderate", "extremes")), gappy(rng, 8, 0.6, 3))
    await bench.wait_idle()
    bench.result("gaps")
