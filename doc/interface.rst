Interface specification
=======================

Tangara-ROC buffers the region hits of one 128 x 384-pixel quadrant, keeps
them through the trigger latency, and sends the hits of every triggered
window as one event on a 64b/66b lane. This document specifies what you see
at the ports of ``tgr_top`` and in its registers, closely enough to predict
every output of the instance from its inputs. Widths and constants named here
are those of ``rtl/tgr_pkg.sv``. The last part specifies ``tgr_quad``, which
joins four instances to the chip's lanes.

Clocking and cycles
-------------------

Everything runs on ``i_clk`` at 480 MHz. A crossing lasts 12 cycles. Cycle
``N`` below is the cycle whose closing rising edge samples the inputs, so a
valid/ready transfer "in cycle N" has both signals high in that cycle.

Ports
-----

=====================  =====  ======  =======================================
Port                   Dir    Width   Meaning
=====================  =====  ======  =======================================
i_clk                  in     1       clock
i_rst_n                in     1       core reset, synchronous, active low
i_presetn              in     1       register-file reset, synchronous,
                                      active low
i_cg_valid             in     8       record offered, one bit per column
                                      group
o_cg_ready             out    8       record taken when valid and ready
i_cg_record            in     8x70    region record per port (``rec_t``)
i_fc_strobe            in     1       fast command present
i_fc_cmd               in     3       command, see below
i_fc_tag               in     5       trigger tag
i_psel .. i_pprot      in             APB4 slave requests
o_pready, o_prdata,    out            APB4 slave responses
o_pslverr
o_lane_valid           out    1       block offered
o_lane_block           out    66      block, bit 0 sent first
i_lane_ready           in     1       serializer takes the block
i_lane_raw             in     1       raw lane mode requested
o_lane_raw             out    1       raw lane mode in force
=====================  =====  ======  =======================================

The APB ports are ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``,
``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``, ``o_pready``,
``o_prdata[31:0]`` and ``o_pslverr``.

Region record
~~~~~~~~~~~~~

============  =======  =====================================================
Field         Bits     Meaning
============  =======  =====================================================
fine          69:62    arrival time of the earliest hit pixel, in units of
                       1/256 of a crossing after the start of the crossing
                       named by ``stamp``
addr          61:49    address of the 2 x 4-pixel region
hitmap        48:41    bit ``i`` set when pixel ``i`` was hit
tot           40:9     ToT of pixel ``i`` in bits ``9+4i+3 .. 9+4i``
stamp         8:0      BCID of the crossing the hit belongs to
============  =======  =====================================================

Pixel ``i`` of a region sits in column ``i / 4`` and row ``i mod 4``. A ToT
value is carried for every pixel but sent only for hit pixels. A matrix
without fine time ties ``fine`` to zero, and bits 61:0 are then the 62-bit
record of release 1.0.

Column-group rate
~~~~~~~~~~~~~~~~~

The instance takes up to four records a cycle from the eight ports and serves
the ports round robin. Each of the four buffer groups stores one record a
cycle, except in one cycle per crossing, which it spends on the close of a
crossing. While every group has free entries and at least four ports offer a
record in every cycle, the ports therefore take at least 44 records per
crossing, counted from a strobe at which no record waits inside the instance.
With all eight ports offering in every cycle under the same conditions, two
handshakes of one port are at most 4 cycles apart.

Fast commands
~~~~~~~~~~~~~

``i_fc_strobe`` is high for one cycle once per crossing, 12 cycles apart, and
``i_fc_cmd`` and ``i_fc_tag`` are sampled with it. Every strobe starts a new
crossing, whatever its command.

=====  =====  ===============================================================
Code   Name   Action
=====  =====  ===============================================================
0      NOP    none
1      TRIG   trigger with tag ``i_fc_tag``
2      BCR    zero the BCID, activate the programmed LATENCY and WINDOW
3      ECR    zero the event counter (L1ID)
4      CAL    arm a calibration trigger CAL_DELAY crossings later
5-7    none   treated as NOP
=====  =====  ===============================================================

Crossing time
-------------

The instance counts crossings twice. ``bcid`` is the 9-bit BCID that the
pixel matrix stamps into records; it advances on every strobe and a BCR
strobe sets it to 0, so the crossing that the BCR strobe starts has BCID 0.
``seq`` advances on every strobe and is never zeroed; every internal
structure indexed by crossing uses it. The *age* of a crossing is the number
of strobes since it started, so the current crossing has age 0.

Synchronization
~~~~~~~~~~~~~~~

After a core reset the instance is unsynchronized: every record is judged
late and every trigger is skipped. The first BCR strobe after the reset
synchronizes it, and the crossing that this BCR starts is the oldest crossing
the instance will ever serve. ``STATUS.SYNCED`` shows the state.

Active LATENCY and WINDOW
~~~~~~~~~~~~~~~~~~~~~~~~~

The core runs on active copies ``L`` and ``W`` of LATENCY and WINDOW. A core
reset loads them from the programmed registers, and every BCR strobe loads
them again. The BCR strobe in cycle ``S`` loads the values that the registers
hold in cycle ``S``, so an APB write that completes in the same cycle as a
BCR strobe takes effect at the following BCR.

Epochs and stamp conversion
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stamp names the most recent crossing that carried that BCID. The crossings
are grouped into epochs: epoch 0 runs from the latest BCR to now, epoch 1
from the BCR before it to the crossing just before the latest BCR, and so on.
The instance tracks four epochs, and none from before the synchronizing BCR.
Each tracked epoch ``i`` has an end age ``a_i`` (0 for epoch 0), the BCID
``b_i`` of its last crossing and its length in crossings.

A stamp ``s`` is resolved in the first tracked epoch that contains it. An
epoch contains ``s`` when it holds 512 crossings or more, or when
``s <= b_i``. The record's age is then ``a_i + ((b_i - s) mod 512)``. A stamp
that no tracked epoch contains is unresolved.

The open window and the late rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A crossing is open from the strobe that starts it until it is closed. A
record is *late* when its stamp is unresolved, when the instance is not
synchronized, or when the crossing its stamp names is no longer open. A late
record is taken at its port, dropped, and counted in LOST_HITS and LATE_HITS.
Every other record is stored and appears in every event whose window covers
its crossing, unless every group is out of entries (see Errors and limits).

A record taken in cycle ``N`` is judged with the crossing state after every
strobe in cycles up to and including ``N - 1``. The arbitration between
ports, the skid buffers and the group streams behind the port never change
the outcome: a record judged open is stored even if it waits inside the
instance while its crossing closes.

Close schedule
~~~~~~~~~~~~~~

On every strobe after synchronization, after the strobe's command has been
applied, the crossing of age ``L + W - 1`` closes together with every older
crossing that is still open. No trigger from that strobe on can cover those
crossings. The crossings between the synchronizing BCR and ``L + W - 1`` ages
back are open from the start, so nothing closes until the first synchronized
crossing reaches that age.

When a BCR strobe changes ``L`` or ``W``, the close rule keeps the old values
``L_old`` and ``W_old`` for the BCR strobe and the ``W_old - 2`` strobes after
it (``W_old - 1`` strobes in all, none when ``W_old`` is 1). From the next
strobe on it uses the new values. If the new close age is larger, closes
pause until the oldest open crossing reaches it. If it is smaller, every
crossing older than the new close age closes on that strobe.

Triggers
--------

Windows
~~~~~~~

A TRIG on the strobe that starts crossing ``t`` covers the ``W`` crossings of
ages ``L`` to ``L + W - 1`` at that strobe, with the active values after the
strobe's own BCR, if any. The event's crossing number is the BCID of the
crossing of age ``L`` and its hits carry an offset ``0`` (age ``L + W - 1``)
to ``W - 1`` (age ``L``). When the crossing of age ``L`` lies in no tracked
epoch (the trigger is then skipped), the header carries
``(bcid - L) mod 512`` instead, where ``bcid`` is the current BCID.

Every TRIG and every calibration trigger increments the 16-bit L1ID after
taking its value, so lost triggers show as gaps. ECR sets the L1ID to 0 on
its strobe.

Calibration trigger
~~~~~~~~~~~~~~~~~~~

A CAL on a strobe arms a trigger that fires on the strobe CAL_DELAY strobes
later with the tag CAL_TAG. Both are taken as the registers hold them in the
cycle of the CAL strobe, so a write that completes in that cycle applies to
the next CAL, as for LATENCY and WINDOW at a BCR. A CAL that arrives while a
calibration trigger is armed is ignored. When a TRIG arrives on the strobe
where the calibration trigger fires, the TRIG is taken first and the
calibration trigger second, both with the same window.

Served, skipped and lost
~~~~~~~~~~~~~~~~~~~~~~~~

A trigger is checked against the state after its strobe's BCR or ECR and
before its strobe's close. It is *served* when all of these hold:

