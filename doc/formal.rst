Formal proofs of the list path
==============================

The list path is the allocator, the bucket and the expire: the units that
hand out buffer entries, chain them into crossing sublists, decide, hold and
return them. SymbiYosys checks two things on these three units together. No
entry is lost or duplicated (entry conservation), and no entry is handed out
while it is still live (single allocation). A third task checks the
invariants that a proof by induction of these properties needs. Each
property and invariant is also written as concurrent SVA and checked in
Verilator on random stimulus.

You run everything with ``make formal`` from the repository root. Work
folders and logs go to ``build/formal``.

Harness
-------

``formal/tgr_formal_listpath.sv`` instantiates ``tgr_alloc``, ``tgr_bucket``
and ``tgr_expire`` and connects them as ``tgr_top`` does. The ports of the
ingress, the trigger unit and the walk are driven by the harness from free
inputs. The harness shapes those inputs so that every channel rule of
``microarchitecture.rst`` holds by construction, which lets the same file
run in simulation. The only assumption in the proof is that reset is
asserted in the first cycle and released after it.

The proof is built with ``TGR_SMALL``: four groups of eight entries (two rows
in each of four banks), an 8-crossing ring and an 8-row held ring. The
expire's close and decide queues keep their full depth of 8
(``CLOSE_DEPTH``), and its splice queues their depth of 4.

=====================  ======================================================
Channel                How the harness drives it
=====================  ======================================================
Group stream           A record of any crossing can be offered in any cycle.
                       An item that is not taken is held unchanged. A
                       ``CLOSE(c)`` marker is offered only after the close of
                       ``c`` was taken, in close order, in every group.
Close                  Offered in any cycle with the next crossing number.
                       ``i_close_refs`` is 0 to 4. A close with references
                       names a held row that the expire has released.
Walk message           A completion for a row whose close was processed and
                       which still has references, one per reference.
                       Truncations are not offered.
Held-row read          Free in every cycle.
Link read (walk)       Free in every cycle, any entry.
Data read (walk)       Free in every cycle, any entry.
Link error             The uncorrectable flag that the allocator sees can be
                       raised on any prefetch response that it awaits
                       (``i_lnk_error``).
=====================  ======================================================

Record contents are zero, because no property reads them.

The link error stands for an uncorrectable link word. It is raised on the
allocator's side of the link response only, so the bucket still follows the
pointer that it decoded, while the allocator squashes its reads and cuts the
free list as it does for a real error. The entries cut off are counted as
leaked, so conservation and single allocation are checked across the cut.

Properties
----------

A watched group and a watched entry are picked by the solver and fixed
during reset, so a property stated for them holds for every group and entry.
In simulation the watched entry comes from the seed, and the conservation
checks cover all four groups.

================  ============================================================
Property          Statement
================  ============================================================
conservation      In the watched group, the entries in the free pool (fresh,
                  prefetch pool, linked free list), the appends in flight,
                  the open sublists of live directory slots, the decide
                  results on the wire and in the expire's queues, the held
                  rows with references or in release, the splice queue and
                  the entries counted as leaked add up to exactly eight.
free_count        ``o_free_count`` equals the allocator's own count of fresh,
                  pooled and listed entries. It also equals eight less the
                  entries handed out by APPEND ops, plus those returned by
                  splices, less the leaked ones.
single_alloc      An APPEND of the watched entry is issued only while the
                  entry is free. A decide result that must contain the
                  watched entry has a count of at least one.
reuse (cover)     The watched entry is handed out a second time, which shows
                  that the depth reaches a complete return through the list
                  path.
invariants        Every invariant of the next section holds.
covers (cover)    Each list-path state of the table below is reached in the
                  watched group, within the depth of ``single_alloc``.
================  ============================================================

The covers give the depth at which a bounded proof from reset sees each
prefetch state. Each one is stated for the watched group, which is the group
that conservation checks.

=================  ==========================================================
Cover              State
=================  ==========================================================
reuse              The watched entry is handed out a second time, as in the
                   reuse task.
two_reads          Both prefetch read stages of ``tgr_alloc_group``
                   (``read_first_r`` and ``read_second_r``) are set.
register_follow    A prefetch read that follows is granted and performed,
                   no prefetch read was granted in the cycle before, and the
                   walk was. The bucket takes the pointer from its response
                   register.
squash_grant       A prefetch read is granted in the cycle of an
                   uncorrectable prefetch response.
squash_behind      The read granted in the cycle before is still in flight
                   when the prefetch response is uncorrectable, so it is
                   dropped.
pf_taken           The registered prefetch request (``pf_valid_r``) is set
                   and granted.
pf_after_pop       In the cycle after a good response popped the list head,
                   the request is set, the rule that used to drive
                   ``o_pf_valid`` combinationally holds (see ``pf_rule``),
                   and the list holds exactly the entries that the rule
                   needs.
=================  ==========================================================

The watched entry is followed through the channels. It becomes live with its
APPEND op, belongs to crossing ``c`` from two cycles later (the bucket's
decide latency), is decided when the bucket returns the result of ``c``, and
is free again when the allocator takes a splice whose head is the head of
that result. A held list keeps its head, because truncation is left out.

The conservation count reads unit state by hierarchical name: the fresh
pointer, pool flags and list count of ``tgr_alloc_group``, the slot flags,
update stage and directory words of ``tgr_bucket_group``, and the queues,
reference counts, held rows and message state of ``tgr_expire``. The
invariants also read the pool entries, free-list flags, the two prefetch
read stages (``read_first_r`` and ``read_second_r``), the forward register
and update stage of the units, the pointers of every queue, and the close
queue's words. The cover ``register_follow`` reads the bucket's prefetch
read enable (``pf_read``). A change to those names, to the expire's message
state encoding or to its close word layout must be followed in the harness.

Invariants
----------

A proof by induction starts from any state that meets the asserted
properties, so it needs the properties to be strengthened by invariants that
tie the unit state to the channels. The harness states them as the
``inv_*`` signals and the ledger of ``g_count``, and asserts them under
``CHECK_INVARIANTS``. They are asserted, never assumed, so every run that
includes them also checks them. The invariants that depend on the counts of
a group are asserted for the watched group in the proofs, and for all four
groups in simulation.

The ledger keeps one register per place of the watched group (open, decided,
held and splicing) and moves counts between them as the channels do: an
update-stage APPEND, a decide result, a processed close, a release and a
splice taken by the allocator. The allocator's own ``o_free_count`` and the
harness count of leaked entries complete it.

=================  ==========================================================
Invariant          Statement
=================  ==========================================================
ledger             No place of the ledger holds more than eight, and the
                   places, the appends in flight and the leaked entries add
                   up to eight. Each place equals the count read from the
                   unit state, and ``o_free_count`` equals the allocator's
                   count of fresh, pooled and listed entries.
fresh_range        The fresh pointer is at most eight.
empty_flag         The free-list empty flag is set exactly when the list
                   count is zero.
read_list          With one prefetch read in flight the list holds at least
                   two entries, and with two reads at least three, because
                   a read of list position ``p`` needs ``p + 2``. A waiting
                   cut has a list of at least two entries.
read_alone         No prefetch read is in flight while a cut waits.
pool_room          Pooled entries plus the reads in flight and a waiting cut
                   are at most ``POOL_DEPTH``.
follow_source      A granted prefetch read follows the response pointer
                   exactly when a live prefetch read was granted one or two
                   cycles before, and reads the head otherwise. A read is
                   live from its grant until an uncorrectable prefetch
                   response squashes it and every read behind it. The
                   harness keeps the live reads of the last two cycles from
                   the ports.
pf_rule            The registered prefetch request is set exactly when the
                   pool has room for one more read, no cut waits, and the
                   list holds two entries more than the reads in flight.
                   This is the rule that drove ``o_pf_valid``
                   combinationally before the request was registered.
forward            The bucket's forward register holds the live flag and
                   directory word of the slot it last wrote.
s1_read            An update that is not forwarded has read the current live
                   flag and directory word of its slot.
live_count         A live slot has at least one entry.
splice_filled      Every queued splice has at least one entry.
decide_balance     In every group, the closes in the expire's close queue
                   equal the markers still to be offered, the decide ops in
                   the allocator output and the update stage, the decide
                   result on the wire and the decide queue.
hold_record        The harness never holds a close marker.
queue_pointers     The decide and splice queue pointers agree with their
                   counts.
fetch_word         In the fetch state, the held read data is the word of the
                   row being released.
row_refs           The references of a held row are the completions the
                   harness still offers for it plus the one in decode, or
                   those of a close whose done report is on the wire. A row
                   with references is busy in the harness.
msg_state          The message state is idle, decode, fetch or splice, no
                   truncation is in flight, and a freed row is reported only
                   in idle.
release_row        A row in release is busy and has no references, and a
                   freed row has none.
close_rows         A queued triggered close names a busy row that has no
                   references and is not in release, and no two queued
                   closes name the same row.
done_queue         The harness done queue holds the queued closes in order,
                   behind the close whose report is on the wire.
