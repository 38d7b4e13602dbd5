#!/usr/bin/env python3
import argparse
import math
import shlex
import sys
from collections import Counter
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tt_gen  # noqa: E402
import tt_ring  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
RING_CASE = ROOT / "dv" / "tests" / "cases" / "exchange_ring.txt"


def options_for(layers, **changes):
    options = tt_gen.parse_args(["--seed-name", "self_check", "--out", "unused", "--layers", str(layers)])
    for name, value in changes.items():
        setattr(options, name, value)
    return options


def ideal_options():
    return argparse.Namespace(smear_y_um=0.0, smear_defl_um=0.0, fe_pt_min=0.0, inefficiency=0.0)


# HITS ON THE HELIX
def check_helix():
    rng = np.random.default_rng(1)
    spectrum = argparse.Namespace(pt_min=0.5, pt_max=20.0, pt_power=1.0)
    for tid in range(300):
        track = tt_gen.random_track(rng, tid, spectrum)
        radius = track.pt / (tt_gen.PT_CONSTANT * tt_gen.FIELD_T)
        turn = -track.charge
        centre = (-turn * radius * math.sin(track.phi0), turn * radius * math.cos(track.phi0))
        for x in 2.9 + 0.127 * np.arange(8):
            point = tt_gen.crossing(track, x)
            if point is None:
                continue
            y, z = point
            assert abs(math.hypot(x - centre[0], y - centre[1]) - radius) < 1e-9
            chord = math.hypot(x, y)
            arc = 2 * radius * math.asin(min(1.0, chord / (2 * radius)))
            assert abs(z - (track.z0 + arc * math.sinh(track.eta))) < 1e-6

    # Bending direction
    positive = tt_gen.Track(0, +1, 2.0, 0.0, 0.0, 0.0)
    negative = tt_gen.Track(1, -1, 2.0, 0.0, 0.0, 0.0)
    assert tt_gen.crossing(positive, 3.0)[0] < 0 < tt_gen.crossing(negative, 3.0)[0]


# FLOAT FIT
def ideal_hits(geometry, track):
    rng = np.random.default_rng(2)
    hits = {}
    for layer in range(geometry.layers):
        segment = tt_gen.measure(geometry, track, layer, rng, ideal_options())
        if segment is not None:
            hits[layer] = segment
    return hits


def check_float_fit():
    geometry = tt_gen.Geometry(6)
    rng = np.random.default_rng(3)
    spectrum = argparse.Namespace(pt_min=1.5, pt_max=20.0, pt_power=1.0)
    worst = 0.0
    checked = 0
    for tid in range(400):
        track = tt_gen.random_track(rng, tid, spectrum)
        track.z0 = 0.0
        hits = ideal_hits(geometry, track)
        if len(hits) < 6:
            continue
        y_prime = np.array([hits[layer].y * tt_gen.Y_STEP + geometry.tilt_real(layer, hits[layer].padrow)
                            for layer in range(6)])
        qpt = tt_gen.float_qpt(geometry, 0x3F, y_prime)
        assert qpt * track.charge > 0, f"track {tid} has the wrong charge"
        error = abs(abs(qpt) * track.pt - 1.0)
        worst = max(worst, error)
        checked += 1
    assert checked > 300
    assert worst < 0.04, f"float fit misses pt by {100 * worst:.1f}%"
    return worst


def check_integer_fit():
    geometry = tt_gen.Geometry(6)
    tables = tt_gen.build_tables(geometry, options_for(6))
    rng = np.random.default_rng(4)
    spectrum = argparse.Namespace(pt_min=1.0, pt_max=20.0, pt_power=1.0)
    worst = 0.0
    for tid in range(400):
        track = tt_gen.random_track(rng, tid, spectrum)
        hits = ideal_hits(geometry, track)
        if len(hits) < 4:
            continue
        mask = sum(1 << layer for layer in hits)
        y_prime = np.zeros(6)
        fixed = []
        for layer, segment in hits.items():
            tilt = tables.tilt[layer][segment.padrow]
            y_prime[layer] = (segment.y + tilt) * tt_gen.Y_STEP
            fixed.append((layer, segment.y, tilt))
        reference = tt_gen.float_qpt(geometry, mask, y_prime)
        if abs(reference) > 1.0:
            continue
        worst = max(worst, abs(tt_gen.integer_qpt(tables.fit[mask], fixed) / 4096 - reference))
    assert worst < 0.01, f"fixed-point q/pt is {worst:.4f} c/GeV off"
    return worst


