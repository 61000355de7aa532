Bushbaby-L1D interface specification
====================================

Bushbaby-L1D is a 32 KiB, 4-way set-associative, write-back L1 data cache with 64-byte lines, kept coherent with MOESI. It sits between one in-order RV64 core and a directory home node. It has one clock (``clk_i``, 80 MHz) and one active-low asynchronous reset (``rst_ni``). This page gives everything that can be seen at its ports and registers. Where two requests can meet on one address or resource, it gives the outcome, or says that the order is free.

Every output is driven from a flop, the control outputs through the reset gate described under Reset. Every input may arrive up to 3.75 ns after the clock edge.

Addresses
---------

Physical addresses are 40 bits. You can read an address as follows.

=========== ======= ==========================================
Field       Bits    Use
=========== ======= ==========================================
tag         39:13   compared against the tag array
set         12:6    one of 128 sets
dword       5:3     one of the eight 64-bit words of a line
byte        2:0     ignored, the byte strobes select the bytes
=========== ======= ==========================================

A line address is ``addr[39:6]`` (34 bits). Every access from the core covers one aligned 64-bit dword. Its data sits in the byte lanes given by its strobes.

Ports
-----

==================================== ====== ============== ==================================================
Port                                 Dir    Type           Meaning
==================================== ====== ============== ==================================================
``clk_i``                            in     logic          clock
``rst_ni``                           in     logic          asynchronous reset, active low
``core_l1d_req_valid_i``             in     logic          core request valid
``l1d_core_req_ready_o``             out    logic          core request ready
``core_l1d_req_i``                   in     core_req_t     core request
``l1d_core_rsp_valid_o``             out    logic          core response valid
``l1d_core_rsp_o``                   out    core_rsp_t     core response
``l1d_home_link_up_o``               out    logic          this end of the fabric link is out of reset
``home_l1d_link_up_i``               in     logic          the home's end is out of reset
``l1d_home_req_valid_o``             out    logic          REQ flit valid
``l1d_home_req_o``                   out    req_flit_t     REQ flit
``home_l1d_req_credit_i``            in     logic          REQ credit return, one per cycle
``home_l1d_snp_valid_i``             in     logic          SNP flit valid
``home_l1d_snp_i``                   in     snp_flit_t     SNP flit
``l1d_home_snp_credit_o``            out    logic          SNP credit return
``l1d_home_srsp_valid_o``            out    logic          SRSP flit valid
``l1d_home_srsp_o``                  out    srsp_flit_t    SRSP flit
``home_l1d_srsp_credit_i``           in     logic          SRSP credit return
``home_l1d_dat_valid_i``             in     logic          DAT flit valid
``home_l1d_dat_i``                   in     dat_flit_t     DAT flit
``l1d_home_dat_credit_o``            out    logic          DAT credit return
``l1d_home_ack_valid_o``             out    logic          ACK flit valid
``l1d_home_ack_o``                   out    ack_flit_t     ACK flit
``home_l1d_ack_credit_i``            in     logic          ACK credit return
``apb_l1d_psel_i`` and the rest      in     APB4           register access, 12-bit address, 32-bit data
``l1d_apb_pready_o``, ``_prdata_o``  out    APB4           register access response
``l1d_apb_pslverr_o``                out    logic          register access error
``l1d_irq_o``                        out    logic          high while an enabled sticky error is set
``l1d_pwr_down_ready_o``             out    logic          high once the block is DETACHED after POWER_DOWN and has answered every snoop that arrived before the DetachAck
==================================== ====== ============== ==================================================

The core-port types are defined in the package ``bb_l1d_pkg`` and the fabric flit types in ``bb_fabric_pkg``, which the home node shares. The first field listed below is the most significant.

Core port
---------

Requests
~~~~~~~~

A request is transferred in a cycle where ``core_l1d_req_valid_i`` and ``l1d_core_req_ready_o`` are both high. Ready is a flop output and never depends on the request of the same cycle, so you may decide to send after seeing ready.

