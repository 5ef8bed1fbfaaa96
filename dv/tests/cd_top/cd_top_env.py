import time
from collections import deque
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from cdmodel import regs as model_regs
from cdmodel.fixed import Apb, CdConfig, CdTwin, pure_delay
from top.nc_regs import RegisterMap

SMP_W = 9
EPOCH_W = 8
COEF_W = 10
CLOCK_PS = 2083
LATENCY_LIMIT = 48
HEADER = Path(__file__).resolve().parents[3] / "sw" / "nc_cd_regs.h"

SAMPLE_PORTS = ("i_x_smp_i", "i_x_smp_q", "i_y_smp_i", "i_y_smp_q")
OUTPUT_PORTS = ("o_x_smp_i", "o_x_smp_q", "o_y_smp_i", "o_y_smp_q")
APB_INPUTS = ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot")

POLS = ("X", "Y")
PLACES = ("FWD", "MUL", "INV", "OUT")
SAT_REGISTERS = tuple(f"SAT_COUNT_{place}_{pol}" for pol in POLS for place in PLACES)
COUNTER_REGISTERS = ("BEAT_COUNT", "COMMIT_COUNT", "REFUSE_COUNT") + SAT_REGISTERS


def model_offsets():
    """Offsets of the scalar registers as the model has them, by header name."""
    offsets = {"ID": model_regs.ID, "VERSION": model_regs.VERSION, "CTRL": model_regs.CTRL,
               "COMMIT": model_regs.COMMIT, "STATUS": model_regs.STATUS, "ERRORS": model_regs.ERRORS,
               "BEAT_COUNT": model_regs.BEAT_COUNT, "COMMIT_COUNT": model_regs.COMMIT_COUNT,
               "REFUSE_COUNT": model_regs.REFUSE_COUNT}
    for pol in range(len(POLS)):
        for place in range(len(PLACES)):
            offsets[f"SAT_COUNT_{PLACES[place]}_{POLS[pol]}"] = model_regs.sat_count(pol, place)
    return offsets


class CdRegisters(RegisterMap):
    """Offsets and fields of the compensator as software sees them in its C header."""

    def __init__(self):
        super().__init__(HEADER)

    def offset(self, register, index=None):
        return super().offset(f"CD_{register}", index)

    def coef(self, index):
        return self.offset("COEF", index)

    def err_sat(self, pol, place):
        shift, _ = self.field("CD_ERRORS", f"{PLACES[place]}_SAT_{POLS[pol]}")
        return 1 << shift

    def mismatches(self, coefficients):
        """Registers whose header offset differs from the model's, as text."""
        found = []
        for name, offset in model_offsets().items():
            try:
                seen = self.offset(name)
            except (KeyError, ValueError) as error:
                found.append(f"{name}: {error}")
                continue
            if seen != offset:
                found.append(f"{name}: header {seen:#05x}, model {offset:#05x}")
        for index in (0, 1, coefficients - 1):
            seen = self.coef(index)
            if seen != model_regs.coef_offset(index):
                found.append(f"COEF[{index}]: header {seen:#05x}, model {model_regs.coef_offset(index):#05x}")
        return found


