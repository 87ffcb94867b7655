Interface specification
=======================

Tangara-ROC buffers the region hits of one 128 x 384-pixel quadrant, keeps
them through the trigger latency, and sends the hits of every triggered
window as one event on a 64b/66b lane. This document specifies what you see
at the ports of ``tgr_top`` and in its registers, closely enough to predict
every output of the instance from its inputs. Widths and constants named here
are those of ``rtl/tgr_pkg.sv``.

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
i_cg_record            in     8x62    region record per port (``rec_t``)
i_fc_strobe            in     1       fast command present
i_fc_cmd               in     3       command, see below
i_fc_tag               in     5       trigger tag
i_psel .. i_pprot      in             APB4 slave requests
o_pready, o_prdata,    out            APB4 slave responses
o_pslverr
o_lane_valid           out    1       block offered
o_lane_block           out    66      block, bit 0 sent first
i_lane_ready           in     1       serializer takes the block
=====================  =====  ======  =======================================

The APB ports are ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``,
``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``, ``o_pready``,
``o_prdata[31:0]`` and ``o_pslverr``.

Region record
~~~~~~~~~~~~~

============  =======  =====================================================
Field         Bits     Meaning
============  =======  =====================================================
addr          61:49    address of the 2 x 4-pixel region
hitmap        48:41    bit ``i`` set when pixel ``i`` was hit
tot           40:9     ToT of pixel ``i`` in bits ``9+4i+3 .. 9+4i``
stamp         8:0      BCID of the crossing the hit belongs to
============  =======  =====================================================

Pixel ``i`` of a region sits in column ``i / 4`` and row ``i mod 4``. A ToT
value is carried for every pixel but sent only for hit pixels.

Column-group rate
~~~~~~~~~~~~~~~~~

The instance takes up to four records a cycle from the eight ports and serves
the ports round robin. Each of the four buffer groups stores one record a
cycle, except in one cycle per crossing, which it spends on the close of a
crossing. While every group has free entries and at least four ports offer a
record in every cycle, the ports therefore take at least 44 records per
crossing, counted from a strobe at which no record waits inside the instance.
With all eight ports offering in every cycle under the same conditions, no
port waits more than 4 cycles between two handshakes.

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
later with the tag CAL_TAG (both sampled at the CAL strobe). A CAL that
arrives while a calibration trigger is armed is ignored. When a TRIG arrives
on the strobe where the calibration trigger fires, the TRIG is taken first
and the calibration trigger second, both with the same window.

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
until its event is emitted. When 32 skipped events are waiting, a trigger
that would be skipped is *lost*: it is counted in TRIG_LOST, produces no
event and takes no place in the event sequence, and the next event header
carries the number of triggers lost since the previous header (saturating at
255).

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

Events
------

An event is a header control block, zero or more data blocks of coded hits,
and a trailer control block. Hits of a served event come in any order. Each
stored record of the window is sent exactly once per event.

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
                  ``[49:42]`` lost triggers, ``[63:50]`` zero
Trailer    0xE1   ``[23:8]`` hits sent, ``[24]`` truncated, ``[25]``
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
3. the hitmap tree code, 2 to 14 bits;
4. the ToT of every hit pixel in rising pixel order, 4 bits each.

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
taken every six cycles.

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

For each block the lane sends, in this order of preference:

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
generator holds the last 31 bits, all ones on entry, and every payload bit
is a new bit ``x[n] = x[n-31] ^ x[n-28]``, sent ``P[0]`` first. The
scrambler does not advance during PRBS blocks. The mode changes
only between events, so an event that has started is finished first, and
``STATUS.PRBS`` shows the mode in force. The first block after leaving PRBS
mode is an idle, so that the receiver's descrambler resynchronizes before
event data.

Registers
---------

All registers are 32 bits wide at word addresses. An access to an unmapped
address, a write to a read-only register, a write with ``i_pstrb`` other
than ``4'b1111`` and a write of an out-of-range value answer ``o_pslverr``
and change nothing. Reads of write-only registers return 0 without error.
Transfers complete with no wait states.

=======  ==============  ====  ===========  ==================================
Address  Name            Type  Reset        Meaning
=======  ==============  ====  ===========  ==================================
0x000    ID              RO    0x54475231   identification
0x004    STATUS          RO    0            ``[0]`` SYNCED, ``[1]`` FLIST_ERR
                                            (a free list was cut; cleared by
                                            COUNTER_CLEAR and by
                                            ``i_presetn``), ``[2]`` PRBS
0x008    LATENCY         RW    500          16 to 500
0x00C    WINDOW          RW    4            1 to 4
0x010    CAL_DELAY       RW    100          1 to 511
0x014    CAL_TAG         RW    0            0 to 31
0x018    LANE_CTRL       RW    0            ``[0]`` PRBS, ``[1]`` MONITOR;
                                            other bits must be 0
0x01C    MON_PERIOD      RW    1024         32 to 65535 blocks between
                                            monitor frames
0x020    READBACK        WO    -            queue a readback frame of the
                                            register at the written address
0x024    COUNTER_CLEAR   WO    -            writing 1 clears every counter;
                                            other values are out of range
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
=======  ==============  ====  ===========  ==================================

Counters are 32 bits and saturate. A COUNTER_CLEAR write wins over
increments in the same cycle.

CORRECTED and UNCORRECTABLE count only the link words that the design uses.
The free-list prefetch reads ahead of the words it has checked, so when a
word is uncorrectable, the reads that followed its pointer are discarded
and never reach the link RAM. A discarded read is not counted.

Unaligned addresses count as unmapped, ``i_pprot`` is ignored, and
``o_prdata`` is 0 outside a read access phase.

A READBACK write whose data is a mapped readable address queues a readback
frame with that address and the register's value in the cycle of the write.
The queue holds four frames. A READBACK write with an unmapped or write-only
address, or while the queue is full, answers ``o_pslverr`` and queues
nothing. With ``LANE_CTRL.MONITOR`` set, a monitor frame is queued every
MON_PERIOD blocks taken, cycling through the counters from LOST_HITS to
SCRUBBED. A monitor frame that finds the queue full is skipped and the next
one moves on to the following counter.

The programmed configuration (LATENCY, WINDOW, CAL_DELAY, CAL_TAG, LANE_CTRL,
MON_PERIOD) and the active LATENCY and WINDOW are each held in three copies
that are voted and rewritten from the vote every cycle. A repaired copy is
counted in SCRUBBED.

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
Uncorrectable link error in a walk         walk of that crossing ends, event
                                           truncated, TRUNCATED,
                                           UNCORRECTABLE; the readable part of
                                           the list returns to the free list
                                           and the rest is counted in LEAKED
Uncorrectable link error in a free list    list cut at that entry, the rest
                                           counted in LEAKED, STATUS.FLIST_ERR
Lane stalled                               events wait, triggers queue, then
                                           skip, then are lost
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
the reset ends. The active LATENCY and WINDOW are loaded from the programmed
registers. A block that the lane had already taken from the encoder or the
register file is lost.

``i_presetn`` low returns every register and counter to its reset value. The
core keeps running on its active LATENCY and WINDOW until the next BCR.

No port accepts a transfer while the logic behind it is in reset:
``o_cg_ready`` is low and strobes are ignored while ``i_rst_n`` is low,
``o_lane_valid`` is low, and ``o_pready`` is low while ``i_presetn`` is low.
A record or strobe offered in the first cycle after ``i_rst_n`` rises is taken
normally, and so is an APB transfer in the first cycle after ``i_presetn``
rises. Nothing relies on RAM contents after either reset.
