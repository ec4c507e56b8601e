Waconia-TF interface
====================

Waconia-TF sits on one sector board. Fifteen 64-bit AXI4-Stream links bring
the clusters of one crossing, eight from the barrel and seven from the endcap
disks, an APB4 slave loads the tables, and one 128-bit
AXI4-Stream link carries the found tracks to the trigger. Everything runs on one
clock, ``clk_i``, near 533 MHz. This note gives what is seen at the ports and in
the registers. The algorithm that turns hits into tracks is in
``algorithm.rst``, and the numbers of the reference geometry are in
``geometry.rst``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, asserted asynchronously, released through a
       synchronizer (two cycles)
   * - ``link_tvalid_i``
     - in
     - 15
     - link valid, link numbers in the table below
   * - ``link_tready_o``
     - out
     - 15
     - link ready. Low in reset, high at all other times
   * - ``link_tdata_i``
     - in
     - 15 x 64
     - link word, format below
   * - ``link_tlast_i``
     - in
     - 15
     - last word of this link's share of an event
   * - ``out_tvalid_o``
     - out
     - 1
     - output valid
   * - ``out_tready_i``
     - in
     - 1
     - output ready from the trigger receiver
   * - ``out_tdata_o``
     - out
     - 128
     - output beat, formats below
   * - ``out_tlast_o``
     - out
     - 1
     - last beat of an event
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - write data. ``pstrb_i`` must be all ones on a write, ``pprot_i`` is
       ignored
   * - ``prdata_o``
     - out
     - 32
     - read data
   * - ``pready_o``
     - out
     - 1
     - low in reset, high at all other times (no wait states)
   * - ``pslverr_o``
     - out
     - 1
     - error response, see the register map

Links
-----

.. list-table::
   :header-rows: 1

   * - Link
     - Carries
   * - 0 to 5
     - home clusters of barrel layers 0 to 5
   * - 6, 7
     - barrel overlap clusters of the left and the right neighbor sector
   * - 8 to 12
     - home clusters of disks D0 to D4, both ends
   * - 13, 14
     - disk overlap clusters of the left and the right neighbor sector

Links 8 to 14 are the disk links. Each can be masked with ``LINK_EN``, and
after reset all seven are masked, so the block then behaves exactly as the
barrel-only block of version 1.0. The disk data path is built up to the hit
store (see ``algorithm.rst``, Disk runs). Disk hits are framed, converted,
stored and indexed, but no seed or track uses them yet.

Link word
---------

All links share one 64-bit word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:56
     - ``tag``
     - event tag
   * - 55
     - ``empty``
     - word carries no cluster. Only legal as the single word of a share,
       with TLAST
   * - 54
     - ``cut``
     - neighbor links only. The sender had more than 8 clusters of this
       layer within the margin, so this layer's list is cut. Set on every
       word of the layer's list
   * - 53:51
     - ``layer``
     - layer 0 to 5. On a home link it must equal the link number. On a disk
       link it is the disk, 0 to 4, and on a disk home link it must equal
       the link number minus 8
   * - 50:45
     - ``module_id``
     - module 0 to 7 of the layer or disk in the sending sector. Values 8 to
       63 are reserved, and such a word is dropped as an order error
   * - 44
     - ``row``
     - row of the staggered pair, 0 or 1
   * - 43:32
     - ``strip``
     - first strip of the cluster
   * - 31:28
     - ``width``
     - number of strips minus one
   * - 27:22
     - ``zseg``
     - z segment of the strips. On a disk link, the r segment, 0 to 27.
       Values 28 to 63 are reserved, and such a word is dropped as an order
       error
   * - 21
     - ``disk``
     - set on every cluster word of a disk link. Ignored on a barrel link
   * - 20
     - ``end_minus``
     - disk links only, the cluster lies on the disk at negative z. Ignored
       on a barrel link
   * - 19:0
     - reserved
     - ignored

The link contract, which the senders keep:

- Every link sends one share per event, ending with TLAST. A link with no
  cluster sends one word with ``empty`` set and TLAST.
- A share carries one tag. Within a home share, clusters come in increasing
  module number and, within a module, in non-decreasing leading edge as
  given by the edge conversion of ``algorithm.rst`` (so the two rows
  interleave).
