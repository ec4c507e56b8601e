Reference geometry
==================

The table generator (``tools/wac_tables.py``) and the detector model of the
testbench share the geometry below. It is a reference for tests and tables,
and the chip itself knows only what is loaded into its tables.

Detector
--------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - solenoid field B
     - 2.0 T, uniform, along z
   * - sectors
     - 16, so the sector width is 2 pi / 16 rad (25736 phi units)
   * - home sector in local phi
     - [19900, 45636), centre 0x8000
   * - layer radii
     - 250, 370, 500, 650, 820, 1000 mm
   * - modules per layer per sector
     - 2, 3, 4, 5, 6, 8, equal phi widths tiling the sector
   * - strips per row of a module
     - 1024, with the phi pitch set by the module width
   * - rows
     - 2, row 1 staggered by half a pitch
   * - z segments
     - 64 per module of 32 mm, from z = -1024 mm
   * - beam spot
     - centre (x, y) = (0.20, 0.10) mm, width 15 um in x and y, 50 mm in z
   * - lowest pT threshold
     - 3 GeV, so rho_max = 0.3 B / (2 pT) = 0.1 per metre
   * - curvature grid
     - rho_c = rho_max (2c - 31) / 31, c = 0 to 31
   * - cot(theta) grid
     - cot_t = 1.2 (2t - 31) / 31, t = 0 to 31
   * - luminous region
     - z0 in [-150, 150] mm

Frames and strips
-----------------

Sector k covers global phi [(k - 1/2) w, (k + 1/2) w) with w = 2 pi / 16.
The home sector is sector 0, centred on the x axis, and its left and right
neighbors are sectors -1 and +1. In the frame of sector k a global phi is
0x8000 + 2^16 (phi - k w) phi units.

The strips of one row of a layer run around the barrel without a gap. The
pitch is p = w / (1024 n) rad, with n the modules per sector of the layer.
Counting from the lower edge of sector 0, a crossing at global phi lies in
strip floor((phi + w/2) / p - row/2) of the row, and the module and sector
follow from 1024 strips per module. A crossing within 0.2 p of a strip edge
also fires the strip across that edge, unless that strip belongs to another
module. Both rows lie at the layer radius, so a crossing fires the same z
segment in both.

A track of charge q has rho = -q 0.3 B / (2 pT), so a positive track bends
clockwise and phi = phi0 + asin(r rho) holds for a track from the axis. The
detector model computes every crossing exactly, as the intersection of the
layer circle with the track circle from the production point, and never uses
this form. The production point is the beam-spot centre smeared by its
width.

The number of noise clusters per layer and sector is Poisson distributed.
Each lies on a random module, row and z segment and is 1 to 4 strips wide. Fired strips that
touch in one row, module and z segment form one cluster, split after 16
strips.

Tables
------

The r-phi lane constant of layer L at point c is round(asin(r_L rho_c) 2^16).
The seed-pair constant of pair p at point c is the difference of the anchor
and inner layers' lane constants, so the seed bound and the r-phi stage agree.
The r-z lane constant is round(r_L cot_t) in mm.

The phi origin of each module folds in the beam-spot offset at the module's
centre, as seen from the nominal axis.

In the tables round(x) is floor(x + 1/2). Every geometry entry of a layer has
the same pitch, row offset and z fields, and entries of modules beyond the
layer's count are zero.

.. code-block:: text

   pitch      = round(2^24 p)
   row_offset = round(2^15 p)
   phi_origin = round(0x8000 + 2^16 (m w/n - w/2 - asin((y_b cos phi_c - x_b sin phi_c) / r_L))) mod 2^16
   z_origin   = -1024
   seg_len    = 32

Here m is the module, (x_b, y_b) the beam-spot centre and phi_c = k w - w/2 +
(m + 1/2) w/n the module centre in global phi. ``--sector k`` writes the
geometry table of sector k for the neighbor sectors' models, and the disk
tables 8 and 9 in the same way. The other tables do not depend on the
sector.