1. the instance is synchronized;
2. every crossing of its window is open and lies in a tracked epoch;
3. fewer than 32 served triggers are in flight (a served trigger is in flight
   until its trailer has been sent to the encoder);
4. the held-ring rows that its window newly needs are free.

Otherwise it is *skipped*: its event is a header with the skipped flag set
and a trailer with no hits. A skipped trigger takes a place in the skip queue
until its header has been sent to the encoder. When 32 skipped events are
waiting, a trigger that would be skipped is *lost*: it is counted in
TRIG_LOST, produces no event and takes no place in the event sequence, and
the next event header carries the number of triggers lost since the previous
header (saturating at 255).

Events leave in the order of their triggers, served and skipped together,
each exactly once.

Held-ring rows
~~~~~~~~~~~~~~

A closed crossing that at least one served trigger covers keeps its hits in
a row of the 128-row held ring until every walk of it has finished. Rows are
assigned in crossing order. A trigger newly needs one row for each crossing
of its window that is newer than every crossing covered by an earlier served
trigger. Those rows, counted from the next row to be assigned, must be free
at admission. Rows are freed when their last walk finishes, so a row held by
a slow event can cause later triggers to be skipped even while other rows are
free.

Fine time and time gate
-----------------------

Every stored hit keeps the fine time of its record. An event can send the
fine time with each hit, and a time gate can keep only the hits of a served
event that lie in a programmed part of its window, so that the lane carries
the in-time hits only. Both are off after a register-file reset, and the
instance then sends the events of release 1.0 bit for bit.

Hit time
~~~~~~~~

Inside an event, the time of a hit is ``offset * 256 + fine``, where
``offset`` is the crossing offset of the hit in the window (0 for the oldest
crossing, of age ``L + W - 1``) and ``fine`` the fine time of its record. The
time therefore runs forward across crossing boundaries, from 0 to
``256 W - 1``, which is 0 to 1,023 for a window of four crossings.

Settings and when they apply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The settings are ``FINE_CTRL.SEND``, ``FINE_CTRL.GATE``, GATE_START and
GATE_LENGTH (see Registers). The core runs on active copies of them, which
follow the rule of the active LATENCY and WINDOW: a core reset loads them
from the programmed registers, and every BCR strobe loads them again with the
values that the registers hold in the cycle of the strobe.

Each trigger takes the active settings of its own strobe, after that
strobe's BCR if it has one (a calibration trigger can fire on a BCR strobe).
Its event is built with these settings whether it is served or skipped, and
whatever is in flight when they change, so a change at a BCR never splits an
event. A trigger that is lost takes no settings.

Gate
~~~~

With GATE set for an event, a hit of that event is sent when

``GATE_START <= time < GATE_START + GATE_LENGTH``

where the end is taken in 11 bits and reaches at most 2,047, so it never
wraps. Every other hit of the event is not sent, and it is counted once in
GATED_HITS. With GATE clear every hit is sent. The gate works whether SEND is
set or not.

The gate is applied per event. A record in the windows of two overlapping
triggers has a different time in each, so it can be sent in one event and
gated in the other. The hit count of the trailer is the number of hits sent.
Every hit gated from an event is counted in GATED_HITS before the event's
trailer is offered on the lane, and none is counted before the strobe of its
trigger.

===========================================  ================================
Case                                         Outcome
===========================================  ================================
GATE_START 0, GATE_LENGTH 1,024              every hit is sent
Gate reaching past the window, such as 768   hits of time 768 to
and 512 with WINDOW 4                        ``256 W - 1`` are sent
Gate starting at ``256 W`` or later          header and trailer, no data
                                             blocks, hit count 0, every hit
                                             gated
Every hit of the event outside the gate      the same
Truncated event                              the gate applies to the
                                             readable part of each list (see
                                             Registers), every hit of it is
                                             sent or counted, and no other
                                             record is
Skipped event                                no hits, nothing counted
===========================================  ================================

Gated hits of events in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Between the strobe and the trailer, an event's gated hits are counted as its
walk meets them. The order and pace of the walk depend on how the
records sit in the lists, on the other walks and on the lane, none of which
the ports show. When GATED_HITS is read or cleared, or a core reset falls,
while an event is in flight, the part of that event in the counter is
therefore given as bounds and not as a number.

In the table, ``G`` is the number of hits of the event outside its gate,
taken over the readable part when the event is truncated. Cycle ``C`` is the
later of the access phase of the last COUNTER_CLEAR write and the last cycle
of the last ``i_presetn`` pulse, because a register-file reset clears the
counters in every cycle of its pulse. A read of GATED_HITS then holds the sum
over the events of these parts:

=============================================  ==============================
Event                                          Part in GATED_HITS
=============================================  ==============================
Trailer offered in cycle ``C`` or earlier      0
Trailer offered after ``C``, trigger strobe    ``G``
in cycle ``C`` or later
Trailer offered after ``C``, trigger strobe    0 to ``G``
before ``C``
Trailer not yet offered                        0 to ``G``
Cut by a core reset                            0 to ``G``
=============================================  ==============================

For a read, a trailer counts as offered when it is offered in the cycle of
the setup phase or earlier. A core reset drops the walks in flight but keeps
the counter, so the gated hits that a cut event had counted stay in it, and
the event adds no more.

Fine time on the lane
~~~~~~~~~~~~~~~~~~~~~

With SEND set for an event, each of its hit codes carries the 8-bit fine
time after the region address (see Hit code). The header shows the settings
that the event was built with, ``P[52]`` SEND and ``P[53]`` GATE, on served
and skipped events alike, so a receiver decodes every event alone.

The fine time adds load to the lane. At 12 hits per crossing and WINDOW 4,
a hit costs about 0.69 data blocks without the fine time and about 0.81
with it, and each event adds two control blocks and about half a block of
padding. At one trigger per 20 crossings the lane has 40 block slots per
trigger, and an event with the fine time and no gate needs about 40. The
fine time with no gate is therefore specified for one trigger per 24
crossings at that hit rate, with monitor frames off. A gate of half the
window, such as 512 from 256, brings an event down to about 22 blocks, well
within one trigger per 20 crossings.

Events
------

An event is a header control block, zero or more data blocks of coded hits,
and a trailer control block. Hits of a served event come in any order. Each
stored record of the window is sent exactly once per event, unless the time
gate of the event removes it.

Block payload
~~~~~~~~~~~~~

Every block has a 64-bit payload ``P[63:0]``. In a control block ``P[7:0]``
is the block type.

=========  =====  ===========================================================
Block      Type   Fields of ``P``
=========  =====  ===========================================================
Idle       0x1E   ``P[63:8]`` zero
Header     0x78   ``[12:8]`` tag, ``[21:13]`` BCID, ``[37:22]`` L1ID,
                  ``[40:38]`` window (1 to 4), ``[41]`` skipped,
                  ``[49:42]`` lost triggers, ``[51:50]`` zero, ``[52]``
                  fine time sent, ``[53]`` gate applied, ``[63:54]``
                  zero
Trailer    0xE1   ``[23:8]`` hits sent after the gate, ``[24]`` truncated, ``[25]``
                  corrected error, ``[30:26]`` tag, ``[63:31]`` zero
Service    0x4B   ``[15:8]`` kind (1 readback, 2 monitor), ``[31:16]``
                  register address, ``[63:32]`` value
=========  =====  ===========================================================

Hit code
~~~~~~~~

The hits of an event form one bit stream. Each field is written most
significant bit first, and the stream fills ``P[63]`` of the first data block
first, then downwards to ``P[0]``, then the next data block. After the last
hit the last data block is filled with zeros. An event with no hits has no
data blocks. A receiver decodes exactly as many hits as the trailer states.

A hit is:

1. the crossing offset, 2 bits;
2. the region address, 13 bits;
3. the fine time, 8 bits, only when the header's ``P[52]`` is set;
4. the hitmap tree code, 2 to 14 bits;
5. the ToT of every hit pixel in rising pixel order, 4 bits each.

A hit code is at most 61 bits long without the fine time and at most 69
bits with it (every pixel hit), so a hit can cover parts of three data
blocks.

The tree code splits the hitmap into the halves ``hitmap[3:0]`` and
``hitmap[7:4]``, each half into pairs (``[1:0]`` and ``[3:2]`` of the half),
and each pair into pixels. The root is written as two plain bits, the first
set when the lower half has a hit and the second when the upper half has one.
A root of ``00`` (no hit pixel) ends the code. Every other node is written
only when its parent has a hit in it, and as a short code of its two
children: ``0`` when only the second child has a hit, ``10`` when only the
first has one, ``11`` when both have. The nodes are written depth first,
lower half before upper half: for each half its pair node, then for each of
its pairs that has a hit (lower first) its pixel node.

