import time
from collections import deque
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from eqmodel import channel as eq_channel
from eqmodel.fixed import Apb, EqConfig, EqTwin
from eqmodel.regs import Bank
from ncmodel import floatbps
from top.nc_regs import RegisterMap

# cycle offsets follow the model
CONFIG = EqConfig()
SYM_W = CONFIG.sym_w
LATENCY = CONFIG.latency
CLOCK_PS = 2083
D_ADAPT = CONFIG.d_adapt
TAP_WRITE = CONFIG.tap_write
COMMIT_HOLD = CONFIG.commit_hold
HEADER = Path(__file__).resolve().parents[3] / "sw" / "nc_eq_regs.h"

SAMPLE_PORTS = ("i_x_smp_i", "i_x_smp_q", "i_y_smp_i", "i_y_smp_q")
SYMBOL_PORTS = ("o_x_sym_i", "o_x_sym_q", "o_y_sym_i", "o_y_sym_q")
APB_INPUTS = ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot")

CMD_LOAD = 1
CMD_CAPTURE = 2
CMD_CENTRE = 3
CMD_ORTHO = 4
MODE_CMA = 0
MODE_RDE = 1
MODE_DD = 2

# settings fields
FIELD_REGISTER = {
    "MODE": "MODE",
    "FORMAT": "MODE",
    "FREEZE": "MODE",
    "CAR_N": "MODE",
    "G": "GRID",
    "R2": "R2",
    "MU_CMA": "MU",
    "MU_RDE": "MU",
    "MU_DD": "MU",
    "LEAK": "MU",
    "ERRSH_CMA": "ERRSH",
    "ERRSH_RDE": "ERRSH",
    "ERRSH_DD": "ERRSH",
    "FAVG": "FREQ_CTRL",
    "ZSH": "FREQ_CTRL",
    "FHOLD": "FREQ_CTRL",
    "THR": "LOS_THR",
}
STAGING_REGISTERS = ("MODE", "GRID", "R2", "MU", "ERRSH", "FREQ_CTRL", "LOS_THR")
FORMATS = ("qpsk", "qam16", "qam64", "qam256")

# cycles for every effect of a beat to land
QUIET_CYCLES = max(CONFIG.d_adapt, CONFIG.acc_sat_delay, CONFIG.epm_write, CONFIG.freq_write) + LATENCY + 1


class EqRegisters(RegisterMap):
    """Offsets and fields of the equalizer as software sees them in its C header."""

    def __init__(self):
        super().__init__(HEADER)

    def offset(self, register, index=None):
        return super().offset(f"EQ_{register}", index)

    def pack(self, register, **fields):
        return super().pack(f"EQ_{register}", **fields)

    def unpack(self, register, word, field):
        return super().unpack(f"EQ_{register}", word, field)

    def staging_words(self, settings):
        words = {name: 0 for name in STAGING_REGISTERS}
        for name, value in settings.items():
            register = FIELD_REGISTER[name]
            words[register] |= self.pack(register, **{name: value})
        return {self.offset(name): word for name, word in words.items()}

    def reset_settings(self):
        """Settings fields of the model's reset bank, unpacked with the header's fields."""
        words = Bank().to_words()
        return {name: self.unpack(register, words[self.offset(register)], name)
                for name, register in FIELD_REGISTER.items()}

    def staging_fields(self, offset, word):
        """Settings fields that a staging register holds when it contains word."""
        register = next(name for name in STAGING_REGISTERS if self.offset(name) == offset)
        return {name: self.unpack(register, word, name)
                for name, owner in FIELD_REGISTER.items() if owner == register}

    def tap_offset(self, kind, filt, tap, part):
        return self.offset(kind, 2 * (15 * filt + tap) + part)


