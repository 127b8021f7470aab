#!/usr/bin/env python3
"""Demand and interference bounds of the scheduler over the chains of a packet.

Evaluates the bounds of the specification (Scheduling, Start bound) for one
build and prints, per chain, the least slack between the time a window is
offered and its deadline, against R. Exits non-zero when a window is not shown
to be loaded before its overwrite point.
"""
import argparse
import math
import sys

import numpy as np

CYCLES = 1200        # cycles per sample of a 500 kHz channel
RECORD = 2048        # P, job end to the channel's next job written
ROUNDING = 2 * CYCLES
CHAINS = ('search', 'aligned', 'E1 with D1', 'DF or E2', 'header',
          'jobs 0 with 1', 'jobs 2 with 3', 'payload')


def css_cost(length):
    l = length.bit_length() - 1
    return 2 * length * (l + 2) + 24 * l + 135 + math.ceil(4 * length / 7)


def ofdm_cost(m_points):
    m = m_points.bit_length() - 1
    return (2 * m_points * (m + 1) + 24 * m + 64 + math.ceil(4 * m_points / 7)
            + 32 * m_points)


def load_cycles(length):
    return 4 * length + math.ceil(4 * length / 7)


class Build:
    def __init__(self, channels, max_sf, lead=True, serial=False):
        self.channels = channels
        self.max_sf = max_sf
        self.ring = 3 << (max(max_sf, 9) - 1)
        self.t_max = max(css_cost(1 << max_sf), ofdm_cost(256))
        self.lead_k = self.ring // 8
        self.lead = lead
        self.serial = serial


class Job:
    def __init__(self, start, length, kind, chain, train=None):
        self.start = start
        self.length = length
        self.kind = kind
        self.chain = chain
        self.train = train
        self.cost = css_cost(length) if kind == 'css' else ofdm_cost(length)
        self.weight = 2 * self.cost if chain == 'search' else self.cost

    def lead(self, build):
        if not build.lead:
            return 0
        if self.train == 0:
            return build.lead_k
        if self.train == 1:
            return build.lead_k + 9 * self.length // 8
        return 0


