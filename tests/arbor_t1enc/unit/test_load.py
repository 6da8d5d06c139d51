"""Unit tests of the load arbor_t1enc_load, with the bench playing the
descriptor queue, the sample source, the modeller (block tokens, buffer
releases, the free-running slot toggle) and the code-block memory (every
write recorded in a shadow of the four banks).

Checked against the model's load rules (t1_model.load_stream): format
conversion (sign-magnitude, negative zero, two's complement), the range
check, the number of bit-planes, the sample count with early and late
cb_last, the error pulses, the sequence numbers, the stored words of every
block (odd widths' zero half, nothing outside the block), writes only in
write slots and never to a buffer the modeller holds, the load rate (one
sample per clock, LD_GAP between blocks, LD_DRAIN to the token) and reset.
"""

import random
from collections import deque

from cocotb.triggers import FallingEdge, RisingEdge

from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb import codes
from arbor_t1enc.unit.bench import (
    DEFAULT_MAG_W,
    FULL_SWEEP,
    pytest_entry,
    reset_in_test,
    start_clock_and_reset,
    unit_mag_w,
    unit_sources,
    unit_test,
)
from cases import t1enc_cases as cases

CBM_ADDR_W = 11
LD_GAP = 4
LD_DRAIN = 4
# An error pulse comes with its sample: at most this many cycles after the
# cycle in which the sample transferred.
PULSE_LATENCY = 2
IDLE_INPUTS = {
    "cb_valid": 0,
    "cb_data": 0,
    "cb_last": 0,
    "regs_desc_valid": 0,
    "regs_desc_width": 0,
    "regs_desc_height": 0,
    "regs_desc_orient": 0,
    "regs_desc_style": 0,
    "regs_desc_fmt": 0,
    "ctx_slot": 0,
    "ctx_blk_ready": 0,
    "ctx_buf_release": 0,
    "ctx_buf_release_id": 0,
}
ERROR_PULSES = (("ld_short_err", tm.CAUSE_SHORT), ("ld_long_err", tm.CAUSE_LONG), ("ld_range_err", tm.CAUSE_RANGE))


def sample_code(value, fmt, mag_w, negative_zero=False):
    return tm.encode_sample(value, fmt, mag_w, negative_zero)


def block_beats(values, fmt, mag_w, negative_zero_prob=0.0, rng=None):
    """Beats of one well-formed block; some zeros sent as sign 1 (sign-magnitude)."""
    beats = []
    flat = [int(v) for row in values for v in row]
    for index, value in enumerate(flat):
        nz = fmt == tm.FMT_SIGN_MAG and value == 0 and rng is not None and rng.random() < negative_zero_prob
        beats.append(tm.Beat(sample_code(value, fmt, mag_w, nz), int(index == len(flat) - 1)))
    return beats


def random_values(rng, width, height, bits, mag_w):
    top = (1 << min(bits, mag_w)) - 1
    return [[rng.randint(-top, top) for _ in range(width)] for _ in range(height)]


