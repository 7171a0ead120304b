#!/usr/bin/env python3
"""Vectors for the ith_mqc testbench: op sequences, expected bytes and lengths."""

import argparse
import os

import numpy as np

# Probability state table: Qe, next state after MPS, after LPS, switch flag
QE = [
    0x5601, 0x3401, 0x1801, 0x0AC1, 0x0521, 0x0221, 0x5601, 0x5401, 0x4801, 0x3801,
    0x3001, 0x2401, 0x1C01, 0x1601, 0x5601, 0x5401, 0x5101, 0x4801, 0x3801, 0x3401,
    0x3001, 0x2801, 0x2401, 0x2201, 0x1C01, 0x1801, 0x1601, 0x1401, 0x1201, 0x1101,
    0x0AC1, 0x09C1, 0x08A1, 0x0521, 0x0441, 0x02A1, 0x0221, 0x0141, 0x0111, 0x0085,
    0x0049, 0x0025, 0x0015, 0x0009, 0x0005, 0x0001, 0x5601,
]
NMPS = [
    1, 2, 3, 4, 5, 38, 7, 8, 9, 10, 11, 12, 13, 29, 15, 16, 17, 18, 19, 20, 21, 22, 23,
    24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44,
    45, 45, 46,
]
NLPS = [
    1, 6, 9, 12, 29, 33, 6, 14, 14, 14, 17, 18, 20, 21, 14, 14, 15, 16, 17, 18, 19, 19,
    20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40,
    41, 42, 43, 46,
]
SWITCH = [1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 1] + [0] * 32

NUM_CW = 24
NUM_CX = 19
MAX_CHUNKS = 624
OP_START, OP_BIN, OP_CUT, OP_FLUSH = 0, 1, 2, 3


class Encoder:
    """One codeword, coded as the specification writes it, plus the exact
    interval [lo, lo + A) as an integer at scale 2^-e."""

    def __init__(self):
        self.a = 0x8000
        self.c = 0
        self.ct = 12
        self.b = 0
        self.have_byte = False
        self.out = []
        self.lo = 0
        self.e = 15
        self.bins = []
        self.cuts = []  # (chunk, lo, hi, scale exponent, bins before it, bytes out)
        self.ctx = [(0, 0)] * NUM_CX
        self.seen = set()  # rare coder paths taken
        self.marks = set()  # bins where they were taken
        self.byteouts = 0
        self.long_rests = 0  # renormalizations with 13 or more shifts after a byteout

    def emit(self):
        if self.have_byte:
            self.out.append(self.b)
        else:
            assert self.b == 0
        self.have_byte = True

    def byteout(self):
        self.byteouts += 1
        if self.have_byte and self.b == 0xFF:
            if self.c >= 0x8000000:
                self.seen.add("carry after ff")
                self.marks.add(len(self.bins))
            self.emit()
            self.b = self.c >> 20
            self.c &= 0xFFFFF
            self.ct = 7
        elif self.c >= 0x8000000:
            self.b += 1
            if self.b == 0xFF:
                self.seen.add("carry to ff")
                self.marks.add(len(self.bins))
                self.c &= 0x7FFFFFF
                self.emit()
                self.b = self.c >> 20
                self.c &= 0xFFFFF
                self.ct = 7
            else:
                self.emit()
                self.b = (self.c >> 19) & 0xFF
                self.c &= 0x7FFFF
                self.ct = 8
        else:
            self.emit()
            self.b = (self.c >> 19) & 0xFF
            self.c &= 0x7FFFF
            self.ct = 8

    def renorm(self):
        ct_start = self.ct
        shifts = 0
        while True:
            self.a <<= 1
            self.c <<= 1
            self.lo <<= 1
            self.e += 1
            self.ct -= 1
            shifts += 1
            if self.ct == 0:
                self.byteout()
            if self.a & 0x8000:
                break
        if shifts - ct_start >= 13:
            self.long_rests += 1

    def add(self, q):
        self.c += q
        self.lo += q

    def code(self, d, cx):
        i, mps = self.ctx[cx]
        q = QE[i]
        self.bins.append((d, cx))
        self.byteouts = 0
        self.a -= q
        if d == mps:
            if self.a & 0x8000 == 0:
                if self.a < q:
                    self.a = q
                else:
                    self.add(q)
                i = NMPS[i]
                self.renorm()
            else:
                self.add(q)
        else:
            if self.a < q:
                self.add(q)
            else:
                self.a = q
            if SWITCH[i]:
                mps = 1 - mps
            i = NLPS[i]
            self.renorm()
        if self.byteouts >= 2:
            self.seen.add("two byteouts")
        self.ctx[cx] = (i, mps)

    def mps(self, cx):
        return self.ctx[cx][1]

    def cut(self, chunk):
        self.cuts.append((chunk, self.lo, self.lo + self.a, self.e, len(self.bins), len(self.out)))

    def flush(self):
        top = self.c + self.a
        self.c |= 0xFFFF
        if self.c >= top:
            self.c -= 0x8000
        self.c <<= self.ct
        self.byteout()
        self.c <<= self.ct
        self.byteout()
        self.emit()


