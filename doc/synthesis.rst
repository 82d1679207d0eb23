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

The whole block is not placed and routed, so for it the estimate is the only
figure. Its units are laid out one by one, as described under Layout.

Area
----

``make synth-units`` gives the cells and area below, for the tree with the
error manager and without command replay. The cells column excludes
the RAM macros, which are counted apart. Logic that the tool moved across a
unit's border is counted in the unit where it ended up, so the split between
neighbours, such as the ports' write-data select and the admission arbiter,
can shift from run to run. The top level holds the glue between units. The clock figure of this run does not count, because
kept modules are timed apart.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Area (um\ :sup:`2`)
     - RAM macros
     - Macro area (um\ :sup:`2`)
   * - AXI4 port front end
     - 4
     - 172,467
     - 24,563
     - 16
     - 24,279
   * - Transaction queue
     - 2
     - 213,704
     - 27,050
     - 0
     - 0
   * - Write data buffer
     - 2
     - 72,575
     - 10,657
     - 4
     - 6,070
   * - Scheduler
     - 2
     - 96,012
     - 11,852
     - 0
     - 0
   * - DFI data path and ECC
     - 2
     - 54,566
     - 7,929
     - 0
     - 0
   * - Timing engine
     - 2
     - 48,514
     - 6,801
     - 0
     - 0
   * - Refresh and row-hammer manager
     - 2
     - 37,012
     - 5,069
     - 0
     - 0
   * - Performance counters
     - 1
     - 31,864
     - 4,674
     - 0
     - 0
   * - Address mapper
     - 4
     - 33,302
     - 4,585
     - 0
     - 0
   * - Error manager
     - 1
     - 25,523
     - 3,777
     - 0
     - 0
   * - Admission arbiter
     - 2
     - 23,900
     - 3,485
     - 0
     - 0
   * - Registers
     - 1
     - 16,360
     - 2,350
     - 0
     - 0
   * - Initialization sequencer
     - 1
     - 8,026
     - 1,199
     - 0
     - 0
   * - Top level
     - 1
     - 8,535
     - 723
     - 0
     - 0
   * - Sub-channel wrapper
     - 2
     - 2,619
     - 172
     - 0
     - 0
   * - Power-down and self-refresh
     - 2
     - 1,334
     - 171
     - 0
     - 0
   * - Patrol scrubber
     - 2
     - 772
     - 101
     - 0
     - 0
   * - Performance counter probes
     - 2
     - 665
     - 98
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
     - 847,752
     - 115,257
     - 20
     - 30,348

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

Three findings in the queue and the write data buffer are left to those units:

* Every queue entry stores its bank one-hot (64 by 64 flops per sub-channel),
  which a decoder of the 6-bit bank number could give.
* The per-bank row-hit summaries are 128 counting trees over all 64 entries,
  rebuilt every cycle. Per-bank counts kept up to date on admission, activate,
  precharge and free would be smaller, and would also shorten the worst path
  above.
* The 64 byte masks of the write data buffer (64 by 64 flops and a 64-way read
  select) fit the PDK's 64x64 one-read one-write register-file macro, which
  the RAM wrapper does not map yet.

Layout
------

The block is placed and routed unit by unit, because the whole design, at
about 880,000 cells, is far past the 40,000 cells up to which a block is laid
out whole.
``make pnr`` synthesizes each unit with its own module as the top, places and
routes it in the stock OpenROAD flow for ASAP7, and times it after extraction at
the slow corner (WC, 0.63 V, 100 C) and the fast corner (BC, 0.77 V, 25 C). The
tools are listed in ``tools/README.rst``.

Every unit uses the same layout settings, ``pnr/config.mk``, and the same
constraints, ``pnr/mdc_unit.sdc``. The constraints are those of
``syn/mdc_top.sdc``: the 1,666 ps clock with 40 ps of uncertainty, and on every
data port a maximum delay of 550 ps and a minimum delay of 30 ps, so a unit's
ports are budgeted as if they were the block's own. A unit passes when every
net is routed, the router reports no violation, and no setup or hold slack is
negative at either corner.

Running the layout
~~~~~~~~~~~~~~~~~~

