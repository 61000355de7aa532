Bushbaby home node interface specification
==========================================

The Bushbaby home node (``bb_home``) is the directory home for four Bushbaby-L1D caches. It serializes their requests per line, keeps a snoop filter that records which caches hold each line, snoops only those caches, moves lines between caches and memory, and performs the atomics of caches built without ``AMO_EN``. It also serves one I/O port with non-caching reads and writes. You can use it alone: each cache port is the home end of the L1D's fabric link, the memory side is an AXI4 manager, and a port whose link-up input stays low is simply unused. This page gives everything that can be seen at its ports and registers. Where requests can meet on one line or resource, it gives the outcome, or says that the order is free.

The block has one clock (``clk_i``, 80 MHz) and one active-low asynchronous reset (``rst_ni``). Every output is driven from a flop. Every input may arrive up to 3.75 ns after the clock edge, and every input of a cache port or the I/O port up to 8.75 ns. Every output of a cache port or the I/O port arrives within 3.75 ns of the edge, and every other output within 8.75 ns.

Ports
-----

================================================ ====== ================= =====================================================
Port                                             Dir    Type              Meaning
================================================ ====== ================= =====================================================
``clk_i``                                        in     logic             clock
``rst_ni``                                       in     logic             asynchronous reset, active low
``l1d_home_link_up_i[3:0]``                      in     logic             cache end of each link is out of reset
``home_l1d_link_up_o[3:0]``                      out    logic             home end of each link is up
``l1d_home_req_valid_i``, ``l1d_home_req_i``     in     req_flit_t        REQ flit of each cache
``home_l1d_req_credit_o``                        out    logic             REQ credit return
``home_l1d_snp_valid_o``, ``home_l1d_snp_o``     out    snp_flit_t        SNP flit to each cache
``l1d_home_snp_credit_i``                        in     logic             SNP credit return
``l1d_home_srsp_valid_i``, ``l1d_home_srsp_i``   in     srsp_flit_t       SRSP flit of each cache
``home_l1d_srsp_credit_o``                       out    logic             SRSP credit return
``home_l1d_dat_valid_o``, ``home_l1d_dat_o``     out    dat_flit_t        DAT flit to each cache
``l1d_home_dat_credit_i``                        in     logic             DAT credit return
``l1d_home_ack_valid_i``, ``l1d_home_ack_i``     in     ack_flit_t        ACK flit of each cache
``home_l1d_ack_credit_o``                        out    logic             ACK credit return
``io_home_link_up_i``, ``home_io_link_up_o``     in/out logic             I/O link-up levels
``io_home_req_valid_i``, ``io_home_req_i``       in     io_req_flit_t     IOREQ flit
``home_io_req_credit_o``                         out    logic             IOREQ credit return
``home_io_rsp_valid_o``, ``home_io_rsp_o``       out    io_rsp_flit_t     IORSP flit
``io_home_rsp_credit_i``                         in     logic             IORSP credit return
``home_mem_ar_valid_o``, ``home_mem_ar_o``       out    axi_ax_t          AXI read address, ``mem_home_ar_ready_i`` in
``mem_home_r_valid_i``, ``mem_home_r_i``         in     axi_r_t           AXI read data, ``home_mem_r_ready_o`` out
``home_mem_aw_valid_o``, ``home_mem_aw_o``       out    axi_ax_t          AXI write address, ``mem_home_aw_ready_i`` in
``home_mem_w_valid_o``, ``home_mem_w_o``         out    axi_w_t           AXI write data, ``mem_home_w_ready_i`` in
``mem_home_b_valid_i``, ``mem_home_b_i``         in     axi_b_t           AXI write response, ``home_mem_b_ready_o`` out
``apb_home_psel_i`` and the rest                 in     APB4              register access, 12-bit address, 32-bit data
``home_apb_pready_o``, ``_prdata_o``             out    APB4              register access response
``home_apb_pslverr_o``                           out    logic             register access error
``home_irq_o``                                   out    logic             high while an enabled sticky error is set
================================================ ====== ================= =====================================================

The cache-port signals are packed arrays with one element per cache, and element ``p`` is cache port ``p``. The fabric flit types are defined in the package ``bb_fabric_pkg``, which the L1D uses too. The I/O and AXI types are defined in ``bb_home_pkg``. The first field of a packed type is the most significant.

