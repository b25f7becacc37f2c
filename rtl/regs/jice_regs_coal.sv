// Interrupt coalescing of the register file, one counter pair per queue (core clock domain).
//
// A completion event of queue n whose descriptor asked for an interrupt is pending until the
// queue's CPL cause is raised (fire_o[n], one cycle). The cause is raised when COUNT completions
// are pending (COUNT 0 and 1: at each one), or when TIMEOUT (nonzero) core cycles have passed
// since the event of the oldest pending completion; raising it, and restart_i[n] (IRQ_STATUS.CPL
// written 1), restart the pending count and the time-out. COUNT and TIMEOUT are static copies
// of Q_COAL written by the core-domain register block; a new value applies from the next cycle
// to the completions already pending.
// Latency: fire_o in the cycle of the event that reaches COUNT, or TIMEOUT cycles after the
// oldest pending event. Completion events are at most one per cycle and have no ready.
`include "jice_assert.svh"
module jice_regs_coal
  import jice_cfg_pkg::*;
  import jice_regs_map_pkg::*;
  import jice_regs_pkg::*;
#(
  parameter jice_cfg_t Cfg = JiceCfgZonalGateway,
  localparam int unsigned NumQueues = Cfg.NumQueues,
  localparam int unsigned QueueWidth = jice_queue_width(Cfg)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // Q_COAL writes
  input  logic                  cfg_wr_i,
  input  logic [QueueWidth-1:0] cfg_qid_i,
  input  logic [31:0]           cfg_i,
  // restart of the queues whose IRQ_STATUS.CPL bit was written 1
  input  logic [NumQueues-1:0]  restart_i,
  // completion events
  input  logic                  evt_valid_i,
  input  logic [QueueWidth-1:0] evt_qid_i,
  input  logic                  evt_irq_i,
  // CPL cause per queue
  output logic [NumQueues-1:0]  fire_o
);

  `JICE_STATIC_ASSERT(NumQueuesRange_A, NumQueues >= 1 && NumQueues <= IrqStatusCplWidth,
                      "Cfg.NumQueues must be 1..8")

  localparam int unsigned CountWidth = QCoalCountWidth;
  localparam int unsigned TimeWidth = QCoalTimeoutWidth;

  // Per-queue state as vectors, for the assertions at module scope
  logic [NumQueues-1:0] hit_v;       // an event of the queue that asked for an interrupt
  logic [NumQueues-1:0] pending_v;   // completions pending

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic [CountWidth-1:0] count_d;     // Q_COAL.COUNT
    logic [CountWidth-1:0] count_q;
    logic [TimeWidth-1:0]  timeout_d;   // Q_COAL.TIMEOUT
    logic [TimeWidth-1:0]  timeout_q;
    logic [CountWidth-1:0] pending_d;   // completions waiting for the cause
    logic [CountWidth-1:0] pending_q;
    logic [TimeWidth-1:0]  elapsed_d;   // cycles since the oldest pending completion's event
    logic [TimeWidth-1:0]  elapsed_q;

    logic                  hit;
    logic [CountWidth-1:0] base_pending;
    logic [TimeWidth-1:0]  base_elapsed;
    logic [CountWidth-1:0] pending_next;
    logic                  count_fire;
    logic                  time_fire;
    logic                  fire;

    // Static copies of Q_COAL
    always_comb begin
      count_d   = count_q;
      timeout_d = timeout_q;
      if (cfg_wr_i && (cfg_qid_i == QueueWidth'(q))) begin
        count_d   = cfg_i[QCoalCountLsb+:CountWidth];
        timeout_d = cfg_i[QCoalTimeoutLsb+:TimeWidth];
      end
    end

    // A restart drops the pending count before this cycle's event is counted. The count never
    // wraps: it fires on reaching COUNT (at most 255), so it stays at most 254.
    assign hit          = evt_valid_i && evt_irq_i && (evt_qid_i == QueueWidth'(q));
    assign base_pending = restart_i[q] ? '0 : pending_q;
    assign base_elapsed = restart_i[q] ? '0 : elapsed_q;
    assign pending_next = base_pending + CountWidth'(hit);
    assign count_fire   = (pending_next != '0) && (pending_next >= count_q);
    assign time_fire    = (base_pending != '0) && (timeout_q != '0) &&
                          (base_elapsed >= timeout_q);
    assign fire         = count_fire || time_fire;
    assign fire_o[q]    = fire;
    assign hit_v[q]     = hit;
    assign pending_v[q] = (pending_q != '0);

    // The elapsed count starts at 1 in the cycle after the first pending event, so the cause
    // rises in the cycle where it reaches TIMEOUT. It counts only below TIMEOUT (it fires
    // there), so it never wraps; with TIMEOUT 0 it holds.
    always_comb begin
      pending_d = pending_next;
      elapsed_d = base_elapsed;
      if (fire || (pending_next == '0)) begin
        pending_d = '0;
        elapsed_d = '0;
      end else if (base_pending == '0) begin
        elapsed_d = TimeWidth'(1);
      end else if (timeout_q != '0) begin
        elapsed_d = base_elapsed + TimeWidth'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q   <= '0;
        timeout_q <= '0;
        pending_q <= '0;
        elapsed_q <= '0;
      end else begin
        count_q   <= count_d;
        timeout_q <= timeout_d;
        pending_q <= pending_d;
        elapsed_q <= elapsed_d;
      end
    end

    `JICE_ASSERT(PendingNoWrap_A, pending_q != '1)
  end

  // Assertions with sampled values stay at module scope: Verilator 5.052 evaluates $past and
  // |=> inside a generate loop with the signals of another loop instance.
  // No completion is lost: an event is either in the pending count or raises the cause
  `JICE_ASSERT(EventKept_A, ($past(hit_v & ~fire_o) & ~pending_v) == '0)
  // The cause rises only for pending completions
  `JICE_ASSERT(FireHasPending_A, (fire_o & ~pending_v & ~hit_v) == '0)

endmodule : jice_regs_coal
