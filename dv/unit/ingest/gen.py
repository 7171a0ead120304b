#!/usr/bin/env python3
"""Stimulus and expected results for the ingest unit testbench."""

import argparse
import os
import random

NUM_CTX = 4
SEG_LINES = 64
FILL = 0x8000
TIMEOUT = 300
# beats a segment must span before its predecessor is surely out of the FIFO
LONG_SEGMENT = 3000
DATA_LIMIT = 2 * 8 * 256 // 2 + 64 - 4

DISABLED, RUNNING, DRAINING, HALTED = 0, 1, 2, 3
ERR_OVERRUN, ERR_DROPOUT = 1, 2
# DATA1[31] of an OVERRUN entry marks a segment dropped whole
DROPPED_WHOLE = 1 << 31
F_PARTIAL, F_OVERRUN, F_DROPOUT, F_RESET = 0x01, 0x02, 0x04, 0x08
F_ERROR, F_SHORT = 0x20, 0x40

SOL, SOS = 1, 3


# ---------------------------------------------------------------------------
# Packing of the configuration records
# ---------------------------------------------------------------------------

CFG_FIELDS = [("filter", 1), ("lossless", 1), ("layers_m1", 2), ("roi_en", 1),
              ("budget", 32), ("bin_cap", 12), ("roi_gc0", 8), ("roi_gc1", 8),
              ("roi_gr0", 3), ("roi_gr1", 3), ("sat_level", 16), ("stuck_band", 8)]


def pack_cfg(cfg):
    word = 0
    for name, width in CFG_FIELDS:
        word = (word << width) | (cfg[name] & ((1 << width) - 1))
    return word


