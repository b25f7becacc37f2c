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
- Descriptor rings (up to eight queues, weighted round robin, four descriptors prefetched per
  queue), compact and gather/scatter descriptors, completion records written after their data,
  status codes for every malformed field, bus errors that end only their own job.
- AXI4 read DMA with 16 outstanding ID-tagged bursts, a reorder buffer and unaligned gather
  realignment; AXI4 write DMA with unaligned scatter, byte strobes, tag and completion writes.
- Crypto core: unrolled AES pipeline with four stages per round (three for a composite-field
  GF((2^4)^2) S-box) and on-the-fly key expansion, so the key and key size change on every block;
  iterative AES with four interleaved blocks for body-controller; q-lane GHASH in the modified
  Horner form on one Karatsuba-Ofman multiplier pipelined in L stages (L > q rejected at
  elaboration), with tail powers and lent slots.
- 256 key contexts in a single-port SRAM, loaded only through the key-load port (install with
  the H-power computation and its interlock, zeroize one, zeroize all); no register returns key
  or H bits.
- APB4 register file in its own clock domain behind handshake clock-domain crossings, with
  interrupt status, enable and error capture.
- Inline MACsec port (IEEE 802.1AE frame format; GCM-AES-128 and GCM-AES-256, and AES-192 keys where
  the configuration builds them): AXI4-Stream ingress and egress with the sideband word on the first
  beat and the status on the last; protect (the context's transmit PN written into the SecTAG, ICV
  appended) and validate (ICV checked and stripped, replay window) in the three modes integrity
  only, confidentiality and confidentiality with an offset of 0 to 127 bytes; IV = SCI || PN; PN
  exhaustion with a threshold interrupt; start and end errors on the last beat; inline items enter
  the crypto core ahead of the look-aside items. Every frame of the scapy and cryptography vector
  file round-trips bit-exactly in both directions at both shipped configurations, and forged and
  replayed frames are flagged (`make test`: `top_inline_vectors`, `top_inline_vectors_bc`).

Built but not tested at the top level, or not built (see `doc/known-issues.rst`): the usage
policy of look-aside jobs is built but no top-level test runs a job that a policy forbids; ECC of
the context store is not built (CTX_ERR is never raised). Interrupt coalescing is built
(`doc/regs.rst`).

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
| AES-256-GCM, 4 KiB jobs, 32 B AAD, 50-cycle memory | >= 0.92 output beats/cycle | 0.938 | `make perf` |
| 64 B jobs, 16 B AAD, key change on every job, 8 queues | <= 10 cycles/job | 9.121 | `make perf` |
| WRR shares under saturation, weights 5 to 15 | within 5 % of the weight ratio | equal to the ratio on all eight queues (zonal-gateway) and both (body-controller) | `make perf` (INFO), `make test` (`top_wrr`, `top_wrr_bc`) |
| Inline: first ingress beat to first egress beat, AES-256 protect, idle and under look-aside AES-256 saturation | <= 72 cycles | 72 and 72 (met, no cycle to spare); validate 76; body-controller 797 idle and 1,104 loaded (whole-frame release, frames up to 1,514 bytes, INFO) | `make perf` |
| ICV after the last payload beat (egress beat of the last payload byte to that of the last ICV byte) | <= 16 cycles | 1 cycle, idle and loaded; body-controller 2 | `make perf` |
| MACsec vectors (scapy and cryptography), both directions | all match | 326 passed, 0 failed at zonal-gateway and at body-controller | `make test` (`top_inline_vectors`, `top_inline_vectors_bc`) |
| Random inline frames (every mode and direction, 1 to 1,600 and 9,216 bytes, errors, forgeries, replays) with look-aside jobs, key changes, a reset under traffic and egress stalls, against the inline model | all match | zonal-gateway 994 frames checked (17 dropped by the reset), body-controller 992, 0 mismatches; inline frame cover cross 93.7 % and 100 % | `make test` (`top_inline_random`, `top_inline_random_bc`) |
| Read DMA, 16 outstanding 16-beat bursts, 50-, 100- and 200-cycle latency | 1 beat/cycle | 1.000, 1.000, 1.000 words/cycle | `make test` (`dv/unit/rdma`) |
| Write DMA, long job | 1 beat/cycle | 0.992 beats/cycle | `make test` (`dv/unit/wdma`) |
| AES pipeline on ASAP7, slow corner, 2.0 ns, before placement | positive slack | +748.3 ps with port delays (register to register +1,252.3 ps); 215,110 cells; 26,897.1 um^2 | `make synth UNIT=aes` |
| AES pipeline, body-controller (iterative) | positive slack | +673.8 ps (register to register +1,094.6 ps); 16,181 cells; 1,999.6 um^2 | `make synth UNIT=aes CONFIG=bc` |
| GHASH (q = 4, L = 4) on ASAP7, slow corner, 2.0 ns, before placement | positive slack | +612.8 ps with port delays (register to register +1,388.3 ps); 43,310 cells; 5,451.5 um^2 | `make synth UNIT=ghash` |
| GHASH, body-controller (q = 2, L = 2) | positive slack | +612.9 ps (register to register +1,154.2 ps); 33,062 cells; 4,089.3 um^2 | `make synth UNIT=ghash CONFIG=bc` |
| Crypto core, body-controller | positive slack | +477.7 ps (register to register +710.8 ps); 96,966 cells; 12,052.7 um^2 | `make synth UNIT=core CONFIG=bc` |
| Tag unit, mid-range configuration | positive slack | +566.3 ps (register to register +1,556.4 ps); 1,810 cells; 238.9 um^2 | `syn/run_synth tag mid` |
| Random look-aside jobs against the reference model | all match | not rerun on this RTL (10,000 of 10,000 matched on the previous RTL) | `make regress` |
| Independent vectors (cryptography's AESGCM, libcrypto for short IVs) | all match | 124 passed, 0 failed | `make vectors` |
| Proofs of FIFO, spill register, arbiters, handshake CDC | proved | 12 proved, 0 failed | `make formal` |
| Deliberate test bugs on copies | caught | not rerun on this RTL (6 killed, 0 survived on the previous RTL) | `make mutants` |
| RTL line and branch coverage, top-level tests, both configurations merged | 90 % and every cover point | line 96.5 %, branch 96.8 %, 339 of 375 cover-point bins: goal MISSED in that run, taken while `top_inline_random` still failed (it passes now; not rerun) | `make coverage` |

Not run yet: the 30-fault mutant run, layout (`make pnr`), synthesis of the whole top level on
the current RTL, and `make synth UNIT=core` at zonal-gateway since its FIFOs moved to RAM storage
(it stopped at the flow's memory limit before); see `doc/synthesis.rst` and
`doc/known-issues.rst`.

## Running

On a fresh machine of this kind (Verilator, slang, Yosys, Verible and the OpenROAD flow on
PATH; Python 3 for the vector generator):

    make sim      # main job: default top-level simulation at zonal-gateway (prints what it checked)
    bash .ci/run  # the tests: installs the Python packages into build/venv, then make check

`make check` runs `lint`, `elab`, `formal` and `test`; `make perf`, `make vectors VECTORS=FILE`,
`make regress` and `make synth UNIT=aes|ghash` are described in the Makefile header.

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
