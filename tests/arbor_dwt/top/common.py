"""Steps shared by the top-level cocotb tests of arbor-dwt: start-up, waits on
pixels, beats and phases, register checks, reset in operation, placing APB
accesses on chosen cycles, and per-cycle traces of the sequencer's phase and
of the output FIFO's fill.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge, Timer

from cases import images
from arbor_dwt.model.dwt_model import TileConfig
from arbor_dwt.tb.apb_regs import (
    ID_VALUE,
    PHASE_LOAD,
    PHASE_NAMES,
    REG_ABORT_CNT,
    REG_ACT_CFG,
    REG_ACT_SIZE,
    REG_CFG,
    REG_CMD,
    REG_ID,
    REG_IRQ_EN,
    REG_PARAM,
    REG_SIZE,
    REG_STATUS,
    REG_STICKY,
    REG_TILE_CNT,
    REG_VERSION,
    VERSION_VALUE,
    cfg_word,
    size_word,
)
from arbor_dwt.tb.env import DwtEnv

# Depth of the output FIFO in beats (the specification, section Flow control
# and credits).
OUT_FIFO_DEPTH = 32


def reset_config(params):
    """Shadow and active set after reset (the specification, section Register map)."""
    return TileConfig(
        width=params.max_tile,
        height=params.max_tile,
        levels=params.levels_max,
        signed=False,
        rct=True,
        gray=False,
        enable=False,
    )


# ---------------------------------------------------------------------------
# Start-up and waits
# ---------------------------------------------------------------------------


def tile_cycles(cfg, slowdown=1.0):
    """Generous cycle allowance of one tile: load, passes and boundary at full rate, times slowdown."""
    return int((4 * cfg.width * cfg.height + 1500) * slowdown)


async def start_env(dut, watchdog_cycles):
    env = DwtEnv(dut)
    env.start_watchdog(watchdog_cycles)
    await env.reset()
    return env


def image(env, kind, cfg, seed=1):
    return images.make(kind, cfg.width, cfg.height, env.pix_w, cfg.signed, seed)


async def wait_until(env, condition, max_cycles, what):
    for _ in range(max_cycles):
        if condition():
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{what}: not reached within {max_cycles} cycles")


async def wait_pixels(env, count, max_cycles=200000):
    """Until `count` pixels have transferred since the start of the test."""
    await wait_until(env, lambda: len(env.monitor.pixels) >= count, max_cycles, f"{count} pixels taken")


def expected_tile(env, label):
    """The scoreboard's expected tile of that label."""
    return next(tile for tile in env.scoreboard.tiles if tile.label == label)


async def wait_beats_of(env, label, count, max_cycles=200000):
    """Until the expected tile `label` has received `count` beats."""
    tile = expected_tile(env, label)
    await wait_until(env, lambda: tile.received >= count or tile.closed, max_cycles, f"{count} beats of {label}")


async def wait_closed(env, label, max_cycles=200000):
    tile = expected_tile(env, label)
    await wait_until(env, lambda: tile.closed, max_cycles, f"end of {label}")


def sequencer_phase(env):
    """(PHASE, LEVEL) as the sequencer drives them to the registers (seq_phase,
    seq_level: the specification, section Unit interfaces)."""
    return int(env.dut.seq_phase.value), int(env.dut.seq_level.value)


def describe_phase(phase, level):
    return f"{PHASE_NAMES[phase]}({level})" if level else PHASE_NAMES[phase]


def entered(phase, level=None, after=None):
    """A wait_for_phase condition: that phase, at that level (any when None),
    entered from the phase `after` (any when None)."""

    def accept(current, current_level, previous):
        return (
            current == phase
            and (level is None or current_level == level)
            and (after is None or previous == after)
        )

    return accept


