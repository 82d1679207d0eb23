Verification
============

The block is verified from the specification. The testbench and the reference
models were written from the interface specification and the register description,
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
   * - Register map
     - ``regs.py``
     - Offsets, fields, reset values and command-list entry layouts, read from
       the register description. Every register word and list entry that a
       test writes or decodes is built from its named fields here
   * - Address mapping
     - ``mapping.py``
     - Linear and tiled regions, field cut and XOR fold
   * - ECC
     - ``ecc.py``
     - RS(10,8) encode and decode from its own field tables and the two
       syndromes, with a retired device decoded as an erasure. The self-tests
       check it against the galois library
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
   * - Starvation checks
     - ``starvation.py``
     - ``StarvationCheck`` judges every PRE, auto-precharge and ACT against
       the requests past the age cap, as the AXI handshakes and the DFI show
       them. ``OldestBound`` checks ``W`` of Starved requests at the ports.
       While a write whose B has been seen is surely past the age cap, the
       oldest request of its sub-channel is past the cap too, so a column
       command of that sub-channel must follow within ``W`` counted cycles.
       Cycles in which every merge line may be held are not counted.
       Both checks take the cap as a number or as an ``AgeCaps``, which
       follows the test's own ``SCHED`` writes from the second cycle after
       each. ``starved_issue_bound`` computes ``W`` from the timing values in
       tCK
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

``mdc_trigger_sva`` is bound into ``mdc_top`` and checks the byte-strobe rules
of the trigger registers from the APB ports. It keeps the held fields of
``MRW_CMD``, ``RETIRE`` and ``INT_ENABLE`` as the strobed lanes leave them, and
asserts that each action starts only in the cycle after an accepted write that
strobes a lane of its field:

* ``irq`` falls only after a 1 is written to an enabled ``INT_STATUS`` bit in a
  strobed lane, or after an ``INT_ENABLE`` write.
* A request on a sequencer's MRW interface starts only while a started list
  runs or while an acting ``MRW_CMD`` write still owes it, and then carries the
  held address, data, RCD flag and rank, rank 0 first.
* A device is retired on the retirement interface only in the cycle after an
  acting ``RETIRE`` write naming its sub-channel and rank, unless
  ``ERR_CTRL.AUTO_RETIRE`` was set since reset. Every acting write retires the
  held ``DEVICE`` in that cycle, and a retirement stays until reset. The checker
  registers the acting write and the retirement flag itself rather than taking
  ``$past`` of the APB inputs, so both simulators judge the same cycle.
* A region's enable, mode or pitch changes, and a region setting is refused,
  only within 370 cycles after a strobed ``REGIONn_CFG`` write to that region
  or after any later one while that window is open. An accepted write leaves
  at most one running check and one queued check per region, which is nine
  checks of at most 41 cycles, and a verdict shows in the cycle after its
  check ends.
* Every write that a unit's register window sees is the APB access phase
  itself, with its address, strobes and the write data masked by the strobes,
  and a committed write is never refused.

