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

The whole block synthesizes to about 914,000 cells, because every RAM
wrapper is built from flops until the arrays are mapped to the PDK's macros.
That is far beyond a layout that the flow can finish here, so the block is
laid out unit by unit, with the units of ``alb_top`` as the tops. A reduced
parameter set is not possible without a switch in the product. The sizes
are localparams of the include files, which the units declare in their
bodies, so no parameter override reaches them. Every unit is laid out from
the same config (``syn/pnr/config.mk``) and the same constraints
(``syn/alb_top.sdc``), with ``PNR_UNIT`` naming the unit.

A unit enters the layout when its layout and the proof of its routed netlist
finish in well under an hour. Every unit below 40,000 cells does, and so does
``alb_pending``, although its flop arrays put it above 40,000 cells. Synthesis times ideal clocks before any repair, so a
small miss there can be met after layout. The line buffer misses by 59 ps
and the pending buffer by 191 ps in synthesis, and both meet the clock after
layout. The walk cache and the walk engine are laid out by ``make pnr-UNIT
PNR_UNITS=UNIT`` but are not in ``PNR_UNITS``, because neither layout is
clean yet (see the known issues of the README). The cell counts come from the
same unit synthesis, which ``make pnr-UNIT PNR_UNITS=UNIT`` runs ahead of the
layout.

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
     - 1,654
     - Laid out.
   * - ``alb_faultq``
     - 13,597
     - Laid out.
   * - ``alb_cmdq``
     - 14,410
     - Laid out.
   * - ``alb_axi_master``
     - 15,721
     - Laid out.
   * - ``alb_ctx_cache``
     - 26,971
     - Laid out. The 64 by 199 bit context array is in four
       ``fakeregfile_64x64`` macros.
   * - ``alb_line_buf``
     - 24,478
     - Laid out. The four 32 by 128 bit data banks are in 12
       ``fakeregfile_32x46`` macros. Synthesis reports a worst slack of
       -59 ps on the input path from ``ax_lb_r_tag`` to
       ``lb_we_beat_valid``, with ideal clocks and before any repair, and
       the routed layout meets the clock with 299 ps to spare.
   * - ``alb_pending``
     - 106,228
     - Laid out. 64 entries with their per-request state are held in
       flops (22,647 registers), and the unit has no array that a macro can
       take. Synthesis reports a worst slack of -191 ps on the path from
       ``rg_pb_ctx_base`` to ``pb_fq_rec_addr``, and the routed layout
       meets the clock with 175 ps to spare.
   * - ``alb_walk_cache``
     - 311,192
     - Laid out with 25 router violations left. The 256 by 55 bit payload
       is in two ``fakeregfile_128x64`` macros, and the 256 entries' tags,
       compares and links are flops and gates.
   * - ``alb_walk_engine``
     - 446,335
     - Laid out up to clock tree synthesis. It misses 3.0 ns by 1,432 ps in
       synthesis, and the record of consumed lines (272 slots of a 50-bit
       line address) is held in flops.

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
     - 900 and 50
     - every input but ``clk``, ``rst_n`` included
   * - Output delay, maximum and minimum
     - 900 and 50
     - every output
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``clk``
   * - Load
     - 2.0 fF
     - every output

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
about 27,700 delay buffers, most of them on paths that start at a register.
The repair after clock tree synthesis stops at its buffer limit, and the
repair after global routing clears the rest.

Each routed netlist is proved equal to its RTL with free registers, the
reference powering up in whatever state serves, and the netlist must agree
with every value that the RTL leaves open. The memory master's proof stayed
undecided while its 17-entry write-response FIFO left the read past its last
entry open. The FIFO now reads zero there, and the proof passes.

The walk cache is laid out from the same config as the nine units. A run
with a lower placement density and a wider macro halo left more router
violations, not fewer. The walk engine is laid out at 50% utilization and a
placement density of 0.65, to shorten the wires of its failing paths, and
without the repair during global routing.

On the synthesized netlist of the whole block from the RTL of commit
``fcab0f1`` (965,179 cells with 18 register-file macros, run with the macro
models), ``make gate-sim`` passes ``smoke`` with seed 1 (64 responses
checked, no error),
and ``make gate-xstart`` finds every handshake and interrupt output known in
reset and for the 32 cycles after it. With ``rst_n`` never asserted, the same
testbench reports unknown outputs and fails, as it should.
