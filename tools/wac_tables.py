#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

import wac_geometry as geo


# TABLE IMAGES
def param_words():
    words = [0] * 48
    words[0] = 0b111
    for pair in range(3):
        words[1 + pair] = geo.seed_window(pair)
    words[4] = geo.W_IN
    words[5] = geo.NHIT_HIGH | (geo.NHIT_LOW << 4) | (geo.PT_HALF_WIDTH << 8)
    words[6] = geo.N_SHARED
    words[7] = geo.Z0_MIN_MM & 0xFFF
    words[8] = geo.Z0_MAX_MM & 0xFFF
    words[9] = geo.SECTOR_UNITS
    words[10] = geo.HOME_LO
    words[11] = geo.HOME_HI
    for layer in range(geo.NUM_LAYERS):
        words[12 + layer] = geo.tolerance(layer) | (geo.z_tolerance(layer) << 16)
        words[18 + layer] = geo.max_width(layer)
    for side in range(2):
        for level, pt_gev in enumerate(geo.PT_LIMITS_GEV):
            words[24 + 4 * side + level] = geo.pt_limit(pt_gev)
    for disk in range(geo.NUM_DISKS):
        words[32 + disk] = geo.disk_tolerance(disk)
        words[37 + disk] = geo.disk_max_width(disk)
    return words


def geom_words(sector):
    origin = geo.geometry_table(sector)
    words = [0] * 96
    for layer in range(geo.NUM_LAYERS):
        for module in range(geo.MODULES[layer]):
            entry = 8 * layer + module
            words[2 * entry] = (geo.pitch_fixed(layer) << 16) | int(origin[layer, module])
            words[2 * entry + 1] = ((geo.SEG_LEN_MM << 20) | ((geo.Z_ORIGIN_MM & 0xFFF) << 8)
                                    | geo.row_offset(layer))
    return words


def nbr_words(sector):
    origin = geo.neighbor_table(sector)
    words = [0] * 96
    for side in range(2):
        for layer in range(geo.NUM_LAYERS):
            for module in range(8):
                words[48 * side + 8 * layer + module] = int(origin[side, layer, module])
    return words


def rphi_words():
    return [geo.rphi_const(layer, c) & 0xFFFF
            for layer in range(geo.NUM_LAYERS) for c in range(geo.NUM_GRID)]


def seed_words():
    return [geo.seed_const(pair, c) & 0xFFFF for pair in range(3) for c in range(geo.NUM_GRID)]


def rz_words():
    return [geo.rz_const(layer, t) & 0xFFFF
            for layer in range(geo.NUM_LAYERS) for t in range(geo.NUM_GRID)]


# FIT TABLES
# Solution rows of every entry, in the order phi0, rho, z0, cot
def fit_solutions():
    rows = np.zeros((4, geo.NUM_REGIONS * len(geo.FIT_MASKS), geo.NUM_LAYERS))
    for region in range(geo.NUM_REGIONS):
        for mask in geo.FIT_MASKS:
            entry = geo.fit_entry(mask, region)
            model_rphi, weight_rphi, model_rz, weight_rz = geo.fit_model(mask, region)
            rows[0:2, entry] = geo.fit_solution(model_rphi, weight_rphi)
            rows[2:4, entry] = geo.fit_solution(model_rz, weight_rz)
    return rows


# Largest shift that keeps every coefficient of a parameter in 16 signed bits
def coef_shift(rows):
    limit = 1 << (geo.COEF_BITS - 1)
    shift = 0
    while shift < 31:
        scaled = np.floor(rows * 2.0 ** (shift + 1) + 0.5)
        if scaled.min() < -limit or scaled.max() > limit - 1:
            break
        shift += 1
    return shift


def fit_shifts():
    return [coef_shift(rows) for rows in fit_solutions()]


