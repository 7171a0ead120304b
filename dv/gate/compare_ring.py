#!/usr/bin/env python3
"""Compares the packets in a ring dump of tb_gate_top with the model's packets."""

import argparse
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, '..', 'model'))

from ith_model import cli  # noqa: E402

SYNC = b'\x49\x48'
FLAG_STUB = 0x10


def ring_bytes(path):
    data = bytearray()
    for line in open(path):
        line = line.strip()
        if not line:
            continue
        if any(c in 'xXzZ' for c in line):
            sys.exit('%s: unknown bits in ring beat %d' % (path, len(data) // 32))
        data += int(line, 16).to_bytes(32, 'little')
    return bytes(data)


def split_packets(ring):
    packets = []
    at = 0
    while at < len(ring):
        header = ring[at:at + 20]
        if header[:2] != SYNC:
            sys.exit('ring offset %d: sync %s' % (at, header[:2].hex()))
        length = 8 if header[2] & FLAG_STUB else int.from_bytes(header[16:20], 'little')
        if length < 8 or at + length > len(ring):
            sys.exit('ring offset %d: length %d beyond the %d bytes written' % (
                at, length, len(ring)))
        padding = ring[at + length:at + -(-length // 32) * 32]
        if any(padding):
            sys.exit('ring offset %d: padding after the packet is not zero' % at)
        packets.append(ring[at:at + length])
        at += -(-length // 32) * 32
    return packets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dir', required=True)
    args = parser.parse_args()
    seen = split_packets(ring_bytes(os.path.join(args.dir, 'ring.hex')))
    want = cli.read_packet_hex(os.path.join(args.dir, 'packets_0.hex'))
    fail = len(seen) != len(want)
    if fail:
        print('%d packets in the ring, %d expected' % (len(seen), len(want)))
    for index, (got, exp) in enumerate(zip(seen, want)):
        if got == exp:
            print('packet %d: %d bytes, equal to the model' % (index, len(got)))
            continue
        fail = True
        first = next((i for i, (a, b) in enumerate(zip(got, exp)) if a != b),
                     min(len(got), len(exp)))
        print('packet %d: %d bytes, model %d bytes, first difference at byte %d' % (
            index, len(got), len(exp), first))
    print('PACKETS FAILED' if fail else 'PACKETS PASSED')
    return 1 if fail else 0


if __name__ == '__main__':
    sys.exit(main())
