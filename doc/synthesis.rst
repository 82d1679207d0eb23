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

Place and route has not been run, so the estimate is the only figure.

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
