# Mordent-DMC

Mordent-DMC is a DDR5-4800 RDIMM memory controller for one channel with a
two-rank x4 RDIMM. Four 256-bit AXI4 ports feed two 40-bit sub-channels, each
protected by x4 chipkill ECC (eight Reed-Solomon (10,8) codewords per burst).
The block runs at 600 MHz, the DFI clock at a 1:4 ratio to the 2,400 MHz DRAM
clock, and ends at a DFI-style per-phase command and data interface.

Release 1.1. The `ID` and `VERSION` registers at the top of the
register space read the block identifier (0x4D444D43, "MDMC") and the version
1.1. The release holds every feature below, the per-port firewalls included.
The full synthesis meets the clock, and the eighteen unit layouts meet timing
at both corners, each proved equal to its RTL (`make synth`, then
`make pnr`). One known issue is a stall at
refresh intervals close to the refresh time, below the interval that the
specification asks for its completion and issue bounds. The measured results
and the known issues follow further down.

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
- Per sub-channel: a 64-entry queue with same-line hazard ordering, a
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
  identifier and version (1.1) in the last two words of its address space.
- Per-port address-range firewalls (new in 1.1): eight windows of 4 KB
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
synthesis, which fails when its estimate misses the clock, and
`make synth-units` the area per unit. The design is over 40,000 cells, so it
is laid out unit by unit. `make pnr` places and routes every unit at its
shipped size at both ASAP7 corners, and the sub-channel whole, from one config
and one SDC (see the layout section of `doc/synthesis.rst`). It then proves
every routed netlist equal to its RTL (`make equiv-routed`) and runs
`make gates`, which replays the port trace of the basic test on the netlist of
`make synth`, and `make gates-xreset`, which starts that netlist from unknown
values, so you must run `make synth` first. It fails when any layout, proof or
gate-level check misses. `make equiv` proves each synthesized unit equal to
its RTL (see the gate-level section). `make mutant-equiv-25`,
`make mutant-equiv-57`, `make mutant-equiv-92`, `make mutant-equiv-103` and
`make mutant-equiv-116` prove the planted faults that no test can see
equivalent under the usage rules of the write data buffer and the scheduler,
and `make formal-history` compares the scheduler and the port's reorder
buffer with their RTL before the starvation head and the spare R beat, the
scheduler with its RTL before its registered valids, and the register block
with its RTL before it took the APB write controls in the setup phase. The
tools behind these targets, and their versions, are listed in
`tools/README.rst`. Verification is described in `doc/verification.rst`.

## Measured results