A converted edge differs from the physical strip edge, corrected at the
module centre, by at most 3.3 phi units (layer 2, from the pitch rounding
summed over 1024 strips). A neighbor word is converted with the neighbor's
own phi origin of that module (table 7, which ``--sector k`` also writes
from sectors k - 1 and k + 1), so a neighbor hit carries the same error as a
home hit and no more. The tolerance absorbs it, as the turn-on below shows.

The selector limit of a threshold pT is round(2^20 0.3 B / (2 pT)), the
\|rho\| to which a track exactly at the threshold rounds, so such a track stays
in the class.

The fit auxiliary table holds rho_grid[c] = round(2^20 rho_c), cot_grid[t] =
round(2^16 cot_t), lever_rphi[L] = round(4096 r_L) with r_L in metres, and
lever_rz[L] = 2 r_L with r_L in mm. The weights are round(2^14 / sigma), with
sigma in residual units:

- r-phi: a two-strip cluster, uniform over its width, so sigma = 2 p / sqrt(12)
  with p the loaded pitch in phi units. It is the same in every region.
- r-z: one z segment, uniform over its length, widened for multiple
  scattering by sqrt(1 + cot^2) at the region centre (t = 8 region + 3.5), so
  sigma = 2 (32 / sqrt(12)) sqrt(1 + cot^2) in units of 0.5 mm. It is the same
  on every layer.

The fit constants of a mask and region are the weighted least-squares
solution of the model of ``algorithm.rst`` (section Fit), with weight
1 / sigma^2 on the layers of the mask and zero elsewhere. Each parameter's
rows are scaled by 2^shift and rounded, and the shift is the largest that
keeps every coefficient of that parameter, over all 88 entries, in signed 16
bits. ``fit_model`` in ``tools/wac_geometry.py`` returns the model matrices
and weights of one entry unquantised.

.. list-table:: Fit auxiliary values
   :header-rows: 1

   * - Layer
     - lever_rphi
     - lever_rz
     - r-phi sigma
     - weight_rphi
   * - 0
     - 1024
     - 500
     - 7.26
     - 2258
   * - 1
     - 1516
     - 740
     - 4.84
     - 3387
   * - 2
     - 2048
     - 1000
     - 3.63
     - 4518
   * - 3
     - 2662
     - 1300
     - 2.90
     - 5645
   * - 4
     - 3359
     - 1640
     - 2.42
     - 6777
   * - 5
     - 4096
     - 2000
     - 1.81
     - 9036

In regions 0 and 3 (\|cot\| = 0.929 at the centre) the r-z sigma is 25.2 units
and weight_rz is 650. In regions 1 and 2 (\|cot\| = 0.310) they are 19.3 and
847. Since the r-z weights are equal on every layer of a region, the r-z
constants do not depend on the region. The shifts come out as 14 for phi0, 9
for rho, 9 for z0 and 8 for cot(theta).

Grid spacing and edge tolerance
-------------------------------

Lane curvatures are points, so a track is found only when some grid point
lies inside its compatible curvature range. The spacing of the grid is
0.2 / 31 per metre. At the nearest grid point a track's phi0 at layer L is
off by up to r_L times half the spacing, and only the differences between
layers matter, so we widen every edge of layer L by the tolerance

.. code-block:: text

   tol[L] = ceil(|r_L - r_ref| * spacing / 2 * 2^16) + 8,   r_ref = 625 mm

The extra 8 units cover the beam-spot width and rounding. The largest hit
width maxw[L] is 16 strips plus twice the tolerance. The overlap margin of a
layer is the largest bend between it and either anchor layer for tracks above
the lowest threshold, plus its tolerance.

.. code-block:: text

   maxw[L]   = ((16 * pitch[L]) >> 8) + 2 tol[L]
   margin[L] = ceil(2^16 max over a in {4, 5} of |asin(r_a rho_max) - asin(r_L rho_max)|) + tol[L]

