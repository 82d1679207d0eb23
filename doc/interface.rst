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
     - RCD parity ALERT per phase, active low (ignored in this release)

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
symbol error of value ``e`` at the symbol with power ``i`` (the coefficient of
``x^i``, so device ``d`` has ``i = 9 - d``) gives ``S1 = e * alpha^i`` and
``S2 = S1 * alpha^i``. The single-error rule therefore locates device ``d``
when ``S1`` is not 0 and ``S2 = S1 * alpha^(9-d)``.

In normal decoding a codeword is clean when both syndromes are 0, and corrected
when the single-error rule locates a device. It is uncorrectable otherwise. A
line is uncorrectable when any of its codewords is, corrected when any codeword
was corrected, and clean otherwise. A faulty device is localized when the
single-error rule locates the same device in all eight codewords. An error that
hits two or more symbols of a codeword can be miscorrected, as with any
distance-3 code. A single faulty device never returns data without an error
status.

Erasure decoding is used for every line of a rank and sub-channel that has a
retired device ``r`` (see Device retirement). A codeword is then clean when both
syndromes are 0, corrected only when the single-error rule locates device ``r``
(the erased symbol is restored from ``S1``), and uncorrectable otherwise. Any
error in a device other than ``r``, alone or beside an error in ``r``, is
therefore detected as uncorrectable, and is never corrected. Localization uses
the single-error rule alone, so a line with a retired device can still localize
a second device while the line itself is uncorrectable.

Poison
~~~~~~

A poisoned line has ``0x01`` XORed into both check symbols of every codeword.
On an otherwise clean read every codeword is uncorrectable, because
``S2 / S1 = alpha + 1 = alpha^25`` matches no single-symbol error. This holds in
erasure decoding too, and with one faulty device beside the poison when that
device is retired. A poisoned line is written only by a read-modify-write whose
old data stayed uncorrectable (see Actions).

Error handling
--------------

Every line read from the DRAM passes the decoder, and its verdict decides what
happens to the queue entry that read it. An entry changes kind in place instead
of being freed and admitted again, so it keeps its place behind and ahead of
every other access to the same line. The error manager counts the verdicts,
logs the lines that did not decode clean, counts localized faults per device
and retires devices.

A line is read by one of three kinds of entry: a read (of an AXI read burst), an
RMW read (the old data of a partial write) and a scrub read (see Patrol scrub).
Each entry reads its line once, and a second time only after an uncorrectable
first read. The second read is the re-read. In this section a corrected verdict
means a corrected line in normal decoding. A line decoded with erasure whose
only corrections are at the retired device counts as clean for every rule
below: it is not written back, counted or logged, because erasure decoding
corrects it on every read.

Actions
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Entry
     - Verdict
     - Action
   * - Read
     - Clean
     - The line is returned with OKAY and the entry is freed.
   * - Read
     - Corrected
     - The corrected line is returned with OKAY. The entry becomes a write of
       the corrected line (write-back).
   * - Scrub read
     - Clean
     - The entry is freed.
   * - Scrub read
     - Corrected
     - The entry becomes a write-back.
   * - RMW read
     - Clean or corrected
     - The new bytes are merged into the corrected old line and the entry
       becomes a write of the whole line.
   * - Any, first read
     - Uncorrectable
     - Nothing is returned. The entry is armed again for the re-read.
   * - Read, re-read
     - Uncorrectable
     - The line's beats return SLVERR with zero data and the entry is freed.
   * - Scrub read, re-read
     - Uncorrectable
     - The entry is freed. The line is left as it is.
   * - RMW read, re-read
     - Uncorrectable
     - The merged line is written with the poison pattern.
   * - Read, after a failed ALERT replay
     - Any
     - The line's beats return SLVERR and the entry is freed. It is never
       re-read, counted or logged.

A re-read that is clean or corrected is handled like a first read with that
verdict. Only the line whose verdict is uncorrectable returns SLVERR. The other
lines of the burst return their data with OKAY, so a burst can mix OKAY and
SLVERR beats. The merged bytes of a poisoned write are not defined, and every
later read of the line returns SLVERR until the line is written again with a
full write.

