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

``make synth`` fails when the estimate misses the 1,666 ps clock, and also
when the log holds no clock figure. ``make synth-units`` only reports. Each
run takes several minutes on a shared machine. You can set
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
     - met with 71 ps to spare (1,595 ps, 627 MHz)
   * - Cells
     - 923,993, of them 156,113 registers
   * - Area
     - 156,552 um\ :sup:`2`
   * - Latest path
     - The row command register of sub-channel A's scheduler
       (``u_subch_a.u_sched.row_cmd_q``) into a bank hit flag of that
       sub-channel's queue (``u_subch_a.u_txq.u_bank.hit_shared_q``), 70.8 ps
       to spare
   * - Run time
     - 141 seconds on 3 threads (``SYNTH_THREADS=3``), 3.0 GB of memory at
       most, on a machine shared with layouts and simulations

The next latest paths are the APB address into the register block's held word
(73.7 ps to spare), a stage of the mapper's frame arithmetic (76.5 ps) and the
same row command register into other bank hit flags (78.3 ps). Timed with
ideal clocks and before any repair, the worst endpoints in
``synth_checks.txt`` are sub-channel A's bank hit flags in the queue, from the
same register (312.8 ps late). The estimate repairs them.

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
around its 8,857 pins. The sub-channel and the register block repair hold to
20 ps past zero instead of 10 ps. The sub-channel's detailed routing took back
10.9 ps at a data pin of its mask register file, and the register block ended
1.8 ps short of hold at the fast corner on a feedthrough of the APB address to
a unit's window. Every layout repairs setup to 15 ps past zero, and its hold
repair keeps that setup slack, because detailed routing takes back a few
picoseconds of what the earlier repairs leave. A layout passes when every net
is routed, the router reports no violation, no setup or hold slack is
negative at either corner, and its routed netlist is proved equal to its RTL
(see Equivalence under Gate level).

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

The splits were then moved where both layouts of a crossing showed room, and
each class states in the SDC which figures placed it. A split moves only
between the two sides of its wire, so the two budgets of a crossing still add
up to the cycle. Three chains that crossed several units within one cycle were
taken apart in the RTL:

* The scheduler's command valids leave registers of the scheduler. The replay
  unit gives the next values of its freeze and ALERT gate, and the scheduler
  loads its own copies and its valid registers from them, so the replay
  unit's registers no longer reach the queue's bank state through the
  scheduler's gates in one cycle.