def pack_lanes(values, width=SYM_W):
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def unpack_lanes(value, lanes, width=SYM_W):
    nbytes = (lanes * width + 7) // 8
    raw = np.frombuffer(value.to_bytes(nbytes, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[: lanes * width]
    result = bits.reshape(lanes, width).astype(np.int64) @ (np.int64(1) << np.arange(width, dtype=np.int64))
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


def stream(fmt, n_beats, lanes, seed, **options):
    return eq_channel.make_stream(fmt, n_beats, lanes, seed=seed, **options)


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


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
        self.twin_data = None
        self.slverr = None
        self.aborted = False
        self.done = Event()


class EqEnv:
    """Clocked harness of nc_eq_top with the fixed-point twin in lockstep."""

    def __init__(self, dut, keep_outputs=False, max_errors=20):
        self.dut = dut
        self.log = dut._log
        self.lanes = len(dut.o_x_sym_i) // SYM_W
        self.samples = 2 * self.lanes
        self.regs = EqRegisters()
        self.twin = EqTwin(self.lanes)
        self.keep_outputs = keep_outputs
        self.max_errors = max_errors
        self.errors = []
        self.compare_errors = 0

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

        self.reset_staging = self.regs.reset_settings()
        self.staging = dict(self.reset_staging)
        self.staging_offsets = set(self.regs.staging_words(self.staging))
        self.entries = deque()
        self.entry_cycles = []
        self.outputs = []
        self.out_index = 0
        self.beats_in = 0
        self.beats_out = 0
        self.latencies = set()
        self.reads_compared = 0

        self.inputs = {name: getattr(dut, name) for name in ("i_rst_n", "i_valid") + SAMPLE_PORTS + APB_INPUTS}
        self.symbols = [getattr(dut, name) for name in SYMBOL_PORTS]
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
        await self.check_staging("after reset")

    def reset_begin(self, cycles=4):
        """Hold reset low from the next cycle on. Queued beats keep draining unless hold_in_reset is set."""
        self.reset_left = cycles
        self.reset_done = Event()

    async def reset(self, cycles=4):
        self.reset_begin(cycles)
        await self.reset_done.wait()

    async def check_staging(self, note=""):
        """Read the staging registers back and compare them with the settings that stage() assumes."""
        for offset, word in self.regs.staging_words(self.staging).items():
            seen = await self.read(offset)
            if seen != word:
                seen = "unknown" if seen is None else f"{seen:#010x}"
                self.fail(f"staging {offset:#05x} reads {seen} {note}, environment holds {word:#010x}")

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

    def send_stream(self, source, beats=None, valid=None, gap_noise=None):
        beats = slice(None) if beats is None else beats
        self.send([source.x_i[beats], source.x_q[beats], source.y_i[beats], source.y_q[beats]], valid, gap_noise)

    def send_idle(self, cycles):
        self.queue.extend([None] * cycles)

    def idle(self):
        return not self.queue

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
        await self.wait_idle()
        while self.apb_queue or self.apb_active is not None:
            await self.next_cycle()
        await self.wait_cycles(LATENCY + extra)

    async def settle(self):
        """Drain, then wait until every update, counter and monitor of the last beat has landed."""
        await self.drain()
        await self.wait_cycles(QUIET_CYCLES)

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
            self.fail(f"write {addr:#05x} <- {data:#010x}: PSLVERR {request.slverr}, expected {int(expect_error)}")
        return request

    async def read(self, addr, expect_error=False, access=None):
        request = await self.apb(False, addr, access=access)
        if not request.aborted and request.slverr != int(expect_error):
            self.fail(f"read {addr:#05x}: PSLVERR {request.slverr}, expected {int(expect_error)}")
        return request.rdata

    async def read_reg(self, register, index=None):
        return await self.read(self.regs.offset(register, index))

    async def write_reg(self, register, data, index=None, **options):
        return await self.write(self.regs.offset(register, index), data, **options)

    async def stage(self, **fields):
        """Write the staging registers whose words differ from what the block holds."""
        before = self.regs.staging_words(self.staging)
        for name, value in fields.items():
            if name not in FIELD_REGISTER:
                raise KeyError(f"no settings field {name}")
            self.staging[name] = value
        for offset, word in self.regs.staging_words(self.staging).items():
            if word != before[offset]:
                await self.write(offset, word)

    async def commit(self, expect_error=False, access=None, **fields):
        """Stage the fields and commit; returns the commit's request."""
        await self.stage(**fields)
        return await self.write(self.regs.offset("COMMIT"), 1, expect_error=expect_error, access=access)

    async def tap_command(self, command, access=None):
        return await self.write(self.regs.offset("TAP_CMD"), command, access=access)

    async def load_taps(self, components):
        for index, value in enumerate(components):
            await self.write(self.regs.offset("TAP_STAGE", index), int(value) & 0xFFFFFF)

    async def read_snapshot(self):
        """Read TAP_SNAP back as 120 signed components."""
        values = []
        for index in range(120):
            word = await self.read(self.regs.offset("TAP_SNAP", index))
            values.append(signed32(word) if word is not None else None)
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
        if resetting or not self.apb_queue or self.reset_left:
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
                self.fail(f"access of {request.addr:#05x} wanted in cycle {request.access}, master busy until {self.cycle}")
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
            if resetting:
                self.reset_left -= 1
                if self.apb_active is not None:
                    self.apb_active[1].aborted = True
                    self.apb_active[1].done.set()
                    self.apb_active = None
            elif self.in_reset:
                self.in_reset = False
                self.cycle = 0
                self.twin.reset()
                self.out_index = 0
                self.staging = dict(self.reset_staging)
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
            sampled = self._sample(resetting)

            await rising
            self.total += 1
            if resetting:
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
                raise TimeoutError(f"watchdog: {self.max_cycles} cycles exceeded")

    def _sample(self, resetting):
        """Outputs of the DUT in this cycle, as (valid, symbols, apb result)."""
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

        symbols = None
        if valid:
            try:
                symbols = tuple(handle.value.to_unsigned() for handle in self.symbols)
            except ValueError:
                self.fail(f"cycle {self.cycle}: symbol outputs unknown while o_valid is high")
                symbols = None
        apb = None
        if in_access and pready and not resetting:
            rdata = dut.o_prdata.value
            apb = (pslverr, rdata.to_unsigned() if rdata.is_resolvable else None)
        return valid, symbols, apb

    def _step_twin(self, item, sampled):
        cycle = self.cycle
        beat = item is not None and item[0]
        apb = None
        request = None
        if sampled is not None and sampled[2] is not None:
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
            pslverr, rdata = sampled[2]
            request.access_cycle = cycle
            request.slverr = pslverr
            request.rdata = rdata if not request.write else None
            want_data, want_error = response
            if pslverr != int(want_error):
                self.fail(f"cycle {cycle}: {'write' if request.write else 'read'} {request.addr:#05x} "
                          f"PSLVERR {pslverr}, twin {int(want_error)}")
            request.twin_data = want_data
            if request.write and not pslverr and request.addr in self.staging_offsets:
                self._track_staging(request)
            if not request.write:
                self.reads_compared += 1
                if rdata is None:
                    self.fail(f"cycle {cycle}: read {request.addr:#05x} returned unknown bits")
                elif rdata != want_data & 0xFFFFFFFF:
                    self.fail(f"cycle {cycle}: read {request.addr:#05x} returned {rdata:#010x}, "
                              f"twin {want_data & 0xFFFFFFFF:#010x}")
            self.apb_active = None
            request.done.set()

        # output beat and latency
        expected = self.twin.outputs[self.out_index:]
        self.out_index = len(self.twin.outputs)
        valid = sampled[0] if sampled is not None else 0
        symbols = sampled[1] if sampled is not None else None
        if len(expected) > 1 or (expected and expected[0][0] != cycle):
            self.fail(f"cycle {cycle}: twin gave {len(expected)} output beats")
        if valid:
            self.beats_out += 1
            if not self.entries:
                self.fail(f"cycle {cycle}: o_valid high with no beat inside the block")
            else:
                latency = self.total - self.entries.popleft()
                self.latencies.add(latency)
                if latency != LATENCY:
                    self.fail(f"cycle {cycle}: beat left {latency} cycles after it entered")
        if bool(valid) != bool(expected):
            self.fail(f"cycle {cycle}: o_valid {valid}, twin {'has' if expected else 'has no'} output beat")
            return
        if not expected or symbols is None:
            return
        want = expected[0][1:]
        if self.keep_outputs:
            self.outputs.append(np.array([unpack_lanes(v, self.lanes) for v in symbols]))
        for port, seen, values in zip(SYMBOL_PORTS, symbols, want):
            if seen == pack_lanes(values):
                continue
            self.compare_errors += 1
            if self.compare_errors <= self.max_errors:
                got = unpack_lanes(seen, self.lanes)
                lanes = np.flatnonzero(got != np.asarray(values))
                lane = int(lanes[0])
                self.fail(f"cycle {cycle}: {port} lane {lane} is {int(got[lane])}, twin {int(values[lane])} "
                          f"({lanes.size} lanes differ)")

    def _track_staging(self, request):
        """Follow every accepted staging write, so that a direct write_reg() cannot leave stage() a stale view."""
        mask = sum(0xFF << (8 * lane) for lane in range(4) if request.strb >> lane & 1)
        word = self.regs.staging_words(self.staging)[request.addr]
        word = (word & ~mask) | (request.data & mask)
        self.staging.update(self.regs.staging_fields(request.addr, word))

    # results

    def check(self):
        """Every beat left once, at the fixed latency and bit-exact; log the measured figures."""
        if self.entries:
            self.fail(f"{len(self.entries)} beats still inside the block after the drain")
        elapsed = time.monotonic() - self.started
        self.log.info(
            f"measured: {self.lanes} lanes, {self.beats_in} beats in, {self.beats_out} out, "
            f"latency {sorted(self.latencies)} cycles, {self.total} cycles in {elapsed:.1f} s "
            f"({self.total / max(elapsed, 1e-9):.1f} cycles/s), {self.compare_errors} output mismatches, "
            f"{self.reads_compared} register reads compared"
        )
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    def output_array(self):
        """Outputs kept since the start, (beats, 4, LANES)."""
        return np.array(self.outputs)


def decision_errors(outputs, source, lanes, fmt="qam16", grid=48, window_beats=50):
    """Symbol errors of the floating-point BPS on each output polarization, per window of beats.

    The polarizations may come out swapped and a few symbols late, so each
    output is matched with the sent stream and shift that give the fewest
    errors over the last window.
    """
    results = []
    window = window_beats * lanes
    for pol in range(2):
        y_i = outputs[:, 2 * pol].reshape(-1)
        y_q = outputs[:, 2 * pol + 1].reshape(-1)
        dec = floatbps.run(y_i, y_q, fmt, grid)["dec"]
        best = None
        for sent_pol in range(2):
            sent = source.dec[sent_pol].reshape(-1)[: dec.size]
            for shift in range(-4, 5):
                seen = dec[max(shift, 0): dec.size + min(shift, 0)]
                want = sent[max(-shift, 0): sent.size - max(shift, 0)][: seen.size]
                errors = seen != want
                tail = int(np.count_nonzero(errors[-window:]))
                if best is None or tail < best[0]:
                    counts = [int(np.count_nonzero(errors[k: k + window])) for k in range(0, errors.size, window)]
                    best = (tail, sent_pol, shift, counts)
        results.append(best[1:])
    return results
