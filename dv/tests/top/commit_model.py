import numpy as np

from ncmodel import config as nc_config

from nc_top_env import COMMIT_LEAD, EPOCH_W, POLS

EPOCH_MOD = 1 << EPOCH_W
WORD_MASK = 0xFFFFFFFF

SCALAR_STAGING = {
    "CFG": {"FORMAT": "fmt", "METRIC": "metric", "WIN_N": "win_n", "METRIC_SHIFT": "metric_shift", "SLIP_THR": "slip_thr"},
    "SLICER": {"LEVEL": "level"},
    "FOT": {"EN": "fot_en", "HOLD": "fot_hold", "CLEAR": "fot_clear", "KP": "fot_kp", "KI": "fot_ki"},
}
ARRAY_STAGING = {
    "THR": ("NC_THR_COUNT", "thr"),
    "RADIUS": ("NC_RADIUS_COUNT", "radius"),
    "PWL_BP": ("NC_PWL_COUNT", "pwl_bp"),
    "PWL_SLOPE": ("NC_PWL_COUNT", "pwl_slope"),
    "PWL_ICPT": ("NC_PWL_COUNT", "pwl_icpt"),
}


def signed32(value):
    value &= WORD_MASK
    return value - (1 << 32) if value >> 31 else value


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class Staging:
    """Staging registers as words, with the fields of the C header."""

    def __init__(self, regs):
        self.regs = regs
        self.layout = {}
        for register, fields in SCALAR_STAGING.items():
            offset = regs.offset(register)
            self.layout[offset] = (register, None, fields)
        for register, (count_name, attribute) in ARRAY_STAGING.items():
            for index in range(regs.value(count_name)):
                self.layout[regs.offset(register, index)] = (register, index, {"VALUE": attribute})
        self.masks = {
            offset: self._mask(register, fields) for offset, (register, _, fields) in self.layout.items()
        }
        self.words = self.words_of(nc_config.Config.default())

    def _mask(self, register, fields):
        mask = 0
        for name in fields:
            mask |= self.regs.field(register, name)[1]
        return mask

    def words_of(self, cfg):
        words = {}
        for offset, (register, index, fields) in self.layout.items():
            values = {}
            for name, attribute in fields.items():
                value = getattr(cfg, attribute)
                values[name.lower()] = value[index] if index is not None else value
            words[offset] = self.regs.pack(register, **values)
        return words

    def config(self):
        cfg = nc_config.Config()
        for offset, (register, index, fields) in self.layout.items():
            for name, attribute in fields.items():
                value = self.regs.unpack(register, self.words[offset], name)
                if register == "PWL_SLOPE" and value >> 15:
                    value -= 1 << 16
                if index is None:
                    setattr(cfg, attribute, value)
                else:
                    getattr(cfg, attribute)[index] = value
        return cfg

    def holds(self, offset):
        return offset in self.layout

    def write(self, offset, data, strb):
        keep = strobe_mask(strb)
        old = self.words[offset]
        self.words[offset] = ((old & ~keep) | (data & keep)) & self.masks[offset]

    def read(self, offset):
        return self.words[offset]


class Epoch:
    def __init__(self, number, bank, cfg, start, accept_edge=None, immediate=False):
        self.number = number
        self.bank = bank
        self.cfg = cfg
        # beat S per polarization, None until fixed
        self.start = start
        self.accept_edge = accept_edge
        self.immediate = immediate


class Attempt:
    def __init__(self, edge, immediate, target, refused, busy, late):
        self.edge = edge
        self.immediate = immediate
        self.target = target
        self.refused = refused
        self.busy = busy
        self.late = late


