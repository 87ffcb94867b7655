Top-level test plan
===================

The top-level testbench drives ``tgr_top`` through its ports only and checks
every output against one transaction-level reference model written from the
interface specification. You run each test from the same build, selected with
``+test=NAME``. The test list is ``dv/tests.list``.

Testbench
---------

The testbench is made of plain SystemVerilog modules and classes:

==================  ==========================================================
Component           Role
==================  ==========================================================
``tb_matrix``       Poisson region hits per crossing, stamped with the chip
                    BCID, released after a uniform drain delay and offered on
                    the column-group port of their address; calibration hits
                    on every CAL crossing
``tb_fast_cmd``     one strobe every 12 cycles with NOP, TRIG, BCR, ECR or CAL;
                    random, periodic, burst and directed triggers
``tb_apb_bfm``      APB4 master with ``write`` and ``read`` tasks
``tb_lane_rx``      serializer model with a stall schedule, descrambler, block
                    decoder, hit-code decoder and PRBS-31 checker
``tb_monitor``      feeds every taken record, strobe, APB transfer and reset to
                    the model in the order the specification resolves them
``tb_model``        crossing state, late rule, close schedule, trigger
                    admission, expected events and register file
``tb_scoreboard``   matches every event in trigger order and compares hits as
                    sets per crossing offset
``tb_checks``       handshake and reset assertions on every port
==================  ==========================================================

The model judges each record in the cycle it is taken, with the crossing state
after every earlier strobe. It resolves stamps through the four tracked epochs,
closes crossings on the close schedule (including the old-schedule strobes
after a BCR that changes LATENCY or WINDOW, and a further BCR among them) and
decides for each trigger
whether it must be served, must be skipped, or may be skipped for lack of
capacity. Capacity cannot be predicted from the ports, so the model bounds it.
A trigger must be served when fewer than 32 earlier possibly served triggers
have not yet reached the lane and their windows, together with its own, span
at most 128 crossings. A trigger may be lost only when at least 32 earlier
possibly skipped triggers are still waiting. Capacity skips and losses are
accepted only in tests that stall the lane.

The model also counts the buffer entries that stored records hold, against
the 16,384 entries of the four groups. A record holds its entry until its
crossing has closed and no possibly served trigger covers it. The
specification gives no time for a list to return, so the count decides the
fate of a record only in buffer_capacity, which fills the buffer while no list
returns. There a record that finds every entry held must be lost.

At the end of every test the triggers stop and the fast commands still queued
are sent. When the model holds an armed calibration trigger, the matrix keeps
running until the strobe on which that trigger fires, so its event is drained
and checked like any other. The matrix then stops, the events drain and the
counters are read over APB and compared with the model's tallies. Each test
prints its progress and ends with the line ``NAME: N passed, M failed``, where
N and M count checks. A test also fails when the watchdog sees no event data
for 40,000 cycles while events are due and the lane is free, or when a
calibration trigger is still armed 40,000 cycles into the drain.

Settings
--------

=====================  =========  ===============================================
Plusarg                Default    Meaning
=====================  =========  ===============================================
``+test=NAME``         smoke      test to run
``+seed=N``            1          stimulus seed (``+verilator+seed+N`` if absent)
``+hits=N``            12         mean region hits per crossing
``+drain=N``           64         largest drain delay in crossings
``+trig_spacing=N``    40         mean crossings between random triggers
``+stall=N``           0          percentage of cycles the lane is stalled
``+crossings=N``       per test   length of the main traffic phase
``+verbose``           off        print every event as it is matched
``+empty_hitmaps=N``   per test   percentage of random records with an empty
                                  hitmap, 0 except in mixed and quad_mixed
=====================  =========  ===============================================

Build the testbench with ``--x-initial unique --x-assign unique`` so that
``+verilator+rand+reset+2`` gives the random initial state that
``random_init`` needs.

Tests
-----

=================  ===========================================================
Test               What it checks
=================  ===========================================================
smoke              A few records, periodic triggers, every register default,
                   every refused write (range, read-only, unmapped, partial
                   strobe), readback frames, a CAL ignored while armed, a TRIG
                   on the strobe where the calibration trigger fires, a BCR.
random             Random LATENCY and WINDOW, 12 hits per crossing, triggers
                   every 20 crossings on average, lane stalled 20 % of the
                   time, BCR, ECR, bursts and CAL at random.
bcid_wrap          Three BCID wraps, BCRs at irregular intervals including two
                   20 crossings apart, triggers in flight across every BCR.
core_reset         Core reset alone in mid-traffic. A strobe (ECR) and
                   records are offered in the first cycle after it and must
                   be taken. Until the next BCR every record is late and every
                   trigger skipped, and STATUS.SYNCED is clear. After the BCR
                   events are exact.
core_reset_bcid    Core reset alone, twice, with a TRIG on the strobe in the
                   first cycle after it and TRIGs on chosen strobes up to 513
                   crossings later, before the BCR. Every header carries the
                   BCID ``(k - L) mod 512`` of the strobe ``k`` after the
                   reset (the first is 1) and the L1ID counted from 0. The
                   second reset loads LATENCY 100 and WINDOW 2 programmed
                   without a BCR.
core_reset_sweep   One record at each offset from -4 to +4 cycles around the
                   assertion and the release of a core reset, with a strobe
                   one cycle before, in or one cycle after the edge, stamped
                   open or stale, and a BCR on the first strobe after the
                   release. LATE_HITS must rise by the model's count after
                   each record (108 cases).
core_reset_random  150 core resets in mid-traffic at LATENCY 24 to 60, both
                   edges drawn at random, often in the strobe cycle or next
                   to it, with records waiting on every port across both
                   edges and triggers in flight. An APB read of a counter or
                   a write completes in the first cycle after each reset, and
                   the other access follows. LATE_HITS is read during long
                   resets and, with LOST_HITS, after every synchronizing BCR
                   once no late record is in flight, and must equal the
                   model's count each time. Seeds 48 to 50.
apb_reset          Register-file reset alone in mid-traffic, an APB read in
                   the first cycle after it. Registers read their defaults,
                   the core keeps its active LATENCY and WINDOW until the next
                   BCR, events stay exact. Four READBACK writes come just
                   before the reset, and of the frames still queued at the
                   reset only the first may arrive.
apb_reset_queue    Six register-file resets with four readback frames
                   queued. Four times the lane is stalled while it offers
                   the first frame, twice with event words waiting and twice
                   with none, and it is released during the reset and after
                   it. Twice the frames wait
                   behind an event 4 to 20 blocks after the previous frame,
                   with the lane stalled on a data block or running. The
                   offered frame must be the first block taken afterwards,
                   unchanged, and no other queued frame may ever be sent.
                   After the second kind of reset with the lane stalled, four
                   READBACK writes are taken and a fifth answers
                   ``o_pslverr``. Events stay exact after every reset, and the
                   frames queued later arrive with the default values.
svc_reset_raw      Five register-file resets with ``i_lane_raw`` high, no
                   trigger and the lane stalled, after 6, 6, 1, 2 and 0
                   READBACK writes, with pulses of 1 to 6 cycles and an APB
                   read in the first cycle after each. The frames written
                   first and second must arrive, unchanged and in order, and
                   no other one.
svc_reset_offset   24 register-file resets on a running lane in normal mode,
                   each 0 to 23 cycles after four READBACK writes. The frame
                   offered in cycle ``R + 1`` or ``R + 2`` must arrive and no
                   other frame from before the reset, and every one of the
                   three cases (offered in ``R + 1``, in ``R + 2``, in
                   neither) must occur.
overlap_stall      Two triggers one crossing apart share three crossings of a
                   WINDOW 4 while the lane is stalled. Both are served and
                   exact after release.
latency_change     LATENCY 16 to 500 and back at BCRs with triggers in flight.
                   Every trigger yields one event, none is lost. The BCR that
                   raises LATENCY comes on the strobe after a TRIG at WINDOW
                   4 (design review R2), whose event must be served and
                   arrive within 40 crossings.
lost_triggers      70 triggers into a stalled lane. Events stay in order, the
                   header lost counts match the L1ID gaps and TRIG_LOST, and
                   the instance recovers.
prbs               PRBS mode entered and left during event traffic. PRBS-31
                   payloads check, STATUS.PRBS follows, the first block after
                   PRBS is a control block and no event is broken.
reset_stalled      Core reset while a header waits behind a stalled lane. The
                   first block after the reset is an idle, decoded with the
                   all-ones scrambler state.
big_event_stall    One event of 600 hits then 60 empty triggers into a stalled
                   lane. Skips are allowed, but nothing is corrupted and
                   nothing hangs.
link_error         Two bits flipped in the first link word of every group
                   under a stored crossing. The event is truncated, the walk
                   ends, UNCORRECTABLE counts and later events are exact.
latency_target     Idle instance, WINDOW 1 to 4. Every header leaves within
                   120 cycles of its trigger strobe. The worst value is
                   printed.
lane_efficiency    Triggers every 20 crossings on average, a backlog built
                   behind a stall. At least 95 % of the blocks taken while
                   event data waits carry event data, and no trigger is
                   skipped for capacity.
hit_loss_12        12 hits per crossing, LATENCY 500, WINDOW 4, triggers every
                   40 crossings, drain 0 to 64. No record lost, no event
                   truncated.
hit_loss_20        As hit_loss_12 at 20 hits per crossing. Under 0.1 % of
                   records lost, and every record missing from an event is
                   counted in LOST_HITS and not in LATE_HITS. Three seeds.
random_init        smoke from random initial state. No truncated event and no
                   error counter above zero.
close_edge         Records taken in the cycle of the strobe that closes their
                   crossing are stored and sent, records taken one cycle later
                   are late.
late_rule          Every crossing covered by one trigger while a third of the
                   records arrive after their crossing has closed.
single_error       One bit flipped in the first link word of group 0 under a
                   stored crossing of 24 records. The event is served with
                   all 24 hits, not truncated, with the corrected flag in its
                   trailer. CORRECTED reads 1 and no later event is flagged.
counters_clear     COUNTER_CLEAR after traffic with late records and skipped
                   triggers returns every counter to 0. Clears issued while
                   late records are counted in almost every cycle leave only
                   the records counted after the clear (see Known limits).
                   Unaligned reads and writes answer ``o_pslverr``, and
                   READBACK and COUNTER_CLEAR read 0 without error. One
                   READBACK of every readable register arrives as a readback
                   frame with the value read over APB. With the lane stalled
                   four READBACK writes are taken and the fifth answers
                   ``o_pslverr``, and the four frames arrive after release.
monitor            LANE_CTRL.MONITOR with MON_PERIOD 32 during traffic and
                   while quiet. Frames start at LOST_HITS, cycle through the
                   counter addresses in order, come 28 to 36 blocks apart,
                   never go down, and while quiet equal the APB reads. Events
                   stay exact, and no frame follows once monitoring is off.
cal_trigger        16 calibration triggers with random CAL_DELAY in the
                   window, random CAL_TAG and WINDOW 1 to 4. A second CAL
                   while armed and a CAL_TAG write after the CAL change
                   nothing. The firing strobe carries NOP, TRIG (TRIG event
                   first, same BCID and window), CAL (ignored) or ECR
                   (calibration event with L1ID 0). Events are compared with
                   the script as well as with the model.
cal_refs           LATENCY 20, WINDOW 4, a CAL with CAL_DELAY 10 and a TRIG on
                   each of the four strobes up to the one where the calibration
                   trigger fires, so that five served triggers cover one
                   crossing. All five events must be served and exact.
ecr_l1id           A script of about 400 strobes with TRIG, ECR and NOP,
                   including ECR right after TRIG, two ECRs in a row and TRIG
                   right after ECR. Every header carries the L1ID counted by
                   the test from the script.
scrub              One copy of LATENCY upset for one cycle, once in a quiet
                   cycle and once in the cycle of a BCR strobe that loads a
                   new LATENCY, then one copy each of the active LATENCY and
                   WINDOW in the same cycle. Every copy is repaired, LATENCY
                   reads the programmed value, SCRUBBED counts each repaired
                   copy once (4 in all), and the events follow the programmed
                   LATENCY.
flist_error        Two bits flipped in the first 128 link words of every group
                   while the list of an untriggered crossing of 200 records
                   waits on the free list and nothing allocates. With traffic
                   resumed STATUS.FLIST_ERR is set and stays set, LEAKED and
                   UNCORRECTABLE count, no event is truncated, and every
                   record missing from an event is counted in LOST_HITS and
                   not in LATE_HITS. COUNTER_CLEAR clears STATUS.FLIST_ERR.
flist_phantom      The list of an untriggered crossing of 200 records waits on
                   every free list as entries 0, 1, 2 and so on. One bit is
                   flipped in link word 9 and two in word 10. Word 11 is read
                   in the cycle the cut at word 10 is found and then
                   discarded. It gets one flipped bit in groups 0 and 1 and
                   two in groups 2 and 3. The fresh entries are then used up
                   at 40 hits per crossing without triggers. CORRECTED and
                   UNCORRECTABLE each read 4, one word per group. LEAKED
                   counts, STATUS.FLIST_ERR is set and no event is truncated.
buffer_full        40 hits per crossing, LATENCY 500, WINDOW 4, triggers every
                   40 crossings on average, for 1,500 crossings, so that every
                   group runs out of entries. LOST_HITS and LATE_HITS are read
                   every crossing. Every record missing from an event is
                   counted in LOST_HITS and not in LATE_HITS, and no event has
                   a hit that was not taken. The load then drops to 4 hits
                   per crossing, and once the full crossings have closed and
                   their events have left, no record is lost or missing.
