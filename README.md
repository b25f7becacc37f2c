# Jerez-ICE

Jerez-ICE is a multi-context AES-GCM and GMAC engine for AES-128, -192 and -256 keys, delivered as
synthesizable SystemVerilog for SoC integration. Its crypto datapath is 128 bits wide and takes
one block per cycle. It holds up to 256 key contexts loaded only through a dedicated key-load
port, serves up to eight descriptor rings over scatter-gather AXI4 DMA, and has an inline
AXI4-Stream port for MACsec frame protection and validation.

```
            APB4 (100 MHz)                          key-load port (HSM)
                 |                                         |
        +--------v---------+                      +--------v---------+
        | jice_regs        |  handshake CDC       | jice_ctx         |
        | rings, IRQ, err  |======================| 1P SRAM contexts |
        +--------+---------+                      | H-power unit     |
                 |                                +---+----------+---+
        +--------v---------+   jobs    +----------+   | ctx      | lent AES/GHASH
        | jice_sched       |---------->| jice_fmt |<--+          |
        | WRR, prefetch,   |           | J0, ctr, |   items  +---v--------------+
        | checks, lists    |           | padding, |--------->| jice_gcm_core    |
        +--+-----------+---+           | len, pow |          | AES pipeline     |
           |           ^ desc/list     +----^-----+          | q-lane GHASH     |
           | wjob      | data               | data           | tag unit         |
           |      +----+--------------------+---+            +---+----------+---+
           |      | jice_rdma: split, 16 IDs,   |                | blocks   | results
           |      | reorder buffer, realignment |            +---v----------v---+
           |      +-------------+---------------+            | jice_wdma        |
           +------------------------------------------------>| scatter, tag,    |
                                |  AR/R                      | completions      |
                                v                            +--------+---------+
                         AXI4 master (500 MHz) <----------------------+ AW/W/B

   AXI4-Stream ingress --> jice_inl: sideband, PN, ICV strip --> items (strict priority)
   (MAC receive side)      frame buffer, merge, ICV append  <-- text blocks, frame results
   AXI4-Stream egress  <--   (frame start and end: jice_ctx)      of jice_gcm_core
```

## Features that work

Measured by `make test` (unit and top-level tests) unless another target is named.

- Look-aside AES-GCM encryption and decryption and GMAC with AES-128, -192 and -256 keys, IVs of
  1 to 64 bytes (96-bit IVs directly, others through GHASH(IV) in lent GHASH slots), AAD and
  text of 0 to 65,535 bytes, every tag length of NIST SP 800-38D (4, 8, 12 to 16 bytes), with a
  constant-time tag compare.
- Look-aside AES-CMAC (NIST SP 800-38B) generate and verify with AES-128, -192 and -256 keys,
  messages of 0 to 65,535 bytes, MACs of 1 to 16 bytes with a constant-time compare, subkeys
  derived from the context's H, a usage-policy mode per context (GCM, CMAC or both), mixed
  with GCM jobs; a chaining unit in the crypto core keeps up to 24 messages in flight (6 at
  body-controller) with their pending blocks in a shared block pool (`doc/cmac.rst`;
  `top_cmac_vectors`, `top_cmac_vectors_bc`, `top_cmac_random`, `top_cmac_random_bc`; `make perf`, `top_perf_next`, for the rates below).
