"""Command line: generate, encode, decode, testbench files, bounds, error, accuracy."""

import argparse
import dataclasses
import os
import sys

import numpy as np

from . import analysis, criteria, cube, rate_cap, segment
from .packet import FLAG_DROPOUT, Config
from .tree import legal_levels

REG_GEOMETRY = 0x08
REG_WEIGHT = 0x0C
REG_SEG_MODE = 0x30
REG_BUDGET = 0x34
REG_BIN_CAP = 0x38
REG_ROI_COLS = 0x3C
REG_ROI_ROWS = 0x40
REG_SAT_LEVEL = 0x44
REG_STUCK_BAND = 0x48
REG_CTRL = 0x00


def add_config_arguments(parser):
    parser.add_argument('--width', type=int, default=None)
    parser.add_argument('--bands', type=int, default=None)
    parser.add_argument('--ls', type=int, default=None, help='default: largest legal')
    parser.add_argument('--lxy', type=int, default=3)
    parser.add_argument('--filter', choices=('53', '97'), default='53')
    parser.add_argument('--lossless', action='store_true')
    parser.add_argument('--progression', choices=('resolution', 'quality'),
                        default='resolution')
    parser.add_argument('--layers', type=int, default=1)
    parser.add_argument('--budget', type=int, default=None, help='bytes per segment')
    parser.add_argument('--bpppb', type=float, default=None,
                        help='budget in bits per pixel per band, for a 64-line segment')
    parser.add_argument('--bin-cap', type=lambda s: int(s, 0), default=0x100,
                        help='8.4 fixed point (0x100 is 16 bins per coefficient)')
    parser.add_argument('--roi', default=None, help='first,last group column,first,last row')
    parser.add_argument('--sat-level', type=int, default=65535)
    parser.add_argument('--stuck-band', type=int, default=0)
    parser.add_argument('--context', type=int, default=0)


def make_config(args, width, bands):
    ls = legal_levels(bands) if args.ls is None else args.ls
    if args.budget is not None:
        budget = args.budget
    elif args.bpppb is not None:
        budget = int(args.bpppb * 64 * width * bands / 8)
    else:
        budget = 16 * 64 * width * bands
    roi = tuple(int(v) for v in args.roi.split(',')) if args.roi else None
    return Config(width=width, bands=bands, ls=ls, lxy=args.lxy, filter=args.filter,
                  lossless=args.lossless, progression=args.progression, layers=args.layers,
                  budget=budget, bin_cap=args.bin_cap, roi=roi, sat_level=args.sat_level,
                  stuck_band=args.stuck_band, context=args.context)


def encode_cube(data, config, mode='fixed', partial_flags=0, tail=0):
    """Packets of every segment; partial_flags go to a final segment under 64 lines.

    tail is the number of beats of an incomplete line after the cube (see
    sensor_beats). It belongs to the last segment, or, after a whole segment, opens
    one that closes with H = 0.
    """
    results = []
    parts = segment.split_segments(data)
    if tail and data.shape[0] % 64 == 0:
        parts.append(data[:0])
    for number, part in enumerate(parts):
        flags = partial_flags if part.shape[0] < 64 else 0
        results.append(segment.encode_segment(part, config, number, flags, mode=mode))
    return results


def segment_beats(data, tail=0):
    """Sensor beats of each segment of a cube, with the tail as in encode_cube."""
    per_line = data.shape[1] * data.shape[2] // 2
    beats = [part.shape[0] * per_line for part in segment.split_segments(data)]
    if tail and data.shape[0] % 64 == 0:
        beats.append(tail)
    elif tail:
        beats[-1] += tail
    return beats


# DATA1 of an OVERRUN entry: [6:0] line count, [31] segment dropped whole
OVERRUN_LINES = 0x7F
OVERRUN_DROPPED_WHOLE = 1 << 31


@dataclasses.dataclass
class Stream:
    numbers: list             # segment number of each packet, in ring order
    packets: list
    overruns: list            # OVERRUN entries as (segment number, DATA1)
    overrun_beats: int
    segments: int             # SEGMENTS, dropped segments included


