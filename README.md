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
                  │ mdc_admit ◄─ mdc_scrub                               │
                  │    │                                                 │
                  │    ▼                                                 │
                  │ mdc_txq (64 entries, hazards, chains, retry)         │
                  │    │            ▲                                    │
                  │ mdc_sched ◄── mdc_timing, mdc_refresh, mdc_power     │
                  │    │ (issue)                                         │
                  └────┼─────────────────────────────────────────────────┘
                       ▼
                  mdc_replay (window of both sub-channels, ALERT) ◄── dfi_alert_n
                       │
                  ┌────┼──────────── mdc_subch (A and B) ────────────────┐
                  │    ▼                                                 │
                  │  mdc_wdb ─► mdc_ecc_enc ─► mdc_dfi_subch ─► DFI A/B  │
                  │  rdret ◄─── mdc_ecc_dec ◄──────┘ (erasure)           │
                  └──────────────────────┬───────────────────────────────┘
                                         ▼
                  mdc_err_mgr (re-read, write-back, retirement, log)
  APB4 ──► mdc_regs ─► windows: replay, errors, mdc_init_seq, mdc_perf ──► irq
```

## Features

- Four AXI4 ports with INCR bursts of any length, size and alignment, per-ID
  read order, B after admission, SLVERR for FIXED and WRAP, DECERR beyond the
  configured capacity, urgency inputs and bandwidth weights.
- Eight programmable address regions, linear or tiled, with an XOR fold into the
  sub-channel, bank-group and bank bits.
- Per sub-channel: a 64-entry queue with same-line hazard ordering, a two-stage
  pipelined scheduler with row-hit-first selection, age cap, read and write
  batching and auto-precharge, and a timing engine with every DDR5 rule as a
  run-time register.
- All-bank or same-bank refresh with pull-in and postponement, the debt kept per
  rank and bank index.
- Row-hammer management: a rolling activation counter per bank with refresh
  management (RFMAB or RFMSB) at one threshold and blocked activates at a
  second, and a sliding-window activation limiter per bank group.
- Chipkill ECC: single-device correction per codeword, device localization,
  re-read of uncorrectable lines, write-back of corrected lines, poison with
  SLVERR on the affected line only, device retirement by count or by software
  with erasure decoding, a patrol scrubber per sub-channel, a 16-entry error
  log, error counters and interrupts.
- ALERT replay of the unacknowledged command window of both sub-channels, with
  a failed-replay mode that completes every request with SLVERR.
- Power-down and self-refresh on per-rank idle timers, a 64-entry
  register-loaded initialization sequencer, run-time mode-register writes and
  performance counters per sub-channel and per port.
- APB4 register block with a generated C header (`sw/mdc_regs.h`).

The interface is specified in `doc/interface.rst`, the registers in
`doc/registers.rst`, the design review in `doc/design_review.rst`, synthesis
and area in `doc/synthesis.rst`, and verification in `doc/verification.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make -j"$(nproc)" -O lint elab test formal mutants-check
```

`make lint` runs Verilator with `-Wall` and slang on the shipped file list,
with the waivers of `rtl/mdc_lint.vlt`. `make elab` checks the whole design for
latches, combinational loops and undriven or multiply driven nets. `make test`
runs the reference-model self-tests, the unit testbenches, the top-level cocotb
tests with every checker bound in, a run from a random initial state, and the
four performance targets (`make perf-tile`, `make perf-random`,
`make perf-latency`, `make perf-alert`). A test listed in
`dv/known_failures.txt` is reported and does not fail the run. `make formal`
runs the SymbiYosys proofs and `make mutants-check` every planted-fault row,
each against the test cases named in its row. Outside CI, `make model` runs the
protocol models, `make synth` the full-size synthesis and `make synth-units` the area per
unit. The tools behind these targets, and their
versions, are listed in `tools/README.rst`. Verification is described in
`doc/verification.rst`.

## Measured results

Measured on the simulator with the testbench's DDR5 device model, DDR5-4800
timing at the reset values, two ranks, refresh on. Each performance target also
reads its figures from the block's own counters and fails when they disagree
with the testbench.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports fetching 2D blocks from tiled frames, refresh and limiter on, 20,000 cycles | at least 85 % | 95.0 % (same-bank refresh: 97.1 %) | `make perf-tile` |
| Data-bus utilization, random 64-byte reads and writes 2:1, 20,000 cycles | at least 65 % | 76.6 %, 18.8 turnarounds per 1,000 cycles (same-bank refresh: 79.5 %) | `make perf-random` |
| Idle read latency added, AR to first R beat, closed bank / open-row hit | at most 20 cycles | 18 / 19 cycles (linear and tiled alike); waking a rank adds 8 cycles from power-down and 186 from self-refresh | `make perf-latency` |
| Traffic resumes after ALERT, ALERT to the first replayed command | within 64 cycles | 3 cycles at DDR5-4800 for L of 1, 16 and 64 tCK; 29 cycles with CL 123 and CWL 16 | `make perf-alert` |
| Clock at the ASAP7 slow corner, synthesis estimate | 600 MHz (1,666 ps) | met with 3 ps to spare (1,663 ps, 601 MHz), 881,846 cells | `make synth` |

## Known issues

Each line is a missed target, a failing test, an open review finding or a check
not run, with its reason.

- Open findings of the design review of the replay, error-handling, same-bank
  refresh and power specification (`doc/design_review.rst`, NR rows). NR-3 is
  the serious one: refresh stops while `CTRL.ENABLE` is 0, which every change
  of a static register needs, so a disable longer than the remaining
  postponement can lose DRAM data. NR-5 (an initialization-list RESET meeting a
  replayed MRW, and whether WAIT freezes during a replay) and NR-15 (the
  distance from REFSB or RFMSB to PDE, SRE or MRW) can give protocol errors.
  NR-7 to NR-13 and NR-16 to NR-18 are gaps in the specification.
- NR-2, NR-4 and NR-14 were fixed in the RTL after the review, and no directed
  test exercises them yet.
- ALERT on PDE, PDX, SRE, SRX and MRW commands is not tested, nor are a mode
  switch between all-bank and same-bank refresh with debt, power-down in
  same-bank mode, `PERF_CTRL.FREEZE` and the LIMIT, REPLAY and WR_LINES
  counters.
- A write to `LOG_STATUS` with partial byte strobes can clear
  `LOG_STATUS.OVERFLOW`, because the register windows of the units receive the
  merged write word without the strobes.
- Planted faults: CI runs the rows of the units with testbenches of their own
  (ECC, mapper, timing engine, refresh manager, replay). The rows checked by
  the top-level tests run outside CI, with
  `make mutants-check MUTANT_TESTS=top,policy,errors,scrub,power,regs`, because
  they take too long for the CI budget and some survive: rows 19 and 35 (see
  `doc/verification.rst`).
- Line and branch coverage (`make coverage`) was not run on this tree. Its last
  run, before the replay, error, power and counter units, measured 99.8 % of
  lines and 99.2 % of branches, and its one cover property was not reached.
- The clock is met by the synthesis estimate only, by 3 ps. Place and route,
  the gate-level test and the equivalence check of the routed netlist are not
  run.
- Read bursts of different IDs on one port return in AR order; the
  specification allows them to pass each other, so this costs only latency.
