Home directory pipeline model
=============================

The snoop filter of the Bushbaby home applies lookups, completion deltas and eviction deltas to one directory entry after another, in a three-stage pipeline that never stalls for a same-set hazard. The request table, the engine slots, the eviction queue and the memory port decide around it when each of these operations may start. The Murphi model ``dv/model/bb_home_pipeline.m`` checks this machinery cycle by cycle with rumur.

What the model contains
-----------------------

One rule is one clock cycle. In it, D2 merges the last two writes over its entries, decides and writes. D0 then picks the next op and reads the macros, the engine takes its responses and pushes one delta and one memory write, the eviction path takes its response, drains one entry and queues a header, the memory port moves its writes and issues one read, and the request table takes its ACKs, enters a header and admits one candidate. Every register is then updated. The caches and the memory are separate rules that load an input register between two cycles, so their latencies are nondeterministic.

=========================== ===============================================================================
Part                        Modelled as
=========================== ===============================================================================
Request table               entries with a dependency row recorded at entry, a header bypassed into its entry and admitted in the same cycle, the lock against the ACK-wait table and the queued evictions, one admission per cycle into the lowest free slot, retry on a full set
ACK-wait table              one bit per cache and line, with its flop ready at ``SLOT_COUNT`` free entries
Directory input queues      two entries each with a flop ready at two free entries, deltas before evictions before lookups, an empty chosen queue bypassed
D0, D1, D2                  the macro read in D0, the hit vector in D1, the merge of the last two writes (newest wins) with the hit recomputed for forwarded ways, the decision and the write in D2, the responses in flops in the cycle after D2
Read during a write         the way written at the same edge reads one of four values (old, new, free, or a spurious hit on the line held by every cache)
Lookup                      hit on a valid or reserved way, else the lowest free way written reserved, else full
Engine slot                 ReadShared and ReadUnique with the actions of the design for every directory state and snoop answer, a read at the lookup response or after the snoop, a memory write for InvalidData that grants no M, one delta and one write pushed per cycle, neither while an eviction of the line is queued, the end after the delta is applied and the write sent
Eviction path               one queue entry per cache, visible from the cycle after entry until its response, the drain into the directory, the memory write of a WriteBackDirty that was recorded
Memory port                 pending reads issued one per cycle with the same-cycle bypass, held while a write of the line is queued, in W or waiting for B, or an eviction of the line is queued, writes in queue order with one burst on W
Caches                      requests for lines they do not hold, an EvictClean or WriteBackDirty of a line they hold, an ACK for every Fill, snoop answers that match what they hold
=========================== ===============================================================================

The model checks the following properties.

* The entries merged in D2 equal the macros with every earlier write applied, and so does the hit vector. This is checked for every op, which shows that a lookup never reads a stale entry.
* A lookup reads the reference entry of its line, except for the bits of a cache whose eviction of the line is queued and may not have been applied yet.
* A line with no slot, no queued eviction and no op in the directory holds the reference entry. The reference is updated when a delta is pushed and when an eviction enters the queue, which is the order in which the design says they take effect.
* An eviction records a holder exactly when the reference did at its entry.
* An admission finds no other request of its line in a slot or waiting for its ACK.
* A memory read is issued with no write of its line queued, pushed in the same cycle or decided by a slot, and with no eviction of the line queued.
* No directory input queue and no memory write queue overflows, and an ACK always matches an entry.
* From every state, the model can reach a state in which every request and eviction is complete, or in which the remaining requests retry on a set that is full of lines held by caches.

The last property allows the retry without end because back-invalidation is not yet part of the design. A cache that never gives up a line keeps a request for a third line retrying.

Size
----

================== ======= ===========================================================
Constant           Value   Meaning
================== ======= ===========================================================
``CACHE_COUNT``    2       caches (a scalarset)
``LINE_COUNT``     3       lines, all in the one modelled set (a scalarset)
``WAY_COUNT``      2       ways of the set
``ENTRY_COUNT``    3       request table entries
``SLOT_COUNT``     2       engine slots
``QUEUE_DEPTH``    2       entries of each directory input queue
``ACK_WAITS``      3       ACK-wait entries
``WRITE_DEPTH``    3       memory write queue entries
``REQUEST_OPS``    2       requests in one run
``EVICT_OPS``      1       evictions in one run
================== ======= ===========================================================

The clear walk is taken as done at the start. The I/O port, Upgrade, AtomicUncached, Detach, Attach, read errors, endpoint reset and the SCRUB op are not modelled, and every eviction queue has one entry per cache.

``make model`` runs the model twice. The first run uses the values in the table and explores 53,416 states, firing 415,538 rules in 27 s on 2 threads, liveness included. The second run has three requests and no eviction (``REQUEST_OPS`` 3, ``EVICT_OPS`` 0), which fills the set and retries, and explores 198,116 states, firing 1,453,207 rules in 72 s. The cover of an eviction that keeps a way reserved cannot be hit without an eviction, so the target deletes it from that copy. Three requests with one eviction grew past 2,030,000 states within the 600 s limit and were stopped. In the first run the set is never full, so its cover is written to count as hit there.

Rules the model applies
-----------------------

Three rules are needed for the model to pass that the design does not yet state. Each has a constant in the model, and a copy with the constant set to false shows the case below.

Eviction of the last holder during a request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``EVICT_KEEPS_WAY`` false the run fails after 1,140 states with the assertion that a completion delta finds no way for its line.

