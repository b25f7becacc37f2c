=============================================
Register file (jice_regs) microarchitecture
=============================================

``jice_regs`` is the APB4 slave of Jerez-ICE. It decodes the register map (``registers.rst``)
in the APB clock domain, keeps the configuration the scheduler needs in the core clock domain,
and collects the interrupt causes of completion events in the core domain for the APB-domain
interrupt status. The port list is the one of the architecture specification, section "Unit
ports". Sources: ``rtl/regs/jice_regs*.sv``, file list ``rtl/regs/regs.f``.

Structure
=========

::

       APB clock domain                       |                core clock domain
                                              |
   APB4 --> jice_regs_apb                     |                 jice_regs_core
            decode, PSLVERR checks            |
            APB copies of CTRL, Q_CTRL,       |
            ring registers, Q_PROD   --req--> | u_req_cdc  -->  apply write / read status --> qcfg_o,
            IRQ_STATUS / IRQ_ENABLE           |                 one response per request     qprod_o,
            ERR_INFO / ERR_IDX       <--rsp-- | u_rsp_cdc  <--  response register            qflush_o,
   irq_o <- irq register             <--evt-- | u_evt_cdc  <--  pending causes, message reg  global_
                                              |                 <-- cpl_evt_i, qstat_i,       enable_o
                                              |                     core_idle_i, kl_busy_i

=================  ==========================================================================
Module             Function
=================  ==========================================================================
jice_regs          the two halves and three ``jice_hs_cdc`` crossings, wiring only
jice_regs_apb      APB4 access state machine, address decode, PSLVERR, APB-domain storage,
                   interrupt status, enable and first-error capture, ``irq_o``
jice_regs_core     core-domain configuration copies, request execution, response register,
                   interrupt cause collection and message register
jice_regs_pkg      offsets and fields of the map, crossing message types
=================  ==========================================================================

The only signals that cross between the domains are the three ``jice_hs_cdc`` instances; each
carries one word at a time, held in its source register while the request toggles across.

Crossings
=========

==========  ===========  ================================================================
Crossing    Direction    Word
==========  ===========  ================================================================
u_req_cdc   APB to core  ``jice_regs_req_t``: operation (eight writes, four reads), queue,
                         32-bit value already masked to the register's fields
u_rsp_cdc   core to APB  32-bit read data (zero for writes)
u_evt_cdc   core to APB  ``jice_regs_evt_t``: CPL bit per queue, ERR, AUTH, and the first
                         error's status, detail, queue and index
==========  ===========  ================================================================

Every request gets exactly one response, also for writes: the APB side raises PREADY only on
the response, so a write that needs the core domain completes only when the core-domain copy
holds the new value. One access is outstanding at a time (APB4 has no pipelining), so requests
and responses need no tag.

APB access
==========

The APB side has three states: IDLE, WAIT, DONE. In the first cycle of an access phase
(``psel && penable``) the decode gives the register, whether the access is legal and whether it
needs the core domain:

* An illegal access (unmapped or unaligned address; on writes also a read-only register, PSTRB
  not all ones, a ring register of an enabled queue, or a ring size outside 2..12) completes at
  once with PSLVERR and changes nothing; nothing crosses.
* A local access (ID, VERSION, CONFIG, CTRL and Q_* reads from the APB copies, IRQ_STATUS,
  IRQ_ENABLE, ERR_INFO, ERR_IDX, COAL) completes at once.
* A core access (writes of CTRL, Q_CTRL, Q_RING_SIZE, Q_DBASE_*, Q_CBASE_*, Q_PROD; reads of
  STATUS, Q_STATUS, Q_CONS, Q_CPL) presents the request to ``u_req_cdc`` (valid and data come
  from the stable APB address and data of the access phase) and goes to WAIT when it is taken;
  a write updates the APB copy of the register in the same cycle. In WAIT the response is
  registered; in DONE PREADY is high with the response as PRDATA.

