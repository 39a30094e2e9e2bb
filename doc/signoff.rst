=====================
Alberta-PTW sign-off
=====================

Sign-off is at 3.0 ns on the ASAP7 PDK. Each layout is placed
and routed by the OpenROAD flow scripts, timed at the slow (``WC``) and fast
(``BC``) corners, and its routed netlist is proved equal to the RTL. The
synthesized netlist of the whole block also runs a top-level test and a reset
from unknown register values in the simulator. The tools behind each step
and their versions are listed in ``tools/README.rst``.

Layout unit by unit
===================

The whole block synthesizes to about 990,000 cells, because every RAM
wrapper is built from flops until the arrays are mapped to the PDK's macros.
That is far beyond a layout that the flow can finish here, so the block is
laid out unit by unit, with the units of ``alb_top`` as the tops. Every unit
is laid out from the same config (``syn/pnr/config.mk``) and the same
constraints (``syn/alb_top.sdc``), with ``PNR_UNIT`` naming the unit.

The walk cache and the walk engine are too large for a layout at the full
size, so they are laid out at a reduced parameter set. The define
``ALB_LAYOUT_REDUCED`` selects it in ``rtl/include/alb_params.vh``, and every
dependent width and count follows from the sizes below. Only the unit
synthesis of the layout flow sets the define, for the units listed in
``syn/pnr/reduced_units.txt``, and the reference of the equivalence check is
elaborated with it too. ``make synth`` never sets it, and with the define
unset the elaborated design is the same as without the define block.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Size
     - Full
     - Reduced
   * - Walk contexts (``ALB_WALK_N``)
     - 16
     - 8
   * - Walk-cache ways per set (``ALB_WC_WAYS``)
     - 8
     - 4
   * - Walk-cache entries (8 partitions of 4 sets)
     - 256
     - 128
   * - Pool slots of the record of consumed lines (``ALB_REC_POOL_N``)
     - 256
     - 128
   * - Record slots, one per walk beside the pool
     - 272
     - 136

The simulations of ``make test`` run at the full size. ``make test-reduced``
sets the define and runs the unit tests of the walk cache and the walk engine
and a set of top-level runs at the reduced size in both simulators, with
every checker bound (see the test plan). That size has its own limit. Its
128 pool slots are fewer than the 250 that the worst hashed walk needs, so
the walk engine laid out here cannot guarantee that such a walk finishes.

A unit enters the layout when its layout and the proof of its routed netlist
finish in well under an hour. Every unit below 50,000 cells does, and so does
``alb_pending``, although its flop arrays put it above 120,000 cells.
Synthesis times ideal clocks before any repair, so a small miss there can be
met after layout. The command queue misses by 111 ps, the line buffer by
101 ps and the pending buffer by 542 ps in synthesis, and all three meet the
clock after layout. The walk engine misses by 381 ps, on paths from an
input to the line buffer's request that its port budgets leave 520 ps for
(see Constraints). The walk cache and the walk engine are laid out by ``make
pnr-UNIT PNR_UNITS=UNIT`` at the reduced size, and are not in the default
``PNR_UNITS``, because the walk engine misses the clock and their layouts and
proofs take about 20 minutes each. The cell counts come from the same unit
synthesis, which ``make pnr-UNIT PNR_UNITS=UNIT`` runs ahead of the layout.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Unit
     - Cells after synthesis
     - Layout
   * - ``alb_intake``
     - 1,579
     - Laid out.
   * - ``alb_snoop``
     - 1,337
     - Laid out.
   * - ``alb_regs``
     - 2,105
     - Laid out.
   * - ``alb_faultq``
     - 16,827
     - Laid out. Its latest path runs from the registers' ring head
       (``rg_fq_head``) to the page-request room (``fq_pb_prq_room``), and
       meets the clock with 49 ps to spare at WC.
   * - ``alb_cmdq``
     - 14,485
     - Laid out.
   * - ``alb_axi_master``
     - 15,702
     - Laid out.
   * - ``alb_ctx_cache``
     - 27,039
     - Laid out. The 64 by 200 bit context array is in four
       ``fakeregfile_64x64`` macros.
   * - ``alb_line_buf``
     - 42,528
     - Laid out. The four 32 by 128 bit data banks are in 12
       ``fakeregfile_32x46`` macros. Synthesis reports a worst slack of
       -101 ps, with ideal clocks and before any repair, and the routed
       layout meets the clock with 327 ps to spare.
   * - ``alb_pending``
     - 126,278
     - Laid out at 50% utilization. 64 entries with their per-request
       state are held in flops, and the unit has no array that a macro can
       take. Synthesis reports a worst slack of -542 ps, and the routed
       layout meets the clock with 20.1 ps to spare.
   * - ``alb_walk_cache``
     - 136,643 (reduced)
     - Laid out at the reduced size. The 128 by 55 bit payload is in one
       ``fakeregfile_128x64`` macro, and the 128 entries' tags, compares
       and links are flops and gates. At the full size it synthesizes to
       311,192 cells.
   * - ``alb_walk_engine``
     - 179,914 (reduced)
     - Routed at the reduced size with no router violation and proved
       equal, but 20.8 ps short of setup at WC, with setup at BC and
       hold met. The record of consumed lines (136 slots
       of a 50-bit line address) is held in flops. At the full size it
       synthesized to 446,335 cells, from earlier RTL.

