#!/usr/bin/env python3
"""Command files for the vrx_ingest unit test, with expected values from the
Sample ingest formulas of the specification."""

import math
import random
import sys

INDEX_MOD = 3 << 30
NO_INDEX = 0xFFFFFFFF
SAMPLE_SPACING = 8
# A sample accepted in cycle a is dropped when its channel is inactive in any
# cycle up to a + 11, and lost when reset is asserted in any cycle up to a + 12
LAST_DROP = 11
LAST_LOSS = 12
# Scenarios touch a channel either right after its sample or this much later
SETTLED = 20

BUILDS = {
    "default": {"NUM_CHANNELS": 8, "MAX_SF": 12, "INDEX_START": 0, "macros": False},
    "wrap": {"NUM_CHANNELS": 8, "MAX_SF": 12, "INDEX_START": INDEX_MOD - 1000,
             "macros": False},
    "small": {"NUM_CHANNELS": 5, "MAX_SF": 8, "INDEX_START": 0, "macros": False},
    "macros": {"NUM_CHANNELS": 8, "MAX_SF": 12, "INDEX_START": 0, "macros": True},
    "small_macros": {"NUM_CHANNELS": 5, "MAX_SF": 8, "INDEX_START": INDEX_MOD - 300,
                     "macros": True},
}


def nco_phasor(phase):
    """cos and sin of table phase p[31:22], straight from the trigonometric form."""
    angle = 2 * math.pi * (phase >> 22) / 1024
    return round(32767 * math.cos(angle)), round(32767 * math.sin(angle))


def sat10(value):
    return min(max(value, -512), 511), not -512 <= value <= 511


def ingest_word(x_i, x_q, phase, gain):
    cos, sin = nco_phasor(phase)
    r_i = (x_i * cos + x_q * sin + (1 << 14)) >> 15
    r_q = (x_q * cos - x_i * sin + (1 << 14)) >> 15
    y_i, sat_i = sat10((r_i * gain + (1 << 21)) >> 22)
    y_q, sat_q = sat10((r_q * gain + (1 << 21)) >> 22)
    return ((y_q & 0x3FF) << 10) | (y_i & 0x3FF), sat_i or sat_q


class Channel:
    def __init__(self, index_start):
        self.active = False
        self.live = False
        self.freq = 0
        self.gain = 256
        self.phase = 0
        self.count = index_start
        self.dropped = 0
        self.saturated = 0
        self.capture = None


