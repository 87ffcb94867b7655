# tgr_agg testbench

The `tb_agg` testbench drives `tgr_agg` through its ports only. Four instance
lane models feed the source ports, `tb_apb_bfm` reaches the register file,
and the receiver model `tb_bond_rx` takes the four lanes. The expected frames
come from the blocks that the design took from each source, sorted by a frame
check and an instance lane decoder written from the specification, never from
the design.

| File | Contents |
|---|---|
| `tb_bond_rx.sv` | receiver model of the four lanes, with serializers, lane skew and stalls |
| `tb_agg_source.sv` | instance lane model: scrambled and raw blocks, raw level, core reset |
| `tb_agg_pkg.sv` | frame class, source settings, scrambler, PRBS-31 and block helpers |
| `tb_agg_flip.sv` | bound into every `tgr_tmr_copy` to upset one voted copy for one edge |
| `tb_agg.sv` | top: design, sources, receiver, expected frames, scoreboard, watchdog |
| `tb_agg_tests.svh` | the test sequences |
| `tb_agg_stage.svh` | the tests of the input stages |
| `tb_agg_raw_head.svh` | `agg_stage_raw_head`: the lane view of its trials, the aim of each instance reset and the test sequence |
| `tb_agg.f` | file list, `rtl/tgr_agg.f` and the testbench |

## Receiver model

`tb_bond_rx` follows the Receiver section of the `tgr_quad` chapter in
`doc/interface.rst`. Each lane has a serializer model that takes an offered
block when its own ready is high, then delays the block by a skew of 0 to
MAX_SKEW blocks before the receiver sees it. Each lane descrambles every block
it takes. Independent lanes are decoded as the lane of one instance, and
member lanes are aligned on their markers and read in rounds, lane 0 first.
The bonded group checks the marker fields and counts, the periodic spacing of
AM_PERIOD - 1 rounds, PRBS rounds and the striping rule, and rebuilds the
merged stream. Aborted frames are delivered with their reason, so that you can
compare them too.

The group ends lane by lane. As soon as one member lane shows a last marker at
the head of its queue, the last marker round is counted, and from then on no
round of the group is read. Each member lane then leaves at its own last
marker, whose fields, count and offer cycle are checked, and carries its
instance's blocks from the next block on. A stalled lane therefore holds back
no lane that has already left, and the queue bound of a lane is checked only
while it is a member, up to its last marker. Any other block where a last marker is due is an
error. In a resize, the new group starts once lanes 0 to N - 1 show the marker
of the new N, even while a lane that goes off is still due its last marker.

Because the lanes reach the receiver with different skews, a frame that
follows a switch on one lane can be complete before an earlier frame of the
same source on a slower lane. The receiver therefore hands frames on in the
order in which their last blocks were offered, once no lane can still hold an
earlier block.

The receiver learns of every instance reset from `i_src_rst_n` and places the
notice in the lane order as the specification says: after the last block that
the lane offered up to the first cycle of the reset or the last block of the
instance that `tgr_agg` took before the reset, whichever comes later, and
before every later block. A block that the lane makes itself in between, such
as the last marker round of a Leave in front of a held scrambled block, goes
ahead of the notice, also while a stall holds it on the lane.
To tell these blocks apart, the receiver also watches the source ports. It
keeps the last eight blocks taken from each instance and looks up every new
offer of lane `k` among those of instance `k`, by its wire value, or, before
the lane's first marker, by its descrambled payload (a raw block scrambled by
the lane in the recovery). An offer found among the blocks taken before the
reset goes ahead of the notice. The notice takes its place as soon as the lane
offers a block that goes after it, or when the lane holds no block and no
scrambled block taken before the reset is left to come. In the recovery
scrambled blocks are dropped, so none is awaited there. A raw block taken
before the reset is awaited instead, up to the offers of the cycle after the
first cycle of the reset, because the raw head of the input stage can leave
toward its lane only in that first cycle and is offered in the next. On an
independent lane the notice closes an open event as cut, which is handed on in
`frames` with `cut` set, and the lane then awaits resynchronization, so the
first idle of the instance, scrambled from all ones, is discarded. A lane that
has shown no marker since the last restart is in the recovery and discards
nothing. On a member lane the notice is dropped.

