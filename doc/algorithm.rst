Waconia-TF algorithm
====================

This note gives the arithmetic that the RTL and the reference model both
follow, bit for bit. The method is the minmax function of "Trigger Processor
Algorithm for a Tracking Detector in a Solenoidal Magnetic Field" (sections
II and III). For a curvature point c, a hit at radius r with edges lead and
trail maps to the phi0 interval [lead - S(r, c), trail - S(r, c)], where
S(r, c) = asin(r rho_c) is loaded from a table. A set of hits is a track at
point c when the minimum of the trailing values is not below the maximum of
the leading values. The seed bound and the row merge come from "A first level
tracking trigger for the upgraded D0 detector" (the doublet layers and the
road definition).

Notation. Phi values are unsigned 16-bit in units of 2^-16 rad, the sector
centre at 0x8000. Table constants are signed 16-bit. Inside the minmax
datapath, phi0 values are 18-bit signed: a hit edge is zero-extended, a
constant sign-extended, and sums and differences cannot overflow. ``>>`` is a
shift that drops the low bits. ``sat16(x)`` clamps x to 0..65535. All other
phi sums are taken modulo 2^16.

Edge conversion
---------------

A kept cluster word with layer L, module m, row, strip, width and zseg, in an
event framed under bank b, uses the geometry entry g of (b, L, m). A word from
a neighbor link uses the same entry except its phi origin, which is the
neighbor origin of (b, side, L, m) in table 7: the phi origin that the
neighbor sector itself loads for that module. So a neighbor hit is converted
exactly as the neighbor converts it and then moved into this sector's frame
by the offset below, and the edge tolerance carries no conversion error.

.. code-block:: text

   lead  = g.phi_origin + (row ? g.row_offset : 0) + ((strip * g.pitch) >> 8)
   trail = lead + (((width + 1) * g.pitch) >> 8)
   z_lo  = g.z_origin + zseg * g.seg_len          (12-bit signed, wrapping)
   z_hi  = z_lo + g.seg_len

Row merge
---------

Each link keeps one pending cluster. For each converted cluster N, with P the
pending one:

- If P exists, belongs to the same event as N, has the same layer, module
  and zseg, the other row, and max(P.lead, N.lead) < min(P.trail, N.trail),
  the pair is emitted as one hit with lead = max(P.lead, N.lead), trail = min(P.trail, N.trail) and the z
  extent of P. Nothing is pending afterwards.
- Otherwise P, if it exists, is emitted alone and N becomes pending.

When a link's share ends (TLAST, a forced end by a new tag or the window
close), the pending cluster is emitted if it belongs to that share's event.
A pending cluster of the other open event stays pending. Emitted hits keep
the order in which they were formed.

Tolerance and neighbor offset
-----------------------------

Every emitted hit of layer L is widened by the layer's edge tolerances and
moved into this sector's frame:

.. code-block:: text

   lead  = lead  - tol[L] + offset
   trail = trail + tol[L] + offset
   z_lo  = z_lo  - ztol[L]          (12-bit signed, wrapping)
   z_hi  = z_hi  + ztol[L]

with offset 0 on home links, minus the sector width on the left neighbor and
plus the sector width on the right neighbor.

Hit store
---------

Each layer of each event keeps one run of hits sorted by leading edge. Home
hit i of the layer (counting from zero, in emission order) goes to address
8 + i. Left-neighbor hit j of the layer goes to 7 - j. Right-neighbor hit j
goes to 8 + n_home + j, where n_home is the number of home hits of the layer
in this event. The run is [start, stop) with start = 8 - n_left and
stop = 8 + n_home + n_right, and home_end = 8 + n_home.

A hit that breaks the order of its own stream is dropped as an order error
and takes no address: a home or right-neighbor hit whose lead is below the
previous kept hit of that stream, layer and event, or a left-neighbor hit
whose lead is above the previous kept one. The order between the three
streams is not checked.

The bin of a phi value is ``bin(x) = x >> 9`` (128 bins). Once all hits of
an event are written, the index of every layer is

.. code-block:: text

   idx(b) = start + (number of hits in the run with bin(lead) < b),  0 <= b <= 128

so idx(128) = stop. On a sorted run, idx(b) is the first address whose lead
is in bin b or above.

Disk hits
---------

A disk word is converted like a barrel word, with the disk geometry entry
g of (b, d, m) for disk d and module m. A word from a disk neighbor link
takes the phi origin of (b, side, d, m) in table 9 instead, as table 7 does
for the barrel.

.. code-block:: text

   lead  = g.phi_origin + (row ? g.row_offset : 0) + ((strip * g.pitch) >> 8)
   trail = lead + (((width + 1) * g.pitch) >> 8)
   rb    = min(g.b_origin + rseg, 27)
   z_lo  = rb,  z_hi = rb + 1          (boundary numbers, not mm)