class Stim:
    """Builds one command file while it models the ingest."""

    def __init__(self, build, seed):
        cfg = BUILDS[build]
        self.nc = cfg["NUM_CHANNELS"]
        self.ring_len = 3 << (max(cfg["MAX_SF"], 9) - 1)
        self.index_start = cfg["INDEX_START"]
        self.rng = random.Random(seed)
        self.lines = []
        self.channels = [Channel(self.index_start) for _ in range(self.nc)]
        self.ring = {}
        self.absent = 0
        self.now = 100
        self.last_accept = 0
        self.flights = []
        self.set_all_gains()

    def emit(self, text):
        self.lines.append(text)

    def set_all_gains(self):
        for ch in range(self.nc):
            self.emit(f"G {ch} {self.channels[ch].gain:04x}")

    def advance(self, cycles):
        self.now += cycles
        self.flights = [f for f in self.flights if f["accept"] + SETTLED > self.now]

    def in_flight(self, ch, last):
        """Samples of ch that a change in this cycle still reaches."""
        hit = []
        for flight in self.flights:
            if ch is not None and flight["ch"] != ch:
                continue
            if self.now <= flight["accept"] + 1:
                hit.append(flight)
            elif self.now <= flight["accept"] + last + 3:
                raise ValueError("scenario touches a sample close to its ring write")
        return hit

    # Configuration
    def active(self, mask):
        """Activity and live flags together, as in a channel without a disable under way."""
        for ch, state in enumerate(self.channels):
            now = bool((mask >> ch) & 1)
            if not now:
                for flight in self.in_flight(ch, LAST_DROP):
                    self.kill(flight, dropped=True)
            if now and not state.active:
                state.phase = 0
                state.count = self.index_start
            state.active = now
            state.live = now
        self.emit(f"A {mask:02x}")

    def live(self, mask):
        """Live flags alone, as from the disabling write to the deactivation. Samples
        in flight are still written while their channel stays active."""
        for ch, state in enumerate(self.channels):
            state.live = bool((mask >> ch) & 1)
            if state.live and not state.active:
                raise ValueError(f"channel {ch} live but not active")
        self.emit(f"L {mask:02x}")

    def kill(self, flight, dropped):
        state = self.channels[flight["ch"]]
        key = (flight["ch"], flight["slot"])
        if flight["old_word"] is None:
            del self.ring[key]
        else:
            self.ring[key] = flight["old_word"]
        state.count = flight["index"]
        state.capture = flight["old_capture"]
        if flight["saturated"]:
            state.saturated -= 1
        if dropped:
            state.dropped += 1
        self.flights.remove(flight)

    def freq(self, ch, value):
        self.channels[ch].freq = value & 0xFFFFFFFF
        self.emit(f"N {ch} {value & 0xFFFFFFFF:08x}")

    def gain(self, ch, value):
        self.channels[ch].gain = value
        self.emit(f"G {ch} {value:04x}")

    def timestamp(self, value):
        self.emit(f"T {value:016x}")

    def wait(self, cycles):
        self.emit(f"C {cycles}")
        self.advance(cycles)

    def reset(self, cycles=4):
        for flight in self.in_flight(None, LAST_LOSS):
            self.kill(flight, dropped=False)
        self.emit(f"Z {cycles}")
        for state in self.channels:
            state.phase = 0
            state.count = self.index_start
            state.capture = None
        self.advance(cycles + 1)
        self.last_accept = self.now

    # Samples
    def sample(self, ch, x_i, x_q, gap=SAMPLE_SPACING):
        index = NO_INDEX
        accept = max(self.now, self.last_accept + max(gap, SAMPLE_SPACING))
        self.advance(accept - self.now)
        if ch >= self.nc:
            self.absent += 1
        elif not self.channels[ch].live:
            self.channels[ch].dropped += 1
        else:
            state = self.channels[ch]
            index = state.count
            slot = index % self.ring_len
            word, saturated = ingest_word(x_i, x_q, state.phase, state.gain)
            self.flights.append({"ch": ch, "slot": slot, "index": index, "accept": accept,
                                 "old_word": self.ring.get((ch, slot)),
                                 "old_capture": state.capture, "saturated": saturated})
            self.ring[(ch, slot)] = word
            state.saturated += saturated
            state.phase = (state.phase + state.freq) & 0xFFFFFFFF
            state.count = (index + 1) % INDEX_MOD
            if index % 256 == 0:
                state.capture = index
        self.emit(f"S {gap} {ch} {x_i & 0xFFFFFF:06x} {x_q & 0xFFFFFF:06x} {index:08x}")
        self.last_accept = accept
        self.advance(1)

    def random_sample(self, ch, bits=23, gap=SAMPLE_SPACING):
        limit = 1 << bits
        self.sample(ch, self.rng.randrange(-limit, limit), self.rng.randrange(-limit, limit), gap)

    # Checks
    def read(self, ch, slot):
        self.emit(f"R {ch} {slot} {self.ring[(ch, slot)]:05x}")

    def read_channel(self, ch, count=None, skip_recent=0):
        """Queue reads of the newest written slots of a channel, oldest first."""
        state = self.channels[ch]
        written = [s for (c, s) in self.ring if c == ch]
        if count is None:
            count = len(written)
        newest = (state.count - 1) % INDEX_MOD
        slots = []
        for back in range(skip_recent, min(count + skip_recent, len(written))):
            slot = ((newest - back) % INDEX_MOD) % self.ring_len
            if (ch, slot) in self.ring:
                slots.append(slot)
        for slot in reversed(slots):
            self.read(ch, slot)

    def drain(self):
        self.emit("D")

    def settle(self):
        self.wait(SETTLED)

    def check_counts(self):
        for ch, state in enumerate(self.channels):
            self.emit(f"W {ch} {state.count:08x}")
            self.emit(f"E {ch} {state.dropped} {state.saturated}")
            if state.capture is not None:
                self.emit(f"P {ch} {state.capture:08x}")
        self.emit(f"X {self.absent}")

    def check_all(self):
        self.settle()
        for ch in range(self.nc):
            self.read_channel(ch)
        self.drain()
        self.check_counts()

    def text(self):
        return "\n".join(self.lines + ["END"]) + "\n"


