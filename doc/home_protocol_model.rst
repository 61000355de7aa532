Home node protocol model
========================

The message protocol of the home node ``bb_home`` is checked with a Murphi model in ``dv/model/bb_home_protocol.m``. rumur turns the model into a C program that visits every reachable state of two caches, the I/O port and one home that share two line addresses and a snoop filter of one way. It stops at the first broken invariant, failed assertion, unexpected message or deadlock, and prints the shortest sequence of steps that leads there.

The model works on whole messages, as the Bushbaby-L1D protocol model does. It has no flits, cycles or latency bounds. Each message, queue entry and directory update is one step, and any enabled step can happen next.

Contents
--------

Each cache behaves as the Bushbaby-L1D interface specification (Fabric port) says. It has the following state.

* The MOESI state and data of each line, with room for one valid line at a time.
* One MSHR for ReadShared, ReadUnique or Upgrade (from S or O), with the fill held until a way is free, and an ACK sent when the MSHR retires. The ACK can stay in its channel for any time, which stands for a held ACK.
* One victim entry that answers snoops until its EvictAck. An M or O line leaves with WriteBackDirty and an E or S line with EvictClean.
* A power state. An empty cache sends Detach, and a detached one sends Attach. A cache that has been reset sends Attach once the home returns its REQ credits.
* One snoop at a time (SNP credit 1).

The I/O port has one request at a time, ReadOnce or WriteUnique. A WriteUnique is full or partial, and a partial one needs the current line.

The home has the following state.

* One directory way holding one line with its owner and a presence bit per cache. The owner's presence bit can be clear while the owner is still recorded, which marks the entry lost.
* Back-invalidation of a full set. A request that gives a cache a line it does not record needs the way. When the way holds the other line, the request is admitted and waits. A back-invalidation of the other line starts once that line is unlocked, and the request looks up again when the way is free. If another request has taken the way first, the back-invalidation runs again.
* One transaction per line, which is the line lock. A request is admitted only when its line has no active transaction, no grant waiting for its ACK and no queued eviction. A parked request stands for the request table.
* A snoop sequencer per cache, with one snoop outstanding per cache.
* An eviction queue per cache. A WriteBackDirty or EvictClean is acknowledged when it enters the queue, and its delta is applied later.
* A staging buffer per cache. A cache can start a WriteBackDirty only while its staging buffer is free, because the REQ credits of the data flits return only when the line has been written or discarded.
* A decided-write queue, drained to memory in order.
* Per port, the attached, detached or reset state, a pending scrub and a waiting Attach.

Requests are served as follows. A ReadShared snoops only a recorded owner (SnpShared). A ReadUnique and an Upgrade snoop every other holder (SnpInvalid). A ReadOnce snoops the owner with SnpShared and records nothing. A WriteUnique snoops every holder with SnpInvalid and frees the way. The slot collects every response, then applies the responses to the directory, then reads memory if it still has no data, then answers. An Upgrade from a recorded holder gets UpgradeGrant. Every other cache request gets a Fill, granted E or S for ReadShared and E or M for ReadUnique and Upgrade.

Detach, Attach and an endpoint reset of a cache follow the *Bushbaby home node interface specification*, section Endpoint reset. A reset clears the cache, every channel of that port and the home's end of the port in one step. It drops a WriteBackDirty still in the channel (one cut short), drops the cache's parked request and releases its open grant. Its outstanding and queued snoops end as answered Invalid with a mark that the cache lost its lines. Its transactions in progress finish without an answer and record nothing. A complete WriteBackDirty in the eviction queue is kept and written. The cache sends Attach only once none of its old requests is left in the home, which stands for the REQ credits that the home holds back until then.

The home handles a line as lost when the lookup finds its recorded owner reset or the entry marked lost, or when the recorded owner's snoop answer was cut by the reset. The slot then drops any snoop data, sends SnpInvalid to every other holder (the requester of an Upgrade excepted), and reads memory only after their answers. The requester ends as the only holder, and an Upgrade from a recorded sharer gets UpgradeGrant. When the slot removes the owner's presence bit, LINE_LOST counts the line.

The scrub after Attach starts once the port's eviction queue is empty, and it waits while the line of the entry is locked (rule 1). It removes the cache from the entry, frees the entry when no other holder is left, and otherwise leaves it marked lost with the cache as recorded owner. A line that the cache owned with its presence bit set counts in LINE_LOST.

Size
----

The constants at the top of the model set its size.

