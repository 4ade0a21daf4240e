# =============================================================================
# unit_ref.py : independent NumPy references for the accelerator checks
# =============================================================================

# These are written from textbook definitions, bit by bit or in floating
# point, and share no code with the C++ model.

import numpy as np

# =============================================================================
# Bits and words
# =============================================================================


def parity(value):
    return bin(int(value)).count("1") & 1


def bits_of(words, width=32):
    """Bits of each word, least significant first."""
    return [(int(w) >> k) & 1 for w in words for k in range(width)]


def words_of(bits, width=32):
    words = []
    for start in range(0, len(bits), width):
        chunk = bits[start:start + width]
        words.append(sum(int(b) << k for k, b in enumerate(chunk)))
    return words


# =============================================================================
# CRC, bit-serial division
# =============================================================================


def crc_bitwise(bits, poly, width, init=0, xorout=0):
    """Remainder of a bit sequence, first bit first, against a polynomial
    given without its leading term."""
    mask = (1 << width) - 1
    reg = init & mask
    for b in bits:
        feedback = ((reg >> (width - 1)) & 1) ^ (int(b) & 1)
        reg = (reg << 1) & mask
        if feedback:
            reg ^= poly & mask
    return reg ^ (xorout & mask)


# =============================================================================
# LFSR, Fibonacci form
# =============================================================================


def lfsr_sequence(seed, taps, length, count):
    """Output bits of a Fibonacci LFSR. The register holds `length` bits,
    the output is bit length-1, the new bit is the parity of seed & taps and
    enters at bit 0."""
    mask = (1 << length) - 1
    reg = seed & mask
    out = []
    for _ in range(count):
        new = parity(reg & taps)
        out.append(new)
        reg = ((reg << 1) | new) & mask
    return out


# =============================================================================
# Convolutional code and floating-point Viterbi
# =============================================================================


class Trellis:
    """Rate 1/n feed-forward code of constraint length K. The state holds
    the previous K-1 input bits. `register(state, bit)` gives the K-bit
    window that the generators are applied to, and `next_state(state, bit)`
    the following state; both are supplied by the caller, so any bit order
    a document fixes can be expressed."""

    def __init__(self, generators, constraint, register, next_state):
        self.generators = list(generators)
        self.states = 1 << (constraint - 1)
        self.outputs = np.zeros((self.states, 2, len(generators)), dtype=np.int64)
        self.next = np.zeros((self.states, 2), dtype=np.int64)
        for s in range(self.states):
            for b in range(2):
                window = register(s, b)
                self.next[s, b] = next_state(s, b)
                for k, g in enumerate(self.generators):
                    self.outputs[s, b, k] = parity(window & g)

    def encode(self, bits, state=0):
        out = []
        for b in bits:
            out.extend(int(x) for x in self.outputs[state, b])
            state = int(self.next[state, b])
        return out, state

    def decode(self, soft, count, start_state=None, end_state=None):
        """Maximum-likelihood decode of `count` bits from soft values, one
        per coded bit, positive meaning a 1 is likely, zero for an erased
        (punctured) bit. Correlation metric in floating point, full
        traceback."""
        n = len(self.generators)
        soft = np.asarray(soft, dtype=np.float64).reshape(count, n)
        # predecessors of every state: (state, bit) pairs that lead to it
        sources = [[] for _ in range(self.states)]
        for s in range(self.states):
            for b in range(2):
                sources[int(self.next[s, b])].append((s, b))
        pred = np.array([[p for p, _ in sources[s]] for s in range(self.states)])
        pbit = np.array([[b for _, b in sources[s]] for s in range(self.states)])
        sign = (2.0 * self.outputs - 1.0)[pred, pbit]          # states x 2 x n
        metric = np.zeros(self.states) if start_state is None else np.full(self.states, -np.inf)
        if start_state is not None:
            metric[start_state] = 0.0
        choice = np.zeros((count, self.states), dtype=np.int64)
        for t in range(count):
            candidate = metric[pred] + sign @ soft[t]
            pick = np.argmax(candidate, axis=1)
            choice[t] = pick
            metric = candidate[np.arange(self.states), pick]
        state = int(np.argmax(metric)) if end_state is None else end_state
        bits = np.zeros(count, dtype=np.int64)
        for t in range(count - 1, -1, -1):
            k = choice[t, state]
            bits[t] = self.input_of(int(pred[state, k]), state)
            state = int(pred[state, k])
        return bits

    def input_of(self, state, following):
        """Input bit of the branch from state to following."""
        return 0 if self.next[state, 0] == following else 1


def puncture(coded, pattern, n=2):
    """Keeps the coded bits whose pattern entry is 1; the pattern lists, per
    input bit period, n entries and repeats."""
    out = []
    period = len(pattern)
    for k, b in enumerate(coded):
        if pattern[k % period]:
            out.append(b)
    return out


def depuncture(received, pattern, total):
    """Puts zeros (erasures) back where the pattern removed coded bits."""
    out = []
    it = iter(received)
    period = len(pattern)
    for k in range(total):
        out.append(next(it) if pattern[k % period] else 0.0)
    return out


# =============================================================================
# Max-log soft demapping of square QAM in floating point
# =============================================================================


def pam_levels(bits_per_axis, gray):
    """Amplitude levels of one axis, -(M-1)..(M-1) step 2, and the bits
    of each level from the caller's Gray map."""
    m = 1 << bits_per_axis
    levels = np.arange(-(m - 1), m, 2, dtype=np.float64)
    labels = [gray(k) for k in range(m)]
    return levels, labels


def maxlog_axis(y, levels, labels, bits_per_axis):
    """Max-log LLR of each bit of one axis, as min distance to a 1 minus min
    distance to a 0, so positive means a 1 is likely."""
    llr = []
    for k in range(bits_per_axis):
        d0 = min((y - a) ** 2 for a, lab in zip(levels, labels) if not (lab >> k) & 1)
        d1 = min((y - a) ** 2 for a, lab in zip(levels, labels) if (lab >> k) & 1)
        llr.append(d0 - d1)
    return llr
