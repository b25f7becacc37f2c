============
Common cells
============

Every unit builds on these cells of ``rtl/common/``. All have active-low asynchronous reset
(``rst_ni``), check their parameters at elaboration and carry concurrent assertions on their
handshakes. Streams follow the valid/ready contract of the architecture specification.

=================  ============================================================================
Cell               Ports and behaviour
=================  ============================================================================
jice_fifo          ``#(type T = logic, int unsigned Depth = 2)``; ``clk_i, rst_ni, flush_i,
                   in_valid_i, in_ready_o, in_data_i, out_valid_o, out_ready_i, out_data_o,
                   count_o``. Flop storage, registered output, full throughput at any Depth >= 1
                   (Depth 1 takes a new entry the cycle after the old one leaves). ``count_o``
                   is $clog2(Depth+1) bits.
jice_spill_reg     ``#(type T = logic)``; ``clk_i, rst_ni, in_valid_i, in_ready_o, in_data_i,
                   out_valid_o, out_ready_i, out_data_o``. Two entries: cuts the valid, data and
                   ready paths, full throughput.
jice_ram_1p        ``#(int unsigned Depth, int unsigned Width)``; ``clk_i, req_i, we_i,
                   addr_i, wdata_i, rdata_o``. Synchronous, one port, read data one cycle after
                   a read request, held until the next read. Arrays over 4,096 bits map to ASAP7
                   macros when ``JICE_ASAP7_MACROS`` is defined.
jice_ram_2p        ``#(int unsigned Depth, int unsigned Width)``; ``clk_i, wr_en_i, wr_addr_i,
                   wr_data_i, rd_en_i, rd_addr_i, rd_data_o``. One write and one read port,
                   read latency one cycle, a read of the address being written returns the old
                   data. Macro mapping as for jice_ram_1p.
jice_clk_gate      ``clk_i, en_i, test_en_i, clk_o``: latch-based integrated clock gate model;
                   ``test_en_i`` forces the clock on for scan.
jice_sync          ``#(int unsigned Width = 1, logic [Width-1:0] ResetValue = '0)``; ``clk_i,
                   rst_ni, d_i, q_o``: two-flop synchronizer of level signals.
jice_rst_sync      ``clk_i, rst_ni, test_en_i, rst_no``: asynchronous assertion, synchronous
                   release after two flops; ``test_en_i`` passes ``rst_ni`` straight through.
jice_hs_cdc        ``#(type T = logic)``; ``src_clk_i, src_rst_ni, src_valid_i, src_ready_o,
                   src_data_i, dst_clk_i, dst_rst_ni, dst_valid_o, dst_ready_i, dst_data_o``.
                   Four-phase request/acknowledge crossing of one word at a time: the source
                   holds the word in a register while the request toggles across.
jice_rr_arb        ``#(int unsigned N = 2, type T = logic, bit Lock = 1'b0)``; ``clk_i, rst_ni,
                   in_valid_i[N], in_ready_o[N], in_data_i[N], in_last_i[N], out_valid_o,
                   out_ready_i, out_data_o, out_idx_o``. Round-robin stream arbiter; with Lock
                   a grant holds until a transfer with ``in_last_i`` set.
jice_wrr_arb       ``#(int unsigned N = 2, int unsigned WeightWidth = 4)``; ``clk_i, rst_ni,
                   req_i[N], weight_i[N], gnt_o[N] (one-hot), gnt_idx_o, gnt_valid_o,
                   gnt_accept_i``. Weighted round robin: the current requester keeps the
                   grant for up to max(weight, 1) accepted grants, then the next requester in
                   round-robin order with a request takes it. A grant not yet accepted stays
                   while its requester requests.
=================  ============================================================================

The assertion macros are in ``jice_assert.svh`` (``JICE_ASSERT``, ``JICE_ASSERT_KNOWN``,
``JICE_ASSERT_ONEHOT0``, ``JICE_STATIC_ASSERT``).