watch_flight       The watched entry in flight is in the bucket's update
                   stage.
watch_open         The slot of the open watched entry stays live until its
                   decide result is on the wire.
watch_out          The live watched entry is past the fresh pointer and out
                   of the prefetch pool.
=================  ==========================================================

The freed-row part of ``msg_state`` and ``release_row`` has its own twin,
``a_free_after_release``.

Assertion forms
---------------

Each formal property is an immediate assertion under ``ifdef FORMAL``, which
Yosys reads. Its twin is a concurrent assertion in the ``else`` branch:

================  ==================================  ========================
Property          Formal form                         Verilator twin
================  ==================================  ========================
conservation      ``assert (conserved[0])``           ``a_conservation``, one
                                                      per group
free_count        ``assert (count_agrees[0])``        ``a_free_count``, one per
                                                      group
single_alloc      ``assert (single_alloc)``,          ``a_single_alloc``,
                  ``assert (decide_holds_watch)``     ``a_decide_holds_watch``
reuse             ``cover (watch_uses_r == 2)``       ``c_reuse``, and the
                                                      testbench fails if the
                                                      entry was not reused
invariants        one ``assert`` per ``inv_*``        ``a_`` and the invariant
                  signal and two for the ledger       name, per group or row
covers            one ``cover`` per state, named      ``c_`` and the cover
                  ``f_`` and the cover name           name, per group, and the
                                                      testbench fails a seed
                                                      that misses one
================  ==================================  ========================

The twins run in ``dv/formal_sim/tb_formal_sim.sv``, which drives the harness
from ``$urandom`` for eight seeds of 20,000 cycles. The unit assertions
inside ``ifndef SYNTHESIS`` are active in that run too. Yosys reads the units
with ``SYNTHESIS`` defined, so in the proofs only the assertions of the
primitives (FIFO overflow and underflow, RAM address range) are checked
besides the harness properties. ``pf_rule`` restates the unit assertion
``a_pf_valid_ahead`` for that reason.

In the second half of each seed, the testbench raises ``i_lnk_error`` once
in every group, in a cycle in which two prefetch reads are in flight and a
third is requested, and holds off the walk in that cycle so that the third
read is granted. Each error cuts the free list of its group, which leaks the
entries behind the head, so the errors are kept that rare. The testbench
prints how often each cover state occurred and the entries leaked, and it
fails a seed in which a cover state never occurs.

Results
-------

Every task in ``make formal`` is a bounded model check from reset. A depth of
``N`` runs the reset cycle and the ``N - 1`` cycles after it. The harness
checks its properties inside ``always_ff`` blocks, which sample at the clock
edge, so a check or cover reported in step ``S`` is about the state of cycle
``S - 1``, counting the reset cycle as 0, and a depth of ``N`` checks the
states up to cycle ``N - 2``. The run times
below were measured on release 1.0 by ``make formal`` with two jobs in
parallel, on a shared machine while layout runs loaded it to a load average
of 14.5 to 17.7. The whole run took 6 minutes, and the twins include their
Verilator build. On release 2.0, in the ``.ci/run`` of this tree at a load
average of about 5, ``conservation`` took 69 s of its 480 s time-out, the
longest of the list-path tasks. The other list-path times of release 2.0
are not recorded. The last column repeats, for comparison, a run of the same tasks made one task at
a time with ``make -C formal`` at a load average of 11 to 15, before the
prefetch request was registered and the link error input was added.

================  =======  ==========  ================  ======  ======
Property          Mode     Depth       Engine            Time    Before
================  =======  ==========  ================  ======  ======
conservation      bmc      12          smtbmc bitwuzla   114 s   105 s
free_count        bmc      16          smtbmc bitwuzla   72 s    54 s
single_alloc      bmc      17          smtbmc bitwuzla   81 s    71 s
reuse             cover    14          smtbmc bitwuzla   41 s    34 s
invariants        bmc      12          smtbmc bitwuzla   103 s   99 s
sva_twins         sim      8 x 20,000  Verilator         38 s    31 s
                           cycles
================  =======  ==========  ================  ======  ======

The depths are bounded by solver time. The time per step roughly doubles
beyond these depths, so one more step costs several minutes. The watched
entry is first reused at step 12, so single allocation is checked across at
least one complete return of an entry through the free list.

List-path states
~~~~~~~~~~~~~~~~

The covers task of ``make formal-deep`` reached every state of the cover
table at the steps below. The last column describes the trace that the task
wrote for the watched group.

===============  ====  ======================================================
Cover            Step  Trace
===============  ====  ======================================================
pf_taken         10    The first list, of two entries, is loaded in cycle 8,
                       and its head read is granted in cycle 9.
reuse            12    The second APPEND of the watched entry is issued in
                       cycle 10, and its use count reads two in cycle 11.
register_follow  12    Head read in cycle 9, walk read in cycle 10, and the
                       follow of the response register in cycle 11.
squash_grant     12    Head read in cycle 9. In cycle 11 its response is
                       uncorrectable and the follow is granted, and in cycle
                       12 the head sits in the pool and the list is cut.
two_reads        13    Reads granted in cycles 10 and 11, both in flight in
                       cycle 12.
squash_behind    13    The same reads, with the response of the first
                       uncorrectable in cycle 12.
pf_after_pop     13    Head read in cycle 9. In cycle 11 its good response
                       pops the head while the walk has the port, and in
                       cycle 12 a read is requested and granted on a list of
                       exactly two entries.
===============  ====  ======================================================

The first prefetch read is granted in cycle 9, its response arrives in
cycle 11, and no two reads are in flight before cycle 12. Conservation and
the invariants at depth 12 check the states up to cycle 10, so they see one
read in flight only, and none of the states above but ``pf_taken``. Single
allocation at depth 17 and free_count at depth 16 contain all of them, and
``make formal-deep`` proves conservation through them (see below). The
covers task checks that every step is below the depth of ``single_alloc``
and fails otherwise.

The invariants are checked in these states by the twins only. The
invariants task at depth 14 passed before the link error input was added, in
a run outside the make targets, but it took 314 s at a load average of 14 to
17, close to two thirds of its time-out, so ``make formal`` keeps depth 12.
``follow_source`` is therefore proved for head reads only, and ``pf_rule``
for states with at most one read in flight and no response.

In the twins every seed meets every cover state. Across the eight seeds,
two reads were in flight in 431 to 502 cycles, a read followed the response
register after a walk read 227 to 292 times, and a request on a list just
long enough came after a pop 181 to 249 times. Each seed met both squash
states four times, once per group, and leaked 12 to 15 entries in those
cuts.

Conservation through the list-path states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal-deep`` (``make -C formal deep``) proves conservation as deep
as the last list-path cover. It first runs the covers task with a depth of
up to 24, which stops once every cover is reached, and reads the step of
each. A cover reached in step ``S`` is a trace of ``S + 1`` cycles, so the
``conservation_deep`` task then runs at depth ``S + 1`` for the largest
step. The depth is taken from the design in every run, so a unit that adds
a cycle of latency on the way of an entry moves it without an edit. The run
fails if a cover is not reached, if one is reached no earlier than the depth
of ``single_alloc``, or if the proof ends with any status but PASS, a
time-out of 30 minutes included. A cover that is not reached is named in
the result with the last step searched. The target prints one line for the
covers, with the step of each, and one for the proof, with its depth, the
last cover step, the engine and the time. It also runs the full-depth
trigger-path tasks (see Trigger path), two proofs at a time, and ends with
the count of passed and failed tasks.

The task is not part of ``make formal``, because it alone takes longer than
the ten minutes that the whole run may take. The figures below were measured
on release 1.0 by ``make formal-deep`` at a load average of 7.4 to 14.3,
right after the run of ``make formal`` above. The whole target took 14
minutes 15 seconds. No time of ``make formal-deep`` on release 2.0 is
recorded.

=================  =====  =====  ===============  ==========  ======
Task               Mode   Depth  Engine           Last cover  Time
=================  =====  =====  ===============  ==========  ======
covers             cover  24     smtbmc bitwuzla  13          260 s
conservation_deep  bmc    14     smtbmc bitwuzla  13          594 s
=================  =====  =====  ===============  ==========  ======

The covers task stops at step 13, once the last cover is reached, so depth
24 is only its limit. Earlier runs of ``conservation_deep`` outside the
make targets, with a harness that differed only in that cover, ran at depth
14 and 15 side by side at a load average of 7.5 to 15.4. Depth 14 passed in
761 s. Depth 15 had not finished step 14 after 21 minutes, close to the
time-out, when it was stopped. For that reason ``pf_after_pop`` is stated
for a request after any pop. Stated for a pop in a cycle that also grants a
read, it was first reached in step 14, which would need depth 15.

To check that the proof sees the cut, a copy of the design whose allocator
never reports the entries that a cut leaks (``o_leak`` tied to zero) was
run through ``conservation_deep`` at depth 14 outside the make targets. The
assertion failed in step 13, after 246 s. Conservation at depth 12, as in
``make formal``, cannot reach that step.

