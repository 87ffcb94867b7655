Mutant testing
==============

Mutant testing checks that the unit tests notice a wrong line of RTL. Each
mutant is a deliberate test bug: one line of a unit is changed in a private
copy of the tree, the unit's test is run on that copy, and the test is
expected to fail. The product RTL is never changed, and no switch in the RTL
selects a mutant.

The mutants are kept in ``dv/mutants/mutants.tsv``. The table is drawn once
by ``dv/mutants/draw.py`` and committed before any run. A row is removed only
if its mutant does not build or its line no longer exists, and a later draw
only adds rows. A row whose line is
gone is replaced with ``draw.py --append --replace <id>``, which draws one new
line of the same unit and kind under the next free id. When an edit rewrites
a whole block, the rows of the removed lines leave without a replacement, and
the changed lines are drawn with ``--since`` instead. The ids of removed rows
are never given again.

Drawing the table
-----------------

``draw.py`` reads every ``rtl/tgr_*.sv`` file except ``tgr_pkg.sv`` and
``tgr_top.sv``. The primitives in ``rtl/prim`` are excluded. A file belongs to
the unit named by the first word after ``tgr_`` (``tgr_walk_engine.sv``
belongs to ``walk``).

A line is a candidate when it is a statement inside an ``always`` block or an
``assign`` and at least one operator below applies to it. Comments,
declarations, port lists, instances, ``for`` headers, ``case`` headers,
``begin``/``end`` lines, lines that call system functions and everything
inside the ``ifndef SYNTHESIS`` assertion section are skipped. A candidate is
a control line when it holds a condition (``if``, a case item, ``?:``, ``&&``,
``||``, ``==``, ``!=``, ``<``, ``>``) or names a valid, ready or state signal.
Every other candidate is a datapath line.

Half of the mutants are drawn from the control lines and half from the
datapath lines. Each half is shared among the units in proportion to their
candidate lines, with at least one line for every unit. The lines of a unit
are picked with ``shuf --random-source=<(yes SEED) -n COUNT``, so the same
RTL and seed always give the same table.

Each drawn line gets the first operator of the list that applies to it. The
search starts at the operator whose position equals the row number (modulo
the length of the list), so that the mix of operators varies along the table.

=============  ===================================================
Operator       Change
=============  ===================================================
eq_ne          ``==`` and ``!=`` are swapped
and_or         ``&&`` and ``||`` are swapped
lt_le          ``<`` and ``<=`` (comparison) are swapped
gt_ge          ``>`` and ``>=`` are swapped
add_sub        binary ``+`` and ``-`` are swapped (not in an index)
inc_zero       an added or subtracted ``1`` becomes ``0``
invert         an ``if`` condition or a one-bit right-hand side is
               wrapped in ``!(...)``
const          ``1'b0`` and ``1'b1`` are swapped
drop_term      one operand of ``&&``, ``||``, ``&`` or ``|`` is removed
swap_arms      the two arms of ``?:`` are swapped
fill           ``'0`` and ``'1`` are swapped
=============  ===================================================

Only the first match on the line is changed. You can draw the table with the
following command, which refuses to overwrite an existing table::

    python3 dv/mutants/draw.py --seed 1 --count 30

To add units that were not ready at the first draw, give ``--append`` and
``--units "NAME ..."``. Units that already have rows are never drawn again.
An added draw shares ``--count`` over every unit, drawn or not, and writes
rows only for the new units, so a new unit gets the part of the 30 that a
draw of the whole tree would give it. The first draw gave 30 rows to the ten
units of ``tgr_top``. The ``agg`` and ``quad`` units were added with the
following command, which gave them 5 and 2 rows, so the table holds 37::

    python3 dv/mutants/draw.py --append --seed 1 --count 30 --units "agg quad"

A file that is added to a unit after the unit was drawn is drawn with
``--append --files "PATH ..."``. The file is counted as a unit of its own
when ``--count`` is shared, so it gets the part of the count that its
candidate lines give it, with at least one line of each kind it has. Its rows
take the next ids, and the rows of its unit are kept. The input stage
``rtl/tgr_agg_in.sv`` was added to ``agg`` after that unit was drawn. Its row
was drawn with the seed and count of the earlier added draw::

    python3 dv/mutants/draw.py --append --seed 1 --count 30 --files rtl/tgr_agg_in.sv