``make pnr`` runs the units listed in ``pnr/units.txt`` two at a time, smallest
first, on three cores each, and then prints a table of the figures with a
verdict per unit. It fails when a unit misses or does not finish. You can run
one unit with ``make pnr-UNIT`` (for example ``make pnr-admit``). Each unit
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
     - Top module and RTL file list that the unit was built from
   * - ``summary.txt``
     - Figures of the table below
   * - ``flow.log``, ``flow/``
     - Logs, reports and the GDS of the flow

A rerun deletes the unit's earlier results.

Units and reduced sizes
~~~~~~~~~~~~~~~~~~~~~~~

The units are the modules that ``mdc_top`` and ``mdc_subch`` instantiate, each
laid out once for all of its instances. The limit of 40,000 cells applies to
the cells after synthesis. Three units are over it at full size and are laid
out at a reduced size. ``pnr/prepare.sh`` changes the localparams that
``pnr/units.txt`` names in copies of their files, and the unit is built from
the copies.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full size
     - Cells at full size
     - Reduced size
     - Cells reduced
   * - Transaction queue (``mdc_txq``)
     - 64 entries
     - 106,521
     - 16 entries (``QDEPTH`` 16, ``QIDX_W`` 4)
     - 27,896
   * - Scheduler (``mdc_sched``)
     - 64-entry queue
     - 47,966
     - 32-entry queue (``QDEPTH`` 32, ``QIDX_W`` 5)
     - 19,868
   * - AXI4 port front end (``mdc_axi_port``)
     - 8 write staging lines
     - 48,336
     - 4 lines (``WBUF_DEPTH`` 4)
     - 38,069

The reduced queue and scheduler have shallower pick and summary trees than the
full-size ones, so their layout slack is larger than the full size would have.
For the full size, the synthesis estimate of ``make synth`` is the only
figure. The submodules of the scheduler are not laid out apart at full size.
Its row and column pickers are parts of one pipeline stage whose paths cross
their ports, so the unit constraints would take 1,100 ps of port delay out of
paths that are one register stage long in the scheduler, and synthesis of each
picker alone misses the clock by about 350 ps.

Three parts are not laid out on their own. The glue of ``mdc_top`` (about
8,500 cells) and of ``mdc_subch`` (about 1,300 cells per instance) has no
module of its own, and the reset synchronizer is two registers.

Results
~~~~~~~

