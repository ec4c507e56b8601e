#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import wac_geometry as geo

FIELDS = ("tag", "seq", "mask", "region", "u", "v", "rho", "z0", "rho_grid", "z0_grid")
LIMIT = 1 << 17  # signed 18-bit track fields


def parse(line):
    tokens = line.split()
    if not tokens or tokens[0] != "track":
        raise ValueError("not a track line")
    fields = dict(token.split("=", 1) for token in tokens[1:])
    if set(fields) != set(FIELDS):
        raise ValueError("fields differ from " + " ".join(FIELDS))
    track = {name: int(fields[name]) for name in ("mask", "region", "rho", "z0", "rho_grid", "z0_grid")}
    track["u"] = np.array([int(x) for x in fields["u"].split(",")], dtype=float)
    track["v"] = np.array([int(x) for x in fields["v"].split(",")], dtype=float)
    if len(track["u"]) != geo.NUM_LAYERS or len(track["v"]) != geo.NUM_LAYERS:
        raise ValueError("u and v need six values")
    if track["mask"] not in geo.FIT_MASKS or not 0 <= track["region"] < geo.NUM_REGIONS:
        raise ValueError("mask or region out of range")
    track["name"] = f"tag {fields['tag']} seq {fields['seq']}"
    return track


# Weighted least squares over the layers of the mask
def solve(model, weight, values):
    rows = weight > 0
    scale = np.sqrt(weight[rows])
    solution, _, _, _ = np.linalg.lstsq(model[rows] * scale[:, None], values[rows] * scale, rcond=None)
    return solution


def reference(track):
    model_rphi, weight_rphi, model_rz, weight_rz = geo.fit_model(track["mask"], track["region"])
    _, drho = solve(model_rphi, weight_rphi, track["u"])
    dz0, _ = solve(model_rz, weight_rz, track["v"])
    rho = min(max(track["rho_grid"] + drho, -LIMIT), LIMIT - 1)
    z0 = min(max(track["z0_grid"] + dz0, -LIMIT), LIMIT - 1)
    return rho, z0


def main():
    parser = argparse.ArgumentParser(description="Fitter results against a double-precision least-squares fit")
    parser.add_argument("dump", help="fit dump written by the scoreboard (+FIT_DUMP)")
    parser.add_argument("--min-tracks", type=int, default=1, help="fewest tracks for a pass")
    parser.add_argument("--tolerance", type=float, default=2.0, help="largest difference, LSB")
    args = parser.parse_args()

    failures = 0
    tracks = 0
    worst_rho = 0.0
    worst_z0 = 0.0
    try:
        with open(args.dump) as handle:
            lines = handle.readlines()
    except OSError as error:
        print(f"FAIL fit_check: {error}")
        return 1

    for number, line in enumerate(lines, start=1):
        if not line.strip():
            continue
        try:
            track = parse(line)
        except ValueError as error:
            print(f"FAIL fit_check: line {number} not parsed ({error})")
            failures += 1
            continue
        tracks += 1
        rho, z0 = reference(track)
        diff_rho = abs(track["rho"] - rho)
        diff_z0 = abs(track["z0"] - z0)
        worst_rho = max(worst_rho, diff_rho)
        worst_z0 = max(worst_z0, diff_z0)
        if diff_rho > args.tolerance or diff_z0 > args.tolerance:
            failures += 1
            print(f"FAIL fit_check: line {number} ({track['name']}, mask {track['mask']:02x}): "
                  f"rho {track['rho']} against {rho:.2f}, z0 {track['z0']} against {z0:.2f}")

    if tracks < args.min_tracks:
        print(f"FAIL fit_check: {tracks} tracks, at least {args.min_tracks} needed")
        failures += 1
    verdict = "FAIL" if failures else "PASS"
    print(f"{verdict} fit_check: {tracks} tracks, largest difference rho {worst_rho:.2f} "
          f"z0 {worst_z0:.2f} LSB, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