- Descriptor rings (up to eight queues, weighted round robin, four descriptors prefetched per
  queue), compact and gather/scatter descriptors, completion records written after their data
  with a PHASE bit that flips on every ring wrap (software finds completions without a register
  read), status codes for every malformed field, bus errors that end only their own job; the
  register file refuses (PSLVERR) a doorbell that would overrun the ring (counted against the
  records whose write the engine has requested, so a slot whose record software took by PHASE
  is free at once, before the record's write response), ring registers of a queue that is not
  idle, and enabling or ringing a queue while its flush is pending (`top_rings`, `top_rings_bc`,
  `top_doorbell`, `top_doorbell_bc`). The driver (`sw/`) reports a refused doorbell
  (`-JICE_EBUSY`, the descriptors stay posted) and rewrites the completion slot of every index
  that gets no record (a failed record write, a descriptor dropped by a flush) before it posts
  into it again (`top_driver`, `top_driver_slow` and their body-controller runs).
- AXI4 read DMA with 16 outstanding ID-tagged bursts, a reorder buffer and unaligned gather
  realignment; AXI4 write DMA with unaligned scatter, byte strobes, tag and completion writes.
- Crypto core: unrolled AES pipeline with four stages per round (three for a composite-field
  GF((2^4)^2) S-box) and on-the-fly key expansion, so the key and key size change on every block;
  iterative AES with four interleaved blocks for body-controller; q-lane GHASH in the modified
  Horner form on one Karatsuba-Ofman multiplier pipelined in L stages (L > q rejected at
  elaboration), with tail powers and lent slots.
- 256 key contexts in single-port SRAM, read once per job at up to one read per cycle, with
  SECDED ECC per word with the context number folded into the check bits (single-bit errors
  corrected, counted and written back; double-bit errors and reads of another context's row end
  the job with ST_CTX_ERR, flag the frame, raise an interrupt and are captured with their context
  in CTX_ECC_ERR), loaded only through the key-load port: install with the H-power computation
  pipelined through the lent multiplier and an interlock that waits only for that context's jobs
  and frames, zeroize one, zeroize all (NumContexts + 6 cycles); a usage policy set with the key
  (directions, look-aside or inline path, GMAC only, queues) that ends a violating job with
  ST_POLICY and flags a violating frame. After every install and zeroize a key purge clears the
  idle copies of key and H in the context store, formatter, crypto core and inline port; no
  register returns key or H bits.
- Clock gating: the valid-driven enables of most wide register banks, the RAM rows of the flop
  builds and the FIFO entries drive the platform's ICG through `jice_clk_gate` (one gate per bank
  or row; test_en_i opens them for scan); the APB register file, narrow control and a few
  FIFOs built with `ClockGate = 0` keep enables (`doc/known-issues.rst`).
- APB4 register file in its own clock domain behind handshake clock-domain crossings, with
  interrupt status, enable and error capture.
- Inline MACsec port (IEEE 802.1AE frame format; GCM-AES-128 and GCM-AES-256, and AES-192 keys where
  the configuration builds them): AXI4-Stream ingress and egress with the sideband word on the first
  beat and the status word on the last (error flags, and the frame's direction and context);
  protect (the context's transmit PN written into the SecTAG, ICV
  appended) and validate (ICV checked and stripped, replay window) in the three modes integrity
  only, confidentiality and confidentiality with an offset of 0 to 127 bytes; per context the
  cipher suite GCM-AES (IV = SCI || PN, 32-bit PN) or GCM-AES-XPN (IV = (SSCI || PN) XOR salt,
  64-bit PN recovered from the lowest acceptable PN on receive; `top_inline_xpn`,
  `top_inline_xpn_thresh` and their body-controller runs); PN exhaustion; PN threshold events queued per
  context; PN set and read-back on the key-load port; start and end errors on the last beat, the
  MAC's upstream error flag (RX_ERR, tuser on the last beat) and tkeep violations (MALFORMED)
  among them; the SecTAG's SL (IEEE 802.1AE-2018, 9.7) honoured on validate (a padded short
  frame's padding dropped) and checked on protect (a frame whose SL does not fit it is MALFORMED;
  the port does not write SL, `doc/known-issues.rst`); egress continuity built into the release of each frame (a hold that counts the
  frame's progress at the unrolled AES, store and forward of frames up to `InlFrameBytes`, 2,000
  bytes by default, at the iterative AES); inline items enter the crypto core ahead of the
  look-aside items. Every frame of the scapy and cryptography vector
  file round-trips bit-exactly in both directions at both shipped configurations, and forged and
  replayed frames are flagged (`make test`: `top_inline_vectors`, `top_inline_vectors_bc`).

Interrupt coalescing per queue (completion-count threshold and time-out) is built and tested
(`doc/regs.rst`). What is not built, missed or not run is in `doc/known-issues.rst`.

## Configurations

The configuration is set by parameters alone: `jice_top` takes one parameter, `Cfg`, of type
`jice_cfg_pkg::jice_cfg_t`, and every configuration compiles from the one file list
`rtl/jice.f`. The shipped configurations are named values of `jice_cfg_pkg`:

