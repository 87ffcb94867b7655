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

The settings are in ``syn/config.mk``, which serves ``tgr_top`` and every
unit of it. The units of ``tgr_agg`` read ``syn/config_agg.mk`` and the
synthesis of ``tgr_quad`` reads ``syn/config_quad.mk``. Both include
``syn/config.mk`` and replace only the list of sources. The top Makefile
passes ``make synth`` and ``make pnr`` to ``syn/Makefile``. Outputs go to
``build/syn/<design>`` (``results``, ``reports``, ``logs`` and
``objects``), so you can delete that folder at any time. Flow runs use four threads unless you set ``NUM_CORES``.

============================  ==================================================
Target                        What it does
============================  ==================================================
``make synth``                synthesizes the full-size ``tgr_top``, or
                              ``tgr_quad`` with ``SYNTH_TOP=tgr_quad``, times
                              the netlist at the slow corner and checks the
                              voted registers
``make -C syn gl``            simulates the synthesized netlist from unknown
                              state
``make -C syn gl-test``       runs the top-level smoke test on the synthesized
                              netlist
``make -C syn gl-quad``       simulates the whole netlist of ``tgr_quad`` from
                              unknown state
``make -C syn gl-agg``        simulates the netlist of ``tgr_agg`` from unknown
                              state
``make -C syn gl-quad-test``  runs a test of the ``tgr_quad`` testbench on the
                              netlist of ``tgr_agg``
``make pnr``                  takes every unit through the flow to a routed
                              block, or the units in ``PNR_UNITS``
``make -C syn pnr-sta``       times the routed units at each corner and
                              writes their port reports
``make -C syn unit-synth``    synthesizes every unit alone and lists its cells
                              and macros
``make -C syn unit-ports``    synthesizes the units in ``PORT_UNITS`` alone and
                              writes their port reports before placement
``make -C syn boundary``      checks the connections between units against
                              the port reports
``make -C syn floorplan``     runs floorplan only, on ``tgr_lane`` unless you
                              set ``FLOOR_UNIT``
============================  ==================================================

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
``reports/6_corners.rpt``, and fails on a negative slack. The same run writes
the port report ``reports/6_ports.rpt``, which is described under
unit-boundary timing below. The units listed in ``SMALL_UNITS`` are
built at the reduced size (``TGR_SIZE=small``, which defines ``TGR_SMALL``).
This takes the buffer, the directory ring and the held ring down to the formal
sizes, so every array is built from flops and the unit stays under 40,000
cells. You can set ``TGR_SIZE=small`` on any run.

The detailed router needs about 12 GB for ``tgr_bucket`` and more than
14 GB for ``tgr_alloc``. On a machine with 24 GB, run the detailed routing
of two large units one after the other, or the kernel stops one of them.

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
``MACRO_PLACE_HALO = 5 5``       Macros are kept 5 um apart, so the channels
                                 between them are about 10 um wide and hold
                                 rows. With 2 um, the 64 hit-buffer macros of
                                 ``tgr_alloc`` covered the core with channels
                                 of about 4.5 um and no rows, and detailed
                                 placement could not move 139 buffers that
                                 placement repair had put over the macro field.
``MACRO_PLACE_HALO = 4 4`` for   With 5 um around each of its 60 register-file
``tgr_bucket``                   macros, the standard cells of ``tgr_bucket``
                                 did not fit the room that the macro placer
                                 leaves at the placement density (MPL-0065).
                                 4 um fits.
``MACRO_ROWS_HALO_X/Y = 3``      No row starts within 3 um of a macro. With
                                 the platform's 2 um, a single row was left in
                                 each narrow channel, global placement filled
                                 it and detailed placement of ``tgr_bucket``
                                 failed on 112 cells.
``DETAIL_PLACEMENT_ARGS``        Detailed placement searches up to 60 um for
                                 a free site instead of 27 um. The range only
                                 matters for a cell that finds no site within
                                 27 um, which happened only over the macro
                                 field of ``tgr_alloc``.
``CTS_BUF_DISTANCE = 30``        The clock tree is buffered every 30 um.
                                 With the default spacing, the clock reached
                                 the register-file macros of ``tgr_bucket``
                                 150 to 234 ps after its flops, and hold
                                 repair stopped at the flow's buffer limit.
                                 At 30 um the worst hold slack after
                                 clock-tree synthesis and before repair
                                 was -36 ps at BC on 189 endpoints, against
                                 -150 ps on 1,270 endpoints by default. The
                                 macro options of the clock-tree command were
                                 tried and are not used (see Layout of units).
``HOLD_SLACK_MARGIN = 20``       Hold is repaired to +20 ps after clock-tree
                                 synthesis and after global routing, which
                                 use estimated wires. Nothing repairs hold
                                 after detailed routing, and repaired to 0 ps
                                 the routed wires left -3.3 ps in
                                 ``tgr_bucket`` and -1.4 ps in ``tgr_csr``.
                                 The pass criterion stays 0 ps.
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
Reference pin          clock pin of the     the top-level tree balances the
                       first flop of the    reference flops of all units
                       block
Input delay, max       625 ps (30 %) after  the driving logic outside the
                       the reference clock  block uses the first 30 % of the
                                            cycle
Input delay, min       0 ps after the       the driving flop in another unit
                       reference clock      is clocked with the reference
Output delay, max      625 ps (30 %)        the receiving logic needs 30 % of
                       before the next      the cycle
                       reference clock
Output delay, min      -50 ps, so the       the inter-unit skew allowance
                       output holds 50 ps
                       past the reference
                       clock
=====================  ===================  ==================================

The input delays apply to every input except the clock, the resets
included. ``i_rst_n`` and ``i_presetn`` are synchronous, so they are timed as
data. There are no false paths, multicycle paths or other exceptions.

Every port delay, setup and hold, is timed from the clock at one reference
flop of the unit and not from the ideal edge at the clock port. The
reference is the first flop that ``all_registers`` returns, never a macro,
whose clock pin comes later in the tree. ``make -C syn pnr-sta`` names it and
gives its clock latency at both corners. With a propagated clock, a budget
measured from the ideal edge charges every output, and credits every input,
with the whole insertion delay of the unit's own tree, up to 510 ps at the
link RAM macros of ``tgr_bucket`` and 899 ps at the flops of ``tgr_alloc``.
That would hold only for a top-level tree that delivers the clock to every
unit's clock port at the same instant, while the input hold constraint
needs a tree that balances the registers of all units. Measured from the
reference flop, each unit is charged or credited only the difference
between its launching or capturing register and its own reference.

Timing all four delays from one reference pin also leaves them on the
rising edge. OpenSTA keeps one reference pin for each clock edge of a port
delay, so the earlier constraint, which took only input hold from a flop,
had to give that delay on the falling edge, half a period back.

Requirement on the top-level tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit figures add up to the timing of ``tgr_top`` only if the top-level
clock tree delivers the clock to the reference flops of all ten units
within 50 ps of one another. This inter-unit skew allowance is used twice:

* On setup, ``make -C syn boundary`` subtracts 50 ps from the margin of
  every chain, once, because only the reference of the launching unit and
  that of the capturing unit enter a chain. A path through a unit from an
  input to an output is measured from one reference, which cancels.
* On hold, an input may change as early as 0 ps after the reference clock
  of its unit, and every output holds at least 50 ps past the reference
  clock of its own unit. A receiving reference up to 50 ps late is then
  covered by the driver, and the receiver's own input paths cover the hold
  time of its flops and the skew of its own tree, so each part of a
  connection's hold is counted once.

A path from an input straight to an output of one unit is held to both
figures, so it must take at least 50 ps. In the assembled top only the
driver at the start of such a chain and the load at its end can differ in
their reference clocks, by at most 50 ps, so the chain needs no minimum
delay of its own. The unit constraints are pessimistic by up to 50 ps on
these paths, and hold repair pays for it with buffers. Such a path leaves
hold repair with little or no margin, and routing can then take a few
picoseconds from it (see ``tgr_csr`` under Layout of units).

This requirement is checked only when ``tgr_top`` is laid out, which has not
been done.

Unit-boundary timing
--------------------

Every unit is laid out alone against the port budgets above, and the units
are joined in ``tgr_top`` with no logic of their own other than a few gates. The
budgets add up to the cycle only where one side of a connection is a flop. A
flop output is valid about 100 ps after the clock and a flop input needs
only its setup time, so the other side can use the rest of the cycle. Where
both sides have logic, each unit can meet its own 625 ps budget while the
sum of both sides exceeds 2,083 ps. A path that runs from an input to an
output of a unit without a flop joins the connections on either side into a
chain, and only the whole chain has to fit.

The connections below have logic on both sides or belong to such a chain.
``make -C syn boundary`` checks them from the port reports of the units.

Port reports
~~~~~~~~~~~~

``make -C syn pnr-sta``, which ``make pnr`` calls on every unit, writes
``reports/6_ports.rpt`` in the same OpenROAD run as ``6_corners.rpt``, from
the routed block with its extracted parasitics and a propagated clock.
``make -C syn unit-ports`` synthesizes the units in ``PORT_UNITS`` alone and
writes ``reports/1_ports.rpt`` from the netlist with the same Tcl, before
placement, without wire load and with an ideal clock. The slacks of both
reports are setup slacks at the slow corner (WC) against the port budgets of
``syn/constraint.sdc``, which are measured from the clock at the reference
flop of the unit. A slack of ``none`` means that no such path exists, and
the report ends with a line ``end``.

================================================  ================================
Line                                              Gives
================================================  ================================
``fingerprint <unit> <sha256>``                   the fingerprint of the unit's
                                                  sources (routed reports only)
``period <ps>``                                   the clock period of the report
``latency <corner> reference <pin> <ps>``         the clock latency of the
                                                  reference flop
``latency <corner> flops <min> <mean> <max>``     the clock latency over all
                                                  flops
``latency <corner> macros <min> <mean> <max>``    the clock latency over all
                                                  macro clock pins, or ``none``
                                                  in a unit without macros
``out <port> <slack>``                            the worst path from a flop or
                                                  macro to the output bit
``in <port> <slack>``                             the worst path from the input
                                                  bit to a flop or macro
``thru <in> <out> <slack>``                       the worst path from the input
                                                  bit to the output bit
================================================  ================================

The latency lines are given for WC and BC. A latency is the late arrival of
the rising clock edge at a clock pin, read from the arrival report of
OpenSTA for one corner at a time, because the pin properties give the worst
arrival over both corners. The early arrival, which hold checks use, is not
reported. Flops are the clock pins of the edge-triggered
registers other than macros, and macros are the clock pins of the cells
named ``fake*``. The reference pin is the one that the loaded constraints
name. The run stops when it is not the first flop clock pin of
``all_registers -edge_triggered -clock_pins``, the rule of
``syn/constraint.sdc``, and both targets stop when a report lacks a latency
line. Before clock-tree synthesis every latency is 0 ps, as
``make -C syn unit-ports PORT_UNITS=tgr_lane`` shows.

``make -C syn pnr-sta`` then puts two lines at the top of the routed port
report and copies it to ``syn/ports/<unit>.rpt``, which you commit with the
layout. The first line says that ``make -C syn pnr-sta`` generated the
file, and the second gives the fingerprint of the sources that the layout
was built from. Never edit these files or copy a report there yourself.

The sources of a unit are ``rtl/tgr_pkg.sv``, the unit's own file, every
file of ``rtl/tgr_top.f`` whose module the unit instantiates directly or
through its sub-modules, ``syn/config.mk`` and ``syn/constraint.sdc``. Every
file holds one module named like the file, and ``syn/boundary.py`` finds the
instances with a text scan that skips comments. The fingerprint is the
SHA-256 of the output of ``sha256sum`` on these files, run at the top of the
repository with the paths in byte order. ``python3 syn/boundary.py
--fingerprint <unit>`` prints it. ``make -C syn pnr-sta`` refuses to copy the report when
a source is newer than the unit's first synthesis result
(``results/1_1_yosys_canonicalize.rtlil``), because the layout was then
built from other files.

