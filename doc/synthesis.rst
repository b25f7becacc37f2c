=====================
Synthesis and timing
=====================

``make synth UNIT=<unit> [CONFIG=<config>]`` (or ``syn/run_synth UNIT [CONFIG]``, from the
repository root, with ``FLOW_HOME`` pointing to the OpenROAD flow) runs the stock OpenROAD flow's
synthesis step on ASAP7 (Yosys with the slang front end, settings in ``syn/config.mk``) and times
the netlist with OpenSTA at the slow (WC) and the fast (BC) corner against ``syn/jice.sdc``. It
writes the flow's folders and the report to ``build/syn/UNIT-CONFIG/`` (``report.txt``, ``sta.log``
with the worst paths, ``flow.log``) and prints the report. A missing or unparsed figure fails the
run.

=====  ================  ==========================================================
UNIT   Top module        Contents
=====  ================  ==========================================================
aes    jice_aes          AES pipeline (unrolled or iterative, as the configuration)
ghash  jice_ghash        q-lane GHASH with its multiplier
tag    jice_tag          tag combine, truncation and compare
core   jice_gcm_core     AES, GHASH, tag unit, H-power tables, their FIFOs and clock gates
ctx    jice_ctx          context store: key and PN RAMs with SECDED, H-power unit
top    jice_top          the whole engine
=====  ================  ==========================================================

These are post-synthesis figures before placement: no wire load, no clock tree, no reset tree.

Configuration
=============

Every run reads the one RTL file list ``rtl/jice.f`` (plus the two ASAP7 RAM mappings of
``rtl/common``) with the unit's module as the top; the configuration is the value of the
top-level parameter ``Cfg`` and nothing else. ``CONFIG`` (default ``zgw``) selects it in
``syn/config.mk``:

======  ======================================================================================
zgw     ``jice_cfg_pkg::JiceCfgZonalGateway``
bc      ``jice_cfg_pkg::JiceCfgBodyController``
mid     the non-shipped configuration of the test plan, as an assignment pattern (128-bit,
        iterative AES-128 only, q = 2, L = 1, 64 contexts, four queues, prefetch 2, 16 job tags,
        8 read bursts; the same value as ``TbCfg`` of ``dv/cfg/jice_tb_cfg_mid_pkg.sv``)
======  ======================================================================================

The value reaches the front end through the flow's ``VERILOG_TOP_PARAMS`` (``Cfg VALUE``), which
the flow passes to ``read_slang`` as ``-G Cfg=VALUE``; the report's first line repeats it. It is
set in ``syn/config.mk`` from ``JICE_CONFIG`` rather than on the make command line, because the
flow re-runs make inside ``bash -c '...'`` with its command-line variables, which a value
holding a quote (the assignment pattern of ``mid``) would break.

Flow settings
=============

========================================  =====================================================
Setting (``syn/config.mk``)               Value and reason
========================================  =====================================================
``SYNTH_HDL_FRONTEND``                    ``slang``: the RTL is SystemVerilog with packages,
                                          parameter types and structs
``SYNTH_ARGS``                            ``-noabc``: Yosys's own ABC pass inside ``synth``
                                          is skipped; the flow maps the logic with its ABC
                                          script after flop mapping