==================== ======= =====================================================================
Constant             Value   Meaning
==================== ======= =====================================================================
``CACHE_COUNT``      2       caches, a symmetric scalarset
``ADDRESS_COUNT``    2       line addresses, which compete for the one directory way
``STORE_ADDRESSES``  1       lines that caches may store to and the I/O port may use
``VALUE_COUNT``      2       data values, a symmetric scalarset
``CACHE_WAYS``       1       lines a cache can hold at once
``EVICT_DEPTH``      1       entries of each eviction queue
``WRITE_DEPTH``      1       entries of the decided-write queue
``IO_REQUESTS``      0       I/O requests in one run
``RESETS``           0       endpoint resets in one run
``DETACHES``         0       Detach and Attach rounds in one run
``IDLE_EVICTS``      true    a cache may evict any line at any time, else only to make room for a fill
``SCRUB_WAITS``      true    the scrub leaves an entry alone while its line is locked (rule 1 below)
==================== ======= =====================================================================

The second line is only read and evicted, so it can take the way and be back-invalidated but does not double the data states. Fields of a message, entry or transaction that is not in use are undefined, so idle entries do not multiply the states.

The I/O port, the endpoint reset and Detach each add their own states to every entry. With ``IDLE_EVICTS`` false a cache evicts only when a fill waits for its way. With one directory way that never happens, because the back-invalidation that makes room for the fill has already invalidated the cache's other line. Such a run has no evictions at all, and the way is freed only by back-invalidation and WriteUnique. It is small enough to take the reset, Detach and the I/O port together, and it shows that back-invalidation alone lets every request go on. The eviction races with a reset are covered by the runs with ``IDLE_EVICTS`` true. The runs of ``make model`` are listed under Results.

Checks
------

