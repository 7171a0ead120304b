"""Queue protocol tests of the archive top."""

import dataclasses
import os
import random
import struct

from ith_model import archive as ar, cube

CUBE_STRIDE = 0x4_0000
TAG = 0x5100_0000
FINAL_POLL = 3_000_000

# set by register(): the helpers of gen.py
base = None


def job(width, bands, lines, **fields):
    return base.job(width, bands, lines, **fields)


class Plan:
    """One queue of a phase: ring size, entries in submission order, batches."""

    def __init__(self, ctx, entries=16, weight=1):
        self.ctx = ctx
        self.ring = entries
        self.weight = weight
        self.entries = []
        self.batches = []
        self.dumped = 0
        self.submitted = 0
        self.stored = 0


def make_entry(writer, plan, spec, seed, work_size=None):
    g = base
    ctx = plan.ctx
    serial = len(plan.entries)
    slot = serial % plan.ring
    queue = g.queue_of(ctx, work_size or g.WORK_SIZE)
    config = g.make_config(spec, ctx)
    lines = spec['lines']
    data = cube.generate(spec.get('cube_seed', seed * 211 + ctx * 17 + serial + 500), lines,
                         spec['width'], spec['bands'])
    results = [] if spec.get('refused') else ar.encode_job(data, config)
    image = ar.cube_bytes(data, spec['order'])
    source = spec.get('source', queue.in_base + g.CUBES + serial * CUBE_STRIDE)
    offset = spec.get('out_at', serial * g.BUFFER_STRIDE + spec.get('out_offset', 0))
    out = queue.out_base + offset
    need = sum(ar.padded(len(r.packet)) for r in results)
    size = spec.get('out_size', need + spec.get('out_delta', 64))
    size = max(size, spec.get('out_floor', 32))
    if spec.get('at_end'):
        # the cube and the job buffer end within a beat of their windows' ends
        source = queue.in_base + queue.in_size - ar.padded(len(image))
        size = -(-size // 256) * 256
        out = queue.out_base + queue.out_size - size
    entry = ar.Job(config, lines, source, out, size, spec['order'],
                   tag=TAG | (writer.phase['number'] << 20) | (ctx << 12) | serial,
                   reserved=spec.get('reserved', (0, 0, 0, 0, 0)))
    if 'lines_field' in spec:
        entry.lines = spec['lines_field']
    # nothing of a refused job is read, and its source may overlap other cubes
    if not spec.get('refused'):
        writer.store(source, image)
    failed = ar.checks(entry, queue)
    if spec.get('refused') and not failed:
        raise ValueError('queue %d entry %d: a refused descriptor passes every check' % (
            ctx, serial))
    if failed and not spec.get('refused'):
        raise ValueError('queue %d entry %d fails checks 0x%x' % (ctx, serial, failed))
    output = ar.job_output(results, size)
    name = 'p%d_q%d_s%d' % (writer.phase['number'], ctx, serial)
    entry = dict(index=slot, serial=serial, name=name, job=entry, spec=spec, results=results,
                 output=output, failed=failed, source=source, source_bytes=len(image), out=out,
                 size=size, desc_addr=queue.in_base + slot * ar.DESC_BYTES,
                 kind=spec.get('kind', 'refused' if spec.get('refused') else 'done'))
    plan.entries.append(entry)
    return entry


def load_now(writer, label, entries):
    """Descriptors written into the ring while the bench runs, from a file of their own."""
    name = 'memory_%s.txt' % label
    with open(os.path.join(writer.out, name), 'w') as handle:
        for entry in entries:
            data = ar.descriptor_bytes(entry['job'])
            for offset in range(0, len(data), 32):
                words = struct.unpack('<8I', data[offset:offset + 32])
                handle.write('%010x %s\n' % (entry['desc_addr'] + offset,
                                             ' '.join('%08x' % w for w in words)))
    writer.command('load', name)


def configure(writer, plan, work_size=None):
    g = base
    queue = g.queue_of(plan.ctx, work_size or g.WORK_SIZE)
    first = plan.entries[0]['job']
    work = g.WORK_BASE + plan.ctx * g.STRIDE
    ctx = plan.ctx
    for offset, value in [(g.CTX_WORK, work & 0xFFFFFFFF), (g.CTX_WORK + 4, work >> 32),
                          (g.CTX_WORK + 8, queue.work_size),
                          (g.CTX_RING, queue.out_base & 0xFFFFFFFF),
                          (g.CTX_RING + 4, queue.out_base >> 32),
                          (g.CTX_RING + 8, queue.out_size), (g.CTX_WEIGHT, plan.weight),
                          (g.CTX_GEOMETRY, ar.geometry_word(first.config, first.order))]:
        writer.write(g.ctx_reg(ctx, offset), value)
    for offset, value in [(g.Q_BASE_LO, queue.in_base & 0xFFFFFFFF),
                          (g.Q_BASE_HI, queue.in_base >> 32), (g.Q_ENTRIES, plan.ring),
                          (g.IN_BASE_LO, queue.in_base & 0xFFFFFFFF),
                          (g.IN_BASE_HI, queue.in_base >> 32), (g.IN_SIZE, queue.in_size)]:
        writer.write(g.queue_reg(ctx, offset), value)
    writer.write(g.ctx_reg(ctx, g.CTX_CTRL), 1)


def dump_entry(writer, entry):
    writer.dump(entry['name'] + '_desc', entry['desc_addr'], ar.DESC_BYTES)
    writer.dump(entry['name'] + '_buf', entry['out'], entry['size'] + base.SLACK)


def dump_done(writer, plan, records):
    """Dumps the entries whose records are in memory, before their slots are reused."""
    while plan.dumped < min(records, plan.submitted):
        dump_entry(writer, plan.entries[plan.dumped])
        plan.dumped += 1


def record_count(plan, serials):
    return sum(1 for e in plan.entries[:serials] if e['kind'] != 'skipped')


def wait_records(writer, plan, serials, what, limit=1_500_000):
    g = base
    count = record_count(plan, serials)
    if count > 0:
        writer.command('poll_ge', g.queue_reg(plan.ctx, g.Q_JOBS), count, 0xFFFFFFFF, limit,
                       what.replace(' ', '_'))
    return count


def submit(writer, plan, count, when='now', refuse_tail=False):
    """Adds count entries: waits for ring space, dumps the entries whose slots are
    reused, writes the descriptors and then Q_TAIL."""
    g = base
    ctx = plan.ctx
    first = plan.submitted
    last = first + count - 1
    # at most ring - 1 entries pending, and a slot is rewritten only after its record
    free_after = last + 2 - plan.ring
    if free_after > 0:
        wait_records(writer, plan, free_after, 'queue %d room for entry %d' % (ctx, last))
        dump_done(writer, plan, free_after)
    if when == 'reading' and first > 0:
        previous = plan.entries[first - 1]
        if previous['kind'] == 'done' and previous['source_bytes'] > 64:
            middle = previous['source'] + previous['source_bytes'] // 2
            writer.command('wait_read', middle, previous['source'] + previous['source_bytes'],
                           1_500_000)
    if last >= plan.stored:
        load_now(writer, 'p%d_q%d_s%d' % (writer.phase['number'], ctx, first),
                 plan.entries[first:last + 1])
        plan.stored = last + 1
    plan.submitted = last + 1
    tail = plan.submitted % plan.ring
    if refuse_tail:
        writer.write(g.queue_reg(ctx, g.Q_TAIL), plan.ring, g.SLVERR)
        writer.read(g.queue_reg(ctx, g.Q_TAIL), first % plan.ring, 0xFFFF,
                    'queue %d tail kept after SLVERR' % ctx)
    writer.write(g.queue_reg(ctx, g.Q_TAIL), tail)


def store_first(writer, plan, count):
    for entry in plan.entries[:count]:
        writer.store(entry['desc_addr'], ar.descriptor_bytes(entry['job']))
    plan.stored = count


def last_status(entry):
    kind = entry['kind']
    if kind == 'refused':
        return ar.REFUSED
    if kind == 'aborted':
        return ar.ABORTED
    if kind == 'error':
        return ar.ERROR
    return entry['output'].status


def finish_queue(writer, plan, limit=FINAL_POLL, skipped=0):
    g = base
    ctx = plan.ctx
    total = wait_records(writer, plan, plan.submitted, 'queue %d records' % ctx, limit)
    writer.read(g.queue_reg(ctx, g.Q_JOBS), total, what='queue %d records in all' % ctx)
    writer.poll(g.queue_reg(ctx, g.Q_HEAD), plan.submitted % plan.ring, 0xFFFF,
                'queue %d head at the tail' % ctx, 4000)
    writer.read(g.queue_reg(ctx, g.Q_SKIPPED), skipped, what='queue %d skipped' % ctx)
    done = [e for e in plan.entries[:plan.submitted] if e['kind'] != 'skipped']
    if done:
        writer.read(g.queue_reg(ctx, g.Q_STATUS), last_status(done[-1]) << 8, 0xFF03,
                    'queue %d idle, status of the last record' % ctx)
    writer.read(g.queue_reg(ctx, g.Q_CTRL), 0, 1, 'queue %d abort' % ctx)
    writer.read(g.ctx_reg(ctx, g.CTX_OVERRUN), 0, what='context %d overrun beats' % ctx)
    if done and done[-1]['kind'] == 'done':
        writer.read(g.ctx_reg(ctx, g.CTX_RING_WRITE), done[-1]['output'].written,
                    what='context %d RING_WRITE after its last job' % ctx)
    dump_done(writer, plan, plan.submitted)


def close(writer, plans, halted=()):
    """IRQ bits and pin, error log, and the expectations of every entry."""
    g = base
    mask = 0
    for plan in plans:
        if record_count(plan, plan.submitted):
            mask |= 1 << plan.ctx
    writer.read(g.REG_IRQ_PENDING, mask, 0xFF, 'a completion bit for every queue with records')
    if mask:
        writer.command('irq', 1, 'irq_o_with_completions_pending')
    writer.write(g.REG_IRQ_PENDING, 0xFFFF)
    writer.read(g.REG_IRQ_PENDING, 0, 0xFFFF, 'completion bits cleared')
    if not halted:
        writer.command('irq', 0, 'irq_o_after_the_clear')
    writer.command('errlog', 'p%d_errlog' % writer.phase['number'])
    writer.phase['errlog'] = 'p%d_errlog' % writer.phase['number']
    for plan in plans:
        queue = []
        for entry in plan.entries[:plan.submitted]:
            expect = base.expectation(writer, plan.ctx, entry, entry['kind'], entry['name'])
            expect['serial'] = entry['serial']
            expect['desc_addr'] = entry['desc_addr']
            expect['reads'] = entry.get('reads', 1)
            queue.append(expect)
        writer.phase['queues'].append(queue)


def start(writer, plans, lanes=0xFF, work_sizes=None, backpressure=None):
    g = base
    work_sizes = work_sizes or {}
    for plan in plans:
        for entry in plan.entries:
            writer.command('fill', entry['out'], entry['size'] + g.SLACK, g.PATTERN)
    g.global_setup(writer, lanes)
    for plan in plans:
        configure(writer, plan, work_sizes.get(plan.ctx))
    for plan in plans:
        writer.poll(g.ctx_reg(plan.ctx, g.CTX_STATUS), 1, 3, 'context %d running' % plan.ctx,
                    2000)
    if backpressure:
        writer.command('backpressure', *backpressure)


def run_batches(writer, plans):
    """Batch b of every queue in turn, then every queue to its end."""
    rounds = max(len(p.batches) for p in plans)
    for number in range(rounds):
        for plan in plans:
            if number < len(plan.batches):
                count, when, refuse = plan.batches[number]
                submit(writer, plan, count, when, refuse)
    for plan in plans:
        finish_queue(writer, plan)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def small(lines=20, **fields):
    return job(8, 2, lines, **fields)


def queue_tail(writer, seed):
    """Tails written while the queues run: one entry at a time and many at once,
    wrap-around at Q_ENTRIES 2 and 5, an emptied queue refilled, refused Q_TAIL
    writes, and Q_ENTRIES written while enabled."""
    g = base
    writer.begin_phase(0)
    plans = []
    # Q_ENTRIES 2: one entry pending at a time, the ring wraps every other job
    two = Plan(0, entries=2)
    for n in range(5):
        make_entry(writer, two, job(8, 2 + n % 3, 20 + 9 * n, lossless=n % 2 == 0), seed)
    two.batches = [(1, 'now', False)] + [(1, 'now', n == 2) for n in range(1, 5)]
    plans.append(two)
    # Q_ENTRIES 5: added one at a time while the job before is read, then three at once
    five = Plan(1, entries=5, weight=2)
    specs = [job(16, 4, 70), small(), job(8, 4, 30, lossless=False), small(12, order='bil'),
             job(8, 3, 66), small(5), job(8, 8, 9, lossless=False), small(1), small(64)]
    for spec in specs:
        make_entry(writer, five, spec, seed)
    five.batches = [(1, 'now', False), (1, 'reading', False), (1, 'reading', True),
                    (1, 'reading', False), (3, 'now', False), (2, 'now', False)]
    plans.append(five)
    # fifteen entries at once in a ring of 16
    many = Plan(2, entries=16)
    for n in range(15):
        make_entry(writer, many, job(8, 1 + n % 4, 3 + 5 * n, lossless=n % 3 != 1,
                                     bpppb=1.0 + n % 2), seed)
    many.batches = [(15, 'now', True)]
    plans.append(many)
    # an emptied queue refilled after a pause
    refill = Plan(3, entries=3)
    for n in range(4):
        make_entry(writer, refill, job(16, 2, 30 + n), seed)
    refill.batches = [(1, 'now', False), (2, 'now', False), (1, 'now', False)]
    plans.append(refill)
    # a refused descriptor behind a running job waits for that job's record
    order = Plan(4, entries=4)
    make_entry(writer, order, job(16, 4, 100), seed)
    make_entry(writer, order, dict(small(10, refused=True), ls=3), seed)
    make_entry(writer, order, small(7), seed)
    order.batches = [(3, 'now', False)]
    plans.append(order)
    for plan in plans:
        store_first(writer, plan, plan.batches[0][0])
    start(writer, plans)
    # Q_ENTRIES is latched at enable: a later write leaves the ring size alone
    writer.write(g.queue_reg(0, g.Q_ENTRIES), 16)
    writer.write(g.queue_reg(0, g.Q_TAIL), 2, g.SLVERR)
    writer.read(g.queue_reg(0, g.Q_TAIL), 0, 0xFFFF, 'queue 0 tail kept at latched Q_ENTRIES')
    # a decoy descriptor at slot 2 of queue 0, which a ring of 16 would read next
    decoy = dataclasses.replace(two.entries[2]['job'], tag=0xDEC0_0000)
    writer.store(g.queue_of(0).in_base + 2 * ar.DESC_BYTES, ar.descriptor_bytes(decoy))
    # queue 3: the first job, then a pause with the queue empty
    submit(writer, refill, 1)
    wait_records(writer, refill, 1, 'queue 3 first record')
    writer.poll(g.queue_reg(3, g.Q_HEAD), 1, 0xFFFF, 'queue 3 head after the first job', 4000)
    writer.command('wait', 5000)
    writer.read(g.queue_reg(3, g.Q_JOBS), 1, what='queue 3 one record while empty')
    writer.read(g.queue_reg(3, g.Q_STATUS), 0, 3, 'queue 3 idle while empty')
    refill.batches = refill.batches[1:]
    submit(writer, order, 3)
    order.batches = []
    middle = order.entries[0]['source'] + order.entries[0]['source_bytes'] // 2
    writer.command('wait_read', middle, middle + 32, 1_500_000)
    writer.read(g.queue_reg(4, g.Q_JOBS), 0, what='queue 4 no record before the running job')
    writer.read(g.queue_reg(4, g.Q_HEAD), 0, 0xFFFF, 'queue 4 head at the running job')
    writer.read(g.queue_reg(4, g.Q_STATUS), 3, 3, 'queue 4 job in progress, next fetched')
    run_batches(writer, plans)
    close(writer, plans)


def abort_restart(writer, seed):
    """Aborts of an empty queue, of a queue working with several entries pending
    (with a Q_TAIL write and a second ABORT while the drain runs), and of a halted
    queue with entries pending; each queue then takes new jobs."""
    g = base
    writer.begin_phase(0)
    # queue 0: ABORT on a queue that never had an entry, then on an idle one
    empty = Plan(0, entries=4)
    for n in range(3):
        make_entry(writer, empty, job(8, 4, 20 + 10 * n, lossless=n != 1), seed)
    # queue 1: ABORT during the first of five jobs, two more added during the drain
    busy = Plan(1, entries=8)
    make_entry(writer, busy, job(16, 8, 130, lossless=False), seed)
    for n in range(4):
        make_entry(writer, busy, small(10 + n, kind='skipped'), seed)
    for n in range(2):
        make_entry(writer, busy, job(8, 4, 30 + n, lossless=n == 0), seed)
    busy.entries[0]['kind'] = 'aborted'
    # queue 2: a cube read error halts the context, then ABORT while halted with three
    # entries pending
    halt = Plan(2, entries=8)
    make_entry(writer, halt, job(8, 4, 130), seed)
    halt.entries[0]['kind'] = 'error'
    for n in range(3):
        make_entry(writer, halt, small(10 + n, kind='skipped'), seed)
    for n in range(2):
        make_entry(writer, halt, job(16, 2, 40 + n), seed)
    # queue 3: a plain queue beside them
    plain = Plan(3, entries=4)
    for n in range(3):
        make_entry(writer, plain, job(16, 4, 40 + 20 * n, lossless=n != 1), seed)
    # queue 4: ABORT once the cube of a one-segment job is read in full
    late = Plan(4, entries=4)
    make_entry(writer, late, job(8, 4, 64), seed)
    late.entries[0]['kind'] = 'aborted'
    make_entry(writer, late, small(12, kind='skipped'), seed)
    make_entry(writer, late, job(8, 2, 33), seed)
    # queue 5: the skipped entries wrap past the end of a ring of 4
    wrap = Plan(5, entries=4)
    for n in range(2):
        make_entry(writer, wrap, small(8 + n), seed)
    make_entry(writer, wrap, job(16, 4, 100, lossless=False), seed)
    wrap.entries[2]['kind'] = 'aborted'
    for n in range(2):
        make_entry(writer, wrap, small(14 + n, kind='skipped'), seed)
    make_entry(writer, wrap, job(8, 3, 41), seed)
    # and a second abort there, to count skipped entries across aborts
    make_entry(writer, wrap, job(16, 4, 90), seed)
    wrap.entries[6]['kind'] = 'aborted'
    for n in range(2):
        make_entry(writer, wrap, small(11 + n, kind='skipped'), seed)
    make_entry(writer, wrap, small(17), seed)
    plans = [empty, busy, halt, plain, late, wrap]
    store_first(writer, late, 2)
    store_first(writer, wrap, 2)
    store_first(writer, empty, 0)
    store_first(writer, busy, 5)
    store_first(writer, halt, 4)
    store_first(writer, plain, 3)
    start(writer, plans)

    # queue 0 before any entry
    writer.write(g.queue_reg(0, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(0, g.Q_CTRL), 0, 1, 'queue 0 abort of an empty queue done', 20000)
    for offset, value, what in [(g.Q_HEAD, 0, 'head'), (g.Q_SKIPPED, 0, 'skipped'),
                                (g.Q_JOBS, 0, 'records')]:
        writer.read(g.queue_reg(0, offset), value, 0xFFFF, 'queue 0 %s after an empty abort'
                    % what)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 1, 3, 'context 0 running after the abort', 20000)

    # queue 3 and queue 1 start; queue 2 starts with its read error armed
    writer.write(g.queue_reg(3, g.Q_TAIL), 3)
    plain.submitted = 3
    error_job = halt.entries[0]
    line_bytes = 8 * 4 * 2
    writer.command('error', error_job['source'] + 40 * line_bytes,
                   error_job['source'] + error_job['source_bytes'], g.SLVERR, 1, 0)
    writer.write(g.queue_reg(2, g.Q_TAIL), 4)
    halt.submitted = 4
    writer.write(g.queue_reg(1, g.Q_TAIL), 5)
    busy.submitted = 5
    submit(writer, empty, 2)
    submit(writer, late, 2)
    submit(writer, wrap, 2)

    # queue 3: the next descriptor fetched and waiting while the first job is read
    middle = plain.entries[0]['source'] + plain.entries[0]['source_bytes'] // 2
    writer.command('wait_read', middle, middle + 32, 1_500_000)
    writer.read(g.queue_reg(3, g.Q_STATUS), 3, 3, 'queue 3 job in progress, next fetched')
    writer.read(g.queue_reg(3, g.Q_JOBS), 0, what='queue 3 no record during its first job')

    # queue 4: ABORT after the last cube burst, while the segment is coded
    first = late.entries[0]
    end = first['source'] + first['source_bytes']
    writer.command('wait_read', end - 32, end, 1_500_000)
    writer.write(g.queue_reg(4, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(4, g.Q_CTRL), 0, 1, 'queue 4 abort done', 200000)
    writer.read(g.queue_reg(4, g.Q_SKIPPED), 1, what='queue 4 skipped')
    writer.read(g.queue_reg(4, g.Q_HEAD), 2, 0xFFFF, 'queue 4 head at the old tail')
    submit(writer, late, 1)

    # queue 5: slots 2, 3 and 0 pending, ABORT during slot 2
    submit(writer, wrap, 3)
    first = wrap.entries[2]
    middle = first['source'] + first['source_bytes'] // 2
    writer.command('wait_read', middle, middle + 32, 1_500_000)
    writer.write(g.queue_reg(5, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(5, g.Q_CTRL), 0, 1, 'queue 5 abort done', 200000)
    writer.read(g.queue_reg(5, g.Q_SKIPPED), 2, what='queue 5 skipped across the wrap')
    writer.read(g.queue_reg(5, g.Q_HEAD), 1, 0xFFFF, 'queue 5 head at the old tail')
    writer.read(g.queue_reg(5, g.Q_JOBS), 3, what='queue 5 records')
    submit(writer, wrap, 1)
    submit(writer, wrap, 3)
    first = wrap.entries[6]
    middle = first['source'] + first['source_bytes'] // 2
    writer.command('wait_read', middle, middle + 32, 1_500_000)
    writer.write(g.queue_reg(5, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(5, g.Q_CTRL), 0, 1, 'queue 5 second abort done', 200000)
    writer.read(g.queue_reg(5, g.Q_SKIPPED), 4, what='queue 5 skipped by both aborts')
    writer.read(g.queue_reg(5, g.Q_HEAD), 1, 0xFFFF, 'queue 5 head at the second old tail')
    submit(writer, wrap, 1)

    # queue 1: ABORT in mid-job, then a tail write and a second ABORT during the drain
    first = busy.entries[0]
    line_bytes = 16 * 8 * 2
    load_now(writer, 'p0_q1_s5', busy.entries[5:7])
    writer.command('wait_read', first['source'] + 80 * line_bytes,
                   first['source'] + first['source_bytes'], 1_500_000)
    writer.write(g.queue_reg(1, g.Q_CTRL), 1)
    writer.write(g.queue_reg(1, g.Q_TAIL), 7)
    busy.submitted = 7
    writer.write(g.queue_reg(1, g.Q_CTRL), 1)
    writer.read(g.queue_reg(1, g.Q_CTRL), 1, 1, 'queue 1 abort still in progress')
    writer.poll(g.queue_reg(1, g.Q_CTRL), 0, 1, 'queue 1 abort done', 200000)
    writer.read(g.queue_reg(1, g.Q_SKIPPED), 4, what='queue 1 skipped up to the old tail')
    writer.read(g.queue_reg(1, g.Q_STATUS), ar.ABORTED << 8, 0xFF00,
                'queue 1 status of the aborted job')

    # queue 2: the error record, the context halted, ABORT, RESUME, two new jobs
    writer.poll(g.queue_reg(2, g.Q_JOBS), 1, what='queue 2 error record')
    writer.read(g.queue_reg(2, g.Q_STATUS), ar.ERROR << 8, 0xFF00, 'queue 2 error status')
    writer.poll(g.ctx_reg(2, g.CTX_STATUS), 3, 3, 'context 2 halted', 4000)
    writer.read(g.queue_reg(2, g.Q_HEAD), 1, 0xFFFF, 'queue 2 head after the error job')
    writer.write(g.queue_reg(2, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(2, g.Q_CTRL), 0, 1, 'queue 2 abort while halted done', 20000)
    writer.read(g.queue_reg(2, g.Q_HEAD), 4, 0xFFFF, 'queue 2 head at the old tail')
    writer.read(g.queue_reg(2, g.Q_SKIPPED), 3, what='queue 2 pending entries skipped')
    writer.read(g.queue_reg(2, g.Q_JOBS), 1, what='queue 2 no record for skipped entries')
    writer.command('noerror')
    writer.write(g.ctx_reg(2, g.CTX_CTRL), 5)
    writer.poll(g.ctx_reg(2, g.CTX_STATUS), 1, 3, 'context 2 running after RESUME', 20000)
    submit(writer, halt, 2)

    # queue 0: ABORT of an idle queue after its jobs, then one more job
    finish_queue(writer, empty)
    writer.write(g.queue_reg(0, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(0, g.Q_CTRL), 0, 1, 'queue 0 abort of an idle queue done', 20000)
    writer.read(g.queue_reg(0, g.Q_SKIPPED), 0, what='queue 0 nothing skipped')
    writer.read(g.queue_reg(0, g.Q_HEAD), 2, 0xFFFF, 'queue 0 head kept')
    submit(writer, empty, 1)

    finish_queue(writer, busy, skipped=4)
    finish_queue(writer, halt, skipped=3)
    finish_queue(writer, empty)
    finish_queue(writer, plain)
    finish_queue(writer, late, skipped=1)
    finish_queue(writer, wrap, skipped=4)
    writer.phase['faults'] = dict(abort=1, ctx=2, contexts=[0])
    close(writer, plans)


def disable_mid_job(writer, seed):
    """ENABLE cleared while a job is read: the job gets its record, the queue waits
    while the context is disabled, and takes its next entries once enabled again."""
    g = base
    writer.begin_phase(0)
    target = Plan(0, entries=4)
    make_entry(writer, target, job(16, 8, 130, lossless=False), seed)
    target.entries[0]['kind'] = 'disabled'
    for n in range(2):
        make_entry(writer, target, job(8, 4, 20 + n), seed)
    # the entry read ahead is read again after the enable
    target.entries[1]['reads'] = 2
    other = Plan(1, entries=4)
    for n in range(2):
        make_entry(writer, other, job(16, 4, 64 + 10 * n, lossless=n == 0), seed)
    plans = [target, other]
    store_first(writer, target, 3)
    store_first(writer, other, 2)
    start(writer, plans)
    writer.write(g.queue_reg(1, g.Q_TAIL), 2)
    other.submitted = 2
    writer.write(g.queue_reg(0, g.Q_TAIL), 3)
    target.submitted = 3
    first = target.entries[0]
    line_bytes = 16 * 8 * 2
    writer.command('wait_read', first['source'] + 70 * line_bytes,
                   first['source'] + first['source_bytes'], 1_500_000)
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 0)
    writer.command('poll_ge', g.queue_reg(0, g.Q_JOBS), 1, 0xFFFFFFFF, 150000,
                   'queue_0_record_of_the_job_in_progress')
    writer.poll(g.queue_reg(0, g.Q_HEAD), 1, 0xFFFF, 'queue 0 head past the job', 4000)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 0, 3, 'context 0 disabled', 200000)
    writer.command('wait', 20000)
    writer.read(g.queue_reg(0, g.Q_JOBS), 1, what='queue 0 no job while disabled')
    writer.read(g.queue_reg(0, g.Q_STATUS), 0, 1, 'queue 0 no job in progress while disabled')
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 1)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 1, 3, 'context 0 running again', 20000)
    finish_queue(writer, target)
    finish_queue(writer, other)
    writer.phase['faults'] = dict(ctx=0)
    close(writer, plans)


def queue_enable(writer, seed):
    """Q_ENTRIES below 2 at enable, Q_TAIL written before enable, the completion bit
    set per record and not per packet, and RING_READ writes during a job."""
    g = base
    writer.begin_phase(0)
    short = Plan(0, entries=2)
    for n in range(2):
        make_entry(writer, short, job(8, 4, 24 + n), seed)
    early = Plan(1, entries=4)
    for n in range(3):
        make_entry(writer, early, job(16, 2, 20 + 30 * n, lossless=n != 1), seed)
    irq = Plan(2, entries=4)
    make_entry(writer, irq, job(16, 8, 130, lossless=False), seed)
    make_entry(writer, irq, dict(small(9, refused=True), lines_field=0), seed)
    make_entry(writer, irq, job(8, 2, 12), seed)
    reader = Plan(3, entries=4)
    make_entry(writer, reader, job(16, 4, 100), seed)
    make_entry(writer, reader, job(8, 4, 40), seed)
    plans = [short, early, irq, reader]
    for plan in plans:
        store_first(writer, plan, len(plan.entries))
        for entry in plan.entries:
            writer.command('fill', entry['out'], entry['size'] + g.SLACK, g.PATTERN)
    g.global_setup(writer)

    # queue 0 enabled with Q_ENTRIES 1, then again with 2
    short.ring = 1
    configure(writer, short)
    short.ring = 2
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 7, 7, 'context 0 halted, configuration invalid',
                2000)
    writer.read(g.REG_IRQ_PENDING, 1 << 8, 1 << 8, 'context 0 halted bit')
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 0)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 0, 3, 'context 0 disabled', 20000)
    writer.write(g.queue_reg(0, g.Q_ENTRIES), 2)
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 1)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 1, 7, 'context 0 running with Q_ENTRIES 2', 2000)
    writer.write(g.REG_IRQ_PENDING, 0xFFFF)
    writer.phase['log'] = [[5, 0, 0x100]]

    # queue 1: descriptors and Q_TAIL before the enable
    writer.write(g.queue_reg(1, g.Q_ENTRIES), early.ring)
    writer.write(g.queue_reg(1, g.Q_TAIL), 3)
    writer.read(g.queue_reg(1, g.Q_TAIL), 3, 0xFFFF, 'queue 1 tail written while disabled')
    early.submitted = 3
    configure(writer, early)
    configure(writer, irq)
    configure(writer, reader)
    for ctx in (1, 2, 3):
        writer.poll(g.ctx_reg(ctx, g.CTX_STATUS), 1, 3, 'context %d running' % ctx, 2000)
    submit(writer, short, 1)

    # queue 2: no completion bit for the packets of a job, one for its record
    writer.write(g.REG_IRQ_PENDING, 1 << 2)
    submit(writer, irq, 1)
    writer.command('poll_ge', g.ctx_reg(2, g.CTX_RING_WRITE), 32, 0xFFFFFFFF, 1_500_000,
                   'queue_2_first_packet_written')
    writer.read(g.queue_reg(2, g.Q_JOBS), 0, what='queue 2 job still running')
    writer.read(g.REG_IRQ_PENDING, 0, 1 << 2, 'queue 2 no completion bit for a packet')

    # queue 3: RING_READ written during a job has no effect
    middle = reader.entries[0]['source'] + reader.entries[0]['source_bytes'] // 2
    submit(writer, reader, 1)
    writer.command('wait_read', middle, middle + 32, 1_500_000)
    writer.write(g.ctx_reg(3, 0x2C), 0)
    writer.write(g.ctx_reg(3, 0x2C), 0xFFFF_FF00)

    wait_records(writer, irq, 1, 'queue 2 first record')
    writer.read(g.REG_IRQ_PENDING, 1 << 2, 1 << 2, 'queue 2 completion bit after the record')
    writer.write(g.REG_IRQ_PENDING, 1 << 2)
    writer.read(g.REG_IRQ_PENDING, 0, 1 << 2, 'queue 2 completion bit cleared')
    submit(writer, irq, 1)
    wait_records(writer, irq, 2, 'queue 2 refused record')
    writer.read(g.REG_IRQ_PENDING, 1 << 2, 1 << 2, 'queue 2 completion bit for a refusal')
    submit(writer, short, 1)
    submit(writer, irq, 1)

    # queue 3: ring base and windows written while enabled apply from the next enable
    wait_records(writer, reader, 1, 'queue 3 first record')
    for offset, value in [(g.Q_BASE_LO, 0x1000), (g.IN_SIZE, 0x1000), (g.IN_BASE_LO, 0)]:
        writer.write(g.queue_reg(3, offset), value)
    for offset, value in [(g.CTX_RING + 8, 0x1000), (g.CTX_WORK + 8, 0x1000)]:
        writer.write(g.ctx_reg(3, offset), value)
    submit(writer, reader, 1)
    for plan in plans:
        finish_queue(writer, plan)
    writer.phase['faults'] = dict(contexts=[0])
    close(writer, plans)


