=====================
Alberta-PTW test plan
=====================

The block is verified at two levels. Unit tests drive one unit against a
model of its neighbours written from the unit contract in the
microarchitecture description. Top-level tests drive ``alb_top`` through its
ports and check every response against the transaction-level reference model
(``dv/model``), which is written from the interface specification and
called over DPI-C. Bound SystemVerilog checkers in ``dv/checkers`` carry the
handshake, FIFO and invariant assertions of each unit, and they are on in
every test.

The snoop descent checker (``alb_snoop_wc_chk``) checks the CR rule without
restating it. It follows every walk-cache fill from its request to its
answer, records the line of its PTE and the entries it was linked below, and
at each CR handshake asserts that no entry built from the snooped line,
directly or through its links, is still valid, and that every walk pinning
such an entry has been sent a replay since the AC handshake. It is bound at
the top and in the ``walk_cache`` unit test, whose testbench answers each
snoop once the cascade has settled. There a fill requested after the snoop
counts as a read of the new line. With the CR sent one cycle after the AC
handshake, or with the cascade that no longer follows parent links, it
fails in ``snoop_same_line_pair``.

The checker records a fill in the cycle after the walk cache wrote its
entry, from the fill answer, and it does so before it makes the CR check of
that cycle. The walk cache's valid bits already show the new entry in that
cycle, so a check made first would judge the new entry by the line of the
entry it replaced. A CR in the cycle after a fill had rewritten the entry of
a descendant of the snooped line then failed, in runs that changed with
every change of the design's timing. With that order the CR assertions are
made in every run, at the top and in the ``walk_cache`` unit test, with no
plusarg. If you change the CR rule so that the CR no longer waits for
``wc_busy`` (the CR at age 3 in every case), ``nested_snoop 1`` fails with
about 2,000 such errors.

You run everything with ``make test``, which prints one line per test and
closes with ``N passed, M failed``. A unit test runs with ``make unit
UNIT=name SEED=n``, and a top-level test with ``make top TEST=name SEED=n
ARGS="+PLUSARGS"``. ``SIM=verilator`` runs the same tests in Verilator.

Unit tests
==========

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit test
     - What it checks
   * - ``intake``
     - Weighted round-robin shares, credit limits (0 included), the entry
       kept for each client's first request (other clients hold 64 requests
       and a client with none gets one in and keeps going), reset in
       mid-traffic with a request in the first cycle after reset
   * - ``pending``
     - Both latency budgets, a walk start in the cycle after the fill
       notice, context miss and fill, a snoop or INVAL in the cycle of a fill
       notice that carries a stale bundle, joins (a walk started
       one cycle before, a join refused at leaf close), REDO, a fault for
       the writes only, a walk fault that carries the final second-stage
       leaf (given only to the requests that it allows), per-request
       checks over every permission pattern, zero response credits, INVAL
       turn-back of done entries (VA inside a 2 MiB span but outside the
       4 KiB page, queued faults at the largest leaf), disabled fault,
       bare/bare, random traffic with one response per request, the fault
       record of every fault response, the starve output (the cycle it rises,
       held while every walk context stays held, the cycle it falls, the
       starved head taking the walk context that a REDO frees), retry
       notices that send parked entries back and never take the bypass, a
       request sent back by a fault for the writes only that walks alone and
       whose walk takes no join, snoops of other contexts on every cycle
       while a request of an unwritten context is looked up once and
       dispatched within 40 cycles, and a snoop of the request's own context
       at each dispatch stage
   * - ``ctx_cache``
     - Hit, miss, parked requests released by one fill, the bundle of every
       fill notice, four fetches and
       RETRY, context ID beyond the table, invalid and misconfigured
       entries, AXI error, invalidation by context, all and snoop line
       (poisoned fetch), replacement under random traffic, the reservation
       of a slot for a context refused for lack of one, a poisoned fetch
       given up with its retry notice while a reservation is held, and a
       quiet context fetched while the entries of others are rewritten
   * - ``regs``
     - Reset value and access type of every register, strobes, unmapped
       offsets, the three unaligned offsets beside every register (read 0
       with the error, writes change nothing), ``CTX_NUM`` writes below, at
       and above 65536, interrupts, an event against a write-one-to-clear of
       its bit
   * - ``faultq``
     - Record layout, records while disabled, a full ring with the reader
       stopped, a full queue of 16 with B held, bursts of 16 and 24 faults
       against a 100-cycle write latency, an error on the sixth record of a
       burst of 16 (ring content, ``FQ_TAIL`` and the second writes), also
       with an error on a first write that is redone, the wrap of rings of 2
       and 4 slots, B responses with random delays and errors,
       ``FQ_CTRL.EN`` toggled and ``FQ_LOG2`` written under traffic, reset in
       mid-traffic. A software model reads the ring at the head and accounts
       for every record as committed, lost to an error, dropped with OVF or
       lost to a ring turned off, and no write may land between the head and
       the tail
   * - ``cmdq``
     - Ring fetch against a poisoned memory image (a slot beyond the tail is
       never executed), rings of 4 to 64 slots with the wrap, every INVAL
       scope and SYNC flag against a scoreboard, shootdowns and acks with
       random delays, spurious acks and ``CLIENT_EN`` changes, a client
       disabled with acks owed that acks them late after it is enabled
       again, a client that clears what it owes with 4 acks while disabled,
       SYNC waiting
       for AtomicCompares, a SYNC held behind an AtomicCompare from the
       cycle it is created, INVALs and SYNCs while the walk cache stays busy
       (each INVAL applied at the cascade bound), backpressure on every port, each command error
       with recovery, ``CMDQ_CTRL.EN`` cleared in mid-traffic, reset in
       mid-traffic, a tail write in the first access after reset, and SYNC
       latency with a 100-cycle memory
   * - ``regs_header``
     - Every value of the C register header against the RTL register map
   * - ``walk_cache``
     - Deepest hit across partitions, host and guest entries that must not
       alias, replacement of a parent removing its children, snoop in the
       middle of a chain, every INVAL scope, pins, duplicate-free fill,
       cascade through a guest-table link, replay pulses, random operations
       against a model. The checker also asserts that every valid entry sits
       in the set of its own prefix, which the fill's search of one set for
       an identical entry relies on
   * - ``walk_engine``
     - Every page size and PTE fault, misaligned superpages reached by a
       skip, A/D update with compare failure, ADUE clear, access fault,
       INVAL REDO, walk-cache replay, snoop of a consumed line, walks named
       by another walk's AtomicCompare to a line that they consumed (the
       sender is left out), where a walk waiting for a later read replays
       from the line's point whether it takes joins or not, a single-stage
       walk whose leaf waits for its check, a joined walk that holds its leaf
       under failing AtomicCompares and a walk waiting for the beat of its
       current PTE's line go on with no replay and no new read, a closed walk
       that reads again (the next level behind a pointer, or the final page
       of a nested walk) checks, updates and answers nothing before it
       restarts at the line's point and reads the line again, and a snoop of
       the later line also restarts it at the line's point, two walks whose
       AtomicCompares to one PTE fail or succeed and fail their compare
       (neither replays the other), a check stage kept busy by replayed nested walks and
       by a start in most cycles while quiet walks ask for the request and
       lookup picks (each held pick leaves within 8 cycles), snoop, walk-cache and
       compare-failure restarts ending with REDO while dispatch is starved,
       a walk on a poisoned fill that leaves its wait with REDO while
       dispatch is starved and in the 512 cycles after, and stays in it
       otherwise,
       a walk replayed while its AtomicCompare is outstanding that sends
       no second one before the response and ignores that response,
       a snoop's restart applied from the AtomicCompare wait in the cycle of a failing or successful answer (one restart, at the snoop's point), pool
       exhaustion, pool exhaustion while snoops keep replaying an older walk
       that holds pooled slots (the younger walk must finish), two snoops of
       one walk in consecutive cycles, the pins
       kept across a replay from the final sub-walk, every walk context in
       flight,
       joins taken after another walk's AtomicCompare to an unread line and after a snoop's replay,
       nested walks under every pair of
       stage modes with second-stage faults and the GPA width, a first-stage
       update through a table page with second-stage D clear, INVAL by VMID
       and VA against nested walks
   * - ``line_buf``
     - Hit, miss with critical-beat delivery, several walks on one line,
       RETRY with every line filling and its wake, error beats,
       AtomicCompare and snoop invalidation of valid and filling lines,
       poisoning every fill in flight, bucket requests answered with the
       whole line on a hit and at the end of the fill (with PTE waiters on
       the same line, a partly filled line and an error beat), a request
       withdrawn in the cycle after it, which reads nothing, lines whose
       addresses differ in one bit, an invalidation of the line beside a
       valid or filling line and in the request and decision cycles of a hit,
       a request for a written beat of a filling line invalidated one cycle
       earlier,
       reads queued behind refused reads and invalidated before they leave,
       walks that leave their waits (on a poisoned fill, whose line is then
       released at its last beat without a read, in the cycle of their beat,
       and bucket waiters before the fill ends and at its last beat),
       random traffic with a quarter of bucket requests, a tenth of the others
       withdrawn, waits left at random and a third of the lines beside
       another pool line
   * - ``hash_step``
     - Index fold against a reference function over every table width,
       including the worked example of the specification, entry compare
       with each tag field off in turn and several hits, the overflow
       pointer, chain bound, loops to the bucket just read and to earlier
       ones, probe order, leaf checks, page and A/D result of a hit entry
   * - ``axi_master``
     - ID pool limits, routing by ID, WRAP and INCR addresses, AtomicCompare
       lanes, burst type and result, the line invalidation in the cycle
       after each AtomicCompare is taken and never at its response, no
       AtomicCompare in the cycle of an invalidating AC handshake, the last
       free ID and the last walk ID left to a waiting AtomicCompare, the
       hazard hold, plain writes,
       random latency, reordering, interleaving and backpressure, 16 record
       writes and one SYNC write outstanding with every B held, a SYNC write
       taken within 3 cycles while 16 records hold every record slot, a
       burst of 16 against a 100-cycle write latency, and an error response
       in the middle of a burst
   * - ``snoop``
     - A snoop in the first cycle after reset, random AC and CR traffic with
       backpressure, four held lines and AC refused, a walk cache that stays
       busy (CR at the cascade bound), mixed kinds on two lines, reset in
       mid-traffic. A scoreboard checks the application of each snoop, the
       held lines against the windows, CR order, the earliest and the latest
       CR
   * - ``mut_*``
     - Directed tests added to kill planted faults (see ``dv/mutants``)

The ``line_buf`` testbench models the read port from its documented behaviour.
A read once offered stays offered with the same address until it is taken,
and a read refused while older reads are queued is not offered again in the
next cycle. The directed cases empty the buffer with an INVAL ALL first, so
that none of their lines is chosen as a victim, and then expect an exact
answer and an exact number of reads of each line. The five faults below are
deliberate test bugs of the compare and the read queue. You apply one to a
copy of the repository under ``build/lb_fault/`` and run the unit test there
with ``dv/unit/line_buf/fault.sh NAME [SIM]``, which reads them from
``dv/unit/line_buf/faults.tsv``. The unit test fails on each of them in both
simulators.

.. list-table::
   :header-rows: 1
   :widths: 14 18 34 34

   * - Fault
     - File
     - Change
     - Failing check
   * - ``tag_bit0``
     - ``alb_lb_match.v``
     - The request's tag compare ``lb_tag[g] == lb_req_line_s0`` ignores
       bit 0 of the line address
     - ``t_neighbour_lines``: the line with bit 0 flipped hits with the PTE
       of the other line instead of waiting for its own read
   * - ``amo_inv_bit0``
     - ``alb_lb_match.v``
     - The AtomicCompare compare of ``lb_inv_hit`` (``lb_tag[g] ==
       ax_lb_inv_line``) ignores bit 0
     - ``t_neighbour_inv``: the line beside the invalidated one answers WAIT
       and is read again instead of hitting
   * - ``req_inv_bit0``
     - ``alb_lb_match.v``
     - The AtomicCompare compare of ``lb_inv_req_s0`` (``ax_lb_inv_line ==
       lb_req_line_s0``) ignores bit 0
     - ``t_inv_same_cycle``: an invalidation of the neighbour line with the
       request withholds the hit. In Verilator the checker's
       ``a_one_copy`` stops the run first, at the same request.
   * - ``head_issued``
     - ``alb_lb_read.v``
     - The output register's term of ``lb_rd_unissued`` shifts a zero in
       place of a one
     - ``t_read_queue``: the read at the head of the queue, invalidated
       before it leaves, is poisoned and read twice
   * - ``no_rotate``
     - ``alb_lb_read.v``
     - ``lb_rd_load`` loses its ``lb_pend_any`` term
     - Read-port model: a refused read is offered again at once while older
       reads are queued

Top-level tests
===============

