Bushbaby-L1D architecture
=========================

Bushbaby-L1D is built around one three-stage access pipeline. Every lookup and update of the tag, state, utag and PLRU arrays, and every single-dword access to a data bank, passes through it. The pipeline is therefore the one place where operations on a line are put in order. The MSHR file, the victim buffer, the snoop controller and the power controller do their own work beside the pipeline and enter it as op sources. Line bursts (install writes, victim copies and snoop reads) run in the arrays without the pipeline, but each one is started by a pipeline op or held off by one.

This guide describes the inside of the block for you as an integrator, verification engineer or designer. The ports, flit formats, credits, snoop responses, error cases and register map are given in the *Bushbaby-L1D interface specification*, and they are not repeated here.

Block diagram
-------------

::

                        core port                                    APB
                            |                                         |
   +------------------------v-----------------------+  close,  +------v--------+
   |                     bb_lsu                     |  flush   | bb_power_ctrl |
   |  S0 > S1 > S2, replay queue, store buffer,     |<-------->| registers,    |
   |  LR reservation, AMO ALU                       |  idle,   | counters,     |
   +----+------------+-------------+------------^---+  done    | flush walk,   |
        |            |             |            |              | attach and    |
        v            v             v            | snoop op     | detach        |
   +----------+ +----------+ +------------+ +---+----------+   +------+--------+
   |bb_arrays | |bb_mshr_  | |bb_victim_  | |bb_snoop_ctrl |          |
   |          | |file      | |buffer      | |              |          |
   +----+-----+ +--+----+--+ +--+------+--+ +--+-------+---+          |
        |          |    |       |      |       |       |              |
        +==========+====|=======+======|=======+       |              |
         install writes,| victim copy, |  state, snoop |              |
         beats          |              |  beats        |              |
                        |              |               |              |
   +--------------------v--------------v---------------v--------------v---+
   |                            bb_fabric_port                            |
   +-----+--------------+--------------+--------------+--------------+----+
        REQ            SNP            SRSP           DAT            ACK

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Modules
     - Holds
   * - Load/store pipeline
     - ``bb_lsu``, ``bb_lsu_s0``, ``bb_lsu_s1``, ``bb_lsu_s2``, ``bb_replay_queue``, ``bb_lr_reservation``, ``bb_store_buffer``, ``bb_amo_alu``
     - core port and its ready flop, stages S0 to S2, the replay queue, the response register, the bank write register, the store buffer, the LR reservation and the AMO ALU stage
   * - Arrays
     - ``bb_arrays``
     - data banks, tag macros, state, utag and PLRU flops, the per-bank arbiters, the install write queue, the snoop burst reader and the victim copy reader
   * - MSHR file
     - ``bb_mshr_file``, ``bb_mshr_entry``, ``bb_mshr_install``
     - the MSHRs and their slots, the fill buffer, the install sequencer, the late answer register, the op, REQ and ACK registers and the held LR ACK
   * - Victim buffer
     - ``bb_victim_buffer``
     - the victim entries, each with a line address, the state at eviction, the set and way, the line data and its flags
   * - Snoop controller
     - ``bb_snoop_ctrl``
     - duplicate tag macros, the snoop in flight and SRSP formatting
   * - Fabric port
     - ``bb_fabric_port``, ``bb_credit_counter``
     - credit counters, the REQ arbiter, the REQ, SRSP and ACK output registers, DAT routing, credit returns and the link-up flops
   * - Power controller
     - ``bb_power_ctrl``, ``bb_apb_regs``, ``bb_event_counters``
     - APB registers, the attach, flush and detach sequencer, the flush walk, event counters and sticky errors

The package ``bb_l1d_pkg`` holds every size, packed struct and enum that crosses a unit boundary, and the top ``bb_l1d`` only connects the units. RAMs, the clock gate and the reset synchronizer sit behind the wrappers ``bb_sram_sp``, ``bb_sram_dp``, ``bb_clock_gate`` and ``bb_reset_sync``. Concurrent assertions live in checker modules (``bb_arrays_checker``, ``bb_store_buffer_checker`` and so on) that are bound to their units.

Internal signals are named source, destination and meaning, with a stage suffix where the signal belongs to one stage. For example, ``lsu_mshr_alloc_valid_s1`` is driven by the pipeline to the MSHR file in S1.

Memories
--------

A 40-bit address is split as given under Addresses in the *Bushbaby-L1D interface specification*. A data bank row is ``{set, dword}`` (10 bits), and a line address is ``addr[39:6]``, whose low 7 bits are the set.

.. list-table::
   :header-rows: 1
   :widths: 16 40 28 16

   * - Array
     - Organisation
     - Implementation
     - Reset
   * - Data banks
     - one bank per way, 1024 x 64, row ``{set, dword}``, byte writes through the bit mask
     - ``RM_IHPSG13_1P_1024x64_c2_bm_bist`` in ``bb_sram_sp``
     - none
   * - Tags
     - one macro per way, 256 x 32, rows 0 to 127 used, tag in bits 26:0, upper bits written as zero
     - ``RM_IHPSG13_1P_256x32_c2_bm_bist`` in ``bb_sram_sp``
     - none
   * - Duplicate tags
     - as the tags, owned by the snoop controller, only with ``SNOOP_FILTER_EN``
     - ``RM_IHPSG13_1P_256x32_c2_bm_bist`` in ``bb_sram_sp``
     - none
   * - Fill buffer
     - 64 x 64, row ``{MSHR, dword}``, port A written from DAT, port B read
     - two ``RM_IHPSG13_2P_64x32_c2`` side by side in ``bb_sram_dp``
     - none
   * - State
     - 128 sets x 4 ways x 3 bits (``moesi_e``)
     - flops
     - ``ST_I``
   * - utag
     - 128 x 4 x 5 bits
     - flops
     - none
   * - PLRU
     - 128 x 3 bits, one tree per set
     - flops
     - zero
   * - Victim data
     - 4 entries x 8 dwords
     - flops
     - none
   * - Store buffer
     - 8 entries of dword address, 64 data bits and 8 strobes
     - flops
     - pointers only

A line is valid when its state is not ``ST_I``. Tags are written only by an install, so an invalidation or an eviction writes only the state flops. The utag flops need no reset because they are read only for valid ways. No RAM is initialised, and in simulation a read of a location never written returns X.

The state array is a flop array because it has three readers in one cycle: the way prediction of S0, the lookup of S1 and the snoop controller. The way prediction reads only a valid bit per way, which is decoded from the state flops of every set ahead of its read mux. Each reader gets the stored state with the state write of the same cycle already applied. A reader in the same cycle as an S2 write therefore sees the new state, and no bypass is needed in the units.

The PLRU tree of a set has 3 bits.

========= =====================================================================
Bit       Points to the next victim
========= =====================================================================
bit 0     0 selects the pair of ways 0 and 1, 1 selects the pair of ways 2 and 3
bit 1     within ways 0 and 1, 0 selects way 0
bit 2     within ways 2 and 3, 0 selects way 2
========= =====================================================================

A touch of way w sets every bit on the path of w to point away from it.

Access pipeline
---------------

Op sources
~~~~~~~~~~

S0 takes one op per cycle, and the core ready flop decides who owns it. In a cycle where core ready was given, S0 belongs to the core whether or not a request arrives, and only a store drain can take a slot that the core leaves unused. Every other source therefore waits for a cycle with ready low, and ready is lowered one cycle ahead whenever one of them has an op. A snoop is announced by ``snp_lsu_op_soon_o`` in the arrival cycle of its SNP flit, in a cycle where its duplicate tag read is postponed and in the cycle before its op is valid. In a cycle with ready low, S0 takes the highest-priority source that has an op (``pipe_src_e``), except in the cycle after an announce, which is left empty unless the snoop op itself is valid.

