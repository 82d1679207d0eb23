Mordent-DMC interface specification
===================================

Mordent-DMC controls one DDR5-4800 channel with one two-rank x4 RDIMM. Four
AXI4 ports feed two independent sub-channels (A and B), each with its own
transaction queue, scheduler, timing engine, refresh manager, chipkill ECC and
DFI command stream. This document defines what you see at the ports and in the
registers. It is complete enough to verify the block without reading its RTL.
Where it leaves an order free, it says so.

Clock and reset
---------------

The block has one clock, ``clk``, the 600 MHz DFI clock at a 1:4 ratio to the
2,400 MHz DRAM clock. Phase ``p`` of controller cycle ``c`` is DRAM clock
``4c + p`` (in tCK). APB is synchronous to ``clk``, so there is no clock
crossing inside the block.

``rst_n`` is synchronous and active low. It passes through a two-flop
synchronizer. The block is in reset from the first rising edge that samples
``rst_n`` low up to and including the next edge after the one that samples it
high. While it is in reset:

* every AXI ready output, ``pready``, every valid output is low,
* every DFI command phase carries ``NOP`` (kind 0, all fields 0) and every
  ``dfi_wrdata_en`` and ``dfi_rddata_en`` is low,
* ``dfi_reset_n`` and ``dfi_init_start`` are low,
* every register returns to its reset value, and every request held in the
  block is dropped without a response.

The first AXI or APB transfer can complete at the second rising edge after the
one that samples ``rst_n`` high. AXI
requests accepted while ``CTRL.ENABLE`` is 0 are held until the block is
enabled and then served normally. Because the block has one clock domain,
there is no partial reset.

Ports
-----

AXI4 slaves
~~~~~~~~~~~

There are four AXI4 slave ports with the prefixes ``s0_axi_`` to ``s3_axi_``.
Each has the full AW, W, B, AR and R channels.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Notes
   * - ``awid``, ``bid``, ``arid``, ``rid``
     - ``AXI_ID_W`` (8)
     - Parameter of ``mdc_top``
   * - ``awaddr``, ``araddr``
     - 40
     - Byte address
   * - ``awlen``, ``arlen``
     - 8
     - 1 to 256 beats
   * - ``awsize``, ``arsize``
     - 3
     - 0 to 5 (1 to 32 bytes)
   * - ``awburst``, ``arburst``
     - 2
     - Only INCR is served
   * - ``awlock``, ``arlock``
     - 1
     - Exclusive accesses are normal accesses answered OKAY
   * - ``awcache``, ``awprot``, ``awqos``, ``arcache``, ``arprot``, ``arqos``
     - 4, 3, 4
     - Ignored
   * - ``wdata``, ``rdata``
     - 256
     -
   * - ``wstrb``
     - 32
     -
   * - ``bresp``, ``rresp``
     - 2
     - OKAY, SLVERR or DECERR

Other ports
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 600 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``urgent``
     - in
     - 4
     - Bit ``p`` marks the traffic of port ``p`` as urgent (display deadline)
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``
     - out
     - 1
     - High in every access phase (no wait states)
   * - ``pslverr``
     - out
     - 1
     - Refused access
   * - ``irq``
     - out
     - 1
     - OR of the enabled ``INT_STATUS`` bits
   * - ``dfi_cmd_kind``
     - out
     - [2][4][4]
     - Command kind per sub-channel and phase
   * - ``dfi_cmd_rank``
     - out
     - [2][4][1]
     - Chip select (rank)
   * - ``dfi_cmd_bg``
     - out
     - [2][4][3]
     - Bank group
   * - ``dfi_cmd_bank``
     - out
     - [2][4][2]
     - Bank
   * - ``dfi_cmd_row``
     - out
     - [2][4][18]
     - Row of ACT
   * - ``dfi_cmd_col``
     - out
     - [2][4][11]
     - Column of RD and WR (line column times 16)
   * - ``dfi_cmd_ap``
     - out
     - [2][4]
     - Auto-precharge on RD and WR
   * - ``dfi_cmd_mr_rcd``
     - out
     - [2][4]
     - MRW targets an RCD control word
   * - ``dfi_cmd_mr_addr``, ``dfi_cmd_mr_data``
     - out
     - [2][4][8]
     - MRW address and data
   * - ``dfi_wrdata_en``
     - out
     - [2][4]
     - Write data valid on the phase
   * - ``dfi_wrdata``
     - out
     - [2][4][80]
     - Two beats of 40 bits per phase
   * - ``dfi_rddata_en``
     - out
     - [2][4]
     - Read data expected on the phase
   * - ``dfi_rddata_valid``
     - in
     - [2][4]
     - Read data present on the phase
   * - ``dfi_rddata``
     - in
     - [2][4][80]
     - Two beats of 40 bits per phase
   * - ``dfi_reset_n``
     - out
     - 1
     - DRAM reset, active low (``CTRL.DRAM_RESET_N``)
   * - ``dfi_init_start``
     - out
     - 1
     - ``CTRL.INIT_START``
   * - ``dfi_init_complete``
     - in
     - 1
     - PHY initialization done
   * - ``dfi_alert_n``
     - in
     - [4]
     - RCD parity ALERT per phase, active low (see ALERT replay)