- A neighbor share carries the layers in increasing order. For each layer it
  carries the sending sector's clusters whose leading edge lies within the
  layer's overlap margin of the shared boundary, nearest the boundary first,
  eight at most, with ``cut`` set when more were within the margin. The left
  neighbor's order is therefore decreasing phi and the right neighbor's
  increasing phi, and a module's rows interleave in that order.
- A disk home share carries the clusters of its disk at positive z first
  and then those at negative z. Within an end, clusters come in increasing
  module number and, within a module, in non-decreasing leading edge.
- A disk neighbor share carries the disks in increasing order. For each disk
  it carries the sending sector's clusters of the disk at positive z whose
  leading edge lies within the disk's overlap margin of the shared
  boundary, nearest the boundary first, and then those at negative z in the
  same way. It sends the first eight of that list and sets ``cut`` on every
  word of the disk when the list was longer.
- Shares of consecutive events start at least 56 cycles apart on every link.
  A link may stall (TVALID low) anywhere.

The block never applies backpressure. TREADY is low only in reset, and a
word is taken in every cycle in which TVALID is high.

Event framing
-------------

We frame events by tag. Two framing slots exist, so two events can be open
at once on different links. Links are taken in index order within a cycle,
link 0 first, so the outcome of two links starting different events in one
cycle is that the lower link's tag is framed first.

A word on link *k* with tag *T* is handled as follows, in order:

#. *T* is not the tag of an open slot, and it is the tag of a closed event
   still in flight or of one of the last four framed events: the word is
   dropped as a late word. Steps 2 to 5 do not apply, so a late word ends no
   share.
#. Link *k* has an unfinished share in an open slot that is older than the
   event of *T* (every open slot counts as older when *T* is not the tag of
   an open slot): that share is ended as if TLAST had come, the event gets
   the ``no_tlast`` flag and the missing-TLAST counter counts. A share is
   unfinished from the event's t0 until TLAST, whether or not the link has
   sent a word of it.
#. *T* is the tag of an open slot in which link *k* has not yet ended its
   share: the word belongs to that event.
#. *T* is the tag of an open slot whose share on link *k* has ended: the
   word is dropped as a late word.
#. Otherwise a new event opens with t0 equal to this cycle, if a slot is
   free. If both slots are busy, the word is dropped as a late word.

The framed events are all events that opened, accepted or not, in the order
in which they opened. Framing runs in the same way whether the block is
enabled or not (see "Enable and disable").

An event closes when every enabled link has ended its share or at
t0 + W_IN, whichever comes first, but never before or together with an older
open event. An event whose own close comes while an older event is open
closes in the cycle after the older event closes, and takes its words up to
and including the older event's close cycle (the cycle of its last TLAST, or
its t0 + W_IN). Events therefore close in t0 order, even after a bank switch
to a shorter W_IN. W_IN is a parameter (at most 80), and the window holds the
cycles t0 to t0 + W_IN - 1. The close ends every share still open, as a
forced end without a flag. A close takes effect at once, so its slot is free
in step 5 for the word whose step 2 caused it and for the words of higher
links in the same cycle. Words of a closed event are late words. A late word
taken in cycle c sets ``late_word`` in the newest accepted event with
c < t0 + 380, an event opened earlier in the same cycle by a lower link
included, and counts. That event's header is not yet built at c. When no
such event exists the late word only counts.

A new event gets its internal start s = max(t0, s_prev + 64), where s_prev is
the start of the previous accepted event. The event is early when
t0 < s_prev + 56. An early event takes a slot and absorbs its words until it
closes, but it is never released, takes no sequence number, and sets
``early_prev`` in the next accepted event's header. The first event after
reset has no s_prev and is never early. Enable and disable leave s_prev as it
is, so an event after a quick re-enable can be early.

An accepted event gets the next sequence number (8 bits, wrapping, 0 first
after reset) and the next hit-store buffer, which counts 0, 1, 2, 0 and so
on over the accepted events. If that buffer is still in use by the event three
earlier (its hit reads end 80 cycles after its S_SEED), the event is an
overrun. It is handled as an early event, sets ``overrun_prev`` in the next
accepted header, and counts.