The cells after synthesis are those of the unit synthesized alone against
``pnr/mdc_unit.sdc``. The cells after layout count every placed cell but fillers
and taps, with port, clock-tree and repair buffers, and the area and
utilization are taken over the same cells, RAM macros included, and the core.
The slacks are the worst setup and hold slack in picoseconds. The run time
covers synthesis, layout and the GDS merge.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Cells after layout
     - Area (um\ :sup:`2`)
     - Utilization
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Router violations
     - Unrouted nets
     - Run time (min:s)
   * - Performance counter probes (``mdc_perf_probe``)
     - 427
     - 572
     - 69
     - 44 %
     - 618 / 46
     - 863 / 10
     - 0
     - 0
     - 2:19
   * - Power-down and self-refresh (``mdc_power``)
     - 719
     - 1,187
     - 124
     - 50 %
     - 267 / 54
     - 400 / 10
     - 0
     - 0
     - 2:22
   * - Patrol scrubber (``mdc_scrub``)
     - 1,147
     - 1,294
     - 102
     - 34 %
     - 111 / 53
     - 339 / 10
     - 0
     - 0
     - 2:18
   * - Admission arbiter (``mdc_admit``)
     - 4,009
     - 11,693
     - 1,186
     - 74 %
     - 55 / 72
     - 297 / 16
     - 0
     - 0
     - 2:41
   * - Address mapper (``mdc_addr_map``)
     - 8,615
     - 16,149
     - 1,877
     - 52 %
     - 60 / 65
     - 389 / 9
     - 0
     - 0
     - 3:34
   * - Initialization sequencer (``mdc_init_seq``)
     - 9,421
     - 12,497
     - 1,640
     - 42 %
     - 63 / 70
     - 287 / 9
     - 0
     - 0
     - 3:03
   * - Registers (``mdc_regs``)
     - 13,256
     - 18,502
     - 2,268
     - 43 %
     - 139 / 66
     - 342 / 10
     - 0
     - 0
     - 3:18
   * - Command replay (``mdc_replay``)
     - 18,249
     - 26,758
     - 3,364
     - 44 %
     - 50 / 66
     - 312 / 10
     - 0
     - 0
     - 3:34
   * - Refresh and row-hammer manager (``mdc_refresh``)
     - 17,425
     - 21,449
     - 2,880
     - 40 %
     - 42 / 62
     - 580 / 9
     - 0
     - 0
     - 3:25
   * - Error manager (``mdc_err_mgr``)
     - 26,309
     - 38,511
     - 4,914
     - 45 %
     - 70 / 66
     - 296 / 10
     - 0
     - 0
     - 4:19
   * - DFI data path and ECC (``mdc_dfi_subch``)
     - 28,194
     - 46,005
     - 5,590
     - 48 %
     - 90 / 63
     - 320 / 8
     - 0
     - 0
     - 5:34
   * - Timing engine (``mdc_timing``)
     - 30,825
     - 38,261
     - 4,577
     - 41 %
     - 98 / 68
     - 604 / 10
     - 0
     - 0
     - 6:37
   * - Performance counters (``mdc_perf``)
     - 34,693
     - 48,146
     - 6,184
     - 44 %
     - 26 / 66
     - 297 / 9
     - 0
     - 0
     - 7:28
   * - Write data buffer (``mdc_wdb``)
     - 36,045
     - 80,264 and 2 RAM macros
     - 12,252
     - 51 %
     - 90 / 55
     - 317 / 10
     - 0
     - 0
     - 11:07
   * - Scheduler (``mdc_sched``), 32-entry queue
     - 19,868
     - 34,049
     - 3,750
     - 52 %
     - -1 / 56
     - 402 / 4
     - 0
     - 0
     - 12:34
   * - Transaction queue (``mdc_txq``), 16 entries
     - 27,896
     - 39,796
     - 4,603
     - 45 %
     - 34 / 20
     - 299 / 10
     - 0
     - 0
     - 6:57
   * - AXI4 port front end (``mdc_axi_port``), 4 write lines
     - 38,069
     - 80,495 and 4 RAM macros
     - 15,297
     - 46 %
     - 0.4 / 20
     - 289 / -14
     - 0
     - 0
     - 10:43

Fifteen of the seventeen units meet. Two miss, and both met on the tree
before their latest RTL changes, where the scheduler had 16 ps of setup slack
and the port 22 ps of setup and 8 ps of hold slack:

* The scheduler misses setup at the slow corner by 1.4 ps, on the path from
  its queue input ``merge_free``, which the constraints give 550 ps of input
  delay, into its column bank register (``col_banks_q``).
