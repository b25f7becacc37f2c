===========
Integration
===========

Deliverable
===========

==========  ================================================================================
Folder      Content
==========  ================================================================================
rtl/        one folder per unit, ``pkg`` (shared definitions, the configuration type and its
            shipped values), ``common`` (cells), the file list ``jice.f`` of the whole RTL
dv/         reference model, agents, environment, unit and top-level tests, vectors
doc/        this specification
syn/        SDC (``jice.sdc``), OpenROAD flow settings (``config.mk``), ``run_synth``
lint/       Verilator waivers (``verilator.vlt``, each with its reason), Verible format flags
sw/         register header and a small driver
==========  ================================================================================

Top level
=========

``jice_top`` (``rtl/top/jice_top.sv``) has one parameter, ``Cfg`` of type
``jice_cfg_pkg::jice_cfg_t``, which sets every width and count of the engine (architecture
specification, section "Configuration parameters"); its default is the zonal-gateway
configuration. Every configuration compiles from the same file list, ``-f rtl/jice.f``, with
``rtl/common`` and ``rtl/pkg`` on the include path (``rtl/pkg.f``, which ``rtl/jice.f`` names
first, adds ``rtl/pkg``). There is no file list, package or define to choose per configuration:
engines of different configurations can sit in one SoC compile. The ports are listed in
``architecture.rst`` (section "Top-level ports"); the AXI4 data and strobe ports and the stream
``tdata`` and ``tkeep`` ports are ``Cfg.DataWidth`` and ``Cfg.DataWidth / 8`` bits wide.

A shipped configuration is picked by its named value::

  jice_top #(
    .Cfg(jice_cfg_pkg::JiceCfgBodyController)
  ) u_crypto (
    .clk_i     (core_clk),
    .rst_ni    (core_rst_n),
    .apb_clk_i (apb_clk),
    .apb_rst_ni(apb_rst_n),
    // ... every other port by name
  );

A custom configuration is a ``jice_cfg_t`` value of the integrator's own, each field within its
legal range; an illegal value stops elaboration with a message naming the field::

  localparam jice_cfg_pkg::jice_cfg_t CryptoCfg = '{
      DataWidth:      128,
      NumQueues:      4,
      NumContexts:    64,
      PrefetchDepth:  2,
      MaxJobs:        16,
      MaxReadBursts:  8,
      RobBeats:       64,
      AesUnrolled:    1'b0,    // iterative AES
      AesKeySizes:    3'b001,  // AES-128 only
      GhashLanes:     2,
      GhashMulStages: 1,
      InlFrameBytes:  2000,    // inline frames the egress buffer holds whole
      SecureRegs:     1'b1     // secure-only registers refuse non-secure (PPROT[1]) accesses
  };

  jice_top #(
    .Cfg(CryptoCfg)
  ) u_crypto (
    // ports by name
  );

The configuration register ``CONFIG`` reports the values software needs (``registers.rst``).
``make lint`` and ``make elab`` check ``jice_top`` at its default and a wrapper
(``dv/elab/jice_elab_multi.sv``) with a zonal-gateway, a body-controller and the mid-range
configuration above side by side. The top-level tests run at zonal-gateway and body-controller,
and the smoke and directed tests also at the mid-range configuration (``top_smoke_mid``,
``top_directed_mid``).

Inline port
===========