| Field of `jice_cfg_t`                     | `JiceCfgZonalGateway` (default) | `JiceCfgBodyController` |
|-------------------------------------------|---------------------------------|-------------------------|
| `DataWidth` (AXI4 and stream data bits)   | 128                             | 64                      |
| `AesUnrolled`, `AesKeySizes`              | unrolled, 128/192/256           | iterative, 128/256      |
| `GhashLanes` q / `GhashMulStages` L       | 4 / 4                           | 2 / 2                   |
| `NumContexts`                             | 256                             | 16                      |
| `NumQueues`                               | 8                               | 2                       |
| `MaxReadBursts` (outstanding reads)       | 16                              | 4                       |
| `PrefetchDepth`, `MaxJobs`, `RobBeats`    | 4, 32, 128                      | 4, 8, 64                |
| `InlFrameBytes` (inline egress buffer)    | 2,000                           | 2,000                   |
| `SecureRegs` (secure-only registers)      | 1                               | 1                       |

```systemverilog
jice_top #(
  .Cfg(jice_cfg_pkg::JiceCfgBodyController)
) u_crypto (
  // ports by name
);
```

Any other value within the legal ranges of `doc/architecture.rst` (section "Configuration
parameters") works too; `jice_top` rejects an illegal field at elaboration, naming it. A
custom configuration is shown in `doc/integration.rst`. `make lint` and `make elab` elaborate a
zonal-gateway, a body-controller and a mid-range engine (128-bit, iterative AES-128, q = 2,
L = 1, 64 contexts, four queues) side by side in one compile (`dv/elab/jice_elab_multi.sv`), and
the smoke and directed top-level tests also run at that mid-range configuration.

## Measured results

Zonal-gateway unless noted. Targets are the requirements' figures.

| What | Target | Measured | Make target |
|------|--------|----------|-------------|
| AES-256-GCM, 4 KiB jobs, 32 B AAD, 50-cycle memory | >= 0.92 output beats/cycle | 0.963 | `make perf` |
| 64 B jobs, 16 B AAD, key change on every job, 8 queues, 960 jobs | <= 10 cycles/job | encryptions, queue weights 1 to 4: 9.506; encryptions, every queue at its reset WEIGHT: 9.907; reset WEIGHT, every other job a decryption: 11.180 (missed: the 16 read IDs and the read bus bind, each decryption reads its tag as a tenth R beat, `doc/known-issues.rst`) | `make perf` (`top_perf`) |
| AES-CMAC, 16 B messages, 4 B MAC, key change on every job, 8 queues | <= 10 cycles/job | 5.884 | `make perf` (`top_perf_next`) |
| AES-CMAC, 64 B messages, AES-256 keys, key change on every job, 8 queues | <= 16 cycles/job | 9.937 | `make perf` (`top_perf_next`) |
| AES-CMAC, one 4 KiB message alone (INFO) | one block per AES latency | 0.988 blocks per 57 cycles (doorbell to completion record; the chaining unit alone: 57.004 cycles per block, `dv/unit/cmac`) | `make perf` (`top_perf_next`) |
| AES-CMAC, eight 4 KiB messages on eight queues | >= 8 blocks per AES latency | 6.957 (missed, `doc/known-issues.rst`) | `make perf` (`top_perf_next`) |
| WRR shares under saturation, weights 5 to 15 | within 5 % of the weight ratio | checked on all eight queues (zonal-gateway) and both (body-controller) | `make test` (`top_wrr`, `top_wrr_bc`) |
| Inline: first ingress beat to first egress beat, AES-256 protect, idle and under look-aside load | <= 72 cycles | 72 idle and 72 under look-aside AES-256 load (met, no cycle to spare); validate 80 (no target); body-controller 797 idle and 835 loaded measured before store and forward (frames up to 1,514 bytes, INFO; not rerun, `doc/known-issues.rst`) | `make perf` |
| Inline streams, back to back, egress never stalled: cycles per frame and worst first-beat latency over every frame | 64 B: 6 cycles/frame; 1,514 B: egress beats + 1 (protect 97, validate 96); <= 72 cycles for every protected frame | protect 6.000 and 96.000 cycles/frame, validate 6.000 and 96.000, AES-128 and AES-256; worst first-beat latency 72 over every protected frame of these streams, also under look-aside saturation; validate first beat 79 (64 B) and 80 (1,514 B) (no target) | `make perf` (`top_perf`) |
| Inline first-beat latency of every protected frame in streams of short and mixed frames (AES-256, egress always ready) | <= 72 cycles | 72 at most for every protected frame: 30 back-to-back frames of 21 to 40 bytes, trains of 16 equal frames of 21 to 200 bytes in both modes, ten protected frames after a validated 600-byte frame, random streams with validated frames mixed in (0 of 6,153 frames over 72 at the test's seed 73; also at seeds 5 and 1234); the port holds `tready` low before a first beat that would queue; corner cases with a key install's lent AES slot or the look-aside share in `doc/known-issues.rst` | `make test` (`top_inline_latency`) |
| Inline first-beat latency of every protected frame while key-load operations of other contexts run (AES-256, 300 back-to-back 64-byte frames per stream, egress always ready) | <= 72 cycles | PN reads at each phase 0 to 5 after a first beat, PN sets and zeroize one, on contexts 7, 9, 0 and 255: 72 at most, 0 of 7,800 frames over 72; installs of context 9 and 255 under INL_INTEGRITY streams: 598 of 600 frames at 72, one frame per install at 73 (missed by one cycle: the frame whose J0 slot meets the install's lent AES slot, `doc/known-issues.rst`) | `make test` (`top_inline_latency_kl`) |
| Inline egress continuity while key-load operations of every kind run beside the stream (zonal-gateway, egress always ready, tvalid high throughout) | every beat after a frame's first egress beat leaves in the next cycle with tready high | 0 frames with a gap: 4 streams of 800 validated frames of 29 to 90 bytes among protected ones (AES-128 with XPN, AES-256 with 32-bit PNs), 2 streams of 37-byte validated frames back to back, 1 with KL_ZERO_ALL; 11,509 frames, 3,440 key-load operations (PN sets and reads, zeroize one, install); frame ends taken at most 4 cycles after the request (asserted) | `make test` (`top_inline_kl_continuity`) |
| Look-aside minimum share under a saturating stream of 64-byte protected frames (`INL_LA_SHARE.N`, INFO) | none (0 keeps strict priority); with N > 0 every look-aside job completes within the bound of `doc/core.rst`, "Look-aside minimum share" | look-aside share of the core's input cycles 0.000 with N = 0, 0.143 with N = 1 and 4, 0.077 with N = 12; worst first beat 72 with N = 0, 73 with N > 0 (`top_inline_share`); four 64-byte AES-256 jobs posted into a stream of 400 frames: the last record 408 cycles after the doorbell with N = 1 and 4, 588 with N = 12, all inside the stream; with N = 0 after the stream (2,448); body-controller: 2,598 (N = 1) and 4,961 (N = 12) cycles, inside streams of 9,905 and 20,897 (`top_inline_share_bound`, `top_inline_share_bound_bc`) | `make test` |
| Inline XPN (GCM-AES-XPN-256) protect: first ingress beat to first egress beat, ICV delay, back-to-back 64 B and 1,514 B streams | <= 72 cycles, <= 16 cycles, 6 and egress beats + 1 cycles/frame | 72 alone and worst over both streams, ICV 1, 6.000 and 96.000 cycles/frame (PNs across 2^32) | `make perf` (`top_perf_next`) |
| ICV after the last payload beat | <= 16 cycles | 1 cycle, idle and loaded; body-controller 2 | `make perf` |
| MACsec vectors (scapy and cryptography), both directions | all match | 413 passed, 0 failed at zonal-gateway and at body-controller (58 of the cases padded short frames, SL nonzero) | `make test` (`top_inline_vectors`, `top_inline_vectors_bc`) |
| Independent look-aside vectors (cryptography's AESGCM, libcrypto for short IVs) | all match | 124 passed, 0 failed | `make test` (`top_vectors`) |
| Key install to response, idle (INFO) | none | 79 cycles for AES-128, -192 and -256, as the context store document gives (checked by `top_keys_hpow`); body-controller 53 and 69 (`top_perf_bc`) | `make perf` |
| Zeroize one / all 256 contexts (INFO) | none | 7 / 262 cycles | `make perf` |
| Empty jobs / GMAC-only jobs (64 B AAD) back to back (INFO) | none | 5.589 / 8.068 cycles per job (the crypto core alone: 2.5; the context store reads one context per cycle, the formatter sets this rate) | `make perf` |
| 64 B jobs with 13- and 64-byte IVs (INFO) | none | 9.203 and 12.923 cycles per job (12-byte IV: 9.198) | `make perf` |
| Read DMA at 100- and 200-cycle read latency, peak outstanding 16-beat reads (INFO) | 16 outstanding | 0.961 and 0.919 R beats/cycle on 4 KiB jobs; 16 outstanding at both; the read DMA unit benchmark gives 1.000 words/cycle at 50, 100 and 200 cycles (`dv/unit/rdma`) | `make perf` |
| Write DMA, long job | 1 beat/cycle | 0.985 beats/cycle (the span ends one B round trip after the data) | `make test` (`dv/unit/wdma`) |
| Whole engine on ASAP7, slow corner, 2.0 ns and 10 ns, before placement | positive setup slack | delivered RTL: register to register core_clk +203.9 ps (worst: the crypto core's delay FIFO read pointer through the GHASH issue decision into the look-aside H-power table's read flag), apb_clk +9,363.4 ps, crossings +1,831.8 ps, 0 other timed paths between the clocks, every path with port delays +203.9 ps; fast corner setup +1,079.9 ps, hold -5.3 ps with ideal clocks; 637,825 cells; 129,263.8 um^2 (967.3 kGE standard cells, macros 44,641.4 um^2); 114,879 flops, 820 ICGs, 13,287 flops with an enable and no ICG | `make synth UNIT=top` |
| Whole engine, body-controller | positive setup slack | delivered RTL: register to register core_clk +405.5 ps (worst: the scheduler's decode FIFO read pointer into the list RAM's read register), apb_clk +9,358.9 ps, crossings +1,832.5 ps, 0 other timed paths between the clocks, every path with port delays +405.5 ps; fast corner setup +1,115.5 ps, hold -10.2 ps with ideal clocks; 339,173 cells; 60,661.8 um^2 (537.7 kGE standard cells, macros 13,627.7 um^2); 75,999 flops, 589 ICGs, 6,317 flops with an enable and no ICG; the netlist leaves reset from X with every control output known (`make gatesim`: PASS) | `make synth UNIT=top CONFIG=bc`, `make gatesim` |
| Units on ASAP7 (AES, GHASH, crypto core, context store, tag unit) | positive slack | on the RTL of earlier commits (named in `doc/synthesis.rst`, "Results"; the delivered RTL not measured): all positive, worst the crypto core at zonal-gateway +303.1 ps (`doc/synthesis.rst`, "Units") | `make synth UNIT=...` |
| Layout of body-controller, unit by unit (stock OpenROAD flow, ASAP7, 2.0 ns / 10 ns, both corners, after routing) | every net routed, 0 DRC, no negative setup or hold slack, with delays on all ports | with the minimum port delays, on RTL that `rtl/aes`, `rtl/ghash` and `rtl/tag` keep unchanged in this tree: `jice_aes` 15,141 cells, routed, 0 DRC, WC setup +313.1 ps, hold +44.1 ps; BC setup +862.4 ps, hold +8.9 ps; `jice_ghash` 39,420 cells, routed, 0 DRC, WC +55.9 / +54.2 ps, BC +465.8 / +8.2 ps; `jice_tag` 8,073 cells, routed, 0 DRC, WC +213.4 / +53.9 ps, BC +508.8 / +11.1 ps; power grids connected. The other units are not laid out yet (`doc/known-issues.rst`) | `make pnr UNIT=aes`, `make pnr UNIT=ghash`, `make pnr UNIT=tag` |
| Proofs of FIFOs, spill registers, arbiters, the scheduler's round robin (2 and 3 queues), handshake CDC, the crypto core's pending-FIFO room bound and inline GHASH take (both configurations), the AES-CMAC chaining unit's slot bookkeeping, the equivalence of the two mutants that no test can catch | proved | this tree: 30 proved, 0 failed, 25 cover runs reached every cover point, 0 listed undecided (inside the whole `bash .ci/run` named under "CI time"); among them the chaining unit's requests, block count and MAC (3-step k-induction at a pool of 4, the smallest legal, with inductive lemmas in the wrapper, with the iterative AES's returns at any time and, in one proof, the unrolled AES's fixed latency and the delay line of its pick); an undecided proof fails unless its file lists it, a counterexample or a broken wrapper always fails (`doc/formal.rst`) | `make formal` |
| Random look-aside jobs against the reference model | all match | 10,000 of 10,000 matched, 611 key installs under traffic | `make regress` |
| Deliberate test bugs on copies: 30 drawn with shuf across the units (half in control logic) and 6 chosen by hand | caught | this tree's RTL (inside the whole `bash .ci/run` named under "CI time"): 34 killed, 0 survived, 0 waived, 2 proved equivalent by SymbiYosys miters (c10, c15; `make formal`) | `make mutants` |
| RTL line and branch coverage, top-level tests of both configurations | 90 % and every cover point | this tree's RTL, every top-level test of both shipped configurations (inside the whole `bash .ci/run` named under "CI time"): line 99.7 % / branch 99.5 % merged, zonal-gateway 99.3 / 98.8 %, body-controller 99.7 / 99.1 %; 862 of 923 cover-point bins hit (design-event cover points included), the rest excluded with reasons or the listed known misses of `top_err_next_bc`; the run ends as a listed known failure (`top_perf`, `top_perf_next`, `top_err_next_bc`) | `make coverage` |

Layout (`make pnr`): the units laid out so far are in `doc/synthesis.rst` ("Layout results");
what is not laid out is in `doc/known-issues.rst`.

## Running

On a fresh machine of this kind (Verilator, slang, Yosys, Verible, SymbiYosys with Yices,
Icarus, z3 and the OpenROAD flow on PATH; Python 3.11 or later for the generators, which write
the same files under every version):

    make sim      # main job: default top-level simulation at zonal-gateway (prints what it checked)
    bash .ci/run  # the tests: checks every tool first, installs the Python packages into
                  # build/venv, then make check

`make check` runs `lint`, `elab`, `formal`, `test-rest`, `coverage` and `mutants`: every
top-level test of the two shipped configurations (88 of the 145 test directories) runs once, on
the coverage models, which give both its verdict and its coverage; `test-rest` runs the other 57
(unit tests, the Verilator runs of the formal properties, the two mid-range top-level tests), and
`make test` runs all of them on plain models. `make perf`, `make vectors VECTORS=FILE`,
`make regress [SEED=N]`, `make synth UNIT=aes|ghash|tag|core|ctx|top [CONFIG=zgw|bc|mid]`,
`make pnr UNIT=... [CONFIG=bc]` with `make pnr-report`, and `make gatesim` are described in the
Makefile header. A failing seed
is repeated with `dv/bin/run_test DIR +seed=N` (`doc/testplan.rst`).

CI time. A whole `bash .ci/run` of this tree's RTL and tests on a clean clone with an empty HOME
(before the last documents), pinned to six cores of the eight-core machine (`taskset -c 2-7`)
while two synthesis runs used the others: passed in 2,076 s (lint 103 s, elab 144 s, formal 54 s,
test-rest 476 s, coverage 707 s, mutants 574 s; `make check` prints each part's time). On two cores (`taskset -c 0,1`), on an earlier tree,
lint, elab and formal took 513 s and test-rest 2,166 s; that run was stopped in coverage, so no
whole run was timed on two cores; from the CPU time of the six-core run (8,681 s, user and
system) a 2-core machine is estimated (not measured) at about 75 minutes
(`doc/known-issues.rst`). Per part and model the costs are in `doc/testplan.rst` ("Continuous
integration"); `dv/bin/run_test` prints them in its result line. The test and mutant runners start
one job per core (1 to 4), the coverage runner one per core (1 to 8) with one model build at a time;
the formal runner starts one proof file per core.

The vector generator uses the Python `cryptography` package (pinned in `dv/requirements.txt`) and
OpenSSL's libcrypto through ctypes for IV lengths that `AESGCM` rejects.

## Documents

`doc/`: architecture and interfaces (`architecture.rst`), cycle budget (`budget.rst`),
programming model (`programming.rst`), registers (`registers.rst`), integration
(`integration.rst`), unit microarchitecture (`aes.rst`, `ghash.rst`, `core.rst`, `rdma.rst`,
`wdma.rst`, `sched.rst`, `regs.rst`, `fmt.rst`, `ctx.rst`), inline MACsec port
(`inline.rst`), common cells (`common.rst`),
synthesis (`synthesis.rst`), formal proofs (`formal.rst`), vectors (`vectors.rst`), test plan
(`testplan.rst`) and known issues (`known-issues.rst`).