link_error_data    Pointer bits 0 and 1 flipped in link word 1 of every group
                   under a stored crossing of 40 records, so that the word
                   points at its own entry. The event is served and truncated
                   with two hits of every group, UNCORRECTABLE reads 4, LEAKED
                   32 and TRUNCATED 1, and later events are exact. After a
                   reset, the same two bits are flipped in word 10 of every
                   free list, which then points at entry 8, and the fresh
                   entries are used up at 40 hits per crossing.
                   STATUS.FLIST_ERR is set, UNCORRECTABLE reads 4, LEAKED
                   counts, no event is truncated and no record is lost.
group_empty        As the free-list part of link_error_data for group 0 only.
                   Once group 0 has lost its free list, 400 crossings run at
                   40 hits per crossing and 100 at 8, with a trigger every 15
                   crossings. At most five records (the stream depth and one)
                   may be lost for entries up to the cut and none after it,
                   and a record may be missing from an event only if it was
                   lost at the cut.
ingress_rate       Every port offers a record in every cycle for 200
                   crossings at LATENCY 16 and WINDOW 1, with a trigger every
                   20 crossings. At every strobe at least 44 records per
                   crossing must have been taken since the start. The records
                   taken in each cycle are printed as a histogram.
ingress_fair       The load of ingress_rate. Two handshakes of one port may be
                   at most 4 cycles apart. The records and the longest wait
                   of every port are printed.
buffer_capacity    LATENCY 500, WINDOW 4 and no trigger, so that nothing closes
                   while the buffer fills. Records of the current crossing
                   are offered on every port until 16,384 are stored, with
                   one record in 33 stamped above the current BCID, which is
                   late. LOST_HITS and LATE_HITS must rise by the late
                   records only. The next record and then 99 more must each
                   be lost and counted in LOST_HITS and not in LATE_HITS.
                   Once every crossing of the fill has closed, a second fill
                   must store 16,384 records and lose the next 100 in the
                   same way. Eight triggers then cover the first 32
                   crossings of the second fill, and their events must hold
                   every record stored there.
l1id_wrap          LATENCY 16, WINDOW 1, a trigger every second crossing and
                   no ECR after the start, 65,600 triggers in all, so that
                   the 16-bit L1ID wraps. Every one of these headers must be
                   served with the L1ID counted from the triggers sent. After
                   the wrap, 80 triggers into a stalled lane give skipped
                   headers and lost triggers, and every header's lost count
                   must equal its L1ID gap to the previous header.
lost_saturate      LATENCY 20, WINDOW 1, a trigger on every strobe for 628
                   crossings, the first 428 into a stalled lane. The first
                   header after more than 255 lost triggers must carry 255,
                   the next header the number lost since, and every header
                   its L1ID gap to the previous one, saturated at 255. The
                   lane cannot carry an event per crossing, so later headers
                   must carry counts from 1 to 254.
steer_most_free    group_empty with ``+steer_check``, which turns on the
                   steering assertion ``a_steer_most_free``: every cycle that
                   pushes records into the group streams must follow the
                   steering rule of ``microarchitecture.rst`` (tgr_ingress).
hit_empty_hitmap   LATENCY 16, WINDOW 1 and a TRIG on every strobe. Records
                   with hitmap 0x00 are offered in one crossing and the
                   strobes go on until the event of that crossing has
                   arrived: one record alone with SEND clear and set (17
                   and 25 code bits), one beside hitmap 0x1F with SEND
                   clear and beside 0x05 with SEND set (64 bits each),
                   four alone (68 bits), and one empty and one ordinary
                   record on each of the eight ports with SEND clear and
                   set. The event must carry every record once, the empty
                   ones with no ToT, and the trailer must count them. It
                   must fill exactly the data blocks that the code lengths
                   of the specification need, and no other event may carry
                   a hit.
mixed              Every feature of the tests above drawn at random within one
                   run of 20,000 crossings, with core and register-file resets
                   in traffic and link errors written into the link RAM (see
                   Mixed random test).
=================  ===========================================================

The hit-loss tests run 20,000 crossings by default. For the full figure of the
requirements you pass ``+crossings=200000`` and three seeds, for example
``+test=hit_loss_12 +crossings=200000 +verilator+seed+31``.

Operating point
---------------

The lane efficiency and trigger latency targets are stated for the operating
point of the chip: one trigger per 20 crossings on average, 12 hits per
crossing, LATENCY 500 and WINDOW 4. lane_efficiency and latency_target measure
them under lighter conditions (LATENCY 100 without service frames, and LATENCY
16), and the following tests measure them at the operating point.

==================  ==========================================================
Test                What it checks
==================  ==========================================================
lane_efficiency_op  12 hits per crossing (Poisson, drain 0 to 64 crossings),
                    LATENCY 500, WINDOW 4, LANE_CTRL.MONITOR set with
                    MON_PERIOD 32, and a READBACK write of a random readable
                    register every 10 crossings on average. Triggers start
                    520 crossings after the BCR, once the buffer holds a full
                    latency of hits, and then come every 20 crossings on
                    average for 50,000 crossings. The lane is never stalled.
                    At least 95 % of the blocks taken while event data waits
                    carry event data, no trigger is skipped or lost, and
                    SKIPPED and TRIG_LOST read 0. Three seeds.
latency_target_500  As latency_target at LATENCY 500. Each WINDOW from 1 to 4
                    is activated by a BCR, and 520 crossings later five
                    triggers are sent 20 crossings apart on the otherwise idle
                    instance. Every header leaves within 120 cycles of its
                    trigger strobe, and the worst value of each WINDOW is
                    printed.
==================  ==========================================================

A block is taken *while event data waits* when the lane receiver is inside an
event (after its header and before its trailer), or when the window of a
trigger whose event has not yet arrived closed at least 120 cycles earlier
(``WAIT_AFTER_CLOSE`` in ``dv/tb/tb_pkg.sv``). The efficiency is the fraction
of those blocks that are headers, data blocks or trailers, so idles and
service frames count against it. lane_efficiency and lane_efficiency_op use
the same definition. The header latency is counted from the cycle that
samples the trigger's strobe to the cycle in which the lane takes its header
block, and only served events are counted.

The lane_efficiency_op test also prints the largest number of triggers whose
event had not arrived, as a margin against the 32 triggers that the instance
holds in flight. A READBACK write that finds the frame queue full answers
``o_pslverr`` and is counted as refused.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured on release 2.0 by ``make test``. The
efficiency figures come from the tests lane_efficiency_op,
lane_efficiency_op_seed2 and lane_efficiency_op_seed3.

====  ==========  ==============  =======  ====  ======
Seed  Efficiency  Blocks counted  Skipped  Lost  Result
====  ==========  ==============  =======  ====  ======
28    96.58 %     85,567          0        0     pass
29    96.63 %     87,760          0        0     pass
30    96.54 %     84,247          0        0     pass
====  ==========  ==============  =======  ====  ======

"Blocks counted" are the blocks taken while event data waits. At most 18
triggers were waiting on any of the three seeds.

The header latency figures come from latency_target (LATENCY 16) and
latency_target_500 (LATENCY 500), in cycles. The requirement is 120 cycles.

=======  ========  ========  ========  ========  ======
LATENCY  WINDOW 1  WINDOW 2  WINDOW 3  WINDOW 4  Result
=======  ========  ========  ========  ========  ======
16       21        33        45        57        pass
500      21        33        45        57        pass
=======  ========  ========  ========  ========  ======

The worst latency over all settings is 57 cycles, at WINDOW 4 for both
LATENCY values. Each WINDOW adds one crossing (12 cycles), because the
window's newest crossing closes ``W - 1`` strobes after the trigger.

Requests that meet
------------------

The interface specification lists the requests that meet on one resource and
gives the outcome of each (Where requests meet). The tests below produce the
meetings and register edges that the tests above leave out. meet_record_pair,
meet_config_bcr, meet_bcr_schedule, meet_bcr_nested and cal_outside_window
place their triggers on chosen strobes and compare the header tag, window,
skipped flag and BCID of every event with a script written from the
specification, besides the model's checks.

===================  ========================================================
Test                 What it checks
===================  ========================================================
meet_record_pair     Two records of the current crossing offered together on
                     two ports, with no other record offered, on 16 strobes
                     in a row over every pair of ports. Both must be taken in
                     one cycle, which the specification does not require but
                     the meeting needs, and the eight triggers that cover
                     these crossings must carry both.
meet_config_bcr      LATENCY, then WINDOW, written so that the APB access
                     phase is sampled with a BCR strobe, three times in all.
                     The BCR keeps the values programmed before the write, the
                     next BCR activates the written one and keeps the old close
                     age on its own strobe, and triggers on both sides of the
                     close boundary are served or skipped as the script says.
                     A WINDOW written in the cycle of a BCR and followed by a
                     core reset sets the window of the skipped headers before
                     the next BCR.
meet_bcr_schedule    A second BCR on the strobe after a BCR that changes the
                     close age, in three sequences: LATENCY 20, 60, 100 with
                     WINDOW 4, 1, 1, then LATENCY 100, 60, 20 and 20, 60, 100
                     at WINDOW 4. After the strobes where the close boundary
                     moves, a record of the oldest open crossing and one of
                     the crossing just older are offered. The model must
                     store the first and drop the second as late, and
                     LATE_HITS must rise by the model's count in each
                     sequence. Triggers on both sides of the first window that
                     stays open are compared with the script.
meet_bcr_nested      Two BCRs one and two strobes apart, from LATENCY 30 and
                     WINDOW 4 through (L1, W1) to (L2, W2), for the values
                     (22, 1, 29, 1), (20, 2, 28, 1), (18, 1, 30, 4),
                     (25, 3, 16, 1), (22, 1, 22, 1), (40, 4, 20, 2) and
                     (16, 1, 40, 4). Every second BCR falls in the old
                     schedule of the first, and eight of them follow WINDOW 1.
                     The test computes the oldest open age of each strobe
                     from the close rule of the specification. From the
                     second BCR until two strobes after the close boundary
                     has settled, a record of that age and one just older
                     are offered on every strobe, together with one of age
                     32 once that crossing is closed. The model must store
                     and drop them as computed. Every strobe of the walk
                     that carries no BCR carries a TRIG, whose event is
                     compared with the script, and LATE_HITS and LOST_HITS
                     must rise by the model's count in each of the 14 walks.
meet_readback_reset  Four READBACK writes during a core reset with the lane
                     free, in its second cycle, its last cycle and between.
                     Every write is accepted and all four frames arrive after
                     the reset, in order and with the values of their write
                     cycles (STATUS reads 0). Two more frames are queued
                     behind a stalled lane and two written during a second
                     reset. The last three must arrive, and the first may be
                     lost with the block the lane held.
cal_outside_window   CAL_DELAY 1 (alone and with a TRIG on the firing
                     strobe), LATENCY - 1, LATENCY + WINDOW and 511 (with a
                     CAL ignored on the way and a TRIG on the firing strobe),
                     so that the window misses the CAL crossing. CAL_DELAY 0
                     and 512 are refused and the next CAL uses the delay kept.
                     A BCR raising LATENCY before the firing strobe closes the
                     window, and the calibration trigger is skipped. A core
                     reset drops an armed calibration trigger, one that fires
                     before synchronization is skipped, and one armed before
                     the synchronizing BCR is skipped with the header BCID
                     ``(bcid - L) mod 512``.
monitor_queue_full   LANE_CTRL.MONITOR with MON_PERIOD 32 for 17 periods in
                     PRBS mode, where the lane sends no service frame. No
                     frame is sent and a READBACK is refused. After PRBS mode
                     the four frames queued first arrive as LOST_HITS to
                     SKIPPED. The next one must name the counter of its own
                     period, known to within two periods from the blocks
                     taken, and not EVENTS, which a held frame would name.
                     The frames after it follow in order.
counter_saturate     Every counter preloaded through ``TGR_COUNTER`` at
                     2^32 - 1 or 1 to 256 below it, with the model's tallies
                     set to the same values, then driven past it by late
                     records, skipped, lost and served triggers, two upsets of
                     a LATENCY copy, and the link faults of link_error_data
                     with one bit flipped in word 0 of groups 0 and 1. Every
                     counter must read 2^32 - 1, a readback frame of
                     LATE_HITS carries it, and COUNTER_CLEAR returns every
                     counter to 0.
===================  ========================================================

