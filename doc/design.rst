Waconia-TF design
=================

Waconia-TF finds and fits the tracks of one phi sector of a six-layer barrel
tracker. It takes one crossing every 64 cycles of a 533 MHz clock and
releases each crossing's tracks exactly 384 cycles after its first input
word. The track finder is the minmax function of "Trigger Processor
Algorithm for a Tracking Detector in a Solenoidal Magnetic Field": at a fixed
curvature point every hit becomes an interval of phi0, and a road is a track
when the intervals of its hits still overlap. The products of radius and
curvature are loaded constants, so the finding datapath holds only adders,
subtractors and comparators.

Dataflow
--------

.. code-block:: text

   6 home links ──┐                                      ┌── APB4: tables, two banks
   2 neighbor  ───┴── ingest ── edge formers ── hit store ┤
                     (event timer)              (3 buffers)├── seed generator ── r-phi minmax
                                                          │      (2 seeds/cycle, 6 layer stages)
                                                          │   ── candidate FIFO ── r-z minmax
                                                          │   ── duplicate removal ── fitter
                                                          └── selector ── output scheduler
                                                                          (128-bit AXI4-Stream)

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Rate
   * - ``wac_ingest``
     - frames events from fifteen links, caps, flags, times every event
     - one word per link per cycle
   * - ``wac_edge_former``
     - converts strips to phi edges and a z extent, merges the two rows
     - one word per cycle, one per link
   * - ``wac_hit_store``
     - sorted runs per layer, eight banks, three event buffers, bin index
     - two roads of six layers per cycle, plus the seed reads
   * - ``wac_seed_gen``
     - home and neighbor anchor walks for three seed pairs, curvature bound,
       cot(theta) test, lane pick
     - two seeds per cycle for 64 cycles
   * - ``wac_rphi``
     - cot(theta) pick and z windows, lane intervals, road reads, six layer
       stages, acceptance, copy bits and the cut drop
     - two seeds per cycle, never stalled
   * - ``wac_rz``
     - cot(theta) lane pick, six r-z steps, luminous window, hit drops
     - one candidate per cycle
   * - ``wac_dedupe``
     - kept list of 32 and neighbor list of 16 per event, shared-hit
       compare, three payload buffers
     - one candidate per cycle
   * - ``wac_fit``
     - linearised fit of both views, chi-square, 18-bit fixed point
     - one track every two cycles
   * - ``wac_select``
     - eight classes, top eight per class, output order, class counts
     - one track per cycle
   * - ``wac_out_sched``
     - result buffers, release at t0 + 384, lost events
     - one beat per cycle
   * - ``wac_config``
     - APB4 registers, tables in two banks, counters
     - one access per cycle

Event timing
------------

Every accepted event has three times. t0 is the cycle of its first word on
any link. The internal start s = max(t0, s_prev + 64) keeps the processing
units exactly 64 cycles apart even when a stalled link makes t0 late, and an
event more than the start jitter (8 cycles) early is dropped. The release is
at t0 + 384, so the output keeps the input's spacing.

The ingest unit holds a descriptor for every event in flight and drives
strobes from a free-running counter: bin index at s + 88, seeding at
S_SEED = s + 96, the fitter at S_FIT = s + 252 and the release two cycles
before t0 + 384. Between these points the data flows as fast as
the units allow.

.. list-table:: Budget
   :header-rows: 1

   * - Point
     - Worst case
   * - event closed (W_IN at most 80)
     - t0 + 80
   * - last hit written, bin index built
     - s + 96
   * - last seed enters r-phi, hit-store reads end
     - s + 96 + 9 + 64 + 3, below s + 176
   * - next write to this hit-store buffer (three events later)
     - t0 + 184 at the earliest
   * - last candidate leaves r-phi
     - s + 168 + r-phi latency
   * - last candidate reaches duplicate removal (64 candidates drained at
       one per cycle from s + 168, then r-z)
     - s + 245
   * - S_FIT
     - s + 252
   * - last fitted track (first 18 cycles after S_FIT, then one every two)
     - s + 332
   * - selector done (at most 35 cycles after the last fitted track)
     - s + 367
   * - release strobe (t0 + 382, with s at most t0 + 8)
     - s + 374 at the earliest
   * - release
     - t0 + 384

The close row also holds when a close waits for an older event (see Event
framing in ``interface.rst``). An accepted event is the first one framed in
its cycle, so every older event has an earlier t0 and closes by its own
t0 + 80. An older event that waits itself does so only while a third event
holds the other slot, and the accepted event opens after that one closes, so
the older event closes at most one cycle after the accepted event's t0. In
both cases the accepted event closes by its own t0 + 80.

The drain row is the worst case, in which the first 32 seed steps give no
candidate and the last 32 give 64. Its last candidate reaches duplicate
removal at s + 245, seven cycles before S_FIT, which is the margin that
``cand_drain_worst_case`` measures. Nothing can arrive later, because seeding
ends after 64 steps, r-phi and r-z have fixed latencies and never stall, and
the candidate FIFO passes on one candidate per cycle while at most 64 of an
event enter it, two per step at most, so it empties last when all 64 come
from the last 32 steps. The previous event's candidates enter 64 steps
earlier under the same limits and do not move that cycle, so the
late-candidate rule of ``algorithm.rst`` (a candidate at S_FIT - 1 or later)
is never reached at the top level. The top-level test ``back_to_back_caps``
measures the margin at S_FIT and at the release for its own events.

Each engine of the seed generator (``wac_seed_engine``) is a chain of three
sub-modules. The engine itself only delays the start strobe, so that each
stage moves to the next event when its first token arrives.