* The AXI4 port misses hold at the fast corner by 14 ps, from the read-return
  input ``rdret1.data`` into the skid register of its reorder buffer
  (``u_rob.skid_data_q``). Hold repair gave up buffers on some paths because
  they cost setup, and the port's setup slack at the slow corner is only
  0.4 ps (from ``rst_n`` into the reorder buffer's ``hold_q``).

The misses are left open, because their fix belongs in the RTL of the two
units. Hold buffers take four units past 40,000 cells after layout, and these
still route cleanly. The whole run took 51 minutes on the shared machine, two
units at a time on three cores each, and no step used more than 1.5 GB.

Most of the cells that layout adds are hold buffers on the inputs that reach
registers. An input may change 30 ps after the clock edge, but it must not
reach the register until the clock, delayed by the clock tree, and the 40 ps of
uncertainty have passed, so at the fast corner every such input needs a buffer
chain. The flow's hold repair stops at a
share of the design's cells, so ``pnr/hold.tcl`` repeats it without that limit
after the clock tree is built. Hold is repaired 10 ps past zero
(``HOLD_SLACK_MARGIN``), because the routed wires take back a few picoseconds.
Inside the block most of these inputs come from registers on the same clock
tree, so these buffers overstate what the whole block needs.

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
     - Each routed unit of ``make pnr`` is proved equal to its RTL at the sizes
       of its layout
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
from ``make equiv`` on this tree. The mapper's row took 27 to 51 minutes on
the shared machine, and every other row took under 8 minutes. The mapper's row
was run on an earlier state of the RTL, for which its reference, written from
the mapper's RTL, is the same byte for byte.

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

``make equiv-routed`` takes ``6_final.v`` of every unit that ``make pnr`` lists
in ``pnr/units.txt``, from ``build/pnr/UNIT``, with the RTL file list that the
layout was synthesized from. The reduced units are therefore proved at the
sizes of their layout. The routed netlist replaces the unit's own synthesis in
the proof, and the stages of that synthesis only guide the search.

The table gives the proofs of the layouts of this tree. The mapper's layout
was not proved in the time. The last
column is for the layouts of an earlier state of the RTL, before the latest
changes to admission, the scheduler, power, scrub, the registers, the
initialization sequencer, the error manager, replay, the counters and the
port. Each of those was proved against the RTL that it was made from.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Sizes
     - Cells
     - Unknowns in the RTL
     - Result
     - Proof (s)
     - Earlier layout
   * - txq
     - ``mdc_txq``
     - QDEPTH 16, QIDX_W 4
     - 39,796
     - don't care
     - proved
     - 68
     - proved (49 s)
   * - sched
     - ``mdc_sched``
     - QDEPTH 32, QIDX_W 5
     - 34,049
     - none
     - proved
     - 76
     - proved (36 s)
   * - axi_port
     - ``mdc_axi_port``
     - WBUF_DEPTH 4
     - 80,499
     - don't care
     - proved
     - 8
     - proved (19 s)
   * - dfi_subch
     - ``mdc_dfi_subch``
     - full
     - 46,005
     - none
     - proved
     - 99
     - proved (60 s)
   * - timing
     - ``mdc_timing``
     - full
     - 38,261
     - none
     - proved
     - 53
     - proved (43 s)
   * - refresh
     - ``mdc_refresh``
     - full
     - 21,449
     - don't care
     - proved
     - 45
     - proved (18 s)
   * - wdb
     - ``mdc_wdb``
     - full
     - 80,266
     - none
     - proved
     - 52
     - proved (19 s)
   * - admit
     - ``mdc_admit``
     - full
     - 11,693
     - none
     - proved
     - 7
     - proved (6 s)
   * - power
     - ``mdc_power``
     - full
     - 1,187
     - don't care
     - proved
     - 5
     - proved (3 s)
   * - perf_probe
     - ``mdc_perf_probe``
     - full
     - 572
     - none
     - proved
     - 6
     - proved (3 s)
   * - scrub
     - ``mdc_scrub``
     - full
     - 1,294
     - none
     - proved
     - 5
     - proved (3 s)
   * - regs
     - ``mdc_regs``
     - full
     - 18,502
     - don't care
     - proved
     - 30
     - proved (13 s)
   * - err_mgr
     - ``mdc_err_mgr``
     - full
     - 38,511
     - none
     - proved
     - 53
     - proved (32 s)
   * - init_seq
     - ``mdc_init_seq``
     - full
     - 12,497
     - don't care
     - proved
     - 22
     - proved (11 s)
   * - perf
     - ``mdc_perf``
     - full
     - 48,146
     - none
     - proved
     - 65
     - proved (39 s)
   * - replay
     - ``mdc_replay``
     - full
     - 26,758
     - don't care
     - proved
     - 35
     - proved (19 s)
   * - addr_map
     - ``mdc_addr_map``
     - full
     - -
     - -
     - not run
     - -
     - proved (3296 s)

Gate-level test
~~~~~~~~~~~~~~~

The full netlist is too large for cocotb on this machine. Through the
simulator's VPI it passed 8 GB within two minutes, with its log still at time
0, and ``make gates-cocotb`` was stopped there, so it has not run. The queue
depth of the reduced layouts cannot shrink the whole top, because the write
data buffer holds one line per queue entry and the RAM wrapper has no macro
for a depth under 64. A top with only the port staging reduced was not tried.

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
* The routed netlists are those of the units alone. The block is not laid out
  whole, so there is no routed netlist of the sub-channel wrapper or of the top
  level. The routed netlist of the mapper in this tree is not proved (see
  above).
* The start from X is checked on an idle block. No request is driven before
  the check ends.
