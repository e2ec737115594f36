#!/usr/bin/env python3
"""Tisdale-CJT MET and jet accuracy against a double-precision model"""

import argparse
import math
import sys

import numpy as np

from tcj_dump import et_bin, load_events

MET_MIN_GEV = 20.0
MET_TOL_GEV = 1.0
MET_TOL_RAD = 0.03
MET_TARGET = 99.5
JET_MIN_GEV = 20.0
JET_TOL = 0.015
JET_TARGET = 99.0


def calibrate(event):
    """Towers in GeV with the LUT gains applied exactly."""
    raw = event.raw_et
    gain = np.take_along_axis(event.cal_gain, et_bin(raw), axis=1).astype(float)
    gain[event.cal_bad, :] = 512.0
    gev = raw * 0.5 * gain / 512.0
    mask = event.mask & ~event.cal_bad[:, None]
    gev[mask] = 0.0
    return gev


def missing_et(event, gev):
    phi = (np.arange(event.n_phi) + 0.5) * 2.0 * math.pi / event.n_phi
    x = -np.sum(gev * np.cos(phi)[None, :])
    y = -np.sum(gev * np.sin(phi)[None, :])
    return math.hypot(x, y), math.atan2(y, x) % (2.0 * math.pi)


def extend(values, pad):
    """Zero rows outside the eta range and wrapped columns in phi."""
    rows = np.pad(values, ((pad, pad), (0, 0)))
    return np.concatenate([rows[:, -pad:], rows, rows[:, :pad]], axis=1)


def window_sum(extended, half, n_eta, n_phi, pad):
    strips = sum(extended[pad + de:pad + de + n_eta] for de in range(-half, half + 1))
    return sum(strips[:, pad + dp:pad + dp + n_phi] for dp in range(-half, half + 1))


def plateau_seeds(peak, half):
    """Lowest-index peak of every set of peaks linked within half in eta and wrapped phi."""
    n_eta, n_phi = peak.shape
    seen = np.zeros_like(peak)
    seed = np.zeros_like(peak)
    for eta, phi in zip(*np.nonzero(peak)):
        if seen[eta, phi]:
            continue
        seed[eta, phi] = True
        seen[eta, phi] = True
        stack = [(eta, phi)]
        while stack:
            e, p = stack.pop()
            for row in range(max(0, e - half), min(n_eta, e + half + 1)):
                for dp in range(-half, half + 1):
                    column = (p + dp) % n_phi
                    if peak[row, column] and not seen[row, column]:
                        seen[row, column] = True
                        stack.append((row, column))
    return seed


def jets(event, gev):
    """Seeds and jet ET in GeV, keyed by (eta, phi)."""
    n_eta, n_phi = event.n_eta, event.n_phi
    half = (event.jet_win - 1) // 2
    pad = half + 1
    extended = extend(gev, pad)

    # Find peaks, towers with no tower of their window above them
    threshold = max(event.thr["jet_seed_thr"] / 64.0, 1e-12)
    peak = gev >= threshold
    for de in range(-half, half + 1):
        for dp in range(-half, half + 1):
            peak &= gev >= extended[pad + de:pad + de + n_eta, pad + dp:pad + dp + n_phi]
    seed = plateau_seeds(peak, half)

    # Sum the window and the annulus
    inside = extend(np.ones_like(gev), pad)
    s = window_sum(extended, half, n_eta, n_phi, pad)
    a = window_sum(extended, half + 1, n_eta, n_phi, pad) - s
    area_jet = window_sum(inside, half, n_eta, n_phi, pad)
    area_annulus = window_sum(inside, half + 1, n_eta, n_phi, pad) - area_jet

    out = {}
    for eta, phi in zip(*np.nonzero(seed)):
        energy = max(0.0, s[eta, phi] - a[eta, phi] * area_jet[eta, phi] / area_annulus[eta, phi])
        gain = 512.0
        if not event.jet_bad[eta]:
            gain = float(event.jet_gain[eta, et_bin(min(int(energy), 511))])
        out[(int(eta), int(phi))] = energy * gain / 512.0
    return out


def angle_difference(a, b):
    return abs((a - b + math.pi) % (2.0 * math.pi) - math.pi)


def result_row(measure, count, good, target):
    """Print the share of a measure within its tolerance, and whether it meets the target."""
    share = 100.0 * good / count
    print(f"  {measure:<34} {count:>6} {share:>7.2f}% {target:>7.1f}%")
    return share >= target


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()

    events = load_events(args.dump, "accuracy")
    if events is None:
        return 1

    met_count = met_good = 0
    jet_count = jet_good = jet_unmatched = jet_saturated = 0
    worst_met = (0.0, 0.0)
    shown = 0
    for number, event in enumerate(events):
        gev = calibrate(event)
        sums = event.sums()

        # Compare MET above 20 GeV
        met, met_phi = missing_et(event, gev)
        if met > MET_MIN_GEV:
            met_count += 1
            seen = sums["met"] * 0.25
            seen_phi = sums["met_phi"] * 2.0 * math.pi / 1024.0
            error = abs(seen - met)
            error_phi = angle_difference(seen_phi, met_phi)
            worst_met = (max(worst_met[0], error), max(worst_met[1], error_phi))
            if error <= MET_TOL_GEV and error_phi <= MET_TOL_RAD:
                met_good += 1
            elif shown < 10:
                shown += 1
                print(f"  event {number}: MET {seen:.2f} GeV at {seen_phi:.4f} rad, "
                      f"double {met:.2f} GeV at {met_phi:.4f} rad")

        # Compare reported jets above 20 GeV by seed position
        reference = jets(event, gev)
        for jet in event.jets():
            if jet["word"] == 0 or jet["et"] * 0.25 <= JET_MIN_GEV:
                continue
            if jet["quality"] & 1:
                jet_saturated += 1
                continue
            jet_count += 1
            expected = reference.get((jet["eta"], jet["phi"]))
            seen = jet["et"] * 0.25
            if expected is None:
                jet_unmatched += 1
                ok = False
            else:
                ok = abs(seen - expected) <= JET_TOL * expected
            jet_good += ok
            if not ok and shown < 10:
                shown += 1
                print(f"  event {number}: jet at eta {jet['eta']} phi {jet['phi']} {seen:.2f} GeV, "
                      f"double {'no seed' if expected is None else f'{expected:.3f} GeV'}")
        if (number + 1) % 500 == 0:
            print(f"accuracy: {number + 1} events compared")

    failed = False
    print("accuracy: results")
    print(f"  {'measure':<34} {'count':>6} {'within':>8} {'target':>8}")
    if met_count:
        failed |= not result_row("MET within 1 GeV and 0.03 rad", met_count, met_good, MET_TARGET)
        print(f"  worst MET error {worst_met[0]:.3f} GeV, {worst_met[1]:.4f} rad")
    else:
        print("  MET: no event above 20 GeV, cannot evaluate")
        failed = True
    if jet_count:
        failed |= not result_row("jet ET within 1.5%", jet_count, jet_good, JET_TARGET)
        print(f"  unmatched seeds {jet_unmatched}, saturated jets left out {jet_saturated}")
    else:
        print("  jets: no unsaturated jet above 20 GeV, cannot evaluate")
        failed = True
    print(f"accuracy: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
