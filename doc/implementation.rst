Implementation
==============

``tgr_top`` is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 platform, in the macro build (``rtl/tgr_top_asap7.f``, which defines
``TGR_ASAP7``). One clock, ``i_clk``, runs at 480 MHz. You need the flow
installed with ``FLOW_HOME`` pointing at its ``flow`` folder, and ``yosys``,
``openroad`` and ``iverilog`` on ``PATH``. Every target stops with a message
when the flow or one of these tools is missing.

Running the flow
----------------

All settings are in ``syn/config.mk``, which serves the whole design and every
unit. The top Makefile passes ``make synth`` and ``make pnr`` to
``syn/Makefile``. Outputs go to ``build/syn/<design>`` (``results``,
``reports``, ``logs`` and ``objects``), so you can delete that folder at any
time. Flow runs use four threads unless you set ``NUM_CORES``.

==========================  ==================================================
Target                      What it does
==========================  ==================================================
``make synth``              synthesizes the full-size ``tgr_top``, times the
                            netlist at the slow corner and checks the voted
                            registers
``make -C syn gl``          simulates the synthesized netlist from unknown
                            state
``make -C syn gl-test``     runs the top-level smoke test on the synthesized
                            netlist
``make pnr``                takes every unit through the flow to a routed
                            block, or the units in ``PNR_UNITS``
``make -C syn pnr-sta``     times the routed units at each corner
``make -C syn unit-synth``  synthesizes every unit alone and lists its cells
                            and macros
``make -C syn floorplan``   runs floorplan only, on ``tgr_lane`` unless you
                            set ``FLOOR_UNIT``
==========================  ==================================================

``make synth`` writes the flow's own cell statistics to
``reports/synth_stat.txt``. It then loads the netlist into OpenROAD at both
corners and writes the area, the worst setup slack, the total negative slack,
the ten worst endpoints of every path group and the three worst paths in full
to ``reports/synth_timing.rpt``. The same figures follow once more after gate
sizing. The timing is taken before placement, so nets have no wire load and
no buffers other than those synthesis inserted.

``make pnr`` runs the units one after another with ``DESIGN_NAME`` set to the
unit. Set ``PNR_UNITS`` to a list of units to run only those. A unit fails
when a setup or hold slack in its metrics is negative, or when the router
leaves a violation after its last iteration. The flow merges the two corners
in its metrics, so ``make pnr`` then calls ``pnr-sta`` on the unit. This
loads the routed block with its extracted parasitics, writes the worst setup
and hold slack of each corner and the worst path of each check to
``reports/6_corners.rpt``, and fails on a negative slack. The units listed in ``SMALL_UNITS`` are
built at the reduced size (``TGR_SIZE=small``, which defines ``TGR_SMALL``).
This takes the buffer, the directory ring and the held ring down to the formal
sizes, so every array is built from flops and the unit stays under 40,000
cells. You can set ``TGR_SIZE=small`` on any run.

Synthesis settings
------------------

===============================  =============================================
Setting                          Reason
===============================  =============================================
``SYNTH_HDL_FRONTEND = slang``   slang elaborates the full SystemVerilog of
                                 the RTL, as in ``make elab``.
``SYNTH_ARGS = -noabc``          The generic ABC pass is skipped, so adders
                                 keep the flow's parallel-prefix structure
                                 instead of becoming ripple chains.
``ADDER_MAP_FILE`` empty         The platform's full-adder map is not
                                 applied, for the same reason.
``CORNER = WC``                  Synthesis maps to the slow libraries.
``CORNERS = WC BC``              Timing is reported at the slow and fast
                                 corners.
``MACRO_PLACE_HALO = 2 2``       The register-file macros are 8.4 um wide,
                                 and the platform's default halo of 10 um
                                 around each would take more area than the
                                 macros themselves.
``GDS_ALLOW_EMPTY = fake.*``     The fake macros have no layout.
===============================  =============================================

The flow passes ``--keep-hierarchy`` to slang. Each copy of a voted register
is a ``tgr_tmr_copy`` instance marked ``keep_hierarchy``, so the three copies
stay separate modules through flattening and are never merged. ``make synth``
checks this in the netlist. Every ``tgr_tmr_reg`` must own three copy
modules, and each copy must hold one flop per bit.

Macro tiling
------------

The RAM wrappers use a macro when an array holds more than 4,096 bits and
flops otherwise. ``tgr_ram_1rw`` tiles ``fakeram_256x64`` (one port, no write
mask). ``tgr_ram_1r1w`` tiles ``fakeregfile_128x64`` (one read and one write
port with a bit mask) and packs narrow words side by side in one macro row,
with the write mask selecting the slot. Both wrappers register the tile of
the last read and select its held output.