# Scenarios
def test_basic(stim):
    stim.active(0x01)
    for _ in range(300):
        stim.random_sample(0, bits=20)
    stim.check_all()


def test_nco_gain(stim):
    stim.active(0x06)
    stim.freq(1, 0x0123_4567)
    stim.freq(2, -0x0765_4321)
    gains = [256, 1, 65535, 1024, 37, 300, 4096]
    for block, gain in enumerate(gains):
        stim.gain(1, gain)
        stim.gain(2, gains[(block + 3) % len(gains)])
        if block == 4:
            stim.freq(1, 0x8000_0001)
        for _ in range(60):
            stim.random_sample(1 + stim.rng.randrange(2), bits=23)
        # Full-scale corners
        for x_i, x_q in ((-(1 << 23), -(1 << 23)), ((1 << 23) - 1, (1 << 23) - 1),
                         (-(1 << 23), (1 << 23) - 1), (0, 0)):
            stim.sample(1, x_i, x_q)
    stim.check_all()


def test_interleave(stim):
    stim.active(0xB5)
    for ch in range(8):
        stim.freq(ch, stim.rng.randrange(-(1 << 31), 1 << 31))
        stim.gain(ch, stim.rng.choice([64, 256, 700, 2000]))
    for n in range(4000):
        ch = stim.rng.randrange(8)
        stim.random_sample(ch, bits=stim.rng.choice([12, 20, 23]))
        # Reads of older slots run beside the writes
        if n % 40 == 39:
            for read_ch in (0, 2, 4):
                if stim.channels[read_ch].count > 40:
                    stim.read_channel(read_ch, count=6, skip_recent=8)
    stim.emit("K 1")
    stim.check_all()


def test_wrap(stim):
    stim.active(0x09)
    stim.freq(0, 0x0010_0000)
    stim.freq(3, -0x0003_0000)
    for n in range(2600):
        ch = 0 if n % 2 == 0 else 3
        stim.random_sample(ch, bits=21)
        if n % 512 == 511:
            stim.settle()
            stim.check_counts()
    stim.check_all()


def test_absent(stim):
    stim.active(0x0B)
    for n in range(2400):
        if n < 1000:
            ch = stim.rng.randrange(8)
        else:
            ch = 0 if n % 3 else stim.rng.randrange(8)
        stim.random_sample(ch, bits=22)
        if n % 100 == 99:
            stim.read_channel(0, count=4, skip_recent=8)
    stim.emit("K 1")
    stim.check_all()


