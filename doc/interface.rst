=====================================
Alberta-PTW interface specification
=====================================

The design
==========

Alberta-PTW is a page-table walk coprocessor for an accelerator whose 16
compute clusters keep their own TLB slices and share virtual memory with a
RISC-V host. Each cluster (a client) sends its TLB misses on a request port
and receives one response per request. The block holds up to 64 requests,
runs up to 16 walks at once and reads the tables over one AXI master. Another
agent may rewrite any table while traffic runs. A snoop port tells the block
when a line that it has read is written, and a command ring in memory carries
software invalidations, SYNC and the shootdowns that the block forwards to the
clients. A context can ask that its recoverable faults stall until software
has mapped the page, and the block then reports them on a page-request ring.

::

    16 request ports  --> intake --> pending buffer (64) --> dispatch --> walk engine (16 walks)
    16 response ports <----------------'     ^    |            |           |            |
    16 shootdown ports <-- command queue ----'    |      context cache  walk cache  line buffer
                                |       fault queue <'          |                     |
    APB4 --> registers          '------------+------------------+----- memory master -'--> AXI4/AXI5
    snoop AC/CR --> snoop unit --> line buffer, walk cache, context cache, walks, fills

Translation is chosen per context at run time. The first stage is bare,
Sv39, Sv48, Sv57 or the block's own hashed format, and it may run over a
second stage of Sv39x4, Sv48x4 or Sv57x4. Pages are 4 KiB, 64 KiB (Svnapot),
2 MiB, 1 GiB and 512 GiB. The block keeps a 64-entry context cache, a
256-entry walk cache of non-leaf entries and a 32-line buffer of table lines.
None of these caches is visible at the ports except through timing, because
every line they hold is kept coherent by snoops.

The block has one clock (``clk``, 333 MHz) and one active-low asynchronous
reset (``rst_n``). It is a single clock and reset domain. Translation
prefetch, MSI interrupts, parity and performance counters are not part of
this release.

Conventions
-----------

Per-client signals are packed vectors. Client ``i`` of a field of width ``W``
is at bits ``[i*W +: W]``. Bit 0 of a memory structure is bit 0 of its lowest
byte, and every structure in memory is little-endian. A PPN is a 4 KiB page
number. A line is 64 bytes, aligned. A beat is 16 bytes. A handshake on a
valid/ready pair happens on a rising edge of ``clk`` at which both are high.
For every valid/ready pair, the side that drives ``valid`` holds it and its
payload stable from the cycle it rises until the handshake, and ``valid`` never
depends on ``ready``.

Ports
=====

The widths below are those of the first release. Every name is exactly as in
the top-level module ``alb_top``.

Clock and reset
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock. Every port is sampled on its rising edge.
   * - ``rst_n``
     - in
     - 1
     - Active-low reset. Assertion is asynchronous. Deassertion must be
       synchronous to ``clk``.

Client request ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cl_req_valid``
     - in
     - 16
     - Request valid, one bit per client.
   * - ``cl_req_ready``
     - out
     - 16
     - Request ready, one bit per client. It may depend on ``cl_req_valid``.
   * - ``cl_req_ctxid``
     - in
     - 16 x 16
     - Context ID. It indexes the device-context table.
   * - ``cl_req_va``
     - in
     - 16 x 64
     - Virtual address. Bits 11:0 are ignored.
   * - ``cl_req_acc``
     - in
     - 16 x 2
     - Access type: 0 read, 1 write, 2 execute. Code 3 is reserved and is
       handled as a read.
   * - ``cl_req_tag``
     - in
     - 16 x 8
     - Client tag, returned unchanged with the response.

A request is accepted on the handshake of ``cl_req_valid[i]`` and
``cl_req_ready[i]``. The block accepts at most one request per cycle over all
clients, granted by weighted round-robin. A client keeps the grant for up to
its weight (``CLIENT_CFG.WEIGHT``) of consecutive acceptances while it keeps
requesting. Because ``cl_req_ready`` may depend on ``cl_req_valid``, you must
keep ``valid`` and the request fields stable until the handshake.

Request credits limit what one client can hold in the block. A request is
outstanding from its handshake until its response is sent. ``cl_req_ready[i]``
is low while client ``i`` has ``CLIENT_CFG.LIMIT`` requests outstanding (4
after reset, so a limit of 0 stops the client). The pending buffer keeps one
of its 64 entries for each client's first request, so a client with no
request outstanding and a nonzero limit is always accepted within its turn of
the round-robin, whatever the other clients hold. The requests beyond each
client's first share the other 48 entries, and ``cl_req_ready[i]`` is also
low for such a request while all 48 are held. An entry freed by a response can
take a request accepted in the same cycle. A credit taken back by a response can be used from
the cycle after that response. Tags need not be unique, but a client that
reuses a tag while it is outstanding cannot tell the two responses apart.

Client response ports
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cl_rsp_valid``
     - out
     - 16
     - Response valid for one cycle, one bit per client. There is no ready.
   * - ``cl_rsp_tag``
     - out
     - 16 x 8
     - Tag of the request that is answered.
   * - ``cl_rsp_fault``
     - out
     - 16 x 4
     - Fault cause (see `Fault causes`_). 0 is a translation.
   * - ``cl_rsp_ppn``
     - out
     - 16 x 44
     - Physical page number of the requested 4 KiB page.
   * - ``cl_rsp_size``
     - out
     - 16 x 3
     - Size code at which you may cache the translation.
   * - ``cl_rsp_span``
     - out
     - 16 x 3
     - Size code of the first-stage leaf. You match shootdowns by VA against
       this size.
   * - ``cl_rsp_perm``
     - out
     - 16 x 8
     - Permissions ``{D, A, G, U, X, W, R, V}``, bit 0 is V.
   * - ``cl_rsp_credit``
     - in
     - 16
     - Response credit. Each cycle high returns one credit.

The response ports are credit based. The block holds a response credit count
per client, which is zero after reset. Each cycle in which
``cl_rsp_credit[i]`` is high adds one credit, and each response sent to client
``i`` takes one. The block sends a response only while it holds a credit, and a
credit returned in cycle t can be used from cycle t+1. A response is a single
cycle of ``cl_rsp_valid[i]`` with its fields, and it is committed in the cycle
it is sent. You return one credit for each free slot of your response buffer,
so after reset you pulse ``cl_rsp_credit`` once per slot, and later once for
each slot that you free. At most 15 credits may be held by the block. A pulse
that would raise the count above 15 is ignored.

A client may receive one response per cycle. Responses to one client leave in
any order and are matched by tag. The fields of ``cl_rsp_*`` are don't-care
while ``cl_rsp_valid`` is low.

Response fields
~~~~~~~~~~~~~~~

For a translation, ``cl_rsp_fault`` is 0 and the other fields are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Value
   * - ``ppn``
     - Physical page number of the 4 KiB page that holds the requested VA, not
       rounded to ``size``.
   * - ``size``
     - The page size you may cache. For a single-stage walk it is the leaf's
       size. For a nested walk it is the smaller of the two stages' leaf
       sizes.
   * - ``span``
     - The size of the first-stage leaf. It equals ``size`` for a
       single-stage walk and for a context with a bare first stage.
   * - ``perm``
     - ``R``, ``W`` and ``X`` are the AND of both stages' leaf bits. ``U``
       and ``G`` are the first-stage leaf bits. ``A`` is 1. ``D`` is the
       first-stage D AND the second-stage D, after any A/D update. ``V`` is
       1. Without a second stage, the second-stage bits count as all ones.

A bare first stage counts as a leaf with ``V``, ``R``, ``W``, ``X``, ``A``
and ``D`` set, ``G`` clear and ``U`` equal to the context's ``UMODE``. For a
context whose two stages are both bare, ``ppn`` is ``VA[55:12]``, ``size``
and ``span`` are 4 KiB, and ``perm`` holds those bits. For a bare first stage
over a second stage, ``size`` and ``span`` are the second-stage leaf's size.

On a fault, ``ppn``, ``size``, ``span`` and ``perm`` are zero.

Size codes
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 60

   * - Code
     - Size
     - VA shift
     - Where it comes from
   * - 0
     - 4 KiB
     - 12
     - Leaf at level 0
   * - 1
     - 64 KiB
     - 16
     - Svnapot leaf at level 0, or a hashed entry of size 1
   * - 2
     - 2 MiB
     - 21
     - Leaf at level 1
   * - 3
     - 1 GiB
     - 30
     - Leaf at level 2
   * - 4
     - 512 GiB
     - 39
     - Leaf at level 3

Codes 5 to 7 are never sent.

Shootdown ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Signal
     - Dir
     - Width
     - Description
   * - ``cl_sd_valid``
     - out
     - 16
     - Shootdown valid, one bit per client.
   * - ``cl_sd_ready``
     - in
     - 16
     - Shootdown ready, one bit per client.
   * - ``cl_sd_scope``
     - out
     - 16 x 3
     - INVAL scope (see `INVAL scopes`_).
   * - ``cl_sd_ctxid``
     - out
     - 16 x 16
     - Context ID field of the INVAL command.
   * - ``cl_sd_asid``
     - out
     - 16 x 16
     - ASID field of the INVAL command.
   * - ``cl_sd_vmid``
     - out
     - 16 x 14
     - VMID field of the INVAL command.
   * - ``cl_sd_va``
     - out
     - 16 x 64
     - VA field of the INVAL command.
   * - ``cl_sd_ack``
     - in
     - 16
     - Shootdown acknowledge, one pulse per shootdown.

Each INVAL command is sent to every client enabled in ``CLIENT_EN`` as one
shootdown, a valid/ready transfer that carries the command's fields unchanged.
Fields that the scope does not use are don't-care. You answer every
shootdown, in the order received, with one cycle of ``cl_sd_ack``, at the
earliest in the cycle after its handshake. Before you ack a shootdown you must
have dropped every translation in its scope that you received before the
shootdown's handshake. You may drop more than the scope. You owe the ack of
a shootdown from its handshake on, also when your bit of ``CLIENT_EN`` is
cleared later (see `SYNC`_). An ack with no shootdown outstanding is ignored.

The block keeps up to 4 shootdowns per client that are queued or awaiting
their ack. The command ring stalls while any enabled client has 4, so a slow
client delays later INVALs and SYNCs but never a response.

AXI master
----------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``m_axi_arvalid``
     - out
     - 1
     - Read address valid.
   * - ``m_axi_arready``
     - in
     - 1
     - Read address ready.
   * - ``m_axi_arid``
     - out
     - 6
     - Read ID, 0 to 31.
   * - ``m_axi_araddr``
     - out
     - 56
     - Read address.
   * - ``m_axi_arlen``
     - out
     - 8
     - Burst length minus one. Always 3.
   * - ``m_axi_arsize``
     - out
     - 3
     - Beat size. Always 4 (16 bytes).
   * - ``m_axi_arburst``
     - out
     - 2
     - Burst type. WRAP for table line reads, INCR for context and command
       fetches.
   * - ``m_axi_arcache``
     - out
     - 4
     - Memory type. Always ``4'b0011`` (normal, non-cacheable, bufferable).
   * - ``m_axi_arprot``
     - out
     - 3
     - Protection. Always ``3'b001`` (privileged, secure, data).
   * - ``m_axi_rvalid``
     - in
     - 1
     - Read data valid.
   * - ``m_axi_rready``
     - out
     - 1
     - Read data ready. High at all times out of reset.
   * - ``m_axi_rid``
     - in
     - 6
     - Read data ID.
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data.
   * - ``m_axi_rresp``
     - in
     - 2
     - Read response.
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst.
   * - ``m_axi_awvalid``
     - out
     - 1
     - Write address valid.
   * - ``m_axi_awready``
     - in
     - 1
     - Write address ready.
   * - ``m_axi_awid``
     - out
     - 6
     - Write ID. 0 to 31 for an AtomicCompare, 32 for a plain write.
   * - ``m_axi_awaddr``
     - out
     - 56
     - Write address.
   * - ``m_axi_awlen``
     - out
     - 8
     - Burst length minus one, 0 or 1.
   * - ``m_axi_awsize``
     - out
     - 3
     - Beat size. Always 4 (16 bytes).
   * - ``m_axi_awburst``
     - out
     - 2
     - Burst type, INCR or WRAP.
   * - ``m_axi_awcache``
     - out
     - 4
     - Memory type. Always ``4'b0011``.
   * - ``m_axi_awprot``
     - out
     - 3
     - Protection. Always ``3'b001``.
   * - ``m_axi_awatop``
     - out
     - 6
     - Atomic operation. ``6'b110001`` (AtomicCompare) or ``6'b000000``.
   * - ``m_axi_wvalid``
     - out
     - 1
     - Write data valid.
   * - ``m_axi_wready``
     - in
     - 1
     - Write data ready.
   * - ``m_axi_wdata``
     - out
     - 128
     - Write data.
   * - ``m_axi_wstrb``
     - out
     - 16
     - Write strobes.
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst.
   * - ``m_axi_bvalid``
     - in
     - 1
     - Write response valid.
   * - ``m_axi_bready``
     - out
     - 1
     - Write response ready. High at all times out of reset.
   * - ``m_axi_bid``
     - in
     - 6
     - Write response ID.
   * - ``m_axi_bresp``
     - in
     - 2
     - Write response.