def pack_geom(width, bands, bil=False):
    # w8_m1, nb_m1, ls, lxy, order, prog
    return ((width // 8 - 1) << 15) | ((bands - 1) << 7) | (int(bil) << 1)


def bil_to_bip(vals, width, bands):
    """A BIL line (band rows of `width` samples) in BIP order (pixels of `bands`)."""
    return [vals[b * width + x] for x in range(width) for b in range(bands)]


def random_cfg(rng, bands):
    cfg = {name: rng.getrandbits(width) for name, width in CFG_FIELDS}
    cfg["sat_level"] = rng.choice([0xF000, 0xFF00, 0xC000, 0xF800, 0x9000])
    cfg["stuck_band"] = rng.randrange(bands + 1) if rng.random() < 0.9 else 200
    return cfg


# ---------------------------------------------------------------------------
# Reference model of one context
# ---------------------------------------------------------------------------

class Model:
    def __init__(self, ctx):
        self.ctx = ctx
        self.state = DISABLED
        self.width = 8
        self.bands = 1
        self.bil = False
        self.cfg = None
        self.blocked = False
        # slots taken while sched keeps them, or None while it frees them
        self.kept = None
        self.open_held = False
        # opens sched has not taken while it holds them
        self.opens_waiting = 0
        self.open = False
        self.skip = False
        self.cut = False
        self.short = False
        self.lines = []
        self.buf = []
        self.seg_count = 0
        self.open_num = 0
        self.seg_cfg = None
        self.vseg = False
        self.closed = 0
        self.seg_beats = 0
        self.out = []
        self.opens = []
        self.closes = []
        self.errs = []
        self.segments = 0
        self.overrun = 0
        self.short_lines = 0
        # lines left incomplete by an early close, filled but not short lines
        self.left_lines = 0
        self.dropouts = 0
        # LINE_TIMEOUT and the cycles since the last beat
        self.timeout = TIMEOUT
        self.quiet = 0

    @property
    def line_samples(self):
        return self.width * self.bands

    def set_state(self, state):
        if state != RUNNING:
            if self.open:
                self.close("halt" if state == HALTED else "drain")
            self.skip = False
            if state == DISABLED:
                self.seg_count = 0
        self.state = state

    def idle(self, cycles):
        self.quiet += cycles
        self.check_timeout()

    def set_timeout(self, cycles):
        self.timeout = cycles
        self.check_timeout()

    def check_timeout(self):
        # LINE_TIMEOUT applies as it stands now, also to a segment already open
        if self.timeout and self.quiet >= self.timeout and self.open and self.state == RUNNING:
            self.close("dropout")

    def beat(self, word, user):
        self.quiet = 0
        s0, s1 = word & 0xFFFF, word >> 16
        sos = bool(user & 2)
        sol = bool(user & 1) or sos
        if self.state != RUNNING:
            return
        if self.open:
            self.seg_beats += 1
        if sos and self.open:
            self.close("dropout")
        if sos:
            self.skip = False
        if self.skip and not sos:
            self.overrun += 1
        elif self.open and not sos:
            if sol and self.buf:
                self.short_lines += 1
                self.short = True
                self.fill_line()
                if self.open:
                    self.write(s0, s1)
                else:
                    self.try_open(s0, s1)
            elif not sol and not self.buf:
                self.overrun += 1
                if not self.cut:
                    self.short_lines += 1
                    self.short = True
                    self.cut = True
            else:
                self.write(s0, s1)
        elif sol:
            self.try_open(s0, s1)
        else:
            self.overrun += 1

    def try_open(self, s0, s1):
        # Sched offers a slot again only after it has taken the open record,
        # but an open made while both slots were free leaves the other slot
        # to the next one.
        if self.blocked or self.opens_waiting == 2 or self.kept == 2:
            self.skip = True
            self.overrun += 1
            self.errs.append(f"E {ERR_OVERRUN} {self.seg_count & 0xFFFFFF:x} {DROPPED_WHOLE:x}")
            # a dropped segment takes its number all the same
            self.seg_count += 1
            self.segments += 1
            return
        self.open = True
        if self.kept is not None:
            self.kept += 1
        self.open_num = self.seg_count
        self.seg_count += 1
        self.segments += 1
        self.seg_cfg = dict(self.cfg)
        self.opens.append(f"O {self.open_num:x} {pack_cfg(self.seg_cfg):x}")
        if self.open_held:
            self.opens_waiting += 1
        self.short = False
        self.cut = False
        self.lines = []
        self.buf = []
        self.seg_beats = 1
        self.write(s0, s1)

    def order(self, vals):
        return bil_to_bip(vals, self.width, self.bands) if self.bil else vals

    def write(self, s0, s1):
        self.cut = False
        self.buf += [s0, s1]
        if len(self.buf) == self.line_samples:
            self.lines.append((self.order(self.buf), [True] * len(self.buf)))
            self.buf = []
            if len(self.lines) == SEG_LINES and not self.vseg:
                self.close("complete")

    def fill_line(self):
        rest = self.line_samples - len(self.buf)
        self.lines.append((self.order(self.buf + [FILL] * rest),
                           self.order([True] * len(self.buf) + [False] * rest)))
        self.buf = []
        if len(self.lines) == SEG_LINES:
            self.close("complete")

    def emit_line(self, y, vals):
        for x in range(self.width):
            for b in range(0, self.bands, 2):
                two = b + 1 < self.bands
                last = b + 2 >= self.bands
                s0 = vals[x * self.bands + b]
                s1 = vals[x * self.bands + b + 1] if two else 0
                self.out.append(f"D {y} {x} {b} {int(two)} {int(last)} {s0:x} {s1:x}")

    def counts(self, lines_used):
        sat_level = self.seg_cfg["sat_level"]
        sat = 0
        for vals, mask in self.lines[:lines_used]:
            sat += sum(1 for v, m in zip(vals, mask) if m and v >= sat_level)
        stuck = 0
        band = self.seg_cfg["stuck_band"]
        if lines_used >= 2 and band < self.bands:
            for x in range(self.width):
                i = x * self.bands + band
                ref = self.lines[0][0][i]
                if all(self.lines[y][1][i] and self.lines[y][0][i] == ref
                       for y in range(lines_used)):
                    stuck += 1
        return sat, stuck

    def close(self, kind):
        full = len(self.lines)
        lines = 0 if kind in ("drain", "halt") else full
        flags = {"complete": 0, "dropout": F_PARTIAL | F_DROPOUT,
                 "overrun": F_PARTIAL | F_OVERRUN, "drain": F_PARTIAL | F_RESET,
                 "halt": F_PARTIAL | F_ERROR}[kind]
        if self.short and lines:
            flags |= F_SHORT
        for y, (vals, _) in enumerate(self.lines):
            self.emit_line(y, vals)
        if self.buf:
            rest = self.line_samples - len(self.buf)
            self.emit_line(full, self.order(self.buf + [FILL] * rest))
            self.left_lines += 1
        self.out.append("M")
        sat, stuck = self.counts(lines)
        self.closes.append(f"Z {lines} {flags:x} {sat:x} {stuck:x}")
        if kind == "dropout":
            self.dropouts += 1
            self.errs.append(f"E {ERR_DROPOUT} {self.open_num & 0xFFFFFF:x} {lines:x}")
        elif kind == "overrun":
            self.errs.append(f"E {ERR_OVERRUN} {self.open_num & 0xFFFFFF:x} {lines:x}")
        self.closed += 1
        self.open = False
        self.lines = []
        self.buf = []

    # An overflowing segment: where the FIFO overflows depends on the output
    # side, so the testbench finds the point from the output and checks the
    # rest against tables indexed by the line count.
    def begin_overflow(self):
        self.vseg = True

    def end_overflow(self):
        assert self.open and self.vseg and not self.buf
        count = len(self.lines)
        beats_per_line = self.line_samples // 2
        self.out.append(f"V {beats_per_line} {count}")
        for y, (vals, _) in enumerate(self.lines):
            self.emit_line(y, vals)
        self.out.append("M")
        sat_table = [self.counts(h)[0] for h in range(count + 1)]
        stuck_table = [self.counts(h)[1] for h in range(count + 1)]
        self.closes.append(f"V {F_PARTIAL | F_OVERRUN:x} {count} " +
                           " ".join(f"{v:x}" for v in sat_table) + " " +
                           " ".join(f"{v:x}" for v in stuck_table))
        self.errs.append(f"V {ERR_OVERRUN} {self.open_num & 0xFFFFFF:x} {self.seg_beats}")
        self.vseg = False
        self.closed += 1
        self.open = False
        self.skip = True
        self.lines = []


# ---------------------------------------------------------------------------
# Stream builder of one port
# ---------------------------------------------------------------------------

def out_ratio(bands):
    return 2 * ((bands + 1) // 2) / bands


class Port:
    def __init__(self, ctx, rng):
        self.ctx = ctx
        self.rng = rng
        self.cmds = []
        self.model = Model(ctx)
        self.last_len = 0
        self.pace = 0

    def emit(self, text):
        self.cmds.append(text)

    def beat(self, word, user):
        self.emit(f"B {word:08x} {user}")
        self.model.beat(word, user)

    def idle(self, cycles):
        self.emit(f"I {cycles}")
        self.model.idle(cycles)

    def set_timeout(self, cycles):
        # LINE_TIMEOUT is shared by the ports, so only one port of a case sets it
        self.emit(f"T {cycles}")
        self.model.set_timeout(cycles)

    def set_state(self, state):
        self.emit(f"S {state}")
        self.model.set_state(state)

    def set_cfg(self, cfg):
        self.emit(f"C {pack_cfg(cfg):x}")
        self.model.cfg = cfg

    def set_geom(self, width, bands, bil=False):
        self.emit(f"G {pack_geom(width, bands, bil):x}")
        self.model.width = width
        self.model.bands = bands
        self.model.bil = bil
        self.pace = max(1, round(13 * out_ratio(bands)) - 1)

    def set_pace(self, gap):
        self.emit(f"P {gap}")

    def set_rate(self, beats, clocks):
        # exactly `beats` beats every `clocks` clocks; 0 0 goes back to the gap
        self.emit(f"A {beats} {clocks}")

    def measure_drain(self, name, samples, least):
        # the testbench times the next `samples` samples out of the context,
        # and fails below `least` samples a clock
        self.emit(f"V {name} {samples} {int(least * 1000)}")

    def block(self, on):
        self.emit(f"X {int(on)}")
        self.model.blocked = on

    def hold(self, on):
        self.emit(f"H {int(on)}")

    def keep_slots(self, on):
        # sched frees none of the context's slots while on
        if on:
            assert not self.model.open
            self.sync()
        self.emit(f"F {int(on)}")
        self.model.kept = 0 if on else None

    def retired(self):
        """Wait until every closed segment's close record and end marker are out."""
        assert not self.model.open
        self.emit(f"R {self.model.closed}")

    def free_kept(self):
        # sched frees the oldest kept slot now, and keeps the others
        assert self.model.kept
        self.emit("U")
        self.model.kept -= 1

    def hold_open(self, on):
        self.emit(f"Q {int(on)}")
        self.model.open_held = on
        if not on:
            self.model.opens_waiting = 0

    def barrier(self, num):
        assert not self.model.open
        self.emit(f"Y {num}")

    def check_last_num(self):
        """The number of the last segment opened, dropped ones included."""
        assert not self.model.open
        self.idle(5)
        self.emit(f"N {max(self.model.seg_count - 1, 0) & 0xFFFFFF:x}")

    def sync(self):
        """Wait until every closed segment has left the unit and freed its slot."""
        assert not self.model.open
        self.emit(f"W {self.model.closed}")

    # sample values
    def value(self):
        if self.rng.random() < 0.08:
            return self.rng.randrange(0xF000, 0x10000)
        v = self.rng.randrange(0, 0xF000)
        return v if v != FILL else v + 1

    def junk(self, count):
        for _ in range(count):
            self.beat(self.rng.getrandbits(32), self.rng.choice([0, 0, 0, SOL, SOS]))

    def segment_lines(self, count):
        m = self.model
        band = m.cfg["stuck_band"]
        stuck_cols = self.rng.sample(range(m.width), self.rng.randint(0, min(3, m.width)))
        stuck_vals = {x: self.value() for x in stuck_cols}
        lines = []
        for _ in range(count):
            vals = []
            for x in range(m.width):
                for b in range(m.bands):
                    if b == band and x in stuck_vals:
                        vals.append(stuck_vals[x])
                    else:
                        vals.append(self.value())
            lines.append(vals)
        return lines

    @staticmethod
    def words(vals):
        return [vals[i] | (vals[i + 1] << 16) for i in range(0, len(vals), 2)]

    def send_words(self, words, user):
        for i, w in enumerate(words):
            self.beat(w, user if i == 0 else 0)

    def send_line(self, vals, user, cut=None, extra=0):
        words = self.words(vals)
        if cut is not None:
            words = words[:cut]
        self.send_words(words, user)
        for _ in range(extra):
            self.beat(self.rng.getrandbits(32), 0)
        return len(words) + extra

    def start_segment(self, needs_sync):
        """Between segments: keep slots and queues from limiting the next one."""
        if not self.model.open and (needs_sync or self.last_len < LONG_SEGMENT):
            self.sync()
        if self.rng.random() < 0.5:
            self.set_cfg(random_cfg(self.rng, self.model.bands))

    def segment(self, opener=SOS, lines=SEG_LINES, partial=0, shorts=0, longs=0,
                fill_last=False, cfg_change=False, burst=False):
        m = self.model
        if m.skip:
            # beats are dropped until the next start of segment
            opener = SOS
        data = self.segment_lines(lines + (1 if partial else 0))
        # a short last line would leave the segment open for the next opener
        cut_lines = set(self.rng.sample(range(min(lines, SEG_LINES - 1)),
                                        min(shorts, lines, SEG_LINES - 1)))
        long_lines = set(self.rng.sample(range(lines), min(longs, lines)))
        if fill_last:
            cut_lines.add(SEG_LINES - 1)
        beats_per_line = m.line_samples // 2
        sent = 0
        burst_at = self.rng.randrange(lines) if burst else -1
        for y in range(lines):
            if y == burst_at:
                self.set_pace(0)
            if y == burst_at + 2:
                self.set_pace(self.pace)
            if cfg_change and y == lines // 2:
                self.set_cfg(random_cfg(self.rng, m.bands))
            user = opener if y == 0 else SOL
            cut = None
            extra = 0
            if y in cut_lines and beats_per_line > 1:
                cut = self.rng.randrange(1, beats_per_line)
            elif y in long_lines:
                extra = self.rng.randint(1, 4)
            if y == SEG_LINES - 1 and cut is not None:
                # the next start of line ends this line and opens a segment
                sent += self.send_line(data[y], user, cut=cut)
                break
            sent += self.send_line(data[y], user, cut=cut, extra=extra)
        if burst_at >= 0:
            self.set_pace(self.pace)
        if partial:
            user = opener if lines == 0 else SOL
            sent += self.send_line(data[lines], user, cut=partial)
        self.last_len = sent
        return sent


# ---------------------------------------------------------------------------
# Test plan
# ---------------------------------------------------------------------------

def pick_geometry(rng, max_line_beats, odd=None):
    while True:
        width = 8 * rng.randint(1, 8)
        bands = rng.randint(1, 12)
        if odd is not None and (bands % 2 == 1) != odd:
            continue
        if width * bands // 2 <= max_line_beats:
            return width, bands


def enable(port, rng, geometry, bil=False):
    width, bands = geometry
    port.set_geom(width, bands, bil)
    port.set_cfg(random_cfg(rng, bands))
    port.set_state(RUNNING)
    port.set_pace(port.pace)


def plan_port(port, rng, ctx, barriers):
    m = port.model
    odd = [True, None, False, True][ctx]
    enable_later = ctx == 3

    if enable_later:
        port.set_pace(3)
        port.junk(rng.randint(20, 60))
        port.idle(5)
    enable(port, rng, pick_geometry(rng, 64, odd))
    if ctx != 0:
        port.idle(3)

    def normal(**kw):
        port.start_segment(False)
        port.segment(**kw)

    def fill_pair():
        # the filled 64th line completes the segment and its start of line
        # opens the next one
        port.start_segment(True)
        port.segment(opener=SOS, fill_last=True, cfg_change=True)
        port.segment(opener=SOL, shorts=rng.randint(0, 2))

    def early_pair():
        # a segment cut by the next start of segment, at a line end or inside
        bpl = m.line_samples // 2
        port.start_segment(True)
        lines = rng.randint(1, 6)
        port.segment(lines=lines, partial=rng.choice([0, rng.randrange(1, bpl)] if bpl > 1 else [0]))
        port.segment(opener=SOS, shorts=rng.randint(0, 2))

    def timeout_seg():
        # at full rate a gap one cycle short of the timeout keeps the segment
        # open, and a gap of exactly the timeout closes it
        port.start_segment(False)
        bpl = m.line_samples // 2
        count = rng.randint(1, 10)
        data = port.segment_lines(count + 1)
        port.set_pace(0)
        for y in range(count):
            words = port.words(data[y])
            split = rng.randrange(len(words)) if y == 0 else len(words)
            port.send_words(words[:split], SOS if y == 0 else SOL)
            if y == 0:
                port.idle(TIMEOUT - 1)
            port.send_words(words[split:], 0 if split else SOS)
        if bpl > 1 and rng.random() < 0.7:
            port.send_line(data[count], SOL, cut=rng.randrange(1, bpl))
        port.idle(TIMEOUT)
        port.set_pace(port.pace)
        # the line in progress goes on without start of line: dropped
        port.beat(rng.getrandbits(32), 0)
        port.beat(rng.getrandbits(32), 0)
        port.last_len = 0

    def stale_stuck():
        # a column missing from a short line 0 must not match the word the
        # previous segment left in the stuck RAM
        port.sync()
        bands = m.bands
        band = rng.randrange(bands)
        cfg = random_cfg(rng, bands)
        cfg["stuck_band"] = band
        port.set_cfg(cfg)
        col = 0
        while col * bands + band < 2:
            col += 1
        index = col * bands + band
        value = port.value()
        first = port.segment_lines(SEG_LINES)
        first[0][index] = value
        first[1][index] = value ^ 0x0100
        for y in range(SEG_LINES):
            port.send_line(first[y], SOS if y == 0 else SOL)
        port.sync()
        second = port.segment_lines(SEG_LINES)
        for y in range(1, SEG_LINES):
            second[y][index] = value
        port.send_line(second[0], SOS, cut=1)
        for y in range(1, SEG_LINES):
            port.send_line(second[y], SOL)
        port.last_len = 0

    def one_beat_lines():
        # lines cut after their first beat bring the same stuck column back
        # on the next beat
        port.start_segment(True)
        bands = m.bands
        cfg = random_cfg(rng, bands)
        cfg["stuck_band"] = rng.randrange(min(2, bands))
        port.set_cfg(cfg)
        data = port.segment_lines(SEG_LINES)
        value = port.value()
        for vals in data:
            vals[cfg["stuck_band"]] = value
            if bands == 1:
                vals[1] = value ^ 0x0001
        cuts = set(range(5, 12)) | {y for y in range(SEG_LINES - 1) if rng.random() < 0.2}
        for y in range(SEG_LINES):
            words = port.words(data[y])
            user = SOS if y == 0 else SOL
            if y in cuts:
                # the one beat and the next start of line back to back
                port.set_pace(0)
                port.send_words(words[:1], user)
            elif y - 1 in cuts:
                port.send_words(words[:1], user)
                port.set_pace(port.pace)
                port.send_words(words[1:], 0)
            else:
                port.send_words(words, user)
        port.last_len = 0

    def drain_seg(state):
        port.start_segment(False)
        bpl = m.line_samples // 2
        port.segment(lines=rng.randint(1, 5), partial=rng.randrange(0, bpl))
        port.idle(20)
        port.set_state(state)
        port.idle(10)
        port.junk(rng.randint(5, 20))
        port.idle(10)
        port.set_state(RUNNING)
        port.idle(10)
        port.last_len = 0

    def noslot():
        port.start_segment(True)
        port.block(True)
        port.send_line([port.value() for _ in range(m.line_samples)], SOS)
        port.send_line([port.value() for _ in range(m.line_samples)], SOL)
        port.idle(5)
        port.check_last_num()
        port.block(False)
        port.idle(5)

    def stray():
        # start of line with no segment open opens one; beats without it are dropped
        port.beat(rng.getrandbits(32), 0)
        port.beat(rng.getrandbits(32), 0)

    def reenable():
        port.sync()
        port.idle(20)
        port.set_state(DISABLED)
        port.idle(5)
        port.junk(rng.randint(10, 30))
        port.idle(5)
        enable(port, rng, pick_geometry(rng, 64))
        port.idle(5)
        port.last_len = 0

    def overflow(first, second):
        # one port bursts into a stopped output until its FIFO overflows
        port.barrier(first)
        width, bands = pick_geometry(rng, 200)
        while width * bands // 2 < 48:
            width, bands = pick_geometry(rng, 200)
        port.sync()
        port.set_state(DISABLED)
        port.idle(5)
        enable(port, rng, (width, bands))
        port.idle(5)
        bpl = width * bands // 2
        count = -(-(DATA_LIMIT + 400) // bpl)
        data = port.segment_lines(count)
        port.hold(True)
        port.set_pace(0)
        m.begin_overflow()
        for y in range(count):
            port.send_line(data[y], SOS if y == 0 else SOL)
        m.end_overflow()
        port.idle(20)
        port.hold(False)
        port.set_pace(port.pace)
        port.sync()
        port.barrier(second)
        port.last_len = 0

    def zero_line_close():
        # saturated samples in first lines that never complete: segments close
        # with H = 0 back to back, by an early start of segment, the line timeout,
        # a drain and a halt, and each must report no saturated sample
        port.start_segment(True)
        cfg = random_cfg(rng, m.bands)
        cfg["sat_level"] = 0xF000
        port.set_cfg(cfg)
        bpl = m.line_samples // 2
        full_scale = [0xFFFF] * m.line_samples
        for i in range(2):
            port.send_line([0xFFF0 + i] * m.line_samples, SOS, cut=rng.randrange(1, bpl))
        port.idle(TIMEOUT)
        port.sync()
        for state in (DRAINING, HALTED):
            port.send_line(full_scale, SOS, cut=rng.randrange(1, bpl))
            port.idle(20)
            port.set_state(state)
            port.idle(10)
            port.set_state(RUNNING)
            port.idle(10)
        port.sync()
        port.segment(opener=SOS, lines=rng.randint(2, 4))
        port.idle(TIMEOUT)
        port.sync()
        # a start of line alone opens the segment after an H = 0 close
        port.send_line(full_scale, SOS, cut=rng.randrange(1, bpl))
        port.idle(TIMEOUT)
        port.sync()
        port.segment(opener=SOL, lines=rng.randint(2, 4))
        port.idle(TIMEOUT)
        port.sync()
        port.last_len = 0

    def no_slot_runs():
        # Segments whose first lines never complete, back to back, while
        # sched keeps every slot it gives out. The first two take the two
        # slots, the next two are dropped whole and take their numbers, and
        # the segment after the release is kept.
        bpl = m.line_samples // 2
        port.start_segment(True)
        port.keep_slots(True)
        for _ in range(4):
            vals = [port.value() for _ in range(m.line_samples)]
            port.send_line(vals, SOS, cut=rng.randrange(1, bpl) if bpl > 1 else None)
            # room for sched to take the open record
            port.idle(20)
        port.check_last_num()
        port.keep_slots(False)
        port.sync()
        port.segment(opener=SOS, lines=rng.randint(1, 3))
        port.idle(TIMEOUT)
        port.sync()
        port.last_len = 0

    def drop_after_enable():
        # the first segment after enable finds no slot and takes number 0
        port.sync()
        port.idle(20)
        port.set_state(DISABLED)
        port.idle(5)
        enable(port, rng, (m.width, m.bands))
        port.block(True)
        port.send_line([port.value() for _ in range(m.line_samples)], SOS)
        port.idle(5)
        port.check_last_num()
        port.block(False)
        port.idle(5)
        port.last_len = 0
        normal(opener=SOS, shorts=rng.randint(0, 2))

    def wait_others(first, second):
        port.barrier(first)
        port.barrier(second)

    def open_held(first, second):
        # sched takes no open record for a while: a second start of segment
        # takes the other slot, and a third finds none, since the offer still
        # names the slot of the first
        port.barrier(first)
        port.sync()
        port.hold_open(True)
        port.set_pace(0)
        data = port.segment_lines(2)
        port.send_line(data[0], SOS)
        port.send_line(data[1], SOL, cut=rng.randrange(0, m.line_samples // 2 + 1) or None)
        port.send_line(data[1], SOS)
        port.send_line(data[0], SOS)
        port.idle(10)
        port.hold_open(False)
        port.set_pace(port.pace)
        port.idle(20)
        port.sync()
        port.barrier(second)

    steps = []
    steps.append(lambda: normal(opener=SOS, shorts=rng.randint(0, 3), longs=rng.randint(0, 3)))
    steps.append(fill_pair)
    steps.append(lambda: normal(opener=SOL, shorts=1, burst=True))
    steps.append(stray)
    steps.append(early_pair)
    steps.append(timeout_seg)
    steps.append(lambda: drain_seg(DRAINING))
    steps.append(stale_stuck)
    steps.append(one_beat_lines)
    steps.append(noslot)
    steps.append(lambda: normal(opener=SOS, longs=2, burst=True))
    steps.append(lambda: drain_seg(HALTED))
    if ctx == 3:
        steps.append(reenable)
    steps.append(lambda: normal(opener=SOS, shorts=2, cfg_change=True))
    rng.shuffle(steps)
    # the first segment of port 0 starts in the first cycle after reset
    if ctx == 0:
        steps.insert(0, lambda: port.segment(opener=SOS, shorts=1))
    # the two scenarios that hold the other ports, in the same order everywhere
    overflow_port, held_port, overflow_first = barriers
    shared = [(overflow if ctx == overflow_port else wait_others),
              (open_held if ctx == held_port else wait_others)]
    if not overflow_first:
        shared.reverse()
    at = sorted(rng.sample(range(2, len(steps) + 1), 2))
    steps.insert(at[1], lambda: shared[1](3, 4))
    steps.insert(at[0], lambda: shared[0](1, 2))
    # drawn after the others, so the steps above keep their stimulus
    steps.append(zero_line_close)
    steps.append(no_slot_runs)
    steps.append(drop_after_enable)
    for step in steps:
        step()

    # BIL: lines go through the staging store; the same framing cases again,
    # with lines that stop inside a band row
    def bil_run():
        port.sync()
        port.idle(20)
        port.set_state(DISABLED)
        port.idle(5)
        odd_width = ctx % 2 == 1
        while True:
            width, bands = pick_geometry(rng, 200)
            if (width % 16 == 8) == odd_width:
                break
        enable(port, rng, (width, bands), bil=True)
        port.idle(5)
        normal(opener=SOS, shorts=rng.randint(1, 3), longs=rng.randint(0, 2))
        early_pair()
        normal(opener=SOL, shorts=1, burst=True)
        timeout_seg()
        drain_seg(DRAINING)
        normal(opener=SOS, shorts=2, cfg_change=True)
        port.sync()
        port.last_len = 0

    bil_run()
    port.idle(50)
    port.sync()
    port.check_last_num()


def plan_open_window(port, rng):
    # A start of segment one beat after the one before, while the open record
    # of that segment is still on its way to sched. Sched has the second slot
    # free, so the second segment is kept.
    m = port.model
    enable(port, rng, pick_geometry(rng, 64))
    port.idle(5)
    port.start_segment(True)
    port.segment(opener=SOS, lines=rng.randint(1, 3))
    port.idle(TIMEOUT)
    port.sync()
    for _ in range(3):
        port.set_pace(0)
        port.send_line([port.value() for _ in range(m.line_samples)], SOS, cut=1)
        port.segment(opener=SOS, lines=rng.randint(1, 3))
        port.set_pace(port.pace)
        port.idle(TIMEOUT)
        port.sync()
    port.idle(50)
    port.sync()


def plan_slot_freed(port, rng):
    # Only one slot is free when a segment opens, and sched frees the other
    # while that open is still on its way. A start of segment zero to two
    # clocks after the first finds the freed slot and is kept.
    m = port.model
    enable(port, rng, pick_geometry(rng, 64))
    port.idle(5)
    gaps = [0, 1, 2, 0, 1, 2]
    rng.shuffle(gaps)
    for gap in gaps:
        port.sync()
        port.keep_slots(True)
        port.segment(opener=SOS, lines=1)
        port.idle(TIMEOUT)
        port.retired()
        port.set_pace(0)
        port.send_line([port.value() for _ in range(m.line_samples)], SOS, cut=1)
        port.free_kept()
        if gap:
            port.idle(gap)
        port.segment(opener=SOS, lines=rng.randint(1, 3))
        port.set_pace(port.pace)
        port.idle(TIMEOUT)
        port.keep_slots(False)
    port.idle(50)
    port.sync()


def plan_timeout_write(port, rng, active):
    # LINE_TIMEOUT written while a segment is open applies to it at once: 0
    # keeps it open, a value below its quiet time closes it, and a value
    # raised above the quiet time lets it go on.
    m = port.model
    enable(port, rng, pick_geometry(rng, 64))
    port.idle(5)
    if not active:
        return
    bpl = m.line_samples // 2
    data = port.segment_lines(4)
    port.set_pace(0)
    port.send_line(data[0], SOS)
    port.send_line(data[1], SOL)
    port.idle(100)
    port.set_timeout(50)
    port.idle(60)
    port.sync()

    port.set_timeout(100000)
    port.send_line(data[2], SOS, cut=rng.randrange(1, bpl) if bpl > 1 else None)
    port.idle(300)
    port.set_timeout(100)
    port.idle(20)
    port.sync()

    port.set_timeout(300)
    port.send_line(data[2], SOS)
    port.idle(200)
    port.set_timeout(1000)
    port.idle(700)
    port.send_line(data[3], SOL)
    port.idle(1000)
    port.set_pace(port.pace)
    port.sync()
    port.set_timeout(TIMEOUT)
    port.idle(50)
    port.sync()


# BIL geometries at the rate the specification gives a port: one sample a clock
# for W a multiple of 16, W / (W + 8) for an odd multiple of 8
RATE_GEOMETRIES = [(16, 1, 3), (16, 4, 3), (24, 8, 2), (32, 8, 2), (8, 1, 3), (16, 13, 2),
                   (48, 3, 2), (24, 1, 3), (64, 4, 2), (128, 8, 2)]
# memory of the rate case: fixed latency and mem's quota of bursts in flight
RATE_LATENCY = 115
RATE_QUOTA = 12
# beats of a full-rate burst, below the input FIFO's 2,108
RATE_BURST_BEATS = 1900


def plan_bil_rate(port, rng):
    # One BIL port at the specified rate through several segments, with the
    # memory's round trip at 115 clocks: the staging store must keep up, so
    # no segment overruns. Then a burst at two samples a clock, which the FIFO
    # holds whatever the drain, times the staging store's own rate.
    m = port.model
    for width, bands, segments in RATE_GEOMETRIES:
        port.sync()
        port.idle(20)
        port.set_state(DISABLED)
        port.idle(5)
        enable(port, rng, (width, bands), bil=True)
        port.idle(5)
        rate = 1.0 if width % 16 == 0 else width / (width + 8)
        # beats every clocks: rate / 2 beats a clock
        beats, clocks = (1, 2) if width % 16 == 0 else (width, 2 * (width + 8))
        port.set_rate(beats, clocks)
        for _ in range(segments):
            port.segment(opener=SOS)
        port.sync()
        data = port.segment_lines(SEG_LINES)
        burst = min(SEG_LINES, RATE_BURST_BEATS // (m.line_samples // 2))
        port.measure_drain(f"W{width}_NB{bands}", burst * m.line_samples, rate)
        port.set_rate(1, 1)
        for y in range(SEG_LINES):
            if y == burst:
                port.set_rate(beats, clocks)
            port.send_line(data[y], SOS if y == 0 else SOL)
        port.set_rate(0, 0)
        port.idle(20)
    port.sync()
    port.last_len = 0


def write_port(out, port):
    m = port.model
    ctx = port.ctx
    write_lines(os.path.join(out, f"stim_{ctx}.txt"), port.cmds + ["END"])
    write_lines(os.path.join(out, f"out_{ctx}.txt"), m.out + ["END"])
    write_lines(os.path.join(out, f"open_{ctx}.txt"), m.opens + ["END"])
    write_lines(os.path.join(out, f"close_{ctx}.txt"), m.closes + ["END"])
    write_lines(os.path.join(out, f"err_{ctx}.txt"), m.errs + ["END"])
    write_lines(os.path.join(out, f"count_{ctx}.txt"),
                [f"K {m.segments} {m.overrun} {m.short_lines} {m.dropouts} {m.left_lines}",
                 "END"])


def write_lines(path, lines):
    with open(path, "w") as f:
        for line in lines:
            f.write(line + "\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    overflow_port = rng.randrange(NUM_CTX)
    held_port = rng.randrange(NUM_CTX)
    overflow_first = rng.random() < 0.5
    for ctx in range(NUM_CTX):
        port = Port(ctx, random.Random(rng.getrandbits(64)))
        plan_port(port, port.rng, ctx, (overflow_port, held_port, overflow_first))
        write_port(args.out, port)
    write_lines(os.path.join(args.out, "config.txt"), [f"T {TIMEOUT}", "END"])

    # cases run on their own, selected by +test=NAME
    window = os.path.join(args.out, "open_window")
    os.makedirs(window, exist_ok=True)
    window_rng = random.Random(args.seed + 1000)
    for ctx in range(NUM_CTX):
        port = Port(ctx, random.Random(window_rng.getrandbits(64)))
        plan_open_window(port, port.rng)
        write_port(window, port)
    write_lines(os.path.join(window, "config.txt"), [f"T {TIMEOUT}", "END"])

    freed = os.path.join(args.out, "slot_freed")
    os.makedirs(freed, exist_ok=True)
    freed_rng = random.Random(args.seed + 2000)
    for ctx in range(NUM_CTX):
        port = Port(ctx, random.Random(freed_rng.getrandbits(64)))
        plan_slot_freed(port, port.rng)
        write_port(freed, port)
    write_lines(os.path.join(freed, "config.txt"), [f"T {TIMEOUT}", "END"])

    timeout = os.path.join(args.out, "timeout_write")
    os.makedirs(timeout, exist_ok=True)
    timeout_rng = random.Random(args.seed + 3000)
    for ctx in range(NUM_CTX):
        port = Port(ctx, random.Random(timeout_rng.getrandbits(64)))
        plan_timeout_write(port, port.rng, ctx == 0)
        write_port(timeout, port)
    write_lines(os.path.join(timeout, "config.txt"), ["T 0", "END"])
    rate = os.path.join(args.out, "bil_rate")
    os.makedirs(rate, exist_ok=True)
    rate_rng = random.Random(args.seed + 4000)
    for ctx in range(NUM_CTX):
        port = Port(ctx, random.Random(rate_rng.getrandbits(64)))
        if ctx == 0:
            plan_bil_rate(port, port.rng)
        write_port(rate, port)
    write_lines(os.path.join(rate, "config.txt"),
                [f"T {TIMEOUT}", f"M {RATE_LATENCY} {RATE_QUOTA}", "END"])


if __name__ == "__main__":
    main()