class LoadBench:
    def __init__(self, dut, seed=1, take=1.0, hold=(0, 0), gap=0.0, seq_base=0):
        self.dut = dut
        self.log = dut._log
        self.mag_w = unit_mag_w()
        self.rng = random.Random(seed)
        self.take = take  # probability per cycle that the modeller takes an offered token
        self.hold = hold  # (min, max) cycles the modeller holds a buffer before release
        self.gap = gap  # probability of an idle cycle before a sample
        self.seq_base = seq_base  # descriptors the load popped before this bench's first
        self.errors = []
        self.cycle = 0
        self.descs = []
        self.beats = []
        self.offending = {}  # beat index -> cause bits of a sample that must raise a pulse

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    # Stimulus -------------------------------------------------------------------
    def add_block(self, width, height, values=None, orient=0, style=0, fmt=0, bits=8, negative_zero_prob=0.1):
        desc = tm.Descriptor(width, height, orient, style, fmt)
        if values is None:
            values = random_values(self.rng, width, height, bits, self.mag_w)
        self.descs.append(desc)
        self.beats += block_beats(values, fmt, self.mag_w, negative_zero_prob, self.rng)
        return desc

    def add_raw(self, desc, beats):
        """A descriptor with beats of its own (error cases)."""
        self.descs.append(desc)
        self.beats += list(beats)

    # The cycle loop -------------------------------------------------------------
    async def run(self, desc_delay=0, max_cycles=400_000, rate=False, stop=None):
        """Run the stream; desc_delay holds the descriptors back that many cycles
        (samples wait). rate: check one sample per clock, LD_GAP and LD_DRAIN."""
        dut = self.dut
        rng = self.rng
        mag_w = self.mag_w
        tokens, consumed = tm.load_stream(self.descs, self.beats, mag_w)
        assert consumed == len(self.beats), f"bench: the model leaves {len(self.beats) - consumed} beats untaken"
        self.expected = tokens
        queue = deque()
        descs_left = deque(self.descs)
        beat_index = 0
        presenting = False
        transfers = []  # (cycle, beat index)
        slot = 0
        shadow = {}
        pending_writes = {0: [], 1: []}
        held = {0: None, 1: None}  # token index holding each buffer at the modeller, release cycle
        releases = deque()  # (cycle due, buffer)
        got_tokens = []
        token_first_valid = None
        pulses = {name: [] for name, _ in ERROR_PULSES}
        pops = 0
        ready_low_in_block = 0
        no_desc_ready = 0
        start = self.cycle
        release_now = None
        settle = 0
        active_log = []
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle - start > max_cycles:
                raise AssertionError(f"bench: no end after {max_cycles} cycles ({beat_index} beats, {len(got_tokens)} tokens)")

            # Samples.
            ready = int(dut.cb_ready.value)
            if presenting:
                if ready:
                    transfers.append((cycle, beat_index))
                    beat_index += 1
                    presenting = False
                elif rate and transfers and not self.beats[beat_index - 1].last:
                    ready_low_in_block += 1
            if desc_delay and cycle - start <= desc_delay and ready:
                no_desc_ready += 1

            # Descriptor pop.
            pop = int(dut.ld_desc_pop.value)
            if pop:
                if not queue:
                    self.errors.append(f"cycle {cycle}: ld_desc_pop with the queue empty")
                else:
                    pops += 1
            active_log.append((cycle, int(dut.ld_active.value), pops, len(got_tokens)))

            # Error pulses.
            for name, _ in ERROR_PULSES:
                if int(getattr(dut, name).value):
                    pulses[name].append(cycle)

            # Writes.
            ce = int(dut.ld_cbm_ce.value)
            if ce:
                if slot != codes.SLOT_WRITE:
                    self.errors.append(f"cycle {cycle}: code-block write enable {ce:#x} in a read slot")
                else:
                    addr_bus = int(dut.ld_cbm_addr.value)
                    data_bus = int(dut.ld_cbm_wdata.value)
                    data_w = 2 * (mag_w + 1)
                    for bank in range(4):
                        if ce >> bank & 1:
                            addr = addr_bus >> (bank * CBM_ADDR_W) & ((1 << CBM_ADDR_W) - 1)
                            data = data_bus >> (bank * data_w) & ((1 << data_w) - 1)
                            buf = addr >> 9 & 1
                            if addr >> 10:
                                self.errors.append(f"cycle {cycle}: write address {addr:#x} with bit 10 set")
                            if held[buf] is not None:
                                self.errors.append(f"cycle {cycle}: write to buffer {buf}, which the modeller holds")
                            shadow[(bank, addr)] = data
                            pending_writes[buf].append((cycle, bank, addr, data))

            # Token.
            valid = int(dut.ld_blk_valid.value)
            if valid:
                token = self.read_token()
                if token_first_valid is None:
                    token_first_valid = (cycle, token)
                    self.check_token(len(got_tokens), token, pending_writes, shadow, cycle, transfers)
                elif token != token_first_valid[1]:
                    self.errors.append(f"cycle {cycle}: token payload changed while offered")
                if int(dut.ctx_blk_ready.value):
                    index = len(got_tokens)
                    got_tokens.append((cycle, token, token_first_valid[0]))
                    token_first_valid = None
                    expected = self.expected[index] if index < len(self.expected) else None
                    if expected is not None and not token["discard"]:
                        held[token["buf"]] = index
                        hold = rng.randint(*self.hold)
                        if token["planes"] == 0:
                            hold = 0
                        releases.append((cycle + 1 + hold, token["buf"]))
            elif token_first_valid is not None:
                self.errors.append(f"cycle {cycle}: ld_blk_valid dropped before the token was taken")
                token_first_valid = None

            if len(self.errors) > 6:
                break
            if stop is not None and stop(self, beat_index, got_tokens):
                break
            if beat_index >= len(self.beats) and len(got_tokens) >= len(self.expected) and not releases:
                settle += 1
                if settle > 8:
                    break

            await RisingEdge(dut.clk)
            slot ^= 1
            dut.ctx_slot.value = slot
            # Descriptor queue: pop applied at this edge; push once the delay is over.
            if pop and queue:
                queue.popleft()
            if descs_left and self.cycle - start >= desc_delay:
                queue.append(descs_left.popleft())
            self.drive_head(queue)
            # Samples.
            if not presenting and beat_index < len(self.beats):
                if self.gap and rng.random() < self.gap:
                    dut.cb_valid.value = 0
                else:
                    beat = self.beats[beat_index]
                    dut.cb_data.value = beat.data
                    dut.cb_last.value = beat.last
                    dut.cb_valid.value = 1
                    presenting = True
            elif not presenting:
                dut.cb_valid.value = 0
                dut.cb_last.value = 0
            # Modeller: take tokens, release buffers.
            dut.ctx_blk_ready.value = int(rng.random() < self.take)
            release_now = None
            if releases and releases[0][0] <= self.cycle:
                _, buf = releases.popleft()
                release_now = buf
                held[buf] = None
            dut.ctx_buf_release.value = int(release_now is not None)
            dut.ctx_buf_release_id.value = release_now or 0

        self.transfers = transfers
        self.got_tokens = got_tokens
        self.pulses = pulses
        self.pops = pops
        self.active_log = active_log
        self.ready_low_in_block = ready_low_in_block
        self.no_desc_ready = no_desc_ready
        return tokens

    def drive_head(self, queue):
        dut = self.dut
        dut.regs_desc_valid.value = int(bool(queue))
        if queue:
            head = queue[0]
            dut.regs_desc_width.value = head.width
            dut.regs_desc_height.value = head.height
            dut.regs_desc_orient.value = head.orient
            dut.regs_desc_style.value = head.style
            dut.regs_desc_fmt.value = head.fmt

    def read_token(self):
        dut = self.dut
        return dict(
            buf=int(dut.ld_blk_buf.value),
            width=int(dut.ld_blk_width.value),
            height=int(dut.ld_blk_height.value),
            orient=int(dut.ld_blk_orient.value),
            style=int(dut.ld_blk_style.value),
            fmt=int(dut.ld_blk_fmt.value),
            seq=int(dut.ld_blk_seq.value),
            planes=int(dut.ld_blk_planes.value),
            discard=int(dut.ld_blk_discard.value),
            cause=int(dut.ld_blk_cause.value),
        )

    def check_token(self, index, token, pending_writes, shadow, cycle, transfers):
        """A token as first offered, against the model's, with its buffer's contents."""
        if index >= len(self.expected):
            self.errors.append(f"cycle {cycle}: token {index} beyond the {len(self.expected)} the model ends")
            return
        want = self.expected[index]
        desc = want.desc
        fields = dict(width=desc.width, height=desc.height, orient=desc.orient, style=desc.style, fmt=desc.fmt, seq=(want.seq + self.seq_base) & 0xFF)
        fields["discard"] = int(bool(want.cause))
        fields["cause"] = want.cause
        if not want.cause:
            fields["planes"] = tm.planes_of(want.mags)
        for name, value in fields.items():
            if token[name] != value:
                self.errors.append(f"token {index} ({desc.width}x{desc.height}): {name} {token[name]}, expected {value}")
        buf = token["buf"]
        writes = pending_writes[buf]
        pending_writes[buf] = []
        stripes = (desc.height + 3) // 4
        pairs = (desc.width + 1) // 2
        for wcycle, bank, addr, _data in writes:
            if wcycle >= cycle:
                self.errors.append(f"token {index}: offered in cycle {cycle}, a write of it in cycle {wcycle}")
            stripe, pair = addr >> 5 & 0xF, addr & 0x1F
            row = 4 * stripe + bank
            if stripe >= stripes or pair >= pairs or row >= desc.height:
                self.errors.append(f"token {index} ({desc.width}x{desc.height}): write outside the block at bank {bank} address {addr:#x}")
        if want.cause:
            return
        expected_words = codes.cbm_words((want.mags, want.signs), buf, self.mag_w)
        written = {(bank, addr) for _, bank, addr, _ in writes}
        for key, word in expected_words.items():
            if key not in written:
                self.errors.append(f"token {index}: word bank {key[0]} address {key[1]:#x} never written")
            elif shadow.get(key) != word:
                self.errors.append(
                    f"token {index} ({desc.width}x{desc.height}, format {desc.fmt}): bank {key[0]} address {key[1]:#x} "
                    f"holds {shadow.get(key):#x}, expected {word:#x}"
                )
            if len(self.errors) > 6:
                return

    # Checks after the run -------------------------------------------------------
    def check(self):
        assert not self.errors, "; ".join(self.errors[:6])
        assert len(self.got_tokens) == len(self.expected), f"{len(self.got_tokens)} tokens, expected {len(self.expected)}"
        assert self.pops == len(self.expected), f"{self.pops} pops for {len(self.expected)} blocks"
        self.check_pulses()
        self.check_active()

    def block_spans(self):
        """(first beat, last beat) of every block the model ends, in beat indices."""
        spans = []
        position = 0
        for token in self.expected:
            desc = token.desc
            start = position
            count = 0
            while True:
                beat = self.beats[position]
                position += 1
                count += 1
                if beat.last and count < desc.samples:
                    break
                if count == desc.samples:
                    if not beat.last:
                        while not self.beats[position].last:
                            position += 1
                        position += 1
                    break
            spans.append((start, position - 1))
        return spans

    def check_pulses(self):
        """SHORT and LONG pulse once per block at their sample, RANGE with an offending sample."""
        cycle_of = dict((index, cycle) for cycle, index in self.transfers)
        spans = self.block_spans()
        expected = {name: [] for name, _ in ERROR_PULSES}
        range_beats = []
        for token, (first, last) in zip(self.expected, spans):
            desc = token.desc
            if token.cause & tm.CAUSE_SHORT:
                expected["ld_short_err"].append(cycle_of[last])
            if token.cause & tm.CAUSE_LONG:
                expected["ld_long_err"].append(cycle_of[first + desc.samples - 1])
            if token.cause & tm.CAUSE_RANGE:
                offending = [
                    cycle_of[i]
                    for i in range(first, min(last, first + desc.samples - 1) + 1)
                    if tm.convert_sample(self.beats[i].data, desc.fmt, self.mag_w)[2]
                ]
                range_beats.append(offending)
        for name in ("ld_short_err", "ld_long_err"):
            got = self.pulses[name]
            want = expected[name]
            assert len(got) == len(want), f"{name}: {len(got)} pulses, expected {len(want)}"
            for pulse, sample in zip(got, want):
                assert 0 <= pulse - sample <= PULSE_LATENCY, f"{name} in cycle {pulse}, its sample in cycle {sample}"
        pulses = list(self.pulses["ld_range_err"])
        for offending in range_beats:
            mine = [p for p in pulses if any(0 <= p - c <= PULSE_LATENCY for c in offending)]
            assert mine, f"ld_range_err: no pulse at the offending samples (cycles {offending})"
            assert len(mine) <= len(offending), f"ld_range_err: {len(mine)} pulses for {len(offending)} samples"
            for p in mine:
                pulses.remove(p)
        assert not pulses, f"ld_range_err pulses with no offending sample: cycles {pulses}"

    def check_active(self):
        """ld_active high while a block is held (popped, token not taken), low otherwise;
        one cycle of slack at either end for the flop."""
        previous = None
        for cycle, active, pops, taken in self.active_log:
            holding = pops > taken
            if previous is not None and previous == holding and active != int(holding):
                raise AssertionError(f"cycle {cycle}: ld_active {active}, a block {'is' if holding else 'is not'} held")
            previous = holding

    def report_rate(self):
        """Idle cycles between blocks and token latency, for the rate test."""
        spans = self.block_spans()
        cycle_of = dict((index, cycle) for cycle, index in self.transfers)
        gaps = []
        drains = []
        for number, (first, last) in enumerate(spans):
            if number + 1 < len(spans):
                gaps.append(cycle_of[spans[number + 1][0]] - cycle_of[last] - 1)
            drains.append(self.got_tokens[number][2] - cycle_of[last])
        return gaps, drains