The table below takes the rows of Where requests meet in turn. Every row has
a top-level test that produces the meeting. For one row the outcome is
bounded rather than exact, because the ports cannot show the cycle of a
count.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Requests
     - Top-level tests
     - How the meeting is produced and checked
   * - TRIG on the strobe where a calibration trigger fires
     - cal_trigger, cal_outside_window, smoke
     - cal_trigger sends the TRIG on the firing strobe in four of its 16
       rounds and cal_outside_window at CAL_DELAY 1 and 511. The TRIG event
       must come first, with the BCID and window of the calibration event.
   * - APB write of LATENCY or WINDOW in the cycle of a BCR strobe
     - meet_config_bcr
     - The testbench confirms at the ports that each write completes in the
       cycle of the BCR strobe. The headers after that BCR must carry the
       old values and those after the next BCR the new ones.
   * - Record taken in the cycle its crossing closes
     - close_edge
     - In 16 rounds a record taken in the cycle of the closing strobe must
       appear in the event of the trigger on that strobe.
   * - Record taken in the cycle after the closing strobe
     - close_edge, late_rule
     - close_edge takes one such record a round and expects 16 late records.
       The cover point table also counts the meeting in late_rule.
   * - Two records of one crossing on different ports in one cycle
     - meet_record_pair, ingress_rate, ingress_fair
     - meet_record_pair confirms at the ports that each of its 16 pairs is
       taken in one cycle, and both records must appear in the event. In
       ingress_rate and ingress_fair every port offers a record in every
       cycle and all ports are refilled at every strobe with records of
       that crossing, but the cycles in which two records of one crossing
       are taken are not counted there.
   * - Trigger on the strobe that closes a crossing of its window
     - close_edge, every test with triggers
     - Once the close schedule is steady, the oldest crossing of a window
       closes on the strobe of its trigger, so every such trigger is served
       only if the crossing counts as open. close_edge also takes a record of
       that crossing in the same cycle.
   * - COUNTER_CLEAR and an increment in one cycle
     - counters_clear
     - Eight clears while late records are counted in almost every cycle.
       Each reading after a clear is bounded, not exact (see Known limits).
   * - READBACK write while the core is in reset
     - meet_readback_reset
     - Every write must be accepted and every frame written during a reset
       must arrive after it.
   * - CAL while a calibration trigger is armed, including on the strobe where
       it fires
     - cal_trigger, cal_outside_window, smoke
     - cal_trigger sends a second CAL while armed in every round and a CAL
       on the firing strobe in four. A CAL that armed would give an event
       with no trigger.
   * - BCR during the old-schedule strobes of an earlier BCR
     - meet_bcr_schedule, meet_bcr_nested, mixed
     - meet_bcr_schedule runs the three sequences above. meet_bcr_nested
       changes LATENCY and WINDOW at both BCRs in 14 walks, and requires all
       14 second BCRs inside the old schedule and the 8 of them after
       WINDOW 1, counted both from the specification and by the model.
       mixed draws BCRs 0 to 4 crossings apart at random, and its regression
       counts those inside an old schedule.
   * - BCR while already synchronized
     - bcid_wrap, meet_bcr_schedule
     - bcid_wrap sends four BCRs into traffic at LATENCY 100 with triggers
       every 8 crossings and records up to 32 crossings late. Triggers whose
       window reaches back past a BCR must be served and records stamped
       before it stored, which a resynchronization would skip and drop.

Checks on every test
--------------------

The following checks run in every test:

* each event matches its trigger in order: tag, L1ID, BCID, window, skipped
  flag, lost count and trailer tag;
* each served event holds exactly the stored records of its window, each once,
  with the right offset, address, hitmap and ToT of hit pixels;
* each skipped event has no hits and no data blocks;
* the hit stream decodes to exactly the trailer count, fills the right number
  of data blocks and is padded with zeros;
* blocks are taken at most every six cycles, held while stalled, and taken
  every six cycles while the lane is ready;
* every block has a valid sync header and a known block type, and reserved
  payload bits are zero;
* ``o_cg_ready`` and ``o_lane_valid`` are low during core reset, ``o_pready``
  is low during register-file reset, and APB transfers finish without wait
  states;
* every APB response and read value the model can predict matches;
* every counter value in a monitor frame or a readback frame is no larger than
  the model's tallies allow when the frame arrives;
* the counters agree with the model's tallies at the end.

Mixed random test
-----------------

The ``mixed`` test runs every kind of stimulus of the directed tests together.
The run is a series of episodes of 1 to 40 crossings. After each episode the
test ends the long stalls, PRBS periods and monitor periods whose drawn length
has passed, performs any reset that is due, and draws one action:

=====================  ======  ================================================
Action                 Weight  What is drawn
=====================  ======  ================================================
Hit rate               4 %     Poisson mean of 4 to 20 hits per crossing, drain
                               delay of 0 to 64 crossings
Triggers               7 %     mean spacing of 4 to 60 crossings between random
                               triggers, or a burst of 2 to 40
Lane                   6 %     back-pressure on 0 to 40 % of the cycles, or a
                               stall of 20 to 300 crossings
LATENCY, WINDOW        6 %     new values of one or both, one write in five out
                               of range
BCR                    7 %     one BCR, a third of the time followed by one to
                               three more inside the open window, a quarter of
                               those 0 to 4 crossings apart
ECR                    4 %     one ECR
CAL                    4 %     CAL_DELAY mostly between LATENCY and LATENCY +
                               WINDOW - 1, random CAL_TAG, a quarter of the
                               time a second CAL while armed
Single-bit link error  4 %     one bit of one link word
Double-bit link error  14 %    two bits of one link word, drawn only between the
                               two core resets of a pair
READBACK               5 %     1 to 6 writes, one in five of a write-only or
                               arbitrary address
Monitor                2 %     LANE_CTRL.MONITOR on with MON_PERIOD 32 to 300
                               for 50 to 2,000 crossings, or off
PRBS                   2 %     LANE_CTRL.PRBS on for 5 to 150 crossings
COUNTER_CLEAR          0.5 %   one clear
APB read               10 %    a readable register, one read in twenty at an
                               arbitrary address
=====================  ======  ================================================

The remaining episodes draw nothing. Every draw comes from ``$urandom``
seeded with the test seed, so a seed repeats its run exactly. LATENCY values
are drawn between 16 and 64 half of the time, between 65 and 200 three times
in ten and between 201 and 500 otherwise.

About 2 % of the records that the matrix draws in ``mixed`` have an empty
hitmap, as do those of ``quad_mixed``. The share is set with
``+empty_hitmaps=N`` and is 0 in every other test. The matrix decides it
with a generator of its own, seeded like that of the fine time, and only
while the share is above 0. The other tests therefore offer exactly the
records they offered before, and a ``mixed`` seed draws its actions as it
would without the empty hitmaps. Both tests print the records drawn with an
empty hitmap and the hits received with one, and fail when none is received.

Four core resets are planned in two pairs. The first pair starts between 10 %
and 35 % of the run, the second between 55 % and 80 %, and the two resets of a
pair are 800 to 1,500 crossings apart. Each core reset lasts 1 to 5 crossings.
The strobe in the first cycle after it carries an ECR, and a record waits on
one port, so both must be taken in that cycle. A BCR follows 0 to 100
crossings later. One register-file reset of 1 to 10 cycles falls between 10 %
and 90 % of the run, and an APB read of LATENCY starts in the first cycle
after it and must return 500. PRBS mode is left before a core reset.

Link errors are written through ``TGR_LINK_WORD`` at a falling edge, so that
no link write of the design races them. A word is flipped at most once between
two core resets, because three flipped bits could be miscorrected. While the
groups still hand out fresh entries after a core reset, three flips in four go
to an entry somewhat below the number of records stored per group, which
holds the list of an open crossing that a trigger may walk. The other flips go
to any entry. Double-bit errors are drawn only between the two resets of a
pair, because a cut free list stays short until the next core reset rebuilds
the lists.

Besides the checks on every test, the mixed test checks that every counter
read over APB is no larger than the tallies allow, that monitor values never
decrease between clears, that STATUS.PRBS follows LANE_CTRL.PRBS within 400
crossings and that no PRBS block follows once it reads 0. At the end the
triggers stop, the lane is released, the events drain and the counters are
compared with the model's tallies since the last COUNTER_CLEAR or
register-file reset. The test prints what it drew and which error outcomes it
saw (corrected and truncated events, records missing for entries, STATUS.FLIST_ERR
and LEAKED read set) in its ``drawn:`` and ``seen:`` lines.

Loose checks of the mixed test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves some outcomes free, and the mixed test checks only
what it fixes.

From a double-bit link error to the next core reset, which records an event
loses depends on where the word sits in the lists, which the ports do not
show. In that interval a truncated event must hold no record outside the
stored records of its window, and an event that is not truncated may miss
records. The records missed must add up to no more than LOST_HITS minus
LATE_HITS. LEAKED and STATUS.FLIST_ERR are not predicted. When no double-bit
error was live since the last clear, UNCORRECTABLE and LEAKED must read 0 and
STATUS.FLIST_ERR must be clear.

UNCORRECTABLE counts reads of broken link words, and one read can truncate
every event whose window covers the crossing of the word, so UNCORRECTABLE
is not compared with TRUNCATED. A truncated event needs a broken word in a
crossing of its window, and events whose windows share no crossing need
different words. UNCORRECTABLE must therefore be at least the largest number
of truncated events received since the last clear whose windows share no
crossing. Only events whose windows no trigger struck by the clear covers
take part, because a walk of such a trigger may have read the word before
the clear. The mixed test does not know where a flipped word sits, so it
gives UNCORRECTABLE no upper bound.

The directed tests that break one word in each list of one crossing note
these words (link_error_data, counter_saturate, fine_truncated and
fine_truncated_readable). A noted word is counted at least once when a
served event struck after the clear reaches it, and at most once by each
served event whose window covers its crossing. UNCORRECTABLE must then lie
between the number of noted words reached that way and the number of pairs
of a noted word and a served event that covers it. An event received up to
36 cycles before the clear still counts toward the upper end.

GATED_HITS follows the table of gated hits of events in flight in the
specification, where cycle ``C`` is the access phase of the last
COUNTER_CLEAR or the last cycle of the last register-file reset. An event
received after ``C`` whose trigger strobe fell in ``C`` or later must be
counted exactly. An event received after ``C`` with its strobe before ``C``,
an event still in flight and an event cut by a core reset after ``C`` may
count none to all of its gated hits. An event received by ``C`` counts none,
because its trailer was offered by then. The model does not know the
readable part of a truncated list, nor which records were dropped for
entries while a double-bit error is live, so these events may also count
none to all of the gated hits of their window. fine_truncated and
fine_truncated_readable check their truncated events exactly. At the end of
every test GATED_HITS must lie in this range. Every APB read of GATED_HITS
in the mixed test and the read after the register-file reset in
fine_apb_reset must lie in it as well, with the exact part taken from the
events received before the read began. A readback frame of GATED_HITS is
held to the upper end.

A corrected word is not rewritten, so it is counted again on every read by a
walk or by the free-list prefetch. While a single-bit error is live, the
corrected flag may be set in any trailer, but the event's hits must still be
exact. CORRECTED must be at least the number of events flagged corrected since
the last clear, and 0 when no single-bit error was live since then.

The specification gives no latency between a record or an event at a port and
its count. After a COUNTER_CLEAR or a register-file reset in traffic, LATE_HITS
may therefore exceed the tally by the late records taken from 36 cycles before
the clear, and LOST_HITS may differ from LATE_HITS by as much. EVENTS, SKIPPED,
TRIG_LOST and TRUNCATED may exceed the tally by what the events received in
those 36 cycles carry, and together with CORRECTED they may fall short of it
by the number of triggers pending at the clear plus two. Triggers lost after
the last event show no gap in any header, so TRIG_LOST may count them. A
skipped event can be counted well before the lane sends it, so while triggers
that may have been lost are still pending at the end of a test, the drain
waits until the lane has sent no event for 40 crossings. Every drain then
waits 36 cycles more, so that the counts of the last records taken land
before the counters are read.

The cycle in which a monitor frame takes its value is not visible at the
ports, so a counter in a monitor frame or in an APB read is only bounded from
above, and the five monitor frames after a clear are not checked, because
they can hold values from before it.

A core reset loses the block the lane had taken, which can be a service
frame, so the frame at the head of the queue at a core reset may be missing.
A register-file reset empties the service queue, and only the frames that the
lane had already taken are still sent. In the first cycle ``R`` of the reset
the model marks every queued frame as old. The lane receiver reports the
block offered in cycles ``R + 1`` and ``R + 2``. In normal mode the service
frame offered there, if any, must arrive unchanged, ahead of every frame
queued after the reset, and no other old frame may arrive. In raw mode at
most two old frames may arrive, and none when no block is offered in cycle
``R + 1``. A frame taken on the lane in cycle ``R`` is not counted. The old
frames that arrive, readback or monitor frames, must be the oldest of the
queue in order, and once a frame queued after the reset has arrived no old
frame may follow. The model does not know where the monitor frames stood
among the readback frames, so the order between the two kinds is not
checked. A core reset marks the frames the lane can hold (one, or two in raw
mode) as possibly lost.

Every other readback frame must arrive in order. When an arriving frame
equals both a possibly missing frame and the next frame due, the two cannot
be told apart, and the due frame may then be missing as well. A READBACK
write may be refused while four or more frames queued since the last
register-file reset have not arrived, because the ports do not show whether
the lane has already taken one of them. It may also be refused while
monitoring is on and for 192 blocks after it is turned off, because monitor
frames can fill the queue, but not after a register-file reset until
monitoring is turned on again.

Running the regression
~~~~~~~~~~~~~~~~~~~~~~

You run the mixed test on seeds 1 to N with ``make regress SEEDS=N``
(default 10). The target calls ``dv/run_tests.py --seeds N mixed``, which
builds ``tb_top`` once and runs the ``mixed`` entry of ``dv/tests.list`` with
each seed, three at a time (``REGRESS_JOBS``). It prints one line per seed and
ends with ``N passed, N failed``. A seed that the test list marks ``known``
for the same test is reported as known. The logs are named
``build/test/logs/mixed_sweep_seedN.log``. To repeat a seed, you run the
binary with ``+test=mixed +crossings=20000 +verilator+seed+N``.

One seed of 20,000 crossings took 15 to 35 s on an idle machine before
release 1.0. The test
list runs 14 seeds in ``make test``: 28, 29 and 30, and the eleven seeds that
first failed on the close-reference check described below.

Results of the mixed test
~~~~~~~~~~~~~~~~~~~~~~~~~

=============================================  =========  ====================  ===================================
Seeds                                          Crossings  Result                Measured by
=============================================  =========  ====================  ===================================
1 to 100, first RTL, before release 1.0        20,000     89 passed, 11 failed  ``make regress SEEDS=100``
1 to 100, check widened, before release 1.0    20,000     100 passed            ``make regress SEEDS=100``
101 to 400, check widened, before release 1.0  20,000     299 passed, 1 failed  ``make regress FIRST_SEED=101
                                                                                SEEDS=300``
1 to 60, before release 1.0                    20,000     60 passed             ``make regress SEEDS=60``
401 to 500, release 1.0                        20,000     100 passed            ``make regress FIRST_SEED=401
                                                                                SEEDS=100``
