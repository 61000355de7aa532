Protocol model
==============

The message protocol between the cache and the home is checked with a Murphi model in ``dv/model/bb_l1d_protocol.m``. rumur turns the model into a C program that visits every reachable state of two caches and one home sharing one line address. It stops at the first broken invariant, failed assertion, unexpected message, deadlock or stuck entry, and prints the shortest sequence of steps that leads there.

The model works on whole messages. It has no flits, beats, credits other than the single SNP credit, cycles or latency bounds. Each message is one step, and any step that is enabled can happen next, so every order in which messages can overtake each other on different channels is covered.

Contents
--------

Each cache has the following state.

* The array state of the line (M, O, E, S or I) and its data.
* One MSHR with the transient states ReadShared, ReadUnique or Upgrade outstanding, fill received and waiting for its way, and installed with merged accesses still to replay. It also records a merged store and whether a snoop has invalidated the line of an outstanding Upgrade.
* One victim entry that holds the line dirty or clean from the eviction until its EvictAck and is snooped meanwhile.

The core of each cache can load, store and evict at any time the cache allows it. A load hits on any valid line and misses with ReadShared. A store hits in M or E, sends Upgrade from S or O and ReadUnique from I, and merges into an outstanding ReadShared. An eviction moves an M or O line to the victim entry with WriteBackDirty and an E or S line with EvictClean. A miss to the line in the victim entry waits until the entry frees. A Shared fill with a merged store installs S, sends its ACK and then sends Upgrade. Every other fill sends its ACK when the MSHR retires, after the merged store has been performed. A store writes one of two data values, and a ghost variable keeps the latest value written.

The home keeps memory, a directory with one owner (M, O or E) and a sharer bit per cache, and one transaction per address. It starts a ReadShared, ReadUnique or Upgrade only when the address is idle. Until then the request is parked, which stands for the home's own table. It snoops every other holder, with SnpShared for ReadShared and SnpInvalid otherwise, waits for every response, answers with a Fill or an UpgradeGrant and holds the address until the ACK. WriteBackDirty and EvictClean are processed in any state of the address.

Each channel is one slot per cache (and per address, except SNP and SRSP). The model asserts that a slot is empty whenever a message is sent into it. At one address no channel ever carries two messages for one cache, so the protocol does not depend on the order within a channel. Channels are independent of each other, and SNP and SRSP never wait for REQ.

Wherever the interface specification lets the home choose, the model tries every choice. A ReadShared can be granted S, or E when no other holder remains. A ReadUnique, and an Upgrade answered with a Fill, can be granted E or M. Any data Fill can be an error fill.

Size
----

The constants at the top of the model set its size.

================= ======= ============================================================
Constant          Value   Meaning
================= ======= ============================================================
``CACHE_COUNT``   2       caches, a symmetric scalarset
``ADDRESS_COUNT`` 1       line addresses
``VALUE_COUNT``   2       data values, a symmetric scalarset
``WAY_COUNT``     1       lines a cache can hold at once
``ERROR_FILLS``   true    the home may answer with an error fill
================= ======= ============================================================

Fields of a message, MSHR, victim entry or transaction that is not in use are undefined, so idle entries do not multiply the states.

What the model leaves out
-------------------------

The model is cut to the smallest size at which the requests of two caches collide on one line. It leaves out the following.

* More than one address. The deadlock that processing evictions at once avoids needs a fill that waits for a victim entry held by another line's eviction, and so at least three addresses with one way. With ``ADDRESS_COUNT`` = 3, ``VALUE_COUNT`` = 1 and ``ERROR_FILLS`` = false the model has 5,681,879 states and takes about eleven minutes on 8 cores, past the five-minute limit for ``make model``, so ``make model-full`` runs it separately when the eviction rules change.
* More than one MSHR and victim entry per cache, secondary-access order inside an MSHR, and the store buffer. The pipeline model covers the order of accesses within the cache.
* Flits, beats, credits other than SNP, the 24-cycle EvictAck bound and every other timing bound. A held ACK after an LR is an ACK that is sent late, which the model already allows.
* AtomicUncached, Detach, Attach, flush, reset and EvictAck with ``err``. Each would add its own states to every entry, and the line protocol of the default build does not depend on them, so the top-level tests cover them.
* A third cache. Two caches give every pair of requester and holder.
* Fairness. The progress checks show that every entry can always drain, not that it drains within a bound.

Checks
------

