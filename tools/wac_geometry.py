import math

import numpy as np

# DETECTOR
FIELD_T = 2.0
NUM_SECTORS = 16
SECTOR_RAD = 2 * math.pi / NUM_SECTORS
PHI_SCALE = 65536.0
SECTOR_UNITS = 25736
HOME_LO = 19900
HOME_HI = 45636
CENTRE = 0x8000
RADII_MM = (250.0, 370.0, 500.0, 650.0, 820.0, 1000.0)
MODULES = (2, 3, 4, 5, 6, 8)
NUM_LAYERS = 6
STRIPS = 1024
CHARGE_SHARE = 0.2  # a crossing this close to a strip edge also fires the next strip
Z_ORIGIN_MM = -1024
SEG_LEN_MM = 32
NUM_ZSEGS = 64
BEAM_X_MM = 0.20
BEAM_Y_MM = 0.10
BEAM_SIGMA_XY_MM = 0.015
BEAM_SIGMA_Z_MM = 50.0
Z0_MIN_MM = -150
Z0_MAX_MM = 150

# GRIDS
PT_THRESHOLD_GEV = 3.0
RHO_MAX = 0.3 * FIELD_T / (2.0 * PT_THRESHOLD_GEV)
NUM_GRID = 32
COT_MAX = 1.2
Z_TOL_EXTRA_MM = 2
SPACING = 2.0 * RHO_MAX / 31.0
R_REF_MM = 625.0
TOL_EXTRA = 8

# PARAMETERS
PAIRS = ((0, 5), (1, 5), (0, 4))
ANCHORS = (4, 5)
W_IN = 80
NHIT_HIGH = 5
NHIT_LOW = 6
PT_HALF_WIDTH = 16
N_SHARED = 3


def rnd(x):
    return int(math.floor(x + 0.5))


def rho_grid(c):
    return RHO_MAX * (2 * c - 31) / 31.0


def cot_grid(t):
    return COT_MAX * (2 * t - 31) / 31.0


def pitch_rad(layer):
    return SECTOR_RAD / MODULES[layer] / STRIPS


def pitch_fixed(layer):
    return rnd(pitch_rad(layer) * PHI_SCALE * 256.0)


def row_offset(layer):
    return rnd(pitch_rad(layer) * PHI_SCALE / 2.0)


def beam_shift(r_mm, phi):
    return math.asin((BEAM_Y_MM * math.cos(phi) - BEAM_X_MM * math.sin(phi)) / r_mm)


def phi_origin(sector, layer, module):
    width = SECTOR_RAD / MODULES[layer]
    local_lo = -SECTOR_RAD / 2.0 + module * width
    centre = sector * SECTOR_RAD + local_lo + width / 2.0
    return rnd(CENTRE + (local_lo - beam_shift(RADII_MM[layer], centre)) * PHI_SCALE) & 0xFFFF


def tolerance(layer):
    need = abs(RADII_MM[layer] - R_REF_MM) / 1000.0 * SPACING / 2.0 * PHI_SCALE
    return math.ceil(need) + TOL_EXTRA


def z_tolerance(layer):
    """z widening in mm that covers half the cot(theta) grid spacing between a
    layer and the reference radius, plus 2 mm for rounding."""
    need = abs(RADII_MM[layer] - R_REF_MM) * COT_MAX / (NUM_GRID - 1)
    return math.ceil(need) + Z_TOL_EXTRA_MM


def max_width(layer):
    return ((16 * pitch_fixed(layer)) >> 8) + 2 * tolerance(layer)


def rphi_const(layer, c):
    return rnd(math.asin(RADII_MM[layer] / 1000.0 * rho_grid(c)) * PHI_SCALE)


def seed_const(pair, c):
    inner, anchor = PAIRS[pair]
    return rphi_const(anchor, c) - rphi_const(inner, c)


def rz_const(layer, t):
    return rnd(RADII_MM[layer] * cot_grid(t))


def seed_window(pair):
    return max(abs(seed_const(pair, c)) for c in range(NUM_GRID))


def overlap_margin(layer):
    def bend(r_mm):
        return math.asin(r_mm / 1000.0 * RHO_MAX)
    largest = max(abs(bend(RADII_MM[a]) - bend(RADII_MM[layer])) for a in ANCHORS)
    return math.ceil(largest * PHI_SCALE) + tolerance(layer)


def geometry_table(sector):
    origin = np.zeros((NUM_LAYERS, 8), dtype=np.int64)
    for layer in range(NUM_LAYERS):
        for module in range(MODULES[layer]):
            origin[layer, module] = phi_origin(sector, layer, module)
    return origin


# Phi origins that the left (side 0) and right (side 1) neighbors load
def neighbor_table(sector):
    return np.stack((geometry_table(sector - 1), geometry_table(sector + 1)))