Addresses
---------

Physical addresses are 40 bits and a line address is ``addr[39:6]``. The snoop filter indexes its 512 sets with line address bits 8:0 (address bits 14:6) and keeps bits 33:9 as the tag.

Cache ports
-----------

Each cache port is the home end of the link that the *Bushbaby-L1D interface specification* defines in its section Fabric port. The flit formats, the credit rules, the link-up handshake, the transaction IDs, the snoop response table and the ACK rule are exactly as given there. The home grants and holds these credits:

======== ================ ===================================================================
Channel  Credits          Notes
======== ================ ===================================================================
REQ      16 granted       returned when a header has been taken, and 8 for the data flits of a WriteBackDirty once its line has been written to memory or discarded
SNP      1 held           granted by the cache
SRSP     8 granted        returned in the cycle after each flit, because every SRSP flit sinks at once
DAT      4 held           granted by the cache
ACK      4 granted        returned in the cycle after each flit
======== ================ ===================================================================

The home's link-up output of a port rises only after the reset and the clear walk of the snoop filter are done (see Reset). It then stays high. The home returns its initial credits, one pulse per cycle, once both link-up levels of the port are high.

Because a cache needs 9 REQ credits to start a WriteBackDirty and the home keeps 8 of its 16 until the written line leaves the home, a cache has at most one WriteBackDirty in the home at a time. A slow memory therefore slows a cache's writebacks, but it never delays an EvictAck.

Home obligations
~~~~~~~~~~~~~~~~

The L1D specification lists the obligations of a home in its section Fabric port, Home obligations. The home meets them as follows.

========================================================= ====================================================================================
Obligation                                                How the home meets it
========================================================= ====================================================================================
serialize requests per line, no snoop to a cache for a    every request waits until no earlier request, open grant or queued eviction of its line remains; an open grant ends only with the ACK from that cache for that line
line between its Fill or UpgradeGrant and the ACK
process WriteBackDirty, EvictClean and Detach at once     these take a header path of their own that never waits on a transaction or a line; an EvictAck is sent when the message enters its port's eviction queue
EvictAck never before the last flit                       a WriteBackDirty enters the eviction queue only with all eight data flits in the port's staging buffer
acknowledge and discard a stale writeback                 a writeback from a cache that is no longer recorded is acknowledged and its data discarded
answer an Upgrade from a cache that no longer holds the   an Upgrade from a cache that is not recorded is handled as a ReadUnique and answered with a Fill
line with a Fill
grant S or E for ReadShared, E or M for ReadUnique, M for see Coherence below
UpgradeGrant
snoop with SnpShared for ReadShared and SnpInvalid for    see Coherence below; the requester is answered only after every snoop response
ReadUnique, Upgrade and AtomicUncached
record no copy after an error fill                        the requester is not added to the snoop filter when the memory read fails, or is removed again when its Fill had already started (see Memory port)
never block SNP or SRSP behind REQ                        snoops leave from per-cache sequencers and every SRSP flit sinks into a line buffer reserved with the transaction
never snoop a detached cache, forget it on Attach         a detached cache's presence bits are masked at every lookup and its queued snoops end as answered Invalid
take a snoop response that crosses a Detach               a Detach takes effect when it reaches the head of its port's header queue, so a snoop can still leave up to 3 cycles after the Detach flit when no eviction header of that cache waits ahead of it. Its response is taken as usual, and the DetachAck waits for it
AtomicUncached: snoop every holder, operate, AtomicData   see Coherence below
========================================================= ====================================================================================

The L1D specification asks the home to acknowledge each eviction within 24 cycles. That figure sets the L1D's streaming bandwidth, not its correctness: a later EvictAck is correct and only slower, which the L1D's streaming test shows with 40-cycle acknowledgements. The home acknowledges within 24 cycles in every test, including four caches flushing at once.

I/O port
--------

The I/O port carries non-caching reads and writes of whole lines. It has its own link-up levels with the same rules as a cache port, and two credited channels.

IOREQ (I/O agent to home, 16 credits granted by the home):