- ``wac_seed_walk`` walks the anchors of its layer in walk order and issues
  one anchor read per cycle while the anchor FIFO has credit.
- ``wac_seed_read`` looks up the inner range of each enabled pair, keeps the
  anchors in the anchor FIFO and issues the chunk reads of one item per cycle
  while the item FIFO has credit.
- ``wac_seed_form`` applies the curvature bound, the cot(theta) test and the
  neighbor limit to each chunk and writes the item into the item FIFO that
  the arbiter reads.

The seed generator tests every pair it finds for a compatible cot(theta)
point, so that a pair whose hits cannot meet in the luminous window takes no
seed step. Three intervals meet when each two of them meet, so the test
needs no max or min over the 32 points. For every point t we compare:

- R[a][t] with A.z_hi - z0_min and A.z_lo - z0_max, once per item, in the
  cycle before the chunk arrives
- R[i][t] with I.z_hi - z0_min and I.z_lo - z0_max, for each inner hit
- R[a][t] - R[i][t] with A.z_lo - I.z_hi and A.z_hi - I.z_lo, for each
  inner hit

Each pair of the engines keeps R[a][t] - R[i][t] of both banks in flops,
clamped to 14 bits. A hit difference lies within 4095 of zero, so the clamp
cannot change a compare, and the split gives exactly the result of the
hi - lo test for every table and hit. The inner compares sit beside the
curvature bound in the cycle after the chunk read, so the seed latency and
the budget above are unchanged. The pairs that fail only this test travel
with their item as a count, which the arbiter adds to counter 22 in the step
in which the item becomes current. On release 1.0, with the test and before
the neighbor walks, ``make synth-unit UNIT=wac_seed_gen`` gave the seed
generator 23,758 um2 in 194,382 cells, with 298.3 ps of slack on its worst
path before placement.

The seed's eight cot(theta) lanes and z windows are still formed in the
first cycles of ``wac_rphi``, which needs the lane values and not only the
existence of a point. With tables whose cot(theta) constants rise with the
grid point, a seed that passed the seed generator always has a live lane
there. The drop at r-phi entry, which spends the seed step and counts in
counter 22, is reached only with other tables.

Each engine also walks the anchors of both neighbor regions of its anchor
layer, the left region from address 7 down and then the right region
upwards, before the home anchors. Anchors are numbered in walk order from
HomeBase, so that in a run without neighbor hits each anchor's position is
its address, and the arbiter counts the anchors not examined from the
positions. The first anchor read leaves in the start cycle, so each engine
registers the first anchor and the end position of every buffer from the
runs in every cycle. A run is final once its index is built, before its
event starts seeding, so the start cycle only picks one of three.

A seed on a neighbor anchor takes only the inner hits that the neighbor
holds. ``wac_seed_held``, one per pair, sorts each address of the chunk into
its region and forms the limit of its item in the cycle before the chunk
arrives, from the hit store's leads at run addresses 15 and home_end - 8
(``home_lead_i``) and the largest width of the item's bank. The limit
saturates at 0 and 65535, so that the compare on arrival is a 16-bit compare
of the hit's trail for the left neighbor or its lead for the right one. The
result gates the hit's curvature and cot(theta) results, so a hit that the
neighbor does not hold neither seeds nor counts in counter 22.

Every seed, home or neighbor, carries ``home_drop``, the home layers of its
event that may have lost a word. It is ``trunc`` of the start strobe's
descriptor, with every bit set when ``order_err`` is set (algorithm note,
"Candidates that a neighbor copies"). The arbiter keeps it beside the
event's sequence number, taken at the start strobe and moved to a step
register before step 0, since the last steps of an event leave after the
next event's start.

Every hit of a hypothesis carries four hold bits, which tell whether the
left and the right neighbor hold it for certain and whether they may hold
it (algorithm note, "Ownership across sectors"). A hit of a neighbor's
region, run addresses start to 7 or home_end to stop - 1, is held by that
neighbor in both senses. A home hit at run address r of layer L is held
for certain by the left neighbor when r < 16 and the store's left bit of
r is set, and by the right neighbor when r >= home_end - 8 and the right
bit of bank r mod 8 is set (see Certain holds), unless the seed's
``home_drop`` names L. It may be held when

.. code-block:: text

   may left     trail <  home_lo + margin[L] + maxw[L]
   may right    lead  >= home_hi - margin[L] - maxw[L]

The 24 limits of both banks (18-bit signed, so that no sum wraps) are
registered in ``wac_rphi`` from the parameters and follow a parameter write
one cycle later, like the seed generator's spread constants. The entry
forms the hold bits of the seed's two hits in cycle 8 from its context,
which keeps home_end of every layer, and those of hits A and B of each
read layer in cycle 9, from the registered selection. It reads the store's
bits of the seed's buffer in those cycles rather than carrying them, and
clears those of the layers in ``home_drop``, which travels in the context.
The store's bits change only with the home beats of the buffer's next
event, which come after every seed of the buffer has left the entry. The
second set is a compare on the select's flops, in parallel with the lane
subtracts of the first layer stage, and the later stages receive the bits
through the road delay. A stage records the bits of the hit it takes beside
its address.

At acceptance, cycle 0 forms for each hypothesis and side the copy bit (the
mask holds no hit that the side does not hold for certain, for a home
candidate only) and the number of hits that the side may hold. A home
candidate is dropped when a side whose list of any layer was cut does not
copy it and may hold at least N_SHARED of its hits, N_SHARED not zero. The
cut bits are ORed over the six runs at entry. The P2 fallback drop looks
for a layer-5 hit in its owner's region, home or the neighbor's, and the
P1 drop for any layer-0 hit. Both come first, so a redundant candidate sets
no flag. The chosen hypothesis's bits reach the candidate as ``owner`` and
``copied`` in cycle 2, and a neighbor candidate leaves with ``copied``
clear. Neither the entry nor the acceptance adds a cycle.