======== ================== =============== =====================================================
Priority Source             ``pipe_src_e``  Ops
======== ================== =============== =====================================================
1        snoop controller   ``SRC_SNOOP``   snoop op
2        MSHR file          ``SRC_MSHR``    evict, install, grant and replay ops
3        replay queue       ``SRC_REPLAY``  a core op that could not finish in S1
4        store drain        ``SRC_FORCED``, store buffer head (forced while the buffer is full, or before a FENCE or atomic)
                            ``SRC_DRAIN``
5        flush walker       ``SRC_FLUSH``   flush op for one set
======== ================== =============== =====================================================

A core store is written into the store buffer and reaches the arrays only when it drains.

The core's valid and request arrive 3.75 ns into the cycle. They drive only the tag read, the prediction read and the bank read of S0 and the flops of the pipeline. Every grant to another unit, every install write and every store buffer issue is decided from flops and from the requests of the other units, never from the core request or from the grant to another source in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Decision
     - Decided from
   * - S0 belongs to the core
     - the ready flop
   * - snoop op grant (``lsu_snp_op_ready_o``)
     - the ready flop, the snoop op, the bank write register and its line, and the S1 op
   * - MSHR op grant (``lsu_mshr_op_ready_o``)
     - the ready flop, the announce flop, the snoop op valid, the MSHR op, the S1 phased, snoop and install flags, the burst busy flop of the arrays and the write flops (bank write register, writer in S1, AMO in S2 or S3)
   * - replay queue pop
     - the ready flop, the announce flop, the snoop and MSHR op valids, the queue head, its hold flop, the S1 phased, snoop and install flags, the burst busy flop, the write flops, the store buffer empty flag and the MSHR busy and empty flags
   * - store drain issue, ready low
     - as the replay queue pop, and the store buffer head
   * - store drain issue, ready high
     - the ready flop, the core valid of the previous cycle, the store buffer head and the write flops
   * - flush op grant (``lsu_pwr_flush_ready_o``)
     - the requests of every source above and ``pwr_lsu_flush_valid_i``
   * - tag and duplicate tag write of an install
     - the MSHR op grant and the MSHR op
   * - prediction set, utag and load flag
     - the copies of the ready flop, then the core request (ready high), or the MSHR op valid, the MSHR op and the queue head (ready low)
   * - bank read from S0 or from S1
     - the S1 phased flag for the row, and separate enables (the S0 way mask and the S1 read)

With ready low, a valid snoop op or MSHR op keeps every lower source out even while it waits, so no grant to one unit depends on the grant to another. The announce flop (``snoop_soon_q``, loaded with ``snp_lsu_op_soon_i``) keeps them out in the same way, so nothing that is issued after the arrival of a snoop can delay its op. An MSHR replay or replay queue op waits while a phased read, a snoop op or an install op is in S1 or a snoop burst runs, and a replayed store, SC or AMO also waits for the write flops. A snoop op waits in S0 while the bank write register holds a write to its line (to its set and way, when the way is known) or while S1 holds a store writer to its line, so that its burst reads the newest data. An AMO to its line in the AMO stage is cancelled instead, as described under Snoop ops. A writer op (store drain, SC, AMO or MSHR store replay) is not issued while a bank write is pending or on its way (``wr_busy_soon``), so at most one pipeline write waits in the bank write register.

With ready high, a store drain bids for the slot only when the core sent no request in the cycle before. The store buffer is told of the issue without the core's valid. When the core sends a request in that slot after all, the core op takes S0 and the drain is cancelled in the next cycle from a flop, so that the store buffer offers the same entry again a cycle later. A core store to the dword of that entry, arriving in S1 in the cancel cycle, waits in the replay queue as it would behind a real drain.

Stages
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Stage
     - Array accesses
     - Work
   * - S0
     - tag read of all four ways, or the tag write of an install (one way), the duplicate tag write of an install, the prediction lookup of the set, and for a load with a unique utag match the read of that bank
     - pick the op, compare the utag of a core load
   * - S1
     - tag macro output, state and PLRU of the set, and the read of the hit way for a load with two or more utag matches that hits, unless the store buffer answers it in full
     - compare the tags, check the MSHR, victim buffer and store buffer CAMs and the LR reservation, and decide
   * - S2
     - state, utag and PLRU writes, the bank write of a store, victim buffer allocation
     - drive the registered response, apply the decision

The tag macros have no register after them, so the tags reach S1 straight from the macro outputs. Tag reads and writes never come in the same cycle, which the arrays checker asserts.

Decisions in S1
~~~~~~~~~~~~~~~

A core op, a replay-queue op or a store drain op to line L is decided in S1 as follows. The first row that applies is taken.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Action
   * - a core load that partly overlaps a store buffer entry
     - wait until the entry has drained
   * - a core load that a store buffer entry covers
     - respond from the store buffer (from S1, or from S2 with two or more utag matches)
   * - an MSHR holds L, it can take a merge, the op is a load or store
     - merge into that MSHR as its next slot
   * - an MSHR holds L otherwise
     - wait in the replay queue
   * - L is in the victim buffer
     - wait
   * - a load that hits
     - respond (from S1 for a predicted hit, from S2 for a phased hit)
   * - an SC
     - succeed or fail as described under Atomics and LR/SC
   * - a store drain, AMO or LR to L in a way that another MSHR has reserved
     - wait
   * - a store drain that hits in M or E
     - bank write, E becomes M
   * - an AMO or LR that hits in M or E
     - perform it in place
   * - a store drain, AMO or LR that hits in S or O
     - allocate an Upgrade on the hit way
   * - a load that misses
     - allocate a ReadShared with a victim way
   * - a store drain, AMO or LR that misses
     - allocate a ReadUnique with a victim way
   * - no MSHR free, or no victim way free
     - wait

Replay queue
~~~~~~~~~~~~

A core op that has to wait moves into a two-entry replay queue and re-enters S0 from its head. A diverted op always enters at the head, ahead of what the queue already holds, so the queue keeps program order on each line but may hold two ops to different lines out of program order. The core op or replay-queue op that is in S0 in the same cycle moves into the queue behind it when it accesses the same line, or when it is an LR, SC, AMO or FENCE, so a younger op never overtakes an older one on the same line and every atomic stays ordered against every access. A replay-queue op that has to wait again therefore goes back ahead of the op that followed it. The core port is closed in the cycle after a replay-queue op leaves S0, so the op that can follow it is never a core op: a core access is accepted only while the queue is empty, and a core load that hits is never held behind a replay-queue op that waits again. A load or store to another line goes on to S1. RVWMO lets accesses to different addresses take effect out of order, and a load that hits keeps its latency behind an access that waits. The accesses that an MSHR replays are kept in their MSHR and never use this queue.

Core ready
~~~~~~~~~~

``l1d_core_req_ready_o`` is a flop and never depends on the request of its own cycle. It is low in the next cycle in any of these cases:

* the block is in reset, or the power controller closes the port (``pwr_lsu_port_close_i``)
* the replay queue will hold an op
* a snoop is announced, or S0 is claimed by a snoop op or an MSHR op
* the load now in S0 has two or more utag matches, so that it reads its bank in S1 (a phased read) unless the store buffer answers it in full
* a snoop burst runs
* an atomic or FENCE is in progress
* the late answer register of the MSHR file holds an answer (``mshr_lsu_rsp_pending_i``), so that the answer reaches the response register within three cycles

