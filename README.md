# Tangara-ROC

Tangara-ROC is the hit buffering and trigger matching core of a hybrid pixel
readout chip. One instance serves a 128 x 384-pixel quadrant. It stores up to
16,384 region hits through a trigger latency of up to 500 crossings, matches
up to 32 triggers in flight with windows of one to four crossings, and sends
every triggered window as one event on a 64b/66b lane. The chip carries four
identical instances.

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
  prefetch pool and fresh pointer. Whole lists are returned with one link
  write.
- A 512-crossing directory of per-group sublists, with forwarding of
  back-to-back appends and a SECDED-protected link RAM.
- A 128-row held ring with reference counts for overlapping windows.
- Up to four event walks in flight, one entry a cycle per group, with per-walk
  credits.
- Events in trigger order, skipped-event headers, lost-trigger counts.
- Binary-tree hitmap code, ToT of hit pixels only, barrel packer.
- IEEE 802.3 64b/66b framing with the x^58 + x^39 + 1 scrambler, idles,
  register readback and monitoring frames, and a PRBS-31 test mode.
- APB4 register file with triplicated, voted and scrubbed configuration.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
the internals in [doc/microarchitecture.rst](doc/microarchitecture.rst).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, `tgr_top.f` (simulation build) and `tgr_top_asap7.f` (ASAP7 macro build) |
| `rtl/prim/` | RAM wrappers, FIFO, skid buffer, arbiter, TMR register, SECDED |
| `dv/` | testbenches, reference model, test list, Murphi models, mutants |
| `doc/` | specification, microarchitecture, design review, test plan |
| `syn/` | macro simulation models and synthesis setup |
| `sw/` | C register header |

## Running

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make test` and `make elab`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make test` | unit and top-level tests from `dv/tests.list` |
| `make model` | the two Murphi models of the list protocol (needs the Debian package rumur) |
| `make mutants` | planted one-line faults against their tests |

Verilator 5.052, slang, and Yosys with `read_slang` must be on `PATH`.

## Measured results

Results are filled in from the runs named with each figure.

## Known issues

See the end of this file once the first full run is recorded.
