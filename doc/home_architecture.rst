Bushbaby home node architecture
===============================

The home node is built from eight units around a snoop filter and eight transaction slots. Requests enter through the cache and I/O ports, wait in the request table until their line is free, look up the snoop filter, and are then carried out by a slot of the transaction engine, which sends the snoops, collects the data, reads or writes memory and answers. Evictions take a path of their own that never waits on a transaction. What is seen at the ports is specified in the *Bushbaby home node interface specification*.

.. code-block:: text

      cache ports 0..3 (REQ SRSP ACK in, SNP DAT out)        I/O port
             |                                                  |
   +---------v----------+                           +-----------v------+
   | bb_home_cache_port | x4                        | bb_home_io_port  |
   | link, credits,     |                           | link, credits,   |
   | writeback staging, |                           | write staging,   |
   | SNP/DAT egress     |                           | IORSP egress     |
   +--+------------+----+                           +-----+------------+
      | evictions  | requests, ACKs                       |
   +--v---------+ +v--------------------------------------v-+   +--------------+
   | bb_home_   | | bb_home_table                           |   | bb_home_regs |
   | evict      | | entry per (port, txn), same-line order, |   | APB, errors, |
   | header     | | locks, admission, ACK-wait table        |   | counters     |
   | FIFOs,     | +-------------------+---------------------+   +--------------+
   | eviction   |                     | lookups
   | queues,    |   +-----------------v------+   +---------------------------+
   | Detach,    |-->| bb_home_dir            |<->| bb_home_engine            |
   | Attach     |   | 512 x 8 snoop filter,  |   | 8 slots with line buffers,|
   +-----+------+   | RMW pipeline           |   | snoop sequencers, DAT and |
         |          +------------------------+   | IORSP schedulers          |
         |                                       +-------------+-------------+
         +------------------------------+----------------------+
                                        |
                               +--------v---------+
                               | bb_home_mem      |  AXI4
                               | reads, decided-  |
                               | write queue      |
                               +------------------+

Units
-----

============================ ========================= ==========================================================================
Unit                         Module                    Contents
============================ ========================= ==========================================================================
Cache port (x4)              ``bb_home_cache_port``    link-up and endpoint reset, credit counters, REQ split into request headers, eviction headers and writeback data, one-line writeback staging buffer, SRSP and ACK registers, SNP output, two DAT egress queues with an arbiter
I/O port                     ``bb_home_io_port``       link-up and endpoint reset, credits, IOREQ split into headers and a one-line write staging buffer with strobes, IORSP egress queue
Request table                ``bb_home_table``         per-port header FIFOs, one entry per (port, transaction ID), same-line dependency rows, lock check, admission and slot allocation, ACK-wait table
Snoop filter                 ``bb_home_dir``           eight 512 x 32 two-port macros, clear walk, three input queues, three-stage read-modify-write pipeline with forwarding, allocation
Transaction engine           ``bb_home_engine``        8 slots (``bb_home_slot``) with line buffers, 4 snoop sequencers (``bb_home_snoop_seq``), DAT and IORSP schedulers, memory-write and delta arbiters, AMO ALU
Eviction path                ``bb_home_evict``         per-cache header FIFOs and eviction queues of 4, EvictAck, directory drain, Detach and Attach
Memory port                  ``bb_home_mem``           AXI4 manager: per-slot pending reads, line hazards, R routing, decided-write queue, W from staging or line buffers
Registers                    ``bb_home_regs``          APB registers, sticky errors, interrupt, event counters
============================ ========================= ==========================================================================

The package ``bb_fabric_pkg`` holds the flit types of the cache link and is shared with the L1D. ``bb_home_pkg`` holds the home's sizes and the types that cross its unit boundaries. The wrappers ``bb_sram_dp`` and ``bb_reset_sync``, the credit counter ``bb_credit_counter`` and the AMO ALU ``bb_amo_alu`` are shared with the L1D. Each unit has a bound checker module with its concurrent assertions.

Handshakes between units
------------------------

