import os
import time
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from nc_regs import RegisterMap

from ncmodel import channel as nc_channel
from ncmodel import config as nc_config
from ncmodel import fixed as nc_fixed

SYM_W = 9
DEC_W = 8
ANGLE_W = 12
EPOCH_W = 8
N_MAX = 15
COMMIT_LEAD = 4
CLOCK_PS = 2083
POLS = ("x", "y")
APB_INPUTS = ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot")
INPUTS = ("i_rst_n",) + tuple(f"i_{pol}_{port}" for pol in POLS for port in ("valid", "sym_i", "sym_q")) + APB_INPUTS

# fixed latency at 100% valid, from the specification
LATENCY_BY_LANES = {128: 44, 8: 45}

# half-spacing per format, so that the outer points stay inside the 9-bit input
HALF_SPACING = {"qpsk": 96, "qam16": 48, "qam64": 24, "qam256": 12}

# turns per symbol of a 200 MHz offset at 61.44 GBd
OFFSET_200MHZ = 0.003255


def scaled(beats):
    """Beat count of a test, times NC_TOP_BEATS_SCALE for longer runs outside CI."""
    return max(1, int(round(beats * float(os.environ.get("NC_TOP_BEATS_SCALE", "1")))))


def config_for(fmt, metric="euclid", k=0.0, **fields):
    return nc_config.Config.for_format(fmt, HALF_SPACING[fmt], metric=metric, k=k, **fields)


def channel(fmt, n_beats, lanes, snr_db, dvts, seed, **options):
    return nc_channel.make_stream(fmt, n_beats, lanes, HALF_SPACING[fmt], snr_db, dvts, seed=seed, **options)


