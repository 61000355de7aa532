Bushbaby design review
======================

The architecture plan was reviewed before its RTL was written, by reviewers who had no part in it. They worked concrete cases through the plan and reported only faults that they could show with a failing case. Each finding was fixed in the plan or in the home obligations, and each names the test or run that covers it, which would fail on the old plan. You can find the fixes in the *Bushbaby-L1D interface specification* and the *Bushbaby-L1D architecture*.

The budgets were recomputed in the same review and showed no fault. These were MSHR, victim entry, S0 and bank occupancy under streaming, bank enables per load, snoop latency and the timing paths.

The Status column gives the result of the last ``make test`` run, and of ``make model-full`` for the protocol model. The directed cases of the first review are grouped in the test ``review_cases``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - The ACK was sent right after the install while merged accesses still waited to replay. The home then snooped the line, and a line held in M (or in O with an Upgrade pending) was answered Invalid without data as if its miss were still outstanding. Two writers resulted, or the only dirty copy was lost.
     - data corruption
     - The ACK is sent when the MSHR retires, after its last replay. The array state decides a snoop whenever the line is valid, and a snoop that invalidates the line reports it to the line's MSHR.
     - ``review_cases`` (store miss with merged loads, and an O line with a pending Upgrade, each with a peer's ReadUnique queued behind it)
     - passes
   * - 2
     - A load that missed with no MSHR free went into a one-entry replay register, while a younger store to the same dword, accepted in the same cycle, went into the store buffer. The load then returned the younger store's data. Two diversions in a row also overflowed the register.
     - ordering violation, deadlock
     - The replay register became a two-entry in-order queue. The core op in S0 follows a diverted op into the queue, ready is low when the queue will hold an op, and the replays of an MSHR stay in that MSHR.
     - ``review_cases`` (all MSHRs busy, then a load and a store to one dword), ``store_buffer`` (partial overlap), ``review_partial_overlap_snoop`` (two partial-overlap loads back to back, with a peer's snoop to the line between them)
     - passes, except that ``review_partial_overlap_snoop`` fails on the default and ``AMO_EN`` = 0 builds. Every load returns the right value there, but a data snoop that arrives with the second load is answered after 15 cycles, above the 14-cycle bound. It passes with ``SNOOP_FILTER_EN`` = 0.
   * - 3
     - The install overlaid every merged store, including a store younger than a merged load that was still waiting, and that load returned the younger value.
     - ordering violation
     - The install overlays only the stores older than the oldest unanswered merged load, and the rest replay in order. A load replayed by its MSHR skips the store buffer check.
     - ``review_cases`` (store, load, store to one dword of a missing line)
     - passes
   * - 4
     - Two harts ran the same LR/SC loop on a line that missed. The peer's snoop always arrived between the LR and the SC, so neither SC succeeded.
     - livelock
     - The ACK of a fill that an LR caused is held until the SC leaves S2, another atomic is accepted or 32 cycles pass. The home keeps the line meanwhile, and no snoop is delayed.
     - ``review_lr_sc_contention``
     - passes
   * - 5
     - A load that waited for a victim entry was accepted before POWER_DOWN and allocated an MSHR after the walk had passed its set. Detach could also overtake the last writebacks on REQ.
     - data corruption
     - The walk starts only when the replay queue, the pipeline, the store buffer and the MSHRs are empty. Detach is sent only when the victim buffer and the MSHRs are empty as well.
     - ``review_flush_with_misses``
     - passes
   * - 6
     - A store to a line in a way that another MSHR had reserved as its victim, with that eviction waiting for a victim entry, allocated an Upgrade. The eviction and install that followed lost the store or installed two lines into one way.
     - data corruption
     - A store, AMO or LR to a line in a reserved victim way waits until the evict op has moved the line out.
     - ``review_cases`` (victim buffer full, store to the line in a reserved victim way)
     - passes
   * - 7
     - Every streamed line read fill buffer port B 12 times (4 load answers and 8 install reads), which held streaming to about 67% of the link.
     - target miss
     - Merged loads are answered from the DAT flit in its arrival cycle, and port B serves the install and the late answers.
     - ``stream_bandwidth``
     - passes, 90.8% of the link
   * - 8
     - The home could hold a writeback behind another cache's ACK. Two caches, each with a fill waiting for a victim entry whose writeback waited for the other cache's ACK, deadlocked.
     - deadlock
     - The home must process WriteBackDirty and EvictClean at once, even on an address that it holds for the ACK of any cache.
     - ``review_writeback_crossing``, ``review_req_credits_writeback``, protocol model at three addresses (``make model-full``)
     - passes, and the three-address model found no error (5,681,879 states)
   * - 9
     - Store writes, phased reads, S0 claims by snoop and MSHR ops, and snoop bursts collided with accepted loads on a bank or in S0, so hits took 4 cycles or more. A phased read that went through the replay register took until N+4.
     - target miss
     - Phased reads are issued from S1. Store writes yield to reads through a write register that loads bypass, and install and victim bursts pause for reads. Ready is low when S0 is claimed, after a load that reads phased and during a snoop burst.
     - the load latency assertions of the pipeline checker (``a_core_load_n2``, ``a_core_load_n3``), on in every test
     - passes
   * - 10
     - The snoop filter figure divided the main tag enables of all snoops by the number of snoops that missed, so snoops that hit counted against it.
     - wrong measurement
     - A flag per snoop records whether its own lookup enabled a main tag macro.
     - ``snoop_measure``
     - passes, 100% of missing snoops
   * - 11
     - Each victim entry is held until its acknowledgement, so streaming beyond the cache sustains at most 4 lines per acknowledgement round trip. With 40-cycle acknowledgements that is about 71% of the link.
     - target miss
     - The home must acknowledge every eviction within 24 cycles, which needs no memory access. The testbench home uses 40 cycles for fills and 16 for eviction acknowledgements, and the figure at 40 cycles is reported as well.
     - ``stream_bandwidth``, at both acknowledgement latencies
     - passes at 16 cycles (90.8%), 63.7% reported at 40 cycles

Second review
-------------

A second review found six more cases, and their fixes are in the design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 12
     - An Upgrade whose line a snoop had invalidated held no way. Another miss could take that way, and the Fill that then answered the Upgrade was installed over it.
     - data corruption
     - An Upgrade reserves the way of its own line from allocation to retirement, even after a snoop has invalidated the line.
     - ``review_upgrade_way_reserved``
     - passes
   * - 13
     - The held ACK of an LR fill had the same transaction ID as a newer miss in the reused MSHR, so the home could release the wrong line on that ACK.
     - data corruption
     - The ACK carries the line address, and the home matches it by that address.
     - ``review_lr_ack_reuse``
     - passes
   * - 14
     - A snoop that caught the end of a victim copy could stream the first dword of the new line, which the install had already written into the way.
     - data corruption
     - Install writes are held while a snoop op is in S0 or S1 or a snoop burst runs, and a snoop op checks the victim entry again in S1.
     - ``review_snoop_victim_copy_end``
     - passes
   * - 15
     - An error fill sent no ACK, so the home held its address forever.
     - deadlock
     - Every Fill is followed by an ACK, error fills included. The home records no copy for this cache after an error fill.
     - ``review_error_fill_ack``
     - passes
   * - 16
     - Reads that waited at the home for their addresses could take every REQ credit, so no writeback could leave. Two caches that waited on each other's writebacks deadlocked.
     - deadlock
     - The home must return each REQ credit without waiting on any other transaction and park a waiting request in its own table. It must grant at least 9 REQ credits, enough for a whole WriteBackDirty.
     - ``review_req_credits_writeback``
     - passes
   * - 17
     - When the cache and the home left reset in different cycles, the initial credits sent to the end still in reset were lost.
     - deadlock
     - Each end drives a link-up level and returns its initial credits only once the other end is up.
     - ``review_link_up_skew``
     - passes

Third review
------------

A third review covered the change that takes install writes and victim copies off the same-cycle bank arbitration. It found five cases, and the rules that answer them are in the *Bushbaby-L1D architecture*. In this table the Status column gives the result of each test on the default, noamo and nofilter builds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 18
     - A store drain that hit in E or M took the bank write register because a snoop burst of its line started on the bank in the same cycle. The burst read the old dword, and the store was written after it. SnpInvalid lost the store, and SnpShared left the peer with the old data while this cache kept the new. An SC or an AMO write from the AMO stage met a burst start in the same way.
     - data corruption
     - S0 does not take a snoop op while the bank write register holds a write to its line (with the filter, to its set and way), or while S1 holds a store drain, SC or MSHR store replay to its line. The write reaches its bank before the burst starts. An AMO to the line that has read it but not yet written it is cancelled and goes back to the replay queue, so the snoop never waits for an AMO write.
     - ``review_snoop_after_drain`` (store drains on E and M, a store drain that waits in the bank write register behind a load, SC and AMO, each against SnpInvalid and SnpShared over 15 offsets)
     - passes on all three builds, the AMO rounds only with ``AMO_EN``
   * - 19
     - An error fill released its victim way and retired while core loads on the victim's bank still held the copy of its dirty victim back. A second miss into the set took the way, its install wrote the bank ahead of the copy, and the WriteBackDirty of the old line carried the new line.
     - data corruption
     - An MSHR with an error fill retires, and so releases its way, only once its evict op is no longer in flight and a dirty victim has been copied out.
     - ``review_error_fill_dirty_victim`` (load and store misses, second miss 0 to 7 cycles after the error fill, snoops of the victim)
     - passes on all three builds
   * - 20
     - A load answered late during the install had no defined place in the overlay, replay and retirement rules. A core that sent a hit in every cycle kept the late answer register full without bound.
     - wrong or unclear specification, data corruption under either reading
     - A load counts as answered once its dword has arrived, the overlay boundary is fixed before the first install read, and an MSHR retires only when none of its loads waits for a late answer. Core ready is low while the late answer register holds an answer, so the answer reaches the core at most 6 cycles after its flit.
     - ``review_late_answer_bound`` (the bound on the wait only, the overlay and retirement rules have no directed test of their own)
     - passes on all three builds
   * - 21
     - A second store drain to the same way reached S2 while the one-entry bank write register still waited behind a snoop burst, and the rules gave it no outcome.
     - wrong or unclear specification
     - S0 issues no op that can write a bank while the register is valid or a write is on its way to it, so at most one pipeline write is pending.
     - ``review_drains_behind_burst`` (a full store buffer with two drains to one way, the burst moved over 19 offsets)
     - passes on all three builds
   * - 22
     - The timing table gave the install write 3.5 ns at the bank, but the enable and select of every bank user wait for the pipeline read decision, which a phased read settles at 8.6 ns.
     - wrong or unclear specification
     - The table gives the bank pins of every user at 8.9 ns, set by the phased read through the bank input mux.
     - the timing report of ``make synth``
     - not run for this review

The pipeline model, updated to the same change, found one more case. When port B data reaches the late answer register only at the end of the cycle after its read, two late answers read in consecutive cycles can overwrite the register while the pipeline keeps the response register busy. The test ``review_model_late_register_overwrite`` moves a second load around the last flit of a late primary load, so that in 2 of its 18 rounds both are late in consecutive cycles. Every load is answered once with its own dword, and the test passes on all three builds.

Fourth review
-------------

A fourth review covered the follow rule of the replay queue, under which a core op in S0 follows a diverted op into the queue only when it accesses the same line or is an LR, SC, AMO or FENCE. It found four cases. Rows 23 to 25 concern the change, and row 26 lies outside it. The fixes are in the *Bushbaby-L1D architecture* (Replay queue, Decisions in S1) and the *Bushbaby-L1D interface specification* (Latency). The Status column gives the result of each test on the default, noamo and nofilter builds.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 23
     - The rules did not say where a replay-queue op goes when it waits again while the op that followed it is still queued. A load and a younger store to one dword wait behind a victim entry, and a snoop op or MSHR op takes S0 in the cycle after the load re-enters. Appended behind the store, the load would return the store's data, and an AMO queued behind a load could be performed ahead of it.
     - wrong or unclear specification
     - A replay-queue op that has to wait again goes back to the head of the queue, ahead of the op that followed it. The design already did so, and the architecture now states it.
     - ``review_requeue_order`` (a load and a store to one dword behind a dirty victim entry that waits 60 cycles for its EvictAck, with the install of another miss and a snoop of another line each moved over 20 offsets, landing in 15 and 20 consecutive cycles of the wait)
     - passes on all three builds
   * - 24
     - A load that hit lost its fixed latency behind a waiting store to its line, or behind a replay-queue op that waited again, while the Latency section exempted only a load accepted right after a waiting load to its line. A testbench written from the specification reported both as latency failures.
     - wrong or unclear specification
     - The Latency section exempts a load accepted in the cycle after any access to its line that has to wait. A replay-queue op that waited again still took a hit of its line with it, because ready rose in the cycle after the op left the queue; the port is now closed in that cycle, so a hit is never accepted behind a replay-queue op. The latency check of the testbench core model exempts a hit only when it was accepted in the cycle after a load or store to its line, ready was low in the next cycle, and, for a load, the older load answered first and after more than 3 cycles.
     - ``review_follow_other_line`` (hits on another line in the cycle after a load that waits for a full MSHR or a partly overlapping store, and a hit on the line of the waiting load once ready is high again, each held to 3 cycles), and the Latency tests below, which drive each exempted case and the replay-queue op that waits again
     - passes on all three builds; the Latency tests pass on the default and nofilter builds
   * - 25
     - The exception said that a load which follows a waiting load responds after it. Both loads can merge into one MSHR, and the beats of a Fill come in any order, so the second load can respond first.
     - wrong or unclear specification
     - The Latency section says only that the following load can respond later.
     - no test, because the specification does not order the responses of different operations
     - not tested
   * - 26
     - The decision table in S1 listed the MSHR merge ahead of the store buffer checks. A store to dword 3 of a missing line, then a load to dword 0 that allocates the MSHR, then a load or store to dword 3 would merge past the older store buffer entry and lose the store.
     - wrong or unclear specification
     - The design checks the store buffer first, and the table now lists both store buffer rows ahead of the merge.
     - ``review_store_before_merge`` (a covering store, a partly overlapping store and a second store to dword 3, accepted back to back or 2 or 3 cycles after the load, behind 0 to 2 older stores, the load's ReadShared leaving first in every round)
     - passes on all three builds

Latency tests
-------------

These tests check the Latency section of the *Bushbaby-L1D interface specification* behind accesses that wait. Every hit in them carries the limit of 3 cycles. The core model of the testbench exempts a hit only when it was accepted in the cycle after a load or store to its line and ready was low in the next cycle. Behind a load, that load must have answered first and after more than 3 cycles. Behind a store, an older store to the same dword, or older stores to 8 other dwords, must have been accepted since the last FENCE, LR, SC or AMO answered, so that the store can have waited for the drain of its entry or for a free entry. Younger stores to the dwords of both loads check that neither load sees them. The tests run on the default and nofilter builds, and the Status column gives the result of a run of each test on both builds, not of a whole ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus
     - Status
   * - ``latency_merge_full``
     - a load behind a miss with 4 merges, followed in the next cycle by a load of its line or a hit on another line
     - passes
   * - ``latency_partial_overlap``
     - a load that partly overlaps a store buffer entry, followed in the next cycle by a hit on its line (exempt, held back in every round) or on another line
     - passes
   * - ``latency_store_wait``
     - a second store to one dword moved 0 to 7 cycles behind the first, followed in the next cycle by a hit on its line or on another line, where the store waits for the drain of its entry at a gap of 1
     - passes
   * - ``latency_no_wait``
     - a hit accepted in the cycle after a load that hits, a store to a dword with no entry, or a load that misses on its line while the hit is answered from a covering store buffer entry
     - passes
   * - ``latency_rewait_evict``
     - a load that partly overlaps an entry held behind an older entry to a line in the victim buffer, with hits on its line sent in every cycle that ready allows, or once at an offset of 2 to 9 cycles
     - passes. Before the port was closed in the cycle after a replay-queue op leaves S0, the hits were accepted 4, 7 or 10 cycles after the load, where ready rose during the wait, and each was held behind it for 87 to 99 cycles
   * - ``latency_rewait_no_mshr``
     - the same load held behind an older entry that waits for a free MSHR while 8 misses wait for their Fills
     - passes. Before the same change, the hit accepted 4 cycles after the load was held for 134 to 147 cycles
   * - ``latency_store_phased``
     - a store to a dword without an entry, followed in the next cycle by a hit on its line that is read phased, because two lines of its set fold to the same utag, so that ready is low after the hit in every round
     - passes
   * - ``latency_store_fill``
     - the same store and hit, moved a cycle at a time over 80 offsets against the Fill of a load miss on another line, which lowers ready after the hit at one offset
     - passes
   * - ``latency_store_snoop``
     - the same store and hit, with a peer's ReadShared of a line that the cache holds in E or M sent 0 to 5 cycles behind them, where the snoop lowers ready after the hit at an offset of 1
     - passes
   * - ``latency_store_full_buffer``
     - 3 to 10 stores to other lines sent back to back ahead of the same store and hit, so that the store takes the last free entry or finds all 8 taken
     - passes. Ready stayed high after every hit behind a store that took a free entry. A store that found all 8 entries taken waited, and the hit behind it was answered after 5 cycles (exempt)

Register tests
--------------

These tests check the APB registers, event counters, sticky errors and power sequences of the *Bushbaby-L1D interface specification* (APB registers, Power-down and attach, Errors) from the ports. Every APB access in them must take exactly one wait state, and every STATUS value read must have exactly one of ATTACHING, ATTACHED, DETACHING and DETACHED set and BUSY set as its fields give. Counters are compared with counts taken at the core and fabric ports and with the testbench's bank-read probe. The Status column gives the result of a run of each test on the default, noamo and nofilter builds.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus
     - Status
   * - ``regs_reset_values``
     - every register read before the home link rises, after the first reset, after a warm reset with a CTRL write held through it and after a reset while detached, and each command written while attaching
     - passes
   * - ``regs_access``
     - every unmapped word offset and every unaligned offset read and written, writes to read-only registers, reads of write-only registers, CTRL under every byte-strobe pattern, ERROR and CMD writes with partial strobes and every multi-bit command, with random PPROT
     - passes
   * - ``regs_errors``
     - each sticky error caused at the ports (STORE_STROBE, SNOOP_DETACHED, three kinds of DAT_UNEXPECTED, EVICT_ACK_ERROR, FILL_ERROR from a Fill, and from AtomicData on noamo), checked against every interrupt enable pattern and writes that must not clear it, kept through a flush, power-down and attach, and a stray DAT flit moved over 16 cycles across the clear of its bit
     - passes
   * - ``regs_counters``
     - load misses, load hits (with four tags of one utag in two sets, so that hits are phased), stores to E and O lines and store misses, snoops that miss, hit and return data, evictions, a flush and eight held misses, each phase compared exactly, then clears by strobe and by bit, then random traffic with peers while the counters are read
     - passes
   * - ``regs_power_sequences``
     - FLUSH and POWER_DOWN with traffic and snoops in flight, every command written in each phase, FLUSH twice in a row, POWER_DOWN as soon as an ATTACH completes and FLUSH after the next one, with STATUS, core ready and power-down-ready followed through every phase
     - passes

Release stress tests
--------------------

These directed-random tests drive the concurrent activities of the block together, in the combinations that the tests above reach only one at a time. Each is checked by the reference model, the channel and pipeline checkers and the watchdog, and each ends with a read-back of every written dword. The home holds back the credits of one channel at a time with the testbench knobs ``hold_req_credits``, ``hold_srsp_credits`` and ``hold_ack_credits``. The Status column gives the result of seeds 1 to 20 of each test on the default, noamo and nofilter builds, not of a whole ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus
     - Status
   * - ``release_flush_storm``
     - FLUSH or POWER_DOWN written after 30 to 150 cycles of held REQ credits, so that misses wait and the victim buffer is full, with peers asking for the lines and a snoop of every eviction. The core is paused or keeps issuing, the credits come back up to 300 cycles after the command, and the memory image is compared after each paused walk
     - passes
   * - ``release_flush_starve``
     - FLUSH or POWER_DOWN written after 20 to 200 cycles of held ACK or SRSP credits, with peers and snoops of evictions, and the credits released up to 300 cycles after the command
     - passes. It first failed on 4, 2 and 4 of the 20 seeds of the default, noamo and nofilter builds: in the SRSP rounds a snoop that waited for credits met the walk's eviction of its line, as in ``release_starve_srsp``, and one ACK round showed the reuse of an MSHR ID of ``release_starve_ack``. Detach always waited for the held ACKs
   * - ``release_snoop_held_srsp``
     - the directed form of that snoop: a data answer uses up the 8 SRSP credits, the home holds them, a SnpInvalid or SnpShared of a line in E or M arrives, and five store misses to its set evict it and refill its way before the credits come back about 400 cycles later
     - passes. It first failed on every build. On the default and noamo builds every round answered with the data of the refilling line and invalidated or downgraded that line, so the store to the invalidated line was lost. On the nofilter build the rounds on M lines answered with data for a line that had been written back and acknowledged over 300 cycles earlier, because the victim entry stayed locked during the wait. The snoop controller now reads the duplicate tags again after the wait and locks a victim entry only while an op or a stream needs it
   * - ``release_snoop_lifecycle``
     - peers on three crowded sets, with the home snooping the cache on every request for a shared line as an inexact directory would, grants delayed by up to 200 cycles, and load misses with merged stores under Shared and exclusive fills, so that snoops find lines waiting in an MSHR, being installed, being upgraded and waiting in the victim buffer
     - passes
   * - ``release_atomic_evict``
     - AMOs, LR/SC pairs, loads and stores on two sets of eight lines each, two of them atomic, with peers and held REQ credits, so that the atomics meet evictions and snoops of their own lines
     - passes
   * - ``release_starve_req``
     - REQ credits held for 300 to 1,500 cycles at a time, with 9 to 12 credits, while the core issues 2,000 accesses and peers snoop
     - passes
   * - ``release_starve_srsp``
     - the same with SRSP credits held
     - passes. It first failed on every seed of every build, for the reason given under ``release_snoop_held_srsp``
   * - ``release_starve_ack``
     - the same with ACK credits held, with 1 or 2 ACK credits
     - passes. It first failed on 18, 17 and 20 of the 20 seeds of the default, noamo and nofilter builds, because an MSHR ID was sent again while two Fills on it waited for their ACKs (one for an ACK credit, one held for an LR), above the two open grants per ID that the *Bushbaby-L1D interface specification* then allowed. The home matches ACKs by line address, so the specification (Fabric port, ACK) now allows three, and the home model checks that bound
   * - ``release_mshr_fence``
     - 8 misses with 4 merged loads and stores each, 10 more stores to their lines, a FENCE, 8 more accesses and a second FENCE, with some lines held by peers first and snooped while the misses wait. Each FENCE must answer after every older access, and a peer's read after the last one must see every store
     - passes
   * - ``release_dirty_conflicts``
     - 4 to 8 back-to-back misses into a set of 4 dirty lines, some of them left in O by a peer's read, with peers asking for those lines 0 to 60 cycles later and REQ credits held in some rounds
     - passes

Home node review
----------------

The home node's documents were reviewed by a reviewer who had no part in the design and read only the requirements and the specifications. The Murphi models, the proofs and the random tests found further cases while the RTL was brought up. The first seven rows were found by the models, the proofs and the tests, the rest by the review. Each row gives the case, the fix and the test or run that covers it, and the Status column gives the result of the last ``make test`` run, or of ``make model`` and ``make formal`` where those cover the row. The *Home node protocol model* lists the cases that the protocol model found in the endpoint reset, Detach and Attach handling.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - A slot removed the snooped caches from the snoop filter at its lookup. A cache that had sent a WriteBackDirty of the line before it saw the snoop then found itself unrecorded when the writeback was applied, so the writeback was discarded, while the cache answered the snoop Invalid from an empty victim entry. The requester was filled from stale memory.
     - data corruption
     - A delta removes a snooped cache only after that cache has started its answer.
     - ``race_writeback_snoop_removal`` (WriteBackDirty from M and EvictClean from E, 28 offsets), ``random`` seeds
     - passes
   * - 2
     - A lookup found a cache as the only holder, and that cache's EvictClean emptied the entry before the slot's grant was recorded. The way was freed, the slot's delta found no way, and the new owner was never recorded.
     - data corruption
     - The engine shows the snoop filter the lines its slots will add a holder to, and an eviction that empties such a line leaves its way reserved. The pipeline model found the same case.
     - ``race_evict_last_holder`` (40 offsets), the pipeline model's copy with the rule turned off
     - passes
   * - 3
     - A requester reused its transaction ID right after its answer while the slot still waited for its memory write. The table still held the ID's entry and dropped the new request as a duplicate.
     - hang
     - The last flit of an answer waits until the memory write has left on W, the deltas are applied and the ACK-wait table has room, so the slot ends in the next cycle.
     - ``txn_reuse_after_answer`` (ReadShared from InvalidData, AtomicUncached, WriteUnique and ReadOnce, with W held)
     - passes
   * - 4
     - The ACK of a Fill arrived while the slot still wrote memory. It matched no ACK-wait entry, and the entry that the slot then took was never freed, so the line stayed locked.
     - deadlock
     - An ACK that matches a busy slot by cache and line is taken by the slot, which then ends without an ACK-wait entry. Found by the pipeline model.
     - the pipeline model's copy with the rule turned off, ``random_held_acks``
     - passes
   * - 5
     - A header that entered the table in the cycle in which the last request of its line ended recorded a dependency on that request that was never cleared.
     - hang
     - The dependency row of an entering header leaves out the entries that end in that cycle. Found by the pipeline model.
     - the pipeline model's copy with the rule turned off
     - passes
   * - 6
     - A slot pushed its memory write before its delta. A WriteBackDirty of the line that entered its eviction queue in that cycle, one cycle before the queue shows it, was applied ahead of the slot's delta, found its cache still recorded and was written after the slot's merged line.
     - data corruption
     - A slot pushes its memory write only after its delta, and engine deltas go ahead of eviction deltas.
     - ``random_io_mix`` seed 47 (kept in the list as seed 3 of the variant's soak), ``writeback_crossing_merge``
     - passes
   * - 7
     - A writeback line kept through an endpoint reset and freed in the first cycle of the next link session lost its 8 REQ credits, because the returns of that cycle were not counted.
     - lost credits
     - The freed line's credits are counted from the first cycle of a session. Found by the cache port proof.
     - ``make formal`` (``bb_home_cache_port``, unbounded)
     - passes
   * - 8
     - A memory error on a later beat of a Fill that streams from memory leaves the earlier flits sent without ``err``, so the Fill cannot carry one error flag on every flit.
     - data corruption with a memory that reports errors late
     - A Fill is an error fill when any of its flits has ``err``. Its flits carry ``err`` as the Memory port section of the home interface specification gives, a second delta takes the requester out of the snoop filter again, and the cache installs nothing and answers what still waits with ``err``.
     - ``read_error_beat`` (error on beat 0 of a streamed Fill, on beat 5 of a streamed Fill, on beat 0 of a Fill from the line buffer), ``read_error_late_buffered`` (error on beat 5 of a Fill from the line buffer, which the first version of the fix missed), ``read_error_late_streamed``, ``sys_read_error_late``, and ``fill_error_partial`` of the L1D
     - passes
   * - 9
     - DetachAck could leave while a snoop sent before the Detach was still unanswered, and the cache may stop its clock on DetachAck.
     - deadlock
     - A Detach at the head of the eviction FIFO marks its cache detached, and DetachAck waits until the cache is marked detached and its snoop sequencer has no snoop open, queued or being issued. The first fix waited for an open or queued snoop only, so a snoop issued in the cycle in which the Detach reached the head could leave with the DetachAck.
     - ``detach_snoop_cross`` (58 answer delays, before and after the Detach reaches the home), ``detach_ack_snoop_race`` (the ReadUnique, the EvictClean and the Detach swept cycle by cycle), the protocol model's check that a detached cache has no snoop to answer (``make model``), and a check in every test that no DetachAck arrives while a snoop is unanswered or in the cycle of a snoop
     - passes
   * - 10
     - When every way of a set is taken by lines that no cache evicts, a request that needs an entry in that set waits for ever.
     - hang
     - Back-invalidation of a way chosen by a per-set victim pointer (see the Back-invalidation and endpoint reset review). The request gives up its slot and waits for the back-invalidation.
     - ``random_set_conflict``, ``back_invalidate_stride``, ``random_back_invalidate``, the system test ``sys_set_conflict`` (the 32 KiB stride on four L1Ds)
     - passes
   * - 11
     - With one IORSP credit and a stalled I/O agent, 8 ReadOnce requests could hold every slot while they waited for credits, and the caches could not proceed.
     - deadlock
     - The I/O port holds at most 4 slots.
     - ``io_credit_starve`` (IORSP credits held for 200 cycles with five I/O requests waiting, the caches still filling)
     - passes
   * - 12
     - The ACK-wait table could be full when a slot ended, and the text did not say what then happens to a reused transaction ID.
     - hang
     - The last flit of a Fill or UpgradeGrant waits until the ACK-wait table has room for every slot, so the slot always ends in the next cycle (row 3).
     - ``random_held_acks``
     - passes
   * - 13
     - The documents did not say how a reserved way is released after an error fill, whether a failed read of a partial WriteUnique or an AtomicUncached writes memory, whether eviction deltas see the detached mask, or that a forwarded way's tag is compared again.
     - documentation gap
     - The error answer's delta removes the requester and frees a reserved way, nothing is written after a failed read, eviction deltas are never masked, and D2 compares forwarded tags again. All are now stated.
     - ``mem_read_error``, ``read_error_beat``, ``atomic``
     - passes
   * - 14
     - The REQ to AR and REQ to SNP budgets of 6 cycles assumed a bypass of the table's FIFO that the documents did not describe, and three targets were given without their conditions.
     - target miss in the documents
     - The bypass and the admission order are now described, and the targets name their conditions.
     - ``latency_req_ar``, ``latency_snoop``
     - passes
   * - 15
     - The outcome table said that a request and an eviction of one line from one cache cannot meet, and gave only one order of a writeback crossing a snoop.
     - documentation gap
     - Both rows now give every order.
     - ``writeback_crossing``, ``race_writeback_snoop_removal``
     - passes

Findings on the home node plan
------------------------------

The plan of the home node was reviewed before the RTL, and five faults (H1 to H5) were fixed in the plan. The table gives each case as it applies to this design, the fix that the RTL carries and its directed test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - H1
     - A writeback of X is acknowledged while its data still waits, and an I/O WriteUnique or an Upgrade over an O owner's writeback merges newer data and hands it to memory first. Memory ends with the older line.
     - data corruption
     - Every memory write is decided at one point with its data already in the home and enters the decided-write queue in that order. AW and W follow that order, and a read or a second write of a line waits for the first write's B.
     - ``h1_write_order`` (W held low, a writeback of X racing an I/O WriteUnique and an Upgrade of X), ``writeback_crossing_merge``
     - passes
   * - H2
     - A writeback is acknowledged at its header and its data then lost by an endpoint reset of its cache, so memory keeps the old line and nothing reports it.
     - data loss
     - A WriteBackDirty enters the eviction queue, and gets its EvictAck, only with all eight data flits in the port's staging buffer, and one in the queue is kept through the reset. One that has not entered the queue is dropped and its line stays recorded to the cache, so the scrub counts it in LINE_LOST.
     - ``endpoint_reset_writeback_staging`` (a complete writeback in staging, one cut after the header and three data flits)
     - passes
   * - H3
     - A holds X in O and C in S. B's ReadShared snoops A and A's link falls before it answers. The snoop counts as Invalid, B gets memory's older line while C keeps the newer one.
     - data corruption
     - A snoop to the recorded owner that ends by an endpoint reset, and a lookup that finds the owner reset or marked lost, make the slot send SnpInvalid to every other holder and read memory only after their answers. The line counts once in LINE_LOST.
     - ``endpoint_reset_owner_lost`` (ReadShared and I/O ReadOnce), ``attach_scrub``, the protocol model with an endpoint reset
     - passes
   * - H4
     - A snoop queued behind another slot's snoop in a cache's sequencer survives that cache's reset or Detach, and then waits for ever for its credit or reaches a cache whose clock is stopped.
     - deadlock
     - On Detach and on an endpoint reset every queued snoop of that cache ends as answered Invalid, marked as a loss after a reset, so H3 applies where the cache owned the line.
     - ``endpoint_reset_queued_snoops`` (two queued snoops, then Detach, then a long endpoint reset)
     - passes
   * - H5
     - Four caches flush at once and their 16 eviction headers queue for a directory that takes one update every two cycles, so the last EvictAck comes about 32 cycles late.
     - late EvictAck
     - Headers take a path of their own, the eviction queues acknowledge at entry, and the snoop filter takes one read-modify-write every cycle.
     - ``evict_ack_flush`` (worst EvictAck reported), the EvictAck bound of 24 cycles checked in every test
     - passes

Back-invalidation and endpoint reset review
-------------------------------------------

The back-invalidation and the endpoint-reset design were reviewed before their RTL by a reviewer who read only the requirements and the documents, and the protocol model was extended with both. The first row comes from the model, the others from the review.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 16
     - A back-invalidation took cache 1's InvalidData, then cache 1 detached and attached again at once. The scrub found cache 1 still recorded as owner, because the slot's delta was not yet applied, and counted a line in LINE_LOST that was not lost.
     - wrong count
     - The scrub starts only once every transaction that was in progress at the Attach has ended. Later transactions see the cache masked and never snoop it.
     - the protocol model (Detach and reset configurations)
     - passes
   * - 17
     - After a requester's reset, its corrective delta cleared the owner although the owner was another cache (w in O had answered OwnedData), so w's dirty line was recorded as clean.
     - data corruption
     - The corrective delta removes the requester and clears the owner only when its first delta made the requester the owner.
     - an engine assertion that the corrective delta keeps an owner the first delta kept, checked in every test; ``random_endpoint_reset`` and ``endpoint_reset_requester`` (not shown to reach the OwnedData case)
     - passes
   * - 18
     - A request waited on all four back-invalidation entries while one of them waited behind that request on the same line.
     - deadlock
     - A back-invalidation waits only for the transactions of its line that are in a slot. A request that gives its slot back leaves every back-invalidation's row, and parked requests of the line wait behind it.
     - ``random_back_invalidate``, ``back_invalidate_stride``
     - passes
   * - 19
     - A scrub emptied a way whose line a slot was about to grant. The way was freed and taken by another line, and the grant was never recorded.
     - data corruption
     - A scrub that empties a line held by a slot leaves the way reserved, as an eviction does.
     - the snoop filter's held-way assertion, checked in every test; ``random_endpoint_reset`` and ``attach_scrub`` (not shown to reach the case)
     - passes
   * - 20
     - Lines held only by caches that stay in reset cannot be freed, because their presence bits are masked, so a full set of such lines is back-invalidated again and again.
     - livelock
     - A back-invalidation's delta removes every presence bit, masked or not, and BACK_INVALIDATE counts only entries that were freed.
     - ``random_back_invalidate``
     - passes
   * - 21
     - One scrub op clears several ways of a set, and forwarding that carried one way per write would bring a cleared bit back.
     - data corruption
     - The write data of the snoop filter and its two forwarding records are kept per way.
     - ``attach_scrub``, ``random_endpoint_reset``, the snoop filter's forwarding assertions
     - passes
   * - 22
     - The specification did not say what happens to a complete writeback whose header has not yet entered the eviction queue at the reset, to a Fill whose last flit is dropped by the reset, or to a walk cut by a second reset.
     - documentation gap
     - The Endpoint reset section of the interface specification now gives each outcome.
     - ``endpoint_reset_writeback_staging``, ``random_endpoint_reset``
     - passes

Review of the Detach, DAT and read-error rules
-----------------------------------------------

The rules for power-down ready, the DetachAck, DAT that arrives before its request, a Fill that fails on a later flit and a reset of one block while its link partner keeps running were reviewed again from the requirements and the two specifications alone. The reviewer's cases are below. The Status column gives the result of the tests on the default, noamo and nofilter builds where they apply.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1
     - The home specification put ``err`` on every Fill flit that leaves in or after the cycle of a failed R beat. A flit that leaves in that cycle or the next was loaded into the output flops before the beat arrived, so no design can meet the rule within the 2-cycle R to DAT figure.
     - unclear specification
     - Every flit that leaves from the second cycle after the failed beat carries ``err`` with zero data, the failed beat's own flit included, and a flit that leaves earlier carries the data of an OKAY beat.
     - ``read_error_late_streamed``, ``read_error_beat``, the engine checker's failed-Fill assertions
     - passes
   * - R2
     - A snoop arrives one cycle before the DetachAck and, without the duplicate tags, is answered two cycles after it. Power-down ready must wait for that answer, and the snoop must not count as one while detached.
     - hang with another home
     - Power-down ready needs the snoop controller idle, no SNP flit arriving and the SRSP output register empty. The detached flag that sets SNOOP_DETACHED is read in the SNP arrival cycle.
     - ``power_down_snoop_crossing`` (snoops up to three cycles before the Detach and in its cycle, SRSP credits held back or returned late)
     - passes
   * - R3
     - The output clamp of a powered-off block is released after ``rst_ni`` rises. The block then returns its SNP and DAT credits into the clamp and never gets its AttachAck.
     - hang
     - The specification asks you to release the clamp while ``rst_ni`` is still low.
     - none, a rule for the integrator
     - not applicable
   * - R4
     - The I/O agent sends a WriteUnique header and three data flits, then a ReadOnce. The specification gave no outcome.
     - data corruption after a protocol error of the agent
     - Not fixed. The Errors table of the home specification now says that the staging buffer takes the next data flits of the port as the missing beats, and the README lists it.
     - none
     - open
   * - R5
     - A writeback line is freed in the cycle between the release of a cache's reset and its link-up, and the credit pulse for it would be counted on top of the initial credits.
     - unclear specification
     - The Endpoint reset section of the home interface specification gives the cycles in which the home sends no credit pulse on a port whose link-up input is low. The credits of that line are part of the initial credits.
     - the cache agents' check that no credit returns while the link-up is low, in every home test
     - passes
   * - R6
     - A load is accepted and an APB access is open when ``rst_ni`` is asserted. The load never responds and the APB access never ends.
     - unclear specification
     - The specification asks you to reset the core and the APB requester with the block.
     - none, a rule for the integrator
     - not applicable
   * - R7
     - An SC accepted one cycle before a SnpInvalid of its line arrives is performed first, while the Outcomes table said that the snoop goes first for an atomic in progress.
     - unclear specification
     - The row now says that an atomic accepted after the SNP arrival cycle is performed after the snoop, and one accepted in or before that cycle may take effect before it.
     - none new
     - not applicable
   * - R8
     - A load whose dword came in a good flit is answered late, and the failing flit of its Fill arrives before the answer. The ports cannot show whether it was answered.
     - unclear specification
     - Such a load may return its dword or ``err``, and both are correct. An LR is answered only after the install, so it is no longer named there.
     - ``fill_error_partial``
     - passes
   * - R9
     - The home returns ACK credits 40 cycles after each ACK, and the ACK held for an LR waits for a credit past the 34 cycles given for the hold.
     - unclear specification
     - The bound of 34 cycles after the LR's response holds when an ACK credit is there.
     - none
     - not applicable
   * - R10
     - The architecture counted every Fill flit in FILL_FLIT, while the register page counts only flits taken by a waiting MSHR.
     - wrong report
     - The architecture's event table now matches the register page, which is what the design counts.
     - ``dat_before_request`` (FILL_FLIT unchanged by stray flits)
     - passes

Review of the reset of one L1D while the home runs
---------------------------------------------------

The rules for a reset of one L1D while the home keeps running, and the port budget that times it, were reviewed from the requirements, the two specifications, the architecture, the layout guide and the SDC alone. The first version cleared the flops of the L1D's outputs from ``rst_ni`` through a gate with the synchronizer's output and timed the assertion through the asynchronous clears. The review's second case replaced it with gates at the control outputs.

.. list-table::
   :header-rows: 1
   :widths: 4 30 11 29 16 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - Q1
     - The home drives a DAT flit to its pin 7 ns after the edge and passes its output delay of 3.75 ns, while the L1D times that input from 3.75 ns. Both sign-offs pass a path that takes 15 ns.
     - sign-off passes a real failure
     - The home's cache-port and I/O-port outputs get an output delay of 8.75 ns, so they must arrive within the 3.75 ns that the L1D assumes. The home specification states both figures.
     - the SDC, timed on the home after its clock tree
     - missed by 1.82 ns after the clock tree, listed in the README
   * - Q2
     - With the clears of the output flops on the fast reset, the path from ``rst_ni`` to a pin passes a net of a few hundred loads, the clear and the flop's path to the pin, about 10.2 ns against 8.75 ns, and the flow's repair cannot see it because the clear arcs are off.
     - sign-off fails late
     - Each control output is ANDed at the top with ``rst_out_no`` of the synchronizer, an ordinary path from an input to an output that every step of the flow times and repairs. The flops stay on the synchronized reset.
     - ``make pnr`` (reset-path slack of the L1D)
     - +3.96 ns on the routed whole L1D
   * - Q3
     - The port budget gives the whole cycle to the two blocks of a link, so a wire between them, clock skew or the output clamp of a powered-off L1D makes the partner miss setup or hold.
     - sign-off passes a real failure
     - Not fixed. The layout guide says that the budget leaves nothing between the blocks and that the integrator times that path at the top level. The README lists it.
     - none
     - open
   * - Q4
     - The home is reset in the middle of an AXI write burst while the memory keeps running. The memory takes the next burst's data as the rest of the cut burst.
     - data corruption
     - The home specification asks you to reset the memory's side of the AXI port and the APB requester with the home.
     - none, a rule for the integrator
     - not applicable
   * - Q5
     - The APB requester reset with one L1D is a bridge that other cores also use, so their accesses are cut off.
     - unclear specification
     - Not changed. The specification asks you to reset the APB requester with the block, which an integrator with a shared bridge cannot do. The README lists it.
     - none
     - open
   * - Q6
     - ``l1d_irq_o`` and ``l1d_pwr_down_ready_o`` fall late in the cycle in which ``rst_ni`` falls, and their receivers are not reset.
     - unclear specification
     - The Reset section names the gated outputs, says that they change within 8.75 ns of the edge in that cycle, and asks a receiver that keeps running to take them with that input delay.
     - none, a rule for the integrator
     - not applicable
   * - Q7
     - A flit or credit pulse that the L1D raised at the edge before ``rst_ni`` falls is withdrawn in the same cycle, and the specifications did not say whether it counts. A cache reset some cycles after the home would see the home's outputs fall while it runs.
     - unclear specification
     - The Reset section says that such a flit or pulse is never taken, and that a cache's ``rst_ni`` falls in the same cycle as the home's or earlier.
     - the testbenches' reset tests, which assert ``rst_ni`` between edges
     - passes
   * - Q8
     - A credit pulse in the first cycle in which both link-up levels are high could be dropped by a receiver that counts from a registered link-up.
     - hang with another partner
     - The Fabric port section says that the first initial credit leaves no earlier than the cycle after both link-up levels are high, and that a pulse counts in every cycle in which its sender's link-up is high, which is what both blocks do.
     - the link-up tests of the home and the L1D
     - passes