================================================ ===============================================================================================
Check                                            Fails when
================================================ ===============================================================================================
single writer, multiple readers                  a cache holds M or E while the other holds the line, or both hold it dirty (array states only)
every valid copy holds the latest value          a valid line holds a value other than the latest one written
load hit                                         a load returns a value other than the latest
data in flight is the latest value               a Fill, a buffered fill, a data snoop response, data collected by the home or a dirty victim entry that has not handed its data on holds an older value
memory holds the latest value                    memory is stale while no cache holds the line in M or O, no dirty victim entry still holds the only copy, and no dirty snoop response, M Fill or UpgradeGrant is in flight
memory write                                     a writeback or handed-over data would overwrite memory with an older value
unexpected message                               a message arrives in a state that does not expect it, for example an ACK for an address the home does not hold for that cache, a Fill for an Upgrade whose line is still valid, or a snoop for a line whose fill is not yet acknowledged
slot in use                                      a message is sent into a channel slot that is not empty
deadlock                                         no enabled step changes the state (rumur's stuttering check)
progress                                         from some reachable state a cache's MSHR or victim entry can never free again, or an address can never become idle again (rumur ``liveness``)
cover                                            one of the eleven races listed in the model is never reached
================================================ ===============================================================================================

Running the model
-----------------

Run ``make model``. It needs the Debian package ``rumur``. The target generates the checker in ``build/model/``, compiles it with ``-O2 -mcx16`` and runs it. The run prints how often each cover was reached and ends with ``No error found`` and the state count. A broken check prints its trace and makes the target fail.

Results
-------

The last run, measured by ``make model`` on 8 cores, gave the following. The three-address run described above found no error either.

================================= ===============================
Quantity                          Result
================================= ===============================
states                            1,275
rules fired                       3,527
checking time                     under 0.1 s
generating and compiling the C    10 s
errors                            none, all 11 covers reached
================================= ===============================

Rules the specification must state
----------------------------------

The writer of the model had to decide each of the following rules, and the specification must state them. For rules 1 to 8 and rule 10 the model was also run with the rule broken, and it failed in the way the rule's reason gives.

#. The home records a grant in its directory when it sends the Fill or UpgradeGrant, not when the ACK arrives. The requester can retire, evict the line and have its WriteBackDirty processed before its ACK arrives, and a directory updated at the ACK would discard that writeback as stale.
#. The ACK follows every Fill, error fills included, and every UpgradeGrant, and the home holds the address until it arrives. The home matches an ACK by cache and line address, and an ACK for an address that the home does not hold for that cache is a protocol error. A home that releases the address without the ACK lets a snoop overtake the fill.
#. The cache sends the ACK only when the MSHR retires, after its merged stores are performed. The only exception is a Shared fill with a merged store, which sends its ACK before its Upgrade.
#. A snoop response never adds a cache to the directory. OwnedData keeps the responder as owner only if the directory still records it as owner, because a WriteBackDirty sent after the response can be processed before it. Shared turns a recorded owner into a sharer, and Invalid or InvalidData removes the responder.
#. Data that arrives with InvalidData can be the only dirty copy. The home writes it to memory unless it grants M to the requester, so a ReadShared granted S or E, a ReadUnique granted E and any error fill write memory first.
#. The home answers an Upgrade with UpgradeGrant only if its directory records the requester as a holder when it answers, and with a Fill granting E or M otherwise. With UpgradeGrant it drops any data handed over by the snoops, because the requester's copy is the same.
#. The cache accepts a Fill for its Upgrade only after a snoop has invalidated the line, and an UpgradeGrant only when none has. Either message in the other case is a protocol error, so the MSHR must record the invalidation.
#. An error fill replaces only a data Fill. The home never answers an Upgrade from a recorded holder with an error, because the cache would drop a line that may be the only dirty copy. After an error fill the home records no copy for the requester and the cache keeps none.
#. For ReadShared the home grants E only when no other holder remains after the snoops, and otherwise S. The cache must accept S when it is the only holder and M for ReadUnique with clean data.
#. The home processes WriteBackDirty and EvictClean in every state of the address, during a snoop phase and while it holds the address for any cache's ACK. It accepts a WriteBackDirty from the recorded owner, which the home sees as E, O or M. It acknowledges and discards one from a cache it does not record. A WriteBackDirty from a cache recorded only as a sharer cannot happen and is a protocol error.
#. A ReadShared or ReadUnique from a cache that the directory records as a holder cannot happen and is a protocol error.
#. At one address each channel carries at most one message per cache at a time, so no rule depends on the order of messages within a channel or between channels.
