# =============================================================================
# case.py
# Top-level test case builder
# =============================================================================

import math
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import burst, expect, rate, reach
from .regs import Channel, Profile, RegisterImage

CYCLES_PER_TICK = 75 / 2
WRAP = 1 << 32
GRANT_LEAD_SAMPLES = 2
TAIL_SAMPLES = 64
RULE_MARGIN = 50
PLAN_MARGIN_TICKS = 64
OPEN_LEAD_TICKS = 256
CLOSE_SAMPLES = 69
SILENT_GRANT_CYCLE = 4000
UNIT_POINT = 5793
SYMBOL_TOLERANCE = 819
SYMBOL_ESN0_DB = 30.0

# Matched filter delay in samples, and an offset tolerance past the 24-bit field
MF_DELAY = 8
OFFSET_UNBOUNDED = 1 << 24

# Report field bounds: cfo in 2^-20 cycle per symbol, MER in 1/256 dB
CFO_TOLERANCE = 1024
POWER_TOLERANCE_DB = 0.5
MER_TOLERANCE = 256

# The testbench jumps the timestamp onto the case timeline before this cycle
FIRST_SAMPLE_CYCLE = 1600


def wrap_signed(value):
    value = math.fmod(value, WRAP)
    if value >= WRAP / 2:
        value -= WRAP
    elif value < -WRAP / 2:
        value += WRAP
    return value


@dataclass
class Arrival:
    """A burst sent in a grant's slot: offset in ticks, level in dB."""

    offset: float
    level_db: float = 0.0
    cfo: float = 0.0
    phase: float = 0.0
    codes: np.ndarray = None


@dataclass
class Slot:
    grant: expect.Grant
    arrivals: list
    offer: int = GRANT_LEAD_SAMPLES  # channel sample at whose beat the grant is offered
    x: float = 0.0
    span: tuple = (0, 0)
    immediate: int = 0  # flags of a grant reported at once
    scale: int = 0  # ticks added to the minislot, which names the grant after jumps
    cut: bool = False  # window raised to the channel's last rate boundary
    boundary: float = None  # case timeline instant of the grant's rate switch
    planned: bool = True  # False where the grant is late or early at rate planning
    restart: bool = False  # first grant of its channel after a clk reset
    reset_mode: tuple = None  # rate and coefficient set of a grant taken with the registers at reset
    after: float = None  # window stop of the channel's previous searched grant
    head_early: bool = False  # early at its window opening but not at rate planning
    head_late: bool = False  # late at its window opening but not at rate planning
    lower: int = None  # first sample of the burst's rate segment
    upper: int = None  # first sample past it


