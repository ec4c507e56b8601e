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
geometry table of sector k for the neighbor sectors' models. The other
tables do not depend on the sector.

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
spacing. The script exits with an error when that check fails.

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