Both minmax views update a lane with the same module, ``wac_minmax_lane``.
It compares the hit's edges with the lane bounds and picks the new width
mn - mx from four differences formed beside the compares. r-phi keeps that
width for the ranking and reads liveness from its sign. r-z ANDs the same
sign into the lane's live bit, which is exact because a live lane always
has mn >= mx inside the luminous window.

Front end
---------

Framing while disabled
~~~~~~~~~~~~~~~~~~~~~~

The framer runs in every state of the block. ``enable_i`` is registered with
the words, so the words of the cycle in which an access changes
``CTRL.enable`` are framed under the old value. An event that opens while
the block is disabled is marked in its slot (``disabled``) and sends no
allocation to the event timer, so it takes no sequence number and no buffer,
and s_prev stays as it is. It is not counted as early or overrun, so it sets
no ``early_prev`` or ``overrun_prev``. A word taken while the block is
disabled that joins a slot opened while enabled is handled as while enabled,
so an accepted slot still checks, caps and forwards it. Every word that joins
a ``disabled`` slot, and every word taken while disabled that joins no slot,
counts as a disabled drop. A forced end sets ``no_tlast`` in an accepted slot
and counts in counter 7 in either state, except that a forced end in a
``disabled`` slot counts nowhere.
``armed_o`` is ``enable_i`` behind the input register and one more, which
gives ``STATUS.armed`` the delay of the interface note.

Whether a word takes step 2 is known before the opening search for every
word that matches a slot open at cycle start or that could open an event
with no opening below it. A word that matches no open slot and whose tag
is in flight or among the two newest framed tags is late by step 1 whatever
opens below it, and it ends no share. A word whose tag is only third or fourth in the history is late
unless one or two events open below it in the same cycle. Such a word is
settled after the search (``pushed``), and its ends join those of the
slots. The second search needs them in the slot that the first opener
leaves, so the framer works out that slot's free bit for every first opener
(``free_second``), in the same way as the opener's branches.

A word of a slot that lower links close in the same cycle is late by step
1. The only share it could end is the newer slot's, and the held ends spare
that share whenever the word has the older slot's tag. The held ends
therefore do not depend on the older slot's close.

A ``LINK_EN`` write can take effect only while the block is disabled and no
accepted event is in flight, so it can meet only a ``disabled`` slot. Each
slot ORs the inverse of the next cycle's link enables into its ended bits.
A newly masked share is then ended in the first cycle under the new mask,
and a newly enabled share stays ended from the open, which keeps
``MaskedShareEnded`` true.

Share ends
~~~~~~~~~~

The framer has six share-end outputs per link. They carry the ends of
accepted events only, and at most two of them are set in a cycle
(``AtMostTwoEnds``). The ingest passes at most one share end per link and
cycle on to the edge former and takes the queued ends oldest first:

- an end held from the cycle before;
- the ends before the cycle's word, which are the close of the older and of
  the newer slot, step 2 in the older and in the newer slot, and step 2 in
  the event opened below in the cycle;
- the TLAST end after the word.

The first goes out with the word, and the second waits one cycle in
``defer_q``, where it goes ahead of that cycle's ends. A TLAST end is
therefore held back exactly when its link has another end of an accepted
event in the same cycle or an end held from the cycle before, for example
in a share of one word whose word ends an older share by step 2. An end
that belongs before a word never waits behind it (``EndBehindWord``).

A third queued end would be lost. It cannot occur, because a cycle has at
most two ends of accepted events on a link, and after a cycle with two the
next accepted event cannot start on that link for 30 cycles or more.
``EndNotLost`` checks that at most two ends are queued, the held one
included.

Row merge
~~~~~~~~~

Each edge former keeps one pending cluster, tagged with the sequence number
of its event. A converted cluster pairs with it only when both carry the
same sequence number and the rule of ``algorithm.rst`` holds, so a cluster
of the link's other open event makes the pending one leave alone. A share
end that reaches the merge without a word of its own share emits the
pending cluster as the share's last hit when the sequence numbers match.
Otherwise it sends a bare end, and the cluster stays pending for its own
share. A TLAST word is merged before its own end is applied, so that end
always finds a cluster of its share or nothing.

At most two beats are formed in a cycle:

- a TLAST word that does not pair, which emits the pending cluster and then
  itself with the end;
- a bare end beside a cluster of the other open share, followed in the same
  cycle by a word that emits or merges that cluster.

The output sends one beat per cycle, and the beats behind it wait in two
spill registers, oldest first. The second register is needed when a bare
end of the older share meets the newer share's clusters and the newer
share's TLAST word follows in the next cycle without pairing. More beats
would need the ends of three shares of one link in a run of cycles without
a free output cycle, which ``SpillOverflow`` checks in simulation.

Words of a home share
~~~~~~~~~~~~~~~~~~~~~

A home barrel edge former also forms what the certain-hold test needs of
each hit (algorithm note, "Candidates that a neighbor copies"). It keeps,
for each of the three buffers, the raw edges, module, zseg and row of the
share's last word, whether that word lay strictly above the one before it,
whether it started a hit, the word count held at 9, the hit starts of the
last eight words and the clean bit. The state of a buffer is cleared when
its share end reaches the merge.