class Decoder:
    """Decoder reading a byte prefix, one bits for ever past its end."""

    def __init__(self, data):
        self.data = list(data)
        self.bp = 0
        self.b = self.byte(0)
        self.c = self.b << 16
        self.bytein()
        self.c <<= 7
        self.ct -= 7
        self.a = 0x8000
        self.ctx = [(0, 0)] * NUM_CX

    def byte(self, k):
        if k < len(self.data):
            return self.data[k]
        after_ff = self.data and self.data[-1] == 0xFF
        pad = [0x7F, 0xFF] if after_ff else [0xFF, 0x7F]
        return pad[(k - len(self.data)) % 2]

    def bytein(self):
        if self.b == 0xFF:
            nxt = self.byte(self.bp + 1)
            if nxt > 0x8F:
                self.c += 0xFF00
                self.ct = 8
            else:
                self.bp += 1
                self.b = nxt
                self.c += nxt << 9
                self.ct = 7
        else:
            self.bp += 1
            self.b = self.byte(self.bp)
            self.c += self.b << 8
            self.ct = 8

    def renorm(self):
        while True:
            if self.ct == 0:
                self.bytein()
            self.a <<= 1
            self.c <<= 1
            self.ct -= 1
            if self.a & 0x8000:
                break

    def decode(self, cx):
        i, mps = self.ctx[cx]
        q = QE[i]
        self.a -= q
        if (self.c >> 16) < q:
            if self.a < q:
                d, ni, nm = mps, NMPS[i], mps
            else:
                d, ni, nm = 1 - mps, NLPS[i], (1 - mps if SWITCH[i] else mps)
            self.a = q
            self.renorm()
        else:
            self.c -= q << 16
            if self.a & 0x8000:
                return mps
            if self.a < q:
                d, ni, nm = 1 - mps, NLPS[i], (1 - mps if SWITCH[i] else mps)
            else:
                d, ni, nm = mps, NMPS[i], mps
            self.renorm()
        self.ctx[cx] = (ni, nm)
        return d


def prefix_values(out):
    """Numerator and bit count of every prefix, read as the specification says."""
    num, bits, prev = 0, 0, None
    nums, bitss = [0], [0]
    for byte in out:
        w = 7 if prev == 0xFF else 8
        num = (num << w) + byte
        bits += w
        nums.append(num)
        bitss.append(bits)
        prev = byte
    return nums, bitss


def terminated_lengths(enc):
    """Shortest prefix whose ones-padded value G lies in (lo, hi] of the cutoff.
    The intervals nest, so the answer never decreases from one cutoff to the next."""
    nums, bitss = prefix_values(enc.out)
    lengths = []
    n = 0
    for _, lo, hi, e, _, _ in enc.cuts:
        while True:
            g_num, g_bits = nums[n] + 1, bitss[n]
            upper = g_num << e <= hi << g_bits
            lower = g_num << e > lo << g_bits
            if upper and lower:
                break
            n += 1
            assert n < len(nums), "no prefix decodes the cutoff"
        lengths.append(n)
    return lengths


def first_bit_lengths(enc):
    """The specification's first-differing-bit statement, on the binary value of
    the final codeword extended with ones."""
    nums, bitss = prefix_values(enc.out)
    f_num, f_bits = nums[-1], bitss[-1]
    lengths = []
    for _, _, hi, e, _, _ in enc.cuts:
        if hi == 1 << e:
            lengths.append(0)
            continue
        width = max(f_bits, e) + 2
        f_val = ((f_num << (width - f_bits)) | ((1 << (width - f_bits)) - 1))
        h_val = hi << (width - e)
        diff = f_val ^ h_val
        pos = width - diff.bit_length() + 1  # 1 = first bit after the point
        lengths.append(next(n for n in range(len(bitss)) if bitss[n] >= pos))
    return lengths