DFI vectors are packed as ``[sub-channel][phase][bits]``. Sub-channel 0 is A
and 1 is B. Within a phase, ``dfi_wrdata[79:40]`` and ``dfi_rddata[79:40]``
carry the later beat.

Bring-up
--------

After reset, software programs the timing, geometry, refresh, region and fold
registers, sets ``CTRL.DRAM_RESET_N`` and ``CTRL.INIT_START``, waits for
``STATUS.INIT_COMPLETE``, and then sets ``CTRL.ENABLE``. The block issues no DFI
command before ``STATUS.RUNNING`` (``ENABLE`` and init complete). The DRAM
mode-register initialization sequence is not yet part of the block (see the
known issues in the README), so the testbench device model starts ready.

AXI behaviour
-------------

Bursts and lines
~~~~~~~~~~~~~~~~

A 64-byte line is the unit of every DRAM access. An INCR burst of any length,
size and alignment is split into the lines that it touches. A legal INCR burst
never crosses 4 KB, so it touches at most 64 lines. Each line lives in exactly
one sub-channel and moves as one BL16 burst.

A write line whose strobes do not cover all 64 bytes is a partial write. It is
carried out as a read-modify-write, because x4 DDR5 devices have no data mask
and every codeword covers 8 bytes. Bytes that no strobe covers keep their old
value.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Response
     - Memory access
   * - INCR burst inside the capacity
     - OKAY
     - Yes
   * - FIXED or WRAP burst, AxSIZE above 5, or an INCR burst that crosses a
       4 KB boundary
     - SLVERR on every R beat or on B
     - None (W beats are consumed)
   * - Any byte of the burst at or above the capacity
     - DECERR on every R beat or on B
     - None
   * - Exclusive access (AxLOCK = 1)
     - OKAY (exclusives are not supported)
     - Normal access
   * - Read line found uncorrectable after one re-read
     - SLVERR on every R beat of that line only
     - Yes
   * - Any R beat or B presented after a failed ALERT replay
     - SLVERR, with R data 0
     - Not for commands after the failure

Error bursts return zero read data. They take their place in the response order
like any other burst.

The capacity in bytes is ``2^(6 + 1 + 3 + 7 + 2 + TWO_RANKS + ROW_BITS)`` with
the ``GEOMETRY`` register fields.

Response order
~~~~~~~~~~~~~~

* B is returned for a write burst once all of its lines have been admitted to
  the sub-channel queues. A port returns B in the order in which it accepted the
  AW bursts.
* A read burst returns whole (its beats are never interleaved with another
  burst). Bursts with the same ID return in the order they were accepted.
  Bursts with different IDs may return in any order.
* Two accesses to one 64-byte line are carried out in the order in which they
  were admitted to the queue. Within one port, lines to the same 64-byte line
  are admitted in the order the port accepted their bursts, reads and writes
  alike, when the read burst was accepted before the later write burst's AW or
  after its B. Between ports, and between a read and a write of one port that
  are outstanding at the same time, the order of admission is free.
* A read accepted after the B of a write to the same line returns that write's
  data.

Every accepted request completes within 20,000 controller cycles while the block
is enabled, DFI init is complete and no ALERT replay has failed.

Urgency and weights
~~~~~~~~~~~~~~~~~~~

Each sub-channel admits at most one line per cycle. A line that has waited
longer than ``SCHED.AGE_CAP`` cycles for admission goes first, then lines of
ports whose ``urgent`` input is high, then the remaining ports share admission
by deficit-weighted round robin with the ``PORT_WEIGHT`` values. Within the
queue, urgent lines form a higher priority class than ordinary lines, and every
entry older than ``SCHED.AGE_CAP`` cycles is served ahead of both.