The runs, with seeds and plusargs, are listed in ``dv/tests/cases/top_*.txt``, one file per group of tests.
In the coherence tests a second agent rewrites table words while traffic
runs. It snoops a line when a snoop filter says that the block may hold it
(the block has read the line since its last invalidating snoop), and the
write takes effect at the CR handshake. The memory samples a read at its AR,
so a read issued before the CR returns the old line. The reference model
checks each response against the image with these writes, and checks that an
outstanding request needs every A/D update.
A run marked ``expect-fail`` tests a feature that this release does not build,
or shows a fault that is listed among the README's known issues.
It is run and reported, and it does not fail the suite.
A run marked ``long`` is a further seed or a longer variant of a test, or of
a case that the test's plusargs select (such as ``+KIND``, ``+GROUP``,
``+BEAT`` or ``+S2BARE``), whose first run stays in ``make test``. A run that
this plan or a comment of its list names as the one that shows a rule stays
in ``make test``. Only ``make test-long`` runs the long runs, in both
simulators, because the whole set does not fit the CI time limit on two
cores. Merged coverage data of every run shows no line, branch or cover
point that only the long runs reach.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``smoke``
     - A few Sv39 walks end to end
   * - ``page_sizes``, ``napot``
     - Every page size (4 KiB, 64 KiB Svnapot, 2 MiB, 1 GiB, 512 GiB) in
       every radix mode
   * - ``faults``
     - Every PTE fault, canonical VA, privilege and permission
   * - ``misaligned_skip``
     - A misaligned superpage found at a level reached by a walk-cache skip
   * - ``ad_update``
     - A/D update by AtomicCompare, with the PTE rewritten between the read
       and the AtomicCompare so that the compare fails and the walk
       restarts
   * - ``joins``, ``join_ad_update``
     - Duplicate misses with mixed access types over PTEs with A and D clear
   * - ``credits``, ``wrr``
     - Request credits, response credits and weighted round-robin shares
   * - ``bare``, ``disabled``, ``inval_ctrl_en``, ``ctx_fault``
     - Both stages bare, CTRL.EN clear and toggled under traffic, context
       faults
   * - ``axi_err``
     - SLVERR on table reads, on the PTE's beat and on other beats
   * - ``reorder_bp``, ``soak``
     - Memory reordering, interleaving and backpressure on every port,
       random traffic
   * - ``reset_mid``, ``first_cycle_after_reset``
     - Reset in mid-traffic, with a request and an APB access in the first
       cycle after reset
   * - ``random_init``
     - Start from a random state of every flop of the design
   * - ``latency``, ``throughput``
     - Cold single-stage latency, request handshake to first context fetch,
       and the throughput target
   * - ``snoop_window_read``
     - A line rewritten by the other agent while its CR is held back and
       while its fill is in flight. Memory serves the old line to every read
       issued before the CR, and a walk accepted after the CR sees the new
       PTE
   * - ``amo_fill_race``
     - A fill whose beats after the first return after the AtomicCompare to
       its line, so a stale copy would fail the next compare
   * - ``amo_filling_line``
     - An AtomicCompare held behind another one in the write stage while a
       snoop drops its line and a walk reads the line again, so that the
       AtomicCompare is issued with that fill in flight. A read accepted
       once memory holds ``D`` waits on the fill and must answer with ``D``
       set. The rounds take the read at its AR or at its beats, and the
       beat with the PTE before or after the AtomicCompare's responses
   * - ``amo_replay_stale``
     - A walk's level-1 PTE rewritten while its AtomicCompare is outstanding,
       and a read of the page after the rewrite. The walk does not wait for
       the old AtomicCompare, sends none on the new leaf before the old one
       answers, and each answer finds its own update in memory at the
       response (list ``top_amo.txt``)
   * - ``amo_sync_unissued``
     - An INVAL and a SYNC while an AtomicCompare waits for the write channel
       behind another one, with its responses held back once it leaves. The
       SYNC completion write must follow both responses
   * - ``amo_join_window``
     - Reads from two contexts over the same leaf line, some joining, around
       the AtomicCompare of a write that sets D, with reads sampled at their
       AR or their beats
   * - ``amo_close_reread``
     - Listed in ``dv/tests/cases/top_amo_close.txt`` and in ``reduced.txt``.
       Sv39 over Sv39x4, Sv48 over Sv48x4 and hashed over ``+HS2MODE``
       (``+MODE``, or all three with ``mix``), each with a few pages in one
       leaf line or bucket whose leaves have ``A`` set and ``D`` clear, and
       ``S1ADUE`` and ``S2ADUE`` set. Clients 0 to ``+WRITERS`` - 1 (3 by
       default) write the pages and the others read them, so that the
       AtomicCompares of write walks hit leaf lines that read walks of the
       same page consumed. Within ``+DLY`` cycles (12) of each
       AtomicCompare's issue the agent rewrites, with invalidating snoops,
       the second-stage leaf of the page's final page with a new host PPN,
       and at times the second-stage leaf of its leaf table or bucket page
       (a copy naming the other guest pages) and the first-stage pointer to
       a twin leaf table. 150 to 400 cycles later the leaf is rewritten with
       ``D`` clear and the other guest page, whose second-stage leaf gets a
       new host PPN too. A closed walk that went on with the leaf as it was
       before the update and then read a rewritten line answers with a
       translation that no instant of memory gives, which the model's window
       check finds (the design of commit 67853ee fails every run). Rewrite
       phases of ``+RWON`` cycles alternate with quiet phases, in which every
       request must be answered within (reads + 1) x (LAT + 4 x 32) + 2 x
       AMOLATMAX + 512 cycles of the later of its acceptance and the
       phase's start, reads being a cold walk of the deepest context with
       the second-stage walks of its leaf table again as a write
   * - ``snoop_unrelated_stream``, ``replay_count``
     - A steady stream of snoops to lines no walk uses. Every walk
       completes, and cold walks make as many reads as without the stream
   * - ``poison_all_fills``
     - Every table fill snooped in flight, at most 32 reads outstanding, a
       context fetch raised at once meanwhile and snooped in flight itself,
       and an INVAL and SYNC that must complete while the poisoned fills are
       still outstanding (DR-9)
   * - ``evicted_parent_rewrite``
     - The PTE of an evicted walk-cache parent rewritten, then walked. The
       eviction is shown by the time from AC to CR of the first rewrite of
       each parent line, which must be 5 cycles after the churn, against a
       control line whose cached pointer takes 6 or more. A level-1 parent
       has no cached child, so its eviction does not show in that time
   * - ``held_line_miss``
     - A walk that misses on a leaf line while an invalidating snoop of that
       line waits for its CR, which the snoop agent holds back. No read of
       the line is raised before the CR, the walk is not answered during the
       hold, and the response carries the PTE written at the CR
   * - ``record_pool_full``
     - Many cold Sv57 walks at once with their lines snooped
   * - ``amo_hit_window``
     - A read accepted after memory made an AtomicCompare that sets D, and
       before its response reaches the block, must see D
   * - ``snoop_pte_before_amo``, ``join_after_last_read``
     - V cleared between a leaf's read and its AtomicCompare, and a request
       that joins after a walk's last read while the line is rewritten
   * - ``snoop_same_line_pair``, ``wc_fill_during_cascade``,
       ``wc_lookup_during_cascade``, ``snoop_vs_step_lookup``,
       ``fill_last_beat_at_snoop``
     - The counterexamples of the protocol models, each swept over the
       cycles around its race
   * - ``snoop_soak``, ``cr_backpressure``
     - Random traffic while the other agent rewrites leaves, pointers and
       context entries, with observe snoops and CR backpressure. The
       rewrites stop when the last request is accepted, or ``+RWSTOP``
       cycles after the traffic starts. The specification gives no progress
       guarantee while a walk's lines keep being rewritten, so the run only
       prints the walks completed during the rewrites, holds off the
       watchdog while ``+RWSTOP`` bounds them, and checks that every request
       is answered within ``+SETTLE`` cycles (10,000) of the agent's last
       write or of its own acceptance, whichever is later
   * - ``reset_snoop``, ``snoop_first_cycle``
     - Reset with snoops and rewrites in flight, and a snoop raised in the
       first cycle after reset and accepted at the second edge
   * - ``perf_snoop``
     - Cycles from AC handshake to CR valid, idle and under traffic
   * - ``nested``, ``nested_faults``, ``mode_matrix``
     - Every first-stage mode, bare and hashed included, over every
       second-stage mode and every pair of leaf sizes, GPA width checks and
       second-stage faults
   * - ``host_guest_alias``
     - Host and guest contexts with equal ASID, VMID 0 and root, and two
       guests that differ only in their second-stage root
   * - ``nested_ad_guest_table``
     - A first-stage A/D update through a guest-table page whose
       second-stage D is clear, with second-stage update on and off, and
       with second-stage W clear, and the fault records of the refused
       updates
   * - ``nested_s2_fault_gpa``
     - Second-stage faults on each guest table fetch, on the final page and
       on a table GPA too wide, with their fault records
   * - ``nested_misaligned_skip``
     - A misaligned superpage at a level reached by skipping, in each stage
   * - ``nested_joins``, ``hashed_joins``, ``nested_soak``, ``hashed_soak``
     - Duplicate misses over nested and hashed walks, and random nested and
       hashed traffic with faults, backpressure and reordering. With
       ``+S2MODE`` the hashed tables sit over that second stage, with
       unmapped final pages and bucket pages whose second-stage ``D`` is
       clear
   * - ``hashed_snoop``
     - Snooped rewrites of hashed entries, of the second-stage leaves of
       bucket pages and of final pages while hashed walks run, over the
       second stage of ``+S2MODE`` and without one
   * - ``hashed``, ``hashed_chain``, ``hash_loop``, ``hash_bound``,
       ``hash_probe_order``
     - Hashed probes of every size, chains up to and past ``HBOUND``, loops,
       and a page present at two sizes in every probe order
   * - ``hash_chain_compact``
     - A hashed chain compacted while walks run. The rewrites are not
       snooped, so the run only shows that no walk happened to use a stale
       line
   * - ``xcheck``
     - The cross-check image of Sv39 and Sv48 tables (see `Cross-check on
       QEMU`_), loaded into memory, with every listed VA sent through a
       client port and its response checked against the list and the model
   * - ``hash_compact_snooped``
     - A chain of eight buckets probed at five sizes, whose entries the
       second agent moves between buckets through the snoop port while walks
       run (DR-13). Each move writes the new slot before it clears the old
       one, so every image holds every page and no walk may miss. Moves are
       spaced so that walks can finish, because a walk whose lines are
       rewritten without pause has no progress guarantee
   * - ``hashed_s2_chain``, ``hashed_s2_probe_order``
     - A hashed first stage over Sv39x4, Sv48x4 and Sv57x4, with every bucket
       page backed by a host page of its own: chains up to and past each
       ``HBOUND`` from 1 to 8 whose buckets lie in different guest pages,
       every ordered pair of sizes with the page present at both, and five
       sizes in rotated orders, over second-stage leaves of random size
   * - ``hashed_s2_faults``
     - Guest-page faults of hashed walks: a bucket page that the second
       stage maps invalid, without U, without R, or with A clear and
       ``S2ADUE`` clear, the second bucket of a chain unmapped, a table base
       too wide for the second stage, and a final page unmapped, without W
       for a write, with A clear, or too wide, and first-stage faults under
       the second stage (a hit entry refused, a miss). Every record field is
       checked against the specification (``S2``, the bucket's or the final
       page's GPA, the second-stage PTE or the entry's host address)
   * - ``hashed_s2_ad``
     - A/D update of hashed entries under a second stage: the bucket page's
       second-stage D set by update first, a guest-page fault with that D
       clear and ``S2ADUE`` clear or with its W clear, and a final page with
       A clear. The updates are checked in memory afterwards
   * - ``hashed_s2_snoop_sweep``
     - A cold hashed walk that reads its head bucket and follows the chain,
       while the head line, or the line of the second-stage leaf of the
       head's page, is rewritten at swept delays after its read so that the
       page moves to another guest page. A walk that consumed the line
       before the rewrite replays from its first probe, and every response
       equals the model's walk at some instant
   * - ``hashed_s2_joins``, ``hashed_s2_snoop``, ``hashed_s2_inval``
     - Duplicate misses over hashed walks under each second stage, random
       traffic while the second agent rewrites hashed entries, final-page
       second-stage leaves and the second-stage leaves of bucket pages, and
       INVAL of every scope with SYNC while such walks run, with an entry
       rewritten before each INVAL ALL. With ``+S2BARE=1`` these runs use
       single-stage tables, which checks the tests on the hashed walks that
       the block builds. ``hashed_s2_snoop`` ends its rewrites and checks
       progress after them as ``snoop_soak`` does, because the
       specification gives no progress guarantee while they last
   * - ``nested_snoop``
     - Random Sv39, Sv48 and Sv57 walks over the second stage of ``+S2MODE``
       (a mix of all three without it) while the second agent rewrites
       first-stage leaves and pointers, the second-stage leaves of guest
       table pages and of final pages, and context entries. Leaves switch
       between two words that both translate: a first-stage leaf moves its
       page to another guest page, a table page moves to a host copy whose
       leaves have ``X`` toggled, and a final page moves to another host
       page. Pointers, the second-stage pointer above the guest tables and
       context entries are broken and put back
   * - ``nested_snoop_sweep``
     - Cold Sv48 over Sv48x4 and Sv39 over Sv57x4 walks, each in a fresh
       context, while one line is rewritten so that the page moves: the
       first-stage pointer below the root, the first-stage leaf, the
       second-stage leaf of the leaf table's page or the second-stage leaf
       of the final page. The rewrite is swept from before the line's read
       to after the response, one cycle apart around the line's first beat.
       For the first three lines a second write then changes a word that
       only the old path reads, so a walk that kept the old line and did not
       replay returns a page that no image held. The run counts the walks
       that took the line's data before the snoop and still returned the new
       page, and fails if no rewrite of the first three lines lands inside a
       walk, or if a walk returns the old page although its snoop came before
       its last read
   * - ``perf_cold_nested``, ``perf_warm_sv57x4``, ``nested_throughput``
     - Cold Sv48 over Sv48x4 latency against its target and with A and D
       clear, dependent reads of warm Sv48 over Sv57x4 walks, and the
       throughput of nested walks that hit both stages

