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
     - ``alb_pending``, ``alb_pb_entries``, ``alb_pb_dispatch``,
       ``alb_rsp_port``
     - 64 entries from acceptance to response, dispatch queue and pipeline,
       joins, per-request permission check, 16 credit-based response ports,
       INVAL turn-back of unsent results
   * - Context cache
     - ``alb_ctx_cache``
     - 64 fully associative entries, 4 context fetches, context checks,
       source line per entry
   * - Walk cache
     - ``alb_walk_cache``, ``alb_wc_entry``, ``alb_wc_lookup``,
       ``alb_wc_fill``, ``alb_wc_pins``
     - 256 entries in 8 partitions of 4 sets by 8 ways, parallel lookup of
       one stage, parent links with cascading invalidation, pins per walk
   * - Walk engine
     - ``alb_walk_engine``, ``alb_walk_bank``, ``alb_walk_ctx``,
       ``alb_walk_req``, ``alb_walk_state``, ``alb_walk_restart``,
       ``alb_walk_check``, ``alb_walk_hash``, ``alb_walk_issue``,
       ``alb_walk_amo``, ``alb_walk_result``, ``alb_walk_fill``,
       ``alb_walk_links``, ``alb_radix_step``, ``alb_walk_record``,
       ``alb_hash_ctx``, ``alb_hash_step``, ``alb_hash_fold``
     - 16 walk contexts with second-stage sub-walks, one shared step
       pipeline, PTE checks of both stages, hashed bucket compare and probes,
       walk-cache fills and links, A/D update, record of consumed lines and
       replay
   * - Table-line buffer
     - ``alb_line_buf``
     - 32 lines of 64 bytes, one fill per line, critical-beat delivery,
       whole-line answers to bucket requests, poisoning
   * - Memory master
     - ``alb_axi_master``, ``alb_ax_write``, ``alb_ax_amo``
     - AXI4 master with 32 read IDs, AtomicCompare, 16 fault-record writes
       and a SYNC write outstanding, hazard hold
   * - Fault queue
     - ``alb_faultq``
     - Queue of 16 record writes, ring-full and overflow check, record
       writes on the plain write port with rewrite after an error,
       ``FQ_TAIL``
   * - Register file
     - ``alb_regs``
     - APB4 slave with every software-visible register
   * - Command queue
     - ``alb_cmdq``, ``alb_sd_queue``
     - Ring fetch up to two lines ahead, INVAL broadcast, SYNC, completion
       write, 16 shootdown ports with 4 shootdowns per client
   * - Snoop unit
     - ``alb_snoop``
     - AC and CR handshakes, 4 snoops from AC to CR in AC order, held lines
       for the memory master, application to every holder
   * - Common
     - ``alb_fifo``, ``alb_rr_arb``, ``alb_wrr_arb``, ``alb_rr_tree``,
       ``alb_ram_1p``, ``alb_ram_1r1w``, ``alb_ram_1r1w_lanes``,
       ``alb_ram_sp_tile``, ``alb_ram_rf_tile``
     - FIFO, arbiters, RAM wrappers and their macro tiles

Signal names
============

A signal between units carries the prefix of the unit that drives it and then
the prefix of the unit that receives it: ``in_`` (intake), ``pb_`` (pending
buffer), ``cc_`` (context cache), ``wc_`` (walk cache), ``we_`` (walk engine),
``lb_`` (line buffer), ``ax_`` (memory master), ``rg_`` (registers), ``sn_``
(snoop), ``cq_`` (command queue) and ``fq_`` (fault queue). For example ``pb_cc_lk_valid`` is driven by the pending buffer into
the context cache. Per-walk and per-client vectors are packed, with index
``i`` at ``[i*W +: W]``. A ``_valid`` without a ``_ready`` is always taken by
the receiver.

Interfaces between units
========================

Intake to pending buffer
------------------------

The intake registers the accepted request and presents it on ``in_pb_*`` in
the cycle after the handshake. The intake's own counts keep an entry free for
every request that it accepts, so it does not read ``pb_in_full``, which only
its checker watches. ``pb_in_rsp_sent``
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
     - Look up again later (no fetch slot, a slot reserved for another
       context, or a race with a fill or an invalidation).

A fill notice with ``fault`` clear carries the installed bundle
(``cc_pb_fill_ctx``). The lowest parked entry of that context goes with it
straight into the context buffer, and every other parked entry of that
context goes back to dispatch and is looked up again. With ``fault`` set they
are all answered with a context fault. With ``retry`` set the fetch was given
up without installing anything, and every parked entry of that context goes
back to dispatch.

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
attached request back to the dispatch queue. A DONE fault with
``we_pb_res_write_only`` set is for the attached writes alone, and every other
attached request goes back to the dispatch queue as on REDO. Each attached
request then gets its own check of access type, privilege, A and D against
the leaf bits.

A fault that the walk finds after its first-stage leaf was checked (in the
final second-stage walk, on an AtomicCompare, or on the width of the final
GPA) is sent with the first-stage leaf bits in ``perm``, whose ``V`` is set.
Every other fault has ``perm`` zero. The pending buffer gives the walk fault
only to requests that pass the first-stage check, and a page fault to the
others, because the first-stage check comes first.

Only an AXI error on the AtomicCompare of the final page's second-stage leaf
is found after that leaf was checked. Its fault carries the leaf in ``perm2``
with ``V`` set. Every other fault has ``perm2`` all ones, or zero for a fault
in the final second-stage walk, and a restart sets it to all ones again. The
pending buffer gives a fault with a leaf in ``perm2`` only to the requests
that the leaf allows by ``R``, ``W`` or ``X`` and ``U``, and a guest-page
fault with the walk's record fields to the other requests that pass the
first-stage check. ``A`` and ``D`` are not checked there, because the update
sets them for every allowed request.

The fields for the fault record are:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value on a fault
   * - ``we_pb_res_level``
     - Level of the PTE that failed, in the stage that failed. It is 0 for a
       GPA outside the second-stage width and for every first-stage fault of
       a hashed walk.
   * - ``we_pb_res_s2``
     - The fault was found in a second-stage walk
   * - ``we_pb_res_gpa``
     - With ``we_pb_res_s2`` set, the GPA being translated: the first-stage
       PTE or bucket address during a table fetch, the final page with bits
       11:0 zero otherwise
   * - ``we_pb_res_addr``
     - Physical address of the PTE or hashed entry that failed its check or
       whose read or AtomicCompare failed, the last bucket read for a
       hashed-chain fault, or 0 (a hashed miss, a GPA outside the
       second-stage width)
   * - ``we_pb_res_leaf_level``, ``we_pb_res_leaf_addr``
     - Level (0 for a hashed entry) and physical address of the first-stage
       leaf, valid while ``perm`` has ``V`` set

The pending buffer records the leaf fields, with ``S2`` and ``GPA`` zero, for
a request that fails its first-stage check, and the fault fields for every
other request.

``we_pb_res_recov`` is valid with the result and is set when the walk's own
fault is recoverable, that is when a stalling context may hold it for
software. The check stage decides it together with the fault:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Fault found by the walk
     - ``we_pb_res_recov``
   * - PTE (leaf or pointer) with ``V`` clear, in either stage
     - 1
   * - Well-formed guest-table leaf that refuses the read, or has ``A``
       clear with update disabled
     - 1
   * - Guest-table page walked again as a write whose second-stage leaf
       lacks ``W``, or ``D`` with update disabled
     - 1
   * - Hashed miss on every probed size (an entry with ``V`` clear never
       matches)
     - 1
   * - Reserved bits, ``W`` without ``R``, bad Svnapot, pointer at level 0
       or with ``A``, ``D`` or ``U``, Sv57 level-4 leaf, misaligned superpage,
       misformed hashed hit entry
     - 0
   * - Non-canonical VA, GPA outside the second-stage width, AXI error on a
       read or AtomicCompare, hashed-chain fault
     - 0

A fault of the request's own check in the pending buffer (permission,
privilege, or ``A`` or ``D`` clear with update disabled) is always
recoverable, and a request that gets the walk's fault takes the walk's mark.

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
waiting walk is named in ``lb_we_take_s0`` in the cycle that the beat holding
its PTE is at the R channel's port, and in ``lb_we_beat_walks`` in the next
cycle, beside the beat's data. It takes the 64-bit half given by bit 3 of its
PTE address. A walk whose wait is decided in the beat's cycle at the port is
named only in ``lb_we_beat_walks``. A walk told RETRY (no line could be
allocated) issues its step again after ``lb_we_retry_wake``.

``lb_we_wait_poison`` flags each walk that waits on a fill whose line has been
poisoned, one cycle after the waiter registers show it. A walk that leaves
its wait without a new request (a restart applied in the wait) is named in
``we_lb_leave`` in the cycle of the restart. It may still be named in
``lb_we_beat_walks`` or ``lb_we_line_walk`` in that cycle, where the restart
wins, and in no later cycle until it asks again.

A hashed walk asks for a bucket with ``we_lb_req_bucket`` set and the line
address. A HIT answer carries the whole line on ``lb_we_rsp_line``. A WAIT
answer is followed, once all four beats are written, by a delivery of the
line on ``lb_we_line_valid`` and ``lb_we_line_walk`` with the same
``lb_we_rsp_line``. A filling line is never a HIT for a bucket. An error beat
reaches a bucket waiter like a PTE waiter, through ``lb_we_beat_walks`` with
``lb_we_beat_err``.

