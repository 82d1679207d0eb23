# Mordent-DMC

Mordent-DMC is a DDR5-4800 RDIMM memory controller for one channel with a
two-rank x4 RDIMM. Four 256-bit AXI4 ports feed two 40-bit sub-channels, each
protected by x4 chipkill ECC (eight Reed-Solomon (10,8) codewords per burst).
The block runs at 600 MHz, the DFI clock at a 1:4 ratio to the 2,400 MHz DRAM
clock, and ends at a DFI-style per-phase command and data interface.

Release 1.0. The `ID` and `VERSION` registers at the top of the
register space read the block identifier (0x4D444D43, "MDMC") and the version
1.0. The release holds every feature below but the per-port firewalls, which
are built and tested on this tree but have not finished their sign-off, so the
version stays at 1.0. The release has not passed its sign-off either: the
layouts that still miss are in the known issues. The measured results and the
known issues, none of which is a data corruption, a hang or a missing feature
of the release, follow further down.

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
- APB4 register block with a generated C header (`sw/mdc_regs.h`), and a block
  identifier and version (1.0) in the last two words of its address space.
- Per-port address-range firewalls (new on this tree): eight windows of 4 KB
  pages per port, each with secure and non-secure read and write access chosen
  by AxPROT[1], per-port default access from the `fw_default` input at reset,
  shadow registers applied to all ports by one commit, a settled status per
  port, window and global locks, a refusal record, saturating refusal counts
  and a secure interrupt output (`fw_irq`). Refused bursts get DECERR without a
  memory access. Writes to the registers that change the mapping, the timing,
  the enable, the DRAM's modes and initialization, retirement, replay and the
  firewall are secure-only (PPROT[1]).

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
gate-level section). `make mutant-equiv-57`, `make mutant-equiv-92` and
`make mutant-equiv-103` prove the planted faults that no test can see
equivalent under the usage rules of the write data buffer and the scheduler,
and
`make formal-history` compares the scheduler and the port's reorder buffer
with their RTL before the starvation head and the spare R beat. The
tools behind these targets, and their versions, are listed in
`tools/README.rst`. Verification is described in `doc/verification.rst`.

## Measured results

Measured on the release tree, on the simulator with the testbench's DDR5
device model, DDR5-4800 timing at the reset values, two ranks, refresh on,
unless a row names another tree. The tree at commit bf204b8 differs from the
release in its RTL only by the scheduler's split into more modules, which
synthesis flattens to the same netlist and which is proved equal (see the
Equivalence section of `doc/synthesis.rst`). Each performance target also
reads its figures from the block's own counters and fails when they disagree
with the testbench.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports fetching 2D blocks from tiled frames, refresh and limiter on, 20,000 cycles | at least 85 % | 94.7 % (same-bank refresh: 97.1 %) | `make perf-tile` |
| Data-bus utilization, random 64-byte reads and writes 2:1, 20,000 cycles | at least 65 % | 77.3 %, 18.2 turnarounds per 1,000 cycles (same-bank refresh: 78.9 %) | `make perf-random` |
| Idle read latency added, AR to first R beat, closed bank / open-row hit | at most 20 cycles | 18 / 18 cycles (linear and tiled alike); waking a rank adds 8 cycles from power-down and 186 from self-refresh | `make perf-latency` |
| Traffic resumes after ALERT, falling edge of ALERT to the first replayed command | within 64 cycles | 4 cycles at DDR5-4800 for L of 1, 16 and 64 tCK; 30 cycles with CL 123 and CWL 16 | `make perf-alert` |
| Clock at the ASAP7 slow corner, synthesis estimate of the full design | 600 MHz (1,666 ps) | missed by 141 ps (1,807 ps), 897,448 cells, in the second attempt on these paths; an earlier tree, before the queue's free lookups and the scheduler's location decode, met it with 39 ps to spare | `make synth` |
| Place and route at full size, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | status 2 (missed): 18 layouts (17 units and the sub-channel) on the tree at commit bf204b8, routed with no router violation and no unrouted net; 15 units meet setup and hold at both corners; the queue misses by 0.01 ps of setup and 1.0 ps of hold on a feed-through without a cell, the scheduler misses setup at the slow corner by 172.6 ps and the sub-channel by 107.8 ps, both in the scheduler's row pick; the whole block stopped in global routing in its second attempt, on an earlier tree | `make pnr`, `make pnr-top` |
| Equivalence of netlists to the RTL | proved | on the tree at commit bf204b8, all 25 rows of `make equiv` proved, the mapper's in 5,855 s; routed: 16 of the 17 unit layouts proved, while the queue's proof spent its budget of 7,200 s with 3 points undecided and the sub-channel's ended without a verdict after 6,730 s; the release's split scheduler proved equal to that tree's | `make equiv`, `make equiv-routed` |
| Full synthesized netlist | passes one top-level test and leaves reset with every control output known | on the tree at commit bf204b8 (the same 897,448 cells as the release): port trace of `test_top_basic` replayed with 0 mismatches in 10,941 edges, and every control output known in the last 4 cycles of reset and the 64 after it, from X | `make gates`, `make gates-xreset` |
| Protocol models of the ALERT replay and the queue entry life cycle | no error, no deadlock | replay: 185,327 states in 21 s; queue: 127,722 states in 45 s; no error found | `make model` |
| Line and branch coverage of `rtl/mdc.f`, with every cover point of the bound checkers hit | at least 90 % each, every cover point hit | 99.6 % of lines (4,582 of 4,600) and 99.4 % of branches (1,179 of 1,186), 59 of 59 cover points, in the CI run below | `make coverage` |
| Planted faults, each applied to a copy of the tree and run against the cases named in its row | every row killed or proved equivalent, at most two waived | 80 rows: 77 killed, row 57 proved equivalent, rows 18 and 25 surviving under their waivers, 764 s of simulation, in the CI run below | `make mutants-check` |
| Formal proofs at small sizes, and the same properties in the simulator | every proof passes, each bounded proof with its depth | 24 tasks of 8 jobs pass (their depths are in `dv/formal/README.rst`), and `test_top_basic` passes with the properties bound in, in the CI run below | `make formal` |
| CI, the test command above from a clean clone with an empty HOME, on 8 cores | about 30 minutes | 1,764 s, status 0, on a machine shared with three equivalence proofs; every test, proof, coverage run and planted-fault row passed | `.ci/run` |

