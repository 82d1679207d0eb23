Synthesis
=========

The block is synthesized whole for the ASAP7 slow corner, with the RVT standard
cells, the one-port 64x256 RAM macro and the 64x64 register-file macro, against
``syn/mdc_top.sdc``. That file sets the 600 MHz clock (1,666 ps) with 40 ps of
uncertainty and gives every data port 550 ps of input or output delay, a third
of the cycle. The synthesis tool, its version and its options are listed in
``tools/README.rst``.

Running synthesis
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make synth``
     - The flattened design in ``build/synth``, the clock figure from the
       tool's estimate of the layout (wires, clock tree and port buffers), the
       latest path, in ``synth_estimate.txt`` the four latest paths of each
       kind with the largest operators, and in ``synth_checks.txt`` the worst
       endpoints timed with ideal clocks before any repair
   * - ``make synth-units``
     - The same design with every module kept and optimized across its
       borders, and the table of cells and area per unit in
       ``build/synth_units/area.txt``

Each run takes several minutes on a shared machine. You can set
``SYNTH_THREADS`` to limit the threads it uses. The run time and peak memory
are written to ``time.txt`` beside the netlist.

When the clock is missed by far, the tool stops aiming at it and lets every
path miss by about as much as the worst, so the one path that the log names
need not be the cause. Read the other paths in ``synth_estimate.txt`` first.

Timing
------

The clock figure is the tool's estimate of the slow corner after layout, from
``make synth``. ``make synth`` on the final tree of this change, with the
pickers' cancelled picks, the queue's registered free indexes, the registered
activate blocks, the write data buffer's registered ready and the per-port
firewalls, gives these figures:

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Clock
     - met with 39 ps to spare (1,627 ps, 614 MHz)
   * - Cells
     - 933,796, of them 155,808 registers
   * - Area
     - 157,562 um\ :sup:`2`
   * - Latest path
     - The replay unit's failed flag (``u_replay.u_ctrl.failed_q``) into
       sub-channel A's shared-hit flags of the queue (``hit_shared_q``),
       39.3 ps to spare
   * - Run time
     - 99 seconds on 4 threads (``SYNTH_THREADS=4``), 3.0 GB of memory at
       most

The next latest path is sub-channel A's scheduler, from the all-bank rank
flags of the command register into its activate rank flags (41.4 ps to
spare). Timed with ideal clocks and before any repair, the worst endpoints in
``synth_checks.txt`` are the queue's shared-hit flags from the replay unit's
replay flag (324 ps late), the queue's per-bank read and write counts from the
admitted line (267 ps late) and the register block's held word from ``paddr``
(237 ps late). The estimate repairs them, and no scheduler or refresh endpoint
is among the forty worst.

The tree before the cancelled picks met the clock with 10 ps to spare (1,656 ps,
926,737 cells), with its latest path in the scheduler's column pick. The
release tree before the pipeline changes missed the clock by 141 ps (1,807 ps,
897,448 cells). Its worst endpoints with ideal clocks were the scheduler's row
command masks from the queue's stored location (373 ps late), the queue's free
index from a port's staging pick (355 ps late) and the refresh manager's
activate blocks from the hammer limit register (326 ps late). The three
changes below remove those paths.

Pipelined paths
~~~~~~~~~~~~~~~

The scheduler's row pick has a stage of its own for the per-bank rules. Each
bank's row rules (timing readiness, refresh and hammer blocks, drains, the
batch rule and the starved banks) are registered in ``mdc_sched_bank`` before
the per-entry class is formed, so the class register is fed by the queue's
registered ``bank_hot``, the registered rules and a few gates per bank. The
starvation head is found and registered in one stage. A row command for a
queued request leaves one cycle later than before, and the admitted line's
early activate keeps its depth, so the idle read latency is unchanged.

The age matrices of both pickers run on the registered class bits. In front of
them the row picker leaves out only what registers give early: the entry whose
own command is issuing, and the entries that an activate or all-bank command of
their rank stops. The check of the winner's bank against the command now
issuing (a precharge or column command for the row picker, a closing row
command for the column picker) runs beside the matrices, and a winner that
meets it cancels the pick instead of letting the next oldest entry through
(see Row command slot in ``doc/interface.rst``). That check compares each
entry's bank number, copied in the class stage, with the command register's
fields. The command register keeps its 64-bit bank masks whole and gates them
with registered kind flags where they are read, so neither the late kind of a
pick nor the conflict is in series with them. The next cycle's merge state,
which arrives late, joins the class registers, the batch turn and the head's
claim only at the register, through forms computed for both of its values.
``make perf-random`` gives 75.5 % (78.2 % with same-bank refresh) and
``make perf-tile`` 94.6 % (96.6 %), and the idle read latency stays at 18
cycles (``make perf-latency``).

The queue keeps its next two free indexes in registers and refills them from
the lowest and highest free index of the pool, so that the admission grant
only selects between refills formed a cycle ahead. The refresh manager
compares each bank's stored activation count, and each bank group's stored
limiter sum, with the levels that every command outcome of the cycle would
give, so that the command only picks a registered result. The write data
buffer's ready to admission is a register computed a cycle ahead.

The scheduler's layout (``make pnr-sched``) was run twice on the structure
with the blind-cycle drop in front of the age matrices. The first run missed
setup by 350.5 ps at the slow corner, mostly because the queue's one-hot
location inputs had no budget and took the block's 550 ps. The constraints now
budget them at 250 ps, like the queue's other registered entry fields. The
second run missed setup by 216.0 ps at the slow corner and by 17.4 ps at the
fast corner, with both worst paths through the drop, the age matrices and the
select of the picked entry's bank into the row command masks.