Pending buffer to fault queue
-----------------------------

The pending buffer presents a fault record (``pb_fq_rec_*``) in the cycle in
which it sends a fault response other than the disabled fault. The record
carries the request's client, tag, context ID, VA and access type, the cause
as sent, and the level, S2 flag, GPA and PTE address that the walk engine
gave with the walk's result (``we_pb_res_level``, ``_s2``, ``_gpa`` and
``_addr``, or the leaf fields for a request that fails the first-stage leaf).
The entry keeps these from the result until the response leaves.
A fault found without a walk carries level 0 and address 0, except a context
fault, whose address is ``CTX_BASE`` + 64 x context ID when the ID is below
``CTX_NUM``. Both registers are read when the response is sent, which is safe
because they change only while no request is outstanding.

The same path carries the page-request record of a stall, with
``pb_fq_rec_prq`` set and the stall tag on ``pb_fq_rec_stag`` (entry index in
bits 5:0, the entry's new generation in bits 13:6). Fault records have both
zero. At most one record leaves per cycle. The pending buffer stalls only in
a cycle with ``fq_pb_prq_room`` high, and expects that signal to come from
the fault queue's registers, not from the record in the same cycle.
``pb_fq_prq_ovf`` pulses for a stallable fault that was answered because of
the stall limit or the room while ``PRQ_CTRL.EN`` was set.

Memory master
-------------

The line buffer, the context cache and the command queue each have a read
port (address and a local tag) and receive their beats with the beat index,
``last`` and ``err``. The line buffer is also given the AXI ID of each read
that the memory master takes from it (``ax_lb_rd_id``), and places its beats
from the R channel at the port with its own copy of the ID table. Line reads are 4-beat WRAP bursts from the beat holding
the PTE. Context and command fetches are INCR bursts from the start of the
line. The walk engine has an AtomicCompare port and the command and fault
queues have plain write ports. Every AtomicCompare also invalidates its line in
the line buffer (``ax_lb_inv_*``) in the cycle after its issue.

A read takes the lowest free ID and an AtomicCompare the highest. Line reads
and AtomicCompares hold at most 28 IDs together, so 4 stay for context and
command fetches. While an AtomicCompare waits, reads leave it the last free ID
and line reads the last of the 28, because a read would otherwise win every
tie for an ID that frees.

Pipelines
=========

Request intake
--------------

In the cycle of the handshake a client is eligible while its request is
valid, its outstanding count is below its limit, its request can have an entry
and the block is out of reset. The weighted round-robin grants one client, and
only that client's ready goes high. The accepted request is registered and is
on ``in_pb_*`` in the next cycle. Ready is low during reset and in the first
cycle after it.

The intake counts each client's outstanding requests from the handshake to
the response (``in_out_q``), and the requests beyond each client's first in
one register (``in_shared_q``). A request takes a shared entry when its client
has two or more outstanding, or one whose response is not leaving in that
cycle. Such a request can have an entry while ``in_shared_q`` is below
``ALB_PEND_SHARED`` (48) or a response of a request beyond its client's first
leaves in that cycle. Every other request is the first of its client and
always has an entry, because the requests outstanding never exceed
``ALB_PEND_RESERVE`` (one per client) plus the shared entries. The count
steps down by the responses of that cycle that leave a client with one or more
outstanding, and up by one for an accepted request that takes a shared entry.
A request is counted from its handshake, before it takes its entry, until its
response leaves, a cycle after its entry is freed, so the counts never
understate the entries held. A stalled request stays outstanding in its entry
and is counted like any other. Every term of the ready but ``cl_req_valid``
comes from registers.

Pending buffer and dispatch
---------------------------

An accepted request takes the lowest free entry in the cycle it arrives, and
its index joins the dispatch queue, a ring of 64 entry indexes that takes an
allocation and one returned entry in the same cycle. With the queue empty the
context lookup leaves in the next cycle. Two registers carry the entry while
its lookup is in flight, and a HIT answer goes into a 4-slot context buffer.
At the head of that buffer dispatch decides in one cycle: the disabled fault
while ``CTRL.EN`` is clear, an answer at once for a context with both stages
bare, a join when the context ID and page match one of the 16 walk copies, or a
new walk in the lowest free walk context. Every other mode, a hashed first
stage over a second stage included, goes to the walk engine. Each of the four
slots is compared with every walk copy, and the buffer's read pointer selects
the head's row of match bits, so that the start decision does not wait for
the head's fields to pass the read select before the compares.

A fill notice puts the lowest parked entry of its context into the context
buffer in the notice cycle, behind a HIT answered in the same cycle, so its
walk can start in the next cycle. The walk engine looks up the walk cache in
the cycle of the start, so the context fill, the notice and the lookup are in
three consecutive cycles. The bypass is taken only while the buffer count
plus the lookups in flight is at most 2, which keeps free the slots held for
those lookups and for one about to issue. In a cycle that allows the bypass,
the other parked entries of the context go back to dispatch through the
return picker one cycle later than they would otherwise. The bypass is
dropped, and the entry returns to dispatch, when an INVAL or a snoop of the
context's line comes in the notice cycle, because the cache drops the
installed entry from that cycle on and a walk must not start with it. From
the next cycle on the entry sits in the buffer like any other. A fill notice
with ``cc_pb_fill_retry`` set carries no bundle, because the cache gave the
fetch up. The bypass is not taken, and every parked entry of the context goes
back to dispatch to be looked up again.

A snoop of a line of the context table names one context, and dispatch drops
only the work of that context. The two lookup stages and the four buffer
slots each compare their context ID with the snoop:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Snoop in the cycle of
     - Effect
   * - Lookup acceptance
     - None in dispatch. The cache applies the snoop before its tag compare.
   * - First lookup stage
     - The stage is marked, and its answer is dropped in the next cycle.
   * - Answer
     - The answer is dropped, because the cache read its RAM a cycle earlier.
   * - Fill notice
     - The bypass is dropped.
   * - Buffered slot
     - The slot is marked stale until it leaves the buffer.
   * - Head of the buffer
     - The head is not dispatched.

A dropped answer, and a stale or named head, send their entry back to the
dispatch queue. The head leaves the buffer in one cycle, as a dispatch would.
An entry learns that it was dropped from the index of the answer stage or of
the head, in the same way as it learns its answer, so no entry compares its
context ID with the snoop. The lookups and slots of every other context go on, so snoops of
other lines never send back a request whose own context line is not written.
An INVAL still drops every lookup in flight and the whole buffer.

A result updates every entry attached to its walk in the cycle it arrives.
The per-request check runs there, and the outcome is stored in the entry. In
the next cycle a two-level round-robin (``alb_rr_tree``, four groups of 16)
picks one done entry whose client holds a response credit, and the response
leaves from registers one cycle later. An INVAL drops the lookups in flight,
the context buffer and that cycle's result, starts and joins nothing in its
cycle, and sends every done entry in scope back to the queue, where it keeps
its request credit.

A read or execute request that goes back to dispatch after a fault for the
writes only is marked to walk alone (``pb_solo_q``) until its entry is freed.
It never joins a walk, and the walk that it starts is marked in ``wk_solo_q``,
so that no other request joins it. Joined again, the request could meet
another write's walk that ends the same way.

The head of the context buffer counts the cycles in which it tries to start a
walk and finds no walk context free. After 512 such cycles ``pb_we_starve``
rises, and it falls in the cycle after a walk context is free. Any free walk
context clears the count, and an INVAL or a dropped head only holds it.

The unit is built from four modules. ``alb_pb_entries`` holds the 64 entries
with their state machines, fields, per-request checks and INVAL match.
``alb_pb_dispatch`` holds the dispatch queue with the return picker, the
lookup pipeline, the fill bypass, the context buffer, the dispatch decision and
the walk copies. ``alb_pb_stall`` holds the stall decision, the generations,
the stall count and the release decode. ``alb_pending`` allocates entries,
counts the free ones and holds the response ports and the record path.

Stalls
~~~~~~

Dispatch latches the context's ``STALL`` bit in the entry. When a walk result
makes an entry done with a recoverable fault, the entry's context has
``STALL`` set and its stalling is not suppressed, the entry waits for its
stall decision and is not offered to the response picker. A round-robin over
the waiting entries (``alb_rr_tree``) loads one into the decision register per
cycle, and the decision is made there in the next cycle. It needs no response
credit, so a client that frees no response slots holds up no stalls. The
entry stalls when ``PRQ_CTRL.EN`` is set, the stall count is below
``PRQ_LIMIT`` and ``fq_pb_prq_room`` is high. It then moves to the stalled
state, its 8-bit generation advances, and its page-request record leaves on
the record path in the decision cycle. Otherwise the entry becomes an ordinary
done entry and is answered with its fault record, and ``pb_fq_prq_ovf``
pulses when the ring was enabled.

Fault records leave in the cycle after their response is picked, so a
decision waits in a cycle in which a fault record leaves, and while the
decision register holds an entry the response picker passes over done
entries whose response writes a record. A decision therefore waits at most
one cycle besides INVAL cycles, responses without a record go on in every
cycle, and at most one record leaves per cycle. No decision is made in an
INVAL cycle, because the INVAL may turn the entry back into a request.

A stalled entry keeps its request fields, its client's request credit and
its fault fields, holds no walk, and is left alone by INVALs. It leaves the
stalled state only by these releases, several of which may come in one
cycle:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Release
     - Outcome
   * - RESUME RETRY with the entry's index and generation
     - Back to the dispatch queue, through the return picker, to walk again
       from the context lookup. It may stall again.
   * - RESUME ABORT with the entry's tag, or STALL_TERM of its context ID
     - Done with its stored fault. The entry is marked answered, which keeps
       it out of every INVAL and every stall decision until it is freed.
   * - ``fq_pb_prq_err_*`` with the entry's tag
     - Back to the dispatch queue with stalling suppressed
   * - ``PRQ_CTRL.EN`` low in any cycle
     - Every stalled entry back to the dispatch queue with stalling
       suppressed
   * - Reset
     - Dropped. Generations restart at 0.

A tag of another generation names no stalled entry and is ignored. When a
command and a suppressing release name the same entry in one cycle, ABORT and
STALL_TERM win. Suppression and the answered mark are cleared when the entry
is freed. The stall count follows the entries in the stalled state, adding
the decision and subtracting the count of entries released in the cycle.
``pb_rg_busy`` stays set while any entry is stalled, because a stalled entry
is not free.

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

An identical entry has the same prefix as the fill, so it can only sit in the
set that the fill maps to. The fill therefore compares its tag, masked as an
entry of its partition and depth stores it, with the eight ways of that set
only, which are gathered from the entries by a one-hot select. Every entry
still compares the lookup, the INVAL and the snoop line itself. The tag,
line and link fields of an entry are not reset, because its valid bit and
its link valid bits, which are reset, qualify them. A guest-table entry
selects its parent's dead bit from the three partitions that can hold the
parent (the second-stage level-3/2, level-1 and level-0 partitions), not
from all 256 entries.

An INVAL or snoop is registered, matched against all 256 entries in the next
cycle and applied in the one after. An entry that dies sets a dead bit, and
in every later cycle each valid entry whose parent or guest-table link names
a dead entry dies too, one depth per cycle. ``wc_busy`` is high from the match
to the end of the cascade. Pins are one flop per entry and walk; protection of
ancestors moves up the links one depth per cycle, and the replay vector is the
OR of the pins of dying entries.

Walk engine
-----------

The walk engine is split along its stages. ``alb_walk_engine`` only connects
the modules in the table below. A per-walk field crosses a module boundary
as a packed vector whose name ends in ``_flat``, and a module that selects
among the walks unpacks it into an array of the field's own name.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``alb_walk_bank``
     - The 16 walk contexts, the decode of the start bundle and the join
       check
   * - ``alb_walk_ctx``
     - One walk context: the answers that reach the walk, the PTE that
       arrived, the second-stage sub-walk and the walk's requests to the
       shared stages
   * - ``alb_walk_req``
     - The request fields of one walk and its age against the other walks
   * - ``alb_walk_state``
     - The state and the result registers of one walk
   * - ``alb_walk_restart``
     - The pending restart, the restart count, and the table GPA and
       second-stage leaf bits kept per level for a replay
   * - ``alb_walk_check``
     - The check arbiter, ``alb_radix_step``, the choice of the next read and
       its early address
   * - ``alb_walk_hash``
     - The bucket compare and probes of hashed walks (``alb_hash_ctx`` and
       ``alb_hash_step``)
   * - ``alb_walk_issue``
     - The line-buffer and walk-cache lookup arbiters and the record of
       consumed lines (``alb_walk_record``), which also chooses the walk that
       gives up its slots when the pool is empty
   * - ``alb_walk_amo``
     - The AtomicCompare arbiter and register, and the snoop of its line for
       the other walks
   * - ``alb_walk_result``
     - Direct results from the check stage, the result arbiter and register,
       and the INVAL match that turns a result into REDO
   * - ``alb_walk_fill``
     - The walk-cache fill register and the walk-cache links of every walk
       (``alb_walk_links``)

A start writes the walk context, fills the walk's first slot of the record
with the context entry's line, checks the canonical VA and sends the
walk-cache lookup in the same cycle. Two cycles later the walk takes the
deepest hit or the root. One line-buffer request leaves per cycle: the step
just checked goes first, then the oldest walk in flight, then a round-robin
over waiting walks, and each request takes a record slot in its cycle. The
oldest walk or the round-robin is picked one cycle ahead from the walks'
registered requests, and the pick is registered, so that the request's
address is formed from flops. A sub-walk whose walk-cache lookup is picked
for the next cycle is a candidate too, so that its first probe leaves in the
cycle of its lookup. The lookup grant is picked a cycle ahead in the same way,
round-robin. A pick that the check stage's request preempts (or, for the
lookup, a start or the check stage's lookup) is held and leaves in a later
cycle, and a pick whose walk no longer asks is dropped. A walk that reaches
the step or the lookup in a cycle is picked in the next. The lookup
round-robin leaves out the current pick whether that pick leaves or is held,
because a held pick neither moves the pointer nor uses the round-robin's
grant. A start, which reaches the walk engine late in its cycle, then only
chooses between the held pick and the round-robin's grant. A
redirected walk that reads with a restart pending takes no slot, because it
never checks that read and a slot taken after the restart's release would
stay to replay it later from a point it has not reached again. The
oldest walk is registered from the walks' start order. It goes ahead because
snoops that replay every walk would otherwise keep them all at the same pace,
so that none reaches its end between two writes of lines they share. The
pick after an oldest-first pick goes to the round-robin. A pick that leaves
takes its walk out of the next pick, so the oldest walk loses nothing by
this, but an oldest sub-walk whose lookup is held would otherwise be picked,
and dropped, in every cycle. A HIT answer goes straight to the
check stage, a WAIT parks the walk until a beat names it, and a RETRY parks
it until the retry wake.

A held pick waits at most 7 cycles. The request pick and the lookup pick
each count the cycles their pick has been held (3 bits), and a register set
with the 7th such cycle makes the others give way in the next cycle. For the request pick the check stage
then sends no early read. For the lookup pick it sends none that takes the
lookup port, and a start leaves the port to the pick. The checked walk then
asks for its read or its lookup like any walk, and the started walk asks for
its lookup through the lookup pick, so each loses a cycle or more. Walks
that keep replaying could otherwise keep the check stage sending an early
read in every cycle, and dispatch could start a walk in every cycle. The
check stage and the start see only the registered flag, so neither gains a
gate beyond one term from a flop.

The check stage serves one walk per cycle and runs ``alb_radix_step`` on it.
The walk is picked one cycle ahead and the pick is registered as a one-hot,
with its index, whether it takes the beat and the PTE half, so that the check
cycle starts from flops for every select. The walks that ``lb_we_take_s0``
names for the next beat are picked first, lowest walk first, then the walks
that hold a PTE and are not checked in the picking cycle, round-robin. After
7 picks in a row in which a beat won while such walks waited, the next pick
goes to them, and the beat's walks keep their PTE and wait in turn. Only
whether the beat's walks win depends on the beat, so it is applied last. The
round-robin's grant among the parked walks is formed without the beat, and its
pointer is moved at the start of the next cycle from a registered flag of
whether the parked walks won. The PTE half is registered from the lowest walk
of the beat alone, because it is used only when that walk is picked. Whether
a beat won while such walks waited is registered alone, and the picks in a
row before it are counted a cycle later from that register (3 bits), so the
parked walks are due when the registered win is the 7th in a row: a register
and a count of 6, both flops, which gives the same bound as counting at once
and keeps the beat off the count. A PTE that
arrives in a cycle is picked in the next one, except a HIT answer in a cycle
with nothing picked, whose walk is checked at once from the line buffer's
answer registers. The check fires only for the picked walk while it still
asks for the check, so a walk restarted, redirected or given a pending
restart between the pick and the check is not checked and keeps its PTE. ``alb_radix_step`` also marks a fault recoverable
when the PTE's ``V`` is clear or a well-formed guest-table leaf refuses the
read, and ``alb_walk_check`` marks a hashed page fault recoverable when no
entry matched. The result stage adds the refused write of a guest-table page
and clears the mark for a wide GPA and for every fault kept in a walk's
result registers (non-canonical VA, wide GPA, AXI error), none of which is
recoverable. A pointer sends its next line-buffer request in the
same cycle, which holds the 3-cycle budget from R beat to AR, and registers
its walk-cache fill for the next cycle. A leaf without an A/D update, or a
fault, loads the result register and is valid in the next cycle. A leaf that
needs an update goes to the AtomicCompare stage, where success sends the
result, an error gives an access fault and a compare failure restarts the
walk at the leaf level. The result stage sends one result per cycle with the
walk-cache release.

The loop from an R beat to the next dependent read takes the three cycles in
the table below, in either stage and across a change of stage. The cycle
count is that of ``perf_cold_nested``, which has 24 such gaps.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - 0
     - The R beat is accepted at the port. The memory master registers its
       data. The line buffer places the beat from its ID and decides which
       walks take it, whether it is poisoned, whether it ends the line, and
       the rare last-beat decisions, and registers them beside the beat. The
       walk engine picks the walk for the check from those walks and
       registers the pick and the PTE half. The record of consumed lines
       chooses the free slot of the next allocation.
   * - 1
     - The line buffer writes the beat to its bank and names its walks. The
       check stage checks the PTE of the picked walk and sends the next
       line-buffer request, formed from the raw PTE, which the line buffer
       compares with its 32 tags. The matches are reduced and registered.
       The check writes the walk's registers and takes the chosen record
       slot.
   * - 2
     - The line buffer decides the answer and the allocation from the
       registered matches. The registered check result keeps or drops the request
       (``we_lb_req_keep``). A new line's read is offered to the memory
       master straight from the allocation registers.
   * - 3
     - The memory master drives ``ARVALID`` from its AR register.

The request leaves before the check is done, so that the checks stay off the
line buffer's tag compare. Its address is formed from the raw PTE by
concatenation alone, and the PTE's V, R, W and X bits choose among the
forms in the table below. The check result is registered and sent as
``we_lb_req_keep`` in the next cycle, which is the line buffer's decision
cycle. A request that the check does not issue, or issues at another
address, is dropped there before it allocates a line or attaches to one, so
no read is ever made from a PTE that failed its check. The walk then takes
its normal path (a result, an AtomicCompare or a later request from the step
arbiter). A request sent early holds the line-buffer port and, for a
sub-walk, the lookup port in its cycle even when it is dropped. It takes a
record slot only when the check issues it. No request is sent early while no
record slot is free or while a held issue pick is due, and the walk then
takes the same normal path.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Walk and PTE form
     - Early request
   * - Any stage, pointer
     - The next PTE of the table, or for a first-stage pointer under a
       second stage the root PTE of its table's sub-walk
   * - First stage under a second stage, leaf
     - The root PTE of the final sub-walk
   * - Sub-walk of a first-stage table, leaf
     - The first-stage PTE in the translated page
   * - Hashed bucket step, error, or a guest table page walked again as a
       write
     - None. The walk of the table page as a write takes its GPA from the
       walk, not from the PTE, and is sent by the lookup arbiter.

An AtomicCompare is snooped for the other walks in the cycle after the
memory master issues it. The walk engine registers its line and its sender and
sends them to the record of consumed lines through the snoop input, where they
take the snoop compare port. The memory master issues no AtomicCompare in the
cycle of an invalidating AC handshake, so a snoop and an AtomicCompare never
reach the record in the same cycle, and an AtomicCompare loses at most one
cycle for each such snoop. One cycle after the issue, from registers only,
``alb_walk_amo`` forms a spare mask of every walk whose own AtomicCompare is
live (the sender included, unless its AtomicCompare is stale), and the record
leaves these walks out of its answer. ``alb_walk_amo`` also registers the
issue twice more (``amo_close_q``), so that flag is set in exactly the cycle
of the record's answer for the AtomicCompare. A walk context that the answer
names in that cycle clears ``wk_open``, so the walk is closed to joins.

The restart control (``alb_walk_restart``) then decides whether the walk
replays. It does not when it has no restart pending and waits for no read
other than the line's read for its current PTE (``close_ok``: in the beat or
answer wait, the match point must equal the point of the PTE being read).
Such a walk goes on, and ``wk_close`` keeps the earliest point at which it took
the line with that line's table, as a snoop match would name them. From then
on every line-buffer or walk-cache request and lookup answer of the walk, and
any beat or hit other than the one answer it was waiting for, sets
``close_dirty``. A closed walk whose flag is set (``close_hold``) takes no
check, AtomicCompare or result grant, and a restart from the kept point is
requested as soon as it reaches the check, the AtomicCompare or the result
(``close_redo``), so what it read after the issue never reaches a client. The
kept point also takes part in the merge of every other restart request while
the walk is closed, so no restart of the walk goes back to a point later than
that line. A REDO result, which hands the requests back to dispatch, leaves as
it is. The qualifier is a register, so the late answer meets one more gate in
front of the open flag and of the restart merge.