# ---------------------------------------------------------------------------
# Testcases
# ---------------------------------------------------------------------------


@unit_test(max_cycles=200_000)
async def load_formats(dut):
    """Sign-magnitude (with negative zeros) and two's complement at every size,
    extremes +-(2^MAG_W - 1): stored words and bit-planes."""
    bench = LoadBench(dut, 1, take=0.5, hold=(0, 60))
    await bench.start()
    full = (1 << bench.mag_w) - 1
    for index, (width, height) in enumerate(cases.SIZES):
        for fmt in (tm.FMT_SIGN_MAG, tm.FMT_TWOS):
            values = random_values(bench.rng, width, height, bench.mag_w, bench.mag_w)
            values[0][0] = full
            values[-1][-1] = -full
            bench.add_block(width, height, values, index % 4, cases.STYLE_SETS[index], fmt)
    await bench.run()
    bench.check()


@unit_test(max_cycles=100_000)
async def load_planes(dut):
    """The OR of magnitudes: every plane count 0..MAG_W, from one bit, a high bit among low ones, zeros."""
    bench = LoadBench(dut, 2)
    await bench.start()
    mag_w = bench.mag_w
    for planes in range(mag_w + 1):
        top = 1 << planes >> 1
        values = [[0, 0, 0], [0, top, 0]] if planes else [[0, 0, 0], [0, 0, 0]]
        bench.add_block(3, 2, values, fmt=planes % 2, negative_zero_prob=0.5)
        mixed = [[bench.rng.randrange(max(1, top)) * (1 if bench.rng.random() < 0.5 else -1) for _ in range(5)] for _ in range(5)]
        mixed[4][4] = -top if planes else 0
        bench.add_block(5, 5, mixed, fmt=(planes + 1) % 2)
    await bench.run()
    bench.check()
    planes_seen = [token[1]["planes"] for token in bench.got_tokens]
    assert sorted(set(planes_seen)) == list(range(mag_w + 1)), f"planes seen {sorted(set(planes_seen))}"


