=============================
Alberta-PTW microarchitecture
=============================

Alberta-PTW is built as a set of units joined at ``alb_top``. Every unit is a
Verilog-2005 module with the ``alb_`` prefix and takes its widths, field
positions and encodings from the shared include files in ``rtl/include``
(``alb_params.vh``, ``alb_fields.vh`` and ``alb_regs.vh``). Because those
localparams are declared inside each module body, the modules use the
non-ANSI port style. The block has one clock (``clk``) and one active-low
asynchronous reset (``rst_n``), and every control flop is reset.

This document describes how the units work and how they talk to each other.
What is seen at the block's ports is defined in the interface specification.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Unit
     - Modules
     - Contents
   * - Request intake
     - ``alb_intake``
     - 16 request ports, outstanding-request count and limit per client,
       weighted round-robin, one acceptance per cycle
   * - Pending buffer
     - ``alb_pending``, ``alb_rsp_port``
     - 64 entries from acceptance to response, dispatch queue and pipeline,
       joins, per-request permission check, 16 credit-based response ports,
       INVAL turn-back of unsent results
   * - Context cache
     - ``alb_ctx_cache``
     - 64 fully associative entries, 4 context fetches, context checks,
       source line per entry
   * - Walk cache
     - ``alb_walk_cache``, ``alb_wc_entry``, ``alb_wc_pins``
     - 256 entries in 8 partitions of 4 sets by 8 ways, parallel lookup of
       one stage, parent links with cascading invalidation, pins per walk
   * - Walk engine
     - ``alb_walk_engine``, ``alb_walk_ctx``, ``alb_walk_links``,
       ``alb_radix_step``, ``alb_walk_record``
     - 16 walk contexts with second-stage sub-walks, one shared step
       pipeline, PTE checks of both stages, walk-cache fills and links,
       A/D update, record of consumed lines and replay
   * - Table-line buffer
     - ``alb_line_buf``
     - 32 lines of 64 bytes, one fill per line, critical-beat delivery,
       poisoning
   * - Memory master
     - ``alb_axi_master``
     - AXI4 master with 32 read IDs, AtomicCompare, plain writes, hazard
       hold
   * - Register file
     - ``alb_regs``
     - APB4 slave with every software-visible register
   * - Common
     - ``alb_fifo``, ``alb_rr_arb``, ``alb_wrr_arb``, ``alb_rr_tree``,
       ``alb_ram_1p``, ``alb_ram_1r1w``
     - FIFO, arbiters and RAM wrappers

The snoop unit, command queue processor, fault queue and hashed walker are
not built yet. Their inputs to the other units are held idle at the top
level, and the top-level ports of the snoop and shootdown interfaces are held
in a defined idle state (``snp_ac_ready``, ``snp_cr_valid`` and
``cl_sd_valid`` low).

Signal names
============

A signal between units carries the prefix of the unit that drives it and then
the prefix of the unit that receives it: ``in_`` (intake), ``pb_`` (pending
buffer), ``cc_`` (context cache), ``wc_`` (walk cache), ``we_`` (walk engine),
``lb_`` (line buffer), ``ax_`` (memory master), ``rg_`` (registers), and for
the units to come ``sn_`` (snoop), ``cq_`` (command queue) and ``fq_`` (fault
queue). For example ``pb_cc_lk_valid`` is driven by the pending buffer into
the context cache. Per-walk and per-client vectors are packed, with index
``i`` at ``[i*W +: W]``. A ``_valid`` without a ``_ready`` is always taken by
the receiver.

Interfaces between units
========================

Intake to pending buffer
------------------------

The intake registers the accepted request and presents it on ``in_pb_*`` in
the cycle after the handshake. ``pb_in_full`` is registered, and while it is
low the pending buffer can always take one allocation. ``pb_in_rsp_sent``
carries one bit per client whose response left in that cycle, which returns a
request credit to the intake.

Pending buffer to context cache
-------------------------------

A lookup (``pb_cc_lk_*``) is answered exactly two cycles after it was
accepted, with one of four statuses:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Status
     - Meaning
   * - HIT
     - The context bundle (``ALB_CTXB_W`` bits, beat 1 bits 70:0 above beat
       0) comes with the answer.
   * - MISS
     - The entry is parked. A fill notice for that context ID
       (``cc_pb_fill_*``) always follows the MISS answer.
   * - FAULT
     - Context fault at once (context ID beyond ``CTX_NUM``).
   * - RETRY
     - Look up again later (no fetch slot, or a race with a fill or an
       invalidation).

A fill notice with ``fault`` clear sends every parked entry of that context
back to dispatch. With ``fault`` set they are answered with a context fault.

Pending buffer to walk engine
-----------------------------

