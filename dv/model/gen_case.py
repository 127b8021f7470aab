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

BUILDS = {"default": 0, "wrap": 0xC0000000 - 6000}
MODULATIONS = {"BPSK": tx.MOD_BPSK, "QPSK": tx.MOD_QPSK, "QAM16": tx.MOD_QAM16}
Q88_LIMIT = 32767

REG_ID = 0x000
REG_BUILD = 0x004
REG_TICK_CYCLES = 0x008
REG_IRQ_RAW = 0x010
REG_DROPPED_ABSENT = 0x040
ID_VALUE = 0x56525801
BUILD_VALUE = 0xC8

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
CH_ABORT_OVERFLOW = 0x54
CH_ABORT_OVERRUN = 0x58
CH_SEARCH_SKIP = 0x5C
CH_DROPPED = 0x60
CH_SATURATED = 0x64
CH_PACKET_END = 0x68

DET_LOG2K = 2
ACTIVATION_CYCLES = 256
CAP_K = 2
CAP_THR = 0x040


def job_cycles(sf):
    """Longest job of one transform of 2^sf points, read-out included."""
    length = 1 << max(sf, 8)
    log_length = max(sf, 8)
    return 2 * length * (log_length + 2) + 24 * log_length + 64 + length // 2


def register_address(channel_number, offset):
    return CH_BASE + CH_STRIDE * channel_number + offset


def q_fixed(value, bits):
    return int(round(value * (1 << bits)))


