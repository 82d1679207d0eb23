Verification
============

The block is verified from the specification. The testbench and the reference
models were written from ``doc/interface.rst`` and the register description,
without the RTL bodies, and a failure is settled by the specification.

Testbench
---------

The top-level testbench is written in cocotb and drives ``mdc_top`` directly on
the simulator. Its parts sit in ``dv/mdc_tb``:

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - Environment
     - ``env.py``
     - Clock, reset and its checks, bring-up over APB, four cocotbext-axi
       masters, completion watchdog of 20,000 cycles per request
   * - Device model
     - ``ddr5.py``
     - Decodes every DFI phase, checks every timing rule of the specification
       in tCK, bank state, power state and refresh debt, counts activates per
       row, stores bursts as codeword symbols and injects faults: stored
       corruption that a write repairs, read faults on one line that last or
       vanish after the first read, and whole-device faults per rank and
       sub-channel. Its ``InitChecker`` compares the DFI with a loaded command
       list
   * - Command log and counters
     - ``commands.py``, ``counters.py``
     - Every DFI command with its time, power episodes per rank, and the
       performance counters read over APB beside the models' own figures. A
       counter is allowed to differ only by its own commands in the 8 cycles
       before a ``CLEAR`` or ``SNAPSHOT``
   * - PHY model
     - ``phy.py``
     - Checks the data enables against CL and CWL and returns read data, with
       an optional added delay
   * - Reference model
     - ``refmodel.py``, ``scoreboard.py``
     - Memory contents per line, AXI responses and per-ID order
   * - Address mapping
     - ``mapping.py``
     - Linear and tiled regions, field cut and XOR fold
   * - ECC
     - ``ecc.py``
     - RS(10,8) encode and decode with the galois library, with a retired
       device passed to the library as an erasure
   * - Error model
     - ``refmodel.py``, ``scoreboard.py``, ``faults.py``
     - Action table, device counts, mark slots, the decoding mode of each line
       from its data arrival, error log, counters and interrupts. An observer
       decodes every DRAM read in that mode, pairs re-reads, checks each
       write-back and poisoned write, and compares the log, counters, device
       slots and ``INT_STATUS`` with the model
   * - Traffic
     - ``traffic.py``
     - Random and 2D tile workloads
   * - RCD model
     - ``rcd.py``
     - Sits between the DFI commands and the device model, gives chosen or
       random commands bad parity, drops commands until the clear word,
       drives ``dfi_alert_n`` ``L`` tCK after the bad command, and checks the
       replay against the rules of the specification

Every RTL unit also carries concurrent assertions in a bound checker module in
``rtl/sva``. The simulation file list ``rtl/mdc_sim.f`` includes them, so they
are on in every top-level test. The simulator only prints a failed assertion,
so the test runner fails a run whose log holds an assertion error.

``mdc_err_mgr_sva`` holds the chipkill invariant. It re-encodes every line
that the decoder gives out without an uncorrectable status, by solving the two
syndrome equations rather than with the encoder's tables, and asserts that the
result differs from the received burst in at most one symbol per codeword, and
only at the retired device in erasure decoding. Because the code has distance
3, a single faulty device can then never return wrong data without an error
flag. The same checker asserts that every line returned with OKAY carries the
decoder's data, that every uncorrectable or aborted line is flagged with zero
data, and that a first uncorrectable read returns nothing.

Device model rules
------------------

Beyond the activate, column and data-bus rules of the timing table, the device
model checks these rules of the specification on every command it sees:

