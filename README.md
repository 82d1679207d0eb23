# Mordent-DMC

Mordent-DMC is a DDR5-4800 RDIMM memory controller for one channel with a
two-rank x4 RDIMM. Four 256-bit AXI4 ports feed two 40-bit sub-channels, each
protected by x4 chipkill ECC (eight Reed-Solomon (10,8) codewords per burst).
The block runs at 600 MHz, the DFI clock at a 1:4 ratio to the 2,400 MHz DRAM
clock, and ends at a DFI-style per-phase command and data interface.

```
  s0..s3 AXI4 ──► mdc_axi_port ──► mdc_addr_map ──► staging ─┐
   (x4)            (split, ROB, B/R order)  (linear/tiled, XOR)   │
                                                              ▼
                  ┌──────────────── mdc_subch (A and B) ─────────────────┐
                  │ mdc_admit ─► mdc_txq (64 entries, hazards, chains)   │
                  │               │            ▲                         │
                  │           mdc_sched ◄── mdc_timing, mdc_refresh      │
                  │               │                                      │
                  │  mdc_wdb ─► mdc_ecc_enc ─► mdc_dfi_subch ─► DFI A/B  │
                  │  rdret ◄─── mdc_ecc_dec ◄──────┘                     │
                  └──────────────────────────────────────────────────────┘
  APB4 ──► mdc_regs (timing in tCK, regions, fold, policy) ──► irq
```

## Features

- Four AXI4 ports with INCR bursts of any length, size and alignment, per-ID
  read order, B after admission, SLVERR for FIXED and WRAP, DECERR beyond the
  configured capacity, urgency inputs and bandwidth weights.
- Eight programmable address regions, linear or tiled, with an XOR fold into the
  sub-channel, bank-group and bank bits.
- Per sub-channel: 64-entry queue with same-line hazard ordering and row
  chains, a two-stage pipelined scheduler with row-hit-first selection, age cap,
  read and write batching and auto-precharge, a timing engine with every DDR5
  rule as a run-time register, and all-bank refresh with pull-in and
  postponement.
- Chipkill ECC: single-device correction per codeword, poison marking.
- APB4 register block with a generated C header (`sw/mdc_regs.h`).

The interface is specified in `doc/interface.rst`, the registers in
`doc/registers.rst`, and the design review in `doc/design_review.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test
```

`make lint` runs Verilator with `-Wall` and slang on the shipped file list.
`make elab` checks the whole design for latches, combinational loops and
undriven or multiply driven nets. `make test` runs the reference-model
self-tests, the unit testbenches and the top-level cocotb tests on the
simulator. `make perf-tile`, `make perf-random` and `make perf-latency` measure
the stated targets, and `make model` runs the protocol models. The tools behind
these targets, and their versions, are listed in `tools/README.rst`.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, tiled 2D reference fetches, refresh on | at least 85 % | not yet measured | `make perf-tile` |
| Data-bus utilization, random 64-byte reads and writes 2:1 | at least 65 % | not yet measured | `make perf-random` |
| Idle read latency added, AR to first R beat | at most 20 cycles | not yet measured | `make perf-latency` |
| Traffic resumes after ALERT | within 64 cycles | not built | |

## Known issues

Each line is a feature not yet built, a missed target or a failing test.

- ALERT replay (`mdc_replay`) is not built; `dfi_alert_n` is ignored.
- The error manager is not built: no re-read of an uncorrectable line, no
  write-back of corrected data, no patrol scrub, device retirement, erasure
  decoding or error log. An uncorrectable line returns SLVERR at its first read.
- Row-hammer management (rolling activation counters, refresh management,
  bank-group activation limiter) and same-bank refresh are not built.
- Power-down, self-refresh and the register-loaded initialization sequencer
  are not built; the DRAM is assumed initialized after DFI init.
- Performance counters are not built.
- Synthesis, place and route, coverage, formal proofs and mutation testing are
  not yet run.