def encode_stream(data, config, dropped=(), mode='fixed', partial_flags=0, tail=0):
    """What one context writes for a cube when the segments numbered in dropped
    find no free slot. A dropped segment still takes its number, so it leaves a gap
    in the packets' numbers, and shows only as its OVERRUN entry, with DATA1[31]
    set and a line count of 0, and its beats."""
    parts = segment.split_segments(data)
    if tail and data.shape[0] % 64 == 0:
        parts.append(data[:0])
    beats = segment_beats(data, tail)
    dropped = sorted(set(dropped))
    if dropped and not 0 <= dropped[0] <= dropped[-1] < len(parts):
        raise ValueError('dropped segments %s outside 0 to %d' % (dropped, len(parts) - 1))
    numbers, packets = [], []
    for number, part in enumerate(parts):
        if number in dropped:
            continue
        flags = partial_flags if part.shape[0] < 64 else 0
        numbers.append(number)
        packets.append(segment.encode_segment(part, config, number, flags, mode=mode).packet)
    overruns = [(number, OVERRUN_DROPPED_WHOLE) for number in dropped]
    return Stream(numbers, packets, overruns, sum(beats[n] for n in dropped), len(parts))


def write_packet_hex(handle, packet):
    handle.write('%08x\n' % len(packet))
    for start in range(0, len(packet), 32):
        handle.write(' '.join('%02x' % b for b in packet[start:start + 32]) + '\n')


def read_packet_hex(path):
    tokens = open(path).read().split()
    packets = []
    i = 0
    while i < len(tokens):
        length = int(tokens[i], 16)
        packets.append(bytes(int(t, 16) for t in tokens[i + 1:i + 1 + length]))
        i += 1 + length
    return packets


TAIL_WORD = 0xFFFFFFFF


def sensor_beats(data, tail=0):
    """(tuser, tdata) of every beat of a cube in BIP order.

    tail adds that many beats of one more line, which the stream leaves incomplete.
    Their samples are at full scale, so a count of saturated samples that took in
    the incomplete line would show it.
    """
    lines, width, bands = data.shape
    samples = data.reshape(lines, width * bands).astype(np.uint32)
    words = samples[:, 0::2] | (samples[:, 1::2] << 16)
    beats = []
    for line in range(lines):
        for i, word in enumerate(words[line]):
            tuser = 0
            if i == 0:
                tuser = 1 | (2 if line % 64 == 0 else 0)
            beats.append((tuser, int(word)))
    if tail:
        if tail >= width * bands // 2:
            raise ValueError('a tail of %d beats is a whole line' % tail)
        beats.append((1 | (2 if lines % 64 == 0 else 0), TAIL_WORD))
        beats += [(0, TAIL_WORD)] * (tail - 1)
    return beats