Dispatch starts a walk in a free walk context (``we_pb_free``, registered) and
passes the request, the context bundle and the line of the context entry
(``pb_we_start_*``). A request for the same context and 4 KiB page as an open
walk (``we_pb_open``) joins it with ``pb_we_join_*``. The walk engine answers
``we_pb_join_ok`` in the same cycle and refuses a join to a walk that checks
its leaf in that cycle. The pending buffer keeps its own copy of each walk's
context ID and page, so it also sees a walk that it started one cycle before.

Every started walk ends with one result on ``we_pb_res_*``. A DONE result
carries the walk-level fault or the leaf (PPN of the requested 4 KiB page,
size, span, first-stage and second-stage leaf bits). A REDO result sends every
attached request back to the dispatch queue. Each attached request then gets
its own check of access type, privilege, A and D against the leaf bits.

A fault that the walk finds after its first-stage leaf was checked (in the
final second-stage walk, on an AtomicCompare, or on the width of the final
GPA) is sent with the first-stage leaf bits in ``perm``, whose ``V`` is set.
Every other fault has ``perm`` zero. The pending buffer gives the walk fault
only to requests that pass the first-stage check, and a page fault to the
others, because the first-stage check comes first.

The fields for the fault record are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value on a fault
   * - ``we_pb_res_level``
     - Level of the PTE that failed, in the stage that failed, or 0 for a
       GPA outside the second-stage width
   * - ``we_pb_res_s2``
     - The fault was found in a second-stage walk
   * - ``we_pb_res_gpa``
     - With ``we_pb_res_s2`` set, the GPA being translated: the first-stage
       PTE address during a table fetch, the final page with bits 11:0 zero
       otherwise
   * - ``we_pb_res_addr``
     - Physical address of the PTE that failed its check or whose read or
       AtomicCompare failed, or 0

Walk engine to walk cache
-------------------------

A lookup names the stage, the tag fields (ASID, VMID, root, mode, and for
stage 1 the second-stage mode and root) and the address, and is answered
exactly two cycles later with the deepest hit: the level of the table the
pointer leads to, its PPN and the entry index. A fill names the partition,
the tag fields, the next table PPN, the source line of the PTE and the parent
index, and is answered exactly two cycles later with its own index or a drop.
Hit and filled entries are pinned for the walk until ``we_wc_rel_*``. When an
entry that a walk pinned is invalidated, the walk's bit of ``wc_we_replay``
pulses and the walk restarts from its walk-cache lookup.

Walk engine to line buffer
--------------------------

Each step sends the 8-byte aligned PTE address (``we_lb_req_*``). The answer
comes exactly two cycles later and is HIT with the PTE, WAIT or RETRY. A
waiting walk is named in ``lb_we_beat_walks`` when the beat holding its PTE
arrives, and takes the 64-bit half given by bit 3 of its PTE address. A walk
told RETRY (no line could be allocated) issues its step again after
``lb_we_retry_wake``.

Memory master
-------------

The line buffer, the context cache and the command queue each have a read
port (address and a local tag) and receive their beats with the beat index,
``last`` and ``err``. Line reads are 4-beat WRAP bursts from the beat holding
the PTE. Context and command fetches are INCR bursts from the start of the
line. The walk engine has an AtomicCompare port and the command and fault
queues have plain write ports. Every AtomicCompare response also invalidates
the line in the line buffer (``ax_lb_inv_*``).

Pipelines
=========

Request intake
--------------

In the cycle of the handshake a client is eligible while its request is
valid, its outstanding count is below its limit, ``pb_in_full`` is low and
the block is out of reset. The weighted round-robin grants one client, and
only that client's ready goes high. The accepted request is registered and is
on ``in_pb_*`` in the next cycle. Ready is low during reset and in the first
cycle after it.

Pending buffer and dispatch
---------------------------

An accepted request takes the lowest free entry in the cycle it arrives, and
its index joins the dispatch queue, a ring of 64 entry indexes that takes an
allocation and one returned entry in the same cycle. With the queue empty the
context lookup leaves in the next cycle. Two registers carry the entry while
its lookup is in flight, and a HIT answer goes into a 4-slot context buffer.
At the head of that buffer dispatch decides in one cycle: the disabled fault
while ``CTRL.EN`` is clear, an answer at once for a context with both stages
bare, a context fault for the hashed mode (not built in this release), a join when the context ID and page match one of the 16 walk
copies, or a new walk in the lowest free walk context.

A result updates every entry attached to its walk in the cycle it arrives.
The per-request check runs there, and the outcome is stored in the entry. In
the next cycle a two-level round-robin (``alb_rr_tree``, four groups of 16)
picks one done entry whose client holds a response credit, and the response
leaves from registers one cycle later. An INVAL drops the lookups in flight,
the context buffer and that cycle's result, starts and joins nothing in its
cycle, and sends every done entry in scope back to the queue, where it keeps
its request credit.

