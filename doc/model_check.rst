Model check of the list protocol
================================

Every entry of a group moves between the fresh pointer, the linked free list,
the prefetch pool, the sublists of open crossings and the held rows without
being copied. Only its link word in the link RAM records where it goes next.
Two Murphi models check this list protocol at the smallest size at which its
requests collide, beside the RTL of ``tgr_alloc``,
``tgr_bucket``, ``tgr_expire`` and ``tgr_walk``:

* ``dv/model/list_protocol.m`` models the messages among the ingress stream,
  the allocator, the bucket, the expire and the walk, in any interleaving.
* ``dv/model/group_pipeline.m`` models one group cycle by cycle, with the
  directory pipeline and its forwarding, the link RAM ports, the free list
  with two prefetch reads in flight, the prefetch pool and the splice write.

You run both with ``make model``, which calls ``dv/model/run.sh``. The script
needs the Debian package ``rumur`` and a C compiler. It writes each verifier
and its log to ``build/model``, compiles the C code with
``-O2 -mcx16 -pthread``, runs it on two threads and prints one line per check
and a final count of passed and failed checks. A missing tool, a build error,
an error trace, a run past five minutes or a missing counterexample fails
the target. ``make model`` is not part of CI.

Protocol
--------

Both models follow the storage and ordering rules of the microarchitecture
specification. The rules that the models depend on are the following:

* The free pool of a group is the fresh pointer, a linked free list with
  head, tail and an explicit empty state, and a prefetch pool of ``POOL``
  entries whose links have been dealt with.
* When the list is not empty and the pool has room, the prefetch pops one
  entry. A list of exactly one entry (head equal to tail) hands that entry to
  the pool with no link read, and the list becomes empty. Otherwise the
  prefetch reads the link of the head, and the old head joins the pool when
  the response arrives. The message model has one read in flight and does
  not read a head whose splice write is still queued. The cycle model keeps
  up to two reads in flight (see Cycle model).
* A record takes a fresh entry first, then a pool entry, and sends
  ``APPEND(entry, crossing)`` to the bucket. If the group has no fresh entry,
  an empty pool, an empty list and no splice waiting, the record at the head
  of the stream is dropped and counted, so that a close behind it proceeds.
* An append to an empty sublist sets head, tail and count with no link write.
  Any other append writes ``link[tail] = entry``. ``DECIDE(c)`` returns head,
  tail and count and clears the slot, and it leaves only after every earlier
  append write of its group is in the RAM.
* A splice is decided in the same stage as the pop. If the list is empty after
  the pop, head and tail are loaded with no link write. Otherwise
  ``link[free_tail] = head`` is written through the write port and the tail
  moves. In the message model the write waits in a queue, and the old tail's
  word is pending until it is in the RAM. In the cycle model the splice
  waits for a cycle in which the bucket leaves the write port free, and the
  tail moves in the cycle the write is taken.
* A walk follows a held list for exactly ``count`` entries and reads the link
  of every entry but the last.

Properties
----------

Both models check the properties below. Prefetch order and the request
register are checked in the cycle model only, because the message model has
one read in flight and decides its reads as they become possible.

==================  =========================================================
Property            Check
==================  =========================================================
Ownership           every entry is in exactly one place: fresh, pool, free
                    list, the appends of an open crossing (in flight or in
                    its sublist), a close passing through the bucket, a
                    decide result, a held row, or a splice request
                    (invariant)
Free list           head, tail, count and empty state match the entries
                    returned to the list, and each link between them is in
                    the RAM or, in the message model, in a queued splice
                    write (invariant)
Prefetch order      a read in flight holds list position 0 or 1, a read is
                    never issued to the tail, and each response names the
                    next entry of the list (invariant, error, assertion)
Request register    the registered prefetch request equals the request
                    rule applied to the present state (invariant)
Data and order      a decided list has the head, tail and count of the
                    entries appended to that crossing, and a walk visits
                    exactly those entries in append order (assertions)
Link reads          no prefetch or walk reads a link that has not been
                    written since its entry was last allocated, which covers
                    a link never written since reset (error)
Messages            a message in a state that does not expect it is an error,
                    such as a prefetch return for an entry that is not the
                    head, a splice of an empty list, or a release with no
                    held row