def pack_lanes(values, width=SMP_W):
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack_lanes(value, count, width=SMP_W):
    nbytes = (count * width + 7) // 8
    raw = np.frombuffer(value.to_bytes(nbytes, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: count * width]
    result = bits.reshape(count, width).astype(np.int64) @ (np.int64(1) << np.arange(width, dtype=np.int64))
    return np.where(result >= 1 << (width - 1), result - (1 << width), result)


def valid_pattern(n_beats, rng, p_valid=1.0, max_gap=8):
    """Per-cycle valid flags with exactly n_beats ones."""
    flags = []
    for _ in range(n_beats):
        gap = 0
        while p_valid < 1.0 and rng.random() > p_valid and gap < max_gap:
            gap += 1
        flags.extend([False] * gap)
        flags.append(True)
    return np.array(flags, dtype=bool)


def coef_words(coef):
    """COEF register words of a complex integer set."""
    coef = np.asarray(coef)
    i = np.real(coef).astype(np.int64)
    q = np.imag(coef).astype(np.int64)
    return [model_regs.pack_coef(a, b) for a, b in zip(i, q)]


def delay_set(config, gain):
    """The reset delay times a complex integer gain (unity 256)."""
    coef = np.round(pure_delay(config) * complex(gain) / 256.0)
    if np.abs(coef.real).max() >= 1 << (COEF_W - 1) or np.abs(coef.imag).max() >= 1 << (COEF_W - 1):
        raise ValueError(f"gain {gain} does not fit the coefficient width")
    return coef


class ApbRequest:
    def __init__(self, write, addr, data, strb, prot, access):
        self.write = write
        self.addr = addr
        self.data = data & 0xFFFFFFFF
        self.strb = strb
        self.prot = prot
        self.access = access
        self.access_cycle = None
        self.rdata = None
        self.slverr = None
        self.aborted = False
        self.done = Event()


class CdEnv:
    """Clocked harness of nc_cd_top with the fixed-point twin in lockstep."""

    def __init__(self, dut, keep_outputs=False, max_errors=20):
        self.dut = dut
        self.log = dut._log
        self.samples = len(dut.o_x_smp_i) // SMP_W
        self.lanes = self.samples // 2
        self.config = CdConfig(lanes=self.lanes)
        self.fft_n = self.config.fft_n
        self.latency = self.config.latency
        self.hold = self.config.hold
        self.regs = CdRegisters()
        self.twin = CdTwin(self.lanes)
        self.keep_outputs = keep_outputs
        self.max_errors = max_errors
        self.errors = []
        self.compare_errors = 0
        for mismatch in self.regs.mismatches(self.fft_n):
            self.fail(f"register map: {mismatch}")

        # cycle restarts at 0 after each reset
        self.total = 0
        self.cycle = 0
        self.max_cycles = 200000
        self.started = time.monotonic()

        self.queue = deque()
        self.apb_queue = deque()
        self.apb_active = None
        self.reset_left = 0
        self.reset_done = None
        self.in_reset = False
        self.ever_reset = False
        self.reset_edge_before = False
        self.hold_in_reset = False
        self.setup_in_reset = False
        self.resets = 0

        self.entries = deque()
        self.entry_cycles = []
        self.out_index = 0
        self.beats_in = 0
        self.beats_out = 0
        self.latencies = set()
        self.reads_compared = 0
        self.reset_leavers = 0
        self.commits = []
        self.outputs = []
        self.out_epochs = []

        self.inputs = {name: getattr(dut, name) for name in ("i_rst_n", "i_valid") + SAMPLE_PORTS + APB_INPUTS}
        self.sample_outputs = [getattr(dut, name) for name in OUTPUT_PORTS]
        self.driven = {}
        self.tick = Event()

    # startup and reset

    async def start(self, reset_cycles=4):
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start())
        self._drive("i_rst_n", 0)
        self._drive("i_valid", 0)
        for name in SAMPLE_PORTS + APB_INPUTS:
            self._drive(name, 0)
        cocotb.start_soon(self._cycle_loop())
        await self.reset(reset_cycles)

    def reset_begin(self, cycles=4):
        """Hold reset low from the next cycle on. Queued beats keep draining unless hold_in_reset is set.

        With setup_in_reset, a queued transfer has its setup phase in the last cycle of reset.
        """
        self.reset_left = cycles
        self.reset_done = Event()

    async def reset(self, cycles=4):
        self.reset_begin(cycles)
        await self.reset_done.wait()

    def watchdog(self, cycles):
        self.max_cycles = self.total + cycles

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self.inputs[name].value = value
            self.driven[name] = value

    # input beats

    def send(self, parts, valid=None, gap_noise=None):
        """Queue beats (x_i, x_q, y_i, y_q, each beats x SAMPLES) under a per-cycle valid pattern.

        With gap_noise, a generator, the sample ports carry random values in the gaps.
        """
        parts = [np.asarray(part, dtype=np.int64).reshape(-1, self.samples) for part in parts]
        n_beats = len(parts[0])
        if valid is None:
            valid = np.ones(n_beats, dtype=bool)
        if int(np.count_nonzero(valid)) != n_beats:
            raise ValueError("valid pattern does not match the beat count")
        beat = 0
        for flag in valid:
            if flag:
                arrays = tuple(part[beat] for part in parts)
                self.queue.append((True, tuple(pack_lanes(a) for a in arrays), arrays))
                beat += 1
            elif gap_noise is not None:
                noise = gap_noise.integers(-256, 256, (4, self.samples))
                self.queue.append((False, tuple(pack_lanes(a) for a in noise), None))
            else:
                self.queue.append(None)

    def send_complex(self, x, y, valid=None, gap_noise=None):
        """Queue beats of both polarizations given as complex arrays (beats, SAMPLES)."""
        x = np.asarray(x).reshape(-1, self.samples)
        y = np.asarray(y).reshape(-1, self.samples)
        parts = [np.real(x), np.imag(x), np.real(y), np.imag(y)]
        self.send([np.rint(p).astype(np.int64) for p in parts], valid, gap_noise)

    def send_idle(self, cycles):
        self.queue.extend([None] * cycles)

    def queued_gaps(self):
        """Cycles of the queued gaps."""
        return [self.cycle + index for index, item in enumerate(self.queue) if item is None or not item[0]]

    # waits follow the loop's own tick, because a test woken by the clock edge may run before the loop
    # has counted that edge

    async def next_cycle(self):
        await self.tick.wait()

    async def wait_cycles(self, count):
        target = self.total + count
        while self.total < target:
            await self.next_cycle()

    async def wait_until(self, cycle):
        """Return once cycle has begun, so that the caller acts in it."""
        while self.cycle < cycle and not self.in_reset:
            await self.next_cycle()

    async def wait_idle(self):
        while self.queue:
            await self.next_cycle()

    async def drain(self, extra=4):
        """Wait until every queued beat and transfer is done and every beat and its counts have landed."""
        await self.wait_idle()
        while self.apb_queue or self.apb_active is not None:
            await self.next_cycle()
        await self.wait_cycles(self.latency + extra)

    # APB master

    def apb_request(self, write, addr, data=0, strb=0xF, prot=0, access=None):
        """Queue a transfer; with access, its access phase falls exactly in that cycle."""
        request = ApbRequest(write, addr, data, strb, prot, access)
        self.apb_queue.append(request)
        return request

    async def apb(self, write, addr, data=0, strb=0xF, prot=0, access=None):
        request = self.apb_request(write, addr, data, strb, prot, access)
        await request.done.wait()
        return request

    async def write(self, addr, data, strb=0xF, expect_error=False, access=None):
        request = await self.apb(True, addr, data, strb, access=access)
        if not request.aborted and request.slverr != int(expect_error):
            self.fail(f"cycle {request.access_cycle}: write {addr:#05x} <- {data:#010x}: PSLVERR "
                      f"{request.slverr}, expected {int(expect_error)}")
        return request

    async def read(self, addr, expect_error=False, access=None):
        request = await self.apb(False, addr, access=access)
        if not request.aborted and request.slverr != int(expect_error):
            self.fail(f"cycle {request.access_cycle}: read {addr:#05x}: PSLVERR {request.slverr}, "
                      f"expected {int(expect_error)}")
        return request.rdata

    async def read_reg(self, register, index=None):
        return await self.read(self.regs.offset(register, index))

    async def write_reg(self, register, data, index=None, **options):
        return await self.write(self.regs.offset(register, index), data, **options)

    async def commit(self, expect_error=False, access=None):
        return await self.write(self.regs.offset("COMMIT"), 1, expect_error=expect_error, access=access)

    async def stage(self, coef, only_changed=True):
        """Write the staging copy with a complex integer set, skipping words it already holds."""
        words = coef_words(coef)
        for index, word in enumerate(words):
            if only_changed and int(self.twin.staging[index]) == word:
                continue
            await self.write(self.regs.coef(index), word)

    async def read_counters(self):
        """Every counter, the flags and the status, each compared with the twin by the loop."""
        values = {}
        for register in ("STATUS", "ERRORS") + COUNTER_REGISTERS:
            values[register] = await self.read_reg(register)
        return values

    # per-cycle loop

    def fail(self, message):
        if len(self.errors) < 50:
            self.log.error(message)
        self.errors.append(message)

    def _apb_drive(self, resetting):
        drive = self._drive
        active = self.apb_active
        if active is not None and active[0] == "setup":
            drive("i_penable", 1)
            self.apb_active = ("access", active[1])
            return
        if active is not None:
            return
        last_reset_cycle = resetting and not self.reset_left and self.setup_in_reset
        if (resetting and not last_reset_cycle) or not self.apb_queue or self.reset_left:
            drive("i_psel", 0)
            drive("i_penable", 0)
            return
        request = self.apb_queue[0]
        if request.access is not None:
            setup = request.access - 1
            if self.in_reset or self.cycle < setup:
                drive("i_psel", 0)
                drive("i_penable", 0)
                return
            if self.cycle > setup:
                self.fail(f"access of {request.addr:#05x} wanted in cycle {request.access}, master busy until "
                          f"{self.cycle}")
        self.apb_queue.popleft()
        drive("i_psel", 1)
        drive("i_penable", 0)
        drive("i_pwrite", int(request.write))
        drive("i_paddr", request.addr)
        drive("i_pwdata", request.data if request.write else 0)
        drive("i_pstrb", request.strb if request.write else 0)
        drive("i_pprot", request.prot)
        self.apb_active = ("setup", request)

    async def _cycle_loop(self):
        dut = self.dut
        falling = FallingEdge(dut.i_clk)
        rising = RisingEdge(dut.i_clk)
        read_only = ReadOnly()
        drive = self._drive
        while True:
            await falling

            # reset and twin restart
            resetting = self.reset_left > 0
            first_reset_cycle = resetting and self.ever_reset and not self.in_reset
            if resetting:
                self.reset_left -= 1

                # an access phase in the first cycle of reset still completes
                keep = first_reset_cycle and self.apb_active is not None and self.apb_active[0] == "setup"
                if self.apb_active is not None and not keep:
                    self.apb_active[1].aborted = True
                    self.apb_active[1].done.set()
                    self.apb_active = None
            elif self.in_reset:
                self.in_reset = False
                self.cycle = 0
                self.twin.reset()
                self.out_index = 0
                self.resets += 1
                self.reset_done.set()
            drive("i_rst_n", 0 if resetting else 1)

            # input beat
            item = None
            if self.queue and not (resetting and self.hold_in_reset):
                item = self.queue.popleft()
            if item is None:
                drive("i_valid", 0)
            else:
                drive("i_valid", int(item[0]))
                for name, value in zip(SAMPLE_PORTS, item[1]):
                    drive(name, value)
            self._apb_drive(resetting)

            await read_only
            sampled = self._sample(resetting, first_reset_cycle)

            await rising
            self.total += 1
            if resetting:
                # a beat due in the cycle in which reset first goes low still leaves
                if first_reset_cycle:
                    leaving = self.beats_out
                    self._step_twin(None, sampled)
                    self.reset_leavers += self.beats_out - leaving
                self.in_reset = True
                self.ever_reset = True
                self.reset_edge_before = True
                self.entries.clear()
                self.cycle += 1
                tick, self.tick = self.tick, Event()
                tick.set()
                continue
            self.reset_edge_before = False
            if self.ever_reset:
                self._step_twin(item, sampled)
            self.cycle += 1
            tick, self.tick = self.tick, Event()
            tick.set()
            if self.total > self.max_cycles:
                self.fail(f"watchdog: {self.max_cycles} cycles exceeded")
                raise TimeoutError(f"watchdog: {self.max_cycles} cycles exceeded")

    def _sample(self, resetting, first_reset_cycle=False):
        """Outputs of the DUT in this cycle, as (valid, samples, epoch, apb result)."""
        dut = self.dut
        if not self.ever_reset:
            return None
        valid = dut.o_valid.value
        pready = dut.o_pready.value
        pslverr = dut.o_pslverr.value
        if not (valid.is_resolvable and pready.is_resolvable and pslverr.is_resolvable):
            self.fail(f"cycle {self.cycle}: o_valid {valid}, o_pready {pready}, o_pslverr {pslverr} after reset")
            return None
        valid, pready, pslverr = int(valid), int(pready), int(pslverr)

        # quiet after a reset edge
        if self.reset_edge_before:
            if valid:
                self.fail(f"cycle {self.cycle}: o_valid high after a reset edge")
            if pready:
                self.fail(f"cycle {self.cycle}: o_pready high after a reset edge")
        elif not resetting and not pready:
            self.fail(f"cycle {self.cycle}: o_pready low outside reset")
        in_access = self.apb_active is not None and self.apb_active[0] == "access"
        if not in_access and pslverr:
            self.fail(f"cycle {self.cycle}: o_pslverr high outside an access")

        samples = None
        epoch = None
        if valid:
            try:
                samples = tuple(handle.value.to_unsigned() for handle in self.sample_outputs)
                epoch = dut.o_epoch.value.to_unsigned()
            except ValueError:
                self.fail(f"cycle {self.cycle}: sample or epoch outputs unknown while o_valid is high")
                samples = None
        apb = None
        if in_access and pready and (first_reset_cycle or not resetting):
            rdata = dut.o_prdata.value
            apb = (pslverr, rdata.to_unsigned() if rdata.is_resolvable else None)
        return valid, samples, epoch, apb

    def _step_twin(self, item, sampled):
        cycle = self.cycle
        beat = item is not None and item[0]
        apb = None
        request = None
        if sampled is not None and sampled[3] is not None:
            request = self.apb_active[1]
            apb = Apb(request.write, request.addr, request.data, request.strb)
        arrays = item[2] if beat else (None, None, None, None)
        try:
            response = self.twin.cycle(beat, *arrays, apb=apb)
        except Exception as error:
            self.fail(f"cycle {cycle}: twin raised {error!r}")
            raise
        if beat:
            self.entries.append(self.total)
            self.entry_cycles.append(cycle)
            self.beats_in += 1

        # register port
        if request is not None:
            pslverr, rdata = sampled[3]
            request.access_cycle = cycle
            request.slverr = pslverr
            request.rdata = rdata if not request.write else None
            want_data, want_error = response
            kind = "write" if request.write else "read"
            if pslverr != int(want_error):
                self.fail(f"cycle {cycle}: {kind} {request.addr:#05x} PSLVERR {pslverr}, twin {int(want_error)}")
            if not request.write:
                self.reads_compared += 1
                if rdata is None:
                    self.fail(f"cycle {cycle}: read {request.addr:#05x} returned unknown bits")
                elif rdata != want_data & 0xFFFFFFFF:
                    self.fail(f"cycle {cycle}: read {request.addr:#05x} returned {rdata:#010x}, "
                              f"twin {want_data & 0xFFFFFFFF:#010x}")
            elif request.addr == self.regs.offset("COMMIT") and request.strb & 1 and request.data & 1:
                self.commits.append((self.resets, cycle, not pslverr))
            self.apb_active = None
            request.done.set()

        # output beat and latency
        expected = self.twin.outputs[self.out_index:]
        self.out_index = len(self.twin.outputs)
        valid = sampled[0] if sampled is not None else 0
        samples = sampled[1] if sampled is not None else None
        epoch = sampled[2] if sampled is not None else None
        if len(expected) > 1 or (expected and expected[0][0] != cycle):
            self.fail(f"cycle {cycle}: twin gave {len(expected)} output beats")
        if valid:
            self.beats_out += 1
            if not self.entries:
                self.fail(f"cycle {cycle}: o_valid high with no beat inside the block")
            else:
                latency = self.total - self.entries.popleft()
                self.latencies.add(latency)
                if latency != self.latency:
                    self.fail(f"cycle {cycle}: beat left {latency} cycles after it entered, expected {self.latency}")
        if bool(valid) != bool(expected):
            self.fail(f"cycle {cycle}: o_valid {valid}, twin {'has' if expected else 'has no'} output beat")
            return
        if not expected or samples is None:
            return
        want = expected[0]
        if self.keep_outputs:
            self.outputs.append(np.array([unpack_lanes(v, self.samples) for v in samples]))
            self.out_epochs.append(epoch)
        if epoch != want[1]:
            self.compare_errors += 1
            if self.compare_errors <= self.max_errors:
                self.fail(f"cycle {cycle}: o_epoch is {epoch}, twin {want[1]}")
        for port, seen, values in zip(OUTPUT_PORTS, samples, want[2:]):
            if seen == pack_lanes(values):
                continue
            self.compare_errors += 1
            if self.compare_errors <= self.max_errors:
                got = unpack_lanes(seen, self.samples)
                differ = np.flatnonzero(got != np.asarray(values))
                index = int(differ[0])
                self.fail(f"cycle {cycle}: {port} sample {index} is {int(got[index])}, twin {int(values[index])} "
                          f"({differ.size} samples differ)")

    # results

    def accepted_commits(self, since_reset=None):
        """Access cycles of the accepted commits after the given reset (the latest by default)."""
        resets = self.resets if since_reset is None else since_reset
        return [cycle for reset, cycle, accepted in self.commits if reset == resets and accepted]

    def check(self):
        """Every beat left once, at the fixed latency and bit-exact; log the measured figures."""
        if self.entries:
            self.fail(f"{len(self.entries)} beats still inside the block after the drain")
        elapsed = time.monotonic() - self.started
        self.log.info(
            f"measured: {self.lanes} lanes, {self.beats_in} beats in, {self.beats_out} out, "
            f"latency {sorted(self.latencies)} cycles, {self.total} cycles in {elapsed:.1f} s "
            f"({self.total / max(elapsed, 1e-9):.1f} cycles/s), {self.compare_errors} output mismatches, "
            f"{self.reads_compared} register reads compared, {self.reset_leavers} beats left as reset began"
        )
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    def output_array(self):
        """Outputs kept since the start, (beats, 4, SAMPLES)."""
        return np.array(self.outputs).reshape(-1, 4, self.samples)

    def output_complex(self, first=0):
        """Kept outputs from beat first on as complex streams (x, y), one row per beat."""
        out = self.output_array()[first:]
        return out[:, 0] + 1j * out[:, 1], out[:, 2] + 1j * out[:, 3]