## Known issues

Each line is a missed target, a failing test, an open finding or a check not
run, with its reason.

- Synthesis (`make synth`) of the release tree misses the 1,666 ps clock by
  141 ps (1,807 ps, 897,448 cells). This was the second attempt on the
  changes since the tree with the scheduler's starvation rules, whose run
  missed by 314 ps. Timed with ideal clocks, its
  worst endpoints are the scheduler's row command masks from the queue's
  stored location (-373 ps), the queue's free index (`alloc_idx_q`) from a
  port's staging pick (-355 ps) and the refresh manager's activate blocks from
  the hammer limit register (-326 ps). The tree with the port changes and the
  mapper's split region compare, before the queue's free lookups and the
  scheduler's location decode, met with 39 ps to spare. A fix would likely need a
  pipeline stage in the scheduler's row pick or in the queue's free-entry
  allocation, which moves commands by a cycle. It was not made.
- Layout (`make pnr`). The scheduler misses setup at the slow corner by
  172.6 ps and the sub-channel by 107.8 ps, both in the scheduler's row pick
  (from the queue's stored location or its entry state, through about
  30 cells, into the row command masks and the class register). A likely fix
  is another stage in the row pick, which moves commands by a cycle. The queue
  misses by 0.01 ps of setup and 1.0 ps of hold on the write buffer's ready,
  which it passes to admission by a wire alone. Its budgets (400 ps in and
  1,200 ps out) leave 26 ps of the cycle, and the 400 ps class is not true,
  because the write buffer alone drives that ready at 555 ps. The whole path
  is timed only in the sub-channel layout, and registering the ready is the
  likely fix. Each of these layouts has had two attempts or more, and the paths are
  given in the layout section of `doc/synthesis.rst`. These figures are from
  one run of `make pnr` on the tree at commit bf204b8, before the scheduler
  was split into more modules, which ended with status 2 for these misses.
- The whole block as one layout (`make pnr-top`) was attempted a second time,
  on the tree with the block-input registers but before the read-latency,
  scheduler and register changes, on 8 cores under an 18 GB cap. It reached
  global routing after 3 hours 7 minutes (peak 11.2 GB, in clock tree
  synthesis) and was stopped there to free the machine. After clock tree
  synthesis and hold repair (86,408 hold buffers, not every hold check
  repaired) the setup slack at the slow corner was -333 ps (the scheduler's
  pick stage and the reset into `dfi_init_start`), global routing left an
  overflow of 920 tracks, and repair after it started at -154 ps. It has had
  two attempts, so the unit and sub-channel layouts are the sign-off.
- Equivalence of the routed layouts (`make equiv-routed`, on the tree at
  commit bf204b8): the queue's proof spent its budget of 7,200 s with 3
  compare points undecided on a machine shared with other proofs (an earlier
  layout of the queue was proved in 2,641 s), and the sub-channel's proof
  ended without a verdict after 6,730 s, because no relation between its
  registers was found without a named reset. The target does not name the
  reset, and neither proof was run again. The sub-channel has had three
  attempts, none with a verdict. The 16 other layouts are proved.
  `test_top_basic` itself was never run on the netlist, because the simulator
  with cocotb passed 8 GB at time 0, so `make gates` replays its port trace.