The record takes the AtomicCompare's line in the cycle in which
``m_axi_awvalid`` rises (cycle I) and answers in cycle I+2, and ``wk_open``,
which is ``we_pb_open``, is low from I+3. Dispatch needs at least five
cycles from a request's ``cl_req`` handshake to its join: the intake
registers the request (``in_pb_valid`` at H+1), the dispatch queue holds it
(the context lookup is accepted at H+2), the context cache answers two
cycles later (H+4), and the context buffer presents it for the join at H+5.
A request accepted in cycle I or later therefore reaches the join check at
I+5 or later and finds the walk closed. A walk that waits for a poisoned
fill of the line for its current PTE takes the fill that the line buffer reads
again. The walk cache is not told, because no pointer entry is built from the
leaf that the AtomicCompare changes.
A second compare port in the record would avoid the lost cycle but doubles its
256 line comparators.

Each walk has at most one AtomicCompare, from its creation (the load of the
AtomicCompare stage, ``we_cq_amo_new``) to its response. A walk with one
outstanding takes no AtomicCompare grant. The walk engine marks an outstanding
AtomicCompare stale when its walk leaves the AtomicCompare wait before the
response, which happens only by a restart, since a walk now restarts from that
wait without waiting. The response of a stale AtomicCompare reaches no walk.