A sector sends its left neighbor the clusters whose leading edge, converted
with its own table, is below home_lo + margin[L], and its right neighbor
those at or above home_hi - margin[L].

The r-z view has the same problem with its cot(theta) points. Their spacing
is 2.4 / 31, and at r_L a track's z0 moves by r_L times half the spacing, which
is more than a 32 mm segment can absorb between layers 0 and 5. We widen the
z extent of layer L by

.. code-block:: text

   ztol[L] = ceil(|r_L - r_ref| * 1.2 / 31) + 2 mm,   r_ref = 625 mm

which gives 17, 12, 7, 3, 10 and 17 mm for layers 0 to 5. Without it a
noise-free track between two points can lose two hits in r-z and fall below
its hit threshold.

.. list-table:: Per-layer values, phi units
   :header-rows: 1

   * - Layer
     - pitch (8.8)
     - row_offset
     - tol
     - maxw
     - overlap margin
   * - 0
     - 3217
     - 6
     - 88
     - 377
     - 5015
   * - 1
     - 2145
     - 4
     - 62
     - 258
     - 4202
   * - 2
     - 1608
     - 3
     - 35
     - 170
     - 3322
   * - 3
     - 1287
     - 3
     - 14
     - 108
     - 2316
   * - 4
     - 1072
     - 2
     - 50
     - 167
     - 1235
   * - 5
     - 804
     - 2
     - 88
     - 226
     - 1273

Parameters
----------

The reference parameter table enables all three seed pairs and holds the
values below.

.. list-table::
   :header-rows: 1

   * - Word
     - Value
   * - 0
     - 0x7, P0, P1 and P2 enabled
   * - 1 to 3
     - seed windows 4926, 4140, 3741
   * - 4
     - W_IN = 80
   * - 5
     - 5 hits in the high-pT class, 6 in the low-pT class, H = 16
   * - 6
     - N_SHARED = 3
   * - 7, 8
     - z0 from -150 to 150 mm
   * - 9 to 11
     - sector width 25736, home_lo 19900, home_hi 45636
   * - 12 to 23
     - tol and maxw of the per-layer table, and ztol in bits 23:16 of words 12 to 17
   * - 24 to 27
     - pt_limit of positive tracks, 104858, 62915, 39322, 26214 (3, 5, 8 and 12 GeV)
   * - 28 to 31
     - the same limits for negative tracks
   * - 32 to 36
     - disk tolerance 122 on every disk (see Endcap disks)
   * - 37 to 41
     - largest disk hit width 294 on every disk
   * - 42 to 47
     - zero

The seed window of pair p is the largest \|D[p][c]\| over the grid. A
compatible inner hit has A.lead - D <= I.trail and I.lead <= A.trail - D for
some point, so every compatible seed lies inside the window and no margin is
added.

With H = 16 every grid point is high pT, so the low-pT threshold is loaded
but applies nowhere. Tracks between 3.0 and 3.2 GeV are found only at the
outermost points (c = 0 or 31), and with a smaller H they would need six hits,
so the target for tracks with one layer missing could not be met.

Analytic turn-on
----------------

``make tables`` writes the table images and prints the analytic turn-on,
obtained by integrating the minmax function over curvature as in section II
of "Trigger Processor Algorithm for a Tracking Detector in a Solenoidal
Magnetic Field", together with the check that the tolerance covers the grid
spacing and the disk checks of the next section. The script exits with an
error when the grid check, the disk tolerance check or the coverage check
fails. ``--checks`` prints the checks without the turn-on.

We integrate over phi0 as well as pT. Each pT bin of 0.5 GeV from 1 to 20 GeV gets
4096 tracks per charge, with pT and phi0 stratified across the bin and the
home sector, and a five-point Gauss-Hermite sum over the beam-spot
displacement across the track. Each track is followed as the chip sees it:

- the exact crossings and the strip rule give one cluster per row;
- the clusters are converted in the frame of the sector that holds the
  anchor crossing (layer 5, or layer 4 when layer 5 is missing), and a
  neighbor cluster is seen only within the sender's overlap margin;
- the rows are merged as in the row merge, or kept as their union when they
  lie in different modules, and widened by tol;
- the track is found when some grid point c has min trail - max lead >= 0
  over its layers with the loaded r-phi constants, and at least the hit
  threshold of c's class.

The seed window, the hit-store lookup and the r-z view are not part of the
integration. ``--turn-on-csv`` writes one line per bin with three values:
all six layers (``all_six``), one layer missing, averaged over the six
choices (``one_missing``), and all six layers where any five may form the
track (``any_five``). The chip lies between ``all_six`` and ``any_five`` for
tracks with all layers hit, because its hypotheses can skip a hit that kills
every lane.

.. list-table:: Turn-on of the reference tables
   :header-rows: 1

   * - pT (GeV)
     - all_six
     - one_missing
     - any_five
   * - 1.0 to 2.5
     - 0
     - 0
     - 0
   * - 2.5 to 3.0
     - 0.21307
     - 0.21547
     - 0.22352
   * - 3.0 to 20.0
     - 1.00000 in every bin
     - 1.00000 in every bin
     - 1.00000 in every bin

The turn-on lies just below 3 GeV because the tolerance is rounded up.
Without the extra 8 units the integration still loses a few tracks in 10^5
(``all_six`` 0.99997 between 3.5 and 4.0 GeV) to the table rounding, so we
keep them.

Endcap disks
------------

Each end has five disks beyond the barrel. In one sector a disk has eight
modules, equal phi wedges that tile the sector as layer 5 does, and every
module spans the whole radial range of the disk. The strips are radial, so
the phi pitch does not change with r, and a disk crossing fires strips by
the barrel rule with n = 8. The r segments of every disk lie on one grid of
boundaries, and both rows of a module fire the same r segment.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - disks
     - D0 to D4 at \|z\| = 1100, 1340, 1650, 2100, 2700 mm, both ends alike
   * - r boundaries
     - r_b = 224 + 32 b mm, b = 0 to 28
   * - r segments
     - 28 of 32 mm in every module (b_origin = 0), segment floor((r - 224) / 32)
   * - modules per disk per sector
     - 8, equal phi wedges from r_0 to r_28
   * - strips per row
     - 1024, radial, pitch w / (1024 * 8) as on layer 5
   * - rows
     - 2, row 1 staggered by half a pitch
   * - E grid
     - E_t = 0.80 + 2.70 t / 31, t = 0 to 31, half step h = 2.70 / 62
   * - families
     - Fk is L0 to Lk and then D0 to D(4 - k), with disk Dj in slot 5 - j
   * - barrel half length
     - 1024 mm
   * - disk acceptance
     - \|cot\| up to 3.4, z0 in [-150, 150] mm

A track at the + end has cot = +E_t in lane t, and one at the - end has
cot = -E_t. Everything below is written for the + end, and the - end is its
mirror image (z and z0 change sign). A track from z0 reaches the disk at z_d
after a transverse path s = (z_d - z0) / cot, at radius
r = sin(rho s) / rho, and crosses layer L at z = z0 + cot asin(r_L rho) /
rho. The tables use the straight track (rho = 0), and the checks below use
both rho = 0 and rho_max.

Disk tables
~~~~~~~~~~~

One entry of table 8 serves both ends of a disk. All 40 entries are used.

.. code-block:: text

   pitch      = round(2^24 p_d),  p_d = w / 8192          (804)
   row_offset = round(2^15 p_d)                           (2)
   b_origin   = 0
   phi_origin = round(0x8000 + 2^16 (m w/8 - w/2 - asin((y_b cos phi_c - x_b sin phi_c) / 672))) mod 2^16