.. list-table::
   :header-rows: 1

   * - Commands
     - Checks
   * - REFSB, RFMSB
     - The eight banks of the index closed for ``T_RP``, ``T_RFCSB`` or
       ``T_RFMSB`` before the next ACT, REFSB or RFMSB to the index and before
       REFAB or RFMAB, ``T_REFSBRD`` before an ACT, REFSB or RFMSB to another
       index, every index refreshed once before any is refreshed again, RFMSB
       clearing the row counts of its index only
   * - Refresh debt
     - Per rank and bank index (a REFAB counts for all four), at least
       ``floor(T / floor(T_REFI / 4)) - POSTPONE_MAX`` refreshes and at most
       ``PULLIN_MAX`` more than owed, with the intervals that end in
       self-refresh not counted
   * - PDE, SRE
     - Every bank of the rank closed for ``T_RP`` and out of its refresh,
       read data off the bus and write recovery met, every "any" row of the
       timing table
   * - PDX, SRX
     - Only from the matching state, after ``max(T_PD, T_CPDED)`` or
       ``max(T_CKSRE + T_CKSRX, T_CPDED)``, then ``T_XP`` or ``T_XS`` before
       any command. No other command reaches a rank in either state
   * - MRW
     - Every bank of the rank closed for ``T_RP``, ``max(T_MRD, T_MRW)`` to the
       next command of the rank, MRW included
   * - Command list
     - List MRWs in entry and rank order with the entry's fields, the WAIT
       distances and the reset level changes, and no other command before the
       list is done

Tests
-----

