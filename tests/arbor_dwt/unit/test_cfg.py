"""Unit tests of the configuration unit arbor_dwt_cfg: validation of the
shadow set against the legality rules, CFG_LAT request-to-done timing,
sampling of the shadow set at the request, and the active set.
"""

import random

import pytest
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import Params, TileConfig, clog2, is_legal
from arbor_dwt.unit.bench import (
    DEFAULT_PARAMETERS,
    check_unique_suffixes,
    rtl_sources,
    run_unit_case,
    start_clock_and_reset,
    unit_test,
    unit_widths,
)

CFG_LAT = 2
SHADOW_FIELDS = ("enable", "signed", "rct", "gray", "levels", "width", "height")
SHADOW_BITS = {"enable": 1, "signed": 1, "rct": 1, "gray": 1, "levels": 4, "width": 16, "height": 16}
IDLE_INPUTS = {f"regs_shd_{name}": 0 for name in SHADOW_FIELDS} | {"seq_cfg_req": 0}
# A build whose widths and level counts differ from the default.
LARGE_PARAMETERS = {"PIX_W": 8, "MAX_TILE": 256, "LEVELS_MAX": 6}


def spec_legal(shadow, widths):
    """The validation table of the specification, typed independently."""

    def side_ok(side):
        return side & (side - 1) == 0 and 8 <= side <= widths.max_tile

    return (
        side_ok(shadow["width"])
        and side_ok(shadow["height"])
        and 1 <= shadow["levels"] <= widths.levels_max
        and (min(shadow["width"], shadow["height"]) >> shadow["levels"]) >= 2
        and not (shadow["gray"] and shadow["rct"])
    )


def model_legal(shadow, widths, params):
    config = TileConfig(
        shadow["width"],
        shadow["height"],
        shadow["levels"],
        signed=bool(shadow["signed"]),
        rct=bool(shadow["rct"]),
        gray=bool(shadow["gray"]),
        enable=bool(shadow["enable"]),
    )
    return bool(is_legal(config, params))


def active_from_shadow(shadow):
    return {
        "enable": shadow["enable"],
        "signed": shadow["signed"],
        "rct": shadow["rct"],
        "gray": shadow["gray"],
        "levels": shadow["levels"],
        "log2w": clog2(shadow["width"]),
        "log2h": clog2(shadow["height"]),
    }


def reset_active(widths):
    return {
        "enable": 0,
        "signed": 0,
        "rct": 1,
        "gray": 0,
        "levels": widths.levels_max,
        "log2w": widths.log2_tile,
        "log2h": widths.log2_tile,
    }