On the final tree, with the cancelled picks, the layout routes every net with
no router violation (98,027 cells, 40.9 % utilization, 7 minutes on 4 cores)
and meets hold at both corners (35.3 ps and 9.6 ps), but misses setup by
78.3 ps at the slow corner and by 2.8 ps at the fast corner. These are the
worst paths at the slow corner:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
   * - Replay freeze and ALERT inputs through the valid gate to
       ``issue.col_valid`` and ``issue.row_valid``, whose budgets leave 176 ps
       and 76 ps between the pins
     - -78.3 ps and -70.1 ps
   * - ``queue.starved`` (600 ps budget) through the head's age matrix and
       select into the head's claim and bank registers
     - -55.1 ps
   * - Command register to ``issue.row_cmd`` (1,470 ps budget)
     - -51.7 ps
   * - Worst path between registers, the issuing activate's rank through the
       keep mask, the age matrices and the select into the row bank mask
     - -38.8 ps

An earlier run of the same pick structure, before the merge state was moved
to the registers, met every path between registers with 13.6 ps to spare, and
each of its misses started or ended at a port. The paths at ports are set by
the unit's budgets, and keeping the four freeze-gate pins side by side did not
help (-84.0 ps in a trial that is not kept). They are internal nets in the
sub-channel's layout.

The sub-channel's layout (``make pnr-subch``) on the final tree routes every
net with no router violation (349,785 cells, 40.5 % utilization, 13 minutes
on 4 cores) and meets hold at both corners (51.4 ps and 8.4 ps) and setup at
the fast corner (319.5 ps), but misses setup by 85.7 ps at the slow corner,
against 154.5 ps before. Its worst paths are still in the column picker, now
from the class register through the age matrices and the select into the last
bank group, the column bank mask and the column command register. About
560 ps of each goes to spreading a class bit to the 64 rows of the matrices,
which sit beside the queue's age registers. The row picker misses by up to
24.7 ps and the head register by up to 41.1 ps. Outside the scheduler only
the admission's write data (5.7 ps) and the queue's shared-hit flags (4.2 ps)
miss.

Earlier trees
~~~~~~~~~~~~~

The table gives the estimate of earlier trees, oldest first. The first row is
for the tree before the pipeline changes below. The power, initialization,
counter, error-manager, scrub and replay units were added over the first four
rows, and they account for most of the growth in cells. Each row is named by
the changes of its tree.

.. list-table::
   :header-rows: 1

   * - Tree
     - Clock
     - Cells
     - Area
     - Latest path
   * - Before the pipeline changes below
     - missed by 152 ps (1,818 ps, 550 MHz)
     - 756,243
     - 132,227 um\ :sup:`2`
     - Port write-line queue into the mapper's region compare
   * - After the changes, without the error manager
     - missed by 60 ps (1,726 ps, 579 MHz)
     - 805,755
     - 140,274 um\ :sup:`2`
     - Scheduler's row command register into the queue's per-bank row-hit
       summary
   * - After the changes, with the error manager
     - met with 42 ps to spare (1,624 ps, 616 MHz)
     - 842,974
     - 145,007 um\ :sup:`2`
     - Scheduler's rank mask of all-bank commands into its column command
       register
   * - Complete design with command replay
     - met with 17 ps to spare (1,649 ps, 606 MHz)
     - 885,223
     - 150,078 um\ :sup:`2`
     - Mapper's request register through the region compare into the selected
       reciprocal
   * - With the review fixes and the scaled poison pattern
     - met with 3 ps to spare (1,663 ps, 601 MHz)
     - 881,846
     - 149,981 um\ :sup:`2`
     - Scheduler's all-bank rank mask into its column tag register
   * - With the disable into self-refresh, the byte strobes and the
       oldest-first admission
     - met with 44 ps to spare (1,622 ps, 617 MHz)
     - 884,233
     - 150,080 um\ :sup:`2`
     - Scheduler's row command register into the queue's shared row-hit
       register
   * - With the queue's kept row-hit counts, the register block review and
       the byte masks in the register-file macro
     - met with 29 ps to spare (1,637 ps, 611 MHz)
     - 821,541
     - 142,393 um\ :sup:`2`
     - Mapper's line register into its region offset
   * - With the oldest-first admission ages and the held power command
     - met with 29 ps to spare (1,637 ps, 611 MHz)
     - 824,621
     - 142,345 um\ :sup:`2`
     - Queue's stored bank and row (``loc_q``) into the scheduler's column tag
       register
   * - With the block-input registers, the read-latency recovery, the
       register windows and the write buffer's parked admission
     - met with 59 ps to spare (1,607 ps, 622 MHz)
     - 824,184
     - not recorded
     - Reset synchronizer into ``s3_axi_awready``
   * - With the scheduler's starvation rules
     - missed by 314 ps (1,980 ps, 505 MHz)
     - 845,871
     - 145,346 um\ :sup:`2`
     - Mapper's line register through the region compare, which was built as
       a ripple chain. The miss was over 15%, so the other paths were let
       miss by as much
   * - With the starvation rules and the mapper's region compare split into
       halves
     - missed by 6 ps (1,672 ps, 598 MHz)
     - 858,371
     - 146,427 um\ :sup:`2`
     - Register block's age cap through the port's starved flag and the
       admission grant into the queue's free index (``alloc_idx_q``)
   * - With the port changes and the split region compare, before the
       queue's free lookups and the scheduler's location decode
     - met with 39 ps to spare (1,627 ps, 615 MHz)
     - 868,783
     - 147,733 um\ :sup:`2`
     - Port 1's staging pick (``pick_q``) into the queue's free index

The estimate moves by tens of picoseconds with changes elsewhere in the design,
as the three rows before the starvation rules show for the same RTL of the
port, mapper and admission, so a margin of 17 ps is thin. The last three rows,
and the release figure above, were synthesized with the settings of
``make synth``. The last three rows were built flat, and only the release run
built each repeated unit once.