# TRACKS
# Global phi and arc length where the circle from (x0, y0) meets radius r_mm.
# rho is signed, 1 / (2 R) per metre, and the nearer crossing along the track wins.
def crossing(r_mm, x0, y0, phi0, rho):
    radius = 500.0 / rho
    cx = x0 - radius * np.sin(phi0)
    cy = y0 + radius * np.cos(phi0)
    dist = np.hypot(cx, cy)
    along = (r_mm * r_mm - radius * radius + dist * dist) / (2.0 * dist)
    across = np.sqrt(np.maximum(r_mm * r_mm - along * along, 0.0))
    ux = cx / dist
    uy = cy / dist
    best_phi = np.zeros_like(dist)
    best_turn = np.full_like(dist, np.inf)
    for sign in (1.0, -1.0):
        px = along * ux - sign * across * uy
        py = along * uy + sign * across * ux
        start_x, start_y = x0 - cx, y0 - cy
        end_x, end_y = px - cx, py - cy
        turn = np.arctan2(start_x * end_y - start_y * end_x, start_x * end_x + start_y * end_y)
        turn = np.mod(turn * np.sign(radius), 2.0 * np.pi)
        closer = turn < best_turn
        best_turn = np.where(closer, turn, best_turn)
        best_phi = np.where(closer, np.arctan2(py, px), best_phi)
    return best_phi, best_turn * np.abs(radius)


# Global strip of a crossing in one row, and the first strip and width field of its cluster
def fired_strips(layer, phi, row):
    position = (phi + SECTOR_RAD / 2.0) / pitch_rad(layer) - 0.5 * row
    strip = np.floor(position).astype(np.int64)
    frac = position - strip
    first = strip.copy()
    width = np.zeros_like(strip)
    low = (frac < CHARGE_SHARE) & (np.mod(strip, STRIPS) != 0)
    high = (frac > 1.0 - CHARGE_SHARE) & (np.mod(strip, STRIPS) != STRIPS - 1)
    first = np.where(low, strip - 1, first)
    width = np.where(low | high, 1, width)
    return strip, first, width


def split_strip(layer, global_strip):
    per_sector = MODULES[layer] * STRIPS
    sector = np.floor_divide(global_strip, per_sector)
    within = global_strip - sector * per_sector
    return sector, within // STRIPS, within % STRIPS


# SELECTOR LIMITS
PT_LIMITS_GEV = (3.0, 5.0, 8.0, 12.0)  # levels 0 to 3, both charges
RHO_SCALE = 2.0 ** 20


def pt_limit(pt_gev):
    return rnd(0.3 * FIELD_T / (2.0 * pt_gev) * RHO_SCALE)


# FIT MODEL
NUM_REGIONS = 4
REGION_POINTS = NUM_GRID // NUM_REGIONS
COEF_BITS = 16
RZ_UNIT_MM = 0.5  # r-z residuals are z_lo + z_hi, so 0.5 mm per unit
FIT_MASKS = tuple(mask for mask in range(1 << NUM_LAYERS) if bin(mask).count("1") >= 4)


def fit_entry(mask, region):
    return len(FIT_MASKS) * region + FIT_MASKS.index(mask)


def region_cot(region):
    return cot_grid(region * REGION_POINTS + (REGION_POINTS - 1) / 2.0)


# A two-strip cluster, uniform over its width
def sigma_rphi(layer):
    return 2.0 * pitch_fixed(layer) / 256.0 / math.sqrt(12.0)


# One z segment, uniform over its length, widened for multiple scattering at
# the region centre
def sigma_rz(layer, region):
    del layer
    sigma_mm = SEG_LEN_MM / math.sqrt(12.0) * math.sqrt(1.0 + region_cot(region) ** 2)
    return sigma_mm / RZ_UNIT_MM


# Model matrices and weights of the linearised fit of one mask and region.
# Columns are (dphi0, drho) in r-phi and (dz0, dcot) in r-z, in the units of
# the track beat, and layers outside the mask have weight zero.
def fit_model(mask, region):
    r_m = np.array(RADII_MM) / 1000.0
    r_mm = np.array(RADII_MM)
    in_mask = np.array([(mask >> layer) & 1 for layer in range(NUM_LAYERS)], dtype=float)
    model_rphi = np.column_stack((np.ones(NUM_LAYERS), r_m / 16.0))
    model_rz = np.column_stack((np.full(NUM_LAYERS, 1.0 / 32.0), 2.0 * r_mm / 65536.0))
    weight_rphi = in_mask / np.array([sigma_rphi(layer) for layer in range(NUM_LAYERS)]) ** 2
    weight_rz = in_mask / np.array([sigma_rz(layer, region)
                                    for layer in range(NUM_LAYERS)]) ** 2
    return model_rphi, weight_rphi, model_rz, weight_rz


