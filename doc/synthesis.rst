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

The clock figure is the tool's estimate of the slow corner after layout.
``make synth`` on this tree gives these figures:

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Clock
     - met with 57 ps to spare (1,609 ps, 622 MHz)
   * - Cells
     - 947,661, of them 156,069 registers
   * - Area
     - 158,989 um\ :sup:`2`
   * - Latest path
     - The replay unit's replay register (``u_replay.u_ctrl.replay_q``) into
       a bank hit flag of sub-channel A's queue
       (``u_subch_a.u_txq.u_bank.hit_shared_q``), 56.8 ps to spare
   * - Run time
     - 392 seconds on 8 threads, 3.4 GB of memory at most, on a machine
       shared with other runs

The next latest paths are the same register into other bank hit flags of that
queue (59.5 ps to 62.6 ps to spare). At the block's ports, the reset
synchronizer reaches the DFI bank group output (``dfi_cmd_bg``) with 94.6 ps
to spare, the APB address reaches the register block's held word with
106.6 ps, and the APB strobes reach ``pslverr`` with 115.6 ps. Timed with
ideal clocks and before any repair, the worst endpoints in
``synth_checks.txt`` are sub-channel B's bank hit flags in the queue, from the
same replay register (556.7 ps late). The estimate repairs them.

The estimate moves by tens of picoseconds with changes elsewhere in the
design, also on paths whose own RTL is unchanged, so a small margin is thin.

The whole block has no routed and timed layout (see Whole block), so for it
the estimate is the only timing figure. Its units and sub-channel are laid out
as described under Layout.

Pipelined paths
~~~~~~~~~~~~~~~

The scheduler's row pick has a stage of its own for the per-bank rules. Each
bank's row rules (timing readiness, refresh and hammer blocks, drains, the
batch rule and the starved banks) are registered in ``mdc_sched_bank`` before
the per-entry class is formed, so the class register is fed by the queue's
registered ``bank_hot``, the registered rules and a few gates per bank. The
starvation head is found and registered in one stage. The stage delays a row
command for a queued request by one cycle, but not the early activate of an
admitted line, so it adds nothing to the idle read latency.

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

The queue keeps its next two free indexes in registers and refills them from
the lowest and highest free index of the pool, so that the admission grant
only selects between refills formed a cycle ahead. The refresh manager
compares each bank's stored activation count, and each bank group's stored
limiter sum, with the levels that every command outcome of the cycle would
give, so that the command only picks a registered result. The write data
buffer's ready to admission is a register computed a cycle ahead.

The paths below are pipelined or restructured in the same way. None of these
changes adds a timing exception, and the SDC has none.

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
       the low half. Synthesis of the whole block builds the full-width
       differences as ripple chains, although the mapper alone meets the clock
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

Area
----

``make synth-units`` was not run on this tree. Its last run, on the tree at
commit bf204b8, gave the cells and area below, and the layout table under
Layout gives each unit's cells on the tree of its layout. The release's RTL
differs from commit bf204b8 in the scheduler's split into more modules, which
``make equiv-sched`` and the proof described under Equivalence show to be the
same logic, and later trees change the queue, the scheduler, the ports and the
data path, so the figures below are out of date for those units. The cells column excludes the RAM and register-file macros, which
are counted apart. Logic that the tool moved across a unit's border is counted
in the unit where it ended up, so the split between neighbours, such as the
ports' write-data select and the admission arbiter, can shift from run to run.
The top level holds the glue between units. The clock figure of this run does
not count, because kept modules are timed apart. The run took 4 minutes 53
seconds on 2 threads (``SYNTH_THREADS=2``) with a peak of 1.6 GB.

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
picks. The mapper's region offset is taken from the lower-bound difference
instead of a subtraction of its own. For timing, each copy of the mapper keeps
local registers of the region bounds (552 bits) and registers its reciprocal
products in twenty parts.

The queue keeps its per-bank row-hit counts up to date, and the write data
buffer keeps its byte masks in the register-file macro, which saves cells in
both.

Layout
------

The block is placed and routed unit by unit and as whole sub-channels, every
unit at its shipped size. ``make pnr`` synthesizes each layout with its own
module as the top, places and routes it in the stock OpenROAD flow for ASAP7,
and times it after extraction at the slow corner (WC, 0.63 V, 100 C) and the
fast corner (BC, 0.77 V, 25 C). The tools are listed in ``tools/README.rst``.