def hold_beats(lanes):
    return -(-N_MAX // lanes)


def pack_lanes(values, width):
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack_lanes(value, lanes, width, signed=False):
    nbytes = (lanes * width + 7) // 8
    raw = np.frombuffer(value.to_bytes(nbytes, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: lanes * width]
    bits = bits.reshape(lanes, width).astype(np.int64)
    result = bits @ (np.int64(1) << np.arange(width, dtype=np.int64))
    if signed:
        result = np.where(result >= 1 << (width - 1), result - (1 << width), result)
    return result


def valid_pattern(n_beats, rng, p_valid=1.0, max_gap=8):
    """Per-cycle valid flags holding exactly n_beats ones."""
    if p_valid >= 1.0:
        return np.ones(n_beats, dtype=bool)
    flags = []
    for _ in range(n_beats):
        gap = 0
        while rng.random() > p_valid and gap < max_gap:
            gap += 1
        flags.extend([False] * gap)
        flags.append(True)
    return np.array(flags, dtype=bool)


@dataclass
class Segment:
    """Beats in and out of one polarization between two resets."""

    sym_i: list = field(default_factory=list)
    sym_q: list = field(default_factory=list)
    cfgs: list = field(default_factory=list)
    in_cycle: list = field(default_factory=list)
    out: list = field(default_factory=list)
    out_cycle: list = field(default_factory=list)
    cut_by_reset: bool = False
    expected: dict = None


class Polarization:
    def __init__(self, name):
        self.name = name
        self.queue = deque()
        self.segments = []
        self.cfg = None
        self.epoch = 0
        self.first = True
        self.switch_at = None
        self.next_cfg = None

    @property
    def segment(self):
        return self.segments[-1]

    @property
    def beat_count(self):
        return len(self.segment.sym_i)

    def restart(self, cfg):
        if self.segments:
            self.segments[-1].cut_by_reset = True
        self.segments.append(Segment())
        self.cfg = cfg
        self.epoch = 0
        self.first = True
        self.switch_at = None
        self.next_cfg = None

    def tag_next_beat(self):
        if self.switch_at is not None and self.beat_count == self.switch_at:
            self.cfg = self.next_cfg
            self.epoch = (self.epoch + 1) % (1 << EPOCH_W)
            self.first = True
            self.switch_at = None
        tag = (self.cfg, self.epoch, self.first)
        self.first = False
        return tag


class ApbRequest:
    def __init__(self, write, addr, data, strb, after_reset=False):
        self.after_reset = after_reset
        self.write = write
        self.addr = addr
        self.data = data
        self.strb = strb
        self.rdata = None
        self.slverr = None
        self.cycles = 0
        self.setup_edge = None
        self.done = Event()


class TopEnv:
    """Clocked harness of nc_top: input driver, output monitor, APB master, scoreboard."""

    def __init__(self, dut, max_cycles=100000):
        self.dut = dut
        self.log = dut._log
        self.lanes = len(dut.i_x_sym_i) // SYM_W
        if self.lanes not in LATENCY_BY_LANES:
            raise ValueError(f"no specified latency for {self.lanes} lanes")
        self.latency = LATENCY_BY_LANES[self.lanes]
        self.hold = hold_beats(self.lanes)
        self.regs = RegisterMap()
        self.max_cycles = max_cycles
        self.cycle = 0
        self.errors = []
        self.pols = {name: Polarization(name) for name in POLS}
        self.apb_queue = deque()
        self.apb_state = None
        self.apb_pready_low_in_reset = 0
        self.reset_left = 0
        self.reset_done = None
        self.in_reset = False
        self.reset_edges = 0
        self.ever_reset = False
        self.release_edge = None
        self.staging = nc_config.Config.default()
        self.handles = {}
        for pol in POLS:
            for port in ("valid", "sym_i", "sym_q", "dec", "phase", "epoch"):
                self.handles[f"o_{pol}_{port}"] = getattr(dut, f"o_{pol}_{port}")
        self.inputs = {name: getattr(dut, name) for name in INPUTS}
        self.driven = {}
        self.started = time.monotonic()

    # startup and reset

    async def start(self, reset_cycles=4):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start())
        self._drive("i_rst_n", 0)
        self._drive_idle_inputs()
        self._drive_apb_idle()
        cocotb.start_soon(self._cycle_loop())
        await self.reset(reset_cycles)

    def _drive(self, name, value):
        # a port keeps its value, so only changes are written to the simulator
        if self.driven.get(name) != value:
            self.inputs[name].value = value
            self.driven[name] = value

    def _drive_idle_inputs(self):
        for pol in POLS:
            self._drive(f"i_{pol}_valid", 0)
            self._drive(f"i_{pol}_sym_i", 0)
            self._drive(f"i_{pol}_sym_q", 0)

    def _drive_apb_idle(self):
        for name in APB_INPUTS:
            self._drive(name, 0)

    def reset_begin(self, cycles=4):
        """Assert reset from the next cycle on. Input queues keep draining, so beats sent meanwhile are ignored."""
        self.reset_left = cycles
        self.reset_done = Event()

    async def reset(self, cycles=4):
        self.reset_begin(cycles)
        await self.reset_done.wait()

    def watchdog(self, cycles):
        """Fail the test if it runs for more than this many further cycles."""
        self.max_cycles = self.cycle + cycles

    # input driver

    def send(self, pol, sym_i, sym_q, valid=None):
        sym_i = np.asarray(sym_i, dtype=np.int64).reshape(-1, self.lanes)
        sym_q = np.asarray(sym_q, dtype=np.int64).reshape(-1, self.lanes)
        if valid is None:
            valid = np.ones(len(sym_i), dtype=bool)
        if int(np.count_nonzero(valid)) != len(sym_i):
            raise ValueError("valid pattern does not match the beat count")
        queue = self.pols[pol].queue
        beat = 0
        for flag in valid:
            if flag:
                queue.append(
                    (pack_lanes(sym_i[beat], SYM_W), pack_lanes(sym_q[beat], SYM_W), sym_i[beat], sym_q[beat])
                )
                beat += 1
            else:
                queue.append(None)

    def idle(self):
        return all(not self.pols[pol].queue for pol in POLS)

    async def wait_cycles(self, count):
        target = self.cycle + count
        while self.cycle < target:
            await RisingEdge(self.dut.i_clk)

    async def wait_idle(self):
        while not self.idle():
            await RisingEdge(self.dut.i_clk)

    async def drain(self, extra=8):
        """Wait until every beat that can leave has left."""
        await self.wait_idle()
        await self.wait_cycles(self.latency + extra)

    # APB master

    async def apb(self, write, addr, data=0, strb=0xF, after_reset=False):
        request = ApbRequest(write, addr, data, strb, after_reset)
        self.apb_queue.append(request)
        await request.done.wait()
        return request

    async def write(self, addr, data, strb=0xF, expect_error=False):
        request = await self.apb(True, addr, data, strb)
        if request.slverr != int(expect_error):
            self.fail(f"APB write {addr:#05x} <- {data:#010x}: PSLVERR {request.slverr}, expected {int(expect_error)}")
        return request

    async def read(self, addr, expect_error=False):
        request = await self.apb(False, addr)
        if request.slverr != int(expect_error):
            self.fail(f"APB read {addr:#05x}: PSLVERR {request.slverr}, expected {int(expect_error)}")
        return request.rdata

    async def read_reg(self, register, index=None):
        return await self.read(self.regs.offset(register, index))

    def staging_words(self, cfg):
        """Register offset and word of every staging register for a configuration."""
        regs = self.regs
        words = {
            regs.offset("CFG"): regs.pack(
                "CFG",
                format=cfg.fmt,
                metric=cfg.metric,
                win_n=cfg.win_n,
                metric_shift=cfg.metric_shift,
                slip_thr=cfg.slip_thr,
            ),
            regs.offset("SLICER"): regs.pack("SLICER", level=cfg.level),
            regs.offset("FOT"): regs.pack(
                "FOT",
                en=cfg.fot_en,
                hold=cfg.fot_hold,
                clear=cfg.fot_clear,
                kp=cfg.fot_kp,
                ki=cfg.fot_ki,
            ),
        }
        for index in range(regs.value("NC_THR_COUNT")):
            words[regs.offset("THR", index)] = regs.pack("THR", value=cfg.thr[index])
        for index in range(regs.value("NC_RADIUS_COUNT")):
            words[regs.offset("RADIUS", index)] = regs.pack("RADIUS", value=cfg.radius[index])
        for index in range(regs.value("NC_PWL_COUNT")):
            words[regs.offset("PWL_BP", index)] = regs.pack("PWL_BP", value=cfg.pwl_bp[index])
            words[regs.offset("PWL_SLOPE", index)] = regs.pack("PWL_SLOPE", value=cfg.pwl_slope[index])
            words[regs.offset("PWL_ICPT", index)] = regs.pack("PWL_ICPT", value=cfg.pwl_icpt[index])
        return words

    async def program(self, cfg, every_register=False):
        """Write the staging registers of a model configuration that differ from the staging copy."""
        current = self.staging_words(self.staging)
        for offset, word in self.staging_words(cfg).items():
            if every_register or current[offset] != word:
                await self.write(offset, word)
        self.staging = cfg.copy()

    async def commit_immediate(self, cfg):
        """Immediate commit while both inputs are idle, so that each switches on its next valid beat."""
        if not self.idle():
            raise RuntimeError("commit_immediate needs idle inputs")
        regs = self.regs
        await self.write(regs.offset("COMMIT"), regs.pack("COMMIT", go=1, immediate=1))
        await self.wait_cycles(COMMIT_LEAD + 4)
        target = max(self.pols[pol].beat_count for pol in POLS)
        for pol in POLS:
            self.pols[pol].switch_at = target
            self.pols[pol].next_cfg = cfg

    async def configure(self, cfg):
        await self.program(cfg)
        await self.commit_immediate(cfg)

    # per-cycle loop

    def fail(self, message):
        if len(self.errors) < 50:
            self.log.error(message)
        self.errors.append(message)

    async def _cycle_loop(self):
        dut = self.dut
        driven = {}
        falling = FallingEdge(dut.i_clk)
        rising = RisingEdge(dut.i_clk)
        read_only = ReadOnly()
        drive = self._drive
        while True:
            await falling

            # reset
            resetting = self.reset_left > 0
            if resetting:
                self.reset_left -= 1
            drive("i_rst_n", 0 if resetting else 1)

            # datapath inputs
            for pol in POLS:
                queue = self.pols[pol].queue
                item = queue.popleft() if queue else None
                driven[pol] = item
                if item is None:
                    drive(f"i_{pol}_valid", 0)
                else:
                    drive(f"i_{pol}_valid", 1)
                    drive(f"i_{pol}_sym_i", item[0])
                    drive(f"i_{pol}_sym_q", item[1])

            # APB phases
            if self.apb_state is None and self.apb_queue and not (resetting and self.apb_queue[0].after_reset):
                request = self.apb_queue.popleft()
                drive("i_psel", 1)
                drive("i_penable", 0)
                drive("i_pwrite", int(request.write))
                drive("i_paddr", request.addr)
                drive("i_pwdata", request.data if request.write else 0)
                drive("i_pstrb", request.strb if request.write else 0)
                self.apb_state = ["setup", request]
            elif self.apb_state is not None and self.apb_state[0] == "setup":
                drive("i_penable", 1)
                self.apb_state[0] = "access"
            elif self.apb_state is None:
                self._drive_apb_idle()
            if self.apb_state is not None and self.apb_state[0] == "setup" and self.apb_state[1].setup_edge is None:
                self.apb_state[1].setup_edge = self.cycle + 1

            await read_only
            self._sample_outputs()
            pready = None
            if self.apb_state is not None and self.apb_state[0] == "access":
                pready = self._sample_apb()

            await rising
            self.cycle += 1
            # pready is registered, so an access phase in the first reset cycle still completes
            pready_held_low = resetting and self.in_reset

            # state as sampled at this edge
            if resetting:
                if not self.in_reset:
                    self.in_reset = True
                    self.ever_reset = True
                    self.staging = nc_config.Config.default()
                    for pol in POLS:
                        self.pols[pol].restart(nc_config.Config.default())
                self.reset_edges += 1
            else:
                if self.in_reset:
                    self.in_reset = False
                    self.release_edge = self.cycle
                    self.reset_done.set()
                if self.ever_reset:
                    for pol in POLS:
                        item = driven[pol]
                        if item is not None:
                            self._record_input(pol, item)

            if self.apb_state is not None and self.apb_state[0] == "access":
                request = self.apb_state[1]
                request.cycles += 1
                if pready_held_low:
                    if pready == 1:
                        self.fail(f"cycle {self.cycle}: PREADY high during reset")
                    else:
                        self.apb_pready_low_in_reset += 1
                elif pready == 1:
                    self.apb_state = None
                    request.done.set()

            if self.cycle > self.max_cycles:
                raise TimeoutError(f"watchdog: {self.max_cycles} cycles exceeded")

    def _record_input(self, pol, item):
        state = self.pols[pol]
        tag = state.tag_next_beat()
        segment = state.segment
        segment.sym_i.append(item[2])
        segment.sym_q.append(item[3])
        segment.cfgs.append(tag)
        segment.in_cycle.append(self.cycle)

    def _sample_apb(self):
        dut = self.dut
        ready = dut.o_pready.value
        if not ready.is_resolvable:
            self.fail(f"cycle {self.cycle}: PREADY unknown in an access phase")
            return None
        request = self.apb_state[1]
        if int(ready) == 1:
            slverr = dut.o_pslverr.value
            if not slverr.is_resolvable:
                self.fail(f"cycle {self.cycle}: PSLVERR unknown")
                request.slverr = -1
            else:
                request.slverr = int(slverr)
            if not request.write:
                rdata = dut.o_prdata.value
                if not rdata.is_resolvable:
                    self.fail(f"cycle {self.cycle}: PRDATA unknown on a read of {request.addr:#05x}")
                    request.rdata = -1
                else:
                    request.rdata = rdata.to_unsigned()
        return int(ready)

    def _sample_outputs(self):
        if not self.ever_reset or self.reset_edges == 0:
            return
        # the outputs now show the state after the last edge
        after_reset_edge = self.in_reset
        for signal in ("o_pready",):
            if not getattr(self.dut, signal).value.is_resolvable:
                self.fail(f"cycle {self.cycle}: {signal} unknown after reset")
        if after_reset_edge and getattr(self.dut, "o_pready").value.is_resolvable:
            if int(self.dut.o_pready.value) != 0:
                self.fail(f"cycle {self.cycle}: PREADY high during reset")
        for pol in POLS:
            handles = self.handles
            valid = handles[f"o_{pol}_valid"].value
            if not valid.is_resolvable:
                self.fail(f"cycle {self.cycle}: o_{pol}_valid unknown")
                continue
            if int(valid) == 0:
                continue
            if after_reset_edge:
                self.fail(f"cycle {self.cycle}: o_{pol}_valid high during reset")
                continue
            beat = {}
            try:
                beat["sym_i"] = unpack_lanes(handles[f"o_{pol}_sym_i"].value.to_unsigned(), self.lanes, SYM_W, True)
                beat["sym_q"] = unpack_lanes(handles[f"o_{pol}_sym_q"].value.to_unsigned(), self.lanes, SYM_W, True)
                beat["dec"] = unpack_lanes(handles[f"o_{pol}_dec"].value.to_unsigned(), self.lanes, DEC_W)
                beat["phase"] = unpack_lanes(handles[f"o_{pol}_phase"].value.to_unsigned(), self.lanes, ANGLE_W)
                beat["epoch"] = handles[f"o_{pol}_epoch"].value.to_unsigned()
            except ValueError:
                self.fail(f"cycle {self.cycle}: o_{pol} outputs unknown while valid")
                continue
            segment = self.pols[pol].segment
            segment.out.append(beat)
            # a register behind the port captures the beat at the next edge
            segment.out_cycle.append(self.cycle + 1)

    # scoreboard

    def expected(self, pol, index):
        segment = self.pols[pol].segments[index]
        if not segment.sym_i:
            return None
        if segment.expected is None or len(segment.expected["epoch"]) != len(segment.sym_i):
            segment.expected = nc_fixed.run_pol(
                np.array(segment.sym_i), np.array(segment.sym_q), segment.cfgs, self.lanes
            )
        return segment.expected

    def check(self, check_latency_rule=True):
        """Compare every output beat with the fixed-point model and check count, order and timing."""
        stats = {"beats_in": 0, "beats_out": 0, "full_rate_latency": set(), "full_rate_beats": 0}
        for pol in POLS:
            for index, segment in enumerate(self.pols[pol].segments):
                self._check_segment(pol, index, segment, stats, check_latency_rule)
        elapsed = time.monotonic() - self.started
        self.log.info(
            f"{stats['beats_in']} beats in, {stats['beats_out']} out, {self.cycle} cycles, "
            f"{elapsed:.1f} s, {self.cycle / max(elapsed, 1e-9):.1f} cycles/s, "
            f"latency at full rate {sorted(stats['full_rate_latency'])} over {stats['full_rate_beats']} beats"
        )
        if stats["full_rate_beats"]:
            self.log.info(
                f"measured: latency at 100% valid {sorted(stats['full_rate_latency'])} cycles "
                f"over {stats['full_rate_beats']} beats, {self.lanes} lanes"
            )
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
        return stats

    def _check_segment(self, pol, index, segment, stats, check_latency_rule):
        n_in = len(segment.sym_i)
        n_out = len(segment.out)
        stats["beats_in"] += n_in
        stats["beats_out"] += n_out
        label = f"pol {pol} segment {index}"
        if segment.cut_by_reset:
            if n_out > max(n_in - self.hold, 0):
                self.fail(f"{label}: {n_out} beats out of {n_in} in before reset, more than can leave")
        elif n_out != max(n_in - self.hold, 0):
            self.fail(f"{label}: {n_out} beats out, expected {max(n_in - self.hold, 0)} of {n_in} in")
        if n_in == 0:
            return
        expected = self.expected(pol, index)
        for beat in range(min(n_out, n_in)):
            seen = segment.out[beat]
            for name in ("sym_i", "sym_q", "dec", "phase"):
                want = np.asarray(expected[name][beat])
                got = seen[name]
                if not np.array_equal(want, got):
                    lane = int(np.flatnonzero(want != got)[0])
                    self.fail(
                        f"{label} beat {beat} lane {lane}: o_{pol}_{name} is {int(got[lane])}, "
                        f"model {int(want[lane])} ({int(np.count_nonzero(want != got))} lanes differ)"
                    )
                    return
            want_epoch = int(np.asarray(expected["epoch"][beat]).reshape(-1)[0])
            if seen["epoch"] != want_epoch:
                self.fail(f"{label} beat {beat}: o_{pol}_epoch is {seen['epoch']}, model {want_epoch}")
                return

        # timing: a beat leaves a fixed delay after the hold-th beat behind it entered
        fixed_delay = self.latency - self.hold
        for beat in range(n_out):
            latency = segment.out_cycle[beat] - segment.in_cycle[beat]
            if beat + self.hold < n_in:
                due = segment.in_cycle[beat + self.hold] + fixed_delay
                if segment.in_cycle[beat + self.hold] - segment.in_cycle[beat] == self.hold:
                    stats["full_rate_latency"].add(latency)
                    stats["full_rate_beats"] += 1
                if check_latency_rule and segment.out_cycle[beat] != due:
                    self.fail(
                        f"{label} beat {beat}: left at cycle {segment.out_cycle[beat]}, due at {due} "
                        f"(entered {segment.in_cycle[beat]}, latency {latency})"
                    )
                    return

    async def check_counters(self):
        """Beat, slip and frequency registers against the harness and the model, after a drain."""
        for pol in POLS:
            upper = pol.upper()
            state = self.pols[pol]
            segment = state.segment
            beats = await self.read_reg(f"BEAT_COUNT_{upper}")
            if beats != len(segment.sym_i):
                self.fail(f"BEAT_COUNT_{upper} reads {beats}, {len(segment.sym_i)} beats entered since reset")
            if not segment.sym_i:
                continue
            expected = self.expected(pol, len(state.segments) - 1)
            n_out = len(segment.out)
            slips = int(np.asarray(expected["slip_count"])[:n_out].sum())
            seen = await self.read_reg(f"SLIP_COUNT_{upper}")
            if seen != slips:
                self.fail(f"SLIP_COUNT_{upper} reads {seen}, model {slips} over {n_out} beats")
            freq = int(np.asarray(expected["F"])[-1]) & 0xFFFFFF
            freq = (freq - (1 << 24) if freq >> 23 else freq) & 0xFFFFFFFF
            seen = await self.read_reg(f"FREQ_{upper}")
            if seen != freq:
                self.fail(f"FREQ_{upper} reads {seen:#010x}, model F of the last beat {freq:#010x}")
