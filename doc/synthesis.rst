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