``PERF_CTRL`` and ``LOG_STATUS`` have no effect at a port, so the last rule is
their check. ``mdc_regs_sva`` asserts the APB4 rule that the register block
relies on when it takes the write fields in the setup phase: ``paddr``,
``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` hold from the setup phase
through the access phase.

``mdc_sched_sva`` checks every command at each scheduler's issue port: the
kinds, the run bit, column spacing, the two commands of one cycle against each
other and the blind cycles of the pickers. It also follows the bank state from
the issued commands, so an ACT to an open bank or a PRE or column command to a
closed one fails, and it keeps the ACTs of one bank group at least four cycles
apart, which the activation counters and limiters rely on. A column command
must not share its cycle with a PREAB, REFAB or RFMAB of its rank, or with a
PRESB, REFSB or RFMSB of its rank and bank index. The row and column valids,
which leave registers of their own, must equal the loaded command register
outside the freeze and outside the withdrawal of a power command after an
ALERT. ``a_col_pick_onehot`` and ``a_row_pick_onehot`` assert that a valid column
or row pick names exactly one queue entry. ``a_entry_masks`` asserts that the bank, bank-group and rank masks
of every queued entry name its own rank, bank group and bank, because the
pickers choose by the masks while the command register decodes its masks from
the fields of the pick. The replay unit's registers are visible only in the
sub-channel, so ``a_replay_copies`` in ``mdc_sched_progress_sva`` asserts there
that in every cycle out of reset the scheduler's copies of the freeze and the
ALERT gate equal the replay unit's freeze register and its command gate outside
a failed replay.

``mdc_sched_starved_sva`` checks the row and bank rules of Starved requests
from each queue entry's admission, the queue write of the line. An entry is
starved from the cycle in which it has been in the queue for more than
``SCHED.AGE_CAP`` cycles, counting its admission as cycle 0 and taking the cap
of the cycle before, from the
admission of a younger line to its DRAM location, from the cycle after a
re-read verdict, and from its own admission when it was admitted in the first
class. A read-modify-write or a write-back that waits again after its verdict
becomes starved anew. Lines are compared by sub-channel, rank, bank
group, bank, row and column, because every scrub line carries line address 0.
From the fourth cycle after an entry became starved, every PRE,
auto-precharge and ACT is judged against it:

* A PRE or auto-precharge that closes a row holding the entry's hit fails,
  unless a starved entry of the bank waits for another row.
* An ACT of another row of the bank the entry waits for fails, unless a
  starved entry waits for the activated row.
* Against the oldest starved entry of the sub-channel both fail whatever the
  other entries wait for, because it keeps its row and its bank. When it
  became the oldest because the oldest before it issued its column command or
  stopped being starved, this holds from the fourth cycle after that. It does not hold while
  the oldest is a read-modify-write read and every merge line was held in one
  of the two cycles before the command, which the checker reads from the
  queue's next-cycle merge state.

The entry that gains must still wait and be starved in the cycle of the
command or in one of the four cycles before it. PRESB and
PREAB are not judged, because refresh, refresh management and power entry keep
their precedence, and column commands are judged only by ``test_top_starved``
and ``test_top_age_cap_change``.
Entry ages run through an ALERT replay freeze, as the queue counts them, but
the 4-cycle grace, the hand-over count of the oldest and the merge history
stand still. A command held through the freeze and shown in ``A + 2 + S`` is
therefore judged with the grace of cycle ``A + 2``. An entry that becomes
starved in the freeze takes its first step of grace there, so its rules hold
from cycle ``A + 5 + S``, the fourth counted cycle after.
The checker and the issue-bound checker ``mdc_sched_progress_sva`` follow the
entries with one tracker, ``rtl/sva/mdc_sva_entry_track.sv``, which the
progress proof uses as well. It holds each entry from admission until a read's
freeing verdict or a write's later of acknowledgement and read-out.

``mdc_sched_progress_sva`` counts, on each sub-channel, the cycles in which the
oldest entry is past the age cap without its first column command, and the
cycles without any command while a starved request waits. ``a_starved_issues``
asserts the first count against ``W`` of Starved requests and
``a_starved_served`` the second against ``S``. Both bounds are computed from
the programmed registers by the functions of ``rtl/sva/mdc_sva_pkg.sv``, with
the command-pipeline term of 10 cycles in ``W``, ``S`` and ``C_reopen`` and
8 cycles per bank index in the same-bank ``C_refresh``. The wait of the
oldest entry holds, without restarting, while the block is disabled, while
``PD_IDLE`` or ``SR_IDLE`` is not 0, during a replay freeze and while a
read-modify-write read finds every merge line held. The count of cycles
without a command restarts in those cycles and in the other cycles in which
Starved requests stops it.

``mdc_refresh_sva`` checks every refresh debt against the postponement and
pull-in limits. A static write during a stop can lower ``POSTPONE_MAX`` or
``PULLIN_MAX`` below a debt that self-refresh carries to the SRX, so the
checker keeps a ceiling and a floor per rank and bank index. The ceiling
keeps the limit from before a lowering write for as long as the new limit
forces refreshes (in all-bank mode, while the largest debt of the rank is at
least the new limit), and otherwise it is the present limit. In a cycle in
which the pull-in limit changes, the floor takes the smaller of the limit and
the debt, and it then follows a carried debt back towards the limit.
``a_debt_postponed`` allows one refresh above the ceiling and
``a_debt_pulled_in`` one below the floor. From the cycle after
``GEOMETRY.TWO_RANKS`` leaves rank 1 absent, ``a_absent_rank_quiet`` asserts
that it raises no refresh or refresh-management request and no activate block,
and ``a_absent_rank_debt`` that every bank index of it owes nothing. The
checker takes ``TWO_RANKS`` from the register and decodes every ACT, RFMAB and
RFMSB from the issued row command, so its activation count per bank falls only
on a refresh-management command that it sees.

``mdc_power_sva`` refuses a scheduler command to a rank that the power unit
has held for four counted cycles (``a_hold_row`` and ``a_hold_column``).
Cycles of a replay freeze are not counted, so a command held through the
freeze and shown in ``A + 2 + S`` is judged with the hold of cycles ``A - 1``
to ``A + 1``, and a row command to a held rank must be the power unit's own
command of the cycle before. ``a_inject_mrw_offered`` asserts that an MRW is
injected only in the cycle after the sequencer offered it. ``a_stopped_asleep``
keeps every rank that the stop parked in self-refresh while the block is
stopped, and ``a_absent_rank_row`` and ``a_absent_rank_column`` refuse every
command to rank 1 while ``TWO_RANKS`` is 0.

``mdc_init_seq_sva`` asserts that a started list, while ``STATUS.RUNNING`` is
0, stays busy and holds its entry, its WAIT count and its reset level
(``a_disabled_held``), and that no MRW is offered to either sub-channel then
(``a_disabled_quiet``).

Device model rules
------------------

Beyond the activate, column and data-bus rules of the timing table, the device
model checks these rules of the specification on every command it sees:

.. list-table::
   :header-rows: 1

   * - Commands
     - Checks
   * - Any command
     - Only to a rank that ``GEOMETRY.TWO_RANKS`` populates. Bring-up gives
       the model the number of populated ranks
   * - PRESB, PREAB
     - A bank still closing by auto-precharge keeps ``CWL + 8 + tWR`` after
       its WR and ``tRTP`` after its RD, as an open bank does. An explicit PRE
       to such a bank is a PRE to a closed bank
   * - REFSB, RFMSB
     - The eight banks of the index closed for ``T_RP``, ``T_RFCSB`` or
       ``T_RFMSB`` before the next ACT, REFSB or RFMSB to the index and before
       REFAB or RFMAB, ``T_REFSBRD`` before an ACT, REFSB or RFMSB to another
       index, every index refreshed once before any is refreshed again, RFMSB
       clearing the row counts of its index only
   * - Refresh debt
     - Per populated rank and bank index (a REFAB counts for all four), at
       least ``floor(T / floor(T_REFI / 4)) - POSTPONE_MAX`` refreshes and
       at most ``PULLIN_MAX + 1`` more than owed. T counts every cycle since
       scheduling began outside self-refresh, cycles with ``CTRL.ENABLE`` at 0
       included. The one refresh more allows for a switch to all-bank mode
   * - Refresh age
     - Per populated rank and bank index, no more than 9 x ``T_REFI`` between
       two refreshes, or from the start of scheduling to the first, counted in
       every cycle outside self-refresh, including cycles with ``CTRL.ENABLE``
       at 0. This is the DDR5 limit with 4 refreshes pulled in and 4 postponed
   * - PDE, SRE
     - Every bank of the rank closed for ``T_RP`` and out of its refresh
       (``T_RFCSB`` after a REFSB and ``T_RFMSB`` after an RFMSB of the rank),
       read data off the bus and write recovery met, every "any" row of the
       timing table
   * - PDX, SRX
     - Only from the matching state, after ``max(T_PD, T_CPDED)`` or
       ``max(T_CKSRE + T_CKSRX, T_CPDED)``, then ``T_XP`` or ``T_XS`` before
       any command. No other command reaches a rank in either state
   * - MRW
     - Every bank of the rank closed for ``T_RP``, ``T_RFCSB`` or ``T_RFMSB``
       after a REFSB or RFMSB of the rank, ``max(T_MRD, T_MRW)`` to the next
       command of the rank, MRW included
   * - ACT, limiter
     - With ``HAMMER_WINDOW`` and ``HAMMER_LIMIT`` set, at most
       ``HAMMER_LIMIT.ACTS`` activates to one bank group of a rank in the
       current and last eight sub-windows of ``SUB_CYCLES`` cycles, measured in
       DFI time less the shift of every replay before the activate, so that a
       copy counts at its original. The testbench sees the start of the
       sub-windows only through its own APB write, so the model keeps every
       alignment that the activates so far allow, one for the whole
       sub-channel, and fails when none is left. It starts again when
       scheduling begins or resumes
   * - Command list
     - List MRWs in entry and rank order with the entry's fields, the WAIT
       distances from the last appearance of the command before, the reset
       level changes no earlier than ``K`` cycles and no later than ``K + 4``
       cycles after the last MRW (plus each WAIT and replay shift in between),
       and no other command before the list is done. With an RCD model the
       checker takes the commands that reach the device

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
   * - ``dv/tests/test_top_err_cases.py``
     - A re-read corrected only at the retired device (logged with
       ``RETRIED`` and counted in ``RETRY_GOOD``), a poisoned line under
       erasure decoding, a marked device retired by software, and the latest
       candidate device taking the mark
   * - ``dv/tests/test_top_reread_batch.py``
     - A re-read inside a write batch, held until the batch has run
       ``BATCH_MIN`` column commands and issued soon after
   * - ``dv/tests/test_top_scrub_rate.py``
     - Scrub rates at ``INTERVAL`` 0, 1 and 2, a promoted scrubber beside
       port lines past the age cap, and a lone port read beside a flooding
       scrubber
   * - ``dv/tests/test_top_scrub_rows.py``
     - The walk bound at ``INTERVAL`` 1, and ``SCRUB_ROWS.LAST`` lowered to
       and then below the row in progress while the scrubber runs
   * - ``dv/tests/test_top_scrub_yield.py``
     - Full-line writes from four ports hold a write batch on two bank groups
       of sub-channel A while the scrubber runs at ``INTERVAL`` 4, with
       ``BATCH.WR_LOW`` at 0 and the batch limits at their largest. A scrub
       line that is not promoted presses only by its age, so no RD may issue
       on the sub-channel until the cap (400) has passed since the scrubber
       started, while B responses less WR commands show writes still queued.
       With ``PROMOTE`` at 1 and the cap at 4,000, the scrub line is starved
       from its admission and its RD must issue within one row opening, one
       turnaround and the command pipeline of the issue bound
   * - ``dv/tests/test_top_age_cap_zero.py``
     - A plain and an urgent line accepted on one edge by two idle ports. At
       ``AGE_CAP`` 512 the urgent line, admitted first and of the higher
       class, must be activated first, for reads and writes and all four port
       pairs. At 0 and 1 both lines are starved within a cycle or two of
       admission, so the pair is sent to two other rows of a bank held open by
       12 older reads, and the first ACT after them must be for the urgent
       line, which is then the oldest starved request. A read is granted in its
       first offered cycle, where it has waited 0 cycles, so this holds at
       every cap. A write offered while write admission is closed has waited
       1 cycle when it is granted, which is past a cap of 0, so at 0 the
       urgent write is checked only on the lower port. Pairs whose order is
       free (two closed banks at a small cap, a read beside a write, two
       sub-channels, one port) are logged and must complete
   * - ``dv/tests/test_top_strobes.py``
     - Register writes with partial byte strobes to ``LOG_STATUS``,
       ``INT_STATUS``, ``RETIRE``, ``MRW_CMD``, ``PERF_CTRL``, ``INIT_CTRL``
       and ``REGIONn_CFG``, each acting only in its strobed lanes. An
       ``MRW_CMD`` write that strobes only its unused lane issues nothing, and
       one that strobes any field lane issues the merged command
   * - ``dv/tests/test_top_trigger_strobes.py``
     - ``MRW_CMD`` written with each field lane alone, issuing the held
       fields of the other lanes, and with lane 2 alone, issuing nothing;
       ``PERF_CTRL`` and ``CTRL`` acting
       with lane 0 alone and ``CTRL`` written 0 without it; ``CFG_ERR`` and
       ``REPLAY_FAIL`` cleared only through lane 0; the clear word after an
       ALERT carrying ``REPLAY_CLEAR`` as a strobed write left it
   * - ``dv/tests/test_top_reset_alert.py``
     - ``dfi_alert_n`` low only during reset, and low on phase 0 or 3 of the
       first cycle after reset, ignored before the first command and not
       counted in ``REPLAY_ALERTS``
   * - ``dv/tests/test_top_reset_edges.py``
     - APB writes held across the end of reset, with the setup phase on each
       edge from two before the one that samples ``rst_n`` high to the first
       edge outside reset (a full write, a partial write, and secure and
       non-secure writes to ``T_RCD`` and ``RETIRE``). Each must complete at
       the third edge after the one that samples ``rst_n`` high, with
       ``PSLVERR`` only for the non-secure writes to the secure registers, and
       read back as applied once with its strobes. A parity error on the first
       command after reset (a list MRW, or the ACT of a held request) whose
       ALERT falls on phase 3 of that command's own cycle is replayed, and the
       list and the held traffic complete. An ALERT on phase 3 of the cycle
       before the first command is ignored and not counted in
       ``REPLAY_ALERTS``. ALERTs on the earlier phases of the first command's
       cycle are not tested
   * - ``dv/tests/test_top_reg_events.py``
     - A ``RETIRE`` write that strobes only lanes 2 and 3, every kind of
       refused region setting raising ``INT_STATUS.CFG_ERR`` and ``irq``, the
       bit set one cycle after ``REGIONn_STATUS`` first shows the verdict, a
       later ``CFG`` write discarding a verdict, static writes refused while
       enabled or stopping without ``CFG_ERR``, and partial strobes on one
       register of the main block and of the replay, error, initialization and
       counter windows. A register read returns the value of the cycle before
       its access phase, as ``POWER_STATUS`` around PDEs shows, and the test
       places the verdict by that latency
   * - ``dv/tests/test_top_region_queue.py``, random rewrites
     - Legal tiled settings (tile 4 by 4, pitch 32, 4,096 lines) written to
       the eight regions back to back, then one to four rewrites of random
       regions with 0 or 4,096 lines, 0 to 60 cycles apart, on seeds 4, 33,
       34, 35, 48 and 52 (``MDC_SEEDS``), each of which keeps ``DIV_BUSY`` at
       1 for more than 400 cycles. ``READY`` must read 0 until a region's
       last check ends and 1 after, with that setting's verdict in
       ``CFG_ERR``. Every rise of ``irq`` must come one cycle after a refused
       verdict first held, in a cycle that the status reads allow, and never
       after a discarded one. The test clears ``CFG_ERR`` at each rise. ``DIV_BUSY`` must be 1 while
       any check is pending and 0 once all have ended, and ``CTRL.ENABLE`` is
       refused with ``PSLVERR`` behind the queued checks. The busy cycles
       after the first write may not exceed 41 for each legal tiled write and
       3 for each other write before them, because every write starts one
       check and the checks run one after another
   * - ``dv/tests/test_top_region_queue.py``, every region rewritten
     - The same checks with each region rewritten as soon as its own check
       ends, four times, while the checks of the others are queued, the last
       rewrite of the odd regions refused, a queued check discarded in three
       rounds and ``CTRL.ENABLE`` tried in each. Its 46 writes keep
       ``DIV_BUSY`` at 1 for about 1,490 cycles
   * - ``dv/tests/test_top_same_cycle.py``
     - A ``CORR`` event in the cycle of the write that clears it, a log pop
       in the cycle of a new entry on an empty and on a full log, and a
       ``RETIRE`` write in the cycle a count reaches ``MARK_COUNT`` on the same
       slot, each with writes placed cycle by cycle around the meeting. The
       cycle of a log entry is not visible at the ports, so the pops must go
       first up to one cycle and after the entry from the next, at the same
       cycle on both logs, and no entry may be lost or repeated
   * - ``dv/tests/test_top_admission.py``
     - Full-line writes of ports 3, 1 and 0 to one line, held for its bank
       group past the age cap, must leave the data of port 0, the youngest,
       because the first class is admitted oldest first
   * - ``dv/tests/test_top_age_cap.py``
     - A plain and an urgent write to one line, held together until the block
       is enabled. With ``AGE_CAP`` at 1 the test finds the shortest hold after
       which the plain write goes first, and with ``AGE_CAP`` at 0 the plain
       write must go first after a hold one cycle shorter, and not two
   * - ``dv/tests/test_top_age_cap_change.py``
     - A read miss of sub-channel B is held for 1,200 cycles at ``AGE_CAP``
       65,535 by 12 queued read hits of another row of its bank, with refresh
       off. The cap is then lowered to 3, 0 and 64 in three rounds. The miss
       must reach its RD within ``W`` (640 cycles here) of the second cycle
       after the write and return within that plus ``CL`` and 21 cycles, and
       its bank must take no other column command from the fourth cycle after
       it passed the new cap until its RD
   * - ``dv/tests/test_top_age_cap_raise.py``
     - Bank 9 of sub-channel B holds a queued stream of row 40 hits, starved
       because a younger read of the same line waits on each, or admitted in
       the first class while ``ADMIT.OCC_CAP`` holds them at their ports. A
       miss to another row waits 60 cycles, ``AGE_CAP`` is lowered to 8, and
       65,535 is written at offsets 0 to 40 cycles later, one round each, so
       the raise lands on the miss's PRE and ACT. The starvation checker judges
       every command, and every request must complete
   * - ``test_top_age_cap_raise.random_cap_raises``
     - Seeds 1 to 6 of pool traffic on four ports, with ``AGE_CAP`` switched
       between 0 to 16 and 65,535 every 20 to 120 cycles and ``OCC_CAP`` and
       ``urgent`` changed now and then, checked against ``W`` and the device
       contents. These seeds did not place a PRE within 4 cycles of a raise
   * - ``test_top_age_cap_change.random_cap_changes``
     - Seeds 1 to 5 of four ports of random INCR bursts of up to 12 beats over
       the first 2,048 lines, 40 % of them to 12 hot lines, 12 in flight per
       port, with R ready low in 5 % of cycles, the scrubber at ``INTERVAL`` 4
       and all-bank refresh, for 5,000 cycles. Every 150 to 400 cycles
       ``SCHED``, ``PORT_WEIGHT``, ``ADMIT.OCC_CAP`` (1 to 64) and the
       ``urgent`` inputs change, with ``AGE_CAP`` one of 0, 1, 2, 3, 16, 64,
       512 and 65,535. ``a_starved_issues`` checks ``W`` (1,620 cycles here)
   * - ``dv/tests/test_top_admit_order.py``
     - A plain write of port 0 and an urgent write of port 1 to one line, sent
       together twice at each parity of the start cycle, must be admitted
       urgent first at both parities with ``AGE_CAP`` at 1, and with the cap
       at 0 plain first at exactly one parity, where their first offer meets a
       closed write admission
   * - ``dv/tests/test_top_admit_cap.py``
     - With ``ADMIT.OCC_CAP`` at 0, writes to every bank group must not
       complete within 2,000 cycles, and after the cap is raised every one must
       complete and read back. With the cap at 1, 24 writes to one bank group
       beside 8 to others must complete and read back
   * - ``dv/tests/test_top_spec_rules.py``
     - Resets of 1 to 6 edges in mid-traffic, inside a region check, inside
       the command list, while stopping and while ``MRW_CMD`` is busy: outputs
       low from the first edge in reset, no stale response, every register at
       its reset value, the first AXI transfer at the second edge and the first
       APB transfer at the third. Also four ports writing one line in one
       cycle, a read accepted one or two edges after the write's B, and a write
       starved by a younger read of its line, issued within its bound
   * - ``dv/tests/test_top_replay_power_entry.py``
     - ALERTs placed so that the replay freeze falls between the cycle in which
       a sleeping rank's PDE is allowed after its refresh and the PDE, with
       the 8-cycle entry bound counted outside the freeze
   * - ``dv/tests/test_top_scrub_walk.py``
     - The walk bound on a walk of 8,192 lines per sub-channel (row 0 of both
       ranks) at ``INTERVAL`` 1
   * - ``dv/tests/test_top_init_alert.py``
     - ALERTs on command-list MRWs right before a RESET entry and before a
       WAIT, with a 600-cycle reset pulse
   * - ``dv/tests/test_top_replay_power_down.py``
     - A replayed window of PDEs to every rank after replays of single
       power-down entries and exits
   * - ``dv/tests/test_top_replay_drain.py``
     - A failing first ALERT (``ALERT_LIMIT`` 1) under random INCR bursts of
       1 to 16 beats on four ports over 4,096 lines (seeds 1, 2, 3 and 13),
       and on an RD among reads that port 1 streams from open rows of
       sub-channel B. Every accepted burst must complete, in per-ID order.
       Every R beat and B that a port first presents in cycle ``A + 2`` or
       later, with ``A`` taken from ``dfi_alert_n``, must carry SLVERR with
       zero data, and one presented earlier must complete unchanged.
       ``irq``, enabled for ``REPLAY_FAIL`` only, must rise in cycle ``A + 2``.
       The same random bursts run again on seeds 5, 6 and 7 with ``RREADY``
       and ``BREADY`` of every port low in stretches of 1 to 8 cycles, about
       40 % of the time and nearly always from the bad command to ``A + 5``.
       The case fails unless at least one R beat and one B presented before
       ``A + 2`` are taken at or after it
   * - ``dv/tests/test_top_idle_close.py``
     - Lone reads and writes, and two reads of one row handshaken on one edge,
       over 12 banks of both ranks and sub-channels, with refresh off. Every
       idle PRE must come no earlier than one cycle after the timing rules
       allow it and four cycles after each write's acknowledgement (its WR plus
       ``K``). It must come no later than the later of these and four cycles
       after the last read's first R beat, plus two cycles for each other row
       command of the sub-channel and one for each other idle PRE from that
       cycle on. Because a read can leave before its first R beat, the bound is
       taken at every earlier start down to the return of its data. A later
       idle read of another row must pay ``T_RCD`` and ``CL`` and at most 20
       cycles. At ``T_WR`` 24 tCK and ``ALERT_LATENCY`` 64 the acknowledgement
       and not the write recovery sets the earliest PRE of a lone full write,
       so its bank must close in the fourth cycle after it. A partial
       write 20 cycles after a lone read of its row, and one alone to a closed
       bank, must take a merge RD without ``ap`` and its WR with no ACT or PRE
       of the bank between them. Seeds 1 to 3 of random reads and partial
       writes on two or three banks judge the last RD of a line before each WR
       of it, which must not carry ``ap``. With ``AUTO_PRECHARGE`` 0 no RD or
       WR carries ``ap`` and the next read is a row hit. Seeds 1 to 3 of random
       reads and writes with idle gaps must leave no bank open after each gap.
       Every RD or WR with ``ap`` is judged against the PRE that phase 2 of its
       cycle would allow
   * - ``dv/tests/test_top_idle_close_refresh.py``
     - The close of idle rows beside refresh, refresh management, power-down,
       self-refresh, same-bank refresh, ``AGE_CAP`` 0, ALERT replays through the
       RCD model and a stop and resume, at ``T_REFI`` 2000 tCK. Seed 2 runs at
       6000 tCK without power timers, pull-in or refresh management, so that
       mostly the close itself empties its banks. Seeds 1 to 4 of random reads
       and full and partial writes must leave no bank of an active
       rank open once an idle gap passes the later of the timing rules and the
       frees, plus one cycle per open bank, ``C_refresh``, 16 cycles for power
       commands and each freeze. Directed cases end a gap as a refresh of the
       rank becomes owed (``PULLIN_MAX`` 0) or forced (``POSTPONE_MAX`` 0), sweep
       ``PD_IDLE`` from 4 to 17 and ``SR_IDLE`` 9 and 12 across the close of a
       lone read or write with ``T_RAS`` 160 tCK, and at ``L`` 64 put the ALERT
       on the ACT, RD, WR or PRE of a lone access, or on the ACT of a second read
       so that the freeze begins from 20 cycles before to 3 cycles after the
       close. No PRE may reach a bank with no request waiting while the refresh
       of its rank or bank index is forced (from 6 cycles after the interval
       end, 2 more per self-refresh stay and each freeze) or between the PREAB
       before a power entry and the exit. That PREAB must find a bank open, and
       no PRE may come before the data of the bank's last RD
   * - ``dv/tests/test_top_replay_late_data.py``
     - A failing ALERT in the cycle of a delivered RD of sub-channel B or up
       to two cycles after it, at ``L`` 1, 4 and 16, beside partial writes,
       corrected lines, re-reads, scrub lines, urgency and power-down. The
       PHY returns the data of that read after cycle ``A``, which no checker
       may flag, and every request must complete with SLVERR and no
       uncorrectable error counted
   * - ``dv/tests/test_top_cover_replay.py``
     - ALERTs on PRESB, REFSB, RFMSB and PRE in same-bank refresh mode and on
       PREAB, REFAB and RFMAB in all-bank mode, under hammering and mixed
       traffic
   * - ``dv/tests/test_top_cover_admit.py``
     - Port lines admitted by weight beside a scrubber with promotion off,
       which takes only the slots left idle
   * - ``dv/tests/test_top_cover_init.py``
     - A command list with WAIT entries of 0 cycles between its MRWs, checked
       by the list checker
   * - ``dv/tests/test_top_phase.py``
     - DFI data timing at every phase offset of CL and CWL, and partial
       writes at odd offsets
   * - ``dv/tests/test_top_ccd_s.py``
     - Sixty-four lines in one open row of every bank group of rank 0, written
       and then read back over the four ports with ``T_CCD_S`` from 9 to 16
       tCK and ``T_CCD_L`` of at least 12. The device model checks tCCD_S on
       every pair of column commands in other bank groups, and each direction
       must show at least 16 such pairs
   * - ``dv/tests/test_top_policy.py``
     - An idle rank refreshed on time, the row cycle when it is longer than
       tRAS plus tRP, and starved reads and writes beside write streams
   * - ``dv/tests/test_top_starved.py``
     - A write miss past the age cap beside a read stream to another row of
       its bank, and a read miss past the age cap while read and write hits
       keep its bank's row open, with a younger miss to a third row. Every
       precharge, auto-precharge and activate of the bank is judged against
       the entries past the age cap, and every request must reach its column
       command. Two more cases starve a miss in each of two open banks, the
       second one younger than the first, once for writes and once for reads.
       Neither bank may take a column command of that direction to its open
       row from the fourth cycle after its miss passed the age cap until the
       miss issues
   * - ``dv/tests/test_top_writeback_stream.py``
     - A device stuck on every read of one rank and never retired, read by
       three ports at full rate while the fourth writes one line at a time.
       Every read is corrected and written back as the next access to its
       line, and every write completes within the completion bound over 20,600
       cycles. With six reads in flight per port and an urgent writer, no write
       waits more than 16 cycles beyond an idle write. A third case makes the
       corrected lines meet write read-outs at every change from reads to
       writes (batches of 8, two cycles of added read data delay, a port
       keeping 12 writes queued, reads held while 16 write-backs are owed), so
       that write admission stays closed until a turn while corrected lines
       wait in the store. The urgent writer must again wait no more than 16
       cycles beyond an idle write. The test counts the writes that waited 8
       or more, which only a turn can admit, but it cannot see whether a
       corrected line waited beside that turn
   * - ``dv/tests/test_top_pipeline_cases.py``
     - With one-cycle row timing, misses and a hit of one bank at every offset,
       forced refreshes under row misses in both modes, ALERTs around an ACT or
       PRE, the oldest request past the age cap against younger hits of its
       bank, a refresh-management block raised while a third row waits (also
       across an ALERT), and a full queue refilled from four ports after each
       free
   * - ``dv/tests/test_top_pipeline_review.py``
     - One case per finding RP-1 to RP-8 of the design review: one PRE for a
       miss, forced precharges at a batch turn, the oldest request beside ACTs
       of its bank group and forced same-bank refreshes, the same-group ACT
       distance for four values of ``T_RRD_L``, the merge-line exception, ALERTs
       while entries pass the age cap, a first-class line beside a starved hit,
       and a younger write starving a read hit. Two more cases measure the ACT
       distance across four bank groups of a rank for three values of
       ``T_RRD_S``, and check that a write to a closed bank is activated during
       a read batch
   * - ``dv/tests/test_top_pick_review.py``
     - One case per finding PK-1 to PK-5 and per case of the pick-stage
       review: two misses, a hit and a neighbour of one bank at every offset
       with one-cycle row timing, forced and pulled-in refreshes meeting the
       pipe, ALERTs on sub-channel B at every offset from commands of
       sub-channel A, the oldest request beside a steady stream of ACTs of its
       rank, refresh-management and limiter blocks, a line admitted while a
       starved write waits for its closed bank, hits and partial writes
       closed under them by PRE, PREAB and PRESB, a head that finds every merge
       line held, misses to every bank of one rank, and run-time MRWs under
       hits. Every case counts the column commands that reach the DRAM per
       line against the requests sent (one per read or full write, two per
       partial write). The replay case also checks that nothing new is shown
       in ``A + 3 + S`` and no ACT or PRE in ``A + 4 + S``, and the bound cases
       that a column command follows within ``W`` of every cycle in which a
       request is past the age cap
   * - ``dv/tests/test_top_firewall.py``
     - The window rule on every port (overlapping, empty and disabled windows,
       the first and last page, each default, the four access kinds), refused
       bursts between allowed ones of the same IDs, a refused write with W
       before AW, exclusive, illegal, 256-beat and beyond-capacity bursts on
       refused pages, a partial write to a write-only page, idle latency under
       covering windows, back-to-back bursts across commits
   * - ``dv/tests/test_top_firewall_review.py``
     - FW-1 to FW-5: allowed reads held in staging or a stopped queue and a
       write with held W beats across a refusing commit, settled at the commit
       edge, non-secure writes to every secure register and a remap attempt, a
       reset in mid-traffic with a secure-only ``fw_default``, each lock, the
       record clear, the secure interrupt and its strobes
   * - ``dv/tests/test_top_firewall_random.py``
     - Random windows, defaults and commits under secure and non-secure
       traffic on four ports with slowed response channels (seed 4301),
       checked by the firewall reference model
   * - ``dv/tests/test_top_firewall_saturate.py``
     - The refusal count of one port driven past 65,535 by single-beat refused
       reads and writes side by side (65,609 refusals in 33,275 cycles), with
       exact counts at 65,534 and 65,535 and after 64 more, five refusals
       counted on a second port and none on the two ports with allowed
       traffic, ``OVERFLOW`` set by a refusal while the record is valid and
       not by the saturated count, and counting again after the counts are
       cleared
   * - ``dv/tests/test_top_firewall_record.py``
     - Refusals of every port, or of two ports in both directions, handshaken
       in one cycle (24 trials): the record holds exactly one of them with
       ``OVERFLOW`` set. A refusal answered before the next ones are
       handshaken stays recorded, although its port is the highest. Which
       refusal the record keeps when several reach it in one cycle is not
       checked, because a refusal may reach it at any edge up to its response
   * - ``dv/tests/test_top_starved_cases.py``
     - Writes queued one per bank behind a long read batch and kept there by a
       stop for twice the age cap, while lines of other rows of their banks
       wait at the ports with ``ADMIT.OCC_CAP`` at 0. After the cap is raised
       and the block resumes, the held lines are admitted in the first class,
       so they and the queued writes are starved, and the rules are judged
       for both. In the second case each held read is followed by a write to
       its line, and the oldest queued write of each sub-channel must keep its
       row
   * - ``dv/tests/test_top_oldest_claim.py``
     - A write to bank B is queued at the start of a long read batch with an
       age cap of 64, and reads of two other rows of B follow once the write
       is starved. A read stream to another bank keeps the batch running, and
       a tRP of 800 tCK keeps B closed after the write's PRE, so the reads
       pass the cap while B is closed and again while it is open at the
       write's row. In each of 6 rounds, from the fourth cycle after the write
       became the oldest starved request until its WR, no PRE may close its
       row and no ACT may open another row of B. The younger starved reads
       must be seen waiting in each of the two bank states in some round
   * - ``dv/tests/test_top_starved_bound.py``
     - Four ports of random one- and two-beat bursts over 2^20 lines for
       2,500 cycles, 16 in flight per port, with all-bank refresh, ``RAA``
       ``MANAGE`` 2 and ``BLOCK`` 4 and ``RAA_DECREMENT`` 1 at the reset
       timings. ``OldestBound`` checks ``W`` (1,620 cycles here) at the ports,
       and every ACT is checked against the block threshold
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
       forced REFSB; switches between all-bank and same-bank refresh with
       refreshes owed; power-down and self-refresh in same-bank mode; a
       disable longer than the postponement, with every rank in self-refresh
       until the re-enable, and short disables repeated; a busy bank index
       holding the idle ones back by at most ``POSTPONE_MAX - 1`` intervals
   * - ``dv/tests/test_top_close_beside_write.py``
     - Same-bank refresh at ``T_REFI`` 600 tCK with ``POSTPONE_MAX`` and
       ``PULLIN_MAX`` 4 pulls REFSBs in beside bursts of 4 to 12 partial writes
       per port to one rank and bank index, with idle gaps of 20 to 140
       cycles, and auto-precharge off and on. The re-read cases add 40 %
       reads and make the next read of half the lines uncorrectable, so that
       re-reads and the writes of read-modify-writes become ready in place.
       The device model checks tWR and tRTP at every PRESB, and each case must
       see a PRESB within 200 tCK of a column command to one of its banks
   * - ``dv/tests/test_top_one_rank_refresh.py``
     - One rank with 16 row bits and ``T_REFI`` 4000 tCK, 1,500 cycles of
       random lines over the capacity, a stop of 12,000 to 16,000 cycles and a
       resume with more traffic. Rank 1 must receive no command, and no rank
       any command while stopped
   * - ``dv/tests/test_top_geometry_stop.py``
     - Two ranks with traffic, a stop that clears ``GEOMETRY.TWO_RANKS``, a
       resume with one-rank traffic over several refresh intervals, and a
       second stop that sets it again. Rank 1 must receive no command while it
       is absent, leave self-refresh with SRX before any other command after
       its return, and keep the refresh bound with the debt it carried.
       A second case activates one row of rank 1 across the removal and the
       return, which must never pass ``RAA.BLOCK`` activates between
       refresh-management commands, and a third adds rank 1 while stopped.
       Every line written is read back
   * - ``dv/tests/test_top_debt_change.py``
     - ``T_REFI`` 800 tCK with ``T_RFC`` 160 and ``T_RFCSB`` 40. Two cases
       postpone refreshes with ``POSTPONE_MAX`` 6 under 2,500 cycles of random
       lines, in all-bank and in same-bank mode, then stop and write
       ``POSTPONE_MAX`` 1, below the carried debt. A third pulls refreshes in
       with ``PULLIN_MAX`` 8 over 1,200 idle cycles, stops and writes
       ``PULLIN_MAX`` 1. After the resume the device model keeps the old limit
       until the forced refreshes or the intervals can have caught up, and the
       new one from then on. Every refresh after the resume must leave the
       debt within the new ``PULLIN_MAX``
   * - ``dv/tests/test_top_postpone_lowered.py``
     - ``T_REFI`` 2,036 tCK with ``POSTPONE_MAX`` 15 and ``PULLIN_MAX`` 0, in
       all-bank and in same-bank mode. Four ports send random bursts of 1 to
       8 beats over the capacity, ten in flight per port, reads of any size
       and alignment and writes of whole lines. After 8,653 cycles, with a
       debt of 14 in every rank in all-bank mode, a stop writes
       ``POSTPONE_MAX`` 0 and the traffic goes on after the resume. No checker
       may fire and every burst must complete within the completion bound.
       ``LoweredLimit`` marks the cycles in which a rank owes the forced
       refreshes, and ``OldestBound`` and ``a_starved_issues`` leave a wait
       across them out of ``W``. In same-bank mode the test holds such waits
       to ``W`` as well. The coverage build shows only the top's ports, so
       there ``LoweredLimit`` marks every cycle from the write that lowers the
       limit, and the debts before the stop are not checked, while
       ``a_starved_issues`` stays exact
   * - ``dv/tests/test_top_power.py``
     - Power-down and self-refresh under traffic that starts and stops, on one
       rank and both, with the counters compared afterwards; an idle rank
       sleeping on time beside steady traffic to the other; a refresh due in
       power-down; debt carried through self-refresh; reads meeting a
       power-down entry; reset in self-refresh and an access in the first
       cycle after it; PDE, SRE and run-time MRW right after REFSB and RFMSB;
       pull-in of an idle rank only until the power unit takes it, and one
       refresh per wake-up
   * - ``dv/tests/test_top_disable.py``
     - ``CTRL.ENABLE`` cleared for several refresh intervals under load, in
       power-down with a switch of the refresh mode, and while a bank is
       blocked; ``STATUS.STOPPING`` and static writes refused during the stop,
       every rank in self-refresh, nothing issued while stopped, and the
       longest stretch without a refresh outside self-refresh
   * - ``dv/tests/test_top_power_order.py``
     - An idle rank with ``PULLIN_MAX`` 4 takes at most one refresh before its
       power-down entry, which follows within 8 cycles of its timing
   * - ``dv/tests/test_top_init.py``
     - A DDR5 bring-up list with the list checker, refusals while it runs, a
       one-rank list, an illegal entry and a list without DONE, run-time MRW
       under traffic and to sleeping ranks, reset pulses as long as their
       WAIT entries
   * - ``dv/tests/test_top_list_disable.py``
     - A list of MRW, WAIT, MRW, MRW and DONE, each MRW to both ranks and
       sub-channels, with ``CTRL.ENABLE`` cleared for 400 cycles after its
       first MRW and again inside its third entry. While ``STATUS.RUNNING`` is
       0 the list must stay busy with no DFI command from the fifth cycle
       after the clearing write, and it must then go on where it stopped,
       issue each of the 12 MRWs once and end with DONE. A second case writes
       ``MRW_CMD`` to both ranks and sub-channels under traffic and stops the
       block at once. Each rank must take exactly one MRW, before its SRE, and
       no rank may leave self-refresh until the resume
   * - ``dv/tests/test_top_replay_power.py``
     - ALERTs on PDE, PDX, SRE and SRX, on a window holding the PDEs or SREs
       of every rank, on run-time MRWs under traffic and to a rank in
       self-refresh, and on list MRWs followed by another MRW, a WAIT or a
       RESET entry, with the power state compared to ``POWER_STATUS``
       afterwards; a failed replay on a list MRW; a read that wakes a rank
       from power-down during a replay freeze, with the exit bound counted
       outside the freeze; ALERTs on activates to one
       bank group with the limiter at 3 activates in sub-windows of 4 cycles,
       ``L`` of 64, ``CL`` 123 and ``CWL`` 16
   * - ``dv/tests/test_top_alert_sweep.py``
     - A run without a fault, then one reset round per offset, places an
       ALERT in each cycle from 9 before to 3 after a run-time MRW under
       traffic and the PDE and PDX of a rank at ``PD_IDLE`` 16, and from 6
       before to 5 after the first WR after a RD in a chained 4 KB read and
       write of one port and row. Each round checks the data, the device's
       timing rules, the replay rules, exactly one MRW or one PDE and PDX,
       and that no power command or MRW shows in ``A + 1 + S`` to
       ``A + 3 + S``
   * - ``dv/tests/test_top_freeze_power.py``
     - Bad parity on a PDX or SRX of sub-channel B while a read for a sleeping
       rank of sub-channel A follows 0 to 24 cycles later, on a sub-channel B
       command 0 to 9 cycles after the PREAB of a run-time MRW to a rank with
       queued traffic, and on the SRX of each rank in turn as scheduling
       resumes with reads queued for every rank. An exit or MRW of another
       rank raised just before or in the freeze is held through it, and the
       device model checks tXP, tXS, tMRD and tMRW before the next command of
       its rank. Each case must hold such a command through at least one
       freeze
   * - ``dv/tests/test_top_hold_freeze.py``
     - Same-bank refresh at ``T_REFI`` 2000 tCK pulls REFSBs in on every idle
       rank. ``PD_IDLE`` (17 to 20, one value per reset) is written 16 cycles
       after the enable, a read for rank 0 of sub-channel B follows 25 cycles
       later, and the first PDE of sub-channel B gets bad parity. The REFSB
       chosen just before the power unit takes the rank is held through the
       freeze and must show in ``A + 2 + S``, with nothing new in
       ``A + 3 + S``
   * - ``dv/tests/test_top_disable_in_freeze.py``
     - Two ranks with same-bank refresh, ``RAA`` thresholds 8 and 16, a
       command list at bring-up, random lines on four ports and one stop and
       resume. An ACT then gets bad parity, and the write that clears
       ``CTRL.ENABLE`` has its access phase in each cycle from ``A`` to
       ``A + 2 + S`` in turn. Two more cases draw the faulted command kind
       and the write's cycle at random. The commands chosen before the write
       issue, no ACT, RD or WR follows them after ``A + 2 + S`` or the fourth
       cycle after the write, and every rank enters self-refresh once and
       leaves it at the resume. The sweep must hold commands of both
       sub-channels through at least one freeze that the write precedes
   * - ``dv/tests/test_top_starved_freeze_act.py``
     - An ALERT at a latency of 64 tCK on the ACT of a read in another bank
       is placed so that the ACT of an urgent read X to a closed bank is held
       through the freeze (the lead of the fault is stepped over 5 values).
       A read E of another row of that bank waits, and a write to the line of
       E is admitted in the frozen cycles, at least 4 cycles before the held
       ACT shows in ``A + 2 + S``. E is then starved, and the ACT is legal
       only because the frozen cycles are not counted. One lead must hold the
       ACT of X, with the admission bounded by the write's AW and B
   * - ``dv/tests/test_top_starved_freeze_close.py``
     - With ``SCHED.AGE_CAP`` 0, auto-precharge on, ``T_RAS`` 40 tCK and
       ``T_CL`` 56 tCK, an ALERT at a latency of 64 tCK on the ACT of a read
       of sub-channel B is placed so that the RD with auto-precharge of a read
       W1 is held through a freeze of 24 cycles (the lead of the fault is
       stepped over 7 values). A read, or a full write, E to another line of
       W1's row is sent at the ALERT and admitted in the frozen cycles, at
       least 5 cycles before the held RD shows in ``A + 2 + S``. E is then
       starved, and closing its row is legal only because the frozen cycles
       are not counted. One lead must hold the RD of W1 with auto-precharge
   * - ``dv/tests/test_top_starved_freeze_random.py``
     - Four ports send single-line reads, full writes and partial writes to
       256 lines in row 0 of 32 banks, with 16 hot lines, while the scrubber
       walks row 0 and is promoted. Stored single-device faults force
       write-backs, and transient two-device faults force re-reads.
       ``AUTO_PRECHARGE`` is on, ``ADMIT.OCC_CAP`` moves between 1 and 8, the
       ``urgent`` inputs change. Random parity errors, with an ALERT latency
       drawn from 40 to 64 tCK, give each of seeds 10, 13, 15 and 18 between
       27 and 31 replays with ``S`` of 15 to 19 cycles. Every replay is logged with
       ``A``, ``S`` and the command held through the freeze. Each seed must
       hold a column command with auto-precharge or an ACT through some
       freeze, and a bank closed by a held auto-precharge must be opened
       again within 64 cycles. On each seed, a starved-request checker that
       counts the frozen cycles fires on a held auto-precharge, one edge
       after ``A + 2 + S``
   * - ``dv/tests/test_top_regs.py``
     - Every register after reset, random writes with random strobes and
       read-back of every writable field, static registers refused while
       enabled (``REPLAY_CFG`` and ``REPLAY_CLEAR`` with all 16 strobe
       patterns), unmapped and unaligned addresses refused
   * - ``dv/tests/test_top_counters_reset.py``
     - Every performance counter read from a snapshot taken with no ``CLEAR``
       after reset, against the monitors
   * - ``dv/tests/test_top_counters.py``
     - ``PERF_CTRL.FREEZE``, ``CLEAR`` and ``SNAPSHOT`` alone, together and
       with partial strobes, a snapshot read again while the counters run,
       and ``LIMIT``, ``REPLAY``, ``RD_LINES`` and ``WR_LINES`` against the
       testbench's own counts of limiter stalls, replays and burst lines.
       ``test_top_counters_latency.py`` holds a read past the saturation of
       ``LAT_MAX``
   * - ``dv/tests/test_perf.py``
     - The four stated performance targets, with a same-bank line beside the
       tiled and random ones, utilization, turnarounds and latency checked
       against the performance counters, and the wake-up latency from
       power-down and self-refresh. A run fails when the tiled utilization
       with all-bank refresh is below 85 % or measured over fewer than 20,000
       cycles (``MDC_PERF_CYCLES``), the random utilization below 65 %, the
       worst idle read of any kind more than 20 cycles beyond the device's
       own latency, or the ALERT resume later than 64 cycles. The same-bank
       figures are reported only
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
       the same-bank refresh rules, their distances to power entry and MRW,
       and the spaced-activate bit
   * - ``dv/unit/refresh``
     - Refresh debt per rank and bank index in both modes, the same-bank
       round, activation counters and the limiter against a model, with
       replay freezes of the limiter's sub-window timer, and a stop that
       parks a debt of 6 under ``POSTPONE_MAX`` 8 and lowers the limit to 2,
       after which the debt reaches 8 before the first forced REFAB
   * - ``dv/unit/replay``
     - The replay unit against a cycle model of the ALERT replay rules, with an
       RCD model that checks every command reaches the devices once and in
       order: ALERT on every phase and at the largest latency, ALERT on a
       replayed command, random ALERTs, failed replays, write acknowledgement
       ages, read rollback depths, and the registers, whose static ones the
       unit flags but never refuses itself
   * - ``dv/unit/subch``
     - One sub-channel engine, with its four admission lanes driven directly
       and the PHY and device models on its DFI: random mixes, row hits, bank
       conflicts, refresh under load, reads after writes and merges, and
       resets in mid-traffic. Every returned line must come at least two
       cycles after the one before. A replay is failed with reads of one port
       in flight, and every read held then or admitted later must complete. A
       read admitted at ``AGE_CAP`` 65,535 is held with the engine disabled.
       Its starved flag must follow a lowered, a raised and a just-larger cap
       from the cycle after the queue first sees each, and with the cap left at
       65,535 it must be clear at age 65,535 and set at 65,536. With ``T_RAS``
       at 400 tCK, a bank left open with no queued request must take its PRE
       exactly one cycle after ``T_RAS``, ``T_RTP`` or the write recovery
       allows it, and never while a hit admitted to it in an earlier cycle
       waits. A read admitted in each of the four cycles before that PRE keeps
       the row open, five banks left open together, the lowest bank of rank 0
       among them, all close, and with ``AUTO_PRECHARGE`` 0 the rows stay open
       until a miss. An owed or forced all-bank refresh and a forced same-bank
       refresh close the bank instead of the PRE. A power-down timer swept
       across the PRE gives either the PRE or the entry's PREAB, never a PRE
       to a rank that the power unit holds. A freeze that starts in the cycle
       of the PRE holds it to the cycle after the freeze, and one that starts
       up to 5 cycles earlier delays it by the frozen cycles or to the third or
       fourth cycle after the freeze, whichever is later
   * - ``dv/unit/starved_sva``
     - The starved-request checker alone, driven cycle by cycle as the queue
       and scheduler would. A write with auto-precharge and an ACT held
       through freezes of 8 to 20 cycles must give no verdict when the
       request they would harm was admitted in the freeze, first class or at
       an age cap of 0. The same commands issued late without a freeze must
       give ``a_starved_row_not_auto_closed`` and ``a_starved_bank_kept``
       exactly once. A request whose age passes the cap inside a freeze
       must keep its bank against a request starved by its class, and an
       ACT of another row of its bank must be flagged in ``A + 5 + S`` and
       not in ``A + 4 + S``. The cases that must fire run with the checker's
       assertions off, so that the simulator does not end the run, and read
       the fault register that the assertions test
   * - ``dv/unit/progress_sva``
     - The issue-bound checker alone. A wait of the oldest request of more
       than ``W`` counted cycles, with a freeze, a disable and power-down and
       self-refresh settings in the middle, must be flagged on counted cycle
       ``W + 1``, and a wait of exactly ``W`` counted cycles with 120
       uncounted cycles in it must not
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

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` and then
``test_top_basic`` with every property module bound into the design. Each
proof takes one unit at a small size, drives its inputs freely within the
rules of its neighbours and follows one symbolic entry, line, ID or bank
through it. A proof that fails, ends undecided or leaves a cover point
unreached fails the target.