Command and fault-queue tests
-----------------------------

These runs are listed in ``dv/tests/cases/top_commands.txt``, those of
hashed records and bursts in ``dv/tests/cases/top_hashed.txt``, and those of
``sync_irq_held`` in ``dv/tests/cases/top_syncfix.txt``. The testbench
writes commands into the ring in memory and the tail over APB. Each client
agent holds the translations and faults it receives, drops those in the scope
of a shootdown (by VA against the response's ``span`` page, or against the
largest leaf of the mode for a fault) after a programmable delay, and then
acks. When a SYNC completes, the testbench checks that every enabled client
has acked every earlier shootdown, that no client still holds a result
covered by one of those INVALs, and that no AtomicCompare issued before them
is outstanding. The reference model checks every later response against
memory as it stood after the INVAL's tail write (Invariant 3), and every
fault record against the walk.

The testbench completes SYNCs in ring order, as the block does. Because
``irq_cmd`` is a level, a SYNC with ``IRQ`` that completes while
``IRQ_STATUS.CMD`` is still set raises no edge. A completion write therefore
also completes every earlier SYNC with ``IRQ`` whose edge was not seen: one
with only ``IRQ``, and one with ``WR`` whose own write already had an OKAY B.
Without the second case, the testbench would wait for an edge that never
comes and match the next completion write against the earlier SYNC. A stress
run that writes the next SYNC before it clears the status then reports a
wrong completion write and a head that passed a SYNC before its write,
although the block wrote both words in order.

A table line that the block has read is rewritten only after other walks
have flooded the line buffer, or before an INVAL ALL, because these tests do
not drive the snoop port. Scope context is exercised by switching the
context's root table, which only that INVAL makes visible.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``cmd_basic``
     - INVAL of every scope and SYNC of every kind under traffic, the
       shootdown count per client and the completion word
   * - ``inval_va_superpage``, ``inval_va_fault``, ``inval_va_split_page``
     - Unsent 64 KiB, 2 MiB and 1 GiB results, queued page faults and a
       queued context fault, and a first-stage page split by the second
       stage, each hit by an INVAL at another 4 KiB page of its span (DR-3,
       DR-16)
   * - ``inval_final_step``
     - INVAL by context at every offset from 0 to 360 cycles after a request
   * - ``sync_no_credits``
     - SYNC completes while four clients hold no credits and have done
       entries, and other clients keep walking (DR-5)
   * - ``sync_amo_in_flight``
     - SYNC waits for an AtomicCompare whose B the memory delays (DR-18)
   * - ``sync_mid_nested``
     - SYNC in the middle of cold nested walks
   * - ``sync_irq_held``
     - SYNCs with ``WR`` and ``IRQ``, each followed by a SYNC with ``WR``,
       that complete while ``IRQ_STATUS.CMD`` is still set from a SYNC with
       only ``IRQ``. Each completion write must be matched to its own SYNC,
       and the status must stay set until the testbench clears it
   * - ``inval_scopes``
     - Every scope against client TLBs, unsent results, walks in flight and
       the block's caches
   * - ``sd_backpressure``
     - Slow shootdown handshakes and acks, at most 4 awaiting acks per
       client, responses flowing while the ring is stalled, stray acks
   * - ``cmdq_wrap``, ``cmd_errors``
     - Rings of 4, 8 and 16 slots across the wrap, and each command error
       (fetch, opcode, scope, completion write) resumed by W1C
   * - ``client_en_clear``
     - CLIENT_EN cleared with shootdowns queued and unacked, then set again
   * - ``client_en_late_acks``
     - A client disabled with 2 acks owed, one shootdown on its port and one
       queued, enabled again, and sending its 3 old acks after the handshake
       of a new INVAL. The SYNC behind that INVAL must wait for the fourth
       ack, and the client's TLB must not hold a translation in its scope.
   * - ``cmd_reset_mid``, ``cmd_first_cycle``
     - Reset with commands in flight, and a tail write whose setup phase is
       in the first cycle after reset
   * - ``cmd_soak``
     - Random traffic, INVALs and SYNCs, held credits, and table and context
       rewrites made visible by INVAL ALL. With ``+HASHED`` a hashed context
       over the second stage of ``+S2MODE`` takes traffic and INVALs too
   * - ``perf_sync``
     - SYNC latency after the last ack, with the INVAL in a line's last slot
       and across the wrap, to the last W beat and to ``irq_cmd``. It fails
       above 64 cycles. With ``+FAULTS=N`` every case also sends N context
       faults, whose records hold the master's record slots when the SYNC
       completes, and ``+WLAT`` sets the write latency
   * - ``fq_records``, ``fq_records_nested``
     - Every fault cause written with its fields, checked against the
       model's record, the nested run over radix and hashed first stages
       with guest-page faults on bucket pages and final pages, hashed-chain
       faults and requests that fail their first-stage leaf
   * - ``fq_overflow``, ``fq_wrap``, ``fq_irq``, ``fq_write_err``,
       ``fq_en_clear``, ``fq_reset_mid``
     - OVF with every request still answered, wrap, ``irq_fault``, record
       write error, FQ_CTRL.EN clear, and reset with records being written
   * - ``hashed_fq_records``
     - Every hashed fault cause with its record read back from the ring and
       checked field by field: a miss on all five sizes and a non-canonical
       VA (``ADDR`` 0), a chain over ``HBOUND`` and a loop (the last bucket
       read), W without R, each reserved field, a misaligned PPN, permission,
       privilege, A and D clear with update off (the hit entry), and an AXI
       error on each beat of a bucket at the head and down a chain (the
       bucket). ``LEVEL`` is 0 for every one. The model checks the records
       of AXI errors in every field in this run
   * - ``fq_burst``, ``fq_burst_ring_full``
     - Bursts of 16 faults, one per client, with a write latency of 100
       cycles and room in the ring, where no record may be dropped and OVF
       stays clear, and a burst of 24 into a ring of 8 slots, which sets OVF
       and answers every request

Replay, progress and SYNC latency tests
---------------------------------------

These runs are listed in ``dv/tests/cases/top_replay.txt``. A walk that
consumed a line later hit by an invalidating snoop must replay from the
point at which it consumed that line: the read of that PTE for a radix walk,
the sub-walk that translated a table page when the line is one of that
sub-walk's, the final sub-walk for a line of the final sub-walk, and the
probe and bucket of a hashed walk. With several matches it replays from the
earliest. At the ports this means that the replay makes no read of a line
that the walk consumed before the restart point.

Each replay case makes one cold walk on client 0 over tables whose lines no
other walk reads, and holds it at a read that comes after the snooped line by
giving that line a latency of ``+SLOW`` cycles (4,000 by default). While the
walk waits, clients 1 to 15 walk ``+FLOOD`` fresh leaf lines (128 by
default), four times the line buffer, so that a replay from an earlier point
would have to read its lines again. The snoop agent then snoops one line that
the walk consumed. The case fails on any read after the AC of a line above
the restart point, and also when the snooped line is not read again after
its CR, because then the walk did not replay. Every read after the AC is
printed with the table it belongs to. The walk cache can still hide the
upper levels of a radix walk from a replay that starts too early, so the
nested cases place every guest table page, and the final page, in a 4 TiB
guest-physical region of its own. Each sub-walk then reads second-stage lines
that no other sub-walk reads, and a sub-walk always reads its second-stage
root line.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``replay_single``
     - Sv48 walks snooped at the level 2 and level 1 PTE lines. No read of
       the lines above may follow. This is the control of the group
   * - ``replay_nested``
     - Sv48 over Sv48x4 walks. ``+KIND=0`` snoops the first-stage PTE line
       of level 2, so no line of the sub-walks of the root and level 2
       table pages may be read. ``+KIND=1`` snoops a line of the sub-walk
       of the level 2 table page, so no line of the root's sub-walk and no
       first-stage root line may be read. ``+KIND=2`` snoops the final
       sub-walk's root line, so no line of the first stage or of a table
       sub-walk may be read. ``+KIND=3`` puts the level 2 and level 1 table
       pages on adjacent guest pages, whose second-stage leaves share a
       line, and rewrites the leaf of the level 2 page so that the walk
       takes a new path. A write that only the old path reads then breaks
       the old leaf, so a replay from the later of the two sub-walks
       returns a page that no image held, which the model rejects. The
       response must carry the new path's page
   * - ``replay_hashed``
     - Three probes (4 KiB, 2 MiB, 1 GiB) over chains of two, three and
       three buckets, with the hit in the last. ``+KIND=0`` snoops the middle
       bucket of the last probe, so neither the earlier probes' buckets nor
       the head of the last probe may be read. ``+KIND=1`` snoops the middle
       bucket of the second probe
   * - ``hash_rewrite_progress``
     - The walks of ``hash_compact_snooped`` (one bucket array of one
       bucket, a chain of eight, five probed sizes) while one chain line is
       rewritten every ``+RWGAP`` cycles (600 by default). An entry is
       copied into a free slot of another bucket, and the old slot is
       cleared one period later, so every image holds every page. The run
       prints the walks completed in each window of 10,000 cycles, the
       rate over the run, and the longest and mean time from a request's
       acceptance to its response. It fails only on a wrong response, a
       miss, a lost response or the watchdog, because the specification
       gives no progress bound for walks whose lines are rewritten
   * - ``sync_fault_soak``
     - Rounds of 8 to 39 requests from every client, mostly faults, with the
       fault queue on, its records checked against the model, and write
       responses ``+WLAT`` cycles late (300 by default). Each round
       publishes INVALs and a SYNC with one tail write, either after every
       response has been sent or while the walks run, with one to four
       INVALs and SYNCs of every kind. The run prints the time from the
       last client ack to the completion write's last W beat, or to
       ``irq_cmd`` for a SYNC with only ``IRQ``. It fails when a SYNC
       published after every response was sent takes more than the 64
       cycles of the SYNC latency target, and prints the worst of the
       others without a bound

Progress tests
--------------

These runs are listed in ``dv/tests/cases/top_progress.txt``, and at the
reduced size in ``dv/tests/cases/reduced.txt``. Each test disturbs some walks
without end and checks that the requests of a watched client, whose own
lines are left alone, are answered within a bound while the disturbance goes
on. The specification gives no cycle count for this, so the bound is derived
from the walk of the watched request with every cache cold. For ``D``
dependent reads it is (``D`` + 1) x (``L`` + 4 x 32) cycles, where ``L`` is
the longest read latency of the run and 4 x 32 the beats of every other read
ID that can come first on R. The added read time covers the wait for a
shared resource (a walk context, a fetch slot, a check turn, a record slot or
a line-buffer line), and a run whose walks make AtomicCompares adds their
longest latency. The bound is printed when the test starts and again in its
closing line, and ``+BOUND`` sets another one. The disturbance lasts ``+RUN``
cycles: four times the bound in ``progress_walk_ctx``,
``progress_ctx_fetch``, ``progress_hash_check`` and
``progress_line_buffer``, twice the bound but at least 4,000 cycles in the
write tests, 20,000 cycles in ``progress_record_pool``, whose walks need some
thousands of cycles to reach their last probe, and four times the bound but
at least 1,000 cycles per SYNC and one more in ``progress_sync``.

The snoop agent rewrites the chosen words round robin with their own values,
each through an invalidating snoop. The test keeps up to ``+SNOOP_DEPTH``
rewrites (2 by default) waiting for the AC channel, so that an AC is raised
in every cycle in which the block takes one. The block holds at most 4
snoops until their CRs, about 9 cycles after the AC, so the agent reaches
about 0.44 snoops a cycle whatever the depth. Each run prints the mean,
least and greatest number of cycles between two snoops of one rewritten
line, the reads of rewritten lines and of other table lines, and the
responses of the disturbed clients during the disturbance. With 48 lines
(``progress_walk_ctx``) a line is rewritten every 108 cycles, and with 24
(``+CONTEXTS=8``) every 54 cycles.