# TABLE FIELDS
def check_tables():
    for layers in range(4, 9):
        geometry = tt_gen.Geometry(layers)
        options = options_for(layers)
        tables = tt_gen.build_tables(geometry, options)
        assert all(-2048 <= value < 2048 for value in tables.yproj_c + tables.alpha_c)
        assert all(0 < value < 4096 for value in tables.dy + tables.da)
        assert all(-32768 <= value < 32768 for row in tables.tilt for value in row)
        assert len(tables.fit) == sum(1 for mask in range(1 << layers) if bin(mask).count("1") >= 4)
        for entry in tables.fit.values():
            for value in entry["A"] + entry["B"] + [entry["K"], entry["C2"]]:
                assert -32768 <= value < 32768
        for address, data in tt_gen.config_writes(geometry, tables, options):
            assert 0 <= address < 1 << 16 and address % 4 == 0
            assert 0 <= data < 1 << 32

        # Every pad row of the selection layer is in exactly one channel
        for row in range(tt_gen.PADROWS):
            entry = tables.zsel[geometry.zsel_layer][row]
            members = [c for c in range(3) if entry >> (4 * c + 3) & 1]
            assert members == [row % 3] and (entry >> (4 * (row % 3)) & 7) == row // 3

        # Worst projection stays inside 14 bits
        for layer in range(layers):
            assert abs(tt_gen.int_yproj(tables.yproj_c[layer], 4095, 63)) < 8192


# CASE FILE
def check_case():
    options = options_for(6, events=3, tracks=8, noise=200)
    lines = tt_gen.generate(options, "test")
    assert lines[0].startswith("# generated by")
    words = {}
    for line in lines:
        item = line.split()
        if item[0] == "event":
            words = {}
        elif item[0] == "w":
            link, data, parity = int(item[1]), int(item[2], 16), int(item[3])
            assert (bin(data).count("1") + parity) % 2 == 1
            if data & 0x1FFF == tt_gen.MARKER_Y:
                assert data >> 16 == len(words.get(link, []))
            else:
                words.setdefault(link, []).append(data)
                half = 1 if tt_gen.signed_bits(data, 13) >= 0 else 0
                assert link % 2 == half
        elif item[0] == "end":
            for link, data in words.items():
                assert len(data) <= options.segs_per_link
                rows = [word >> 20 & 0xF for word in data]
                assert rows == sorted(rows)


# THREE-SECTOR CASE
# The checks read the case file as written and work from its words and registers, so that they
# test the generator against the rules and not against its own data structures.
@dataclass
class RingSector:
    processed: bool
    words: dict = field(default_factory=dict)  # link: [(cycle, word)], markers left out
    bad: set = field(default_factory=set)  # (link, index) with bad parity
    markers: dict = field(default_factory=dict)  # link: cycle
    beats: dict = field(default_factory=dict)  # (side, layer): [(kind, word, half, parity, cycle)]
    cut: dict = field(default_factory=dict)  # (link, index): (side, reason)
    imports: dict = field(default_factory=dict)  # (side, layer): [(index, word, half, y, defl, saturated)]
    status: tuple = ()


@dataclass
class RingEvent:
    evnum: int
    pretrigger: int
    sectors: list = field(default_factory=list)
    truth: dict = field(default_factory=dict)  # tid: (owners, guaranteed)
    hits: dict = field(default_factory=dict)  # tid: [(sector, link, index)]


@dataclass
class RingCase:
    layers: int = 0
    segs_per_link: int = 0
    events_per_build: int = 0
    registers: list = field(default_factory=list)  # per sector, address: data
    events: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    lanes: dict = field(default_factory=dict)  # name: (header, closes, imports, counters)