Re-read
~~~~~~~

The re-read keeps the entry's place in the per-line order, so no later access to
the line runs between the two reads. It is issued in the highest scheduling
class, the class of entries past ``SCHED.AGE_CAP``, so it can end a write batch
after ``BATCH.BATCH_MIN`` commands like any starved read. Returned lines keep
their per-ID order: the beats of a re-read line, the rest of its burst and the
later bursts of its ID wait for the re-read, while bursts of other IDs and other
ports may pass. A re-read never takes a request past the completion bound.

Write-back
~~~~~~~~~~

The write-back writes the corrected line, with new check symbols, to the same
DRAM location. It is ordered like a write admitted at the place of the read, so
every access to the line admitted after the read sees the corrected line, and a
write admitted after the read is never overwritten by it. After the write-back a
read of the line decodes clean, unless the fault is permanent.

Device counts and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each sub-channel, rank and device has an 8-bit fault count. It rises by one for
every decoded line of that rank (any kind, first read or re-read) that localizes
the device, except when the device is the retired device of its rank and
sub-channel. The count stops at 255.

Each rank and sub-channel has one mark slot (``DEVSTATEn``). When a count rises
to exactly ``ERR_CTRL.MARK_COUNT`` (0 never marks):

* If the slot is empty, the device is marked (``MARKED``, ``DEVICE``) and
  ``INT_STATUS.DEV_MARKED`` is set. With ``ERR_CTRL.AUTO_RETIRE`` the device is
  also retired at once (``RETIRED``) and ``INT_STATUS.DEV_RETIRED`` is set.
* If the slot holds another device, marked or retired, the device becomes the
  candidate (``CANDIDATE``, ``CANDIDATE_DEVICE``, the latest one wins),
  ``INT_STATUS.DEV_CANDIDATE`` is set, and nothing is retired.
* If the slot already holds the device, nothing happens.

Software retires a device by writing ``RETIRE`` with the sub-channel, rank and
device. The device is marked and retired in the slot, replacing a marked device
that is not retired, and ``INT_STATUS.DEV_RETIRED`` is set. The write is refused
with ``PSLVERR``, and has no effect, when a device is already retired in that
slot or ``DEVICE`` is above 9. When a software retirement and a count that
reaches ``MARK_COUNT`` meet on one slot in the same cycle, the software
retirement is applied first. A retirement holds until reset. At most one device
per rank and sub-channel is ever retired.

A retired device switches the decoding of its rank and sub-channel to erasure
decoding. Each line takes its decoding mode from the retirement state in the
cycle after its last read-data phase (the last phase with ``dfi_rddata_valid``
of its burst) arrives, so the rule for lines already in flight is exact:

* A software retirement applies to every line of its rank and sub-channel whose
  last read-data phase arrives in the cycle of the APB access phase that writes
  ``RETIRE``, or later. Earlier lines are decoded normally.
* An automatic retirement applies to every line whose last read-data phase
  arrives at least 5 cycles after the last read-data phase of the line that
  raised the count to ``MARK_COUNT``. Earlier lines are decoded normally.

A line decoded normally after its device was retired is handled by the normal
rules, so a line corrected at that device is written back and logged once more.
No line is decoded in a mixed mode, and no scrub or read is lost or repeated by a
retirement.

Patrol scrub
~~~~~~~~~~~~

Each sub-channel has a scrubber that reads every line of its populated DRAM in
turn through the sub-channel's queue. The walk visits the lines in this order,
the first field changing fastest: bank group, column, bank, rank (only with
``GEOMETRY.TWO_RANKS``) and row. It covers rows 0 to the smaller of
``SCRUB_ROWS.LAST`` and ``2^ROW_BITS - 1`` and then starts again at row 0. The
walk runs on DRAM locations, so the regions and the XOR fold do not change it.
Scrub lines are admitted in walk order, and the queue may read them in any order,
as it does with other reads of different lines.

