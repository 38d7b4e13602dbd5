#!/usr/bin/env python3
import argparse
import math
import shlex
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tt_gen  # noqa: E402

# RING GEOMETRY
# Sectors 0, 1 and 2 of a case are s-1, s and s+1. Neighbouring frames are turned by the full sector
# width, and every chamber ends at the radial line that bounds its sector.
SECTORS = 3
CENTRE = 1
SECTOR_PITCH = 2 * tt_gen.PHI_MAX
TRANSFORM_SHIFT = 14

# EXCHANGE LAYOUT
ADDR_XCHG_ENABLE = 0x1014
ADDR_XCHG_DEADLINE = 0x1018
ADDR_EDGE = 0x1060
ADDR_XFORM = 0x1200
LOWER = 0
UPPER = 1
INPUT_ENABLE = (0x1, 0x2)
OUTPUT_ENABLE = (0x4, 0x8)
EVNUM_MASK = (1 << 24) - 1
CONTROL_BIT = 1 << 12

# Close status of a lane, one bit each
CLOSE_PARITY = 1 << 0
CLOSE_FRAMING = 1 << 1
CLOSE_COUNT = 1 << 2
CLOSE_CAPACITY = 1 << 3
CLOSE_MISSING = 1 << 4
CLOSE_TIMEOUT = 1 << 5
CLOSE_NOT_PROCESSED = 1 << 6
CLOSE_DISABLED = 1 << 7
CLOSE_TRUNCATED = 1 << 8
CLOSE_DEADLINE = 1 << 9
CLOSE_MISMATCH = 1 << 10

# Exchange counters of a side
COUNTERS = 15
(RECEIVED, PARITY, FRAMING, COUNT, CAPACITY, STALE, NEWER, UNAWAITED, MISSING, TIMEOUTS, SATURATIONS,
 SENT, LEFT_TRUNCATED, LEFT_DEADLINE, MISMATCHES) = range(COUNTERS)
RECEIVE_COUNTERS = list(range(SENT)) + [MISMATCHES]

# Sender schedule, inside the forwarding bound
HEADER_DELAY = 2
BEAT_DELAY = 5

FIRST_PRETRIGGER = 100
GENERATOR = "dv/gen/tt_ring.py"

# Outer neighbours, below sector 0 and above the last sector, sending on the side that faces the ring
OUTER = {-1: UPPER, SECTORS: LOWER}

# Scheduled commit, the same settings in every sector
COMMIT_TILT_LAYER = 1
COMMIT_TILT_STEP = 3


EDGE_SEGS = {4: 12, 5: 9, 6: 7, 7: 5, 8: 4}  # doc/interface.rst, section "Edge capacity"


def edge_segs(layers):
    return EDGE_SEGS[layers]


def forward_bound(layers):
    return 5 + edge_segs(layers)


def queue_bound(layers, buffer_events):
    """D_MAX, which holds the data of one earlier processed event still waiting on the lane."""
    return forward_bound(layers) + 2 * (2 * buffer_events) + edge_segs(layers)


def boundary_y(geometry, layer):
    """y in steps where the chamber of a layer meets the sector boundary."""
    return geometry.x[layer] * math.tan(tt_gen.PHI_MAX) / tt_gen.Y_STEP


# BEATS
def header_word(evnum):
    return (evnum >> 12 & 0xFFF) << 13 | CONTROL_BIT | (evnum & 0xFFF)


def marker_word(count, not_processed=0, disabled=0, truncated=0, deadline=0, cfg_id=0):
    return (1 << 31 | not_processed << 30 | disabled << 29 | truncated << 28 | deadline << 27 | (cfg_id & 0xFF) << 13
            | CONTROL_BIT | count)


def beat_parity(word, half):
    return (bin(word).count("1") + half + 1) & 1


@dataclass
class Beat:
    cycle: int
    word: int
    half: int = 0
    parity: int = -1
    source: object = None  # port word of a data beat

    def __post_init__(self):
        if self.parity < 0:
            self.parity = beat_parity(self.word, self.half)

    @property
    def kind(self):
        if not self.word & CONTROL_BIT:
            return "d"
        return "m" if self.word >> 31 else "h"


# SETTINGS
@dataclass
class Settings:
    cfg_id: int
    enable: int
    deadline: int
    bands: list  # per layer (EDGE_LO, EDGE_HI)
    transform: list  # per side and layer (A, B, K, C)

    def writes(self):
        items = [(ADDR_XCHG_ENABLE, self.enable), (ADDR_XCHG_DEADLINE, self.deadline)]
        for layer, (low, high) in enumerate(self.bands):
            items.append((ADDR_EDGE + 4 * layer, tt_gen.field_bits(low, 14) | tt_gen.field_bits(high, 14) << 16))
        for side in (LOWER, UPPER):
            for layer, (a, b, k, c) in enumerate(self.transform[side]):
                base = ADDR_XFORM + 64 * side + 8 * layer
                items.append((base, tt_gen.field_bits(a, 14) | tt_gen.field_bits(c, 8) << 16))
                items.append((base + 4, tt_gen.field_bits(b, 16) | k << 16))
        return items


def radial_move(geometry, layer, y, turn):
    """y in steps on the plane of a layer after turning the frame by turn sectors, along the radius."""
    x = geometry.x[layer]
    return x * math.tan(math.atan(y * tt_gen.Y_STEP / x) + turn * SECTOR_PITCH) / tt_gen.Y_STEP


def transform_coefficients(geometry, band):
    """Least-squares line over the band of the neighbour, for imports from the upper and lower side."""
    transform = [[], []]
    for layer in range(geometry.layers):
        edge = boundary_y(geometry, layer)
        for side, turn, low, high in ((UPPER, +1, -edge, -edge + band), (LOWER, -1, edge - band, edge)):
            y = np.linspace(low, high, 64)
            moved = np.array([radial_move(geometry, layer, value, turn) for value in y])
            slope, offset = np.polyfit(y, moved, 1)
            x = geometry.x[layer]
            angle = math.atan(0.5 * (low + high) * tt_gen.Y_STEP / x)
            shift = tt_gen.CHAMBER_DX * (math.tan(angle + turn * SECTOR_PITCH) - math.tan(angle))
            entry = (round(offset), round(slope * 2**TRANSFORM_SHIFT), TRANSFORM_SHIFT,
                     round(shift / tt_gen.DEFL_STEP))
            assert -8192 <= entry[0] < 8192 and -32768 <= entry[1] < 32768 and -128 <= entry[3] < 128, entry
            transform[side].append(entry)
    return transform


