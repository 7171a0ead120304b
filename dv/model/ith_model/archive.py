"""Archive variant: descriptors, job segmentation, job buffers and completion records."""

import dataclasses
import struct

import numpy as np

from . import packet as pk
from . import segment
from .layout import work_needed
from .tree import group_tree, legal_levels

DESC_BYTES = 64
RECORD_OFFSET = 32
RECORD_WRITTEN = 1 << 31

DONE = 0
REFUSED = 1
ABORTED = 2
TRUNCATED = 3
ERROR = 4

ERR_FIREWALL = 3
ERR_AXI_RESPONSE = 4
ERR_BUDGET_STUB = 6
ERR_PACKET_TOO_LARGE = 7
ERR_CODED_AREA_FULL = 8
ERR_RESET_DRAIN = 9
ERR_BAD_DESCRIPTOR = 10

# failed checks, word 13 of the record and DATA1 of BAD_DESCRIPTOR
CHECK_LINES = 1 << 0
CHECK_LEVELS = 1 << 1
CHECK_BUDGET = 1 << 2
CHECK_RESERVED = 1 << 3
CHECK_SOURCE = 1 << 4
CHECK_BUFFER = 1 << 5
CHECK_WORK = 1 << 6
CHECK_READ = 1 << 7

PAD = 32


