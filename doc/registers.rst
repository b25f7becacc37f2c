=============
Register map
=============

APB4 slave, 32-bit data, 12-bit address space (4 KiB), registers on 32-bit boundaries, in the
APB clock domain. A read or write of an unmapped address, a write to a read-only register, or a
write to a ring register while its queue is enabled ends with PSLVERR and changes nothing. PSTRB
must be all ones on writes (else PSLVERR). No register holds or returns key or H bits.

Accesses that need the core domain (ring configuration writes, doorbells, index reads) wait in
PREADY while the handshake crossing completes; the others finish in the access phase' first cycle.
In detail, the accesses that wait are writes of CTRL, Q_CTRL, Q_RING_SIZE, Q_DBASE_*, Q_CBASE_*
and Q_PROD, and reads of STATUS, Q_STATUS, Q_CONS and Q_CPL; when PREADY rises on such a write,
the core-domain copy already holds the new value. An access that ends with PSLVERR never waits.

Global registers
================

======  ============  ====  ==================================================================
Offset  Name          Type  Fields
======  ============  ====  ==================================================================
0x000   ID            RO    [31:0] 0x4A494345 ("JICE")
0x004   VERSION       RO    [31:0] 0x00010000
0x008   CONFIG        RO    [3:0] NumQueues, [11:4] NumContexts-1, [15:12] GhashLanes,
                            [16] DataWidth is 128, [17] AesUnrolled, [20:18] AesKeySizes
                            {256,192,128}
0x010   CTRL          RW    [0] ENABLE: the scheduler starts jobs
0x014   STATUS        RO    [0] IDLE: no job in flight, [1] KEYLOAD_BUSY
0x020   IRQ_STATUS    W1C   [7:0] CPL: queue i wrote a completion whose descriptor asked for an
                            interrupt, [8] ERR: a job ended with a status other than ST_OK or
                            ST_AUTH_FAIL, [9] AUTH: a job ended with ST_AUTH_FAIL
0x024   IRQ_ENABLE    RW    same bits as IRQ_STATUS; irq_o = OR of (IRQ_STATUS & IRQ_ENABLE)
0x030   ERR_INFO      RO    first error since ERR was cleared: [7:0] status, [15:8] detail,
                            [23:16] queue, [31] VALID
0x034   ERR_IDX       RO    [15:0] descriptor index of ERR_INFO
0x040   COAL          RW    reserved for interrupt coalescing (reads zero, writes ignored)
======  ============  ====  ==================================================================

Queue registers (queue n at 0x100 + 0x40 * n)
=============================================

======  ============  ====  ==================================================================
Offset  Name          Type  Fields
======  ============  ====  ==================================================================
0x00    Q_CTRL        RW    [0] ENABLE, [1] FLUSH (write 1 while ENABLE is 0: drop prefetched
                            descriptors, set CONS to PROD; reads 0), [11:8] WEIGHT (0 counts 1)
0x04    Q_STATUS      RO    [0] BUSY (jobs prefetched or in flight), [1] FLUSHED
0x08    Q_RING_SIZE   RW    [3:0] log2 of entries, 2..12 (other values: PSLVERR)
0x10    Q_DBASE_LO    RW    [31:6] descriptor ring base [31:6]; [5:0] read zero
0x14    Q_DBASE_HI    RW    descriptor ring base [AddrWidth-1:32]
0x18    Q_CBASE_LO    RW    [31:4] completion ring base [31:4]; [3:0] read zero
0x1C    Q_CBASE_HI    RW    completion ring base [AddrWidth-1:32]
0x20    Q_PROD        RW    [15:0] producer index: software writes it after filling descriptors
                            (doorbell)
0x24    Q_CONS        RO    [15:0] consumer index: descriptors the engine has taken
0x28    Q_CPL         RO    [15:0] completion index: completion records written and acknowledged
======  ============  ====  ==================================================================

Ring registers (RING_SIZE, DBASE, CBASE) accept writes only while Q_CTRL.ENABLE is 0.
Indices are free-running 16-bit counters; the slot of index i is i mod 2^RING_SIZE.

Access details
==============

* Reset values: every RW register resets to zero, except Q_RING_SIZE, which resets to 2;
  IRQ_STATUS, ERR_INFO and ERR_IDX reset to zero.
* An address with PADDR[1:0] not zero is unmapped (PSLVERR). PPROT is not checked. PSTRB is
  ignored on reads.
* Q_CTRL may be written while the queue is enabled (WEIGHT, or disabling it). FLUSH acts only in
  a write that also writes ENABLE = 0; in a write with ENABLE = 1 it is ignored. A flush drops the
  queue's prefetched descriptors, waits for its outstanding descriptor reads and for the
  completions of its jobs already taken, then sets CONS and CPL to PROD and sets FLUSHED;
  descriptors between the last completion record and PROD were dropped without a completion.
  FLUSHED clears when the queue is enabled again or another flush starts. Disabling a queue
  without a flush keeps its prefetched descriptors, which run when it is enabled again; flush a
  queue before changing its ring registers.
* Q_RING_SIZE: bits [31:4] are ignored. Q_DBASE_HI and Q_CBASE_HI hold base bits
  [AddrWidth-1:32]; the bits above read zero and writes to them are ignored.
* Q_PROD may be written at any time; indices are compared modulo 2^16.
* IRQ_STATUS: a cause that arrives in the same APB cycle as the W1C write of its bit stays set.
  ERR_INFO: an error of the completion record write itself is reported with status ST_WR_ERR.
  ERR_INFO and ERR_IDX keep their last value when VALID is cleared.
