# =============================================================================
# wl_coding.py : bit coding shared by the workload framings
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Bits and bytes
# -----------------------------------------------------------------------------


def bytes_to_bits(data):
    """Least significant bit of each byte first."""
    if isinstance(data, (bytes, bytearray)):
        data = np.frombuffer(data, dtype=np.uint8)
    data = np.asarray(data, dtype=np.uint8)
    return np.unpackbits(data[:, None], axis=1, bitorder="little").reshape(-1).astype(np.uint8)


def bits_to_bytes(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.packbits(bits.reshape(-1, 8), axis=1, bitorder="little").reshape(-1)


def int_to_bits(value, width):
    return np.array([(value >> k) & 1 for k in range(width)], dtype=np.uint8)


def bits_to_int(bits):
    return int(sum(int(b) << k for k, b in enumerate(bits)))


# -----------------------------------------------------------------------------
# CRC, reflected input and output, processed bit by bit
# -----------------------------------------------------------------------------

CRC8 = (8, 0x07, 0x00, 0x00)
CRC16 = (16, 0x1021, 0xFFFF, 0x0000)
CRC32 = (32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF)


def crc(bits, spec):
    """CRC of a bit sequence, first bit first, MSB-first register."""
    width, poly, init, xorout = spec
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    reg = init
    for bit in bits:
        feedback = ((reg & top) != 0) ^ int(bit)
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly
    return reg ^ xorout


def crc_bits(bits, spec):
    """CRC appended as bits, MSB of the register first."""
    width = spec[0]
    value = crc(bits, spec)
    return np.array([(value >> (width - 1 - k)) & 1 for k in range(width)], dtype=np.uint8)


def crc_ok(bits, spec):
    width = spec[0]
    return np.array_equal(crc_bits(bits[:-width], spec), bits[-width:])


# -----------------------------------------------------------------------------
# Scrambler x^7 + x^4 + 1
# -----------------------------------------------------------------------------


def scrambler_sequence(seed, length):
    state = [(seed >> k) & 1 for k in range(7)]   # state[0] is x^1 ... state[6] is x^7
    out = np.zeros(length, dtype=np.uint8)
    for n in range(length):
        bit = state[6] ^ state[3]
        out[n] = bit
        state = [bit] + state[:6]
    return out


def scramble(bits, seed):
    return np.asarray(bits, dtype=np.uint8) ^ scrambler_sequence(seed, len(bits))


def recover_seed(first_seven):
    """State after the first seven outputs, for data whose first bits are zero.

    The first seven scrambled bits of a zero field are the scrambler outputs,
    and they fill the register, so the state after them is known. The state
    is then run back seven steps to give the seed."""
    state = [int(b) for b in first_seven[::-1]]   # newest output sits in state[0]
    for _ in range(7):
        # undo: new = [bit] + old[:6], bit = old[6] ^ old[3]
        bit = state[0]
        old = state[1:] + [0]
        old[6] = bit ^ old[3]
        state = old
    return sum(b << k for k, b in enumerate(state))


# -----------------------------------------------------------------------------
# Convolutional code, K = 7, generators 133 and 171 octal
# -----------------------------------------------------------------------------

K = 7
STATES = 1 << (K - 1)
G0 = 0o133
G1 = 0o171


def _parity(value):
    return bin(value).count("1") & 1


# Output bits for state s (the last six inputs, newest in bit 5) and input b
_OUT = np.zeros((STATES, 2, 2), dtype=np.uint8)
_NEXT = np.zeros((STATES, 2), dtype=np.int64)
for _state in range(STATES):
    for _bit in range(2):
        _reg = (_bit << 6) | _state
        _OUT[_state, _bit, 0] = _parity(_reg & G0)
        _OUT[_state, _bit, 1] = _parity(_reg & G1)
        _NEXT[_state, _bit] = _reg >> 1


def conv_encode(bits):
    state = 0
    out = np.zeros(2 * len(bits), dtype=np.uint8)
    for n, bit in enumerate(bits):
        out[2 * n] = _OUT[state, bit, 0]
        out[2 * n + 1] = _OUT[state, bit, 1]
        state = _NEXT[state, bit]
    return out


PUNCTURE = {
    (1, 2): np.array([1, 1], dtype=bool),
    (2, 3): np.array([1, 1, 1, 0], dtype=bool),
    (3, 4): np.array([1, 1, 1, 0, 0, 1], dtype=bool),
}


def puncture(coded, rate):
    pattern = PUNCTURE[rate]
    keep = np.resize(pattern, len(coded))
    return coded[keep]


def depuncture(llr, rate, info_bits):
    pattern = PUNCTURE[rate]
    keep = np.resize(pattern, 2 * info_bits)
    full = np.zeros(2 * info_bits)
    full[keep] = llr[:int(keep.sum())]
    return full


# Predecessor tables for the add-compare-select
_PREV = np.zeros((STATES, 2), dtype=np.int64)
_PREV_BIT = np.zeros(STATES, dtype=np.int64)
for _next in range(STATES):
    _PREV_BIT[_next] = _next >> 5
    _low = (_next << 1) & (STATES - 1)
    _PREV[_next] = [_low, _low | 1]
_SIGN0 = 1.0 - 2.0 * _OUT[_PREV, _PREV_BIT[:, None], 0]
_SIGN1 = 1.0 - 2.0 * _OUT[_PREV, _PREV_BIT[:, None], 1]


def viterbi(llr, terminated=True):
    """Soft-input decoder. Positive LLR means bit 0. One bit per two LLRs."""
    llr = np.asarray(llr, dtype=float).reshape(-1, 2)
    steps = len(llr)
    metric = np.full(STATES, -1e30)
    metric[0] = 0.0
    choice = np.zeros((steps, STATES), dtype=np.int8)
    for n in range(steps):
        branch = metric[_PREV] + _SIGN0 * llr[n, 0] + _SIGN1 * llr[n, 1]
        pick = np.argmax(branch, axis=1)
        choice[n] = pick
        metric = branch[np.arange(STATES), pick]
        metric -= metric.max()
    state = 0 if terminated else int(np.argmax(metric))
    bits = np.zeros(steps, dtype=np.uint8)
    for n in range(steps - 1, -1, -1):
        bits[n] = state >> 5
        state = _PREV[state, choice[n, state]]
    return bits


# -----------------------------------------------------------------------------
# Block interleaver, eight columns
# -----------------------------------------------------------------------------

COLUMNS = 8


def interleave_map(length):
    """Coded bit k goes to position out[k]."""
    k = np.arange(length)
    return (length // COLUMNS) * (k % COLUMNS) + k // COLUMNS


def interleave(bits):
    out = np.empty_like(bits)
    out[interleave_map(len(bits))] = bits
    return out


def deinterleave(values):
    return np.asarray(values)[interleave_map(len(values))]


# -----------------------------------------------------------------------------
# Gray-mapped square QAM with unit average power
# -----------------------------------------------------------------------------


def axis_label(level, width):
    """Label of an odd level (in units of d) on one axis, first bit first.

    The first bit is the sign. Each further bit j is set when the fold
    u_j = 2^(width - j) - |u_(j-1)|, starting from u_0 = level, is negative,
    which gives a Gray labelling that a folding demapper decides directly."""
    bits = [1 if level < 0 else 0]
    fold = level
    for j in range(1, width):
        fold = (1 << (width - j)) - abs(fold)
        bits.append(1 if fold < 0 else 0)
    return bits


def _axis_levels(width):
    """Level (in units of d) of each label word, the first bit most significant."""
    per_axis = 1 << width
    levels = np.empty(per_axis)
    for level in range(-(per_axis - 1), per_axis, 2):
        word = 0
        for bit in axis_label(level, width):
            word = (word << 1) | bit
        levels[word] = level
    return levels


def qam_scale(bits_per_symbol):
    if bits_per_symbol == 1:
        return 1.0
    order = 1 << bits_per_symbol
    return np.sqrt(2 * (order - 1) / 3)


def qam_map(bits, bits_per_symbol):
    bits = np.asarray(bits, dtype=np.int64)
    if bits_per_symbol == 1:
        return (1 - 2 * bits).astype(complex)
    width = bits_per_symbol // 2
    groups = bits.reshape(-1, 2, width)
    weights = 1 << np.arange(width - 1, -1, -1)
    words = (groups * weights).sum(axis=2)
    levels = _axis_levels(width)
    return (levels[words[:, 0]] + 1j * levels[words[:, 1]]) / qam_scale(bits_per_symbol)


def qam_demap(symbols, bits_per_symbol, weight):
    """Max-log LLRs, positive for bit 0, scaled by weight (gain over noise)."""
    symbols = np.asarray(symbols) * qam_scale(bits_per_symbol)
    weight = np.broadcast_to(np.asarray(weight, dtype=float), symbols.shape)
    if bits_per_symbol == 1:
        return (4 * symbols.real * weight)[:, None].reshape(-1)
    width = bits_per_symbol // 2
    levels = _axis_levels(width)
    codes = np.arange(1 << width)
    out = np.zeros((len(symbols), 2, width))
    for axis, values in enumerate((symbols.real, symbols.imag)):
        distance = (values[:, None] - levels[None, :]) ** 2
        for bit in range(width):
            is_one = ((codes >> (width - 1 - bit)) & 1).astype(bool)
            out[:, axis, bit] = distance[:, is_one].min(axis=1) - distance[:, ~is_one].min(axis=1)
    out *= weight[:, None, None] / qam_scale(bits_per_symbol) ** 2
    return out.reshape(-1)
