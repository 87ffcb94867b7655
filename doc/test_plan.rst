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
after a BCR that changes LATENCY or WINDOW) and decides for each trigger
whether it must be served, must be skipped, or may be skipped for lack of
capacity. Capacity cannot be predicted from the ports, so the model bounds it.
A trigger must be served when fewer than 32 earlier possibly served triggers
have not yet reached the lane and their windows, together with its own, span
at most 128 crossings. A trigger may be lost only when at least 32 earlier
possibly skipped triggers are still waiting. Capacity skips and losses are
accepted only in tests that stall the lane.

At the end of every test the triggers stop, the matrix drains and the counters
are read over APB and compared with the model's tallies. Each test prints its
progress and ends with the line ``NAME: N passed, M failed``, where N and M
count checks. A test also fails when the watchdog sees no event data for 40,000
cycles while events are due and the lane is free.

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
bcid_wrap          Four BCID wraps, BCRs at irregular intervals including two
                   20 crossings apart, triggers in flight across every BCR.
core_reset         Core reset alone in mid-traffic. A strobe (ECR) and
                   records are offered in the first cycle after it and must
                   be taken. Until the next BCR every record is late and every
                   trigger skipped, and STATUS.SYNCED is clear. After the BCR
                   events are exact.
apb_reset          Register-file reset alone in mid-traffic, an APB read in
                   the first cycle after it. Registers read their defaults,
                   the core keeps its active LATENCY and WINDOW until the next
                   BCR, events stay exact.
overlap_stall      Two triggers one crossing apart share three crossings of a
                   WINDOW 4 while the lane is stalled. Both are served and
                   exact after release.
latency_change     LATENCY 16 to 500 and back at BCRs with triggers in flight.
                   Every trigger yields one event, none is lost.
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
                   counted in LOST_HITS and not in LATE_HITS.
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
ecr_l1id           A script of about 400 strobes with TRIG, ECR and NOP,
                   including ECR right after TRIG, two ECRs in a row and TRIG
                   right after ECR. Every header carries the L1ID counted by
                   the test from the script.
scrub              One copy of LATENCY upset for one cycle, once in a quiet
                   cycle and once in the cycle of a BCR strobe that loads a
                   new LATENCY. The copy is repaired, LATENCY reads the
                   programmed value, SCRUBBED counts each upset once, and the
                   events follow the programmed LATENCY.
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

The figures below were measured by ``make test``. The efficiency figures come
from the tests lane_efficiency_op, lane_efficiency_op_seed2 and
lane_efficiency_op_seed3.

====  ==========  ==============  =============  =======  ====  ======
Seed  Efficiency  Blocks counted  Most triggers  Skipped  Lost  Result
                                  waiting
====  ==========  ==============  =============  =======  ====  ======
28    96.94 %     84,211          14             0        0     pass
29    96.94 %     84,701          16             0        0     pass
30    96.92 %     86,997          17             0        0     pass
====  ==========  ==============  =============  =======  ====  ======

"Blocks counted" are the blocks taken while event data waits.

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
* the counters agree with the model's tallies at the end.

Cover points
------------

=====================================================  ======================
Cover point                                            Tests
=====================================================  ======================
Record taken in the closing strobe's cycle             close_edge
Record taken in the cycle after the closing strobe     close_edge, late_rule
Record late by its stamp (unresolved or unsynced)      core_reset
Trigger skipped before synchronization                 core_reset
Trigger skipped because its window is closed           latency_change
Trigger skipped for capacity                           lost_triggers,
                                                       big_event_stall
Trigger lost with the skip queue full                  lost_triggers
Close schedule kept for the old values after a BCR     latency_change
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
Monitor frames cycling through the counters            monitor
CAL on the strobe where the calibration trigger fires  cal_trigger
ECR on the strobe where the calibration trigger fires  cal_trigger
ECR directly before and after a TRIG                   ecr_l1id
Configuration copy repaired, also on a BCR strobe      scrub
PRBS mode entered and left                             prbs
First block after a core reset                         every test
=====================================================  ======================

Known limits
------------

The link_error test needs the hierarchical path of a link word, set with the
``TGR_LINK_WORD`` macro in ``dv/tb/tb_paths.svh``. While the macro names its
placeholder the test cannot inject the fault, and it fails.

The buffer_full test counts a crossing as out of entries when LOST_HITS rose
and LATE_HITS did not since the previous crossing. The ports cannot show
which group ran out, so the count relies on the hits being spread evenly over
the groups at 40 hits per crossing. hit_loss_20 lost no record over 20,000
crossings, so the loss accounting of that test is checked only against zero.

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

The single_error, flist_error, flist_phantom and scrub tests write into the
design through the hierarchical paths of ``dv/tb/tb_paths.svh``
(``TGR_LINK_WORD`` and ``TGR_LATENCY_COPY0``). The upset of scrub is a value
written into the copy for one cycle, not a ``force``, so that exactly one
repair is expected.

The specification gives no latency between an event at a port and its count,
and a clear that wins over an increment of the same cycle cannot be told
apart at the ports from an increment that lands one cycle later. The
counters_clear test therefore bounds each reading after a clear by the late
records taken from 32 cycles before the clear to the read, and by those taken
from the clear to 32 cycles before the read. A clear that an increment
blocks, or that leaves the old count, fails the bound.

The ports cannot show whether the discarded read of flist_phantom was issued
in a group, because it is issued only when the prefetch pool has room for a
second entry. The test sends no trigger and runs at 40 hits per crossing, so
that every pool drains at close to one entry a cycle when its free list is
first read. The list-path test listpath_flist_phantom counts the discarded
reads at the allocator and fails when none was issued.

The first block after PRBS mode cannot be decoded, because the receiver's
descrambler has only PRBS history. The testbench checks that it is a control
block and decodes from the next block on.

Because the specification leaves the BCID and the L1ID undefined after a core
reset, the model does not check the BCID of a header until the first BCR, nor
the L1ID until the first ECR. Every test sends an ECR before its first trigger.