def tail_race(writer, seed):
    """Per seed: many tiny jobs added one or two at a time after random gaps on rings
    of 2 to 4, so that Q_TAIL writes meet records and head moves."""
    g = base
    rng = random.Random(0x7A11 * seed + 9)
    writer.begin_phase(0)
    plans = []
    for ctx, ring in zip((1, 4, 6), (2, 3, 4)):
        plan = Plan(ctx, entries=ring)
        for n in range(12):
            spec = job(8, rng.choice([1, 2]), rng.randint(1, 8), lossless=rng.random() < 0.7)
            if rng.random() < 0.15:
                spec = dict(bad_spec(rng, ctx), lines=rng.randint(1, 8))
            make_entry(writer, plan, spec, seed)
        plans.append(plan)
    store_first(writer, plans[0], 0)
    start(writer, plans)
    while any(p.submitted < len(p.entries) for p in plans):
        for plan in plans:
            left = len(plan.entries) - plan.submitted
            if left:
                writer.command('wait', rng.randint(0, 1500))
                submit(writer, plan, min(left, rng.randint(1, plan.ring - 1)))
    for plan in plans:
        finish_queue(writer, plan)
    writer.phase['strict_log'] = True
    close(writer, plans)


def write_error(writer, seed):
    """A job buffer write answered with SLVERR: the job's ERROR record, the context
    halted until RESUME, then the next job."""
    g = base
    writer.begin_phase(0)
    target = Plan(3, entries=4)
    make_entry(writer, target, job(8, 4, 130), seed)
    make_entry(writer, target, job(16, 2, 40), seed)
    other = Plan(5, entries=4)
    for n in range(2):
        make_entry(writer, other, job(16, 4, 50 + 20 * n, lossless=n == 1), seed)
    plans = [target, other]
    first = target.entries[0]
    first['kind'] = 'write_error'
    good = -(-len(first['results'][0].packet) // 256) * 256
    first['good_bytes'] = good
    first['output'] = ar.job_output(first['results'], first['size'], refused_from=good)
    for plan in plans:
        store_first(writer, plan, len(plan.entries))
    start(writer, plans)
    writer.command('error', first['out'] + good, first['out'] + first['size'], g.SLVERR, 0, 1)
    writer.write(g.queue_reg(5, g.Q_TAIL), 2)
    other.submitted = 2
    writer.write(g.queue_reg(3, g.Q_TAIL), 2)
    target.submitted = 2
    writer.poll(g.queue_reg(3, g.Q_JOBS), 1, what='queue 3 error record')
    writer.read(g.queue_reg(3, g.Q_STATUS), ar.ERROR << 8, 0xFF00, 'queue 3 error status')
    writer.poll(g.ctx_reg(3, g.CTX_STATUS), 3, 3, 'context 3 halted', 4000)
    writer.read(g.REG_IRQ_PENDING, 1 << 11, 1 << 11, 'context 3 halted bit')
    writer.command('wait', 20000)
    writer.read(g.queue_reg(3, g.Q_JOBS), 1, what='queue 3 no job while halted')
    writer.read(g.queue_reg(3, g.Q_HEAD), 1, 0xFFFF, 'queue 3 head after the error job')
    writer.command('noerror')
    writer.write(g.ctx_reg(3, g.CTX_CTRL), 5)
    writer.poll(g.ctx_reg(3, g.CTX_STATUS), 1, 3, 'context 3 running after RESUME', 4000)
    for plan in plans:
        finish_queue(writer, plan)
    writer.phase['faults'] = dict(ctx=3)
    writer.phase['log'] = [[ar.ERR_AXI_RESPONSE, 3, 0x12]]
    close(writer, plans)
    writer.phase['queues'][0][0]['good_bytes'] = good


def halted_reset(writer, seed):
    """A job buffer write answered with SLVERR halts the context with the job's ERROR
    record, and a RESET, with no RESUME, drains it and lets the queue go on."""
    g = base
    writer.begin_phase(0)
    target = Plan(3, entries=4)
    make_entry(writer, target, job(8, 4, 130), seed)
    make_entry(writer, target, job(16, 2, 40), seed)
    other = Plan(5, entries=4)
    for n in range(2):
        make_entry(writer, other, job(16, 4, 50 + 20 * n, lossless=n == 1), seed)
    plans = [target, other]
    first = target.entries[0]
    first['kind'] = 'write_error'
    good = -(-len(first['results'][0].packet) // 256) * 256
    first['good_bytes'] = good
    first['output'] = ar.job_output(first['results'], first['size'], refused_from=good)
    for plan in plans:
        store_first(writer, plan, len(plan.entries))
    start(writer, plans)
    writer.command('error', first['out'] + good, first['out'] + first['size'], g.SLVERR, 0, 1)
    writer.write(g.queue_reg(5, g.Q_TAIL), 2)
    other.submitted = 2
    writer.write(g.queue_reg(3, g.Q_TAIL), 2)
    target.submitted = 2
    writer.poll(g.queue_reg(3, g.Q_JOBS), 1, what='queue 3 error record')
    writer.read(g.queue_reg(3, g.Q_STATUS), ar.ERROR << 8, 0xFF00, 'queue 3 error status')
    writer.poll(g.ctx_reg(3, g.CTX_STATUS), 3, 3, 'context 3 halted', 4000)
    writer.command('wait', 20000)
    writer.read(g.queue_reg(3, g.Q_JOBS), 1, what='queue 3 no job while halted')
    writer.command('noerror')
    writer.write(g.ctx_reg(3, g.CTX_CTRL), 3)
    writer.poll(g.ctx_reg(3, g.CTX_CTRL), 1, 3, 'context 3 reset done', 20000)
    writer.poll(g.ctx_reg(3, g.CTX_STATUS), 1, 3, 'context 3 running after the RESET', 4000)
    for plan in plans:
        finish_queue(writer, plan)
    writer.phase['faults'] = dict(ctx=3)
    # the halt and the RESET each move the epoch on from 0
    writer.phase['log'] = [[ar.ERR_AXI_RESPONSE, 3, 0x12], [ar.ERR_RESET_DRAIN, 3, 2]]
    close(writer, plans)
    writer.phase['queues'][0][0]['good_bytes'] = good


def abort_disabled(writer, seed):
    """ABORT of a disabled context's queue with two entries pending: both skipped,
    and the queue takes the next entry once the context is enabled."""
    g = base
    writer.begin_phase(0)
    idle = Plan(0, entries=4)
    for n in range(2):
        make_entry(writer, idle, small(10 + n, kind='skipped'), seed)
    make_entry(writer, idle, job(8, 4, 30), seed)
    other = Plan(1, entries=4)
    make_entry(writer, other, job(16, 4, 70), seed)
    plans = [idle, other]
    for plan in plans:
        store_first(writer, plan, len(plan.entries))
        for entry in plan.entries:
            writer.command('fill', entry['out'], entry['size'] + g.SLACK, g.PATTERN)
    g.global_setup(writer)
    configure(writer, other)
    writer.poll(g.ctx_reg(1, g.CTX_STATUS), 1, 3, 'context 1 running', 2000)
    writer.write(g.queue_reg(1, g.Q_TAIL), 1)
    other.submitted = 1
    writer.write(g.queue_reg(0, g.Q_ENTRIES), idle.ring)
    writer.write(g.queue_reg(0, g.Q_TAIL), 2)
    idle.submitted = 2
    writer.write(g.queue_reg(0, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(0, g.Q_CTRL), 0, 1, 'queue 0 abort while disabled done', 20000)
    writer.read(g.queue_reg(0, g.Q_SKIPPED), 2, what='queue 0 pending entries skipped')
    writer.read(g.queue_reg(0, g.Q_HEAD), 2, 0xFFFF, 'queue 0 head at the tail')
    writer.read(g.queue_reg(0, g.Q_JOBS), 0, what='queue 0 no record')
    writer.read(g.ctx_reg(0, g.CTX_STATUS), 0, 3, 'context 0 still disabled')
    configure(writer, idle)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 1, 3, 'context 0 running', 2000)
    submit(writer, idle, 1)
    finish_queue(writer, idle, skipped=2)
    finish_queue(writer, other)
    writer.phase['faults'] = dict(contexts=[0])
    close(writer, plans)


def reset_mid_job(writer, seed):
    """RESET (CTRL[1]) of a context while its job is read: the drain completes, the
    context runs again, and its queue goes on: the job gets a record and the next
    entries run."""
    g = base
    writer.begin_phase(0)
    target = Plan(0, entries=4)
    make_entry(writer, target, job(16, 8, 130, lossless=False), seed)
    target.entries[0]['kind'] = 'reset'
    for n in range(2):
        make_entry(writer, target, job(8, 4, 20 + n), seed)
    other = Plan(2, entries=4)
    make_entry(writer, other, job(16, 4, 70), seed)
    plans = [target, other]
    store_first(writer, target, 3)
    store_first(writer, other, 1)
    start(writer, plans)
    writer.write(g.queue_reg(2, g.Q_TAIL), 1)
    other.submitted = 1
    writer.write(g.queue_reg(0, g.Q_TAIL), 3)
    target.submitted = 3
    first = target.entries[0]
    writer.command('wait_read', first['source'] + 70 * 256, first['source'] + first['source_bytes'],
                   1_500_000)
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 3)
    writer.poll(g.ctx_reg(0, g.CTX_CTRL), 1, 3, 'context 0 reset done', 200000)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 1, 3, 'context 0 running after the reset', 4000)
    writer.command('poll_ge', g.queue_reg(0, g.Q_JOBS), 1, 0xFFFFFFFF, 100000,
                   'queue_0_record_of_the_job_in_progress')
    finish_queue(writer, target, limit=100000)
    finish_queue(writer, other)
    writer.phase['faults'] = dict(ctx=0)
    close(writer, plans)


