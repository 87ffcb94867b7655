Microarchitecture
=================

This document describes how ``tgr_top`` is built inside: the units, the
channels between them, the storage and its macro tiling, and the ordering
rules that keep the lists consistent. What is seen at the ports is specified
in ``interface.rst``. Types and sizes come from ``rtl/tgr_pkg.sv``, and every
size below is a package constant. The formal build defines ``TGR_SMALL``,
which gives four groups of eight entries, an 8-crossing ring and an 8-row
held ring.

Every unit runs on ``i_clk`` and is reset by ``i_rst_n`` (synchronous, active
low), except ``tgr_csr``, which is reset by ``i_presetn``.

.. code-block:: text

    8 column groups        fast command           APB4
          |                     |                   |
     tgr_ingress <--crossing-- tgr_trig <-- cfg -- tgr_csr <-- counters
       | 4 streams     close |   |  | descriptors     | service frames
     tgr_alloc ----------+   |   |  +------------+    |
       | append/decide   |   v   v               |    |
     tgr_bucket --decide--> tgr_expire           |    |
       | link reads          | held rows         |    |
     tgr_walk <--dispatch----+--------------- tgr_trig |
       | hits                                    v    v
     tgr_evb -----> tgr_enc -----> tgr_lane ----> 66-bit blocks

Ordering rule
-------------

Every operation on the lists of a group passes through one in-order stream,
and the close of a crossing is a marker in that stream. A record of crossing
``c`` enters the stream of its group before ``CLOSE(c)`` or is dropped as late
before it enters any stream. ``CLOSE(c)`` becomes ``DECIDE(c)`` in the bucket,
and the bucket releases the result of ``DECIDE(c)`` only after every earlier
link write of the group has been written to the link RAM.

Free-list and directory rules
-----------------------------

The list protocol was model-checked before the list units were written
(``model_check.rst``). The model checks settled these rules:

* A free list of exactly one entry hands that entry to the prefetch pool
  without a link read, and the list becomes empty in the same stage where a
  splice chooses between writing ``link[free_tail]`` and loading head and
  tail. Without this, a group whose last free entry is the list tail waits
  for an entry that never comes, and the closes behind its stream stop.
* The bucket's modify stage forwards from the write-back stage and also from
  a register that holds the slot written in the previous cycle. Without the
  second path, an append and a close of one crossing two cycles apart lose
  the appended entry, because the close reads the slot in the cycle the
  append writes it.
* The prefetch keeps up to two link reads in flight, so a group allocates
  one entry a cycle from its free list although a response arrives two
  cycles after its read. With no read in flight it reads the head, and
  every other read follows the latest response. Each read is counted
  against the room of the pool while it is in flight, and a read of list
  position ``p`` (the head is position 0) is issued only while the list
  holds at least ``p + 2`` entries, so the prefetch never reads the tail,
  which a splice may write in the same cycle. When a response is
  uncorrectable, the read issued in the cycle before and any read issued in
  its own cycle are squashed. The bucket performs neither of them and
  leaves them out of the error counts.
* The link write is registered before the RAM. A read of the word in the
  cycle the write lands is answered from the write register, so a write
  taken in cycle ``N`` is seen by every read from cycle ``N + 1`` on. A
  splice write is taken in a cycle where ``o_sw_ready`` is high. The link
  write of an append to a non-empty sublist is taken in the cycle after its
  operation arrives on ``i_op_valid``.

Channels
--------

A channel named *valid/ready* transfers in a cycle where both are high. The
valid side never waits for ready to raise valid, and ready never depends
combinationally on valid of the same channel. A *grant* is a ready that the
owner of a shared resource computes in the same cycle from the requests; the
requester must hold its request stable only while it wants the resource, and
a request that is not granted has no effect. A *pulse* is a one-cycle event
with no back-pressure.

Crossing state (tgr_trig to tgr_ingress)
   Registered outputs of ``tgr_trig`` that reflect every strobe up to and
   including the previous cycle: ``o_sync``, ``o_seq`` (current crossing),
   ``o_bcid``, ``o_open_span`` (ages 0 to ``o_open_span`` are open) and
   ``o_epoch[EPOCHS]`` (``epoch_t``). Epoch 0 is the current epoch, with
   ``end_age`` 0 and ``end_bcid`` equal to ``o_bcid``. Epoch ``i`` ends at the
   crossing just before the BCR that started epoch ``i-1``. ``full`` is set
   when the epoch holds 512 crossings or more, and ``valid`` is cleared for an
   epoch that lies before the synchronizing BCR. ``end_age`` saturates at
   1023.

Close (tgr_trig to tgr_ingress and tgr_expire)
   ``tgr_trig`` offers ``o_close_valid`` with ``o_close_seq``,
   ``o_close_refs`` (queued served triggers that cover the crossing, 0 to 5,
   since a TRIG and a calibration trigger on one strobe add two)
   and ``o_close_row`` (held-ring row, meaningful when refs is not zero).
   ``i_close_ready`` is ``tgr_ingress.o_close_ready & tgr_expire.o_close_ready``
   and the top drives ``i_close_take = o_close_valid & i_close_ready`` into
   both receivers. The expire raises ``o_close_ready`` while its close FIFO
   (``CLOSE_DEPTH``) has room.

   The ready of the ingress comes from a flop, so the held-record compares
   end inside the unit. In each cycle the ingress checks two crossings, the
   offered ``i_close_seq`` and the one after it, and stores the result for
   the one that ``tgr_trig`` will offer next: the crossing after
   ``i_close_seq`` when ``i_close_take`` is high, and ``i_close_seq``
   otherwise. A crossing is cleared when no record of it sits in an input
   register or a skid buffer, no unjudged record there could be judged into
   it, and no record taken in that cycle could be judged into it on the
   crossing state at the inputs. Records in the steer stage are left out,
   because they enter their streams ahead of any marker pushed in the same
   cycle. The streams must also have room. A stream may hold up to
   ``STREAM_DEPTH - 1`` items and steer-stage records together, or
   ``STREAM_DEPTH - 3`` after a take, because the marker just taken and one
   more granted record are still to land. Items leaving the streams are not
   counted.

   The ready is only correct for the crossing it was computed for. Because
   of this, ``o_close_seq`` of ``tgr_trig`` moves only to the next crossing
   after a take or to the start crossing at synchronization, and
   ``o_close_valid`` is low in the cycle after a start. The assertions
   ``a_close_seq_step`` and ``a_close_after_start`` of ``tgr_trig_queue``
   and ``a_close_take_seq`` of ``tgr_ingress`` check this, and
   ``a_close_take_clear`` checks that a taken close finds no held record of
   its crossing and room in every stream.

Group stream (tgr_ingress to tgr_alloc, per group)
   valid/ready, ``stream_item_t``. The FIFO (``STREAM_DEPTH``) sits in the
   ingress. ``CLOSE(c)`` is pushed into all four FIFOs in the cycle of
   ``i_close_take``.

Free count (tgr_alloc to tgr_ingress, per group)
   ``o_free_count``, registered: fresh entries left + prefetch pool + linked
   free list count. Records sitting in the ingress stream FIFOs are not
   subtracted by the alloc; the ingress subtracts them itself when it steers.

Bucket operation (tgr_alloc to tgr_bucket, per group)
   ``o_op_valid``, ``o_op`` (``bucket_op_t``), at most one a cycle, never
   back-pressured.

Decide result (tgr_bucket to tgr_expire, per group)
   ``o_dec_valid`` pulse with ``o_dec`` (``decide_t``), in stream order. Never
   back-pressured: the expire can hold ``CLOSE_DEPTH`` results per group, and
   no more closes than that are in flight.

