Design review
=============

Before any RTL was written, concrete cases were worked through the design
and checked against the requirements, and a second pass over the design
followed later. Each row below is a fault shown with a concrete case, the
fix now in the design, and the test or run that covers it. Test names are
those of ``dv/tests.list`` (``make test``) unless stated. Where a covering
test does not exist yet, the row says so, and the known-issues list in the
README carries it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A core reset alone at BCID 300 with no BCR after it restarts the
       crossing counter at 0. Stamps are then converted in the wrong epoch
       and, once 512 crossings have passed, events carry another crossing's
       hits.
     - Data corruption
     - After a core reset the instance is unsynchronized until the first
       BCR. Records are judged late and counted and triggers are skipped
       until then. ``STATUS.SYNCED`` shows the state.
     - ``core_reset``
   * - R2
     - LATENCY 16 and WINDOW 4, a trigger one crossing before a BCR that
       activates LATENCY 500. Three crossings of its window never close, so
       its event blocks every later one and the skip queue overflows.
     - Data corruption
     - After a BCR that changes LATENCY or WINDOW, crossings keep closing on
       the old schedule for ``W_old - 1`` strobes, then pause or catch up.
     - ``latency_change`` (this case, with a served TRIG on the strobe
       before the BCR)
   * - R3
     - The prefetch empties the free list while the tail register still
       names an entry that is now a live sublist head, and a splice writes
       its link. Or a splice at the head races a prefetch read. Chains
       cross and entries are lost or allocated twice.
     - Data corruption
     - Explicit empty state. A splice writes the link of the free-list tail
       or, when the list is empty after the same cycle's pop, loads head and
       tail. The prefetch never reads the tail's link, and the splice write
       and the tail update happen in one cycle, so no write is pending.
     - Murphi models (``make model``); ``alloc``; ``listpath_full_splice``;
       bounded proofs of conservation and single allocation
       (``make formal``)
   * - R4
     - With the lane stalled, 32 served and 32 skipped triggers queued, a
       lost trigger takes a sequence number that no queue holds, and the
       event builder waits for it forever.
     - Hang
     - Only queued triggers take a sequence number. The next header carries
       the number of triggers lost since the previous header.
     - ``lost_triggers``
   * - R5
     - PRBS mode set in the middle of an event mixes PRBS payloads with hit
       words. Leaving PRBS mode or a core reset loses the scrambler history
       and garbles the start of the next event.
     - Data corruption
     - The mode changes only between events. The first block after leaving
       PRBS mode or after a core reset is an idle.
     - ``prbs``, ``reset_stalled``
   * - R6
     - With the lane stalled, one large event holds rows r0 to r3 while 31
       empty events finish. Trigger 33 is given row r0 again and overwrites
       a live row.
     - Data corruption
     - A served trigger keeps its credit until its trailer leaves the event
       builder, in trigger order. Admission also checks that the rows it
       newly needs are free. An assertion in ``tgr_expire`` checks that a
       close never writes a busy row.
     - ``big_event_stall``
   * - R7
     - Two walks in flight and one free buffer slot for the younger. All
       four group engines issue a read for it in one cycle, three results
       have nowhere to go and block the older walk.
     - Hang
     - Per-walk credits, taken by an engine before it issues a read, shared
       by the four engines.
     - ``overlap_stall``; ``walk``
   * - R8
     - After reset the walk reads the link of each chain's last entry, which
       was never written. Most such words decode as uncorrectable, so events
       are marked truncated with no fault present.
     - Target miss
     - The link of a list tail is never read, neither by the walk nor by the
       prefetch.
     - ``random_init``, ``hit_loss_12``
   * - R9
     - Fresh entries handed out in order all sit in one bank, so at LATENCY
       16 and WINDOW 1 the walk loses about a quarter of its reads to bank
       conflicts.
     - Minor
     - The bank is in the low bits of the entry index, and the allocator
       picks a pool entry whose bank differs from the walk's read bank.
     - ``listpath_rw_per_cycle`` (0.2 % to 0.4 % of walk reads lost)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The three copies of a configuration register have the same next-state
       logic, so synthesis merges them into one flop and the vote reduces to
       that flop. One upset then corrupts the value for good.
     - Data corruption
     - Each copy is its own instance marked ``keep_hierarchy`` with its
       register marked ``keep``.
     - ``prim`` (vote and scrub in RTL); ``make synth`` checks three copies
       of every bit of each voted register in the netlist (12
       ``tgr_tmr_reg`` instances in the RTL of ``tgr_top``)
   * - S2
     - An uncorrectable link cuts a free list while six records and a CLOSE
       wait in the group stream. The sixth record finds no entry and blocks
       the CLOSE, and every group stops closing.
     - Hang
     - The allocator drops the record at the head of its stream, counted in
       LOST_HITS, when its group has nothing allocatable and nothing on the
       way.
     - ``alloc``; ``listpath_flist_error``; ``flist_error``
   * - S3
     - At LATENCY 16 a record taken into a full skid buffer waits behind
       other ports while its crossing closes and is then judged late,
       although it arrived before the window closed.
     - Data corruption
     - Lateness is judged at the port handshake. The ingress holds the
       CLOSE marker of a crossing back until no record of that crossing is
       left inside it.
     - ``ingress``; ``close_edge``; ``random``
   * - S4
     - Two BCRs 20 crossings apart. A hit stamped 390 that drains 36
       crossings later is converted in the wrong epoch and lands in an event
       111 crossings away with no error.
     - Data corruption
     - The instance tracks four BCR epochs and resolves a stamp in the
       newest epoch that holds it. A stamp that no tracked epoch holds is
       judged late and counted, and a trigger whose window leaves the
       tracked epochs is skipped, so nothing is misplaced.
     - ``bcid_wrap``; ``ingress``; ``trig``
   * - S5
     - The last entry of a linked free list is the tail, whose link is never
       read, so it can never join the pool. At 35 hits per crossing a group
       is left with one free entry, a record waits for it, and the closes
       behind the record never come.
     - Hang
     - The tail joins the pool without a link read, and the list becomes
       empty in the same stage where a splice chooses between a link write
       and loading head and tail.
     - Murphi models; ``alloc``; ``listpath_full_splice``
   * - S6
     - The active LATENCY and WINDOW are single registers. An upset of
       LATENCY bit 8 turns 500 into 244, closes 256 crossings early and
       frees their hits before their triggers arrive.
     - Data corruption
     - The active values are held in voted, scrubbed triple registers like
       the programmed ones, loaded at core reset and at BCR.
     - ``trig`` (upset of an active LATENCY copy repaired, close schedule
       unchanged); ``make synth`` (three copies of each active value in
       the netlist); ``scrub`` (upset of a programmed copy repaired)