Each accepted event is released at exactly t0 + 384. Two internal points in
time are fixed to s: the bin index is built at s + 88, seeding starts at
S_SEED = s + 96, and the fitter starts at S_FIT = s + 252.

A masked link takes no part in framing. Its words never open an event,
join one or end a share. Its share of every event ends in the cycle in
which the event opens, with no word, no flag and no count. The share
counts as ended wherever a share's end is awaited: for the close, and in the
hit store, where the right-neighbor hits of a disk are placed once the
disk's home share has ended. With the home link of a disk masked and the
right disk neighbor link enabled, those hits are placed from run address 88,
as behind an empty home share. A ``LINK_EN`` write that takes effect while an
event is open (only an unaccepted event can be) ends a newly masked link's
share of it at once, and a newly enabled link's share of it counts as ended
from the event's opening. Every word taken on a masked link, in any
state of the block, is dropped and counts in counter 26, and it counts
nowhere else.

Checks and caps on the words of an accepted event, in this order:

- A home word whose ``layer`` differs from its link, a neighbor word with
  layer 6 or 7, or a word with a reserved module number, is dropped as an
  order error. On a disk link, a word with ``disk`` clear, a disk home word
  whose ``layer`` differs from its link number minus 8, a disk neighbor word
  with layer 5 to 7, or a word with a reserved r segment is dropped as an
  order error too. Empty-frame words are not checked.
- Home layer: the first 64 well-formed cluster words of the share are kept.
  Further words are dropped, set ``trunc[layer]`` and count as cluster
  truncations.
- Neighbor layer: the first 8 well-formed cluster words per layer per
  neighbor are kept. Further words are dropped, set ``nbr_trunc`` and count
  as neighbor truncations.
- Disk home share: the first 64 well-formed cluster words of the share,
  over both ends, are kept. Further words are dropped, set
  ``disk_trunc[disk]`` and count in counter 24.
- Disk neighbor share: the first 8 well-formed cluster words per disk, over
  both ends, are kept. Further words are dropped, set ``disk_nbr_trunc`` and
  count in counter 25.

Words absorbed by an early or overrun event are neither checked nor counted,
except that a forced end of one of its shares counts as a missing TLAST.

Enable and disable
------------------

After reset the block is disabled. Software loads the tables, switches to
the loaded bank and sets ``CTRL.enable``. A new ``CTRL.enable`` value takes
effect at the end of its access, so the words taken in the cycle in which the
access completes are framed under the old value.

Framing runs whether the block is enabled or not. An event that opens while
the block is disabled, in the cycle in which the enabling access completes
included, is unaccepted. It takes a slot, absorbs its words, closes and ends
its shares like any other event, and it is one of the framed events of step
1, but it is never released, takes no sequence number and no hit-store
buffer, leaves s_prev as it is and sets no flag in any header. A forced end
of one of its shares counts nowhere. Every word that an unaccepted event
absorbs, and every word taken while the block is disabled that joins no
event opened while the block was enabled (a late word, or one that opens an
unaccepted event), is dropped, counts as a disabled drop and nowhere else,
and sets no flag. A word taken while disabled that joins an event opened
while enabled is handled as while the block is enabled: an accepted event
frames, checks and keeps it, and an early or overrun event absorbs it. The step 2 of any word can
end a share of an accepted event, which then gets ``no_tlast`` and counts in
counter 7. So while the block is disabled and no accepted event is open,
only the disabled drops and the masked-link drops count.

So the framer knows at an enable which events the links are sending. A
share of an event that opened before the enable is absorbed by that
unaccepted event while the event is open, and is a late word after it
closes, while its tag is one of the last four framed events. A link that
lags inside the window therefore opens no event with a stale share, and the
first event that opens after the enable is accepted and whole on every link
that sends its share inside the event's window. A link that stalls or lags
costs only its own shares: the other links' events open and are released
as while the block runs.

A stale share is known by its tag alone, as a late word is while the block
runs. A share whose event is neither open, nor in flight, nor one of the
last four framed events, because its link lags further behind, opens a new
event as a share of a new tag does. After reset the framer knows no share
that began before the reset, so a rest of such a share that arrives after
an enable opens an event too.

On disable no event opens as accepted. Words of events already open keep
being framed, and every accepted event is released. Enable after disable
needs no other step.

Output beats
------------