The check
~~~~~~~~~

``syn/boundary.py`` reads the chains from ``syn/boundary.tsv`` and the port
reports of every unit they name. It follows every path of a chain bit by
bit, from a bit of the driver's output, through the input-to-output bit
pairs of each unit on the way, to a bit of the load's input, and the worst
of these paths sets the margin of the chain. From the slacks it computes
the arrival at the driver's output (2,083 - 624.9 - slack), the delay
through each unit on the way (2,083 - 1,249.8 - slack) and the path from
the load's input to its flop (2,083 - 624.9 - slack), where 624.9 ps is the
30 % port budget. Each of these is measured from the clock at the reference
flop of its unit, and a path through a unit starts and ends at the same
reference. Only the reference flops of the driving and the loading unit can
differ, by up to the 50 ps that the top-level clock tree may leave between
the reference flops of two units. A chain passes when its worst path, 150 ps
of wire for every crossing between units, the allowance for gates outside
the units and 50 ps of skew, once per chain, add up to no more than
2,083 ps. Only setup is checked.

A chain can also start at a chip input, ``top.<port>`` of ``tgr_top`` or
``quad.<port>`` of ``tgr_quad``, which arrives at its own 625 ps budget. The
script fails such a chain when the RTL of that top declares no input of
that name.

At every crossing between units the script decides which bits meet:

* Two ports on one whole net of ``tgr_top`` are paired bit by bit, because
  each bit of the net joins exactly one bit of each port.
* Two ports on nets that ``tgr_top`` joins through one assignment per group
  in a generate loop (the views ``a_*`` and ``w_*``) are paired group by
  group, and bit by bit within a group. These join a packed group array of
  one unit to an unpacked one of another, for example ``o_spl_list`` of
  ``tgr_expire`` to ``i_spl_list`` of ``tgr_alloc``.
* Every other crossing, from a chip input or through gates or another net of
  ``tgr_top``, joins every bit to every bit, so the worst bit of one side
  meets the worst bit of the other. This includes every crossing in
  ``tgr_quad`` and ``tgr_agg``, whose nets the script does not read.

The netlist of a unit flattens an array port into one vector, and the
reports name the bits by their index in that vector. The slang front end
places the element of the left bound in the top bits, so group 0 of an
unpacked ``[NUM_GROUPS]`` port has the highest bits (``i_spl_list[147:111]``
of ``tgr_alloc``) and group 0 of a packed ``[NUM_GROUPS-1:0]`` port the
lowest (``o_spl_list[36:0]`` of ``tgr_expire``). The reports do not show
this numbering, so the script states the rule once and reads the form of
each range from the port declaration in the unit's RTL. The rule was
checked once, outside the make targets, by reading a small module with both
kinds of array port through Yosys with the slang front end of the flow.
That module and its command are not kept in the repository, so the check
cannot be repeated from the tree. The width of a group is the
number of bits in the report divided by ``NUM_GROUPS``. A chain with a
paired crossing fails when a report does not hold whole groups, when the
two sides differ in group width, or when a port and its net in ``tgr_top``
differ in their outer range. A view that is not a plain per-group
assignment is not recognized, and its crossing is then joined every bit to
every bit.

The printed line of a chain gives the parts of its worst path and names the
bits of that path, with the group where it crosses a view (for example
``group 3, worst bits o_spl_list[111] > i_spl_list[0]``). Before the bits
were paired, the check added the worst bit of one port to the worst bit of
the other. It then failed ``ingress.o_stream_item`` to
``alloc.i_stream_item`` by 131.1 ps, because it added the record bits that
leave ``tgr_ingress`` last to the close flag, and ``expire.o_spl_list`` to
``alloc.i_spl_list`` by 13.7 ps, because it added bits of different groups.

The script prints the reference latencies of every report it reads, one
line per chain with its margin and its parts, and a last line that says
whether the check passed. The check passes only when every chain of the
table is checked and passes. It fails on a missing or incomplete report, an
unparsed line, a port without a timed path and an open chain. At the routed
stage it also fails on a report without a fingerprint, a report of another
unit and a stale report, whose fingerprint differs from that of the
sources in the tree. The script names every stale unit, and every chain
through it fails as missing until you lay the unit out again with ``make pnr
PNR_UNITS=<unit>``.

==============================================  ==============================
Command                                         Reports read
==============================================  ==============================
``make -C syn boundary``                        ``syn/ports/<unit>.rpt``, so
                                                it runs in a fresh clone
                                                without a build folder
``make -C syn boundary BOUNDARY_STAGE=synth``   ``1_ports.rpt`` of ``make -C
                                                syn unit-ports`` in
                                                ``build/syn``, without the
                                                fingerprint check, which the
                                                script states
``BOUNDARY_ARGS="--report tgr_alloc=<path>"``   one unit's report from another
                                                file, checked like the default
                                                one
==============================================  ==============================

Every unit of ``tgr_top`` and ``tgr_agg`` has a committed report. A report
made from other sources than those in the tree is stale, and ``make -C syn
boundary`` then fails every chain through that unit (see Figures).

The 150 ps for each crossing covers the route between the port pins of two
units in the assembled top, with the buffers that the top-level flow inserts
on it. It is about 7 % of the cycle and holds only if the floorplan of
``tgr_top`` places connected ports of neighbouring units close to each
other.

The close handshake is joined in ``tgr_top`` by two AND gates
(``close_ready`` and ``close_take``), which are in no unit's report. The
chains through them carry an allowance of 25 ps a gate in the ``top`` column
of ``syn/boundary.tsv``. This is an allowance and not a measured figure. The
counter increments are summed in ``tgr_top`` by adders of up to five
operands, and ``tgr_csr`` takes the sums into a register before its
counters. The chains that end at ``tgr_csr.i_inc`` carry an allowance of
250 ps for the lost-hit sum and 500 ps for the five-operand leak sum. These
are allowances as well. The adders are timed only as part of the whole
design by ``make synth``, before placement. The gates of ``tgr_agg`` and
``tgr_quad`` carry 25 ps each in the same column (see Chains of
``tgr_quad``).

Connections
~~~~~~~~~~~

The list was taken from the RTL of ``tgr_top`` and every unit. Port names
are those of the units, and the unit prefix ``tgr_`` is left out. Logic is
given for the driver and then for the load. In the chain column, "alloc to
bucket, expire" means that the load passes the signal on through
``tgr_alloc`` to ``tgr_bucket`` and ``tgr_expire``, and "from walk" means
that the driver's output is also reached from an output of ``tgr_walk``
through the driving unit. The last column gives the state of the chains of
each connection in ``make -C syn boundary`` on release 2.0.

=======================  =======================  =====================================  ================  ========
Driver                   Load                     Logic                                  Chain             Closed
=======================  =======================  =====================================  ================  ========
bucket.o_lnk_double      alloc.i_lnk_double       response flop / cut decision, list,    alloc to bucket,  checked
                                                  pool and free count update             expire, csr
bucket.o_lnk_double      walk.i_lnk_double        response flop / chain live flags,      no                checked
                                                  truncation queue push
bucket.o_lnk_next        alloc.i_lnk_next         as above / list head                   no                checked
bucket.o_lnk_next        walk.i_lnk_next          as above / chain pointer write         no                checked
bucket.o_lnk_single      walk.i_lnk_single        as above / corrected flag of the slot  no                checked
bucket.o_pf_grant        alloc.i_pf_grant         read port arbitration / read wait      from alloc, walk  checked
                                                  flag
bucket.o_wk_grant        walk.i_wk_grant          read port arbitration / issue step     from alloc, walk  checked
bucket.o_sw_ready        alloc.i_sw_ready         inverted flop / splice ready           alloc to expire   checked
alloc.o_pf_valid         bucket.i_pf_valid        pool room and list length compares /   bucket to alloc,  checked
                                                  arbitration, read enable               walk
alloc.o_sw_valid         bucket.i_sw_valid        splice request and cut decision /      from bucket,      checked
                                                  link write enable                      expire
alloc.o_spl_ready        expire.i_spl_ready       drained or splice write ready /        from bucket       checked
                                                  splice queue pop
alloc.o_stream_ready     ingress.i_stream_ready   entry availability, item kind /        from expire,      checked
                                                  stream queue pop                       ingress
alloc.o_rd_grant         walk.i_rd_grant          bank conflict of the read against the  from walk,        checked
                                                  fresh pointer and pool / issue step    ingress
alloc.o_drop             csr.i_inc                record without an entry / popcount     from expire,      checked
                                                  and adders in ``tgr_top``, register    ingress
alloc.o_leak             csr.i_inc                cut and list count / adder tree in     from bucket       checked
                                                  ``tgr_top``, register
alloc.o_flist_error      csr.i_flist_error        cut decision / sticky status flag      from bucket       checked
walk.o_rd_valid          alloc.i_rd_valid         issue queue not empty / bank grant,    alloc to walk     checked
                                                  macro enable
walk.o_rd_entry          alloc.i_rd_entry         issue queue head mux / bank compare,   alloc to walk     checked
                                                  macro address
walk.o_wk_valid          bucket.i_wk_valid        issue queue head / arbitration, read   bucket to alloc,  checked
                                                  address mux                            walk
walk.o_wk_entry          bucket.i_wk_entry        issue queue head mux / read address    no                checked
                                                  mux, forward compare
walk.o_hr_valid          expire.i_hr_valid        slot offset compare / held RAM read    expire to walk    checked
                                                  enable
walk.o_hr_row            expire.i_hr_row          row adder / held RAM read address      no                checked
walk.o_wmsg_valid        expire.i_wmsg_valid      message queue not empty / message      no                checked
                                                  state
walk.o_wd_ready          trig.i_wd_ready          slot busy flag and reset / dispatch    from ``i_rst_n``  checked
                                                  pointer
expire.o_close_ready     trig.i_close_ready       close queue full / close take,         no                checked
                                                  reference count, entry flags
expire.o_close_ready     ingress.i_close_take     as above / marker push into every      no                checked
                                                  group stream, close ready select
expire.o_close_ready     expire.i_close_take      as above / close queue push            no                checked
expire.o_hr_grant        walk.i_hr_grant          request and message state / read       from walk         checked
                                                  slot and offset
expire.o_spl_valid       alloc.i_spl_valid        splice queue not empty / splice        alloc to bucket,  checked
                                                  accept, stream ready, drop             ingress, csr
expire.o_spl_list        alloc.i_spl_list         splice queue head mux / head, tail     alloc to bucket   checked
                                                  and count update
expire.o_wmsg_ready      walk.i_wmsg_ready        message state / message queue pop      no                checked
ingress.o_close_ready    trig.i_close_ready       flop (close ready register) / close    no                checked
                                                  take
ingress.o_close_ready    ingress.i_close_take     as above / marker push, close ready    no                checked
                                                  select
ingress.o_close_ready    expire.i_close_take      as above / close queue push            no                checked
ingress.o_stream_valid   alloc.i_stream_valid     stream queue not empty / entry         alloc to walk,    checked
                                                  choice, bank write enable and address  csr
ingress.o_stream_item    alloc.i_stream_item      stream queue head mux / as above       alloc to walk,    checked
                                                                                         ingress, csr
trig.o_close_valid       ingress.i_close_take     crossing age compare / marker push,    no                checked
                                                  close ready select
trig.o_close_valid       expire.i_close_take      as above / close queue push            no                checked
trig.o_close_seq         ingress.i_close_seq      flop / open window and held record     no                checked
                                                  compares of two crossings, close
                                                  ready register
trig.o_epoch             ingress.i_epoch          epoch length compare / span and base   no                checked
                                                  subtractors
trig.o_open_span         ingress.i_open_span      saturation compare / span subtractor   no                checked
trig.o_ev                evb.i_ev                 flop (output skid buffer) / header     evb to trig       checked
                                                  item, event ready
trig.o_ev_valid          evb.i_ev_valid           flop (output skid buffer) / header     no                checked
                                                  state