def ring_settings(geometry, options, sector):
    bands = []
    for layer in range(geometry.layers):
        edge = round(boundary_y(geometry, layer))
        bands.append((-edge + options.band, edge - options.band))
    enable = 0xF
    if sector == 0 and not options.outer:
        enable &= ~INPUT_ENABLE[LOWER]
    if sector == SECTORS - 1 and not options.outer:
        enable &= ~(INPUT_ENABLE[UPPER] | OUTPUT_ENABLE[UPPER])
    return Settings(options.cfg_id, enable, options.deadline, bands, transform_coefficients(geometry, options.band))


def committed_settings(settings, options):
    """Settings after the scheduled commit: a new CFG_ID and bands narrower on both sides."""
    bands = [(low - options.commit_band, high + options.commit_band) for low, high in settings.bands]
    return Settings(options.cfg_id + 1, settings.enable, settings.deadline, bands, settings.transform)


def commit_writes(geometry, tables, options, settings):
    """Writes of the scheduled commit, which every sector and both outer neighbours take."""
    writes = [(tt_gen.ADDR_CFG_ID, settings.cfg_id)]
    for layer, (low, high) in enumerate(settings.bands):
        writes.append((ADDR_EDGE + 4 * layer, tt_gen.field_bits(low, 14) | tt_gen.field_bits(high, 14) << 16))
    for row in range(tt_gen.PADROWS):
        tilt = tables.tilt[COMMIT_TILT_LAYER][row] + COMMIT_TILT_STEP
        writes.append((tt_gen.ADDR_TILT + 64 * COMMIT_TILT_LAYER + 4 * row, tt_gen.field_bits(tilt, 16)))
    return writes


def ring_sectors(options):
    """Sectors of an event, the outer neighbours after the ring."""
    return list(range(SECTORS)) + (list(OUTER) if options.outer else [])


def transform(word, side, coefficients):
    """Restored word, y', defl' and whether either result saturated."""
    a, b, k, c = coefficients
    restored = word & ~CONTROL_BIT | side << 12
    y = tt_gen.signed_bits(restored, 13)
    defl = tt_gen.signed_bits(word >> 13, 7)
    y_moved = a + ((b * y) >> k)
    defl_moved = defl + c
    saturated = tt_gen.sat(y_moved, 14) != y_moved or tt_gen.sat(defl_moved, 8) != defl_moved
    return restored, tt_gen.sat(y_moved, 14), tt_gen.sat(defl_moved, 8), saturated


# SENDER
@dataclass
class PortWord:
    link: int
    index: int
    cycle: int
    word: int
    track: int = -1
    parity: int = -1

    def __post_init__(self):
        if self.parity < 0:
            self.parity = tt_gen.parity_bit(self.word)

    @property
    def good(self):
        return (bin(self.word).count("1") + self.parity) % 2 == 1

    @property
    def layer(self):
        return self.link // 2

    @property
    def half(self):
        return self.link % 2


def edge_side(settings, word):
    return edge_side_of(settings, word.layer, tt_gen.signed_bits(word.word, 13))


@dataclass
class Sent:
    lanes: list  # per layer, beats of the exchange event
    cut: list  # (port word, "t" or "d")
    forwarded: list  # port words, in lane order
    closed_at_deadline: int = 0


def send(settings, layers, segs_per_link, side, evnum, processed, pretrigger, words, close_cycle):
    """Exchange event of every lane of one output side, with the edge words that it leaves out."""
    limit = edge_segs(layers)
    enabled = bool(settings.enable & OUTPUT_ENABLE[side])
    forwarded = [[] for _ in range(layers)]
    cut = []
    if processed and enabled:
        deadline = pretrigger + settings.deadline
        for word in sorted(words, key=lambda item: (item.cycle, item.half)):
            if edge_side(settings, word) != side or not word.good or word.index >= segs_per_link:
                continue
            if word.cycle >= deadline:
                cut.append((word, "d"))
            elif len(forwarded[word.layer]) >= limit:
                cut.append((word, "t"))
            else:
                forwarded[word.layer].append(word)

    # A link whose marker is at its port in the deadline cycle has closed by then
    closed_at_deadline = int(processed and enabled and close_cycle > pretrigger + settings.deadline)
    lanes = []
    for layer in range(layers):
        beats = [Beat(pretrigger + HEADER_DELAY, header_word(evnum))]
        for word in forwarded[layer]:
            cycle = max(word.cycle + BEAT_DELAY, beats[-1].cycle + 1)
            beats.append(Beat(cycle, word.word & ~CONTROL_BIT, word.half, source=word))
        if processed and enabled:
            reasons = {reason for word, reason in cut if word.layer == layer}
            end = min(close_cycle, pretrigger + settings.deadline) + BEAT_DELAY
            marker = marker_word(len(forwarded[layer]), 0, 0, int("t" in reasons), closed_at_deadline,
                                 settings.cfg_id)
        else:
            end = beats[-1].cycle + 1
            marker = marker_word(0, int(not processed), int(not enabled), cfg_id=settings.cfg_id)
        beats.append(Beat(max(end, beats[-1].cycle + 1), marker))
        lanes.append(beats)
    return Sent(lanes, cut, [word for lane in forwarded for word in lane], closed_at_deadline)


# RECEIVER
@dataclass
class Awaited:
    evnum: int
    pretrigger: int
    timeout: int
    cfg_id: int = 0


@dataclass
class Close:
    evnum: int
    cycle: int
    status: int


@dataclass
class Import:
    evnum: int
    index: int
    word: int
    half: int
    y: int
    defl: int
    saturated: bool
    source: object = None