============ ====== ================================================================
Field        Bits   Meaning
============ ====== ================================================================
``op``       3      LOAD 0, STORE 1, LR 2, SC 3, AMO 4, FENCE 5
``amo_fn``   4      SWAP 0, ADD 1, AND 2, OR 3, XOR 4, MIN 5, MAX 6, MINU 7, MAXU 8
``addr``     40     physical address, bits 2:0 ignored
``strb``     8      byte strobes
``data``     64     store data or AMO and SC operand, in its byte lanes
``aq``       1      acquire
``rl``       1      release
``id``       6      returned with the response
============ ====== ================================================================

An AMO, LR or SC is 32 bits wide when its strobes are 0x0F or 0xF0 and 64 bits wide when they are 0xFF. Other strobes are an error (see Errors). A 32-bit MIN or MAX compares the selected word as signed, as the RISC-V A extension requires.

Responses
~~~~~~~~~

Stores are posted and never respond. Every other operation responds exactly once, and the core must accept a response in the cycle it is valid.

============ ==========================================================================
Operation    Response data
============ ==========================================================================
LOAD         the dword as stored, you take the bytes of your strobes
LR           the dword as stored
SC           0 when the store was performed, 1 when it failed
AMO          the old dword, before the operation
FENCE        0, sent once every older access has been performed
============ ==========================================================================

``err`` is 0 except in the cases listed under Errors, where the data is 0 and no access was made. Responses may return out of ID order. Accesses to one address take effect in program order. You should not reuse an ID while a response for it is outstanding.

Latency
~~~~~~~

A load accepted in cycle N that hits responds in cycle N+2 when its way prediction is correct and in N+3 when it is not. This holds for every accepted load that hits, because ready is lowered ahead of every cycle in which a hit could not meet it, with one exception. A load accepted in the cycle after an access to the same line that has to wait (for example a load behind a miss whose MSHR can take no more merges, or a load that partly overlaps a store buffer entry) keeps its order behind that access and can respond later. A load that misses responds after its fill, at the earliest in the cycle after the DAT flit that carries its dword.

Ordering
~~~~~~~~

The cache implements RVWMO. Stores enter an 8-entry store buffer and may be performed out of order with respect to stores to other dwords. A load sees the youngest older store to its bytes, either from the store buffer or from the cache. LR, SC, AMO and FENCE are performed only when the store buffer is empty and no miss of the core is pending. The port stays closed until their response, and it can take a request in the cycle of that response. Each of them therefore orders all older and younger accesses, and the ``aq`` and ``rl`` bits are always satisfied and need no further action.

Fabric port
-----------

The fabric side has five channels. REQ, SRSP and ACK go from the cache to the home. SNP and DAT go from the home to the cache. Every channel uses credits.

Credits
~~~~~~~

A sender may send one flit per credit it holds. The receiver returns one credit per freed slot as a one-cycle pulse on the channel's credit line. A flit is valid for exactly one cycle.

================ ========================== ===============================================
Channel          Credits granted by         Initial credits
================ ========================== ===============================================
REQ              home                       9 to 31
SNP              cache                      1
SRSP             home                       8 to 31
DAT              cache                      4
ACK              home                       1 to 31
================ ========================== ===============================================

The cache counts at most 31 credits per channel, so the home must never hold more than 31 of its own credits outstanding at the cache.

Each end drives a link-up level. ``l1d_home_link_up_o`` is low during reset and rises at the third rising edge of ``clk_i`` after ``rst_ni`` rises. A receiver returns its first initial credit no earlier than the cycle after the first one in which both link-up levels are high, and then one pulse per cycle. A credit pulse counts in every cycle in which the link-up of its sender is high, and the counters of the credits a sender holds stay at zero while the other end's link-up is low. The two ends may therefore leave reset in different cycles without losing credits. If the home's link-up falls while the cache is out of reset, the cache must be reset too.

The cache returns a DAT credit in the cycle after each DAT flit, because every DAT flit sinks in its arrival cycle. It returns the SNP credit with the last SRSP flit of the snoop's response.

The home must return each REQ credit without waiting on any other transaction. A request that has to wait for its address is parked in the home's own table (the cache never has more than 13 requests open), so a writeback can always be sent.

Transaction IDs
~~~~~~~~~~~~~~~

