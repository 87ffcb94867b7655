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
``make pnr``                takes every unit through the flow to a routed
                            block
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
unit. A unit fails when a setup or hold slack in its metrics is negative, or
when the router leaves a violation. The units listed in ``SMALL_UNITS`` are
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

Not run
~~~~~~~

``make pnr`` has not been run, so no unit has been placed, clock-tree
synthesized or routed. There is no figure for routing, router violations,
hold slack or the fast corner (BC), and the requirement that every unit
closes at both corners is unmet until it runs. The synthesized netlist has
not been run through a top-level test. The gate-level check covers reset
only.