The margin tests use the stored edges of the word whose edge the hit
keeps, against three limits per bank that ``wac_top`` passes with the
tolerances:

.. code-block:: text

   left         lead  <  home_lo + margin[L] - tol[L]
   right        lead  >= home_hi - margin[L] - tol[L]           single hit
   right pair   trail >= home_hi - margin[L] - tol[L] + maxw[L]

The tables of an event's bank cannot change while the event is in flight
(interface note, "Bank switch"), so the tests are folded into the hit's
bits once. A hit leaves when it did before, with the terms of ``alone``
that its own words decide. A later word that decides a term of one of the
two hits before it sends a spoil of that hit in its own cycle, on the beat
that the word sends, else on the cycle's first beat, or alone when the
cycle has no beat. The store applies a spoil ahead of its beat's hit. A
spoil therefore never needs a third beat in a cycle, and no hit waits for
the words after it. The share's last beat carries the clean bit and the
tail count, the number of its hits whose first word is among its last eight
words.

The clean bit is set only when the share's end comes with a word of its own
share in the same cycle (``after_word``), which is its TLAST word. An end
that comes alone was made by the close or by step 2, came on a dropped or
empty word, or was held back by the ingest (see Share ends). The share can
then miss words that the neighbor lists.

Apart from the end, the clean bit covers only the leads of the words that
reach the edge former. A word that the ingest drops as malformed or over
the cap reaches the certain-hold test through the event's header, as the
seeds' ``home_drop`` (see Event timing).

Stores
------

We keep three event buffers wherever an event's data lives longer than 128
cycles. The event timer gives each accepted event the next buffer in turn
and carries its number in the descriptor. This is not the sequence number
mod 3, which breaks when the 8-bit sequence number wraps. The hit store is
the main one.

Store j holds the barrel run of layer j, and stores 1 to 5 also hold the
two end runs of disk 5 - j (see Disk runs in ``algorithm.rst``). A barrel
run is one sorted list of at most 80 entries: eight left-neighbor slots
below the home base, 64 home slots, and the right neighbor's hits appended
after the last home hit. Eight banks by address let a road read eight
consecutive hits in one cycle (four reads missed about 6 % of true hits per
layer at the caps, see Road windows in ``algorithm.rst``). Store address a
of buffer b is in bank a mod 8, at macro word b D + a / 8, with D = 10 words
per bank and buffer in store 0 and D = 21 in stores 1 to 5.

.. list-table:: Address map of store j
   :header-rows: 1

   * - Run
     - Run addresses
     - Store address of run address a
   * - barrel layer j
     - 0 to 79, home from 8
     - a
   * - negative end of disk 5 - j (j = 1 to 5)
     - 80 to 167, home from 88
     - a
   * - positive end of disk 5 - j (j = 1 to 5)
     - 80 to 167, home from 88
     - 247 - a

The positive end's store address 247 - a is bank 7 - (a mod 8) in row
30 - a / 8, so a read of a positive run fetches the eight banks as usual,
takes the rows from the top of the region down, and reverses the banks
before the rotation. A consumer sees run addresses only.

Writes
~~~~~~

Every bank of a store has one write port, which all read copies of the
store share. In each cycle it chooses the barrel home hit that arrived in
the previous cycle, which has no queue. Otherwise it chooses the first of
these that has a hit for the bank, looking first only at hits of a buffer
whose index strobe came in an earlier cycle and then at all:

#. the head of the disk home queue of the bank
#. the head of the barrel left queue of the bank
#. the first ready barrel right slot whose hit lands in the bank
#. the head of the disk left queue of the bank
#. the first ready disk right slot whose hit lands in the bank

Before an event's strobe no buffer has a pending strobe with hits left,
because the previous event's hits were all chosen before its index was
ready, so the order is then the fixed one above.

The chosen write is registered in a write stage, and it reaches the macros
of every copy in the next cycle. The choice, the queue pops and the
registered seal are the same as without the stage, so a bank takes the
same hits in the same order, one cycle later. ``wr_en_o``, ``wr_data_o``
and the buffer and row of ``wr_addr_o`` come from the stage's flops, and
the macro word (buffer x D + row) is one small add after them.

A right hit is ready once the home share of its event has ended, because
right hit j lands at home_end + j. The left, disk home and disk left queues
are ``wac_fifo`` instances in flops, eight of each kind per store. The
barrel right hits wait in two slots per j, and the disk right hits in two
slots per place k. A slot forms the store address of its entry in a
register from the run bounds, so the add and the mirror stay off the choice
and the pop. A right entry is therefore ready one cycle after both its push
and the end of its home share, when its address has caught up with the
final home_end.

The two slots of a j or k are taken and chosen independently, so each hit
is chosen as soon as its own home share has ended. The framer hands a
link's hits over in event order, because a word of the newer open event
ends the link's share of the older one (step 2). Each
event puts at most one hit into a j or k, and at most two events have right
hits waiting, so two slots are enough. The choice takes the slots of a
sealed buffer first, as for the queues, so the older event's hits are never
held by the newer event's.

.. list-table:: Write queues of one store
   :header-rows: 1

   * - Queue
     - Indexed by
     - Depth
     - Entry
   * - barrel left
     - bank (hit j goes to bank 7 - j, row 0)
     - 2
     - buffer, hit
   * - barrel right
     - j, two slots chosen in any order
     - 2
     - buffer, hit, store address
   * - disk home
     - bank of the store address
     - 3
     - buffer, row, hit
   * - disk left
     - bank of the store address
     - 2
     - buffer, row, hit
   * - disk right
     - place k of the hit in its disk's share, over both ends (k < 8), two
       slots chosen in any order
     - 2
     - buffer, end, j, hit, store address