# -- random mix ------------------------------------------------------------------

WIDTHS = [8, 16, 24, 32]
BANDS = [1, 2, 3, 4, 5, 8, 13, 16]
BAD_KINDS = ['lines', 'levels', 'budget', 'reserved', 'source_align', 'source_window',
             'buffer_align', 'buffer_small', 'buffer_window', 'work']


def random_spec(rng):
    width = rng.choice(WIDTHS)
    bands = rng.choice([b for b in BANDS if width * b <= 256])
    lines = rng.choice([rng.randint(1, 63), 64, rng.randint(65, 100)])
    mode = rng.choice(['lossless', 'lossy1', 'lossy2', 'quality', 'roi'])
    spec = job(width, bands, lines, lossless=mode in ('lossless', 'roi'),
               bpppb=1.0 if mode == 'lossy1' else 2.0,
               order=rng.choice(['bip', 'bip', 'bil']),
               lxy=rng.randint(0, 3), ls=rng.randint(0, min(5, bands.bit_length() - 1)))
    if mode == 'quality':
        spec.update(progression='quality', layers=rng.randint(2, 3))
    if mode == 'roi':
        columns = width // 8
        first = rng.randrange(columns)
        row = rng.randrange(8)
        spec['roi'] = (first, rng.randrange(first, columns), row, rng.randrange(row, 8))
    if rng.random() < 0.2:
        spec['sat_level'] = rng.randint(20000, 40000)
    if rng.random() < 0.3:
        spec['stuck_band'] = rng.randrange(bands)
    if not spec['lossless'] and rng.random() < 0.1:
        spec['budget'] = rng.randint(8, 120)
    if rng.random() < 0.15:
        spec['bin_cap'] = rng.choice([0x010, 0x020, 0x040])
    # buffers near the size of the packets: room to spare, an exact fit, one beat
    # short, or room for only the stub
    spec['out_delta'] = rng.choice([64, 32, 0, 0, -32, -64])
    return spec


