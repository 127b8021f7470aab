"""OFDM pilot tracking, fine frequency, sample slip and earliest-path placement."""

import itertools

import numpy as np

import vrx_tx as tx

PHASE_MOD = 1 << 32
PILOT_SPACING = 8
# DRIFT carries tau in 2^-8 sample, and a window moves when it passes 5/8 sample
DRIFT_BITS = 8
SLIP_LIMIT = 5 / 8
# DRIFT may differ from -M alpha by one LSB, and within two LSB of the limit the
# hardware may move the next window either way, so three LSB of the model's tau
SLIP_BAND = 3
# Slopes this close to the wrap of 8 alpha may come out on either side in the hardware
SLOPE_WRAP_MARGIN = 0.05
# A bin counts as a path when eight times its magnitude estimate passes the peak's
EARLIEST_PATH_FACTOR = 8
EARLY_FIRST = 2
EARLY_LAST = 32
# OTHER and the leading offset look at bins 2 to 28 either side of the peak
PATH_FIRST = 2
PATH_LAST = 28
# Bin 2 may hold the second lobe of one smeared peak, so it counts only within 2.5 dB
NEAR_NUMERATOR = 4
NEAR_DENOMINATOR = 3
# L V_i^2 > 16 T', 12 dB above the mean power of the bins outside the peak
SIGNIFICANCE = 16
PAIR_UNDECIDED = 0
# More near-equal neighbours than this around a path would take too long to enumerate
OPEN_LIMIT = 12
PAIR_NONE = 1
# FINE matches within two LSB of arg Z
FINE_TOLERANCE = 2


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
    """Slope alpha per subcarrier, then the common phase theta of the pilot products
    rotated by -k alpha, both in turns."""
    _, pairs = pilot_sums(spectrum, estimate, m)
    alpha = turns(pairs) / PILOT_SPACING
    k = np.array(tx.pilot_subcarriers(m), dtype=np.float64)
    products = pilot_products(spectrum, estimate, m)
    return turns(np.sum(products * np.exp(-2j * np.pi * k * alpha))), alpha


def slope_near_wrap(alpha):
    return abs(abs(PILOT_SPACING * alpha) - 0.5) < SLOPE_WRAP_MARGIN


def derotation(m, theta, alpha):
    """Phasors that turn each data subcarrier by -(theta + k alpha)."""
    k = np.array(tx.data_subcarriers(m), dtype=np.float64)
    return np.exp(-2j * np.pi * (theta + k * alpha))


def drift(m, alpha):
    """Timing drift tau in samples since the training windows."""
    return -m * alpha


def drift_code(tau):
    """DRIFT of a record: tau in 2^-8 sample, rounded half away from zero."""
    scaled = abs(tau) * (1 << DRIFT_BITS)
    return int(np.sign(tau)) * int(np.floor(scaled + 0.5))


def slip_step(tau):
    """+1 moves the next window one sample later (slip), -1 one earlier (repeat)."""
    code = drift_code(tau)
    limit = slip_limit_code()
    if code > limit:
        return 1
    if code < -limit:
        return -1
    return 0


def slip_limit_code():
    return int(round(SLIP_LIMIT * (1 << DRIFT_BITS)))


def slip_choices(tau):
    """Every step that the hardware may take after a symbol whose drift the model puts at tau."""
    scaled = tau * (1 << DRIFT_BITS)
    choices = {slip_step(tau)}
    for limit, step in ((slip_limit_code(), 1), (-slip_limit_code(), -1)):
        if abs(scaled - limit) <= SLIP_BAND:
            choices |= {0, step}
    return choices


# Slip decision on the filtered drift. The level L is the drift filtered with weight 1/8,
# in 2^-11 sample, so eight times it in DRIFT units: L = L - floor(L/8) + DRIFT at every
# payload record, with DRIFT limited to 2 samples, a move when L passes 8 x 160, and L
# corrected by 8 x 256 at a move. SLIP_RULE_SINGLE is the former rule on one DRIFT
# reading, for make slip-study.
SLIP_RULE_FILTERED = "filtered"
SLIP_RULE_SINGLE = "single"
SLIP_FILTER_SHIFT = 3
SLIP_DRIFT_CLIP = 512
SLIP_LEVEL_BITS = 14
# The hardware's level stays within 16 of the model's when every DRIFT is within one LSB,
# and an alternative placement is dropped once its level is within 8 of the model's
SLIP_LEVEL_BAND = 24
SLIP_LEVEL_MERGE = 8


def slip_level(level, tau):
    """Level after the payload record whose drift the model puts at tau."""
    code = max(-SLIP_DRIFT_CLIP, min(SLIP_DRIFT_CLIP, drift_code(tau)))
    return level - (level >> SLIP_FILTER_SHIFT) + code