These rules keep every accepted load that hits on its fixed latency, because nothing else can take S0 or the bank that it needs. The one exception is a load that reaches S0 right behind an access to its own line that has to wait, because it keeps its order behind that access.

The ready flop has three inverted copies for the prediction, one each for the set and dword, the tag and the load flag. Synthesis is told to keep them apart. The S1 op has flag copies of its snoop, phased and install fields, and its set has one copy for the state read of the arrays and one for the snoop burst request. Each copy has its own consumers, so that no flop of the core request path drives a large fanout, and the pipeline checker asserts that every copy equals its original.

Response register
~~~~~~~~~~~~~~~~~

The core response register is loaded from S1 for a predicted hit, from S2 for a phased hit and for AMO, LR, SC and FENCE results, and otherwise from the MSHR answer port. The MSHR file is told combinationally (``lsu_mshr_rsp_ready_o`` low) in a cycle where the pipeline loads the register, and it then answers that load later.

Bank access
~~~~~~~~~~~

Each data bank has its own fixed-priority arbiter. Its users fall into two groups. The foreground users are the snoop burst and the pipeline's read and write. Their requests are decided by the pipeline in the same cycle and drive the enable, address and write data of the bank directly. The background users are the install write and the victim copy read. Each presents its next beat from a register inside the arrays, and a grant to it only advances that register: the install write queue pops its head, and the copy reader advances its dword count. Every signal that tells another unit about a background user is a flop output of the arrays.

======== ===================== =================================================================
Priority User                  Behavior
======== ===================== =================================================================
1        snoop burst read      never pauses
2        pipeline read         at most one per cycle over all banks, data in the next cycle, from S0 (predicted) or S1 (phased)
3        pipeline write        waits in the one-entry bank write register, later loads bypass it
4        install write         head of the install write queue, held while ``lsu_arr_snoop_hold_i`` is high or a snoop burst runs
5        victim copy read      pauses for every other user
======== ===================== =================================================================

The pipeline never reads a bank that a snoop burst is reading, and the arrays checker asserts it. The read data comes straight from the macro through the way select chosen by the registered way, with no register in between.

The two pipeline reads reach the arrays in different forms. The phased read of S1 comes from flops as a valid and a way (``lsu_arr_bank_phased_rd_s1_i`` and ``lsu_arr_bank_rd_i.way``) and is decoded with the other users. The predicted read of S0 arrives late as a one-hot way mask (``lsu_arr_bank_pred_rd_s0_i``), and each bit enters its bank only in the last gate of each macro control:

* the enable is the OR of the mask bit and the requests of every other user
* the write enable of the other users is masked by the bit in one gate
* the row is a 2-to-1 select between the pipeline row and the row of the other users, with the bit as the select

The pipeline row (``lsu_arr_bank_rd_i.row``) is the row of S1 when the S1 phased flag is set and the row of the prediction address otherwise, so it does not wait for the utag compare. The mask, the early enable, the early write enable and the early row carry a keep attribute, so that synthesis does not fold the mask back into the logic in front of it.

The bank write register is the pipeline's own. ``arr_lsu_bank_wr_ready_o`` is high when neither the snoop burst nor a pipeline read takes the bank of the register in that cycle, and it only clears the register's valid flop. S0 issues no op that can write a bank (a store drain, an SC, an AMO or an MSHR store replay) while the register is valid or a write is on its way to it from S1, S2 or the AMO stage, so a second write never finds the register full.

Install write queue
~~~~~~~~~~~~~~~~~~~

The arrays hold a queue of ``INSTALL_SLOTS`` (4) install beats (``install_beat_t``: MSHR, last flag, way, row and data). The MSHR file pushes a beat with ``mshr_arr_inst_valid_i``. There is no ready, because the MSHR file pushes only into an entry that it has counted as free. The beat at the head writes its bank with every byte enabled when the arbiter grants it, and beats are written in the order in which they were pushed. In the cycle after each bank write, the flop output ``arr_mshr_inst_done_valid_o`` is high for one cycle with the MSHR and the last flag of that beat (``install_done_t``). The queue is emptied by reset.

Victim copy reader
~~~~~~~~~~~~~~~~~~

The copy reader takes a request when it is idle, so ``arr_vb_copy_ready_o`` is the inverse of its active flop. It reads the 8 dwords of the line from dword 0 whenever its bank is free, and each beat is valid at ``arr_vb_beat_valid_o`` in the cycle after its read. The victim buffer copies one line at a time, so a copy never waits on the cycle that the reader spends idle between two lines.

Way prediction
--------------

Each way of a set has a 5-bit utag, which is the tag folded by XOR (tag bit i goes to utag bit i mod 5). It is written in S2 of the install op. No replay enters S0 while an install op is in S1, so a replayed load finds the new utag through the write bypass of the arrays. In S0 the utag of a core load is compared with the utags of the valid ways of its set, which are read combinationally from the request.

===================== =============================================================
utag matches in S0    Result
===================== =============================================================
exactly one           that bank is read in S0, the response is in cycle N+2
none                  the load misses for certain and no bank is read
two or more           no bank is read in S0, the response is in cycle N+3, and the hit way
                      is read from S1 unless the store buffer answers the load in full
===================== =============================================================

A valid line always matches its own utag, so a unique match on a load that hits is always the right way. A unique match on a load that misses is a false match and costs one bank enable.

The set and utag of the prediction come from a core input and arrive late in the cycle. The pipeline sends both to the arrays (``lsu_arr_pred_set_s0_o`` and ``lsu_arr_pred_utag_s0_o``) and receives a match bit per way (``arr_lsu_pred_match_s0_i``). The arrays decode the valid bit of every set and way from the state flops, select the 5-bit utag and the valid bit of each way with a 128-to-1 mux, and compare the utags after the mux. The utag fold runs beside the mux. A state or utag write of the same cycle to the predicted set replaces the valid bit or utag of its way after the mux. Its set compare runs beside the mux, so only a 2-to-1 select per way lies between the mux and the compare.

In the pipeline, the match bits are followed only by the one-match test and the load flag, which a ready copy has already selected. The result leaves as the way mask of the bank read (``lsu_arr_bank_pred_rd_s0_o``), with a bit set for the way that matched alone. No way number is encoded and decoded again on the way to the bank, and the way number that S1 needs is encoded from the match bits beside it. A phased op in S1 keeps every predicted read out of S0, so the two reads never meet at a bank, and the checkers assert it.

Comparing the utag of every set before the mux was also tried. It was deeper, because the utag fold then lies in series with the compare, so the select-first form was kept.

Store buffer and RVWMO
----------------------

The store buffer holds aligned dwords with their strobes, one entry per dword. A store coalesces into the entry of its dword, unless that entry is draining, in which case the store waits. Entries drain oldest first through the pipeline as store drain ops. A drain that hits in M or E writes the bank. A drain to a line in S, O or I is handed to the MSHR file (merge, Upgrade or ReadUnique), and the entry is freed. While the buffer is full, and before a FENCE or an atomic, ready stays low so that the buffer drains (``SRC_FORCED``).

A store that merges into the head entry in the cycle that the head is issued is missing from the drain op. That entry is kept when its drain is done and drains once more.

A load that a store buffer entry fully covers is answered from it. A load that only partly overlaps an entry waits until the entry has drained and then reads the cache. A load that is replayed by its MSHR skips the store buffer check, because any entry that overlaps it at that point is younger. An access to a line that has an active MSHR never uses the array copy, and it merges into that MSHR in order or waits.

