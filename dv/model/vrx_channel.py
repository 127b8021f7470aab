"""Channel impairments and conversion to 24-bit input samples."""

import numpy as np

FULL_SCALE = 1 << 23
SINC_HALF_LENGTH = 48


def frequency_offset(x, bins, n_chips, phase=0.0, start=0):
    """Rotate by a carrier offset given in CSS bins (B/N Hz), fractions allowed."""
    n = np.arange(start, start + len(x), dtype=np.float64)
    return x * np.exp(2j * np.pi * (bins * n / n_chips + phase))


def frequency_step(x, bins, n_chips, start):
    """Further carrier offset in CSS bins from sample start on, phase continuous."""
    n = np.maximum(np.arange(len(x), dtype=np.float64) - start, 0.0)
    return x * np.exp(2j * np.pi * bins * n / n_chips)


def nco_offset(x, frequency_word):
    """Carrier offset that an NCO word of the same value removes exactly."""
    n = np.arange(len(x), dtype=np.int64)
    phase = (n * frequency_word) % (1 << 32)
    return x * np.exp(2j * np.pi * phase / float(1 << 32))


def multipath(x, taps):
    """taps: (delay in samples, complex gain) pairs. The tail past the input is kept."""
    if not taps:
        return x.copy()
    longest = max(delay for delay, _ in taps)
    y = np.zeros(len(x) + longest, dtype=np.complex128)
    for delay, gain in taps:
        y[delay:delay + len(x)] += gain * x
    return y


def instant_count(length, delay, rate):
    """Receiver samples whose instants n rate - delay fall before the end of a signal of
    length samples.

    We take the ceiling, so the last instant inside the signal is kept. The floor left the
    last receiver sample of a delayed or drifted packet at zero.
    """
    return int(np.ceil((length + delay) / rate))


def resample(x, delay=0.0, ppm=0.0):
    """Band-limited resampling at receiver instants n (1 + ppm 1e-6) - delay.

    A Kaiser-windowed sinc of 2 x 48 taps is used. Integer delays without a
    clock offset take the exact shift instead.
    """
    if ppm == 0.0 and float(delay).is_integer():
        shift = int(delay)
        y = np.zeros(len(x) + max(shift, 0), dtype=np.complex128)
        if shift >= 0:
            y[shift:] = x
        else:
            y[:len(x) + shift] = x[-shift:]
        return y

    count = instant_count(len(x), delay, 1.0 + ppm * 1e-6)
    instants = np.arange(count, dtype=np.float64) * (1.0 + ppm * 1e-6) - delay
    window = np.kaiser(2 * SINC_HALF_LENGTH + 1, 8.0)
    y = np.zeros(count, dtype=np.complex128)
    padded = np.concatenate([np.zeros(SINC_HALF_LENGTH + 1), x, np.zeros(SINC_HALF_LENGTH + 1)])
    chunk = 4096
    for first in range(0, count, chunk):
        t = instants[first:first + chunk]
        base = np.floor(t).astype(np.int64)
        frac = t - base
        offsets = np.arange(-SINC_HALF_LENGTH, SINC_HALF_LENGTH + 1)
        index = base[:, None] + offsets[None, :] + SINC_HALF_LENGTH + 1
        valid = (index >= 0) & (index < len(padded))
        index = np.clip(index, 0, len(padded) - 1)
        kernel = np.sinc(offsets[None, :] - frac[:, None]) * window[None, :]
        y[first:first + chunk] = np.sum(np.where(valid, padded[index], 0) * kernel, axis=1)
    return y


def sample_exact(waveform, length, taps=(), delay=0.0, ppm=0.0):
    """Sample a continuous waveform through the taps at receiver instants
    n (1 + ppm 1e-6) - delay, with as many samples as multipath and resample give.

    waveform(t) evaluates the sent signal at real instants t. We use this rather than
    resample for OFDM under a clock offset, because an OFDM stream changes abruptly at
    every symbol boundary and the sinc kernel smears each boundary over its 48-sample
    half length, through the prefix and into the FFT window.
    """
    taps = list(taps) or [(0, 1.0)]
    longest = max(tap_delay for tap_delay, _ in taps)
    rate = 1.0 + ppm * 1e-6
    count = instant_count(length + max(longest, 0), delay, rate)
    instants = np.arange(count, dtype=np.float64) * rate - delay
    y = np.zeros(count, dtype=np.complex128)
    for tap_delay, gain in taps:
        y += gain * waveform(instants - tap_delay)
    return y


def awgn(rng, length, noise_power):
    scale = np.sqrt(noise_power / 2.0)
    return scale * (rng.standard_normal(length) + 1j * rng.standard_normal(length))


def noise_power(signal_power, snr_db):
    return signal_power / (10.0 ** (snr_db / 10.0))


def to_int24(x, amplitude=1.0):
    """Scale, round and saturate to 24-bit two's complement I and Q."""
    x = x * amplitude
    i = np.clip(np.round(x.real), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    q = np.clip(np.round(x.imag), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    return i, q