- Starvation bounds: the issue bound of a starved entry allows one limiter
  window of 9 sub-windows for the first activate and for each of four refresh
  events, an allowance that only the top-level runs show to hold. The
  rules act from the fourth cycle after an entry becomes starved, and a stream
  of same-line writes can take over the head and stretch write batches up to
  `CYCLES_MAX`. The command-gap check pauses while a forced refresh, an
  activate block or a power hold is active, so it cannot see a stall inside
  those periods. The starvation check of the top-level tests treats an entry
  as starved only 16 cycles after the age cap from its AXI handshake, because
  a read's admission is not seen at the ports. It judges every PRE, PRESB,
  PREAB, auto-precharge and ACT of the banks it follows. The rule that stops
  column commands to another row is checked only in the two directed cases of
  `test_top_starved` that starve a miss in each of two banks.
- Starved-request finding: the scheduler marks an entry starved by a younger
  request to its line only in the third cycle after that request's queue
  write, so the row rule acts later than the fourth cycle that Starved
  requests allows. In `test_top_policy.reads_progress_beside_write_streams` a
  PRE closes a row holding such a write's hit in the fifth cycle after the
  younger write's queue write. A checker that asserted the row and bank rules
  from each entry's admission found this on both simulators (commit 660c761,
  removed by commit 33fd93f). It also fired in `test_top_scrub`,
  `test_top_scrub_rate`, `test_top_cover_admit` and `test_top_disable`. In the
  scrub cases read, the checker took scrub lines, which all carry line
  address 0, for requests to one line, a fault of the checker that comparing
  the DRAM location would fix. In `test_top_disable.disable_under_load` a PRE
  closes the row of a write that had waited about 6,900 cycles, for a read
  that the scheduler flags as starved although the checker counts only 214
  cycles since its admission, below the age cap of 512. That case was not
  analysed further, so no simulation checks these rules exactly.
- The proofs of the reorder buffer (16 cycles), the port write path
  (12 cycles), the four-entry queue (15 cycles), the limiter rate (19 cycles)
  and starvation progress (28 cycles, and 34 cycles for the command gap with a
  long batch limit) are bounded. The progress proof runs at every timing value
  1 and an age cap of 3, so its depth leaves only a few cycles past the bound.
  A read-modify-write read's wait for a merge line is outside the bound. The
  queue proofs assume that the scheduler obeys the queue's hazard flags, which
  only the simulator checks, and they keep 16 bank groups, so the hazard-free
  admission into an empty bank group is checked only in the simulator.
- A line admitted into a bank group that already holds an entry waits one
  cycle more before the scheduler can pick it, because its hazard link clears
  in the second admission stage. Only a line alone in its bank group, as every
  idle read is, is hazard-free at admission.
- The write data buffer holds write admission off while a write-back is
  announced, arriving or waiting. If every read returns correctable (a failing
  device not yet retired), write-backs can come every other cycle and hold
  write admission off for as long as that read stream lasts. Reads are still
  admitted.
- The strobe checker (`rtl/sva/mdc_trigger_sva.sv`) sees `PERF_CTRL` and
  `LOG_STATUS` only at the unit window, because neither shows its effect at a
  port. It stops checking run-time mode-register writes once a command list
  runs until the next write that starts one, no longer requires a retirement
  to follow a write once `ERR_CTRL.AUTO_RETIRE` has been set, and allows
  384 cycles for a region setting to take effect.
- Untested: error counters wrapping at 2^32. The log-pop test cannot tell the
  order within one cycle of a pop and a new entry, because the specification
  gives no latency from a line's data to its log entry.
- The scrub walk bound of `n * max(INTERVAL, 2) + 64` cycles was measured on
  8,192 lines per sub-channel (row 0 of both ranks), not on a full rank.
- The queue has no write-to-read forwarding, so the cover point for it is a read
  held behind an older write to its line (`c_read_behind_write`).
- Read bursts of different IDs on one port return in AR order; the
  specification allows them to pass each other, so this costs only latency.
- The scheduler's change to take the head's bank masks before its late merge
  check has no proof of its own, because the head came in the same change and
  the history holds no version with the masks taken after that check. Against
  the scheduler before the head (commit c6a5a97), the release is proved equal,
  unbounded, only while no entry is starved, at 4 entries and 8 banks
  (`make formal-history`). With a starved entry the two differ by design,
  because a starved write may open its closed bank during a read batch, where
  the earlier scheduler served a younger read. The change was also compared by the command
  logs of four tests (about 41,600 commands, identical).
- The spare R beat of the AXI port does not give the same R cycles as before.
  Compared with the reorder buffer of commit c6a5a97 (`make formal-history`),
  the release sends the same beats in the same order, bounded at 11 cycles
  from reset, but a beat can leave one cycle earlier after `RREADY` was low,
  and bursts and slots are given up while R is held.
  The whole port was not compared, so a burst or line taken earlier, and the
  beats after it, are not covered.
- Planted-fault row 70 repeats row 54 (the same line and fault), because an
  earlier draw compared stale line numbers. It stays in the table, because
  rows are only added.
