Access pipeline model
=====================

The access pipeline of Bushbaby-L1D reads the state of a line in S1 and writes it in S2, while the store buffer, the MSHR file, the victim buffer and the snoop controller change the same line beside it. The Murphi model ``dv/model/bb_l1d_pipeline.m`` checks this pipeline cycle by cycle with rumur. It complements the message-level protocol model, which checks MOESI between two caches and a home but treats each cache as one atomic step.

What the model contains
-----------------------

One rule is one clock cycle. In it, the S2 writes of state and PLRU are applied first, so that every reader of the cycle sees them, as the arrays do. S1 then decides, the snoop controller looks up, S0 arbitrates, the banks are arbitrated, the MSHR file takes its DAT flit and loads its op register, and every register is updated. The stall and bypass rules are those of the pipeline as built.

================================== ===============================================================================
Part                               Modelled as
================================== ===============================================================================
S0 arbitration and core ready      snoop op, MSHR op, replay queue, store drain (forced or not), core, with the source gating and the ready equation of the pipeline
Way prediction                     a unique utag match reads its bank in S0, two or more read phased from S1, an install op in S1 counts as valid
S1 decision                        the decision table for loads, stores, drains, MSHR ops and snoop ops, including the victim choice (empty way, PLRU way, lowest unreserved way)
Write register                     one entry, bypassed into predicted and phased reads, written when its bank is free
Banks                              one dword per way, fixed priority: snoop burst, pipeline read, pipeline write, install write, victim copy
Store buffer                       ordered entries, coalescing, drain in flight, redrain after a merge in the issue cycle, full and partial overlap
Replay queue                       in-order, diverted S1 op ahead of its S0 follower, one hold cycle after a divert
MSHR file                          slots with pending, waiting, late, issued and done status, the op register with its replay lock, evict, install with the store overlay, grant, replay, retirement and ACK, the Shared fill that goes on to an Upgrade, and a line lost to a snoop
Victim buffer                      allocation in S2, copy from the bank, writeback or EvictClean, snoop answers from the entry
Snoop controller                   duplicate tag read (delayed by an install op in S0), lookup, snoop op, response
Home                               fills in S, E or M, UpgradeGrant or Fill for an Upgrade, EvictAck, snoops whenever the line is not held for an ACK, and a peer store while this cache holds no copy
================================== ===============================================================================

Size
----

================== ======= ===========================================================
Constant           Value   Meaning
================== ======= ===========================================================
``WAY_COUNT``      2       ways of the one modelled set
``MSHR_COUNT``     2       MSHRs
``SLOT_COUNT``     2       a primary and one secondary access per MSHR
``VICTIM_COUNT``   1       victim entries
``SB_COUNT``       2       store buffer entries
``RQ_COUNT``       2       replay queue entries
``BURST_TAIL``     1       cycles a snoop burst keeps its bank after the first read
``CORE_OPS``       2       core accesses in one run
``PEER_STORES``    1       stores by another cache in one run
================== ======= ===========================================================

Two line addresses and two data values are scalarsets. The start state chooses whether the two lines share a utag, which gives both predicted and phased hits.

What the model leaves out
-------------------------

The following are left out to keep the run under five minutes, or because another check covers them.

* LR, SC, AMO and FENCE, with the AMO stage and the reservation. They are accepted only with the store buffer empty and no core miss pending, and the port stays closed until their response.
* The flush walker, power-down and attach.
* Error fills and EvictAck errors. The protocol model covers them.
* Lines of more than one dword. Every burst, install and victim copy is one beat, so the snoop burst tail is the only multi-cycle burst.
* The held LR ACK, the evict retry back-off, REQ and SRSP credits, and the response register port shared with late answers beyond one answer per cycle.
* More than two core accesses and one peer store per run. With three accesses the safety checks pass (6,932,970 states in 163 s on 4 threads), but the liveness proof does not finish within five minutes. With four accesses the state search alone does not finish.

At this size the evict retry, a snoop op that reads a victim before its copy, and a predicted load that takes its data from the write register are not reached. The last is reached with three accesses.

Invariants
----------

================================================ ==================================================================
Check                                            Meaning
================================================ ==================================================================
no two valid copies of one line in the set       two valid ways never hold one tag
a valid line is recorded at the home             a valid line has a copy at the home, M or E only as owner
every valid line holds the latest value          bank data, with the write register applied, equals the latest value
memory holds the latest value                    unless a dirty line, live dirty victim, data response or overlaid install exists
a live dirty victim holds the latest value       victim data that the home still needs is current
stores take effect in program order              with no store pending, the latest value is the youngest store's
every load returns its value                     the youngest older store's value, or the coherent value
every accepted access completes                  from every state, a state is reachable with the pipeline, queue, buffer and MSHRs empty
================================================ ==================================================================

The load check uses a ghost value on each load. It is set when the core request is accepted (the youngest pending older store, else the latest value) and follows a peer store. A peer store is allowed only while no store of this cache to the line is pending. Besides the invariants, the cycle rule asserts that a store is written only into M or E, that the write register is never overwritten, that no pipeline read meets a snoop burst on its bank, that a snoop op finds its own line in its way, that an MSHR replay is never dropped, and that the replay queue never overflows.

How to run it
-------------

``make model`` runs this model after the protocol model, with the following commands.

.. code-block:: sh

   rumur dv/model/bb_l1d_pipeline.m --threads 4 --deadlock-detection off \
       --output build/pipemodel/pipe.c
   cc -O2 -mcx16 -o build/pipemodel/pipe build/pipemodel/pipe.c -lpthread
   build/pipemodel/pipe

Deadlock detection is off because the clock rule always fires. A drained pipeline then repeats its own state, which rumur would report as stuck. Progress is checked by the liveness property instead. The run uses at most 4 threads.

The last run explored 192,374 states (343,048 rules fired) in 5.3 s on 4 threads and found no error. Every cover in the model was reached and every liveness constraint was proved.

Decisions the specification must state
---------------------------------------

The model had to take the following decisions. Each is what the pipeline does as built.

* The victim is an empty unreserved way first, then the PLRU way when it is unreserved, then the lowest unreserved way.
* The forced store drain does not take S0 ahead of the core. The core is kept out by core ready, which is low while the store buffer is full or the replay queue holds an op.
* Core ready is also low in the cycle before a snoop op becomes valid.
* A snoop op with the way known decides on the state of that way alone, without a tag compare in S1.
* A diverted op and its S0 follower enter the replay queue ahead of the entries already in it.
* The MSHR sends its ACK only after the pipeline has accepted its install or grant op.
* An MSHR replay that cannot complete in S1 is reported done and dropped, so the pipeline relies on the home holding the line until the ACK.
