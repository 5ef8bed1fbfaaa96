import copy
import time

import numpy as np

import cocotb

from eq_top_env import CMD_CAPTURE, COMMIT_HOLD, EqEnv, stream
from eqmodel import regs as eqregs
from eqmodel.fixed import EqConfig, EqTwin, input_power
from eqmodel.regs import BANK_LAYOUT, MODE_CMA, MODE_DD, MODE_RDE, Bank

CONFIG = EqConfig()
FREQ_WRITE = CONFIG.freq_write
FIELDS = tuple(name for name, _ in BANK_LAYOUT)
QPSK, QAM16, QAM64, QAM256 = range(4)
SIDES = ("last old beat", "first new beat")

REGISTER_NAMES = {eqregs.MODE: "MODE", eqregs.GRID: "GRID", eqregs.R2: "R2", eqregs.MU: "MU",
                  eqregs.ERRSH: "ERRSH", eqregs.FREQ_CTRL: "FREQ_CTRL", eqregs.LOS_THR: "LOS_THR"}

# snapshot components read between commits, taps 3 and 11 of every filter
SNAP_SHORT = tuple(2 * (15 * filt + tap) + part for filt in range(4) for tap in (3, 11) for part in (0, 1))


def full_size(env):
    return env.lanes > 8


class RecordingTwin(EqTwin):
    """The twin, keeping every cycle's stimulus and response and copies of itself at chosen cycles."""

    KEPT = ("calls", "responses", "checkpoints", "trace", "outputs", "beat_banks", "freq_log")

    def reset(self):
        super().reset()
        self.calls = []
        self.responses = []
        self.checkpoints = {}
        self.beat_banks = {}
        self.freq_log = []
        self.wanted = getattr(self, "wanted", set())

    def cycle(self, valid, x_i=None, x_q=None, y_i=None, y_q=None, apb=None):
        now = self.cycle_count
        if now in self.wanted and now not in self.checkpoints:
            self.checkpoints[now] = (self._clone(), len(self.outputs))
        self.calls.append((valid, (x_i, x_q, y_i, y_q), apb))
        response = super().cycle(valid, x_i, x_q, y_i, y_q, apb=apb)
        self.responses.append(response)
        self.freq_log.append(tuple(self.freq))
        return response

    def _enter(self, now, samples, record):
        beat = super()._enter(now, samples, record)
        self.beat_banks[now] = beat.settings
        return beat

    def _clone(self):
        kept = {name: getattr(self, name) for name in self.KEPT}
        for name, value in kept.items():
            setattr(self, name, type(value)())
        try:
            clone = copy.deepcopy(self)
        finally:
            for name, value in kept.items():
                setattr(self, name, value)
        clone.__class__ = ProbeTwin
        clone.trace_on = False
        clone.probes = ()
        return clone


class ProbeTwin(EqTwin):
    """The twin with the settings of chosen beats changed, as a design that read the wrong bank would use them."""

    def _enter(self, now, samples, record):
        beat = super()._enter(now, samples, record)
        for first, last, change in self.probes:
            if first <= now <= last:
                beat.settings = change(beat.settings)
        return beat


def whole(bank):
    return lambda settings: bank


def field_of(bank, name):
    value = getattr(bank, name)
    return lambda settings: settings.with_(**{name: value})


def fields_of(bank, names):
    values = {name: getattr(bank, name) for name in names}
    return lambda settings: settings.with_(**values)


def register_word(addr, word):
    return lambda settings: Bank.from_words({**settings.to_words(), addr: word})


def first_difference(recorder, start, probes, stop):
    """First cycle in which a twin with the probes differs at the ports from the recorded one, or None."""
    clone, mark = recorder.checkpoints[start]
    twin = copy.deepcopy(clone)
    twin.probes = probes
    seen = 0
    stop = len(recorder.calls) if stop is None else min(stop, len(recorder.calls))
    for now in range(start, stop):
        valid, arrays, apb = recorder.calls[now]
        if twin.cycle(valid, *arrays, apb=apb) != recorder.responses[now]:
            return now
        while seen < len(twin.outputs):
            mine, real = twin.outputs[seen], recorder.outputs[mark + seen]
            if mine[0] != real[0] or any(not np.array_equal(a, b) for a, b in zip(mine[1:], real[1:])):
                return now
            seen += 1
    return None