A depth of two covers two events that meet in one queue, j or k. The disk home
queue needs a third place. A bank takes two disk home hits in a row when a
positive end whose last hit is in bank 0 is followed by a negative end,
and a third when the next event's share starts at once with a negative hit.
The barrel home write can take the same bank in two cycles in a row when
its events meet in the same way, so three hits can wait there at once.
After an older event's strobe a later event's queued hits can also wait
behind that event's last writes, for up to seven cycles. In that time the
disk home stream reaches a bank at most twice (at its end change), and the
older event keeps at most one disk home hit in the queue, so three places
still hold. A neighbor queue takes at most one hit of an event.
The left hits of the two ends of a disk never share a bank in one event,
because the negative end fills banks 7 downward and the positive end banks
0 upward, eight hits at most over both.

Bin counts are taken when a hit arrives, so a write may still wait in a
queue at the index strobe, and it must land by s + 96, when the index is
ready and reads may start. Hits can arrive until the cycle before the
strobe, because the last link word of a window of 80 cycles reaches the
store about seven cycles later and s can equal t0, and a home share may end
in the strobe cycle itself. We count the worst case for one bank in the
cycles in which the writes are chosen:

- the last barrel home hit is chosen by the strobe cycle;
- of the two disk home hits that can meet in the bank, the first is chosen
  by the strobe cycle, because two barrel home hits in a row never share a
  bank within an event;
- one disk home, one barrel left, one disk left, one barrel right and two
  disk right hits remain, six writes, which are chosen by s + 94.

The strobe cycle itself keeps the fixed order, because the strobe comes late
in the cycle from the event timer and the seal that the choice reads is
registered. That cycle already goes to the barrel home or the first disk
home hit whenever the worst case above has them. From the next cycle on, a
later event's queued hits never go ahead of the six, so only its barrel home
hits can take the bank first. They fill consecutive addresses at one per
cycle at most, so they take a given bank at most once in any eight cycles.
The six writes are therefore chosen by s + 95, and with the write stage the
last of them lands in s + 96. Without the strobe rule, a later event's disk
home, left and right hits could each take the bank once, and two of them in
the wrong cycles pushed the end past the build.

The right hits, barrel and disk, can be chosen from s + 90 only, one cycle
later than the other queued hits, when the home share ends in the strobe
cycle. That leaves the count above unchanged. If the bank has nothing else
to choose at s + 89, at most the three right hits and one later barrel home
hit remain, and they are chosen by s + 93. Otherwise the bank chooses one
write in every cycle from s + 89 on, as before.

The stage costs the cycle of margin that the budget had, so a write can now
land in the first cycle in which the index is ready. Reads may start in
that cycle, and a macro returns the old word when a read meets a write of
the same address. We keep s + 96 with a write-before-read rule in the read
copies rather than move the index or S_SEED:

- every copy compares each bank's read address with the write that lands
  in the same cycle, and when both name the same word it returns the
  written hit in place of the macro's word;
- a write may meet a read of its own buffer only in the first cycle of
  reads, because a write chosen once the index is ready is an error.

Each layer store keeps the hit of the last write of every bank in a
register, which all its copies share, and each copy keeps one flag per bank
and a 2:1 multiplexer in front of the rotation. That is 3,072 register flops
over the six stores and 144 flags.
In the event budget the last hit is still written by s + 96, and no read
sees a word before its write.

``UnwrittenAtRead`` and ``WriteAfterSeal`` check the choice in every store
in simulation, so they hold every choice to s + 95 and every write to
s + 96, and the copies check the second rule above with
``ReadWriteSameBuffer``. The formal write proof also works on the choice. It
covers store 0 alone, whose drain is chosen within seven cycles of the
strobe.

The order check runs per stream, end and disk, with one lead register per
stream and buffer. A link can interleave the shares of two open events in
the same way as above, and the edge former then emits the older event's
pending cluster at the end of its share, after hits of the newer event
(algorithm note, "Row merge"). With one register per stream such a hit
would be compared with the other event's last hit and could be dropped or
kept wrongly. The first hit of each end is always kept, so one register
serves both ends of a disk. Each register adds a 3:1 multiplexer by the
word's buffer ahead of the compare. A disk neighbor list covers both ends
of its disk, so a word with ``cut`` sets the cut bit of both end runs of
its disk and buffer.

Home leads
~~~~~~~~~~

The leads of the home hits at run addresses 15 and home_end - 8 of stores
0 and 1 decide which home inner hits a neighbor can have received (algorithm
note, "Ownership across sectors"). ``wac_hit_lead`` keeps them in flops beside
the macros, taken from the store's bank writes, so they follow the write
stage and land with the macros. The macro word of a write gives its buffer
and row (buffer x D + row), and rows 0 to 9 hold the barrel run. Every
barrel home write is kept by bank, and the lead at home_end - 8 is the entry
of bank home_end mod 8, the last home write of that bank, since home hits
are written in address order. The two leads are meaningful only when
home_end >= 16, which is the only case in which they are read.

Certain holds
~~~~~~~~~~~~~

