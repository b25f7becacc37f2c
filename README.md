# Jerez-ICE

Jerez-ICE is a multi-context AES-GCM and GMAC engine for AES-128, -192 and -256 keys, delivered as
synthesizable SystemVerilog for SoC integration. Its crypto datapath is 128 bits wide and takes
one block per cycle. It holds up to 256 key contexts loaded only through a dedicated key-load
port, serves up to eight descriptor rings over scatter-gather AXI4 DMA, and reserves an inline
AXI4-Stream port for MACsec-style frame protection (not built yet).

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

Not built yet (see `doc/known-issues.rst`): the inline AXI4-Stream port (its ports are idle),
PN and replay state, interrupt coalescing, usage policy.

## Configurations

| Parameter                   | zonal-gateway | body-controller |
|-----------------------------|---------------|-----------------|
| AXI4 and stream data width  | 128           | 64              |
| AES                         | unrolled, 128/192/256 | iterative, 128/256 |
| GHASH lanes q / multiplier stages L | 4 / 4 | 2 / 2           |
| Contexts                    | 256           | 16              |
| Queues                      | 8             | 2               |
| Outstanding reads           | 16            | 4               |

Each configuration is a package (`rtl/pkg/jice_cfg_zgw_pkg.sv`, `rtl/pkg/jice_cfg_bc_pkg.sv`)
picked by its file list (`rtl/jice_zgw.f`, `rtl/jice_bc.f`).

## Measured results

Zonal-gateway unless noted. Targets are the requirements' figures.

| What | Target | Measured | Make target |
|------|--------|----------|-------------|
| AES-256-GCM, 4 KiB jobs, 32 B AAD, 50-cycle memory | >= 0.92 output beats/cycle | 0.954 | `make perf` |
| 64 B jobs, 16 B AAD, key change on every job, 8 queues | <= 10 cycles/job | 9.81 | `make perf` |
| Inline: first ingress beat to first egress beat, AES-256 | <= 72 cycles | not measurable, inline port not built (MISSED) | `make perf` |
| ICV after the last payload beat | <= 16 cycles | not measurable, inline port not built (MISSED); look-aside tag write at most 10 cycles after the last output beat | `make perf` |
| Read DMA, 50-cycle latency, 16 outstanding bursts | 1 beat/cycle | 1.000 words/cycle | `make test` (`dv/unit/rdma`) |
| Write DMA, long job | 1 beat/cycle | 0.992 beats/cycle | `make test` (`dv/unit/wdma`) |
| AES pipeline on ASAP7, slow corner, 2.0 ns | positive slack | +878 ps (worst stage +1,341 ps); 174,319 cells; 24,462 um^2 | `make synth UNIT=aes` |
| GHASH (q = 4, L = 4) on ASAP7, slow corner, 2.0 ns | positive slack | +522 ps (worst stage +1,417 ps); 38,964 cells; 5,365 um^2 | `make synth UNIT=ghash` |
| Random look-aside jobs against the reference model | all match | 10,000 of 10,000 jobs match (9,073 ST_OK, 927 ST_AUTH_FAIL by forged tags) | `make regress` |
| Independent vectors (cryptography's AESGCM, libcrypto for short IVs) | all match | 124 passed, 0 failed | `make vectors` |
| Proofs of FIFO, spill register, arbiters, handshake CDC | proved | 12 proved, 0 failed | `make formal` |
| Deliberate test bugs on copies | caught | 6 killed, 0 survived | `make mutants` |
| RTL line and branch coverage, top-level tests, both configurations merged | 90 % | line 95.3 %, branch 96.0 %, 206 of 206 cover-point bins | `make coverage` |

Not run yet: the 30-fault mutant run, layout (`make pnr`) and synthesis of the whole top level;
see `doc/known-issues.rst`.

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
`wdma.rst`, `sched.rst`, `regs.rst`, `fmt.rst`, `ctx.rst`), common cells (`common.rst`),
synthesis (`synthesis.rst`), formal proofs (`formal.rst`), vectors (`vectors.rst`), test plan
(`testplan.rst`) and known issues (`known-issues.rst`).