Every layout uses the same settings, ``pnr/config.mk``, and the same
constraints, ``pnr/mdc_unit.sdc``. Two settings differ by unit. The
scheduler's utilization is 30 % instead of 35 %, which gives the router room
around its 8,857 pins. The sub-channel repairs hold to 20 ps past zero instead
of 10 ps, because its detailed routing took back 10.9 ps at a data pin of its
mask register file. A layout passes when every net is routed,
the router reports no violation, and no setup or hold slack is negative at
either corner.

Port budgets
~~~~~~~~~~~~

The constraints keep the 1,666 ps clock and its 40 ps of uncertainty. A port
of the block, and a unit port that a block port drives or reads, gets the
block's own budget of ``syn/mdc_top.sdc``: 550 ps of maximum and 30 ps of
minimum delay. ``make pnr-top`` gives every port of ``mdc_top`` this budget.

Every wire between two units is budgeted once, as a class of signals that one
unit drives and others read alike. A class has one split of the cycle and one
hold figure:

* The split is the time after the clock edge by which the signal must be at
  the receiver's pin. The 40 ps allowed for the wire between the units are on
  the driver's side.
* The hold figure is the earliest time after the clock edge at which the
  signal may change at the receiver's pin, at the fast corner.

Both sides of the wire are derived from these two figures:

.. list-table::
   :header-rows: 1

   * - Side
     - Maximum delay
     - Minimum delay
   * - Receiver's input
     - split
     - hold figure
   * - Driver's output
     - 1,666 - 40 + 40 - split
     - 40 - hold figure

The driver's maximum output delay and the receiver's maximum input delay
therefore add up to the period less the uncertainty plus the wire, and the
minimum delays to the uncertainty. A driver that meets its budget delivers the
signal at the split, and a receiver that meets its budget takes it there, so
the layouts of the two units together time the whole wire at both corners.
Where a signal passes through a unit without a register, the unit's layout
times the path from the input's split to the output's split, so the splits of
a chain add up across the units as well. Where a wire leaves the block and
also feeds another unit (the DFI data enables and the AXI handshakes that the
counters count), the driver takes the unit split, which is tighter than the
block budget.

The delays count from the clock at one of the unit's register clock pins
(``-reference_pin``), not from its clock port, because the neighbouring
unit's registers hang on the same clock tree. With delays counted from the
clock port, a path from a register to a port pays the whole clock tree of the
unit and a path from a port to a register gains it, and at the fast corner
every input needs a hold buffer chain as long as the tree.

Every port of a layout must fall in exactly one class. A port that matches no
class, or two, stops the layout with an error when the router reads the
constraints, so no port keeps a default budget unnoticed. The synthesis tool
reports the same line only as a warning.

The splits were placed where the present units leave the most room on both
sides. Each unit was synthesized alone against the unit budgets that the
split replaced, and every port group was timed with ideal clocks: the latest
arrival from a register at the slow corner on the driver's side, the longest path to a
register with its setup on the receiver's side, and the same shortest paths at
the fast corner. The split lies in the middle between the driver's arrival
plus the wire and the receiver's latest possible arrival, and the hold figure
in the middle between the driver's earliest arrival and what the receiver's
shortest path needs. Because each unit was synthesized to fit those budgets,
these figures are an upper bound on what its logic needs, and a
layout on the new budget can do better. Each class states the reason for its
split in the SDC.

Some chains do not fit the cycle on these figures, and their shortfall is
shared by the units along them. The layouts did better than these figures for
the queue and the counters, which meet (see Results):

* The replay unit's freeze and command gate registers drive the scheduler's
  freeze and ALERT gates on the command valids, and the queue reads the row
  and column valids and the commands deep into its bank state. On the
  synthesis figures the chain misses by about 175 ps, so the splits of the
  freeze (220 ps), the ALERT (230 ps) and the row valid (260 ps) leave the
  replay unit, the scheduler and the queue about 60 ps short each on those
  figures.
* The line counters of the performance unit take the admission grant through
  one gate of the top (split 1,370 ps), and their logic takes about 860 ps.
* The register interface passes the APB write data through the register
  block into a unit's refusal, and the register block returns the refusal on
  ``pslverr`` within the block budget. This misses by about 200 ps, so the
  write fields (775 ps) and the refusal (955 ps) leave the register block's
  input side, the unit and the register block's output side about 65 ps short
  each. The commit that the register block forms from the refusals (1,220 ps)
  leaves a unit about 400 ps to its registers.

