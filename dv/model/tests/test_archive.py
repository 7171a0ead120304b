import struct

import numpy as np
import pytest

from ith_model import archive as ar
from ith_model import cube
from ith_model import packet as pk
from ith_model import segment


def small_config(**fields):
    values = dict(width=8, bands=4, ls=2, lxy=1, filter='53', lossless=True)
    values.update(fields)
    return pk.Config(**values)


QUEUE = ar.Queue(in_base=0x20_0000_0000, in_size=0x10_0000, out_base=0x30_0000_0000,
                 out_size=0x10_0000, work_size=0x40_0000)


def test_descriptor_fields():
    config = small_config(filter='97', lossless=False, budget=1234, bin_cap=0x080,
                          roi=(1, 2, 0, 3), sat_level=40000, stuck_band=3,
                          progression='quality', layers=3)
    job = ar.Job(config, lines=70, source=0x12_3456_7820, out_base=0x34_5678_9A00,
                 out_size=0x4000, order='bil', tag=0xCAFE)
    words = ar.descriptor_words(job)
    assert len(ar.descriptor_bytes(job)) == ar.DESC_BYTES
    assert words[0] == 0x3456_7820 and words[1] == (0x12 | (70 << 16))
    assert words[2] == 0 | (3 << 8) | (2 << 16) | (1 << 20) | (1 << 24) | (1 << 25)
    assert words[3] == (1 | (2 << 2) | (1 << 4)) | (0x080 << 16)
    assert words[4] == 1234
    assert words[5] == 1 | (2 << 8) | (0 << 16) | (3 << 20)
    assert words[6] == 40000 | (3 << 16)
    assert words[7] == 0xCAFE
    assert words[8:11] == [0x5678_9A00, 0x34, 0x4000]
    assert words[11:] == [0] * 5


def test_checks_one_by_one():
    good = ar.Job(small_config(), 10, QUEUE.in_base + 0x1000, QUEUE.out_base, 0x1000)
    assert ar.checks(good, QUEUE) == 0
    cases = [
        (dict(lines=0), ar.CHECK_LINES),
        (dict(config=small_config(ls=3)), ar.CHECK_LEVELS),
        (dict(config=small_config(budget=7)), ar.CHECK_BUDGET),
        (dict(reserved=(0, 0, 1, 0, 0)), ar.CHECK_RESERVED),
        (dict(source=QUEUE.in_base + QUEUE.in_size - 32), ar.CHECK_SOURCE),
        (dict(out_base=QUEUE.out_base + 0x20), ar.CHECK_BUFFER),
        (dict(out_size=0), ar.CHECK_BUFFER),
        (dict(out_size=0x1010), ar.CHECK_BUFFER),
        (dict(out_base=QUEUE.out_base + QUEUE.out_size - 0x800), ar.CHECK_BUFFER),
    ]
    for change, bit in cases:
        fields = dict(good.__dict__)
        fields.update(change)
        assert ar.checks(ar.Job(**fields), QUEUE) == bit, change
    small = ar.Queue(**dict(QUEUE.__dict__, work_size=0x1000))
    assert ar.checks(good, small) == ar.CHECK_WORK
    assert ar.checks(good, QUEUE, read_error=True) == ar.CHECK_READ


def test_work_needed_adds_staging_for_bil():
    config = small_config(width=24, bands=13, ls=3)
    assert ar.work_needed(config, 'bil') == ar.work_needed(config) + 2 * 4096
    assert ar.work_needed(config) % 4096 == 0


def test_cube_bytes_orders():
    data = np.arange(2 * 8 * 3, dtype=np.uint16).reshape(2, 8, 3)
    bip = ar.cube_bytes(data)
    bil = ar.cube_bytes(data, 'bil')
    assert struct.unpack_from('<3H', bip, 0) == (0, 1, 2)
    # BIL: line 0, band 0, pixels 0 and 1
    assert struct.unpack_from('<2H', bil, 0) == (0, 3)
    assert struct.unpack_from('<H', bil, 2 * 8 * 3)[0] == data[1, 0, 0]


def test_job_segments_numbered_and_last_partial():
    config = small_config()
    data = cube.generate(3, 70, 8, 4)
    results = ar.encode_job(data, config)
    assert [r.header.segment for r in results] == [0, 1]
    assert [r.header.lines for r in results] == [64, 6]
    assert results[0].header.flags == 0
    assert results[1].header.flags == pk.FLAG_PARTIAL
    assert results[1].packet == segment.encode_segment(data[64:], config, 1).packet


def test_job_output_fits_and_truncates():
    config = small_config()
    data = cube.generate(5, 192, 8, 4)
    results = ar.encode_job(data, config)
    sizes = [ar.padded(len(r.packet)) for r in results]

    whole = ar.job_output(results, sum(sizes))
    assert whole.status == ar.DONE and whole.error == 0
    assert whole.written == sum(sizes) and whole.packets == 3
    assert ar.split_buffer(whole.image, whole.written) == [r.packet for r in results]

    # room for the first packet and one stub; the third is not written
    cut = ar.job_output(results, sizes[0] + 32)
    assert cut.status == ar.TRUNCATED and cut.error == ar.ERR_PACKET_TOO_LARGE
    assert cut.written == sizes[0] + 32 and cut.packets == 2
    stub = ar.split_buffer(cut.image, cut.written)[1]
    assert stub == pk.stub(pk.FLAG_TRUNCATED, 64, 1)
    assert cut.flags == pk.FLAG_STUB | pk.FLAG_TRUNCATED


def test_job_output_refused_write():
    config = small_config()
    data = cube.generate(5, 192, 8, 4)
    results = ar.encode_job(data, config)
    sizes = [ar.padded(len(r.packet)) for r in results]

    # memory refuses writes from the middle of the second packet on: the
    # record counts the first packet only
    refused = ar.job_output(results, sum(sizes), refused_from=sizes[0] + sizes[1] // 2)
    assert refused.status == ar.ERROR and refused.error == ar.ERR_AXI_RESPONSE
    assert refused.written == sizes[0] and refused.packets == 1

    # a packet that ends exactly where the refused range starts is counted
    edge = ar.job_output(results, sum(sizes), refused_from=sizes[0] + sizes[1])
    assert edge.written == sizes[0] + sizes[1] and edge.packets == 2
    assert edge.status == ar.ERROR


def test_records():
    output = ar.Output(b'', 96, 2, 0x01, ar.DONE, 0)
    assert ar.done_record(output, 7) == [1 << 31, 96, 2, 1, 7, 0, 0, 0]
    assert ar.refused_record(0x05, 9) == [(1 << 31) | (10 << 8) | 1, 0, 0, 0, 9, 5, 0, 0]


@pytest.mark.parametrize('flags', [pk.FLAG_RESET, pk.FLAG_ERROR])
def test_drained_packet(flags):
    packet = ar.drained_packet(small_config(context=5), 2, flags)
    header = pk.unpack_header(packet)
    assert len(packet) == 32 and header.lines == 0 and header.segment == 2
    assert header.flags == flags | pk.FLAG_PARTIAL and header.context == 5