Before the covers were added, the proof ran to the first reuse at depth 13.
It took 514 s at a load average of about 13, and 218 s at 8.1 to 12.5.

The engine was picked at that time, by running the task at depth 13 with
each engine, two at a time on the same machine. Bitwuzla had finished step
9 after 48 s and step 11 after 259 s, and every other engine was stopped
once it had fallen behind that pace, so none of them was run to the end.
Every time is counted from the start of the task, and the row of bitwuzla
is the 514 s run.

================  ==========================  =========  ====================
Engine            Last step finished, after   Run time   Result
================  ==========================  =========  ====================
smtbmc bitwuzla   12, 514 s                   514 s      PASS
smtbmc yices      8, 27 s                     378 s      stopped in step 9
smtbmc boolector  9, 276 s                    378 s      stopped in step 10
abc bmc3          9, 201 s                    305 s      stopped in step 10
btor btormc       8, 56 s                     305 s      stopped in step 9
================  ==========================  =========  ====================

Induction
~~~~~~~~~

Conservation and single allocation were also tried unbounded, by
k-induction (``mode prove`` with ``smtbmc``) and by ``abc pdr``, with the
invariants above asserted alongside. Each run was given a fixed budget of 2
to 10 minutes. Neither property was proved, so both remain bounded, and no
``prove`` task is part of ``make formal``, where an undecided result would
fail the run.

==============  ==================================  ===========  ============
Property        Engine and induction length         Budget       Result
==============  ==================================  ===========  ============
conservation    smtbmc yices, k = 2, 3 and 4        150 to       undecided
                                                    600 s
conservation    smtbmc bitwuzla, k = 2 and 4        240 s        undecided
conservation    smtbmc boolector, k = 2             120 s        undecided
conservation    abc pdr                             300 and      undecided
                                                    600 s
single_alloc    smtbmc yices, k = 3                 240 s        step fails
                                                                 after 14 s
single_alloc    abc pdr                             600 s        undecided
==============  ==================================  ===========  ============

Conservation stayed bounded at depth 12 because its induction step was not
decided. Short runs at k = 2 found counterexamples to induction within
seconds, and each one led to an invariant of the table above. Once all of
them were asserted, no further counterexample was found, and the step did
not finish within budget with any solver, either with the single sum of
``conserved`` or with that sum split into the ledger places. Every step
must show that a sum of up to nine four-bit counts over a rotating queue
window, the live directory slots or the referenced held rows changes by
exactly the count moved, which the bit-level solvers did not settle in
time. Whether an invariant is still missing is not known.

Single allocation stayed bounded at depth 17 because an invariant is missing
that the harness cannot state. The counterexample to induction starts with
the watched entry handed out by an APPEND while the same entry is also the
head of the linked free list, and a cut then moves it into the prefetch
pool while it is live. To exclude such states, the proof needs every entry
to be on at most one list, and the free list to be disjoint from every open,
decided, held and queued sublist. Those lists live in the link RAM, so the
statement means following up to eight coded links from each head, through
the bucket's link write register, and the harness follows one watched entry
only. The invariants ``watch_flight``, ``watch_open`` and ``watch_out``
cover the fresh range, the prefetch pool and the pipeline, but not the
linked lists.

``make formal`` prints one line per property with its result, mode, depth,
engine and time, then ``N passed, M failed``, and the number of known
failures when there are any. A task that ends without a
status, with an error or with an undecided result is counted as failed. A
failing task leaves its trace in ``build/formal/<property>/engine_0``.

Left out
--------

- Walk truncations.
- Link errors that the bucket sees, in these proofs. The error is injected
  on the allocator's side only, so the bucket's decoder never finds a bad
  word here. The bucket's side is proved on its own (see Bucket link
  errors), but a bad word that meets the allocator's cut and the walk's
  view of a bad link are checked by no proof.
- A core reset after the first cycle.
- The ingress, the trigger unit and the walk themselves. Their sides are
  modeled only by the channel rules above, so a fault in those units is not
  found here.
- Record contents and the hit buffer data path.
- Depths beyond those in the table, and any unbounded result.

Bucket link errors
------------------

``bucket_error`` proves what ``tgr_bucket`` does with a link word that its
decoder finds uncorrectable. The follow behind the bad word is granted but
not performed, and neither is a follow of that follow, so no link read
leaves for the entries behind it in that chain. Each performed read of a
bad word is counted once on ``o_uncorrectable`` when it is a walk read or an
awaited prefetch read, and a dropped read is never counted. The other
chains, the directory and the splice port behave as if no error had
occurred. The bucket is checked alone, all four groups of it, against a
model written from the Link read, Splice link write and Decide result
channels of ``microarchitecture.rst`` and the counter rules of
``interface.rst``. The proof is built with ``TGR_SMALL``.

You run it with ``make formal``, or alone with ``make -C formal
../build/formal/bucket_error.result`` (likewise ``bucket_covers`` and
``bucket_twins``).

Harness
~~~~~~~

``formal/tgr_formal_bucket.sv`` drives every port of ``tgr_bucket`` from
free inputs and shapes them as the allocator and the walk would:

=====================  ======================================================
Channel                How the harness drives it
=====================  ======================================================
Bucket operation       Any APPEND or DECIDE of any crossing and entry in any
                       cycle. An APPEND to an open sublist is offered only
                       while it holds fewer than eight entries.
Link read (prefetch)   Any written word in any cycle. A follow is requested
                       only behind a prefetch read granted one cycle back, or
                       two cycles back with no prefetch read between. When
                       the read it follows was performed, the follow is
                       requested only if the pointer of that word names a
                       written word.
Link read (walk)       Any written word in any cycle.
``i_pf_expect``        Free in a cycle with the response of a performed
                       prefetch read, low otherwise.
Splice link write      Any entry and pointer in any cycle.
Flip                   Any pattern of up to two bits on the decoder input of
                       every group in every cycle (``i_flip``).
=====================  ======================================================

A word counts as written from the cycle after a splice or an append link
write to it is taken, because the allocator and the walk never read a link
that was not written.

The flip stands for a fault in a link RAM read. It is applied at the input
of ``u_link_dec`` in each group, so it also reaches a word answered from the
link write register. ``read_slang`` has no ``force``, so the Yosys script of
``formal/bucket.sby`` cuts the input of each decoder from the bucket's
response mux with ``connect -nomap -set`` and feeds it from ``code_in`` of
the harness, which is the mux output with the flip applied. Nothing under
``rtl/`` changes. A renamed decoder instance or input makes the script fail.
The Verilator twin forces the same nets. A two-bit flip is always
uncorrectable and a one-bit flip always corrected, so the model takes the
class of each response from the flip. Because a flip may be chosen for any
read, a word that stays bad for several reads is included.

The model keeps the link words and the written flags, the directory of each
group, and the last two reads with their entry, pointer, flip class and
whether they were performed. A walk read and a prefetch read that does not
follow are always performed. A follow is performed only when the read it
follows was performed and its response is not uncorrectable, and it then
reads that response's pointer, corrected if one bit was flipped. A splice
write is seen by reads from the cycle after it is taken, and the link write
of an APPEND to an open sublist from two cycles after the op. A DECIDE
returns its list two cycles after the op.

The only assumption is that reset is asserted in the first cycle and
released after it.

Properties
~~~~~~~~~~

Every property is checked in all four groups.

===========  ================================================================
Property     Statement
===========  ================================================================
drop         A follow granted behind an uncorrectable response, or behind a
             read that was not performed, reads nothing from the link RAM
             (its ``i_rd_en`` is low).
grant        At most one read is granted a cycle, only to a requester, and
             one is granted whenever either requests.
alternate    When both request in two cycles in a row, the grant changes
             requester.
read         The link RAM is read exactly when the model performs a read, at
             the model's entry.
response     ``o_lnk_single`` and ``o_lnk_double`` are high two cycles after
             a performed read exactly when its flip had one or two bits, and
             low after a read that was not performed. A response that is not
             uncorrectable carries the model's pointer.
count        ``o_uncorrectable`` and ``o_corrected`` pulse in the cycle after
             a response exactly when it is of that class and it is a walk
             response or ``i_pf_expect`` is high.
decide       Every DECIDE returns one result two cycles after its op, with
             its crossing and the model's count, and the model's head and
             tail when the count is not zero.
splice       ``o_sw_ready`` is low exactly in the cycle after an APPEND.
===========  ================================================================

``o_lnk_next`` of an uncorrectable response is not specified, so it is not
checked. Each property is an immediate assertion under ``CHECK_ERROR``, and
its twin is the concurrent assertion ``a_`` and the property name, per group.

Covers
~~~~~~

``bucket_covers`` reached every state below at the step given, and it fails
when a cover is not reached below the depth of ``bucket_error``. A step
``S`` is the state of cycle ``S - 1``.

================  ====  =====================================================
Cover             Step  State
================  ====  =====================================================
drop_decoder      4     A follow is granted behind a read of the cycle
                        before whose word is uncorrectable at the decoder.