The block's ``fw_default`` input, which sets the reset value of the default
access bits, is not timed, because you must tie it off or hold it stable
around the end of reset (see Reset in the firewall section of
``doc/interface.rst``). Against the block's budget it would need a hold chain
on the D pins of the default access bits, which the commit shares.

Some wires of the block are timed by no layout:

* The reset from the synchronizer is timed only at the receiving units (400 ps
  and 30 ps), because the synchronizer is glue of the top and is not laid out.
* The gates of the top and of the sub-channel between units (the ALERT gate,
  the replay gate on the power unit's timing bits, the shown command, the line
  counts and the AXI handshake counts) are counted in the 40 ps of wire
  allowance of the crossing they sit on. The sub-channel layout times its own
  gates, and the top's gates are not timed.
* The 40 ps of wire and the clock skew between two units are assumptions. The
  assembled block has not been timed with the units' parasitics, so the real
  length of the wires of ``mdc_top`` and the skew between the units' clock
  trees are not checked.

Running the layout
~~~~~~~~~~~~~~~~~~

``make pnr`` runs the layouts listed in ``pnr/units.txt``, longest first,
two at a time on two cores each, and then prints a table of
the figures with a verdict per layout. It fails when a layout misses or does
not finish. You can run one layout with ``make pnr-UNIT`` (for example
``make pnr-admit``), and the whole block with ``make pnr-top``. ``PNR_CORES``
sets the cores of one layout, and ``PNR_MEMORY_GB`` caps the memory of each of
its processes (6 GB by default, so a layout that outgrows the machine fails
alone). The Makefile gives the sub-channel 10 GB unless you set it. Each layout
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

Each layout below was run with ``make pnr-UNIT`` on two cores, mostly two
layouts at a time, on a machine shared with simulations and proofs, so the run
times are only a guide. The scheduler and the sub-channel were laid out on
this tree, and the queue at commit 81a99df, since which neither its RTL nor
the constraints have changed. The DFI data path and the AXI4 port were laid
out on a tree before the scheduler and the queue closed idle rows, whose RTL
of those two units is the same as this tree's. The other layouts are of an
earlier tree, before the queue's age count, the data path's forced completion
and the port's response override last changed. None of those modules, nor the
scheduler or the queue, is part of them, so they were built from the same RTL
as this tree. Every layout is on the port budgets above, except that the
layouts not run on this tree ran on earlier commits of the constraints. For
each of these the difference is only an input split that is earlier in the
present constraints, an input that its logic does not read, or the class of
ports that it does not have, so their layouts stand for the present
constraints. The only change since the DFI data path and the AXI4 port
were laid out is the class of the queue's valid flags (``queued``), which none
of these layouts has. The refresh manager ran without the present splits of
the initialization sequencer's register enable and write valid, and it has
neither port. The register block ran with the split of the power unit's
stopped flag 50 ps earlier than the present one, and it registers that flag
with 589 ps to spare.