# Weighted least-squares solution matrix, rows per parameter, columns per layer
def fit_solution(model, weight):
    normal = model.T @ (weight[:, None] * model)
    return np.linalg.solve(normal, model.T * weight)


# DISKS
DISK_Z_MM = (1100.0, 1340.0, 1650.0, 2100.0, 2700.0)  # |z| of D0 to D4, both ends
NUM_DISKS = 5
DISK_MODULES = 8
R_ORIGIN_MM = 224
R_SEG_MM = 32
NUM_RSEGS = 28
DISK_MID_MM = 672.0  # radius of the disk beam-spot correction
B_ORIGIN = 0
BARREL_HALF_MM = 1024
COT_ACCEPT = 3.4
E_LOW = 0.80
E_SPAN = 2.70
E_HALF_STEP = E_SPAN / (NUM_GRID - 1) / 2.0
RANGE_SLACK_MM = 1.0  # beam-spot offset and width in the disk r ranges
NUM_FAMILIES = 6  # F0 to F5, F5 is the barrel
NUM_SLOTS = 6
NUM_RECIP = 256
RECIP_BITS = 17


def r_bound(b):
    return float(R_ORIGIN_MM + R_SEG_MM * b)


R_OUTER_MM = r_bound(NUM_RSEGS)


def r_segment(r_mm):
    return np.floor((np.asarray(r_mm) - R_ORIGIN_MM) / R_SEG_MM).astype(np.int64)


def e_grid(t):
    return E_LOW + E_SPAN * t / (NUM_GRID - 1.0)


def disk_pitch_rad():
    return SECTOR_RAD / DISK_MODULES / STRIPS


def disk_pitch_fixed():
    return rnd(disk_pitch_rad() * PHI_SCALE * 256.0)


def disk_row_offset():
    return rnd(disk_pitch_rad() * PHI_SCALE / 2.0)


def disk_phi_origin(sector, module):
    width = SECTOR_RAD / DISK_MODULES
    local_lo = -SECTOR_RAD / 2.0 + module * width
    centre = sector * SECTOR_RAD + local_lo + width / 2.0
    return rnd(CENTRE + (local_lo - beam_shift(DISK_MID_MM, centre)) * PHI_SCALE) & 0xFFFF


def disk_geometry_table(sector):
    origin = np.zeros((NUM_DISKS, 8), dtype=np.int64)
    for disk in range(NUM_DISKS):
        for module in range(DISK_MODULES):
            origin[disk, module] = disk_phi_origin(sector, module)
    return origin


def disk_neighbor_table(sector):
    return np.stack((disk_geometry_table(sector - 1), disk_geometry_table(sector + 1)))


def disk_rphi_const(b, c):
    return rnd(math.asin(r_bound(b) / 1000.0 * rho_grid(c)) * PHI_SCALE)


def disk_rz_const(b, t):
    return rnd(r_bound(b) * e_grid(t))


def egrid_const(layer, t):
    return rnd(RADII_MM[layer] * e_grid(t))


# Transverse path length in mm from the axis to radius r_mm at curvature rho
# (per metre, 1 / (2 R)), and the radius reached after a path of s_mm
def arc_length(r_mm, rho):
    r_mm = np.asarray(r_mm, dtype=float)
    if rho == 0.0:
        return r_mm
    return np.arcsin(r_mm / 1000.0 * rho) / rho * 1000.0


def arc_radius(s_mm, rho):
    s_mm = np.asarray(s_mm, dtype=float)
    if rho == 0.0:
        return s_mm
    return np.sin(np.minimum(s_mm / 1000.0 * rho, np.pi / 2.0)) / rho * 1000.0


# Lowest and highest r segment of disk d for tracks within half a step of
# E point t, z0 in the luminous region and pT above the lowest threshold.
# Lowest above highest (28 and 27) means the disk is missed.
def disk_r_range(disk, t):
    z_mm = DISK_Z_MM[disk]
    r_low = arc_radius((z_mm - Z0_MAX_MM) / (e_grid(t) + E_HALF_STEP), RHO_MAX) - RANGE_SLACK_MM
    r_high = (z_mm - Z0_MIN_MM) / (e_grid(t) - E_HALF_STEP) + RANGE_SLACK_MM
    if r_low >= R_OUTER_MM or r_high < r_bound(0):
        return NUM_RSEGS, NUM_RSEGS - 1
    return max(int(r_segment(r_low)), 0), min(int(r_segment(r_high)), NUM_RSEGS - 1)


# Largest lane z0 with which a track at E point t crosses layer j inside the
# barrel, with the layer's E-grid constant
def family_limit(layer, t):
    return BARREL_HALF_MM - egrid_const(layer, t)