def expected_epochs(entry_cycles, commit_cycles):
    """Epoch of each beat from its entry cycle and the accepted commits' access cycles.

    A commit in access cycle W applies to beats entering from W + 1 on.
    """
    commits = np.sort(np.asarray(commit_cycles, dtype=np.int64))
    entries = np.asarray(entry_cycles, dtype=np.int64)
    return np.searchsorted(commits, entries, side="left") % (1 << EPOCH_W)


def refused(access, accepted_before, hold):
    """Whether a commit in cycle access falls in the hold of the last accepted one."""
    if not accepted_before:
        return False
    return access - accepted_before[-1] < hold


def check_delay(env, sent, out, gains, tolerance, name):
    """Output beats filtered by a delay set are the sent stream delayed and scaled.

    sent and out are complex sample streams of one polarization, a row per
    beat from the first beat after reset; gains holds one complex gain per
    output beat (unity 1), or None for beats under any other set. Returns the
    number of beats checked.
    """
    delay = env.config.ref_delay
    flat = np.concatenate([np.zeros(delay, dtype=complex), np.asarray(sent).reshape(-1)])
    checked = 0
    for index, gain in enumerate(gains):
        if gain is None:
            continue
        start = index * env.samples
        want = gain * flat[start: start + env.samples]
        error = np.abs(out[index] - want)
        worst = float(error.max())
        if worst > tolerance:
            sample = int(np.argmax(error))
            env.fail(f"{name}: output beat {index} sample {sample} is {out[index][sample]}, the sent stream "
                     f"delayed by {delay} and scaled by {gain} gives {want[sample]}")
        checked += 1
    return checked


def marker_positions(stream, threshold):
    """Sample indices whose magnitude reaches threshold, over a flattened stream."""
    return np.flatnonzero(np.abs(np.asarray(stream).reshape(-1)) >= threshold)
