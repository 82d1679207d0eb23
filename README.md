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
make -j"$(nproc)" -O lint elab test coverage formal mutants-check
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
unit. `make pnr` places and routes the block unit by unit, at both ASAP7
corners, with the transaction queue, the scheduler and the AXI port at reduced
sizes (see the layout section of `doc/synthesis.rst`). `make equiv` and
`make equiv-routed` prove the synthesized and routed unit netlists equal to the
RTL, `make gates` replays the port trace of the basic test on the full
synthesized netlist, and `make gates-xreset` starts that netlist from unknown
values (see the gate-level section). `make coverage` measures line and branch
coverage. The tools behind these targets, and their
versions, are listed in `tools/README.rst`. Verification is described in
`doc/verification.rst`.

## Measured results

Measured on the simulator with the testbench's DDR5 device model, DDR5-4800
timing at the reset values, two ranks, refresh on. Each performance target also
reads its figures from the block's own counters and fails when they disagree
with the testbench.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports fetching 2D blocks from tiled frames, refresh and limiter on, 20,000 cycles | at least 85 % | 95.0 % (same-bank refresh: 97.0 %) | `make perf-tile` |
| Data-bus utilization, random 64-byte reads and writes 2:1, 20,000 cycles | at least 65 % | 76.6 %, 18.8 turnarounds per 1,000 cycles (same-bank refresh: 79.5 %) | `make perf-random` |
| Idle read latency added, AR to first R beat, closed bank / open-row hit | at most 20 cycles | 18 / 19 cycles (linear and tiled alike); waking a rank adds 8 cycles from power-down and 186 from self-refresh | `make perf-latency` |
| Traffic resumes after ALERT, ALERT to the first replayed command | within 64 cycles | 3 cycles at DDR5-4800 for L of 1, 16 and 64 tCK; 29 cycles with CL 123 and CWL 16 | `make perf-alert` |
| Clock at the ASAP7 slow corner, synthesis estimate of the full design | 600 MHz (1,666 ps) | met with 44 ps to spare (1,622 ps, 617 MHz), 884,233 cells | `make synth` |
| Place and route, unit by unit, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | 15 of 17 units pass; the scheduler misses setup at the slow corner by 1.4 ps and the AXI port misses hold at the fast corner by 14.3 ps | `make pnr` |
| Equivalence of unit netlists to the RTL | proved | 25 of 25 synthesized units and glue; 16 of 17 routed units (the mapper's routed netlist not run) | `make equiv`, `make equiv-routed` |
| Full synthesized netlist | passes one top-level test and leaves reset with every control output known | port trace of `test_top_basic` replayed with 0 mismatches in 11,043 edges; every control output known after reset from X | `make gates`, `make gates-xreset` |

## Known issues

Each line is a missed target, a failing test, an open review finding or a check
not run, with its reason.

- Place and route (`make pnr`, first run on this tree): the scheduler misses
  setup at the slow corner by 1.4 ps (from the queue input `merge_free`, given
  550 ps of input delay, into `col_banks_q`) and the AXI port misses hold at the
  fast corner by 14.3 ps (from `rdret1.data` into the reorder buffer's skid
  register, where hold repair stopped because the port has 0.4 ps of setup
  slack). Both met on the tree before the review fixes (16 ps of setup and 8 ps
  of hold). Every unit port is budgeted like a port of the block (550 ps
  maximum, 30 ps minimum delay), which adds most of the hold buffers.
- The transaction queue (16 of 64 entries), the scheduler (a 32-entry queue)
  and the AXI port (4 of 8 write lines) are laid out at reduced sizes only, so
  their full-size timing is the synthesis estimate. The glue of `mdc_top` and
  `mdc_subch` and the reset synchronizer are not laid out on their own, so no
  routed netlist of the whole block exists.
- Gate level: `test_top_basic` itself was not run on the full netlist, because
  the simulator with cocotb passed 8 GB at time 0; `make gates` replays its port
  trace instead. The flat netlist of `make synth` is proved only per unit and
  glue, and the routed netlist of the mapper on this tree was not proved (about
  55 minutes). The start from X covers an idle block only.
- Line and branch coverage (`make coverage`) ran 17 of its 27 runs within its
  time budget, on the tree before the disable, power-freeze and strobe changes:
  at least 99.6 % of lines and 98.8 % of branches, and the cover property
  `c_collision` of the write data buffer was not reached. `test_top_reset`,
  `test_top_ordering`, `test_top_policy`, `test_top_phase`, `test_top_ecc`,
  `test_top_random`, the random-initial-state run and the performance targets
  were not part of it.
- A `RETIRE` write with only unused byte lanes strobed (`PSTRB` 1100) acts with
  the field values the register already holds, so it can retire a device.
- The scrub walk bound of `n * max(INTERVAL, 2) + 64` cycles was measured on
  short walks only.
- The device model's activation-limiter check is a sliding window of eight
  sub-windows, looser than the nine-sub-window rule.
- Untested: an interrupt event in the cycle of the write that clears it, a log
  pop in the cycle of new entries, error counters wrapping, and a software and
  a count retirement in the same cycle.
- Planted-fault rows 44 and 49 name a line by text (`if (!rst_n) begin`) that
  occurs several times, so a shift of their line number makes the row fail as
  gone rather than be applied elsewhere.
- Read bursts of different IDs on one port return in AR order; the
  specification allows them to pass each other, so this costs only latency.
