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
* A power state. An empty cache sends Detach, and a detached one sends Attach.
* One snoop at a time (SNP credit 1).

The I/O port has one request at a time, ReadOnce or WriteUnique. A WriteUnique is full or partial, and a partial one needs the current line.

The home has the following state.

* One directory way holding one line with its owner and a presence bit per cache. A request that gives a cache a line it does not record needs the way. When the way holds the other line and that line is unlocked, the request's slot back-invalidates it first.
* One transaction per line, which is the line lock. A request is admitted only when its line has no active transaction, no grant waiting for its ACK and no queued eviction. A parked request stands for the request table.
* A snoop sequencer per cache, with one snoop outstanding per cache.
* An eviction queue per cache. A WriteBackDirty or EvictClean is acknowledged when it enters the queue, and its delta is applied later.
* A staging buffer per cache. A cache can start a WriteBackDirty only while its staging buffer is free, because the REQ credits of the data flits return only when the line has been written or discarded.
* A decided-write queue, drained to memory in order.
* Per port, the attached, detached or reset state, a pending scrub and a waiting Attach.

Requests are served as follows. A ReadShared snoops only a recorded owner (SnpShared). A ReadUnique and an Upgrade snoop every other holder (SnpInvalid). A ReadOnce snoops the owner with SnpShared and records nothing. A WriteUnique snoops every holder with SnpInvalid and frees the way. The slot collects every response, then applies the responses to the directory, then reads memory if it still has no data, then answers. An Upgrade from a recorded holder gets UpgradeGrant. Every other cache request gets a Fill, granted E or S for ReadShared and E or M for ReadUnique and Upgrade.

Detach, Attach and an endpoint reset of a cache are modelled as the home node architecture describes them. A reset clears the cache, every channel of that port and the home's end of the port in one step. It drops a WriteBackDirty still in the channel (one cut short), drops the cache's parked request, takes its outstanding and queued snoops as answered Invalid, and lets its active transactions finish without an answer. A complete WriteBackDirty in the eviction queue is kept and written.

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
==================== ======= =====================================================================

The second line is only read and evicted, so it can take the way and be back-invalidated but does not double the data states. Fields of a message, entry or transaction that is not in use are undefined, so idle entries do not multiply the states.

The I/O port, the endpoint reset and Detach each add their own states to every entry. Together they do not finish in five minutes, so each is checked in a run of its own, with its bound set to 1 and the others at 0 (see Results).

Checks
------

