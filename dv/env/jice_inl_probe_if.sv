// Probe of the crypto core's two item inputs inside jice_top, for the inline cover points and
// the performance test: the testbench connects the handshakes of the look-aside items (with
// job_last) and of the inline slots (with the flag of the slot that carries a frame's J0). A
// look-aside job is open from its first item taken to its job_last item; j0_mid pulses when an
// inline J0 slot is taken while one is open (an inline frame entering the core in the middle of
// a look-aside job). la_cycles and
// inl_cycles count the cycles in which each stream had an item taken.
interface jice_inl_probe_if (
  input logic clk,
  input logic rst_n
);

  logic            la_take;  // look-aside item taken by the core
  logic            la_job_last;  // ... and it is the job's last item
  logic            inl_take;  // inline item taken by the core
  logic            inl_j0;  // ... and it is a J0 item

  logic            la_open;
  logic            j0_mid;
  longint unsigned la_cycles = 0;
  longint unsigned inl_cycles = 0;
  longint unsigned j0_count = 0;
  longint unsigned j0_mid_count = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_open <= 1'b0;
    end else if (la_take) begin
      la_open <= !la_job_last;
    end
  end

  assign j0_mid = inl_take && inl_j0 && la_open;

  always @(posedge clk) begin
    if (rst_n) begin
      if (la_take) la_cycles <= la_cycles + 1;
      if (inl_take) inl_cycles <= inl_cycles + 1;
      if (inl_take && inl_j0) j0_count <= j0_count + 1;
      if (j0_mid) j0_mid_count <= j0_mid_count + 1;
    end
  end

  clocking cb @(posedge clk);
    default input #1step;
    input j0_mid, la_cycles, inl_cycles, j0_count, j0_mid_count, rst_n;
  endclocking

endinterface : jice_inl_probe_if