Every beat is 128 bits. Bits 127:124 give its kind.

.. list-table:: Header beat (kind 1)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 127:124
     - ``kind``
     - 1
   * - 123:116
     - ``tag``
     - event tag
   * - 115:108
     - ``seq``
     - sequence number
   * - 107:100
     - ``lost``
     - events lost since the previous header, saturating at 255
   * - 99:94
     - ``ntracks``
     - track beats that follow (0 to 32)
   * - 93:46
     - ``class_count``
     - eight 6-bit counts of tracks per class before the top-eight cut,
       class 0 in bits 51:46
   * - 45:18
     - ``flags``
     - event flags, table below
   * - 17:0
     - reserved
     - zero

.. list-table:: Header flags, from bit 45 down
   :header-rows: 1

   * - Bits
     - Flag
     - Set when
   * - 45:40
     - ``trunc[5:0]``
     - home layer over 64 clusters (bit 40 is layer 0)
   * - 39
     - ``nbr_trunc``
     - a neighbor layer over 8 clusters
   * - 38
     - ``late_word``
     - a late word was dropped (see framing)
   * - 37
     - ``order_err``
     - a hit was dropped for order or a reserved field
   * - 36
     - ``early_prev``
     - an early event was dropped since the previous accepted event
   * - 35
     - ``overrun_prev``
     - an overrun event was dropped since the previous accepted event
   * - 34
     - ``no_tlast``
     - a share was ended by a new tag
   * - 33
     - ``seed_cut``
     - the seed budget ended with anchors not examined
   * - 32
     - ``seed_wide``
     - a seed range was wider than 8 grid points
   * - 31
     - ``third_hit``
     - a third hit overlapped a road window
   * - 30
     - ``cand_cut``
     - more than 64 candidates
   * - 29
     - ``hyp_drop``
     - a live hypothesis was dropped
   * - 28
     - ``xsec_drop``
     - a candidate was dropped by the ownership rule
   * - 27
     - ``rz_drop``
     - a candidate or a hit was dropped in r-z
   * - 26
     - ``kept_cut``
     - a distinct track found the kept list full
   * - 25
     - ``sel_cut``
     - a track was beyond the eighth of its class
   * - 24
     - ``late_cand``
     - a candidate reached duplicate removal in the cycle before the
       event's S_FIT or later
   * - 23:19
     - ``disk_trunc[4:0]``
     - disk home share over 64 clusters (bit 19 is disk D0)
   * - 18
     - ``disk_nbr_trunc``
     - a neighbor disk over 8 clusters

.. list-table:: Track beat (kind 2)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 127:124
     - ``kind``
     - 2
   * - 123:106
     - ``rho``
     - signed curvature, 2^-20 per metre. A positive track has rho < 0
   * - 105:88
     - ``phi0``
     - signed sector-local phi0, 2^-16 rad
   * - 87:70
     - ``cot``
     - signed cot(theta), 2^-16
   * - 69:52
     - ``z0``
     - signed z0, 2^-6 mm
   * - 51:36
     - ``chi2``
     - chi-square, 2^-4, saturating. 65535 for a track of fewer than four
       layers, which is not fitted
   * - 35:30
     - ``mask``
     - layers with a hit, after the r-z stage
   * - 29:27
     - ``cls``
     - selector class
   * - 26:22
     - ``rphi_lane``
     - grid point of the best r-phi lane
   * - 21:17
     - ``rz_lane``
     - grid point of the best r-z lane
   * - 16:0
     - reserved
     - zero

The trailer beat (kind 3) and the lost-closing beat (kind 4) carry
``tag`` in bits 123:116 and ``seq`` in 115:108, and zero elsewhere.

An event appears on the output as one of:

- header, then ``ntracks`` track beats, the last with TLAST;
- header, then a trailer beat with TLAST, when ``ntracks`` is zero;
- header, then one lost-closing beat with TLAST, when the header was not
  taken in its slot cycle;
- nothing, when the event was lost because the output was still busy with an
  earlier event at its slot, or had no result buffer.

The tracks of an event come in the selector's order (see ``algorithm.rst``).

Release timing
--------------

