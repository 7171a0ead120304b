#!/usr/bin/env python3
"""Decodes the packets the top bench took from the ring and checks what they decode to."""

import argparse
import os
import re
import sys

import numpy as np

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, here)
sys.path.insert(0, os.path.join(here, '..', '..', 'model'))

import gen  # noqa: E402
import gen_control  # noqa: E402
import gen_random  # noqa: E402
from ith_model import cli, criteria, cube, segment, transform  # noqa: E402
from ith_model import packet as pk  # noqa: E402
from ith_model.tree import group_tree  # noqa: E402

# target 4: within 2% of the float64 model; MAD only counts against it when worse
RRMSE_TOLERANCE = 0.02
MAD_TOLERANCE = 0.02
TARGET_RATE = 1.0


class Failed(Exception):
    pass


def read_packets(path):
    """Packets back to back, each exactly its length."""
    with open(path, 'rb') as handle:
        data = handle.read()
    packets = []
    position = 0
    while position < len(data):
        if len(data) - position < pk.STUB_BYTES:
            raise Failed('%s ends inside a packet header at byte %d' % (path, position))
        flags = data[position + 2]
        if flags & pk.FLAG_STUB:
            length = pk.STUB_BYTES
        else:
            length = int.from_bytes(data[position + 16:position + 20], 'little')
        if length < pk.STUB_BYTES or position + length > len(data):
            raise Failed('%s: packet %d at byte %d has length %d, %d bytes left' % (
                path, len(packets), position, length, len(data) - position))
        packets.append(data[position:position + length])
        position += length
    return packets


def portions(config, tree, lengths):
    """Portions in packet order as (tier, class or layer, group, bytes)."""
    out = []
    for tier, members in enumerate(pk.tiers(config, len(lengths))):
        if config.resolution:
            for r in range(tree.classes):
                for g in members:
                    if lengths[g] is not None and lengths[g][r]:
                        out.append((tier, r, g, lengths[g][r]))
        else:
            for layer in range(config.layers):
                for g in members:
                    if lengths[g] is None:
                        continue
                    start = lengths[g][layer - 1] if layer else 0
                    if lengths[g][layer] > start:
                        out.append((tier, layer, g, lengths[g][layer] - start))
    return out


