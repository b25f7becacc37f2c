// Register map of Jerez-ICE: the one source of every register, field, reset value and access
// type. dv/bin/gen_regs generates from it the C header (sw/jice_regs.h), the register document
// (doc/registers.rst), the IP-XACT description (syn/ipxact/jice_regs.xml) and the testbench's
// map (dv/top/jice_regmap_pkg.sv). The register RTL (rtl/regs) is written by hand and checked
// against the generated map by the register test (dv/top/top_regs).
//
// Access types: sw=r is RO (a write ends with PSLVERR and changes nothing), sw=rw is RW,
// sw=rw with onwrite=woclr is W1C, sw=w is a write-only field that reads zero. Bits outside
// every field read zero and ignore writes.

// Properties of this map beyond SystemRDL's own, read by dv/bin/gen_regs.
property jice_ring {
  type = boolean;
  component = reg;
};
property jice_wait_read {
  type = boolean;
  component = reg;
};
property jice_wait_write {
  type = boolean;
  component = reg;
};
property jice_secure {
  type = boolean;
  component = reg;
};
property jice_per_queue {
  type = boolean;
  component = field;
};
property jice_legal_min {
  type = longint unsigned;
  component = field;
};
property jice_legal_max {
  type = longint unsigned;
  component = field;
};
property jice_notes {
  type = string;
  component = addrmap;
};

// Field kinds
field jice_ro_f {
  sw = r;
  hw = w;
};
field jice_rw_f {
  sw = rw;
  hw = r;
};
field jice_w1c_f {
  sw = rw;
  hw = w;
  onwrite = woclr;
};

// A read-only wrapping 32-bit counter kept in the core clock domain
reg jice_counter_r {
  regwidth = 32;
  jice_wait_read = true;
  jice_ro_f COUNT[31:0] = 0;
  COUNT->desc = "count, wraps at 2^32";
};