Walk cache
----------

A lookup or fill is registered in the cycle it arrives. In the next cycle
every entry compares its tag, masked to its own prefix so that the set index
is implied, each partition yields its hit, and the deepest one is taken and
pinned (a guest-table hit first, when allowed). The payload RAM is read in the
same cycle and the answer leaves in the third. A fill looks for an identical
entry, checks its links, the walk's replaying flag and any invalidation in
flight, and writes the chosen way in its second cycle. Replacement takes the
lowest free way, else a round-robin way that no walk pins or protects.

An INVAL or snoop is registered, matched against all 256 entries in the next
cycle and applied in the one after. An entry that dies sets a dead bit, and
in every later cycle each valid entry whose parent or guest-table link names
a dead entry dies too, one depth per cycle. ``wc_busy`` is high from the match
to the end of the cascade. Pins are one flop per entry and walk; protection of
ancestors moves up the links one depth per cycle, and the replay vector is the
OR of the pins of dying entries.

Walk engine
-----------

A start writes the walk context, fills the walk's first slot of the record
with the context entry's line, checks the canonical VA and sends the
walk-cache lookup in the same cycle. Two cycles later the walk takes the
deepest hit or the root. One line-buffer request leaves per cycle: the step
just checked goes first, then a round-robin over waiting walks, and each
request takes a record slot in its cycle. A HIT answer goes straight to the
check stage, a WAIT parks the walk until a beat names it, and a RETRY parks
it until the retry wake.

The check stage picks one walk per cycle among those with a PTE and runs
``alb_radix_step`` on it. A pointer sends its next line-buffer request in the
same cycle, which holds the 3-cycle budget from R beat to AR, and registers
its walk-cache fill for the next cycle. A leaf without an A/D update, or a
fault, loads the result register and is valid in the next cycle. A leaf that
needs an update goes to the AtomicCompare stage, where success sends the
result, an error gives an access fault and a compare failure restarts the
walk at the leaf level. The result stage sends one result per cycle with the
walk-cache release.

Each walk keeps one pending restart, and the earliest point wins. An INVAL
restarts from the context lookup (a REDO result), a walk-cache replay and a
pool victim restart from the walk start, and a snoop restarts from its
earliest matching point. The record holds 256 slots: 16 fixed slots for the
context lines, one per walk, and a shared pool of 240. A snoop line is
registered, compared with every slot in the next cycle and reduced per walk
to its earliest restart point in the cycle after.

Nested walks
------------

Under a second stage, each walk context runs second-stage sub-walks between
its first-stage steps. A sub-walk translates one guest-physical address: the
address of the next first-stage PTE (a table fetch) or the final page. The
context holds the GPA, the first-stage level to resume, and for the final
sub-walk the first-stage leaf bits and size. A bare first stage starts with
the final sub-walk, the VA being the GPA, and a VA beyond the second-stage
width gets a guest-page fault at once.

A sub-walk usually starts in the check stage, when a first-stage pointer or a
first-stage leaf that some attached request passes is checked. In that cycle
the check stage sends the second-stage lookup, which takes the lookup port
ahead of a start, and also the read of the second-stage root PTE, so a change
of stage keeps the 3-cycle budget from R beat to AR. The lookup answers two
cycles later:

* A guest-table hit (allowed for table fetches only) ends the sub-walk, and
  the first-stage PTE is read at the hit's page.
* A pointer hit moves the sub-walk below the deepest hit.
* A miss lets the root read go on.

After a hit, the root read is dropped. Its line-buffer answer is still taken
if it is due, and a walk told WAIT issues the deeper read at once, which
replaces its wait in the line buffer. A sub-walk that starts after the
first-stage lookup, after an AtomicCompare or after a restart sends its
lookup and root read in the same cycle through the arbiters.

Second-stage PTEs get the first-stage checks, with a guest-page fault in place
of a page fault and ``U`` required. The leaf of a guest table page must also
have ``R``, and ``A`` set or set by update. A GPA outside the second-stage
width faults before it is read. The leaf of a table fetch resumes the first
stage at the translated page in the same cycle, and the leaf of the final
page ends the walk with both leaves: ``size`` is the smaller of the two leaf
sizes, ``span`` the first-stage size (the second-stage size for a bare first
stage) and ``perm2`` the second-stage leaf bits. A nested walk stays open to
joins until its first-stage leaf, or the leaf of the final page for a bare
first stage, arrives.