### Ports

| Port | Dir | Width | Meaning |
|---|---|---|---|
| `i_clk` | in | 1 | clock |
| `i_rst_n` | in | 1 | core reset of `tgr_agg`; the receiver restarts in its first cycle |
| `i_src_rst_n` | in | 4 | core resets of the instances, one notice per falling edge |
| `i_src_valid`, `i_src_ready` | in | 4 | source transfers of `tgr_agg`, one bit per instance |
| `i_src_block` | in | 4 x 66 | packed array of the blocks at the source ports |
| `i_src_raw` | in | 4 | levels `o_lane_raw` of the instances |
| `i_lane_valid` | in | 4 | block offered on each lane |
| `i_lane_block` | in | 4 x 66 | packed array of blocks, bit 0 sent first |
| `o_lane_ready` | out | 4 | serializer takes the block, driven at the falling edge |

The model uses `tb_pkg::check` for every error and `tb_pkg::cycle` as its
time, so your testbench must compile `dv/tb/tb_pkg.sv` and count cycles at the
falling edge as `tb_top` does. Parameter `NAME` prefixes its messages.

```systemverilog
tb_bond_rx #(.NAME("rx")) u_rx (
    .i_clk       (clk),
    .i_rst_n     (agg_rst_n),
    .i_src_rst_n (rst_n),
    .i_src_valid (src_valid),
    .i_src_ready (src_ready),
    .i_src_block (src_block),
    .i_src_raw   (src_raw),
    .i_lane_valid(lane_valid),
    .i_lane_block(lane_block),
    .o_lane_ready(lane_ready)
);
```

### Settings

You set these variables by hierarchical reference.

| Variable | Reset | Meaning |
|---|---|---|
| `reseed(value)` | - | seeds the receiver's own generator and draws new skews |
| `stall_percent` | 0 | share of stall periods (1 to 40 cycles) with ready low, per lane |
| `force_stall` | 0 | lanes held with ready low |
| `random_skew` | 1 | skew drawn at each restart; 0 for no skew |
| `am_period` | 1024 | AM_PERIOD for the spacing check |
| `am_period_changed` | 0 | set it with every AM_PERIOD write, so the next spacing is not checked |
| `measure` | 0 | tags the blocks taken while it is set |
| `log_rounds` | 0 | records every bonded round in `rounds` |
| `verbose` | 0 | prints every arrival and round |

### Results

| Variable | Meaning |
|---|---|
| `frames[s]` | queue of `tb_agg_frame` per source, with the source field cleared; `aborted` and `reason` mark a frame closed by an abort, `cut` an event cut by an instance reset |
| `bonded_frames[s]`, `delivered[s]` | frames of the merged stream (aborted ones included) and frames delivered whole |
| `aborts`, `aborts_by_reason[r]` | abort blocks |
| `marker_rounds`, `last_marker_rounds`, `marker_offers` | marker rounds and their offer cycles |
| `handover_markers` | lone last markers of independent lanes |
| `frame_rounds`, `idle_rounds`, `prbs_rounds`, `slots`, `frame_slots` | bonded rounds and their slots |
| `cut_frames`, `discarded`, `dropped_outside` | frames cut at a restart or reset, blocks discarded while awaiting resynchronization, blocks outside an event |
| `reset_notices`, `reset_cuts` | notices of instance resets, and events they cut on independent lanes |
| `held_ahead` | blocks taken before an instance reset and offered after its first cycle, placed ahead of its notice |
| `after_notice[kind]` | what followed a notice on an independent lane: a block, a marker with last clear or set, or a restart (`notice_next_e`) |
| `errors` | rule violations, each also reported through `tb_pkg::check` |
| `report()` | prints a summary line |

Besides the receiver, the testbench watches the lanes as they are offered.
It checks that lanes above the group offer nothing while bonded, that a lane
coming on in a resize sends an idle in the last marker round of the old
group, and that the first block of every lane after a core reset is the idle
scrambled from all ones.