Constraints
===========

One SDC serves synthesis and layout. Times are in picoseconds, the unit of
the ASAP7 libraries.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 3000
     - ``clk``
   * - Clock uncertainty, setup
     - 100
     - ``clk``
   * - Clock uncertainty, hold
     - 20
     - ``clk``
   * - Input delay, maximum and minimum
     - by unit, see below
     - every input but ``clk``, ``rst_n`` included
   * - Output delay, maximum and minimum
     - by unit, see below
     - every output
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``clk``
   * - Load
     - 2.0 fF
     - every output

Each unit has its own port delays, in a table of the SDC that is chosen by
the unit's name (``DESIGN_NAME``). ``make synth`` times the whole block with
900 ps and 50 ps at its ports. A unit port that is also a port of the block
(``cl_``, ``m_axi_``, ``snp_``, ``apb_`` and ``irq_``) keeps the block's
figures, because the unit figures describe only paths between units. The line
buffer reads the R channel's ports directly, so its R-beat decisions are
timed from 900 ps.

The maximum input delay of a unit is the latest arrival at its inputs, and
its maximum output delay the longest time that the loads of its outputs take
after them. Both are measured on the 20,000 worst endpoints of the block's
synthesis where a path crosses from one unit to another, and rounded up to
10 ps. The block's synthesis moves logic across the unit borders, so the
delay of logic that sits between two units in the netlist is split evenly
between them. A figure that rests on fewer than 12 crossing paths, or that
is below 900 ps, is not used, and the unit keeps 900 ps, which is not a
measured budget. The minimum input delay of every unit is 150 ps, which
stands for the clock latency of the flops that launch into it. At the fast
corner the walk cache's clock tree reaches its leaves in about 165 ps. With
50 ps, the hold repair of the full-size walk engine padded inputs against a
launch earlier than any real one and did not converge.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - Input max
     - Input min
     - Output max
     - Output min
   * - ``alb_top`` (``make synth``)
     - 900
     - 50
     - 900
     - 50
   * - ``alb_walk_engine``
     - 900, by family
     - 150
     - 900, by family
     - 50
   * - ``alb_faultq``
     - 900
     - 150
     - 1,450
     - 50
   * - ``alb_pending``
     - 900
     - 150
     - 1,470
     - 50
   * - every other unit
     - 900
     - 150
     - 900
     - 50