* The register block takes ``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` in
  the setup phase, with the address. A unit's refusal then starts from
  registers, and only the refusal and the register block's OR reach
  ``pslverr`` and the commits in the access phase.
* The scheduler's commands from the sub-channel into the replay unit have a
  class of their own, later than inside the sub-channel, because the replay
  unit passes the row command to the data path, which drives only the block's
  DFI command from it. The row fields of the replay unit's output therefore
  cross later than its column fields, which feed the write indexes.

The line counters of the performance unit take the admission grant through
one gate of the top (split 1,370 ps), and their logic takes about 860 ps.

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
two at a time on two cores each. It then proves every routed netlist equal to
its RTL (``make equiv-routed``), runs ``make gates`` and ``make gates-xreset``
on the netlist of ``make synth``, and prints the table of layout figures with a
verdict per layout, the proof results and the two gate-level results. It fails
when a layout misses or does not finish, when a proof ends without a pass, or
when a gate-level check fails, so you must run ``make synth`` first. On this
tree the 18 layouts took 35 minutes on an 8-core machine shared with
simulations. You can run one layout with ``make pnr-UNIT`` (for example
``make pnr-admit``), and the whole block with ``make pnr-top``. ``PNR_CORES``
sets the cores of one layout, and ``PNR_MEMORY_GB`` caps the memory of each of
its processes (6 GB by default, so a layout that outgrows the machine fails
alone). The Makefile gives the sub-channel 16 GB unless you set it. Each layout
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

Each layout below was run by one ``make pnr`` on this tree's RTL and
constraints (commit 327d188, since which only checkers, scripts and documents
have changed), two at a time on two cores each, on a machine shared with
simulations and proofs, so the run times are only a guide.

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
     - 12,632
     - 1,629
     - 42 %
     - 64.2 / 30.8
     - 150.4 / 8.3
     - 0
     - 0
     - 0:38
     - 434
   * - Transaction queue (``mdc_txq``)
     - 106,352
     - 139,394
     - 16,101
     - 42 %
     - 17.3 / 31.7
     - 65.0 / 4.0
     - 0
     - 0
     - 5:23
     - 2,279
   * - Scheduler (``mdc_sched``)
     - 59,017
     - 83,815
     - 9,816
     - 38 %
     - 9.1 / 28.9
     - 106.7 / 9.8
     - 0
     - 0
     - 7:06
     - 2,078
   * - Timing engine (``mdc_timing``)
     - 33,346
     - 35,688
     - 4,348
     - 37 %
     - 146.0 / 42.0
     - 221.0 / 10.4
     - 0
     - 0
     - 0:58
     - 655
   * - Refresh and row-hammer manager (``mdc_refresh``)
     - 23,739
     - 26,448
     - 3,425
     - 38 %
     - 242.1 / 35.6
     - 319.0 / 9.4
     - 0
     - 0
     - 1:07
     - 547
   * - Admission arbiter (``mdc_admit``)
     - 3,930
     - 8,782
     - 930
     - 59 %
     - 0.8 / 25.0
     - 29.9 / 10.2
     - 0
     - 0
     - 0:40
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
     - 1:01
     - 656
   * - AXI4 port front end (``mdc_axi_port``)
     - 54,084
     - 67,953
     - 15,000
     - 38 %
     - 20.4 / 18.1
     - 76.1 / 8.9
     - 0
     - 0
     - 2:32
     - 1,189
   * - DFI data path (``mdc_dfi_subch``)
     - 28,125
     - 37,047
     - 4,776
     - 41 %
     - 27.0 / 18.0
     - 85.2 / 7.9
     - 0
     - 0
     - 1:00
     - 667
   * - Command replay (``mdc_replay``)
     - 18,383
     - 24,463
     - 3,230
     - 42 %
     - 9.0 / 34.6
     - 53.2 / 1.7
     - 0
     - 0
     - 1:07
     - 499
   * - Register block (``mdc_regs``)
     - 22,392
     - 33,401
     - 4,153
     - 45 %
     - 6.5 / 16.2
     - 57.8 / 2.7
     - 0
     - 0
     - 1:59
     - 679
   * - Error manager (``mdc_err_mgr``)
     - 26,262
     - 31,692
     - 4,322
     - 39 %
     - 8.2 / 20.7
     - 54.6 / 8.9
     - 0
     - 0
     - 1:20
     - 618
   * - Counters (``mdc_perf``)
     - 34,195
     - 40,664
     - 5,663
     - 40 %
     - 7.2 / 36.7
     - 129.7 / 8.7
     - 0
     - 0
     - 1:46
     - 690
   * - Counter probes (``mdc_perf_probe``)
     - 455
     - 539
     - 65
     - 40 %
     - 206.2 / 22.0
     - 270.7 / 9.9
     - 0
     - 0
     - 0:25
     - 380
   * - Scrubber (``mdc_scrub``)
     - 1,143
     - 1,281
     - 101
     - 33 %
     - 26.8 / 44.0
     - 67.7 / 9.8
     - 0
     - 0
     - 0:28
     - 382
   * - Initialization sequencer (``mdc_init_seq``)
     - 9,384
     - 11,411
     - 1,554
     - 40 %
     - 16.7 / 33.6
     - 56.3 / 9.3
     - 0
     - 0
     - 1:00
     - 434
   * - Power unit (``mdc_power``)
     - 735
     - 1,163
     - 122
     - 48 %
     - 12.2 / 32.3
     - 50.8 / 9.2
     - 0
     - 0
     - 0:29
     - 382
   * - Sub-channel (``mdc_subch``)
     - 280,959
     - 347,313
     - 45,968
     - 40 %
     - 0.9 / 42.2
     - 127.2 / 15.4
     - 0
     - 0
     - 18:33
     - 5,286


Every layout routes every net without a router violation and meets setup and
hold at both corners. The margins are thin in places. The sub-channel meets
setup at the slow corner with 0.9 ps to spare and the admission arbiter with
0.8 ps, and the replay unit meets hold at the fast corner with 1.7 ps. Each
layout lists its 80 worst setup endpoints per corner in ``unit_paths.txt``
under ``flow/reports``.

The scheduler and the sub-channel missed setup by up to 305.8 ps on the
release tree. Three changes of the RTL closed them, and the port budgets were
moved with them (see Port budgets):

* The scheduler loads its own copies of the replay unit's freeze and ALERT
  gate from their next values, and drives its row and column valids from
  registers of their own, so the chain from the replay unit's registers
  through the scheduler's gates into the queue's bank state is gone.
* The row and column commands decode their bank and rank masks from the
  picked entry's bank number, so that each pick bit drives a few dozen gates
  instead of the entry's whole mask.
* The register block takes the APB write controls and data in the setup
  phase, so a unit's refusal starts from registers.

These changes keep the behaviour at the ports. ``make formal-history`` proves
the scheduler's outputs equal to those of the tree before them, given the
queue's rules, and the register block's APB outputs equal under the APB4
rules, with the write fields to the unit windows equal in every access phase
(see ``dv/formal/README.rst``). Design review rows TC-1 to TC-7 work the cases
through them.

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

The rows of the scheduler, the replay unit, the register block, both
sub-channel wrappers and the top level were run on this tree, two at a time,
with the budget of 3,600 s. The scheduler's row took 13 s, the register
block's 5 s, the replay unit's 3 s, and the sub-channel and top rows 1 s or
less each. The queue's row (163 s) was run in the same way on a tree before the
scheduler and the replay unit took their freeze from registers of their own,
and the rows of the DFI data path and the four ports on a tree before the
scheduler and the queue closed idle rows. The RTL of those modules is the
same as this tree's. The data path's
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
     - 60,911
     - none
     - proved
     - 13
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
     - 22,422
     - don't care
     - proved
     - 5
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
     - 18,299
     - don't care
     - proved
     - 3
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
     - 348
     - none
     - proved
     - 0
   * - subch_b
     - ``mdc_subch``
     - ``SUBCH_INDEX=1``
     - 348
     - none
     - proved
     - 0
   * - top
     - ``mdc_top``
     -
     - 68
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
netlists of the layout table, two at a time with the budget of 3,600 s, on a
machine shared with simulations. The synthesis stages of a unit with RAM
macros are given the macros' black boxes before the proof reads them, because
a stage without them is left out as a guide, and the sub-channel's proof
needs its stages.

The mapper's proof took 2,834 s. It had no verdict within its 5,400 s budget
while the proof was given the stages of both its own synthesis and the
layout's, because the checker then used only the ladder of stages and no hint
file (see ``tools/README.rst``), so every proof now takes the layout's stages
alone where its synthesis is made again exactly. The figures below are of one
``make pnr`` from a clean clone of this tree, after ``make synth``, which
passed with the layouts, the proofs and both gate-level checks.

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
     - 347,315
     - proved
     - 149
   * - sched
     - ``mdc_sched``
     - 83,815
     - proved
     - 21
   * - txq
     - ``mdc_txq``
     - 139,394
     - proved
     - 43
   * - axi_port
     - ``mdc_axi_port``
     - 67,957
     - proved
     - 12
   * - perf
     - ``mdc_perf``
     - 40,664
     - proved
     - 6
   * - dfi_subch
     - ``mdc_dfi_subch``
     - 37,047
     - proved
     - 13
   * - timing
     - ``mdc_timing``
     - 35,688
     - proved
     - 6
   * - err_mgr
     - ``mdc_err_mgr``
     - 31,692
     - proved
     - 5
   * - wdb
     - ``mdc_wdb``
     - 33,250
     - proved
     - 3
   * - replay
     - ``mdc_replay``
     - 24,463
     - proved
     - 3
   * - refresh
     - ``mdc_refresh``
     - 26,448
     - proved
     - 5
   * - init_seq
     - ``mdc_init_seq``
     - 11,411
     - proved
     - 2
   * - regs
     - ``mdc_regs``
     - 33,401
     - proved
     - 6
   * - power
     - ``mdc_power``
     - 1,163
     - proved
     - 0
   * - scrub
     - ``mdc_scrub``
     - 1,281
     - proved
     - 0
   * - perf_probe
     - ``mdc_perf_probe``
     - 539
     - proved
     - 0
   * - admit
     - ``mdc_admit``
     - 8,782
     - proved
     - 1
   * - addr_map
     - ``mdc_addr_map``
     - 12,632
     - proved
     - 2834

Every layout of the table is proved equal to this tree's RTL.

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
  of the top level.
* The start from X is checked on an idle block. No request is driven before
  the check ends.