#. Cache 1 holds line A in E, recorded as the only holder and owner. Its ACK frees the lock of A.
#. In cycle N the ReadUnique of cache 0 for A is admitted, and the EvictClean of A by cache 1 enters the eviction queue.
#. In cycle N+3 the lookup reaches D2 and hits the way of A with cache 1 as owner. The eviction op follows it into the pipeline and in cycle N+4 removes cache 1, so the way ends with no holder and is freed.
#. The slot snoops cache 1, which answers from its victim buffer. The delta (remove 1, add 0, owner 0) is pushed in cycle N+6, after the eviction has been applied, and in D2 it finds no way. The delta is dropped, and cache 0 holds A in M with no record in the directory.

A ReadShared that finds a sharer which then evicts ends the same way. The model applies this rule: an eviction delta that leaves a way with no holder writes the way reserved instead of free when a lookup of the line has answered and its delta has not yet been sent. The directory can keep this as one line register per slot, set by the lookup response and cleared when the slot's delta enters D0. The delta treats a reserved way as unowned, so a delta that keeps the owner records none.

ACK ahead of the end of its slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``EARLY_ACK`` false the run fails after 112 states with an ACK that matches nothing. The caches of the model return their ACK in the cycle after the Fill is sent, which makes the counterexample short, but the following case fails with any cache latency.

#. A ReadShared of cache 0 for line A finds cache 1 as owner. Cache 1 answers InvalidData, so the slot writes the line to memory and fills cache 0 from the snoop data.
#. In cycle N the slot pushes its delta and sends the Fill after it. The write waits in the memory write queue behind other writes.
#. Cache 0 installs the line and returns its ACK. The ACK reaches the request table while the slot still waits for the last W beat of its write, so no ACK-wait entry exists yet.
#. The ACK is a protocol error and is dropped. When the slot ends, its ACK-wait entry is taken and never freed, so no request for A is admitted again.

The model applies this rule: an ACK that matches no ACK-wait entry but matches an admitted entry of the same cache and line marks that entry, and the slot end of a marked entry takes no ACK-wait entry and releases the lock. Sending the Fill only at the slot end would also avoid the case, but it would break the target of at most 3 cycles from the last SRSP data flit to the first Fill flit.

Header in the cycle its line ends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``ROW_DROPS_DONE`` false the liveness property fails after 53,566 states.

#. In cycle N the slot of the request in entry 0 for line A ends, which frees entry 0 and clears column 0 of every dependency row.
#. In the same cycle a header of another cache for A enters entry 1. Entry 0 is still valid in that cycle, so bit 0 of the new row is set, and the column clear does not reach the row being written.
#. Entry 0 stays free, bit 0 is never cleared, and the request in entry 1 is never admitted.

The model applies this rule: the row written for an entering header leaves out the entries whose slot ends in the same cycle. The header must still not be admitted in that cycle, because the ACK-wait entry of the ending slot is visible only in the next cycle. The candidate check of the bypass therefore uses the row with those entries included.

Decisions the specification must state
--------------------------------------

The model had to take the following decisions.

* The round robin of the request table and the eviction drain are modelled as a free choice among the candidates. A header enters the lowest free entry and takes the lowest free slot.
* A slot pushes its delta only after its snoops are answered and its read data is complete, because a read error changes the delta. The Fill leaves after the push.
* The "last two writes" are the last two cycles that wrote, not the last two cycles. A D2 op without a write leaves them unchanged.
* An eviction delta clears owned only when the cache's presence bit is set and it is the owner, so that a reserved way keeps its reservation.
* An engine delta and an eviction entering the queue in the same cycle take effect in that order, because the engine delta reaches the directory first and has priority.
* The eviction path frees an entry in the cycle of its directory response, and the memory port sees the write that the response pushes from the next cycle on, which is also the first cycle in which the entry is no longer visible.
* A slot ends in the cycle after the pulse for its last W beat.
* A dirty victim answers a snoop with InvalidData until its WriteBackDirty is queued. Otherwise a read after a snoop answered Invalid could be issued in the cycle in which the WriteBackDirty enters the queue, before the memory port can see it.

How to run it
-------------

``make model`` runs both copies of this model after the Bushbaby-L1D models, with the following commands.

.. code-block:: sh

   rumur dv/model/bb_home_pipeline.m --threads 2 --deadlock-detection off \
       --output build/model/home_pipeline.c
   cc -O2 -mcx16 -o build/model/home_pipeline build/model/home_pipeline.c -lpthread
   ulimit -t 600 && build/model/home_pipeline
   sed -e 's/^  REQUEST_OPS: 2;$/  REQUEST_OPS: 3;/' -e 's/^  EVICT_OPS: 1;$/  EVICT_OPS: 0;/' \
       -e '/cover true "eviction leaves the way reserved for a slot";/d' \
       dv/model/bb_home_pipeline.m > build/model/home_pipeline3.m
   rumur build/model/home_pipeline3.m --threads 2 --deadlock-detection off \
       --output build/model/home_pipeline3.c
   cc -O2 -mcx16 -o build/model/home_pipeline3 build/model/home_pipeline3.c -lpthread
   ulimit -t 600 && build/model/home_pipeline3

Deadlock detection is off because the clock rule always fires. Progress is checked by the liveness property instead. To see one of the cases above, set its constant to false in a copy in the build folder and run the copy the same way.
