// Random test of one jice_ram_2p instance against a model array (RAM unit test).
//
// Writes every word, then runs Ops cycles in phases of random length (busy, hold, read-heavy,
// mostly idle) with independent reads and writes, both in the same cycle to different addresses
// (a same-address pair is forbidden by the wrapper and never driven). Addresses come from a small
// hot set, the held address or the whole range. From the first read on, rd_data_o is checked in
// every cycle against the word the model array held at the last read: data held over idle
// cycles, over writes to other addresses and over writes to the held address. Disabled ports
// drive random addresses and data, which must be ignored. Inputs change on the falling edge;
// rd_data_o is sampled just before it. Each scenario must occur at least MinEvents times. At the
// end the macro models below the instance must be ExpMacros of ExpCell with JICE_ASAP7_MACROS
// defined and none without it (the expected grid typed in per size).
module jice_tb_ram_2p_check #(
  parameter int unsigned  Depth     = 64,
  parameter int unsigned  Width     = 32,
  parameter string        ExpCell   = "",     // macro of the mapping; "" for flops
  parameter int unsigned  ExpMacros = 0,      // macros in its grid
  parameter int unsigned  Ops       = 20000,  // random cycles after the fill
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  import jice_asap7_model_pkg::*;

  localparam int unsigned RandWords = (Width + 31) / 32;
  localparam int unsigned HotAddrs = 4;
  localparam int unsigned MinEvents = 50;
  localparam int unsigned MaxMessages = 10;

  typedef enum int unsigned {
    PhaseBusy,
    PhaseHold,
    PhaseReads,
    PhaseIdle
  } phase_e;

  // One cycle of the two ports
  typedef struct {
    bit                   rd;
    logic [AddrWidth-1:0] rd_addr;
    bit                   wr;
    logic [AddrWidth-1:0] wr_addr;
    logic [Width-1:0]     wr_data;
  } op_t;

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0]     wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [Width-1:0]     rd_data;

  jice_ram_2p #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i    (clk_i),
    .rst_ni   (1'b1),  // no reset: every access of the test is checked
    .test_en_i(1'b0),
    .wr_en_i  (wr_en),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data)
  );

  logic [Width-1:0]     model_mem [Depth];
  logic [Width-1:0]     exp_rd_data;
  bit                   exp_valid = 1'b0;
  logic [AddrWidth-1:0] held_addr;
  logic [AddrWidth-1:0] hot_addr [HotAddrs];
  int unsigned          n_checks = 0;
  int unsigned          n_reads = 0;
  int unsigned          n_read_write = 0;       // read and write in one cycle
  int unsigned          n_held = 0;             // checks after an edge without a read
  int unsigned          n_held_write_same = 0;  // ... with a write of the held address
  int unsigned          n_held_write_other = 0; // ... with a write of another address
  int unsigned          n_held_idle = 0;        // ... with no write
  int unsigned          n_read_after_write = 0; // read of the word written at the last edge
  int unsigned          errors = 0;
  string                scope_name;             // hierarchical name of this instance

  initial scope_name = $sformatf("%m");

  function automatic logic [Width-1:0] rand_word();
    logic [RandWords*32-1:0] value;
    for (int unsigned i = 0; i < RandWords; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value[Width-1:0];
  endfunction

  function automatic logic [AddrWidth-1:0] rand_addr();
    int unsigned pick = $urandom_range(99);
    if (pick < 40) begin
      return hot_addr[$urandom_range(HotAddrs-1)];
    end else if ((pick < 60) && exp_valid) begin
      return held_addr;
    end
    return AddrWidth'($urandom_range(Depth - 1));
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= MaxMessages) begin
      $display("%m: ERROR %s", msg);
    end
  endfunction

  function automatic void require_events(string what, int unsigned n);
    if (n < MinEvents) begin
      fail($sformatf("scenario not covered: %s (%0d times, at least %0d needed)", what, n, MinEvents
           ));
    end
  endfunction

  // With JICE_ASAP7_CELLS the clock gates are ICG cell models; the common cells specification
  // ("Clock gates of the RAM wrappers") gives one for a macro grid's hold register, Depth + 1
  // (rows and read register) for a flop array of rows of 8 bits or more, none for narrower rows
  function automatic void check_gates(string scope, bit in_macros);
    int unsigned n_icg;
    int unsigned exp_icg;
    exp_icg = in_macros ? 1 : ((Width >= 8) ? Depth + 1 : 0);
`ifndef JICE_ASAP7_CELLS
    exp_icg = 0;  // latch-and-AND gates, no cell models
`endif
    n_icg = count_instances("ICGx1_ASAP7_75t_R", scope);
    if (n_icg != exp_icg) begin
      fail($sformatf("clock gates: %0d ICG cell models, expected %0d", n_icg, exp_icg));
    end
  endfunction

  // Macro models below this instance, against the grid expected for the mapping
  function automatic void check_mapping(string scope);
    int unsigned n_all;
    int unsigned n_exp;
    int unsigned exp_n = 0;