def bad_spec(rng, ctx):
    g = base
    spec = small(rng.randint(1, 40), refused=True)
    kind = rng.choice(BAD_KINDS)
    queue = g.queue_of(ctx)
    if kind == 'lines':
        spec['lines_field'] = 0
    elif kind == 'levels':
        spec.update(bands=rng.choice([1, 2, 3]), ls=rng.randint(2, 5))
    elif kind == 'budget':
        spec.update(lossless=False, budget=rng.randint(0, 7))
    elif kind == 'reserved':
        reserved = [0] * 5
        reserved[rng.randrange(5)] = rng.randint(1, 0xFFFFFFFF)
        spec['reserved'] = tuple(reserved)
    elif kind == 'source_align':
        spec['source'] = queue.in_base + base.CUBES + 0x3F_0000 + rng.choice([2, 16, 30])
    elif kind == 'source_window':
        spec['source'] = queue.in_base + queue.in_size
    elif kind == 'buffer_align':
        spec['out_offset'] = rng.choice([0x20, 0x80])
    elif kind == 'buffer_small':
        spec['out_size'] = rng.choice([0, 16])
        spec['out_floor'] = 0
    elif kind == 'buffer_window':
        spec['out_at'] = base.WINDOW - 0x1000
        spec['out_size'] = 0x2000
    else:
        # a source range of its own, since the cube is large
        spec.update(width=256, bands=64, ls=5, lxy=3, source=queue.in_base + 0x80_0000)
    return spec