Read and write batching
~~~~~~~~~~~~~~~~~~~~~~~

Each sub-channel issues reads and writes in batches to limit bus turnarounds.
It turns to writes when the writes that can issue reach ``BATCH.WR_HIGH``, when
no read is waiting, or when a write has passed the age cap or is waited on, and
it turns back to reads when the issuable writes fall to ``BATCH.WR_LOW`` or when
no write can issue. While requests of the other direction wait, a batch ends at
``BATCH_LIMIT.RD_MAX`` or ``WR_MAX`` column commands or after
``BATCH_LIMIT.CYCLES_MAX`` cycles, and a read batch with reads waiting runs at
least ``BATCH.BATCH_MIN`` column commands before the high watermark ends it. A
steady write stream therefore never keeps waiting reads off the bus for longer
than about one write batch.

Address mapping
---------------

The line address ``L`` is the AXI byte address divided by 64. The mapper turns
it into a line index ``idx`` and cuts ``idx`` into DRAM fields.

Regions
~~~~~~~

Up to eight regions each have a base, a size, a mode and, when tiled, a tile
width ``2^tw`` lines, a tile height ``2^th`` rows and a pitch ``P`` in lines.
``L`` belongs to the lowest-numbered enabled region with
``base <= L < base + size``. An address in no enabled region uses the linear
map.

Linear map: ``idx = L``.

Tiled map: the AXI address is the raster address of a frame whose rows are
``P`` lines apart. With ``o = L - base``:

* ``y = o div P`` and ``x = o mod P``,
* ``xi = x mod 2^tw``, ``tx = x div 2^tw``, ``yi = y mod 2^th``,
  ``ty = y div 2^th``,
* ``t = ty * (P / 2^tw) + tx``, the tile number in raster order of tiles.

The bits of ``yi``, ``xi`` and ``t`` are placed into ``idx - base`` as follows.
Bit ``j`` of ``yi`` goes to position ``j`` when ``j < 4`` and to position
``4 + tw + (j - 4)`` otherwise. Bit ``j`` of ``xi`` goes to position ``4 + j``.
Let ``P2`` be one more than the highest position used by ``yi`` and ``xi``
(``th`` when ``tw = 0`` and ``th <= 4``, ``4 + tw`` when ``tw > 0`` and
``th <= 4``, and ``tw + th`` when ``th > 4``). The bits of ``t``, lowest first,
fill the positions below ``P2`` that are still free, in increasing order, and
then positions ``P2``, ``P2 + 1`` and upward. ``idx = base + placed``.

Horizontally adjacent lines of a tile therefore differ only in column bits and
share an open row. Vertically adjacent lines differ in the sub-channel or
bank-group bits.

A region setting is checked when ``REGIONn_CFG`` is written. It is refused, and
the region stays disabled with ``REGIONn_STATUS.CFG_ERR`` and
``INT_STATUS.CFG_ERR`` set, when ``ENABLE`` is 1 and the size is 0, or when the
region is tiled and any of the following holds: ``P = 0``, ``tw > 7``,
``th > 7``, ``tw + th > 11``, ``P`` is not a multiple of ``2^tw``, the size is
not a multiple of ``P * 2^th``, the base or the size is not a multiple of
``2^P2`` lines, or the size is ``2^26`` lines or more. With these checks a tiled
region maps onto exactly its own lines. Without the ``2^P2`` check, a tile
8 lines wide and 8 rows high with a pitch of 24 lines and a size of 192 lines
would map its line at x = 20, y = 0 onto line 192, the first line after the
region.

Only a write to ``REGIONn_CFG`` checks a region, so you must write its base and
size first and its ``CFG`` last. The check and the pitch reciprocal take 41
cycles per region, and checks of several regions run one after another. While
a check runs, ``REGIONn_STATUS.READY`` is 0 and ``STATUS.DIV_BUSY`` is 1, and a
write that sets ``CTRL.ENABLE`` is refused. When the check ends, ``READY``
returns to 1 and ``CFG_ERR`` gives the result. A line in no region reports
region 0 as linear.