A/D updates are made in the order the specification gives. The first-stage
leaf is updated before the final sub-walk, and a second-stage leaf of either
kind is updated where it is checked. A first-stage update needs ``W`` and
``D`` in the second-stage leaf of its table page, whose bits the walk keeps.
With ``D`` clear and ``S2ADUE`` set, the walk saves the first-stage PTE,
walks the table page again as a write without the guest-table partition, sets
its ``D`` by AtomicCompare when the PTE still needs it, and then makes the
first-stage update. The guest-table entry is refreshed by that walk when no
update is needed. After an update it keeps ``D`` clear until the next such
walk, which costs time but not correctness.

The walk cache is filled from both stages. A second-stage pointer from level
4 or 3 fills the shared partition with its depth in the tag, and the leaf of
a guest table page fills the guest-table partition with the 4 KiB physical
page, the leaf bits and size, linked to the pointer above it. A first-stage
entry under a second stage also carries the guest-table link of the table it
was read from. The link comes from the walk's copy, or from a guest-table fill
answered in the cycle of the check or of the fill, and without it the fill is
dropped. ``alb_walk_links`` keeps the links of both stages and clears the
second-stage links at each sub-walk.

Reads of a table fetch are recorded at the restart point of the first-stage
level they serve, and reads of the final sub-walk at the second-stage point.
Because a record names lines and not guest tables, a snoop that matches a
first-stage point of a nested walk restarts the walk from its start, and one
that matches the second-stage point repeats the final sub-walk. A compare
failure of a second-stage AtomicCompare restarts a table fetch from the walk
start and a final sub-walk from its own start.

Context cache
-------------

A lookup takes three cycles. In the first the lookup is registered. In the
second the 64 tags are compared, the one-hot hit becomes the payload RAM
address, the context ID is checked against ``CTX_NUM`` and the fetch slots
are compared. In the third the answer leaves from registers with the bundle
from the RAM output. An allocated fetch slot raises its read in the same
cycle as the answer. Beats 0 and 1 are captured in the slot, the entry is
checked on the last beat and installed in that cycle, and the fill notice
leaves one cycle later. Every cycle the snoop line is compared with all 64
entry lines and the 4 slot lines. An invalidation presented in one cycle
affects every answer from the next cycle on.

Table-line buffer
-----------------

In the request cycle the PTE's line is compared with the 32 tags, and with
the line of any invalidation arriving in the same cycle, which withholds a
hit. An invalidation (AtomicCompare response, snoop or INVAL ALL) is compared
with the tags on arrival and applied to the line state one cycle later, so a
beat that arrives in the invalidation's own cycle still reaches its waiting
walks. A new line's tag is written one cycle after allocation and is seen
through a bypass until then. A filling line counts as a hit when the beat
holding the PTE is already written. On a miss a victim is
chosen round-robin among free lines and then among valid lines that are not
filling, the line is marked filling and its read is registered for the
memory master. In the next cycle the hit beat is read from four RAM banks of
32 by 128 bits, and in the third cycle the answer leaves with an 8:1 PTE
select. A beat from the memory master is written to its bank and broadcast to
every walk waiting for a PTE in it in the cycle it arrives. A line becomes
hittable when its four beats are written. A poisoned or failed line with
walks still waiting is read again in the same line.

Memory master
-------------

A read request takes one cycle to ``m_axi_arvalid``. In that cycle the
request is compared against the lines of outstanding AtomicCompares and the
snoop windows, the lowest free ID is chosen (line reads and AtomicCompares
together hold at most 28), and the three read ports are arbitrated
round-robin. An R beat is routed through the ID table to its owner in the
next cycle. One write (AtomicCompare or plain) is in the AW and W stage at a
time. An AtomicCompare finishes when both its R beat and its B response are
in.

Register file
-------------

The APB access is decoded combinationally and a write takes effect at the end
of the access phase. ``pready`` comes from a flop, so it is low in reset.
Status bits are set by event pulses from the units, and an event wins over a
write-one-to-clear in the same cycle. The interrupt outputs are registered.

Budgets
=======

The table gives the cycle budgets of the main paths.

.. list-table::
   :header-rows: 1
   :widths: 60 15

   * - Path
     - Cycles
   * - Request handshake to first context-fetch AR
     - 6
   * - Context fill to first walk-cache lookup
     - 2
   * - Walk-cache lookup to result
     - 2
   * - Line-buffer hit to PTE at the step
     - 2
   * - First R beat at the port to the next dependent AR ``valid``, in
       either stage and across a change of stage
     - 3
   * - Final step to response ``valid``
     - 3

Every array over 4,096 bits sits behind a RAM wrapper: line-buffer data,
walk-cache payload and context payload. Tags, source lines, parent links and
the record of consumed lines are flops, because snoops and INVALs match them
all at once.