1 to 100, release 2.0                          20,000     100 passed            ``make regress SEEDS=100``
28 to 30 and the eleven, release 2.0           20,000     all passed            ``make test``
=============================================  =========  ====================  ===================================

The sweeps of seeds 1 to 400 ran before the descriptor skid buffer was
added to ``tgr_trig``. In the sweep of seeds 101 to 400, seed 185 failed on
a fault of the scoreboard. Triggers 2109 and 2111 carried the same tag and
L1ID, because an ECR came between them, and every trigger from 2082 on could
be lost. The design lost 2082 to 2110 and served 2111, and the scoreboard
matched the header to the first trigger with that tag and L1ID. Of several
such triggers it now takes the one that the header's lost count names, and
seed 185 passes.

In the first sweep, seeds 52, 54, 61, 68, 73, 74, 80, 85, 88, 94 and 99
stopped on the assertion ``a_close_refs_range`` of ``tgr_expire`` in the
strobe where five served triggers first cover one crossing (WINDOW 4, TRIG on
four strobes in a row and a calibration trigger on the last). The interface
allows five references, and the expire stores and releases them correctly,
so the check was too tight. It now allows one more reference than WINDOW.
``cal_refs`` repeats that stimulus on its own. The eleven seeds and
``cal_refs`` are kept in the test list as passing tests. The second sweep ran
the 100 seeds with the arguments that ``make regress`` gives them, on the
``tb_top`` build of ``make test`` from the RTL before the descriptor skid
buffer of ``tgr_trig`` was added, and judged each log by the rule of
``dv/run_tests.py``.

The 89 passing seeds drew and saw the following, summed from their ``drawn:``
and ``seen:`` lines.

============================================  ==========
Outcome                                       Count
============================================  ==========
Single-bit link errors written                3,371
Double-bit link errors written                1,421
Events with the corrected flag                112
Truncated events                              48
STATUS.FLIST_ERR read set                     51
LEAKED read above 0                           42
Records missing for lack of entries           0
BCRs inside the open window                   3,992
BCRs inside the old schedule of another BCR   44
PRBS periods                                  1,614
Triggers skipped for capacity                 16,207
Triggers lost                                 14,041
Readback frames                               11,128
Monitor frames                                8,909
Counter values bounded                        12,779
============================================  ==========

Cover points
------------

=====================================================  ======================
Cover point                                            Tests
=====================================================  ======================
Record taken in the closing strobe's cycle             close_edge
Record taken in the cycle after the closing strobe     close_edge, late_rule
Record late by its stamp (unresolved or unsynced)      core_reset
Late record taken in the cycle before a core reset     core_reset_sweep,
                                                       core_reset_random
Trigger skipped before synchronization                 core_reset
Trigger skipped because its window is closed           latency_change
Trigger skipped for capacity                           lost_triggers,
                                                       big_event_stall
Trigger lost with the skip queue full                  lost_triggers
Close schedule kept for the old values after a BCR     latency_change
Served trigger open across a BCR raising LATENCY       latency_change
Two BCRs 20 crossings apart                            bcid_wrap
Stamp resolved in an older epoch                       bcid_wrap, random
Calibration trigger and TRIG on one strobe             smoke, cal_trigger
CAL while a calibration trigger is armed               smoke, cal_trigger
Readback frame                                         smoke, counters_clear
Every group out of entries                             buffer_full
Single-bit link error corrected in a walk              single_error
Uncorrectable link error in a walk                     link_error
Uncorrectable link error in a free list                flist_error,
                                                       flist_phantom
Link read discarded behind a free-list cut             listpath_flist_phantom
COUNTER_CLEAR while counters increment                 counters_clear
READBACK refused with four frames queued               counters_clear
Readback frame of every readable register              counters_clear
Readback frame dropped at a register-file reset        apb_reset_queue,
                                                       apb_reset
Held frame sent after a register-file reset            apb_reset_queue,
                                                       svc_reset_offset
Two frames held on a raw lane at a reset               svc_reset_raw
Monitor frames cycling through the counters            monitor
CAL on the strobe where the calibration trigger fires  cal_trigger
ECR on the strobe where the calibration trigger fires  cal_trigger
ECR directly before and after a TRIG                   ecr_l1id
Configuration copy repaired, also on a BCR strobe      scrub
PRBS mode entered and left                             prbs
First block after a core reset                         every test
Event sent with the fine time                          hit_loss_12_fine,
                                                       fine_packer
Hit with fine time 0 or 255 sent                       hit_loss_12_fine,
                                                       fine_draw
Event built with the gate                              lane_efficiency_gate,
                                                       fine_gate_edges
Hit on an edge of the gate                             fine_gate_edges
Event with every hit gated                             fine_gate_empty
Gate reaching past the window                          fine_gate_empty,
                                                       fine_gate_full
Skipped event with fine-time flags                     fine_bcr_change
Settings changed at a BCR with triggers in flight      fine_bcr_change, mixed
=====================================================  ======================

Requirements and their tests
----------------------------

The table below takes every feature, target and corner case of the
requirements in turn and names the top-level tests of ``dv/tests.list`` that
drive it, with what they check. The checks that run in every test are named
only where they are the ones that catch a fault of that feature. The last
column says what the ports cannot show or what no top-level test drives, which
unit, list-path or primitive test checks it instead, and what a top-level test
would need.