The cells after synthesis are those of the layout's module synthesized alone
against ``pnr/mdc_unit.sdc``. The cells after layout count every placed cell
but fillers, taps and macros, with port, clock-tree and repair buffers, and the
area and utilization are taken over the same cells, macros included, and the
core. The slacks are the worst setup and hold slack in picoseconds. The run
time covers synthesis, layout and the GDS merge, and the peak memory is that of
the largest process of the flow.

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
     - 9,233
     - 12,631
     - 1,629
     - 42 %
     - 63.9 / 30.8
     - 150.3 / 8.5
     - 0
     - 0
     - 1:31
     - 434
   * - Transaction queue (``mdc_txq``)
     - 105,759
     - 149,372
     - 17,083
     - 44 %
     - 16.2 / 30.8
     - 64.6 / 9.6
     - 0
     - 0
     - 20:42
     - 2,302
   * - Scheduler (``mdc_sched``)
     - 63,507
     - 95,220
     - 11,317
     - 40 %
     - -166.5 / 26.1
     - -103.5 / 7.9
     - 0
     - 0
     - 31:21
     - 2,328
   * - Timing engine (``mdc_timing``)
     - 33,686
     - 35,679
     - 4,334
     - 37 %
     - 256.3 / 41.5
     - 330.5 / 10.6
     - 0
     - 0
     - 3:11
     - 651
   * - Refresh and row-hammer manager (``mdc_refresh``)
     - 23,487
     - 26,300
     - 3,406
     - 38 %
     - 249.5 / 33.9
     - 323.4 / 9.6
     - 0
     - 0
     - 0:58
     - 532
   * - Admission arbiter (``mdc_admit``)
     - 3,930
     - 8,781
     - 930
     - 59 %
     - 0.2 / 25.3
     - 29.5 / 10.4
     - 0
     - 0
     - 1:23
     - 417
   * - Write data buffer (``mdc_wdb``)
     - 23,211
     - 33,248
     - 7,591
     - 39 %
     - 85.6 / 15.3
     - 151.9 / 9.3
     - 0
     - 0
     - 2:45
     - 648
   * - AXI4 port front end (``mdc_axi_port``)
     - 54,084
     - 68,079
     - 15,026
     - 38 %
     - 23.4 / 18.8
     - 76.8 / 8.9
     - 0
     - 0
     - 3:25
     - 1,195
   * - DFI data path (``mdc_dfi_subch``)
     - 28,053
     - 36,339
     - 4,720
     - 41 %
     - 36.5 / 27.1
     - 92.4 / 6.7
     - 0
     - 0
     - 2:34
     - 653
   * - Command replay (``mdc_replay``)
     - 18,498
     - 24,334
     - 3,186
     - 41 %
     - -19.1 / 33.2
     - 50.4 / 8.7
     - 0
     - 0
     - 3:29
     - 493
   * - Register block (``mdc_regs``)
     - 22,564
     - 30,892
     - 3,946
     - 43 %
     - -18.4 / 24.7
     - 47.8 / 6.5
     - 0
     - 0
     - 5:07
     - 660
   * - Error manager (``mdc_err_mgr``)
     - 26,457
     - 32,200
     - 4,384
     - 40 %
     - -7.3 / 21.3
     - 66.2 / 9.2
     - 0
     - 0
     - 4:41
     - 604
   * - Counters (``mdc_perf``)
     - 33,679
     - 40,516
     - 5,683
     - 40 %
     - 0.9 / 30.9
     - 127.2 / 9.3
     - 0
     - 0
     - 5:30
     - 685
   * - Counter probes (``mdc_perf_probe``)
     - 442
     - 544
     - 66
     - 41 %
     - 210.1 / 30.1
     - 273.1 / 9.8
     - 0
     - 0
     - 1:01
     - 380
   * - Scrubber (``mdc_scrub``)
     - 1,143
     - 1,280
     - 101
     - 33 %
     - 18.9 / 44.8
     - 64.0 / 9.8
     - 0
     - 0
     - 0:54
     - 382
   * - Initialization sequencer (``mdc_init_seq``)
     - 9,547
     - 11,641
     - 1,577
     - 40 %
     - 3.0 / 38.5
     - 68.6 / 9.0
     - 0
     - 0
     - 1:45
     - 436
   * - Power unit (``mdc_power``)
     - 732
     - 1,159
     - 122
     - 48 %
     - 12.5 / 33.0
     - 51.0 / 10.2
     - 0
     - 0
     - 0:30
     - 383
   * - Sub-channel (``mdc_subch``)
     - 284,671
     - 357,553
     - 47,642
     - 41 %
     - -305.8 / 55.6
     - -157.8 / 6.9
     - 0
     - 0
     - 42:53
     - 5,319


Every layout routes every net without a router violation and meets hold at
both corners, and thirteen of the eighteen meet setup at both corners. The
scheduler and the sub-channel miss setup also between registers. The
misses of the replay unit, the register block and the error manager are on the
chains that the budgets share out (see Port budgets):

* The replay unit misses setup at the slow corner by 19.1 ps, from its failed
  and ALERT registers to ``ctrl_a.failed``, ``ctrl_b.failed`` and the command
  gates. These feed the scheduler's ALERT gate on the row valid.
* The register block misses by 18.4 ps, from a unit's refusal to
  ``pslverr``.
* The error manager misses by 7.3 ps, from the write strobe of the register
  interface to its refusal.

The scheduler misses setup by 166.5 ps at the slow corner (a total of
-6,900 ps) and by 103.5 ps at the fast corner, with hold met. The failing
endpoints were not listed one by one for this layout. Its two reported paths
are these:

* The ALERT input into the row valid (``issue.row_valid``) misses by 166.5 ps.
  The ALERT arrives at 230 ps and the row valid must leave by 220 ps, 40 ps
  of wire before its 260 ps split, so the scheduler's one gate and its port
  buffers cannot fit between them.
* Between registers, the command now issuing (``row_all_bank_ranks_q``)
  through the row slot's choice into the row command's bank mask
  (``row_bank_mask_q``) misses by 30.3 ps, with about 420 ps of buffers on the
  choice's fanout. The close of idle rows adds a source to that choice. On the
  tree before it, the scheduler met between registers with 41.1 ps to spare.

