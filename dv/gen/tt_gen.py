#!/usr/bin/env python3
import argparse
import hashlib
import math
import shlex
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

# DETECTOR CONSTANTS
X_FIRST = 2.90  # m, outer surface of layer 0
X_PITCH = 0.127
CHAMBER_DX = 0.030
Y_STEP = 160e-6
DEFL_STEP = 140e-6
Y_LIMIT = 4095
DEFL_LIMIT = 63
PADROWS = 16
TILT_ANGLE = math.radians(2.0)
FIELD_T = 0.5
VERTEX_Z = 0.2
ETA_MAX = 0.8
PHI_MAX = 0.17  # rad, sector half-width at the vertex
FE_PT_MIN = 2.3
PT_MAX = 20.0
PT_CONSTANT = 0.3  # GeV/c per T m

# WORD AND REGISTER LAYOUT
MARKER_Y = 0x1000
CONDITIONS = 8
ADDR_CFG_ID = 0x1000
ADDR_LINK_ENABLE = 0x1004
ADDR_TIMEOUT = 0x1008
ADDR_EVENT_LIMIT = 0x100C
ADDR_BUDGET = 0x1010
ADDR_PROJ = 0x1040
ADDR_WINDOW = 0x1080
ADDR_COND = 0x1100
ADDR_ZSEL = 0x1400
ADDR_TILT = 0x4000
ADDR_FIT = 0x8000

GENERATOR = "dv/gen/tt_gen.py"


