=====================
Synthesis and timing
=====================

``make synth UNIT=<unit> [CONFIG=<config>]`` (or ``syn/run_synth UNIT [CONFIG]``, from the
repository root, with ``FLOW_HOME`` pointing to the OpenROAD flow) runs the stock OpenROAD flow's
synthesis step on ASAP7 (Yosys with the slang front end, settings in ``syn/config.mk``) and times
the netlist with OpenSTA at the slow corner against ``syn/jice.sdc``. It writes the flow's folders
and the report to ``build/syn/UNIT-CONFIG/`` (``report.txt``, ``sta.log`` with the worst paths,
``flow.log``) and prints the report. A missing or unparsed figure fails the run.

=====  ================  ==========================================================
UNIT   Top module        Contents
=====  ================  ==========================================================
aes    jice_aes          AES pipeline (unrolled or iterative, as the configuration)
ghash  jice_ghash        q-lane GHASH with its multiplier
tag    jice_tag          tag combine, truncation and compare
core   jice_gcm_core     AES, GHASH, tag unit, their FIFOs and the clock gate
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
* 30 % of the period as input and output delay on every data port of the clock's domain, so a
  unit timed alone keeps its port-to-register paths within the budget.
* A false path from ``rst_ni``, ``apb_rst_ni`` and ``test_en_i``: asynchronous to the clocks and
  unbuffered before placement. Their recovery and removal checks, and those of the reset
  synchronizers' outputs (one unbuffered net with a thousand loads or more), belong after reset
  tree synthesis; the report leaves them out (OpenSTA's ``asynchronous`` path group).
* The clock domains meet only in the three ``jice_hs_cdc`` crossings of ``jice_regs``. Instead of
  asynchronous clock groups, which would leave every crossing untimed, each path between the two
  clocks, in both directions, is bounded to one core period (2,000 ps) of data path delay,
  ``set_max_delay -ignore_clock_latency`` (OpenSTA's datapath-only form; it has no
  ``-datapath_only``), and the hold checks between the clocks are cut. The data word of a
  crossing is stable from the rise of req until the destination captures it, at least two
  destination cycles later (two synchronizer flops); one period of the faster clock leaves more
  than a cycle of margin in either direction, bounds the skew between the word's bits, and costs
  nothing, as the word goes flop to flop. A crossing added outside ``jice_hs_cdc`` is timed by
  the same bound instead of being hidden.
* A false path to the first flop (``meta_q``) of each req and ack synchronizer (``u_req_sync``,
  ``u_ack_sync``): it samples a level that may change anywhere in its cycle, so its setup check
  has no meaning; metastability resolves in the second flop, and a late bit is seen one cycle
  later, which the handshake tolerates. The SDC stops with an error if it finds no such flop in a
  design with both clocks.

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
  inserts no clock gates: the only ICG is the one ``jice_gcm_core`` instantiates for the AES and
  GHASH as a whole, and their flops keep their own enables, so every such flop counts. Flops the
  flow left without a name (the output registers of small constant tables that Yosys turns into
  ROMs) are counted apart as not classified.
ICG cells, latches, macros
  Cell counts by type from the netlist.

Results
=======

All at the slow corner, 2.0 ns core clock, before placement, with the settings above, on the
RTL configured by the ``Cfg`` parameter (one file list).

Timing and area: worst setup slack in ps, register to register (R2R, core_clk) and of all paths
with port delays (All); area in um^2 with the macros; kGE of the standard cells.

======  ======  ========  ========  =======  ========  =====  ===================================
Unit    Config  R2R       All       Cells    Area      kGE    Measured by
======  ======  ========  ========  =======  ========  =====  ===================================
aes     zgw     +1,252.3  +748.3    215,110  26,897.1  307.5  ``make synth UNIT=aes``
aes     bc      +1,094.6  +673.8    16,181   1,999.6   22.9   ``make synth UNIT=aes CONFIG=bc``
ghash   zgw     +1,388.3  +612.8    43,310   5,451.5   62.3   ``make synth UNIT=ghash``
ghash   bc      +1,154.2  +612.9    33,062   4,089.3   46.7   ``make synth UNIT=ghash CONFIG=bc``
core    bc      +710.8    +477.7    96,966   12,052.7  137.8  ``make synth UNIT=core CONFIG=bc``
tag     mid     +1,556.4  +566.3    1,810    238.9     2.7    ``syn/run_synth tag mid``
======  ======  ========  ========  =======  ========  =====  ===================================

Flops (none of these units has a macro; the units have no APB clock, so the apb_clk and
crossing figures are "none"):

======  ======  ======  ===================  ====  ========  ===========  ===========
Unit    Config  Flops   With an enable, no   ICG   DFFHQNx1  DFFASRHQNx1  Yosys run
                        ICG (unclassified)                                time
======  ======  ======  ===================  ====  ========  ===========  ===========
aes     zgw     25,844  25,788               0     25,788    56           12 min 30 s
aes     bc      1,866   1,838 (24)           0     1,858     8            1 min 7 s
ghash   zgw     4,603   4,587                0     4,585     18           2 min 46 s
ghash   bc      2,989   2,979                0     2,977     12           1 min 56 s
core    bc      13,395  13,354 (24)          1     13,275    120          4 min 36 s
tag     mid     308     308                  0     306       2            12 s
======  ======  ======  ===================  ====  ========  ===========  ===========

``DFFASRHQNx1`` are the flops with asynchronous reset. Nearly every flop has an enable
built as a feedback multiplexer: the valid-driven enables are register enables, and only the
one ``jice_gcm_core`` clock gate is an ICG.

Worst paths (``sta.log`` of each run):

* ``jice_aes`` at zonal-gateway: register to register, ``s3_size_q`` to ``s4_data_q`` of round 1
  (718 ps); with port delays, the input ``in_op_i`` into the key schedule's first S-box stage of
  round 1 (600 ps of input delay and 623 ps of logic).
* ``jice_aes`` at body-controller: register to register, the output sequence counter
  ``out_seq_q`` of ``jice_aes_iter`` into the round unit's first data stage ``s1_data_q``.
* ``jice_gcm_core`` at body-controller: register to register, the iterative round unit's loop,
  ``out_round_o`` back into the key schedule's first stage ``s1_ksb_q``; with port delays,
  ``item_i`` into the round unit's first data stage.
* Area of ``jice_gcm_core`` at body-controller: GHASH 34 %, iterative AES 17 %, its six
  FIFOs 39 %, tag unit 2 %.

``jice_gcm_core`` at zonal-gateway does not pass the flow's memory limit
(``make synth UNIT=core``): two flop FIFOs that do not go through the RAM wrappers are over
4,096 bits, ``u_info_fifo`` (32 x 170 = 5,440 bits) and ``u_hpow_fifo`` (10 x 512 = 5,120 bits).

Hierarchy costs area: the flow does not optimize across the kept module boundaries. Measured
once on ``jice_ghash`` at zonal-gateway with a copy of ``syn/config.mk`` with
``SYNTH_HIERARCHICAL = 0``, in a scratch folder: 39,754 cells, 5,120.5 um^2 (6.1 % less),
register-to-register slack +1,394.6 ps, all paths +644.9 ps. The figures above are hierarchical;
a flat run gives the smaller area but no area by submodule.

Not run: ``aes``, ``ghash`` and ``core`` at the mid configuration; the top at any configuration
on this RTL; the fast (BC) corner; anything after synthesis (placement, clock tree, routing).

Top level: probe, not a result
==============================

The whole top is not synthesized by ``make synth`` yet. At zonal-gateway it cannot pass the
flow's memory limit: flop arrays over 4,096 bits that do not go through the RAM wrappers (see
the known issues) must first move behind ``jice_ram_1p``/``jice_ram_2p``, which map them to
macros.