# Surface of each slot in family k: ("L", layer) or ("D", disk)
def family_surfaces(k):
    return [("L", slot) if slot <= k else ("D", NUM_SLOTS - 1 - slot) for slot in range(NUM_SLOTS)]


# Crossing radii of disk d that tracks in the acceptance can reach
def disk_reach(disk):
    r_low = float(arc_radius((DISK_Z_MM[disk] - Z0_MAX_MM) / COT_ACCEPT, RHO_MAX))
    return max(r_bound(0), r_low), R_OUTER_MM


# Phi error in rad at radius r: the grid spacing against the reference radius,
# and the beam-spot correction taken at the mid radius instead of r
def disk_phi_error(r_mm):
    r_mm = np.asarray(r_mm, dtype=float)
    offset = math.hypot(BEAM_X_MM, BEAM_Y_MM)
    return (np.abs(r_mm - R_REF_MM) / 1000.0 * SPACING / 2.0
            + offset * np.abs(1.0 / r_mm - 1.0 / DISK_MID_MM))


def disk_tolerance_need(disk):
    r_low, r_high = disk_reach(disk)
    radii = np.append(np.linspace(r_low, r_high, 20001), (R_REF_MM, DISK_MID_MM))
    radii = radii[(radii >= r_low) & (radii <= r_high)]
    return float(disk_phi_error(radii).max() * PHI_SCALE)


def disk_tolerance(disk):
    return math.ceil(disk_tolerance_need(disk)) + TOL_EXTRA


def disk_max_width(disk):
    return ((16 * disk_pitch_fixed()) >> 8) + 2 * disk_tolerance(disk)


# Feasible cot range (+ end) of a track from z0 at curvature rho that crosses
# every listed surface inside, or None
def cot_window(z0, rho, surfaces):
    low, high = 0.0, COT_ACCEPT
    for kind, index in surfaces:
        if kind == "L":
            high = min(high, (BARREL_HALF_MM - z0) / float(arc_length(RADII_MM[index], rho)))
        else:
            z_mm = DISK_Z_MM[index] - z0
            low = max(low, z_mm / float(arc_length(R_OUTER_MM, rho)))
            high = min(high, z_mm / float(arc_length(r_bound(0), rho)))
    return (low, high) if low <= high else None


# Anchors that meet a hit of disk d: D0 and D1 in every family with a disk,
# L4 with D0 in F4, and L5 with D0 in the ownership rule
def disk_margin_anchors(disk):
    anchors = [("D", 0), ("D", 1)]
    if disk == 0:
        anchors += [("L", 4), ("L", 5)]
    return [anchor for anchor in anchors if anchor != ("D", disk)]


def disk_bend(disk, anchor):
    z0_values = np.append(np.linspace(Z0_MIN_MM, Z0_MAX_MM, 3001), (Z0_MIN_MM, Z0_MAX_MM))
    largest = 0.0
    for z0 in z0_values:
        window = cot_window(z0, RHO_MAX, [("D", disk), anchor])
        if window is None:
            continue
        for cot in window:
            if cot <= 0.0:
                continue
            path = (DISK_Z_MM[disk] - z0) / cot
            if anchor[0] == "L":
                other = float(arc_length(RADII_MM[anchor[1]], RHO_MAX))
            else:
                other = (DISK_Z_MM[anchor[1]] - z0) / cot
            largest = max(largest, abs(path - other) / 1000.0 * RHO_MAX)
    return largest


def disk_overlap_margin(disk):
    largest = max(disk_bend(disk, anchor) for anchor in disk_margin_anchors(disk))
    return math.ceil(largest * PHI_SCALE) + disk_tolerance(disk)


# DISK FAMILY FIT
def e_region_cot(region):
    return e_grid(region * REGION_POINTS + (REGION_POINTS - 1) / 2.0)


def disk_sigma_rphi():
    return 2.0 * disk_pitch_fixed() / 256.0 / math.sqrt(12.0)


# r-z residuals are in 0.5 mm of z in every slot, so a disk slot's r sigma is
# carried over by the region's centre cot
def family_sigma(k, region, slot):
    kind, index = family_surfaces(k)[slot]
    cot = e_region_cot(region)
    sigma_mm = SEG_LEN_MM / math.sqrt(12.0) * math.sqrt(1.0 + cot ** 2)
    if kind == "L":
        return sigma_rphi(index), sigma_mm / RZ_UNIT_MM
    return disk_sigma_rphi(), R_SEG_MM / SEG_LEN_MM * cot * sigma_mm / RZ_UNIT_MM


def recip_seed(i):
    return rnd(2.0 ** RECIP_BITS / (1.0 + (i + 0.5) / NUM_RECIP))