.. list-table::
   :header-rows: 1

   * - Module
     - What it shows
   * - ``dv/tests/test_top_basic.py``
     - Registers and PSLVERR, one write and read per port, narrow and
       unaligned bursts, bursts over both sub-channels, partial writes, DECERR,
       SLVERR for FIXED, WRAP and oversized bursts, exclusive accesses,
       requests held until enable, a PHY with added read delay
   * - ``dv/tests/test_top_ordering.py``
     - Per-ID order, read after write across ports, three ports on one line, a
       read waiting behind writes to the other rank issued at the rank-switch
       time
   * - ``dv/tests/test_top_random.py``
     - Four ports of random mixed traffic with backpressure, refresh under
       load, tiled regions with a fold
   * - ``dv/tests/test_top_reset.py``
     - Reset in mid-traffic and an access in the first cycle after reset
   * - ``dv/tests/test_top_ecc.py``
     - Single-device faults corrected, stuck device, two devices giving SLVERR
       on one line only, an uncorrectable line inside a run of corrected ones
   * - ``dv/tests/test_top_errors.py``
     - An uncorrectable line inside a burst and inside a row chain of
       corrected lines, write-back and a clean read afterwards, a write queued
       behind a corrected read, a re-read that succeeds (of a read and of an
       RMW read) and one that fails, poison after a failed RMW, a poisoned line
       that stays SLVERR and keeps its poison beside a constant fault on device
       8 or device 0, retirement by count and by software, a second faulty
       device after retirement, a second candidate device, a fault count held
       at 255, the log field by field with overflow,
       interrupt enable, clear and ``irq``, and a random run of single-device
       faults, with a device retired on the way, in which every line read
       must return correct data with OKAY
   * - ``dv/tests/test_top_scrub.py``
     - A full walk of a small capacity beside traffic that finds and writes
       back a fault planted in every bank of both sub-channels at the
       programmed rate, with scrub re-reads and a line that stays
       uncorrectable, a stop and restart that keeps the walk's place and drops
       its credits, promotion under saturating traffic, port writes to lines
       the scrubber corrects, and a device retired by software and by count
       while scrub reads of its rank are in flight
   * - ``dv/tests/test_top_hammer.py``
     - Refresh management at the programmed thresholds, bank-group limiter
   * - ``dv/tests/test_top_replay.py``
     - ALERTs in chained bursts at both turnarounds, on refreshes and refresh
       management, on replayed commands, on every ALERT phase, at random
       under random traffic, at the shortest and longest ``L``, the window
       edges of the design review and the replay model's counterexamples, the
       consecutive-ALERT count, a failed replay, and reset during a replay
   * - ``dv/tests/test_top_review.py``
     - One directed case for each review case of the design review, and the
       NR-2 and NR-4 cases of the later review
   * - ``dv/tests/test_top_refresh_sb.py``
     - A refresh deadline meeting a blocked refresh-management request and a
       long write batch, on one rank and across both, in both modes; same-bank
       refresh under tiled and random traffic; four ports hammering one bank
       group; pull-in on an idle bank index; postponement to the limit and the
       forced REFSB
   * - ``dv/tests/test_top_power.py``
     - Power-down and self-refresh under traffic that starts and stops, on one
       rank and both, with the counters compared afterwards; an idle rank
       sleeping on time beside steady traffic to the other; a refresh due in
       power-down; debt carried through self-refresh; reads meeting a
       power-down entry; reset in self-refresh and an access in the first
       cycle after it
   * - ``dv/tests/test_top_init.py``
     - A DDR5 bring-up list with the list checker, refusals while it runs, a
       one-rank list, an illegal entry and a list without DONE, run-time MRW
       under traffic and to sleeping ranks
   * - ``dv/tests/test_top_regs.py``
     - Every register after reset, random writes with random strobes and
       read-back of every writable field, static registers refused while
       enabled, unmapped and unaligned addresses refused
   * - ``dv/tests/test_top_counters.py``
     - ``PERF_CTRL.FREEZE``, ``CLEAR`` and ``SNAPSHOT`` alone, together and
       with partial strobes, a snapshot read again while the counters run,
       and ``LIMIT``, ``REPLAY``, ``RD_LINES`` and ``WR_LINES`` against the
       testbench's own counts of limiter stalls, replays and burst lines
   * - ``dv/tests/test_perf.py``
     - The four stated performance targets, with a same-bank line beside the
       tiled and random ones, utilization, turnarounds and latency checked
       against the performance counters, and the wake-up latency from
       power-down and self-refresh
   * - ``dv/unit/ecc``
     - Encoder and decoder against galois, every single-symbol error, whole
       devices, double errors, poison, erasure decoding with a second device
       detected and localized, the reported codeword and syndromes, and 300
       random single-device faults that must never return wrong data without
       an error status
   * - ``dv/unit/map``
     - Mapper against ``mapping.py`` over every legal tile shape, with
       backpressure
   * - ``dv/unit/timing``
     - Every ready bit of the timing engine against a rule model, with freeze,
       the same-bank refresh rules and the spaced-activate bit
   * - ``dv/unit/refresh``
     - Refresh debt per rank and bank index in both modes, the same-bank
       round, activation counters and the limiter against a model
   * - ``dv/unit/replay``
     - The replay unit against a cycle model of the ALERT replay rules, with an
       RCD model that checks every command reaches the devices once and in
       order: ALERT on every phase and at the largest latency, ALERT on a
       replayed command, random ALERTs, failed replays, write acknowledgement
       ages, read rollback depths and the registers
   * - ``dv/tests/test_ref_*.py``, ``test_model_*.py``
     - Self-tests of the reference and device models, including erasure
       decoding against the syndromes, the error model's actions, counts,
       retirement timing and log, and the observer on a device model driven
       by hand. The RCD model is run against a controller that follows the
       replay rules and against broken ones that it must report

Protocol models
---------------

``make model`` runs two Murphi models with rumur, outside CI. ``replay.m``
covers the ALERT replay protocol and ``queue.m`` the transaction queue's entry
life cycle. Their sizes, what they leave out and what they found are in
``dv/model/README.rst``. The replay unit has its own testbench and a bounded
proof, listed above and in ``dv/formal/README.rst``.

Planted faults
--------------

``dv/mutants.csv`` holds one-line faults drawn with shuf by
``scripts/mutants.py``. These are deliberate test bugs. Each is applied to a
copy of the tree, never to the RTL, and run against the test named in its row.
The first draw took 30 rows across the units. Rows whose line was gone after a
later change, or whose fault did not build, were removed and replaced by a
later draw. A later draw added rows 34 to 45 from the replay, error-manager,
power and initialization units, and another rows 46 and 47 from the refresh
manager and the timing engine after the same-bank changes (each with
``--files``), so the table now has 44 rows.