=============== ====== ============================================================
Field           Bits   Meaning
=============== ====== ============================================================
``msg``         1      ReadOnce 0, WriteUnique 1
``txn``         4      transaction ID, 16 IDs
``addr``        40     line address in bits 39:6, bits 5:0 zero
``data_flit``   1      1 on the data flits of a WriteUnique
``beat``        3      dword index of a data flit
``last``        1      1 on the last flit of a message
``data``        64     write data
``strb``        8      byte strobes of a data flit
=============== ====== ============================================================

A ReadOnce is one flit. A WriteUnique is a header flit followed by 8 data flits, beats 0 to 7 back to back, each with its strobes. A byte whose strobe is clear is not written. The agent needs 9 credits to start a WriteUnique, and the home keeps the 8 data credits until it has taken the data into a transaction, so at most one WriteUnique's data waits in the home.

IORSP (home to I/O agent, credits granted by the agent, 1 to 31):

=============== ====== ============================================================
Field           Bits   Meaning
=============== ====== ============================================================
``msg``         1      ReadData 0, Comp 1
``txn``         4      transaction ID of the request
``beat``        3      dword index of a ReadData flit
``last``        1      1 on the last flit
``err``         1      the request failed
``data``        64     read data, zero when ``err`` is set
=============== ====== ============================================================

ReadData is 8 flits in beat order, not necessarily back to back. Comp is one flit. A transaction ID may be reused once its answer has arrived. A ReadOnce returns the line as it is at the home's point of serialization and records no copy. A WriteUnique invalidates every cached copy, merges its bytes into the current line and writes the line to memory. Comp is sent once the merged line has left on the W channel. Every later request to the line waits for that write's B response before it reads memory, so any request that the home accepts after Comp sees the written bytes.

At most 4 I/O requests are carried out at a time, so an agent that holds back its IORSP credits delays only its own requests. The home performs the I/O requests to one line in the order in which it accepts them. Requests to different lines are unordered. Ordered writes across lines are the job of the agent or the bridge in front of it.

Memory port
-----------

The memory port is an AXI4 manager with a 40-bit address, 64-bit data and 4-bit IDs. Every transfer is one 64-byte line: INCR, ``len`` 7, ``size`` 3, a line-aligned address, ``lock`` 0, ``cache`` 0b0011, ``prot`` 0 and full write strobes.

* Reads use the transaction slot number (0 to 7) as ID, so at most 8 reads are outstanding. R beats of different IDs may come in any order and may interleave. ``home_mem_r_ready_o`` is always high.
* Writes use ID 0. AW and W follow the order in which the home decided the writes, one burst at a time on W. ``home_mem_b_ready_o`` is always high.
* A read of a line is not issued while a write of that line is queued, in progress or waiting for its B response, and a second write of a line follows the first in order. Writes of one line therefore reach memory in decision order, and a read sees the last decided write.
* Memory is read only when the snoop filter says that memory is current, or once the owner has answered without data. It is never read speculatively.

An R beat with SLVERR or DECERR fails the read and sets ERROR.MEM_READ. The requester then gets an error answer: an error Fill, an error ReadData, an error AtomicData or an error Comp. ReadData, AtomicData and Comp leave only after their burst has ended, so every flit of them carries ``err`` with zero data. A Fill can start before its burst has ended, and its flits can wait at the cache port. The flit of the first failed beat and every flit of that Fill that leaves after it carry ``err`` with zero data. A flit that leaves before it carries either the data of an OKAY beat or ``err`` with zero data. The cache then treats the whole Fill as an error fill (see the *Bushbaby-L1D interface specification*, DAT).

No copy is recorded for the requester. If the grant was already recorded in the snoop filter when the first flit of the Fill left, the home removes the requester again. The open grant holds the line until the ACK, so no other request sees that record. The ACK of an error Fill is still awaited, and nothing is written to memory for a failed AtomicUncached or WriteUnique. A B response with SLVERR or DECERR sets ERROR.MEM_WRITE, and the written data is lost.

Coherence
---------

The snoop filter records, for every line held by any cache, which caches hold it (presence) and whether one of them owns it. A line is owned when memory may be stale: its owner holds it in M, O or E. E can turn into M without a message, so a line granted E is recorded as owned by its only holder. The filter has 4,096 entries, twice the capacity of the four caches.

The home acts on a request as follows. ``r`` is the requesting cache.