Link read (tgr_alloc prefetch and tgr_walk to tgr_bucket, per group)
   Two requesters share the read port of the link RAM of a group. Prefetch:
   ``i_pf_valid``, ``i_pf_entry``, ``i_pf_follow``, ``o_pf_grant``. Walk:
   ``i_wk_valid``, ``i_wk_entry``, ``o_wk_grant``. At most one is granted a
   cycle, in alternating priority when both request. The response
   ``o_lnk_next``, ``o_lnk_single``, ``o_lnk_double`` of a read granted in
   cycle ``N`` is valid in cycle ``N + 2`` and belongs to whichever
   requester was granted. It leaves the bucket from flops after the SECDED
   check, with the pointer corrected. ``o_lnk_single`` and ``o_lnk_double``
   are low in a cycle that answers no performed read.

   With ``i_pf_follow`` set, the prefetch reads the entry named by the
   response to the latest prefetch read instead of ``i_pf_entry``. That read
   was granted either in the previous cycle or two cycles back. In the
   second case no prefetch read was granted in the cycle between, because
   the walk was granted then or the port was idle. The bucket takes the
   pointer of a read of the previous cycle from its decoder, a cycle before
   it reaches ``o_lnk_next``, so the loop from the link RAM back to its
   address stays inside the bucket. It takes the pointer of a read two
   cycles back from its response register, whether the cycle between went
   to the walk or to no requester. A follow is granted as any prefetch
   read, but the bucket does not perform it when the response it follows
   is uncorrectable or was itself not performed.
   The allocator squashes exactly these reads. ``i_pf_expect`` is high in
   the cycle of a response that answers a prefetch read the allocator still
   waits for, and only such prefetch responses and every walk response
   enter the error counts. A read granted in the cycle in which a write of
   the same word is taken returns the old word.

Splice link write (tgr_alloc to tgr_bucket, per group)
   ``o_sw_valid``, ``o_sw_entry`` (the free-list tail), ``o_sw_next`` (the
   head of the returned list), ready ``i_sw_ready``. The bucket grants the
   write port to the splice in every cycle in which no append of the group
   is in its update stage. An append to an empty sublist writes no link but
   still holds the splice off for that cycle, which keeps the ready off the
   slot compare.
   A read from the cycle after the write is taken returns the new word.

Data read (tgr_walk to tgr_alloc, per group)
   ``i_rd_valid``, ``i_rd_entry``, grant ``o_rd_grant``, data ``o_rd_data``
   in the third cycle after the grant (a read granted in cycle ``N``
   returns its record in cycle ``N + 3``). The alloc picks for its own write
   an entry whose bank differs from ``i_rd_entry``'s bank when its pool has
   one. Otherwise the write wins and the read is not granted.

Splice request (tgr_expire to tgr_alloc, per group)
   valid/ready, ``list_t`` with a count of at least one.

Walk dispatch (tgr_trig to tgr_walk)
   valid/ready, ``walk_desc_t``. Dispatches go out in trigger order. Walk
   number ``n`` (counted from reset) uses slot ``n mod NUM_WALKS`` in both
   ``tgr_walk`` and ``tgr_evb``. The walk is ready when that slot is free.

Held-row read (tgr_walk to tgr_expire)
   ``i_hr_valid``, ``i_hr_row``, grant ``o_hr_grant``, ``o_hr_data[4]``
   (``held_t`` per group) in the cycle after the grant.

Walk message (tgr_walk to tgr_expire)
   valid/ready, ``walk_msg_t``. ``is_trunc`` asks the expire to rewrite the
   held list of one group of one row to ``tail``/``count`` and mark it
   truncated, adding ``leaked`` to LEAKED_ENTRIES, unless that list is marked
   truncated already. Otherwise the message says that one walk has finished
   the row. A walk sends the truncation of a row before it sends the row's
   completion.

   A walk that read the held row before the rewrite walks the old list and
   reads the bad link word again, which the bucket counts in
   ``o_uncorrectable`` again. Its truncation then finds the list marked and changes nothing, so LEAKED
   counts the entries once. A walk that reads the row after the rewrite stops
   at the new tail, whose link it does not read. Which of the two happens
   depends on the walk progress and on the message queue, so the
   specification bounds UNCORRECTABLE instead of giving it.

Event descriptor (tgr_trig to tgr_evb)
   valid/ready, ``event_desc_t``, one per trigger that took a sequence number,
   in trigger order. The evb pops a descriptor when it emits its header.

Walk progress (tgr_walk to tgr_evb)
   ``o_start_valid`` pulse when a walk is dispatched (in order).
   ``o_hit_valid`` pulse with ``o_hit`` (``walk_hit_t``), no back-pressure.
   ``o_end_valid`` pulse with ``o_end_slot``, ``o_end_truncated`` and
   ``o_end_corrected`` after the last hit of the walk.

Credit and release (tgr_evb to tgr_walk)
   ``o_credit[NUM_WALKS]`` pulses, one per hit of that slot that left the
   slot buffer (``HIT_BUF`` deep). ``o_release_valid`` and
   ``o_release_slot`` when the trailer of the slot's event has been emitted.
   The walk issues a read for a slot only after taking a credit for it, so
   a returning read never waits.

Served done (tgr_evb to tgr_trig)
   ``o_served_done`` pulse when the trailer of a served event is emitted. The
   trigger queue entry and its credit are freed then, in trigger order.

Event item (tgr_evb to tgr_enc)
   valid/ready, ``evb_item_t``: a header, then the hits, then a trailer.

Lane word (tgr_enc to tgr_lane)
   valid/ready, ``lane_word_t``. ``ctrl`` words are headers and trailers and
   carry their block type in ``payload[7:0]``.

Service frame (tgr_csr to tgr_lane)
   valid/ready, ``service_t``.

Counters (units to tgr_csr)
   The top sums the increment pulses of the units into ``counter_inc_t``.

Unit ports
----------

Clock and reset ports (``i_clk``, ``i_rst_n``) are left out of the tables.
``[G]`` marks an array over the four groups, ``[W]`` over the four walk slots.

tgr_ingress
~~~~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_cg_valid[8], o_cg_ready[8]      io    column-group handshakes
i_cg_record[8]                    in    ``rec_t``
i_sync, i_seq, i_open_span        in    crossing state
i_epoch[EPOCHS]                   in    ``epoch_t``
i_close_seq, i_close_take         in    close channel
o_close_ready                     out   close channel
o_stream_valid[G], o_stream_item  out   group streams
i_stream_ready[G]                 in    group streams
i_free_count[G]                   in    free entries per group
o_late_count                      out   records judged late this cycle (0-8)
o_nofree_count                    out   records dropped with every group out
                                        of entries this cycle (0-4)
================================  ====  ======================================

The judging stage steers the records granted in one cycle to distinct groups,
the group with the most free space first. The arbiter grants no more records
than there are groups able to take one, so a record waits in its skid buffer
rather than being lost, and a judged record is dropped and counted in
``o_nofree_count`` only when every group is out of entries.

The arbiter ``tgr_rr_multi`` places every requesting port in order from its
round-robin pointer and presents the first four as one-hot picks. This order
does not depend on the grant limit, so the ingress selects the record of each
grant position before the free counts arrive, and the limit only decides how
many of the picks are granted. The pointer then moves past the last grant.
The first granted record in arbiter order goes to the best-ranked able group,
the second to the next able group, and so on. The rule below does not fix
which record goes to which of the chosen groups.

The steering rule, as ``a_steer_most_free`` in ``dv/tb/tb_checks.sv`` checks
it, is this. In a cycle ``N`` where ``k`` records are pushed into the group
streams, they go to ``k`` distinct groups, and these are ``k`` of the
best-ranked able groups, ranked in an earlier cycle ``N - R`` and with their
streams seen in an earlier cycle ``N - F``:

* The free space of a group is its ``i_free_count`` less the records in its
  stream FIFO, both in cycle ``N - R``. The record pushed into the FIFO in
  cycle ``N - R`` may be counted as in it or not.
* A group is able when its free space is above 0 and its stream is not full.
  A stream counts as full when the items (records and close markers) in its
  FIFO in cycle ``N - F``, the records pushed into it in cycles ``N - F`` to
  ``N - 1`` and one close marker reach ``STREAM_DEPTH``. The ingress keeps
  room for a close marker, and it counts no item leaving the FIFO after
  cycle ``N - F``.
* Every group that receives a record has free space above 0, and no able
  group left out has more free space than the least of the groups chosen.
  Groups of equal free space may be taken in either order.

The design documents fix neither the lags nor the order of equal groups, so
the check accepts any ``R`` and ``F`` from 1 to 3, either count of the record
pushed in cycle ``N - R``, and ties either way. It does not judge whether a
group that receives a record had room in its FIFO.

tgr_alloc
~~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_stream_valid[G], i_stream_item  in    group streams
o_stream_ready[G]                 out   group streams
o_free_count[G]                   out   free entries per group
o_op_valid[G], o_op[G]            out   bucket operations
o_pf_valid[G], o_pf_entry[G]      out   prefetch link read
o_pf_follow[G]                    out   prefetch reads the response pointer
i_pf_grant[G]                     in    prefetch link read
i_lnk_next[G], i_lnk_double[G]    in    link read response
o_pf_expect[G]                    out   the response of this cycle answers
                                        a prefetch read that is awaited