The inline port (``inline.rst``) sits between a MAC and the system on two AXI4-Stream ports of
``Cfg.DataWidth`` bits, synchronous to ``clk_i``: ``s_axis_*`` (ingress, from the MAC's receive
path or the system's transmit queue) and ``m_axis_*`` (egress). This section is what the
integrator needs beside the specification; where the requirements are silent IEEE Std
802.1AE-2018 governs (clause 9, the encoding of MACsec protocol data units; clause 10, the
operation of the SecY; clause 14, the cipher suites).

Frames and side signals
  * ``tkeep``: every beat but the last has all bits set, the last beat bits 0..n-1 (the stream
    contract). The port takes any other ``tkeep`` without loss of framing: a beat before the
    last counts as full, the last beat up to its highest set bit, a byte whose bit is clear is
    taken as zero, and the frame leaves with MALFORMED (an end error: no ICV when protecting,
    no ICV or replay check and no replay update when validating).
  * ``s_axis_tuser_i`` on the first beat: the sideband word (``jice_sb_t``, 70 bits, table in
    ``inline.rst``). On the last beat, bit 0 is RX_ERR, the MAC's upstream error for the frame
    (an FCS error, a PHY error, a truncated frame): the frame goes through the port as usual but
    leaves with RX_ERR in its egress status, never as good, with the end-error rules above (a
    protected frame still consumes its PN). The other bits of the last beat and every bit of the
    beats in between are ignored. On a frame of one beat the first beat is the last one: bit 0
    of the sideband's reserved field is then RX_ERR and is not checked as reserved.

Status word
  ``m_axis_tuser_o`` (``jice_es_t``, 17 bits, ``EgressStatusWidth``) is valid on the last egress
  beat of every frame and zero on every other beat:

  =====  ===========  ========================================================================
  Bits   Field        Meaning
  =====  ===========  ========================================================================
  16:9   CTX          context of the frame, as its sideband word gave it
  8      DIR          0 protect, 1 validate, as the sideband word gave it
  7      RX_ERR       the MAC flagged the frame on its last ingress beat
  6      CTX_ERR      uncorrectable ECC error in the context (start error)
  5      POLICY_FAIL  the context's usage policy refuses the frame (start error)
  4      MALFORMED    sideband, length, ``tkeep`` or SL octet outside the specification
  3      PN_EXHAUST   protect: the context's transmit PN is used up (start error)
  2      NO_KEY       the context holds no key (start error)
  1      REPLAY_FAIL  validate: PN below the lowest acceptable PN
  0      ICV_FAIL     validate: ICV mismatch
  =====  ===========  ========================================================================

  A frame is good when bits 7:0 are zero; a MAC drops (or counts and drops) every frame with a
  flag. Frames leave in ingress order, and CTX and DIR come with every frame (one with a start
  error, a sideband MALFORMED included), so a MAC that mixes directions and contexts on one port
  pairs each status with its frame without keeping a copy of the ingress order. A frame with a
  start error leaves with its ingress length and every byte zero; a validated frame with
  ICV_FAIL or REPLAY_FAIL has already sent its decrypted bytes (the flag on the last beat is
  what the receive path acts on). Frame counters: ``INL_PROTECTED``, ``INL_VALIDATED``,
  ``INL_ICV_FAIL``, ``INL_REPLAY_FAIL``, ``INL_ERR`` (``registers.rst``).

Short length (SL) and padding
  The port reads the SecTAG's SL octet and the SC bit of TCI/AN and writes only the PN field
  (``inline.rst``, section "Short length and padding"; IEEE Std 802.1AE-2018, 9.7). On protect
  the MAC side (or software) writes SL: the number of octets after the SecTAG when fewer than
  48, else 0; the port checks it against the frame's length and a frame whose SL does not fit
  leaves with MALFORMED and without an ICV (its PN is consumed), so no protected frame carries
  an ICV over a wrong SL. The port does not compute SL itself (``known-issues.rst``: the SL octet
  is hashed in the first AAD block, before a frame's length is known). A transmit MAC pads a
  short protected frame after the ICV as for any short frame. On validate the port takes a
  frame padded by the link as the MAC receives it: with SL 1..47 the ICV is at SecTAG + SL and
  the octets after it are padding, dropped from the egress, never hashed and never compared; a
  frame shorter than SecTAG + SL + 16 is MALFORMED. With SL 0 the ICV is the last 16 octets, and
  a frame with fewer than 48 octets of secure data is MALFORMED. The receive MAC therefore needs
  no padding logic of its own; it strips the FCS as before.

PN management
  The engine owns the transmit PN: protect takes the context's next PN, writes its low 32 bits
  into the SecTAG and stores PN + 1, so no two frames of a key share a PN. The sideband's PN is
  ignored on protect; on validate it is the SecTAG's PN as the MAC parsed it (a different value
  fails the ICV check). Through the key-load port, without a reinstall and without touching the
  key (``programming.rst``, "Key-load port"; ``ctx.rst``): KL_INSTALL sets the initial PN (the
  transmit next PN and, with the replay window, the lowest acceptable PN); KL_SET_TX_PN raises
  the transmit next PN and KL_SET_RX_PN the lowest acceptable PN (neither ever lowers it);
  KL_READ_PN reads both back (the PN state is not secret). A protect at or above the threshold
  of the context's suite (``INL_PN_THRESH`` for 32-bit PNs, ``INL_XPN_THRESH_HI``/``_LO`` for
  XPN), an install above it or a KL_SET_TX_PN that moves the PN there raises the context's
  threshold event once per key; events queue per context in the context store and are reported
  one at a time in ``IRQ_STATUS.INL_PN`` with the context in ``INL_PN_CTX`` (clearing
  ``INL_PN`` lets the next one in): software starts the key agreement's rekey then. Past the
  suite's last PN the context protects nothing more (PN_EXHAUST) until a new install.