The paths below were pipelined or restructured in the RTL. None of them adds a
timing exception, and the SDC has none.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
     - Cost
   * - Port address into the mapper's region compare
     - The mapper registers its request before the compare and keeps local
       copies of the region bounds, so the compare starts from registers next
       to it
     - One cycle on every mapped line
   * - Mapper arithmetic
     - The reciprocal multiply is split into products of four reciprocal bits
       by half the offset, which the next stage adds. The tile column is the
       offset's tile count less y times the tiles per row, which needs no
       shifter, and the tile-row product is split in two parts that the
       tile-number sum adds
     - None
   * - Write assembly
     - The burst under W is kept in a register, and both it and the next burst
       are ready before the W handshake picks between them
     - None
   * - Reorder-buffer heads
     - The burst queue and the slotted-line queue keep their heads in
       registers
     - None
   * - Line register through the mapper's region compare
     - Every bound compare and offset difference is split into a high and a
       low half, and the high half of the offset is formed for both borrows of
       the low half. Synthesis of the whole block had built the full-width
       differences as ripple chains, although the mapper alone met the clock
     - None
   * - Staging buffer into admission
     - Each sub-channel's offer is chosen a cycle ahead, for the case that the
       current offer is granted and for the case that it is kept, and the
       grant only selects between the two. A granted line leaves the staging
       buffer, and its write line is freed, a cycle after the grant. Offers and
       the granted admission data are AND-OR selects of one-hot picks
     - None. The bank-group block seen by the pick is one cycle old, so a
       line whose group has just filled can be offered and refused once
   * - Write indexes of the data path and the replay unit into the queue's
       bank-group counts, bank counts, hazard links and next-cycle merge
       state
     - Each free channel marks its entry in a one-hot vector, and every
       bank-group count picks one of four counts formed ahead from the
       stored count and the admission. The merge lines compare their owners
       with the write indexes, and the hazard links select from predecoded
       free indexes. The bank counts take the next column flags of a decoded
       line from its action and pick one of the counts formed ahead
     - None

The queue's free lookups were measured with the queue synthesized alone
against ``pnr/mdc_unit.sdc`` with the clock tightened to 1,566 ps, so that a
path that meets keeps 100 ps at 1,666 ps. The paths into ``sched.bank_hot``,
``sched.rmw_read``, the row-hit summaries and the age counters were set aside,
with ``verdict_loc`` too in a second run, so that the tool spends no effort on
them. By the tool's estimate every path from the write indexes into a register
then meets with more than 29 ps to spare, and the path from ``wr_ack_qidx`` to ``sched.merge_free_next`` misses by
1.4 ps. The tree before the change misses on ``group_full_q`` by 5 ps in the
same run. The decoder's tag into ``verdict_loc`` is still a lookup of 64
entries and misses by 13 to 18 ps at 1,566 ps in both trees. The queue and the
sub-channel were then laid out again, as given under Layout.

With the added mapper stage and the read-data register at the block's input,
the idle read latency is 18 cycles for a closed bank and for an open-row hit,
against the specification's limit of 20 (``make perf-latency``).

The whole block was laid out in one piece twice, and neither attempt reached a
routed and timed result (see Whole block), so for it the estimate is the only
timing figure. Its units and sub-channel are laid out as described under
Layout.

Area
----

``make synth-units`` was not run on the final tree of this change. It gives
the cells and area below for the tree at commit bf204b8. The layout table under
Layout gives each unit's cells on the final tree. The release's RTL differs from it only in the scheduler's split into more
modules, which ``make equiv-sched`` and the proof described under Equivalence
show to be the same logic. The cells column excludes the RAM
and register-file macros, which are counted apart. Logic that the tool moved
across a unit's border is counted in the unit where it ended up, so the split
between neighbours, such as the ports' write-data select and the admission
arbiter, can shift from run to run. The top level holds the glue between units.
The clock figure of this run does not count, because kept modules are timed
apart. The run took 4 minutes 53 seconds on 2 threads (``SYNTH_THREADS=2``)
with a peak of 1.6 GB. Since the run on the tree with the scheduler's
starvation rules (839,244 cells), the scheduler grew from 124,020 to 157,166
cells and the queue from 180,746 to 189,986. Between the two, the scheduler
took over the decode of every queue entry's location, and the queue's free
lookups were restructured for timing. How much of the growth each change
caused was not measured apart.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Macro area (um\ :sup:`2`)
   * - AXI4 port front end
     - 4
     - 171,854
     - 25,011
     - 16
     - 24,279
   * - Transaction queue
     - 2
     - 189,986
     - 23,610
     - 0
     - 0
   * - Scheduler
     - 2
     - 157,166
     - 18,654
     - 0
     - 0
   * - Write data buffer
     - 2
     - 41,287
     - 6,205
     - 6
     - 6,528
   * - Timing engine
     - 2
     - 62,921
     - 8,062
     - 0
     - 0
   * - DFI data path and ECC
     - 2
     - 52,992
     - 7,862
     - 0
     - 0
   * - Refresh and row-hammer manager
     - 2
     - 34,614
     - 4,928
     - 0
     - 0
   * - Performance counters
     - 1
     - 31,993
     - 4,716
     - 0
     - 0
   * - Address mapper
     - 4
     - 34,006
     - 4,707
     - 0
     - 0
   * - Admission arbiter
     - 2
     - 27,833
     - 3,957
     - 0
     - 0
   * - Error manager
     - 1
     - 25,259
     - 3,733
     - 0
     - 0
   * - Command replay
     - 1
     - 17,261
     - 2,604
     - 0
     - 0
   * - Registers
     - 1
     - 15,878
     - 2,314
     - 0
     - 0
   * - Initialization sequencer
     - 1
     - 7,994
     - 1,179
     - 0
     - 0
   * - Top level
     - 1
     - 15,107
     - 1,097
     - 0
     - 0
   * - Sub-channel wrapper
     - 2
     - 3,020
     - 223
     - 0
     - 0
   * - Power-down and self-refresh
     - 2
     - 1,368
     - 176
     - 0
     - 0
   * - Patrol scrubber
     - 2
     - 1,031
     - 129
     - 0
     - 0
   * - Performance counter probes
     - 2
     - 698
     - 99
     - 0
     - 0
   * - Reset synchronizer
     - 1
     - 2
     - 1
     - 0
     - 0
   * - Total
     -
     - 892,270
     - 119,269
     - 22
     - 30,807

Review of the largest units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The largest store held in flops is the write staging of each port, eight lines
of 512 data bits and 64 mask bits. It stays in flops because both sub-channels
can read it in the same cycle and every W beat writes it under byte strobes,
which the one-port macro without a write mask cannot serve, and its data array
is at the RAM wrapper's 4,096-bit limit.

