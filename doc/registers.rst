APB registers
=============

The power controller is an APB4 completer with a 32-bit data bus and a 12-bit address. It runs on the
block's clock and reset. Every register is 32 bits wide at a word-aligned offset, and the C header
``sw/bb_l1d_regs.h`` gives the same offsets, masks and shifts under ``BB_L1D_`` names.

Every transfer takes one wait state: PREADY is asserted in the second cycle of the access phase, and
the block ignores a transfer while it is in reset. PSLVERR is asserted in the access phase of a transfer to an offset that is not in the map below,
to an offset that is not word aligned, or of a command that is not legal in the current state. Writes
use PSTRB per byte lane. Writes to read-only registers are ignored without an error, reads of
write-only registers return zero, and PPROT is ignored. Reserved bits read as zero.

Register map
------------

======  ===========  ======  ==========================================
Offset  Name         Access  Purpose
======  ===========  ======  ==========================================
0x000   ID           RO      Block identifier
0x004   CTRL         RW      Clock-gate override and interrupt enables
0x008   STATUS       RO      Attach, flush and detach progress
0x00C   CMD          WO      FLUSH, POWER_DOWN and ATTACH commands
0x010   ERROR        W1C     Sticky error causes
0x014   COUNT_CLEAR  WO      Event counter clear
0x100   COUNT0       RO      First of 13 event counters, 4 bytes apart
======  ===========  ======  ==========================================

Normal operation
----------------

After reset the block is not attached, the core port is closed and STATUS reads ATTACHING and BUSY.
As soon as the link to the home is up, the block sends Attach on its own, and ATTACHING stays set
until the AttachAck arrives. The block
is then ATTACHED and the core port opens. You do not need to write any register for this.

To write back every dirty line and empty the cache while the block stays attached, write FLUSH to CMD.
The core port closes in the cycle after the write completes (PREADY high), and a request taken
before then is finished before the walk starts. The block waits until the pipeline and the MSHRs are
idle, evicts every valid line set by set, and reopens the port once the victim buffer is empty. Poll
STATUS until FLUSHING clears.

To prepare the block for power removal, write POWER_DOWN to CMD. The port closes in the same way,
and the block performs the same flush, waits until the victim buffer and the MSHRs are empty and
sends Detach. On DetachAck it is DETACHED and the core port stays closed. The power-down-ready
output (``l1d_pwr_down_ready_o``) is asserted once the last SRSP flit of every snoop that arrived
before the DetachAck has left. To rejoin without a reset, write ATTACH to CMD.

While STATUS reads DETACHED, or reads ATTACHING and the Attach has not been sent yet (after reset or
after ATTACH), a snoop is answered Invalid without data and sets ERROR.SNOOP_DETACHED. Once the
Attach has left, snoops are answered as usual.

Commands
--------

Write exactly one command bit at a time. A write of zero to CMD does nothing. A write that sets more
than one command bit, or a command that is illegal in the current state, is rejected with PSLVERR and
has no effect.

============  ==================================================
Command       Legal when
============  ==================================================
FLUSH         STATUS reads ATTACHED with no other bit set
POWER_DOWN    STATUS reads ATTACHED with no other bit set
ATTACH        STATUS reads DETACHED with no other bit set
============  ==================================================

Register descriptions
---------------------

ID
~~

Offset 0x000.

======  =====  ======  ===========  =====================
Field   Bits   Access  Reset        Description
======  =====  ======  ===========  =====================
ID      31:0   RO      0xBB1D0100   Block identifier
======  =====  ======  ===========  =====================

CTRL
~~~~

Offset 0x004.

==============  =====  ======  =====  ===================================================
Field           Bits   Access  Reset  Description
==============  =====  ======  =====  ===================================================
CLOCK_OVERRIDE  0      RW      0      Forces every unit clock enable on when set
IRQ_ENABLE      12:8   RW      0      Enables the interrupt for ERROR bit n through bit 8+n
==============  =====  ======  =====  ===================================================

STATUS
~~~~~~

Offset 0x008. Exactly one of ATTACHING, ATTACHED, DETACHING and DETACHED is set at any time.
FLUSHING is set together with ATTACHED while a flush or the flush part of a power-down runs.