Rate and stall contract of the ingress
  * A frame alone in the port is taken at one beat per cycle from its first beat to its last,
    padding included (padding beats are taken and dropped at one per cycle).
  * ``s_axis_tready_o`` comes from registers, except on a frame's first beat, where the offered
    sideband's DIR bit selects between two registered admission checks (a protected frame
    against the intake's window and egress horizons, a validated one against the blocks still
    due): one gate level from ``s_axis_tuser_i`` to ``s_axis_tready_o``, to be timed with the
    MAC's output and input delays.
  * Frames back to back are taken at the rate of the crypto core's items: a frame of B beats at
    128 bits needs up to B + 2 item cycles (LEN, a block split at the text start), and frames
    start at most once per 4 cycles (the context store's frame-start rate), so
    ``s_axis_tready_o`` goes low between and inside frames of a stream of short frames, also
    with the egress always ready; a protected frame behind a validated one also waits until its
    first egress beat will find the egress free (a validated frame leaves 7 cycles later after
    its J0 than a protected one). The port holds ``tready`` low before a frame's first beat
    rather than accept it and queue it past the first-beat bound. Longest run of ``tready``
    low with the egress free, measured by ``top_inline_continuity`` and
    ``top_inline_continuity_bc`` (``make test``, their PERF lines; streams of 200 frames each):
    at zonal-gateway 2 cycles in a stream of 64-byte protected frames, 2 in a stream of 64-byte
    validated frames and 12 in a stream of 21-byte protected frames (AAD_LEN 20, one octet of
    user data); at body-controller (iterative AES, store and forward) 101, 45 and 53 cycles in
    the same three streams (both runs on this RTL). No
    analytic bound is given; the receive MAC's FIFO must hold at least the longest run (plus its
    own latency) at line rate.
  * Egress backpressure fills the egress buffer (``inl_egress_depth`` beats: 128 at
    zonal-gateway, 256 at body-controller with ``InlFrameBytes`` = 2,000) and then stops the
    ingress for as long as it lasts.
  * Continuity of the egress (``inline.rst``, "Egress"): once a frame's first beat has left,
    every later beat of it is ready whenever ``m_axis_tready_i`` is high, for every frame the
    ingress offered without a pause of its own, also one the port stalled and while key-load
    operations of any kind run beside the stream; with the iterative AES for frames up to
    ``InlFrameBytes`` (store and forward), longer frames may pause. A MAC
    transmit path that must not underrun can therefore start sending on the first beat. A
    validated frame's padding arrives after its last egress byte is due, so its first egress
    beat leaves later by the padding's beats (the hold counts no progress while they pass).

Priority and look-aside share
  Inline items enter the crypto core ahead of look-aside items in the cycle they are ready
  (strict priority, as the requirements state): with ``INL_LA_SHARE.N`` = 0 a saturating inline
  stream stops the look-aside jobs (and a key install that waits for such a job) for as long as
  it lasts.
  An optional minimum share of the core's slots for the look-aside path is the register
  ``INL_LA_SHARE`` (field N, reset 0 = strict priority): with N > 0, once N inline slots have
  entered the core while look-aside work waited (a look-aside item at the AES input, or a
  look-aside hash whose last block has entered the core and whose tag is not yet computed), the
  next inline frame starts one AES input cycle later and the look-aside path takes that cycle
  (at GHASH too, where it finishes the hash). The look-aside path so gets at least one AES input
  cycle in every N + F + 1 (F the slots of the longest inline frame, 6 for a 64-byte frame), and
  a look-aside job completes within the bound that "Crypto core", section "Look-aside minimum
  share", gives in N, F, q, the AES latency and the job's size. Each such frame leaves its first
  egress beat 73 cycles after its first ingress beat instead of 72 ("Known issues").

Clocks and resets
=================

=============  ===========  ==================================================================
Port           Target       Use
=============  ===========  ==================================================================
clk_i          500 MHz      core: scheduler, DMA, formatter, crypto core, context store,
                            key-load port, AXI4 master, the core half of the register file