AMO, LR, SC and FENCE are accepted only when the store buffer is empty and no MSHR holds a core access (``mshr_lsu_core_busy_i``). The port stays closed until their response. Each of them is therefore ordered against every older and younger access, which satisfies both ``aq`` and ``rl``.

Atomics and LR/SC
-----------------

An AMO needs the line in M or E. On such a hit it reads the dword in S1, registers the operand in S2, computes in the AMO ALU stage and writes the bank together with the response. A 32-bit AMO is computed on the 64-bit datapath with its word moved to the upper half, so the sum wraps and both compares see bit 31 as the sign. Otherwise the AMO allocates a ReadUnique (from I) or an Upgrade (from S or O) and is replayed after the install or grant. A snoop op that reaches the line between the read and the write of an atomic cancels the atomic, which is then replayed, so a snoop never waits for it.

LR obtains M or E in the same way, sets the reservation on its line and returns the dword. SC succeeds when the reservation is valid for its line and the line is still in M or E. It then writes the dword and returns 0, and otherwise it returns 1. The reservation is cleared by:

* an SC, and a later LR
* a snoop op that hits the line
* the eviction of the line, by an evict op or a flush op
* the flush walk (``pwr_lsu_flush_active_i``)
* reset

The pipeline tells the MSHR file when an SC leaves S2 (``lsu_mshr_sc_done_s2_o``) and when an atomic is accepted (``lsu_mshr_atomic_accept_o``), which releases the held LR ACK described below.

Misses and the MSHR file
------------------------

Allocation
~~~~~~~~~~

The file has 8 MSHRs. A miss allocates the lowest free one in S1. It is visible in the CAM from the next cycle, and ``mshr_lsu_free_o`` already counts an allocation of the current cycle. MSHR k uses transaction ID k.

=============== ============= ====================== ==============================
Access          Line state    Request                Way held by the MSHR
=============== ============= ====================== ==============================
load            I             ReadShared             victim way
store, AMO, LR  I             ReadUnique             victim way
store, AMO, LR  S or O        Upgrade                the line's own way
AMO             any           AtomicUncached         none (``AMO_EN`` = 0 only)
=============== ============= ====================== ==============================

An Upgrade leaves the line in the array unchanged until its grant. An MSHR keeps its primary access in slot 0 and up to 4 merged accesses in slots 1 to 4, in arrival order, each with its store data and strobes. A load or store can merge while the MSHR has a free slot and has not started its install (``mshr_lsu_lookup_merge_ok_s1_o``). A store that merges into a ReadShared marks the MSHR as needing ownership.

The allocation and merge pulses come late in the cycle from the tag compare, so they do not write the slot payload. The pipeline raises ``lsu_mshr_access_valid_s1_o`` from a flop for every S1 op that may allocate or merge, and the MSHR file then writes the S1 access (``lsu_mshr_access_s1_o``) into the slot that the op would take. This is the next free slot of the MSHR that the line hits and slot 0 of the lowest free MSHR. Both slots are free, so the write is harmless when the op does neither. The pulses set only the valid, wait, late and count flops of the slot, the phase of the MSHR and, for an allocation, its line, way and request. Every reader of a slot checks its valid bit, and a full MSHR stages into no slot.

Victim choice and way reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The victim is the tree-PLRU choice among the ways of the set that no active MSHR reserves (``mshr_lsu_reserved_ways_s1_o``). When the PLRU way is reserved, the lowest unreserved way is taken. When every way is reserved, the miss waits.

A miss reserves its victim way from allocation to retirement. An Upgrade reserves the way of its own line for the same time, even after a snoop has invalidated the line. This keeps another miss from taking that way while the Upgrade may still be answered with a Fill that is installed there. A store, AMO or LR to a line whose way another MSHR has reserved as its victim waits. Once the evict op of that MSHR has moved the line out, the access misses like any other, so such a line never gets an Upgrade of its own.

Eviction
~~~~~~~~

A ReadShared or ReadUnique MSHR issues one evict op after its allocation. In S0 the evict op reads the tags, and in S1 it reads the state of its set and way.

=================== ============================ ============================================
Result              Condition in S1              Victim out
=================== ============================ ============================================
``EVICT_EMPTY``     the way holds no line        at once
``EVICT_CLEAN``     E or S                       at once, the victim entry needs no data
``EVICT_DIRTY``     M or O                       when the victim copy reports its set and way
``EVICT_RETRY``     no free victim entry         the MSHR issues the evict op again later
=================== ============================ ============================================

For a clean or dirty victim, S2 allocates the victim entry with the line address taken from the tag and writes the state to I in the same cycle. A matching LR reservation is cleared.

Fill buffer and early answers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DAT flits reach the MSHR file combinationally from the top input. Each Fill flit is written into fill buffer row ``{MSHR, beat}`` in its arrival cycle, so the beats of a Fill can come in any order. A merged load whose dword arrives, and which no older merged store covers, is answered from the flit in the same cycle. When the pipeline loads the response register in that cycle, the load is answered later from port B instead.

A late answer reads port B into the late answer register, a flop stage in the MSHR file, in the cycle after the read. The MSHR file answers the pipeline from the DAT flit or from this register, never from port B directly. ``lsu_mshr_rsp_ready_i`` only clears the register and the entries' answered flags. The next late answer reads port B only while the register is empty and no late answer read is in flight, both by their own flops, so no port B read depends on the response decision of the pipeline in the same cycle. A late answer therefore reads port B at most once every three cycles. The answer of an error fill needs no read and loads the register with ``err`` set and zero data. A late answer read has priority over an install read on port B.

The flop output ``mshr_lsu_rsp_pending_o`` is high while the late answer register holds an answer. The pipeline lowers core ready in the next cycle while it is high, so the register is emptied within three cycles. An MSHR keeps its late answer as pending until the pipeline takes it from the register, so it cannot start its install or retire before that.

Install and replay
~~~~~~~~~~~~~~~~~~

Once all 8 dwords are in the fill buffer and the victim is out, the install sequencer reads the line from port B, one dword per cycle. It overlays the merged stores and pushes each beat into the install write queue of the arrays in the cycle after its read. When the grant is E or M, the overlay holds the merged stores that are older than the oldest merged load not yet answered. A younger store is left to replay, because the waiting load must not see it.

The sequencer starts the install of an MSHR in the cycle before its first read, or in the cycle of the last read of the line before it. An MSHR starts only when it has no late answer waiting or in the late answer register and takes no merge in that cycle, so the overlay is fixed before the first read and every beat of the line carries the same stores.

The sequencer counts the free entries of the install write queue. The count starts at ``INSTALL_SLOTS`` after reset, falls by one for every install read of port B and rises by one for every ``arr_mshr_inst_done_valid_i`` pulse. An install read is issued only in a cycle where the count flop is not zero and no late answer reads port B, so every read is decided from flops. An entry is reused three cycles after its bank write (done pulse, read, push), so four entries keep one beat per cycle while the bank is free. The install of a line is complete at the done pulse with the last flag of its MSHR.

The MSHR then issues an install op, which writes the tag and the duplicate tag in S0 and the state, utag and PLRU in S2. After that it issues one replay op for every access still to be done, in slot order and back to back. The pipeline completes every replay that it accepts and reports each with ``lsu_mshr_replay_done_s1_o``.

ACK at retirement
~~~~~~~~~~~~~~~~~