class Probes:
    """Changed twins replayed from a switch, to show that the test sees the fault each one stands for."""

    def __init__(self, env):
        self.env = env
        self.recorder = env.twin
        self.rows = []

    def add(self, switch, name, start, probes, stop, required=True, side=None, field=None):
        self.recorder.wanted.add(start)
        self.rows.append(dict(switch=switch, name=name, start=start, probes=probes, stop=stop,
                              required=required, side=side, field=field, seen=None))

    def switch(self, label, old, new, last, first, stop, fields=FIELDS):
        """The last old beat with the new bank and the first new beat with the old one, whole and field by field."""
        self.add(label, "last old beat on the new bank", last, [(last, last, whole(new))], stop)
        self.add(label, "first new beat on the old bank", last, [(first, first, whole(old))], stop)
        for name in fields:
            if getattr(old, name) == getattr(new, name):
                continue
            self.add(label, f"last old beat with new {name}", last, [(last, last, field_of(new, name))], stop,
                     required=False, side=SIDES[0], field=name)
            self.add(label, f"first new beat with old {name}", last, [(first, first, field_of(old, name))], stop,
                     required=False, side=SIDES[1], field=name)

    def run(self):
        started = time.monotonic()

        # a replay without a change must match the recording, or no probe result can be trusted
        for start, stop in {row["start"]: row["stop"] for row in self.rows}.items():
            seen = first_difference(self.recorder, start, (), stop)
            if seen is not None:
                self.env.fail(f"the unchanged twin replayed from cycle {start} differs in cycle {seen}")
        for row in self.rows:
            row["seen"] = first_difference(self.recorder, row["start"], row["probes"], row["stop"])
        required = [row for row in self.rows if row["required"]]
        for row in required:
            if row["seen"] is None:
                self.env.fail(f"{row['switch']}: a twin with '{row['name']}' shows nothing different at the ports")
        seen = sum(row["seen"] is not None for row in self.rows)
        self.env.log.info(f"probes: {seen} of {len(self.rows)} seen at the ports, {len(required)} required, "
                          f"replayed in {time.monotonic() - started:.1f} s")

    def cover(self, fields, sides=SIDES):
        """Each field read from the wrong bank, on each side of a switch, is seen in at least one switch."""
        for side in sides:
            for name in fields:
                rows = [row for row in self.rows if row["side"] == side and row["field"] == name]
                hits = [row["switch"] for row in rows if row["seen"] is not None]
                self.env.log.info(f"{side} with the other {name}: seen at {len(hits)} of {len(rows)} switches")
                if not hits:
                    self.env.fail(f"no switch shows the {side} taking {name} from the other bank")

    def each_switch(self, field_groups):
        """At every switch, each group of fields read from the wrong bank is seen on one side at least."""
        for label in dict.fromkeys(row["switch"] for row in self.rows):
            for group in field_groups:
                rows = [row for row in self.rows if row["switch"] == label and row["field"] == group]
                if rows and not any(row["seen"] is not None for row in rows):
                    self.env.fail(f"{label}: neither side shows {group} taken from the other bank")


class Staging:
    """Words of the staging copy as the writes so far leave them."""

    def __init__(self):
        self.words = Bank().to_words()

    def changes(self, bank):
        return [addr for addr, word in bank.to_words().items() if self.words[addr] != word]


class Schedule:
    """Transfers at fixed access cycles, all queued at once."""

    def __init__(self, env):
        self.env = env
        self.items = []
        self.staging = Staging()

    def add(self, access, write, addr, data=0, refused=False):
        if self.items and access < self.items[-1]["access"] + 2:
            raise ValueError(f"transfer in cycle {access} is too close to the one in cycle {self.items[-1]['access']}")
        self.items.append(dict(access=access, write=write, addr=addr, data=data, refused=refused))

    def read(self, access, register, index=None):
        self.add(access, False, self.env.regs.offset(register, index))

    def stage(self, access, addr, bank):
        word = bank.to_words()[addr]
        self.staging.words[addr] = word
        self.add(access, True, addr, word)

    def stage_bank(self, end, bank, last=None):
        """Write the registers in which the staging copy differs from bank, the last of them in cycle end."""
        order = self.staging.changes(bank)
        if last is not None and last in order:
            order = [addr for addr in order if addr != last] + [last]
        for index, addr in enumerate(order):
            self.stage(end - 2 * (len(order) - 1 - index), addr, bank)
        return order

    def commit(self, access, refused=False):
        self.add(access, True, self.env.regs.offset("COMMIT"), 1, refused=refused)

    def capture(self, access, components, gap=2):
        self.add(access, True, self.env.regs.offset("TAP_CMD"), CMD_CAPTURE)
        for index, component in enumerate(components):
            self.read(access + 2 + gap + 2 * index, "TAP_SNAP", component)
        return access + 2 + gap + 2 * len(components)

    def submit(self):
        for item in self.items:
            item["request"] = self.env.apb_request(item["write"], item["addr"], item["data"], access=item["access"])

    async def finish(self):
        env = self.env
        if self.items:
            await self.items[-1]["request"].done.wait()
        commit = env.regs.offset("COMMIT")
        for item in self.items:
            request = item["request"]
            if request.access_cycle != item["access"]:
                env.fail(f"transfer to {item['addr']:#05x} planned in cycle {item['access']} "
                         f"completed in cycle {request.access_cycle}")
            if request.slverr != int(item["refused"]):
                kind = "commit" if item["addr"] == commit else f"transfer to {item['addr']:#05x}"
                env.fail(f"{kind} in cycle {item['access']}: PSLVERR {request.slverr}, "
                         f"planned {'a refusal' if item['refused'] else 'acceptance'}")


