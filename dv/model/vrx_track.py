"""OFDM pilot tracking, fine frequency, sample slip and earliest-path placement."""

import numpy as np

import vrx_tx as tx

PHASE_MOD = 1 << 32
PILOT_SPACING = 8
SLIP_LIMIT = 0.5
# Drift within this many samples of the limit may be decided either way in the hardware
SLIP_MARGIN = 2.0 ** -8
# Slopes this close to the wrap of 8 alpha may come out on either side in the hardware
SLOPE_WRAP_MARGIN = 0.05
EARLIEST_PATH_RATIO = 1.0 / 16


def turns(value):
    return float(np.angle(value)) / (2 * np.pi)


def pilot_products(spectrum, estimate, m):
    """c_k = Y_k conj(H_k) over the pilots in increasing k."""
    bins = [k % m for k in tx.pilot_subcarriers(m)]
    return spectrum[bins] * np.conj(estimate[bins])


def pilot_sums(spectrum, estimate, m):
    """C over the pilots and S over neighbouring pilot pairs (k = -4 and +4 included)."""
    products = pilot_products(spectrum, estimate, m)
    common = complex(np.sum(products))
    pairs = complex(np.sum(products[1:] * np.conj(products[:-1])))
    return common, pairs


def pilot_angles(spectrum, estimate, m):
    """Common phase theta and slope alpha per subcarrier, both in turns."""
    common, pairs = pilot_sums(spectrum, estimate, m)
    return turns(common), turns(pairs) / PILOT_SPACING


def slope_near_wrap(alpha):
    return abs(abs(PILOT_SPACING * alpha) - 0.5) < SLOPE_WRAP_MARGIN


def derotation(m, theta, alpha):
    """Phasors that turn each data subcarrier by -(theta + k alpha)."""
    k = np.array(tx.data_subcarriers(m), dtype=np.float64)
    return np.exp(-2j * np.pi * (theta + k * alpha))


def drift(m, alpha):
    """Timing drift tau in samples since the training windows."""
    return -m * alpha


def slip_step(tau):
    """+1 moves the next window one sample later (slip), -1 one earlier (repeat)."""
    if tau > SLIP_LIMIT:
        return 1
    if tau < -SLIP_LIMIT:
        return -1
    return 0


def near_slip_limit(tau):
    return abs(abs(tau) - SLIP_LIMIT) < SLIP_MARGIN


