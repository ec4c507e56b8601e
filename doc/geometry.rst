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

Tables
------

The r-phi lane constant of layer L at point c is round(asin(r_L rho_c) 2^16).
The seed-pair constant of pair p at point c is the difference of the anchor
and inner layers' lane constants, so the seed bound and the r-phi stage agree.
The r-z lane constant is round(r_L cot_t) in mm.

The phi origin of each module folds in the beam-spot offset at the module's
centre, as seen from the nominal axis.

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

``make tables`` writes the table images and prints the analytic turn-on,
obtained by integrating the minmax function over curvature as in section II
of "Trigger Processor Algorithm for a Tracking Detector in a Solenoidal
Magnetic Field", together with the check that the tolerance covers the grid
spacing.