The port follows the AXI4 handshake rules, and AXI5 for the atomic
transactions. The block issues only the transactions in the table below. Each
read and each AtomicCompare takes an ID from a pool of 32 (0 to 31) that is
never shared by two outstanding transactions, so the memory may return reads
in any order and interleave the beats of different IDs. At most 32 reads and
AtomicCompares are outstanding together, and 4 of the IDs are kept for context
and command fetches. Plain writes all use ID 32 and complete in order. Up to
16 record writes, of fault and page-request records together, and one SYNC
completion write are outstanding at once.

.. list-table::
   :header-rows: 1
   :widths: 18 16 8 8 8 10 32

   * - Transaction
     - Address
     - ID
     - LEN
     - SIZE
     - BURST
     - Data
   * - Table line read (PTE or hashed bucket)
     - The 16-byte beat that holds the PTE, or the bucket's first beat
     - 0-31
     - 3
     - 4
     - WRAP
     - One 64-byte line
   * - Context fetch
     - The entry's first beat
     - 0-31
     - 3
     - 4
     - INCR
     - The 64-byte entry, beat 0 first
   * - Command fetch
     - The first beat of a ring line
     - 0-31
     - 3
     - 4
     - INCR
     - Four commands
   * - AtomicCompare (A/D update)
     - The 8-byte PTE or hashed-entry word
     - 0-31
     - 0
     - 4
     - INCR if address bit 3 is 0, WRAP if it is 1
     - See `A/D update by AtomicCompare`_
   * - SYNC completion write
     - The completion address with bits 3:0 cleared
     - 32
     - 0
     - 4
     - INCR
     - 4 bytes at the completion address, ``WSTRB`` set for those 4 bytes only
   * - Fault record write
     - ``FQ_BASE`` + 32 x the record's slot (see `Fault queue`_)
     - 32
     - 1
     - 4
     - INCR
     - 32 bytes, every strobe set
   * - Page-request record write
     - ``PRQ_BASE`` + 32 x the record's slot (see `Page-request ring`_)
     - 32
     - 1
     - 4
     - INCR
     - 32 bytes, every strobe set

A read response of SLVERR or DECERR on any beat makes the read an error
from that beat on. A context or command fetch with an error on any beat is a
failed fetch. A table line with an error on any beat is never installed, and
every walk waiting on the line when the error beat arrives gets the error. A
walk that has already taken its PTE from an earlier beat of the same read
with an OKAY response keeps it, because the block hands the critical beat to
the walk as it arrives. In a table line read the first beat holds the PTE of
the walk that caused the read, so that walk gets the error only when the
first beat carries it. EXOKAY is never expected and is treated as OKAY. What an error does
depends on the reader (see `Errors`_). The block never issues exclusive,
narrow or FIXED transactions.

Snoop port
----------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``snp_ac_valid``
     - in
     - 1
     - Snoop address valid.
   * - ``snp_ac_ready``
     - out
     - 1
     - Snoop address ready.
   * - ``snp_ac_addr``
     - in
     - 56
     - Physical address of the snooped line. Bits 5:0 are ignored.
   * - ``snp_ac_kind``
     - in
     - 1
     - 0 observe, 1 invalidate.
   * - ``snp_cr_valid``
     - out
     - 1
     - Snoop response valid. The response carries no data and no status.
   * - ``snp_cr_ready``
     - in
     - 1
     - Snoop response ready.

The snoop port is modeled on the AC and CR channels of ACE but is not ACE.
See `Snooping and coherence`_ for its rules.

APB4 register port
------------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``apb_psel``
     - in
     - 1
     - Select.
   * - ``apb_penable``
     - in
     - 1
     - Enable, high in the access phase.
   * - ``apb_pwrite``
     - in
     - 1
     - 1 write, 0 read.
   * - ``apb_paddr``
     - in
     - 12
     - Byte offset of the register. An offset with bits 1:0 set is
       unmapped.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     - Byte strobes of a write. A byte whose strobe is clear is not written.
   * - ``apb_pprot``
     - in
     - 3
     - Protection. Ignored.
   * - ``apb_pready``
     - out
     - 1
     - Ready. High in every access phase out of reset, so there are no wait
       states.
   * - ``apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase of a read.
   * - ``apb_pslverr``
     - out
     - 1
     - Error, high in the access phase of an access to an unmapped offset.

Every access completes in its first access phase. A read of an unmapped
offset returns 0 and a write to one changes nothing, and both signal
``apb_pslverr``. A write to a read-only register or field is ignored without
an error. A register write takes effect at the end of its access phase.

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Signal
     - Dir
     - Width
     - Description
   * - ``irq_cmd``
     - out
     - 1
     - Command interrupt, ``IRQ_STATUS.CMD`` and ``IRQ_ENABLE.CMD``.
   * - ``irq_fault``
     - out
     - 1
     - Fault-queue interrupt, ``IRQ_STATUS.FAULT`` and ``IRQ_ENABLE.FAULT``.
   * - ``irq_error``
     - out
     - 1
     - Error interrupt, ``IRQ_STATUS.ERROR`` and ``IRQ_ENABLE.ERROR``.
   * - ``irq_prq``
     - out
     - 1
     - Page-request interrupt, ``IRQ_STATUS.PRQ`` and ``IRQ_ENABLE.PRQ``.

The interrupts are level signals, driven from registers.

Reset
=====

``rst_n`` resets the whole block, which is its only clock and reset domain.
While ``rst_n`` is low, no port accepts or starts a transfer. Every valid and
every ready output is low (``cl_req_ready``, ``cl_rsp_valid``,
``cl_sd_valid``, ``m_axi_arvalid``, ``m_axi_rready``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_bready``, ``snp_ac_ready``, ``snp_cr_valid``,
``apb_pready``), and so are ``apb_pslverr`` and the four interrupts. Inputs
are ignored, credit pulses and acks included.

Reset returns every register to its reset value and empties every internal
structure: the pending buffer with its stalled entries, the walks, the
context cache, the walk cache, the line buffer, the command processor, the
shootdown queues and the queued and issued record writes of both record
rings. Response credits are zero and every entry's generation is 0. Memory
is not touched, so the context table, the page tables and the three rings
keep their contents. After reset you program the registers again.

A reset in the middle of traffic drops everything in flight without a
response, a CR, an ack or an AXI completion. The block keeps no record of what
it had issued, so the agents on its ports (the clients, the AXI interconnect
and memory, and the snoop source) must drop their outstanding transfers with
the block, being reset with it or in the same cycles. In particular, an R or B
beat for a transaction issued before reset must not reach the block after it.

A stalled request is dropped by reset like any other request. Page-request
records read before the reset name stalls that no longer exist, so you must
not resume them.

The ready outputs come from flops that leave reset at the first rising edge
of ``clk`` after ``rst_n`` rises, so no output depends on the reset net
itself. In the cycle that ends at that first edge every ready output is still
low, and you may already drive a valid (a request, an APB setup phase or a
snoop). A credit pulse in that first cycle is counted. The second rising edge after ``rst_n``
rises is the first that can complete a transfer. In the cycle that ends at it:

* ``cl_req_ready`` can be high, and a request is accepted if its valid is
  high (every client then has 0 outstanding against a limit of 4),
* an APB access phase completes with ``apb_pready`` high, so you can read or
  write any register,
* ``snp_ac_ready`` can be high and a snoop is accepted,
* ``m_axi_rready`` and ``m_axi_bready`` are high.

A valid that you raise in the first cycle is held until its handshake, as
usual.

A request accepted before ``CTRL.EN`` is set is answered with a disabled
fault, so the first useful request follows the APB write that sets
``CTRL.EN``. No fault stalls before you have programmed the page-request
ring and set ``PRQ_CTRL.EN``, so until then every fault is answered.

A translation
=============

A request goes through these steps:

#. It is accepted and takes an entry of the 64-entry pending buffer, which it
   keeps until its response is sent.
#. Dispatch reads ``CTRL.EN``. With ``EN`` clear the request is answered with
   a disabled fault.
#. Dispatch finds the context by its ID, in the context cache or by a fetch
   of the device-context entry. A bad entry gives a context fault.
#. A context whose two stages are bare is answered at once. VA bits 63:56
   must be zero, otherwise the answer is an access fault.
#. Otherwise the request joins a walk in flight for the same context ID and
   ``VA[63:12]`` whose leaf has not yet been checked, or it starts a walk of
   its own when one of the 16 walk contexts is free.
#. The walk reads the tables, starting at the deepest walk-cache hit. It
   checks every PTE, checks the leaf against each attached request and, where
   needed, sets A and D by AtomicCompare.
#. Each attached request gets its own response as soon as the block holds a
   credit for its client. Faults are also written to the fault queue. A
   recoverable fault of a context with ``STALL`` set can instead stall until
   software releases it (see `Page-request queue`_).

Joins
-----