=========== ====================================
ID          Owner
=========== ====================================
0 to 7      miss status holding register (MSHR)
8 to 11     victim buffer entry
12          power controller
=========== ====================================

REQ
~~~

=============== ====== ============================================================
Field           Bits   Meaning
=============== ====== ============================================================
``msg``         4      message, see below
``txn``         4      transaction ID
``addr``        40     line address in bits 39:6 with bits 5:0 zero, or the dword address for AtomicUncached
``data_flit``   1      1 on the data flits of a WriteBackDirty
``beat``        3      dword index of a data flit
``last``        1      1 on the last flit of a message
``data``        64     writeback data, or the AtomicUncached operand
``strb``        8      AtomicUncached strobes
``amo_fn``      4      AtomicUncached function
=============== ====== ============================================================

====================== ===== ==================================================================
Message                Code  Use
====================== ===== ==================================================================
ReadShared             0     load miss, asks for S or E
ReadUnique             1     store, AMO or LR miss, asks for E or M
Upgrade                2     store, AMO or LR to a line held in S or O, asks for M without data
WriteBackDirty         3     header, then 8 data flits with beats 0 to 7, all back to back
EvictClean             4     one flit, the line was E or S
AtomicUncached         5     one flit, the AMO is performed at the home (only without AMO_EN)
Detach                 6     leave coherence
Attach                 7     join coherence
====================== ===== ==================================================================

Unused fields are don't-care. A WriteBackDirty takes 9 credits, and the cache starts it only when it holds 9.

SNP
~~~

=========== ====== ============================================
Field       Bits   Meaning
=========== ====== ============================================
``msg``     1      SnpShared 0, SnpInvalid 1
``line``    34     line address
=========== ====== ============================================

The cache holds one snoop at a time, so the home must wait for the response before it sends the next snoop.

SRSP
~~~~

=========== ====== ============================================================
Field       Bits   Meaning
=========== ====== ============================================================
``msg``     2      Invalid 0, Shared 1, InvalidData 2, OwnedData 3
``line``    34     line address of the snoop
``beat``    3      dword index
``last``    1      1 on the last flit
``data``    64     line data on data responses
=========== ====== ============================================================

A response without data is one flit with ``last`` set. A response with data is 8 flits, beats 0 to 7 in order, back to back, each with the same ``msg``, and ``last`` on beat 7.

============ ==================== ============== =============================================
Snoop        State in this cache  New state      Response
============ ==================== ============== =============================================
SnpShared    M or O               O              OwnedData, this cache stays the owner
SnpShared    E or S               S              Shared
SnpInvalid   M or O               I              InvalidData
SnpInvalid   E or S               I              Invalid
any          I                    I              Invalid
any          dirty victim entry   unchanged      InvalidData
any          clean victim entry   unchanged      Invalid
============ ==================== ============== =============================================

A line is in I when it is not valid in the cache, even while a miss of this cache for it is outstanding. A line in a victim entry is waiting for the home's acknowledgement of its WriteBackDirty or EvictClean. The victim entry is answered as shown and stays until its acknowledgement, so the writeback that follows a snoop is stale. A snoop that waits for SRSP credits is answered for the state of its line when the credits are there. When the line has left the cache in the wait and its eviction has been acknowledged, the answer is Invalid. A snoop that arrives with at least 8 SRSP credits is ordered before every access accepted after its arrival cycle.

Snoop latency is counted from the cycle in which the SNP flit is valid at the input to the cycle in which the last SRSP flit is valid at the output. It is bounded as follows, provided the cache holds at least 8 SRSP credits when the snoop arrives. A snoop never waits for the core, for a miss or for REQ.

=========================================================== ==========
Snoop                                                       Bound
=========================================================== ==========
misses (the line is not valid in the cache)                 4 cycles
hits a line in E or S, or a clean victim entry              6 cycles
returns data                                                14 cycles
=========================================================== ==========

A snoop that hits a valid line goes through the access pipeline and waits there for at most one bank write that is already under way, so that its state change and data follow every older store. Without the duplicate tags (``SNOOP_FILTER_EN`` = 0) a miss also goes through the pipeline and the 4-cycle bound still holds.

