"""Constrained-random soak of the arbor-dwt top level at one named seed
(+soak_case=<name>): random sets, commands on chosen cycles, bad tiles,
gaps, backpressure and resets; every beat against the model, STICKY and the
counters against what the specification makes of the events driven.
"""

import random
from collections import Counter, namedtuple
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from arbor_dwt.model.dwt_model import TileConfig, is_legal, legal_configs
from arbor_dwt.tb.apb_regs import (
    CMD_ABORT,
    CMD_START,
    CMD_UPDATE,
    PHASE_IDLE,
    PHASE_LOAD,
    REG_CFG,
    REG_CMD,
    REG_SIZE,
    STICKY_ABORT_DONE,
    STICKY_ALL,
    STICKY_CFG_ERR,
    STICKY_LONG_ERR,
    STICKY_SHORT_ERR,
    STICKY_START_ERR,
    STICKY_TILE_DONE,
    cfg_word,
    size_word,
)
from arbor_dwt.tb.env import describe_cfg, with_changes
from arbor_dwt.tb.pixels import long_segment, short_segment, tile_segment
from arbor_dwt.top.common import (
    OUT_FIFO_DEPTH,
    check_counts,
    describe_phase,
    image,
    place_held_pixel_and_writes,
    reset_and_check,
    reset_config,
    run_at_cycles,
    sequencer_phase,
    settled_cycle,
    start_env,
    tile_cycles,
    wait_until,
)
from cases import images, soak_cases

# ---------------------------------------------------------------------------
# Windows the specification defines, and the bench keeps to
# ---------------------------------------------------------------------------
#
# A beat owns one of the OUT_CREDITS = 32 credits (OUT_FIFO_DEPTH here, the
# same number) from the cycle the read that creates it is issued until it
# transfers on the port (the specification, section Flow control and
# credits): at most 32 beats are reserved or inside the output unit at any
# time. So while fewer than T - 32 of a tile's T beats have transferred, its
# last read has not been issued, its final beat has not been handed to the
# output unit and its boundary has not begun. A command that pulses while
# fewer than T - SAFE_BEATS beats have left therefore lands before the tile's
# last read and before its boundary.
SAFE_BEATS = OUT_FIFO_DEPTH + 8
# Trigger points of commands in the passes leave room for the writes before
# the pulse (three back-to-back writes for a change of the set).
PASS_TRIGGER_BEATS = SAFE_BEATS + 16
# Beats an ABORT in the passes may let out beyond those gone by its pulse:
# the ones owning a credit (32), one read decided on the pulse's edge and the
# credit of the beat leaving on it.
PREFIX_SLACK = OUT_FIFO_DEPTH + 8
# Pixels a change or a START in the load of a short or long tile leaves before
# the tile's last pixel, so that it pulses before the tile ends and its
# boundary follows.
LOAD_TRIGGER_PIXELS = 40
# Events of one tile in the load: the trigger points of a short or long tile
# are spread over its pixels before the margin above.
LOAD_EVENT_SPACING = 12

# The last pixel of a tile starts its load's end; the column pass of level 1
# then reads W x H / 2 words, one per read slot, every second cycle, before the
# row pass creates the first beat (sections Port schedule, Tile FSM). A
# command that pulses within col1_window() cycles after the last pixel lands
# before any beat of the tile exists.


def col1_window(cfg):
    return cfg.width * cfg.height // 2


# An UPDATE the boundary may take or leave pending (section Boundary timing:
# the cycle a boundary consumes PENDING is not visible at the ports). The
# bench writes one only when either outcome gives the next tiles the same set:
# the shadow set is legal and already the set that boundary applies; until the
# boundary after next it changes the shadow only together with an UPDATE. A
# changed shadow set written or an UPDATE with a new set near a boundary would
# make the tile after it depend on that cycle, so the bench writes none there.
#
# Other windows it stays out of, for the same reason: an ABORT in the cycle a
# short tile's pix_last or a long tile's pixel W x H transfers (the ABORT and
# the length error end the tile in the same cycle); an ABORT between a tile's
# last read and the hand-over of its final beat (a marker after the whole
# tile, or none: which one depends on internal cycles); a second ABORT while
# an aborted tile is flushed.

# Kinds of tiles.
GOOD, SHORT, LONG, ABORT_LOAD, ABORT_PASS, RESET = "good", "short", "long", "abort_load", "abort_pass", "reset"

Pulse = namedtuple("Pulse", "cycle phase level clear_near pixels beats")


def weighted(rng, choices):
    names = [name for name, weight in choices if weight > 0]
    weights = [weight for name, weight in choices if weight > 0]
    return rng.choices(names, weights)[0]


def phase_name(pulse):
    return describe_phase(pulse.phase, pulse.level)


MODES = [(mode, signed) for mode in ("rct", "bypass", "gray") for signed in (False, True)]


def mode_name(mode, signed):
    return f"{mode} {'signed' if signed else 'unsigned'}"


# ---------------------------------------------------------------------------
# What the specification makes of the bench's register writes
# ---------------------------------------------------------------------------