def layout(packet):
    header = pk.unpack_header(packet)
    config = header.config()
    tree = group_tree(config.bands, config.ls, config.lxy)
    groups = (transform.coded_rows(header.lines) // 8) * (config.width // 8)
    table = packet[pk.HEADER_BYTES:pk.HEADER_BYTES + header.table_bytes]
    tops, _, lengths = pk.read_table(tree, config, table, groups)
    return header, config, tree, tops, portions(config, tree, lengths)


def prefix_end(header, parts, keep):
    return pk.HEADER_BYTES + header.table_bytes + sum(
        size for tier, key, g, size in parts if keep(tier, key))


def group_view(mallat, lxy, count):
    return transform.groups(mallat, lxy).reshape(count, -1)


def expected_values(samples, config):
    """Signed coder magnitudes of a segment, [G, 64 NB] in group address order."""
    words = transform.forward(samples, config.ls, config.lxy, config.filter)
    negative, magnitude = transform.sign_magnitude(words, config.filter)
    values = np.where(negative, -magnitude, magnitude)
    return values


def mse(original, decoded):
    return float(np.mean((original.astype(np.float64) - decoded.astype(np.float64)) ** 2))


def check_round_trip(number, packet, original, config):
    header = pk.unpack_header(packet)
    lines = original.shape[0]
    if header.flags & pk.FLAG_STUB:
        print('  packet %d: stub, flags %02x' % (number, header.flags))
        return None
    if header.lines != lines:
        raise Failed('packet %d: line count %d, the stream gave %d' % (
            number, header.lines, lines))
    saturated = int(np.count_nonzero(original >= config.sat_level))
    if header.saturated != saturated:
        raise Failed('packet %d: saturated count %d, %d samples of the %d lines are at or '
                     'above %d' % (number, header.saturated, saturated, lines,
                                   config.sat_level))
    if lines == 0:
        if (len(packet) != pk.HEADER_BYTES or header.table_bytes != 0 or
                not header.flags & pk.FLAG_PARTIAL or header.stuck != 0):
            raise Failed('packet %d: H = 0 gives %d bytes, table %d, flags %02x, stuck %d; '
                         'expected the 32-byte header, partial, no table, zero counts' % (
                             number, len(packet), header.table_bytes, header.flags,
                             header.stuck))
        print('  packet %d: H = 0, header only, flags %02x' % (number, header.flags))
        return None

    _, mallat, decoded = segment.decode_packet(packet)
    count = (transform.coded_rows(lines) // 8) * (config.width // 8)
    values = group_view(mallat, config.lxy, count)
    text = '  packet %d: %d lines, %d bytes, flags %02x' % (
        number, lines, len(packet), header.flags)
    if config.lossless:
        # coded to bitplane 0, so every magnitude comes back exactly
        want = group_view(expected_values(original, config), config.lxy, count)
        wrong = np.argwhere(values != want)
        if len(wrong):
            g, address = wrong[0]
            raise Failed('packet %d: %d coefficients differ, first group %d address %d: '
                         'decoded %d, expected %d' % (number, len(wrong), g, address,
                                                      values[g, address], want[g, address]))
        tops = [t for t in layout(packet)[3] if t != pk.EMPTY_TOP]
        peak = int(np.abs(values).max())
        text += ', largest magnitude %d (top bitplane %d, table tops %d to %d)' % (
            peak, peak.bit_length() - 1, min(tops), max(tops))
        if config.filter == '53':
            differ = int(np.count_nonzero(decoded != original))
            if differ:
                where = np.argwhere(decoded != original)[0]
                raise Failed('packet %d: %d samples differ after decoding, first at line %d '
                             'column %d band %d: %d, expected %d' % (
                                 number, differ, *where, decoded[tuple(where)],
                                 original[tuple(where)]))
            text += ', every sample exact'
    else:
        found = criteria.all_criteria(original, decoded)
        text += ', RRMSE %.6f MAD %.0f MAE %.3f' % (found['RRMSE'], found['MAD'], found['MAE'])
    print(text)
    return decoded


def check_accuracy(number, packet, original, config, decoded, at_target_rate):
    """Target 4: the fixed-point path against the float64 model at the same budget.
    Other rates print the same figures without checking them."""
    model = segment.encode_segment(original, config, number, mode='float')
    _, _, reference = segment.decode_packet(model.packet, mode='float')
    fixed = criteria.all_criteria(original, decoded)
    real = criteria.all_criteria(original, reference)
    rrmse_ratio = fixed['RRMSE'] / real['RRMSE'] if real['RRMSE'] else float('inf')
    mad_ratio = fixed['MAD'] / real['MAD'] if real['MAD'] else float('inf')
    print('  packet %d, target 4: RRMSE %.6f against %.6f for the float64 model (ratio %.4f), '
          'MAD %.0f against %.0f (ratio %.4f), %d and %d bytes' % (
              number, fixed['RRMSE'], real['RRMSE'], rrmse_ratio, fixed['MAD'], real['MAD'],
              mad_ratio, len(packet), len(model.packet)))
    if not at_target_rate:
        print('  packet %d: target 4 is set at %.1f bpppb, so these figures are not checked' % (
            number, TARGET_RATE))
        return
    if abs(rrmse_ratio - 1) > RRMSE_TOLERANCE:
        raise Failed('packet %d: RRMSE ratio %.4f to the float64 model, target 4 allows 2%%' % (
            number, rrmse_ratio))
    if mad_ratio > 1 + MAD_TOLERANCE:
        raise Failed('packet %d: MAD ratio %.4f to the float64 model, target 4 allows 2%%' % (
            number, mad_ratio))


def check_resolution_prefix(number, packet, original, config):
    """Every prefix that ends after the portions of classes 0..r of a tier, cut
    from the header and group table alone, must decode the earlier tiers whole and
    classes 0..r of its tier: exactly in lossless mode, and as the whole packet
    decodes them in lossy mode. Coefficients of the other classes must be absent
    or equal to those."""
    header, config, tree, _, parts = layout(packet)
    count = (transform.coded_rows(header.lines) // 8) * (config.width // 8)
    if config.lossless:
        want = group_view(expected_values(original, config), config.lxy, count)
    else:
        _, whole, _ = segment.decode_packet(packet)
        want = group_view(whole, config.lxy, count)
    groups_of_tier = pk.tiers(config, count)
    tier_of = np.zeros((count, 1), dtype=int)
    for tier, members in enumerate(groups_of_tier):
        tier_of[members] = tier
    klass = tree.klass[None, :]
    wrong = []
    for tier in range(len(groups_of_tier)):
        for r in range(tree.classes):
            end = prefix_end(header, parts,
                             lambda t, key: t < tier or (t == tier and key <= r))
            _, mallat, decoded = segment.decode_packet(packet[:end])
            values = group_view(mallat, config.lxy, count)
            held = (tier_of < tier) | ((tier_of == tier) & (klass <= r))
            differ = int(np.count_nonzero(held & (values != want)))
            stray = int(np.count_nonzero(~held & (values != 0) & (values != want)))
            present = int(np.count_nonzero(~held & (values != 0)))
            where = 'tier %d, ' % tier if len(groups_of_tier) > 1 else ''
            print('  packet %d: %sclasses 0 to %2d, %6d of %d bytes: %d coefficients of the held '
                  'classes differ, %d other coefficients present (%d stray), sample MSE %.1f' % (
                      number, where, r, end, len(packet), differ, present, stray,
                      mse(original, decoded)))
            if differ or stray:
                wrong.append((where, r, end, differ, stray))
    if wrong:
        where, r, end, differ, stray = wrong[0]
        raise Failed('packet %d: %d of %d prefixes do not decode %s, the first at %sclasses 0 '
                     'to %d (%d bytes) with %d wrong coefficients of those classes and %d '
                     'stray ones, at most %d wrong' % (
                         number, len(wrong), len(groups_of_tier) * tree.classes,
                         'exactly' if config.lossless else 'as the whole packet', where, r, end,
                         differ, stray, max(w[3] for w in wrong)))


def check_quality_prefix(number, packet, original, config):
    header, config, tree, _, parts = layout(packet)
    count = (transform.coded_rows(header.lines) // 8) * (config.width // 8)
    tiers = sorted({tier for tier, _, _, _ in parts})
    last = None
    for tier in tiers:
        for layer in range(config.layers):
            end = prefix_end(header, parts,
                             lambda t, key: t < tier or (t == tier and key <= layer))
            _, mallat, decoded = segment.decode_packet(packet[:end])
            _, whole, _ = segment.decode_packet(packet, layer=layer)
            members = pk.tiers(config, count)[tier]
            got = group_view(mallat, config.lxy, count)[members]
            want = group_view(whole, config.lxy, count)[members]
            if not np.array_equal(got, want):
                raise Failed('packet %d: prefix to layer %d of tier %d (%d bytes) does not '
                             'decode as the layer of the whole packet' % (number, layer, tier,
                                                                         end))
            error = mse(original, decoded)
            found = criteria.all_criteria(original, decoded)
            print('  packet %d: tier %d layer %d, %5d of %d bytes: sample MSE %.1f, RRMSE %.6f, '
                  'MAD %.0f' % (number, tier, layer, end, len(packet), error, found['RRMSE'],
                                found['MAD']))
            if last is not None and not error < last:
                raise Failed('packet %d: distortion %.1f at layer %d does not fall below %.1f' % (
                    number, error, layer, last))
            last = error


def check_roi_prefix(number, packet, original, config):
    header, config, tree, _, parts = layout(packet)
    count = (transform.coded_rows(header.lines) // 8) * (config.width // 8)
    inside = [g for g in range(count) if pk.in_roi(config, g)]
    outside = [g for g in range(count) if not pk.in_roi(config, g)]
    order = [tier for tier, _, _, _ in parts]
    if order != sorted(order):
        raise Failed('packet %d: a background portion comes before the ROI tier' % number)
    end = prefix_end(header, parts, lambda tier, key: tier == 0)
    _, mallat, _ = segment.decode_packet(packet[:end])
    _, whole, _ = segment.decode_packet(packet)
    got = group_view(mallat, config.lxy, count)
    want = group_view(whole, config.lxy, count)
    if not np.array_equal(got[inside], want[inside]):
        raise Failed('packet %d: the ROI tier (%d bytes) does not decode its %d groups as the '
                     'whole packet does' % (number, end, len(inside)))
    if np.any(got[outside]):
        raise Failed('packet %d: the ROI tier alone decodes background coefficients' % number)
    rows, columns = np.divmod(np.arange(count), config.width // 8)
    print('  packet %d: ROI tier, groups %s, %d of %d bytes: ROI decoded in full, background '
          'empty' % (number, ' '.join('%d,%d' % (rows[g], columns[g]) for g in inside), end,
                     len(packet)))


def check_lanes(spec, results, log_path):
    """With fewer lanes, coding cannot beat one bin a cycle on each lane."""
    lanes = bin(spec['lanes']).count('1')
    bins = sum(code.bins for result in results for code in (result.codes or []))
    with open(log_path) as handle:
        found = re.findall(r'first beat to last packet: (\d+) cycles', handle.read())
    if not found:
        raise Failed('the run log gives no first-beat-to-last-packet figure')
    cycles = int(found[-1])
    print('  lanes enabled %d (mask %02x): %d bins coded in %d cycles from first beat to last '
          'packet, at least %d at one bin a cycle per lane' % (
              lanes, spec['lanes'], bins, cycles, -(-bins // lanes)))
    if cycles * lanes < bins:
        raise Failed('%d bins in %d cycles: more than %d lanes were coding' % (
            bins, cycles, lanes))


def run(directory, name, seed):
    spec = gen.TESTS[name]
    config = gen.make_config(spec)
    data = gen.stimulus_cube(spec, seed)
    tail = spec.get('tail', 0)
    results = cli.encode_cube(data, config, partial_flags=pk.FLAG_DROPOUT, tail=tail)
    parts = segment.split_segments(data)
    if tail and data.shape[0] % 64 == 0:
        parts.append(data[:0])

    path = os.path.join(directory, 'packets_ctx%d.bin' % config.context)
    if not os.path.exists(path):
        raise Failed('%s is missing' % path)
    packets = read_packets(path)
    print('check_packets %s: %d packets in %s' % (name, len(packets), path))
    if spec.get('reset') and len(packets) > len(parts):
        # the stream is played again after rst_ni, and only that pass is whole
        print('  the first %d packets were read before the reset and are not checked' % (
            len(packets) - len(parts)))
        packets = packets[len(packets) - len(parts):]
    if len(packets) != len(parts):
        raise Failed('%d packets, the stream holds %d segments' % (len(packets), len(parts)))

    checks = spec.get('checks', ())
    for number, (packet, original) in enumerate(zip(packets, parts)):
        decoded = check_round_trip(number, packet, original, config)
        if decoded is None:
            continue
        if config.filter == '97' and not config.lossless:
            check_accuracy(number, packet, original, config, decoded,
                           spec.get('bpppb') == TARGET_RATE)
        if 'resolution_prefix' in checks:
            check_resolution_prefix(number, packet, original, config)
        if 'quality_prefix' in checks:
            check_quality_prefix(number, packet, original, config)
        if 'roi_prefix' in checks:
            check_roi_prefix(number, packet, original, config)
    if 'lanes' in spec:
        check_lanes(spec, results, os.path.join(directory, 'run.log'))


def read_settings(path):
    settings = {}
    with open(path) as handle:
        for line in handle:
            key, value = line.split()
            settings[key] = int(value, 16)
    return settings


def run_streams(directory, name, seed):
    """Every port's packets, in ring order, against the model's stream with the
    segments the bench saw dropped."""
    test = gen.STREAM_TESTS[name]
    if test.get('fault'):
        # both runs of a fault test go to one packet file; the bench compares them
        print('check_packets %s: fault test, packets compared by the bench only' % name)
        return False
    settings = read_settings(os.path.join(directory, name, 'settings.txt'))
    for c, (spec, data) in enumerate(zip(test['streams'], gen.stream_cubes(test, seed))):
        config = gen.stream_config(spec, c, settings['ring_size_%d' % c])
        path = os.path.join(directory, 'dropped_ctx%d.txt' % c)
        if not os.path.exists(path):
            raise Failed('%s is missing' % path)
        with open(path) as handle:
            dropped = [int(token) for token in handle.read().split()]
        stream = cli.encode_stream(data, config, dropped)
        packets = read_packets(os.path.join(directory, 'packets_ctx%d.bin' % c))
        if len(packets) != len(stream.packets):
            raise Failed('port %d: %d packets read, the model\'s stream has %d with segments %s '
                         'dropped' % (c, len(packets), len(stream.packets), dropped))
        for number, seen, want in zip(stream.numbers, packets, stream.packets):
            if seen != want:
                raise Failed('port %d: the packet read for segment %d differs from the '
                             'model\'s' % (c, number))
        print('  port %d: %d segments, %d packets equal to the model\'s stream, segments '
              'dropped: %s, %d beats in them' % (c, stream.segments, len(packets),
                                                ' '.join(map(str, dropped)) or 'none',
                                                stream.overrun_beats))
    return True


def read_entries(path):
    """Error log entries as (code, segment, detail), one a line in hexadecimal."""
    with open(path) as handle:
        return [tuple(int(token, 16) for token in line.split()) for line in handle if line.strip()]


def check_overrun_entries(ctx, number, seen, want):
    """The entries of one segment against the model's, in any order: a segment
    whose codewords stopped at their areas raises exactly one CODED_AREA_FULL
    entry with the number of those groups, and that entry and a BUDGET_STUB entry
    of the segment come in either order."""
    if sorted(seen) != sorted(want):
        raise Failed('port %d segment %d: error log entries %s, expected %s' % (
            ctx, number, ' '.join('%d/%d/%d' % e for e in seen),
            ' '.join('%d/%d/%d' % e for e in want)))


def check_overruns(directory, ctx, port, packets):
    """Packets of a port allowed to overrun. A packet closed by an overrun must
    equal the model's packet of its segment's first H lines, H as its OVERRUN
    entry gives it, and the segment's entries are the OVERRUN entry and those of
    that packet. A segment dropped whole has one OVERRUN entry with DATA1[31] set
    and line count 0, and a segment closed at H = 0 has its entry without the bit
    and its header-only packet.
    Returns the packets whose whole segment the decoder can check."""
    seen = read_entries(os.path.join(directory, 'errlog_seen_ctx%d.txt' % ctx))
    entries = {number: detail for code, number, detail in seen if code == gen_random.OVERRUN}
    whole = []
    closed = []
    closed_numbers = set()
    for data in packets:
        header = pk.unpack_header(data)
        number = header.segment
        if not header.flags & pk.FLAG_OVERRUN:
            whole.append(data)
            continue
        lines = header.lines
        if entries.get(number) != lines:
            detail = entries.get(number)
            raise Failed('port %d: the overrun packet of segment %d has H = %d, its OVERRUN '
                         'entry gives %s' % (ctx, number, lines, 'none' if detail is None else
                                             'DATA1 0x%x' % detail))
        config = port['sets'][number]
        result = segment.encode_segment(port['parts'][number][:lines], config, number,
                                        pk.FLAG_OVERRUN)
        if data != result.packet:
            raise Failed('port %d: the overrun packet of segment %d (H = %d, %d bytes) differs '
                         'from the model\'s packet of its first %d lines (%d bytes)' % (
                             ctx, number, lines, len(data), lines, len(result.packet)))
        want = [(gen_random.OVERRUN, number, lines)]
        want += gen_random.coded_entries(number, result, config)
        check_overrun_entries(ctx, number, [e for e in seen if e[1] == number], want)
        closed.append('%d (H = %d)' % (number, lines))
        closed_numbers.add(number)
    read = {pk.unpack_header(data).segment for data in packets}
    dropped = sorted(set(entries) - read)
    for number in dropped:
        got = [e for e in seen if e[1] == number]
        if got != [(gen_random.OVERRUN, number, gen_random.OVERRUN_DROPPED_WHOLE)]:
            raise Failed('port %d: segment %d has no packet and logged %s, expected one '
                         'OVERRUN entry with DATA1 0x%x (dropped whole)' % (
                             ctx, number, ' '.join('%d/%d/0x%x' % e for e in got),
                             gen_random.OVERRUN_DROPPED_WHOLE))
    if 'burst' in port and port['burst'] not in closed_numbers:
        raise Failed('port %d: segment %d, sent at one beat a clock, was not closed by an '
                     'overrun (segments dropped whole: %s)' % (
                         ctx, port['burst'], ' '.join(map(str, dropped)) or 'none'))
    print('  port %d: segments closed by an overrun, each equal to the model\'s packet of its '
          'lines, with its entries: %s; segments dropped whole: %s' % (
              ctx, ', '.join(closed) or 'none', ' '.join(map(str, dropped)) or 'none'))
    return whole


def run_random(directory, seed, name='random'):
    """Every packet the bench read, decoded again: 5/3 lossless segments with a
    budget of 4 bytes a sample must come back sample for sample, the others print
    their criteria."""
    plan = gen_random.prepare(seed, name)
    for ctx, port in plan['ports'].items():
        packets = read_packets(os.path.join(directory, 'packets_ctx%d.bin' % ctx))
        # packets the bench accepted as dropped in a drain, each with its entry
        path = os.path.join(directory, 'packets_dropped_ctx%d.txt' % ctx)
        if not os.path.exists(path):
            raise Failed('%s is missing' % path)
        with open(path) as handle:
            dropped = [int(token) for token in handle.read().split()]
        if port.get('stall') or 'burst' in port:
            packets = check_overruns(directory, ctx, port, packets)
        else:
            # segments the bench accepted as dropped whole for want of a slot
            with open(os.path.join(directory, 'dropped_ctx%d.txt' % ctx)) as handle:
                whole = [int(token) for token in handle.read().split()]
            if len(packets) != len(port['packets']) - len(dropped) - len(whole):
                raise Failed('port %d: %d packets read, the model has %d, of which %d were '
                             'dropped in a drain and %d dropped whole' % (
                                 ctx, len(packets), len(port['packets']), len(dropped),
                                 len(whole)))
        text = []
        for seen in packets:
            number = pk.unpack_header(seen).segment
            part = port['parts'][number]
            config = port['sets'][number]
            header = pk.unpack_header(seen)
            if header.flags & pk.FLAG_STUB or header.lines == 0:
                text.append('%d: %s' % (number, 'stub' if header.flags & pk.FLAG_STUB
                                        else 'H 0'))
                continue
            if header.lines != part.shape[0]:
                raise Failed('port %d packet %d: line count %d, the segment has %d' % (
                    ctx, number, header.lines, part.shape[0]))
            _, _, decoded = segment.decode_packet(seen)
            whole = config.budget >= 4 * 64 * config.width * config.bands
            if config.lossless and config.filter == '53' and whole:
                differ = int(np.count_nonzero(decoded != part))
                if differ:
                    raise Failed('port %d packet %d: %d samples differ after decoding' % (
                        ctx, number, differ))
                text.append('%d: exact' % number)
            else:
                found = criteria.all_criteria(part, decoded)
                text.append('%d: RRMSE %.5f MAD %.0f' % (number, found['RRMSE'], found['MAD']))
        print('  port %d decoded, %s' % (ctx, ', '.join(text)))


def run_race(directory, seed):
    """The packets of both ports of an open race test decoded again: every packet
    with lines must give its segment back sample for sample, in stimulus order."""
    races = gen.RACE_OFFSETS[1] - gen.RACE_OFFSETS[0] + 1
    cubes = (cube.generate(seed, 64 * (races + 1), 8, 1), cube.generate(seed + 17, 64 * 6, 8, 4))
    for ctx, data in enumerate(cubes):
        packets = read_packets(os.path.join(directory, 'packets_ctx%d.bin' % ctx))
        whole = [p for p in packets if pk.unpack_header(p).lines]
        parts = segment.split_segments(data)
        if len(whole) != len(parts):
            raise Failed('port %d: %d packets with lines, the stimulus has %d segments' % (
                ctx, len(whole), len(parts)))
        for number, (seen, part) in enumerate(zip(whole, parts)):
            _, _, decoded = segment.decode_packet(seen)
            differ = int(np.count_nonzero(decoded != part))
            if differ:
                raise Failed('port %d: segment %d of the stimulus: %d samples differ after '
                             'decoding' % (ctx, number, differ))
        print('  port %d: %d packets, the %d with lines decode to their segments exactly' % (
            ctx, len(packets), len(whole)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dir', required=True, help='run folder of the bench')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--test', default=None, help='default: +test= of SIM_ARGS')
    args = parser.parse_args()
    name = args.test
    if name is None:
        wanted = [a.split('=', 1)[1] for a in os.environ.get('SIM_ARGS', '').split()
                  if a.startswith('+test=')]
        name = wanted[0] if wanted else 'one_stream_lossless'
    try:
        if name == 'random' or name in gen_random.DIRECTED:
            run_random(args.dir, args.seed, name)
        elif name in gen.DRAIN_TESTS:
            # port 0's ring is read once at the end, and the bench compares it
            print('check_packets %s: every packet compared with the model\'s by the bench' % name)
        elif name in gen.ERROR_TESTS or name in gen.FILL_TESTS:
            # a flagged packet has no content to check, and the fill is the bench's
            print('check_packets %s: packets checked by the bench' % name)
        elif name in gen.RACE_TESTS:
            run_race(args.dir, args.seed)
        elif name in gen_control.CONTROL_TESTS:
            print('check_packets %s: every packet compared with the model\'s by the bench' % name)
        elif name in gen.STREAM_TESTS:
            if not run_streams(args.dir, name, args.seed):
                return 0
        else:
            run(args.dir, name, args.seed)
    except Failed as failure:
        print('TEST FAILED: %s: check_packets: %s' % (name, failure))
        return 1
    print('check_packets %s: passed' % name)
    return 0


if __name__ == '__main__':
    sys.exit(main())