.. list-table::
   :header-rows: 1

   * - Job
     - What it proves
   * - ``mdc_port_fifo``
     - Port FIFO order, flags and depth
   * - ``mdc_wdb``
     - Write data buffer contents at egress, line ownership, the one-cycle
       wait of a parked admission, the mask RAM's same-word rule and the
       16-cycle bound on closed write admission under the data-bus load limit
   * - ``mdc_replay``
     - ALERT replay order and the replay buffer
   * - ``mdc_txq``
     - Same-line order in the transaction queue, entry and merge-line
       ownership and the free list
   * - ``mdc_port_rob``
     - Per-ID order of R bursts, whole bursts
   * - ``mdc_port_write``
     - Per-ID order of B, B after the burst's lines are admitted, staging-line
       ownership
   * - ``mdc_refresh``
     - At most ``RAA.BLOCK`` activates to a bank between refresh-management
       commands, and the limiter's activate rate
   * - ``mdc_progress``
     - The oldest queue entry issues within the bound of Starved requests once
       it passes the age cap, with 4 entries
   * - ``mdc_port_firewall``
     - Each burst gets the verdict of the setting in the cycle after its
       handshake, no line or staging line of a refused burst goes on, and the
       settled status is exact, with 2 windows

Sizes, depths, assumptions, run times and what the proofs leave out are in
``dv/formal/README.rst``. The properties are written twice in each property
module, as immediate assertions for the proof and as concurrent assertions for
the simulator, where the proof's assumptions become assertions on the
neighbouring units.

