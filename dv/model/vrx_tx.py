"""Valetudinary-RX packet transmitter (chirp preamble, CSS header, OFDM payload)."""

import numpy as np

MOD_BPSK = 0
MOD_QPSK = 1
MOD_QAM16 = 2
BITS_PER_SUBCARRIER = {MOD_BPSK: 1, MOD_QPSK: 2, MOD_QAM16: 4}
M_CODES = {64: 0, 128: 1, 256: 2}
M_FROM_CODE = {code: m for m, code in M_CODES.items()}

CRC_POLY = 0x07
CRC_INIT = 0xFF
HEADER_FIELD_BITS = 18
HEADER_BITS = 26
HEADER_SYMBOLS = 8
MAX_SYMBOLS = 1024


# CSS chirps

def base_chirp(n_chips):
    n = np.arange(n_chips, dtype=np.float64)
    return np.exp(2j * np.pi * (n * n / (2 * n_chips) - n / 2))


def up_chirp(n_chips, shift=0):
    n = np.arange(n_chips, dtype=np.float64)
    return base_chirp(n_chips) * np.exp(2j * np.pi * shift * n / n_chips)


def down_chirp(n_chips):
    return np.conj(base_chirp(n_chips))


# Header word

def crc8_bits(bits):
    crc = CRC_INIT
    for bit in bits:
        feedback = ((crc >> 7) ^ bit) & 1
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def word_bits(word, count):
    return [(word >> i) & 1 for i in range(count)]


def header_crc(fields):
    return crc8_bits(word_bits(fields, HEADER_FIELD_BITS))


def header_word(mod, m_code, nsym_m1, reserved=0, crc_flip=0, padding=0, sf=7):
    fields = (mod & 3) | ((m_code & 3) << 2) | ((nsym_m1 & 0x3FF) << 4)
    fields |= (reserved & 0xF) << 14
    crc = header_crc(fields) ^ crc_flip
    word = fields
    for i in range(8):
        word |= ((crc >> (7 - i)) & 1) << (HEADER_FIELD_BITS + i)
    word |= padding << HEADER_BITS
    return word & ((1 << (HEADER_SYMBOLS * (sf - 2))) - 1)


def gray_encode(value):
    return value ^ (value >> 1)


def gray_decode(word):
    value = 0
    while word:
        value ^= word
        word >>= 1
    return value


def header_values(word, sf):
    width = sf - 2
    mask = (1 << width) - 1
    return [gray_decode((word >> (width * h)) & mask) for h in range(HEADER_SYMBOLS)]


# OFDM subcarrier map

def used_subcarriers(m):
    edge = 3 * m // 8
    return [k for k in range(-edge, edge + 1) if k != 0]


def pilot_subcarriers(m):
    return [k for k in used_subcarriers(m) if abs(k) % 8 == 4]


def data_subcarriers(m):
    return [k for k in used_subcarriers(m) if abs(k) % 8 != 4]


def lfsr_bits(count):
    state = 0x1FF
    out = []
    for _ in range(count):
        out.append((state >> 8) & 1)
        feedback = ((state >> 8) ^ (state >> 4)) & 1
        state = ((state << 1) & 0x1FF) | feedback
    return out


def training_values(m):
    bits = lfsr_bits(len(used_subcarriers(m)))
    return np.array([1.0 - 2.0 * bit for bit in bits])


def map_bits(mod, bits):
    bits = np.asarray(bits, dtype=np.int64)
    if mod == MOD_BPSK:
        return (1.0 - 2.0 * bits).astype(np.complex128)
    if mod == MOD_QPSK:
        pairs = bits.reshape(-1, 2)
        return ((1 - 2 * pairs[:, 0]) + 1j * (1 - 2 * pairs[:, 1])) / np.sqrt(2)
    if mod == MOD_QAM16:
        quads = bits.reshape(-1, 4)
        real = (1 - 2 * quads[:, 0]) * (1 + 2 * quads[:, 1])
        imag = (1 - 2 * quads[:, 2]) * (1 + 2 * quads[:, 3])
        return (real + 1j * imag) / np.sqrt(10)
    raise ValueError(f"no constellation for MOD {mod}")


