"""Top-level cocotb tests of arbor_idwt's beat errors: a position written
twice (forwarding distances 1 to 4 and far), a tag outside the active set,
a lane mask that does not match the mode, coef_last early and missing, an
incoming abort marker, and the priority of the checks. Each discarded tile
must send exactly one marker and set exactly one cause; the good tile that
follows it in the same beat stream must come out exact (the resume).
"""

import cocotb

from arbor_idwt.model import idwt_model
from arbor_idwt.model.idwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    CAUSE_DUP,
    CAUSE_LANE,
    CAUSE_LONG,
    CAUSE_MARK,
    CAUSE_SHORT,
    CAUSE_TAG,
    LANES_ALL,
    LANES_GRAY,
    TileConfig,
    abort_marker,
)
from arbor_idwt.tb.apb_regs import STICKY_TILE_DONE
from arbor_idwt.tb.coefs import beat_run
from arbor_idwt.top.common import (
    check_counts,
    check_waiting_for_beats,
    good_tile,
    image,
    send,
    start_env,
    tile_cycles,
    wait_closed,
)
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["errors"]

# The error tests' tile: two levels, so that every tag rule can fail.
ERROR_CFG = TileConfig(16, 8, 2)
GRAY_CFG = TileConfig(8, 16, 2, rct=False, gray=True)

# ---------------------------------------------------------------------------
# Beat-list mutations
# ---------------------------------------------------------------------------


def forward(env, cfg, seed, order=idwt_model.ORDER_RANDOM):
    return env.forward_beats(image(env, "noise", cfg, seed), cfg, order, seed)


def with_fields(beats, index, **fields):
    """A copy of beats with the fields of beat `index` replaced."""
    beats = list(beats)
    beats[index] = beats[index]._replace(**fields)
    return beats


def with_duplicate(beats, index, distance):
    """Beat `index` carries the tag of beat index - distance (its own data and last flag)."""
    source = beats[index - distance]
    return with_fields(beats, index, level=source.level, band=source.band, row=source.row, col=source.col)


def cut_short(beats, count):
    """The first `count` beats of a tile, coef_last on the final one."""
    beats = list(beats[:count])
    beats[-1] = beats[-1]._replace(last=1)
    return beats


def without_last(beats):
    return with_fields(beats, len(beats) - 1, last=0)


# ---------------------------------------------------------------------------
# Running error scenarios
# ---------------------------------------------------------------------------


class ErrorRun:
    """Sends error scenarios one after another and keeps the counts."""

    def __init__(self, env, cfg):
        self.env = env
        self.cfg = cfg
        self.tiles = 0
        self.aborts = 0
        self.index = 0

    async def scenario(self, name, error_beats, cause, gap_prob=0.0, tiles_swallowed=0):
        """One discarded tile (`error_beats`, through any beats dropped after
        it), then a good tile in the same stream: the model must discard the
        first with `cause` and decode the second; the block must match."""
        env = self.env
        self.index += 1
        good = forward(env, self.cfg, SEED + 100 + self.index)
        stream = list(error_beats) + good
        outcomes = env.expect_stream(stream, self.cfg, name)
        assert outcomes[0].status == "discarded" and outcomes[0].cause == cause, (
            f"bench error: the model gives {outcomes[0].status} / {outcomes[0].cause} for '{name}', wanted {cause}"
        )
        assert len(outcomes) == 2 and outcomes[1].status == "done", (
            f"bench error: '{name}' does not end before the good tile ({[o.status for o in outcomes]})"
        )
        await send(env, [beat_run(stream, name, gap_prob, SEED + 200 + self.index)])
        await wait_closed(env, f"{name} #1", max_cycles=tile_cycles(self.cfg, 4))
        self.tiles += 1
        self.aborts += 1
        await env.check_sticky(idwt_model.sticky_of(outcomes), name)
        await check_counts(env, self.tiles, self.aborts, name)

    async def good(self, name, update_to=None):
        """A good tile; with update_to, an UPDATE to that set written while it loads."""
        env = self.env
        self.index += 1
        if update_to is not None:
            await env.regs.write_shadow(update_to)
            await env.regs.cmd_update()
        run = good_tile(env, self.cfg, name, SEED + 300 + self.index)
        await send(env, [run])
        await wait_closed(env, name, max_cycles=tile_cycles(self.cfg, 4))
        self.tiles += 1
        await env.check_sticky(STICKY_TILE_DONE, name)
        if update_to is not None:
            self.cfg = update_to
            await env.check_active(update_to, f"after {name}")

    async def finish(self, what):
        await self.env.finish()
        await check_counts(self.env, self.tiles, self.aborts, what)
        await check_waiting_for_beats(self.env, what)


