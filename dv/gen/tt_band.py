#!/usr/bin/env python3
import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tt_gen  # noqa: E402
import tt_ring  # noqa: E402

PT_NEED = 3.0
LAYERS_NEED = 5
# Sides that face a neighbour in the ring, as (sector, side), then the lower output of sector 0,
# which is enabled with nothing behind it and still flags its own sector
FACING = ((0, tt_ring.UPPER), (1, tt_ring.LOWER), (1, tt_ring.UPPER), (2, tt_ring.LOWER))
BANDS = FACING + ((0, tt_ring.LOWER),)


def boundary_distance(geometry, layer, y):
    """Steps from the sector boundary to a word of the layer, in its own sector's frame."""
    return tt_ring.boundary_y(geometry, layer) - abs(y)


# BAND WIDTH
def need_widths(geometry, options, samples):
    """Distance from the boundary of every hit of boundary tracks above PT_NEED, per layer."""
    rng = np.random.default_rng(tt_gen.stable_seed(f"band-need-{geometry.layers}"))
    spectrum = argparse.Namespace(**vars(options))
    spectrum.pt_min = max(PT_NEED, options.pt_min)
    distances = [[] for _ in range(geometry.layers)]
    tracks = 0
    tid = 0
    while tracks < samples:
        side = tt_ring.LOWER if tid % 2 else tt_ring.UPPER
        track = tt_ring.crossing_track(rng, geometry, tid, spectrum, side)
        tid += 1
        hits = []
        for layer in range(geometry.layers):
            sector = tt_ring.hit_sector(geometry, track, layer)
            if sector is None:
                continue
            segment = tt_gen.measure(geometry, tt_ring.frame_track(track, sector), layer, rng, spectrum)
            if segment is not None:
                hits.append((sector, layer, segment.y))
        if len(hits) < min(LAYERS_NEED, geometry.layers) or len({sector for sector, _, _ in hits}) != 2:
            continue
        tracks += 1
        for _, layer, y in hits:
            distances[layer].append(boundary_distance(geometry, layer, y))
    return distances


# OCCUPANCY
def band_counts(geometry, options, events, widths):
    """Words within the given width of the boundary on every facing side and layer, per event."""
    rng = np.random.default_rng(tt_gen.stable_seed(options.seed_name))
    settings = [tt_ring.ring_settings(geometry, options, sector) for sector in range(tt_ring.SECTORS)]
    counts = np.zeros((events, len(BANDS), geometry.layers), dtype=int)
    next_tid = 0
    for number in range(events):
        event, next_tid = tt_ring.make_event(rng, geometry, options, settings, number, number, next_tid)
        for place, (sector, side) in enumerate(BANDS):
            for word in event.sectors[sector].words:
                if word.index >= options.segs_per_link or not word.good:
                    continue
                if tt_ring.edge_side(settings[sector], word) != side:
                    continue
                y = tt_gen.signed_bits(word.word, 13)
                if boundary_distance(geometry, word.layer, y) <= widths[word.layer]:
                    counts[number, place, word.layer] += 1
    return counts


def flagged_share(counts, limit):
    """Sector events of the noise case that a cut inside the width flags, with its enables."""
    over = (counts > limit).any(axis=2)
    # Sector 0 takes the lower band of sector 1, sector 2 the upper, and sector 1 both of its
    # neighbours' facing bands
    sector0 = over[:, 0] | over[:, 1] | over[:, 4]
    sector1 = over[:, 0] | over[:, 1] | over[:, 2] | over[:, 3]
    sector2 = over[:, 2] | over[:, 3]
    return int(sector0.sum() + sector1.sum() + sector2.sum()), 3 * counts.shape[0]


def report(layers, options, samples, events):
    geometry = tt_gen.Geometry(layers)
    tables = tt_gen.build_tables(geometry, options)
    limit = tt_ring.edge_segs(layers)
    distances = need_widths(geometry, options, samples)
    need = [int(math.ceil(max(values) / 10.0)) * 10 for values in distances]
    window = [need[layer] + tables.dy[layer] for layer in range(layers)]
    full = [options.band] * layers

    print(f"layers {layers}, EDGE_SEGS {limit}, {samples} boundary tracks with pt >= {PT_NEED} GeV/c "
          f"on >= {min(LAYERS_NEED, layers)} layers, {events} events of {options.noise} noise segments per sector")
    print("  layer  boundary  hits  p99.9  max  need  DY  need+DY")
    for layer in range(layers):
        values = np.array(distances[layer])
        print(f"  {layer:5d}  {tt_ring.boundary_y(geometry, layer):8.0f}  {len(values):4d}  "
              f"{np.quantile(values, 0.999):5.0f}  {values.max():3.0f}  {need[layer]:4d}  "
              f"{tables.dy[layer]:2d}  {window[layer]:7d}")
    print("  need limit |y| per layer: " + ",".join(str(round(tt_ring.boundary_y(geometry, layer)) - need[layer])
                                                   for layer in range(layers)))

    for name, widths in (("need", need), ("need+DY", window), ("band", full)):
        counts = band_counts(geometry, options, events, widths)
        per_layer = counts[:, :len(FACING)].reshape(-1, layers)
        flagged, total = flagged_share(counts, limit)
        over = (per_layer > limit).mean()
        print(f"  {name:8s} words per layer and side: mean {per_layer.mean():.2f}, "
              f"95th percentile {np.quantile(per_layer, 0.95):.0f}, max {per_layer.max()}, "
              f"above EDGE_SEGS {100 * over:.2f}%; flagged sector events {flagged} of {total} "
              f"({100 * flagged / total:.1f}%)")
        print("           mean per layer " + " ".join(f"{value:.2f}" for value in per_layer.mean(axis=0))
              + ", 95th percentile per layer "
              + " ".join(f"{np.quantile(per_layer[:, layer], 0.95):.0f}" for layer in range(layers)))
    return need


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Band width that boundary tracks need and the occupancy of such a band in the ring noise case. "
                    "Options not listed here are those of tt_ring.py.")
    parser.add_argument("--band-layers", default="4,6,8", help="layer counts to measure")
    parser.add_argument("--samples", type=int, default=20000, help="boundary tracks per layer count")
    parser.add_argument("--occupancy-events", type=int, default=500, help="ring events per layer count")
    known, rest = parser.parse_known_args(sys.argv[1:] if argv is None else argv)
    for layers in (int(value) for value in known.band_layers.split(",")):
        options = tt_ring.parse_args(rest + ["--layers", str(layers), "--out", "-"])
        report(layers, options, known.samples, known.occupancy_events)
    return 0


if __name__ == "__main__":
    sys.exit(main())