class Lane:
    """One receiver lane, fed beat by beat in cycle order."""

    def __init__(self, side, limit, coefficients, awaited):
        self.side = side
        self.limit = limit
        self.coefficients = coefficients
        self.pending = list(awaited)
        self.awaited = None
        self.open = None  # "match" or "drop"
        self.numbered = 0
        self.errors = 0
        self.counters = [0] * COUNTERS
        self.closes = []
        self.imports = []

    def close(self, cycle, status):
        self.closes.append(Close(self.awaited.evnum, cycle, status))
        self.awaited = None

    def advance(self, cycle):
        """Timeouts before this cycle and pretriggers up to it, in the order in which they fall."""
        while True:
            if self.awaited is not None:
                if self.awaited.timeout < cycle:
                    self.expire(self.awaited.timeout)
                    continue
                return
            if self.pending and self.pending[0].pretrigger <= cycle:
                self.awaited = self.pending.pop(0)
                continue
            return

    def expire(self, cycle):
        status = CLOSE_TIMEOUT
        if self.open == "match":
            status |= self.errors
            self.open = "drop"
        self.counters[TIMEOUTS] += 1
        self.close(cycle, status)

    def receive(self, beat):
        # A beat in the timeout cycle is handled first, and the timeout closes the event after it
        # when the event is still open
        self.advance(beat.cycle)
        self.take(beat)
        if self.awaited is not None and self.awaited.timeout == beat.cycle:
            self.expire(beat.cycle)

    def error_close(self, cycle, status):
        """First parity error or stray beat outside a dropped exchange event."""
        if self.awaited is None:
            return
        if self.open == "match":
            status |= self.errors
        self.close(cycle, status)

    def take(self, beat):
        word = beat.word
        self.counters[RECEIVED] += 1
        bad = (bin(word).count("1") + beat.half + beat.parity) % 2 == 0
        if bad:
            self.counters[PARITY] += 1
        parity = CLOSE_PARITY if bad else 0

        if beat.kind == "h":
            self.header(beat, word, bad)
        elif beat.kind == "m":
            if self.open is None:
                self.counters[FRAMING] += 1
                self.error_close(beat.cycle, CLOSE_FRAMING | parity)
            elif self.open == "match":
                status = self.errors | parity
                if not bad:
                    if (word & 0xFF) != self.numbered:
                        self.counters[COUNT] += 1
                        status |= CLOSE_COUNT
                    for bit, flag in ((30, CLOSE_NOT_PROCESSED), (29, CLOSE_DISABLED), (28, CLOSE_TRUNCATED),
                                      (27, CLOSE_DEADLINE)):
                        if word >> bit & 1:
                            status |= flag
                    if (word >> 13 & 0xFF) != self.awaited.cfg_id & 0xFF:
                        self.counters[MISMATCHES] += 1
                        status |= CLOSE_MISMATCH
                self.close(beat.cycle, status)
            self.open = None
        elif self.open is None:
            self.counters[FRAMING] += 1
            self.error_close(beat.cycle, CLOSE_FRAMING | parity)
        elif self.open == "match":
            index = self.numbered
            self.numbered += 1
            if index >= self.limit:
                self.counters[CAPACITY] += 1
                self.errors |= CLOSE_CAPACITY
            if bad:
                self.error_close(beat.cycle, CLOSE_PARITY)
                self.open = "drop"
            elif index < self.limit:
                restored, y, defl, saturated = transform(word, self.side, self.coefficients)
                self.counters[SATURATIONS] += int(saturated)
                self.imports.append(Import(self.awaited.evnum, index, restored, beat.half, y, defl, saturated,
                                           beat.source))

    def header(self, beat, word, bad):
        if self.open is not None:
            self.counters[FRAMING] += 1
            if self.open == "match":
                self.error_close(beat.cycle, CLOSE_FRAMING)
        self.open = "drop"
        if bad:
            self.error_close(beat.cycle, CLOSE_PARITY)
            return
        if self.awaited is None:
            self.counters[UNAWAITED] += 1
            return
        number = (word >> 13 & 0xFFF) << 12 | (word & 0xFFF)
        distance = (number - self.awaited.evnum) & EVNUM_MASK
        if distance == 0:
            self.open = "match"
            self.numbered = 0
            self.errors = 0
        elif distance < 1 << 23:
            self.counters[NEWER] += 1
            self.counters[MISSING] += 1
            self.close(beat.cycle, CLOSE_MISSING)
        else:
            self.counters[STALE] += 1

    def finish(self):
        self.advance(1 << 62)


def input_status(closes):
    bits = 0
    for close in closes:
        status = close.status
        if status & (CLOSE_PARITY | CLOSE_FRAMING | CLOSE_COUNT | CLOSE_CAPACITY):
            bits |= 1 << 0
        if status & CLOSE_MISSING:
            bits |= 1 << 1
        if status & CLOSE_TIMEOUT:
            bits |= 1 << 2
        if status & (CLOSE_NOT_PROCESSED | CLOSE_DISABLED | CLOSE_MISMATCH):
            bits |= 1 << 3
        if status & (CLOSE_TRUNCATED | CLOSE_DEADLINE):
            bits |= 1 << 4
    return bits


def keeps(sources):
    """Ownership rule for a survivor with one source (0 to 3) per hit layer."""
    local = sum(1 for source in sources if source < 2)
    imported = [source for source in sources if source >= 2]
    if not imported:
        return True
    return local > len(imported) or (local == len(imported) and all(source == 3 for source in imported))


# EVENTS
@dataclass
class SectorEvent:
    processed: bool
    words: list = field(default_factory=list)  # port words, markers left out
    markers: dict = field(default_factory=dict)  # link: cycle of the end-of-event marker
    sent: list = field(default_factory=list)  # per side
    imports: list = field(default_factory=lambda: [[], []])  # per side
    closes: list = field(default_factory=lambda: [[], []])
    status: list = field(default_factory=lambda: [0, 0])
    xchg_error: int = 0
    ceded: int = 0


@dataclass
class RingEvent:
    evnum: int
    pretrigger: int
    sectors: list
    tracks: list  # (track, hits as (sector, link, index))
    settings: dict  # by sector, outer neighbours included
    outer: dict = field(default_factory=dict)  # sector: SectorEvent of an outer neighbour
    owners: dict = field(default_factory=dict)  # tid: sectors that keep it
    guaranteed: dict = field(default_factory=dict)

    def sector(self, number):
        return self.sectors[number] if 0 <= number < SECTORS else self.outer[number]


def frame_track(track, sector):
    return tt_gen.Track(track.tid, track.charge, track.pt, track.phi0 - (sector - CENTRE) * SECTOR_PITCH,
                        track.z0, track.eta, track.electron)


def hit_sector(geometry, track, layer, sectors):
    for sector in sectors:
        point = tt_gen.crossing(frame_track(track, sector), geometry.x[layer])
        if point is not None and abs(point[0]) <= boundary_y(geometry, layer) * tt_gen.Y_STEP:
            return sector
    return None


def crossing_track(rng, geometry, tid, options, side, sector=CENTRE):
    """Track that meets the lower or upper boundary of a sector between two layers."""
    track = tt_gen.random_track(rng, tid, options)
    radius = track.pt / (tt_gen.PT_CONSTANT * tt_gen.FIELD_T)
    first, last = geometry.x[0], geometry.x[-1]
    chord = rng.uniform(first + 0.5 * tt_gen.X_PITCH, last - 0.5 * tt_gen.X_PITCH) / math.cos(tt_gen.PHI_MAX)
    boundary = (1 if side == UPPER else -1) * tt_gen.PHI_MAX + (sector - CENTRE) * SECTOR_PITCH
    track.phi0 = boundary + track.charge * math.asin(min(1.0, chord / (2 * radius)))
    return track


def band_noise(rng, geometry, options, settings, layer, side):
    """Noise segment inside one edge band of a layer."""
    while True:
        segment = sector_noise(rng, geometry, layer, side, options)
        if edge_side_of(settings, layer, segment.y) == side:
            return segment


