"""Valetudinary-RX reference receiver: exact ingest, float64 receive algorithm."""

import math

import numpy as np

import vrx_tx as tx

INDEX_MOD = 3 << 30
PHASE_MOD = 1 << 32
PREFIX_BACKOFF = 2
MARGIN = 0.01
CAPTURE_MARGIN = 0.1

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


class Window:
    def __init__(self, ring, start, length, sigma, nu=0, phi0=0):
        self.start = start
        self.length = length
        self.product = ring[start:start + length] * generator(length, sigma, nu, phi0)
        self.spectrum = np.fft.fft(self.product)
        self.power = np.abs(self.spectrum) ** 2
        self.peak = int(np.argmax(self.power))
        self.peak_power = float(self.power[self.peak])
        self.total = float(self.power.sum())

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

    def error_bounds(self):
        exponent = block_exponent(self.product)
        rms = fft_error_rms(self.length, exponent)
        return rms, math.sqrt(self.length) * rms


def signed_mod(value, modulus):
    return ((value + modulus // 2) % modulus) - modulus // 2


def average_peak(peaks, n_chips):
    """Run average taken around the first peak, so that a run across bin 0 works."""
    offsets = sum(signed_mod(peak - peaks[0], n_chips) for peak in peaks)
    count = len(peaks)
    return (peaks[0] + (2 * offsets + count) // (2 * count)) % n_chips


def header_value(peak, sf):
    return ((peak + 2) >> 2) % (1 << (sf - 2))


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


def llrs(spectrum, estimate, m, mod, llr_shift):
    """Max-log LLRs of one payload symbol, in subcarrier order with b0 first."""
    bins = [k % m for k in tx.data_subcarriers(m)]
    y = spectrum[bins]
    h = estimate[bins]
    gain = np.abs(h) ** 2
    safe = np.where(gain > 0, gain, 1.0)
    u = y * np.conj(h) / safe / AXIS_UNIT[mod]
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


def equalized(spectrum, estimate, m):
    """One-tap equalized data subcarriers z = Y conj(H) / |H|^2 in increasing k, 0 where H = 0."""
    bins = [k % m for k in tx.data_subcarriers(m)]
    y = spectrum[bins]
    h = estimate[bins]
    gain = np.abs(h) ** 2
    safe = np.where(gain > 0, gain, 1.0)
    return np.where(gain > 0, y * np.conj(h) / safe, 0.0 + 0.0j)


def equalized_words(z):
    """Q3.12 components of z, rounded half away from zero and clamped, as re_0, im_0, re_1, ..."""
    parts = np.stack([z.real, z.imag], axis=1).reshape(-1)
    return np.clip(round_half_away(parts * EQ_ONE), -EQ_LIMIT, EQ_LIMIT).astype(np.int64)


# Receive algorithm

class Receiver:
    """One channel of the receiver, run over its whole sequence of ring samples."""

    def __init__(self, sf, det_log2k=2, par_thr=160, s1=16, s2=32, llr_shift=12,
                 index_start=0, bw=0, channel=0, cap_k=2, cap_thr=0x040, eq_capture=False):
        self.sf = sf
        self.n_chips = 1 << sf
        self.k_windows = 1 << det_log2k
        self.par_thr = par_thr
        self.s1 = s1
        self.s2 = s2
        self.llr_shift = llr_shift
        self.index_start = index_start
        self.bw = bw
        self.channel = channel
        self.cap_k = cap_k
        self.cap_thr = cap_thr
        self.eq_capture = eq_capture

    def within_one(self, a, b):
        return abs(signed_mod(a - b, self.n_chips)) <= 1

    def par_flag(self, window):
        if window.total <= 0:
            return False
        ratio = window.par_ratio()
        threshold = self.par_thr / 16.0
        if abs(ratio - threshold) <= MARGIN * threshold:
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
        state = STATE_SEARCH
        position = 0
        run = []
        context = {}

        while True:
            if state == STATE_SEARCH:
                if position + n_chips > length:
                    break
                window = Window(ring, position, n_chips, SIGMA_UP)
                if self.par_flag(window):
                    window.check_peak(lambda k: k, "search peak")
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
                window = Window(ring, position, n_chips, SIGMA_UP)
                outcome = self.sync_step(window, context)
                position += n_chips
                if outcome == "fail":
                    self.counters["sync_fail"] += 1
                    self.irq["error"] = True
                    state = STATE_SEARCH
                elif outcome == "down":
                    state = STATE_DOWN
                    context["down"] = []
                self.mark(window.end, state)

            elif state == STATE_DOWN:
                if position + n_chips > length:
                    break
                window = Window(ring, position, n_chips, SIGMA_DOWN)
                window.check_peak(lambda k: k, "down peak")
                context["down"].append(window)
                position += n_chips
                if len(context["down"]) == 2:
                    self.solve_offset(context)
                    context["header_start"] = position + context["f"] - context["u_prime"]
                    context["values"] = []
                    context["capture"] = []
                    state = STATE_HEADER
                    position = context["header_start"]
                self.mark(window.end, state)

            elif state == STATE_HEADER:
                if position + n_chips > length:
                    break
                nu = (-context["f"] * (PHASE_MOD // n_chips)) % PHASE_MOD
                window = Window(ring, position, n_chips, SIGMA_UP, nu)
                if self.capture_step(window, context):
                    context = self.capture(context, position)
                    position = context["aligned"]
                    state = STATE_SYNC
                    self.mark(window.end, state)
                    continue
                value_of = lambda k: header_value(k, self.sf)
                window.check_peak(value_of, "header peak")
                context["values"].append(value_of(window.peak))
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
                nu = (-context["f"] * (PHASE_MOD // n_chips)) % PHASE_MOD
                phi0 = (symbol * nu * (9 * m // 8)) % PHASE_MOD
                window = Window(ring, position, m, SIGMA_NONE, nu, phi0)
                context["ofdm"].append(window)
                if state == STATE_TRAINING and symbol == 1:
                    self.estimate_channel(context)
                    state = STATE_PAYLOAD
                elif state == STATE_PAYLOAD:
                    self.payload_symbol(context, window, symbol - 2)
                    if symbol - 1 == context["nsym"]:
                        self.end_packet(context)
                        state = STATE_SEARCH
                if state == STATE_SEARCH:
                    position = (context["header_start"] + tx.HEADER_SYMBOLS * n_chips
                                + (context["nsym"] + 2) * 9 * m // 8)
                else:
                    position = self.ofdm_start(context, symbol + 1)
                self.mark(window.end, state)

        self.final_state = state
        self.open_packet = state in (STATE_TRAINING, STATE_PAYLOAD)
        self.open_context = context if self.open_packet else None
        self.final_context = context
        return self.bursts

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
        up_peak = average_peak([w.peak for w in run], self.n_chips)
        return self.acquire(run, position, up_peak, self.k_windows)

    def acquire(self, windows, grid_start, up_peak, count, captured=False):
        """Align on the up-chirp peak of the detecting window at grid_start.

        windows give RSSI and SNR, the last one is the capture reference, and
        count (K or CAP_K) sets how many preamble windows may follow.
        """
        n_chips = self.n_chips
        aligned = grid_start + n_chips + ((n_chips - up_peak) % n_chips)
        levels = level_estimates(windows, n_chips)
        detection = {"windows": [w.start for w in windows], "peaks": [w.peak for w in windows],
                     "grid_start": grid_start, "up_peak": up_peak, "aligned": aligned,
                     "levels": levels, "captured": captured}
        self.detections.append(detection)
        return {"up_peak": up_peak, "u_prime": 0, "aligned": aligned, "preamble": 0,
                "preamble_limit": 9 - count, "sync_step": 0, "levels": levels,
                "detection": detection, "reference": windows[-1]}

    # Capture of a stronger preamble

    def stronger(self, window, reference):
        """16 P 4^e > CAP_THR P_ref 4^e_ref, refused when a 10% band around the
        threshold or either power's error bound could turn the decision."""
        ranges = []
        for w in (window, reference):
            root = math.sqrt(w.peak_power)
            error = 4 * w.error_bounds()[0]
            ranges.append((max(root - error, 0.0) ** 2, (root + error) ** 2))
        (low, high), (ref_low, ref_high) = ranges
        power = 16 * window.peak_power
        limit = self.cap_thr * reference.peak_power
        near = abs(power - limit) <= CAPTURE_MARGIN * limit
        unsure = (16 * low > self.cap_thr * ref_high) != (16 * high > self.cap_thr * ref_low)
        if near or unsure or power == limit:
            raise MarginalDecision(f"capture power {window.peak_power:.4g} against reference "
                                   f"{reference.peak_power:.4g} at {window.start}")
        return power > limit

    def capture_step(self, window, context):
        """True when this header window completes a capture run."""
        if self.cap_k == 0:
            return False
        run = context["capture"]
        if not self.stronger(window, context["reference"]):
            run.clear()
            return False
        window.check_peak(lambda k: k, "capture peak")
        if run and self.within_one(window.peak, run[0].peak):
            run.append(window)
        else:
            run[:] = [window]
        return len(run) == self.cap_k

    def capture(self, context, position):
        """Drop the packet and align on the preamble of the capturing window at position."""
        self.counters["capture"] += 1
        self.packets.append({"header": None, "good": False, "captured": True,
                             "header_start": context["header_start"],
                             "detection": context["detection"]})
        window = context["capture"][-1]
        t_prime = context["t_prime"]
        up_peak = (window.peak + context["f"] + t_prime) % self.n_chips
        # A_{j+h} = H_h + t' on the dropped packet's aligned grid stands for S_d.
        return self.acquire([window], position + t_prime, up_peak, self.cap_k, captured=True)

    def sync_step(self, window, context):
        u_prime = context["u_prime"]
        if context["sync_step"] == 0:
            # After the last allowed preamble window only the sync word counts.
            preamble_open = context["preamble"] < context["preamble_limit"]

            def label(k):
                if preamble_open and self.within_one(k, u_prime):
                    return "preamble"
                if self.within_one(k, self.s1 + u_prime):
                    return "s1"
                return "other"
            window.check_peak(label, "sync peak")
            outcome = label(window.peak)
            if outcome == "preamble":
                context["preamble"] += 1
                return "wait"
            if outcome == "s1":
                context["sync_step"] = 1
                return "wait"
            return "fail"

        label = lambda k: self.within_one(k, self.s2 + u_prime)
        window.check_peak(label, "sync peak")
        if label(window.peak):
            return "down"
        return "fail"

    def solve_offset(self, context):
        n_chips = self.n_chips
        first, second = context["down"]
        u_prime = context["u_prime"]
        stronger_second = second.peak_power > first.peak_power
        down_peak = second.peak if stronger_second else first.peak
        s = (u_prime + down_peak) % n_chips
        edge = abs(s - n_chips // 2) <= 1
        if first.peak != second.peak or edge:
            larger = max(first.peak_power, second.peak_power)
            if abs(first.peak_power - second.peak_power) <= MARGIN * larger:
                raise MarginalDecision(f"down windows at {first.start} tie within 1%")
        if s % 2:
            raise MarginalDecision(f"odd s = {s}: the offset is not an integer")
        if edge:
            f = s // 2 if stronger_second else s // 2 - n_chips // 2
        else:
            f = s // 2 if s // 2 <= n_chips // 4 else s // 2 - n_chips // 2
        context["f"] = f
        context["t_prime"] = u_prime - f
        context["t"] = signed_mod(context["up_peak"] - f, n_chips)
        context["edge"] = edge
        context["down_peaks"] = (first.peak, second.peak)

    # Header

    def header_done(self, context):
        width = self.sf - 2
        word = 0
        for h, value in enumerate(context["values"]):
            word |= tx.gray_encode(value) << (width * h)
        context["header"] = word
        header_start = context["header_start"]

        crc_ok = tx.crc8_bits(tx.word_bits(word, tx.HEADER_BITS)) == 0
        mod = word & 3
        m_code = (word >> 2) & 3
        reserved = (word >> 14) & 0xF
        padding = word >> tx.HEADER_BITS
        good = crc_ok and mod != 3 and m_code != 3 and reserved == 0 and padding == 0
        record = {"header": word, "good": good, "f": context["f"], "t": context["t"],
                  "header_start": header_start, "edge": context["edge"],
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
            "f": context["f"], "t": context["t"],
            "rssi": levels["rssi"], "rssi_range": levels["rssi_range"],
            "snr": levels["snr"], "snr_range": levels["snr_range"],
            "start": (self.index_start + header_start) % INDEX_MOD,
            "start_relative": header_start,
        })
        return True

    def ofdm_start(self, context, symbol):
        m = context["m"]
        return (context["header_start"] + tx.HEADER_SYMBOLS * self.n_chips
                + symbol * 9 * m // 8 + m // 8 - PREFIX_BACKOFF)

    # Payload

    def estimate_channel(self, context):
        m = context["m"]
        first, second = context["ofdm"]
        estimate = np.zeros(m, dtype=np.complex128)
        for k, value in zip(tx.used_subcarriers(m), tx.training_values(m)):
            estimate[k % m] = value * (first.spectrum[k % m] + second.spectrum[k % m]) / 2
        context["estimate"] = estimate

    def payload_symbol(self, context, window, symbol):
        if self.eq_capture:
            self.equalized_symbol(context, window, symbol)
            return
        values = llrs(window.spectrum, context["estimate"], context["m"], context["mod"],
                      self.llr_shift)
        context["llrs"].append(values)
        self.bursts.append({"type": "L", "channel": self.channel, "symbol": symbol,
                            "llrs": values})

    def equalized_symbol(self, context, window, symbol):
        z = equalized(window.spectrum, context["estimate"], context["m"])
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