Measured on this tree, on the simulator with the
testbench's DDR5 device model, DDR5-4800 timing at the reset values, two ranks,
refresh on, unless a row says otherwise. Each performance target also reads its
figures from the block's own counters and fails when they disagree with the
testbench.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports fetching 2D blocks from tiled frames, refresh and limiter on, 20,000 cycles | at least 85 % | 95.2 % (same-bank refresh: 96.8 %) | `make perf-tile` |
| Data-bus utilization, random 64-byte reads and writes 2:1, 20,000 cycles | at least 65 % | 77.1 %, 18.6 turnarounds per 1,000 cycles (same-bank refresh: 78.0 %) | `make perf-random` |
| Idle read latency added, AR to first R beat, beyond the device's own read latency (tRCD + CL for a closed bank, CL for an open-row hit), closed bank / open-row hit | at most 20 cycles | 18 / 18 cycles (linear and tiled alike, and with every page behind a firewall window, `MDC_FIREWALL_WINDOW=1`); waking a rank adds 9 cycles from power-down and 187 from self-refresh | `make perf-latency` |
| Traffic resumes after ALERT, falling edge of ALERT to the first replayed command | within 64 cycles | 4 cycles at DDR5-4800 for L of 1, 16 and 64 tCK; 30 cycles with CL 123 and CWL 16 | `make perf-alert` |
| Clock at the ASAP7 slow corner, synthesis estimate of the full design | 600 MHz (1,666 ps) | met with 71 ps to spare (1,595 ps), 923,993 cells, the latest path from sub-channel A's row command register into a bank hit flag of its queue | `make synth` |
| Place and route at full size, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | met: all 18 layouts (17 units and the sub-channel), on unit port budgets split from one cycle per wire, route every net with no router violation and meet setup and hold at both corners, all on this tree's RTL. The thinnest margins are 0.9 ps of setup in the sub-channel and 0.8 ps in the admission arbiter at the slow corner, and 1.7 ps of hold in the replay unit at the fast corner | `make pnr` |
| Equivalence of the routed layouts to the RTL | proved | all 18 layouts of the row above proved equal to this tree's RTL from one cycle of reset, guided by the stages of the layout's own synthesis, the sub-channel's in 149 s, the mapper's in 2,834 s and every other within 43 s, in one `make pnr` from a clean clone after `make synth`, which passed. The proof script then stopped boxing the stages that do not guide a proof, and the proofs of the sub-channel, the write data buffer, the scheduler, the queue and the port were run again with it and passed; the other 13 were not | `make equiv-routed`, within `make pnr` |
| Equivalence of the synthesized units to the RTL | proved | all 25 rows proved equal to their RTL. The scheduler (13 s), the register block (5 s), the replay unit (3 s), both sub-channel wrappers and the top level (1 s or less each) ran on this tree, the queue (163 s) on a tree before the scheduler took its freeze from its own registers, the DFI data path (17 s) and the four ports (20 s or less each) on a tree before the scheduler and the queue closed idle rows, and the other 12 rows on an earlier tree, all with the same RTL of those modules (the mapper's in 4,320 s, every other row within 20 s) | `make equiv` |
| Full synthesized netlist | passes one top-level test and leaves reset with every control output known | port trace of `test_top_basic` replayed on this tree's netlist (923,993 cells) with 0 mismatches in 11,185 edges, of which the 3 before the first reset are not compared, and every control output known in the last 4 cycles of reset and the 64 after it, from X | `make gates`, `make gates-xreset`, within `make pnr` |
| Protocol models of the ALERT replay and the queue entry life cycle | no error, no deadlock | replay: 185,327 states in 34 s; queue: 127,722 states in 87 s; no error found (not run on this tree; its last run was on the release tree, whose protocols this tree does not change) | `make model` |
| Line and branch coverage of `rtl/mdc.f`, with every cover point of the bound checkers hit | at least 90 % each, every cover point hit | 99.8 % of lines (5,174 of 5,183) and 99.3 % of branches (1,339 of 1,348), 69 of 69 cover points, in the CI run below | `make coverage` |
| Planted faults, each applied to a copy of the tree and run against the cases named in its row | every row killed or proved equivalent, at most two waived | 105 rows in the CI run below, 99 killed, rows 25, 57, 92, 103 and 116 proved equivalent (`make mutant-equiv-N`, rows 25, 103 and 116 proved on this tree's RTL in under 2 minutes each, rows 57 and 92 on an earlier tree with the same write data buffer), and row 18 surviving under its waiver | `make mutants-check` |
| Formal proofs at small sizes, and the same properties in the simulator | every proof passes, each bounded proof with its depth | 29 tasks of 9 proof jobs pass (their depths are in `dv/formal/README.rst`), and `test_top_basic` passes with the properties bound in, in the CI run below | `make formal` |
| CI, the test command above from a clean clone with an empty HOME, on 8 cores | about 30 minutes | missed: 1,941 s (32.4 minutes), status 0, on this tree's code, on a machine shared with a `make pnr` run (the commits after that run change only documents and the equivalence script, which CI does not run) | `.ci/run` |

## Known issues

Each line is a missed target, a failing test, an open finding or a check not
run, with its reason.

- The relation between the replay unit's next values (`freeze_next`,
  `alert_next`) and its own freeze register and ALERT gate, which the proof of
  the scheduler's registered valids (`make formal-history`) takes as given, is
  checked only in simulation (`a_replay_copies`), and the unit bench of the
  sub-channel holds the ALERT gate at 0, so the ALERT half of that check runs
  only in the top-level tests.
- Layout margins are thin: the sub-channel meets setup at the slow corner
  with 0.9 ps to spare, the admission arbiter with 0.8 ps, and the replay unit
  meets hold at the fast corner with 1.7 ps (`make pnr`). A change of RTL
  elsewhere in a unit can move these by tens of picoseconds, so every layout
  must be run again after any RTL change.
- `make mutants-check` with `MUTANT_IDS` limited to some rows still fails,
  because its last step checks every row of `MUTANT_TESTS`. Its work folder
  is `build/mutants` whatever `BUILD` says (`MUTANT_WORK` sets it), and its
  copy of the tree leaves out only a folder named `build`, so other build
  folders in the checkout are copied into every planted-fault copy.
- The kit's fast-corner library has no timing from input A to output Y of
  four XOR and XNOR cells, and the router's timer leaves those arcs out at the
  fast corner. Its logs of the sub-channel's and the port's layouts say so,
  and the other layouts use the same libraries. Paths through those arcs are
  therefore not timed for setup or hold at the fast corner. Which paths use
  them was not checked.
- Some wires are timed by no layout: the reset from the synchronizer (only its
  receivers are timed), the top's glue gates, which each unit counts inside its
  40 ps wire allowance, and the real wire delays and clock skew between units,
  for which the 40 ps allowance and the reference clock pin are assumptions.
  The assembled block has not been timed with the units' parasitics (see Port
  budgets in the Synthesis guide).