@unit_test(max_cycles=200_000)
async def load_errors(dut):
    """Early cb_last (first sample, middle, sample W x H - 1), late cb_last
    (one, many dropped samples), -2^MAG_W alone and with SHORT or LONG; each
    followed by a good block that must load exactly."""
    bench = LoadBench(dut, 3, take=0.7, hold=(0, 30), gap=0.1)
    await bench.start()
    mag_w = bench.mag_w
    rng = bench.rng
    most_negative = 1 << mag_w  # the two's complement code of -2^MAG_W

    def good(fmt=0):
        bench.add_block(rng.randint(1, 9), rng.randint(1, 9), fmt=fmt, bits=mag_w)

    def codes_of(desc, count):
        values = random_values(rng, count, 1, mag_w, mag_w)[0]
        return [tm.encode_sample(v, desc.fmt, mag_w) for v in values]

    for width, height, cut in ((8, 8, 1), (8, 8, 30), (8, 8, 63), (1, 64, 17), (37, 5, 184)):
        desc = tm.Descriptor(width, height, 1, 0, rng.randrange(2))
        data = codes_of(desc, cut)
        bench.add_raw(desc, [tm.Beat(d, int(i == cut - 1)) for i, d in enumerate(data)])
        good(desc.fmt)
    for width, height, extra in ((4, 4, 1), (4, 4, 9), (1, 1, 3), (64, 1, 70)):
        desc = tm.Descriptor(width, height, 2, tm.STYLE_RESET, rng.randrange(2))
        data = codes_of(desc, width * height + extra)
        bench.add_raw(desc, [tm.Beat(d, int(i == len(data) - 1)) for i, d in enumerate(data)])
        good(desc.fmt)
    # RANGE alone (one and two offending samples), with SHORT, with LONG.
    for kind in ("range", "range2", "range_short", "range_long", "range_last"):
        desc = tm.Descriptor(6, 3, 3, tm.STYLE_SEGMARK, tm.FMT_TWOS)
        count = {"range_short": 7, "range_long": 22}.get(kind, 18)
        data = codes_of(desc, count)
        position = {"range_last": 17, "range_short": 6}.get(kind, 4)
        data[position] = most_negative
        if kind == "range2":
            data[11] = most_negative
        bench.add_raw(desc, [tm.Beat(d, int(i == count - 1)) for i, d in enumerate(data)])
        good(tm.FMT_TWOS)
    # -2^MAG_W's code in sign-magnitude is a negative zero: no error.
    desc = tm.Descriptor(2, 2, 0, 0, tm.FMT_SIGN_MAG)
    bench.add_raw(desc, [tm.Beat(most_negative, 0), tm.Beat(1, 0), tm.Beat(most_negative | 5, 0), tm.Beat(0, 1)])
    good()
    tokens = await bench.run()
    bench.check()
    causes = [token.cause for token in tokens]
    for cause in (tm.CAUSE_SHORT, tm.CAUSE_LONG, tm.CAUSE_RANGE, tm.CAUSE_RANGE | tm.CAUSE_SHORT, tm.CAUSE_RANGE | tm.CAUSE_LONG):
        assert cause in causes, f"bench: no block with cause {cause}"