The row merge is the one above, where two clusters pair only when they have
the same disk, end, module and r segment. A share's pending cluster is also
emitted when the end changes. The disk hit is then widened by the disk's
tolerance and moved into this sector's frame,

.. code-block:: text

   lead  = lead  - disk_tol[d] + offset
   trail = trail + disk_tol[d] + offset

with the offsets of the barrel links. The boundary numbers are not widened.

Disk runs
---------

Store j holds the barrel run of layer j at addresses 0 to 79 and, for j = 1
to 5, the two end runs of disk 5 - j in the region 80 to 167. Store 0 holds
layer 0 alone. Each end run is laid out like a barrel run moved up by 80, in
its own run address:

- home hit i of the end (counting from zero in emission order) at run
  address 88 + i;
- left-neighbor hit j of the end at 87 - j;
- right-neighbor hit j of the end at 88 + n_home + j, with n_home the home
  hits of that end in this event.

The run is [start, stop) in run addresses with start = 88 - n_left and
stop = 88 + n_home + n_right, and home_end = 88 + n_home. The run address of
the negative end is its store address. The positive end fills the region
from the top, so a hit at run address a is at store address 247 - a. With
at most 64 home and 8 overlap hits per disk and side over both ends, the two
runs never meet. A hit's identity is its store, its store address and the
event.

The order check runs per stream and end. A disk home hit, or a disk
neighbor hit of the same disk, of the positive end that follows one of the
negative end in its share is dropped as an order error. Within an end, a
home or right-neighbor hit whose lead is below the previous kept hit of that
stream, end, disk and event, or a left-neighbor hit whose lead is above it,
is dropped as an order error. An order error takes no address.

Each end run has its own bin index in run addresses, built at the same time
as the barrel index and by the same rule,

.. code-block:: text

   idx(b) = start + (number of hits in the run with bin(lead) < b),  0 <= b <= 128

A read of a run by run address returns the hits at run addresses a to
a + 3 (a quad) or a to a + 7 (a road read), which for the positive end are
the store addresses 247 - a down to 247 - a - 7. An address at or past the
run's stop is empty.

Seed pairs and the curvature bound
----------------------------------

The seed pairs are P0 (inner layer 0, anchor layer 5), P1 (1, 5) and P2
(0, 4). D[p][c] is the seed-pair constant of pair p at grid point c. For an
anchor hit A and an inner hit I:

.. code-block:: text

   LT = A.lead  - I.trail          (17-bit signed)
   TL = A.trail - I.lead
   compatible[c] = (LT <= D[p][c]) and (D[p][c] <= TL)

I and A form a seed when some point is compatible. Let lo and hi be the
lowest and highest compatible points and n = hi - lo + 1. When n <= 8 the
seed's lanes start at base = min(lo, 24). When n > 8 they start at
base = lo + ((n - 8) >> 1) and the seed is wide. Lane k is grid point
base + k, and the seed's live mask is compatible[base + k].

The inner hits examined for anchor A under pair p are the addresses
[idx_i(bin(lo)), idx_i(bin(hi) + 1)) of the inner layer, with

.. code-block:: text

   lo = sat16(A.lead - win[p] - maxw[inner layer])
   hi = sat16(A.trail + win[p])

Home anchors are the addresses 8 to home_end - 1 of the anchor layer. The
anchors of the neighbor regions give neighbor seeds (see Ownership across
sectors).

Seed order and budget
---------------------

Two engines walk the anchors. Engine A walks layer 5 for P0 and P1, engine B
walks layer 4 for P2. Each walks the left region from run address 7 down to
start, then the right region from home_end up to stop - 1, and then the home
anchors in address order, so that a budget cut never leaves a neighbor anchor
unexamined while a home anchor of the same engine was examined. A disabled pair examines nothing, and
an engine whose pairs are all disabled has no work.

For each anchor, each enabled pair's examined range is cut into chunks of
four consecutive addresses (the last may be shorter). Engine A gives each
anchor max(1, chunks of P0, chunks of P1) items, and item j offers the seeds
found in chunk j of P0 and then in chunk j of P1, each in address order.
Engine B gives each anchor max(1, chunks of P2) items in the same way.

An inner hit I and an anchor hit A of a pair are offered as a seed only
when they have a compatible curvature point and a compatible cot(theta)
point. The cot(theta) test is the one of r-phi entry (see z window at r-phi
entry) over all 32 points, with the luminous window of the event's bank.
A pair that fails only the cot(theta) test is not offered, takes no step,
slot or place among the 128 seeds, and counts in counter 22 in the step in
which its item becomes the engine's current item. Pairs of items that never
become current are not counted. The tables that the table generator writes
have cot(theta) constants that rise with the grid point, so the compatible
points form one run, and an offered seed always has a live cot(theta) lane
at r-phi entry.