Here t0 is the cycle in which the event's first word is taken on any link.
At cycle t0 + 384 of an accepted event the header is presented (TVALID
high) whatever TREADY is. If TREADY is high in that cycle, the event goes
out normally, and a low TREADY later only holds the current beat. If TREADY
is low in that cycle, the event is lost. The header stays presented, as
AXI4-Stream requires, and once it is taken a lost-closing beat with TLAST
follows instead of the tracks. A header that is not taken in its slot
carries its event's ``ntracks``, class counts and flags, although a
lost-closing beat follows, and its ``lost`` field counts only the events lost
before it. Its own loss is counted in the next header. The header never
carries TLAST. If the output is still busy with an earlier event at
t0 + 384, the event is lost and nothing of it appears. Every lost event
counts and is reported in the ``lost`` field of the next header. TVALID
never drops while a beat is waiting, and a beat does not change while it
waits.

Results are kept in eight result buffers taken from a free list when an
event writes its first track, flag or class counts. Every event writes its
class counts once its tracks are selected, so every accepted event takes a
buffer. A buffer is freed when its event's last beat is taken or when its
event is lost without being presented.

Eight buffers are enough for every legal input. Internal starts are at
least 64 cycles apart and a start is at most 8 cycles after its t0, so eight
accepted events span at least 440 cycles of t0. At most seven events lie
between their t0 and their slot while one more is held on the output by a
low TREADY. A later
slot finds the output busy, so that event is lost unpresented and its buffer
is freed at once. The rule for an event that finds no free buffer (it is
lost at its slot) therefore cannot be reached with legal input. The output
scheduler keeps it so that a broken input contract still ends in a counted
loss, and its cover point ``LostNoBuffer`` is never hit. The test
``result_buffers_full`` holds all eight buffers.

Register map
------------

All registers are 32 bits. Unmapped addresses read zero and respond with
PSLVERR, and writes to them are ignored with PSLVERR. Writes to ``ID`` and
``STATUS`` are ignored, without PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5741_0108. Bits 31:16 are the block code 0x5741, bits 15:8 the
       major version (1), bits 7:4 the minor version (0) and bits 3:0 the
       patch (8), so the version reads 1.0.8
   * - 0x004
     - ``CTRL``
     - RW
     - bit 0 ``enable``. Bit 1 ``switch``, write 1 to make the other bank
       active, reads 0
   * - 0x008
     - ``STATUS``
     - RO
     - bit 0 ``armed`` (new events are accepted), bit 1 ``active_bank``, bit 2
       ``switch_pending``, bits 10:8 events in flight. An accepted event is
       in flight for an access that completes at edge t0 + 2 to t0 + 381.
       This span decides bits 10:8, ``switch_pending``, the bank rule and
       the ``LINK_EN`` and ``DISK_Z`` rule. ``armed`` follows ``enable``:
       an access that completes two edges after the access that changes
       ``enable`` still reads the old value, and one that completes three
       or more edges after it reads the new one
   * - 0x00C
     - ``TBL_SEL``
     - RW
     - bits 3:0 table, bit 8 bank written and read through ``TBL_DATA``.
       Reset 0
   * - 0x010
     - ``TBL_ADDR``
     - RW
     - bits 10:0 word address inside the table. Reset 0
   * - 0x014
     - ``TBL_DATA``
     - RW
     - table word at ``TBL_ADDR``. Every access, read or write, then adds
       one to ``TBL_ADDR``
   * - 0x018
     - ``LINK_EN``
     - RW
     - bits 6:0 enable disk links 8 to 14 (bit 0 is link 8). Reset 0
   * - 0x020 + 4 d
     - ``DISK_Z[d]``
     - RW
     - d = 0 to 4, bits 11:0, \|z\| of disk Dd in mm, the same at both
       ends. Reset 0
   * - 0x100 + 4 n
     - ``COUNT[n]``
     - RW
     - 32-bit saturating counter n. Any write clears it