CI runs the rows of the units with testbenches of their own (ECC, mapper,
timing engine, refresh manager, replay unit) through ``make mutants-check``, and
every one of them is caught. Row 2, which an equivalence proof had shown
harmless, left the table when the decrement change removed its line, and row 48
replaced it. The rows checked by the top-level tests run outside CI
with ``make mutants-check MUTANT_TESTS=top,policy,errors,scrub,power,regs``,
because each takes several minutes of top-level simulation. In the last full
run of the original rows, 24 were caught, row 33 was caught afterwards by
``test_top_policy.reads_progress_beside_write_streams`` and row 32 by
``test_top_ordering.read_right_after_write_to_other_rank`` (each run on its own
against a mutated copy). Of the added rows, 34, 36, 38, 40, 42, 43, 44 and 45
were caught by their top-level tests, 39 and 41 by ``dv/unit/replay``, and 46
and 47 by the refresh and timing unit testbenches. Row 37 (the scrub interval
register) had not finished its run of ``test_top_scrub`` when this page was
written. These survived:

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Status
   * - 18
     - Reset value of the queue's count of issuable writes
     - Waived: the count is rebuilt every cycle and no entry is queued in the
       first cycle after reset
   * - 25
     - Reset value of the scheduler's new-line rank register
     - Waived: it is read only while its valid flag is set, which resets to 0
   * - 19
     - Rank membership of an entry in its admission cycle
     - Survives: the one-cycle error delays an idle rank's refresh by a cycle at
       most, which no test can see; an equivalence proof was tried and did not
       finish
   * - 35
     - Error flag of a read completed by a failed replay
     - Survives ``test_top_errors``: once ``REPLAY_STATUS.FAILED`` is set the
       ports answer SLVERR on every beat anyway, so only a read returned in the
       cycles around the failure could show it; no test is named for it yet

Coverage
--------

``make coverage`` runs the same cocotb tests on Verilator and measures line and
branch coverage of the RTL. It builds the top level from ``rtl/mdc_sim.f`` and
every unit testbench in ``dv/unit`` with assertions on, runs every top-level
module, the three performance cases, the random-start run of
``test_top_basic`` and every unit module, and merges the results. The run fails
on a failed test that ``dv/known_failures.txt`` does not list, a missing results
or coverage file, a run left out by the time budget, a total under 90 % of lines
or of branches, or a cover property that no test hits.

``scripts/coverage.py`` takes three options beside ``--out``. ``--jobs`` sets
how many simulations and compile jobs run at once (all cores by default).
``--tests`` keeps only the named runs (module names such as ``test_top_regs``,
``test_ecc`` for a unit, or ``perf_tile`` and ``random_init``) and starts them
in the order given. ``--budget`` gives the minutes after which no further run
starts. The models are compiled at ``-O1``, because at Verilator's default
``-Os`` some instrumented timing-engine files take more than a quarter of an
hour each to compile, and at ``-O0`` the top level runs about twenty times
slower than on the simulator.

A line counts as covered when a procedural block over it ran, and each arm of an
``if``, ``case`` or ``?:`` counts as one branch. Continuous assignments carry no
points, so files that hold only assignments and instances
(``mdc_timing_bank.sv``, the interfaces and the packages) are listed without
figures. The checkers in ``rtl/sva`` and the RAM model in ``rtl/models`` are not
counted. No code is excluded.

Last run
~~~~~~~~

The last run took the tree with the replay, error, power and counter units and
the counter and review tests, before the disable, power-freeze and strobe
changes of the design branches were merged. It was started with::

   nice -n 10 python3 scripts/coverage.py --out build/coverage --jobs 2 --budget 55 \
     --tests test_replay,test_refresh,test_timing,test_ecc,test_map,test_subch,\
   test_top_counters,test_top_regs,test_top_init,test_top_power,test_top_basic,\
   test_top_replay,test_top_scrub,test_top_errors,test_top_hammer,test_top_review,\
   test_top_refresh_sb,test_top_reset,test_top_ordering,test_top_policy,\
   test_top_phase,test_top_ecc,test_top_random,random_init,perf_latency,\
   perf_random,perf_tile