The staging offers and the admission data are AND-OR selects of one-hot
picks, where earlier trees used priority chains. The mapper's region offset is
taken from the lower-bound difference instead of a subtraction of its own. In
earlier runs the mapper grew from 25,909 to 33,302 cells for timing, because
each copy keeps local registers of the region bounds (552 bits) and registers
its reciprocal products in twenty parts.

The queue keeps its per-bank row-hit counts up to date, and the write data
buffer keeps its byte masks in the register-file macro. When these changes
were made, together with a bank decode in the queue that the scheduler later
took over, two earlier runs of ``make synth-units`` saw the queue fall from
213,704 to 184,704 cells and the write data buffer from 72,575 to 42,023
cells.

Layout
------

The block is placed and routed unit by unit and as whole sub-channels, every
unit at its shipped size. ``make pnr`` synthesizes each layout with its own
module as the top, places and routes it in the stock OpenROAD flow for ASAP7,
and times it after extraction at the slow corner (WC, 0.63 V, 100 C) and the
fast corner (BC, 0.77 V, 25 C). The tools are listed in ``tools/README.rst``.

Every layout uses the same settings, ``pnr/config.mk``, and the same
constraints, ``pnr/mdc_unit.sdc``. The only setting that differs by unit is
the scheduler's utilization, 30 % instead of 35 %, which gives the router room
around its 8,857 pins. A layout passes when every net is routed,
the router reports no violation, and no setup or hold slack is negative at
either corner.

Port budgets
~~~~~~~~~~~~

The constraints keep the 1,666 ps clock and its 40 ps of uncertainty. A port
of the block, and a unit port that a block port drives or reads, gets the
block's own budget of ``syn/mdc_top.sdc``: 550 ps of maximum and 30 ps of
minimum delay, counted from the clock at the block's clock port.

Every port between two units is budgeted from what the neighbouring unit does
at that port. The budgets come in classes, one for each group of signals of an
interface that the neighbour drives or reads alike, and each class states its
reason in the SDC. They were measured on the tree before the merged queue,
register and write-buffer changes, with the block synthesized with the unit
borders kept and each unit then timed alone with ideal clocks:

* The maximum delay of an input is the latest arrival from the neighbour at
  the slow corner plus 40 ps for the wire between the units, rounded up to a
  step of the class. A neighbour that drives the port from a register gives
  150 to 250 ps, and one with logic after its register gives more (the
  admission grant into the ports, 1,250 ps).
* The minimum delay of an input is the neighbour's earliest arrival at the
  fast corner (30 to 110 ps).
* The maximum delay of an output is the neighbour's logic from the port to its
  first register, with its setup time, plus the same 40 ps of wire.
* The minimum delay of an output is the neighbour's shortest path from the port
  to a register less its hold time, which is negative where that path is
  shorter than the hold time (down to -30 ps into the ports' read-data skid
  register).

A neighbour's registers hang on the same clock tree as the unit's own, so the
budgeted delays count from the clock at one of the unit's register clock pins
(``-reference_pin``), not from the clock port. With delays counted from the
clock port, a path from a register to a port pays the whole clock tree of the
unit (350 ps at the slow corner in the AXI4 port) and a path from a port to a
register gains it, and at the fast corner every input needs a hold buffer chain
as long as the tree.

The queue's next-cycle merge state (``merge_free_next``) was measured later,
on the tree at commit c6a5a97, with the queue and the scheduler each synthesized
alone against these constraints and timed with ideal clocks. The queue computes
it from the write indexes of the data path and the replay unit, so it arrives
at 1,041 ps at the slow corner and no earlier than 55 ps at the fast corner. The
scheduler registers it and gates its read-modify-write picks with it, which
takes 352 ps with setup, and its shortest path is 3 ps longer than the hold
time. As a scheduler input it gets 1,100 ps and 50 ps, and as a queue output
400 ps and 0 ps.

The scheduler's ``alert`` input is the replay unit's command gate less a
failed replay, one gate in the sub-channel after the replay unit's registers.
The replay unit alone drives it at 149 ps at the slow corner and 56 ps at the
fast corner, so it joins the class of the other replay controls (250 ps and
35 ps).

The replay unit's write acknowledgements into the queue were measured on an
earlier tree, with the replay unit synthesized alone against these
constraints and timed with ideal clocks. The index (``wr_ack_qidx``) is read
from the acknowledgement queue at its read pointer. It arrives at 367 ps for
sub-channel A and 402 ps for sub-channel B at the slow corner, and no earlier
than 41 ps at the fast corner. The valid bit (``wr_ack_valid``) adds the age
compare of the queue's head and arrives at 464 ps, and no earlier than 71 ps.
The index gets 450 ps and 40 ps, and the valid bit 550 ps and 65 ps. Before
this measurement both shared one class of 600 ps and 65 ps.

The configuration outputs of the register block are registers and get 200 ps
and 30 ps. The reset comes from the synchronizer's register through the
block's reset tree, which the unit's own buffers continue, and gets 400 ps and
30 ps. The register interface between the register block and the units it
serves (``csr``), the interrupt and event lines and the idle and stop flags
were not measured apart and keep the block's budget.

The firewall ports between the register block and the AXI4 ports were
measured on the final tree, with both units synthesized alone and timed with
ideal clocks, and again on their layouts (``make pnr-regs`` and
``make pnr-axi_port``). The commit and the shadows are registers, but the
routed register block drives them through port buffers, so they leave it at
up to 249 ps and 264 ps after the clock at the slow corner, against 124 ps and
97 ps in synthesis. At the fast corner they leave no earlier than 53 ps and
37 ps. As port inputs they get 300 ps and 50 ps, and 350 ps and 35 ps. In the
port the commit fans out to the active setting and the burst counts, which
takes 391 ps with setup in synthesis, so the register block's commit output
gets 450 ps and 5 ps. The port's refusals leave it at up to 178 ps and its
settled and quiet flags at up to 330 ps, and as register block inputs they get
250 ps and 30 ps, and 400 ps and 50 ps.