Here phi_c = k w - w/2 + (m + 1/2) w/8 is the module centre of sector k, and
the beam-spot correction is taken at the mid radius 672 mm. Table 9 holds
the phi origins of sectors k - 1 and k + 1, as table 7 does for the barrel.

.. code-block:: text

   table 10   T[b][c]  = round(asin(r_b rho_c) 2^16),   r_b in m
   table 11   B[b][t]  = round(r_b E_t),                 mm
   table 14   E[L][t]  = round(r_L E_t),                 mm, L = 0 to 4
   table 13   Z[j][t]  = 1024 - E[j][t],                 mm, j = 1 to 4

Table 12 gives, for disk d and point t, the r segments that a track can
cross when its z0 lies in [z0_min, z0_max], its cot lies in
[E_t - h, E_t + h] (both ends included) and \|rho\| <= rho_max. The lowest
radius comes from the steepest, most curved track from z0_max, and the
highest from the flattest straight track from z0_min. Both are widened by
1 mm for the beam spot.

.. code-block:: text

   r_low  = sin(rho_max (z_d - z0_max) / (E_t + h)) / rho_max - 1
   r_high = (z_d - z0_min) / (E_t - h) + 1
   lo     = max(floor((r_low  - 224) / 32), 0)
   hi     = min(floor((r_high - 224) / 32), 27)

When r_low >= r_28 or r_high < r_0, no such track crosses the disk inside,
and the word holds lo = 28 and hi = 27. The range over several lanes is then
the lowest lo and the highest hi. On D0 the ranges run from (28, 27) at
t = 0 to (1, 4) at t = 31, and on D4 the first 17 points are empty.

Table 13 is the largest lane z0 with which a track at exactly E_t crosses
layer j at \|z\| <= 1024, using the layer's E-grid constant so that it
matches the lane arithmetic. We keep the half step out of the table. A lane's
z0 interval is that of a track at exactly E_t, and a track between two
points is judged in every live lane, so a slot whose lanes disagree comes
out undecided. Moving the limit to E_t + h lost more families on the scan
below (425, 611 and 2140 tracks for the three pairs instead of 232, 0 and
63), so we did not.

Table 15 holds the weights round(2^14 / sigma) of families F0 to F4, region
(t >> 3 of the E lane) and slot, with sigma taken like the barrel's:

- r-phi: a two-strip cluster, so sigma = 2 p / sqrt(12) with the loaded
  pitch of the slot's surface. A disk slot has sigma 1.81 and weight 9036,
  and a barrel slot has the value of its layer in table 6.
- r-z: residuals are in units of 0.5 mm of z in every slot. A barrel slot
  has one z segment widened by sqrt(1 + E^2), so sigma =
  2 (32 / sqrt(12)) sqrt(1 + E^2) with E the E-grid value at
  t = 8 region + 3.5. A disk slot has one r segment, which the track turns
  into E times as much z, so its sigma is E times the barrel slot's.

.. list-table:: r-z weights of table 15
   :header-rows: 1

   * - Region
     - centre E
     - barrel slot sigma
     - weight
     - disk slot sigma
     - weight
   * - 0
     - 1.105
     - 27.5
     - 595
     - 30.4
     - 539
   * - 1
     - 1.802
     - 38.1
     - 430
     - 68.6
     - 239
   * - 2
     - 2.498
     - 49.7
     - 330
     - 124.2
     - 132
   * - 3
     - 3.195
     - 61.9
     - 265
     - 197.6
     - 83

Words 128 + i hold the reciprocal seeds r[i] = round(2^17 / (1 + (i + 0.5) /
256)), from 130816 at i = 0 to 65600 at i = 255. The seed is the reciprocal
of the middle of [1 + i/256, 1 + (i + 1)/256), which is the value with the
smallest largest relative error 1 - x r over that interval (at most 1/513),
so one Newton step leaves about 2^-18.

