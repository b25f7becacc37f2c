// Random test of one jice_ram_1p instance against a model array (RAM unit test).
//
// Writes every word, then runs Ops cycles of reads, writes and idle cycles in phases of random
// length (busy, hold, read-heavy, mostly idle). Addresses come from a small hot set, the held
// address or the whole range, so reads follow writes and writes hit the held word. From the
// first read on, rdata_o is checked in every cycle against the word the model array held at the
// last read: data held over idle cycles, over writes to other addresses and over writes to the
// held address. Idle cycles drive random we_i, addr_i and wdata_i, which must be ignored. Inputs
// change on the falling edge; rdata_o is sampled just before it. Each scenario must occur at least
// MinEvents times. At the end the macro models below the instance must be ExpMacros of ExpCell
// with JICE_ASAP7_MACROS defined and none without it (the expected grid typed in per size).
module jice_tb_ram_1p_check #(
  parameter int unsigned  Depth     = 256,
  parameter int unsigned  Width     = 32,
  parameter string        ExpCell   = "",     // macro of the mapping; "" for flops
  parameter int unsigned  ExpMacros = 0,      // macros in its grid
  parameter int unsigned  Ops       = 20000,  // random cycles after the fill
  parameter bit           ReadAll   = 1'b0,   // ReadAllRows of the instance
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

  logic                 rst_n;
  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0]     wdata;
  logic [Width-1:0]     rdata;

  jice_ram_1p #(
    .Depth      (Depth),
    .Width      (Width),
    .ReadAllRows(ReadAll)
  ) u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .test_en_i(1'b0),
    .req_i    (req),
    .we_i     (we),
    .addr_i   (addr),
    .wdata_i  (wdata),
    .rdata_o  (rdata)
  );

  logic [Width-1:0]     model_mem [Depth];
  logic [Width-1:0]     exp_rdata;
  bit                   exp_valid = 1'b0;
  logic [AddrWidth-1:0] held_addr;
  logic [AddrWidth-1:0] hot_addr [HotAddrs];
  int unsigned          n_checks = 0;
  int unsigned          n_reads = 0;
  int unsigned          n_held = 0;             // checks after an edge without a read
  int unsigned          n_held_write_same = 0;  // ... with a write of the held address
  int unsigned          n_held_write_other = 0; // ... with a write of another address
  int unsigned          n_held_idle = 0;        // ... with req_i low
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

  // Check the output of the last edge, then drive the next operation and update the model
  task automatic step(input bit do_req, input bit do_we, input logic [AddrWidth-1:0] a,
                      input logic [Width-1:0] d, input bit last_read, input bit last_write,
                      input logic [AddrWidth-1:0] last_addr);
    @(negedge clk_i);
    if (exp_valid) begin
      n_checks++;
      if (rdata !== exp_rdata) begin
        fail($sformatf("rdata_o %h, expected %h (word %0d)", rdata, exp_rdata, held_addr));
      end
      if (!last_read) begin
        n_held++;
        if (last_write && (last_addr == held_addr)) begin
          n_held_write_same++;
        end else if (last_write) begin
          n_held_write_other++;
        end else begin
          n_held_idle++;
        end
      end
    end
    req   = do_req;
    we    = do_we;
    addr  = a;
    wdata = d;
    if (do_req && !do_we) begin
      n_reads++;
      if (last_write && (last_addr == a)) begin
        n_read_after_write++;
      end
      exp_rdata = model_mem[a];
      exp_valid = 1'b1;
      held_addr = a;
    end else if (do_req) begin
      model_mem[a] = d;
    end
  endtask

  initial begin
    phase_e               phase = PhaseBusy;
    int unsigned          phase_left = 0;
    int unsigned          read_pct;
    int unsigned          write_pct;
    int unsigned          pick;
    bit                   last_read = 1'b0;
    bit                   last_write = 1'b0;
    logic [AddrWidth-1:0] last_addr = '0;
    logic [AddrWidth-1:0] a;
    done_o   = 1'b0;
    errors_o = 0;
    req      = 1'b0;
    we       = 1'b0;
    addr     = '0;
    wdata    = '0;
    // Reset of the read flag of the macro grid, then the fill
    rst_n    = 1'b0;
    repeat (2) @(negedge clk_i);
    rst_n = 1'b1;
    for (int unsigned i = 0; i < HotAddrs; i++) begin
      hot_addr[i] = AddrWidth'($urandom_range(Depth - 1));
    end
    // Fill: every word written once, in address order
    for (int unsigned i = 0; i < Depth; i++) begin
      step(1'b1, 1'b1, AddrWidth'(i), rand_word(), 1'b0, 1'b0, '0);
    end
    last_write = 1'b1;
    last_addr  = AddrWidth'(Depth - 1);
    for (int unsigned op = 0; op < Ops; op++) begin
      if (phase_left == 0) begin
        phase      = phase_e'($urandom_range(3));
        phase_left = $urandom_range(512, 32);
      end
      phase_left--;
      unique case (phase)
        PhaseBusy: begin
          read_pct  = 40;
          write_pct = 40;
        end
        PhaseHold: begin
          read_pct  = 3;
          write_pct = 50;
        end
        PhaseReads: begin
          read_pct  = 80;
          write_pct = 10;
        end
        default: begin
          read_pct  = 2;
          write_pct = 8;
        end
      endcase
      pick = $urandom_range(99);
      a    = rand_addr();
      if (pick < read_pct) begin
        step(1'b1, 1'b0, a, rand_word(), last_read, last_write, last_addr);
        last_read  = 1'b1;
        last_write = 1'b0;
      end else if (pick < read_pct + write_pct) begin
        step(1'b1, 1'b1, a, rand_word(), last_read, last_write, last_addr);
        last_read  = 1'b0;
        last_write = 1'b1;
      end else begin
        step(1'b0, 1'($urandom_range(1)), a, rand_word(), last_read, last_write, last_addr);
        last_read  = 1'b0;
        last_write = 1'b0;
      end
      last_addr = a;
    end
    // The output of the last operation, then a few idle cycles
    for (int unsigned i = 0; i < 4; i++) begin
      step(1'b0, 1'b0, '0, '0, last_read, last_write, last_addr);
      last_read  = 1'b0;
      last_write = 1'b0;
    end
    require_events("read", n_reads);
    require_events("data held over an idle cycle", n_held_idle);
    require_events("data held over a write of another address", n_held_write_other);
    require_events("data held over a write of the held address", n_held_write_same);
    require_events("read of the word written in the cycle before", n_read_after_write);
    check_mapping(scope_name);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule : jice_tb_ram_1p_check