def read_ring(lines):
    case = RingCase()
    common = {}
    target = common
    event = sector = lane = None
    for line in lines:
        item = line.split()
        if not item or item[0].startswith("#"):
            continue
        key = item[0]
        if key == "build":
            case.layers, case.segs_per_link, case.events_per_build = int(item[1]), int(item[2]), int(item[3])
        elif key == "sectors":
            case.registers = [None] * int(item[1])
        elif key == "config":
            target = dict(common, segs_per_link=case.segs_per_link)
            case.registers[int(item[1])] = target
        elif key == "apb":
            target[int(item[1], 16)] = int(item[2], 16)
        elif key == "event":
            event = RingEvent(int(item[1]), int(item[2]))
            case.events.append(event)
        elif key == "sector":
            sector = RingSector(item[2] == "1")
            event.sectors.append(sector)
        elif key == "w":
            link, word, cycle = int(item[1]), int(item[2], 16), int(item[4])
            good = (bin(word).count("1") + int(item[3])) % 2 == 1
            if word & 0x1FFF == tt_gen.MARKER_Y:
                assert good
                sector.markers[link] = cycle
                assert word >> 16 == len(sector.words.get(link, []))
            else:
                if not good:
                    sector.bad.add((link, len(sector.words.get(link, []))))
                sector.words.setdefault(link, []).append((cycle, word))
        elif key == "x":
            beat = (item[3], int(item[4], 16), int(item[5]), int(item[6]), int(item[7]))
            sector.beats.setdefault((int(item[1]), int(item[2])), []).append(beat)
        elif key == "cut":
            sector.cut[(int(item[2]), int(item[3]))] = (int(item[1]), item[4])
        elif key == "import" and lane is None:
            entry = (int(item[3]), int(item[4], 16), int(item[5]), int(item[6]), int(item[7]), item[8] == "1")
            sector.imports.setdefault((int(item[1]), int(item[2])), []).append(entry)
        elif key == "status":
            sector.status = tuple(int(value) for value in item[1:])
        elif key == "truth":
            owners = set() if item[6] == "-" else {int(value) for value in item[6].split(",")}
            event.truth[int(item[1])] = (owners, item[7] == "1")
        elif key == "hit":
            event.hits.setdefault(int(item[1]), []).append((int(item[2]), int(item[3]), int(item[4])))
        elif key == "counters" and lane is None:
            case.counters[(int(item[1]), int(item[2]))] = [int(value) for value in item[3:]]
        elif key == "lane":
            lane = (item[1:], [], [], None)
        elif key == "close" and lane is not None:
            lane[1].append(tuple(int(value) for value in item[1:]))
        elif key == "import":
            lane[2].append((int(item[1]), int(item[2]), int(item[3], 16), int(item[5]), int(item[6]), item[7] == "1"))
        elif key == "counters":
            lane = lane[:3] + ([int(value) for value in item[1:]],)
        elif key == "endlane":
            case.lanes[lane[0][0]] = lane
            lane = None
        elif key in ("close", "end", "await", "b"):
            pass
        else:
            raise AssertionError(f"unknown line {line}")
    return case


def ring_bands(registers, layer):
    value = registers[tt_ring.ADDR_EDGE + 4 * layer]
    return tt_gen.signed_bits(value, 14), tt_gen.signed_bits(value >> 16, 14)


def ring_transform(registers, side, layer, word):
    offset = registers[tt_ring.ADDR_XFORM + 64 * side + 8 * layer]
    multiply = registers[tt_ring.ADDR_XFORM + 64 * side + 8 * layer + 4]
    y = tt_gen.signed_bits((word & 0xFFF) | side << 12, 13)
    y_moved = tt_gen.signed_bits(offset, 14) + ((tt_gen.signed_bits(multiply, 16) * y) >> (multiply >> 16 & 0xF))
    defl_moved = tt_gen.signed_bits(word >> 13, 7) + tt_gen.signed_bits(offset >> 16, 8)
    clamped = (max(-8192, min(8191, y_moved)), max(-128, min(127, defl_moved)))
    return clamped, clamped != (y_moved, defl_moved)


def ring_edge_words(registers, sector, layer, side, facts=None):
    """Edge words of one layer and side that are used for tracking, in the order in which they were
    at the ports. Every link of the case is enabled."""
    low, high = ring_bands(registers, layer)
    words = []
    for half in (0, 1):
        for index, (cycle, word) in enumerate(sector.words.get(2 * layer + half, [])):
            y = tt_gen.signed_bits(word, 13)
            if (side == 0 and y < 0 and y <= low) or (side == 1 and y >= 0 and y >= high):
                if (2 * layer + half, index) in sector.bad or index >= registers["segs_per_link"]:
                    if facts is not None:
                        facts["edge_word_with_bad_parity" if index < registers["segs_per_link"]
                              else "edge_word_past_capacity"] += 1
                    continue
                words.append((cycle, half, index, word))
    return sorted(words)