@unit_test(max_cycles=100_000)
async def load_no_descriptor(dut):
    """Samples with no descriptor queued wait (cb_ready low, no error); the
    block then loads exactly."""
    bench = LoadBench(dut, 4)
    await bench.start()
    bench.add_block(5, 4, bits=12)
    bench.add_block(3, 3, bits=3)
    await bench.run(desc_delay=300)
    bench.check()
    first = bench.transfers[0][0]
    assert first >= 300, f"a sample was taken in cycle {first}, before any descriptor was queued"
    assert bench.no_desc_ready == 0, f"cb_ready high {bench.no_desc_ready} cycles with no descriptor queued"


@unit_test(max_cycles=200_000)
async def load_rate(dut):
    """Back-to-back blocks with the modeller taking and releasing at once: one
    sample per clock inside a block, at most LD_GAP idle cycles between blocks,
    the token at most LD_DRAIN cycles after its write-back begins."""
    bench = LoadBench(dut, 5, take=1.0, hold=(0, 0))
    await bench.start()
    for width, height in ((64, 64), (37, 5), (1, 1), (2, 1), (1, 64), (63, 3), (4, 4), (64, 1), (1, 2), (3, 1)):
        bench.add_block(width, height, bits=bench.mag_w, fmt=(width + height) % 2)
    await bench.run(rate=True)
    bench.check()
    gaps, drains = bench.report_rate()
    bench.log.info(f"idle cycles between blocks {gaps} (LD_GAP {LD_GAP}); last sample to token {drains} (LD_DRAIN {LD_DRAIN})")
    assert bench.ready_low_in_block == 0, f"cb_ready low {bench.ready_low_in_block} cycles inside a block"
    assert max(gaps) <= LD_GAP, f"idle cycles between blocks {gaps} exceed LD_GAP = {LD_GAP}"
    # A token is offered at most LD_DRAIN cycles after the cycle that follows the last sample.
    assert max(drains) <= LD_DRAIN + 1, f"last sample to token {drains} cycles, LD_DRAIN = {LD_DRAIN}"