A write with ``pstrb_i`` not all ones responds with PSLVERR and writes
nothing. A write to ``LINK_EN`` or ``DISK_Z`` while ``CTRL.enable`` is set
or an event is in flight (``STATUS`` bits 10:8 not zero) responds with
PSLVERR and writes nothing, so both stay fixed while events are framed. An access to ``TBL_DATA`` with a table number that is not in the table list,
or with ``TBL_ADDR`` at or past the table's size, responds with PSLVERR,
writes nothing and still advances ``TBL_ADDR``. A write to the active bank
while ``CTRL.enable`` is set, or to a bank that an event in flight was framed
under, responds with PSLVERR and writes nothing. A read of any bank is
allowed, except of table 5 and of words 128 to 383 of table 15, whose reads
follow the bank rule of a write (not the ``pstrb_i`` rule) and otherwise
read zero with PSLVERR. Table 5 sits in one single-port RAM per bank that
the fitter reads in every cycle of a busy event, and the reciprocal seeds
of table 15 sit in one single-port RAM per bank (one table word per RAM
word), read by the same rule. Such a read takes its data from the RAM, read
in the APB setup phase, so it needs no wait state.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Counts
   * - 0
     - home cluster words dropped by the 64 cap
   * - 1
     - neighbor cluster words dropped by the 8 cap
   * - 2
     - late words
   * - 3
     - order errors
   * - 4
     - early events
   * - 5
     - overrun events
   * - 6
     - disabled drops
   * - 7
     - shares ended without TLAST
   * - 8
     - anchors not examined when the seed budget ended
   * - 9
     - seeds wider than 8 grid points
   * - 10
     - third hits in a road window
   * - 11
     - live hypotheses dropped
   * - 12
     - candidates over the cap of 64
   * - 13
     - candidates dropped by the ownership rule
   * - 14
     - candidates dropped in r-z (no compatible cot(theta) point, or too few
       hits left)
   * - 15
     - distinct tracks over the kept-list size
   * - 16
     - tracks dropped by the selector beyond eight per class
   * - 17
     - lost events
   * - 18
     - accepted events
   * - 19
     - hits dropped in r-z
   * - 20
     - duplicates removed, kept tracks replaced and candidates dropped
   * - 21
     - tracks below the lowest selector threshold
   * - 22
     - seed pairs with no compatible cot(theta) point, found by the seed
       generator or at r-phi entry
   * - 23
     - candidates that reached duplicate removal in the cycle before their
       event's S_FIT or later
   * - 24
     - disk home cluster words dropped by the 64 cap
   * - 25
     - disk neighbor cluster words dropped by the 8 cap
   * - 26
     - words taken on masked links

A counter counts as the block meets each case, so a read while an event is
open or in flight can show part of that event's counts.

Bank switch
-----------

Every table and the parameter set have two banks. Software writes the
inactive bank and writes 1 to ``CTRL.switch``. The other bank becomes active
at the end of that access, and every event whose t0 comes later is framed
under it, while an event already framed keeps its bank. A switch request and
a new t0 in the same cycle: the new event keeps the old bank.
``STATUS.switch_pending`` is 1 while an event framed under the inactive bank
is still in flight, and writes to that bank are refused until it clears. A
table write and a switch request cannot meet in one cycle because APB
carries one access at a time.

Tables
------

Table words are 32 bits. Unused bits are written as zero and read back as
written for the fields listed, zero elsewhere. Inside the block, each unit
receives only the rows that it reads, as the design note lists under "Table
reads".