Planted faults
--------------

``dv/mutants.csv`` holds one-line faults drawn with shuf by
``scripts/mutants.py``. These are deliberate test bugs. Each is applied to a
copy of the tree under ``build/mutants``, never to the RTL. A row gives the
file, line, operator, old and new text, the unit whose share it is (column
``test``) and the test cases that must catch it (column ``cases``, written as
``module.case``). The cases were chosen from what the fault breaks in the
specification, before the row was run. A row of a unit with a testbench of its
own can leave ``cases`` empty, and its whole unit testbench then runs.

The first draw took 30 rows across the units. Later draws with ``--files``,
``--match`` and ``--per-file`` added rows on the units that no earlier draw had
reached (rows 34 to 51 on the replay, error-manager, power, initialization,
refresh, timing and counter units, and rows 84 to 87 on the files that held no
row) and on logic that was added or changed (the other rows from 52 on). Row 68
was added by hand as the read twin of row 21. Rows 110 and 111 were added by
hand for two mends, with operators outside the draw's list. Row 110 lets a
forced completion after a failed replay follow the line before in the next
cycle, and row 111 compares queued ages with the largest cap instead of the
present one. Rows 112 to 114 were added by hand on the SLVERR answer of the
AXI port after a failed replay. Row 112 gives R its SLVERR one cycle late, and
rows 113 and 114 let the failure change an R beat or a B that is already
waiting for ``READY``. Rows 115 to 120 were drawn on the closing of idle rows in
``mdc_sched.sv`` and ``mdc_sched_bank.sv`` with ``--per-file 6``, because each
file already held three rows, and row 116 is proved equivalent by
``make mutant-equiv-116``. The draw finds the line of every
row by its text. Where a row names a repeated line without an occurrence, it
skips every copy of that line, and it never draws a line whose text and
occurrence a row already holds. Row 70 repeats row 54 on the same line with
the same fault, because the draw that added it compared line numbers and the
line of row 54 had moved.