trig.o_wd_valid          walk.i_wd_valid          dispatch pointer compare / slot take   no                checked
evb.o_ev_ready           trig.i_ev_ready          room, state and skip flag /            from trig,        checked
                                                  skid buffer state, skip count          ``i_rst_n``
evb.o_credit             walk.i_credit            slot buffer pop / credit counters      no                checked
evb.o_item_valid         enc.i_item_valid         output queue not empty / skid buffer   no                checked
enc.o_item_ready         evb.i_item_ready         skid buffer state / output queue pop   no                checked
enc.o_word               lane.i_word              word queue head mux / block build      no                checked
enc.o_word_valid         lane.i_word_valid        word queue not empty / block pick      lane to csr       checked
lane.o_word_ready        enc.i_word_ready         block pick, mode, service due / word   from csr,         checked
                                                  queue pop                              ``i_rst_n``
lane.o_svc_ready         csr.i_svc_ready          as above / service queue pop           from enc, csr,    checked
                                                                                         ``i_rst_n``
lane.o_block_tick        csr.i_block_tick         block taken / monitor period compare   from chip         checked
                                                                                         inputs
csr.o_cfg                lane.i_prbs              voted register / block pick            lane to enc, csr  checked
csr.o_cfg                trig.i_cfg               voted registers / latency and window   no                checked
                                                  load, calibration load
csr.o_svc                lane.i_svc               service queue head mux / block mux     no                checked
csr.o_svc_valid          lane.i_svc_valid         service queue not empty / block pick   lane to enc       checked
=======================  =======================  =====================================  ================  ========

``syn/boundary.tsv`` holds 92 chains of ``tgr_top`` built from these
connections. Each passes through at most one unit, for example from the link RAM of
``tgr_bucket`` through the cut decision of ``tgr_alloc`` to the splice queue
of ``tgr_expire``, or from the held-row request of ``tgr_walk`` through the
read grant of ``tgr_expire`` back to ``tgr_walk``. The
chip inputs ``i_rst_n`` and ``i_lane_ready`` start chains through
``tgr_walk``, ``tgr_evb`` and ``tgr_lane``, which are checked with the chip
input at its own 625 ps budget. The chains of ``tgr_quad`` follow under
Chains of ``tgr_quad``.

Changes to the RTL
~~~~~~~~~~~~~~~~~~

Nine changes close or widen the tightest chains and unit paths. Each is kept in its own
commit so that it can be taken alone, and the units they touch must be laid
out again before their routed figures count.

=====================  ==============  ========================================
Change                 Units           Effect
=====================  ==============  ========================================
Prefetch address mux   alloc, bucket   The mux moves into ``tgr_bucket``
                                       (``i_pf_follow``), so the loop from the
                                       link RAM through the decoder back to
                                       the link RAM address stays inside one
                                       unit. ``o_pf_entry`` becomes a flop,
                                       and one prefetch read per group and
                                       cycle is kept.
Free-list sums         alloc           The list lengths and the free count
                                       are summed ahead of the link check,
                                       and the uncorrectable flag only
                                       selects among the sums.
Link RAM word select   bucket, expire  ``tgr_ram_1r1w`` keeps the page of the
                                       last read one-hot, so the word select
                                       after the macros needs no compare.
                                       The held RAM of ``tgr_expire`` has one
                                       page and only gains the flop.
Counter increments     csr             ``tgr_csr`` registers the summed
                                       increments before its counters, so
                                       a chain into ``i_inc`` ends at a flop
                                       after the adders in ``tgr_top``. Every
                                       counter moves one cycle later.
Event descriptor       trig            The head of the descriptor queue leaves
output                                 ``tgr_trig`` from a skid buffer. The
                                       event builder's ready depends on the
                                       skipped flag of the descriptor, and the
                                       chain from the queue's read mux through
                                       ``tgr_evb`` back to the queue's pop
                                       missed by 9.2 ps on the routed reports.
                                       Every header leaves one cycle later.
Close ready register   ingress         ``o_close_ready`` comes from a flop,
                                       computed a cycle ahead for the offered
                                       crossing and the one after it. The
                                       three chains from ``o_close_seq`` of
                                       ``tgr_trig`` through the held-record
                                       compare into the close handshake
                                       become one connection that ends at
                                       this flop. A close waits a cycle
                                       longer when a record was judged in the
                                       cycle before, or when the close before
                                       it was taken in the cycle before and a
                                       stream holds more than one item.
Hit-buffer requests    alloc, walk     The bank conflict check and the write
                                       entry choice end at registers, and
                                       the macros are driven from them in the
                                       next cycle, so no input port reaches a
                                       macro pin. The walk's data read
                                       returns one cycle later.
Hit-buffer read data   alloc, walk     ``o_rd_data`` leaves ``tgr_alloc`` from
                                       a register, because the macro output
                                       and the bank select missed the output
                                       budget by 566.8 ps after clock-tree
                                       synthesis. The walk's data read
                                       returns one more cycle later, three
                                       cycles after its grant.
Link response          bucket, alloc,  ``o_lnk_next``, ``o_lnk_single`` and
register               walk            ``o_lnk_double`` leave ``tgr_bucket``
                                       from flops, two cycles after the
                                       read. The allocator keeps two
                                       prefetch reads in flight and the
                                       follow stays inside the bucket, so a
                                       group still allocates one entry a
                                       cycle. A walk chain steps every fourth
                                       cycle.
=====================  ==============  ========================================

Figures
~~~~~~~

Before placement, every unit was synthesized alone with ``make -C syn
unit-ports PORT_UNITS=<unit> NUM_CORES=2``, one unit at a time, and ``make
-C syn boundary BOUNDARY_STAGE=synth`` was run on the ten reports. These
figures have no wire load inside the units and no clock tree. With the
first three changes made, 85 of the 91 chains fit, and the six chains into
``tgr_csr.i_inc``, which were open then, fail. After the counter increments
were registered, every unit was synthesized again with ``make -C syn
unit-synth`` and ``make -C syn unit-ports``, before the descriptor skid
buffer of ``tgr_trig`` was added, and all 91 chains fit. The tightest is
then ``bucket.o_lnk_double`` through ``tgr_alloc`` into ``tgr_csr.i_inc`` at
+157 ps, which includes the 500 ps allowed for the adders in ``tgr_top``.
The tightest chains of the first run were:

================================================  =======  ====================
Chain                                             Margin   Measured by
================================================  =======  ====================
alloc.o_pf_valid to bucket                        +442 ps  ``make -C syn
                                                           boundary``
bucket.o_lnk_double through alloc to bucket       +453 ps  ``make -C syn
                                                           boundary``
bucket.o_lnk_double through alloc to expire       +494 ps  ``make -C syn
                                                           boundary``
bucket.o_lnk_double to alloc                      +517 ps  ``make -C syn
                                                           boundary``
walk.o_rd_entry to alloc                          +530 ps  ``make -C syn
                                                           boundary``
================================================  =======  ====================

The first chain ends at the read port of the link RAM, where the prefetch
request selects the address of eleven macros. The next three start at the
link RAM of ``tgr_bucket`` and run through the word select and the SECDED
decoder to ``o_lnk_double``, where ``tgr_alloc`` decides the cut. The
margin of the last of them was measured after each change:

======================================  =======  ====================
RTL                                     Margin   Measured by
======================================  =======  ====================
as first listed                         +101 ps  ``make -C syn
                                                 boundary``
prefetch address mux moved              +97 ps   ``make -C syn
                                                 boundary``
free-list sums prepared ahead           +443 ps  ``make -C syn
                                                 boundary``
link RAM word select one-hot            +517 ps  ``make -C syn
                                                 boundary``
======================================  =======  ====================

The prefetch loop, from the link RAM through the decoder and the address
mux of ``tgr_alloc`` back to the link RAM address, had a margin of +354 ps
as a chain in the RTL as first listed. It now lies inside ``tgr_bucket`` and
is timed by the layout of that unit.

From the synthesized netlist of ``tgr_lane`` to its routed block the
arrival at its outputs grew by 124 to 201 ps, clock insertion included, and
the path from ``i_rst_n`` to its flops by 230 ps. A chain with a margin of a
few hundred picoseconds before placement can therefore fail after layout.

At the routed stage, ``syn/boundary.py`` was run on the port reports of the
eight routed units (each given with ``--report``), with ``tgr_trig`` and
``tgr_walk`` from their runs with the present constraints. Of the 47 chains
whose units are all among them, 46 fit and one fails by 74.9 ps. The other
44 chains fail on the missing reports of ``tgr_bucket`` and ``tgr_alloc``,
so ``make -C syn boundary`` fails as a whole. The tightest routed chains are
listed below, and the other 36 have margins of +738.6 ps or more.

=============================================  =========  ========================
Chain                                          Margin     Measured by
=============================================  =========  ========================
trig.o_close_seq through ingress to ingress    -74.9 ps   ``make -C syn boundary``
trig.o_close_seq through ingress to trig       +61.2 ps   ``make -C syn boundary``
trig.o_close_seq through ingress to expire     +109.4 ps  ``make -C syn boundary``
trig.o_close_valid to ingress                  +368.1 ps  ``make -C syn boundary``
ingress.o_close_ready to ingress               +490.5 ps  ``make -C syn boundary``
trig.o_close_valid to expire                   +552.4 ps  ``make -C syn boundary``
ingress.o_close_ready to trig                  +626.6 ps  ``make -C syn boundary``
walk.o_hr_valid through expire to walk         +637.4 ps  ``make -C syn boundary``
ingress.o_close_ready to expire                +674.8 ps  ``make -C syn boundary``
walk.o_hr_valid to expire                      +727.5 ps  ``make -C syn boundary``
trig.o_ev through evb to trig                  +908.3 ps  ``make -C syn boundary``
=============================================  =========  ========================

The three tightest chains carry the close sequence number from ``tgr_trig``
through the held-record compare of ``tgr_ingress`` into the close handshake,
with two wire allowances and the AND gates of ``tgr_top``. On the earlier
layout of ``tgr_trig`` the first had a margin of +77.8 ps. In the layout
that followed, ``o_close_seq`` reached its port 671 ps after the clock port
against 518 ps before. About 25 ps of this came from a longer clock tree and
the rest from the path between the flop, which also feeds the unit's own
close logic, and the port. The close ready register of ``tgr_ingress`` (see
Changes to the RTL) removed these three chains, and ``o_close_seq`` now ends
at that flop, so ``syn/boundary.tsv`` then held 89 chains. All of these runs
were made before release 1.0, and the figures above were taken before this
change. On the routed layout of ``tgr_ingress`` with the register,
``i_close_seq`` had a slack of +553.7 ps to its flops. With the 671 ps at
which ``o_close_seq`` left the routed ``tgr_trig`` and one wire allowance,
the connection added up to 1,725.3 ps, a margin of +357.7 ps. This sum was
computed from the two reports outside the script, because ``make -C syn
boundary`` stopped on the missing reports of ``tgr_bucket`` and
``tgr_alloc``. The routed
reports of the other units were not kept, so the chains into
``i_close_take`` were not summed again. The chain from ``o_ev`` through
``tgr_evb`` back to ``tgr_trig`` failed by 9.2 ps before the descriptor skid
buffer was added.

Every figure above was taken with the ports timed from the ideal edge. With
the present constraints and the RTL before the link response register,
``make -C syn boundary`` read the reports of ``tgr_alloc``, ``tgr_bucket``,
``tgr_enc``, ``tgr_lane`` and ``tgr_csr``. Of the 29 chains between these
units and the ports of ``tgr_top``, 25 fitted and 4 failed, all from the
uncorrectable flag of the link read, which left ``tgr_bucket`` 1,261 ps
after the reference clock, through the link RAM macro, the word select and
the SECDED decoder. In ``tgr_alloc`` the flag decided the cut of the free
list, another 885 ps to a flop, and it also reached the splice write valid
back to ``tgr_bucket`` and the counter sums. Under the earlier constraints
the allocator's inputs were credited with its own insertion delay of up to
899 ps, which is why these chains passed before (design review I1).

