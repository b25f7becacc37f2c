============
Known issues
============

What is not built yet, missed targets and failing tests, one line and a reason each. Figures
name the make target that measured them.

Features not built
==================

* Inline stream port (AXI4-Stream ingress and egress, sideband decode, offset bypass, ICV insert
  and strip, replay window, SCI || PN IVs): not built; ``jice_top`` holds ``s_axis_tready_o`` and
  ``m_axis_tvalid_o`` low and ties the scheduler's strict-priority inline request off. The
  scapy MACsec round trip of the requirements therefore does not run.
* Transmit PN with exhaustion threshold interrupt, receive replay state and the context usage
  policy: the context word reserves their fields (``ctx.rst``), no logic uses them.
* Interrupt coalescing: the COAL register is reserved (reads zero).
* Key rotation under traffic is built (install interlock) but has no top-level test that
  installs keys while jobs of the same context run.

Targets
=======

* Inline latency (72 cycles) and ICV latency (16 cycles): not measurable, the inline port is
  not built; ``make perf`` prints them as MISSED with that reason.

Verification and sign-off not run yet
=====================================

* ``make pnr`` (layout of body-controller) does not exist yet; ``make mutants`` runs six
  hand-chosen faults, not the 30 drawn at random that the
  requirements ask for, and no survivor analysis with eqy or mcy exists.
* ``make synth`` has timed the AES pipeline and GHASH units alone. ``syn/run_synth top`` fails
  at zonal-gateway: flop arrays over the flow's 4,096-bit memory limit that do not go through the
  RAM wrappers (the write DMA job table, 64 x 158 bits; the formatter job FIFO, 32 x 170; a
  32 x 220 FIFO; the crypto core's H-power FIFO, 10 x 512). They must move behind
  ``jice_ram_2p`` (a FIFO variant with RAM storage) before the top level can be synthesized.
* ``make coverage`` merges both configurations and runs only the top-level tests; the AES
  package alone is at 72.9 % of its lines (its elaboration-time functions never run in
  simulation), and toggle, expression and FSM coverage are not measured.

Weaknesses found by review and by the unit checks
=================================================

* The scheduler walks the lists of one gather job at a time; compact jobs queued behind a
  gather job wait for its list reads.
* The H-power computation after an install is sequential (one product at a time, about 80
  cycles at zonal-gateway); jobs of that context wait meanwhile.
* One IV hash is in flight at a time in the formatter: short jobs with IVs other than 96 bits
  run at about one per 14 to 21 cycles.
* A decryption writes its plaintext before the tag check finishes (the output of a job with
  ST_AUTH_FAIL must be discarded by software, see ``programming.rst``).
* The write DMA's job table (2 x MaxJobs = 64 entries at zonal-gateway) is flops, its largest
  storage; a RAM would be smaller.
* GHASH builds a second data accumulator set that a single in-order pipeline does not need
  (about 128 x q flops).
* More than six lent GHASH slots in a row during a saturated item stream proceed only in the
  stream's gaps.
* At body-controller, items that need no cipher still take a slot of the iterative AES loop.
* The write DMA writes the tag even when a data write of the same job has already failed but its
  response is not yet back (the completion then says ST_WR_ERR).
* The top-level tests do not cover: scan (``test_en_i``), a reset of one clock domain alone, a
  key install during another install's H-power computation, zeroize under traffic, the WRR share
  per queue, write responses out of order (every write uses AWID 0), and the vector and
  performance tests at body-controller.
* Read DMA at body-controller: 0.915 words per cycle for a long stream at a 50-cycle latency,
  limited by its four outstanding bursts (unit benchmark of ``dv/unit/rdma_bc``).