The stage has 21 candidate lines, and all of them are control lines. Its
datapath lines only move blocks and marks between registers, and no operator
applies to them. The 21 lines are too few of the 775 control candidates of the
tree for a share of the 15 control rows, so the stage got the one row of the
minimum, ``m39``, and no datapath row. The table holds 38 rows.

A unit that already has rows gets new rows when its RTL is changed. These
rows are drawn with ``--append --since REV``, which takes only the candidate
lines that ``git diff REV`` shows as added or changed, in units with or
without rows. Lines that already have a row are skipped, and ``--count`` is
shared over the changed lines alone. The fine time and the time gate changed
seven units (``ingress``, ``alloc``, ``trig``, ``walk``, ``evb``, ``enc`` and
``csr``). Their rows ``m40`` to ``m52`` were drawn from the lines changed
since ``9733950``, the last commit before those edits::

    python3 dv/mutants/draw.py --append --seed 1 --count 13 --since 9733950 \
        --units "ingress alloc trig walk evb enc csr"

The changed lines hold 20 control and 23 datapath candidates. A count of 13
gives each unit one control row and one datapath row. ``alloc`` has no changed
datapath candidate, so it got one row. The table held 51 rows.

Gated hits were later dropped in the walk engines instead of the event
builder, and ``GATED_HITS`` was made to add up to four gated hits a cycle and
to saturate. That edit removed the lines of six rows, listed under Results.
The rows ``m53`` to ``m62`` were drawn from the lines of ``walk``, ``evb``
and ``csr`` changed since ``7be0c20``, the last commit before the edit. The
draw was made before the six rows were removed, so that their ids are not
given again::

    python3 dv/mutants/draw.py --append --seed 1 --count 10 --since 7be0c20 \
        --units "walk evb csr"

The changed lines hold 20 control and 14 datapath candidates. The count keeps
the ratio of the previous draw (13 rows for 43 candidates), which gives 10 for
34 candidates. ``walk`` got three control and four datapath rows, ``csr`` one
of each, and ``evb``, whose only changed candidates are control lines, one
control row. The table holds 55 rows.

=====  ========================  =====  ========  =========================
Row    File                      Line   Kind      Operator
=====  ========================  =====  ========  =========================
m53    ``tgr_csr.sv``            404    control   swap_arms (saturation)
m54    ``tgr_csr.sv``            403    datapath  add_sub (gated count sum)
m55    ``tgr_evb.sv``            169    control   invert (send of a hit)
m56    ``tgr_walk.sv``           488    control   and_or (message pop)
m57    ``tgr_walk.sv``           504    control   invert (merge request)
m58    ``tgr_walk_engine.sv``    382    control   gt_ge (gated flag)
m59    ``tgr_walk.sv``           367    datapath  add_sub (credit select)
m60    ``tgr_walk.sv``           369    datapath  add_sub (pending select)
m61    ``tgr_walk.sv``           517    datapath  const (merge pop)
m62    ``tgr_walk_engine.sv``    290    datapath  fill (gate high bound)
=====  ========================  =====  ========  =========================

The draw does not reach every part of the edit. The rows land on the high
bound of the gate and the second term of the gated flag in
``tgr_walk_engine``, on the merge and the credit and pending selects in
``tgr_walk``, and on the sum and the saturation of ``GATED_HITS``. The line
of ``m56`` was changed only in its alignment. Three new lines cannot be
drawn, because they call ``$countones``: the credits that gated hits return
(``kept`` in ``tgr_walk``), the pending count they clear (``left``) and the
gated count of the walk (``gated_count_r``). The gated pop (``gated_pop``),
the slot match of a dropped hit (``dropped``), the low bound of the gate and
the first term of the gated flag are candidates that this draw did not pick,
so no row plants a fault in them.

SCRUBBED was then made to count every repaired active copy of ``tgr_trig``,
which rewrote the line of ``m49`` (the repair pulse of ``tgr_trig_time``).
``m49`` left the table, and ``m63`` was drawn from the lines of ``trig``
changed since ``5c04928``, the last commit before that edit::

    python3 dv/mutants/draw.py --append --seed 1 --count 2 --since 5c04928 \
        --units trig

The rewritten line is the only candidate, a datapath line. A count of two
gives one row to each kind, and the control kind has no candidate, so the
draw adds one row, ``m63`` (add_sub on the sum of the repairs at line 282).
The table holds 55 rows.

