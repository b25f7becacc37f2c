// AXI4 protocol checker for the master port of jice_top and the testbench memory behind it.
//
// Input-only module; the testbench connects it to the bus signals. Master-side checks: payload
// stable while valid waits for ready, INCR bursts of at most AxiMaxBurstBeats beats within one
// 4 KiB page, size no wider than the bus, the cache, protection, lock and QoS values of the
// architecture specification, read IDs below MaxReadBursts, AWID 0, at most MaxReadBursts reads
// outstanding, WLAST on the last beat of each write burst (W follows AW order; W may come before
// its AW), write strobes only on the byte lanes of the beat address, valids low in reset.
// Slave-side checks: R and B stable while waiting, RLAST on the last beat, R and B only for
// outstanding IDs, B only after the last W beat of its burst. Bus, ID and address widths and
// MaxReadBursts are the specification's values of the test's configuration (jice_tb_cfg_pkg);
// the burst limit, page size and attribute values come from the specification's constants of the
// reference model (jice_ref_spec), never from the RTL packages.
module jice_axi_checker
  import jice_tb_cfg_pkg::*;
#(
  localparam int unsigned StrbWidth = SpecDataWidth / 8,
  localparam int unsigned IdWidth   = SpecIdWidth,
  localparam int unsigned AddrWidth = SpecAddrWidth
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  // write address
  input logic [IdWidth-1:0]   awid_i,
  input logic [AddrWidth-1:0] awaddr_i,
  input logic [7:0]           awlen_i,
  input logic [2:0]           awsize_i,
  input logic [1:0]           awburst_i,
  input logic                 awlock_i,
  input logic [3:0]           awcache_i,
  input logic [2:0]           awprot_i,
  input logic [3:0]           awqos_i,
  input logic                 awvalid_i,
  input logic                 awready_i,
  // write data
  input logic [SpecDataWidth-1:0] wdata_i,
  input logic [StrbWidth-1:0] wstrb_i,
  input logic                 wlast_i,
  input logic                 wvalid_i,
  input logic                 wready_i,
  // write response
  input logic [IdWidth-1:0]   bid_i,
  input logic [1:0]           bresp_i,
  input logic                 bvalid_i,
  input logic                 bready_i,
  // read address
  input logic [IdWidth-1:0]   arid_i,
  input logic [AddrWidth-1:0] araddr_i,
  input logic [7:0]           arlen_i,
  input logic [2:0]           arsize_i,
  input logic [1:0]           arburst_i,
  input logic                 arlock_i,
  input logic [3:0]           arcache_i,
  input logic [2:0]           arprot_i,
  input logic [3:0]           arqos_i,
  input logic                 arvalid_i,
  input logic                 arready_i,
  // read data
  input logic [IdWidth-1:0]   rid_i,
  input logic [SpecDataWidth-1:0] rdata_i,
  input logic [1:0]           rresp_i,
  input logic                 rlast_i,
  input logic                 rvalid_i,
  input logic                 rready_i
);

  `include "jice_assert.svh"

  localparam int unsigned BusSize = $clog2(StrbWidth);
  localparam int unsigned MaxBurstBeats = jice_ref_pkg::jice_ref_spec::AxiMaxBurstBeats;
  localparam int unsigned PageBytes = jice_ref_pkg::jice_ref_spec::AxiPageBytes;
  localparam logic [1:0] BurstIncr = jice_ref_pkg::jice_ref_spec::AxiBurstIncr;
  localparam logic [3:0] AxCache = jice_ref_pkg::jice_ref_spec::AxiCache;
  localparam logic [2:0] AxProt = jice_ref_pkg::jice_ref_spec::AxiProt;
  localparam logic [IdWidth-1:0] WriteId = IdWidth'(jice_ref_pkg::jice_ref_spec::AxiWriteId);
  localparam int unsigned NumIds = 2 ** IdWidth;
  localparam int unsigned ResetHold = 3;

  // A burst stays inside one 4 KiB page: the aligned start plus its bytes ends at or before the
  // page end.
  function automatic bit page_ok(logic [AddrWidth-1:0] addr, logic [7:0] len, logic [2:0] size);
    longint unsigned start;
    longint unsigned bytes;
    start = longint'(addr[11:0]) & ~((64'd1 << size) - 1);
    bytes = (longint'(len) + 1) << size;
    return (start + bytes) <= PageBytes;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Master side: address channels
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(
    AwStable_A,
    awvalid_i && !awready_i |=> awvalid_i && $stable
    ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i, awqos_i}))
  `JICE_ASSERT(
    ArStable_A,
    arvalid_i && !arready_i |=> arvalid_i && $stable
    ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i, arqos_i}))
  `JICE_ASSERT(AwBurstIncr_A, awvalid_i |-> awburst_i == BurstIncr)
  `JICE_ASSERT(ArBurstIncr_A, arvalid_i |-> arburst_i == BurstIncr)
  `JICE_ASSERT(AwBurstLen_A, awvalid_i |-> awlen_i < 8'(MaxBurstBeats))
  `JICE_ASSERT(ArBurstLen_A, arvalid_i |-> arlen_i < 8'(MaxBurstBeats))
  `JICE_ASSERT(AwSize_A, awvalid_i |-> awsize_i <= 3'(BusSize))
  `JICE_ASSERT(ArSize_A, arvalid_i |-> arsize_i <= 3'(BusSize))
  `JICE_ASSERT(AwPage_A, awvalid_i |-> page_ok(awaddr_i, awlen_i, awsize_i))
  `JICE_ASSERT(ArPage_A, arvalid_i |-> page_ok(araddr_i, arlen_i, arsize_i))
  // AxPROT is the Q_PROT of the transaction's queue: its reset value unless the test sets
  // +axprot_per_queue (it then checks each transaction against its queue's Q_PROT)
  bit prot_any = 1'b0;
  initial prot_any = $test$plusargs("axprot_per_queue");
  logic aw_prot_ok;
  logic ar_prot_ok;
  assign aw_prot_ok = prot_any || (awprot_i == AxProt);
  assign ar_prot_ok = prot_any || (arprot_i == AxProt);
  `JICE_ASSERT(AwAttr_A,
               awvalid_i |-> awcache_i == AxCache && aw_prot_ok && !awlock_i && awqos_i == 4'd0)
  `JICE_ASSERT(ArAttr_A,
               arvalid_i |-> arcache_i == AxCache && ar_prot_ok && !arlock_i && arqos_i == 4'd0)
  `JICE_ASSERT(ArIdSlot_A, arvalid_i |-> 32'(arid_i) < SpecMaxReadBursts)
  // the write DMA issues every write with AWID 0 (responses in issue order)
  `JICE_ASSERT(AwId0_A, awvalid_i |-> awid_i == WriteId)
  `JICE_ASSERT(WStable_A, wvalid_i && !wready_i |=> wvalid_i && $stable({wdata_i, wstrb_i, wlast_i}
                                                                         ))

  // ---------------------------------------------------------------------------------------------
  // Slave side: response channels
  // ---------------------------------------------------------------------------------------------
  `JICE_ASSERT(RStable_A, rvalid_i && !rready_i |=> rvalid_i && $stable
                          ({rid_i, rdata_i, rresp_i, rlast_i}))
  `JICE_ASSERT(BStable_A, bvalid_i && !bready_i |=> bvalid_i && $stable({bid_i, bresp_i}))

  // ---------------------------------------------------------------------------------------------
  // Valids low in reset (after the reset synchronizers of jice_top have settled)
  // ---------------------------------------------------------------------------------------------
  int unsigned rst_cycles;
  always @(posedge clk_i) begin
    if (rst_ni) begin
      rst_cycles <= 0;
    end else if (rst_cycles < ResetHold) begin
      rst_cycles <= rst_cycles + 1;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni && rst_cycles >= ResetHold) begin
      if (awvalid_i || wvalid_i || arvalid_i) begin
        $error("%m: ResetIdle_A failed: AWVALID, WVALID or ARVALID high in reset");
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Burst tracking: WLAST, strobes, outstanding reads, RLAST, response IDs
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
  } burst_t;

  burst_t          aw_q[$];         // write bursts whose W beats have not all been seen
  int unsigned     w_only_q[$];     // beat counts of write bursts that ended before their AW
  int unsigned     w_beat;          // beats of the current write burst so far
  int unsigned     b_allowed[NumIds];  // write bursts per ID with AW and WLAST seen, no B yet
  int unsigned     aw_done_q[$];    // IDs of bursts whose AW came, waiting for WLAST
  int unsigned     ar_len_q[NumIds][$];
  int unsigned     r_beat[NumIds];
  int unsigned     reads_out;

  // The beat address of beat n of a burst, for the strobe check
  function automatic longint unsigned beat_addr(burst_t b, int unsigned n);
    longint unsigned aligned;
    aligned = b.addr & ~((64'd1 << b.size) - 1);
    return (n == 0) ? b.addr : aligned + (longint'(n) << b.size);
  endfunction

  function automatic logic [StrbWidth-1:0] lane_mask(burst_t b, int unsigned n);
    logic [StrbWidth-1:0] mask;
    longint unsigned      addr;
    longint unsigned      lo;
    longint unsigned      hi;
    addr = beat_addr(b, n);
    lo   = addr % StrbWidth;
    hi   = ((addr >> b.size) << b.size) % StrbWidth + (longint'(1) << b.size);
    mask = '0;
    for (int unsigned i = 0; i < StrbWidth; i++) begin
      if (i >= lo && i < hi) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q.delete();
      w_only_q.delete();
      aw_done_q.delete();
      w_beat    <= 0;
      reads_out <= 0;
      for (int unsigned i = 0; i < NumIds; i++) begin
        b_allowed[i] = 0;
        ar_len_q[i].delete();
        r_beat[i] = 0;
      end
    end else begin
      // AW handshake
      if (awvalid_i && awready_i) begin
        burst_t b;
        b.addr = longint'(awaddr_i);
        b.len  = int'(awlen_i);
        b.size = int'(awsize_i);
        if (w_only_q.size() != 0) begin
          // the data of this burst came first: check its length now
          int unsigned n;
          n = w_only_q.pop_front();
          if (n != b.len + 1) begin
            $error("%m: WLastBeat_A failed: %0d W beats for AWLEN %0d", n, b.len);
          end
          b_allowed[awid_i]++;
        end else begin
          aw_q.push_back(b);
          aw_done_q.push_back(int'(awid_i));
        end
      end
      // W handshake
      if (wvalid_i && wready_i) begin
        if (aw_q.size() != 0) begin
          burst_t b;
          b = aw_q[0];
          if ((wstrb_i & ~lane_mask(b, w_beat)) != '0) begin
            $error("%m: WStrbLanes_A failed: WSTRB %h outside the lanes of beat %0d at %h",
                   wstrb_i, w_beat, beat_addr(b, w_beat));
          end
          if (wlast_i != (w_beat == b.len)) begin
            $error("%m: WLastBeat_A failed: WLAST %0b on beat %0d of AWLEN %0d", wlast_i, w_beat,
                   b.len);
          end
          if (wlast_i || w_beat == b.len) begin
            void'(aw_q.pop_front());
            b_allowed[aw_done_q.pop_front()]++;
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end else begin
          if (wlast_i) begin
            w_only_q.push_back(w_beat + 1);
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
      // B handshake: only for a burst whose AW and last W were seen
      if (bvalid_i && bready_i) begin
        if (b_allowed[bid_i] == 0) begin
          $error("%m: BAfterWLast_A failed: B with ID %0d and no complete write burst", bid_i);
        end else begin
          b_allowed[bid_i]--;
        end
      end
      // AR and R
      if (arvalid_i && arready_i) begin
        ar_len_q[arid_i].push_back(int'(arlen_i));
      end
      if (rvalid_i && rready_i) begin
        if (ar_len_q[rid_i].size() == 0) begin
          $error("%m: RIdOutstanding_A failed: R with ID %0d and no read outstanding", rid_i);
        end else begin
          if (rlast_i != (r_beat[rid_i] == ar_len_q[rid_i][0])) begin
            $error("%m: RLastBeat_A failed: RLAST %0b on beat %0d of ARLEN %0d", rlast_i,
                   r_beat[rid_i], ar_len_q[rid_i][0]);
          end
          if (rlast_i) begin
            void'(ar_len_q[rid_i].pop_front());
            r_beat[rid_i] = 0;
          end else begin
            r_beat[rid_i]++;
          end
        end
      end
      reads_out <= reads_out + ((arvalid_i && arready_i) ? 1 : 0)
                 - ((rvalid_i && rready_i && rlast_i) ? 1 : 0);
      if (reads_out > SpecMaxReadBursts) begin
        $error("%m: ReadsOutstanding_A failed: %0d reads outstanding", reads_out);
      end
    end
  end

  // Unused in the checks above but part of the connected bus
  logic unused_data;
  assign unused_data = ^{wdata_i, rdata_i, bresp_i, rresp_i};

endmodule : jice_axi_checker