The link response register (see Changes to the RTL) fixes them. With the
sources from which the committed reports were built, before ``o_pf_valid``
of ``tgr_alloc`` was sent from a flop, ``make -C syn boundary`` reads the
reports of all ten units, and 88 of the 89 chains pass. The chains through
the link read and the tightest others are listed below. Before is the margin
on the layouts before the link response register, where it was recorded.
Earlier is the margin from the same reports by the earlier check, which
paired bits only at the first crossing of a chain and only on one whole net
of ``tgr_top``, and Paired the margin with the bits paired as described
under The check.

======================================================  =========  ===========  ===========  ========================
Chain                                                   Before     Earlier      Paired       Measured by
======================================================  =========  ===========  ===========  ========================
alloc.o_pf_valid to bucket                              +67.2 ps   -25.0 ps     -25.0 ps     ``make -C syn boundary``
expire.o_spl_list to alloc                              --         -13.7 ps     +35.2 ps     ``make -C syn boundary``
ingress.o_stream_item through alloc to walk.i_rd_grant  --         +62.2 ps     +70.8 ps     ``make -C syn boundary``
ingress.o_stream_item to alloc                          --         +136.9 ps    +136.9 ps    ``make -C syn boundary``
bucket.o_lnk_double through alloc to csr.i_inc          -713.3 ps  +24.8 ps     +155.4 ps    ``make -C syn boundary``
bucket.o_sw_ready to alloc                              --         +163.4 ps    +198.7 ps    ``make -C syn boundary``
alloc.o_pf_valid through bucket to walk.i_wk_grant      --         +151.4 ps    +215.8 ps    ``make -C syn boundary``
walk.o_rd_entry through alloc to walk.i_rd_grant        --         +234.1 ps    +253.7 ps    ``make -C syn boundary``
alloc.o_pf_valid through bucket to alloc.i_pf_grant     +261.6 ps  +126.8 ps    +260.6 ps    ``make -C syn boundary``
bucket.o_lnk_double through alloc to bucket.i_sw_valid  -858.9 ps  +135.9 ps    +266.5 ps    ``make -C syn boundary``
expire.o_spl_list through alloc to bucket.i_sw_next     --         +252.9 ps    +444.7 ps    ``make -C syn boundary``
bucket.o_lnk_double to alloc                            -263.0 ps  +456.0 ps    +586.6 ps    ``make -C syn boundary``
bucket.o_lnk_double through alloc to csr.i_flist_error  -237.8 ps  +654.6 ps    +719.4 ps    ``make -C syn boundary``
bucket.o_lnk_next to alloc                              +281.4 ps  +1,145.4 ps  +1,261.6 ps  ``make -C syn boundary``
======================================================  =========  ===========  ===========  ========================

The uncorrectable flag now leaves ``tgr_bucket`` 283 ps after the reference
clock. On those reports one chain failed. The prefetch request
``o_pf_valid`` of ``tgr_alloc`` compared the list length with a bound that
depends on the reads in flight and the pool room with the pool count plus
those reads, and it left the unit up to 879 ps after the reference clock.
``tgr_bucket`` takes up to 1,028 ps from ``i_pf_valid`` through the grant to
the read enable and address of its link RAM macros, so the connection
failed by 25.0 ps in group 3 (``o_pf_valid[0]`` of ``tgr_alloc`` and
``i_pf_valid[3]`` of ``tgr_bucket``). The splice list connection fitted by
35.2 ps with its groups paired, at bit 0 of the count of group 3. A sum
computed from the same reports outside the script gave 35.4 ps, because it
took the port budget as 625 ps.

``o_pf_valid`` now leaves ``tgr_alloc_group`` from a flop, and the raw lane
mode changed ``tgr_lane`` and ``tgr_csr``. On release 1.0, with the new
layouts of these three units and the reports of the other seven, ``make -C
syn boundary`` read all ten reports with current fingerprints, checked all
92 chains and passed. The prefetch request left the routed ``tgr_alloc``
250 ps after the reference clock, and the chain into ``tgr_bucket`` fitted
by +604.7 ps. The tightest chains were:

======================================================  ==========  ========================
Chain                                                   Margin      Measured by
======================================================  ==========  ========================
ingress.o_stream_item to alloc                          +86.3 ps    ``make -C syn boundary``
ingress.o_stream_item through alloc to walk.i_rd_grant  +206.6 ps   ``make -C syn boundary``
expire.o_spl_list to alloc                              +279.9 ps   ``make -C syn boundary``
walk.o_rd_entry through alloc to walk.i_rd_grant        +312.3 ps   ``make -C syn boundary``
ingress.o_stream_item through alloc to csr.i_inc        +326.2 ps   ``make -C syn boundary``
trig.o_close_seq to ingress                             +331.2 ps   ``make -C syn boundary``
bucket.o_lnk_double through alloc to csr.i_inc          +387.8 ps   ``make -C syn boundary``
alloc.o_pf_valid to bucket                              +604.7 ps   ``make -C syn boundary``
======================================================  ==========  ========================

The record input of that ``tgr_alloc`` layout took 1,299 ps to its worst
flop against 1,132 ps before, because the next prefetch request now depends
on whether the allocation takes a pool entry. The chain kept +86.3 ps. The
three raw level chains into ``tgr_csr.i_raw_active`` fitted by +599.6 ps or
more.

On release 2.0, with every unit of ``tgr_top`` laid out on this tree,
``make -C syn boundary`` checks the 92 chains of ``tgr_top`` and all fit.
The tightest, from ``ingress.o_stream_item`` through ``tgr_alloc`` to
``walk.i_rd_grant`` in group 2, has +87.8 ps, and the direct chain from
``ingress.o_stream_item`` to ``tgr_alloc`` +125.1 ps.

Chains of ``tgr_quad``
~~~~~~~~~~~~~~~~~~~~~~

``tgr_quad`` joins the lane of each instance to one source of ``tgr_agg``
without gates of its own, and ``tgr_top`` passes the lane ports of
``tgr_lane`` straight to its own ports. ``tgr_agg`` holds a few gates
between its ports and its units, which no unit report times:

=====================================  =======================================
Signal                                 Gate in ``tgr_agg``
=====================================  =======================================
``o_src_ready``                        AND with the core reset ``i_rst_n``
source valid into ``tgr_agg_in``       AND with ``i_rst_n``
lane ready into ``tgr_agg_bond``       AND with ``i_rst_n``
``o_lane_valid``                       AND with ``i_rst_n``
``o_raw_req``                          OR with the inverted ``i_rst_n``
counter pulses into ``tgr_agg_csr``    AND with ``i_rst_n``
=====================================  =======================================

In ``tgr_quad`` the core reset of ``tgr_agg`` is ``i_agg_rst_n``, and the
core reset of each instance, ``i_rst_n[s]``, also drives ``i_src_rst_n`` of
its source. The connections below have logic on both sides, with the same
conventions as for ``tgr_top`` (``agg_`` stands for ``tgr_agg_``, and the
other units are those of ``tgr_top``):

=========================  ======================  =====================================  ==================
Driver                     Load                    Logic                                  Chain
=========================  ======================  =====================================  ==================
agg_merge.o_pop            agg_src.i_pop           round-robin pick and output space /    from agg_src,
                                                   head reload, pointers and counts       agg_bond
agg_src.o_ready            agg_in.i_ready          route ready and resets / head pop and  from agg_in,
                                                   entry shift                            agg_bond,
                                                                                          agg_mode, chip
                                                                                          resets
agg_in.o_ready             lane.i_lane_ready       register / lane take and slot tick     lane to csr
agg_src.o_proto_error      agg_csr.i_inc           frame check of the taken block /       from agg_in,
                                                   registered increment                   agg_bond,
                                                                                          agg_mode, chip
                                                                                          resets
agg_merge.o_frame_sent     agg_csr.i_inc           take of a last block / registered      from agg_bond
                                                   increment
agg_merge.o_abort_sent     agg_csr.i_inc           take of an abort / registered          from agg_bond
                                                   increment
agg_csr.o_config           agg_src.i_start_level   voted registers / start level compare  no
agg_csr.o_config           agg_bond.i_am_period    voted registers / marker period        no
                                                   compare, round choice
agg_csr.o_config           agg_mode.i_mode         voted registers / step choice          no
lane.o_lane_valid          agg_in.i_valid          block valid and reset / take, entry    from chip resets
                                                   write
lane.o_lane_block          agg_in.i_block          block register / entry write           no
lane.o_raw_active          agg_in.i_raw            raw mode register, or the raw          from agg_mode,
                                                   request in reset / mark and level      chip resets
                                                   registers
agg_in.o_valid             agg_src.i_valid         head valid register / take, frame      agg_src to
                                                   check                                  agg_bond, agg_csr
agg_in.o_block             agg_src.i_block         head register / frame check, FIFO      agg_src to
                                                   write                                  agg_bond, agg_csr
agg_in.o_raw               agg_src.i_raw           mark or level register / route and     agg_src to agg_in,
                                                   frame check                            agg_bond, agg_csr
agg_in.o_raw               agg_mode.i_src_raw      as above / step and phase conditions   no
=========================  ======================  =====================================  ==================

Every block and level of an instance enters ``tgr_agg`` through the
registers of ``tgr_agg_in``, so the chains from ``tgr_lane`` and from the
chip resets through ``tgr_lane`` end at the input stage. ``o_ind_valid`` and
``o_ind`` of ``tgr_agg_src`` come from no register. They carry the head of
the input stage that is bound for its lane into the lane output register of
``tgr_agg_bond`` in the same cycle, so they appear only inside chains
through ``tgr_agg_src``, and no reset enters them. The chain through the
source ready runs from the input stage, from ``o_ind_ready`` of
``tgr_agg_bond`` (a register of ``tgr_agg_lane``), from the route registers
of ``tgr_agg_mode`` and from both core resets, through the ready logic of
``tgr_agg_src`` into ``i_ready`` of ``tgr_agg_in``. The ready to the
instance leaves ``tgr_agg_in`` from a register and passes the AND gate of
``tgr_agg`` into ``i_lane_ready`` of ``tgr_lane``, and on through the block
tick into ``tgr_csr``. The raw request leaves ``tgr_agg_mode`` from a
register, but it passes the OR gate of ``tgr_agg`` and, while an instance is
in reset, the reset select of ``o_raw_active`` in ``tgr_lane``, so it
starts chains that run through ``tgr_lane`` into the input stage and into
``tgr_csr``.

``syn/boundary.tsv`` holds 55 chains of ``tgr_quad``, grouped as follows:

==============================================================  ======
Group                                                           Chains
==============================================================  ======
between the units of ``tgr_agg``                                15
from the source ready into the input stage                      4
from the input stage into the sources and the mode controller   12
from the input stage ready into ``tgr_lane``                    2
from ``tgr_lane`` into the input stage                          3
from the raw request through ``tgr_lane``                       2
from the core reset of each instance                            5
from the core reset of ``tgr_agg`` and the chip lane ready      12
==============================================================  ======

A chain may pass through up to three units and then carries a wire
allowance for each of its four crossings. The ``top`` column gives 25 ps for
each gate of the table above on the path of the chain, and 50 ps for the OR
gate and its inverter on the path from ``i_agg_rst_n``. The buffers of the
reset nets are taken as part of the chip input budget, as for ``i_rst_n``
of ``tgr_top``. Ports of ``tgr_agg`` that are arrays over the sources or
lanes meet the one report of ``tgr_agg_src`` or ``tgr_agg_in`` every bit to
every bit, so each source is checked with the worst element.

The two tables below were measured before the input stage was added, on 80
chains of ``tgr_quad`` that ran from ``tgr_lane`` straight into
``tgr_agg_src``. Before placement, the five units were synthesized with ``make -C syn
unit-ports PORT_UNITS="tgr_agg_src tgr_agg_merge tgr_agg_bond tgr_agg_mode
tgr_agg_csr" NUM_CORES=2``. ``make -C syn boundary BOUNDARY_STAGE=synth``
then read these reports and, given in ``BOUNDARY_ARGS`` with ``--report``,
the committed routed reports of the ten units of ``tgr_top``. Of the 172
chains, 168 fit and 4 fail. The 92 chains of ``tgr_top`` all fit. The
failing and the tightest of the chains of ``tgr_quad`` are listed below,
all with ``BOUNDARY_STAGE=synth``. In the chain column, lane (raw) is the
path through ``tgr_lane`` to ``o_raw_active``, from its reset or from the
raw request, and lane (valid) the path from its reset to ``o_lane_valid``.

