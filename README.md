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
`dv/known_failures.txt` is reported and does not fail the run.

`make coverage` runs every simulation of `make test` again on Verilator, each
against one coverage build of its bench, as jobs in the same pool. It fails on
a failed run, below 90 % of the lines or branches of `rtl/mdc.f`, or on a cover
property of the bound checkers that no run hits. Its report is
`build/coverage/summary.txt`, and its exclusions, each with a reason, are in
`dv/coverage_exclusions.txt`. `make formal` runs the SymbiYosys proofs and then
one top-level test with the same properties bound in, and `make mutants-check`
runs every planted-fault row against the test cases named in its row.

Outside CI, `make model` runs the protocol models, `make synth` the full-size
synthesis and `make synth-units` the area per unit. `make pnr` places and
routes every unit at its shipped size at both ASAP7 corners, and the
sub-channel whole, from one config and one SDC (see the layout section of
`doc/synthesis.rst`). `make equiv` and `make equiv-routed` prove the
synthesized and routed netlists equal to the RTL, `make gates` replays the
port trace of the basic test on the full synthesized netlist, and
`make gates-xreset` starts that netlist from unknown values (see the
gate-level section). `make mutant-equiv-57` proves the one planted fault that
no test can see equivalent under the write data buffer's usage rule. The
tools behind these targets, and their versions, are listed in
`tools/README.rst`. Verification is described in `doc/verification.rst`.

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
| Clock at the ASAP7 slow corner, synthesis estimate of the full design | 600 MHz (1,666 ps) | met with 29 ps to spare (1,637 ps, 611 MHz), 824,621 cells | `make synth` |
| Place and route at full size, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | every layout run is routed with no router violation and no unrouted net; timing met by 4 of 8 layouts (the mapper, and with the reset still at the block's budget the timing engine, refresh and admission), missed by the queue, the sub-channel, the write data buffer and the AXI port; 9 units not laid out on the final constraints; the whole block stopped at clock tree synthesis | `make pnr`, `make pnr-top` |
| Equivalence of netlists to the RTL | proved | synthesized units and glue: 25 of 25 on the tree before the queue, register and buffer changes, not rerun; routed: the mapper's proof ran out of its 3,600 s budget with 37 points undecided, the others not run | `make equiv`, `make equiv-routed` |
| Full synthesized netlist | passes one top-level test and leaves reset with every control output known | on the tree before this release's RTL changes: port trace of `test_top_basic` replayed with 0 mismatches in 11,043 edges, and every control output known after reset from X; not rerun | `make gates`, `make gates-xreset` |
| Line and branch coverage of `rtl/mdc.f`, with every cover point of the bound checkers hit | at least 90 % each, every cover point hit | 99.8 % of lines (4,266 of 4,273) and 99.4 % of branches (1,135 of 1,142), no exclusions, 59 of 59 cover points hit, in 64 runs | `make coverage` |
| CI, the test command above from a clean clone with an empty HOME, on 8 cores | about 30 minutes | 2,112 s (35 min 12 s), status 0; 49 of 52 planted-fault rows caught, rows 18 and 25 waived and row 57 proved equivalent | `.ci/run` |

## Known issues

Each line is a missed target, a failing test, an open finding or a check not
run, with its reason.

- CI takes 35 minutes on 8 cores (`.ci/run`, 2,112 s), above its aim of about
  half an hour. The coverage runs repeat every simulation of `make test`, and
  the scrub walk, the tiled and random targets and the top-level coverage
  build are the long poles.
- Layout (`make pnr`, on the final constraints unless noted). The queue misses
  setup at the slow corner by 244 ps, because its new output `merge_free_next`
  matches no port class of `pnr/mdc_unit.sdc` and keeps the 550 ps default.
  The sub-channel (314,216 cells, three macros) misses setup by 111 ps, from
  the block input `dfi_rddata_valid` into the read capture. The write data
  buffer (by 1.2 ps) and the AXI port (setup and hold at both corners) were
  run with the reset still at the block's budget, and the port's worst path
  carries the block input `urgent` straight through the port into the
  admission pick, which no budget split can meet. Registering `urgent` in the
  port is the fix. The AXI port has had two attempts, every other layout one.
  The layouts of the port and the admission arbiter precede the change to the
  admission ages, and those of the queue and sub-channel the held power command.
- Not laid out on the final constraints: the scheduler alone, the registers,
  the error manager, the counters, the replay unit, the initialization
  sequencer, the power unit, the scrubber and the counter probes. The DFI data
  path met every check only with the first budgets, on an earlier tree.
- The whole block as one layout (`make pnr-top`) was attempted once, on the
  tree before this release's RTL changes, under a 12 GB cap. It was stopped
  during clock tree synthesis after 81 minutes at 8.0 GB, with -714 ps of
  setup slack before repair (from `urgent` into the performance counters).
- Equivalence: no routed netlist of the final tree is proved. The mapper's
  routed proof ran out of its budget with 37 points undecided, and the
  sub-channel and the other routed units were not run. `make equiv`,
  `make gates` and `make gates-xreset` were not rerun on the final tree, and
  `test_top_basic` itself was never run on the netlist, because the simulator
  with cocotb passed 8 GB at time 0.
- Progress: the specification gives no bound for the oldest queue entry past
  the age cap. The proof of `make formal` bounds it at one round (N = 1) for a
  two-entry queue only. With four entries a counterexample opens the oldest
  starved write's row, precharges it for a newer write batch, and leaves the
  write waiting 19 cycles past the proposed bound. No hang was seen.
- The proofs of the reorder buffer (16 cycles), the port write path
  (12 cycles), the four-entry queue (15 cycles), the limiter rate (19 cycles)
  and progress (30 cycles) are bounded. The queue proofs assume that the
  scheduler obeys the queue's hazard flags, which only the simulator checks.
- An open-row hit costs one cycle more than a closed bank (19 against 18
  cycles), because a new entry's hazard link clears in the second admission
  stage. Clearing it at admission would remove the cycle but adds a 64-input
  OR after the admission compare.
- The write data buffer can hold a parked admission for as long as egress reads
  and write-backs alternate every other cycle. Nothing is lost, and the shared
  data bus prevents that pattern in the block, but no test or proof bounds it.
  The register-file macro leaves a read and a write of one address in one cycle
  undefined, and no assertion checks that its users never do it.
- Untested: error counters wrapping at 2^32. The log-pop test cannot tell the
  order within one cycle of a pop and a new entry, because the specification
  gives no latency from a line's data to its log entry.
- The scrub walk bound of `n * max(INTERVAL, 2) + 64` cycles was measured on
  8,192 lines per sub-channel (row 0 of both ranks), not on a full rank.
- The queue has no write-to-read forwarding, so the cover point for it is a read
  held behind an older write to its line (`c_read_behind_write`).
- Read bursts of different IDs on one port return in AR order; the
  specification allows them to pass each other, so this costs only latency.
