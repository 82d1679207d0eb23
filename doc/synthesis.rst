Synthesis
=========

The block is synthesized whole for the ASAP7 slow corner, with the RVT standard
cells and the one-port 64x256 RAM macro, against ``syn/mdc_top.sdc``. That file
sets the 600 MHz clock (1,666 ps) with 40 ps of uncertainty and gives every data
port 550 ps of input or output delay, a third of the cycle. The synthesis tool,
its version and its options are listed in ``tools/README.rst``.

Running synthesis
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``make synth``
     - The flattened design in ``build/synth``, the clock figure from the
       tool's estimate of the layout (wires, clock tree and port buffers) and
       the latest path
   * - ``make synth-units``
     - The same design with every module kept and optimized across its
       borders, and the table of cells and area per unit in
       ``build/synth_units/area.txt``

Each run takes several minutes on a shared machine. You can set
``SYNTH_THREADS`` to limit the threads it uses.

Timing
------

The clock figure is the tool's estimate of the slow corner after layout, from
``make synth``. The first row is for the tree before the changes below. The
power, initialization, counter, error-manager, scrub and replay units were added
between the rows, and they account for most of the growth in cells.

.. list-table::
   :header-rows: 1

   * - Run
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
   * - After the changes, complete design with command replay
     - met with 17 ps to spare (1,649 ps, 606 MHz)
     - 885,223
     - 150,078 um\ :sup:`2`
     - Mapper's request register through the region compare into the selected
       reciprocal
   * - Current tree, with the review fixes and the scaled poison pattern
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
   * - Merged tree with the queue's kept row-hit counts, the register block
       review and the byte masks in the register-file macro
     - met with 29 ps to spare (1,637 ps, 611 MHz)
     - 821,541
     - 142,393 um\ :sup:`2`
     - Mapper's line register into its region offset
   * - Final tree, with the oldest-first admission ages and the held power
       command
     - met with 29 ps to spare (1,637 ps, 611 MHz)
     - 824,621
     - 142,345 um\ :sup:`2`
     - Queue's stored bank and row (``loc_q``) into the scheduler's column tag
       register

The estimate moves by tens of picoseconds with changes elsewhere in the design,
as the last three rows show for the same RTL of the port, mapper and admission,
so a margin of 17 ps is thin.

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
       by half the offset, which the next stage adds. The tile column is the offset's tile count less y times the tiles
       per row, which needs no shifter, and the tile-row product is split in two
       parts that the tile-number sum adds
     - None
   * - Write assembly
     - The burst under W is kept in a register, and both it and the next burst
       are ready before the W handshake picks between them
     - None
   * - Reorder-buffer heads
     - The burst queue and the slotted-line queue keep their heads in
       registers
     - None
   * - Staging buffer into admission
     - Each sub-channel's offer is chosen a cycle ahead, for the case that the
       current offer is granted and for the case that it is kept, and the
       grant only selects between the two. A granted line leaves the staging
       buffer, and its write line is freed, a cycle after the grant. Offers and
       the granted admission data are AND-OR selects of one-hot picks
     - None. The bank-group block seen by the pick is one cycle old, so a
       line whose group has just filled can be offered and refused once

The added mapper stage raises the idle read latency to 18 cycles for a closed
bank and 19 for an open-row hit, against the limit of 20 (``make
perf-latency``).

The longest paths in a detailed timing report of the tree without the error
manager, worst first, are these:

* the scheduler's row command register and the admission register into the
  queue's per-bank row-hit summaries, which count hits over all 64 entries
  behind an 18-bit row compare per entry
* the scheduler's column tag into the queue's bank-group occupancy counts and
  full flags, and into the link update of the row chains
* the DFI read-data valid input into the read-capture slot
* the APB address input into the register block's decode registers

The whole block was tried once as one layout and did not reach routing, so for
it the estimate is the only figure. Its units and sub-channel are laid out as
described under Layout.

Area
----