def level_limit():
    return slip_limit_code() << SLIP_FILTER_SHIFT


def level_step(level):
    """+1 moves the next window one sample later (slip), -1 one earlier (repeat)."""
    if level > level_limit():
        return 1
    if level < -level_limit():
        return -1
    return 0


def level_choices(level):
    """Every step that the hardware may take from the model's level."""
    choices = {level_step(level)}
    for limit, step in ((level_limit(), 1), (-level_limit(), -1)):
        if abs(level - limit) <= SLIP_LEVEL_BAND:
            choices |= {0, step}
    return choices


# The slip count of the context saturates, and the window keeps moving
SLIP_COUNT_MAX = 127
SLIP_COUNT_MIN = -128


def slip_count(sigma, step):
    return max(SLIP_COUNT_MIN, min(SLIP_COUNT_MAX, sigma + step))


def level_moved(level, step):
    """A moved window reads one sample less drift, so the level drops by 8 x 256."""
    return level - step * ((1 << DRIFT_BITS) << SLIP_FILTER_SHIFT)


def training_mantissas(spectrum, exponent):
    """Integer mantissas of a training transform, X = mant 2^(e-4)."""
    scaled = spectrum * 2.0 ** (4 - exponent)
    return np.round(scaled.real).astype(np.int64), np.round(scaled.imag).astype(np.int64)


def training_product(first, second, m):
    """Z = sum Y2 conj(Y1) over the used subcarriers from the stored mantissas, each
    component of every product halved and rounded toward minus infinity first."""
    first_re, first_im = first
    second_re, second_im = second
    z_re = z_im = 0
    for k in tx.used_subcarriers(m):
        b = k % m
        a_re, a_im = int(first_re[b]), int(first_im[b])
        c_re, c_im = int(second_re[b]), int(second_im[b])
        z_re += (c_re * a_re + c_im * a_im) >> 1
        z_im += (c_im * a_re - c_re * a_im) >> 1
    return z_re, z_im


def training_phase(z_re, z_im):
    """psi in 2^-16 turn, rounded half up from the CORDIC's 2^-24 turn, with Z shifted so
    that its larger component has 23 bits. A small Z is shifted up, or the CORDIC would
    lose the 2-LSB match."""
    if z_re == z_im == 0:
        return 0
    shift = max(abs(z_re), abs(z_im)).bit_length() - (MANTISSA_BITS - 1)
    if shift < 0:
        return fine_code(cordic_vector(z_re << -shift, z_im << -shift))
    while True:
        x, y = shift_round(z_re, shift), shift_round(z_im, shift)
        if max(abs(x), abs(y)) < 1 << (MANTISSA_BITS - 1):
            return fine_code(cordic_vector(x, y))
        shift += 1


def fine_code(angle):
    """An angle in 2^-24 turn rounded half up to FINE's 2^-16 turn, signed."""
    drop = ANGLE_BITS - FINE_BITS
    code = ((angle % (1 << ANGLE_BITS)) + (1 << (drop - 1))) >> drop
    return (code + (1 << (FINE_BITS - 1))) % (1 << FINE_BITS) - (1 << (FINE_BITS - 1))


def divide_by_nine(value):
    """value / 9 as value/8 - value/64 + value/512 - value/4096 + value/32768, each term an
    arithmetic shift, so rounded toward minus infinity."""
    return (value >> 3) - (value >> 6) + (value >> 9) - (value >> 12) + (value >> 15)


def corrected_word(nu, psi, m):
    """nu_c - psi 2^19 / (9M) as a 32-bit word."""
    scaled = psi << (19 - (m.bit_length() - 1))
    return (nu - divide_by_nine(scaled)) % PHASE_MOD


def windowed_bins(spectrum):
    """Y[m] = X[m] - (X[m-1] + X[m+1]) / 4, the transform of the window 1 - cos(2 pi n/L) / 2."""
    return spectrum - (np.roll(spectrum, 1) + np.roll(spectrum, -1)) / 4


def magnitude_estimate(values):
    """max(A, A - A/8 + B/2) with A and B the larger and smaller of |Re| and |Im|."""
    parts = np.stack([np.abs(values.real), np.abs(values.imag)])
    larger = parts.max(axis=0)
    smaller = parts.min(axis=0)
    return np.maximum(larger, larger - larger / 8 + smaller / 2)