addrmap jice {
  name = "Jerez-ICE register map";
  desc = "APB4 slave, 32-bit data, 12-bit address space (4 KiB), registers on 32-bit boundaries,
in the APB clock domain. A read or write of an unmapped address, a write to a read-only
register, a write to a ring register while its queue is enabled, or a write of a value outside
a field's legal range ends with PSLVERR and changes nothing. PSTRB must be all ones on writes
(else PSLVERR). Writes that the state of the queue forbids (Access details: a ring register of
a queue that is not idle, Q_PROD outside the ring, ENABLE = 1 or Q_PROD during a flush) also
end with PSLVERR and change nothing. No register holds or returns key or H bits.

Accesses that need the core domain wait in PREADY while the handshake crossing completes; the
others finish in the first cycle of the access phase. The accesses that wait are marked in the
Wait column: R for reads, W for writes. When PREADY rises on such a write, the core-domain copy
already holds the new value; a read returns the core-domain value at the time of the request.
An access refused by the decode (unmapped, read-only, strobes, a field's range, a ring register
of an enabled queue) never waits; a write refused by the state of the queue waits as the write
does and ends with PSLVERR.";
  jice_notes = "* Reset values are those of the Reset column; CONFIG reads the build configuration.
* An address with PADDR[1:0] not zero is unmapped (PSLVERR). PSTRB is ignored on reads.
* Secure-only access (built when the configuration's SecureRegs is 1, as in both shipped
  configurations): the registers marked S in the Wait column, and every register of a queue
  whose Q_PROT.AXPROT[1] is 0 (a secure queue), accept only secure accesses (PPROT[1] = 0). A
  non-secure access (PPROT[1] = 1) to them, read or write, ends with PSLVERR, changes nothing
  and reads zero. PPROT[0] and PPROT[2] are not checked. The check of a register kept in the core
  domain is made there: PPROT travels with the request through the handshake crossing, and the
  access waits as its register's accesses do before it ends with PSLVERR. IRQ_STATUS,
  IRQ_ENABLE, ERR_INFO and ERR_IDX stay open to non-secure accesses (one interrupt line serves
  both worlds). With SecureRegs 0 PPROT is not checked.
* The queue registers of queue n exist for n below CONFIG.QUEUES; the others are unmapped. The
  CPL bits of IRQ_STATUS and IRQ_ENABLE exist for the built queues only (the others read zero
  and ignore writes).
* Q_CTRL may be written while the queue is enabled (WEIGHT, or disabling it). FLUSH acts only in
  a write that also writes ENABLE = 0; in a write with ENABLE = 1 it is ignored. A flush drops
  the queue's prefetched descriptors, waits for its outstanding descriptor reads and for the
  completions of its jobs already taken, then sets CONS and CPL to PROD and sets FLUSHED;
  descriptors between the last completion record and PROD were dropped without a completion.
  FLUSHED clears when the queue is enabled again or another flush starts. While a flush is
  pending (from its write until FLUSHED), a Q_CTRL write with ENABLE = 1 and every Q_PROD write
  end with PSLVERR and change nothing, so PROD at the end of the flush is PROD at its start and
  no descriptor posted after the flush started is dropped; software waits for FLUSHED, then
  enables the queue and rings its doorbell. Disabling a queue without a flush keeps its
  prefetched descriptors, which run when it is enabled again.
* Ring registers (Q_RING_SIZE, Q_DBASE_LO/HI, Q_CBASE_LO/HI, Q_PROT) accept writes only while the queue
  is idle: Q_CTRL.ENABLE 0 (else PSLVERR at once), Q_STATUS.BUSY 0 (nothing prefetched, in
  flight or flushing) and Q_CPL equal to Q_PROD (nothing posted that has not completed); the
  last two are checked in the core domain, and a write refused by them waits and ends with
  PSLVERR. A flush makes a disabled queue idle. Indices are free-running 16-bit counters; the
  slot of index i is i mod 2^RING_SIZE; indices are compared modulo 2^16.
* Q_PROD may be written while no flush is pending. A new PROD must be at most 2^RING_SIZE
  ahead of the completions whose record write the engine has started ((PROD - R) mod 2^16 <=
  2^RING_SIZE, R between Q_CPL and Q_CONS: Q_CPL counts a record only at its write response,
  and software may take a record by its PHASE before that), and, unless the queue is disabled
  with Q_STATUS.BUSY 0, at most 2^RING_SIZE ahead of the current PROD (it never moves back
  below descriptors the engine may have requested). A write that breaks either rule overruns
  the ring: it ends with PSLVERR (the bus error of the CPU's store) and PROD keeps its value, so
  the engine never takes a descriptor slot that software has not refilled.
* Interrupt coalescing (Q_COAL, per queue, in the core clock domain, where the completion events
  are): a completion whose descriptor asks for an interrupt is pending until CPL[n] is raised.
  CPL[n] rises when COUNT completions are pending (COUNT 0 and 1: at each one) or when the
  oldest pending completion has waited TIMEOUT core cycles (TIMEOUT 0: no time-out). Raising
  CPL[n], and a write of 1 to CPL[n], restart the pending count and the time-out. COUNT and
  TIMEOUT reach the core domain as static copies written through the handshake crossing, as the
  ring registers do; Q_COAL may be written at any time, and a new value applies from the next
  core cycle to the completions already pending. Software clears CPL[n] before it reads Q_CPL
  and takes the completions, so that no completion is left without an interrupt.
* IRQ_STATUS: a cause that arrives in the same APB cycle as the W1C write of its bit stays set.
  Writes of IRQ_STATUS wait for the core domain, where the CPL bits written 1 restart the
  coalescing of their queues.
* ERR_INFO: an error of the completion record write itself is reported with status ST_WR_ERR.
  ERR_INFO and ERR_IDX keep their last value when VALID is cleared. INL_PN_CTX likewise keeps
  the context when VALID is cleared by the W1C of INL_PN.
* PN threshold events queue per context in the context store (a pending bit each) and are
  reported one at a time: a context is taken into INL_PN_CTX (setting IRQ_STATUS.INL_PN and
  VALID) only while IRQ_STATUS.INL_PN is clear, so software reads INL_PN_CTX, then clears
  INL_PN, and the next pending context follows. The transmit and receive PNs of a context are
  read and set through the key-load port, not through registers.
* The inline counters count frames that left the egress port; BUS_STALE counts R and B
  responses that no burst was waiting for (after a reset of the engine alone, see the
  integration document). All wrap at 2^32.";

  // -------------------------------------------------------------------------------------------
  // Global registers
  // -------------------------------------------------------------------------------------------
  reg {
    desc = "Identification.";
    field {
      sw = r;
      hw = na;
      desc = "0x4A494345 (\"JICE\")";
    } ID[31:0] = 0x4A494345;
  } ID @ 0x000;

  reg {
    desc = "Version of the register map.";
    field {
      sw = r;
      hw = na;
      desc = "major [31:16], minor [15:0]";
    } VERSION[31:0] = 0x00010000;
  } VERSION @ 0x004;

  reg {
    desc = "Build configuration (the Cfg parameter of the engine).";
    jice_ro_f QUEUES[3:0];
    QUEUES->desc = "NumQueues";
    jice_ro_f CONTEXTS[11:4];
    CONTEXTS->desc = "NumContexts - 1";
    jice_ro_f LANES[15:12];
    LANES->desc = "GhashLanes";
    jice_ro_f DATA128[16:16];
    DATA128->desc = "DataWidth is 128";
    jice_ro_f UNROLLED[17:17];
    UNROLLED->desc = "AesUnrolled";
    jice_ro_f KEYSIZES[20:18];
    KEYSIZES->desc = "AesKeySizes {256, 192, 128}";
  } CONFIG @ 0x008;

  reg {
    desc = "Engine control.";
    jice_secure = true;
    jice_wait_write = true;
    jice_rw_f ENABLE[0:0] = 0;
    ENABLE->desc = "the scheduler starts jobs";
  } CTRL @ 0x010;

  reg {
    desc = "Engine status.";
    jice_wait_read = true;
    jice_ro_f IDLE[0:0] = 1;
    IDLE->desc = "no look-aside job, inline frame or install's crypto-core work in flight";
    jice_ro_f KEYLOAD_BUSY[1:1] = 1;
    KEYLOAD_BUSY->desc = "a key-load request is in progress, or the sweep that clears every
context after reset (NumContexts core cycles)";
  } STATUS @ 0x014;

  reg {
    desc = "Interrupt causes; irq_o is the OR of (IRQ_STATUS and IRQ_ENABLE), one APB cycle
after either changes.";
    jice_wait_write = true;
    jice_w1c_f CPL[7:0] = 0;
    CPL->jice_per_queue = true;
    CPL->desc = "bit n: queue n wrote completions whose descriptors asked for an interrupt, as
Q_COAL of the queue decides";
    jice_w1c_f ERR[8:8] = 0;
    ERR->desc = "a job ended with a status other than ST_OK or ST_AUTH_FAIL";
    jice_w1c_f AUTH[9:9] = 0;
    AUTH->desc = "a job ended with ST_AUTH_FAIL";
    jice_w1c_f INL_PN[10:10] = 0;
    INL_PN->desc = "a context reached its PN threshold (INL_PN_THRESH or INL_XPN_THRESH): its
number is in INL_PN_CTX; clearing the bit lets the next pending context in";
    jice_w1c_f STALE[11:11] = 0;
    STALE->desc = "an AXI4 R or B response arrived that no burst was waiting for";
    jice_w1c_f CTX_ECC[12:12] = 0;
    CTX_ECC->desc = "a context word read for use had an uncorrectable (double-bit) ECC error";
  } IRQ_STATUS @ 0x020;

  reg {
    desc = "Interrupt enables, one per IRQ_STATUS bit.";
    jice_rw_f CPL[7:0] = 0;
    CPL->jice_per_queue = true;
    CPL->desc = "enable of IRQ_STATUS.CPL[n]";
    jice_rw_f ERR[8:8] = 0;
    ERR->desc = "enable of IRQ_STATUS.ERR";
    jice_rw_f AUTH[9:9] = 0;
    AUTH->desc = "enable of IRQ_STATUS.AUTH";
    jice_rw_f INL_PN[10:10] = 0;
    INL_PN->desc = "enable of IRQ_STATUS.INL_PN";
    jice_rw_f STALE[11:11] = 0;
    STALE->desc = "enable of IRQ_STATUS.STALE";
    jice_rw_f CTX_ECC[12:12] = 0;
    CTX_ECC->desc = "enable of IRQ_STATUS.CTX_ECC";
  } IRQ_ENABLE @ 0x024;

  reg {
    desc = "First error since IRQ_STATUS.ERR was cleared.";
    jice_ro_f STATUS[7:0] = 0;
    STATUS->desc = "completion status";
    jice_ro_f DETAIL[15:8] = 0;
    DETAIL->desc = "detail of ST_MALFORMED";
    jice_ro_f QUEUE[23:16] = 0;
    QUEUE->desc = "queue";
    jice_ro_f VALID[31:31] = 0;
    VALID->desc = "the other fields hold an error";
  } ERR_INFO @ 0x030;

  reg {
    desc = "Descriptor index of ERR_INFO.";
    jice_ro_f IDX[15:0] = 0;
    IDX->desc = "descriptor index";
  } ERR_IDX @ 0x034;

  reg {
    desc = "Minimum share of the crypto core's input for look-aside items under inline traffic.";
    jice_secure = true;
    jice_wait_write = true;
    jice_rw_f N[7:0] = 0;
    N->desc = "0: strict priority of the inline port (an inline slot always goes first). 1 to
255: once N inline slots have entered the crypto core while look-aside work waited (an item, or a
hash whose last block has entered), the next inline frame start (its J0 slot) waits one AES input
cycle, which goes to the look-aside path; a frame in progress is never cut. A look-aside job then
completes within the bound of the crypto core specification, section Look-aside minimum share";
  } INL_LA_SHARE @ 0x04C;

  reg {
    desc = "Transmit PN threshold of the inline port's contexts of 32-bit PNs (GCM-AES).";
    jice_secure = true;
    jice_wait_write = true;
    jice_rw_f THRESH[31:0] = 0xC0000000;
    THRESH->desc = "a protect that uses a PN at or above this value, an install whose initial PN
is, or a key-load PN set that moves the transmit next PN there raises the context's threshold
event, once per key";
  } INL_PN_THRESH @ 0x050;

  reg {
    desc = "Context of the PN threshold event being reported (IRQ_STATUS.INL_PN); the next
pending context's event comes when INL_PN is cleared.";
    jice_secure = true;
    jice_ro_f CTX[7:0] = 0;
    CTX->desc = "context";
    jice_ro_f VALID[31:31] = 0;
    VALID->desc = "CTX holds an event";
  } INL_PN_CTX @ 0x054;

  reg {
    desc = "Transmit PN threshold of the inline port's XPN contexts (GCM-AES-XPN), bits 31:0.";
    jice_secure = true;
    jice_wait_write = true;
    jice_rw_f THRESH[31:0] = 0x00000000;
    THRESH->desc = "bits 31:0 of the 64-bit threshold, compared as INL_PN_THRESH is for 32-bit
PNs; a write of INL_XPN_THRESH_HI or _LO applies to later compares at once (write HI first when
raising it)";
  } INL_XPN_THRESH_LO @ 0x058;

  reg {
    desc = "Transmit PN threshold of the inline port's XPN contexts, bits 63:32.";
    jice_secure = true;
    jice_wait_write = true;
    jice_rw_f THRESH[31:0] = 0xC0000000;
    THRESH->desc = "bits 63:32 of the 64-bit threshold";
  } INL_XPN_THRESH_HI @ 0x05C;

  jice_counter_r INL_PROTECTED @ 0x060;
  INL_PROTECTED->desc = "Inline frames protected (left without a flag).";
  jice_counter_r INL_VALIDATED @ 0x064;
  INL_VALIDATED->desc = "Inline frames validated (left without a flag).";
  jice_counter_r INL_ICV_FAIL @ 0x068;
  INL_ICV_FAIL->desc = "Inline frames that left with ICV_FAIL.";
  jice_counter_r INL_REPLAY_FAIL @ 0x06C;
  INL_REPLAY_FAIL->desc = "Inline frames that left with REPLAY_FAIL.";
  jice_counter_r INL_ERR @ 0x070;
  INL_ERR->desc = "Inline frames that left with any other error flag (MALFORMED, NO_KEY,
    PN_EXHAUST, POLICY_FAIL, CTX_ERR or RX_ERR; one count per frame).";
  jice_counter_r BUS_STALE @ 0x074;
  BUS_STALE->desc = "AXI4 R and B responses that no burst was waiting for (dropped).";

  reg {
    desc = "Context store reads whose word had a single-bit ECC error, corrected (key RAM and
PN RAM reads whose data were used; one per read, whatever the number of code words corrected).";
    jice_secure = true;
    jice_wait_read = true;
    jice_ro_f COUNT[31:0] = 0;
    COUNT->desc = "count, saturates at 0xFFFFFFFF";
  } CTX_ECC_CORR @ 0x078;

  reg {
    desc = "First uncorrectable ECC event of the context store since IRQ_STATUS.CTX_ECC was last
cleared: the word and context whose read found it. Held until the W1C of IRQ_STATUS.CTX_ECC;
the next such event is then captured (an event in the cycle of the clear is captured). The
fields keep their last value while VALID is clear.";
    jice_wait_read = true;
    jice_secure = true;
    jice_ro_f CTX[7:0] = 0;
    CTX->desc = "context number of the word";
    jice_ro_f CODE_WORD[12:8] = 0;
    CODE_WORD->desc = "first code word of the word with an uncorrectable syndrome (the layout of
the context store document, section ECC)";
    jice_ro_f PN_WORD[16:16] = 0;
    PN_WORD->desc = "1: the PN word (PN RAM), 0: the key word (key RAM); the key word when both
