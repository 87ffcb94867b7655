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
  taken in cycle ``N`` is seen by every read from cycle ``N + 1`` on.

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
   was granted in the previous cycle or, when the walk was granted then, in
   the cycle before. The bucket takes the pointer of a read of the previous
   cycle from its decoder, a cycle before it reaches ``o_lnk_next``, so the
   loop from the link RAM back to its address stays inside the bucket, and
   the pointer of a read two cycles back from its response register. A
   follow is granted as any prefetch read, but the bucket does not perform
   it when the response it follows is uncorrectable or was itself not
   performed.
   The allocator squashes exactly these reads. ``i_pf_expect`` is high in
   the cycle of a response that answers a prefetch read the allocator still
   waits for, and only such prefetch responses and every walk response
   enter the error counts. A read and a write of the same word in one
   cycle return the old word.

Splice link write (tgr_alloc to tgr_bucket, per group)
   ``o_sw_valid``, ``o_sw_entry`` (the free-list tail), ``o_sw_next`` (the
   head of the returned list), ready ``i_sw_ready``. The bucket grants the
   write port to the splice in cycles where its own pipeline writes no link.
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
``o_nofree_count`` only when every group is out of entries. The steering rule,
as ``a_steer_most_free`` in ``dv/tb/tb_checks.sv`` checks it, is this. In a
cycle ``N`` where ``k`` records are pushed into the group streams, they go to
``k`` distinct groups, and these are ``k`` of the best-ranked able groups,
ranked in an earlier cycle ``N - R`` and with their streams seen in an earlier
cycle ``N - F``:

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
o_scrub                           out   an active-configuration copy was
                                        repaired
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
i_credit[W]                       in    slot buffer credits
i_release_valid, i_release_slot   in    slot released
================================  ====  ======================================

A walk step on an entry that is not the last of its chain needs both the link
read and the data read granted in the same cycle. A step on the last entry
needs the data read only, because the link of a list tail is never read.
The engine expects the link response in the second cycle after the step
and the record in the third, and pushes the record into its hit FIFO then.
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