Every response is checked against the model, and the run prints the requests
accepted and answered per context. After the disturbance stops, every
accepted request must be answered exactly once. Memory returns the beats of
a burst back to back, every ready is high, the clients return credits at once
and every client has a limit of 15 and a weight of 1.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``progress_walk_ctx``
     - Sixteen Sv39 contexts (IDs 200 to 215) at either size, each with its
       own three tables and a 4 KiB leaf, while the snoop agent rewrites
       the three table lines of each. Reads return after 60 cycles. Client
       ``i`` (0 to 14) sends one read of context 200 + ``i`` at the start,
       and from cycle 200 keeps four reads in flight, alternating between
       contexts 201 + ``i`` and 200 + ``i``, so that every walk context
       holds a walk whose lines are rewritten. Client 15 keeps two reads of
       context 77, each of which must be answered within 940 cycles (four
       dependent reads), and 512 cycles more (the specification's starve
       limit) where the rewritten contexts are at least as many as the walk
       contexts, as at the reduced size. ``+CONTEXTS`` sets another number of
       rewritten contexts (``+CONTEXTS=8`` rewrites each line about every 54
       cycles), and ``+SNOOP_DEPTH`` the snoops that the agent keeps waiting
   * - ``progress_ctx_fetch``
     - Twice ``ALB_CC_FETCH_N`` Sv39 context entries from ID 400 over one
       set of tables, rewritten with unchanged values in the same way.
       Client ``i`` keeps two reads of context 400 + ``i`` in flight, and
       client 15 keeps one read of context 77, whose entry is never
       rewritten and is not cached at the start. Its entry must be fetched
       and each read answered within 940 cycles. The run prints the context
       fetches per context
   * - ``progress_amo_error``
     - Context 1 is Sv39 with ``S1ADUE`` set and a leaf with ``V``, ``R``,
       ``W`` and ``A`` set and ``D`` clear. Every AtomicCompare gets SLVERR
       or DECERR on R, on B or on both after 10 to 60 cycles, and reads
       return after 20 to 100 cycles. Clients 0 to 13 keep 15 writes to the
       page in flight, which take access faults, and clients 14 and 15 keep
       15 reads each. Each read must get its translation within 1,200 cycles
       (four dependent reads and the AtomicCompare), as it would alone
   * - ``progress_write_gpf``
     - The same traffic over Sv39 over Sv39x4 with ``S1ADUE`` and
       ``S2ADUE`` set. The guest leaf has ``V``, ``R``, ``W``, ``X`` and
       ``A`` set and ``D`` clear, and the second-stage leaf of the guest
       table page that holds it has ``W`` clear, so every write takes a
       guest-page fault. Clients 14 and 15 keep reads and executes in
       flight, and each must get its translation within 3,876 cycles
       (sixteen dependent reads of a cold nested walk and its context fetch)
   * - ``progress_amo_join``
     - Listed in ``dv/tests/cases/top_progress_amo.txt``. Context 1 is Sv39
       (``+MODE=radix``) or hashed with one bucket (``+MODE=hashed``), with
       ``S1ADUE`` set and a leaf or entry with ``R``, ``W`` and ``A`` set
       and ``D`` clear. Every AtomicCompare gets SLVERR or DECERR on R, on B
       or on both after ``+ALAT`` cycles (51 by default), and reads return
       after ``+RLAT`` (54). Clients 0 to ``+WRITERS`` - 1 (8 by default)
       keep 15 writes to the page in flight and the others 15 reads, so that
       reads join walks of writes whose AtomicCompares keep failing.
       ``+SWEEP=1`` draws the latencies and the writer count from the seed.
       Each read must get its translation within (16 + 2) x (ALAT + RLAT +
       4 + 36) + 512 + 4 x (RLAT + 4 x 32) cycles (3,850 by default), one
       AtomicCompare round for each walk context, the starve limit for the
       read's own walk and a cold walk's four reads, and every write its
       access fault. ``+MODE=nested`` takes Sv39 over Sv39x4 with the second-stage leaves of the page and of the
       leaf table with ``A`` and ``D`` set, so that only the first-stage
       update is needed, or with ``+S2D=1`` that of the leaf table with
       ``D`` clear, so that its ``D`` update comes first, or with ``+S2D=2``
       that of the final page. A round then reads ``round_reads`` lines (2
       with ``+S2D=1``), and the cold walk is the context, three levels each
       behind a second-stage walk and the final second-stage walk (15 reads,
       18 with ``+S2D=1``): (16 + 2) x (ALAT + round_reads x (RLAT + 4) +
       36) + 512 + (cold reads + 1) x (RLAT + 4 x 32) cycles.
   * - ``progress_pending``
     - Listed in ``dv/tests/cases/top_progress_pending.txt`` and in
       ``reduced.txt``. The contexts and rewrites of ``progress_walk_ctx``,
       but clients 0 to 14 keep up to 15 reads in flight, so that their
       requests, which keep replaying, would hold every pending entry.
       Client 15 keeps two reads of context 77 in flight, and each must be
       accepted within 1,980 cycles of its ``valid`` and answered within
       1,964 cycles of its acceptance: five reads of 60 + 4 x 32 cycles and
       twice the starve limit, because the rewritten contexts can hold every
       walk context at both sizes
   * - ``progress_soak``
     - A random soak, listed in ``dv/tests/cases/top_progress_soak.txt`` and
       in ``reduced.txt``. Each seed builds four to ten contexts (IDs from
       100) of random modes, Sv39, Sv48, Sv57 or hashed, each over a random
       second stage or none, and makes each one quiet or disturbed. The
       snoop agent rewrites the table, bucket and context-entry lines of the
       disturbed contexts with unchanged values. The gap between rewrites is
       drawn from the seed's own set (none while the block takes snoops, 1
       to 8, 10 to 59 or 100 to 399 cycles, or no rewrites) and changes
       every 300 to 3,300 cycles. Writable leaves of disturbed contexts have
       ``D`` clear, and their AtomicCompares get an error on R, on B or on
       both. Half of the seeds also publish INVALs of disturbed contexts
       with a SYNC, and each batch must complete while the disturbance goes
       on. One to four watched clients send requests of quiet contexts only,
       and every client has a random limit, weight and number of requests in
       flight. Reads return after a random latency, in order or reordered.
       Every request of a quiet context must be answered within the bound
       of its context. With ``R`` the longest read latency plus 4 x 32
       beats and ``W`` the walk time of a context (2R per dependent read with every cache cold, the context
       fetch counted, and the AtomicCompare latency and one R more when its
       leaf takes an update), the bound is 512 cycles and the longest ``W``
       of the run for a walk context, R for a context-fetch slot, the
       context's own ``W`` and 15 cycles for the response. Runs with
       commands allow two more ``W``, because an INVAL may restart more
       walks than its scope. ``+RUN`` sets the length of the disturbance
       (20,000 cycles by default), ``+RWGAP`` one rewrite gap for the whole
       run, ``+QUIET=1`` no rewrites, ``+CMDS`` the commands and ``+BOUND``
       one bound for every context
   * - ``progress_hash_check``
     - Hashed contexts from ID 300, one per walk context but two (14 at the
       full size, 6 at the reduced size), each probing one size down a chain
       of eight buckets that hits in its last bucket, with every bucket line
       rewritten. Client ``i`` keeps one read of its context in flight from
       the start, so these walks are older than any of context 77, which is
       hashed with a chain of four. Each read of context 77 needs a check
       turn for each of its buckets and must be answered within 1,128 cycles
       (its context fetch and four bucket reads). With ``+LAT=20 +CHAIN=2
       +BUCKETS=1 +PAD=20`` only the head bucket of each chain of two is
       rewritten, and 20 lines that no walk reads join the round, so that
       the disturbed walks often reach their checks
   * - ``progress_record_pool``
     - Hashed contexts from ID 320 over Sv57x4, with five probed sizes and
       chains of eight, each overflow bucket in a guest page of its own, one
       per 32 pooled record slots (8 at the full size, 4 at the reduced size,
       where the pool has 128 slots). Only the eight bucket lines of the last
       probe are rewritten, so that each walk keeps the slots of its first
       four probes while it replays in the last. Client 15 keeps two reads
       of context 77 over 64 pages in flight, which must be answered within
       940 cycles (four dependent reads), or within 3,196 cycles over Sv39x4
       with ``+QUIET_S2=1`` (sixteen dependent reads). The watchdog is
       raised to 400,000 cycles, because once the rewrites stop the hashed
       walks finish one by one
   * - ``progress_line_buffer``
     - One walk per walk context but two, each of its own context from ID
       500, with every table line that the walk reads rewritten and read
       ``+SLOW`` cycles (200) late, so that every fill of those lines is
       poisoned at least once. The walks are Sv39 when that gives at least
       40 lines (the 32 lines of the line buffer and 8 more), and Sv39 over
       Sv39x4 otherwise (the reduced size, about 50 lines). Reads return in
       any order. Client 15 reads 64 pages of context 77 that lie in 64 leaf
       lines, and each read must be answered within 1,940 cycles (four
       dependent reads at the slow latency, because the reads of context 77
       can wait for read IDs that slow reads hold). The run prints the most
       reads outstanding, which shows how many fills were in flight at once
   * - ``progress_sync``
     - The rewrites and traffic of ``progress_walk_ctx`` with the command
       ring on. Four times during the rewrites (``+SYNCS``), an INVAL of
       context 77 by scope context and a SYNC with a completion write are
       made visible by one tail write, and the clients take and ack each
       shootdown at once. The completion write's last W beat must come
       within 64 cycles of the last ack (the SYNC latency target) and within
       440 cycles of the tail write (one read time for the command fetch,
       one for the INVAL's application and the shootdowns, and the 64
       cycles). A read of context 77 that an INVAL overtakes must be
       answered within 1,880 cycles, because it can walk once more from its
       context lookup. Reads of context 77 accepted after a SYNC must be
       answered during the rewrites. The bounds of ``progress_walk_ctx``
       apply, and ``+CONTEXTS=6`` leaves two walk contexts free at the
       reduced size

Snoop pair tests
----------------

These runs are listed in ``dv/tests/cases/top_snoop_pairs.txt``. Each case
makes one cold walk on client 0, and the second agent then makes two
rewrites whose invalidating snoops are accepted ``g`` cycles apart, for ``g``
from 1 to 4. The first rewrite moves the path at one point (the context's
root, or the PTE of level 3 or 2) to a fresh path that ends at page B. The
second rewrites the old level 1 PTE to lead to page C. Memory holds page A
until the first CR and page B after it, and never C, so a walk that replays
from the first snoop and then restarts from level 1 in the old table on a
late match of the second returns C. Every response is checked by the model
over the images between acceptance and response, and the case also fails
when the page is neither A nor B, when the model does not give A before the
rewrites and B after them, or when the snoops are not accepted exactly
``g`` cycles apart. Each case prints both AC cycles, the first data beat of
the line the walk was held at, and the response.

``+POS`` places the walk when the snoops arrive:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - ``+POS``
     - Walk position
   * - 0
     - Held at the leaf read, which has a latency of ``+SLOW`` cycles (600
       by default)
   * - 1
     - Every read returned, and the response held because client 0 has
       returned no response credit
   * - 2
     - Held at a slow level 1 read, so the second snoop meets that read in
       flight
   * - 3
     - The snoops sent from ``LAT - 14`` to ``LAT + 1`` cycles after the
       leaf read's AR, one case per cycle, across the leaf data and the
       response of a single-stage walk

``+MODES`` selects Sv48 (bit 0), Sv39 (bit 1) and Sv48 over Sv48x4 (bit 2).
A nested case builds each context with a second stage of its own, so every
table it writes before the request is in lines that the block has not read.

AtomicCompare race tests
------------------------

These runs are listed in ``dv/tests/cases/top_amo_races.txt``. They drive
A/D updates against other walks, snoops, INVAL and SYNC, and check every
response with the model over the image between acceptance and response, the
block's own AtomicCompares included. The testbench follows each
AtomicCompare at the AXI ports from the rise of its AW valid to its R and B,
and each SYNC completion at the rise of the completion write's AW valid or
of ``irq_cmd``. A case that depends on a timing window prints how often the
window was met and fails when it never was.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``amo_join_after_update``
     - A write W1 over a leaf with ``D`` clear, a read W2 of the page
       accepted after W1's AtomicCompare was raised (in odd rounds it is
       held on AW for a few cycles) or a few cycles after W1's leaf beat,
       and a read R3 accepted once memory holds ``D``, which may join W2.
       R3 must answer with ``D`` set (DR-21). The rounds sweep the read and
       AtomicCompare latencies, the hold and the gap before R3, and the
       window counts R3 accepted after the update while W2 is outstanding
   * - ``amo_stale_response``
     - A walk's AtomicCompare is accepted, and the other agent then moves
       the page by rewriting its level 1 PTE to a fresh leaf table. A
       request accepted after the CR, which may join the replayed walk,
       must get the new leaf, also when the old AtomicCompare answers
       success later. The run counts the rounds in which the request came
       before that response
   * - ``amo_sync_no_id``
     - Every table ID held by line reads whose beats after the first come
       ``+TAIL`` cycles late (1,200 by default), so that a write's
       AtomicCompare cannot get an ID. An INVAL that leaves the write's walk
       alone and a SYNC are then published, and the SYNC must complete only
       after that AtomicCompare's R and B. ``+MODE=1`` also holds AW for
       ``+AWHOLD`` cycles once the AtomicCompare can be raised, and
       ``+MODE=2`` only holds AW. The run fails when no AtomicCompare waited
       for an ID, shown by 28 line reads outstanding from its leaf beat
       until its AW valid
   * - ``amo_replay_second``
     - A walk replayed by a rewrite of its level 1 line that leaves the PTE
       unchanged while its AtomicCompare is outstanding, with an INVAL of
       the page and a SYNC published before the AtomicCompare, before the
       rewrite, after its CR or after the AtomicCompare's responses. The
       SYNC must complete after every AtomicCompare accepted before the tail
       write, no two AtomicCompares to one word may be outstanding, and a
       read after the SYNC sees the update
   * - ``amo_vs_snoop_same_line``
     - The other agent rewrites the leaf (a new page, ``A`` and ``D`` set or
       ``V`` cleared) or another PTE of its line at swept delays around the
       walk's AtomicCompare, and in every fourth round holds the
       AtomicCompare on AW until the rewrite is in memory. Reads of both
       pages afterwards must see the image as it stands. The run fails
       unless the rewrite came before the AtomicCompare in memory, around
       its AW and while it was outstanding

Replay race tests
-----------------