An MSHR retires after its last replay and only then sends its ACK, with its transaction ID and line address. Because the home sends no snoop for the line before the ACK, every access that merged into the MSHR is performed before a snoop can take the line. The home matches the ACK by its line address.

Shared fill with merged stores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a ReadShared that needs ownership gets an S grant, the MSHR goes on as follows:

#. It installs the line in S and answers the loads that are older than the first merged store.
#. It sends the ACK for the Fill and then an Upgrade with the same transaction ID.
#. On the UpgradeGrant it issues a grant op, which writes M in S2, and then replays the remaining accesses.
#. It retires and sends a second ACK.

A snoop can still invalidate the line between the ACK and the grant. The snoop op then reports the lost line (``lsu_mshr_line_lost_s1_o``), the home answers the Upgrade with a Fill, and the install is repeated into the same way, which the MSHR still reserves. The same applies to an Upgrade allocated from S or O.

Error fill
~~~~~~~~~~

A Fill is an error fill when any of its flits has ``err`` set. Nothing is installed, the merged loads are answered with ``err`` set, the merged stores are dropped and ``fill_error`` is raised. A load answered from a flit without ``err`` before the first flit with ``err`` keeps the data that it got. Every access not yet answered when that flit arrives is answered with ``err`` set and zero data (loads, LR and AMO) or dropped (stores). This includes an answer that already waits in the late answer register, which leaves with ``err`` from the cycle of the failing flit on, and a load whose flit without ``err`` comes after the failing one. The MSHR takes no more merges, and no LR reservation is set, because the reservation is set only by a replay that hits the installed line. The ACK is still sent so that the home can release the address. The MSHR retires, and so releases its way, only once its evict op is no longer in flight and a dirty victim has been copied out. Otherwise a later miss could take the way and install over the old line before the copy has read it.

Held LR ACK
~~~~~~~~~~~

The ACK of a fill that an LR caused is moved into a one-entry register when its MSHR retires. It is sent when the SC leaves S2, when another atomic is accepted, or after 32 cycles, whichever comes first. The home keeps the line meanwhile, so a contended LR/SC loop makes progress without any snoop being delayed. A second LR ACK that finds the register full pushes the older one out first.

The MSHR can be reused while its ACK is held, and again while the ACK of its next grant waits in the ACK register for a credit, so up to three grants with one transaction ID can be open at the home. This is why the ACK carries the line address. ``mshr_lsu_empty_o`` and ``mshr_pwr_empty_o`` stay low while an ACK is held.

Other outputs
~~~~~~~~~~~~~

``mshr_lsu_core_busy_o`` is high while any MSHR holds a core access. A DAT flit that matches no waiting transaction is dropped and raises ``dat_unexpected``. An MSHR waits for DAT from the cycle after its REQ flit until its last DAT flit. It sets a flag on ``fab_mshr_req_sent_i`` and clears it when it allocates and when it asks for the Upgrade after a shared fill. Its Fill, UpgradeGrant and AtomicData expectations all include the flag, so a flit that arrives while the request still waits in the request register of the file or for a credit in the fabric port, or in the cycle in which its REQ flit leaves, is dropped. Evict ops that came back with ``EVICT_RETRY`` wait a few cycles before they are issued again, which leaves S0 to other sources while the victim buffer is full.

Victim buffer
-------------

The buffer has 4 entries. An entry is allocated by an evict op or a flush op in S2, in the same cycle as the state write to I. It holds the line address, the state at eviction, the set and way, the data and the flags ``data_ready``, ``sent`` and ``snooped``. An entry from M or O asks the arrays for a victim copy, oldest dirty entry first. The copy reader takes one line at a time, reads its 8 dwords from dword 0 whenever the bank is free, and the entry reports the end of the copy to the MSHR file with its set and way. An entry from E or S needs no data and is ready at once.

Both lookups, from S1 and from the snoop controller, include the allocation of the same cycle. An entry allocated in that cycle already hits, with ``data_ready`` low when it is dirty. ``vb_lsu_free_o`` also counts that allocation.

Ready entries are sent oldest first, as a WriteBackDirty (a header and the 8 data flits) or as an EvictClean, with transaction ID 8 plus the entry number. An EvictAck frees the entry. When the EvictAck arrives while the snoop controller streams that entry, it is remembered and the entry frees when the snoop lock drops. An EvictAck with ``err`` set also frees the entry and raises ``evict_ack_error``. A core miss to a line held in the victim buffer waits until the entry frees, so the home sees the writeback before the read.

Snoops
------

Lookup with duplicate tags
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cache handles one snoop at a time. In the arrival cycle T of an SNP flit, its set addresses the duplicate tags straight from the input. When an install op writes a duplicate tag in T, the write goes first and the read is made in T+1. In the cycle after the read, the controller compares the four duplicate tags with the snoop tag, qualifies each match with the state of its way (``arr_snp_state_o``) and looks up the victim buffer.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lookup result
     - Action
   * - a valid way matches
     - snoop op to the pipeline with the way known
   * - victim entry, dirty, data ready
     - lock the entry and stream its 8 dwords as InvalidData
   * - victim entry, clean
     - answer Invalid at once
   * - victim entry, data not ready
     - snoop op with the victim flag and the entry number
   * - no match
     - answer Invalid at once and count ``snoop_filtered``

A snoop op or a stream waits until the fabric port holds SRSP credits for a whole data response. Meanwhile the core keeps running, so the line can be evicted and its way refilled with another line. A snoop that waited for a snoop op therefore reads the duplicate tags again once the credits are there (in the same way as a postponed read, announced to the pipeline) and acts on the new lookup. Without this second read, the op would take the state and data of whatever line had taken the way. A dirty victim entry is locked only while a snoop op for its line is in flight and while it streams, never during the wait, so an EvictAck in the wait frees it. A snoop that streams from a victim entry checks on its first flit that the entry still holds the line. If the entry was freed while the snoop waited for SRSP credits, the snoop answers Invalid.

Snoop ops
~~~~~~~~~

A snoop op takes S0 with top priority. In S1 the state of its set and way decides. When the line is valid, the op applies the transition given in the SNP section of the *Bushbaby-L1D interface specification*, clears a matching LR reservation and, when an MSHR holds the line and the line becomes I, reports the lost line to that MSHR. When the line is not valid, the op checks the victim buffer again in S1:

=========================== ===================================================
Victim buffer in S1         Response
=========================== ===================================================
hit, data ready             from the entry (InvalidData or Invalid)
hit, data not ready         from the bank of the victim's way, InvalidData
miss                        Invalid
=========================== ===================================================

The second check covers an entry that completed or was freed between the lookup and S1. The state write is made in S2. The array state decides whenever the line is valid in the array, even when an MSHR for the line is active.

While a snoop op waits for S0 or is in S0 or S1, and while a snoop burst runs, the arrays hold every install write. A snoop op may read the old line of a way, including the end of a victim copy, and the install must not write that way under it. The hold ``lsu_arr_snoop_hold_o`` is a flop in the pipeline, loaded with ``snp_lsu_op_soon_i`` or ``snp_lsu_op_valid_i``. A snoop op is announced at least in the cycle before it is valid, stays valid until S0 takes it and is in S1 in the cycle after that, so the flop is high in every cycle where a snoop op waits, is in S0 or is in S1. The arrays cover the rest of the burst with the burst reader's own active flop.

A snoop burst never pauses, so it must not start on a bank that still owes a write to the line. S0 therefore does not take a snoop op while the bank write register holds a write to its line (with the filter, to its set and way), or while S1 holds a store drain, SC or MSHR store replay to its line. The write reaches its bank first, and the burst reads the new data. An AMO that has read the line but not yet written it is cancelled and goes back to the replay queue: in S2 or S3 when the snoop op is in S1, and in S3 while the snoop op waits for S0 or is taken by S0. The snoop therefore never waits for an AMO write.