================================================ ===============================================================================================
Check                                            Fails when
================================================ ===============================================================================================
single writer, multiple readers                  a cache holds M or E while the other holds the line, or both hold it dirty
no two caches read different values              two valid copies of a line hold different values, lost lines included
ReadOnce and a cache read different values       a ReadOnce answer differs from a valid copy in a cache
every valid copy holds the latest value          a valid line holds a value other than the latest one written, except for a line counted in LINE_LOST
load hit, ReadOnce, partial WriteUnique          a load, a ReadOnce answer or the line merged by a partial WriteUnique is not the latest value, except for a line counted in LINE_LOST
memory read                                      memory returns a value other than the latest to a slot, except for a line counted in LINE_LOST
data in flight is the latest value               a Fill, a buffered fill, a snoop response with data, data held by a slot, a queued WriteBackDirty from the recorded owner or a dirty victim entry that has not handed its data on holds an older value
memory holds the latest value                    the newest decided write (or memory, when none is queued) is stale while no dirty copy exists, the entry is not lost and the line is not counted in LINE_LOST
memory write decided with a stale value          a write is decided with a value other than the latest
writeback duplicated                             a write is decided for a value that has already been decided for memory
a recorded owner is the only holder              a cache is recorded both as owner and as sharer
LINE_LOST counted for a line that was not lost   LINE_LOST counts a line that no reset took from its owner, or counts it a second time
line lost by a reset left out of LINE_LOST       the AttachAck of a reset cache is sent while a line it lost is still uncounted
unexpected message                               a message arrives in a state that does not expect it, for example an ACK for a line not held for that cache, a snoop response without a snoop, a snoop that overtakes a grant, a read request from a recorded holder or a WriteBackDirty from a recorded sharer
snoop sent to a detached or reset cache          the home sends a snoop to a port that is not attached
a detached cache has no snoop to answer          a cache that has taken DetachAck, and so may stop its clock, still has a snoop to answer or an answer that the home has not taken
slot in use                                      a message is sent into a channel slot that is not empty, or a queue overflows
deadlock                                         no enabled step changes the state (rumur's stuttering check)
progress                                         from some reachable state an MSHR, a victim entry, a line lock (a request waiting for the way included), the I/O request, a cache's attach or detach or the count of a lost line can never finish again (rumur ``liveness``)
cover                                            a lost line, a cut answer of the owner, an entry left marked lost, a count or a full set waiting for a held line is never reached in a run that can reach it
================================================ ===============================================================================================

A line counts as lost when its recorded owner is reset while its presence bit is set, unless the home already has the owner's eviction of the line in the queue or its snoop answer (other than OwnedData) in a slot. Each such line must be counted exactly once, by the slot or by the scrub. The data checks accept an older value of a line only once LINE_LOST has counted it, and only until memory is read for the line, a WriteUnique writes it or an UpgradeGrant leaves the requester's copy as the only one. That value is then the line's latest value.

Running the model
-----------------

Run ``make model``. It needs the Debian package ``rumur``. The target generates each checker in ``build/model_home/``, compiles it with ``-O2 -mcx16`` and runs it with 2 threads under a CPU limit of 600 seconds. A broken check prints its trace and makes the target fail, and so does a run that reaches the limit before it has finished. Each configuration other than the first is made from the model with ``sed``, and ``grep`` checks the changed constants before it is compiled.

To run another size by hand, change the constants the same way, for example:

.. code-block:: sh

   sed -e 's/^  RESETS: 0;$/  RESETS: 1;/' dv/model/bb_home_protocol.m > build/model_home/reset.m
   rumur build/model_home/reset.m --threads 2 --output build/model_home/reset.c
   cc -O2 -mcx16 -o build/model_home/reset build/model_home/reset.c -lpthread
   build/model_home/reset

rumur's liveness check proves that from every reachable state some sequence of steps reaches a state where the property holds. It does not prove that every fair schedule reaches one. With ``IDLE_EVICTS`` false a cache never gives a line up on its own, so the progress checks of those runs show that back-invalidation alone lets every waiting request go on.

Results
-------

The runs below were made with 2 threads on an 8-core machine that was running other builds at the same time, so the times vary by up to a factor of two. Constants that are not listed are at the sizes above.

====================================================================== ========= =========== ===== ==============================================================
Configuration                                                          States    Rules fired Time  Result
====================================================================== ========= =========== ===== ==============================================================
sizes above                                                            843,866   4,028,584   74 s  no error, every cover reached, progress proved
``RESETS`` 1, ``DETACHES`` 1, ``IO_REQUESTS`` 1, ``IDLE_EVICTS`` false 841,298   3,310,213   89 s  no error, every cover reached, progress proved
``RESETS`` 2, ``IDLE_EVICTS`` false                                    74,080    253,736     6 s   no error, every cover reached, progress proved
``RESETS`` 2, ``ADDRESS_COUNT`` 1                                      95,977    386,559     5 s   no error, every cover reached, progress proved
``CACHE_COUNT`` 3, ``RESETS`` 1, ``IDLE_EVICTS`` false                 304,732   1,299,634   49 s  no error, every cover reached, progress proved
``RESETS`` 1                                                           3,857,504 19,504,226  455 s no error, every cover reached, progress proved
``RESETS`` 1, ``DETACHES`` 1, ``IO_REQUESTS`` 1, ``ADDRESS_COUNT`` 1   3,000,213 13,458,972  227 s no error, every cover reached, progress proved
``RESETS`` 2, ``DETACHES`` 1, ``IO_REQUESTS`` 1, ``IDLE_EVICTS`` false 2,100,766 8,899,585   252 s no error, every cover reached, progress proved
``RESETS`` 1, ``SCRUB_WAITS`` false                                    5,497     16,217      1 s   fails, LINE_LOST counted for a line that was not lost (rule 1)
====================================================================== ========= =========== ===== ==============================================================

The first five rows are the runs of ``make model``. The others were run by hand, and the passing ones take four to eight minutes, which is too long for ``make model``. The first five rows and the one-line Detach row were run again after the DetachAck rule (rule 15) was added. The ``RESETS`` 1 row and the row with two resets and Detach were not, so they are results of the model before that rule. The runs with ``DETACHES``, ``WRITE_DEPTH`` or ``IO_REQUESTS`` set to 1 alone at the other sizes above have not been repeated since back-invalidation and the reset handling changed, so they are not results of this model.

The sizes above gave 748,490 states while a request that found the way taken waited outside until the other line was unlocked. Such a request is now admitted and waits in its slot, as the interface specification describes. With the old admission rule the present model still gives 748,490 states, so the reset handling adds no state at these sizes and the new states are those of the waiting requests.

Rules the specification must state
----------------------------------

The following rules are left open by the home node architecture and the interface specification, and were decided for the model. Rules 1, 3 and 15 were found as counterexamples (rule 1 by three different traces) and are needed for the checks to pass. Rule 2 follows from rule 1.

#. A scrub of a port treats a directory entry only while its line is unlocked, as a lookup does. A scrub that removed a cache's record ahead of that cache's queued WriteBackDirty made the home discard the writeback. A scrub that ran while a back-invalidation held the reset owner's InvalidData counted the line in LINE_LOST, although the slot writes that data to memory. Had the slot finished first, the line would not have been counted, so the count depended on the order. The same scrub after a plain Detach counted a line with no reset at all. Set ``SCRUB_WAITS`` to false to see the second trace.
#. A rejoin after Detach runs its scrub only after the port's queued evictions and outstanding snoop responses have been applied. This follows from rule 1.
#. For a ReadShared, an owner that is still recorded counts as a holder even when it has been reset or marked lost, so the requester gets S and not E. The owner's data is dirty, and a requester granted E would drop it with EvictClean.
#. OwnedData that the home took before the owner's reset keeps the owner recorded. The next lookup or the scrub then handles the line as lost.
#. Snoop responses are applied to the directory only once every response of the transaction has arrived and no eviction of the line is queued. A responder that is still recorded as owner, marked lost or not, then decides what happens to its data: OwnedData keeps it as owner, and InvalidData is written to memory unless the requester gets M. A responder that is no longer recorded has had its WriteBackDirty applied, so its data is used for the answer and is not written again.
#. A ReadUnique, and an Upgrade answered with a Fill, is granted M when the data came from a recorded owner's InvalidData, and E when it came from memory or from a responder whose writeback has already been applied.
#. A ReadShared is granted E when no other holder is recorded, and S otherwise. A sharer is not snooped for a ReadShared.
#. A line is handled as lost when the lookup finds its owner reset or the entry marked lost, or when the slot finds that the owner's answer was cut by the reset. Every holder still attached gets SnpInvalid, except the requester of an Upgrade, which then gets UpgradeGrant. The slot clears the owner record and counts the line when the owner's presence bit was still set, so the scrub does not count it again.
#. A snoop completed as Invalid by Detach or by a reset never removes a record ahead of that cache's queued eviction, because it is applied with the other responses (rule 5).
#. The way is freed only when no holder is recorded and no transaction is active on its line. An owner marked lost is not a holder. A way kept by an active transaction cannot be taken by the other line's request.
#. A request that finds the way taken by the other line is admitted and waits. A back-invalidation of the other line starts once that line is unlocked. It locks the line, snoops every attached holder with SnpInvalid, writes the data of the recorded owner and clears the whole entry, masked records included. The waiting request then looks up its own line, and when another request has taken the way first, the back-invalidation runs again.
#. A detached cache's presence bits are masked, and a lookup that still finds a detached cache recorded is an error. Its records are gone by then, because its evictions are applied before any lookup of their lines.
#. A WriteUnique clears the whole entry of its line, masked records included, and a full WriteUnique needs no memory read even after the line was lost.
#. An endpoint reset frees a grant waiting for the reset cache's ACK at once. A transaction whose requester is reset finishes its snoops, writes any data it holds as the only dirty copy and records nothing. The reset cache sends Attach only once all of them have ended.
#. DetachAck is sent only once the home has taken the answer of every snoop to that cache that was sent before the Detach took effect. When the DetachAck was sent at once, a snoop of a transaction that had looked up the line before the cache's EvictClean was applied reached the cache after it had detached, which may then stop its clock with the snoop unanswered.

The RTL meets rule 1 with a barrier rather than a lock check per entry. The scrub of a cache starts only once its eviction queue is empty and every transaction that was in a slot when its Attach reached the head of the header FIFO has ended. Transactions admitted later see the cache masked, so they never snoop it and never hold its data, and a lost line that such a transaction handles is counted by whichever of its delta and the scrub clears the owner's presence bit first.

What the model leaves out
-------------------------

The model is cut to the smallest size at which requests collide and the way is contended. It leaves out the following.

* A second storable line, more ways and more than one set. With one way the two caches together hold at most one line, so ``CACHE_WAYS`` above 1 adds no state. The victim pointer, the choice among reserved ways and the limit of four back-invalidations at a time are not modelled.
* More than one MSHR and victim entry per cache, more than one I/O request at a time, the eight-slot limit of the engine and the sixteen entries of the ACK-wait table. Each line has its own transaction in the model.
* AtomicUncached, error fills, memory read and write errors, and EvictAck with ``err``.
* Flits, beats, credits other than SNP, the REQ credits after a reset and the staging buffer, the 24-cycle EvictAck bound and every other timing bound. A WriteBackDirty is received whole or not at all, which stands for the rule that it counts only with its last flit. A ReadShared whose owner is reset after its first data flit, which needs a second delta, cannot occur.
* The order of the snoop sequencer queue, which the model leaves free, the priority of the eviction queues over lookups and the order of requests behind a waiting back-invalidation, which the model also leaves free.
* More than two endpoint resets or one Detach and Attach round in one run. The I/O port, the reset and Detach together are run only without evictions or with one line, and a reset with evictions on two lines only by hand.
* A reset of the I/O port, and a reset of the whole home with the clear walk after it.
* A fourth cache. Three caches are run only without evictions.
* The directory pipeline and its hazard window, which the directory pipeline model covers.