def random_mix(writer, seed):
    """Per seed: five queues with random ring sizes, geometries, modes, budgets,
    partial last segments, buffers near the packet size, refused descriptors in
    between, batches added while the queues run, and memory stalls."""
    g = base
    rng = random.Random(0x5EED * seed + 3)
    writer.begin_phase(0)
    plans = []
    for ctx in sorted(rng.sample(range(g.CONTEXTS), 5)):
        plan = Plan(ctx, entries=rng.choice([2, 3, 4, 6, 16]), weight=rng.randint(1, 3))
        count = rng.randint(2, 4)
        for n in range(count):
            if n > 0 and rng.random() < 0.3:
                make_entry(writer, plan, bad_spec(rng, ctx), seed)
            else:
                spec = random_spec(rng)
                # a buffer at the window's end would overlap a refused one across it
                crossing = any('out_at' in e['spec'] for e in plan.entries)
                spec['at_end'] = n == count - 1 and rng.random() < 0.3 and not crossing
                make_entry(writer, plan, spec, seed)
        left = count
        while left:
            size = rng.randint(1, min(left, plan.ring - 1))
            plan.batches.append((size, rng.choice(['now', 'reading']), rng.random() < 0.2))
            left -= size
        plans.append(plan)
    for plan in plans:
        store_first(writer, plan, plan.batches[0][0])
    stalls = [rng.choice([0, 10, 30]) for _ in range(5)]
    start(writer, plans, backpressure=stalls)
    run_batches(writer, plans)
    writer.command('backpressure', 0, 0, 0, 0, 0)
    writer.phase['strict_log'] = True
    close(writer, plans)
    summary = []
    for plan in plans:
        summary.append('queue %d ring %d: %s' % (plan.ctx, plan.ring, ', '.join(
            describe(e) for e in plan.entries)))
    writer.expect['summary'] = summary