``make synth-units`` gives the cells and area below, for the merged tree with
the queue's kept row-hit counts, the register block review and the byte masks
in the register-file macro. The later changes to the admission ages and the
held power command were not measured here. The cells column excludes the RAM and
register-file macros, which are counted apart. Logic that the tool moved across
a unit's border is counted in the unit where it ended up, so the split between
neighbours, such as the ports' write-data select and the admission arbiter,
can shift from run to run. The top level holds the glue between units. The
clock figure of this run does not count, because kept modules are timed apart.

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
     - 171,838
     - 24,520
     - 16
     - 24,279
   * - Transaction queue
     - 2
     - 184,704
     - 23,273
     - 0
     - 0
   * - Write data buffer
     - 2
     - 42,023
     - 6,285
     - 6
     - 6,528
   * - Scheduler
     - 2
     - 96,342
     - 11,990
     - 0
     - 0
   * - DFI data path and ECC
     - 2
     - 55,520
     - 8,119
     - 0
     - 0
   * - Timing engine
     - 2
     - 61,746
     - 7,918
     - 0
     - 0
   * - Refresh and row-hammer manager
     - 2
     - 35,393
     - 4,944
     - 0
     - 0
   * - Performance counters
     - 1
     - 31,994
     - 4,716
     - 0
     - 0
   * - Address mapper
     - 4
     - 31,675
     - 4,466
     - 0
     - 0
   * - Error manager
     - 1
     - 25,420
     - 3,768
     - 0
     - 0
   * - Admission arbiter
     - 2
     - 24,199
     - 3,581
     - 0
     - 0
   * - Command replay
     - 1
     - 17,323
     - 2,593
     - 0
     - 0
   * - Registers
     - 1
     - 15,749
     - 2,313
     - 0
     - 0
   * - Initialization sequencer
     - 1
     - 8,273
     - 1,215
     - 0
     - 0
   * - Top level
     - 1
     - 10,030
     - 861
     - 0
     - 0
   * - Sub-channel wrapper
     - 2
     - 3,055
     - 221
     - 0
     - 0
   * - Power-down and self-refresh
     - 2
     - 1,364
     - 175
     - 0
     - 0
   * - Patrol scrubber
     - 2
     - 1,021
     - 129
     - 0
     - 0
   * - Performance counter probes
     - 2
     - 683
     - 100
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
     - 818,354
     - 111,187
     - 22
     - 30,807

Review of the largest units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The largest store held in flops is the write staging of each port, eight lines
of 512 data bits and 64 mask bits. It stays in flops because both sub-channels
can read it in the same cycle and every W beat writes it under byte strobes,
which the one-port macro without a write mask cannot serve, and its data array
is at the RAM wrapper's 4,096-bit limit.

The staging offers and the admission data were selected by priority chains,
although their selects are one-hot, and are now AND-OR selects. The mapper's
region offset is taken from the lower-bound difference instead of a subtraction
of its own. The mapper grew from 25,909 to 33,302 cells for timing, because
each copy keeps local registers of the region bounds (552 bits) and registers
its reciprocal products in twenty parts.

The queue now keeps its per-bank row-hit counts up to date and decodes each
entry's bank, and the write data buffer keeps its byte masks in the
register-file macro. Between the last two runs of ``make synth-units`` this
took the queue from 213,704 to 184,704 cells and the write data buffer from
72,575 to 42,023 cells.

Layout
------

The block is placed and routed unit by unit and as whole sub-channels, every
unit at its shipped size. ``make pnr`` synthesizes each layout with its own
module as the top, places and routes it in the stock OpenROAD flow for ASAP7,
and times it after extraction at the slow corner (WC, 0.63 V, 100 C) and the
fast corner (BC, 0.77 V, 25 C). The tools are listed in ``tools/README.rst``.

Every layout uses the same settings, ``pnr/config.mk``, and the same
constraints, ``pnr/mdc_unit.sdc``. A layout passes when every net is routed,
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

The configuration outputs of the register block are registers and get 200 ps
and 30 ps. The reset comes from the synchronizer's register through the
block's reset tree, which the unit's own buffers continue, and gets 400 ps and
30 ps. The register interface between the register block and the units it
serves (``csr``), the interrupt and event lines and the idle and stop flags
were not measured apart and keep the block's budget.

Running the layout
~~~~~~~~~~~~~~~~~~

``make pnr`` runs the layouts listed in ``pnr/units.txt``, the units and then
the sub-channel, two at a time on two cores each, and then prints a table of
the figures with a verdict per layout. It fails when a layout misses or does
not finish. You can run one layout with ``make pnr-UNIT`` (for example
``make pnr-admit``), and the whole block with ``make pnr-top``. ``PNR_CORES``
sets the cores of one layout, and ``PNR_MEMORY_GB`` caps the memory of each of
its processes (6 GB by default, so a layout that outgrows the machine fails
alone). Each layout leaves its results in ``build/pnr/UNIT``:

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
replay taps and data path are routed and timed as they will be built. The
glue of ``mdc_top`` and the reset synchronizer are not laid out on their own.

Results
~~~~~~~

