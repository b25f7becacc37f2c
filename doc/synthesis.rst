=====================
Synthesis and timing
=====================

``make synth UNIT=<unit>`` runs the stock OpenROAD flow's synthesis step on ASAP7 (Yosys with the
slang front end, ``syn/config.mk``) and times the netlist with OpenSTA at the slow corner (WC
libraries, RVT) against ``syn/jice.sdc``: 2,000 ps core clock, ideal clocks, 30 % of the period
as port delays, data pins only (resets unbuffered before placement). It reports the worst slack
of all paths, the worst register-to-register slack (the worst pipeline stage), the cell count and
the area. These are post-synthesis figures before placement: no wire load, no clock tree.

Results at zonal-gateway
========================

==========  =====================  ==============  =========  ==============  ===============
Unit        Worst slack (ps)       Worst stage     Cells      Area (um^2)     Measured by
            all paths              slack (ps)
==========  =====================  ==============  =========  ==============  ===============
jice_aes    +878                   +1,341          174,319    24,462          make synth UNIT=aes
jice_ghash  +522                   +1,417          38,964     5,365           make synth UNIT=ghash
==========  =====================  ==============  =========  ==============  ===============

The worst path of ``jice_aes`` starts at the input port (600 ps of input delay) into the key
schedule's first S-box stage; the worst register-to-register stage has 640 ps of logic.