Disk tolerance, width and margin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A disk hit can lie anywhere between the smallest radius that a track in the
acceptance reaches on that disk and r_28. Over that range the grid spacing
moves phi0 as on a barrel layer, and the beam-spot correction, folded in at
672 mm, is off by the offset's share at the hit's own radius. With
\|b\| = 0.224 mm the beam-spot offset from the axis,

.. code-block:: text

   r_reach[d] = max(r_0, sin(rho_max (z_d - 150) / 3.4) / rho_max)
   disk_tol[d] = ceil(2^16 max over r in [r_reach[d], r_28] of
                      (|r - r_ref| spacing / 2 + |b| |1/r - 1/672|)) + 8
   disk_maxw[d] = ((16 pitch_d) >> 8) + 2 disk_tol[d]
   disk_margin[d] = ceil(2^16 max bend) + disk_tol[d]

with r in mm where it is divided and in m where it multiplies the spacing,
and r_ref = 625 mm as for the barrel. The extra 8 units again cover the
beam-spot width and rounding. Both terms are largest at r_28 on every disk
(104.6 and 8.7 units), so every disk has the same tolerance.

The bend between two crossings of a track at rho_max is
rho_max times the difference of their transverse paths. The margin of disk
d takes the largest bend over the tracks in the acceptance that cross disk
d and the anchor surface inside, for the anchors that a hit of disk d can
meet: D0 and D1 in every family that holds disk d, L4 with D0 in F4, and L5
with D0 in the ownership rule. A sector sends its neighbors the disk
clusters within disk_margin[d] of the shared boundary, by the barrel rule.

.. list-table:: Per-disk values, phi units
   :header-rows: 1

   * - Disk
     - r_reach (mm)
     - needed
     - tol
     - maxw
     - margin
   * - D0
     - 279.4
     - 113.4
     - 122
     - 294
     - 2098
   * - D1
     - 349.9
     - 113.4
     - 122
     - 294
     - 1606
   * - D2
     - 441.0
     - 113.4
     - 122
     - 294
     - 2820
   * - D3
     - 573.2
     - 113.4
     - 122
     - 294
     - 3895
   * - D4
     - 749.3
     - 113.4
     - 122
     - 294
     - 4738

The bend of D0 is set by L4 in F4, and that of every other disk by D0.
``python3 tools/wac_tables.py --checks`` prints these values.

Coverage
~~~~~~~~

Every track with \|cot\| <= 3.4 and z0 in the luminous region must cross
all six surfaces of at least one family inside (layers at -1024 <= z <
1024, disks at r_0 <= r < r_28), within that family's grid (the barrel grid
for F5, the E grid for the others). The check takes both rho = 0 and
rho_max and runs at the corners and on a scan:

- corners: z0 = -150 and +150, with cot just below and just above the value
  at which each layer is crossed at z = 1024 and each disk at r_0 and r_28,
  and cot = 3.4 (42 tracks per curvature, since the edges of L0 and r_0 lie
  beyond cot = 3.4);
- scan: z0 in steps of 0.5 mm and cot from 0 to 3.4 in steps of 0.0005
  (4,087,401 tracks per curvature).

The check passes with the reference geometry, with no track left without a
family on the corners or the scan at either curvature. The tightest case is
a track that just misses a layer and has to reach its family's last disk
inside r_28.

.. list-table:: Last disk of F(j - 1) for a track crossing layer j at z = 1024, mm
   :header-rows: 1

   * - Transition
     - straight, z0 = -150
     - straight, z0 = +150
     - rho_max, z0 = -150
     - rho_max, z0 = +150
   * - L1 to D4
     - 898.2
     - 1079.5
     - 897.2
     - 1077.7
   * - L2 to D3
     - 958.3
     - 1115.6
     - 957.2
     - 1113.7
   * - L3 to D2
     - 996.6
     - 1115.6
     - 995.6
     - 1114.0
   * - L4 to D1
     - 1040.7
     - 1116.5
     - 1040.0
     - 1115.4
   * - L5 to D0
     - 1064.7
     - 1087.0
     - 1064.5
     - 1086.6