The waits are bounded because the announce closes the core port and S0 from the cycle after the arrival. Only an op that S0 took in or before the arrival cycle can still owe a write. A write to the line in the bank write register reaches its bank by the cycle after the op becomes valid, because the only pipeline read that can still meet it is the phased read in S1 of an op that S0 took in the arrival cycle. With the filter, S0 takes no install op in the cycle after an announce, so the duplicate tag read of a snoop is postponed by at most one cycle. The pipeline checker counts the cycles from the first announce of a snoop to the S1 cycle of its op and asserts the latency bounds of the specification from there, because a dataless answer leaves the fabric port 1 cycle after S1 and the last data flit 9 cycles after it. It also asserts that a snoop op waits at most 2 cycles in S0 and that nothing else takes S0 in the cycle after an announce.

Data bursts
~~~~~~~~~~~

A snoop op with data starts the burst in its S1 (``lsu_arr_snp_burst_valid_s1_o``). The arrays read dword 0 in that cycle and one dword per cycle after it, and each beat is valid in the cycle after its read. The snoop controller passes each beat to the fabric port, which registers it. A data burst has the highest priority on its bank and never pauses. The controller issues a snoop op, or starts a stream from a victim entry, only when the fabric port holds enough SRSP credits for a whole data response (``fab_snp_srsp_credits_ok_i``), even when the line is in S and the answer will have no data. The SNP credit is returned with the last response flit.

Without the snoop filter
~~~~~~~~~~~~~~~~~~~~~~~~

With ``SNOOP_FILTER_EN`` = 0 the duplicate tag macros are left out. Every snoop becomes a snoop op with the way unknown, and S1 of the op looks it up on the main tags.

Detached
~~~~~~~~

While the power controller reports the block as detached, a snoop is answered Invalid without a lookup and raises ``snoop_detached``. A snoop that arrives before that, including one in the cycle of the DetachAck, is looked up as usual. It is answered Invalid, because a detaching cache holds no line, and ``pwr_down_ready_o`` stays low until its answer has left.

Fabric port
-----------

Outputs and credits
~~~~~~~~~~~~~~~~~~~

REQ, SRSP and ACK leave through output registers in the fabric port. A source presents a valid and a flit, ready is combinational and high when the port has a credit for the flit (and, for REQ, the arbiter grants it), and the flit is at the top output in the next cycle for exactly one cycle. Each credit counter starts at zero, counts up on a credit pulse and down on a flit. A counter is 5 bits wide (``CREDIT_W``) and holds at most 31 credits.

While the REQ output register holds a flit of the MSHR file, the port raises ``fab_mshr_req_sent_o`` with the MSHR number on ``fab_mshr_req_sent_id_o``. Both come from flops next to the output register. The SRSP output valid also goes to the power controller, which holds ``pwr_down_ready_o`` low while it is high.

REQ arbitration
~~~~~~~~~~~~~~~

REQ is shared round robin between the MSHR file, the victim buffer and the power controller, starting after the last source granted. The MSHR file and the power controller need one credit for a flit. A WriteBackDirty header is granted only when the counter covers the whole message, and the grant then stays with the victim buffer until the flit with ``last`` set, so the data flits never stall.

Inbound flits
~~~~~~~~~~~~~

SNP and DAT flits pass through combinationally to the units. DAT is routed by its transaction ID to the MSHR file (0 to 7), the victim buffer (8 to 11) or the power controller (12). A DAT flit with a higher ID is dropped and raises ``dat_unexpected``. The port returns a DAT credit one cycle after each flit, and the SNP credit one cycle after the snoop controller's pulse.

Link-up
~~~~~~~

``l1d_home_link_up_o`` is a flop that rises in the first cycle after reset. While ``home_l1d_link_up_i`` is low, the counters of the home's credits are held at zero and no credit is returned. Once both ends are up, the port returns its initial SNP and DAT credits one pulse per cycle and channel. A credit returned for a flit takes the credit wire first, and an initial credit uses the next free cycle. ``fab_pwr_link_ready_o`` rises one cycle after both ends are up.

``fab_snp_srsp_credits_ok_o`` is high while the SRSP counter holds at least 8 credits.

Power controller
----------------

Sequencer
~~~~~~~~~

==================== ===========================================================================================
State                Meaning
==================== ===========================================================================================
``PWR_DETACHED``     port closed, snoops answered Invalid, Attach sent when one is pending and the link is ready
``PWR_ATTACH_REQ``   Attach presented on REQ
``PWR_ATTACH_WAIT``  waiting for AttachAck, snoops answered as usual
``PWR_ATTACHED``     port open, FLUSH and POWER_DOWN accepted
``PWR_FLUSH_DRAIN``  port closed, waiting for the pipeline and the MSHRs to empty
``PWR_FLUSH_WALK``   flush ops issued set by set
``PWR_FLUSH_VB``     waiting for the victim buffer to empty
``PWR_DETACH_DRAIN`` waiting for the victim buffer and MSHRs to empty and the snoop controller to be idle
``PWR_DETACH_REQ``   Detach presented on REQ
``PWR_DETACH_WAIT``  waiting for DetachAck
==================== ===========================================================================================

The block leaves reset in ``PWR_DETACHED`` with an attach pending, so it attaches as soon as the fabric link is ready. An ATTACH command sets the pending flag again after a power-down.

``pwr_lsu_port_close_o`` is high in every state except ``PWR_ATTACHED``. ``pwr_snp_detached_o`` is high in ``PWR_DETACHED`` and ``PWR_ATTACH_REQ``. STATUS reads DETACHED from the cycle after the DetachAck.

``pwr_down_ready_o`` is high in ``PWR_DETACHED`` while no attach is pending and the snoop path is quiet. A snoop that the home sent before it saw the Detach can cross it, up to the cycle of the DetachAck, and it must be answered before you stop the clock. The flop is therefore set only in a cycle after one in which the snoop controller is idle (``snp_pwr_idle_i``), no SNP flit arrives and the SRSP output register of the fabric port is empty. It rises in the second cycle after the one in which the last SRSP flit of every snoop that arrived before the DetachAck is at the output, and no earlier than the cycle after the DetachAck.

Flush walk
~~~~~~~~~~

A FLUSH or POWER_DOWN command closes the port. Once the pipeline, replay queue, store buffer and MSHRs are empty (``lsu_pwr_idle_i`` and ``mshr_pwr_empty_i`` high), the walk issues one flush op per set, from set 0 to set 127.

No wait is needed after the close. The core port's ready is registered, and a request can still be accepted in the cycle after the command. The pipeline's idle flag is registered from the same cycle as ready and is never high together with it, and it stays low until that request has reached the MSHR file. The top-level test ``flush_closing_cycle`` places misses in that cycle.

A flush op reads the tags in S0. In S1 it picks the lowest valid way and evicts it like an evict op when a victim entry is free. The op reports ``lsu_pwr_flush_done_s1_o`` and, when a valid way remains in the set (including one not evicted for lack of space), ``lsu_pwr_flush_more_s1_o``. The walk then issues the same set again. Snoops keep their priority in S0 during the walk. ``pwr_lsu_flush_active_o`` is high during the walk and clears the LR reservation.