``VERILOG_INCLUDE_DIRS``                  ``rtl/common`` and ``rtl/pkg``
``VERILOG_DEFINES``                       ``JICE_NO_ASSERT`` (assertions out),
                                          ``JICE_ASAP7_MACROS`` (RAM wrappers of over 4,096 bits
                                          map to the platform's memory macros),
                                          ``JICE_ASAP7_CELLS`` (``jice_clk_gate`` is the
                                          platform's ``ICGx1_ASAP7_75t_R``)
``CORNER``, ``CORNERS``                   ``WC``; ``WC BC`` (the Liberty files of both corners,
                                          with the macros' files in ``ADDITIONAL_LIBS``)
``SYNTH_HIERARCHICAL``                    ``1``: modules above the platform's
                                          ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2 equivalents)
                                          keep their hierarchy, which gives the area by
                                          submodule; smaller ones are folded into their parents
``DONT_USE_CELLS``                        the platform's list (``*x1p*``, ``*xp*``, ``SDF*``,
                                          ``ICG*``) and ``DFFHQx4_ASAP7_75t_R``: see "Flop choice"
``SYNTH_MEMORY_MAX_BITS``                 the flow's 4,096 bits. ``SYNTH_MEMORY_MAX_BITS=N`` in
                                          the environment of ``syn/run_synth`` changes it for a
                                          probe; the report then says so
``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``  the memory macros the RAM wrappers may instantiate
``ADDER_MAP_FILE``                        empty: no adder mapping of the platform
========================================  =====================================================

Flop choice
-----------

With the platform's settings every flop without asynchronous reset came out as
``DFFHQx4_ASAP7_75t_R`` (0.3645 um^2), the largest flop of the library. The cause is Yosys's
``dfflibmap``: for each flop type it takes a cell with a true Q output before any cell with only QN,
whatever the area, and the only rising-edge Q-output flop of the ASAP7 library is the x4 one
(``dfflibmap -info`` lists it as the match for ``$_DFF_P_``; with ``DFFHQx4`` excluded it lists
``DFFHQNx1``). The platform's dont-use list does not exclude it. ``syn/config.mk`` adds
``DFFHQx4_ASAP7_75t_R`` to the list, so plain flops map to ``DFFHQNx1_ASAP7_75t_R`` (0.2916 um^2,
the smallest) with an inverter on QN that ABC absorbs where it can; flops with reset remain
``DFFASRHQNx1`` (the only asynchronous-reset flop). The platform's list is repeated in
``syn/config.mk`` with ``override``, as the platform's ``config.mk`` assigns it after the design's
file is read.
Measured on ``jice_ghash`` at zonal-gateway:

===============  ======  =========  =====================  ====================
Plain flop       Cells   Area       Register to register   All paths with port
                         (um^2)     slack (ps)             delays, slack (ps)
===============  ======  =========  =====================  ====================
DFFHQx4          41,501  5,590.7    +1,400.7               +545.2
DFFHQNx1         43,310  5,451.5    +1,388.3               +612.8
===============  ======  =========  =====================  ====================

The x1 flop saves 2.5 % of the area for 12 ps on the worst register-to-register path; timing is
met either way, so the flow keeps the smallest flop. (The DFFHQx4 row was measured once with a
copy of ``syn/config.mk`` without the ``DONT_USE_CELLS`` line, in a scratch folder.) Upsizing
where a path needs it is the resizer's job after placement, which may use ``DFFHQNx2`` and
``DFFHQNx3``.

Timing constraints
==================

``syn/jice.sdc`` (times in ps):

* ``core_clk`` on ``clk_i``, 2,000 ps; ``apb_clk`` on ``apb_clk_i``, 10,000 ps; ideal clocks.
  The flow reads its synthesis clock target from the line ``set clk_period 2000.0``.
* 30 % of the period as maximum input and output delay on every data port of the clock's
  domain, so a unit timed alone keeps its port-to-register paths within the budget; a minimum
  input delay of 0 (the outside data may change as the clock reaches the driving flop) and a
  minimum output delay of -20 ps (a receiving flop that needs its data held 20 ps after the
  edge; the ASAP7 DFFHQNx1 hold stays below about 16 ps over the fast corner's table), so that
  the hold checks at the ports can fail. Every port delay is taken from the clock pin of one flop
  of the block of the same clock (``-reference_pin``, the first in name order): the outside flops
  sit on the same clock tree, so once the flow propagates the clocks a port's hold check sees the
  skew between flops, not the whole insertion delay. With ideal clocks the reference pin's arrival is 0.
* ``test_en_i`` is held at 0 by case analysis: scan shift is not timed at the stated clock, and
  with the test enable free every clock gate would be timed as open.
* An input delay (maximum 30 % of the period of its domain, minimum 0) on ``rst_ni`` and
  ``apb_rst_ni``, no false path: from clock tree synthesis on (the flow propagates the clocks and
  has buffered the reset nets) their recovery and removal checks are timed against the
  propagated clocks. In a unit run the reset port stands for the output of the top level's reset
  synchronizer, a flop of the same clock. Before placement the reset nets are unbuffered (the
  synchronizer's output drives every reset pin of its domain), so these checks fall in
  OpenSTA's ``asynchronous`` path group, which the synthesis report leaves out. A false path
  from the resets would leave them untimed at every stage.
* Clock uncertainty 50 ps for setup and 10 ps for hold on both clocks (jitter and the skew
  margin before the clock tree exists; the flow keeps it after clock tree synthesis, on top of
  the propagated clocks).
* Every input but the clocks is driven by a ``BUFx2_ASAP7_75t_R`` with a 50 ps input transition,
  and every output has a load of 2 fF (about four ``BUFx2`` inputs), so the port paths see a
  real driver and load.
* The clock domains meet only in the three ``jice_hs_cdc`` crossings of ``jice_regs``. Instead of
  asynchronous clock groups, which would leave every crossing untimed, the data word of each
  crossing, from its source flops (``src_data_q``) to its destination flops (``dst_data_q``,
  which synthesis may name after the output they drive, ``dst_data_o``), in both directions, is
  bounded to one core period (2,000 ps) of data path delay, ``set_max_delay
  -ignore_clock_latency`` (OpenSTA's datapath-only form; it has no ``-datapath_only``), and the
  hold checks of those paths are cut. The data word of a crossing is stable from the rise of req
  until the destination captures it, at least two destination cycles later (two synchronizer
  flops); one period of the faster clock leaves more than a cycle of margin in either
  direction, bounds the skew between the word's bits, and costs nothing, as the word goes flop
  to flop. The bound names those flops only (the SDC stops with an error if it finds none), so
  every other path between the clocks keeps its default check, and ``syn/sta.tcl`` fails on
  it (below).
* A false path from the req and ack flops (``src_req_q``, ``dst_ack_q``) to the first flop
  (``meta_q``) of each req and ack synchronizer (``u_req_sync``, ``u_ack_sync``): it samples a
  level that may change anywhere in its cycle, so its setup check has no meaning; metastability
  resolves in the second flop, and a late bit is seen one cycle later, which the handshake
  tolerates. The SDC stops with an error if it finds no such flop in a design with both clocks.
  Logic other than the req or ack flop that reached a synchronizer input would be timed and fail
  the check below.
* Check of the crossings (``syn/sta.tcl``, at both corners of ``make synth`` with both clocks):
  every timed path from one clock to the other, setup and hold, is listed
  (``find_timing_paths`` from each clock to the other, one path per end point, so a second path
  into a crossing's destination flop behind its data-word path is not seen), leaving out the
  data words of the crossings and the recovery and removal checks of the reset synchronizers
  (``jice_rst_sync``: both reset ports reach the reset pins of both synchronizers for the
  asynchronous assertion; the release is synchronized by the cell's two flops). Any other path
  is printed and ends the STA run with an error (``run_synth`` then fails), and the report gives
  their count ("timed paths between the clocks outside the crossings' data words and
  synchronizers", which must be 0). Run once, ``make synth UNIT=top CONFIG=bc``: 0 such paths
  at both corners. A copy of the script that also counted what it leaves out, run once at the
  slow corner on a body-controller netlist of the same RTL, found the 120 data-word paths of the
  three crossings and the 8 reset-synchronizer paths (both reset ports into the other domain's
  synchronizer, both flops, recovery and removal), so the query does see the paths between the
  clocks. The zonal-gateway engine and the units (one clock each: the check prints "none") were
  not rerun.

Layout
======

``make pnr UNIT=<unit> [CONFIG=bc]`` (``syn/run_pnr UNIT [CONFIG]``) runs the stock OpenROAD flow
on one unit through every stage (synthesis, floorplan, placement, clock tree, global and detailed
routing, finish) with the same ``syn/config.mk`` and ``syn/jice.sdc`` as ``make synth``, then
times the routed design with its extracted parasitics at both corners and checks the power grid
(``syn/pnr_corners.tcl``: ``corners.rpt``). Work folder ``build/pnr/UNIT-CONFIG/`` (the flow's
``logs/``, ``reports/``, ``results/``; ``commit.txt`` names the commit the run was made on).
``make pnr-report`` (``syn/pnr_report.py build/pnr/*/``) prints one row a unit: commit, cells,
macros, area, utilization, setup and hold WNS/TNS at the slow (WC) and fast (BC) corner, the
router's DRC count, the power grid check and whether the unit is routed; a missing report, metric
or corner line stops it with an error, and it exits 1 unless every row is routed with no DRC
violation, a connected grid and no negative slack. A layout takes hours (below) and is not part
of ``make check``.

Split of body-controller
------------------------

The whole engine at body-controller is 295,495 cells, past the 40,000 cells a layout takes in a
working day here, so it is laid out unit by unit, each unit's module the top of its run, from the
one file list. The units together are the whole engine:

==========  ======================  ==================================================================
UNIT        Top module              Contents
==========  ======================  ==================================================================
aes         ``jice_aes``            AES pipeline (iterative at body-controller)
ghash       ``jice_ghash``          q-lane GHASH with its multiplier
tag         ``jice_tag``            tag combine, truncation and compare
core        ``jice_gcm_core``       the crypto core without ``jice_aes``, ``jice_ghash`` and
                                    ``jice_tag`` (admission, delay and pending FIFOs, H-power tables,
                                    lent slots, output stage): glue, laid out with the three units as
                                    blocks
ctx         ``jice_ctx``            context store with its macros and the H-power unit
regs        ``jice_regs``           APB register file with the clock-domain crossings (both clocks)
sched       ``jice_sched``          queue scheduler with the prefetch RAM
rdma        ``jice_rdma``           read DMA
wdma        ``jice_wdma``           write DMA
fmt         ``jice_fmt``            job formatter
inl         ``jice_inl``            inline port
top         ``jice_top``            the top-level glue (reset synchronizers, read-request arbiter
                                    and spill register) with the units above as blocks
==========  ======================  ==================================================================

Every unit but ``core`` and ``top`` is a plain run. ``core`` and ``top`` need the laid-out units
as blocks (their abstracts, LEF and Liberty, which this flow setup does not produce):
``syn/run_pnr`` stops on them with that message, so they are not laid out. A repeated unit is
laid out once (the engine has no repeated unit at body-controller). The unit-alone runs keep the
SDC's 30 % port delays on every port, which a unit inside the engine does not see.

Layout settings
---------------

==========================  ==========================================================================
Setting                     Value and reason
==========================  ==========================================================================
``MACRO_PLACEMENT_TCL``     ``syn/macro_place.tcl``: every memory macro in a column at the left or
                            right edge of the core, the column with less height used, name order,
                            unrotated at the right edge and mirrored at the left, so that its pin
                            edge (all signal pins of the ASAP7 fakeram and fakeregfile macros are on
                            the left edge of their LEF) faces the core. The flow's macro placer set
                            the context store's three ``fakeram7_64x256`` in a row with their pin
                            edges facing each other across a 4 um channel (1,500 pins), and global
                            routing failed there (GRT-0116) at 22.7 % average layer use; the
                            platform's default halo (10 10) failed in the placer (MPL-0040). A
                            macro that does not fit in its column stops the floorplan with an error.
``HOLD_SLACK_MARGIN``       20 ps: hold repair after clock tree synthesis and after global routing
                            aims at +20 ps rather than 0. The macros' Liberty files have one corner
                            (the slow figures, a 50 ps hold requirement at the fast corner too), a
                            macro's clock pin arrives up to about 90 ps after the launching flops,
                            and a repair to exactly 0 left -1.1 ps at the context store's macro data
                            inputs at the fast corner after clock tree synthesis.
``CORE_UTILIZATION``        50 %, ``PLACE_DENSITY`` 0.60 (as for synthesis)
``NUM_CORES``               the flow's threads, from the environment (default ``nproc``)
==========================  ==========================================================================

The power grid is the platform's (``pdn.tcl``, with a grid over each macro). The platform's grid
script leaves ``check_power_grid`` commented out, so ``syn/pnr_corners.tcl`` runs it on ``VDD``
and ``VSS`` of the routed design (every standard-cell and macro power pin reached from the grid);
the finish stage's static IR-drop analysis (``analyze_power_grid``) writes its figures to the
finish log.

Layout results
--------------

Runs of this release, each on a clone of the main line in its own folder, in the background on
the shared eight-core machine (a load of 25 to 35 from other builds and tests for most of the
time). Figures in ps; WNS/TNS of setup and hold at the slow (WC) and fast (BC) corner on the
routed design with its extracted parasitics (``syn/pnr_corners.tcl``), table printed by
``syn/pnr_report.py``:

========  =======  ======  ======  =========  ======  ==========  =========  ==========  =========  ===  ====  ======
Unit      Commit   Cells   Macros  Area um^2  Util %  WC setup    WC hold    BC setup    BC hold    DRC  Grid  Routed
========  =======  ======  ======  =========  ======  ==========  =========  ==========  =========  ===  ====  ======
aes-bc    1ec1d45  15,141  0       1,920.3    53.7    +313.1/0.0  +44.1/0.0  +862.4/0.0  +8.9/0.0   0    ok    yes
tag-bc    243a9cd  8,073   0       932.1      57.4    +213.4/0.0  +53.9/0.0  +508.8/0.0  +11.1/0.0  0    ok    yes
ghash-bc  1ec1d45  39,420  0       5,076.8    54.6    +55.9/0.0   +54.2/0.0  +465.8/0.0  +8.2/0.0   0    ok    yes
========  =======  ======  ======  =========  ======  ==========  =========  ==========  =========  ===  ====  ======

``aes`` at body-controller: commit 1ec1d45 (``rtl/aes`` and the packages and common cells it
reads are the same in this release), with the SDC's minimum port delays taken from a flop's
clock pin and the hold margin of 20 ps; 15,141 cells, routed with no router DRC violation and
no negative setup or hold slack at either corner, power grids VDD and VSS connected; clock tree
synthesis inserted 616 hold buffers (``make pnr UNIT=aes``, 3 threads, on the eight-core machine
shared with another layout and test builds: 2 hours 7 minutes to the corner report).

``tag`` at body-controller: commit 243a9cd, the RTL of this release (``rtl/tag`` and the
packages it reads are the same in this release but for fields it does not use) with the SDC's
minimum port delays taken from a flop's clock pin; routed with no router DRC violation and no
negative setup or hold slack at either corner, power grid connected; clock tree synthesis
inserted 435 hold buffers.

``ghash`` at body-controller: commit 1ec1d45 (``rtl/ghash`` and the packages and common cells
it reads are the same in this release), with the SDC's minimum port delays taken from a flop's
clock pin and the hold margin of 20 ps; 39,420 cells (36,783 before the minimum port delays),
routed with no router DRC violation and no negative setup or hold slack at either corner, power
grids VDD and VSS connected; clock tree synthesis inserted 2,583 hold buffers (``make pnr
UNIT=ghash``, 4 threads, on the eight-core machine shared with another layout and test builds:
4 hours 7 minutes to the corner report, detailed routing in four passes). The slow-corner setup
slack, +55.9 ps, is the smallest of the laid-out units.

Not run: ``ctx`` (33,670 cells, the first run of the fixed macro placement and the hold margin)
and the other units of over 30,000 cells, which take 3 to 4 hours and 11 to 14 GB each; ``regs``, ``sched``, ``rdma``, ``wdma``,
``fmt``, ``inl`` were not started; ``core`` and ``top`` cannot run (above). The macro placement
script has therefore not yet run in a layout: the pin-edge placement, the power-grid check of
the macros and the fast-corner hold at the macros are unverified.

Gate-level simulation
=====================

``make gatesim`` (``dv/bin/run_gatesim``) simulates the body-controller netlist of ``make synth
UNIT=top CONFIG=bc`` (``build/syn/top-bc/``, synthesized first when it is missing) in Icarus
with the platform's standard-cell Verilog models (4-state; the flops are UDP tables that start
X) and the memory macros as the 4-state models of ``dv/tech/asap7`` (the same models the
``*_macro`` tests use: contents and read data start X, an unknown enable or address corrupts the
whole array; the ICG is the cell library's model). The test, ``dv/gate/tb_jice_gate_reset.sv``,
connects every port of ``jice_top`` at its width, holds both resets low from time 0 for 20 core
cycles with every input known, ``test_en_i`` low, every valid low and every ready high,
releases them, and checks on every edge of its clock, from the second cycle of reset to 200
cycles after the release:

* every valid and ready of the AXI4 write address, write data, write response, read address and
  read data channels, of the stream ingress and egress and of the key-load request and
  response, the APB ``pready_o`` and ``pslverr_o``, and ``irq_o`` are known;
* each payload is known on every edge on which its valid is 1: the address channels' fields,
  ``m_axi_wlast_o`` and ``m_axi_wstrb_o``, ``m_axis_tlast_o`` and ``m_axis_tkeep_o``,
  ``m_axis_tuser_o`` on a last beat, and the key-load response's fields.

A payload register without reset may stay X behind a low valid until the first write burst or
frame (those of ``m_axi_wlast_o`` and ``m_axis_tlast_o`` do), which AXI4 and AXI4-Stream allow.
Write data, stream data and ``prdata_o`` are not judged. With every input idle no valid rises,
so in this test the payload checks judge nothing; they bind only once traffic runs. It passes on a
``TEST PASSED`` line, no ``ERROR`` or ``TEST FAILED`` line and no port-width warning; it is not
part of ``make check``.

Run on the netlist of the delivered RTL (``make synth UNIT=top CONFIG=bc`` then ``make
gatesim``): ``PASS gatesim: body-controller netlist leaves reset with every control output
known``, 200 core cycles checked after the release, 0 payload checks (no valid rose). On the
netlists of two earlier commits (before the inline intake's horizons, and before the AES-CMAC
pool's grids of fewest macros) it passed too, with the same counts. Icarus prints three ``sorry:
ifnone with an edge-sensitive path is not supported`` lines for the specify block of the cell
library's ``DFFASRHQNx1`` model, which carry timing paths only, not the cell's function. A copy of
the bench that never asserts reset (a build folder, not a target) fails with 1,651 unknown
control outputs, the first ``m_axi_wvalid_o`` at 9,000 ps, so its checks can fail.

Figures of the report
=====================

``syn/sta.tcl`` times the netlist; ``syn/synth_report.py`` reads the netlist, the Liberty areas,
the flow's ``synth_stat.txt`` (whose total area must agree with the netlist's) and the STA
figures.

Worst setup slack, register to register, per clock
  The worst setup path captured by ``core_clk`` (or ``apb_clk``) that starts at a flop or a
  macro's clock pin and ends at a flop's data pin, an ICG enable or a macro's input: the worst
  pipeline stage. Port paths and reset recovery checks are not in it.
Worst slack of the clock-domain crossings
  The worst path under the crossing bound above (OpenSTA's ``path delay`` group); "none" in a
  design with one clock.
Worst setup slack, all paths with port delays
  The worst of every setup path of both clocks and of the crossings, port paths included; reset
  recovery checks excluded.
Fast corner (BC)
  ``syn/sta.tcl`` runs a second time with the fast corner's Liberty files (``sta_bc.log``): the
  worst register-to-register setup slack of ``core_clk`` and the worst register-to-register
  hold slack of ``core_clk``, with ideal clocks (before the clock tree, so skew is only the
  SDC's uncertainty); the report gives the slow corner's hold slack beside it.
Cells, area
  Standard cells and macros of the netlist with their submodules; the area from the Liberty
  files, split into standard cells and macros. kGE: the standard-cell area in NAND2x1 equivalents
  (``NAND2x1_ASAP7_75t_R``, 0.08748 um^2), without the macros.
Area by submodule
  Each module the flow kept, with its submodules, under its parent; the last line is the logic
  of the top module itself (including the submodules folded into it).
Flops
  Cells with a flop model in the Liberty files, by cell type.
Flops with an enable and no ICG
  Flops that Yosys had as a flop with an enable before flop mapping: the flow names each flop
  after its register and that cell type (``$_DFFE_``, ``$_SDFFE_``, ``$_SDFFCE_`` have an enable),
  and ``dfflibmap`` turns each into a plain flop whose D input is a feedback multiplexer. The flow
  inserts no clock gates: every ICG of the netlist is a ``jice_clk_gate`` of the RTL, and a flop
  behind one has no enable of its own, so it is not counted. Flops the flow left without a name
  (the output registers of small constant tables that Yosys turns into ROMs) are counted apart
  as not classified.
ICG cells, latches, macros
  Cell counts by type from the netlist.

Results
=======

All at the slow corner, 2.0 ns core clock, before placement, with the settings of that time, on
the RTL configured by the ``Cfg`` parameter (one file list), with the stock memory limit of the
flow (4,096 bits). Each figure was measured by the make target named in its row, on the RTL of
an earlier commit of the main line, named below for each table; the SDC then had no clock
uncertainty, input drive, output load or minimum port delay. The RTL delivered now differs from
those commits (among the changes: the lazy zeroing of the H-power table, the PPROT check and
Q_PROT, and the AES-CMAC chaining unit's block pool; the delivered RTL holds 183 macro
instances at zonal-gateway (4 fakeram7_256x256, 3 fakeram_256x64, 87 fakeregfile_128x64, 87
fakeregfile_32x46, 2 fakeregfile_64x64) against the 95 below, and 64 at body-controller (3
fakeram7_64x256, 21 fakeregfile_128x64, 40 fakeregfile_32x46) against 24, as ``make synth
UNIT=top`` counts them): these tables do not describe the delivered RTL. The delivered RTL is
synthesized as a whole engine at both configurations (after the whole engine's table); its
units are not.

Measured on: the whole engine, both configurations, commit 4577b1e; the units ``aes`` and
``ghash`` commit 8b3953e; ``core`` and ``tag`` commit 6cc658c; ``ctx`` commit 487cd00.

Whole engine
------------

==================================================  ==========================  ==========================
Figure                                              zonal-gateway               body-controller
                                                    (``make synth UNIT=top``)   (``make synth UNIT=top
                                                                                CONFIG=bc``)
==================================================  ==========================  ==========================
Worst setup slack, core_clk, register to register   +296.6 ps                   +512.2 ps
Worst setup slack, apb_clk, register to register    +9,391.6 ps                 +9,299.5 ps
Clock-domain crossings (bound 2,000 ps)             +1,832.0 ps                 +1,832.5 ps
All paths with port delays                          +296.6 ps                   +512.2 ps
Cells                                               555,574                     295,495
Area (um^2)                                         95,694.9 (standard cells    47,740.4 (standard cells
                                                    74,251.0, macros 21,443.9)  41,264.7, macros 6,475.7)
Standard cells (kGE)                                848.8                       471.7
Flops                                               101,860 (6,825 with         67,235 (2,911 with
                                                    asynchronous reset)         asynchronous reset)
Flops with an enable and no ICG                     10,285                      5,448
ICG cells                                           732                         522
Latches                                             0                           0
Macros                                              4 fakeram7_256x256, 1       3 fakeram7_64x256, 1
                                                    fakeram_256x128, 7          fakeregfile_128x64, 20
                                                    fakeregfile_128x64, 81      fakeregfile_32x46
                                                    fakeregfile_32x46, 2
                                                    fakeregfile_64x64
Yosys run time                                      25 min 37 s                 15 min 43 s
==================================================  ==========================  ==========================

The Yosys run times are those of a machine shared with other builds.

Zonal-gateway on the delivered RTL (``make synth UNIT=top``, the present SDC: 50 ps clock
uncertainty, minimum port delays; Yosys run time 21 min 42 s on the shared machine; both runs
of this section on a copy whose RTL differed from the delivered one only in comments and in
assertion code, which synthesis leaves out): 637,825 cells, 129,263.8 um^2 (standard cells
84,622.4, 967.3 kGE; macros 44,641.4), 114,879 flops (10,027 with asynchronous reset), 820 ICG
cells, 13,287 flops with an enable and no ICG, no latch. Slow corner: register to register
core_clk +203.9 ps (the crypto core's delay FIFO read pointer into the look-aside H-power
table's read flag), apb_clk +9,363.4 ps, crossings +1,831.8 ps, 0 timed paths between the
clocks outside the crossings and synchronizers, every path with port delays +203.9 ps, hold
+52.6 ps; fast corner: setup +1,079.9 ps, hold -5.3 ps with ideal clocks. The AES-CMAC chaining unit's pool RAMs take their read addresses from
registers (``cmac.rst``, "Timing"); on the RTL before that change the same run gave -2,124.2 ps,
every failing path at the pool's address net of 80 macro pins per bit, and ``make synth``
failed on it.

Body-controller on the delivered RTL (``make synth UNIT=top CONFIG=bc``, the same SDC; Yosys
run time 9 min 43 s on the shared machine): 339,173 cells, 60,661.8 um^2 (standard cells
47,034.1, 537.7 kGE; macros 13,627.7: 3 fakeram7_64x256, 21 fakeregfile_128x64, 40
fakeregfile_32x46), 75,999 flops (3,688 with asynchronous reset), 589 ICG cells, 6,317 flops
with an enable and no ICG, no latch. Slow corner: register to register core_clk +405.5 ps,
apb_clk +9,358.9 ps, crossings +1,832.5 ps, 0 timed paths between the clocks outside the
crossings and synchronizers, every path with port delays +405.5 ps, hold +44.1 ps; fast corner:
setup +1,115.5 ps, hold -10.2 ps with ideal clocks (at the scheduler's list RAM macro's write
data input, which clock tree synthesis repairs in a layout). The netlist leaves reset from X
with every control output known (``make gatesim``: PASS).

``make synth`` fails (exit code 1, after printing the report, whose last line names the failing
figures) when a setup slack is negative: register to register at either clock, the crossings'
bound, any path with port delays at the slow corner, or register to register at the fast
corner. Hold before placement, with ideal clocks, is reported and does not fail it.

Area by top-level submodule (with its submodules), in percent of the whole:

============================================  =============  ===============
Submodule                                     zonal-gateway  body-controller
============================================  =============  ===============
crypto core ``u_core``                        56.6           34.1
context store ``u_ctx``                       16.0           19.1
formatter ``u_fmt``                           5.0            8.7
write DMA job table ``u_wdma.u_job``          4.4            4.1
inline egress ``u_inl.u_egress``              3.1            8.1
read DMA ``u_rdma``                           2.4            4.7
scheduler prefetch RAM ``u_sched.u_pf_ram``   0.5            3.3
============================================  =============  ===============

Worst register-to-register paths (``sta.log``): at zonal-gateway, the read pointer of the
crypto core's delay FIFO output stage (``u_core.u_dly_fifo``) through the GHASH issue decision
and the H-power take into the read address of the look-aside H-power table's register-file
macro (``u_core.u_hpow.u_la_table``); its last gate, a small AOI driving twelve macro inputs
without placement buffering. At body-controller the scheduler's decode FIFO read pointer into
the read register of the list RAM's high part (``u_sched.u_list.u_high_ram``). The ``asynchronous`` path group (the recovery checks of
the unbuffered reset net, thousands of loads) is left out of these figures, as the report says.

The flops with an enable and no ICG that remain are the APB register file, narrow control, RAM
rows under 8 bits and the FIFOs and spill registers built with ``ClockGate = 0`` (common cells,
"Clock gates of the RAM wrappers").

Units
-----

Timing and area: worst setup slack in ps, register to register (R2R, core_clk) and of all paths
with port delays (All); area in um^2 with the macros; kGE of the standard cells.

======  ======  ========  ========  =======  ========  =====  ===================================
Unit    Config  R2R       All       Cells    Area      kGE    Measured by
======  ======  ========  ========  =======  ========  =====  ===================================
aes     zgw     +1,169.8  +754.2    183,598  23,619.9  270.0  ``make synth UNIT=aes``
aes     bc      +1,046.8  +704.6    14,002   1,797.5   20.5   ``make synth UNIT=aes CONFIG=bc``
ghash   zgw     +977.5    +173.6    51,207   6,630.4   75.8   ``make synth UNIT=ghash``
ghash   bc      +1,013.7  +334.0    35,881   4,664.1   53.3   ``make synth UNIT=ghash CONFIG=bc``
core    zgw     +303.1    +303.1    308,597  43,944.6  457.1  ``make synth UNIT=core``
core    bc      +565.3    +324.2    94,308   12,815.6  146.5  ``make synth UNIT=core CONFIG=bc``
ctx     zgw     +275.5    +271.0    57,078   20,719.5  87.4   ``make synth UNIT=ctx``
ctx     bc      +445.0    +256.2    51,577   11,658.3  81.2   ``make synth UNIT=ctx CONFIG=bc``
tag     mid     +1,308.9  +567.5    4,958    655.2     7.5    ``syn/run_synth tag mid``
======  ======  ========  ========  =======  ========  =====  ===================================

Flops and clock gates (the units have no APB clock, so the apb_clk and crossing figures are
"none"; the crypto core at zonal-gateway has 48 fakeregfile_32x46 macros, the context store
4 fakeram7_256x256 and 3 fakeram_256x64 at zonal-gateway, 3 fakeram7_64x256 at body-controller, the other units none):

======  ======  ======  ===================  ====  ==================
Unit    Config  Flops   With an enable, no   ICG   Yosys run time
                        ICG
======  ======  ======  ===================  ====  ==================
aes     zgw     25,569  265                  111   7 min 14 s
aes     bc      1,843   47                   8     25 s
ghash   zgw     6,937   60                   36    1 min 14 s
ghash   bc      4,030   28                   20    1 min 8 s
core    zgw     46,416  655                  238   12 min 55 s
core    bc      17,221  239                  95    2 min 18 s
ctx     zgw     9,874   758                  48    7 min 52 s
ctx     bc      10,530  481                  62    2 min 30 s
tag     mid     836     14                   6     12 s
======  ======  ======  ===================  ====  ==================

Worst paths of the units (``sta.log`` of each run): the crypto core at both configurations,
from the read pointer of the delay FIFO's output stage (``u_dly_fifo``) through the H-power take
into the look-aside H-power table (``u_hpow.u_la_table``): at zonal-gateway the read flag of its
register-file macro grid (``rd_valid_q``), at body-controller its flop read register; GHASH with
port delays, from the inline block input to the look-aside ready (in the core that path starts
and ends at registers).

Hierarchy costs area: the flow does not optimize across the kept module boundaries. Measured
once on ``jice_ghash`` at zonal-gateway (before its clock gates) with a copy of
``syn/config.mk`` with ``SYNTH_HIERARCHICAL = 0``, in a scratch folder: 6.1 % less area than the
hierarchical run. The figures above are hierarchical.

Context store (the ``ctx`` rows, remeasured for extended PNs, the address fold and the ECC
capture; the other rows are older, see below). ``make synth UNIT=ctx`` and ``CONFIG=bc`` on the
tree before these changes (extended PNs built, their paths never synthesized) and after them,
one configuration at a time on the shared machine (the run times differ with its load), with the
constraints as they are now (clock uncertainty, input drive, output load):

==============================  ===================  ===================
Figure                          zgw before / after   bc before / after
==============================  ===================  ===================
R2R setup slack, slow corner    +379.4 / +275.5 ps   +393.3 / +445.0 ps
All paths with port delays      +260.5 / +271.0 ps   +277.7 / +256.2 ps
R2R setup slack, fast corner    +1,099.6 / +1,056.8  +1,113.9 / +1,124.0
R2R hold slack, fast corner     -1.3 / -7.0 ps       +5.2 / +5.2 ps
R2R hold slack, slow corner     +57.2 / +50.7 ps     +57.2 / +56.7 ps
Cells                           56,714 / 57,078      50,042 / 51,577
Standard cells (kGE)            86.4 / 87.4          79.9 / 81.2
Flops                           9,856 / 9,874        10,516 / 10,530
==============================  ===================  ===================

Worst register-to-register paths. Zonal-gateway before: the key RAM's read flag through the
macro grid's hold multiplexer, the decoder of a key code word, the start decision and the push of
the validated-frame FIFO into a stored context number (1,542 ps). After: the same start up to
the decoder, one more XOR (the read's address fold on the check bits, about 45 ps), the start
decision and the push of the open-frame FIFO into an entry's mark (1,675 ps); the frame FIFOs'
free entry now takes the pushed context in every cycle, so the push no longer drives the stored
context numbers. An intermediate run with the read fold formed from the context register (an XOR
tree of the context bits before the decoder) gave +245.3 ps at zonal-gateway, from the PN
pipeline's context register through the fold, the PN word's decoder and the 65-bit compare of a
frame end into the W word; the read's fold now comes from registered parities. Body-controller
before: the PN pipeline's context register through the PN word's decoder and the 65-bit
replay compare into the clock-gate enable of the replaced-state register; after, the worst
register-to-register path is 445.0 ps short of the period and the worst path overall runs from
the key-load request port to ``hkey_aes_soon_o``. The hold figures are with ideal clocks before
placement (the -7.0 ps at zonal-gateway is a register-to-register hold path of the core clock,
to be fixed by the flow's hold buffering after clock-tree synthesis; not run). The PN pipeline
is not split: the frame start's decode, decision and response stay in one cycle (the 2-cycle
start response is on the inline port's 72-cycle first-beat budget, which has no cycle to spare),
so the store keeps less than the 400 ps margin the context store document aims at
(known-issues list).

Not run: the units at the mid configuration except ``tag``; anything after synthesis
(placement, clock tree, routing: see "Layout"). The figures above were measured before the
constraints gained the clock uncertainty, the input drive and the output load (50 ps less setup
slack from the uncertainty alone; ``syn/run_synth tag mid`` gives +1,258.9 ps register to register
with them), and before the report gave the fast corner; they were not rerun.
