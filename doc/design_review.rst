=============
Design review
=============

The architecture was reviewed before design work by reviewers who had not
written it. They worked concrete cases through it and reported only faults
that they could show. Rows DR-15 to DR-19 come from the same kind of review of
later changes. Row DR-20 was found by the pipeline model, rows DR-21 to
DR-24 by reviews of a fix of DR-20 and of a change of the replay rule, rows
DR-25 to DR-27 and DR-29 by reviews of the AtomicCompare rules and of the
record's size under the replay rule, row DR-28 by the pipeline model with
restart counts, rows DR-30 to DR-32 by a review of the merged rules, rows
DR-33 and DR-36 by the random stress test, rows DR-34 and DR-35 by
reviews of the fix of DR-33, and rows DR-37 to DR-42 by a review of the
page-request queue and of the line buffer's split tag compare, and rows
DR-43 to DR-47 by a review of the R beat's control decided in the beat's
cycle at the port, rows DR-48 to DR-55 by top-level runs of requests
beside work that is disturbed without end and of the register port, row
DR-56 by the same runs at the reduced parameter set, row DR-57 by the
walk-engine unit test, row DR-58 by reasoning about the victim rule,
later shown by that unit test, row DR-59 by the random progress soak, and
rows DR-60 to DR-63 by an audit of every shared resource that work which
keeps replaying can hold, rows DR-64 and DR-65 by top-level runs of reads
beside writes whose A/D updates keep failing and of a client beside clients
whose requests keep replaying, and row DR-66 by reasoning about the issue
stage's picks.
The rows without a fix are in the README's known issues. Each row gives the
failing case, its severity, the fix now in the design (or the reason for
none) and the test or run that covers it. The
top-level tests are listed in the test plan. The protocol models are the
message model and the pipeline model run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A walk misses on a line between the AC and CR of a snoop to it. Its
       read returns the line as it was before the write and installs it as
       valid, and no later snoop corrects it.
     - high
     - The snoop unit holds the line of each invalidating snoop from AC to
       CR (up to 4), and the memory master issues no read to a held line.
     - top-level test ``snoop_window_read``, with memory serving old data
       to any read issued before CR; message model
   * - DR-2
     - An AtomicCompare sets A on a PTE while another walk refills its line.
       The fill is read before the atomic but returns after it, so the line
       stays valid with A clear and every later compare fails.
     - high
     - Every AtomicCompare invalidates a valid copy and poisons a filling
       copy of its line when it is issued, and no read of the line is issued
       until its R and B have arrived.
     - top-level tests ``amo_fill_race`` (memory reorders the fill around
       the atomic) and ``amo_hit_window``; both protocol models
   * - DR-3
     - An unsent 2 MiB result survives an INVAL by VA of another 4 KiB page
       in the same 2 MiB page, and a result between the final step and the
       pending buffer lands after the INVAL.
     - high
     - Done entries match at their span page, walks at the largest leaf of
       their mode, and the result path is dropped and retried on any INVAL.
     - top-level tests ``inval_va_superpage`` (64 KiB, 2 MiB and 1 GiB
       results with no credits held) and ``inval_final_step``
   * - DR-4
     - A hashed signature of consumed lines gives false matches, so under a
       steady stream of unrelated snoops a cold nested walk replays about
       every 120 cycles and almost never completes.
     - high
     - Exact matching everywhere: a record of consumed lines per walk,
       walk-cache entries with parent links, and pinning of entries in use.
     - top-level tests ``snoop_unrelated_stream`` (every walk completes) and
       ``replay_count`` (cold walks read as often as without the stream)
   * - DR-5
     - A response waits on a valid/ready port when an INVAL in its scope is
       applied. Dropping valid breaks the handshake, and keeping it lets the
       client take the stale response after SYNC.
     - high
     - Response ports are credit based. A response is a one-cycle valid sent
       only against a credit, and unsent responses in scope go back to
       dispatch.
     - top-level test ``sync_no_credits``
   * - DR-6
     - The cold nested latency leaves out the second context beat and A/D
       updates, which give 2,696 cycles against 2,600.
     - medium
     - Every radix-start field is in context beat 0, fetched first. Targets
       use tables with A and D set, and the A/D figures are reported without
       a target. The R-to-AR path may not gain a register.
     - measurement ``perf_cold_nested``, with A/D set (against the target)
       and with A/D clear
   * - DR-7
     - A nested walk that hits both stages still makes two dependent reads,
       so 16 walks give one walk per 13.6 cycles, short of one per 8.
     - medium
     - The throughput target is measured on single-stage walks that hit the
       walk cache to the last level. The nested figure is reported without a
       target.
     - top-level test ``throughput`` (Sv39, Sv48, Sv57 and a mix, with the
       A/D-clear figure beside it), and ``nested_throughput`` beside it
   * - DR-8
     - The INVAL is the last command of a ring line and the SYNC the first of
       the next. The next line is fetched only after the INVAL executes, so
       SYNC takes about 103 cycles after the last ack.
     - medium
     - The command processor keeps up to two lines fetched ahead while tail
       differs from head. Completion is the W last handshake, or the
       interrupt.
     - measurement ``perf_sync`` with the INVAL in a line's last slot and
       across the ring's wrap
   * - DR-9
     - Sixteen snoops poison sixteen fills and the walks fetch again at once:
       32 fills, 32 IDs and no evictable line, and context and command
       fetches stall.
     - medium
     - A poisoned fill keeps its line and read ID and reissues after its last
       beat. Four IDs are kept for context and command fetches.
     - top-level test ``poison_all_fills`` (a context fetch raised while
       every fill is poisoned, at most 32 reads outstanding, and an INVAL
       and SYNC published while the poisoned fills are outstanding)
   * - DR-10
     - A parent walk-cache entry is replaced while its children stay valid.
       A later rewrite of the parent's PTE is snooped but matches nothing
       held, and the next walk hits the child and returns the old mapping.
     - high
     - The walk cache is inclusive along its links. Replacement and every
       invalidation cascade to the linked children, and a walk pins the
       entries it uses with their ancestors.
     - walk-cache unit test (``make unit UNIT=walk_cache``: a chain A, B, C
       with B replaced, then C gone), and top-level test
       ``evicted_parent_rewrite``, which shows the eviction of each level-2
       parent by its CR time (a level-1 parent cannot be shown this way)
   * - DR-11
     - A context with a bare first stage over Sv48x4 was answered at once
       with the PA equal to the GPA, outside the guest's memory.
     - high
     - Only a context with both stages bare is answered at once. A bare
       first stage over a second stage runs one second-stage walk.
     - top-level test ``mode_matrix`` (every first-stage mode over every
       second-stage mode)
   * - DR-12
     - A write starts a walk on a PTE with R set, W clear and A clear, and a
       read joins. The write is refused, no AtomicCompare is sent, and the
       read is answered with A still clear.
     - medium
     - The A/D update covers every attached request that passes its own
       check and is made before any of them is answered.
     - top-level tests ``join_ad_update`` and ``joins``, and the walk-engine
       unit test (a refused write joined by a read)
   * - DR-13
     - A hashed walk with five sizes and chains of 8 reads more lines than a
       fixed record of 36 per walk, so a snoop beyond the record is missed
       and a mapped VA faults.
     - medium
     - A pool of 256 record slots shared by the walks, enough for the worst
       walk (245 beside its context slot, see DR-29). When it is empty, the
       last walk in the victim order that holds slots replays from its
       start, so the first walk always completes (see DR-57 and DR-58).
     - top-level tests ``hash_compact_snooped`` (five sizes, chains of 8,
       entries moved through the snoop port while walks run) and
       ``record_pool_full`` (radix walks)
   * - DR-14
     - Sv57x4 had no partition for pointers to level-3 tables, so every lower
       fill had no parent and was dropped, and every walk stayed cold.
     - medium
     - Second-stage pointers to level-3 and level-2 tables share one
       partition, with the depth in the tag.
     - measurement ``perf_warm_sv57x4`` (dependent reads per stage)
   * - DR-15
     - First-stage walk-cache tags did not name the second stage, so a
       host context and a guest context with the same ASID, VMID 0 and root
       hit each other's entries.
     - high
     - Every first-stage tag carries the second-stage mode and root.
     - walk-cache unit test (host and guest entries with equal tags miss
       each other, and a change of second-stage root misses), and
       top-level test ``host_guest_alias``
   * - DR-16
     - INVAL by VA missed a queued result whose large first-stage page was
       split by a smaller second-stage page, and missed queued faults, so a
       stale response was sent after SYNC.
     - high
     - Results carry the first-stage leaf size (span), done entries match at
       the span page, and faults match at the largest leaf of their mode.
     - pending-buffer unit test (a VA inside a 2 MiB span but outside the
       4 KiB page, and queued faults at the largest leaf), and top-level
       tests ``inval_va_split_page`` and ``inval_va_fault``
   * - DR-17
     - More than 16 lines can be filling, because a walk that replays or
       restarts leaves its earlier fill in flight, so a line-buffer miss can
       find no evictable line.
     - high
     - The line buffer answers RETRY. The walk waits for a line to become
       evictable and other walks go on.
     - line-buffer unit test (RETRY with all 32 lines filling, then the
       wake), and top-level test ``poison_all_fills``
   * - DR-18
     - A SYNC completed while an AtomicCompare from a translation revoked by
       an earlier INVAL was still outstanding, so the A/D write reached
       memory after software had reused the page.
     - medium
     - A SYNC also waits for every AtomicCompare created before its INVALs
       were applied (see DR-27).
     - top-level test ``sync_amo_in_flight``
   * - DR-19
     - A first-stage A/D update through a guest-table page whose
       second-stage D was clear gave a guest-page fault, although
       second-stage update was enabled.
     - medium
     - The block walks that page again as a write without the guest-table
       hit, sets second-stage D by AtomicCompare and refreshes the cached
       entry. It faults only if W is clear or second-stage update is
       disabled.
     - top-level test ``nested_ad_guest_table``
   * - DR-20
     - A fill read before an AtomicCompare returns its beats after memory
       has made the update. The line was poisoned only at the AtomicCompare's
       response, so a walk that started waiting after the update took the
       old PTE, and a request accepted after the update was answered with
       ``D`` clear.
     - high
     - The AtomicCompare acts as an invalidating snoop of its line in the
       cycle after its issue: a valid copy is dropped and a filling one
       poisoned, and its reads are held until R and B. A first version made
       ``nested_snoop 4`` answer a page fault for a mapped page. The cause was
       in the record of consumed lines: a walk that read after a restart was
       requested and before it was applied kept the slots of that read, and
       a later snoop of one restarted the walk's final second-stage walk with
       a guest-physical address from the abandoned pass. Slots are now
       released again when a restart is applied.
     - top-level runs ``amo_filling_line`` and ``nested_snoop 4``; memory
       master unit test; pipeline model, configuration ``amo``
   * - DR-21
     - A walk takes its leaf from a beat that arrived before another walk's
       AtomicCompare to the same PTE, and waits for the check stage. Memory
       makes the update, and a request accepted after it joins the walk,
       which has not checked its leaf yet. The request is answered with
       ``A`` or ``D`` clear, or with a page fault where update is off,
       although memory held the bit for its whole window.
     - medium
     - At its issue the AtomicCompare's line goes to the record of consumed
       lines, and every walk other than the sender that consumed it replays
       from that level, a walk whose PTE waits for its check included. The
       RETRY of line-buffer hits on the line is removed.
     - walk-engine unit test (a walk that read a pointer in the line of
       another walk's leaf reads it again after that walk's AtomicCompare,
       and the sender does not); top-level test ``kill_amo_pointer``, which
       shows the same re-read at the ports and kills the planted fault
       ``m49``; ``amo_join_window``, which has not been shown to reach the
       join window itself
   * - DR-22
     - A walk's AtomicCompare is outstanding when a snoop replays the walk,
       which reads a new leaf and sends a second AtomicCompare. An INVAL and
       a SYNC follow. SYNC tracks AtomicCompares by one bit per walk, so the
       response of the second clears the bit and the SYNC completes while
       the first can still write memory that software has reused.
     - medium
     - A walk has at most one AtomicCompare from its creation to its
       response, so a replayed walk sends its next one only after the old
       one has answered, and one bit per walk is exact.
     - walk-engine unit test (no second AtomicCompare before the first
       answers); bound assertions that a walk never has two; top-level test
       ``amo_replay_stale``
   * - DR-23
     - A walk has consumed the lines of its level-2 and level-1 PTEs. Two
       invalidating snoops of those lines arrive in consecutive cycles. The
       first replays the walk from level 2, and the compare of the second,
       made against the slot of level 1 before its release lands, restarts
       the walk again at level 1 in the table that the new level-2 PTE no
       longer points to. The response mixes the two tables.
     - high
     - Each walk counts its restarts and keeps the points of the last two.
       The record carries every walk's count from the snoop to its answer,
       and a walk drops a match when a restart at or before the matched
       point came since.
     - walk-engine unit test (two snoops of levels 2 and 1 in consecutive
       cycles of a walk waiting in RETRY, which applies the first restart at
       once), planted fault ``m52``, killed at the top level by
       ``kill_pair_retry``, record checker and proof (``a_hit_count``,
       ``a_hit_fresh``), top-level runs of ``top_snoop_pairs``
   * - DR-24
     - A nested walk replays from its final second-stage sub-walk, which
       releases every walk-cache pin that it holds. The entry that the walk
       started from is then invalidated by a snoop of a line that the walk
       never read itself, and the walk does not replay. The response mixes
       the old first-stage path with the new final page.
     - high
     - Only a replay from the walk start or the context lookup passes the
       result stage and releases the walk's pins. A later replay keeps them
       all, and the walk cache replays a walk only for entries that it used,
       not for entries that it filled, whose lines its record holds.
     - walk-engine unit test (a replay from the final sub-walk releases no
       pins), planted fault ``m53``, killed at the top level by
       ``kill_pins_retry``, top-level runs ``replay_nested`` with
       ``+KIND=2``
   * - DR-25
     - A walk sends its AtomicCompare, a snoop of its level-2 line replays
       it, a new request joins it, and the old response (success) commits it
       with the leaf reached through the rewritten PTE. With an INVAL in
       place of the snoop, the commit leaves after the SYNC.
     - high
     - A walk that leaves its AtomicCompare wait before the response marks
       the AtomicCompare stale. A stale response only frees its ID and its
       SYNC bit, and reaches no walk.
     - walk-engine unit test (the old response does not end the replayed
       walk); top-level test ``amo_replay_stale`` (each answer finds its own
       update in memory); planted fault in the one-per-walk mask
   * - DR-26
     - A nested walk holds guest-table translations built from second-stage
       PTEs of a line whose own AtomicCompare invalidated them without
       replaying the walk, so a later snoop of that line found nothing and
       the walk answered through a page that no longer maps.
     - high
     - The AtomicCompare's invalidation at issue covers the line buffer, the
       walks other than the sender and the step pipeline, never the walk
       cache. No pointer entry is built from the leaf PTE that it changes.
     - no directed test. The walk cache has no input from the
       AtomicCompare, and ``nested_ad_guest_table`` makes second-stage
       AtomicCompares on guest-table lines.
   * - DR-27
     - Every walk ID is taken by fills. A walk's AtomicCompare waits in the
       memory master when an INVAL is applied, the set of outstanding
       AtomicCompares is empty, and the SYNC completes before the
       AtomicCompare writes memory.
     - medium
     - The command queue sets a walk's bit when the walk engine creates the
       AtomicCompare, not when the memory master accepts it, and clears it
       at the response.
     - command-queue unit test (SYNC held behind an AtomicCompare reported
       at its creation); top-level test ``amo_sync_unissued`` (the
       AtomicCompare waits for the write channel across the INVAL)
   * - DR-28
     - A snoop's match against the record is made in the cycle in which its
       walk takes its last step, and an INVAL in that cycle drops the result
       and sends the request back to dispatch. Dispatch starts a new walk in
       the same context in the application cycle, and the match, made
       against the old walk, replays the new one from the snooped level.
       The new walk reads that table through a pointer it never read.
     - high
     - The end of a walk counts as a restart of its context, so a match made
       before it is dropped by the restart count. The count of a context is
       not cleared when a new walk takes it.
     - pipeline model, configuration ``restart``; top-level test
       ``walk_end_restart``, not shown by a planted fault
   * - DR-29
     - A pool victim replays from its start and, with the slots before the
       restart point kept, keeps its context slot. The record had 16 context
       slots and a pool of 240, short of the 245 pooled slots of the worst
       walk, so with 16 walks the oldest could run out of slots and never
       finish.
     - high
     - Each walk's context line has a slot outside the pool, a pool victim
       frees every pooled slot that it holds, and the pool holds 256 slots.
     - walk-engine unit test (pool exhaustion with 22 slots), top-level tests
       ``record_pool_full`` (radix walks) and ``record_pool_exhaust`` (16
       cold nested and hashed walks over Sv57x4), record proof at 2 walks and
       2 pooled slots
   * - DR-30
     - A write's AtomicCompare waits for an ID when an INVAL sends the walk
       back to dispatch, so the AtomicCompare is stale. A read of another
       page in the same 2 MiB leaf starts in the same walk context and takes
       the leaf with ``D`` clear. When the stale AtomicCompare is issued, the
       record leaves out its sender, that walk context, so the read's walk
       is not replayed, and a read that joins it after the update is
       answered with ``D`` clear.
     - high
     - The sender is left out of its AtomicCompare's action only while it
       still waits for that AtomicCompare. A stale AtomicCompare acts on
       every walk.
     - top-level tests ``amo_stale_sender`` and ``kill_amo_stale_sender``;
       the second places the reader in the stale sender's walk context (the
       lowest free context)
   * - DR-31
     - Four statements of the changed rules could be read two ways: the
       hashed restart point (first probe or snooped bucket), the cycle in
       which a walk that consumed an AtomicCompare's line replays (the
       record answers three cycles after the issue, so a walk that commits
       before then is not replayed), the cycle that counts as the issue, and
       the worst walk's pooled slots (250 with a second-stage ``D`` update of
       the hit bucket's page, not 245).
     - low
     - The specification now restarts a hashed walk from the snooped bucket,
       bounds the replay at three cycles after the issue or AC handshake,
       defines the issue as the rise of ``m_axi_awvalid`` for the
       AtomicCompare, and gives 250 slots, which the pool of 256 holds.
     - none, a change of text only
   * - DR-32
     - The command queue's bit for a walk's AtomicCompare can be set by a new
       AtomicCompare and cleared by the old one's response in one cycle, and
       an INVAL can add a bit to the owed set in the cycle of that bit's
       response. If the clear won the first, a SYNC could complete early. If
       the add won the second, a SYNC could wait for an AtomicCompare that
       never comes.
     - medium
     - None needed. A walk creates its next AtomicCompare no earlier than the
       cycle after the response, and the owed set applies the response's
       clear after the INVAL's add, which the command queue's RTL was read to
       confirm.
     - command-queue unit test (SYNC held behind an AtomicCompare reported
       at its creation)
   * - DR-33
     - A read or execute request joins the walk of a write, and the
       write's first-stage ``D`` update is refused by the second-stage leaf
       of the guest table page that holds the PTE (``W`` clear, or ``D``
       clear with ``S2ADUE`` clear). Every attached request gets the write's
       guest-page fault, although the read alone needs no update and gets
       its translation.
     - high
     - When the first-stage leaf already has ``A`` set, a fault that ends
       the walk of the table page as a write is marked for the writes only.
       The pending buffer gives it to the attached writes and sends the
       other attached requests back to dispatch to walk again. With ``A``
       clear every attached request takes the fault, as it would alone.
     - top-level test ``join_fault`` (radix and hashed nested, ``A`` set and
       clear, refused by ``W`` and by ``D``), pending-buffer unit test,
       random stress seeds 5 and 8
   * - DR-34
     - A read or execute request joins the walk of a write, the leaf already
       has ``A`` set, and the AtomicCompare that sets ``D`` for the write
       ends with an AXI error on R or B. This happens on the leaf of a walk
       of one stage, radix or hashed, on a first-stage leaf under a second
       stage (made at once, or after the second-stage ``D`` update of its
       guest table page) and on the second-stage leaf of the final page.
       Every attached request gets the write's access fault, although the
       read alone needs no update and gets its translation. DR-33 covered
       only an update refused by the second stage.
     - high
     - When the AtomicCompare is granted, the walk notes whether its compare
       value has ``A`` set, and keeps the note only when the answer is an
       error. The fault is then marked for the writes only, as in DR-33, and
       the pending buffer sends the other attached requests back to
       dispatch. The second-stage ``D`` update of a guest table page, and the
       first-stage update after it, take the note of the first-stage leaf.
       With ``A`` clear every attached request takes the fault, as it would
       alone. The record of an error on that first-stage update now names
       the first-stage PTE, where it named the second-stage leaf of the table
       page.
     - top-level test ``join_amo_error`` (Sv39, hashed, and Sv39 over Sv39x4
       with the error on the first-stage update, on the update of the table
       page and on that of the final page, ``A`` set and clear, SLVERR on R,
       on B and on both)
   * - DR-35
     - A request joins a walk whose update ends with an AXI error, while a
       leaf refuses that request by its privilege or permission check, so
       that alone it needs no update. With ``A`` clear it got the access
       fault in two cases. The final page's second-stage leaf refuses it
       (an execute with that leaf's ``X`` clear, joined to a read that
       passes), and alone it gets a guest-page fault. The first-stage leaf
       or hashed entry refuses it while the error is on the second-stage
       ``D`` update of the guest table page, and alone it gets a page fault
       that names the first-stage PTE. Errors on the other updates, and
       refusals of an update by the second stage, already carry the
       first-stage leaf to the pending buffer.
     - medium
     - The fault of the final second-stage leaf's update carries that leaf
       in ``perm2`` with ``V`` set, and a restart resets ``perm2``, so no
       other fault carries a leaf there. The pending buffer gives a
       guest-page fault, with that leaf's record, to a request that passes
       the first-stage check and that the leaf refuses by ``R``, ``W`` or
       ``X`` and ``U``. The second-stage ``D`` update of a guest table page
       carries the first-stage leaf bits in ``perm``, as its refusal does,
       so a request that they refuse gets its page fault.
     - top-level test ``join_amo_error`` (``+GROUP=5`` to ``7``: refused by
       the final page's second-stage leaf, by the first-stage leaf of Sv39,
       hashed and both nested modes, and by a hashed entry over a second
       stage, and ``+GROUP=8``: an error on a first-stage update made at
       once under a second stage), pending-buffer unit test
   * - DR-36
     - A request under a bare first stage over a second stage carries a VA
       with any of bits 63:59 set. It gets the guest-page fault of the width
       check, but the ``GPA`` field of its fault record holds only the 59
       bits that the second stage can translate, so bits 63:59 read as 0.
     - low
     - The fault queue takes bits 63:59 of the record's ``GPA`` from the VA
       when the GPA equals the VA in bits 58:12. Only a bare first stage
       gives such a GPA, because every other GPA of a record is below 2^56
       and the VA of any other mode with one of bits 63:59 set has bits 58:56
       set.
     - fault-queue unit test (every eighth record carries the VA as its
       GPA), random stress run ``stress 21``
   * - DR-37
     - An entry stalls and software answers it with RESUME ABORT or
       STALL_TERM. The entry becomes a done fault entry, passes the stall
       check again at the send point and stalls with a new generation, so
       the request is never answered. With a ring base whose writes always
       fail, the release by a record write error loops in the same way
       without any command.
     - high
     - An answer by ABORT or STALL_TERM is sent as it stands, and its entry
       never stalls again. The releases that software did not ask for (a
       record write error and a ring disable) send the request back to
       dispatch with stalling suppressed until its entry is freed, so it
       walks again and any fault is answered.
     - top-level tests ``prq_abort``, ``prq_term`` and ``prq_rec_error``
   * - DR-38
     - An entry stalls on an unmapped VA. Software maps the page, issues
       INVAL and SYNC, and the page-request record's write then fails. An
       answer with the stored fault would send a fault built before the
       INVAL after the SYNC has completed.
     - high
     - A record write error and a ring disable send the entry back to
       dispatch with stalling suppressed, so it walks again over the new
       tables. An answer by ABORT or STALL_TERM is software's decision and
       is sent as it stands, and the specification exempts it from the SYNC
       invariant.
     - top-level test ``prq_rec_error_inval``
   * - DR-39
     - STALL_TERM answers 20 entries, whose fault records fill the 16 places
       of the record-write queue. A recoverable fault then finds room in the
       page-request ring and stalls, but its page-request record has no
       place in the queue, so software never learns its tag and the request
       is never answered.
     - medium
     - A free place in the record-write queue is a stall condition. Without
       it the fault is answered with its fault record and
       ``PRQ_STATUS.OVF`` is set.
     - top-level test ``prq_queue_full``
   * - DR-40
     - Software clears ``PRQ_CTRL.EN``, or moves the ring, while a
       page-request record is queued. The record is dropped, and its entry
       stays stalled with no record that software can see, or it is
       written at the old base after the move.
     - medium
     - Writes to the ring's base and size are ignored while
       ``PRQ_CTRL.EN`` or ``PRQ_STATUS.BUSY`` is set. Clearing
       ``PRQ_CTRL.EN`` sends every stalled entry, those whose records are
       still queued included, back to dispatch with stalling suppressed,
       and drops the queued records.
     - top-level test ``prq_ring_disable``
   * - DR-41
     - A second-stage sub-walk ends on a 2 MiB leaf, so the next first-stage
       table lies in that leaf's page, with GPA bits 20:12 in place of the
       low bits of the leaf's PPN. The line buffer's split tag compare in
       the cycle after the R register matched the beat's raw PPN field and
       the walk's index alone, so it named the line in the first 4 KiB of
       the superpage, and the walk took a PTE of another table. A Svnapot
       leaf failed the same way.
     - high
     - The split compare must take the bits that come from the walk's
       registers (the index, the GPA bits put into a superpage's PPN and a
       sub-walk's root) apart from the beat's bits, selected by the leaf's
       level, with a full compare one cycle later for the cases it cannot
       serve. The split compare has not been built, so the line buffer
       still makes the full compare of the next line in that cycle, and the
       case cannot arise in the current RTL.
     - top-level test ``beat_s2_superpage``, which places decoy tables where
       a compare without the substituted GPA bits would find them
   * - DR-42
     - The overflow flag was set whenever a fault failed a stall condition.
       Every fault of a context without ``STALL`` fails one, so the flag
       was set by ordinary faults and no longer meant that a page request
       was lost.
     - low
     - ``PRQ_STATUS.OVF`` is set only when a recoverable fault of a
       ``STALL`` context, with ``PRQ_CTRL.EN`` set, is refused by the stall
       limit, the ring's room or the record-write queue.
     - top-level tests ``prq_ring_full`` and ``prq_limit``
   * - DR-43
     - A beat's walk gets the check stage's grant in cycle 0, and an INVAL or
       a snoop restarts the same walk in that cycle. Cycle 1 still writes
       the next step into the walk's registers and takes a record slot and
       a walk-cache fill, so the restart is lost and the walk ends from a
       PTE that was invalidated.
     - high
     - The pick made in cycle 0 fires in cycle 1 only for a walk that
       still asks for the check. A restart, replay or redirect in cycle 0
       clears the walk's request, so the pick is dropped and nothing of the
       step is written, and the restart stands. The walk-engine checker
       asserts that a restart wins over a pick (``a_restart_wins``).
     - top-level test ``c0_restart``, by snoop and by INVAL with SYNC, with
       requests of the same page joined after the rewrite
   * - DR-44
     - Two walks take one beat and a snoop poisons the line in cycle 0. Only
       the granted walk's step is cancelled, so the other walk's parked PTE
       is checked on the old data, or, on the last beat, the line ends
       without being read again and stays filling with walks waiting.
     - high
     - An invalidation in the beat's own cycle leaves that beat to every
       walk that waits on it, because the line was read before the write.
       Each such walk holds a record slot for the line from its request, so
       the snoop replays it from that level, and later beats of the line
       are poisoned. A last beat met by an invalidation leaves the line
       invalid, and the line is read again for walks that still wait. The
       line-buffer checker asserts the poison of later beats.
     - top-level tests ``c0_snoop_poison`` (two takers, and two takers of
       the last beat) and ``c0_amo_poison``
   * - DR-45
     - Beats of two IDs come in consecutive cycles. The record slot chosen
       in cycle 0 for the first beat's step still reads free in the next
       cycle and is chosen again for the second, so a later snoop of the
       first line misses its walk.
     - high
     - A slot chosen a cycle ahead is reserved at once, the next cycle
       chooses among the free slots less that one, and a slot whose step is
       dropped in cycle 2 goes back to the pool.
     - top-level test ``c0_interleave`` (runs without ``+SHARE``), with a
       rewrite of one of the two lines after both beats
   * - DR-46
     - Two walks' next PTEs fall in one absent line, and the second probes
       the line buffer a cycle after the first, before the first's
       allocation is written. It allocates the line a second time.
     - high
     - Every probe also compares against the registered address of the
       allocation decided in the previous cycle and attaches on a match.
     - top-level tests ``c0_interleave`` with ``+SHARE=1`` and
       ``c0_preempt``, which fail when the line is read twice
   * - DR-47
     - Cycle 0 runs from the R channel's ID at the port through the memory
       master's ID table and the line buffer's waiter compare to the walk
       engine's grant register, across two unit boundaries.
     - medium
     - The line buffer keeps its own copy of the read-ID table (owner, line
       and next beat of each ID), written when the memory master takes a
       read, and works out each ID's walks, poison and end of line from
       registers before the beat. The ID at the port only selects among
       them, and the walks of the beat reach the walk engine's pick in the
       same cycle. A top-level checker compares the copy with the memory
       master's routing.
     - ``make synth`` for the path, and top-level test ``c0_port_path`` for
       the copied tables
   * - DR-48
     - Another agent rewrites the table lines of 16 contexts through
       invalidating snoops. Their 16 walks replay without end and hold every
       walk context, so a request of a context whose lines nobody writes is
       never started.
     - high
     - While the dispatch head has waited 512 cycles for a walk context,
       every restart other than an INVAL's is taken from the context
       lookup, as on an INVAL. The walk ends with REDO, its requests go back
       to dispatch and its walk context goes to the waiting request.
     - top-level test ``progress_walk_ctx`` (full and reduced size), pending
       and walk-engine unit tests
   * - DR-49
     - Another agent rewrites the context entries of 8 contexts. Their
       fetches are poisoned and issued again at every last beat, so they
       hold all 4 fetch slots and a lookup of another context is answered
       RETRY without end.
     - high
     - A lookup that finds no free slot reserves the next one for its
       context. While a reservation is held, a poisoned fetch is given up at
       its last beat and its parked requests look up again.
     - top-level test ``progress_ctx_fetch``, context-cache unit test and
       checker
   * - DR-50
     - A snoop of the context line of any request in dispatch's lookup
       stages or context buffer sent every request there back to the
       dispatch queue, so under a stream of snoops to other contexts' lines
       a request of an unwritten context could be sent back without end.
     - medium
     - A snoop drops only the lookup stages and buffer slots of the context
       that it names. An INVAL still drops all of them.
     - pending unit test (snoop storm of other contexts and each snoop
       timing), pending buffer proof
   * - DR-51
     - Writes to a page keep failing their ``D`` update, and reads of the
       page joined to their walks are sent back to dispatch by each fault
       for the writes only. Each read joins the next write's walk and is
       sent back again for as long as the writes come.
     - high
     - A request sent back by a fault for the writes only walks alone until
       it is answered. It joins no walk and no request joins its walk.
     - top-level tests ``progress_write_gpf`` and ``progress_amo_error``,
       pending unit test and checker
   * - DR-52
     - Three walks with writes attached update one PTE, and every update
       fails with an AXI error. The issue of each AtomicCompare replays the
       other two, whose responses are then stale, so each walk reads the
       leaf again and sends its update again without end, and no request is
       answered.
     - high
     - A walk that waits for its own AtomicCompare to the issued PTE is not
       replayed by that issue, and its own response decides it.
     - top-level test ``progress_amo_error``, walk-engine unit test (two
       failing and a failing and a succeeding update of one PTE) and checker
   * - DR-53
     - Reads of a page wait behind a stream of writes whose AtomicCompares
       to the page's leaf fail. Every issue replays the read's walk, so the
       read is not answered while the writes come.
     - medium
     - A walk that takes no joins is not replayed by another walk's
       AtomicCompare, because every request attached to it was accepted
       before it consumed the line. The reads of DR-51 walk alone.
     - top-level test ``progress_amo_error``, walk-engine unit test
   * - DR-54
     - An APB write above 65536 to ``CTX_NUM`` is stored as written.
     - low
     - The write stores 65536.
     - top-level test ``apb_regs`` (``+PART=ctx_num``), register unit test
   * - DR-55
     - An APB access to an offset with bits 1:0 set reaches the register at
       the aligned offset without ``apb_pslverr``.
     - low
     - The register port decodes the whole offset, and such an offset is
       unmapped. The register checker decodes it the same way.
     - top-level test ``apb_regs`` (``+PART=unaligned``), register unit test
       and checker
   * - DR-56
     - Snoops rewrite the table lines of 8 contexts about every 54 cycles,
       less than a fill takes. Every walk waits for a fill that each snoop
       poisons and that is read again for its waiters, so no walk replays,
       the starved dispatch frees no walk context, and a request of a
       context that nobody writes waits until the rewrites stop.
     - high
     - The line buffer flags each walk that waits on a poisoned fill. While
       dispatch is starved such a walk restarts from its context lookup in
       its wait, and the line buffer drops it from its waiters, so a
       poisoned line with no walk left is released at its last beat. The
       walk engine holds the starved state for 512 cycles, so that the walks
       started in the freed walk contexts give them back too when they wait
       on poisoned fills again.
     - top-level test ``progress_walk_ctx`` at both sizes, line-buffer and
       walk-engine unit tests, checkers and line-buffer proof
   * - DR-57
     - The record's pool is empty in the cycle in which a younger walk ends.
       The victim choice leaves out the ended walk, whose slots the pool
       still counts, so the oldest walk is chosen and replays from its start.
     - medium
     - The victim is picked a cycle ahead among the walks in flight and is
       never the first walk in the victim order, so no victim is chosen
       until the ended walk's slots free. A first attempt held off the
       victim while an ended walk held slots and was taken back because
       ``record_pool_exhaust 4`` stopped on its watchdog. That run had not
       stalled. A hashed walk over Sv57x4 that was a victim while older
       walks ran makes about 200 more dependent reads at the 200-cycle
       latency once it is the oldest, and the longest time without a
       response was 40,564 cycles against the watchdog of 40,000. With
       ``+WDOG=100000`` it passed. On the earlier rule the longest time in
       the same run was 39,999 cycles, and on the victim order it is 26,716.
     - ``alb_walk_record_chk`` ``a_victim_oldest`` and ``a_victim_first``,
       ``make unit UNIT=walk_engine SEED=6``
   * - DR-58
     - An older walk whose lines are rewritten without end keeps the pooled
       slots recorded before its replay point. When they fill most of the
       pool, a younger walk that no rewrite touches is the youngest holder
       each time the pool is empty, and replays from its start without end.
     - medium
     - A snoop or AtomicCompare hit moves a walk to the back of the victim
       order, so the rewritten walk is chosen before any walk that started
       before the hit. A walk keeps its place once its rewrites stop.
     - walk-engine unit test (pool exhaustion while snoops replay the older
       walk), which fails on the earlier rule
   * - DR-59
     - Walks with writes attached update two or three PTEs of one line, and
       every update fails with an AXI error. Each issue replays the other
       walks, which wait for their own updates to other PTEs of the line, so
       their responses are stale, each walk reads its leaf again and sends
       its update again, and no request is answered, also after every
       rewrite has stopped.
     - high
     - A walk that waits for its own AtomicCompare is not replayed by
       another walk's issue to any PTE of its line. It takes no more joins,
       the update changes only ``A`` and ``D`` of another leaf, and its own
       response decides it.
     - top-level test ``progress_soak`` (seeds 8, 16 and 17), walk-engine
       checker
   * - DR-60
     - Hashed walks that keep replaying on rewrites of their own buckets are
       older than a hashed walk of a context that nobody writes. The check
       turn always went to the oldest ready walk, so they could keep the
       younger walk from its bucket check without end.
     - medium
     - Every eighth turn goes round-robin among the ready hashed walks, so
       a ready walk gets the turn after at most 127 turns to others.
     - walk-engine checker (``alb_hash_turn_chk``), top-level test
       ``hash_rewrite_progress`` for the cost
   * - DR-61
     - An INVAL waited for a cycle in which the walk cache reported no
       invalidation in progress. Snoops of lines that other work keeps
       rewriting, and replacements, can keep that report high without a
       gap, so the INVAL and every SYNC behind it could wait without end.
     - high
     - The INVAL counts as applied 11 cycles after its broadcast at the
       latest, when its own cascade has ended, as a snoop's CR does.
     - command-queue unit test (walk cache kept busy) and checker
   * - DR-62
     - Line reads won every tie for the last free read ID and the last walk
       ID, so the fills of walks that keep replaying could hold off an
       AtomicCompare, and a SYNC that waits for it, without end.
     - medium
     - While an AtomicCompare waits, reads leave it the last free ID and
       line reads the last walk ID.
     - memory-master unit test and checker, which fail on the old rule
   * - DR-63
     - The walks of the next beat always took the check pick ahead of the
       walks that hold a PTE, so beats in every cycle could hold those walks,
       and the hashed check turn, off without end.
     - medium
     - After 7 picks in a row lost to beats, the next pick goes to the
       walks that hold a PTE.
     - check-pick checker
   * - DR-64
     - In a context with ``S1ADUE`` set the leaf of one page has ``V``,
       ``R``, ``W`` and ``A`` set and ``D`` clear, every AtomicCompare to it
       ends with SLVERR or DECERR, and clients keep writes and reads to that
       page outstanding. The AtomicCompare of each newer write walk replays
       the walk that holds the joined requests while its leaf waits for the
       check, so about 24 requests attached to that walk go unanswered for
       as long as the writes come, with radix and with hashed tables.
     - high
     - Every walk that consumed the line is closed to joins at the issue.
       A walk that waits for no read other than the line's read for its
       current PTE goes on instead of replaying. If it reads anything more,
       it restarts from the earliest point at which it took the line before
       it checks, updates or answers, and every other restart of it goes
       back at least to that point. A close without that restart let a
       nested walk answer with a first-stage leaf from before the update and
       a second-stage leaf rewritten after it (``hashed_snoop 2 +S2MODE=3
       +LAT=30`` at the reduced size).
     - top-level tests ``progress_amo_join`` and ``hashed_snoop``, walk
       engine unit cases and checker, protocol models
   * - DR-65
     - Every client has ``LIMIT`` 15. Clients 0 to 14 keep up to 15 reads
       outstanding of contexts whose table lines another agent rewrites
       without pause, so their walks replay without end, and client 15 keeps
       two reads of a context that nobody writes. From cycle 249 the
       rewritten clients' requests hold all 64 pending entries, and client
       15's third request is still not accepted at cycle 8,200, because the
       entries were shared with none kept for any client and a replaying
       request keeps its entry.
     - medium
     - The pending buffer keeps one entry for each client's first request,
       and the requests beyond each client's first share the other 48. The
       intake counts those requests in a register, so a client with none
       outstanding and a nonzero limit is accepted within its turn of the
       round-robin.
     - intake unit test (a client beside 64 held requests), which fails on
       the old rule, the intake checker and proof, top-level test
       ``progress_pending``
   * - DR-66
     - The line-buffer request pick and the walk-cache lookup pick gave way
       to the check stage's early read and lookup, and the lookup pick also
       to starts, for as long as these came. Walks that keep replaying can
       keep the check stage sending an early read in every cycle, and
       dispatch can start a walk in every cycle, so a held pick could wait
       without end. An oldest sub-walk whose lookup was held also took, and
       dropped, every request pick.
     - medium
     - A held pick waits at most 7 cycles, and in the next cycle the check
       stage sends no early read (none with a lookup, for the lookup pick)
       and a start asks through the lookup pick. The request pick after an
       oldest-first pick goes round-robin.
     - issue-pick bound checker (``alb_pick_bound_chk``) and the walk-engine
       unit test (issue picks while the check stage and starts are busy),
       whose 7-cycle hold bounds fail on the old rule, top-level tests
       ``perf_cold_nested``, ``throughput`` and ``hash_rewrite_progress``
       for the cost
   * - DR-67
     - A walk waits for its own AtomicCompare and applies a restart from
       that wait, after a snoop of a line that it consumed, in the cycle in
       which the AtomicCompare answers with a compare failure. The failure
       requests a second restart at the point of the PTE that the walk is
       leaving, which is applied next, so a hashed walk over a second stage
       reads the wrong bucket and answers a page fault where memory gives a
       guest-page fault.
     - high
     - An AtomicCompare's answer is dropped in the cycle in which a restart
       is applied from its wait. The walk no longer waits for it, as for an
       answer that comes later.
     - top-level run ``hashed_snoop 1`` (long), walk-engine unit test
       (a snoop's restart applied in the cycle of the answer), which fail on
       the old rule
