============
Common cells
============

Every unit builds on these cells of ``rtl/common/``. All but the RAM wrappers and the clock
gate have active-low asynchronous reset (``rst_ni``); all check their parameters at elaboration
and carry concurrent assertions on their handshakes or ports. Streams follow the valid/ready
contract of the architecture specification.

=================  ============================================================================
Cell               Ports and behaviour
=================  ============================================================================
jice_fifo          ``#(type T = logic, int unsigned Depth = 2, bit ClockGate = 1)``; ``clk_i,
                   rst_ni, test_en_i, flush_i, in_valid_i, in_ready_o, in_data_i,
                   out_valid_o, out_ready_i, out_data_o, count_o``. Flop storage, registered
                   output, full throughput at any Depth >= 1 (Depth 1 takes a new entry the cycle
                   after the old one leaves). ``count_o`` is $clog2(Depth+1) bits. ClockGate = 1
                   (the default): each entry on its own ``jice_clk_gate`` opened by its write
                   (no enable multiplexer); ClockGate = 0: entries on ``clk_i`` with enables,
                   for narrow entries or banks a unit leaves off its clock-gate list (the
                   instance says why). The same behaviour either way.
jice_spill_reg     ``#(type T = logic, bit ClockGate = 1)``; ``clk_i, rst_ni, test_en_i,
                   clear_i, in_valid_i, in_ready_o, in_data_i, out_valid_o, out_ready_i,
                   out_data_o``. Two entries: cuts the valid, data and ready paths, full
                   throughput. ``clear_i`` zeroes the entries that hold no valid word after the
                   cycle (tied low where the payload holds no secret). ClockGate as for
                   ``jice_fifo``, one gate per entry.
jice_gated_reg     ``#(type T = logic, bit ClockGate = 1)``; ``clk_i, test_en_i, en_i, d_i,
                   q_o``: a register bank without reset loaded on ``en_i``, through its own
                   ``jice_clk_gate`` or with an enable multiplexer; the storage of the FIFO
                   entries, the spill register, the RAM rows and the read and hold registers.
                   With ``test_en_i`` high every gated bank takes its next value on every edge:
                   scan only, not a functional mode.