on 8 cores shared with other work. Building the seven benches took 20 minutes.
A top-level module ran three to six times longer than on the simulator, so the
55-minute budget let 17 of the 27 runs start, and the whole run took 68
minutes. The run therefore fails,
and the figures below are a lower bound for the full set.

.. list-table::
   :header-rows: 1

   * - Runs
     - Result
   * - Unit modules ``test_replay``, ``test_refresh``, ``test_timing``,
       ``test_ecc``, ``test_map``, ``test_subch``
     - Passed
   * - ``test_top_regs``, ``test_top_counters``, ``test_top_init``,
       ``test_top_power``, ``test_top_basic``, ``test_top_replay``,
       ``test_top_scrub``, ``test_top_errors``, ``test_top_hammer``,
       ``test_top_review``, ``test_top_refresh_sb``
     - Passed, apart from the three tests listed in ``dv/known_failures.txt``
       at the time (the one-cycle limiter windows and the two NR-4 tests)
   * - ``test_top_reset``, ``test_top_ordering``, ``test_top_policy``,
       ``test_top_phase``, ``test_top_ecc``, ``test_top_random``,
       ``random_init``, ``perf_latency``, ``perf_random``, ``perf_tile``
     - Not run, the time budget was spent

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Share
   * - Lines
     - 4,038 of 4,054
     - 99.6 %
   * - Branches
     - 1,085 of 1,098
     - 98.8 %
   * - Cover properties
     - 5 of 6
     - 83 %

Both totals are above the 90 % target. Five of the six cover properties are
hit. ``c_collision`` in the write data buffer checker (an admission that meets
an egress read followed by another egress read) was never reached, in this run
or the one before, so ``make coverage`` fails on it as well.

The lines and arms that no run reached are listed from the report by file and
line, because the tests are written without the RTL bodies. Items in the units
that the left-out modules exercise (ordering, policy, reset, random traffic and
the performance cases) may be reached by those modules.

.. list-table::
   :header-rows: 1

   * - File
     - Lines not reached
     - Arms not reached
   * - ``rtl/regs/mdc_regs_region_check.sv``
     -
     - 193 else
   * - ``rtl/regs/mdc_init_seq.sv``
     -
     - 227 then
   * - ``rtl/regs/mdc_perf_latency.sv``
     - 91, 92
     -
   * - ``rtl/subch/mdc_sched.sv``
     - 569, 570
     - 561 then, 568 if
   * - ``rtl/subch/mdc_power.sv``
     -
     - 106 else
   * - ``rtl/subch/mdc_timing.sv``
     - 168
     -
   * - ``rtl/subch/mdc_refresh_limiter.sv``
     -
     - 37 else
   * - ``rtl/subch/mdc_wdb.sv``
     - 200 to 203
     -
   * - ``rtl/subch/mdc_err_mgr_action.sv``
     - 55, 56
     -
   * - ``rtl/subch/mdc_dfi_subch.sv``
     - 472
     -
   * - ``rtl/subch/mdc_scrub.sv``
     -
     - 64 else, 124 else, 127 else
   * - ``rtl/subch/mdc_err_mgr_dev.sv``
     -
     - 122 else, 126 else
   * - ``rtl/subch/mdc_replay_ctrl.sv``
     - 249, 250
     - 372 else
   * - ``rtl/subch/mdc_replay.sv``
     - 254, 255
     - 254 if

The specification states that ``LAT_MAX`` saturates at 65,535, which no test
reached before. ``test_top_counters_latency.latency_max_saturates`` holds a read
for more than 65,535 cycles before the enable and checks ``LAT_MAX``,
``LAT_SUM`` and ``RD_LINES``. It was added after this run, so whether it reaches
the two lines of ``mdc_perf_latency.sv`` is not measured.

Not yet run
-----------

Coverage is run outside CI, and its last run left out ten of the top-level
runs, as above. Place and route is not run. The
known issues in the README list both.