def early_map(spectrum, peak, margin=0.0, lead=0):
    """EARLY of a down window on the windowed bins and their magnitude estimate, k the peak
    of the plain power: bit i - 2 (i = 2 to 32) is set when 8 |Y[k - i]| > |Y[k]| and
    |Y[k - i]| is a local maximum, not below its nearer neighbour |Y[k - i + 1]| and above
    its farther one |Y[k - i - 1]|. With a leading offset l the map is shifted down by l
    bits, so that it counts from the leading bin k - l.

    With margin, also the bits that a relative error of that size in the magnitudes could
    flip, as a second map.
    """
    length = len(spectrum)
    magnitude = magnitude_estimate(windowed_bins(np.asarray(spectrum, dtype=np.complex128)))
    limit = magnitude[peak]

    def decided(back, slack):
        value = magnitude[(peak - back) % length]
        nearer = magnitude[(peak - back + 1) % length]
        farther = magnitude[(peak - back - 1) % length]
        return (EARLIEST_PATH_FACTOR * value > limit * (1 - slack)
                and value >= nearer * (1 - slack) and value > farther * (1 - slack))

    bits = 0
    close = 0
    for back in range(EARLY_FIRST, EARLY_LAST + 1):
        bit = 1 << (back - EARLY_FIRST)
        if decided(back, 0.0):
            bits |= bit
        if decided(back, margin) != decided(back, -margin):
            close |= bit
    return bits >> lead, close >> lead


def path_magnitudes(spectrum):
    """V of every bin: the magnitude estimate of the windowed bins."""
    return magnitude_estimate(windowed_bins(np.asarray(spectrum, dtype=np.complex128)))


def outcomes(larger, smaller, margin, or_equal=False):
    """The results that larger > smaller (or >=) may take in the hardware, where values
    within a relative margin of each other may compare either way."""
    nominal = bool(larger >= smaller) if or_equal else bool(larger > smaller)
    if margin > 0 and abs(larger - smaller) <= margin * max(abs(larger), abs(smaller)):
        return {True, False}
    return {nominal}


def both(*tests):
    if any(test == {False} for test in tests):
        return {False}
    if all(test == {True} for test in tests):
        return {True}
    return {True, False}


def other_path(magnitude, power, peak, direction, margin=0.0):
    """OTHER of a window with peak k and direction u, and every value that a relative error
    of margin in the magnitudes and powers could give.

    On each side the candidate is the largest local maximum V_i for i from 2 to 28, the
    nearest on a tie, with i = 2 only when 4 V_2 > 3 V_0. The larger candidate, the u side
    on a tie, is OTHER = +i or -i when 2 V_i > V_0 and L V_i^2 > 16 T'.
    """
    length = len(magnitude)
    v0 = magnitude[peak]
    rest = (power.sum() - power[peak] - power[(peak - 1) % length]
            - power[(peak + 1) % length])

    def passing(value, sign, i, slack):
        return {sign * i if result else 0
                for result in both(outcomes(2 * value, v0, slack),
                                   outcomes(length * value * value, SIGNIFICANCE * rest, slack))}

    def sides():
        return [[magnitude[(peak + sign * i * direction) % length] for i in range(PATH_LAST + 2)]
                for sign in (1, -1)]

    def candidates(values, falls, slack):
        """(V_i, side, i) of every local maximum, where falls[side][j] tells whether
        V_j > V_(j+1), and whether i = 2 may count."""
        found = []
        for side, sign in enumerate((1, -1)):
            for i in range(PATH_FIRST, PATH_LAST + 1):
                if falls[side][i - 1] or not falls[side][i]:
                    continue
                near = outcomes(NEAR_NUMERATOR * values[side][i], NEAR_DENOMINATOR * v0, slack)
                if i > PATH_FIRST or True in near:
                    found.append((values[side][i], sign, i, i > PATH_FIRST or near == {True}))
        return found

    values = sides()
    nominal_falls = [[values[side][j] > values[side][j + 1] for j in range(PATH_LAST + 1)]
                     for side in (0, 1)]
    nominal = 0
    exact = [c for c in candidates(values, nominal_falls, 0.0) if c[3]]
    if exact:
        value, sign, i, _ = max(exact, key=lambda c: (c[0], c[1], -c[2]))
        nominal = passing(value, sign, i, 0.0).pop()
    choices = {nominal}
    if margin <= 0:
        return nominal, choices

    # Neighbours within the margin may compare either way. Only those that can make a
    # path within 6 dB a maximum change OTHER, so the others keep the model's order.
    open_pairs = [(side, j) for side in (0, 1) for j in range(PATH_LAST + 1)
                  if len(outcomes(values[side][j], values[side][j + 1], margin)) > 1
                  and 2 * max(values[side][j], values[side][j + 1]) >= v0 * (1 - margin)]
    if len(open_pairs) > OPEN_LIMIT:
        return nominal, choices | {0} | {
            sign * i for side, sign in enumerate((1, -1)) for i in range(PATH_FIRST, PATH_LAST + 1)
            if 2 * values[side][i] >= v0 * (1 - margin)}
    for flips in itertools.product((False, True), repeat=len(open_pairs)):
        falls = [list(row) for row in nominal_falls]
        for (side, j), flip in zip(open_pairs, flips):
            falls[side][j] ^= flip
        found = candidates(values, falls, margin)
        largest = max((c[0] for c in found if c[3]), default=None)
        if largest is None:
            choices.add(0)
        for value, sign, i, _ in found:
            if largest is None or largest <= value * (1 + margin):
                choices |= passing(value, sign, i, margin)
    return nominal, choices