Seeding runs for 64 steps, numbered from 0. Engine A has priority in even
steps and engine B in odd steps. In each step:

#. Up to two seeds are taken from the current item of the engine with
   priority, in offer order.
#. The slots left are filled from the other engine's current item, in offer
   order.
#. An engine whose current item has nothing left moves to its next item.
   An item with no seeds therefore costs exactly one step.

With fixed priority, engine A would take both slots whenever its items hold
two seeds, and tracks that only P2 can seed would be lost under load.

The seeds taken in a step enter the r-phi pipeline in that step, the first
in slot 0. Seed order, and therefore candidate order, is step order and then
slot order. At most 128 seeds are taken. When the 64 steps end, every anchor
whose items are not all finished (the current one and those after it in its
engine's walk) counts as not examined, and the event gets ``seed_cut``. Every
wide seed taken sets ``seed_wide`` and counts.

Road windows
------------

For a seed with inner layer i, anchor layer a and lanes c_k = base + k, with
S[L][c] the r-phi lane constant:

.. code-block:: text

   mx[k] = max(I.lead  - S[i][c_k], A.lead  - S[a][c_k])
   mn[k] = min(I.trail - S[i][c_k], A.trail - S[a][c_k])
   live[k] = mn[k] - mx[k] >= 0

The seed's live mask from the seed generator is not used here. A seed with
no live lane makes no candidate, reads no road and counts nothing. For every
other layer L the road window is

.. code-block:: text

   win_lo[L] = min over live k of (mx[k] + S[L][c_k])
   win_hi[L] = max over live k of (mn[k] + S[L][c_k])

and the lookup reads the eight addresses idx_L(bin(q)) to idx_L(bin(q)) + 7,
with q = sat16(win_lo[L] - maxw[L]). An address at or past stop is empty. A
read hit h overlaps the window when h.lead <= win_hi[L] and
h.trail >= win_lo[L], and it is usable when it overlaps and its z extent
meets the layer's z window (below). The first two usable hits in address
order are hit A and hit B of the layer. A third usable hit sets
``third_hit`` and counts once for that seed and layer. Windows are computed
once, at entry, and layer 5's window is also used by the ownership rule. The
inner layer is never read, and the anchor layer is read only when it is
layer 5.

Eight reads, not four, because of the hits that come before a true hit in
address order: those between the start of q's bin and the true hit's leading
edge, on average about 1.5 at the caps (64 home clusters over 25,736 phi
units, half a bin of 512 units plus maxw before the window). Counting those
hits as Poisson with mean 1.5, a true hit falls past four reads at about 6 %
of roads per layer at the caps and past eight at about 5 x 10^-4, inside the
limit of 10^-3. This is an estimate; the test below measures it. The store keeps eight
banks by address for this (see ``design.rst``). The top-level test
``road_reads_at_caps`` measures the rate.

z window at r-phi entry
-----------------------

A noise hit that fits a road in phi but not in z could take a layer by the
hit count, and the r-z stage would then drop the hit or the whole
candidate. So each seed's cot(theta) points are picked at r-phi entry, from
its inner hit I and anchor hit A and the luminous window of the event's bank,
with the r-z lane constants R of table 4 and no division:

.. code-block:: text

   lo[t] = max(z0_min, I.z_lo - R[i][t], A.z_lo - R[a][t])
   hi[t] = min(z0_max, I.z_hi - R[i][t], A.z_hi - R[a][t])
   compatible[t] = hi[t] - lo[t] >= 0

This is exactly the r-z lane pick (see r-z minmax): t_lo, t_hi, n and base as
there, lane k is point t_k = base + k, live when compatible[t_k], and a wide
pick sets no flag and counts nowhere. A seed with no live cot(theta) lane
makes no candidate and counts in counter 22, whether its r-phi lanes are live
or not. It sets no flag and reads no road, so it adds nothing to
``third_hit`` or ``hyp_drop``. Its seed step and its place among the 128
seeds are spent. For every layer L that is read, the z window is

.. code-block:: text

   zwin_lo[L] = min over live k of (lo[t_k] + R[L][t_k])
   zwin_hi[L] = max over live k of (hi[t_k] + R[L][t_k])

in 17-bit signed mm, with no wrap, and a read hit meets it when
h.z_hi >= zwin_lo[L] and h.z_lo <= zwin_hi[L]. A hit that overlaps in phi
but not in z is not usable: it takes neither a hypothesis slot nor the third
hit count, but it still counts as read for the ownership rule below. The
layer-5 read that P0 and P1 make for the ownership rule gets its z window
too, and its third usable hit counts like any other.

Layer stages
------------

Layers are applied in order 0 to 5. A hypothesis has, per lane, mx, mn and
live, a layer mask and a hit address per layer. The entry hypothesis has the
seed's two hits in its mask.

In the inner and anchor layers the seed's own hit is kept and nothing else
happens. In every other layer each hypothesis H makes up to three children:
H itself (skip), H with hit A and H with hit B. Taking hit h at layer L is

.. code-block:: text

   mx'[k]   = max(mx[k], h.lead  - S[L][c_k])
   mn'[k]   = min(mn[k], h.trail - S[L][c_k])
   live'[k] = live[k] and (mn'[k] - mx'[k] >= 0)

and a child with no live lane is discarded. An edge landing exactly on
mn = mx leaves the lane live.

Children are ranked by this total order, best first:

#. more hits in the mask;
#. more live lanes;
#. the narrower best-lane interval, where the best lane is the live lane
   with the largest mn - mx (the lowest k on a tie) and its width is
   mn - mx;
#. the lower address of the hit taken at this layer, compared only between
   two children that took a hit here;
#. the child of the better-ranked parent. A skip child can tie with the
   other parent's hit child when its own parent has one hit more, and this
   rule then puts the skip child first.

A stage keeps the best two children and drops the rest. Every live child
that is not kept sets ``hyp_drop`` and counts once, so a stage can count up
to four per seed. The parents of a stage are its two kept hypotheses in rank
order, and the entry stage has the single seed hypothesis.

Acceptance
----------

A grid point c is high pT when 16 - H <= c <= 15 + H, with H the high-pT half
width. Its hit threshold is the high-pT threshold, and otherwise the low-pT
one. After layer 5 the hypotheses are examined best first. A hypothesis
qualifies when some live lane k has at least the threshold of c_k hits in
its mask. The first qualifying hypothesis becomes the candidate. Its best
lane is the qualifying lane with the largest mn - mx (the lowest k on a tie),
and the candidate reports c_k, mx[k] and mn[k] of that lane.

For every layer in the mask the candidate carries the hit address, the phi
centre (lead + trail) >> 1 taken in 17 bits, and z_lo and z_hi. Layers not in
the mask carry zeros.

Redundant fallback candidates
-----------------------------

When P0 is enabled, a P1 candidate with a layer-0 hit and a P2 candidate with
a home layer-5 hit (address 8 to home_end - 1) are dropped without a flag,
because P0 finds those tracks. This keeps the candidate cap for distinct
tracks. For a neighbor candidate of X, the home layer-5 hit is a hit of X's
region. These drops come before the cut drop of the ownership rule, so such
a candidate sets no ``xsec_drop`` and does not count in counter 13.

Ownership across sectors
------------------------

A track belongs to the sector of its anchor hit, and two sectors must never
report the same track. A neighbor X decides with all of its own hits, and
this sector sees them only near the shared boundary, so no test of X's lists
can tell the tracks that X reports from the noise that X builds nothing
from. Each sector therefore runs X's own seeds on the anchors of X that it
receives, through its seed generator, r-phi pipeline and r-z stage, and
duplicate removal decides between a home candidate and X's candidate of the
same hits by a rule that both sectors apply alike.

Neighbor seeds
~~~~~~~~~~~~~~

The anchors of the left neighbor are the hits of the left region of the
anchor layer's run (run addresses start to 7), and those of the right
neighbor the hits of the right region (home_end to stop - 1). Engine A walks
the layer-5 anchors of both regions for P0 and P1 and engine B the layer-4
anchors for P2, in the order given under Seed order and budget. A seed on
such an anchor is a neighbor seed of that side, and its candidate is a
neighbor candidate. A neighbor candidate is never fitted or reported. It
stands for the candidate that X builds from the same two hits.

A neighbor seed of X pairs its anchor only with inner hits that X holds:

- the hits of X's region of the inner layer's run;
- the home hits J of the inner layer L that X can have received. For the
  left neighbor these are the home hits with home_end < 16 or lead(15) >=
  J.trail - maxw[L], for the right neighbor those with home_end < 16 or
  lead(home_end - 8) <= J.lead + maxw[L], where lead(a) is the lead of the
  hit at run address a.

A cluster word of a home hit J lies within maxw[L] of J, so when the
condition fails for J, at least eight cluster words lie strictly nearer the
boundary than every word of J, and X's list, which holds the eight nearest,
holds none of J's words. Any other inner hit of the examined range (a home
hit that X cannot have received, or a hit of the other neighbor's region)
offers no neighbor seed, like a hit that is not compatible. Chunks and items
are formed as for a home anchor.

In r-phi a neighbor seed reads its roads and forms its hypotheses exactly as
a home seed does, with every hit of the run. A neighbor candidate can thus
use a hit of this sector that X does not hold, which only adds to it. The
redundant fallback drops take X's region as the home region of a neighbor
candidate of X. Neighbor candidates count towards the event's 64 candidates
and go through r-z like home candidates.

Candidates that a neighbor copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

X builds its copy of a home candidate only from hits that X holds, and the
copy matches only where X forms each hit from the same words as this sector.
At the end of r-phi a home candidate records for each side whether that
neighbor holds every hit of its mask for certain. A candidate whose hits X
all holds for certain is copied by X. A neighbor candidate is copied by
nobody.

A hit of X's region is held by X for certain. For a home hit h of layer L
the test uses the words of the home share of L, counted from 0 in the order
of the link among the well-formed words, with lead_k the leading edge of
word k as the edge conversion gives it, before the tolerance. A single hit
has its word at position f = l, and a merged pair its words at f and
l = f + 1.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Kept for
     - Meaning
   * - ``pair``
     - each home hit
     - the row merge formed h from two words
   * - ``f``
     - each home hit
     - position of h's first word in its share, 0 to 63
   * - ``alone``
     - each home hit
     - the condition below, from the words f - 2 to l + 2
   * - ``n[L]``
     - each layer
     - well-formed words of the home share, 0 to 64
   * - ``clean[L]``
     - each layer
     - the ingest set neither ``order_err`` nor ``trunc[L]`` in the event's
       header, the share ended with TLAST on a kept cluster word and that
       end reached the hit store in the word's own cycle, and lead_k >=
       lead_(k-1) for every word

With above(k) true when lead_k > lead_(k-1), and pairs(k) true when words
k - 1 and k have the same module and zseg, different rows and
max(lead) < min(trail) (the row merge's test without the pending state),
both taken as above(k) = 1 and pairs(k) = 0 outside 1 <= k < n[L]:

.. code-block:: text

   alone = above(f - 1) and above(f) and not pairs(f) and above(l)
           and above(l + 1) and not pairs(l + 1) and above(l + 2)

   left:   clean[L] and alone and lead + tol[L] < home_lo + margin[L]
           and l + 1 <= 8

   right:  clean[L] and alone and low >= home_hi - margin[L]
           and n[L] - f <= 8,
           low = lead + tol[L] for a single hit,
           low = trail + tol[L] - maxw[L] for a pair

Here lead and trail are h's stored edges, margin[L] is the overlap margin of
the reference geometry (5015, 4202, 3322, 2316, 1235 and 1273 units for
layers 0 to 5, fixed and not loaded), and tol[L] and maxw[L] are loaded. The
edge former can form ``pair``, ``f`` and ``alone`` while it merges, with
``alone`` complete two words after h's last word. The test is sufficient for
these reasons:

- The words of a clean share are all the words that the sender has for the
  layer. The header flags show every word that the ingest dropped, and a
  share that ended with TLAST on a kept word lost no word to the close or
  to a new tag.
- In a clean share every word before f lies strictly below h's words and
  every word after l strictly above them, because above(f) and above(l + 1)
  hold and the leads do not decrease.
- Every word of h is sent to X. X's list takes a word by its converted
  leading edge. A single word's lead is lead + tol[L], and a pair's larger
  word lead is lead + tol[L]. The first word of a pair ends at or above
  trail - tol[L] and is at most maxw[L] - 2 tol[L] wide, so its lead is at
  least low.
- Every word of h is among the eight that X's list keeps. On the left the
  words that lie as near the boundary as h's farthest word, ties included,
  are exactly words 0 to l, and on the right words f to n[L] - 1.
- X forms h from the same words. X's list is in order of leading edge,
  nearest the boundary first, with equal edges in any order, and X pairs a
  word only with the one just before it in the list. Because words f - 1,
  f, l, l + 1 and l + 2 each lie strictly above the word before them, in
  every order that the contract allows no word falls between the two words
  of a pair, and the words next to h are words f - 1 and l + 1. Neither can
  pair with h, so X forms h alone or as the same pair, with the same
  edges. Hits formed from a list in order of leading edge keep the order of
  their stream, so X drops none of them as an order error.

A share that is not clean, or a hit with a tie or a possible partner next to
it, is held for certain by nobody. In particular, two words of one row at
the same strip in different z segments are a tie, and the sender's order
between them can change which words X pairs. The ingest's ``order_err``
does not name a link, so a malformed word on any link of the event, neighbor
and disk links included, leaves every layer not clean. The hit store's
order drops, which set ``order_err`` later, do not count.

A share can lose its tail without a flag. When a link stalls or lags, the
close ends its share and the later words are late words, and a new tag
ends it by step 2. The lost words are the last of the share, on the right
the ones nearest the boundary, and the sender's list still holds them.
Such a share is not clean, and neither is one that ended on a dropped word
(malformed or over the cap) or on an empty word. The ingest sometimes holds
a TLAST end back for a cycle (``design.rst``, "Share ends"). That end then
reaches the hit store without its word, as a forced end does, and the share
is not clean either.

When X's list of any layer was cut, X can hold an anchor, an inner hit or a
road hit that this sector does not receive. A home candidate that is not
copied by X is then dropped when at least N_SHARED of its hits may be held by
X, that is, lie in X's region or are home hits of layer L with trail -
maxw[L] < home_lo + margin[L] (left) or lead + maxw[L] >= home_hi -
margin[L] (right). Every cluster word of a hit lies within maxw[L] of it, so
a hit outside that range has no word inside X's margin. The drop comes after
the redundant fallback drops and before the candidate cap, sets
``xsec_drop`` and counts in counter 13. N_SHARED = 0 never drops.

The decision
~~~~~~~~~~~~

In duplicate removal, a home candidate C and a neighbor candidate N of side
X that share at least N_SHARED hits (same layer and same hit address, as in
duplicate removal) are taken for one track built in two sectors. C yields
to N when X is the left neighbor, or when C is not copied by X. Otherwise N
has no effect on C.

- A neighbor candidate removes every kept track that yields to it. Each
  removal sets ``xsec_drop`` and counts in counter 13. The neighbor
  candidate then takes a place in the event's neighbor list, which holds
  16. When the list is full it takes none, sets ``xsec_drop`` and counts in
  counter 13, and later home candidates are not compared with it.
- A home candidate that yields to an entry of the neighbor list is dropped
  before the kept-list compare, sets ``xsec_drop`` and counts in counter 13.
- Neighbor candidates take no part in the ranking among home candidates and
  are not compared with each other.

So of two sectors that both build a track, the left one keeps it, and a
candidate that the other sector cannot copy yields to that sector's.

Let sector S report C and its right neighbor R report C', two candidates
that share at least N_SHARED hits:

- If R copies C, R holds both seed hits of C and builds the neighbor seed of
  the same two hits. Its roads read every hit of C, so its candidate meets
  the threshold, shares C's hits with C' and removes C' in R, because S is
  R's left neighbor.
- Otherwise S yields C to its copy of C', which it builds when the anchor of
  C' lies in R's list and the inner hit of C' is one that R holds. Two
  candidates that share three hits in three layers are compatible at points
  at most five apart: the widest pair of such layers is layers 0 and 2, which
  at their largest widths (377 and 170 units) are compatible over 5.2 points
  of 106 units. Their anchors at layer 5 then lie at most 5 x 316 + 2 x 226 =
  2032 units apart. So when C is not copied because its anchor lies beyond
  margin[5] = 1273 units inside S, the anchor of C' lies within 759 units of
  the boundary, inside R's margin. A track with a hit inside margin[m] of
  layer m bends by less than margin[0] - margin[m] between layers 0 and m,
  so the inner hit of C' lies inside R's margin of its layer too. Both are
  in R's lists unless a list was cut, which the cut drop covers.

The argument holds for N_SHARED >= 3 and assumes that both sectors load the
same tables. The two sectors can still differ where one cut seeds or
candidates, where a hit that one sector reads and the other does not
changes which hypothesis is kept, or where the other sector lacks a hit of
a candidate that it does not copy for certain, so that its copy falls below
the hit threshold while this sector builds no copy of the other's candidate. The walk order puts the neighbor anchors
first, so a neighbor seed or candidate is cut only in an event that also
cuts home seeds or candidates.

A track is lost when the right neighbor builds a home candidate that the
copy test cannot show it copies. Take a home candidate C of sector S that R
builds as C' from the same hits, where a word of one of C's hits has a tie
or a possible row partner next to it, or S's home share of one of its
layers is not clean. S then marks C as not copied by R and yields it to
its copy of C', and R yields C' to its copy of C, because S lies on its
left. Neither sector reports the track. The test is kept sufficient,
because a home candidate marked as copied that R does not build from the
same hits could be reported by both sectors. The two-sector tests of the
test plan ("Ownership cases in two sectors") count these losses.

Candidate cap
-------------

The first 64 candidates of an event, in candidate order, go on, neighbor
candidates among them. Later ones are dropped, set ``cand_cut`` and count.

r-z minmax
----------

Candidates go on to r-z in candidate order, one per cycle. The r-z view is
the same minmax in z0 = z - r cot(theta), at 32 cot(theta) grid points t,
with R[L][t] the r-z lane constant of layer L (signed mm, table 4). Values
inside r-z are 17-bit signed mm. For a candidate of pair p with inner layer
i and anchor layer a, and with z_lo[L], z_hi[L] the z extent it carries for
layer L, the lanes are picked from the two seed hits and the luminous window
of the event's bank:

.. code-block:: text

   lo[t] = max(z0_min, z_lo[i] - R[i][t], z_lo[a] - R[a][t])
   hi[t] = min(z0_max, z_hi[i] - R[i][t], z_hi[a] - R[a][t])
   compatible[t] = hi[t] - lo[t] >= 0

Let t_lo and t_hi be the lowest and highest compatible points and
n = t_hi - t_lo + 1. As for a seed's curvature lanes, base = min(t_lo, 24)
when n <= 8 and base = t_lo + ((n - 8) >> 1) otherwise, but a wide pick sets
no flag and counts nowhere. Lane k is point t_k = base + k and starts with
mx[k] = lo[t_k], mn[k] = hi[t_k] and live[k] = compatible[t_k]. A candidate
with no live lane at this point (no compatible point at all, or, with a table
whose compatible points are not contiguous, none among the eight) is dropped,
sets ``rz_drop`` and counts in counter 14.

The other layers of the mask are then applied one at a time, in order 0 to
5:

.. code-block:: text

   mx'[k]   = max(mx[k], z_lo[L] - R[L][t_k])
   mn'[k]   = min(mn[k], z_hi[L] - R[L][t_k])
   live'[k] = live[k] and (mn'[k] - mx'[k] >= 0)

If no lane would stay live, the hit of layer L is dropped instead. It leaves
the mask, the lanes keep their values, ``rz_drop`` is set and counter 19
counts, also when the candidate is dropped later. An edge exactly on
mn = mx leaves the lane live, as in r-phi. No comparison in r-z wraps.

After layer 5 the candidate needs as many hits as the class of its r-phi
lane c demands (the high-pT threshold when 16 - H <= c <= 15 + H, the low-pT
one otherwise). With fewer it is dropped, sets ``rz_drop`` and counts in
counter 14. The best r-z lane is the live lane with the largest mn - mx, the
lowest k on a tie. The candidate leaves with its final mask, cot_lane =
t_k, and its z0 interval z0_max = mx[k] and z0_min = mn[k] of that lane
(not to be confused with the window parameters of the bank). The r-phi interval is
not recomputed when a hit is dropped. It stays a valid bound, because fewer
hits can only widen it.

Duplicate removal
-----------------

The kept list of an event holds up to 32 tracks in slots 0 to 31. It starts
empty with every event. For a candidate C and a kept track E, shared(C, E)
is the number of layers that are in both masks with the same hit address.
C and E are duplicates when N_SHARED is not zero and shared(C, E) >= N_SHARED,
so N_SHARED = 7 never matches. N_SHARED is read from the candidate's bank.
Two tracks are ranked by:

#. more layers in the mask;
#. the narrower r-phi interval, phi0_min - phi0_max, compared exactly;
#. the earlier one, which is always the kept track.

Each candidate, in order:

- If some kept duplicate ranks above C, C is dropped and counter 20 counts
  one.
- Otherwise every kept duplicate is removed and counted in counter 20, and
  C takes the lowest slot among them.
- A candidate with no kept duplicate takes the lowest free slot. With all 32
  slots in use it is dropped, sets ``kept_cut`` and counts in counter 15.

These rules apply to home candidates. A neighbor candidate takes no slot and
is handled by the ownership rule (see Ownership across sectors), before the
compare with the kept list.

A candidate changes the kept list two cycles after it reaches duplicate
removal, and the fitter takes the list in the cycle of the event's S_FIT
strobe. A candidate that reaches duplicate removal in the cycle before that
strobe or later is therefore dropped without a compare, sets ``late_cand``
and counts in counter 23. A candidate is recognized as late until the S_FIT
strobe of the next event that uses the same kept-list buffer. The budget keeps
every candidate well ahead of S_FIT at the caps (see the budget in
``design.rst``), so no input reaches this rule at the top level, and the
duplicate-removal unit testbench covers it.

The fit order of an event is its slot order at S_FIT. The kept list has
three buffers, by the event's hit-store buffer number. The fitter takes an
event's list at S_FIT and frees its buffer at once, since the budget ends
duplicate removal before S_FIT and the event three later reaches it after
the fitter's reads.

Fit
---

The fitter fits one track every two cycles from S_FIT, in fit order. Both
views are linearised about the minmax estimate and fitted separately. The
estimate is the r-phi lane c with phi0_est = floor((phi0_max + phi0_min) / 2),
and the r-z lane t = cot_lane with the z0 centre (z0_max + z0_min) / 2. Here
phi0_max and phi0_min are the candidate's best r-phi lane values mx and mn
(see Acceptance), and z0_max and z0_min its r-z interval. Bit L of a mask is
layer L. The
fit-constant entry of a track is e = 22 region + rank(mask), where region =
t >> 3 and rank(mask) is the position of the mask among the 22 masks with
at least four layers in increasing numeric order (0x0F is 0, 0x3F is 21).
Table 6 (auxiliary) gives, for the event's bank, the grid values rho_grid[c]
and cot_grid[t], the lever arms, the weights and four shifts.

Residuals, for every layer L of the mask (zero for the others), with S and R
the r-phi and r-z lane constants and zsum[L] = z_lo[L] + z_hi[L]:

.. code-block:: text

   u[L] = sat16s(centre[L] - S[L][c] - phi0_est)          phi units
   v[L] = sat16s(zsum[L] - 2 R[L][t] - (z0_max + z0_min))  0.5 mm

Here sat16s clamps to -32768..32767, sat18s to -131072..131071, and
round(x, s) = (x + 2^(s-1)) >>> s for s > 0 and x for s = 0. With a[L], b[L], c[L], d[L] the signed 16-bit
coefficients of entry e:

.. code-block:: text

   dphi0 = round(sum a[L] u[L], shift_phi0)
   drho  = round(sum b[L] u[L], shift_rho)
   dz0   = round(sum c[L] v[L], shift_z0)
   dcot  = round(sum d[L] v[L], shift_cot)

   rho  = sat18s(rho_grid[c] + drho)            2^-20 per m
   phi0 = sat18s(phi0_est + dphi0)              2^-16 rad
   cot  = sat18s(cot_grid[t] + dcot)            2^-16
   z0   = sat18s(32 (z0_max + z0_min) + dz0)    2^-6 mm

Every product is 16 x 16 bits and every sum is exact. The chi-square uses
the fitted residuals, weighted by the region's weights (signed 16-bit, the
table generator loads round(2^14 / sigma)):

.. code-block:: text

   e[L]  = sat16s(u[L] - sat16s(dphi0) - round(lever_rphi[L] sat16s(drho), 16))
   f[L]  = sat16s(round(e[L] weight_rphi[region][L], 10))
   e'[L] = sat16s(v[L] - round(dz0, 5) - round(lever_rz[L] sat16s(dcot), 16))
   f'[L] = sat16s(round(e'[L] weight_rz[region][L], 10))
   chi2  = min(65535, (sum over L in mask of f[L]^2 + f'[L]^2) >> 4)

A track with fewer than four layers has no fit-constant entry, and no table
5 word is read for it. It keeps its minmax estimate (rho_grid[c], phi0_est,
cot_grid[t] and sat18s(32 (z0_max + z0_min))), and its chi2 is 65535. Every fitted track leaves with its mask,
class 0, rphi_lane = c and rz_lane = t. The fitter marks the end of an
event on its last track, or, for an event with no track, with a separate
end mark at S_FIT.

The table generator computes the coefficients as the weighted least-squares
solution of the linear model u[L] = dphi0 + (r_L / 16) drho (r_L in metres)
and v[L] = dz0 / 32 + 2 r_L 2^-16 dcot (r_L in mm), with the weights
1 / sigma^2 of the chi-square, scaled by 2^shift and rounded. Each shift is
the largest one that keeps every coefficient of that parameter in 16 bits.
The accuracy target is measured against a double-precision least-squares
solution of the same linearised model, with the residuals u and v, the lever
arms and the weights of the event's bank.

Selection
---------

A fitted track's charge side is 0 when rho < 0 (positive charge) and 1
otherwise, and \|rho\| is taken in 18 bits. Its level j is the largest of 0 to
3 with \|rho\| <= pt_limit[side][j], so a track exactly on a threshold belongs
to the higher level. A track with no such level is below the lowest
threshold. It is not reported and counts in counter 21. Every other track
is in class 4 side + j and counts in that class's ``class_count``.

Within a class the tracks are ranked by increasing \|rho\| (decreasing pT),
the earlier fit order first on a tie. The first eight of each class are
reported. Later ones are dropped and count in counter 16, and the event gets
``sel_cut``.

An event's tracks go out by level from 3 down to 0, at each level class
4 x 0 + j before class 4 x 1 + j, and in rank order within a class. So the
highest thresholds of both charges come first.