Field cut
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits of ``idx``
   * - Sub-channel
     - 0
   * - Bank group
     - 3 to 1
   * - Column (line column, 128 lines in an 8 KB row)
     - 10 to 4
   * - Bank
     - 12 to 11
   * - Rank (only with ``GEOMETRY.TWO_RANKS``)
     - 13
   * - Row (``GEOMETRY.ROW_BITS`` bits)
     - next bits

With one rank, the rank is 0 and the row starts at bit 13.

XOR fold
~~~~~~~~

After the cut, six mask registers fold row and rank bits into the sub-channel,
bank-group and bank bits. Output bit ``k`` (``FOLD_SUBCH``, ``FOLD_BG0``,
``FOLD_BG1``, ``FOLD_BG2``, ``FOLD_BANK0``, ``FOLD_BANK1``) is XORed with the
parity of ``MASK & (rank << 18 | row)``. Row and rank are left unchanged, so the
fold is a bijection.

Example: with two ranks, 16 row bits and no region or fold, AXI address
``0x8_3456_7890`` is line ``0x20D1_59E2``. Its sub-channel is 0, bank group 1,
column ``0x1E``, bank 3, rank 0 and row ``0x8345``.

DFI command interface
---------------------

Each sub-channel issues at most one column command (RD or WR) in phase 0 and at
most one other command in phase 2 of a cycle. Every other phase carries NOP.
Every DDR5 command fits in two phases, so the two never overlap.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Fields used
   * - NOP
     - 0
     - None
   * - ACT
     - 1
     - rank, bg, bank, row
   * - RD, WR
     - 2, 3
     - rank, bg, bank, col, ap
   * - PRE
     - 4
     - rank, bg, bank
   * - PRESB (same bank index in every bank group)
     - 5
     - rank, bank
   * - PREAB
     - 6
     - rank
   * - REFAB, RFMAB
     - 7, 9
     - rank
   * - REFSB, RFMSB
     - 8, 10
     - rank, bank
   * - MRW
     - 11
     - rank, mr_rcd, mr_addr, mr_data
   * - PDE, PDX, SRE, SRX
     - 12 to 15
     - rank

Fields that a kind does not use are 0. ``col`` is the line column times 16
(``col[3:0]`` is 0). RD or WR with ``ap`` closes the bank after the access.

Data timing
~~~~~~~~~~~

For a WR at tCK ``w``, ``dfi_wrdata_en`` is high on exactly the eight phases
``w + CWL`` to ``w + CWL + 7``, and the i-th of them carries beats ``2i`` and
``2i + 1`` of the burst. For an RD at tCK ``r``, ``dfi_rddata_en`` is high on
exactly the eight phases ``r + CL`` to ``r + CL + 7``. The PHY returns read
data with ``dfi_rddata_valid`` on phases of its choosing, in command order, two
beats per valid phase. The block captures read data only by
``dfi_rddata_valid``, so a PHY that adds a fixed delay needs no register change.

Timing rules
~~~~~~~~~~~~

Every DDR5 timing parameter is a register in tCK (``T_*``, reset values for
DDR5-4800). The block converts each into controller cycles with the phase
offset of the two commands of the rule (``cdiv(n) = ceil(n / 4)``, never below
0), so it meets every rule below, measured in tCK between the commands' phases.