==========  ================  ===========================  ======  ======
Array       Wrapper           Tiling per group             Groups  Macros
==========  ================  ===========================  ======  ======
Hit buffer  ``tgr_ram_1rw``   4 banks of 4 x 256 rows      4       64
Link RAM    ``tgr_ram_1r1w``  4,096 x 18, three links a    4       44
                              row, 11 macros
Directory   ``tgr_ram_1r1w``  512 x 37, 4 macros           4       16
Held ring   ``tgr_ram_1r1w``  128 x 38, 1 macro            4       4
==========  ================  ===========================  ======  ======

The macro count of the synthesized netlist is in the results below.
``syn/models`` holds simulation models of both macros for the gate-level
check and for lint of the macro build.

Constraints
-----------

``syn/constraint.sdc`` is shared by the top and every unit.

=====================  ===================  ==================================
Constraint             Value                Reason
=====================  ===================  ==================================
Clock ``i_clk``        2,083 ps (480 MHz)   the specification's clock
Input delay, max       625 ps (30 %)        the driving logic outside the
                                            block uses the first 30 % of the
                                            cycle
Input delay, min       104 ps (5 %)         the driving flop holds for at
                                            least 5 % of the cycle
Output delay, max      625 ps (30 %)        the receiving logic needs 30 % of
                                            the cycle
Output delay, min      104 ps (5 %)         the receiving flop's hold
=====================  ===================  ==================================

The input delays apply to every input except the clock, the resets
included. ``i_rst_n`` and ``i_presetn`` are synchronous, so they are timed as
data. There are no false paths, multicycle paths or other exceptions.

Results
-------

Results are taken at the slow corner (WC) from the RTL as committed with
this document.

Synthesis of ``tgr_top``
~~~~~~~~~~~~~~~~~~~~~~~~

===================================  =======================  ==================
Figure                               Value                    Measured by
===================================  =======================  ==================
Cells                                168,687                  ``make synth``
Macros                               64 fakeram_256x64,       ``make synth``
                                     64 fakeregfile_128x64
Area, macros included                85,111 um2               ``make synth``
Worst setup slack                    +137 ps                  ``make synth``
Total negative slack                 0 ps                     ``make synth``
Worst setup slack after sizing       +174 ps                  ``make synth``
Voted registers                      8, each with 3 copies    ``make synth``
                                     of one flop per bit
Control outputs after reset          known for 200 cycles     ``make -C syn gl``
Smoke test on the netlist            3,729 checks passed,     ``make -C syn
                                     0 failed                 gl-test``
===================================  =======================  ==================

The figures are taken before placement, so nets carry no wire load and no
buffers other than those synthesis inserted. ``repair_design`` on the unplaced
netlist resizes gates but cannot insert buffers. Neither figure is the
timing of the laid-out block, and hold timing is not checked before the
clock tree exists.

The worst paths start at the operation register of a ``tgr_bucket_group``
update stage and end at its slot-valid flops, through the directory
forwarding compare. An earlier synthesis failed by 288 ps after sizing on
the link write (update stage, write mux, SECDED encoder and a fanout of 33 to
34 macro pins on every code bit) and by 166 ps on the APB read path from
``i_paddr`` to ``o_prdata``. Both were fixed in the RTL: the link write is
registered before the RAM with a forwarding path for a read of the same
word, and the APB read value and error are registered in the setup phase.

Units
~~~~~

Every unit synthesizes below 40,000 cells at full size, so ``make pnr`` builds
them all at full size.

The cell counts below were measured by ``make -C syn unit-synth``.

============  =======  ======
Unit          Cells    Macros
============  =======  ======
tgr_ingress   22,049   0
tgr_alloc     15,370   64
tgr_bucket    24,900   60
tgr_expire    18,158   4
tgr_trig      27,258   0
tgr_walk      32,791   0
tgr_evb       23,156   0
tgr_enc       5,981    0
tgr_lane      1,401    0
tgr_csr       5,158    0
============  =======  ======

``make -C syn floorplan`` took ``tgr_lane`` through floorplan: a core of
517 um2, a worst setup slack of +638 ps and a worst hold slack of +49 ps at
that stage, with an ideal clock.

Layout of units
~~~~~~~~~~~~~~~

``tgr_lane``, ``tgr_csr`` and ``tgr_enc`` were taken to a routed block at
full size with ``make pnr PNR_UNITS=<unit> NUM_CORES=2``, one unit per call,
and ``tgr_expire`` with ``NUM_CORES=4``. All four passed. ``tgr_expire``
holds the four held-ring macros, whose area is not in its cell area. Cells are the placed standard cells, tap cells and
buffers included and fill cells excluded. Cell area is the area of these
cells, which take 41 to 44 % of the core area. Slack is taken after
detailed routing with the extracted parasitics and a propagated clock.