async def wait_for_phase(env, accept, what, max_cycles=200000, settled=True):
    """Until a cycle whose (phase, level, previous phase) accept() takes, the
    previous phase being the last different one seen since the call; returns
    (phase, level, cycle number). With settled, returns at the falling edge of
    that cycle, once the port monitor has counted it: an APB access queued now
    has its access phase two cycles later. Otherwise returns just after the
    rising edge that begins that cycle, with the flops settled and inputs still
    writable: a reset asserted now falls in that phase, before the monitor
    samples the cycle."""
    previous = None
    current = None
    for _ in range(max_cycles):
        if settled:
            await settled_cycle(env)
        else:
            await RisingEdge(env.dut.clk)
            await ReadWrite()
        phase, level = sequencer_phase(env)
        if current is not None and phase != current:
            previous = current
        current = phase
        if accept(phase, level, previous):
            # The monitor counts a cycle at its falling edge.
            return phase, level, env.monitor.cycle if settled else env.monitor.cycle + 1
    raise AssertionError(f"{what}: phase not reached within {max_cycles} cycles")


# ---------------------------------------------------------------------------
# Registers
# ---------------------------------------------------------------------------


async def check_idle_ports(env, what):
    await FallingEdge(env.dut.clk)
    for name in ("pix_ready", "coef_valid", "irq"):
        assert int(getattr(env.dut, name).value) == 0, f"{what}: {name} high"


def reset_register_values(env):
    """Every register's value after reset (the specification, section Register map)."""
    params = env.params
    param_word = params.pix_w | (params.coef_w << 8) | (params.levels_max << 16) | (params.log2_tile << 24)
    after_reset = reset_config(params)
    return {
        REG_ID: ID_VALUE,
        REG_PARAM: param_word,
        REG_CFG: cfg_word(after_reset),
        REG_SIZE: size_word(after_reset),
        REG_CMD: 0,
        REG_STATUS: 0,
        REG_ACT_CFG: cfg_word(after_reset),
        REG_ACT_SIZE: size_word(after_reset),
        REG_STICKY: 0,
        REG_IRQ_EN: 0,
        REG_TILE_CNT: 0,
        REG_ABORT_CNT: 0,
        REG_VERSION: VERSION_VALUE,
    }


async def check_registers(env, what, changed=None):
    """Every register at its reset value except those given in `changed`."""
    expected = reset_register_values(env)
    expected.update(changed or {})
    for offset, value in expected.items():
        got = await env.regs.read(offset)
        assert got == value, f"{what}: register {offset:#04x} reads {got:#010x}, expected {value:#010x}"
        assert env.regs.last_pslverr == 0, f"{what}: PSLVERR on mapped register {offset:#04x}"


async def check_counts(env, tiles, aborts, what):
    tile_count = await env.regs.read_tile_cnt()
    abort_count = await env.regs.read_abort_cnt()
    assert (tile_count, abort_count) == (tiles, aborts), (
        f"{what}: TILE_CNT, ABORT_CNT = {tile_count}, {abort_count}, expected {tiles}, {aborts}"
    )


async def check_waiting_for_pixels(env, what):
    """After the last tile the block is enabled and back in LOAD, pix_ready high."""
    status = await env.regs.read_status()
    assert status.busy == 1 and status.phase == PHASE_LOAD, (
        f"{what}: STATUS busy {status.busy} phase {PHASE_NAMES[status.phase]}, expected LOAD"
    )
    assert int(env.dut.pix_ready.value) == 1, f"{what}: pix_ready low while waiting in LOAD"


async def reset_and_check(env, what):
    """Reset in operation, then: idle ports and reset values, as after power-up."""
    env.scoreboard.close_at_reset(what)
    await env.reset(cycles=3)
    await check_idle_ports(env, f"{what}: first clock after release")
    await check_registers(env, what)
    await env.cycles(50)
    assert int(env.dut.pix_ready.value) == 0 and int(env.dut.coef_valid.value) == 0, f"{what}: block not idle"


# ---------------------------------------------------------------------------
# APB accesses on chosen cycles
# ---------------------------------------------------------------------------


async def settled_cycle(env):
    """Wait for the next falling edge and return its cycle number, read once the
    port monitor has counted that edge. An access queued or a pixel released
    now counts from that edge."""
    await FallingEdge(env.dut.clk)
    await Timer(1, unit="ps")
    return env.monitor.cycle