class CommitModel:
    """Register block and commit rules of one run between resets.

    Edges are the harness's cycle numbers. A transfer whose access cycle ends
    at edge E is decided from the state after edge E - 1, a beat sampled at
    edge E belongs to the count of the cycles after it, and a beat presented
    at the output in the cycle ending at edge P has left from that cycle on.
    """

    def __init__(self, env):
        self.env = env
        self.regs = env.regs
        self.restart()

    def restart(self):
        self.staging = Staging(self.regs)
        self.target_word = 0
        self.epochs = [Epoch(0, 0, self.staging.config(), {pol: 0 for pol in POLS})]
        self.attempts = []
        self.clear_edges = [-1]
        self.errors_cleared = []
        self.segment_index = {pol: len(self.env.pols[pol].segments) - 1 for pol in POLS}
        self.reset_edges = self.env.reset_edges
        self.finished = False

    def after_reset(self):
        """Settle the run cut by a reset and start the next one from the reset state.

        Returns the commits that the reset discarded.
        """
        first_edge = self.env.release_edge - (self.env.reset_edges - self.reset_edges)
        discarded = self.discard(first_edge)
        self.finish()
        self.restart()
        return discarded

    def discard(self, reset_edge):
        """Drop the commits that a reset first sampled at this edge leaves without effect.

        Reset wins over a commit accepted at the same edge, and clears an
        immediate commit before the cycle whose beat counts would fix its S.
        """
        kept = [self.epochs[0]]
        dropped = []
        for epoch in self.epochs[1:]:
            unfixed = epoch.immediate and epoch.accept_edge + COMMIT_LEAD - 1 >= reset_edge
            if epoch.accept_edge >= reset_edge or unfixed:
                dropped.append(epoch)
            else:
                kept.append(epoch)
        self.epochs = kept
        return dropped

    # harness views

    def segment(self, pol):
        return self.env.pols[pol].segments[self.segment_index[pol]]

    def count_at(self, pol, edge):
        """Beat count of the cycle that starts at this edge."""
        cycles = self.segment(pol).in_cycle
        return int(np.searchsorted(np.asarray(cycles, dtype=np.int64), edge, side="right"))

    def entry_edge(self, pol, beat):
        cycles = self.segment(pol).in_cycle
        return cycles[beat] if beat < len(cycles) else None

    def leave_edge(self, pol, beat):
        cycles = self.segment(pol).out_cycle
        return cycles[beat] if beat < len(cycles) else None

    @property
    def active(self):
        return self.epochs[-1]

    def start_of(self, epoch):
        """Beat S of an epoch, fixed COMMIT_LEAD cycles after an immediate request."""
        if epoch.start is None:
            edge = epoch.accept_edge + COMMIT_LEAD - 1
            if self.env.cycle < edge:
                return None
            beat = max(self.count_at(pol, edge) for pol in POLS)
            epoch.start = {pol: beat for pol in POLS}
        return epoch.start

    def free_from(self, epoch):
        """First access edge at which a request after this epoch's commit is not busy, None if not yet known."""
        if epoch.accept_edge is None:
            return -1
        start = self.start_of(epoch)
        if start is None:
            return None
        edges = []
        for pol in POLS:
            switched = self.entry_edge(pol, start[pol])
            if switched is None:
                return None
            edges.append(switched + 1)
            if start[pol] > 0:
                left = self.leave_edge(pol, start[pol] - 1)
                if left is None:
                    return None
                edges.append(left)
        return max(edges)

    def busy_at(self, edge):
        free = self.free_from(self.active)
        return free is None or edge < free

    def late_at(self, edge, target):
        return any(signed32(target - self.count_at(pol, edge - 1)) < COMMIT_LEAD for pol in POLS)

    # recording

    def record_write(self, request, edge):
        if request.slverr:
            return
        offset = request.addr
        keep = strobe_mask(request.strb)
        if self.staging.holds(offset):
            self.staging.write(offset, request.data, request.strb)
        elif offset == self.regs.offset("COMMIT_TARGET"):
            self.target_word = ((self.target_word & ~keep) | (request.data & keep)) & WORD_MASK
        elif offset == self.regs.offset("CTRL"):
            if self.regs.unpack("CTRL", request.data & keep, "CLEAR"):
                self.clear_edges.append(edge)
        elif offset == self.regs.offset("ERRORS"):
            self.errors_cleared.append((edge, request.data & keep))

    def request_commit(self, request, edge):
        """Decide a COMMIT write as the block must and check what it did. Returns the expected refusal."""
        word = request.data & strobe_mask(request.strb)
        if not self.regs.unpack("COMMIT", word, "GO"):
            if request.slverr:
                self.env.fail(f"cycle {edge}: COMMIT write without GO ended with PSLVERR")
            return False
        immediate = bool(self.regs.unpack("COMMIT", word, "IMMEDIATE"))
        target = self.target_word
        busy = self.busy_at(edge)
        late = (not immediate) and self.late_at(edge, target)
        refuse = busy or late
        counts = {pol: self.count_at(pol, edge - 1) for pol in POLS}
        label = "immediate" if immediate else f"target {target}"
        if bool(request.slverr) != refuse:
            self.env.fail(
                f"commit ({label}) in the access cycle ending at {edge}: "
                f"{'refused' if request.slverr else 'accepted'}, expected "
                f"{'refusal' if refuse else 'acceptance'} (busy {busy}, late {late}, beat counts {counts}, "
                f"epoch {self.active.number} free from {self.free_from(self.active)})"
            )
        self.attempts.append(Attempt(edge, immediate, target, bool(request.slverr), busy, late))
        if not request.slverr:
            previous = self.active
            self.epochs.append(
                Epoch(
                    (previous.number + 1) % EPOCH_MOD,
                    1 - previous.bank,
                    self.staging.config(),
                    None if immediate else {pol: target for pol in POLS},
                    accept_edge=edge,
                    immediate=immediate,
                )
            )
        return refuse

    # expected registers

    def refuse_count(self, edge):
        """REFUSE_COUNT seen by a read whose setup cycle ends at this edge."""
        since = max(e for e in self.clear_edges if e < edge)
        return sum(1 for a in self.attempts if a.refused and since < a.edge < edge)

    def mismatch_count(self, edge):
        since = max(e for e in self.clear_edges if e < edge)
        cycles = [set(c for c in self.segment(pol).in_cycle if since < c < edge) for pol in POLS]
        return len(cycles[0] ^ cycles[1])

    def errors_word(self, edge):
        """ERRORS seen by a read whose setup cycle ends at this edge."""
        events = []
        for attempt in self.attempts:
            if attempt.refused and attempt.edge < edge:
                bits = 0
                if attempt.busy:
                    bits |= self.regs.value("NC_ERRORS_BUSY_MASK")
                if attempt.late:
                    bits |= self.regs.value("NC_ERRORS_LATE_MASK")
                events.append((attempt.edge, 1, bits))
        cycles = [set(self.segment(pol).in_cycle) for pol in POLS]
        mismatch = self.regs.value("NC_ERRORS_MISMATCH_MASK")
        for cycle in cycles[0] ^ cycles[1]:
            if cycle < edge:
                events.append((cycle, 1, mismatch))
        for cleared, bits in self.errors_cleared:
            if cleared < edge:
                events.append((cleared, 0, bits))
        word = 0
        # a set and a clear at one edge leave the flag set
        for _, kind, bits in sorted(events, key=lambda e: (e[0], e[1])):
            word = word | bits if kind else word & ~bits
        return word

    def status_word(self, edge):
        """STATUS seen by a read whose setup cycle ends at this edge, or None while a rule's input is unknown."""
        latest = self.active
        index = len(self.epochs) - 1
        while index > 0 and self.epochs[index].accept_edge >= edge:
            index -= 1
        latest = self.epochs[index]
        pending = 0
        shown = latest
        if latest.accept_edge is not None:
            start = self.start_of(latest)
            switched = None if start is None else [self.entry_edge(pol, start[pol]) for pol in POLS]
            if switched is None or None in switched or max(switched) >= edge:
                pending = 1
                shown = self.epochs[index - 1]
        draining = 0
        if not pending and latest.accept_edge is not None:
            free = self.free_from(latest)
            draining = int(free is None or free > edge)
        regs = self.regs
        return regs.pack("STATUS", active_bank=shown.bank, active_epoch=shown.number, pending=pending, draining=draining)

    # settling

    def finish(self):
        """Fix every beat S and tag every beat of the run for the scoreboard."""
        if self.finished:
            return
        self.finished = True
        for epoch in self.epochs:
            if self.start_of(epoch) is None:
                self.env.fail(f"epoch {epoch.number}: the run ended before its beat S was fixed")
                epoch.start = {pol: 1 << 40 for pol in POLS}
        for pol in POLS:
            segment = self.segment(pol)
            segment.cfgs = self.tags(pol, len(segment.sym_i))
            segment.expected = None

    def tags(self, pol, n_beats):
        """(Config, epoch, first) of every beat of a polarization."""
        tags = []
        index = 0
        for beat in range(n_beats):
            while index + 1 < len(self.epochs) and beat >= self.epochs[index + 1].start[pol]:
                index += 1
            epoch = self.epochs[index]
            tags.append((epoch.cfg, epoch.number, beat == epoch.start[pol]))
        return tags