No unit's state depends on another unit's grant of the same cycle. Every handshake between units is credit-like: the receiver keeps the queue, exports a ready bit straight from a flop that means "at least two free entries", and the sender pushes at most one item per cycle while it sees ready. Where the receiver always sinks (SRSP and ACK flits, memory read data, read requests, writes into the decided-write queue), there is no ready at all. Frees and credit returns are one-cycle pulses.

Request flow
------------

1. A cache port registers each REQ flit and splits it by class. ReadShared, ReadUnique, Upgrade and AtomicUncached headers go to the request table. WriteBackDirty, EvictClean, Detach and Attach headers go to the eviction path. Writeback data flits go into the port's staging buffer. A REQ credit returns when a header leaves the table's or the eviction path's FIFO.
2. The table moves one header per cycle from its FIFOs into the entry of its (port, transaction ID). A cache has 8 request IDs and the I/O port 16, so the 48 entries never run out. As a header enters, the table records in a dependency row every valid entry with the same line. The row clears as those entries finish, so requests to one line are admitted in arrival order.
3. Each cycle the table admits one candidate, an entry with an empty dependency row whose line is held neither by an open grant in the ACK-wait table nor by a queued eviction, when a slot is free and the snoop filter can take a lookup. The oldest such candidate goes first. Admission sends the request to its slot and its lookup to the snoop filter in the same cycle, both from flops. The I/O port holds at most 4 slots at a time, because an I/O slot can wait without bound for IORSP credits and the caches must still make progress meanwhile. When a port's FIFO is empty, its header goes from the port register straight into its entry and, if no older candidate waits, is compared with the other entries, the ACK-wait table and the eviction queues and admitted in that same cycle.
4. The slot acts on the lookup's result as the interface specification's Coherence table says. It asks the snoop sequencers of the target caches for snoops, asks the memory port for a read, or both. Snoop data and read data go into the slot's line buffer, which was reserved with the slot, so SRSP flits and R beats always sink.
5. Once every response is in, the slot pushes its delta to the snoop filter, sends its answer and, where needed, its memory write. It then ends. A Fill or UpgradeGrant leaves the line in the ACK-wait table (24 entries, matched by cache and line) until the ACK arrives, and the table entry is freed. An ACK that arrives before its slot has ended is matched against the slot and needs no ACK-wait entry.

Snoop filter
------------

The snoop filter has 512 sets of 8 ways. Each way is one ``RM_IHPSG13_2P_512x32_c2_bm_bist`` macro, written through port A and read through port B, so a read and a write go on every cycle. An entry is a 25-bit tag, four presence bits, an owned bit and a 2-bit owner. A way with no presence and no owner is free. A way with no presence but the owned bit set is reserved: a lookup has allocated it for a request that has not yet been granted.

Every change is a read-modify-write by a delta (remove holders, add holders, set or clear the owner), so the changes of an eviction and of a transaction on one line compose in either order. The pipeline has three stages.

===== ====================================================================================================
Stage Work
===== ====================================================================================================
D0    one op is chosen, engine deltas first, then eviction deltas, then lookups; its set drives the read address of all eight macros
D1    the macros' read data are compared with the tag and registered, nothing else
D2    the last two writes are forwarded over the read data, the way is chosen, the new entry is written through port A and the response is registered
===== ====================================================================================================

A write in D2 lands at the end of its cycle. The op one stage behind it read the set before the write, and the op two stages behind read it in the same cycle as the write. The pipeline therefore keeps its last two writes and merges them over the entries of the op in D2, the newer one winning, and compares the tag of every forwarded way again, so a second op on a set never acts on a stale entry and never stalls. Lookups of detached caches' presence bits are masked in D2.

An eviction can remove the last holder of a line while a slot is about to grant that line, because the lookup found the holder before its eviction arrived. The engine shows the snoop filter which lines its slots will add a holder to, and an eviction that empties such a line leaves the way reserved instead of free, so the slot's delta still finds it.