`ifdef JICE_ASAP7_MACROS
    exp_n = ExpMacros;
`endif
    n_all = count_instances("", scope) - count_instances("ICGx1_ASAP7_75t_R", scope);
    n_exp = (ExpCell == "") ? 0 : count_instances(ExpCell, scope);
    if ((n_all != exp_n) || ((exp_n != 0) && (n_exp != exp_n))) begin
      fail($sformatf(
           "mapping: %0d macro models (%0d of %s), expected %0d", n_all, n_exp, ExpCell, exp_n));
    end
    check_gates(scope, n_all != 0);
    $display("%m: %0d x %0d, %0d macro models (%s), %0d checks, %0d reads, %0d held", Depth, Width,
             n_all, (n_all != 0) ? ExpCell : "flops", n_checks, n_reads, n_held);
  endfunction

  // Check the output of the last edge (op last), then drive op next and update the model
  task automatic step(input op_t next, input op_t last);
    @(negedge clk_i);
    if (exp_valid) begin
      n_checks++;
      if (rd_data !== exp_rd_data) begin
        fail($sformatf("rd_data_o %h, expected %h (word %0d)", rd_data, exp_rd_data, held_addr));
      end
      if (!last.rd) begin
        n_held++;
        if (last.wr && (last.wr_addr == held_addr)) begin
          n_held_write_same++;
        end else if (last.wr) begin
          n_held_write_other++;
        end else begin
          n_held_idle++;
        end
      end
    end
    rd_en   = next.rd;
    rd_addr = next.rd_addr;
    wr_en   = next.wr;
    wr_addr = next.wr_addr;
    wr_data = next.wr_data;
    // The read sees the array before this cycle's write (never the same address)
    if (next.rd) begin
      n_reads++;
      if (last.wr && (last.wr_addr == next.rd_addr)) begin
        n_read_after_write++;
      end
      if (next.wr) begin
        n_read_write++;
      end
      exp_rd_data = model_mem[next.rd_addr];
      exp_valid   = 1'b1;
      held_addr   = next.rd_addr;
    end
    if (next.wr) begin
      model_mem[next.wr_addr] = next.wr_data;
    end
  endtask

  initial begin
    phase_e      phase = PhaseBusy;
    int unsigned phase_left = 0;
    int unsigned read_pct;
    int unsigned write_pct;
    op_t         last;
    op_t         next;
    done_o   = 1'b0;
    errors_o = 0;
    rd_en    = 1'b0;
    rd_addr  = '0;
    wr_en    = 1'b0;
    wr_addr  = '0;
    wr_data  = '0;
    last     = '{default: '0};
    for (int unsigned i = 0; i < HotAddrs; i++) begin
      hot_addr[i] = AddrWidth'($urandom_range(Depth - 1));
    end
    // Fill: every word written once, in address order
    for (int unsigned i = 0; i < Depth; i++) begin
      next         = '{default: '0};
      next.rd_addr = AddrWidth'($urandom_range(Depth - 1));
      next.wr      = 1'b1;
      next.wr_addr = AddrWidth'(i);
      next.wr_data = rand_word();
      step(next, last);
      last = next;
    end
    for (int unsigned op = 0; op < Ops; op++) begin
      if (phase_left == 0) begin
        phase      = phase_e'($urandom_range(3));
        phase_left = $urandom_range(512, 32);
      end
      phase_left--;
      unique case (phase)
        PhaseBusy: begin
          read_pct  = 50;
          write_pct = 60;
        end
        PhaseHold: begin
          read_pct  = 3;
          write_pct = 60;
        end
        PhaseReads: begin
          read_pct  = 85;
          write_pct = 30;
        end
        default: begin
          read_pct  = 2;
          write_pct = 10;
        end
      endcase
      next.rd      = ($urandom_range(99) < read_pct);
      next.rd_addr = rand_addr();
      next.wr      = ($urandom_range(99) < write_pct);
      next.wr_addr = rand_addr();
      next.wr_data = rand_word();
      if (next.rd && next.wr && (next.rd_addr == next.wr_addr)) begin
        // Not allowed at the wrapper: move the write to another word
        next.wr_addr = (next.wr_addr == AddrWidth'(Depth - 1)) ? '0 : next.wr_addr + 1'b1;
      end
      step(next, last);
      last = next;
    end
    // The output of the last operation, then a few idle cycles
    for (int unsigned i = 0; i < 4; i++) begin
      next = '{default: '0};
      step(next, last);
      last = next;
    end
    require_events("read", n_reads);
    require_events("read and write in one cycle", n_read_write);
    require_events("data held over a cycle without a write", n_held_idle);
    require_events("data held over a write of another address", n_held_write_other);
    require_events("data held over a write of the held address", n_held_write_same);
    require_events("read of the word written in the cycle before", n_read_after_write);
    check_mapping(scope_name);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule : jice_tb_ram_2p_check