.. list-table::
   :header-rows: 1
   :widths: 20 16 36 28

   * - Requirement
     - Top-level tests
     - What the tests check
     - Not shown at the top level
   * - Ingress takes up to four records a cycle from the eight ports, four
       times the mean load of 12 hits per crossing
     - ingress_rate, buffer_full, flist_phantom, counters_clear, hit_loss_20
     - ingress_rate offers a record on every port in every cycle for 200
       crossings at LATENCY 16, where the buffer holds under 1,000 records,
       and counts the handshakes. At every strobe at least 44 records per
       crossing must have been taken since the start, the rate that
       ``interface.rst`` states (Column-group rate). buffer_full and
       flist_phantom offer 40 hits per crossing and counters_clear 36, and
       every stored record must appear in its events.
     - Only loads of all eight ports are run. Four to seven ports offering,
       and groups short of entries, are not run at the top level. The unit
       test ingress checks four stream items a cycle while groups have room
       and at most four grants a cycle.
   * - Ingress arbitrates fairly between the ports and holds records in skid
       buffers
     - ingress_fair, buffer_full, flist_phantom, counters_clear, random
     - ingress_fair runs the load of ingress_rate and requires every port to
       complete a handshake at least once every 4 cycles, the bound of
       ``interface.rst``. The bound follows from the round robin, which
       serves a port again after seven records of the other ports, and from
       the groups, which take one item a cycle and one close marker a
       crossing, so any 4 cycles hold at least 12 grants. At 36 to 40 hits
       per crossing the eight ports compete for the four grants. The testbench holds every record until it is taken, and the
       model judges it by its handshake cycle, so a record that waits in a
       skid buffer while its crossing closes must still appear in its events.
       random runs LATENCY down to 16 (S3).
     - Fairness is checked only with all eight ports offering and every group
       holding entries. prim checks the grants of ``tgr_rr_multi`` against a
       reference and for fairness, and each of its four picks against the
       request in that place from the pointer. ingress checks that a stalled
       stream head stays stable.
   * - Ingress drops and counts late records
     - close_edge, late_rule, core_reset, counters_clear
     - close_edge takes a record in the cycle after the closing strobe in
       each of 16 rounds and expects exactly 16 late records. late_rule
       releases many records after their crossing has closed. core_reset
       sends records while the instance is unsynchronized. No late record may
       appear in an event, and LATE_HITS and LOST_HITS are compared with the
       model at the end of every test.
     - None.
   * - Ingress steers each record to the group with the most free space
     - steer_most_free, group_empty
     - The assertion ``a_steer_most_free`` in ``dv/tb/tb_checks.sv`` runs
       with ``+steer_check``. It reads the pushes into the four group
       streams, the free count of each group and the records and items
       queued in its stream through ``dv/tb/tb_paths.svh``, and judges every
       cycle with a push against the steering rule of
       ``microarchitecture.rst`` (tgr_ingress): the groups chosen are
       distinct and are the best-ranked able groups by free space (free
       count less queued records), where a group is able when it has free
       space and its stream, with the records already steered to it and
       room for one close marker, is not full. steer_most_free runs
       group_empty with the assertion, so that one group holds a few
       entries while the others hold thousands. Before release 1.0, on seed
       36 (its entry in ``make test``), it judged 9,937 choices, 2,972 of
       which left out an able group by its rank and 688 skipped a full
       stream, with no failure.
     - The documents fix neither the cycle of the ranking, nor that of the
       stream state, nor the order of equal groups, so the assertion accepts
       any lag from 1 to 3 cycles for each, a record entering a stream in
       that cycle counted or not, and ties either way. With both lags held
       at 1, or without the room kept for a close marker, the design fails
       it on seed 36.
       The arbiter's side of the rule (no more grants than able groups)
       cannot be seen at the ports; group_empty checks that no record is
       lost while a group has room. The assertion is on only in
       steer_most_free. Before release 1.0, in runs outside the test list
       with ``+steer_check`` added, smoke, random, buffer_full,
       flist_phantom, counters_clear, hit_loss_20 (20,000 crossings),
       group_empty (seeds 1 and 33) and mixed (seeds 28, 29, 30 and 52)
       passed as well.
       The netlist build leaves it out.
   * - Alloc runs four groups of 4,096 entries, each with its own free list
     - buffer_capacity, buffer_full, hit_loss_12, hit_loss_20
     - buffer_capacity stores untriggered records at LATENCY 500 with late
       records among them. The model predicts that exactly 16,384 are stored,
       that the late records hold no entry and that every further record is
       lost. The records taken at the ports less LOST_HITS must equal the
       records the model stores, and LOST_HITS and LATE_HITS must rise by
       what the model loses. Once the crossings of the fill have closed, a
       second fill must again store exactly 16,384, and the events of eight
       triggers over its first 32 crossings must hold every record stored
       there. buffer_full runs every group out of entries at 40 hits per
       crossing with triggers. Every record missing from an event must be
       counted in LOST_HITS and not in LATE_HITS, and once the load drops to
       4 hits per crossing no record may be lost. hit_loss_12 and hit_loss_20
       hold 500 crossings of hits without a loss.
     - The ports show only the sum over the groups, not the 4,096 entries of
       each. The time a list takes to return is not specified, so the second
       fill of buffer_capacity starts 40 crossings after the model has
       returned the last list of the first. Which record is dropped when the
       buffer fills is not predicted, because records can wait in the group
       streams, so buffer_capacity triggers no window near the end of a
       fill.
   * - A group allocates one entry a cycle and takes back a whole list with
       one link write
     - hit_loss_12 (three seeds), lane_efficiency_op (three seeds)
     - hit_loss_12 takes about 2.4 million records into 16,384 entries over
       200,000 crossings, so it loses records unless every untriggered list
       comes back.
     - Neither the rate nor the single link write is visible at the ports.
       listpath_appends measures the rate, alloc checks every splice against
       its link write, and ``make formal`` proves conservation to a bounded
       depth. alloc_stream offers a record to every group in every cycle for
       2,500 cycles, taken from a free list of 2,048 entries with no walk
       reads, and fails on any cycle in which a record is not taken or is
       dropped. Short lists are spliced to the tail during the last 1,000
       of these cycles. alloc answers each link read two cycles after its grant and
       fails on a read of the list tail, on more than two reads in flight and
       on an ``o_pf_expect`` that differs from its model. Its bucket model
       answers a follow from the latest prefetch read, granted one or two
       cycles before, and the test fails on a follow without such a read and
       on a read of the head while a prefetch read is in flight. alloc also
       prints the allocations a cycle while walk link reads take the port in
       0, 50 and 100 % of cycles with alternating priority. No limit is set.
       Before release 1.0, seeds 1 to 8 gave 1.00, 0.75 to 0.78 and 0.50
       (``python3 dv/run_tests.py --seeds 8 alloc``, which is not a make
       target).
   * - Bucket keeps a 512-crossing directory of four sublists per crossing
       (head, tail, count)
     - hit_loss_12, lane_efficiency_op, latency_target_500, latency_change
     - At LATENCY 500 and WINDOW 4 the open crossings take 504 of the 512
       directory slots, and every slot is reused each 512 crossings. Every
       served event must hold exactly the stored records of its window.
     - Head, tail and count are internal. bucket_random and the list-path
       tests compare them with a model.
   * - Bucket forwards back-to-back appends to one crossing
     - Every test with records.
     - An append lost in the pipeline shows as a hit missing from an event.
     - No top-level test aims at it, and the ports cannot show when appends
       meet. listpath_appends appends a record a cycle in every group into
       one crossing, bucket_random runs an append followed by a close of the
       same crossing 1 to 4 cycles later (M2), and listpath_close_cycle
       pushes records in the cycle of their close.
   * - Link RAM protected by SECDED
     - single_error, link_error, link_error_data, flist_error, flist_phantom
     - single_error flips one data bit under a stored crossing and expects
       all 24 hits, the corrected flag and CORRECTED 1 or 2. link_error flips
       two bits and expects one truncated event and UNCORRECTABLE above 0.
       link_error_data flips two pointer bits and expects exact counts (see
       the walk rows).
       flist_phantom expects CORRECTED and UNCORRECTABLE of exactly 4 for the
       free-list words used.
     - link_error_data flips pointer bits 0 and 1 (code positions 3 and 5),
       once in a sublist word, which then points at its own entry, and once
       in a free-list word, which then points at an entry already handed
       out. Other bit pairs are not run. bucket_random checks that a
       prefetch response is counted only while ``i_pf_expect`` is high and a
       walk response always, and that a follow of an uncorrectable word, and
       a follow of that follow, are granted but neither answered nor
       counted. It also issues late follows, after a walk read or an idle
       cycle, both at random and in directed sequences. These check the
       pointer used and that a late follow of an uncorrectable response, or
       of a read that was not performed, is granted but neither answered nor
       counted.
   * - Expire decides each crossing once its window closes and splices an
       untriggered crossing back to the free lists
     - close_edge, latency_change, hit_loss_12, buffer_full
     - close_edge checks the closing cycle from both sides. latency_change
       checks the close schedule across BCRs that change LATENCY, including
       triggers skipped because their window has closed. Its BCR from
       LATENCY 16 to 500 comes on the strobe after a TRIG at WINDOW 4, so
       three crossings of that window close only on the old schedule (R2).
       The trigger must be served and its event must arrive within 40
       crossings of the BCR, where the new schedule would hold the window
       open for about 480, and the test fails when the case is not reached.
       hit_loss_12 and the
       recovery phase of buffer_full lose records unless untriggered lists
       come back.
     - None.
   * - A triggered crossing is held by reference counts until its last walk
       finishes
     - overlap_stall, cal_trigger, big_event_stall, lane_efficiency_op
     - overlap_stall shares three crossings between two windows while the
       lane is stalled, and both events must be exact. cal_trigger covers one
       window twice with a TRIG and a calibration trigger on one strobe.
       big_event_stall keeps four crossings of 600 hits held while 60 empty
       triggers pass. lane_efficiency_op sends about 2,500 triggers and
       allows no skip, so a row that is never freed would fail it.
     - The counts are internal. expire_directed checks a crossing with two
       references and the reuse of a row.
   * - Trig holds the crossing counter and applies BCR
     - bcid_wrap, latency_change, cal_trigger, hit_loss_12, core_reset_bcid
     - bcid_wrap sends BCRs at irregular intervals, two of them 20 crossings
       apart, while triggers come every 8 crossings on average. The header
       BCID and the stamp resolution across BCR epochs are compared with the
       model. core_reset_bcid checks that a core reset restarts the BCID at
       0. The headers of TRIGs on strobes 1 to 513 after the reset, the
       first in the first cycle after it, must carry ``(k - L) mod 512``.
     - None.
   * - Trig applies ECR to the event counter (L1ID)
     - ecr_l1id, l1id_wrap, cal_trigger, core_reset, core_reset_bcid
     - ecr_l1id sends a script of about 400 strobes with ECR right after
       TRIG, two ECRs in a row and TRIG right after ECR, and every header
       must carry the L1ID counted from the script. l1id_wrap sends 65,600
       triggers without an ECR, and every header must be served with the
       L1ID counted from the triggers, 65,535 followed by 0. Skipped headers
       and a lost count after the wrap must match their L1ID gaps.
       cal_trigger puts an ECR on the strobe where the calibration trigger
       fires and expects L1ID 0. core_reset_bcid sends no ECR after its core
       resets and expects the L1ID to count from 0.
     - l1id_wrap wraps the L1ID only on served headers. The skipped and lost
       triggers come 64 triggers after the wrap, because one wrap takes
       65,536 triggers.
   * - Trig queues 32 triggers with their tags
     - lost_triggers, lane_efficiency_op, every test
     - lost_triggers sends 70 triggers at WINDOW 1 into a stalled lane. The
       model requires the first 32 to be served, and the header lost counts
       must match the L1ID gaps and TRIG_LOST. Every test compares the header
       and trailer tags with the trigger's tag.
     - None.
   * - Trig sends a skipped-event header when the queue overflows
     - lost_triggers, lost_saturate, big_event_stall
     - Triggers beyond the capacity must give a header with the skipped flag,
       no data blocks and a trailer of 0 hits, and SKIPPED must match the
       model. A trigger may be lost only once 32 skipped events wait.
       lost_saturate loses more than 255 triggers in a row. The next header
       must carry 255 and the one after it the number lost since, and every
       header its L1ID gap, saturated at 255.
     - None.
   * - Trig fires a calibration trigger CAL_DELAY crossings after a CAL
     - cal_trigger, cal_outside_window, smoke, random
     - cal_trigger runs 16 rounds with a random CAL_DELAY inside the window,
       a random CAL_TAG and WINDOW 1 to 4. A second CAL while armed and a
       CAL_TAG write after the CAL must change nothing. The firing strobe
       carries NOP, TRIG, CAL or ECR, and events are compared with the script
       and the model. cal_outside_window runs CAL_DELAY 1, LATENCY - 1,
       LATENCY + WINDOW and 511, refused writes of 0 and 512, a window
       closed at the firing strobe, a core reset while armed and a firing
       strobe before and after synchronization.
     - Only these delays are run outside the window. mixed draws any delay
       from 1 to 511 three times in ten.
   * - Walk runs four event walks in flight across the groups and hides the
       SRAM latency
     - lane_efficiency_op, lane_efficiency, latency_target_500,
       overlap_stall
     - Only the results at the ports: at least 95 % of blocks carry event
       data at the operating point, and every header leaves within 120
       cycles. overlap_stall runs two walks of overlapping windows behind a
       stalled lane (R7).
     - The number of walks in flight is not visible and no top-level test
       counts it. The unit test walk runs ``tgr_walk`` with ``tgr_evb`` and
       answers each link read two cycles after its grant. A
       top-level cover would need a hierarchical path to the walk slots in
       ``dv/tb/tb_paths.svh`` and a count of cycles with four walks busy.
   * - A walk group reads one entry a cycle while four of its chains are
       ready, and one chain steps every fourth cycle
     - None
     - The link reads of a group are not counted at the ports.
     - walk_rate grants every link and data read at once and takes every
       event item. It walks one chain of 500 entries in group 0, then four
       such chains in one walk, and counts the link reads of group 0 over
       400 cycles, 50 cycles after the first read. It fails when the four
       chains read less than one link a cycle, or when the single chain reads
       faster than one link every four cycles or two links less than four
       cycles apart. The hits of both walks are checked as in walk.
   * - Each walk is bounded by the bucket counts
     - Every test, random_init, hit_loss_12
     - Every test starts from a random initial state, so the link of a
       list's last entry holds a random word that mostly decodes as
       uncorrectable (R8). Without injected faults every test requires no
       truncated event, UNCORRECTABLE 0, and exactly the stored records in
       every served event.
     - None.
   * - Walk corrects single-bit link errors
     - single_error
     - As in the SECDED row. The event is served with all 24 hits, not
       truncated, with the corrected flag in its trailer, and no later event
       is flagged.
     - One bit position (bit 5) of one word is flipped.
   * - Walk marks the event truncated on an uncorrectable link error
     - link_error, link_error_data
     - link_error flips two check bits in the first link word of every group
       under a stored crossing and expects exactly one truncated event, with
       no hit that was not stored, and UNCORRECTABLE above 0.
       link_error_data flips two pointer bits in link word 1 of every group
       under a crossing of 40 records. The walk must end each chain at entry
       1, so the event is truncated and carries 8 hits, all stored, with
       UNCORRECTABLE 4, LEAKED 32 and TRUNCATED 1, and hits and LEAKED add
       up to 40.
     - The ports cannot show which stored records form the readable part, so
       only their number is checked. The test relies on every group taking
       at least three of the 40 records, and checks before the fault that
       word 1 of every group points at entry 2.
   * - Event builder puts the concurrent walks back in trigger order and
       writes headers and trailers
     - big_event_stall, overlap_stall, every test
     - Every event is matched against the next trigger in order. In
       big_event_stall 60 empty events follow one event of 600 hits, so
       later walks finish first.
     - Whether walks finished out of order is not visible at the ports.
   * - Encoder codes hitmaps as a binary tree, sends ToT of hit pixels only
       and packs 64-bit words
     - Every test, big_event_stall, hit_empty_hitmap, mixed
     - The lane receiver decodes every hit of random hitmaps 1 to 255, and
       in mixed also of the empty hitmap, whose code ends at the root ``00``
       with no ToT. hit_empty_hitmap sends empty hitmaps alone and beside
       ordinary ones, with and without the fine time. The hitmap, address,
       offset and ToT of hit pixels are compared with the stored record.
       The stream must decode to exactly the trailer count, fill the right
       number of data blocks and be padded with zeros.
     - None.
   * - Lane frames 64b/66b blocks with the sync header and the self-synchronous
       scrambler
     - Every test, reset_stalled
     - Every block must have a valid sync header, a known block type and zero
       reserved bits after descrambling with x^58 + x^39 + 1. reset_stalled
       checks that the first block after a core reset is an idle decoded from
       the all-ones state.
     - None.
   * - Lane inserts idles
     - Every test, lane_efficiency, lane_efficiency_op
     - Idles must have a zero payload, and blocks must be taken every six
       cycles while the lane is ready. The efficiency tests count idles
       against the 95 % figure.
     - The rule that an idle goes only when no event word or frame waits is
       checked by the unit test lane and at the ports only through the
       efficiency figure.
   * - Lane sends service frames (register readback and monitoring)
     - smoke, counters_clear, monitor, monitor_queue_full,
       meet_readback_reset, apb_reset_queue, lane_efficiency_op
     - counters_clear expects one readback frame of every readable register
       with the value read over APB, and with the lane stalled four queued
       frames and the fifth READBACK refused. monitor checks the counter
       order, a spacing of 28 to 36 blocks, values that never go down, equal
       APB reads while quiet and no frame once monitoring is off.
       monitor_queue_full checks that a monitor frame finding the queue full
       is skipped and that the next one names the following counter.
       meet_readback_reset queues frames during a core reset, and
       apb_reset_queue during a register-file reset.
     - A monitor frame meets a full queue only in PRBS mode, where the lane
       sends no service frame. Outside it the queue drains at one frame per
       32 blocks while event data waits, and the ports cannot show which
       monitor frame would find it full.
   * - Lane offers a PRBS test mode
     - prbs
     - PRBS-31 payloads must check, STATUS.PRBS must follow the mode, the
       first block after PRBS must be a control block and no event may be
       broken.
     - None.
   * - CSR implements the APB4 register file
     - smoke, counters_clear, apb_reset, every test
     - smoke reads the configuration defaults and has every kind of bad
       write refused (range, read-only, unmapped, partial strobe).
       counters_clear checks unaligned accesses and reads of write-only
       registers. Every transfer
       must finish without wait states, and every response and predictable
       read value must match the model.
     - None.
   * - CSR keeps the configuration in three voted, scrubbed copies
     - scrub
     - Copy 0 of the programmed LATENCY is upset for one cycle, once in a
       quiet cycle and once in the cycle of a BCR loading a new LATENCY, and
       then copy 1 of the active LATENCY and copy 2 of the active WINDOW in
       one cycle. Every copy must be repaired, LATENCY must read the
       programmed value, SCRUBBED must count each repaired copy once (1, 2
       and then 4), and events must follow the programmed LATENCY. SCRUBBED
       must read 0 at the end of every other test.
     - At the top level only these three copies are upset. One copy of each
       of the other programmed registers is upset only in the unit test
       csr, the other active copies and the active fine-time settings only
       in trig, which also upsets three active registers in one cycle, and
       the vote itself in prim. A top-level test would need a path to each
       copy in ``dv/tb/tb_paths.svh`` and the same checks for each.
   * - CSR changes to LATENCY and WINDOW take effect at the next BCR
     - latency_change, meet_config_bcr, meet_bcr_schedule, apb_reset,
       cal_trigger, latency_target, scrub, core_reset_bcid
     - latency_change moves LATENCY from 16 to 500 and back at BCRs with
       triggers in flight, and no trigger may be lost. After apb_reset the
       core must keep its active values until the next BCR. cal_trigger and
       latency_target change WINDOW at BCRs, and the header window field is
       compared with the model. core_reset_bcid programs LATENCY 100 and
       WINDOW 2 without a BCR and then resets the core. The headers before
       the next BCR must carry window 2 and the BCID of LATENCY 100.
     - meet_config_bcr writes LATENCY and WINDOW in the cycle of a BCR
       strobe.
   * - CSR counters
     - Every test, counters_clear, counter_saturate, monitor, buffer_full
     - All ten counters are compared with the model at the end of every
       test. counters_clear checks COUNTER_CLEAR, also against increments in
       almost every cycle. counter_saturate drives every counter past
       2^32 - 1 from a preloaded value and expects it to stay there.
     - Traffic alone cannot reach 2^32 - 1, so counter_saturate writes the
       preload into the design through ``TGR_COUNTER`` and sets the model's
       tallies to the same values. It cannot run on the netlist.
   * - Hit loss at 12 hits per crossing, drain 0 to 64 crossings, one
       trigger per 40 crossings, WINDOW 4, LATENCY 500: no record lost and no
       event truncated over 200,000 crossings on each of three seeds
     - hit_loss_12, hit_loss_12_seed2, hit_loss_12_seed3
     - Each runs 200,000 crossings with its own seed. LOST_HITS and TRUNCATED
       must read 0, and every served event must hold exactly its stored
       records.
     - None.
   * - Hit loss at 20 hits per crossing: under 0.1 % of records lost and
       every loss counted, on each of three seeds
     - hit_loss_20, hit_loss_20_seed2, hit_loss_20_seed3
     - Each runs 200,000 crossings with its own seed. LOST_HITS must stay
       under 0.1 % of the records taken, every record missing from an event
       must be counted in LOST_HITS and not in LATE_HITS, and TRUNCATED must
       read 0.
     - The runs lose no record, so their loss accounting is checked only
       against zero (see Known limits). buffer_full checks the accounting
       while records are lost, at 40 hits per crossing.
   * - Lane efficiency at one trigger per 20 crossings with event data
       waiting: at least 95 % event blocks, no trigger queue overflow
     - lane_efficiency_op, lane_efficiency_op_seed2,
       lane_efficiency_op_seed3, lane_efficiency
     - At the operating point with monitor frames and readbacks, 50,000
       crossings each, at least 95 % of the blocks taken while event data
       waits must carry event data. No trigger may be skipped or lost, and
       SKIPPED and TRIG_LOST must read 0. lane_efficiency does the same after
       a backlog built behind a stall.
     - The most triggers waiting is printed but not checked against 32. An
       overflow would show as a skip, which fails the test.
   * - Trigger latency on an idle instance: header within 120 cycles
     - latency_target, latency_target_500
     - Five triggers at each WINDOW from 1 to 4, at LATENCY 16 and 500. The
       worst header latency of each WINDOW must be at most 120 cycles.
     - None.
   * - Record arriving in the cycle its crossing closes
     - close_edge
     - In 16 rounds over all eight ports, a record taken in the cycle of the
       closing strobe must be stored and sent in the event of the trigger on
       that strobe, and a record one cycle later must be late.
     - The later decision inside the bucket is not visible.
       listpath_close_cycle pushes records in the close cycle and finds each
       in its crossing's list.
   * - Two triggers one crossing apart sharing three crossings while the lane
       is stalled
     - overlap_stall
     - WINDOW 4 and LATENCY 20, lane stalled for 40 crossings. Both events
       must be served and exact after release, and no skip is allowed.
     - None.
   * - Counter wrap and BCR with triggers in flight
     - bcid_wrap, latency_change, l1id_wrap
     - The BCID wraps three times in bcid_wrap, with random triggers across
       every BCR. latency_change changes LATENCY at BCRs with triggers every
       12 crossings. The L1ID wraps once in l1id_wrap (see the ECR row).
     - None.
   * - One group empty while the others have room
     - group_empty
     - Two pointer bits flipped in a free-list word of group 0 cut its free
       list once the fresh entries are used up, so that group 0 holds only
       the entries that come back from its crossings, a few hundred, while
       the others hold thousands. 400 crossings at 40 hits per crossing
       follow. At most five records may be lost for entries up to the cut
       and none after it, and a record may be missing from an event only if
       it was lost at the cut. The cycles in
       which group 0 reports no free entry are counted through
       ``dv/tb/tb_paths.svh`` and printed.
     - Before release 1.0, group 0 reported no free entry in only 0 to 21
       cycles of a run (seeds 1 to 3 and 33), so a record offered while a
       group is completely empty is rare. The ports cannot show the fill of
       a group.
       listpath_group_empty runs group 0 out of entries with the testbench
       steering instead of ``tgr_ingress``, and the unit test ingress checks
       that records go only to groups with free entries.
   * - Full buffer during a splice
     - buffer_full
     - Once every group is out of entries, entries come back only through
       splices of untriggered crossings. The loss accounting is checked, and
       after the load drops no record may be lost or missing.
     - A splice into an empty free list cannot be seen at the ports.
       listpath_full_splice counts splices taken at a free count of 0 or 1
       and fails without one.
   * - Uncorrectable link error ends the walk without a hang
     - link_error, link_error_data
     - The watchdog fails the test after 40,000 cycles without event data
       while events are due. In link_error_data the bad word points at its
       own entry, so a walk that followed it would never end. After the
       truncated event, periodic triggers must give exact events.
     - None.
   * - Core reset alone, in mid-traffic, with transfers in the first cycle
       after it
     - core_reset, core_reset_bcid, reset_stalled
     - core_reset pulls the core reset for three crossings during traffic. A
       strobe (ECR) and records come in the first cycle after it and must be
       taken. Until the next BCR every record is late and every trigger
       skipped. core_reset_bcid puts a TRIG on the strobe of the first cycle,
       and its header must carry the BCID and L1ID that restart at 0 on the
       reset. reset_stalled resets the core while a header waits behind a
       stalled lane.
     - None.
   * - Register-file reset alone, in mid-traffic, with a transfer in the
       first cycle after it
     - apb_reset
     - An APB read of LATENCY starts in the first cycle after the reset and
       must return the default. Registers read their defaults, and events
       stay exact.
     - None.
   * - Register-file reset empties the service queue, and a frame that the
       lane has already taken is still sent
     - apb_reset_queue, svc_reset_offset, svc_reset_raw, quad_svc_reset,
       quad_svc_recovery, quad_svc_recovery_indep, quad_svc_standalone,
       apb_reset, and the model in every test
     - In every test the model requires the frame offered in cycle
       ``R + 1`` or ``R + 2`` in normal mode, and allows at most two in raw
       mode (see Loose checks of the mixed test). In
       apb_reset_queue each reset finds four readback frames queued. With
       the first frame offered on a stalled lane, that block must be the
       next one taken, unchanged, whether the lane is released during the
       reset or after it. With the frames waiting behind an event, none may
       be sent. No other queued frame may ever arrive, and after a reset the
       queue must take four new frames and refuse a fifth.
     - The ports show which frame the lane has taken only while it is
       offered, and in raw mode the second held frame not at all, so
       svc_reset_raw aims at the case that the specification names for two
       held frames. svc_reset_offset sweeps the cycle of the reset against a
       burst of frames. mixed draws one register-file reset a seed, and in
       seeds 1 to 20 of ``make regress SEEDS=20`` only one of them found a
       frame queued.
   * - No port accepts a transfer while the logic behind it is in reset
     - Every test, meet_readback_reset
     - Assertions require ``o_cg_ready`` and ``o_lane_valid`` low during core
       reset and ``o_pready`` low during register-file reset. The model
       ignores strobes during core reset, so a strobe taken there would
       fail the event checks.
     - The strobes inside the reset of core_reset carry random commands, so
       a TRIG there is not certain. meet_readback_reset makes APB writes
       during a core reset.
   * - Events leave in trigger order, each exactly once
     - Every test, ecr_l1id, cal_trigger
     - The scoreboard matches every event to its trigger in order and fails
       on an event with no trigger or a trigger with no event. ecr_l1id and
       cal_trigger also compare the events with their command script.
     - None.
   * - A trigger that cannot be served still gives a header marked skipped
     - core_reset, latency_change, counters_clear, lost_triggers,
       big_event_stall
     - The model decides for each trigger whether it must be served or
       skipped. Skips are reached before synchronization (core_reset),
       for a window that lies before the synchronizing BCR
       (counters_clear), for a closed window (latency_change) and for
       capacity (lost_triggers, big_event_stall). A skipped event must have
       no hits and no data blocks.
     - None.
   * - Header and trailer fields
     - Every test, single_error, link_error, l1id_wrap, lost_saturate,
       core_reset_bcid
     - The header tag, BCID, L1ID, window, skipped flag and lost count and
       the trailer tag are compared in every event, and the trailer hit
       count must equal the hits decoded. single_error checks the corrected
       flag and link_error the truncated flag. The hit count and error flags
       are in the trailer. l1id_wrap runs the L1ID field through its wrap
       and lost_saturate the lost field to its saturation at 255.
       core_reset_bcid also compares the BCID of skipped headers before the
       first BCR after a core reset with its script.
     - None.