The figures below are from ``make pnr-UNIT`` on the merged tree with the
constraints above, before the changes to the admission ages and the held power
command. The cells after synthesis are those of the layout's module
synthesized alone against ``pnr/mdc_unit.sdc``. The cells after layout count
every placed cell but fillers and taps, with port, clock-tree and repair
buffers, and the area and utilization are taken over the same cells, macros
included, and the core. The slacks are the worst setup and hold slack in
picoseconds. The run time covers synthesis, layout and the GDS merge, and the
peak memory is that of the largest process of the flow.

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
     - 8,588
     - 12,054
     - 1,586
     - 44 %
     - 143.4 / 28.9
     - 323.7 / 9.1
     - 0
     - 0
     - 2:27
     - 431
   * - Transaction queue (``mdc_txq``)
     - 82,179
     - 116,244
     - 13,480
     - 44 %
     - -244.2 / 22.0
     - 1.8 / 9.8
     - 0
     - 0
     - 34:44
     - 1,903
   * - Sub-channel (``mdc_subch``)
     - 243,836
     - 314,216
     - 41,787
     - 41 %
     - -110.9 / 28.0
     - 254.8 / 8.3
     - 0
     - 0
     - 59:12
     - 5,544
   * - Timing engine (``mdc_timing``)
     - 34,252
     - 37,712
     - 4,535
     - 38 %
     - 542.8 / 36.8
     - 699.0 / 9.8
     - 0
     - 0
     - 4:06
     - 667
   * - Refresh and row-hammer manager (``mdc_refresh``)
     - 17,045
     - 20,474
     - 2,747
     - 40 %
     - 75.2 / 44.6
     - 692.9 / 9.6
     - 0
     - 0
     - 2:29
     - 465
   * - Admission arbiter (``mdc_admit``)
     - 3,922
     - 8,668
     - 925
     - 58 %
     - 33.3 / 28.8
     - 172.4 / 10.4
     - 0
     - 0
     - 1:44
     - 417
   * - Write data buffer (``mdc_wdb``)
     - 21,988
     - 32,714
     - 7,379
     - 40 %
     - -1.2 / 26.2
     - 176.8 / 9.0
     - 0
     - 0
     - 2:56
     - 634
   * - AXI4 port front end (``mdc_axi_port``)
     - 47,132
     - 76,734
     - 15,766
     - 42 %
     - -109.5 / -87.9
     - -88.1 / -64.2
     - 0
     - 0
     - 6:48
     - 1,162

Every layout in the table routes every net without a router violation. The
mapper, the timing engine, the refresh manager and the admission arbiter meet
setup and hold at both corners. The queue, the sub-channel, the write data
buffer and the AXI4 port miss, as described below.

The sub-channel was laid out whole on the merged tree with its two RAM macros
and its register-file macro placed by the flow. It routes every net with no
router violation and meets hold at both corners, but misses setup at the slow
corner by 111 ps, from the DFI input ``dfi_rddata_valid`` into the data path's
read-capture slots (``u_dfi.capture_slot_q``). That input is a port of the
block with the block's budget of 550 ps, and in the sub-channel the capture
slots lie farther from it than in the data path laid out alone. During repair
after the clock tree its worst path was the scheduler's pick stage, at
-267 ps. After routing that path is no worse than -111 ps, and its own slack was
not reported apart.

The layouts of this table were made from three states of the constraints, all
on RTL that is the same as that of the merged tree for the unit concerned:

* The mapper, the queue and the sub-channel (first rows) used the final
  ``pnr/mdc_unit.sdc``.
* The timing engine, the refresh manager, the admission arbiter, the write
  data buffer and the AXI4 port used the same budgets and clock reference, but
  the reset still had the block's budget of 550 ps and 30 ps counted from the
  clock port. Their RTL did not change after that run.

The DFI data path met every check (13.8 ps of setup slack at the slow corner
and 4.4 ps of hold slack at the fast corner) with the first budgets, which
counted from the clock port, on the tree before the register and queue
changes. That run does not count for the final constraints, and it was not
repeated.

The other units (the DFI data path, the scheduler alone, the registers, the error manager, the
counters, replay, the initialization sequencer, power, the scrubber and the
counter probes) were not laid out again on the merged tree in the time, so
they have no row here. Their earlier layouts, with the block's budget on every
port, do not apply to the merged tree.

The misses and their causes are these:

* The transaction queue misses setup at the slow corner by 244 ps, from its
  data path input ``dpath.wr_out_qidx`` to its scheduler output
  ``sched.merge_free_next``. The merged queue renamed ``merge_free`` to
  ``merge_free_next`` and computes it through logic from the data path, and
  no class of the constraints names the new output, so it kept the block's
  550 ps counted from the clock port. Its budget has to be measured from the
  merged scheduler and added to the queue's class, which was not done in the
  time. The budgets between queue and scheduler were measured on the RTL
  before that change.