The round control of ``tgr_agg_bond`` was then made to wait for every lane
that is on, not only for the lanes of the round (``on_free``), so that a lane
that goes off in ``CMD_BOND`` or ``CMD_RESIZE`` holds no block. The edit
added two declarations above the line of ``m32``, which moved from 156 to
158. ``m64`` was drawn from the lines of ``agg`` changed since ``f418707``,
the last commit before the edit::

    python3 dv/mutants/draw.py --append --seed 1 --count 2 --since f418707 \
        --units agg

The three changed lines are all control candidates, so a count of two gives
one row. ``m64`` drops ``on_free`` from ``go``, which restores the condition
before the edit. Three more rows were written by hand for the new
condition, and they are the only rows of the table that ``draw.py`` did not
produce:

=====  ========================  =====  ========  ===============================
Row    File                      Line   Kind      Operator
=====  ========================  =====  ========  ===============================
m65    ``tgr_agg_bond.sv``       179    control   invert (``on_free``)
m66    ``tgr_agg_bond.sv``       179    control   drop_lane (lane 1 of ``on_free``)
m67    ``tgr_agg_bond.sv``       179    control   drop_lane (lane 3 of ``on_free``)
=====  ========================  =====  ========  ===============================

``drop_lane`` is not an operator of ``draw.py``. It ORs the bit of one lane
into the condition, so that this lane no longer holds the round back. Lane 0
is in every round, so dropping its term would give an equivalent mutant.
Lane 1 goes off only at ``N`` = 1, and lane 3 at ``N`` = 1 and 2. The table
holds 59 rows.

The close schedule of ``tgr_trig_time`` was then made to take the smaller
close age at a BCR that meets a running old schedule while WINDOW is 1. The
edit rewrote one control line and removed the three lines below it, which
moved the statements of ``m21``, ``m24``, ``m25`` and ``m63`` up by three
lines, and their lines were moved with them. ``m68`` was drawn from the lines
of ``trig`` changed since ``54f84db``, the last commit before the edit::

    python3 dv/mutants/draw.py --append --seed 1 --count 2 --since 54f84db \
        --units trig

The rewritten line is the only candidate, a control line, so the draw adds
one row, ``m68`` (and_or on the hold condition at line 165). Its test is
``meet_bcr_nested``, which walks the BCRs that this line decides, because
``trig`` passed on the RTL before the edit. The table holds 60 rows.

Reading the table
-----------------

Lines starting with ``#`` are comments. The other lines are tab-separated.

=========  ===============================================================
Column     Contents
=========  ===============================================================
id         mutant name, also the name of its copy under ``build/mutants``
unit       unit that owns the file
file       RTL file, relative to the repository
line       line of the statement in the current RTL
kind       ``control`` or ``datapath``
operator   operator from the list above
old        the original line, stripped of its indentation
new        the mutated line, stripped of its indentation
test       test of ``dv/tests.list`` that is expected to kill the mutant
status     blank, ``waived: REASON`` or ``equivalent: REASON``
=========  ===============================================================

Line numbers follow their statement across edits of the RTL. When an edit
moves a statement, the line of its row is moved with it, because the runner
plants the fault at the match nearest to the recorded line and the same
statement can occur more than once in a file (``out_push  = 1'b1;`` occurs
three times in ``tgr_evb.sv``). The old and new text of a row are never
changed.

The ``test`` column defaults to the unit's own test. A unit without a test of
its own name gets the first test whose file list contains the file, including
the lists that it names with ``-f``. The ``evb`` rows use ``walk`` in this way,
and a new row of ``tgr_quad.sv`` would get ``quad_independent``, the first
test of ``tgr_quad``. You can edit the column. The two ``quad`` rows
name ``quad_regs``, which drives the APB decode that they change, and the row
of ``tgr_agg_in.sv`` names ``agg_stage_ready``, which holds blocks in the stage
of a stalled lane. ``m64`` and ``m67`` name ``agg_core_reset`` and ``m66``
names ``quad_mode_changes``, the tests in which a lane still holds a block
when the lanes change (see Results).

A mutant that survives must get a new test, or it must be shown equivalent
with ``eqy`` or ``mcy`` and marked ``equivalent:`` with the name of the proof.
At most two rows can be marked ``waived:``, and each must give its reason.

