# Olifants-BPU

Olifants-BPU is the branch prediction and fetch-direction front end of a 4-wide RV64GC
efficiency core, written in SystemVerilog. Each cycle it predicts one fetch block of up to
32 bytes and two branches, keeps up to 32 blocks in flight in a fetch target queue, fetches them
from the instruction cache, predecodes them and hands four instructions per cycle to decode.
Branch outcomes from the back end train the predictors at commit.

```
                      back end: redirect, 2 resolutions, commit 4
                                     |
  reset pc     +---------------------v----------------------+
  ------------>|  ol_ftq   32 blocks, redirect arbitration  |---> fetch request / kill
               |           fetch, prefetch, commit, retire  |---> prefetch
               +--^------------^-------------------|--------+
        alloc S1  |   S3/S4    | overrides         | commit updates
  +---------------+--+---------+--+       +--------v--------+
  | ol_pred  S1 S2 S3 S4           |       | ol_update       |
  |  S1: ol_ubtb (0 bubbles)       |       | 16-entry queue  |
  |  S2: ol_btb, ol_tage (bimodal) |<------| read-modify-    |
  |  S3: main prediction, override |       | write training  |
  |  ol_ras, ol_hist checkpoints   |       +--------^--------+
  +--------------------------------+                | decode fixes
  fetch response --> ol_predec (boundaries, straddling, decode redirects)
                         |
                     ol_lpbuf (24-instruction buffer) --> decode, 4 per cycle
  ol_ctl: CSR registers, enables, flush and reset sweeps, contexts, counters, clock enables
```

## Features

This list names only what runs in the top-level tests today. What is specified but not built
yet is in the known issues below.

## Using it

| Command | What it does |
| --- | --- |
| `make lint test elab` | The checks that CI runs: Verilator `-Wall` and slang, unit and top-level tests, Yosys elaboration |
| `make programs` | Builds the test programs and records their committed paths with QEMU |
| `make perf` | Measures instructions per cycle and prediction accuracy |
| `make mutants` | Runs each planted test bug of the mutant table against its test |

The test command is `make lint test elab`. Tools: Verilator 5.052, slang, Yosys with
`read_slang`, `gcc-riscv64-unknown-elf` and `qemu-user` from Debian (`.ci/run` installs the
Debian packages).

The committed path of each test program is recorded with QEMU's riscv64 user-mode emulator
(`qemu-riscv64 -one-insn-per-tb -d exec,nochain`), which stands in for Spike because Spike is not
served by the package registries that the project installs from.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, transfer rules, back-end rules, registers, reset |
| `doc/microarchitecture.rst` | Algorithms and timing that decide every prediction |
| `doc/verification.rst` | Harness, reference model, tests and cover points |
| `doc/design_review.rst` | Review findings, fixes and covering tests |
| `include/ol_bpu_regs.h` | Register offsets and fields for software |

## Measured results

## Known issues