async def started(dut):
    env = EqEnv(dut)
    env.twin = RecordingTwin(env.lanes)
    await env.start()
    await env.next_cycle()
    return env


def send_planned(env, flags, parts, seed):
    """Queue the beats under a per-cycle valid pattern from the current cycle; returns their entry cycles."""
    start = env.cycle + len(env.queue)
    env.send(parts, valid=flags, gap_noise=np.random.default_rng(seed))
    return start + np.flatnonzero(flags)


def check_entries(env, entries):
    """The beats entered in the cycles that the switches were planned around."""
    seen = np.array(env.entry_cycles[-len(entries):])
    if seen.shape != entries.shape or not np.array_equal(seen, entries):
        env.fail(f"the beats entered from cycle {seen[0] if seen.size else None}, planned from cycle {entries[0]}")


def boundary(entries, commit):
    """Entry cycles of the last beat before a switch and the first one after it."""
    index = int(np.searchsorted(entries, commit, side="right"))
    return int(entries[index - 1]), int(entries[index])


def traffic(env, beats, seed):
    source = stream("qam16", beats, env.lanes, seed=seed, esn0_db=22.0, level=44.0, dgd=0.5, freq=100e6)
    return [source.x_i.copy(), source.x_q.copy(), source.y_i.copy(), source.y_q.copy()]


def beat_power(env, parts, index):
    geometry = env.twin.geometry
    return min(input_power(parts[0][index], parts[1][index], geometry),
               input_power(parts[2][index], parts[3][index], geometry))


def check_banks(env, switches):
    """The twin's boundary beats carry the banks that the switch was planned with."""
    banks = env.twin.beat_banks
    for switch in switches:
        for entry, bank, side in ((switch["last"], switch["old"], SIDES[0]), (switch["first"], switch["new"], SIDES[1])):
            if banks.get(entry) != bank:
                env.fail(f"{switch['label']}: the {side} (cycle {entry}) carries {banks.get(entry)}, planned {bank}")


async def final_readout(env):
    await env.settle()
    await env.tap_command(CMD_CAPTURE)
    await env.wait_cycles(2)
    await env.read_snapshot()
    for register in ("FREQ_X", "FREQ_Y", "EPM_X", "EPM_Y", "STATUS", "ERRORS", "COMMIT_COUNT", "REFUSE_COUNT"):
        await env.read_reg(register)


def live_registers(bank):
    """Staging registers whose fields change what a beat of this bank does in its mode."""
    live = [eqregs.R2 if bank.mode == MODE_CMA else eqregs.GRID, eqregs.MU, eqregs.ERRSH, eqregs.MODE,
            eqregs.FREQ_CTRL]
    if bank.freeze:
        live.remove(eqregs.MU)
    return live


def cycled(values, index):
    return values[index % len(values)]


