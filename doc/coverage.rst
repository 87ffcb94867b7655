Code coverage
=============

Code coverage shows which lines and branches of the RTL the tests reach. You
measure it with ``make coverage``, which calls ``dv/coverage.sh``. The script
builds every testbench named in ``dv/tests.list`` with Verilator coverage
enabled, runs every test, merges the coverage data and scores the files under
``rtl/``. Testbench files are not scored.

The target passes when all of the following hold:

* total line coverage of the RTL is at least 90 %;
* total branch coverage of the RTL is at least 90 %;
* every cover point in the test plan is hit at least once;
* every test passes and writes its coverage data.

Each of these is one item in the closing line ``N passed, M failed``. A missing
tool, a failed build, a test that fails or times out, a line of the merged
database that cannot be read and a missing report all count as failed items.
The script exits non-zero when any item fails.

Running
-------

You run ``make coverage`` from the top of the tree. The builds run in
parallel, two compile jobs each, and the tests run with one job per core. Set
``JOBS`` in the environment to use fewer cores. On 8 cores the whole target
takes about 6 minutes.

==================================  ==========================================
Output in ``build/coverage``        Content
==================================  ==========================================
``merged.dat``                      coverage of every test, merged with
                                    ``verilator_coverage --write``
``annotate/``                       annotated sources from
                                    ``verilator_coverage --annotate``
``missed.txt``                      RTL lines and branch arms never reached
``logs/NAME.log``                   output of each test
``logs/NAME.status``                pass or failure reason of each test
``obj/``                            one build per testbench and file list
==================================  ==========================================

How coverage is measured
------------------------

Every testbench is built with the flags of ``dv/run_tests.py``
(``--binary --timing --assert --x-initial unique --x-assign unique``,
``-CFLAGS -O1``) plus ``--coverage-line --coverage-user``. Each test runs with
the seed and plusargs of its list entry and ``+verilator+rand+reset+2``.

Any ``+crossings`` value above 20,000 is capped at 20,000, so every entry
of the list with a longer run takes 20,000 crossings here. These are
``hit_loss_12``, ``hit_loss_20``, ``hit_loss_12_fine`` and
``hit_loss_20_fine`` with their extra seeds, which the list runs for
200,000 crossings, and ``lane_efficiency_op``, ``lane_efficiency_gate`` and
``lane_load_fine_24`` with their extra seeds, which it runs for 50,000.
Their full-length runs belong to ``make test``.

Verilator line coverage places two kinds of point in the RTL. A block point
counts how often a group of statements ran, and a branch point counts each arm
of an ``if``, a ``case`` or a ``?:``. The script folds the points of every
instance and every testbench together, so a point is reached when any test
reaches it in any instance. The figures are:

* line coverage, over the source lines spanned by block and branch points. A
  line is reached when every block and arm that contains it ran at least
  once.
* branch coverage, over all branch points.

Note that continuous assignments carry no block point. Only the ``?:`` arms
inside them are counted. Toggle and expression coverage are not collected.
``tgr_alloc.sv``, ``tgr_bucket.sv``, ``tgr_pkg.sv`` and ``tgr_agg_pkg.sv`` hold no procedural code
or branch and have no points.

Results
-------

On this tree, ``make coverage`` over the 210 tests of ``dv/tests.list``, in
its ``.ci/run``, gave 2,703 of 2,731 lines (99.0 %) and 872 of 876 branch
arms (99.5 %), with every one of the 41 cover points of the test plan hit
and every item passed.

The figures per file below come from an earlier run of ``make coverage``,
in the ``.ci/run`` before release 1.1 was named, over the 147 tests of that
time. Every test passed except the two listed as known, whose coverage is
counted too. The scores per file of release 2.0 are not recorded in the
repository.