Progress            from every reachable state, a state with every record
                    stored or dropped, every close decided, every list spliced
                    back and every queue empty can be reached (liveness). A
                    state with no way out is reported as a deadlock.
==================  =========================================================

Each model carries the appended entries of every crossing beside the design
state, as the reference for these checks. The model clears the link of an
entry when the entry joins the pool, because the link is rewritten before
it is read again. This keeps the state count down, and it makes the link
read check stricter than "written since reset".

Message model
-------------

``list_protocol.m`` gives each unit its own rules, and every channel between
units is a FIFO. Any rule that is enabled can fire next, so every ordering of
appends, closes, decides, splices, link writes, prefetch reads and walk steps
is explored. Append writes and splice writes wait in separate queues in front
of the write port and are written in any order between the two queues. A
splice write that is written immediately after its splice stands for a design
that updates the tail and writes the link in one cycle.

===================  =====  =================================================
Size                 Value  Note
===================  =====  =================================================
``ENTRIES``          4      entries of the group
``CROSSINGS``        2      directory slots. A slot opens again as a new
                            crossing as soon as its close enters the stream.
``POOL``             2      prefetch pool
``STREAM_DEPTH``     2      stream of records and closes
``QUEUE_DEPTH``      2      every other channel and write queue
held rows, walks     1      a decided crossing is triggered only while the
                            row is free
===================  =====  =================================================

The message model leaves out the following, so you cover them by simulation:
more than one group and the steering between groups, the judging of late
records, bank choice in the data RAM, record contents (the entry number
stands for the record), more than one walk or held row, reference counts
above one, SECDED errors and the free-list cut that follows an uncorrectable
link, and reset in mid-operation.

Cycle model
-----------

``group_pipeline.m`` has one rule, a clock cycle, whose parameters are the
inputs of the cycle: the ingress offer (idle, a record of a crossing, or a
close), the pool entry that the allocator picks, whether a decided crossing
is triggered, and which requester wins the link read port when both ask. In
each cycle:

1. The write-back stage of the bucket writes the directory slot and, for an
   append to a non-empty sublist, the link of the old tail. A ``DECIDE``
   leaves for the expire in this stage.
2. The modify stage takes the slot value read one cycle earlier and replaces
   it with the result of the operation in write back, or else of the
   operation that wrote the slot in the previous cycle, when either is on the
   same crossing.
3. The read stage reads the directory slot. The RAM returns the old value
   when it is written in the same cycle.
4. The walk takes the link response of its read from two cycles earlier
   and can ask for the next link in the same cycle.
5. The allocator takes the head of the stream. A close is taken only while
   the splice queue has room for every close in the pipeline, so that a
   decide result never waits.
6. The response of the prefetch read granted two cycles earlier arrives. The
   old head joins the pool, and the head moves to the entry in the response.
7. The prefetch asks for a link read when its request register is set. The
   previous cycle set the register from the state it left, as ``tgr_alloc``
   sets its ``o_pf_valid`` flop. A read of list position ``p``, where ``p``
   is the number of reads in flight at the start of the cycle, needs at
   least ``p + 2`` entries in the list, and the pool count plus the reads in
   flight must stay below ``POOL``. With no read in flight the read names
   the head, and every other read follows the latest prefetch response.
   With a read granted in the previous cycle, the bucket follows the
   response of that read, which its decoder has ready a cycle early. With
   only the read answered in this cycle in flight, the bucket follows that
   response from its response register, so the read names the new head.
   Without a request, a list of one entry goes to the pool when no read is
   left in flight after the response.
8. The prefetch and the walk share the link read port. A read returns the old
   word when the word is written in the same cycle.
9. The splice is decided after the pop. A splice that needs a link write is
   taken only in a cycle where the bucket writes no link, and reads see the
   new word from the next cycle on.

===================  =====  =================================================
Size                 Value  Note
===================  =====  =================================================
``ENTRIES``          4      entries of the group
``CROSSINGS``        2      directory slots
``POOL``             2      prefetch pool, and 3 in ``group_pipeline_pool3``
``STREAM_DEPTH``     2      stream of records and closes
``SPLICE_DEPTH``     2      splice requests waiting at the allocator
held rows, walks     1      the walk starts in the cycle after its decide
===================  =====  =================================================