def stable_seed(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def field_bits(value, width):
    return value & ((1 << width) - 1)


def signed_bits(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def parity_bit(word):
    return (bin(word).count("1") + 1) & 1


def mask_layers(mask):
    return [layer for layer in range(8) if mask >> layer & 1]


def reference_layers(layers):
    order = sorted(range(layers), key=lambda layer: (abs(2 * layer - (layers - 1)), layer))
    return order[:layers - 3]


# GEOMETRY
class Geometry:
    def __init__(self, layers):
        self.layers = layers
        self.x = X_FIRST + X_PITCH * np.arange(layers)
        self.x_mid = 0.5 * (self.x[0] + self.x[-1])
        self.sign = np.array([1 if layer % 2 == 0 else -1 for layer in range(layers)])
        self.zsel_layer = (layers - 1) // 2

        # Pad rows cover |eta| < ETA_MAX from anywhere in the vertex region
        half_length = VERTEX_Z + self.x * math.sinh(ETA_MAX)
        steps = np.arange(PADROWS + 1) / (PADROWS / 2) - 1.0
        self.z_edges = half_length[:, None] * steps[None, :]
        self.z_row = 0.5 * (self.z_edges[:, 1:] + self.z_edges[:, :-1])

    def padrow(self, layer, z):
        edges = self.z_edges[layer]
        if z < edges[0] or z >= edges[-1]:
            return None
        return int(np.searchsorted(edges, z, side="right") - 1)

    def tilt_shift(self, layer, z, padrow):
        return -self.sign[layer] * (z - self.z_row[layer, padrow]) * math.tan(TILT_ANGLE)

    def tilt_real(self, layer, padrow):
        return -self.sign[layer] * self.z_row[layer, padrow] * math.tan(TILT_ANGLE)

    def x_ab(self, hit_layers):
        hits = len(hit_layers)
        x_a = self.x[hit_layers[0]] + X_PITCH * (hits - 1) / 6
        x_b = self.x[hit_layers[-1]] - X_PITCH * (hits - 1) / 6
        return x_a, x_b

    def fit_matrix(self, hit_layers):
        rows = np.zeros((self.layers, 3))
        for layer in hit_layers:
            rows[layer] = [1.0, self.x[layer], -self.sign[layer] * self.x[layer]]
        return np.linalg.pinv(rows)

    def float_coefficients(self, mask):
        hit_layers = mask_layers(mask)
        inverse = self.fit_matrix(hit_layers)
        x_a, x_b = self.x_ab(hit_layers)
        c1 = 0.5 * x_a * x_b
        c2 = (x_a + x_b) / (x_a * x_b)
        # K is negative because a positive charge bends to negative y and gives a positive intercept
        k = -1.0 / (PT_CONSTANT * FIELD_T * c1)
        return inverse[0], inverse[1], k, c2


def float_qpt(geometry, mask, y_prime):
    """q/pt in c/GeV from tilt-corrected positions in metres, indexed by layer."""
    a_row, b_row, k, c2 = geometry.float_coefficients(mask)
    values = np.zeros(geometry.layers)
    for layer in mask_layers(mask):
        values[layer] = y_prime[layer]
    a = float(a_row @ values)
    b = float(b_row @ values)
    s = a * (b * b - 1.0) + a * a * b * c2
    return s * (1.0 - 0.5 * b * b) * k


def integer_qpt(entry, hits):
    """Fixed-point q/pt of the interface specification; hits are (layer, y, tilt entry)."""
    a = sat(sum(entry["A"][layer] * (y + tilt) for layer, y, tilt in hits) >> 11, 16)
    b = sat(sum(entry["B"][layer] * (y + tilt) for layer, y, tilt in hits) >> 10, 16)
    b2 = min((b * b) >> 15, 32767)
    t1 = sat((a * (b2 - 32768)) >> 15, 16)
    aa = (a * a) >> 16
    ab = sat((aa * b) >> 15, 16)
    t2 = sat((ab * entry["C2"]) >> 12, 16)
    s = sat(t1 + t2, 16)
    p = sat(s - ((s * (b2 >> 1)) >> 15), 16)
    return sat((p * entry["K"]) >> 14, 16)


# CONFIGURATION TABLES
@dataclass
class Tables:
    yproj_c: list
    alpha_c: list
    dy: list
    da: list
    zsel: list
    tilt: list
    fit: dict
    conditions: list


def projection_constants(geometry):
    yproj_c = []
    alpha_c = []
    for layer in range(geometry.layers):
        x = geometry.x[layer]
        yproj_c.append(round(-(x - geometry.x_mid) / CHAMBER_DX * DEFL_STEP / Y_STEP * 64))
        alpha_c.append(round(-CHAMBER_DX / x * Y_STEP / DEFL_STEP * 4096))
    return yproj_c, alpha_c


def int_yproj(yproj_c, y, defl):
    return y + ((yproj_c * defl + 32) >> 6)


def int_alpha(alpha_c, y, defl):
    return sat(defl + ((alpha_c * y + 2048) >> 12), 12)


def zsel_table(geometry, margin=0.01):
    """Projection range k of the selection layer maps to channel k mod 3, subchannel k div 3."""
    origin = geometry.zsel_layer
    x_origin = geometry.x[origin]
    table = [[0] * PADROWS for _ in range(geometry.layers)]
    ranges = [[[] for _ in range(PADROWS)] for _ in range(geometry.layers)]
    for k in range(PADROWS):
        z_low, z_high = geometry.z_edges[origin, k], geometry.z_edges[origin, k + 1]
        for layer in range(geometry.layers):
            scale = geometry.x[layer] / x_origin
            corners = [z0 + (z - z0) * scale for z0 in (-VERTEX_Z, VERTEX_Z) for z in (z_low, z_high)]
            low, high = min(corners) - margin, max(corners) + margin
            if layer == origin:
                low, high = z_low + 1e-9, z_high - 1e-9
            edges = geometry.z_edges[layer]
            for row in range(PADROWS):
                if edges[row] < high and edges[row + 1] > low:
                    ranges[layer][row].append(k)
    for layer in range(geometry.layers):
        for row in range(PADROWS):
            channels = [k % 3 for k in ranges[layer][row]]
            assert len(set(channels)) == len(channels), f"layer {layer} row {row} in two ranges of a channel"
            for k in ranges[layer][row]:
                table[layer][row] |= (0x8 | (k // 3)) << (4 * (k % 3))
    return table


def tilt_table(geometry):
    return [[round(geometry.tilt_real(layer, row) / Y_STEP) for row in range(PADROWS)]
            for layer in range(geometry.layers)]


def fit_table(geometry):
    table = {}
    for mask in range(1 << geometry.layers):
        if bin(mask).count("1") < 4:
            continue
        a_row, b_row, k, c2 = geometry.float_coefficients(mask)
        entry = {
            "A": [round(value * 2**11) for value in a_row],
            "B": [round(value * Y_STEP * 2**25) for value in b_row],
            "K": round(k * 4096 * 2**14 * Y_STEP),
            "C2": round(c2 * Y_STEP * 2**28),
        }
        for value in entry["A"] + entry["B"] + [entry["K"], entry["C2"]]:
            assert -32768 <= value <= 32767, f"fit value {value} of mask {mask:#x} overflows 16 bits"
        table[mask] = entry
    return table


def condition_table():
    def qpt_limit(pt):
        return round(4096 / pt)

    # (enable, pair, charge, pid threshold, minimum count, q/pt limit, prescale)
    conditions = [
        (1, 0, 0, 0, 1, qpt_limit(4.0), 0),  # high-pt track
        (1, 0, 0, 0, 2, qpt_limit(2.0), 0),  # two tracks
        (1, 1, 0, 0, 1, qpt_limit(1.5), 0),  # opposite-charge pair
        (1, 0, 0, 120, 1, qpt_limit(2.0), 0),  # electron-like PID
        (1, 0, 1, 0, 1, qpt_limit(3.0), 4),  # positive high-pt, prescaled
        (1, 0, 2, 0, 1, qpt_limit(3.0), 4),  # negative high-pt, prescaled
    ]
    return conditions + [(0, 0, 0, 0, 0, 0, 0)] * (CONDITIONS - len(conditions))


# TRACKS
@dataclass
class Segment:
    layer: int
    y: int
    defl: int
    padrow: int
    pid: int
    track: int = -1  # -1 for noise

    @property
    def link(self):
        return 2 * self.layer + (1 if self.y >= 0 else 0)

    def word(self):
        return (self.pid << 24) | (self.padrow << 20) | (field_bits(self.defl, 7) << 13) | field_bits(self.y, 13)


@dataclass
class Track:
    tid: int
    charge: int
    pt: float
    phi0: float
    z0: float
    eta: float
    electron: bool = False
    segments: list = field(default_factory=list)


def crossing(track, x_plane):
    """Point where the helix from the origin first reaches the plane x = x_plane."""
    radius = track.pt / (PT_CONSTANT * FIELD_T)
    turn = -track.charge  # +1 counterclockwise
    centre_x = -turn * radius * math.sin(track.phi0)
    centre_y = turn * radius * math.cos(track.phi0)
    start = math.atan2(-centre_y, -centre_x)
    cosine = (x_plane - centre_x) / radius
    if abs(cosine) > 1.0:
        return None
    angle = math.acos(cosine)
    psi = min((turn * (a - start)) % (2 * math.pi) for a in (angle, -angle))
    y = centre_y + radius * math.sin(start + turn * psi)
    z = track.z0 + radius * psi * math.sinh(track.eta)
    return y, z


def front_end_accepts(layer_x, y, defl, fe_pt_min):
    if fe_pt_min <= 0:
        return True
    distance = math.hypot(layer_x, y * Y_STEP)
    limit = math.asin(min(1.0, distance * PT_CONSTANT * FIELD_T / (2 * fe_pt_min)))
    alpha = math.atan(defl * DEFL_STEP / CHAMBER_DX) - math.atan(y * Y_STEP / layer_x)
    return abs(alpha) <= limit


def measure(geometry, track, layer, rng, options, with_losses=True):
    """Segment the front end of one layer sends for the track, if any."""
    x_outer = geometry.x[layer]
    outer = crossing(track, x_outer)
    inner = crossing(track, x_outer - CHAMBER_DX)
    if outer is None or inner is None:
        return None
    padrow = geometry.padrow(layer, outer[1])
    if padrow is None:
        return None

    # Tilted pads shift the measured y with z, and the front end corrects the deflection for the vertex
    y_outer = outer[0] + geometry.tilt_shift(layer, outer[1], padrow)
    y_inner = inner[0] + geometry.tilt_shift(layer, inner[1], padrow)
    y_measured = y_outer + rng.normal(0.0, options.smear_y_um * 1e-6)
    deflection = y_outer - y_inner + rng.normal(0.0, options.smear_defl_um * 1e-6)
    deflection += geometry.sign[layer] * geometry.z_row[layer, padrow] * CHAMBER_DX / x_outer * math.tan(TILT_ANGLE)

    y = round(y_measured / Y_STEP)
    if abs(y) > Y_LIMIT:
        return None
    defl = max(-DEFL_LIMIT, min(DEFL_LIMIT, round(deflection / DEFL_STEP)))
    if with_losses and not front_end_accepts(x_outer, y, defl, options.fe_pt_min):
        return None
    if with_losses and rng.random() < options.inefficiency:
        return None
    mean = 190 if track.electron else 70
    pid = int(max(0, min(255, round(rng.normal(mean, 30)))))
    return Segment(layer, y, defl, padrow, pid, track.tid)


def sample_pt(rng, options):
    low, high, power = options.pt_min, options.pt_max, options.pt_power
    u = rng.random()
    if abs(power - 1.0) < 1e-9:
        return low * (high / low) ** u
    e = 1.0 - power
    return (low**e + u * (high**e - low**e)) ** (1.0 / e)


def random_track(rng, tid, options):
    return Track(
        tid=tid,
        charge=1 if rng.random() < 0.5 else -1,
        pt=sample_pt(rng, options),
        phi0=rng.uniform(-PHI_MAX, PHI_MAX),
        z0=rng.uniform(-VERTEX_Z, VERTEX_Z),
        eta=rng.uniform(-ETA_MAX, ETA_MAX),
        electron=rng.random() < 0.1,
    )


def steer(track, geometry, rng):
    """Turns phi0 so that the track passes a random point of the sector at the middle layer."""
    radius = track.pt / (PT_CONSTANT * FIELD_T)
    x_target = geometry.x_mid
    y_target = rng.uniform(-0.8, 0.8) * Y_LIMIT * Y_STEP
    chord = math.hypot(x_target, y_target)
    if chord < 2 * radius:
        track.phi0 = math.atan2(y_target, x_target) + track.charge * math.asin(chord / (2 * radius))


def overlap_track(rng, geometry, tid, options):
    """Track on a z-channel overlap that also crosses the half-chamber boundary."""
    track = random_track(rng, tid, options)
    origin = geometry.zsel_layer
    x_origin = geometry.x[origin]
    boundary = geometry.z_edges[origin, rng.integers(1, PADROWS)] + rng.uniform(-0.02, 0.02)
    track.eta = math.asinh((boundary - track.z0) / x_origin)
    radius = track.pt / (PT_CONSTANT * FIELD_T)
    x_zero = rng.uniform(geometry.x[0], geometry.x[-1])
    track.phi0 = track.charge * math.asin(min(1.0, x_zero / (2 * radius)))
    return track


def noise_segment(rng, geometry, layer, half, options):
    low, high = (-Y_LIMIT, -1) if half == 0 else (0, Y_LIMIT)
    y = int(rng.integers(low, high + 1))
    x = geometry.x[layer]
    fe_pt = options.fe_pt_min if options.fe_pt_min > 0 else FE_PT_MIN
    limit = math.asin(min(1.0, x * PT_CONSTANT * FIELD_T / (2 * fe_pt)))
    angle = math.atan(y * Y_STEP / x) + rng.uniform(-limit, limit)
    defl = max(-DEFL_LIMIT, min(DEFL_LIMIT, round(math.tan(angle) * CHAMBER_DX / DEFL_STEP)))
    padrow = int(rng.integers(0, PADROWS))
    return Segment(layer, y, defl, padrow, int(rng.integers(0, 121)))


# WINDOW CALIBRATION
def calibrate_windows(geometry, yproj_c, alpha_c, options, samples=4000, quantile=0.998):
    """Window sizes that hold the given fraction of track pairs down to the window pt."""
    rng = np.random.default_rng(stable_seed(f"windows-{geometry.layers}-{options.window_pt}"))
    spectrum = argparse.Namespace(pt_min=options.window_pt, pt_max=PT_MAX, pt_power=1.0)
    references = reference_layers(geometry.layers)
    dy = [[] for _ in range(geometry.layers)]
    da = [[] for _ in range(geometry.layers)]
    for tid in range(samples):
        track = random_track(rng, tid, spectrum)
        if options.steer:
            steer(track, geometry, rng)
        points = {}
        for layer in range(geometry.layers):
            segment = measure(geometry, track, layer, rng, options, with_losses=False)
            if segment is not None:
                points[layer] = (int_yproj(yproj_c[layer], segment.y, segment.defl),
                                 int_alpha(alpha_c[layer], segment.y, segment.defl))
        for reference in references:
            if reference not in points:
                continue
            for layer, point in points.items():
                if layer != reference:
                    dy[layer].append(abs(point[0] - points[reference][0]))
                    da[layer].append(abs(point[1] - points[reference][1]))

    def size(values, margin, limit):
        return min(limit, int(math.ceil(np.quantile(values, quantile))) + margin) if values else 0

    dy_window = [size(values, 2, 4095) for values in dy]
    da_window = [size(values, 1, 2047) for values in da]

    # A layer that is only ever a reference takes the widest window of the others
    dy_window = [value or max(dy_window) for value in dy_window]
    da_window = [value or max(da_window) for value in da_window]
    return dy_window, da_window


def build_tables(geometry, options):
    yproj_c, alpha_c = projection_constants(geometry)
    dy, da = calibrate_windows(geometry, yproj_c, alpha_c, options)
    for value in yproj_c + alpha_c:
        assert -2048 <= value <= 2047
    return Tables(yproj_c, alpha_c, dy, da, zsel_table(geometry), tilt_table(geometry), fit_table(geometry),
                  condition_table())


def config_writes(geometry, tables, options):
    writes = [
        (ADDR_CFG_ID, options.cfg_id),
        (ADDR_LINK_ENABLE, (1 << (2 * geometry.layers)) - 1),
        (ADDR_TIMEOUT, options.timeout),
        (ADDR_EVENT_LIMIT, options.event_limit),
        (ADDR_BUDGET, options.budget),
    ]
    for layer in range(geometry.layers):
        writes.append((ADDR_PROJ + 4 * layer,
                       field_bits(tables.yproj_c[layer], 12) | field_bits(tables.alpha_c[layer], 12) << 16))
    for layer in range(geometry.layers):
        writes.append((ADDR_WINDOW + 4 * layer, tables.dy[layer] | tables.da[layer] << 16))
    for k, (enable, pair, charge, pid_thr, min_count, qpt_limit, prescale) in enumerate(tables.conditions):
        writes.append((ADDR_COND + 16 * k, enable << 31 | pair << 30 | charge << 28 | pid_thr << 8 | min_count))
        writes.append((ADDR_COND + 16 * k + 4, qpt_limit))
        writes.append((ADDR_COND + 16 * k + 8, prescale))
    for layer in range(geometry.layers):
        for row in range(PADROWS):
            writes.append((ADDR_ZSEL + 64 * layer + 4 * row, tables.zsel[layer][row]))
    for layer in range(geometry.layers):
        for row in range(PADROWS):
            writes.append((ADDR_TILT + 64 * layer + 4 * row, field_bits(tables.tilt[layer][row], 16)))

    # Entries of layers outside the mask are never read, so only the used ones are written
    for mask, entry in tables.fit.items():
        base = ADDR_FIT + 128 * mask
        for layer in mask_layers(mask):
            writes.append((base + 4 * layer, field_bits(entry["A"][layer], 16)))
            writes.append((base + 4 * (8 + layer), field_bits(entry["B"][layer], 16)))
        writes.append((base + 4 * 16, field_bits(entry["K"], 16)))
        writes.append((base + 4 * 17, field_bits(entry["C2"], 16)))
    return writes


# EVENTS
@dataclass
class Event:
    evnum: int
    links: list
    tracks: list


def make_event(rng, geometry, evnum, next_tid, options, overfill=0):
    tracks = []
    for _ in range(options.tracks):
        if options.overlap and rng.random() < 0.7:
            track = overlap_track(rng, geometry, next_tid, options)
        else:
            track = random_track(rng, next_tid, options)
            if options.steer:
                steer(track, geometry, rng)
        next_tid += 1
        for layer in range(geometry.layers):
            segment = measure(geometry, track, layer, rng, options)
            if segment is not None:
                track.segments.append(segment)
        tracks.append(track)

    # Twins repeat a track one pad row further on, so their projected y ties with the original
    if options.overlap:
        for track in list(tracks[: options.tracks // 4]):
            twin = Track(next_tid, track.charge, track.pt, track.phi0, track.z0, track.eta, track.electron)
            next_tid += 1
            for segment in track.segments:
                if segment.padrow + 1 < PADROWS:
                    twin.segments.append(Segment(segment.layer, segment.y, segment.defl, segment.padrow + 1,
                                                 int(rng.integers(0, 256)), twin.tid))
            tracks.append(twin)

    links = [[] for _ in range(2 * geometry.layers)]
    for track in tracks:
        for segment in track.segments:
            links[segment.link].append(segment)
    for _ in range(options.noise):
        layer = int(rng.integers(0, geometry.layers))
        segment = noise_segment(rng, geometry, layer, int(rng.integers(0, 2)), options)
        links[segment.link].append(segment)
    if options.fill_per_link:
        for link, words in enumerate(links):
            while len(words) < options.fill_per_link:
                words.append(noise_segment(rng, geometry, link // 2, link % 2, options))

    # Capacity: noise goes first, then track segments
    overfilled = set(range(min(2, len(links)))) if overfill else set()
    for link, words in enumerate(links):
        limit = options.segs_per_link + (overfill if link in overfilled else 0)
        while len(words) > limit:
            noise = [n for n, segment in enumerate(words) if segment.track < 0]
            pool = noise if noise else list(range(len(words)))
            removed = words.pop(int(rng.choice(pool)))
            if removed.track >= 0:
                owner = next(track for track in tracks if track.tid == removed.track)
                owner.segments.remove(removed)
        while len(words) < limit and link in overfilled:
            words.append(noise_segment(rng, geometry, link // 2, link % 2, options))
        words.sort(key=lambda segment: (segment.padrow, segment.y, segment.defl, segment.pid, segment.track))

    return Event(evnum, links, tracks), next_tid


def event_lines(event, segs_per_link):
    lines = [f"event {event.evnum}"]
    for link, words in enumerate(event.links):
        for segment in words:
            word = segment.word()
            lines.append(f"w {link} {word:08x} {parity_bit(word)}")
        marker = (len(words) << 16) | MARKER_Y
        lines.append(f"w {link} {marker:08x} {parity_bit(marker)}")
    for track in event.tracks:
        hits = []
        for link, words in enumerate(event.links):
            for index, segment in enumerate(words):
                if segment.track == track.tid and index < segs_per_link:
                    hits.append((link, index))
        if not hits:
            continue
        layers = len({link // 2 for link, _ in hits})
        lines.append(f"truth {track.tid} {track.charge:+d} {track.pt:.5f} {track.phi0:.6f} {layers}")
        lines.extend(f"hit {track.tid} {link} {index}" for link, index in hits)
    lines.append("end")
    return lines


# COMMAND LINE
def build_defaults(layers):
    return {4: (16, 4), 8: (128, 32)}.get(layers, (64, 16))


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Writes a track trigger case file from simulated tracks.")
    parser.add_argument("--seed-name", required=True, help="readable seed name, hashed into the random seed")
    parser.add_argument("--events", type=int, default=20)
    parser.add_argument("--layers", type=int, default=6, choices=range(4, 9))
    parser.add_argument("--segs-per-link", type=int, help="link capacity of the build")
    parser.add_argument("--buffer-events", type=int, help="EVENTS of the build")
    parser.add_argument("--tracks", type=int, default=10, help="tracks per event")
    parser.add_argument("--noise", type=int, default=200, help="noise segments per event")
    parser.add_argument("--out", required=True, help="case file to write")
    parser.add_argument("--first-event", type=int, default=1)
    parser.add_argument("--pt-min", type=float, default=1.5)
    parser.add_argument("--pt-max", type=float, default=PT_MAX)
    parser.add_argument("--pt-power", type=float, default=2.0, help="spectrum falls as pt to this power")
    parser.add_argument("--fe-pt-min", type=float, default=FE_PT_MIN, help="front-end pt cut in GeV/c, 0 disables")
    parser.add_argument("--window-pt", type=float, help="lowest pt the windows are sized for")
    parser.add_argument("--inefficiency", type=float, default=0.06, help="probability of a missing hit")
    parser.add_argument("--smear-y-um", type=float, default=150.0)
    parser.add_argument("--smear-defl-um", type=float, default=150.0)
    parser.add_argument("--fill-per-link", type=int, default=0, help="pad every link with noise to this count")
    parser.add_argument("--overfill", type=int, default=0,
                        help="words past the capacity on links 0 and 1 of the last event")
    parser.add_argument("--overlap", action="store_true",
                        help="tracks on z-channel overlaps and the half-chamber boundary, with twins")
    parser.add_argument("--steer", action="store_true",
                        help="aim every track at the sector, for momenta that would bend out of it")
    parser.add_argument("--cfg-id", type=int, default=0x51)
    parser.add_argument("--timeout", type=int, default=256)
    parser.add_argument("--event-limit", type=int, default=4096)
    parser.add_argument("--budget", type=int, default=192)
    options = parser.parse_args(argv)
    segs, buffer_events = build_defaults(options.layers)
    if options.segs_per_link is None:
        options.segs_per_link = segs
    if options.buffer_events is None:
        options.buffer_events = buffer_events
    if options.window_pt is None:
        options.window_pt = options.fe_pt_min if options.fe_pt_min > 0 else options.pt_min
    return options


def generate(options, command):
    rng = np.random.default_rng(stable_seed(options.seed_name))
    geometry = Geometry(options.layers)
    tables = build_tables(geometry, options)
    lines = [f"# generated by {command}; do not edit"]
    if options.overfill:
        lines.append(f"# links 0 and 1 of the last event exceed the capacity by {options.overfill} words on purpose")
    lines.append(f"build {options.layers} {options.segs_per_link} {options.buffer_events}")
    lines.extend(f"apb {address:08x} {data:08x}" for address, data in config_writes(geometry, tables, options))
    next_tid = 0
    for number in range(options.events):
        overfill = options.overfill if number == options.events - 1 else 0
        event, next_tid = make_event(rng, geometry, options.first_event + number, next_tid, options, overfill)
        lines.extend(event_lines(event, options.segs_per_link))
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