DAT
~~~

=========== ====== ============================================================
Field       Bits   Meaning
=========== ====== ============================================================
``msg``     3      Fill 0, UpgradeGrant 1, EvictAck 2, AtomicData 3, DetachAck 4, AttachAck 5
``txn``     4      transaction ID of the request
``beat``    3      dword index of a Fill flit
``state``   3      granted state: S 1, E 2, M 4 (Fill only)
``err``     1      the request failed
``data``    64     Fill data, or the old value for AtomicData
=========== ====== ============================================================

A Fill is 8 flits. Their beats may come in any order and may interleave with flits of other transactions. Every flit of one Fill carries the same ``state``. A Fill is an error fill when any of its flits has ``err`` set, and the cache ignores the data of a flit with ``err``. The flits that arrive before the first one with ``err`` carry good data. A merged load whose dword arrives in such a flit responds with that dword, or with ``err`` when the failing flit arrives before its response has left, and both are correct. UpgradeGrant, EvictAck, AtomicData, DetachAck and AttachAck are one flit each.

A transaction waits for DAT until its last DAT flit: a ReadShared, ReadUnique, Upgrade or AtomicUncached from the cycle after its REQ flit, an EvictClean, Attach or Detach from the cycle of its REQ flit, and a WriteBackDirty from the cycle of its last data flit.

ACK
~~~

=========== ====== ============================================================
Field       Bits   Meaning
=========== ====== ============================================================
``txn``     4      transaction ID of the Fill or UpgradeGrant
``line``    34     line address
=========== ====== ============================================================

The cache sends exactly one ACK after every Fill, error fills included, and after every UpgradeGrant. The ACK of a Fill is sent once the line is installed, which can wait for a free victim entry and so for EvictAcks. Its delay after the Fill therefore has no bound. The home matches the ACK by its line address. An MSHR can be reused while the ACKs of two of its earlier grants still wait, one for an ACK credit and one held for an LR (see LR and SC below), so up to three grants with one ID can be open at once.

Home obligations
~~~~~~~~~~~~~~~~

The cache is correct only with a home that meets all of the following.

* The home serializes requests per line address. After it sends a Fill or an UpgradeGrant for a line, it sends no snoop for that line to this cache until it has received the matching ACK.
* It processes WriteBackDirty, EvictClean and Detach at once, without waiting on any transaction of any cache, even on an address that it holds for another cache's ACK. It acknowledges every WriteBackDirty and EvictClean with EvictAck, never before its last flit. The cache is correct with any acknowledgement latency, but it sustains 85% of the fill link on a streaming load only when each EvictAck comes within 24 cycles of the last flit, because a victim entry is held until then.
* It acknowledges and discards a WriteBackDirty or EvictClean from a cache that no longer holds the line, which happens after a snoop has hit the victim entry.
* It answers an Upgrade from a cache that no longer holds the line with a Fill.
* It grants S or E for ReadShared and E or M for ReadUnique, and M for UpgradeGrant.
* It snoops with SnpShared for a ReadShared and with SnpInvalid for a ReadUnique, an Upgrade or an AtomicUncached, and it waits for every response before it answers the requester.
* It records no copy for this cache after an error fill.
* It never blocks SNP or SRSP behind REQ, never snoops a detached cache, and on Attach forgets every line and transaction of this cache.
* It sends no snoop to this cache in or after the cycle in which it sends DetachAck. A snoop that it sent before can cross the Detach. The cache answers such a snoop before it raises ``l1d_pwr_down_ready_o``, with Invalid because a detaching cache holds no line, so the home must take that response.
* For an AtomicUncached it snoops every holder including this cache with SnpInvalid, performs the operation on memory and returns the old dword in AtomicData. No ACK follows.

The home's directory must follow these rules, which the protocol model checks.

