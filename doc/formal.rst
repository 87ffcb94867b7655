Formal proofs of the list path
==============================

The list path is the allocator, the bucket and the expire: the units that
hand out buffer entries, chain them into crossing sublists, decide, hold and
return them. SymbiYosys checks two things on these three units together. No
entry is lost or duplicated (entry conservation), and no entry is handed out
while it is still live (single allocation). Each property is also written as
concurrent SVA and checked in Verilator on random stimulus.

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
=====================  ======================================================

Record contents are zero, because no property reads them.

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
================  ============================================================

The watched entry is followed through the channels. It becomes live with its
APPEND op, belongs to crossing ``c`` from two cycles later (the bucket's
decide latency), is decided when the bucket returns the result of ``c``, and
is free again when the allocator takes a splice whose head is the head of
that result. A held list keeps its head, because truncation is left out.

The conservation count reads unit state by hierarchical name: the fresh
pointer, pool flags and list count of ``tgr_alloc_group``, the slot flags,
update stage and directory words of ``tgr_bucket_group``, and the queues,
reference counts, held rows and message state of ``tgr_expire``. A change
to those names or to the expire's message state encoding must be followed in
the harness.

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
================  ==================================  ========================

The twins run in ``dv/formal_sim/tb_formal_sim.sv``, which drives the harness
from ``$urandom`` for eight seeds of 20,000 cycles. The unit assertions
inside ``ifndef SYNTHESIS`` are active in that run too. Yosys reads the units
with ``SYNTHESIS`` defined, so in the proofs only the assertions of the
primitives (FIFO overflow and underflow, RAM address range) are checked
besides the harness properties.

Results
-------

Every proof is a bounded model check from reset. A depth of ``N`` covers the
reset cycle and the ``N - 1`` cycles after it. The run times below were
measured by ``make formal`` with two jobs in parallel, on a shared machine.
The whole run took 3 minutes 57 seconds.

================  =======  ===============  =========================  ======
Property          Mode     Depth            Engine                     Time
================  =======  ===============  =========================  ======
conservation      bmc      12               smtbmc bitwuzla            150 s
free_count        bmc      16               smtbmc bitwuzla            85 s
single_alloc      bmc      17               smtbmc bitwuzla            139 s
reuse             cover    14               smtbmc bitwuzla            66 s
sva_twins         sim      8 x 20,000       Verilator                  21 s
                           cycles
================  =======  ===============  =========================  ======

The depths are bounded by solver time. The time per step roughly doubles
beyond these depths, so one more step costs several minutes. ``abc pdr`` ran
for about seven minutes on each of the three properties (on a version of the
harness that summed all four groups at once) without converging, so no
unbounded result is claimed. The watched entry is first reused at step 12,
so single allocation is checked across at least one complete return of an
entry through the free list. Conservation at depth 12 stops one step short
of that first reuse.

``make formal`` prints one line per property with its result, mode, depth,
engine and time, then ``N passed, M failed``. A task that ends without a
status, with an error or with an undecided result is counted as failed. A
failing task leaves its trace in ``build/formal/<property>/engine_0``.

Left out
--------

- Walk truncations and link errors. No fault is injected into the link RAM,
  so a free-list cut can only come from reading a word that was never
  written, which the proofs would show as a leak or a double allocation.
- A core reset after the first cycle.
- The ingress, the trigger unit and the walk themselves. Their sides are
  modeled only by the channel rules above, so a fault in those units is not
  found here.
- Record contents and the hit buffer data path.
- Depths beyond those in the table.