o_sw_valid[G], o_sw_entry[G]      out   splice link write
o_sw_next[G]; i_sw_ready[G]       o/i   splice link write
i_spl_valid[G], i_spl_list[G]     in    splice requests
o_spl_ready[G]                    out   splice requests
i_rd_valid[G], i_rd_entry[G]      in    walk data read
o_rd_grant[G], o_rd_data[G]       out   walk data read
o_drop[G]                         out   record dropped at the stream head
o_leak[G]                         out   entries lost by a free-list cut
o_flist_error                     out   a free list was cut this cycle
================================  ====  ======================================

The bank conflict check and the choice of the write entry are made in the
cycle of the request, from the stream head, ``i_rd_entry`` and the pool.
Their result is registered as one write request (entry and record) and one
granted read request (entry) per group, and the banks are driven from these
registers in the next cycle. Every chip enable, write enable, address and
data pin of the ``fakeram_256x64`` tiles is therefore reached from flops of
the unit only, and no input port reaches a macro pin. The write lands one
cycle after the stream item is taken, together with the reads granted in
that cycle, so a read granted in cycle ``N`` returns data written by every
allocation up to cycle ``N - 1``. The ``o_op`` entry, ``o_free_count`` and
the grant keep their timing. The record read from the banks is registered
once more before it leaves on ``o_rd_data``, because the macro clock pins
sit late in the cycle after clock-tree synthesis and the bank select leaves
too little of the cycle for the output budget.

The prefetch request (``o_pf_valid``, ``o_pf_entry``, ``o_pf_follow``) and
``o_pf_expect`` are decoded from flops of the unit. ``i_lnk_next`` only loads
the head register, so no output depends on it in the cycle it arrives.
``o_pf_valid`` is a flop of its own. Its next value is the request rule above
applied to the state of the next cycle: the list length after this cycle's
pop, splice or cut, the reads in flight after this cycle's grant and squash,
the pool count after this cycle's take and add, and the next cut wait. The
list lengths are clipped at four (five before a pop), which is all the
compare needs. The grant and the walk's bank check arrive late in the cycle,
so the outcome for each of their values is decided first and they only
select it. The flop holds exactly the value the rule gives for the present
state in every cycle, so the request rate is unchanged.
``i_lnk_double`` decides the cut in that cycle and reaches ``o_sw_valid``,
``o_spl_ready``, ``o_leak`` and ``o_flist_error``.

tgr_bucket
~~~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_op_valid[G], i_op[G]            in    bucket operations
o_dec_valid[G], o_dec[G]          out   decide results
i_pf_valid[G], i_pf_entry[G]      in    prefetch link read
i_pf_follow[G]                    in    prefetch reads the response pointer
o_pf_grant[G]                     out   prefetch link read
i_wk_valid[G], i_wk_entry[G]      in    walk link read
o_wk_grant[G]                     out   walk link read
o_lnk_next[G], o_lnk_single[G],   out   link read response
o_lnk_double[G]
i_pf_expect[G]                    in    the response of this cycle answers
                                        a prefetch read that is awaited
i_sw_valid[G], i_sw_entry[G],     in    splice link write
i_sw_next[G]
o_sw_ready[G]                     out   splice link write
o_corrected[G]                    out   a used response had a corrected
                                        bit
o_uncorrectable[G]                out   a used response was uncorrectable
================================  ====  ======================================

``o_corrected`` and ``o_uncorrectable`` pulse in the cycle after the response
they count. The counted flags are registered so that ``i_pf_expect`` reaches
no output in its own cycle.

tgr_expire
~~~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_close_take, i_close_seq,        in    close channel
i_close_refs, i_close_row
o_close_ready                     out   close channel
i_dec_valid[G], i_dec[G]          in    decide results
o_spl_valid[G], o_spl_list[G]     out   splice requests
i_spl_ready[G]                    in    splice requests
o_done_valid, o_done_seq          out   close of that crossing processed
o_row_free_valid, o_row_free      out   held row released
i_hr_valid, i_hr_row              in    held-row read
o_hr_grant, o_hr_data[G]          out   held-row read
i_wmsg_valid, i_wmsg              in    walk messages
o_wmsg_ready                      out   walk messages
o_leak                            out   leaked entries counted this cycle
================================  ====  ======================================

tgr_trig
~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_fc_strobe, i_fc_cmd, i_fc_tag   in    fast command
i_cfg                             in    ``config_t`` (programmed values)
o_sync, o_seq, o_bcid,            out   crossing state
o_open_span, o_epoch[EPOCHS]
o_close_valid, o_close_seq,       out   close channel
o_close_refs, o_close_row
i_close_ready                     in    close channel
i_done_valid, i_done_seq          in    close processed
i_row_free_valid, i_row_free      in    held row released
o_wd_valid, o_wd; i_wd_ready      o/i   walk dispatch
o_ev_valid, o_ev; i_ev_ready      o/i   event descriptors
i_served_done                     in    served event finished
o_trig_lost, o_skipped            out   counter pulses
o_scrub                           out   active-configuration copies
                                        repaired in the cycle (0 to 3)
================================  ====  ======================================

tgr_walk
~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_wd_valid, i_wd; o_wd_ready      i/o   walk dispatch
o_hr_valid, o_hr_row              out   held-row read
i_hr_grant, i_hr_data[G]          in    held-row read
o_wk_valid[G], o_wk_entry[G]      out   link read
i_wk_grant[G]                     in    link read
i_lnk_next[G], i_lnk_single[G],   in    link read response
i_lnk_double[G]
o_rd_valid[G], o_rd_entry[G]      out   data read
i_rd_grant[G], i_rd_data[G]       in    data read
o_wmsg_valid, o_wmsg;             o/i   walk messages
i_wmsg_ready
o_start_valid                     out   walk dispatched
o_hit_valid, o_hit                out   hits
o_end_valid, o_end_slot,          out   walk finished
o_end_truncated, o_end_corrected
o_gated_count                     out   gated hits dropped in the cycle
                                        before (0-4)
i_credit[W]                       in    slot buffer credits
i_release_valid, i_release_slot   in    slot released
================================  ====  ======================================

A walk step on an entry that is not the last of its chain needs both the link
read and the data read granted in the same cycle. A step on the last entry
needs the data read only, because the link of a list tail is never read.
The engine expects the link response in the second cycle after the step
and the record in the third, and pushes the record into its hit FIFO then,
with its gated flag.
The FIFO place is reserved when the step is loaded, so the data latency
changes neither the reservation nor the slot credits.

A chain stays busy from its load until its link response arrives, and it
can be loaded again in the cycle after. A step is loaded in cycle ``N``,
issued in ``N + 1`` and answered in ``N + 3``, so one chain steps every
fourth cycle, and the engine interleaves the ready chains of all walks round
robin. A group reads one entry a cycle while four or more of its chains are
ready.

tgr_evb
~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_ev_valid, i_ev; o_ev_ready      i/o   event descriptors
o_served_done                     out   served event finished
i_start_valid                     in    walk dispatched
i_hit_valid, i_hit                in    hits
i_end_valid, i_end_slot,          in    walk finished
i_end_truncated, i_end_corrected
o_credit[W]                       out   slot buffer credits
o_release_valid, o_release_slot   out   slot released
o_item_valid, o_item;             o/i   event items
i_item_ready
o_event_sent, o_truncated         out   counter pulses
================================  ====  ======================================

tgr_enc
~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_item_valid, i_item              in    event items
o_item_ready                      out   event items
o_word_valid, o_word              out   lane words
i_word_ready                      in    lane words
================================  ====  ======================================

tgr_lane
~~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_word_valid, i_word              in    lane words
o_word_ready                      out   lane words
i_prbs                            in    PRBS mode requested
i_raw                             in    raw mode requested
i_svc_valid, i_svc; o_svc_ready   i/o   service frames
o_lane_valid, o_lane_block        out   66-bit blocks
i_lane_ready                      in    serializer ready
o_prbs_active                     out   PRBS mode in force
o_raw_active                      out   raw mode in force
o_block_tick                      out   a block was taken, or a monitor
                                        slot ended in raw mode
================================  ====  ======================================