class ConfigModel:
    """Shadow set, active set and PENDING as the specification defines them
    (sections Commands, Validation, Boundary timing), from the writes alone."""

    def __init__(self, params):
        self.params = params
        self.power_up()

    def power_up(self):
        self.active = reset_config(self.params)
        self.shadow = self.active
        self.pending = False
        # An UPDATE near the last boundary may still be pending for the next
        # one; one near the coming boundary may be taken there or left.
        self.maybe_pending = False
        self.maybe_next = False
        self.running = False

    def legal(self, cfg):
        return is_legal(cfg, self.params)

    def update(self, cfg):
        self.shadow = cfg
        self.pending = True

    def shadow_only_allowed(self):
        return not self.maybe_pending

    def harmless_update_allowed(self):
        """An UPDATE near the coming boundary changes nothing, taken or left."""
        shadow = self.shadow
        return (
            self.legal(shadow)
            and bool(shadow.enable)
            and (self.pending or shadow == self.active)
            and not self.maybe_next
        )

    def boundary(self):
        """The tile boundary; True when the pending set was rejected."""
        rejected = False
        if self.pending:
            if self.legal(self.shadow):
                self.active = self.shadow
            else:
                rejected = True
        elif self.maybe_pending:
            assert self.shadow == self.active, "bench: shadow set changed while an UPDATE may be pending"
        self.pending = False
        self.maybe_pending = self.maybe_next
        self.maybe_next = False
        self.running = bool(self.active.enable)
        return rejected

    def start(self, with_update):
        """START from IDLE; True when the shadow set was rejected."""
        self.pending = with_update
        self.maybe_pending = self.maybe_next = False
        if not self.legal(self.shadow):
            return True
        self.active = self.shadow
        self.running = bool(self.active.enable)
        return False


# ---------------------------------------------------------------------------
# One tile of the run
# ---------------------------------------------------------------------------


@dataclass
class TileRun:
    index: int
    kind: str
    cfg: TileConfig
    label: str
    segment: object
    expected: object  # the scoreboard's ExpectedTile
    pixel_base: int  # pixel transfers before the tile's first
    beats: int  # beats of the whole tile, W x H
    # Commands that must pulse before the segment's last pixel: (pulse, what).
    before_last_pixel: list = field(default_factory=list)
    # Commands that must pulse by the end of col1_window(): (pulse, what).
    before_first_beat: list = field(default_factory=list)

    @property
    def pixels(self):
        return len(self.segment.words)


class CycleProbe:
    """For a few cycles from now: the sequencer's phase and level and the
    boundary's PENDING clear (seq_phase, seq_level, seq_pending_clr, nets the
    specification names in section Unit interfaces), the pixel count and the
    current tile's beat count. For the event tally and the bench's own
    placement checks only, never for an expected value."""

    def __init__(self, soak, cycles):
        self.env = soak.env
        self.tile = soak.current
        self.samples = {}
        self._task = cocotb.start_soon(self._run(cycles))

    async def _run(self, cycles):
        dut = self.env.dut
        for _ in range(cycles):
            cycle = await settled_cycle(self.env)
            phase, level = sequencer_phase(self.env)
            beats = self.tile.expected.received if self.tile is not None else 0
            self.samples[cycle] = (phase, level, int(dut.seq_pending_clr.value), len(self.env.monitor.pixels), beats)

    async def pulse(self, cycle):
        """The Pulse of a command pulsing in `cycle` (sampled one cycle on)."""
        while cycle + 1 not in self.samples:
            assert not self._task.done(), f"bench: probe ended before cycle {cycle + 1}"
            await settled_cycle(self.env)
        phase, level, _, pixels, beats = self.samples[cycle]
        near = any(self.samples.get(other, (0, 0, 0))[2] for other in range(cycle - 2, cycle + 2))
        return Pulse(cycle, phase, level, near, pixels, beats)


# ---------------------------------------------------------------------------
# The soak
# ---------------------------------------------------------------------------


