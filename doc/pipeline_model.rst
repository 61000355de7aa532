Access pipeline model
=====================

The access pipeline of Bushbaby-L1D reads the state of a line in S1 and writes it in S2, while the store buffer, the MSHR file, the victim buffer and the snoop controller change the same line beside it. The Murphi model ``dv/model/bb_l1d_pipeline.m`` checks this pipeline cycle by cycle with rumur. It complements the message-level protocol model, which checks MOESI between two caches and a home but treats each cache as one atomic step.

What the model contains
-----------------------

One rule is one clock cycle. In it, the S2 writes of state and PLRU are applied first, so that every reader of the cycle sees them, as the arrays do. The MSHR file then chooses its port B read from flops. S1 decides, the snoop controller looks up, S0 arbitrates and the banks are arbitrated, with the install write queue and the victim copy reader behind the foreground users. The MSHR file pushes the install beat read in the last cycle, takes its DAT flit, answers a load and loads its op register, and every register is updated. The stall and bypass rules are those of the pipeline as built.

================================== ===============================================================================
Part                               Modelled as
================================== ===============================================================================
S0 arbitration and core ready      snoop op, MSHR op, replay queue, store drain (forced or not), core, with the source gating and the ready equation of the pipeline
Way prediction                     a unique utag match reads its bank in S0, two or more read phased from S1, an install op in S1 counts as valid
S1 decision                        the decision table for loads, stores, drains, MSHR ops and snoop ops, including the victim choice (empty way, PLRU way, lowest unreserved way)
Write register                     one entry, bypassed into predicted and phased reads, written when its bank is free
Banks                              one dword per way, fixed priority: snoop burst, pipeline read, pipeline write, install write queue head, victim copy reader
Install write queue                beats pushed in the cycle after their port B read, the head written when its bank is free and neither the install hold nor a snoop burst stops it, a done pulse in the next cycle
Install hold                       a flop loaded with the snoop op announce or valid
Victim copy reader                 takes a request only when idle, reads when its bank is free, and the beat in the next cycle sets the entry's data and reports the end of the copy
Fill buffer port B                 a late answer read while the late answer register is empty, else an install read while the free count is not zero, both chosen from flops
Late answer register               loaded in the cycle after its read, answers when neither the pipeline nor a DAT flit answers
Store buffer                       ordered entries, coalescing, drain in flight, redrain after a merge in the issue cycle, full and partial overlap
Replay queue                       diverted S1 op ahead of its S0 follower, which follows only to the same line, one hold cycle after a divert
MSHR file                          slots with pending, waiting, late, issued and done status, the op register with its replay lock, evict, install read and push with the store overlay, the install op after the done pulse, grant, replay, retirement and ACK, the Shared fill that goes on to an Upgrade, and a line lost to a snoop
Victim buffer                      allocation in S2, copy through the copy reader, writeback or EvictClean, snoop answers from the entry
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
``INSTALL_SLOTS``  2       install write queue entries, and the start of the free count
================== ======= ===========================================================

Two line addresses and two data values are scalarsets. The start state chooses whether the two lines share a utag, which gives both predicted and phased hits.

The install write queue has two entries instead of the four of the design. With one-dword lines an install is one beat, and an MSHR has at most one beat between its port B read and its done pulse, so the two MSHRs never have more than two beats in flight. At this size the free count therefore never stops an install read.

What the model leaves out
-------------------------

The following are left out to keep the run under five minutes, or because another check covers them.

* LR, SC, AMO and FENCE, with the AMO stage and the reservation. They are accepted only with the store buffer empty and no core miss pending, and the port stays closed until their response.
* The flush walker, power-down and attach.
* Error fills and EvictAck errors. The protocol model covers them.
* Lines of more than one dword. Every burst, install and victim copy is one beat, so the snoop burst tail is the only multi-cycle burst, and the copy reader never pauses in the middle of a line.
* The held LR ACK, the evict retry back-off, REQ and SRSP credits, and the response register port shared with late answers beyond one answer per cycle.
* More than two core accesses and one peer store per run. The larger runs below are made by hand.

At this size the evict retry, a core or replay-queue op to another line that goes on past a diverted op, a snoop op that reads a victim before its copy, a predicted load that takes its data from the write register, a full install write queue, a late answer that waits in its register, and an install read ahead of a late answer are not reached. With three accesses a late answer waits in its register and an op to another line goes on past a diverted op.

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

The load check uses a ghost value on each load. It is set when the core request is accepted (the youngest pending older store, else the latest value) and follows a peer store. A peer store is allowed only while no store of this cache to the line is pending. Besides the invariants, the cycle rule asserts that a store is written only into M or E, that the write register is never overwritten, that no pipeline read meets a snoop burst on its bank, that a snoop op finds its own line in its way, that an MSHR replay is never dropped, and that the replay queue never overflows. It also asserts that the install hold is high in every cycle where a snoop op waits, is in S0 or is in S1, that no beat is pushed into a full install write queue, that the late answer register is never overwritten, and that every done pulse, copy beat and late answer finds its MSHR, entry or slot waiting for it.