Known limits
------------

The buffer_full test counts a crossing as out of entries when LOST_HITS rose
and LATE_HITS did not since the previous crossing. The ports cannot show
which group ran out, so the count relies on the hits being spread evenly over
the groups at 40 hits per crossing. hit_loss_20 and its two extra seeds lost
no record over 200,000 crossings each, so the loss accounting of those tests
is checked only against zero.

Each test prints its cover counts at its end in lines holding ``cover:``.
``dv/coverage.sh`` sums them over the test list and judges every cover point
above by its counters. Most counts come from the ports or the stimulus (BCRs
at most 20 crossings apart, ECR on the strobe before or after a TRIG,
READBACK writes refused with four frames queued, a readback frame of every
readable register, COUNTER_CLEAR writes taken within 8 cycles of a late
record, PRBS exits and the first block after each core reset). The free-list
count is the number of times STATUS.FLIST_ERR was read set after being read
clear. The BCR repair count is taken when SCRUBBED reads 2 after an upset
injected in the cycle of a BCR strobe.

The single_error, link_error, link_error_data, group_empty, flist_error,
flist_phantom, scrub, counter_saturate, fine_gate_saturate, fine_truncated,
fine_truncated_readable and mixed tests write into the design through the
hierarchical paths of ``dv/tb/tb_paths.svh`` (``TGR_LINK_WORD``,
``TGR_LATENCY_COPY0``, in scrub ``TGR_ACTIVE_LATENCY_COPY1`` and
``TGR_ACTIVE_WINDOW_COPY2``, in counter_saturate ``TGR_COUNTER`` and in
fine_gate_saturate ``TGR_GATED_HITS``).
link_error_data, fine_truncated, fine_truncated_readable and group_empty also
read link words through ``TGR_LINK_WORD`` to confirm, before the fault, that
the word points at the next entry, and counter_saturate reads every preloaded counter back over
APB. The steering assertion and the free-count count of
group_empty read ``TGR_FREE_COUNT``, ``TGR_STEER_PUSH``, ``TGR_STREAM_RECORDS`` and
``TGR_STREAM_ITEMS``. The netlist build has none of these paths. It leaves
out the steering assertion and the free-count count, and it points the six
write paths at placeholders, so the tests that write into the design fail
there on their placeholder check. An upset of scrub is a value written into
a copy for one cycle, not a ``force``, so that exactly one repair per copy is
expected.

The specification gives no latency between an event at a port and its count,
and a clear that wins over an increment of the same cycle cannot be told
apart at the ports from an increment that lands one cycle later. The
counters_clear test therefore bounds each reading after a clear by the late
records taken from 32 cycles before the clear to the read, and by those taken
from the clear to 32 cycles before the read. A clear that an increment
blocks, or that leaves the old count, fails the bound.

The ports cannot show whether the discarded read of flist_phantom was issued
in a group. It is the read of the word behind the cut, issued in the cycle
before the cut is found, so the prefetch must be reading back to back with
two reads in flight. The test sends no trigger and runs at 40 hits per
crossing, so that every pool drains at close to one entry a cycle when its
free list is first read. The list-path test listpath_flist_phantom counts the
reads of that word which the bucket does not perform, and fails when there
is none, and bucket_random checks that the bucket performs no follow, early
or late, of an uncorrectable word.

The tests of Requests that meet rely on a few readings of the ports and the
model. The model marks the head of the service queue (the first two frames
while the lane is in raw mode) as possibly lost in every cycle of a core
reset, so the first frame written into an empty queue during the reset could
go missing unnoticed. A frame written during a reset cannot
have been taken by the lane, so meet_readback_reset clears that mark for its
own frames and requires every one of them. monitor_queue_full counts PRBS
blocks among the blocks taken that pace the monitor frames, and it turns
monitoring on only once after a register-file reset, because the specification
does not say whether the counter order starts again at LOST_HITS when
monitoring is turned on a second time. It derives the period of the first
frame after PRBS mode from the cycles since monitoring was turned on, so that
period is known to within two. No test writes LATENCY or WINDOW in the last
cycle of a core reset, because the specification does not say in which cycle
of the reset the active values are loaded. In counter_saturate the corrected
link words are not rewritten, so CORRECTED may read up to 2 right after the
clear that follows the link faults.

The first block after PRBS mode cannot be decoded, because the receiver's
descrambler has only PRBS history. The testbench checks that it is a control
block and decodes from the next block on.

A core reset restarts the BCID and the L1ID at 0, so the model checks the
header BCID and L1ID of every trigger from the reset on, also before the first
BCR and ECR.

Unit and list-path tests
------------------------

The unit benches in ``dv/prim`` and ``dv/unit`` drive one unit, or a few,
through its own ports and check it against a model of the bench. The
list-path bench ``dv/listpath/tb_listpath.sv`` joins ``tgr_alloc``,
``tgr_bucket`` and ``tgr_expire`` as ``tgr_top`` does, steers records to
the groups like the ingress and walks the held lists with a model of the
walk. It checks every operation, decide result, splice, link read and walk
step against its list model, and every test ends by closing all crossings
and checking that every entry came back to the free lists, except those
counted as leaked. The bench tests of ``tgr_agg`` in ``dv/agg`` are listed
in ``dv/agg/README.md``, and the raw mode of ``tgr_lane`` (lane_raw) under
Bonded shared lanes.

======================  ======================================================
Test                    What it drives and checks
======================  ======================================================
prim                    ``tgr_fifo`` against a queue with a reset in
                        mid-traffic, ``tgr_skid`` for order, loss, hold and
                        throughput, the grants and picks of ``tgr_rr_multi``
                        against a reference and its wait bound, the SECDED
                        encoder against the bench's own parity equations
                        with every single-bit flip corrected and sampled
                        double flips detected, the RAM wrappers at six sizes
                        against a memory model, and the voted register with
                        one copy upset (vote, mismatch flag and repair at the
                        next edge)
prim_asap7              prim with ``TGR_ASAP7`` and the macro models, so that
                        the RAM wrappers tile ``fakeram_256x64`` and
                        ``fakeregfile_128x64``
ingress                 60,000 cycles of random records, strobes, BCRs,
                        closes and free counts, with a core reset at cycle
                        35,000 while records wait in the streams: every
                        record delivered once with its hit, fine time and
                        crossing, no late record delivered, no record after
                        its close marker or to a group without free entries,
                        the late and no-free counts against the bench's own
                        judging of stamps, close markers in every stream in
                        order, ``o_cg_ready`` low in reset, at most four
                        grants a cycle, at least 3.9 stream items a cycle
                        while every group has room, and a stalled stream head
                        held stable