After the last set the controller waits for the victim buffer to empty. A FLUSH then returns to ``PWR_ATTACHED``. A POWER_DOWN waits for the MSHRs to be empty and the snoop controller to be idle, sends Detach, and on DetachAck enters ``PWR_DETACHED``.

Counters and errors
~~~~~~~~~~~~~~~~~~~

Every field of ``events_t`` has a 32-bit counter in ``bb_event_counters``. The counters wrap, and a clear wins over an event in the same cycle. The event pulses of the units are ORed into one vector at the top.

===================== ================== ==========================================================
Event                 Source             Counted
===================== ================== ==========================================================
``load``              pipeline           every load
``store``             pipeline           every store
``load_hit``          pipeline           every load that hits
``miss``              pipeline           every miss
``phased_load``       pipeline           every load that reads its bank from S1
``load_bank_read``    pipeline           every bank read caused by a load
``snoop``             snoop controller   every snoop
``snoop_filtered``    snoop controller   every snoop answered from the duplicate tags as a miss
``snoop_data``        snoop controller   every response with data
``writeback``         victim buffer      every WriteBackDirty sent
``evict_clean``       victim buffer      every EvictClean sent
``fill_flit``         MSHR file          every Fill flit taken by a waiting MSHR
``mshr_full``         MSHR file          every cycle with every MSHR busy
===================== ================== ==========================================================

Each unit raises its own bits of ``errors_t``, and the power controller ORs them into the sticky error register. The MSHR file raises ``fill_error``, the victim buffer ``evict_ack_error``, the snoop controller ``snoop_detached`` and the pipeline ``store_strobe``. Every unit that receives DAT flits (the fabric port, the MSHR file, the victim buffer and the power controller) raises ``dat_unexpected`` for a flit that it cannot match.

Clock gating
------------

Four units and three groups of flops inside other units run on their own gated clock. Each gate is a ``bb_clock_gate``, which maps to the PDK's latch-based gate ``sg13g2_lgcp_1``. The gate latches its enable while ``clk_i`` is low, so a gated clock pulse is always a whole high phase. The arrays, the rest of the pipeline, the rest of the power controller and the reset synchronizer stay on ``clk_i``.

The enable of a gate is high while its unit has state that still moves on its own, or while an input of that cycle can change its state. An input counts whenever it carries a valid, a credit pulse, a write request or an accepted handshake. The power controller drives CTRL.CLOCK_OVERRIDE on ``pwr_cg_override_o``, and every enable also includes it, so you can set the bit to keep every unit clock running.

======================== ================================ ==========================================================================
Gate                     Unit                             Enable terms besides the override
======================== ================================ ==========================================================================
``u_mshr_clock_gate``    ``bb_mshr_file``                 ``mshr_pwr_busy_o``, op, response, REQ and ACK valids,
                                                          ``mshr_lsu_free_o`` low, ``mshr_lsu_core_busy_o``, either empty flag low,
                                                          event or error pulse, ``lsu_mshr_busy_s1_o``,
                                                          ``lsu_mshr_access_valid_s1_o``, ``lsu_mshr_sc_done_s2_o``,
                                                          copy done, install done, DAT flit
``u_vb_clock_gate``      ``bb_victim_buffer``             ``vb_pwr_empty_o`` low, REQ valid, copy done, event or error pulse,
                                                          allocation, copy beat, snoop lock, DAT flit
``u_snp_clock_gate``     ``bb_snoop_ctrl``                ``snp_pwr_idle_o`` low, event or error pulse, SNP flit,
                                                          duplicate tag write, snoop op result, burst beat
``u_fab_clock_gate``     ``bb_fabric_port``               ``fab_pwr_busy_o``, own link-up low, link-ready flop behind both link
                                                          levels, REQ, SRSP and ACK output valids, SNP and DAT credit outputs,
                                                          error pulse, REQ, SRSP and ACK credits in, SNP and DAT flits in,
                                                          REQ valid of each source, ACK valid, ``snp_pwr_idle_o`` low
``u_sb_clock_gate``      ``bb_store_buffer`` in the       write, drain valid, drain op in S1
                         pipeline
``u_s3_clock_gate``      AMO ALU stage (S3) in the        AMO in S2, valid S3
                         pipeline
``u_count_clock_gate``   ``bb_event_counters`` in the     any event pulse, any counter clear
                         power controller
======================== ================================ ==========================================================================

Two units report state that the top cannot see. ``mshr_pwr_busy_o`` is high while any MSHR is active, an LR ACK is held (its 32-cycle timer must count) or the evict backoff counts down. ``fab_pwr_busy_o`` is high while initial SNP or DAT credits remain to be returned, and, while the home's link level is low, until the initial credit counts are reloaded and the home's credit counters are cleared.

Every enable term is a flop output, a top-level input or a few gates from them, so the enable is expected to settle within the first half of the cycle. Some transfers are decided late in the cycle, and the gate then takes an earlier flag that covers them:

* The S1 pulses to the MSHR file (allocation, merge, evict and replay results, lost line, atomic accept) come from the tag compare. The pipeline flags every valid S1 on ``lsu_mshr_busy_s1_o`` instead. The staged slot write follows ``lsu_mshr_access_valid_s1_o``, which is a flop and an enable term of its own.
* The SRSP flits and the SNP credit pulse of the snoop controller depend on its lookup. The fabric port clock runs while the snoop controller is not idle instead.
* The drain done and cancel pulses of the store buffer come from S1. The store buffer clock runs while a drain op is in S1 instead.

The reset is asynchronous, so the gated flops are reset without a clock. After the reset is released, the MSHR file is clocked because ``mshr_lsu_free_o`` leaves reset low, and the fabric port is clocked because its link-up flop is low. The other units leave reset idle.

The checker ``bb_clock_gating_checker`` is bound to ``bb_l1d``. For every gate it asserts that each input valid, credit pulse, write request and accepted handshake of the unit comes with the enable high, and that the override holds every gate open.

``make test`` also runs ``dv/gating/run.sh``. It runs the top-level test ``clock_gating`` (a random mix, a flush, a power-down and wake, and a reset in mid-traffic) three times: with the gates as designed, with CTRL.CLOCK_OVERRIDE set after every attach, and on a copy of the RTL whose ``bb_clock_gate`` passes the clock straight through. The testbench writes every handshake, flit, credit and APB transfer at the ports with its cycle number (``+port_trace``), leaving out the CLOCK_OVERRIDE bit of CTRL writes, and the three traces must be identical. A gated flop that samples a different value than an ungated flop on the same edge shows up as a difference.

Reset
-----

``rst_ni`` is asserted asynchronously and released through ``bb_reset_sync``, a two-flop synchronizer whose output resets every unit. The top ANDs each control output with ``rst_out_no`` of the synchronizer, which is ``rst_ni`` ANDed with the synchronizer's output. It falls with ``rst_ni`` and rises with the synchronized reset, so a reset asserted while the home runs reaches these outputs within the cycle through an ordinary timed path, and not through the buffer tree of the reset net (about 4,300 flops) and the clears of the output flops. Inside the block every unit uses the ungated flop outputs. Reset clears every control flop: every state entry becomes ``ST_I``, the PLRU trees become zero, the MSHRs, victim buffer, store buffer and replay queue are emptied, the credit counters are zero, the link-up flop is low and the power controller is in ``PWR_DETACHED`` with an attach pending. The RAM contents, the utag flops and the data payload of the queues are not reset and are never read before they are written.

Build options
-------------

The parameters ``AMO_EN`` and ``SNOOP_FILTER_EN`` of ``bb_l1d`` are both 1 by default. The Makefile lints and elaborates three builds: ``default``, ``noamo`` (``AMO_EN`` = 0) and ``nofilter`` (``SNOOP_FILTER_EN`` = 0).

