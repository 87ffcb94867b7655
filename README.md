# Tangara-ROC

Tangara-ROC is the hit buffering and trigger matching core of a hybrid pixel
readout chip. One instance serves a 128 x 384-pixel quadrant. It stores up to
16,384 region hits through a trigger latency of up to 500 crossings, matches
up to 32 triggers in flight with windows of one to four crossings, and sends
every triggered window as one event on a 64b/66b lane. The chip carries four
identical instances. For the outer layers, the chip-level readout core
`tgr_quad` joins the four instances to a companion block, `tgr_agg`, which
sends their frames over one, two or four bonded lanes (see Bonded shared
lanes below). Every record carries a fine time inside its crossing, which an
event can send with each hit and use in a time gate that keeps only the hits
of a programmed interval of the window (see Fine time and time gate below).

```
 8 column groups          fast command            APB4
       |                       |                    |
  tgr_ingress <--crossing-- tgr_trig <-- config -- tgr_csr <-- counters
       | 4 group streams   close |  | descriptors      | service frames
  tgr_alloc (free lists, hit buffer) |                 |
       | append / decide     v       |                 |
  tgr_bucket (directory, links) --> tgr_expire (held ring)
       | link reads                  | held rows
  tgr_walk (4 walks, 4 group engines)
       | hits
  tgr_evb (trigger order) --> tgr_enc (hit code) --> tgr_lane --> 66-bit blocks
```

## Features

- Eight valid/ready column-group ports with skid buffers and a fair
  round-robin arbiter that grants up to four records a cycle.
- Lateness judged at the port handshake, with stamps resolved across up to
  four BCR epochs.
- Four buffer groups of 4,096 entries, each with its own linked free list,
  prefetch pool and fresh pointer. A group allocates one entry a cycle while
  its fresh pointer or prefetch pool holds entries, and takes back a whole
  list with one link write. While the walk reads the link port of the group
  in every cycle, the pool refills from the linked free list at one entry
  every second cycle.
- A 512-crossing directory of per-group sublists with forwarding of
  back-to-back appends, and a SECDED-protected link RAM.
- A 128-row held ring with reference counts for overlapping windows.
- Up to four event walks in flight, one entry a cycle per group, with per-walk
  credits.
- Events in trigger order, skipped-event headers and lost-trigger counts.
- Binary-tree hitmap code, ToT of hit pixels only, barrel packer.
- An 8-bit fine time in every record, stored with the hit and sent in its
  hit code on request, and a time gate per event over the fine time and
  crossing offset, with its settings carried by every trigger from its
  strobe.
- IEEE 802.3 64b/66b framing with the x^58 + x^39 + 1 scrambler, idles,
  register readback and monitoring frames, and a PRBS-31 test mode.
- A raw lane mode, requested at `i_lane_raw` and shown at `o_lane_raw`, that
  hands unscrambled, unpaced frames to a chip-level block.
- APB4 register file. Configuration and the active LATENCY and WINDOW are
  triplicated, voted and scrubbed.