The budgets of the walk engine, laid out on the RTL of this release, come
from ``make synth`` on that RTL (commit ``3f41a48``, 972,961 cells, worst
slack -14 ps). On that synthesis the fault queue gives 1,473.3 ps at its
outputs on 8,475 paths into the pending buffer, the walk engine 694.0 ps at
its inputs on 6 paths from the walk cache and the line buffer 693.0 ps on
66, both below the floor, and the walk cache 1,430.0 ps at its outputs, so
the walk engine keeps 900 ps on every port. The line buffer was laid out
under the same floor from the synthesis of commit ``5e7dc7c`` (971,514
cells, worst slack +20 ps), whose line buffer is that of this release and
gave 704.4 ps on 66 paths.
The intake and the fault queue were laid out under the budgets of ``make
synth`` on the RTL of commit ``b5790f9`` (966,874 cells, worst slack
-66 ps), on which the fault queue gave 1,444.0 ps at its outputs on 8,450
paths, hence its 1,450 ps, and their RTL has not changed since. Those of the other units come from ``make synth`` on the RTL of
commit ``409f903`` merged with ``2eb1ed3`` (985,483 cells, worst slack
-376 ps), which holds the restructured R-beat cycle and the rewritten fault
queue, and their layouts were made under them. You can derive them again
from the netlist of ``make synth`` with the two commands that
``tools/README.rst`` gives. The figures measured on that earlier synthesis
are listed below, with the crossing paths behind each.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - Input figure
     - Paths in
     - Output figure
     - Paths out
   * - ``alb_faultq``
     - none
     - 0
     - 1,442.5
     - 2,672
   * - ``alb_pending``
     - 858.5
     - 2,672
     - 1,464.2
     - 479
   * - ``alb_line_buf``
     - 1,115.0
     - 124
     - none
     - 0
   * - ``alb_walk_cache``
     - 822.1
     - 59
     - none
     - 0

Of the crossing paths, 2,672 run from the fault queue into the pending
buffer, and 123 from the pending buffer's dispatch (``sk_rd_q``) into the
registers of the line buffer's request stage, through walk-engine logic that
synthesis moved to the top level.

The walk engine's ports are budgeted by family, a family being the ports
that the unit shares with one other unit. A single budget for the unit gives
a path from one neighbour to another the period less the worst input and
the worst output of the whole unit, which no path of the block needs. The
SDC's second table (``port_families``) holds the families, and the unit's
own row then applies only to ``rst_n``. The figures come from ``make synth``
on the RTL of commit ``3f41a48``, measured on the same 20,000 endpoints with
the same rounding and floor, and the second table that ``unit_budgets.py``
prints gives them. Among those endpoints no path leaves the walk engine, and
6 enter it from the walk cache, with 694.0 ps at the border, below the
floor, so every family keeps 900 ps. On the synthesis of the RTL of commit
``e4a89ed``, 61 paths left the walk engine for the line buffer's request
stage and needed 1,477.5 ps after the border.

.. list-table::
   :header-rows: 1
   :widths: 28 32 20 20

   * - Family of ``alb_walk_engine``
     - Ports
     - Input max
     - Output max
   * - line buffer
     - ``lb_we_*``, ``we_lb_*``
     - 900
     - 900
   * - pending buffer
     - ``pb_we_*``, ``we_pb_*``
     - 900
     - 900
   * - walk cache
     - ``wc_we_*``, ``we_wc_*``
     - 900
     - 900
   * - memory master
     - ``ax_we_*``, ``we_ax_*``
     - 900
     - 900
   * - command queue
     - ``cq_inv_*``, ``we_cq_*``
     - 900
     - 900
   * - snoop unit
     - ``sn_we_*``
     - 900
     - none

Every family keeps the minima of 150 ps at the inputs and 50 ps at the
outputs.