def every_field_banks(count):
    """Banks 1..count, each differing from the one before in every field; bank 5 is frozen.

    The grid steps of RDE and DD are small enough for the format to decide rings and levels.
    """
    banks = []
    for k in range(count):
        banks.append(Bank(
            mode=cycled((MODE_RDE, MODE_DD, MODE_CMA, MODE_DD, MODE_RDE, MODE_CMA), k),
            fmt=cycled((QPSK, QAM64, QAM16, QAM256, QPSK, QAM16), k),
            freeze=int(k == 4),
            car_n=cycled((7, 0, 6, 1, 4, 2), k),
            grid=cycled((50, 40, 213, 28, 60, 142), k),
            r2=cycled((18432, 45472, 131071, 5000, 46491, 90000, 2000), k),
            mu_cma=cycled((12, 10, 13, 11), k),
            mu_rde=cycled((11, 13, 10, 12), k),
            mu_dd=cycled((12, 10, 13, 11), k),
            leak=cycled((14, 0, 16, 0, 13, 0), k),
            errsh_cma=cycled((13, 11, 14, 12), k),
            errsh_rde=cycled((11, 13, 12, 14), k),
            errsh_dd=cycled((2, 0, 3, 1), k),
            favg=cycled((0, 15, 2, 12, 1, 14), k),
            zsh=cycled((3, 5, 4, 6), k),
            fhold=cycled((1, 0), k),
            los_thr=0,
        ))
    return banks


def differing(old, new):
    return [name for name in FIELDS if getattr(old, name) != getattr(new, name)]