Model checks
------------

The two Murphi models of the list protocol (``make model``) found these
cases before the list units were written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Fresh entries used up, the pool empty and one entry left on the free
       list, which is its tail. The prefetch never reads a tail's link, so
       the entry never joins the pool. The record at the stream head waits,
       the drop rule does not apply because the list is not empty, and the
       close that would return entries is stuck behind it.
     - Hang
     - The one-entry list hands its entry to the pool without a link read
       (same fix as S5).
     - Both models; ``alloc``; ``listpath_full_splice``
   * - M2
     - An append and a close of the same crossing two cycles apart. The
       close reads the directory slot in the cycle the append writes it and
       gets the old, empty value, and the append has already left the
       pipeline, so nothing forwards it. The entry is lost.
     - Data corruption
     - The modify stage also forwards from a register holding the slot
       written in the previous cycle.
     - ``group_pipeline`` model; ``bucket_random`` (append then close 1
       to 4 cycles apart); ``listpath_close_cycle``

Implementation review
---------------------

After the units had been laid out, the unit constraints were checked
against the timing that an assembled top needs, from the routed port
reports of the units with ``make -C syn pnr-sta`` and ``make -C syn
boundary``. ``tgr_top`` itself has not been laid out.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - Port setup was timed from the ideal edge with the unit's own tree
       propagated, while input hold was timed from a flop of the unit. A
       chain from ``tgr_bucket.o_lnk_next`` into ``tgr_alloc`` was charged
       the 510 ps insertion delay of the bucket's link RAM macros and
       credited up to 899 ps at the allocator's flops. Under the top-level
       tree that the hold constraint assumes, which balances the registers
       of both units, neither is paid or given, so a chain that ends at a
       unit with a long tree can pass the unit-boundary check by up to
       899 ps more than it has. The same error failed ``tgr_bucket`` by
       149.7 ps on outputs that have room.
     - Timing failure in silicon
     - Every port delay, setup and hold, is timed from the clock at one
       reference flop of the unit, and output hold holds 50 ps past it.
       The top-level tree must balance the reference flops of all units
       within 50 ps, which ``make -C syn boundary`` subtracts from every
       chain.
     - ``make pnr`` (every unit under the new constraints);
       ``make -C syn pnr-sta`` (reference and register clock latencies);
       ``make -C syn boundary`` (chains with the skew allowance), which
       showed the case: four chains from ``tgr_bucket.o_lnk_double``
       through ``tgr_alloc`` failed by up to 858.9 ps (see I2)
   * - I2
     - Under the constraints of I1, the uncorrectable flag of a link read
       left ``tgr_bucket`` 1,261 ps after the reference clock, through the
       link RAM macro, the word select and the SECDED decoder, and
       ``tgr_alloc`` needed another 885 ps to its free-list cut. Four
       chains failed, the worst by 858.9 ps, from the flag through the
       cut to ``tgr_bucket.i_sw_valid``.
     - Timing failure in silicon
     - The link response leaves ``tgr_bucket`` from flops, two cycles
       after the read. ``tgr_alloc`` keeps two prefetch reads in flight,
       every read after the first follows the latest response inside the
       bucket, and reads behind an uncorrectable pointer are squashed and
       not performed. A walk chain steps every fourth cycle, and the walk
       engine interleaves chains.
     - ``alloc_stream`` (one allocation a cycle per group for 2,500
       cycles); ``alloc``; ``bucket_random``; ``walk``; the list-path
       tests and proofs; ``group_pipeline`` model; ``walk_rate``;
       ``make -C syn boundary`` (the chain from ``bucket.o_lnk_double``
       through ``tgr_alloc`` to ``csr.i_inc`` has a margin of +387.8 ps on
       release 1.1 and +201.7 ps on release 2.0)
   * - I3
     - With the two reads in flight of I2, ``o_pf_valid`` of
       ``tgr_alloc`` compares the list length with a bound that depends on
       the reads in flight and the pool room with the pool count plus those
       reads. It leaves the routed unit up to 879 ps after the reference
       clock, and with the 1,028 ps that ``tgr_bucket`` takes from
       ``i_pf_valid`` to its link RAM macros, group 3 misses by 24.8 ps.
     - Timing failure in silicon
     - ``o_pf_valid`` leaves from a flop whose next value is the request
       rule applied to the next cycle's list length, reads in flight, pool
       room and cut wait. The late grant and walk bank check only select
       among outcomes decided ahead. ``a_pf_valid_ahead`` checks that the
       flop equals the old rule in every cycle.
     - ``alloc_stream``; ``listpath_appends``; ``listpath_rw_per_cycle``;
       ``group_pipeline`` model; ``make formal-deep`` (cover
       ``f_pf_taken``); ``make -C syn boundary`` (a margin of +604.7 ps on
       release 1.1 and +545.6 ps on release 2.0)