The margin to r_28 = 1120 mm is 3.5 mm at the worst (L4 to D1). Disks D1 to
D3 sit at 1340, 1650 and 2100 mm for this. At 1350, 1700 and 2150 mm three
regions of about 0.04 in cot at z0 near +150 mm had no family, and
boundaries from 264 mm would have closed them as well, at the cost of wider
tolerances and margins.

``make tables`` runs the check and fails when a track has no family.

Family of a disk-anchored seed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A seed anchored on D0 (inner L0 or L1) or on D1 (inner L0) decides slots 1
to 4 from its two hits. The specification does not give this step yet, and
we assumed the following rule. The inner hit is its z segment widened by
ztol (17 mm on L0, 12 mm on L1) and the disk hit is its r segment. At lane
t the two hits and the luminous window give

.. code-block:: text

   lo[t] = max(z0_min, z_lo - E[i][t], z_d - B[b + 1][t])
   hi[t] = min(z0_max, z_hi - E[i][t], z_d - B[b][t])

and the eight lanes are picked as for a seed's cot(theta) lanes. At a live
lane, slot j is barrel when hi[t] <= Z[j][t], disk when lo[t] > Z[j][t] and
undecided otherwise. The slot is barrel or disk when every live lane says so,
and undecided when they differ. An inner L1 fixes slot 1 to barrel and a D1
anchor fixes slot 4 to disk. At the - end the same test applies to the
mirrored interval [-hi, -lo].

We ran the rule over every inner z segment and anchor r segment of each
pair, so over every seed that the lane test lets through. No seed leaves
more than one slot undecided. On one lane, the z0 interval is at most 66
mm wide while the limits of neighboring layers lie at least 104 mm apart.
Over the live lanes of one seed, the radius at which the track leaves the
barrel spans at most 33 mm, against at least 130 mm between layers 1 to 4.

.. list-table:: Seeds by undecided slots
   :header-rows: 1

   * - Pair
     - seeds
     - none undecided
     - one undecided
     - two or more
   * - L0 and D0
     - 212
     - 188
     - 24
     - 0
   * - L1 and D0
     - 149
     - 133
     - 16
     - 0
   * - L0 and D1
     - 199
     - 175
     - 24
     - 0

We then took the straight tracks of a scan (z0 in steps of 1 mm, cot from
0.01 to 3.4 in steps of 0.001) that cross both seed surfaces inside, and
compared each seed's decision with the track. A wrong slot is decided
against the track's real crossing, and a family is lost when the pair can
seed a family that the track crosses in full but the seed's one or two
families are not among them.

.. list-table:: Seeds of true tracks, straight tracks
   :header-rows: 1

   * - Pair
     - seeds
     - no live lane
     - one undecided
     - wrong slot
     - family lost
   * - L0 and D0
     - 727920
     - 0
     - 138183
     - 347
     - 347
   * - L1 and D0
     - 537406
     - 369
     - 73864
     - 102
     - 102
   * - L0 and D1
     - 663422
     - 180
     - 117524
     - 122
     - 55

Every wrong slot has its layer crossed near the barrel end. The tracks
without a live lane lie at z0 from +130 to +150 mm. Their nearest lane
places the disk hit's z0 beyond the luminous window, because the disk's r
segment is not widened for the half step as the barrel hits are by ztol.
Widening the disk hit's z0 extent by 15 mm, or the luminous window of this
test by 15 mm, removes them on the straight scan. The seed's family rule and
this widening belong to the disk track path, which is not built yet, so
these figures are the table tool's estimate for it (``--checks``, rho = 0 and
rho_max, the second giving 346 and 152 seeds without a lane).