You find the ports, registers and event format in
[doc/interface.rst](doc/interface.rst) and the internals in
[doc/microarchitecture.rst](doc/microarchitecture.rst). The register offsets
for software are in [sw/tgr_regs.h](sw/tgr_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL with `tgr_top.f` (simulation build) and `tgr_top_asap7.f` (ASAP7 macro build) of the instance, `tgr_agg.f` of the companion block and `tgr_quad.f` and `tgr_quad_asap7.f` of the chip-level core |
| `rtl/prim/` | RAM wrappers, FIFO, skid buffer, arbiter, voted register, SECDED |
| `dv/` | unit and top-level testbenches, reference model, test list, Murphi models, mutants; `dv/agg/` and `dv/quad/` hold the benches of `tgr_agg` and `tgr_quad` and the receiver model of the bonded lanes |
| `formal/` | SymbiYosys proofs of the list path, the trigger path, the input stage of `tgr_agg` and its merge and bond |
| `doc/` | specification, microarchitecture, design review, test plan, verification reports |
| `syn/` | flow configuration, constraints and macro simulation models |
| `sw/` | C register header |

## Running

The test command is `make test`. It builds every testbench with Verilator and
runs the tests of `dv/tests.list`, printing one line per test and a final
`N passed, N failed`. `make regress SEEDS=N` runs the `mixed` random test,
which draws every feature at once, on seeds 1 to N in the same way. CI runs
`.ci/run`, which calls `make lint`, `make test`, `make elab`, `make mutants`,
`make formal` and `make coverage`. `.ci/run` in a fresh clone of this tree
with an empty `HOME` passed in 2,884 s on eight cores with
`TGR_BUILD_JOBS=3`, while random regressions ran beside
it: `make test` gave 208 passed, 0 failed and 2 known, `make mutants` 60 of
60 (58 killed, 2 proved equivalent), `make formal` 23 of 23 and `make
coverage` 99.0 % of lines and 99.5 % of branches with every cover point
hit.

`make test` and `make regress` compile the C++ of each testbench on every
core unless you limit them to N jobs with `TGR_BUILD_JOBS=N`. They build in
`build/test` unless `TGR_TEST_BUILD` names another folder. The tasks of the
top-level testbench carry `/* verilator no_inline_task */`, so each is
compiled as its own C++ function and the `tb_top` build is spread over the
cores. Give a new test task the same pragma. A task that writes a design
register with a blocking assignment, and every task that calls it, must stay
inline, because Verilator rejects that write in an out-of-line task.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds of `tgr_top` and of `tgr_quad` | yes |
| `make test` | unit, list-path and top-level tests | yes |
| `make regress SEEDS=N` | the `mixed` random test on N seeds (default 10), three at a time; `FIRST_SEED=S` starts at seed S (default 1), so `FIRST_SEED=101 SEEDS=300` runs seeds 101 to 400 | no |
| `make regress-quad SEEDS=N` | the `quad_mixed` random test of `tgr_quad` on N seeds, with the same options as `make regress` | no |
| `make elab` | Yosys elaboration of `tgr_top` and `tgr_quad`, fails on latches, loops, undriven or multiply driven nets | yes |
| `make mutants` | 60 planted one-line faults, each against its test | yes |
| `make formal` | bounded proofs of entry conservation, single allocation and the list-path invariants, the bucket's handling of uncorrectable link words, trigger-order proofs of the trigger path, an unbounded proof of the input stage of `tgr_agg`, frame order through the merge and the bond, and the simulation twins of every property | yes |
| `make formal-deep` | entry conservation proved to the first reuse of an entry, at a depth taken from the reuse cover, header order to 32 cycles, the trailer bounds to 44 cycles, frame order from the instances to the lanes to 16 steps and through the bond to 28 steps with one lane | no |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points | yes |
| `make model` | the two Murphi models of the list protocol (Debian package `rumur`) | no |
| `make synth` | synthesis of the full instance `tgr_top` on ASAP7 and its timing before placement, or of `tgr_quad` with `SYNTH_TOP=tgr_quad` | no |
| `make pnr` | the flow unit by unit to a routed layout, the ten units of `tgr_top` and then the six units of `tgr_agg` | no |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy,
bitwuzla and yices on `PATH`, and for `make synth` the OpenROAD flow scripts in
`FLOW_HOME`.

## Release status

This tree holds release 1.1 and the whole of release 2.0 in RTL,
specification, tests, proofs and mutants: the instance `tgr_top` with the
per-hit fine time and the time gate (see Fine time and time gate below), and
the chip-level readout core `tgr_quad` with its companion block `tgr_agg`,
which sends the frames of four instances over one, two or four bonded lanes.
This is release 2.0. Against release 1.1 it brings these changes:

- The fine time of every record, stored with its hit and sent in the hit
  code on request, and the time gate with its counter GATED_HITS. The
  record on every column-group port is 70 bits wide.
- Gated hits are dropped in the walk engines before the hits of the four
  groups are merged, and each gives back its credit there, so a gated event
  is not held up by its gated hits.
- Bonded mode starts, and a Resize toward fewer lanes ends, only when no
  lane that is on holds a block. In release 1.1 `tgr_agg_bond` waited only
  for the lanes of the new round, so a stalled lane that went off could
  still offer its block while STATUS showed the new mode, and a register-file
  reset then let more frames survive than the specification allows
  (`quad_enter_stalled_lane`).
- The specification gives the exact survivor figure of a register-file
  reset in `tgr_quad` for every mode and step, the counting rule of
  UNCORRECTABLE, the part of an event in flight in GATED_HITS, and the
  monitor slot of a raw lane with its ready, and the testbenches check them.
- SCRUBBED counts every repaired copy. In release 1.1 the active LATENCY and
  WINDOW of `tgr_trig` shared one repair pulse, so two of them repaired in
  the same cycle were counted once.

With every fine-time setting at its reset value, the instance of release 2.0
sends the lane of release 1.1. For `hit_loss_12` on seed 15 the testbench
offers the same records on both releases, and the 400,143 blocks of the lane
are equal bit for bit, compared from the `+port_dump` files of this tree and
of release 1.1 with the same dump modules added. This comparison is
not a make target. In `lane_efficiency_op` on
seed 28 every event, idle and monitor block is equal. Its readback frames
differ only in the register they read, because the testbench draws that
register from a list that now holds the fine-time registers too. The
records are the same on both releases only because Verilator folds a
concatenation of two `$urandom` calls into one 64-bit draw, which the
testbench of this release keeps. A simulator that drew them apart would
shift every seed without failing a test.

Release 1.1 had brought these changes against release 1.0 of the instance:

- A counting fix. Release 1.0 dropped a record that was judged late and
  taken in the last cycle before a core reset (`i_rst_n`) without a count in
  LATE_HITS and LOST_HITS, although the specification counts every late
  record and keeps the counters through a core reset. `tgr_ingress` now
  registers its late count without a reset, and `core_reset_sweep` and
  `core_reset_random` check it.
- A reordered port arbiter. With the fix, the first layout of `tgr_ingress`
  missed setup by 44.2 ps (`make pnr PNR_UNITS=tgr_ingress`) on the path from the free counts through the
  arbiter to the steer registers. `tgr_rr_multi` now orders the requests
  before the free counts arrive, and `tgr_ingress` closed with +290.0 ps.
- The raw lane mode of the instance and the bonded shared lanes of
  `tgr_quad` (see Bonded shared lanes below).
- The specification states which service frames survive a register-file
  reset, at the ports of `tgr_top` and of `tgr_quad`, and the reference
  models check it.

Every feature of release 2.0 is in the RTL and exercised at the top level,
and [doc/test_plan.rst](doc/test_plan.rst) maps each requirement to its
tests and says where a check is made only in a unit test. The known issues
below hold no data corruption and no hang. The ten units of `tgr_top` and
the six units of `tgr_agg` close with `make pnr`. The ten units of `tgr_top`
and `tgr_agg_bond` were laid out on this tree, and the other five units of
`tgr_agg` on the RTL of release 1.1, which release 2.0 leaves unchanged.
`make -C syn boundary` checks the 147 chains between the units from the
committed port reports (92 in `tgr_top`, 55 in `tgr_quad`). On this tree
all 147 fit, the tightest (from the stream items of `tgr_ingress` through
`tgr_alloc` to the read grant of `tgr_walk`) by +87.8 ps. Every unit port is timed from the clock at a reference flop of the unit,
and the top-level clock tree must balance these flops within 50 ps (see
Constraints in [doc/implementation.rst](doc/implementation.rst)). The
figures below were measured on the RTL of release 2.0, except where a row
names an earlier release.

## Measured results

| Figure | Requirement | Result | Measured by |
|---|---|---|---|
| Records lost at 12 hits per crossing, LATENCY 500, WINDOW 4, one trigger per 40 crossings, 200,000 crossings | none, on each of three seeds | 0 of 2,401,033, 2,398,903 and 2,397,088 records, no event truncated | `make test` (`hit_loss_12`, `hit_loss_12_seed2`, `hit_loss_12_seed3`) |
| Records lost at 20 hits per crossing, LATENCY 500, WINDOW 4, one trigger per 40 crossings, 200,000 crossings | under 0.1 %, every loss counted, on each of three seeds | 0 of 3,998,404, 3,999,581 and 3,999,251 records, no event truncated | `make test` (`hit_loss_20`, `hit_loss_20_seed2`, `hit_loss_20_seed3`) |
| Blocks carrying event data while event data waits, one trigger per 20 crossings, LATENCY 100, no service frames | at least 95 %, no trigger skipped | 99.87 % over 5,288 blocks, none skipped | `make test` (`lane_efficiency`) |
| Blocks carrying event data while event data waits at the operating point: 12 hits per crossing, LATENCY 500, WINDOW 4, one trigger per 20 crossings, monitor frames at MON_PERIOD 32 and READBACK writes, 50,000 crossings | at least 95 %, no trigger skipped or lost, on each of three seeds | 96.58 %, 96.63 % and 96.54 % over 85,567, 87,760 and 84,247 blocks, none skipped or lost, at most 18 triggers waiting | `make test` (`lane_efficiency_op`, `lane_efficiency_op_seed2`, `lane_efficiency_op_seed3`) |
| Records taken with all eight ports offering in every cycle, LATENCY 16, 200 crossings | at least 44 per crossing, two handshakes of one port at most 4 cycles apart | 44.1 per crossing (8,816 records), handshakes of one port at most 3 cycles apart, on seeds 34 and 35 | `make test` (`ingress_rate`, `ingress_fair`) |
| Header latency on an idle instance, LATENCY 16 and 500, WINDOW 1 to 4 | within 120 cycles | 57 cycles worst, at WINDOW 4 for both LATENCY values (21, 33, 45 and 57 cycles for WINDOW 1 to 4 at each) | `make test` (`latency_target`, `latency_target_500`) |
| Records stored with no trigger and nothing closing before the first record is lost, LATENCY 500, WINDOW 4 | 16,384 (four groups of 4,096 entries) | 16,384 in each of two fills, the second after the first had closed, and the next 100 records lost and counted in LOST_HITS, on seed 37 | `make test` (`buffer_capacity`) |
| Free-list allocation rate per group | one entry a cycle | 3,601 entries in 3,609 cycles, none held back | `make test` (`listpath_appends`) |
| Walk reads lost to bank conflicts at LATENCY 16, WINDOW 1 | under 5 % | 0.20 % to 0.40 % per group on free-list entries and at most 0.07 % on fresh entries, 0.12 % to 0.49 % on free-list entries and at most 0.10 % on fresh entries over seeds 1 to 10 | `make test` (`listpath_rw_per_cycle`), `python3 dv/run_tests.py --seeds 10 listpath_rw_per_cycle` |
| Line and branch coverage of the RTL, `tgr_agg` and `tgr_quad` included | 90 % each | 99.0 % lines (2,703 of 2,731), 99.5 % branch arms (872 of 876), every one of the 41 cover points hit | `make coverage` |
| Mutants | every one killed or proved equivalent | On this tree, 58 of 60 killed and 2 proved equivalent by eqy (`m19` and `m48`), none waived. Three of the four rows on the round condition of `tgr_agg_bond` (`m64`, `m66` and `m67`) are killed by assertions of `tgr_agg_bond` alone (see known issues) | `make mutants` |
| Setup slack at 480 MHz, slow corner, before placement | no negative slack | +136.9 ps (+490.0 ps after gate sizing), 188,709 cells, 128 macros | `make synth` |
| Routed units, worst setup and hold slack at WC and BC | no negative slack, no router violation, every unit | With the port budgets measured from the reference flop and the shipped flow, every unit closes with 0 router violations (worst setup slack at WC, worst hold slack at BC, hold buffers, clock skew at BC). All ten units of `tgr_top` on this tree: `tgr_ingress` (+260.0 ps, +16.0 ps, 591, 26.8 ps), `tgr_alloc` (+58.2 ps, +1.5 ps, 2,276, 117.5 ps), `tgr_bucket` (+112.6 ps, +11.0 ps, 1,125, 97.6 ps), `tgr_trig` (+343.4 ps, +16.1 ps, 68, 22.2 ps), `tgr_walk` (+501.0 ps, +13.6 ps, 491, 27.8 ps), `tgr_csr` (+461.9 ps, +15.5 ps, 70, 14.5 ps), `tgr_evb` (+546.7 ps, +15.7 ps, 170, 17.6 ps), `tgr_enc` (+736.7 ps, +19.5 ps, 140, 15.8 ps), `tgr_expire` (+632.9 ps, +17.8 ps, 195, 28.1 ps) and `tgr_lane` (+499.5 ps, +18.3 ps, 77, 10.2 ps) | `make pnr PNR_UNITS=...`, `make -C syn pnr-sta` |
| Synthesized netlist of `tgr_top` in a top-level test | passes | `smoke` passed on the netlist of this tree, on seeds 1, 2 and 3 (4,202, 4,197 and 4,216 checks, build 934 s with two jobs), and control outputs are known for 200 cycles after reset from X | `make -C syn gl-test SEED="1 2 3"`, `make -C syn gl` |
| Chains between the units of `tgr_top` and `tgr_quad` | every chain checked and fits | All 147 chains checked on this tree, and all fit. The tightest of `tgr_top` (the stream items of `tgr_ingress` through `tgr_alloc` to the read grant of `tgr_walk`) by +87.8 ps, the tightest of `tgr_quad` (the raw level of an input stage through `tgr_agg_src` to the independent valid of `tgr_agg_bond`) by +139.2 ps | `make -C syn boundary` |
| Mixed random test, 20,000 crossings a seed | every seed passes | seeds 1 to 100 pass on this tree, with about 2 % of the records offered with an empty hitmap, and seeds 401 to 500 passed on release 1.0 | `make regress SEEDS=100`, `make regress FIRST_SEED=401 SEEDS=100` |

The list-path proofs of `make formal` are bounded at depths 12 to 17 steps,
including the induction invariants at 12. `make formal-deep` reaches the
first reuse of an entry, two prefetch reads in flight, a follow of the
response register, a squash behind an uncorrectable pointer and a granted
request of the prefetch request flop by step 13, and proves conservation to
step 14. On the trigger path,
the order of decisions is proved by induction, unbounded. The order of
headers is proved to 28 cycles in `make formal` and to 32 cycles in
`make formal-deep`. The 16-cycle trailer bound, which needs room in the walk
message queue, is proved to 44 cycles in `make formal-deep` only, because a
shorter proof cannot reach it and at 44 cycles it takes more than a third of
its time-out. In `make formal` both trailer bounds are checked by the
simulation twins. The 80-cycle trailer bound with a full queue is checked in
simulation only. Frames through the source FIFOs (four blocks deep), the
merge and the bond are proved never interleaved and in order, to 12 steps
on the merged stream and to 22 on the lanes, where a frame ends in its
second round, in `make formal`. The input stage of `tgr_agg` is proved by
`abc pdr` for every depth to pass each block it takes exactly once and in
order, to drop only raw blocks and only in an instance reset, and to drive
its ready from registers. The two Murphi models of
`make model` explore about 2.5 million and 1.3 million states. The details
are in [doc/formal.rst](doc/formal.rst) and [doc/model_check.rst](doc/model_check.rst).
The synthesis figures are taken before placement, without wire loads, and
[doc/implementation.rst](doc/implementation.rst) says what they leave out.

## Bonded shared lanes

```
 4 x tgr_top --(blocks, raw level)--> tgr_agg_in x4 --> tgr_agg_src x4 --> tgr_agg_merge --> tgr_agg_bond --> 4 lanes
      ^  i_lane_raw                          ^                                   ^
      +------------- tgr_agg_mode <-- tgr_agg_csr (MODE, AM_PERIOD, counters) <-- APB
```

`tgr_quad` holds four instances and `tgr_agg`, one APB port (the address bits
above the instance's 12 select the instance or `tgr_agg`) and one fast
command port fanned out to all four. Every block of an instance enters
`tgr_agg` through an input stage of two registers, whose ready comes from a
flop, so that no chip reset or lane ready runs through `tgr_agg` in one
cycle. In independent mode lane k carries instance k unchanged, two cycles
behind it. In bonded mode the instances send raw frames, and
`tgr_agg` queues them in four source FIFOs of 32 blocks, merges whole frames
round robin without interleaving, stripes them over one, two or four lanes
in rounds with alignment markers, and scrambles each lane with a scrambler
that always holds that lane's own history, so mode changes need no
resynchronization. The bonded stream and the register map of `tgr_agg` are
specified in [doc/interface.rst](doc/interface.rst) and its units in
[doc/microarchitecture.rst](doc/microarchitecture.rst).

This part is in release 1.1. The RTL of every unit, the specification, the
unit benches of `tgr_agg` and the top-level tests of `tgr_quad` are in
`make test`, `make lint` and `make elab`, its mutant rows are in `make
mutants`, and the frame-order proofs of the merge and the bond are in `make
formal`. `tgr_agg` synthesizes to 65,493 cells, past the 40,000 at which the
flow runs a block whole, so `make pnr` lays it out unit by unit: one
`tgr_agg_in` and one `tgr_agg_src`, each of which stands for all four, then
`tgr_agg_merge`, `tgr_agg_bond`, `tgr_agg_mode` and `tgr_agg_csr`. All six
close, `tgr_agg_bond` laid out again on this tree with the repaired Enter
condition (+341.3 ps setup at WC against +503.9 ps before). The 55 chains
between them and between `tgr_top` and `tgr_agg` are in
`make -C syn boundary`, and all fit, the tightest (the raw level of an
input stage through `tgr_agg_src` to the independent valid of
`tgr_agg_bond`) by +139.2 ps.
`tgr_quad` is synthesized as a whole.

The whole netlist of `tgr_quad` leaves reset from X with every control
output known (`make -C syn gl-quad`). The chip test on a netlist runs on the
netlist of `tgr_agg` with the four instances as RTL (`make -C syn
gl-quad-test`). A test of the whole netlist was not run, for two reasons.
Its Verilator build (`make -C syn gl-quad-test GL_QUAD_TOP=tgr_quad`) was
still converting the netlist after 24 minutes at 7.8 GB, and the testbench reads each instance's lane through a probe bound
into `tgr_top`, which a flat netlist does not have. The instance netlist
runs through the `tgr_top` bench on its own (`make -C syn gl-test`).

The load points rest on the cost of the event format: about 0.69 data blocks
per hit and two control blocks per event and window of four crossings,
against 40 block slots per lane and trigger at one trigger per 20 crossings.
The four instances then bring about 30 blocks per trigger at N = 1 and 2
hits per crossing (75 % of one lane), 74 at N = 2 and 6 hits (93 % of two
lanes) and 140 at N = 4 and 12 hits (88 % of four lanes).

| Figure | Requirement | Result | Measured by |
|---|---|---|---|
| Triggers skipped or lost and records lost, LATENCY 500, WINDOW 4, one trigger per 20 crossings, monitor frames off, 20,000 crossings: N = 1 at 2 hits per crossing per quadrant, N = 2 at 6, N = 4 at 12 | none, on each of three seeds | none at every load point on every seed | `make test` (`quad_load_n1`, `quad_load_n2`, `quad_load_n4` and their `_seed2` and `_seed3` runs) |
| The same at N = 1 and 3 hits per crossing per quadrant, beyond the lane (about 41 blocks per trigger for 40 slots) | none, on each of three seeds | none on seed 105, and 9 to 10 and 30 to 33 triggers skipped per instance on seeds 106 and 107 (see known issues) | `make test` (`quad_load_n1_hits3` and its `_seed2` and `_seed3` runs) |
| Bonded block slots carrying frame blocks while a ready frame waits, markers excepted | at least 95 % | 99.91 % to 99.94 % at N = 1, 99.75 % to 99.87 % at N = 2, 98.88 % to 98.95 % at N = 4 on the load runs, and 100.0 % on the unit bench | `make test` (`quad_load_*`, `agg_efficiency`) |
| Header latency on an idle chip, bonded | first header of a trigger within 120 cycles, each later one within 120 cycles plus the slots of the frames ahead | first header at most 63 cycles at N = 1, 2 and 4, every later header at least 45 cycles inside its bound | `make test` (`quad_latency`) |
| Header latency of an idle instance in raw mode, at `tgr_top` | within 120 cycles | 54 cycles worst | `make test` (`quad_raw_latency`) |
| Frames per source with every source always ready | a quarter, within one | 200, 200, 200 and 200 of 800 at N = 4 and at N = 1 | `make test` (`agg_fairness`) |
| Random test of `tgr_quad` (`quad_mixed`, 20,000 crossings a seed) | every seed passes | seeds 1 to 100 pass on this tree, with about 2 % of the records offered with an empty hitmap. With them off, seed 31 fails (see known issues) | `make regress-quad SEEDS=100` |
| Independent mode against four instances run alone | bit-exact | about 5,400 to 5,600 blocks per lane equal | `make test` (`quad_independent`) |
| Synthesis of `tgr_quad` before placement, slow corner | no negative slack | +136.9 ps (+390.2 ps after gate sizing), 821,210 cells, 512 macros, TMR check passed, 1,705 s in all (1,426 s in Yosys) | `make synth SYNTH_TOP=tgr_quad` |
| Synthesis of `tgr_agg` before placement, slow corner | no negative slack | 65,493 cells with the input stages (`make -C syn unit-synth UNITS=tgr_agg`). The timing was measured before the input stages were added: 62,697 cells, +1,277.4 ps register to register, +578.6 ps or more on the ports | `make -C syn unit-synth UNITS=tgr_agg`, `make -C syn unit-ports unit-timing PORT_UNITS=tgr_agg` |
| Synthesized netlist of `tgr_quad` in a chip test | passes | On this tree, `quad_mode_changes`, which walks every pair of modes including N = 4, passed on the netlist of `tgr_agg` (65,493 cells) with the four instances as RTL, on seeds 116, 1, 2 and 3 (247,688, 243,184, 224,293 and 251,811 checks, build 397 s with two jobs), and `quad_bonded_n4` on seed 104 (288,797 checks, build 433 s) | `make -C syn unit-synth UNITS=tgr_agg`, `make -C syn gl-quad-test SEED="116 1 2 3"`, `make -C syn gl-quad-test TEST=quad_bonded_n4 SEED=104` |
| Whole netlist of `tgr_quad` started from X | every control output known after reset | On this tree, `o_cg_ready`, `o_pready`, `o_pslverr` and `o_lane_valid` known for 200 cycles after reset, 821,210 cells (compile 117 s, 208 s in all, 8.2 GB maximum resident size under GNU `time -v`) | `make -C syn gl-quad` |

## Fine time and time gate

Release 2.0 adds a per-hit fine time for 4D tracking. The record on every
column-group port of `tgr_top` and `tgr_quad` is 70 bits wide: `fine[7:0]`,
the arrival time in 1/256 of a crossing after the start of the crossing of
its stamp, sits in bits 69:62 above the 62 bits of release 1.0, so a matrix
without fine time ties those bits to zero. The stored entry is
`{addr, hitmap, tot, fine}` (61 of the 64 bits of a buffer word), because
the sublist of an entry already names its crossing.

Four registers control it: FINE_CTRL (SEND, GATE), GATE_START (0 to 1,023),
GATE_LENGTH (1 to 1,024, reset 1,024) and the counter GATED_HITS. The
settings become active on the BCR strobe, like LATENCY and WINDOW, and every
trigger carries the active settings of its strobe to its event, so a change
never splits an event. With SEND set, each hit code carries the fine time
after the region address. With GATE set, a hit of a served event is sent
only when its time `offset * 256 + fine` lies in
`GATE_START <= time < GATE_START + GATE_LENGTH`, the end taken in 11 bits.
Headers show the settings in `P[52]` and `P[53]`. With every setting at its
reset value the instance sends the events of release 1.0 bit for bit. The
specification is in [doc/interface.rst](doc/interface.rst) (Fine time and
time gate) and the design in
[doc/microarchitecture.rst](doc/microarchitecture.rst).

The fine time costs lane capacity: about 0.81 data blocks per hit instead
of 0.69. With the fine time and no gate, the specification states the limit
of one trigger per 24 crossings at 12 hits per crossing and WINDOW 4.

| Figure | Requirement | Result | Measured by |
|---|---|---|---|
| Records lost with the fine time sent and no gate, 200,000 crossings, LATENCY 500, WINDOW 4, one trigger per 40 crossings | none at 12 hits per crossing; under 0.1 % at 20, every loss counted; on each of three seeds | 0 of 2,401,192, 2,397,648 and 2,401,650 records at 12, and 0 of 3,999,304, 4,001,454 and 4,000,324 at 20, no event truncated, every fine time compared | `make test` (`hit_loss_12_fine`, `hit_loss_20_fine` and their `_seed2` and `_seed3` runs) |
| Lane efficiency with SEND and GATE set, GATE_START 256, GATE_LENGTH 512, 12 hits per crossing, LATENCY 500, WINDOW 4, one trigger per 20 crossings, monitor frames at MON_PERIOD 32 and READBACK writes, 50,000 crossings | at least 95 %, nothing skipped or lost, on each of three seeds | 97.55 %, 97.50 % and 97.53 % over 53,017, 53,106 and 51,112 blocks, no idle inside an event, none skipped or lost | `make test` (`lane_efficiency_gate` and its `_seed2` and `_seed3` runs) |
| The fine time sent with no gate at one trigger per 24 crossings, 12 hits per crossing, LATENCY 500, WINDOW 4, monitor frames off, 50,000 crossings | nothing skipped or lost, on each of three seeds | none skipped or lost on any seed (2,103, 2,060 and 2,159 events) | `make test` (`lane_load_fine_24` and its `_seed2` and `_seed3` runs) |
| Header latency on an idle instance with SEND and GATE set | within 120 cycles | 75 cycles worst at LATENCY 16 and 69 cycles at LATENCY 500, both at WINDOW 4 (57 cycles with the settings off) | `make test` (`latency_target_fine`, `latency_target_500_fine` and their extra seeds) |
| Bonded load points with SEND and GATE set, GATE_START 256, GATE_LENGTH 512 | nothing skipped or lost, on each of three seeds | none skipped or lost and no record lost at every point on every seed, with 99.97 % to 99.99 % of the bonded slots carrying frame blocks while a frame waits at N = 1, 99.46 % to 99.54 % at N = 2 and 97.00 % to 97.19 % at N = 4 | `make test` (`quad_load_n1_gate`, `quad_load_n2_gate`, `quad_load_n4_gate` and their extra seeds) |

## Known issues

| Issue | Reason |
|---|---|
| Some fine-time checks are partial | `fine_truncated_readable` takes the records that a cut list still leads to from the ungated event of the same crossing, because the specification does not say how the records of a crossing are spread over the groups. Each of those hits is still compared with the offered records. LEAKED is checked exactly. UNCORRECTABLE is held between 4 and 8, the range the specification gives for four broken words under two served events that cover their crossing, because whether the second walk had started a list before the first walk cut it does not show at the ports. It read 8 on seed 221 and on seeds 1 to 10 (`python3 dv/run_tests.py --seeds 10 fine_truncated_readable`). After a core reset only the header flags show the reloaded fine-time settings, because every trigger is skipped until the next BCR, which loads them again. |
| GATED_HITS is checked as a range where the specification gives one | The testbench applies the table of gated hits of events in flight. An event received after the last COUNTER_CLEAR or register-file reset whose strobe fell in that cycle or later is counted exactly, and an event received by that cycle counts none. An event struck before that cycle, one still in flight and one cut by a core reset may count none to all of its gated hits, as the specification states. The reference model does not know the readable part of a truncated list, nor which records were dropped while a double-bit error is live, so those events are also checked between none and all of the gated hits of their window. `fine_truncated` and `fine_truncated_readable` check hits sent plus hits gated against the readable part exactly. A readback frame of GATED_HITS is held to the upper end only, and the `tgr_quad` bench keeps its own GATED_HITS formula. |
| UNCORRECTABLE has no upper bound where a broken word is not placed | The specification bounds the reads of a broken link word by the served events that cover its crossing, but the `mixed` test flips words without knowing which list holds them, and the free-list reads have no bound of their own. There, UNCORRECTABLE is only held at or above the largest number of truncated events whose windows share no crossing. The directed tests that break one word per list of a known crossing (`link_error_data`, `counter_saturate`, `fine_truncated`, `fine_truncated_readable`) check the full range. |
| `tgr_top` and `tgr_quad` not laid out | Every unit closes alone, but neither `tgr_top` nor `tgr_quad` has been laid out, so the 50 ps balance of the reference flops that the unit constraints assume is not checked. |
| A walk chain steps every fourth cycle | The link response leaves `tgr_bucket` from flops two cycles after the read, so a chain can read its next link only in the fourth cycle after its last. A group reads one link a cycle while four or more of its chains are ready, and one every fourth cycle with a single chain (`make test`, `walk_rate`). With two or three ready chains it reads two or three links in four cycles. |
| Prefetch loses link reads to the walk | The prefetch and the walk share the link read port of a group in alternating priority. With walk link reads in every cycle, a group allocates from its free list one entry every second cycle, and 0.75 to 0.78 a cycle with walk reads in half the cycles (`python3 dv/run_tests.py --seeds 8 alloc`). Allocation of fresh entries does not use the port. |
| Through paths are held to the skew allowance twice | A path from an input straight to an output of one unit must take 50 ps under the unit constraints, although the chain it belongs to needs no minimum delay. This costs hold buffers and no function. |
| Formal proofs are bounded | Conservation is proved to 12 steps in `make formal` and to 14 in `make formal-deep`, and single allocation to 17. Only the deep run reaches two prefetch reads in flight, a follow of the response register and a squash behind an uncorrectable pointer, so the induction invariants at depth 12 see these states only in the simulation twins. The list-path harness injects the uncorrectable flag on the allocator's side only. The bucket's drop of a follow behind an uncorrectable word, and of a follow behind that follow, and its error counts are proved on `tgr_bucket` alone (`bucket_error` in `make formal`, 12 steps, flips of up to two bits at the link decoder input), so a bad word that meets the allocator's cut of the free list, and the walk's view of a bad link, are checked by no proof. `conservation_deep` takes about a third of its 30-minute time-out. With the induction invariants asserted, the k-induction step of conservation was not decided within 10 minutes, and `abc pdr` did not converge on either property. Single allocation fails its induction step because the harness cannot state that the free list is disjoint from every live sublist in the link RAM. |
| Trigger-path header order and trailer bound are bounded | `abc pdr` timed out after nine minutes on both, the induction step for header order did not finish, and the trailer invariants are not yet inductive. Header order is proved to 28 cycles in `make formal` and to 32 in `make formal-deep`, and the trailer bound to 44 cycles in `make formal-deep` only. |
| Merge and bond proofs are bounded | Frame order is proved to 12 steps through the source FIFOs and the merge and to 22 through the bond, and to 16 steps from the instances to the lanes in one model in `make formal-deep`. A frame over three rounds is reached only with one lane (28 steps, `make formal-deep`). `abc pdr` ran for 420 s on both parts without a result. `agg_bond_4` took 268 s of its 540 s time-out at a load average of 16 to 19. Source resets, protocol errors, mode changes after the first bond and periodic marker rounds are checked by no proof. |
| `make formal` has not been timed at a load average of 16 to 18 since the trigger-path change | In the last `.ci/run`, at a load average of about 5, the slowest tasks of `make formal` took 172 s of 540 s (`agg_bond_4`), 109 s of 540 s (`trig_header_order`) and 69 s of 480 s (`conservation`). At 16 to 18, before the trigger-path change and before the link response register, `conservation` took 326 s of its 480 s, so the list path is the part of the run closest to a time-out. A time-out counts as a failure. |
| Trailer bound with a full walk message queue is checked in simulation only | The 16-cycle bound holds only for events whose rows never waited for the walk message queue. With the queue full, the trigger-path twins of `make formal` measure up to 37 cycles from header to trailer. The bound derived for that case, 80 cycles, is asserted in the trailer task of `make formal-deep` too, but it cannot fail within the proof depth of 44 cycles, so only the twins check it. |
| Stamps older than four BCR epochs | When BCRs come closer together than the open window, a record whose stamp lies beyond the fourth most recent BCR is judged late and counted, and a trigger whose window reaches there is skipped. Nothing is misplaced. |
| Corrected link words are not rewritten | A word with one flipped bit is corrected on every read and counted again when it is read again. |
| The boundary check states the group numbering of the netlists | The port reports do not show how a netlist numbers the elements of an unpacked group array, so `syn/boundary.py` states the rule of the slang front end once (left-bound element in the top bits), as confirmed on a small module. If a new front end numbered the unpacked arrays the other way, the paired chains would be summed on the wrong groups without a warning. |
| The Murphi model checks the prefetch request flop by construction | The group pipeline model sets its request register from the state each cycle leaves, with the rule of the present state, so its new invariant cannot fail. The clipped lengths and late selects of the RTL are checked by the assertion `a_pf_valid_ahead` in simulation only. |
| A monitor slot can stretch when the lane leaves raw mode | The lane restarts its six-cycle slot counter when it leaves raw mode, so that the first idle is paced, and the monitor slot in progress can then last up to five cycles longer. |
| Survivors of a register-file reset in `tgr_quad` are checked against the figure of the mode the bench follows | The specification gives the service frames that survive `i_presetn` exactly at `tgr_top` in normal mode, and at most two on a raw lane. In `tgr_quad` it gives one upper figure per mode or step, because frames wait in `tgr_agg` out of sight of the ports: 3 in independent mode, 41 + N bonded, 37 in bonded PRBS mode, 38 in Enter, 41 + N in a Leave, Resize or PRBS on started at N, 41 in PRBS off, and 37 and 5 in the recoveries toward bonded and independent mode. Every `tgr_quad` test checks the figure of the mode that the bench follows from STATUS, MODE and the rounds on lane 0, and the order of the survivors. Three changes do not show at the ports, so the bench keeps the larger figure until a STATUS read shows no step running: 41 + N after PRBS on has ended, 5 after the recovery toward independent mode has ended (38 once MODE asks for bonding), and 45 during a core reset of `tgr_agg`. `quad_svc_reset` and `quad_svc_recovery` reach and require every figure except 5, with the lanes stalled and the queue full, on seeds 128 and 129 and on seeds 1 to 3. `quad_svc_recovery_indep` resets the register files nine times in the recovery toward independent mode, with the raw request set and cleared, the lanes stalled or free-running and readback and monitor frames queued, and reaches 5 in three of its cases, which it checks only as a limit. No test aims at a reset in the windows where the larger figure is kept. The figures of bonded PRBS mode and PRBS off were derived from the design and then reached by the tests. A standalone instance on a raw lane is held to the rule of `tgr_top` (`quad_svc_standalone`, standalone 0 only). The order of monitor frames among readback frames across the reset is not checked, because the specification does not say in which cycle a monitor frame is queued. |
| Few checks see a lane that is off offering a block | Apart from `quad_enter_stalled_lane`, which watches the lane valid ports through Enter with a stalled lane, only the assertions `a_off_lanes_silent` and `a_bond_lanes_empty` of `tgr_agg_bond` check that a lane that is off offers nothing and that no lane holds a block when bonded mode starts. With the round condition that waited only for the lanes of the round, as before `on_free` was added to `tgr_agg_bond`, `quad_mode_changes` (seed 116) reaches a Resize from N = 4 to 1 in which lane 1 still offers its last marker when the marker round of N = 1 is offered, and `agg_core_reset` (seed 6) a recovery toward N = 1 in which a lane that goes off still holds a block. Both tests pass when the assertion section of `tgr_agg_bond.sv` is removed, so the mutants `m64`, `m66` and `m67` are killed by these assertions alone. |
| A raw head leaving an input stage at an instance reset is aimed at only while the raw request is set | `agg_stage_raw_head` starts the core reset of an instance in the cycle in which the raw head of its input stage leaves toward its lane, in the recovery toward independent mode, three times for each head kind (header, data block, trailer, service block) on a free-running lane and three times on a stalled lane. Each head goes ahead of the notice and decodes, the raw block behind it never reaches the lane, and a cut event holds exactly the blocks up to the head. All 24 trials hit on seed 18 and on seeds 1 to 10 (`python3 dv/run_tests.py --seeds 10 --first-seed 1 agg_stage_raw_head`). Each of these resets falls while the raw request is still set, so the notice is never followed by a handover marker, and a second raw block is always behind the head, so a head alone in the stage is not aimed at. `quad_stage_reset_raw` resets each instance 1 to 12 cycles after the first block on its lane with free-running lanes only; 8 of its 48 trials hit the departure cycle. A scrambled block offered by an instance during its own core reset would be taken and kept, which a conforming instance never does. |
| The bonded receiver model orders frames by the cycle in which they were first offered | `tb_bond_rx` hands on frames in the order in which their last blocks were first offered, which a real receiver cannot see. A frame held on a stalled lane is therefore placed ahead of later frames sent on other lanes in the meantime, so the order check of a `tgr_quad` test cannot catch a frame that a stalled lane sends late. `quad_enter_stalled_lane` checks that case with the lane valid ports and STATUS instead. The lane check for lanes that are off (`tb_quad_lane.sv`) lets a lane keep offering a block that it held from before it went off. |
| The `tgr_quad` scoreboard compares monitor frames from before a register-file reset with the zeroed tally | `quad_mixed` offers empty hitmaps, and it passes seeds 1 to 100 on this tree. With them off (`+empty_hitmaps=0`, the stimulus of release 2.0) it fails on seed 31. There lane 0, the only lane at N = 1, is held for about 170 crossings, so triggers queue, skip and are lost as specified. A register-file reset then starts a Leave, and the monitor frames queued before it, which carry the old TRIG_LOST and SKIPPED counts, still drain during the Leave as the specification allows. The scoreboard exempts only five such frames after a reset and compares the rest with the zeroed tally, so it reports 95 lost and 314 skipped triggers where it allows none, and later that the counts went down. A scoreboard change that exempts every frame from before the reset was tried on this seed, but it was not run on the other tests that share the scoreboard and is not in this tree. |
| The READBACK answers of `tgr_quad` are checked loosely | Once monitoring of an instance has been turned on or off, the bench accepts a refused READBACK to that instance and to its standalone copy until the next register-file reset, where the `tgr_top` bench stops allowing it 192 blocks after monitoring is turned off. The standalone copies decode their service frames only in the raw-mode tests, so elsewhere their models never see a frame leave, and after four READBACK writes a copy's answer is not checked until the next register-file reset. `quad_mixed` checks the copies against their own models only, not against the chip instances. |
| Empty hitmaps and nested BCRs are checked in part | The unit bench of `tgr_enc` never offers an empty hitmap, because its table of code lengths has no entry for one, so the root code `00` is driven only by `hit_empty_hitmap`, `mixed` and `quad_mixed`. `meet_bcr_nested` sees the close age of the design through its events and through LATE_HITS and LOST_HITS at the end of each of its 14 walks, not strobe by strobe, because its probe records are judged by the model alone. It probes no strobe between its two BCRs, and none of its walks puts the second BCR after the old schedule has ended. |
| N = 1 at 3 hits per crossing is beyond one lane | At 3 hits per crossing per quadrant on one bonded lane, LATENCY 500, WINDOW 4 and one trigger per 20 crossings, the four instances bring about 41 blocks per trigger for the lane's 40 slots, so trigger bursts fill the 32-entry trigger queues. `quad_load_n1_hits3_seed2` and `quad_load_n1_hits3_seed3` skip 9 to 10 and 30 to 33 triggers per instance and are listed as known misses. Skipped triggers still give headers in order. The N = 1 load point of the targets is 2 hits per crossing, and it passes on three seeds. |
