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
Replay queue                       diverted S1 op at the head, ahead of its S0 follower and of the entries left, the follower only on the same line, one hold cycle after a divert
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
``LAST_LOADS``     0       accesses at the end of a run that can only be loads
``LAST_STORES``    0       accesses at the end of a run that can only be stores of a whole dword
``PEER_STORES``    1       stores by another cache in one run
``INSTALL_SLOTS``  2       install write queue entries, and the start of the free count
================== ======= ===========================================================

Two line addresses and two data values are scalarsets. The start state chooses whether the two lines share a utag, which gives both predicted and phased hits.

``make model`` runs the model three times. The first run uses the values in the table. The other two are generated from the same file with the constants below changed. Every other constant and every rule is the same.

=================================== =========================================================
Run                                 Constants changed
=================================== =========================================================
three accesses, the third a load    ``CORE_OPS`` 3, ``LAST_LOADS`` 1
three accesses, the third a store   ``CORE_OPS`` 3, ``LAST_STORES`` 1, ``PEER_STORES`` 0
=================================== =========================================================

In the load run the third access is restricted because a load request has two forms where a store has eight (line, value, and full or partial), and a load never adds a store buffer entry. The run then stays near 2.5 million states, against 10.7 million for three unrestricted accesses (see Larger runs), and its liveness pass finishes in time. The follow rule is still reached, because an op is diverted only when an earlier access holds something it must wait for (a store buffer entry, an MSHR or a victim entry). The first two accesses set up the divert, and the third is the op in S0 when it happens. The run reaches all three cases below, each recorded by a cover.

* A load to another line goes on to S1 past the diverted op.
* A load to the same line follows the diverted op into the queue.
* A diverted op enters the queue ahead of an op that is already in it.

Rumur reports a cover that is never hit as an error, so the run fails when the follow rule is not reached. The two-access run reaches none of these cases (a copy without the guard reports all three as not hit), and there the three covers count as hit.

In the store run the third access writes the whole dword. The full flag of a store buffer entry is read only by a later load that finds the entry, and no access follows the third, so a partial third store would only add states. The store run has no peer store, because with one it grew to 5.3 million states (see Larger runs), whose exploration alone took 448 s. Peer stores are checked by the other two runs. The store run also hits the three covers above and every other cover of the model.

The install write queue has two entries instead of the four of the design. With one-dword lines an install is one beat, and an MSHR has at most one beat between its port B read and its done pulse, so the two MSHRs never have more than two beats in flight. At this size the free count therefore never stops an install read.

Core ready after a replay-queue op
----------------------------------

Core ready is low in the cycle after a replay-queue op leaves S0. When that op waits again in S1, no core load can then be in S0 behind it, so no load that hits is held in the queue for as long as the op waits. The *Bushbaby-L1D interface specification* (Core port, Latency) lets a load that hits be late only when it is accepted in the cycle after an access to its line that has to wait, and the *Bushbaby-L1D architecture* (Replay queue) states that it is never held behind a replay-queue op that waits again.

A core load that follows a replay-queue op into the queue gets the ghost flag ``held``. A load answered out of the queue is at least two cycles past its latency, so the cycle rule asserts that no load with ``held`` set is answered from a bank, the write register or the store buffer. A cover records a replay-queue op leaving S0 in a cycle where every other term of ready is high and the core still has an access to send. Both three-access runs hit it. The two-access run cannot, and there it counts as hit.

In the load run the third access is the one left to send. The first two set up the case, for example a load that misses and a second load to its line that finds the MSHR closed for merges and waits in the queue until the install. Without the rule that run fails the assertion, as shown under Faults planted in copies. A copy of the load run without the rule and without the flag has the same 2,503,418 states as the run with it, so the state count cannot show the rule. Only the flag tells a load held behind a replay-queue op from one that followed a core access at its first wait.

In the store run the access left to send is always a store. Stores are posted and have no latency, so no check of the store run depends on the rule, and its copy without the rule passes.