``wac_hit_sure``, one per store, keeps for each buffer a left bit for each
of run addresses 8 to 15 and a right bit for each bank of the last eight
home addresses, 16 flops, with eight more that record which of the share's
last eight home hits the order check kept. No other home hit can be held
for certain, because a hit of the left neighbor's eight words lies at most
at address 15 and a hit with at most eight words from its first to the
share's end at home_end - 8 or above. A home beat writes its hit's bits at
the address it takes. A spoil clears the bits of the kept hit that it
names, found from home_end and the record, and names nothing when the order
check dropped that hit. The cycle after the share's last beat, every bit
is cleared unless that beat's clean bit is set, and a right bit stays only
when its hit is among the kept ones of the share's last tail-count hits.
The bits are meaningful once the buffer's home share has ended and are read
only after its index is ready.

The bits are flops for the reason of the home leads: any road read can need
any of them in any cycle, and the six stores keep 432 of them.

Reads
~~~~~

Each store has two road copies for the two r-phi seed slots, store 5 has a
third for the ownership rule of the disk track path, and the seed generator
has five quad copies (stores 0, 0, 1, 4 and 5), which read four consecutive
hits per cycle from their eight banks. That gives 18 copies and 144 macros.
Every copy has the same banks so that one write arbitration serves all
copies of a store. A request names its run with ``run_e``. Store 0 takes
``RunBarrel`` only, and every copy of stores 1 to 5 can read all three runs.

The bin index turns a phi value into the first address at or above its bin.
It is built from per-bin counts with a prefix sum after the event closes, so
no memory is searched. It has 128 bins of 512 phi units, and it stays in
flops because every cycle needs up to 16 lookups. Each store has one index
per run, 16 in all, and every index entry has 7 bits: a barrel entry is the
run address itself and a disk entry the run address less 80, both at most
80. The lookup adds the base back after the entry is picked. The indexes
hold 43,008 flops (3 buffers x 128 bins x 7 bits each), 26,880 more than the
six barrel indexes alone, and an 8-bit entry would have added another
6,144.

.. list-table:: Ports of ``wac_hit_store``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``hit_i``
     - in
     - ``ef_out_t`` x 15
     - edge former output per link. Link j and links 6, 7 feed store j,
       link 8 + d and links 13, 14 feed store 5 - d
   * - ``evt_open_i``, ``index_i``
     - in
     - ``buf_strobe_t``
     - buffer open, and the index strobe at s + 88
   * - ``open_link_en_i``
     - in
     - 7
     - ``LINK_EN`` of the event that opens, valid with ``evt_open_i`` (bit 0
       is link 8)
   * - ``run_o``
     - out
     - ``run_t`` [3][6]
     - barrel run bounds per buffer and layer
   * - ``disk_run_o``
     - out
     - ``run_t`` [3][5][2]
     - end run bounds per buffer, disk and end in run addresses, the end
       numbered by ``end_minus`` (end 0 positive, ``RunPlus``). Valid from
       the buffer's index strobe until the buffer opens again
   * - ``road_req_i``, ``road_rsp_o``
     - in, out
     - [2][6]
     - road reads per slot and store, response three cycles later
   * - ``own_road_req_i``, ``own_road_rsp_o``
     - in, out
     - one
     - road read of store 5 for the ownership rule of the disk track path,
       timed like a road read
   * - ``range_req_i``, ``range_rsp_o``
     - in, out
     - [3]
     - index lookups of stores 0, 1 and 0 (the inner layers of P0, P1 and
       P2), response one cycle later
   * - ``quad_req_i``, ``quad_rsp_o``
     - in, out
     - [5]
     - four-hit reads of stores 0, 0, 1, 4 and 5, response two cycles later
   * - ``home_lead_o``
     - out
     - ``home_lead_t`` [3][2]
     - leads of the home hits at run addresses 15 and home_end - 8 of
       layers 0 and 1 per buffer, meaningful when home_end >= 16
   * - ``sure_o``
     - out
     - ``sure_t`` [3][6]
     - certain holds per buffer and layer, left bits of run addresses 8 to
       15 and right bits by bank, meaningful once the buffer's home share
       has ended
   * - ``flag_o``, ``cnt_inc_o``
     - out
     -
     - order errors of every stream, as flag and counter 3

Disk front end
--------------

The ingest takes the seven disk links beside the eight barrel links.
``LINK_EN`` arrives as ``link_en_i`` and is registered with the link words.
TVALID of a masked link is cleared at the ports, so the framer never sees
its words, which only count in counter 26. The share of a
masked link never ends with a beat, because the ingest sends no end for it.
Instead it counts as ended when its event opens, in the framer and in the
hit store alike, so the close and the placement of right disk
hits wait for the enabled links only. The ingest passes the event's disk
link enables to the store with the open strobe (``open_link_en_i``), and
``wac_hit_ends`` marks the home, left and right shares of a masked link as
ended when it clears the buffer. This holds because ``LINK_EN`` cannot
change while the block is enabled or an event is in flight, which the
assertion ``LinkEnHeld`` checks.

Enabled disk links are framed like the barrel links. The framer keeps a
64-word count per disk home share and an 8-word count per disk and side for
the disk neighbor links, both over the two ends, next to the barrel counts
of each slot. The slot freed by an event that link 0 opens and closes in the
same cycle can be reopened only by the highest enabled link. The opener
works this out for links 7 to 14 in parallel and picks one with the
registered mask.

With fifteen links, the link-order logic in front of the opening decision
grows, and we moved five pieces off that path:

- The step 1 lookup is formed a cycle early from the tags at the ports,
  against the events that stay in flight (the event timer gives the entries
  released in this cycle and the released tag of the next one) and against
  the history as it stands. The framing cycle shifts the history matches by
  the number of events opened in the cycle before and compares the word only
  with those newest tags, one of which may be the event accepted then.
- The live and wait states of the slots are registered, so the window count
  and the slot age do not sit in front of the tag matches.