jice_ram_1p        ``#(int unsigned Depth, int unsigned Width)``; ``clk_i, rst_ni, test_en_i,
                   req_i, we_i, addr_i, wdata_i, rdata_o``. Synchronous, one port, read data one
                   cycle after a read request, held until the next read; rows, read-data and
                   hold registers are clock-gated banks (section "Clock gates of the RAM
                   wrappers"). Mapping and contract: section "RAM wrappers and their technology
                   mapping".
jice_ram_2p        ``#(int unsigned Depth, int unsigned Width)``; ``clk_i, rst_ni, test_en_i,
                   wr_en_i, wr_addr_i, wr_data_i, rd_en_i, rd_addr_i, rd_data_o``. One write and
                   one read port, read latency one cycle, read data held until the next read; no
                   read of the address written in the same cycle; ``rst_ni`` (the user's reset)
                   resets the macro grid's read flag and qualifies the assertions; clock gates
                   as ``jice_ram_1p``. Same sections.
jice_ram_fifo      ``#(type T = logic, int unsigned Depth = 64, FlopMaxDepth = 16, FlopMaxBits =
                   4096)``; ``clk_i, rst_ni, test_en_i, in_valid_i, in_ready_o, in_data_i,
                   out_valid_o, out_ready_i, out_data_o, count_o``. Up to FlopMaxDepth entries
                   and FlopMaxBits bits a ``jice_fifo``, else a ``jice_ram_2p`` behind a
                   three-entry ``jice_fifo`` output stage; every bank clock-gated for entries of
                   8 bits or more.
jice_clk_gate      ``clk_i, en_i, test_en_i, clk_o``: integrated clock gate; a latch and an AND
                   gate, or the platform's ICG cell with ``JICE_ASAP7_CELLS``. ``test_en_i``
                   forces the clock on for scan.
jice_sync          ``#(int unsigned Width = 1, logic [Width-1:0] ResetValue = '0)``; ``clk_i,
                   rst_ni, d_i, q_o``: two-flop synchronizer of level signals.
jice_rst_sync      ``#(int unsigned NumResets = 1)``; ``clk_i, rst_ni[NumResets], test_en_i,
                   rst_no``: in reset while any input is low (their AND resets both flops),
                   asynchronous assertion, synchronous release after two flops; ``test_en_i``
                   passes the AND of the inputs straight through. ``jice_top`` gives each
                   domain's instance both reset inputs, so the domains reset together.
jice_hs_cdc        ``#(type T = logic)``; ``src_clk_i, src_rst_ni, src_valid_i, src_ready_o,
                   src_data_i, dst_clk_i, dst_rst_ni, dst_valid_o, dst_ready_i, dst_data_o``.
                   Four-phase request/acknowledge crossing of one word at a time: the source
                   holds the word in a register while the request toggles across. Contract: the
                   two resets are asserted together (they may be released in either order). A
                   reset of one side alone breaks the handshake: a destination reset while the
                   source holds its request delivers the word again, a source reset while the
                   destination holds its acknowledge loses the next word. The proof and the
                   Verilator run ("Formal proofs") use resets asserted together, as
                   ``jice_top`` makes them.
jice_rr_arb        ``#(int unsigned N = 2, type T = logic, bit Lock = 1'b0)``; ``clk_i, rst_ni,
                   in_valid_i[N], in_ready_o[N], in_data_i[N], in_last_i[N], out_valid_o,
                   out_ready_i, out_data_o, out_idx_o``. Round-robin stream arbiter; with Lock
                   a grant holds until a transfer with ``in_last_i`` set.
jice_wrr_arb       ``#(int unsigned N = 2, int unsigned WeightWidth = 4)``; ``clk_i, rst_ni,
                   req_i[N], weight_i[N], gnt_o[N] (one-hot), gnt_idx_o, gnt_valid_o,
                   gnt_accept_i``. Weighted round robin: the current requester keeps the
                   grant for up to max(weight, 1) accepted grants, then the next requester in
                   round-robin order with a request takes it. A grant not yet accepted stays
                   while its requester requests. A changed weight applies at once; the
                   grants already accepted in the turn count against it.
=================  ============================================================================

The assertion macros are in ``jice_assert.svh`` (``JICE_ASSERT``, ``JICE_ASSERT_KNOWN``,
``JICE_ASSERT_ONEHOT0``, ``JICE_STATIC_ASSERT``).

Popped entries and secrets
==========================

``jice_fifo``, ``jice_ram_fifo`` and the crypto core's ``jice_gcm_fifo`` do not clear an entry
when it is popped, and have no clear input: a popped entry keeps its word until the entry is
written again (only an entry's write opens its clock gate). Therefore no key, round key, H power
or other secret may pass through them. The FIFOs of this RTL carry descriptors, job and write-job
records, read requests, read data, output blocks, AXI4 commands and beats, items (job tag,
block, flags: the key travels beside the AES in its key window), inline beats and frame records,
results and PN state; none of these types has a key or H field (read from the types in
``jice_cfg_types.svh``, ``jice_pkg``, and the units' type files; the formatter's prepared keys sit
in its per-entry key banks, not in a FIFO). Key and H material passes only through registers that
the key purge clears (the context store's and crypto core's "Key material" lists) and through two
``jice_spill_reg`` instances whose ``clear_i`` is the key purge: the lent-slot entries of
``jice_gcm_lend`` (H-power operands) and the output register of ``jice_inl_asm`` (key and H of the
assembled inline item). ``top_keys_zeroize`` and ``top_keys_zeroize_bc`` scan, after each zeroize,
every entry of every ``jice_fifo`` and ``jice_spill_reg`` instance (and the flop storage of the RAM
wrappers) for the erased keys, round keys and H powers, and find none; a FIFO that carried a
secret would show there. A new FIFO instance that carries key or H bits needs a clear on the key
purge first (or a spill register with ``clear_i``).

RAM wrappers and their technology mapping
=========================================

Every RAM of the engine is a ``jice_ram_1p`` or ``jice_ram_2p`` instance. Each wrapper has two
mappings, chosen at elaboration: a flop array (the default, and at every define for arrays of
4,096 bits or less), and with ``JICE_ASAP7_MACROS`` a grid of the platform's memory macros for
arrays over 4,096 bits (``jice_ram_1p_asap7``, ``jice_ram_2p_asap7``; the flow refuses a flop
memory over that size). Synthesis defines it (``syn/config.mk``). Both mappings behave the same
at the wrapper ports, cycle for cycle, for every access the contract allows.

Contract
--------

=================  ============================================================================
Wrapper            Behaviour at the ports, every mapping
=================  ============================================================================
jice_ram_1p        A read (``req_i && !we_i``) in cycle t shows the word in ``rdata_o`` from
                   t + 1 until the cycle after the next read: over idle cycles and over writes,
                   also of the same address. A write (``req_i && we_i``) writes the whole word
                   and leaves ``rdata_o`` unchanged; a read in the cycle after it returns the
                   new word.
jice_ram_2p        A read (``rd_en_i``) in cycle t shows the word in ``rd_data_o`` from t + 1
                   until the cycle after the next read, whatever is written meanwhile. A write
                   (``wr_en_i``) and a read of another address may share a cycle; a read in
                   the cycle after a write returns the new word. A read of the address written
                   in the same cycle is not allowed: the register-file macros leave its data
                   undefined. ``RdWrSameAddr_A`` checks it in every simulation at every mapping.
Both               ``rdata_o`` / ``rd_data_o`` is undefined until the first read; the contents
                   are not reset and undefined until written. Addresses stay below Depth
                   (asserted).
=================  ============================================================================

The assertions of both wrappers and of their macro grids (address range, same-address read and
write, row enables) are checked while ``rst_ni``, the reset of the RAM's user, is high. The
storage has no reset and holds nothing of meaning in reset, and a user's enables and addresses
come from its control registers, which hold their reset values only once the reset has reached
them: in simulation a register whose reset is low from time 0 without an edge keeps its random
initial state up to its first clock edge. An access in reset therefore does no harm and is not
checked; every access outside reset is.

No user reads the address it writes in the same cycle: the reorder buffer reads a position only
in a cycle after its write and rewrites it only after its read; the core's RAM FIFOs
(``jice_ram_fifo``) read only entries written in earlier cycles and take no write when full;
the descriptor prefetch buffer writes only free slots and reads only landed ones; the list buffer
of the scheduler reads only landed entries. The context store moves each read word into its
response register the cycle after the read, and after each key-load write it reads the key RAM
again (a requester's read or a purge read), so that no word older than the write stays at the
RAM output or in the wrappers' hold (``ctx.rst``, purge after a write); the hold still keeps the
last read word until the next read, which is part of the contract.

Macro mapping
-------------

The macros behave as the platform's views describe them: read data is valid only in the cycle
after a read with the chip (or read) enable high; after an edge without the enable, or after a
write, the output is undefined. The macro grid therefore carries a hold register:

* ``rd_valid_q`` records that a read took the last edge; in that cycle the output is the grid's
  (row selected by the registered row of the read), and the same cycle loads it into
  ``hold_q``; in every later cycle until the next read the output is ``hold_q``. The path from
  the macro clock to the wrapper output gains one 2:1 multiplexer; the read latency stays one
  cycle.
* Cost beside the macros: Width + 1 flops, and RowWidth flops for the row of the read (constant
  with one row). At zonal-gateway 1,584 hold flops (context store 1,024, reorder buffer 128,
  prefetch buffer 128, AES delay FIFO 170, output-block FIFO 134) and five read flags; at
  body-controller 768 (the context store, its only macro RAM) and one read flag. For comparison,
  the macros take about 13,260 um^2 at zonal-gateway, the hold flops about 460 um^2 as
  DFFHQNx1 (0.2916 um^2 each; about 580 um^2 as the DFFHQx4 that the flow picks for flops
  without reset under ``SYNTH_ARGS = -noabc``); the hold registers are clock-gated banks, one
  ICG each, with no enable multiplexer.
* Both grids reset ``rd_valid_q`` with the user's ``rst_ni`` (the one-port grid also the row of
  the read). Both grids' hold registers
  (like the flop mapping's read-data registers) are clock-gated banks (``jice_gated_reg``) with
  no enable multiplexer.

Macro choice: among the candidates the grid with the fewest bits (rows = ceil(Depth / macro
depth), columns = ceil(Width / macro width)), then the grid with the fewest macros, then the
first in the list. A ``jice_ram_2p`` (or ``jice_ram_fifo``) with ``FewestMacros`` set takes the
grid with the fewest macros first, then the fewest bits: every macro of a grid is one more load
on each address and data bit, and synthesis leaves the nets into macro pins unbuffered, so a RAM
whose address settles late in the cycle needs a small grid (the AES-CMAC chaining unit's block
pool, link RAM and free FIFO: 512 x 129 on 12 ``fakeregfile_128x64`` rather than 48
``fakeregfile_32x46`` at body-controller, ``cmac.rst``). Columns split the width (the last one zero-padded), rows split the depth
(the top one may be partly used); only the addressed row has its chip, read or write enable
high, except for reads of a ``jice_ram_1p`` with ``ReadAllRows`` set (the context store's key
RAM): every row then reads the same row address, so that no macro output keeps a word read
before a later write (a grid of one row, as at every shipped configuration, is unchanged). The
single-port macros have no write mask; the register files' mask is tied to all ones.

======================  ==========================  ==========================================
Wrapper                 Candidates, in order        Instances at the shipped configurations
======================  ==========================  ==========================================
jice_ram_1p_asap7       fakeram7_256x256,           context store key RAM: zonal-gateway
                        fakeram7_64x256,            256 x 1024, 4 fakeram7_256x256;
                        fakeram7_128x64,            body-controller 16 x 768, 3
                        fakeram_256x128,            fakeram7_64x256. Context store PN RAM:
                        fakeram_256x64,             zonal-gateway 256 x 98, 1 fakeram_256x128;
                        fakeram7_256x32             body-controller 16 x 98, flops
jice_ram_2p_asap7       fakeregfile_128x64,         zonal-gateway: reorder buffer 256 x 128,
                        fakeregfile_64x64,          4 fakeregfile_128x64; prefetch buffer
                        fakeregfile_32x46           128 x 128, 2 fakeregfile_128x64; write DMA
                                                    completion fields 64 x 100, 2
                                                    fakeregfile_64x64, and burst buffer
                                                    32 x 145, 4 fakeregfile_32x46; AES delay
                                                    FIFO (170 bits) 8 and output-block FIFO
                                                    (134 bits) 6 fakeregfile_32x46;
                                                    body-controller: none
======================  ==========================  ==========================================

The reorder-buffer, PN-RAM and write-DMA rows are taken from the unit documents (``rdma.rst``,
``ctx.rst``, ``wdma.rst``), not from a new read of the elaborated top; the hold-flop counts
above predate them (the reorder buffer, the PN RAM and the write DMA RAMs add hold flops of
their widths), as do the crypto core's other RAM FIFOs and the inline port's buffers
(``core.rst``, ``inline.rst``), which this table does not list.
The instance list was read from the elaborated top (Yosys ``read_slang`` with the define, and
the model register of a simulation with ``+asap7_models_verbose``).

Clock gate mapping
------------------

``jice_clk_gate`` is a latch, transparent while ``clk_i`` is low and taking ``en_i ||
test_en_i``, and an AND of the clock with the latch; with ``JICE_ASAP7_CELLS`` it is the
platform's ``ICGx1_ASAP7_75t_R`` (pins CLK, ENA, SE, GCLK; the same function, Liberty
``latch_posedge_precontrol``). An enable change in the high phase neither cuts nor starts a
pulse.

Clock gates of the RAM wrappers
-------------------------------

The flop mapping clocks each row through its own ``jice_clk_gate`` (``jice_gated_reg``), opened by
a write of that row, and the read-data register through one opened by a read, so no bank has a
feedback multiplexer. The granularity is one row: a gate shared by several rows would still
need a multiplexer per row to pick the written one, so it would save clock power but no area.
Rows of fewer than 8 bits keep write enables on ``clk_i`` (an ICG is about three NAND2
equivalents and a flop's enable multiplexer about one, and every gate is one more branch of the
clock tree; the read DMA's 1-bit error-flag RAM is the one such array). Gates per flop-mapped
wrapper of rows of 8 bits or more: Depth + 1. An array over 4,096 bits maps to macros in every
build that maps to the technology (the flow refuses such an array as flops), so its flop mapping
is only the macros' simulation model: its rows and read-data register keep write and read
enables on ``clk_i`` (no gates), which load them at the same edges as gates opened by the same
conditions would (``test_en_i``, which opens the gates for scan, loads nothing there), and
spare the simulator a clock domain per row (6,144 of them for the block pool of the CMAC unit
at zonal-gateway). The macro grids (``jice_ram_1p_asap7``,
``jice_ram_2p_asap7``) gate their hold register (one gate); the contract of every mapping is
unchanged. ``test_en_i`` opens every gate (scan only). A backdoor of the flop mapping reaches
row r at ``g_flops.g_row[r].u_row.bank_q``, and the rows as read at ``g_flops.mem[r]``.

Simulation models
-----------------

``dv/tech/asap7/`` holds models written from the platform's Liberty views (pin lists, clocks and
the read and write functions), one module per macro the wrappers can instantiate and one for the
ICG cell, each named as the platform's cell with its pins; ``asap7_models.f`` lists them with the
two macro-grid wrappers. The macro behaviour is in ``jice_asap7_sram_model`` (one port:
``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``) and
``jice_asap7_regfile_model`` (``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``;
``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``):

* a read with the enable high shows the word after the edge; the output is undefined after an
  edge without the enable, after a write (single-port) and for a read of the address written at
  the same edge (register file);
* undefined is X in a 4-state simulator and, in Verilator (2-state), a new pseudo-random value
  on every such edge, so a design that uses it fails its data checks; in a 4-state simulator an
  unknown enable or address corrupts the array. The values come from a generator of each model
  instance (xorshift, seeded from its path and ``+seed``), not from ``$urandom``: Verilator
  draws ``$urandom`` from one generator shared with the testbench, so models calling it would
  change a test's stimulus between the flop and the macro mapping;
* writes store the whole word (register file: the bits selected by ``wmask_in``); contents start
  undefined.

Each model notes its cell name and hierarchical path in ``jice_asap7_model_pkg`` at time 0; a
testbench counts them to check the grid that a wrapper built. The models run in Verilator and in
Icarus (4-state, for a netlist started from X). They follow the Liberty views rather than the
behavioural Verilog shipped with the platform, whose single-port write ORs the new word into the
old one and whose register-file modules carry the pins of a single-port macro.

Tests
-----

==================================  ===========================================================
Test                                Check
==================================  ===========================================================
dv/unit/ram, dv/unit/ram_asap7      19 wrapper instances (12 single-port, 7 two-port) run the
                                    same kind of random sequence, flop mapping and macro mapping
                                    (``+define+JICE_ASAP7_MACROS``): every macro kind, grids of
                                    several rows and columns, partly used rows and columns, the
                                    shipped context and reorder-buffer shapes, the smallest array
                                    over the limit, arrays of exactly 4,096 bits. Read data is
                                    checked every cycle against a model array, including data
                                    held over idle cycles and over writes of other and of the
                                    held address; each scenario must occur; the macro count and
                                    kind below each instance are checked against values typed in
                                    per size. One more two-port instance has rows of 1 bit.
                                    ``ram_asap7`` also builds the gates on the ICG cell model
                                    (``JICE_ASAP7_CELLS``) and checks their count below each
                                    instance (section "Clock gates of the RAM wrappers").
dv/unit/clk_gate,                   The gated clock against the enable sampled at each rising
dv/unit/clk_gate_asap7              edge, enable changes in both phases, every clk_o change on a
                                    clock edge and in its direction (no glitch, no cut pulse);
                                    latch model and ICG cell model.
dv/top/top_smoke_macro (_bc),       The top-level smoke and random tests with both mappings
dv/top/top_random_macro (_bc)       defined and the models, at zonal-gateway and
                                    body-controller.
==================================  ===========================================================