==============================  ==================  ==================
File                            Lines               Branch arms
==============================  ==================  ==================
``prim/tgr_fifo.sv``            24/24 (100 %)       14/14 (100 %)
``prim/tgr_ram_1r1w.sv``        29/29 (100 %)       12/12 (100 %)
``prim/tgr_ram_1rw.sv``         8/8 (100 %)         6/6 (100 %)
``prim/tgr_rr_multi.sv``        34/35 (97.1 %)      13/14 (92.9 %)
``prim/tgr_secded_dec.sv``      20/26 (76.9 %)      4/4 (100 %)
``prim/tgr_secded_enc.sv``      14/20 (70.0 %)      4/4 (100 %)
``prim/tgr_skid.sv``            31/31 (100 %)       8/8 (100 %)
``prim/tgr_tmr_copy.sv``        5/5 (100 %)         2/2 (100 %)
``prim/tgr_tmr_reg.sv``         1/1 (100 %)         2/2 (100 %)
``tgr_agg.sv``                  23/23 (100 %)       4/4 (100 %)
``tgr_agg_bond.sv``             151/157 (96.2 %)    25/26 (96.2 %)
``tgr_agg_csr.sv``              68/68 (100 %)       12/12 (100 %)
``tgr_agg_in.sv``               42/42 (100 %)       20/20 (100 %)
``tgr_agg_lane.sv``             116/116 (100 %)     34/34 (100 %)
``tgr_agg_merge.sv``            46/46 (100 %)       18/18 (100 %)
``tgr_agg_mode.sv``             140/140 (100 %)     24/24 (100 %)
``tgr_agg_src.sv``              122/122 (100 %)     42/42 (100 %)
``tgr_alloc_group.sv``          139/139 (100 %)     66/66 (100 %)
``tgr_bucket_group.sv``         103/109 (94.5 %)    48/48 (100 %)
``tgr_csr.sv``                  103/103 (100 %)     28/28 (100 %)
``tgr_enc.sv``                  126/126 (100 %)     28/28 (100 %)
``tgr_evb.sv``                  87/89 (97.8 %)      30/30 (100 %)
``tgr_expire.sv``               115/115 (100 %)     48/48 (100 %)
``tgr_ingress.sv``              105/105 (100 %)     24/24 (100 %)
``tgr_ingress_port.sv``         70/70 (100 %)       14/14 (100 %)
``tgr_ingress_stream.sv``       23/23 (100 %)       8/8 (100 %)
``tgr_lane.sv``                 112/112 (100 %)     37/38 (97.4 %)
``tgr_quad.sv``                 9/9 (100 %)         2/2 (100 %)
``tgr_top.sv``                  16/16 (100 %)       none
``tgr_trig.sv``                 102/102 (100 %)     40/40 (100 %)
``tgr_trig_queue.sv``           105/106 (99.1 %)    41/42 (97.6 %)
``tgr_trig_time.sv``            113/113 (100 %)     36/36 (100 %)
``tgr_walk.sv``                 193/193 (100 %)     70/70 (100 %)
``tgr_walk_engine.sv``          98/98 (100 %)       38/38 (100 %)
**Total**                       2493/2521 (98.9 %)  802/806 (99.5 %)
==============================  ==================  ==================

Lines not reached
-----------------

No line or branch is excluded, and no waiver file is used. Every point that
was never reached is counted as missed. The points below were missed in the
run before release 1.1. Release 2.0 leaves the same numbers unreached, 28
lines and 4 branch arms, but its list of missed points is not recorded in
the repository.

==============================  ==========  ==================================
File                            Lines       Reason
==============================  ==========  ==================================
``prim/tgr_secded_dec.sv``      16 to 22    constant function that sizes the
                                            parity, evaluated at elaboration
``prim/tgr_secded_enc.sv``      14 to 20    as above
``tgr_bucket_group.sv``         38 to 44    as above
``prim/tgr_rr_multi.sv``        36          clamp of a grant limit above the
                                            largest number of grants, the
                                            ``?:`` then arm
``tgr_trig_queue.sv``           138         clamp of the reference count,
                                            the ``?:`` then arm
``tgr_evb.sv``                  192, 193    ``default`` arm of the state
                                            ``case``
``tgr_lane.sv``                 262         implicit ``else`` after the
                                            header and trailer checks of a
                                            control block
``tgr_agg_bond.sv``             53 to 55,   arms of the functions that map a
                                61 to 63    lanes code, called only from
                                            continuous assignments, which
                                            carry no block point