The ring-register check uses the APB copy of Q_CTRL.ENABLE, which is always the value last
written, so a ring write can never reach an enabled queue. FLUSH is forwarded only in a write
that also writes ENABLE = 0; the core side turns it into a one-cycle ``qflush_o`` pulse in the
same cycle as the ENABLE update.

Wait time: request synchronizer (2 core cycles), one core cycle to execute and register the
response, response synchronizer (2 APB cycles) and the state machine: 6 APB cycles of PREADY low
at 100 MHz APB and 500 MHz core, 17 with a 36 MHz core clock (smoke run below).

Interrupt causes and error capture
==================================

The core side looks at every completion event (``cpl_evt_valid_i``, at most one per cycle, no
ready):

* ``irq`` set: pending CPL bit of the event's queue;
* status ST_AUTH_FAIL: pending AUTH;
* status other than ST_OK and ST_AUTH_FAIL, or ``cpl_err``: pending ERR, and, if no error is
  pending yet, its status (ST_WR_ERR for ``cpl_err``), queue and index as the pending error
  information.

When the message register is empty and a cause is pending, the pending set moves into the
message register and is cleared in the same cycle; events of that cycle go to the new pending
set. The message register is held until ``u_evt_cdc`` takes it. Every event is therefore either
pending or in exactly one message: none is lost and none is counted twice. Several events merge
into one message while the crossing is busy (the IRQ_STATUS bits are levels, so merging loses
nothing); the error information of a message is the first error since the previous message.

The APB side accepts every message. IRQ_STATUS next = (IRQ_STATUS and not W1C) or message
causes, so a cause arriving with the W1C of its bit stays set. ERR_INFO and ERR_IDX take the
message's error information only while ERR_INFO.VALID is clear (after the clear of
IRQ_STATUS.ERR in the same cycle), which keeps the first error since ERR was cleared.
``irq_o`` is a register: OR of IRQ_STATUS and IRQ_ENABLE, one APB cycle after either changes.

Limitation: ``jice_cpl_evt_t`` has no detail field, so ERR_INFO.DETAIL reads zero.

Reset
=====

Both halves reset their state asynchronously with their own reset; both must be asserted
together (integration document). The APB copies and the core copies reset to the same values
(all zero, ring size 2), so they agree after reset without any crossing. An access to a core
register while the core domain is in reset waits until it is released.

Timing (500 MHz core, 100 MHz APB)
==================================

Core side: a request is decoded from the destination register of ``u_req_cdc`` and applied in
one cycle; the read data mux is an N:1 mux of ``qstat_i`` (registers in the scheduler) into the
response register. The event path is a compare of the event queue, a few gates and the pending
register. APB side: the address decode, the PSLVERR checks and the read mux are combinational
from the APB inputs to PRDATA and PREADY (about 12 gate levels) within the 10 ns APB period.

Checks
======

Concurrent assertions: APB master holds the access until PREADY, PENABLE follows a setup phase,
crossing request, response and message held until taken, responses only in WAIT, state legal,
PSLVERR only with PREADY, IRQ bits only for built queues, flush only for a disabled queue, every
message with a cause and with error information exactly when it has ERR, legal queue numbers.
Elaboration checks: NumQueues 1..8, AddrWidth 32..64.

What was run
============

Lint: Verilator ``-Wall`` and slang, zonal-gateway and body-controller, no warnings; Yosys
``hierarchy; proc; check -assert`` with ``JICE_NO_ASSERT``, both configurations, clean.
A throwaway smoke bench outside the repository (APB master task at 100 MHz, core clock 500 MHz
and, in a second run, 36 MHz) wrote and read every register class, checked the core-domain copy
at PREADY, every PSLVERR case, flush pulses, index and status reads, IRQ set, W1C and ``irq_o``,
ERR_INFO first-error capture and its ST_WR_ERR case, 32 back-to-back events and events streaming
during W1C writes; it passed in both configurations. The unit is not yet covered by a test in
``dv/``.
