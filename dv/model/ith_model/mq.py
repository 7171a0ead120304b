"""Binary arithmetic coder: encoder with terminated lengths, and decoder."""

import bisect

QE = [0x5601, 0x3401, 0x1801, 0x0AC1, 0x0521, 0x0221, 0x5601, 0x5401, 0x4801, 0x3801,
      0x3001, 0x2401, 0x1C01, 0x1601, 0x5601, 0x5401, 0x5101, 0x4801, 0x3801, 0x3401,
      0x3001, 0x2801, 0x2401, 0x2201, 0x1C01, 0x1801, 0x1601, 0x1401, 0x1201, 0x1101,
      0x0AC1, 0x09C1, 0x08A1, 0x0521, 0x0441, 0x02A1, 0x0221, 0x0141, 0x0111, 0x0085,
      0x0049, 0x0025, 0x0015, 0x0009, 0x0005, 0x0001, 0x5601]
NMPS = [1, 2, 3, 4, 5, 38, 7, 8, 9, 10, 11, 12, 13, 29, 15, 16, 17, 18, 19, 20, 21, 22,
        23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42,
        43, 44, 45, 45, 46]
NLPS = [1, 6, 9, 12, 29, 33, 6, 14, 14, 14, 17, 18, 20, 21, 14, 14, 15, 16, 17, 18, 19,
        19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38,
        39, 40, 41, 42, 43, 46]
SWITCH = [1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 1] + [0] * 32

CONTEXTS = 19


def new_contexts():
    """Context states [index, mps] at the start of a group."""
    return [[0, 0] for _ in range(CONTEXTS)]


class Cutoff:
    __slots__ = ('emitted', 'waiting_bits', 'waiting', 'c', 'ct', 'a', 'chunk', 'length')

    def __init__(self, emitted, waiting_bits, waiting, c, ct, a, chunk):
        self.emitted, self.waiting_bits, self.waiting = emitted, waiting_bits, waiting
        self.c, self.ct, self.a, self.chunk = c, ct, a, chunk
        self.length = None