def leading_offset(magnitude, peak, direction, pair, others, margin=0.0):
    """l of a window with peak k, direction u and the job's PAIR, given the values that its
    OTHER may take (the model's first), and every l that a relative error of margin could
    give.

    PAIR 0 takes a positive OTHER. PAIR D from 2 to 28 compares A and B, the largest V_i
    either side for i in {D - 1, D, D + 1}, and takes the lowest i that gives A when
    A > B and 4 A > V_0. Any other PAIR keeps l = 0.
    """
    if pair == PAIR_UNDECIDED:
        nominal = max(others[0], 0)
        return nominal, {max(other, 0) for other in others}
    if not PATH_FIRST <= pair <= PATH_LAST:
        return 0, {0}
    length = len(magnitude)
    v0 = magnitude[peak]
    offsets = [i for i in (pair - 1, pair, pair + 1) if PATH_FIRST <= i <= PATH_LAST]
    above = [magnitude[(peak + i * direction) % length] for i in offsets]
    below = [magnitude[(peak - i * direction) % length] for i in offsets]
    a = max(above)
    b = max(below)
    nominal = offsets[above.index(a)] if a > b and 4 * a > v0 else 0
    passes = both(outcomes(a, b, margin), outcomes(4 * a, v0, margin))
    choices = {nominal}
    if False in passes:
        choices.add(0)
    if True in passes:
        choices |= {i for i, value in zip(offsets, above) if value >= a * (1 - margin)}
    return nominal, choices


def earliest_limit(m):
    """Largest e: the spread that the window placement serves, M/8 - M/64 - 1."""
    return m // 8 - m // 64 - 1


def earliest_path(early, m):
    """e: the largest i up to M/8 - M/64 - 1 whose bit of the EARLY map is set, or 0."""
    for back in range(min(earliest_limit(m), EARLY_LAST), EARLY_FIRST - 1, -1):
        if early >> (back - EARLY_FIRST) & 1:
            return back
    return 0


# Fixed-point rendering of the pilot tracking steps, to check the float model against

ANGLE_BITS = 24
FINE_BITS = 16
QUARTER = 1 << (ANGLE_BITS - 2)
CORDIC_STEPS = 24
# Pilot products are shifted into 16 bits, and the CORDIC's own mantissa has 24
PRODUCT_BITS = 16
MANTISSA_BITS = 24
GUARD_BITS = 4
# Arctangents carry four bits below the 2^-24 turn of the angles
ATAN_TABLE = [int(round(np.arctan(2.0 ** -i) / (2 * np.pi) * (1 << (ANGLE_BITS + GUARD_BITS))))
              for i in range(CORDIC_STEPS)]
CORDIC_GAIN = float(np.prod([np.sqrt(1 + 4.0 ** -i) for i in range(CORDIC_STEPS)]))


def wrap_angle(angle):
    """Signed angle in 2^-24 turn."""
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
    """Angle of x + jy in 2^-24 turn. With prerotate, a vector in the left half-plane is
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
    """x + jy turned by angle (2^-24 turn): quarter turns from the top two bits of the
    angle, the rest by 24 iterations, and the gain removed at the end."""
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
    2^-27 turn and is rounded to 2^-24 turn for each rotation.
    """
    pilots = pilot_products(spectrum, estimate, m)
    parts, _ = normalize(list(pilots))
    shifted = [complex(re, im) for re, im in parts]
    pairs = sum(b * a.conjugate() for a, b in zip(shifted[:-1], shifted[1:]))
    ((s_re, s_im),), _ = normalize([pairs], MANTISSA_BITS)
    eight_alpha = cordic_vector(s_re, s_im)

    # Common phase from the shifted pilot products turned by -k alpha
    edge = 3 * m // 8
    angle = (edge - PILOT_SPACING // 2) * eight_alpha
    common = 0j
    for value in shifted:
        common += cordic_rotate(int(value.real), int(value.imag), shift_round(angle, 3))
        angle -= PILOT_SPACING * eight_alpha
    ((c_re, c_im),), _ = normalize([common], MANTISSA_BITS)
    theta = cordic_vector(c_re, c_im)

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