The commit path fits the cycle in the layouts of both units. At the slow
corner, counted from the register clock pins, the commit leaves the register
block at 249 ps and reaches the burst counts of the port 818 ps after its
port, of which 364 ps are the commit's own logic and 453 ps are a hold chain
on the counts' D pins. The chain is there for ``axi_rready``, which keeps the
block's budget. With 40 ps for the wire between the units, the path takes
1,107 ps of the 1,606 ps that the capturing register allows. No hold buffer is
placed on the commit's own branch, because its shortest path in the port
meets hold by 83 ps at the fast corner with the 50 ps minimum.

The block's ``fw_default`` input, which sets the reset value of the default
access bits, is not timed, because you must tie it off or hold it stable
around the end of reset (see Reset in the firewall section of
``doc/interface.rst``). Against the block's budget it would need a hold chain
on the D pins of the default access bits, which the commit shares.

Running the layout
~~~~~~~~~~~~~~~~~~

``make pnr`` runs the layouts listed in ``pnr/units.txt``, longest first,
two at a time on two cores each, and then prints a table of
the figures with a verdict per layout. It fails when a layout misses or does
not finish. You can run one layout with ``make pnr-UNIT`` (for example
``make pnr-admit``), and the whole block with ``make pnr-top``. ``PNR_CORES``
sets the cores of one layout, and ``PNR_MEMORY_GB`` caps the memory of each of
its processes (6 GB by default, so a layout that outgrows the machine fails
alone). The sub-channel needs ``PNR_MEMORY_GB=10``. Each layout
leaves its results in ``build/pnr/UNIT``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``6_final.v``
     - Routed netlist, without fillers and taps
   * - ``6_final.def``
     - Routed layout
   * - ``top``, ``files.f``
     - Top module and RTL file list that the layout was built from
   * - ``summary.txt``
     - Figures of the table below
   * - ``flow.log``, ``flow/``
     - Logs, reports and the GDS of the flow

A rerun deletes the layout's earlier results.

The units are the modules that ``mdc_top`` and ``mdc_subch`` instantiate, each
laid out once for all of its instances, at the sizes of the RTL: the
transaction queue with 64 entries, the scheduler against the 64-entry queue,
and the AXI4 port with its 8 write staging lines. ``mdc_subch`` is laid out
whole at sub-channel index 0, with its RAM and register-file macros placed, so
that the glue and the paths between queue, scheduler, timing engine, refresh,
replay taps and data path are routed and timed as in the block. The
glue of ``mdc_top`` and the reset synchronizer are not laid out on their own.

Results
~~~~~~~

Each layout below was run with ``make pnr-UNIT`` on two or four cores, on a
machine shared with simulations and proofs, so the run times are only a guide.
The scheduler, the queue, the sub-channel, the AXI4 port and the register block
were laid out on the final tree of this change. The other units' RTL has not
changed since their layouts, and every one of their routed netlists is proved
equal to the final tree's RTL (see Equivalence), so their layouts stand for
it. The cells after
synthesis are those of the layout's module synthesized alone against
``pnr/mdc_unit.sdc``. The cells after layout count every placed cell but
fillers, taps and macros, with port, clock-tree and repair buffers, and the
area and utilization are taken over the same cells, macros included, and the
core. The slacks are the worst setup and hold slack in picoseconds. The run
time covers synthesis, layout and the GDS merge, and the peak memory is that of
the largest process of the flow. Sixteen of the eighteen layouts meet setup and
hold at both corners. The scheduler misses setup at both corners, mostly at its
ports, and the sub-channel at the slow corner in the scheduler's column picker
(see Pipelined paths).

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells after synthesis
     - Cells after layout
     - Area (um\ :sup:`2`)
     - Utilization
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Router violations
     - Unrouted nets
     - Run time (min:s)
     - Peak memory (MB)
   * - Address mapper (``mdc_addr_map``)
     - 9,018
     - 12,449
     - 1,622
     - 43 %
     - 133.1 / 27.9
     - 309.7 / 9.0
     - 0
     - 0
     - 1:25
     - 433
   * - Transaction queue (``mdc_txq``)
     - 105,890
     - 141,297
     - 16,343
     - 42 %
     - 45.4 / 22.7
     - 141.6 / 6.0
     - 0
     - 0
     - 12:08
     - 2,251
   * - Scheduler (``mdc_sched``)
     - 64,155
     - 98,027
     - 11,107
     - 41 %
     - -78.3 / 35.3
     - -2.8 / 9.6
     - 0
     - 0
     - 6:48
     - 2,923
   * - Timing engine (``mdc_timing``)
     - 33,224
     - 35,769
     - 4,373
     - 37 %
     - 537.5 / 43.0
     - 691.7 / 10.1
     - 0
     - 0
     - 2:12
     - 658
   * - Refresh and row-hammer manager (``mdc_refresh``)
     - 23,698
     - 26,556
     - 3,425
     - 38 %
     - 376.0 / 43.9
     - 683.1 / 9.7
     - 0
     - 0
     - 6:36
     - 534
   * - Admission arbiter (``mdc_admit``)
     - 3,917
     - 8,763
     - 922
     - 58 %
     - 80.8 / 30.9
     - 255.5 / 9.9
     - 0
     - 0
     - 1:32
     - 418
   * - Write data buffer (``mdc_wdb``)
     - 23,293
     - 33,572
     - 7,626
     - 40 %
     - 538.7 / 22.5
     - 639.4 / 6.1
     - 0
     - 0
     - 5:19
     - 673
   * - AXI4 port front end (``mdc_axi_port``)
     - 54,653
     - 85,924
     - 16,586
     - 42 %
     - 50.1 / 25.3
     - 260.3 / 9.1
     - 0
     - 0
     - 2:13
     - 1,235
   * - DFI data path (``mdc_dfi_subch``)
     - 27,917
     - 39,608
     - 5,062
     - 44 %
     - 176.2 / 46.0
     - 252.1 / 5.1
     - 0
     - 0
     - 2:22
     - 682
   * - Command replay (``mdc_replay``)
     - 18,512
     - 24,998
     - 3,225
     - 42 %
     - 94.6 / 42.1
     - 306.7 / 7.3
     - 0
     - 0
     - 2:04
     - 497
   * - Register block (``mdc_regs``)
     - 22,306
     - 33,553
     - 4,116
     - 45 %
     - 28.4 / 47.9
     - 297.5 / 9.0
     - 0
     - 0
     - 1:00
     - 668
   * - Initialization sequencer (``mdc_init_seq``)
     - 9,282
     - 12,608
     - 1,644
     - 43 %
     - 54.8 / 69.0
     - 281.5 / 9.8
     - 0
     - 0
     - 1:43
     - 438
   * - Error manager (``mdc_err_mgr``)
     - 25,976
     - 34,396
     - 4,526
     - 41 %
     - 33.2 / 43.5
     - 295.0 / 9.4
     - 0
     - 0
     - 2:57
     - 615
   * - Counters (``mdc_perf``)
     - 34,161
     - 47,877
     - 6,175
     - 44 %
     - 27.9 / 65.5
     - 295.5 / 7.5
     - 0
     - 0
     - 3:02
     - 722
   * - Counter probes (``mdc_perf_probe``)
     - 403
     - 539
     - 68
     - 43 %
     - 915.0 / 35.9
     - 994.5 / 8.9
     - 0
     - 0
     - 0:47
     - 380
   * - Power unit (``mdc_power``)
     - 708
     - 1,130
     - 118
     - 48 %
     - 367.0 / 41.9
     - 422.9 / 8.9
     - 0
     - 0
     - 0:59
     - 383
   * - Scrubber (``mdc_scrub``)
     - 1,120
     - 1,259
     - 100
     - 33 %
     - 21.1 / 43.0
     - 202.1 / 9.4
     - 0
     - 0
     - 1:02
     - 383
   * - Sub-channel (``mdc_subch``)
     - 280,708
     - 349,785
     - 46,955
     - 41 %
     - -85.7 / 51.4
     - 319.5 / 8.4
     - 0
     - 0
     - 13:00
     - 5,266