=========  =====  ======  =====  ============================================================
Field      Bits   Access  Reset  Description
=========  =====  ======  =====  ============================================================
ATTACHING  0      RO      1      Attach is pending, sent or waiting for AttachAck
ATTACHED   1      RO      0      The block is attached to the home
FLUSHING   2      RO      0      A flush is in progress and the core port is closed
DETACHING  3      RO      0      The flush is done and Detach is pending or waiting for DetachAck
DETACHED   4      RO      0      DetachAck was received, power may be removed once ``l1d_pwr_down_ready_o`` is high
BUSY       5      RO      1      ATTACHING, FLUSHING or DETACHING is set
=========  =====  ======  =====  ============================================================

CMD
~~~

Offset 0x00C. The bits are write-only and read as zero. A write with no command bit set has no
effect.

==========  =====  ======  =====  ==========================================
Field       Bits   Access  Reset  Description
==========  =====  ======  =====  ==========================================
FLUSH       0      WO      0      Writes back and invalidates every line
POWER_DOWN  1      WO      0      Flushes the cache, then detaches the block
ATTACH      2      WO      0      Attaches a detached block again
==========  =====  ======  =====  ==========================================

ERROR
~~~~~

Offset 0x010. A bit is set when its cause occurs and stays set until you write 1 to it. When a cause
occurs in the same cycle as the clear, the bit stays set. The interrupt output (``l1d_irq_o``) is
asserted while any ERROR bit is set whose CTRL.IRQ_ENABLE bit is also set.

===============  =====  ======  =====  ======================================================
Field            Bits   Access  Reset  Description
===============  =====  ======  =====  ======================================================
STORE_STROBE     0      W1C     0      A store with no byte strobes was dropped
SNOOP_DETACHED   1      W1C     0      A snoop arrived while DETACHED, or ATTACHING before the Attach was sent
DAT_UNEXPECTED   2      W1C     0      A DAT flit matched no waiting transaction
EVICT_ACK_ERROR  3      W1C     0      An EvictAck carried the error bit
FILL_ERROR       4      W1C     0      A fill carried the error bit and was not installed
===============  =====  ======  =====  ======================================================

COUNT_CLEAR
~~~~~~~~~~~

Offset 0x014. Writing 1 to bit n clears event counter n. A clear takes priority over an event in the
same cycle.

======  =====  ======  =====  ==========================================
Field   Bits   Access  Reset  Description
======  =====  ======  =====  ==========================================
CLEAR   12:0   WO      0      Clears the counters whose bits are set
======  =====  ======  =====  ==========================================

Event counters
~~~~~~~~~~~~~~

Counter n is at offset 0x100 + 4n. Each is 32 bits wide, read-only, reset to 0 and wraps to 0 after
0xFFFFFFFF.

=====  ======  ===================  =============================================================
Index  Offset  Name                 Counts
=====  ======  ===================  =============================================================
0      0x100   LOAD                 Loads accepted from the core, without LR and AMOs
1      0x104   STORE                Stores accepted from the core, without SC and AMOs
2      0x108   LOAD_HIT             Load hits
3      0x10C   MISS                 Accesses that take an MSHR, an Upgrade of an S or O line included
4      0x110   PHASED_LOAD          Loads that read the data bank after the tag compare. A load that the store buffer answers in full is not counted
5      0x114   LOAD_BANK_READ       Data-bank read enables caused by loads
6      0x118   SNOOP                Snoops received
7      0x11C   SNOOP_FILTERED       Missing snoops answered from the duplicate tags alone
8      0x120   SNOOP_DATA           Snoop responses that carried data
9      0x124   WRITEBACK            WriteBackDirty requests sent
10     0x128   EVICT_CLEAN          EvictClean requests sent
11     0x12C   FILL_FLIT            Fill flits taken by a waiting miss, error fills included. A DAT flit that matches no waiting transaction is not counted
12     0x130   MSHR_FULL            Cycles with every MSHR busy
=====  ======  ===================  =============================================================

A load or store that merges into a busy MSHR is not counted in MISS, and neither is the Upgrade that
an MSHR sends after a Shared fill with merged stores.