@dataclass
class Case:
    name: str
    seed: int = 1
    esn0_db: float = 30.0
    rolloff: float = 0.25
    channels: int = 32
    ts_start: int = 0x0100_0000  # timestamp at case cycle 0, ticks
    regs: RegisterImage = field(default_factory=RegisterImage)
    slots: list = field(default_factory=list)
    silent: set = field(default_factory=set)  # channels that never get a sample
    bound_symbol: float = expect.BOUND_SYMBOL  # offset tolerance of one report
    keys: dict = field(default_factory=dict)  # extra case.txt keys
    generator: str = "dv/model/make_case.py"
    jumps: list = field(default_factory=list)  # software jumps as (case cycle, ticks)
    origins: dict = field(default_factory=dict)  # instant of sample 0 per channel, where known

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)
        self.regs.sync_shift = 5
        self.regs.coefficient_sets = {0: 0.25, 1: 0.5, 2: 1.0, 3: 0.25}
        self.regs.preamble = burst.default_preamble(32)

    # ------------------------------------------------------------------------
    # Set-up
    # ------------------------------------------------------------------------

    def profile(self, number, **fields):
        self.regs.profiles[number] = Profile(**fields)

    def channel(self, number, **fields):
        self.regs.channels[number] = Channel(**fields)

    def channel_config(self, number):
        return self.regs.channels.get(number, Channel())

    def rate(self, number):
        rates = {self.regs.profiles[s.grant.profile].k for s in self.slots if s.grant.channel == number}
        if len(rates) != 1:
            raise ValueError(f"channel {number} needs exactly one rate, has {sorted(rates)}")
        return rates.pop()

    def slot_rolloff(self, slot):
        """Roll-off of the coefficient set the slot's profile selects."""
        return self.regs.coefficient_sets[self.regs.profiles[slot.grant.profile].coef_set]

    def time_at_cycle(self, cycle):
        """Timestamp (ticks, unwrapped) at a case cycle."""
        return self.ts_start + cycle / CYCLES_PER_TICK

    def first_instant(self, number):
        """Instant of the channel's sample 0, the first sync boundary with room for its latency."""
        if number in self.origins:
            return self.origins[number]
        step = 1 << self.regs.sync_shift
        earliest = self.time_at_cycle(FIRST_SAMPLE_CYCLE) - self.channel_config(number).latency
        return math.ceil(earliest / step) * step

    def minislot_at(self, number, sample):
        """Minislot whose start lies at or after a sample index of a channel."""
        unit = 1 << (6 + self.channel_config(number).minislot_shift)
        instant = self.first_instant(number) + sample * (1 << (self.rate(number) - 1))
        return math.ceil(instant / unit) % WRAP

    def grant(self, channel, tag, sample, length, grant_class, profile, ir_window=0, arrivals=(), offer=None):
        """Queue a grant whose expected start is at or just after a sample index."""
        g = expect.Grant(0, channel, tag, 0, length, grant_class, profile, ir_window)
        slot = Slot(g, list(arrivals), GRANT_LEAD_SAMPLES if offer is None else offer)
        self.slots.append(slot)
        g.minislot = self.minislot_at(channel, sample)
        return slot

    # ------------------------------------------------------------------------
    # Build
    # ------------------------------------------------------------------------

    def place(self):
        """Expected index, window and grant cycle of every slot."""
        last_stop = {}
        for slot in self.slots:
            g = slot.grant
            profile = self.regs.profiles[g.profile]
            config = self.channel_config(g.channel)
            period = 1 << (profile.k - 1)
            start = (g.minislot << (6 + config.minislot_shift)) % WRAP
            expected = start + config.calibration / 256
            slot.x = wrap_signed(expected - self.first_instant(g.channel)) / period
            lo, hi = expect.window(g, profile, slot.x)
            lo = max(lo, last_stop.get(g.channel, lo))
            slot.span = (lo, max(hi, lo))
            slot.cut, slot.boundary = False, None
            slot.after, slot.head_early, slot.head_late = last_stop.get(g.channel), False, False
            slot.immediate = self.immediate(slot, profile)
            if slot.immediate:
                continue
            last_stop[g.channel] = slot.span[1]
        self.plan_rates()

    def tick_shift(self, cycle):
        """Jumps made by a case cycle, the timestamp less the case timeline."""
        return rate.jump_shift(self.jumps, -math.inf, cycle + 1)

    def offered_cycle(self, slot):
        """Case cycle at which a grant is offered, estimated before the beats exist."""
        if slot.grant.cycle:
            return slot.grant.cycle
        period = 1 << (self.regs.profiles[slot.grant.profile].k - 1)
        config = self.channel_config(slot.grant.channel)
        instant = self.first_instant(slot.grant.channel) + slot.offer * period + config.latency
        return (instant - self.ts_start) * CYCLES_PER_TICK

    def plan_rates(self, channels=None):
        """Rate boundaries of every channel and the windows they cut.

        Instants are kept on the case timeline. A grant is planned at its
        offer, or once the switch pending on its channel is installed.
        """
        state = {}
        for slot in self.slots:
            g = slot.grant
            if slot.immediate & expect.INVALID:
                continue
            if channels is not None and g.channel not in channels:
                continue
            profile = self.regs.profiles[g.profile]
            mode = slot.reset_mode or (profile.k, profile.coef_set)
            period = 1 << (profile.k - 1)
            config = self.channel_config(g.channel)
            first = self.first_instant(g.channel)
            if slot.restart:
                state.pop(g.channel, None)
            channel = state.setdefault(g.channel, dict(mode=None, last=None, installed=None, ready=-math.inf,
                                                        noticed=False))
            # A grant found unanchored, late or early at the head of the queue was planned like any other
            head = slot.head_early or slot.head_late
            if slot.immediate & ~expect.UNANCHORED and not head or not slot.planned:
                if channel["mode"] is None:
                    channel["mode"] = mode
                continue

            offered = self.offered_cycle(slot)
            planned = max(offered, channel["ready"])
            shift = self.tick_shift(planned)
            accepted = self.time_at_cycle(offered) + self.tick_shift(offered)
            latest = channel["last"]
            if latest is not None and rate.expired(latest[0] + shift, accepted):
                latest = None
            reference = latest[1] if latest is not None else channel["mode"]
            if reference is not None and mode != reference:
                m = max(profile.k, reference[0])
                pre = g.ir_window if g.grant_class == expect.CLASS_INITIAL else 2 * profile.window_pre
                window_start = first + (slot.x - pre) * period + slot.scale
                end = None if latest is None else latest[0] + shift
                tick = rate.boundary(end, window_start, accepted, m)
                channel["noticed"] = tick == rate.grid_ceil(accepted + rate.NOTICE_TICKS, m)
                if tick - (self.time_at_cycle(planned) + shift) < rate.PLAN_LEAD_TICKS:
                    slot.immediate = expect.LATE if slot.head_early else slot.immediate or expect.LATE
                    continue
                floor = -math.inf if end is None else rate.grid_ceil(end, m) - shift
                before = 1 << (reference[0] - 1)
                reach = self.regs.horizon * period
                slot.boundary, dropped = rate.install(tick, floor, planned, self.jumps, self.time_at_cycle,
                                                      before, m, reach)

                # A dropped switch leaves the set in effect and no earlier grant that took part
                if dropped is not None:
                    slot.immediate = slot.immediate or expect.EARLY
                    slot.boundary = None
                    channel["last"] = None
                    channel["ready"] = dropped
                    continue
                channel["installed"] = (slot.boundary - first) / period

                # The window waits for the install, which can bring the grant back within reach
                if slot.head_early and not self.beyond_horizon(slot, (slot.boundary + 4 - first) / period):
                    raise ValueError(f"grant {g.tag} is early before its switch is installed but not after")
                channel["ready"] = ((slot.boundary + config.latency + 4 - self.ts_start)
                                    * CYCLES_PER_TICK)
            channel["mode"] = mode
            post = g.ir_window if g.grant_class == expect.CLASS_INITIAL else 2 * profile.window_post
            channel["last"] = (self.latest_end(slot, first + (slot.x + post + 2 * g.length) * period,
                                               planned), mode)

            # Positions below the last installed boundary are not searched
            if slot.immediate:
                continue
            lo, hi = slot.span
            if channel["installed"] is not None and lo < channel["installed"]:
                lo = math.ceil(channel["installed"])
                if lo >= hi:
                    slot.immediate = expect.LATE
                    continue
                if channel["noticed"]:
                    raise ValueError(f"grant {g.tag}: window cut by the notice after its acceptance")
                slot.span, slot.cut = (lo, hi), True

    def latest_end(self, slot, end, planned):
        """e_A on the case timeline, from its instant at the burst's own samples.

        e_A is read in the scale that names the grant and keeps that tick
        value until the timestamp reaches the opening tick o_A, or until the
        grant's rate planning if later. From then on it stays on the samples.
        """
        if not slot.scale and not self.jumps:
            return end
        g = slot.grant
        profile = self.regs.profiles[g.profile]
        period = 1 << (profile.k - 1)
        pre = g.ir_window if g.grant_class == expect.CLASS_INITIAL else 2 * profile.window_pre
        config = self.channel_config(g.channel)
        start = self.first_instant(g.channel) + slot.x * period - config.calibration / 256 + slot.scale
        opening = start - pre * period - OPEN_LEAD_TICKS
        fixed = max(planned, self.reached_cycle(opening))
        return end + slot.scale - self.tick_shift(fixed)

    def reached_cycle(self, tick):
        """First case cycle whose timestamp is at or after a tick.

        A jump made within one tick of it may leave e_A in either form, so a
        case that puts one there is refused.
        """
        for cycle, _ in self.jumps:
            if abs(self.time_at_cycle(cycle) + self.tick_shift(cycle - 1) - tick) < 1:
                raise ValueError(f"the jump at case cycle {cycle} lies within one tick of o_A")
        edges = sorted(cycle for cycle, _ in self.jumps)
        for start, stop in zip([-math.inf] + edges, edges + [math.inf]):
            shift = 0 if start == -math.inf else self.tick_shift(start)
            cycle = max(start, (tick - shift - self.ts_start) * CYCLES_PER_TICK)
            if cycle < stop:
                return cycle
        return math.inf

    def immediate(self, slot, profile):
        """Flags of a grant reported at once, with margins that leave no doubt."""
        g = slot.grant
        if expect.invalid(g, profile, self.channels):
            return expect.INVALID
        if g.channel in self.silent:
            return expect.UNANCHORED

        # Earliest window start against the timestamp at rate planning, in ticks. The grant is
        # planned after the arrival of its offered sample, by at most one cycle per earlier grant.
        config = self.channel_config(g.channel)
        period = 1 << (profile.k - 1)
        pre = g.ir_window if g.grant_class == expect.CLASS_INITIAL else 2 * profile.window_pre
        t_start = (g.minislot << (6 + config.minislot_shift)) % WRAP
        offered = self.first_instant(g.channel) + slot.offer * period + config.latency
        most = wrap_signed(t_start - pre * period - offered)
        least = most - (self.slots.index(slot) + 1) / CYCLES_PER_TICK
        reach = self.regs.horizon * period

        # Write index when the grant is offered, window start in input samples
        written = slot.offer + 1
        start = slot.span[0]
        behind = 62 * period
        overlaps = slot.after is not None and expect.window(g, profile, slot.x)[0] < slot.after
        if most + behind < -PLAN_MARGIN_TICKS or not overlaps and start + 62 + RULE_MARGIN < written:
            return expect.LATE
        if least > reach + PLAN_MARGIN_TICKS:
            return expect.LATE if overlaps else expect.EARLY
        if least + behind <= PLAN_MARGIN_TICKS or most >= reach - PLAN_MARGIN_TICKS:
            raise ValueError(f"grant {g.tag} is too close to the late or early limit at rate planning")

        # A window started at its predecessor's end opens at that window's close, when its first
        # position lies at least 7 samples past the late limit, so no margin is needed.
        if overlaps:
            slot.head_late = True
            return expect.LATE
        if start + 62 - RULE_MARGIN < written:
            raise ValueError(f"grant {g.tag} is too close to the late limit")

        # Last sample presented at the offer, the opening time or the predecessor's close
        lead = (OPEN_LEAD_TICKS + config.calibration / 256 + config.latency) / period
        opens = max(slot.offer, slot.x - pre - lead, -math.inf if slot.after is None
                    else slot.after + CLOSE_SAMPLES)
        slot.head_early = self.beyond_horizon(slot, opens)
        return expect.EARLY if slot.head_early else 0

    def beyond_horizon(self, slot, index):
        """Early rule at the window opening, with the channel's last presented sample index.

        The first position is in filtered-sample indices, 8 above the window
        start, and the window opens up to 64 ticks after the instant given.
        """
        period = 1 << (self.regs.profiles[slot.grant.profile].k - 1)
        ahead = slot.span[0] + 8 - (math.floor(index) + 1)
        if ahead > self.regs.horizon + PLAN_MARGIN_TICKS / period + RULE_MARGIN:
            return True
        if ahead > self.regs.horizon - RULE_MARGIN:
            raise ValueError(f"grant {slot.grant.tag} is too close to the early limit")
        return False

    def build(self):
        self.place()
        beats = []
        for number in sorted({s.grant.channel for s in self.slots} - self.silent):
            beats += self.stream(number)
        beats.sort(key=lambda b: (b[0], b[1]))

        # At most one beat per cycle, channel order kept
        cycle, merged = -1, []
        for wanted, number, i, q, sync in beats:
            cycle = max(cycle + 1, wanted)
            merged.append((cycle, number, i, q, sync))
        self.beats = merged
        self.beat_cycles = {}
        for beat in merged:
            self.beat_cycles.setdefault(beat[1], []).append(beat[0])

        # Grants follow the channel's first sync beat, in order per channel
        offered = {}
        for order, slot in enumerate(self.slots):
            g = slot.grant
            if g.channel in self.silent:
                wanted = SILENT_GRANT_CYCLE
            else:
                wanted = self.sample_cycle(g.channel, slot.offer)
            g.cycle = max(wanted, offered.get(g.channel, 0)) + order
            offered[g.channel] = g.cycle
        return self

    def sample_cycle(self, number, sample):
        return self.beat_cycles[number][sample]

    def stream(self, number):
        """Beats of one channel: (cycle, channel, i, q, sync)."""
        k = self.rate(number)
        period = 1 << (k - 1)
        config = self.channel_config(number)
        slots = [s for s in self.slots if s.grant.channel == number and not s.immediate]
        ends = [s.span[1] + 2 * s.grant.length for s in slots]
        ends += [s.offer for s in self.slots if s.grant.channel == number]
        n_samples = int(max(ends)) + TAIL_SAMPLES
        amplitude = burst.amplitude_for_rms(burst.DEFAULT_RMS)
        wave = burst.noise((n_samples,), amplitude, self.esn0_db, self.rng)

        for slot in slots:
            g = slot.grant
            profile = self.regs.profiles[g.profile]
            pre = self.regs.preamble_codes(profile)
            for arrival in slot.arrivals:
                data = self.rng.integers(0, 4, max(g.length - len(pre), 0))
                codes = np.concatenate([pre, data])[: g.length]
                arrival.codes = codes
                tau = slot.x + arrival.offset / period
                shaped = burst.burst_waveform(
                    burst.points(codes, len(pre), profile.modulation)[None, :],
                    tau,
                    n_samples,
                    self.slot_rolloff(slot),
                    cfo=arrival.cfo / 2,
                    phase=arrival.phase,
                )[0]
                wave += shaped * 10 ** (arrival.level_db / 20)

        i, q = burst.quantize(wave)
        first = self.first_instant(number)
        origin = self.time_at_cycle(0)
        out = []
        for n in range(n_samples):
            instant = first + n * period
            cycle = math.ceil((instant + config.latency - origin) * CYCLES_PER_TICK)
            sync = int(instant % (1 << self.regs.sync_shift) == 0)
            out.append((cycle, number, int(i[n]), int(q[n]), sync))
        return out

    def reports(self):
        out = []
        for slot in self.port_order():
            g = slot.grant
            profile = self.regs.profiles[g.profile]
            if slot.immediate:
                out.append(expect.Report(g.channel % self.channels, g.tag, slot.immediate, expect.ALL_FLAGS))
                continue
            if slot.span[0] < GRANT_LEAD_SAMPLES + 70:
                raise ValueError(f"grant {g.tag} window starts too close to the stream start")
            period = 1 << (profile.k - 1)
            positions = self._positions(g.channel)
            arrivals = [(pos, level, (pos - slot.x) * period) for pos, level, _ in positions]
            report = expect.report(g, profile, self.channels, slot.span, arrivals, profile.k)
            if slot.cut:
                report.flags |= expect.OUT_OF_WINDOW
            if report.flags & expect.FOUND:
                report.tolerance = expect.offset_tolerance(profile.k, self.bound_symbol)
            self.apply_limits(slot, report, profile)
            out.append(report)
        return out

    def boundary_indices(self):
        """First sample of every installed boundary, per channel and run between clk resets.

        Returns the indices per (channel, run) and the run of every slot.
        """
        out, runs, run = {}, {}, {}
        for slot in self.slots:
            channel = slot.grant.channel
            run[channel] = run.get(channel, 0) + int(slot.restart)
            runs[id(slot)] = run[channel]
            if slot.boundary is not None:
                period = 1 << (self.regs.profiles[slot.grant.profile].k - 1)
                first = self.first_instant(channel)
                out.setdefault((channel, run[channel]), set()).add(round((slot.boundary - first) / period))
        return out, runs

    def apply_limits(self, slot, report, profile):
        """Zero symbols and flags of a burst that reads across its rate limits."""
        indices, runs = self.boundary_indices()
        indices = indices.get((slot.grant.channel, runs[id(slot)]), ())
        slot.lower, slot.upper = reach.limits(indices, slot.span[1])
        if slot.lower is None and slot.upper is None:
            return
        first = slot.x + MF_DELAY
        if report.flags & expect.FOUND:
            period = 1 << (profile.k - 1)
            first += report.offset / 256 / period
        instants = first + 2.0 * np.arange(slot.grant.length)
        symbols, boundary, window, _ = reach.burst_outcome(first, instants, profile.pre_length,
                                                           slot.grant.length, slot.lower, slot.upper)
        report.flags, report.mask, unbounded = reach.report_flags(report.flags, report.mask, boundary, window)
        if unbounded and report.flags & expect.FOUND:
            report.tolerance = OFFSET_UNBOUNDED

    def port_order(self):
        """Slots in grant port order, which is the queue order of every channel."""
        return sorted(self.slots, key=lambda s: s.grant.cycle)

    def _positions(self, number):
        for slot in self.slots:
            if slot.grant.channel != number:
                continue
            period = 1 << (self.regs.profiles[slot.grant.profile].k - 1)
            for a in slot.arrivals:
                yield slot.x + a.offset / period, 10 ** (a.level_db / 20), a.offset

    # ------------------------------------------------------------------------
    # Files
    # ------------------------------------------------------------------------

    def write(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        header = f"# {self.generator} {self.name}"
        used = sorted({s.grant.channel for s in self.slots})

        lines = [header, f"channels {len(used)}", f"seed {self.seed}"]
        lines += [f"esn0_db {self.esn0_db}", f"rolloff {self.rolloff}"]
        lines += [f"k_{number} {self.rate(number)}" for number in used]
        lines += [f"ts_start {self.ts_start % WRAP}"]
        lines += [f"{key} {value}" for key, value in self.keys.items()]
        e0 = self.soft_e0()
        if e0 is not None:
            lines.append(f"soft_e0 {e0}")
        (folder / "case.txt").write_text("\n".join(lines) + "\n")

        (folder / "regs.txt").write_text(self.regs.text(f"{self.generator} {self.name}"))

        lines = [header, "# cycle channel i q sync"]
        lines += [f"{c} {ch} {i} {q} {s}" for c, ch, i, q, s in self.beats]
        (folder / "samples.txt").write_text("\n".join(lines) + "\n")

        lines = [header, "# cycle channel tag minislot length class profile ir_window"]
        lines += [s.grant.line() for s in sorted(self.slots, key=lambda s: s.grant.cycle)]
        (folder / "grants.txt").write_text("\n".join(lines) + "\n")

        lines = [header, "# channel tag flags mask offset offset_tol symbols"]
        lines += [r.line() for r in self.reports()]
        (folder / "expect.txt").write_text("\n".join(lines) + "\n")

        limited = [s for s in self.port_order() if s.lower is not None or s.upper is not None]
        if limited:
            text = lambda value: "-" if value is None else str(value)  # noqa: E731
            lines = [header, "# channel tag lower upper, first sample of the burst's rate segment and past it"]
            lines += [f"{s.grant.channel} {s.grant.tag} {text(s.lower)} {text(s.upper)}" for s in limited]
            (folder / "limits.txt").write_text("\n".join(lines) + "\n")

        # A grant that no e0 row covers has no soft-symbol bound
        lines = [header, "# channel tag n i q tol"]
        for g, codes in self.expected_symbols():
            if self.grant_e0(g) is None:
                continue
            profile = self.regs.profiles[g.profile]
            sent = burst.points(codes, profile.pre_length, profile.modulation)
            alone = self.esn0_db >= expect.SOFT_POINT_ESN0_DB and self.rms_held(g)
            tolerance = expect.RMS_ONLY_TOLERANCE if alone else SYMBOL_TOLERANCE
            for n, point in enumerate(sent * np.sqrt(2) * UNIT_POINT):
                i, q = round(point.real), round(point.imag)
                lines.append(f"{g.channel} {g.tag} {n} {i} {q} {tolerance}")
        (folder / "symbols.txt").write_text("\n".join(lines) + "\n")
        self.write_fields(folder, header)

    def write_fields(self, folder, header):
        """cfo, power and MER of each found burst with one arrival, with their bounds."""
        from .receiver import receive

        measured = receive(self, fields=True)
        lines = [header, "# channel tag cfo cfo_tol power power_tol mer mer_tol"]
        lines += ["# tolerances of power and mer in 1/256 dB, -1 unchecked"]
        for slot, report in zip(self.port_order(), self.reports()):
            if report.flags != expect.FOUND or len(slot.arrivals) != 1:
                continue
            found, _, power, mer = measured[slot.grant.tag]
            if not found:
                continue
            cfo = round(slot.arrivals[0].cfo * 2**20)
            cfo_tol = CFO_TOLERANCE if self.esn0_db >= 20 else -1
            power_tol = round(POWER_TOLERANCE_DB * 256)
            mer_tol = MER_TOLERANCE if 10 <= mer <= 30 else -1
            lines.append(
                f"{slot.grant.channel} {slot.grant.tag} {cfo} {cfo_tol} "
                f"{round(power)} {power_tol} {round(mer * 256)} {mer_tol}"
            )
        (Path(folder) / "fields.txt").write_text("\n".join(lines) + "\n")

    def soft_e0(self):
        """Noise-free error for the burst RMS bound, the largest of the grants it holds, or None.

        From 60 dB on the bound holds only grants whose data ELD or MELD track. A grant that no
        row of e0 covers is held by no RMS bound and is left out.
        """
        grants = [g for g, _ in self.expected_symbols()]
        if self.esn0_db >= expect.SOFT_POINT_ESN0_DB:
            grants = [g for g in grants if self.rms_held(g)]
        values = [self.grant_e0(g) for g in grants]
        values = [e0 for e0 in values if e0 is not None]
        return max(values) if values else None

    def grant_e0(self, grant):
        profile = self.regs.profiles[grant.profile]
        return expect.soft_e0(profile.detector, profile.modulation, profile.pre_length, grant.length)

    def rms_held(self, grant):
        profile = self.regs.profiles[grant.profile]
        return expect.rms_held(profile.detector, profile.modulation, profile.pre_length, grant.length)

    def expected_symbols(self):
        """Sent symbols of each found burst with one arrival, at high Es/N0 only."""
        if self.esn0_db < SYMBOL_ESN0_DB:
            return
        for slot, report in zip(self.port_order(), self.reports()):
            if report.flags == expect.FOUND and len(slot.arrivals) == 1:
                yield slot.grant, slot.arrivals[0].codes