Running the mutants
-------------------

``make mutants`` runs ``dv/mutants/run.sh``, which takes the options
``--units "NAME ..."``, ``--jobs N`` and ``--table FILE``. The number of jobs
is taken from ``MUTANT_JOBS`` when that is set, also under ``make mutants``,
and is half the processors otherwise. Each Verilator build of a copy
runs ``TGR_BUILD_JOBS`` jobs, or one per processor when that is unset, so you
should set both on a shared machine. ``TGR_TEST_BUILD`` is cleared, so that every copy is built in
its own folder. To run single rows, give a table file that holds the header
and only those rows. For every selected row, the runner copies ``rtl/``,
``dv/`` and the ``Makefile`` into ``build/mutants/ID/``, replaces the
recorded old line with the new one (the match nearest to the recorded line
number is used), and runs ``python3 dv/run_tests.py TEST`` inside the copy.
A test that is not yet in ``dv/tests.list`` is taken from the
``dv/unit/tests_*.list`` files. The output of each run is kept in
``build/mutants/ID/mutant.log``.

Every run ends in exactly one of these outcomes:

==========  ===============================================  ==========
Outcome     Meaning                                          Counted as
==========  ===============================================  ==========
killed      a check, an assertion or the testbench cycle     passed
            watchdog failed the test
survived    the test passed                                  failed,
                                                             unless the
                                                             row is
                                                             marked