While ``STATUS.RUNNING`` is 1 and ``SCRUB_CTRL.INTERVAL`` is not 0, the scrubber
gains one credit every ``INTERVAL`` cycles, and it offers a line to admission
while it holds a credit. Each admitted scrub line takes one credit, so at most
``floor(T / INTERVAL)`` scrub lines are admitted in ``T`` running cycles. The
credit count stops at 65,535. Writing ``INTERVAL`` to 0 stops the scrubber and
clears its credits, and the walk keeps its position.

A scrub line is admitted at the lowest priority, after every port. Once its
credits reach ``SCRUB_CTRL.PROMOTE`` (0 never promotes), the scrubber is
promoted: its lines take part in the first admission class with lines past the
age cap, and they are starved entries in the queue. A walk of ``n`` lines
therefore completes within about ``n * INTERVAL`` cycles plus the completion
bound under any traffic. Scrub lines obey the occupancy cap and the same-line
order like any other line.

A walk is complete when its last line has been admitted. The walk count of the
sub-channel (``SCRUB_WALKS``) then rises by one. The last lines of a walk can
still be in the queue at that time, and they finish within the completion bound.

Error log
~~~~~~~~~

The error log is a first-in, first-out list of 16 entries for both
sub-channels. An entry is written for every line whose final verdict is
corrected or uncorrectable, and for every line that was re-read, whatever its
final verdict. A line gives one entry, written after its final read. The first
read of a re-read line writes none. Entries of the two sub-channels in one cycle
are stored A first.

``LOG_INFO``, ``LOG_LOC``, ``LOG_SYNDROME``, ``LOG_ADDR_LO`` and ``LOG_ADDR_HI``
show the oldest entry, and read 0 when the log is empty. Writing 1 to
``LOG_STATUS.POP`` removes the oldest entry, and does nothing on an empty log.
``LOG_STATUS.COUNT`` gives the number of entries. An entry that arrives while
the log holds 16 entries is dropped, and ``LOG_STATUS.OVERFLOW`` and
``INT_STATUS.LOG_OVF`` are set. A pop and new entries in the same cycle apply the
pop first.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``SOURCE``
     - 0 read, 1 RMW read, 2 scrub read
   * - ``VERDICT``
     - Verdict of the final read: 0 clean, 1 corrected, 2 uncorrectable
   * - ``RETRIED``
     - The first read was uncorrectable and the line was re-read
   * - ``LOCALIZED``, ``DEVICE``
     - The final read localized ``DEVICE``. Without ``LOCALIZED``, ``DEVICE``
       is the device located in the reported codeword, or 0.
   * - ``CODEWORD``, ``S1``, ``S2``
     - The lowest-numbered codeword with a syndrome that is not 0, and its
       syndromes (all 0 for a clean final read)
   * - ``SUBCH``, ``RANK``, ``BG``, ``BANK``, ``ROW``, ``COL``
     - DRAM location of the line (``COL`` is the line column)
   * - ``ADDR_VALID``, ``ADDR``
     - AXI byte address of the line (bits 39 to 6) for a read, 0 with
       ``ADDR_VALID`` clear for an RMW read and a scrub read

Error counters
~~~~~~~~~~~~~~

Each sub-channel has four 32-bit counters that wrap at ``2^32`` (``ERRCNTn``,
``n`` the sub-channel). They count lines at their final read and never count the
first read of a re-read line.

.. list-table::
   :header-rows: 1

   * - Counter
     - Lines counted
   * - ``CORRECTED``
     - Final verdict corrected, every kind
   * - ``UNCORR``
     - Final verdict uncorrectable, every kind
   * - ``RETRY_GOOD``
     - Re-read lines whose re-read was clean or corrected
   * - ``SCRUB_CORRECTED``
     - Scrub reads whose final verdict is corrected

Interrupts
~~~~~~~~~~