def test_reenable(stim):
    stim.freq(2, 0x0200_0000)
    stim.freq(5, 0x0040_0000)
    stim.active(0x24)
    for _ in range(270):
        stim.random_sample(2, bits=20)
        stim.random_sample(5, bits=20)
    stim.check_all()

    # Disable right after a sample: it is dropped, and so are the ones that follow
    stim.settle()
    stim.random_sample(2, bits=20)
    stim.active(0x20)
    for _ in range(10):
        stim.random_sample(2, bits=20)
        stim.random_sample(5, bits=20)
    stim.settle()
    stim.check_counts()

    # Enable again: index, slot and phase restart
    stim.active(0x24)
    for _ in range(300):
        stim.random_sample(2, bits=20)
    stim.check_all()

    # Off and on again at once with a sample in flight
    stim.settle()
    stim.random_sample(2, bits=20)
    stim.active(0x20)
    stim.wait(1)
    stim.active(0x24)
    for _ in range(20):
        stim.random_sample(2, bits=20)
    stim.check_all()

    # Reset with a sample in flight
    stim.settle()
    stim.random_sample(5, bits=20)
    stim.reset(6)
    for _ in range(20):
        stim.random_sample(5, bits=20)
        stim.random_sample(2, bits=20)
    stim.check_all()


def test_disable(stim):
    stim.freq(3, 0x0300_0000)
    stim.freq(6, -0x0050_0000)
    stim.active(0x48)
    for _ in range(200):
        stim.random_sample(3, bits=20)
        stim.random_sample(6, bits=20)
    stim.check_all()

    # Disabling write right after a sample: the channel stays active until its last
    # job has retired, so that sample is written, and the later ones are dropped
    stim.settle()
    stim.random_sample(3, bits=20)
    stim.live(0x40)
    for _ in range(40):
        stim.random_sample(3, bits=20)
        stim.random_sample(6, bits=20)
    stim.check_all()

    # Deactivation, with samples that are still dropped
    stim.settle()
    stim.active(0x40)
    for _ in range(10):
        stim.random_sample(3, bits=20)
    stim.settle()
    stim.check_counts()

    # Enable with a sample in the first active cycle, which is written at INDEX_START
    stim.active(0x48)
    for _ in range(300):
        stim.random_sample(3, bits=20)
    stim.check_all()

    # Disabling write and deactivation right after a sample, which is dropped
    stim.settle()
    stim.random_sample(3, bits=20)
    stim.live(0x40)
    stim.active(0x40)
    stim.settle()
    stim.check_counts()
    stim.active(0x48)
    for _ in range(50):
        stim.random_sample(3, bits=20)
    stim.check_all()

    # Disabling write with no sample in flight, then the deactivation
    stim.settle()
    stim.live(0x40)
    for _ in range(20):
        stim.random_sample(3, bits=20)
        stim.random_sample(6, bits=20)
    stim.settle()
    stim.active(0x40)
    stim.check_all()


def test_capture(stim):
    stim.timestamp(0xFFFF_FFFF_FFFF_E000)
    stim.active(0x81)
    for n in range(1100):
        stim.random_sample(0 if n % 2 else 7, bits=16, gap=stim.rng.choice([8, 8, 9, 15, 40]))
        if n % 128 == 127:
            stim.settle()
            stim.check_counts()
    stim.timestamp(0x0123_4567_89AB_CDEF)
    for n in range(600):
        stim.random_sample(7, bits=16)
    stim.check_all()


TESTS = {
    "basic": ("default", test_basic),
    "nco_gain": ("default", test_nco_gain),
    "interleave": ("default", test_interleave),
    "reenable": ("default", test_reenable),
    "disable": ("default", test_disable),
    "capture": ("default", test_capture),
    "wrap": ("wrap", test_wrap),
    "absent": ("small", test_absent),
    "interleave_macros": ("macros", test_interleave),
    "absent_macros": ("small_macros", test_absent),
}


def generate(name, seed=1):
    build, scenario = TESTS[name]
    stim = Stim(build, seed + sum(map(ord, name)))
    scenario(stim)
    return stim.text()


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in TESTS:
        sys.exit(f"usage: gen_ingest.py <{'|'.join(TESTS)}> <output>")
    with open(sys.argv[2], "w", encoding="ascii") as out:
        out.write(generate(sys.argv[1]))


if __name__ == "__main__":
    main()