Loading the idle PRE's bank into a register of its own, beside the row bank
mask, would take it out of that mask's choice. That was not tried.

The sub-channel misses setup by 305.8 ps at the slow corner (a total of
-9,620 ps) and by 157.8 ps at the fast corner, and meets hold at both corners
(55.6 ps and 6.9 ps, with the hold margin of 20 ps that ``pnr/config.mk``
gives it). It ran on 3 cores under the address-space cap of 16 GB that the
Makefile now gives it (``PNR_MEMORY_GB``), because a run under the former cap
of 10 GB ended in detailed routing when an allocation failed. The failing endpoints were not
listed one by one for this layout. Its two reported paths are these:

* The replay unit's failed input (``replay.failed``, split at 190 ps) passes
  the sub-channel's gates and the scheduler's valid gate to
  ``sched_issue.row_valid`` and misses by 305.8 ps, about 300 ps of it in
  five gates and their buffers.
* Between registers, the scheduler's activate ranks of the command now issuing
  (``u_sched.row_act_ranks_q``) through the row slot's choice back into the
  same register miss by 81.5 ps, with about 250 ps of buffers on the choice's
  fanout. The close of idle rows adds a source to that choice. On the tree
  before it, the internal misses of this layout were 42.9 ps at most.

The internal misses move by tens of picoseconds from run to run with the
synthesis.

Whole block
~~~~~~~~~~~

``make pnr-top`` lays out ``mdc_top`` in one piece, with its 20 RAM macros
placed by the flow. It was not run on this tree. It has had two attempts, and
neither reached a routed and timed result, so the block is laid out only unit
by unit and as whole sub-channels.

The last attempt ran on a tree that registers ``dfi_rddata``,
``dfi_rddata_valid``, ``dfi_alert_n`` and ``urgent`` at the block's input but
precedes the read-latency, scheduler, register-window and write-buffer changes
of the release, with the constraints of that tree, on 8 cores under a cap of
18 GB (``PNR_CORES=8 PNR_MEMORY_GB=18``), on a machine shared with the unit
layouts and the simulations. The stages took:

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

The rows of the queue, the scheduler, both sub-channel wrappers and the top
level were run on this tree, two at a time, with the budget of 3,600 s. The
queue's row took 163 s, the scheduler's 85 s, and the sub-channel and
top rows 3 s or less. The rows of the DFI data path and the four ports were
run in the same way on a tree before the scheduler and the queue closed idle
rows, whose RTL of those modules is the same as this tree's. The data path's
row took 17 s and each port's 20 s or less. The other rows ran on an earlier
tree, before the queue's age count, the data path's forced completion and the
port's response override last changed. Their modules contain none of those,
nor the scheduler or the queue, so their RTL is the same as on this tree. They
were run two at a time with a budget of 5,400 s, and the power unit's and the
refresh manager's rows again after the last change of their RTL. The mapper's
row took 4,320 s, and every other row of the earlier tree ended within 20 s.
The machine was shared with the layouts and with simulations, so the times are
only a guide. Every row ended with a proof within its budget.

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
     - 4,320
   * - txq
     - ``mdc_txq``
     -
     - 101,276
     - don't care
     - proved
     - 163
   * - sched
     - ``mdc_sched``
     -
     - 69,712
     - none
     - proved
     - 85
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
     - 8
   * - err_mgr
     - ``mdc_err_mgr``
     -
     - 26,254
     - none
     - proved
     - 9
   * - init_seq
     - ``mdc_init_seq``
     -
     - 9,188
     - don't care
     - proved
     - 3
   * - perf
     - ``mdc_perf``
     -
     - 34,785
     - none
     - proved
     - 11
   * - replay
     - ``mdc_replay``
     -
     - 18,276
     - don't care
     - proved
     - 5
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
     - 728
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
     - 24,815
     - don't care
     - proved
     - 10
   * - wdb
     - ``mdc_wdb``
     -
     - 23,279
     - none
     - proved
     - 6
   * - dfi_subch
     - ``mdc_dfi_subch``
     -
     - 27,714
     - none
     - proved
     - 17
   * - port0
     - ``mdc_axi_port``
     - ``PORT_INDEX=0``
     - 54,029
     - don't care
     - proved
     - 18
   * - port1
     - ``mdc_axi_port``
     - ``PORT_INDEX=1``
     - 52,945
     - don't care
     - proved
     - 17
   * - port2
     - ``mdc_axi_port``
     - ``PORT_INDEX=2``
     - 52,809
     - don't care
     - proved
     - 19
   * - port3
     - ``mdc_axi_port``
     - ``PORT_INDEX=3``
     - 52,985
     - don't care
     - proved
     - 20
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
     - 3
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
     - 67
     - none
     - proved
     - 3