corrected_follow  4     A follow is performed behind a corrected word.
drop_register     5     A follow from the response register, after a walk
                        read or an idle cycle, is granted behind an
                        uncorrectable response.
drop_behind       5     A follow is granted behind a read that was dropped.
not_awaited       5     An uncorrectable prefetch response arrives with
                        ``i_pf_expect`` low.
count_prefetch    6     An uncorrectable prefetch response is counted.
count_walk        6     An uncorrectable walk response is counted.
reread_clean      6     A word that was read uncorrectable is read again
                        without error.
follow_after      6     A follow is performed after an uncorrectable word in
                        the same group.
decide_after      6     A DECIDE returns two or more entries after an
                        uncorrectable word in the same group.
count_again       7     A word counted as uncorrectable is counted again on
                        a later read.
================  ====  =====================================================

In the trace of ``drop_decoder``, a splice writes entry 0 in cycle 1, the
prefetch reads it in cycle 2, and in cycle 3 its word has two bits flipped
and the follow is granted and not performed. ``o_lnk_double`` is high in
cycle 4.

The twins run in ``dv/formal_sim/tb_formal_bucket.sv`` for eight seeds of
20,000 cycles. The testbench flips two bits of the decoder input in 4 % of
the cycles of each group and one bit in about 4 % more, prints how often
each cover state occurred, and fails a seed in which one never occurs.
Across the eight seeds, 392 to 461 follows were dropped behind a bad word
at the decoder, 278 to 328 behind a bad word in the response register, and
697 to 857 behind a dropped read. The unit assertions of
``tgr_bucket_group`` are active in the twins too.

Results
~~~~~~~

The times below were measured by the result targets of ``make -C formal``,
one task at a time, at a load average of 13 to 14 with two layout runs on
the machine. Both sby tasks have a time-out of 480 s.

=============  ======  =====  ===============  ======  ====
Task           Mode    Depth  Engine           Result  Time
=============  ======  =====  ===============  ======  ====
bucket_error   bmc     12     smtbmc bitwuzla  PASS    31 s
bucket_covers  cover   12     smtbmc bitwuzla  PASS    22 s
bucket_twins   sim     8 x    Verilator        PASS    14 s
                       20,000
                       cycles
=============  ======  =====  ===============  ======  ====

Depth 12 checks the states up to cycle 10. The last cover is reached in
step 7, so every drop, its response cycle and its count cycle, and a follow
of a dropped follow lie within the proof. Depth 16 took 74 s at a load
average of 15 in a run outside the make targets, on a harness that differed
only in the ``count_again`` cover and the order of the assertions.

Twelve changes to ``tgr_bucket_group`` were made one at a time in a copy and
run through ``bucket_error`` outside the make targets, at a load average of
15 to 20. Eleven failed, each within 30 s, on the property in parentheses:

- a follow from the decoder performed behind an uncorrectable word, or
  behind a read that was not performed (drop),
- the same two for a follow from the response register (drop),
- every prefetch response counted, whatever ``i_pf_expect`` (count),
- the count taken from the decoder a cycle early (count),
- only walk responses counted (count),
- ``o_lnk_double`` raised without a performed read (response),
- a walk read dropped behind an uncorrectable word (read),
- a link write dropped in the cycle of an uncorrectable response (read),
- a directory slot closed by an uncorrectable response (decide).

The twelfth, which keeps the old pointer in the response register when a
word is uncorrectable, passed. It changes only ``o_lnk_next`` of an
uncorrectable response, which is not specified, and a follow from the
register behind such a response is dropped either way.

Left out
~~~~~~~~

- The walk's side. The walk ends its chain at an uncorrectable response,
  and the hits it would have read are its own, so they are not checked
  here.
- The allocator's cut of the free list and LEAKED, which the list-path
  proofs check with the flag injected on the allocator's side.
- Flips of three or more bits, and a fault of the write path or of the
  directory RAM.
- A reset after the first cycle.
- The ``TGR_ASAP7`` build, in which the link RAM is a macro.
- Depths beyond 12, and any unbounded result.

Trigger path
------------

The trigger path takes every trigger from the fast command to the event
builder: ``tgr_trig`` decides it, queues its descriptor and, for a served
trigger, dispatches a walk over the held rows of its window, and ``tgr_evb``
emits its header, hits and trailer in trigger order. Three properties are
checked on ``tgr_trig``, ``tgr_expire``, ``tgr_walk`` and ``tgr_evb``
together. Triggers are decided in the order they arrive, every decision
that is not lost yields exactly one header in that order, and the trailer
of a served event with an empty window follows its header within a fixed
number of cycles while the encoder is ready.

Harness
~~~~~~~

``formal/tgr_formal_trigpath.sv`` instantiates the four units and connects
them as ``tgr_top`` does. The list-path side of the expire and the walk and
the encoder side of the event builder are driven by the harness. No record
is ever stored, so every decide result is an empty list, every held row is
empty and no walk chain, hit, splice or truncation starts. As for the list
path, the harness shapes its free inputs so that every channel rule holds
by construction, and the only assumption is that reset is asserted in the
first cycle and released after it.

The proof is built with ``TGR_SMALL``, which gives an 8-crossing ring and an
8-row held ring. The trigger queues keep their full size (32 served, 32
skipped, 64 descriptors, four walk slots). LATENCY is limited to 1 to 4 so
that the oldest open crossing, at most seven crossings old, fits the ring.

=====================  ======================================================
Channel                How the harness drives it
=====================  ======================================================
Fast command           A strobe at least 12 cycles after the previous one,
                       with any command code (5 to 7 included) and any tag.
Configuration          LATENCY 1 to 4, WINDOW 1 to 4, CAL_DELAY 1 to 511,
                       any CAL_TAG, any FINE_CTRL and GATE_START, and
                       GATE_LENGTH 1 to 1,024, free in every cycle.
Close                  The ingress is always ready, because it holds no
                       record. The expire's ready is its own.
Decide result          All four groups return an empty list for crossing
                       ``c`` three cycles after the close of ``c`` is taken.
Splice request         Ready free in every cycle. No splice is offered.
Link read (walk)       Grant and the error flags free, next pointer zero. No
                       read is requested.
Data read (walk)       Grant free, record zero. No read is requested.
Event item             The encoder's ready is free in every cycle.
=====================  ======================================================

Properties
~~~~~~~~~~

Triggers are numbered at the fast-command port. A TRIG strobe is one
trigger, and a calibration trigger fires on the strobe CAL_DELAY strobes
after the CAL that armed it and is numbered after a TRIG on that strobe. The
harness counts the L1ID each trigger should carry from the commands alone.
The decision pulse of ``tgr_trig`` and its tag and L1ID are read by
hierarchical name. A watched trigger number is picked by the solver and
fixed during reset, so a property stated for it holds for every trigger. In
simulation every number is recorded.

=============  ===============================================================
Property       Statement
=============  ===============================================================
decide_order   The ``k``-th decision of ``tgr_trig`` (served, skipped or
               lost) belongs to the ``k``-th trigger of the port: it carries
               that trigger's tag and L1ID and the fine-time settings active
               after its strobe's BCR, and no decision is made without a
               trigger.
header_order   The ``k``-th header that the encoder takes belongs to the
               ``k``-th decision that was not lost. It carries the tag, the
               L1ID, the skipped flag and the SEND and GATE flags of that
               decision, and its lost field
               equals the number of lost decisions since the previous kept
               one (saturating at 255). No header leaves without a decision.
trailer_bound  When the encoder takes the header of a served event, and its
               ready stays high, the event's trailer is taken at most
               ``N = 16`` cycles later, unless a finished row of the event's
               walk waited for the walk message queue.
full_queue     Under the same conditions, the trailer is taken at most
               ``N = 80`` cycles later, whatever the walk message queue
               holds.
=============  ===============================================================

The bound of 16 cycles is the sum of two parts. The walk still has up to
four held rows of the window to read. The expire withholds the held-row
grant in the decode cycle of each walk message, and every message takes at
least two cycles, so four reads take at most eight cycles. From the last
grant, the held row is registered, its empty chains are started and the row
is reported done and queued as a walk message, after which the walk ends,
the event builder sees the end and pushes the trailer. This part takes seven
cycles, and the encoder takes the trailer one cycle later.

The seven cycles hold only if the last row finds a free place in the walk
message queue (``MSG_DEPTH = 4`` of ``tgr_walk``) as soon as it is finished.
Of the finished rows, the one of the lowest walk slot and offset is queued
first, one a cycle. The expire takes a message every two cycles, or every
four cycles when the message releases its row (take, decode, fetch and
splice). A release never waits for the splice queues in this harness,
because every list is empty. When the queue is full, the last row of the
open event waits for the expire, and the rows of younger walks in lower
slots can take the places that it frees. ``trailer_bound`` therefore applies
only to events whose rows never waited, and ``full_queue`` to every event.

The bound with a full queue is derived from the queue, the number of walks
and the message rate as follows:

1. The header of the open event is taken after the trailer of every older
   event, and a walk ends only once all its rows are queued. No row of an
   older walk is left to queue.
2. Held rows are read in dispatch order, so no row of a younger walk is
   finished before the last row of the open event. Ahead of that row, at
   most ``WIN_MAX - 1 = 3`` rows of its own walk and
   ``(NUM_WALKS - 1) x WIN_MAX = 12`` rows of the younger walks can still be
   queued.
3. With the queue full, one message must leave it for each of those 15 rows
   and one for the row itself, which makes ``NUM_WALKS x WIN_MAX = 16``
   messages. The queue depth does not enter, because a full queue holds
   exactly as many messages as it has places.
4. The first of these messages is taken at most three cycles after the row
   is finished, each further one at most four cycles after the one before,
   and the row is queued in the cycle after the last one. The row waits at
   most ``3 + 15 x 4 + 1 = 64`` cycles.
5. A walk ends one cycle after its last row is queued, and only one row is
   queued a cycle, so the end of the open walk does not wait for another
   walk.

The bound with a full queue is thus ``16 + 64 = 80`` cycles. It is an upper
bound, and the twins below measure at most 37 cycles. With stored records,
truncation messages are queued ahead of completions and a release waits for
room in the splice queues, which depends on the allocator, so no bound is
stated for that case.

Each property is written twice in the harness, as for the list path:

=============  =====================================  ========================
Property       Formal form                            Verilator twin
=============  =====================================  ========================
decide_order   ``assert (decide_in_order)``           ``a_decide_in_order``
header_order   ``assert (header_in_order)``           ``a_header_in_order``
trailer_bound  ``assert (!trailer_late)``             ``a_trailer_bound``, a
                                                      sequence of the header,
                                                      ``N - 1`` ready cycles
                                                      without the trailer and
                                                      one more ready cycle
full_queue     ``assert (!trailer_late_full)``        ``a_trailer_full_bound``,
                                                      the same sequence with
                                                      ``N = 80``
=============  =====================================  ========================

A finished row waits in every cycle in which it is not queued. The harness
notes such a wait per walk slot in
``slot_waited_r`` until the next walk is dispatched into the slot, and
``trailer_bound`` does not apply to an event whose slot has the note. It
reads ``row_done``, ``done_chain``, ``msg_push`` and ``msg_push_data`` of
``tgr_walk`` by hierarchical name.

The twins run in ``dv/formal_sim/tb_formal_trig.sv`` for eight seeds of
20,000 cycles, with the unit assertions active. The seeds vary the
encoder's stall rate from 5 % to 65 %, and the even seeds also stop the
encoder for 800 cycles now and then, so that the skip queue fills and
triggers are lost. The testbench fails a seed that shows no served trailer,
no skipped header or no calibration trigger.

Four more seeds run the fill case (``+fill``), which fills the walk message
queue. A strobe is offered every crossing, mostly TRIG and CAL with WINDOW 4
and CAL_DELAY 1 to 3, LATENCY changes often, and the encoder stops for 1 to
200 cycles now and then, so that walks are dispatched close together. A
fill seed fails if no timed trailer came after a row that waited for the
queue. Each seed prints its longest trailer time with and without such a
wait.

Invariants
~~~~~~~~~~

``decide_order`` is proved by induction with eight strengthening
invariants, written as assertions in the harness and checked in the same
task and in simulation (``order_invariants[7:0]``). They tie the pending
triggers of ``tgr_trig`` to the strobe spacing, the calibration state and
L1ID of the unit to the harness's own count, and the tags of the pending
triggers to the watched record.

``header_order`` carries eleven more invariants (``order_invariants[18:8]``).
The kept decisions not yet taken as headers equal the descriptor queue level
plus the descriptors in the output skid buffer of ``tgr_trig`` and the
headers in the event builder's output skid buffer, the watched descriptor
sits at its offset in the queue or in one of the skid buffers, the lost
count agrees, the skip count equals the skipped descriptors in the queue and
the trigger unit's skid buffer, and the served count equals the served
descriptors there plus the served events past them. These invariants hold in simulation and in the
bounded run, but the induction step did not finish (see Results).

``trailer_bound`` carries sixteen invariants (``trailer_invariants``): no
engine chain, hit, splice or truncation exists, every list that a row or a
queue can still hand on is empty, the open event owns a busy walk that is
read first, and walks are begun in dispatch order. They are checked in
simulation only. The formal task checks the two bounds alone, and
``CHECK_TRAILER_INDUCTION`` adds them for a k-induction run.

The invariants read registers of all four units by hierarchical name, so a
change to those names must be followed in the harness.

Primitive assertions (FIFO overflow and underflow, count range, skid state,
RAM address range) are checked in the two bounded tasks. They are removed
from ``decide_order``, whose invariants do not cover the walk and expire
queues.

Results
~~~~~~~

``decide_order`` is proved by 1-induction, so it holds at every depth.
``header_order`` and ``trailer_bound`` are bounded model checks from reset,
and a depth of ``N`` again covers the reset cycle and the ``N - 1`` cycles
after it. ``make formal`` checks header order to depth 28. ``make
formal-deep`` checks it to depth 32 (task ``header_order_deep``) and runs
``trailer_bound`` at depth 44. Both tasks used to run in ``make formal`` at
these depths. The depth of header order was cut and the trailer task moved
because at full depth each took more than a third of its time-out, and
``header_order`` reached it on a heavily loaded machine (see Run times and
time-outs).

The run times below were measured before release 1.0, on the trigger path
before the link response register, by ``make formal`` and ``make
formal-deep``, each with two jobs in parallel, on a shared machine while two
layout runs loaded it. The load average was 8.5 to 11 during ``make formal``
and 8.1 to 12.5 during ``make formal-deep``. The twins reused the
Verilator build of the run before, in which they took 32 s with the build.
On release 2.0, in the ``.ci/run`` of this tree at a load average of about
5, ``header_order`` (result ``trig_header_order``) took 109 s of its 540 s
time-out. The other trigger-path times of release 2.0 are not recorded.

=================  =====  ============  ===============  ================  ======
Property           Mode   Depth         Engine           Target            Time
=================  =====  ============  ===============  ================  ======
decide_order       prove  1             smtbmc yices     make formal       6 s
header_order       bmc    28            smtbmc bitwuzla  make formal       148 s
trig_twins         sim    8 (+ 4 fill)  Verilator        make formal       1 s
                          x 20,000
                          cycles
header_order_deep  bmc    32            smtbmc bitwuzla  make formal-deep  226 s
trailer_bound      bmc    44            abc bmc3         make formal-deep  213 s
=================  =====  ============  ===============  ================  ======

Strobes are at least 12 cycles apart, so the first three come in cycles 1,
13 and 25 at the earliest. The first header can be taken in cycle 6 and the second in
cycle 18, as a cover on the header take showed in a copy of the harness run
outside the make targets. The first served header can be taken in cycle 26
(BCR in cycle 1, TRIG in cycle 13, LATENCY and WINDOW 1). Depth 28 checks
every header taken up to cycle 27, the first served one included, and depth
32 extends this to cycle 31.

Depth 44 checks the 16-cycle bound for every served header taken up to cycle
27. The same run with the bound set to 5 cycles fails in cycle 31, which
shows that the check is reached. Because no served header is taken before
cycle 26, the 16-cycle bound cannot fail before cycle 42, and a depth below
43 would not check it at all. ``trailer_bound`` was therefore moved whole to
``make formal-deep`` rather than cut, and in ``make formal`` both trailer
bounds are checked by the twins alone. The 80-cycle bound cannot fail before
cycle 106, so within depth 44 only the twins check it. In the fill seeds of
the twins, the message queue is full in 854 to 1,179 of the 20,000 cycles,
the longest trailer comes 37 cycles after its header, and the longest one
whose rows never waited comes after 13 cycles.

Both bounded properties were attempted unbounded twice. ``abc pdr`` ran for
nine minutes on each, before the invariants were written, without
converging. K-induction with the invariants above then proved
``decide_order``, but for ``header_order`` the induction step with the
descriptor queue (64 entries, counted relative to its read pointer) and the
whole served-trigger queue in its cone did not return: yices ran for eight
minutes at depths 1 to 8, bitwuzla for five minutes at depth 4 and
boolector for two minutes at depth 1 before they were stopped. For
``trailer_bound`` the induction found states outside the reachable set that
the thirteen invariants written then do not exclude, the first being a walk message for a
held row with no references left. Excluding them needs a count of the
references of every held row across the served-trigger queue, the expire's
close queue and the walk messages, and a record of the held rows written
since reset, because the held ring is not reset. Both properties therefore
stay bounded at the depths above.

Findings
~~~~~~~~