async def start_errors(dut, cfg, scenarios):
    env = await start_env(dut, scenarios * 3 * tile_cycles(cfg, 3) + 20000)
    await env.begin(cfg)
    return env, ErrorRun(env, cfg)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_duplicate(dut):
    """A position written twice: DUP_ERR at forwarding distances 1, 2, 3, 4
    (the bitmap read of the second beat before or after the first beat's
    bitmap write) and far apart, on the tile's final beat (end already seen)
    and mid-tile (dropped through the end); the same positions in the next
    tile are not duplicates."""
    env, errors = await start_errors(dut, ERROR_CFG, 8)
    for distance in (1, 2, 3, 4):
        beats = with_duplicate(forward(env, ERROR_CFG, SEED + distance), 40, distance)
        await errors.scenario(f"duplicate at distance {distance}", beats, CAUSE_DUP)
    beats = with_duplicate(forward(env, ERROR_CFG, SEED + 5), 100, 90)
    await errors.scenario("duplicate 90 beats apart", beats, CAUSE_DUP, gap_prob=0.3)
    total = ERROR_CFG.width * ERROR_CFG.height
    beats = with_duplicate(forward(env, ERROR_CFG, SEED + 6), total - 1, 2)
    await errors.scenario("duplicate on the final beat", beats, CAUSE_DUP)
    beats = with_duplicate(forward(env, ERROR_CFG, SEED + 7), 1, 1)
    await errors.scenario("duplicate on the second beat", beats, CAUSE_DUP, gap_prob=0.5)
    await errors.good("good tile after the duplicates")
    await errors.finish("duplicates")


@cocotb.test()
async def test_tag_error(dut):
    """A tag outside the active set: level 0, level above L, LL below level L,
    row and column past the subband (at the first and the largest values the
    field holds): TAG_ERR each time."""
    env, errors = await start_errors(dut, ERROR_CFG, 8)
    rows1 = ERROR_CFG.height >> 1
    cols2 = ERROR_CFG.width >> 2
    top = (1 << env.params.pos_w) - 1
    bad_tags = [
        ("level 0", 20, dict(level=0)),
        ("level above L", 30, dict(level=ERROR_CFG.levels + 1)),
        ("LL at level 1", 40, dict(level=1, band=BAND_LL, row=0, col=0)),
        ("row past level 1", 50, dict(level=1, band=BAND_LH, row=rows1, col=0)),
        ("row at the field's top", 60, dict(level=2, band=BAND_HH, row=top, col=0)),
        ("column past level 2", 70, dict(level=2, band=BAND_HL, row=0, col=cols2)),
        ("column at the field's top", 0, dict(level=1, band=BAND_HH, row=0, col=top)),
    ]
    for index, (name, position, fields) in enumerate(bad_tags):
        beats = with_fields(forward(env, ERROR_CFG, SEED + 10 + index), position, **fields)
        await errors.scenario(f"tag: {name}", beats, CAUSE_TAG, gap_prob=0.2 * (index % 2))
    await errors.good("good tile after the tag errors")
    await errors.finish("tag errors")


@cocotb.test()
async def test_lane_error(dut):
    """A lane mask that does not match the mode: 001, 011, 110 and 000 (not a
    marker) with three components; 111 and 010 in GRAY: LANE_ERR."""
    env, errors = await start_errors(dut, ERROR_CFG, 9)
    for index, mask in enumerate((LANES_GRAY, 0b011, 0b110, 0b000)):
        beats = with_fields(forward(env, ERROR_CFG, SEED + 20 + index), 17 + 9 * index, lanes=mask)
        await errors.scenario(f"lanes {mask:03b} with RCT", beats, CAUSE_LANE)
    await errors.good("switch to GRAY", update_to=GRAY_CFG)
    for index, mask in enumerate((LANES_ALL, 0b010)):
        beats = with_fields(forward(env, GRAY_CFG, SEED + 30 + index), 33 + index, lanes=mask)
        await errors.scenario(f"lanes {mask:03b} in GRAY", beats, CAUSE_LANE, gap_prob=0.3)
    await errors.good("good GRAY tile after the lane errors")
    await errors.finish("lane errors")


@cocotb.test()
async def test_short_tile(dut):
    """coef_last before beat W x H, on the first beat, mid-tile and on beat
    W x H - 1: SHORT_ERR, the marker, and the next beat starts a new tile."""
    env, errors = await start_errors(dut, ERROR_CFG, 4)
    total = ERROR_CFG.width * ERROR_CFG.height
    for index, count in enumerate((1, 37, total - 1)):
        beats = cut_short(forward(env, ERROR_CFG, SEED + 40 + index), count)
        await errors.scenario(f"coef_last on beat {count}", beats, CAUSE_SHORT, gap_prob=0.25 * index)
    await errors.good("good tile after the short tiles")
    await errors.finish("short tiles")