* It records a grant when it sends the Fill or UpgradeGrant, not when the ACK arrives.
* A snoop response never adds a holder. OwnedData keeps the responder as owner only if it is still recorded, Shared turns a recorded owner into a sharer, and Invalid or InvalidData removes the responder.
* It writes the data of an InvalidData response to memory unless it grants the requester M.
* It answers an Upgrade with UpgradeGrant only if it still records the requester as a holder. Any data handed over by the snoops is then dropped.
* It grants E for a ReadShared only when no other holder remains after the snoops.
* It never sets ``err`` on an UpgradeGrant, and it answers an Upgrade from a recorded holder only with UpgradeGrant.

The cache accepts a Fill for its Upgrade only after a snoop has invalidated the line, and an UpgradeGrant only when none has. It treats any other answer as an unexpected DAT flit.

Outcomes when requests meet
---------------------------

=============================================================== ===========================================================================
Case                                                            Outcome
=============================================================== ===========================================================================
A store and a later load to one dword                           the load returns the store's bytes (from the store buffer or the cache)
A load that partly overlaps a buffered store                    the load waits until the store has drained, then reads the cache
Two stores to one dword                                         they coalesce in the store buffer, the younger bytes win
Stores to different dwords                                      the order in which they become visible is free
A load, store or AMO to a line with a miss outstanding          it merges into that miss (at most 4 merged accesses) or waits, and takes effect in program order
Two misses to one set                                           each reserves its own victim way, a further miss waits while all 4 ways are reserved
A miss to a line that sits in the victim buffer                 it waits for the EvictAck, so the home sees the writeback before the read
A snoop and this cache's own ReadUnique for the line            the snoop is answered Invalid, the home serves the requests in its own order
A snoop and this cache's own Upgrade for a line in S or O       the state in the cache decides, SnpInvalid makes the line I, and the home answers the Upgrade with a Fill
A snoop and a line that was granted but not yet acknowledged    cannot happen, because the home holds the line until the ACK
A snoop and a victim entry                                      answered from the entry as in the snoop table, its writeback is then stale
A snoop between an LR and its SC                                the reservation is cleared and the SC fails
A snoop and an AMO, LR or SC on the line                        an atomic accepted after the cycle in which the SNP flit arrives is performed after the snoop, one accepted in or before that cycle may take effect before it
A FLUSH or POWER_DOWN and misses in flight                      the port closes, the walk starts once every miss and buffered store is done
Snoops during a flush                                           they are answered as usual, with the same latency
Responses of different operations                               the order is free
DAT flits of different transactions, and beats of one Fill      the order is free
REQ messages of the MSHRs, the victim buffer and the power      the order is free, arbitrated round robin, a WriteBackDirty is never split
controller
=============================================================== ===========================================================================

LR and SC
~~~~~~~~~

LR obtains the line in E or M, returns the dword and sets a reservation on the line. SC succeeds when the reservation is still set for its line and the line is still E or M. The reservation is cleared by the SC, by a later LR, by a snoop that hits the line, by the line's eviction, by a flush and by reset. When an LR caused a fill, the cache holds that fill's ACK until the SC completes or another atomic is accepted, at most 34 cycles after the LR's response when an ACK credit is there. The home keeps the line meanwhile, so a contended LR/SC loop makes progress without any snoop being delayed.

Registers
---------

.. include:: registers.rst

Power-down and attach
---------------------

After reset the block is not attached, the core port is closed and STATUS reads ATTACHING. Once both link-up levels are high it sends Attach and opens the port when AttachAck arrives.

The core port closes in the cycle after the write of FLUSH or POWER_DOWN completes (PREADY high). A request taken before then is finished before the walk starts.

A FLUSH command waits until every buffered store, every replay and every miss of the core is done. It then walks the 128 sets and evicts every valid line through the victim buffer (WriteBackDirty for M and O, EvictClean for E and S). Snoops are answered throughout. Once the last eviction is acknowledged, the port opens again and the block stays ATTACHED with every line invalid.

A POWER_DOWN command performs the same flush and then sends Detach once the victim buffer and the MSHRs are empty. On DetachAck the block is DETACHED and the port stays closed. A snoop that arrived before the DetachAck is still answered, and ``l1d_pwr_down_ready_o`` rises once the last SRSP flit of every such snoop has left. You may then stop the clock and remove power. While power is off, clamp every output to 0, so that the home sees the link fall and resets its endpoint, and hold ``rst_ni`` low until power and ``clk_i`` are back. Turn the clamp on from a flop on ``clk_i`` before the clock stops, as the synchronous reset under Reset, because the home takes the fall of the link-up like any other input. Release it while ``rst_ni`` is still low, because a block that leaves reset behind the clamp returns its SNP and DAT credits into it. The block then leaves reset and attaches as after power-up.

