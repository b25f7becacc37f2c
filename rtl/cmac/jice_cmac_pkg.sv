// Definitions of the AES-CMAC chaining unit (jice_cmac_chain): the slot count and the block
// pool depth from the configuration, and the AES meta field of a chained block.
//
// Sizing (CMAC chaining unit document, section "Microarchitecture"): a message of n blocks holds
// its slot for 1 + n (LA + 1) cycles; the unrolled pipeline needs about 15 slots for 64-byte
// messages at 16 cycles per job, and the slots cover the cycles a block waits for the AES input
// under GCM and inline traffic. The iterative AES holds four blocks: four slots in its loop and
// two ready to follow. The block pool, shared by the slots, holds the pending blocks of the
// messages in flight: a 4 KiB message on every queue at once (eight at zonal-gateway, two at
// body-controller), so that the formatter, which sends each message whole, reaches the next
// message while the earlier ones chain.
package jice_cmac_pkg;

  import jice_cfg_pkg::*;

  // Pending blocks of the pool: 4 KiB messages (256 blocks) on every queue
  localparam int unsigned CmacMsgBlocks = 256;
  // Slots of the unrolled and of the iterative pipeline, and the widest slot number
  localparam int unsigned CmacSlotsUnrolled = 24;
  localparam int unsigned CmacSlotsIterative = 6;
  localparam int unsigned CmacMaxSlots = 32;
  localparam int unsigned CmacSlotWidth = $clog2(CmacMaxSlots);

  // Takes the whole configuration (callers pass Cfg) and reads its AES implementation field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned jice_cmac_slots(jice_cfg_t cfg);
    return cfg.AesUnrolled ? CmacSlotsUnrolled : CmacSlotsIterative;
  endfunction

  function automatic int unsigned jice_cmac_pool_blocks(jice_cfg_t cfg);
    return CmacMsgBlocks * cfg.NumQueues;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // AES meta field of a chained block: its slot and whether it is the message's last block
  typedef struct packed {
    logic                     last;
    logic [CmacSlotWidth-1:0] slot;
  } jice_cmac_meta_t;

  localparam int unsigned CmacMetaWidth = $bits(jice_cmac_meta_t);

endpackage : jice_cmac_pkg