==================== =========================================== ===================================================================================================
Request              Snoop filter                                Action
==================== =========================================== ===================================================================================================
ReadShared           no holder                                   read memory, Fill E, ``r`` owns the line
ReadShared           other holders, none owns it                 read memory, Fill S, ``r`` added
ReadShared           owned by another cache ``w``                SnpShared to ``w``. OwnedData: Fill S with ``w``'s data, ``w`` keeps O. Shared: ``w`` becomes a sharer, read memory, Fill S. Invalid: ``w`` removed, read memory. InvalidData: ``w`` removed, its data written to memory and used for the Fill. After Invalid or InvalidData the Fill is E (``r`` owns the line) if no holder remains, else S
ReadUnique           any                                         SnpInvalid to every other holder. Memory is read at once unless another cache owns the line, else only when the owner answers without data. Fill M when the data came from an InvalidData response, else E. ``r`` becomes the only holder and owner
Upgrade              ``r`` recorded                              SnpInvalid to every other holder, UpgradeGrant (M), snoop data dropped, ``r`` becomes the only holder and owner
Upgrade              ``r`` not recorded                          as ReadUnique, answered with a Fill
AtomicUncached       any                                         SnpInvalid to every holder including ``r``. The line comes from an owner's InvalidData or from memory. The operation is performed on the addressed dword, the line is written to memory and AtomicData returns the old dword. No holder remains and no ACK follows
ReadOnce             owned by ``w``                              SnpShared to ``w``. OwnedData: ReadData from its data. Shared: ``w`` becomes a sharer, ReadData from memory. Invalid: ``w`` removed, ReadData from memory. InvalidData: ``w`` removed, its data written to memory and returned. No holder is added
ReadOnce             not owned                                   read memory, ReadData
WriteUnique          any                                         SnpInvalid to every holder. The bytes that the request does not write come from an owner's InvalidData, or from memory (not read when all 64 strobes are set). The merged line is written to memory, no holder remains, Comp
==================== =========================================== ===================================================================================================

Snoops of one request go out to their caches in parallel. Each cache has at most one snoop outstanding, so snoops to a busy cache wait in order. The home writes the data of an InvalidData response to memory unless it grants the requester M. A snoop response never adds a holder. The AtomicUncached operations are those of the L1D specification (all nine A-extension functions on 32 or 64 bits, selected by the strobes).

When every way of a set is taken, a request that needs an entry makes room by back-invalidation. Each set has a victim pointer that steps round its ways. The first way at or after the pointer that is not reserved for a transaction in progress is chosen, and the pointer moves past it. The line of that way is then back-invalidated as an internal request of the home: it waits behind the earlier requests, open grants and queued evictions of that line like any request, sends SnpInvalid to every holder, writes an owner's InvalidData to memory and frees the entry. The request that found the set full waits until the back-invalidation has ended and then looks up the snoop filter again. If another request has taken the freed way in the meantime, the same happens again. At most 4 back-invalidations are in progress at a time, and a request that finds the set full while all 4 are busy looks up again once they have ended. BACK_INVALIDATE counts the entries freed this way.

Outcomes when requests meet
---------------------------

============================================================== ===================================================================================
Case                                                           Outcome
============================================================== ===================================================================================
two caches, or a cache and the I/O port, request one line      served one at a time in the order the home accepts them; the second waits until the first has ended, and for a Fill or UpgradeGrant until its ACK
requests to different lines                                    the order is free, up to 8 transactions at once; among the waiting requests whose lines are free the oldest is admitted first
a request to a line with an eviction in an eviction queue      waits until the eviction has been applied to the snoop filter
a WriteBackDirty that crosses a snoop of its line              if the snoop reaches the victim entry first, it is answered InvalidData, the slot uses that data and the writeback is discarded or written with the same data; if the EvictAck reaches the cache first, the snoop is answered Invalid and the slot reads memory after the writeback has been written
an Upgrade racing a ReadUnique of another cache                whichever the home accepts first is served first; the Upgrade that loses its copy is answered with a Fill
a request and an eviction of the same line from one cache      the L1D waits for the EvictAck, but the request can still find the eviction queued, and then waits until it has been applied
all 8 transaction slots busy                                   new requests wait in the request table, whose entries cannot run out
a full snoop-filter set                                        the request waits and retries
two answers to one cache                                       the order of DAT flits of different transactions is free, Fill beats may come in any order
============================================================== ===================================================================================

Errors
------