Every layout in the table routes every net without a router violation and
meets hold at both corners. The misses are these.

* The scheduler misses setup by 78.3 ps at the slow corner (a total of
  -3.5 ns) and by 2.8 ps at the fast corner. Most of its worst paths start or
  end at its ports, and the worst path between registers misses by 38.8 ps
  (see Pipelined paths). This is the second layout of the cancelled picks,
  after a first that missed by 98.6 ps, and the fourth of the scheduler's
  redesign.
* The sub-channel misses setup at the slow corner by 85.7 ps (a total of
  -5.0 ns) and meets it at the fast corner with 319.5 ps to spare. Its worst
  paths run in the scheduler's column picker, from the class register through
  the age matrices and the select into the last bank group, the column bank
  mask and the column command register. It is the second sub-channel layout
  of the new structure, after a first that missed by 154.5 ps.

The queue now meets at both corners. The write data buffer's ready, on which
it missed by 0.01 ps of setup and 1.0 ps of hold, is a register output of the
buffer that leaves it at 218 ps, and the queue budgets that input from the
buffer's layout (260 ps).

Whole block
~~~~~~~~~~~

``make pnr-top`` lays out ``mdc_top`` in one piece, with its 20 RAM macros
placed by the flow. It has had two attempts, and neither reached a routed and
timed result, so the block is laid out only unit by unit and as whole
sub-channels.

The first attempt ran on the tree before the merged queue, register and
write-buffer changes, with 550 ps and 30 ps on every port, under a cap of 12 GB
on two cores. It was stopped during clock tree synthesis after 81 minutes, with
8.0 GB in use and a worst setup slack of -714 ps before repair, from the
``urgent`` input into the write counters of the performance unit.

The second attempt ran on an earlier tree, which registers ``dfi_rddata``,
``dfi_rddata_valid``, ``dfi_alert_n`` and ``urgent`` at the block's input but
precedes the read-latency, scheduler, register-window and write-buffer changes
of the release, with the constraints of that tree, on 8
cores under a cap of 18 GB (``PNR_CORES=8 PNR_MEMORY_GB=18``). The machine was
shared with the unit layouts and the simulations. The stages took:

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
     - Result
   * - Synthesis
     - about 20 min
     - not recorded
     - 821,881 cells, 138,968 registers, estimate met with 14 ps to spare
   * - Floorplan and macro placement
     - 10 min
     - 3.6 GB
     - 20 macros placed
   * - Global and detailed placement
     - 27 min
     - 6.9 GB
     - legal placement
   * - Clock tree synthesis, repair and hold
     - 1 h 40 min
     - 11.2 GB
     - setup met after repair (+0.8 ps), then 86,408 hold buffers without
       repairing every hold check, leaving -333 ps of setup slack
   * - Global routing
     - stopped after about 23 min
     - 7.1 GB
     - an overflow of 920 tracks, and repair after it starting at -154 ps

After the clock tree the worst setup paths at the slow corner were the reset
synchronizer into the output ``dfi_init_start`` and the scheduler's pick stage
(``row_all_bank_ranks_q`` into ``col_banks_q``) of sub-channel B. During
repair, the worst ends were block inputs into their first registers
(``dfi_rddata`` into ``rddata_q`` at -727 ps, and the AXI inputs into the port
queues at up to -690 ps), because the flow places the pins around the whole
die, far from the sub-channel and port that read them. The run was stopped in
global routing, 3 hours 7 minutes after it started, to free the machine for
simulations.

Gate level
----------

The synthesized and routed netlists are checked against the RTL outside CI.
Equivalence proofs of the synthesized units cover every module of the block,
on the tree given under Equivalence, the port trace of the basic
top-level test is replayed on the full synthesized netlist, and that netlist
must leave reset with every control output known when all its registers start
unknown. The tools and their settings are listed in ``tools/README.rst``.

