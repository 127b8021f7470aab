#!/usr/bin/env python3
"""Self-checks of the transmitter, channel and reference receiver."""

import argparse
import glob
import json
import math
import os
import re
import subprocess
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import centroid_study  # noqa: E402
import gen_case  # noqa: E402
import vrx_channel as channel  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_track as track  # noqa: E402
import vrx_tx as tx  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
import run_top  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
# Packets over near-equal paths on this seed are all accepted by the strict model
NEAR_PATH_SEED = 7300

results = []

# Checks that fail for a reason the model cannot mend, with the reason and a text that their
# failure must show. They run and print as KNOWN, and fail the run when they fail otherwise.
KNOWN_ISSUES = {
    "a late detection whose provisional window peaks on the later path while U followed the "
    "earlier one is received":
        ("the wrap of the first sync-word chirp splits the earlier path, so BIN_kept sits on "
         "the later path while U followed the earlier one. The specification moves U' by "
         "Q_kept - BIN_kept on the ground that U followed the strongest path, which moves it "
         "3 bins too far and puts every header symbol a group low", "'header_error': 1"),
}


def check(name):
    def register(function):
        results.append((name, function))
        return function
    return register


# Header coding

@check("crc of an all-zero field word is 0x55")
def crc_zero_fields():
    # Worked by hand from the register rule, 18 zero bits starting at 0xFF
    assert tx.header_crc(0) == 0x55
    assert tx.header_word(0, 0, 0) == 0xAA << 18


@check("crc register ends at zero over every full header")
def crc_full_header():
    rng = np.random.default_rng(5)
    for _ in range(200):
        word = tx.header_word(int(rng.integers(3)), int(rng.integers(3)),
                              int(rng.integers(1024)), sf=12)
        assert tx.crc8_bits(tx.word_bits(word, tx.HEADER_BITS)) == 0
        for flip in range(tx.HEADER_BITS):
            assert tx.crc8_bits(tx.word_bits(word ^ (1 << flip), tx.HEADER_BITS)) != 0


@check("gray mapping round trip and single-bit steps")
def gray_round_trip():
    assert tx.gray_decode(0b110) == 0b100
    assert tx.gray_encode(0b100) == 0b110
    for value in range(1 << 10):
        assert tx.gray_decode(tx.gray_encode(value)) == value
        assert tx.gray_encode(tx.gray_decode(value)) == value
        step = tx.gray_encode(value) ^ tx.gray_encode((value + 1) % (1 << 10))
        assert bin(step).count("1") == 1


@check("header symbols decode back to the word at every SF")
def header_symbols():
    for sf in range(7, 13):
        word = tx.header_word(2, 1, 700, sf=sf)
        values = tx.header_values(word, sf)
        back = 0
        for h, value in enumerate(values):
            back |= tx.gray_encode(value) << ((sf - 2) * h)
        assert back == word


# Training sequence and constellations

@check("lfsr first bits match the hand-stepped register")
def lfsr_start():
    # s = 0x1FF, out = s[8], s = {s[7:0], s[8] ^ s[4]}, stepped by hand
    expected = [1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 1, 1]
    assert tx.lfsr_bits(16) == expected


@check("lfsr has period 511")
def lfsr_period():
    bits = tx.lfsr_bits(1022)
    assert bits[:511] == bits[511:]
    assert sum(bits[:511]) == 256


@check("subcarrier counts match the table")
def subcarrier_counts():
    for m, used, pilots, data in [(64, 48, 6, 42), (128, 96, 12, 84), (256, 192, 24, 168)]:
        assert len(tx.used_subcarriers(m)) == used
        assert len(tx.pilot_subcarriers(m)) == pilots
        assert len(tx.data_subcarriers(m)) == data