def padded(size):
    return -(-size // PAD) * PAD


@dataclasses.dataclass
class Job:
    """One descriptor. Fields that a check looks at can be set out of range."""
    config: pk.Config
    lines: int
    source: int
    out_base: int
    out_size: int
    order: str = 'bip'
    tag: int = 0
    reserved: tuple = (0, 0, 0, 0, 0)


@dataclasses.dataclass
class Queue:
    """Windows and work region of one context, as latched at enable."""
    in_base: int
    in_size: int
    out_base: int
    out_size: int
    work_size: int


def geometry_word(config, order='bip'):
    return ((config.width // 8 - 1) | ((config.bands - 1) << 8) | (config.ls << 16) |
            (config.lxy << 20) | (int(order == 'bil') << 24) |
            (int(config.progression == 'quality') << 25))


def seg_mode_word(config):
    return (int(config.filter == '97') | (int(config.lossless) << 1) |
            ((config.layers - 1) << 2) | (int(config.roi is not None) << 4))


def descriptor_words(job):
    config = job.config
    gc0, gc1, gr0, gr1 = config.roi if config.roi else (0, 0, 0, 0)
    # the low address bits go in as given, so that misaligned addresses can be written
    return [job.source & 0xFFFFFFFF,
            ((job.source >> 32) & 0xFF) | ((job.lines & 0xFFFF) << 16),
            geometry_word(config, job.order),
            seg_mode_word(config) | ((config.bin_cap & 0xFFF) << 16),
            config.budget & 0xFFFFFFFF,
            gc0 | (gc1 << 8) | (gr0 << 16) | (gr1 << 20),
            (config.sat_level & 0xFFFF) | ((config.stuck_band & 0xFF) << 16),
            job.tag & 0xFFFFFFFF,
            job.out_base & 0xFFFFFFFF,
            (job.out_base >> 32) & 0xFF,
            job.out_size & 0xFFFFFFFF] + list(job.reserved)


def descriptor_bytes(job):
    return struct.pack('<16I', *descriptor_words(job))


def source_bytes(job):
    return job.lines * job.config.width * job.config.bands * 2


def inside(base, size, window_base, window_size):
    return window_base <= base and base + size <= window_base + window_size


def checks(job, queue, read_error=False):
    """Failed checks of a descriptor against its queue, as word 13."""
    config = job.config
    failed = 0
    if job.lines == 0:
        failed |= CHECK_LINES
    if config.ls > legal_levels(config.bands):
        failed |= CHECK_LEVELS
    if config.budget < 8:
        failed |= CHECK_BUDGET
    if any(job.reserved):
        failed |= CHECK_RESERVED
    if job.source % 32 or not inside(job.source, source_bytes(job), queue.in_base, queue.in_size):
        failed |= CHECK_SOURCE
    if (job.out_base % 256 or job.out_size % PAD or job.out_size < PAD or
            not inside(job.out_base, job.out_size, queue.out_base, queue.out_size)):
        failed |= CHECK_BUFFER
    # the work size is checked last, at job start, for a descriptor that passed the rest
    if not failed and not read_error and queue.work_size < work_needed(config, job.order):
        failed |= CHECK_WORK
    if read_error:
        failed |= CHECK_READ
    return failed


def cube_bytes(data, order='bip'):
    """The cube in memory: line after line, 16-bit samples, BIP or BIL."""
    if order == 'bil':
        data = data.transpose(0, 2, 1)
    return np.ascontiguousarray(data).astype('<u2').tobytes()


def encode_job(data, config):
    """A job's packets: segments of 64 lines numbered from 0, the last one partial
    when L is not a multiple of 64."""
    return [segment.encode_segment(part, config, number)
            for number, part in enumerate(segment.split_segments(data))]


def packet_errors(result):
    """Error codes a packet raises before it reaches the job buffer, in order."""
    codes = []
    if any(code.area_full for code in (result.codes or [])):
        codes.append(ERR_CODED_AREA_FULL)
    if result.header.flags & pk.FLAG_STUB:
        codes.append(ERR_BUDGET_STUB)
    return codes


@dataclasses.dataclass
class Output:
    image: bytes
    written: int
    packets: int
    flags: int
    status: int
    error: int


def job_output(results, size, refused_from=None):
    """Packets written back to back from offset 0, each padded to 32 bytes. A packet
    that does not fit becomes the stub with the stub and truncated flags, written
    when 32 bytes are left. flags is the OR over every packet of the job, also
    over one that was not written.

    refused_from is the buffer offset from which memory answers writes with an
    error. The first packet that reaches it halts the context, so the job ends
    with ERROR, and written and packets count only the packets before it. The
    packets after it depend on where the drain found the job, so flags and the
    image past that packet are not the hardware's then."""
    image = bytearray()
    packets = 0
    flags = 0
    status = DONE
    errors = []
    counted = None
    for result in results:
        data = result.packet
        errors += packet_errors(result)
        if padded(len(data)) > size - len(image):
            status = TRUNCATED
            errors.append(ERR_PACKET_TOO_LARGE)
            data = pk.stub(data[2] | pk.FLAG_TRUNCATED, data[3],
                           struct.unpack_from('<I', data, 4)[0])
            if size - len(image) < PAD:
                flags |= data[2]
                continue
        if (refused_from is not None and counted is None and
                len(image) + padded(len(data)) > refused_from):
            counted = (len(image), packets)
            status = ERROR
            errors.append(ERR_AXI_RESPONSE)
        flags |= data[2]
        image += data + bytes(padded(len(data)) - len(data))
        packets += 1
    written, packets = counted if counted else (len(image), packets)
    return Output(bytes(image), written, packets, flags, status, errors[0] if errors else 0)


def record_words(status, error=0, written=0, packets=0, flags=0, tag=0, failed=0):
    return [RECORD_WRITTEN | (error << 8) | status, written, packets, flags, tag, failed, 0, 0]


def done_record(output, tag):
    return record_words(output.status, output.error, output.written, output.packets,
                        output.flags, tag)


def refused_record(failed, tag):
    return record_words(REFUSED, ERR_BAD_DESCRIPTOR, tag=tag, failed=failed)


def drained_packet(config, number, flags):
    """The header-only packet of the segment being read when a drain starts."""
    return segment.encode_segment(np.zeros((0, config.width, config.bands), np.uint16),
                                  config, number, flags).packet


def split_buffer(image, written):
    """Packets found in the first written bytes of a job buffer."""
    packets = []
    offset = 0
    while offset < written:
        header = pk.unpack_header(image[offset:offset + pk.HEADER_BYTES])
        length = pk.STUB_BYTES if header.flags & pk.FLAG_STUB else struct.unpack_from(
            '<I', image, offset + 16)[0]
        packets.append(bytes(image[offset:offset + length]))
        offset += padded(length)
    return packets
