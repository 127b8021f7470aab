#!/usr/bin/env python3
"""Checks the model's pilot tracking against a fixed-point rendering of the specification."""

import math
import pathlib
import sys
import traceback

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import vrx_model as model  # noqa: E402
import vrx_track as track  # noqa: E402
import vrx_tx as tx  # noqa: E402

TURN = 1 << track.ANGLE_BITS
MANTISSA_LIMIT = 23170
results = []


def check(name):
    def register(function):
        results.append((name, function))
        return function
    return register


def exact_turns(value):
    return math.atan2(value.imag, value.real) / (2 * math.pi)


def angle_error(code, value):
    """Distance in 2^-24 turn between an angle code and the exact angle of value."""
    return abs(((code / TURN - exact_turns(value)) + 0.5) % 1.0 - 0.5) * TURN


# CORDIC

@check("vectoring is within 2 LSB of the exact angle all round the circle")
def vectoring_circle():
    rng = np.random.default_rng(1)
    for degrees in list(range(-180, 181, 5)) + list(rng.uniform(-180, 180, 500)):
        # The normalizing shift leaves the largest component at 2^14 or more
        radius = rng.uniform(2 ** 22, 2 ** 23 - 1)
        value = radius * np.exp(1j * math.radians(degrees))
        x, y = int(round(value.real)), int(round(value.imag))
        assert angle_error(track.cordic_vector(x, y), complex(x, y)) <= 2, degrees


@check("vectoring without the quarter-turn pre-rotation fails at 170 degrees")
def vectoring_needs_prerotation():
    value = 8000000 * np.exp(1j * math.radians(170))
    x, y = int(round(value.real)), int(round(value.imag))
    wrong = track.cordic_vector(x, y, prerotate=False) * 360 / TURN
    assert abs(wrong - 99.88) < 0.05, wrong
    assert angle_error(track.cordic_vector(x, y), complex(x, y)) <= 2