Larger runs
-----------

You can run a larger copy of the model by hand, with the liveness property removed. The following copies were made from this model, with two covers added for the same-line follow rule: an op to another line goes on past a diverted op, and a diverted core op enters the queue ahead of an older op.

==================================================== ============ ======== ====================================
Copy                                                 States       Time     Result
==================================================== ============ ======== ====================================
``CORE_OPS`` 3                                       10,660,706   171 s    no error
``CORE_OPS`` 5, store rule removed, no peer store    867,783      20 s     no error
==================================================== ============ ======== ====================================

The first copy ran on 4 threads and the second on 2, both on the shared machine. Both reach the first cover. The three-access copy in the table had only the first cover, and a rerun with the second one explored the same states and reported it as not hit, which rumur counts as an error. The five-load copy reaches the second cover, reports the five covers that need a store as not hit, and reports no other error.

Note that the replay queue is in program order only per line. An op that goes on past a diverted op to another line can wait in S1 in the next cycle, and it then enters the queue ahead of the older op. Plain loads and stores to different lines may take effect out of order, so the invariants still hold, but the *Bushbaby-L1D architecture* (Replay queue) still calls the queue in-order and should say whether a diverted op enters at its head, as in the model, or at its tail.

Before the late answer rule below was applied, the five-load copy stopped after 78,096 states at a late answer read issued while the register is empty by its own flop although the read of the previous cycle has not yet reached the register. The case is as follows.

#. In cycle N a predicted hit loads the core response register while the Fill of line B arrives, so the waiting load B in slot 0 becomes late. A second load B merges as slot 1 in cycle N+1 and is late too.
#. In cycle N+1 slot 0 reads port B. In cycle N+2 the register is still empty, so slot 1 reads port B, and the data of slot 0 enters the register.
#. In cycle N+3 another predicted hit loads the core response register, so the register keeps the answer of slot 0, and the data of slot 1 is loaded over it.

The load in slot 0 is then never answered. The *Bushbaby-L1D architecture* now lets the next late answer read port B only while the register is empty and no late answer read was issued in the previous cycle, both by their own flops (Fill buffer and early answers), and the model applies that rule. The five-load copy in the table has it and passes, and in it an install read also goes ahead of a late answer.

How to run it
-------------

``make model`` runs this model after the protocol model, with the following commands.

.. code-block:: sh

   rumur dv/model/bb_l1d_pipeline.m --threads 4 --deadlock-detection off \
       --output build/pipemodel/pipe.c
   cc -O2 -mcx16 -o build/pipemodel/pipe build/pipemodel/pipe.c -lpthread
   build/pipemodel/pipe

Deadlock detection is off because the clock rule always fires. A drained pipeline then repeats its own state, which rumur would report as stuck. Progress is checked by the liveness property instead. The run uses at most 4 threads.

The last run explored 275,550 states (461,112 rules fired) in 19.4 s on 4 threads and found no error. Every cover in the model was reached and every liveness constraint was proved. The protocol model explored 1,275 states in 0.1 s. The whole ``make model`` took 2 min 16 s, most of it in the two compiles, on a machine with a load average of about 14 and the three-access copy running beside it.

Decisions the specification must state
---------------------------------------

The model had to take the following decisions. The first seven are what the pipeline does as built. The others are the model's reading of rules whose timing the specification leaves open.

* The victim is an empty unreserved way first, then the PLRU way when it is unreserved, then the lowest unreserved way.
* The forced store drain does not take S0 ahead of the core. The core is kept out by core ready, which is low while the store buffer is full or the replay queue holds an op.
* Core ready is also low in the cycle before a snoop op becomes valid.
* A snoop op with the way known decides on the state of that way alone, without a tag compare in S1.
* A diverted op and its S0 follower enter the replay queue ahead of the entries already in it.
* The MSHR sends its ACK only after the pipeline has accepted its install or grant op.
* An MSHR replay that cannot complete in S1 is reported done and dropped, so the pipeline relies on the home holding the line until the ACK.
* The data of a port B read enters the install write queue or the late answer register at the end of the cycle after the read.
* The store overlay of an install beat is taken from the slots as they are in the cycle of the push, so a merge in the cycle of the read is overlaid.
* An install read does not wait for the late loads of its MSHR. The overlay stops at a late load that is not yet answered.
* A load answered from a DAT flit goes ahead of the late answer register, which then waits.
* The MSHR loads its install op into the op register from the cycle after the done pulse.
* A victim entry takes its copy beat and reports the end of the copy to the MSHR file in the cycle of the beat.