not built   Verilator could not build the copy               failed
timed out   the wall-clock limit ran out (1800 s per         failed
            mutant, or the test's own limit)
line gone   the old line is not in the file                  failed
==========  ===============================================  ==========

A build error or a wall-clock time-out is never counted as a kill. The
runner prints one line per mutant, then a line with the count of each
outcome, and finally ``N passed, N failed``. It exits with a non-zero status
when any row fails or when more than two rows are waived.

Results
-------

The results table below was measured on this tree by ``make mutants`` in
its ``.ci/run``, which gave 60 of 60 rows: 58 killed and 2 proved
equivalent, none waived. The runs that follow were made as rows were
drawn and moved. The line numbers of seven rows (alloc, bucket and csr)
were moved to follow their statements after edits above them, and those
rows were run again. The line of ``m03`` (the free-count update of
``tgr_alloc_group``) was rewritten when the free-list sums were moved ahead
of the link check, so ``m03`` left the table and ``m31`` was drawn in its
place. The fine-time edits moved the
statements of 22 rows of the seven changed units, and their lines were moved
with them. For ``m08`` and ``m11`` the move changes the planted line. With
the old numbers, ``m08`` would have gone into the hit branch of the packer in
``tgr_enc`` instead of the header branch, and ``m11`` into ``ST_TRAILER`` of
``tgr_evb`` instead of ``ST_SKIP_TRAILER``. The header hold of gated events
in ``tgr_evb`` then moved the four ``evb`` rows once more, and they were run
again on that RTL with ``--units evb``.

Gated hits were then dropped in the walk engines instead of the event
builder. That edit removed the lines of six rows, which left the table:

=====  ======  ========================================================
Row    Unit    Removed line
=====  ======  ========================================================
m28    walk    pending decrement of a merged hit in ``tgr_walk``, now
               taken from ``left``
m42    csr     increment of ``GATED_HITS`` by one, now a saturating sum
m45    evb     test of a gated hit at the head of a slot buffer
m46    evb     pop of a gated hit in ``tgr_evb``
m51    walk    gate compare of each engine head ahead of the merge
m52    walk    hit time of each engine head ahead of the merge
=====  ======  ========================================================

The text of ``m46`` still occurs at the pop of a sent hit. That is another
statement, and the runner would plant the fault there, so the row left with
its line. The same edit moved the statements of ``m06`` and ``m07`` (csr),
``m10`` and ``m11`` (evb), and ``m26``, ``m27``, ``m29`` and ``m30`` (walk),
and their lines were moved with them. ``m11`` stays on the push of
``ST_SKIP_TRAILER``, now at line 194. The lines of ``m04`` and ``m05``
(bucket), ``m17`` and ``m18`` (lane) and ``m34`` and ``m36`` (agg) had not
followed earlier edits of those units and were moved as well. Each of these
six statements occurs once in its file, so the runner planted the same line
before the move.

The 19 rows of ``walk``, ``evb`` and ``csr`` were run again on the changed
RTL with ``bash dv/mutants/run.sh --units "walk evb csr" --jobs 2`` and
``TGR_BUILD_JOBS=1``, and every one was killed. The other units were not
changed by the edit. ``m63`` was run alone on the RTL that counts every
repaired copy, with ``bash dv/mutants/run.sh --table FILE``, and was killed
by ``trig``. The full run of ``make mutants`` on release 2.0 then killed
every row except ``m19`` and ``m48``, which were proved equivalent. No row
is waived.

=======  ======  ========  ==========  =========
Unit     Rows    Killed    Equivalent  Survived
=======  ======  ========  ==========  =========
agg      10      10        0           0
alloc    4       4         0           0
bucket   2       2         0           0
csr      5       5         0           0
enc      4       4         0           0
evb      3       3         0           0
expire   2       2         0           0
ingress  5       4         1           0
lane     2       2         0           0
quad     2       2         0           0
trig     10      9         1           0
walk     11      11        0           0
Total    60      58        2           0
=======  ======  ========  ==========  =========

The table of 51 rows before the gated drop was measured as a whole by
``make mutants`` with ``MUTANT_JOBS=2`` and ``TGR_BUILD_JOBS=1``. The rows
``m32`` to ``m39`` of ``agg`` and ``quad`` had been measured on their own when
they were drawn, and each was killed at its first run, so no test was added
for them. A copy of ``m39`` with the assertion section of ``tgr_agg_in``
removed still failed ``agg_stage_ready``, first on a read of ``STATUS``.

The rows ``m40`` to ``m52`` and the moved rows ``m01``, ``m02``, ``m08``,
``m11``, ``m14`` and ``m31`` were first run alone with
``bash dv/mutants/run.sh --table FILE``, where ``FILE`` held the header of
the table and those rows. Every moved row was killed. Of the new rows, ``m43``
and ``m48`` survived that run, and the others were killed. Five of these rows
have since left the table.

=====  ===============  ===================================================
Row    Test             First failure
=====  ===============  ===================================================
m32    agg_bond         unexpected PRBS blocks on lane 0
m33    agg_csr          a write of 0 to ``MODE`` answered with an error
m34    agg_src          a protocol error pulse that the model does not give
m35    agg_bond         a frame counter pulse without a take
m36    agg_src          assertion ``a_pointers`` of ``tgr_agg_src``
m37    quad_regs        assertion ``a_error_in_access`` of ``tgr_quad``
m38    quad_regs        assertion ``a_rdata_in_read`` of ``tgr_quad``
m39    agg_stage_ready  assertion ``a_count`` of ``tgr_agg_in``
m40    alloc            assertion ``a_pf_valid_ahead`` of ``tgr_alloc_group``
m41    csr              a write of 0x401 to ``GATE_LENGTH`` answered without
                        an error
m43    enc_split_stall  assertion ``a_split_tail`` of ``tgr_enc``
m44    enc              a hit word sent as a control word
m47    ingress          a record with the wrong sequence number
m50    trig             assertion ``a_gate_stop`` of ``tgr_trig_time``
m53    csr              ``GATED_HITS`` read 0xFFFFFFFF after reset
m54    csr              assertion ``a_gated_no_wrap`` of ``tgr_csr``
m55    walk             no progress for 20000 cycles (cycle watchdog)
m56    walk             assertion ``a_pop_empty`` of the message FIFO
m57    walk             assertion ``a_pending_count`` of ``tgr_walk``
m58    walk             assertion ``a_hit_gated`` of ``tgr_walk_engine``
m59    walk             assertion ``a_gated_credit`` of ``tgr_walk``
m60    walk             assertion ``a_pending_count`` of ``tgr_walk``
m61    walk             assertion ``a_pending_count`` of ``tgr_walk``
m62    walk             assertion ``a_hit_gated`` of ``tgr_walk_engine``
m63    trig             1 repair counted after three upsets in one cycle
=====  ===============  ===================================================

Eleven of the rows from ``m40`` on were stopped by an assertion of the design.
A copy of each with the assertion section of its file removed still failed its
test on a check of the testbench. For ``m54`` and ``m56`` to ``m62`` the
sections of every RTL file of the bench were removed (``tgr_fifo`` and
``tgr_skid`` included), and the same copies without a fault passed ``walk``
and ``csr``:

=====  =========================================================
Row    First failure without the assertions
=====  =========================================================
m40    the pool and the reads in flight hold 9 entries with no
       record pending, more than the pool depth
m43    word 70 differs from the model
m50    a dispatched gate whose end is not start plus length
m54    ``GATED_HITS`` read 0xFFFFFBF1 where the model gives 0x411
m56    a row done for a row with no walk on it
m57    an engine hit for a slot with no walk
m58    a gated count of 2 where the model gated 3 heads
m59    32 hits of event 18 missing
m60    no progress for 20000 cycles (cycle watchdog)
m61    a hit that the model does not expect in event 0
m62    a gated count of 2 where the model gated 3 heads
=====  =========================================================

Without the assertions, ``m61`` sends the same hit again on every cycle. The
testbench reports each copy, but its cycle watchdog counts every sent item as
progress, so the test does not end by itself before the wall-clock limit of
``dv/run_tests.py``. That copy was stopped after its first failures.

``m43`` shifts the tail of a split code up while the packer still holds its
first piece. The test ``enc`` sends only events without the fine time, whose
codes always fit in a word, so it never reaches that line. The test
``enc_split_stall`` was added for this row. It sends events with the fine
time, half of whose hits have the longest code, and stalls the output for 2
to 30 cycles at a time, so that split codes wait on a full output queue.
``enc_long`` and ``enc_mixed`` also stop ``m43`` with ``a_split_tail``.

``m48`` sets the default of the skid entry in ``tgr_ingress_port`` to all
ones instead of zeros. Every field of the entry is assigned below the
default, so the default never reaches an output.
``dv/mutants/equivalent/m48.eqy`` proves the changed block equal to the
original. A gate that leaves the fine time out of the entry fails the same
proof on its eight bits, so the proof does see the default.

``m19`` changes ``covered_age_r <= latency`` to ``covered_age_r < latency``
in the row count of trigger admission. When the two are equal, both
branches give zero rows. ``dv/mutants/equivalent/m19.eqy`` proves the
changed block equal to the original with eqy. ``make mutants`` reruns both
proofs before the rows.

The rows ``m64`` to ``m67`` and the moved ``m32`` were run with the other
rows of ``agg`` on the RTL of the bond fix, with ``bash dv/mutants/run.sh
--units agg --jobs 1`` and ``TGR_BUILD_JOBS=2``. All ten rows were killed.
The other units and the whole table were not run again, so the unit table
above still shows release 2.0.

=====  =================  ===================================================
Row    Test               First failure
=====  =================  ===================================================
m64    agg_core_reset     assertion ``a_bond_lanes_empty`` of
                          ``tgr_agg_bond`` in the recovery toward ``N`` = 1
m65    agg_bond           ``CMD_RESIZE`` not done
m66    quad_mode_changes  assertion ``a_off_lanes_silent`` of
                          ``tgr_agg_bond`` in a Resize from ``N`` = 4 to 1
m67    agg_core_reset     assertion ``a_bond_lanes_empty`` of
                          ``tgr_agg_bond``
=====  =================  ===================================================

``m64``, ``m66`` and ``m67`` are stopped only by the assertions of
``tgr_agg_bond``. Copies of them with the assertion section of
``tgr_agg_bond.sv`` removed pass their tests. None of the benches checks
that a lane that is off offers nothing or that a lane going off has sent its
block (see the known issues in ``README.md``). ``agg_bond`` passes with all
three.

The row ``m68`` and the moved rows ``m21``, ``m24``, ``m25`` and ``m63`` were
run on the RTL of the close-age fix with ``bash dv/mutants/run.sh --table
FILE --jobs 2`` and ``TGR_BUILD_JOBS=1``, where ``FILE`` held the header of
the table and those rows, with ``trig`` as the test of ``m68``. All five were
killed. ``m68`` was then run alone with ``meet_bcr_nested`` as its test, which
also killed it. The other rows and the whole table were not run again.

=====  ===============  ===================================================
Row    Test             First failure
=====  ===============  ===================================================
m68    meet_bcr_nested  the TRIG eight strobes after the first BCR, in the
                        walk through LATENCY 22, WINDOW 1 to 29, 1 with a
                        gap of one strobe, served where the script skips it
m68    trig             an open span of 19 crossings on strobe 301, where
                        the model gives 18
=====  ===============  ===================================================