================================================ ===============================================================================================
Check                                            Fails when
================================================ ===============================================================================================
single writer, multiple readers                  a cache holds M or E while the other holds the line, or both hold it dirty
every valid copy holds the latest value          a valid line holds a value other than the latest one written, except while LINE_LOST is set for the line
load hit, ReadOnce, partial WriteUnique          a load, a ReadOnce answer or the line merged by a partial WriteUnique is not the latest value
memory read                                      memory returns a value other than the latest to a slot
data in flight is the latest value               a Fill, a buffered fill, a snoop response with data, data held by a slot, a queued WriteBackDirty from the recorded owner or a dirty victim entry that has not handed its data on holds an older value
memory holds the latest value                    the newest decided write (or memory, when none is queued) is stale while no dirty copy exists, no reset cache is recorded as owner and LINE_LOST is not set
memory write decided with a stale value          a write is decided with a value other than the latest
writeback duplicated                             a write is decided for a value that has already been decided for memory
a recorded owner is the only holder              a cache is recorded both as owner and as sharer
unexpected message                               a message arrives in a state that does not expect it, for example an ACK for a line not held for that cache, a snoop response without a snoop, a snoop that overtakes a grant, a read request from a recorded holder or a WriteBackDirty from a recorded sharer
snoop sent to a detached or reset cache          the home sends a snoop to a port that is not attached
slot in use                                      a message is sent into a channel slot that is not empty, or a queue overflows
deadlock                                         no enabled step changes the state (rumur's stuttering check)
progress                                         from some reachable state an MSHR, a victim entry, a line lock, the I/O request or a cache's attach or detach can never finish again (rumur ``liveness``)
================================================ ===============================================================================================

A line is handled as lost only when the home decides so, and the model then sets LINE_LOST for it. The data checks skip that line until memory is read for it again or a WriteUnique writes it. Memory is then the line's value.

Running the model
-----------------

Run ``make model``. It needs the Debian package ``rumur``. The target generates the checker in ``build/model_home/``, compiles it with ``-O2 -mcx16`` and runs it at the sizes above. A broken check prints its trace and makes the target fail.

To run the I/O, reset or Detach configuration, set its bound to 1 and run the same commands by hand, for example:

.. code-block:: sh

   sed -e 's/^  RESETS: 0;$/  RESETS: 1;/' dv/model/bb_home_protocol.m > build/model_home/reset.m
   rumur build/model_home/reset.m --threads 4 --output build/model_home/reset.c
   cc -O2 -mcx16 -o build/model_home/reset build/model_home/reset.c -lpthread
   build/model_home/reset

Results
-------

The runs below were made on an 8-core machine that was running other builds at the same time. Only the first run is part of ``make model``.

=========================================== ============== ============ =========== ===================================================
Configuration                               States         Rules fired  Time        Result
=========================================== ============== ============ =========== ===================================================
sizes above (``make model``, 4 threads)     748,490        3,525,324    76 s        no error, progress proved
``DETACHES`` = 1 (2 threads)                1,917,012      8,972,586    326 s       no error, progress proved
``WRITE_DEPTH`` = 2 (4 threads)             2,664,602      12,931,512   223 s       no error, progress proved
``RESETS`` = 1 (4 threads)                  about 4.95 M   not printed  458 s       every state explored without a safety or deadlock error, the progress proof was stopped unfinished at 600 s
``IO_REQUESTS`` = 1 (4 threads)             over 6.1 M     not printed  600 s       stopped unfinished, no error up to then
=========================================== ============== ============ =========== ===================================================

The progress checks of the reset run and the whole I/O run have not been completed, so they are not passes. The I/O configuration needs a smaller model, for example a run without the competing line.

Rules the specification must state
----------------------------------

The following rules are left open by the home node architecture and were decided for the model. Rules 1, 3 and 4 were each found as a counterexample (rule 1 by two different traces) and are needed for the checks to pass. Rule 2 follows from rule 1.

#. A scrub of a port treats a directory entry only while its line is unlocked, as a lookup does. A scrub that removed a cache's record ahead of that cache's queued WriteBackDirty made the home discard the writeback. A scrub that removed it ahead of the slot that still held that cache's InvalidData response made the slot drop the data.
#. A rejoin after Detach runs its scrub only after the port's queued evictions and outstanding snoop responses have been applied. This follows from rule 1.
#. For a ReadShared, a reset cache that is still recorded as owner counts as a holder, so the requester gets S and not E. The owner's data is dirty, and a requester granted E would drop it with EvictClean. The scrub then handles the line as lost.
#. OwnedData received from a cache whose port has since been reset is applied as InvalidData. The data is the only copy left, so it is written to memory unless the requester is granted M, and the line is not handled as lost.
#. Snoop responses are applied to the directory only once every response of the transaction has arrived and no eviction of the line is queued. A responder that is still recorded as owner then decides what happens to its data: OwnedData keeps it as owner, and InvalidData is written to memory unless the requester gets M. A responder that is no longer recorded has had its WriteBackDirty applied, so its data is used for the answer and is not written again.
#. A ReadUnique, and an Upgrade answered with a Fill, is granted M when the data came from a recorded owner's InvalidData, and E when it came from memory or from a responder whose writeback has already been applied.
#. A ReadShared is granted E when no other holder is recorded, and S otherwise. A sharer is not snooped for a ReadShared.
#. A line whose recorded owner has been reset is handled as lost at the point where the slot applies its responses. Every holder still attached gets SnpInvalid, the requester of an Upgrade included, which then gets a Fill from memory. The slot clears the reset owner's record, so the scrub does not count the line again.
#. A snoop completed as Invalid by Detach or by a reset never removes a record ahead of that cache's queued eviction, because it is applied with the other responses (rule 5).
#. The way is freed only when no holder is recorded and no transaction is active on its line. A way kept by an active transaction cannot be taken by the other line's request.
#. A back-invalidation is a transaction on the victim line. It locks that line, snoops every attached holder with SnpInvalid, writes the data of the recorded owner, clears the whole entry, masked records included, and then lets the waiting request look up its own line.
#. A detached cache's presence bits are masked, and a lookup that still finds a detached cache recorded is an error. Its records are gone by then, because its evictions are applied before any lookup of their lines.
#. A WriteUnique clears the whole entry of its line, masked records included, and a full WriteUnique needs no memory read even after the line was lost.
#. An endpoint reset frees a grant waiting for the reset cache's ACK at once. A transaction whose requester is reset finishes its snoops, writes any data it holds as the only dirty copy and records nothing.

What the model leaves out
-------------------------

The model is cut to the smallest size at which requests collide and the way is contended. It leaves out the following.

* A second storable line, more ways and more than one set. The second line is only read and evicted.
* More than one MSHR and victim entry per cache, more than one I/O request at a time, the eight-slot limit of the engine and the sixteen entries of the ACK-wait table. Each line has its own transaction in the model.
* AtomicUncached, error fills, memory read and write errors, and EvictAck with ``err``.
* Flits, beats, credits other than SNP and the staging buffer, the 24-cycle EvictAck bound and every other timing bound. A WriteBackDirty is received whole or not at all, which stands for the rule that it counts only with its last flit.
* The order of the snoop sequencer queue, which the model leaves free, and the priority of the eviction queues over lookups.
* More than one endpoint reset or one Detach and Attach round in one run, and the I/O port, the reset and Detach together in one run.
* A reset of the whole home, and the clear walk after it.
* A third or fourth cache. Two caches give every pair of requester and holder.
* The directory pipeline and its hazard window, which the directory pipeline model covers.