class Case:
    """A test case: transmitted packets, input samples and the model's answer."""

    def __init__(self, spec):
        self.spec = spec
        self.name = spec["name"]
        self.sf = spec["sf"]
        self.n_chips = 1 << self.sf
        self.channel = spec.get("channel", 0)
        self.index_start = BUILDS[spec["build"]]
        self.gap = spec["gap"]
        self.s1, self.s2 = spec.get("sync_word", [16, 32])
        self.par_thr = spec.get("par_thr", 160)
        self.gain = spec["gain"]
        self.llr_shift = spec["llr_shift"]
        self.nco_freq = spec.get("nco_freq", 0)
        self.amplitude = spec["amplitude"]
        self.snr_db = spec.get("snr_db")
        self.rng = np.random.default_rng(spec["seed"])
        self.build_stream()
        self.receive()

    def build_stream(self):
        # Optional packet keys: taps, delay, ppm and slip_at (one sample dropped)
        # shape the channel; tx_sync, mod_field, reserved and crc_flip make the
        # packet fail on purpose, and expect then names the failure.
        pieces = []
        position = 0
        self.sent = []
        for number, packet in enumerate(self.spec["packets"]):
            position += packet["lead_in"]
            mod = MODULATIONS[packet["mod"]]
            m = packet["m"]
            bits = tx.random_payload(self.rng, m, mod, packet["nsym"])
            s1, s2 = packet.get("tx_sync", [self.s1, self.s2])
            header = tx.header_word(packet.get("mod_field", mod), tx.M_CODES[m],
                                    packet["nsym"] - 1, reserved=packet.get("reserved", 0),
                                    crc_flip=packet.get("crc_flip", 0), sf=self.sf)
            wave, header = tx.packet(self.sf, s1, s2, mod, m, bits, header)
            nominal = len(wave)
            if "slip_at" in packet:
                wave = np.delete(wave, packet["slip_at"])
            taps = [(delay, complex(re, im)) for delay, re, im in packet.get("taps", [])]
            wave = channel.multipath(wave, taps)
            wave = channel.resample(wave, packet.get("delay", 0.0), packet.get("ppm", 0.0))
            wave = channel.frequency_offset(wave, packet["foff"], self.n_chips,
                                            phase=self.rng.uniform())
            pieces.append((position, wave))
            self.sent.append({"number": number, "header": header, "bits": bits, "mod": mod,
                              "m": m, "start": position, "foff": packet["foff"],
                              "expect": packet.get("expect", "good"),
                              "slip": "slip_at" in packet,
                              "noise_free": self.snr_db is None})
            position += nominal
            self.sent[-1]["end"] = position
        self.length = position + self.spec["tail"]

        stream = np.zeros(self.length + 64, dtype=np.complex128)
        for start, wave in pieces:
            stream[start:start + len(wave)] += wave
        stream = channel.nco_offset(stream[:self.length], self.nco_freq)
        if self.snr_db is not None:
            stream += channel.awgn(self.rng, self.length, channel.noise_power(1.0, self.snr_db))
        for start, length, level in self.spec.get("interference", []):
            power = (float(level) / self.amplitude) ** 2
            stream[start:start + length] += channel.awgn(self.rng, length, power)
        self.x_i, self.x_q = channel.to_int24(stream, self.amplitude)

    def receive(self):
        y_i, y_q, self.saturated = model.ingest(self.x_i, self.x_q, self.nco_freq, self.gain)
        self.ring = y_i.astype(np.float64) + 1j * y_q.astype(np.float64)
        self.receiver = model.Receiver(self.sf, DET_LOG2K, self.par_thr, self.s1, self.s2,
                                       self.llr_shift, self.index_start, 0, self.channel)
        self.bursts = self.receiver.run(self.ring)
        if self.receiver.open_packet or self.receiver.final_state != model.STATE_SEARCH:
            raise ValueError(f"{self.name}: the stream ends in state "
                             f"{self.receiver.final_state}, lengthen the tail")

    def check_intent(self):
        """Compare what the model received with what was sent, return the problems."""
        problems = []
        good_sent = [p for p in self.sent if p["expect"] == "good"]
        good_received = [p for p in self.receiver.packets if p["good"]]
        if len(good_sent) != len(good_received):
            problems.append(f"{len(good_received)} good headers received, "
                            f"{len(good_sent)} sent")
        for sent, got in zip(good_sent, good_received):
            if got["header"] != sent["header"]:
                problems.append(f"packet {sent['number']}: header {got['header']:x}, "
                                f"sent {sent['header']:x}")
                continue
            if got["f"] != sent["foff"]:
                problems.append(f"packet {sent['number']}: f {got['f']}, sent {sent['foff']}")
            if not sent["slip"] and got["header_start"] != sent["start"] + 12 * self.n_chips:
                problems.append(f"packet {sent['number']}: header start {got['header_start']}")
            if sent["noise_free"]:
                hard = (np.concatenate(got["llrs"]) < 0).astype(np.int64)
                if not np.array_equal(hard, sent["bits"].reshape(-1)):
                    errors = int(np.sum(hard != sent["bits"].reshape(-1)))
                    problems.append(f"packet {sent['number']}: {errors} hard bit errors")
        header_errors = sum(1 for p in self.sent if p["expect"] == "header_error")
        if self.receiver.counters["header_error"] < header_errors:
            problems.append("fewer header errors than bad headers sent")
        sync_fails = sum(1 for p in self.sent if p["expect"] == "sync_fail")
        if self.receiver.counters["sync_fail"] < sync_fails:
            problems.append("fewer sync failures than mismatched sync words sent")
        return problems

    # Output files

    def expect_lines(self):
        lines = []
        for burst in self.bursts:
            if burst["type"] == "M":
                rssi, rssi_tol = level_field(burst["rssi"], burst["rssi_range"])
                snr, snr_tol = level_field(burst["snr"], burst["snr_range"])
                lines.append(
                    f"M {burst['channel']} {burst['sequence']} {burst['header']:07x} "
                    f"{burst['sf']} {burst['bw']} {burst['f'] * 64} 0 {burst['t'] * 64} 0 "
                    f"{rssi} {rssi_tol} {snr} {snr_tol} {burst['start']}")
            elif burst["type"] == "L":
                values = " ".join(str(int(v)) for v in burst["llrs"])
                lines.append(f"L {burst['channel']} {burst['symbol']} "
                             f"{len(burst['llrs'])} {values}")
            else:
                lines.append(f"E {burst['channel']} {burst['status']} {burst['nsym']} "
                             f"{burst['sequence']}")
        return lines

    def register_setup(self):
        c = self.channel
        config = (self.sf << 4) | (DET_LOG2K << 12) | (CAP_K << 16)
        lines = [
            f"R {REG_ID:03x} {ID_VALUE:08x} ffffffff",
            f"R {REG_BUILD:03x} {BUILD_VALUE:08x} 000000ff",
            f"W {REG_TICK_CYCLES:03x} {self.gap:08x}",
            f"W {register_address(c, CH_CONFIG):03x} {config:08x}",
            f"W {register_address(c, CH_SYNC_WORD):03x} {(self.s2 << 16) | self.s1:08x}",
            f"W {register_address(c, CH_THRESHOLD):03x} {(CAP_THR << 16) | self.par_thr:08x}",
            f"W {register_address(c, CH_NCO_FREQ):03x} {self.nco_freq % (1 << 32):08x}",
            f"W {register_address(c, CH_GAIN):03x} {(self.llr_shift << 16) | self.gain:08x}",
            f"W {register_address(c, CH_CONFIG):03x} {config | 1:08x}",
            f"C {ACTIVATION_CYCLES}",
            f"R {register_address(c, CH_STATUS):03x} {model.STATE_SEARCH:08x} 00000007",
        ]
        return lines

    def counter_reads(self, counters, status, status_mask=0x7):
        c = self.channel
        reads = [
            (CH_DETECT, counters["detect"]),
            (CH_SYNC_FAIL, counters["sync_fail"]),
            (CH_HEADER_ERROR, counters["header_error"]),
            (CH_PACKET, counters["packet"]),
            (CH_PACKET_END, counters["packet_end"]),
        ]
        lines = [f"R {register_address(c, offset):03x} {value:08x} ffffffff"
                 for offset, value in reads]
        lines.append(f"R {register_address(c, CH_STATUS):03x} {status:08x} {status_mask:08x}")
        return lines

    def final_reads(self):
        c = self.channel
        receiver = self.receiver
        # STATE, PENDING, OVERFLOW and the last end status, which is OK or never written
        lines = self.counter_reads(receiver.counters, receiver.final_state, 0xFF1F)
        zero = [CH_ABORT_OVERFLOW, CH_ABORT_OVERRUN, CH_SEARCH_SKIP, CH_DROPPED]
        lines += [f"R {register_address(c, offset):03x} 00000000 ffffffff" for offset in zero]
        lines.append(f"R {register_address(c, CH_SATURATED):03x} "
                     f"{int(self.saturated.sum()):08x} ffffffff")
        lines.append(f"R {REG_DROPPED_ABSENT:03x} 00000000 ffffffff")

        good = [p for p in receiver.packets if p["good"]]
        if good:
            last = good[-1]
            lines.append(f"R {register_address(c, CH_HEADER):03x} "
                         f"{last['header'] & 0x3FFFFFF:08x} 03ffffff")
            lines.append(f"R {register_address(c, CH_FREQ):03x} "
                         f"{(last['f'] * 64) % (1 << 32):08x} ffffffff")
            lines.append(f"R {register_address(c, CH_TIME):03x} "
                         f"{(last['t'] * 64) % (1 << 32):08x} ffffffff")
        irq = ((1 if receiver.irq["header"] else 0) | (2 if receiver.irq["end"] else 0)
               | (4 if receiver.irq["error"] else 0))
        lines.append(f"R {REG_IRQ_RAW:03x} {irq << (4 * c):08x} {0xF << (4 * c):08x}")
        return lines

    def stim_lines(self):
        spec = self.spec
        job = job_cycles(self.sf)
        settle = 4 * job + 2000
        checkpoints = {}
        for number, packet in enumerate(spec["packets"]):
            if packet.get("checkpoint"):
                following = spec["packets"][number + 1:]
                at = self.sent[number]["end"] + (following[0]["lead_in"] if following else 0)
                checkpoints[at] = number

        lines = [f"# generated by gen_case.py from {self.name}.json, do not edit"]
        lines += self.register_setup()
        waits = 0
        for index in range(self.length):
            if index in checkpoints:
                state, counters = self.receiver.status_at(index)
                if state != model.STATE_SEARCH:
                    raise ValueError(f"{self.name}: checkpoint at sample {index} is not in SEARCH")
                lines.append(f"# checkpoint after packet {checkpoints[index]}")
                lines.append(f"C {settle}")
                lines += self.counter_reads(counters, state)
                waits += settle
            lines.append(f"S {self.gap} {self.channel} {int(self.x_i[index]) & 0xFFFFFF:06x} "
                         f"{int(self.x_q[index]) & 0xFFFFFF:06x}")

        finish = 8 * job + 100000
        drain = 3 * job
        lines.append(f"F {finish}")
        lines.append(f"Q {drain}")
        lines += self.final_reads()
        lines.append("END")
        self.required_cycles = int(self.length * self.gap * 1.1) + waits + finish + drain + 20000
        return lines


def level_field(value, value_range):
    """Q8.8 value and tolerance covering the range plus 0.1 dB of reporting error."""
    low, high = value_range
    low = max(low - 0.1, -128.0) if math.isfinite(low) else -128.0
    high = min(high + 0.1, Q88_LIMIT / 256) if math.isfinite(high) else Q88_LIMIT / 256
    expected = min(max(q_fixed(value, 8), -Q88_LIMIT), Q88_LIMIT) \
        if math.isfinite(value) else Q88_LIMIT
    tolerance = max(expected - math.floor(low * 256), math.ceil(high * 256) - expected, 1)
    return expected, tolerance


def load_case(path):
    with open(path) as handle:
        return Case(json.load(handle))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="test case JSON")
    parser.add_argument("outdir", help="folder for stim.txt and expect.txt")
    args = parser.parse_args()

    case = load_case(args.case)
    problems = case.check_intent()
    if problems:
        for problem in problems:
            print(f"{case.name}: {problem}", file=sys.stderr)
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
    return 0


if __name__ == "__main__":
    sys.exit(main())