.. list-table::
   :header-rows: 1

   * - From, to
     - Scope
     - Minimum distance in tCK
     - Cycles used by the block
   * - ACT, RD or WR
     - bank
     - ``T_RCD``
     - ``cdiv(RCD + 2)``
   * - ACT, PRE
     - bank
     - ``T_RAS``
     - ``cdiv(RAS)``
   * - ACT, ACT
     - bank
     - ``T_RC``
     - ``cdiv(RC)``
   * - PRE, ACT
     - bank
     - ``T_RP``
     - ``cdiv(RP)``
   * - ACT, ACT
     - rank, other bank group
     - ``T_RRD_S``
     - ``cdiv(RRD_S)``
   * - ACT, ACT
     - bank group
     - ``T_RRD_L``
     - ``cdiv(RRD_L)``
   * - Five ACT
     - rank
     - ``T_FAW`` from the first to the fifth
     - ``cdiv(FAW)``
   * - RD, RD
     - rank, other bank group
     - ``T_CCD_S``
     - ``max(2, cdiv(CCD_S))``
   * - RD, RD
     - bank group
     - ``T_CCD_L``
     - ``max(2, cdiv(CCD_L))``
   * - WR, WR
     - rank, other bank group
     - ``T_CCD_S``
     - ``max(2, cdiv(CCD_S))``
   * - WR, WR
     - bank group
     - ``T_CCD_L_WR``
     - ``max(2, cdiv(CCD_L_WR))``
   * - RD, WR
     - sub-channel
     - ``T_RDWR``
     - ``max(2, cdiv(RDWR))``
   * - WR, RD
     - rank, other bank group
     - ``CWL + 8 + T_WTR_S``
     - ``cdiv(CWL + 8 + WTR_S)``
   * - WR, RD
     - bank group
     - ``CWL + 8 + T_WTR_L``
     - ``cdiv(CWL + 8 + WTR_L)``
   * - RD, RD and WR, WR
     - other rank
     - ``8 + T_RTRS``
     - ``max(2, cdiv(8 + RTRS))``
   * - WR, RD
     - other rank
     - ``CWL + 8 + T_RTRS - CL``
     - ``max(2, cdiv(CWL + 8 + RTRS - CL))``
   * - RD, PRE
     - bank
     - ``T_RTP``
     - ``cdiv(RTP - 2)``
   * - WR, PRE
     - bank
     - ``CWL + 8 + T_WR``
     - ``cdiv(CWL + 8 + WR - 2)``
   * - RD with ap, ACT
     - bank
     - ``T_RTP + T_RP``
     - ``cdiv(RTP + RP - 2)``
   * - WR with ap, ACT
     - bank
     - ``CWL + 8 + T_WR + T_RP``
     - ``cdiv(CWL + 8 + WR + RP - 2)``
   * - REFAB, any
     - rank
     - ``T_RFC``
     - ``cdiv(RFC)``
   * - REFSB, ACT
     - bank index
     - ``T_RFCSB``
     - ``cdiv(RFCSB)``
   * - RFMAB, any
     - rank
     - ``T_RFM``
     - ``cdiv(RFM)``
   * - RFMSB, ACT
     - bank index
     - ``T_RFMSB``
     - ``cdiv(RFMSB)``
   * - MRW, any
     - rank
     - ``T_MRD``
     - ``cdiv(MRD)``
   * - PDX, any
     - rank
     - ``T_XP``
     - ``cdiv(XP)``
   * - SRX, any
     - rank
     - ``T_XS``
     - ``cdiv(XS)``
   * - PDE, PDX
     - rank
     - ``T_PD``
     - ``cdiv(PD)``
   * - SRE, SRX
     - rank
     - ``T_CKSRE``
     - ``cdiv(CKSRE)``

REFAB is issued only when every bank of the rank has been closed for at least
``T_RP``. RD or WR with ``ap`` is issued only when a PRE to its bank would be
legal at the same time, because the DRAM's internal precharge must also meet
``T_RAS`` and the write recovery of earlier writes. The data bus carries one burst every two cycles at most, so two column
commands of one sub-channel are at least 8 tCK apart. ``CL`` must lie between
16 and 123 and ``CWL`` between 16 and 83.

Bank state: ACT goes only to a closed bank, RD and WR only to an open bank at
its open row, and PRE only to an open bank. PREAB closes every bank of the rank.

Refresh
~~~~~~~

With ``REFRESH.ENABLE`` set, each rank owes one all-bank refresh every
``floor(T_REFI / 4)`` cycles of ``STATUS.RUNNING``. The block issues a refresh
early, up to ``REFRESH.PULLIN_MAX`` ahead, when no queued request targets the
rank, and postpones it under load up to ``REFRESH.POSTPONE_MAX``. At that debt
it stops activating the rank, closes its banks and refreshes. A device model may
therefore check that the refreshes of a rank issued by cycle ``T`` after enable
are at least ``floor(T / floor(T_REFI / 4)) - POSTPONE_MAX``. A rank that has no
queued request when a refresh becomes owed is refreshed at once, whatever the
other rank is doing, so its count falls at most one behind. Same-bank refresh
(``REFRESH.SAME_BANK``) is not yet built.

Chipkill ECC
------------

Burst layout
~~~~~~~~~~~~