=====================================================================  ===========  ========================
Chain                                                                  Margin       Measured by
=====================================================================  ===========  ========================
``i_rst_n`` through lane (raw), agg_src, lane to csr.i_block_tick      -58.7 ps     ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src, lane to csr.i_block_tick  -55.1 ps     ``make -C syn boundary``
``i_rst_n`` through lane (raw), agg_src to lane.i_lane_ready           -13.7 ps     ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src to lane.i_lane_ready       -10.1 ps     ``make -C syn boundary``
``i_rst_n`` through lane (raw), agg_src to agg_bond.i_ind_valid        +27.9 ps     ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src to agg_bond.i_ind_valid    +31.5 ps     ``make -C syn boundary``
``i_rst_n`` through lane (valid), agg_src to agg_bond.i_ind_valid      +61.4 ps     ``make -C syn boundary``
agg_mode.o_raw_req through lane, agg_src, lane to csr.i_block_tick     +496.8 ps    ``make -C syn boundary``
agg_mode.o_raw_req through lane, agg_src to lane.i_lane_ready          +541.8 ps    ``make -C syn boundary``
lane.o_raw_active through agg_src to lane.i_lane_ready                 +799.7 ps    ``make -C syn boundary``
agg_bond.o_ind_ready through agg_src to lane.i_lane_ready              +897.7 ps    ``make -C syn boundary``
agg_src.o_ready to lane.i_lane_ready                                   +1,058.0 ps  ``make -C syn boundary``
=====================================================================  ===========  ========================

The four failing chains start at a chip reset input at its 625 ps budget.
In the routed ``tgr_lane`` the core reset reaches ``o_raw_active`` 227 ps
later through the reset tree and the select, and the raw request 173 ps
later. ``tgr_agg_src`` takes 147 ps from ``i_raw`` to ``o_ready``, and
``tgr_lane`` 573 ps from ``i_lane_ready`` to its registers, and the chain
carries three or four wire allowances.

The routed reports of the five units are committed in ``syn/ports`` (see
Layout of ``tgr_agg``). With them ``make -C syn boundary`` reads all 15
reports with current fingerprints and checks all 172 chains. The 92 chains
of ``tgr_top`` fit, and of the 80 chains of ``tgr_quad`` 64 fit and 16 fail,
so the check fails. The failing and the tightest chains are:

=====================================================================  ===========  ========================
Chain                                                                  Margin       Measured by
=====================================================================  ===========  ========================
``i_rst_n`` through lane (raw), agg_src to agg_bond.i_ind_valid        -488.9 ps    ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src to agg_bond.i_ind_valid    -485.3 ps    ``make -C syn boundary``
``i_rst_n`` through lane (valid), agg_src to agg_bond.i_ind_valid      -446.8 ps    ``make -C syn boundary``
``i_rst_n`` through lane (raw), agg_src to agg_bond.i_ind              -353.9 ps    ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src to agg_bond.i_ind          -350.3 ps    ``make -C syn boundary``
``i_rst_n`` through lane (raw), agg_src, lane to csr.i_block_tick      -227.1 ps    ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src, lane to csr.i_block_tick  -223.5 ps    ``make -C syn boundary``
``i_rst_n`` through lane (raw), agg_src to lane.i_lane_ready           -182.1 ps    ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw), agg_src to lane.i_lane_ready       -178.5 ps    ``make -C syn boundary``
``i_agg_rst_n`` through agg_src to agg_bond.i_ind_valid                -121.2 ps    ``make -C syn boundary``
``i_rst_n`` through lane (raw) to agg_src.i_raw                        -115.4 ps    ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw) to agg_src.i_raw                    -111.8 ps    ``make -C syn boundary``
``i_rst_n`` through agg_src (source reset) to agg_bond.i_ind_valid     -101.9 ps    ``make -C syn boundary``
``i_agg_rst_n`` through agg_src (valid) to agg_bond.i_ind_valid        -64.5 ps     ``make -C syn boundary``
``i_rst_n`` through lane (valid) to agg_src.i_valid                    -43.8 ps     ``make -C syn boundary``
agg_mode.o_raw_req through lane, agg_src to agg_bond.i_ind_valid       -1.1 ps      ``make -C syn boundary``
agg_mode.o_raw_req through lane, agg_src to agg_bond.i_ind             +133.9 ps    ``make -C syn boundary``
agg_mode.o_raw_req through lane, agg_src, lane to csr.i_block_tick     +260.7 ps    ``make -C syn boundary``
``i_agg_rst_n`` through agg_src to lane.i_lane_ready                   +293.4 ps    ``make -C syn boundary``
agg_mode.o_raw_req through lane, agg_src to lane.i_lane_ready          +305.7 ps    ``make -C syn boundary``
``i_rst_n`` through agg_src (source reset) to lane.i_lane_ready        +312.3 ps    ``make -C syn boundary``
lane.o_raw_active through agg_src to agg_bond.i_ind_valid              +324.5 ps    ``make -C syn boundary``
agg_src.o_head_valid through agg_merge to agg_src.i_pop                +420.2 ps    ``make -C syn boundary``
lane.o_raw_active through agg_src to lane.i_lane_ready                 +631.3 ps    ``make -C syn boundary``
agg_bond.o_ind_ready through agg_src to lane.i_lane_ready              +707.1 ps    ``make -C syn boundary``
agg_merge.o_pop to agg_src.i_pop                                       +749.8 ps    ``make -C syn boundary``
agg_src.o_ready to lane.i_lane_ready                                   +974.7 ps    ``make -C syn boundary``
=====================================================================  ===========  ========================

The routed units take much longer from their inputs to their registers than
before placement. ``tgr_agg_bond`` needs 954 ps from ``i_ind_valid`` and
912 ps from ``i_ind`` (614 ps and 542 ps before placement), and its worst
setup path runs from ``i_ind_valid`` to its stage registers.
``tgr_agg_src`` needs 997 ps from ``i_raw`` and 895 ps from ``i_valid``
(500 ps and 451 ps), and 266 ps from ``i_raw`` to ``o_ind_valid`` and
316 ps to ``o_ready`` (89 ps and 147 ps). Every chain that starts at a chip
reset and reaches one of these inputs through ``tgr_lane`` or through
``tgr_agg_src`` fails, and so does the raw request on its way through the
reset select of ``tgr_lane`` and ``tgr_agg_src`` into ``i_ind_valid``.
Of the chains that start at an output of a unit, only that of the raw
request fails, and the tightest of the others fits by +133.9 ps.

The input stage ``tgr_agg_in`` was added to end these chains at its
registers, and the resets were taken out of ``o_ind_valid`` of
``tgr_agg_src``. On release 1.1, with the routed reports of ``tgr_agg_in``
and ``tgr_agg_src`` laid out again (``make -C syn pnr PNR_UNITS=tgr_agg_in
NUM_CORES=2`` and the same for ``tgr_agg_src``), ``make -C syn boundary``
checked 147 chains. All 55 chains of ``tgr_quad`` fitted, and with the
routed report of ``tgr_ingress`` of the reordered arbiter so did the 92
chains of ``tgr_top``. On release 2.0 the same check of the 147 chains
passes, with all 147 fitting, and so it does on this tree with the routed
reports of ``tgr_trig`` and ``tgr_enc`` laid out again. The repaired Enter condition of
``tgr_agg_bond`` lengthens its path from ``i_ind_valid``, so the tightest
chain of ``tgr_quad`` on release 2.0 is the one from ``agg_in.o_raw``
through ``agg_src`` to ``agg_bond.i_ind_valid``, with +139.2 ps, and the
next, from ``agg_in.o_valid`` by the same way, has +179.8 ps. The tightest
chains of ``tgr_quad`` on the reports of release 1.1 were:

=====================================================================  ===========  ========================
Chain                                                                  Margin       Measured by
=====================================================================  ===========  ========================
``i_rst_n`` through lane (valid) to agg_in.i_valid                     +286.5 ps    ``make -C syn boundary``
``i_rst_n`` through agg_src (source reset) to agg_in.i_ready           +290.7 ps    ``make -C syn boundary``
agg_in.o_raw through agg_src to agg_bond.i_ind_valid                   +301.8 ps    ``make -C syn boundary``
``i_agg_rst_n`` through agg_src to agg_in.i_ready                      +319.7 ps    ``make -C syn boundary``
agg_in.o_valid through agg_src to agg_bond.i_ind_valid                 +342.4 ps    ``make -C syn boundary``
agg_src.o_head_valid through agg_merge to agg_src.i_pop                +373.6 ps    ``make -C syn boundary``
``i_rst_n`` through lane (raw) to agg_in.i_raw                         +375.6 ps    ``make -C syn boundary``
``i_agg_rst_n`` through lane (raw) to agg_in.i_raw                     +379.2 ps    ``make -C syn boundary``
=====================================================================  ===========  ========================

``tgr_agg_in`` routes with a worst setup slack of +893.8 ps and a worst hold
slack of +21.1 ps, and ``tgr_agg_src`` with +400.3 ps and +12.7 ps (WC,
``logs/6_report.json`` of ``make -C syn pnr``). The staged level leaves
``tgr_agg_in`` through the multiplexer between the mark of the head and the
registered level, and this output starts the tightest chain that begins at
a unit output.

Results
-------

The synthesis results below are taken at the slow corner (WC), and each
names the release of the RTL it was measured on. Layout of units says which
RTL and which flow settings each layout run had.

Synthesis of ``tgr_top``
~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured on release 2.0 with the repaired close age
at a BCR.

===================================  =======================  ==================
Figure                               Value                    Measured by
===================================  =======================  ==================
Cells                                188,709                  ``make synth``
Macros                               128                      ``make synth``
Worst setup slack                    +136.9 ps                ``make synth``
Worst setup slack after sizing       +490.0 ps                ``make synth``
Control outputs after reset          known for 200 cycles     ``make -C syn gl``
Smoke test on the netlist            passed on seeds 1 to 3   ``make -C syn
                                                              gl-test``
===================================  =======================  ==================

The RTL of ``tgr_top`` holds 12 voted registers, counted as the
``tgr_tmr_reg`` instances in the RTL: nine in ``tgr_csr`` and three in
``tgr_trig_time``. ``make synth`` checks that each has three copies of one
flop per bit, and its check passed on all 12.

On release 1.1 the same target gave 176,969 cells (64 fakeram_256x64 and 64
fakeregfile_128x64 macros), 86,435 um2 with the macros, a worst setup slack
of +136.9 ps, 0 ps of total negative slack and +440.9 ps after sizing, with
8 voted registers. The arbiter that orders the ingress requests before the
free counts arrive had added 3,826 cells to the 173,143 of the RTL before
it.

The figures are taken before placement, so nets carry no wire load and no
buffers other than those synthesis inserted. ``repair_design`` on the unplaced
netlist resizes gates but cannot insert buffers. Neither figure is the
timing of the laid-out block, and hold timing is not checked before the
clock tree exists.

On release 1.1 the worst paths started at the operation register of a
``tgr_bucket_group`` update stage and ended at its slot-valid flops, through
the directory forwarding compare. After sizing, the worst path ran from
``i_rst_n`` to ``o_cg_ready`` of port 4, through the buffers that synthesis
placed on the reset net ahead of the ready gate of the port. Layout buffers
the reset net again, so this figure follows the buffer tree rather than the
logic.
With the repaired close age at a BCR, the worst path before sizing again
runs from the operation register of an update stage to the slot-valid flops
of a ``tgr_bucket_group``, and after sizing from ``i_rst_n`` to
``o_cg_ready`` of port 5.