alloc                   ``tgr_alloc`` with a bucket model that answers each
                        link read two cycles after its grant: random records,
                        closes, returned lists and walk reads, uncorrectable
                        responses that cut every free list, a full buffer
                        until records drop, one entry returned into the full
                        buffer and allocated, every entry returned with exact
                        free counts, the allocation rate at walk link reads
                        in 0, 50 and 100 % of cycles, every free entry
                        allocated exactly once with no record waiting, and
                        random traffic with uncorrectable responses after a
                        reset; every operation is checked against the stream
                        order, every splice against its link write and every
                        hit read back against its record
alloc_small             alloc at the reduced size (``TGR_SMALL``, four groups
                        of eight entries)
alloc_stream            every fresh entry used up, one list of 2,048 entries
                        returned to each group, then a record for every group
                        in every cycle for 1,500 cycles with no walk reads
                        and 1,000 more while short lists are spliced to the
                        tail: a record taken in every cycle
bucket_random           20,000 cycles of random appends, decides, splice
                        writes and link reads against a directory and link
                        model, many of them reads that meet a write of their
                        word, then single and double bit flips, the error
                        counts of awaited and walk responses, follows of an
                        uncorrectable response, late follows after a walk
                        read, an idle cycle, an uncorrectable response and a
                        read that was not performed, the directory cleared by
                        a reset, and an append and a close of one crossing 1
                        to 4 cycles apart
expire_directed         an untriggered close spliced back, a triggered close
                        with two references, a truncation sent twice and
                        counted once, a reused held row starting clean, a
                        catch-up burst of one close a cycle, splice
                        back-pressure with releases and closes mixed, and
                        closes held on a full splice queue
walk                    ``tgr_walk`` with ``tgr_evb``: 300 served and skipped
                        events over lists of up to 8 entries, with single and
                        double link errors, the gate on in three events in
                        four, random grants and output stalls: every header,
                        every hit as a set per event, the trailer count,
                        flags and tag, the truncation messages, the held rows
                        released, and the gated count against the gated hits
walk_rate               one chain of 500 entries in group 0, then four in one
                        walk, with every read granted and every item taken:
                        the link reads of group 0 per cycle (see Requirements
                        and their tests)
walk_gate               walk with the gate on in every event and lists of up
                        to 12 entries, 500 events
trig                    the crossing state after every strobe and the
                        decision, descriptor, close and held row of every
                        trigger against the bench's model, before and after
                        synchronization, with a calibration trigger and a
                        TRIG on one strobe, two BCRs 20 crossings apart,
                        LATENCY 16 to 500 and back, a stalled event builder,
                        busy held rows, WINDOW 1 and 2, core resets, fine-time
                        settings changed at BCR strobes with triggers
                        waiting, and upsets of one active LATENCY copy, one
                        active fine-time copy and three active registers in
                        one cycle (three repairs)
enc                     400 random events and the hitmap 0x01 example with
                        both fine-time flags clear, then the throughput with
                        the output always ready and with it stalled: every
                        word against the bench's own coding, and every hit
                        decoded back
enc_long                the longest code, 69 bits, from every bit position of
                        a word, back to back and under back-pressure
enc_mixed               both formats back to back: the hitmap 0x01 example in
                        each, 400 random events with random flags under
                        back-pressure, alternating formats at full rate and
                        random output stalls
enc_split_stall         200 events with the fine time, half of whose hits
                        have the longest code, with the output stalled in
                        bursts, so that split codes wait on a full output
                        queue
lane                    idles after reset, events under random stalls with
                        service frames, the spacing of service frames with
                        data waiting, a frame on an idle lane, PRBS mode
                        entered and left at random points of the event
                        stream, and a core reset with a header held by a
                        stalled lane: every block descrambled and checked
                        against the words and frames that waited
csr                     reset values, every programmed register inside and
                        outside its range, the fine-time ranges, read-only
                        and unmapped addresses, STATUS and the sticky
                        free-list error, counters and COUNTER_CLEAR,
                        GATED_HITS with one and several hits a cycle, its
                        saturation and a clear while it counts, LEAKED
                        saturated, the readback queue until full, readback of
                        the fine-time registers, one copy of each programmed
                        register repaired, monitor frames and their skip on a
                        full queue, and ``i_presetn`` alone with an access in
                        the first cycle after it
agg_src                 ``tgr_agg_src`` against a model: conforming frames
                        under random stalls, the start level, directed and
                        random protocol errors, source resets in and around a
                        frame, the independent path and routes, random
                        routes, resets and stalls, and a core reset
agg_bond                ``tgr_agg_merge`` and ``tgr_agg_bond``: independent
                        lanes, bonded rounds at N = 1, 2 and 4 with growth and
                        shrink inside the stream, bonded PRBS, sparse
                        arrivals and core resets, with marker and PRBS rounds,
                        the merged stream and its counter pulses checked
agg_mode                the commands of ``tgr_agg_mode`` against an expected
                        list for the recovery toward either mode, Enter,
                        resize and PRBS steps, MODE written during a step and
                        random MODE writes
agg_csr                 reset values, programmed registers inside and outside
                        their range, every legal MODE and the others refused,
                        read-only and unmapped addresses, STATUS, counters and
                        COUNTER_CLEAR, MARKER_ROUNDS saturated, one copy of
                        each register repaired, and a second reset
listpath_appends        one record a cycle per group into one crossing, in
                        four rounds of 300, 200, 500 and 3,600 records per
                        group with 2, 0, 4 and 1 references: at least half
                        of the records appended on consecutive cycles, and a
                        record held back with entries free in no more than
                        one cycle for 20 records
listpath_close_cycle    records pushed in the cycle of their crossing's
                        close, with triggers, for 8,000 cycles: every such
                        record found in its crossing's list
listpath_group_empty    group 0 run out of entries twice, with no crossing
                        closing: no record goes to group 0 for 1,000 cycles
                        while each other group takes at least 100
listpath_full_splice    every group filled until it has no free entry, a
                        one-entry list spliced under waiting records, then 24
                        lists spliced while the free lists drain: the waiting
                        records allocated, and at least one splice taken at a
                        free count of 0 or 1
listpath_rw_per_cycle   records in half the cycles of every group, with one
                        reference per crossing, on fresh and then on
                        free-list entries: walk reads lost to bank conflicts
                        under 5 % in every group, and a prefetch read that
                        follows the response register
listpath_random         20 phases of 2,000 cycles with random record rates,
                        old records, close lags, crossing lengths, trigger
                        rates, references and walk, held-row and message
                        rates (seed 6)
listpath_random_seed7   listpath_random on seed 7
listpath_flist_error    every entry of group 1 cycled through the free list,
                        then two bits flipped in the link of the 25th entry
                        of its free list: the cut, the free-list error pulse,
                        an uncorrectable response, records dropped behind the
                        cut and leaked entries counted
listpath_flist_phantom  in groups 1 and 2 in turn, one bit flipped in the
                        link of the 21st free-list entry and two in the 25th,
                        and one, then two, in the 26th, behind the cut: a
                        prefetch read of that word that the bucket does not
                        perform, and CORRECTED and UNCORRECTABLE pulses for
                        exactly the words used
listpath_walk_trunc     two bits flipped in the link of the 41st entry of a
                        held list of group 2 with two references: the walk
                        truncated there, the entries behind the bad link
                        counted as leaked, and an uncorrectable response
======================  ======================================================

Fine time and time gate
-----------------------

The matrix model draws a fine time for every record, uniform over the
crossing, from a generator of its own so that the other draws of a seed are
those of release 1.1, and it draws 0 and 255 at a fixed small share. The
reference model follows the programmed and active settings as the
specification gives them, builds every event with the settings of its
trigger's strobe, applies the gate to each hit time and predicts GATED_HITS.
The lane receiver decodes each event in the format that its header's
``P[52]`` names, and the scoreboard compares the fine time of every hit. The
random test ``mixed`` draws the settings, with changes written between BCRs
and activated while triggers are in flight.

==========================  ==================================================
Test                        What it checks
==========================  ==================================================
fine_gate_edges             records at hit times GATE_START - 1, GATE_START,
                            GATE_START + GATE_LENGTH - 1 and GATE_START +
                            GATE_LENGTH for several gates, exactly the inside
                            ones sent, GATED_HITS exact
fine_gate_full              a gate of 1,024 from 0 keeps every hit, a gate of
                            512 from 768 keeps times 768 to 1,023 (F1)
fine_gate_boundary          a gate across a crossing boundary keeps one
                            slice of time (F4)
fine_gate_empty             a gate past the window and a gate that keeps
                            nothing: header and trailer, no data blocks
fine_gate_alone             reset values, then GATE set alone keeps every hit
                            and the header shows ``P[53]`` only (F5)
fine_bcr_change             settings changed at BCRs with triggers served,
                            skipped and in flight and the lane stalled, every
                            header with the flags of its own strobe (F6)
fine_packer                 the 69-bit code at every one of the 64 bit
                            positions of a data block
fine_overlap                overlapping triggers that keep a record in one
                            event and gate it in the other
fine_truncated              an uncorrectable link under the gate: the gate
                            applies to the readable prefix
fine_truncated_readable     a gated trigger and, one strobe later, a
                            calibration trigger on a BCR that activates SEND
                            alone, both over one crossing with broken links:
                            the gated event sends exactly the hits of the
                            readable part that the ungated event shows inside
                            its gate, GATED_HITS counts the others, TRUNCATED
                            reads 2, LEAKED 32 and UNCORRECTABLE 4 to 8, and
                            STATUS.FLIST_ERR stays clear
fine_core_reset             a core reset in mid-traffic with changed
                            programmed settings, which it activates, and an
                            APB access and a record in the first cycle after
fine_apb_reset              a register-file reset in mid-traffic: programmed
                            settings back to reset values, active ones kept
                            until the next BCR, an APB access in the first
                            cycle after
fine_range                  out-of-range and partial-strobe writes answer
                            ``o_pslverr`` and change nothing, edge values are
                            taken, and the reset values and the limits match
                            the numbers of the register table
fine_gate_dense             gates of 1 to 16 hit times at the start and the
                            end of a crossing and across a boundary, WINDOW 4,
                            40 records in every crossing over all eight ports,
                            triggers on consecutive strobes and two and three
                            crossings apart: every event hit by hit,
                            GATED_HITS exact at the end and, in every read
                            during the run, between the gated hits of the
                            events received and those of the events in flight,
                            three seeds
fine_gate_credit            250 events with every hit gated, then without a
                            reset 24 events of about 160 hits with the gate
                            off and with a gate of the whole window: every
                            event complete, and a walk that stalls fails
                            within 20,000 cycles with the event it waited for
fine_gate_alternate         the gate on and off in turn at BCRs eight
                            crossings apart, 32 records per crossing, first
                            one trigger after each BCR, then triggers on both
                            sides of each BCR with triggers in flight: every
                            gated event keeps exactly one hit, in its first
                            crossing, in its last crossing or at time 1,023
fine_gate_clear             COUNTER_CLEAR swept in steps of 5 cycles across
                            the counting of the 160 gated hits of one event:
                            the hits counted before a read and after the clear
                            that follows it never exceed the hits gated, a
                            clear after the trailer leaves 0, and reads,
                            writes to GATED_HITS and refused clears change
                            nothing
fine_gate_saturate          GATED_HITS preloaded through ``TGR_GATED_HITS``
                            at 2^32 - 7, 2^32 - 2, 2^32 - 3 and 2^32 - 4 in
                            turn, with the model's tally set to the same
                            value, then two events of 160 gated hits over all
                            eight ports: every read during the events lies
                            within the clipped model and never below an
                            earlier read, GATED_HITS reads 2^32 - 1 after
                            each event, and after COUNTER_CLEAR one more
                            event is counted from 0 exactly as the model
                            counts it
fine_draw                   random traffic with SEND set at one trigger per
                            24 crossings: every fine time from 0 to 255
                            received, 0 and 255 each within 25 % of the share
                            that the matrix draws and every sixteenth of the
                            crossing within 20 % of its share
hit_loss_12_fine,           the hit-loss runs with SEND set, three seeds each
hit_loss_20_fine
lane_efficiency_gate        lane_efficiency_op with SEND and GATE set, gate of
                            512 from 256, three seeds (F8)
lane_load_fine_24           SEND set, no gate, one trigger per 24 crossings,
                            monitor frames off, three seeds (F2)
latency_target_fine,        the header latency targets with SEND and GATE
latency_target_500_fine     set, three seeds each
==========================  ==================================================

Traffic cannot reach 2^32 - 1 in a simulation, so fine_gate_saturate
writes its preload into GATED_HITS through ``TGR_GATED_HITS``.

In fine_truncated_readable two walks meet the same broken link words. Which
records form the readable part depends on the steering of records to groups,
which the specification leaves open, so the test takes that set from the
ungated event. Each of its hits is still checked against the offered
records, and its hit count against the two readable entries of every group.
Every list is cut once, so LEAKED must read 32, the 40 records less the
readable part, whichever walk cuts it. Each of the four broken words is read
by the walk that cuts its list and once more by the other walk only when
that walk had started the list before the cut, which the ports do not show.
UNCORRECTABLE must therefore lie between 4 and 8. fine_truncated checks it
exactly, at 4, for a single walk. The readable part goes back to the free
lists with a broken word as the link of its tail, and STATUS.FLIST_ERR must
still be clear 10 crossings later.

The unit benches add ``walk_gate`` (the gate of every walk against the
bench's own rule, including the gates of F1), ``enc_long`` (the longest code
at every bit position and its rate), ``enc_mixed`` (both formats back to
back) and ``enc_split_stall`` (split codes behind a stalled output). The
tgr_quad bench adds the gated load points ``quad_load_n1_gate``,
``quad_load_n2_gate`` and ``quad_load_n4_gate`` on three seeds each (F3 and
F7), and the tgr_agg bench sends random fine-time flags in the source headers
and checks that they pass unchanged.