def fit_words():
    rows = fit_solutions()
    coef = np.stack([np.floor(rows[k] * 2.0 ** shift + 0.5).astype(np.int64)
                     for k, shift in enumerate(fit_shifts())])
    words = []
    for entry in range(coef.shape[1]):
        for param in (0, 1, 2, 3):
            for j in range(geo.NUM_LAYERS // 2):
                low, high = coef[param, entry, 2 * j] & 0xFFFF, coef[param, entry, 2 * j + 1] & 0xFFFF
                words.append(int(high) << 16 | int(low))
    return words


def aux_words():
    words = [0] * 96
    for point in range(geo.NUM_GRID):
        words[point] = geo.rnd(geo.rho_grid(point) * geo.RHO_SCALE) & 0x3FFFF
        words[32 + point] = geo.rnd(geo.cot_grid(point) * 65536.0) & 0x3FFFF
    for layer in range(geo.NUM_LAYERS):
        lever_rphi = geo.rnd(geo.RADII_MM[layer] / 1000.0 * 4096.0)
        lever_rz = geo.rnd(2.0 * geo.RADII_MM[layer])
        words[64 + layer] = (lever_rz & 0xFFFF) << 16 | (lever_rphi & 0xFFFF)
        for region in range(geo.NUM_REGIONS):
            weight_rphi = geo.rnd(2.0 ** 14 / geo.sigma_rphi(layer))
            weight_rz = geo.rnd(2.0 ** 14 / geo.sigma_rz(layer, region))
            words[70 + 6 * region + layer] = (weight_rz & 0xFFFF) << 16 | (weight_rphi & 0xFFFF)
    shift_phi0, shift_rho, shift_z0, shift_cot = fit_shifts()
    words[94] = shift_rho | shift_phi0 << 8 | shift_cot << 16 | shift_z0 << 24
    return words


# DISK TABLE IMAGES
def disk_geom_words(sector):
    origin = geo.disk_geometry_table(sector)
    words = [0] * 80
    for disk in range(geo.NUM_DISKS):
        for module in range(geo.DISK_MODULES):
            entry = 8 * disk + module
            words[2 * entry] = (geo.disk_pitch_fixed() << 16) | int(origin[disk, module])
            words[2 * entry + 1] = (geo.B_ORIGIN << 8) | geo.disk_row_offset()
    return words


def disk_nbr_words(sector):
    origin = geo.disk_neighbor_table(sector)
    words = [0] * 80
    for side in range(2):
        for disk in range(geo.NUM_DISKS):
            for module in range(8):
                words[40 * side + 8 * disk + module] = int(origin[side, disk, module])
    return words


def disk_rphi_words():
    return [geo.disk_rphi_const(b, c) & 0xFFFF
            for b in range(geo.NUM_RSEGS + 1) for c in range(geo.NUM_GRID)]


def disk_rz_words():
    return [geo.disk_rz_const(b, t) & 0xFFFF
            for b in range(geo.NUM_RSEGS + 1) for t in range(geo.NUM_GRID)]


def disk_range_words():
    words = []
    for disk in range(geo.NUM_DISKS):
        for t in range(geo.NUM_GRID):
            low, high = geo.disk_r_range(disk, t)
            words.append(high << 8 | low)
    return words


def family_words():
    return [geo.family_limit(slot, t) & 0xFFF for slot in range(1, 5) for t in range(geo.NUM_GRID)]


def egrid_words():
    return [geo.egrid_const(layer, t) & 0xFFFF
            for layer in range(geo.NUM_LAYERS - 1) for t in range(geo.NUM_GRID)]


def disk_fit_words():
    words = [0] * 384
    for k in range(geo.NUM_FAMILIES - 1):
        for region in range(geo.NUM_REGIONS):
            for slot in range(geo.NUM_SLOTS):
                sigma_rphi, sigma_rz = geo.family_sigma(k, region, slot)
                weight_rphi = geo.rnd(2.0 ** 14 / sigma_rphi)
                weight_rz = geo.rnd(2.0 ** 14 / sigma_rz)
                words[24 * k + 6 * region + slot] = (weight_rz & 0xFFFF) << 16 | (weight_rphi & 0xFFFF)
    for i in range(geo.NUM_RECIP):
        words[128 + i] = geo.recip_seed(i)
    return words


def write_tables(out_dir, sector):
    os.makedirs(out_dir, exist_ok=True)
    images = {
        "param": param_words(),
        "geom": geom_words(sector),
        "rphi": rphi_words(),
        "seed": seed_words(),
        "rz": rz_words(),
        "fit": fit_words(),
        "aux": aux_words(),
        "nbr": nbr_words(sector),
        "disk_geom": disk_geom_words(sector),
        "disk_nbr": disk_nbr_words(sector),
        "disk_rphi": disk_rphi_words(),
        "disk_rz": disk_rz_words(),
        "disk_range": disk_range_words(),
        "family": family_words(),
        "egrid": egrid_words(),
        "disk_fit": disk_fit_words(),
    }
    for name, words in images.items():
        with open(os.path.join(out_dir, name + ".hex"), "w") as handle:
            handle.writelines(f"{word:08x}\n" for word in words)


# GRID SPACING CHECK
def grid_check():
    ok = True
    print("layer  r_mm  needed  tol  maxw  margin")
    for layer in range(geo.NUM_LAYERS):
        need = abs(geo.RADII_MM[layer] - geo.R_REF_MM) / 1000.0 * geo.SPACING / 2.0 * geo.PHI_SCALE
        tol = geo.tolerance(layer)
        ok &= tol >= need
        print(f"{layer:5d} {geo.RADII_MM[layer]:5.0f} {need:7.1f} {tol:4d} {geo.max_width(layer):5d}"
              f" {geo.overlap_margin(layer):7d}")
    print("grid spacing check:", "pass" if ok else "FAIL")
    return ok


# DISK TOLERANCE CHECK
def disk_check():
    ok = True
    print("disk  z_mm  r_reach  needed  tol  maxw  margin")
    for disk in range(geo.NUM_DISKS):
        need = geo.disk_tolerance_need(disk)
        tol = geo.disk_tolerance(disk)
        ok &= tol >= need
        print(f"{disk:4d} {geo.DISK_Z_MM[disk]:5.0f} {geo.disk_reach(disk)[0]:8.1f} {need:7.1f} {tol:4d}"
              f" {geo.disk_max_width(disk):5d} {geo.disk_overlap_margin(disk):7d}")
    print("disk tolerance check:", "pass" if ok else "FAIL")
    return ok


# COVERAGE
# Surfaces crossed inside by tracks at the + end: six layers, then five disks.
# A track at the - end is the mirror of one at the + end with -z0.
def surfaces_inside(z0, cot, rho):
    inside = []
    for radius in geo.RADII_MM:
        z_mm = z0 + cot * float(geo.arc_length(radius, rho))
        inside.append((z_mm >= -geo.BARREL_HALF_MM) & (z_mm < geo.BARREL_HALF_MM))
    forward = cot > 0.0
    for z_disk in geo.DISK_Z_MM:
        path = np.where(forward, (z_disk - z0) / np.where(forward, cot, 1.0), np.inf)
        radius = geo.arc_radius(path, rho)
        inside.append(forward & (radius >= geo.r_bound(0)) & (radius < geo.R_OUTER_MM))
    return np.array(inside)


# Families whose six surfaces a track crosses inside, within the family's grid
def families_crossed(z0, cot, rho):
    inside = surfaces_inside(z0, cot, rho)
    barrel_grid = cot <= geo.COT_MAX * (1.0 + 1.0 / (geo.NUM_GRID - 1))
    e_grid = (cot >= geo.e_grid(0) - geo.E_HALF_STEP) & (cot <= geo.e_grid(31) + geo.E_HALF_STEP)
    crossed = []
    for k in range(geo.NUM_FAMILIES):
        surfaces = [geo.NUM_LAYERS + index if kind == "D" else index
                    for kind, index in geo.family_surfaces(k)] if k < 5 else list(range(6))
        crossed.append(np.all(inside[surfaces], axis=0) & (barrel_grid if k == 5 else e_grid))
    return np.array(crossed), inside


def corner_tracks(rho):
    tracks = []
    for z0 in (geo.Z0_MIN_MM, geo.Z0_MAX_MM):
        edges = [(geo.BARREL_HALF_MM - z0) / float(geo.arc_length(r, rho)) for r in geo.RADII_MM]
        for z_disk in geo.DISK_Z_MM:
            edges += [(z_disk - z0) / float(geo.arc_length(r, rho)) for r in (geo.r_bound(0), geo.R_OUTER_MM)]
        for edge in edges:
            for cot in (edge * (1.0 - 1e-9), edge * (1.0 + 1e-9)):
                if 0.0 < cot <= geo.COT_ACCEPT:
                    tracks.append((z0, cot))
        tracks.append((z0, geo.COT_ACCEPT))
    return np.array(tracks)


def coverage_check():
    ok = True
    rhos = (0.0, geo.RHO_MAX)

    print("transition  last disk  r at z0=-150  r at z0=+150  (straight, then 3 GeV; outer edge "
          f"{geo.R_OUTER_MM:.0f} mm)")
    for layer in range(1, geo.NUM_LAYERS):
        disk = geo.NUM_LAYERS - 1 - layer
        values = []
        for rho in rhos:
            for z0 in (geo.Z0_MIN_MM, geo.Z0_MAX_MM):
                cot = (geo.BARREL_HALF_MM - z0) / float(geo.arc_length(geo.RADII_MM[layer], rho))
                values.append(float(geo.arc_radius((geo.DISK_Z_MM[disk] - z0) / cot, rho)))
        print(f"  L{layer}->D{disk}     D{disk}  " + "  ".join(f"{value:7.1f}" for value in values))

    for rho in rhos:
        corners = corner_tracks(rho)
        crossed, _ = families_crossed(corners[:, 0], corners[:, 1], rho)
        missed = corners[~crossed.any(axis=0)]
        label = "straight" if rho == 0.0 else "3 GeV"
        print(f"corners, {label}: {len(corners)} tracks, {len(missed)} without a family")
        for z0, cot in missed:
            print(f"  corner z0 {z0:+.0f} mm, cot {cot:.6f}")
        ok &= len(missed) == 0

        z0_grid, cot_grid = np.meshgrid(np.linspace(geo.Z0_MIN_MM, geo.Z0_MAX_MM, 601),
                                        np.linspace(0.0, geo.COT_ACCEPT, 6801), indexing="ij")
        crossed, inside = families_crossed(z0_grid, cot_grid, rho)
        covered = crossed.any(axis=0)
        print(f"scan, {label}: {covered.size} tracks (z0 step 0.5 mm, cot step 0.0005), "
              f"{np.count_nonzero(~covered)} without a family")
        ok &= bool(covered.all())
        # misses by the last barrel layer crossed
        last_layer = np.cumprod(inside[:geo.NUM_LAYERS], axis=0).sum(axis=0) - 1
        for layer in np.unique(last_layer[~covered]):
            miss = ~covered & (last_layer == layer)
            z0_miss = z0_grid[miss]
            widths = [np.ptp(cot_grid[miss & (z0_grid == z0)]) + 0.0005 for z0 in np.unique(z0_miss)]
            place = f"L{layer + 1} and D{4 - layer}" if 0 <= layer < 4 else f"L{layer + 1}"
            print(f"  misses {place}: z0 from {z0_miss.min():+.1f} to "
                  f"{z0_miss.max():+.1f} mm, cot from {cot_grid[miss].min():.4f} to "
                  f"{cot_grid[miss].max():.4f}, widest {max(widths):.4f} in cot at one z0")
    print("coverage check:", "pass" if ok else "FAIL")
    return ok


# FAMILY OF A DISK-ANCHORED SEED
SEED_PAIRS = ((0, 0), (1, 0), (0, 1))  # inner layer, anchor disk


def pair_families(inner, disk):
    return [k for k in range(geo.NUM_FAMILIES - 1) if k >= inner and k <= 4 - disk]


# State of slots 1 to 4 for every inner z segment and anchor r segment of a
# pair at the + end: 0 barrel, 1 disk, 2 undecided, and -1 with no live lane.
# An inner L1 fixes slot 1 to barrel and a D1 anchor fixes slot 4 to disk.
def seed_family_states(inner, disk):
    ztol = geo.z_tolerance(inner)
    zseg = np.arange(geo.NUM_ZSEGS)[:, None, None]
    rseg = np.arange(geo.NUM_RSEGS)[None, :, None]
    t = np.arange(geo.NUM_GRID)[None, None, :]
    egrid = np.array([[geo.egrid_const(layer, point) for point in range(geo.NUM_GRID)]
                      for layer in range(geo.NUM_LAYERS - 1)])
    bound = np.array([[geo.disk_rz_const(b, point) for point in range(geo.NUM_GRID)]
                      for b in range(geo.NUM_RSEGS + 1)])
    z_disk = int(geo.DISK_Z_MM[disk])
    z_lo = geo.Z_ORIGIN_MM + geo.SEG_LEN_MM * zseg - ztol
    z_hi = geo.Z_ORIGIN_MM + geo.SEG_LEN_MM * (zseg + 1) + ztol
    low = np.maximum(np.maximum(geo.Z0_MIN_MM, z_lo - egrid[inner][t]), z_disk - bound[rseg + 1, t])
    high = np.minimum(np.minimum(geo.Z0_MAX_MM, z_hi - egrid[inner][t]), z_disk - bound[rseg, t])
    compatible = high >= low

    # eight-lane pick
    t_lo = np.argmax(compatible, axis=2)
    t_hi = geo.NUM_GRID - 1 - np.argmax(compatible[:, :, ::-1], axis=2)
    count = t_hi - t_lo + 1
    base = np.where(count <= 8, np.minimum(t_lo, 24), t_lo + ((count - 8) >> 1))
    lane = base[:, :, None] + np.arange(8)[None, None, :]
    live = np.take_along_axis(compatible, lane, axis=2)
    lane_low = np.take_along_axis(np.broadcast_to(low, compatible.shape), lane, axis=2)
    lane_high = np.take_along_axis(np.broadcast_to(high, compatible.shape), lane, axis=2)

    states = np.zeros((geo.NUM_ZSEGS, geo.NUM_RSEGS, 4), dtype=np.int64)
    for slot in range(1, 5):
        limit = np.array([geo.family_limit(slot, point) for point in range(geo.NUM_GRID)])[lane]
        barrel = np.all(~live | (lane_high <= limit), axis=2)
        outside = np.all(~live | (lane_low > limit), axis=2)
        states[:, :, slot - 1] = np.where(barrel, 0, np.where(outside, 1, 2))
    if inner == 1:
        states[:, :, 0] = 0
    if disk == 1:
        states[:, :, 3] = 1
    states[~live.any(axis=2)] = -1
    return states


def family_check():
    print("pair    seeds  0 undecided  1 undecided  2 or more  (every inner z and anchor r segment)")
    states = {}
    for inner, disk in SEED_PAIRS:
        state = seed_family_states(inner, disk)
        states[(inner, disk)] = state
        valid = state[:, :, 0] >= 0
        undecided = (state == 2).sum(axis=2)
        print(f"L{inner}-D{disk}  {valid.sum():6d}  {np.sum(valid & (undecided == 0)):11d}"
              f"  {np.sum(valid & (undecided == 1)):11d}  {np.sum(valid & (undecided >= 2)):9d}")
        for zseg, rseg in zip(*np.nonzero(valid & (undecided >= 2))):
            z_lo = geo.Z_ORIGIN_MM + geo.SEG_LEN_MM * zseg
            slots = [slot + 1 for slot in range(4) if state[zseg, rseg, slot] == 2]
            print(f"  z segment {zseg} ({z_lo} to {z_lo + 32} mm), r segment {rseg} "
                  f"({geo.r_bound(rseg):.0f} to {geo.r_bound(rseg + 1):.0f} mm): slots {slots} undecided")

    # Tracks of a scan against the decision of their own seed. A family is lost
    # when the pair could seed a family that the track crosses in full, but the
    # seed's one or two families are not among them.
    print("pair   rho     seeds  no lane  undecided  wrong slot  family lost")
    z0_grid, cot_grid = np.meshgrid(np.linspace(geo.Z0_MIN_MM, geo.Z0_MAX_MM, 301),
                                    np.linspace(0.01, geo.COT_ACCEPT, 3391), indexing="ij")
    for rho in (0.0, geo.RHO_MAX):
        crossed, inside = families_crossed(z0_grid, cot_grid, rho)
        for inner, disk in SEED_PAIRS:
            seeded = inside[inner] & inside[geo.NUM_LAYERS + disk]
            z_inner = z0_grid + cot_grid * float(geo.arc_length(geo.RADII_MM[inner], rho))
            zseg = np.clip(((z_inner - geo.Z_ORIGIN_MM) // geo.SEG_LEN_MM).astype(np.int64), 0, 63)
            path = (geo.DISK_Z_MM[disk] - z0_grid) / cot_grid
            rseg = np.clip(geo.r_segment(geo.arc_radius(path, rho)), 0, geo.NUM_RSEGS - 1)
            state = np.moveaxis(states[(inner, disk)][zseg, rseg], -1, 0)
            used = seeded & (state[0] >= 0)
            free = np.array([not (slot == 1 and inner == 1) and not (slot == 4 and disk == 1)
                             for slot in range(1, 5)])[:, None, None]
            against = ((state == 0) & ~inside[1:5]) | ((state == 1) & inside[1:5])
            wrong = used & np.any(free & against, axis=0)
            kept = np.zeros_like(used)
            reachable = np.zeros_like(used)
            for k in pair_families(inner, disk):
                agrees = np.all([(state[slot - 1] == 2) | (state[slot - 1] == (0 if slot <= k else 1))
                                 for slot in range(1, 5)], axis=0)
                kept |= agrees & crossed[k]
                reachable |= crossed[k]
            lost = used & reachable & ~kept
            print(f"L{inner}-D{disk}  {rho:4.2f} {seeded.sum():8d} {np.sum(seeded & ~used):8d}"
                  f" {np.sum(used & np.any(state == 2, axis=0)):10d} {wrong.sum():11d} {lost.sum():12d}")


# ANALYTIC TURN-ON
# Edges of a crossing's clusters as the chip of sector frame converts them. A
# neighbor cluster is converted with its own sector's origin and then moved by
# one sector width.
class SectorView:
    def __init__(self):
        self.origin = {k: geo.geometry_table(k) for k in range(-2, 3)}
        self.pitch = [geo.pitch_fixed(layer) for layer in range(geo.NUM_LAYERS)]
        self.row_offset = [geo.row_offset(layer) for layer in range(geo.NUM_LAYERS)]
        self.tol = [geo.tolerance(layer) for layer in range(geo.NUM_LAYERS)]
        self.margin = [geo.overlap_margin(layer) for layer in range(geo.NUM_LAYERS)]

    def lead(self, sector, layer, module, row, strip):
        origin = np.zeros_like(strip)
        for k, table in self.origin.items():
            origin = np.where(sector == k, table[layer][module], origin)
        return origin + row * self.row_offset[layer] + ((strip * self.pitch[layer]) >> 8)

    def cluster(self, frame, layer, phi, row):
        _, first, width = geo.fired_strips(layer, phi, row)
        sector, module, strip = geo.split_strip(layer, first)
        own = self.lead(sector, layer, module, row, strip)
        lead = own + (sector - frame) * geo.SECTOR_UNITS
        trail = lead + (((width + 1) * self.pitch[layer]) >> 8)
        from_left = (sector == frame - 1) & (own >= geo.HOME_HI - self.margin[layer])
        from_right = (sector == frame + 1) & (own < geo.HOME_LO + self.margin[layer])
        seen = (sector == frame) | from_left | from_right
        return sector * 8 + module, lead, trail, seen

    def hit(self, frame, layer, phi):
        place0, lead0, trail0, seen0 = self.cluster(frame, layer, phi, 0)
        place1, lead1, trail1, seen1 = self.cluster(frame, layer, phi, 1)
        merge_lead = np.maximum(lead0, lead1)
        merge_trail = np.minimum(trail0, trail1)
        merged = seen0 & seen1 & (place0 == place1) & (merge_lead < merge_trail)
        big = np.iinfo(np.int64).max
        union_lead = np.minimum(np.where(seen0, lead0, big), np.where(seen1, lead1, big))
        union_trail = np.maximum(np.where(seen0, trail0, -big), np.where(seen1, trail1, -big))
        lead = np.where(merged, merge_lead, union_lead) - self.tol[layer]
        trail = np.where(merged, merge_trail, union_trail) + self.tol[layer]
        return lead, trail, seen0 | seen1


def intervals(view, phis, anchor):
    _, first, _ = geo.fired_strips(anchor, phis[anchor], 0)
    frame, _, _ = geo.split_strip(anchor, first)
    const = np.array([[geo.rphi_const(layer, c) for c in range(geo.NUM_GRID)]
                      for layer in range(geo.NUM_LAYERS)])
    result = []
    for layer in range(geo.NUM_LAYERS):
        lead, trail, seen = view.hit(frame, layer, phis[layer])
        result.append((lead[:, None] - const[layer], trail[:, None] - const[layer], seen))
    return result


def found(layer_intervals, missing):
    grid = np.arange(geo.NUM_GRID)
    high_pt = (grid >= 16 - geo.PT_HALF_WIDTH) & (grid <= 15 + geo.PT_HALF_WIDTH)
    needed = np.where(high_pt, geo.NHIT_HIGH, geo.NHIT_LOW)
    used = [item for layer, item in enumerate(layer_intervals) if layer != missing]
    low = np.max([item[0] for item in used], axis=0)
    high = np.min([item[1] for item in used], axis=0)
    seen = np.all([item[2] for item in used], axis=0)
    return seen & ((high - low >= 0) & (len(used) >= needed)).any(axis=1)


def turn_on(bins, samples, seed):
    view = SectorView()
    rng = np.random.default_rng(seed)
    offsets, weights = np.polynomial.hermite_e.hermegauss(5)
    weights = weights / weights.sum()
    rows = []
    for pt_lo, pt_hi in zip(bins[:-1], bins[1:]):
        # pT and phi0 strata paired at random, for each charge and beam-spot node
        pt_stratum = rng.permuted(np.tile(np.arange(samples), (2, len(offsets), 1)), axis=2)
        charge, offset, phi_stratum = np.meshgrid((1.0, -1.0), np.arange(len(offsets)),
                                                  np.arange(samples), indexing="ij")
        pt = pt_lo + (pt_stratum + rng.random(pt_stratum.shape)) / samples * (pt_hi - pt_lo)
        phi0 = ((phi_stratum + rng.random(phi_stratum.shape)) / samples - 0.5) * geo.SECTOR_RAD
        rho = -charge * 0.3 * geo.FIELD_T / (2.0 * pt)
        shift = offsets[offset] * geo.BEAM_SIGMA_XY_MM
        x0 = geo.BEAM_X_MM - shift * np.sin(phi0)
        y0 = geo.BEAM_Y_MM + shift * np.cos(phi0)
        weight = weights[offset].ravel()
        phis = [geo.crossing(r, x0, y0, phi0, rho)[0].ravel() for r in geo.RADII_MM]

        from_layer5 = intervals(view, phis, 5)
        from_layer4 = intervals(view, phis, 4)
        all_six = found(from_layer5, None)
        missing = [found(from_layer4 if layer == 5 else from_layer5, layer)
                   for layer in range(geo.NUM_LAYERS)]
        any_five = np.any(missing, axis=0) | all_six
        total = weight.sum()
        rows.append((pt_lo, pt_hi, (all_six * weight).sum() / total,
                     np.mean([(hit * weight).sum() for hit in missing]) / total,
                     (any_five * weight).sum() / total))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Table images and analytic turn-on of the track finder")
    parser.add_argument("--out", help="directory for the table images")
    parser.add_argument("--sector", type=int, default=0, help="sector whose geometry table is written")
    parser.add_argument("--checks", action="store_true", help="print the tolerance, coverage and family checks")
    parser.add_argument("--turn-on", action="store_true", help="print the checks and the analytic turn-on")
    parser.add_argument("--turn-on-csv", help="write the per-bin turn-on to this file")
    parser.add_argument("--bin-width", type=float, default=0.5, help="pT bin width, GeV")
    parser.add_argument("--samples", type=int, default=4096, help="tracks per bin, charge and beam-spot node")
    args = parser.parse_args()

    if args.out:
        write_tables(args.out, args.sector)
    if not (args.checks or args.turn_on or args.turn_on_csv):
        return 0

    ok = grid_check()
    ok &= disk_check()
    ok &= coverage_check()
    family_check()
    if not (args.turn_on or args.turn_on_csv):
        return 0 if ok else 1

    bins = np.arange(1.0, 20.0 + args.bin_width / 2, args.bin_width)
    rows = turn_on(bins, args.samples, seed=2718)
    print("pt_lo  pt_hi  all_six  one_missing  any_five")
    for row in rows:
        print("{:5.2f} {:6.2f} {:8.5f} {:11.5f} {:9.5f}".format(*row))
    if args.turn_on_csv:
        with open(args.turn_on_csv, "w") as handle:
            handle.write("pt_lo,pt_hi,all_six,one_missing,any_five\n")
            for row in rows:
                handle.write("{:.2f},{:.2f},{:.6f},{:.6f},{:.6f}\n".format(*row))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