@cocotb.test()
async def test_every_field_switch(dut):
    """Commits that change every field of the bank, under full-rate and gapped traffic, with staging writes
    in the transfers just before and just after each commit.

    The beats on both sides of each switch are designed so that every field, MODE to LOS_THR, makes a
    difference at the ports when the last old or the first new beat reads it from the other bank.
    """
    env = await started(dut)
    count = 6 if full_size(env) else 12
    period = 120
    rng = np.random.default_rng(601)
    banks = every_field_banks(count)
    chain = [Bank()] + banks
    for k in range(2, len(chain)):
        kept = set(FIELDS) - set(differing(chain[k - 1], chain[k])) - {"freeze", "los_thr"}
        if kept:
            env.fail(f"bank {k} keeps {kept} of bank {k - 1}")

    # full rate in the first half, random gaps of up to three cycles in the second
    start = env.cycle + len(env.queue)
    commits = [start + 60 + k * period for k in range(count)]
    end = commits[-1] + period + 60
    flags = np.ones(end - start, dtype=bool)
    gapped_from = commits[count // 2] - period // 2 - start
    flags[gapped_from:] = rng.random(end - start - gapped_from) > 0.3
    entries = start + np.flatnonzero(flags)
    parts = traffic(env, len(entries), seed=602)

    # LOS_THR alternates low and high, and the boundary beat that sees the lower threshold is made quiet
    quiet = []
    for k, commit in enumerate(commits, start=1):
        last, first = boundary(entries, commit)
        quiet.append(int(np.searchsorted(entries, last if k % 2 else first)))
    for index in quiet:
        for part in parts:
            part[index] = np.round(part[index] / 4).astype(np.int64)
    powers = np.array([beat_power(env, parts, index) for index in range(len(entries))])
    loud = np.delete(powers, quiet)
    low, high = int(powers[quiet].min()) // 2, (int(powers[quiet].max()) + int(loud.min())) // 2
    if not (Bank().los_thr <= low < int(powers[quiet].min()) and powers[quiet].max() < high <= loud.min()):
        env.fail(f"quiet beats of powers {powers[quiet].min()} to {powers[quiet].max()} and loud beats from "
                 f"{loud.min()} leave no thresholds between them")
    banks = [bank.with_(los_thr=high if k % 2 == 0 else low) for k, bank in enumerate(banks)]
    chain = [Bank()] + banks
    everything = [k for k in range(1, len(chain)) if len(differing(chain[k - 1], chain[k])) == len(FIELDS)]
    if not everything:
        env.fail("no commit changes every field of the bank")
    env.log.info(f"commits {everything} change every field; LOS_THR {low} and {high}, quiet beats at most "
                 f"{powers[quiet].max()}, loud beats from {loud.min()}")

    if not np.array_equal(send_planned(env, flags, parts, seed=603), entries):
        env.fail("the traffic was queued later than its plan")
    env.watchdog(end - start + 3000)

    # transfers: staging up to two cycles before each commit, one write two cycles after it, then reads
    schedule = Schedule(env)
    probes = Probes(env)
    switches = []
    after = None
    for k, (bank, commit) in enumerate(zip(banks, commits), start=1):
        old = chain[k - 1]
        live = live_registers(bank)
        choices = [addr for addr in live if addr != after and addr in schedule.staging.changes(bank)]
        before = choices[k % len(choices)]
        word_before = schedule.staging.words[before]
        schedule.stage_bank(commit - 2, bank, last=before)
        schedule.commit(commit)
        after = None
        if k < count:
            choices = [addr for addr in live if addr != before]
            after = choices[(k + 1) % len(choices)]
            schedule.stage(commit + 2, after, banks[k])
        parity = k % 2
        for offset, register in ((42, "STATUS"), (44, "EPM_X"), (46, "EPM_Y"), (48, "FREQ_X"), (50, "FREQ_Y")):
            schedule.read(commit + offset + parity, register)
        done = schedule.capture(commit + 52 + parity, SNAP_SHORT)
        schedule.read(done + 2, "FREQ_X")
        schedule.read(done + 4, "EPM_X")

        last, first = boundary(entries, commit)
        until = commits[k] if k < count else end
        label = f"commit {k} in cycle {commit}"
        stop = commit + period + 80 if k < count else None
        switches.append(dict(label=label, old=old, new=bank, last=last, first=first))
        probes.switch(label, old, bank, last, first, stop)
        probes.add(label, f"{REGISTER_NAMES[before]} written two cycles before the commit left out", last,
                   [(first, until, register_word(before, word_before))], stop)
        if after is not None:
            probes.add(label, f"{REGISTER_NAMES[after]} written two cycles after the commit taken in", last,
                       [(first, until, register_word(after, banks[k].to_words()[after]))], stop)
    schedule.submit()
    await schedule.finish()
    await env.wait_idle()
    await final_readout(env)

    check_entries(env, entries)
    check_banks(env, switches)
    probes.run()
    probes.cover(FIELDS)
    env.check()


def hold_banks(count):
    """Banks whose fields differ from both the bank before and the one before that, so a rewrite changes every field."""
    banks = []
    for k in range(count):
        banks.append(Bank(
            mode=cycled((MODE_CMA, MODE_RDE, MODE_DD), k),
            fmt=cycled((QPSK, QAM64, QAM256), k),
            freeze=0,
            car_n=cycled((7, 2, 4), k),
            grid=cycled((142, 213, 96), k),
            r2=cycled((18432, 90000, 5000), k),
            mu_cma=cycled((11, 13, 12), k),
            mu_rde=cycled((12, 11, 13), k),
            mu_dd=cycled((13, 12, 11), k),
            leak=cycled((14, 15, 0), k),
            errsh_cma=cycled((13, 11, 14), k),
            errsh_rde=cycled((11, 14, 13), k),
            errsh_dd=cycled((2, 3, 1), k),
            favg=cycled((0, 2, 1), k),
            zsh=cycled((3, 4, 6), k),
            fhold=cycled((1, 1, 0, 0), k),
            los_thr=cycled((0, 100, 500), k),
        ))
    return banks


@cocotb.test()
async def test_commit_at_hold_edges(dut):
    """Commits refused COMMIT_HOLD - 1 cycles after the last accepted one and accepted exactly COMMIT_HOLD
    cycles after it, so that the bank that has just become idle is rewritten while the last beat of its
    old content writes F.
    """
    env = await started(dut)
    kinds = ("refused", "hold", "hold", "hold", "hold", "refused", "hold", "hold", "hold")
    if full_size(env):
        kinds = kinds[:5]
    banks = hold_banks(len(kinds) + 1)
    chain = [Bank()] + banks
    for k in range(2, len(chain)):
        kept = set(FIELDS) - set(differing(chain[k - 2], chain[k])) - {"freeze"}
        if kept:
            env.fail(f"bank {k} keeps {kept} of the content it overwrites")

    start = env.cycle + len(env.queue)
    commits = [start + 60]
    refusals = {}
    for k, kind in enumerate(kinds, start=2):
        if kind == "refused":
            refusals[k] = commits[-1] + COMMIT_HOLD - 1
            commits.append(commits[-1] + COMMIT_HOLD + 1)
        else:
            commits.append(commits[-1] + COMMIT_HOLD)
    end = commits[-1] + 200
    flags = np.ones(end - start, dtype=bool)
    parts = traffic(env, len(flags), seed=611)
    entries = send_planned(env, flags, parts, seed=612)
    env.watchdog(end - start + 3000)

    schedule = Schedule(env)
    probes = Probes(env)
    switches = []
    schedule.stage_bank(commits[0] - 2, banks[0])
    for k, commit in enumerate(commits, start=1):
        bank, old = chain[k], chain[k - 1]
        if k in refusals:
            schedule.commit(refusals[k], refused=True)
        schedule.commit(commit)

        # F as the rewrite leaves it, then the snapshot and monitors
        schedule.read(commit + 2, "FREQ_X")
        schedule.read(commit + 4, "STATUS")
        done = schedule.capture(commit + 6, SNAP_SHORT[::2])
        schedule.read(done, "EPM_X")
        schedule.read(done + 2, "FREQ_Y")
        if k < len(commits):
            following = commits[k]
            end_of_staging = (refusals[k + 1] if k + 1 in refusals else following) - 2
            if k + 1 in refusals:
                end_of_staging -= 1
            schedule.stage_bank(end_of_staging, banks[k])

        last, first = boundary(entries, commit)
        until = commits[k] if k < len(commits) else end
        stop = commit + 2 * COMMIT_HOLD + 60 if k < len(commits) else None
        label = f"commit {k} in cycle {commit}"
        switches.append(dict(label=label, old=old, new=bank, last=last, first=first))
        probes.switch(label, old, bank, last, first, stop, fields=())
        if k in refusals:
            refused = refusals[k]
            probes.add(label, f"the commit in cycle {refused} taken", boundary(entries, refused)[0],
                       [(refused + 1, commit, whole(bank))], stop)
        elif k > 1:
            previous = commits[k - 2]
            probes.add(label, "the commit at the end of the hold refused", last,
                       [(first, until, whole(old))], stop)
            if k > 2:
                # the last beat of the content being overwritten writes F at the end of the commit's cycle
                rewritten = boundary(entries, previous)[0]
                if rewritten + FREQ_WRITE != commit:
                    env.fail(f"{label}: the last beat of the rewritten bank entered in cycle {rewritten}")
                probes.add(label, "the last beat of the rewritten bank on its new content", rewritten,
                           [(rewritten, rewritten, whole(bank))], stop)
                side = "rewritten bank's last beat, " + ("writing F" if chain[k - 2].fhold == 0 else "holding F")
                probes.add(label, f"{side}, with its new FHOLD", rewritten,
                           [(rewritten, rewritten, field_of(bank, "fhold"))], stop, required=False, side=side,
                           field="fhold")
                switches[-1]["rewritten"] = (rewritten, chain[k - 2])
    schedule.submit()
    await schedule.finish()
    await env.wait_idle()
    await final_readout(env)

    check_entries(env, entries)
    check_banks(env, switches)
    freq = env.twin.freq_log
    changed = 0
    for switch in switches:
        if "rewritten" not in switch:
            continue
        entry, bank = switch["rewritten"]
        if env.twin.beat_banks.get(entry) != bank:
            env.fail(f"{switch['label']}: the beat of cycle {entry} carries {env.twin.beat_banks.get(entry)}")
        if not bank.fhold:
            write = entry + FREQ_WRITE
            changed += 1
            if freq[write] == freq[write - 1]:
                env.fail(f"{switch['label']}: the F write of the beat of cycle {entry} leaves F at {freq[write]}")
    if not changed:
        env.fail("no rewritten bank had a last beat that writes F")
    probes.run()
    probes.cover(("fhold",), sides=("rewritten bank's last beat, writing F", "rewritten bank's last beat, holding F"))
    for register, want in (("COMMIT_COUNT", len(commits)), ("REFUSE_COUNT", len(refusals))):
        value = await env.read_reg(register)
        if value != want:
            env.fail(f"{register} reads {value}, {want} planned")
    env.check()


def round_constant(shift):
    return 1 << (shift - 1) if shift else 0


def toggle_banks(count):
    """Modes RDE and DD, grid steps 142 and 213 (squares 0x4EC4 and 0xB139), and error shifts whose rounding
    constants between them toggle every bit.

    RDE takes the shifts from 9 to 31, high and low in turn, and DD, whose errors are below 2^14, those
    from 0 to 8, so that every switch has a side whose errors are not all zero.
    """
    modes = [cycled((MODE_RDE, MODE_RDE, MODE_DD, MODE_DD, MODE_RDE, MODE_RDE, MODE_DD), k) for k in range(count)]
    wide = [value for pair in zip(range(31, 20, -1), range(9, 20)) for value in pair] + [20]
    narrow = (1, 5, 0, 3, 7, 2, 6, 4, 8)
    grids = [cycled((142, 213), k) for k in range(count - 8)] + [0, 255, 0x55, 0xAA] * 2
    banks = []
    for k, (mode, grid) in enumerate(zip(modes, grids[-count:])):
        if mode == MODE_DD:
            shift = narrow[modes[:k].count(MODE_DD) % len(narrow)]
        else:
            shift = wide[modes[:k].count(MODE_RDE) % len(wide)]
        banks.append(Bank(mode=mode, grid=grid, errsh_cma=shift, errsh_rde=shift, errsh_dd=shift, mu_cma=12,
                          mu_rde=12, mu_dd=8, fhold=1, los_thr=0))
    return banks


@cocotb.test()
async def test_back_to_back_toggles(dut):
    """Accepted commits exactly COMMIT_HOLD apart that toggle the mode, the grid step between 142 and 213
    (squares 0x4EC4 and 0xB139) and the error shift, each beat's error read back from the taps."""
    env = await started(dut)
    count = 14 if full_size(env) else 42
    banks = toggle_banks(count)
    chain = [Bank()] + banks
    squares = constants = 0
    for k in range(1, len(chain)):
        squares |= chain[k - 1].grid ** 2 ^ chain[k].grid ** 2
        constants |= round_constant(chain[k - 1].errsh()) ^ round_constant(chain[k].errsh())
    env.log.info(f"squares toggle bits {squares:#06x}, rounding constants toggle bits {constants:#010x}")
    if squares | 2 != 0xFFFF:
        env.fail(f"the grid steps toggle the bits {squares:#06x} of their square only")
    if not full_size(env) and constants != (1 << 31) - 1:
        env.fail(f"the error shifts toggle the bits {constants:#010x} of their rounding constant only")

    start = env.cycle + len(env.queue)
    commits = [start + 40 + k * COMMIT_HOLD for k in range(count)]
    end = commits[-1] + 200
    flags = np.ones(end - start, dtype=bool)
    parts = traffic(env, len(flags), seed=621)
    entries = send_planned(env, flags, parts, seed=622)
    env.watchdog(end - start + 3000)

    schedule = Schedule(env)
    probes = Probes(env)
    switches = []
    schedule.stage_bank(commits[0] - 2, banks[0])
    for k, commit in enumerate(commits, start=1):
        bank, old = chain[k], chain[k - 1]
        schedule.commit(commit)
        schedule.read(commit + 2, ("EPM_X", "EPM_Y")[k % 2])
        schedule.capture(commit + 4, SNAP_SHORT)
        if k < count:
            schedule.stage_bank(commits[k] - 2, banks[k])
        last, first = boundary(entries, commit)
        label = f"commit {k} in cycle {commit}"
        stop = commit + 2 * COMMIT_HOLD + 40 if k < count else None
        switches.append(dict(label=label, old=old, new=bank, last=last, first=first))
        probes.switch(label, old, bank, last, first, stop, fields=())
        shift = ("errsh_cma", "errsh_rde", "errsh_dd")
        for side, entry, other in ((SIDES[0], last, bank), (SIDES[1], first, old)):
            probes.add(label, f"{side} with the other mode", last, [(entry, entry, field_of(other, "mode"))],
                       stop, required=False, side=side, field="mode")
            probes.add(label, f"{side} with the other error shift", last, [(entry, entry, fields_of(other, shift))],
                       stop, required=False, side=side, field="errsh")
            if old.grid != bank.grid and MODE_CMA not in (old.mode, bank.mode):
                probes.add(label, f"{side} with the other grid step", last, [(entry, entry, field_of(other, "grid"))],
                           stop, required=False, side=side, field="grid")
    schedule.submit()
    await schedule.finish()
    await env.wait_idle()
    await final_readout(env)

    check_entries(env, entries)
    check_banks(env, switches)
    probes.run()
    probes.cover(("mode", "errsh", "grid"))
    probes.each_switch(("errsh", "grid"))
    env.check()


def gap_banks(count):
    """Banks that run through CMA, RDE, DD and RDE, each differing from the one before in every field but FREEZE."""
    shapes = (
        Bank(mode=MODE_CMA, fmt=QAM256, car_n=7, grid=142, r2=20000, mu_cma=11, mu_rde=13, mu_dd=12, leak=14,
             errsh_cma=13, errsh_rde=11, errsh_dd=2, favg=0, zsh=3, fhold=0, los_thr=0),
        Bank(mode=MODE_RDE, fmt=QAM16, car_n=1, grid=48, r2=90000, mu_cma=13, mu_rde=11, mu_dd=13, leak=0,
             errsh_cma=11, errsh_rde=13, errsh_dd=0, favg=15, zsh=5, fhold=1, los_thr=100),
        Bank(mode=MODE_DD, fmt=QPSK, car_n=4, grid=60, r2=5000, mu_cma=12, mu_rde=12, mu_dd=11, leak=15,
             errsh_cma=14, errsh_rde=12, errsh_dd=3, favg=2, zsh=4, fhold=0, los_thr=300),
        Bank(mode=MODE_RDE, fmt=QAM64, car_n=0, grid=64, r2=45000, mu_cma=14, mu_rde=14, mu_dd=10, leak=0,
             errsh_cma=12, errsh_rde=14, errsh_dd=1, favg=12, zsh=6, fhold=1, los_thr=50),
    )
    return [shapes[k % len(shapes)] for k in range(count)]


# cycles without a beat, relative to the access cycle W of the commit
GAP_CASES = (
    ("both sides on beats", ()),
    ("first new cycle empty", (1,)),
    ("last old cycle empty", (0,)),
    ("both sides empty", (0, 1)),
    ("three empty cycles after", (1, 2, 3)),
    ("three empty cycles before", (-2, -1, 0)),
    ("one-cycle gaps, W on a beat", (-3, -1, 1, 3)),
    ("one-cycle gaps, W empty", (-2, 0, 2)),
    ("pipeline drained", tuple(range(-FREQ_WRITE + 1, 6))),
)


@cocotb.test()
async def test_switch_in_gap_and_on_beat(dut):
    """Switches on valid beats and in gaps of every placement around the commit, with noise on the sample
    ports in the gaps, and one switch with the pipeline drained but for a beat that writes F in the commit's
    cycle."""
    env = await started(dut)
    cases = GAP_CASES[:3] + GAP_CASES[-1:] if full_size(env) else GAP_CASES * 2
    banks = gap_banks(len(cases))
    chain = [Bank()] + banks
    period = 110
    fields = [name for name in FIELDS if name not in ("freeze", "los_thr")]
    start = env.cycle + len(env.queue)
    commits = [start + 80 + k * period for k in range(len(cases))]
    end = commits[-1] + period + 60
    flags = np.ones(end - start, dtype=bool)
    for (name, gaps), commit in zip(cases, commits):
        for offset in gaps:
            flags[commit + offset - start] = False
    parts = traffic(env, int(flags.sum()), seed=631)
    entries = send_planned(env, flags, parts, seed=632)
    env.watchdog(end - start + 3000)

    schedule = Schedule(env)
    probes = Probes(env)
    switches = []
    for k, ((name, gaps), commit) in enumerate(zip(cases, commits), start=1):
        bank, old = chain[k], chain[k - 1]
        schedule.stage_bank(commit - 2, bank)
        schedule.commit(commit)
        parity = k % 2
        for offset, register in ((42, "STATUS"), (44, "EPM_X"), (46, "FREQ_X"), (48, "FREQ_Y")):
            schedule.read(commit + offset + parity, register)
        schedule.capture(commit + 50 + parity, SNAP_SHORT)

        last, first = boundary(entries, commit)
        want_last = max(offset for offset in range(-period // 2, 1) if offset not in gaps)
        want_first = min(offset for offset in range(1, period) if offset not in gaps)
        if (last - commit, first - commit) != (want_last, want_first):
            env.fail(f"{name}: the boundary beats enter at W{last - commit:+d} and W{first - commit:+d}")
        label = f"commit {k} ({name}) in cycle {commit}"
        stop = commit + period + 60 if k < len(cases) else None
        switches.append(dict(label=label, old=old, new=bank, last=last, first=first, commit=commit))
        probes.switch(label, old, bank, last, first, stop, fields=fields)
    schedule.submit()
    await schedule.finish()
    await env.wait_idle()
    await final_readout(env)

    check_entries(env, entries)
    check_banks(env, switches)
    for k in range(2, len(chain)):
        kept = set(FIELDS) - set(differing(chain[k - 1], chain[k])) - {"freeze"}
        if kept:
            env.fail(f"bank {k} keeps {kept} of bank {k - 1}")

    # the last old beat of a drained switch writes F at the end of the commit's own cycle
    drained = [switch for (name, _), switch in zip(cases, switches) if name == "pipeline drained"]
    writers = [switch for switch in drained if not switch["old"].fhold]
    for switch in writers:
        if switch["last"] + FREQ_WRITE != switch["commit"]:
            env.fail(f"{switch['label']}: the last old beat entered in cycle {switch['last']}")
        freq = env.twin.freq_log
        if freq[switch["commit"]] == freq[switch["commit"] - 1]:
            env.fail(f"{switch['label']}: the last old beat leaves F at {freq[switch['commit']]}")
    if not writers:
        env.fail("no drained switch has a last old beat that writes F")
    probes.run()
    probes.cover(fields)
    env.check()