- The whole block as one layout (`make pnr-top`) was not run on this tree. Its
  last run, on a tree before the read-latency, scheduler and register changes
  of the release, was stopped in global routing after 3 hours 7 minutes (peak
  11.2 GB), with -333 ps of setup slack after clock tree synthesis and an
  overflow of 920 tracks. It has had two attempts, so the unit and sub-channel
  layouts are the sign-off.
- Starvation bounds: the issue bound of a starved entry allows one limiter
  window of 9 sub-windows for the first activate and for each of four refresh
  events, an allowance that only the top-level runs show to hold. A stream of
  same-line writes can take over the head and stretch write batches up to
  `CYCLES_MAX`. The command-gap check pauses while a forced refresh, an
  activate block or a power hold is active, so it cannot see a stall inside
  those periods. The port-level check of the top-level tests treats an entry
  as starved only 16 cycles after the age cap from its AXI handshake, because
  a read's admission is not seen at the ports. The simulator's issue-bound
  check computes `W` and `S` exactly as Starved requests gives them. The exact
  checker `mdc_sched_starved_sva` does not judge PRESB and PREAB, and only
  two tests judge column commands (see Testbench in the Verification guide).
- The 16-cycle bound on closed write admission (Write data buffer) is proved on
  the buffer alone, under a limit on the data-bus load from read-outs and
  decoded lines that the simulator checks in every top-level test (see Write
  data buffer in `dv/formal/README.rst`). The largest load seen is 8, but no
  proof covers the load at the top level. A PHY that returns read data more
  than 2 cycles late can lengthen the bound by one cycle for each further
  cycle. In
  `test_top_writeback_stream.urgent_writes_in_turns_beside_waiting_write_backs`
  corrected lines meet write read-outs at 152 turnarounds in 4,000 cycles, and
  no urgent write waits more than 9 cycles beyond an idle write. The buffer
  checker's cover point `c_turn_beside_write_back` shows writes admitted while
  a corrected line waits (58 times over the coverage runs of the CI run,
  `make coverage`).