An earlier synthesis failed by 288 ps after sizing on
the link write (update stage, write mux, SECDED encoder and a fanout of 33 to
34 macro pins on every code bit) and by 166 ps on the APB read path from
``i_paddr`` to ``o_prdata``. Both were fixed in the RTL: the link write is
registered before the RAM with a forwarding path for a read of the same
word, and the APB read value and error are registered in the setup phase.

Synthesis of ``tgr_quad``
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_TOP=tgr_quad`` runs the same steps on ``tgr_quad``, from
the files of ``rtl/tgr_quad_asap7.f`` and the macro models, with
``syn/config_quad.mk``. The figures below were measured on release 2.0 with
the repaired close age at a BCR.

===================================  =======================  ===========================
Figure                               Value                    Measured by
===================================  =======================  ===========================
Cells                                821,210                  ``make synth
                                                              SYNTH_TOP=tgr_quad``
Macros                               512                      ``make synth
                                                              SYNTH_TOP=tgr_quad``
Worst setup slack                    +136.9 ps                ``make synth
                                                              SYNTH_TOP=tgr_quad``
Worst setup slack after sizing       +390.2 ps                ``make synth
                                                              SYNTH_TOP=tgr_quad``
Check of the voted registers         passed                   ``make synth
                                                              SYNTH_TOP=tgr_quad``
===================================  =======================  ===========================

The RTL of ``tgr_quad`` holds 51 voted registers, counted as the
``tgr_tmr_reg`` instances in the RTL: 12 in each of the four instances and
three in ``tgr_agg_csr``, and the check of ``make synth`` passed on all 51.

On release 1.1, with the input stage of ``tgr_agg`` and the reordered
ingress arbiter, the same target gave 768,991 cells, 353,913 um2 with the
macros, a worst setup slack of +136.9 ps, 0 ps of total negative slack and
+418.6 ps after sizing, with 35 voted registers. By the logs of the flow
steps, the three steps took 36 min, and Yosys took 30 min 57 s and at most
3.2 GB, on a machine shared with a random regression and a CI run. An
earlier run on the RTL before the input stage took 24 min 15 s in all, and
3.6 GB in the OpenROAD run of its timing step, under GNU ``time -v``. With
the repaired close age at a BCR, the three steps took 28 min 25 s and at most
3.9 GB under GNU ``time -v``, and Yosys took 23 min 53 s and at most 3.2 GB by
its log, on a machine shared with a layout run.

On release 1.1 the worst path before sizing was that of ``tgr_top``, from
the operation register of a ``tgr_bucket_group`` update stage to its
slot-valid flops, in instance 0. After sizing it ran from the core reset
``i_rst_n[1]`` of instance 1 to its ``o_cg_ready``, through the buffers of
the reset net and the ready gate of a column-group port. Like those of
``tgr_top``, these figures have no wire load and no clock tree, and the
chains of ``tgr_quad`` are timed in one netlist without the wire and gate
allowances of ``make -C syn boundary``. With the repaired close age at a
BCR, the worst path before sizing is the same path in instance 2, and after
sizing the worst path runs from ``i_rst_n[2]`` to ``o_cg_ready[12]``, port 4
of instance 2. The gate-level runs of this netlist are described under
Gate-level runs of ``tgr_quad``.

Units
~~~~~

Every unit synthesizes below 40,000 cells at full size, so ``make pnr`` builds
them all at full size.

The cell counts below were measured by ``make -C syn unit-synth`` on an
earlier RTL: ``tgr_trig`` before its descriptor skid buffer, ``tgr_ingress``
before its close ready register and ``tgr_alloc`` and ``tgr_walk`` before
the hit-buffer request and read data registers. They were not measured
again.

============  =======  ======
Unit          Cells    Macros
============  =======  ======
tgr_ingress   22,049   0
tgr_alloc     15,954   64
tgr_bucket    22,849   60
tgr_expire    18,158   4
tgr_trig      27,258   0
tgr_walk      32,791   0
tgr_evb       23,156   0
tgr_enc       5,981    0
tgr_lane      1,401    0
tgr_csr       5,403    0
============  =======  ======

``make -C syn floorplan`` took ``tgr_lane`` through floorplan: a core of
517 um2, a worst setup slack of +638 ps and a worst hold slack of +49 ps at
that stage, with an ideal clock.

Layout of units
~~~~~~~~~~~~~~~

Each unit is laid out alone at full size with ``make pnr PNR_UNITS=<unit>``,
from the RTL, ``syn/config.mk`` and ``syn/constraint.sdc`` that the
fingerprint of its port report names. The port report of every unit is
committed as ``syn/ports/<unit>.rpt`` with that fingerprint. Cells are the
placed standard cells, tap cells and buffers included and fill cells
excluded, and macros and core area are taken from the flow's final metrics.
Router violations are the count left by the detailed router after its last
iteration. These figures come from ``make pnr``. The slack figures, the hold
buffers (cells named ``hold*``), the clock latency of the reference flop at
WC and the clock skew at BC, the hold skew that OpenSTA reports, come from
``make -C syn pnr-sta``, which ``make pnr`` calls on each unit, with the
extracted parasitics and a propagated clock.

The table below gives the layouts of this tree. ``tgr_trig`` and ``tgr_enc``
were laid out on it, ``tgr_trig`` with the close age of a BCR that meets a
running old schedule at WINDOW 1 and ``tgr_enc`` without an assertion that
synthesis leaves out, so its figures are those of release 2.0. The other
eight units have the RTL and layouts of release 2.0. The reference latency
is the line ``latency WC reference`` of the committed port report, which
``make -C syn pnr-sta`` writes.

===========  ==========  ==========  ==========  ============  ====================  ==========  ==========
Unit         Router      Setup WC    Hold BC     Hold buffers  Reference latency WC  Skew BC     Result
             violations
===========  ==========  ==========  ==========  ============  ====================  ==========  ==========
tgr_ingress  0           +260.0 ps   +16.0 ps    591           205.2 ps              26.8 ps     passed
tgr_alloc    0           +58.2 ps    +1.5 ps     2,276         550.7 ps              117.5 ps    passed
tgr_bucket   0           +112.6 ps   +11.0 ps    1,125         422.9 ps              97.6 ps     passed
tgr_expire   0           +632.9 ps   +17.8 ps    195           232.8 ps              28.1 ps     passed
tgr_trig     0           +343.4 ps   +16.1 ps    68            222.4 ps              22.2 ps     passed
tgr_walk     0           +501.0 ps   +13.6 ps    491           227.6 ps              27.8 ps     passed
tgr_evb      0           +546.7 ps   +15.7 ps    170           211.7 ps              17.6 ps     passed
tgr_enc      0           +736.7 ps   +19.5 ps    140           133.5 ps              15.8 ps     passed
tgr_lane     0           +499.5 ps   +18.3 ps    77            120.1 ps              10.2 ps     passed
tgr_csr      0           +461.9 ps   +15.5 ps    70            127.3 ps              14.5 ps     passed
===========  ==========  ==========  ==========  ============  ====================  ==========  ==========

The cells, core area, hold slack at WC and setup slack at BC of these
layouts are not recorded in the repository. On release 1.1 the layouts were those of
the table below: ``tgr_ingress`` on the RTL of release 1.1 and the other
nine units on the RTL of release 1.0, which release 1.1 leaves unchanged.
They ran one unit per call with ``NUM_CORES=4`` (``NUM_CORES=6`` in
detailed routing of ``tgr_alloc`` and ``tgr_bucket``).

===========  ======  ======  ===========  =================  =========  ========  ===========  ========  ============  ====================  ========  ======
Unit         Cells   Macros  Core area    Router violations  Setup WC   Hold WC   Setup BC     Hold BC   Hold buffers  Reference latency WC  Skew BC   Result
===========  ======  ======  ===========  =================  =========  ========  ===========  ========  ============  ====================  ========  ======
tgr_ingress  25,964  0       8,304 um2    0                  +290.0 ps  +42.1 ps  +678.2 ps    +18.8 ps  771           197.5 ps              27.4 ps   passed
tgr_alloc    54,885  64      117,136 um2  0                  +159.2 ps  +31.4 ps  +504.7 ps    +11.9 ps  3,693         535.7 ps              129.6 ps  passed
tgr_bucket   46,256  60      49,329 um2   0                  +112.6 ps  +60.1 ps  +630.3 ps    +11.0 ps  1,125         422.9 ps              97.6 ps   passed
tgr_expire   20,779  4       9,012 um2    0                  +632.9 ps  +44.3 ps  +751.4 ps    +17.8 ps  195           232.8 ps              28.1 ps   passed
tgr_trig     27,781  0       9,354 um2    0                  +400.0 ps  +46.9 ps  +975.4 ps    +15.8 ps  81            217.4 ps              21.4 ps   passed
tgr_walk     37,644  0       12,507 um2   0                  +543.5 ps  +28.8 ps  +741.6 ps    +14.5 ps  302           228.1 ps              23.2 ps   passed
tgr_evb      23,261  0       8,142 um2    0                  +560.0 ps  +53.8 ps  +707.7 ps    +17.8 ps  183           202.7 ps              16.8 ps   passed
tgr_enc      6,303   0       1,968 um2    0                  +878.9 ps  +44.4 ps  +1,171.5 ps  +20.6 ps  100           133.1 ps              15.4 ps   passed
tgr_lane     1,837   0       542 um2      0                  +499.5 ps  +46.0 ps  +680.0 ps    +18.3 ps  77            120.1 ps              10.2 ps   passed
tgr_csr      5,681   0       1,765 um2    0                  +407.5 ps  +41.8 ps  +636.7 ps    +19.4 ps  57            153.2 ps              14.9 ps   passed
===========  ======  ======  ===========  =================  =========  ========  ===========  ========  ============  ====================  ========  ======

Every unit that passed has a positive setup and hold slack at both corners
and no router violation. The reference latency is the clock arrival at the
reference flop of the unit at WC, which the top-level tree must match
across units within 50 ps (see Constraints).

The worst paths below are those of the layouts of release 1.1. For that
release ``tgr_alloc`` had been laid out again with ``o_pf_valid`` sent from
a flop, and ``tgr_lane`` and ``tgr_csr`` with the raw lane mode and its
status bit. The worst setup path of ``tgr_alloc`` at WC then ran from
``i_stream_item`` to the free count register. ``tgr_bucket`` and
``tgr_walk`` had been laid out from the RTL with the link response
register. In ``tgr_bucket`` the worst setup path at WC (+112.6 ps) ran from
the page register of a link RAM through the word select, the SECDED decoder
and the follow address to a macro address pin, the loop that the follow
keeps inside the unit. In the layout of ``tgr_alloc`` before the prefetch
request flop it ran from ``i_lnk_double`` through the cut to ``o_sw_valid``
(+28.9 ps), and the worst hold path at BC (+4.1 ps) from a write data
register to a hit-buffer macro. ``tgr_ingress`` had been laid out again with
the reordered arbiter (``NUM_CORES=3``). The arbiter places the requests and
the ingress selects the record of each grant position before the free
counts arrive, so from ``i_free_count`` only the able set, the place of each
group among the able groups and a four-way record select lie ahead of a
steer record register. The worst setup path at WC (+290.0 ps) ran from
``i_free_count`` through the grant limit to the output register of a
column-group port. The layout before, with the late-count fix and the
arbiter that numbered the grants in port order, missed setup by 44.2 ps at
WC on the path from ``i_free_count`` through the arbiter to a steer
register, and release 1.0 met it by +12.2 ps.

On release 1.1, before placement, ``make -C syn unit-ports unit-timing
PORT_UNITS=tgr_ingress`` gave the worst input path of the unit from
``i_free_count`` to the arbiter pointer, with +615.4 ps of slack against
the port budget. On the RTL before the reordered arbiter the same command
gave -61.4 ps from ``i_free_count`` to a steer record register. The worst
register to register path went from +487.6 ps to +1,052.4 ps.