In raw mode the lane skips the pacing and the scrambler. The request
``i_raw`` is registered before it steers the block choice, so the lane acts
on it one cycle later and the input reaches no ready of the sources. The lane
enters raw mode in a paced pick slot outside an event, in place of that pick,
and leaves it once no event is open and its last raw block is being taken or
has been taken. During a core reset ``raw_r`` is loaded from ``i_raw`` and
``o_raw_active`` shows ``i_raw`` itself, so the level equals the request for
the whole reset and the first block after it is raw if raw mode was
requested.

A raw pick goes straight to the output register when that register is empty
or is being taken in the same cycle, so a block can leave every cycle. While
the output is held, the pick is written into the pick-stage register
(``payload_r``), which then acts as a skid stage. The source readies are low
only while both registers are full, so they depend on registers and on the
source valids, never on ``i_lane_ready``. A raw block in the pick stage has
``scramble_r`` low, and no block is framed in raw mode, so the scrambler
keeps its state. Leaving raw mode sets the same flag as a reset, which makes
the next paced block an idle.

The block timer keeps running in raw mode as the monitor slot timer. A slot
ends where a paced block would have been taken, with the timer at zero and
``i_lane_ready`` high, and ``o_block_tick`` pulses there instead of at the
take. MON_PERIOD therefore counts the same 6-cycle slots in both modes.
Leaving raw mode restarts the timer, because the first idle is paced from the
last raw cycle, so the slot in progress can be up to 5 cycles longer. The
service spacing counter counts every block picked, in both modes.

tgr_csr
~~~~~~~

================================  ====  ======================================
Port                              Dir   Meaning
================================  ====  ======================================
i_clk, i_presetn                  in    clock, register-file reset
APB4 slave ports                  io    as ``tgr_top``
o_cfg                             out   ``config_t``
i_inc                             in    ``counter_inc_t``
i_sync, i_flist_error,            in    status inputs
i_prbs_active, i_raw_active
o_svc_valid, o_svc; i_svc_ready   o/i   service frames
i_block_tick                      in    lane block taken
================================  ====  ======================================

Fine time and time gate
-----------------------

The fine time rides with the hit from the port to the coder, and the
settings ride with the trigger from its strobe to the coder. No unit looks
up a setting that may have changed since its trigger's strobe.

Record path
~~~~~~~~~~~

``tgr_ingress`` carries the 70-bit ``rec_t`` through its skid buffers and
the arbiter. The judging stage converts the stamp to ``seq`` as before and
pushes a ``hit_t`` (``{addr, hitmap, tot, fine}``, 61 bits) into the group
stream, so the stamp ends there. ``tgr_alloc`` writes the ``hit_t``
zero-extended into the 64-bit bank word and returns it on its read port.
An entry sits in the sublist of its crossing, and the walk knows the
crossing offset of every chain from the held row it walks, so the stamp
is not needed after the ingress. The hit buffer, its banks and macros and
the lists are those of release 1.0.

Settings
~~~~~~~~

``tgr_csr`` holds FINE_CTRL, GATE_START and GATE_LENGTH in three voted
copies like the rest of the programmed configuration and passes them on
``config_t.fine``. ``tgr_trig`` keeps the active copies beside the active
LATENCY and WINDOW, also in three voted copies, and loads them at the core
reset and on every BCR strobe. It computes the end of the gate
(``stop = start + length``, 11 bits) once, when a trigger takes the active
copies, so no later unit adds.

Each trigger entering the trigger queue stores its ``gate_t`` and its SEND
flag, and each trigger entering the skip queue stores its two flags. The
walk dispatch carries the ``gate_t`` to ``tgr_walk``, and the event
descriptor carries ``send`` and ``gate`` to ``tgr_evb`` and, in the header
item, to ``tgr_enc``. Each event is therefore built with the settings of its
own strobe, whatever the active copies hold by the time it is walked or
coded.

Gate
~~~~

The gate sits in the group engines of ``tgr_walk``. Each walk slot keeps
the ``gate_t`` of its descriptor from dispatch to release, and every engine
sees the gates of all slots. One cycle before a record returns from the hit
buffer, the engine turns the gate of the chain's slot into two 9-bit bounds
on the fine time inside the chain's crossing and registers them. When the
record arrives, it is gated unless ``low <= fine < high``, and the flag is
stored with the hit in the engine's hit FIFO. The 11-bit window test thus
adds no stage, and only two short compares follow the read data of the hit
buffer.

In every cycle the walk pops every engine head that is gated, up to one per
engine, and merges only the other heads into the register (``hit_r``) that
drives ``o_hit``, one hit a cycle. A gated pop gives the credit of its hit
back to the walk's credit count of the slot and takes the hit off the slot's
pending count, just as a sent hit leaves them. Gated hits therefore never
reach ``tgr_evb``, and they cost no merge cycle. The number of gated pops in
a cycle (0 to 4) is registered onto ``o_gated_count``, which ``tgr_top``
passes to ``tgr_csr`` as ``counter_inc_t.gated``. GATED_HITS adds it and
saturates at all ones. A walk ends once its rows are reported and no hit of
it is pending, so a run of gated hits delays the end only until the engines
have popped them, and it never waits for the lane.

The trailer's hit count is the number of hits pushed into the slot buffer
for the event, which are the hits inside the gate.

The header of an event with GATE set is held until the slot buffer of its
walk holds a hit or the walk has ended. The walk starts its chains from the
oldest crossing, and a gate that removes the oldest crossing would otherwise
let the header go out with nothing behind it, so that the lane sent an idle
inside the event. The hold costs header latency only while the walk finds
no hit inside the gate.

Coder
~~~~~

``tgr_enc`` takes SEND from each header item as it enters the code stage
and holds it for the hits of that event. It writes ``P[52]`` and ``P[53]``
of the header from the descriptor. The fine time is placed in front of the
tree code, so the assemble stage keeps its single shift by a stored length.

A hit code of up to 64 bits goes to the packer in one piece, as in release
1.0. A longer code (65 to 69 bits, the fine time with seven or eight hit
pixels) goes in two pieces on two cycles: the first 64 bits, then the tail,
which the assemble stage moves up by a fixed shift of 64. The packer itself
takes at most 64 bits a cycle into its 128-bit accumulator, so its path is
unchanged. The longest code therefore takes two cycles at every bit position
and every other code one, while the lane needs about five cycles for a hit
of the fine-time format (0.81 blocks of six cycles).

Storage
-------

============  ==========  ========================  =======================
Structure     Owner       Size per group (x4)       Built from
============  ==========  ========================  =======================
Hit buffer    tgr_alloc   4 banks x 1,024 x 64      ``tgr_ram_1rw``, each bank
                                                    4 x fakeram_256x64
Link RAM      tgr_bucket  4,096 x 18                ``tgr_ram_1r1w``,
                                                    fakeregfile_128x64, three
                                                    links a row
Directory     tgr_bucket  512 x 37 + 512 valid      ``tgr_ram_1r1w``,
                          flops                     fakeregfile_128x64
Held ring     tgr_expire  128 x 38                  ``tgr_ram_1r1w``,
                                                    fakeregfile_128x64
Free pool     tgr_alloc   head, tail, count,        flops
                          empty flag, fresh
                          pointer, 8-entry pool
Trigger       tgr_trig    32 served, 64             flops
queues                    descriptors
============  ==========  ========================  =======================

An entry is named by ``{row, bank}`` inside its group, so consecutive fresh
entries rotate over the four banks.

tgr_agg
-------

``tgr_agg`` joins the four instances of ``tgr_quad`` to the four lanes. What
it shows at the lanes and registers is specified in the section on
``tgr_quad`` of ``interface.rst``. Types and constants come from
``rtl/tgr_agg_pkg.sv``. Every unit runs on ``i_clk`` and is reset by the core
reset of ``tgr_agg`` (``i_rst_n``), except ``tgr_agg_csr``, which is reset by
``i_presetn``.

.. code-block:: text

    instance k --block, raw level--> tgr_agg_in k --> tgr_agg_src k --frames--> tgr_agg_merge
         ^                                | staged level  | independent path      | merged stream
         |  raw request                   v               v                       v
    tgr_agg_mode <------------------------+  --cmd--> tgr_agg_bond <--------------+
         ^   route                                        | 4 lanes, scramblers, markers
         |                                                v
    tgr_agg_csr (APB, MODE, counters)                 serializers

Units
~~~~~