- Per-port firewalls: the proof of verdicts and lines is bounded (see Port
  firewall in `dv/formal/README.rst`), and the port write path's own proof
  models no refusal. The commit path is budgeted from the layouts of the
  register block and the port and takes 1,107 ps of the 1,606 ps at the slow
  corner (`make pnr-regs`, `make pnr-axi_port`). 453 ps of that is a hold chain
  on the port's burst counts that the layout places for `axi_rready`, which
  keeps the block's budget, so a whole-block layout (not run) may lengthen it.
  The `fw_default` input is not timed (see Port budgets in the Synthesis
  guide). The record's choice among refusals that reach it in one cycle cannot
  be seen at the ports, because a refusal may reach the record at any edge up
  to its response, so `test_top_firewall_record` checks only that the record
  holds one of the refusals handshaken together, with `OVERFLOW` set.
- The proofs of the reorder buffer (16 cycles), the port write path
  (12 cycles), the four-entry queue (15 cycles), the limiter rate (19 cycles)
  and starvation progress (30 cycles, and 34 cycles for the command gap with a
  long batch limit) are bounded. The progress proof runs at every timing value
  1 and an age cap of 3, so its depth leaves only a few cycles past the bound.
  A read-modify-write read's wait for a merge line is outside the bound. The
  queue proofs assume that the scheduler obeys the queue's hazard flags, which
  only the simulator checks, and they keep 16 bank groups, so the hazard-free
  admission into an empty bank group is checked only in the simulator.
- The scheduler has no proof against earlier RTL. Against the scheduler before
  the starvation head (`make formal-history`, task `prove_unstarved`), the row
  pick's extra stage moves row commands by a cycle, so that task expects a
  difference. The scheduler's behaviour is covered by the top-level tests, the
  issue-point checker and the progress proof only.
- A line admitted into a bank group that already holds an entry waits one
  cycle more before the scheduler can pick it, because its hazard link clears
  in the second admission stage. Only a line alone in its bank group, as every
  idle read is, is hazard-free at admission.
- The strobe checker (`rtl/sva/mdc_trigger_sva.sv`) sees `PERF_CTRL` and
  `LOG_STATUS` only at the unit window, because neither shows its effect at a
  port. It stops checking run-time mode-register writes once a command list
  runs until the next write that starts one, does not require a retirement to
  follow a write once `ERR_CTRL.AUTO_RETIRE` has been set, and allows a
  region's setting to change anywhere in its window after a `REGIONn_CFG`
  write (see Testbench in the Verification guide), so it misses a change that
  comes after the region's verdict inside that window.
- Queued region checks are taken lowest region first, so a region's verdict
  can be put off for as long as lower regions keep being rewritten (in
  `make top-test_top_region_queue`, region 7's first check ended about 1,180
  cycles after its write). Regions states neither an order of the checks nor a
  bound per region, and the register checker bounds only the busy stretch
  after the last `REGIONn_CFG` write.
- Once the replay has failed, the data path's checker
  (`a_read_data_expected` in `mdc_dfi_subch_sva`) no longer checks that read
  data on the DFI belongs to a read that reached the DRAM, because the forced
  completions have popped those reads' tags. A count in the checker of the
  reads shown and still owed data would keep the check exact. It was not
  added.
- After a failed replay, `REPLAY_COMMANDS` counts the discarded commands that
  are taken again although none is shown (it read 6, 7 or 10 in
  `make top-test_top_replay_drain`), and `REPLAY_STATUS.ACTIVE` stays 1 until reset.
  Failed replay does not state what either reads, so no test checks them.
- CI (`.ci/run`) took 1,941 s on 8 cores, against about 30 minutes, on a
  machine shared with a layout run. Which jobs set the length of the run was
  not measured, and no job was shortened.
- Untested: error counters wrapping at 2^32. The log-pop test cannot tell the
  order within one cycle of a pop and a new entry, because the specification
  gives no latency from a line's data to its log entry.
- The scrub walk bound of `n * max(INTERVAL, 2) + 64` cycles was measured on
  8,192 lines per sub-channel (row 0 of both ranks), not on a full rank.
- The queue has no write-to-read forwarding, so the cover point for it is a read
  held behind an older write to its line (`c_read_behind_write`).
- Read bursts of different IDs on one port return in AR order; the
  specification allows them to pass each other, so this costs only latency.