=========================================================================== =====================================================================
Case                                                                        Behavior
=========================================================================== =====================================================================
memory read error                                                           error Fill, ReadData, AtomicData or Comp (see Memory port), ACK still awaited, no holder recorded, ERROR.MEM_READ
memory write error                                                          ERROR.MEM_WRITE, the data is lost
request on a transaction ID that is already open, or above 7 from a cache   flit dropped, credit returned, ERROR.PROTOCOL with the port number
ACK that matches no open grant                                              flit dropped, credit returned, ERROR.PROTOCOL with the port number
SRSP while no snoop to that cache is outstanding, or for another line       flit dropped, credit returned, ERROR.PROTOCOL with the port number
WriteBackDirty data flit without its header, or a header cut short          flits dropped, credits returned, ERROR.PROTOCOL with the port number
WriteUnique data flit without its header                                    flit dropped, credit returned, ERROR.PROTOCOL with port 4
WriteUnique whose data flits stop before beat 7                             not detected. The staging buffer takes the port's next data flits as the missing beats, and a WriteUnique header that arrives meanwhile is dropped with its credit returned and ERROR.PROTOCOL with port 4
APB access to an unmapped address                                           PSLVERR
=========================================================================== =====================================================================

``home_irq_o`` is high while any ERROR bit is set whose enable bit in CTRL is set.

Registers
---------

The registers are an APB4 completer with a 12-bit address and 32-bit data. Every transfer takes one wait state. PSLVERR is asserted for an offset outside the map. Writes to read-only registers are ignored, reserved bits read as zero, and PPROT is ignored. The C header ``sw/bb_home_regs.h`` gives the offsets, masks and shifts under ``BB_HOME_`` names.

======== ============ ======== ============================================================================
Offset   Name         Access   Contents
======== ============ ======== ============================================================================
0x000    ID           RO       0xBB400100
0x004    CTRL         RW       bits 3:0 IRQ_ENABLE, one per ERROR bit
0x008    STATUS       RO       bits 3:0 LINK_UP of each cache port (both link-ups high), bits 7:4 DETACHED, bits 11:8 SCRUBBING, bit 12 IO_LINK_UP, bit 16 READY (clear walk done), bit 17 BUSY (a transaction is in progress)
0x010    ERROR        W1C      bit 0 PROTOCOL, bit 1 MEM_READ, bit 2 MEM_WRITE, bit 3 LINE_LOST
0x014    ERROR_PORT   RO       bits 2:0 port of the first protocol error since PROTOCOL was clear (0 to 3 caches, 4 I/O), bit 8 VALID
0x018    COUNT_CLEAR  WO       writing 1 to bit ``i`` clears counter ``i``
0x100    COUNT0       RO       first of 15 event counters, 4 bytes apart
======== ============ ======== ============================================================================

The counters are 32 bits wide and wrap.

===== ================= ===========================================================
Index Name              Counts
===== ================= ===========================================================
0     READ_SHARED       ReadShared requests taken
1     READ_UNIQUE       ReadUnique requests taken
2     UPGRADE           Upgrade requests taken
3     ATOMIC            AtomicUncached requests taken
4     READ_ONCE         ReadOnce requests taken
5     WRITE_UNIQUE      WriteUnique requests taken
6     WRITEBACK         WriteBackDirty messages entered into an eviction queue
7     EVICT_CLEAN       EvictClean messages entered into an eviction queue
8     SNOOPS            snoops sent
9     NO_SNOOP          requests that needed no snoop
10    BACK_INVALIDATE   snoop-filter entries reclaimed by back-invalidation
11    MEM_READ          AXI read bursts
12    MEM_WRITE         AXI write bursts
13    CACHE_TO_CACHE    answers that used data from a snoop response
14    LINE_LOST         lines lost by an endpoint reset
===== ================= ===========================================================

Reset
-----

``rst_ni`` is asserted asynchronously and released through a synchronizer, so the block leaves reset two clock edges after ``rst_ni`` rises. Reset clears every control flop, every queue and every transaction. While the block is in reset every output valid, ready and credit return is low, so no port accepts a transfer. After reset the home clears its snoop filter, one set per cycle, and raises its link-up outputs when the walk is done (512 cycles). STATUS.READY then reads 1. The contents of memory are kept.