Runs before the link response register
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With the hold margin and the RTL before the link response register,
``tgr_alloc`` closed with +103.3 ps and +446.1 ps of setup slack and
+36.5 ps and +19.9 ps of hold slack at WC and BC, 2,423 hold buffers and a
reference latency of 496.1 ps. ``tgr_bucket`` closed with +197.1 ps and
+622.2 ps, +27.7 ps and +9.1 ps, 1,114 hold buffers and 416.3 ps. Both had
0 router violations. Their reports failed the four link read chains listed
under Figures and no longer match the RTL.

Runs before the hold margin
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first runs under the present port constraints had no hold margin in
repair. They were laid out with ``make pnr`` from the same RTL and SDC, and
their routed figures, from ``make -C syn pnr-sta``, were:

============  ==========  =========  ========  ===========  ========  =======  ============================
Unit          Router      Setup WC   Hold WC   Setup BC     Hold BC   Hold     Worst hold path
              violations                                              buffers
============  ==========  =========  ========  ===========  ========  =======  ============================
tgr_lane      0           +522.0 ps  +37.0 ps  +697.5 ps    +1.7 ps   1        passed
tgr_enc       0           +882.9 ps  +35.9 ps  +1,174.4 ps  +14.4 ps  0        passed
tgr_csr       0           +446.2 ps  +12.0 ps  +649.3 ps    -1.4 ps   4        ``i_psel`` to ``o_pslverr``
tgr_bucket    0           +185.6 ps  -3.3 ps   +615.0 ps    -1.7 ps   532      ``i_op`` to a list register
============  ==========  =========  ========  ===========  ========  =======  ============================

Both misses were left by the routed wires on paths that hold repair had
taken to 0 ps on estimated wires. The path in ``tgr_csr`` runs from an input
straight to an output, which the unit constraints hold to 50 ps (see
Constraints). In ``tgr_bucket`` the clock of the capturing flop arrives
6.5 ps after that of the reference flop at WC, and the flop's hold time is
21.7 ps. Setup in ``tgr_bucket`` closed with room: the link read outputs,
which failed by 149.7 ps when outputs were timed from the ideal edge, had
+185.6 ps at WC, with the link RAM macros clocked 341 to 397 ps and the
reference flop 415 ps after the port. ``HOLD_SLACK_MARGIN = 20`` was then
set in ``syn/config.mk``, and every unit was laid out again.

``tgr_alloc`` had no routed result before the hold margin. Its first run was
stopped by the kernel in detailed routing, when it ran beside the detailed
routing of ``tgr_bucket`` and both needed more than the 24 GB of the
machine. Its detailed routing was started again from global routing and
stopped for the run with the hold margin. After global routing the worst
setup slack was +12.7 ps at WC, on the path from ``i_rd_entry`` through the
bank conflict check to ``o_rd_grant``.

``tgr_alloc`` with the hold margin needed 2,344 hold buffers after
clock-tree synthesis and 79 more after global routing. Its worst setup slack
after global routing was +11.1 ps at WC on the same path, and +103.3 ps
after routing, from ``i_rd_entry`` to a read entry register.

Earlier runs of the macro units
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Before the present constraints, ``tgr_bucket`` failed first in detailed
placement on cells in single rows between macros (fixed by
``MACRO_ROWS_HALO_X/Y``), then in hold repair at the flow's buffer limit with
input hold timed from the ideal edge (fixed by timing it from a flop and by
``CTS_BUF_DISTANCE = 30``), and then in setup by 149.7 ps on its link read
outputs, which were charged the 510 ps insertion delay of the link RAM
macros. ``tgr_alloc`` failed in hold repair at the buffer limit, in setup on
an input path to a macro chip enable (fixed by registering the hit-buffer
requests), in detailed placement over the macro field (fixed by the 5 um
halo and the 60 um placement range) and in setup by 566.8 ps on
``o_rd_data`` (fixed by registering the read data). With the 5 um halo the
standard cells of ``tgr_bucket`` no longer fit the room left by the macro
placer, so ``tgr_bucket`` keeps a 4 um halo.

The macro options of the clock-tree command were tried on the placed
``tgr_bucket`` of the run that failed on the link read outputs, each time
through clock-tree synthesis and parasitic estimation without repair, which
is not a layout run:

============================================  =========  =========  ==========  =============
Options added to the flow's defaults          Macro pin  Flop pin   Worst hold  Hold TNS
                                              at BC      at BC      at BC       at BC
============================================  =========  =========  ==========  =============
none (``CTS_BUF_DISTANCE = 30``)              330.3 ps   317.4 ps   -36.4 ps    -2,689 ps
``-balance_levels``                           330.3 ps   317.4 ps   -36.4 ps    -2,689 ps
``-macro_clustering_size 2``, 30 um           331.6 ps   316.4 ps   -87.9 ps    -6,299 ps
``-macro_clustering_size 1``, 20 um           crashed    crashed    crashed     crashed
============================================  =========  =========  ==========  =============

The latencies are the means over the 120 macro clock pins and the 2,944
flop clock pins. With the 30 um spacing the macro pins are already balanced
with the flops on average, so no macro option is used.

Gate-level check
~~~~~~~~~~~~~~~~

``make -C syn gl`` runs ``syn/gl_check.sh``. It compiles the synthesized
netlist in Icarus with the platform's RVT cell models, ``empty.v`` and the
macro models from ``syn/models``, under the testbench ``dv/gl/tb_gl.sv`` and
the harness ``dv/gl/tb_gl_top.sv``. Every input is held at a known value and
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
You can choose another test with ``TEST`` and the seeds with ``SEED``
as a list (``SEED="1 2 3"``). The testbench is built once and run on every
seed.
The build takes 17 to 25 minutes with three jobs, most of it in Verilator,
and the smoke test itself runs in under two seconds.

On release 2.0 with the repaired close age at a BCR, the smoke test passed
on the netlist with ``SEED="1 2 3"`` (4,202, 4,197 and 4,216 checks), and the
build took 934 s with two jobs (``make -C syn gl-test SEED="1 2 3"
JOBS=2``). On release 1.1 it gave 3,756, 3,763 and 3,735
checks and a build of 1,003 s with three jobs, and on release 1.0 the build
took 1,388 s while other builds shared the machine.

The single_error, link_error, link_error_data, group_empty, flist_error,
flist_phantom, scrub, counter_saturate, fine_gate_saturate, fine_truncated,
fine_truncated_readable and mixed tests cannot run on the netlist, because
they write into the design through the hierarchical paths of
``dv/tb/tb_paths.svh`` (the link RAM array, copies of LATENCY and WINDOW,
the counters and GATED_HITS), and none of these exists as a variable in the
netlist. The script points the six write paths (``TGR_LINK_WORD``,
``TGR_LATENCY_COPY0``, ``TGR_ACTIVE_LATENCY_COPY1``,
``TGR_ACTIVE_WINDOW_COPY2``, ``TGR_COUNTER`` and ``TGR_GATED_HITS``) at
placeholders, and these tests fail on their placeholder check.

Gate-level runs of ``tgr_quad``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/gl_check.sh`` and ``syn/gl_test.sh`` take the netlist, its top, the
harness or wrapper, the testbench and its file list as parameters, and the
targets below set them.
Every target stops with a message when its netlist or a tool is missing or
when the result line of the run is not found.

============================  ============================  =============================
Target                        Netlist                       Run
============================  ============================  =============================
``make -C syn gl-quad``       whole ``tgr_quad``, from      reset check, harness
                              ``make synth                  ``dv/gl/tb_gl_quad.sv``
                              SYNTH_TOP=tgr_quad``
``make -C syn gl-agg``        ``tgr_agg`` alone, from       reset check, harness
                              ``make -C syn unit-synth      ``dv/gl/tb_gl_agg.sv``
                              UNITS=tgr_agg``
``make -C syn gl-quad-test``  ``tgr_agg``, with the four    ``tb_quad`` test, wrapper
                              ``tgr_top`` instances as RTL  ``dv/gl/tgr_agg.sv``
============================  ============================  =============================

The reset check of ``tgr_quad`` holds all five resets for 16 cycles and every
other input at a known, idle value with every lane ready. After release,
``o_cg_ready``, ``o_pready``, ``o_pslverr`` and ``o_lane_valid`` must be
known on each of the next 200 cycles. The lane blocks and the read data need
not be known. ``gl-agg`` runs the same check on ``tgr_agg`` alone. Its
instance side is held idle (no valid block, no raw lane) and its instance
resets follow the core reset, and ``o_raw_req`` is checked as well.

``gl-quad-test`` builds ``tb_quad`` with the netlist of ``tgr_agg`` in place
of ``rtl/tgr_agg.sv``, in the same way as ``gl-test``. The wrapper packs the
source blocks into the flat ``i_src_block`` port and unpacks ``o_lane_block``,
with element 0 in the top bits. The test is ``quad_mode_changes`` with seed
116 unless you set ``TEST`` and ``SEED``. Every check of the testbench
applies, because the lane probes of ``dv/quad/tb_quad_probe.sv`` are bound
into the RTL instances and the testbench reaches nothing inside ``tgr_agg``.
The concurrent assertions inside ``tgr_agg`` and its units are not part of
the netlist, so they are not checked. The unknown-output assertion of the
wrapper never fires in the two-state simulation, so unknown values are left
to the reset check.

With ``GL_QUAD_TOP=tgr_quad``, ``gl-quad-test`` builds the testbench around
the whole netlist with the wrapper ``dv/gl/tgr_quad.sv``. The netlist is
flat, so no ``tgr_top`` is left for the lane probes to be bound into. The
receiver of the bonded lanes and the comparison with the standalone
instances both read these probes, and the testbench checks that every chip
instance has one, so the test cannot pass on this netlist as it is.

The figures below were measured on release 1.1, with ``NUM_CORES=2`` and
three Verilator jobs, on a machine shared with other builds. Times come from
the scripts and memory is the peak resident size under GNU ``time -v``. The
synthesis of release 2.0 is given under Synthesis of ``tgr_quad``.

==========================================  ==============================  ==============================
Figure                                      Value                           Measured by
==========================================  ==============================  ==============================
Cells of ``tgr_quad``                       768,991 and 512 macros          ``make synth
                                                                            SYNTH_TOP=tgr_quad``
Synthesis of ``tgr_quad``                   29 min 57 s, 3.7 GB             ``make synth
                                                                            SYNTH_TOP=tgr_quad``
Cells of ``tgr_agg``                        65,620 and no macro             ``make -C syn unit-synth
                                                                            UNITS=tgr_agg``
Synthesis of ``tgr_agg``                    1 min 47 s, 0.5 GB              ``make -C syn unit-synth
                                                                            UNITS=tgr_agg``
Reset check, whole ``tgr_quad``             passed, 200 cycles known,       ``make -C syn gl-quad``
                                            119 s to compile, 90 s to run,
                                            7.7 GB
Reset check, ``tgr_agg`` alone              passed, 200 cycles known,       ``make -C syn gl-agg``
                                            5 s to compile, 8 s to run,
                                            0.6 GB
Build of ``tb_quad`` on ``tgr_agg``         247 to 286 s, 1.6 GB            ``make -C syn gl-quad-test``
``quad_mode_changes``, seed 116             passed, 232,762 checks, 11 s    ``make -C syn gl-quad-test``
``quad_mode_changes``, seeds 1, 2 and 3     passed, 255,491, 240,020 and    ``make -C syn gl-quad-test
                                            251,295 checks, 11 to 14 s      SEED="1 2 3"``
``quad_bonded_n4``, seed 104                passed, 303,294 checks, 12 s    ``make -C syn gl-quad-test
                                                                            TEST=quad_bonded_n4
                                                                            SEED=104``
==========================================  ==============================  ==============================

On release 2.0 with the repaired close age at a BCR, ``make -C syn gl-quad``
passed on the netlist of 821,210 cells (200 cycles known, 117 s to compile,
208 s in all, 8.2 GB). On the same tree ``make -C syn unit-synth
UNITS=tgr_agg`` gave 65,493 cells, and ``make -C syn gl-quad-test SEED="116 1
2 3" JOBS=2`` passed ``quad_mode_changes`` on all four seeds (247,688,
243,184, 224,293 and 251,811 checks, build 397 s, 16 to 23 s a seed), and
``make -C syn gl-quad-test TEST=quad_bonded_n4 SEED=104 JOBS=2`` passed with
288,797 checks (build 433 s). On release 2.0 with the repaired Enter
condition, before the close age was repaired, the same runs gave 249,193,
252,421, 232,468 and 255,917 checks and 304,649 checks.