A burst is 16 beats of 40 bits. Bits ``4d + 3`` to ``4d`` of a beat belong to
device ``d`` (0 to 9). A burst is eight Reed-Solomon (10,8) codewords over
GF(2^8). Symbol ``d`` of codeword ``k`` is device ``d``'s nibble in beat ``2k``
(low nibble) and beat ``2k + 1`` (high nibble). Devices 0 to 7 carry data:
symbol ``d`` of codeword ``k`` is line byte ``8k + d``, and line byte ``n`` is
AXI byte ``n`` of the line. Devices 8 and 9 carry the check symbols ``p0`` and
``p1``.

Code
~~~~

The field polynomial is ``x^8 + x^4 + x^3 + x^2 + 1`` (``0x11D``) with
primitive element ``alpha = 2``. The generator is
``(x - alpha)(x - alpha^2) = x^2 + 6x + 8``. The code is systematic. The
codeword ``[m0, ..., m7, p0, p1]`` is the coefficient list of ``c(x)`` from the
highest power (``m0`` is the coefficient of ``x^9``). This is the convention of
``galois.ReedSolomon(255, 253, field=galois.GF(2**8))`` shortened to ten
symbols. For example, the message ``[1, 2, 3, 4, 5, 6, 7, 8]`` has the check
symbols ``[106, 140]``.

Decoding
~~~~~~~~

Each codeword has the syndromes ``S1 = c(alpha)`` and ``S2 = c(alpha^2)``. A
codeword is clean when both are 0 and corrected when one symbol is wrong. It is
uncorrectable otherwise. A line is uncorrectable when any of its codewords is,
corrected when any codeword was corrected, and clean otherwise. A faulty device
is localized only when all eight codewords corrected the same device. An error
that hits two or more symbols of a codeword can be miscorrected, as with any
distance-3 code. A single faulty device never returns data without an error
status.

Poison
~~~~~~

A poisoned line has ``0x01`` XORed into both check symbols of every codeword.
On an otherwise clean read every codeword is uncorrectable, because
``S2 / S1 = alpha + 1 = alpha^25`` matches no single-symbol error.

Uncorrectable lines
~~~~~~~~~~~~~~~~~~~

In this release an uncorrectable read line returns SLVERR on its beats at the
first read. The re-read, write-back, device retirement, erasure decoding, scrub
and the error log are not yet built (see the known issues in the README).

Row-hammer management
---------------------

Each bank has a rolling activation counter. Every ACT to the bank raises it by
one. Only a refresh-management command to the bank (RFMAB of its rank or RFMSB
of its bank index) lowers it, by ``RAA_DECREMENT`` and not below zero. An
ordinary refresh leaves it unchanged, because otherwise a row activated just
below the first threshold in every refresh interval would collect activates
without any refresh-management event.

When a counter of a rank reaches ``RAA.MANAGE``, the block issues RFMAB to the
rank as soon as no queued request targets it. When a counter reaches
``RAA.BLOCK``, the block issues no ACT to that bank, closes the rank and issues
RFMAB. No row therefore receives more than ``RAA.BLOCK`` activates between two
refresh-management commands to its bank. A threshold of 0 turns its function
off, which is the reset value.

Each bank group also has an activation limiter. It counts the ACTs of the bank
group in sub-windows of ``HAMMER_WINDOW.SUB_CYCLES`` cycles and admits an ACT
only while the count of the current and the last eight sub-windows is below
``HAMMER_LIMIT.ACTS``. A value of 0 in either register turns the limiter off.
The limiter works independently of the four-activate window.

A forced refresh outranks a blocked refresh-management request, which outranks
a write batch. Same-bank refresh and RFMSB are not yet issued.

ALERT replay
------------

The RCD checks the parity of every command. A command with bad parity is
discarded, and so is every later command on both sub-channels until the block
writes the RCD's clear control word. This includes the other sub-channel's
command in the same phase. The RCD drives ``dfi_alert_n`` low on the phase
exactly ``L`` tCK after the first phase of the bad command, where ``L`` is
``REPLAY_CFG.ALERT_LATENCY``. The block then writes the clear word and sends
every discarded command again, in order, with its original spacing and phase.
No command that reaches the DRAM is lost, duplicated or reordered, and every
timing rule holds between the commands that reach the DRAM.

ALERT and the bad phase
~~~~~~~~~~~~~~~~~~~~~~~

The block acts on each falling edge of ``dfi_alert_n``, which is a phase on
which it is low after a phase on which it was high. For phase 0 the phase before
is phase 3 of the previous cycle, and in the first cycle after reset the phase
before counts as high. Further low phases are ignored until the signal has been
high again. In the rest of this section, ``A`` is the cycle of the falling edge
and ``pA`` its phase. The bad phase is tCK ``4A + pA - L``, and ``cB`` is its
cycle.