class Encoder:
    """One codeword. `bits[i]` is the number of value bits that byte i carries."""

    def __init__(self):
        self.a = 0x8000
        self.c = 0
        self.ct = 12
        self.b = 0
        self.waiting_bits = 0        # 0 while no byte is waiting
        self.data = bytearray()
        self.bits = []
        self.cutoffs = []
        self.bins = 0
        self.shifts = 0
        self.flushed = False

    def _emit(self):
        if self.waiting_bits:
            self.data.append(self.b)
            self.bits.append(self.waiting_bits)

    def _byteout(self):
        if self.waiting_bits and self.b == 0xFF:
            self._emit()
            self.b, self.c, self.ct, self.waiting_bits = self.c >> 20, self.c & 0xFFFFF, 7, 7
            return
        if self.c >= 0x8000000:
            # The carry has gone into B, so bit 27 is cleared before the next byte
            # is taken from C on both paths.
            assert self.waiting_bits, 'carry into the first byte'
            self.b += 1
            self.c &= 0x7FFFFFF
            if self.b == 0xFF:
                self._emit()
                self.b, self.c, self.ct, self.waiting_bits = self.c >> 20, self.c & 0xFFFFF, 7, 7
                return
        self._emit()
        self.b, self.c, self.ct, self.waiting_bits = self.c >> 19, self.c & 0x7FFFF, 8, 8

    def _renormalize(self):
        a, c, ct = self.a, self.c, self.ct
        while True:
            a <<= 1
            c <<= 1
            ct -= 1
            self.shifts += 1
            if ct == 0:
                self.c = c
                self._byteout()
                c, ct = self.c, self.ct
            if a & 0x8000:
                break
        self.a, self.c, self.ct = a, c, ct

    def encode(self, state, d):
        """Code bin d with context state [index, mps] (updated in place)."""
        index, mps = state
        q = QE[index]
        self.a -= q
        self.bins += 1
        if d == mps:
            if self.a & 0x8000 == 0:
                if self.a < q:
                    self.a = q
                else:
                    self.c += q
                state[0] = NMPS[index]
                self._renormalize()
            else:
                self.c += q
        else:
            if self.a < q:
                self.c += q
            else:
                self.a = q
            if SWITCH[index]:
                state[1] = 1 - mps
            state[0] = NLPS[index]
            self._renormalize()

    def cut(self, chunk):
        self.cutoffs.append(Cutoff(len(self.data), self.waiting_bits, self.b, self.c, self.ct,
                                   self.a, chunk))

    def flush(self):
        top = self.c + self.a
        self.c |= 0xFFFF
        if self.c >= top:
            self.c -= 0x8000
        self.c <<= self.ct
        self._byteout()
        self.c <<= self.ct
        self._byteout()
        self._emit()
        self.waiting_bits = 0
        self.flushed = True
        self._resolve()

    # exact values in the fraction scale of the reading rule

    def prefix_value(self, count):
        """Value of the first `count` bytes as (numerator, scale bits)."""
        value, scale = 0, 0
        for byte, bits in zip(self.data[:count], self.bits[:count]):
            value = (value << bits) + byte
            scale += bits
        return value, scale

    def interval_top(self, cutoff):
        """hi of a cutoff as (numerator, scale bits)."""
        value, scale = self.prefix_value(cutoff.emitted)
        value = (value << cutoff.waiting_bits) + cutoff.waiting
        scale += cutoff.waiting_bits
        shift = 27 - cutoff.ct
        return (value << shift) + cutoff.c + cutoff.a, scale + shift

    def _resolve(self):
        final, final_scale = self.prefix_value(len(self.data))
        carried = []
        total = 0
        for bits in self.bits:
            total += bits
            carried.append(total)
        rises = self._rises()
        for cutoff in self.cutoffs:
            top, top_scale = self.interval_top(cutoff)
            if top == 1 << top_scale:
                cutoff.length = 0
                continue
            scale = max(top_scale, final_scale) + 1
            f = (final << (scale - final_scale)) | ((1 << (scale - final_scale)) - 1)
            h = top << (scale - top_scale)
            assert f < h, 'final code value above a cutoff interval'
            position = scale - (f ^ h).bit_length() + 1
            length = bisect.bisect_left(carried, position) + 1
            # The byte of the first differing bit is safe; after a carry into
            # a stuffed bit a shorter prefix can also decode, and the
            # specification takes the shortest one.
            bottom = top - (cutoff.a << (top_scale - self.interval_top(cutoff)[1]))
            cutoff.length = self._shortest(length, bottom, top, top_scale, rises)

    def _rises(self):
        """Prefix lengths n at which G_n rises above G_(n-1): the byte after an
        0xFF that took a carry into its stuffed bit. Between two of them G_n
        never rises as n grows."""
        return [i + 1 for i in range(1, len(self.data))
                if self.bits[i] == 7 and self.data[i] & 0x80]

    def _shortest(self, length, bottom, top, top_scale, rises):
        """The smallest prefix length that decodes, searched down from one that
        does. Going down, a prefix that is too high stays too high until the
        next rise is crossed, so we jump to just below it."""
        best = length
        n = length - 1
        if n < 0:
            return best
        value, scale = self.prefix_value(n)
        while True:
            padded = (value + 1) << top_scale
            if padded <= bottom << scale:
                side = -1
            elif padded <= top << scale:
                side = 0
            else:
                side = 1
            if side == 0:
                best = n
            if side <= 0:
                if n == 0:
                    break
                # drop the last byte: the prefix value is built by shifts and adds
                value = (value - self.data[n - 1]) >> self.bits[n - 1]
                scale -= self.bits[n - 1]
                n -= 1
                continue
            below = [r for r in rises if r <= n]
            if not below:
                break
            n = below[-1] - 1
            value, scale = self.prefix_value(n)
        return best

    def _side(self, length, bottom, top, top_scale):
        """0 when the first length bytes, padded with ones, fall in the
        interval (bottom, top] that the decoder needs, -1 below it, 1 above."""
        value, scale = self.prefix_value(length)
        padded = (value + 1) << top_scale
        if padded <= bottom << scale:
            return -1
        return 0 if padded <= top << scale else 1

    def _decodes(self, length, bottom, top, top_scale):
        return self._side(length, bottom, top, top_scale) == 0

    def lengths(self):
        return [cutoff.length for cutoff in self.cutoffs]


def value_bits(data):
    """Bit string of a codeword read as specified (7 bits after 0xFF)."""
    value, scale, previous = 0, 0, None
    for byte in data:
        bits = 7 if previous == 0xFF else 8
        value = (value << bits) + byte
        scale += bits
        previous = byte
    return format(value, '0%db' % scale) if scale else ''


class Decoder:
    """Reads a codeword prefix; past its end it reads one bits."""

    def __init__(self, data):
        self.bits = value_bits(bytes(data))
        self.position = 0
        self.a = 0x8000
        self.x = 0
        for _ in range(15):
            self.x = (self.x << 1) | self._next()

    def _next(self):
        p = self.position
        self.position = p + 1
        if p < len(self.bits):
            return 1 if self.bits[p] == '1' else 0
        return 1

    def decode(self, state):
        index, mps = state
        q = QE[index]
        self.a -= q
        if self.x < q:
            if self.a < q:
                d = mps
                state[0] = NMPS[index]
            else:
                d = 1 - mps
                if SWITCH[index]:
                    state[1] = 1 - mps
                state[0] = NLPS[index]
            self.a = q
        else:
            self.x -= q
            if self.a < q:
                d = 1 - mps
                if SWITCH[index]:
                    state[1] = 1 - mps
                state[0] = NLPS[index]
            else:
                d = mps
                if self.a & 0x8000:
                    return d
                state[0] = NMPS[index]
        while not self.a & 0x8000:
            self.a <<= 1
            self.x = (self.x << 1) | self._next()
        return d
