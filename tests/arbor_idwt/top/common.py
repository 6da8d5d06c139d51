"""Steps shared by arbor_idwt's top-level cocotb tests: start-up, images and
beats, waits on tiles and phases, register checks, reset in operation,
placing a held beat and APB accesses on chosen cycles, and a per-cycle trace
of internal nets that the specification names (unit outputs wired at the
top level: iseq_phase, iseq_level, ireg_abort, ild_done, iseq_pix_valid,
iseq_pix_last, iseq_mark).

arbor-dwt's generic waits and APB placement helpers are reused by import.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

from arbor_dwt.top.common import check_registers as check_dwt_registers
from arbor_dwt.top.common import (  # noqa: F401 (re-exported for the tests)
    check_counts,
    reset_config,
    describe_phase,
    entered,
    expected_tile,
    run_at_cycles,
    settled_cycle,
    wait_closed,
    wait_pixels,
    wait_until,
    write_now,
)
from arbor_idwt.model import idwt_model
from arbor_idwt.tb.apb_regs import ID_VALUE, PHASE_LOAD, PHASE_NAMES, REG_ID, REG_VERSION, VERSION_VALUE
from arbor_idwt.tb.env import IdwtEnv
from cases import images

OUT_FIFO_DEPTH = idwt_model.OUT_FIFO_DEPTH


# ---------------------------------------------------------------------------
# Start-up, images, beats
# ---------------------------------------------------------------------------


def tile_cycles(cfg, slowdown=1.0):
    """Generous cycle allowance of one tile: load, passes and boundary at full rate, times slowdown."""
    return int((5 * cfg.width * cfg.height + 1500) * slowdown)


async def start_env(dut, watchdog_cycles):
    env = IdwtEnv(dut)
    env.start_watchdog(watchdog_cycles)
    await env.reset()
    return env


def image(env, kind, cfg, seed=1):
    return images.make(kind, cfg.width, cfg.height, env.pix_w, cfg.signed, seed)


def good_tile(env, cfg, label, image_seed, kind="noise", order=idwt_model.ORDER_EMISSION, **run_args):
    """Expect a good tile of an image kind and return the run that sends it
    (run_args: gap_prob, seed of the gaps, hold_tail)."""
    return env.tile(image(env, kind, cfg, image_seed), cfg, label, order=order, order_seed=image_seed, **run_args)


# Pixels that fill the output path: OUT_FIFO_DEPTH in the FIFO and one in the
# output register (a pixel leaving the FIFO for the register returns its credit).
OUTPUT_PATH_PIXELS = idwt_model.OUT_FIFO_DEPTH + 1


def stall_with_full_fifo(env, tile_pixels):
    """pix_ready low once the next tile (tile_pixels pixels) has only its last
    OUTPUT_PATH_PIXELS left to transfer: they all fit the output path, so its
    passes finish, and the FIFO stays full (no credit) until pix_ready returns."""
    env.sink.stall_when_waiting(env.monitor, len(env.monitor.pixels) + tile_pixels - OUTPUT_PATH_PIXELS, 10**6)


async def send(env, runs):
    """Send runs of beats and wait until the source has sent them all."""
    env.source.start(runs)
    await env.source.wait_done()


# ---------------------------------------------------------------------------
# Internal nets and their per-cycle trace
# ---------------------------------------------------------------------------


def net(env, name):
    """An internal net of the top level named by the specification."""
    handle = getattr(env.dut, name, None)
    assert handle is not None, f"the top level has no net '{name}' (the specification's unit output)"
    return handle


def sequencer_phase(env):
    """(PHASE, LEVEL) as the sequencer drives them to the registers."""
    return int(net(env, "iseq_phase").value), int(net(env, "iseq_level").value)


class NetTrace:
    """Values of named internal nets in every cycle, sampled once the port
    monitor has counted the cycle: {name: {cycle: value}}. Out of reset only."""

    def __init__(self, env, names=("iseq_phase", "iseq_level")):
        self.env = env
        self.handles = {name: net(env, name) for name in names}
        self.values = {name: {} for name in names}
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            cycle = await settled_cycle(self.env)
            if not int(self.env.dut.rst_n.value):
                continue
            for name, handle in self.handles.items():
                self.values[name][cycle] = int(handle.value)

    def at(self, name, cycle):
        return self.values[name].get(cycle)

    def high_cycles(self, name, first=0, last=None):
        """Cycles in first .. last in which the net was non-zero."""
        return sorted(c for c, v in self.values[name].items() if v and c >= first and (last is None or c <= last))

    def phase_at(self, cycle):
        return self.values["iseq_phase"].get(cycle), self.values["iseq_level"].get(cycle)

    def phase_runs(self, first, last):
        """The (phase, level) of cycles first .. last, each run of equal values once."""
        runs = []
        for cycle in range(first, last + 1):
            value = self.phase_at(cycle)
            if value[0] is None:
                continue
            if not runs or runs[-1] != value:
                runs.append(value)
        return runs


async def wait_for_phase(env, accept, what, max_cycles=200000, settled=True):
    """Until a cycle whose (phase, level) accept() takes; returns (phase,
    level, cycle). With settled, returns at the falling edge of that cycle
    once the monitor has counted it (an APB access queued now has its access
    phase two cycles later); otherwise just after the rising edge that begins
    it, inputs still writable (a reset asserted now falls in that phase)."""
    for _ in range(max_cycles):
        if settled:
            await settled_cycle(env)
        else:
            await RisingEdge(env.dut.clk)
            await ReadWrite()
        phase, level = sequencer_phase(env)
        if accept(phase, level):
            return phase, level, env.monitor.cycle if settled else env.monitor.cycle + 1
    raise AssertionError(f"{what}: phase not reached within {max_cycles} cycles")


def in_phase(phase, level=None):
    return lambda current, current_level: current == phase and (level is None or current_level == level)


# ---------------------------------------------------------------------------
# Registers
# ---------------------------------------------------------------------------


async def check_idle_ports(env, what):
    await FallingEdge(env.dut.clk)
    for name in ("pix_valid", "coef_ready", "irq"):
        assert int(getattr(env.dut, name).value) == 0, f"{what}: {name} high"


def register_changes(changed=None):
    """What this block's reset values add to arbor-dwt's (same layout but for
    ID and VERSION), with `changed` on top."""
    values = {REG_ID: ID_VALUE, REG_VERSION: VERSION_VALUE}
    values.update(changed or {})
    return values


async def check_registers(env, what, changed=None):
    """Every register at its reset value (the specification, section Register
    map) except those given in `changed`."""
    await check_dwt_registers(env, what, register_changes(changed))


async def check_status(env, what, busy, phase=None, pending=None):
    status = await env.regs.read_status()
    assert status.busy == busy, f"{what}: STATUS.BUSY {status.busy}, expected {busy} (phase {PHASE_NAMES[status.phase]})"
    if phase is not None:
        assert status.phase == phase, f"{what}: STATUS.PHASE {PHASE_NAMES[status.phase]}, expected {PHASE_NAMES[phase]}"
    if pending is not None:
        assert status.pending == pending, f"{what}: STATUS.PENDING {status.pending}, expected {pending}"
    return status


async def check_waiting_for_beats(env, what):
    """After the last tile the block is enabled and back in LOAD, coef_ready high."""
    await check_status(env, what, busy=1, phase=PHASE_LOAD)
    await FallingEdge(env.dut.clk)
    assert int(env.dut.coef_ready.value) == 1, f"{what}: coef_ready low while waiting in LOAD"


async def reset_and_check(env, what):
    """Reset in operation, then: idle ports and reset values, as after power-up."""
    await env.reset(cycles=3, on_assert=lambda: env.scoreboard.close_at_reset(what))
    await check_idle_ports(env, f"{what}: first clock after release")
    await check_registers(env, what)
    await env.cycles(50)
    assert int(env.dut.pix_valid.value) == 0 and int(env.dut.coef_ready.value) == 0, f"{what}: block not idle"


# ---------------------------------------------------------------------------
# A held final beat and APB accesses on chosen cycles
# ---------------------------------------------------------------------------

# The read/write slot toggle of the passes runs free from reset, so a tile's
# pass timing relative to its last beat depends on that beat's cycle parity.
# Tests that place a command relative to an event of the passes release the
# held last beat of every tile on a cycle of the same parity, and so give each
# tile the timing of the reference tile.
SWEEP_BEAT_PARITY = 0


async def place_held_beat(env, run, actions=None, earliest_offset=0):
    """Release the held final beat of `run` so that it transfers on a cycle of
    the sweep parity, and call each action of {offset: [callable]} in the
    settled cycle `offset` cycles after that transfer (offsets may be
    negative, down to earliest_offset). Returns the transfer cycle, checked
    from the port records. coef_ready must be high when the beat is presented."""
    actions = actions or {}
    await run.tail_waiting.wait()
    await env.regs.wait_idle()
    taken_before = len(env.monitor.beats)
    now = await settled_cycle(env)
    earliest = now + 2
    for offset in actions:
        earliest = max(earliest, now + 1 - offset)
    earliest = max(earliest, now + 1 - earliest_offset)
    beat_cycle = earliest + ((earliest - SWEEP_BEAT_PARITY) % 2)
    # A released beat is presented after the next rising edge and transfers
    # at the end of that cycle.
    schedule = {beat_cycle - 1: [lambda: run.release_tail(1)]}
    for offset, callables in actions.items():
        schedule.setdefault(beat_cycle + offset, []).extend(callables)
    await run_at_cycles(env, now, schedule)
    await wait_until(env, lambda: len(env.monitor.beats) > taken_before, 1000, "held beat taken")
    cycle, beat = env.monitor.beats[taken_before]
    assert cycle == beat_cycle and beat == run.words[-1], (
        f"bench could not place the held beat: taken in cycle {cycle}, wanted {beat_cycle} (coef_ready low then?)"
    )
    return beat_cycle


def queue_write(env, offset_register, value):
    """An action that queues an APB write: queued in settled cycle q, its
    access phase is in cycle q + 2 and a command pulses in cycle q + 3."""
    return lambda: env.regs.write_nowait(offset_register, value)


# An APB write queued in settled cycle q has its access phase in q + 2.
APB_ACCESS_DELAY = 2
# A CMD write pulses its commands in the cycle after the access phase.
CMD_PULSE_DELAY = APB_ACCESS_DELAY + 1


def access_cycles_since(env, first_index):
    """(cycle, addr, wdata) of the APB accesses recorded from index first_index on."""
    return [(access.cycle, access.addr, access.wdata) for access in env.monitor.apb_accesses[first_index:]]