``L`` can be programmed from 1 to 64 tCK. A value of 0 acts as 1, and a value
above 64 acts as 64. The block stops one cycle after the
ALERT. From cycle ``A + 1`` every DFI command phase of both sub-channels carries
NOP until the clear word, so the commands that the schedulers issue in cycle
``A + 1`` are not shown. The schedulers are frozen from cycle ``A + 2``.

Discarded commands
~~~~~~~~~~~~~~~~~~

The discarded commands, on both sub-channels, are:

* every command shown on the DFI at or after the bad phase, up to cycle ``A``,
* every command that the schedulers issued in cycle ``A + 1``.

A command shown before the bad phase reached the DRAM and is never sent again.
For example, a read in phase 0 of cycle ``cB`` stays delivered when the bad
command is an activate in phase 2 of the same cycle. When the bad phase falls on
phase 1 or 3, the commands of the following phases are discarded.

Clear word and replay
~~~~~~~~~~~~~~~~~~~~~

In phase 2 of cycle ``A + 2``, both sub-channels carry the clear word, an MRW
with ``rank`` 0, ``mr_rcd`` 1, ``mr_addr`` equal to ``REPLAY_CLEAR.ADDR`` and
``mr_data`` equal to ``REPLAY_CLEAR.DATA``. The RCD consumes it, so it never
reaches the DRAM and no DRAM timing rule applies to it. It is never replayed.
The RCD accepts commands again from the phase after it.

The replay starts in cycle ``F = A + 2 + G`` with
``G = max(1, ceil(|CL - CWL| / 4))``, where ``CL`` and ``CWL`` are ``T_CL`` and
``T_CWL`` in tCK. The shift is ``S = F - cB``. A discarded command of cycle
``c`` and phase ``p`` appears again in cycle ``c + S`` and phase ``p``, with all
its fields unchanged. The first replayed command is therefore at most
``2 + ceil(107 / 4) = 29`` cycles after the ALERT, within the 64-cycle target,
and only NOP is shown between the clear word and it. The schedulers resume after
the replay. The command that they would have issued in cycle ``A + 2`` appears
in cycle ``A + 2 + S``, and no new command follows it in the next cycle, because
the choices made while frozen are dropped. The timing counters of both
sub-channels are frozen for exactly ``S`` cycles, so a rule that held for an
original command also holds for its copy.
Refresh interval counters keep running during the replay.

Data of discarded and replayed commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A discarded command that was shown keeps its data enables. ``dfi_wrdata_en``
with the write data and ``dfi_rddata_en`` appear on the phases given in Data
timing, as for any command. Commands that were issued in cycle ``A + 1`` and not
shown have no data enables. The PHY returns read data only for reads that
reached the DRAM, and the block expects no data for a discarded read.

A replayed write sends its data again, read from the write data buffer. A
replayed read returns the line, so every read completes exactly once. The data
enables of a replayed command never overlap those of a discarded command,
because ``G`` covers the difference between the read and write latencies.

Acknowledgement
~~~~~~~~~~~~~~~

A command is acknowledged no earlier than ``K`` cycles after the cycle in which
it last appeared on the DFI, with
``K = max(floor((L + 3) / 4) + 2, floor(CWL / 4))``, unless an ALERT discards it
first. No ALERT can implicate a command that old, and its write data has been
read out by then. A write is freed at its acknowledgement, and its queue entry
and write data buffer index can be reused from the next cycle. Commands that
were delivered before the bad phase of a replay can be acknowledged later than
``K`` cycles, which only delays the reuse of their entries.

Consecutive ALERTs
~~~~~~~~~~~~~~~~~~

``REPLAY_STATUS.CONSECUTIVE`` counts the ALERTs since the last completed replay.
A replay is complete when its last replayed command is acknowledged, which is
``K`` cycles after cycle ``A + 1 + S``. The count is cleared at the end of that
cycle. An ALERT whose falling edge is in cycle ``A + S + K`` or earlier
therefore counts as consecutive, including an ALERT on a replayed command.

An ALERT during a replay starts a new one. Its bad phase is found as above, and
its window holds every replayed command at or after the bad phase together
with every command of the old window that has not yet appeared again. The new
clear word follows in cycle ``A + 2`` of the new ALERT, and the new shift
applies to both the old window's remaining commands and everything after them.