=========================  ===========  ===========  ===========  ===========
Figure                     tgr_lane     tgr_csr      tgr_enc      tgr_expire
=========================  ===========  ===========  ===========  ===========
Cells                      1,676        5,578        6,203        20,805
Cell area                  225 um2      724 um2      812 um2      2,725 um2
Core area                  517 um2      1,763 um2    1,968 um2    9,012 um2
Routed nets                1,625        5,248        5,884        20,011
Router violations          0            0            0            0
Worst setup slack, WC      +520.2 ps    +473.5 ps    +752.1 ps    +623.2 ps
Worst hold slack, WC       +16.2 ps     +13.0 ps     +20.7 ps     +56.7 ps
Worst setup slack, BC      +696.5 ps    +662.4 ps    +1,100.9 ps  +765.0 ps
Worst hold slack, BC       +50.1 ps     +49.9 ps     +47.7 ps     +28.7 ps
=========================  ===========  ===========  ===========  ===========

Router violations are the count left by the detailed router after its last
iteration. The slack figures were measured by ``make -C syn pnr-sta``, which
``make pnr`` calls on each unit, and the other figures by ``make pnr``.

The worst setup paths of ``tgr_lane`` and ``tgr_csr`` run straight from an
input to an output through gates only, from ``i_rst_n`` to ``o_svc_ready``
and from ``i_presetn`` to ``o_prdata``, and meet the 30 % port budgets on
both sides. The worst setup path of ``tgr_enc`` runs from a flop to
``o_word``. Every worst hold path at the slow corner starts at an input port
and ends at a flop.

Gate-level check
~~~~~~~~~~~~~~~~

``make -C syn gl`` runs ``syn/gl_check.sh``. It compiles the synthesized
netlist in Icarus with the platform's RVT cell models, ``empty.v`` and the
macro models from ``syn/models``. Every input is held at a known value and
no flop is initialized, so the netlist starts from X. Both resets are held
for 16 cycles, and after release ``o_cg_ready``, ``o_lane_valid``,
``o_pready`` and ``o_pslverr`` must be known on each of the next 200 cycles.
Icarus prints a "sorry" note for the edge-sensitive ``ifnone`` paths of the
flop models. Their specify blocks are ignored, because the check is
functional.

Gate-level test
~~~~~~~~~~~~~~~

``make -C syn gl-test`` runs ``syn/gl_test.sh``, which puts the synthesized
netlist under the top-level testbench and runs the smoke test. Yosys writes
Verilog models of the ASAP7 RVT cells from the functions in their liberty
files. Verilator then builds ``tb_top`` with the netlist, these cell models,
the macro models from ``syn/models`` and the flags of the RTL tests
(``--x-initial unique --x-assign unique``). The testbench instantiates
``dv/gl/tgr_top.sv`` in place of the RTL. This wrapper packs the record array
into the flat ``i_cg_record`` port of the netlist, with port 0 in the top
bits. The simulation has two states and no delays, and every flop and macro
row starts from the random value that ``+verilator+rand+reset+2`` gives it.
You can choose another test with ``TEST`` and another seed with ``SEED``.
The build takes about 25 minutes with three jobs, most of it in Verilator,
and the smoke test itself runs in under two seconds.

The smoke test passed on the netlist with seed 1 (3,729 checks, 30 events
served and one skipped, 366 hits). The same build also passed with seeds 2,
3 and 4. The single_error, flist_error, flist_phantom, scrub and link_error
tests cannot run on the netlist, because they write into the link RAM array or
into copy 0 of LATENCY, and neither exists as a variable in the netlist. The
script points ``TGR_LINK_WORD`` and ``TGR_LATENCY_COPY0`` at placeholders, and
these tests fail on their placeholder check.

Not run
~~~~~~~

``make pnr`` has been run on ``tgr_lane``, ``tgr_csr``, ``tgr_enc`` and
``tgr_expire`` only. ``tgr_ingress`` was started but had not finished
detailed routing when these results were recorded. ``tgr_alloc``,
``tgr_bucket``, ``tgr_trig``, ``tgr_walk`` and ``tgr_evb`` have not been
placed, clock-tree synthesized or routed, and ``tgr_top`` has not been laid out as a whole.
There is no figure for routing, router violations, hold slack or the fast
corner (BC) of these units, and the requirement that every unit closes at
both corners is unmet until they run. Only the smoke test has
been run on the synthesized netlist, without delays and before placement.