A row leaves the table only when its line is gone or its fault does not build.
Rows 2, 9, 12 and 22 of the first draw left the table for one of these
reasons and were replaced by a later draw, and rows 35, 37, 40, 48, 62, 64 to
67, 80 and 81 left because their lines were removed. Rows 6, 79 and 101 name
their lines as reformatting and later RTL changes rewrote them. The table has
105 rows.

Running the rows
~~~~~~~~~~~~~~~~

``make mutants-check`` runs every row in CI. Each row is a make job of its own
(``make mutant-N``), so the rows share the make pool with the tests. A job
copies the tree, applies the row and runs all of the row's cases in one
simulation, so the mutated copy is built once. The run is stopped at the first
failed case or failed concurrent assertion. Either counts as a kill, and so
does the completion watchdog of the testbench, which fails its case. A copy
that does not build, a named case that does not run, and a run that reaches the
wall-clock limit of 900 s all fail the check and never count as a kill. A row
that names a case listed in ``dv/known_failures.txt`` is an error in the
table, and so is a row with no case outside the units with testbenches of their
own. A whole unit testbench runs without its listed cases. At most two rows can
carry a waiver.

You can run the share of some units with, for example,
``make mutants-check MUTANT_TESTS=power,errors``, or a few rows with
``python3 scripts/mutants.py run --ids 19,32``. ``python3 scripts/mutants.py
check --no-run`` reads the last results again, and ``python3 scripts/mutants.py
check --lines`` runs nothing and only checks that every row finds its line and
names cases that exist.