Each walk keeps one pending restart, and the earliest point wins. The
restart points, earliest first, are the context lookup, the walk start, then
for each first-stage level the sub-walk that translates its table and the
read of its PTE, and last the final sub-walk. A hashed walk has a sub-walk
point and a read point for each bucket in place of the levels (see `Hashed
walks`_). An INVAL restarts from the context lookup (a REDO result), a
walk-cache replay and a pool victim restart from the walk start, and a snoop
restarts from its earliest matching point. Only a restart from the context
lookup or the walk start passes the result stage, which releases the walk's
walk-cache pins. Any later restart keeps every pin, those taken before its
point included, so an invalidation of the entry that the walk started from
still replays it.

A pending restart is applied once the walk has no line-buffer or walk-cache
answer and no walk-cache fill outstanding, so a walk that waits for a beat
keeps it until the data arrives. The exception is a walk that waits on a
poisoned fill (``lb_we_wait_poison``) and is not redirected. Such a fill
brings it nothing before the line is read again, and a line rewritten faster
than a fill takes would hold it there for good, so a restart from the context
lookup (an INVAL's included) is applied in that wait. The walk names itself
in ``we_lb_leave`` in that cycle and is in the result stage with its REDO
from the next one. A beat or line that the line buffer decided for it before
the leave reaches it in the leave's cycle at most, where the restart wins,
so none reaches a later walk in that walk context. A check pick made from
the beat decided in the leave's cycle is dropped, because the walk no longer
asks for the check. A restart at a later point still waits for the data.

While the pending buffer reports its dispatch head starved of walk contexts
(``pb_we_starve``), and for 512 cycles after, every restart other than an
INVAL's is taken from the context lookup instead, and so is a restart already
pending at a later point. A walk that waits on a poisoned fill takes such a
restart too. The walks kept replaying or waiting by rewrites then free their
walk contexts for the waiting requests. ``alb_walk_bank`` registers the report
once for all walks and holds it for the 512 cycles, because the walks started
in the freed walk contexts mostly belong to the same rewritten contexts and
soon wait on poisoned fills again. Without the hold a request further down the
dispatch queue waits another 512 cycles each time such walks fill the walk
contexts again ahead of it.

The record holds 272 slots: 16 fixed slots for the context lines, one per
walk, and a shared pool of 256. A snoop line is registered and compared with
every slot in the next cycle. In the same cycle the hits of each walk are
reduced to their earliest restart point within each group of 32 pooled
slots, and the 8 group minima of every walk are registered (1,024 flops). In
the cycle after, every pair of a walk's 8 minima is compared at once (28
compares of 8 bits), the first minimum that no other one undercuts is
selected, and the context slot and the allocations not yet written to their
slots are added. A context slot always holds its own walk at the context
point, so its hit needs no search.