apb_clk_i      100 MHz      APB4 slave, register storage, irq_o
rst_ni         async, low   reset of the whole block (both domains); released synchronously
                            in each domain (jice_rst_sync)
apb_rst_ni     async, low   reset of the whole block (both domains), like ``rst_ni``
test_en_i      static       scan: opens the clock gates, passes the resets through; purges no
                            key material (section "Security")
=============  ===========  ==================================================================

The two clocks have no phase relation; every crossing is inside ``jice_regs`` through
``jice_hs_cdc`` and ``jice_sync``. The constraints do not declare them as asynchronous clock groups:
the data words of the crossings are bounded to one core period, and any other path between the
clocks fails the timing check (section "Timing constraints"). The key-load port and the AXI4 master
are synchronous to ``clk_i``.

Reset contract. Either reset input resets the whole block: each domain's synchronizer
(``u_core_rst_sync``, ``u_apb_rst_sync``, the common ``jice_rst_sync`` with two inputs) takes
``rst_ni`` and ``apb_rst_ni``, so both domains enter reset together, asynchronously, when either
input falls, and each leaves it two of its own clock edges after both inputs are high. The two
sides of every crossing (``jice_hs_cdc`` in the register file) therefore always reset together
and no word crosses twice or is lost, and the APB and core copies of the registers never
disagree. There is no reset of one domain alone: a reset of ``apb_rst_ni`` (for example with
the APB interconnect) is an engine reset like one of ``rst_ni``, with the same rules for the
AXI4 interconnect below, the stream ports and the key-load port (frames in the port, a key-load
operation in progress and jobs in flight are dropped). The clock of each domain must run for
two edges after the release. At power-up assert either input (or both); the block takes APB
accesses after its release. An APB access during a reset, or in the first APB cycle after it,
gets PSLVERR and changes nothing, including an access that was waiting when the reset came
(``regs.rst``, "Reset"); after any reset software reprograms the engine (``programming.rst``) and
installs the keys again. With ``test_en_i`` high the AND of the two inputs passes straight to
both domains.

Reset of the engine with the interconnect running. A reset (of either input) forgets every AXI4
transaction the engine has issued, while the interconnect may still hold some of them. Reset
the engine only while the interconnect holds none of its transactions (for example behind an
isolation stage that stops new requests and lets the outstanding ones finish first), or with
every response of a transaction issued before the reset delivered to the engine before it
issues a new one (keep CTRL.ENABLE at 0 until then), and never in the middle of a write burst
that the interconnect cannot abort. The engine takes R and B responses during and after the
reset (RREADY and BREADY stay high) and drops every one that no burst is waiting for: it writes
nothing and completes nothing, pulses the DMA engine's ``stale_rsp_o`` (one pulse per R beat or
B response after the reset, counted in BUS_STALE, ``registers.rst``) and fails an assertion in
simulation (``rdma.rst`` and ``wdma.rst``, sections "Reset and stale responses"). A
response of an old transaction that arrives after the engine has issued a new one with the same
ID cannot be told from the new one's response and would be taken for it: this is what the rule
excludes.

Security
========

The security section covers the bus protection types and scan; the inline port's SecTAG rules
are in section "Inline port".

Secure-only registers (PPROT). With ``Cfg.SecureRegs`` = 1 (both shipped configurations) the
register file checks PPROT[1] of every APB access: the security-relevant registers (CTRL, the PN
thresholds, INL_PN_CTX, CTX_ECC_CORR, Q_PROT of every queue) and every register of a secure
queue (Q_PROT.AXPROT[1] = 0) refuse a non-secure access with PSLVERR, read zero and keep their
value (``registers.rst``, "Access details"; ``regs.rst``, "Secure-only access"). Connect
``pprot_i`` to the APB interconnect's PPROT. An SoC without a secure world ties ``pprot_i`` to
3'b000 (or builds with SecureRegs = 0, where PPROT is not checked); an SoC where the secure world
only enables the engine and a non-secure driver runs the rings leaves Q_PROT at its reset value
(non-secure) for those queues. Keys never pass over APB: the key-load port is the HSM's only.
IRQ_STATUS and IRQ_ENABLE are not split by world (one interrupt line): a non-secure driver can
mask the PN-threshold and ECC causes (``known-issues.rst``).