Tests that set `exact_check` also compare the independent lanes bit for bit.
Every lane block between a last marker (a handover marker included) and the
next marker with last clear must be the next scrambled block taken from the
instance of that lane. It is due two cycles after it was taken, or six
cycles after the previous block on the lane was taken if that is later, and
blocks offered in another cycle are counted in `exact_late`. When a lane
joins a group, no scrambled block of any instance may be left unsent.

The receiver reports an error for a block offered too soon or changed before
it was taken, a round whose blocks were offered in different cycles, a marker
that is missing, malformed or out of count, a missing periodic marker round,
a frame block above an idle, a header or service block inside a frame, a data
block, trailer or abort outside a frame, an abort naming another source, an
unknown block type (named as unscrambled when its raw payload reads as a
block), a broken PRBS-31 sequence, an alignment queue deeper than
2 x MAX_SKEW + 1 blocks and a lane that offers a block during the core reset.

## Tests

You run the tests with the other tests of `dv/tests.list`, for example
`python3 dv/run_tests.py agg_bonded`. Each test prints its progress and ends
with `NAME: N passed, M failed`. A watchdog fails the test when no frame
arrives for 30,000 cycles while frames are due, and a cycle limit stops every
test.

| Test | What it checks |
|---|---|
| `agg_bonded` | N = 1, 2 and 4 with START_LEVEL 8, 1 and 32, AM_PERIOD 1024, 16 and 100, frames of up to 47 blocks, lane stalls and skew: every frame once, in source order, unchanged but for the source field, never interleaved; FRAMES, ABORTS and MARKER_ROUNDS |
| `agg_independent` | four independent lanes after the recovery: every lane block after the handover marker equal to the next scrambled block taken from its instance, frames sent raw during the recovery delivered on their lanes |
| `agg_stage_reset_independent` | 16 instance resets in independent mode, half of them with the lane stalled until the source is refused, half in the cycle after a transfer, and half of each with a trailer just taken: two blocks held behind a stalled lane (one in the input stage, which takes a scrambled block only when empty, and one in the lane register), the held blocks next on the lane unchanged and in order, then the idle scrambled from all ones, and every event whose trailer was held delivered whole |
| `agg_stage_reset_bonded` | 12 instance resets at N = 4, 1 and 2 with every lane stalled until all four sources are refused, half of them of the source whose header was taken last: the two raw blocks last taken from the reset source never reach a lane, an abort with reason 2 or no trace for its frame, no abort with reason 1 and PROTO_ERRORS 0 afterwards, every frame of the other sources delivered |
| `agg_stage_ready` | one independent lane stalled at a time: two blocks taken and unsent, ready low for 200 cycles, the other lanes running on and the held blocks sent unchanged; a block offered in the first cycle after a core reset of `tgr_agg` taken, for scrambled sources and raw sources toward bonded and toward independent mode |
| `agg_stage_mode_change` | 8 Enter and 8 Leave steps, each requested while every lane is stalled, so that most levels change in the cycle after a transfer: no scrambled block unsent when a lane joins a group, every lane block between a last marker and the next group equal to the next scrambled block of its instance, every frame on the path of its level |
| `agg_stage_leave_reset` | 12 instance resets during a Leave, four each at N = 1, 2 and 4, each just after the instance's first scrambled block was taken into its input stage to wait for the last marker round, half of them at the next edge and half with every lane stalled from the take until after the reset, and one at N = 1 and at N = 2 of an instance whose lane is off: the block still unsent in the first cycle of the reset, then on its lane the last marker (on a lane of the group, with its number) or at most a handover marker, the held block unchanged and the first idle after the reset; one notice per reset, placed after the held block and followed by that idle, no event cut, at least four resets whose last marker round was offered after the first cycle of the reset, every frame of the other sources delivered, no abort with reason 1, PROTO_ERRORS 0 and the counters |
| `agg_stage_raw_head` | 24 instance resets in the recovery toward independent mode, while a long scrambled event of a fourth source, cut by the core reset of `tgr_agg`, keeps the raw request set. Each reset starts in the cycle in which the raw head of the input stage leaves toward its lane, which is five cycles after the lane took its previous block. Three resets are made for each head kind (header, data block, trailer, service block) on a free-running lane, and three on a lane stalled before the head and again from its departure until during or after the reset. Checked: the head offered in the next cycle and taken unchanged, the raw block behind it never on a lane, one notice placed after the head, an event cut at the notice equal block for block to its blocks up to the head (header or data block) or no event cut (trailer or service block, delivered whole), a raw header or service block or a handover marker next on the lane, and every frame of the other sources delivered. The test prints the hits of each kind and fails when a trial misses the head or a case has fewer than three hits |
| `agg_mode_change` | Enter, Resize, PRBS on and off, Leave and 16 random steps in mid-traffic, and MODE writes while a step runs; no frame lost, joined or duplicated, no marker missed, the idle of each lane that comes on in a resize |
| `agg_proto_errors` | 13 malformed sequences per source: PROTO_ERRORS, ABORTS, the aborted prefixes and the frames around them |
| `agg_source_reset` | 16 instance resets in bonded mode, mostly in mid-frame, and 8 in independent mode: abort with reason 2, other sources unaffected, a block taken in the first cycle after the reset, and every event cut on an independent lane equal to the start of the frame that the source was sending |
| `agg_core_reset` | core resets of `tgr_agg` in 11 phases of Enter, Leave, Resize, PRBS and the recovery, twice, with a random recovery target: no false frame, no frame from before the reset after it, the first idle of each lane, STATUS and a source block in the first cycle after the reset |
| `agg_regs` | reset values, an access in the first cycle after the register reset, unmapped and unaligned addresses, read-only writes, partial strobes, out-of-range values, limits, the repair of every voted copy (nine) in SCRUBBED, COUNTER_CLEAR, and the register reset while bonded |
| `agg_fairness` | every source always ready, 800 frames at N = 4 and N = 1: each source gets a quarter within one |
| `agg_efficiency` | bonded non-marker slots that carry frame blocks while a source waits on a full FIFO, at N = 1, 2 and 4 and with single-block frames |