* The write data buffer misses setup at the slow corner by 1.2 ps, from the
  reset into its ``wdb.adm_ready`` output, and the AXI4 port misses setup by
  110 ps and hold by 88 ps at the slow corner and by 88 ps and 64 ps at the
  fast corner, from the reset and the ``urgent`` input into its admission
  outputs (``admit0.valid``, ``admit0.line``). These runs had the reset at the
  block's budget, counted from the clock port while the outputs count from the
  unit's register clock. The ``urgent`` input is a block port with the block's
  budget of 550 ps, and it passes through the port into the admission
  arbiter's pick, which takes about 1,100 ps after the border, so this path
  cannot meet both its setup and its hold budget in any split. The fix is in
  the RTL: register ``urgent`` in the port before it joins the offered line.
  The whole-block layout shows the same input as its worst path.
* The AXI4 port's earlier hold miss from ``rdret1.data`` into
  ``u_rob.skid_data_q`` was addressed by the budget alone, with no RTL change.
  The data path drives ``rdret.data`` through one gate after its result
  register, so the input now has a minimum delay of 50 ps (from 30 ps) and a
  maximum of 400 ps (from 550 ps), which leaves hold repair the setup margin
  it lacked. The port's worst hold paths are now the reset and ``urgent``
  paths above, so the read-data path is no longer the worst, but the port as
  a whole still misses.
* The scheduler's earlier setup miss from ``merge_free`` into
  ``col_banks_q`` came from the 550 ps input budget. The queue drives that
  signal from a register (arrival 82 ps), and it now has 150 ps. The merged
  scheduler was not laid out alone in the time. In the sub-channel layout its
  pick stage (``row_all_bank_ranks_q`` and ``col_banks_q`` into the column and
  row command registers) was the worst internal path, at -325 ps after
  placement and -267 ps during repair after the clock tree.

Two attempts were made at the port: the first with the budgets counted from
the clock port (-274 ps of setup slack during repair, stopped there), the
second with the clock reference (the row above). The queue, the write data
buffer and the sub-channel had one attempt each.


Whole block
~~~~~~~~~~~

``make pnr-top`` lays out ``mdc_top`` in one piece, with its 20 RAM macros
placed by the flow. It was tried once, on the tree before the merged queue,
register and write-buffer changes and with the constraints of that tree (550 ps
and 30 ps on every port), under a cap of 12 GB on two cores. Synthesis gave
884,233 cells. Floorplan, macro placement and global placement took about 55
minutes, the largest step (global placement) used 7.2 GB, and after detailed
placement the worst setup slack at the slow corner was -360 ps, from the
``urgent`` input into the write counters of the performance unit. The run was
stopped during clock tree synthesis, 81 minutes after it started, with 8.0 GB
in use and a worst setup slack of -714 ps before repair, to free the cores for
the unit and sub-channel layouts. It did not reach routing, so the unit and
sub-channel layouts are the sign-off.

Gate level
----------

The synthesized and routed netlists are checked against the RTL outside CI.
Equivalence proofs cover every module of the block, the port trace of the basic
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

