#!/usr/bin/env python3
"""Job buffers, completion records, error log and memory traffic of an archive run
against the model."""

import argparse
import json
import os
import re
import struct
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', '..', 'model'))

from ith_model import archive as ar, packet as pk  # noqa: E402

PATTERN = 0xEE
SHARE_LIMIT = 0.05
WINDOW = 256
STATUS_NAMES = {0: 'DONE', 1: 'REFUSED', 2: 'ABORTED', 3: 'TRUNCATED', 4: 'ERROR'}


class Checker:
    def __init__(self, folder, test):
        self.folder = folder
        self.test = test
        self.errors = 0
        self.expect = json.load(open(os.path.join(folder, test, 'expect.json')))

    def fail(self, what):
        self.errors += 1
        if self.errors <= 40:
            print('TEST FAILED: %s: %s' % (self.test, what))

    def dump(self, name):
        path = os.path.join(self.folder, name + '.hex')
        if not os.path.exists(path):
            self.fail('dump %s missing' % name)
            return None
        return b''.join(bytes.fromhex(line.strip())[::-1] for line in open(path) if line.strip())

    def model_packets(self, name):
        return [bytes.fromhex(line.strip())
                for line in open(os.path.join(self.folder, self.test, name + '_model.hex'))
                if line.strip()]

    def expected_image(self, name):
        return open(os.path.join(self.folder, self.test, name + '_exp.bin'), 'rb').read()

    # -- one entry -------------------------------------------------------------

    def check_entry(self, entry):
        name = entry['name']
        descriptor = self.dump(name + '_desc')
        buffer = self.dump(name + '_buf')
        if descriptor is None or buffer is None:
            return None
        words = list(struct.unpack('<16I', descriptor))
        record = words[8:]
        kind = entry['kind']
        where = 'queue %d entry %d (%s)' % (entry['ctx'], entry['index'], kind)
        if 'serial' in entry:
            where = 'queue %d entry %d, job %d (%s)' % (entry['ctx'], entry['index'],
                                                       entry['serial'], kind)
        if kind == 'skipped':
            if words != entry['descriptor']:
                self.fail('%s: descriptor changed: %s' % (where, hexwords(words[8:])))
            self.untouched(where, buffer, 0)
            return words, buffer
        if kind == 'refused':
            want = entry['record']
            if entry['failed'] & ar.CHECK_READ:
                seen = [record[0], record[5] & ar.CHECK_READ]
                want = [want[0], ar.CHECK_READ]
            else:
                seen = record
            if seen != want:
                self.fail('%s: record %s, expected %s (failed checks 0x%02x)' % (
                    where, hexwords(record), hexwords(want), entry['failed']))
            self.untouched(where, buffer, 0)
            return words, buffer
        if kind == 'done':
            image = self.expected_image(name)
            if record != entry['record']:
                self.fail('%s: record %s, expected %s' % (where, hexwords(record),
                                                          hexwords(entry['record'])))
            self.compare_buffer(where, name, buffer, image)
            self.untouched(where, buffer, len(image))
            return words, buffer
        if kind == 'write_error':
            return self.check_write_error(entry, where, name, record, buffer)
        if kind == 'disabled':
            return self.check_disabled(entry, where, name, record, buffer)
        if kind == 'reset':
            return self.check_reset(entry, where, name, record, buffer)
        self.check_drained(entry, where, record, buffer)
        return words, buffer

    def check_write_error(self, entry, where, name, record, buffer):
        """A job whose buffer write was answered with an error: the ERROR record, and
        the bytes ahead of the refused bursts as the model's."""
        good = entry['good_bytes']
        print('  %s: record %s' % (where, hexwords(record)))
        status, code = record[0] & 0xFF, (record[0] >> 8) & 0xF
        if status != ar.ERROR or code != ar.ERR_AXI_RESPONSE or not record[0] & ar.RECORD_WRITTEN:
            self.fail('%s: record word 8 0x%08x, expected ERROR with code %d' % (
                where, record[0], ar.ERR_AXI_RESPONSE))
        if record[4:] != [entry['tag'], 0, 0, 0]:
            self.fail('%s: record words 12 to 15 %s' % (where, hexwords(record[4:])))
        # words 9 and 10 count the packets ahead of the first refused burst
        if record[1:3] != entry['record'][1:3]:
            self.fail('%s: record words 9 and 10 %s, expected %s' % (
                where, hexwords(record[1:3]), hexwords(entry['record'][1:3])))
        image = self.expected_image(name)
        if buffer[:good] != image[:good]:
            self.compare_buffer(where, name, buffer[:good], image[:good])
        return record, buffer

    def check_reset(self, entry, where, name, record, buffer):
        """A job whose context was reset while it ran: a record, and every packet in
        its buffer either the model's or the header-only packet of a drained segment."""
        print('  %s: record %s' % (where, hexwords(record)))
        if not record[0] & ar.RECORD_WRITTEN:
            self.fail('%s: no completion record' % where)
            return record, buffer
        if record[4] != entry['tag']:
            self.fail('%s: record tag 0x%08x' % (where, record[4]))
        written = record[1]
        if written > len(buffer) or written % 32:
            self.fail('%s: record says %d bytes written' % (where, written))
            return record, buffer
        packets = self.model_packets(name)
        config = pk.Config(**{k: (tuple(v) if k == 'roi' and v else v)
                              for k, v in entry['config'].items()})
        try:
            found = ar.split_buffer(buffer, written)
        except (ValueError, struct.error) as error:
            self.fail('%s: job buffer does not parse: %s' % (where, error))
            return record, buffer
        for number, data in enumerate(found):
            segment = pk.unpack_header(data[:pk.HEADER_BYTES]).segment
            if data in packets or data == ar.drained_packet(config, segment, pk.FLAG_RESET):
                continue
            self.fail('%s: packet %d (segment %d) is neither the model\'s nor a drained '
                      'header: %s' % (where, number, segment, data[:32].hex()))
        if record[2] != len(found):
            self.fail('%s: record counts %d packets, the buffer holds %d' % (
                where, record[2], len(found)))
        self.untouched(where, buffer, written)
        return record, buffer

    def check_disabled(self, entry, where, name, record, buffer):
        """A job whose context was disabled while it ran: a record in any case, and
        either the whole job or a drained prefix of it."""
        status = record[0] & 0xFF
        print('  %s: record word 8 0x%08x (%s), %d bytes, %d packets' % (
            where, record[0], STATUS_NAMES.get(status, '?'), record[1], record[2]))
        if not record[0] & ar.RECORD_WRITTEN:
            self.fail('%s: no completion record' % where)
        elif status == ar.DONE:
            image = self.expected_image(name)
            if record != entry['record']:
                self.fail('%s: record %s, expected %s' % (where, hexwords(record),
                                                          hexwords(entry['record'])))
            self.compare_buffer(where, name, buffer, image)
            self.untouched(where, buffer, len(image))
        elif status == ar.ABORTED:
            # a disable may drain without a RESET_DRAIN entry of its own
            self.check_drained(dict(entry, kind='aborted'), where, record, buffer,
                               codes=(0, ar.ERR_RESET_DRAIN))
        else:
            self.fail('%s: status %d, expected DONE or ABORTED' % (where, status))
        return record, buffer

    def untouched(self, where, buffer, start):
        for offset in range(start, len(buffer)):
            if buffer[offset] != PATTERN:
                self.fail('%s: job buffer byte %d written (0x%02x) past the %d bytes expected' % (
                    where, offset, buffer[offset], start))
                return

    def compare_buffer(self, where, name, buffer, image):
        if buffer[:len(image)] == image:
            return
        first = next(i for i in range(len(image)) if buffer[i] != image[i])
        packets = self.model_packets(name)
        offset = 0
        for number, data in enumerate(packets):
            size = ar.padded(len(data))
            if first < offset + size:
                break
            offset += size
        self.fail('%s: job buffer differs at byte %d (packet %d, byte %d): seen %s, expected %s'
                  % (where, first, number, first - offset, buffer[first:first + 8].hex(),
                     image[first:first + 8].hex()))
        print('  short case: %s, %d packets, first difference in packet %d; '
              'expected header %s, seen %s' % (
                  config_text(self.entry_config(name)), len(packets), number,
            image[offset:offset + 32].hex(), buffer[offset:offset + 32].hex()))

    def entry_config(self, name):
        for phase in self.expect['phases']:
            for queue in phase['queues']:
                for entry in queue:
                    if entry['name'] == name:
                        return entry['config']
        return {}

    def check_drained(self, entry, where, record, buffer, codes=None):
        """An aborted or halted job: a prefix of the model's packets, then at most
        the header-only packet of the segment being read."""
        status = ar.ABORTED if entry['kind'] == 'aborted' else ar.ERROR
        flag = pk.FLAG_RESET if status == ar.ABORTED else pk.FLAG_ERROR
        code = ar.ERR_RESET_DRAIN if status == ar.ABORTED else ar.ERR_AXI_RESPONSE
        codes = codes or (code,)
        name = entry['name']
        packets = self.model_packets(name)
        written = record[1]
        if record[0] & 0xFF != status or not record[0] & ar.RECORD_WRITTEN:
            self.fail('%s: record word 8 0x%08x, expected status %s' % (
                where, record[0], STATUS_NAMES[status]))
        if (record[0] >> 8) & 0xF not in codes:
            self.fail('%s: record error code %d, expected %s' % (
                where, (record[0] >> 8) & 0xF, ' or '.join(str(c) for c in codes)))
        if written > len(buffer) or written % 32:
            self.fail('%s: record says %d bytes written' % (where, written))
            return
        found = []
        try:
            found = ar.split_buffer(buffer, written)
        except (ValueError, struct.error) as error:
            self.fail('%s: job buffer does not parse: %s' % (where, error))
        config = pk.Config(**{k: (tuple(v) if k == 'roi' and v else v)
                              for k, v in entry['config'].items()})
        flags = 0
        for number, data in enumerate(found):
            flags |= data[2]
            if number < len(packets) and data == packets[number]:
                continue
            drained = ar.drained_packet(config, number, flag)
            if number == len(found) - 1 and data == drained:
                continue
            self.fail('%s: packet %d of %d is neither the model\'s nor the drained header: %s'
                      % (where, number, len(found), data[:32].hex()))
        if record[2] != len(found) or record[3] != flags:
            self.fail('%s: record counts %d packets, flags 0x%02x; buffer holds %d, flags 0x%02x'
                      % (where, record[2], record[3], len(found), flags))
        if record[4:] != [entry['tag'], 0, 0, 0]:
            self.fail('%s: record words 12 to 15 %s' % (where, hexwords(record[4:])))
        self.untouched(where, buffer, written)
        print('  %s: %s after %d of %d packets, %d bytes, flags 0x%02x' % (
            where, STATUS_NAMES.get(record[0] & 0xFF, '?'), len(found), len(packets), written,
            flags))

    # -- a phase ---------------------------------------------------------------

    def check_phase(self, phase):
        seen = {}
        for queue in phase['queues']:
            for entry in queue:
                seen[entry['name']] = self.check_entry(entry)
        self.check_errlog(phase)
        self.check_traffic(phase)
        done = sum(1 for q in phase['queues'] for e in q if e['kind'] == 'done')
        print('phase %d: %d entries checked, %d done against the model, errors so far %d' % (
            phase['number'], len(seen), done, self.errors))
        return seen

    def check_errlog(self, phase):
        if 'errlog' not in phase:
            return
        path = os.path.join(self.folder, phase['errlog'] + '.txt')
        if not os.path.exists(path):
            self.fail('error log of phase %d missing' % phase['number'])
            return
        entries = []
        for line in open(path):
            parts = line.split()
            if parts and parts[0] == 'entry':
                entries.append((int(parts[1], 16), int(parts[2], 16)))
        wanted = []
        for queue in phase['queues']:
            for entry in queue:
                if entry['kind'] == 'refused':
                    wanted.append(((ar.ERR_BAD_DESCRIPTOR << 28) | (entry['ctx'] << 24) |
                                   entry['index'], entry['failed']))
        for data0, data1 in entries:
            print('  error log: code %d context %d segment/index %d detail 0x%x' % (
                data0 >> 28, (data0 >> 24) & 7, data0 & 0xFFFFFF, data1))
        # an entry index can come back when a ring wraps, so every log entry is used once
        unused = list(entries)
        for data0, data1 in wanted:
            matches = [e for e in unused if e[0] == data0]
            if matches:
                unused.remove(matches[0])
            if not matches:
                self.fail('no BAD_DESCRIPTOR entry 0x%08x in the error log' % data0)
            elif data1 & ar.CHECK_READ:
                if not matches[0][1] & ar.CHECK_READ:
                    self.fail('BAD_DESCRIPTOR entry 0x%08x detail 0x%x' % (data0, matches[0][1]))
            elif matches[0][1] != data1:
                self.fail('BAD_DESCRIPTOR entry 0x%08x detail 0x%x, expected 0x%x' % (
                    data0, matches[0][1], data1))
        for code, ctx, detail in phase.get('log', []):
            if not any(d0 >> 28 == code and (d0 >> 24) & 7 == ctx and d1 == detail
                       for d0, d1 in entries):
                self.fail('no entry of code %d, context %d, detail 0x%x in the error log' % (
                    code, ctx, detail))
        # a queue without a fault of its own raises only what its packets raise
        faulty = self.faulty_contexts(phase)
        allowed = {}
        for queue in phase['queues']:
            for entry in queue:
                if entry['kind'] == 'done':
                    allowed.setdefault(entry['ctx'], set()).update(self.packet_codes(entry))
        if phase.get('strict_log'):
            # a queue's own faults add only their codes
            extra = {'refused': ar.ERR_BAD_DESCRIPTOR, 'aborted': ar.ERR_RESET_DRAIN,
                     'error': ar.ERR_AXI_RESPONSE}
            for queue in phase['queues']:
                for entry in queue:
                    if entry['kind'] in extra:
                        allowed.setdefault(entry['ctx'], set()).add(extra[entry['kind']])
            faulty = set()
        for data0, data1 in entries:
            ctx = (data0 >> 24) & 7
            if ctx not in faulty and data0 >> 28 not in allowed.get(ctx, set()):
                self.fail('context %d without a fault logged code %d (0x%08x 0x%x)' % (
                    ctx, data0 >> 28, data0, data1))

    def packet_codes(self, entry):
        codes = set()
        if entry['record'][0] >> 8 & 0xF:
            codes.add(entry['record'][0] >> 8 & 0xF)
        for data in self.model_packets(entry['name']):
            if data[2] & pk.FLAG_STUB:
                codes.add(ar.ERR_BUDGET_STUB)
            if data[2] & pk.FLAG_TRUNCATED:
                codes.update((ar.ERR_CODED_AREA_FULL, ar.ERR_PACKET_TOO_LARGE))
        return codes

    def faulty_contexts(self, phase):
        faults = phase.get('faults', {})
        named = {faults[key] for key in ('abort', 'ctx') if faults.get(key) is not None}
        named |= set(faults.get('contexts', []))
        return named | {entry['ctx'] for queue in phase['queues'] for entry in queue
                        if entry['kind'] != 'done'}

    def check_traffic(self, phase):
        path = os.path.join(self.folder, 'p%d_traffic.txt' % phase['number'])
        if not os.path.exists(path):
            self.fail('traffic log of phase %d missing' % phase['number'])
            return
        bursts = []
        for line in open(path):
            kind, cycle, ident, addr, beats = line.split()
            bursts.append((kind, int(cycle), int(ident), int(addr, 16), int(beats)))
        entries = [e for q in phase['queues'] for e in q]
        for entry in entries:
            if entry['kind'] in ('refused', 'skipped'):
                low, high = entry['source'], entry['source'] + entry['source_bytes']
                for kind, cycle, ident, addr, beats in bursts:
                    if kind == 'R' and low <= addr < high:
                        self.fail('queue %d entry %d (%s): its cube read at %x, cycle %d' % (
                            entry['ctx'], entry['index'], entry['kind'], addr, cycle))
                        break
        self.check_descriptor_reads(entries, bursts)
        buffers = [(e['out'], e['out'] + e['size']) for e in entries]
        records = {e['out'] for e in entries}
        for kind, cycle, ident, addr, beats in bursts:
            if kind != 'W':
                continue
            end = addr + 32 * beats
            if ident == 7 and not any(low <= addr and end <= high for low, high in buffers):
                self.fail('pack write at %x (%d beats), cycle %d, outside every job buffer' % (
                    addr, beats, cycle))
            if ident == 9 and (addr % 64 != 32 or beats != 1):
                self.fail('job queue write at %x (%d beats), cycle %d, not a completion record'
                          % (addr, beats, cycle))
        del records

    def check_descriptor_reads(self, entries, bursts):
        """Every entry that gets a record is read, and no entry is read twice (a
        skipped entry may have been read ahead)."""
        slots = {}
        for entry in entries:
            if 'desc_addr' in entry:
                slots.setdefault(entry['desc_addr'], []).append(entry)
        for addr, users in sorted(slots.items()):
            reads = sum(1 for kind, _, _, start, beats in bursts
                        if kind == 'R' and start < addr + ar.DESC_BYTES and
                        start + 32 * beats > addr)
            least = sum(1 for e in users if e['kind'] != 'skipped')
            most = sum(e.get('reads', 1) for e in users)
            if not least <= reads <= most:
                self.fail('queue %d entry %d: descriptor read %d times for %d entries (%d with '
                          'a record)' % (users[0]['ctx'], users[0]['index'], reads, len(users),
                                         least))

    # -- across phases -----------------------------------------------------------

    def compare_phases(self, first, second, phase):
        faulty = self.faulty_contexts(phase)
        same = 0
        for name, value in second.items():
            other = name.replace('p%d_' % phase['number'], 'p0_', 1)
            ctx = int(re.match(r'p\d+_q(\d+)_', name).group(1))
            if ctx in faulty or other not in first or value is None or first[other] is None:
                continue
            if value != first[other]:
                self.fail('%s differs from the run without the fault' % name)
            else:
                same += 1
        print('phase %d: %d entries of the queues without a fault byte-identical to phase 0'
              % (phase['number'], same))

    def check_share(self):
        fair = self.expect['fair']
        path = os.path.join(self.folder, fair['lanes'] + '.txt')
        if not os.path.exists(path):
            self.fail('lane record missing')
            return
        started = -1
        dispatches, results = [], []
        for line in open(path):
            parts = line.split()
            if parts[0] == 'S':
                started = int(parts[1])
            elif parts[0] == 'D':
                dispatches.append((int(parts[1]), int(parts[2])))
            else:
                results.append((int(parts[1]), int(parts[2]), int(parts[3])))
        weights = fair['weights']
        contexts = len(weights)
        early = sum(1 for cycle, _ in dispatches if cycle < started)
        if started < 0 or early:
            self.fail('%d groups dispatched before the lanes were enabled' % early)
        # every queue is backlogged from the dispatch after each one's first
        first = early
        seen = set()
        for i, (_, ctx) in enumerate(dispatches):
            seen.add(ctx)
            if len(seen) == contexts:
                first = max(first, i + 1)
                break
        last = len(dispatches)
        count = [0] * contexts
        for i, (_, ctx) in enumerate(dispatches):
            count[ctx] += 1
            if count[ctx] == fair['groups'][ctx]:
                last = i
                break
        total_weight = sum(weights)
        worst = [0.0] * contexts
        windows = 0
        for w in range(first, last - WINDOW + 1):
            low, high = dispatches[w][0], dispatches[w + WINDOW - 1][0]
            share = [0.0] * contexts
            for cycle, ctx, cost in results:
                a, b = max(cycle - cost, low), min(cycle, high)
                if b > a:
                    share[ctx] += b - a
            total = sum(share)
            if total == 0:
                continue
            windows += 1
            for c in range(contexts):
                error = abs((share[c] / total) / (weights[c] / total_weight) - 1.0)
                worst[c] = max(worst[c], error)
        print('fair share over %d windows of %d dispatches (dispatches %d to %d of %d, '
              'from cycle %d, the first dispatch after every queue had one), weights %s' % (
                  windows, WINDOW, first, last, len(dispatches),
                  dispatches[first][0] if first < len(dispatches) else -1,
                  ':'.join(str(w) for w in weights)))
        print('  dispatches per queue until then: %s' % ' '.join(str(c) for c in count))
        if windows == 0:
            self.fail('no window of %d dispatches while every queue was backlogged' % WINDOW)
        for c in range(contexts):
            cycles = sum(cost for _, ctx, cost in results if ctx == c)
            print('  queue %d: weight %d, worst share error %.3f, %d lane cycles in all' % (
                c, weights[c], worst[c], cycles))
            if worst[c] > SHARE_LIMIT:
                self.fail('queue %d: share of lane cycles %.1f%% from its weight share' % (
                    c, 100.0 * worst[c]))

    def run(self):
        log = os.path.join(self.folder, 'run.log')
        text = open(log).read() if os.path.exists(log) else ''
        if 'script of %s complete' % self.test not in text:
            self.fail('the bench did not complete its script')
        for line in self.expect.get('summary', []):
            print('  ' + line)
        phases = self.expect['phases']
        results = [self.check_phase(phase) for phase in phases]
        for phase, seen in zip(phases[1:], results[1:]):
            self.compare_phases(results[0], seen, phase)
        if 'fair' in self.expect:
            self.check_share()
        if self.errors:
            print('TEST FAILED: %s: %d mismatches against the model' % (self.test, self.errors))
            return 1
        print('TEST PASSED: %s' % self.test)
        return 0


def hexwords(words):
    return ' '.join('%08x' % w for w in words)


def config_text(config):
    if not config:
        return '?'
    return 'W %d NB %d Ls %d Lxy %d %s%s %s' % (
        config['width'], config['bands'], config['ls'], config['lxy'], config['filter'],
        ' lossless' if config['lossless'] else ' budget %d' % config['budget'],
        config['progression'])


def test_name(folder):
    match = re.search(r'\+test=(\S+)', os.environ.get('SIM_ARGS', ''))
    if match:
        return match.group(1)
    log = os.path.join(folder, 'run.log')
    if os.path.exists(log):
        match = re.search(r'^test (\S+)', open(log).read(), re.M)
        if match:
            return match.group(1)
    return 'registers'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dir', required=True)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()
    return Checker(args.dir, test_name(args.dir)).run()


if __name__ == '__main__':
    sys.exit(main())
