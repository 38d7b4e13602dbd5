#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tt_gen  # noqa: E402

ACCURACY_LIMIT = 0.01  # c/GeV on 1/pt
ACCURACY_PT_MIN = 1.0
EFFICIENCY_PT_MIN = 3.0
EFFICIENCY_LAYERS_MIN = 5
EFFICIENCY_TARGET = 0.95
SHARED_MIN = 4
FOREIGN_MAX = 1
LATENCY_SEGMENTS = 32  # segments per link up to which the shorter limit applies
LATENCY_LIMIT = 192
FULL_LATENCY_LIMIT = 1600


class FormatError(Exception):
    pass


@dataclass
class CaseEvent:
    evnum: int
    words: dict = field(default_factory=dict)  # link: data words in order
    truth: dict = field(default_factory=dict)  # track id: (charge, pt, phi0, layers)
    hits: dict = field(default_factory=dict)  # track id: set of (link, index)


@dataclass
class Case:
    layers: int = 0
    tilt: dict = field(default_factory=dict)  # (layer, padrow): entry
    events: dict = field(default_factory=dict)


# PARSERS
def read_case(path):
    case = Case()
    current = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        try:
            key = words[0]
            if key == "build":
                case.layers = int(words[1])
            elif key == "apb":
                address, data = int(words[1], 16), int(words[2], 16)
                if tt_gen.ADDR_TILT <= address < tt_gen.ADDR_FIT:
                    offset = address - tt_gen.ADDR_TILT
                    case.tilt[(offset // 64, offset % 64 // 4)] = tt_gen.signed_bits(data, 16)
            elif key == "event":
                current = CaseEvent(int(words[1]))
                case.events[current.evnum] = current
            elif key == "w":
                link, data = int(words[1]), int(words[2], 16)
                if tt_gen.field_bits(data, 13) != tt_gen.MARKER_Y:
                    current.words.setdefault(link, []).append(data)
            elif key == "truth":
                current.truth[int(words[1])] = (int(words[2]), float(words[3]), float(words[4]), int(words[5]))
            elif key == "hit":
                current.hits.setdefault(int(words[1]), set()).add((int(words[2]), int(words[3])))
            elif key == "end":
                current = None
            else:
                raise ValueError(key)
        except (ValueError, IndexError, AttributeError) as error:
            raise FormatError(f"{path}:{number}: cannot parse '{line}' ({error})") from None
    if case.layers == 0:
        raise FormatError(f"{path}: no build line")
    return case


def read_results(path):
    tracks = []
    events = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "trk":
                hits = set()
                for item in words[3:]:
                    link, index = item.split(":")
                    hits.add((int(link), int(index)))
                tracks.append((int(words[1]), int(words[2]), hits))
            elif words[0] == "ev":
                events[int(words[1])] = tuple(int(value) for value in words[2:5])
                if len(words) != 5:
                    raise ValueError("field count")
            else:
                raise ValueError(words[0])
        except (ValueError, IndexError) as error:
            raise FormatError(f"{path}:{number}: cannot parse '{line}' ({error})") from None
    return tracks, events


# FLOAT FIT
def float_track(geometry, case, event, hits):
    mask = 0
    y_prime = np.zeros(geometry.layers)
    for link, index in hits:
        layer = link // 2
        word = event.words[link][index]
        y = tt_gen.signed_bits(word, 13)
        padrow = word >> 20 & 0xF
        mask |= 1 << layer
        y_prime[layer] = (y + case.tilt.get((layer, padrow), 0)) * tt_gen.Y_STEP
    qpt = tt_gen.float_qpt(geometry, mask, y_prime)
    return qpt


def check_accuracy(geometry, case, tracks):
    worst = 0.0
    worst_track = None
    compared = 0
    failures = []
    for evnum, qpt, hits in tracks:
        event = case.events.get(evnum)
        if event is None:
            raise FormatError(f"track of event {evnum}, which is not in the case file")
        for link, index in hits:
            if index >= len(event.words.get(link, [])):
                raise FormatError(f"event {evnum} has no word {link}:{index}")
        reference = float_track(geometry, case, event, hits)
        if reference == 0.0 or 1.0 / abs(reference) < ACCURACY_PT_MIN:
            continue
        compared += 1
        delta = abs(qpt / 4096 - reference)
        if delta > worst:
            worst, worst_track = delta, (evnum, qpt, reference)
        if delta > ACCURACY_LIMIT:
            failures.append((evnum, qpt, reference, delta))
    return compared, worst, worst_track, failures


# EFFICIENCY
def classify(truth_hits, tracks):
    best = None
    for hits in tracks:
        shared = len(truth_hits & hits)
        foreign = len(hits - truth_hits)
        if shared >= SHARED_MIN and foreign <= FOREIGN_MAX:
            return None
        if shared and (best is None or shared > best[0]):
            best = (shared, foreign)
    if best is None:
        return "no reported track holds its segments"
    return f"best reported track holds {best[0]} of its segments and {best[1]} foreign"


def check_efficiency(case, tracks, events):
    by_event = {}
    for evnum, _, hits in tracks:
        by_event.setdefault(evnum, []).append(hits)
    eligible = 0
    misses = []
    for evnum, event in sorted(case.events.items()):
        for tid, (charge, pt, _, layers) in sorted(event.truth.items()):
            if pt < EFFICIENCY_PT_MIN or layers < EFFICIENCY_LAYERS_MIN:
                continue
            eligible += 1
            if evnum not in events:
                misses.append((evnum, tid, charge, pt, layers, "event missing from the results"))
                continue
            reason = classify(event.hits.get(tid, set()), by_event.get(evnum, []))
            if reason:
                misses.append((evnum, tid, charge, pt, layers, reason))
    return eligible, misses


def main(argv=None):
    parser = argparse.ArgumentParser(description="Checks q/pt accuracy and track efficiency of a case run.")
    parser.add_argument("case", help="case file written by tt_gen.py")
    parser.add_argument("results", help="results file written by the testbench")
    options = parser.parse_args(argv)

    try:
        case = read_case(options.case)
        tracks, events = read_results(options.results)
        geometry = tt_gen.Geometry(case.layers)
        missing = sorted(set(case.events) - set(events))
        compared, worst, worst_track, failures = check_accuracy(geometry, case, tracks)
        eligible, misses = check_efficiency(case, tracks, events)
    except FileNotFoundError as error:
        print(f"FAIL: {error.filename} not found")
        return 1
    except FormatError as error:
        print(f"FAIL: {error}")
        return 1

    ok = True
    print(f"case {options.case}: {len(case.events)} events, {len(events)} in the results, {len(tracks)} tracks")
    if missing:
        print(f"FAIL: {len(missing)} events have no ev line, first {missing[0]}")
        ok = False
    # Latency
    for name, dense, limit in (("up to", False, LATENCY_LIMIT), ("over", True, FULL_LATENCY_LIMIT)):
        latencies = {evnum: value[0] for evnum, value in events.items()
                     if (value[2] > LATENCY_SEGMENTS) == dense}
        found = f"max {max(latencies.values())} cycles in {len(latencies)} events" if latencies else "no event"
        print(f"latency, {name} {LATENCY_SEGMENTS} segments per link: {found} (required at most {limit})")
        for evnum, latency in sorted(latencies.items()):
            if latency > limit:
                print(f"  MISS latency: event {evnum} {latency} cycles")
                ok = False
    if events:
        late = sum(value[1] for value in events.values())
        occupancy = max(value[2] for value in events.values())
        print(f"late flag: {late} events late, up to {occupancy} segments per link; not checked here, "
              f"the testbench compares it with BUDGET")

    # Accuracy
    print(f"accuracy: {compared} tracks with float pt >= {ACCURACY_PT_MIN} GeV/c, "
          f"max |delta(1/pt)| {worst:.5f} c/GeV (limit {ACCURACY_LIMIT})")
    if worst_track:
        print(f"  worst: event {worst_track[0]} qpt {worst_track[1]} ({worst_track[1] / 4096:+.5f}) "
              f"float {worst_track[2]:+.5f} c/GeV")
    for evnum, qpt, reference, delta in failures:
        print(f"  MISS accuracy: event {evnum} qpt {qpt} float {reference:+.5f} delta {delta:.5f}")
    if compared == 0:
        print("FAIL: no track to compare")
        ok = False
    elif failures:
        ok = False

    # Efficiency
    found = eligible - len(misses)
    efficiency = found / eligible if eligible else 0.0
    print(f"efficiency: {found} of {eligible} truth tracks with pt >= {EFFICIENCY_PT_MIN} GeV/c on "
          f">= {EFFICIENCY_LAYERS_MIN} layers = {100 * efficiency:.2f}% (target {100 * EFFICIENCY_TARGET:.0f}%)")
    print(f"  a truth track counts as found when a reported track holds at least {SHARED_MIN} of its "
          f"segments and at most {FOREIGN_MAX} foreign segment")
    for evnum, tid, charge, pt, layers, reason in misses:
        print(f"  MISS efficiency: event {evnum} track {tid} charge {charge:+d} pt {pt:.3f} "
              f"layers {layers}: {reason}")
    if case.layers < EFFICIENCY_LAYERS_MIN:
        print(f"  the efficiency target does not apply to a {case.layers}-layer build")
    elif eligible == 0:
        print("FAIL: no truth track qualifies for the efficiency")
        ok = False
    elif efficiency < EFFICIENCY_TARGET:
        ok = False

    print("PHYSICS PASSED" if ok else "PHYSICS FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