def random_abort(writer, seed):
    """Per seed: random mixes on five queues, two of which are aborted while a random
    job is read, with entries pending behind it and new ones added afterwards."""
    g = base
    rng = random.Random(0xAB07 * seed + 5)
    writer.begin_phase(0)
    plans = []
    aborts = []
    chosen = sorted(rng.sample(range(g.CONTEXTS), 5))
    aborted = set(rng.sample(chosen, 2))
    for ctx in chosen:
        plan = Plan(ctx, entries=rng.choice([4, 6, 8, 16]), weight=rng.randint(1, 3))
        if ctx in aborted:
            before = rng.randint(0, 1)
            pending = rng.randint(0, min(2, plan.ring - before - 2))
            for n in range(before):
                make_entry(writer, plan, random_spec(rng), seed)
            spec = random_spec(rng)
            spec['lines'] = rng.randint(16, 100)
            # room for every packet, so that what was written is a prefix of the model's
            spec['out_delta'] = 64
            make_entry(writer, plan, dict(spec, kind='aborted'), seed)
            for n in range(pending):
                spec = bad_spec(rng, ctx) if rng.random() < 0.3 else random_spec(rng)
                make_entry(writer, plan, dict(spec, kind='skipped'), seed)
            first = len(plan.entries)
            for n in range(rng.randint(1, 2)):
                make_entry(writer, plan, random_spec(rng), seed)
            plan.batches = [(first, 'now', False), (len(plan.entries) - first, 'now', False)]
            aborts.append((plan, before, pending, rng.uniform(0.1, 0.9)))
        else:
            for n in range(rng.randint(2, 3)):
                if n > 0 and rng.random() < 0.3:
                    make_entry(writer, plan, bad_spec(rng, ctx), seed)
                else:
                    make_entry(writer, plan, random_spec(rng), seed)
            plan.batches = [(len(plan.entries), 'now', False)]
        plans.append(plan)
    for plan in plans:
        store_first(writer, plan, plan.batches[0][0])
    stalls = [rng.choice([0, 10, 30]) for _ in range(5)]
    start(writer, plans, backpressure=stalls)
    # an aborted queue starts only when its turn comes, so that its job is still running
    # when the abort is written
    for plan in plans:
        if plan.ctx not in aborted:
            count, when, refuse = plan.batches[0]
            submit(writer, plan, count, when, refuse)
    for plan, before, pending, fraction in aborts:
        count, when, refuse = plan.batches[0]
        submit(writer, plan, count, when, refuse)
        target = plan.entries[before]
        point = target['source'] + int(fraction * target['source_bytes']) // 32 * 32
        writer.command('wait_read', point, point + 32, 1_500_000)
        writer.write(g.queue_reg(plan.ctx, g.Q_CTRL), 1)
        writer.poll(g.queue_reg(plan.ctx, g.Q_CTRL), 0, 1, 'queue %d abort done' % plan.ctx,
                    400000)
        writer.read(g.queue_reg(plan.ctx, g.Q_SKIPPED), pending,
                    what='queue %d skipped' % plan.ctx)
        writer.read(g.queue_reg(plan.ctx, g.Q_HEAD), before + 1 + pending, 0xFFFF,
                    'queue %d head at the old tail' % plan.ctx)
        writer.read(g.queue_reg(plan.ctx, g.Q_STATUS), ar.ABORTED << 8, 0xFF00,
                    'queue %d aborted status' % plan.ctx)
    for plan in plans:
        if len(plan.batches) > 1:
            count, when, refuse = plan.batches[1]
            submit(writer, plan, count, when, refuse)
    for plan in plans:
        skipped = sum(1 for e in plan.entries if e['kind'] == 'skipped')
        finish_queue(writer, plan, skipped=skipped)
    writer.command('backpressure', 0, 0, 0, 0, 0)
    writer.phase['faults'] = dict(contexts=sorted(aborted))
    writer.phase['strict_log'] = True
    close(writer, plans)
    writer.expect['summary'] = ['queue %d ring %d: %s' % (plan.ctx, plan.ring, ', '.join(
        '%s %s' % (e['kind'], describe(e)) for e in plan.entries)) for plan in plans]