These runs are listed in ``dv/tests/cases/top_replay_races.txt``. They test
the replay point of a walk against races: two snoops of one walk's lines a
few cycles apart, a snoop of a line from which the walk's starting
walk-cache entry was built while the walk replays from a later point, and
more consumed lines than the record can hold. Every response is checked by
the model over the images between acceptance and response. Under a second
stage, each guest table page and each final page lies in a 4 TiB
guest-physical region of its own, so every sub-walk reads second-stage lines
that no other sub-walk reads.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``replay_snoop_pair``
     - Cases of Sv48, Sv48 over Sv48x4, hashed and hashed over Sv48x4
       walks (``+MODES`` selects them by bit, ``+CASES`` gives the cases of
       each, 24 by default). In each, the agent makes two rewrites whose
       snoops are accepted 1 to 3 cycles apart, the first a random number of
       cycles after a random read of the walk. The upper rewrite moves the
       path to fresh tables that map the page to B (the PTE of level 3 or
       2, the 2 MiB probe's entry, or the chain pointer of a bucket of the
       4 KiB probe). The lower one makes the old path below it map to C (the
       level 1 PTE, the leaf, the second-stage leaf of the leaf table page
       or of the final page, or the hit entry of the chain). Memory holds A
       until the first CR and B after it, so a walk that acts on the later
       snoop after restarting at the earlier point returns C. The case
       fails on any page but A or B, when the model does not give A before
       and B after, or when the snoops are not accepted the given number of
       cycles apart. The run prints, for each kind, how many cases had their
       snoops land while the walk was in flight, and fails when none did
   * - ``replay_pins_final``
     - An Sv48 over Sv48x4 walk that starts from the walk-cache entry of its
       leaf table, built by a walk of another page in the same leaf table.
       While the walk waits ``+SLOW`` cycles (1,500 by default) for the
       leaf line of its final sub-walk, the agent rewrites a line of that
       sub-walk without changing it, which replays the final sub-walk. Up to
       23 cycles after that CR it rewrites the first-stage level 1 PTE to a
       fresh leaf table that maps the page to B. Its CR comes before the
       final leaf line's data, so the walk's commit point follows the
       rewrite and the response must carry B. The run fails when no walk
       started from the walk cache or no rewrite came before that data
   * - ``record_pool_exhaust``
     - Rounds of 16 cold walks at once: 12 hashed walks over Sv57x4, each
       with five probed sizes down chains of eight buckets whose overflow
       buckets lie in guest pages of their own, and 4 Sv57 over Sv57x4
       walks, under a stream of snoops to lines that no walk reads
       (``+STREAM`` percent of cycles, 40 by default). Together the walks
       consume at least 568 table lines, more than twice the record's pool
       of 256. The oldest walk is accepted alone, one cycle before the
       others, and is hashed and nested in turn. Every request must get
       exactly one response, with no fault. The run prints the oldest
       walk's time and the round's, and ends on the watchdog, which is 200
       times the read latency unless ``+WDOG`` is given. In run 4
       (``+LAT=200``) the longest time without a response is 26,716 of the
       40,000 cycles, because a hashed walk that was a victim makes about
       200 dependent reads once it is the oldest
   * - ``replay_level_reads``
     - One walk at a time, held at a line with a latency of ``+SLOW``
       cycles (18,000 by default), while clients 1 to 15 make
       up to ``+FLOOD`` walks (320 by default) over fresh leaf tables 2 MiB
       apart, for at most two thirds of that time, to push its lines out of
       the line buffer and the walk cache. The
       agent then rewrites a line that the walk consumed with its own
       value, and the reads per line after the AC are counted. ``+KIND=0``
       holds an Sv48 walk at its level 0 PTE and snoops its level 1 line,
       so the root and level 2 lines must not be read again. ``+KIND=1``
       does the same over Sv48x4, where the sub-walks of the root, level 2
       and level 1 table pages must not run again either. ``+KIND=2``
       holds a hashed walk at the last bucket of a chain of four in its
       second probe and snoops the third, so neither the first two buckets
       nor the first probe's buckets may be read again. Each case also
       fails when the snooped line is not read again

Stale sender tests
------------------

These runs are listed in ``dv/tests/cases/top_stale_sender.txt``. They test
two rules about what a walk context carries over from one walk to the next:
a stale AtomicCompare acts on every walk, its sender's walk context included,
and the end of a walk counts as a restart for a snoop match made in that
cycle. In both, context 1 makes up to 16 filler walks per round (``+FILL``)
whose leaf lines answer after ``+SLOW`` extra cycles, so that they hold most
walk contexts and the walks of context 0 tend to reuse the few that are left.
Every response is checked by the model over the images between acceptance
and response.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``amo_stale_sender``
     - Rounds (``+ROUNDS``, 24 by default) over an Sv39 context with ADUE
       set and a 2 MiB leaf with ``A`` set and ``D`` clear that covers pages
       X and Y. A write of another context makes an AtomicCompare that is
       held on AW, so the write Rw to X reaches the leaf and its
       AtomicCompare waits for the write channel. An INVAL of context 0, by
       ASID or by context in turn, then restarts Rw's walk, so the
       AtomicCompare is stale while it waits. A read Rr to Y and up to two
       other reads of the leaf start walks, and AW is released up to
       ``+HOLD`` cycles later (16 by default). Once memory holds ``D``, a
       read Rn of Y's page is made, and it must see ``D`` set. Memory makes
       the update ``+AMOLAT`` cycles after AW (2 to 31 by default). The run
       prints, per round, the INVAL's shootdown, the AtomicCompare's AW and
       update and the acceptance and response of Rr and Rn, with the ``D``
       bit of Rr's response, and it counts the rounds in which Rr was
       answered with ``D`` clear after Rn's acceptance. It fails when
       no AtomicCompare was raised after the INVAL, or when no round had Rn
       accepted after the update while Rr was outstanding
   * - ``walk_end_restart``
     - Rounds (``+ROUNDS``, 48 by default) of one Sv39 read of a page in a
       leaf table of its own. The test measures, from a walk alone, the
       cycles from the request to the first beat of its leaf read, from a
       rewrite to its AC and from a tail write to the first shootdown, and
       then places a rewrite and an INVAL tail write so that the AC and the
       shootdown fall within ``+SPREAD`` cycles (4 by default) of the
       expected leaf beat. The rewrite keeps the level 1 PTE, moves the page
       to a fresh leaf table, or keeps the root PTE (``+KIND`` picks one).
       The INVAL is by ASID or by VA in turn, so the request goes back to
       dispatch and its next walk starts in the same context. Every request
       must be answered once, with a response that the model accepts. The
       run prints how many rounds had the AC, the leaf beat and the first
       shootdown within 3 cycles of each other, and fails when none did

Replay window tests
-------------------

These runs are listed in ``dv/tests/cases/top_kills.txt``. Each one places a
walk at the exact state that a replay rule is about and then checks the
rule at the ports. A walk that waits for a read beat keeps one pending
restart, and the earliest point wins, so two snoops of its lines both land
in that one restart. A walk that waits in the line buffer's retry state
applies a restart at once. To reach the second case, the replay pair and pin
tests hold the walk's level 1 line ``+SLOW`` extra cycles while 15 walks of
a fresh Sv39 context fill the line buffer. Each of those reads three lines
whose beats after the first come ``+TAIL`` cycles late, so every line of the
buffer is filling when the held walk asks for its next line. The
AtomicCompare tests judge a join by the reads at the AXI port. A request of
the held walk's page that is accepted after the AtomicCompare's issue must
walk alone, so it is answered only after a read of the AtomicCompare's line
issued after the issue, while the held walk goes on without that read. The
new walk would otherwise start at the pointer that the held walk left in the
walk cache and skip the line. To avoid this, the tests empty the walk cache
of the context's ASID first with an INVAL of a twin context (the same ASID
and tables under another context ID). The twin has no walk in flight, and
the block may still replay a walk that uses an entry of the INVAL's ASID, so
the same INVAL is also sent before each round to keep the held walk off the
walk cache.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``kill_pair_retry``
     - An Sv48 walk whose level 1 line is held while the line buffer fills,
       so that its leaf request finds no line. From ``+OFF_LO`` to
       ``+OFF_HI`` cycles after the level 1 beat (0 to 8 by default), the
       agent moves the level 2 PTE to a fresh path to B and, 1 to 3 cycles
       later, points the old level 1 PTE at a leaf table for C. Memory never
       holds C, so a walk that restarts at level 2 and then applies the stale
       match of level 1 fails. The run fails when no case found the leaf
       read not yet issued at the pair
   * - ``kill_amo_pointer``
     - Rounds (``+ROUNDS``, 8 by default) over an Sv39 context with ADUE set
       whose level 1 line holds a 2 MiB leaf with ``A`` set and ``D`` clear
       next to a pointer. A read through the pointer waits ``+SLOW`` cycles
       (600 by default) at its level 0 line, and a write to the 2 MiB page
       then updates the leaf. A second read of the held page is presented
       with the write, and a third once the write is answered and the walk
       cache is empty. Every response must match the model. The held read
       may or may not read the level 1 line again, and so may the second
       read, which is accepted before the AtomicCompare's issue. The third
       read must be accepted after the issue and before the held read's
       response, and it must be answered after a read of the level 1 line
       issued after the issue
   * - ``kill_amo_stale_sender``
     - The same read, started in the walk context of a write whose
       AtomicCompare is stale. Walk contexts are taken lowest free first, so
       a blocker whose AtomicCompare holds the write channel takes context 0,
       the write takes context 1 and 14 slow fillers take the rest. An INVAL
       of the write's context frees context 1 alone, and the read, from a
       context with its own ASID over the same tables, is presented before
       the INVAL or 0 to ``+KS_DELAY_HI`` cycles after its first shootdown.
       The blocker is released once the read waits at its level 0 line,
       with a second read of the page presented just before the release, and
       the B responses of AtomicCompares are held ``+AMOB_HOLD`` cycles
       (3,000 by default), so that no walk reads the line before the held
       read's response. A third read of the page is presented once the stale
       AtomicCompare is issued and the walk cache is empty. It waits for a
       free walk context, and it must be answered after a read of the level
       1 line issued after the issue, while the held read and the second
       read may be answered without one. Every response must match the
       model. The run fails when no read waited at its level 0 line at the
       issue
   * - ``kill_pins_retry``
     - An Sv48 over Sv48x4 walk that starts from the walk-cache entry of its
       leaf table and waits at the level 1 line of its final sub-walk while
       the line buffer fills. From ``+OFF_LO`` to ``+OFF_HI`` cycles after
       the level 1 beat (0 to 6 by default), the agent rewrites a line of
       that sub-walk without changing it (level ``+KN_LEVEL``, 3 by
       default, or 1 to 3 in turn with 0), which replays the walk from its
       final sub-walk at once, and 1 to 3 cycles later it moves the level 1
       PTE to a fresh leaf table that maps B. When the final leaf line is
       read after that rewrite's snoop, the response must carry B

Joined requests and a refused update
------------------------------------

``join_fault`` (``dv/tests/cases/top_joinfault.txt``) sends a read, a write
and an execute of one page together, so that they join one walk whose
first-stage ``D`` update is refused by the second-stage leaf of the table
page (``W`` clear with ``S2ADUE`` set, or ``D`` clear with ``S2ADUE``
clear), for a radix walk over Sv39x4 and a hashed walk over Sv48x4, each with
the first-stage ``A`` set and clear. With ``A`` set only the write gets the
guest-page fault and the read and execute get their translations. With
``A`` clear all three get the fault, as each would alone. The test checks
every response against the model, the fault records, and that neither leaf
changed (DR-33).

Register port test
------------------

``apb_regs`` (``dv/tests/cases/top_apb.txt``) checks the register fields
that have a stated range. It reads the reset values, writes each ring's
``LOG2`` below, inside and above its range and expects the nearest limit and
cleared ring indexes, writes ``PRQ_LOG2`` and ``PRQ_BASE_LO`` while the
page-request ring is enabled and expects them ignored, writes ``PRQ_LIMIT``
up to 127 and expects at most 64, and writes every ``LIMIT`` and ``WEIGHT``
of the 16 ``CLIENT_CFG`` registers. ``CTX_NUM`` is written with values from
0 to ``0x1_FFFF`` and must read back at most 65536. At bounds of 0, 1, a
random value, 65535 and 65536 (the last written as ``0x1_0000`` and as
``0x1_8000``), bare contexts on both sides of the bound and at IDs 0, 1,
65534 and 65535 must translate below it and get a context fault at and
above it. The test then reads every offset with bits 1:0 set from ``0x000``
to ``0x0FF`` and at the top of the map, and the unmapped aligned offsets,
and expects 0 with ``apb_pslverr``. It writes 20 unaligned offsets, among
them ``0xF`` to ``0x065``, with all strobes or random ones, and expects
``apb_pslverr`` and an unchanged register at the aligned offset. The
register port checker treats an offset with bits 1:0 set as unmapped.
``+PART=ranges``, ``ctx_num`` or ``unaligned`` runs one of the three parts.

Joined requests and a failed AtomicCompare
------------------------------------------

``join_amo_error`` (``dv/tests/cases/top_amoerr.txt``) sends a read, a write
and an execute of one page together in the same way, and the memory answers
every AtomicCompare to one chosen line with SLVERR on R, on B or on both
(``amo_error_resp`` of the memory model), without performing it. Each round
leaves one update to make:

* Sv39 and a single-stage hashed table, leaf with ``A`` set and ``D`` clear,
* Sv39 over Sv39x4 and Sv48 over Sv48x4, the first-stage ``D`` update that
  follows the second-stage ``D`` update of the table page, with the error
  on the first-stage update or on the update of the table page,
* the same stages, the second-stage leaf of the final page with ``A`` set
  and ``D`` clear,
* most of these again with ``A`` clear.

With ``A`` set only the write needs the update, so only the write gets the
access fault and the read and execute get their translations. With ``A``
clear all three need it and all three get the access fault.