def register_writes(config):
    geometry = ((config.width // 8 - 1) | ((config.bands - 1) << 8) | (config.ls << 16) |
                (config.lxy << 20) | (int(config.progression == 'quality') << 25))
    seg_mode = (int(config.filter == '97') | (int(config.lossless) << 1) |
                ((config.layers - 1) << 2) | (int(config.roi is not None) << 4))
    gc0, gc1, gr0, gr1 = config.roi if config.roi else (0, 0, 0, 0)
    return [(REG_GEOMETRY, geometry), (REG_WEIGHT, 1), (REG_SEG_MODE, seg_mode),
            (REG_BUDGET, config.budget), (REG_BIN_CAP, config.bin_cap),
            (REG_ROI_COLS, gc0 | (gc1 << 8)), (REG_ROI_ROWS, gr0 | (gr1 << 8)),
            (REG_SAT_LEVEL, config.sat_level), (REG_STUCK_BAND, config.stuck_band),
            (REG_CTRL, 1)]


def command_generate(args):
    if args.mixture is None:
        data = cube.generate(args.seed, args.lines, args.width, args.bands)
    else:
        data = cube.sine_mixture(args.seed, args.lines, args.width, args.bands, args.mixture)
    np.save(args.out, data)


def command_encode(args):
    data = np.load(args.cube)
    config = make_config(args, data.shape[1], data.shape[2])
    results = encode_cube(data, config, 'float' if args.float_model else 'fixed')
    with open(args.out, 'w') as handle:
        for result in results:
            write_packet_hex(handle, result.packet)
    for number, result in enumerate(results):
        print('segment %d: %d lines, %d bytes of %d' % (
            number, result.header.lines, len(result.packet), config.budget))


def command_decode(args):
    packets = read_packet_hex(args.packets)
    decoded = []
    for packet in packets:
        _, _, samples = segment.decode_packet(packet, mode='float' if args.float_model
                                              else 'fixed')
        if samples is not None:
            decoded.append(samples)
    result = np.concatenate(decoded, axis=0) if decoded else np.zeros((0, 8, 1), np.uint16)
    if args.out:
        np.save(args.out, result)
    if args.cube:
        original = np.load(args.cube)[:result.shape[0]]
        for name, value in criteria.all_criteria(original, result).items():
            print('%-9s %.6g' % (name, value))


def command_testbench(args):
    os.makedirs(args.out, exist_ok=True)
    for port in range(args.ports):
        data = cube.generate(args.seed + port, args.lines, args.width, args.bands)
        args.context = port
        config = make_config(args, args.width, args.bands)
        # the stream ends inside the last segment, which the line timeout closes
        results = encode_cube(data, config, partial_flags=FLAG_DROPOUT)
        with open(os.path.join(args.out, 'sensor_%d.hex' % port), 'w') as handle:
            for tuser, tdata in sensor_beats(data):
                handle.write('%x %08x\n' % (tuser, tdata))
        with open(os.path.join(args.out, 'packets_%d.hex' % port), 'w') as handle:
            for result in results:
                write_packet_hex(handle, result.packet)
        with open(os.path.join(args.out, 'regs_%d.txt' % port), 'w') as handle:
            for offset, value in register_writes(config):
                handle.write('%04x %08x\n' % (0x100 * (port + 1) + offset, value))
        np.save(os.path.join(args.out, 'cube_%d.npy' % port), data)
    print('wrote %d ports to %s' % (args.ports, args.out))


def main(argv=None):
    parser = argparse.ArgumentParser(prog='python3 -m ith_model')
    commands = parser.add_subparsers(dest='command', required=True)

    p = commands.add_parser('generate', help='write a test cube (.npy)')
    p.add_argument('--mixture', type=int, metavar='VARIANT',
                   help='the sine mixture with the constants of VARIANT (0: reference)')
    p.add_argument('--seed', type=int, default=1)
    p.add_argument('--lines', type=int, default=64)
    p.add_argument('--width', type=int, default=32)
    p.add_argument('--bands', type=int, default=16)
    p.add_argument('--out', required=True)
    p.set_defaults(run=command_generate)

    p = commands.add_parser('encode', help='cube (.npy) to packets (hex)')
    p.add_argument('--cube', required=True)
    p.add_argument('--out', required=True)
    p.add_argument('--float-model', action='store_true',
                   help='float64 transform rounded to transport words')
    add_config_arguments(p)
    p.set_defaults(run=command_encode)

    p = commands.add_parser('decode', help='packets (hex) to a cube (.npy)')
    p.add_argument('--packets', required=True)
    p.add_argument('--out', default=None)
    p.add_argument('--cube', default=None, help='original, to print the criteria')
    p.add_argument('--float-model', action='store_true')
    p.set_defaults(run=command_decode)

    p = commands.add_parser('testbench', help='sensor stimulus and expected packets')
    p.add_argument('--out', required=True)
    p.add_argument('--seed', type=int, default=1)
    p.add_argument('--ports', type=int, default=1)
    p.add_argument('--lines', type=int, default=64)
    add_config_arguments(p)
    p.set_defaults(run=command_testbench)

    p = commands.add_parser('bounds', help='word growth of the filter cascades')
    p.set_defaults(run=lambda args: print(analysis.bounds_report()))

    p = commands.add_parser('error', help='fixed-point 9/7 against float64')
    p.set_defaults(run=lambda args: print(analysis.error_report()))

    p = commands.add_parser('accuracy', help='target 4: fixed point against float64')
    p.add_argument('--seeds', type=int, nargs='+', default=list(analysis.ACCURACY_SEEDS))
    p.add_argument('--width', type=int, default=64)
    p.add_argument('--bands', type=int, default=32)
    p.set_defaults(run=lambda args: print(analysis.accuracy_report(args.seeds, args.width,
                                                                   args.bands)))

    p = commands.add_parser('caps', help='smallest BIN_CAP that fills each lossy budget')
    p.add_argument('--jobs', type=int, default=2)
    p.set_defaults(run=lambda args: print(rate_cap.cap_report(args.jobs)))

    args = parser.parse_args(argv)
    if args.command in ('testbench',):
        args.width = args.width or 32
        args.bands = args.bands or 16
    args.run(args)
    return 0


if __name__ == '__main__':
    sys.exit(main())