def describe(entry):
    config = entry['job'].config
    if entry['failed']:
        return 'refused 0x%02x' % entry['failed']
    return 'W%d NB%d L%d %s%s %s%s' % (
        config.width, config.bands, entry['job'].lines,
        '53' if config.lossless else '97 %dB' % config.budget,
        ' q%d' % config.layers if config.progression == 'quality' else '',
        entry['job'].order, ' truncated' if entry['output'].status == ar.TRUNCATED else '')


def queue_shrink(writer, seed):
    """Q_ENTRIES rewritten below Q_HEAD and Q_TAIL while the context is disabled: the
    enable is refused with CONFIG_INVALID bit 9, a RESET drains the halted context
    back to halted, RESUME leaves it halted, and after a disable an ABORT with Q_TAIL
    inside the smaller ring moves Q_HEAD there, so the next enable runs."""
    g = base
    writer.begin_phase(0)
    target = Plan(0, entries=8)
    for n in range(6):
        make_entry(writer, target, small(10 + n), seed)
    other = Plan(1, entries=4)
    for n in range(2):
        make_entry(writer, other, job(16, 4, 50 + 20 * n), seed)
    plans = [target, other]
    store_first(writer, target, 6)
    store_first(writer, other, 2)
    start(writer, plans)
    writer.write(g.queue_reg(1, g.Q_TAIL), 2)
    other.submitted = 2
    submit(writer, target, 6)
    wait_records(writer, target, 6, 'queue 0 six records')
    writer.poll(g.queue_reg(0, g.Q_HEAD), 6, 0xFFFF, 'queue 0 head at 6', 4000)
    dump_done(writer, target, 6)

    writer.write(g.ctx_reg(0, g.CTX_CTRL), 0)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 0, 3, 'context 0 disabled', 20000)
    writer.write(g.queue_reg(0, g.Q_ENTRIES), 4)
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 1)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 7, 7, 'context 0 halted, Q_HEAD outside the ring',
                2000)
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 3)
    writer.poll(g.ctx_reg(0, g.CTX_CTRL), 1, 3, 'context 0 reset done', 20000)
    writer.read(g.ctx_reg(0, g.CTX_STATUS), 7, 7, 'context 0 halted again after the RESET')
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 5)
    writer.command('wait', 2000)
    writer.read(g.ctx_reg(0, g.CTX_STATUS), 7, 7, 'context 0 still halted after RESUME')
    writer.read(g.queue_reg(0, g.Q_JOBS), 6, what='queue 0 no job while halted')

    # Q_HEAD 6 is outside a ring of 4, so the abort counts entries 0 and 1
    writer.write(g.ctx_reg(0, g.CTX_CTRL), 0)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 0, 3, 'context 0 disabled again', 20000)
    writer.write(g.queue_reg(0, g.Q_TAIL), 2)
    writer.write(g.queue_reg(0, g.Q_CTRL), 1)
    writer.poll(g.queue_reg(0, g.Q_CTRL), 0, 1, 'queue 0 abort while disabled done', 20000)
    writer.read(g.queue_reg(0, g.Q_SKIPPED), 2, what='queue 0 skip in the smaller ring')
    writer.read(g.queue_reg(0, g.Q_HEAD), 2, 0xFFFF, 'queue 0 head at the new tail')
    target.ring = 4
    make_entry(writer, target, small(30), seed)
    writer.command('fill', target.entries[6]['out'], target.entries[6]['size'] + g.SLACK,
                   g.PATTERN)
    configure(writer, target)
    writer.poll(g.ctx_reg(0, g.CTX_STATUS), 1, 7, 'context 0 running in the smaller ring', 2000)
    submit(writer, target, 1)
    finish_queue(writer, target, skipped=2)
    finish_queue(writer, other)
    writer.phase['faults'] = dict(contexts=[0])
    writer.phase['log'] = [[5, 0, 0x200], [ar.ERR_RESET_DRAIN, 0, 2]]
    close(writer, plans)


def register(module, tests):
    global base
    base = module
    tests.update({
        'queue_tail': queue_tail,
        'abort_restart': abort_restart,
        'disable_mid_job': disable_mid_job,
        'random_mix': random_mix,
        'random_abort': random_abort,
        'queue_enable': queue_enable,
        'tail_race': tail_race,
        'write_error': write_error,
        'abort_disabled': abort_disabled,
        'reset_mid_job': reset_mid_job,
        'halted_reset': halted_reset,
        'queue_shrink': queue_shrink,
    })