The figures below come from one probe run, not a result: ``jice_top`` at body-controller,
synthesized with the flow settings before this configuration change (the RTL selected by file
list, plain flops mapped to ``DFFHQx4``), ``SYNTH_HIERARCHICAL = 1`` and the memory limit raised,
then timed and counted with this ``syn/sta.tcl``, ``syn/jice.sdc`` and
``syn/synth_report.py``. Yosys run time 7 min 43 s, 487 MB.

==========================================================  ==================================
Figure                                                      Probe value
==========================================================  ==================================
Register to register, core_clk                              +656.1 ps (formatter job FIFO
                                                            read pointer to the block
                                                            packer's output register)
Register to register, apb_clk                               +9,356.7 ps
Clock-domain crossings (bound 2,000 ps)                     +1,830.8 ps
All paths with port delays                                  +656.1 ps
Cells                                                       241,093
Area                                                        38,380.9 um^2: standard cells
                                                            33,828.7 (386.7 kGE), macros
                                                            4,552.2 (three fakeram7_64x256,
                                                            the context store)
Flops                                                       42,096 (40,459 DFFHQx4, 1,637
                                                            DFFASRHQNx1)
Flops with an enable and no ICG                             41,773 (297 without enable, 26 not
                                                            classified)
ICG cells                                                   1
==========================================================  ==================================

Area by top-level submodule: crypto core 33.0 %, context store 13.8 % (of which the macros
11.9 %), read DMA 10.9 % (its reorder-buffer RAM as flops 7.9 %), formatter 8.9 %, prefetch
RAM as flops 7.9 %, write DMA job table 6.6 %, scheduler lists 5.2 %, the rest under 3 % each.

On the probe's netlist the constraints find the six synchronizer first stages, and the 91
endpoints bounded as crossings are all destination data registers of ``jice_hs_cdc`` (listed
once with OpenSTA's ``find_timing_paths`` on the ``path delay`` group): no other path joins the
clock domains.

The body-controller probe passes the flow's stock check: the largest memory it inferred is 4,096
bits (the reorder-buffer data RAM and the prefetch RAM, ``jice_ram_2p`` instances kept as
flops), and the flow refuses only memories of over 4,096 bits; the raised limit was not needed
at this configuration. The limit matters at zonal-gateway.

The flow scripts before this change reported this run as a worst slack of -5,599 ps with 1,673
cells and 170 um^2: the slack was the recovery check of the core reset synchronizer's output, one
unbuffered net of 1,227 loads (5,588 ps), and the cells and area were those of the first module
of the hierarchical statistics. The report now leaves recovery checks out and sums the
hierarchy.