were found in the same cycle";
    jice_ro_f VALID[31:31] = 0;
    VALID->desc = "an event is captured";
  } CTX_ECC_ERR @ 0x07C;

  // -------------------------------------------------------------------------------------------
  // Queue registers: queue n at 0x100 + 0x40 * n
  // -------------------------------------------------------------------------------------------
  regfile {
    desc = "Registers of one descriptor queue.";

    reg {
      desc = "Queue control.";
      jice_wait_write = true;
      jice_rw_f ENABLE[0:0] = 0;
      ENABLE->desc = "the queue takes descriptors";
      field {
        sw = w;
        hw = r;
        singlepulse;
        desc = "write 1 with ENABLE = 0: drop prefetched descriptors, set CONS and CPL to PROD;
ENABLE = 1 and Q_PROD are refused until FLUSHED; reads 0";
      } FLUSH[1:1] = 0;
      jice_rw_f WEIGHT[11:8] = 0;
      WEIGHT->desc = "weighted round-robin weight (0 counts as 1)";
    } Q_CTRL @ 0x00;

    reg {
      desc = "Queue status.";
      jice_wait_read = true;
      jice_ro_f BUSY[0:0] = 0;
      BUSY->desc = "jobs prefetched or in flight";
      jice_ro_f FLUSHED[1:1] = 0;
      FLUSHED->desc = "a flush finished";
    } Q_STATUS @ 0x04;

    reg {
      desc = "Ring size.";
      jice_ring = true;
      jice_wait_write = true;
      jice_rw_f LOG2[3:0] = 2;
      LOG2->jice_legal_min = 2;
      LOG2->jice_legal_max = 12;
      LOG2->desc = "log2 of the ring entries, 2..12";
    } Q_RING_SIZE @ 0x08;

    reg {
      desc = "Descriptor ring base, low half (64-byte aligned).";
      jice_ring = true;
      jice_wait_write = true;
      jice_rw_f BASE[31:6] = 0;
      BASE->desc = "base address [31:6]";
    } Q_DBASE_LO @ 0x10;

    reg {
      desc = "Descriptor ring base, high half.";
      jice_ring = true;
      jice_wait_write = true;
      jice_rw_f BASE[15:0] = 0;
      BASE->desc = "base address [47:32]";
    } Q_DBASE_HI @ 0x14;

    reg {
      desc = "Completion ring base, low half (16-byte aligned).";
      jice_ring = true;
      jice_wait_write = true;
      jice_rw_f BASE[31:4] = 0;
      BASE->desc = "base address [31:4]";
    } Q_CBASE_LO @ 0x18;

    reg {
      desc = "Completion ring base, high half.";
      jice_ring = true;
      jice_wait_write = true;
      jice_rw_f BASE[15:0] = 0;
      BASE->desc = "base address [47:32]";
    } Q_CBASE_HI @ 0x1C;

    reg {
      desc = "Producer index (doorbell).";
      jice_wait_write = true;
      jice_rw_f IDX[15:0] = 0;
      IDX->desc = "written by software after it filled descriptors; at most the ring size
ahead of the completions whose record write has started";
    } Q_PROD @ 0x20;

    reg {
      desc = "Consumer index.";
      jice_wait_read = true;
      jice_ro_f IDX[15:0] = 0;
      IDX->desc = "descriptors the engine has taken";
    } Q_CONS @ 0x24;

    reg {
      desc = "Completion index.";
      jice_wait_read = true;
      jice_ro_f IDX[15:0] = 0;
      IDX->desc = "completion records written and acknowledged";
    } Q_CPL @ 0x28;

    reg {
      desc = "Interrupt coalescing of the queue.";
      jice_wait_write = true;
      jice_rw_f COUNT[7:0] = 0;
      COUNT->desc = "completions asking for an interrupt before CPL[n] rises (0 and 1: every
one)";
      jice_rw_f TIMEOUT[31:8] = 0;
      TIMEOUT->desc = "core cycles from the oldest pending completion to CPL[n] (0: no
time-out)";
    } Q_COAL @ 0x2C;

    reg {
      desc = "AXI4 protection type of the queue's transactions.";
      jice_ring = true;
      jice_wait_write = true;
      jice_secure = true;
      jice_rw_f AXPROT[2:0] = 2;
      AXPROT->desc = "ARPROT of the descriptor, list, IV and gather reads and AWPROT of the
scatter, tag and completion writes of the queue's jobs: bit 0 privileged, bit 1 non-secure,
bit 2 instruction; with bit 1 at 0 the queue's registers are secure-only";
    } Q_PROT @ 0x30;
  } Q[8] @ 0x100 += 0x40;
};