======================= ====================================================================================
Option at 0             Inside the block
======================= ====================================================================================
``AMO_EN``              the pipeline drains the store buffer and allocates an AtomicUncached MSHR for an AMO, which is answered from the single AtomicData flit and sends no ACK
``SNOOP_FILTER_EN``     the duplicate tag macros and their write port are left out, every snoop is a snoop op with the way unknown, and ``snoop_filtered`` never counts
======================= ====================================================================================

Timing budget
-------------

The block runs at 80 MHz, a period of 12.5 ns. Every top-level output comes from a flop, the control outputs through the reset gate of the top, and every top-level input may arrive 3.75 ns into the cycle. The slow-corner clock-to-output times of the macros are 7.3 ns for a data bank, 5.1 ns for a tag or duplicate tag macro and 5.2 ns for the fill buffer. The paths below are expected to be the longest. Their logic delays are design estimates, not synthesis results.

.. list-table::
   :header-rows: 1
   :widths: 34 16 28 10 12

   * - Path
     - Launch
     - Logic (estimate)
     - Arrival
     - Endpoint
   * - core request, utag read and compare, one-match test, predicted bank enable, write enable and row
     - input delay
     - about 3 ns
     - 6.75 ns
     - bank macro, 0.8 ns setup
   * - data bank, way select, store buffer or write register merge, response register
     - data bank
     - about 1.5 ns
     - 8.8 ns
     - flop
   * - tag macro, tag compare, phased bank read
     - tag macro
     - about 3.5 ns
     - 8.6 ns
     - bank macro, 0.8 ns setup
   * - duplicate tag macro, compare, SRSP output register
     - duplicate tag macro
     - about 2.5 ns
     - 7.6 ns
     - flop
   * - fill buffer port B, store overlay, install write queue
     - fill buffer
     - about 1.5 ns
     - 6.7 ns
     - flop
   * - pipeline read decision, bank arbiter, bank address, enable and write data of any user
     - tag macro (phased read)
     - about 3.8 ns
     - 8.9 ns
     - bank macro, 0.8 ns setup

For the first path, a synthesis of the S0 stage and the arrays alone (Yosys with ABC, slow-corner cells, before buffering) gives 16 cells from the core request to the bank enable and write enable, and 17 to the row and the read enable. Each set bit of the request drives about 500 select inputs of the read mux, so the placed design adds a buffer tree in front of these cells.

The tightest path is the phased read through the bank input mux, at about 9.7 ns with the setup. Every user of a bank shares that mux, so an install write or a copy read settles at the bank as late as a phased read does. Several rules of the design exist to keep these paths short:

* Only the way select, the forwarding merge and a flop follow a data bank. The AMO ALU has its own stage for this reason.
* Only a byte mux sits between fill buffer port B and the install write queue.
* A grant that the arrays compute from a request of another unit, or from the core request, in the same cycle reaches no SRAM pin of another unit, no state machine of another unit and no fabric output. Background bank users and the late answers of the MSHR file wait in registers, and the handshakes between units about them are flop outputs.
* The DAT flit arrives late in the cycle, so the MSHR file decodes its accept, fill buffer write and answer select from flop outputs of the entries and a few gates.
* The S1 allocation and merge pulses follow the tag compare, so they reach only the control flops and the line, way and request of the MSHRs, never the wide slot payload, which is written from ``lsu_mshr_access_valid_s1_o``. S1 decides an allocation for a miss and for a hit in each way from its other inputs, and the one-hot hit mask selects among them last. The next busy flag of each MSHR, which the status flops of the file follow, is decoded from the allocation, the retirement and the few pulses that wake an idle MSHR rather than from its next phase.
* The prediction set is compared with the state write set beside the read mux, and the predicted read reaches each bank as a mask bit in the last gate of the enable, write enable and row, as described under Way prediction and Bank access.

Performance budgets
-------------------

Bank enables per load
~~~~~~~~~~~~~~~~~~~~~

The budget is at most 1.15 data bank enables per load, averaged over the pointer-chase, stack-heavy and streaming programs. The testbench counts the enables that the pipeline issues for loads (``lsu_arr_bank_rd_load_i``) at the macro wrappers.

====================================================== =================
Load                                                   Bank enables
====================================================== =================
hit with a unique utag match                           1, in S0
hit with two or more matches                           1, in S1
miss with no match                                     0
miss with a unique false match                         1, wasted
answered from a fill flit or the fill buffer           0
====================================================== =================

A load that waits in the replay queue enables a bank again on every pass. A load that the store buffer answers still enables its predicted bank, because the store buffer is checked only in S1. With 5-bit utags and four valid ways of unrelated tags, a missing load finds exactly one false match with a probability of about 0.11. A sequential stream finds none: the lines that share a set differ by one in their tag, so their utags differ until the stream has passed 32 lines of the set (256 KiB), and the streaming program of the bank_enables test measures 0 enables per streaming load. The margin above 1 is spent on replays and store buffer hits in the other programs.

Streaming fill bandwidth
~~~~~~~~~~~~~~~~~~~~~~~~

The DAT link carries one 64-bit flit per cycle, which is 640 MB/s, and the target is at least 85% of it for a streaming load test against a home with a 40-cycle fill latency. The test streams 4 loads per line over 128 KiB, with eviction acknowledgements after 16 cycles.

Two limits apply:

* Every streamed line evicts a clean line, and its EvictAck shares DAT with the Fill. Fill data can therefore take at most 8 of every 9 flits, about 89%.
* A victim entry stays busy from its allocation until its EvictAck. With its 4 entries, the cache can evict at most 4 lines per eviction round trip. At 85% a line arrives every 9.4 cycles, so the round trip must be at most about 37 cycles.

The round trip is the home's acknowledgement latency plus the cycles that the cache itself spends sending the EvictClean and freeing the entry. This is why the home should acknowledge every eviction within 24 cycles. A later acknowledgement is still correct and only lowers the streaming figure. With an acknowledgement latency of 40 cycles, the link would be capped near 71%, and the ``streaming_bandwidth`` test reports the figure at both latencies.

The other resources have room at this rate. An MSHR is busy for the fill latency plus roughly 20 cycles of request, transfer, install and retirement, so 6 to 7 MSHRs are in use. Because merged loads are answered from the flits, fill buffer port B carries about the 8 install reads of each line.

Snoop latency
~~~~~~~~~~~~~

Latency is counted as in the *Bushbaby-L1D interface specification*, from the arrival cycle of the SNP flit to the last SRSP flit at the output.

============================================================== ===========
Case                                                           Cycles
============================================================== ===========
miss, or clean victim entry                                    2
miss with a duplicate tag write in the arrival cycle           3
miss without the snoop filter                                  3
miss without the snoop filter, a store to the line in S1       4
hit without data, worst case                                   5
data from a victim entry                                       10
data from a bank, no conflicts                                 12
data from a bank, a write to the line under way                13
data from a bank, a duplicate tag write and a write under way  14
============================================================== ===========

A bank data response spends one cycle on the duplicate tag read, one on the lookup and one in S0 of the snoop op. The 8 reads follow from S1, and each beat reaches the output two cycles after its read. The snoop filter target is that at least 95% of the snoops that miss are answered with no main tag access. With the filter every snoop that misses in the duplicate tags and the victim buffer is answered without one. The testbench keeps a flag per snoop that records whether its own lookup enabled a main tag macro, so that hits never count against the figure.