A reset of the home loses every line the caches hold, and every cache and the I/O agent must be reset with it, in the same cycle or earlier, so the home and its caches leave reset together. Reset the memory's side of the AXI port (the interconnect and the memory controller) and the APB requester with the home too, because a burst or an access that the reset cuts short is never completed, and the memory would take the next burst's data as the rest of it.

Endpoint reset
~~~~~~~~~~~~~~

A link-up input that falls while the home runs means that the device at that port is being reset. That device must assert its reset synchronously to ``clk_i`` (see the *Bushbaby-L1D interface specification*, Reset). The home's sign-off times every input of a cache port or the I/O port (link-up, valids, flits and credit returns) with the input delay given at the top of this page, which is the clock period less the 3.75 ns output delay of the partner. A fall of these inputs at such a reset is therefore taken as an ordinary change within the cycle.

When the link-up falls, the home resets its own end of the port: its ingress queues are emptied, its credit counters are zero, an incomplete WriteBackDirty is dropped, the port's requests that wait in the request table are dropped, and its open grants are released. A WriteBackDirty that has entered the eviction queue (its EvictAck is sent in that cycle) is kept and written. One that has not yet entered it is dropped with its data, even when its last flit has arrived, and its line stays recorded to the cache, so the line counts as lost if the cache owned it. No flit is taken on that port while its link-up input is low, and no flit or credit pulse is sent from the cycle after it falls. When the link-up rises again, the home returns its initial credits as at the first link-up, less the 8 data credits of a writeback line that the home still holds, and returns those when the line is written. The home's own link-up output stays high throughout.

From the cycle its link-up input falls, the cache counts as detached, and the lines it held as lost, until it is attached again. The home handles those lines as follows.

* A snoop to the cache that is outstanding when the link falls, and every snoop queued for it, ends as answered Invalid.
* When that cache is the recorded owner of the line, the transaction treats the line as lost. It sends SnpInvalid to every other holder and reads memory only after their answers, so the requester becomes the only holder (a ReadShared gets Fill E, a ReadOnce records no holder). The same applies when a lookup finds the line owned by a cache that is detached after a reset, or marked lost by the scrub.
* A transaction of the reset cache itself is completed without its answer. It records no copy for the cache, and data that it took from another cache's InvalidData is written to memory. Once the last flit of a Fill has been passed to the port's DAT queue, the transaction has ended and the line belongs to the cache, so a reset that then drops the flit loses the line like any other line the cache owned.
* When the cache sends Attach, the home waits until every transaction that was in progress has ended, then scrubs the cache from all 512 sets of the snoop filter (STATUS.SCRUBBING is set meanwhile) and then sends AttachAck. A line that the cache owned is freed when no other cache holds it. Otherwise its entry stays marked as lost, and the next request to the line invalidates the other holders first. The same scrub runs before the AttachAck of a cache that detached without a reset. The first Attach of a cache after the home's own reset needs no scrub, because the clear walk has emptied the snoop filter.
* Every line that a reset cache owned counts once in LINE_LOST and sets ERROR.LINE_LOST. It is counted when the cache's presence bit leaves its entry, by the transaction or by the scrub, whichever comes first.
* After the link-up rises again, the home returns the port's initial REQ credits only once every request of the port from before the reset has ended, so the cache can reuse any transaction ID at once.

The I/O port's reset drops its waiting requests in the same way, completes its requests in progress without their answers, and returns its IOREQ credits once they have ended.

Performance
-----------

============================================================================================================================ =================
Figure                                                                                                                       Target
============================================================================================================================ =================
REQ flit at the input to AR valid, uncontended request to a line with no holder                                              at most 6 cycles
R beat at the input to its DAT flit at the output, Fill streamed from memory, no other flit for that cache in the same cycle at most 2 cycles
REQ needing snoops to the first SNP flit, uncontended, target caches idle                                                    at most 6 cycles
last SRSP flit with data to the first DAT flit of the Fill                                                                   at most 3 cycles
EvictAck after the last flit of a WriteBackDirty or the EvictClean                                                           at most 24 cycles
AXI R channel busy, four caches streaming reads of distinct lines, 40-cycle memory                                           at least 90%
requests to a line held by no other cache that send no snoop                                                                 at least 95%
============================================================================================================================ =================

The figures measured on the design are given in the README with the make target that measured them.