``irq`` is high while any ``INT_STATUS`` bit is set with its ``INT_ENABLE``
bit. A status bit is set by its event and cleared by writing 1 to it. An event
in the cycle of the clearing write leaves the bit set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``CFG_ERR``
     - A region setting is refused
   * - ``CORR``
     - A line is counted in ``CORRECTED``
   * - ``UNCORR``
     - A line is counted in ``UNCORR``
   * - ``POISON``
     - A read line returns SLVERR after its re-read
   * - ``DEV_MARKED``
     - A device is marked by its count
   * - ``DEV_RETIRED``
     - A device is retired, automatically or by software
   * - ``LOG_OVF``
     - An error log entry is dropped
   * - ``REPLAY_FAIL``
     - An ALERT replay fails
   * - ``DEV_CANDIDATE``
     - A second device of a rank and sub-channel reaches ``MARK_COUNT``

Error registers
~~~~~~~~~~~~~~~

The error registers sit at ``0x0800`` to ``0x09ff`` and can be written at any
time. The register reference gives their fields and reset values.

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Use
   * - ``ERR_CTRL``
     - ``0x0800``
     - ``MARK_COUNT`` and ``AUTO_RETIRE``
   * - ``SCRUB_CTRL``
     - ``0x0804``
     - Scrub ``INTERVAL`` in cycles and ``PROMOTE`` in credits
   * - ``SCRUB_ROWS``
     - ``0x0808``
     - Last row of the walk
   * - ``RETIRE``
     - ``0x080c``
     - Software retirement. A read returns the last value written.
   * - ``LOG_STATUS``
     - ``0x0810``
     - Entry count, overflow flag and pop
   * - ``LOG_INFO`` to ``LOG_ADDR_HI``
     - ``0x0814`` to ``0x0824``
     - Oldest log entry
   * - ``SCRUB_WALKS``
     - ``0x0830``
     - Completed walks of sub-channels A and B, 16 bits each, wrapping
   * - ``ERRCNTn_*``
     - ``0x0840 + 0x10 * n``
     - Error counters of sub-channel ``n``
   * - ``DEVSTATEn``
     - ``0x0880 + 0x4 * n``
     - Mark slot of sub-channel ``n / 2``, rank ``n mod 2``
   * - ``DEVCOUNTn_*``
     - ``0x0900 + 0x10 * n``
     - Fault counts of sub-channel ``n / 2``, rank ``n mod 2``, four devices
       per word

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

Units not yet built
-------------------

The rules in this section are fixed by the specification, but the units that
carry them out are not part of this release. They are listed with the known
issues in the README.

ALERT replay
~~~~~~~~~~~~

The RCD discards a command with bad parity and every later command on both
sub-channels until the block writes its clear control word. It asserts
``dfi_alert_n`` low on the phase exactly ``L`` tCK after the bad command. The
block replays every command that it issued at or after that phase, in order and
with the original spacing, and reads the write data again. The first replayed
command appears on the DFI within 64 cycles of the ALERT.

The replay protocol model fixed these points, each of which failed the model
when it was left out:

* The RCD discards the commands of both sub-channels in the bad phase, not only
  the bad command's own sub-channel.
* Commands issued while the registered ALERT travels to the stop belong to the
  replay window.
* A command is acknowledged, and its queue entry can be freed, only once it is
  older than ``L`` tCK plus the ALERT-to-stop depth. An acknowledgement one
  cycle earlier loses a command.
* The count of consecutive ALERTs is cleared when the last replayed command is
  acknowledged.
* When the block stops after a failed replay, every unacknowledged command is
  completed with an error, even one that may already have reached the DRAM.

After the programmed number of consecutive ALERTs without a completed replay,
the block stops issuing, raises ``INT_STATUS.REPLAY_FAIL``, and completes every
outstanding and every new read with SLVERR and every write owed a B with
SLVERR, in per-ID order, until reset.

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
   * - A device is retired while lines of its rank are in the decoder
     - Each line is decoded in the one mode given by the cycle of its last
       read-data phase (see Device counts and retirement).
   * - A scrub read and a port access meet on one line
     - They complete in admission order, and a write-back of either is ordered
       at its place.
   * - A line is re-read while later accesses to it wait
     - The later accesses wait for the re-read and any write-back.