Two limits of these budgets must be kept in mind. A unit's maxima apply to
every port of the unit or of the family, so an input-to-output path of a
unit is left the period less both of them. In the walk engine, a path from
the answer of the line buffer or the walk cache to the next line-buffer
request (``we_lb_req_*``) or to the walk-cache lookup (``we_wc_lk_*``) is
left 1,200 ps, because no crossing path gives those inputs a figure above
the floor of 900 ps, although such a path in the block starts at a register
of the line buffer or the walk cache. Also, a path
that starts at a block port is not counted. The R-beat paths now start at
the R channel's ports, and synthesis puts the line buffer's decisions of the
beat's cycle between those ports and the walk engine at the top level, so
312 of the 20,000 endpoints, among them the worst of the block (``m_axi_rid``
to the walk engine's check pick), give no figure. The split of that path
between the line buffer (``lb_we_take_s0``) and the walk engine is not
measured, and only the block's synthesis times it.

The hold uncertainty is kept below the setup uncertainty because a hold
check launches and captures on the same clock edge, so jitter does not
reduce it. With 100 ps for hold, every input port needed about 100 ps of
delay buffers, more than the hold repair is allowed to add.

The reset is unbuffered before placement, so only data pins are timed
until then. The SDC makes ``rst_n`` a false path, and the layout takes that
exception back before clock tree synthesis (``syn/pnr/time_reset.tcl``, the
flow's ``PRE_CTS_TCL``). From then on the recovery and removal checks of
every reset flop are timed and repaired at both corners.

RAM macros
==========

The macros that a layout may hold are listed, one name a line, in
``syn/pnr/macros.txt``. The config turns the list into ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``, the same Liberty file serves both corners, and the unit
synthesis reads the same files, so a wrapper that instantiates a macro needs
no change to the flow. Macros get a halo of 2 um (``MACRO_PLACE_HALO = 2 2``),
and ``GDS_ALLOW_EMPTY = fake.*`` lets the GDS merge pass over macros that have
a LEF and no layout. A macro that is added to the PDK is added to the list.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Family
     - Sizes (words by bits)
   * - ``fakeregfile`` (1R1W)
     - 32x46, 64x64, 128x64
   * - ``fakeram7`` (one port)
     - 64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256, 2048x39
   * - ``fakeram`` (one port)
     - 32x46, 64x20, 64x22, 256x64, 256x128, 512x8

Floorplan
=========

The die is sized from the cells at a core utilization of 40% with a
placement density of 0.60. Several units have more port bits than cells
(``alb_intake`` has 1,714 port bits and about 1,600 cells), so pins are
placed on every routing track of M4 and M5 (``PLACE_PINS_ARGS``).

The walk cache's payload macro is placed by hand (``syn/pnr/place_macros.tcl``,
the flow's ``MACRO_PLACEMENT_TCL``). The macro has all its pins on M4 along
one edge. The macro placer had put it against the bottom edge of the die,
where its pin edge met the port pins, and the router left 25 violations
there and in a spot short of tracks. The script stands the macro at 65% of
the core's width and centred in height, unturned, so that its pin edge faces
the core and no die edge. It also puts the pin edge 17 nm to the right of an
M5 track, between two tracks. A run with an M5 track over the pins left 270
spacing and end-of-line violations along the pin edge, and nowhere else.

The walk engine is placed at 50% utilization and a placement density of
0.65, and its hold is repaired with a margin of 30 ps
(``HOLD_SLACK_MARGIN``). The pending buffer is placed at the same
utilization and density.

Running the layouts
===================

::

    make -j2 pnr

This synthesizes each unit of ``PNR_UNITS``, lays it out, proves its routed
netlist equal to the RTL, and then runs ``make pnr-check``. With ``-j2`` two
layouts run at once, each on two cores (``PNR_CORES``). ``make pnr-intake``
runs one unit. The flow's files go to ``build/pnr/flow`` and the logs to
``build/pnr/logs``.

``make pnr-check`` reads the reports of every unit of ``PNR_UNITS`` and
prints one line per layout with its cells, area, and worst setup and hold
slack at both corners. It fails when a report or a section is missing, a net
is unrouted, the router reports a DRC violation, or a slack is negative.

Gate-level runs
===============

``make gate-sim`` runs the top-level test ``smoke`` (``GATE_TEST`` and
``SEED`` choose another) on ``build/synth/alb_top_synth.v``, which ``make
synth`` writes, with the PDK's cell models and without timing. ``make
gate-xstart`` starts the same netlist with every register unknown, holds
``rst_n`` low for four cycles with the inputs idle, and then checks for 32
cycles that every valid, ready and interrupt output is known. The testbench
is ``syn/gate/alb_xstart_tb.sv``.

Results
=======

The cells, area and slack of each layout are in the results of the README.
``make pnr-check`` prints them from each unit's ``6_signoff.rpt``, which also
counts the failing setup endpoints of each corner, their total slack and the
worst 20 paths. The context cache holds its payload in four
``fakeregfile_64x64`` macros, and the line buffer its data banks in 12
``fakeregfile_32x46`` macros. The hold repair of the pending buffer adds
about 10,200 delay buffers, 8,859 after clock tree synthesis and 1,360 after
global routing, most of them on paths that start at a register.

Each routed netlist is proved equal to its RTL with free registers, the
reference powering up in whatever state serves, and the netlist must agree
with every value that the RTL leaves open. The memory master's proof stayed
undecided while its 17-entry write-response FIFO left the read past its last
entry open. The FIFO now reads zero there, and the proof passes.

The walk cache at the reduced size routes with no violation with the macro
placed by hand, and its routed netlist is proved equal to its RTL,
elaborated with the same define.

Every layout is of the RTL of commit ``3f41a48``, which is that of this
release. The walk engine was laid out from commit ``383fa2a``, which holds
that RTL and the budgets above, the line buffer from ``fdb8052``, and the
intake and the fault queue from commit ``1ea3f4a``. The pending buffer, the
memory master and the command queue were laid out from ``cab3084``, the
context cache from ``057916e``, the registers from ``75e6b76`` and the other
units from ``2eb1ed3``, and each of these holds the unit's RTL as
``3f41a48`` has it.

The walk engine at the reduced size routes with no violation, and its
routed netlist is proved equal to its RTL, but it misses setup at WC. It
lays out to 234,188 cells and misses by 16.8 ps at WC, with 49 failing
endpoints and a total negative slack of -0.31 ns. It meets setup at BC with
539.0 ps to spare, and hold with 51.5 ps at WC and 25.8 ps at BC. The worst
paths that the layout reports run from an input to an output in the same
cycle, from the line buffer's answer (``lb_we_rsp_valid``) to the walk-cache
lookup of the next stage (``we_wc_lk_vmid``, ``we_wc_lk_s2root``), which the
budgets leave 1,200 ps for. In the block the answer comes from registers of
the line buffer and the walk cache registers every lookup input
(``wc_lk1_*``) as it arrives, and the block's synthesis lists no path from
the line buffer through the walk engine among its 20,000 worst endpoints, so
the miss comes from the floor of 900 ps at the walk engine's ports rather
than from its logic. On the RTL of commit ``5e7dc7c``, which differs in one
gate, the layout missed the same paths by 60.4 ps, and a second layout of
that RTL with a setup margin of 40 ps in the timing repair
(``SETUP_SLACK_MARGIN``) by 86.1 ps, so the settings of ``syn/pnr/config.mk``
stay. The record loads its one snoop line register, and nothing else, from
the snoop input, and hold is met there.

The repair during global routing runs in this unit, with a hold margin of
30 ps. It had been skipped because detailed routing stopped after it when
the full-size walk engine missed the clock by over a nanosecond.

On the RTL of commit ``e4a89ed`` with one budget for the whole unit
(1,120 ps at the inputs and 1,710 ps at the outputs, which leaves 70 ps from
an input to an output) and no repair during global routing, the layout
missed setup by 1,128.4 ps at WC and 541.2 ps at BC and hold by 11.7 ps at
WC, on the record's copies of the snoop line loaded from the unit's input.
With the family budgets of that RTL's synthesis (1,480 ps at the outputs to
the line buffer) and the repair, it missed setup by 152.0 ps at WC and met
BC and hold. Under one budget the RTL of commit ``d22c644`` missed setup by
1,111.7 ps at WC and 509 ps at BC.

The pending buffer's latest paths run from an input to an output, from the
page-request limit (``rg_pb_prq_limit``) through the stall decision to the
record address (``pb_fq_rec_addr``). They are about 590 ps of logic, and the
budget of 900 ps at the input and 1,470 ps at the output leaves them 530 ps,
although in the block the limit comes from a register of the registers unit
and the address goes straight to a register of the fault queue. At 40%
utilization the layout missed them by 55.9 ps at WC, with every path that
starts or ends at a register met. At 50% utilization and a placement
density of 0.65 it meets them with 2.3 ps to spare (the RTL of commit
``e4a89ed``, 20.1 ps on that of ``f1a3547``).

On the synthesized netlist of the whole block from the RTL of commit
``3f41a48`` (972,961 cells with 18 register-file macros, run with the macro
models), ``make gate-sim`` passes ``smoke`` with seed 1 (64 responses
checked, no error),
and ``make gate-xstart`` finds every handshake and interrupt output known in
reset and for the 32 cycles after it. On the netlist of commit ``b7232ed``,
with ``rst_n`` never asserted, the same testbench reported unknown outputs
and failed, as it should. That check was not run on this netlist.
