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
     - Weighted round-robin shares, credit limits (0 included), the full
       flag, reset in mid-traffic with a request in the first cycle after
       reset
   * - ``pending``
     - Both latency budgets, context miss and fill, joins (a walk started
       one cycle before, a join refused at leaf close), REDO, per-request
       checks over every permission pattern, zero response credits, INVAL
       turn-back of done entries (VA inside a 2 MiB span but outside the
       4 KiB page, queued faults at the largest leaf), disabled fault,
       bare/bare, random traffic with one response per request, the fault
       record of every fault response
   * - ``ctx_cache``
     - Hit, miss, parked requests released by one fill, four fetches and
       RETRY, context ID beyond the table, invalid and misconfigured
       entries, AXI error, invalidation by context, all and snoop line
       (poisoned fetch), replacement under random traffic
   * - ``regs``
     - Reset value and access type of every register, strobes, unmapped
       offsets, interrupts, an event against a write-one-to-clear of its bit
   * - ``faultq``
     - Record layout, records while disabled, a full ring with the reader
       stopped, a full queue with B held, the wrap of rings of 2 and 4
       slots, B responses with random delays and errors, ``FQ_CTRL.EN``
       toggled and ``FQ_LOG2`` written under traffic, reset in mid-traffic.
       A software model reads the ring at the head and accounts for every
       record as committed, lost to an error or dropped with OVF
   * - ``cmdq``
     - Ring fetch against a poisoned memory image (a slot beyond the tail is
       never executed), rings of 4 to 64 slots with the wrap, every INVAL
       scope and SYNC flag against a scoreboard, shootdowns and acks with
       random delays, spurious acks and ``CLIENT_EN`` changes, SYNC waiting
       for AtomicCompares, backpressure on every port, each command error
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
       against a model
   * - ``walk_engine``
     - Every page size and PTE fault, misaligned superpages reached by a
       skip, A/D update with compare failure, ADUE clear, access fault,
       INVAL REDO, walk-cache replay, snoop of a consumed line, pool
       exhaustion, 16 walks in flight, nested walks under every pair of
       stage modes with second-stage faults and the GPA width, a first-stage
       update through a table page with second-stage D clear, INVAL by VMID
       and VA against nested walks
   * - ``line_buf``
     - Hit, miss with critical-beat delivery, several walks on one line,
       RETRY with every line filling and its wake, error beats,
       AtomicCompare and snoop invalidation of valid and filling lines,
       poisoning every fill in flight, bucket requests answered with the
       whole line on a hit and at the end of the fill (with PTE waiters on
       the same line, a partly filled line and an error beat), random
       traffic with a quarter of bucket requests
   * - ``hash_step``
     - Index fold against a reference function over every table width,
       including the worked example of the specification, entry compare
       with each tag field off in turn and several hits, the overflow
       pointer, chain bound, loops to the bucket just read and to earlier
       ones, probe order, leaf checks, page and A/D result of a hit entry
   * - ``axi_master``
     - ID pool limits, routing by ID, WRAP and INCR addresses, AtomicCompare
       lanes, burst type and result, the hazard hold, plain writes, random
       latency, reordering, interleaving and backpressure
   * - ``snoop``
     - A snoop in the first cycle after reset, random AC and CR traffic with
       backpressure, four held lines and AC refused, a walk cache that stays
       busy (CR at the cascade bound), mixed kinds on two lines, reset in
       mid-traffic. A scoreboard checks the application of each snoop, the
       held lines against the windows, CR order, the earliest and the latest
       CR
   * - ``mut_*``
     - Directed tests added to kill planted faults (see ``dv/mutants``)

Top-level tests
===============

The runs, with seeds and plusargs, are listed in ``dv/tests/cases/top_*.txt``, one file per group of tests.
A run marked ``expect-fail`` tests a feature that this release does not build.
It is run and reported, and it does not fail the suite.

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
   * - ``joins``, ``dr12_join_ad``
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
   * - ``hashed``, ``hashed_chain``
     - Hashed walks over five sizes with chains and A/D updates, chains over
       the bound and a looping chain
   * - ``nested``, ``nested_faults``
     - Nested walks, a bare first stage over Sv39x4 and second-stage faults

Planned tests
=============

These tests belong to units that are not built yet, or come from the design
review and the protocol models. Each will be written with its unit.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - What it will check
     - Waits on
   * - ``snoop_window_read``
     - Memory serves old data to any read issued before the CR of a snoop
       to its line
     - snoop unit
   * - ``amo_fill_race``
     - A fill of a line reordered around an AtomicCompare to it
     - snoop unit
   * - ``snoop_unrelated_stream``, ``replay_count``
     - A stream of snoops to lines no walk used causes no replay, and
       replays equal true hits
     - snoop unit
   * - ``snoop_same_line_pair``, ``snoop_vs_step_lookup``,
       ``fill_last_beat_at_snoop``, ``wc_fill_during_cascade``,
       ``wc_lookup_during_cascade``
     - The counterexamples of the protocol models
     - snoop unit
   * - ``evicted_parent_rewrite``
     - A rewrite of an evicted parent's PTE is seen by the next walk
     - snoop unit
   * - ``inval_va_superpage``, ``inval_va_split_page``, ``inval_va_fault``,
       ``inval_final_step``
     - INVAL by VA against done entries of 64 KiB, 2 MiB and 1 GiB pages,
       a first-stage page split by the second stage, queued faults, and a
       walk's final step
     - command queue
   * - ``sync_no_credits``
     - INVAL and SYNC while a client holds no credits and has done entries
     - command queue
   * - ``sync_amo_in_flight``
     - SYNC waits for an AtomicCompare issued before the INVAL was applied
     - command queue
   * - ``poison_all_fills``
     - Every fill in flight poisoned, with ID and line counts, and a SYNC
       and a context fetch still completing
     - snoop unit, command queue
   * - ``mode_matrix``, ``host_guest_alias``
     - Every first-stage mode over every second-stage mode, and host and
       guest contexts with equal tags at the top level
     - nested walks
   * - ``nested_ad_guest_table``
     - A first-stage A/D update through a guest-table page whose
       second-stage D is clear sets second-stage D first
     - nested walks
   * - ``hash_chain_compact``, ``record_pool_full``
     - A hashed chain compacted by another agent, and a full record pool
     - hashed walker, snoop unit
   * - ``perf_cold_nested``, ``perf_warm_sv57x4``
     - Cold Sv48 over Sv48x4 latency, and warm Sv48 over Sv57x4 walks
     - nested walks
   * - ``perf_sync``
     - SYNC latency with the INVAL in a line's last slot and across the
       ring's wrap
     - command queue