def check_ring_sending(case, event, number, sector, facts):
    registers = case.registers[number]
    enable = registers[tt_ring.ADDR_XCHG_ENABLE]
    deadline = event.pretrigger + registers[tt_ring.ADDR_XCHG_DEADLINE]
    limit = tt_ring.edge_segs(case.layers)
    bound = tt_ring.forward_bound(case.layers)
    last_marker = max(sector.markers.values())
    close = min(deadline, last_marker)
    seen_cut = set()
    for link, words in sector.words.items():
        low, high = ring_bands(registers, link // 2)
        facts["word_on_band_limit"] += sum(1 for _, word in words if tt_gen.signed_bits(word, 13) in (low, high))
    for side in (0, 1):
        active = sector.processed and bool(enable & tt_ring.OUTPUT_ENABLE[side])
        # The exchange event closes at the deadline, with the flag, while a link is open after the deadline cycle
        open_at_deadline = int(active and last_marker > deadline)
        if active and last_marker == deadline:
            facts["last_marker_in_deadline_cycle"] += 1
        flags = {}
        lanes = {}
        for layer in range(case.layers):
            forwarded = []
            flags[layer] = {"t": 0, "d": 0}
            for cycle, half, index, word in ring_edge_words(registers, sector, layer, side, facts):
                link = 2 * layer + half
                reason = sector.cut.get((link, index))
                if not active:
                    assert reason is None, "an edge word is left out of an event that forwards nothing"
                    continue
                if reason is None:
                    assert cycle < deadline and len(forwarded) < limit
                    forwarded.append((cycle, half, word))
                else:
                    assert reason == (side, "d" if cycle >= deadline else "t")
                    assert reason[1] == "d" or len(forwarded) >= limit
                    flags[layer][reason[1]] = 1
                    seen_cut.add((link, index))
                    facts["cut_" + reason[1]] += 1
                    if reason[1] == "d" and cycle == deadline:
                        facts["cut_in_deadline_cycle"] += 1
            # Same-cycle pair at the last place: half-chamber 0 forwarded, half-chamber 1 truncated
            if forwarded and len(forwarded) == limit:
                last = forwarded[-1]
                if last[1] == 0 and any(cycle == last[0] and half == 1 and sector.cut.get((2 * layer + 1, index))
                                        for cycle, half, index, _ in ring_edge_words(registers, sector, layer, side)):
                    facts["tie_at_last_place"] += 1
            lanes[layer] = forwarded

        for layer in range(case.layers):
            beats = sector.beats[(side, layer)]
            kinds = "".join(beat[0] for beat in beats)
            assert kinds == "h" + "d" * (len(kinds) - 2) + "m", kinds
            for kind, word, half, parity, cycle in beats:
                assert (bin(word).count("1") + half + parity) % 2 == 1
                assert kind == "d" or half == 0
            cycles = [beat[4] for beat in beats]
            assert cycles == sorted(set(cycles)), "beats of a lane share a cycle"
            header, marker = beats[0][1], beats[-1][1]
            assert header == tt_ring.header_word(event.evnum) and cycles[0] <= event.pretrigger + 3
            data = beats[1:-1]
            assert [(beat[1], beat[2]) for beat in data] == [(word & ~0x1000, half) for _, half, word in lanes[layer]]
            for beat, (cycle, _, _) in zip(data, lanes[layer]):
                assert 0 < beat[4] - cycle <= bound, "data beat outside the forwarding bound"
            expected = tt_ring.marker_word(len(data), int(not sector.processed),
                                           int(not enable & tt_ring.OUTPUT_ENABLE[side]), flags[layer]["t"],
                                           open_at_deadline, registers[tt_gen.ADDR_CFG_ID])
            assert marker == expected, f"marker {marker:08x}, expected {expected:08x}"
            if active:
                assert cycles[-1] <= close + bound
                if open_at_deadline and not flags[layer]["d"]:
                    facts["deadline_flag_without_cut"] += 1
            facts["not_processed_marker"] += marker >> 30 & 1
            facts["disabled_marker"] += marker >> 29 & 1
            facts["data_beats"] += len(data)
    assert seen_cut == set(sector.cut), "a cut word is not an edge word of an enabled output"


def check_ring_receiving(case, event, number, sector):
    registers = case.registers[number]
    enable = registers[tt_ring.ADDR_XCHG_ENABLE]
    for side, neighbour, their_side in ((0, number - 1, 1), (1, number + 1, 0)):
        for layer in range(case.layers):
            got = sector.imports.get((side, layer), [])
            if not 0 <= neighbour < len(case.registers) or not sector.processed \
                    or not enable & tt_ring.INPUT_ENABLE[side]:
                assert not got, "imports into an event that awaits none"
                continue
            data = [beat for beat in event.sectors[neighbour].beats[(their_side, layer)] if beat[0] == "d"]
            expected = []
            for index, (_, word, half, _, _) in enumerate(data):
                (y, defl), saturated = ring_transform(registers, side, layer, word)
                expected.append((index, (word & ~0x1000) | side << 12, half, y, defl, saturated))
            assert got == expected, f"imports of sector {number} side {side} layer {layer}"


def check_ring_ownership(case, event, facts):
    for tid, (owners, guaranteed) in event.truth.items():
        hits = event.hits[tid]
        keepers = set()
        for number, sector in enumerate(event.sectors):
            if not sector.processed:
                continue
            sources = []
            for hit_sector, link, index in hits:
                if hit_sector == number:
                    if (link, index) not in sector.cut:
                        sources.append(link % 2)
                    continue
                side = 0 if hit_sector == number - 1 else 1 if hit_sector == number + 1 else None
                their = event.sectors[hit_sector]
                if side is None or (link, index) in their.cut:
                    continue
                word = their.words[link][index][1]
                forwarded = [beat[1] for beat in their.beats[(1 - side, link // 2)] if beat[0] == "d"]
                imported = [entry[1] for entry in sector.imports.get((side, link // 2), [])]
                if (word & ~0x1000) in forwarded and (word & ~0x1000) | side << 12 in imported:
                    sources.append(2 + side)
            if len(sources) < 4:
                continue
            local = sum(1 for source in sources if source < 2)
            imports = [source for source in sources if source >= 2]
            if not imports or local > len(imports) or (local == len(imports) and set(imports) == {3}):
                keepers.add(number)
        assert keepers == owners, f"event {event.evnum} track {tid}: owners {owners}, recomputed {keepers}"
        visible = len(hits) - sum(1 for sector, link, index in hits if (link, index) in event.sectors[sector].cut)
        if guaranteed and visible >= 4:
            assert len(owners) == 1, f"event {event.evnum} track {tid} is reported by {sorted(owners)}"
        sectors = sorted({sector for sector, _, _ in hits})
        if guaranteed and len(sectors) == 2 and owners:
            split = Counter(sector for sector, _, _ in hits)
            facts[f"crossing_{sectors[0]}{sectors[1]}_kept_by_{min(owners) - sectors[0]}"] += 1
            if split[sectors[0]] == split[sectors[1]]:
                facts["crossing_tie"] += 1


def check_ring_geometry():
    """Transform coefficients against the rotation, and the edge capacity of every layer count."""
    for layers in range(4, 9):
        geometry = tt_gen.Geometry(layers)
        options = argparse.Namespace(band=800, deadline=160, cfg_id=0, outer=False)
        assert tt_ring.forward_bound(layers) + 7 + tt_ring.edge_segs(layers) < 192
        for sector in range(tt_ring.SECTORS):
            settings = tt_ring.ring_settings(geometry, options, sector)
            for side, turn in ((0, -1), (1, +1)):
                for layer in range(layers):
                    edge = tt_ring.boundary_y(geometry, layer)
                    low, high = settings.bands[layer]
                    band = range(round(-edge), low + 1) if side == 1 else range(high, round(edge) + 1)
                    worst = 0.0
                    for y in band[::16]:
                        word = tt_gen.field_bits(y, 13)
                        (moved, _), _ = ring_transform(dict(settings.writes()), side, layer, word)
                        worst = max(worst, abs(moved - tt_ring.radial_move(geometry, layer, y, turn)))
                    assert worst < 3.0, f"transform of layer {layer} side {side} is {worst:.1f} steps off"


def ring_lane_expectations(case):
    """Hand-counted outcomes of the receiver lane cases."""
    limit = tt_ring.edge_segs(case.layers)
    order, loss = case.lanes["order"], case.lanes["loss"]
    assert order[3] == [31 + limit, 3, 0, 1, 2, 1, 0, 0, 0, 0, 0, 1], order[3]
    assert [close[1:3] for close in order[1]] == [
        (110, tt_ring.CLOSE_TRUNCATED), (412 + limit + 2, tt_ring.CLOSE_CAPACITY), (710, tt_ring.CLOSE_COUNT),
        (1010, tt_ring.CLOSE_PARITY), (1303, tt_ring.CLOSE_NOT_PROCESSED), (1605, tt_ring.CLOSE_PARITY),
        (1904, tt_ring.CLOSE_MISMATCH)]
    assert [entry[1] for entry in order[2] if entry[0] == 11] == list(range(limit))
    assert [entry[1] for entry in order[2] if entry[0] == 15] == [0, 1]
    assert loss[3] == [41, 3, 7, 0, 0, 1, 2, 3, 2, 1, 0, 0], loss[3]
    timeout = int(loss[0][3]) + tt_ring.queue_bound(case.layers, case.events_per_build)
    assert [close[:3] for close in loss[1]] == [
        (20, 102, tt_ring.CLOSE_PARITY), (21, 605, tt_ring.CLOSE_MISSING), (23, 910, tt_ring.CLOSE_FRAMING),
        (25, 1200 + timeout, 0), (26, 1600 + timeout, tt_ring.CLOSE_TIMEOUT), (2, 2207, tt_ring.CLOSE_DEADLINE),
        (28, 2600 + timeout, tt_ring.CLOSE_MISSING), (30, 3201, tt_ring.CLOSE_FRAMING),
        (31, 3602, tt_ring.CLOSE_FRAMING | tt_ring.CLOSE_PARITY), (32, 4004, tt_ring.CLOSE_PARITY)]
    assert [entry[:2] for entry in loss[2]] == [(23, 0), (25, 0), (26, 0), (26, 1), (2, 0), (2, 1), (32, 0)]
    assert case.lanes["saturation"][3][10] == 3 and case.lanes["saturation_low"][3][10] == 5
    disabled = case.lanes["disabled"]
    assert disabled[3] == [9, 1, 1, 0, 0, 0, 0, 2, 0, 0, 0, 0] and not disabled[1], disabled[3]
    distance = case.lanes["distance"]
    assert distance[3] == [7, 0, 0, 0, 0, 1, 1, 0, 1, 0, 0, 0], distance[3]
    assert [close[1:] for close in distance[1]] == [(105, tt_ring.CLOSE_MISSING, 1 << 1),
                                                    (605, tt_ring.CLOSE_DISABLED, 1 << 3)]


def check_ring_case(lines):
    case = read_ring(lines)
    facts = Counter()
    for event in case.events:
        for number, sector in enumerate(event.sectors):
            check_ring_sending(case, event, number, sector, facts)
            check_ring_receiving(case, event, number, sector)
        check_ring_ownership(case, event, facts)
    ring_lane_expectations(case)
    return case, facts


def check_ring():
    check_ring_geometry()
    text = RING_CASE.read_text()
    command = shlex.split(text.splitlines()[0].split(";")[0].removeprefix("# generated by "))
    assert command[1] == tt_ring.GENERATOR
    header = " ".join(command[:2]) + " " + shlex.join(command[2:])
    regenerated = tt_ring.generate(tt_ring.parse_args(command[2:]), header)
    assert "\n".join(regenerated) + "\n" == text, f"{RING_CASE.name} differs from what its command line writes"
    _, facts = check_ring_case(text.splitlines())

    # The committed case must reach every rule it was planned for
    needed = ["word_on_band_limit", "edge_word_with_bad_parity", "edge_word_past_capacity", "cut_t", "cut_d",
              "cut_in_deadline_cycle", "tie_at_last_place", "deadline_flag_without_cut",
              "last_marker_in_deadline_cycle", "not_processed_marker",
              "disabled_marker", "crossing_01_kept_by_0", "crossing_01_kept_by_1", "crossing_12_kept_by_0",
              "crossing_12_kept_by_1", "crossing_tie"]
    missing = [name for name in needed if not facts[name]]
    assert not missing, f"{RING_CASE.name} does not reach {', '.join(missing)}"
    return facts


def main():
    check_helix()
    float_worst = check_float_fit()
    integer_worst = check_integer_fit()
    check_tables()
    check_case()
    facts = check_ring()
    print(f"float fit within {100 * float_worst:.2f}% of the generated pt, "
          f"fixed point within {integer_worst:.4f} c/GeV of the float fit")
    print(f"{RING_CASE.name}: {facts['data_beats']} data beats, {facts['cut_t']} words truncated, "
          f"{facts['cut_d']} after the deadline, {facts['crossing_tie']} crossing ties")
    print("GENERATOR SELF-CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
