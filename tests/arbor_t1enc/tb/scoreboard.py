"""Scoreboard of the output stream: every word against the model's words,
block by block in order, with the first mismatches reported by block and
word; each finished block's words (the block's own, as they came out) are
decoded by the model's decoder and must rebuild the samples exactly, and a
marker record must be well formed. A reset drops the blocks in flight.
"""

from dataclasses import dataclass, field

from cocotb.triggers import Event

from arbor_t1enc.model import t1_decode as td
from arbor_t1enc.tb import codes


@dataclass
class ExpectedBlock:
    label: str
    result: object  # t1_model.BlockResult
    values: object  # the samples (None for a marker)
    words: list
    received: list = field(default_factory=list)
    done_cycle: int = None
    errors: list = field(default_factory=list)

    @property
    def marker(self):
        return self.result.marker


class Scoreboard:
    def __init__(self, log, max_report=8):
        self.log = log
        self.max_report = max_report
        self.blocks = []
        self.current = 0
        self.errors = []
        self.extra = []
        self.dropped = []  # blocks cut by a reset
        self._done = Event()
        self._done.set()

    def expect(self, label, result, values):
        block = ExpectedBlock(label, result, values, list(result.words))
        self.blocks.append(block)
        self._done.clear()
        return block

    @property
    def pending(self):
        return len(self.blocks) - self.current

    def on_word(self, word, cycle):
        if self.current >= len(self.blocks):
            self.extra.append((cycle, word))
            self.error(f"cycle {cycle}: word {codes.describe_word(word)} with no block expected")
            return
        block = self.blocks[self.current]
        index = len(block.received)
        block.received.append(word)
        if index >= len(block.words):
            self.error(f"{block.label}: word {index} {codes.describe_word(word)} beyond the block's {len(block.words)}")
        elif word != block.words[index]:
            want = block.words[index]
            part = "record" if want.rec else "codeword"
            self.error(f"{block.label}: word {index} ({part}) {codes.describe_word(word)}, expected {codes.describe_word(want)}")
        if word.last:
            self.close(block, cycle)

    def close(self, block, cycle):
        block.done_cycle = cycle
        if len(block.received) != len(block.words):
            self.error(f"{block.label}: {len(block.received)} words, expected {len(block.words)}")
        try:
            if block.marker:
                parsed = td.parse_block_words(block.received)
                td.check_record(parsed)
            else:
                desc = block.result.desc
                td.check_block_words(block.received, block.values, desc.orient, desc.style, desc.fmt, block.result.seq)
        except AssertionError as failure:
            self.error(f"{block.label}: the block's own words do not decode: {failure}")
        self.current += 1
        if self.current >= len(self.blocks):
            self._done.set()

    def error(self, message):
        if len(self.errors) < self.max_report:
            self.log.error(message)
        self.errors.append(message)

    def cut_by_reset(self):
        """Forget every block not finished: a reset drops them."""
        self.dropped += self.blocks[self.current :]
        del self.blocks[self.current :]
        self._done.set()

    async def wait_done(self):
        await self._done.wait()

    def check(self):
        assert not self.errors, f"{len(self.errors)} scoreboard errors: " + "; ".join(self.errors[: self.max_report])
        assert self.current == len(self.blocks), f"{len(self.blocks) - self.current} blocks never finished"

    def summary(self):
        done = self.current
        return f"scoreboard: {done} of {len(self.blocks)} blocks finished, {len(self.errors)} errors"