With a pool of two, a read issued while two reads are in flight would need
the pool count plus two to stay below two, so three reads never run back to
back. ``make model`` therefore also runs the model with a pool of three,
where they do. A read needs two more list entries than there are reads in
flight, and the entries being read are still in the list, so with four
entries a pool of three always has room for the read. Only the run with a
pool of two exercises the pool room of a read. With five entries and a pool
of three, a run outside ``make model``, of the model before the follow of
the response register, had explored more than 6.4 million states when it
was stopped after 337 s.

The cycle model leaves out, in addition to the items of the message model,
the walk credits: the walk advances in every cycle in which it gets the read
port. It was cut down to this to finish within five minutes. A run of an
earlier form of the model, with link responses in the cycle after the read
and with walk stalls, which the repository never held, explored 1,673,350
states in 311 s. The walk has one read in flight
and reads its next link in the cycle the response arrives, whereas
``tgr_walk`` loads a chain again only in the cycle after its response and
interleaves the chains of several walks. The uncorrectable link response is
not modelled, and neither are the reads squashed behind it nor the free-list
cut that follows. The link read arbitration is free in the model, so any
arbiter is covered. Progress is checked as reachability, so neither model
shows that the write port arbiter never starves a splice under continuous
appends. The arbiter must ensure that itself.

The allocator of the model also differs from ``tgr_alloc`` in the following
ways, and the model does not check the RTL timing in these cases:

* ``tgr_alloc`` decides the move of a one-entry list from its count register,
  which still counts the head that a response removes in the same cycle. When
  a response leaves one entry in the list, ``tgr_alloc`` moves that entry to
  the pool in the next cycle. The model moves it in the cycle of the
  response, so two entries can join the pool in one cycle.
* ``tgr_alloc`` keeps a one-entry list while a splice write waits for the
  write port, so that ``o_sw_valid`` is not withdrawn. The model moves the
  entry to the pool and loads the waiting splice as the new list.

The list-path proofs of ``make formal`` (conservation, single allocation
and the invariants, see ``doc/formal.rst``) check the RTL itself to their
bounded depths, but none of their covers aims at either case, so they do
not show that these timings are reached.

Results
-------

The runs below are from one ``make model`` with two verifier threads on a
build machine of eight cores, which synthesis and layout runs shared at the
time. The whole target took 406 s and at most 230,708 kB of resident memory,
as GNU ``time -v`` reported them.

=========================  ==========  ============  ========  ======
Check                      States      Rules fired   Time (s)  Result
=========================  ==========  ============  ========  ======
``list_protocol``          2,472,314   9,611,914     102       pass
``group_pipeline``         1,298,906   6,050,516     111       pass
``group_pipeline_pool3``   1,308,478   6,109,138     132       pass
=========================  ==========  ============  ========  ======

The script also rebuilds each model with one design decision reversed (see
below) in ``build/model`` and passes only if the verifier then finds the
expected counterexample. In that run each variant stopped within three
seconds, after 5,947 to 78,092 states. The exact count changes from run to
run because the two threads race.

==============================  ====================  ==========================
Check                           Constant set false    Error expected
==============================  ====================  ==========================
``list_protocol_tail_read``     ``TAIL_JOINS_POOL``   deadlock
``group_pipeline_tail_read``    ``TAIL_JOINS_POOL``   deadlock
``group_pipeline_stale_slot``   ``FORWARD_RETIRED``   decided sublist does not
                                                      match the appends
``group_pipeline_tail_follow``  ``READ_SPARES_TAIL``  prefetch reads the
                                                      free-list tail
==============================  ====================  ==========================

To confirm that the checks can fail, faults were also tried once on scratch
copies of the models, outside the script. With the pending-write test
removed from the prefetch, the message model reports a prefetch read of a link not yet
written. With the decide no longer waiting for the append writes, the
message model reports a free list that no longer matches its entries. The
faults of the cycle model were run on the model with the request register.
With a request rule that does not count the reads in flight against the
pool room, the cycle model with a pool of two reports a pool overflow. With
a pool of three the same fault is not found after 1,308,478 states, for the
reason given under Cycle model. With a follow of the response register that
reads the old head instead of the entry in the response, the model reports
that the prefetch reads no longer follow the free list. With the request
register set before the splice of its cycle, it reports that the request no
longer matches the list state.

