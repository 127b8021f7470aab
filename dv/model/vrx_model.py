"""Valetudinary-RX reference receiver: exact ingest, float64 receive algorithm."""

import itertools
import math

import numpy as np

import vrx_track as track
import vrx_tx as tx

INDEX_MOD = 3 << 30
PHASE_MOD = 1 << 32
# A number here replaces the back-off of M/64 samples, for a study
PREFIX_BACKOFF = None
MARGIN = 0.01
CAPTURE_MARGIN = 0.1
# CAP_THR values below 6.0 (Q8.4) act as 6.0
CAP_THR_FLOOR = 96
# An aligned window may peak this many bins from r and still be preamble, and a sync-word
# window this many from s + r, because a second path can move the peak of a chirp and of
# the last preamble window apart by up to three bins.
PREAMBLE_SLACK = 3
SYNC_SLACK = 3
# The first aligned window after a detection or capture is preamble with its Q up to this
# many bins above r, because U may have followed an echo in the search windows
FIRST_WINDOW_REACH = 31

# Fractional peaks in 2^-10 bin, offsets in 2^-11 internally and 2^-8 in the report
FRAC_BITS = 10
SOLUTION_BITS = 11
REPORT_BITS = 8
FRAC_LIMIT = 1 << (FRAC_BITS - 1)
# The fraction of a window without a pair stays within 1/8 bin of the centroid of the seven
# windowed bins around its peak
CENTROID_REACH = 3
CENTROID_LIMIT_CODE = 1 << (FRAC_BITS - 3)
CENTROID_LIMIT = CENTROID_LIMIT_CODE / float(1 << FRAC_BITS)
# The hardware forms g from its own 2^-10 bin codes, which may sit one LSB from the model's
# where a FRAC code lay near its rounding, so g within this of a half of 2^-8 may round
# the other way
HEADER_OFFSET_MARGIN = 2.0 ** -10
# A bad header whose close symbols allow more words than this is refused
HEADER_CHOICE_LIMIT = 4096
FLOOR_MAX_SF = 10
# A rounding or comparison closer than this to its boundary may go either way in the hardware
FINE_MARGIN = 2.0 ** -8
# Alternative decisions may move F or T by this much before the case is refused
SPREAD_LIMIT = 2.0 ** -8

PRECISION_HARDWARE = "hardware"
PRECISION_DOUBLE = "double"


def prefix_backoff(m):
    """Back-off b, the samples by which an OFDM window starts ahead of the earliest path."""
    return m // 64 if PREFIX_BACKOFF is None else PREFIX_BACKOFF


STATE_IDLE = 0
STATE_SEARCH = 1
STATE_ALIGN = 2
STATE_SYNC = 3
STATE_DOWN = 4
STATE_HEADER = 5
STATE_TRAINING = 6
STATE_PAYLOAD = 7

STATUS_OK = 0
STATUS_OVERRUN = 2
STATUS_DISABLED = 4

SIGMA_UP = -1
SIGMA_DOWN = 1
SIGMA_NONE = 0


class MarginalDecision(Exception):
    """A receiver decision sits too close to its threshold to predict the hardware."""


# Sample ingest

NCO_QUARTER = [int(math.floor(32767 * math.sin(2 * math.pi * m / 1024) + 0.5)) for m in range(257)]


def nco_sin(index):
    index = np.asarray(index, dtype=np.int64) & 1023
    quadrant = index >> 8
    offset = index & 255
    table = np.array(NCO_QUARTER, dtype=np.int64)
    rising = np.where((quadrant & 1) == 0, table[offset], table[256 - offset])
    return np.where(quadrant >= 2, -rising, rising)


def nco_cos(index):
    return nco_sin(np.asarray(index, dtype=np.int64) + 256)