def ofdm_symbol(m, values):
    """values are in increasing subcarrier order over the used subcarriers."""
    used = used_subcarriers(m)
    bins = np.zeros(m, dtype=np.complex128)
    for k, value in zip(used, values):
        bins[k % m] = value
    body = np.fft.ifft(bins) * m / np.sqrt(len(used))
    return np.concatenate([body[m - m // 8:], body])


def payload_values(m, mod, bits):
    data = map_bits(mod, bits)
    pilots = set(pilot_subcarriers(m))
    values = []
    position = 0
    for k in used_subcarriers(m):
        if k in pilots:
            values.append(1.0 + 0j)
        else:
            values.append(data[position])
            position += 1
    assert position == len(data)
    return values


def payload_bit_count(m, mod):
    return len(data_subcarriers(m)) * BITS_PER_SUBCARRIER[mod]


def random_payload(rng, m, mod, nsym):
    return rng.integers(0, 2, size=(nsym, payload_bit_count(m, mod)), dtype=np.int64)


# Whole packet

def packet(sf, s1, s2, mod, m, bits, header=None):
    """bits has one row of payload bits per OFDM symbol. A header word other
    than the one implied by mod, m and the symbol count can be forced to build
    packets with bad headers."""
    n_chips = 1 << sf
    nsym = len(bits)
    if header is None:
        header = header_word(mod, M_CODES[m], nsym - 1, sf=sf)

    parts = [up_chirp(n_chips)] * 8
    parts += [up_chirp(n_chips, s1), up_chirp(n_chips, s2)]
    parts += [down_chirp(n_chips)] * 2
    parts += [up_chirp(n_chips, 4 * value) for value in header_values(header, sf)]
    training = ofdm_symbol(m, training_values(m))
    parts += [training, training]
    for row in bits:
        parts.append(ofdm_symbol(m, payload_values(m, mod, row)))
    return np.concatenate(parts), header


def packet_length(sf, m, nsym):
    return 20 * (1 << sf) + (nsym + 2) * 9 * m // 8


# Waveform at any instant

def chirp_at(t, n_chips, shift=0):
    """Up-chirp with a cyclic shift at real instants t within [0, N).

    The frequency wraps from +B/2 to -B/2 where the shifted chirp does, with a
    continuous phase, so integer t gives exactly the samples of up_chirp.
    """
    u = np.asarray(t, dtype=np.float64) + shift
    u = np.where(u >= n_chips, u - n_chips, u)
    phase = u * u / (2 * n_chips) - u / 2 + shift / 2 - shift * shift / (2 * n_chips)
    return np.exp(2j * np.pi * phase)


def ofdm_at(t, m, values):
    """OFDM symbol with its prefix at real instants t within [0, 9M/8)."""
    k = np.array(used_subcarriers(m), dtype=np.float64)
    t = np.asarray(t, dtype=np.float64)
    phasors = np.exp(2j * np.pi * np.outer(t - m // 8, k) / m)
    return phasors @ np.asarray(values, dtype=np.complex128) / np.sqrt(len(k))


def packet_at(t, sf, s1, s2, mod, m, bits, header):
    """The packet of packet() as a continuous waveform, at real instants t in samples
    from its first sample, and zero outside it.

    Every chirp and OFDM symbol is its own closed form over its own span, so a clock
    offset or a fractional delay needs no interpolation between the samples.
    """
    n_chips = 1 << sf
    t = np.asarray(t, dtype=np.float64)
    y = np.zeros(len(t), dtype=np.complex128)

    # Preamble, sync word, down-chirps and header
    shifts = [0] * 8 + [s1, s2, None, None] + [4 * v for v in header_values(header, sf)]
    css = (t >= 0) & (t < 20 * n_chips)
    index = np.floor(np.where(css, t, 0) / n_chips).astype(np.int64)
    for number, shift in enumerate(shifts):
        where = css & (index == number)
        local = t[where] - number * n_chips
        if shift is None:
            y[where] = np.conj(chirp_at(local, n_chips))
        else:
            y[where] = chirp_at(local, n_chips, shift)

    # Training pair and payload
    span = 9 * m // 8
    symbols = [training_values(m)] * 2 + [payload_values(m, mod, row) for row in bits]
    start = 20 * n_chips
    ofdm = (t >= start) & (t < start + len(symbols) * span)
    index = np.floor(np.where(ofdm, t - start, 0) / span).astype(np.int64)
    for number in np.unique(index[ofdm]):
        where = ofdm & (index == number)
        y[where] = ofdm_at(t[where] - start - number * span, m, symbols[number])
    return y
