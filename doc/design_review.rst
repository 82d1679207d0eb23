Design review
=============

The architecture was reviewed before any RTL was written by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported each fault with its failing case (DR-1 to DR-10). A second review of
the plan added cases R-1 to R-6. When ALERT replay, error handling, same-bank
refresh, power states and the initialization sequencer were specified, a
reviewer who had only the requirements and that specification worked cases
through it and added NR-1 to NR-18. A review of the RTL added CR-1 to CR-6, and
the exact starved-request checker and the pipeline tests added CR-7 and CR-8.
A review of the RTL after the queue's age compare and the failed-replay mends
added CR-9 and CR-10.
The plan for the per-port firewalls was reviewed in the same way, with the
released specification to read, and added FW-1 to FW-5. When the row pick, the
queue's free index and the activate blocks were pipelined for the clock, a
reviewer who had only the specification and a page on each pipeline worked
cases through them and added RP-1 to RP-8, and the write data buffer's store
for corrected lines was reviewed the same way (WB-1 and WB-2). The pickers'
cancelled picks were reviewed the same way and added PK-1 to PK-6. The closing of
idle rows was reviewed the same way and added AP-1 to AP-5. When the
scheduler's valids and the register block's APB write fields were registered
for the layouts, a reviewer worked cases through the changed RTL against the
tree before it and added TC-1 to TC-7, none of which showed a difference at the
ports. The table keeps
every case, its severity, the fix and the test or run that covers it. Tests
named ``test_*`` are in ``dv/tests``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The pickers issue from stage-one bits that miss the commands of the last
       two cycles: a second activate in one rank 4 tCK after the first, an
       activate to a bank just opened, a read right after a forced precharge, a
       fifth activate inside tFAW. The first stage-two select was also too deep
       for 1.667 ns.
     - Protocol violation, corruption
     - One-hot bank, bank group and rank per entry with a broadcast row-hit bit;
       oldest per class in parallel; stage two masks the blind cycles and counts
       their activates; timing ready bits look two cycles ahead; no column issue
       in the cycle after one; the issue-point checker rechecks every rule.
     - ``test_top_review.dr1_activates_in_consecutive_cycles``; device model
       rule checks in every top-level test; issue-point checker; ``dv/unit/timing``
   * - DR-2
     - Both sub-channels finish a line for one port in the same cycle and both
       write the port's one-port reorder buffer, so a half-line is lost.
     - Corruption or hang
     - Reorder buffer banked by sub-channel, slot taken after mapping,
       whole-line access, R holding register, one-line skid.
     - ``test_top_random``; ``test_top_ordering``; reorder-buffer write
       assertion in the port checker
   * - DR-3
     - A write is freed at its acknowledgement before its burst is read out of
       the write data buffer; the index is reused and the old write sends the
       new data with valid check symbols.
     - Silent corruption
     - A write is freed at the later of acknowledgement and read-out.
     - ``test_top_review.dr3_write_stream_reuses_indices``;
       ``test_top_replay.dr3_shortest_latency_write_reuse`` (L of 1 tCK,
       ALERTs on writes); ``dv/model/queue.m``; ``dv/unit/replay`` checks
       every write acknowledgement against the last appearance of its write
   * - DR-4
     - Reads are held by a refresh, dependent writes reach the high watermark,
       and the write batch can neither issue nor end.
     - Hang
     - Watermarks count only issuable writes; a batch ends when none can issue;
       batches are bounded; waited-on entries inherit priority.
     - ``test_top_review.dr4_reads_behind_refresh``; completion watchdog in
       every top-level test
   * - DR-5
     - The replay window was cut at whole cycles and at the cycle ALERT was
       seen, so a good command runs twice or a command issued during the stop is
       lost.
     - Duplicated or lost command
     - ALERT sampled per phase; acknowledgement after L plus the stop depth;
       the window is every command at or after the bad phase.
     - ``dv/model/replay.m``; ``test_top_replay.dr5_replay_window_edges``;
       the model's counterexamples in ``test_top_replay.model_same_phase_discard``,
       ``model_window_by_phase`` and ``model_ack_after_stop``;
       ``second_alert_during_replay``; the RCD model's replay check in every
       replay test; ``dv/unit/replay`` tests ``test_alert_each_phase`` and
       ``test_alert_during_replay``; the ``mdc_replay`` proof
   * - DR-6
     - Nine partial writes in one sub-channel during a read batch, with eight
       merge-buffer lines, leave the ninth old line without a home.
     - Silent corruption
     - A merge line is taken when the read is picked, the read is eligible only
       while a line is free, released with the entry; a full merge buffer
       starts a write batch.
     - ``test_top_review.dr6_partial_block_in_read_batch``
   * - DR-7
     - Three ports read one line; the first entry is freed as the second is
       admitted; the third takes the freed index and the two wait on each other.
     - Hang
     - Entries being freed take no part in the compare, a freed index stays out
       of the free list for one cycle, frees are broadcast.
     - ``test_top_review.dr7_three_readers_same_cycle``; ``dv/model/queue.m``
   * - DR-8
     - The idle read latency summed to 20 to 22 cycles.
     - Target missed
     - Bypass of an empty AR queue, activate candidates from the first
       admission stage, first R beat from the decoder register.
     - ``make perf-latency`` (18 cycles, closed bank and open-row hit)
   * - DR-9
     - Write-to-read turnarounds cost 8.6 percent, not under five.
     - Target at risk
     - The budget counts 8.6 percent; the first read after a write batch
       prefers another bank group.
     - ``make perf-random`` (75.5 percent, 17.6 turnarounds per 1,000
       cycles)
   * - DR-10
     - Refresh debt was cleared on self-refresh exit, so seven refreshes were
       outstanding against a limit of four.
     - Refresh requirement broken
     - Debt is carried through self-refresh and the interval count of the rank
       pauses.
     - ``test_top_power.self_refresh_keeps_refresh_debt``, the device model's
       refresh check across power-down and self-refresh
   * - R-1
     - A tiled region 192 lines long with 8 by 8 tiles and a pitch of 3 tiles
       passes every stated check, yet maps a line onto the first line after the
       region.
     - Silent corruption
     - A tiled region's base and size must also be multiples of ``2^P2`` lines,
       where ``P2`` is one more than the highest index bit holding a bit of the
       position inside the tile.
     - ``test_top_review.r1_tiled_region_alignment``;
       ``dv/tests/test_ref_mapping.py``; ``dv/unit/map``
   * - R-2
     - A two-line read whose first line has been sent on R waits forever for a
       reorder-buffer slot held by older lines of another ID that cannot return
       ahead of it.
     - Hang
     - The mapper keeps lines in order (seven stages on both paths), slots are
       taken in AR order, and a burst starts on R only when all its lines hold
       slots. The linear idle-latency budget grows by three cycles to 16, and
       to 17 with the mapper's request register.
     - Port checker assertion that a started burst never waits for a slot;
       ``make perf-latency`` (18 cycles, closed bank and open-row hit)
   * - R-3
     - A lone write, and a read that depends on it, starve while other ports
       keep reads waiting, because only reads could end a read batch.
     - Completion bound broken
     - After the minimum batch, an issuable write past the age cap or waited on
       starts a write batch; only hazard-free reads count as waiting.
     - ``test_top_review.r3_lone_write_then_read``
   * - R-4
     - Ordinary refreshes lower the rolling activation counter, so a row can
       receive more activates than the second threshold between two
       refresh-management events.
     - Hammer invariant broken
     - The counter is lowered only by refresh management of its bank.
     - ``test_top_review.r4_row_hammer_four_rows``;
       ``test_top_hammer``; ``dv/unit/refresh``
   * - R-5
     - Two urgent ports keep both queues full, and another port's staged line
       waits as long as the urgency lasts.
     - Completion bound broken
     - Staged lines have an age cap too; a line past it is admitted ahead of
       urgent lines.
     - ``test_top_review.r5_reader_beside_urgent_streams``
   * - R-6
     - After a failed replay the block stops issuing, and every accepted request
       waits forever.
     - Hang
     - In the failed state, every outstanding and new read and every write owed
       a B completes with SLVERR, in per-ID order, until reset.
     - ``test_top_replay.failed_replay_persistent_fault``;
       ``model_consecutive_count_clears_at_acknowledgement``
   * - NR-1
     - A poisoned line is read while one device adds the same error to every codeword (device 8 with 0x01, device 0 with 0x11). With one poison pattern in every codeword, every codeword decodes as a correction at another device, so the line returns OKAY with undefined data and loses its poison.
     - Silent corruption
     - The poison pattern is alpha^k in codeword k. A constant error on one device then leaves at most 3 of 8 codewords correctable.
     - ``test_top_errors.poison_survives_single_device_fault``; ``test_ref_ecc``, every device and error value with galois
   * - NR-2
     - Scheduling runs on ``INIT_CTRL.SKIP``. A later write of ``INIT_CTRL`` with ``START`` set and ``SKIP`` clear is accepted, clears ``SKIP`` and stops scheduling and refresh for the whole list.
     - Hang, refresh lost
     - A write that clears ``SKIP`` while ``SKIP`` and ``STATUS.RUNNING`` are 1 is refused.
     - ``test_top_review.nr2_skip_left_only_by_reset``
   * - NR-3
     - Every change of a static register needs ``CTRL.ENABLE`` at 0, and refresh stops while it is 0, so a disable longer than the remaining postponement leaves the DRAM unrefreshed too long.
     - Silent corruption
     - Clearing ``ENABLE`` after scheduling has begun brings every populated rank into self-refresh, after the forced refreshes, and ``STATUS.STOPPING`` refuses static writes until all are there. Nothing is timed with half-written registers, because the block issues no command while stopped. The interval count runs in every cycle outside self-refresh, disabled cycles included, and every rank leaves self-refresh when ``ENABLE`` is set again.
     - ``test_top_disable`` (eight intervals disabled under load, six in power-down with a mode switch, and a stop while a bank is blocked; the longest gap between refreshes outside self-refresh is checked at the DFI); ``test_top_refresh_sb`` (a disable longer than the postponement, short disables, a mode switch with refresh owed); the device model's refresh check; ``dv/unit/refresh``
   * - NR-4
     - With ``RAA_DECREMENT`` at its reset value 0 and ``RAA.BLOCK`` set, refresh management never lowers a blocked counter, and the bank stays blocked.
     - Hang
     - A decrement of 0 acts as 1. A directed test then showed a second loop: the activate that reached ``BLOCK`` lost its row to the rank's closing before its column command, reopened it and was closed again. A blocked bank serves the row hits of its open row before the rank or bank index is closed.
     - ``test_top_review.nr4_zero_decrement_all_bank`` and ``nr4_zero_decrement_same_bank``; ``dv/unit/refresh``
   * - NR-5
     - An initialization-list RESET entry follows an MRW whose parity fails. ``dfi_reset_n`` falls before the MRW is replayed, and a WAIT count is not said to freeze during the replay.
     - Lost or reordered command
     - The sequencer and its WAIT count stop while the schedulers are frozen. A RESET entry waits until no ALERT is being handled and ``K`` cycles have passed since the last command on the DFI, so its bound is ``K + 4`` cycles after the last appearance of the MRW before it. After a failed replay it no longer waits.
     - ``test_top_init_alert.alert_on_mrw_before_reset_and_wait``; ``test_top_replay_power.alert_on_init_list_mrw_before_reset``, ``alert_on_init_list_mrw_before_wait`` and ``failed_replay_in_list_still_resets``; freeze and reset-level assertions in the sequencer checker
   * - NR-6
     - The end of the consecutive-ALERT window was given one cycle apart in two sentences, which decides between a replay and a failure at ``ALERT_LIMIT`` 2.
     - Verification blocked
     - One rule in the specification and the RTL: a new ALERT is judged against the count of the cycle after its falling edge.
     - ``test_top_replay.model_consecutive_count_clears_at_acknowledgement``; ``dv/unit/replay``
   * - NR-7
     - A re-read line that erasure decoding finds correct only at the retired device is both logged and not logged, so ``LOG_STATUS.COUNT`` and ``RETRY_GOOD`` have two readings.
     - Verification blocked
     - The erasure exemption covers the verdict only. Such a line is logged with ``VERDICT`` 0 and ``RETRIED`` 1, with the retired device and its syndromes, and counted in ``RETRY_GOOD``, as the RTL already did.
     - ``test_top_err_cases.reread_corrected_only_at_retired_device``
   * - NR-8
     - A re-read is said to end a write batch after ``BATCH_MIN`` commands, which the batching rules did not provide.
     - Verification blocked
     - Read and write batching lists every way a batch ends, as the scheduler does it: a pressing read (past the age cap, waited on, a re-read or urgent) ends a write batch once the batch has run ``BATCH_MIN`` column commands.
     - ``test_top_reread_batch``; ``test_top_review.r3_lone_write_then_read`` for the write side
   * - NR-9
     - No slot order between power entry, exit or run-time MRW and pulled-in or forced refreshes, so the REFAB count and the cycle of PDE differ.
     - Verification blocked
     - The slot order puts the commands of a rank that the power unit has taken first. No refresh goes to such a rank, so an idle rank pulls in only until its idle count reaches the timer, and a refresh forced during a waiting MRW follows it.
     - ``test_top_power_order`` (at most one refresh between an idle rank's last request and its PDE, with ``PULLIN_MAX`` 4); ``test_top_power``
   * - NR-10
     - Whether a counter that stays at or above ``MANAGE`` after one RFM requests another.
     - Verification blocked
     - Both thresholds are levels, so refresh management repeats until every counter is below ``MANAGE``.
     - ``dv/unit/refresh`` (``test_directed_hammer``, ``test_random_hammer``)
   * - NR-11
     - ``T_REFI`` at reset (2,340 cycles) does not fit the 10-bit converted field that is clamped to 1023.
     - Verification blocked, target at risk
     - The refresh interval has a 14-bit field and is never clamped, as the RTL always had it.
     - ``make perf-tile``; ``test_top_power.refresh_due_in_power_down``
   * - NR-12
     - The walk bound cannot hold below an interval of 2, and a promoted scrubber has no order against port lines past the age cap.
     - Verification blocked
     - The bound is ``n * max(INTERVAL, 2) + 64`` cycles without port traffic and with refresh off. The first admission class is served oldest first, a scrub line aged from the cycle its credit offered it, and the arbiter keeps the age order in a register so that the compare stays off the grant path.
     - ``test_top_scrub_rows.walk_bound_and_last_row_lowered`` (an interval of 1); ``test_top_scrub_rate.scrub_rate_at_interval_zero_to_two``; ``test_top_scrub_rate.promoted_scrubber_beside_aged_port_lines``, which checks progress on both sides but not the order; ``test_top_admission.first_class_admitted_oldest_first`` (port writes to one line, all past the age cap, admitted oldest first); ``test_top_scrub_walk.two_rank_walk_within_bound`` (8,192 lines at an interval of 1); oldest-first assertions in the admission checker
   * - NR-13
     - The width of a reset pulse made with RESET, WAIT, RESET has no lower bound.
     - Verification blocked
     - A WAIT of ``n`` right after a RESET entry holds the next entry of any kind, RESET included, for ``n`` cycles after ``dfi_reset_n`` changes, as the RTL already did.
     - ``test_top_init.reset_pulse_width_follows_wait``; ``test_top_init_alert`` (a 600-cycle pulse); ``test_top_init.bring_up_list``
   * - NR-14
     - The activation limiter's sub-window timer kept running during a replay freeze, so replayed activates could fall into a later sub-window than their originals.
     - Hammer limit exceeded
     - The timer stops while the timing counters are frozen.
     - ``test_top_replay_power.limiter_sub_window_frozen_in_replay``, with the device model's check over nine sub-windows
   * - NR-15
     - No distance is given from REFSB or RFMSB to PDE, SRE or MRW of the rank.
     - Protocol violation
     - The timing table has the rows REFSB to PDE, SRE or MRW (``T_RFCSB``) and RFMSB to them (``T_RFMSB``). The timing engine already held these commands through its refresh-ready counter, and the issue-point checker checks the rows too.
     - ``dv/unit/timing`` (``test_directed_same_bank_to_power``, ``test_random_illegal``)
   * - NR-16
     - An idle bank index that owes a refresh is held back by the round, against "as soon as".
     - Verification blocked
     - "As soon as" is qualified by the round, and the hold-back of up to ``POSTPONE_MAX - 1`` intervals is stated.
     - ``test_top_refresh_sb``; ``dv/unit/refresh``
   * - NR-17
     - The 4-cycle exit and 8-cycle entry bounds do not allow for the replay freeze.
     - Verification blocked
     - The bounds and "as soon as" count only cycles outside cycles ``A + 1`` to ``A + 3 + S``, in which the power unit issues nothing. The unit also waits in cycle ``A + 1``, because a command it passed on then waited in the frozen scheduler while the unit counted it as issued. A power command that reached the scheduler in cycle ``A`` or ``A + 1`` is kept there instead of issuing in cycle ``A + 1`` or waiting in the frozen command register, and it issues in cycle ``A + 4 + S``. Working this through also showed that an entry waiting up to ``T_RFC`` held back an exit of the other rank. Such an entry or a waiting MRW steps aside for the exit, and each bound grows by at most 10 cycles per command issued to the other rank first.
     - ``test_top_replay_power`` and ``test_top_replay_power_down`` (ALERTs on power and MRW commands); ``test_top_replay_power_entry.power_down_entry_bound_in_replay_freeze`` (a freeze between the cycle a PDE is allowed and the PDE); ``test_top_power`` (both ranks woken for refresh at once); ``test_top_power_order``
   * - NR-18
     - Lowering ``SCRUB_ROWS.LAST`` below the row in progress has no defined outcome.
     - Verification blocked
     - The next scrub line admitted ends the walk, counts in ``SCRUB_WALKS`` and is followed by row 0.
     - ``test_top_scrub_rows.walk_bound_and_last_row_lowered``; restart assertion in the scrubber checker
   * - CR-1
     - A starved entry loses its bank to younger requests. With four entries the oldest starved write's row is opened, then precharged for a younger batch of the other direction, and the write waits past the derived bound. A starved read miss beside read and write hits that keep its bank's row open never gets the bank and is not complete after 20,000 cycles.
     - Hang
     - A row holding a starved hit is never precharged, and a bank that a starved miss waits for is never activated, for an entry that is not starved. The oldest starved entry keeps its row against every other entry, gets its bank precharged and activated for itself in either batch, and holds a batch of its direction until it issues or ``CYCLES_MAX`` ends the batch. A bank open at another row than a starved request of the batch's direction needs, with no starved hit in that row, takes no further column command of that direction, for every starved request and not only the oldest. Refresh, refresh management and the hammer block keep their precedence. The specification states the issue bound of a starved entry.
     - ``test_top_starved``, with ``younger_starved_write_stops_its_bank`` and ``younger_starved_read_stops_its_bank`` for a starved miss that is not the oldest; the bound as an assertion in every top-level simulation; ``make formal-mdc_progress`` (four entries)
   * - CR-2
     - A write of ``MRW_CMD`` that strobes only its unused lane issues a mode-register write built from the held word, and a write of ``REGIONn_CFG`` with no lane strobed starts a region check.
     - Wrong command to the DRAM
     - A register whose write starts an action acts only when a lane that holds one of its fields is strobed, with the lanes of each register generated from its fields. A write-one field acts only when a 1 is written in a strobed lane.
     - ``test_top_strobes.mrw_cmd_acts_on_its_field_lanes``; ``test_top_strobes.region_check_needs_a_field_lane``; ``test_top_trigger_strobes``; the strobe checker ``rtl/sva/mdc_trigger_sva.sv`` in every top-level simulation
   * - CR-3
     - The error manager, the counters and the sequencer decode register words by bit positions typed in the unit, and the refusal of ``REPLAY_CFG`` while enabled is decided in two places.
     - Wrong field on a register change
     - Every window decodes its words through the layouts generated from the register description, and the refusal is decided in the register block alone.
     - ``make regs-check``; ``test_top_regs.replay_window_static_while_running``; ``dv/unit/replay``
   * - CR-4
     - The register-file macro leaves a read and a write of one address in one cycle undefined, and no check stops a user from doing it. The write data buffer can hold a parked admission for as long as egress reads and write-backs alternate.
     - Corruption, starvation
     - An assertion in every simulation and in the buffer proof checks the macro's rule. A parked admission is written in the next cycle, in which no egress read can come, ahead of any waiting write-back.
     - ``a_parked_admission_waits_one_cycle`` and the same-address assertion in every simulation; ``make formal-mdc_wdb``
   * - CR-5
     - The block inputs ``dfi_rddata_valid`` and ``urgent`` run into deep logic (the read-capture selects, the admission pick and the counters) and miss the block's 550 ps input budget in layout.
     - Timing
     - ``dfi_rddata``, ``dfi_rddata_valid``, ``dfi_alert_n`` and ``urgent`` meet a flop first. The decoder takes a completed burst from the capture logic, and a line admitted into an empty bank group skips its hazard wait, so the idle read latency stays within its target. The ALERT timeline counts from the cycle after the edge.
     - ``make perf-latency``; ``make perf-alert``; ``test_top_replay``; ``dv/unit/replay``; the unit and sub-channel layouts (``make pnr-UNIT``)
   * - CR-6
     - An ALERT in the first cycle after reset is answered with the clear word while ``dfi_reset_n`` is low, although the block issues no DFI command before ``STATUS.RUNNING``.
     - Protocol violation
     - The block ignores ALERT, and does not count it, until it has shown its first DFI command after reset.
     - ``test_top_reset_alert.alert_in_first_cycle_after_reset``
   * - CR-7
     - A bank blocked by the ACT that reached ``RAA.BLOCK`` is closed by PREAB or PRESB before the queued hit of the row that ACT opened, so the row is opened again after the refresh management.
     - Lost bandwidth
     - The per-rank and per-index block sums rise one cycle after the bank blocks, in step with the scheduler's registered hit check.
     - ``test_top_pipeline_cases.management_block_meets_pending_activate_all_bank`` and ``_same_bank``
   * - CR-8
     - A request that becomes the oldest starved request when the one before it issues its column command has its row closed by a PRE in the first cycles after, because the specification named no cycle from which the oldest's own rules hold.
     - Specification incomplete, starvation
     - Starved requests gives the cycle: the oldest's own rules hold from the fourth cycle after the column command of the request before it. The row pick loads the head in one stage.
     - ``test_top_starved_cases.oldest_starved_write_keeps_its_row``; ``mdc_sched_starved_sva`` in every top-level simulation
   * - CR-9
     - A raised ``AGE_CAP`` takes a waiting request out of the starved class. A PRE or ACT picked for it while it was the oldest starved request appears up to three cycles later, when it is no longer starved, and closes the row or takes the bank of a younger request that is starved by class or by a waiting younger line.
     - Specification incomplete, starvation
     - Starved requests gives a request that stops being starved the rights of a starved request for every command up to the third cycle after, and hands the oldest's rules over from the fourth cycle, as for a column command.
     - ``test_top_age_cap_raise``; ``mdc_sched_starved_sva`` in every top-level simulation
   * - CR-10
     - After a failed replay the ports answered SLVERR from cycle ``A + 3``, one cycle after ``FAILED`` reads 1, so a beat first presented in cycle ``A + 2`` carried OKAY and could carry read data. The drain test judged responses only from ``A + 4``.
     - Specification violation
     - The ports take the failed flag into the response multiplexer in the cycle it rises. A beat presented before it keeps its response until READY.
     - ``test_top_replay_drain`` (judged at presentation from ``A + 2``, with READY stalls across the failure); ``a_failed_read_error`` and ``a_failed_write_error`` in ``mdc_axi_port_sva``; planted-fault rows 112 to 114
   * - FW-1
     - A non-secure port's allowed read waits in staging behind a capped bank group and its allowed write waits for held W beats. Software makes the page secure-only and gives it to the secure decoder, and the old read returns the new frame while the old write later overwrites it. Window registers also change one at a time, so a burst can meet a half-moved window.
     - Data leak, corruption
     - Shadow registers applied to all ports by one commit. Each burst keeps the verdict of the setting in the cycle after its handshake. A per-port settled bit reads 1 once every burst checked under an earlier setting has sent its response, and the specification gives the take-away sequence.
     - ``test_top_firewall_review.commit_with_read_in_staging``, ``commit_with_read_in_stopped_queue``, ``settled_at_the_commit_edge`` and ``refused_and_illegal_writes_held_over_commit``; ``test_top_firewall.commit_edge_under_back_to_back_bursts``; ``test_top_firewall_random``; ``test_top_fw_smoke.firewall_smoke``; ``a_settled_exact`` and ``a_commit_applies`` in ``mdc_port_firewall_sva`` in every top-level simulation; ``make formal-mdc_port_firewall`` (settled unbounded)
   * - FW-2
     - Non-secure software disables the block, clears ``GEOMETRY.TWO_RANKS`` or changes the fold, enables it again and reads a protected frame through an unprotected address that now maps to the same lines.
     - Data leak
     - Every register that changes the mapping, the timing, the enable, the DRAM's mode registers or its initialization, retirement and replay settings, and the firewall, refuses a non-secure write with ``PSLVERR``. The global lock also freezes the mapping registers.
     - ``test_top_firewall_review.nonsecure_writes_to_secure_registers`` and ``nonsecure_remap_attempt``; ``test_top_fw_smoke.firewall_smoke``; ``a_nonsecure_refused`` and ``a_locked_refused`` in ``mdc_regs_firewall_sva``
   * - FW-3
     - A reset in mid-traffic leaves every window disabled with a default that grants everything, and a non-secure AR in the first cycle after reset reads a protected frame still held in DRAM.
     - Data leak
     - The default access bits come from the ``fw_default`` input at every edge of reset.
     - ``test_top_firewall_review.reset_with_secure_only_default``; ``a_read_verdict`` and ``a_write_verdict`` in ``mdc_port_firewall_sva``
   * - FW-4
     - A check of the raw address in the AR handshake cycle does not fit the cycle, and registering the address first adds a cycle of idle latency.
     - Latency target at risk
     - The check runs on the registered address beside the burst decode, and its verdict is applied at the mapper's exit and in the decode, before a line takes a slot or a staging line.
     - ``make perf-latency`` with ``MDC_FIREWALL_WINDOW=1`` (18 cycles); ``test_top_firewall.covering_window_adds_no_latency``; ``make pnr-axi_port``
   * - FW-5
     - After a lock the refusal record could not be cleared, one lock forbade run-time window moves, and the refusal status sat in the shared interrupt registers, which non-secure software can mask or clear.
     - Monitoring lost
     - A lock per window and a global lock, with the record, the counts and their clear outside the locks, and a separate secure interrupt output with secure-only status and enable.
     - ``test_top_firewall_review.locks_record_and_secure_interrupt`` and ``firewall_register_strobes``; ``test_top_fw_smoke.firewall_smoke``; ``a_irq`` in ``mdc_regs_firewall_sva``
   * - RP-1
     - A PRE shown in a blind cycle withholds only the ACT to its bank in the bank and class stages, so a row miss or the oldest starved request picks the same PRE again, and it is shown two cycles later to a closed bank. A PRESB has the same gap.
     - Protocol violation
     - A PRE or PRESB in a blind cycle withholds every row command to its banks in all three stages.
     - ``test_top_pipeline_review.rp1_precharge_to_a_miss_once``; the issue-point checker's bank state in every top-level simulation
   * - RP-2
     - A starved write that is not the oldest marks a bank for a forced precharge while its row holds read hits. The batch turns to reads in the next cycle, the class stage lets the PRE through on the write direction's mark, and a PRE and an RD to the bank are shown in one cycle.
     - Protocol violation
     - The forced-precharge mark is kept per direction, and the class stage exempts only the one of the batch direction in its own cycle.
     - ``test_top_pipeline_review.rp2_forced_precharge_at_a_batch_turn``; the issue-point checker
   * - RP-3
     - The extra stage costs the oldest starved request two cycles, not one, when an ordinary ACT to another bank of its bank group is in flight, and a same-bank drain lets an ACT through two cycles after it rises, so the issue bound was short by up to 16 cycles.
     - Bound broken
     - No ordinary ACT goes to the oldest starved request's bank group while its ACT is close to legal, and drains are read in the class stage. The command-pipeline term of the bound is 10.
     - ``test_top_pipeline_review.rp3_head_beside_activates_of_its_group`` and ``rp3_head_beside_forced_same_bank_refresh``; the issue-bound assertion in every top-level simulation
   * - RP-4
     - With the row pick's extra stage, two ACTs of one bank group are at least 4 cycles apart, and one cycle later than ``T_RRD_L`` allows, while Timing rules gave 3.
     - Specification wrong
     - Timing rules gives ``max(4, cdiv(RRD_L))`` and states that an ACT or PRE for a queued request is shown at the earliest one cycle after the table allows it.
     - ``test_top_pipeline_review.rp4_activates_of_one_group_back_to_back``
   * - RP-5
     - The oldest starved request is a read-modify-write read that finds every merge line held, and a starved write closes its open row, which the specification forbade without exception.
     - Specification incomplete
     - Starved requests suspends the oldest request's own rules while it is a read-modify-write read that finds every merge line held, and gives the cycles of that test. Keeping the row could wait forever on a merge line.
     - ``test_top_pipeline_review.rp5_head_waiting_for_a_merge_line_keeps_its_row``
   * - RP-6
     - An ALERT freezes the command register with a PRE picked from a sample that did not see a request made starved in the ALERT cycle, and the PRE issues after the freeze, more than four cycles after the request became starved.
     - Specification incomplete
     - Starved requests leaves the frozen cycles of a replay out of the count.
     - ``test_top_pipeline_review.rp6_alerts_while_entries_pass_the_age_cap``
   * - RP-7
     - The queue treats a line admitted in the first class as starved from its admission, which the specification did not list, so a model written from it flags a legal PRE.
     - Specification incomplete
     - First-class admission is a cause of starvation in Starved requests.
     - ``test_top_pipeline_review.rp7_first_class_line_beside_starved_hit``; ``test_top_starved_cases.line_admitted_past_cap_is_starved``
   * - RP-8
     - The fourth cycle of Starved requests holds only when admission means the queue write, while the specification also used admission for the arbiter's grant, one cycle earlier.
     - Specification ambiguous
     - Urgency and weights defines admission once as the queue write, one cycle after the grant.
     - ``test_top_pipeline_review.rp8_younger_write_starves_a_read_hit``; the queue proof's starved-flag property (``make formal-mdc_txq``)
   * - WB-1
     - A corrected line is announced too late for the write-admission turn, so a third line reaches a full write-back store and overwrites a waiting line.
     - Corruption, if the announcement lead were shorter
     - The announcement comes exactly one cycle before the line, and the turn test counts the announced line. The specification states the lead.
     - ``a_write_back_room`` and ``a_write_back_announced`` in every simulation; the store's room proved unbounded (``make formal-mdc_wdb``)
   * - WB-2
     - The specification put a corrected line ahead of an admitted one on the buffer's RAM and also let a parked line take the next cycle whatever came, and it kept admission closed in the cycle of an announcement, which a ready registered a cycle ahead cannot do.
     - Specification wrong
     - The RAM order is read-out, parked line, corrected line, admitted line (outside a turn), and admission closes from the cycle after an announcement.
     - ``a_parked_admission_waits_one_cycle`` in every simulation; ``test_top_writeback_stream``
   * - PK-1
     - A column pick that meets a closing command to its bank in its own cycle is cancelled, and the pick-stage description did not say whether the merge line of a read-modify-write read, the entry's issued state, the batch counts and the write data read-out follow the pick or the issue. A merge line taken by a cancelled pick would leak, and eight leaks would stop every read-modify-write for good.
     - Hang, had it been built that way
     - Every side effect of a column command is taken from the issue port's valid bit, and the merge line is taken when the RD is shown. A cancelled pick leaves only the command and tag registers, which every reader gates with the valid bit.
     - ``test_top_pick_review.pk7_column_pick_cancelled_by_precharge_all_bank`` and ``_same_bank``
   * - PK-2
     - The valid bit, the kind flags and the one-hot pick of the row command register were said to load only for a command that issues, while the masks reload every cycle. Held flags would pair a stale kind with a cancelled winner's masks and show every reader a command that never issued, also in the first cycle after a freeze.
     - Phantom command, had it been built that way
     - Outside a freeze the flags and the one-hot pick are loaded every cycle with the issuing command or cleared, the thaw cycle included, and they hold only through the freeze.
     - ``test_top_pick_review.pk1_activate_and_precharge_in_blind_cycles`` and ``pk3_alert_freeze_in_each_stage``; the issue-point checker's bank state
   * - PK-3
     - The slot of a cancelled pick stays empty, and neither the early activate of an admitted line nor an owed refresh takes it, while Row command slot gave owed refreshes every otherwise empty slot and Refresh said "as soon as".
     - Specification incomplete
     - Row command slot states that a pick whose bank takes a PRE, a PRESB of its bank index, a RD or a WR in its own cycle is dropped and its slot stays empty, and Refresh counts only slots not picked for a queued request.
     - ``test_top_pick_review.pk2_forced_refresh_mid_pipe_all_bank``, ``_same_bank`` and ``pk9_misses_keep_row_slot_busy``; the device model's refresh-debt check
   * - PK-4
     - The column conflict names the PREAB of the refresh manager only, so a column pick of a rank could meet the power unit's PREAB before a power entry or a run-time MRW unless the power hold had already stopped it.
     - Protocol violation, had the hold been late
     - Column picks of a rank stop two cycles after the power unit takes it (stage one reads the hold), and the power unit's PREAB follows the hold by at least three cycles.
     - ``test_top_pick_review.pk10_mode_write_precharge_meets_column_picks``
   * - PK-5
     - If the row conflict used only the open banks that a PRESB closes, an ACT to a closed bank of the index could follow an owed PRESB in the next cycle, where the old pick stage withheld every bank of the index.
     - Lost bandwidth
     - The banks of a PRESB in the conflict are its index in every bank group of the rank, open or not.
     - ``test_top_pick_review.pk2_owed_same_bank_refresh_meets_new_lines``
   * - PK-6
     - The starvation head's claim and reserved group were moved ahead of the age matrix without a description of the cycles from which the next oldest request's claim holds.
     - Design undocumented
     - The claim and reservation keep their function. They are formed from the head register's bank group and open flag, with the oldest's rules from the fourth cycle after the column command of the request before it.
     - ``test_top_oldest_claim.oldest_write_keeps_bank_from_starved_reads``, ``test_top_starved_cases.oldest_starved_write_keeps_its_row`` and ``test_top_pick_review.pk4_oldest_pick_meets_issuing_command``; ``mdc_sched_starved_sva`` in every top-level simulation
   * - AP-1
     - A lone read's idle PRE is held through an ALERT freeze (``L`` 64 tCK, ``S`` 24, ALERT on an ACT of the other sub-channel 15 cycles after the read) or issued unshown in cycle ``A + 1`` (16 cycles). A full write to the open row, sent in cycle ``A``, gets its B in cycle ``A + 18`` or ``A + 17``, so it is queued, yet the PRE first appears in cycle ``A + 26`` or ``A + 25`` and the write needs an ACT. Closing idle rows says that a request entering the queue before the cycle in which the PRE is shown stops it, so a checker written from it flags a PRE that the replay rules require.
     - Specification wrong
     - Closing idle rows states that a PRE held through an ALERT freeze, or issued in cycle ``A + 1`` and replayed, counts as shown in the cycle in which it would have appeared without the ALERT, so a request admitted during the freeze can find its row closed.
     - Scratch runs of the review on the first tree of the close; ``test_top_idle_close_refresh`` places freezes over the close
   * - AP-2
     - A refresh of the bank's rank becomes forced in the cycle after the close is ruled. The load stage drops the PRE only for a maintenance command already chosen, so it can appear up to two cycles after the refresh became forced, while Closing idle rows forbids it for the whole time a refresh is forced. The exclusions are also given only as internal states (taken by the power unit, chosen, forced without a first cycle), and ``test_top_idle_close_refresh`` judges them by a margin of 6 cycles after the interval end and by the PREAB before a power entry, which the specification does not give.
     - Specification wrong, verification blocked
     - Closing idle rows states that a PRE chosen before a refresh becomes forced is shown up to 2 cycles after, and no later than the cycle in which the power unit takes the rank, and gives the window a test at the ports can judge: no such PRE between the PREAB before a power entry or a run-time MRW and the exit or the MRW.
     - ``test_top_idle_close_refresh``, and the sub-channel bench cases ``test_idle_close_yields_to_forced_refresh`` and ``test_idle_close_yields_to_power_down``
   * - AP-3
     - A lone read (AR in cycle 0, ACT in cycle 13, RD in cycle 24) is closed by an idle PRE in cycle 43. The specification gives only the earliest cycle, so a PRE in cycle 243 meets it as well. The bound that ``test_top_idle_close`` applies (8 cycles after the later of the timing rules and the read's first R beat, one more per other bank waiting) is in the Verification guide only, and nothing tells a test at the ports when a request counts as queued.
     - Specification incomplete
     - Closing idle rows gives when a read and a write leave the queue (a read no later than its first R beat, a write at its acknowledgement), the earliest cycle of the PRE and the delay that other row commands and other idle banks can add.
     - ``test_top_idle_close``, which applies these bounds, and the sub-channel bench case ``test_idle_close_after_timing``
   * - AP-4
     - A partial write sent 20 cycles after a lone read of its row (AR in cycle 0, ACT in cycle 13) is the last queued hit, so its merge read, in cycle 38 and past ``T_RAS``, carries ``ap`` and closes the row that its own write needs. The write then takes an ACT in cycle 56 and its WR in cycle 67, about 9 cycles later than as a hit, and the bank counts one more activate. Closing idle rows says a row is closed only once no queued request needs its bank, and the entry stays queued through its write.
     - Lost bandwidth, extra activates
     - The column picker gives ``ap`` only to entries that are not read-modify-write reads, and Closing idle rows says so.
     - ``test_top_idle_close``, partial-write cases
   * - AP-5
     - With ``AUTO_PRECHARGE`` 0, a read opens a row and a run-time MRW to its rank follows. Run-time mode-register writes issue a PREAB first, while Closing idle rows says the row stays open until a request to another row, a refresh or a power-down entry closes it. Self-refresh entry, a stop and refresh management close rows as well.
     - Specification wrong
     - Closing idle rows lists every command that closes a row with ``AUTO_PRECHARGE`` 0.
     - Document change, no test
   * - TC-1
     - An ALERT in the first armed cycle, in the last cycle of a replay, during a replay, and one that reaches ``ALERT_LIMIT``, with the scheduler's freeze and ALERT gate copied from the replay unit's next values.
     - None
     - None needed. ``freeze_next`` is the only next value of the replay register and ``alert_next`` is the ALERT gate of the next cycle, and every copy shares one synchronous reset, so the copies and the registered valids equal the former gated valids in every cycle.
     - ``test_top_replay.second_alert_during_replay``, ``failed_replay_persistent_fault`` and ``model_consecutive_count_clears_at_acknowledgement``; ``dv/unit/replay`` ``test_alert_during_replay`` and ``test_failed_replay``; the valid assertions in ``mdc_sched_sva``; ``a_replay_copies`` in ``mdc_sched_progress_sva``; ``mdc_sched_valid_history`` of ``make formal-history``. ``test_top_reset_edges.alert_in_first_armed_cycle`` covers the first armed cycle, with a parity error on the first list MRW and on the first ACT of held traffic, and ``alert_in_cycle_before_first_command`` an ALERT in the cycle before it.
   * - TC-2
     - A reset in mid-freeze.
     - None
     - None needed. The copies and both valid registers reset with the replay unit, so every valid is 0 from the first reset edge, as before.
     - ``test_top_replay.reset_during_replay``; ``dv/unit/replay`` ``test_reset_during_replay``
   * - TC-3
     - A power command offered in cycle ``A + 1``, which is withdrawn, and one offered during the freeze.
     - None
     - None needed. The withdrawal and the hold read copies equal to the former inputs, and the row valid drops the withdrawn command in the same cycle.
     - ``test_top_alert_sweep.alert_swept_across_run_time_mrw`` and ``alert_swept_across_power_down``
   * - TC-4
     - A freeze that starts while the command register holds a valid row and column command.
     - None
     - None needed. Both are hidden from the first frozen cycle and shown in the thaw cycle, as before.
     - ``test_top_pick_review.pk3_alert_freeze_in_each_stage``; the valid assertions in ``mdc_sched_sva``
   * - TC-5
     - The row and column commands decode their masks from the picked bank number. The case is an empty or two-bit pick, or an entry whose queue masks differ from its fields.
     - None
     - None needed. The age matrix is a strict total order, so a valid pick is one-hot, and an empty pick is never loaded as a command. The queue writes an entry's fields and masks together at admission, and an entry never admitted holds no class bit.
     - ``a_row_pick_onehot``, ``a_col_pick_onehot`` and ``a_entry_masks`` in ``mdc_sched_sva``, and the device model's rule checks. ``mdc_sched_valid_history`` of ``make formal-history`` proves the scheduler's outputs equal to those before the change, assuming that the masks agree with the fields and that the age order is total.
   * - TC-6
     - APB back-to-back writes, a read followed by a write to the same address, and refused writes, with the write controls taken in the setup phase.
     - None
     - None needed. APB4 holds the controls from setup through access, so the captured values equal the pins of the access phase.
     - ``test_top_regs.random_write_and_read_back`` and ``unmapped_and_unaligned_refused``, ``test_top_firewall_review.nonsecure_writes_to_secure_registers``, ``test_top_reg_events.retire_with_unused_lanes_does_nothing``; ``a_setup_held`` in ``mdc_regs_sva``; ``mdc_regs_history`` of ``make formal-history``, which proves the APB outputs equal to those before the change under the APB4 rules, and the write fields to the unit windows equal in every access phase. Outside the access phase those fields now show the last transfer's controls, which no unit reads without ``access`` or ``commit``
   * - TC-7
     - A write whose setup falls in the last reset cycle, so that its first access cycle is held for a wait state.
     - None
     - None needed. The controls are taken in the wait-state cycle, where APB4 still holds them, and the write completes in the next cycle, as before.
     - ``test_top_reset_edges.apb_write_across_reset_release``, with the setup phase on each edge from two before the one that samples ``rst_n`` high to the first edge outside reset