.. list-table::
   :header-rows: 1

   * - Target
     - Check
   * - ``make equiv``
     - Each unit is synthesized alone and proved equal to its RTL
   * - ``make equiv-routed``
     - Each routed layout of ``make pnr`` is proved equal to its RTL
   * - ``make gates``
     - ``test_top_basic`` runs on the RTL and records its port trace, which is
       then replayed on ``build/synth/mdc_top.v``
   * - ``make gates-xreset``
     - ``build/synth/mdc_top.v`` starts from unknown and leaves reset
   * - ``make gates-cocotb``
     - ``test_top_basic`` itself on ``build/synth/mdc_top.v``

You must run ``make synth`` before the ``gates`` targets, and ``make pnr``
before ``make equiv-routed``. ``GATE_NETLIST`` and ``PNR_DIR`` point them at
other results.

Equivalence
~~~~~~~~~~~

``make equiv`` synthesizes each unit with its own module as the top, with the
cells and options of ``make synth`` and the 1,666 ps clock, and proves the
netlist equal to the unit's RTL at the parameters of its instances. The proof
is one way: whatever state the netlist powers up in, it acts as the RTL does
from some start state, at every output and on every later cycle. The
sub-channel wrapper and the top level are proved with the units inside them as
black boxes, which are compared at their pins, so the proofs together cover
every module of the block. The RAM macro is a black box in every proof. You can
run one row with ``make equiv-ROW`` (for example ``make equiv-txq``). Two rows
run at a time.

A row passes only when the checker ends with a proof within its budget of time
(60 minutes unless ``EQUIV_WALL_S`` gives another) and of 8 GB. An undecided proof, a spent budget or a refused input fails
the row. Where a ``unique case`` of the RTL matches no item, the reference
holds an unknown value, which the netlist may fill as it likes. The rows with
"don't care" under unknowns were proved in this way.

``make equiv`` was run on the final tree of this change a few rows at a time,
each row once the RTL of its unit was final, with budgets of 3,600 s to
5,400 s, on a machine shared with the layouts and with simulations, so the
times are only a guide. The mapper's row took 3,197 s of its 3,600 s budget,
and every other row ended within 45 s. Every row whose result reads proved
ended with a proof within its budget.

.. list-table::
   :header-rows: 1

   * - Row
     - Module
     - Parameters
     - Cells
     - Unknowns in the RTL
     - Result
     - Proof (s)
   * - addr_map
     - ``mdc_addr_map``
     -
     - 9,078
     - none
     - proved
     - 3,197
   * - txq
     - ``mdc_txq``
     -
     - 99,095
     - don't care
     - proved
     - 41
   * - sched
     - ``mdc_sched``
     -
     - 65,391
     - none
     - proved
     - 22
   * - reset_sync
     - ``mdc_reset_sync``
     -
     - 4
     - none
     - proved
     - 1
   * - regs
     - ``mdc_regs``
     -
     - 22,233
     - don't care
     - proved
     - 7
   * - err_mgr
     - ``mdc_err_mgr``
     -
     - 26,254
     - none
     - proved
     - 8
   * - init_seq
     - ``mdc_init_seq``
     -
     - 9,139
     - don't care
     - proved
     - 3
   * - perf
     - ``mdc_perf``
     -
     - 34,785
     - none
     - proved
     - 9
   * - replay
     - ``mdc_replay``
     -
     - 18,276
     - don't care
     - proved
     - 6
   * - admit
     - ``mdc_admit``
     -
     - 3,913
     - none
     - proved
     - 2
   * - power
     - ``mdc_power``
     -
     - 717
     - don't care
     - proved
     - 1
   * - perf_probe
     - ``mdc_perf_probe``
     -
     - 429
     - none
     - proved
     - 1
   * - timing
     - ``mdc_timing``
     -
     - 30,867
     - none
     - proved
     - 8
   * - refresh
     - ``mdc_refresh``
     -
     - 24,813
     - don't care
     - proved
     - 11
   * - wdb
     - ``mdc_wdb``
     -
     - 23,279
     - none
     - proved
     - 5
   * - dfi_subch
     - ``mdc_dfi_subch``
     -
     - 27,948
     - none
     - proved
     - 18
   * - port0
     - ``mdc_axi_port``
     - ``PORT_INDEX=0``
     - 53,123
     - don't care
     - proved
     - 9
   * - port1
     - ``mdc_axi_port``
     - ``PORT_INDEX=1``
     - 53,332
     - don't care
     - proved
     - 10
   * - port2
     - ``mdc_axi_port``
     - ``PORT_INDEX=2``
     - 52,960
     - don't care
     - proved
     - 10
   * - port3
     - ``mdc_axi_port``
     - ``PORT_INDEX=3``
     - 53,044
     - don't care
     - proved
     - 9
   * - scrub_a
     - ``mdc_scrub``
     - ``SUBCH_INDEX=0``
     - 1,123
     - none
     - proved
     - 1
   * - scrub_b
     - ``mdc_scrub``
     - ``SUBCH_INDEX=1``
     - 1,123
     - none
     - proved
     - 1
   * - subch_a
     - ``mdc_subch``
     - ``SUBCH_INDEX=0``
     - 349
     - none
     - proved
     - 2
   * - subch_b
     - ``mdc_subch``
     - ``SUBCH_INDEX=1``
     - 349
     - none
     - proved
     - 2
   * - top
     - ``mdc_top``
     -
     - 65
     - none
     - proved
     - 1

``make equiv-routed`` takes ``6_final.v`` of every layout that ``make pnr``
lists in ``pnr/units.txt``, from ``build/pnr/UNIT``, with the RTL file list
that the layout was synthesized from, so every unit and the sub-channel are
proved at full size. The routed netlist replaces the layout's own synthesis in
the proof, and the stages of that synthesis only guide the search.