The source models leave the fine-time flags `P[52]` and `P[53]` of each
header at random, and the frame comparison includes them next to the source
field. `agg_bonded` checks that headers with each of the four flag patterns
arrive on the bonded lanes, `agg_independent` on the independent lanes, and
`agg_mode_change` on both. A header that differs from the one sent only in
its flags is reported as such.

## Results

| Figure | Requirement | Result | Measured by |
|---|---|---|---|
| Bonded non-marker slots carrying frame blocks while a ready frame waits | at least 95 % | 100.00 % at N = 1, 2 and 4 over 1,998 rounds each, and at N = 4 with single-block frames | `make test` (`agg_efficiency`) |
| Frames per source with every source always ready | a quarter within one | 200, 200, 200 and 200 of 800 at N = 4 and at N = 1 | `make test` (`agg_fairness`) |

### Events cut by an instance reset in `tgr_quad`

These tests of `dv/tests.list` run on the `tgr_quad` testbench and use this
receiver. Each starts a long event on an independent lane and enters the
instance's core reset, aligned to a strobe, once the header has been taken.
The cut event must be the next event of the instance from before the reset
(tag, L1ID, BCID and window), no later event from before the reset may
arrive, and every other frame is compared in full by the scoreboards. Every
`tgr_quad` test holds an event closed by an abort with reason 2 to the same
rule.

| Test | What follows the cut |
|---|---|
| `quad_cut_header` | the instance leaves its reset, and the next event of each of eight cuts arrives; exactly one block, the first idle, is discarded per cut; lanes stall 10 % of the time |
| `quad_cut_held` | the lane of the instance is held from the header on and released 12 to 48 cycles into the reset: the block of the input stage goes ahead of the notice, then the same as `quad_cut_header` without stalls |
| `quad_cut_enter` | Enter at N = 4, 1, 2, 2, 4 and 1 while the instance is held in reset: a lane of the group sees the marker round next, a lane that goes off sees the first idle after the Leave |
| `quad_cut_agg_reset` | a core reset of `tgr_agg` toward a random mode, with the instance leaving its reset inside the `tgr_agg` reset or after the recovery: the notice is followed by the restart |