For example hitmap ``8'b0000_0001`` is root ``10``, half node ``10``, pair
node ``10``, then one ToT: 6 code bits.

Lane
----

Block timing
~~~~~~~~~~~~

``o_lane_valid`` rises for a new block no earlier than six cycles after the
previous block was taken, and the block is held unchanged until
``i_lane_ready`` is high. With ``i_lane_ready`` high throughout, a block is
taken every six cycles. A core reset restarts this timing.

Framing
~~~~~~~

``o_lane_block[1:0]`` is the sync header: ``2'b10`` (0 sent first, then 1)
for a data block and ``2'b01`` for a control block. ``o_lane_block[65:2]``
is the scrambled payload, ``o_lane_block[2]`` being the first payload bit
sent. The payload passes the self-synchronous scrambler of IEEE 802.3 clause
49 (polynomial x^58 + x^39 + 1), in transmission order ``P[0]`` first, with
its state carried from block to block. Its state after a core reset is all
ones.

Block choice
~~~~~~~~~~~~

In normal and PRBS mode the lane chooses each block two cycles before it
offers it, which is four cycles after the previous block was taken. It
chooses, in this order of preference:

1. a pending service frame, if no event word is waiting or at least 31
   blocks have been taken since the previous service frame;
2. the next event word;
3. an idle.

The first block after a core reset is an idle. A service frame or an idle
can be sent between two blocks of one event when the next event word is not
ready.

PRBS mode
~~~~~~~~~

With ``LANE_CTRL.PRBS`` set, the lane sends data blocks whose payload is the
PRBS-31 sequence, unscrambled, and no event words or service frames. The
generator holds the last 31 bits, all ones on entry, and every payload bit is
a new bit ``x[n] = x[n-31] ^ x[n-28]``, sent ``P[0]`` first. The scrambler
does not advance during PRBS blocks. A write of ``LANE_CTRL.PRBS`` applies
from the first block choice after the cycle of the write. The mode changes
only between events, so an event that has started is finished first, and
``STATUS.PRBS`` shows the mode in force. The first block after leaving PRBS
mode is an idle, so that the receiver's descrambler resynchronizes before
event data.

Raw mode
~~~~~~~~

Raw mode hands the frames to a chip block that scrambles and paces them
itself. ``i_lane_raw`` requests it and ``o_lane_raw`` shows the mode in
force (``STATUS.RAW``). While ``o_lane_raw`` is high, every block offered is
raw: it carries the same headers, data blocks, trailers and service blocks
as in normal mode, with the sync header as usual and the payload
unscrambled, and the scrambler does not advance. The lane sends no idles in
raw mode and is not paced. It may offer a block in any cycle, including the
cycle after a block was taken, and ``o_lane_valid`` is low while nothing
waits. An offered block is held unchanged until taken, as in normal mode.

The block choice in raw mode is:

1. a pending service frame, if no event is open and either no event word is
   waiting or at least 31 blocks have been taken since the previous service
   frame;
2. the next event word;
3. nothing.

Unlike normal mode, a service frame is therefore never sent inside an
event. The spacing counts raw blocks taken.

``o_lane_raw`` changes only between frames, in a cycle in which no event is
open (before any header, or after a trailer or a service block) and no block
is offered. The lane registers ``i_lane_raw`` before the request steers the
block choice, and it enters raw mode only at a block choice. ``o_lane_raw``
therefore rises in the cycle after the first block choice outside an event
that follows the cycle in which ``i_lane_raw`` rose. It falls in the first
cycle in which no event is open and no block is offered, counted from the
second cycle after the one in which ``i_lane_raw`` fell. Either way it
follows at the latest ``BLOCK_CYCLES + 1`` cycles after the request changed
or after the last block of the open event was taken, whichever is later,
provided every block offered meanwhile is taken at once. On an idle instance
with ``i_lane_ready`` high throughout, ``o_lane_raw`` rises 7 cycles after a
request that rises in the cycle of a block choice, and 2 to 6 cycles after
one that rises in any other cycle.

The raw request wins over PRBS mode: from the cycle after ``i_lane_raw``
rises no PRBS block is chosen (one chosen in the cycle it rises is still
sent), the lane goes from PRBS to raw mode at its next block choice without
an idle, and ``STATUS.PRBS`` is clear. The first block after leaving raw mode
is an idle, scrambled with the state that the scrambler held before raw mode,
and the lane then resumes the block timing above, with a new block no earlier
than six cycles after the last raw block was taken. If ``LANE_CTRL.PRBS`` is
set, PRBS blocks follow that idle.

While ``i_rst_n`` is low, ``o_lane_raw`` equals ``i_lane_raw`` in every
cycle, so the lane starts in the requested mode when the reset ends. A lane that leaves the core reset in raw mode sends no idle
first.

With ``LANE_CTRL.MONITOR`` set, the monitor frames keep their rate in time
in raw mode. MON_PERIOD then counts slots of ``BLOCK_CYCLES`` cycles, one
slot ending every six cycles while the level and ``i_lane_ready`` are high,
whether a block is taken or not. A slot that falls due while
``i_lane_ready`` is low ends in the next cycle with ``i_lane_ready`` high,
the next slot is counted from there, and a missed slot is not made up, so
no monitor frames are queued while the lane cannot send them. In normal and PRBS mode a slot is a block taken, as below. The
count carries across mode changes.

With ``i_lane_raw`` low throughout, the instance behaves exactly as without
raw mode.

Registers
---------

All registers are 32 bits wide at word addresses. An access to an unmapped
address, a write to a read-only register, a write with ``i_pstrb`` other
than ``4'b1111`` and a write of an out-of-range value answer ``o_pslverr``
and change nothing. Reads of write-only registers return 0 without error.
Transfers complete with no wait states, and a read returns the value of the
cycle of its setup phase.

=======  ==============  ====  ===========  ==================================
Address  Name            Type  Reset        Meaning
=======  ==============  ====  ===========  ==================================
0x000    ID              RO    0x54475231   identification
0x004    STATUS          RO    0            ``[0]`` SYNCED, ``[1]`` FLIST_ERR
                                            (a free list was cut; cleared by
                                            COUNTER_CLEAR and by
                                            ``i_presetn``), ``[2]`` PRBS,
                                            ``[3]`` RAW (``o_lane_raw``)
0x008    LATENCY         RW    500          16 to 500
0x00C    WINDOW          RW    4            1 to 4
0x010    CAL_DELAY       RW    100          1 to 511
0x014    CAL_TAG         RW    0            0 to 31
0x018    LANE_CTRL       RW    0            ``[0]`` PRBS, ``[1]`` MONITOR;
                                            other bits must be 0
0x01C    MON_PERIOD      RW    1024         32 to 65535 slots between
                                            monitor frames
0x020    READBACK        WO    -            queue a readback frame of the
                                            register at the written address
0x024    COUNTER_CLEAR   WO    -            writing 1 clears every counter;
                                            other values are out of range
0x028    FINE_CTRL       RW    0            ``[0]`` SEND, ``[1]`` GATE;
                                            other bits must be 0
0x02C    GATE_START      RW    0            0 to 1,023, first hit time sent
0x030    GATE_LENGTH     RW    1024         1 to 1,024, number of hit times
                                            sent
0x040    LOST_HITS       RO    0            records dropped (late or no
                                            entry)
0x044    LATE_HITS       RO    0            records dropped as late
0x048    TRIG_LOST       RO    0            triggers lost
0x04C    SKIPPED         RO    0            skipped triggers
0x050    EVENTS          RO    0            trailers sent to the encoder
0x054    CORRECTED       RO    0            link words used with one bit
                                            corrected (the word is not
                                            rewritten, so a later read of
                                            it counts again)
0x058    UNCORRECTABLE   RO    0            uncorrectable link words used
0x05C    LEAKED          RO    0            entries lost to uncorrectable
                                            links
0x060    TRUNCATED       RO    0            events marked truncated
0x064    SCRUBBED        RO    0            configuration copies repaired
0x068    GATED_HITS      RO    0            hits removed from events by the
                                            time gate
=======  ==============  ====  ===========  ==================================

STATUS.SYNCED is set from the cycle after the synchronizing BCR strobe and
is clear from the second cycle of a core reset. STATUS.RAW is the level of
``o_lane_raw`` in the cycle of the setup phase.

Counters are 32 bits and saturate. A COUNTER_CLEAR write whose access phase
is in cycle c clears every count that a read set up in cycle c + 2 would
return, so reads set up in cycles c + 1 and c + 2 return 0, and it keeps
every later count. A register-file reset whose last cycle is c does the
same. A read includes a late record in LOST_HITS and LATE_HITS when its
setup phase comes at least 4 cycles after the take of the record, and a lost
or skipped trigger in TRIG_LOST or SKIPPED when it comes at least 6 cycles
after the strobe of the trigger. An event is in EVENTS at the latest from
the cycle in which its trailer is first offered. A record dropped for want
of an entry is counted in LOST_HITS when it is dropped inside the instance.