def sector_noise(rng, geometry, layer, half, options):
    edge = boundary_y(geometry, layer)
    while True:
        segment = tt_gen.noise_segment(rng, geometry, layer, half, options)
        if abs(segment.y) <= edge:
            return segment


def edge_side_of(settings, layer, y):
    low, high = settings.bands[layer]
    if y < 0 and y <= low:
        return LOWER
    if y >= 0 and y >= high:
        return UPPER
    return None


def link_cycles(rng, count, start):
    cycles = []
    cycle = start
    for number in range(count):
        if number:
            cycle += 1 + int(rng.integers(0, 3))
        cycles.append(cycle)
    return cycles, cycle + 1 + int(rng.integers(0, 3))


@dataclass
class Crossed:
    """Band word sent on the link of the other half-chamber, in the cycle of an edge word of the
    partner link, so that both links of the layer offer an edge word of one side in one cycle."""
    segment: object
    position: int  # edge word of the partner link whose cycle it takes

    @property
    def side(self):
        return LOWER if self.segment.y < 0 else UPPER

    @property
    def link(self):
        return 2 * self.segment.layer + self.side

    @property
    def target(self):
        return 2 * self.segment.layer + 1 - self.side


def make_sector_links(rng, options, settings, segments, crossed, pretrigger, late_link, overfill, marker_at):
    words = {}
    markers = {}
    for link, items in enumerate(segments):
        items.sort(key=lambda segment: (segment.padrow, segment.y, segment.defl, segment.pid, segment.track))
        items.extend(overfill.get(link, []))
        if link == late_link:
            # Band words come last, and the first of them is in the deadline cycle
            inside = [segment for segment in items if edge_side_of(settings, link // 2, segment.y) is None]
            band = [segment for segment in items if edge_side_of(settings, link // 2, segment.y) is not None]
            items[:] = inside + band
            start = pretrigger + settings.deadline - 2 * len(inside)
            cycles = [start + 2 * number for number in range(len(items))]
            end = start + 2 * len(items)
        else:
            cycles, end = link_cycles(rng, len(items), pretrigger + 3 + int(rng.integers(0, 10)))
        words[link] = [PortWord(link, 0, cycle, segment.word(), segment.track,
                                tt_gen.parity_bit(segment.word()) ^ getattr(segment, "bad_parity", 0))
                       for segment, cycle in zip(items, cycles)]
        markers[link] = end

    for item in crossed:
        if item.target in overfill:
            continue
        partner = [word for word in words[item.link] if edge_side(settings, word) == item.side]
        if partner:
            cycle = partner[min(item.position, len(partner) - 1)].cycle
        else:
            cycle = pretrigger + 3 + int(rng.integers(0, 40))
        target = words[item.target]
        later = [word for word in target if word.cycle >= cycle]
        if any(word.cycle == cycle for word in later):
            for word in later:
                word.cycle += 1
            markers[item.target] += 1
        target.append(PortWord(item.target, 0, cycle, item.segment.word(), item.segment.track))
        target.sort(key=lambda word: word.cycle)
        markers[item.target] = max(markers[item.target], target[-1].cycle + 1)

    for link, cycle in marker_at.items():
        assert all(word.cycle < cycle for word in words[link]), f"link {link} has a word after its marker"
        markers[link] = cycle

    ordered = []
    for link in range(len(segments)):
        assert len(words[link]) <= options.segs_per_link + len(overfill.get(link, [])), f"link {link} is full"
        for index, word in enumerate(words[link]):
            word.index = index
            ordered.append(word)
    return ordered, markers


def thin_inner(rng, options, settings, segments, crossed):
    """Drops noise words between the bands, and band noise only when that is not enough, until every
    link holds at most SEGS_PER_LINK words with the crossed band words that it takes."""
    dropped = [0, 0]
    for link, items in enumerate(segments):
        room = options.segs_per_link - sum(1 for item in crossed if item.target == link)
        for band in (False, True):
            while len(items) > room:
                noise = [n for n, segment in enumerate(items) if segment.track < 0
                         and (edge_side_of(settings, link // 2, segment.y) is not None) == band]
                if not noise:
                    break
                items.pop(noise[int(rng.integers(0, len(noise)))])
                dropped[band] += 1
    return dropped


def make_event(rng, geometry, options, settings, number, evnum, next_tid):
    pretrigger = FIRST_PRETRIGGER + number * options.spacing
    limit = edge_segs(geometry.layers)
    everywhere = ring_sectors(options)

    # Tracks around every sector and across both boundaries of the centre, then around the outer
    # neighbours and across the outer boundaries
    tracks = []
    for sector in range(SECTORS):
        for _ in range(options.tracks):
            track = tt_gen.random_track(rng, next_tid, options)
            track.phi0 += (sector - CENTRE) * SECTOR_PITCH
            tracks.append(track)
            next_tid += 1
    for side in (LOWER, UPPER):
        for _ in range(options.crossing):
            tracks.append(crossing_track(rng, geometry, next_tid, options, side))
            next_tid += 1
    if options.outer:
        for sector, facing in OUTER.items():
            for _ in range(options.tracks):
                track = tt_gen.random_track(rng, next_tid, options)
                track.phi0 += (sector - CENTRE) * SECTOR_PITCH
                tracks.append(track)
                next_tid += 1
            for _ in range(options.crossing):
                tracks.append(crossing_track(rng, geometry, next_tid, options, facing, sector))
                next_tid += 1

    segments = {sector: [[] for _ in range(2 * geometry.layers)] for sector in everywhere}
    for track in tracks:
        for layer in range(geometry.layers):
            sector = hit_sector(geometry, track, layer, everywhere)
            if sector is None:
                continue
            segment = tt_gen.measure(geometry, frame_track(track, sector), layer, rng, options)
            if segment is not None:
                segments[sector][segment.link].append(segment)

    # Noise inside each chamber, crossed band words and the planned cases
    crossed = {sector: [] for sector in everywhere}
    late_links = {sector: None for sector in everywhere}
    marker_at = {sector: {} for sector in everywhere}
    overfill = {sector: {} for sector in everywhere}
    thinned = [0, 0]
    for sector in everywhere:
        for _ in range(options.noise):
            layer = int(rng.integers(0, geometry.layers))
            segment = sector_noise(rng, geometry, layer, int(rng.integers(0, 2)), options)
            segments[sector][segment.link].append(segment)
        for _ in range(options.crossed_noise):
            layer = int(rng.integers(0, geometry.layers))
            segment = band_noise(rng, geometry, options, settings[sector], layer, int(rng.integers(0, 2)))
            crossed[sector].append(Crossed(segment, int(rng.integers(0, limit))))
        if options.thin_inner:
            dropped = thin_inner(rng, options, settings[sector], segments[sector], crossed[sector])
            thinned = [thinned[n] + dropped[n] for n in (0, 1)]

    if number == options.dense_event:
        layer = options.dense_layer
        # A link of the small builds holds fewer words than EDGE_SEGS + 2 beside its tracks and noise
        room = options.segs_per_link - len(segments[CENTRE][2 * layer + 1])
        for _ in range(min(limit + 2, room)):
            segments[CENTRE][2 * layer + 1].append(band_noise(rng, geometry, options, settings[CENTRE], layer, UPPER))
        # The crossed word takes the last place, so its partner in the same cycle is truncated
        segment = band_noise(rng, geometry, options, settings[CENTRE], layer, UPPER)
        crossed[CENTRE].append(Crossed(segment, limit - 1))
    if number == options.limit_event:
        # Words on each band limit and one step inside it, and a band word with bad parity, in every sector
        for sector in range(SECTORS):
            low, high = settings[sector].bands[options.limit_layer]
            for y in (low, low + 1, high, high - 1):
                segment = sector_noise(rng, geometry, options.limit_layer, int(y >= 0), options)
                segment.y = y
                segments[sector][segment.link].append(segment)
            segment = band_noise(rng, geometry, options, settings[sector], options.limit_layer, UPPER)
            segment.bad_parity = 1
            segments[sector][segment.link].append(segment)

        # The upper link of the limit layer in the centre runs two band words past its capacity
        link = 2 * options.limit_layer + 1
        while len(segments[CENTRE][link]) < options.segs_per_link:
            segments[CENTRE][link].append(sector_noise(rng, geometry, options.limit_layer, 1, options))
        overfill[CENTRE][link] = [band_noise(rng, geometry, options, settings[CENTRE], options.limit_layer, UPPER)
                                  for _ in range(2)]
    if number == options.late_event:
        layer = options.late_layer
        late_links[CENTRE] = 2 * layer
        for _ in range(3):
            segments[CENTRE][2 * layer].append(band_noise(rng, geometry, options, settings[CENTRE], layer, LOWER))

    if number == options.open_event:
        # One link stays open past the deadline with no word after it
        marker_at[CENTRE][2 * options.late_layer + 1] = pretrigger + settings[CENTRE].deadline + 30
    if number == options.closing_event:
        # The last link marker is at its port in the deadline cycle
        marker_at[CENTRE][2 * options.late_layer + 1] = pretrigger + settings[CENTRE].deadline

    made = {}
    for sector in everywhere:
        processed = not (number == options.busy_event and sector == 0)
        words, markers = make_sector_links(rng, options, settings[sector], segments[sector], crossed[sector],
                                           pretrigger, late_links[sector], overfill[sector], marker_at[sector])
        made[sector] = SectorEvent(processed, words, markers)

    # Tracks seen by the ring only, with their hits in the outer neighbours
    hits = []
    for track in tracks:
        found = [(sector, word.link, word.index) for sector in everywhere for word in made[sector].words
                 if word.track == track.tid]
        layers = [link // 2 for _, link, _ in found]
        assert len(layers) == len(set(layers)), f"track {track.tid} has two hits on a layer"
        if any(0 <= sector < SECTORS for sector, _, _ in found):
            hits.append((track, found))
    event = RingEvent(evnum, pretrigger, [made[sector] for sector in range(SECTORS)], hits, settings,
                      {sector: made[sector] for sector in everywhere if not 0 <= sector < SECTORS})
    return event, next_tid, thinned


# RING RUN
def run_exchange(geometry, options, events):
    """Sends every event on both sides of every sector, and receives it at the neighbours."""
    layers = geometry.layers
    limit = edge_segs(layers)
    d_max = queue_bound(layers, options.buffer_events)
    counters = [[[0] * COUNTERS for _ in (LOWER, UPPER)] for _ in range(SECTORS)]

    for event in events:
        for sector, item in enumerate(event.sectors):
            close_cycle = max(item.markers.values())
            item.sent = [send(event.settings[sector], layers, options.segs_per_link, side, event.evnum,
                              item.processed, event.pretrigger, item.words, close_cycle) for side in (LOWER, UPPER)]
            for side in (LOWER, UPPER):
                sent = item.sent[side]
                counters[sector][side][SENT] += len(sent.forwarded)
                counters[sector][side][LEFT_TRUNCATED] += sum(1 for _, reason in sent.cut if reason == "t")
                counters[sector][side][LEFT_DEADLINE] += sum(1 for _, reason in sent.cut if reason == "d")

        # An outer neighbour sends only on the side that faces the ring
        for sector, facing in OUTER.items():
            if sector in event.outer:
                item = event.outer[sector]
                item.sent = [None, None]
                item.sent[facing] = send(event.settings[sector], layers, options.segs_per_link, facing,
                                         event.evnum, item.processed, event.pretrigger, item.words,
                                         max(item.markers.values()))

    # Every lane is wired port to port and takes the whole run in cycle order
    by_event = {event.evnum: event for event in events}
    for sector in range(SECTORS):
        for side, neighbour, their_side in ((LOWER, sector - 1, UPPER), (UPPER, sector + 1, LOWER)):
            if not 0 <= neighbour < SECTORS and neighbour not in events[0].outer:
                continue
            enabled = events[0].settings[sector].enable & INPUT_ENABLE[side]
            for layer in range(layers):
                awaited = [Awaited(event.evnum, event.pretrigger,
                                   event.pretrigger + event.settings[sector].deadline + d_max,
                                   event.settings[sector].cfg_id)
                           for event in events if enabled and event.sectors[sector].processed]
                lane = Lane(side, limit, events[0].settings[sector].transform[side][layer], awaited)
                for event in events:
                    for beat in event.sector(neighbour).sent[their_side].lanes[layer]:
                        lane.receive(beat)
                lane.finish()
                for index in RECEIVE_COUNTERS:
                    counters[sector][side][index] += lane.counters[index]
                for close in lane.closes:
                    by_event[close.evnum].sectors[sector].closes[side].append((layer, close))
                for item in lane.imports:
                    by_event[item.evnum].sectors[sector].imports[side].append((layer, item))

    for event in events:
        event_outputs(event)
        ownership(event)
    return counters


def event_outputs(event):
    settings = event.settings
    for sector, item in enumerate(event.sectors):
        item.status = [0, 0]
        if not item.processed:
            continue
        for side in (LOWER, UPPER):
            bits = 0
            if settings[sector].enable & INPUT_ENABLE[side]:
                bits |= input_status([close for _, close in item.closes[side]])
            if settings[sector].enable & OUTPUT_ENABLE[side]:
                cut = item.sent[side].cut
                bits |= (1 << 5) * any(reason == "t" for _, reason in cut)
                bits |= (1 << 6) * item.sent[side].closed_at_deadline
            item.status[side] = bits
        item.xchg_error = int(bool(item.status[LOWER] | item.status[UPPER]))


def ownership(event):
    for track, hits in event.tracks:
        keepers = []
        for sector, item in enumerate(event.sectors):
            if not item.processed:
                continue
            withheld = {(word.link, word.index) for side in (LOWER, UPPER) for word, _ in item.sent[side].cut}
            imported = {}
            for side, neighbour in ((LOWER, sector - 1), (UPPER, sector + 1)):
                for _, entry in item.imports[side]:
                    imported[(neighbour, entry.source.link, entry.source.index)] = 2 + side
            sources = []
            for where, link, index in hits:
                if where == sector:
                    if (link, index) not in withheld:
                        sources.append(link % 2)
                elif (where, link, index) in imported:
                    sources.append(imported[(where, link, index)])
            if len(sources) < 4:
                continue
            if keeps(sources):
                keepers.append(sector)
            else:
                item.ceded += 1
        event.owners[track.tid] = keepers
        event.guaranteed[track.tid] = exactly_once_holds(event, hits)


def exactly_once_holds(event, hits):
    """The conditions of exactly-once reporting that the truth can show, which the outer neighbours
    never meet because they report nothing."""
    settings = event.settings
    sectors = sorted({sector for sector, _, _ in hits})
    if not all(0 <= sector < SECTORS for sector in sectors):
        return False
    for sector in sectors:
        if not event.sectors[sector].processed:
            return False
    if len(sectors) == 1:
        return True
    if len(sectors) != 2 or sectors[1] != sectors[0] + 1:
        return False
    low, high = sectors
    if event.sectors[low].xchg_error or event.sectors[high].xchg_error:
        return False
    for sector, link, index in hits:
        word = next(item for item in event.sectors[sector].words if item.link == link and item.index == index)
        side = edge_side(settings[sector], word)
        if side != (UPPER if sector == low else LOWER):
            return False
    return True


# RECEIVER LANE CASES
class LaneCase:
    """Beats of one receiver lane with the events it awaits, written by hand around the rules."""

    def __init__(self, rng, name, side, layer, deadline, coefficients):
        self.rng = rng
        self.name = name
        self.side = side
        self.layer = layer
        self.deadline = deadline
        self.coefficients = coefficients
        self.awaited = []
        self.beats = []
        self.lane = None

    def await_event(self, evnum, pretrigger):
        self.awaited.append((evnum, pretrigger))

    def header(self, cycle, evnum, bad=False, flip=False):
        self.beats.append(Beat(cycle, header_word(evnum & EVNUM_MASK)))
        self.spoil(bad, flip)

    def spoil(self, bad, flip):
        """A wrong parity bit, or bit 12 flipped under the parity of the word as sent."""
        if bad:
            self.beats[-1].parity ^= 1
        if flip:
            self.beats[-1].word ^= CONTROL_BIT

    def data(self, cycle, count, bad=(), words=None):
        for number in range(count):
            word = words[number] if words else self.payload()
            self.beats.append(Beat(cycle + number, word, int(self.rng.integers(0, 2))))
            if number in bad:
                self.beats[-1].parity ^= 1
        return cycle + count

    def payload(self):
        """Data beat whose deflection stays clear of saturation under the band transforms."""
        pid, padrow, y = (int(value) for value in self.rng.integers(0, (256, 16, 4096)))
        defl = int(self.rng.integers(-40, 41))
        return pid << 24 | padrow << 20 | tt_gen.field_bits(defl, 7) << 13 | y

    def marker(self, cycle, count, bad=False, flip=False, **flags):
        self.beats.append(Beat(cycle, marker_word(count, **flags)))
        self.spoil(bad, flip)

    def run(self, limit, d_max):
        awaited = [Awaited(evnum, pretrigger, pretrigger + self.deadline + d_max)
                   for evnum, pretrigger in self.awaited]
        self.lane = Lane(self.side, limit, self.coefficients, awaited)
        for beat in sorted(self.beats, key=lambda beat: beat.cycle):
            self.lane.receive(beat)
        self.lane.finish()
        return self.lane


def lane_cases(rng, geometry, options, settings):
    limit = edge_segs(geometry.layers)
    timeout = options.deadline + queue_bound(geometry.layers, options.buffer_events)
    centre = settings[CENTRE]
    cases = []

    # Matching, stale, capacity, count, marker parity and a data parity error that closes at once
    case = LaneCase(rng, "order", LOWER, 1, options.deadline, centre.transform[LOWER][1])
    case.await_event(10, 100)
    case.header(100, 10)
    case.data(103, 3)
    case.marker(110, 3, truncated=1)
    case.await_event(11, 400)
    case.header(402, 10)
    case.data(403, 2, bad=(1,))
    case.marker(406, 2)
    case.header(410, 11)
    end = case.data(411, limit + 2)
    case.marker(end + 1, limit + 2)
    case.await_event(12, 700)
    case.header(702, 12)
    case.data(703, 2)
    case.marker(710, 3)
    case.await_event(13, 1000)
    case.header(1002, 13)
    case.data(1003, 1)
    case.marker(1010, 5, bad=True)
    case.await_event(14, 1300)
    case.header(1302, 14)
    case.marker(1303, 0, not_processed=1)
    case.await_event(15, 1600)
    case.header(1602, 15)
    case.data(1603, 4, bad=(2,))
    case.marker(1608, 4)
    case.await_event(16, 1900)
    case.header(1902, 16)
    case.data(1903, 1)
    case.marker(1904, 1, cfg_id=3)
    cases.append(case)

    # Lost, newer, framing, stray, bit errors, timeouts and a number that wraps
    case = LaneCase(rng, "loss", UPPER, 0, options.deadline, centre.transform[UPPER][0])
    case.await_event(20, 100)
    case.header(102, 20, bad=True)
    case.data(103, 2)
    case.marker(110, 2)
    case.await_event(21, 600)
    case.header(605, 22)
    case.data(606, 1)
    case.marker(608, 1)
    case.await_event(23, 900)
    case.header(902, 23)
    case.data(903, 1)
    case.header(910, 24)
    case.data(911, 1)
    case.marker(915, 1)
    case.data(920, 1)
    case.marker(925, 0)
    case.await_event(25, 1200)
    case.header(1202, 25)
    case.data(1203, 1)
    case.marker(1200 + timeout, 1)
    case.await_event(26, 1600)
    case.header(1602, 26)
    case.data(1605, 1)
    case.data(1600 + timeout, 1)
    case.marker(1600 + timeout + 1, 2)
    case.header(1900, 27)
    case.marker(1901, 0)
    case.await_event(2, 2200)
    case.header(2201, EVNUM_MASK)
    case.marker(2202, 0)
    case.header(2203, 2)
    case.data(2204, 2)
    case.marker(2207, 2, deadline=1)
    case.await_event(28, 2600)
    case.header(2600 + timeout, 29)
    case.marker(2601 + timeout, 0)
    case.await_event(30, 3200)
    case.data(3201, 1)
    case.header(3203, 30)
    case.data(3204, 1)
    case.marker(3205, 1)
    case.await_event(31, 3600)
    case.header(3602, 31, flip=True)
    case.data(3603, 1)
    case.marker(3604, 1)
    case.await_event(32, 4000)
    case.header(4002, 32)
    case.data(4003, 1)
    case.marker(4004, 1, flip=True)
    cases.append(case)

    # Numbers half the event number range away, and a marker of a disabled output
    top = min(4, geometry.layers - 1)
    case = LaneCase(rng, "distance", LOWER, top, options.deadline, centre.transform[LOWER][top])
    case.await_event(0x400000, 100)
    case.header(102, 0x400000 + (1 << 23))
    case.marker(103, 0)
    case.header(105, 0x400000 + (1 << 23) - 1)
    case.marker(106, 0)
    case.await_event(0x400001, 600)
    case.header(602, 0x400001)
    case.data(603, 1)
    case.marker(605, 1, disabled=1)
    cases.append(case)

    # Both results of the transform saturate at both ends
    extreme = (8000, 30000, 12, 100)
    words = [0x0000_0000, 0x0007_EFFF, 0x0008_0800, 0x0003_6FFF, 0x00FC_0001, 0x0000_0FFF]
    case = LaneCase(rng, "saturation", UPPER, 3, options.deadline, extreme)
    case.await_event(30, 100)
    case.header(102, 30)
    case.data(103, len(words), words=words)
    case.marker(103 + len(words), len(words))
    cases.append(case)
    case = LaneCase(rng, "saturation_low", LOWER, 3, options.deadline, (-8000, 30000, 12, -100))
    case.await_event(31, 100)
    case.header(102, 31)
    case.data(103, len(words), words=words)
    case.marker(103 + len(words), len(words))
    cases.append(case)

    # A disabled input awaits nothing
    case = LaneCase(rng, "disabled", LOWER, 2, options.deadline, centre.transform[LOWER][2])
    case.header(100, 40)
    case.data(101, 2)
    case.marker(104, 2)
    case.header(300, 41)
    case.marker(301, 0)
    case.data(302, 1)
    case.header(400, 42, bad=True)
    case.marker(401, 0)
    cases.append(case)

    for case in cases:
        case.run(limit, queue_bound(geometry.layers, options.buffer_events))
    return cases


# CASE FILE
# The case extends the format of tt_gen.py. Lines before the first event:
#   build LAYERS SEGS_PER_LINK EVENTS, sectors 3
#   apb ADDRESS DATA            written to every sector
#   config SECTOR, then apb     written to that sector only (the exchange registers)
#   neighbour NUMBER, then apb  settings of an outer neighbour besides the common ones
#   commit EVENT, then apb      settings that every sector and neighbour takes from that event on,
#                               by a scheduled commit
# Per event, after "event EVNUM PRETRIGGER_CYCLE", one block per sector opened by
# "sector SECTOR PROCESSED":
#   w LINK WORD PARITY CYCLE                       word or marker at the link port
#   x SIDE LAYER KIND WORD HALF PARITY CYCLE       expected beat of an output lane (h, d or m)
#   cut SIDE LINK INDEX REASON                     edge word left out, t past EDGE_SEGS, d deadline
#   import SIDE LAYER INDEX WORD HALF Y DEFL SAT   expected import, word with its y sign restored
#   close SIDE LAYER CYCLE STATUS                  how the lane closed the awaited event (CLOSE_* bits)
#   status LOWER UPPER XCHG_ERROR CEDED            side status bits, error flag, ceded truth tracks
# With outer neighbours, one block per neighbour follows, opened by "outer NUMBER PROCESSED" (0 below
# sector 0, 1 above sector 2), with its w, x and cut lines for the side that faces the ring,
# then the truth of the event, with PHI0 in the frame of sector 1:
#   truth TID CHARGE PT PHI0 LAYERS OWNERS GUARANTEED   owners are the keeping sectors, - for none
#   hit TID SECTOR LINK INDEX                           sector -1 and 3 for the outer neighbours
# LAYERS counts the layers with a hit in the three sectors. GUARANTEED is 1 when the event meets the
# conditions of exactly-once reporting that the truth can show. Owners count only sectors that see at
# least four hits of the track.
# and "end". After the events, "counters SECTOR SIDE" with the 15 exchange counters, and the lane
# cases, each "lane NAME SIDE LAYER DEADLINE A B K C" with await, b, close, import and counters lines
# (receive counters 0 to 10 and 14)
# and "endlane". A lane close adds the status bits that it alone gives its side. Sides are 0 (lower)
# and 1 (upper), and every number is decimal except words.
def port_lines(item, sides):
    lines = []
    links = sorted({word.link for word in item.words} | set(item.markers))
    for link in links:
        words = [word for word in item.words if word.link == link]
        for word in words:
            lines.append(f"w {link} {word.word:08x} {word.parity} {word.cycle}")
        marker = len(words) << 16 | tt_gen.MARKER_Y
        lines.append(f"w {link} {marker:08x} {tt_gen.parity_bit(marker)} {item.markers[link]}")
    for side in sides:
        for layer, beats in enumerate(item.sent[side].lanes):
            for beat in beats:
                lines.append(f"x {side} {layer} {beat.kind} {beat.word:08x} {beat.half} {beat.parity} {beat.cycle}")
        for word, reason in item.sent[side].cut:
            lines.append(f"cut {side} {word.link} {word.index} {reason}")
    return lines


def event_lines(event):
    lines = [f"event {event.evnum} {event.pretrigger}"]
    for sector, item in enumerate(event.sectors):
        lines.append(f"sector {sector} {int(item.processed)}")
        lines.extend(port_lines(item, (LOWER, UPPER)))
        for side in (LOWER, UPPER):
            for layer, entry in item.imports[side]:
                lines.append(f"import {side} {layer} {entry.index} {entry.word:08x} {entry.half} {entry.y} "
                             f"{entry.defl} {int(entry.saturated)}")
            for layer, close in sorted(item.closes[side], key=lambda pair: pair[0]):
                lines.append(f"close {side} {layer} {close.cycle} {close.status}")
        lines.append(f"status {item.status[LOWER]} {item.status[UPPER]} {item.xchg_error} {item.ceded}")
    for number, (sector, facing) in enumerate(OUTER.items()):
        if sector in event.outer:
            lines.append(f"outer {number} {int(event.outer[sector].processed)}")
            lines.extend(port_lines(event.outer[sector], (facing,)))
    for track, hits in event.tracks:
        owners = ",".join(str(sector) for sector in event.owners[track.tid]) or "-"
        layers = len({link // 2 for sector, link, _ in hits if 0 <= sector < SECTORS})
        lines.append(f"truth {track.tid} {track.charge:+d} {track.pt:.5f} {track.phi0:.6f} {layers} {owners} "
                     f"{int(event.guaranteed[track.tid])}")
        lines.extend(f"hit {track.tid} {sector} {link} {index}" for sector, link, index in hits)
    lines.append("end")
    return lines


def lane_lines(case):
    a, b, k, c = case.coefficients
    lines = [f"lane {case.name} {case.side} {case.layer} {case.deadline} {a} {b} {k} {c}"]
    lines.extend(f"await {evnum} {pretrigger}" for evnum, pretrigger in case.awaited)
    for beat in sorted(case.beats, key=lambda beat: beat.cycle):
        lines.append(f"b {beat.cycle} {beat.word:08x} {beat.half} {beat.parity}")
    lines.extend(f"close {close.evnum} {close.cycle} {close.status} {input_status([close])}"
                 for close in case.lane.closes)
    for entry in case.lane.imports:
        lines.append(f"import {entry.evnum} {entry.index} {entry.word:08x} {entry.half} {entry.y} {entry.defl} "
                     f"{int(entry.saturated)}")
    lines.append("counters " + " ".join(str(case.lane.counters[index]) for index in RECEIVE_COUNTERS))
    lines.append("endlane")
    return lines


# COMMAND LINE
def parse_args(argv):
    # Without abbreviations, so that --out of tt_gen.py is not taken for --outer
    parser = argparse.ArgumentParser(
        description="Writes a three-sector exchange case. Options not listed here are those of tt_gen.py.",
        allow_abbrev=False)
    parser.add_argument("--band", type=int, default=800, help="edge band width in y steps")
    parser.add_argument("--deadline", type=int, default=160, help="XCHG_DEADLINE in cycles")
    parser.add_argument("--spacing", type=int, default=400, help="cycles between pretriggers")
    parser.add_argument("--crossing", type=int, default=2,
                        help="tracks per event across each boundary of the centre sector")
    parser.add_argument("--crossed-noise", type=int, default=1,
                        help="band words per sector and event on the link of the other half-chamber")
    parser.add_argument("--dense-event", type=int, default=-1,
                        help="event whose upper band of the dense layer in the centre overflows EDGE_SEGS")
    parser.add_argument("--dense-layer", type=int, default=2)
    parser.add_argument("--late-event", type=int, default=-1,
                        help="event whose half-chamber 0 link of the late layer in the centre runs past the deadline")
    parser.add_argument("--late-layer", type=int, default=3)
    parser.add_argument("--open-event", type=int, default=-1,
                        help="event whose upper link of the late layer in the centre closes after the deadline "
                             "without a word after it")
    parser.add_argument("--closing-event", type=int, default=-1,
                        help="event whose upper link of the late layer in the centre closes in the deadline cycle")
    parser.add_argument("--busy-event", type=int, default=-1, help="event that sector 0 does not process")
    parser.add_argument("--limit-event", type=int, default=-1,
                        help="event with words on both band limits of the limit layer in every sector")
    parser.add_argument("--limit-layer", type=int, default=1)
    parser.add_argument("--outer", action="store_true",
                        help="add the neighbours below sector 0 and above sector 2, and enable every input and "
                             "output of the ring")
    parser.add_argument("--thin-inner", action="store_true",
                        help="drop noise between the bands until every link fits its capacity, keeping the bands")
    parser.add_argument("--commit-event", type=int, default=-1,
                        help="event at which a scheduled commit lands in every sector, with a new CFG_ID, a "
                             "changed tilt table and narrower bands")
    parser.add_argument("--commit-band", type=int, default=100, help="y steps each band narrows by at the commit")
    ring, rest = parser.parse_known_args(argv)
    options = tt_gen.parse_args(rest)
    vars(options).update(vars(ring))
    return options


def generate(options, command):
    rng = np.random.default_rng(tt_gen.stable_seed(options.seed_name))
    geometry = tt_gen.Geometry(options.layers)
    tables = tt_gen.build_tables(geometry, options)
    settings = {sector: ring_settings(geometry, options, sector) for sector in ring_sectors(options)}
    committed = {sector: committed_settings(item, options) for sector, item in settings.items()}
    events = []
    next_tid = 0
    thinned = [0, 0]
    for number in range(options.events):
        current = committed if 0 <= options.commit_event <= number else settings
        event, next_tid, dropped = make_event(rng, geometry, options, current, number,
                                              options.first_event + number, next_tid)
        events.append(event)
        thinned = [thinned[n] + dropped[n] for n in (0, 1)]
    counters = run_exchange(geometry, options, events)
    lanes = lane_cases(rng, geometry, options, settings)

    lines = [f"# generated by {command}; do not edit"]
    if options.thin_inner:
        lines.append(f"# {thinned[0]} noise words between the bands and {thinned[1]} in them were dropped so that "
                     f"every link holds at most {options.segs_per_link} words")
    lines.extend([f"build {options.layers} {options.segs_per_link} {options.buffer_events}", f"sectors {SECTORS}"])
    lines.extend(f"apb {address:08x} {data:08x}" for address, data in tt_gen.config_writes(geometry, tables, options))
    for sector in range(SECTORS):
        lines.append(f"config {sector}")
        lines.extend(f"apb {address:08x} {data:08x}" for address, data in settings[sector].writes())
    for number, sector in enumerate(OUTER):
        if options.outer:
            lines.append(f"neighbour {number}")
            lines.extend(f"apb {address:08x} {data:08x}" for address, data in settings[sector].writes())
    if options.commit_event >= 0:
        lines.append(f"commit {options.commit_event}")
        lines.extend(f"apb {address:08x} {data:08x}"
                     for address, data in commit_writes(geometry, tables, options, committed[CENTRE]))
    for event in events:
        lines.extend(event_lines(event))
    for sector in range(SECTORS):
        for side in (LOWER, UPPER):
            lines.append(f"counters {sector} {side} " + " ".join(str(value) for value in counters[sector][side]))
    for case in lanes:
        lines.extend(lane_lines(case))
    return lines


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    options = parse_args(argv)
    command = "python3 " + GENERATOR + " " + shlex.join(argv)
    lines = generate(options, command)
    Path(options.out).parent.mkdir(parents=True, exist_ok=True)
    Path(options.out).write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