What the model leaves out
-------------------------

The following are left out to keep the run under five minutes, or because another check covers them.

* LR, SC, AMO and FENCE, with the AMO stage and the reservation. They are accepted only with the store buffer empty and no core miss pending, and the port stays closed until their response.
* The flush walker, power-down and attach.
* Error fills and EvictAck errors. The protocol model covers them.
* Lines of more than one dword. Every burst, install and victim copy is one beat, so the snoop burst tail is the only multi-cycle burst, and the copy reader never pauses in the middle of a line.
* The held LR ACK, the evict retry back-off, REQ and SRSP credits, and the response register port shared with late answers beyond one answer per cycle.
* More than three core accesses, a partial store as the third access, a peer store in a run whose third access is a store, and more than one peer store per run. The larger runs below are made by hand.

In the two-access run the evict retry, an op that goes on past or follows a diverted op, a snoop op that reads a victim before its copy, a predicted load that takes its data from the write register, a full install write queue, a late answer that waits in its register, and an install read ahead of a late answer are not reached. The three-access runs reach the follow rule as described under Size. They have no covers for the other cases in this list.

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
the replay queue keeps program order per line    the S1 op and the queue entries to one line are in program order
every accepted access completes                  from every state, a state is reachable with the pipeline, queue, buffer and MSHRs empty
================================================ ==================================================================

The queue check uses a ghost order number, which is set when the core request is accepted and cleared when the access moves into an MSHR. The load check uses a ghost value on each load. It is set when the core request is accepted (the youngest pending older store, else the latest value) and follows a peer store. A peer store is allowed only while no store of this cache to the line is pending. Besides the invariants, the cycle rule asserts that a store is written only into M or E, that the write register is never overwritten, that no pipeline read meets a snoop burst on its bank, that a snoop op finds its own line in its way, that an MSHR replay is never dropped, and that the replay queue never overflows. It asserts that no load with the ``held`` flag is answered from a bank, the write register or the store buffer, as described under Core ready after a replay-queue op. It also asserts that the install hold is high in every cycle where a snoop op waits, is in S0 or is in S1, that no beat is pushed into a full install write queue, that the late answer register is never overwritten, and that every done pulse, copy beat and late answer finds its MSHR, entry or slot waiting for it.

Larger runs
-----------

You can run a larger copy of the model by hand, with other values of the constants in a generated copy, as ``make model`` does for its second and third runs. The following copies were run on 2 threads on the shared machine, the last two at a load average of about 25.

=============================================================== ============ ======== ====================================
Copy                                                            States       Time     Result
=============================================================== ============ ======== ====================================
``CORE_OPS`` 3, ``LAST_LOADS`` 0, liveness property removed     10,661,030   230 s    no error
``CORE_OPS`` 5, ``LAST_LOADS`` 5, ``PEER_STORES`` 0             957,501      28 s     five covers not hit
``CORE_OPS`` 3, ``LAST_STORES`` 1, liveness property removed    5,261,750    448 s    no error
``CORE_OPS`` 3, ``PEER_STORES`` 0, liveness property removed    4,070,000    360 s    stopped before the end
=============================================================== ============ ======== ====================================

The third copy is the store run of ``make model`` with one peer store. The fourth, three unrestricted accesses without a peer store, still had 72,000 states in its queue when it was stopped, so it is larger than the store run that ``make model`` keeps. The unrestricted three-access copy reaches every cover. With its liveness property it explored the same states in 242 s, but the final liveness pass of rumur, which runs on one thread, had proved only 524,979 of 10,287,766 constraints after a further 137 s, and the run was stopped. The five-load copy keeps its liveness property and proves it. It reaches the three follow covers, reports the five covers that need a store as not hit, which rumur counts as errors, and reports no other error.

Note that the replay queue is in program order only per line. An op that goes on past a diverted op to another line can wait in S1 in the next cycle, and it then enters the queue ahead of the older op, as the *Bushbaby-L1D architecture* (Replay queue) allows. Plain loads and stores to different lines may take effect out of order, so the data invariants still hold.