An ATTACH command rejoins a detached block without a reset. A reset also rejoins it, as described below.

Errors
------

=================================================================== =====================================================================
Case                                                                Behavior
=================================================================== =====================================================================
Fill with ``err`` on any flit                                       nothing is installed, every waiting load, LR or AMO not yet answered responds with ``err``, waiting stores are dropped, the LR sets no reservation, the ACK is still sent, sticky FILL_ERROR
AtomicData with ``err``                                             the AMO responds with ``err``, sticky FILL_ERROR
EvictAck with ``err``                                               the entry is freed, sticky EVICT_ACK_ERROR
DAT flit that matches no waiting transaction                        dropped, its credit returned, sticky DAT_UNEXPECTED
SNP while STATUS reads DETACHED, or ATTACHING with no Attach sent   answered Invalid, sticky SNOOP_DETACHED
AMO, LR or SC with strobes other than 0x0F, 0xF0 or 0xFF            no access, the reservation is left as it is, response with ``err``
LOAD, AMO, LR or SC with no strobes                                 no access, the reservation is left as it is, response with ``err``
STORE with no strobes                                               dropped, sticky STORE_STROBE
APB access to an unmapped address or an illegal command             PSLVERR
=================================================================== =====================================================================

A snoop that arrives after the Attach has left is answered as usual. ``l1d_irq_o`` is high while any sticky error bit is set whose enable bit is set.

Reset
-----

The reset takes effect asynchronously and is released on the clock through a synchronizer, so the block leaves reset two clock edges after ``rst_ni`` rises. Reset clears every control flop. Every line becomes I, the MSHRs, victim buffer and store buffer are emptied, every credit counter is zero and the block is not attached (STATUS reads ATTACHING). RAM contents are kept and ignored. No port accepts a transfer while the logic behind it is in reset: ready, credit returns and every valid output are low.

The block has one clock domain, so a reset of the block alone resets all of it. Reset the core and the APB requester with it, because an access in progress when the reset is asserted gets no response. A reset of the block while the home keeps running loses the lines the block held. The home must reset its endpoint for this cache at the same time, and it forgets this cache when the Attach arrives. For such a reset you must assert ``rst_ni`` synchronously to ``clk_i``, launched by a flop on ``clk_i`` and arriving within the 3.75 ns of every input. A reset of the home resets every cache with it, so the ``rst_ni`` of a cache must fall in the same cycle as the home's or earlier.

The control outputs (``l1d_core_req_ready_o``, ``l1d_core_rsp_valid_o``, ``l1d_home_link_up_o``, every ``l1d_home_*_valid_o`` and ``l1d_home_*_credit_o``, ``l1d_apb_pready_o``, ``l1d_apb_pslverr_o``, ``l1d_irq_o`` and ``l1d_pwr_down_ready_o``) leave their flops through a gate that holds them low from the moment ``rst_ni`` falls until the synchronizer releases the block. A valid, credit pulse, ready or level that the block raised at the edge before ``rst_ni`` falls is therefore withdrawn within that cycle and is never taken. These outputs change within 8.75 ns of the edge in that cycle, and the block's sign-off times the path from ``rst_ni`` through the gates to them. A receiver that keeps running through the reset must take them with that input delay, as the home does on its cache-port inputs. The payload outputs are not gated, because their valid is low.

Build options
-------------

=================== ======= ===================================================================================
Parameter           Default Effect when 0
=================== ======= ===================================================================================
``AMO_EN``          1       an AMO drains the store buffer and is sent as AtomicUncached, the old value returns in AtomicData
``SNOOP_FILTER_EN`` 1       the duplicate tags are left out, every snoop looks up the main tags, a snoop that misses responds in at most 4 cycles
=================== ======= ===================================================================================