Counterexamples
---------------

Each case below is the shortest trace of its failure, from a run with one
verifier thread. The script runs on two threads and can print a longer trace
of the same failure.

Last free entry held back
~~~~~~~~~~~~~~~~~~~~~~~~~

The first rule kept an entry out of the pool until its own link had been
read, and never read the link of the free-list tail.

* Start: reset, with four fresh entries.
* Steps: records of crossings 0, 1 and 1 take entries 0, 1 and 2. Crossing 0
  closes, is not triggered, and is spliced back, so the free list holds entry
  0 alone as head and tail. A record of the reopened crossing 0 takes entry
  3, and two more records fill the stream.
* Failure: the fresh pointer is exhausted, the pool is empty and the list is
  not empty, so the record at the head of the stream neither allocates nor
  drops. Entry 0 is the tail, so its link is never read. The full stream
  keeps out the close of crossing 1, which would return entries 1 and 2. No
  cycle changes the state.

Decision: a list of exactly one entry hands that entry to the pool with no
link read and becomes empty. The pop is decided in the same stage as the
splice, so a splice in that cycle sees the empty list and loads head and tail
with no link write. The drop rule then depends only on the empty state. Both
models find this deadlock when ``TAIL_JOINS_POOL`` is false. The trace above
is the one of the message model. In the shortest trace of the cycle model, a
record of crossing 0 and three of crossing 1 take all four entries before
crossing 0 is spliced back, and two records of the reopened crossing 0 fill
the stream.

Stale directory slot
~~~~~~~~~~~~~~~~~~~~

The first pipeline forwarded only from the operation in write back.

* Start: reset.
* Steps: a record of crossing 0 is offered in cycle 1 and takes entry 0.
  ``APPEND(0, c0)`` is in the read stage in cycle 3, and the close of
  crossing 0 follows two cycles behind it. In cycle 5 the append is in write
  back and writes the slot of crossing 0, while ``DECIDE(c0)`` reads that
  slot and gets the old, empty value. In cycle 6 the decide is in the modify
  stage and the append has left the pipeline.
* Failure: the decide returns an empty list, the slot is cleared, and entry 0
  belongs to no list. The same happens to any two operations on one crossing
  that are two cycles apart with a different operation, or none, between
  them.

Decision: the modify stage forwards from the operation in write back and,
failing that, from a register that holds the crossing and value written in
the previous cycle. Every operation then sees each write that its directory
read missed. A pipeline that modifies and writes in the same stage needs only
that register.

Follow of the free-list tail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This variant issues a read of list position ``p`` while the list holds
``p + 1`` entries.

* Start: reset.
* Steps: records of crossing 0 offered in cycles 1 and 2 take entries 0 and
  1, and the close of crossing 0 is offered in cycle 3. The crossing is
  decided and not triggered, and in cycle 8 its list is spliced into the
  empty free list, which then holds entries 0 and 1. In cycle 9 the prefetch
  reads the link of entry 0.
* Failure: in cycle 10 the read of cycle 9 is in flight and the list holds
  two entries, so the bucket follows to entry 1, the tail. Its link has not
  been written, and a splice in the same cycle would write it only after the
  read.

Decision: a read of list position ``p`` needs at least ``p + 2`` entries in
the list. No read is then issued to the tail, so a splice can write the link
of the tail in any cycle. The model finds this case when ``READ_SPARES_TAIL``
is false.

Running a model on its own
--------------------------

To explore a model on its own, you generate and build the verifier as the
script does::

   rumur --threads 2 --pack-state off --output build/model/list_protocol.c \
       dv/model/list_protocol.m
   cc -O2 -mcx16 -pthread -o build/model/list_protocol build/model/list_protocol.c
   build/model/list_protocol

An error trace lists each rule fired, with its parameters, and the state
variables that changed. In the cycle model every step is one cycle, and the
rule parameters are the inputs of that cycle.