- The port's R cycles differ from those of the reorder buffer before the spare
  R beat (commit c6a5a97, `make formal-history`). The beats are the same and in
  the same order, bounded at 11 cycles from reset, but a beat can leave one
  cycle earlier after `RREADY` was low, and bursts and slots are given up while
  R is held. The whole port was not compared, so a burst or line taken
  earlier, and the beats after it, are not covered.
- With `SCHED.AGE_CAP` at 0, a line that misses one grant is first class, where
  urgency does not count, so a plain and an urgent write staged together whose
  first offer meets a closed write admission are admitted in port order, as
  Urgency and weights states (`test_top_admit_order`,
  `test_top_age_cap_zero`). One probe saw two reads on an idle block admitted
  plain first. No arrangement tried reproduces that, and the probe was not
  kept, so the observation is not explained.
- Planted-fault row 70 repeats row 54 (the same line and fault). It stays in
  the table, because rows are only added (see Planted faults in the
  Verification guide).
- `MRW_STATUS.BUSY` clears when the last MRW of a run-time write is handed to
  the scheduler. An MRW held through an ALERT freeze appears up to `S + 3`
  cycles later, so `BUSY` can read 0 before the MRW is on the DFI. A WAIT
  entry after a held list MRW still keeps its spacing, by reasoning, but no
  test checks it.
- An owed all-bank refresh whose PREAB has issued gives way to a request for
  its rank that arrives before the REFAB, as Refresh allows, so the request
  pays for the PREAB's close and the REFAB waits until the rank has no queued
  request. In `make top-test_top_idle_close_refresh` an idle read that met
  such a PREAB took 46 to 48 cycles from AR to its first R beat, against 38
  without it. Refresh does not state whether a refresh may be given up after
  its PREAB.
- While scheduling, a rank whose run-time MRW has not been offered yet can
  still enter power-down or self-refresh on its idle timer and leave it again
  for the MRW. No assertion covers this.
- Short refresh intervals: Refresh gives the completion bound and `W` of
  Starved requests only while `floor(T_REFI / 4)` is at least `C_refresh`
  plus `C_reopen`, which at the reset timings is a `T_REFI` of 980 tCK in
  all-bank and 1,624 tCK in same-bank mode. That interval lies above every
  run that broke a bound, and every run at or above it met both, but it is not
  derived. `W` allows one forced refresh of each rank in a wait, and a rank
  forces up to one refresh per interval, so a wait longer than the interval
  can meet more forced refreshes than `W` counts. The accounting of `W` is
  exact only while the interval is at least `W` itself (6,480 tCK in all-bank
  and 9,056 tCK in same-bank mode at the reset values, and above the reset
  interval whenever the activation limiter is on), and between the two the
  bounds rest on the runs below. In all-bank mode the block stalls at 708 to
  760 tCK, where no refresh check fires, and at 800 tCK a read took 17,193
  cycles, and a request stayed incomplete for 20,000 cycles after a stop that
  lowered `POSTPONE_MAX` from 6 to 1. The scratch runs, random lines over the
  capacity from four ports with 32 outstanding each on two ranks with the
  bound checkers and the completion watchdog, are not kept as tests:

  | Mode | `T_REFI` (tCK) | Seeds | Result |
  | --- | --- | --- | --- |
  | All-bank | 6,480, 6,476, 3,240 and 1,600 | 1 to 3 (age caps 512 and 64) | Both bounds met, longest wait past the cap 255 of 1,620 cycles, longest read 796 cycles |
  | All-bank | 1,000 and 980 | 2 at 1,000, 3 at 980 (one at an age cap of 64) | Both bounds met, longest wait 480 cycles, longest read 2,916 cycles |
  | All-bank | 900 and 800 | 2 and 3, and seed 1 again at 800 over 30,000 cycles | Both bounds met, longest wait 1,195 cycles, longest read 17,193 cycles |
  | All-bank | 760, 720 and 708 | 1, 2 and 1 | `a_starved_issues` fired and the watchdog found reads outstanding after 20,000 cycles, with nothing answered after the first 2,000 cycles |
  | Same-bank | 9,056, 9,052, 4,528, 2,704, 1,800 and 1,624 | 1 to 3 (age caps 512 and 64) | Both bounds met, longest wait past the cap 133 of 2,264 cycles, longest read 511 cycles |
  | Same-bank | 1,352, 1,000 and 800 | 2, 1 and 1 | Both bounds met, longest read 1,140 cycles |
  | Same-bank | 600 and 400 | 1 each | `a_starved_issues` fired and the watchdog found requests outstanding after 20,000 cycles |

  The checkers and the watchdog hold every run to both bounds at any interval,
  except a wait across the forced refreshes that a stop which lowers
  `POSTPONE_MAX` leaves after the SRX. Refresh does not hold such a wait to
  `W`, and `a_starved_issues` and `OldestBound` (given a `LoweredLimit`) leave
  it out. The completion bound still holds there, but it rests on runs. A rank
  owes at most 16 forced refreshes at its SRX, 2,832 cycles of REFAB in
  all-bank mode at the reset timings, and one more for each interval that ends
  while it issues them. Runs at 6,480 tCK (all-bank) and 9,056 tCK (same-bank)
  that lowered the limit from 6 to 1 in a stop met both bounds (longest wait
  1,091 and 374 cycles). `make top-test_top_postpone_lowered` lowers it from
  15 to 0 after postponing under load at a `T_REFI` of 2,036 tCK, and every
  burst completed within the bound, the longest in 4,911 cycles (all-bank) and
  1,908 cycles (same-bank). The device model's refresh-age
  check uses 9 intervals whatever `POSTPONE_MAX` is, so it fires at
  `POSTPONE_MAX` 8 or more with a short `T_REFI`.