The search within a group compares no points after the snoop, because the
order of the pooled slots is kept ahead of it. Each pooled slot has an order
row of 32 bits, one for each slot of its group, and a bit is set when that
slot holds the same walk at an earlier point (8,192 flops, of which synthesis
removes the 256 bits of the slots' own positions, which are never read). When
a slot is written, its walk and point are compared with those of every pooled
slot. The written slot takes its row from the compares of its group, and each
other slot of the group sets its bit of the written slot when it lies later in
the same walk. Only one pooled slot is written in a cycle, so the rows always
describe the slots' present contents. The rows need no reset, because only
live hits read them.

The compare cycle is built as follows:

- The snoop line register is the only flop that the snoop input loads, so the
  input's hold is met at one register. The register drives the compares of
  all 272 slots and of the registers of allocations on their way, through its
  buffer tree.
- Each pooled slot keeps its walk decoded (16 bits), written with the slot,
  so a hit is assigned to its walk by one AND gate instead of a compare.
- A release applied in the compare cycle frees every slot of its walk at or
  after its point. Each slot that it frees is left out of the hits, which
  gives the same minimum, or none when the release frees the minimum. The
  hits that remain are the live hits.
- A live hit is first in its group when no other live hit is set in its order
  row. The first hits of a walk all hold its earliest point in the group, so
  the group minimum is the OR of their points, one AND-OR level across the
  group.

The order rows grow with the square of the group, so groups of 64 slots would
halve the group minima for 16,384 flops of rows.

The compare reads the slots two cycles after the snoop arrives, so a walk can
restart between the compare and its answer. Each walk therefore counts its
restarts and its end (``wk_count``, 2 bits) and keeps the points of the last
two. The record registers every walk's count with the snoop line and returns
it with the answer. A walk drops a match whose count is one or two behind its
own when a restart since then lies at or before the matched point, because
that restart freed the matched slot and reads the line again after the
snoop's CR. Two snoops of one walk's lines in consecutive cycles therefore
leave it at the earlier point, in the table that the new PTE points to.

The step that issues a request in the cycle of an R beat loads only a
register with the request's line, walk and restart point, and the slot is
written from it in the next cycle. The slot was chosen one cycle ahead by a
tree search over the slot flops and is held as a one-hot register. The
context line of a walk start is registered the same way. A snoop compare also
matches these registers and the request and start of its own cycle, so no
line is missed while it is on its way to its slot. Releases at restarts and
walk ends are registered and applied one cycle later, and they also drop a
registered request of a walk that restarted at or before its point. A slot
that stays valid for that cycle can only add a replay.

When every pooled slot is in use and a walk needs one (a step request, or a
check that issues its next read), the victim replays from its start and frees
every pooled slot that it holds. Its context slot stays. The record keeps the
victim order of the specification in 16 by 16 flops, each row naming the
walks behind its walk. A start moves its walk to the back in the next cycle.
Every walk of a snoop or AtomicCompare answer is moved too, from a register
of the answer, so that the answer drives no more logic in its own cycle. Walks
moved in one cycle are ordered by index. The victim is picked a cycle ahead
and registered: the last walk in flight in the order that holds pooled slots
(``rec_holds``), unless it is the first walk in flight. In the cycle of the
need the pick is dropped if it has become the first walk since. A walk that
has ended still holds its slots for two cycles but is no longer in flight, so
the pick passes it over. When the first walk is then the only other holder,
no victim is chosen, and the ended walk's slots free. A pick of a walk that
has ended since is ignored by the walk. The first walk itself is picked only
when the pool is full and it is the only holder, which needs more than 256
slots at the full size and happens at the reduced size of the layout (128
slots). A full pool gets no new holder before a release, so the pick still
holds in the next cycle, and it is dropped if that walk is no longer first.
After hits the first walk in the victim order can be younger than the oldest
walk in flight, which the step arbiter still serves first.

A replay from a first-stage level reads the PTE again in the table page of
the snooped line, with the PTE's GPA and the second-stage leaf bits of that
page kept per level.
A replay from a sub-walk translates the table of its level again, from the
table's GPA kept per level. A replay from the final sub-walk translates the
final page again. Each drops the walk's guest-table link, so that a fill it
can no longer link is dropped.

Hashed walks
------------

A hashed walk uses the same walk context and states as a radix walk, and
keeps its own table fields and probe progress in ``alb_hash_ctx``. The start
is registered with the bundle's beat 1, and in the next cycle
``alb_hash_fold`` forms the first bucket of the first probe and its address.
The fold is built as one fixed XOR network per table width (1 to 24), with
the context ID folded into the same key because the fold is linear, and the
table width selects one of them, so no divide or variable loop is needed. The
walk-cache lookup still runs, which returns a restart from the walk start to
its first bucket: the lookup answer rewinds the probe, and the walk cache
never holds a hashed entry, so the lookup always misses.

A bucket request takes one line-buffer request slot and one record slot at
the read point of its bucket, ``3 + 2k`` for bucket ``k`` (the probe times 8
plus its place in the chain). The line answer is compared at once by
``alb_hash_step``: the four entries' ``V``, ``CTXID``, ``SIZE`` and ``TAG``
against the probe, the lowest hit taken, and the overflow pointer gathered
from the ``NEXT`` bytes. The outcome (hit, entry index, the entry's low 8
bytes, a flag for bits 127:125, the pointer) is stored for the walk. One
waiting hashed walk at a time holds the turn, a registered index chosen from
registered state, and only that walk asks for the check stage. Seven turns in
eight go to the oldest waiting walk, which lets it finish while snoops keep
replaying the others, and the eighth goes round-robin, so that a younger walk
waits for fewer than 128 turns. The hashed checks read the walk's state through this index, which
keeps them off the path from an R beat to the check stage. The check stage
takes one walk per cycle and selects the hashed or the radix outcome by the
walk's mode. For a hashed walk it runs, in one cycle, one of the steps below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome of the bucket
     - Check stage
   * - Read error
     - Access fault
   * - Hit
     - Leaf checks, then a result or an AtomicCompare on the entry
   * - No hit, pointer valid
     - Chain fault if the probe has read ``HBOUND`` buckets or the index was
       read in this probe, else the next bucket
   * - No hit, pointer clear
     - First bucket of the next size, else a page fault

The indexes read in the probe are kept per walk (7 of them, because the
eighth read ends the chain). A step to another bucket writes the new index
and its address, ``HBASE * 4096 + 64 * index``, into the walk's state, and
the walk issues it from the step arbiter in a later cycle. The address adds
the index's upper 18 bits to the low 18 bits of ``HBASE``, and the carry
flips each upper bit of ``HBASE`` whose lower upper bits are all set. Those
runs of set bits are kept in registers beside each walk's ``HBASE`` (26 bits
per walk, and one more set for the first bucket), written with it at the
start, so that the index, which arrives late, reaches each upper bit of the
address through one gate rather than a carry chain. The first bucket, the
next bucket and the bucket of a restart are placed in this way. The step also
writes the index that it leaves into the walk's chain history, one index for
each probe and place (40 per walk). A hashed walk
therefore holds the check stage for one cycle per bucket and never uses the
same-cycle issue of the radix path. A hashed walk refuses joins from the
check of a bucket that holds a hit or failed to read. An AtomicCompare of a
hashed entry uses the line of the bucket read, the entry index and the
entry's low 8 bytes. A compare failure, like a snoop of a bucket line,
restarts the walk from that bucket. The restart sets the probe and the place
in the chain, which is the bound count, takes the bucket's index from the
chain history (or the current index for the current bucket) and the probe's
visited indexes before that place, and reads the bucket again.

The fault fields of a hashed walk carry level 0. A miss on every size carries
no address, a chain fault carries the address of the last bucket read, and a
fault of the hit entry (its own checks, or every attached request failing
it) carries the entry's address.

Under a second stage ``HBASE`` is guest-physical, and the bucket addresses
that ``alb_hash_ctx`` keeps are GPAs. Each bucket is then read like a guest
table page of a radix walk (see `Nested walks`_):

#. The first-stage lookup answer, which rewinds the probe, starts a sub-walk
   for the first bucket's GPA, taken from the walk's registered first
   bucket. A GPA outside the second-stage width gets a guest-page fault with
   that GPA.
#. The sub-walk may hit the guest-table partition, and its leaf fills it, as
   for a table fetch. Only the first-stage lookup answer rewinds the probe.
#. The leaf of the bucket page does not issue from the check stage. The walk
   keeps the host page in its table field and goes back to the step arbiter,
   which sends the bucket request at that page with the GPA's low 12 bits.
#. At the check stage, a step to another bucket or to the next size starts a
   sub-walk for the new bucket's GPA, and a hit entry that some attached
   request passes starts the final sub-walk for the entry's page with the VA
   bits below its size added. The final sub-walk and its result are those of
   a radix nested walk.
#. An A/D update of the hit entry needs ``W`` and ``D`` in the second-stage
   leaf of the bucket page, with the same walk of that page as a write when
   ``D`` is clear and ``S2ADUE`` is set. The entry is then updated at its
   host-physical address, and the final sub-walk follows.

Every read of such a walk, sub-walk reads included, is recorded. A sub-walk
of a bucket page records at the sub-walk point of its bucket, ``2 + 2k``, and
a snoop of that sub-walk's lines or of the bucket line itself restarts the
walk from that sub-walk, with the bucket's GPA formed from the restored
index. The walk keeps the host page of only its current bucket, and the
sub-walk gives the second-stage leaf bits that an A/D update needs. A second-stage
sub-walk of a hashed walk takes the radix checks and the radix same-cycle
issue, and only a first-stage bucket step takes the hashed turn.

Nested walks
------------

Under a second stage, each walk context runs second-stage sub-walks between
its first-stage steps. A sub-walk translates one guest-physical address: the
address of the next first-stage PTE or hashed bucket (a table fetch) or the
final page. The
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
kind is updated where it is checked. The final sub-walk checks only the
accesses that pass the first-stage leaf, with ``A`` set, ``D`` set for a
write and ``U`` equal to the context's ``UMODE``, so a write that fails on a
clear ``D`` with ``S1ADUE`` clear sets no second-stage ``D``. A first-stage update needs ``W`` and
``D`` in the second-stage leaf of its table page, whose bits the walk keeps.
With ``W`` or ``D`` clear, the walk saves the first-stage PTE and walks the
table page again as a write without the guest-table partition. With ``W`` set
and ``S2ADUE`` set it sets the leaf's ``D`` by AtomicCompare when the PTE
still needs it, and then makes the first-stage update. Otherwise it ends with
a guest-page fault on that leaf, so the fault record carries the leaf's level
and address even when the table page came from a guest-table hit, which holds
no PTE address. The guest-table entry is refreshed by that walk when no update
is needed. After an update it keeps ``D`` clear until the next such walk,
which costs time but not correctness.

A refused or failed update must reach only the requests that needed it. When
the leaf already has ``A`` set, the update is made for ``D`` and so for the
attached writes alone. A read or execute request on its own would make no
update and get its translation. Two kinds of fault end such a walk, and both
are sent with ``we_pb_res_write_only`` set:

* A fault that ends the walk of a guest table page again as a write. The walk
  notes the first-stage PTE's ``A`` when it starts that walk
  (``wk_rewalk_dirty_only``), and the record carries the table page's GPA.