def residual_frequency(first, second, m):
    """Frequency left after the generator, in turns per sample, from the phase that the
    second training transform has gained over the first 9M/8 samples earlier."""
    bins = [k % m for k in tx.used_subcarriers(m)]
    gained = complex(np.sum(second[bins] * np.conj(first[bins])))
    return turns(gained) / (9 * m // 8)


def corrected_word(nu, residual):
    """Generator frequency word with the residual removed as well."""
    return (nu - int(round(residual * PHASE_MOD))) % PHASE_MOD


def earliest_path(power, peak, m, margin=0.0):
    """Samples from the strongest path back to the earliest one.

    The earliest path is the lowest bin within M/8 below the down-chirp peak whose power
    exceeds 1/16 of the peak power. Returns the distance and whether any bin lies within
    margin of the threshold.
    """
    length = len(power)
    limit = EARLIEST_PATH_RATIO * power[peak]
    distance = 0
    close = False
    for back in range(1, m // 8 + 1):
        value = power[(peak - back) % length]
        if abs(value - limit) <= margin * limit:
            close = True
        if value > limit:
            distance = back
    return distance, close


# Fixed-point rendering of the pilot tracking steps, to check the float model against

ANGLE_BITS = 16
QUARTER = 1 << (ANGLE_BITS - 2)
CORDIC_STEPS = 16
PRODUCT_BITS = 16
GUARD_BITS = 4
# Arctangents carry four bits below the 2^-16 turn of the angles
ATAN_TABLE = [int(round(np.arctan(2.0 ** -i) / (2 * np.pi) * (1 << (ANGLE_BITS + GUARD_BITS))))
              for i in range(CORDIC_STEPS)]
CORDIC_GAIN = float(np.prod([np.sqrt(1 + 4.0 ** -i) for i in range(CORDIC_STEPS)]))


def wrap_angle(angle):
    """Signed angle in 2^-16 turn."""
    return (angle + (1 << (ANGLE_BITS - 1))) % (1 << ANGLE_BITS) - (1 << (ANGLE_BITS - 1))


def shift_round(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def normalize(values, bits=PRODUCT_BITS):
    """Shift every complex integer right by one amount, rounding half up, so that the
    largest component fits bits signed bits. Returns the shifted values and the shift."""
    limit = (1 << (bits - 1)) - 1
    shift = 0
    while True:
        parts = [(shift_round(int(v.real), shift), shift_round(int(v.imag), shift))
                 for v in values]
        if all(abs(re) <= limit and abs(im) <= limit for re, im in parts):
            return parts, shift
        shift += 1


def cordic_vector(x, y, prerotate=True):
    """Angle of x + jy in 2^-16 turn. With prerotate, a vector in the left half-plane is
    first turned by a quarter turn and the quarter is added to the angle."""
    quarters = 0
    if prerotate and x < 0:
        if y >= 0:
            x, y, quarters = y, -x, 1
        else:
            x, y, quarters = -y, x, -1
    x <<= GUARD_BITS
    y <<= GUARD_BITS
    angle = 0
    for i in range(CORDIC_STEPS):
        if y > 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + ATAN_TABLE[i]
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - ATAN_TABLE[i]
    return wrap_angle(quarters * QUARTER + shift_round(angle, GUARD_BITS))


def cordic_rotate(x, y, angle):
    """x + jy turned by angle (2^-16 turn): quarter turns from the top two bits of the
    angle, the rest by 16 iterations, and the gain removed at the end."""
    angle %= 1 << ANGLE_BITS
    for _ in range(angle >> (ANGLE_BITS - 2)):
        x, y = -y, x
    rest = (angle & (QUARTER - 1)) << GUARD_BITS
    x <<= GUARD_BITS
    y <<= GUARD_BITS
    for i in range(CORDIC_STEPS):
        if rest >= 0:
            x, y, rest = x - (y >> i), y + (x >> i), rest - ATAN_TABLE[i]
        else:
            x, y, rest = x + (y >> i), y - (x >> i), rest + ATAN_TABLE[i]
    scale = 1.0 / (CORDIC_GAIN * (1 << GUARD_BITS))
    return complex(round(x * scale), round(y * scale))


def fixed_tracking(spectrum, estimate, m):
    """Tracked products of the data subcarriers in increasing k, from integer Y and H.

    The angle starts at theta - (3M/8) alpha for k = -3M/8 and steps by alpha on every
    subcarrier index. alpha is 8 alpha shifted right by three, so the angle runs in
    2^-19 turn and is rounded to 2^-16 turn for each rotation.
    """
    pilots = pilot_products(spectrum, estimate, m)
    common = complex(np.sum(pilots))
    ((c_re, c_im),), _ = normalize([common])
    theta = cordic_vector(c_re, c_im)
    parts, _ = normalize(list(pilots))
    shifted = [complex(re, im) for re, im in parts]
    pairs = sum(b * a.conjugate() for a, b in zip(shifted[:-1], shifted[1:]))
    ((s_re, s_im),), _ = normalize([pairs])
    eight_alpha = cordic_vector(s_re, s_im)

    edge = 3 * m // 8
    angle = (theta << 3) - edge * eight_alpha
    data = set(tx.data_subcarriers(m))
    rotated = []
    for k in range(-edge, edge + 1):
        if k in data:
            p = spectrum[k % m] * np.conj(estimate[k % m])
            turn = -shift_round(angle, 3)
            rotated.append(cordic_rotate(int(p.real), int(p.imag), turn))
        angle += eight_alpha
    return np.array(rotated), theta, eight_alpha