async def traced_cycle(env):
    """Wait for the next falling edge and return its cycle number once every
    per-cycle trace (PhaseTrace, FifoTrace) has sampled that cycle."""
    cycle = await settled_cycle(env)
    await Timer(1, unit="ps")
    return cycle


async def write_now(env, offset, value):
    """Queue a write in the current settled cycle, wait for it and return the
    cycle of its access phase, from the port records. The master drives the
    setup phase after the next rising edge and the access phase after the one
    after it; a command pulses in the cycle after the access phase."""
    accesses_before = len(env.monitor.apb_accesses)
    env.regs.write_nowait(offset, value)
    await env.regs.wait_idle()
    access = env.monitor.apb_accesses[accesses_before]
    assert access.write and access.addr == offset, f"bench: unexpected APB access {access}"
    return access.cycle


async def write_on_held_pixel(env, segment, offset, value, pixel_offset=0):
    """Write `value` to `offset` with its APB access phase `pixel_offset` cycles
    before the transfer of the segment's first held-back pixel (0: both on the
    same rising edge), and check from the port records that they fell so."""
    await segment.tail_waiting.wait()
    await env.regs.wait_idle()
    await RisingEdge(env.dut.clk)
    await FallingEdge(env.dut.clk)
    taken_before = len(env.monitor.pixels)
    accesses_before = len(env.monitor.apb_accesses)
    env.regs.write_nowait(offset, value)
    # The master drives the setup phase after the next rising edge and the
    # access phase after the one after it.
    segment.release_tail(2 + pixel_offset)
    await env.regs.wait_idle()
    await wait_until(env, lambda: len(env.monitor.pixels) > taken_before, 1000, "held pixel taken")
    access = env.monitor.apb_accesses[accesses_before]
    pixel = env.monitor.pixels[taken_before]
    assert access.write and access.addr == offset, f"bench: unexpected APB access {access}"
    assert pixel.cycle - access.cycle == pixel_offset, (
        f"bench could not place the access: access phase in cycle {access.cycle}, "
        f"held pixel taken in cycle {pixel.cycle}, wanted offset {pixel_offset} "
        f"(pix_ready low when the pixel was presented?)"
    )
    return access.cycle


# The end of a tile's load, its last read and the boundary consuming PENDING
# cannot be seen at the ports. Tests that sweep a command over such an event
# release the held last pixel of every swept tile on a cycle of the same
# parity, because the read/write slot toggle runs free: with coef_ready high
# every swept tile then has the timing of the reference tile.
SWEEP_PIXEL_PARITY = 0


async def run_at_cycles(env, now, actions):
    """Call the actions of {cycle: [action, ...]} at their cycles; `now` is the
    current settled cycle."""
    remaining = sorted(actions.items())
    assert not remaining or remaining[0][0] >= now, f"bench: action for cycle {remaining[0][0]} before {now}"
    cycle = now
    while remaining:
        while remaining and remaining[0][0] == cycle:
            for action in remaining.pop(0)[1]:
                action()
        if remaining:
            cycle = await settled_cycle(env)
            assert cycle <= remaining[0][0], f"bench: cycle {remaining[0][0]} passed without its action"


async def place_held_pixel_and_writes(env, segment, write_groups):
    """Release the held last pixel of `segment` on a cycle of the sweep parity and
    queue each group of writes so that its first access phase falls `offset`
    cycles after that pixel's transfer (write_groups: [(offset, [(register,
    value), ...])], a group's writes back to back). Returns the pixel's cycle
    and the access cycle of every write, checked from the port records."""
    await segment.tail_waiting.wait()
    await env.regs.wait_idle()
    taken_before = len(env.monitor.pixels)
    accesses_before = len(env.monitor.apb_accesses)
    now = await settled_cycle(env)
    # The master drives the setup phase after the next rising edge and the
    # access phase after the one after it; a released pixel is presented
    # after the next rising edge.
    earliest = now + 1
    for offset, _ in write_groups:
        earliest = max(earliest, now + 2 - offset)
    pixel_cycle = earliest + ((earliest - SWEEP_PIXEL_PARITY) % 2)
    actions = {pixel_cycle - 1: [lambda: segment.release_tail(1)]}
    for offset, writes in write_groups:
        for register, value in writes:
            actions.setdefault(pixel_cycle + offset - 2, []).append(
                lambda register=register, value=value: env.regs.write_nowait(register, value)
            )
    await run_at_cycles(env, now, actions)
    await env.regs.wait_idle()
    await wait_until(env, lambda: len(env.monitor.pixels) > taken_before, 1000, "held pixel taken")
    pixel = env.monitor.pixels[taken_before]
    assert pixel.last and pixel.cycle == pixel_cycle, (
        f"bench could not place the held last pixel: taken in cycle {pixel.cycle} (last {pixel.last}), "
        f"wanted {pixel_cycle}"
    )
    accesses = env.monitor.apb_accesses[accesses_before:]
    wanted = [(register, value) for _, writes in write_groups for register, value in writes]
    got = [(access.addr, access.wdata) for access in accesses]
    assert got == wanted, f"bench: APB accesses {accesses}, wanted writes {wanted}"
    return pixel_cycle, [access.cycle for access in accesses]