@cocotb.test()
async def test_long_tile(dut):
    """Beat W x H without coef_last: LONG_ERR, the marker, and every beat
    through the next end dropped without a check or a sticky bit: a few bad
    beats, a whole tile's beats with its coef_last, or an abort marker."""
    env, errors = await start_errors(dut, ERROR_CFG, 4)
    first = without_last(forward(env, ERROR_CFG, SEED + 50))
    junk = with_fields(forward(env, ERROR_CFG, SEED + 51)[:5], 4, last=1)
    junk = with_fields(junk, 1, level=0, lanes=0b010)
    await errors.scenario("no coef_last, five bad beats to the next", first + junk, CAUSE_LONG)
    second = without_last(forward(env, ERROR_CFG, SEED + 52))
    swallowed = forward(env, ERROR_CFG, SEED + 53)
    await errors.scenario("no coef_last, a whole tile swallowed", second + swallowed, CAUSE_LONG, gap_prob=0.3)
    third = without_last(forward(env, ERROR_CFG, SEED + 54))
    await errors.scenario("no coef_last, an abort marker ends it", third + [abort_marker()], CAUSE_LONG)
    await errors.good("good tile after the long tiles")
    await errors.finish("long tiles")


@cocotb.test()
async def test_incoming_marker(dut):
    """An incoming abort marker: as a tile's first beat, mid-tile, as beat
    W x H, and with other fields set (lanes 111, coef_last 0): MARK_ERR, the
    marker is the tile's end, the next beat starts a new tile."""
    env, errors = await start_errors(dut, ERROR_CFG, 5)
    total = ERROR_CFG.width * ERROR_CFG.height
    await errors.scenario("marker as the first beat", [abort_marker()], CAUSE_MARK)
    beats = forward(env, ERROR_CFG, SEED + 60)[:50] + [abort_marker()]
    await errors.scenario("marker after 50 beats", beats, CAUSE_MARK, gap_prob=0.3)
    beats = forward(env, ERROR_CFG, SEED + 61)[: total - 1] + [abort_marker()]
    await errors.scenario("marker as beat W x H", beats, CAUSE_MARK)
    odd_marker = abort_marker()._replace(lanes=LANES_ALL, level=1, band=BAND_HL, row=1, col=2, last=0)
    beats = forward(env, ERROR_CFG, SEED + 62)[:9] + [odd_marker]
    await errors.scenario("marker with fields set and no coef_last", beats, CAUSE_MARK)
    await errors.good("good tile after the markers")
    await errors.finish("incoming markers")


@cocotb.test()
async def test_error_priority(dut):
    """A beat failing several checks names the first in priority order (MARK,
    TAG, LANE, DUP, SHORT / LONG); beats after the first error are dropped
    unchecked (a later different error adds no bit)."""
    env, errors = await start_errors(dut, ERROR_CFG, 7)
    total = ERROR_CFG.width * ERROR_CFG.height
    beats = forward(env, ERROR_CFG, SEED + 70)[:12]
    beats.append(abort_marker()._replace(level=0, lanes=LANES_GRAY))
    await errors.scenario("marker with a bad tag and lanes", beats, CAUSE_MARK)
    beats = with_fields(forward(env, ERROR_CFG, SEED + 71), 15, level=0, lanes=LANES_GRAY)
    await errors.scenario("bad tag and bad lanes", beats, CAUSE_TAG)
    beats = with_fields(with_duplicate(forward(env, ERROR_CFG, SEED + 72), 20, 3), 20, lanes=0b101)
    await errors.scenario("bad lanes on a duplicate", beats, CAUSE_LANE)
    beats = cut_short(with_duplicate(forward(env, ERROR_CFG, SEED + 73), 30, 10), 31)
    await errors.scenario("duplicate with an early coef_last", beats, CAUSE_DUP)
    beats = without_last(with_duplicate(forward(env, ERROR_CFG, SEED + 74), total - 1, 1))
    beats += with_fields(forward(env, ERROR_CFG, SEED + 75)[:3], 2, last=1)
    await errors.scenario("duplicate as beat W x H without coef_last", beats, CAUSE_DUP)
    beats = with_duplicate(forward(env, ERROR_CFG, SEED + 76), 10, 4)
    beats = with_fields(beats, 20, level=0)
    beats = with_fields(beats, 25, lanes=LANES_GRAY)
    await errors.scenario("duplicate, then a bad tag and bad lanes", beats, CAUSE_DUP)
    beats = with_fields(forward(env, ERROR_CFG, SEED + 77), 5, band=BAND_LL, level=1)
    beats = cut_short(beats, 6)
    await errors.scenario("bad tag with an early coef_last", beats, CAUSE_TAG)
    await errors.good("good tile after the priorities")
    await errors.finish("error priority")