=============  =====  ========================================================
Unit           Count  Contents
=============  =====  ========================================================
tgr_agg_in     4      input stage of one source: two blocks with their raw
                      marks, registered ready, staged level
tgr_agg_src    4      router of one source, frame check, source field, abort
                      insertion, FIFO of SRC_DEPTH blocks in flops
tgr_agg_merge  1      round-robin frame choice, cut-through stream, frame and
                      abort counts
tgr_agg_bond   1      round staging, striping, markers, idles, PRBS, the
                      independent lane stages, the four lane scramblers
tgr_agg_mode   1      mode controller: raw request, routing, change steps,
                      recovery after a core reset of ``tgr_agg``
tgr_agg_csr    1      APB4 register file, voted configuration, counters
tgr_agg        1      top, wiring only
tgr_quad       1      four ``tgr_top``, one ``tgr_agg``, APB decode, fast
                      command fan-out
=============  =====  ========================================================

Handshake rules
~~~~~~~~~~~~~~~

Every stream between units is valid/ready. A valid is never lowered and its
data never changed until the transfer, except where a core reset clears it.
Ready never depends on the valid or the data of the same transfer. Outputs
marked *reg* come straight from a flop.

Source blocks (instance to tgr_agg_in)
   ``o_ready`` (reg, gated by the core reset of ``tgr_agg`` in ``tgr_agg``)
   is high while the stage has a free entry. A block is written with the
   level ``i_raw`` of the cycle of its transfer as its raw mark.

Staged blocks (tgr_agg_in to tgr_agg_src)
   ``o_valid``, ``o_block`` and ``o_raw`` come from flops, ``o_raw`` through
   one multiplexer between the mark of the head and the level registered in
   the cycle before. A block is routed by its mark ``i_raw``. A raw block goes to the FIFO when ``i_raw_to_fifo`` is high
   and to the independent path otherwise. A scrambled block follows
   ``i_scr_route``: ``SCR_LANE`` to the independent path, ``SCR_HOLD`` waits
   with ``o_ready`` low, ``SCR_DROP`` is taken and dropped. ``o_ready`` for a
   FIFO-bound block is "FIFO not full", whatever the block holds, because a
   block in error takes the place of the abort that may replace it.

Frame check (in tgr_agg_src, at the FIFO write)
   A header opens an event frame and a trailer closes it. A service block is
   a frame of one block. An idle is dropped. A data block or trailer outside
   a frame, a header or service block inside a frame, and any other control
   type are protocol errors: the block is dropped, ``o_proto_error`` pulses,
   and when a frame was open an abort with reason ``ABORT_PROTOCOL`` is
   written in its place and closes the frame. The source number is written
   into header ``P[51:50]`` and service ``P[15:14]`` at the write. Blocks on
   the independent path are passed unchanged and unchecked.

Frame ready (tgr_agg_src to tgr_agg_merge)
   ``o_frame_ready`` (reg) is high when the oldest frame in the FIFO that
   the merge has not started is either complete in the FIFO (its last block
   is there) or has at least ``i_start_level`` blocks there. ``o_head_valid``
   (reg) is high when the FIFO holds a block. The head block ``o_head``
   (reg, ``frame_block_t``) carries ``last`` on a trailer, a service block
   and an abort, and ``is_abort`` on an abort.

Source reset (tgr_agg_in)
   ``i_src_rst_n`` low drops the raw entries of the stage at the edge and
   keeps the scrambled ones in order. A scrambled entry that moves up to the
   head over a dropped raw one is hidden for one cycle, because the lane
   decides its ready from the mark of the waiting block one cycle ahead and
   must see a scrambled block before it takes it, to put a handover marker
   in front of it. A raw head can still leave in the first cycle of the
   reset, toward the independent path only.

Source reset (tgr_agg_src)
   ``i_src_rst_n`` low clears the FIFO and the frame check. When a block of
   the oldest frame has been popped and its last block has not, an abort
   with reason ``ABORT_SOURCE_RESET`` is written into the cleared FIFO in the
   first cycle of the reset, with ``last`` set. It is the only block that
   ``o_head_valid`` shows while the reset lasts. A pop in the first cycle of
   the reset counts as popped. During the reset ``o_ready`` is low for a
   FIFO-bound block only, so a scrambled block kept in the input stage can
   still leave for its lane or be dropped.

Merged stream (tgr_agg_merge to tgr_agg_bond)
   valid/ready, ``frame_block_t``. The merge picks a source round robin,
   starting after the source it picked last, among those with
   ``i_frame_ready``. When none is ready it picks in the same way among those
   with ``i_head_valid``. It pops the first block of the picked source in the
   cycle it picks, so the merge is locked on a source only once a block of
   that frame has left the FIFO. It then pops that source only, at most one
   block a cycle, until it pops a block with ``last``. When the source runs
   dry mid-frame, ``o_valid`` goes low and the frame waits. Frame ends are
   carried by ``last``, never by a gap.

Independent path (tgr_agg_src k to lane k of tgr_agg_bond)
   valid/ready, ``ind_block_t``. ``raw`` set means that lane k must scramble
   the payload. ``tgr_agg_src`` passes the head of the input stage and its
   mark through without a register, and ``o_ind_ready[k]`` (reg) is high
   only when lane k can offer the block in the next cycle within the block
   timing rule. A block taken from the instance is written into the input
   stage at the edge of its transfer, loaded into the lane output register
   at the edge of the cycle in which it leaves the stage, and offered in the
   cycle after, so it passes two register stages. The stage holds its head
   until it is taken, which keeps the valid and the data of this path
   stable. Neither core reset gates this path, so it starts at the flops of
   the input stage and the mode controller and ends in the lane register.

Lane commands (tgr_agg_mode to tgr_agg_bond)
   ``i_cmd_valid`` with ``i_cmd`` (``bond_cmd_t``) is held until the one-cycle
   pulse ``o_cmd_done``. The bond alone decides when a frame boundary of the
   merged stream is reached: for ``CMD_RESIZE``, ``CMD_UNBOND`` and
   ``CMD_PRBS_ON`` it takes further blocks from the merge only while a frame
   is open, issues the rounds of its staging buffer, and then issues the
   command's rounds. ``CMD_BOND`` waits until no instance block waits on the
   independent path and none of the four lanes has a block or a handover
   marker left to offer. ``o_cmd_done`` pulses in the cycle the last round of
   the command is offered:
   the marker round for ``CMD_BOND`` and ``CMD_RESIZE``, the last marker round
   for ``CMD_UNBOND``, the first PRBS round for ``CMD_PRBS_ON``, and the first
   round after PRBS that is neither PRBS nor a marker round for
   ``CMD_PRBS_OFF``.

Scramblers
   There are exactly four scramblers, one per lane, all in ``tgr_agg_bond``
   in front of the lane output registers. Each is a 64-bit parallel
   x^58 + x^39 + 1 scrambler whose state is loaded with the last 58 payload
   bits of every block the lane offers, scrambled by the lane, by the instance
   or not at all (PRBS). A core reset of ``tgr_agg`` sets it to all ones,
   nothing else loads it.

tgr_agg_in
~~~~~~~~~~

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_clk, i_rst_n                    in    logic                  clock, core reset of ``tgr_agg``
i_src_rst_n                       in    logic                  core reset of the instance
i_valid, i_block; o_ready         i/o   ``block_t``            blocks of the instance, ready
                                                               (reg)
i_raw                             in    logic                  level ``o_lane_raw`` of the
                                                               instance
o_valid, o_block; i_ready         o/i   ``block_t``            head of the stage (reg)
o_raw                             out   logic                  staged level
================================  ====  =====================  =============================

The stage holds two entries, each a block with its raw mark, the head in
entry 0. A pop shifts entry 1 into entry 0, and a block taken goes into the
first entry free after the pop, so a block can be taken in every cycle in
which the head leaves. ``o_ready`` is a flop. It is set when entry 1 is free
after the edge while ``i_raw`` is high at the edge. While ``i_raw`` is low it
is set only when the whole stage is free after the edge and the quiet count
is zero. The count is loaded with ``BLOCK_CYCLES - 2`` when a scrambled block
leaves and counts down to zero. The lane opens its next independent slot no
earlier than ``BLOCK_CYCLES`` cycles after that pop, so the next block arrives
one cycle ahead of the slot. The instance keeps its scrambled lane full with
idles, so an earlier take would fix the content of a block sooner than a
released instance does, and a second entry would stay filled and delay every
later block by a whole block time. Control flops are reset by ``i_rst_n``, so the core reset of
``tgr_agg`` empties the stage. The data flops are not reset.

