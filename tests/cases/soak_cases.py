"""Seeds and knobs of the top-level constrained-random soak, as plain data.
CASES are the named seeds CI runs; ARBOR_SOAK_SEEDS=N adds N release seeds,
derived from their index, that cycle through the named profiles at both
input widths.
"""

import os
import zlib
from dataclasses import dataclass, replace

# Environment variable: how many release seeds to run beside the named ones.
RELEASE_SEEDS_VARIABLE = "ARBOR_SOAK_SEEDS"


@dataclass(frozen=True)
class SoakCase:
    """One seed of the soak and the weights its random choices are drawn with.

    Weights are (choice, weight) pairs; probabilities are per tile.
    """

    name: str
    seed: int
    pix_w: int = 8
    episodes: int = 110
    # What becomes of a tile: sent whole, pix_last early or late, ABORT in
    # its load, ABORT in its passes, or rst_n during it.
    tile_kinds: tuple = (
        ("good", 12),
        ("short", 2),
        ("long", 2),
        ("abort_load", 2),
        ("abort_pass", 2),
        ("reset", 1),
    )
    # A change of the shadow set during a tile, and when it is written.
    change_prob: float = 0.75
    change_timings: tuple = (
        ("load", 4),
        ("last_pixel", 2),
        ("shadow_last_pixel", 1),
        ("passes", 3),
        ("shadow_only", 1),
    )
    illegal_prob: float = 0.15
    stop_prob: float = 0.06
    start_with_update_prob: float = 0.3
    start_error_prob: float = 0.25
    boundary_update_prob: float = 0.2
    # ABORT before a tile's first pixel: none, with no tile in flight, after
    # the previous tile's final beat was handed over but before it left, or
    # in the very cycle of the first pixel.
    pre_abort: tuple = (("none", 10), ("no_tile", 2), ("final_handed", 1), ("first_pixel", 2))
    # Events while the block is stopped: ABORT in IDLE, a rejected START, a
    # START with ENABLE 0.
    idle_abort_prob: float = 0.5
    illegal_start_prob: float = 0.5
    disabled_start_prob: float = 0.3
    # coef_ready: always high, random, low for more than a tile row again and
    # again, or low for a very long stretch once.
    sink_modes: tuple = (("ready", 4), ("random", 3), ("row_holds", 2), ("long_hold", 1))
    sink_change_prob: float = 0.5
    gap_probs: tuple = (0.0, 0.0, 0.05, 0.2, 0.5)
    checkpoint_every: int = 8


CASES = [
    # Every kind of event in proportion.
    SoakCase(name="soak_mixed_pix8", seed=0x50A4_0001),
    # Run-time configuration first: a change in almost every tile at every
    # timing, illegal sets, stops and restarts, START while busy, UPDATE at
    # the boundary; light backpressure.
    SoakCase(
        name="soak_config_pix8",
        seed=0x50A4_0002,
        episodes=100,
        tile_kinds=(("good", 12), ("short", 1), ("long", 1), ("abort_load", 1), ("abort_pass", 1), ("reset", 1)),
        change_prob=0.95,
        illegal_prob=0.25,
        stop_prob=0.12,
        start_error_prob=0.4,
        boundary_update_prob=0.4,
        sink_modes=(("ready", 6), ("random", 2), ("row_holds", 1), ("long_hold", 0)),
    ),
    # Bad input and aborts under heavy backpressure: short and long tiles,
    # ABORT in every phase, resets, coef_ready low for long stretches.
    SoakCase(
        name="soak_abort_pix8",
        seed=0x50A4_0003,
        episodes=110,
        tile_kinds=(("good", 5), ("short", 3), ("long", 3), ("abort_load", 4), ("abort_pass", 4), ("reset", 2)),
        pre_abort=(("none", 4), ("no_tile", 2), ("final_handed", 2), ("first_pixel", 2)),
        sink_modes=(("ready", 2), ("random", 3), ("row_holds", 3), ("long_hold", 2)),
        gap_probs=(0.0, 0.1, 0.3, 0.6),
    ),
    # The widest input.
    SoakCase(name="soak_mixed_pix12", seed=0x50A4_000C, pix_w=12),
]

PROFILES = [case for case in CASES]


def release_cases(count):
    """`count` release seeds: profile k mod 4 of the named seeds, PIX_W 8 and 12
    in turn, each with a seed of its own derived from its index."""
    cases = []
    for index in range(count):
        profile = PROFILES[index % len(PROFILES)]
        pix_w = 8 if (index // len(PROFILES)) % 2 == 0 else 12
        seed = zlib.crc32(f"arbor-dwt soak release {index}".encode()) & 0x7FFF_FFFF
        cases.append(replace(profile, name=f"soak_release_{index:03d}_pix{pix_w}", seed=seed, pix_w=pix_w))
    return cases


def release_count():
    value = os.environ.get(RELEASE_SEEDS_VARIABLE, "").strip()
    return int(value) if value else 0


def cases():
    """The named seeds, then the release seeds the environment asks for."""
    return CASES + release_cases(release_count())


def by_name(name):
    for case in cases():
        if case.name == name:
            return case
    # A release seed is found by its name whatever the environment says.
    prefix = "soak_release_"
    if name.startswith(prefix):
        index = int(name[len(prefix) :].split("_", 1)[0])
        for case in release_cases(index + 1):
            if case.name == name:
                return case
    raise KeyError(name)