@unit_test(max_cycles=300_000)
async def load_buffers_held(dut):
    """The modeller holds both buffers for long: the load stalls, writes no
    buffer it does not own, loses nothing; tokens taken late."""
    bench = LoadBench(dut, 6, take=0.05, hold=(300, 1500), gap=0.05)
    await bench.start()
    for index in range(8):
        bench.add_block(bench.rng.randint(1, 64), bench.rng.randint(1, 16), bits=10, fmt=index % 2)
    await bench.run()
    bench.check()


@unit_test(max_cycles=100_000)
async def load_sequence_wrap(dut):
    """300 small blocks and markers: the sequence number counts every popped
    descriptor and wraps at 256."""
    bench = LoadBench(dut, 7)
    await bench.start()
    for index in range(300):
        if index % 37 == 5:
            desc = tm.Descriptor(2, 2)
            bench.add_raw(desc, [tm.Beat(1, 1)])
        else:
            bench.add_block(1 + index % 3, 1, bits=4)
    await bench.run()
    bench.check()
    seqs = [token[1]["seq"] for token in bench.got_tokens]
    assert seqs == [index & 0xFF for index in range(300)], "sequence numbers"


@unit_test(max_cycles=200_000)
async def load_reset(dut):
    """rst_n while a block loads and while a token waits: after release the
    load is idle (no token, cb_ready low until a descriptor) and the next
    blocks load exactly, sequence numbers from 0."""
    started = False
    popped = 0
    for stop_beats in (10, 70):
        bench = LoadBench(dut, 8 + stop_beats, take=0.0, seq_base=popped)
        if not started:
            await bench.start()
            started = True
        bench.add_block(8, 8, bits=9)
        bench.add_block(8, 8, bits=9)
        await bench.run(stop=lambda b, beats, tokens, n=stop_beats: beats >= n)
        assert not bench.errors, "; ".join(bench.errors[:6])
        await reset_in_test(dut, IDLE_INPUTS, ("cb_ready", "ld_blk_valid", "ld_desc_pop", "ld_active", "ld_cbm_ce"))
        after = LoadBench(dut, 9 + stop_beats)
        after.add_block(37, 5, bits=bench.mag_w, fmt=tm.FMT_TWOS)
        after.add_block(2, 3, bits=2)
        await after.run(desc_delay=20)
        after.check()
        assert [t[1]["seq"] for t in after.got_tokens] == [0, 1], "sequence numbers restart at 0 after reset"
        popped = 2


CASES = [
    "load_formats",
    "load_planes",
    "load_errors",
    "load_no_descriptor",
    "load_rate",
    "load_buffers_held",
    "load_sequence_wrap",
    "load_reset",
]
SOURCES = unit_sources("load")
test_load = pytest_entry("load", "arbor_t1enc_load", SOURCES, CASES, mag_ws=(DEFAULT_MAG_W,))
test_load_widths = pytest_entry(
    "load", "arbor_t1enc_load", SOURCES, CASES, mag_ws=(8, 18), only=None if FULL_SWEEP else ("load_formats", "load_planes", "load_errors")
)
test_load_widths.__name__ = "test_load_widths"
