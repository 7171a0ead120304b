#!/usr/bin/env python3
"""Memory images, register scripts and expected job buffers of the archive tests."""

import argparse
import json
import os
import re
import struct
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', '..', 'model'))

import numpy as np  # noqa: E402

from ith_model import archive as ar, cube, packet as pk  # noqa: E402
from ith_model.tree import legal_levels  # noqa: E402

import control_tests  # noqa: E402
import queue_tests  # noqa: E402

CONTEXTS = 8
WORK_BASE = 0x10_0000_0000
IN_BASE = 0x20_0000_0000
OUT_BASE = 0x30_0000_0000
STRIDE = 0x00_0200_0000
WINDOW = 0x00_0100_0000
CUBES = 0x1_0000
BUFFER_STRIDE = 0x4_0000
ENTRIES = 16
SLACK = 256
PATTERN = 0xEEEE_EEEE
WORK_SIZE = 0x40_0000

# global and context registers
REG_CONFIG = 0x008
REG_CTRL = 0x00C
REG_LINE_TIMEOUT = 0x010
REG_IRQ_PENDING = 0x014
REG_IRQ_ENABLE = 0x018
CTX_CTRL = 0x00
CTX_STATUS = 0x04
CTX_GEOMETRY = 0x08
CTX_WEIGHT = 0x0C
CTX_WORK = 0x10
CTX_RING = 0x1C
CTX_RING_WRITE = 0x28
CTX_OVERRUN = 0x58

# queue registers
Q_BASE_LO = 0x00
Q_BASE_HI = 0x04
Q_ENTRIES = 0x08
Q_TAIL = 0x0C
Q_HEAD = 0x10
Q_CTRL = 0x14
Q_STATUS = 0x18
Q_JOBS = 0x1C
Q_SKIPPED = 0x20
IN_BASE_LO = 0x24
IN_BASE_HI = 0x28
IN_SIZE = 0x2C

OKAY = 0
SLVERR = 2
POLL = 1_500_000


def ctx_reg(ctx, offset):
    return 0x100 * (ctx + 1) + offset


def queue_reg(ctx, offset):
    return 0x1000 + 0x40 * ctx + offset


def job(width, bands, lines, lossless=True, bpppb=2.0, order='bip', **fields):
    return dict(width=width, bands=bands, lines=lines, lossless=lossless, bpppb=bpppb,
                order=order, **fields)


# Use case 6: every queue a few jobs of its own geometries and modes
QUEUES = [
    [job(16, 8, 64, lxy=2), job(8, 4, 70, lossless=False, order='bil'), job(16, 3, 20)],
    [job(8, 8, 130, lossless=False, progression='quality', layers=2), job(16, 2, 64, order='bil')],
    [job(24, 4, 40, order='bil'), job(8, 13, 66)],
    [job(16, 1, 100, lossless=False, lxy=3), job(8, 8, 8)],
    [job(16, 4, 64, lossless=False, bpppb=1.0, order='bil'), job(16, 8, 70, roi=(0, 0, 0, 3))],
    [job(8, 4, 20), job(16, 6, 130), job(8, 2, 64, lossless=False), job(8, 4, 30)],
    [job(8, 16, 64, lossless=False), job(16, 4, 90, order='bil')],
    [job(32, 2, 64), job(8, 8, 33, lossless=False, order='bil')],
]
WEIGHTS = [1, 2, 1, 3, 1, 2, 1, 1]
ABORT_QUEUE = 5
ABORT_JOB = 1
ABORT_LINE = 80
AFTER_ABORT = job(8, 4, 20, cube_seed=99)

# Fault tests: a short run of the other seven queues next to the faulty one
SHORT = [[job(16, 4, 40)], [job(8, 8, 64, lossless=False)], [job(8, 2, 70, order='bil')],
         [job(16, 2, 30)], [job(8, 4, 66, lossless=False, order='bil')], [job(16, 1, 64)],
         [job(8, 6, 20)], [job(24, 2, 64)]]
