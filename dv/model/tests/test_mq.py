import random

import pytest

from ith_model import mq


def code(bins, cut_points):
    encoder = mq.Encoder()
    states = mq.new_contexts()
    for i, (context, d) in enumerate(bins):
        if i in cut_points:
            encoder.cut(i)
        encoder.encode(states[context], d)
    encoder.cut(len(bins))
    encoder.flush()
    return encoder


def decodes(data, bins, count):
    decoder = mq.Decoder(data)
    states = mq.new_contexts()
    return all(decoder.decode(states[c]) == d for c, d in bins[:count])


def check_lengths(bins, cut_points, select=None, minimal=True):
    encoder = code(bins, cut_points)
    for cutoff in encoder.cutoffs:
        length = cutoff.length
        if select is not None and not select(length):
            continue
        assert length <= len(encoder.data)
        assert decodes(encoder.data[:length], bins, cutoff.chunk), (cutoff.chunk, length)
        if length > 0 and minimal:
            assert not decodes(encoder.data[:length - 1], bins, cutoff.chunk)
    assert decodes(encoder.data, bins, len(bins))
    return encoder


def test_table():
    assert len(mq.QE) == len(mq.NMPS) == len(mq.NLPS) == len(mq.SWITCH) == 47
    assert [i for i, s in enumerate(mq.SWITCH) if s] == [0, 6, 14]


@pytest.mark.parametrize('seed', range(40))
def test_random_sequences(seed):
    rng = random.Random(seed)
    count = rng.randint(0, 3000)
    p = rng.random()
    contexts = rng.randint(1, 19)
    bins = [(rng.randrange(contexts), int(rng.random() < p)) for _ in range(count)]
    cuts = set(rng.randrange(count + 1) for _ in range(rng.randint(0, 60)))
    check_lengths(bins, cuts)


def adversarial():
    yield [(0, 0)] * 5000                                  # long MPS run
    yield [(0, 1)] * 2000                                  # LPS then adapted
    yield [(i % 19, i & 1) for i in range(4000)]           # alternating
    yield [(0, int(i % 97 == 0)) for i in range(20000)]    # skewed, carries
    rng = random.Random(99)
    yield [(rng.randrange(2), int(rng.random() < 0.999)) for _ in range(20000)]
    yield [(rng.randrange(19), rng.randrange(2)) for _ in range(20000)]


@pytest.mark.parametrize('case', range(6))
def test_adversarial_sequences(case):
    bins = list(adversarial())[case]
    step = max(1, len(bins) // 150)
    cuts = set(range(0, len(bins), step)) | {1, 2, 3}
    check_lengths(bins, cuts)


def stuffed_positions(data):
    return [i for i in range(len(data) - 1) if data[i] == 0xFF]


def carry_sequences(count=3):
    """Seeded bin sequences whose codeword has a carry into a stuffed bit."""
    rng = random.Random(7)
    while count:
        p = rng.random()
        bins = [(rng.randrange(3), int(rng.random() < p)) for _ in range(3000)]
        data = bytes(code(bins, set()).data)
        if any(data[i + 1] >= 0x80 for i in stuffed_positions(data)):
            count -= 1
            near = set()
            for i in stuffed_positions(data):
                near |= {i - 1, i, i + 1, i + 2, i + 3}
            yield bins, near


def test_cutoffs_around_stuffed_bytes_decode():
    for bins, near in carry_sequences():
        check_lengths(bins, set(range(len(bins))), lambda length: length in near,
                      minimal=False)


def test_cutoffs_around_stuffed_bytes_minimal():
    for bins, near in carry_sequences(1):
        check_lengths(bins, set(range(len(bins))), lambda length: length in near)


def test_no_bins_has_zero_length():
    encoder = code([], set())
    assert encoder.cutoffs[0].length == 0


def test_reading_rule():
    assert mq.value_bits(b'\x80') == '10000000'
    assert mq.value_bits(b'\xff\x7f') == '11111111' + '1111111'
    assert mq.value_bits(b'\xff\x80') == format((0xFF << 7) + 0x80, '015b')


def test_published_sequence():
    """Test sequence of ITU-T T.88 (JBIG2), annex H.2: 256 bits in one context.

    That coder shares the table and registers; its flush ends with a marker,
    so only the bytes before the flush are compared.
    """
    source = bytes.fromhex('00020051000000C00352872AAAAAAAAA82C02000FCD79EF6BF7FED904F46A3BF')
    bins = [(0, (byte >> i) & 1) for byte in source for i in range(7, -1, -1)]
    encoder = check_lengths(bins, set(range(0, 256, 16)), minimal=False)
    expected = '84C73BFCE1A1430402200000410DBB86F4317FFF88FF37471ADB6ADF'
    assert bytes(encoder.data).hex().upper().startswith(expected)