- Refresh management for the oldest starved request: when the oldest starved
  request waits to activate a bank that `RAA.BLOCK` has blocked, its rank's
  (or index's) refresh management does not wait for the row hits of the other
  blocked banks (`test_top_starved_bound`). An oldest read-modify-write read
  with no free merge line gives up its claim and does not force refresh
  management, and whether a similar circular wait can form in that state was
  not examined. No unit check, proof or planted-fault row covers this term.
- A re-read is starved only until its RD issues. Only the starved-request
  checkers in `test_top_close_beside_write` (case `rereads`) check this, and no
  directed test of it was written.
- The scheduler checker's column-spacing property allows a column command two
  cycles after another without knowing `T_CCD_S`. The timing checker and
  `test_top_ccd_s` cover that rule.
- The power unit's paused settle count and its withdrawn MRW have no cover
  point, and the freeze rule of `a_hold_row` was not shown to fire on a planted
  fault.
- A request still queued for rank 1 when a stop clears `GEOMETRY.TWO_RANKS`
  is not served until `TWO_RANKS` is set again, so it can wait past every
  bound. Refresh states that every access to rank 1 must complete before that
  stop. The block neither refuses nor completes such a request.
- An SRE that a replay freeze holds can issue after `STATUS.STOPPING` reads 0.
  If `TWO_RANKS` is cleared in that window, `a_absent_rank_row` fires on the
  SRE to rank 1, although it was chosen before the write. No test places a
  write there.
- `W` of Starved requests has no term for the SRX and its `T_XS` after a
  resume, which are counted cycles, and the issue-bound check holds the wait
  across a stop. A stop in the middle of a long wait could therefore pass `W`.
  No run has shown it, and the term is found by reasoning only.
- Starved requests says that the count of cycles without a command stops in
  some cycles (a forced refresh, a block, a power hold, among others), and
  `a_starved_served` restarts it there. Read as a pause, the rule is stricter
  than the check.
- After a stop that lowers `POSTPONE_MAX`, `a_debt_postponed` allows the limit
  from before the stop for as long as the new one forces refreshes. At
  `POSTPONE_MAX` 0 every refresh is forced, so the larger allowance stays
  while any refresh is owed. No test shows the allowance falling back to the
  new limit.