A row passes only when the checker ends with a proof within its budget of 60
minutes and 8 GB. An undecided proof, a spent budget or a refused input fails
the row. Where a ``unique case`` of the RTL matches no item, the reference
holds an unknown value, which the netlist may fill as it likes. The rows with
"don't care" under unknowns were proved in this way. The results below are
from ``make equiv`` on the tree before the merged queue, register and
write-buffer changes, and were not run again on the merged tree. The mapper's
row took 27 to 51 minutes on the shared machine, and every other row took under
8 minutes. The mapper's row was run on an earlier state of the RTL, for which
its reference, written from the mapper's RTL, is the same byte for byte.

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
     - 8,652
     - none
     - proved
     - 3039
   * - txq
     - ``mdc_txq``
     -
     - 105,588
     - don't care
     - proved
     - 421
   * - sched
     - ``mdc_sched``
     -
     - 46,887
     - none
     - proved
     - 270
   * - dfi_subch
     - ``mdc_dfi_subch``
     -
     - 28,037
     - none
     - proved
     - 123
   * - timing
     - ``mdc_timing``
     -
     - 30,867
     - none
     - proved
     - 47
   * - refresh
     - ``mdc_refresh``
     -
     - 18,043
     - don't care
     - proved
     - 31
   * - wdb
     - ``mdc_wdb``
     -
     - 35,986
     - none
     - proved
     - 34
   * - admit
     - ``mdc_admit``
     -
     - 3,913
     - none
     - proved
     - 8
   * - power
     - ``mdc_power``
     -
     - 715
     - don't care
     - proved
     - 6
   * - perf_probe
     - ``mdc_perf_probe``
     -
     - 429
     - none
     - proved
     - 4
   * - port0
     - ``mdc_axi_port``
     - PORT_INDEX 0
     - 48,163
     - don't care
     - proved
     - 49
   * - port1
     - ``mdc_axi_port``
     - PORT_INDEX 1
     - 49,141
     - don't care
     - proved
     - 54
   * - port2
     - ``mdc_axi_port``
     - PORT_INDEX 2
     - 48,377
     - don't care
     - proved
     - 51
   * - port3
     - ``mdc_axi_port``
     - PORT_INDEX 3
     - 48,356
     - don't care
     - proved
     - 46
   * - scrub_a
     - ``mdc_scrub``
     - SUBCH_INDEX 0
     - 1,123
     - none
     - proved
     - 4
   * - scrub_b
     - ``mdc_scrub``
     - SUBCH_INDEX 1
     - 1,123
     - none
     - proved
     - 3
   * - subch_a
     - ``mdc_subch``
     - SUBCH_INDEX 0, units as boxes
     - 346
     - none
     - proved
     - 6
   * - subch_b
     - ``mdc_subch``
     - SUBCH_INDEX 1, units as boxes
     - 346
     - none
     - proved
     - 8
   * - reset_sync
     - ``mdc_reset_sync``
     -
     - 4
     - none
     - proved
     - 2
   * - regs
     - ``mdc_regs``
     -
     - 13,177
     - don't care
     - proved
     - 23
   * - err_mgr
     - ``mdc_err_mgr``
     -
     - 26,355
     - none
     - proved
     - 61
   * - init_seq
     - ``mdc_init_seq``
     -
     - 9,360
     - don't care
     - proved
     - 18
   * - perf
     - ``mdc_perf``
     -
     - 33,798
     - none
     - proved
     - 76
   * - replay
     - ``mdc_replay``
     -
     - 18,262
     - don't care
     - proved
     - 32
   * - top
     - ``mdc_top``
     - units as boxes
     - 70
     - none
     - proved
     - 6

``make equiv-routed`` takes ``6_final.v`` of every layout that ``make pnr``
lists in ``pnr/units.txt``, from ``build/pnr/UNIT``, with the RTL file list
that the layout was synthesized from, so every unit and the sub-channel are
proved at full size. The routed netlist replaces the layout's own synthesis in
the proof, and the stages of that synthesis only guide the search.

Of the routed layouts of the merged tree, only the mapper's was run, with
``make equiv-routed-addr_map`` against the RTL of the merged tree, on one
thread. It failed: the checker spent its budget of 3,600 s with 37 compare
points of one register group still undecided, and ended
without a verdict (exit 2).

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Unknowns in the RTL
     - Result
     - Proof (s)
   * - addr_map
     - ``mdc_addr_map``
     - 12,054
     - none
     - undecided, fails
     - 3,593 (budget spent)

The proofs of the other routed layouts (the queue, the timing engine, the
refresh manager, the admission arbiter, the write data buffer and the AXI4
port) and of the sub-channel were not run, because the cores went to the
layouts and to synthesis of the merged tree, and the sub-channel did not reach
a routed netlist. Their earlier proofs were of layouts at reduced sizes or with
other constraints, and do not apply.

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

The results below are from ``build/synth/mdc_top.v`` of this tree (884,233
cells).

.. list-table::
   :header-rows: 1

   * - Target
     - Run
     - Result
   * - ``make gates``
     - ``test_top_basic`` on the RTL, then its trace of 11,046 rising edges on
       the netlist
     - The 10 tests pass on the RTL. 11,043 edges are compared with no
       mismatch, and the 3 edges before the first reset are not compared. The
       replay takes about 2 minutes and 1.8 GB
   * - ``make gates-xreset``
     - 8 cycles of reset and 64 idle cycles on the netlist
     - After the first edge one control output and 1,780 data output bits are
       unknown. In the last 4 cycles of reset and the 64 cycles after it, no
       control output and no data output bit is unknown. The run takes 18 s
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
* The flat netlist of ``make synth`` is not proved as one piece. The proofs
  take the same RTL through a synthesis of each unit with the same cells and
  options, and the glue between units is proved with the units as black boxes.
* The block was not laid out whole to the end, so there is no routed netlist
  of the top level. The routed netlists that were not proved are listed under
  Equivalence.
* The start from X is checked on an idle block. No request is driven before
  the check ends.