``o_raw`` is the mark of the head while the stage holds a block, and the
level ``i_raw`` registered at the previous edge while it is empty. That
register is reset to scrambled, so after a core reset of ``tgr_agg`` the
staged level shows raw only once a raw level has been registered.

======================================  ==========================================
Event at an edge                        Seen in the next cycle
======================================  ==========================================
block taken into an empty stage         ``o_valid`` high with the block and its
                                        mark
second block taken while the head       ``o_ready`` low
stays
scrambled block taken (``i_raw`` low)   ``o_ready`` low until the stage is empty
                                        and the quiet count is zero
raw head dropped in an instance reset,  ``o_valid`` low for one cycle, then the
scrambled entry behind it               scrambled block
======================================  ==========================================

tgr_agg_src
~~~~~~~~~~~

Parameter ``SOURCE`` (0 to 3) is the source number written into headers and
service blocks.

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_clk, i_rst_n                    in    logic                  clock, core reset of ``tgr_agg``
i_src_rst_n                       in    logic                  core reset of the instance
i_valid, i_block; o_ready         i/o   ``block_t``            staged blocks of the instance
i_raw                             in    logic                  staged level, the raw mark of
                                                               the staged block
i_raw_to_fifo                     in    logic                  raw blocks go to the FIFO
i_scr_route                       in    ``scr_route_e``        fate of scrambled blocks
i_start_level                     in    ``[SRC_LEVEL_W-1:0]``  START_LEVEL
o_head_valid, o_head; i_pop       o/i   ``frame_block_t``      FIFO head (reg)
o_frame_ready                     out   logic                  oldest unstarted frame ready
                                                               (reg)
o_empty                           out   logic                  FIFO empty (reg)
o_ind_valid, o_ind; i_ind_ready   o/i   ``ind_block_t``        independent path, the
                                                               instance block passed through
o_proto_error                     out   logic                  protocol error pulse, in the
                                                               cycle of the transfer
================================  ====  =====================  =============================

The FIFO holds SRC_DEPTH blocks in flops. ``o_head`` is a register that
holds a copy of the oldest block, so a pop reloads it from the next entry,
or from the block written in the same cycle when the FIFO held one block.
``o_ready`` is combinational from ``i_rst_n``, ``i_src_rst_n``, ``i_raw``,
``i_raw_to_fifo``, ``i_scr_route``, ``i_ind_ready`` and flops of the unit,
and never from ``i_valid`` or ``i_block``. For a FIFO-bound block it is the
inverse of a registered full flag, gated by ``i_src_rst_n``, so a place
freed by a pop can be taken in the cycle after the pop. The independent
path has no register in this unit. ``o_ind_valid`` is ``i_valid`` of a block
routed to the lane, with no reset in its logic, ``o_ind`` is ``i_block``
with ``i_raw``, and for such a block ``o_ready`` is ``i_ind_ready`` gated by
``i_rst_n``. The block is taken exactly when the lane loads it into its
output register, which the core reset of ``tgr_agg`` clears in the same
cycle.

Every output marked (reg) shows the state after the clock edge, so you see
the effect of an edge in the cycle that follows it.

================================  ==============================================
Taken or popped at an edge        Seen in the next cycle
================================  ==============================================
block written into an empty FIFO  ``o_head_valid`` high, ``o_head``, ``o_empty``
                                  low
pop                               next block on ``o_head``, or ``o_head_valid``
                                  low
block that makes a frame ready    ``o_frame_ready`` high, when that frame is
                                  the oldest one not started
================================  ==============================================

``o_proto_error`` is decoded from the transfer and is high in the cycle the
block in error is taken. The register file registers it, so a block in error
taken in the last cycle before a core reset of ``tgr_agg`` is counted,
although the units are reset in the next cycle. The pulse needs no gating
in the reset, because no block is taken then.

``o_frame_ready`` compares with ``i_start_level`` as it stands at the edge,
so a new START_LEVEL shows in the cycle after it arrives. The unit decides
it without a search over the FIFO. It counts the complete frames that the
merge has not started, and the blocks of the frame being written while no
block of that frame has been popped. When the count of complete frames is
zero, the first pop of a frame can only take the frame being written, and
it stops that frame from counting.

Frame check details
   The interface leaves some cases open, and the unit settles them as
   follows. An idle is dropped wherever it comes, also inside an open frame,
   and the frame stays open. A FIFO-bound block whose sync header is neither
   ``SYNC_DATA`` nor ``SYNC_CTRL`` is a protocol error, as an unknown control
   type is. A header or service block in error is dropped and opens no
   frame, so the data blocks and trailer that follow it are errors too. The
   source field replaces whatever the instance left in ``P[51:50]`` of a
   header and ``P[15:14]`` of a service block.

Source reset details
   While ``i_src_rst_n`` is low, the unit clears the FIFO, the frame check
   and the frame counts in every cycle. The oldest frame counts as started
   when a block of it has been popped and its last block has not, and a pop
   in the same cycle is included. For a started frame the unit keeps one
   block, the abort with ``ABORT_SOURCE_RESET``, which also replaces the
   frame's own trailer or abort when that was still in the FIFO. The merge
   may pop the abort during the reset. ``o_frame_ready`` stays low while
   the reset lasts, because the abort belongs to the started frame. A block
   that the lane took before a source reset is already in the lane output
   register and is still offered.

Other inputs
   ``i_pop`` is ignored while ``o_head_valid`` is low, and the value 3 of
   ``i_scr_route`` holds the block as ``SCR_HOLD`` does. Assertions flag
   both.

The assertions at the end of the module check that the FIFO never overflows
or underflows, that ``o_head`` stays valid and unchanged until popped, that
``o_ind`` stays valid and unchanged until taken outside a source reset (the
instance holds its block and no route changes under it), that only blocks
offered with ``i_raw`` high enter the FIFO, that the lane takes a block
exactly with a transfer routed to it, that a protocol error comes only with
a transfer, that ``o_frame_ready`` is high only with a head block, that a
head block opens a frame exactly when no frame is being popped, and that the
source field is written and nothing else changed.

tgr_agg_merge
~~~~~~~~~~~~~

``[S]`` marks an array over the four sources.

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_head_valid[S], i_head[S]        in    ``frame_block_t``      FIFO heads
o_pop[S]                          out   logic                  head taken
i_frame_ready[S]                  in    logic                  frame ready
o_valid, o_item; i_ready          o/i   ``frame_block_t``      merged stream, output
                                                               register (reg)
o_busy                            out   logic                  locked on a frame or output
                                                               register full (reg)
o_frame_sent[S]                   out   logic                  a block with ``last`` of
                                                               source S was taken by the
                                                               bond
o_abort_sent                      out   logic                  an abort was taken by the
                                                               bond
================================  ====  =====================  =============================

Arrays of one bit per source are packed vectors (``[NUM_SOURCES-1:0]``) and
``i_head`` is an unpacked array of ``frame_block_t``, as in the units of the
instance. The same holds for the lane arrays of ``tgr_agg_bond``.

The merge is one stage. It can load its output register whenever the
register is empty or ``i_ready`` is high, and in such a cycle it pops the
head of the source it serves and loads that block, so the stream runs at one
block a cycle. When it is not locked on a frame, it picks among the sources
with both ``i_frame_ready`` and ``i_head_valid`` high, or among those with
``i_head_valid`` when none is ready. The search starts at the source after
the one picked last, and at source 0 after a reset. A picked block without
``last`` locks the merge on its source. The merge then pops only that source,
whenever its head is valid and the register has room, and the pop of a block
with ``last`` ends the lock. The pointer moves only on a pick.

The merge writes the number of the source it popped into ``o_item.source``,
whatever the head carried there. ``o_frame_sent`` and ``o_abort_sent`` are
decoded from the output register and ``i_ready`` in the cycle the bond takes
the block. The bond stages a block before it enters a round, so FRAMES counts
a frame once its last block is staged, which can be before the round that
carries the block is offered.

tgr_agg_bond
~~~~~~~~~~~~

``[L]`` marks an array over the four lanes.

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_valid, i_item; o_ready          i/o   ``frame_block_t``      merged stream, ``o_ready``
                                                               (reg)