class Bus:
    """APB accesses through the harness, recorded in the commit model."""

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.regs = env.regs

    def access_edge(self, request):
        return request.setup_edge + request.cycles

    async def write(self, offset, data, strb=0xF, expect_error=False):
        request = await self.env.apb(True, offset, data & WORD_MASK, strb)
        edge = self.access_edge(request)
        if offset == self.regs.offset("COMMIT"):
            self.model.request_commit(request, edge)
            return request
        if request.slverr != int(expect_error):
            self.env.fail(
                f"cycle {edge}: write {offset:#05x} <- {data:#010x} strobe {strb:#x}: "
                f"PSLVERR {request.slverr}, expected {int(expect_error)}"
            )
        self.model.record_write(request, edge)
        return request

    async def read_request(self, offset, expect_error=False):
        request = await self.env.apb(False, offset)
        if request.slverr != int(expect_error):
            self.env.fail(f"cycle {self.access_edge(request)}: read {offset:#05x}: PSLVERR {request.slverr}")
        return request

    async def read(self, offset, expect_error=False):
        return (await self.read_request(offset, expect_error)).rdata

    async def check_read(self, offset, expected, label):
        """Read a register and compare it with a value, or with a function of the setup edge."""
        request = await self.read_request(offset)
        want = expected(request.setup_edge) if callable(expected) else expected
        if request.rdata != want:
            self.env.fail(f"{label} ({offset:#05x}) reads {request.rdata:#010x}, expected {want:#010x}")
        return request.rdata

    async def commit(self, target=None):
        """Commit the staging registers, at beat target or in the immediate form. True if accepted."""
        if target is not None:
            await self.write(self.regs.offset("COMMIT_TARGET"), target & WORD_MASK)
            word = self.regs.pack("COMMIT", go=1, immediate=0)
        else:
            word = self.regs.pack("COMMIT", go=1, immediate=1)
        request = await self.write(self.regs.offset("COMMIT"), word)
        return not request.slverr

    async def stage(self, cfg):
        """Write the staging registers that differ from cfg."""
        words = self.model.staging.words_of(cfg)
        for offset, word in words.items():
            if word != self.model.staging.read(offset):
                await self.write(offset, word)

    async def status(self):
        word = await self.read(self.regs.offset("STATUS"))
        return {name: self.regs.unpack("STATUS", word, name) for name in ("ACTIVE_BANK", "ACTIVE_EPOCH", "PENDING", "DRAINING")}

    async def wait_free(self, limit=2000):
        """Poll STATUS until no commit is pending and the old bank has drained."""
        for _ in range(limit):
            state = await self.status()
            if not state["PENDING"] and not state["DRAINING"]:
                return state
        counts = {pol: self.env.pols[pol].beat_count for pol in POLS}
        outs = {pol: len(self.env.pols[pol].segment.out) for pol in POLS}
        raise TimeoutError(
            f"commit state did not settle: STATUS {state}, epoch {self.model.active.number}, "
            f"beat S {self.model.active.start}, beats in {counts}, out {outs}"
        )