Bus protection type of the DMA (AxPROT). ARPROT and AWPROT of every transaction are the Q_PROT
of the queue the transaction serves: descriptor and gather-list reads, IV, AAD, text and
expected-tag reads, output, tag and completion writes. The reset value, 3'b010 (unprivileged,
non-secure, data), is the fixed value of earlier versions. Q_PROT is a ring register: it is
written only while its queue is idle, so a job's transactions all carry one value. A secure
queue's rings and buffers must lie in memory that the interconnect opens to secure accesses;
the engine does not check addresses against a world. Inline frames make no AXI4 transaction.

Scan and key material (test mode): not built. ``test_en_i`` today only opens every clock gate
and passes the resets through; it purges nothing. With the gates open every gated bank takes its
next value on every edge (``common.rst``, ``jice_gated_reg``), so the functional key purge of the
context store cannot be relied on once ``test_en_i`` is high, and the keys in the AES stage
registers and key windows, the formatter's key banks, the crypto core's H tables and the key
RAM's read registers (and, in the flop builds, the key RAM rows) could be shifted out. The
secure-scan policy this section specifies for a later version: the rising edge of ``test_en_i``
(synchronized to ``clk_i``) clears, through a synchronous clear that takes precedence over every
enable and so works with the gates open, every register of the context store's and crypto
core's "Key material" lists and the formatter's and inline port's key copies, and blocks the key
RAM's read data (forced to zero while ``test_en_i`` is high; flop builds also zero the rows);
leaving test mode requires a reset. Until then an integrator that needs secure scan keeps
``test_en_i`` low outside a reset and starts scan only after a reset of the engine (the reset
sweep erases every context, ``ctx.rst``), or isolates the engine's scan chains by the SoC's
test controller (``known-issues.rst``).

SRAM macros
===========

With ``JICE_ASAP7_MACROS`` defined (``syn/config.mk`` does), every RAM wrapper instance over
4,096 bits maps to the platform's fakeram macros (``jice_ram_1p_asap7``, ``jice_ram_2p_asap7``);
below that size it is flops. Clock gates map to the platform's ICG cell with ``JICE_ASAP7_CELLS``.
The instances at the shipped configurations are listed in the common cells document
(``common.rst``, "Macro mapping") and in the unit documents. At zonal-gateway: the context
store's key RAM (256 x 1024 bits, four fakeram7_256x256) and PN RAM (256 x 98 bits, one
fakeram_256x128; ``ctx.rst``); the read DMA's reorder buffer (256 x 128 bits, four
fakeregfile_128x64; ``rdma.rst``); the scheduler's prefetch buffer (128 x 128 bits, two
fakeregfile_128x64) and list buffer (128 x 64 bits, one fakeregfile_128x64; ``sched.rst``); the
write DMA's completion-field RAM (64 x 100 bits, two fakeregfile_64x64) and
burst buffer (32 x 145 bits, four fakeregfile_32x46; ``wdma.rst``); the crypto core's RAM FIFOs
(``core.rst``) and the inline port's egress and text buffers (fakeregfile_32x46, ``inline.rst``).
At body-controller the key RAM (16 x 768 bits) maps to three fakeram7_64x256; the PN RAM, the
reorder buffer, the prefetch buffer and the write DMA RAMs stay flops.

Timing constraints
==================

``syn/jice.sdc`` (``synthesis.rst``, "Timing constraints"): both clocks (``core_clk`` 2,000 ps,
``apb_clk`` 10,000 ps); on every data port of its domain a maximum input and output delay of
30 % of the period, a minimum input delay of 0 and a minimum output delay of -20 ps (a receiving
flop's hold), so that the hold checks at the ports can fail, all taken from the clock pin of a
flop of the block (``-reference_pin``: the outside flops are on the same clock tree); the resets ``rst_ni`` and
``apb_rst_ni`` have the same input delays and no false path (their recovery and removal are
timed from clock tree synthesis on); ``test_en_i`` is held at 0 by case analysis. Between the
two clocks only the data word of each ``jice_hs_cdc`` crossing is bounded, to one core period of
data path delay (``set_max_delay -ignore_clock_latency``, hold cut), and the first flop of each
req and ack synchronizer (``u_req_sync``, ``u_ack_sync``) is a false-path endpoint from the
dedicated req and ack flops; every other path between the clocks keeps its synchronous check,
and ``syn/sta.tcl`` fails when one exists. The SDC stops with an error if it finds no crossing
flops. ``make synth UNIT=...`` times a unit at the slow and the fast corner after synthesis.