def decodes(enc, n, upto):
    dec = Decoder(enc.out[:n])
    for d, cx in enc.bins[:upto]:
        if dec.decode(cx) != d:
            return False
    return True


class Group:
    def __init__(self, rng, kind, measure=0, reset_after=-1):
        self.rng = rng
        self.kind = kind
        self.measure = measure
        self.reset_after = reset_after
        self.abandon = 0
        self.kept = [0] * NUM_CW
        self.ops = [(OP_START, 0, 0, 0, 0)]
        self.enc = [Encoder() for _ in range(NUM_CW)]
        self.next_chunk = 0
        self.cut_list = []

    def bin(self, cw, cx, d):
        self.enc[cw].code(d, cx)
        self.ops.append((OP_BIN, cw, cx, d, 0))

    def cut(self, cw, chunk=None):
        if chunk is None:
            chunk = self.next_chunk
            self.next_chunk += 1
        assert chunk < MAX_CHUNKS
        self.enc[cw].cut(chunk)
        self.ops.append((OP_CUT, cw, 0, 0, chunk))

    def finish(self):
        """An abandoned group ends without FLUSH: only the bytes out before the
        flush are expected, and lengths as a prefix of the flushed ones."""
        if not self.abandon:
            self.ops.append((OP_FLUSH, 0, 0, 0, 0))
        for cw, e in enumerate(self.enc):
            self.kept[cw] = len(e.out)
            if e.bins:
                e.flush()


def skewed_bin(rng, g, cw, cx, p_lps):
    mps = g.enc[cw].mps(cx)
    return 1 - mps if rng.random() < p_lps else mps


def group_resolution(rng, classes, planes, max_bins, p_choices):
    """Lane-like order: bitplane by bitplane, class by class, one cutoff per chunk."""
    g = Group(rng, "resolution")
    p_cx = [rng.choice(p_choices) for _ in range(NUM_CX)]
    for t in range(planes):
        for r in range(classes):
            nb = int(rng.integers(0, max_bins + 1))
            for _ in range(nb):
                cx = int(rng.integers(0, NUM_CX))
                g.bin(r, cx, skewed_bin(rng, g, r, cx, p_cx[cx]))
            g.cut(r, t * classes + r)
    return g


def group_quality(rng, chunks, max_bins, p_lps):
    """One codeword, many cutoffs: long MPS runs leave most of them pending."""
    g = Group(rng, "quality")
    for k in range(chunks):
        nb = int(rng.integers(0, max_bins + 1))
        for _ in range(nb):
            cx = int(rng.integers(0, 3))
            g.bin(0, cx, skewed_bin(rng, g, 0, cx, p_lps))
        g.cut(0, k)
    return g


def group_pending(rng, chunks):
    """A context driven to a small Qe, then cutoffs a few MPS bins apart: almost
    no byte comes out, so nearly every cutoff waits for the flush."""
    g = Group(rng, "pending")
    for _ in range(1500):
        g.bin(0, 0, g.enc[0].mps(0))
    for k in range(chunks):
        for _ in range(int(rng.integers(0, 3))):
            g.bin(0, 0, g.enc[0].mps(0))
        g.cut(0, k)
    return g


def group_interleaved(rng, bins, p_lps):
    """All codewords, a new codeword every bin, cutoffs at random points."""
    g = Group(rng, "interleaved")
    for j in range(bins):
        cw = j % NUM_CW
        cx = int(rng.integers(0, NUM_CX))
        g.bin(cw, cx, skewed_bin(rng, g, cw, cx, p_lps))
        if rng.random() < 0.15 and g.next_chunk < MAX_CHUNKS:
            g.cut(int(rng.integers(0, NUM_CW)))
    return g


def group_cut_every_bin(rng, bins):
    g = Group(rng, "cut-every-bin")
    for _ in range(bins):
        cw = int(rng.integers(0, 3))
        cx = int(rng.integers(0, 4))
        g.bin(cw, cx, skewed_bin(rng, g, cw, cx, 0.2))
        g.cut(cw)
    return g