Bonded shared lanes
-------------------

Before the RTL of ``tgr_agg`` and ``tgr_quad`` was written, their design
was checked against the requirements with concrete cases in the same way.
Row B6 was found later, by the load tests of ``tgr_quad``, and row B7 by the
boundary check of the routed units.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Independent to bonded with N = 2 in mid-traffic. Lane scramblers
       loaded with all ones at the switch no longer match the receivers'
       descramblers, which hold the instances' last 58 bits, so the marker
       round is misread and frames are lost until the next one. A change
       of N fails the same way.
     - Data corruption
     - A lane scrambler always holds the last 58 payload bits sent on its
       lane, whatever produced them, and no mode change reloads it. Only a
       lane that was off, or every lane after a core reset of ``tgr_agg``,
       starts with an idle round.
     - ``agg_mode_change``; ``agg_bond``; ``quad_mode_changes``
   * - B2
     - Bonded, N = 1, idle chip, one trigger at WINDOW 4. Frames are not
       interleaved, so the fourth header leaves about 144 cycles after the
       first, and 120 cycles cannot hold for every header on a shared lane.
     - Target miss
     - The instance keeps 120 cycles at its own port in raw mode. On the
       bonded lanes the first header of a trigger must leave within 120
       cycles, and each later one within 120 cycles plus the slots of the
       frames ahead of it.
     - ``quad_latency``; ``quad_raw_latency``
   * - B3
     - Bonded N = 4 to independent in mid-traffic. Nothing marks the
       switch, lane skew brings each lane to the receiver at another time,
       and the receiver joins blocks of unrelated streams into frames.
     - Data corruption
     - Bonded mode ends with a last marker round on every active lane, and
       each lane switches at its own last marker. A change of N sends a
       last marker round for the old N and a marker round for the new one.
     - ``agg_mode_change``; ``quad_mode_changes`` (lane skew of 0 to 7
       blocks)
   * - B4
     - Instance 2 held in core reset while MODE goes to bonded. It offers
       no block, so its raw state is never seen, the lanes never switch and
       the other three instances skip triggers for as long as it stays in
       reset. An instance left in PRBS mode blocks the change the same way.
     - Hang
     - ``tgr_top`` shows the lane mode in force on ``o_lane_raw``, equal to
       the request during its core reset, and the raw request wins over
       PRBS. The lanes switch when all four levels show the new mode.
     - ``quad_held_reset``; ``quad_prbs_hold``; ``lane_raw``
   * - B5
     - Core reset of ``tgr_agg`` while bonding is entered and instance 2
       still sends scrambled blocks. Restarted bonded, ``tgr_agg`` takes the
       scrambled blocks as raw, and a scrambled trailer type can open a
       false frame. The reverse case sends raw blocks unscrambled.
     - Data corruption
     - Every source is routed by its mode level, never by the MODE
       register. After a core reset of ``tgr_agg`` every lane sends an idle
       round, all instances are taken to raw mode, scrambled blocks are
       dropped until their instance shows raw, and the change sequence runs
       toward the mode in the register file.
     - ``agg_core_reset``; ``quad_agg_reset``
   * - B6
     - Bonded, N = 1, 3 hits per crossing per instance, one trigger per 20
       crossings, WINDOW 4. The design before its RTL priced a hit at 0.5
       data blocks, but the event format costs about 0.69 (31,726 data
       blocks for 46,052 hits), so four events bring about 41 blocks per
       trigger for 40 slots. Trigger bursts fill the 32-entry trigger
       queues and 9 to 33 triggers per instance are skipped on two of
       three seeds.
     - Target miss
     - The N = 1 load point is 2 hits per crossing per instance, about 30
       blocks per trigger or 75 % of the lane. The targets give the cost
       per hit they rest on. The runs at 3 hits stay in the suite, and the
       two that skip are listed as known misses.
     - ``quad_load_n1`` on three seeds; ``quad_load_n1_hits3`` on three
       seeds
   * - B7
     - A core reset of an instance, arriving at its 625 ps input budget,
       runs through the reset logic of ``tgr_lane`` and the routing of
       ``tgr_agg_src`` into the lane registers of ``tgr_agg_bond`` in the
       same cycle, and through the source ready back into ``tgr_lane`` and
       ``tgr_csr``. The design before its RTL passed an instance block to
       its lane through one register stage, and 16 chains of the routed
       units missed 480 MHz by up to 488.9 ps.
     - Target miss
     - Every block enters ``tgr_agg`` through an input stage of two
       registers whose ready comes from a flop, and each level is seen
       through the stage in step with the blocks. The resets are kept out
       of the independent path, so a scrambled block already taken is still
       sent at an instance reset, and raw blocks in the stage are dropped.
       An independent lane has two register stages.
     - ``make -C syn boundary``; ``agg_stage_reset_independent``;
       ``agg_stage_reset_bonded``; ``agg_stage_ready``;
       ``agg_stage_mode_change``; ``agg_independent_latency``;
       ``quad_cut_held``; ``make formal`` (``agg_in_prove``)