class CfgBench:
    """Cycle-based bench; outputs are sampled and inputs driven at falling edges."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.widths = unit_widths()
        self.active = reset_active(self.widths)
        self.requests = 0
        self.rejects = 0
        assert len(dut.cfg_act_levels) == self.widths.level_w
        assert len(dut.cfg_act_log2w) == self.widths.log2w_w
        assert len(dut.cfg_act_log2h) == self.widths.log2w_w
        self.params = Params(pix_w=self.widths.pix_w, max_tile=self.widths.max_tile, levels_max=self.widths.levels_max)
        self.active_handles = {name: getattr(dut, f"cfg_act_{name}") for name in self.active}
        self.shadow_handles = {name: getattr(dut, f"regs_shd_{name}") for name in SHADOW_FIELDS}

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    def read_active(self):
        return {name: int(handle.value) for name, handle in self.active_handles.items()}

    def check_quiet(self, where):
        dut = self.dut
        active = self.read_active()
        if int(dut.cfg_done.value) or int(dut.cfg_reject.value) or active != self.active:
            raise AssertionError(
                f"{where()}: cfg_done {int(dut.cfg_done.value)}, cfg_reject {int(dut.cfg_reject.value)}, "
                f"active set {active} (expected {self.active} and no pulse)"
            )

    def drive_shadow(self, shadow):
        for name, handle in self.shadow_handles.items():
            handle.value = shadow[name]

    def random_shadow(self):
        return {name: self.rng.getrandbits(bits) for name, bits in SHADOW_BITS.items()}

    async def request(self, shadow, idle_after=0):
        """Present `shadow` with seq_cfg_req for one cycle, scramble the shadow
        afterwards, and check done, reject and the active set on every cycle."""
        dut = self.dut
        legal = spec_legal(shadow, self.widths)
        assert model_legal(shadow, self.widths, self.params) == legal, f"model and specification disagree on {shadow}"
        self.check_quiet(lambda: "before the request")
        self.drive_shadow(shadow)
        dut.seq_cfg_req.value = 1
        await FallingEdge(dut.clk)
        dut.seq_cfg_req.value = 0
        for cycle in range(1, CFG_LAT + 1 + idle_after):
            if cycle == CFG_LAT:
                assert int(dut.cfg_done.value) == 1, f"no cfg_done {CFG_LAT} cycles after seq_cfg_req for {shadow}"
                assert int(dut.cfg_reject.value) == int(not legal), (
                    f"cfg_reject = {int(dut.cfg_reject.value)} for a {'legal' if legal else 'illegal'} set {shadow}"
                )
                if legal:
                    self.active = active_from_shadow(shadow)
                active = self.read_active()
                assert active == self.active, (
                    f"active set in the cfg_done cycle for {shadow}: expected {self.active}, got {active}"
                )
            else:
                self.check_quiet(lambda: f"{cycle} cycle(s) after seq_cfg_req for {shadow}")
            # The set was sampled at the request: later shadow changes are ignored.
            self.drive_shadow(self.random_shadow())
            await FallingEdge(dut.clk)
        self.requests += 1
        self.rejects += int(not legal)

    def shadow(self, width, height, levels, **flags):
        shadow = {
            "enable": self.rng.randrange(2),
            "signed": self.rng.randrange(2),
            "rct": self.rng.randrange(2),
            "gray": 0,
            "levels": levels,
            "width": width,
            "height": height,
        }
        if "gray" not in flags and shadow["rct"] == 0:
            shadow["gray"] = self.rng.randrange(2)
        shadow.update(flags)
        return shadow

    def random_levels(self):
        if self.rng.random() < 0.75:
            return self.rng.randint(1, self.widths.levels_max)
        return self.rng.choice((0, self.widths.levels_max + 1, 15, self.rng.randrange(16)))


def powers_of_two(widths):
    return [1 << bits for bits in range(3, widths.log2_tile + 1)]


def out_of_range_sides(widths):
    top = widths.max_tile
    values = {0, 1, 2, 3, 4, 5, 6, 7, 9, 12, 15, 17, 24, 31, 33, 48, 63, 65, 96, 127, 129}
    values |= {top - 1, top + 1, top * 2, top * 4, top + 256, 64 + 256, top | 0x1000, top | 0x8000}
    values |= {256, 512, 1024, 4096, 0x4000, 0x8000, 0x8008, 0xFFF8, 0xFFFF}
    return sorted(value for value in values if value < 0x10000 and not (value in powers_of_two(widths)))


@unit_test(max_cycles=2_000)
async def cfg_reset_values(dut):
    """After reset the active set holds the reset values and nothing pulses,
    whatever the shadow inputs do without a request."""
    bench = CfgBench(dut, random.Random(201))
    await bench.start()
    for _ in range(50):
        bench.check_quiet(lambda: "after reset without a request")
        bench.drive_shadow(bench.random_shadow())
        await FallingEdge(dut.clk)


async def every_size(dut, seed, levels_range):
    """Every width and height from 8 to MAX_TILE, legal (powers of two) and
    illegal, with every LEVELS value of levels_range and a random mode."""
    rng = random.Random(seed)
    bench = CfgBench(dut, rng)
    await bench.start()
    sides = list(range(8, bench.widths.max_tile + 1))
    if bench.widths.max_tile <= 64:
        pairs = [(width, height) for width in sides for height in sides]
    else:
        # Every side against the legal sides and a few others, both ways round.
        partners = powers_of_two(bench.widths) + [9, 12, 100, bench.widths.max_tile - 1]
        pairs = [(side, partner) for side in sides for partner in partners]
        pairs += [(partner, side) for side in sides for partner in partners]
    requests = [(width, height, levels) for width, height in pairs for levels in levels_range]
    rng.shuffle(requests)
    for width, height, levels in requests:
        await bench.request(bench.shadow(width, height, levels))
    dut._log.info("%d requests, %d rejected", bench.requests, bench.rejects)


@unit_test(max_cycles=400_000)
async def cfg_every_size_levels_0_to_3(dut):
    """Every size from 8 to MAX_TILE with LEVELS 0 to 3."""
    await every_size(dut, 202, range(0, 4))


@unit_test(max_cycles=400_000)
async def cfg_every_size_levels_4_to_7(dut):
    """Every size from 8 to MAX_TILE with LEVELS 4 to 7."""
    await every_size(dut, 206, range(4, 8))


@unit_test(max_cycles=400_000)
async def cfg_every_size_levels_8_to_15(dut):
    """Every size from 8 to MAX_TILE with LEVELS 8 to 15 (illegal above LEVELS_MAX)."""
    await every_size(dut, 207, range(8, 16))


@unit_test(max_cycles=100_000)
async def cfg_levels_and_modes(dut):
    """Every legal size with every LEVELS value 0 to 15 and every GRAY/RCT pair."""
    rng = random.Random(203)
    bench = CfgBench(dut, rng)
    await bench.start()
    for width in powers_of_two(bench.widths):
        for height in powers_of_two(bench.widths):
            for levels in range(16):
                for gray in (0, 1):
                    for rct in (0, 1):
                        await bench.request(bench.shadow(width, height, levels, gray=gray, rct=rct))


@unit_test(max_cycles=100_000)
async def cfg_out_of_range_sizes(dut):
    """Sides of 0, below 8, above MAX_TILE (64 + 256 among them) and with high
    bits of the 16-bit field set are rejected, each after a legal set was applied."""
    rng = random.Random(204)
    bench = CfgBench(dut, rng)
    await bench.start()
    legal_sides = powers_of_two(bench.widths)
    for bad in out_of_range_sides(bench.widths):
        for bad_is_width in (True, False):
            good = rng.choice(legal_sides)
            await bench.request(bench.shadow(good, good, 1, gray=0))
            width, height = (bad, good) if bad_is_width else (good, bad)
            await bench.request(bench.shadow(width, height, rng.randint(1, bench.widths.levels_max)))
            await bench.request(bench.shadow(width, height, 1, gray=0, rct=1))


@unit_test(max_cycles=20_000)
async def cfg_request_spacing(dut):
    """Requests with idle cycles between them, long stretches of changing shadow
    inputs without a request, and the smallest and largest legal sets."""
    rng = random.Random(205)
    bench = CfgBench(dut, rng)
    await bench.start()
    top = bench.widths.max_tile
    smallest_levels = max(level for level in range(1, bench.widths.levels_max + 1) if (8 >> level) >= 2)
    for _ in range(40):
        choice = rng.randrange(4)
        if choice == 0:
            shadow = bench.shadow(top, top, bench.widths.levels_max, enable=1, gray=0, rct=1)
        elif choice == 1:
            shadow = bench.shadow(8, 8, smallest_levels, enable=1, gray=1, rct=0)
        elif choice == 2:
            shadow = bench.random_shadow()
        else:
            shadow = bench.shadow(rng.choice(powers_of_two(bench.widths)), top, bench.random_levels())
        await bench.request(shadow, idle_after=rng.randrange(6))
        for _ in range(rng.randrange(20)):
            bench.check_quiet(lambda: "without a request")
            bench.drive_shadow(bench.random_shadow())
            await FallingEdge(dut.clk)


CASES = [
    "cfg_reset_values",
    "cfg_every_size_levels_0_to_3",
    "cfg_every_size_levels_4_to_7",
    "cfg_every_size_levels_8_to_15",
    "cfg_levels_and_modes",
    "cfg_out_of_range_sizes",
    "cfg_request_spacing",
]
check_unique_suffixes(CASES)
SOURCES = rtl_sources("arbor_dwt/arbor_dwt_cfg.v", "arbor_dwt/chk/arbor_dwt_cfg_chk.sv")


@pytest.mark.parametrize("parameters", [DEFAULT_PARAMETERS, LARGE_PARAMETERS], ids=["tile64", "tile256"])
@pytest.mark.parametrize("testcase", CASES)
def test_cfg(testcase, parameters):
    seed = 1 + CASES.index(testcase)
    run_unit_case("cfg", "arbor_dwt_cfg", SOURCES, parameters, "arbor_dwt.unit.test_cfg", testcase, seed)