Failed replay
~~~~~~~~~~~~~

An ALERT whose falling edge arrives while ``REPLAY_STATUS.CONSECUTIVE + 1`` is
at least ``REPLAY_CFG.ALERT_LIMIT`` fails the replay. The block writes no clear
word and replays nothing. Until the next reset:

* every DFI command phase carries NOP from cycle ``A + 1``,
* the data enables of commands shown up to cycle ``A`` still appear as
  scheduled, and no other data enable is raised,
* read data on the DFI is ignored from cycle ``A + 2``,
* ``REPLAY_STATUS.FAILED`` reads 1 and ``INT_STATUS.REPLAY_FAIL`` is set in
  cycle ``A + 2``.

The queues keep draining at full rate, so every request held anywhere in the
block (in the AR and AW queues, the staging buffers or the transaction queues)
completes, and so does every request accepted later. Once ``FAILED`` is 1,
every R beat and every B that a port presents carries SLVERR, and R data is 0.
A beat already presented when ``FAILED`` is set completes unchanged. Responses
keep the per-ID order of Response order. Every unacknowledged command is
completed this way, even one that may have reached the DRAM.

A read completed by a failed replay carries the decoder status aborted. It is a
final error: the line is not read again, and it is neither counted as an
uncorrectable error nor logged.

Replay registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Fields
   * - ``REPLAY_CFG`` (static)
     - ``0x0600``
     - ``ALERT_LATENCY`` (6:0): ``L`` in tCK, 1 to 64. ``ALERT_LIMIT`` (11:8):
       consecutive ALERTs that fail the replay, where 0 acts as 1
   * - ``REPLAY_CLEAR`` (static)
     - ``0x0604``
     - ``ADDR`` (7:0) and ``DATA`` (15:8): control word address and data of the
       clear word
   * - ``REPLAY_STATUS``
     - ``0x0608``
     - ``FAILED`` (0), ``ACTIVE`` (1): from an ALERT until its replay is
       complete. ``CONSECUTIVE`` (11:8)
   * - ``REPLAY_ALERTS``
     - ``0x060c``
     - ``COUNT`` (31:0): ALERT falling edges acted on, saturating
   * - ``REPLAY_COMMANDS``
     - ``0x0610``
     - ``COUNT`` (31:0): replayed commands of both sub-channels, saturating

The counters and the status are read-only and are cleared only by reset. The
reset values are in the register reference. Any other address of the window
``0x0600`` to ``0x07ff`` is unmapped.

Registers
---------

The register reference (chapter Registers of this user guide) lists every
register, field, reset value and access. It is generated from the register
description.

* Registers marked static (timing, geometry, refresh, region and fold) can be
  written only while ``CTRL.ENABLE`` is 0. A write to them while it is 1 is
  refused with ``PSLVERR`` and has no effect.
* An access to an unmapped address is refused with ``PSLVERR``. A read returns
  0.
* A write that sets ``CTRL.ENABLE`` while ``STATUS.DIV_BUSY`` is 1 is refused.
* An address that is not a multiple of 4 is unmapped.
* Writes honour ``pstrb``. ``INT_STATUS`` bits are cleared by writing 1.
* A converted timing value that does not fit its 10-bit cycle field is clamped
  to 1023 cycles.

Meeting points
--------------

The table lists where two requests or events can meet on one address or
resource, and what happens.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Two ports write one line in the same cycle
     - The sub-channel admits one per cycle; the order between ports is free.
       Every later access sees the write admitted last.
   * - A read and a write to one line are both queued
     - They complete in admission order. A read admitted after a write returns
       the write's data.
   * - A partial write meets a read or write to its line
     - The read-modify-write is ordered like a write.
   * - Both sub-channels return lines for one port in the same cycle
     - Both are kept (each sub-channel has its own reorder-buffer bank).
   * - A queue entry is freed in the cycle a new entry to its line is admitted
     - The new entry does not wait on the freed one, and the freed index is
       not reused in that cycle.
   * - Two lines to one address are admitted in consecutive cycles
     - The younger waits on the older, although the older is still in its
       second admission stage (the queue model showed a stale read otherwise).
   * - A refresh becomes due during a write batch
     - A forced refresh ends the batch; an owed one waits for an idle rank.
   * - Reset during traffic
     - Everything held is dropped without a response.