Bonded shared lanes
-------------------

The unit bench of ``tgr_agg`` (``dv/agg``) drives the four source ports with
instance lane models and reads the four lanes through the receiver model
``tb_bond_rx``, which descrambles every lane, applies a skew of 0 to 7 blocks
per lane, aligns on the markers, destripes, removes idles and markers and
splits the frames by source. ``dv/agg/README.md`` lists its tests. The
unit benches ``agg_src``, ``agg_bond``, ``agg_mode`` and ``agg_csr`` check
single units against models of their own (see Unit and list-path tests).

The top-level bench of ``tgr_quad`` (``dv/quad``) drives four matrices, one
fast-command source and the APB port, feeds the frames that ``tb_bond_rx``
splits by source to one reference model and scoreboard per instance, and
runs four standalone ``tgr_top`` beside the chip for the independent mode.
A probe bound into every ``tgr_top`` of the chip reads the lane port of each
instance toward ``tgr_agg``. The standalone instances take a block in the
cycle after ``tgr_agg`` took a scrambled block from their chip twins, and the
receiver model uses the port to place the notice of an instance reset.

Every standalone instance has a model of its own that checks its APB
responses. Its lane takes no block while its chip twin is in bonded mode, so
its queued frames stay there. A READBACK write to a chip or standalone
instance may be refused while four or more of its frames queued since the
last register-file reset have not arrived. It may also be refused once
monitoring of the instance has been turned on or off, until the next
register-file reset, because a monitor frame can still be queued.

=============================  ======================================================
Test                           Checks
=============================  ======================================================
quad_independent               every block that ``tgr_agg`` takes from an instance
                               equal to that of a standalone instance on the same
                               inputs, and every lane block equal to the next block
                               taken from its instance, offered in the cycle due
quad_bonded_n1/n2/n4           random traffic with lane stalls and skew, every event
                               exact by the reference models
quad_load_n1/n2/n4             the three load points, three seeds each: no trigger
                               skipped or lost, no record lost, slot efficiency of at
                               least 95 %
quad_load_n1_hits3             N = 1 at 3 hits per crossing, over the lane's
                               capacity, three seeds (B6); two are known misses
quad_load_n1_gate              the N = 1 load point with SEND and GATE set and a
                               gate of 512 from 256, three seeds: no trigger
                               skipped or lost, no record lost, every hit received
                               with its fine time compared, hits gated in every
                               instance, slot efficiency of at least 95 % (F3, F7)
quad_load_n2_gate              the same at the N = 2 load point
quad_load_n4_gate              the same at the N = 4 load point
quad_latency                   first and later headers of a trigger on an idle chip
                               at N = 1, 2 and 4
quad_raw_latency               header latency of a standalone instance in raw mode
quad_mode_changes              mode and N changes in every direction in mid-traffic
                               with lane skew (B1, B3)
quad_held_reset                one instance held in core reset during a change (B4)
quad_prbs_hold                 one instance in PRBS mode during a change (B4)
quad_agg_reset                 core reset of ``tgr_agg`` in every phase of both
                               changes (B5)
quad_instance_reset            core reset of each instance alone in mid-frame
quad_cut_header                event cut on an independent lane by an instance
                               reset, followed by the next header
quad_cut_held                  the same with the lane held at the reset, so that
                               the input stage holds blocks taken before it
quad_cut_enter                 the same, followed by Enter with the instance held
                               in reset
quad_cut_agg_reset             the same, followed by a core reset of ``tgr_agg``
quad_stage_reset_raw           instance reset in the recovery toward independent
                               mode, swept over the cycles around the raw blocks
                               on its lane: the raw head that leaves the input
                               stage in the first cycle of the reset goes ahead
                               of the notice and decodes, the cut event holds
                               every block of it on the lane, no other raw block
                               from before the reset is sent, and the test fails
                               when no trial hits that cycle
quad_stall                     lanes stalled for long stretches
quad_regs                      register-file reset, the APB decode of every select
                               value and an access in the first cycle after each
                               reset
quad_svc_reset                 twenty register-file resets with the lanes of one
                               instance stalled and its service queue full: four in
                               independent mode, one of them with monitor frames and
                               no backlog and one with a backlog of monitor frames
                               from instance PRBS mode, three during Enter with the
                               stalled lane below N (N = 4, 2 and 1), one at each
                               N, one at N = 2 with monitor frames, two in bonded
                               PRBS mode, two during a Resize (from N = 2 and 4),
                               two during a Leave (from N = 4 and 2), one during
                               PRBS on at N = 4 and two during PRBS off, with pulses
                               of 1 to 5 cycles and a READBACK of ID in the first
                               cycle after each. The stalled lanes must offer a
                               frame round, or a PRBS round in PRBS mode, and STATUS
                               must show the step running before each reset that
                               falls in a step. The frames
                               from before the reset arrive in order and ahead of
                               that READBACK, none of the four left in the queue
                               does, and without monitor frames every readback frame
                               that had left the queue arrives. Every case must
                               deliver exactly the figure of its mode, except the
                               one with monitor frames and no backlog, which must
                               deliver 1 to 3
quad_svc_recovery              four register-file resets in the recovery after a core
                               reset of ``tgr_agg`` toward bonded mode, two at N = 4,
                               one at N = 2 and one at N = 1, with every lane stalled
                               from before the core reset and the service queue of
                               one instance full. STATUS must show the recovery
                               running before each reset, and no lane may take a
                               block before it. The frames from before the reset
                               arrive in order and ahead of the READBACK of the first
                               cycle after it, every frame that had left the queue
                               arrives, and their count must equal the figure of
                               the recovery toward bonded mode, 37
quad_svc_recovery_indep        nine register-file resets in the recovery after a core
                               reset of ``tgr_agg`` toward independent mode. Four
                               fall while a long event of another instance keeps the
                               raw request set, two with the lanes stalled and two
                               with free-running lanes, one of them with monitor
                               frames. Five fall after the request is cleared: two
                               with the lanes stalled behind a long event, one of
                               them with monitor frames, one with free-running lanes
                               a few cycles after the request clears, and two with
                               the lanes stalled and the frames queued during the
                               ``tgr_agg`` reset. The raw request at the instance
                               ports and STATUS must show the point aimed at, and
                               every case must hold at least one frame. Every lane
                               must send the idle round, every raw block of its
                               instance scrambled by the lane and in order, one
                               handover marker (its lane number, lanes code 2, last
                               set, count 0) and then the scrambled blocks of its
                               instance unchanged and in order. The frames from
                               before the reset arrive in order and ahead of the
                               READBACK of the first cycle after it, at most 5 of
                               them, and with the lanes stalled and no monitor frames
                               every frame that had left the queue arrives. Every
                               instance then sends a readback frame and an event. The
                               test prints each count against the figure and does
                               not require the figure to be reached
quad_enter_stalled_lane        Enter with a stalled lane at N = 1, 2 and 4, the lane
                               among the bonded lanes and among those that go off,
                               with and without a register-file reset. STATUS must
                               not show bonded mode while a lane outside the group
                               offers a block, a lane that is off offers nothing, the
                               held frame is taken before the marker round of count
                               0, and at most 38 frames survive the reset
quad_svc_standalone            four register-file resets with standalone instance 0
                               in raw mode and its frames decoded: two with its lane
                               held and six frames written, one with its lane held
                               and one frame, and one with its lane free. Exactly
                               two, one and no frames from before the reset arrive,
                               in the order written and ahead of the READBACK of ID
                               of the first cycle after the reset
quad_mixed                     all of the above drawn at random, with about 2 % of
                               the records with an empty hitmap, for
                               ``make regress-quad``
agg_stage_reset_independent    instance core reset in independent mode while the
                               input stage and the lane register hold scrambled
                               blocks: the held blocks next on the lane, unchanged
                               and in order, then the first idle after the reset
agg_stage_reset_bonded         instance core reset with every lane stalled and the
                               input stages full of raw blocks: no dropped block on a
                               lane, the frame closed by an abort (reason 2) or
                               removed, no protocol error, other sources unaffected
agg_stage_ready                a stalled independent lane takes exactly two blocks
                               and holds them unchanged; a block offered in the first
                               cycle after a core reset of ``tgr_agg`` is taken
agg_stage_mode_change          Enter and Leave with levels changing in the cycle
                               after a transfer: no block on the wrong path, no
                               scrambled block unsent when a group starts
agg_stage_leave_reset          instance core reset during a Leave while its first
                               scrambled block waits in the input stage, at N = 1, 2
                               and 4, with and without stalled lanes, on lanes of the
                               group and on lanes that are off: the last marker,
                               the held block unchanged and the first idle after the
                               reset on its lane, the notice after the held block, no
                               frame of another instance lost, the counters
agg_stage_raw_head             instance core reset in the recovery toward independent
                               mode, its first cycle aimed at the cycle in which the
                               raw head of the input stage leaves toward its lane,
                               three times for each head kind (header, data block,
                               trailer, service block) on a free-running lane and
                               three times on a lane stalled before the head and
                               after its offer: the head offered next and ahead of
                               the notice, the raw block behind it never on a lane,
                               the event cut at the notice exact up to the head or
                               none cut, and the test fails when a trial misses the
                               head
lane_raw                       raw mode of the instance lane, unit bench of
                               ``tgr_lane``, with a service frame held through a
                               core reset and taken in the first cycle after it
=============================  ======================================================

The bench reads "a ready frame waits" as a frame open in the merged stream or
an event closed 120 or more cycles earlier whose header has not been taken,
so dry stretches inside a frame count against the slot efficiency. The bound
of a later header is 120 cycles plus six cycles for every N blocks of the
frames sent ahead of it. An event cut by a core reset of its instance, on
its independent lane or by an abort with reason 2, must be the next event of
that instance from before the reset, and no later one from before the reset
may follow. After a core reset of an instance, its queued readback frames
may be lost, and after a reset of ``tgr_agg`` or the register files the
frame, abort and marker counters are only checked for range.

Frames that a chip instance has sent can wait in ``tgr_agg``, where the ports
do not show them, so for a chip instance the model checks the figure that the
specification gives for the mode in force in cycle ``R``:

=====================================  =========
Mode in force in cycle ``R``           Figure
=====================================  =========
Independent, no step running           3
Bonded at ``N`` lanes, no step         41 + N
Bonded PRBS mode, no step              37
Enter                                  38
Leave, Resize or PRBS on from ``N``    41 + N
PRBS off                               41
Recovery toward bonded mode            37
Recovery toward independent mode       5
=====================================  =========

The bench follows the mode in force from the ports and STATUS. A STATUS read
that shows no step running gives the mode, and the mode that the bench had
followed must agree with it or have a figure that is no smaller. A MODE
write, or the MODE reset of a register-file reset, starts the step that
applies from the next cycle, and a core reset of ``tgr_agg`` starts the
recovery toward the mode that MODE holds in the first cycle after it. A step
ends in the cycle in which lane 0 offers its last round: the first marker
round of Enter and of the recovery toward bonded mode, the marker round of
the new N of a Resize, the last marker round of a Leave, and the first frame
or idle round after PRBS off. Three changes cannot be seen at the ports, so
the bench keeps the larger figure until the next STATUS read with no step
running. The first PRBS round that ends PRBS on is not told apart from a
frame round, so 41 + N is kept in the bonded PRBS mode that follows. The end
of the recovery toward independent mode shows only in STATUS, so 5 is kept,
or 38 once MODE asks for bonded mode. A step that ``tgr_agg`` starts later
than the cycle after the MODE write is covered, because its figure is never
smaller than that of the mode it leaves. During a core reset of ``tgr_agg``
the bench takes 45, and after a marker round of another N than the one it
follows, 41 + N of that marker. A frame counts against the figure only when
its service block was taken on a chip lane after cycle ``R``, and the frames
from before the reset that arrive must be the first ones of its queue, in
order. A standalone instance whose frames the
bench decodes, which happens only in raw mode, is checked by the rule of
``tgr_top``: at most two frames, and none when its lane offers no block in
cycle ``R + 1``. The frames of a standalone instance in normal mode are not
decoded, because its blocks are compared with those of its chip twin, so no
survivor rule applies to it.

On its listed seed and on seeds 1 to 3 (``python3 dv/run_tests.py --seeds 3
quad_svc_reset``), every case of quad_svc_reset that is built to reach its
figure delivers exactly that figure: 3 in independent mode and after the
monitor backlog, 38 in Enter, 42, 43 and 45 bonded at N = 1, 2 and 4, 43 at
N = 2 with monitor frames, 37 in bonded PRBS mode, 43 and 45 during a Resize
from N = 2 and 4, 45 and 43 during a Leave from N = 4 and 2, 45 during PRBS on
at N = 4 and 41 during PRBS off. The case with monitor frames and no backlog
delivers 1. quad_svc_recovery delivers 37 frames in each of its four cases,
at N = 1, 2 and 4 alike, on its listed seed and on seeds 1 to 3.

quad_svc_recovery_indep resets the register files in the recovery toward
independent mode. On its listed seed and on seeds 1 to 3
(``python3 dv/run_tests.py --seeds 3 quad_svc_recovery_indep``) its nine
cases deliver 1 to 5 frames from before the reset against the figure of 5.
Three cases reach it on every seed run: the two with stalled lanes and one
single take, with the raw request set or cleared, and the one with stalled
lanes and monitor frames after the request is cleared. The two cases whose
frames are queued during the ``tgr_agg`` reset hold 3, because no event of
another instance keeps the request set. The held frames are exactly those
that had left the queue in every case that checks it. Once the
request is cleared, an instance leaves raw mode in the first cycle in which
its raw lane offers no block, and the recovery ends when the last raw block
has left the input stages. The test therefore holds the frames back with
stalled lanes, or on free-running lanes resets the register files a few
cycles after the request clears.
