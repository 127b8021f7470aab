#!/usr/bin/env python3
"""Write stim.txt and expect.txt of one test case from its JSON description."""

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import vrx_channel as channel  # noqa: E402
import vrx_model as model  # noqa: E402
import vrx_tx as tx  # noqa: E402

# Build name: NUM_CHANNELS, MAX_SF, INDEX_START
BUILDS = {
    "default": (8, 12, 0),
    "wrap": (8, 12, 0xC0000000 - 6000),
    "small": (1, 8, 0),
    "six9": (6, 9, 0),
}
MODULATIONS = {"BPSK": tx.MOD_BPSK, "QPSK": tx.MOD_QPSK, "QAM16": tx.MOD_QAM16}
MODULATION_NAMES = {value: name for name, value in MODULATIONS.items()}
Q88_LIMIT = 32767
# F, T and OFFSET may differ from the model by 2^-6 bin or sample (four Q11.8 steps).
OFFSET_TOLERANCE = 4

REG_ID = 0x000
REG_BUILD = 0x004
REG_TICK_CYCLES = 0x008
REG_IRQ_RAW = 0x010
REG_DROPPED_ABSENT = 0x040
REG_FFT_BUSY = 0x030
REG_FFT_CYCLES = 0x034
ID_VALUE = 0x56525801

CH_BASE = 0x400
CH_STRIDE = 0x80
CH_CONFIG = 0x00
CH_SYNC_WORD = 0x04
CH_THRESHOLD = 0x08
CH_NCO_FREQ = 0x0C
CH_GAIN = 0x10
CH_STATUS = 0x14
CH_HEADER = 0x18
CH_FREQ = 0x1C
CH_TIME = 0x20
CH_DETECT = 0x40
CH_SYNC_FAIL = 0x44
CH_HEADER_ERROR = 0x48
CH_PACKET = 0x4C
CH_CAPTURE = 0x50
CH_ABORT_OVERFLOW = 0x54
CH_ABORT_OVERRUN = 0x58
CH_SEARCH_SKIP = 0x5C
CH_DROPPED = 0x60
CH_SATURATED = 0x64
CH_PACKET_END = 0x68

DET_LOG2K = 2
ACTIVATION_CYCLES = 256
ACTIVATION_MARGIN = 200
CAP_K = 2
CAP_THR = 0x040


def job_cycles(sf):
    """Longest job of one transform of 2^sf points, read-out included."""
    log_length = max(sf, 8)
    length = 1 << log_length
    return 2 * length * (log_length + 2) + 24 * log_length + 64 + length // 2


def register_address(channel_number, offset):
    return CH_BASE + CH_STRIDE * channel_number + offset


def q_fixed(value, bits):
    return int(round(value * (1 << bits)))


RANK_CHECKPOINT = 0
RANK_SAMPLE = 1
RANK_EVENT = 2
RANK_DISABLE = 3
RANK_ENABLE = 4
OUTCOMES = ("complete", "overrun", "overflow", "any")
STATUS_OVERFLOW = 1


