#!/usr/bin/env python3
"""Tisdale-CJT jet finder check with SciPy window filters"""

import argparse
import sys

import numpy as np
from scipy import ndimage

from tcj_dump import et_bin, load_events

MIN_EVALUATED = 0.2


def calibrate(event):
    """Calibrated towers in 1/64 GeV and their saturation bits."""
    raw = event.raw_et
    gain = np.take_along_axis(event.cal_gain, et_bin(raw), axis=1)
    gain[event.cal_bad, :] = 512
    dead = event.mask & ~event.cal_bad[:, None]
    c = np.where(dead, 0, (raw * gain + 8) >> 4)
    return c.astype(np.int64), (raw == 511) & ~dead


def pad_eta(values, pad):
    """Zero rows above and below, so that wrapping only acts in phi."""
    return np.pad(values, ((pad, pad), (0, 0)))


def expected_jets(event):
    """Top N_JET jets from SciPy local maxima, or None when a tie decides the list."""
    n_eta = event.n_eta
    width = event.jet_win
    half = (width - 1) // 2
    pad = half + 2
    c, saturated = calibrate(event)
    crop = slice(pad, pad + n_eta)

    # Sum windows, annuli and their areas
    cp = pad_eta(c, pad)
    inside = pad_eta(np.ones_like(c), pad)
    box = np.ones((width, width), dtype=np.int64)
    ring = np.ones((width + 2, width + 2), dtype=np.int64)
    s = ndimage.convolve(cp, box, mode="wrap")[crop]
    a = ndimage.convolve(cp, ring, mode="wrap")[crop] - s
    n_jet = ndimage.convolve(inside, box, mode="wrap")[crop]
    n_annulus = ndimage.convolve(inside, ring, mode="wrap")[crop] - n_jet
    window_saturated = ndimage.maximum_filter(pad_eta(saturated.astype(np.int64), pad), size=width,
                                              mode="wrap")[crop]

    # Find local maxima, strict and tied
    others = np.ones((width, width), dtype=bool)
    others[half, half] = False
    neighbour_max = ndimage.maximum_filter(cp, footprint=others, mode="wrap")[crop]
    assert np.array_equal(np.maximum(neighbour_max, c),
                          ndimage.maximum_filter(cp, size=width, mode="wrap")[crop])
    threshold = max(event.thr["jet_seed_thr"], 1)
    strict = (c > neighbour_max) & (c >= threshold)
    tied = (c == neighbour_max) & (c >= threshold)

    # Compute jet ET with the integer rules
    k = (2048 * n_jet + n_annulus) // (2 * n_annulus)
    energy = np.maximum(0, 4 * s - ((a * k) >> 8))
    jet_bin = et_bin(np.minimum(energy >> 8, 511))
    gain = np.take_along_axis(event.jet_gain, jet_bin, axis=1)
    gain[event.jet_bad, :] = 512
    et = np.minimum(65535, (energy * gain + 16384) >> 15)
    et = np.where(window_saturated > 0, 65535, et)
    eta_index = np.arange(n_eta)[:, None]
    edge = (eta_index - half < 0) | (eta_index + half > n_eta - 1)
    quality = (window_saturated > 0).astype(np.int64) | (edge.astype(np.int64) << 1)

    def ranked(selection):
        rows = [(-int(et[e, p]), e * event.n_phi + p, int(e), int(p)) for e, p in zip(*np.nonzero(selection))]
        return sorted(rows)

    strict_list = ranked(strict)
    tied_list = ranked(tied)
    if tied_list:
        if len(strict_list) < event.n_jet or tied_list[0] < strict_list[event.n_jet - 1]:
            return None

    words = []
    for rank in range(event.n_jet):
        if rank >= len(strict_list):
            words.append(0)
            continue
        _, _, e, p = strict_list[rank]
        words.append(int(et[e, p]) | (e << 16) | (p << 22) | (int(quality[e, p]) << 29))
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()

    events = load_events(args.dump, "jet_scipy")
    if events is None:
        return 1

    evaluated = skipped = mismatched = jets_checked = 0
    for number, event in enumerate(events):
        expected = expected_jets(event)
        if expected is None:
            skipped += 1
            continue
        evaluated += 1
        seen = [jet["word"] for jet in event.jets()]
        jets_checked += sum(1 for word in expected if word)
        if seen != expected:
            mismatched += 1
            if mismatched <= 10:
                rank = next(i for i in range(len(seen)) if seen[i] != expected[i])
                print(f"  event {number}: jet {rank} seen {seen[rank]:08x}, SciPy {expected[rank]:08x}")
        if (number + 1) % 500 == 0:
            print(f"jet_scipy: {number + 1} events checked")

    share = evaluated / len(events)
    print("jet_scipy: results")
    print(f"  {'events':<28} {len(events):>6}")
    print(f"  {'tie-free, evaluated':<28} {evaluated:>6} ({100.0 * share:.1f}%, at least {100.0 * MIN_EVALUATED:.0f}%)")
    print(f"  {'skipped for a deciding tie':<28} {skipped:>6}")
    print(f"  {'jets compared':<28} {jets_checked:>6}")
    print(f"  {'events with a mismatch':<28} {mismatched:>6}")
    failed = mismatched > 0 or evaluated == 0 or jets_checked == 0 or share < MIN_EVALUATED
    print(f"jet_scipy: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