class Feeder:
    """Keeps a polarization's input queue topped up from a long stream until stopped."""

    def __init__(self, env, pol, stream, valid, depth=6):
        self.env = env
        self.pol = pol
        self.stream = stream
        self.valid = valid
        self.depth = depth
        self.beat = 0
        self.flag = 0
        self.running = True

    def top_up(self):
        queue = self.env.pols[self.pol].queue
        while self.running and len(queue) < self.depth and self.beat < len(self.stream.sym_i):
            flag = bool(self.valid[self.flag % len(self.valid)])
            self.flag += 1
            if flag:
                beat = self.beat
                self.env.send(self.pol, self.stream.sym_i[beat : beat + 1], self.stream.sym_q[beat : beat + 1])
                self.beat += 1
            else:
                queue.append(None)

    def extend(self, beats):
        """Send the next beats at full rate after stopping."""
        end = min(len(self.stream.sym_i), self.beat + beats)
        self.env.send(self.pol, self.stream.sym_i[self.beat : end], self.stream.sym_q[self.beat : end])
        self.beat = end


async def feed(env, feeders):
    while any(f.running for f in feeders):
        for feeder in feeders:
            feeder.top_up()
        await env.wait_cycles(1)


def mixed_stream(formats, lanes, half_spacing, snr_db, dvts, seed, freq=0.0):
    """Channel of Eq. 1 whose format may change from beat to beat.

    The carrier phase and the differential quadrant run on across a change,
    as they do on a line whose transmitter switches format. formats holds
    one format code per beat, half_spacing the d of each code.
    """
    from ncmodel.channel import Stream, gray, symbol_energy
    from ncmodel.config import LEVELS

    formats = np.asarray(formats, dtype=np.int64)
    count = formats.size * lanes
    code = np.repeat(formats, lanes)
    rng = np.random.default_rng(seed)
    levels = np.array(LEVELS)[code]
    bits = np.log2(levels).astype(np.int64)
    d = np.array([half_spacing[c] for c in code], dtype=float)

    dq = rng.integers(0, 4, count)
    ka = np.floor(rng.random(count) * levels).astype(np.int64)
    kc = np.floor(rng.random(count) * levels).astype(np.int64)
    dec = gray(dq) | gray(ka) << 2 | gray(kc) << (2 + bits)
    quadrant = np.cumsum(dq) % 4
    point = ((2 * ka + 1) + 1j * (2 * kc + 1)) * (1j**quadrant)

    steps = rng.normal(0.0, np.sqrt(2.0 * np.pi * dvts), count)
    steps[0] = 0.0
    phase = rng.uniform(-np.pi, np.pi) + np.cumsum(steps) + 2.0 * np.pi * freq * np.arange(count)
    es = np.array([symbol_energy(c) for c in code]) * d * d
    sigma = np.sqrt(es / 10.0 ** (snr_db / 10.0) / 2.0)
    rx = d * point * np.exp(1j * phase) + sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
    sym_i = np.clip(np.floor(rx.real + 0.5), -256, 255).astype(np.int64)
    sym_q = np.clip(np.floor(rx.imag + 0.5), -256, 255).astype(np.int64)
    shape = (formats.size, lanes)
    return Stream(sym_i.reshape(shape), sym_q.reshape(shape), dec.reshape(shape), phase.reshape(shape))