Further rounds have the leaf refuse one of the three (an execute with ``X``
clear or a write with ``W`` clear), while the update that the others need
fails. The refused request needs no update and must get the page or
guest-page fault that it gets alone. The leaf is:

* the final page's second-stage leaf, with ``A`` clear, in Sv39 over Sv39x4,
  Sv48 over Sv48x4 and a hashed table over each,
* the first-stage leaf of Sv39, of a single-stage hashed table and of both
  nested modes, with the error on the first-stage update or on the
  second-stage ``D`` update of the table page,
* the hit entry of a hashed table over Sv39x4 and over Sv48x4, with ``A``
  clear, or with ``A`` set and ``D`` clear.

The hashed tables over a second stage are also run with no refused request,
and the nested modes with a first-stage update that is made at once because
the table page's second-stage ``D`` is already set. The access
types are rotated over the clients, so that each type starts the walk in
some round. The expected results come from the model, which excuses an
access fault only for a request whose own walk makes the failed update. The
test checks every response, every fault record in full (``ADDR`` and
``LEVEL`` of the PTE that the update was for, ``S2`` and ``GPA`` for a
second-stage PTE), that an AtomicCompare received the error, and that the
word it named is unchanged. ``+GROUP=1`` to ``4`` runs only the Sv39, the
hashed, the Sv39 over Sv39x4 or the Sv48 over Sv48x4 rounds, ``5`` to
``7`` only the rounds with a request refused by the final page's
second-stage leaf, by the first-stage leaf or by a hashed entry over a
second stage, ``8`` only the first-stage updates made at once, and
``+STRICT_RECORDS=0`` checks only the request fields of the records.

Page-request queue tests
------------------------

These runs are listed in ``dv/tests/cases/top_prq.txt``. Each builds five
contexts: three radix contexts with ``STALL`` set (one of them over Sv39x4),
a hashed context with ``STALL`` set and a radix context without it. Their
pages are unmapped, read-only, mapped with ``A`` clear and update off,
mapped with a reserved bit set, or mapped. The testbench checks each
page-request record as the block writes it, field by field against the
model's fault, with ``PR`` set and a tag whose entry no other stalled
request holds. Every record of an entry must carry the generation after
that of the entry's previous record. A ring disable drops queued records
unseen, so each disable since the entry's previous record allows the
generation to move by one more. It plays the software
as well: it reads the ring from ``PRQ_HEAD`` to ``PRQ_TAIL``, maps pages
through the snoop agent, and releases requests with commands. A release
takes effect when ``CMDQ_HEAD`` moves past its command, so after each tail
write the testbench reads ``CMDQ_HEAD`` back to back until the head has
passed every command. An answer to a released request, or a new record of
a retried one, that comes before the first read showing its command passed
is an error. The window of a retried walk starts at the last read that had
not passed its RESUME. The model decides which faults are recoverable.
Where the ring's room, the
record-write queue or the stall limit makes the outcome depend on timing,
the testbench accepts either a stall or an answer with its fault record and
``PRQ_STATUS.OVF``. ``PRQ_STATUS.OVF`` must be set exactly when a recoverable
fault of a ``STALL`` context was answered while the ring was enabled and
stalling was not suppressed. An answer that a ``STALL_TERM``, a ring disable
or a record write error racing a command may also explain is settled once
``PRQ_STATUS.BUSY`` is clear: a page-request record seen for it shows a
stall, an answer after a ``STALL_TERM`` with no record is a refusal, and only
an answer around a ring disable or a record write error leaves the flag
free. Every response and every fault record is checked as in
the other tests.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``prq_retry``
     - Reads of unmapped pages, pointers with ``V`` clear, writes to
       read-only pages, reads of pages with ``A`` clear and update off, and
       hashed misses stall in single-stage and nested contexts, while
       ``STATUS.BUSY`` stays set and ``irq_prq`` follows the ring. Faults
       that never stall are answered meanwhile. The testbench maps each
       page and sends RESUME with RETRY, and every request gets its
       translation
   * - ``prq_abort``
     - RESUME with ABORT answers with the stored fault and its fault
       record, in radix, nested and hashed contexts, and the entry does not
       stall again although the fault is still recoverable (DR-37). A
       reserved bit, a non-canonical VA and a fault of a context without
       ``STALL`` are answered at once
   * - ``prq_term``
     - STALL_TERM answers every stalled entry of its context with its
       stored fault and leaves those of other contexts stalled, a
       STALL_TERM of a context with no stalled entry changes nothing, and
       no answered entry stalls again (DR-37)
   * - ``prq_stale_tag``
     - A request retried without a fix stalls again with the next
       generation. RESUMEs with its old generation, with the generation
       after the current one and with the index of an entry that is not
       stalled are ignored without a command error, and the right tag then
       releases it. Two commands for one entry in ring order (ABORT then
       RETRY, STALL_TERM then RETRY, RETRY then ABORT) take the first, and
       a STALL_TERM of a context with nothing stalled changes nothing
   * - ``prq_ring_full``
     - ``PRQ_LOG2`` stores the nearest limit and ignores a write while the
       ring is enabled. Eight faults into rings of 2 and 4 slots that
       software does not read: exactly one slot fewer than the ring holds
       stall, and the others are answered with their fault records and set
       ``PRQ_STATUS.OVF``, while a fault of a context without ``STALL``
       leaves it clear (DR-42)
   * - ``prq_queue_full``
     - A STALL_TERM of 20 stalled entries behind a long write latency, and
       then 24 faults of a context without ``STALL`` with a write latency of
       1,500 cycles, fill the record-write queue with fault records, and
       recoverable faults that come meanwhile are answered with
       ``PRQ_STATUS.OVF`` instead of stalling without a record (DR-39)
   * - ``prq_limit``
     - ``PRQ_LIMIT`` of 3, 1 and 5, lowered to 2 with more entries stalled
       (nothing is released), then 0, 32 and 64, and a write of 100 that
       reads back 64. Faults over the limit are answered and set
       ``PRQ_STATUS.OVF``, and 40 requests stall under the largest limit
       (DR-42)
   * - ``prq_rec_error``
     - Page-request record writes into a line that answers SLVERR: each
       request still stalled walks again with stalling suppressed and is
       answered, and ``PRQ_STATUS.ERR`` and ``irq_error`` are set. With a
       ring base whose writes always fail, every request is answered and
       ``PRQ_TAIL`` stays at 0 (DR-37)
   * - ``prq_rec_error_inval``
     - A request stalls on an unmapped page, the testbench maps it and
       issues INVAL and SYNC, and the record write then fails. The request
       must get the translation over the new tables (DR-38)
   * - ``prq_ring_disable``
     - ``PRQ_CTRL.EN`` cleared with entries stalled and, behind a write
       latency of 600 cycles, records queued: every request walks again and
       is answered, writes of the base and ``PRQ_LOG2`` are ignored while
       the ring is enabled or busy, and a moved ring then takes new records
       (DR-40)
   * - ``prq_join_mixed``
     - A read, a write and an execute of one page join a walk whose leaf
       refuses only the write: the read gets its translation and only the
       write stalls, with the execute stalling too where the page is not
       executable. A pointer with ``V`` clear stalls all three joined
       requests, each in its own entry
   * - ``prq_refault``
     - RESUME with RETRY without a fix, three times: each request stalls
       again with the next generation and a new record
   * - ``prq_sync``
     - INVAL (scope all or context) and SYNC with five entries stalled: the
       SYNC completes within 64 cycles of the last ack, the entries stay
       stalled, and RETRY and ABORT then release them. A SYNC behind RESUMEs
       completes while the retried requests stall again, and ABORT and
       RETRY after an INVAL ALL
   * - ``prq_no_credit``
     - A client that returns no response credits: its faults still stall,
       other clients' translations and stalls go on, and its answers wait
       until it returns credits
   * - ``prq_ctrl_en``
     - ``CTRL.EN`` cleared with entries stalled: nothing is released, RETRY
       then gives a disabled fault, and ABORT and STALL_TERM the stored
       fault
   * - ``prq_reset``
     - Reset with entries stalled and records queued: no response is sent,
       the page-request registers return to their reset values, a
       ``PRQ_LIMIT`` write and a request in the first cycle complete, and
       stalls work after the block is programmed again
   * - ``prq_random``
     - Random traffic over contexts with and without ``STALL``, with random
       RETRY, ABORT and STALL_TERM commands, page fixes and unmaps, ring
       sizes and limits, record write errors and ring disables, each
       response and record checked by the model, the generation of every
       record of every entry, the release of every request against the
       head, and ``PRQ_STATUS.OVF`` after each round against the refusals.
       The fault record of every
       ABORT and STALL_TERM answer, here and in the tests above, is checked
       against the stored fault word for word
   * - ``prq_probe_drop_room``
     - With the write channel held, ten stalls, then ``PRQ_CTRL.EN`` cleared
       and set again: the ten requests walk again and are answered, and
       their ten fault records and one new stall must find room, because
       only the two issued writes still hold places in the record-write
       queue. The runs are listed in ``dv/tests/cases/top_prq_probe.txt``
       and marked ``expect-fail``, because the design keeps the places of
       the dropped records until the earlier writes are answered (a known
       issue of the README)
   * - ``fq_drop_room``
     - The same for the fault ring. Four fault records are issued with a
       write latency of 3,000 cycles, ten more are queued behind them with
       the write address channel held, and clearing ``FQ_CTRL.EN`` (even
       rounds) or a write of ``FQ_LOG2`` (odd rounds) drops them. A burst of
       faults with non-canonical VAs, answered from about 14 cycles after
       the drop, then needs every place that the issued writes do not hold,
       before any of their responses. ``FQ_STATUS.OVF`` must stay clear, and
       every fault of the burst must have its record written, checked by
       the model, in a slot that ``FQ_TAIL`` has passed once the writes are
       answered. At most one dropped record may still be written, because
       the specification does not say whether a write taken for a held
       address channel but not yet presented is issued, so the burst leaves
       one place for it. After an ``FQ_LOG2`` write, ``FQ_TAIL`` must count
       exactly the burst's records. ``+GAP`` sets the cycles from the drop to
       the burst, ``+FAST=0`` sends faults that walk the tables instead, and
       ``+WLAT`` sets the write latency. The runs are listed in
       ``dv/tests/cases/top_fq_drop.txt`` and marked ``expect-fail`` for the
       same known issue

Table-read loop tests
---------------------

These runs are listed in ``dv/tests/cases/top_beat.txt``. They aim at the
cycle in which a table line's first beat arrives and the walk that waits for
it issues its next table read, and at the cycles around the line's last beat.
Every case builds its tables in a fresh context, so that the lines it needs
are not in the line buffer unless the case reads them first. Every response
is checked against the model over the image between acceptance and response,
and the cases that sweep a timing window print how many rounds met each
offset and fail when the cycles around the last beat were never met.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``beat_pte_halves``
     - Sv39, Sv48 and Sv57 walks, single stage and over a second-stage mode
       chosen by the seed, in which the PTE at each level in turn is in the
       lower or the upper half of its 16-byte beat. Each case is run with
       the next table's line cold and with it warmed by a sibling walk that
       reaches the same table through a pointer in another line, so that
       the walk's own line still arrives from memory. Leaves are 4 KiB,
       2 MiB or 1 GiB, and 64 KiB in single-stage cases
   * - ``beat_busy_issue``
     - Cold walks of six contexts (three single-stage modes and three
       nested) from every client with short queues, with reordered and
       interleaved returns and gaps between beats. The run counts the table
       first beats that arrive in the cycle of another read's AR and after
       another line's last beat, and fails when either count is zero or
       when fewer than 8 reads were ever open together
   * - ``beat_attach_last``
     - A walk A reads a leaf line (radix, with the leaf-table pointer in the
       walk cache) or a hashed bucket (both pages in one bucket), and a
       second request B for another PTE of the same line is accepted at
       delays swept one cycle apart from 14 cycles before to 6 cycles after
       the line's last beat, measured on a first round. The run prints the
       offset of B's acceptance from the last beat in each round and fails
       when no round accepted B from 3 cycles before to 1 cycle after it
   * - ``beat_poison_last``
     - The same rounds, with an invalidating rewrite of A's or B's PTE
       raised at each beat of the line's first read and up to 4 cycles
       after it, and B sent in two rounds of three. After the round both
       pages are requested again and must return the new image. The run
       fails when no AC handshake came 1 cycle before, in or 1 cycle after
       the last beat, or when no poisoned fill was read again
   * - ``beat_s2_superpage``
     - Nested walks whose guest tables lie in one second-stage leaf of
       64 KiB (Svnapot), 2 MiB, 1 GiB or, over Sv48x4 and Sv57x4, 512 GiB,
       at random 4 KiB offsets inside it, the root table among them in
       half the cases. At each level the same slot in other pages of the
       leaf holds a decoy leaf to another translated page: page 0, page 8,
       the last page, and the pages whose offset differs from the table's
       in one bit or in the bits above or below 2 MiB. Sibling walks bring
       some decoy lines and, in half the cases, the walk's own line into the
       line buffer first. A walk that forms the next line with wrong offset
       bits then returns the decoy's page

Cycle-0 tests of the R beat
---------------------------