After reset a clear walk writes zeros to all 512 sets, eight ways at a time, before any link-up output rises.

Transaction slots
-----------------

Each of the 8 slots holds one request, a 64-byte line buffer with a valid bit per beat, a written-byte mask for WriteUnique merges, the lookup result and the responses collected so far. A slot that answers a cache Fill from memory with nothing to merge passes each R beat straight to the requester's DAT queue in the cycle it arrives, once every snoop of the slot has been answered and its delta pushed, and sends from the line buffer the beats that could not go then. For each cache, a buffered beat of a Fill that has already started goes before a forwarded beat of another Fill, which then waits in its own line buffer. An older Fill therefore finishes first when an EvictAck has taken one of its cycles, and the cache's miss register is freed as early as possible. Each cache has a snoop sequencer with a queue of the slots that wait to snoop it, so one snoop is outstanding per cache and snoops of one slot to several caches go out in parallel.

A Fill fails on its first R beat with SLVERR or DECERR, even when earlier flits have already left with good data. Every flit that leaves from the cycle of that beat carries ``err`` and zero data, and a buffered beat is held back in that cycle to avoid sending it without ``err``. The failing beat is forwarded like any other unless it is the last flit, which waits in the line buffer. The slot then pushes a delta that removes the requester again and clears the owner if its first delta set it, and the last flit leaves only after that delta has been applied. The slot, and after it the open grant, keep the line from other requests until the ACK, so no lookup sees the requester recorded in between. ReadData, AtomicData and Comp leave only once every beat is in, so they never carry a mixed error.

A slot pushes no delta, no memory write and no post-snoop memory read while an eviction of its line is still queued. A queued eviction is part of the line's state from the cycle it enters the queue, so the slot must see it applied first. The slot sends its Fill or UpgradeGrant only after its delta has been pushed, and engine deltas go ahead of eviction deltas in the snoop filter, so a grant is always recorded before any later eviction of the granted line.

A delta removes a snooped cache only after that cache has started its response. If the delta removed the cache at lookup time, a writeback of the line that the cache sent before it saw the snoop would find the cache no longer recorded and be discarded, although the cache then answers the snoop with Invalid from an empty victim entry.

A slot pushes its memory write only after its delta. Engine deltas reach the snoop filter ahead of eviction deltas, so a writeback of the line that enters its eviction queue in the cycle of the push, one cycle before the queue shows it, finds its cache no longer recorded and is dropped instead of being written after the slot's line.

The slot holds back the last flit of its answer until its memory write has left on W, its deltas have been applied and, for a Fill or UpgradeGrant, the ACK-wait table has room for the line. The requester may reuse its transaction ID as soon as the answer is in, and the table frees the ID's entry only when the slot ends, which is then in the next cycle.

Eviction path
-------------

Each cache has a header FIFO of 8 and an eviction queue of 4. A WriteBackDirty moves from the FIFO into the queue once its eight data flits are in the port's staging buffer, and an EvictClean moves at once. Each gets its EvictAck in the cycle it enters the queue. Queued entries are shown to the request table, the slots and the memory port until their delta has been applied. The queues drain round robin into the snoop filter, one delta per cycle. A WriteBackDirty from a cache that is still recorded then enters the decided-write queue, and one from a cache that is no longer recorded is discarded and its staging freed. A full queue holds its FIFO, so a slow drain holds back REQ credits but never an acknowledgement of a message already taken.

A Detach that reaches the head of the FIFO marks its cache detached at the end of that cycle. From the next cycle the cache's snoop sequencer sends nothing more and answers every waiting snoop Invalid. In the cycle the Detach reaches the head, the sequencer can still send a snoop that a slot hands it directly, and that snoop shows as busy only from the next cycle. The DetachAck therefore waits until the cache is marked detached and its sequencer has no snoop open or queued, so the answer to a snoop that crossed the Detach always arrives first. With an empty FIFO, the Detach flit valid at the input in cycle 0 is registered by the port in cycle 1 and is at the head in cycle 2, so the last snoop to that cache can leave in cycle 3.