Results
~~~~~~~

The CI run (see CI time) ran all 105 rows with ``make mutants-check`` and
passed. Every row was killed except row 18, which survives under its waiver,
and rows 25, 57, 92, 103 and 116, which are proved equivalent
(``make mutant-equiv-N``, see ``dv/formal/README.rst``). The rows took 1,588 s
of simulation.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Reason for the waiver
   * - 18
     - Reset value of the queue's count of issuable writes
     - The count is rebuilt every cycle and no entry is queued in the first
       cycle after reset

Row 25 (reset value of the scheduler's new-line rank register) is equivalent
because the register is read only while its valid flag is set, which resets
to 0.

A few rows need a test that was written for them:

* Row 87 marks every scrub line first class, which makes it starved from its
  admission. The other scrub and admission tests never keep admission busy, so
  they do not see it. ``test_top_scrub_yield`` holds a write batch while the
  scrubber runs, and under the fault the first scrub read comes after 19
  cycles instead of after the 400-cycle cap.
* Row 73 makes a port line first class once its age equals ``AGE_CAP`` instead
  of once it exceeds it. For every cap from 1 up this is the design at a cap
  one lower, and at a cap of 0 it changes nothing, so only a comparison with a
  cap of 0 shows it at the ports. ``test_top_age_cap.cap_counts_whole_cycles``
  finds the shortest hold after which a plain write goes ahead of an urgent
  write to the same line with the cap at 1, and requires the switch exactly
  one cycle earlier with the cap at 0.
* Row 79 turns a batch at once when it has row hits that can issue and the
  oldest starved request is of the other direction, and keeps a batch without
  such hits running. ``test_top_policy.reads_progress_beside_write_streams``
  sees reads wait 2,024 tCK beside write streams where the batch cycle limit
  allows 416.
* Row 19 holds the rank membership of an entry at 1 for every rank in its
  admission cycle, so each admission to one rank makes the other rank look
  busy for a cycle. With steady admissions to rank 0, the idle count of rank 1
  is cleared every few cycles and never reaches ``SR_IDLE``, so in
  ``test_top_power.idle_rank_sleeps_beside_steady_traffic`` rank 1 enters no
  self-refresh.
* Rows 49 to 51 are caught by
  ``test_top_counters_reset.counts_from_reset_without_clear``, which takes a
  snapshot with no ``CLEAR`` after reset and compares every counter with the
  monitors.

Rows 82 and 83 are caught first by the port checker's quiet-reset property.
Without that property their cases still catch them, row 82 by the staging-room
property and the completion watchdog and row 83 by wrong read data.

CI time
~~~~~~~

``.ci/run`` ran from a clean clone with an empty home folder on the 8-core
machine, on the RTL and tests of this tree, with 105 planted-fault rows. It
took 3,444 s (57 min 24 s) and ended with status 0, with every test, proof,
coverage run and planted-fault row passed, on a machine with nothing else
running. That is above the requirement of about 30 minutes. The 108 coverage
runs add up to 5,849 s and the planted-fault rows to 1,588 s. The sum of the
simulations of ``make test`` was not taken for this run. The coverage runs
repeat every simulation of ``make test``, and
the scrub walk, the tiled and random targets and the top-level coverage build
take the longest.

The starved-request checker (``mdc_sched_starved_sva``) costs about 2 % of
processor time. On ``make top-test_top_scrub_walk`` the run, compile included,
took 303 s of processor time with it and 298 s without it. Both runs shared
the 8-core machine with other work, so their wall times (1,050 s and 869 s for
the case) say little about the checker.

To keep the pool busy to the end, ``make test`` starts the longest jobs first
(``LONG_FIRST`` in the Makefile), and the longest modules run as parts. Each
case named in ``SPLIT_<module>`` is a make job of its own
(``make part-<module>.<case>``), and one more job runs every other case of the
module, so a case added later still runs. ``make formal`` runs each proof as
its own job. The longest jobs are these:

.. list-table::
   :header-rows: 1

   * - Job
     - Make target
     - Time (s)
   * - Tiled fetch, all-bank and same-bank refresh
     - ``make perf-tile``
     - 890
   * - Random reads and writes, both refresh modes
     - ``make perf-random``
     - 783
   * - Scrub walk with ``SCRUB_ROWS.LAST`` lowered
     - ``make top-test_top_scrub_rows``
     - 658
   * - Same-bank refresh under tiled and random traffic
     - ``make part-test_top_refresh_sb.same_bank_under_tiled_and_random_traffic``
     - 367
   * - ALERT to replay at four settings
     - ``make perf-alert``
     - 362
   * - Replay module, the cases not split out
     - ``make part-test_top_replay.rest``
     - 320
   * - Proof of the write data buffer
     - ``make formal-mdc_wdb``
     - 306

``make perf-tile`` and ``make perf-random`` each run two simulations, one
20,000-cycle window with all-bank refresh, which the target is measured on,
and one with same-bank refresh. Their times in the table are from earlier
runs, in which one simulation measured both windows. The proof of the
write data buffer starts only after every test has started, and it ends last.

The ECC reference in ``dv/mdc_tb/ecc.py`` decodes from the syndromes with its
own field tables. Building the galois library's Reed-Solomon code takes about
13 s at the import of the testbench and up to 14 s more at the first encode
and decode, so only the self-tests build it, and not every simulation.

Coverage
--------

``make coverage`` runs the cocotb tests again on Verilator, measures line and
branch coverage of the shipped RTL (the files of ``rtl/mdc.f``) and reads the
hit count of every cover property in the bound checkers of ``rtl/sva``. It
repeats every simulation of ``make test``: each top-level module, each part of
a split module, the six performance cases, the run of ``test_top_basic`` from a
random initial state and every unit testbench. The reference-model self-tests
hold no RTL and are not repeated.

The top level is built once with coverage, and every top-level run uses that
build with its own data file. Each unit testbench is built once in the same
way. Every build and run is a make job in the pool of the tests, so you can
run one alone:

.. list-table::
   :header-rows: 1

   * - Make target
     - Job
   * - ``make cov-build-top``, ``make cov-build-unit-<unit>``
     - Build of the top level or of a unit testbench
   * - ``make cov-top-<module>``
     - One top-level module
   * - ``make cov-part-<module>.<case>``
     - One part of a split module, as in ``make part-<module>.<case>``
   * - ``make cov-perf-<case>``
     - One performance case, such as ``perf_tile_same_bank``
   * - ``make cov-random-init``
     - ``test_top_basic`` from a random initial state
   * - ``make cov-unit-<unit>``
     - One unit testbench

When ``coverage`` is named in the same make call as ``test``, the top-level
build and the longest coverage runs are started ahead of the shorter tests.
The top-level build compiles with as many jobs as the machine has cores,
outside the pool, because the long tests that start beside it would otherwise
hold every slot and leave it one compile at a time. ``COVERAGE_BUILD_JOBS=0``
makes it compile in the pool instead, as in ``make -j6 coverage
COVERAGE_BUILD_JOBS=0``.
After the last run, ``verilator_coverage`` merges the data files and writes
the annotated sources and an lcov file. The target then prints the figures of
each file, the total and every cover property with its count, and it fails on
any of these:

- a failed test that ``dv/known_failures.txt`` does not list, or a run that
  leaves no results or no data file,
- fewer than 90 % of the lines or of the branches covered,
- a cover property that no run hits, or no cover property at all,
- an excluded line that is no longer a coverage point.

Its output is placed in ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - Path
     - Contents
   * - ``summary.txt``
     - Figures per file, cover counts, and the lines and arms not reached
   * - ``annotated/``
     - Every source with its counts
   * - ``merged.info``
     - The merged data in lcov format
   * - ``runs/<job>/``
     - Log, results and data file of each run

A line counts as covered when a procedural block over it ran, and each arm of
an ``if``, ``case`` or ``?:`` counts as one branch. Continuous assignments
carry no points, so files that hold only assignments and instances (the
interfaces and the packages among them) are listed without figures. The
checkers and the RAM model are not shipped and are not counted. A line can be
left out of the figures, with the branch arms on it, only by a line in
``dv/coverage_exclusions.txt`` that gives its reason.

The models are compiled at ``-O1``, because at Verilator's default ``-Os``
some instrumented timing-engine files take more than a quarter of an hour each
to compile. Only the ports of ``mdc_top`` are visible to the testbench
(``--public-depth 1``), which the top-level tests need, because a build that
makes every signal public ran ``test_top_basic`` about fifteen times slower.
The unit testbenches are built the same way, except that of the timing engine,
whose test silences the checker through one of its signals, so every signal of
that build stays public.

Last run
~~~~~~~~

The figures below are from ``.ci/run`` on the RTL and tests of this tree, in
which every coverage run passed.

.. list-table::
   :header-rows: 1

   * - Measure
     - Covered
     - Share
   * - Lines
     - 5,150 of 5,159
     - 99.8 %
   * - Branches
     - 1,329 of 1,338
     - 99.3 %
   * - Cover properties
     - 69 of 69
     - 100 %

No line is excluded. The report, ``build/coverage/summary.txt``, lists the hit
count of every cover property. The fewest hits were one each for
``c_init_illegal``, ``c_replay_presb`` and ``c_replay_rfmsb`` and two each for
``c_init_wait_zero``, ``c_replay_refsb`` and ``c_retire_during_scrub``.

These files hold the lines and branch arms that the run did not reach. The
annotated sources under ``build/coverage/annotated`` mark each of them.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/subch/mdc_txq_bank.sv``
     - 196/197 (99.5 %)
     - 32/32 (100.0 %)
   * - ``rtl/subch/mdc_power.sv``
     - 207/208 (99.5 %)
     - 46/48 (95.8 %)
   * - ``rtl/subch/mdc_wdb.sv``
     - 120/124 (96.8 %)
     - 42/44 (95.5 %)
   * - ``rtl/subch/mdc_dfi_subch.sv``
     - 202/203 (99.5 %)
     - 60/60 (100.0 %)
   * - ``rtl/subch/mdc_scrub.sv``
     - 65/65 (100.0 %)
     - 22/24 (91.7 %)
   * - ``rtl/subch/mdc_err_mgr_dev.sv``
     - 59/59 (100.0 %)
     - 17/18 (94.4 %)
   * - ``rtl/subch/mdc_replay_ctrl.sv``
     - 242/242 (100.0 %)
     - 57/58 (98.3 %)
   * - ``rtl/subch/mdc_replay.sv``
     - 54/56 (96.4 %)
     - 11/12 (91.7 %)

Cover points
------------

The cover points of the test plan are cover properties in bound checker
modules in ``rtl/sva``. Each unit's points sit in its own ``mdc_<unit>_cover``
module, which watches the unit's ports and interfaces wherever they show the
event, and a few points stay in the unit's assertion checker. The simulator
does not count cover hits, so you read them from Verilator's coverage data.
``make coverage`` lists every property with its count and fails when one has
none.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker and property
     - Test that hits it
   * - ACT, RD, WR and PRE copies in a replayed window
     - ``c_replay_act``, ``c_replay_rd``, ``c_replay_wr``, ``c_replay_pre`` in
       ``mdc_replay_cover``
     - ``test_top_replay.alert_in_chained_burst_at_turnaround``,
       ``test_top_replay.second_alert_during_replay``
   * - PRESB, REFSB and RFMSB copies
     - ``c_replay_presb``, ``c_replay_refsb``, ``c_replay_rfmsb`` in
       ``mdc_replay_cover``
     - ``test_top_cover_replay.alert_on_same_bank_kinds``
   * - PREAB, REFAB and RFMAB copies
     - ``c_replay_preab``, ``c_replay_refab``, ``c_replay_rfmab`` in
       ``mdc_replay_cover``
     - ``test_top_replay.alert_on_refresh``,
       ``test_top_replay.alert_on_refresh_management``
   * - MRW copies
     - ``c_replay_mrw`` in ``mdc_replay_cover``
     - ``test_top_replay_power.alert_on_run_time_mode_register_write``
   * - PDE, PDX, SRE and SRX copies
     - ``c_replay_pde``, ``c_replay_pdx``, ``c_replay_sre``, ``c_replay_srx``
       in ``mdc_replay_cover``
     - ``test_top_replay_power.alert_on_power_down_entry_and_exit``,
       ``test_top_replay_power.alert_on_power_down_window_of_every_rank``
   * - A second ALERT inside a replay
     - ``c_alert_in_replay`` in ``mdc_replay_cover``
     - ``test_top_replay.second_alert_during_replay``
   * - A failed replay
     - ``c_replay_failed`` in ``mdc_replay_cover``
     - ``test_top_replay.failed_replay_persistent_fault``
   * - REFAB and REFSB with the debt at zero
     - ``c_refab_debt_zero``, ``c_refsb_debt_zero`` in ``mdc_refresh_cover``
     - ``test_top_hammer.bank_group_limiter``,
       ``test_top_refresh_sb.pull_in_on_idle_bank_index``
   * - REFAB and REFSB at the postponement limit
     - ``c_refab_debt_postponed``, ``c_refsb_debt_postponed`` in
       ``mdc_refresh_cover``
     - ``test_top_refresh_sb.deadline_meets_rfm_and_write_batch_all_bank``,
       ``test_top_refresh_sb.postponed_to_limit_then_forced``
   * - REFAB and REFSB that reach the pull-in limit
     - ``c_refab_debt_pulled_in``, ``c_refsb_debt_pulled_in`` in
       ``mdc_refresh_cover``
     - ``test_top_hammer.bank_group_limiter``,
       ``test_top_refresh_sb.pull_in_on_idle_bank_index``
   * - Refresh-management threshold reached on a bank
     - ``c_rfm_threshold`` in ``mdc_refresh_cover``
     - ``test_top_hammer.refresh_management_thresholds``
   * - Block threshold reached on a bank
     - ``c_block_threshold`` in ``mdc_refresh_cover``
     - ``test_top_hammer.refresh_management_thresholds``
   * - Limiter blocking a bank group
     - ``c_limiter_block`` in ``mdc_refresh_cover``
     - ``test_top_hammer.bank_group_limiter``
   * - Each admission class winning against a lower class
     - ``c_admit_starved_wins``, ``c_admit_urgent_wins``,
       ``c_admit_weighted_wins``, ``c_admit_scrub_wins`` in
       ``mdc_admit_cover``
     - ``test_top_review.r5_reader_beside_urgent_streams`` (starved and
       urgent),
       ``test_top_cover_admit.ports_win_over_waiting_scrubber``
       (weighted),
       ``test_top_scrub.device_retired_by_software_while_scrub_in_flight``
       (scrub)
   * - A starved scrub line and a starved port line offered together
     - ``c_scrub_beside_port`` in ``mdc_admit_sva``
     - ``test_top_scrub_rate.promoted_scrubber_beside_aged_port_lines``
   * - A promoted scrub line granted
     - ``c_promoted`` in ``mdc_scrub_sva``
     - ``test_top_scrub_rate.promoted_scrubber_beside_aged_port_lines``
   * - A refused read and a refused write, a refused read that waited in the
       AR queue, an illegal burst to a refused page, a commit with bursts of
       the port in flight, and the settled status rising after it
     - ``c_read_refused``, ``c_write_refused``, ``c_queued_read_refused``,
       ``c_illegal_over_refusal``, ``c_commit_in_flight``,
       ``c_settled_after_commit`` in ``mdc_port_firewall_sva``
     - ``test_top_fw_smoke.firewall_smoke``
   * - A non-secure write to a secure register, a write to a locked firewall
       register, and a refusal while the record is full
     - ``c_nonsecure_refused``, ``c_locked_refused``, ``c_record_overflow`` in
       ``mdc_regs_firewall_sva``
     - ``test_top_fw_smoke.firewall_smoke``
   * - A full queue with all four ports offering
     - ``c_queue_full_all_ports`` in ``mdc_admit_cover``
     - ``test_top_ordering.ids_and_same_id_order``
   * - A read held by an older write to its line
     - ``c_read_behind_write`` in ``mdc_txq_cover``
     - ``test_top_basic.partial_writes``
   * - New bytes merged into the old line of a partial write
     - ``c_partial_write_merge`` in ``mdc_dfi_subch_cover``
     - ``test_top_basic.partial_writes``
   * - An admission meeting an egress read of the write data buffer, then
       the next egress read two cycles later
     - ``c_collision`` in ``mdc_wdb_sva``
     - ``test_top_ordering.ids_and_same_id_order``
   * - A correctable error
     - ``c_correctable`` in ``mdc_err_mgr_cover``
     - ``test_top_errors.uncorrectable_line_inside_correctable_chain``
   * - An uncorrectable first read, and its re-read
     - ``c_uncorrectable`` in ``mdc_err_mgr_cover``, ``c_retry`` in
       ``mdc_err_mgr_sva``
     - ``test_top_errors.uncorrectable_line_inside_correctable_chain``
   * - An uncorrectable error after the re-read
     - ``c_uncorrectable_reread`` in ``mdc_err_mgr_cover``
     - ``test_top_errors.uncorrectable_line_inside_correctable_chain``
   * - Poison returned as SLVERR
     - ``c_poison_returned`` in ``mdc_err_mgr_cover``
     - ``test_top_errors.uncorrectable_line_inside_correctable_chain``
   * - Poison written by a partial write
     - ``c_poison_written`` in ``mdc_dfi_subch_cover``
     - ``test_top_errors.poisoned_line_after_failed_rmw``
   * - A write-back
     - ``c_write_back`` in ``mdc_err_mgr_sva``
     - ``test_top_errors.uncorrectable_line_inside_correctable_chain``
   * - A write-back meeting a newer write to its line
     - ``c_write_back_collision`` in ``mdc_txq_cover``
     - ``test_top_errors.write_after_corrected_read_keeps_the_write``
   * - A line decoded with erasure
     - ``c_erased_line`` in ``mdc_err_mgr_sva``
     - ``test_top_errors.retirement_by_count``
   * - Erasure decoding of a second faulty device
     - ``c_erasure_second_fault`` in ``mdc_ecc_dec_cover``
     - ``test_top_errors.second_device_after_retirement_is_uncorrectable``
   * - A full error log
     - ``c_full`` in ``mdc_err_mgr_log_sva``
     - ``test_top_errors.device_count_stops_at_255``
   * - A device retired during a scrub of its rank
     - ``c_retire_during_scrub`` in ``mdc_subch_cover``
     - ``test_top_scrub.device_retired_by_software_while_scrub_in_flight``
   * - Power-down entered and left under traffic
     - ``c_power_down_entry_under_traffic``,
       ``c_power_down_exit_under_traffic`` in ``mdc_power_cover``
     - ``test_top_power.one_rank_starts_and_stops``,
       ``test_top_replay_power.alert_on_power_down_entry_and_exit``
   * - Self-refresh entered and left under traffic
     - ``c_self_refresh_entry_under_traffic``,
       ``c_self_refresh_exit_under_traffic`` in ``mdc_power_cover``
     - ``test_top_power.one_rank_starts_and_stops``,
       ``test_top_replay_power.alert_on_self_refresh_entry_and_exit``,
       ``test_top_replay_power.alert_on_power_down_window_of_every_rank``
   * - Command list MRW, WAIT, RESET to 0 and to 1, and DONE entries
     - ``c_init_mrw``, ``c_init_wait``, ``c_init_reset_assert``,
       ``c_init_reset_release``, ``c_init_done`` in ``mdc_init_seq_cover``
     - ``test_top_init.bring_up_list``
   * - A WAIT entry of 0 cycles
     - ``c_init_wait_zero`` in ``mdc_init_seq_cover``
     - ``test_top_cover_init.wait_of_zero_has_no_effect``
   * - An illegal entry
     - ``c_init_illegal`` in ``mdc_init_seq_cover``
     - ``test_top_init.one_rank_list_and_bad_entry``

Some points are narrower or wider than their name suggests:

* A replayed command counts in the cycles in which the replay shows copies.
  The MRW of the clear word that opens every replay is not a copy.
* The debt of a REFSB is that of its bank index, and a REFAB counts when any
  bank index of its rank has the debt. A refresh reaches the pull-in limit when it leaves the debt at
  ``-PULLIN_MAX``, so with ``PULLIN_MAX`` 1 it is also a refresh at zero debt.
  The postponement and pull-in points need a nonzero limit.
* A class wins when its line is granted while a line of a lower class is
  offered, and the scrubber wins when its line is granted with no starved
  flag. The offers are taken from the admission ports, so a lower-class line
  may be one that the queue could not take in that cycle.
* The queue does not forward write data to reads. A read admitted after a
  write to its line waits on the write and then reads what it wrote, so the
  forwarding point is the read held by an older queued write of its line.
* A write-back meets a newer write when an entry that a corrected read turned
  into a write-back still waits for its WR while a write or partial write to
  its line, admitted after the read, is queued.
* A device counts as retired during a scrub when its rank switches to erasure
  decoding while a scrub line of that rank lies between its admission and its
  final verdict. A scrub line aborted by a failed replay is never taken off
  that count.
* Power states count under traffic when the other rank has queued requests at
  the entry and the rank itself has queued requests at the exit.

Hits seen
~~~~~~~~~

The simulator's log holds no cover counts, so the table was found with copies
of the checkers, made outside the tree, in which each cover property prints
its name at its first hit. The modules and cases of the table were run on the
simulator with those copies, and every point was hit. The modules
``test_top_cover_replay``, ``test_top_cover_admit`` and
``test_top_cover_init`` pass on the simulator. The counts of every point in
the last run are under Last run.

Outside CI
----------

Place and route, the equivalence proofs, the gate-level checks and the protocol
models (``make model``) are not part of CI. The targets and results of the
first three are given in the Synthesis guide, under Layout and Gate level.

Seed sweeps
~~~~~~~~~~~

CI runs every random test on its fixed seed. Outside CI you can run them on
other seeds. ``MDC_SEED`` replaces the fixed seed of ``test_top_random`` (whose
cases add 0, 1 and 2 to it), of the tiled, random and ALERT performance cases (both refresh
modes), of every
case of ``test_top_errors`` and of the two random ALERT cases of
``test_top_replay``. ``RANDOM_INIT_SEED`` sets the seed of the random initial
state of ``make top-random-init`` (7 by default). Without them each test keeps
the seed that CI uses. To repeat one run, name the seed and the case:

.. code-block:: sh

   MDC_SEED=5 make part-test_top_random.random_mixed_four_ports
   MDC_SEED=5 make perf-case-perf_tile
   MDC_SEED=5 make part-test_top_replay.random_alerts_mixed_traffic
   make top-random-init RANDOM_INIT_SEED=2

The sweep below was not run on this tree. It ran these cases two at a time on
the release tree, on seeds counting up from 1 (1007 takes the place of 7 in
the random-initial-state runs, because 7 is the seed of CI). The performance
figures are the data-bus utilization over the 20,000-cycle window with
all-bank refresh. The README gives this tree's figures on the CI seed.

.. list-table::
   :header-rows: 1

   * - Case
     - Seeds
     - Failed
     - Figures
   * - ``test_top_random.random_mixed_four_ports``
     - 1 to 13
     - none
     -
   * - ``test_top_random.refresh_under_load``
     - 1 to 13
     - none
     -
   * - ``test_top_random.tiled_region``
     - 1 to 13
     - none
     -
   * - ``test_perf.perf_random``
     - 1 to 8
     - none
     - 75.5 % to 76.8 %, mean 76.1 % (target 65 %)
   * - ``test_perf.perf_tile``
     - 1 to 8
     - none
     - 94.3 % to 95.2 %, mean 95.0 % (target 85 %)
   * - ``test_top_replay.random_alerts_mixed_traffic``
     - 1 to 13
     - none
     -
   * - ``test_top_replay.dr3_shortest_latency_write_reuse``
     - 1 to 13
     - none
     -
   * - ``test_top_errors`` (all cases)
     - 1 to 19
     - 2 (a fault of the test, see below)
     -
   * - ``test_top_basic`` from a random initial state
     - 1 to 6, 8 to 13, 1007
     - 2, 4, 8, 10, 11, 12, 1007 (bound checkers, see below)
     - every case passed in every run

No seed found a data error of the block, a lost or reordered response, a hang
or a timing rule broken at the device model, and every performance figure met
its target.

Seed 2 of ``test_top_errors.reread_succeeds_after_transient_fault`` failed
on a fault of the test. It drew a stored fault on device 6 and a transient
fault on devices 0 and 1 of one line, each correctable or uncorrectable on its
own, but together they put three bad symbols into codeword 2. The code
promises nothing for three devices, and the reference decoder corrects that
codeword wrongly, at device 9, to the same data as the block (0x7F in place of
0x81 at byte 16, with OKAY and no re-read). The test redraws the transient
mask until both masks together are uncorrectable, which leaves the CI seed's
draw as it is. With that draw, seed 2 and the CI seed pass every case of the
module, and seeds 14 to 19 ran with it.

The random-initial-state runs that failed did so on bound checkers, not on the
block. In each of them the ten cases of ``test_top_basic`` passed, and the
reset checks of the testbench found every output low in reset, but the
simulator exited with assertion errors from the first two rising edges of the
clock, before the block had been through a reset:

* ``mdc_txq_sva.sv`` line 110 reported, for every bank group of both
  sub-channels, an occupancy count that disagreed with its entries,
* on seeds 2, 8 and 10, whose clock has a rising edge at time 0,
  ``reset_quiet_inside`` of ``mdc_axi_port_sva.sv`` also fired on all four
  ports at the next edge.

The specification promises nothing before the first edge that samples
``rst_n`` low, and the state seen there is the random initial state. The
synchronized reset starts at a random value as well, so it cannot tell a
checker that the block has been in reset. A gate bound into ``mdc_top``
(``rtl/sva/mdc_sva_gate.sv``) therefore turns every assertion off at time 0
and on again at the first edge at which the synchronized reset is low after
the ``rst_n`` input was sampled low. With the gate, ``make top-random-init``
passes on seeds 2, 4, 8, 10, 11, 12, 1007 and 7, and planted-fault row 3 is
caught by its assertion.