These runs are listed in ``dv/tests/cases/top_cycle0.txt``. They aim at the
cycle in which an R beat is at the port (cycle 0) and the cycle after it,
where the control of the beat (the walks that take it, a poison, the end of
the line, the check stage's grant and the record slot) is decided. Each test
reaches its window from the ports by sweeping the cycle of one event against
one beat of a filling table line, one cycle at a time, over a range of about
6 cycles either side.

The memory holds the read of a chosen line at its AR (``hold_line`` in
``tb_axi_mem``) until the test gives each of its beats the cycle of its
handshake (``release_line``, with an optional SLVERR beat), and a timed beat
goes ahead of every other read in its cycle. ``aw_hold`` refuses AW until the
test lets an AtomicCompare go. With nothing held the memory behaves as in
every other test. The snoop agent raises an AC so that its handshake falls
in a chosen cycle, and an INVAL is timed by holding the fetch of its ring
line. A request's line-buffer probe is placed 2 cycles ahead of the AR that a
walk of the same shape makes, measured on a calibration walk, so the sweep
is centred on it. The walks are Sv48 walks in a fresh context whose root
pointer is in the walk cache, so each reads its level-2 line first, and the
memory samples every read at its AR (``+SAMPLE=100``), so a poisoned line
still delivers its old data.

Each response is checked against the model over the image between
acceptance and response, every accepted request must be answered exactly
once, and INVAL rounds check each SYNC against the clients' acks and held
results as the command tests do. In the tests that rewrite a table, the
lower lines of the walks stay held until requests for the same pages,
accepted after the CR (or after the shootdown), have joined the walks in
flight, so a walk that goes on from the old data gives them a translation
that the model no longer gives. After each round every page is requested
again, which catches a stale line or walk-cache entry. Each test prints how
many rounds met each offset and fails when an offset of its window (given in
the table) was never met. ``+REPS``, ``+LO``, ``+HI`` and ``+BEAT`` change
the repetitions, the swept range and the burst beat (0 to 3, 3 being the
last). ``+UNSNOOPED=1`` makes each rewrite in memory without a snoop, which
shows what the checks see of a block that keeps the old line: the joined
requests and the requests after the round then fail.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case, window and what it catches
   * - ``c0_attach``
     - A walk attaching to the filling line in cycle 0 and in cycle 1 of a
       beat. A reads a level-2 line, and B's PTE is in burst beat ``+BEAT``
       (random by default, the last beat in run 3). B's probe is swept from
       6 cycles before to 6 after that beat, and offsets -1 to 1 must be
       met. A walk that attaches in cycle 0 and is left out of the beat's
       takers waits for a beat that has passed (a hang), and one that takes
       the wrong beat or half returns another page
   * - ``c0_two_takers``
     - Two walks waiting on one later beat (both halves), and a third
       request, a join of one of them or a taker of A's beat, swept around
       it. A beat that serves only the granted walk leaves the other waiting,
       and a PTE half selected for the wrong taker returns the other page
   * - ``c0_parked_beat``
     - A parked PTE and a beat in one cycle: two walks take the first beat
       of one line, so one PTE is parked behind the granted walk, and the
       first beat of another context's line comes 3 cycles before to 4
       after (1 and 2 must be met). A parked PTE that is dropped or
       overwritten by the new beat's PTE hangs its walk or returns the
       other walk's page
   * - ``c0_snoop_poison``
     - A snoop that poisons the line in cycle 0. The AC of a rewrite of one
       taker's level-2 PTE is swept from 6 cycles before to 6 after the
       beat that carries it, with one or two takers of that beat
       (``+TAKERS``). Runs 1 and 2 have two takers, and run 2 puts them on
       the last beat. A walk checked on the old data reads the old level-1
       line and answers its joined request with the old page, a parked PTE
       that survives the poison does the same, and a last beat that ends
       the poisoned line without a read made again hangs the walks. The run
       also fails when no poisoned line was read again
   * - ``c0_amo_poison``
     - An AtomicCompare that poisons the line in cycle 0. X's leaf has
       ``A`` clear under hardware update and is in the first beat of a leaf
       line whose later beats are held, Y (and in half the rounds Z) waits
       on burst beat ``+BEAT``. The AtomicCompare's AW is let go, and Y's
       beat comes from about 6 cycles before to 6 after the cycle that
       follows the AW handshake. A write of X after the round must find ``A`` set in the
       block's copy, so an AtomicCompare that fails its compare shows a line
       left valid with the old PTE, and a poisoned last beat without a read
       made again hangs Y
   * - ``c0_error_beat``
     - An error beat. The read of the level-2 line carries SLVERR on one
       burst beat and junk data from it on, B waits on that beat and D's
       probe is swept from 4 cycles before to 4 after it. A walk that takes
       the error beat or a later beat returns a page that the model does
       not give, and a failed line left without a read made again hangs its
       walks
   * - ``c0_interleave``
     - Interleaved beats of two IDs in consecutive cycles. The beats of two
       level-2 lines come every other cycle, the second line's 3 cycles
       before to 3 after the first's (offsets -1 and 1 must be met). Runs 1
       and 2 then rewrite one walk's level-2 PTE, and the walk must replay
       from its record slot, so a slot chosen for both beats' steps answers
       the joined request with the old page. Runs 3 and 4 (``+SHARE=1``)
       point both walks at one level-1 table with their PTEs in one line,
       which they probe a cycle apart, and fail when that line is read
       twice
   * - ``c0_restart``
     - A restart of the granted walk in cycle 0. Runs 1 and 2 rewrite the
       root PTE of the walks' region through a snoop, which replays every
       walk that used it, with the AC swept from 6 cycles before to 6 after
       the granted walk's beat. Runs 3 and 4 (``+KIND=1``) point the
       context at a new root, then send INVAL of the context and SYNC, with
       the INVAL's ring line timed so that its shootdown comes 6 cycles
       before to 6 after the beat. A restart that the cycle-1 writes
       overwrite lets the walk read its old level-1 line and answer the
       joined request with the old page
   * - ``c0_preempt``
     - A preempted pre-picked request. F's walk cache hits at level 2, so
       its first line-buffer request is picked by the request arbiter, and
       its probe is swept from 5 cycles before to 5 after the cycle in which
       A's check stage sends its early request. Both go to one absent
       level-1 line. A pick lost to the preemption hangs F, and a line
       allocated twice is read twice, which fails the run
   * - ``c0_bucket_last``
     - A bucket waiter on the last beat. A hashed walk reads a bucket line,
       and the bucket request of a second page of the same bucket is swept
       from 6 cycles before to 6 after the line's last beat. A bucket
       waiter that attaches there and is never queued for its delivery
       hangs
   * - ``c0_port_path``
     - ``beat_busy_issue`` with interleaved returns, so that beats of many
       IDs come back to back and the ID of a finished read is issued again
       at once. It covers the copies of the ID table and of the line
       waiters that the cycle-0 decision reads, and fails on a beat routed
       by a stale copy

Stress test
-----------

The runs of ``stress`` are listed in ``dv/tests/cases/top_stress.txt``. One
seed builds nine contexts: Sv39, Sv48 and Sv57 alone, each of them over a
second stage of Sv39x4, Sv48x4 or Sv57x4, a bare first stage over a second
stage, and hashed tables with and without a second stage. The second-stage
modes, the ADUE bit of each stage, ``UMODE``, the hashed probe order and the
bucket counts (2 to 8 buckets, so that chains form) are drawn from the seed.
The pages mix every size of the mode, Svnapot, ``A`` and ``D`` clear, and
permissions that fail some of the access types. The clients draw requests
over these pages, with a few unmapped and non-canonical VAs, and a tenth of
the requests are copied to up to three other clients with other access types,
so that they join one walk.

While the traffic runs, four things happen at random times:

* The second agent rewrites words through the snoop port, as the system
  rules of the specification require: leaves and pointers of both stages,
  the second-stage leaves of guest table pages and bucket pages, hashed
  entries, their tags and the valid bit of a chain, and the ADUE and
  ``UMODE`` fields of the context entries. Some changes last (``A`` or ``D``
  cleared, a pointer switched to a copy of its table whose leaves map other
  pages), and the others break a word (``V`` cleared, another PPN or
  permission) until a later pick puts it back. No line is rewritten twice
  within ``+LINEGAP`` cycles, so that every walk makes progress.
* INVALs of every scope, on the contexts' own ASIDs and VMIDs and on VAs of
  their pages, and SYNCs of every kind are written to the ring and made
  visible by tail writes, sometimes without waiting for the earlier ones.
* Clients hold their response credits for up to ``+HOLD`` cycles.
* The clients' credit buffers (1 to 15 slots), request limits, weights,
  drain rates and shootdown ack delays, the memory latency, reordering,
  interleaving, backpressure and sampling at AR, the AtomicCompare latency,
  CR backpressure, observe snoops and snoops to unused lines are drawn per
  seed.

A second group of knobs is drawn from a random stream of its own, so that
``+NEW=0`` turns them all off and a seed listed before them builds and runs
as it did. Each is on for a part of the seeds:

* The memory answers 1% to 3% of the table-line reads and context fetches
  with an error from a random beat on, and 5% to 24% of the AtomicCompares
  with an error on R, on B or on both, without making the swap. Each error
  is SLVERR or DECERR (``+DECERR`` gives the DECERR share), and with
  ``+ERRJUNK=1`` the beats from the error beat on carry junk data, which no
  walk may use. Command fetches get no error.
* The agent also rewrites context entries: ``V`` cleared, a reserved
  ``S1MODE``, bit 127 set, the first-stage root switched to a copy (whose
  leaves map other pages for a context of one stage) and the second-stage
  root switched to a copy, and for hashed contexts an ``HBOUND`` of 0 to 2
  and an ``HNPROBE`` of 1, 6 or 7. Most such rewrites are followed by an
  INVAL by context of that context in the next group of commands.
* The low byte of a hashed chain pointer is sent to another bucket for a
  while, so that chains loop, run over their bound or leave the bucket
  pages.
* The fault ring (8 to 256 records) is enabled. The command thread reads
  the records as it goes, and every record is checked against the model,
  with ``FQ_STATUS.OVF`` required for each record dropped.
* 1% to 3% of the requests go to context IDs whose entries have ``V``
  clear, or to IDs beyond ``CTX_NUM``.

An access fault is accepted when the walk over the image at some instant of
the window reads a line whose read returned an error at or after that
instant, as in the command tests. An AtomicCompare error excuses an access
fault only for a request whose walk at that instant needs an update of that
word, so a read joined to a write must still get its translation when the
write's ``D`` update fails. ``+AERRLINE=1`` goes back to the looser rule by
line, which accepts the access fault for every walk that read the word.

Every response is checked by the model over the images between acceptance
and response, and from the tail write of every INVAL in its scope whose
shootdown the client took or whose SYNC completed before the response. At
each SYNC the testbench checks the acks, the AtomicCompares issued before
its INVALs and the clients' held results, as in the command tests. The run
stops the rewrites once the last request is accepted, ends with a SYNC and
then waits for every response. It prints what reads of the pages give before
any rewrite, and counts of responses by cause and size, rewrites by class,
INVALs by scope and SYNCs. ``+TRACE=1`` prints every rewrite, snoop write and
shootdown with its cycle, and ``+PROBE_CTX`` with ``+PROBE_VA`` (hex) prints
the words on the walk of one page and every request and response for it.

Seed 8 showed DR-33, a read joined to a write whose first-stage ``D``
update is refused by the second stage, and passes since its fix. With
``+GTW=1`` the guest table and bucket pages keep ``W`` and ``D``, so that no
first-stage update is refused.

The runs listed before the second group of knobs carry ``+NEW=0``. Two runs
showed faults of the design that are now fixed. In ``stress 65`` a read or
execute joined to a write got the access fault of the write's ``D`` update,
whose AtomicCompare ended with an AXI error (DR-34). In ``stress 21`` the
fault record of a guest-page fault for a VA with bits 63:59 set, under a
bare first stage, showed the GPA with those bits cleared (DR-36). Some runs
with the fault ring still add ``+WIDEVA=0``, and some runs with AtomicCompare
errors ``+AERRLINE=1``, as they were drawn before these fixes.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Plusarg
     - Default
     - Meaning
   * - ``+N``
     - 1500
     - Requests, before the copies
   * - ``+PAGES``
     - 10
     - Pages per context
   * - ``+DUP``
     - 10
     - Percentage of requests copied to other clients
   * - ``+RWGAP``
     - 40
     - Most cycles between two rewrites
   * - ``+LINEGAP``
     - 400
     - Fewest cycles between two rewrites of one line
   * - ``+CMDGAP``
     - 600
     - Most cycles between two groups of commands
   * - ``+SYNCPCT``
     - 70
     - Percentage of groups that end with a SYNC
   * - ``+HOLD``
     - 1500
     - Most cycles for which a client holds its response credits
   * - ``+SDMAX``
     - 200
     - Most cycles before a shootdown ack, four times more for a quarter of
       the clients
   * - ``+LAT``, ``+BP``, ``+RGAP``, ``+SAMPLE``, ``+AMOLAT``, ``+AMOB``
     - drawn
     - Memory latency, backpressure, read gaps, sampling at AR and
       AtomicCompare latencies
   * - ``+CRRDY``, ``+CRSTALL``, ``+OBSERVE``, ``+STREAM``, ``+ALWAYS``
     - drawn
     - CR backpressure, observe snoops, snoops to unused lines, and a snoop
       for every rewrite
   * - ``+NEW``
     - 1
     - 0 turns off every knob below
   * - ``+RERR``, ``+AERR``
     - drawn
     - Percentage of reads and of AtomicCompares that get an AXI error
   * - ``+DECERR``, ``+ERRJUNK``
     - drawn
     - DECERR share of the errors, junk data from the error beat on
   * - ``+AERRLINE``
     - 0
     - 1 excuses an AtomicCompare error for every walk that reads its line
   * - ``+CTXRW``, ``+CTXINVAL``
     - drawn
     - Context-entry rewrites, and the percentage of them followed by an
       INVAL by context
   * - ``+CHAINRW``
     - drawn
     - Chain pointers sent to other buckets
   * - ``+FQ``, ``+FQLOG2``
     - drawn
     - Fault ring with record checks, and its size
   * - ``+BADCTX``
     - drawn
     - Percentage of requests to context IDs with ``V`` clear or beyond
       ``CTX_NUM``
   * - ``+WIDEVA``
     - 1
     - 0 keeps VA bits 63:59 clear for the context with a bare first stage
   * - ``+MEMTRACE``
     - 0
     - 1 prints every injected error

Cross-check on QEMU
===================

``make xcheck`` checks the reference model's single-stage Sv39 and Sv48
walks against QEMU, which stands in for Spike (see the README). The files
are in ``dv/xcheck``.

#. ``gen_tables.c``, built with the host compiler and linked with the
   reference model, writes one image with a fixed seed. For each mode it
   places a root table and random next-level tables in a 4 MiB window at
   ``0x8040_0000``, and maps 240 pages of 4 KiB, 12 of 64 KiB (Svnapot), 40
   of 2 MiB and 12 of 1 GiB, with A and D set and random R, W, X and G
   bits. About one leaf in 16 is execute-only and one in 16 has U set, so
   that a supervisor read of it faults. The generator picks 432 VAs inside
   the pages and 32 that must fault (unmapped neighbours, random VAs and
   non-canonical VAs), and makes a third of them writes. The model walks each
   VA with its access type, and its answer is the list's expected PA or
   page fault. The VA is stored at that PA as the marker (inverted for a
   write), and every marker has a 4 KiB frame of its own outside the program
   and the tables. The generator fails when the model's answer differs from
   the page that was built.
#. ``start.S``, ``xcheck.c`` and ``xcheck.ld`` make a bare-metal program
   for ``rv64imac`` at ``0x8000_0000``. It opens PMP, keeps every trap in
   M-mode, and sets ``satp`` to the root of the mode named by a word that
   QEMU's loader writes at ``0x8010_0000``. With ``MPRV`` set and ``MPP`` at
   S, it loads each VA and compares the word with the marker. For a write it
   then stores the VA and reads the PA back without translation. An access
   that the model faults must take a load or store page fault. The program
   prints a line per mismatch and a PASS or FAIL count on the UART, and
   stops QEMU through the test device with the exit status.
#. ``run.sh`` builds both, runs QEMU once per mode with a time-out, and
   fails on a time-out, a missing tool, a nonzero exit status or a missing
   PASS line.

The image is an ELF file with one segment per run of written pages
(``image.elf``) and a text file for the testbench (``image.txt``), both in
``build/xcheck``. The top-level run ``xcheck`` loads the text file, programs
context 0 as Sv39 and context 1 as Sv48 over the image's roots (``UMODE``
clear), sends each listed VA with its access type, and checks each response
against the list and the model. A missing or truncated image fails the run.