class Session:
    """One enable period of a channel: transmitted packets, samples and the model's answer."""

    def __init__(self, plan, spec, rng):
        self.plan = plan
        self.spec = spec
        self.rng = rng
        self.disable_at = spec.get("disable_at")
        self.dropped = spec.get("dropped", 0)
        self.reenable = spec.get("reenable", "after")
        # SF is a mode field, so a session may change it at its enable.
        self.sf = spec.get("sf", plan.sf)
        self.n_chips = 1 << self.sf
        if self.reenable not in ("after", "immediate"):
            raise ValueError(f"unknown reenable {self.reenable!r}")
        self.events = []
        self.retrain = spec.get("disable_in_retrain")
        if self.retrain is not None:
            self.plan_retrain_disable()
            return
        self.build_stream()
        self.receive()

    def plan_retrain_disable(self):
        """Disable the channel while the second training pair of its packet is queued or
        running: the packet is first received whole to find its training windows.

        FFT_BUSY is cleared when the last sample of the second training window arrives,
        and read back just before the disable. More than the longest job at M means that
        the first transform of that window has handed over, so job 2 has started, and less
        than three of the shortest means that job 3 has not ended. The case must keep
        other channels' windows out of this interval, which Case checks.
        """
        if self.disable_at is not None:
            raise ValueError("disable_in_retrain replaces disable_at")
        state = self.rng.bit_generator.state
        self.build_stream()
        self.receive()
        cut = [got for sent, got in zip(self.sent, [p for p in self.receiver.packets
                                                      if p["good"]])
               if sent["expect"] == "disabled"]
        if len(cut) != 1 or "training_windows" not in cut[0]:
            raise ValueError("disable_in_retrain needs one received packet marked disabled")
        m = cut[0]["m"]
        last_training_sample = cut[0]["training_windows"][1] + m - 1
        delay = -(-int(self.retrain["cycles"]) // self.plan.period)
        self.disable_at = last_training_sample + 1 + delay
        self.rng.bit_generator.state = state
        self.build_stream()
        self.receive()

        log_m = m.bit_length() - 1
        longest = 2 * m * (log_m + 2) + 24 * log_m + 64 + -(-4 * m // 7)
        shortest = 4 * m + 2 * m * (log_m - 1)
        self.retrain_interval = (last_training_sample, self.disable_at - 1)
        self.events = [(last_training_sample, f"W {REG_FFT_BUSY:03x} 00000000"),
                       (self.disable_at - 1, f"RR {REG_FFT_BUSY:03x} {longest + 1} "
                                             f"{3 * shortest - 1}")]

    def build_stream(self):
        # Optional packet keys: taps, delay, ppm, phase and slip_at (one sample dropped)
        # shape the channel; f_tolerance bounds |f - foff| of the model in bins,
        # offset_tolerance replaces the intent check's bound on f and the header start
        # where an echo pulls both,
        # advance is the e that the model must find, and erasures lets a zero LLR pass
        # where two near-equal paths leave a subcarrier in a notch;
        # tx_sync, mod_field, m_field, reserved, padding and crc_flip make the packet
        # fail on purpose, and expect then names the failure. A packet
        # may also start at an absolute sample ("at") and so overlap the one
        # before it.
        plan = self.plan
        pieces = []
        position = 0
        self.sent = []
        for number, packet in enumerate(self.spec["packets"]):
            if "at" in packet:
                position = packet["at"]
            position += packet.get("lead_in", 0)
            mod = MODULATIONS[packet["mod"]]
            m = packet["m"]
            bits = tx.random_payload(self.rng, m, mod, packet["nsym"])
            s1, s2 = packet.get("tx_sync", [plan.s1, plan.s2])
            m_field = packet.get("m_field", tx.M_CODES[m])
            header = tx.header_word(packet.get("mod_field", mod), m_field, packet["nsym"] - 1,
                                    reserved=packet.get("reserved", 0),
                                    crc_flip=packet.get("crc_flip", 0),
                                    padding=packet.get("padding", 0), sf=self.sf)
            wave, header = tx.packet(self.sf, s1, s2, mod, m, bits, header)
            nominal = len(wave)
            if "slip_at" in packet:
                wave = np.delete(wave, packet["slip_at"])
            taps = [(delay, complex(re, im)) for delay, re, im in packet.get("taps", [])]
            # The exact channel samples the sent waveform in closed form at the drifted
            # instants, which the sinc resampler cannot do across OFDM symbol boundaries.
            exact = plan.exact_channel and "slip_at" not in packet
            if exact:
                sent_at = lambda t, sent=(self.sf, s1, s2, mod, m, bits, header): \
                    tx.packet_at(t, *sent)
                wave = channel.sample_exact(sent_at, nominal, taps, packet.get("delay", 0.0),
                                            packet.get("ppm", 0.0))
            else:
                wave = channel.multipath(wave, taps)
                wave = channel.resample(wave, packet.get("delay", 0.0), packet.get("ppm", 0.0))
            # The draw is made even when the packet gives its carrier phase (turns), so
            # that the packets after it keep their samples.
            phase = self.rng.uniform()
            wave = channel.frequency_offset(wave, packet["foff"], self.n_chips,
                                            phase=packet.get("phase", phase))
            # ofdm_foff adds a residual offset to the OFDM part alone, as a CSS estimate
            # with that error would leave it.
            if "ofdm_foff" in packet:
                wave = channel.frequency_step(wave, packet["ofdm_foff"], self.n_chips,
                                              20 * self.n_chips)
            wave = wave * 10.0 ** (packet.get("level_db", 0.0) / 20.0)
            outcome = packet.get("outcome", "complete")
            if outcome not in OUTCOMES:
                raise ValueError(f"unknown outcome {outcome!r}")
            pieces.append((position, wave))
            self.sent.append({"number": number, "header": header, "bits": bits, "mod": mod,
                              "m": m, "start": position, "foff": packet["foff"],
                              "expect": packet.get("expect", "good"), "outcome": outcome,
                              "slip": "slip_at" in packet, "delay": packet.get("delay", 0.0),
                              "ppm": packet.get("ppm", 0.0),
                              "channel": "exact" if exact else "resampled",
                              "leading": leading_delay(taps),
                              "f_tolerance": packet.get("f_tolerance"),
                              "offset_tolerance": packet.get("offset_tolerance"),
                              "advance": packet.get("advance"),
                              "erasures": bool(packet.get("erasures", False)),
                              "noise_free": plan.snr_db is None})
            position += nominal
            self.sent[-1]["end"] = position
        self.stream_length = max(position + self.spec.get("tail", 0),
                                 (self.disable_at or 0) + self.dropped_span())
        self.length = self.stream_length if self.disable_at is None else self.disable_at

        stream = np.zeros(self.stream_length + 64, dtype=np.complex128)
        for start, wave in pieces:
            stop = min(start + len(wave), len(stream))
            stream[start:stop] += wave[:stop - start]
        stream = channel.nco_offset(stream[:self.stream_length], plan.nco_freq)
        if plan.snr_db is not None:
            stream += channel.awgn(self.rng, self.stream_length,
                                   channel.noise_power(1.0, plan.snr_db))
        for start, length, level in self.spec.get("interference", []):
            power = (float(level) / plan.amplitude) ** 2
            stream[start:start + length] += channel.awgn(self.rng, length, power)
        self.x_i, self.x_q = channel.to_int24(stream, plan.amplitude)

    def settle_samples(self):
        return -(-self.plan.settle_cycles() // self.plan.period)

    def dropped_span(self):
        """Samples of the stream that pass between the disable and the last dropped sample."""
        return self.settle_samples() + self.dropped if self.disable_at is not None else 0

    def dropped_samples(self):
        first = self.disable_at + self.settle_samples()
        return self.x_i[first:first + self.dropped], self.x_q[first:first + self.dropped]

    def receive(self):
        plan = self.plan
        y_i, y_q, saturated = model.ingest(self.x_i[:self.length], self.x_q[:self.length],
                                           plan.nco_freq, plan.gain)
        self.saturated = int(saturated.sum())
        self.ring = y_i.astype(np.float64) + 1j * y_q.astype(np.float64)
        self.receiver = model.Receiver(self.sf, plan.det_log2k, plan.par_thr, plan.s1, plan.s2,
                                       plan.llr_shift, plan.index_start, plan.bw, plan.number,
                                       plan.cap_k, plan.cap_thr, plan.eq_capture,
                                       complete_ofdm=plan.complete_ofdm,
                                       strict=plan.model_strict)
        self.bursts = self.receiver.run(self.ring)
        receiver = self.receiver
        if self.disable_at is None:
            if receiver.open_packet or receiver.final_state != model.STATE_SEARCH:
                raise ValueError(f"channel {plan.number}: the stream ends in state "
                                 f"{receiver.final_state}, lengthen the tail")
            return
        if receiver.open_packet:
            # A disable near the header end leaves the metadata to scheduling.
            symbols = len(receiver.open_context.get("llrs", [])) \
                + len(receiver.open_context.get("equalized", []))
            if symbols < 2 and len(receiver.open_context.get("ofdm", [])) < 2:
                raise ValueError(f"channel {plan.number}: disable at {self.disable_at} is too "
                                 "close to the header end")
        elif (receiver.final_state == model.STATE_HEADER
              and len(receiver.final_context.get("values", [])) >= tx.HEADER_SYMBOLS - 1):
            raise ValueError(f"channel {plan.number}: disable at {self.disable_at} is too "
                             "close to the header end")

    def packet_groups(self):
        """Bursts of every good header in order, with the outcome that applies to them."""
        receiver = self.receiver
        matches = self.match_packets()
        groups = []
        for record in [p for p in receiver.packets if p["good"]]:
            last = record.get("last_burst", len(self.bursts))
            sent = matches.get(id(record))
            outcome = sent["outcome"] if sent else "complete"
            if "last_burst" not in record:
                outcome = "disabled"
            groups.append((outcome, record, self.bursts[record["first_burst"]:last]))
        return groups

    def match_packets(self):
        """Map every good received header to the sent packet it belongs to."""
        good_sent = [p for p in self.sent if p["expect"] == "good"]
        cut = [p for p in self.sent if p["expect"] == "disabled"]
        good_received = [p for p in self.receiver.packets if p["good"]]
        return {id(got): sent for sent, got in zip(good_sent + cut, good_received)}

    def check_intent(self):
        problems = []
        n_chips = self.n_chips
        good_sent = [p for p in self.sent if p["expect"] == "good"]
        cut = [p for p in self.sent if p["expect"] == "disabled"]
        good_received = [p for p in self.receiver.packets if p["good"]]
        if not len(good_sent) <= len(good_received) <= len(good_sent) + len(cut):
            problems.append(f"{len(good_received)} good headers received, "
                            f"{len(good_sent)} sent")
        for sent, got in zip(good_sent + cut, good_received):
            if got["header"] != sent["header"]:
                problems.append(f"packet {sent['number']}: header {got['header']:x}, "
                                f"sent {sent['header']:x}")
                continue
            allowed = intent_tolerance(sent, n_chips)
            if sent["offset_tolerance"] is not None:
                allowed = sent["offset_tolerance"]
            # A packet may hold f to a tighter limit than the intent check's own
            f_allowed = allowed if sent["f_tolerance"] is None else min(allowed,
                                                                         sent["f_tolerance"])
            if abs(got["f"] - sent["foff"]) > f_allowed:
                problems.append(f"packet {sent['number']}: f {got['f']:.4f}, sent {sent['foff']}")
            if sent["advance"] is not None and got.get("advance") != sent["advance"]:
                problems.append(f"packet {sent['number']}: e {got.get('advance')}, the "
                                f"earliest path comes {sent['advance']} samples early")
            boundary = intended_boundary(sent, n_chips)
            if not sent["slip"] and abs(got["header_boundary"] - boundary) > allowed:
                problems.append(f"packet {sent['number']}: header start "
                                f"{got['header_boundary']:.3f}, sent {boundary:.3f}")
            if sent["noise_free"] and "equalized" in got:
                errors = equalized_errors(got["equalized"], sent)
                if errors:
                    problems.append(f"packet {sent['number']}: {errors} equalized symbols "
                                    "off their sent point")
            elif sent["noise_free"]:
                count = len(got["llrs"])
                bits = sent["bits"][:count].reshape(-1)
                values = np.concatenate(got["llrs"]) if count else 1 - 2 * bits
                wrong = (values < 0).astype(np.int64) != bits
                if sent["erasures"]:
                    wrong &= values != 0
                if np.any(wrong):
                    problems.append(f"packet {sent['number']}: {int(np.sum(wrong))} hard bit "
                                    "errors")
        counters = self.receiver.counters
        header_errors = sum(1 for p in self.sent if p["expect"] == "header_error")
        if counters["header_error"] < header_errors:
            problems.append("fewer header errors than bad headers sent")
        sync_fails = sum(1 for p in self.sent if p["expect"] == "sync_fail")
        if counters["sync_fail"] < sync_fails:
            problems.append("fewer sync failures than mismatched sync words sent")
        captures = sum(1 for p in self.sent if p["expect"] == "captured")
        if counters["capture"] != captures:
            problems.append(f"{counters['capture']} captures, {captures} intended")
        return [f"channel {self.plan.number}: {problem}" for problem in problems]


class ChannelPlan:
    """Settings and enable periods of one channel."""

    def __init__(self, spec, case, position, count):
        self.spec = spec
        self.number = spec.get("channel", 0)
        self.sf = spec["sf"]
        self.n_chips = 1 << self.sf
        self.bw = spec.get("bw", 0)
        self.period = case.gap << self.bw
        self.phase = spec.get("phase", position * case.gap // count)
        self.index_start = case.index_start
        self.s1, self.s2 = spec.get("sync_word", [16, 32])
        self.det_log2k = spec.get("det_log2k", DET_LOG2K)
        self.par_thr = spec.get("par_thr", 160)
        self.gain = spec["gain"]
        self.llr_shift = spec["llr_shift"]
        self.nco_freq = spec.get("nco_freq", 0)
        self.amplitude = spec["amplitude"]
        self.snr_db = spec.get("snr_db")
        self.cap_k = spec.get("cap_k", CAP_K)
        self.cap_thr = spec.get("cap_thr", CAP_THR)
        self.eq_capture = bool(spec.get("eq_capture", False))
        # Off only where a check compares with the receiver without the second training
        # pair, earliest-path placement and sample slip
        self.complete_ofdm = bool(spec.get("complete_ofdm", True))
        self.exact_channel = bool(spec.get("exact_channel", False))
        # Statistics runs take the model's decisions as they fall, near thresholds too.
        self.model_strict = bool(spec.get("model_strict", True))
        session_specs = spec.get("sessions") or [
            {key: spec[key] for key in ("packets", "tail", "interference", "events") if key in spec}]
        # Channels listed in a case draw from their own generator, so that one
        # channel's stream does not change when another is added.
        rng = np.random.default_rng([case.seed, self.number]) if "channels" in case.spec \
            else case.rng
        self.session_sfs = [session.get("sf", self.sf) for session in session_specs]
        self.sessions = [Session(self, session, rng) for session in session_specs]

    def settle_cycles(self):
        """Time for a disabled channel's last job to retire and the channel to go idle."""
        return 2 * job_cycles(self.largest_sf()) + 2000

    def largest_sf(self):
        return max(self.session_sfs)

    def config(self, sf=None):
        sf = self.session_sfs[0] if sf is None else sf
        return ((sf << 4) | (self.bw << 8) | (int(self.eq_capture) << 10) | (self.det_log2k << 12)
                | (self.cap_k << 16))

    def address(self, offset):
        return register_address(self.number, offset)

    def setup_lines(self):
        return [
            f"W {self.address(CH_CONFIG):03x} {self.config():08x}",
            f"W {self.address(CH_SYNC_WORD):03x} {(self.s2 << 16) | self.s1:08x}",
            f"W {self.address(CH_THRESHOLD):03x} {(self.cap_thr << 16) | self.par_thr:08x}",
            f"W {self.address(CH_NCO_FREQ):03x} {self.nco_freq % (1 << 32):08x}",
            f"W {self.address(CH_GAIN):03x} {(self.llr_shift << 16) | self.gain:08x}",
            f"W {self.address(CH_CONFIG):03x} {self.config() | 1:08x}",
        ]

    def schedule(self, add):
        """Add this channel's samples and mode changes to the case timeline."""
        time = self.phase
        packets_before = 0
        for number, session in enumerate(self.sessions):
            first = time
            for index in range(session.length):
                add(first + index * self.period, RANK_SAMPLE,
                    ("S", self.number, session.x_i[index], session.x_q[index]))
            for offset, packet in enumerate(session.spec["packets"]):
                if packet.get("checkpoint"):
                    following = session.spec["packets"][offset + 1:]
                    at = session.sent[offset]["end"] + (following[0].get("lead_in", 0)
                                                        if following else 0)
                    add(first + at * self.period, RANK_CHECKPOINT,
                        ("checkpoint", self, session, at, packets_before + offset))
            for event in session.spec.get("events", []):
                add(first + event["sample"] * self.period, RANK_EVENT, ("line", event["line"]))
            for sample, line in session.events:
                add(first + sample * self.period, RANK_EVENT, ("line", line))
            session.first_cycle = first
            packets_before += len(session.sent)
            if session.disable_at is None:
                continue

            last = first + (session.length - 1) * self.period
            following = self.sessions[number + 1] if number + 1 < len(self.sessions) else session
            add(last, RANK_DISABLE, ("line", f"W {self.address(CH_CONFIG):03x} "
                                             f"{self.config(session.sf):08x}"))
            if session.reenable == "immediate":
                add(last, RANK_ENABLE, ("line", f"W {self.address(CH_CONFIG):03x} "
                                                f"{self.config(following.sf) | 1:08x}"))
                time = last + self.settle_cycles() + ACTIVATION_CYCLES + ACTIVATION_MARGIN
                continue
            drop_i, drop_q = session.dropped_samples()
            drop_first = last + self.settle_cycles()
            for index in range(session.dropped):
                add(drop_first + index * self.period, RANK_SAMPLE,
                    ("S", self.number, drop_i[index], drop_q[index]))
            enable = drop_first + session.dropped * self.period
            if number + 1 < len(self.sessions):
                add(enable, RANK_DISABLE, ("line", f"W {self.address(CH_CONFIG):03x} "
                                                   f"{self.config(following.sf) | 1:08x}"))
            time = enable + ACTIVATION_CYCLES + ACTIVATION_MARGIN

    # Expectations

    def expect_lines(self):
        lines = []
        for session in self.sessions:
            groups = session.packet_groups()
            for outcome, record, bursts in groups:
                lines += group_lines(self.number, outcome, bursts,
                                     set(record.get("uncertain", [])))
        return lines

    def summary(self):
        """Counters, end status and interrupt bits the case implies, None where unknown."""
        totals = {key: 0 for key in ("detect", "sync_fail", "header_error", "packet",
                                     "packet_end", "capture", "abort_overrun",
                                     "abort_overflow")}
        unknown = set()
        # A channel that only loads the FFT may lose search windows when it is overloaded.
        if self.spec.get("search_skip") == "any":
            unknown |= {"search_skip", "overflow_flag"}
        last_status = 0
        last_good = None
        saturated = 0
        dropped = 0
        for session in self.sessions:
            counters = session.receiver.counters
            for key in ("detect", "sync_fail", "header_error", "capture"):
                totals[key] += counters[key]
            saturated += session.saturated
            dropped += session.dropped
            for outcome, record, bursts in session.packet_groups():
                if outcome == "any":
                    unknown |= {"packet", "packet_end", "abort_overrun", "status", "header",
                                "overflow_flag"}
                    continue
                totals["packet"] += 1
                totals["packet_end"] += 1
                last_good = record
                last_status = {"complete": model.STATUS_OK, "overrun": model.STATUS_OVERRUN,
                               "disabled": model.STATUS_DISABLED,
                               "overflow": STATUS_OVERFLOW}[outcome]
                if outcome == "overrun":
                    totals["abort_overrun"] += 1
                    unknown.add("overflow_flag")
                if outcome == "overflow":
                    # The grid after the abort starts at the starved window, so its skips vary.
                    totals["abort_overflow"] += 1
                    unknown.add("search_skip")
        final = self.sessions[-1].receiver.final_state
        if self.sessions[-1].disable_at is not None:
            final = model.STATE_IDLE
        irq = {
            "header": totals["packet"] > 0, "end": totals["packet_end"] > 0,
            "error": totals["sync_fail"] + totals["header_error"] > 0,
            "overflow": totals["abort_overflow"] > 0,
        }
        return {"totals": totals, "unknown": unknown, "last_status": last_status,
                "last_good": last_good, "saturated": saturated, "dropped": dropped,
                "final": final, "irq": irq}

    def counter_reads(self, counters, status, status_mask=0x7, unknown=()):
        reads = [
            ("detect", CH_DETECT),
            ("sync_fail", CH_SYNC_FAIL),
            ("header_error", CH_HEADER_ERROR),
            ("packet", CH_PACKET),
            ("packet_end", CH_PACKET_END),
            ("capture", CH_CAPTURE),
        ]
        lines = [f"R {self.address(offset):03x} {counters[key]:08x} ffffffff"
                 for key, offset in reads if key not in unknown]
        lines.append(f"R {self.address(CH_STATUS):03x} {status:08x} {status_mask:08x}")
        return lines

    def final_reads(self):
        summary = self.summary()
        totals = summary["totals"]
        unknown = summary["unknown"]
        # STATE, PENDING, OVERFLOW and the last end status
        mask = 0xF
        if "overflow_flag" not in unknown:
            mask |= 0x10
        if "status" not in unknown:
            mask |= 0xFF00
        status = summary["final"] | (summary["last_status"] << 8)
        if summary["irq"]["overflow"]:
            status |= 0x10
        lines = self.counter_reads(totals, status, mask, unknown)
        reads = [(CH_ABORT_OVERFLOW, totals["abort_overflow"]), (CH_DROPPED, summary["dropped"]),
                 (CH_SATURATED, summary["saturated"])]
        if "search_skip" not in unknown:
            reads.insert(1, (CH_SEARCH_SKIP, 0))
        if "abort_overrun" not in unknown:
            reads.insert(1, (CH_ABORT_OVERRUN, totals["abort_overrun"]))
        lines += [f"R {self.address(offset):03x} {value:08x} ffffffff" for offset, value in reads]

        last = summary["last_good"]
        if last is not None and "header" not in unknown:
            lines.append(f"R {self.address(CH_HEADER):03x} "
                         f"{last['header'] & 0x3FFFFFF:08x} 03ffffff")
            lines += offset_read(self.address(CH_FREQ), last["f_report"], OFFSET_TOLERANCE)
            lines += offset_read(self.address(CH_TIME), last["t_report"], OFFSET_TOLERANCE)
        return lines

    def irq_bits(self):
        summary = self.summary()
        irq = summary["irq"]
        value = (1 if irq["header"] else 0) | (2 if irq["end"] else 0) | (4 if irq["error"] else 0) \
            | (8 if irq["overflow"] else 0)
        mask = 0x7 if "overflow_flag" in summary["unknown"] else 0xF
        if "packet" in summary["unknown"]:
            mask &= ~0x3
        return value << (4 * self.number), mask << (4 * self.number)


def intent_tolerance(sent, n_chips):
    """How far f and the header start may sit from what was sent.

    The specification puts the noise-free error of the offset solution below 0.001 bin,
    and a sample clock offset eps adds a drift of (h_p + 1) N eps samples between the
    fine windows. We allow 0.05 bin or sample for noise on top.
    """
    padding_symbol = -(-tx.HEADER_BITS // (n_chips.bit_length() - 3))
    return 0.05 + (padding_symbol + 1) * n_chips * abs(sent["ppm"]) * 1e-6


def leading_delay(taps):
    """Delay of the reference path that the receiver follows."""
    if not taps:
        return 0
    strongest, amplitude = max(taps, key=lambda tap: abs(tap[1]))
    # A path within 6 dB 2 to 28 samples from the strongest forms a pair with it, the
    # largest such one, and the earlier path of the pair is the reference
    partners = [(abs(value), delay) for delay, value in taps
                if 2 * abs(value) > abs(amplitude) and 2 <= abs(delay - strongest) <= 28]
    if partners:
        return min(strongest, max(partners)[1])
    # Paths less than two samples apart merge into one peak, whose power centroid sits at
    # their energy-weighted mean delay
    merged = [(abs(value) ** 2, delay) for delay, value in taps if abs(delay - strongest) < 2]
    return sum(energy * delay for energy, delay in merged) / sum(energy for energy, _ in merged)


def intended_boundary(sent, n_chips):
    """Sample of the first header boundary as sent, through the delay and clock offset."""
    return sent["start"] + (12 * n_chips + sent["delay"] + sent["leading"]) \
        / (1 + sent["ppm"] * 1e-6)


def q8(value):
    return int(math.floor(value * 256 + 0.5))


def offset_read(address, value, tolerance):
    """R line of a Q11.8 register that compares only the bits above the tolerance band.

    The testbench reads with a mask, so we keep the bits that every value within the
    tolerance shares. A band across a carry boundary leaves fewer bits, and one across
    zero leaves none, so no line is written then.
    """
    low = (value - tolerance) % (1 << 32)
    high = (value + tolerance) % (1 << 32)
    for shift in range(33):
        if low >> shift == high >> shift and low <= high:
            break
    if shift >= 32:
        return []
    mask = (0xFFFFFFFF << shift) & 0xFFFFFFFF
    return [f"R {address:03x} {value % (1 << 32):08x} {mask:08x}"]


def group_lines(number, outcome, bursts, uncertain=()):
    """Expectation lines of one packet. A symbol whose window the hardware may place a
    sample apart is only counted, with a D line."""
    if outcome == "any":
        return [f"D {number} {len(bursts)}"]
    lines = []
    symbols = 0
    if outcome in ("overrun", "disabled", "overflow"):
        status = {"overrun": model.STATUS_OVERRUN, "disabled": model.STATUS_DISABLED,
                  "overflow": STATUS_OVERFLOW}[outcome]
        lines.append(f"X {number} {status}")
    else:
        status = None
    for burst in bursts:
        if burst["type"] == "M":
            rssi, rssi_tol = level_field(burst["rssi"], burst["rssi_range"])
            snr, snr_tol = level_field(burst["snr"], burst["snr_range"])
            # F, T and the header start in 2^-8 bin or sample
            start = q8(burst["start"]) % (model.INDEX_MOD << 8)
            lines.append(
                f"M {burst['channel']} {burst['sequence']} {burst['header']:07x} "
                f"{burst['sf']} {burst['bw']} {burst['f']} {OFFSET_TOLERANCE} "
                f"{burst['t']} {OFFSET_TOLERANCE} {rssi} {rssi_tol} {snr} {snr_tol} "
                f"{start} {OFFSET_TOLERANCE}")
            sequence = burst["sequence"]
        elif burst["type"] in ("L", "Z") and burst["symbol"] in uncertain:
            if status is not None:
                raise ValueError(f"channel {number}: a cut packet cannot skip symbol "
                                 f"{burst['symbol']}, move the cut")
            last = lines[-1].split() if lines else []
            if last[:2] == ["D", str(number)]:
                lines[-1] = f"D {number} {int(last[2]) + 1}"
            else:
                lines.append(f"D {number} 1")
            symbols += 1
        elif burst["type"] == "L":
            values = " ".join(str(int(v)) for v in burst["llrs"])
            lines.append(f"L {burst['channel']} {burst['symbol']} "
                         f"{len(burst['llrs'])} {values}")
            symbols += 1
        elif burst["type"] == "Z":
            values = " ".join(str(int(v)) for v in burst["words"])
            lines.append(f"Z {burst['channel']} {burst['symbol']} "
                         f"{len(burst['words']) // 2} {values}")
            symbols += 1
        elif status is None:
            lines.append(f"E {burst['channel']} {burst['status']} {burst['nsym']} "
                         f"{burst['sequence']}")
    # A cut packet ends with its own status and the symbols that made it out.
    if status is not None:
        lines.append(f"E {number} {status} {symbols} {sequence}")
    return lines


class Case:
    """A test case: channels with their packets, the input stream and the model's answer."""

    def __init__(self, spec):
        self.spec = spec
        self.name = spec["name"]
        self.num_channels, self.max_sf, self.index_start = BUILDS[spec["build"]]
        self.gap = spec["gap"]
        self.seed = spec["seed"]
        self.rng = np.random.default_rng(spec["seed"])
        channel_specs = spec.get("channels") or [{}]
        common = {key: value for key, value in spec.items() if key != "channels"}
        self.plans = []
        for position, own in enumerate(channel_specs):
            merged = dict(common)
            merged.update(own)
            plan = ChannelPlan(merged, self, position, len(channel_specs))
            if plan.number >= self.num_channels or plan.largest_sf() > self.max_sf:
                raise ValueError(f"{self.name}: channel {plan.number} at SF {plan.largest_sf()} "
                                 f"does not fit build {spec['build']}")
            self.plans.append(plan)
        numbers = [plan.number for plan in self.plans]
        if len(set(numbers)) != len(numbers):
            raise ValueError(f"{self.name}: a channel appears twice")

        # Single-channel views, kept for the sweeps in the self-checks
        first = self.plans[0].sessions[0]
        self.receiver = first.receiver
        self.sent = first.sent
        self.ring = first.ring
        self.n_chips = self.plans[0].n_chips
        self.bursts = first.bursts
        self.length = first.length

    def sessions(self):
        return [session for plan in self.plans for session in plan.sessions]

    def check_intent(self):
        return [problem for session in self.sessions() for problem in session.check_intent()]

    def expect_lines(self):
        lines = []
        for plan in self.plans:
            lines += plan.expect_lines()
        return lines

    def build_value(self):
        return self.num_channels | (self.max_sf << 4)

    def register_setup(self):
        lines = [
            f"R {REG_ID:03x} {ID_VALUE:08x} ffffffff",
            f"R {REG_BUILD:03x} {self.build_value():08x} 000000ff",
            f"W {REG_TICK_CYCLES:03x} {self.spec.get('tick_cycles', self.gap):08x}",
        ]
        for plan in self.plans:
            lines += plan.setup_lines()
        lines.append(f"C {ACTIVATION_CYCLES}")
        for plan in self.plans:
            lines.append(f"R {plan.address(CH_STATUS):03x} {model.STATE_SEARCH:08x} 00000007")
        return lines

    def timeline(self):
        events = []
        for plan in self.plans:
            plan.schedule(lambda time, rank, item: events.append((time, rank, len(events), item)))
        events.sort(key=lambda event: event[:3])
        self.check_retrain_intervals()
        return events

    def check_retrain_intervals(self):
        """No other channel's window may become ready from two of its jobs before the
        FFT_BUSY clear of a retrain disable up to the disable, so that the count holds
        only the disabled channel's training jobs."""
        for plan in self.plans:
            for session in plan.sessions:
                if getattr(session, "retrain_interval", None) is None:
                    continue
                first, last = [session.first_cycle + sample * plan.period
                               for sample in session.retrain_interval]
                for other in self.plans:
                    if other is plan:
                        continue
                    guard = 2 * job_cycles(other.largest_sf()) + 2000
                    for other_session in other.sessions:
                        for end, _, _ in other_session.receiver.timeline:
                            ready = other_session.first_cycle + (end - 1) * other.period
                            if first - guard <= ready <= last:
                                raise ValueError(
                                    f"{self.name}: a window of channel {other.number} is ready "
                                    f"at cycle {ready}, inside the retrain disable interval "
                                    f"{first - guard} to {last} of channel {plan.number}")

    def stim_lines(self):
        job = max(job_cycles(plan.largest_sf()) for plan in self.plans)
        settle = 4 * job + 2000
        lines = [f"# generated by gen_case.py from {self.name}.json, do not edit"]
        lines += self.register_setup()

        events = self.timeline()
        samples = [event for event in events if event[3][0] == "S"]
        first_period = next(plan.period for plan in self.plans if plan.number == samples[0][3][1])
        previous = samples[0][0] - first_period
        waits = 0
        stall_end = 0
        for time, rank, _, item in events:
            kind = item[0]
            if kind == "S":
                _, number, sample_i, sample_q = item
                lines.append(f"S {time - previous} {number} {int(sample_i) & 0xFFFFFF:06x} "
                             f"{int(sample_q) & 0xFFFFFF:06x}")
                previous = time
            elif kind == "line":
                lines.append(item[1])
                if item[1].startswith("K "):
                    stall_end = max(stall_end, time + int(item[1].split()[1]))
            else:
                _, plan, session, at, packet = item
                state, counters = session.receiver.status_at(at)
                if state != model.STATE_SEARCH:
                    raise ValueError(f"{self.name}: checkpoint at sample {at} is not in SEARCH")
                lines.append(f"# checkpoint after packet {packet}")
                lines.append(f"C {settle}")
                lines += plan.counter_reads(counters, state)
                waits += settle

        # Samples for channels the build does not have, dropped and counted
        absent = self.spec.get("absent_samples", 0)
        if absent:
            if self.num_channels >= 8:
                raise ValueError(f"{self.name}: build {self.spec['build']} has no absent channel")
            period = self.plans[0].period
            for index in range(absent):
                lines.append(f"S {period} {self.num_channels} {index:06x} {index:06x}")
            previous += absent * period

        finish = 8 * job + 100000 + max(stall_end - previous, 0)
        drain = 3 * job
        lines.append(f"F {finish}")
        lines.append(f"Q {drain}")
        if "occupancy_max" in self.spec:
            lines.append(f"O {self.spec['occupancy_max']}")
        for plan in self.plans:
            lines += plan.final_reads()
        lines.append(f"R {REG_DROPPED_ABSENT:03x} {absent:08x} ffffffff")
        irq_value = 0
        irq_mask = 0
        for plan in self.plans:
            value, mask = plan.irq_bits()
            irq_value |= value
            irq_mask |= mask
        lines.append(f"R {REG_IRQ_RAW:03x} {irq_value:08x} {irq_mask:08x}")
        lines.append("END")
        self.required_cycles = int((previous + first_period) * 1.1) + waits + finish + drain \
            + 20000
        return lines


def constellation(mod):
    width = tx.BITS_PER_SUBCARRIER[mod]
    rows = np.array([[(value >> i) & 1 for i in range(width)] for value in range(1 << width)])
    return tx.map_bits(mod, rows.reshape(-1))


def nearest_points(z, mod):
    points = constellation(mod)
    return points[np.argmin(np.abs(z[:, None] - points[None, :]), axis=1)]


def equalized_errors(symbols, sent):
    """Equalized subcarriers whose nearest constellation point is not the one sent."""
    errors = 0
    for z, bits in zip(symbols, sent["bits"]):
        errors += int(np.sum(~np.isclose(nearest_points(z, sent["mod"]),
                                         tx.map_bits(sent["mod"], bits))))
    return errors


def equalized_evm(session):
    """RMS error vector of the expected Q3.12 z against the sent points, per good packet."""
    report = []
    matches = session.match_packets()
    for record in [p for p in session.receiver.packets if p["good"] and "equalized" in p]:
        sent = matches.get(id(record))
        if sent is None:
            continue
        error = 0.0
        power = 0.0
        for z, bits in zip(record["equalized"], sent["bits"]):
            words = model.equalized_words(z)
            quantized = (words[0::2] + 1j * words[1::2]) / model.EQ_ONE
            points = tx.map_bits(sent["mod"], bits)
            error += float(np.sum(np.abs(quantized - points) ** 2))
            power += float(np.sum(np.abs(points) ** 2))
        report.append((sent, len(record["equalized"]), math.sqrt(error / power)))
    return report


def level_field(value, value_range):
    """Q8.8 value and tolerance covering the range plus 0.1 dB of reporting error."""
    low, high = value_range
    low = max(low - 0.1, -128.0) if math.isfinite(low) else -128.0
    high = min(high + 0.1, Q88_LIMIT / 256) if math.isfinite(high) else Q88_LIMIT / 256
    expected = min(max(q_fixed(value, 8), -Q88_LIMIT), Q88_LIMIT) \
        if math.isfinite(value) else Q88_LIMIT
    tolerance = max(expected - math.floor(low * 256), math.ceil(high * 256) - expected, 1)
    return expected, tolerance


# Exit status of --write-anyway when the model misses the case's intent
INTENT_STATUS = 3


def load_case(path):
    with open(path) as handle:
        return Case(json.load(handle))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="test case JSON")
    parser.add_argument("outdir", help="folder for stim.txt and expect.txt")
    parser.add_argument("--write-anyway", action="store_true",
                        help="write the files of a case with intent problems too, and "
                        f"exit with status {INTENT_STATUS}")
    args = parser.parse_args()

    case = load_case(args.case)
    problems = case.check_intent()
    if problems:
        for problem in problems:
            print(f"{case.name}: intent: {problem}", file=sys.stderr)
        if not args.write_anyway:
            return 1

    stim = case.stim_lines()
    if case.spec["max_cycles"] < case.required_cycles:
        print(f"{case.name}: max_cycles must be at least {case.required_cycles}",
              file=sys.stderr)
        return 1
    os.makedirs(args.outdir, exist_ok=True)
    with open(os.path.join(args.outdir, "stim.txt"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(args.outdir, "expect.txt"), "w") as handle:
        handle.write("\n".join(case.expect_lines()) + "\n")

    # EVM of the equalized output, for information
    for plan in case.plans:
        for session in plan.sessions:
            for sent, symbols, evm in equalized_evm(session):
                decibels = 20 * math.log10(evm) if evm > 0 else -math.inf
                print(f"{case.name}: ch {plan.number} session {plan.sessions.index(session)} "
                      f"packet {sent['number']} SF {session.sf} "
                      f"M {sent['m']} {MODULATION_NAMES[sent['mod']]}: EVM {100 * evm:.3f}% "
                      f"({decibels:.1f} dB) over {symbols} symbols")
    return INTENT_STATUS if problems else 0


if __name__ == "__main__":
    sys.exit(main())