class Soak:
    """One seed: tiles one after another, each with its random events, the
    expected beats queued on the scoreboard and the expected counts kept as the
    bench goes; checkpoints at quiet moments."""

    def __init__(self, env, case):
        self.env = env
        self.dut = env.dut
        self.case = case
        self.rng = random.Random(case.seed)
        self.params = env.params
        self.config = ConfigModel(env.params)
        self.tally = Counter()
        self.sizes = Counter()
        self.modes = Counter()
        self.legal_sizes = [(cfg.width, cfg.height, cfg.levels) for cfg in legal_configs(env.params)]
        self.size_deck = []
        self.mode_deck = []
        self.current = None
        self.previous = None
        self.fresh = True  # after power-up or reset: IDLE with reset values
        self.longest_hold = 0
        self.after_reset_counts()

    def after_reset_counts(self):
        self.tiles_done = 0
        self.aborts_done = 0
        self.sticky = 0
        self.irq_enable = 0

    # Random choices ------------------------------------------------------------
    def deal(self, deck, fill):
        if not deck:
            deck.extend(fill)
            self.rng.shuffle(deck)
        return deck.pop()

    def legal_set(self, enable=True, dealt=True):
        """A legal set: with `dealt`, sizes and modes not yet sent whole in this
        seed first, then from shuffled decks of all of them; else any."""
        rng = self.rng
        if dealt:
            uncovered = [size for size in self.legal_sizes if size not in self.sizes]
            size = rng.choice(uncovered) if uncovered else self.deal(self.size_deck, self.legal_sizes)
            modes = [mode for mode in MODES if mode_name(*mode) not in self.modes]
            mode, signed = rng.choice(modes) if modes else self.deal(self.mode_deck, MODES)
        else:
            size, (mode, signed) = rng.choice(self.legal_sizes), rng.choice(MODES)
        width, height, levels = size
        cfg = TileConfig(width, height, levels, signed=signed, rct=mode == "rct", gray=mode == "gray", enable=enable)
        assert self.config.legal(cfg)
        return cfg

    def illegal_set(self):
        """A legal set broken by one rule of the specification, section Validation."""
        rng, params = self.rng, self.params
        base = self.legal_set(enable=rng.random() < 0.85, dealt=False)
        sides = [1 << bits for bits in range(3, params.log2_tile + 1)]
        bad_sides = [0, 1, 4, 12, 24, 40, 48, 96, 2 * params.max_tile, 0x8000, 0xFFFF]
        bad_sides = [value for value in bad_sides if value not in sides]
        rules = ["width", "height", "levels_low", "levels_high", "gray_rct"]
        # min(W, H) >> LEVELS < 2 with legal sides and level count.
        thin = [(s, lv) for s in sides for lv in range(1, params.levels_max + 1) if (s >> lv) < 2]
        if thin:
            rules.append("ll_band")
        rule = rng.choice(rules)
        if rule == "width":
            cfg = with_changes(base, width=rng.choice(bad_sides))
        elif rule == "height":
            cfg = with_changes(base, height=rng.choice(bad_sides))
        elif rule == "levels_low":
            cfg = with_changes(base, levels=0)
        elif rule == "levels_high":
            cfg = with_changes(base, levels=rng.randint(params.levels_max + 1, 15))
        elif rule == "gray_rct":
            cfg = with_changes(base, gray=True, rct=True)
        else:
            side, levels = rng.choice(thin)
            other = rng.choice([value for value in sides if value >= side])
            width, height = (side, other) if rng.random() < 0.5 else (other, side)
            cfg = with_changes(base, width=width, height=height, levels=levels)
        assert not self.config.legal(cfg), f"bench: {cfg} is legal"
        self.tally[f"illegal set: {rule}"] += 1
        return cfg

    def new_set(self, allow_stop=True):
        draw = self.rng.random()
        if draw < self.case.illegal_prob:
            return self.illegal_set()
        if allow_stop and draw < self.case.illegal_prob + self.case.stop_prob:
            return self.legal_set(enable=False)
        return self.legal_set()

    def pixels_for(self, cfg):
        rng = self.rng
        draw = rng.random()
        if draw < 0.6:
            kind = "noise"
        elif draw < 0.9:
            kind = rng.choice(images.BASIC_KINDS)
        else:
            kind = f"worst_l{rng.randint(1, cfg.levels)}_{rng.choice(('ll', 'hl', 'lh', 'hh'))}"
        return image(self.env, kind, cfg, seed=rng.getrandbits(32))

    # Register access -----------------------------------------------------------
    async def issue(self, writes, cycles=0):
        """Queue `writes` back to back now; return the Pulse of the cycle after
        the last write's access phase, where a CMD write pulses its commands."""
        env = self.env
        probe = CycleProbe(self, 12 + 4 * len(writes) + cycles)
        before = len(env.monitor.apb_accesses)
        for register, value in writes:
            env.regs.write_nowait(register, value)
        await env.regs.wait_idle()
        accesses = env.monitor.apb_accesses[before:]
        got = [(access.addr, access.wdata) for access in accesses]
        assert got == list(writes), f"bench: APB accesses {got}, wanted {writes}"
        return await probe.pulse(accesses[-1].cycle + 1)

    async def command(self, value):
        return await self.issue([(REG_CMD, value)])

    async def change_set(self, cfg, with_start=False):
        """Write a whole shadow set and UPDATE (with START while busy, which is
        refused); return the UPDATE's pulse."""
        command = CMD_UPDATE | (CMD_START if with_start else 0)
        pulse = await self.issue([(REG_CFG, cfg_word(cfg)), (REG_SIZE, size_word(cfg)), (REG_CMD, command)])
        self.config.update(cfg)
        if with_start:
            self.sticky |= STICKY_START_ERR
        return pulse

    # Waits -----------------------------------------------------------------------
    def allowance(self, cfg):
        """Cycles any one wait of a tile may take, backpressure included."""
        return tile_cycles(cfg, 12) + 20000

    def tile_pixels(self, run):
        return len(self.env.monitor.pixels) - run.pixel_base

    async def at_pixels(self, run, count):
        await wait_until(
            self.env, lambda: self.tile_pixels(run) >= count, self.allowance(run.cfg), f"{run.label}: {count} pixels"
        )

    async def at_beats(self, run, count):
        tile = run.expected
        await wait_until(
            self.env, lambda: tile.received >= count or tile.closed, self.allowance(run.cfg), f"{run.label}: {count} beats"
        )

    async def pixels_sent(self, run):
        await wait_until(self.env, lambda: self.env.source.done, self.allowance(run.cfg), f"{run.label}: pixels sent")
        return self.env.monitor.pixels[-1].cycle

    async def after_last_pixel(self, run, delay):
        last = await self.pixels_sent(run)
        while await settled_cycle(self.env) < last + delay:
            pass

    async def waiting_in_load(self, what):
        """Until pix_ready has been high two cycles in a row after the last pixel
        sent: the block waits in LOAD for the next tile's first pixel, and
        pix_ready stays high until that pixel. Returns the settled cycle."""
        env = self.env
        last = env.monitor.pixels[-1].cycle if env.monitor.pixels else 0
        high = 0
        for _ in range(self.allowance(self.config.active)):
            cycle = await settled_cycle(env)
            high = high + 1 if int(self.dut.pix_ready.value) and cycle > last + 1 else 0
            if high >= 2:
                return cycle
        raise AssertionError(f"{what}: pix_ready never rose for the next tile")

    async def closed(self, run):
        tile = run.expected
        await wait_until(self.env, lambda: tile.closed, self.allowance(run.cfg), f"end of {run.label}")

    async def quiet(self, cfg, what):
        """Every expected beat out, every pixel sent, the last boundary done."""
        env = self.env
        await wait_until(env, lambda: not env.scoreboard.pending and env.source.done, self.allowance(cfg), what)
        wanted = PHASE_LOAD if self.config.running else PHASE_IDLE
        await env.regs.wait_phase(lambda status: status.phase == wanted)
        await env.cycles(4)

    # Checks ------------------------------------------------------------------------
    def check_scoreboard(self, what):
        env = self.env
        assert not env.scoreboard.errors, f"{what}: scoreboard: " + "\n".join(env.scoreboard.errors[:5])
        assert not env.monitor.errors, f"{what}: port monitor: " + "; ".join(env.monitor.errors[:5])

    def check_busy_window(self, run, pulse, what):
        """The command pulsed after the tile's first pixel and before its boundary."""
        assert pulse.pixels - run.pixel_base >= 1, f"bench: {what} pulsed before the first pixel of {run.label}"
        if run.kind in (GOOD, ABORT_PASS, RESET):
            assert pulse.beats < run.beats - SAFE_BEATS, (
                f"bench: {what} pulsed with {pulse.beats} of {run.beats} beats out, too near the boundary"
            )
        else:
            run.before_last_pixel.append((pulse, what))

    def check_deferred(self, run, last_pixel):
        for pulse, what in run.before_last_pixel:
            assert pulse.cycle < last_pixel, (
                f"bench: {what} pulsed in cycle {pulse.cycle}, not before the last pixel of {run.label} ({last_pixel})"
            )
        for pulse, what in run.before_first_beat:
            assert pulse.cycle <= last_pixel + col1_window(run.cfg), (
                f"bench: {what} pulsed in cycle {pulse.cycle}, later than {col1_window(run.cfg)} cycles after "
                f"the last pixel of {run.label} ({last_pixel})"
            )

    async def checkpoint(self, what):
        """At a quiet moment: STICKY, irq, TILE_CNT, ABORT_CNT, the active set
        and PENDING against the bench's count; then STICKY cleared."""
        env = self.env
        await self.quiet(self.config.active, what)
        self.check_scoreboard(what)
        sticky = await env.regs.read_sticky()
        await settled_cycle(env)
        irq = int(self.dut.irq.value)
        assert sticky == self.sticky, f"{what}: STICKY = {sticky:#04x}, expected {self.sticky:#04x}"
        assert irq == int(bool(sticky & self.irq_enable)), (
            f"{what}: irq {irq} with STICKY {sticky:#04x} and IRQ_EN {self.irq_enable:#04x}"
        )
        await check_counts(env, self.tiles_done, self.aborts_done, what)
        await env.check_active(self.config.active, what)
        status = await env.regs.read_status()
        if not self.config.maybe_pending:
            assert status.pending == int(self.config.pending), f"{what}: STATUS {status}, PENDING {self.config.pending}"
        if sticky:
            await env.regs.clear_sticky(STICKY_ALL)
        self.sticky = 0
        assert await env.regs.read_sticky() == 0, f"{what}: STICKY not cleared"
        self.tally["checkpoints"] += 1

    # Stimulus pieces -------------------------------------------------------------------
    async def choose_sink(self, cfg):
        rng, sink = self.rng, self.env.sink
        mode = weighted(rng, self.case.sink_modes)
        # coef_ready changes just after a rising edge, where the port monitor expects it.
        await RisingEdge(self.dut.clk)
        if mode == "ready":
            sink.always_ready()
        elif mode == "random":
            sink.random_ready(rng.choice((0.3, 0.6, 0.9)), seed=rng.getrandbits(32))
        elif mode == "row_holds":
            hold = rng.randint(cfg.width + 1, 4 * cfg.width)
            sink.pattern([(0, hold), (1, rng.randint(cfg.width, 8 * cfg.width))])
            self.longest_hold = max(self.longest_hold, hold)
        else:
            hold = rng.randint(1000, 3000)
            sink.pattern([(0, hold), (1, 1)], repeat=False)
            self.longest_hold = max(self.longest_hold, hold)
        self.tally[f"coef_ready {mode}"] += 1

    async def stopped(self, index):
        """The block is IDLE (stopped by ENABLE 0, or after reset): events of
        IDLE, then a START that lets it take tiles."""
        env, rng, case = self.env, self.rng, self.case
        if self.fresh:
            self.irq_enable = rng.getrandbits(6)
            await env.regs.write_irq_en(self.irq_enable)
        await env.regs.wait_phase(lambda status: status.phase == PHASE_IDLE and not status.busy)
        if rng.random() < case.idle_abort_prob:
            pulse = await self.command(CMD_ABORT)
            self.tally[f"ABORT with no tile in flight, in {phase_name(pulse)}"] += 1
        if rng.random() < case.illegal_start_prob:
            bad = self.illegal_set()
            with_update = rng.random() < 0.3
            self.config.shadow = bad
            await env.regs.write_shadow(bad)
            pulse = await self.command(CMD_START | (CMD_UPDATE if with_update else 0))
            assert self.config.start(with_update), "bench: an illegal set passed"
            self.sticky |= STICKY_CFG_ERR
            self.tally["START rejected (illegal set)"] += 1
            await self.check_still_idle(f"tile {index}: START with an illegal set")
        if rng.random() < case.disabled_start_prob:
            disabled = self.legal_set(enable=False)
            self.config.shadow = disabled
            await env.regs.write_shadow(disabled)
            await self.command(CMD_START)
            assert not self.config.start(False) and not self.config.running
            self.tally["START with ENABLE 0"] += 1
            await self.check_still_idle(f"tile {index}: START with ENABLE 0")
        cfg = self.legal_set()
        with_update = rng.random() < case.start_with_update_prob
        self.config.shadow = cfg
        await env.regs.write_shadow(cfg)
        await self.command(CMD_START | (CMD_UPDATE if with_update else 0))
        assert not self.config.start(with_update) and self.config.running
        self.tally["START with UPDATE" if with_update else "START"] += 1
        self.fresh = False

    async def check_still_idle(self, what):
        # START validates in BOUND (CFG_LAT cycles) and returns to IDLE; a
        # later START must not meet BOUND, where it would be refused.
        await self.env.cycles(16)
        status = await self.env.regs.read_status()
        assert (status.busy, status.phase) == (0, PHASE_IDLE), f"{what}: STATUS {status}, expected IDLE"
        await self.env.check_active(self.config.active, what)

    async def pre_abort(self, previous_good):
        """An ABORT before the tile's first pixel; returns True when the segment
        was started at the first pixel's cycle (the ABORT on that cycle)."""
        env, rng = self.env, self.rng
        variant = weighted(rng, self.case.pre_abort)
        previous = self.previous
        if variant == "final_handed" and previous is not None and previous_good and not previous.expected.closed:
            remaining = rng.randint(1, OUT_FIFO_DEPTH)
            await self.at_beats(previous, previous.beats - remaining)
            # coef_ready changes just after a rising edge, where the port
            # monitor expects it (the wait may have returned at once).
            await RisingEdge(self.dut.clk)
            if not previous.expected.closed:
                # coef_ready low with at most OUT_FIFO_DEPTH beats of the tile
                # left: all of them are handed to the output unit, the
                # boundary follows and the next LOAD raises pix_ready while
                # the final beat waits in the output unit. No tile is in
                # flight then: the ABORT has no effect.
                env.sink.hold_low()
                await wait_until(env, lambda: env.source.done, self.allowance(previous.cfg), "previous pixels")
                await self.waiting_in_load("ABORT after the final beat was handed over")
                assert not previous.expected.closed, "bench: the final beat left with coef_ready low"
                pulse = await self.command(CMD_ABORT)
                assert not previous.expected.closed, "bench: the final beat left with coef_ready low"
                self.tally[f"ABORT after the final beat was handed over, before it left, in {phase_name(pulse)}"] += 1
                await self.choose_sink(self.config.active)
                return False
            variant = "no_tile"
        if variant == "no_tile":
            if previous is not None:
                await self.closed(previous)
                await wait_until(env, lambda: env.source.done, self.allowance(previous.cfg), "previous pixels")
            await env.cycles(rng.choice((0, 0, 1, 2, 3, 5, 8, 13, 30)))
            pulse = await self.command(CMD_ABORT)
            self.tally[f"ABORT with no tile in flight, in {phase_name(pulse)}"] += 1
            return False
        if variant == "first_pixel":
            return True
        return False

    async def start_on_first_pixel_abort(self, run):
        """Start the segment so that its first pixel transfers in the cycle the
        ABORT pulses: ignored, that pixel starts the tile (section Unit
        interfaces, arbor_dwt_ingest)."""
        env = self.env
        # No random gap may delay the first pixel.
        run.segment.gap_prob = 0.0
        await wait_until(env, lambda: env.source.done, self.allowance(run.cfg), "previous pixels")
        now = await self.waiting_in_load(f"{run.label}: ABORT on the first pixel")
        probe = CycleProbe(self, 8)
        before = len(env.monitor.apb_accesses)
        # Queued now: access phase in now + 2, pulse in now + 3. Started now + 2:
        # the pixel is presented after the edge that begins now + 3.
        await run_at_cycles(
            env,
            now,
            {now: [lambda: env.regs.write_nowait(REG_CMD, CMD_ABORT)], now + 2: [lambda: env.source.start([run.segment])]},
        )
        await env.regs.wait_idle()
        await self.at_pixels(run, 1)
        access = env.monitor.apb_accesses[before]
        first = env.monitor.pixels[run.pixel_base]
        assert (access.addr, access.wdata) == (REG_CMD, CMD_ABORT), f"bench: APB access {access}"
        assert first.cycle == access.cycle + 1, (
            f"bench: ABORT pulsed in cycle {access.cycle + 1}, first pixel taken in cycle {first.cycle}"
        )
        pulse = await probe.pulse(first.cycle)
        self.tally[f"ABORT in the cycle of the first pixel, in {phase_name(pulse)}"] += 1

    # The tile -------------------------------------------------------------------------
    def make_tile(self, index, kind, cfg):
        env, rng = self.env, self.rng
        pixels = self.pixels_for(cfg)
        gap = rng.choice(self.case.gap_probs)
        seed = rng.getrandbits(31)
        total = cfg.width * cfg.height
        label = f"#{index} {kind} {describe_cfg(cfg)}"
        scoreboard = env.scoreboard
        if kind == GOOD:
            segment = env.tile(pixels, cfg, label, gap, seed)
        elif kind == SHORT:
            count = rng.choice((1, 2, total - 2, total - 1)) if rng.random() < 0.3 else rng.randint(1, total - 1)
            env.expected(pixels, cfg)
            segment = short_segment(pixels, env.pix_w, count, label, gap, seed)
            scoreboard.expect_marker(label)
        elif kind == LONG:
            extra = rng.choice((1, 2)) if rng.random() < 0.3 else rng.randint(3, total)
            env.expected(pixels, cfg)
            extra_words = tile_segment(self.pixels_for(cfg), env.pix_w).words[:extra]
            segment = long_segment(pixels, env.pix_w, extra_words, label, gap, seed)
            scoreboard.expect_marker(label)
        elif kind == ABORT_LOAD:
            env.expected(pixels, cfg)
            segment = tile_segment(pixels, env.pix_w, label, gap, seed)
            scoreboard.expect_marker(label)
        elif kind == ABORT_PASS:
            segment = tile_segment(pixels, env.pix_w, label, gap, seed)
            scoreboard.expect_aborted(env.expected(pixels, cfg), label)
        else:
            segment = tile_segment(pixels, env.pix_w, label, gap, seed)
            scoreboard.expect_tile(env.expected(pixels, cfg), label)
        if gap:
            self.tally["pixel gaps"] += 1
        return TileRun(
            index=index,
            kind=kind,
            cfg=cfg,
            label=label,
            segment=segment,
            expected=scoreboard.tiles[-1],
            pixel_base=len(env.monitor.pixels),
            beats=total,
        )

    def plan_change(self, run):
        """A change of the shadow set in this tile: (timing, set) or None."""
        rng, case, config = self.rng, self.case, self.config
        if run.kind == RESET and rng.random() < 0.5:
            return None
        if rng.random() >= case.change_prob:
            return None
        timings = list(case.change_timings)
        if run.kind != GOOD:
            # On the last pixel only where the tile is sent whole; in the
            # passes only where it has passes.
            timings = [(name, weight) for name, weight in timings if name in ("load", "shadow_only")]
            if run.kind == ABORT_PASS:
                timings.append(("passes", 3))
        if run.kind in (SHORT, LONG) and run.pixels <= LOAD_TRIGGER_PIXELS + 2 * LOAD_EVENT_SPACING:
            return None
        if not config.shadow_only_allowed():
            timings = [(name, weight) for name, weight in timings if name != "shadow_only"]
        if not timings:
            return None
        timing = weighted(rng, timings)
        return timing, self.new_set(allow_stop=run.kind != RESET)

    def load_point(self, run, slot):
        """A pixel count in the load for the `slot`-th event (0 or 1): any pixel
        but the last for a tile of W x H pixels, early enough to pulse before
        the tile's last pixel for a short or long one (None if it has too few)."""
        rng = self.rng
        if run.kind in (SHORT, LONG):
            last = run.pixels - LOAD_TRIGGER_PIXELS - 2 * LOAD_EVENT_SPACING
            if last < 1:
                return None
            return rng.randint(1, last) + slot * LOAD_EVENT_SPACING
        return rng.randint(1, run.pixels - 2)

    async def do_change(self, run, timing, cfg):
        """Write the planned change at its timing."""
        env, rng = self.env, self.rng
        what = f"{run.label}: change to {describe_cfg(cfg)}"
        if timing == "load":
            await self.at_pixels(run, self.load_point(run, 0))
            pulse = await self.change_set(cfg, with_start=rng.random() < 0.1)
            self.check_busy_window(run, pulse, what)
            self.tally[f"UPDATE in the load, in {phase_name(pulse)}"] += 1
        elif timing == "shadow_only":
            await self.at_pixels(run, self.load_point(run, 0))
            # Without UPDATE the boundary applies the set only if PENDING is set.
            pulse = await self.issue([(REG_CFG, cfg_word(cfg)), (REG_SIZE, size_word(cfg))])
            self.check_busy_window(run, pulse, what)
            applies = self.config.pending
            self.config.shadow = cfg
            self.tally["shadow write without UPDATE, PENDING set" if applies else "shadow write without UPDATE"] += 1
        elif timing == "last_pixel":
            await self.at_pixels(run, self.load_point(run, 0))
            pulse = await self.issue([(REG_CFG, cfg_word(cfg)), (REG_SIZE, size_word(cfg))])
            self.check_busy_window(run, pulse, what)
            await run.segment.tail_waiting.wait()
            await place_held_pixel_and_writes(env, run.segment, [(0, [(REG_CMD, CMD_UPDATE)])])
            self.config.update(cfg)
            self.tally["UPDATE on the last pixel's edge"] += 1
        elif timing == "shadow_last_pixel":
            if not self.config.pending:
                await self.at_pixels(run, self.load_point(run, 0))
                pulse = await self.change_set(cfg)
                self.check_busy_window(run, pulse, what)
                self.tally[f"UPDATE in the load, in {phase_name(pulse)}"] += 1
            other = self.new_set(allow_stop=False)
            register = rng.choice((REG_CFG, REG_SIZE))
            if register == REG_CFG:
                merged = with_changes(
                    self.config.shadow,
                    enable=other.enable,
                    signed=other.signed,
                    rct=other.rct,
                    gray=other.gray,
                    levels=other.levels,
                )
                value = cfg_word(other)
            else:
                merged = with_changes(self.config.shadow, width=other.width, height=other.height)
                value = size_word(other)
            await run.segment.tail_waiting.wait()
            await place_held_pixel_and_writes(env, run.segment, [(0, [(register, value)])])
            self.config.update(merged)
            name = "CFG" if register == REG_CFG else "SIZE"
            self.tally[f"shadow {name} write on the last pixel's edge, PENDING set"] += 1
        else:
            if rng.random() < 0.5:
                delay = rng.randint(0, col1_window(run.cfg) - 32)
                await self.after_last_pixel(run, delay)
                pulse = await self.change_set(cfg)
                run.before_first_beat.append((pulse, what))
            else:
                await self.pixels_sent(run)
                await self.at_beats(run, rng.randint(1, run.beats - PASS_TRIGGER_BEATS))
                pulse = await self.change_set(cfg)
            self.check_busy_window(run, pulse, what)
            self.tally[f"UPDATE in the passes, in {phase_name(pulse)}"] += 1

    async def start_while_busy(self, run, in_passes):
        if in_passes:
            await self.pixels_sent(run)
            await self.at_beats(run, self.rng.randint(0, run.beats - PASS_TRIGGER_BEATS))
        else:
            point = self.load_point(run, 1)
            if point is None:
                return
            await self.at_pixels(run, point)
        pulse = await self.command(CMD_START)
        self.check_busy_window(run, pulse, f"{run.label}: START while busy")
        self.sticky |= STICKY_START_ERR
        self.tally[f"START while busy, in {phase_name(pulse)}"] += 1

    async def boundary_update(self, run):
        """An UPDATE near the tile's boundary that changes nothing, taken or left."""
        rng = self.rng
        if rng.random() < 0.6:
            await self.at_beats(run, run.beats - rng.randint(0, SAFE_BEATS))
        else:
            await self.closed(run)
            await self.env.cycles(rng.randint(0, 20))
        if not self.config.harmless_update_allowed():
            return
        pulse = await self.command(CMD_UPDATE)
        self.config.maybe_next = True
        self.tally[f"UPDATE at the boundary, in {phase_name(pulse)}"] += 1
        if pulse.clear_near:
            self.tally["UPDATE within a cycle of the boundary consuming PENDING"] += 1

    async def reset_in(self, run):
        """rst_n during the tile, asserted just after a rising edge; then idle
        ports and reset values, and the bench starts over."""
        env, rng = self.env, self.rng
        where = rng.choice(("load", "passes", "after_last"))
        if where == "load":
            await self.at_pixels(run, rng.randint(1, run.pixels))
        elif where == "passes":
            await self.pixels_sent(run)
            await self.at_beats(run, rng.randint(0, run.beats))
        else:
            await self.after_last_pixel(run, rng.randint(0, 2 * col1_window(run.cfg)))
        await RisingEdge(self.dut.clk)
        await ReadWrite()
        self.dut.rst_n.value = 0
        phase, level = sequencer_phase(env)
        self.tally[f"reset in {describe_phase(phase, level)}"] += 1
        await reset_and_check(env, f"{run.label}: reset in {describe_phase(phase, level)}")
        self.config.power_up()
        self.after_reset_counts()
        self.fresh = True
        self.previous = None

    async def abort_in_load(self, run):
        """ABORT from the pixel after the first to the end of the column pass of
        level 1: the marker is the tile's only beat."""
        rng = self.rng
        where = rng.choice(("mid", "mid", "last_pixel", "after_last"))
        if where == "mid":
            await self.at_pixels(run, rng.randint(1, run.pixels - 1))
            pulse = await self.command(CMD_ABORT)
            assert pulse.pixels - run.pixel_base >= 1, "bench: ABORT before the first pixel"
            run.before_first_beat.append((pulse, "ABORT in the load"))
            # The rest of the tile, its last pixel held until now, is dropped.
            run.segment.release_tail(1)
            self.tally[f"ABORT in the load, in {phase_name(pulse)}"] += 1
            return
        offset = -1 if where == "last_pixel" else rng.choice((rng.randint(0, 12), rng.randint(0, col1_window(run.cfg) - 2)))
        await run.segment.tail_waiting.wait()
        probe = CycleProbe(self, max(offset, 0) + 40)
        pixel_cycle, (access_cycle,) = await place_held_pixel_and_writes(
            self.env, run.segment, [(offset, [(REG_CMD, CMD_ABORT)])]
        )
        pulse = await probe.pulse(access_cycle + 1)
        run.before_first_beat.append((pulse, "ABORT after the last pixel"))
        if where == "last_pixel":
            self.tally[f"ABORT in the cycle of the last pixel, in {phase_name(pulse)}"] += 1
        else:
            self.tally[f"ABORT {pulse.cycle - pixel_cycle} cycles after the last pixel, in {phase_name(pulse)}"] += 1

    async def abort_in_passes(self, run):
        """ABORT in the passes before the last read: a prefix of the tile, then
        the marker."""
        rng = self.rng
        await self.pixels_sent(run)
        cfg = run.cfg
        # The beats of the levels before each later level, where the passes of
        # that level begin (DRAIN, COL(k)).
        level_starts, done = [], 0
        for level in range(1, cfg.levels):
            done += 3 * (cfg.width >> level) * (cfg.height >> level)
            level_starts.append(done)
        starts = [count for count in level_starts if count <= run.beats - PASS_TRIGGER_BEATS]
        if starts and rng.random() < 0.35:
            count = rng.choice(starts)
        else:
            count = rng.randint(1, run.beats - PASS_TRIGGER_BEATS)
        await self.at_beats(run, count)
        pulse = await self.command(CMD_ABORT)
        self.check_busy_window(run, pulse, "ABORT in the passes")
        self.tally[f"ABORT in the passes, in {phase_name(pulse)}"] += 1
        await self.closed(run)
        prefix = run.expected.received - 1
        assert prefix <= pulse.beats + PREFIX_SLACK, (
            f"{run.label}: {prefix} beats before the marker, {pulse.beats} had left at the ABORT: "
            f"reads went on after it"
        )

    async def abort_after_error(self, run):
        """ABORT once a short tile has ended (MARK, BOUND) or a long one is
        being dropped (MARK, DISCARD): no tile in flight, no effect."""
        rng = self.rng
        if run.kind == SHORT:
            await run.segment.tail_waiting.wait()
            if run.pixels == 1:
                # The held pixel is the tile's first: it can only be placed
                # once the block waits for it in LOAD.
                await self.waiting_in_load(f"{run.label}: its only pixel")
            probe = CycleProbe(self, 48)
            _, (access_cycle,) = await place_held_pixel_and_writes(
                self.env, run.segment, [(rng.randint(0, 5), [(REG_CMD, CMD_ABORT)])]
            )
            pulse = await probe.pulse(access_cycle + 1)
            self.tally[f"ABORT after a short tile's pix_last, in {phase_name(pulse)}"] += 1
        else:
            await self.at_pixels(run, run.beats + rng.randint(0, max(0, run.pixels - run.beats - 1)))
            pulse = await self.command(CMD_ABORT)
            error_cycle = self.env.monitor.pixels[run.pixel_base + run.beats - 1].cycle
            assert pulse.cycle > error_cycle, "bench: ABORT not after the long tile's pixel W x H"
            self.tally[f"ABORT after a long tile's error, in {phase_name(pulse)}"] += 1

    def choose_kind(self):
        return weighted(self.rng, self.case.tile_kinds)

    def account(self, run):
        """TILE_CNT, ABORT_CNT and STICKY as the specification makes them of the tile."""
        if run.kind == GOOD:
            self.tiles_done += 1
            self.sticky |= STICKY_TILE_DONE
            cfg = run.cfg
            self.sizes[(cfg.width, cfg.height, cfg.levels)] += 1
            mode = "gray" if cfg.gray else ("rct" if cfg.rct else "bypass")
            self.modes[mode_name(mode, cfg.signed)] += 1
        elif run.kind != RESET:
            self.aborts_done += 1
            self.sticky |= STICKY_ABORT_DONE
            if run.kind == SHORT:
                self.sticky |= STICKY_SHORT_ERR
            elif run.kind == LONG:
                self.sticky |= STICKY_LONG_ERR
        self.tally[f"tiles {run.kind}"] += 1

    async def episode(self, index):
        env, rng, case = self.env, self.rng, self.case
        kind = self.choose_kind()
        previous = self.previous
        previous_good = previous is not None and previous.kind == GOOD
        if not self.fresh:
            if self.config.boundary():
                self.sticky |= STICKY_CFG_ERR
                self.tally["set rejected at a boundary"] += 1
        if (index and index % case.checkpoint_every == 0) or kind == RESET:
            await self.checkpoint(f"before tile {index}")
        first_pixel_abort = False
        if not self.config.running:
            if not self.fresh:
                await wait_until(env, lambda: env.source.done, self.allowance(self.config.active), "pixels sent")
                self.tally["stopped by ENABLE 0"] += 1
            await self.stopped(index)
        else:
            first_pixel_abort = await self.pre_abort(previous_good)
        cfg = self.config.active
        if rng.random() < case.sink_change_prob:
            await self.choose_sink(cfg)
        run = self.make_tile(index, kind, cfg)
        self.current = run
        change = self.plan_change(run)
        start_error = kind != RESET and rng.random() < case.start_error_prob
        held = change is not None and change[0] in ("last_pixel", "shadow_last_pixel")
        if kind == ABORT_LOAD or (kind == SHORT and rng.random() < 0.5) or held:
            run.segment.hold_tail = 1
        if first_pixel_abort and kind in (GOOD, SHORT, LONG) and run.pixels > run.segment.hold_tail:
            await self.start_on_first_pixel_abort(run)
        else:
            env.source.start([run.segment])

        if start_error and rng.random() < 0.5:
            await self.start_while_busy(run, in_passes=False)
            start_error = False
        if change is not None:
            await self.do_change(run, *change)
        if kind == ABORT_LOAD:
            await self.abort_in_load(run)
        elif kind == SHORT and run.segment.hold_tail:
            await self.abort_after_error(run)
        elif kind == LONG and rng.random() < 0.5:
            await self.abort_after_error(run)
        elif kind == RESET:
            await self.reset_in(run)
            return
        last_pixel = await self.pixels_sent(run)
        self.check_deferred(run, last_pixel)
        if start_error and kind in (GOOD, ABORT_PASS):
            await self.start_while_busy(run, in_passes=True)
        if kind == ABORT_PASS:
            await self.abort_in_passes(run)
        if kind == GOOD and rng.random() < case.boundary_update_prob:
            await self.boundary_update(run)
        self.account(run)
        self.previous = run

    # The run ---------------------------------------------------------------------
    async def run(self):
        for index in range(self.case.episodes):
            await self.episode(index)
        if not self.fresh:
            if self.config.boundary():
                self.sticky |= STICKY_CFG_ERR
                self.tally["set rejected at a boundary"] += 1
        await self.checkpoint("end of the seed")
        await self.env.finish()

    def report(self):
        env, case = self.env, self.case
        log = env.log
        tiles = sum(count for name, count in self.tally.items() if name.startswith("tiles "))
        log.info(
            f"soak {case.name} (seed {case.seed:#010x}, PIX_W {case.pix_w}): {tiles} tiles in "
            f"{env.monitor.cycle:,} cycles, {env.scoreboard.beat_count:,} beats checked, "
            f"{len(env.monitor.pixels):,} pixels taken"
        )
        log.info(
            f"soak {case.name}: sizes and level counts {len(self.sizes)} of {len(self.legal_sizes)} legal "
            f"(tiles sent whole); modes {dict(sorted(self.modes.items()))}; longest coef_ready hold "
            f"{self.longest_hold} cycles"
        )
        missing = [size for size in self.legal_sizes if size not in self.sizes]
        if missing:
            log.info(f"soak {case.name}: sizes not sent whole in this seed: {missing}")
        log.info(f"soak {case.name}: event tally:")
        for name, count in sorted(self.tally.items()):
            log.info(f"    {count:5d}  {name}")


@cocotb.test()
async def test_soak(dut):
    """One seed of the soak (+soak_case=<name>): every beat against the model,
    the counters and sticky bits against the bench's count at checkpoints and
    at the end."""
    case = soak_cases.by_name(cocotb.plusargs["soak_case"])
    env = await start_env(dut, case.episodes * 60000 + 200000)
    assert case.pix_w == env.pix_w, f"case {case.name} needs PIX_W={case.pix_w}, the build has {env.pix_w}"
    soak = Soak(env, case)
    try:
        await soak.run()
    finally:
        soak.report()