The proofs below were run with ``make equiv-routed`` (which starts every proof
from one cycle of the unit's synchronous reset, ``rst_n=0``) on the routed
netlists of the layout table, against the RTL of the final tree, on a machine
shared with the layouts and simulations. The scheduler, queue, sub-channel,
AXI4 port and register block layouts were proved on this tree. The other rows
are from the last release, and their units' RTL has not changed since.

Where the layout folder holds the netlist that its own synthesis made against
the unit constraints, the proof synthesizes the unit again in the same way and
takes that run's stages as guides as well, but only when the netlist comes out
the same byte for byte. The queue's proof needed this. Guided only by its own
synthesis at a bare period, whose netlist has 99,095 cells against the
layout's 105,890, it ended without a verdict after 2,989 s of a 3,000 s
budget, and again after about 7,000 s, when it was stopped.

.. list-table::
   :header-rows: 1

   * - Layout
     - Module
     - Cells
     - Result
     - Proof (s)
   * - subch
     - ``mdc_subch``
     - 349,785
     - no verdict
     - 5,383
   * - sched
     - ``mdc_sched``
     - 98,027
     - proved
     - 37
   * - txq
     - ``mdc_txq``
     - 141,297
     - proved
     - 46
   * - axi_port
     - ``mdc_axi_port``
     - 85,928
     - proved
     - 10
   * - perf
     - ``mdc_perf``
     - 47,877
     - proved
     - 13
   * - dfi_subch
     - ``mdc_dfi_subch``
     - 39,608
     - proved
     - 53
   * - timing
     - ``mdc_timing``
     - 35,769
     - proved
     - 45
   * - err_mgr
     - ``mdc_err_mgr``
     - 34,396
     - proved
     - 23
   * - wdb
     - ``mdc_wdb``
     - 33,574
     - proved
     - 34
   * - replay
     - ``mdc_replay``
     - 24,998
     - proved
     - 13
   * - refresh
     - ``mdc_refresh``
     - 26,556
     - proved
     - 97
   * - init_seq
     - ``mdc_init_seq``
     - 12,608
     - proved
     - 10
   * - regs
     - ``mdc_regs``
     - 33,553
     - proved
     - 8
   * - power
     - ``mdc_power``
     - 1,130
     - proved
     - 4
   * - scrub
     - ``mdc_scrub``
     - 1,259
     - proved
     - 3
   * - perf_probe
     - ``mdc_perf_probe``
     - 539
     - proved
     - 3
   * - admit
     - ``mdc_admit``
     - 8,763
     - proved
     - 7
   * - addr_map
     - ``mdc_addr_map``
     - 12,449
     - proved
     - 2,953

Every layout of the final tree but the sub-channel's is proved equal to the
final RTL. The sub-channel's proof had no verdict within its budget.

Gate-level test
~~~~~~~~~~~~~~~

The full netlist is too large for cocotb on this machine. Through the
simulator's VPI it passed 8 GB within two minutes, with its log still at time
0, and ``make gates-cocotb`` was stopped there, so it has not run. A smaller
queue depth cannot shrink the whole top, because the write data buffer holds
one line per queue entry and the RAM wrapper has no macro for a depth under
64. A top with only the port staging reduced was not tried.

``make gates`` therefore takes the test to the netlist by its port trace. It
first runs ``test_top_basic`` on the RTL with a recorder bound into ``mdc_top``,
which writes every input and output at each rising edge. It then drives the
recorded inputs into the netlist, with the ASAP7 RVT cell models and the RAM
model, and compares every output just before each edge. An output bit that the
trace holds as unknown is not compared, and the comparison starts three edges
into the first reset, because before the reset reaches the registers the RTL
reads unknown values as 0 where the netlist keeps them unknown. The testbench
reacts only to the outputs, so a netlist that gives the same outputs at every
edge takes the test along the same path to the same verdict.

``make gates-xreset`` runs ``dv/gates/tb_xreset.sv`` on the netlist in four
states with every register unknown. It parks every input at an idle value,
holds ``rst_n`` low for 8 cycles and checks every control output in the last 4
cycles of reset and the 64 cycles after it. It fails on any X or Z bit of these
outputs:

* ``awready``, ``wready``, ``bvalid``, ``arready`` and ``rvalid`` of every AXI
  port
* ``pready``, ``pslverr`` and ``irq``
* every DFI command output (``dfi_cmd_kind`` to ``dfi_cmd_mr_data``, which the
  specification sets to NOP with every field 0 in reset), ``dfi_wrdata_en``,
  ``dfi_rddata_en``, ``dfi_reset_n`` and ``dfi_init_start``

It also reports unknown bits of the data outputs (IDs, responses, ``rlast``,
``rdata``, ``prdata`` and ``dfi_wrdata``) without failing on them.

The results below are from ``build/synth/mdc_top.v`` of ``make synth`` on the
final tree of this change (933,796 cells).

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Result
   * - ``make gates``
     - ``test_top_basic`` on the RTL, then its trace of 11,131 rising edges on
       the netlist
     - The 10 tests pass on the RTL. 11,128 edges are compared with no
       mismatch, and the 3 edges before the first reset are not compared
   * - ``make gates-xreset``
     - 8 cycles of reset and 64 idle cycles on the netlist
     - After the first edge two control outputs and 1,780 data output bits are
       unknown. In the last 4 cycles of reset and the 64 cycles after it, no
       control output and no data output bit is unknown
   * - ``make gates-cocotb``
     - Not run
     - Stopped at 8 GB, with its log still at time 0

Both checks were seen to fail on a planted gate fault in a copy of a netlist.
With the AND gate that drives ``pready`` changed to an OR, the replay reported
its first mismatch at edge 7,447. With one AND gate of the write data buffer's
netlist changed to an OR, the equivalence check of that unit ended as not
equivalent in 7 s.

Limits
~~~~~~

These checks were not run or do not cover the following:

* ``make gates-cocotb`` has not run, because of the memory noted above. The
  cocotb test itself has therefore not run on a netlist, only its trace.
* The flat netlist of ``make synth`` is not proved as one piece. The unit
  proofs take the RTL through a synthesis of each unit with the same cells and
  options, and the glue between units is proved with the units as black boxes.
* The block was not laid out whole to the end, so there is no routed netlist
  of the top level. The routed netlists that were not proved are listed under
  Equivalence.
* The start from X is checked on an idle block. No request is driven before
  the check ends.