def group_all_lps(rng, bins):
    g = Group(rng, "all-lps")
    for j in range(bins):
        cw = int(rng.integers(0, 2))
        cx = int(rng.integers(0, NUM_CX))
        g.bin(cw, cx, 1 - g.enc[cw].mps(cx))
        if j % 7 == 6:
            g.cut(cw)
    g.cut(0)
    g.cut(1)
    return g


def group_empty(rng):
    """Cutoffs on codewords that never see a bin, and a codeword whose top never moves."""
    g = Group(rng, "empty")
    g.cut(3)
    g.cut(5)
    for _ in range(40):
        g.bin(7, 0, g.enc[7].mps(0))
    g.cut(7)
    g.cut(3)
    g.bin(9, 2, 1)
    g.cut(9)
    g.cut(20)
    return g


def rare_codewords(rng, wanted, tries):
    """Random bin strings, cut after every bin, whose codeword takes one of the
    rare paths: a carry after an 0xFF, a carry that makes an 0xFF, two byteouts
    in one bin, or a cutoff resolved at or before the bytes already out."""
    found = {}
    for _ in range(tries):
        if all(found.get(k, 0) >= wanted for k in RARE):
            break
        e = Encoder()
        p = float(rng.choice([0.002, 0.01, 0.05, 0.1]))
        ncx = int(rng.integers(1, 4))
        for j in range(int(rng.integers(200, 3000))):
            cx = int(rng.integers(0, ncx))
            d = 1 - e.mps(cx) if rng.random() < p else e.mps(cx)
            e.code(d, cx)
            e.cut(j)
        e.flush()
        kinds = set(e.seen)
        behind = [c[4] for n, c in zip(terminated_lengths(e), e.cuts) if 0 < c[5] and n <= c[5]]
        if behind:
            kinds.add("resolved behind")
        new = [k for k in kinds if found.get(k, 0) < wanted]
        if new:
            for k in kinds:
                found[k] = found.get(k, 0) + 1
            near = {m + k for m in sorted(e.marks)[:6] for k in range(-12, 4)}
            yield e.bins, set(behind[:40]) | near


RARE = ["carry after ff", "carry to ff", "two byteouts", "resolved behind"]

# Bins (4 * bin + context) of a codeword whose last cutoffs resolve one byte
# before the bytes already out, behind a run of 0xFF and stuffed 0x7F. Found
# by the search above; random searches hit such a case about once in 2,000.
BEHIND = (
    "0110151010011100100110001104111010111041100000100015100001010110010100011111"
    "0001101100015001010110010000100000100100011101000110014001000010100500000100"
    "110100110110114001"
)