def quarter_turn_track(phase_counts, true_phase):
    """Quarter-turn offset of the estimate from the true phase, per symbol, and the residual in radians."""
    estimate = np.asarray(phase_counts, dtype=float).reshape(-1) * 2.0 * np.pi / 4096.0
    error = np.angle(np.exp(1j * (estimate - np.asarray(true_phase).reshape(-1))))
    quarter = np.round(error / (np.pi / 2.0))
    residual = error - quarter * np.pi / 2.0
    return quarter.astype(np.int64) % 4, residual


def slips(phase_counts, true_phase, skip=0, span=129):
    """Symbols after skip where the estimate settles on another quarter turn of the true phase.

    The error is unwrapped with a period of a quarter turn and median filtered
    over span symbols, so that single wrong estimates of a short window do not
    count, and a slip is a change of the filtered error by a quarter turn.
    """
    from scipy.ndimage import median_filter

    estimate = np.asarray(phase_counts, dtype=float).reshape(-1) * 2.0 * np.pi / 4096.0
    error = np.unwrap(4.0 * (estimate - np.asarray(true_phase).reshape(-1))) / 4.0
    smooth = median_filter(error[skip:], size=span, mode="nearest")
    quarter = np.round((smooth - smooth[0]) / (np.pi / 2.0)).astype(np.int64)
    return np.flatnonzero(np.diff(quarter) != 0) + skip + 1