* An AXI error on the AtomicCompare. The walk context notes, when the
  AtomicCompare is granted, whether its compare value has ``A`` set
  (``wk_amo_dirty``), and keeps the note only when the answer is an error. This
  covers a walk of one stage, the first-stage update, the second-stage leaf of
  the final page and a hashed entry. The second-stage ``D`` update of a guest
  table page, and the first-stage update after it, take the note of the
  first-stage PTE in its place, because a first-stage ``A`` update needs that
  ``D`` too. That first-stage update takes the record level and address of
  the first-stage leaf (``wk_leaf_level``, ``wk_leaf_addr``), which the walk
  of the table page leaves unchanged.

The pending buffer gives the fault to the writes and sends every other
attached request back to dispatch, where it walks again or joins another
walk. With ``A`` clear the update is needed by every attached request that
passes its check, and they all take the fault. Either way no request is
answered before the update is made or refused, and a write is never answered
with ``D`` clear.

A request that a leaf refuses needs no update of that leaf, so a failed
update must not reach it with ``A`` clear either. The first-stage leaf bits
go with every fault after their check, and the second-stage ``D`` update of a
guest table page takes them from the saved first-stage PTE (``wk_s1_perm``),
as its refusal does. The final page's second-stage leaf goes in ``perm2`` with
the fault of its own update. The pending buffer then gives a page fault to a
request that the first-stage leaf refuses and a guest-page fault to one that
only the second-stage leaf refuses, as in `Pending buffer to walk engine`_.

The walk cache is filled from both stages. A second-stage pointer from level
4 or 3 fills the shared partition with its depth in the tag, and the leaf of
a guest table page fills the guest-table partition with the 4 KiB physical
page, the leaf bits and size, linked to the pointer above it. A first-stage
entry under a second stage also carries the guest-table link of the table it
was read from. The link comes from the walk's copy, or from a guest-table fill
answered in the cycle of the check or of the fill, and without it the fill is
dropped. ``alb_walk_links`` keeps the links of both stages and clears the
second-stage links at each sub-walk.

Reads of a table fetch are recorded at the sub-walk point of the first-stage
level whose table they translate, the first-stage PTE at the read point of
its level, and reads of the final sub-walk at the final point. The walk of a
table page again as a write records at the sub-walk point of that table. A
snoop restarts the walk from the matching point, as in `Walk engine`_. A
compare failure of a second-stage AtomicCompare restarts a table fetch from
its sub-walk and a final sub-walk from its own start.

The walk cache replays a walk only for an entry that the walk used, its
starting entry and the hits of its second-stage lookups. An entry that the
walk filled is pinned too, so that it stays while the walk links below it,
but its death does not replay the walk. It dies only with a line that the
walk read (its record replays the walk from that line) or with an entry that
the walk used. The walk cache then refuses the walk's fills until the walk
releases its pins, because the walk's links may still name the dead entry's
index.

Context cache
-------------

A lookup takes three cycles. In the first the lookup is registered. In the
second the 64 tags are compared, the one-hot hit becomes the payload RAM
address, the context ID is checked against ``CTX_NUM`` and the fetch slots
are compared. In the third the answer leaves from registers with the bundle
from the RAM output. An allocated fetch slot raises its read in the same
cycle as the answer. Beats 0 and 1 are captured in the slot, the entry is
checked on the last beat and installed in that cycle, and the fill notice
leaves one cycle later. The notice takes its bundle from the beats captured
in the slot, which is idle in the notice cycle and cannot receive new beats
yet, so the bundle needs no register of its own. Every cycle the snoop line is compared with all 64
entry lines and the 4 slot lines. An invalidation presented in one cycle
affects every answer from the next cycle on.

A lookup that needs a fetch and finds no free slot reserves the next free
slot for its context ID, unless a reservation is already held, and is
answered RETRY. While the reservation is held only a lookup of that context
may allocate a slot, and a poisoned fetch whose last beat arrives goes idle
instead of reading again. It installs nothing and sends a fill notice with
``retry`` set. The reservation clears when a lookup of its context is
answered anything but RETRY. The RETRY returns the request to the dispatch
queue, so a lookup of the reserved context always comes back, and fetches
that snoops keep poisoning cannot hold every slot from another context.

Table-line buffer
-----------------

In the request cycle the PTE's line is compared with the 32 tags, and with
the line of any invalidation arriving in the same cycle, which withholds a
hit. An invalidation (AtomicCompare issue, snoop or INVAL ALL) is compared
with the tags on arrival and applied to the line state one cycle later, so a
beat that arrives in the invalidation's own cycle still reaches its waiting
walks. A filling line counts as a hit when the beat holding the PTE is
already written. On a miss a victim is chosen round-robin among free lines
and then among valid lines that are not filling. In the next cycle the hit
beat is read from four RAM banks of 32 by 128 bits, and in the third cycle
the answer leaves with an 8:1 PTE select. The tag registers, the request's
tag compare and the invalidation compare are in ``alb_lb_match``, the read
queue is in ``alb_lb_read``, and the rest of the buffer is in
``alb_line_buf``.

The line buffer keeps a copy of the memory master's ID table: the line and
next beat of each read ID, written when the memory master takes the read, and
a flag that the ID belongs to the line buffer, cleared by the last beat. In
the cycle that a beat is at the R channel's port (cycle 0), the buffer places
it from its ID and decides, from its waiter registers as they stand, which
walks take it. A good beat goes to the PTE waiters of its line and beat, and
an error beat to every waiter of its line. A poisoned beat goes to no walk.
The poison and the ID's owned flag are applied to each read ID's waiters
before the ID selects them, and the error bit of the beat selects last, so
the port's ID and response only select among sets formed from registers. The
walks that take the beat (``lb_we_take_s0``) are selected through a decode of
the port's ID of their own, apart from the selects of the owned IDs that load
the beat's other decisions, which keeps that load off the path from the ID to
the walk engine's check pick. In the same cycle it decides
poison, the end of the line, a line read again and the bucket deliveries, and
writes the line state. For each read ID, flags formed from registers before
the beat arrives tell whether its last beat completes the line and whether
walks are left on it, so the port's ID only selects flags and waiter sets,
and these decisions are made from the selections side by side. For the walk
whose answer is decided in cycle 0, the ID's line is compared with both the
allocated and the matched line, and the decision picks one. The beat's walks, line and beat index are registered,
and in cycle 1 the beat is written to its bank and its walks are named to
the walk engine beside the data. A walk attached by the decision of cycle 0
is added to the registered walks. A walk attached in cycle 1 gets a HIT
answer carrying the registered beat. A request made in cycle 0 does not see
that beat as written, so it attaches and takes the beat in this way. A line
becomes hittable when its four beats are written. A poisoned or failed line with
walks still waiting is read again in the same line. An invalidation poisons the
beats placed from the cycle after its arrival. A beat at the port in the
invalidation's own cycle still reaches its walks, which the record of
consumed lines replays. A last beat in that cycle does not make its line
valid, and the line is read again for the walks still waiting on it or
attaching to it in that cycle. An invalidation poisons a
filling line only when its read has been accepted by the memory master. A
read still queued is held there by the snoop or AtomicCompare hold and
returns the new data. An AtomicCompare's invalidation arrives in the cycle
after its issue, when its hold has started.

The request cycle ends a path that starts at the check stage's registered
pick and runs through the check, so it only reduces the tag matches and chooses the victim, and the answer and the
allocation are decided from registers in the next cycle. A request from the
check stage is tentative, and the decision cycle drops it unless
``we_lb_req_keep`` is asserted. A dropped request neither answers, allocates,
attaches nor reads a line again. Its waiter updates in the request cycle
touch only a walk that holds its PTE and waits for nothing. The invalidation
rules are those of a kept request, because the match, the invalidation
compare and the decision stay in the same cycles. The line's state and
tag are written at the end of that decision cycle and are seen through a
bypass during it, so the victim is already filling for the next request, and
the round-robin pointer moves past the victim at the same time. The allocation's
read is offered to the memory master in the decision cycle straight from the
registers while the queue's output register is empty, so the AR leaves as
early as from a read register. Otherwise, or when it is refused, it moves
into the output register, and a read refused there is rotated to the back of
the queue. A waiting walk's state is also written one cycle after its
request, and the answer stands in for it until then. When the only walk left
for a poisoned or failed line is a request attaching in the cycle of the last
beat, the line is read again one cycle later and counts as filling in
between. An error beat reaches every walk waiting on its line, so the walks left at
a last beat are found for each read ID from the waiter registers before the
beat arrives, counting the walks that take a good beat, which at most makes
a spare read.

A walk engine restart applied in a beat wait takes the walk off the waiter
registers with ``we_lb_leave``, as a request of that walk in cycle 0 does. The
walk is dropped from its queued line delivery too, it is not counted among
the walks left on its line at a last beat, so a poisoned line that nobody
waits for any more is released at its last beat instead of read again, and
no bucket delivery is queued for it. The leave is registered before it is
taken out of the next cycle's beat walks, which keeps it off the path from
the R channel, and a line delivery picked or named in the leave's cycle is
dropped. ``lb_we_wait_poison`` is registered from the waiter registers and
the poison bits.

A bucket request reads all four banks on a hit. A bucket waiter is left out
of the good-beat broadcast and is queued for a delivery when its line
completes. One delivery per cycle, lowest walk first, reads all four banks
in the next cycle. A PTE hit in the cycle a delivery is picked would need
the same banks, so it is answered RETRY and a retry wake follows. A line
with a queued delivery is never chosen as a victim. Its pin is a register,
set in the cycle of the last beat that queues the delivery (the line still
fills in that cycle) and kept while a walk's delivery stays queued. A bucket
request served in the cycle of its line's last beat is pinned in its
decision cycle from the registered match. Among the candidates, the victim is
the first line at or above the round-robin pointer, else the first overall.
It is found by a balanced tree over both sets, and every term of the choice
comes from registers.