def group_behind(rng):
    g = Group(rng, "behind")
    for j, ch in enumerate(BEHIND):
        g.bin(2, int(ch) % 4, int(ch) // 4)
        g.cut(2, j)
    return g


def group_deep_lps(rng, rounds):
    """Contexts driven to small Qe by long MPS runs, then an LPS. Runs this short
    reach state 40 at most, so an LPS shifts 11 times at most."""
    g = Group(rng, "deep-lps")
    for _ in range(rounds):
        cw = int(rng.integers(0, 2))
        cx = int(rng.integers(0, 3))
        for _ in range(int(rng.integers(600, 2500))):
            g.bin(cw, cx, g.enc[cw].mps(cx))
        g.bin(cw, cx, 1 - g.enc[cw].mps(cx))
        if g.next_chunk < MAX_CHUNKS:
            g.cut(cw)
    return g


def group_long_rest(rng, rounds):
    """Context 0 driven to the smallest Qe, then its LPS when CT is 1 or 2: of
    its 15 shifts, 13 or 14 follow the first byteout. Bins of other contexts
    move CT and C until a one sits among the low bits of C that cross after
    that byteout (bits 14 and 13 for CT 1, bit 13 for CT 2)."""
    g = Group(rng, "long-rest")
    cw = 5
    e = g.enc[cw]
    for k in range(rounds):
        while e.ctx[0][0] != 45:
            g.bin(cw, 0, e.mps(0))
        while True:
            crossing = (e.c >> 13) & (0b11 if e.ct == 1 else 0b01)
            if e.ct <= 2 and crossing:
                break
            cx = int(rng.integers(1, 4))
            g.bin(cw, cx, skewed_bin(rng, g, cw, cx, 0.3))
        g.bin(cw, 0, 1 - e.mps(0))
        assert e.long_rests == k + 1
        g.cut(cw)
    return g


def group_rare(rng, seqs):
    """Codewords from rare_codewords, cut where a cutoff resolves behind the
    bytes already out and at random points."""
    g = Group(rng, "rare")
    for n, (seq, marks) in enumerate(seqs):
        cw = n % NUM_CW
        for j, (d, cx) in enumerate(seq):
            g.bin(cw, cx, d)
            if (j + 1 in marks or rng.random() < 0.03) and g.next_chunk < MAX_CHUNKS - 1:
                g.cut(cw)
        g.cut(cw)
    return g


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    groups = []
    groups.append(group_empty(rng))
    groups.append(group_resolution(rng, 6, 8, 40, [0.5, 0.2, 0.05, 0.01]))
    groups.append(group_interleaved(rng, 3000, 0.1))
    groups.append(group_cut_every_bin(rng, 400))
    groups.append(group_all_lps(rng, 600))
    groups.append(group_quality(rng, 620, 12, 0.002))
    groups.append(group_pending(rng, 624))
    rare = list(rare_codewords(rng, 3, 3000))
    for k in range(0, len(rare), 3):
        groups.append(group_rare(rng, rare[k:k + 3]))
    groups.append(group_deep_lps(rng, 40))
    groups.append(group_behind(rng))
    g = group_resolution(rng, 24, 3, 20, [0.3, 0.05])
    g.reset_after = int(rng.integers(50, len(g.ops) - 5))
    groups.append(g)
    groups.append(group_resolution(rng, 24, 26, 6, [0.5, 0.1, 0.01, 0.001]))
    g = group_interleaved(rng, 800, 0.2)
    g.abandon = 1
    groups.append(g)
    g = group_resolution(rng, 4, 10, 600, [0.3, 0.1, 0.02, 0.003])
    g.measure = 1
    groups.append(g)
    groups.append(group_quality(rng, 624, 40, 0.05))
    groups.append(group_interleaved(rng, 1500, 0.4))
    groups.append(group_long_rest(rng, 6))

    spec_rule_diffs = 0
    spec_rule_case = None
    checked = 0
    with open(os.path.join(args.out, "ops.txt"), "w") as f_ops, \
         open(os.path.join(args.out, "bytes.txt"), "w") as f_bytes, \
         open(os.path.join(args.out, "lens.txt"), "w") as f_lens:
        for gi, g in enumerate(groups):
            g.finish()
            f_ops.write(f"1 {g.measure} {g.reset_after} {g.abandon} 0 0\n")
            for op in g.ops:
                f_ops.write(f"0 {op[0]} {op[1]} {op[2]} {op[3]} {op[4]}\n")
            if g.reset_after >= 0:
                continue
            for cw, e in enumerate(g.enc):
                for pos, byte in enumerate(e.out[:g.kept[cw]] if g.abandon else e.out):
                    f_bytes.write(f"{gi} {cw} {pos} {byte}\n")
                lengths = terminated_lengths(e)
                rule = first_bit_lengths(e)
                for (chunk, _, _, _, _, _), n, s in zip(e.cuts, lengths, rule):
                    f_lens.write(f"{gi} {cw} {chunk} {n}\n")
                    if s != n:
                        spec_rule_diffs += 1
                        if spec_rule_case is None:
                            spec_rule_case = (gi, cw, chunk, n, s, e.out[max(0, n - 3):n + 3])
                # decode check on a sample of cutoffs
                idx = list(range(len(e.cuts)))
                if len(idx) > 60:
                    idx = sorted(rng.choice(idx, 60, replace=False).tolist())
                for k in idx:
                    upto = e.cuts[k][4]
                    n = lengths[k]
                    assert decodes(e, n, upto), f"group {gi} cw {cw} cutoff {k}: {n} bytes fail"
                    if n > 0:
                        assert not decodes(e, n - 1, upto), \
                            f"group {gi} cw {cw} cutoff {k}: {n - 1} bytes decode"
                    checked += 1
    print(f"gen: {len(groups)} groups, {checked} cutoffs decode-checked")
    if spec_rule_diffs:
        print(f"gen: first-bit statement differs from the shortest decodable prefix at "
              f"{spec_rule_diffs} cutoffs, first at group/cw/chunk/shortest/first-bit "
              f"{spec_rule_case}")


if __name__ == "__main__":
    main()