Fine time and time gate
-----------------------

Before the RTL of the fine time and the time gate was written, their design
was checked against the requirements by working cases through the new
settings, the gate and the event format, and through their joins with the
instance and the bonded lanes.

.. list-table::
   :header-rows: 1
   :widths: 6 40 12 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - WINDOW 4, GATE_START 0 and GATE_LENGTH 1,024, meant to keep every
       hit. A 10-bit compare wraps the end of the gate to 0 and every event
       arrives empty. A gate of 512 from 768 wraps to 256 and keeps nothing
       instead of times 768 to 1,023.
     - Data loss
     - The end of the gate is taken in 11 bits and reaches 2,047.
       GATE_LENGTH is an 11-bit field, and the compare is an 11-bit window
       test.
     - ``fine_gate_edges``; ``fine_gate_full``; ``walk_gate``
   * - F2
     - The fine time sent with no gate at 12 hits per crossing and WINDOW
       4. A trigger then costs about 40 blocks, so at one trigger per 21
       crossings the lane is 96 % to 98 % loaded and random triggers
       overflow the trigger queue.
     - Target miss
     - The specification states the limit with the fine time and no gate
       at the load of the release 1.0 operating point, one trigger per 24
       crossings with monitor frames off.
     - ``lane_load_fine_24`` on three seeds
   * - F3
     - The header flags placed in bits that the instance leaves zero,
       among them ``P[51:50]``, where ``tgr_agg`` writes the source in
       bonded mode. Source 1 would then show the fine time on an event
       without it, and the receiver would decode every hit wrongly.
     - Data corruption
     - The flags are ``P[52]`` (fine time sent) and ``P[53]`` (gate
       applied), clear of the source field.
     - ``quad_load_n1_gate``, ``quad_load_n2_gate`` and
       ``quad_load_n4_gate`` on three seeds
   * - F4
     - The direction of the crossing offset was not restated for the hit
       time. With offset 0 at the newest crossing, a gate of 200 to 311
       would keep two slices 1.6 crossings apart.
     - Minor
     - Offset 0 is the oldest crossing of the window, as the event format
       already numbers it, so the hit time runs forward across crossing
       boundaries.
     - ``fine_gate_boundary``
   * - F5
     - GATE_LENGTH reset to 0, which is out of its range, so setting GATE
       alone gated every hit.
     - Minor
     - GATE_LENGTH resets to 1,024.
     - ``fine_gate_alone``; ``csr``
   * - F6
     - A trigger skipped at strobe ``s`` with SEND clear, then a BCR at
       ``s + 1`` that sets SEND. The skip queue held no settings, so the
       skipped header would show SEND set.
     - Minor
     - Each skip-queue entry carries the two flags of its trigger's strobe.
     - ``fine_bcr_change``; ``trig``
   * - F7
     - The lane budget left out the padding of the last data block of each
       frame. At ``N`` = 1 a frame of about 8 hits costs about 9 blocks, so
       the fine time with no gate takes about 36 of 40 slots, too close
       for random triggers.
     - Minor (budget)
     - The budget counts half a block per frame, and the bonded load
       points with the fine time run with the gate of 512 from 256.
     - ``quad_load_n1_gate``, ``quad_load_n2_gate`` and
       ``quad_load_n4_gate`` on three seeds
   * - F8
     - The lane-efficiency point with the gate named GATE_LENGTH 512 but
       not GATE_START, so the kept fraction was open (a start of 768 keeps
       a quarter of the window).
     - Minor
     - GATE_START 256 is named.
     - ``lane_efficiency_gate`` on three seeds