``make equiv-routed`` takes ``6_final.v`` of every layout that ``make pnr``
lists in ``pnr/units.txt``, from ``build/pnr/UNIT``, with the RTL file list
that the layout was synthesized from, so every unit and the sub-channel are
proved at full size. The routed netlist replaces the layout's own synthesis in
the proof, and the stages of that synthesis only guide the search.

The proofs below were run with ``make equiv-routed`` (which starts every proof
from one cycle of the unit's synchronous reset, ``rst_n=0``) on the routed
netlists of the layout table, on a machine shared with the layouts and
simulations. The queue's proof was run on the layout of commit 81a99df, whose
RTL of the queue is the same as this tree's, with the budget of 3,600 s. The
proofs of the DFI data path and the AXI4 port were run with the same budget on
a tree before the scheduler and the queue closed idle rows, whose RTL of those
units is the same as this tree's.

The scheduler's and the sub-channel's proofs were run on this tree's
layouts, the scheduler's in 123 s and the sub-channel's in 561 s.

The other proofs were run one at a time on an earlier tree, whose RTL of those
units is the same as this tree's. The mapper's proof ended without a verdict
after 5,392 s of its 5,400 s budget, with 37 compare points of its frame
arithmetic undecided. The synthesis stages of a unit with RAM macros are given
the macros' black boxes before the proof reads them, because a stage without
them is left out as a guide, and the sub-channel's proof needs its stages.

Where the layout folder holds the netlist that its own synthesis made against
the unit constraints, the proof synthesizes the unit again in the same way and
takes that run's stages as guides as well, but only when the netlist comes out
the same byte for byte. The queue's proof needs this. Guided only by a
synthesis at a bare period, which gives a different netlist, it ended without
a verdict within a budget of 3,000 s and again in a run stopped after about
7,000 s.

.. list-table::
   :header-rows: 1

   * - Layout
     - Module
     - Cells
     - Result
     - Proof (s)
   * - subch
     - ``mdc_subch``
     - 357,555
     - proved
     - 561
   * - sched
     - ``mdc_sched``
     - 95,220
     - proved
     - 123
   * - txq
     - ``mdc_txq``
     - 149,372
     - proved
     - 276
   * - axi_port
     - ``mdc_axi_port``
     - 68,079
     - proved
     - 20
   * - perf
     - ``mdc_perf``
     - 40,516
     - proved
     - 22
   * - dfi_subch
     - ``mdc_dfi_subch``
     - 36,339
     - proved
     - 15
   * - timing
     - ``mdc_timing``
     - 35,679
     - proved
     - 19
   * - err_mgr
     - ``mdc_err_mgr``
     - 32,200
     - proved
     - 21
   * - wdb
     - ``mdc_wdb``
     - 33,250
     - proved
     - 9
   * - replay
     - ``mdc_replay``
     - 24,334
     - proved
     - 12
   * - refresh
     - ``mdc_refresh``
     - 26,300
     - proved
     - 7
   * - init_seq
     - ``mdc_init_seq``
     - 11,641
     - proved
     - 13
   * - regs
     - ``mdc_regs``
     - 30,892
     - proved
     - 27
   * - power
     - ``mdc_power``
     - 1,159
     - proved
     - 1
   * - scrub
     - ``mdc_scrub``
     - 1,280
     - proved
     - 2
   * - perf_probe
     - ``mdc_perf_probe``
     - 544
     - proved
     - 2
   * - admit
     - ``mdc_admit``
     - 8,781
     - proved
     - 4
   * - addr_map
     - ``mdc_addr_map``
     - 12,631
     - no verdict
     - 5,392

Every layout on the present port budgets but the mapper's is proved equal to
the present RTL.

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

The results below are from ``build/synth/mdc_top.v`` of ``make synth`` on
this tree (947,661 cells).

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Result
   * - ``make gates``
     - ``test_top_basic`` on the RTL, then its trace of 11,185 rising
       edges on the netlist
     - The 10 tests pass on the RTL. Every edge but the 3 before the first
       reset is compared, with no mismatch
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