Coverage
========

``make coverage`` builds every unit test and the top-level testbench in
Verilator with line coverage and cover points (``--coverage-line
--coverage-user``), runs every unit test and every run of the lists
``dv/tests/cases/top_*.txt``, and merges the data with
``verilator_coverage``. Runs marked ``expect-fail`` count, because a failed
run still writes its data. Only ``rtl/`` is counted (the testbench and the
checkers are left out by ``dv/coverage/alb_coverage.vlt``). Points are
counted by their place in the source, so the instances of a module and the
copies of a generate loop share them, and a point is hit when any of them
hits it.

The figures are measured as follows:

* Line coverage counts the source lines of ``rtl/`` that the lcov file of
  ``verilator_coverage --write-info`` lists, and a line is hit when its count
  is not zero.
* Branch coverage counts the arms of every decision: both arms of each
  ``if`` (the implied ``else`` included) and of each ``?:``, every item of a
  ``case``, and the taken arm of each ``if`` that is followed by ``else
  if``. These are Verilator's points of type ``branch`` and its line points
  named ``if``, ``else``, ``elsif`` and ``case``. A ``case`` without
  ``default`` has no arm for "no item matched".

Both totals must reach 90%, and every cover point must be hit at least once.
The report prints each file, the totals and each cover point with its hit
count, and marks each figure ``PASS`` or ``MISS``. A miss fails the target
unless it is listed with its reason in ``dv/coverage/known_misses.txt``, and
a listed miss that is met is reported so that the line can be removed. Lines
that no input can reach are listed with their reasons in
``dv/coverage/exclusions.txt``, and an entry whose line no longer reads as
listed fails the target. The merged data and the annotated sources are left
in ``build/cov``. To list every line and branch arm that no run hit, you run
the report again with ``--misses``::

    python3 dv/scripts/coverage_report.py --data build/cov/coverage --out build/cov --misses

Cover points
------------

Each cover point is a ``cover property`` of a bound checker, named in the
report as ``checker.label``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Event
   * - ``alb_walk_engine_chk.c_join_sv39``, ``c_join_sv48``,
       ``c_join_sv57``, ``c_join_hashed``
     - A request joins a single-stage walk of each first-stage mode
   * - ``alb_walk_engine_chk.c_join_nested_sv39x4``,
       ``c_join_nested_sv48x4``, ``c_join_nested_sv57x4``
     - A request joins a walk over each second-stage mode
   * - ``alb_walk_engine_chk.c_snoop_replay_ctx``, ``_start``, ``_l4`` to
       ``_l0``, ``_sub``, ``_bucket``, ``_final``
     - A snoop hits a line that a walk consumed, at each kind of restart
       point. No line is recorded at the walk start, so ``_start`` counts a
       snoop that replays a hashed walk from its first bucket, where the
       start lookup of a hashed walk always leads. A snoop replays a walk
       from its start only through an invalidated walk-cache entry
       (``alb_walk_cache_chk.c_replay``).
   * - ``alb_walk_engine_chk.c_pool_empty_replay``
     - The record pool is empty and the last walk in the victim order that
       holds slots replays
   * - ``alb_walk_engine_chk.c_amo_compare_fail``
     - An AtomicCompare returns without error and without a match
   * - ``alb_walk_engine_chk.c_hash_chain_fault``
     - A hashed walk ends with a chain fault
   * - ``alb_line_buf_chk.c_poisoned_fill``
     - A read beat returns for a fill that a snoop or AtomicCompare poisoned
   * - ``alb_line_buf_chk.c_retry``
     - The line buffer answers RETRY
   * - ``alb_line_buf_chk.c_leave``, ``c_leave_take``
     - A walk leaves the wait of a poisoned fill, and a walk leaves its wait
       in the cycle that its beat is at the port
   * - ``alb_walk_restart_chk.c_beat_apply``
     - A restart from the context lookup is applied in the beat wait of a
       poisoned fill
   * - ``alb_pending_chk.c_inval_va_done``, ``_asid_done``, ``_vmid_done``,
       ``_ctx_done``, ``_all_done``
     - An INVAL of each scope turns back a done entry in its scope
   * - ``alb_cmdq_chk.c_sync_client_stalled``
     - A SYNC waits while an enabled client holds off a shootdown
   * - ``alb_faultq_chk.c_overflow``
     - A fault record is dropped with ``FQ_STATUS.OVF``
   * - ``alb_axi_master_chk.c_table_read_err``, ``c_context_read_err``,
       ``c_command_read_err``, ``c_amo_err``
     - An error response to a table read, a context fetch, a command fetch
       and an AtomicCompare
   * - ``alb_walk_cache_chk.c_cascade_depth3``
     - A cascading invalidation reaches the grandchild of the first entry
       invalidated (three depths)
   * - ``alb_pending_chk.c_stall``
     - An entry stalls and its page request takes the record path
   * - ``alb_pending_chk.c_release_retry``, ``_abort``, ``_term``,
       ``_error``, ``_disable``
     - A stalled entry is released by RESUME with RETRY, RESUME with ABORT,
       STALL_TERM, a page-request record write error and a ring disable
   * - ``alb_pending_chk.c_release_stale``
     - A RESUME names an entry that is not stalled
   * - ``alb_pending_chk.c_prq_overflow``
     - A recoverable fault of a ``STALL`` context is refused and sets
       ``PRQ_STATUS.OVF``
   * - ``alb_pending_chk.c_prq_limit``
     - A stall is refused because ``PRQ_LIMIT`` entries are stalled
   * - ``alb_pending_chk.c_prq_two_gens``
     - An entry stalls with a generation above 1
   * - ``alb_faultq_chk.c_prq_err``
     - A page-request record write returns an error
   * - ``alb_faultq_chk.c_prq_disable_queued``
     - ``PRQ_CTRL.EN`` is cleared while page-request records are queued or
       being written
   * - ``alb_lb_beat_chk.c_attach_s0``, ``c_attach_s1``
     - A walk attaches to a filling line in the cycle a beat of it is at the
       port, and in the cycle after
   * - ``alb_lb_beat_chk.c_two_walks``, ``alb_chk_pick_chk.c_two_on_beat``
     - Two walks take one beat
   * - ``alb_chk_pick_chk.c_park_and_beat``
     - A walk with a parked PTE and a walk on the beat both ask for the
       check in one cycle
   * - ``alb_lb_beat_chk.c_poison_s0_snoop``, ``_amo``, ``_all``, ``_last``
     - A snoop, an AtomicCompare or INVAL ALL names a filling line in the
       cycle one of its beats is at the port, and the same at its last beat
   * - ``alb_lb_beat_chk.c_error_beat``
     - An error beat is at the port for a line with waiting walks
   * - ``alb_lb_beat_chk.c_interleave``
     - Beats of two read IDs arrive in consecutive cycles
   * - ``alb_chk_pick_chk.c_restart_s0``, ``c_pick_dropped``
     - A walk picked for the check in the beat's cycle restarts before the
       check, and the pick is dropped
   * - ``alb_chk_pick_chk.c_step_pick_held``, ``c_lk_pick_held``
     - A line-buffer request or a walk-cache lookup picked a cycle ahead is
       preempted and held
   * - ``alb_lb_beat_chk.c_bucket_last``, ``c_bucket_now``
     - A bucket waiter is left at a line's last beat, and a bucket request
       attaches in that cycle
   * - ``alb_lb_beat_chk.c_probe_new_line``
     - A probe names the line allocated in the cycle before and attaches
   * - ``alb_chk_pick_chk.c_alloc_back_to_back``
     - Record slots are chosen in consecutive cycles
   * - ``alb_faultq_chk.c_drop_behind_owed``
     - A record is dropped while writes issued ahead of it wait for their
       responses

The checkers carry a few more cover points of their own (for example
``alb_walk_cache_chk.c_replay`` and ``alb_line_buf_chk.c_beat_many``), and
the report holds them to the same target.

Reduced parameter set
=====================

The walk cache and the walk engine are laid out at the reduced parameter set
that ``ALB_LAYOUT_REDUCED`` selects (8 walks, 4 walk-cache ways, 128 record
pool slots), and you test that size with ``make test-reduced``. It builds the
design with the define in ``build/reduced``, runs the ``walk_cache`` and
``walk_engine`` unit tests in both simulators, and runs the top-level runs of
``dv/tests/cases/reduced.txt`` in both simulators. The list covers smoke,
random traffic and a random start state, stress, joins, snoops with replays,
the record pool, nested and hashed walks, and the progress tests, whose
walk-context test rewrites sixteen contexts at either size. The unit testbenches, their
models and the bound checkers take the walk count, the ways, the record
size and their widths from ``alb_params.vh``, so the same sources run at both
sizes. The ``walk_engine`` unit test allows 128 / ``ALB_WALK_N`` cycles a walk
at a 100-cycle latency (8 at the full size, 16 at the reduced size), because
every walk holds its context for the whole latency. No top-level performance
test is listed, because the throughput and latency targets assume 16 walks.

``record_pool_exhaust 3`` runs with ``+WDOG=400000``. At the reduced size its
two rounds take 185,276 and 322,847 cycles (52,058 and 53,289 at the full
size), and the default watchdog of 20,000 cycles without a response fires in
the first round. Note that the reduced pool is below the 250 pooled slots of
the worst hashed walk, so at that size the record cannot guarantee that such
a walk finishes. The first walk of this run holds the whole reduced pool at
times, and then replays itself as the record's victim.

CI does not run ``make test-reduced``, because it costs about 2,400
CPU-seconds, far more than the 3 CPU-minutes that ``make test`` can add and
still keep CI inside its time limit on two cores. The second Verilator build
of the top-level testbench takes about 760 of them, the two Verilator unit
tests 645 (mostly their builds), the Verilator top-level runs 754 and the
simulator's runs 270. You run it whenever the walk cache, the walk engine,
the record or their checkers change.

Gaps
====

These checks are not made yet:

* the cross-check on QEMU of Sv57, of nested walks, of A/D updates and of
  physical addresses above the 2 GiB of RAM that QEMU is given,
* formal proofs of the arbiters at full size (see the formal README in
  ``dv/formal``),
* a single-stage replay that starts above the snooped level but takes the
  upper levels from the walk cache reads nothing more at the ports, so
  ``replay_single`` cannot catch it, and the nested and hashed replay cases
  rely on the flood to push the upper lines out of the line buffer,
* the snoop pair cases are not shown to catch a design that restarts from
  the old level 1 table, and their nested sweep crosses only the first-stage
  leaf read, not the final sub-walk or the response.