``tgr_agg_bond.sv``             274         ``else`` arm of the saturating
                                            count of rounds since the last
                                            marker round
==============================  ==========  ==================================

The constant functions run only during elaboration, so no test can reach
them. The lanes-code functions of ``tgr_agg_bond`` run in every test of the
bonded lanes, but their arms are not counted. The clamps, the saturating
count and the ``default`` arm are defensive, and no test has been written
to drive them.

Cover points
------------

The top-level testbench prints its cover counters at the end of every test, in
lines of the form ``NAME: cover: LABEL N, LABEL N``. The script sums each
label over all tests. A cover point of the test plan is mapped to one or more
labels in ``dv/coverage.sh``, and it passes when their sum is at least one. A
cover point whose labels no test prints fails, as does a cover point in the
test plan that has no mapping. Cover properties in the RTL are read from the
merged database under their own labels.

The test plan (Cover points in ``doc/test_plan.rst``) lists the 41 cover
points of release 2.0 with their tests, and ``dv/coverage.sh`` maps each to
its labels. The table below holds the 32 points of the run before release
1.1 and their hits in that run. The hits of release 2.0 are not recorded
point by point, and the nine points added since, the fine-time points and
``Two frames held on a raw lane at a reset``, are not in it.

=====================================================  =========================  ===========
Cover point                                            Label                      Hits
=====================================================  =========================  ===========
Record taken in the closing strobe's cycle             stored at close            1,101
Record taken in the cycle after the closing strobe     late after close           1,076
Record late by its stamp (unresolved or unsynced)      late unsynced,             123,550
                                                       late unresolved
Trigger skipped before synchronization                 skip unsynced              493
Trigger skipped because its window is closed           skip closed                4,444
Trigger skipped for capacity                           capacity skip              2,476
Trigger lost with the skip queue full                  lost                       2,224
Close schedule kept for the old values after a BCR     old-schedule closes        532
Two BCRs 20 crossings apart                            close BCR pairs            341
Stamp resolved in an older epoch                       older epoch                225,528
Calibration trigger and TRIG on one strobe             calibration with TRIG      41
CAL while a calibration trigger is armed               CAL ignored                293
Readback frame                                         readback frames            6,159
Every group out of entries                             groups out of entries      213
Single-bit link error corrected in a walk              corrected events           16
Uncorrectable link error in a walk                     uncorrectable walks,       7
                                                       truncated events
Uncorrectable link error in a free list                free-list errors           5
Link read discarded behind a free-list cut             reads behind a free-list   2
                                                       cut
COUNTER_CLEAR while counters increment                 clears while counting      18
READBACK refused with four frames queued               readbacks refused          958
Readback frame of every readable register              all registers read back    82
Monitor frames cycling through the counters            monitor frames             3,121
CAL on the strobe where the calibration trigger fires  CAL on firing strobe       8
ECR on the strobe where the calibration trigger fires  ECR on firing strobe       6
ECR directly before and after a TRIG                   ECR next to TRIG           95
Configuration copy repaired, also on a BCR strobe      repairs on BCR             1
Served trigger open across a BCR raising LATENCY       served across a LATENCY    1
                                                       raise
PRBS mode entered and left                             PRBS exits                 245
First block after a core reset                         first blocks after reset   696
Late record taken in the cycle before a core reset     late before reset          908
Readback frame dropped at a register-file reset        frames dropped at a        20
                                                       register-file reset
Held frame sent after a register-file reset            old frames after a         2
                                                       register-file reset
=====================================================  =========================  ===========

Because the interface specification gives truncation as the only outcome of
an uncorrectable link error in a walk, and the scoreboard rejects truncated
events in every other test, ``truncated events`` is accepted for that point.

In that run ``make coverage`` passed every one of its items, the cover
points above included.

The RTL holds three cover properties, all in ``tgr_alloc_group.sv``. Their
hits below are those of the same run before release 1.1.

======================  ==========
Cover property          Hits
======================  ==========
``c_cut_wait``          51
``c_squash``            33
``c_read_each_cycle``   1,792,902
======================  ==========