Two requests join when they carry the same context ID and the same
``VA[63:12]``, whatever their clients and access types. A request joins a
walk only while that walk has not checked its leaf and has not been closed by
another walk's AtomicCompare to a line that it consumed (see `A/D update by
AtomicCompare`_). A request that finds a walk past that point starts its own. A read or execute that a fault for the
writes only sent back to dispatch (see `A/D update by AtomicCompare`_) walks
alone until it is answered. It joins no walk, and no other request joins
the walk that it starts. Every request attached to a walk is
checked against the leaf with its own access type, so a read that joined a
refused write can still succeed. Whether a request joins or walks alone is
free and never changes what a response may contain (see `Invariants`_).

Device-context table
====================

The device-context table is an array of 64-byte entries at ``CTX_BASE``.
Entry ``i`` is at ``CTX_BASE + 64*i`` and describes context ID ``i``. Beat 0
(bytes 0 to 15) holds every field that a radix walk needs to start, and the
fetch returns it first. Beat 1 (bytes 16 to 31) holds the hashed-table fields
and ``STALL``.
Bytes 32 to 63 are reserved and ignored.

.. list-table:: Beat 0 (bit numbers from byte 0)
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``V``
     - Entry valid.
   * - 3:1
     - ``S1MODE``
     - First stage: 0 bare, 1 Sv39, 2 Sv48, 3 Sv57, 4 hashed. 5 to 7 are
       reserved.
   * - 5:4
     - ``S2MODE``
     - Second stage: 0 bare, 1 Sv39x4, 2 Sv48x4, 3 Sv57x4.
   * - 6
     - ``S1ADUE``
     - Hardware A/D update enabled for first-stage leaves.
   * - 7
     - ``S2ADUE``
     - Hardware A/D update enabled for second-stage leaves.
   * - 23:8
     - ``ASID``
     - Address-space ID, matched by INVAL.
   * - 37:24
     - ``VMID``
     - Virtual-machine ID, matched by INVAL when ``S2MODE`` is not bare.
   * - 81:38
     - ``S1ROOT``
     - PPN of the first-stage root table (guest-physical under a second
       stage). Unused when ``S1MODE`` is bare or hashed.
   * - 125:82
     - ``S2ROOT``
     - PPN of the 16 KiB second-stage root table. Bits 1:0 are ignored and
       taken as zero.
   * - 126
     - ``UMODE``
     - 1: client accesses are user accesses. 0: supervisor accesses.
   * - 127
     - reserved
     - Must be 0.

.. list-table:: Beat 1 (bit numbers from byte 16)
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 43:0
     - ``HBASE``
     - PPN of bucket 0 of the hashed table (guest-physical under a second
       stage).
   * - 48:44
     - ``HLOG2``
     - Log2 of the number of buckets, 0 to 24.
   * - 52:49
     - ``HBOUND``
     - Most buckets read in one probe, 1 to 8.
   * - 55:53
     - ``HNPROBE``
     - Number of page sizes probed, 1 to 5.
   * - 70:56
     - ``HORDER``
     - Five 3-bit size codes. Code ``k`` is at bits ``56+3k +: 3`` and is
       probed ``k``-th.
   * - 71
     - ``STALL``
     - Recoverable faults of this context stall (see `Page-request queue`_).
       Read for every ``S1MODE``.
   * - 127:72
     - reserved
     - Ignored.

The fields of beat 1 are checked only when ``S1MODE`` is hashed, and
``STALL`` never makes a context fault.

The effective VMID of a context is its ``VMID`` when ``S2MODE`` is not bare,
and 0 when it is. INVAL commands match contexts by ASID and effective VMID.

Context faults
--------------

A request gets a context fault when:

* its context ID is not below ``CTX_NUM``,
* the fetch of its entry returns an AXI error,
* ``V`` is 0,
* ``S1MODE`` is above 4,
* bit 127 is set,
* ``S1MODE`` is hashed and ``HLOG2`` is above 24, ``HBOUND`` is 0 or above
  8, ``HNPROBE`` is 0 or above 5, or one of the first ``HNPROBE`` codes of
  ``HORDER`` is above 4.

The block fetches up to 4 entries at once, each in a fetch slot of its own,
and requests for an entry being fetched wait for that fetch. A faulting
entry is not kept in the context cache, so the next request for
that ID fetches it again. Every request waiting for the same fetch gets the
fault.

You must change ``CTX_BASE`` and ``CTX_NUM`` only while no request is
outstanding (``STATUS.BUSY`` clear), and then issue INVAL ALL. A rewrite of
an entry in memory is seen through the snoop port like any table write.

Radix translation
=================

Modes and addresses
-------------------

.. list-table::
   :header-rows: 1
   :widths: 14 10 20 56

   * - Mode
     - Levels
     - Input address
     - Index at level L
   * - Sv39
     - 2 to 0
     - VA, canonical at bit 38
     - ``VA[12+9L +: 9]``
   * - Sv48
     - 3 to 0
     - VA, canonical at bit 47
     - ``VA[12+9L +: 9]``
   * - Sv57
     - 4 to 0
     - VA, canonical at bit 56
     - ``VA[12+9L +: 9]``
   * - Sv39x4
     - 2 to 0
     - GPA, 41 bits
     - As Sv39, except ``GPA[40:30]`` at level 2
   * - Sv48x4
     - 3 to 0
     - GPA, 50 bits
     - As Sv48, except ``GPA[49:39]`` at level 3
   * - Sv57x4
     - 4 to 0
     - GPA, 59 bits
     - As Sv57, except ``GPA[58:48]`` at level 4

The PTE for level L is at ``table_ppn * 4096 + 8 * index``, where the root
table is ``S1ROOT`` or ``S2ROOT`` and each lower table is the PPN of the
non-leaf PTE above it. The x4 root tables are 16 KiB, so their index is 11
bits.

The VA must be canonical for the first-stage mode: ``VA[63:39]`` equal to
``VA[38]`` for Sv39, ``VA[63:48]`` equal to ``VA[47]`` for Sv48, and
``VA[63:57]`` equal to ``VA[56]`` for Sv57 and hashed. Otherwise the request
gets a page fault and nothing is read. With a bare first stage over a second
stage, the VA is the GPA and its bits at and above 41, 50 or 59 (for Sv39x4,
Sv48x4 and Sv57x4) must be zero, otherwise the request gets a guest-page
fault. Every other GPA (a table address or a first-stage leaf's page) must
also fit the second-stage width, otherwise it is a guest-page fault.

PTE format and checks
---------------------

PTEs follow the RISC-V privileged architecture, with these bits:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Use
   * - 0
     - ``V``
     - Valid
   * - 1, 2, 3
     - ``R``, ``W``, ``X``
     - Permissions. All zero marks a non-leaf PTE.
   * - 4
     - ``U``
     - User page
   * - 5
     - ``G``
     - Global. Returned in ``perm``, ignored by INVAL.
   * - 6, 7
     - ``A``, ``D``
     - Accessed and dirty
   * - 9:8
     - ``RSW``
     - Ignored
   * - 53:10
     - ``PPN``
     - Next table or page
   * - 60:54
     - reserved
     - Must be zero
   * - 62:61
     - ``PBMT``
     - Must be zero (Svpbmt is not supported)
   * - 63
     - ``N``
     - Svnapot

Each PTE is checked in this order. The first failure ends the walk with a
page fault (a guest-page fault in a second-stage walk).

#. The read returned an AXI error: access fault.
#. ``V`` is 0.
#. ``W`` is 1 and ``R`` is 0.
#. A reserved bit 60:54 is set, or ``PBMT`` is not zero.
#. A non-leaf PTE (``R``, ``W`` and ``X`` all 0) at level 0, or with ``A``,
   ``D``, ``U`` or ``N`` set. Otherwise the walk goes to the next level.
#. A leaf at level 4 (the 256 TiB page of Sv57 and Sv57x4, which the clients
   cannot hold).
#. A leaf with ``N`` set, unless it is at level 0 with ``PPN[3:0]`` equal to
   ``4'b1000`` (a 64 KiB page).
#. A leaf at level L above 0 whose ``PPN[9L-1:0]`` is not zero (misaligned
   superpage).

The leaf is then checked for each attached request:

#. Privilege. In the first stage, ``U`` must be 1 when the context's
   ``UMODE`` is 1 and 0 when it is 0. There is no SUM and no MXR. In the
   second stage, ``U`` must be 1.
#. Permission. A read needs ``R``, a write needs ``W``, an execute needs
   ``X``.
#. ``A`` must be 1, and ``D`` must be 1 for a write. If not, and the stage's
   ADUE bit is set, the block sets them (see `A/D update by AtomicCompare`_).
   With ADUE clear the request gets a page fault (guest-page fault in the
   second stage).

A walk-cache hit never changes a result. A walk that starts below the root
reaches the same leaf, and a misaligned superpage found at a level reached by
skipping still faults.

Pages
-----

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Leaf
     - Size
     - Physical page of the request
   * - Level 0
     - 4 KiB
     - ``PPN``
   * - Level 0, ``N`` = 1
     - 64 KiB
     - ``{PPN[43:4], VA[15:12]}``
   * - Level 1
     - 2 MiB
     - ``{PPN[43:9], VA[20:12]}``
   * - Level 2
     - 1 GiB
     - ``{PPN[43:18], VA[29:12]}``
   * - Level 3
     - 512 GiB
     - ``{PPN[43:27], VA[38:12]}``

In the second stage the GPA takes the place of the VA.

Nested walks
------------

With a second stage, every guest-physical address that the first stage uses
is translated by a second-stage walk before it is read: the first-stage root,
each next-level table pointer, each hashed bucket, and finally the leaf's
guest-physical page. A fully nested Sv48 over Sv48x4 walk with every cache
empty makes 24 dependent reads.

The second-stage leaf of a table address must have ``V``, ``R`` and ``U`` set
and ``A`` set (or set by update). The second-stage leaf of the final page is
checked for each request like a first-stage leaf, with ``U`` required to be
1. Any failure in a second-stage walk, including during a first-stage table
fetch, is a guest-page fault, and its fault record carries the GPA that was
being translated. An AXI error on a second-stage read is an access fault.

The first-stage leaf is checked before the final page is translated. Its A/D
update, if any, is made next, and the final second-stage walk follows. A
guest-page fault on the final page can therefore leave the first-stage ``A``
(and ``D``) already set, as RISC-V allows.

A first-stage A/D update writes to a guest table page, so the second-stage
leaf of that page must have ``W`` set and ``D`` set. If ``D`` is clear and
``S2ADUE`` is set, the block walks that page again as a write, sets its
second-stage ``D`` by AtomicCompare and then makes the first-stage update. The
update faults (guest-page fault) only when that leaf's ``W`` is clear, or
when its ``D`` is clear and ``S2ADUE`` is clear.

A/D update by AtomicCompare
---------------------------

A leaf whose ``A`` is clear, or whose ``D`` is clear while a write attached to
the walk passes its check, is updated when its stage's ADUE bit is set. The
update is one AXI5 AtomicCompare on the PTE. The compare value is the PTE as
read and the swap value is the same PTE with ``A`` set, and ``D`` set if a
passing write is attached. The update covers every attached request that
passes its check (``A`` for any access, ``D`` for a write), and it completes
before any attached request is answered.

For an 8-byte compare at an 8-byte aligned address ``P`` the transaction is:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``AWATOP``
     - ``6'b110001`` (AtomicCompare)
   * - ``AWADDR``
     - ``P``
   * - ``AWSIZE``, ``AWLEN``
     - 4 (16 bytes of compare and swap data), 0 (one beat)
   * - ``AWBURST``
     - INCR when ``P[3]`` is 0, WRAP when ``P[3]`` is 1
   * - ``WDATA``
     - ``P[3]`` = 0: compare in ``[63:0]``, swap in ``[127:64]``.
       ``P[3]`` = 1: swap in ``[63:0]``, compare in ``[127:64]``. The compare
       value is always in the lanes that ``P`` addresses.
   * - ``WSTRB``, ``WLAST``
     - ``16'hFFFF``, 1
   * - R
     - One beat with the same ID, carrying the old 8-byte value in the lanes
       that ``P`` addresses (``RDATA[64*P[3] +: 64]``) and ``RLAST`` set
   * - B
     - One response with the same ID

The block waits for both R and B. The update succeeded when neither response
is an error and the old value equals the compare value. If the old value
differs, the walk restarts from the level of that PTE and reads it again. If R
or B is an error, the walk ends with an access fault for the attached requests
that needed the update, and every other attached request gets the response it
would get alone. Those requests go back to dispatch and walk again alone (see
`Joins`_). When the leaf already had ``A`` set, only the attached writes
needed the update. The second-stage ``D`` update of a guest table page is
needed by the requests that need the first-stage update it allows. A request
that a leaf refuses by its privilege or permission check needs no update of
that leaf or of any later step. When the first-stage leaf or hashed entry
refuses it, it gets the page fault that names that leaf. When it passes that
check and the final page's second-stage leaf refuses it, it gets the
guest-page fault that names the second-stage leaf, with ``S2`` set and the
final page's GPA in the record. Such a request still needs the first-stage
update and the ``D`` update of its table page, which come before the final
page is translated, so an error on either gives it the access fault.

The block's own writes are not snooped back to it. Instead, an AtomicCompare
acts on its line in the cycle in which ``m_axi_awvalid`` rises for it, success
or failure. This is its issue. A valid line-buffer copy is invalidated and a
filling one is poisoned. Every walk other than the sender that consumed the
line is closed to joins. The close takes effect from the third cycle after
the issue, and a request accepted in the issue cycle or later reaches the join
check no earlier than the fifth cycle after its handshake, so no request
accepted after memory can make the update joins a walk that holds the old PTE.

A closed walk with no restart pending, and waiting for no read other than a
read of this line for the PTE that it is reading now, is not replayed. It goes
on with the values it holds, which memory held before the update. Every request
already attached to it was accepted before the update reached memory, so those
values were memory's at an instant between each attached request's acceptance
and its response, provided that the walk takes nothing from memory after the
issue. A read of the line that it was waiting for returns either value and is
taken. If the walk reads anything else after the issue (a line-buffer lookup,
a walk-cache lookup or a further read of a line), it neither checks, updates nor
answers with what it read. It restarts from the earliest point at which it
consumed the line, as an invalidating snoop of the line would have made it,
and every other restart of such a walk also goes back at least to that point.
Any other walk that consumed the line, for example one waiting for a read of
a later level, replays from the point at which it consumed the line, as after
a snoop. If the walk itself needs an update of that PTE, its own AtomicCompare
compares against the value it read, and a
compare failure restarts it as above. A walk that waits for its own
AtomicCompare to any PTE of the line, created by the issue cycle and not yet
answered, is left open, because its own response decides it. A line-buffer
answer with a PTE of the line that is still in the step pipeline is dropped
and its walk retried. The walk cache is not invalidated, because an
AtomicCompare changes only ``A`` and ``D`` of one leaf PTE, from which no
pointer entry is built. No read of the line is issued from
the issue until both R and B have arrived. The hold covers every read whose
``m_axi_arvalid`` rises after the issue cycle. A read presented in that cycle
or earlier is poisoned and read again after both responses. An AtomicCompare
is never issued in the cycle after an invalidating snoop's AC handshake.

A walk has at most one AtomicCompare outstanding, from the cycle the block
creates it (before it has an AXI ID or the write channel) until both of its
responses have arrived. A walk that replays or restarts meanwhile does not
wait for it. The response then only frees its ID and counts for `SYNC`_, and
the walk neither finishes nor restarts on it. A walk that reaches a leaf
needing an update again sends its next AtomicCompare only after that response.
The sender is left out of its own AtomicCompare's action only while it still
waits for that AtomicCompare. A stale AtomicCompare acts on its sender's walk
context too, because that context may by then hold another walk that read the
line.

A hashed entry is updated the same way, on its low 8 bytes.

Hashed tables
=============

The hashed format is the block's own. A hashed table is an array of
``2^HLOG2`` buckets of 64 bytes, one line each, and bucket ``i`` is at
``HBASE * 4096 + 64*i``. Overflow buckets may follow the array, because a
chain pointer can name any bucket up to ``2^24 - 1``. Under a second stage,
``HBASE`` is guest-physical and each bucket's page is translated before it is
read.

Entries
-------

A bucket holds four 16-byte entries. Entry ``e`` is at byte ``16*e`` of the
bucket.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``V``
     - Entry valid
   * - 1, 2, 3
     - ``R``, ``W``, ``X``
     - Permissions
   * - 4, 5
     - ``U``, ``G``
     - User and global, as in a PTE
   * - 6, 7
     - ``A``, ``D``
     - Accessed and dirty
   * - 10:8
     - ``SIZE``
     - Size code of the page, 0 to 4
   * - 11
     - reserved
     - Must be zero in a hit entry
   * - 55:12
     - ``PPN``
     - PPN of the page, aligned to its size
   * - 63:56
     - ``NEXT``
     - One byte of the bucket's overflow pointer
   * - 79:64
     - ``CTXID``
     - Context ID that owns the entry
   * - 124:80
     - ``TAG``
     - ``VA[56:shift]`` for the entry's size, zero-extended
   * - 127:125
     - reserved
     - Must be zero in a hit entry

The overflow pointer is 32 bits gathered from the ``NEXT`` bytes of entries 0
to 3, with entry 0 holding bits 7:0 and entry 3 holding bits 31:24. Bit 31 is
valid and bits 23:0 are the next bucket index. Bits 30:24 are ignored. The
``NEXT`` bytes are part of the entries' low 8 bytes, so the chain is valid
whatever the state of the entries that carry it.

Index
-----

``fold(x)`` is the XOR of the consecutive ``HLOG2``-bit chunks of ``x``,
starting at bit 0. With ``HLOG2`` = 0 it is 0. For the size being probed,
with its VA shift ``s`` (12, 16, 21, 30 or 39), the probe uses

* ``vpn_s = VA[56:s]``,
* ``index = fold(vpn_s) XOR fold(ctxid)``.

For example, take ``HLOG2`` = 10, context ID ``0x0123`` and VA
``0x0000_0012_3456_7000``, probed at 4 KiB. Then ``vpn_s`` is ``0x1234567``.
Its 10-bit chunks from bit 0 are ``0x167``, ``0x0D1`` and ``0x012``, so
``fold(vpn_s)`` is ``0x167 XOR 0x0D1 XOR 0x012 = 0x1A4``. ``fold(0x0123)`` is
``0x123``. The index is ``0x1A4 XOR 0x123 = 0x087`` and the bucket is at
``HBASE * 4096 + 0x21C0``. At 2 MiB the same VA gives ``vpn_s`` = ``0x91A2``,
``fold`` = ``0x1A2 XOR 0x024 = 0x186`` and index ``0x186 XOR 0x123 = 0x0A5``.

Probe
-----

For each size code in ``HORDER[0]`` to ``HORDER[HNPROBE-1]``, in that order,
the block runs one probe:

#. Read the bucket at ``index``.
#. Compare the four entries. An entry hits when ``V`` is 1, ``CTXID`` equals
   the context ID, ``SIZE`` equals the probed size and ``TAG`` equals
   ``vpn_s``. If several hit, the lowest-numbered entry is used and the walk
   goes on to the leaf checks.
#. With no hit and the overflow pointer's valid bit clear, the probe ends and
   the next size is probed.
#. With no hit and the pointer valid, the chain goes on to the next bucket.
   If the probe has already read ``HBOUND`` buckets, or the next index equals
   the index of a bucket already read in this probe, the walk ends with a
   hashed-chain fault. Otherwise the next bucket is read and compared from
   step 2.

A hashed-chain fault ends the whole walk, so a looping chain never hangs. No
hit in any probed size is a page fault. An AXI error on a bucket read is an
access fault.

A hit entry is checked like a leaf PTE. ``W`` set with ``R`` clear, bit 11
set, a bit of 127:125 set, or a ``PPN`` whose low bits below the size are not
zero (``PPN[3:0]`` for 64 KiB, ``PPN[8:0]`` for 2 MiB, and so on) is a page
fault. Then come the privilege, permission and A/D checks of a leaf, with the
update made on the entry's low 8 bytes. The request's page is the ``PPN``
with the VA bits below the size added, as for a radix leaf, and ``span`` is
the entry's size. A hashed walk that must restart (a snoop, or a failed
AtomicCompare) replays from the bucket whose line was hit, as `Holders`_
gives.

Command ring
============

Software invalidates the block's state and the clients' TLBs through a
command ring in memory. The ring has ``2^CMDQ_LOG2`` slots of 16 bytes, and
slot ``i`` is at ``CMDQ_BASE + 16*i``. ``CMDQ_HEAD`` is the slot of the oldest
command that the block has not yet completed, and ``CMDQ_TAIL`` is the slot
that software writes next. The ring is empty when they are equal. To issue
commands you write them into the slots from ``CMDQ_TAIL`` on, and then write
``CMDQ_TAIL`` past them, modulo the ring size. You must leave at least one
slot free, so the tail never reaches the head by wrapping.

While ``CMDQ_CTRL.EN`` is set and no error is flagged, the block reads the
commands between head and tail, four to a line and up to two lines ahead, and
executes them one after another in ring order. It reads a command only after
the tail write that covers it, so you can write a slot of a line that the
block has already read. It may read slots beyond the tail and ignore them.
``CMDQ_HEAD`` moves past an INVAL once the INVAL has been applied inside the
block and queued for every enabled client, past a RESUME or STALL_TERM once
it has been applied, and past a SYNC once the SYNC has completed. You may
reuse a slot once the head has moved past it.

Clearing ``CMDQ_CTRL.EN`` stops the fetch of new commands. A command starts
when it is at ``CMDQ_HEAD``, has been fetched and ``EN`` is set. After ``EN``
is cleared the started command completes, a SYNC included, and the other
commands, fetched or not, wait until ``EN`` is set again. Writing
``CMDQ_LOG2`` sets ``CMDQ_HEAD`` and ``CMDQ_TAIL`` to zero. Change
``CMDQ_BASE`` and ``CMDQ_LOG2`` only while ``CMDQ_CTRL.EN`` is clear and
``CMDQ_STATUS.BUSY`` is clear.

Command formats
---------------

.. list-table:: INVAL (opcode ``0x01``)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``OP``
     - ``0x01``
   * - 10:8
     - ``SCOPE``
     - 0 VA, 1 ASID, 2 VMID, 3 context, 4 all
   * - 31:16
     - ``CTXID``
     - Context ID (scope context)
   * - 47:32
     - ``ASID``
     - ASID (scopes VA, ASID and context)
   * - 61:48
     - ``VMID``
     - VMID (scopes VA, ASID, VMID and context)
   * - 127:64
     - ``VA``
     - Virtual address (scope VA). Bits 11:0 are ignored.

For scope context, put the context's own ASID and effective VMID in the
command, because they select its walk-cache entries.

.. list-table:: SYNC (opcode ``0x02``)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``OP``
     - ``0x02``
   * - 8
     - ``WR``
     - Write ``DATA`` to ``ADDR`` on completion
   * - 9
     - ``IRQ``
     - Set ``IRQ_STATUS.CMD`` on completion
   * - 63:32
     - ``DATA``
     - 32-bit completion value
   * - 127:64
     - ``ADDR``
     - Completion address. Bits 1:0 and 63:56 are ignored.

.. list-table:: RESUME (opcode ``0x03``)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``OP``
     - ``0x03``
   * - 8
     - ``ABORT``
     - 0: RETRY, walk the request again. 1: ABORT, answer it with its stored
       fault.
   * - 45:32
     - ``STAG``
     - Stall tag from the page-request record

.. list-table:: STALL_TERM (opcode ``0x04``)
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``OP``
     - ``0x04``
   * - 31:16
     - ``CTXID``
     - Context ID whose stalled requests are answered with their faults

Bits not named in these tables are reserved and ignored. An opcode other than
``0x01`` to ``0x04``, or an INVAL scope above 4, is an illegal command.

RESUME and STALL_TERM are applied in one step, in ring order like an INVAL,
and send no shootdown. Their effect on stalled entries is given in
`Releases`_.

INVAL scopes
------------

An INVAL is applied to every holder inside the block in one step, and then
queued as a shootdown for every enabled client. In the table, a context
matches by its ASID and effective VMID, and "the largest leaf of its mode" is
1 GiB for Sv39 and 512 GiB for Sv48, Sv57 and hashed (for a bare first stage,
the same for the second-stage mode).

.. list-table::
   :header-rows: 1
   :widths: 10 17 14 13 24 22

   * - Scope
     - Walk cache
     - Context cache
     - Line buffer
     - Walks in flight
     - Done entries (unsent responses)
   * - VA
     - First-stage entries of that ASID and VMID whose range covers the VA
     - none
     - none
     - That ASID and VMID, with the VA inside the largest leaf of its mode
     - That ASID and VMID, with the VA inside the ``span`` page of a
       translation, or inside the largest leaf of its mode for a fault
   * - ASID
     - First-stage entries of that ASID and VMID
     - none
     - none
     - That ASID and VMID
     - That ASID and VMID
   * - VMID
     - Entries of both stages with that VMID
     - none
     - none
     - That effective VMID
     - That effective VMID
   * - Context
     - First-stage entries of that ASID and VMID
     - That context ID
     - none
     - That context ID
     - That context ID
   * - All
     - All
     - All
     - All
     - All
     - All

A walk in scope restarts from its context lookup and fills no walk-cache
entry before it does. A walk in the scope of INVALs that keep coming faster
than it can finish makes no progress, and it completes once they stop.
A done entry in scope goes back to dispatch, keeping its
pending-buffer entry and its request credit, so a response built before the
INVAL is replayed, never sent. A context fetch in flight for an invalidated
context is issued again, or given up while another context waits for a
fetch slot, and a filling line hit by INVAL ALL is poisoned (see
`Snooping and coherence`_). ``G`` is ignored, so an INVAL by VA or ASID also
removes global translations. A queued context fault or disabled fault has no
ASID or VMID, so only scopes context and all match it. The block may replay
more than the scope, never less. A stalled entry is not a done entry, and an
INVAL leaves it stalled. An answer released by ABORT or STALL_TERM is never
turned back (see `Releases`_).

SYNC
----

A SYNC completes when:

* every INVAL ahead of it has been applied inside the block,
* every client that is enabled has acked the shootdown of each of those
  INVALs, and
* every AtomicCompare that the block had created when those INVALs were
  applied has had its R and B responses, including one still waiting for an
  AXI ID or for the write channel.

A client that is disabled in ``CLIENT_EN`` receives no new shootdowns and is
not waited for. When you clear its bit, the block drops the shootdowns queued
for it that are not yet on its port. A shootdown already on the port keeps
``cl_sd_valid`` high until its handshake, by the handshake rule, so the
client can take one more shootdown after its bit is cleared.

A client owes one ack for every shootdown whose handshake completed, whatever
``CLIENT_EN`` does later, and the block takes its acks in handshake order.
Acks sent while the client is disabled pay for the oldest shootdowns owed.
When you set the bit again, the client's first acks pay for the shootdowns
from before, and a new shootdown counts as acked only with the ack after
them. A SYNC waits for every ack that an enabled client owes, those from
before the disable included. A client that has lost count of the shootdowns
it took, for example across a reset of its own, can pulse ``cl_sd_ack`` 4
times while its bit is clear and after it has taken any shootdown on its
port. Acks beyond those owed are ignored, so nothing is owed afterwards.

On completion, a SYNC with ``WR`` set writes ``DATA`` to ``ADDR``, and one
with ``IRQ`` set then sets ``IRQ_STATUS.CMD``. With both set, the interrupt is
raised after the write's B response. A SYNC with neither set completes
silently. The block executes no command after a SYNC until the SYNC has
completed. A SYNC never waits for a response to be sent, because unsent
responses in scope were turned back into requests, so a client that holds no
credits cannot stall it. A SYNC never waits for a stalled entry either. A
SYNC after a RESUME completes once the RESUME has been applied, not when the
retried request is answered.

Command errors
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Error
     - Effect
   * - 1
     - Fetch error: an AXI error on a command read
     - Nothing of the line is executed.
   * - 2
     - Illegal command
     - The command is not executed.
   * - 3
     - Completion write error
     - The SYNC has not completed and its interrupt is not raised.

On an error the processor stops, ``CMDQ_HEAD`` stays at the failing command,
``CMDQ_STATUS.ERR`` is set with the code in ``CMDQ_STATUS.CODE``, and
``IRQ_STATUS.ERROR`` is set. To resume, you fix or replace the command (a
SYNC with neither flag is a no-op) and write 1 to ``CMDQ_STATUS.ERR``. The
block then reads the command again from memory and goes on.

Fault queue
===========

Every fault response except a disabled fault is reported by one 32-byte
record written to the fault ring. A stalled fault is not a response, and it
is reported on the page-request ring instead (see `Page-request queue`_).
The ring has ``2^FQ_LOG2`` slots, and slot ``i`` is at ``FQ_BASE + 32*i``.
The block writes a record after the fault response has been sent, into the
slot that follows the fault records still being written, without waiting for
their B responses. Records are written in the
order in which the responses were sent (in any order for responses sent in
one cycle). Each OKAY response advances
``FQ_TAIL`` by one slot, so ``FQ_TAIL`` passes a slot only once the record in
it has been written. You read the records from ``FQ_HEAD`` up to ``FQ_TAIL``
and then write ``FQ_HEAD`` past them. ``IRQ_STATUS.FAULT`` is set while the
two differ.

The ring is full for a record when the tail, advanced past that record and
every fault record still being written ahead of it, would equal the head. A
record that finds the ring full, or that arrives while the block's own queue
of record writes holds 16 records of either ring, is dropped and
``FQ_STATUS.OVF`` is set. A
record stays in that queue from its fault response until the B response of
its write, or until it is dropped (see `Page-request ring`_). Faults are
always answered, so a full fault queue never delays a response. While
``FQ_CTRL.EN`` is clear no record is written and none is counted as dropped.
Clearing ``FQ_CTRL.EN`` drops the fault records whose writes have not been
issued. A write already issued completes, and its OKAY response moves
``FQ_TAIL``. Records dropped by clearing ``FQ_CTRL.EN`` or by a write of
``FQ_LOG2`` do not set ``FQ_STATUS.OVF``.

A record whose write returns an error is lost, ``FQ_TAIL`` does not move,
``FQ_STATUS.ERR`` and ``IRQ_STATUS.ERROR`` are set, and later records are
still written. The later records that were already written went one slot too
far, because the tail did not move. The block writes each of them again, one
slot lower, so that the ring has no gap, and it ignores the responses to their
first writes, errors included. The later records of the page-request ring
that were already written are written again too, to the same slots, so that
the queue is written in one order. A record can therefore be written more
than once. The slots from ``FQ_TAIL`` up to ``FQ_HEAD`` can hold such copies,
records whose writes have not been answered, or older data, so you must never
read them as records. The block never writes a slot from ``FQ_HEAD`` up to
``FQ_TAIL``.

Writing ``FQ_LOG2`` sets ``FQ_HEAD`` and ``FQ_TAIL`` to zero and drops every
queued record. Record writes already issued still reach memory at their old
addresses, and their responses are ignored.

Fault record
------------

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``CAUSE``
     - Fault cause, as sent to the client
   * - 5:4
     - ``ACC``
     - Access type of the request as received, so code 3 stays 3
   * - 6
     - ``S2``
     - The fault was found in a second-stage walk. ``GPA`` is valid.
   * - 7
     - ``PR``
     - 1 in a page-request record, 0 in a fault-ring record
   * - 11:8
     - ``CLIENT``
     - Client number
   * - 14:12
     - ``LEVEL``
     - Level of the PTE that failed, or 0
   * - 23:16
     - ``TAG``
     - Request tag
   * - 47:32
     - ``CTXID``
     - Context ID of the request
   * - 61:48
     - ``STAG``
     - Stall tag in a page-request record (see `Stall tags`_), 0 in a
       fault-ring record
   * - 127:64
     - ``VA``
     - VA of the request with bits 11:0 zero
   * - 191:128
     - ``GPA``
     - With ``S2`` set, the guest-physical address being translated: the
       guest address of the first-stage PTE or bucket being read or updated
       (the bucket's address for an update of a hashed entry), or the final
       page with bits 11:0 zero. Under a bare first stage it is the VA, all 64
       bits of it, also when it is too wide for the second stage. Otherwise
       0.
   * - 255:192
     - ``ADDR``
     - Physical address of the PTE, hashed entry or context entry that
       failed its check, whose read failed or whose AtomicCompare returned an
       error. For a hashed-chain fault it is the address of the last bucket
       read. It is 0 when there is none (a canonical-address fault, a GPA too
       wide for the second stage, a context ID beyond ``CTX_NUM``, a bare
       access fault, or a hash miss).

Bits not named are zero.

Fault causes
------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 60 12

   * - Code
     - Cause
     - Raised by
     - Record
   * - 0
     - none
     - A translation
     - no
   * - 1
     - page fault
     - A failed first-stage PTE or hashed-entry check, a permission or
       privilege failure, a non-canonical VA, A or D clear with update
       disabled, or a hashed miss on every size
     - yes
   * - 2
     - guest-page fault
     - Any failure in a second-stage walk, including the width check of a
       GPA and a first-stage A/D update through a page whose second-stage W
       is clear
     - yes
   * - 3
     - access fault
     - An AXI error on a table read or an AtomicCompare, or VA bits 63:56 set
       with both stages bare
     - yes
   * - 4
     - context fault
     - See `Context faults`_
     - yes
   * - 5
     - hashed-chain fault
     - A chain over ``HBOUND`` or a loop
     - yes
   * - 6
     - disabled fault
     - ``CTRL.EN`` clear at dispatch
     - no

Page-request queue
==================

A context whose entry has ``STALL`` set can have its recoverable faults
stalled instead of answered, so that your software can map the page and let
the request go on, as with PCIe page requests. A stalled request keeps its
pending-buffer entry and its client's request credit, and the block writes a
32-byte page-request record to the page-request ring. You read the record,
resolve the fault and release the entry with a command. RESUME with RETRY
makes the request walk again, RESUME with ABORT answers it with its fault,
and STALL_TERM answers every stalled request of one context. A stalled
request is outstanding until it is answered, so it counts against its
client's ``LIMIT`` and keeps ``STATUS.BUSY`` set.

The block's caches are kept coherent by snoops, so a retried walk sees every
table write that completed before the tail write of its RESUME. You need no
INVAL before a RESUME, because the client has received nothing for the
request.

Recoverable faults
------------------

Only a page fault or a guest-page fault that software can resolve by
writing the tables is recoverable. Every other fault is answered as usual.

.. list-table::
   :header-rows: 1
   :widths: 60 14 26

   * - Fault
     - Recoverable
     - Cause sent
   * - A leaf or pointer PTE, of either stage, with ``V`` clear
     - yes
     - page or guest-page fault
   * - A privilege or permission failure of a leaf or hashed entry, of
       either stage, including a second-stage leaf of a table address
       without ``R`` or ``U`` and a first-stage A/D update through a guest
       page whose second-stage ``W`` is clear
     - yes
     - page or guest-page fault
   * - ``A`` clear, or ``D`` clear on a write, with the stage's ADUE bit
       clear
     - yes
     - page or guest-page fault
   * - A hashed miss on every probed size
     - yes
     - page fault
   * - ``W`` set with ``R`` clear, a reserved bit or ``PBMT`` set, a bad
       Svnapot encoding, a pointer PTE at level 0 or with ``A``, ``D``,
       ``U`` or ``N`` set, a leaf at level 4, a misaligned superpage, or a
       hashed hit entry that fails its format checks
     - no
     - page or guest-page fault
   * - A non-canonical VA, or a GPA too wide for the second stage
     - no
     - page or guest-page fault
   * - Any access fault, context fault, hashed-chain fault or disabled
       fault
     - no
     - as raised

Each request attached to a walk is classified by its own check. When a leaf
refuses only a joined write, the write may stall while the read is answered
with its translation. A fault that ends the walk before the leaf check (a
pointer PTE with ``V`` clear, for example) is the same for every attached
request, and each request then stalls in its own entry, with its own tag and
its own record.

Stall decision
--------------

The pending buffer decides a stall at the point where it would send a fault
response, for at most one entry per cycle. The fault is stalled when:

* it is recoverable,
* the request's context entry, as its walk read it, has ``STALL`` set,
* stalling is not suppressed for the entry (see `Releases`_),
* ``PRQ_CTRL.EN`` is set,
* fewer than ``PRQ_LIMIT`` entries are stalled, and
* the page-request record finds a free place in the record-write queue and
  a free slot in the ring (see `Page-request ring`_).

The decision needs no response credit, so a client that frees no response
slots cannot hold up its own stalls or those of other clients. A stalled
entry is not answered. It keeps its request fields, its client's request
credit and its fault (cause, level, GPA and address), its generation
advances, and its page-request record is queued in the same cycle. From
that cycle on the entry counts as stalled. A stalled entry holds no walk
context, no slot of the record of consumed lines, no walk-cache entry and no
line, so it does not slow other requests.

A fault that fails any condition is answered with its fault record, once
its client has a credit, exactly as for a context without ``STALL``. If the
first four conditions held and only the limit or the room refused the
stall, ``PRQ_STATUS.OVF`` is set. The limit keeps pending-buffer entries
free for the traffic of other contexts, because only software releases a
stalled entry in normal operation.

Stall tags
----------

Each stall is named by a 14-bit stall tag. Bits 5:0 are the pending-buffer
entry (0 to 63) and bits 13:6 are the entry's generation. Every entry has an
8-bit generation that is 0 after reset and advances by one, modulo 256, each
time the entry stalls, and the record carries the new value. The first
stall of an entry after reset therefore has generation 1. A tag names one
stall only until the same entry has stalled 256 more times, after which it
can name a later stall, so you must act on a record before then.

Page-request ring
-----------------

The ring has ``2^PRQ_LOG2`` slots of 32 bytes, and slot ``i`` is at
``PRQ_BASE + 32*i``. It works like the fault ring (see `Fault queue`_). The
block writes a record into the slot that follows the page-request records
still queued or being written, and each OKAY response advances ``PRQ_TAIL``
by one slot. You read the records from ``PRQ_HEAD`` up to ``PRQ_TAIL`` and
then write ``PRQ_HEAD`` past them. ``IRQ_STATUS.PRQ`` is set while the two
differ. ``FQ_CTRL`` and ``FQ_LOG2`` have no effect on page-request
records.

The ring has room for a record when the tail, advanced past that record and
every page-request record queued or being written, would not equal the
head, so it holds at most ``2^PRQ_LOG2 - 1`` records. Room is checked at the
stall decision, and a fault that finds none is answered instead of stalled,
so a page-request record is never dropped for a full ring.

The records of both rings share one queue of 16 record writes. A record
takes its place when its fault is sent or its entry stalls, and keeps it
until the B response of its write. Records are written in the order in which
they took their places. Page-request records can therefore fill places that
fault records need, and a fault record that finds the queue full is dropped
with ``FQ_STATUS.OVF`` as before.

A record that is dropped by clearing ``PRQ_CTRL.EN`` or ``FQ_CTRL.EN``, or by
a write of ``FQ_LOG2``, gives up its place at once, even while writes issued
ahead of it still wait for their responses. For a clear of ``PRQ_CTRL.EN`` or
a write of ``FQ_LOG2``, this holds as well for a dropped record whose write
was already issued, although its response is still owed.
The place is free for a fault sent in the cycle after the access phase of
that write or later, or from the access phase itself for ``FQ_LOG2``, and the
stall decision counts it as free one cycle after that.

A page-request record whose write returns an error is lost, ``PRQ_TAIL`` does
not move, and ``PRQ_STATUS.ERR`` and ``IRQ_STATUS.ERROR`` are set. The later
page-request records are written again one slot lower, as in the fault ring,
and the responses to their first writes are ignored. The later fault records
are written again to the same slots. If the lost record's entry is still
stalled with the record's tag, the entry is released as `Releases`_ gives.
The slots from ``PRQ_TAIL`` up to ``PRQ_HEAD`` can hold copies of records or
older data, so you must never read them as records.

Page-request record
-------------------

A page-request record has the layout of a fault record (see `Fault
record`_). It carries the stored fault's fields (``CAUSE``, ``ACC``, ``S2``,
``CLIENT``, ``LEVEL``, ``TAG``, ``CTXID``, ``VA``, ``GPA`` and ``ADDR``), as
the fault record of the same fault would, with ``PR`` set and the stall tag
in ``STAG``.

Releases
--------

A stalled entry leaves the stalled state in one of these ways:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Release
     - Outcome
   * - RESUME with ``ABORT`` clear (RETRY), whose ``STAG`` names the entry
       and its current generation
     - The request goes back to dispatch and walks again from the context
       lookup. It may stall again, with a new generation and a new record.
   * - RESUME with ``ABORT`` set, whose ``STAG`` names the entry and its
       current generation
     - The request is answered with its stored fault, which writes its fault
       record, and it never stalls again.
   * - STALL_TERM whose ``CTXID`` equals the request's context ID
     - Every stalled entry of that context is answered as for ABORT.
   * - Its page-request record's write returns an error
     - The request goes back to dispatch with stalling suppressed.
   * - ``PRQ_CTRL.EN`` is cleared
     - Every stalled entry goes back to dispatch with stalling suppressed.
   * - Reset
     - The entry is dropped without a response (see `Reset`_).

A request with stalling suppressed walks again and any fault it gets is
answered with its fault record, whatever its context's ``STALL``. The
suppression lasts until the entry is freed by its response. The releases
that software did not ask for walk again, so a fault built before an INVAL
never reaches a client through them. An answer by ABORT or STALL_TERM is
software's decision to end the request, so it is sent as it stands, whatever
INVALs were applied since the stall, and an INVAL does not turn it back.

A RESUME or STALL_TERM that names no stalled entry, or a RESUME whose
generation is not the entry's current one, is ignored without an error.

Enabling and moving the ring
----------------------------

Writes to ``PRQ_BASE_LO``, ``PRQ_BASE_HI`` and ``PRQ_LOG2`` are ignored,
without an error, while ``PRQ_CTRL.EN`` or ``PRQ_STATUS.BUSY`` is set.
``PRQ_STATUS.BUSY`` is set while page-request records are queued or being
written.

Clearing ``PRQ_CTRL.EN`` releases every stalled entry with stalling
suppressed, including an entry whose record is still queued, and drops every
queued page-request record whose write has not been issued. A write already
issued completes, and its response moves no tail and flags no error.
``PRQ_STATUS.BUSY`` stays set until the responses of every record write
issued before the disable, of either ring, have arrived. A record between
``PRQ_HEAD`` and ``PRQ_TAIL`` can then name an entry that was released, and
a RESUME for it is ignored.

To move or resize the ring, clear ``PRQ_CTRL.EN``, wait until
``PRQ_STATUS.BUSY`` is clear, write the base and ``PRQ_LOG2`` (which sets
``PRQ_HEAD`` and ``PRQ_TAIL`` to 0) and set ``PRQ_CTRL.EN`` again. While it
is clear, recoverable faults are answered with their fault records and
``PRQ_STATUS.OVF`` is not set.

Snooping and coherence
======================

Any line that the block has read may be written by another agent. The
system in which you place the block must meet two requirements:

(a) every write by another agent to a line that the block has read is
    snooped on the snoop port with an invalidating snoop before the write
    completes, and
(b) any read that the block issues after its snoop response returns data no
    older than that write.

The block's own AtomicCompare writes need not be snooped back to it. If they
are, they are handled like any other snoop.

Handshake
---------

A snoop is accepted on the handshake of ``snp_ac_valid`` and
``snp_ac_ready``, one per cycle at most. Every snoop gets exactly one
response, a handshake of ``snp_cr_valid`` and ``snp_cr_ready``, and the
responses come in the order of the snoops. An observe snoop changes nothing.
An invalidating snoop gets its response only after every holder of table
state has applied it. The block holds the line of each invalidating snoop from
its AC handshake to its CR handshake, up to 4 at once, and keeps
``snp_ac_ready`` low while 4 are held. An observe snoop also takes one of the
4 places until its CR, so ``snp_ac_ready`` is low while 4 snoops of either
kind await their CR. The block issues no read to a held line until the CR
handshake, because a read issued earlier could return the data as it was
before the write. The hold covers every read whose ``m_axi_arvalid`` rises
from the second cycle after the AC handshake. A read presented earlier is not
withdrawn, and its fill is poisoned instead. The snoop path waits on no AXI channel, so a
snoop completes while the memory is stalled.

Response time
-------------

The table gives the cycles from the AC handshake to the CR handshake while
``snp_cr_ready`` is high and no earlier snoop is waiting for its CR. CRs
leave in AC order, so a snoop can also wait for the CRs ahead of it, one per
cycle at most.

.. list-table::
   :header-rows: 1
   :widths: 50 15

   * - Snoop
     - Cycles
   * - Observe
     - 1
   * - Invalidating, no walk-cache entry from the line and the walk cache
       otherwise idle
     - 5
   * - Invalidating, walk-cache entries from the line, per depth of the
       cascade to their children
     - 1 more
   * - Invalidating, worst case (deepest cascade, or the walk cache kept busy
       by INVALs, replacements or other snoops)
     - 13

A snoop is applied to every holder in the cycle after its AC handshake. Its CR
can be sent once the record of consumed lines has turned the matching walks
into replays (three cycles later) and the walk cache has finished the cascade
that the snoop started. The walk cache reports only that some invalidation is
in progress, so the block waits until it reports none, but never longer than
the longest cascade, which ends within 11 cycles of the application.

Holders
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Holder
     - On an invalidating snoop of its line
   * - Line buffer, valid line
     - Invalidated.
   * - Line buffer, filling line
     - Poisoned. The read completes on AXI but its data is neither kept nor
       given to a walk. When its last beat arrives, the same line issues the
       read again for the walks that still wait. The new read may carry any
       free ID.
   * - Context-cache entry
     - Invalidated when the entry lies in the snooped line.
   * - Context fetch in flight
     - Poisoned. When its last beat arrives it is issued again the same way,
       unless a lookup of another context waits for a fetch slot. The fetch
       is then given up. It installs nothing, and the requests that wait for
       it look up their context again.
   * - Walk-cache entry
     - Invalidated when its PTE came from the snooped line, and then every
       entry reached through it.
   * - Walk in flight
     - Replays from the earliest restart point at which it consumed the line.
       The restart points are the context lookup, the walk start, each
       first-stage level, each second-stage sub-walk that translates the table
       of a first-stage level, and the final sub-walk. A hashed walk has one
       for each bucket that it read (its probe and place in the chain), and it
       replays from a bucket with the chain's visited buckets and bound count
       as they were there. Under a second stage it replays from the sub-walk of
       that bucket's page. Two snoops of one walk's lines in consecutive cycles
       leave it at the earlier of the two points. A walk that used an
       invalidated walk-cache entry replays from its start. A replay keeps the
       lines recorded and the walk-cache entries used before its point, so an
       invalidation of the entry that the walk started from still replays it.
       Entries used at or after the point may be kept until the walk ends,
       which can only add a replay. The block records each walk's context line
       in a slot of its own and every other line in a pool of 256 slots shared
       by the walks. The worst walk, hashed over a second stage with 5 probes,
       chains of 8 and every bucket page translated by an uncached Sv57x4
       sub-walk, needs 245 pooled slots, and 250 when the hit bucket's page
       is walked again as a write to set its second-stage ``D``. The walks
       in flight are kept in a victim order. A walk goes to the back of it
       when it starts, and again each time a snoop or another walk's
       AtomicCompare hits a line that it recorded. When the pool is empty and
       a walk needs a slot, the last walk in this order that holds pooled
       slots replays from its start and frees every pooled slot that it
       holds. The first walk in the order is chosen only when it holds every
       pooled slot itself, which no walk needs, so it always finishes.
       Without such hits the order is the start order, so the youngest
       holder is chosen and the oldest walk always finishes. The oldest walk
       is chosen only if it was hit since its start. A walk that no rewrite
       touches is never chosen while a walk hit since its own start holds
       pooled slots, and a walk whose lines are no longer rewritten keeps its
       place. Either moves to the front as the walks ahead of it finish or
       are hit, and then finishes, however long the lines of any walk were
       rewritten before.
   * - Command fetch in flight, fetched commands
     - Not affected. Commands are read only after the tail write that covers
       them.

Matching is by exact line address, so a snoop to a line that a walk never
used does not make it replay. A walk stops tracking its lines at its commit
point, the last read it consumes or its last successful AtomicCompare. Its
result was then valid in memory at that instant. A walk whose own lines are
rewritten forever by another agent has no progress guarantee, because each
rewrite may change its answer. Every other walk completes, and so does a
walk whose lines stop being rewritten, however long they were rewritten
before.

Walks and fetches that keep replaying never hold a walk context or a
context-fetch slot from other work for long. When the request at the head
of dispatch has waited 512 cycles for a free walk context, and for 512
cycles after, every walk that replays or restarts for a reason other than an
INVAL restarts from its context lookup instead, as on an INVAL, and so does
every walk that waits for a line fill that a snoop has poisoned. Its walk
context goes to the waiting requests. When a lookup finds every context-fetch
slot busy, its context is given the next slot that frees, and a poisoned
fetch whose last beat arrives meanwhile is given up, as the holders table
says.

Work that no rewrite touches also gets the shared stages and queues named
here within a fixed bound, however long other work replays. A walk that is
ready to send its next read gets the line-buffer request port within 264
cycles, not counting cycles in which every pooled record slot is taken, and
a walk that is ready for a walk-cache lookup gets the lookup port within 128
cycles. A request or lookup picked for a walk gives way to the check stage's
own read and lookup, and to the lookup of a walk being started, for at most
7 cycles. At most 32 request picks or 15 lookup picks for other walks,
counting the one under way, come before the walk's own, because the request
pick after one for the oldest walk goes round-robin. A hashed walk
that is ready for its bucket check gets the check turn after at most 127
turns to other walks, because every eighth turn goes round-robin and the
others go to the oldest ready walk. The walks that hold a PTE for their
check are picked in turn, and at least once in every 8 cycles however many
beats arrive. An AtomicCompare that waits takes the next AXI read ID that
frees, because reads then leave it the last free ID and the last ID for
walks. An INVAL is applied at most 11 cycles after its broadcast, however
busy snoops of other lines keep the walk cache, and a SYNC waits for no
walk. Line reads leave in the order of the line buffer's read queue, and a
read held on a snooped line moves to its back. Requests whose walks keep
replaying hold at most the 48 shared entries of the pending buffer, so every
client can still have one request accepted (see `Client request ports`_).

A result that has left its walk but whose response is not yet sent is not
affected by a snoop, and the block keeps no record of its lines. A request can
attach to a walk only until the walk checks its leaf, and the leaf check is at
or before the commit point. Requests stay attached when the walk replays, and
the result is that of the final pass. Every attached request was therefore
accepted before the commit point, and memory as it stood at that instant lies
between the request's acceptance and its response, as `Invariants`_ requires.
Snoops keep the block's own caches coherent. To remove a translation from the
clients and from responses not yet sent, you issue INVAL and SYNC.

Registers
=========

The registers are 32 bits wide at the byte offsets below. Fields not listed
read as 0 and ignore writes. Access is RW (read and write), RO (read only) or
W1C (read, and writing 1 clears).

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Identification, ``0x414C4201``
   * - 0x004
     - ``CTRL``
     - RW
     - Block enable
   * - 0x008
     - ``STATUS``
     - RO
     - Busy and error summary
   * - 0x010
     - ``CTX_BASE_LO``
     - RW
     - Context table base, PA bits 31:6
   * - 0x014
     - ``CTX_BASE_HI``
     - RW
     - Context table base, PA bits 55:32
   * - 0x018
     - ``CTX_NUM``
     - RW
     - Number of context entries
   * - 0x020
     - ``CMDQ_BASE_LO``
     - RW
     - Command ring base, PA bits 31:6
   * - 0x024
     - ``CMDQ_BASE_HI``
     - RW
     - Command ring base, PA bits 55:32
   * - 0x028
     - ``CMDQ_LOG2``
     - RW
     - Log2 of the command ring's slot count
   * - 0x02C
     - ``CMDQ_HEAD``
     - RO
     - Command ring head
   * - 0x030
     - ``CMDQ_TAIL``
     - RW
     - Command ring tail
   * - 0x034
     - ``CMDQ_CTRL``
     - RW
     - Command processor enable
   * - 0x038
     - ``CMDQ_STATUS``
     - RO, W1C
     - Command processor state and error
   * - 0x040
     - ``FQ_BASE_LO``
     - RW
     - Fault ring base, PA bits 31:6
   * - 0x044
     - ``FQ_BASE_HI``
     - RW
     - Fault ring base, PA bits 55:32
   * - 0x048
     - ``FQ_LOG2``
     - RW
     - Log2 of the fault ring's slot count
   * - 0x04C
     - ``FQ_HEAD``
     - RW
     - Fault ring head
   * - 0x050
     - ``FQ_TAIL``
     - RO
     - Fault ring tail
   * - 0x054
     - ``FQ_CTRL``
     - RW
     - Fault queue enable
   * - 0x058
     - ``FQ_STATUS``
     - W1C
     - Fault queue flags
   * - 0x060
     - ``IRQ_STATUS``
     - RO, W1C
     - Interrupt causes
   * - 0x064
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x070
     - ``CLIENT_EN``
     - RW
     - Shootdown enable per client
   * - 0x080 + 4i
     - ``CLIENT_CFG0`` to ``CLIENT_CFG15``
     - RW
     - Request limit and weight of client i
   * - 0x0C0
     - ``PRQ_BASE_LO``
     - RW
     - Page-request ring base, PA bits 31:6
   * - 0x0C4
     - ``PRQ_BASE_HI``
     - RW
     - Page-request ring base, PA bits 55:32
   * - 0x0C8
     - ``PRQ_LOG2``
     - RW
     - Log2 of the page-request ring's slot count
   * - 0x0CC
     - ``PRQ_HEAD``
     - RW
     - Page-request ring head
   * - 0x0D0
     - ``PRQ_TAIL``
     - RO
     - Page-request ring tail
   * - 0x0D4
     - ``PRQ_CTRL``
     - RW
     - Page-request ring enable
   * - 0x0D8
     - ``PRQ_STATUS``
     - RO, W1C
     - Page-request ring flags
   * - 0x0DC
     - ``PRQ_LIMIT``
     - RW
     - Most entries stalled at once

Every other offset is unmapped.

Fields
------

.. list-table::
   :header-rows: 1
   :widths: 20 10 12 8 10 40

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - 31:0
     - ``ID``
     - RO
     - 0x414C4201
     - Block identification and version
   * - ``CTRL``
     - 0
     - ``EN``
     - RW
     - 0
     - Translation enable. Read at dispatch. With ``EN`` clear, requests are
       accepted and answered with a disabled fault.
   * - ``STATUS``
     - 0
     - ``BUSY``
     - RO
     - 0
     - A request is outstanding, a stalled one included, or
       ``CMDQ_STATUS.BUSY`` is set
   * - ``STATUS``
     - 1
     - ``CMDQ_ERR``
     - RO
     - 0
     - Copy of ``CMDQ_STATUS.ERR``
   * - ``STATUS``
     - 2
     - ``FQ_OVF``
     - RO
     - 0
     - Copy of ``FQ_STATUS.OVF``
   * - ``STATUS``
     - 3
     - ``FQ_ERR``
     - RO
     - 0
     - Copy of ``FQ_STATUS.ERR``
   * - ``STATUS``
     - 4
     - ``PRQ_OVF``
     - RO
     - 0
     - Copy of ``PRQ_STATUS.OVF``
   * - ``STATUS``
     - 5
     - ``PRQ_ERR``
     - RO
     - 0
     - Copy of ``PRQ_STATUS.ERR``
   * - ``CTX_BASE_LO``
     - 31:6
     - ``ADDR``
     - RW
     - 0
     - PA bits 31:6 of entry 0
   * - ``CTX_BASE_HI``
     - 23:0
     - ``ADDR``
     - RW
     - 0
     - PA bits 55:32 of entry 0
   * - ``CTX_NUM``
     - 16:0
     - ``NUM``
     - RW
     - 0
     - Context IDs below ``NUM`` are valid, 0 to 65536. A write of a larger
       value stores 65536.
   * - ``CMDQ_BASE_LO``, ``FQ_BASE_LO``, ``PRQ_BASE_LO``
     - 31:6
     - ``ADDR``
     - RW
     - 0
     - PA bits 31:6 of slot 0
   * - ``CMDQ_BASE_HI``, ``FQ_BASE_HI``, ``PRQ_BASE_HI``
     - 23:0
     - ``ADDR``
     - RW
     - 0
     - PA bits 55:32 of slot 0
   * - ``CMDQ_LOG2``
     - 4:0
     - ``LOG2``
     - RW
     - 2
     - Slot count is ``2^LOG2``, 2 to 16. A write outside the range stores
       the nearest limit. A write sets ``CMDQ_HEAD`` and ``CMDQ_TAIL`` to 0.
   * - ``CMDQ_HEAD``
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - Oldest command not completed
   * - ``CMDQ_TAIL``
     - 15:0
     - ``INDEX``
     - RW
     - 0
     - Next slot that software writes. The block stores bits
       ``LOG2-1:0`` only, and the others read as 0.
   * - ``CMDQ_CTRL``
     - 0
     - ``EN``
     - RW
     - 0
     - Command processor enable
   * - ``CMDQ_STATUS``
     - 0
     - ``ERR``
     - W1C
     - 0
     - Error, processor stopped. Clearing it clears ``CODE`` and resumes.
   * - ``CMDQ_STATUS``
     - 1
     - ``BUSY``
     - RO
     - 0
     - A command is being fetched or executed
   * - ``CMDQ_STATUS``
     - 11:8
     - ``CODE``
     - RO
     - 0
     - Error code: 0 none, 1 fetch, 2 illegal command, 3 completion write
   * - ``FQ_LOG2``
     - 4:0
     - ``LOG2``
     - RW
     - 1
     - Slot count is ``2^LOG2``, 1 to 16. A write outside the range stores
       the nearest limit. A write sets ``FQ_HEAD`` and ``FQ_TAIL`` to 0.
   * - ``FQ_HEAD``
     - 15:0
     - ``INDEX``
     - RW
     - 0
     - Next record that software reads. The block stores bits
       ``LOG2-1:0`` only, and the others read as 0.
   * - ``FQ_TAIL``
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - Next slot that the block writes
   * - ``FQ_CTRL``
     - 0
     - ``EN``
     - RW
     - 0
     - Fault record enable
   * - ``FQ_STATUS``
     - 0
     - ``OVF``
     - W1C
     - 0
     - A record was dropped for lack of room
   * - ``FQ_STATUS``
     - 1
     - ``ERR``
     - W1C
     - 0
     - A record was lost to a write error
   * - ``IRQ_STATUS``
     - 0
     - ``CMD``
     - W1C
     - 0
     - A SYNC with ``IRQ`` set completed
   * - ``IRQ_STATUS``
     - 1
     - ``FAULT``
     - RO
     - 0
     - ``FQ_HEAD`` differs from ``FQ_TAIL``
   * - ``IRQ_STATUS``
     - 2
     - ``ERROR``
     - W1C
     - 0
     - Set when ``CMDQ_STATUS.ERR``, ``FQ_STATUS.ERR`` or
       ``PRQ_STATUS.ERR`` is set by an error
   * - ``IRQ_STATUS``
     - 3
     - ``PRQ``
     - RO
     - 0
     - ``PRQ_HEAD`` differs from ``PRQ_TAIL``
   * - ``IRQ_ENABLE``
     - 3:0
     - ``CMD``, ``FAULT``, ``ERROR``, ``PRQ``
     - RW
     - 0
     - Enable of each interrupt, bit order as in ``IRQ_STATUS``
   * - ``CLIENT_EN``
     - 15:0
     - ``EN``
     - RW
     - 0xFFFF
     - Bit i set: client i receives shootdowns and SYNC waits for the acks
       that it owes
   * - ``CLIENT_CFGi``
     - 3:0
     - ``LIMIT``
     - RW
     - 4
     - Most requests outstanding for client i, 0 to 15. 0 stops its
       requests.
   * - ``CLIENT_CFGi``
     - 11:8
     - ``WEIGHT``
     - RW
     - 1
     - Consecutive grants in turn for client i. 0 acts as 1.
   * - ``PRQ_LOG2``
     - 4:0
     - ``LOG2``
     - RW
     - 1
     - Slot count is ``2^LOG2``, 1 to 16. A write outside the range stores
       the nearest limit. A write that is not ignored sets ``PRQ_HEAD`` and
       ``PRQ_TAIL`` to 0.
   * - ``PRQ_HEAD``
     - 15:0
     - ``INDEX``
     - RW
     - 0
     - Next record that software reads. The block stores bits
       ``LOG2-1:0`` only, and the others read as 0.
   * - ``PRQ_TAIL``
     - 15:0
     - ``INDEX``
     - RO
     - 0
     - Next slot that the block writes
   * - ``PRQ_CTRL``
     - 0
     - ``EN``
     - RW
     - 0
     - Stall enable. Clearing it releases every stalled entry.
   * - ``PRQ_STATUS``
     - 0
     - ``OVF``
     - W1C
     - 0
     - A recoverable fault of a ``STALL`` context was answered for lack of
       room or over the limit
   * - ``PRQ_STATUS``
     - 1
     - ``ERR``
     - W1C
     - 0
     - A page-request record was lost to a write error
   * - ``PRQ_STATUS``
     - 2
     - ``BUSY``
     - RO
     - 0
     - Page-request records are queued or being written
   * - ``PRQ_LIMIT``
     - 6:0
     - ``LIMIT``
     - RW
     - 32
     - Most entries stalled at once, 0 to 64. A write of a larger value
       stores 64. 0 stalls nothing.

``CLIENT_EN`` controls shootdowns only. Clearing a bit drops the client's
queued shootdowns, except one already on its port, and keeps the acks that it
owes, which pay for the oldest shootdowns first when the bit is set again (see
`SYNC`_). A disabled client's requests are still accepted and answered, so set
its ``LIMIT`` to 0 to stop them. Lowering ``LIMIT`` below a client's
outstanding count keeps its ready low until the count falls below the new
limit.

The page-request ring's base and size take a write only while the ring is
disabled and idle (see `Enabling and moving the ring`_). Lowering
``PRQ_LIMIT`` below the number of stalled entries releases none of them, and
no fault stalls until fewer than the new limit are stalled.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 36 28 36

   * - Error
     - Response to the client
     - Other effect
   * - Invalid or misformed PTE or hashed entry, privilege, permission,
       non-canonical VA, A or D clear with update disabled
     - page fault
     - fault record
   * - Any failure in a second-stage walk, including during a first-stage
       table fetch, and a GPA too wide for the second stage
     - guest-page fault
     - fault record with the GPA
   * - Hashed miss on every probed size
     - page fault
     - fault record
   * - Hashed chain over ``HBOUND``, or a loop
     - hashed-chain fault
     - fault record
   * - AXI error on a table read or an AtomicCompare
     - access fault
     - fault record. The line is not kept.
   * - VA bits 63:56 set with both stages bare
     - access fault
     - fault record
   * - Context ID not below ``CTX_NUM``, bad context entry, or AXI error on
       its fetch
     - context fault
     - fault record
   * - ``CTRL.EN`` clear at dispatch
     - disabled fault
     - none
   * - AXI error on a command fetch, illegal command, or error on a
       completion write
     - none
     - command processor stops, ``CMDQ_STATUS.ERR`` and code,
       ``irq_error``
   * - Fault ring full, or record writes backed up
     - the fault is still answered
     - record dropped, ``FQ_STATUS.OVF``
   * - AXI error on a fault record write
     - the fault is still answered
     - record lost, ``FQ_STATUS.ERR``, ``irq_error``
   * - Recoverable fault of a ``STALL`` context, with ``PRQ_CTRL.EN`` set,
       finding the stall limit reached, the page-request ring without room
       or the record writes backed up
     - the fault is answered
     - fault record, ``PRQ_STATUS.OVF``
   * - AXI error on a page-request record write
     - none yet. The request, if still stalled with the record's tag, walks
       again with stalling suppressed
     - record lost, ``PRQ_STATUS.ERR``, ``irq_error``
   * - RESUME or STALL_TERM that names no stalled entry, or a RESUME with a
       stale generation
     - none
     - ignored, no command error
   * - More than 15 response credits returned
     - none
     - the extra credits are ignored
   * - Shootdown ack with none outstanding
     - none
     - ignored
   * - APB access to an unmapped offset
     - none
     - ``apb_pslverr``, read data 0, no write

Ordering
========

This table gives the outcome wherever two operations can meet on one address
or resource. Where it says the order is free, every listed outcome is
correct.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operations that meet
     - Outcome
   * - Two requests for the same context and ``VA[63:12]``, from one or two
       clients
     - The later one joins the earlier walk if that walk has not checked its
       leaf and is not closed by an AtomicCompare, and starts its own walk
       otherwise. A request that walks alone
       never joins, and no request joins its walk. Each is checked with its
       own access type. The order of the two responses is free.
   * - Two requests for different pages, from one client
     - Responses in any order, matched by tag.
   * - Invalidating snoop against a read of the same line that the block has
       not issued yet
     - The read is held until the CR handshake.
   * - Invalidating snoop against a fill in flight (read issued, data not
       complete)
     - The fill is poisoned and issued again, in the same line, after its
       last beat. No walk uses its data.
   * - Invalidating snoop against an AtomicCompare in flight to the same
       line
     - Before its commit point, the sender replays from the level that
       consumed the line whatever the atomic's outcome. The replay takes
       effect within three cycles of the AC handshake, so an AtomicCompare
       that answers before then can still commit the walk, which is correct
       because the other agent's write completes only at the CR. Whether the
       other agent's write or the atomic came first in memory is free.
   * - AtomicCompare against another walk that consumed its line
     - The other walk is closed to joins from the third cycle after the
       issue, also when its PTE waits for the check, and goes on with the
       PTEs it holds. Neither the sender while it waits for this
       AtomicCompare nor a walk that waits for its own AtomicCompare to any
       PTE of the line is closed.
   * - Two AtomicCompares of two walks to one PTE, or to two PTEs of one
       line
     - Neither issue replays the other walk. Each walk is decided by its own
       response. Success commits it, a compare failure restarts it at that
       level and an error ends it.
   * - AtomicCompare against a fill of its line in flight
     - The fill is poisoned at the issue and read again after the responses,
       so no walk takes a PTE that memory may already have updated.
   * - Invalidating snoop against a walk that consumed the line
     - Before the walk's commit point, the walk replays from the level at
       which it consumed the line. After it, the result stands.
   * - Invalidating snoop against a walk-cache fill from the same line
     - The fill is dropped or invalidated, never kept.
   * - INVAL against a walk in flight
     - A walk in scope restarts from its context lookup.
   * - INVAL against a queued response (not yet sent)
     - A response in scope goes back to dispatch and is built again, except
       an answer released by ABORT or STALL_TERM.
   * - INVAL against a response already sent
     - The response stands. The client receives it before the shootdown and
       must drop it before it acks.
   * - INVAL against a request not yet dispatched
     - Not affected. It reads the state after the INVAL.
   * - SYNC against shootdowns
     - The SYNC completes only after every enabled client has acked every
       earlier shootdown.
   * - APB write of ``CLIENT_EN`` against an INVAL that ``CMDQ_HEAD`` has
       not passed
     - A client enabled by the write may or may not receive the INVAL's
       shootdown, and a later SYNC waits only for a shootdown that was sent.
       A client disabled by the write receives none, unless that shootdown
       is already on its port.
   * - Ack owed from before a disable, sent after ``CLIENT_EN`` is set again
     - It pays for the oldest shootdown owed, never for a new one. A SYNC
       completes only after the ack of each new shootdown ahead of it.
   * - SYNC against AtomicCompares in flight
     - The SYNC completes only after every AtomicCompare created before the
       INVALs ahead of it were applied has had its responses, whether or not
       it had been issued.
   * - SYNC against responses waiting for credits
     - Independent. The SYNC never waits for a response.
   * - Two fills of one walk-cache set
     - The order is free and not visible at the ports. A fill that finds an
       identical valid entry updates it, and a fill that finds no free way is
       dropped.
   * - Two walks missing on one line
     - One read is issued. Both walks take the PTE from it.
   * - Invalidating snoop against requests waiting for a context fetch of
       the snooped line
     - The fetch is poisoned. It is issued again, or given up while another
       context waits for a fetch slot and the requests then look up again.
       Either way they get the entry as it is after the write.
   * - Invalidating snoop and INVAL applied in the same cycle
     - Both take effect. Their order is free.
   * - APB write of ``CTRL.EN`` against traffic
     - ``EN`` is read when a request is dispatched. A request accepted after
       the write's access phase sees the new value. A request accepted
       before it may see either value. A walk already started completes
       normally when ``EN`` is cleared.
   * - APB write of ``CMDQ_TAIL`` against a command fetch
     - Commands are read only after the tail write that covers them.
   * - APB write of ``FQ_HEAD`` against a record write
     - A record is dropped only if the ring was full when the block checked
       it.
   * - Credit pulse and response in the same cycle for one client
     - Both count. A credit returned in a cycle is usable from the next.
   * - Reset against traffic
     - Everything in flight is dropped without an answer (see `Reset`_).
   * - RESUME against the page-request record of the same stall, still
       queued or being written
     - The entry is stalled from the stall decision on, so a RESUME with its
       tag releases it before the record's write completes. The record is
       still written.
   * - RESUME against STALL_TERM for the same entry
     - Whichever is applied first in ring order releases the entry. The
       other finds no stalled entry with that tag and is ignored.
   * - RESUME with a tag of an entry that is not stalled, or that stalled
       again since
     - Ignored, as long as the tag has not come round again (see `Stall
       tags`_).
   * - STALL_TERM against a request of its context that has not yet reached
       its stall decision
     - Not affected. Only entries stalled when the STALL_TERM is applied are
       answered, and the request may stall later.
   * - Stall decision against an APB write of ``PRQ_HEAD``
     - A stall is refused for lack of ring room only if the ring was full
       when the block checked it.
   * - Stall decision against a ring slot, a queue place or a stalled entry
       freed in the same cycle
     - The order is free. The fault may stall, or be answered with its
       fault record and ``PRQ_STATUS.OVF``.
   * - Stall decision against an INVAL applied in the same cycle, with the
       entry in scope
     - The order is free. The entry may stall, or go back to dispatch as a
       done entry in scope.
   * - STALL_TERM against a stall of its context decided in the cycle in
       which it is applied
     - The order is free. The entry may be answered by the STALL_TERM or
       stay stalled, with its record written in both cases.
   * - Page-request record write error against a release of its entry
     - If the entry is still stalled with the record's tag, it walks again
       with stalling suppressed. If a command released it first, only the
       flag and the interrupt remain. A later RESUME with that tag is
       ignored.
   * - Clearing ``PRQ_CTRL.EN`` against stalled entries and queued
       page-request records
     - Every stalled entry walks again with stalling suppressed. Records not
       yet issued are dropped, and an issued one completes with its
       response ignored.
   * - APB write of ``PRQ_BASE_LO``, ``PRQ_BASE_HI`` or ``PRQ_LOG2`` against
       an enabled or busy ring
     - The write is ignored. Records already queued go to the ring as it
       was.
   * - APB write clearing ``CTRL.EN`` against stalled entries
     - Nothing is released. A request released later walks again and gets a
       disabled fault at dispatch.
   * - INVAL against a stalled entry
     - The entry stays stalled. A later RETRY, record write error or ring
       disable makes it walk again, so no fault built before the INVAL
       reaches a client that way. ABORT and STALL_TERM answer with the
       stored fault, by software's decision.
   * - INVAL against an answer released by ABORT or STALL_TERM and not yet
       sent
     - The answer is sent as it stands.
   * - SYNC against stalled entries
     - Independent. The SYNC never waits for a stalled entry, and a SYNC
       after a RESUME completes once the RESUME has been applied.
   * - A joined read and write whose leaf refuses only the write
     - The read gets its translation. Only the write's fault is checked for
       a stall.
   * - A request retried by RESUME that faults again
     - It stalls again when the conditions of `Stall decision`_ hold, with a
       new generation and a new record.
   * - Two releases of one entry in the same cycle (a command, a record
       write error, a ring disable)
     - The order is free. The entry is released once, by one of them, and
       the others are ignored.
   * - Reset against stalled entries and page-request records
     - Stalled entries are dropped without a response and queued records
       are not written. Generations restart at 0, so tags from before the
       reset are meaningless.
   * - Stall decision against a client that frees no response slots
     - A stall needs no response credit, so the client's faults still stall.
       An answer by ABORT or STALL_TERM waits for a credit like any
       response.

Invariants
==========

Verification checks these properties at the ports.

#. Every response equals the walk, by the rules of this specification, over
   the memory image as it stood at some instant between the request's
   acceptance and its response. The image includes the block's own A/D
   updates.
#. Every accepted request gets exactly one response. A stalled request is
   outstanding until it is released and then answered, and it is answered
   exactly once however many times it stalls.
#. After SYNC, nothing derived from covered state reaches a client, except
   an answer that software chose with ABORT or STALL_TERM. For
   every INVAL that completed before a SYNC, a response in its scope that is
   sent to a client after that client's shootdown handshake equals a walk
   over memory as it stood at some instant after the tail write that issued
   the INVAL. A response is in scope when its context matches and, for scope
   VA, the VA lies inside its ``span`` page (or inside the largest leaf of
   its mode for a fault).
#. An A/D update is only made for a leaf that an attached request passed
   with the stage's ADUE bit set, and it changes only ``A`` and ``D``.
#. Every snoop gets exactly one CR, in AC order.
#. The block holds no more than 15 response credits per client and never
   sends a response without one.
#. A fault is stalled only when it is recoverable, its context has
   ``STALL`` set and ``PRQ_CTRL.EN`` is set. An answer by ABORT or
   STALL_TERM carries the fault stored at the entry's last stall, and every
   other response to a stalled request comes from a walk made after its
   release.
#. A SYNC never waits for a stalled entry, and a fault stalls only while
   fewer than ``PRQ_LIMIT`` entries are stalled.

Performance targets
===================

The targets assume a memory whose read latency is 100 cycles from the AR
handshake to the first R beat, with the beats of a burst on consecutive
cycles, and tables whose ``A`` and ``D`` bits are already set, so that no
measured walk needs an AtomicCompare. The clients return credits at once and
every ready is held high by the testbench.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Target
     - Value
     - How it is measured
   * - Throughput
     - one walk per 8 cycles or better
     - 20,000 random single-stage walks, mixing Sv39, Sv48 and Sv57
       contexts, from all 16 clients, over pages of a set of leaf tables
       whose pointers stay in the walk cache, so each walk makes one table
       read. No two requests for one page are in flight at once, so no
       request joins another's walk, and a page may be walked again later. The figure is the number of cycles from the
       first request handshake to the last response, divided by 20,000.
   * - Cold nested latency
     - at most 2,600 cycles
     - One Sv48 over Sv48x4 request with every cache empty (after reset, or
       after INVAL ALL and SYNC), the context cache included. Cycles from the
       request handshake to ``cl_rsp_valid``.
   * - SYNC latency
     - at most 64 cycles
     - An INVAL followed by a SYNC, made visible by one tail write, with no
       walks in flight, with the INVAL in the last slot of a line and also
       across the ring's wrap. Cycles from the last client ack to the
       handshake of the completion write's last W beat, or to ``irq_cmd``
       rising for a SYNC with only ``IRQ`` set.

Every target is measured with no stalls. The throughput of nested walks and
the figures with A/D updates (tables with
``A`` and ``D`` clear) are measured and reported without a target. A nested
walk makes at least two dependent reads even when both stages hit, so 16 walk
contexts cannot reach one walk per 8 cycles at this latency.

Protocol rules from the models
==============================

The snoop, replay and SYNC protocol is checked by a message model and a
cycle-by-cycle pipeline model (``make model``, described in Protocol
models). The rules below complete `Snooping and coherence`_, `SYNC`_ and
`Ordering`_. Each was needed to remove a counterexample that the models
found, or was a choice that the specification left open. A design that
breaks one of them can return a translation that no memory image ever held,
or hang.

Snoop order and the walk-cache cascade
--------------------------------------

#. Invalidating snoops are applied to the holders in AC order, and their CRs
   are sent in AC order. The CR of a snoop waits until the cascade that its
   own application started has reached every child. A second snoop to the
   same line finds the entry already invalid and starts no cascade, so
   without this order it could be answered while a child that the first
   snoop must remove is still valid (test ``snoop_same_line_pair``).
#. The cascade invalidates every child that is valid in the cycle in which
   it reaches the child's depth, including a child written by a fill in the
   cycle in which its parent was invalidated. A list of children taken when
   the parent is invalidated is not enough (test
   ``wc_fill_during_cascade``).
#. A walk-cache hit counts only when every entry on its path is valid in
   the lookup cycle. While a cascade is on its way, a child can be valid for
   a cycle after its parent was invalidated. Such a hit is treated as a
   miss at the child's depth. The cascade also replays every walk that used
   the child, so the check saves a replay and keeps the statement that a
   valid entry in use has its whole path present (test
   ``wc_lookup_during_cascade``).

Snoop application in the pipelines
----------------------------------

4. The match of a snoop may be computed in a cycle of its own, but its
   application compares the snooped line against the holders as they stand
   in the application cycle. Registers loaded in the match cycle or in the
   application cycle itself are matched too: the line-buffer lookup and
   data registers of the step pipeline, the walk-cache fill register, a
   line whose last beat arrives in that cycle and the record of consumed
   lines (test ``snoop_vs_step_lookup``).
#. A PTE of the snooped line in the step pipeline is dropped, and its walk
   replays from the level that reads that line. A walk-cache fill whose PTE
   came from the snooped line is dropped.
#. A walk waiting for a line wakes when the line turns valid and also when
   it turns invalid, and then looks the line up again. An invalidating snoop
   applied in the cycle in which a fill's last beat arrives leaves the line
   invalid, and a walk that waited only for a valid line would never be
   answered (test ``fill_last_beat_at_snoop``).
#. A filling line whose read has not yet been issued on AR is not poisoned
   by a snoop. Its read is held until the CR handshake, so it returns the
   new data.
#. A poisoned fill issues its read again under the same hold as any other
   read: not while its line is held by a snoop or by an outstanding
   AtomicCompare.
#. A line-buffer miss that finds no free line and no evictable line answers
   RETRY. The walk looks the line up again later, and other walks go on.

AtomicCompare, INVAL and SYNC
-----------------------------

10. A walk that replays or restarts while its AtomicCompare exists does not
    wait for it. The AtomicCompare is not withdrawn. It is issued when it
    has an ID, acts on its line at its issue (rule 13), and its response
    only frees its ID and its SYNC tracking. The walk neither commits nor
    replays on that response, which counts as stale. The walk creates no
    second AtomicCompare until the first has had its R and B, so a walk
    that reaches its check again before then waits there, and no request
    joins it. The replayed walk's read of the line is held until the
    response (tests ``amo_replay_stale`` and ``amo_stale_response``).
#. An INVAL applied in a cycle drops a result that leaves the final step in
   the same cycle, as well as the results already in the result path, and
   their requests go back to dispatch. A response sent in the INVAL's
   application cycle counts as sent before the INVAL.
#. Requests attached to a walk stay attached when it replays or restarts,
   and all get the result of its final pass.
#. In its issue cycle (``m_axi_awvalid`` rising) an AtomicCompare acts on
   its line. The line buffer drops a valid copy and poisons a filling one.
   Every walk that consumed the line, a walk whose leaf waits for its check
   included, is closed to joins from the third cycle after the issue,
   except a walk that waits for its own AtomicCompare to a PTE of the line
   (the sender unless its AtomicCompare is stale, and any walk whose
   AtomicCompare was created by the issue cycle). A request accepted in the
   issue cycle or later reaches the join check no earlier than the fifth
   cycle after its handshake. The step registers that hold a line-buffer
   answer from the line are dropped. The walk cache is not touched. No read
   of the line is issued until the AtomicCompare's R and B, and the sender
   keeps its record. Without the close, a walk that took the leaf before
   the update and waits for its check can take a read request that joins
   after the update and answer it with ``D`` clear (test
   ``amo_join_after_update``). The pipeline model (configuration ``close``)
   checks with the close that every response, ``D`` included, equals memory
   at some instant between its request's acceptance and the response, for
   the request that started the walk and for every request that joined it,
   and that every request gets exactly one response. Without the close it
   finds the case above. A replay in place of the close lets the failing
   AtomicCompares of newer walks to the same PTE replay a walk with joined
   requests without end (test ``progress_amo_join``).

   A closed walk with no restart pending that waits for no read goes on
   with the values it holds. Once it reads anything else (a line-buffer
   lookup, a walk-cache lookup or a further line read), it restarts from the
   earliest point at which it consumed the line before it checks, updates
   or answers, and every other restart of it goes back at least to that
   point. A closed walk that waits for another read, or has a restart
   pending, replays from that point at once. If it went on to its answer
   instead, a walk closed while it holds a first-stage leaf with ``D``
   clear could read the second-stage leaf of its page after the other agent
   has rewritten it, and answer with a translation that memory never held
   (message model configuration ``final``, pipeline model configuration
   ``second``). A walk that looks up a later line in the cycle in which it
   is closed and waits for the read takes the rewritten line in the same
   way unless it replays (pipeline model configuration ``second``).
#. A SYNC waits for every AtomicCompare that exists when its INVALs are
   applied. An AtomicCompare exists from the cycle in which its walk creates
   it, before it has an AXI ID, until its R and B. Tracking it only from its
   issue lets a SYNC complete while an AtomicCompare that waits for an ID is
   still to write memory (tests ``amo_sync_no_id`` and
   ``amo_sync_unissued``).

Restart counts
--------------

15. The match of a snoop against the record of consumed lines can be made
    in an earlier cycle than its application. Each walk counts its
    restarts, and a match carries the count against which it was made. At
    the application the match is applied when the walk has made no restart
    at or before the matched point since, and is dropped otherwise, because
    that restart reads the line again after the snoop's CR. A walk whose
    lines are snooped in consecutive cycles therefore ends at the earlier
    of the two points. Without the count, the later match moves the walk
    forward to its own point with the table pointer from before the first
    snoop, and the walk reads a table that the new PTE no longer points to
    (test ``replay_snoop_pair``).
#. Restarts of one walk in one cycle merge into the lowest point, and a
   restart to the lookup overrides every replay of that cycle. The end of a
   walk counts as a restart, and the count of a walk context is not cleared
   when a new walk takes it. Otherwise a match made in the cycle in which a
   walk ends, with an INVAL that sends its request back to dispatch, replays
   the next walk of the context from a level that it has not reached, with
   no pointer to the table of that level (DR-28, pipeline model configuration
   ``restart``).
#. A record slot written after a snoop's match is compared with the
   snoop's line when it is written, as long as the line is held (rule 4,
   pipeline model configuration ``restart``).

Abstractions of the models
--------------------------

The models make these assumptions. The testbench's memory and snoop agent
should produce at least the behavior they allow:

* The other agent's write completes at the CR handshake. A read that the
  memory has sampled before it returns the old data, whenever it returns.
* Reads return in any order, and a read is sampled by the memory at any
  instant between its AR and its last beat.
* A PTE is reduced to a version per line, so a walk's result is the list of
  versions on its path, and the leaf's ``D``. Memory performs an
  AtomicCompare at any instant between its issue and its response.
* A match against the record is made one cycle before its application, and
  the restart count is reduced to the lowest point of the restarts made in
  that cycle. A longer compare pipeline needs a count that is wide enough
  for the restarts that can happen while a match is in it. Second-stage
  walks, hashed tables, superpages, faults, context fetches and INVAL
  scopes narrower than the page are not in the models, and the tag and
  span matching of `INVAL scopes`_ is covered by directed tests only. The
  second stage is reduced to one line, read after the first-stage leaf's
  check, that holds the second-stage leaf of the page.