CORRECTED and UNCORRECTABLE count only the link words that the design uses.
The free-list prefetch reads ahead of the words it has checked, so when a
word is uncorrectable, the reads that followed its pointer are discarded
and never reach the link RAM. A discarded read is not counted.

The stored records of a crossing sit in one list for each of the four
buffer groups, and the link word of each entry names the next entry of its
list. The walk of a served event reads every list of every crossing of its
window from the head, and it reads the link word of each entry except the
last, so no walk reads the link word of a list's last entry. Each read
that finds one flipped bit adds one to CORRECTED. Each read that finds an
uncorrectable word adds one to UNCORRECTABLE, and the walk then reads nothing
of that list behind the entry that holds the word. That entry is still sent
or gated. The *readable part* of the list is therefore its entries from the
head up to and including that entry, and the entries behind it are counted
once in LEAKED.

The first walk that finds the word cuts the list to its readable part, and
the broken word becomes the link word of the last entry. A walk that reaches
the list after the cut stops at the same entry without reading the word. A
walk that had already started the list before the cut reads the word as
well and counts it again. When the cut takes effect depends on how far each
walk has got, which the ports do not show. UNCORRECTABLE therefore counts
reads and not broken words:

- A broken word is counted at least once when a walk reaches it. A walk
  stops short of it only at an earlier broken word of the same list or at a
  core reset.
- It is counted at most once for each served event whose window covers its
  crossing.
- Every one of these events is truncated and sends or gates the same
  readable part.

Under two overlapping triggers a broken word thus adds one or two to
UNCORRECTABLE, and UNCORRECTABLE can be lower than TRUNCATED.

Unaligned addresses count as unmapped, ``i_pprot`` is ignored, and
``o_prdata`` is 0 outside a read access phase.

A READBACK write whose data is a mapped readable address queues a readback
frame with that address and the register's value in the cycle of the write.
The queue holds four frames. A READBACK write with an unmapped or write-only
address, or while the queue is full, answers ``o_pslverr`` and queues
nothing. With ``LANE_CTRL.MONITOR`` set, a monitor frame is queued every
MON_PERIOD slots (blocks taken, or six-cycle slots in raw mode), cycling
through the counters from LOST_HITS to SCRUBBED. A monitor frame that finds
the queue full is skipped and the next one moves on to the following counter.
The slot count restarts from zero while MONITOR is clear and at
``i_presetn``, so the first frame is queued at the MON_PERIOD-th slot that
ends after MONITOR is set. The counter cycle starts at LOST_HITS after
``i_presetn``, and otherwise it goes on from the counter after the one of the
last frame due. GATED_HITS is not in the monitor cycle, so that the lane of
an instance with the fine-time settings at their reset values is that of
release 1.0. Read it with READBACK.

The programmed configuration (LATENCY, WINDOW, CAL_DELAY, CAL_TAG, LANE_CTRL,
MON_PERIOD, FINE_CTRL, GATE_START, GATE_LENGTH) and the active LATENCY,
WINDOW and fine-time settings are each held in three copies that are voted
and rewritten from the vote every cycle. A repaired copy is counted in
SCRUBBED.

Errors and limits
-----------------

=========================================  ===================================
Case                                       Outcome
=========================================  ===================================
Record late                                dropped, LOST_HITS and LATE_HITS
Every group out of entries                 record dropped, LOST_HITS
One group out of entries                   records go to the other groups
A group runs out with records already      the record is dropped at the head
queued for it                              of the group stream, LOST_HITS
Served triggers in flight at 32, window    trigger skipped, SKIPPED
not open, rows busy, not synchronized
Skip queue full                            trigger lost, TRIG_LOST, count in
                                           the next header
Single-bit link error                      corrected, CORRECTED
Uncorrectable link error in a walk         walk of that list ends, event
                                           truncated, TRUNCATED,
                                           UNCORRECTABLE (see Registers); the
                                           readable part of the list returns
                                           to the free list and the rest is
                                           counted in LEAKED
Uncorrectable link error in a free list    list cut at that entry, the rest
                                           counted in LEAKED, STATUS.FLIST_ERR
Lane stalled                               events wait, triggers queue, then
                                           skip, then are lost
GATE_START above 1,023, GATE_LENGTH 0 or   ``o_pslverr``, nothing changes
above 1,024, FINE_CTRL bits other than
1:0 set
Fine-time setting written between BCRs     programmed only; triggers keep the
                                           active setting until the next BCR
                                           strobe
Every hit of a served event gated          header and trailer, no data
                                           blocks, hit count 0
=========================================  ===================================

Where requests meet
-------------------