Memory master
-------------

A read request takes one cycle to ``m_axi_arvalid``. In that cycle the
request is compared against the lines of outstanding AtomicCompares and the
snoop windows, the lowest free ID is chosen (line reads and AtomicCompares
together hold at most 28), and the three read ports are arbitrated
round-robin. An R beat is routed through the ID table to its owner in the
next cycle, and its data is registered for every owner. The line buffer takes
the ID of each read it issues and places its beats from its own copy of the
table, so that its decisions in the beat's cycle start at the port. One write (AtomicCompare or plain) is in the AW and W stage at a
time. An AtomicCompare finishes when both its R beat and its B response are
in, and its line is held from the cycle after its issue until then. An
AtomicCompare is not issued in the cycle of an invalidating AC handshake
(``sn_ax_ac_inv``), which is the one path from the snoop port into the write
issue.

Plain writes from the command queue and the fault queue share ID 32, so the
memory returns their B responses in issue order. The master keeps up to 16
fault-record writes and one SYNC completion write outstanding. A waiting
completion write takes the next turn of the write stage, ahead of an
AtomicCompare and of a fault record, so it never waits for fault records. A
17-entry FIFO of one bit per write, pushed when a port's write is taken,
records which port each write came from. A B response with ID 32 pops the
FIFO and reaches that port as its done pulse (with the error bit) in the next
cycle. While the FIFO is full, neither plain write port is ready.

The ID table, the read arbitration and the R routing are in
``alb_axi_master``. The write arbitration, the AW and W registers and the B
FIFO are in ``alb_ax_write``, and the AtomicCompare slots with the read hold
on their lines and on the snoop windows are in ``alb_ax_amo``.

Fault queue
-----------

The fault queue writes the records of two rings, the fault ring and the
page-request ring, through one write engine and one 16-place queue of record
writes. Records are taken in the order in which they arrive on
``pb_fq_rec_*``, and ``pb_fq_rec_prq`` names the ring. Each ring has its own
base, size, head, tail, write index, enable and flags, and the same rules
apply to both. The queue holds 16 records of 219 bits (3,504 bits), which is
below the RAM threshold, so it is built from flops. Each place also has three
flag bits: it holds a live record, the record is a page request, and the
record's write has been loaded and is owed its B response. Places are freed
out of order, so they are not kept as a ring. A 16 x 16 age matrix records,
for each place, which places hold older records, and a new record is made
younger than every record that stays.

A record from the pending buffer is registered on arrival and checked in the
next cycle. A fault record is ignored with ``FQ_CTRL.EN`` clear. Otherwise it
takes a place in the queue, or it is dropped and ``fq_rg_ovf`` pulses when
the queue is full or when the fault ring has no free slot. A page-request
record is taken in the same way, but it is never dropped with an overflow,
because the pending buffer stalls only when the fault queue reports room. The
ring check counts every live record of that ring in the queue as if its
write had already moved the tail, so it drops a record exactly when the
tail, advanced past every queued record, would reach the head. A record
keeps its place until its write's B response arrives or until it is dropped.
The lowest free place and the count of places in use are computed from the
next state of the flags and registered, so a new record is stored with an
enable from a flop and the full check reads a register.

``fq_pb_prq_room`` is high when a page-request record presented in this cycle
will be taken in the next. It counts the record in the input register as
taken when it will be, so that a record presented while room was reported is
never dropped. Places and slots that are freed in the current cycle are not
counted, which keeps the B channel off the stall decision. The signal is
built from flops and register outputs only, and it is low while
``PRQ_CTRL.EN`` is clear.

The oldest live record not yet loaded is loaded into the write stage, which
holds the address (the ring's base + 32 x the ring's write index) and the
record until the memory master takes it. The age matrix chooses that record
from the next state of the flags, and the choice is registered, so the
record store is read with a select from a flop. A record dropped in the
cycle of its load is not loaded, and the next one is chosen for the
following cycle. Each ring's write index runs ahead of its tail by its
writes in flight. The memory master keeps up to 16 plain writes outstanding
and takes a two-beat record every 3 cycles, so the writes of a burst of 16
faults are all issued within 48 cycles. Faults that arrive faster than one
per 3 cycles for longer fill the queue, and fault records are then dropped
even though the ring has room.

Each loaded write enters a 16-entry queue of owed writes, which holds the
write's place, its ring and a dropped flag. Because plain writes complete in
order, each B response belongs to the oldest owed write. The response to a
dropped write is ignored, errors included. An OKAY response to any other
write advances the tail of that record's ring and frees the place.

An error response drops the record and pulses ``fq_rg_err`` or, for a page
request, ``fq_rg_prq_err`` together with ``fq_pb_prq_err_valid`` and the
record's stall tag on ``fq_pb_prq_err_stag``. The later writes already
issued, the one in the write stage included, may have been addressed one slot
too far. Every other owed write is marked dropped, so no stall tag is
reported for them. The loaded flag of every place is cleared and both write
indexes are set to their unchanged tails, so those records are loaded again
in age order. The records of the failed ring land one slot lower, and the
records of the other ring land again in the slots they were first written
to. The write stage stays idle in the cycle of the rewind. Holding every
write until the B of the one before would avoid the second write, but it
would allow only one record per write latency. The rewrite costs bandwidth
only after an error.

A record can be dropped before its write has its B response:

* Clearing ``PRQ_CTRL.EN`` drops every page-request record. The writes
  already issued complete, and their B responses are ignored, so the tail
  stays where it was and the next page request is written at it.
* Clearing ``FQ_CTRL.EN`` drops the fault records that have not been loaded.
  A record already loaded is still written and moves the tail.
* A write of ``FQ_LOG2`` (``rg_fq_ring_clr``) drops every fault record and
  sets the fault ring's tail and write index to zero. ``rg_prq_ring_clr``
  does the same for the page-request ring.

The drop is decided from the register outputs in the cycle in which they
change, and the places are free from the next cycle, whatever writes are
owed ahead of them. A dropped record whose write is owed gives up its place
too, and the entry of that write in the owed queue is marked dropped in the
same cycle. A freed place can therefore take a new record while the dropped
write of its old record is still owed, because the owed queue and not the
place names that write's ring. Records of the other ring are not touched.

``fq_rg_prq_busy`` is high while a page-request record is in the input
register or holds a place. It also stays high after ``PRQ_CTRL.EN`` is
cleared until the B responses of every write issued before that, of either
ring, have arrived. A counter is loaded with the number of writes owed when
the enable falls and counts them down. The unit never has more than 16
writes owed, dropped ones included, and a record waits for its load while
the owed queue is full. With 16 writes owed the unit holds every entry of the
master's FIFO, and a SYNC completion write waits for the next B response.

Snoop unit
----------

The snoop unit keeps the snoops between AC and CR in a 4-entry ring in AC
order, each with its line, its kind and an age counter. ``snp_ac_ready`` is a
flop that is high while fewer than 4 entries will be in use in the next cycle,
so the first snoop after reset is taken at the second edge. An observe snoop
is complete when it is written. An invalidating snoop is registered and
presented in the next cycle to the line buffer, the context cache, the walk
cache and the record of consumed lines. When the line holds a context entry,
its context ID also goes to the pending buffer, which drops its context
answers in flight and buffered, as it does for an INVAL, if one of them is for
that context. A context bundle taken before the snoop could otherwise start a
walk after the CR. The CR of the oldest entry leaves once that entry is
complete.

An invalidating entry is complete from the cycle after its age reaches 3 with
``wc_busy`` low, or its age reaches 11. By age 3 the record has turned every
matching walk into a replay and the line buffer and context cache have
applied the snoop. ``wc_busy`` is high from the walk cache's match cycle to
the end of every cascade, so a low value at age 3 or later means that this
snoop's cascade has ended. An age of 11 covers the deepest cascade, so a walk
cache kept busy by other work delays a CR by at most that.

Each invalidating entry drives one of the 4 held-line outputs
(``sn_ax_win_*``) from the cycle after its AC handshake to its CR handshake.
The outputs come from flops, which keeps the snoop port off the read issue
path. A read that the memory master chooses in the cycle of the AC handshake
is not held, and the application in the next cycle poisons its fill.

The record of consumed lines answers a snoop two cycles after it is
presented. In the second of those cycles the walk engine drops any walk-cache
fill of a walk that the snoop matches, because the walk cache has already
compared the snoop with the fill register. Later fills of that walk are
stopped by its pending restart.

Register file
-------------

The offset of an APB access is registered in its setup phase, and the access
phase decodes it from that register. APB4 holds the address and direction from
the setup phase through the access phase, so the decode sees the same offset
as the bus. A write takes effect at the end of the access phase. The ring
clears of a ``CMDQ_LOG2`` or ``FQ_LOG2`` write (``rg_cq_ring_clr`` and
``rg_fq_ring_clr``) are flops set by the setup phase of that write. They pulse
in its access phase, and no APB input reaches the pointers of the command
queue or the fault queue. ``pready`` comes from a flop, so it is low in reset.
Status bits are set by event pulses from the units, and an event wins over a
write-one-to-clear in the same cycle. ``IRQ_STATUS.ERROR`` is a bit of its
own, set by every error pulse from the command queue or either ring of the
fault queue, so clearing a ring's ``ERR`` flag leaves it set.
``IRQ_STATUS.FAULT`` and ``IRQ_STATUS.PRQ`` are the comparisons of each ring's
head with its tail. The interrupt outputs, ``irq_prq`` included, are
registered.