`quad_stage_reset_raw` aims at the raw block that leaves an input stage in the
first cycle of an instance reset. It triggers a long event on every instance
inside a core reset of `tgr_agg` with `MODE.BONDED` clear, so that each
instance sends the event raw in the recovery toward independent mode, and
enters the reset of each instance 1 to 12 cycles after the first block taken
on its lane. Over 12 rounds every instance sees every offset. A trial hits
when the lane offers, in the cycle after the first cycle of the reset, a block
that descrambles to a raw block taken from the instance before the reset. The
test prints the number of hits and fails without one. In every trial the cut
event must hold exactly the blocks of the event that the lane carried up to
that cycle (none cut when no block of the event was on the lane), no other raw
block taken before the reset may reach the lane during the reset, and the next
event of every instance must arrive. On seeds 1 to 10, run as `python3
dv/run_tests.py --seeds 10 --first-seed 1 quad_stage_reset_raw`, 8 of the 48
trials hit on each seed (4 headers and 4 data blocks, at 6 and 12 cycles after
the first take).

## Input stage figures

The input stage takes a scrambled block only when it is empty and the
lane's next slot is near, so with no lane stalls almost every block of an
independent lane is offered two cycles after it was taken. With
`+test=agg_independent +check_latency +stall=0` on seed 15, 20,237 of 20,241
blocks were (2 to 12 cycles). With the 20 % lane stalls of
`agg_independent_latency` on seeds 1 to 10, 94 to 95 % were, and the rest
waited behind a stalled lane for up to 167 cycles. Every block was offered
in the cycle due.

In `agg_stage_raw_head` the expected frames follow the input stage. A raw
block bound for an independent lane reaches the bench's lane decoder only
once it must have left the two-entry stage, which is when two later raw
blocks or a scrambled block have been taken. At each aimed reset the head
goes to the decoder and the block behind it is dropped, so the event cut at
the notice is compared block for block, where the other tests accept any
start of the event. On seeds 1 to 10 (`python3 dv/run_tests.py --seeds 10
--first-seed 1 agg_stage_raw_head`) every one of the 24 trials hit, and each
held head was taken during the reset in two of its three stalled trials and
after it in the third.

`agg_reset_count` checks PROTO_ERRORS for a block in error taken one, two
and three cycles before a core reset of `tgr_agg`. The block taken in the
last cycle is still in the input stage, which the reset empties, so it is
not counted, and the other two are.

The other four `agg_stage_` tests pass on seeds 1 to 20, and
`agg_independent_latency`, `agg_core_reset`, `agg_reset_count` and
`agg_stage_leave_reset` on seeds 1 to 10, each run as `python3
dv/run_tests.py --seeds N --first-seed 1 NAME`.

## Not covered

- The merge order among ready sources is checked only through the frame
  counts of `agg_fairness`.
- Counter saturation, COUNTER_CLEAR in the cycle of an increment, `o_prdata`
  outside a read access and a MODE write in the last cycle of a core reset are
  not tested.
- An instance reset in the cycle its frame's first block leaves the FIFO is not
  aimed at, and the source models never send the instance PRBS mode on an
  independent lane.
- The ready of the input stage is checked through the blocks it takes behind
  a stalled lane and in the first cycle after a core reset of `tgr_agg`, not
  cycle by cycle against a model of the stage.
- `quad_stage_reset_raw` runs with no lane stalls and hits no raw trailer or
  service block. `agg_stage_raw_head` aims at those cases on this bench, but
  every one of its resets falls while the raw request is still set, so the
  instance leaves its reset raw and the notice is never followed by a
  handover marker there. A second raw block was behind the head in every
  trial on seeds 1 to 10, so a head alone in the stage is not aimed at.
- In `agg_stage_leave_reset` a lane that is off during the Leave last
  carried its own instance's blocks, so no handover marker goes in front of
  the held block there. A last marker round offered in the first cycle of the
  reset is not aimed at either. Neither occurred on seeds 1 to 10, where the
  other sources were always still finishing their frames at the reset.