=========================================  ===================================
Requests                                   Outcome
=========================================  ===================================
TRIG on the strobe where a calibration     TRIG first, then the calibration
trigger fires                              trigger
APB write of LATENCY or WINDOW in the      the BCR uses the old programmed
cycle of a BCR strobe                      value
APB write of FINE_CTRL, GATE_START or      the BCR uses the old programmed
GATE_LENGTH in the cycle of a BCR strobe   value
Calibration trigger firing on a BCR        it takes the settings that the
strobe                                     BCR activates
One record in the windows of two           its time is taken in each window,
overlapping triggers                       so each event gates it alone
Record taken in the cycle its crossing     judged with the state before that
closes (the closing strobe's cycle)        strobe, so it is stored
Record taken in the cycle after the        late
closing strobe
Two records of one crossing on different   both stored, order free
ports in one cycle
Trigger on the strobe that closes a        the trigger is checked before the
crossing of its window                     close, so the crossing counts as
                                           open
COUNTER_CLEAR and an increment in one      counter reads 0 after the cycle
cycle
READBACK write while the core is in reset  accepted; the frame is sent after
                                           the core reset ends
CAL while a calibration trigger is armed,  ignored
including on the strobe where it fires
BCR during the old-schedule strobes of an  the close age stays the smaller of
earlier BCR                                the running one and that of the
                                           values active before the new BCR,
                                           for the longer of the remaining
                                           strobes and ``W_old - 1``
BCR while already synchronized             BCID zeroed, configuration
                                           activated, no resynchronization
=========================================  ===================================

Resets
------

``i_rst_n`` low empties the core: stored hits, lists, queues and walks are
dropped, an event in progress is not finished, the lane sends nothing, and
the instance becomes unsynchronized. The BCID and the L1ID restart at 0, and
an armed calibration trigger is dropped. Unless it is a BCR, the first strobe
after the reset advances the BCID, so its crossing has BCID 1. Registers,
counters and queued service frames are kept, and the frames are sent after
the reset ends. The active LATENCY, WINDOW and fine-time settings are loaded
from the programmed registers. A block that the lane had already taken from the encoder or the
register file is lost.

A receiver of the lane must be told of every core reset, because no block
marks it reliably. The first idle after the reset is scrambled from all ones,
and a receiver that descrambles it with the history of the lane reads its
first 58 payload bits wrongly. The notice falls between the last block
taken before the reset and the first block taken after it. At the notice the
receiver discards an open event, which will never be finished, ends a PRBS
run and loads its descrambler with all ones, the state of the scrambler after
the reset. It then decodes the blocks that follow as it would between
events:

==============  ==========================================================
Next block      Receiver
==============  ==========================================================
Idle            dropped; in normal mode it is the first block after the
                reset
Header          opens the next event
Service frame   delivered
PRBS block      checked from a new PRBS-31 run, after the idle
Data block      error, outside an event
Trailer         error, outside an event
==============  ==========================================================

A lane that leaves the core reset in raw mode offers raw blocks without an
idle first, and the chip block that asked for raw mode sees the reset itself.

``i_presetn`` low returns every register and counter to its reset value and
empties the queue of service frames. The fine-time settings return to off,
with a gate of 1,024 from 0. The core keeps running on its active LATENCY,
WINDOW and fine-time settings until the next BCR.

The lane is not reset by ``i_presetn``, and a frame that it has taken from the
queue is still sent. The queue is emptied at the end of the first cycle in
which ``i_presetn`` is low (cycle ``R``), so a frame that the lane takes in
cycle ``R`` is still sent too. Of the frames queued before the reset and not
taken on the lane by the end of cycle ``R``, the ones still sent are the
oldest, in queue order and ahead of every frame queued after the reset. Every
other frame queued before the reset is never sent. How many are still sent
depends on ``o_lane_raw`` in cycle ``R``:

============  ================================================================
Lane mode     Frames from before the reset still sent
============  ================================================================
Normal        the frame, if any, that the lane offers in cycle ``R + 1`` or
              ``R + 2``
Raw           at most two, and none when the lane offers no block in cycle
              ``R + 1``
============  ================================================================

In normal mode the lane holds one block at a time and takes it from the queue
at its block choice, so the rule is exact. This includes PRBS mode, in which
the lane takes no frame from the queue. In raw mode the lane can hold a
second block behind the offered one, which the ports do not show. Two frames
are held when the lane is stalled in raw mode while ``i_lane_raw`` stays
high, outside an event, with no event word waiting and at least two frames
queued.

Nothing is queued while ``i_presetn`` is low, so a longer pulse has the same
outcome as a pulse of one cycle, and the lane keeps offering the frames it
holds during the pulse. A core reset still loses the frames that the lane
holds.

No port accepts a transfer while the logic behind it is in reset:
``o_cg_ready`` is low and strobes are ignored while ``i_rst_n`` is low,
``o_lane_valid`` is low (``o_lane_raw`` follows ``i_lane_raw``), and ``o_pready`` is low while ``i_presetn`` is low.
A record or strobe offered in the first cycle after ``i_rst_n`` rises is taken
normally, and so is an APB transfer in the first cycle after ``i_presetn``
rises. Nothing relies on RAM contents after either reset.

Chip readout core (tgr_quad)
============================

``tgr_quad`` joins four instances of ``tgr_top`` to the chip's four lanes
through ``tgr_agg``. In independent mode lane ``k`` carries the blocks of
instance ``k`` as a released instance sends them. In bonded mode the frames
of the four instances are merged into one stream that ``tgr_agg`` scrambles
and stripes over one, two or four lanes (``N``), for the outer layers where
one lane per instance would be mostly idle. The constants named here are
those of ``rtl/tgr_agg_pkg.sv``.

Chip ports
----------

=====================  =====  ======  =======================================
Port                   Dir    Width   Meaning
=====================  =====  ======  =======================================
i_clk                  in     1       clock
i_rst_n                in     4       core reset of each instance, also
                                      clearing the source FIFO and the raw
                                      blocks of the input stage of that
                                      instance in ``tgr_agg``
i_agg_rst_n            in     1       core reset of ``tgr_agg``
i_presetn              in     1       reset of all five register files
i_cg_valid             in     4x8     column groups of each instance
o_cg_ready             out    4x8     column groups of each instance
i_cg_record            in     4x8x70  column groups of each instance
i_fc_strobe            in     1       fast command, given to the four
i_fc_cmd               in     3       instances in the same cycle
i_fc_tag               in     5
i_psel .. i_pprot      in             APB4 slave requests, ``i_paddr[14:0]``
o_pready, o_prdata,    out            APB4 slave responses
o_pslverr
o_lane_valid           out    4       block offered on each lane
o_lane_block           out    4x66    block, bit 0 sent first
i_lane_ready           in     4       serializer takes the block
=====================  =====  ======  =======================================

Every port of an instance behaves as specified above for ``tgr_top``. The
raw request of every instance is the one output ``o_raw_req`` of
``tgr_agg``, and ``tgr_agg`` sees the four levels ``o_lane_raw`` through
its input stages (see Input stage).

Address map
~~~~~~~~~~~

``i_paddr[14:12]`` selects a register file and ``i_paddr[11:0]`` is the
address inside it.

==========  ===============  =================================================
Select      Byte offsets     Register file
==========  ===============  =================================================
0 to 3      0x0000 - 0x3FFF  instance 0 to 3, as in Registers above
4           0x4000 - 0x4FFF  ``tgr_agg``, see below
5 to 7      0x5000 - 0x7FFF  none: ``o_pslverr``, no state changes
==========  ===============  =================================================

Transfers complete with no wait states. ``o_pready`` is low while
``i_presetn`` is low.

Lane blocks
-----------

Every lane obeys the block timing of the instance lane in every mode: a new
block is offered no earlier than ``BLOCK_CYCLES`` (6) cycles after the
previous block on that lane was taken, and it is held unchanged until taken.
A core reset of ``tgr_agg`` restarts this timing. A lane that is off offers
nothing.

Block types
~~~~~~~~~~~

``tgr_agg`` adds two control block types and a source field.

=========  =====  ===========================================================
Block      Type   Fields of ``P``
=========  =====  ===========================================================
Marker     0x2D   ``[9:8]`` lane number, ``[11:10]`` lanes code (0 for
                  ``N`` = 1, 1 for 2, 2 for 4), ``[12]`` last, ``[31:16]``
                  marker count, ``[63:32]`` 0xA6C35A93, other bits zero
Abort      0x55   ``[9:8]`` source, ``[11:10]`` reason (1 protocol error,
                  2 core reset of the source), other bits zero
=========  =====  ===========================================================

In bonded mode every header carries its source (instance 0 to 3) in
``P[51:50]`` and every service block in ``P[15:14]``, bits that the instance
leaves zero. The fine-time flags ``P[52]`` and ``P[53]`` of a header pass
unchanged. Data blocks and trailers carry no source. An abort closes the
frame it follows, and a receiver discards that frame. The top six bits of
the marker pattern are not all zero, so an idle whose first 58 bits were
descrambled with a wrong history (its top six bits stay right) is never
taken for a marker.

Lane scramblers
~~~~~~~~~~~~~~~

Each lane has its own scrambler (x^58 + x^39 + 1, ``P[0]`` first) whose
state is always the last 58 payload bits sent on that lane, whatever was
sent. Blocks that the lane scrambles itself are its output. Blocks of an
instance in independent mode, already scrambled by the instance, and PRBS
blocks are sent unchanged and shifted through the state. A mode change never
reloads the state. A core reset of ``tgr_agg`` sets it to all ones. A
receiver whose descrambler runs on every received payload therefore follows
every mode change without resynchronizing.

Independent mode
----------------

Lane ``k`` carries the blocks of instance ``k`` unchanged, scrambled and
paced by the instance, and all four lanes are on. A block passes two
register stages: the input stage of ``tgr_agg``, which holds two blocks and
drives the ready of the instance from a register, and the lane output
register. The lane register takes a block only when the lane may offer it
within the block timing, so the instance can see its ready low for a few
cycles more than with a released instance. A block taken from the instance
in cycle ``t`` is offered on the lane from cycle ``t + 2`` when the lane
register is free. At a core reset of the instance the scrambled blocks that
the two stages hold are still sent unchanged, and the raw blocks in the
input stage are lost. ``STATUS.BONDED`` is clear.

Two exceptions apply after bonded mode or a core reset of ``tgr_agg``. A raw
block bound for an independent lane is scrambled by the lane scrambler (this
happens only in the recovery after a core reset of ``tgr_agg``). And before
lane ``k`` sends a block of instance ``k`` unchanged, it sends a *handover
marker* when the previous block on the lane was neither a block of instance
``k`` sent unchanged nor a marker with last set. A handover marker is a
marker alone on its lane, with lane number ``k``, lanes code 2, last set, and
the count that the next marker round will carry. It is not a marker round
and is not counted in MARKER_ROUNDS. The instance block waits behind it.

The first block of an instance after raw mode is an idle scrambled with the
instance's own history, which is not the lane's history whenever the lane
has sent other blocks in between. Its first 58 payload bits may then be
descrambled wrongly. The last marker round or the handover marker in front
of it tells the receiver to discard it (see Receiver).

Bonded mode
-----------

Rounds
~~~~~~

With ``N`` lanes, lanes 0 to ``N - 1`` are on and send in rounds, and lanes
``N`` to 3 are off. A round is one block on each active lane, all offered in
the same cycle. A round is offered as soon as every active lane may offer a
new block under the block timing, so one lane that is not taking blocks
stops all of them. A round is offered whenever the lanes can take it, as an
idle round when nothing waits.

A round is one of:

============  ================================================================
Round         Contents
============  ================================================================
Frame round   blocks of the merged stream on lanes 0 upward, idles above
Marker round  a marker on every active lane, all with the same count, lanes
              code and last bit
PRBS round    a PRBS-31 data block on every active lane
Idle round    an idle on every lane concerned
============  ================================================================

Striping rule: the blocks of the merged stream fill each frame round in lane
order, lane 0 first. If fewer than ``N`` blocks are available when the round
is offered, the remaining lanes of that round carry idles, so the idles of a
frame round are only on its highest lanes. An idle round is a frame round
with no block. A frame that runs dry in mid-frame continues in a later
round, with idles in between.

Markers
~~~~~~~

A marker round is offered in the first round of bonded mode, in the first
round after a change of ``N``, and whenever AM_PERIOD - 1 rounds of every
kind have been offered since the previous marker round. AM_PERIOD is read
in each round, so a value written below the current count takes effect in
the next round. Bonded mode ends with a marker round whose markers have last
set (a last marker round). The marker count is the number of marker rounds
offered since the core reset of ``tgr_agg`` before this one, modulo 65536,
so the first after that reset carries 0. Last marker rounds are counted,
handover markers are not. In a marker round of ``N`` lanes every lane
carries its own number and the lanes code of ``N``.

Lanes that come on
~~~~~~~~~~~~~~~~~~

A lane that was off sends one idle round, an idle on each lane that comes
on, before its first marker round. When ``N`` grows, these idles go in the
last marker round of the old ``N``. After a core reset of ``tgr_agg`` every
lane sends one idle round before anything else.

Bonded PRBS mode
~~~~~~~~~~~~~~~~

With ``MODE.PRBS`` set, every round that is not a marker round is a PRBS
round. Each lane has its own PRBS-31 generator, as in the instance PRBS mode
(``x[n] = x[n-31] ^ x[n-28]``, ``P[0]`` first, all ones on entry). It
advances only in PRBS rounds, so marker rounds keep their schedule during
PRBS mode without breaking the sequence. PRBS blocks are not scrambled. The
mode starts at a frame boundary of the merged stream, after every block of
the open frame has been sent, and frames wait in their FIFOs meanwhile. It
ends at the next round, and the PRBS off step ends with the first frame or
idle round after it, so at least one such round separates two PRBS runs.

Sources and frames
------------------

Input stage
~~~~~~~~~~~

Every block of instance ``k`` enters ``tgr_agg`` through input stage ``k``.
The stage holds two blocks, each marked with the level ``o_lane_raw`` of the
cycle in which it was taken. Its ready comes from a register. When the level
``o_lane_raw`` of the cycle before was raw, the ready is high while an entry
is free, so raw blocks are taken in every cycle in which the oldest block
leaves. When that level was scrambled, the ready is high only while the stage
is empty and at least ``BLOCK_CYCLES - 2`` cycles have passed since a
scrambled block last left it, which is the earliest that the lane can take
the next one. A scrambled block therefore leaves the instance about when a
released instance would send it, one cycle earlier when its lane runs
without stalls.

``tgr_agg`` sees the level of instance ``k`` through the stage, in step with
the blocks. The staged level is the mark of the oldest block in the stage,
or the level ``o_lane_raw`` of the cycle before when the stage is empty. A
level therefore shows raw only after every scrambled block taken before the
change has left the stage, and it shows scrambled only after every raw block
taken before has left. Wherever this chapter speaks of the level of an
instance (routing, mode changes, the recovery and ``STATUS.RAW``), it means
the staged level.

At the end of the first cycle of a core reset of instance ``k`` the raw
blocks in input stage ``k`` are dropped, and its scrambled blocks are kept.
They leave the stage by the usual routing, during the reset or after it. In
that first cycle the oldest block may still leave when it is raw, but only
toward its independent lane, which happens only in the recovery toward
independent mode. A core reset of ``tgr_agg`` empties the four stages, and
each staged level then shows scrambled until the stage has registered a raw
level, which is in the first cycle after the reset at the earliest.

Routing
~~~~~~~

``tgr_agg`` routes each block of instance ``k`` by its mark, the level of
that instance in the cycle the block was taken, and by the phase in the
cycle it leaves the input stage, never by the MODE register.

=============================  ==========================================
Block and phase                Route
=============================  ==========================================
Raw, bonded mode, and while    source FIFO ``k``
bonding is entered
Raw, recovery toward           independent lane ``k``, scrambled by the
independent mode               lane
Scrambled, independent mode    independent lane ``k``, unchanged
and while bonding is entered
Scrambled, bonded mode and     waits with ready low
while it is left or resized
Scrambled, recovery            taken and dropped
=============================  ==========================================

Source FIFO
~~~~~~~~~~~

Each source FIFO holds SRC_DEPTH (32) blocks and checks the frames as it
writes them. A header opens an event frame and a trailer closes it, and a
service block is a frame of one block. An idle from a raw source is dropped
without error. These are protocol errors:

- a data block or trailer outside a frame;
- a header or a service block inside a frame;
- any control type other than idle, header, trailer and service.

The block in error is dropped and counted in PROTO_ERRORS of its source.
When it breaks an open frame, an abort with reason 1 is written in its place
and closes that frame. A conforming instance never causes a protocol error.
The check is made as a block leaves the input stage, so a block in error
that is still in the input stage at a core reset of ``tgr_agg`` is lost
without being counted.

A frame is *ready* when the whole frame is in the FIFO, or when at least
START_LEVEL blocks of it are. A long frame thus starts before its end is
written, and it streams cut-through.

Merge
~~~~~

The next frame is chosen round robin among the sources with a ready frame,
starting after the source chosen last. When no frame is ready but a source
holds part of a frame, that source is chosen in the same way, so the lanes
never idle while a block waits. A frame streams at up to one block a cycle
until its trailer, service block or abort. Frames are never interleaved, and
every frame of a source keeps its order. FRAMES of a source counts its
frames whose last block has entered a round, those closed by an abort
included.

Core reset of an instance
~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset of instance ``k`` clears source FIFO ``k``. When a frame of
that source has started on the lanes, an abort with reason 2 closes it,
ahead of any later frame of the source. A frame that had not started is
removed without a trace. The other sources are not affected. While the
instance is in core reset its level ``o_lane_raw`` equals its request, and
its staged level follows once the kept scrambled blocks have left the input
stage, so it never holds up a mode change.

Register-file reset
~~~~~~~~~~~~~~~~~~~

``i_presetn`` resets the five register files and nothing else in
``tgr_agg``, so a block that ``tgr_agg`` has taken from an instance is never
dropped by it. In bonded mode the frames in the source FIFOs and the raw
blocks that the instances still hold drain on the bonded lanes during the
Leave step that the reset starts. Each instance empties its own queue of
service frames and keeps the frames that its lane holds, as specified for
``tgr_top``.

Let cycle ``R`` be the first cycle in which ``i_presetn`` is low. For each
instance, of the frames queued before the reset and not taken on a chip lane
by the end of cycle ``R``, the ones still sent are the oldest, in queue order
and ahead of every frame of that instance queued after the reset. Every
other frame queued before the reset is never sent. The ports do not show how
many frames the instance lane and ``tgr_agg`` hold, so the number is given
as a bound, by the mode in force in cycle ``R``. These places can hold a
frame of instance ``k``:

=====================  ======================================================
Place                  Frames of instance ``k``
=====================  ======================================================
instance lane          1 while ``o_lane_raw`` is low, 2 while it is high
input stage ``k``      1 while its level is scrambled, 2 while it is raw
source FIFO ``k``      SRC_DEPTH (32)
merged stream          1 taken from the FIFO heads and 4 waiting for a
                       frame round
lane register          1 on each lane
=====================  ======================================================

Each bound below is reached, in the state that its last column gives:

=============================  =======  =====================================
Mode in force in cycle ``R``   At most  Reached with
=============================  =======  =====================================
Independent, no step running   3        lane ``k`` stalled while it offers a
                                        frame, and two more frames behind it
                                        in the input stage and the instance
                                        lane
Bonded at ``N`` lanes, no      41 + N   the ``N`` lanes stalled while they
step running, PRBS off                  offer a frame round of ``N`` frames,
                                        and every other place full
Bonded PRBS mode, no step      37       the lanes stalled, the instance lane,
running                                 the input stage and the FIFO full,
                                        and 1 in the merged stream, because
                                        PRBS rounds take no frames
Enter                          38       lane ``k`` stalled while it offers
                                        the last scrambled frame of the
                                        instance, and 37 raw frames behind it
                                        as in the row above
Leave, Resize or PRBS on,      41 + N   as bonded at ``N``, the lanes
started at ``N`` lanes                  stalled before the step starts
PRBS off                       41       the lanes stalled while they offer
                                        PRBS blocks, and 4 + 1 in the merged
                                        stream
Recovery toward bonded mode    37       the lanes stalled, so that the marker
                                        round of count 0 is not sent, and 2
                                        + 2 + 32 + 1 as in bonded PRBS mode
Recovery toward independent    5        lane ``k`` stalled while it offers a
mode                                    raw frame of the instance, 2 in the
                                        input stage and 2 in the instance
                                        lane
=============================  =======  =====================================

No mode holds more than 45 frames of one instance (2 + 2 + 32 + 5 + 4),
which is reached in a Leave, Resize or PRBS on step started at ``N`` = 4. A
Resize toward ``N`` = 4 is started at ``N`` = 1 or 2 and holds at most 42
or 43, because the lanes that come on carry no frame before the step ends.
The recovery holds no frame in the merged stream beyond the one taken from
the FIFO heads, because the lanes carry no frame of an instance before the
marker round of count 0, the same for every ``N``.

A step or the recovery is in force up to the cycle before the round that
ends it is offered, and the recovery toward independent mode up to the cycle
before every level shows scrambled. Each bound is reached only when no other
instance sends frames on the lanes that carry instance ``k``, and three of
them need more than the table shows:

- In independent mode three monitor frames are held only after a backlog in
  the queue, such as the one that builds up in instance PRBS mode, in which
  every PRBS block taken is a slot and no service frame is sent. Without a
  backlog, a monitor frame leaves the queue at the next block choice and the
  next one is queued at least 32 blocks later, so only one is held.
- In Enter the lane register holds a scrambled frame only when the level of
  the instance turns raw at the block choice right after that frame. This
  happens when MODE is written while lane ``k`` is stalled with the frame
  still offered by the instance, and lane ``k`` then takes the two blocks
  ahead of it. Otherwise the next scrambled block waits in the input stage,
  the level stays scrambled and no raw frame is queued.
- In the recovery toward independent mode the instance takes new frames
  from its queue only while the raw request is set, which lasts until every
  level shows raw. Five frames are held when another instance keeps its
  level scrambled with an event that it started before the core reset of
  ``tgr_agg``.

A core reset of the instance or of ``tgr_agg`` still loses blocks as
specified for those resets.

Mode changes
------------

The mode in force changes in steps toward the mode held by MODE. When no
step is running and the mode in force differs from MODE, the first step
that applies starts:

===========  ========================================  =======================
Step         Applies when                              Ends with
===========  ========================================  =======================
PRBS off     PRBS in force and MODE asks for no PRBS,  the first frame or
             another ``N`` or independent mode         idle round after PRBS
Leave        bonded in force, MODE independent         last marker round
Resize       bonded in force, another ``N``            marker round of the
                                                       new ``N``
Enter        independent in force, MODE bonded         first marker round
PRBS on      bonded at MODE's ``N``, MODE asks for     first PRBS round
             PRBS
===========  ========================================  =======================

A step reads MODE in the cycle it starts, so a MODE write that completes in
that cycle or later, during the step, is applied when the step ends.
``STATUS.CHANGE`` is set while a step runs, and the other STATUS fields show
the mode in force. When no step is running, a MODE write that completes in
cycle ``A`` starts its step in cycle ``A + 1``, and STATUS shows CHANGE from
cycle ``A + 2``.

Enter
   The raw request of all four instances is set. Each lane keeps carrying
   its instance's scrambled blocks until that instance's level shows raw,
   and raw blocks queue in the source FIFOs. When all four levels show raw
   and no independent lane has a block left to send, bonded mode starts
   with a marker round on lanes 0 to ``N - 1``, and lanes ``N`` to 3 go off.

Leave
   The raw request is cleared. Raw blocks already queued, and the raw rest
   of each instance's open frame, drain on the bonded lanes. An instance's
   first scrambled block waits. When every level shows scrambled, every
   source FIFO is empty and no frame is open in the merged stream, the last
   marker round is sent and from the next block each lane carries its own
   instance's blocks.

Resize
   At the next frame boundary of the merged stream, after the open frame
   has been sent, a last marker round for the old ``N`` is sent, then a
   marker round for the new ``N``. Lanes that go off send nothing after the
   last marker round. Frames keep queuing in the FIFOs meanwhile.

PRBS on and off
   As in Bonded PRBS mode above.

Core reset of tgr_agg
---------------------

While ``i_agg_rst_n`` is low, no source transfer is accepted, no lane
offers a block and the raw request is set. Blocks inside ``tgr_agg``, those
of the input stages included, are lost, and the marker count restarts at 0.
The register files are kept. After the reset:

1. Every lane sends one idle round, scrambled from the all-ones state. The
   mode in force is independent with all four lanes on, and a recovery step
   runs (``STATUS.CHANGE`` set).
2. The raw request stays set until every level shows raw. Scrambled blocks
   that arrive before their instance's level shows raw are taken and
   dropped, so the rest of a frame that the instance was sending scrambled
   is lost. Raw blocks go to the source FIFOs when MODE.BONDED was set in
   the first cycle after the reset, and to the independent lanes, scrambled
   there, when it was clear.
3. Toward bonded mode, the recovery ends as Enter does, with the marker
   round of count 0, at the ``N`` that MODE held in the first cycle after
   the reset. Toward independent mode, the raw
   request is then cleared, each instance finishes its raw frame, and each
   lane sends a handover marker before the first scrambled block of its
   instance. The recovery ends when every level shows scrambled.
4. Further steps run toward MODE as usual.

A source FIFO starts with no frame open, so the raw rest of a frame cut by
the reset is a protocol error toward bonded mode. Toward independent mode it
is sent on its lane, where the receiver drops it as blocks outside a frame.
The receiver must be restarted with every core reset of ``tgr_agg``,
because the first block of each lane after it is descrambled with a lost
history and cannot be recognized in the lane. The testbench tells its
receiver model of the reset. A frame that was open at the receiver when it
restarts is cut, and the receiver discards it.

Registers of tgr_agg
--------------------

The register rules of the instance apply: 32-bit registers at word
addresses, ``o_pslverr`` with no change for an unmapped address, a write to
a read-only register, a write with ``i_pstrb`` other than ``4'b1111`` and an
out-of-range value, write-only registers read as 0, a read returning the
value of the cycle of its setup phase, counters of 32 bits that saturate, and
the counts that a COUNTER_CLEAR write or a register-file reset clears and
keeps.

=======  ================  ====  ===========  =================================
Address  Name              Type  Reset        Meaning
=======  ================  ====  ===========  =================================
0x000    ID                RO    0x54475241   identification
0x004    STATUS            RO    see text     ``[0]`` BONDED, ``[2:1]``
                                              LANES, ``[3]`` CHANGE, ``[7:4]``
                                              RAW, ``[11:8]`` LANE_ON,
                                              ``[12]`` PRBS
0x008    MODE              RW    0            ``[0]`` BONDED, ``[2:1]`` LANES
                                              (0 to 2), ``[3]`` PRBS; a value
                                              with PRBS set and BONDED clear
                                              is out of range; other bits
                                              must be 0
0x00C    AM_PERIOD         RW    1024         16 to 65535 rounds between
                                              marker rounds
0x010    START_LEVEL       RW    8            1 to 32 blocks
0x024    COUNTER_CLEAR     WO    -            writing 1 clears every counter;
                                              other values are out of range
0x040    FRAMES0..3        RO    0            frames of source 0 to 3 sent on
                                              the bonded lanes, at 0x040,
                                              0x044, 0x048, 0x04C
0x050    PROTO_ERRORS0..3  RO    0            protocol errors of source 0 to
                                              3, at 0x050 to 0x05C
0x060    ABORTS            RO    0            abort blocks sent
0x064    MARKER_ROUNDS     RO    0            marker rounds sent
0x068    SCRUBBED          RO    0            configuration copies repaired
=======  ================  ====  ===========  =================================

STATUS shows the mode in force: BONDED, LANES (the lanes code of ``N``, 0 in
independent mode), PRBS, and LANE_ON with one bit per lane that is on
(``4'b1111`` in independent mode). CHANGE is set while a step or the
recovery runs. RAW shows the four staged levels (see Input stage). After a
core reset of ``tgr_agg`` STATUS reads BONDED clear, LANE_ON ``4'b1111``
and CHANGE set.

MODE, AM_PERIOD and START_LEVEL are each held in three copies that are
voted and rewritten from the vote every cycle. A repaired copy is counted in
SCRUBBED.

Receiver
--------

This is how a receiver of the four lanes recovers the frames of each
instance. The testbench's receiver model follows it. Lanes may reach the
receiver with a skew of up to MAX_SKEW (7) blocks between any two lanes.

Descrambling
~~~~~~~~~~~~

Each lane has a descrambler that runs on every received payload and whose
state is the last 58 payload bits received on that lane. A PRBS block is
checked as received and also shifted through the descrambler.

Lane states
~~~~~~~~~~~

Each lane is either *independent* or a *member* of the bonded group, and an
independent lane may be *awaiting resynchronization*. After a restart every
lane is independent and awaiting resynchronization, and no frame is open. A
lane awaiting resynchronization discards its next block unless that block is
a marker, and stops awaiting either way. A block is a marker only when its
type is 0x2D, its pattern is 0xA6C35A93 and bits ``[15:13]`` are zero.

Independent lane
~~~~~~~~~~~~~~~~

Lane ``k`` is decoded as the lane of a single instance ``k`` (events with
idles and service frames between their blocks, PRBS mode and its exit idle).
Data blocks and trailers outside an event are dropped. A marker with last
clear makes the lane a member of a bonded group of ``N`` lanes given by its
lanes code. A marker with last set (a handover marker) makes the lane await
resynchronization.

Core reset of an instance
~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver is told of every core reset of an instance, as it is of those of
``tgr_agg``. On lane ``k`` the notice of a core reset of instance ``k`` falls
at the later of two points: after the last block that the lane offered up
to and including the first cycle of the reset, and after the last block of
instance ``k`` that ``tgr_agg`` took before the reset and sends on lane
``k``. Every later block of the lane follows the notice. A block that the
lane makes itself between these two points, such as the last marker round
of a Leave in front of a held scrambled block, therefore comes before the
notice. The blocks of the instance that the input stage
or the lane register still holds at the reset were handed over before it
and decode normally, so an event whose trailer is among those blocks is
complete.

On an independent lane the notice discards an open event of the instance and
ends a PRBS run. The lane then awaits resynchronization, unless it has shown
no marker since the receiver restarted. Such a lane is in the recovery after
a core reset of ``tgr_agg``, where the instance leaves its reset in raw mode
and the lane scrambles its blocks, so nothing is discarded there. On a member
lane the notice has no effect, because the merged stream closes a cut frame
with an abort.

The open event is discarded at the notice whatever follows it. The blocks
that can follow the notice on an independent lane are:

======================  ======================================  ==================
Next block              When                                    Receiver
======================  ======================================  ==================
Idle scrambled from     the first block of the instance in      discarded while
all ones                normal mode after its reset, also       awaiting
                        after a bonded period in which its
                        lane was off
Header, service frame   in the recovery, a raw block that the   decoded
                        lane scrambles
PRBS block              after that idle, with                   checked
                        ``LANE_CTRL.PRBS`` set
Data block, trailer     never sent before a header              dropped, outside
                                                                an event
Marker with last clear  Enter while the instance is held in     joins the group
                        its reset
Marker with last set    a handover marker, for example at the   awaits
                        end of the recovery while the instance  resynchronization
                        is held in its reset
None                    core reset of ``tgr_agg``               restarts
======================  ======================================  ==================

Outside the recovery a header or service frame comes after the idle and is
decoded as usual. A restart voids a notice that has not reached its place.

Alignment
~~~~~~~~~

The receiver holds the blocks of each member lane in a queue of at least
2 x MAX_SKEW + 1 blocks. The group starts when lanes 0 to ``N - 1`` all
show a marker of the same count, and those markers form one round. From
there the receiver reads one block from each member lane per round, lane 0
first. Every later marker round must show markers on all ``N`` lanes in the
same round, with the same count, one more than the previous marker round
(modulo 65536); anything else is an error. The last marker round is the
exception, because each member lane leaves the group at its own last marker
(see Rounds). The queue bound applies to a lane only while it is a member,
and a stalled or late lane does not hold back the lanes that have left.

Rounds
~~~~~~

- A marker round with last clear is dropped.
- A marker with last set ends the group, and it is read lane by lane. Once
  every earlier round has been read, a member lane whose next block is a
  marker with last set leaves the group at that marker on its own, without
  waiting for the other lanes. It becomes independent, awaiting
  resynchronization, and carries its instance's stream from its next block.
  That block (its instance's first idle) is discarded by that rule. After the
  first last marker no round of the group is read. Every other member lane
  must show a last marker as its next block, with the lanes code of the
  group and the same count, one more than the previous marker round. Any
  other block there is an error.
- In a resize, a lane that stays on shows the marker of the new ``N`` (last
  clear) after its last marker, and it joins the new group as an
  independent lane does. The new group starts when lanes 0 to ``N - 1`` all
  show that marker, as under Alignment, even if a lane that goes off has not
  yet shown its last marker.
- A PRBS round is a round whose lane 0 carries a data block while no frame
  is open in the merged stream. Every member block is then checked against
  its lane's PRBS-31 generator, which restarts from all ones at the first
  PRBS round after a frame or idle round and does not advance in marker
  rounds.
- Any other round is a frame round. Its blocks, lane 0 first, continue the
  merged stream, and idles are dropped. A frame block above an idle in the
  same round breaks the striping rule and is an error.

Merged stream
~~~~~~~~~~~~~

- A header opens a frame of the source in ``P[51:50]``.
- Data blocks belong to the open frame.
- A trailer closes it, and the frame is delivered to its source.
- A service block is a frame of its own, delivered to the source in
  ``P[15:14]``.
- An abort closes the open frame, which is discarded. Its source field
  names the source of that frame.

A header while a frame is open, a data block, trailer or abort outside a
frame, and an unknown control type are errors of the design. Before a frame
is compared with the blocks of its instance, the source field is cleared to
zero. The frames of each source must arrive in the order of that
instance, each exactly once, and with the same blocks that the instance
sent in raw mode.

Errors and limits
-----------------

=========================================  ===================================
Case                                       Outcome
=========================================  ===================================
A lane stalled                             bonded: rounds wait, the FIFOs
                                           fill, instances see ready low and
                                           their events wait, then triggers
                                           are skipped by the instance rules;
                                           nothing is lost inside
                                           ``tgr_agg``. Independent: only
                                           that instance waits.
Protocol error from a source               block dropped, PROTO_ERRORS; an
                                           open frame is closed with an abort
                                           (reason 1)
Core reset of an instance in mid-frame     its FIFO cleared; a frame of it
                                           already started on the lanes is
                                           closed with an abort (reason 2);
                                           raw blocks in its input stage are
                                           lost; an event on its independent
                                           lane is cut (see Receiver); other
                                           sources unaffected
Core reset of ``tgr_agg`` alone            see Core reset of tgr_agg
An instance held in core reset during      its level equals the request, so
a change                                   the change completes for the
                                           others
An instance in PRBS mode during a change   the raw request wins, so the
                                           change completes
Frame longer than the source FIFO          starts at START_LEVEL and streams
                                           cut-through
Lane skew above MAX_SKEW blocks            outside the specification
Raw block bound for an independent lane    cannot happen under the levels;
outside the recovery, scrambled block      asserted
bound for a source FIFO
=========================================  ===================================

Where requests meet
-------------------

=========================================  ===================================
Requests                                   Outcome
=========================================  ===================================
MODE write while a step runs               applied by the steps after it;
                                           STATUS shows the mode in force
MODE write completing in the cycle a step  the step uses the old MODE
starts
MODE write during the recovery             the recovery routes raw blocks by
                                           MODE.BONDED of its first cycle;
                                           later steps follow the new MODE
Periodic marker round due in the round of  one marker round, the forced one
a forced or last marker round
AM_PERIOD written below the rounds since   the next round is a marker round
the last marker round
Instance reset in the cycle its frame's    the pop counts, the frame has
first block leaves its FIFO                started, and an abort follows it
``i_presetn`` while bonded                 MODE returns to 0 and a Leave step
                                           runs; the lanes keep running, and
                                           the blocks in the source FIFOs
                                           drain (see Register-file reset)
COUNTER_CLEAR and an increment in one      counter reads 0 after the cycle
cycle
APB select 5 to 7                          ``o_pslverr``, nothing changes
=========================================  ===================================

Targets
-------

These are the project's targets for ``tgr_quad``. They are measured by the
tests of the ``tgr_quad`` testbench, and their results are in the Bonded
shared lanes section of ``README.md``.

- Every frame of every source appears exactly once in the merged stream, in
  its source's order, unchanged except the source field, and frames are
  never interleaved. Independent mode is bit-exact with four released
  instances.
- An instance in raw mode keeps its own figure: on an idle instance its
  header is taken at its own port within 120 cycles of the trigger strobe.
- On an idle chip, at ``N`` = 1, 2 and 4, the first header of a trigger is
  taken on a lane within 120 cycles of the trigger strobe, and each later
  header of that trigger within 120 cycles plus the block slots of the
  frames sent ahead of it.
- While a ready frame waits, at least 95 % of the bonded block slots that
  are not markers carry frame blocks.
- With every source always holding a ready frame, each source gets a
  quarter of the frames, within one.
- At one trigger per 20 crossings, LATENCY 500, WINDOW 4 and monitor frames
  off, with 2, 6 and 12 hits per crossing per instance at ``N`` = 1, 2 and 4,
  no trigger is skipped or lost and no record is lost over 20,000 crossings
  on each of three seeds.
- The same load points with ``FINE_CTRL.SEND`` and ``FINE_CTRL.GATE`` set,
  GATE_START 256 and GATE_LENGTH 512 in every instance, skip and lose
  nothing on each of three seeds, and every hit received carries the fine
  time of its record.

The load points rest on the cost of the event format. A window of four
crossings costs two control blocks per instance and about 0.69 data blocks
per hit, and a lane has 40 block slots per trigger at one trigger per 20
crossings. The four instances then bring about 30 blocks per trigger at
``N`` = 1 (75 % of one lane), 74 at ``N`` = 2 (93 % of two lanes) and 140 at
``N`` = 4 (88 % of four lanes). At ``N`` = 1 and 3 hits per crossing they
bring about 41 blocks for 40 slots, which one lane cannot carry. With the
fine time sent and no gate they would bring about 36 of 40 slots at ``N`` =
1, 88 of 80 at ``N`` = 2 and 166 of 160 at ``N`` = 4, so the fine-time load
points run with the gate of 512 from 256, which brings about 23, 49 and 88.