Before the late answer rule below was applied, the five-load copy stopped after 78,096 states at a late answer read issued while the register is empty by its own flop although the read of the previous cycle has not yet reached the register. The case is as follows.

#. In cycle N a predicted hit loads the core response register while the Fill of line B arrives, so the waiting load B in slot 0 becomes late. A second load B merges as slot 1 in cycle N+1 and is late too.
#. In cycle N+1 slot 0 reads port B. In cycle N+2 the register is still empty, so slot 1 reads port B, and the data of slot 0 enters the register.
#. In cycle N+3 another predicted hit loads the core response register, so the register keeps the answer of slot 0, and the data of slot 1 is loaded over it.

The load in slot 0 is then never answered. The *Bushbaby-L1D architecture* now lets the next late answer read port B only while the register is empty and no late answer read was issued in the previous cycle, both by their own flops (Fill buffer and early answers), and the model applies that rule. The five-load copy in the table has it and passes. An earlier run of that copy also showed an install read going ahead of a late answer.

How to run it
-------------

``make model`` runs this model after the protocol model, first with two accesses and then twice with three, using the following commands.

.. code-block:: sh

   rumur dv/model/bb_l1d_pipeline.m --threads 4 --deadlock-detection off \
       --output build/model/pipeline.c
   cc -O2 -mcx16 -o build/model/pipeline build/model/pipeline.c -lpthread
   ulimit -t 600 && build/model/pipeline
   sed -e 's/^  CORE_OPS: 2;$/  CORE_OPS: 3;/' -e 's/^  LAST_LOADS: 0;$/  LAST_LOADS: 1;/' \
       dv/model/bb_l1d_pipeline.m > build/model/pipeline3.m
   rumur build/model/pipeline3.m --threads 2 --deadlock-detection off \
       --output build/model/pipeline3.c
   cc -O2 -mcx16 -o build/model/pipeline3 build/model/pipeline3.c -lpthread
   ulimit -t 600 && build/model/pipeline3
   sed -e 's/^  CORE_OPS: 2;$/  CORE_OPS: 3;/' -e 's/^  LAST_STORES: 0;$/  LAST_STORES: 1;/' \
       -e 's/^  PEER_STORES: 1;$/  PEER_STORES: 0;/' \
       dv/model/bb_l1d_pipeline.m > build/model/pipeline3s.m
   rumur build/model/pipeline3s.m --threads 2 --deadlock-detection off \
       --output build/model/pipeline3s.c
   cc -O2 -mcx16 -o build/model/pipeline3s build/model/pipeline3s.c -lpthread
   ulimit -t 600 && build/model/pipeline3s

The generated files are placed in the build folder and are not committed. The target checks that every constant was replaced before it runs rumur, so a change to one of those lines of the model fails the target instead of running the two-access model again.

Deadlock detection is off because the clock rule always fires. A drained pipeline then repeats its own state, which rumur would report as stuck. Progress is checked by the liveness property instead.

Every pipeline run must finish within five minutes on 2 cores. The target limits each of them to 600 s of processor time with ``ulimit -t``, and a run that reaches the limit is killed and fails the target. The wall time depends on the load of the shared machine. The last ``make model`` gave the following figures at a load average of about 23. Every run found no error, reached every cover and proved every liveness constraint.

======================================== ============ ============ ========= ========= ===============
Run                                      States       Rules fired  Threads   Time      Processor time
======================================== ============ ============ ========= ========= ===============
protocol model                           1,275        3,527        default   0.2 s     0.1 s
pipeline, two accesses                   275,550      461,112      4         45 s      15 s
pipeline, three accesses, third a load   2,503,418    4,330,648    2         310 s     182 s
pipeline, three accesses, third a store  2,469,430    4,192,806    2         212 s     164 s
======================================== ============ ============ ========= ========= ===============