To show that the test reads the netlist, one flop of lane 2 in a copy of the
netlist was given the data input of its neighbour (bit 34 of the lane
register took the input of bit 33), and ``gl_test.sh`` was run with the
settings of ``gl-quad-test`` and ``GL_NETLIST`` set to the copy. ``quad_mode_changes`` with seed 116 then failed 11,891
checks, the first at cycle 47 in the receiver of lane 2. This run is not a
make target.

The build of ``tb_quad`` around the whole netlist was tried with
``make -C syn gl-quad-test GL_QUAD_TOP=tgr_quad`` and stopped after 24 min,
with Verilator still converting the netlist and no C++ compiled yet. Its
resident size, sampled with ``ps``, had stayed near 7.8 GB. No test has been run on the whole netlist. Inside ``tgr_quad``, the
instances have run as a netlist only in the reset check of ``gl-quad``.

Not run
~~~~~~~

``tgr_top`` has not been laid out as a whole, so the balance of the
reference flops within 50 ps, hold across unit boundaries and the 150 ps
wire allowance are not checked. Only the smoke test has been run on the
synthesized netlist, without delays and before placement.

Aggregator
~~~~~~~~~~

``tgr_agg`` joins the lanes of the four instances in ``tgr_quad``. It is not
part of ``tgr_top``, but the flow takes it against the same clock, reference
flop and 30 % port budgets as the units of ``tgr_top``. At 65,620 cells
(``make -C syn unit-synth UNITS=tgr_agg``) it is above the 40,000 cells
under which every unit of ``tgr_top`` synthesizes, so it is laid out unit
by unit. Its six units are the last
entries of ``UNITS`` in ``syn/Makefile``, and ``make pnr`` takes them after
the ten units of ``tgr_top``:

=================  ===========================================================
Unit               Contains
=================  ===========================================================
``tgr_agg_in``     the two-block input stage of one source, with the staged
                   level
``tgr_agg_src``    the block FIFO, frame check and pass-through to the lane of
                   one source
``tgr_agg_merge``  the frame merge of the four sources
``tgr_agg_bond``   the bonded rounds, the lane commands and the four lane
                   output registers (``tgr_agg_lane``)
``tgr_agg_mode``   the mode controller
``tgr_agg_csr``    the register file
=================  ===========================================================

Only one ``tgr_agg_src`` is laid out, and its report stands for all four.
The four instances in ``tgr_agg`` differ only in ``SOURCE``, the source
number that they write into headers, service blocks and aborts. The four
``tgr_agg_in`` are identical, and one report also stands for all of them.
``tgr_agg`` as a whole is still a design of ``make -C syn unit-ports``,
``unit-timing`` and ``unit-synth`` (with ``PORT_UNITS=tgr_agg`` or
``UNITS=tgr_agg``), but it is not laid out.

``tgr_agg`` and its units, the entries of ``AGG_UNITS`` in
``syn/Makefile``, read ``syn/config_agg.mk`` instead of ``syn/config.mk``.
It includes ``syn/config.mk`` and replaces only ``VERILOG_FILES`` with the
sources of ``rtl/tgr_agg.f``, without the macro models. ``syn/config.mk`` is
left as it was, because it is one of the sources in the fingerprint of every
routed unit, and any change to it would make every committed port report
stale. The fingerprint of a unit of ``tgr_agg`` follows its instances
through ``rtl/tgr_agg.f`` and also covers ``syn/config_agg.mk``.
``syn/constraint.sdc`` serves ``tgr_agg`` unchanged. ``tgr_agg`` has no
macro, and its RTL does not depend on ``TGR_SMALL``.

``make -C syn unit-timing`` times the units in ``PORT_UNITS`` after ``make
-C syn unit-ports`` has synthesized them. It writes ``reports/1_timing.rpt``
with the worst setup slack at WC of four kinds of path (register to
register, input to register, register to output and input to output), the
worst path of each kind with its fanouts and nets, and the ten worst
register endpoints. The same figures follow after gate sizing. The target
stops when the unit has not been synthesized or a figure is missing. Like
the port report, the timing is taken before placement, without wire load
and with an ideal clock, and the ports are timed against the 30 % budgets.

Synthesis of ``tgr_agg``
^^^^^^^^^^^^^^^^^^^^^^^^

The figures below were measured on the RTL of ``tgr_agg`` before the input
stage (``tgr_agg_in``) was added, with the pass-through of the independent
path, and with ``NUM_CORES=2``. They have not been measured again with the
input stage. ``make -C syn unit-ports unit-timing PORT_UNITS=tgr_agg``
synthesized the design, wrote its port report and timed it, and ``make -C
syn unit-synth UNITS=tgr_agg`` and ``make -C syn tmr`` then read that
netlist.

====================================  ============  ==========================
Figure                                Value         Measured by
====================================  ============  ==========================
Cells                                 62,697        ``make -C syn unit-synth
                                                    UNITS=tgr_agg``
Flops                                 10,946        ``make -C syn unit-synth
                                                    UNITS=tgr_agg``
                                                    (``synth_stat.txt``)
Macros                                0             ``make -C syn unit-synth
                                                    UNITS=tgr_agg``
Worst slack, register to register     +1,277.4 ps   ``make -C syn unit-timing
                                                    PORT_UNITS=tgr_agg``
Worst slack, input to register        +790.4 ps     ``make -C syn unit-timing
                                                    PORT_UNITS=tgr_agg``
Worst slack, register to output       +1,157.9 ps   ``make -C syn unit-timing
                                                    PORT_UNITS=tgr_agg``
Worst slack, input to output          +578.6 ps     ``make -C syn unit-timing
                                                    PORT_UNITS=tgr_agg``
Worst slacks after sizing             unchanged     ``make -C syn unit-timing
                                                    PORT_UNITS=tgr_agg``
Voted registers                       3, each with  ``make -C syn tmr`` with
                                      3 copies of   ``TOP_DIR`` and
                                      one flop per  ``NETLIST`` set to the
                                      bit           design's build
====================================  ============  ==========================

The port slacks agree with ``reports/1_ports.rpt`` of ``make -C syn
unit-ports``. Gate sizing resized no gate and inserted no buffer. Most of
the flops are the 32-entry block FIFOs of the four ``tgr_agg_src``
instances. Before the independent path was made a pass-through into the lane
register, the same targets gave 63,116 cells, +1,247.7 ps from register to
register and +601.3 ps from input to output.

The worst paths of each kind are:

* Register to register: from bit 0 to bit 29 of a counter of
  ``tgr_agg_csr`` through its carry chain, 787.3 ps from the clock through
  12 gates.
* Input to register: from ``i_rst_n`` through 12 cells to the ready
  register of ``tgr_agg_bond`` (``o_ready``), 660.0 ps after the input
  budget. The flattened netlist does not name the logic on the way.
* Register to output: from the raw route register of ``tgr_agg_mode``
  (``o_raw_to_fifo``) through the ready logic of ``tgr_agg_src`` to
  ``o_src_ready``, 300.2 ps.
* Input to output: from ``i_rst_n`` through four buffers and two gates
  to ``o_src_ready``, 254.6 ps.

The paths from an input straight to an output are listed below. In
``tgr_quad`` they join the connections to the instances and to the register
decode into chains.

=================================================================  ===========
Input to output                                                    Worst slack
=================================================================  ===========
``i_rst_n`` to ``o_src_ready``                                     +578.6 ps
``i_rst_n`` to ``o_lane_valid``                                    +607.6 ps
``i_src_rst_n`` to ``o_src_ready``                                 +615.8 ps
``i_src_raw`` to ``o_src_ready``                                   +619.3 ps
``i_rst_n`` to ``o_raw_req``                                       +629.6 ps
``i_psel``, ``i_penable``, ``i_pwrite``, ``i_presetn`` to          +691.0 ps
``o_prdata``
``i_psel``, ``i_penable``, ``i_pwrite``, ``i_presetn`` to          +703.0 ps
``o_pslverr``
``i_presetn`` to ``o_pready``                                      +811.8 ps
=================================================================  ===========

``o_pready`` has no path from a register, and ``i_pprot`` reaches nothing.
No path runs from ``i_src_valid`` or ``i_src_block`` to an output, because a
block bound for a lane is taken into the lane output register of
``tgr_agg_bond``.

Layout of ``tgr_agg``
^^^^^^^^^^^^^^^^^^^^^

Each unit of ``tgr_agg`` was laid out alone at full size with ``make pnr``,
from the sources in the fingerprint of its port report, which are those
committed with this document. ``tgr_agg_src`` was laid out with
``NUM_CORES=2`` after the input stage was added, and ``tgr_agg_in`` and
``tgr_agg_mode`` with ``NUM_CORES=3`` after the quiet count of the stage,
``tgr_agg_in`` once more with ``NUM_CORES=4`` after the fix of its hidden
head.
The change to ``tgr_agg_mode`` is in an assertion only, and its figures came
out as before. The columns are those of Layout of units,
and the figures come from ``make pnr`` and from ``make -C syn pnr-sta``,
which ``make pnr`` calls on each unit.

=============  ======  ======  ==========  =================  =========  ========  ===========  ========  ============  ====================  ========  ======
Unit           Cells   Macros  Core area   Router violations  Setup WC   Hold WC   Setup BC     Hold BC   Hold buffers  Reference latency WC  Skew BC   Result
=============  ======  ======  ==========  =================  =========  ========  ===========  ========  ============  ====================  ========  ======
tgr_agg_in     966     0       264 um2     0                  +893.8 ps  +43.8 ps  +1,200.4 ps  +21.1 ps  70            108.8 ps              8.9 ps    passed
tgr_agg_src    13,204  0       4,315 um2   0                  +400.3 ps  +42.8 ps  +660.2 ps    +12.7 ps  223           163.3 ps              16.2 ps   passed
tgr_agg_merge  1,063   0       187 um2     0                  +337.3 ps  +38.3 ps  +612.9 ps    +20.1 ps  76            90.5 ps               6.2 ps    passed
tgr_agg_bond   8,321   0       2,696 um2   0                  +341.3 ps  +42.1 ps  +755.7 ps    +15.0 ps  356           137.5 ps              18.7 ps   passed
tgr_agg_mode   407     0       90 um2      0                  +986.3 ps  +40.4 ps  +1,242.3 ps  +19.8 ps  38            80.1 ps               8.0 ps    passed
tgr_agg_csr    3,408   0       1,074 um2   0                  +471.9 ps  +40.6 ps  +666.3 ps    +18.3 ps  36            144.6 ps              13.9 ps   passed
=============  ======  ======  ==========  =================  =========  ========  ===========  ========  ============  ====================  ========  ======

The worst setup path at WC runs from an input in every unit: in
``tgr_agg_in`` from ``i_ready`` to an entry register, in ``tgr_agg_src``
from ``i_block`` to a FIFO slot, in ``tgr_agg_merge`` from
``i_head_valid`` to ``o_pop``, in ``tgr_agg_bond`` from ``i_ind_valid`` to a
stage register, in ``tgr_agg_mode`` from ``i_src_raw`` to the command
register and in ``tgr_agg_csr`` from ``i_presetn`` to ``o_pslverr``. The
reference latencies at WC range from 80.1 ps to 163.3 ps, and the top-level
tree of ``tgr_quad`` must bring them within 50 ps of one another and of the
units of the four instances.

Not run for ``tgr_agg``
^^^^^^^^^^^^^^^^^^^^^^^

``tgr_agg`` is not laid out as a whole, so the balance of the reference
flops of its units, hold across their boundaries and the wire allowance are
not checked. The APB decode and read mux of ``tgr_quad`` join chip ports to
the register files and no unit to another, and ``syn/boundary.py`` has no
chip output as a load, so these paths are not checked either.