@check("rotation is within 2^-21 |p| + 2 of the exact rotation all round the circle")
def rotation_circle():
    rng = np.random.default_rng(2)
    for angle in list(range(-TURN // 2, TURN // 2, 1 << 18)) + list(rng.integers(-TURN // 2,
                                                                              TURN // 2, 500)):
        value = rng.uniform(0, 2 ** 30) * np.exp(2j * np.pi * rng.uniform())
        x, y = int(round(value.real)), int(round(value.imag))
        got = track.cordic_rotate(x, y, int(angle))
        exact = complex(x, y) * np.exp(2j * np.pi * int(angle) / TURN)
        assert abs(got - exact) <= 2 ** -21 * abs(exact) + 2, (angle, got, exact)


@check("normalizing shift rounds and brings the largest component into 16 bits")
def normalizing_shift():
    parts, shift = track.normalize([complex(65535, -3), complex(-40000, 1)])
    assert shift == 2 and parts == [(16384, -1), (-10000, 0)], (parts, shift)
    parts, shift = track.normalize([complex(32767, -32767)])
    assert shift == 0 and parts == [(32767, -32767)]
    # 65535 / 2 rounds up to 32768, which does not fit, so the shift is two
    assert track.normalize([complex(65535, 0)])[1] == 2


# Model against the fixed-point rendering

def payload(rng, m, mod, theta, tau, noise):
    """Integer H and Y of one payload symbol with common phase theta (turns) and a
    delay of tau samples since the training."""
    used = tx.used_subcarriers(m)
    estimate = np.zeros(m, dtype=np.complex128)
    spectrum = np.zeros(m, dtype=np.complex128)
    bits = tx.random_payload(rng, m, mod, 1)[0]
    values = tx.payload_values(m, mod, bits)
    gains = (0.3 + rng.uniform(size=len(used))) * np.exp(2j * np.pi * rng.uniform(size=len(used)))
    scale = 0.7 * MANTISSA_LIMIT / np.max(np.abs(gains))
    for k, value, gain in zip(used, values, gains):
        h = scale * gain
        y = h * value * np.exp(2j * np.pi * (theta - k * tau / m))
        y += noise * scale * (rng.standard_normal() + 1j * rng.standard_normal())
        estimate[k % m] = complex(round(h.real), round(h.imag))
        spectrum[k % m] = complex(round(y.real), round(y.imag))
    return spectrum, estimate


def cases():
    rng = np.random.default_rng(3)
    for m in (64, 128, 256):
        for mod in (tx.MOD_QPSK, tx.MOD_QAM16):
            for step in range(24):
                theta = step / 24 + rng.uniform(-0.02, 0.02)
                # 8 alpha up to 0.4 turn either way
                tau = rng.uniform(-0.4, 0.4) * m / 8 / track.PILOT_SPACING
                yield m, mod, theta, tau, rng


def compared(m, mod, spectrum, estimate, rotated):
    """LLRs and equalized words of the model and of the rotated products."""
    theta, alpha = track.pilot_angles(spectrum, estimate, m)
    rotation = track.derotation(m, theta, alpha)
    bins = [k % m for k in tx.data_subcarriers(m)]
    # A spectrum whose plain product with conj(H) is the rotated product
    fixed = np.zeros(m, dtype=np.complex128)
    fixed[bins] = rotated / np.conj(estimate[bins])
    # LLR scaling that puts a typical LLR near 40, as the cases do
    gain = np.abs(estimate[bins]) ** 2
    shift = int(round(math.log2(float(np.median(gain)) / 40)))
    expected = model.llrs(spectrum, estimate, m, mod, shift, rotation)
    got = model.llrs(fixed, estimate, m, mod, shift)
    words = model.equalized_words(model.equalized(spectrum, estimate, m, rotation))
    got_words = model.equalized_words(model.equalized(fixed, estimate, m))
    return expected, got, words, got_words


def within(expected, got, words, got_words):
    return (np.all(np.abs(got - expected) <= 2 + np.abs(expected) / 16)
            and np.all(np.abs(got_words - words) <= 16 + np.abs(words) / 128))


@check("fixed-point tracking stays within the LLR and capture tolerances of the model")
def model_against_fixed():
    worst = 0.0
    for m, mod, theta, tau, rng in cases():
        spectrum, estimate = payload(rng, m, mod, theta, tau, 0.01)
        rotated, _, _ = track.fixed_tracking(spectrum, estimate, m)
        expected, got, words, got_words = compared(m, mod, spectrum, estimate, rotated)
        assert within(expected, got, words, got_words), (m, mod, theta, tau)
        worst = max(worst, float(np.max(np.abs(got_words - words) / (16 + np.abs(words) / 128))))
    print(f"  worst equalized difference {worst:.2f} of the tolerance")


@check("tracking angles of the model and of the fixed-point rendering agree")
def angles_agree():
    for m, mod, theta, tau, rng in cases():
        spectrum, estimate = payload(rng, m, mod, theta, tau, 0.0)
        _, theta_code, eight_alpha = track.fixed_tracking(spectrum, estimate, m)
        theta_model, alpha_model = track.pilot_angles(spectrum, estimate, m)
        # The common phase is weighted by |H|^2, so theta is compared between the two,
        # and the slope against the delay that was put in.
        assert abs(((theta_code / TURN - theta_model) + 0.5) % 1 - 0.5) < 2 ** -14, (m, theta)
        slope = -8 * tau / m
        assert abs(eight_alpha / TURN - slope) < 2 ** -12, (m, tau)
        assert abs(8 * alpha_model - slope) < 2 ** -12, (m, tau)


@check("stepping the angle on data subcarriers alone leaves the tolerance (M = 64, tau = 0.5)")
def data_only_stepping_fails():
    rng = np.random.default_rng(4)
    m = 64
    spectrum, estimate = payload(rng, m, tx.MOD_QPSK, 0.1, 0.5, 0.0)
    theta, alpha = track.pilot_angles(spectrum, estimate, m)
    data = tx.data_subcarriers(m)
    # The same start, but one step per data subcarrier instead of per index
    start = theta - (3 * m // 8) * alpha
    wrong = np.exp(-2j * np.pi * (start + np.arange(len(data)) * alpha))
    bins = [k % m for k in data]
    rotated = spectrum[bins] * np.conj(estimate[bins]) * wrong
    expected, got, words, got_words = compared(m, tx.MOD_QPSK, spectrum, estimate, rotated)
    assert not within(expected, got, words, got_words)
    last = (data[-1] + 3 * m // 8 - (len(data) - 1)) * alpha * 360
    assert abs(abs(last) - 19.7) < 0.5, last


def main():
    passed = failed = 0
    for name, function in results:
        try:
            function()
            passed += 1
            print(f"PASS {name}")
        except Exception:
            failed += 1
            print(f"FAIL {name}\n{traceback.format_exc()}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
