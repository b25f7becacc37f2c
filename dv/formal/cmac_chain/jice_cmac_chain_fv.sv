// Formal wrapper of jice_cmac_chain (body-controller configuration, Slots = 2, a pool of 8
// blocks) for SymbiYosys through the read_slang frontend: the in-flight bookkeeping of the
// chaining unit.
//
// JICE_FV_COUNT undefined: the request properties (cmac_chain_slot.sby); defined: with
// JICE_FV_MAC the MAC property (cmac_chain_mac.sby), else the block count
// (cmac_chain_count.sby). Every input is free. Assumptions: reset in the first cycle only (no
// reset under traffic is proved); CMAC items only; a first block names a job tag with no
// message in progress, a later block one whose message is open; the AES returns only a slot
// that has a block in the AES, with the last flag it was issued with (a record per slot, set by
// each AES request taken). Assertions, one expression each (a register of the last cycle
// instead of |=>): a request names a slot below Slots with no block in the AES; a refused
// request is held; a MAC ends a complete message in progress; the blocks taken and not yet
// requested fit the pool and stage I. As concurrent SVA in Verilator (dv/unit/cmac*):
// AesStable_A, RetInFlight_A, MacLive_A, InFlightCount_A, PendRange_A of jice_cmac_chain.
`include "jice_cfg_types.svh"
module jice_cmac_chain_fv
  import jice_cfg_pkg::*;
  import jice_pkg::*;
  import jice_cmac_pkg::*;
#(
  parameter int unsigned Slots = 2,
  parameter int unsigned PoolBlocks = 8,
  localparam jice_cfg_t Cfg = JiceCfgBodyController,
  localparam type jice_item_t = `JICE_ITEM_T(Cfg),
  localparam int unsigned JobTagWidth = jice_job_tag_width(Cfg),
  localparam int unsigned NumJobs = 2 ** JobTagWidth,
  localparam int unsigned SlotWidth = $clog2(Slots)
) (
  input logic            clk_i,
  input logic            rst_ni,
  input logic            in_valid_i,
  input jice_item_t      in_item_i,
  input jice_aes_op_t    in_aes_op_i,
  input logic            aes_ready_i,
  input logic            ret_valid_i,
  input jice_cmac_meta_t ret_meta_i,
  input logic [127:0]    ret_block_i
);

  logic                   in_ready;
  logic                   aes_valid;
  jice_aes_op_t           aes_op;
  jice_cmac_meta_t        aes_meta;
  logic                   mac_valid;
  logic [JobTagWidth-1:0] mac_job;
  logic [127:0]           mac;
  logic                   busy;

  jice_cmac_chain #(
    .Cfg       (Cfg),
    .Slots     (Slots),
    .PoolBlocks(PoolBlocks)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .test_en_i  (1'b0),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_item_i  (in_item_i),
    .in_aes_op_i(in_aes_op_i),
    .aes_valid_o(aes_valid),
    .aes_ready_i(aes_ready_i),
    .aes_op_o   (aes_op),
    .aes_meta_o (aes_meta),
    .ret_valid_i(ret_valid_i),
    .ret_meta_i (ret_meta_i),
    .ret_block_i(ret_block_i),
    .mac_valid_o(mac_valid),
    .mac_job_o  (mac_job),
    .mac_o      (mac),
    .busy_o     (busy)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{aes_op, mac, busy};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Environment: messages by job tag, blocks in the AES by slot
  // ---------------------------------------------------------------------------------------------
  logic                in_take;
  logic                aes_take;
  logic                ret_slot_ok;
  logic [NumJobs-1:0]  live_q;       // first block in, MAC not yet
  logic [NumJobs-1:0]  open_q;       // first block in, last block not yet
  logic [Slots-1:0]    issued_q;     // a block of the slot is in the AES
  logic [Slots-1:0]    issued_last_q;
  logic [7:0]          blocks_q;     // blocks taken minus AES requests taken

  assign in_take     = in_valid_i && in_ready;
  assign aes_take    = aes_valid && aes_ready_i;
  assign ret_slot_ok = (32'(ret_meta_i.slot) < Slots) &&
                       issued_q[SlotWidth'(ret_meta_i.slot)] &&
                       (issued_last_q[SlotWidth'(ret_meta_i.slot)] == ret_meta_i.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      open_q        <= '0;
      issued_q      <= '0;
      issued_last_q <= '0;
      blocks_q      <= '0;
    end else begin
      if (mac_valid) live_q[mac_job] <= 1'b0;
      if (in_take && in_item_i.hash_first) begin
        live_q[in_item_i.job] <= 1'b1;
        open_q[in_item_i.job] <= !in_item_i.hash_last;
      end else if (in_take && in_item_i.hash_last) begin
        open_q[in_item_i.job] <= 1'b0;
      end
      if (ret_valid_i) issued_q[SlotWidth'(ret_meta_i.slot)] <= 1'b0;
      if (aes_take) begin
        issued_q[SlotWidth'(aes_meta.slot)]      <= 1'b1;
        issued_last_q[SlotWidth'(aes_meta.slot)] <= aes_meta.last;
      end
      blocks_q <= blocks_q + 8'(in_take) - 8'(aes_take);
    end
  end

  /* verilator lint_off PROCASSINIT */  // read_slang takes an initial state only this way
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic            aes_wait_q;
  jice_cmac_meta_t aes_meta_q;
  always_ff @(posedge clk_i) begin
    aes_wait_q <= rst_ni && aes_valid && !aes_ready_i;
    aes_meta_q <= aes_meta;
  end

  // verilog_format: off  (one clause of a property per line)
  always_comb begin
    if (init_q) begin
      ResetFirst_M : assume (!rst_ni);
    end else begin
      ResetOnce_M : assume (rst_ni);
    end
    if (rst_ni) begin
      InKind_M : assume (!in_valid_i || in_item_i.kind == ITEM_CMAC);
      InFirst_M : assume (!in_valid_i || !in_item_i.hash_first || !live_q[in_item_i.job]);
      InLater_M : assume (!in_valid_i || in_item_i.hash_first || open_q[in_item_i.job]);
      RetSlot_M : assume (!ret_valid_i || ret_slot_ok);
`ifndef JICE_FV_COUNT
      // One block in flight per slot, slot in range
      AesSlot_A : assert (!aes_valid || ((32'(aes_meta.slot) < Slots) &&
                                         !issued_q[SlotWidth'(aes_meta.slot)]));
      // A refused request is held (meta; the operands come from RAM read registers)
      AesHold_A : assert (!aes_wait_q || (aes_valid && aes_meta == aes_meta_q));
`elsif JICE_FV_MAC
      // A MAC ends a complete message in progress
      MacLive_A : assert (!mac_valid || (live_q[mac_job] && !open_q[mac_job]));
`else
      // The blocks taken and not yet in the AES fit the regions and stage I: no block is
      // lost from the count and none is issued twice
      Blocks_A : assert (blocks_q <= 8'(PoolBlocks + 1));
`endif
    end
  end
  // verilog_format: on

endmodule : jice_cmac_chain_fv