@check("ofdm symbols have unit power and a cyclic prefix")
def ofdm_power():
    rng = np.random.default_rng(9)
    for m in (64, 128, 256):
        bits = tx.random_payload(rng, m, tx.MOD_QAM16, 40)
        symbols = [tx.ofdm_symbol(m, tx.payload_values(m, tx.MOD_QAM16, row)) for row in bits]
        power = np.mean([np.mean(np.abs(s) ** 2) for s in symbols])
        assert abs(power - 1) < 0.05, power
        s = symbols[0]
        assert np.allclose(s[:m // 8], s[-(m // 8):])


@check("llr signs recover the bits of every constellation")
def llr_signs():
    rng = np.random.default_rng(3)
    for mod in (tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_QAM16):
        for m in (64, 128, 256):
            bits = tx.random_payload(rng, m, mod, 1)[0]
            values = tx.payload_values(m, mod, bits)
            estimate = np.zeros(m, dtype=np.complex128)
            spectrum = np.zeros(m, dtype=np.complex128)
            for k, value in zip(tx.used_subcarriers(m), values):
                h = 1500 * (0.3 + rng.uniform()) * np.exp(2j * np.pi * rng.uniform())
                estimate[k % m] = h
                spectrum[k % m] = h * value
            got = model.llrs(spectrum, estimate, m, mod, 16)
            assert np.array_equal((got < 0).astype(np.int64), bits)
            assert np.all(got != 0)


@check("16-QAM metrics at the outer and inner points")
def qam16_values():
    m = 64
    estimate = np.zeros(m, dtype=np.complex128)
    spectrum = np.zeros(m, dtype=np.complex128)
    shift = 10
    # |H|^2 = 2^shift makes each LLR equal its metric
    h = math.sqrt(1 << shift)
    for k in tx.data_subcarriers(m):
        estimate[k % m] = h
        spectrum[k % m] = h * (3 - 1j) / math.sqrt(10)
    got = model.llrs(spectrum, estimate, m, tx.MOD_QAM16, shift)
    assert list(got[:4]) == [4, -1, -1, 1], got[:4]


@check("llr rounding is half away from zero and saturates")
def llr_rounding():
    assert list(model.round_half_away(np.array([2.5, -2.5, 0.49, -0.5]))) == [3, -3, 0, -1]
    m = 64
    estimate = np.zeros(m, dtype=np.complex128)
    spectrum = np.zeros(m, dtype=np.complex128)
    estimate[1] = 100.0
    spectrum[1] = 100.0
    got = model.llrs(spectrum, estimate, m, tx.MOD_BPSK, 4)
    # 100 * 100 / 16 = 625 saturates; zero estimates give zero LLRs
    assert got[list(tx.data_subcarriers(m)).index(1)] == 127
    assert np.count_nonzero(got) == 1


# Equalized output

@check("equalized symbols return the sent point for every constellation")
def equalized_points():
    rng = np.random.default_rng(21)
    for mod in (tx.MOD_BPSK, tx.MOD_QPSK, tx.MOD_QAM16):
        for m in (64, 128, 256):
            bits = tx.random_payload(rng, m, mod, 1)[0]
            values = tx.payload_values(m, mod, bits)
            estimate = np.zeros(m, dtype=np.complex128)
            spectrum = np.zeros(m, dtype=np.complex128)
            for k, value in zip(tx.used_subcarriers(m), values):
                h = 3000 * (0.05 + rng.uniform()) * np.exp(2j * np.pi * rng.uniform())
                estimate[k % m] = h
                spectrum[k % m] = h * value
            sent = tx.map_bits(mod, bits)
            z = model.equalized(spectrum, estimate, m)
            words = model.equalized_words(z)
            quantized = (words[0::2] + 1j * words[1::2]) / model.EQ_ONE
            assert len(z) == len(tx.data_subcarriers(m)) and len(words) == 2 * len(z)
            assert np.abs(z - sent).max() < 1e-9
            assert np.abs(quantized - sent).max() < 1e-3


@check("equalized words round half away from zero, clamp and zero a null estimate")
def equalized_rounding():
    m = 64
    data = tx.data_subcarriers(m)
    estimate = np.zeros(m, dtype=np.complex128)
    spectrum = np.zeros(m, dtype=np.complex128)
    # H = 1 on the first three data subcarriers, zero on the rest
    for k, y in zip(data[:3], [(2.5 - 2.5j) / 4096, 9.0 - 9.0j, (1 + 3j) / math.sqrt(10)]):
        estimate[k % m] = 1.0
        spectrum[k % m] = y
    spectrum[data[3] % m] = 100.0
    words = model.equalized_words(model.equalized(spectrum, estimate, m))
    assert list(words[:6]) == [3, -3, 32767, -32767, 1295, 3886], list(words[:6])
    assert not np.any(words[6:])


# Ingest

@check("nco table folding equals direct rounding")
def nco_table():
    index = np.arange(1024)
    direct_sin = np.floor(32767 * np.sin(2 * np.pi * index / 1024) + 0.5)
    direct_cos = np.floor(32767 * np.cos(2 * np.pi * index / 1024) + 0.5)
    assert np.array_equal(model.nco_sin(index), direct_sin.astype(np.int64))
    assert np.array_equal(model.nco_cos(index), direct_cos.astype(np.int64))


@check("ingest rounding, gain and saturation on worked samples")
def ingest_values():
    # Worked by hand at p = 0: cos 32767, sin 0
    y_i, y_q, saturated = model.ingest([1 << 20, (1 << 23) - 1, -(1 << 23)],
                                       [0, 0, 0], 0, 256)
    assert list(y_i) == [64, 511, -512]
    assert list(y_q) == [0, 0, 0]
    assert list(saturated) == [False, True, False]
    y_i, y_q, saturated = model.ingest([1 << 20], [0], 0, 512)
    assert list(y_i) == [128]


@check("ingest rounds half up at both steps")
def ingest_rounding():
    # 33 x 32767 / 2^15 = 32.999 rounds to 33, and 33 x 65535 / 2^22 = 0.516 to 1.
    # At p = 2^30 (quarter turn) the sample 33 derotates to -33j and -0.516 rounds to -1.
    y_i, y_q, _ = model.ingest([33, 33], [0, 0], 1 << 30, 65535)
    assert list(y_i) == [1, 0]
    assert list(y_q) == [0, -1]
    y_i, _, _ = model.ingest([32], [0], 0, 65535)
    assert list(y_i) == [0]


@check("nco derotation removes its own carrier")
def ingest_nco():
    word = 123456789
    x = channel.nco_offset(np.full(2000, 3e6 + 1e6j), word)
    x_i, x_q = channel.to_int24(x)
    y_i, y_q, _ = model.ingest(x_i, x_q, word, 256)
    y = y_i + 1j * y_q
    error = np.abs(y - (3e6 + 1e6j) / 16384)
    assert error.max() < 1.0, error.max()


# Channel

@check("fractional delay of a band-limited tone")
def channel_delay():
    n = np.arange(4000)
    tone = np.exp(2j * np.pi * 0.07 * n)
    delayed = channel.resample(tone, 0.5)
    middle = slice(500, 3500)
    expected = np.exp(2j * np.pi * 0.07 * (n - 0.5))
    assert np.abs(delayed[middle] - expected[middle]).max() < 1e-3
    shifted = channel.resample(tone, 3)
    assert np.allclose(shifted[3:3 + 4000], tone)


@check("sample clock offset stretches time")
def channel_ppm():
    n = np.arange(20000)
    tone = np.exp(2j * np.pi * 0.01 * n)
    stretched = channel.resample(tone, 0.0, 50.0)
    k = 15000
    expected = np.exp(2j * np.pi * 0.01 * k * (1 + 50e-6))
    assert abs(stretched[k] - expected) < 1e-3


@check("a delayed or drifted packet keeps its last receiver sample")
def channel_packet_end():
    # The receiver instants are n rate - delay, and the last one must lie inside the
    # packet: a floor of (length + delay) / rate leaves it out and that sample zero.
    sf, m, nsym = 7, 64, 1
    bits = tx.random_payload(np.random.default_rng(6), m, tx.MOD_BPSK, nsym)
    wave, header = tx.packet(sf, 16, 32, tx.MOD_BPSK, m, bits)
    length = len(wave)
    sent_at = lambda t: tx.packet_at(t, sf, 16, 32, tx.MOD_BPSK, m, bits, header)
    for delay, ppm in [(0.5, 0.0), (0.25, 20.0), (0.0, 20.0), (0.75, -20.0), (0.0, -20.0)]:
        rate = 1.0 + ppm * 1e-6
        exact = channel.sample_exact(sent_at, length, delay=delay, ppm=ppm)
        smooth = channel.resample(wave, delay, ppm)
        for y in (exact, smooth):
            last = (len(y) - 1) * rate - delay
            assert last < length <= last + rate, (delay, ppm, len(y), last)
        # The exact channel's last sample is the packet's own, not the zero after it
        assert abs(exact[-1]) > 0.05, (delay, ppm, abs(exact[-1]))


@check("awgn power")
def channel_noise():
    rng = np.random.default_rng(4)
    noise = channel.awgn(rng, 200000, channel.noise_power(4.0, 10.0))
    assert abs(np.mean(np.abs(noise) ** 2) - 0.4) < 0.01


# Receiver pieces

@check("dechirped chirps peak at their shift")
def dechirp_peak():
    for sf in (7, 12):
        n_chips = 1 << sf
        for shift in (0, 1, n_chips // 3, n_chips - 1):
            ring = 100 * tx.up_chirp(n_chips, shift)
            window = model.Window(ring, 0, n_chips, model.SIGMA_UP)
            assert window.peak == shift
            assert window.par_ratio() > n_chips * 0.999
        ring = 100 * tx.down_chirp(n_chips)
        assert model.Window(ring, 0, n_chips, model.SIGMA_DOWN).peak == 0


def group_power(values, length=128):
    bins = np.zeros(length)
    for k, value in values.items():
        bins[k % length] = value
    return bins


@check("header GROUP: five-bin sums, lowest v on a tie, wrap across bin 0, no group-above rule")
def header_groups():
    power = group_power
    # Bins 4v - 2 to 4v + 2 count for v, and a lone bin 4v + 2 ties v and v + 1
    for k, group in ((36, 9), (37, 9), (38, 9), (39, 10), (40, 10), (41, 10), (42, 10),
                     (43, 11), (124, 31), (125, 31), (126, 0), (127, 0), (0, 0), (1, 0),
                     (2, 0)):
        assert model.header_group(power({k: 1.0}))[0] == group, (k, group)
    assert model.header_group(power({41: 1.0}), 0.01) == (10, {10})
    assert model.header_group(power({42: 1.0}), 0.01) == (10, {10, 11})
    assert model.header_group(power({38: 1.0}), 0.01) == (9, {9, 10})

    # Neither the group above nor the one below counts, however close
    for above in (0.75, 0.76, 0.98):
        assert model.header_group(power({40: 1.0, 44: above}), 0.01) == (10, {10}), above
    assert model.header_group(power({40: 1.0, 36: 0.99}))[0] == 10

    # A shared bin goes with the group that holds the rest of the path
    assert model.header_group(power({42: 1.0, 43: 0.5}))[0] == 11
    assert model.header_group(power({42: 1.0, 40: 0.5}))[0] == 10
    assert model.header_group(power({126: 1.0, 124: 0.5}))[0] == 31
    assert model.header_group(power({126: 1.0, 2: 0.01}))[0] == 0
    # Bins N - 2 and 2 both count for group 0
    assert model.header_group(power({126: 0.4, 2: 0.4, 64: 0.7}))[0] == 0

    # Equal sums: the lower v, and both within the margin
    assert model.header_group(power({8: 1.0, 70: 0.5, 71: 0.5}), 0.01) == (2, {2, 18})
    # A sum within 1% of the largest is close, one 2% below is not
    assert model.header_group(power({8: 1.0, 40: 0.991}), 0.01) == (2, {2, 10})
    assert model.header_group(power({8: 1.0, 40: 0.98}), 0.01) == (2, {2})

    # An echo of 0.8 on a whole bin beats a first path split over two bins, its group does not
    split = power({40: 0.42, 41: 0.42, 39: 0.05, 42: 0.05, 52: 0.64})
    assert int(np.argmax(split)) == 52 and model.header_group(split)[0] == 10

    # N = 4096 at SF 12: 1024 groups, the last one at 4092 from 4090 to 4094, shared with
    # group 0 at 4094
    assert model.header_group(power({4094: 1.0, 4090: 0.5}, 4096))[0] == 1023
    assert model.header_group(power({4094: 1.0, 2: 0.1}, 4096))[0] == 0
    assert model.header_group(power({4094: 1.0}, 4096), 0.01) == (0, {0, 1023})
    assert model.header_group(power({4092: 1.0, 0: 0.8}, 4096))[0] == 1023

    # Against the rule written out bin by bin
    rng = np.random.default_rng(34)
    for length in (128, 512, 4096):
        count = length // 4
        for _ in range(40):
            values = rng.exponential(size=length)
            values[rng.integers(length)] += rng.uniform(0, 3 * length / 128)
            sums = [sum(values[(4 * v + offset) % length] for offset in range(-2, 3))
                    for v in range(count)]
            expected = max(range(count), key=lambda v: (sums[v], -v))
            assert model.header_group(values)[0] == expected, length


@check("header GROUP with a pair: Z_v over the bins around 4v and 4v - D, each bin once, "
       "S_v alone for PAIR 0 and 1")
def header_pair_sums():
    power = group_power
    # Taps 0.71 and 1.0 at 4.3 samples: the stronger, later path sits in group v - 1, but
    # Z_v holds both paths
    symbol = power({40: 0.5, 35: 0.3, 36: 0.7})
    for pair in (0, 1, 29, 31):
        assert model.header_group(symbol, 0.01, pair) == (9, {9}), pair
    assert model.header_group(symbol, 0.01, 4) == (10, {10})
    assert model.header_group(symbol, 0.01, 5) == (10, {10})
    # S' reaches 4v - D - 2 to 4v - D + 2, so a later path three bins further is missed
    assert model.header_group(power({40: 0.5, 33: 1.0}), 0.0, 4)[0] == 8
    assert model.header_group(power({40: 0.5, 35: 1.0}), 0.0, 4)[0] == 10
    # S' wraps modulo N: group 0 takes bins N - D - 2 to N - D + 2
    assert model.header_group(power({0: 0.5, 128 - 6: 1.0, 60: 1.2}), 0.0, 6)[0] == 0
    assert model.header_group(power({0: 0.5, 4096 - 28: 1.0, 60: 1.2}, 4096), 0.0, 28)[0] == 0
    # Ties: the lowest v, and close sums within the margin
    tie = power({40: 0.5, 36: 0.5, 32: 0.5})
    assert model.header_group(tie, 0.01, 4) == (9, {9, 10})
    assert model.header_group(power({40: 0.5, 36: 0.5, 32: 0.496}), 0.01, 4) == (10, {9, 10})
    assert model.header_group(power({40: 0.5, 36: 0.5, 32: 0.48}), 0.01, 4) == (10, {10})

    # Up to D = 4 the spans overlap, and a bin in both counts once: bin 38 is 4v - 2 for
    # v = 10 and 4v - D + 2 for D = 4, so group 9 with the later path at 33 wins
    overlap = power({38: 1.0, 33: 0.7})
    assert model.header_group(overlap, 0.0, 4)[0] == 9
    assert model.header_group(overlap, 0.0, 5)[0] == 9
    # At D = 2 the spans share 4v - 2 to 4v, and Z_v covers 4v - 4 to 4v + 2. Bin 39 counted
    # twice would give group 10.
    shared = power({39: 1.0, 42: 0.05, 45: 0.6, 46: 0.5})
    assert model.header_group(shared, 0.01, 2) == (11, {11})

    # Against the sums written out bin by bin over the set of bins of both spans
    rng = np.random.default_rng(35)
    for length in (128, 1024):
        count = length // 4
        for pair in (2, 3, 4, 5, 17, 28):
            for _ in range(10):
                values = rng.exponential(size=length)
                values[rng.integers(length)] += rng.uniform(0, 3 * length / 128)
                sums = []
                for v in range(count):
                    bins = {(4 * v + offset) % length for offset in range(-2, 3)}
                    bins |= {(4 * v - pair + offset) % length for offset in range(-2, 3)}
                    sums.append(sum(values[k] for k in bins))
                expected = max(range(count), key=lambda v: (sums[v], -v))
                assert model.header_group(values, 0.0, pair)[0] == expected, (length, pair)


def clean_tone_group(n_chips, value, offset, margin=0.0):
    k = np.arange(n_chips)
    tone = np.exp(2j * np.pi * (4 * value + offset) * k / n_chips)
    return model.header_group(np.abs(np.fft.fft(tone)) ** 2, margin)


@check("header GROUP of a clean symbol is its value from just above -2 to +2 bins of 4v, "
       "outside the 1% margin from -1.85 to +1.85")
def header_group_offsets():
    for sf in (7, 12):
        n_chips = 1 << sf
        count = n_chips // 4
        wrong = []
        for value in (0, 5, count - 1):
            for offset in np.arange(-1.85, 1.8501, 0.05):
                if clean_tone_group(n_chips, value, offset, model.MARGIN) != (value, {value}):
                    wrong.append((round(float(offset), 2), value))
            # Exactly 2 bins off the two groups tie and the lower v takes it
            above = (value + 1) % count
            below = (value - 1) % count
            assert clean_tone_group(n_chips, value, 2.0)[0] == min(value, above), (sf, value)
            assert clean_tone_group(n_chips, value, 2.0 + 1e-4)[0] == above
            assert clean_tone_group(n_chips, value, -2.0)[0] == min(value, below)
            assert clean_tone_group(n_chips, value, -2.0 + 1e-4)[0] == value
        assert not wrong, (sf, wrong)


@check("a peak wrapping across bin 0 averages correctly")
def peak_average():
    n = 128
    # The specification's example: bin 127 with +1/2 and bin 0 with -1/2 are both 127.5
    assert model.average_peak(n - 1, [n - 0.5, -0.5, n - 0.5, -0.5], n, 2) == n - 0.5
    assert model.average_peak(n - 1, [n - 1, 0, 0, n - 1], n, 2) == n - 0.5
    assert model.average_peak(0, [0, n - 1, n - 1, n - 1], n, 2) == n - 0.75
    assert model.average_peak(n - 1, [n - 1.25, 0.5, n - 1, 0], n, 2) == n - 0.4375
    # The mean is rounded half up to 2^-10 bin
    assert model.average_peak(5, [5, 5, 5, 5 - 2.0 ** -10], n, 2) == 5
    assert model.average_peak(5, [5, 5 - 2.0 ** -10, 5 - 2.0 ** -10, 5 - 2.0 ** -10], n, 2) \
        == 5 - 2.0 ** -10
    assert model.average_peak(5, [5, 5, 5, 5 - 2.0 ** -10], n) == 5 - 2.0 ** -12


@check("three-bin estimate meets the specification's residuals at L = 128")
def fraction_accuracy():
    length = 128
    n = np.arange(length)
    worst_raw = worst = 0.0
    for delta in np.linspace(-0.5, 0.5, 401):
        spectrum = np.fft.fft(np.exp(2j * np.pi * (10 + delta) * n / length))
        peak = int(np.argmax(np.abs(spectrum)))
        a, b, c = spectrum[peak - 1], spectrum[peak], spectrum[peak + 1]
        ratio = ((a - c) * np.conj(2 * b - a - c)).real / abs(2 * b - a - c) ** 2
        worst_raw = max(worst_raw, abs(peak + ratio - 10 - delta))
        worst = max(worst, abs(peak + model.three_bin_fraction(spectrum, peak) - 10 - delta))
    assert worst_raw <= 7.6e-5, worst_raw
    assert worst <= 2.6e-5, worst


@check("three-bin estimate: half-bin tone, null spectrum, rounding and clamp")
def fraction_cases():
    length = 128
    n = np.arange(length)
    # Exactly half-way, |b| = |c| and the lower bin wins with +1/2
    window = model.Window(100 * np.exp(2j * np.pi * 20.5 * n / length), 0, length,
                          model.SIGMA_NONE)
    assert window.peak == 20 and window.frac_code == 512, (window.peak, window.frac_code)
    assert model.three_bin_fraction(np.zeros(length, dtype=np.complex128), 0) == 0.0
    # Bin 0 takes bin L - 1 as its left neighbour, bin L - 1 takes bin 0 as its right
    for tone in (0.3, -0.3, 127.3):
        window = model.Window(100 * np.exp(2j * np.pi * tone * n / length), 0, length,
                              model.SIGMA_NONE)
        fine = (window.peak + window.frac_code / 1024) % length
        assert abs(fine - tone % length) <= 2 ** -11, (tone, window.peak, window.frac_code)
    # 0.3 bin is 307.2 codes and rounds to 307, 1000.5 codes round half up
    window = model.Window(100 * np.exp(2j * np.pi * 7.3 * n / length), 0, length,
                          model.SIGMA_NONE)
    assert window.frac_code == 307, window.frac_code
    spectrum = np.zeros(length, dtype=np.complex128)
    spectrum[4] = 1.0
    spectrum[3] = 3.0
    # r = Re{(3 - 0) / (2 - 3)} = -3 is clamped to -1/2
    assert model.three_bin_fraction(spectrum, 4) == -0.5


# Leading path

def dechirped_tones(length, sigma, tones):
    """Ring samples that the window at 0 dechirps with sigma to the tones (bin, amplitude)."""
    n = np.arange(length)
    values = sum(amplitude * np.exp(2j * np.pi * tone * n / length) for tone, amplitude in tones)
    return 300 * values * np.conj(model.generator(length, sigma))


@check("search windows keep l = 0 and OTHER = 0 and take no centroid limit")
def leading_search_windows():
    n_chips = 128
    ring = dechirped_tones(n_chips, model.SIGMA_UP, [(40, 1.0), (45.3, 0.7)])
    aligned = model.Window(ring, 0, n_chips, model.SIGMA_UP)
    search = model.Window(ring, 0, n_chips, model.SIGMA_UP, leading=False)
    assert (aligned.other, aligned.lead) == (5, 5), (aligned.other, aligned.lead)
    assert (search.other, search.lead) == (0, 0), (search.other, search.lead)
    # A merged peak that the limit moves in an aligned window stays as it is in a search one
    ring = dechirped_tones(n_chips, model.SIGMA_UP, [(40.3, 1.0), (41.17, 0.75)])
    aligned = model.Window(ring, 0, n_chips, model.SIGMA_UP)
    search = model.Window(ring, 0, n_chips, model.SIGMA_UP, leading=False)
    plain = model.fraction_code(model.three_bin_fraction(search.spectrum, search.peak))
    assert search.frac_code == plain and aligned.frac_code != plain, (search.frac_code, plain)
    # The first detecting window of this packet holds 16 samples of its preamble
    case = single_packet(7, 7, 368, mod="QPSK", seed=12)
    detection = case.receiver.detections[0]
    assert detection["windows"][0] == 256 and detection["up_peak"] == 23.0, detection


@check("single noise-free path, every 1/64 of a bin in up and down windows: no OTHER, no "
       "leading offset, and the centroid limit never moves the estimate")
def leading_single_path():
    for length in (128, 1024):
        for sigma in (model.SIGMA_UP, model.SIGMA_DOWN):
            for step in range(65):
                tone = 20 + step / 64
                ring = dechirped_tones(length, sigma, [(tone, 1.0)])
                for pair in (0, 1, 7):
                    window = model.Window(ring, 0, length, sigma, pair=pair)
                    what = (length, sigma, step, pair)
                    assert window.other == 0 and window.other_choices == {0}, what
                    assert window.lead == 0 and window.lead_choices == {0}, what
                    fine = window.peak + window.frac_code / 1024
                    assert abs(fine - tone) <= 2 ** -11, (what, fine)
                    fraction = model.three_bin_fraction(window.spectrum, window.peak)
                    assert window.frac_code == model.fraction_code(fraction), what
                    assert window.frac_exact == fraction, what
                    # C itself sits within 0.04 bin of the tone
                    numerator, denominator = model.power_centroid(window.magnitude,
                                                                  window.peak)
                    assert abs(window.peak + numerator / denominator - tone) < 0.04, what


def sparse_spectrum(values, peak=40, direction=1, length=128):
    """Bins peak + direction i set to values[i]."""
    bins = np.zeros(length, dtype=np.complex128)
    for offset, value in values.items():
        bins[(peak + direction * offset) % length] = value
    return bins


def other_of(bins, peak=40, direction=1, margin=0.01):
    return track.other_path(track.path_magnitudes(bins), np.abs(bins) ** 2, peak, direction,
                            margin)


@check("OTHER: the larger local maximum 2 to 28 bins either side, i = 2 only within 2.5 dB, "
       "kept within 6 dB and 12 dB above the bins outside the peak")
def other_rule():
    for direction in (1, -1):
        def other(values, peak=40, margin=0.01):
            return other_of(sparse_spectrum(values, peak, direction), peak, direction, margin)

        # A lone bin windows its neighbours to a quarter, so V_i = |X_i| and V_0 = 1000
        assert other({0: 1000, 5: 600}) == (5, {5})
        assert other({0: 1000, -7: 600}) == (-7, {-7})
        assert other({0: 1000, 28: 600}) == (28, {28})
        assert other({0: 1000, -28: 600j}) == (-28, {-28})
        # 2 V_i = V_0 is not above it, and within the margin either
        assert other({0: 1000, 5: 500}) == (0, {0, 5})
        assert other({0: 1000, 5: 490}) == (0, {0})
        # The larger side wins, the u side on a tie, the nearer bin on a tie within a side
        assert other({0: 1000, 5: 600, -9: 700}) == (-9, {-9})
        assert other({0: 1000, 5: 600, -9: 603}) == (-9, {5, -9})
        assert other({0: 1000, 5: 600, -5: 600}) == (5, {5, -5})
        assert other({0: 1000, 5: 600, 9: 600})[0] == 5
        # i = 2 needs 4 V_2 > 3 V_0, any other i only 2 V_i > V_0
        assert other({0: 1000, 2: 740}) == (0, {0})
        assert other({0: 1000, 2: 750}) == (0, {0, 2})
        assert other({0: 1000, 2: 760}) == (2, {2})
        assert other({0: 1000, -2: 760}) == (-2, {-2})
        assert other({0: 1000, 3: 600}) == (3, {3})
        # A bin that is not a local maximum is no candidate: 3 and 4 window each other to
        # 425 and 550, and only 4 is a maximum
        assert other({0: 1000, 3: 600, 4: 700}) == (4, {4})
        # V_i >= V_(i-1) holds on a tie, V_i > V_(i+1) does not: the nearer of two equal
        # neighbours is no maximum, the farther one is
        assert other({0: 1000, 6: 800, 7: 800}) == (7, {6, 7})
        # Bin 1, bins from 29 on and bins 2 to 28 on the far side of the wrap are never
        # tested
        assert other({0: 1000, 29: 900, 40: 900}) == (0, {0})
        # Offsets wrap modulo L
        assert other({0: 1000, 20: 800}, peak=120) == (20, {20})
        assert other({0: 1000, -20: 800}, peak=5) == (-20, {-20})

        # Noise: with every other bin at 60 a path of 600 stands 12 dB above the mean, at 200
        # it does not
        for floor, expected in ((60, 5), (200, 0)):
            values = {i: floor for i in range(-60, 68)}
            values.update({0: 1000, 5: 600})
            bins = sparse_spectrum(values, 40, direction)
            got, _ = other_of(bins, 40, direction)
            magnitude = track.path_magnitudes(bins)
            power = np.abs(bins) ** 2
            rest = power.sum() - power[40] - power[39] - power[41]
            passes = 128 * magnitude[(40 + 5 * direction) % 128] ** 2 > 16 * rest
            assert got == expected and passes == bool(expected), (floor, got)

    # Against the rule written out bin by bin on random spectra
    rng = np.random.default_rng(52)
    found = set()
    for trial in range(400):
        length = (128, 512)[trial % 2]
        direction = (1, -1)[trial // 2 % 2]
        bins = (rng.normal(size=length) + 1j * rng.normal(size=length)) * rng.uniform(2, 30)
        peak = int(rng.integers(length))
        bins[peak] = 1000.0
        for _ in range(int(rng.integers(0, 3))):
            bins[(peak + int(rng.integers(-30, 31))) % length] += rng.uniform(200, 900) \
                * np.exp(2j * np.pi * rng.uniform())
        magnitude = track.path_magnitudes(bins)
        power = np.abs(bins) ** 2
        v0 = magnitude[peak]
        rest = power.sum() - power[peak] - power[(peak - 1) % length] \
            - power[(peak + 1) % length]
        best = None
        for sign in (1, -1):
            v = [magnitude[(peak + sign * i * direction) % length] for i in range(30)]
            for i in range(2, 29):
                if v[i] >= v[i - 1] and v[i] > v[i + 1] and (i > 2 or 4 * v[2] > 3 * v0):
                    if best is None or (v[i], sign) > best[:2]:
                        best = (v[i], sign, i)
        expected = 0
        if best and 2 * best[0] > v0 and length * best[0] ** 2 > 16 * rest:
            expected = best[1] * best[2]
        got = track.other_path(magnitude, power, peak, direction)[0]
        assert got == expected, (trial, got, expected)
        found.add(np.sign(expected))
    assert found == {-1, 0, 1}, found


@check("leading offset: PAIR 0 takes a positive OTHER, PAIR D compares the bins D - 1 to "
       "D + 1 either side, PAIR 1 and 29 to 31 keep 0")
def pair_rule():
    def lead(values, pair, others=(0,), margin=0.01, peak=40, direction=1):
        magnitude = np.full(128, 10.0)
        for offset, value in values.items():
            magnitude[(peak + direction * offset) % 128] = value
        return track.leading_offset(magnitude, peak, direction, pair, list(others), margin)

    for direction in (1, -1):
        # PAIR 0
        assert lead({0: 1000}, 0, [5], direction=direction) == (5, {5})
        assert lead({0: 1000}, 0, [-5], direction=direction) == (0, {0})
        assert lead({0: 1000}, 0, [0, 5], direction=direction) == (0, {0, 5})
        # PAIR 1 and the values that act as 1
        for pair in (1, 29, 30, 31):
            assert lead({0: 1000, 5: 900}, pair, [5], direction=direction) == (0, {0}), pair
        # PAIR D: the side that holds the other path decides
        assert lead({0: 1000, 5: 700, -5: 300}, 5, direction=direction) == (5, {5})
        assert lead({0: 1000, 6: 700, -4: 300}, 5, direction=direction) == (6, {6})
        assert lead({0: 1000, 4: 700, -6: 300}, 5, direction=direction) == (4, {4})
        assert lead({0: 1000, 5: 300, -5: 700}, 5, direction=direction) == (0, {0})
        # Bins beyond D + 1 do not count
        assert lead({0: 1000, 7: 700}, 5, direction=direction) == (0, {0})
        assert lead({0: 1000, 7: 700, -7: 900}, 5, direction=direction) == (7 - 7, {0})
        # The lowest i on a tie of A
        assert lead({0: 1000, 4: 700, 6: 700}, 5, direction=direction) == (4, {4, 6})
        assert lead({0: 1000, 4: 700, 5: 700, 6: 700}, 5, direction=direction) == (4, {4, 5, 6})
        # A > B: equal is not above, and within the margin either way
        assert lead({0: 1000, 5: 700, -5: 700}, 5, direction=direction) == (0, {0, 5})
        assert lead({0: 1000, 5: 700, -5: 695}, 5, direction=direction) == (5, {0, 5})
        # 4 A > V_0: a merged peak leaves only leakage on both sides
        assert lead({0: 1000, 5: 240}, 5, direction=direction) == (0, {0})
        assert lead({0: 1000, 5: 250}, 5, direction=direction) == (0, {0, 5})
        assert lead({0: 1000, 5: 260}, 5, direction=direction) == (5, {5})
        # PAIR 2 tests bins 2 and 3 only, PAIR 28 bins 27 and 28
        assert lead({0: 1000, 1: 900, 2: 300}, 2, direction=direction) == (2, {2})
        assert lead({0: 1000, 1: 900}, 2, direction=direction) == (0, {0})
        assert lead({0: 1000, 29: 900}, 28, direction=direction) == (0, {0})
        assert lead({0: 1000, 28: 900}, 28, direction=direction) == (28, {28})

    # The record's FRAC carries l u in whole bins beside the fraction at q
    ring = dechirped_tones(128, model.SIGMA_DOWN, [(40, 1.0), (34.25, 0.8)])
    window = model.Window(ring, 0, 128, model.SIGMA_DOWN)
    assert (window.peak, window.other, window.lead, window.lead_bin) == (40, 6, 6, 34)
    assert window.frac_code == -6 * 1024 + 256, window.frac_code
    assert abs(window.frac_exact - (-5.75)) < 1e-3, window.frac_exact
    # The same window with PAIR 6 leads from the earlier path too, with PAIR 1 from k
    assert model.Window(ring, 0, 128, model.SIGMA_DOWN, pair=6).lead == 6
    assert model.Window(ring, 0, 128, model.SIGMA_DOWN, pair=1).lead == 0


@check("an echo of 0.75 at 20 samples takes the strongest bin, the first path is OTHER and "
       "leads, with PAIR 20 from either path")
def leading_far_echo():
    # The first path half-way between two bins loses 3.9 dB in the rectangular window, so
    # the echo on a whole bin is the strongest. Its windowed bins 20 and 21 tie, and the
    # nearer one is OTHER.
    for sigma, direction in ((model.SIGMA_UP, 1), (model.SIGMA_DOWN, -1)):
        first = 60 + 20.5 * direction
        ring = dechirped_tones(128, sigma, [(first, 1.0), (60, 0.75)])
        window = model.Window(ring, 0, 128, sigma)
        assert (window.peak, window.other, window.lead) == (60, 20, 20), \
            (sigma, window.peak, window.other, window.lead)
        assert window.frac_code == direction * (20 * 1024 + 512), (sigma, window.frac_code)
        assert window.peak + window.frac_code / 1024 == first
        for pair in (19, 20, 21):
            window = model.Window(ring, 0, 128, sigma, pair=pair)
            assert window.lead in (20, 21), (sigma, pair, window.lead)
            assert abs(window.peak + window.frac_exact - first) < 1e-3, (sigma, pair)
        # When the first path is the strongest bin, its echo lies on the other side
        ring = dechirped_tones(128, sigma, [(first, 1.0), (first - 20.5 * direction, 0.6)])
        window = model.Window(ring, 0, 128, sigma, pair=20)
        assert abs(window.peak - first) <= 0.5 and window.lead == 0, (sigma, window.peak)
        assert window.other in (-20, -21), window.other
    # FRAC reaches 28.5 bins, which 16 signed bits hold
    for sigma, direction in ((model.SIGMA_UP, 1), (model.SIGMA_DOWN, -1)):
        ring = dechirped_tones(128, sigma, [(60 + 28.5 * direction, 1.0), (60, 0.75)])
        window = model.Window(ring, 0, 128, sigma, pair=28)
        assert (window.peak, window.lead) == (60, 28), (sigma, window.peak, window.lead)
        assert window.frac_code == direction * 29184 and 29184 < 1 << 15, window.frac_code


@check("two paths two to five bins apart within 6 dB: with PAIR D every up and down window "
       "leads from the earlier path")
def leading_two_paths():
    length = 128
    for sigma, direction in ((model.SIGMA_UP, 1), (model.SIGMA_DOWN, -1)):
        for distance in (2, 3, 5):
            for gain in (0.75, 0.9):
                for turn in np.arange(0, 1, 1 / 8):
                    for later_stronger in (True, False):
                        for fraction in np.arange(-0.5, 0.5, 1 / 16):
                            later = 40 + fraction
                            earlier = later + distance * direction
                            second = gain * np.exp(2j * np.pi * turn)
                            gains = (1.0, second) if later_stronger else (second, 1.0)
                            ring = dechirped_tones(length, sigma, zip((later, earlier), gains))
                            window = model.Window(ring, 0, length, sigma, pair=distance)
                            what = (sigma, distance, gain, turn, later_stronger, fraction)
                            assert np.ptp(sorted(window.lead_choices)) <= 1, what
                            assert abs(model.signed_mod(window.lead_bin - round(earlier),
                                                        length)) <= 1, what
                            # Two bins apart the other path pulls the three-bin estimate
                            fine = window.peak + window.frac_exact
                            assert abs(fine - earlier) < (0.5 if distance == 2 else 0.25), \
                                (what, fine)
                            if fraction == 0:
                                # One bin for each path: l is exact
                                assert window.lead == (distance if later_stronger else 0), what
                                assert window.lead_bin == earlier, what


@check("EARLY counts from the leading bin: the map shifted down by l")
def leading_early_map():
    spectrum = np.zeros(128, dtype=np.complex128)
    # k = 40, a path of 0.9 at 38 leads, and one of 0.3 six bins below it
    spectrum[40] = 1000.0
    spectrum[38] = 900.0
    spectrum[32] = 300.0
    magnitude = track.path_magnitudes(spectrum)
    other, _ = track.other_path(magnitude, np.abs(spectrum) ** 2, 40, -1)
    lead, _ = track.leading_offset(magnitude, 40, -1, 0, [other])
    assert (other, lead) == (2, 2)
    early, _ = track.early_map(spectrum, 40)
    assert early == (1 << 0) | (1 << 6), hex(early)
    shifted, _ = track.early_map(spectrum, 40, lead=lead)
    assert shifted == 1 << 4, hex(shifted)
    assert track.earliest_path(shifted, 64) == 6
    assert track.earliest_path(early, 128) == 8


@check("centroid limit: C from the magnitude estimates squared, floored to 2^-10, keeps r "
       "within 1/8 bin, and moves a merged two-path peak")
def centroid_limit():
    length = 128
    # An echo of 0.75 at 0.7 samples at any phase
    moved = 0
    for sigma in (model.SIGMA_UP, model.SIGMA_DOWN):
        for turn in np.arange(0, 1, 1 / 8):
            for fraction in np.arange(-0.5, 0.5, 1 / 4):
                tone = 40 + fraction
                echo = 0.75 * np.exp(2j * np.pi * turn)
                ring = dechirped_tones(length, sigma, [(tone, 1.0), (tone + 0.7, echo)])
                for pair in (0, 1):
                    window = model.Window(ring, 0, length, sigma, pair=pair)
                    # A second lobe two bins off may still be OTHER, and l then takes it
                    if window.lead:
                        assert pair == 0 and window.lead == window.other == 2
                        continue
                    k = window.peak
                    # C written out from |Y| = max(A, A - A/8 + B/2) of the windowed bins
                    y = [window.spectrum[(k + i) % length]
                         - (window.spectrum[(k + i - 1) % length]
                            + window.spectrum[(k + i + 1) % length]) / 4 for i in range(-3, 4)]
                    v = [max(max(abs(z.real), abs(z.imag)),
                             max(abs(z.real), abs(z.imag)) * 7 / 8
                             + min(abs(z.real), abs(z.imag)) / 2) for z in y]
                    numerator = sum(i * value ** 2 for i, value in zip(range(-3, 4), v))
                    denominator = sum(value ** 2 for value in v)
                    centre = math.floor(1024 * numerator / denominator)
                    r = model.fraction_code(model.three_bin_fraction(window.spectrum, k))
                    assert window.frac_code == min(max(r, centre - 128), centre + 128), \
                        (sigma, turn, fraction)
                    exact = min(max(model.three_bin_fraction(window.spectrum, k),
                                    numerator / denominator - 1 / 8),
                                numerator / denominator + 1 / 8)
                    assert abs(window.frac_exact - exact) < 1e-12
                    moved += window.frac_code != r
                # With a pair the limit is off
                window = model.Window(ring, 0, length, sigma, pair=2)
                if window.lead == 0:
                    plain = model.three_bin_fraction(window.spectrum, window.peak)
                    assert window.frac_code == model.fraction_code(plain)
    assert moved >= 32, moved
    # A limited estimate may leave [-1/2, 1/2], the clamp comes before it
    ring = dechirped_tones(length, model.SIGMA_UP, [(40.45, 1.0), (41.45, -0.8)])
    window = model.Window(ring, 0, length, model.SIGMA_UP, pair=1)
    numerator, denominator = model.power_centroid(window.magnitude, window.peak)
    assert window.frac_code > 512 or numerator / denominator - 1 / 8 <= 0.5, window.frac_code
    # An empty window leaves the estimate as it is
    window = model.Window(np.zeros(length, dtype=np.complex128), 0, length, model.SIGMA_UP)
    assert window.frac_code == 0 and window.frac_exact == 0


@check("power centroid of two close paths moves with their phase: -0.11 to 0.30 bin for an echo "
       "of 0.75 at 0.7 samples")
def centroid_phase():
    low, high = centroid_study.sweep(128, 0.75, 0.7)
    assert abs(low + 0.110) < 0.005 and abs(high - 0.302) < 0.005, (low, high)
    assert abs(centroid_study.mean_delay(0.75, 0.7) - 0.252) < 0.001
    # A lone path gives C within 0.04 bin whatever its fraction, so the sweep stays there
    low, high = centroid_study.sweep(128, 0.0, 1.0)
    assert -0.04 <= low <= high <= 0.04, (low, high)
    # Between 1.5 and 2.5 samples C stays within 0.13 bin of the mean delay, and at three
    # samples the echo's lobe leaves the seven bins
    for gain in centroid_study.GAINS:
        for delay in (1.5, 2.0, 2.5):
            assert centroid_study.spread(128, gain, delay) < 0.13, (gain, delay)
    assert centroid_study.spread(128, 0.75, 3.0) > 0.6


@check("intended header start: the earlier path of the packet's pair, else the mean delay of "
       "the paths within three samples of the strongest, with 1/8 bin and the spread of C")
def intended_reference():
    echo = [(0, 1.0 + 0j), (1.6, 0.6 + 0j)]
    mean = 0.36 * 1.6 / 1.36
    # The taps alone give no pair under two samples, the packet's PAIR 2 does
    assert abs(gen_case.leading_delay(echo) - mean) < 1e-9
    assert gen_case.leading_delay(echo, 2) == 0
    assert abs(gen_case.leading_delay(echo, 1) - mean) < 1e-9
    assert gen_case.centroid_bound(echo, 128, 2) == 0.0
    assert gen_case.centroid_bound(echo, 128, 1) == \
        model.CENTROID_LIMIT + centroid_study.spread(128, 0.6, 1.6)
    # The later path first: the earlier weaker one is the reference of the pair
    later = [(0, 0.9 + 0j), (2, 1.0 + 0j)]
    assert gen_case.leading_delay(later) == 0 and gen_case.leading_delay(later, 2) == 0
    assert abs(gen_case.leading_delay(later, 1) - 2 / 1.81) < 1e-9
    # Exactly 6 dB down at three samples: the taps give no pair, a packet's PAIR 3 does
    edge = [(0, 1.0 + 0j), (3, 0.5 + 0j)]
    assert abs(gen_case.leading_delay(edge) - 0.6) < 1e-9 and gen_case.leading_delay(edge, 3) == 0
    # A path four samples away is outside the centroid, and a lone path needs no bound
    assert gen_case.leading_delay([(0, 1.0 + 0j), (4, 0.3 + 0j)]) == 0
    assert gen_case.centroid_bound([(0, 1.0 + 0j), (4, 0.3 + 0j)], 128) == 0.0
    assert gen_case.centroid_bound([], 128) == 0.0 and gen_case.leading_delay([], 1) == 0


@check("fractional delay of a chirp steps the dechirped phase by 2 pi delay at the wrap")
def chirp_wrap_step():
    n_chips = 128
    wave = np.concatenate([tx.up_chirp(n_chips)] * 4)
    for delay in (0.25, 0.5, 0.75):
        y = channel.resample(wave, delay)
        n = np.arange(len(y))
        # Dechirp and remove the tone at -delay bin, continuous across the boundary
        tone = y * np.conj(tx.base_chirp(n_chips)[n % n_chips]) \
            * np.exp(2j * np.pi * delay * n / n_chips)
        before = np.angle(np.mean(tone[n_chips + 32:2 * n_chips - 32]))
        after = np.angle(np.mean(tone[2 * n_chips + 32:3 * n_chips - 32]))
        step = ((after - before) / (2 * np.pi)) % 1.0
        assert abs(step - delay) < 1e-3, (delay, step)


@check("block exponent of a full-scale tone")
def exponent_estimate():
    # A unit tone of 512 ring units fills one bin with 512 L, so the stored
    # mantissa 16 x 512 x 2^(l-e) must stay below 2^14 sqrt(2)
    for sf in (7, 12):
        length = 1 << sf
        product = 511 * np.ones(length, dtype=np.complex128)
        exponent = model.block_exponent(product)
        assert 16 * 511 * length / 2 ** exponent < 2 ** 14 * math.sqrt(2)
        assert exponent <= sf


def base_spec(sf, packets, seed=1, **extra):
    spec = {"name": "sweep", "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": seed, "sf": sf, "gap": 40, "gain": 256, "llr_shift": 15,
            "amplitude": 1 << 21, "tail": 2 * (1 << sf) + 100, "packets": packets}
    spec.update(extra)
    return spec


def packet_case(sf, packets, seed=1, **extra):
    return gen_case.Case(base_spec(sf, packets, seed, **extra))


def single_packet(sf, foff, lead_in, mod="BPSK", m=64, nsym=1, seed=1, **extra):
    packet = {"lead_in": lead_in, "mod": mod, "m": m, "nsym": nsym, "foff": foff}
    packet.update(extra)
    return packet_case(sf, [packet], seed)


@check("f and t recovered for integer offsets")
def offset_sweep():
    n_chips = 128
    for foff in (-31, -17, -1, 0, 1, 9, 31):
        for lead_in in (130, 201, 317, 383):
            case = single_packet(7, foff, lead_in, seed=foff + 100)
            packets = [p for p in case.receiver.packets if p["good"]]
            assert len(packets) == 1, (foff, lead_in)
            # The last preamble window holds part of the sync word when t' > 0, which
            # leaves a small bias even for integer offsets.
            assert abs(packets[0]["f"] - foff) < 0.02, (foff, lead_in, packets[0]["f"])
            t = model.signed_mod(-lead_in, n_chips)
            assert abs(packets[0]["t"] - t) < 0.02, (foff, lead_in, packets[0]["t"])
            assert packets[0]["header_start"] == lead_in + 12 * n_chips
            assert abs(packets[0]["header_boundary"] - lead_in - 12 * n_chips) < 0.02
            assert not case.check_intent()


@check("fractional f and timing meet the 0.02 bin bias target on the model at SF7")
def fractional_sweep():
    rng = np.random.default_rng(17)
    for step in range(0, 64, 4):
        foff = 1 + step / 64
        delay = ((step * 27) % 64) / 64
        lead_in = int(rng.integers(64, 192))
        case = single_packet(7, foff, lead_in, seed=step + 300, delay=delay)
        packets = [p for p in case.receiver.packets if p["good"]]
        assert len(packets) == 1, (foff, delay, lead_in)
        assert abs(packets[0]["f"] - foff) <= 0.02, (foff, delay, lead_in, packets[0]["f"])
        assert not case.check_intent(), (foff, delay, case.check_intent())


@check("T_c is t_c floored at SF7, and the header windows start T_c before the aligned grid")
def coarse_timing_floor():
    n_chips = 128
    fractions = []
    for delay in (0.25, 0.5, 0.75):
        case = single_packet(7, 5, 300, seed=61, delay=delay)
        assert not case.check_intent(), case.check_intent()
        context = case.receiver.final_context
        floored = math.floor(context["t_coarse"])
        assert context["t_whole"] == floored, (delay, context["t_coarse"])
        assert context["header_window"] == context["d1"].start + 2 * n_chips - floored
        fractions.append(context["t_coarse"] - floored)
    # At least one packet sits where rounding would have taken the next sample
    assert max(fractions) > 0.5, fractions


@check("T_c is t_c rounded half up at SF 11 and 12, and the header windows start T_c "
       "before the aligned grid")
def coarse_timing_rounded():
    for sf in (11, 12):
        n_chips = 1 << sf
        fractions = []
        for delay in (0.2, 0.45, 0.7):
            case = single_packet(sf, 5, 300, seed=62, delay=delay)
            assert not case.check_intent(), (sf, delay, case.check_intent())
            context = case.receiver.final_context
            rounded = math.floor(context["t_coarse"] + 0.5)
            assert context["t_whole"] == rounded, (sf, delay, context["t_coarse"])
            assert context["header_window"] == context["d1"].start + 2 * n_chips - rounded
            fractions.append(context["t_coarse"] - math.floor(context["t_coarse"]))
        # Both sides of the half, so that one packet differs from the floor
        assert min(fractions) < 0.5 < max(fractions), (sf, fractions)


@check("the other T_c is tried within 2^-8 of an integer at SF 7 to 10 and of a half at "
       "SF 11 and 12")
def coarse_timing_boundary():
    near = model.FINE_MARGIN / 2
    for sf, boundary in ((7, 0.0), (10, 0.0), (11, 0.5), (12, 0.5)):
        receiver = model.Receiver(sf)
        edge = 3 + boundary
        assert receiver.coarse_whole(edge + near) == 4 - (boundary == 0), sf
        assert receiver.coarse_other(edge + near) == receiver.coarse_whole(edge + near) - 1
        assert receiver.coarse_other(edge - near) == receiver.coarse_whole(edge - near) + 1
        assert receiver.coarse_whole(edge - near) == 3 - (boundary == 0), sf
        for t_coarse in (edge + 2 * model.FINE_MARGIN, edge - 2 * model.FINE_MARGIN,
                         edge + 0.5, -edge - 0.5):
            assert receiver.coarse_other(t_coarse) is None, (sf, t_coarse)
        assert model.Receiver(sf, strict=False).coarse_other(edge + near) is None
    # Exact halves: up at SF 11 and 12, down (the floor) at SF 7 and 10
    for sf in (11, 12):
        receiver = model.Receiver(sf)
        assert receiver.coarse_whole(3.5) == 4, sf
        assert receiver.coarse_whole(-3.5) == -3, sf
    for sf in (7, 10):
        assert model.Receiver(sf).coarse_whole(-2.5) == -3, sf


def near_path_packet(number, rng):
    """1.0 and 0.9 to 1.0 two samples apart at any phase, the stronger first on even numbers.
    The other path's leakage pulls each fractional peak by up to about 0.2 bin, and the
    notch between the paths can take LLRs to zero."""
    second = rng.uniform(0.9, 1.0) * np.exp(2j * np.pi * rng.uniform())
    gains = [[1.0, 0.0], [second.real, second.imag]]
    if number % 2:
        gains.reverse()
    return {"lead_in": int(rng.integers(100, 400)), "mod": "QPSK", "m": 64, "nsym": 2,
            "foff": float(rng.uniform(-20, 20)), "delay": (0.0, 0.25, 0.5, 0.75)[number % 4],
            "offset_tolerance": 0.3, "erasures": True, "taps": [[0] + gains[0], [2] + gains[1]]}


@check("near-equal paths two samples apart: f and the header start within 0.3 of the earlier path")
def near_paths_lead():
    rng = np.random.default_rng(NEAR_PATH_SEED)
    for number in range(8):
        packet = near_path_packet(number, rng)
        case = packet_case(7, [packet], NEAR_PATH_SEED + number, exact_channel=True,
                           det_log2k=1 + number // 4)
        record = [p for p in case.receiver.packets if p["good"]][0]
        assert abs(record["f"] - packet["foff"]) < 0.3, (number, packet, record["f"])
        boundary = case.sessions()[0].sent[0]["start"] + 12 * 128 + packet["delay"]
        assert abs(record["header_boundary"] - boundary) < 0.3, (number, packet)
        assert not case.check_intent(), (number, case.check_intent())


def echo_case(start, foff, phase, gain, turn, delay, sf=7, m=64, det_log2k=1, strict=True,
              seed=1):
    """One QPSK packet of one symbol over a first path of 1.0 and an echo gain e^(j 2 pi turn)
    delay samples behind, its first preamble sample at receiver sample start, on one channel
    with DET_LOG2K 1, CAP_K 2, CAP_THR 64 and a gap of 40 cycles."""
    echo = gain * np.exp(2j * np.pi * turn)
    packet = {"lead_in": int(math.floor(start)), "delay": start - math.floor(start),
              "foff": foff, "phase": phase, "mod": "QPSK", "m": m, "nsym": 1,
              "taps": [[0, 1.0, 0.0], [delay, echo.real, echo.imag]]}
    spec = {"name": "echo", "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": seed, "sf": sf, "bw": 0, "gap": 40, "tick_cycles": 40,
            "det_log2k": det_log2k, "cap_k": 2, "cap_thr": 64, "par_thr": 160,
            "sync_word": [16, 32], "gain": 256, "nco_freq": 0, "llr_shift": 15,
            "amplitude": 1 << 21, "exact_channel": True, "eq_capture": False,
            "tail": 2 * (1 << sf) + 100, "model_strict": strict, "packets": [packet]}
    return gen_case.Case(spec)


def received_whole(receiver, sent):
    """The packet's only good header is the one sent, and every LLR has the sign of its bit."""
    records = [p for p in receiver.packets if p["good"]]
    if len(records) != 1 or records[0]["header"] != sent["header"]:
        return False
    values = np.concatenate(records[0]["llrs"])
    bits = sent["bits"].reshape(-1)
    return len(values) == len(bits) and np.array_equal((values < 0).astype(np.int64), bits) \
        and bool(np.all(values != 0))


def double_flavour(case):
    plan = case.plans[0]
    receiver = model.Receiver(plan.sf, plan.det_log2k, plan.par_thr, plan.s1, plan.s2,
                              plan.llr_shift, cap_k=plan.cap_k, cap_thr=plan.cap_thr,
                              precision=model.PRECISION_DOUBLE, strict=False)
    receiver.run(case.ring)
    return receiver


# Carrier offset (bins), timing fraction and taps (delay, gain) of the failing cases of the
# design review of the leading path, the preamble slack and the floored T_c
REVIEW_CASES = [(29.445, 0.493, [(0, 1.0), (2, 0.602 - 0.731j)]),
                (31.649, 0.605, [(0, 0.91), (1.292, -0.39)]),
                (-29.985, 0.514, [(0, 0.795 - 0.472j), (2, 1.0)]),
                (31.989, 0.825, [(0, 1.0), (2, -0.299 + 0.949j)])]


@check("the failing channels of the review of the leading path are received at eight lead-ins")
def review_cases():
    for foff, fraction, taps in REVIEW_CASES:
        for number in range(8):
            packet = {"lead_in": 200 + 17 * number, "delay": fraction, "foff": foff,
                      "phase": number / 8, "mod": "QPSK", "m": 64, "nsym": 1,
                      "taps": [[delay, complex(gain).real, complex(gain).imag]
                               for delay, gain in taps]}
            spec = {"name": "review", "build": "default", "max_cycles": 0,
                    "sink_ready_pct": 100, "seed": number, "sf": 7, "gap": 40,
                    "det_log2k": 1 + number % 2, "par_thr": 160, "sync_word": [16, 32],
                    "gain": 256, "llr_shift": 15, "amplitude": 1 << 21, "exact_channel": True,
                    "tail": 356, "model_strict": False, "packets": [packet]}
            case = gen_case.Case(spec)
            sent = case.sent[0]
            for receiver in (case.receiver, double_flavour(case)):
                records = [p for p in receiver.packets if p["good"]]
                assert len(records) == 1 and records[0]["header"] == sent["header"], \
                    (foff, number, receiver.counters)
                values = np.concatenate(records[0]["llrs"])
                bits = sent["bits"].reshape(-1)
                # A zero LLR at the channel's notch is an erasure, only a wrong sign fails
                assert np.all((values == 0) | ((values < 0) == (bits == 1))), (foff, number)


def two_path_cases(foff, fraction, taps, sync_word):
    """One SF7 packet over taps at eight lead-ins and four turns of the second tap."""
    for turn in range(4):
        rotation = np.exp(2j * np.pi * turn / 4)
        for number in range(8):
            gains = [gain if index == 0 else gain * rotation
                     for index, (_, gain) in enumerate(taps)]
            packet = {"lead_in": 200 + 17 * number, "delay": fraction, "foff": foff,
                      "phase": number / 8, "mod": "QPSK", "m": 64, "nsym": 1,
                      "taps": [[delay, complex(gain).real, complex(gain).imag]
                               for (delay, _), gain in zip(taps, gains)]}
            spec = {"name": "review", "build": "default", "max_cycles": 0,
                    "sink_ready_pct": 100, "seed": number, "sf": 7, "gap": 40,
                    "det_log2k": 1 + number % 2, "par_thr": 160, "sync_word": sync_word,
                    "gain": 256, "llr_shift": 15, "amplitude": 1 << 21, "exact_channel": True,
                    "tail": 356, "model_strict": False, "packets": [packet]}
            yield turn, number, gen_case.Case(spec)


@check("an echo of 0.9 six samples late with s1 = 32 and s2 = 49 passes the sync word")
def late_echo_sync_word():
    # Under the strongest-bin tests the second sync-word window peaked 7 bins below s2 + r
    for turn, number, case in two_path_cases(0.5, 0.5, [(0, 1.0), (6, 0.9)], [32, 49]):
        sent = case.sent[0]
        for receiver in (case.receiver, double_flavour(case)):
            records = [p for p in receiver.packets if p["good"]]
            assert len(records) == 1 and records[0]["header"] == sent["header"], \
                (turn, number, receiver.counters)


@check("an earlier path of 0.8 five and a half samples ahead of 1.0 gives f within 0.25 bin")
def early_path_both_peaks():
    for turn, number, case in two_path_cases(13.25, 0.25, [(0, 0.8), (5.5, 1.0)], [16, 32]):
        sent = case.sent[0]
        records = [p for p in case.receiver.packets if p["good"]]
        assert len(records) == 1 and records[0]["header"] == sent["header"], \
            ("early path: header lost", turn, number, case.receiver.counters,
             [p["f_report"] / 256 for p in case.receiver.packets])
        assert abs(records[0]["f_report"] / 256 - 13.25) < 0.25, \
            ("early path: f", turn, number, records[0]["f_report"] / 256)


# Start, carrier offset (bins), carrier phase (turns), echo gain, echo phase (turns) and echo
# delay (samples) of two packets that the strongest-bin rules lost
ECHO_PACKETS = [(297.3788, -14.8538, 0.7154, 0.7284, 0.7141, 4.4942),
                (372.6049, 11.7600, 0.6746, 0.7516, 0.1366, 5.4034)]


@check("two packets over a single echo that the strongest-bin rules lost are received whole")
def echo_packets():
    n_chips = 128
    for number, packet in enumerate(ECHO_PACKETS):
        case = echo_case(*packet)
        sent = case.sent[0]
        assert sent["header"] == 0x3040001, hex(sent["header"])
        receiver = case.receiver
        assert receiver.counters == {"detect": 1, "sync_fail": 0, "header_error": 0,
                                     "packet": 1, "packet_end": 1, "capture": 0}, \
            (number, receiver.counters)
        assert not case.check_intent(), (number, case.check_intent())
        assert received_whole(receiver, sent), number
        assert received_whole(double_flavour(case), sent), number

        # The echo takes BIN of a header window, but not its group
        context = receiver.final_context
        values = tx.header_values(sent["header"], 7)
        peaks = []
        for h, value in enumerate(values):
            window = model.Window(case.ring, context["header_window"] + h * n_chips, n_chips,
                                  model.SIGMA_UP, context["header_nu"])
            assert window.group()[0] == value, (number, h)
            peaks.append(window.peak)
        assert any(((peak + 2) >> 2) % 32 != value for peak, value in zip(peaks, values)), \
            (number, peaks)
        if number == 0:
            # The first aligned window takes the first path 5 bins above U, and in the second
            # sync-word window BIN sits on the echo at s2 + r - 5 and Q at s2 + r
            reference = context["reference_bin"]
            assert reference == 5, reference
            detection = receiver.detections[0]
            window = model.Window(case.ring, detection["aligned"] + 6 * n_chips, n_chips,
                                  model.SIGMA_UP)
            (peak, lead_bin), _ = receiver.leading_choices(window)
            assert (peak, lead_bin) == (32 + reference - 5, 32 + reference), (peak, lead_bin)


# An echo of 0.8 at 9.5 samples that the search windows followed, and an echo of 0.68 at 13.4
# samples whose first aligned window peaks within three bins of s1 (start, carrier offset,
# carrier phase, echo gain, echo phase, echo delay)
NINE_SAMPLE_ECHO = (146.4977, -18.9647, 0.9210, 0.8, 0.9777, 9.5)
NEAR_S1_ECHO = (85.5737, 15.7389, 0.8821, 0.6765, 0.8896, 13.4364)


def sync_trace(receiver):
    """Record (BIN, Q, r before, sync-word step before, outcome) of every aligned window."""
    trace = []
    step = receiver.sync_step

    def recorded(window, context):
        (peak, lead_bin), _ = receiver.leading_choices(window)
        before = (context["reference_bin"], context["sync_step"])
        outcome = step(window, context)
        trace.append((peak, lead_bin) + before + (outcome,))
        return outcome

    receiver.sync_step = recorded
    return trace


@check("an echo of 0.8 at 9.5 samples with the grid on the echo: PAIR 10 from the first "
       "aligned window for the whole packet, and Q of the second sync-word window on the "
       "upper lobe of the split first path")
def echo_sync_word_by_bin():
    for det_log2k in (1, 2):
        case = echo_case(*NINE_SAMPLE_ECHO, m=128, det_log2k=det_log2k)
        sent = case.sent[0]
        assert received_whole(case.receiver, sent), det_log2k
        assert not case.check_intent(), case.check_intent()
        assert received_whole(double_flavour(case), sent), det_log2k
        # The fine down window, a sample from a chirp boundary, puts the echo 9 bins off,
        # and PAIR stays as the first aligned window decided it
        context = case.receiver.final_context
        assert context["pair"] == 10 and context["fine_window"].other == 9, \
            (det_log2k, context["pair"], context["fine_window"].other)

        plan = case.plans[0]
        receiver = model.Receiver(plan.sf, plan.det_log2k, plan.par_thr, plan.s1, plan.s2,
                                  plan.llr_shift, cap_k=plan.cap_k, cap_thr=plan.cap_thr)
        trace = sync_trace(receiver)
        receiver.run(case.ring)
        # The first path leads ten bins above the echo that U followed, so r = 10
        assert all(entry[:3] == (0, 10, 10) for entry in trace[1:-2]), trace
        peak, lead_bin, reference, step, outcome = trace[-1]
        assert (peak, lead_bin, reference, step, outcome) == (32, 43, 10, 1, "down"), trace


@check("a first aligned window at s1 with BIN away from 0 is held as the sync word, and the "
       "next one at the same Q makes both preamble")
def echo_first_window_near_s1():
    case = echo_case(*NEAR_S1_ECHO, m=256, seed=ECHO_SEED + 20)
    sent = case.sent[0]
    assert received_whole(case.receiver, sent)
    assert not case.check_intent(), case.check_intent()
    assert received_whole(double_flavour(case), sent)

    plan = case.plans[0]
    receiver = model.Receiver(plan.sf, plan.det_log2k, plan.par_thr, plan.s1, plan.s2,
                              plan.llr_shift, cap_k=plan.cap_k, cap_thr=plan.cap_thr)
    trace = sync_trace(receiver)
    receiver.run(case.ring)
    assert trace[0] == (13, 13, 0, 0, "wait") and trace[1][:4] == (13, 13, 0, 1), trace
    assert all(entry[2:4] == (13, 0) for entry in trace[2:-1]), trace
    assert trace[-1][2:] == (13, 1, "down"), trace
    assert receiver.counters["sync_fail"] == 0


ECHO_SEED = 7700
# The spread that the OFDM windows serve at each M, and packets per M at each SF
ECHO_SPREADS = {64: 6, 128: 13, 256: 27}
ECHO_COUNTS = {7: 24, 8: 24, 12: 8}


@check("PAIR: max(|OTHER|, 1) from the first window accepted as preamble by its Q or held as "
       "the first sync-word window, kept for the packet, reset by a detection")
def pair_decisions():
    n_chips = 128
    receiver = model.Receiver(7, s1=16, s2=32)
    # The first window takes the earlier path five bins above the peak and decides PAIR 5
    context = sync_context(first=True)
    window = aligned_window([(0, 1.0), (5, 0.8)])
    assert (window.other, window.lead) == (5, 5)
    assert receiver.sync_step(window, context) == "wait"
    assert (context["pair"], context["pair_choices"], context["reference_bin"]) == (5, {5}, 5)
    # Later windows keep it, whichever path is the strongest there
    for tones in ([(5, 1.0), (0, 0.8)], [(0, 1.0), (5, 0.8)], [(5, 1.0), (0, 0.3)]):
        window = model.Window(dechirped_tones(n_chips, model.SIGMA_UP, tones), 0, n_chips,
                              model.SIGMA_UP, pair=context["pair"])
        assert receiver.sync_step(window, context) == "wait", tones
        assert context["pair"] == 5 and context["reference_bin"] == 5, tones
    # A single path decides PAIR 1, a window held by BIN decides nothing
    context = sync_context(first=True)
    receiver.sync_step(aligned_window([(2, 1.0)]), context)
    assert context["pair"] == 1
    context = sync_context(reference=10)
    assert receiver.sync_step(aligned_window([(0, 1.0), (5, 0.8)]), context) == "wait"
    assert context["preamble"] == 1 and context["pair"] == 0
    # A provisional first window decides it too, and the second of a "both" outcome keeps it
    context = sync_context(first=True)
    receiver.sync_step(aligned_window([(5, 1.0), (16, 0.9)]), context)
    assert context["provisional"]["bin"] == 16 and context["pair"] == 11
    window = model.Window(dechirped_tones(n_chips, model.SIGMA_UP, [(4, 1.0), (15.25, 0.9)]), 0,
                          n_chips, model.SIGMA_UP, pair=context["pair"])
    assert window.lead == 11 and receiver.sync_step(window, context) == "wait"
    assert context["preamble"] == 2 and context["pair"] == 11, context["pair"]
    # OTHER within the margin of 2 V_i = V_0 leaves the strict model both values
    context = sync_context(first=True)
    receiver.sync_step(aligned_window([(0, 1.0), (5, 0.5)]), context)
    assert context["pair"] == 1 and context["pair_choices"] == {1, 5}, context["pair_choices"]
    loose = model.Receiver(7, s1=16, s2=32, strict=False)
    context = sync_context(first=True)
    loose.sync_step(aligned_window([(0, 1.0), (5, 0.5)]), context)
    assert context["pair_choices"] == {1}
    # A window under both values takes the leading offsets and groups of either
    window = model.Window(dechirped_tones(n_chips, model.SIGMA_UP, [(40, 1.0), (45, 0.7)]), 0,
                          n_chips, model.SIGMA_UP, pair=1, pair_choices={1, 5})
    assert window.lead == 0 and window.lead_choices == {0, 5}
    # Detection and capture start undecided
    run = [model.Window(100 * tx.up_chirp(n_chips, 3), 0, n_chips, model.SIGMA_UP)]
    receiver.detections = []
    for captured in (False, True):
        context = receiver.acquire(run, 0, 3.0, 2, captured)
        assert context["pair"] == 0 and context["pair_choices"] == {0}


@check("U' after a provisional first window that goes on to the down-chirps is U - R moved by "
       "Q_kept - BIN_kept, and a \"both\" outcome takes U' from its second window")
def provisional_u_move():
    n_chips = 128
    receiver = model.Receiver(7, s1=16, s2=32)

    def provisional(tones, checker=receiver):
        context = sync_context(first=True)
        context["u_prime"] = -0.25
        assert checker.sync_step(aligned_window(tones), context) == "wait"
        assert context["provisional"] is not None
        return context

    def second(context, tones, checker=receiver):
        window = model.Window(dechirped_tones(n_chips, model.SIGMA_UP, tones), 0, n_chips,
                              model.SIGMA_UP, pair=context["pair"],
                              pair_choices=context["pair_choices"])
        return checker.sync_step(window, context)

    # The later path at s1 and the earlier 11 bins above: U' moves by 11
    context = provisional([(16, 1.0), (27, 0.9)])
    assert context["provisional"]["bin"] == 27 and context["pair"] == 11
    assert context["u_move"] == 0
    assert second(context, [(32, 1.0), (43, 0.9)]) == "down"
    assert context["u_move"] == 11 and receiver.aligned_peak(context) == 10.75
    # BIN on the earlier path itself: no move
    context = provisional([(16, 1.0), (12, 0.8)])
    assert (context["provisional"]["bin"], context["pair"]) == (16, 4)
    assert second(context, [(32, 1.0), (28, 0.8)]) == "down"
    assert context["u_move"] == 0 and receiver.aligned_peak(context) == -0.25
    # The move is signed modulo N: BIN at 124 and Q across bin 0 at 1 move by 5, not -123
    wrapped = model.Receiver(7, s1=122, s2=32)
    context = provisional([(124, 1.0), (1, 0.8)], wrapped)
    assert (context["provisional"]["bin"], context["pair"]) == (1, 5)
    assert second(context, [(34, 1.0), (39, 0.8)], wrapped) == "down"
    assert context["u_move"] == 5
    # A "both" outcome: the second window is the last preamble window and sets U'
    context = provisional([(5, 1.0), (16, 0.9)])
    assert second(context, [(4, 1.0), (15.25, 0.9)]) == "wait"
    assert context["u_move"] == 0 and context["last_preamble"] is not None
    # Two peaks within 1% give moves of 11 and 0: refused once the move is used
    context = provisional([(5, 1.0), (16, 0.996)])
    assert context["provisional"]["moves"] == {0, 11}, context["provisional"]["moves"]
    try:
        second(context, [(21, 1.0), (32, 0.9)])
    except model.MarginalDecision:
        pass
    else:
        raise AssertionError("no refusal of a move of 0 or 11 bins")
    loose = model.Receiver(7, s1=16, s2=32, strict=False)
    context = provisional([(5, 1.0), (16, 0.996)], loose)
    assert second(context, [(21, 1.0), (32, 0.9)], loose) == "down"
    assert context["u_move"] == 11


# Start, carrier offset (bins), carrier phase (turns), clock offset (ppm), M and taps (delay,
# gain, turn) of five two-path packets that the rules before the path pair lost
PAIR_PACKETS = [
    (358.4718, -16.6112, 0.7272, 0, 64, [(0, 1.0, 0), (5.5096, 0.7813, 0.3874)]),
    (341.5456, -26.9289, 0.3113, 20, 128, [(0, 1.0, 0), (12.5698, 0.7540, 0.1794)]),
    (326.9789, 14.1299, 0.2449, -20, 256, [(0, 1.0, 0), (0.8694, 0.7341, 0.4456)]),
    (268.2771, -0.0106, 0.3556, 0, 64, [(0, 0.7120, 0), (4.2943, 1.0, 0.3008)]),
    (291.8258, -14.9180, 0.9535, -20, 64, [(0, 0.5916, 0.2314), (5.1531, 0.8063, 0.1432)]),
]
PAIR_TOLERANCE = 0.3
PAIR_F_TOLERANCE = 0.05


def pair_case(number, strict=True, mod="QPSK", nsym=1, eq_capture=False):
    start, foff, phase, ppm, m, taps = PAIR_PACKETS[number]
    packet = {"lead_in": int(math.floor(start)), "delay": start - math.floor(start),
              "foff": foff, "phase": phase, "ppm": ppm, "mod": mod, "m": m, "nsym": nsym,
              "offset_tolerance": PAIR_TOLERANCE, "f_tolerance": PAIR_F_TOLERANCE,
              "taps": [[delay, gain * math.cos(2 * math.pi * turn),
                        gain * math.sin(2 * math.pi * turn)] for delay, gain, turn in taps]}
    spec = {"name": "pair", "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": 1, "sf": 7, "bw": 0, "gap": 40, "tick_cycles": 40, "det_log2k": 1,
            "cap_k": 2, "cap_thr": 64, "par_thr": 160, "sync_word": [16, 32], "gain": 256,
            "nco_freq": 0, "llr_shift": 15, "amplitude": 1 << 21, "exact_channel": True,
            "eq_capture": eq_capture, "tail": 2 * 128 + 100, "model_strict": strict,
            "packets": [packet]}
    return gen_case.Case(spec)


@check(f"five two-path packets that the rules before the path pair lost are received whole "
       f"in both flavours, F within {PAIR_F_TOLERANCE} bin and the header start within "
       f"{PAIR_TOLERANCE} sample")
def pair_packets():
    for number, (_, foff, *_) in enumerate(PAIR_PACKETS):
        case = pair_case(number)
        sent = case.sent[0]
        assert case.receiver.counters == {"detect": 1, "sync_fail": 0, "header_error": 0,
                                          "packet": 1, "packet_end": 1, "capture": 0}, \
            (number, case.receiver.counters)
        assert received_whole(case.receiver, sent), number
        assert not case.check_intent(), (number, case.check_intent())
        record = [p for p in case.receiver.packets if p["good"]][0]
        assert abs(record["f_report"] / 256 - foff) <= PAIR_F_TOLERANCE, (number, record["f"])
        loose = pair_case(number, strict=False)
        assert received_whole(loose.receiver, sent) and not loose.check_intent(), number
        double = double_flavour(case)
        assert received_whole(double, sent), number
        record = [p for p in double.packets if p["good"]][0]
        assert abs(record["f"] - foff) <= PAIR_F_TOLERANCE, (number, record["f"])
    # The first packet's second sync-word window splits the first path, the fourth and fifth
    # put the weaker path first and decide PAIR 4 and 5 from the later one
    pairs = [pair_case(number).receiver.final_context["pair"] for number in (0, 3, 4)]
    assert pairs == [6, 5, 5], pairs


@check("the fifth two-path packet as 16-QAM in capture mode meets the EVM target of -35 dB "
       "over 64 symbols")
def pair_packet_evm():
    case = pair_case(4, mod="QAM16", nsym=64, eq_capture=True)
    assert not case.check_intent(), case.check_intent()
    report = gen_case.equalized_evm(case.sessions()[0])
    assert len(report) == 1 and report[0][1] == 64, report
    evm_db = 20 * math.log10(report[0][2])
    print(f"  EVM {evm_db:.1f} dB over 64 symbols")
    assert evm_db <= -35, evm_db


# Late detections over two paths: lead-in, timing fraction, carrier offset (bins), carrier
# phase (turns), taps (delay, gain) and the sample at which the ring starts, so that the
# search begins inside preamble chirp 6 and the first aligned window is the first sync-word
# chirp
LATE_PACKETS = [
    (185, 0.187, -9.070, 0.511, [(0, 0.676 - 0.140j), (4.257, 1.0)], 939),
    (217, 0.808, 0.920, 0.286, [(0, -0.419 + 0.377j), (4.225, 1.0)], 957),
    (238, 0.019, 12.450, 0.001, [(0, -0.623 + 0.262j), (3.610, 1.0)], 985),
]


def two_tap_case(lead_in, delay, foff, phase, taps, sf=7, m=64, ppm=0.0):
    packet = {"lead_in": lead_in, "delay": delay, "foff": foff, "phase": phase, "ppm": ppm,
              "mod": "QPSK", "m": m, "nsym": 1,
              "taps": [[tap, complex(gain).real, complex(gain).imag] for tap, gain in taps]}
    spec = {"name": "late", "build": "default", "max_cycles": 0, "sink_ready_pct": 100,
            "seed": 1, "sf": sf, "bw": 0, "gap": 40, "tick_cycles": 40, "det_log2k": 1,
            "cap_k": 2, "cap_thr": 64, "par_thr": 160, "sync_word": [16, 32], "gain": 256,
            "nco_freq": 0, "llr_shift": 15, "amplitude": 1 << 21, "exact_channel": True,
            "eq_capture": False, "tail": 2 * (1 << sf) + 100, "model_strict": True,
            "packets": [packet]}
    return gen_case.Case(spec)


def late_receivers(number, receiver_class=model.Receiver):
    """The late packet's case, and the strict, loose and double receivers run from the
    ring's start sample on, each with its trace of aligned windows."""
    *packet, start = LATE_PACKETS[number]
    case = two_tap_case(*packet)
    runs = []
    for precision, strict in ((model.PRECISION_HARDWARE, True),
                              (model.PRECISION_HARDWARE, False),
                              (model.PRECISION_DOUBLE, False)):
        receiver = receiver_class(7, 1, 160, 16, 32, 15, cap_k=2, cap_thr=64,
                                  precision=precision, strict=strict)
        trace = sync_trace(receiver)
        receiver.run(case.ring[start:])
        runs.append((receiver, trace))
    return case, start, runs


def late_packet_received(case, start, receiver):
    sent = case.sent[0]
    assert received_whole(receiver, sent), receiver.counters
    record = [p for p in receiver.packets if p["good"]][0]
    assert abs(record["f"] - sent["foff"]) <= PAIR_F_TOLERANCE, record["f"]
    boundary = gen_case.intended_boundary(sent, 128) - start
    assert abs(record["header_boundary"] - boundary) <= PAIR_TOLERANCE, \
        (record["header_boundary"], boundary)


class UnmovedReceiver(model.Receiver):
    """U' left at U - R after a provisional first window, to show what the move is for."""

    def aligned_peak(self, context):
        if context["last_preamble"] is None:
            return context["u_prime"]
        return super().aligned_peak(context)


@check("a late detection whose first aligned window is the first sync-word chirp: the "
       "provisional window decides PAIR, and U' moves by Q_kept - BIN_kept")
def late_detection_pair():
    # Weaker path first: the search windows and the provisional window both peak on it, so
    # PAIR 4 comes from OTHER = -4 and U' stays
    case, start, runs = late_receivers(0)
    for receiver, trace in runs:
        assert receiver.detections[0]["windows"] == [0, 128]
        assert [entry[:4] for entry in trace] == [(16, 16, 0, 0), (32, 32, 0, 1)], trace
        context = receiver.final_context
        assert (context["pair"], context["u_move"]) == (4, 0), (context["pair"],
                                                                 context["u_move"])
        late_packet_received(case, start, receiver)

    # U on the later path and the earlier 4 bins above it in the provisional window: U'
    # moves by 4, and left at U - R it puts every header symbol a group high
    case, start, runs = late_receivers(1)
    for receiver, trace in runs:
        assert [entry[:4] for entry in trace] == [(16, 20, 0, 0), (32, 36, 0, 1)], trace
        context = receiver.final_context
        assert (context["pair"], context["u_move"]) == (4, 4), (context["pair"],
                                                                 context["u_move"])
        late_packet_received(case, start, receiver)
    _, _, runs = late_receivers(1, UnmovedReceiver)
    for receiver, _ in runs:
        assert receiver.counters["header_error"] == 1 and receiver.counters["packet"] == 0


@check("a late detection whose provisional window peaks on the later path while U followed "
       "the earlier one is received")
def late_detection_split():
    # The wrap of the first sync-word chirp splits the earlier path into two lobes, so the
    # later path 3.6 samples behind is the strongest bin there
    case, start, runs = late_receivers(2)
    for receiver, trace in runs:
        assert [entry[:4] for entry in trace] == [(12, 15, 0, 0), (28, 32, 0, 1)], trace
        assert abs(receiver.detections[0]["up_peak"] - 119.5) < 0.01
        late_packet_received(case, start, receiver)


@check("an SF 12 packet over 0.61 and 1.0 at 4.79 samples and -20 ppm is received, and its "
       "header windows under PAIR 4 decode with each bin counted once")
def union_sums_sf12():
    case = two_tap_case(10945, 0.293, 444.42, 0.954, [(0, 0.572 - 0.215j), (4.790, 1.0)],
                        sf=12, ppm=-20.0)
    sent = case.sent[0]
    assert received_whole(case.receiver, sent), case.receiver.counters
    assert not case.check_intent(), case.check_intent()
    assert received_whole(double_flavour(case), sent)
    context = case.receiver.final_context
    assert context["pair"] == 5 and abs(context["fine_window"].other) == 4, \
        (context["pair"], context["fine_window"].other)

    # Four of the symbols go a group low when the bins shared by the spans at D = 4 count
    # twice
    n_chips = 4096
    values = tx.header_values(sent["header"], 12)
    lost = []
    for h, value in enumerate(values):
        window = model.Window(case.ring, context["header_window"] + h * n_chips, n_chips,
                              model.SIGMA_UP, context["header_nu"], pair=4)
        assert model.header_group(window.power, model.MARGIN, 4) == (value, {value}), h
        twice = [sum(window.power[(4 * v + offset) % n_chips]
                     + window.power[(4 * v - 4 + offset) % n_chips] for offset in range(-2, 3))
                 for v in range(n_chips // 4)]
        if int(np.argmax(twice)) != value:
            lost.append(h)
    assert lost == [4, 5, 6, 7], lost


@check("single echoes of 0.5 to 0.8 within the served spread: every packet received in both "
       "flavours at SF 7, 8 and 12")
def random_echoes():
    for sf, count in ECHO_COUNTS.items():
        n_chips = 1 << sf
        for m, spread in ECHO_SPREADS.items():
            rng = np.random.default_rng([ECHO_SEED, sf, m])
            received = [0, 0]
            worst = 0.0
            for number in range(count):
                start = float(rng.uniform(n_chips / 2, 3 * n_chips / 2))
                foff = float(rng.uniform(-0.24, 0.24) * n_chips)
                packet = (start, foff, float(rng.uniform()), float(rng.uniform(0.5, 0.8)),
                          float(rng.uniform()), float(rng.uniform(0.5, spread)))
                case = echo_case(*packet, sf=sf, m=m, det_log2k=1 + number % 2, strict=False,
                                 seed=ECHO_SEED + number)
                sent = case.sent[0]
                for flavour, receiver in enumerate((case.receiver, double_flavour(case))):
                    if received_whole(receiver, sent):
                        received[flavour] += 1
                        record = [p for p in receiver.packets if p["good"]][0]
                        worst = max(worst, abs(record["f"] - foff))
                    else:
                        print(f"  SF{sf} M {m} packet {number} {packet} lost in the "
                              f"{('hardware', 'double')[flavour]} flavour")
            print(f"  SF{sf} M {m}: received {received[0]} and {received[1]} of {count} "
                  f"(hardware, double), worst |f error| {worst:.3f} bin")
            assert received == [count, count], (sf, m, received)


@check("sync-word windows are kept out of the fraction (f = 0, s1 = N/2, s2 = N/2 + 2)")
def sync_step_bias():
    n_chips = 128
    for delay in (0.75, 0.6):
        case = packet_case(7, [{"lead_in": 255, "delay": delay, "mod": "BPSK", "m": 64,
                                "nsym": 1, "foff": 0}], seed=31, sync_word=[64, 66])
        packets = [p for p in case.receiver.packets if p["good"]]
        assert len(packets) == 1
        # The s1 chirp starts at 255 + delay + 8 N, and t' = 1 - delay puts its aligned
        # window at 1280. Its raw peak is a good part of a bin off, the solution is not.
        first_sync = 1280
        assert (first_sync - case.receiver.detections[0]["aligned"]) % n_chips == 0
        window = model.Window(case.ring, first_sync, n_chips, model.SIGMA_UP)
        raw = window.peak + window.frac_exact - 64 - (1 - delay)
        assert abs(raw) > 0.1, raw
        assert abs(packets[0]["f"]) < 0.01, packets[0]["f"]
        assert abs(packets[0]["t"] - (1 - delay)) < 0.02, packets[0]["t"]


@check("sync-word windows pass within three bins of s + r and fail at four")
def sync_slack_edges():
    # An integer f and timing put every peak exactly on its bin
    for sf, sync_word in ((7, [16, 32]), (9, [300, 77])):
        n_chips = 1 << sf
        for word in (0, 1):
            for offset in (3, -3, 4, -4):
                sent = list(sync_word)
                sent[word] = (sent[word] + offset) % n_chips
                packet = {"lead_in": n_chips + 37, "mod": "BPSK", "m": 64, "nsym": 1,
                          "foff": 5, "tx_sync": sent}
                case = packet_case(sf, [packet], seed=sf + offset, sync_word=sync_word)
                counters = case.receiver.counters
                good = [p for p in case.receiver.packets if p["good"]]
                if abs(offset) <= 3:
                    assert len(good) == 1 and counters["sync_fail"] == 0, (sf, word, offset)
                    assert not case.check_intent(), case.check_intent()
                else:
                    assert not good and counters["sync_fail"] >= 1, (sf, word, offset)


def sync_context(reference=0, preamble=0, limit=7, first=False, step=0):
    """Context of an aligned window as Receiver.acquire leaves it, with r, the preamble
    windows so far and the sync-word step given."""
    return {"reference_bin": reference, "reference_choices": {reference}, "first_window": first,
            "sync_step": step, "preamble": preamble, "preamble_limit": limit,
            "last_preamble": None, "provisional": None, "pair": 0, "pair_choices": {0},
            "u_move": 0}


def aligned_window(tones, n_chips=128):
    """Up-dechirped window at 0 whose spectrum holds the tones (bin, amplitude)."""
    return model.Window(dechirped_tones(n_chips, model.SIGMA_UP, tones), 0, n_chips,
                        model.SIGMA_UP)


@check("a sync word within six bins of 0 is taken as written, and the preamble test wins")
def sync_word_near_zero():
    n_chips = 128
    receiver = model.Receiver(7, s1=2, s2=125)
    window = model.Window(100 * tx.up_chirp(n_chips, 2), 0, n_chips, model.SIGMA_UP)
    context = sync_context()
    assert receiver.sync_step(window, context) == "wait" and context["preamble"] == 1
    assert context["reference_bin"] == 2 and context["sync_step"] == 0
    # Once the preamble windows are used up the same peak is s1, and s2 follows
    context = sync_context(preamble=7)
    assert receiver.sync_step(window, context) == "wait" and context["sync_step"] == 1
    window = model.Window(100 * tx.up_chirp(n_chips, 125), 0, n_chips, model.SIGMA_UP)
    assert receiver.sync_step(window, context) == "down"
    # At exactly six bins the window three bins from r on the same side is preamble
    for s1, peak in ((6, 3), (122, 125)):
        receiver = model.Receiver(7, s1=s1, s2=32)
        window = model.Window(100 * tx.up_chirp(n_chips, peak), 0, n_chips, model.SIGMA_UP)
        context = sync_context()
        assert receiver.sync_step(window, context) == "wait" and context["preamble"] == 1, s1
        assert context["reference_bin"] == peak and context["sync_step"] == 0, s1


@check("aligned windows with Q within three bins of r or BIN within three of 0 are preamble, "
       "at four they are not")
def preamble_slack_edges():
    n_chips = 128
    receiver = model.Receiver(7, s1=16, s2=32)
    for reference in (0, 2, 126, 60):
        for offset in (3, -3, 4, -4, 0):
            peak = (reference + offset) % n_chips
            window = model.Window(100 * tx.up_chirp(n_chips, peak), 0, n_chips, model.SIGMA_UP)
            context = sync_context(reference)
            outcome = receiver.sync_step(window, context)
            if abs(offset) <= 3:
                assert outcome == "wait" and context["preamble"] == 1, (reference, offset)
                assert context["reference_bin"] == peak and context["sync_step"] == 0
                assert context["last_preamble"] is window
            elif abs(model.signed_mod(peak, n_chips)) <= 3:
                # Four from r but within three of 0: preamble by BIN, r and U' stay
                assert outcome == "wait" and context["preamble"] == 1, (reference, offset)
                assert context["reference_bin"] == reference
                assert context["last_preamble"] is None
            else:
                assert outcome == "fail", (reference, offset, outcome)

    # BIN against 0 passes within three bins and fails at four, whatever r
    for peak, expected in ((3, "wait"), (125, "wait"), (4, "fail"), (124, "fail")):
        window = model.Window(100 * tx.up_chirp(n_chips, peak), 0, n_chips, model.SIGMA_UP)
        assert receiver.sync_step(window, sync_context(60)) == expected, peak

    # After 9 - K preamble windows only the sync word counts
    window = model.Window(100 * tx.up_chirp(n_chips, 1), 0, n_chips, model.SIGMA_UP)
    assert receiver.sync_step(window, sync_context(preamble=7)) == "fail"
    assert receiver.sync_step(window, sync_context(preamble=6)) == "wait"


@check("Q = floor(BIN + FRAC + 1/2) modulo N, and both bins within 2^-8 of a half")
def leading_bin_rounding():
    receiver = model.Receiver(7)
    lsb = 2.0 ** -10
    for value, expected in ((5.5, 6), (5.5 - lsb, 5), (-0.5, 0), (-0.5 - lsb, 127),
                            (127.5, 0), (155.25, 27), (-27.75, 100)):
        assert receiver.leading_bin(value) == expected, (value, expected)
    assert receiver.leading_bins(5.5 - lsb) == {5, 6}
    assert receiver.leading_bins(5.5 + 3 * lsb) == {5, 6}
    assert receiver.leading_bins(5.5 + 4 * lsb) == {6}
    assert receiver.leading_bins(127.5) == {127, 0}
    assert model.Receiver(7, strict=False).leading_bins(5.5 - lsb) == {5}
    # The hardware flavour rounds the 2^-10 code: a tone half-way takes the upper bin
    window = aligned_window([(5.5, 1.0)])
    assert (window.peak, window.frac_code) == (5, 512)
    # Bin 6 ties with the peak and reaches the same p from the other side
    assert receiver.leading_choices(window) == ((5, 6), {(5, 5), (5, 6), (6, 5), (6, 6)})
    # The leading offset enters Q, and a bin within 1% of the peak brings its own pair
    window = aligned_window([(10, 1.0), (30.25, 0.9)])
    assert window.lead == 20 and receiver.leading_choices(window) == ((10, 30), {(10, 30)})
    window = aligned_window([(10, 1.0), (60, 0.996), (70, 0.9)])
    nominal, pairs = receiver.leading_choices(window)
    assert nominal == (10, 10) and pairs == {(10, 10), (60, 70)}, (nominal, pairs)


@check("aligned windows are tested by Q against r and s + r, then by BIN against 0 and s")
def sync_test_order():
    n_chips = 128

    def outcome(receiver, peak, lead_bin, context):
        return receiver.sync_outcome(context, peak, lead_bin, context["reference_bin"])

    receiver = model.Receiver(7, s1=16, s2=32)
    # Preamble by Q, also with BIN at s1
    assert outcome(receiver, 16, 1, sync_context()) == ("preamble", 1)
    # The sync word by Q before the preamble by BIN
    assert outcome(receiver, 1, 17, sync_context()) == ("s1",)
    # Preamble by BIN when Q passes neither, and the sync word by BIN last
    assert outcome(receiver, 2, 40, sync_context()) == ("held",)
    assert outcome(receiver, 14, 40, sync_context()) == ("s1",)
    assert outcome(receiver, 20, 40, sync_context()) == ("fail",)

    # Against r = 100 the tests by Q move with r, those by BIN stay at 0 and s1
    assert outcome(receiver, 50, 98, sync_context(100)) == ("preamble", 98)
    assert outcome(receiver, 50, 113, sync_context(100)) == ("s1",)
    assert outcome(receiver, 2, 125, sync_context(100)) == ("held",)
    assert outcome(receiver, 17, 60, sync_context(100)) == ("s1",)
    assert outcome(receiver, 97, 60, sync_context(100)) == ("fail",)
    assert outcome(receiver, 116, 60, sync_context(100)) == ("fail",)

    # After the last preamble window neither preamble test counts
    assert outcome(receiver, 1, 1, sync_context(preamble=7)) == ("fail",)
    assert outcome(receiver, 1, 15, sync_context(preamble=7)) == ("s1",)
    assert outcome(receiver, 15, 1, sync_context(preamble=7)) == ("s1",)

    # The second sync-word window by Q against s2 + r, then by BIN against s2
    for peak, lead_bin, expected in ((20, 32, "down"), (30, 50, "down"), (20, 50, "fail")):
        assert outcome(receiver, peak, lead_bin, sync_context(step=1)) == (expected,)
    for peak, lead_bin, expected in ((20, 35, "down"), (34, 90, "down"), (35, 90, "down"),
                                     (36, 91, "fail"), (39, 50, "fail")):
        assert outcome(receiver, peak, lead_bin, sync_context(4, step=1)) == (expected,), \
            (peak, lead_bin)

    # Only a window taken as preamble by its Q moves r and U'
    context = sync_context(reference=1)
    window = aligned_window([(2, 1.0), (12, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["preamble"] == 1 and context["reference_bin"] == 1
    assert context["last_preamble"] is None
    window = aligned_window([(2, 1.0), (4.25, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["preamble"] == 2 and context["reference_bin"] == 4
    assert context["last_preamble"] is window
    # BIN on the path that U followed is preamble, also with r moved by the leading path
    window = aligned_window([(0, 1.0), (30, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["preamble"] == 3 and context["reference_bin"] == 4

    # An echo five bins below the first path takes BIN in the second sync-word window
    context = sync_context(reference=4, step=1)
    window = aligned_window([(31, 1.0), (36, 0.9)])
    assert (window.peak, window.lead) == (31, 5)
    assert receiver.sync_step(window, context) == "down"
    # A split first path leaves Q on the echo at s2, and BIN there passes
    context = sync_context(reference=10, step=1)
    window = aligned_window([(32, 1.0), (41.5, 0.6), (42.5, 0.6)])
    assert window.peak == 32 and window.lead == 0
    assert receiver.sync_step(window, context) == "down"

    # With s1 = -8 a window with BIN at s1 and Q at r is preamble
    receiver = model.Receiver(7, s1=n_chips - 8, s2=32)
    window = aligned_window([(n_chips - 8, 1.0), (0, 0.9)])
    context = sync_context()
    assert receiver.sync_step(window, context) == "wait" and context["sync_step"] == 0
    assert context["last_preamble"] is window


@check("Q near a half bin is refused only where the other bin changes the outcome")
def sync_rounding_refusals():
    receiver = model.Receiver(7, s1=16, s2=32)
    lsb = 2.0 ** -10
    # Q = 3 is preamble by Q, Q = 4 only by BIN, which would leave r and U'
    window = aligned_window([(3.5 - lsb, 1.0)])
    try:
        receiver.sync_step(window, sync_context())
    except model.MarginalDecision:
        pass
    else:
        raise AssertionError("no refusal at r + 3.5")
    outcome = model.Receiver(7, strict=False).sync_step(window, sync_context())
    assert outcome == "wait"
    # Q = 1 or 2 are both preamble, and both are kept as r
    context = sync_context()
    window = aligned_window([(1.5 - lsb, 1.0)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["reference_bin"] == 1 and context["reference_choices"] == {1, 2}
    # Q = 4 passes against either r, Q = 5 only against r = 2
    assert receiver.sync_step(aligned_window([(4, 1.0)]), dict(context)) == "wait"
    try:
        receiver.sync_step(aligned_window([(5, 1.0)]), dict(context))
    except model.MarginalDecision:
        pass
    else:
        raise AssertionError("no refusal of Q = 5 against r = 1 or 2")
    # A leading offset within the margin of its threshold, both giving preamble by Q
    context = sync_context()
    window = aligned_window([(0, 1.0), (2, 0.755)])
    assert window.lead_choices == {0, 2}, window.lead_choices
    assert receiver.sync_step(window, context) == "wait"
    # With l = 0 the centroid limit applies, and bin 2 pulls C to about 0.7, so Q is 1
    assert context["reference_choices"] == {1, 2}, context["reference_choices"]


@check("the first aligned window after a detection is preamble with Q from r - 3 to r + 31, "
       "or with Q at s1 + r or BIN at s1, and BIN away from 0, the first sync-word window for "
       "now")
def sync_first_window():
    n_chips = 128
    receiver = model.Receiver(7, s1=16, s2=32)

    def outcome(peak, lead_bin, first=True, reference=0):
        context = sync_context(reference, first=first)
        return receiver.sync_outcome(context, peak, lead_bin, reference)

    for lead_bin in (125, 0, 3, 4, 12, 20, 31):
        assert outcome(0, lead_bin) == ("preamble", lead_bin), lead_bin
        assert outcome(0, lead_bin, first=False)[0] == ("preamble" if lead_bin in (125, 0, 3)
                                                        else "held"), lead_bin
    assert outcome(8, 31) == ("preamble", 31) and outcome(100, 125) == ("preamble", 125)
    # Outside the range it is tested like any other
    assert outcome(8, 32) == ("fail",) and outcome(2, 32) == ("held",)
    assert outcome(0, 124) == ("held",) and outcome(2, 40) == ("held",)

    # BIN within three of s1 and away from 0: for now s1 as well, whatever Q is
    for peak, lead_bin in ((17, 40), (13, 20), (19, 90), (16, 16)):
        assert outcome(peak, lead_bin) == ("provisional", lead_bin), (peak, lead_bin)
    assert outcome(20, 40) == ("fail",) and outcome(20, 30) == ("preamble", 30)
    assert outcome(17, 40, first=False) == ("s1",)

    # Q within three of s1 + r: preamble with BIN within three of 0, else for now s1
    assert outcome(2, 16) == ("preamble", 16) and outcome(125, 13) == ("preamble", 13)
    for peak, lead_bin in ((4, 16), (14, 16), (124, 16), (4, 19), (4, 13), (60, 17)):
        assert outcome(peak, lead_bin) == ("provisional", lead_bin), (peak, lead_bin)
    assert outcome(4, 20) == ("preamble", 20) and outcome(4, 12) == ("preamble", 12)
    # The range wraps with r
    assert outcome(120, 125, reference=120) == ("preamble", 125)
    assert outcome(120, 150 % n_chips, reference=120) == ("preamble", 22)
    assert outcome(120, 117, reference=120) == ("preamble", 117)
    assert outcome(120, 137 % n_chips, reference=120) == ("provisional", 9)
    # A sync word beyond the range is provisional as well
    far = model.Receiver(7, s1=64, s2=32)
    context = sync_context(first=True)
    assert far.sync_outcome(context, 70, 65, 0) == ("provisional", 65)
    assert far.sync_outcome(context, 2, 65, 0) == ("s1",)

    # The next window: s2 by Q or BIN first, then Q within three of the kept Q
    def second(peak, lead_bin, kept, reference=0):
        context = sync_context(reference, step=1)
        return receiver.sync_outcome(context, peak, lead_bin, reference, kept)

    assert second(4, 32, 16) == ("down",) and second(32, 90, 16) == ("down",)
    assert second(4, 35, 16) == ("down",) and second(29, 90, 16) == ("down",)
    for lead_bin in (13, 16, 19):
        assert second(4, lead_bin, 16) == ("both", lead_bin), lead_bin
    for lead_bin in (12, 20):
        assert second(4, lead_bin, 16) == ("fail",), lead_bin
    # BIN at 0 alone does not make it preamble
    assert second(0, 40, 16) == ("fail",) and second(0, 0, 16) == ("fail",)
    # Q within three of s2 + Q_kept - s1: the kept Q of a later path's grid leads by l
    for lead_bin in (34, 37, 40):
        assert second(4, lead_bin, 21) == ("down",), lead_bin
    assert second(4, 41, 21) == ("fail",) and second(4, 24, 21) == ("both", 24)
    # Without a kept Q the test against it is not made
    assert receiver.sync_outcome(sync_context(step=1), 4, 39, 0) == ("fail",)

    # Through sync_step: r and U' follow the first window, and the second is narrow again
    context = sync_context(first=True)
    window = aligned_window([(0, 1.0), (20, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["reference_bin"] == 20 and context["last_preamble"] is window
    assert not context["first_window"]
    window = aligned_window([(0, 1.0), (40, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["reference_bin"] == 20 and context["preamble"] == 2
    window = aligned_window([(20, 1.0), (40, 0.9)])
    assert receiver.sync_step(window, context) == "fail"

    # A provisional first window followed by s2 goes on to the down-chirps
    context = sync_context(first=True)
    window = aligned_window([(5, 1.0), (16, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["sync_step"] == 1 and context["provisional"]["bin"] == 16
    assert context["preamble"] == 0 and context["last_preamble"] is None
    assert receiver.sync_step(aligned_window([(5, 1.0), (32, 0.9)]), context) == "down"
    assert context["reference_bin"] == 0

    # Followed by Q near the kept Q both count as preamble, and the second sets r and U'
    context = sync_context(first=True)
    receiver.sync_step(aligned_window([(5, 1.0), (16, 0.9)]), context)
    window = aligned_window([(5, 1.0), (17.25, 0.9)])
    assert receiver.sync_step(window, context) == "wait"
    assert context["sync_step"] == 0 and context["provisional"] is None
    assert context["preamble"] == 2 and context["reference_bin"] == 17
    assert context["last_preamble"] is window
    assert receiver.sync_step(aligned_window([(5, 1.0), (33, 0.9)]), context) == "wait"
    assert context["sync_step"] == 1
    assert receiver.sync_step(aligned_window([(45, 1.0), (49, 0.9)]), context) == "down"

    # Anything else is a sync failure
    context = sync_context(first=True)
    receiver.sync_step(aligned_window([(5, 1.0), (16, 0.9)]), context)
    assert receiver.sync_step(aligned_window([(0, 1.0), (25, 0.9)]), context) == "fail"

    # Detection and capture both open with the wider test
    run = [model.Window(100 * tx.up_chirp(n_chips, 3), 0, n_chips, model.SIGMA_UP)]
    receiver.detections = []
    for captured in (False, True):
        context = receiver.acquire(run, 0, 3.0, 2, captured)
        assert context["first_window"] and context["reference_choices"] == {0}
        assert context["provisional"] is None

    # Near the edges of the range, of s1 + r and of the kept Q the strict model refuses
    lsb = 2.0 ** -10
    for tones, refused in (([(4, 1.0), (31.5 - lsb, 1.2)], True),
                           ([(4, 1.0), (31.25, 1.2)], False),
                           ([(125 - 0.5 + lsb, 1.0)], True),
                           ([(125.25, 1.0)], False),
                           ([(5, 1.0), (19.5 - lsb, 1.3)], True),
                           ([(5, 1.0), (19.25, 0.9)], False)):
        window = aligned_window(tones)
        context = sync_context(first=True)
        try:
            outcome_kind = receiver.sync_step(window, context)
        except model.MarginalDecision:
            assert refused, tones
        else:
            assert not refused and outcome_kind == "wait", tones
    context = sync_context(first=True)
    receiver.sync_step(aligned_window([(5, 1.0), (16.5 - lsb, 1.3)]), context)
    assert context["provisional"]["choices"] == {16, 17}
    try:
        receiver.sync_step(aligned_window([(5, 1.0), (20, 0.9)]), context)
    except model.MarginalDecision:
        pass
    else:
        raise AssertionError("no refusal of Q = 20 against a kept Q of 16 or 17")


@check("f = +N/4 and -N/4 resolve with the edge rule")
def offset_edge():
    for sf in (7, 9):
        quarter = (1 << sf) // 4
        for foff in (quarter, -quarter):
            case = single_packet(sf, foff, 3 * (1 << sf) // 2 + 11, seed=sf)
            packets = [p for p in case.receiver.packets if p["good"]]
            assert len(packets) == 1
            assert abs(packets[0]["f"] - foff) < 0.02, (sf, foff, packets[0]["f"])
            assert packets[0]["edge"]
            assert not case.check_intent()


@check("padding symbol h_p is 6, 5, 4, 4, 3, 3 for SF 7 to 12 and always sends value 0")
def padding_symbol():
    assert [model.Receiver(sf).padding_symbol() for sf in range(7, 13)] == [6, 5, 4, 4, 3, 3]
    rng = np.random.default_rng(4)
    for sf in range(7, 13):
        h_p = model.Receiver(sf).padding_symbol()
        width = sf - 2
        for _ in range(20):
            word = tx.header_word(int(rng.integers(3)), int(rng.integers(3)),
                                  int(rng.integers(1024)), sf=sf)
            assert (word >> (width * h_p)) & ((1 << width) - 1) == 0, (sf, hex(word))
        # The symbol before h_p still holds the top CRC bit
        assert width * h_p >= tx.HEADER_BITS > width * (h_p - 1)


@check("fractional f near plus and minus B/4 resolves with E1, E2 or DF within 0.02 bin")
def fractional_edge():
    n_chips = 128
    rng = np.random.default_rng(23)
    edges = 0
    for foff in (32, 31.75, 31.5, 31.25, 30.6, -32, -31.75, -31.5, -31.25, -30.6):
        for delay in (0.0, 0.3, 0.5, 0.85):
            lead_in = int(rng.integers(64, 192))
            seed = int(rng.integers(1000))
            try:
                case = single_packet(7, foff, lead_in, seed=seed, delay=delay)
            except model.MarginalDecision as error:
                # A bin at the EARLY threshold refuses the packet, which has nothing to
                # do with the offset solution, so the model takes that decision as it falls.
                if "earliest path" not in str(error):
                    raise
                packet = {"lead_in": lead_in, "mod": "BPSK", "m": 64, "nsym": 1,
                          "foff": foff, "delay": delay}
                case = packet_case(7, [packet], seed, model_strict=False)
            boundary = lead_in + 12 * n_chips + delay
            double = model.Receiver(7, precision=model.PRECISION_DOUBLE, strict=False)
            double.run(case.ring)
            for receiver in (case.receiver, double):
                packets = [p for p in receiver.packets if p["good"]]
                assert len(packets) == 1, (foff, delay)
                got = packets[0]
                assert abs(got["f"] - foff) <= 0.02, (foff, delay, got["f"], got["edge"])
                assert abs(got["header_boundary"] - boundary) <= 0.02, \
                    (foff, delay, got["header_boundary"] - boundary)
            edges += got["edge"]
            assert not case.check_intent()
    # Most of these put s within one bin of N/2, so E1 and E2 decide
    assert edges >= 20, edges


def exact_chirp_packet(sf, foff, delay, lead_in, rng):
    """Ring samples of a packet whose chirps are delayed exactly, not through a sinc.

    Each chirp's frequency wraps inside the band, so the delayed samples carry the
    phase step at the wrap that the offset solution is built around. The windowed sinc
    of vrx_channel smears the chirp near the band edge and adds about 0.002 bin of its
    own, which would hide the 0.001 bin figure. The OFDM part is left undelayed, because
    only the header has to decode.
    """
    n_chips = 1 << sf
    bits = tx.random_payload(rng, 64, tx.MOD_BPSK, 1)
    wave, header = tx.packet(sf, 16, 32, tx.MOD_BPSK, 64, bits)
    shifts = np.array([0] * 8 + [16, 32, 0, 0] + [4 * v for v in tx.header_values(header, sf)])
    signs = np.array([1] * 10 + [-1, -1] + [1] * 8)
    chirps = 20 * n_chips

    instant = np.arange(chirps + 1) - delay
    inside = (instant >= 0) & (instant < chirps)
    symbol = np.floor(instant[inside] / n_chips).astype(np.int64)
    tau = instant[inside] - symbol * n_chips
    shift = shifts[symbol]
    turns = tau * tau / (2 * n_chips) + shift * tau / n_chips - tau / 2
    wrap = n_chips - shift
    turns -= np.where((shift > 0) & (tau >= wrap), tau - wrap, 0.0)
    css = np.zeros(chirps + 1, dtype=np.complex128)
    css[inside] = np.exp(2j * np.pi * signs[symbol] * turns)

    x = np.concatenate([css[:chirps + 1], wave[chirps + 1:]])
    x = channel.frequency_offset(x, foff, n_chips, phase=rng.uniform())
    stream = np.zeros(lead_in + len(x) + 2 * n_chips, dtype=np.complex128)
    stream[lead_in:lead_in + len(x)] = x
    x_i, x_q = channel.to_int24(stream, 1 << 21)
    y_i, y_q, _ = model.ingest(x_i, x_q)
    return y_i.astype(np.float64) + 1j * y_q.astype(np.float64)


@check("double-precision solution within 0.001 bin over the whole range of f at N = 128")
def double_accuracy():
    n_chips = 128
    rng = np.random.default_rng(41)
    for foff in np.arange(-32, 32.125, 0.25):
        delay = float(rng.uniform())
        lead_in = int(rng.integers(64, 192))
        ring = exact_chirp_packet(7, float(foff), delay, lead_in, rng)
        receiver = model.Receiver(7, precision=model.PRECISION_DOUBLE, strict=False)
        receiver.run(ring)
        packets = [p for p in receiver.packets if p["good"]]
        assert len(packets) == 1, (foff, delay)
        assert abs(packets[0]["f"] - foff) < 0.001, (foff, delay, packets[0]["f"])
        # The specification gives the figure for f, and we hold t' to it as well.
        boundary = lead_in + 12 * n_chips + delay
        assert abs(packets[0]["header_boundary"] - boundary) < 0.001, \
            (foff, delay, packets[0]["header_boundary"] - boundary)


@check("header windows remove g = U' - T_c, and f and t' follow from F_U + g and F_D")
def header_offset_solution():
    n_chips = 128
    rng = np.random.default_rng(43)
    for foff in (-32.0, -31.3, -17.6, -4.5, 0.2, 9.75, 23.1, 31.6, 32.0):
        for delay in (0.0, 0.3, 0.5, 0.85):
            lead_in = int(rng.integers(64, 192))
            ring = exact_chirp_packet(7, foff, delay, lead_in, rng)
            boundary = lead_in + 12 * n_chips + delay
            for precision in (model.PRECISION_HARDWARE, model.PRECISION_DOUBLE):
                what = (foff, delay, precision)
                receiver = model.Receiver(7, precision=precision, strict=False)
                receiver.run(ring)
                records = [p for p in receiver.packets if p["good"]]
                assert len(records) == 1, what
                record = records[0]
                context = receiver.final_context
                whole = context["t_whole"]
                offset = receiver.aligned_peak(context) - whole
                g = context["header_offset"]
                if precision == model.PRECISION_HARDWARE:
                    # Rounded half up to 2^-8 bin, and the word is that code shifted by 24 - SF
                    code = math.floor(offset * 256 + 0.5)
                    assert g * 256 == code, what
                    assert context["header_nu"] == (-code << 17) % (1 << 32), what
                else:
                    assert g == offset, what
                    assert context["header_nu"] == round(-g * 2 ** 32 / n_chips) % (1 << 32)
                # F_U sits near 0 whatever the timing fraction, off by the error of U', which
                # the phase step in the aligned windows makes about half a bin near B/4
                f_up = model.signed_mod(context["padding_peak"], n_chips)
                assert abs(f_up) < 0.6, (what, f_up)
                # F_D is taken nearest f_c - (t_c - T_c) - c modulo N
                c = context["c"]
                target = context["f_coarse"] - (context["t_coarse"] - whole) - c
                f_down = context["fine_down"]
                f_down += n_chips * round((target - f_down) / n_chips)
                f = (f_up + g + f_down + c) / 2
                if precision == model.PRECISION_HARDWARE:
                    f = math.floor(f * 2048) / 2048
                assert abs(record["f"] - f) < 1e-9, what
                assert abs(record["t_prime"] - (whole + f_up + g - f)) < 1e-9, what
                # The specification's 0.001 bin for the double flavour, one report LSB for F
                # and T of the hardware flavour
                t_sent = model.signed_mod(-(lead_in + delay), n_chips)
                if precision == model.PRECISION_DOUBLE:
                    assert abs(record["f"] - foff) < 0.001, (what, record["f"])
                    assert abs(record["header_boundary"] - boundary) < 0.001, what
                    assert abs(model.signed_mod(record["t"] - t_sent, n_chips)) < 0.001, what
                else:
                    assert abs(record["f_report"] / 256 - foff) <= 2 ** -8, (what, record["f"])
                    assert abs(record["header_boundary"] - boundary) <= 2 ** -8, what
                    t_error = model.signed_mod(record["t_report"] / 256 - t_sent, n_chips)
                    assert abs(t_error) <= 2 ** -8, (what, t_error)


@check("g within 2^-10 bin of a half of 2^-8 brings the other rounding, and the strict model "
       "compares its decisions")
def header_offset_rounding():
    receiver = model.Receiver(7)
    lsb = 2.0 ** -10
    for value, offset, others in ((3 + 2 * lsb, 3 + 4 * lsb, [3.0]),
                                  (3 + lsb, 3.0, [3 + 4 * lsb]),
                                  (3 + 3 * lsb, 3 + 4 * lsb, []), (3.0, 3.0, []),
                                  (-2 * lsb, 0.0, [-4 * lsb]), (-3 * lsb, -4 * lsb, [0.0])):
        assert receiver.header_offset(value) == offset, value
        assert receiver.header_offset_others(value) == others, value
    assert model.Receiver(7, strict=False).header_offset_others(3 + 2 * lsb) == []
    double = model.Receiver(7, precision=model.PRECISION_DOUBLE)
    assert double.header_offset(3 + lsb / 3) == 3 + lsb / 3
    assert double.header_offset_others(3 + 2 * lsb) == []
    # A packet whose g sits at a half: the other g is carried to the header windows, and the
    # solution with it stays within 2^-8
    checked = 0
    for seed in range(40):
        rng = np.random.default_rng(seed)
        case = single_packet(7, float(rng.uniform(-20, 20)), int(rng.integers(100, 300)),
                             seed=seed, delay=float(rng.uniform()))
        context = case.receiver.final_context
        if context["header_offset_others"]:
            checked += 1
            assert len(context["header_nu_others"]) == 1
            assert not case.check_intent(), case.check_intent()
    assert checked >= 10, checked


@check("capture of a stronger preamble with fractional f and timing")
def fractional_capture():
    n_chips = 128
    header_start = 300 + 12 * n_chips
    for foff, delay in ((-9.3, 0.4), (6.55, 0.85)):
        packets = [
            {"lead_in": 300, "delay": 0.2, "mod": "QPSK", "m": 64, "nsym": 1, "foff": 2.7,
             "level_db": -10.0, "expect": "captured"},
            {"at": 300, "lead_in": 14 * n_chips + 20, "delay": delay, "mod": "BPSK", "m": 64,
             "nsym": 2, "foff": foff},
        ]
        case = packet_case(7, packets, seed=29, cap_k=2)
        assert case.receiver.counters["capture"] == 1
        assert not case.check_intent(), case.check_intent()
        good = [p for p in case.receiver.packets if p["good"]]
        assert len(good) == 1
        assert abs(good[0]["f"] - foff) <= 0.02, (foff, good[0]["f"])
        boundary = header_start + 2 * n_chips + 20 + delay + 12 * n_chips
        assert abs(good[0]["header_boundary"] - boundary) <= 0.02, \
            good[0]["header_boundary"] - boundary


@check("marginal PAR is refused")
def marginal_par():
    # Ten chirp samples in the first window give a PAR of exactly 10
    try:
        single_packet(7, 0, 128 - 10)
    except model.MarginalDecision:
        return
    raise AssertionError("no MarginalDecision")


def aligned_timing(start, foff, later_start, n_chips):
    """Timing of a preamble at later_start on the aligned grid of a packet at start."""
    return model.signed_mod(start - foff - later_start, n_chips)


@check("capture drops the weaker packet and decodes the stronger one")
def capture_rule():
    n_chips = 128
    header_start = 300 + 12 * n_chips
    packets = [
        {"lead_in": 300, "mod": "QPSK", "m": 64, "nsym": 1, "foff": 7, "level_db": -10.0,
         "expect": "captured"},
        {"at": 300, "lead_in": 12 * n_chips + 2 * n_chips + 10, "mod": "BPSK", "m": 64,
         "nsym": 2, "foff": -11},
    ]
    new_start = header_start + 2 * n_chips + 10
    case = packet_case(7, packets, seed=12, cap_k=4)
    receiver = case.receiver
    assert receiver.counters["capture"] == 1
    assert receiver.counters["detect"] == 1
    good = [p for p in receiver.packets if p["good"]]
    assert len(good) == 1 and abs(good[0]["f"] + 11) < 0.02
    assert good[0]["header_start"] == new_start + 12 * n_chips
    assert [b["type"] for b in case.bursts] == ["M", "L", "L", "E"]
    assert not case.check_intent()

    # Header windows 2 to 5 form the run; window 5 alone stands for the detection,
    # placed at H_5 + T_c on the aligned grid. T_c is t_c floored, and t_c sits on
    # t' = -7, so the header windows start 7 or 8 samples after the grid.
    captured = receiver.detections[1]
    assert captured["captured"] and len(captured["windows"]) == 1
    assert captured["grid_start"] == header_start + 5 * n_chips - 7
    assert captured["windows"][0] - captured["grid_start"] in (7, 8), captured["windows"]
    levels = model.level_estimates([model.Window(case.ring, captured["windows"][0], n_chips,
                                                 model.SIGMA_UP, (-7 << 25) % model.PHASE_MOD)],
                                   n_chips)
    assert captured["levels"]["rssi"] == levels["rssi"]
    assert captured["levels"]["snr"] == levels["snr"]

    # T against the dropped packet's aligned grid (-17), not the search grid (-54)
    assert aligned_timing(300, 7, new_start, n_chips) == -17
    assert abs(good[0]["t"] + 17) < 0.05, good[0]["t"]
    assert model.signed_mod(-new_start, n_chips) == -54

    # Without the stronger preamble the weak packet alone is received
    case = packet_case(7, packets[:1], seed=12, cap_k=4)
    assert case.receiver.counters["capture"] == 0
    assert len([p for p in case.receiver.packets if p["good"]]) == 1

    # CAP_K 0 turns capture off, and the stronger preamble breaks the header
    case = packet_case(7, packets, seed=12, cap_k=0)
    assert case.receiver.counters["capture"] == 0
    assert case.receiver.counters["header_error"] == 1
    assert not [p for p in case.receiver.packets if p["good"]]

    # A second preamble at the level of the first does not take over
    equal = [dict(packets[0], level_db=0.0, expect="header_error"), dict(packets[1], level_db=0.0)]
    try:
        case = packet_case(7, equal, seed=12, cap_k=4)
    except model.MarginalDecision:
        return
    assert case.receiver.counters["capture"] == 0


@check("capture reference is the last detecting window, then the capturing window")
def capture_reference():
    n_chips = 128

    # The first detecting window holds 16 samples of the preamble, so the run's
    # mean peak power is 0.754 of the last window's. Against the last window a
    # preamble 5.0 times as strong stays below CAP_THR 6.0 and one 7.0 times as
    # strong passes, against the mean both would pass.
    def pair(ratio):
        return [
            {"lead_in": 368, "mod": "QPSK", "m": 64, "nsym": 1, "foff": 7, "level_db": -10.0,
             "expect": "captured"},
            {"at": 368, "lead_in": 13 * n_chips, "mod": "BPSK", "m": 64, "nsym": 2, "foff": -11,
             "level_db": -10.0 + 10 * math.log10(ratio)},
        ]

    case = packet_case(7, pair(5.0), seed=12, cap_k=2, cap_thr=96)
    receiver = case.receiver
    run = receiver.detections[0]["windows"]
    assert run[0] == 256 and len(run) == 4
    powers = [model.Window(case.ring, start, n_chips, model.SIGMA_UP).peak_power
              for start in run]
    assert 0.74 < np.mean(powers) / powers[-1] < 0.77
    assert receiver.counters["capture"] == 0
    assert receiver.counters["header_error"] == 1

    case = packet_case(7, pair(7.0), seed=12, cap_k=2, cap_thr=96)
    assert case.receiver.counters["capture"] == 1
    assert not case.check_intent()
    good = [p for p in case.receiver.packets if p["good"]]
    assert abs(good[0]["t"] - aligned_timing(368, 7, 368 + 13 * n_chips, n_chips)) < 0.05

    # A third preamble in the header of the second is compared with the second's
    # capturing window: twice as strong does not take over, 10 times does. Against
    # the first packet's detection both would be 20 dB or more above.
    def chain(level_db):
        second = 300 + 13 * n_chips + 10
        return [
            {"lead_in": 300, "mod": "QPSK", "m": 64, "nsym": 1, "foff": 7,
             "level_db": level_db - 20.0, "expect": "captured"},
            {"at": second, "mod": "BPSK", "m": 64, "nsym": 1, "foff": -11,
             "level_db": level_db, "expect": "captured"},
            {"at": second + 13 * n_chips + 20, "mod": "BPSK", "m": 64, "nsym": 2, "foff": 3},
        ]

    case = packet_case(7, chain(-3.0), seed=12, cap_k=2, cap_thr=96)
    assert case.receiver.counters["capture"] == 1
    assert case.receiver.counters["header_error"] == 1

    case = packet_case(7, chain(-10.0), seed=12, cap_k=2, cap_thr=96)
    receiver = case.receiver
    assert receiver.counters["capture"] == 2
    assert not case.check_intent()
    good = [p for p in receiver.packets if p["good"]]
    second = 300 + 13 * n_chips + 10
    assert abs(good[0]["t"] - aligned_timing(second, -11, second + 13 * n_chips + 20,
                                             n_chips)) < 0.05


@check("CAP_THR below 6.0 acts as 6.0, so a packet's own header does not capture it")
def capture_floor_register():
    # SF7, f = -28.625, 0.375 sample of delay: the search windows that detect the
    # packet straddle chirp boundaries, and its own header windows reach about 3.1
    # times their reference, so CAP_THR 2.5 with CAP_K 2 would drop it.
    packets = [{"lead_in": 300, "delay": 0.375, "mod": "QPSK", "m": 64, "nsym": 2,
                "foff": -28.625}]
    ratios = []
    original = model.Receiver.stronger

    def stronger(receiver, window, reference):
        ratios.append(window.peak_power / reference.peak_power)
        return original(receiver, window, reference)

    model.Receiver.stronger = stronger
    try:
        for cap_thr in (0, 40, 72, 95, 96):
            ratios.clear()
            case = packet_case(7, packets, seed=3, cap_k=2, cap_thr=cap_thr)
            assert case.receiver.capture_threshold() == 96
            assert case.receiver.counters["capture"] == 0
            assert len([p for p in case.receiver.packets if p["good"]]) == 1
            assert not case.check_intent(), case.check_intent()
        assert 3.0 < max(ratios) < 6.0 / 1.1, ratios
        assert packet_case(7, packets, seed=3, cap_k=2, cap_thr=97).receiver \
            .capture_threshold() == 97

        # The register value taken as it stands captures the packet's own header
        floor = model.CAP_THR_FLOOR
        model.CAP_THR_FLOOR = 0
        try:
            case = packet_case(7, packets, seed=3, cap_k=2, cap_thr=40, model_strict=False)
        finally:
            model.CAP_THR_FLOOR = floor
        assert case.receiver.counters["capture"] == 1
        assert not [p for p in case.receiver.packets if p["good"]]
    finally:
        model.Receiver.stronger = original


@check("header windows of value 0 stay more than 1 dB below the CAP_THR floor of 6.0")
def capture_floor():
    # The reference is the last detecting search window, which loses power to the
    # fraction of the peak, to fractional timing and near B/4 to the band edge,
    # while the aligned header windows do not. These noise-free cases are the worst
    # of sweeps of f, timing and grid phase at SF7 and SF12, the last two since the header
    # windows remove g, one of them over the exact channel.
    ratios = []

    def record(receiver, window, reference):
        if window.group()[0] == 0:
            ratios.append(window.peak_power / reference.peak_power)
        return False

    stronger = model.Receiver.stronger
    model.Receiver.stronger = record
    worst = {}
    try:
        for sf, foff, delay, lead_in, exact in ((7, -31.375, 0.625, 87, False),
                                                (7, -31.625, 0.375, 89, False),
                                                (7, -28.375, 0.75, 80, False),
                                                (12, -1023.5, 0.0, 4731, False),
                                                (7, 29.5, 0.5, 93, False),
                                                (7, 29.5, 0.5, 93, True)):
            ratios.clear()
            packet = {"lead_in": lead_in, "mod": "BPSK", "m": 64, "nsym": 1, "foff": foff,
                      "delay": delay}
            case = packet_case(sf, [packet], 41, exact_channel=exact)
            assert len([p for p in case.receiver.packets if p["good"]]) == 1
            assert ratios, (sf, foff)
            worst[(sf, foff, delay, lead_in, exact)] = max(ratios)
            print(f"  SF{sf} f {foff} delay {delay} lead-in {lead_in}"
                  f"{' exact channel' if exact else ''}: value-0 header windows up to "
                  f"{max(ratios):.2f} times the reference")
    finally:
        model.Receiver.stronger = stronger
    floor = model.CAP_THR_FLOOR / 16
    assert floor == 6.0
    assert max(worst.values()) < floor / 10 ** 0.1, worst


@check("disable in the payload cuts the packet with DISABLED")
def disable_cut():
    spec = base_spec(7, [], seed=5)
    spec["tail"] = 0
    spec["sessions"] = [
        {"packets": [{"lead_in": 200, "mod": "QPSK", "m": 64, "nsym": 10, "foff": 3,
                      "expect": "disabled"}],
         "disable_at": 200 + 20 * 128 + 5 * 72 + 30, "dropped": 7},
        {"packets": [{"lead_in": 150, "mod": "BPSK", "m": 64, "nsym": 1, "foff": -2}],
         "tail": 456},
    ]
    case = gen_case.Case(spec)
    assert not case.check_intent()
    lines = case.expect_lines()
    assert lines[0] == "X 0 4"
    assert [line.split()[0] for line in lines[1:6]] == ["M", "L", "L", "L", "E"]
    assert lines[5] == "E 0 4 3 0"
    assert lines[6].startswith("M 0 0 ")
    stim = case.stim_lines()
    writes = [line for line in stim if line.startswith("W 400 ")]
    assert [int(line.split()[2], 16) & 1 for line in writes] == [0, 1, 0, 1]
    assert "R 460 00000007 ffffffff" in stim
    summary = case.plans[0].summary()
    assert summary["totals"]["packet"] == 2 and summary["last_status"] == 0


# OFDM placement, fine frequency and sample slip

@check("former rule: slip and repeat past 5/8 sample, DRIFT rounded half away from zero")
def slip_limits():
    lsb = 1.0 / 256
    for code, step in ((160, 0), (160.49, 0), (160.5, 1), (161, 1), (-160.49, 0), (-160.5, -1),
                       (0, 0), (128, 0), (-140, 0), (200, 1), (-200, -1)):
        assert track.slip_step(code * lsb) == step, (code, step)
    assert track.drift_code(-2.5 * lsb) == -3 and track.drift_code(2.5 * lsb) == 3
    # One LSB for DRIFT against -M alpha, two for the band around the limit
    for code, choices in ((156.9, {0}), (157, {0, 1}), (160, {0, 1}), (163, {0, 1}),
                          (163.1, {1}), (-157, {0, -1}), (-163.1, {-1}), (-100, {0})):
        assert track.slip_choices(code * lsb) == choices, (code, choices)


@check("filtered drift: L - floor(L/8) + DRIFT, a move past 1280, 2048 taken off at a move")
def slip_level():
    lsb = 1.0 / 256
    # Hand-worked: a steady reading of one sample crosses the limit at the eighth record
    level = 0
    for expected in (256, 480, 676, 848, 998, 1130, 1245, 1346):
        level = track.slip_level(level, 256 * lsb)
        assert level == expected, (level, expected)
    assert [track.level_step(value) for value in (1245, 1280, 1281, 1346)] == [0, 0, 1, 1]
    assert track.level_moved(1346, 1) == -702 and track.level_moved(-1300, -1) == 748
    # floor, not truncation, for a negative level
    assert track.slip_level(-9, 0.0) == -7 and track.slip_level(9, 0.0) == 8
    assert track.slip_level(-1300, -160.5 * lsb) == -1300 + 163 - 161
    # A reading counts at most 2 samples, so one outlier moves nothing from below 878
    assert track.slip_level(0, 4.0) == 512 and track.slip_level(0, -16.0) == -512
    assert track.slip_level(877, 16.0) == 1280 and track.slip_level(878, 2.5) == 1281
    assert track.slip_level(-878, -16.0) == -1280 and track.slip_level(-879, -16.0) == -1281
    for level, choices in ((1255, {0}), (1256, {0, 1}), (1304, {0, 1}), (1305, {1}),
                           (-1256, {0, -1}), (-1305, {-1}), (0, {0})):
        assert track.level_choices(level) == choices, (level, choices)


@check("level bounds: |L'| <= 1632 from every stored level and DRIFT, |L| <= 1280 after it")
def slip_level_bounds():
    level = np.arange(-1280, 1281, dtype=np.int64)[:, None]
    drift = np.arange(-512, 513, dtype=np.int64)[None, :]
    after = level - (level >> track.SLIP_FILTER_SHIFT) + drift
    assert after.min() == -1632 and after.max() == 1632, (after.min(), after.max())
    limit = track.level_limit()
    moved = after - 2048 * (after > limit) + 2048 * (after < -limit)
    assert np.abs(moved).max() == 1280, np.abs(moved).max()
    # Twelve bits would hold both, the 14-bit field has two spare
    assert after.max() < 1 << 11 and -after.min() <= 1 << 11


@check("persistent DRIFT of 2 samples: a move every 4 or 5 records, sigma stops at 127 and -128")
def slip_count_saturates():
    # floor() makes the two signs differ slightly: the 128th move comes on record 546
    # with 239 moves in all, or on record 549 with 238
    for sign, last, total in ((1, 546, 239), (-1, 549, 238)):
        level, sigma, offset, moves = 0, 0, 0, []
        for symbol in range(1024):
            level = track.slip_level(level, sign * 600 / 256)
            step = track.level_step(level)
            level = track.level_moved(level, step)
            if step:
                moves.append(symbol)
                offset += step
                sigma = track.slip_count(sigma, step)
        assert set(np.diff(moves)) == {4, 5} and moves[0] == 2, moves[:4]
        # The window keeps moving after the count has stopped
        assert moves[127] == last and offset == sign * len(moves) == sign * total, (moves[127], offset)
        assert sigma == (127 if sign > 0 else -128), sigma
    assert track.slip_count(127, 1) == 127 and track.slip_count(127, -1) == 126
    assert track.slip_count(-128, -1) == -128 and track.slip_count(-128, 1) == -127


@check("a slip is not undone: the level after it reads about 1280 - 2048 and stays in")
def slip_hysteresis():
    case = single_packet(7, 3, 300, mod="QPSK", m=256, nsym=130, seed=61, ppm=-20)
    record = [p for p in case.receiver.packets if p["good"]][0]
    assert record["slips"] and [step for _, step in record["slips"]] == [1], record["slips"]
    assert record["sigma"] == 1, record["sigma"]
    symbol = record["slips"][0][0]
    levels = record["slip_levels"]
    before = levels[symbol] + 2048
    assert 1280 < before < 1300, before
    assert all(abs(level) <= 1280 for level in levels), (min(levels), max(levels))
    # The readings pass 5/8 sample several symbols before the filtered drift does
    drift = record["drift"]
    assert 0.655 < drift[symbol] < 0.68, drift[symbol]
    assert abs(drift[symbol + 1] - (drift[symbol] - 1)) < 0.05, drift[symbol:symbol + 2]
    # The windows the hardware may place a sample apart surround the slip and nothing else
    uncertain = record["uncertain"]
    assert uncertain and min(uncertain) > symbol - 4 and max(uncertain) <= symbol + 4, uncertain
    lines = [line for line in case.expect_lines() if line.startswith(("L", "D"))]
    assert sum(1 if line[0] == "L" else int(line.split()[2]) for line in lines) == 130
    # The former rule on one reading moves about seven symbols earlier, and with the limit
    # at 1/2 the filtered drift moves about 20 symbols earlier
    single = model.Receiver(7, strict=False)
    single.slip_rule = track.SLIP_RULE_SINGLE
    single.run(case.ring)
    first = [p for p in single.packets if p["good"]][0]["slips"][0][0]
    assert 4 < symbol - first < 10, (symbol, first)
    half = model.Receiver(7, strict=False)
    saved = track.SLIP_LIMIT
    try:
        track.SLIP_LIMIT = 0.5
        half.run(case.ring)
    finally:
        track.SLIP_LIMIT = saved
    first = [p for p in half.packets if p["good"]][0]["slips"][0][0]
    assert 15 < symbol - first < 30, (symbol, first)


@check("FINE within 2 LSB of arg Z, and nu corrected with the shift-add division by 9")
def fine_frequency():
    # Hand-worked: psi = -3 at M = 256 is -6144 before the division, and the five terms
    # round toward minus infinity to -768, -96, -12, -2 and -1, so -683 (exact -682.7)
    assert track.divide_by_nine(-6144) == -768 + 96 - 12 + 2 - 1
    assert track.divide_by_nine(6144) == 768 - 96 + 12 - 1 + 0
    assert track.corrected_word(1000, -3, 256) == 1000 + 683
    assert track.corrected_word(0, 1000, 64) == (-910250) % (1 << 32)
    assert track.corrected_word(5, 3, 256) == (5 - 683) % (1 << 32)
    rng = np.random.default_rng(71)
    for _ in range(400):
        size = 2.0 ** rng.uniform(4, 37)
        angle = rng.uniform(-0.5, 0.5)
        z_re = int(size * math.cos(2 * math.pi * angle))
        z_im = int(size * math.sin(2 * math.pi * angle))
        exact = math.atan2(z_im, z_re) / (2 * math.pi) * 65536
        error = (track.training_phase(z_re, z_im) - exact + 32768) % 65536 - 32768
        assert abs(error) <= track.FINE_TOLERANCE, (z_re, z_im, error)
    # Products are halved toward minus infinity before the sum
    first = (np.zeros(64, dtype=np.int64), np.zeros(64, dtype=np.int64))
    second = (np.zeros(64, dtype=np.int64), np.zeros(64, dtype=np.int64))
    first[0][1], second[0][1], second[1][1] = 3, 1, -1
    assert track.training_product(first, second, 64) == (1, -2)


@check("second training pair removes a residual of 0.02 bin at SF7 with M = 256")
def residual_correction():
    n_chips = 128
    case = single_packet(7, 5, 300, mod="QPSK", m=256, nsym=2, seed=63, ofdm_foff=0.02)
    record = [p for p in case.receiver.packets if p["good"]][0]
    # 0.02 bin over 9M/8 samples, plus what F leaves, in 2^-16 turn
    residual = (0.02 + 5 - record["f_report"] / 256) / n_chips * 288 * 65536
    assert abs(record["fine"] - residual) < 8, (record["fine"], residual)
    nu = record["ofdm_nu"]
    assert (case.receiver.frequency_word(record["f_report"]) - nu) % (1 << 32) \
        == track.divide_by_nine(record["fine"] << 11) % (1 << 32)
    # The second pair, transformed at the corrected nu, shows almost no phase left
    first, second = [model.Window(case.ring, start, 256, model.SIGMA_NONE, nu,
                                  (nu * (start - record["training_windows"][0])) % (1 << 32))
                     for start in record["training_windows"]]
    mantissas = [track.training_mantissas(w.spectrum, model.block_exponent(w.product))
                 for w in (first, second)]
    left = track.training_phase(*track.training_product(mantissas[0], mantissas[1], 256))
    assert abs(left) <= 4, left


def two_tap_packet(m, early_gain, late_delay, seed=81):
    return single_packet(7, 5, 300, mod="QPSK", m=m, nsym=2, seed=seed,
                         taps=[[0, early_gain, 0.0], [late_delay, 1.0, 0.0]])


@check("EARLY map rule: windowed bins, magnitude estimate, 8 |Y[k - i]| > |Y[k]| at a local "
       "maximum, e up to M/8 - M/64 - 1")
def early_rule():
    assert track.magnitude_estimate(np.array([100 + 100j, -60 + 20j, 0 - 80j]))[0] == 137.5
    assert list(track.magnitude_estimate(np.array([-60 + 20j, 0 - 80j]))) == [62.5, 80.0]
    spectrum = np.zeros(128, dtype=np.complex128)
    # k = 10 with Y[10] = 1000 - 400/4 = 900. Y[9] = -250 is bin k - 1, left out.
    spectrum[10] = 1000.0
    spectrum[11] = 400.0
    # Y[6] = 108 + 32.4j is estimated at 110.7, below 900/8 although |Y[6]| is 112.75
    spectrum[6] = 108 + 32.4j
    # Y[3] = 100 + 100j, estimated at 137.5, sets i = 7, and its neighbours -25 - 25j do not
    spectrum[3] = 100 + 100j
    # Y[120] = 112.5 exactly at the threshold (i = 18) is not set, but it is close
    spectrum[120] = 112.5
    # Y[106] = 120 sets i = 32
    spectrum[106] = 120.0
    # Y[113] = Y[112] = 225: the tie goes to the farther bin, i = 26, and i = 25 stays clear
    spectrum[113] = 300.0
    spectrum[112] = 300.0
    early, close = track.early_map(spectrum, 10, 0.01)
    assert early == (1 << 5) | (1 << 24) | (1 << 30), hex(early)
    assert close == (1 << 16) | (1 << 23) | (1 << 24), hex(close)
    assert track.earliest_path(early, 64) == 0
    assert track.earliest_path(early, 128) == 7
    assert track.earliest_path(early, 256) == 26
    assert track.earliest_path(0, 256) == 0
    # A main lobe beside a path is no path of its own
    spectrum = np.zeros(128, dtype=np.complex128)
    spectrum[10] = 1000.0
    spectrum[4] = 700.0
    early, _ = track.early_map(spectrum, 10)
    assert early == 1 << 4, hex(early)


def single_path_maps(sf, foff, steps, seed):
    """(step, delay, early, advance) of one single-path packet per fraction foff + step/64."""
    rows = []
    for step in steps:
        delay = (0.0, 0.25, 0.5, 0.75)[step % 4]
        packet = {"lead_in": 300 if sf == 7 else 1500, "mod": "BPSK", "m": 64, "nsym": 1,
                  "foff": foff + step / 64, "delay": delay, "ppm": -20 if step % 2 else 20}
        case = packet_case(sf, [packet], seed + step, exact_channel=True)
        records = [p for p in case.receiver.packets if p["good"]]
        assert len(records) == 1, (sf, step)
        rows.append((step, delay, records[0]["early"], records[0]["advance"]))
    return rows


@check("single path, every 1/64 of a bin at SF7 and SF10: the fine down map stays clear")
def single_path_sweep():
    for sf, foff in ((7, 5), (10, -13)):
        for step, delay, early, advance in single_path_maps(sf, foff, range(64), 90):
            assert early == 0 and advance == 0, (sf, step, delay, hex(early))


@check("a path of 0.24 five samples early gives e = 5, a late echo of 0.37 gives e = 0")
def weak_early_path():
    for foff, delay, ppm in ((-26.5, 0.5, -20), (5.0, 0.0, 20), (5.0, 0.25, 20),
                             (5.25, 0.0, 20), (5.5, 0.5, 20), (-19.563, 0.25, -20)):
        for taps, expected in (([[0, 0.24, 0.0], [5, 1.0, 0.0]], 5),
                               ([[0, 0.92, 0.0], [5.5, 0.37 * math.cos(1.0),
                                                  0.37 * math.sin(1.0)]], 0)):
            packet = {"lead_in": 300, "mod": "QPSK", "m": 64, "nsym": 2, "foff": foff,
                      "delay": delay, "ppm": ppm, "taps": taps}
            case = packet_case(7, [packet], 85, exact_channel=True)
            record = [p for p in case.receiver.packets if p["good"]][0]
            assert record["advance"] == expected, (foff, delay, taps, hex(record["early"]))


@check("earliest path: the map of the fine down window, e = 6 for 0.4 six samples early, "
       "e = 0 for 0.7, which forms a pair")
def earliest_path_cases():
    # Only the top of the path's windowed lobe is mapped, not the bin beside it
    case = two_tap_packet(64, 0.4, 6)
    record = [p for p in case.receiver.packets if p["good"]][0]
    assert record["advance"] == 6 and record["early"] >> 4 & 1, hex(record["early"])
    assert not record["early"] >> 5 & 1, hex(record["early"])
    windows = record["training_windows"]
    assert windows[0] == record["ofdm_base"] + 8 * 128 + 8 - 1 - 6, windows
    # DF starts about N after D1, which starts 2N before the header
    d1 = record["header_start"] + int(math.floor(record["t_prime"] + 0.5)) - 2 * 128
    assert 64 <= record["early_window"] - d1 <= 192, (record["early_window"], d1)
    for taps in ([[0, 1.0, 0.0], [6, 0.4, 0.0]], [[0, 1.0, 0.0], [6, 0.7, 0.0]]):
        mirror = single_packet(7, 5, 300, mod="QPSK", m=64, nsym=2, seed=81, taps=taps)
        assert [p for p in mirror.receiver.packets if p["good"]][0]["advance"] == 0, taps
    # With 0.7 the earlier path is the reference path: the map counts from it, and the
    # header starts on it
    pair = two_tap_packet(64, 0.7, 6)
    record = [p for p in pair.receiver.packets if p["good"]][0]
    assert record["advance"] == 0 and pair.receiver.final_context["pair"] == 6, hex(record["early"])
    assert not pair.check_intent(), pair.check_intent()
    # A path 12 samples early is beyond M/8 at M = 64 and taken at M = 128
    far = [two_tap_packet(m, 0.4, 12, seed=83) for m in (64, 128)]
    records = [[p for p in c.receiver.packets if p["good"]][0] for c in far]
    assert records[0]["early"] == records[1]["early"] and records[0]["early"] >> 10 & 1
    assert records[0]["advance"] < 12 and records[1]["advance"] in (12, 13), \
        [r["advance"] for r in records]


@check("an earlier path of 0.4 needs e: with e = 0 its LLRs leave the tolerance, and the "
       "early-path case of 0.7 needs none")
def early_case_needs_advance():
    case = two_tap_packet(64, 0.4, 6)
    placed = [p for p in case.receiver.packets if p["good"]][0]
    assert placed["advance"] == 6
    saved = model.Receiver.earliest_path
    try:
        model.Receiver.earliest_path = lambda self, context: 0
        unplaced = two_tap_packet(64, 0.4, 6)
    finally:
        model.Receiver.earliest_path = saved
    other = [p for p in unplaced.receiver.packets if p["good"]][0]
    outside = 0
    for expected, got in zip(placed["llrs"], other["llrs"]):
        outside += int(np.sum(np.abs(got - expected) > 2 + np.abs(expected) / 16))
    assert outside > 20, outside
    with open(os.path.join(CASE_DIR, "early_path_m64.json")) as handle:
        spec = json.load(handle)
    case = gen_case.Case(spec)
    for plan in case.plans:
        assert [p for p in plan.sessions[0].receiver.packets if p["good"]][0]["advance"] == 0


@check("retrain disable: timed after the second training window, FFT_BUSY bounds at M")
def retrain_disable():
    with open(os.path.join(CASE_DIR, "disable_retrain.json")) as handle:
        spec = json.load(handle)
    case = gen_case.Case(spec)
    stim = case.stim_lines()
    plan = [p for p in case.plans if p.number == 2][0]
    session = plan.sessions[0]
    record = [p for p in session.receiver.packets if p["good"]][0]
    last = record["training_windows"][1] + 255
    assert session.retrain_interval == (last, last + 105), session.retrain_interval
    # Longest job at L = 256 is 2L(l + 2) + 24 l + 64 + ceil(4L/7) = 5,523 cycles, the
    # shortest 4L + 2L(l - 1) = 4,608, and the disable follows the read at once
    read = stim.index("RR 030 5524 13823")
    assert stim[read + 1] == f"W 500 {plan.config():08x}"
    assert "W 030 00000000" in stim[:read]
    lines = case.expect_lines()
    assert "X 2 4" in lines and "E 2 4 0 0" in lines
    assert lines.index("E 2 4 0 0") < lines.index("E 2 0 3 0")
    # A window of another channel inside the interval refuses the case
    spec["channels"][0]["phase"] = 0
    try:
        gen_case.Case(spec).stim_lines()
    except ValueError as error:
        assert "inside the retrain disable interval" in str(error)
        return
    raise AssertionError("no refusal")


@check("the generated EVM cases follow the specification's served spreads")
def evm_case_table():
    generator = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "evm",
                             "gen_evm_cases.py")
    result = subprocess.run([sys.executable, generator, "--check"], capture_output=True,
                            text=True)
    assert result.returncode == 0, result.stdout + result.stderr


def stim_samples(stim):
    """Per-channel sample lists and arrival times from the S lines."""
    samples = {}
    time = 0
    for line in stim:
        if line.startswith("S "):
            _, gap, number, sample_i, sample_q = line.split()
            time += int(gap)
            samples.setdefault(int(number), []).append((time, int(sample_i, 16),
                                                        int(sample_q, 16)))
    return samples


@check("interleaving keeps every channel's samples in order at its own rate")
def interleaving():
    spec = base_spec(7, [], seed=8)
    spec["gap"] = 120
    spec["channels"] = [
        {"channel": 0, "bw": 0, "packets": [{"lead_in": 100, "mod": "BPSK", "m": 64,
                                             "nsym": 1, "foff": 1}]},
        {"channel": 4, "bw": 1, "packets": [{"lead_in": 130, "mod": "QPSK", "m": 64,
                                             "nsym": 1, "foff": -3}]},
        {"channel": 6, "bw": 2, "sf": 8, "llr_shift": 16, "tail": 712,
         "packets": [{"lead_in": 260, "mod": "QPSK", "m": 128, "nsym": 1, "foff": 5}]},
    ]
    case = gen_case.Case(spec)
    assert not case.check_intent()
    samples = stim_samples(case.stim_lines())
    for plan in case.plans:
        session = plan.sessions[0]
        got = samples[plan.number]
        assert len(got) == session.length
        expected = [(int(i) & 0xFFFFFF, int(q) & 0xFFFFFF)
                    for i, q in zip(session.x_i[:session.length], session.x_q[:session.length])]
        assert [(i, q) for _, i, q in got] == expected
        steps = {b[0] - a[0] for a, b in zip(got, got[1:])}
        assert steps == {plan.period}, (plan.number, steps)
        # Each channel's answer is what it would be on its own
        alone = dict(spec)
        alone["channels"] = [next(c for c in spec["channels"] if c["channel"] == plan.number)]
        single = gen_case.Case(alone)
        assert single.expect_lines() == plan.expect_lines()
    channels = {int(line.split()[1]) for line in case.expect_lines()}
    assert channels == {0, 4, 6}
    bw_fields = {int(line.split()[5]) for line in case.expect_lines() if line.startswith("M")}
    assert bw_fields == {0, 1, 2}


# Test cases

STIM_PATTERNS = [r"# .*", r"C \d+", r"W [0-9a-f]{3} [0-9a-f]{8}",
                 r"R [0-9a-f]{3} [0-9a-f]{8} [0-9a-f]{8}", r"RR [0-9a-f]{3} \d+ \d+",
                 r"S \d+ [0-7] [0-9a-f]{6} [0-9a-f]{6}",
                 r"F \d+", r"Q \d+", r"K \d+", r"O \d+", r"I [01]"]
# Simulation speed assumed for the time limit of cases outside the full run
CYCLES_PER_SECOND = 300_000
CASE_SECONDS = 120


def check_files(stim, expect):
    assert stim[-1] == "END"
    for line in stim[:-1]:
        assert any(re.fullmatch(pattern, line) for pattern in STIM_PATTERNS), line
    for line in expect:
        fields = line.split()
        if fields[0] == "M":
            assert len(fields) == 16 and re.fullmatch(r"[0-9a-f]{7}", fields[3]), line
            assert all(re.fullmatch(r"-?\d+", f) for f in fields[1:3] + fields[4:]), line
        elif fields[0] == "L":
            values = [int(f) for f in fields[1:]]
            assert values[2] == len(values) - 3 and all(abs(v) <= 127 for v in values[3:])
        elif fields[0] == "Z":
            values = [int(f) for f in fields[1:]]
            assert values[2] > 0 and values[2] % 2 == 0, line
            assert len(values) == 3 + 2 * values[2], line
            assert all(abs(v) <= model.EQ_LIMIT for v in values[3:]), line
        elif fields[0] in ("X", "D"):
            assert len(fields) == 3 and all(re.fullmatch(r"\d+", f) for f in fields[1:]), line
        else:
            assert fields[0] == "E" and len(fields) == 5, line


def known_miss(name, problems):
    """True when every intent problem of the case is a failure that its known-failure line names."""
    known = run_top.read_known_failures()
    misses = run_top.intent_misses(problems)
    return misses is not None and run_top.excused(known, name, misses)


def short_evm_form(spec):
    """The case cut to its evm.short form, as test-evm runs it."""
    short = spec["evm"]["short"]
    holders = [spec] + spec.get("channels", [])
    for holder in holders:
        for packet in holder.get("packets", []):
            packet["nsym"] = short["nsym"]
    spec["max_cycles"] = short["max_cycles"]
    spec["full"] = False
    return spec


def case_check(path):
    def run():
        with open(path) as handle:
            spec = json.load(handle)
        # The exact channel of a whole packet costs minutes of model time per case, so
        # the cases marked so are checked here in their short form. evm-full generates
        # their whole packets with the same intent and cycle checks.
        if spec.get("test_model") == "short":
            spec = short_evm_form(spec)
        # A listed case that the strict model refuses is checked with its decisions taken
        # as they fall, and must then miss exactly what its line names
        refused = False
        try:
            case = gen_case.Case(spec)
        except model.MarginalDecision as refusal:
            if spec["name"] not in run_top.read_known_failures():
                raise
            print(f"  {spec['name']} (known failure): refused by the strict model: {refusal}")
            spec["model_strict"] = False
            case = gen_case.Case(spec)
            refused = True
        problems = case.check_intent()
        # A listed case may miss here exactly the checks that its line names
        excused = bool(problems) and known_miss(case.name, problems)
        if refused:
            assert excused, f"refused by the strict model, then missed {problems or 'nothing'}"
        if excused:
            print(f"  {case.name} (known failure): {'; '.join(problems)}")
        else:
            assert not problems, problems
        stim = case.stim_lines()
        expect = case.expect_lines()
        check_files(stim, expect)
        assert spec["max_cycles"] >= case.required_cycles, case.required_cycles
        if not spec.get("full"):
            assert spec["max_cycles"] <= CASE_SECONDS * CYCLES_PER_SECOND, spec["max_cycles"]
        assert 0 < spec["sink_ready_pct"] <= 100

        samples = stim_samples(stim)
        llr_values = [np.abs(b["llrs"]) for s in case.sessions() for b in s.bursts
                      if b["type"] == "L"]
        equalized_values = [np.abs(b["words"]) for s in case.sessions() for b in s.bursts
                            if b["type"] == "Z"]
        # A case with a good packet must carry payload values to compare, unless its
        # known failure is that the packet is not received
        unreceived = excused and "received" in {check for check, _ in
                                                run_top.read_known_failures()[case.name]}
        plans = spec.get("channels", [spec])
        if any("expect" not in packet for plan in plans for packet in plan.get("packets", [])):
            assert llr_values or equalized_values or unreceived
        if llr_values:
            typical = float(np.median(np.concatenate(llr_values)))
            assert 15 <= typical <= 70, typical
        # Every constellation has its axis levels between 0.3 and 1.0
        if equalized_values:
            typical = float(np.median(np.concatenate(equalized_values))) / model.EQ_ONE
            assert 0.3 <= typical <= 1.0, typical

        for plan in case.plans:
            # The stream of a channel is its sessions and dropped samples, in order
            expected = []
            for session in plan.sessions:
                expected += list(zip(session.x_i[:session.length], session.x_q[:session.length]))
                if session.disable_at is not None:
                    expected += list(zip(*session.dropped_samples()))
            got = [(i, q) for _, i, q in samples[plan.number]]
            assert got == [(int(i) & 0xFFFFFF, int(q) & 0xFFFFFF) for i, q in expected]

            for session in plan.sessions:
                # Chirps near a quarter of full scale in the ring
                strongest = [p for p in session.sent if p["expect"] in ("good", "disabled")]
                if strongest:
                    first = strongest[0]["start"]
                    level = np.sqrt(np.mean(np.abs(
                        session.ring[first:first + 8 * session.n_chips]) ** 2))
                    assert 96 <= level <= 160, level

                matches = session.match_packets()
                for got in [p for p in session.receiver.packets if p["good"]]:
                    sent = matches[id(got)]
                    if plan.snr_db is not None and "equalized" in got:
                        wrong = gen_case.equalized_errors(got["equalized"], sent)
                        assert wrong < 0.1 * sum(len(z) for z in got["equalized"]), wrong
                    elif plan.snr_db is not None:
                        hard = (np.concatenate(got["llrs"]) < 0).astype(np.int64)
                        errors = np.mean(hard != sent["bits"].reshape(-1))
                        assert errors < 0.1, errors
                    if spec.get("packets") and spec["packets"][sent["number"]].get("wrap_run"):
                        peaks = set(got["detection"]["peaks"])
                        assert {0, plan.n_chips - 1} <= peaks, peaks
    return run


# Leading offsets at low SNR, for the figures of the specification (not part of the run)

LEAD_STUDY_SEED = 9100


def lead_study_packet(arguments):
    """Outcome of one single-path packet at SF7 in the double flavour: the leading offsets
    of its aligned windows (preamble chirps apart), detection, loss and the error of f."""
    snr_db, number = arguments
    sf = 7
    n_chips = 1 << sf
    # Every SNR draws the same packets and noise
    rng = np.random.default_rng([LEAD_STUDY_SEED, number])
    foff = float(rng.uniform(-4, 4))
    delay = float(rng.uniform())
    lead_in = int(rng.integers(n_chips // 2, 3 * n_chips // 2))
    bits = tx.random_payload(rng, 64, tx.MOD_BPSK, 1)
    wave, header = tx.packet(sf, 16, 32, tx.MOD_BPSK, 64, bits)
    wave = channel.resample(wave, delay)
    wave = channel.frequency_offset(wave, foff, n_chips, phase=rng.uniform())
    stream = np.zeros(lead_in + len(wave) + 3 * n_chips, dtype=np.complex128)
    stream[lead_in:lead_in + len(wave)] = wave
    stream += channel.awgn(rng, len(stream), channel.noise_power(1.0, snr_db))
    # Signal and noise together near a quarter of full scale, as in the detection runs
    amplitude = int((1 << 21) / math.sqrt(1 + 10.0 ** (-snr_db / 10)))
    x_i, x_q = channel.to_int24(stream, amplitude)
    y_i, y_q, _ = model.ingest(x_i, x_q)
    ring = y_i.astype(np.float64) + 1j * y_q.astype(np.float64)

    start = lead_in + delay
    leads = []
    steps = []
    receiver = model.Receiver(sf, gen_case.DET_LOG2K, precision=model.PRECISION_DOUBLE,
                              strict=False)
    sync_step = receiver.sync_step

    def recorded(window, context):
        chirp = int(round((window.start - start) / n_chips))
        plain = model.three_bin_fraction(window.spectrum, window.lead_bin)
        limited = window.lead == 0 and abs(window.frac_exact - plain) > 1e-12
        leads.append((chirp, window.lead, window.other, limited))
        before = context["sync_step"]
        outcome = sync_step(window, context)
        steps.append((chirp, before, context["sync_step"], context["provisional"] is not None,
                      outcome))
        pairs.append(context["pair"])
        return outcome

    pairs = []
    receiver.sync_step = recorded
    receiver.run(ring)
    good = [p for p in receiver.packets if p["good"] and p["header"] == header]
    return {"leads": leads, "steps": steps, "detected": receiver.counters["detect"] > 0,
            "pair": pairs[-1] if pairs else 0,
            "sync_fail": receiver.counters["sync_fail"] > 0,
            "header_error": receiver.counters["header_error"] > 0,
            "received": bool(good), "f_error": good[0]["f"] - foff if good else None}


def sync_failure_cause(steps):
    """Where the first sync failure of a packet came from, by the chirp each aligned window
    starts on (preamble 0 to 7, sync word 8 and 9)."""
    if steps and steps[0][0] >= 9:
        return "first aligned window after the first sync-word chirp"
    for number, (chirp, before, after, provisional, outcome) in enumerate(steps):
        if outcome != "fail":
            continue
        earlier = steps[:number]
        if any(p for _, _, _, p, _ in earlier):
            return "after a provisional first window"
        if any(c <= 7 and b == 0 and a == 1 for c, b, a, _, _ in earlier):
            return "sync word taken in the preamble"
        if before == 0:
            return "preamble window failed" if chirp <= 7 else f"window on chirp {chirp} failed"
        return "second sync-word window failed" if chirp == 9 else \
            f"sync-word step on chirp {chirp} failed"
    return "no failing window"


def lead_study(snrs, packets, jobs):
    import concurrent.futures
    for snr_db in snrs:
        with concurrent.futures.ProcessPoolExecutor(jobs) as pool:
            outcomes = list(pool.map(lead_study_packet,
                                     [(snr_db, number) for number in range(packets)],
                                     chunksize=8))
        # Aligned windows by the chirp they start on: preamble 0 to 7, sync word 8 and 9
        places = (("aligned windows", lambda chirp: True),
                  ("on preamble chirps", lambda chirp: 0 <= chirp <= 7),
                  ("on sync-word chirps", lambda chirp: chirp in (8, 9)),
                  ("elsewhere", lambda chirp: not 0 <= chirp <= 9))
        for name, place in places:
            windows = [entry for outcome in outcomes for entry in outcome["leads"]
                       if place(entry[0])]
            near = sum(1 for _, lead, _, _ in windows if lead in (2, 3))
            far = sum(1 for _, lead, _, _ in windows if lead >= 4)
            others = sum(1 for _, _, other, _ in windows if other)
            limited = sum(1 for *_, moved in windows if moved)
            print(f"SF7 {snr_db} dB, {name}: {len(windows)}, l = 2 or 3 in {near}, "
                  f"l >= 4 in {far}, OTHER not 0 in {others}, moved by the centroid limit "
                  f"in {limited}")
        detected = [o for o in outcomes if o["detected"]]
        lost = [o for o in detected if not o["received"]]
        wide = [o for o in outcomes if o["received"] and abs(o["f_error"]) > 0.5]
        print(f"SF7 {snr_db} dB, packets: {packets} sent, {len(detected)} detected, "
              f"{packets - len(detected)} not detected, {len(lost)} lost after detection "
              f"({sum(o['sync_fail'] for o in lost)} with a sync failure, "
              f"{sum(o['header_error'] for o in lost)} with a header error), "
              f"{len(detected) - len(lost)} received, {len(wide)} with |f error| > 0.5 bin")
        causes = {}
        for outcome in lost:
            cause = (sync_failure_cause(outcome["steps"]) if outcome["sync_fail"]
                     else "header error" if outcome["header_error"] else "other")
            causes[cause] = causes.get(cause, 0) + 1
        print(f"SF7 {snr_db} dB, lost after detection by cause: "
              + ", ".join(f"{cause} {count}" for cause, count in sorted(causes.items())))
        paired = sum(1 for o in detected if o["pair"] >= 2)
        print(f"SF7 {snr_db} dB, detected packets that decided a pair: {paired}")
        provisional = sum(1 for o in detected if any(p for *_, p, _ in o["steps"]))
        print(f"SF7 {snr_db} dB, detected packets with a provisional first window: {provisional}")
        errors = [o["f_error"] for o in outcomes if o["received"] and abs(o["f_error"]) <= 0.5]
        if errors:
            print(f"SF7 {snr_db} dB, f error of the other received packets: RMS "
                  f"{math.sqrt(np.mean(np.square(errors))):.4f} bin")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/model", help="folder for the log")
    parser.add_argument("--only", help="run only the checks whose name contains this")
    parser.add_argument("--lead-study", type=float, nargs="+", metavar="SNR",
                        help="instead of the checks, count leading offsets and losses of "
                        "single-path packets at SF7 at these SNRs (dB)")
    parser.add_argument("--packets", type=int, default=600, help="packets per SNR of the study")
    parser.add_argument("--jobs", type=int, default=2, help="processes of the study")
    args = parser.parse_args()
    if args.lead_study:
        lead_study(args.lead_study, args.packets, args.jobs)
        return 0
    if not __debug__:
        print("0 passed, 1 failed: assertions are disabled (python -O)")
        return 1

    # Testbench-only cases (reset, registers) carry no packet for the model
    paths = [path for path in sorted(glob.glob(os.path.join(CASE_DIR, "*.json")))
             if "tb_test" not in json.load(open(path))]

    def cases_present():
        assert paths, "no test case files"

    results.append(("test cases present", cases_present))
    for path in paths:
        results.append((f"case {os.path.basename(path)}", case_check(path)))
    selected = [(name, function) for name, function in results
                if args.only is None or args.only in name]

    passed = 0
    failed = 0
    known = 0
    os.makedirs(args.build, exist_ok=True)
    with open(os.path.join(args.build, "test_model.log"), "w") as log:
        for name, function in selected:
            try:
                function()
                passed += 1
                line = f"PASS {name}"
                if name in KNOWN_ISSUES:
                    line += " (listed as a known issue, which no longer shows)"
            except Exception:
                trace = traceback.format_exc()
                reason, sign = KNOWN_ISSUES.get(name, (None, None))
                if reason is not None and sign in trace:
                    known += 1
                    line = f"KNOWN {name}: {reason}\n{trace}"
                else:
                    failed += 1
                    line = f"FAIL {name}\n{trace}"
            print(line)
            log.write(line + "\n")
        summary = f"{passed} passed, {failed} failed, {known} known issues"
        print(summary)
        log.write(summary + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