def packet(sf, m_points, t_c, edge, early, k_det=4, payload=6, serial=False):
    """Links of one packet with search before and after it, start in samples.

    With serial, the second window of every pair is a link of its own, queued
    on the record of the first (the order before the paired jobs).
    """
    n = 1 << sf
    links = [[Job(m * n, n, 'css', 'search')] for m in range(k_det + 3)]
    aligned = (k_det + 3) * n + n // 2
    count = (9 - k_det) + 2
    links += [[Job(aligned + m * n, n, 'css', 'aligned')] for m in range(count)]
    a_j = aligned + count * n
    links.append([Job(a_j - n // 4, n, 'css', 'E1 with D1'),
                  Job(a_j, n, 'css', 'E1 with D1')])
    third = a_j + 5 * n // 4 if edge else a_j + n - t_c
    links.append([Job(third, n, 'css', 'DF or E2')])
    links += [[Job(a_j + (2 + h) * n - t_c, n, 'css', 'header')] for h in range(8)]
    symbol = 9 * m_points // 8
    first = a_j + 2 * n - t_c - early + 8 * n + m_points // 8 - m_points // 64
    windows = [first + j * symbol for j in range(payload + 2)]
    links.append([Job(windows[0], m_points, 'ofdm', 'jobs 0 with 1', 0),
                  Job(windows[1], m_points, 'ofdm', 'jobs 0 with 1', 1)])
    links.append([Job(windows[0], m_points, 'ofdm', 'jobs 2 with 3', 2),
                  Job(windows[1], m_points, 'ofdm', 'jobs 2 with 3', 3)])
    links += [[Job(w, m_points, 'ofdm', 'payload')] for w in windows[2:]]
    after = windows[-1] + symbol
    links += [[Job(after + m * n, n, 'css', 'search')] for m in range(4)]
    if serial:
        links = [[job] for link in links for job in link]
    return links


def packets(max_sf, serial=False):
    for sf in range(7, max_sf + 1):
        n = 1 << sf
        for m_points in (64, 128, 256):
            for t_c in (-n // 4 - 1, 0, n // 4 + 1):
                for edge in (False, True):
                    for early in (0, m_points // 8):
                        yield ((sf, m_points, t_c, edge, early),
                               packet(sf, m_points, t_c, edge, early, serial=serial))


def window_sums(lower, upper, weights, spans, strict):
    """Largest weight of jobs with lower > t (or >= t) and upper <= t + x, per x."""
    best = np.zeros(len(spans))
    for t in np.unique(lower):
        pick = lower > t - 1e-9 if strict else lower >= t
        offset = upper[pick] - t
        order = np.argsort(offset)
        sums = np.concatenate([[0.0], np.cumsum(weights[pick][order])])
        best = np.maximum(best, sums[np.searchsorted(offset[order], spans, side='right')])
    return best


def interference(build, cases):
    spans = np.arange(0, 12 * build.ring)
    other = np.zeros(len(spans))
    for _, links in cases:
        jobs = [job for link in links for job in link]
        weight = np.array([job.weight for job in jobs], dtype=float)
        ready = np.array([job.start + job.length for job in jobs], dtype=float)
        first = np.array([job.start + build.ring + build.t_max / CYCLES for job in jobs])
        other = np.maximum(other, window_sums(first - 1e-6, ready, weight, spans, True))
    supply = spans * CYCLES - (build.t_max + (build.channels - 1) * other)
    return np.maximum.accumulate(supply), spans


def demand_bound(build, cases, offers):
    """R from jobs counted by their latest offer, not by the arrival of their data."""
    spans = np.arange(0, 12 * build.ring)
    demand = np.zeros(len(spans))
    for (_, links), offered in zip(cases, offers):
        jobs = [job for link in links for job in link]
        weight = np.array([job.weight for job in jobs], dtype=float)
        due = np.array([job.start + build.ring - job.lead(build) for job in jobs], dtype=float)
        demand = np.maximum(demand, window_sums(np.array(offered), due, weight, spans, False))
    need = build.t_max + ROUNDING + build.channels * demand
    late = np.nonzero(need > spans * CYCLES)[0]
    return int(late.max()) + 1 if len(late) else 0


def chain_pass(build, cases, r_bound, supply, spans):
    """Latest offer of every job, the least slack per chain and the windows not shown."""

    def span_for(work):
        i = np.searchsorted(supply, work, side='left')
        return spans[i] if i < len(spans) else math.inf

    least = {chain: math.inf for chain in CHAINS}
    failures = []
    offers = []
    for case, links in cases:
        back = -math.inf
        chain_jobs = []
        case_offers = []
        for link in links:
            offered = None
            for index, job in enumerate(link):
                last = index == len(link) - 1
                ready = job.start + job.length
                offered = max(ready, back) if index == 0 else max(ready, offered)
                case_offers.append(offered)
                due = job.start + build.ring - job.lead(build)
                chain_jobs.append((job, last))

                # Interference bound over the links before this one
                work = 0
                loaded = -math.inf
                for earlier, earlier_last in reversed(chain_jobs):
                    work += earlier.cost + (RECORD if earlier_last and earlier is not job else 0)
                    loaded = max(loaded, earlier.start + earlier.length + span_for(work))
                    if earlier.start < job.start - 3 * build.ring:
                        break
                loaded -= (job.cost - load_cycles(job.length)) / CYCLES

                shown = offered <= due - r_bound
                if shown:
                    loaded = min(loaded, due)
                if loaded > job.start + build.ring:
                    failures.append((job.chain, case))
                least[job.chain] = min(least[job.chain], due - offered)
                if last:
                    back = loaded + (job.cost - load_cycles(job.length) + RECORD) / CYCLES
        offers.append(case_offers)
    return least, failures, offers


def check(build):
    """Iterate R and the latest offers to a fixed point, from the arrival of the data."""
    cases = list(packets(build.max_sf, build.serial))
    supply, spans = interference(build, cases)
    offers = [[job.start + job.length for link in links for job in link] for _, links in cases]
    r_bound = demand_bound(build, cases, offers)
    for _ in range(20):
        least, failures, offers = chain_pass(build, cases, r_bound, supply, spans)
        following = demand_bound(build, cases, offers)
        if following <= r_bound:
            break
        r_bound = following
    return r_bound, least, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--channels', type=int, nargs='+', default=[8])
    parser.add_argument('--max-sf', type=int, nargs='+', default=[12])
    parser.add_argument('--no-lead', action='store_true',
                        help='give jobs 0 and 1 their own deadlines, for comparison')
    parser.add_argument('--serial', action='store_true',
                        help='queue the second window of each pair on the record of the '
                        'first, the order before the paired jobs, for comparison')
    args = parser.parse_args()
    status = 0
    for channels, max_sf in [(c, m) for m in args.max_sf for c in args.channels]:
        build = Build(channels, max_sf, not args.no_lead, args.serial)
        r_bound, least, failures = check(build)
        print(f'NUM_CHANNELS {build.channels} MAX_SF {max_sf}: RING_LEN {build.ring}, '
              f'T_max {build.t_max}, R {r_bound} samples')
        for chain in CHAINS:
            print(f'  {chain:15s} least slack at offer {math.floor(least[chain]):6d}')
        if failures:
            status = 1
            for chain, case in failures[:10]:
                print(f'  not shown: {chain} at (SF, M, T_c, edge, e) = {case}')
    return status


if __name__ == '__main__':
    sys.exit(main())