The whole ``make model`` took 18 min 32 s, of which the compiles took about nine minutes. At that load the load run took 310 s of wall time, more than five minutes, while its processor time stayed within the limit. At a load average of about 8, an earlier run of the load configuration, before the flag and its cover were added, took 141 s.

The first three-access run failed its liveness property. The model let the op register keep its replay lock after the locked MSHR had no op left, and with two MSHRs it then never looked at the other one, which waited with its install op forever. The MSHR file keeps the lock only while the locked entry still asks for an op, so this was an error in the model, and the model now does the same. The change leaves the two-access run at 275,550 states. The earlier hand-made three-access copy had no liveness property, so it could not see the hang.

Faults planted in copies
------------------------

The following faults were placed in copies of the three-access models in the build folder. Every copy of the load run fails.

============================================================ =======================================================================
Fault                                                        Result
============================================================ =======================================================================
an op to another line follows a diverted op into the queue   the cover for an op to another line that goes on past a diverted op is not hit, after 2,501,986 states
a diverted op enters the queue at the tail                   the queue order check fails after 146,007 states, when a load to line A is diverted again and placed behind a younger load to A
an op to the same line goes on past a diverted op            the queue order check fails after 215 states
ready not closed after a replay-queue op leaves S0           the load run fails the latency assertion after 321,458 states, in the case below
the same fault in the store run                              no error, 2,469,430 states, every cover hit
============================================================ =======================================================================

The first fault only costs cycles, so no data check can see it, and the cover is the only check that fails. Without the queue order check, the second fault passed every other invariant of the three-access run. The fourth fault fails as follows.

#. A load to line A misses. Its MSHR evicts an empty way, and the home answers with a Fill in S, which also answers the load.
#. A second load to A is accepted in the cycle of the install read, which closes the MSHR to merges. In S1 it finds the MSHR closed and waits in the replay queue.
#. The second load leaves the queue two cycles later. In the next cycle ready is high, and the third load to A is accepted while the second waits again in S1, because the MSHR has not retired. The third load follows it into the queue.
#. The install op writes the line and the MSHR retires. Both loads leave the queue and hit, the third in S1 four cycles after it was accepted, where a predicted hit is in S1 in the next cycle.

Decisions the specification must state
---------------------------------------

The model had to take the following decisions. The first eight are what the pipeline does as built. The others are the model's reading of rules whose timing the specification leaves open.

* The victim is an empty unreserved way first, then the PLRU way when it is unreserved, then the lowest unreserved way.
* The forced store drain does not take S0 ahead of the core. The core is kept out by core ready, which is low while the store buffer is full or the replay queue holds an op.
* Core ready is also low in the cycle before a snoop op becomes valid, and in the cycle after a replay-queue op leaves S0. The second rule does not change the state count of any run of ``make model`` (275,550, 2,503,418 and 2,469,430 states with and without it, the load run measured on a copy without the ``held`` flag). It is checked by the latency assertion described under Core ready after a replay-queue op.
* A snoop op with the way known decides on the state of that way alone, without a tag compare in S1.
* A diverted op and its S0 follower enter the replay queue ahead of the entries already in it.
* The MSHR sends its ACK only after the pipeline has accepted its install or grant op.
* An MSHR replay that cannot complete in S1 is reported done and dropped, so the pipeline relies on the home holding the line until the ACK.
* The op register keeps its replay lock only while the locked MSHR still asks for an op. Otherwise the next op is chosen round robin.
* The data of a port B read enters the install write queue or the late answer register at the end of the cycle after the read.
* The store overlay of an install beat is taken from the slots as they are in the cycle of the push, so a merge in the cycle of the read is overlaid.
* An install read does not wait for the late loads of its MSHR. The overlay stops at a late load that is not yet answered.
* A load answered from a DAT flit goes ahead of the late answer register, which then waits.
* The MSHR loads its install op into the op register from the cycle after the done pulse.
* A victim entry takes its copy beat and reports the end of the copy to the MSHR file in the cycle of the beat.