Back-invalidation
-----------------

Each set of the snoop filter has a 3-bit victim pointer, kept in flops and read in D1. A lookup that must allocate and finds every way taken answers full and names the victim: the first way at or after the pointer that is not reserved. The pointer then moves past that way. The slot gives the request back to the table with the victim's line.

The table has four back-invalidation entries (48 to 51) besides the 48 request entries. On a full answer it fills a free one with the victim's line, or finds the one that already holds that line, and the request that found the set full then depends on it, so it becomes a candidate again only once the back-invalidation has ended. A back-invalidation entry waits only for the transactions of its line that are in a slot, never for parked requests, and the parked and later requests of the line wait behind it. So the entries that others wait for never wait on a parked request, and no cycle of waits can form. It is admitted like any request once its line has no open grant and no queued eviction. Its slot looks up the line without allocating, sends SnpInvalid to every holder, writes an owner's InvalidData to memory and frees the entry with its delta. If no entry is free, the request depends on all four.

Endpoint reset and Attach
-------------------------

The eviction path keeps two masks per cache. The detached mask is set by Detach and by an endpoint reset, and the lost mask only by an endpoint reset. Both clear when the scrub of the cache ends. Lookups mask the presence bits of detached caches. A lookup that finds a line owned by a cache in the lost mask, or owned by a cache whose presence bit is already clear, answers the line as lost, and the slot then sends SnpInvalid to every other holder and reads memory only once they have answered. The snoop sequencer marks the Invalid answer that it makes up for a cache in reset, so a slot whose owner was reset before or during its answer does the same.

A slot whose requester is reset finishes without its answer. Its delta adds no holder, a corrective delta removes the requester if a delta adding it was already applied, and data that the slot took from an InvalidData response is written to memory.

An Attach waits at the head of its FIFO until the cache's eviction queue is empty, so that every complete writeback of the cache is applied first. The eviction path then sends one scrub op per set through its op path, one every other cycle so that lookups go on, and sends AttachAck once the last one has been applied. A scrub op clears the cache's presence bit in every way of its set. A way left without holders is freed, unless a slot will still add a holder to its line, and a way that the cache owned with other holders keeps its owned bit and owner. Such an entry is marked lost, and the next lookup of the line treats it as described above. The snoop filter counts a lost line when the owner's presence bit is cleared by a scrub op or by a slot's delta marked lost, so each line counts once.

After an endpoint reset, the cache port returns the initial REQ credits only once the table holds no request of the port, so a reused transaction ID never meets an old entry.

Memory port
-----------

Reads are issued one per cycle from the slots' pending reads, with the slot number as ID, unless a write of the same line is queued, in progress or waiting for its B response, or an eviction of the line is still queued. Every memory write is decided at one point (a writeback applied from an eviction queue, or a slot's write of snoop, merged or AMO data) and enters the decided-write queue in that order with its data already in the home. AW and W follow that order. W data is read from the source's flops into the W register, and the source is freed after the last beat.

Budgets
-------

The cycle budgets of the targets in the interface specification are as follows. Cycle 0 is the cycle in which the flit is valid at the input.

=================================== ==================================================================================================
Path                                Cycles
=================================== ==================================================================================================
REQ to AR, line with no holder      1 port register, table compare and pick into the lookup flop; 2 D0; 3 D1; 4 D2 into the response flop; 5 slot read request, memory port pick into the AR flop; AR valid in 6
R beat to DAT flit                  1 R register, slot and DAT queue bypass into the DAT output flop; DAT valid in 2
REQ to first SNP                    as REQ to AR up to 4; 5 slot snoop request, sequencer bypass into the SNP output flop; SNP valid in 6
last SRSP data flit to Fill         1 SRSP register, line buffer write and slot update; 2 delta push and first Fill flit into the DAT output flop; DAT valid in 3
=================================== ==================================================================================================

Macro read data (about 5 ns at the slow corner) feed only the tag compare and a register in D1.