.. list-table::
   :header-rows: 1

   * - Table
     - Number
     - Words
     - Layout
   * - parameters
     - 0
     - 48
     - below
   * - geometry
     - 1
     - 96
     - entry e = 8 layer + module, words 2e and 2e + 1
   * - r-phi lane constants
     - 2
     - 192
     - word 32 layer + grid point, bits 15:0 signed
   * - seed-pair constants
     - 3
     - 96
     - word 32 pair + grid point, bits 15:0 signed
   * - r-z lane constants
     - 4
     - 192
     - word 32 layer + grid point, bits 15:0 signed, mm
   * - fit constants
     - 5
     - 1056
     - entry e (see Fit in ``algorithm.rst``), words 12e to 12e + 11, below
   * - fit auxiliary
     - 6
     - 96
     - below
   * - neighbor phi origins
     - 7
     - 96
     - word 48 side + 8 layer + module, bits 15:0: the phi origin that the
       neighbor sector loads for that module (side 0 left, 1 right)
   * - disk geometry
     - 8
     - 80
     - entry e = 8 disk + module, words 2e and 2e + 1, below. One entry
       serves both ends of a disk
   * - disk neighbor phi origins
     - 9
     - 80
     - word 40 side + 8 disk + module, bits 15:0, as table 7
   * - disk r-phi boundary constants
     - 10
     - 928
     - word 32 b + c for boundary b = 0 to 28 and curvature point c, bits
       15:0 signed, round(asin(r_b rho_c) 2^16)
   * - disk r-z boundary constants
     - 11
     - 928
     - word 32 b + t for boundary b and E-grid point t, bits 15:0 signed mm,
       round(r_b E_t)
   * - disk r ranges
     - 12
     - 160
     - word 32 d + t for disk d and E-grid point t, bits 5:0 the lowest and
       bits 13:8 the highest r segment that a track at t can cross on disk d
   * - family limits
     - 13
     - 128
     - word 32 (j - 1) + t for slot j = 1 to 4 and E-grid point t, bits 11:0
       signed mm, the largest z0 with which a track at t crosses layer j
       inside the barrel
   * - E-grid layer constants
     - 14
     - 160
     - word 32 L + t for layers 0 to 4, bits 15:0 signed mm, round(r_L E_t)
   * - disk-family fit constants
     - 15
     - 384
     - words 0 to 119, weight of family k, region and slot in word
       24 k + 6 region + slot, bits 15:0 r-phi and 31:16 r-z, signed. Words
       128 to 383, reciprocal seeds, bits 17:0 unsigned. Words 120 to 127
       read zero

.. list-table:: Disk geometry entry (table 8)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 2e
     - 15:0
     - ``phi_origin``, phi of the leading edge of strip 0 of row 0, with the
       beam-spot correction folded in
   * - 2e
     - 31:16
     - ``pitch``, phi per strip, 8 fraction bits
   * - 2e + 1
     - 7:0
     - ``row_offset``, phi offset of row 1 against row 0
   * - 2e + 1
     - 13:8
     - ``b_origin``, boundary at the inner edge of r segment 0 of the module

The boundaries r_b, the E grid and the values of tables 10 to 15 of the
reference geometry are in ``geometry.rst``. Tables 10 to 15 are loaded,
banked and switched like the others, and no unit reads them yet.

.. list-table:: Geometry entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 2e
     - 15:0
     - ``phi_origin``, phi of the leading edge of strip 0 of row 0, with the
       beam-spot correction folded in
   * - 2e
     - 31:16
     - ``pitch``, phi per strip, 8 fraction bits
   * - 2e + 1
     - 7:0
     - ``row_offset``, phi offset of row 1 against row 0
   * - 2e + 1
     - 19:8
     - ``z_origin``, signed mm, lower z edge of segment 0
   * - 2e + 1
     - 27:20
     - ``seg_len``, z segment length, mm

.. list-table:: Parameter table
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 2:0
     - seed-pair enables P0, P1, P2
   * - 1 to 3
     - 15:0
     - seed window of pairs P0 to P2, phi units
   * - 4
     - 6:0
     - W_IN, cycles. Values above 80 act as 80, and 0 acts as 1
   * - 5
     - 2:0
     - hits needed in the high-pT class
   * - 5
     - 6:4
     - hits needed in the low-pT class
   * - 5
     - 12:8
     - high-pT half width H. Grid point c is high pT when
       16 - H <= c <= 15 + H
   * - 6
     - 2:0
     - N_SHARED
   * - 7, 8
     - 11:0
     - z0_min and z0_max, signed mm
   * - 9
     - 15:0
     - sector width, phi units
   * - 10, 11
     - 15:0
     - home_lo and home_hi, the home sector edges in local phi
   * - 12 to 17
     - 11:0
     - edge tolerance tol of layers 0 to 5, phi units
   * - 12 to 17
     - 23:16
     - z tolerance ztol of layers 0 to 5, mm
   * - 18 to 23
     - 11:0
     - largest hit width of layers 0 to 5, phi units
   * - 24 to 31
     - 17:0
     - selector limit pt_limit[side][j] in word 24 + 4 side + j, unsigned
       \|rho\| in 2^-20 per metre
   * - 32 to 36
     - 11:0
     - edge tolerance of disks D0 to D4, phi units
   * - 37 to 41
     - 11:0
     - largest hit width of disks D0 to D4, phi units
   * - 42 to 47
     -
     - unused, read zero