def final_beat_after(env, cycle):
    """Cycle of the first beat with coef_last and no abort after `cycle`."""
    for beat_cycle, beat in env.monitor.beats:
        if beat_cycle > cycle and beat.last and not beat.abort:
            return beat_cycle
    raise AssertionError(f"no final beat after cycle {cycle}")


# ---------------------------------------------------------------------------
# Per-cycle traces of internal nets named by the specification
# ---------------------------------------------------------------------------


class PhaseTrace:
    """STATUS.PHASE and STATUS.LEVEL in every cycle, as the sequencer drives them
    to the registers (seq_phase, seq_level, the specification, section Unit
    interfaces). A STATUS read over APB takes two cycles and may miss a
    one-cycle phase; this sees each cycle."""

    def __init__(self, env):
        self.env = env
        self.phases = {}
        self.levels = {}
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            cycle = await settled_cycle(self.env)
            self.phases[cycle], self.levels[cycle] = sequencer_phase(self.env)

    def runs(self, first, last):
        """The phases of cycles first .. last, each run of equal phases once."""
        runs = []
        for cycle in range(first, last + 1):
            phase = self.phases[cycle]
            if not runs or runs[-1] != phase:
                runs.append(phase)
        return runs

    def at(self, cycle):
        """(phase, level) in that cycle."""
        return self.phases[cycle], self.levels[cycle]

    def phase_before(self, cycle):
        """The last phase different from that of `cycle`, seen before it (None if none)."""
        phase = self.phases[cycle]
        earlier = cycle - 1
        while earlier in self.phases:
            if self.phases[earlier] != phase:
                return self.phases[earlier]
            earlier -= 1
        return None


class FifoTrace:
    """The output FIFO's traffic in every cycle: beats the sequencer hands to the
    output unit (seq_beat_lo_valid, seq_beat_hi_valid), markers (seq_mark) and
    sequencer memory reads (seq_mem_ce without seq_mem_we), all nets named by
    the specification, section Unit interfaces. With the beats that transferred
    at the port, this gives the FIFO's fill after every cycle. Counts from
    its creation; not meant to span a reset."""

    def __init__(self, env):
        self.env = env
        self.entered = 0
        self.transferred_before = len(env.monitor.beats)
        self.fill = {}
        self.reads = set()
        self.marks = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            cycle = await settled_cycle(self.env)
            if not int(dut.rst_n.value):
                continue
            self.entered += int(dut.seq_beat_lo_valid.value) + int(dut.seq_beat_hi_valid.value)
            if int(dut.seq_mark.value):
                self.entered += 1
                self.marks.append(cycle)
            if int(dut.seq_mem_ce.value) and not int(dut.seq_mem_we.value):
                self.reads.add(cycle)
            self.fill[cycle] = self.entered - (len(self.env.monitor.beats) - self.transferred_before)

    def largest_fill(self):
        return max(self.fill.values(), default=0)

    def reads_between(self, first, last):
        return sorted(cycle for cycle in self.reads if first <= cycle <= last)

    def marks_between(self, first, last):
        return [cycle for cycle in self.marks if first <= cycle <= last]