Writes of ``PRQ_BASE_LO``, ``PRQ_BASE_HI`` and ``PRQ_LOG2`` are taken only
while ``PRQ_CTRL.EN`` is clear and the fault queue reports
``fq_rg_prq_busy`` low, and are otherwise ignored without an error. The busy
flag is known only in the access phase, so an accepted ``PRQ_LOG2`` write
sets ``rg_prq_ring_clr`` for the following cycle. At the end of that cycle the
new size is loaded and ``PRQ_HEAD`` and the fault queue's tail are set to zero
together, so the tail never meets the new size and ``irq_prq`` does not pulse.
No access completes in that cycle, because every APB transfer takes two.
``PRQ_LIMIT`` stores bits 6:0 of the written value, or 64 when they are above
64.

Command queue
-------------

The command queue reads the ring into two line buffers. A read is sized when
it is issued, from the fetch pointer up to the end of its line or up to
``CMDQ_TAIL``, whichever comes first, so a slot beyond the tail is never taken
and is read again once the tail covers it. A buffer is freed when the last of
its commands has started, and the next read can then be issued into it, so
the line that follows an executing command is normally already in the block.
The executor starts the command at ``CMDQ_HEAD`` once its whole line has
arrived, because a fetch error on any beat cancels the line.

An INVAL waits until every enabled client has room for one more shootdown, and
the clients enabled at that check are armed for it. It is then broadcast for
one cycle on ``cq_inv_*`` to the pending buffer, the walk engine, the context
cache, the walk cache and the line buffer (``cq_inv_all`` for INVAL ALL).
Every holder except the walk cache applies it in that cycle. The walk cache
raises ``wc_busy`` from the next cycle until its cascade has ended, so the
INVAL counts as applied in the first cycle in which the broadcast is over and
``wc_busy`` is low, or 11 cycles after the broadcast. Snoops and replacements
also raise ``wc_busy``, and the INVAL's own cascade has ended by then, as a
snoop's has at the same age. In that cycle the INVAL is queued for every client that
has stayed enabled since it was armed, and the head moves past it. A client
enabled after the room check misses the INVAL, because its room was not
counted.

The shootdown queues keep the last four INVALs in one shared ring. A client
takes every INVAL in order from the first one armed after its enable, so the
INVALs that it has not yet loaded are always the newest ones and a per-client
count is enough to find them. Each client has its own output register, a
count of queued shootdowns and a count of owed acks. The owed count rises at
each handshake and falls at each ack while it is not zero. Clearing a
client's ``CLIENT_EN`` bit zeroes the queued count only. A shootdown already
on its port stays there until its handshake, because a valid is never
withdrawn, and that handshake adds to the owed count. Because the owed count
survives a disable, the acks that a client sends after it is enabled again
pay for its old shootdowns first. A client enabled again with 4 owed acks
stalls the ring like any other full client.

The queue keeps one bit per walk for an AtomicCompare, set when the walk
engine creates it (``we_cq_amo_new``), before it has an AXI ID, and cleared by
the done pulse of the memory master. A walk has at most one, so the bit is
exact. From the broadcast to the end of its application an INVAL adds every
set bit to the owed set, and each done pulse clears its bit. A SYNC completes
once every enabled client has no shootdown queued, on its port or owing an
ack, and the owed set is empty. With
``WR`` set it then presents the completion write, one beat with the four
strobes of the completion word, and waits for its B. ``IRQ_STATUS.CMD`` is set
by a pulse at completion, after the B when both flags are set.

RESUME and STALL_TERM are applied in one cycle after they start, as an INVAL
is applied: ``cq_pb_rel_valid`` pulses for that cycle with the release kind
(RETRY, ABORT or TERM), the stall tag and the context ID taken from the
command, and the head then moves past the command. They send no shootdown and
wait for nothing, so a SYNC behind them completes as before, once they have
been applied. The pending buffer acts on the pulse in the cycle it arrives.
An opcode other than 0x01 to 0x04 is an illegal command.

A fetch error, an illegal command or a completion write error pulses
``cq_rg_err`` with its code. The executor stops with the head at the command,
every buffer is dropped (a read still in flight is drained before its buffer
is used again), and fetch restarts from the head when ``CMDQ_STATUS.ERR`` is
cleared. Clearing ``CMDQ_CTRL.EN`` stops fetch and the start of new commands,
and the buffers are dropped once the started command has completed.

The table gives the cycles from the last shootdown ack to the completion at
the block's ports, with no AtomicCompare owed and every ready high. The SYNC
is already in a buffer when the acks come back, because its line was read
ahead while the INVAL waited for them.

.. list-table::
   :header-rows: 1
   :widths: 60 15

   * - SYNC completion
     - Cycles
   * - Last ``cl_sd_ack`` to the W handshake of the completion write
     - 3
   * - Last ``cl_sd_ack`` to ``irq_cmd`` rising, ``IRQ`` only
     - 3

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

RAMs
====

Arrays that are read by index alone sit behind the RAM wrappers of
``rtl/common``. Arrays that are matched all at once, such as tags, source
lines, parent links, the record of consumed lines and the pending buffer's
entries, are flops in their units. A wrapper of 4,096 bits or less is built
from flops. A larger one is built from the PDK's RAM macros, tiled in depth and
width, and the wrapper picks at elaboration the macro whose tiling takes the
least area, counting a 2 um halo around each macro. Where a unit splits one
array over several wrappers, each wrapper is given the size of the whole array
(``ARRAY_BITS``), so the split does not move the array into flops. Both builds
give the unit the same cycle behaviour, so you can change an array's size
without touching the unit's control.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Wrapper
     - Macros it can pick
     - Behaviour seen by the unit
   * - ``alb_ram_1r1w``
     - ``fakeregfile`` 32x46, 64x64, 128x64
     - A write at the clock edge while ``wr_en`` is high. Read data one cycle
       after ``rd_en``, the old word on a write to the same address in the
       same cycle, and held until the next read.
   * - ``alb_ram_1r1w_lanes``
     - as ``alb_ram_1r1w``
     - As ``alb_ram_1r1w``, but ``wr_lane`` selects the lanes of the word
       that a write changes. The build follows the size of the whole array.
   * - ``alb_ram_1p``
     - ``fakeram7`` 64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34,
       256x256, 2048x39 and ``fakeram`` 32x46, 64x20, 64x22, 256x64,
       256x128, 512x8
     - A write while ``en`` and ``we`` are high, else a read while ``en`` is
       high. Read data one cycle after the read, held over writes and idle
       cycles.

The table gives the arrays of the block and how they are built.

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 30

   * - Array
     - Wrapper
     - Words x bits
     - Build
   * - Walk-cache payload
     - ``alb_ram_1r1w``
     - 256 x 55
     - 2 ``fakeregfile_128x64``, one per half of the entries
   * - Context payload
     - ``alb_ram_1r1w``
     - 64 x 199
     - 4 ``fakeregfile_64x64`` side by side
   * - Line-buffer data
     - ``alb_ram_1r1w``, one per beat, sized as the whole array
     - 4 x (32 x 128)
     - 12 ``fakeregfile_32x46``, three side by side in each bank

The register-file macros have one read and one write port on separate
clocks, both tied to ``clk``, and a bit write mask that the wrapper holds at
all ones. A read of a word that is written in the same cycle is undefined in
the macro. The wrapper therefore registers each write and writes it to the
macro one cycle later, and a read of the address of that registered write
takes the registered data in place of the macro's output. A read in the cycle
of a write still sees the old word. The one-port macros have no write mask,
and their output is undefined after a write or an idle cycle. Every macro
build keeps the last word read in a register and selects it when the
previous cycle held no read. The macro build thus adds one word of flops
(one-port) or two (one-read one-write), an address compare and a 2:1 select
after the macro's output, which is well inside the cycle because the
macros' clock-to-output delay is 218 ps.

The line buffer keeps its cycle budget with its banks in macros. A bank is
read in the answer's decision cycle and its word leaves in the next, so a hit
reaches the step 2 cycles after its request. Every arriving beat is written
to its bank, and the beat broadcast to waiting walks is taken from the
memory master's R beat, not from the bank. A bucket request or a delivery
reads the four banks in one cycle, each through its own read port. The
longest path from a bank's macro runs through the walk engine's check stage
to the line buffer's next request decision and meets the clock in the
netlist of ``make synth``.

Synthesis reads the macros' slow-corner Liberty and keeps them as black
boxes, so their models are not in ``rtl/alb.f``. The simulation models in
``rtl/macro_models`` carry the module and pin names of each macro's LEF and
Liberty, and ``rtl/macro_models/macro_models.f`` lists them for the
testbench and the lint. The elaboration check reads them as trusted files
and keeps the macros as black boxes. A model drives X on its output after a
write, an idle cycle or a read of a word written in the same cycle, and an
unknown enable or address corrupts the whole array, so a simulation shows any
unit that relies on what the macros leave undefined. The unit test ``ram``
compares every wrapper, in shapes that take flops and macros, with a
reference array under random traffic that often reads a word just written.