def ingest(x_i, x_q, nco_freq=0, gain=256):
    """Ring samples y_I, y_Q and the per-sample saturation flags of one channel."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    n = np.arange(len(x_i), dtype=np.int64)
    phase = (n * (nco_freq % PHASE_MOD)) % PHASE_MOD
    index = phase >> 22
    cos = nco_cos(index)
    sin = nco_sin(index)

    r_i = (x_i * cos + x_q * sin + (1 << 14)) >> 15
    r_q = (x_q * cos - x_i * sin + (1 << 14)) >> 15

    g_i = (r_i * gain + (1 << 21)) >> 22
    g_q = (r_q * gain + (1 << 21)) >> 22
    y_i = np.clip(g_i, -512, 511)
    y_q = np.clip(g_q, -512, 511)
    saturated = (y_i != g_i) | (y_q != g_q)
    return y_i, y_q, saturated


# FFT jobs

def generator(length, sigma, nu=0, phi0=0):
    """Exact generator phasors of one window, from the 32-bit phase word."""
    log_length = length.bit_length() - 1
    n = np.arange(length, dtype=np.int64)
    chirp = n * n * (1 << (31 - log_length)) - n * (1 << 31)
    word = (sigma * chirp + (nu % PHASE_MOD) * n + phi0) % PHASE_MOD
    return np.exp(2j * np.pi * word.astype(np.float64) / PHASE_MOD)


def block_exponent(product):
    """Predicted exponent e of the conditional block floating point transform.

    The stages are run in float without rounding. When a scaling decision sits
    within 1% of 2^13 we return one more, because every use of e here is an
    error bound that grows with e.
    """
    length = len(product)
    log_length = length.bit_length() - 1
    scale = 16.0
    exponent = 0
    marginal = False
    threshold = float(1 << 13)
    stage = scale * np.fft.fft(product.reshape(2, length // 2), axis=0)
    largest = max(np.abs(stage.real).max(), np.abs(stage.imag).max())
    for s in range(2, log_length + 1):
        if abs(largest - threshold) < MARGIN * threshold:
            marginal = True
        if largest >= threshold:
            scale /= 2
            exponent += 1
        stage = scale * np.fft.fft(product.reshape(1 << s, length >> s), axis=0)
        largest = max(np.abs(stage.real).max(), np.abs(stage.imag).max())
    return exponent + (1 if marginal else 0)


def fft_error_rms(length, exponent):
    """Allowed RMS error per bin of the hardware transform, in ring units."""
    log_length = length.bit_length() - 1
    lsb = 2.0 ** (exponent - 4)
    return math.sqrt(log_length) * (1 + 2.0 ** ((log_length - 1 - exponent) / 2)) * lsb


def three_bin_fraction(spectrum, peak):
    """Complex-ratio estimate around the peak with the 13/4 correction, clamped to [-1/2, 1/2]."""
    length = len(spectrum)
    log_length = length.bit_length() - 1
    left = spectrum[(peak - 1) % length]
    right = spectrum[(peak + 1) % length]
    numerator = left - right
    denominator = 2 * spectrum[peak] - left - right
    power = denominator.real ** 2 + denominator.imag ** 2
    if power == 0:
        return 0.0
    ratio = (numerator * np.conj(denominator)).real / power
    value = ratio + 13 * ratio * 2.0 ** -(2 * log_length + 2)
    return min(max(value, -0.5), 0.5)


def fraction_code(fraction):
    return min(max(int(math.floor(fraction * (1 << FRAC_BITS) + 0.5)), -FRAC_LIMIT), FRAC_LIMIT)


def power_centroid(magnitude, peak):
    """Numerator and denominator of C = sum i V[k+i]^2 / sum V[k+i]^2 over i = -3 to 3."""
    length = len(magnitude)
    offsets = range(-CENTROID_REACH, CENTROID_REACH + 1)
    squares = [float(magnitude[(peak + i) % length]) ** 2 for i in offsets]
    return sum(i * square for i, square in zip(offsets, squares)), sum(squares)


def centroid_code(numerator, denominator):
    """C in 2^-10 bin, rounded toward minus infinity."""
    return int(math.floor(numerator * (1 << FRAC_BITS) / denominator))


def centroid_limited(pair):
    return pair in (track.PAIR_UNDECIDED, track.PAIR_NONE) \
        or not track.PATH_FIRST <= pair <= track.PATH_LAST


class Window:
    """One transform, its peak, OTHER, and FRAC as the record carries it: the leading
    offset l u plus the fractional estimate on the leading bin, limited by the power
    centroid when l = 0 and PAIR is 0 or 1. Search windows (leading False) keep l = 0.

    pair is the job's PAIR, and pair_choices every PAIR that the hardware may hold
    instead, for the strict checks."""

    def __init__(self, ring, start, length, sigma, nu=0, phi0=0, leading=True, pair=0,
                 pair_choices=None):
        self.start = start
        self.length = length
        self.sigma = sigma
        self.product = ring[start:start + length] * generator(length, sigma, nu, phi0)
        self.spectrum = np.fft.fft(self.product)
        self.power = np.abs(self.spectrum) ** 2
        self.peak = int(np.argmax(self.power))
        self.peak_power = float(self.power[self.peak])
        self.total = float(self.power.sum())
        self.leading = leading
        self.direction = {SIGMA_UP: 1, SIGMA_DOWN: -1}.get(sigma, 0) if leading else 0
        self.pair = pair
        self.pair_choices = {pair} if pair_choices is None else set(pair_choices) | {pair}
        self.magnitude = track.path_magnitudes(self.spectrum)
        self.other, self.other_choices = self.other_path(self.peak)
        self.lead, self.lead_choices = self.leading_offset(self.peak)
        self.lead_bin = (self.peak + self.lead * self.direction) % length
        self.frac_exact, self.frac_code = self.leading_frac(self.lead, self.peak)
        self.fine_checked = False

    def other_path(self, peak):
        """OTHER of the window if its peak were at bin peak, and the values a margin allows."""
        if not self.direction:
            return 0, {0}
        return track.other_path(self.magnitude, self.power, peak, self.direction, MARGIN)

    def pair_leads(self, peak, pair):
        """l with the peak at bin peak and the job's PAIR pair, and the values a margin
        allows."""
        if not self.direction:
            return 0, {0}
        other, others = self.other_path(peak)
        return track.leading_offset(self.magnitude, peak, self.direction, pair,
                                    [other] + sorted(others - {other}), MARGIN)

    def leading_offset(self, peak):
        """l of the window if its peak were at bin peak, and every l that a margin or
        another PAIR allows."""
        lead, choices = self.pair_leads(peak, self.pair)
        for pair in self.pair_choices - {self.pair}:
            choices |= self.pair_leads(peak, pair)[1]
        return lead, choices

    def leading_frac(self, lead, peak, pair=None):
        """FRAC of peak bin peak with leading offset lead, exact and as the 2^-10 bin code."""
        pair = self.pair if pair is None else pair
        fraction = three_bin_fraction(self.spectrum, (peak + lead * self.direction)
                                      % self.length)
        code = fraction_code(fraction)
        if self.direction and lead == 0 and centroid_limited(pair):
            numerator, denominator = power_centroid(self.magnitude, peak)
            if denominator > 0:
                centre = numerator / denominator
                fraction = min(max(fraction, centre - CENTROID_LIMIT), centre + CENTROID_LIMIT)
                centre = centroid_code(numerator, denominator)
                code = min(max(code, centre - CENTROID_LIMIT_CODE), centre + CENTROID_LIMIT_CODE)
        return (lead * self.direction + fraction,
                (lead * self.direction << FRAC_BITS) + code)

    def fine_values(self, peak):
        """(leading bin, BIN + FRAC in the double flavour) of every l and PAIR that the
        hardware may take with its peak at bin peak."""
        values = set()
        for pair in self.pair_choices:
            for lead in self.pair_leads(peak, pair)[1]:
                exact, _ = self.leading_frac(lead, peak, pair)
                values.add(((peak + lead * self.direction) % self.length, peak + exact))
        return values

    def close_peaks(self):
        """Bins within 1% of the peak power, any of which the hardware may take as k."""
        return [int(k) for k in np.nonzero(self.power >= (1 - MARGIN) * self.peak_power)[0]]

    @property
    def end(self):
        return self.start + self.length

    def par_ratio(self):
        return self.length * self.peak_power / self.total if self.total > 0 else 0.0

    def check_peak(self, label, what):
        """Fail when a bin with another outcome comes within 1% of the peak power."""
        if self.peak_power <= 0:
            raise MarginalDecision(f"{what}: empty window at {self.start}")
        close = np.nonzero(self.power >= (1 - MARGIN) * self.peak_power)[0]
        chosen = label(self.peak)
        for k in close:
            if label(int(k)) != chosen:
                raise MarginalDecision(
                    f"{what}: bins {self.peak} and {int(k)} tie within 1% at {self.start}")

    def check_fine_peak(self, what):
        """Fail when a bin within 1% of the peak power, a leading offset or a PAIR within
        the margin would lead more than one bin away, or would move the fractional peak
        from the same leading bin.

        Leading bins next to each other may swap, because such ties come from a path half
        way between them, whose fractional peak is the same either way.
        """
        if self.fine_checked:
            return
        if self.peak_power <= 0:
            raise MarginalDecision(f"{what}: empty window at {self.start}")
        nominal = self.peak + self.frac_exact
        for peak in self.close_peaks():
            for lead_bin, value in self.fine_values(peak):
                if abs(signed_mod(lead_bin - self.lead_bin, self.length)) > 1:
                    raise MarginalDecision(
                        f"{what}: leading bin {lead_bin} against {self.lead_bin} within the "
                        f"margin at {self.start} (peak {peak}, leading offsets "
                        f"{sorted(self.lead_choices)}, PAIR {sorted(self.pair_choices)})")
                if lead_bin == self.lead_bin and abs(signed_mod(value - nominal, self.length)) \
                        > SPREAD_LIMIT:
                    raise MarginalDecision(
                        f"{what}: fractional peak {value % self.length:.4f} against "
                        f"{nominal % self.length:.4f} within the margin at {self.start}")
        self.fine_checked = True

    def group(self):
        """GROUP of a header window and the values it may take within the 1% margin and
        with every PAIR that the hardware may hold."""
        if not hasattr(self, "group_choices"):
            self.group_value, self.group_choices = header_group(self.power, MARGIN, self.pair)
            for pair in self.pair_choices - {self.pair}:
                self.group_choices |= header_group(self.power, MARGIN, pair)[1]
        return self.group_value, self.group_choices

    def error_bounds(self):
        exponent = block_exponent(self.product)
        rms = fft_error_rms(self.length, exponent)
        return rms, math.sqrt(self.length) * rms


def signed_mod(value, modulus):
    return ((value + modulus // 2) % modulus) - modulus // 2


def average_peak(first, fine_peaks, n_chips, log2_count=None):
    """U = b0 + (sum d_i) / K modulo N, each d_i the fractional peak less b0 reduced into
    [-N/2, N/2), so that a run across bin 0 averages correctly. With log2_count the
    mean of the 2^-10 bin offsets is rounded half up to 2^-10 as in the hardware, without
    it the mean is exact."""
    offsets = [signed_mod(peak - first, n_chips) for peak in fine_peaks]
    if log2_count is None:
        return (first + sum(offsets) / len(offsets)) % n_chips
    total = sum(int(round(offset * (1 << FRAC_BITS))) for offset in offsets)
    rounded = (total + ((1 << log2_count) >> 1)) >> log2_count
    return (first + rounded / float(1 << FRAC_BITS)) % n_chips


def header_group(power, margin=0.0, pair=0):
    """GROUP of a header window and every v whose sum lies within a relative margin of the
    largest. Without a pair (PAIR 0, 1, 29 to 31) the sum is S_v = P[4v-2] + ... + P[4v+2].
    With PAIR D from 2 to 28 it is Z_v, the sum over the bins of S_v and of the same span
    around 4v - D, each bin once: S_v + S'_v for D >= 5, and P[4v-D-2] + ... + P[4v+2] for
    D <= 4, where the spans overlap. Indices are modulo N, and the lowest v wins a tie."""
    power = np.asarray(power, dtype=np.float64)
    offsets = set(range(-2, 3))
    if track.PATH_FIRST <= pair <= track.PATH_LAST:
        offsets |= set(range(-pair - 2, -pair + 3))
    sums = sum(np.roll(power, -offset)[::4] for offset in sorted(offsets))
    group = int(np.argmax(sums))
    close = {int(v) for v in np.nonzero(sums >= (1 - margin) * sums[group])[0]}
    return group, close | {group}


def round_half_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def interval_db(numerator, denominator):
    if numerator <= 0:
        return -math.inf
    if denominator <= 0:
        return math.inf
    return 10 * math.log10(numerator / denominator)


def level_estimates(windows, n_chips):
    """RSSI and SNR of the detection run, each with the range that the
    transform error bound allows around the float64 value."""
    count = len(windows)
    total = sum(w.total for w in windows)
    peak = sum(w.peak_power for w in windows)
    rest = total - peak
    total_range = [0.0, 0.0]
    peak_range = [0.0, 0.0]
    rest_range = [0.0, 0.0]
    for w in windows:
        bin_rms, energy_rms = w.error_bounds()
        root = math.sqrt(w.total)
        total_range[0] += max(root - energy_rms, 0.0) ** 2
        total_range[1] += (root + energy_rms) ** 2
        root = math.sqrt(w.peak_power)
        peak_range[0] += max(root - 4 * bin_rms, 0.0) ** 2
        peak_range[1] += (root + 4 * bin_rms) ** 2
        root = math.sqrt(max(w.total - w.peak_power, 0.0))
        rest_range[0] += max(root - energy_rms, 0.0) ** 2
        rest_range[1] += (root + energy_rms) ** 2
    scale = count * n_chips * n_chips
    return {
        "rssi": interval_db(total, scale),
        "rssi_range": (interval_db(total_range[0], scale), interval_db(total_range[1], scale)),
        "snr": interval_db(peak, rest),
        "snr_range": (interval_db(peak_range[0], rest_range[1]),
                      interval_db(peak_range[1], rest_range[0])),
    }


# Payload demodulation

AXIS_UNIT = {tx.MOD_BPSK: 1.0, tx.MOD_QPSK: 1 / math.sqrt(2), tx.MOD_QAM16: 1 / math.sqrt(10)}


def qam16_metrics(axis):
    outer = 2 * axis - 2 * np.sign(axis)
    first = np.where(np.abs(axis) <= 2, axis, outer)
    second = 2 - np.abs(axis)
    return first, second


def llrs(spectrum, estimate, m, mod, llr_shift, rotation=1.0):
    """Max-log LLRs of one payload symbol, in subcarrier order with b0 first. rotation
    holds the tracking phasor of every data subcarrier."""
    bins = [k % m for k in tx.data_subcarriers(m)]
    y = spectrum[bins]
    h = estimate[bins]
    gain = np.abs(h) ** 2
    safe = np.where(gain > 0, gain, 1.0)
    u = y * np.conj(h) * rotation / safe / AXIS_UNIT[mod]
    if mod == tx.MOD_BPSK:
        metrics = [u.real]
    elif mod == tx.MOD_QPSK:
        metrics = [u.real, u.imag]
    else:
        m0, m1 = qam16_metrics(u.real)
        m2, m3 = qam16_metrics(u.imag)
        metrics = [m0, m1, m2, m3]
    values = np.stack([gain * metric for metric in metrics], axis=1)
    values = np.where(gain[:, None] > 0, values, 0.0)
    scaled = round_half_away(values / float(1 << llr_shift))
    return np.clip(scaled, -127, 127).astype(np.int64).reshape(-1)


EQ_ONE = 1 << 12
EQ_LIMIT = 32767


def equalized(spectrum, estimate, m, rotation=1.0):
    """One-tap equalized data subcarriers z = Y conj(H) / |H|^2 in increasing k, turned by
    the tracking phasors in rotation, 0 where H = 0."""
    bins = [k % m for k in tx.data_subcarriers(m)]
    y = spectrum[bins]
    h = estimate[bins]
    gain = np.abs(h) ** 2
    safe = np.where(gain > 0, gain, 1.0)
    return np.where(gain > 0, y * np.conj(h) * rotation / safe, 0.0 + 0.0j)


def equalized_words(z):
    """Q3.12 components of z, rounded half away from zero and clamped, as re_0, im_0, re_1, ..."""
    parts = np.stack([z.real, z.imag], axis=1).reshape(-1)
    return np.clip(round_half_away(parts * EQ_ONE), -EQ_LIMIT, EQ_LIMIT).astype(np.int64)


# Receive algorithm

class Receiver:
    """One channel of the receiver, run over its whole sequence of ring samples."""

    slip_rule = track.SLIP_RULE_FILTERED

    def __init__(self, sf, det_log2k=2, par_thr=160, s1=16, s2=32, llr_shift=12,
                 index_start=0, bw=0, channel=0, cap_k=2, cap_thr=0x040, eq_capture=False,
                 precision=PRECISION_HARDWARE, strict=True, complete_ofdm=True,
                 pilot_tracking=True):
        self.sf = sf
        self.n_chips = 1 << sf
        self.k_windows = 1 << det_log2k
        self.det_log2k = det_log2k
        # The double flavour keeps every fraction unrounded, for the statistics targets.
        # Without strict, decisions near a threshold are taken as they fall.
        self.exact = precision == PRECISION_DOUBLE
        self.strict = strict
        self.par_thr = par_thr
        # A shift within six bins of 0 is taken as written, and the preamble test wins
        self.s1 = s1
        self.s2 = s2
        self.llr_shift = llr_shift
        self.index_start = index_start
        self.bw = bw
        self.channel = channel
        self.cap_k = cap_k
        self.cap_thr = cap_thr
        self.eq_capture = eq_capture
        # Off only to show what a case loses without earliest-path placement, the second
        # training pair and sample slip
        self.complete_ofdm = complete_ofdm
        # Off only to show what a case loses without tracking
        self.pilot_tracking = pilot_tracking

    def within_one(self, a, b):
        return self.within(a, b, 1)

    def within(self, a, b, bins):
        return abs(signed_mod(a - b, self.n_chips)) <= bins

    def fine_peak(self, window):
        """Peak bin plus FRAC, exact in 2^-10 bin in the hardware flavour. A search window
        is checked only by the labels of its run."""
        if window.leading:
            self.check_fine_peak(window, "fractional peak")
        if self.exact:
            return window.peak + window.frac_exact
        return window.peak + window.frac_code / float(1 << FRAC_BITS)

    def check_peak(self, window, label, what):
        if self.strict:
            window.check_peak(label, what)

    def check_fine_peak(self, window, what):
        if self.strict:
            window.check_fine_peak(what)

    def near(self, value, boundary):
        return self.strict and abs(value - boundary) < FINE_MARGIN

    def peak_value(self, window, peak, lead, pair=None):
        """p = BIN + FRAC of the window with its peak at bin peak, leading offset lead and
        PAIR pair (the window's own by default)."""
        exact, code = window.leading_frac(lead, peak, pair)
        if self.exact:
            return peak + exact
        return peak + code / float(1 << FRAC_BITS)

    def leading_bin(self, value):
        """Q = floor(p + 1/2) modulo N."""
        return int(math.floor(value + 0.5)) % self.n_chips

    def leading_bins(self, value):
        """Q, and near a half bin both bins beside p."""
        if self.near(value - math.floor(value), 0.5):
            below = int(math.floor(value))
            return {below % self.n_chips, (below + 1) % self.n_chips}
        return {self.leading_bin(value)}

    def leading_choices(self, window):
        """(BIN, Q) of a window, and every pair that the hardware may report instead: bins
        within 1% of the peak power, each with the leading offsets that the margin and the
        PAIR choices allow, and both bins beside a fractional peak near a half. Without
        strict only the model's own pair."""
        nominal = (window.peak, self.leading_bin(self.peak_value(window, window.peak,
                                                                 window.lead)))
        if not self.strict:
            return nominal, {nominal}
        if window.peak_power <= 0:
            raise MarginalDecision(f"leading bin: empty window at {window.start}")
        pairs = set()
        for peak in window.close_peaks():
            for pair in window.pair_choices:
                for lead in window.pair_leads(peak, pair)[1]:
                    value = self.peak_value(window, peak, lead, pair)
                    pairs |= {(peak, q) for q in self.leading_bins(value)}
        return nominal, pairs

    def report(self, value):
        """Q11.8 code of an offset, rounded half up, or the value itself in the double flavour."""
        if self.exact:
            return value
        return int(math.floor(value * (1 << REPORT_BITS) + 0.5))

    def frequency_word(self, f_report):
        """Generator frequency that removes f: F in 2^-8 bin shifted left by 24 - SF."""
        if self.exact:
            return int(round(-f_report * PHASE_MOD / self.n_chips)) % PHASE_MOD
        return (-f_report << (24 - self.sf)) % PHASE_MOD

    def par_flag(self, window):
        if window.total <= 0:
            return False
        ratio = window.par_ratio()
        threshold = self.par_thr / 16.0
        if self.strict and abs(ratio - threshold) <= MARGIN * threshold:
            raise MarginalDecision(f"PAR {ratio:.3f} against {threshold} at {window.start}")
        return ratio > threshold

    def run(self, ring):
        n_chips = self.n_chips
        length = len(ring)
        self.bursts = []
        self.packets = []
        self.timeline = []
        self.counters = {"detect": 0, "sync_fail": 0, "header_error": 0, "packet": 0,
                         "packet_end": 0, "capture": 0}
        self.irq = {"header": False, "end": False, "error": False}
        self.detections = []
        self.open_packet = False
        self.grid_uncertain = False
        state = STATE_SEARCH
        position = 0
        run = []
        context = {}

        while True:
            if state == STATE_SEARCH:
                if position + n_chips > length:
                    break
                window = Window(ring, position, n_chips, SIGMA_UP, leading=False)
                if self.par_flag(window):
                    first = run[0].peak if run else None
                    self.check_peak(window, lambda k: first is not None
                                    and self.within_one(k, first), "search peak")
                    if run and self.within_one(window.peak, run[0].peak):
                        run.append(window)
                    else:
                        run = [window]
                else:
                    run = []
                if len(run) == self.k_windows:
                    context = self.detect(run, position)
                    run = []
                    position = context["aligned"]
                    state = STATE_SYNC
                else:
                    position += n_chips
                self.mark(window.end, state)

            elif state == STATE_SYNC:
                if position + n_chips > length:
                    break
                window = self.css_window(ring, position, SIGMA_UP, context)
                outcome = self.sync_step(window, context)
                position += n_chips
                if outcome == "fail":
                    self.counters["sync_fail"] += 1
                    self.irq["error"] = True
                    state = STATE_SEARCH
                elif outcome == "down":
                    state = STATE_DOWN
                    context["down"] = []
                    context["down_starts"] = self.down_starts(position)
                self.mark(window.end, state)

            elif state == STATE_DOWN:
                start = context["down_starts"][len(context["down"])]
                if start + n_chips > length:
                    break
                window = self.css_window(ring, start, SIGMA_DOWN, context)
                context["down"].append(window)
                if len(context["down"]) == 2:
                    context["down_starts"].append(self.coarse_solution(context))
                elif len(context["down"]) == 3:
                    self.fine_down(context)
                    context["values"] = []
                    context["value_choices"] = []
                    context["capture"] = []
                    state = STATE_HEADER
                    position = context["header_window"]
                self.mark(window.end, state)

            elif state == STATE_HEADER:
                if position + n_chips > length:
                    break
                window = self.css_window(ring, position, SIGMA_UP, context,
                                         context["header_nu"])
                others = [self.css_window(ring, position, SIGMA_UP, context, nu)
                          for nu in context["header_nu_others"]]
                if self.capture_step(window, context, others):
                    context = self.capture(context, position)
                    position = context["aligned"]
                    state = STATE_SYNC
                    self.mark(window.end, state)
                    continue
                value, choices = self.header_symbol(window, others)
                context["values"].append(value)
                context["value_choices"].append(choices)
                if len(context["values"]) == self.padding_symbol() + 1:
                    self.fine_solution(context, window, ring)
                position += n_chips
                if len(context["values"]) == tx.HEADER_SYMBOLS:
                    if self.header_done(context):
                        state = STATE_TRAINING
                        context["ofdm"] = []
                        position = self.ofdm_start(context, 0)
                    else:
                        state = STATE_SEARCH
                self.mark(window.end, state)

            else:
                m = context["m"]
                if position + m > length:
                    break
                symbol = len(context["ofdm"])
                window = self.ofdm_window(ring, context, position)
                context["ofdm"].append(window)
                if state == STATE_TRAINING and symbol == 1:
                    self.estimate_channel(context, ring)
                    state = STATE_PAYLOAD
                elif state == STATE_PAYLOAD:
                    self.payload_symbol(context, window, symbol - 2, ring)
                    if symbol - 1 == context["nsym"]:
                        self.end_packet(context)
                        state = STATE_SEARCH
                if state == STATE_SEARCH:
                    position = (context["ofdm_base"] + tx.HEADER_SYMBOLS * n_chips
                                + (context["nsym"] + 2) * 9 * m // 8
                                - context["advance"] + context["slip"])
                else:
                    position = self.ofdm_start(context, symbol + 1)
                self.mark(window.end, state)

        self.final_state = state
        self.open_packet = state in (STATE_TRAINING, STATE_PAYLOAD)
        self.open_context = context if self.open_packet else None
        self.final_context = context
        return self.bursts

    def css_window(self, ring, start, sigma, context, nu=0):
        """An aligned, down or header window with the channel's PAIR in its job."""
        return Window(ring, start, self.n_chips, sigma, nu, pair=context["pair"],
                      pair_choices=context["pair_choices"])

    def mark(self, end, state):
        self.timeline.append((end, state, dict(self.counters)))

    def status_at(self, sample_count):
        """State and counters once every window inside the first sample_count samples is done."""
        state = STATE_SEARCH
        counters = {key: 0 for key in self.counters}
        for end, after, snapshot in self.timeline:
            if end > sample_count:
                break
            state = after
            counters = snapshot
        return state, counters

    # Detection and alignment

    def detect(self, run, position):
        """Preamble detected by the run that ends in the search window at position."""
        self.counters["detect"] += 1
        if self.strict and self.grid_uncertain:
            raise MarginalDecision("the search grid after the last packet may sit a sample "
                                   "apart in the hardware")
        up_peak = average_peak(run[0].peak, [self.fine_peak(w) for w in run], self.n_chips,
                               None if self.exact else self.det_log2k)
        return self.acquire(run, position, up_peak, self.k_windows)

    def acquire(self, windows, grid_start, up_peak, count, captured=False):
        """Align on the up-chirp peak U of the detecting window at grid_start.

        windows give RSSI and SNR, the last one is the capture reference, and
        count (K or CAP_K) sets how many preamble windows may follow.
        """
        n_chips = self.n_chips
        rounded = int(math.floor(up_peak + 0.5))
        aligned = grid_start + n_chips + ((n_chips - rounded) % n_chips)
        levels = level_estimates(windows, n_chips)
        detection = {"windows": [w.start for w in windows], "peaks": [w.peak for w in windows],
                     "grid_start": grid_start, "up_peak": up_peak, "aligned": aligned,
                     "levels": levels, "captured": captured}
        self.detections.append(detection)
        return {"up_peak": up_peak, "alignment": rounded, "u_prime": up_peak - rounded,
                "u_move": 0, "aligned": aligned, "preamble": 0, "preamble_limit": 9 - count,
                "sync_step": 0,
                "reference_bin": 0, "reference_choices": {0}, "first_window": True,
                "provisional": None, "levels": levels, "detection": detection,
                "reference": windows[-1], "last_preamble": None,
                "pair": track.PAIR_UNDECIDED, "pair_choices": {track.PAIR_UNDECIDED}}

    # Capture of a stronger preamble

    def capture_threshold(self):
        """CAP_THR as it acts. The detecting windows can sit 6.3 dB below a clean window, and
        a packet's own header windows then reach up to about 4.5 times the reference."""
        return max(self.cap_thr, CAP_THR_FLOOR)

    def stronger(self, window, reference):
        """16 P 4^e > CAP_THR P_ref 4^e_ref, refused when a 10% band around the
        threshold or either power's error bound could turn the decision."""
        threshold = self.capture_threshold()
        power = 16 * window.peak_power
        limit = threshold * reference.peak_power
        if not self.strict:
            return power > limit
        ranges = []
        for w in (window, reference):
            root = math.sqrt(w.peak_power)
            error = 4 * w.error_bounds()[0]
            ranges.append((max(root - error, 0.0) ** 2, (root + error) ** 2))
        (low, high), (ref_low, ref_high) = ranges
        near = abs(power - limit) <= CAPTURE_MARGIN * limit
        unsure = (16 * low > threshold * ref_high) != (16 * high > threshold * ref_low)
        if near or unsure or power == limit:
            raise MarginalDecision(f"capture power {window.peak_power:.4g} against reference "
                                   f"{reference.peak_power:.4g} at {window.start}")
        return power > limit

    def capture_step(self, window, context, others=()):
        """True when this header window completes a capture run. The run follows Q.
        others are the same window with g rounded the other way, which must decide alike."""
        if self.cap_k == 0:
            return False
        run = context["capture"]
        strong = self.stronger(window, context["reference"])
        if any(self.stronger(other, context["reference"]) != strong for other in others):
            raise MarginalDecision(f"capture power with g rounded the other way at "
                                   f"{window.start}")
        if not strong:
            run.clear()
            return False
        (_, lead_bin), pairs = self.leading_choices(window)
        choices = {q for _, q in pairs}
        for other in others:
            choices |= {q for _, q in self.leading_choices(other)[1]}
        if run:
            follows = self.within_one(lead_bin, context["capture_bin"])
            if self.strict and {self.within_one(q, b) for q in choices
                                for b in context["capture_choices"]} != {follows}:
                raise MarginalDecision(f"capture run: leading bins {sorted(choices)} against "
                                       f"{sorted(context['capture_choices'])} at {window.start}")
            if follows:
                run.append(window)
                return len(run) == self.cap_k
        run[:] = [window]
        context["capture_bin"] = lead_bin
        context["capture_choices"] = choices
        return len(run) == self.cap_k

    def capture(self, context, position):
        """Drop the packet and align on the preamble of the capturing window at position."""
        self.counters["capture"] += 1
        self.packets.append({"header": None, "good": False, "captured": True,
                             "header_start": context["header_window"],
                             "detection": context["detection"]})
        window = context["capture"][-1]
        whole = context["t_whole"]
        up_peak = (self.fine_peak(window) + context["header_offset"] + whole) % self.n_chips
        if not self.exact:
            # U_c is kept in 2^-10 bin, rounded half up like the U average
            up_peak = math.floor(up_peak * 1024 + 0.5) / 1024 % self.n_chips
        # A_{j+2+h} = H_h + T_c on the dropped packet's aligned grid stands for S_d.
        return self.acquire([window], position + whole, up_peak, self.cap_k, captured=True)

    def sync_outcome(self, context, peak, lead_bin, reference, kept=None):
        """Outcome of an aligned window with strongest bin peak and leading bin Q against r,
        and against the kept Q of a provisional first sync-word window: ("preamble", Q) by Q,
        ("held",) for preamble by BIN, ("s1",), ("provisional", Q), ("both", Q) when a
        provisional window and this one turn out preamble, ("down",) or ("fail",)."""
        if context["sync_step"]:
            if (self.within(lead_bin, self.s2 + reference, SYNC_SLACK)
                    or self.within(peak, self.s2, SYNC_SLACK)
                    or (kept is not None
                        and self.within(lead_bin, self.s2 + kept - self.s1, SYNC_SLACK))):
                return ("down",)
            if kept is not None and self.within(lead_bin, kept, PREAMBLE_SLACK):
                return ("both", lead_bin)
            return ("fail",)

        # After the last allowed preamble window only the sync word counts.
        preamble_open = context["preamble"] < context["preamble_limit"]
        if context["first_window"]:
            # Held as the sync word for one window wherever s1 lies, also beyond r + 31
            if ((self.within(lead_bin, self.s1 + reference, SYNC_SLACK)
                 or self.within(peak, self.s1, SYNC_SLACK))
                    and not self.within(peak, 0, PREAMBLE_SLACK)):
                return ("provisional", lead_bin)
            above = (lead_bin - reference) % self.n_chips
            wide = above <= FIRST_WINDOW_REACH or above >= self.n_chips - PREAMBLE_SLACK
            if preamble_open and wide:
                return ("preamble", lead_bin)
        elif preamble_open and self.within(lead_bin, reference, PREAMBLE_SLACK):
            return ("preamble", lead_bin)
        if self.within(lead_bin, self.s1 + reference, SYNC_SLACK):
            return ("s1",)
        if preamble_open and self.within(peak, 0, PREAMBLE_SLACK):
            return ("held",)
        if self.within(peak, self.s1, SYNC_SLACK):
            return ("s1",)
        return ("fail",)

    def sync_step(self, window, context):
        """Test an aligned window by Q, then by BIN. Only a window taken as preamble by its
        Q moves r and U'."""
        (peak, lead_bin), pairs = self.leading_choices(window)
        provisional = context.get("provisional")
        kept = provisional["bin"] if provisional else None
        outcome = self.sync_outcome(context, peak, lead_bin, context["reference_bin"], kept)
        choices = {lead_bin}
        moves = {signed_mod(lead_bin - peak, self.n_chips)}
        if self.strict:
            kept_choices = provisional["choices"] if provisional else {None}
            outcomes = {self.sync_outcome(context, k, q, reference, other)
                        for k, q in pairs for reference in context["reference_choices"]
                        for other in kept_choices}
            if {item[0] for item in outcomes} != {outcome[0]}:
                raise MarginalDecision(f"sync test: outcomes {sorted(outcomes)} within the "
                                       f"margin at {window.start}")
            choices = {item[1] for item in outcomes if len(item) > 1}
            moves = {signed_mod(q - k, self.n_chips) for k, q in pairs}
        context["first_window"] = False
        context["provisional"] = None

        kind = outcome[0]
        if kind == "down" and provisional and context["last_preamble"] is None:
            # U' moves to the reference path of the pair that the provisional window decided
            if len(provisional["moves"]) > 1:
                raise MarginalDecision(f"U' moved by {sorted(provisional['moves'])} bins "
                                       f"within the margin at {window.start}")
            context["u_move"] = provisional["move"]
        if kind in ("preamble", "both"):
            if context["pair"] == track.PAIR_UNDECIDED:
                self.decide_pair(window, context)
            context["preamble"] += 1 if kind == "preamble" else 2
            context["sync_step"] = 0
            context["last_preamble"] = window
            context["reference_bin"] = lead_bin
            context["reference_choices"] = choices
            return "wait"
        if kind == "held":
            context["preamble"] += 1
            return "wait"
        if kind == "provisional":
            if context["pair"] == track.PAIR_UNDECIDED:
                self.decide_pair(window, context)
            context["sync_step"] = 1
            context["provisional"] = {"bin": lead_bin, "choices": choices,
                                      "move": signed_mod(lead_bin - peak, self.n_chips),
                                      "moves": moves}
            return "wait"
        if kind == "s1":
            context["sync_step"] = 1
            return "wait"
        return "down" if kind == "down" else "fail"

    def decide_pair(self, window, context):
        """PAIR = max(|OTHER|, 1) from the first window accepted as preamble by its Q or held
        as the first sync-word window, with the values of the bins and OTHERs within the
        margin."""
        context["pair"] = max(abs(window.other), track.PAIR_NONE)
        context["pair_choices"] = {context["pair"]}
        if self.strict:
            context["pair_choices"] = {max(abs(other), track.PAIR_NONE)
                                       for peak in window.close_peaks()
                                       for other in window.other_path(peak)[1]}

    # Offset solution

    def down_starts(self, first):
        """E1 and D1 around the first aligned window A_j after the sync word."""
        return [first - self.n_chips // 4, first]

    def coarse_rounding(self):
        return 0.0 if self.sf <= FLOOR_MAX_SF else 0.5

    def coarse_whole(self, t_coarse):
        """T_c: t_c floored at SF 7 to 10, rounded half up at SF 11 and 12."""
        return int(math.floor(t_coarse + self.coarse_rounding()))

    def coarse_other(self, t_coarse):
        """The T_c that the hardware may take when t_c lies within FINE_MARGIN of the
        boundary, one lower just above it and one higher just below, else None."""
        shifted = t_coarse + self.coarse_rounding()
        fraction = shifted - math.floor(shifted)
        if self.near(fraction, 0):
            return self.coarse_whole(t_coarse) - 1
        if self.near(fraction, 1):
            return self.coarse_whole(t_coarse) + 1
        return None

    def coarse(self, u_prime, down_peak):
        """s, whether it sits within one bin of N/2, and f_c away from the edges."""
        n_chips = self.n_chips
        s = (u_prime + down_peak) % n_chips
        f_coarse = s / 2 if s / 2 <= n_chips / 4 else s / 2 - n_chips / 2
        return s, abs(s - n_chips / 2) <= 1, f_coarse

    def fine(self, offset, f_coarse, t_coarse, whole, down_peak, c, header_peak):
        """f and t' from the fine down peak F_D and the padding symbol's peak F_U, which
        the header window took with g = offset removed."""
        n_chips = self.n_chips
        target = f_coarse - (t_coarse - whole) - c
        f_down = down_peak + n_chips * round((target - down_peak) / n_chips)
        f_up = signed_mod(header_peak, n_chips)
        f = (f_up + offset + f_down + c) / 2
        if not self.exact:
            # The sum carries 2^-10, and the halving is an arithmetic shift to 2^-11.
            f = math.floor(f * (1 << SOLUTION_BITS)) / float(1 << SOLUTION_BITS)
        return f, whole + f_up + offset - f

    def header_offset(self, value):
        """g = U' - T_c as the header windows remove it: rounded half up to 2^-8 bin, or
        exact in the double flavour."""
        if self.exact:
            return value
        return self.report(value) / float(1 << REPORT_BITS)

    def header_offset_others(self, value):
        """The other g that the hardware may take when U' - T_c lies near a half of 2^-8."""
        if self.exact or not self.strict:
            return []
        offset = self.header_offset(value)
        return sorted({self.header_offset(value + step * HEADER_OFFSET_MARGIN)
                       for step in (-1, 1)} - {offset})

    def header_word(self, offset):
        """Header generator frequency that removes g."""
        if self.exact:
            return self.frequency_word(offset)
        return self.frequency_word(self.report(offset))

    def coarse_solution(self, context):
        """After D1: f_c, and the start of E2 near the edges or of DF otherwise."""
        n_chips = self.n_chips
        first = context["down"][1]
        self.check_fine_peak(first, "down peak D1")
        s, edge, f_coarse = self.coarse(self.aligned_peak(context), self.fine_peak(first))
        context.update({"s": s, "edge": edge, "f_coarse": f_coarse, "d1": first})
        if edge:
            return first.start + 5 * n_chips // 4
        t_coarse = self.aligned_peak(context) - f_coarse
        return first.start - self.coarse_whole(t_coarse) + n_chips

    def fine_down(self, context):
        """After E2 or DF: f_c, t_c, T_c and the fine down peak with its offset c."""
        n_chips = self.n_chips
        early, first, last = context["down"]
        u_prime = self.aligned_peak(context)
        s = context["s"]
        f_coarse = context["f_coarse"]
        c = 0
        window = last
        if context["edge"]:
            positive = last.peak_power > early.peak_power
            f_coarse = s / 2 if positive else s / 2 - n_chips / 2
            window = last if positive else early
            context["positive"] = positive
        t_coarse = u_prime - f_coarse
        whole = self.coarse_whole(t_coarse)
        if context["edge"]:
            c = whole + n_chips // 4 if context["positive"] else whole - n_chips // 4
        self.check_fine_peak(window, "fine down peak")
        context["fine_window"] = window
        header_window = first.start + 2 * n_chips - whole
        offset = self.header_offset(u_prime - whole)
        others = self.header_offset_others(u_prime - whole)
        context.update({"f_coarse": f_coarse, "t_coarse": t_coarse, "t_whole": whole,
                        "c": c, "fine_down": self.fine_peak(window),
                        "header_window": header_window, "header_offset": offset,
                        "header_offset_others": others,
                        "header_nu": self.header_word(offset),
                        "header_nu_others": [self.header_word(other) for other in others]})

    def fine_solution(self, context, window, ring):
        """At the padding symbol h_p: f, t', T, the header boundary and the OFDM start."""
        n_chips = self.n_chips
        self.check_fine_peak(window, "padding symbol peak")
        context["padding_peak"] = self.fine_peak(window)
        f, t_prime = self.fine(context["header_offset"], context["f_coarse"],
                               context["t_coarse"], context["t_whole"], context["fine_down"],
                               context["c"], context["padding_peak"])
        t = t_prime + context["alignment"]
        context.update({"f": f, "t_prime": t_prime, "t": signed_mod(t, n_chips),
                        "f_report": self.report(f), "nu": self.frequency_word(self.report(f))})
        if self.exact:
            context["t_report"] = signed_mod(t, n_chips)
        else:
            context["t_report"] = signed_mod(self.report(t), n_chips << REPORT_BITS)

        # The first header boundary, and the OFDM start P_0 on the fine timing
        header_zero = context["d1"].start + 2 * n_chips
        boundary = header_zero - t_prime
        if not self.exact:
            boundary = math.floor(boundary * (1 << REPORT_BITS) + 0.5) / float(1 << REPORT_BITS)
        context["header_boundary"] = boundary
        context["header_start"] = header_zero - int(math.floor(t_prime + 0.5))
        # OFDM windows start from Q_0, the timing fraction dropped
        context["ofdm_base"] = header_zero - int(math.floor(t_prime))
        if self.strict:
            self.check_alternatives(context, ring)

    def padding_symbol(self):
        """First header symbol made only of padding bits, so of value 0."""
        return -(-tx.HEADER_BITS // (self.sf - 2))

    def evaluate(self, ring, a_j, u_prime, pair, edge=None, positive=None, whole=None,
                 offset=None):
        """(f, t') from the windows at A_j taken afresh with the packet's PAIR, with decisions
        forced where given."""
        n_chips = self.n_chips

        def window(start, sigma, nu=0):
            if start < 0 or start + n_chips > len(ring):
                raise IndexError(start)
            return Window(ring, start, n_chips, sigma, nu, pair=pair)

        first = window(a_j, SIGMA_DOWN)
        s, near_edge, f_coarse = self.coarse(u_prime, self.fine_peak(first))
        edge = near_edge if edge is None else edge
        if edge:
            early = window(a_j - n_chips // 4, SIGMA_DOWN)
            late = window(a_j + 5 * n_chips // 4, SIGMA_DOWN)
            if positive is None:
                positive = late.peak_power > early.peak_power
            f_coarse = s / 2 if positive else s / 2 - n_chips / 2
        t_coarse = u_prime - f_coarse
        if whole is None:
            whole = self.coarse_whole(t_coarse)
        if edge:
            down = late if positive else early
            c = whole + n_chips // 4 if positive else whole - n_chips // 4
        else:
            down = window(a_j - whole + n_chips, SIGMA_DOWN)
            c = 0
        if offset is None:
            offset = self.header_offset(u_prime - whole)
        header = window(a_j + (2 + self.padding_symbol()) * n_chips - whole, SIGMA_UP,
                        self.header_word(offset))
        return self.fine(offset, f_coarse, t_coarse, whole, self.fine_peak(down), c,
                         self.fine_peak(header))

    def check_alternatives(self, context, ring):
        """Refuse a case whose F or T moves by more than 2^-8 when a decision or rounding
        taken near its boundary goes the other way, as it may in the hardware."""
        a_j = context["d1"].start
        u_prime = self.aligned_peak(context)
        f = context["f"]
        t = context["t_prime"] + context["alignment"]
        others = []
        if self.near(abs(context["s"] - self.n_chips / 2), 1):
            others.append(({"edge": not context["edge"]}, 0))
        if context["edge"]:
            early, _, late = context["down"]
            if abs(late.peak_power - early.peak_power) <= MARGIN * max(late.peak_power,
                                                                      early.peak_power):
                others.append(({"edge": True, "positive": not context["positive"]}, 0))
        other_whole = self.coarse_other(context["t_coarse"])
        if other_whole is not None:
            others.append(({"whole": other_whole}, 0))
        for offset in context["header_offset_others"]:
            others.append(({"offset": offset}, 0))
        up_peak = context["up_peak"]
        if self.near(up_peak - math.floor(up_peak), 0.5):
            # The other R moves every aligned window by one sample.
            shift = 1 if up_peak - math.floor(up_peak) >= 0.5 else -1
            others.append(({}, shift))
        for forced, shift in others:
            moved = u_prime
            if shift:
                last = context["last_preamble"]
                if last is None:
                    moved = context["u_prime"] + context["u_move"] + shift
                else:
                    moved = signed_mod(self.fine_peak(Window(ring, last.start + shift,
                                                             self.n_chips, SIGMA_UP,
                                                             pair=last.pair)),
                                       self.n_chips)
            try:
                f_other, t_other = self.evaluate(ring, a_j + shift, moved,
                                                 context["pair"], **forced)
            except IndexError:
                continue
            t_other += context["alignment"] - shift
            if abs(f_other - f) > SPREAD_LIMIT or abs(t_other - t) > SPREAD_LIMIT:
                raise MarginalDecision(
                    f"offset solution at A_j = {a_j} moves to f {f_other:.4f}, t {t_other:.4f} "
                    f"from {f:.4f}, {t:.4f} with {forced or 'the other R'}")

    def aligned_peak(self, context):
        """U' of the solution: the last aligned preamble window, else U - R moved by
        Q_kept - BIN_kept of a provisional first sync-word window."""
        window = context["last_preamble"]
        if window is None:
            return context["u_prime"] + context["u_move"]
        return signed_mod(self.fine_peak(window), self.n_chips)

    # Header

    def header_symbol(self, window, others=()):
        """The symbol value is the window's GROUP. Also returns every value that the
        hardware may take instead: those of close sums and comparisons within 1%, and those
        of the window with g rounded the other way (others)."""
        group, close = window.group()
        if not self.strict:
            return group, {group}
        choices = set(close)
        for other in others:
            choices |= other.group()[1]
        return group, choices

    def decoded_header(self, values):
        width = self.sf - 2
        word = 0
        for h, value in enumerate(values):
            word |= tx.gray_encode(value) << (width * h)
        return word

    def header_good(self, word):
        crc_ok = tx.crc8_bits(tx.word_bits(word, tx.HEADER_BITS)) == 0
        mod = word & 3
        m_code = (word >> 2) & 3
        reserved = (word >> 14) & 0xF
        padding = word >> tx.HEADER_BITS
        return crc_ok and mod != 3 and m_code != 3 and reserved == 0 and padding == 0

    def check_header_choices(self, context, good):
        """Refuse a header whose word or check may come out otherwise in the hardware. A bad
        header stands when every other choice of the close symbols is bad too."""
        choices = context["value_choices"]
        close = [h for h, values in enumerate(choices) if len(values) > 1]
        if not close:
            return
        what = ", ".join(f"symbol {h} {sorted(choices[h])}" for h in close)
        if good or math.prod(len(values) for values in choices) > HEADER_CHOICE_LIMIT:
            raise MarginalDecision(f"header groups within 1%: {what}")
        for values in itertools.product(*[sorted(v) for v in choices]):
            if self.header_good(self.decoded_header(values)):
                raise MarginalDecision(f"header groups within 1% may pass the check: {what}")

    def header_done(self, context):
        word = self.decoded_header(context["values"])
        context["header"] = word
        header_start = context["header_start"]
        good = self.header_good(word)
        if self.strict:
            self.check_header_choices(context, good)
        mod = word & 3
        m_code = (word >> 2) & 3
        record = {"header": word, "good": good, "f": context["f"], "t": context["t"],
                  "f_report": context["f_report"], "t_report": context["t_report"],
                  "t_prime": context["t_prime"], "header_start": header_start,
                  "ofdm_base": context["ofdm_base"],
                  "header_boundary": context["header_boundary"], "edge": context["edge"],
                  "detection": context["detection"]}
        self.packets.append(record)
        if not good:
            self.counters["header_error"] += 1
            self.irq["error"] = True
            return False

        context["mod"] = mod
        context["m"] = tx.M_FROM_CODE[m_code]
        context["nsym"] = ((word >> 4) & 0x3FF) + 1
        context["sequence"] = self.counters["packet"]
        context["llrs"] = []
        record.update({"mod": mod, "m": context["m"], "nsym": context["nsym"],
                       "sequence": context["sequence"], "llrs": context["llrs"]})
        self.counters["packet"] += 1
        self.irq["header"] = True
        record["first_burst"] = len(self.bursts)
        levels = context["levels"]
        self.bursts.append({
            "type": "M", "channel": self.channel, "sequence": context["sequence"],
            "header": word & ((1 << tx.HEADER_BITS) - 1), "sf": self.sf, "bw": self.bw,
            "f": context["f_report"], "t": context["t_report"],
            "rssi": levels["rssi"], "rssi_range": levels["rssi_range"],
            "snr": levels["snr"], "snr_range": levels["snr_range"],
            "start": (self.index_start + context["header_boundary"]) % INDEX_MOD,
            "start_relative": context["header_boundary"],
        })
        return True

    def ofdm_start(self, context, symbol):
        """Window of OFDM symbol j, moved back to the earliest path and by the slips so far."""
        m = context["m"]
        if "advance" not in context:
            context["advance"] = self.earliest_path(context)
            context["slip"] = 0
            context["sigma"] = 0
            context["slip_level"] = 0
            context["alternatives"] = set()
        return (context["ofdm_base"] + tx.HEADER_SYMBOLS * self.n_chips
                + symbol * 9 * m // 8 + m // 8 - prefix_backoff(m)
                - context["advance"] + context["slip"])

    def earliest_path(self, context):
        """e from the EARLY map of the fine down window once M is known, counted from
        its leading bin.

        A bin within 1% of the peak power may be the hardware's k, so its map with its
        own leading offset must give the same e, as must the maps with every bit near the
        threshold flipped.
        """
        if not self.complete_ofdm:
            return 0
        window = context["fine_window"]
        m = context["m"]
        early, close = track.early_map(window.spectrum, window.peak, MARGIN, window.lead)
        advance = track.earliest_path(early, m)
        if self.strict:
            peaks = np.nonzero(window.power >= (1 - MARGIN) * window.peak_power)[0]
            for peak in peaks:
                for lead in window.leading_offset(int(peak))[1]:
                    other, near = track.early_map(window.spectrum, int(peak), MARGIN, lead)
                    if {track.earliest_path(other | near, m),
                            track.earliest_path(other & ~near, m)} != {advance}:
                        raise MarginalDecision(f"earliest path: a bin or leading offset "
                                               f"within 1% of its threshold in the fine down "
                                               f"window at {window.start}")
        record = self.packets_by_sequence(context)
        record.update({"early": early, "advance": advance, "early_window": window.start})
        return advance

    def ofdm_window(self, ring, context, position):
        """The generator phase runs on from the first training window, across slips too."""
        if not context["ofdm"]:
            context["ofdm_origin"] = position
        nu = context.get("ofdm_nu", context["nu"])
        phi0 = (nu * (position - context["ofdm_origin"])) % PHASE_MOD
        return Window(ring, position, context["m"], SIGMA_NONE, nu, phi0)

    # Payload

    def estimate_channel(self, context, ring):
        m = context["m"]
        first, second = context["ofdm"]
        self.packets_by_sequence(context)["training_windows"] = [first.start, second.start]
        if self.complete_ofdm:
            # The training pair gives psi, and both windows are transformed again at nu
            # corrected by it, with the generator phase restarted at the first.
            mantissas = [track.training_mantissas(w.spectrum, block_exponent(w.product))
                         for w in (first, second)]
            z_re, z_im = track.training_product(mantissas[0], mantissas[1], m)
            psi = track.training_phase(z_re, z_im)
            context["ofdm_nu"] = track.corrected_word(context["nu"], psi, m)
            first, second = [self.ofdm_window(ring, context, w.start) for w in (first, second)]
            context["ofdm"] = [first, second]
            self.packets_by_sequence(context).update({
                "fine": psi, "fine_z": complex(z_re, z_im), "ofdm_nu": context["ofdm_nu"]})
        estimate = np.zeros(m, dtype=np.complex128)
        for k, value in zip(tx.used_subcarriers(m), tx.training_values(m)):
            estimate[k % m] = value * (first.spectrum[k % m] + second.spectrum[k % m]) / 2
        context["estimate"] = estimate

    def tracking(self, context, window):
        m = context["m"]
        theta, alpha = track.pilot_angles(window.spectrum, context["estimate"], m)
        if not self.pilot_tracking:
            theta, alpha = 0.0, 0.0
        if self.strict and track.slope_near_wrap(alpha):
            raise MarginalDecision(f"pilot slope 8 alpha = {8 * alpha:.3f} turn near its wrap "
                                   f"at {window.start}")
        return theta, alpha

    def payload_symbol(self, context, window, symbol, ring):
        m = context["m"]
        theta, alpha = self.tracking(context, window)
        rotation = track.derotation(m, theta, alpha)
        tau = track.drift(m, alpha)
        record = self.packets_by_sequence(context)
        record.setdefault("drift", []).append(tau)
        if self.complete_ofdm:
            self.slip_decision(context, record, window, symbol, tau, ring)

        if self.eq_capture:
            self.equalized_symbol(context, window, symbol, rotation)
            return
        values = llrs(window.spectrum, context["estimate"], m, context["mod"], self.llr_shift,
                      rotation)
        context["llrs"].append(values)
        self.bursts.append({"type": "L", "channel": self.channel, "symbol": symbol,
                            "llrs": values})

    def slip_decision(self, context, record, window, symbol, tau, ring):
        """Move the next window by the filtered drift, and follow the placements that
        the hardware may choose instead near the limit.

        An alternative is the offset of its window from the model's next window with its
        own level. A payload symbol whose window sits at an offset in some alternative
        is listed as uncertain. An alternative ends when its window is the model's again
        and its level is within SLIP_LEVEL_MERGE of the model's.
        """
        m = context["m"]
        single = self.slip_rule == track.SLIP_RULE_SINGLE
        level = None if single else context["slip_level"]
        alternatives = context["alternatives"]
        if any(offset for offset, _ in alternatives):
            record.setdefault("uncertain", []).append(symbol)
        readings = {0: tau}
        moves = set()
        step = None
        for offset, own in [(0, level)] + sorted(alternatives, key=str):
            if offset not in readings:
                start = window.start + offset
                if start < 0 or start + m > len(ring):
                    raise MarginalDecision(f"alternative window at {start} leaves the ring")
                _, alpha = self.tracking(context, self.ofdm_window(ring, context, start))
                readings[offset] = track.drift(m, alpha)
            if single:
                after = None
                taken = track.slip_step(readings[offset])
                choices = track.slip_choices(readings[offset])
            else:
                after = track.slip_level(own, readings[offset])
                taken = track.level_step(after)
                choices = track.level_choices(after)
            if step is None:
                step, level = taken, after
            moves |= {(offset, choice, after) for choice in choices}
        if symbol + 1 == context["nsym"]:
            # The grid after the packet follows the last window, but the hardware may
            # still count a slip from the last record.
            offsets = {offset for offset, _, _ in moves}
            if offsets | {offset + choice for offset, choice, _ in moves} != {0}:
                self.grid_uncertain = True
            return
        if not single:
            level = track.level_moved(level, step)
            context["slip_level"] = level
            record.setdefault("slip_levels", []).append(level)
        context["alternatives"] = set()
        for offset, choice, after in moves:
            offset += choice - step
            if single:
                if offset:
                    context["alternatives"].add((offset, None))
                continue
            after = track.level_moved(after, choice)
            if offset or abs(after - level) > track.SLIP_LEVEL_MERGE:
                context["alternatives"].add((offset, after))
        if step:
            context["slip"] += step
            context["sigma"] = track.slip_count(context["sigma"], step)
            record["sigma"] = context["sigma"]
            record.setdefault("slips", []).append((symbol, step))

    def equalized_symbol(self, context, window, symbol, rotation):
        z = equalized(window.spectrum, context["estimate"], context["m"], rotation)
        symbols = context.setdefault("equalized", [])
        symbols.append(z)
        self.packets_by_sequence(context)["equalized"] = symbols
        self.bursts.append({"type": "Z", "channel": self.channel, "symbol": symbol,
                            "z": z, "words": equalized_words(z)})

    def end_packet(self, context):
        self.counters["packet_end"] += 1
        self.irq["end"] = True
        self.bursts.append({"type": "E", "channel": self.channel, "status": STATUS_OK,
                            "nsym": context["nsym"], "sequence": context["sequence"]})
        self.packets_by_sequence(context)["last_burst"] = len(self.bursts)

    def packets_by_sequence(self, context):
        for record in self.packets:
            if record["good"] and record["sequence"] == context["sequence"]:
                return record
        raise KeyError(context["sequence"])