- The framer sends the flags of an open accepted slot in every cycle,
  worked out from the joins alone. A flag update with no flag set changes
  nothing.
- The ingest picks the first two queued share ends of a link without a
  borrow chain.
- The event timer keeps the next sequence number in a register. It is stale
  in the cycle after a step, which never accepts an event.

``make synth-unit UNIT=wac_ingest`` gives 4,052.9 um2 in 27,587 cells, and
the worst path before placement has a slack of 77.5 ps. It runs from a
registered link word through the framing decision to the held second share
end of a link (``defer_buf_q``), and the path to a buffer record of the
event timer has 87.5 ps. The synthesis spread on these paths is wide: the
lookup alone, with the live states still worked out from the window count,
gave -79.0 ps.

The seven disk links have their own edge formers, one per link, which
convert disk words with the disk geometry (table 8, or table 9 for the
origins of a neighbor link) and emit ``ef_hit_t`` with ``disk`` set, the
disk number in ``layer``, the end in ``end_minus`` and the boundary numbers
in ``z_lo`` and ``z_hi``. Disk d is written into store 5 - d, in the region
80 to 167 (see Disk runs in ``algorithm.rst``). Each bank of a store has one
write port, shared by the barrel home stream, the disk home stream and the
neighbor FIFOs of both kinds (see Writes). Every bank is still one
fakeregfile_64x64, which now holds 21 words per buffer in stores 1 to 5, 63
of its 64 words.

Reads name a run with ``run_e`` (``RunBarrel``, ``RunMinus``, ``RunPlus``)
and give run addresses. The hit store maps a run address of the positive
end to its store address and reads it mirrored, so a consumer never sees
the direction in which an end fills. The seed generator and the r-phi
pipeline read only barrel runs until the disk track path is built.

Two signals of ``wac_top`` are the testbench's view of the stores, because
no disk hit reaches the output yet. ``ef_out`` holds the edge formers'
outputs, one ``ef_out_t`` per link, in the order in which the store takes
them per link. ``disk_run`` (``run_t`` per buffer, disk and end, in run
addresses) holds the bounds of every end run from the index strobe of its
buffer until the buffer opens for a later event. Its end index is the
word's ``end_minus``, so index 0 is the end at positive z.

An ``ef_out_t`` beat carries a hit when ``valid`` is set and the end of the
link's share when ``last`` is set, with the share's last hit or alone. The
fields of a beat are meaningful as follows:

- ``data.seq`` and ``data.buffer`` whenever ``valid`` or ``last`` is set;
- the rest of ``data`` only with ``valid``;
- ``cut`` only with ``valid`` on a neighbor link. A home link holds ``cut``
  low on every beat with ``valid`` or ``last`` set;
- on a home barrel link, ``own.left`` and ``own.right`` with ``valid``,
  ``own.clean`` and ``own.tail`` with ``last``, and ``own.spoil_buf``
  whenever ``own.spoil`` is not zero. The other links hold ``own`` at zero.

A beat with ``valid`` and ``last`` both low and no spoil carries nothing. The store gives
none of its fields a meaning, ``cut`` included.

Area and timing of the disk front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each changed unit or part was synthesized alone with ``make synth-unit``,
with the committed configuration and constraints, and timed before
placement at the slow corner. The last column compares with the same unit
in the ``make synth`` run of version 1.0.1.

.. list-table::
   :header-rows: 1

   * - Unit or part
     - Area (um2)
     - Cells
     - Worst slack (ps)
     - Added by the disks (um2)
   * - ``wac_ingest``, fifteen links
     - 4,344
     - 29,851
     - 6.3
     - 1,680
   * - ``wac_edge_former``, disk home link (``Disk 1``), five of them
     - 778
     - 5,672
     - 881.6
     - 3,890 for five
   * - ``wac_edge_former``, disk neighbor link (``Source SrcLeft``,
       ``Disk 1``), two of them
     - 1,348
     - 12,442
     - 251.7
     - 2,697 for two
   * - ``wac_hit_layer``, ``Layer 5`` (barrel run of layer 5 and both end
       runs of D0), with the write stage
     - 19,392
     - 152,034
     - 93.4 inside, 894.9 at ``wr_addr_o``
     - 11,803 for its ``wac_hit_ends``, about 59,000 for five
   * - the extra road-read copy of store 5
     - 1,834
     - 8 macros
     -
     - 1,834
   * - ``wac_config`` with the disk tables
     - 92,518
     - 647,247
     - 279.7
     - 65,088

The disks add about 134,000 um2 in these runs, so the block with the disk
front end comes to about 0.44 mm2 against the 0.5 mm2 target of the
requirements, before the disk track path. The disk tables of ``wac_config``
in flops (tables 10, 11, 14 and 15) and the ten disk bin indexes (about
3,750 um2 each) are most of it.

Without the write stage, the write port of a store with disks missed the
clock by 426.4 ps at ``wr_addr_o``, which has 30 % of the period as output
delay. The path started at the read pointer of a disk right queue, formed
the head's store address, and went through the right-queue choice and the
bank choice, each in two passes. The write stage (see Writes) ends that
path at a flop, and the port now has 894.9 ps of slack.