i_ind_valid[L], i_ind[L]          in    ``ind_block_t``        independent paths
o_ind_ready[L]                    out   logic                  (reg)
i_cmd_valid, i_cmd                in    ``bond_cmd_t``         lane command
o_cmd_done                        out   logic                  command completed
i_am_period                       in    ``[AM_PERIOD_W-1:0]``  AM_PERIOD
o_state                           out   ``bond_state_t``       mode in force, lanes on (reg)
o_marker_round                    out   logic                  a marker round was offered
o_lane_valid[L]                   out   logic                  block offered (reg)
o_lane_block[L]                   out   ``[BLOCK_W-1:0]``      block (reg)
i_lane_ready[L]                   in    logic                  serializer takes the block
================================  ====  =====================  =============================

The bond stages up to four blocks of the merged stream for the next round,
one a cycle, so a round of four is ready within four cycles of the previous
one. When a round is offered, staged block ``i`` goes to lane ``i`` and the
lanes above the last staged block carry idles. Markers, idles, aborts and
frame blocks are scrambled by the lane, PRBS blocks are not, and blocks of
the independent path are scrambled only when ``raw`` is set. After a core
reset of ``tgr_agg`` the bond offers one idle round on all four lanes before
anything else, and keeps the mode in force independent with every lane on.
Each lane keeps a handover flag that decides the lone last marker of an
independent lane (see ``interface.rst``). The marker count, the round count
toward the next periodic marker round and the four PRBS-31 generators are
held here.

The bond is built from the round control in ``rtl/tgr_agg_bond.sv`` and four
instances of ``tgr_agg_lane`` (``rtl/tgr_agg_lane.sv``), one per lane, so a
file list that holds the bond must also hold the lane. The round control
holds the mode in force, the staging, the commands and the marker counts.
Each lane holds its block timing, its PRBS-31 generator, its scrambler, its
output register, its handover flag and its independent stage.

Round timing
   Each lane counts the cycles since its block was last taken. A lane is
   free when it offers nothing, no block is on its way to its output
   register, no independent block is taken in that cycle and at least four
   cycles have passed since the last take. The round control chooses a round
   in a cycle in which every lane concerned is free. Each of those lanes then
   registers the payload, scrambles it into its output register in the next
   cycle and offers it in the cycle after that, which is the earliest cycle
   the block timing allows.

   Every lane that is on must be free in that cycle as well. This differs
   from the lanes concerned only in the marker round of ``CMD_BOND``, while
   all four lanes are on, and in the marker round of the new ``N`` of a
   ``CMD_RESIZE`` to fewer lanes. A lane that goes off therefore sends the
   block it holds (the last block of its instance, its reset idle or its last
   marker) before the round is chosen, and a lane that is off offers nothing.

================================  =============================================
Cycle                             Step
================================  =============================================
c                                 round chosen, payload registered in each lane
                                  concerned, commands and AM_PERIOD read
c + 1                             payload scrambled into the output register
c + 2                             round offered, ``o_cmd_done`` and
                                  ``o_marker_round`` pulse, ``o_state`` shows
                                  the mode after the round
================================  =============================================

Round choice
   In bonded mode, the first round in this table that applies is chosen. In
   independent mode, only the first row applies.

======================  =======================================  ==================  ==================
Round                   Chosen when                              Lanes               Ends
======================  =======================================  ==================  ==================
marker round of new N   ``CMD_BOND`` in independent mode, with   0 to new N - 1      ``CMD_BOND``
                        no ``i_ind_valid`` high and all four
                        lanes free
marker round of new N   ``CMD_RESIZE`` after its last marker     0 to new N - 1      ``CMD_RESIZE``
                        round, with every lane of that round
                        free
last marker round       ``CMD_RESIZE`` at the frame boundary     markers on 0 to
                                                                 N - 1, idles on
                                                                 lanes coming on
last marker round       ``CMD_UNBOND`` at the frame boundary     0 to N - 1          ``CMD_UNBOND``
marker round            AM_PERIOD rounds since the last marker   0 to N - 1
                        round, that one included
first PRBS round        ``CMD_PRBS_ON`` at the frame boundary    0 to N - 1          ``CMD_PRBS_ON``
PRBS round              PRBS in force, no ``CMD_PRBS_OFF``       0 to N - 1
frame or idle round     otherwise                                0 to N - 1          ``CMD_PRBS_OFF``
======================  =======================================  ==================  ==================

Frame boundary
   The boundary is reached when no frame is open among the blocks the bond
   has taken, the staging is empty and no block is taken in that cycle.
   While ``CMD_RESIZE``, ``CMD_UNBOND`` or ``CMD_PRBS_ON`` waits for it,
   ``o_ready`` is high only while a frame is open, so a frame whose first
   block is taken in the cycle the command arrives is finished first.

Merged stream
   ``o_ready`` is a flop. It is high in bonded mode while the staging will
   have room, except during PRBS mode and at a frame boundary that a command
   waits for. It rises again as soon as ``CMD_PRBS_OFF`` is seen, so the
   round that ends the PRBS run can already carry frame blocks. It is low in
   independent mode, also while ``CMD_BOND`` waits.

Markers
   A counter holds the rounds offered since the last marker round, that
   round included. A marker round is due when the counter has reached
   AM_PERIOD, read in the cycle the round is chosen, so a value written below
   the counter makes the next round a marker round. A marker round carries
   the number of marker rounds chosen before it since the core reset, modulo
   65536, and a handover marker carries the count of the next one.

Independent stage
   ``o_ind_ready`` is a flop set in a cycle in which the lane is free, the
   mode stays independent, the lane has sent its reset idle, no block is
   prepared for the lane and either the handover flag is clear or the block
   waiting at ``i_ind`` is raw. A block taken is loaded into the output
   register at the same edge and offered in the next cycle. It is the
   second register between the instance and the lane, after the input stage
   of ``tgr_agg``. While the handover flag is set the ready depends on the
   raw bit of the waiting block. This is a registered dependence, which
   relies on the input stage holding its head and its mark until the head is
   taken, because only a scrambled block needs the marker in front of it.
   The one head that changes without a take, a scrambled entry moving up in
   an instance reset, is hidden for a cycle for this reason.

   A lane is free four cycles after a take, so ``o_ind_ready`` rises five
   cycles after the serializer takes the previous block, and a block taken
   then is offered six cycles after that take. An instance that offers a
   block every six cycles, on a lane whose serializer takes every block in
   the cycle it is offered, is therefore never held back except by a
   handover marker.

Handover flag
   The reset idle and every block that the lane scrambles set the flag, raw
   independent blocks and markers without last included. It is cleared by
   an unchanged instance block and by a marker with last set. When it is set in
   independent mode and a scrambled block waits, the lane prepares the
   handover marker on its own (lane number, lanes code 2, last set) and the
   block waits behind it.

Mode in force
   ``o_state`` shows LANES as 0 in independent mode. In a resize that adds
   lanes, LANE_ON shows the lanes that come on from the last marker round,
   which carries their idles, and LANES changes with the marker round of the
   new ``N``. ``i_cmd_valid`` is ignored during the two cycles between the
   choice of a command's last round and its done pulse. A command that does
   not apply to the mode in force, for example ``CMD_BOND`` in bonded mode
   or ``CMD_PRBS_OFF`` outside PRBS mode, is never done and is reported by an
   assertion.

Lane outputs
   Every lane output comes from a flop, except that ``o_lane_valid`` is
   gated by ``i_rst_n`` as in ``tgr_lane``, so no block is offered in the
   first cycle of a reset.

The ports of ``tgr_agg_lane`` (parameter ``LANE``) are internal to the bond.

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_clk, i_rst_n                    in    logic                  clock, core reset
i_bonded, i_bonded_nxt            in    logic                  bonded mode now and after the
                                                               edge
o_free                            out   logic                  lane free for a round block
i_prep                            in    logic                  round block chosen for the
                                                               lane
i_prep_frame, i_prep_marker,      in    logic                  kind of the round block, idle
i_prep_prbs                                                    when none is set
i_prbs_restart                    in    logic                  start the generator from all
                                                               ones
i_frame_block                     in    ``block_t``            staged block
i_marker_last, i_marker_lanes,    in                           marker fields
i_marker_count
i_ind_valid, i_ind; o_ind_ready   i/o   ``ind_block_t``        independent path, ready (reg)
o_lane_valid, o_lane_block        out   ``[BLOCK_W-1:0]``      lane (reg)
i_lane_ready                      in    logic                  serializer takes the block
================================  ====  =====================  =============================