.. list-table:: Fit-constant entry (table 5)
   :header-rows: 1

   * - Word
     - Bits 15:0
     - Bits 31:16
   * - 12e + j, j = 0 to 2
     - a[2j], phi0 coefficient of layer 2j
     - a[2j + 1]
   * - 12e + 3 + j
     - b[2j], rho coefficient
     - b[2j + 1]
   * - 12e + 6 + j
     - c[2j], z0 coefficient
     - c[2j + 1]
   * - 12e + 9 + j
     - d[2j], cot(theta) coefficient
     - d[2j + 1]

Every coefficient is signed. Table 5 is kept in RAM as two words per entry,
words 0 to 5 and words 6 to 11 of the entry, and a RAM word is written when
its sixth table word (j = 5 or j = 11) is written. The five before it are
held in the table port until then, so the words of one half must be written
in order and a half written in part is never stored. The staged words are
kept by their position in the half (``TBL_ADDR`` mod 6) and belong to no
entry or bank, so the RAM word written at position 5 takes whatever was
staged last at positions 0 to 4. Software must write each half in order and
to one bank. A refused write is not staged, and the staged words are not
reset. A table 5 read takes its data from the RAM, which is read in the APB
setup phase of the access, so the read needs no wait state.

.. list-table:: Fit auxiliary table (table 6)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0 to 31
     - 17:0
     - rho_grid[c], signed, 2^-20 per metre
   * - 32 to 63
     - 17:0
     - cot_grid[t], signed, 2^-16
   * - 64 + L
     - 15:0, 31:16
     - lever_rphi[L] and lever_rz[L], signed
   * - 70 + 6 region + L
     - 15:0, 31:16
     - weight_rphi[region][L] and weight_rz[region][L], signed
   * - 94
     - 4:0, 12:8, 20:16, 28:24
     - shift_rho, shift_phi0, shift_cot, shift_z0
   * - 95
     - 
     - unused, reads zero

Reset
-----

``rst_ni`` resets every flop of control state, asynchronously on assertion.
Its release passes a two-flop synchronizer, so the logic leaves reset two
cycles after ``rst_ni`` rises. While the logic is in reset, TREADY and
PREADY are low, so no link word and no APB access is taken, and TVALID of the
output is low. In the first cycle out of reset TREADY and PREADY are high, a
link word is taken (and dropped as a disabled drop, since the block is
disabled), and an APB access completes normally. A reset loses every event
in flight, clears the tables' bank selection to bank 0, clears the counters,
masks the disk links (``LINK_EN`` 0), clears ``DISK_Z``,
and leaves the table contents unknown. Software must reload the tables. The
block has one clock domain, so there is no partial reset.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two links start different events in one cycle
     - link order, lower link first (see framing)
   * - a new tag on a link that has not sent TLAST
     - framing step 3
   * - a newer event's close while an older event is open, or in its close
       cycle
     - the newer event closes in the cycle after the older one
   * - a candidate at duplicate removal in the cycle before its event's S_FIT
     - dropped with ``late_cand`` and counter 23 (unreachable with legal
       input, see ``design.rst``)
   * - home and neighbor hits for one bank in one cycle
     - home first, the neighbor hit waits in its FIFO. Every hit is written
       before the bin index is built
   * - a table write and a switch request in one cycle
     - cannot happen (one APB access at a time)
   * - a write to a bank in use, or a read of its table 5
     - PSLVERR, nothing written, a read gives zero
   * - a switch request and a new t0 in one cycle
     - the new event keeps the old bank
   * - a counter write and an increment in one cycle
     - the counter is cleared and the increment is lost
   * - the output busy at an event's slot
     - the event is lost
   * - barrel and disk hits, home and neighbor, for one bank in one cycle
     - barrel home first, then the queued hits of an event whose bin index
       is being built, then the other queued hits. Among queued hits, disk
       home goes ahead of the neighbor FIFOs. Every hit is written before
       the bin index is ready
   * - a word on a masked link with the tag of an open event
     - dropped and counted in counter 26, the event does not see it
   * - a ``LINK_EN`` or ``DISK_Z`` write while enabled or with events in
       flight
     - PSLVERR, nothing written