With the stage alone the pop became the worst path (-73.8 ps), from a disk
right entry through the address add, both choices and the grant back to the
queue's pointers. The registered store address per disk right entry takes
the add and the mirror off it, and the disk right queues' flops then have
245.1 ps of slack. The worst path of the unit, 93.4 ps, runs from
``home_i`` into the barrel bin index and is not part of the write. The
stage and the entry addresses make the unit 505 um2 larger than the run
without them. The forward (see Writes) came later and was not
synthesized: its last-write register adds 512 flops to this unit and its
flags and multiplexers sit in the read copies.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Organisation
     - Macros
   * - hit store
     - 18 copies (12 road, one ownership, 5 seed) x 8 banks, 3 x 10 x 64
       bits each in store 0 and 3 x 21 x 64 bits in stores 1 to 5
     - 144 fakeregfile_64x64
   * - candidate FIFO
     - 2 banks by write parity, 64 entries of one candidate each
     - fakeregfile_64x64, six per bank
   * - kept-list payload
     - 3 buffers x 32 tracks of 226 bits, written once per kept track, read
       by the fitter
     - fakeregfile_128x64, four
   * - fit constants (table 5)
     - 2 banks x 176 words of 192 bits, one single-port RAM per bank
     - fakeram7_256x32, six per bank
   * - reciprocal seeds (table 15, words 128 to 383)
     - 2 banks x 256 words of 18 bits, one single-port RAM per bank
     - fakeram7_256x32, one per bank
   * - geometry (table 1)
     - 2 banks x 6 layers x 8 modules of 60 bits, 5,760 flops
     - none, flops (see below)
   * - r-phi lane constants (table 2)
     - 2 banks x 6 layers x 32 points of 16 bits, 6,144 flops
     - none, flops (see below)
   * - r-z lane constants (table 4)
     - 2 banks x 6 layers x 32 points of 16 bits, 6,144 flops
     - none, flops (see below)
   * - fit auxiliary (table 6)
     - 2 banks x 2,132 bits, 4,264 flops
     - none, flops (see below)
   * - home leads of stores 0 and 1
     - 3 buffers x 2 layers x 9 leads of 16 bits, 864 flops
     - none, flops (see below)
   * - certain holds of every store
     - 3 buffers x 6 layers x 24 bits, 432 flops
     - none, flops (see Certain holds)
   * - disk boundary constants (tables 10 and 11)
     - 2 tables x 2 banks x 928 words of 16 bits, 59,392 flops
     - none, flops (see below)
   * - E-grid layer constants (table 14)
     - 2 banks x 160 words of 16 bits, 5,120 flops
     - none, flops (see below)
   * - disk-family fit weights (table 15, words 0 to 119)
     - 2 banks x 120 words of 32 bits, 7,680 flops
     - none, flops (see below)
   * - selector payload
     - 2 events x 32 tracks of 104 bits
     - fakeregfile_64x64, two
   * - result buffers
     - 8 events x 32 track beats of 128 bits
     - fakeregfile_128x64, four

The other tables, the parameters and the bin index are flops. Tables 0 to 4
and 6 are read by many units in the same cycle, and the bin index serves up
to 16 lookups per cycle, so a macro with one or two ports would not serve
them. The seed generator's spread constants (2 banks x 3 pairs x 32 points
of 14 bits, 2,688 flops) are derived from table 4 and follow it one cycle
later. The kept list's compare fields are flops too, because every candidate
is compared with all 32 kept tracks in one pass, and so is the neighbor list
of duplicate removal (16 entries of 55 bits), which is compared beside them.
``make synth`` reports the area of every unit and the macro count.

The home leads are flops because each is one word that any anchor can need
in any cycle, and they take fewer than 4,096 bits.

The disk tables follow the same rule. Tables 10 and 11 stay in flops because
every r-phi and r-z stage of the disk track path will read many boundary
rows of them per cycle, as the barrel stages read tables 2 and 4. Table 14
is the E-grid counterpart of table 4 for layers 0 to 4 and will be read the
same way, and the weights of table 15 will be read side by side like those
of table 6. The reciprocal seeds of table 15 (9,216 bits over both banks)
need no parallel read, so they sit in one RAM per bank, read and written
like table 5. Tables 8, 9, 12 and 13 hold under 4,096 bits each. No unit
reads tables 10 to 15 yet, so they stay inside ``wac_config`` and are
reached only through ``TBL_DATA``.

Table reads
-----------

The tables leave ``wac_config`` whole, and each unit cuts them down for the
sub-modules below it. A sub-module's port carries only the rows it reads, so
that a layout of the sub-module alone has no pins that its logic ignores. A
sub-module that picks the bank per candidate, seed or word keeps both banks
of its rows.

.. list-table::
   :header-rows: 1

   * - Module
     - Receives, both banks
   * - ``wac_rz_step``
     - the r-z rows (table 4) of its own layer, and of the second layer that
       one pair takes at that step (steps 0, 1, 2 and 5)
   * - ``wac_rphi_stage``
     - the r-phi rows (table 2) of its own layer
   * - ``wac_rphi_cot``
     - the whole r-z table, because the seed's pair picks the rows, and the
       z0 limits of the parameters
   * - ``wac_seed_cot``
     - the r-z rows of its pair's inner layer and of the anchor layer
   * - ``wac_edge_former``, home link
     - the geometry (table 1) of the link's layer, with that layer's phi and
       z tolerances, and the three ownership limits of that layer, formed
       in ``wac_top`` from the home range, the overlap margin, the phi
       tolerance and the largest width
   * - ``wac_edge_former``, neighbor link
     - the geometry of every layer with the phi origins of its side (table 7)
       in place of the home origins, the tolerances of every layer and the
       sector width
   * - ``wac_edge_former``, disk home link
     - the disk geometry (table 8) of the link's disk, with that disk's phi
       tolerance
   * - ``wac_edge_former``, disk neighbor link
     - the disk geometry of every disk with the phi origins of its side
       (table 9), the phi tolerances of every disk and the sector width
