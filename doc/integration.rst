===========
Integration
===========

Deliverable
===========

==========  ================================================================================
Folder      Content
==========  ================================================================================
rtl/        one folder per unit, ``pkg`` (shared definitions, configuration packages),
            ``common`` (cells), file lists ``jice_zgw.f`` and ``jice_bc.f`` per configuration
dv/         reference model, agents, environment, unit and top-level tests, vectors
doc/        this specification
syn/        SDC (``jice.sdc``), OpenROAD flow settings (``config.mk``), ``run_synth``
lint/       Verilator waivers (``verilator.vlt``, each with its reason), Verible format flags
sw/         register header and a small driver
==========  ================================================================================

Top level
=========

``jice_top`` (``rtl/top/jice_top.sv``) has no parameters of its own: the configuration package
``jice_cfg_pkg`` of the chosen file list sets every width and count. To build a configuration,
compile its file list: ``-f rtl/jice_zgw.f`` (zonal-gateway) or ``-f rtl/jice_bc.f``
(body-controller), with ``rtl/common`` on the include path. The ports are listed in
``architecture.rst`` (section "Top-level ports").

Clocks and resets
=================

=============  ===========  ==================================================================
Port           Target       Use
=============  ===========  ==================================================================
clk_i          500 MHz      core: scheduler, DMA, formatter, crypto core, context store,
                            key-load port, AXI4 master, the core half of the register file
apb_clk_i      100 MHz      APB4 slave, register storage, irq_o
rst_ni         async, low   core reset; released synchronously inside (jice_rst_sync)
apb_rst_ni     async, low   APB reset; released synchronously inside
test_en_i      static       scan: opens the clock gates, passes the resets through
=============  ===========  ==================================================================

The two clocks are asynchronous to each other; every crossing is inside ``jice_regs`` through
``jice_hs_cdc`` and ``jice_sync``. Both resets must be asserted together at power-up; the block
accepts APB accesses only after both are released. The key-load port and the AXI4 master are
synchronous to ``clk_i``.

SRAM macros
===========

With ``JICE_ASAP7_MACROS`` defined (``syn/config.mk`` does), every RAM wrapper instance over
4,096 bits maps to the platform's fakeram macros (``jice_ram_1p_asap7``, ``jice_ram_2p_asap7``);
below that size it is flops. Clock gates map to the platform's ICG cell with ``JICE_ASAP7_CELLS``.
The instance list of each configuration is in the unit documents (context store, reorder buffer,
prefetch buffer, delay FIFO).

Timing constraints
==================

``syn/jice.sdc``: both clocks, asynchronous clock groups, 30 % of the period as input and output
delay on every port of its domain, and a false path from the reset and test inputs (their
recovery and removal are checked after reset-tree synthesis). ``make synth UNIT=...`` times a
unit at the slow corner after synthesis.
