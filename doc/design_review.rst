=============
Design review
=============

The architecture was reviewed before design work by reviewers who had not
written it. They worked concrete cases through it and reported only faults
that they could show. Rows DR-15 to DR-19 come from the same kind of review of
later changes. Row DR-20 was found by the pipeline model, and rows DR-21 to
DR-24 by reviews of a fix of DR-20 and of a change of the replay rule, neither
of which is in this release. The rows without a fix are in the
README's known issues. Each row gives the failing case, its severity, the fix now in
the design (or the reason for none) and the test or run that covers it. The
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
     - Every AtomicCompare response invalidates a valid copy and poisons a
       filling copy of its line, and no read of the line is issued while the
       atomic is outstanding.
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
     - top-level tests ``dr12_join_ad`` and ``joins``, and the walk-engine
       unit test (a refused write joined by a read)
   * - DR-13
     - A hashed walk with five sizes and chains of 8 reads more lines than a
       fixed record of 36 per walk, so a snoop beyond the record is missed
       and a mapped VA faults.
     - medium
     - A pool of 256 record slots shared by the walks, enough for the worst
       walk (246). When it is empty, the youngest walk holding slots replays
       from its start, so the oldest always completes.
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
     - A SYNC also waits for every AtomicCompare issued before its INVALs
       were applied.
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
     - None in this release. Invalidating the line when the AtomicCompare
       is issued removes the case in the pipeline model and in
       ``amo_filling_line``, but the version built made the run
       ``nested_snoop 4`` return a page fault for a mapped page, so it is not
       taken.
     - top-level test ``amo_filling_line`` (a listed known failure);
       pipeline model, configuration ``amo``
   * - DR-21
     - A walk takes its leaf from a beat that arrived before another walk's
       AtomicCompare to the same PTE, and waits for the check stage. Memory
       makes the update, and a request accepted after it joins the walk,
       which has not checked its leaf yet. The request is answered with
       ``A`` or ``D`` clear, or with a page fault where update is off,
       although memory held the bit for its whole window.
     - medium
     - None in this release. Closing joins from the cycle a PTE reaches a
       walk until its check, or replaying the walks that hold the
       AtomicCompare's line, would remove it.
     - none yet
   * - DR-22
     - A walk's AtomicCompare is outstanding when a snoop replays the walk,
       which reads a new leaf and sends a second AtomicCompare. An INVAL and
       a SYNC follow. SYNC tracks AtomicCompares by one bit per walk, so the
       response of the second clears the bit and the SYNC completes while
       the first can still write memory that software has reused.
     - medium
     - None in this release. Tracking AtomicCompares by AXI ID, or holding a
       walk's next AtomicCompare until the previous one has answered, would
       remove it.
     - none yet
   * - DR-23
     - A walk has consumed the lines of its level-2 and level-1 PTEs. Two
       invalidating snoops of those lines arrive in consecutive cycles. The
       first replays the walk from level 2, and the compare of the second,
       made against the slot of level 1 before its release lands, restarts
       the walk again at level 1 in the table that the new level-2 PTE no
       longer points to. The response mixes the two tables.
     - high
     - The case was found in the changed replay rule, which is not taken.
       On this release the runs of ``top_snoop_pairs`` returned no mixed
       translation. They have not been run against a design known to have
       the fault, so the case is not closed. A restart count per walk,
       carried with the slots and the compare pipeline so that matches made
       before the last applied restart are dropped, would remove it.
     - top-level runs of the list ``top_snoop_pairs``
   * - DR-24
     - A nested walk replays from its final second-stage sub-walk, which
       releases every walk-cache pin that it holds. The entry that the walk
       started from is then invalidated by a snoop of a line that the walk
       never read itself, and the walk does not replay. The response mixes
       the old first-stage path with the new final page.
     - high
     - None in this release. Releasing at a replay only the pins taken at or
       after its restart point would remove it.
     - none yet