The check ``a_close_refs_range`` of ``tgr_expire`` required a close to carry
at most four references (``WIN_MAX``), but the close channel allows five,
because a TRIG and a calibration trigger on one strobe are both served with
the same window. The twin run with WINDOW 4 stopped on it. For example, TRIG
on four consecutive strobes with WINDOW 4 and a calibration trigger that
fires on the fourth gives one crossing five served triggers, and its close
carries five references. The expire stores the count in three bits and
releases the row after five walk messages, so only the check disagreed with
the specification. The check now allows ``WIN_MAX + 1``, and the testbench
draws WINDOW from 1 to 4.

Left out
~~~~~~~~

- Stored records, hits, truncations and link errors. Every window is empty,
  so the walk engines, the slot buffers and the splice path are idle.
- The outcome of admission. Whether a trigger is served, skipped or lost is
  recorded as the unit decides it, and only the order and the header fields
  listed above are checked. BCID and window of the header are not checked.
- The crossing state for the ingress (``o_seq``, ``o_open_span``,
  ``o_epoch``) and the close schedule itself, except as it gates walks.
- Back-pressure of the ingress on the close channel, LATENCY above 4, a core
  reset after the first cycle, and strobe spacing other than at least 12
  cycles.

Merge and bond
--------------

The source FIFOs, the merge and the bond of ``tgr_agg`` carry the frames of
the four instances onto one, two or four bonded lanes. Two properties are
checked on four ``tgr_agg_src`` at a depth of four blocks, ``tgr_agg_merge``
and ``tgr_agg_bond`` with its four ``tgr_agg_lane``. Frames are never
interleaved, neither on the merged stream nor on the lanes, and every block
of a source leaves once and in the order in which it entered.

Harness
~~~~~~~

``formal/tgr_formal_aggpath.sv`` instantiates the units and connects them as
``tgr_agg`` does, without the mode controller and the register file. Its
parameter ``PART`` selects what it contains:

=========  ====================================================================
Part       Units and check points
=========  ====================================================================
chain      Sources, merge and bond. Checked on the merged stream and the
           lanes.
merge      Sources and merge, with the bond's ready free in every cycle.
           Checked on the merged stream.
bond       Bond and lanes, fed by a merged stream that the harness makes.
           Checked on the lanes.
=========  ====================================================================

The harness drives every channel from free inputs and shapes them so that
each rule holds by construction, which lets the same file run in
simulation:

=====================  ======================================================
Channel                How the harness drives it
=====================  ======================================================
Instance block         A raw block, offered in any cycle and held until it
                       is taken. The blocks of a source follow the frame
                       rules of the source FIFO: a header, data blocks and a
                       trailer, or a service block alone, with idles
                       anywhere. Payloads are free, apart from the type
                       byte and bits 62 and 63 (see Marks).
Routing                Raw, to the FIFO. ``i_src_rst_n`` is high and the
                       independent path is closed.
Configuration          START_LEVEL, AM_PERIOD (16 to 65,535) and the lanes
                       code are picked during reset and then fixed.
                       START_LEVEL is 1 to 32 in simulation and 1 to 5 in
                       the proofs, because with four FIFO entries every
                       level above 4 behaves as 5. Levels above the FIFO
                       depth, which the 32-entry FIFO does not allow, keep
                       a long frame waiting until no other source holds a
                       ready frame, and are kept as a wider case.
Lane command           CMD_BOND at the picked ``N`` from reset until its done
                       pulse, and no command after it.
Merged stream (bond)   Frames of any source, whole and one after another,
                       each item held until it is taken, with the source
                       field, source and last flag set as the merge sets
                       them.
Lane ready             Free on every lane in every cycle.
=====================  ======================================================

The only assumption in the proofs is that reset is asserted in the first
cycle and released after it. Protocol errors, aborts, source resets and
later core resets are left out by construction, not assumed away.

Check points
~~~~~~~~~~~~

On the merged stream the harness reads every transfer from
``tgr_agg_merge``. On the lanes it reads every block as the lane takes it,
waits until every active lane has taken its block of the round and then
reads the round in lane order, lane 0 first. Idles and markers are dropped.
A header or service block names its source in its source field, and data
blocks and trailers belong to the frame whose header came last, as in the
Receiver section of the interface specification.

The lane block is read in two ways. The harness has its own descrambler
(x^58 + x^39 + 1, ``P[0]`` first, all ones after reset) that runs on every
block taken from a lane. It also taps the block before the scrambler, as it
enters the lane output register (``load``, ``load_payload`` and
``load_sync`` of ``tgr_agg_lane``, read by hierarchical name). The proofs
check the frames and the order on the tapped blocks (``TAP`` set), and
check that every descrambled block equals its tap. The twin checks the
frames and the order on the descrambled blocks.

Marks
~~~~~

A watched source is picked by the solver and fixed during reset. When the
solver sets the mark input for a block of that source, the block carries
mark 1 in payload bits 62 and 63, and the next block it marks carries mark
2. No unit reads these bits, and every unmarked block has them clear. If any
two blocks of a source could leave out of order, a trace that marks them
fails. A block that is lost before a later one leaves, or that leaves twice,
also fails. In simulation a new pair is marked once the second block of the
last pair has left.

Properties
~~~~~~~~~~

==============  ==============================================================
Property        Statement
==============  ==============================================================
merge_frames    On the merged stream a header or service block comes only
                outside a frame, and a data block or trailer only inside
                one. The source of every item equals the source field of its
                header or service block, the last flag is set on trailers and
                service blocks only, and no item is an abort.
merge_hold      A merged item that is not taken is offered unchanged in the
                next cycle.
merge_pair      Marked block 1 leaves the merge once, as a block of the
                watched source and with the content it entered with, source
                field aside. Marked block 2 leaves once, after block 1.
lane_frames     The frame rule of merge_frames holds on the lanes, read in
                rounds.
lane_rounds     No lane takes a block of the next round before every active
                lane has taken its block of this round, and lanes ``N`` to 3
                send idles only.
lane_scrambled  Every block taken from a lane descrambles to the block tapped
                before the scrambler.
lane_pair       The statement of merge_pair holds on the lanes.
==============  ==============================================================

The twin adds a scoreboard that records every block of every source as it
enters and compares every block that leaves, on the merged stream and on
the lanes, with the record at its position (``a_merge_order``,
``a_lane_order``). It also checks that no source has more blocks out than
in (``a_counts``).

Each property is an immediate assertion in the proofs and a concurrent
assertion in the twin (``a_<property>``), on the same harness signals.
``CHECK_FRAMES`` selects merge_frames, merge_hold, lane_frames, lane_rounds
and lane_scrambled, and ``CHECK_ORDER`` the two pair properties. The units'
own assertions sit under ``ifndef SYNTHESIS``, which ``read_slang``
defines, so they take no part in the proofs. They run in the twin.

Tasks and depth
~~~~~~~~~~~~~~~

The lanes set the depth. Each lane offers a block at most every six cycles,
and after reset every lane sends one idle round and then the marker round
of CMD_BOND, so the first frame round is taken in step 15 and the next in
step 21. The bond tasks therefore run to depth 22, which includes a frame
over two rounds at every ``N``. A frame over three rounds needs depth 28.
With ``N = 1`` that proof takes about four minutes and runs in ``make
formal-deep``. On the sources a FIFO is full in step 6 and the merge task
runs to depth 12.

================  =====  ======  =====  =====================================
Task              Part   ``N``   Depth  Target
================  =====  ======  =====  =====================================
agg_merge         merge          12     ``make formal``
agg_bond_1        bond   1       22     ``make formal``
agg_bond_2        bond   2       22     ``make formal``
agg_bond_4        bond   4       22     ``make formal``
agg_covers_bond   bond   free    22     ``make formal``, cover
agg_covers_chain  chain  free    16     ``make formal``, cover
agg_twins         chain  by      sim    ``make formal``, Verilator
                         seed
agg_chain         chain  free    16     ``make formal-deep``
agg_bond_1_deep   bond   1       28     ``make formal-deep``
agg_covers_deep   bond   1       28     ``make formal-deep``, cover
================  =====  ======  =====  =====================================

The merge task shows, for any behaviour of the bond's ready, that the merged
stream keeps the rules by which the harness makes the stream of the bond
part, and the bond tasks show that every such stream leaves the lanes with
its frames whole and in order. Taken together they check the whole path
for as long as both hold, which is to depth 12. The chain task checks the
whole path in one model to depth 16, where a marked block leaves the lanes
after its FIFO was full.

The two cover tasks name, for each cover, the proof whose depth must reach
it, and fail when a cover is not reached or is reached in a step at or
beyond that depth. Because the merge part has a free ready and the bond part
a free stream, a state of the chain part is also a state of both.

=================  ===========  ====  ======================================
Cover              Proof        Step  State
=================  ===========  ====  ======================================
fifo_full          merge        6     The FIFO of the watched source is
                                      full.
merge_full_out     merge        8     Marked block 1 leaves the merge after
                                      its FIFO was full.
merge_pair         merge        9     Marked block 2 leaves the merge after
                                      its FIFO was full.
lane_full_out      chain        15    Marked block 1 leaves the lanes after
                                      its FIFO was full.