TRUNCATED_QUEUE = 1
# the work region of the refused queue holds W 32, NB 8 but not the W 64 job
REFUSED_QUEUE = 2
REFUSED_WORK = ar.work_needed(pk.Config(width=32, bands=8, ls=3, lxy=3))
ERROR_QUEUE = 3
ERROR_LINE = 70
SHORT_TIMEOUT = 32

# fair share: two segments a queue transformed with the lanes off
FAIR_WEIGHTS = [1, 1, 1, 1, 2, 2, 3, 3]
FAIR_JOBS = [[job(64, 8, 128, lossless=(c % 2 == 0))] for c in range(CONTEXTS)]


def make_config(spec, ctx):
    width, bands = spec['width'], spec['bands']
    lossless = spec['lossless']
    ls = spec.get('ls', legal_levels(bands))
    budget = spec.get('budget')
    if budget is None:
        budget = 16 * 64 * width * bands if lossless else int(spec['bpppb'] * 64 * width *
                                                              bands / 8)
    return pk.Config(width=width, bands=bands, ls=ls, lxy=spec.get('lxy', 1),
                     filter='53' if lossless else '97', lossless=lossless,
                     progression=spec.get('progression', 'resolution'),
                     layers=spec.get('layers', 1), budget=budget,
                     bin_cap=spec.get('bin_cap', 0x100), roi=spec.get('roi'),
                     sat_level=spec.get('sat_level', 65535),
                     stuck_band=spec.get('stuck_band', 0), context=ctx)


class Writer:
    """Script commands, memory preloads and expectations of one test."""

    def __init__(self, out, name):
        self.out = os.path.join(out, name)
        os.makedirs(self.out, exist_ok=True)
        self.lines = []
        self.memories = []
        self.memory = {}
        self.expect = dict(phases=[])
        self.phase = None

    def command(self, *tokens):
        self.lines.append(' '.join(t if isinstance(t, str) else '%x' % t for t in tokens))

    def write(self, addr, value, resp=OKAY):
        self.command('write', addr, value & 0xFFFFFFFF, resp)

    def read(self, addr, value, mask=0xFFFFFFFF, what='-'):
        self.command('read', addr, value & 0xFFFFFFFF, mask, what.replace(' ', '_'))

    def poll(self, addr, value, mask=0xFFFFFFFF, what='-', limit=POLL):
        self.command('poll', addr, value & 0xFFFFFFFF, mask, limit, what.replace(' ', '_'))

    def store(self, addr, data):
        for offset in range(0, len(data), 32):
            word = data[offset:offset + 32]
            self.memory[addr + offset] = word + bytes(32 - len(word))

    def begin_phase(self, number):
        self.command('phase', number)
        self.phase = dict(number=number, queues=[], dumps=[], faults={})
        self.expect['phases'].append(self.phase)
        self.command('noerror')
        self.command('reset', 8)
        self.memory = {}
        self.memories.append(self.memory)
        self.command('load', 'memory_p%d.txt' % number)

    def dump(self, name, addr, size):
        self.command('dump', name, addr, size)
        self.phase['dumps'].append(name)

    def finish(self):
        with open(os.path.join(self.out, 'script.txt'), 'w') as handle:
            handle.write('\n'.join(self.lines) + '\n')
        for number, memory in enumerate(self.memories):
            with open(os.path.join(self.out, 'memory_p%d.txt' % number), 'w') as handle:
                for addr in sorted(memory):
                    words = struct.unpack('<8I', memory[addr])
                    handle.write('%010x %s\n' % (addr, ' '.join('%08x' % w for w in words)))
        with open(os.path.join(self.out, 'expect.json'), 'w') as handle:
            json.dump(self.expect, handle, indent=1)


