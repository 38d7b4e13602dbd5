#!/usr/bin/env python3
import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tt_gen  # noqa: E402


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


def main():
    check_helix()
    float_worst = check_float_fit()
    integer_worst = check_integer_fit()
    check_tables()
    check_case()
    print(f"float fit within {100 * float_worst:.2f}% of the generated pt, "
          f"fixed point within {integer_worst:.4f} c/GeV of the float fit")
    print("GENERATOR SELF-CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