lane_pair          bond_1       15    Marked block 2 leaves the lanes.
span_one_lane      bond_1       21    A frame leaves over two rounds, N = 1.
span_two_lanes     bond_2       21    The same with N = 2.
span_four_lanes    bond_4       21    The same with N = 4.
span_three         bond_1_deep  27    A frame leaves over three rounds,
                                      N = 1.
=================  ===========  ====  ======================================

Results
~~~~~~~

The run times below were measured before release 1.1 was named, by the
result targets of ``make formal`` for these tasks, two jobs in parallel, on
the shared machine with three layout runs (load average 16 to 19). They took
6 minutes 36 seconds in all. The tasks ``chain`` and ``bond_1_deep`` of
``formal/aggpath.sby``, which ``make formal-deep`` now runs as ``agg_chain``
and ``agg_bond_1_deep``, were run with ``sby`` alone, two tasks at a time,
at the same load, and ``agg_covers_deep`` by its result target. On release
2.0, in the ``.ci/run`` of this tree at a load average of about 5,
``agg_bond_4`` took 172 s of its 540 s time-out. The other times of these
tasks on release 2.0 are not recorded.

================  ======  ======  ===============  ======  ======
Task              Mode    Depth   Engine           Result  Time
================  ======  ======  ===============  ======  ======
agg_merge         bmc     12      smtbmc bitwuzla  PASS    121 s
agg_bond_1        bmc     22      smtbmc bitwuzla  PASS    43 s
agg_bond_2        bmc     22      smtbmc bitwuzla  PASS    166 s
agg_bond_4        bmc     22      smtbmc bitwuzla  PASS    268 s
agg_covers_bond   cover   22      smtbmc bitwuzla  PASS    69 s
agg_covers_chain  cover   16      smtbmc bitwuzla  PASS    97 s
agg_twins         sim     8 x     Verilator        PASS    21 s
                          20,000
                          cycles
agg_chain         bmc     16      smtbmc bitwuzla  PASS    278 s
agg_bond_1_deep   bmc     28      smtbmc bitwuzla  PASS    254 s
agg_covers_deep   cover   28      smtbmc bitwuzla  PASS    14 s
================  ======  ======  ===============  ======  ======

``agg_bond_4`` takes half of its 540 s time-out at this load, more than the
third that the other tasks of ``make formal`` keep to (see Run times and
time-outs). Its last three steps take two thirds of the time, so one step
less would halve it, but step 21 is the first in which a frame ends in its
second round. Bitwuzla was the fastest engine on it: with the same task,
bitwuzla finished step 17 after 33 s, ``abc bmc3`` after 64 s, boolector
had reached step 16 after 83 s, and yices was still in step 16 after 90 s,
when the three were stopped. The tap and the fixed ``N`` are there for
speed. With ``N`` free and the first form of the order check (below), the
bond part started step 19 after 237 s when it was checked on the
descrambled blocks, and after 74 s when it was checked on the tap.

The bond part was also run to depth 28 with ``sby`` alone, at the same
load. With ``N = 2`` it passed after 1,101 s. With ``N = 4`` it reached its
1,800 s time-out in step 27, after every earlier step had passed, so a frame
over three rounds of four lanes is not proved. Neither run is in a make
target, because the one that passed takes more than a third of the
30-minute time-out.

A first form of the order check recorded one watched block at a free
position and counted the blocks of its source in and out. On the bond part
with ``N = 4`` and the order check alone, it started step 20 after 46 s and
the marked pair after 44 s, so neither form is faster. The proofs use the
pair, which needs no counter, and the twin keeps the counting scoreboard as
well.

Induction was not reached. ``abc pdr`` on the merge part and on the bond
part with ``N = 1``, both with every property, ran for its 420 s budget
without a result, and no strengthening invariants were written.

The twins run in ``dv/formal_sim/tb_formal_agg.sv`` for eight seeds of
20,000 cycles with the unit assertions active. The seeds take ``N`` in turn
as 1, 2 and 4, offer from 0.3 to 3 times the load that the lanes carry,
draw the lane ready at 50 % to 100 %, and stop a lane for up to 60 cycles
now and then. AM_PERIOD is 16 to 55, so periodic marker rounds fall between
the frames. A seed fails if no frame over three rounds left the lanes, no
FIFO was full, fewer than two marker rounds were sent or no marked pair
completed.

Four changes to the units were made one at a time in a copy and run in the
twin for two seeds of 3,000 cycles: a merge that ignores its frame lock,
lanes 0 and 1 swapped in the frame rounds of the bond, a lane scrambler tap
moved from bit 39 to bit 38, and a FIFO read pointer that skips a slot on a
push and pop in the same cycle. Harness assertions failed on each of them,
and the units' own assertions on all but the swapped lanes. The first two
were also run in the proofs: ``agg_merge`` fails merge_frames in step 5 and
``agg_bond_4`` fails lane_frames in step 15.

Left out
~~~~~~~~

- Protocol errors, aborts and source resets, which the harness never
  causes.
- Mode changes other than the first CMD_BOND: resize, unbond, PRBS, and
  the independent path with its handover markers.
- Periodic marker rounds in the proofs. AM_PERIOD is at least 16 rounds,
  beyond every depth here, so only the twins send them.
- Frames over three rounds or more with two or four lanes, which no make
  target proves and the twins check.
- Payload bits 62 and 63 of unmarked blocks, which are always clear.
- Lane skew at a receiver. The harness reads each block as its lane takes
  it.
- The mode controller, the register file and their counters.

Input stage
-----------

``tgr_agg_in`` is checked alone against a model of the stage written from
its specification (the ``tgr_agg_in`` section of the microarchitecture and
Input stage in the ``tgr_quad`` chapter of the interface specification).
The main proof is unbounded.

Harness
~~~~~~~

``formal/tgr_formal_agg_in.sv`` connects one stage to free inputs and shapes
them as the instance lane rules require:

=====================  ======================================================
Channel                How the harness drives it
=====================  ======================================================
Instance block         Any block, offered in any cycle and held unchanged
                       until it is taken. An instance reset clears the offer,
                       and no block is offered while it lasts. ``i_valid``
                       and the transfer are closed in a core reset of
                       ``tgr_agg``, as ``tgr_agg`` closes them.
Level ``i_raw``        Free in an instance reset. Otherwise it may change
                       only when no block is offered in the cycle before the
                       change or in the cycle after it. This is the looser
                       reading of the rule that ``o_lane_raw`` changes only
                       in a cycle without an offer, and it is needed to
                       take a scrambled block behind a raw one.
Staged ready           Free in every cycle.
Resets                 ``i_rst_n`` is low in the first cycle. After it, both
                       resets are free.
=====================  ======================================================

The model keeps the count and raw marks of the stage entries, the level
registered at the last edge, the quiet count and the hidden cycle. It pops
the head when the stage shows it and ``i_ready`` is high, appends the mark
of every block taken, and in an instance reset drops the raw marks and keeps
the scrambled ones in order. A scrambled entry that moves up over a dropped
raw head is hidden for one cycle. The quiet count is loaded with
``BLOCK_CYCLES - 2`` when a scrambled head leaves and counts down to zero.

One block is followed through the stage. The solver picks it when it is
taken and the harness records its content, its mark and the number of
entries ahead of it. That number goes down with every pop and every entry
ahead that an instance reset drops, and the block leaves when it is popped
with nothing ahead. If the stage lost, doubled or reordered a block, a trace
that follows the block behind the fault fails order_ok or head_ok.

Properties
~~~~~~~~~~

===========  ================================================================
Property     Statement
===========  ================================================================
order_ok     The followed block leaves with its content and mark. Taken with
             head_ok and shown_ok, every block taken leaves exactly once and
             in order, except a raw block dropped in an instance reset, and
             no scrambled block is dropped.
head_ok      While the followed block is the head and ``o_valid`` is high,
             ``o_block`` is the followed block.
shown_ok     ``o_valid`` is high only when the model holds a block that is
             not hidden. It is low with a block in the model only in a
             hidden cycle or in the cycle after an instance reset dropped a
             block.
level_ok     ``o_raw`` is the mark of the head when the model holds a block,
             and the registered level otherwise.
ready_ok     ``o_ready`` equals the ready rule on the model state: an entry
             free when the registered level is raw, and an empty stage with
             a quiet count of zero when it is scrambled. ``o_ready`` is thus
             a function of registered state.
room_ok      No block is taken into a full stage.
hold_ok      A head that is offered and not taken in a cycle with
             ``i_src_rst_n`` high is offered unchanged, with its mark, in the
             next cycle.
valid_ok     ``o_valid`` is high exactly when the model holds a block that
             is not hidden.
===========  ================================================================

Each property is an immediate assertion, ``CHECK_STAGE`` selects all but
valid_ok, and ``CHECK_VISIBLE`` selects valid_ok. The assertions inside
``tgr_agg_in`` are not part of the proof, because ``read_slang`` defines
``SYNTHESIS``.

Tasks and results
~~~~~~~~~~~~~~~~~

The covers show that the states of the properties are reachable, each below
the depth of the bounded task:

===================  ====  ==================================================
Cover                Step  State
===================  ====  ==================================================
raw_left_in_reset    2     A raw head leaves in the first cycle of an
                           instance reset.
raw_dropped          3     The followed block is dropped in an instance
                           reset.
full                 3     Both entries are full.
quiet_hold           3     A block is offered to an empty stage at the
                           scrambled level, and the quiet count holds the
                           ready low.
scrambled_kept       4     The followed block is scrambled, is kept across
                           an instance reset, and leaves.
moved_up             5     The followed scrambled block moves up over a
                           dropped raw head and is hidden.
second_left          5     The followed block, taken behind another, leaves.
===================  ====  ==================================================

The times below were measured by the result targets of ``make formal``,
two jobs in parallel, at a load average of 3 to 8.5. The whole target took 8
minutes 54 seconds in that run. Every input stage task has a time-out of
540 s.

=================  ======  =====  ===============  ======  ====
Task               Mode    Depth  Engine           Result  Time
=================  ======  =====  ===============  ======  ====
agg_in_prove       prove          abc pdr          PASS    1 s
agg_in_bmc         bmc     20     smtbmc bitwuzla  PASS    7 s
agg_in_covers      cover   12     smtbmc bitwuzla  PASS    1 s
agg_in_visible     bmc     12     smtbmc bitwuzla  PASS    0 s
=================  ======  =====  ===============  ======  ====

``abc pdr`` proves every property of ``CHECK_STAGE`` for all depths, with no
invariants written for it. The bounded task checks the same properties with
a second engine to depth 20. k-induction (``mode prove`` with ``smtbmc
bitwuzla``) was also tried at k = 4, 8 and 16, and each step failed on
states that reset cannot reach, so it is not a make target.

Twelve changes to ``tgr_agg_in`` were made one at a time in a copy, and
``agg_in_prove`` and ``agg_in_bmc`` failed on each of them: no hidden cycle,
scrambled entries dropped, raw entries kept, no shift at a pop, a pop that
leaves its entry behind, a block taken into entry 0 over the head, a block
taken behind the head with stale content, the mark taken from the
registered level, ``o_raw`` from the level alone, a quiet count one short,
a ready that ignores a full stage, and a ready gated by ``i_src_rst_n``.

Findings
~~~~~~~~

The first version of the stage hid a scrambled head that did not move.
When the head was scrambled and a raw block behind it was dropped in an
instance reset, ``o_valid`` was low in the next cycle and then high again
with the same block, although the specification hides only a scrambled
entry that moves up over a dropped raw head. ``agg_in_visible`` failed
valid_ok in step 5 on this trace: a scrambled block taken into the empty
stage, the level turning raw, a raw block taken behind it while ``i_ready``
stayed low, and ``i_src_rst_n`` low for one cycle. The stage now hides its
head only when it moved up, and the task passes. ``make formal`` can still
run a task as a known failure (``AGG_IN_KNOWN`` in ``formal/Makefile``), which
it counts apart only when the task fails an assertion.

With the looser reading of the lane rule, a scrambled block can be taken
behind a raw head, because the ready follows the level of the cycle before
the take (cover moved_up). Read strictly, so that the level changes only in
a cycle without an offer, the rule lets a scrambled block into an empty
stage only, and a cover run with that reading did not reach moved_up within
depth 12.

Left out
~~~~~~~~

- Blocks offered during an instance reset, which the lane rules of the
  instance exclude.
- The routing by ``tgr_agg_src`` and the lane timing. ``i_ready`` is free,
  so a raw head may also leave toward the FIFO in the first cycle of an
  instance reset.
- A simulation twin with the assertions inside ``tgr_agg_in`` active.

Run times and time-outs
-----------------------

A task that reaches its time-out fails. The time-out is 480 s for the
list-path and bucket tasks and 540 s for the trigger-path, merge, bond and input stage
tasks of ``make formal``, and
30 minutes for the covers task and the proofs of ``make formal-deep``. Each
task of ``make formal`` should take no more than about a third of its
time-out when it runs on a lightly loaded machine, so that a loaded
CI machine still finishes it.
Up to release 1.1 no lightly loaded machine was at hand for the figures of
this section, so every one of them was measured under load, which can only
lengthen a run. On release 2.0 the ``.ci/run`` of this tree ran at a load
average of about 5, and the slowest tasks of ``make formal`` took 172 s of
540 s (``agg_bond_4``), 109 s of 540 s (``trig_header_order``) and 69 s of
480 s (``conservation``). The other figures of this section were measured
on release 1.0 or before it.

With ``abc bmc3`` at depth 32, ``header_order`` took 285 s in an earlier
run, and it reached its time-out after step 30 in a run of ``make formal``
at a load average of 16 to 18. ``trailer_bound`` at depth 44 took 204 s and
379 s in the same two runs. The table below compares ``make formal`` before
and after the trigger-path tasks were changed, on a machine with two layout
runs. The first run took 8 minutes 12 seconds at a
load average of 6 to 15.6, which rose to about 15 while the trigger-path
tasks ran. The second took 5 minutes 34 seconds at 8.5 to 11. A third run
of the same tasks, at a load average of 6 to 9, took 4 minutes 17 seconds,
with 96 s for ``conservation`` and 118 s for ``header_order`` as the longest
tasks.

=============  =====  ===============  ========  =========  =========
Task           Depth  Engine           Time-out  Before     After
=============  =====  ===============  ========  =========  =========
conservation   12     smtbmc bitwuzla  480 s     110 s      120 s
free_count     16     smtbmc bitwuzla  480 s     66 s       70 s
single_alloc   17     smtbmc bitwuzla  480 s     75 s       89 s
reuse          14     smtbmc bitwuzla  480 s     50 s       58 s
invariants     12     smtbmc bitwuzla  480 s     92 s       106 s
decide_order   1      smtbmc yices     540 s     5 s        6 s
header_order   32     abc bmc3         540 s     291 s      moved
header_order   28     smtbmc bitwuzla  540 s                148 s
trailer_bound  44     abc bmc3         540 s     227 s      moved
=============  =====  ===============  ========  =========  =========

The engines were compared by running ``sby`` on ``trigpath.sby`` with the
engine line of the task replaced, two tasks at a time, at a load average of
4 to 12. Runs that had fallen well behind the fastest engine were stopped,
so they have no result. Every time is counted from the start of the task.

=============  =====  ================  ==================  ======  =========
Task           Depth  Engine            Last step finished  Time    Result
=============  =====  ================  ==================  ======  =========
header_order   32     smtbmc bitwuzla   31                  225 s,  PASS
                                                            208 s
header_order   32     abc bmc3          31                  268 s   PASS
header_order   32     smtbmc yices      27 after 255 s      294 s   stopped
header_order   32     smtbmc boolector  21 after 147 s      169 s   stopped
header_order   32     btor btormc       12 after 161 s      190 s   stopped
trailer_bound  44     abc bmc3          43                  223 s   PASS
trailer_bound  44     smtbmc bitwuzla   43                  303 s   PASS
trailer_bound  44     smtbmc yices      36 after 246 s      247 s   stopped
=============  =====  ================  ==================  ======  =========

Bitwuzla was the fastest engine on ``header_order``, but at depth 32 it still
took more than 180 s, a third of the time-out. Depth 28 took 148 s in
``make formal`` at a load average of 8.5 to 11, so the task was cut to that
depth, and depth 32 runs in ``make formal-deep``. On ``trailer_bound`` no
engine finished within 180 s, and no depth below 43 checks the bound, so
the task runs only in ``make formal-deep``, with ``abc bmc3``.

On release 1.0, ``make formal-deep`` took 14 minutes 15 seconds at a load
average of 7.4 to 14.3, right after the run of ``make formal`` given under
Results of the list path, which took 6 minutes at 14.5 to 17.7. The covers task runs before
``conservation_deep`` and is timed on its own. Before the covers were
added, the target took 7 minutes 19 seconds at 8.1 to 12.5.

=================  =====  ===============  ========  ======
Task               Depth  Engine           Time-out  Time
=================  =====  ===============  ========  ======
covers             24     smtbmc bitwuzla  1,800 s   260 s
conservation_deep  14     smtbmc bitwuzla  1,800 s   594 s
header_order_deep  32     smtbmc bitwuzla  1,800 s   227 s
trailer_bound      44     abc bmc3         1,800 s   174 s
=================  =====  ===============  ========  ======

The list-path tasks of ``make formal`` keep their depths and engine, because
each took at most a quarter of its time-out in the runs above. Other engines
were not tried on them, except on ``conservation_deep`` at depth 13, where
bitwuzla was the fastest (see Conservation through the list-path states).
``conservation_deep`` at depth 14 took a third of its time-out. The closest
to its time-out in ``make formal`` is ``conservation``, which took 326 s of
its 480 s at a load average of 16 to 18 on the design before the last
changes to ``tgr_alloc``, 114 s at 14.5 to 17.7 on release 1.0 and 69 s at
about 5 on release 2.0.