tgr_agg_mode
~~~~~~~~~~~~

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_mode                            in    ``agg_mode_t``         MODE register
i_src_raw[S]                      in    logic                  staged levels of the input
                                                               stages
i_fifo_empty[S]                   in    logic                  source FIFOs empty
i_merge_busy                      in    logic                  merge holds a frame
i_bond_state                      in    ``bond_state_t``       mode in force
o_raw_req                         out   logic                  raw request of the four
                                                               instances (reg)
o_raw_to_fifo                     out   logic                  route of raw blocks (reg)
o_scr_route                       out   ``scr_route_e``        route of scrambled blocks
                                                               (reg)
o_cmd_valid, o_cmd; i_cmd_done    o/i   ``bond_cmd_t``         lane commands
o_status                          out   ``agg_status_t``       STATUS fields (reg)
================================  ====  =====================  =============================

The controller runs one step at a time. Each step takes its target from
``i_mode`` in the cycle it starts, so a MODE write during a step is applied
by a later step. The routing in each phase is:

===========================  =======  ===========  ==========  ================================
Phase                        raw_req  raw_to_fifo  scr_route   Ends when
===========================  =======  ===========  ==========  ================================
Recovery to bonded           1        1            SCR_DROP    all levels raw, then as Enter
Recovery to independent      1        0            SCR_DROP    all levels raw, then Release
Release                      0        0            SCR_LANE    all levels scrambled
Independent                  0        0            SCR_LANE    a step starts
Enter                        1        1            SCR_LANE    ``CMD_BOND`` done
Bonded                       1        1            SCR_HOLD    a step starts
Resize, PRBS on, PRBS off    1        1            SCR_HOLD    command done
Leave                        0        1            SCR_HOLD    ``CMD_UNBOND`` done
===========================  =======  ===========  ==========  ================================

Enter issues ``CMD_BOND`` once every level shows raw. Leave issues
``CMD_UNBOND`` once every level shows scrambled, every FIFO is empty and the
merge is not busy. In the Enter phase that ends a recovery, ``scr_route``
stays ``SCR_DROP``. The steps and their order are given in ``interface.rst``.

Every step spends at least one cycle in a wait phase, where it checks the
condition of its command (Resize and the PRBS steps have none), and raises
``o_cmd_valid`` in the cycle after the condition holds. ``o_cmd_valid`` is
therefore low for at least one cycle between two commands, and the bond never
sees a new command in the cycle after ``o_cmd_done``.

When a step ends, the next step that applies is chosen in the same cycle from
the mode after the step and ``i_mode`` of that cycle, so CHANGE stays set
across a chain of steps. The Release phase belongs to the recovery, and the
recovery ends only when every level shows scrambled.

The controller keeps its own copy of the mode in force and takes the mode of
a command at the edge that ends the ``o_cmd_done`` cycle. While no command is
pending, the bond must show the same mode and the lanes of that mode in
``o_state`` (``a_bond_agrees`` and ``a_bond_lanes_on``). In independent mode
only BONDED and PRBS of ``o_state`` are compared, because the bond may keep
the last LANES there.

In the core reset the controller loads the recovery phase and its routing
from MODE, as the instance lane loads its raw level from the request. The
recovery therefore takes its target from MODE as it stands in the last cycle
of the reset, and the first cycle after the reset already routes by that
target. A raw block bound for a FIFO and a scrambled block, which is
dropped, are taken in the first cycle after the reset, so a target read one
cycle later could not route the blocks of that first cycle. This differs
from ``interface.rst`` only when a MODE write has its access phase in the
last cycle of the core reset. That write is applied by the steps after the
recovery.

``o_status`` is a register. BONDED, LANES, PRBS and CHANGE follow the
controller and change together. RAW and LANE_ON show the levels and
``o_state.lane_on`` of the cycle before.

tgr_agg_csr
~~~~~~~~~~~

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_clk, i_presetn                  in    logic                  clock, register-file reset
APB4 slave ports                  io                           as ``tgr_top``, 12-bit address
o_config                          out   ``agg_config_t``       voted configuration (reg)
i_status                          in    ``agg_status_t``       STATUS fields
i_inc                             in    ``agg_inc_t``          counter increments
================================  ====  =====================  =============================

The register file works as ``tgr_csr`` does. The read value and the write
error are decoded in the setup phase and registered, and the increments are
registered ahead of the counter adders, where a clear drops them too. A read
therefore shows an increment when its setup phase comes at least two cycles
after the pulse. ``o_config`` is the vote of the three copies, as in the
instance, so a MODE write whose access phase is in cycle ``N`` reaches
``tgr_agg_mode`` in cycle ``N + 1``. SCRUBBED counts ``i_inc.scrub`` and the
copies that the register file repairs itself.

tgr_agg
~~~~~~~

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_clk                             in    logic                  clock
i_rst_n                           in    logic                  core reset of ``tgr_agg``
i_presetn                         in    logic                  register-file reset
i_src_rst_n[S]                    in    logic                  core resets of the instances
i_src_valid[S], i_src_block[S]    in    ``[BLOCK_W-1:0]``      instance lanes
o_src_ready[S]                    out   logic                  instance lanes
i_src_raw[S]                      in    logic                  raw levels of the instances
o_raw_req                         out   logic                  raw request (reg), high during
                                                               the core reset
APB4 slave ports                  io                           12-bit address
o_lane_valid[L], o_lane_block[L]  out   ``[BLOCK_W-1:0]``      lanes (reg)
i_lane_ready[L]                   in    logic                  serializers
================================  ====  =====================  =============================

``o_src_ready`` and ``o_lane_valid`` are low while ``i_rst_n`` is low. The
top sums the increments of the units into ``agg_inc_t``.

Arrays of single bits are packed vectors and arrays of blocks are unpacked
arrays, as in ``tgr_top``. The top gates ``i_src_valid`` and
``i_lane_ready`` with ``i_rst_n`` on the way in, as well as ``o_src_ready``
and ``o_lane_valid`` on the way out. No unit then sees a transfer in the
first cycle of the core reset, when its flops still hold the state of the
cycle before, and for the same reason the counter pulses of the core units are
dropped while ``i_rst_n`` is low. ``o_raw_req`` is the flop of
``tgr_agg_mode`` ORed with the reset, so it is high from the first cycle of
the reset. No unit outside the register file holds voted state, so
``inc.scrub`` is 0.

tgr_quad
~~~~~~~~

================================  ====  =====================  =============================
Port                              Dir   Type                   Meaning
================================  ====  =====================  =============================
i_clk                             in    logic                  clock
i_rst_n[4]                        in    logic                  core reset of each instance,
                                                               also ``i_src_rst_n`` of
                                                               ``tgr_agg``
i_agg_rst_n                       in    logic                  core reset of ``tgr_agg``
i_presetn                         in    logic                  reset of all five register
                                                               files
i_cg_valid[4][8]                  in    logic                  column groups
o_cg_ready[4][8]                  out   logic                  column groups
i_cg_record[4][8]                 in    ``rec_t``              column groups
i_fc_strobe, i_fc_cmd, i_fc_tag   in                           fast command, fanned out to
                                                               the four instances
APB4 slave ports                  io                           ``i_paddr[14:0]``
o_lane_valid[4], o_lane_block[4]  out   ``[65:0]``             lanes
i_lane_ready[4]                   in    logic                  serializers
================================  ====  =====================  =============================

``i_paddr[14:12]`` selects the register file (``QUAD_SELECT_AGG`` for
``tgr_agg``), and only the selected one sees ``i_psel``. For a select of 5 to
7, ``tgr_quad`` itself answers with ``o_pready`` and ``o_pslverr`` high and
``o_prdata`` zero. The instances' ``o_lane_raw`` drive ``i_src_raw`` and
``o_raw_req`` drives every ``i_lane_raw``. There is no logic in ``tgr_quad``
other than the decode, the response multiplexer and the fan-out.

For a select of 5 to 7, ``o_pready`` follows ``i_presetn`` as it does for
the register files, and ``o_pslverr`` is high in the access phase only. The
column-group ports are unpacked arrays over the instances of the ``tgr_top``
ports, so ``i_cg_valid[k]`` is the 8-bit vector of instance ``k`` and
``o_lane_block`` is an unpacked array of four blocks.