def queue_of(ctx, work_size=WORK_SIZE):
    return ar.Queue(IN_BASE + ctx * STRIDE, WINDOW, OUT_BASE + ctx * STRIDE, WINDOW, work_size)


def build_jobs(writer, ctx, specs, seed, first_index=0, work_size=WORK_SIZE):
    """Descriptors of a queue in its ring, cubes in its input window, and the expected
    output of every job. Returns one dict per entry."""
    queue = queue_of(ctx, work_size)
    entries = []
    cube_at = queue.in_base + CUBES + first_index * 0x10_0000
    for n, spec in enumerate(specs):
        index = first_index + n
        config = make_config(spec, ctx)
        lines = spec['lines']
        data = cube.generate(spec.get('cube_seed', seed * 101 + ctx * 13 + index), lines,
                             spec['width'], spec['bands'])
        # a descriptor that fails its checks has no packets
        results = [] if spec.get('refused') else ar.encode_job(data, config)
        image = ar.cube_bytes(data, spec['order'])
        source = spec.get('source', cube_at)
        cube_at += -(-len(image) // 4096) * 4096 + 4096
        out = queue.out_base + index * BUFFER_STRIDE + spec.get('out_offset', 0)
        need = sum(ar.padded(len(r.packet)) for r in results)
        size = spec.get('out_size', need + 64)
        entry = ar.Job(config, lines, source, out, size,
                       spec['order'], tag=0x7A60_0000 | (ctx << 12) | index,
                       reserved=spec.get('reserved', (0, 0, 0, 0, 0)))
        if 'lines_field' in spec:
            entry.lines = spec['lines_field']
        writer.store(source, image)
        writer.store(queue.in_base + index * ar.DESC_BYTES, ar.descriptor_bytes(entry))
        failed = ar.checks(entry, queue, spec.get('read_error', False))
        output = ar.job_output(results, size)
        entries.append(dict(index=index, job=entry, spec=spec, results=results,
                            output=output, failed=failed, source=source,
                            source_bytes=len(image), out=out, size=size))
    return entries


def configure_queue(writer, ctx, entries, weight, work_size=WORK_SIZE):
    queue = queue_of(ctx, work_size)
    first = entries[0]['job']
    work = WORK_BASE + ctx * STRIDE
    writes = [(CTX_WORK, work & 0xFFFFFFFF), (CTX_WORK + 4, work >> 32),
              (CTX_WORK + 8, queue.work_size),
              (CTX_RING, queue.out_base & 0xFFFFFFFF), (CTX_RING + 4, queue.out_base >> 32),
              (CTX_RING + 8, queue.out_size), (CTX_WEIGHT, weight),
              (CTX_GEOMETRY, ar.geometry_word(first.config, first.order))]
    for offset, value in writes:
        writer.write(ctx_reg(ctx, offset), value)
    for offset, value in [(Q_BASE_LO, queue.in_base & 0xFFFFFFFF), (Q_BASE_HI, queue.in_base >> 32),
                          (Q_ENTRIES, ENTRIES), (IN_BASE_LO, queue.in_base & 0xFFFFFFFF),
                          (IN_BASE_HI, queue.in_base >> 32), (IN_SIZE, queue.in_size)]:
        writer.write(queue_reg(ctx, offset), value)
    writer.write(ctx_reg(ctx, CTX_CTRL), 1)


def fill_buffers(writer, entries):
    for entry in entries:
        writer.command('fill', entry['out'], entry['size'] + SLACK, PATTERN)


def dump_queue(writer, ctx, entries):
    queue = queue_of(ctx)
    for entry in entries:
        name = 'p%d_q%d_e%d' % (writer.phase['number'], ctx, entry['index'])
        writer.dump(name + '_desc', queue.in_base + entry['index'] * ar.DESC_BYTES, ar.DESC_BYTES)
        writer.dump(name + '_buf', entry['out'], entry['size'] + SLACK)


def expectation(writer, ctx, entry, kind, name=None):
    """What the checker compares: the expected buffer image goes to a file."""
    name = name or 'p%d_q%d_e%d' % (writer.phase['number'], ctx, entry['index'])
    output = entry['output']
    with open(os.path.join(writer.out, name + '_exp.bin'), 'wb') as handle:
        handle.write(output.image)
    packets = [r.packet for r in entry['results']]
    with open(os.path.join(writer.out, name + '_model.hex'), 'w') as handle:
        for data in packets:
            handle.write(data.hex() + '\n')
    job = entry['job']
    config = job.config
    if kind == 'refused':
        record = ar.refused_record(entry['failed'], job.tag)
    else:
        record = ar.done_record(output, job.tag)
    return dict(name=name, ctx=ctx, index=entry['index'], kind=kind, record=record,
                descriptor=list(ar.descriptor_words(job)), size=entry['size'],
                written=output.written, failed=entry['failed'], tag=job.tag,
                source=entry['source'], source_bytes=entry['source_bytes'], out=entry['out'],
                config=dict(width=config.width, bands=config.bands, ls=config.ls,
                            lxy=config.lxy, filter=config.filter, lossless=config.lossless,
                            progression=config.progression, layers=config.layers,
                            budget=config.budget, bin_cap=config.bin_cap,
                            roi=config.roi, context=ctx))


def global_setup(writer, lanes=0xFF, line_timeout=None):
    writer.write(REG_CTRL, lanes << 8)
    if line_timeout is not None:
        writer.write(REG_LINE_TIMEOUT, line_timeout)
    writer.write(REG_IRQ_ENABLE, 0xFFFF)


def run_queues(writer, queues, weights, seed, abort=None):
    """One phase: every queue configured and its tail written."""
    plan = [build_jobs(writer, ctx, specs, seed) for ctx, specs in enumerate(queues)]
    extra = None
    if abort is not None:
        extra = build_jobs(writer, abort, [AFTER_ABORT], seed, first_index=len(queues[abort]))
    start_queues(writer, plan, weights, extra=extra)
    return plan, extra


def start_queues(writer, plan, weights, work_sizes=None, extra=None, before_tail=None,
                 lanes=0xFF, line_timeout=None):
    work_sizes = work_sizes or [WORK_SIZE] * CONTEXTS
    for entries in plan:
        fill_buffers(writer, entries)
    if extra:
        fill_buffers(writer, extra)
    global_setup(writer, lanes, line_timeout)
    for ctx, entries in enumerate(plan):
        configure_queue(writer, ctx, entries, weights[ctx], work_sizes[ctx])
    for ctx in range(CONTEXTS):
        writer.poll(ctx_reg(ctx, CTX_STATUS), 1, 3, 'context %d running' % ctx, 2000)
    writer.read(REG_CONFIG, 0x188, what='CONFIG')
    for ctx, entries in enumerate(plan):
        for entry in entries:
            if entry['spec'].get('read_error'):
                base = queue_of(ctx).in_base + entry['index'] * ar.DESC_BYTES
                writer.command('error', base, base + ar.DESC_BYTES, SLVERR, 1, 0)
    if before_tail:
        before_tail()
    for ctx, entries in enumerate(plan):
        writer.write(queue_reg(ctx, Q_TAIL), len(entries))


def final_queue_checks(writer, ctx, entries, jobs, skipped, last_status, limit=POLL):
    tail = entries[-1]['index'] + 1
    writer.poll(queue_reg(ctx, Q_JOBS), jobs, what='queue %d jobs' % ctx, limit=limit)
    writer.poll(queue_reg(ctx, Q_HEAD), tail, 0xFFFF, 'queue %d head' % ctx, 4000)
    writer.read(queue_reg(ctx, Q_SKIPPED), skipped, what='queue %d skipped' % ctx)
    writer.read(queue_reg(ctx, Q_STATUS), last_status << 8, 0xFF03, 'queue %d status' % ctx)
    writer.read(queue_reg(ctx, Q_CTRL), 0, 1, 'queue %d abort' % ctx)
    writer.read(ctx_reg(ctx, CTX_OVERRUN), 0, what='context %d overrun beats' % ctx)


def close_phase(writer, plan, kinds, extra=None, abort=None, limit=POLL):
    for ctx, entries in enumerate(plan):
        if ctx == abort:
            continue
        last = entries[-1]
        status = ar.REFUSED if kinds[ctx][-1] == 'refused' else last['output'].status
        final_queue_checks(writer, ctx, entries, len(entries), 0, status, limit)
        writer.read(ctx_reg(ctx, CTX_STATUS), 1, 3, 'context %d running' % ctx)
        if kinds[ctx][-1] == 'done':
            writer.read(ctx_reg(ctx, CTX_RING_WRITE), last['output'].written,
                        what='context %d RING_WRITE after its last job' % ctx)
    writer.read(REG_IRQ_PENDING, 0xFF, 0xFF, 'a completion on every queue')
    writer.command('errlog', 'p%d_errlog' % writer.phase['number'])
    writer.phase['errlog'] = 'p%d_errlog' % writer.phase['number']
    for ctx, entries in enumerate(plan):
        everything = entries + (extra if ctx == abort and extra else [])
        dump_queue(writer, ctx, everything)
        queue = []
        for entry, kind in zip(everything, kinds[ctx]):
            queue.append(expectation(writer, ctx, entry, kind))
        writer.phase['queues'].append(queue)


def use_case_6(writer, seed):
    for number in (0, 1):
        writer.begin_phase(number)
        abort = ABORT_QUEUE if number == 1 else None
        plan, extra = run_queues(writer, QUEUES, WEIGHTS, seed, abort=abort)
        kinds = [['done'] * len(specs) for specs in QUEUES]
        if abort is not None:
            entry = plan[abort][ABORT_JOB]
            line_bytes = entry['job'].config.width * entry['job'].config.bands * 2
            writer.command('wait_read', entry['source'] + ABORT_LINE * line_bytes,
                           entry['source'] + entry['source_bytes'], POLL)
            writer.write(queue_reg(abort, Q_CTRL), 1)
            writer.read(queue_reg(abort, Q_CTRL), 1, 1, 'abort in progress')
            writer.poll(queue_reg(abort, Q_CTRL), 0, 1, 'abort done')
            entries = plan[abort]
            skipped = len(entries) - ABORT_JOB - 1
            writer.read(queue_reg(abort, Q_HEAD), len(entries), 0xFFFF, 'head at the old tail')
            writer.read(queue_reg(abort, Q_SKIPPED), skipped, what='entries skipped')
            writer.read(queue_reg(abort, Q_JOBS), ABORT_JOB + 1, what='records after the abort')
            writer.read(queue_reg(abort, Q_STATUS), ar.ABORTED << 8, 0xFF00, 'aborted status')
            writer.write(queue_reg(abort, Q_TAIL), len(entries) + 1)
            final_queue_checks(writer, abort, entries + extra, ABORT_JOB + 2, skipped, ar.DONE)
            kinds[abort] = (['done'] * ABORT_JOB + ['aborted'] +
                            ['skipped'] * skipped + ['done'])
            writer.phase['faults'] = dict(abort=abort)
        close_phase(writer, plan, kinds, extra, abort)


def refused_specs():
    base = dict(width=8, bands=4, lines=20, lossless=True, bpppb=2.0, order='bip')
    queue = queue_of(REFUSED_QUEUE)
    bad = dict(base, refused=True)
    return [
        dict(base),
        dict(bad, lines_field=0),
        dict(bad, bands=4, ls=3),
        dict(bad, lossless=False, budget=4),
        dict(bad, reserved=(0, 1, 0, 0, 0)),
        dict(bad, source=queue.in_base + queue.in_size - 1024),
        dict(bad, out_offset=0x20),
        dict(bad, out_size=16),
        dict(bad, out_offset=WINDOW - 8 * BUFFER_STRIDE - 0x1000, out_size=0x2000),
        dict(bad, width=64, bands=8, ls=3, lxy=3),
        dict(bad, read_error=True),
        dict(bad, lines_field=0, lossless=False, budget=2, reserved=(0, 0, 0, 0, 5)),
        dict(base),
    ]


def truncation_jobs(writer, seed):
    """One stub written and the last packet lost; only a stub; an exact fit; the
    stub of a partial segment."""
    specs = [job(8, 4, 192), job(8, 4, 128), job(8, 4, 64), job(8, 2, 30)]
    entries = build_jobs(writer, TRUNCATED_QUEUE, specs, seed)
    sizes = [[ar.padded(len(r.packet)) for r in e['results']] for e in entries]
    wanted = [sizes[0][0] + 32, 32, sum(sizes[2]), 64]
    return build_jobs(writer, TRUNCATED_QUEUE,
                      [dict(spec, out_size=size) for spec, size in zip(specs, wanted)], seed)


def fault_test(writer, seed, kind):
    for number in (0, 1):
        writer.begin_phase(number)
        queues = [list(specs) for specs in SHORT]
        kinds = [['done'] * len(specs) for specs in queues]
        work_sizes = [WORK_SIZE] * CONTEXTS
        fault = kind if number == 1 else None
        if fault == 'refused':
            queues[REFUSED_QUEUE] = refused_specs()
            kinds[REFUSED_QUEUE] = ['done'] + ['refused'] * 11 + ['done']
            work_sizes[REFUSED_QUEUE] = REFUSED_WORK
        if fault == 'axi_error':
            queues[ERROR_QUEUE] = [job(8, 4, 130), job(16, 2, 30)]
            kinds[ERROR_QUEUE] = ['error', 'done']
        plan = [build_jobs(writer, ctx, specs, seed, work_size=work_sizes[ctx])
                for ctx, specs in enumerate(queues)]
        if fault == 'truncated':
            plan[TRUNCATED_QUEUE] = truncation_jobs(writer, seed)
            kinds[TRUNCATED_QUEUE] = ['done'] * 4
        before_tail = None
        if fault == 'axi_error':
            entry = plan[ERROR_QUEUE][0]
            line_bytes = entry['job'].config.width * entry['job'].config.bands * 2
            low = entry['source'] + ERROR_LINE * line_bytes
            high = entry['source'] + entry['source_bytes']

            def before_tail():
                writer.command('error', low, high, SLVERR, 1, 0)
        # a short LINE_TIMEOUT in the truncation runs, which the archive variant ignores
        start_queues(writer, plan, [1] * CONTEXTS, work_sizes, before_tail=before_tail,
                     line_timeout=SHORT_TIMEOUT if kind == 'truncated' else None)
        if fault == 'axi_error':
            halted(writer, ERROR_QUEUE)
        queue = {'truncated': TRUNCATED_QUEUE, 'refused': REFUSED_QUEUE,
                 'axi_error': ERROR_QUEUE}.get(fault)
        writer.phase['faults'] = dict(kind=fault, ctx=queue) if fault else {}
        close_phase(writer, plan, kinds)


def halted(writer, ctx):
    """The error job's record, the context halted until RESUME, then the next job."""
    writer.poll(queue_reg(ctx, Q_JOBS), 1, what='error record')
    writer.read(queue_reg(ctx, Q_STATUS), ar.ERROR << 8, 0xFF00, 'error status')
    writer.poll(ctx_reg(ctx, CTX_STATUS), 3, 3, 'context halted', 4000)
    writer.read(REG_IRQ_PENDING, 1 << (8 + ctx), 1 << (8 + ctx), 'halted context pending')
    writer.command('wait', 20000)
    writer.read(queue_reg(ctx, Q_JOBS), 1, what='no job while halted')
    writer.read(queue_reg(ctx, Q_HEAD), 1, 0xFFFF, 'head after the error job')
    writer.command('noerror')
    writer.write(ctx_reg(ctx, CTX_CTRL), 5)
    writer.poll(ctx_reg(ctx, CTX_STATUS), 1, 3, 'running after RESUME', 4000)


def fair_share(writer, seed):
    writer.begin_phase(0)
    plan = [build_jobs(writer, ctx, specs, seed) for ctx, specs in enumerate(FAIR_JOBS)]
    start_queues(writer, plan, FAIR_WEIGHTS, lanes=0)
    for entries in plan:
        entry = entries[0]
        end = entry['source'] + entry['source_bytes']
        writer.command('wait_read', end - 32, end, 2 * POLL)
    # vdwt's coefficient store writes (ID 2) pause while it waits for a weight-1 queue's
    # tokens, about 2,048 * 14 clocks a strip in strict share, so only a longer pause
    # means that the first segments are transformed
    writer.command('wait_quiet', 2, 40000, 2 * POLL)
    writer.command('lanes_start')
    writer.write(REG_CTRL, 0xFF00)
    # a weight-1 queue takes about 14 / 8 of its lane cycles in clocks
    close_phase(writer, plan, [['done'] for _ in plan], limit=3 * POLL)
    writer.command('lanes_dump', 'lanes')
    # Only the first segment of a queue is sure to be transformed while the lanes are
    # off (vdwt waits for a free coefficient slot), so a queue is backlogged until it
    # has dispatched that segment's groups.
    groups = [8 * (e[0]['job'].config.width // 8) for e in plan]
    writer.expect['fair'] = dict(weights=FAIR_WEIGHTS, groups=groups, lanes='lanes')


def registers(writer, seed):
    writer.begin_phase(0)
    writer.read(0x000, 0x4948_5343, what='ID')
    writer.read(0x004, 0x0001_0000, what='VERSION')
    writer.read(REG_CONFIG, 0x188, what='CONFIG')
    rw = [(Q_BASE_LO, 0xFFFF_FFC0), (Q_BASE_HI, 0xFF), (Q_ENTRIES, 0xFFFF),
          (IN_BASE_LO, 0xFFFF_F000), (IN_BASE_HI, 0xFF), (IN_SIZE, 0xFFFF_F000)]
    ro = [Q_HEAD, Q_STATUS, Q_JOBS, Q_SKIPPED]
    for ctx in range(CONTEXTS):
        for offset in range(0, 0x40, 4):
            writer.read(queue_reg(ctx, offset), 0, what='queue %d offset %02x at reset' % (
                ctx, offset))
        for offset, mask in rw:
            writer.write(queue_reg(ctx, offset), 0xFFFF_FFFF)
            writer.read(queue_reg(ctx, offset), mask, what='queue %d offset %02x' % (ctx, offset))
        for offset in ro:  # Q_CTRL is left out: a 1 there aborts
            writer.write(queue_reg(ctx, offset), 0xFFFF_FFFF)
            writer.read(queue_reg(ctx, offset), 0, what='queue %d read-only %02x' % (ctx, offset))
        for offset in range(0x30, 0x40, 4):
            writer.write(queue_reg(ctx, offset), 0xFFFF_FFFF)
            writer.read(queue_reg(ctx, offset), 0, what='queue %d unmapped %02x' % (ctx, offset))
        # Q_TAIL against Q_ENTRIES 0xFFFF, then 4
        writer.write(queue_reg(ctx, Q_TAIL), 0xFFFF, SLVERR)
        writer.read(queue_reg(ctx, Q_TAIL), 0, what='queue %d tail after SLVERR' % ctx)
        writer.write(queue_reg(ctx, Q_TAIL), 0xFFFF_FFFE)
        writer.read(queue_reg(ctx, Q_TAIL), 0xFFFE, what='queue %d tail' % ctx)
        writer.write(queue_reg(ctx, Q_ENTRIES), 4)
        for value in (4, 5, 0xFFFF):
            writer.write(queue_reg(ctx, Q_TAIL), value, SLVERR)
            writer.read(queue_reg(ctx, Q_TAIL), 0xFFFE, what='queue %d tail kept' % ctx)
        writer.write(queue_reg(ctx, Q_TAIL), 3)
        writer.read(queue_reg(ctx, Q_TAIL), 3, what='queue %d tail' % ctx)
        writer.write(queue_reg(ctx, Q_TAIL), 0)
        writer.read(queue_reg(ctx, Q_HEAD), 0, what='queue %d head' % ctx)
        # context registers of every context, GEOMETRY read as written
        writer.write(ctx_reg(ctx, CTX_WEIGHT), 0x1_0000 | (ctx + 1))
        writer.read(ctx_reg(ctx, CTX_WEIGHT), ctx + 1, what='context %d WEIGHT' % ctx)
        writer.write(ctx_reg(ctx, CTX_GEOMETRY), 0x0337_1F07)
        writer.read(ctx_reg(ctx, CTX_GEOMETRY), 0x0337_1F07, what='context %d GEOMETRY' % ctx)
        writer.read(ctx_reg(ctx, CTX_STATUS), 0, 3, 'context %d disabled' % ctx)
    writer.read(0x1200, 0, what='past the last queue')
    writer.read(0x0900, 0, what='past the last context')
    # an enabled queue checks Q_TAIL against its latched Q_ENTRIES
    ctx = 6
    entries = build_jobs(writer, ctx, [job(8, 4, 20)], seed)
    queue = queue_of(ctx)
    writer.write(queue_reg(ctx, Q_ENTRIES), 2)
    configure_queue(writer, ctx, entries, 1)
    writer.poll(ctx_reg(ctx, CTX_STATUS), 1, 3, 'context %d running' % ctx, 2000)
    writer.write(queue_reg(ctx, Q_TAIL), ENTRIES, SLVERR)
    writer.read(queue_reg(ctx, Q_TAIL), 0, 0xFFFF, 'tail kept')
    writer.read(queue_reg(ctx, Q_STATUS), 0, 0x3, 'queue idle')
    writer.read(queue_reg(ctx, IN_BASE_LO), queue.in_base & 0xFFFF_F000, what='IN_BASE_LO')
    writer.read(queue_reg(ctx, IN_SIZE), WINDOW, what='IN_SIZE')
    writer.command('wait', 2000)
    writer.read(queue_reg(ctx, Q_JOBS), 0, what='no record for an empty queue')


TESTS = {
    'use_case_6': use_case_6,
    'truncated': lambda w, s: fault_test(w, s, 'truncated'),
    'refused': lambda w, s: fault_test(w, s, 'refused'),
    'axi_error': lambda w, s: fault_test(w, s, 'axi_error'),
    'fair_share': fair_share,
    'registers': registers,
}
queue_tests.register(sys.modules[__name__], TESTS)
control_tests.register(sys.modules[__name__], TESTS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--tests', nargs='*', default=None)
    args = parser.parse_args()
    chosen = args.tests
    # run_unit.sh passes the bench its test in SIM_ARGS
    match = re.search(r'\+test=(\S+)', os.environ.get('SIM_ARGS', ''))
    if chosen is None:
        chosen = [match.group(1)] if match else list(TESTS)
    for name in chosen:
        writer = Writer(args.out, name)
        TESTS[name](writer, args.seed)
        writer.finish()
        print('%s: %d commands, %s memory words' % (
            name, len(writer.lines), ' and '.join(str(len(m)) for m in writer.memories)))


if __name__ == '__main__':
    main()
