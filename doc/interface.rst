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

* every AXI ready output, ``pready`` and every valid output are low,
* every DFI command phase carries ``NOP`` (kind 0, all fields 0) and every
  ``dfi_wrdata_en`` and ``dfi_rddata_en`` is low,
* ``dfi_reset_n`` and ``dfi_init_start`` are low,
* every register returns to its reset value, and every request held in the
  block is dropped without a response,
* ``irq`` and ``fw_irq`` are low from the second cycle of the reset. The
  interrupt registers take their reset values at its second edge, so both
  outputs can stay high in its first cycle,
* the default access bits of the firewalls follow ``fw_default``.

The first AXI transfer can complete at the second rising edge after the one
that samples ``rst_n`` high, and the first APB transfer at the third. The
register block takes the address and the write controls of an access only in
a cycle outside reset, so an APB access phase at the second edge is held for
one wait state, and it takes them in that cycle instead. AXI requests accepted before scheduling begins
are held (see Bring-up and initialization). Because the block has one clock
domain, there is no partial reset.

After a reset the block takes ``dfi_rddata_valid`` at once, with no read in
flight. The PHY must return no read data for a read shown before a reset of
the block, so reset its read path with the block.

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
     - Exclusive accesses are not supported (see Responses)
   * - ``awprot``, ``arprot``
     - 3
     - Bit 1 marks a non-secure access (see Firewalls), bits 0 and 2 are
       ignored
   * - ``awcache``, ``awqos``, ``arcache``, ``arqos``
     - 4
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
   * - ``awvalid``, ``awready``, ``wvalid``, ``wready``, ``wlast``,
       ``bvalid``, ``bready``, ``arvalid``, ``arready``, ``rvalid``,
       ``rready``, ``rlast``
     - 1
     - Handshakes and last beats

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
     - Bit 1 marks a non-secure access (see Secure registers), bits 0 and 2
       are ignored
   * - ``pready``
     - out
     - 1
     - High in every access phase (no wait states), except an access phase
       at the second edge after the one that samples ``rst_n`` high (see
       Clock and reset)
   * - ``pslverr``
     - out
     - 1
     - Refused access
   * - ``irq``
     - out
     - 1
     - OR of the enabled ``INT_STATUS`` bits
   * - ``fw_irq``
     - out
     - 1
     - Secure firewall interrupt, ``FW_INT_STATUS.REFUSED`` with its enable
   * - ``fw_default``
     - in
     - 16
     - Default access bits of the firewalls at reset, bits ``4p + 3`` to
       ``4p`` for port ``p`` (see Firewalls)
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

Bring-up and initialization
---------------------------

After reset, you program the timing, geometry, refresh, region, fold and
row-hammer registers, set ``CTRL.DRAM_RESET_N`` and ``CTRL.INIT_START``, wait for
``STATUS.INIT_COMPLETE`` and set ``CTRL.ENABLE``. ``STATUS.RUNNING`` (``ENABLE``
and init complete) is then 1. You then load the DRAM initialization sequence
into the command list of the initialization sequencer and start it. Normal
scheduling begins in the cycle after ``INIT_STATUS.DONE`` becomes 1, and AXI
requests accepted before then are held in the queues.

Scheduling is the state in which ``STATUS.RUNNING`` is 1 and either
``INIT_STATUS.DONE`` or ``INIT_CTRL.SKIP`` is 1. The block issues no DFI command
before ``STATUS.RUNNING``. Between ``STATUS.RUNNING`` and scheduling it issues
only the MRW commands of the list, in phase 2. Refresh, power management and
every queued request wait for scheduling, and the refresh interval count
starts when scheduling begins.

If your system needs no mode-register setup from the block, for example with a
DRAM that firmware has already initialized, set ``INIT_CTRL.SKIP`` before or
after ``CTRL.ENABLE``. Scheduling then begins with ``STATUS.RUNNING`` and the
list is not used. ``SKIP`` resets to 0.

A reset of the block clears ``INIT_STATUS.DONE`` and drives ``dfi_reset_n`` low,
which resets the DRAM. After every reset you must run the list again or set
``SKIP``.

Command list
~~~~~~~~~~~~

The list has 64 entries, ``SEQn_ENTRY`` for n = 0 to 63. It is held in flops,
because 2,048 bits lie under the size at which the block uses a RAM macro and
the list is read by software and by the sequencer. The sequencer runs the
entries one at a time from entry 0 upward and stops at the first DONE entry.
The list issues nothing while ``STATUS.RUNNING`` is 0. It waits at the entry
and rank it has reached, with the count of a WAIT entry held, and goes on from
there once you set ``CTRL.ENABLE`` again. An MRW that the block chose before
the write that clears ``ENABLE`` can still appear up to 2 cycles after it.
An entry holds its opcode and the fields of that opcode. Bits that an opcode
does not use are ignored. The bit positions of the opcode and of every field are
given under ``SEQn_ENTRY`` in the register reference.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
     - Action
   * - 0
     - DONE
     - None
     - Ends the list. ``INIT_STATUS.DONE`` becomes 1 and ``BUSY`` 0.
   * - 1
     - MRW
     - RCD, SUBCH (sub-channels, bit 0 for A), RANKS (bit 0 for rank 0),
       ADDR (mode-register address) and DATA
     - One MRW for each selected rank and sub-channel
   * - 2
     - WAIT
     - CYCLES
     - Holds the list for the given number of controller cycles
   * - 3
     - RESET
     - LEVEL
     - Sets the sequencer's DRAM reset level, 0 to assert and 1 to release
   * - 4 to 7
     -
     -
     - Illegal. The sequencer stops with ``INIT_STATUS.ERR``.

An MRW entry issues its commands rank by rank, rank 0 first. For one rank it
issues an MRW with ``mr_rcd`` equal to RCD and the entry's address and data on
every selected sub-channel. The MRWs of the two sub-channels to one rank may
issue in the same cycle or in different cycles. Rank 1 is skipped while
``GEOMETRY.TWO_RANKS`` is 0, and an entry with no rank or no sub-channel
selected issues nothing. An RCD control-word write (RCD = 1) is an MRW command
like any other and follows the same timing rules on the rank given. Every MRW
meets the MRW rows of the timing rules, so consecutive MRWs to one rank are at
least ``max(T_MRD, T_MRW)`` apart without a WAIT entry.

The first command after a WAIT of ``n`` cycles appears on the DFI at least
``n`` cycles after the last appearance of the last command before it. A WAIT of
0 has no effect.

``dfi_reset_n`` is low while ``CTRL.DRAM_RESET_N`` is 0 or the sequencer's
reset level is 0. The level is 1 after reset. A RESET entry waits until every
command before it is acknowledged (see Acknowledgement under ALERT replay), so
an MRW that the RCD discards is replayed before the DRAM sees the reset change.
A RESET entry changes ``dfi_reset_n`` no later than ``K + 4`` cycles after the
last appearance of the last MRW command before it, with ``K`` as in
Acknowledgement, or 4 cycles after the last change of ``dfi_reset_n`` before
it, whichever is later. With neither before it, a RESET entry changes
``dfi_reset_n`` no later than ``K + 4`` cycles after the ``START`` write. Each
WAIT of ``n`` cycles in between adds ``n + 2`` cycles, and each MRW entry that
issues nothing adds 4 cycles.

A WAIT of ``n`` cycles right after a RESET entry holds the next entry of any
kind, RESET included, for at least ``n`` cycles after ``dfi_reset_n`` changes.
The list RESET 0, WAIT 600, RESET 1 therefore holds ``dfi_reset_n`` low for at
least 600 cycles. Use such a WAIT for the DRAM's reset timing.

While an ALERT replay freezes the schedulers (for the ``S`` cycles given in
Clear word and replay), the sequencer and its WAIT count stop as well, and
every upper bound of this section grows by ``S`` for each freeze in between.
After a failed replay no command is acknowledged, and a RESET entry no longer
waits for acknowledgement.

The sequence also ends, with ``INIT_STATUS.ERR`` set and ``DONE`` left at 0,
after entry 63 when it is not DONE, or at an illegal opcode. Scheduling then
does not begin until you set ``SKIP`` or reset the block.
``INIT_STATUS.POINTER`` gives the entry in progress, or the last entry run once
the sequencer has stopped.

Loading and starting
~~~~~~~~~~~~~~~~~~~~

You write the entries with ordinary APB writes and start the list by writing
``INIT_CTRL`` with ``START`` set. ``INIT_STATUS.BUSY`` is 1 from that write
until the list ends. These accesses are refused with ``PSLVERR`` and have no
effect:

* a write to ``SEQn_ENTRY`` or to ``INIT_CTRL`` while ``INIT_STATUS.BUSY`` is 1,
* a write to ``INIT_CTRL`` with ``START`` set while ``STATUS.RUNNING`` is 0,
  while ``INIT_STATUS.DONE`` is 1, or with ``SKIP`` set in the written value,
* a write to ``INIT_CTRL`` with ``SKIP`` clear while ``SKIP`` and
  ``STATUS.RUNNING`` are 1. Clearing ``SKIP`` would stop scheduling, refresh
  included, for the whole list, so once scheduling has begun on ``SKIP`` it is
  left only by a reset.

A start clears ``ERR`` and sets ``POINTER`` to 0. The list runs once per reset
when it reaches DONE. Later mode changes use the run-time MRW register.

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
   * - Burst refused by the firewall of its port (see Firewalls)
     - DECERR on every R beat or on B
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
is scheduling (see Bring-up and initialization), no ALERT replay has failed and
the refresh interval is at least the one that Refresh gives for this bound.

Urgency and weights
~~~~~~~~~~~~~~~~~~~

Each sub-channel admits at most one line per cycle. The arbiter grants a line
in one cycle and writes it into the queue in the next, and that second cycle is
the line's admission wherever this specification counts cycles from it. A line
that has waited longer than ``SCHED.AGE_CAP`` cycles for admission goes first,
then lines of ports whose ``urgent`` input is high, then the remaining ports
share admission by deficit-weighted round robin with the ``PORT_WEIGHT``
values. A weight of 0 acts as 1. Within the queue, urgent lines form a higher
priority class than ordinary lines, and every entry older than
``SCHED.AGE_CAP`` cycles is served ahead of both (see Starved requests). The block registers ``urgent`` at its
input, so a line offered in a cycle is urgent when its port's ``urgent`` input
was high in the cycle before. A port compares the age of its lines with
``SCHED.AGE_CAP`` one cycle ahead, so a new cap applies to port lines from the
second cycle after the register takes it.

A sub-channel admits a line only while the line's rank and bank group holds
fewer than ``ADMIT.OCC_CAP`` queue entries, so that traffic to one bank group
cannot fill the queue. Lines of other groups can be admitted ahead of a line
that waits for room. With a cap of 0 no line is admitted and requests wait
until the cap is raised, so the completion bound above assumes a cap of at
least 1. A cap of 64 or more never limits admission.

Lines of the first class, promoted scrub lines included (see Patrol scrub), are
admitted oldest first. The age of a port line is the number of cycles it has
waited for admission. It is 0 in the cycle after the line enters its port's
staging buffer and rises by one in every later cycle until the grant, whatever
holds the line (a stopped block, the occupancy cap, an older line to the same
address, a closed write admission or a line of a higher class). With an age cap
of 0, a line that misses one grant is therefore first class, so a plain and an
urgent write staged in the same cycle whose first offer meets a closed write
admission (see Write data buffer) are admitted in port order. The age of a
scrub line counts from the credit that
offered it. It is the number of cycles that the scrubber has offered the line,
which starts once the scrubber holds a credit and the scrub line before it has
been admitted. Ages stop at 65,535 cycles and are compared as they stood in the
cycle before. Equal ages go to the lower port number, and the scrubber loses
every tie. In the cycle after a grant, the next line of the same source counts
as the youngest. A port line past the age cap therefore waits only for
first-class lines that are older than it, and a promoted scrubber never holds it
past the completion bound.

Write data buffer
~~~~~~~~~~~~~~~~~

Each sub-channel keeps the data of its queued writes in a write data buffer,
one line per queue entry. The buffer's line RAM has a single port. Reading a
write's data out for the DFI takes it first, then writing a parked line (see
below), then writing a corrected line back (see Write-back), then writing an
admitted line, except in a turn (see below). A corrected line waits for the
RAM in a store of two lines, and a read-out of its entry takes the line from
the store. A corrected line is never lost, and it never overwrites a line that
is admitted to its entry later.

The buffer opens write admission for single cycles, never two in a row, so a
sub-channel admits at most one write line every other cycle. The buffer never
holds back read and scrub lines. A write line admitted in a cycle in which
write data is read out is parked and written into the RAM in the next cycle,
and no write line is admitted in that next cycle. A parked line therefore waits
exactly one cycle, whatever the mix of read-outs and write-backs that follows.

Write admission stays closed from the cycle after a corrected line is
announced, and while it is arriving or waiting for the RAM, so that write-backs
normally go first. A corrected line arrives in the cycle after its
announcement. Once admission has been closed for 8 cycles in a row, it opens as
soon as no more than one corrected line can be waiting in the cycle in which an
admitted line would arrive. This opening is a turn. A write line admitted in a
turn is written ahead of the waiting corrected lines, which stay in the store.

Outside reset, write admission is never closed for more than 16 cycles in a
row, provided that the PHY returns the last read data phase of every burst
within 2 cycles of its last ``dfi_rddata_en`` phase. Each further cycle of read
data delay can lengthen this bound by one cycle, because read-outs and decoded
lines crowd the RAM only around a change from reads to writes, for about as
long as the read data takes to come back.

The byte mask of each line is kept in a register file with one read port and
one write port. The mask is written at admission and read with the line's data.
The register file leaves a read undefined when the write port writes the same
word in that cycle. This never happens, because an entry's index is reused
only after the entry is freed, and a write is freed only after its data has
been read out (see Acknowledgement).

Read and write batching
~~~~~~~~~~~~~~~~~~~~~~~

Each sub-channel issues reads and writes in batches to limit bus turnarounds.
A write is issuable when its hazards are clear and its data is complete, and a
read is waiting when it can issue. A request presses when it is older than
``SCHED.AGE_CAP`` or another entry waits on it, and a read also presses when it
is a re-read or an urgent line (see Urgency and weights). A scrub read presses
only by its age.

A read batch turns to writes, provided a write is issuable, when

* no read is waiting,
* the issuable writes reach ``BATCH.WR_HIGH``,
* a write presses,
* the merge buffer is full while a read-modify-write waits for it, or
* the batch has run ``BATCH_LIMIT.RD_MAX`` column commands or
  ``BATCH_LIMIT.CYCLES_MAX`` cycles.

A write batch turns to reads when no write is issuable, or, provided a read is
waiting, when

* the issuable writes fall to ``BATCH.WR_LOW``,
* a read presses,
* the batch has run ``BATCH_LIMIT.WR_MAX`` column commands or
  ``CYCLES_MAX`` cycles, or
* a refresh is forced or a refresh-management request is blocked (see
  Row-hammer management).

The high watermark and a pressing request of the other direction end a batch
only after it has run ``BATCH.BATCH_MIN`` column commands, unless no request of
its own direction is waiting or issuable. A re-read therefore ends a write
batch once the batch has run ``BATCH_MIN`` column commands, and a steady write
stream never keeps waiting reads off the bus for longer than about one write
batch. The oldest starved request overrides these rules as the next section
describes.

While a batch runs, the block also activates closed banks for queued requests
of the other direction, so that the next batch can start with its rows open.
It does not precharge an open bank for them, except for the oldest starved
request (see Starved requests).

Closing idle rows
~~~~~~~~~~~~~~~~~

With ``SCHED.AUTO_PRECHARGE`` set, the block closes a row once no queued
request needs its bank. The last queued row hit of a bank carries ``ap`` when a
PRE in phase 2 of its cycle would be legal (see Timing rules). The read of a
read-modify-write never carries ``ap``, because its write follows to the same
row. When the last hit cannot carry ``ap``, because the RD or WR follows its
ACT by less than ``T_RAS``, or an earlier column command of the bank by less
than ``T_RTP`` or the write recovery, the bank stays open until no request to
it is queued, and then takes a PRE of its own. An idle read therefore finds its
bank closed, and pays ``T_RCD`` but not ``T_RP`` on top of ``CL``.

A request is queued from its admission until it leaves the queue. A read
leaves when its line has been decoded, which is no later than its first R beat
at the port, and a write leaves at its acknowledgement, ``K + 1`` cycles after
its WR appeared when no ALERT intervenes (see Acknowledgement).
A request to the bank that is admitted before the cycle in which the PRE would
be shown keeps the row open, and the PRE is not issued.

The PRE is shown at the earliest in the fourth cycle after the last request to
the bank leaves the queue, and one cycle after the timing rules allow it. From
that cycle on, each row command of the sub-channel that takes the slot first
(see Row command slot) can delay it by up to two cycles, and each other idle
bank that is closed first by one cycle. A refresh or refresh-management command
chosen for its rank or bank index holds it and closes the bank itself.

No such PRE is chosen for a rank that the power unit has taken, or while a
refresh or refresh-management command of its rank or bank index is forced or
blocked. A PRE chosen just before is still shown up to 2 cycles after the
refresh becomes forced, and no later than the cycle in which the power unit
takes the rank. Between the PREAB before a power entry or a run-time MRW and the
exit or the MRW, no such PRE goes to the rank. A PRE held through an ALERT
freeze, or issued in cycle ``A + 1`` and replayed, counts as shown in the cycle
in which it would have appeared without the ALERT, so a request admitted during
the freeze can find its row closed. The bounds above do not count the cycles
from ``A + 1`` to ``A + 4 + S`` (see Clear word and replay).

With ``AUTO_PRECHARGE`` 0 no RD or WR carries ``ap`` and no such PRE is issued,
so a row stays open until a request to another row of its bank, a refresh, a
refresh-management command, a power-down or self-refresh entry, a run-time MRW
or a stop closes it.

Starved requests
~~~~~~~~~~~~~~~~

A queued request that waits for its column command is starved when it has been
in the queue for more than ``SCHED.AGE_CAP`` cycles, counted from its
admission, when it was admitted in the first class (see Urgency and weights),
when a younger request to its line waits on it, or when it is a re-read. A
re-read is starved for that reason only until its RD issues, so the write of a
read-modify-write or the write-back that follows it is starved only by its own
age, class or a younger request that waits on it. A
younger request waits on the request from the cycle in which it is admitted.
A new ``AGE_CAP`` applies to queued requests from the second cycle after the
register takes it, as it does to port lines. The block keeps the following
rules for starved requests, in both batch directions:

* A bank whose open row holds a row hit of a starved request is not
  precharged for a request that is not starved.
* A closed bank for which a starved request waits is not activated for a
  request that is not starved, and a newly admitted line does not activate it
  early.
* While a batch runs, a bank that is open at another row than a starved
  request of the batch's direction needs, and whose open row holds no row hit
  of a starved request, takes no further column command of the batch's
  direction, and it may be precharged although row hits of that direction
  remain. This holds for every starved request, not only the oldest.
* The oldest starved request of the sub-channel keeps its open row against
  every other request. When its bank is open at another row, column commands to
  that row stop, the bank is precharged in either batch, and it is activated
  only for this request.
* A batch of the oldest starved request's direction does not end before that
  request has issued its column command, unless a refresh is forced or a
  refresh-management request is blocked, no request of the batch's direction
  is left, or the batch has run ``BATCH_LIMIT.CYCLES_MAX`` cycles. A batch of
  the other direction turns by the rules of Read and write batching, where the
  request presses. It also turns at once when none of its own requests is a
  row hit that can issue, because its misses may need the bank that the
  oldest starved request keeps, and its hits may wait on that request through
  a hazard or for a merge line.
* While the oldest starved request is a read-modify-write read, no other
  read-modify-write read takes a merge line.

While the oldest starved request is a read-modify-write read that finds every
merge line held (the merge buffer has 8 lines per sub-channel), the fourth and
fifth rules are suspended for it, and it is treated as any other starved
request. Keeping its row or its batch then could hold the younger write that
frees a merge line. The exception covers a command issued in cycle ``c`` when
every merge line was held in cycle ``c - 2`` or ``c - 1``.

Refresh, refresh management and the row-hammer blocks keep their precedence
(see Row command slot), so a PREAB or PRESB still closes such a row. The
order among starved requests is otherwise free. The rules hold for every
command issued from the fourth cycle after the request became starved. A
request that stops being starved in cycle ``i`` while it still waits, as when a
raised ``AGE_CAP`` applies, keeps the rights of a starved request for every
command issued up to cycle ``i + 3``. A request that becomes the oldest starved
request because the one before it issues its column command in cycle ``i`` has
the oldest's own rules for every command issued from cycle ``i + 4``, because
the queue shows that column command from cycle ``i + 1`` and the row pick takes
three cycles from there. The same holds when the one before it stops being
starved in cycle ``i``.
In these windows and in the merge-line exception, the cycles in which an ALERT
replay freezes the scheduler (``A + 2`` to ``A + 1 + S``, see Clear word and
replay) are not counted, and the command held through a freeze counts as issued
in cycle ``A + 2``. The age of a request counts every cycle from its admission,
the frozen cycles included, so a request can become starved in a frozen cycle.
Its rules then hold from cycle ``A + 5 + S``, the fourth counted cycle after it.

The oldest request in a sub-channel queue issues its column command within
``W`` cycles after it has passed the age cap, provided that the refresh
interval is at least the one that Refresh gives for ``W``. Cycles in which the block is
disabled, ``PD_IDLE`` or ``SR_IDLE`` is not 0, an ALERT replay freezes the
scheduler, or a read-modify-write read finds every merge line held are not
counted. They are left out of the wait, which does not start again after them.
The terms are the cycles that the block uses for the timing
rules (see Timing rules):

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - ``C_close``
     - The largest of ACT to PRE, RD to PRE and WR to PRE
   * - ``C_open``
     - The largest of ``C_close`` plus PRE to ACT, ACT to ACT of the bank, RD
       with ap to ACT and WR with ap to ACT
   * - ``C_turn``
     - The largest of RD to WR, the three WR to RD rules, and RD to RD and WR
       to WR of the other rank
   * - ``C_column``
     - The larger of RD to RD and WR to WR of the bank group
   * - ``C_reopen``
     - ``C_close`` plus PRE to ACT, the four-activate window, ACT to RD or WR
       and 10
   * - ``C_refresh``
     - In all-bank mode, the larger of REFAB to any and RFMAB to any. In
       same-bank mode, 4 times the sum of ``C_close``, PRE to ACT, REFSB to
       another bank index and 8, plus the larger of REFSB and RFMSB to ACT of
       their own bank index

With ``F`` the four-activate window and ``R`` the ACT to RD or WR cycles, the
bound is

``W = C_open + F + R + 2 * (C_turn + C_column) + CYCLES_MAX + 10 + 4 * (C_reopen + C_refresh) + 45 * SUB_CYCLES``

The ``C_reopen`` and ``C_refresh`` term counts only while ``REFRESH.ENABLE`` is
1 or ``RAA.MANAGE`` or ``RAA.BLOCK`` is not 0. It allows one forced refresh and
one blocked refresh-management request on each of the two ranks. The last term
counts only while the activation limiter is on (``HAMMER_WINDOW.SUB_CYCLES``
and ``HAMMER_LIMIT.ACTS`` both not 0), and it allows one full limiter window of
9 sub-windows for the first ACT and for each of the four refresh events.
``CYCLES_MAX`` (``BATCH_LIMIT.CYCLES_MAX``) allows one batch of the other
direction, which the request may have to wait for after its own batch reached
the cycle limit, and the second turnaround and column spacing are those of
its own next batch. The row is opened in either batch, so it is never counted
twice. The 10 cycles are the command pipeline, in which each ACT and PRE of
the request's own path is shown one cycle after its timing rules allow it.

While a starved request waits for its column command, the block issues a
column or row command at least once every ``S`` cycles, with

``S = C_open + F + R + 2 * (C_turn + C_column) + 10 + C_refresh + X``

The ``C_refresh`` term counts under the same condition as in ``W``, and ``X``
is SRX to any command (``T_XS``) in cycles, because a stop and restart wakes
the ranks from self-refresh while starved requests wait. The count
starts again after every command, and it stops while the block is disabled,
``PD_IDLE`` or ``SR_IDLE`` is not 0, an ALERT replay freezes the scheduler, a
refresh is forced, a bank or bank group is blocked for activates, a rank is
held by the power manager, or every starved request is a read-modify-write
read that finds every merge line held. A batch can keep a starved request
waiting for up to ``CYCLES_MAX`` cycles, but only while it issues commands.

Firewalls
---------

Each AXI port has its own firewall with eight windows. A window covers a range
of 4 KB pages of the 40-bit address and grants any of four kinds of access:
secure read, secure write, non-secure read and non-secure write. The firewall
checks every burst that its port accepts once, against the page of the burst's
start address, and the burst is then served or refused as a whole. Because an
INCR burst that crosses a 4 KB boundary gets SLVERR (see Responses), every burst
that reaches memory lies in that one page.

Window rule
~~~~~~~~~~~

The page of an address is its bits 39 to 12. An enabled window contains every
page from its base page to its limit page, both included. A window whose limit
is below its base contains no page. The highest-numbered window of the port
that contains the page decides, with its access bits, and a page that no window
of the port contains takes the port's default access bits.

An access is secure when AxPROT[1] is 0 and non-secure when it is 1. A read
burst needs the read bit of its security, and a write burst the write bit. The
other AxPROT bits, AxCACHE, AxLOCK and AxQOS play no part. Tenants that share
one port are told apart only by AxPROT, so two masters of the same security on
one port see the same pages. Keeping them apart is left to an SMMU or to the
interconnect in front of the block.

For example, let window 2 of port 1 cover pages 0x00100 to 0x001ff with secure
access only, and window 5 of the same port cover page 0x00180 alone with all
four access bits. A non-secure read of ``0x0018_0040`` is then served, because
window 5 decides, while a non-secure read of ``0x0010_0000`` is refused.

Refused bursts
~~~~~~~~~~~~~~

A refused burst is handled like a burst beyond the capacity:

* it makes no memory access, and none of its lines reaches a sub-channel queue,
* its W beats are accepted and dropped,
* it gets DECERR on B or on every R beat, with R data 0,
* its response takes its place in the response order of its ID, like any other
  burst (see Response order).

An illegal burst gets SLVERR whatever its window says, and a refusal takes
precedence over the capacity check. Only the second row of the table counts as
a refusal (see Refusal record and counts).

.. list-table::
   :header-rows: 1

   * - Burst
     - Response
     - Refusal
   * - FIXED or WRAP, AxSIZE above 5, or INCR across a 4 KB boundary
     - SLVERR
     - No
   * - Refused by the firewall of its port, inside or beyond the capacity
     - DECERR
     - Yes
   * - Allowed, with a byte at or above the capacity
     - DECERR
     - No

A burst is checked against the setting in force in the cycle after its address
handshake (AR or AW) and keeps that verdict until its response, whatever commits
follow. The check adds no cycle to any response. Scrub reads, re-reads,
write-backs and the read of a read-modify-write are internal and are never
checked.

Shadow registers and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

You program the windows (``WINDOWn_BASE``, ``WINDOWn_LIMIT`` and
``WINDOWn_CFG``, where window ``w`` of port ``p`` is ``n = 8p + w``) and the
default access bits (``FWPORTn_DEFAULT``) in shadow registers. A write to a
shadow changes nothing at the ports, and a read returns the shadow. Writing
``FW_CTRL`` with ``COMMIT`` set copies the shadows of all four ports into the
active setting at one edge.

If the commit's APB access phase completes at edge ``E``, every burst whose
address handshake is at edge ``E + 1`` or later is checked against the new
setting, and every burst whose address handshake is at edge ``E`` or earlier
against the setting before it. No burst is therefore checked against a partly
moved window or against different settings on two ports.

Settled status
~~~~~~~~~~~~~~

A burst is in flight from its address handshake until its response handshake,
which is the B handshake of a write or the handshake of the R beat with RLAST of
a read. Refused and illegal bursts are in flight until their error response.
``FW_STATUS.SETTLED`` has one bit per port, which tells you whether bursts
checked under an earlier setting are still in flight.

The register block samples the value of a read at the edge that ends its setup
phase, one cycle before the access phase completes. Bit ``p`` of a read sampled
at edge ``S`` is 1 exactly when every burst of port ``p`` with its address
handshake at or before the completion edge of the last commit before ``S`` has
had its response handshake before ``S``. Bursts accepted after that commit
never hold the bit at 0. Every bit reads 1 after reset.

A write whose AW has been accepted is in flight while its master holds back the
W beats, so it keeps ``SETTLED`` at 0 until its B. A master that never sends the
W beats keeps it at 0 until reset.

Taking access away
~~~~~~~~~~~~~~~~~~

To take a page away from one owner and give it to another:

#. Write the shadow windows and defaults of every port concerned so that the
   old owner no longer reaches the page.
#. Write ``FW_CTRL`` with ``COMMIT`` set.
#. Poll ``FW_STATUS`` until the ``SETTLED`` bit of every port that the old owner
   uses reads 1. No read or write of the old owner can touch the page after
   that.
#. Clear the page if the new owner must not see its contents. Neither the
   firewall nor a reset clears DRAM.
#. Give the page to the new owner with another commit.

Granting access to a page that nobody else owns needs only the first two steps.

Secure registers
~~~~~~~~~~~~~~~~

An APB access is secure when PPROT[1] is 0 and non-secure when it is 1. A
register marked secure in the register reference refuses a non-secure write
with ``PSLVERR``, and the write has no effect. Reads are open to every access.
The secure registers are the following:

* ``CTRL``,
* every static register (geometry, refresh, timing, region, fold, row-hammer
  thresholds and limiter, ``REPLAY_CFG`` and ``REPLAY_CLEAR``),
* ``ERR_CTRL`` and ``RETIRE``,
* ``INIT_CTRL``, ``SEQn_ENTRY`` and ``MRW_CMD``,
* every firewall register.

Non-secure software therefore cannot remap, retime, stop or reinitialize the
DRAM or change the firewall, and it cannot reach protected lines through another
address.

Locks
~~~~~

A lock bit is set by a secure write of 1 and is cleared only by reset. Bit
``n`` of ``FW_LOCK.WINDOWS`` locks window ``n``, and ``WINDOWn_BASE``,
``WINDOWn_LIMIT`` and ``WINDOWn_CFG`` then refuse every write with
``PSLVERR``. ``FW_CTRL.LOCK`` is the global lock. Once it is set, every
``FWPORTn_DEFAULT``, every window register and the mapping registers
(``GEOMETRY``, ``REGIONn_BASE_LO``, ``REGIONn_BASE_HI``, ``REGIONn_SIZE``,
``REGIONn_CFG`` and the six ``FOLD_`` registers) refuse every write with
``PSLVERR``, whether the controller is enabled or not.

A lock freezes the shadow registers, and a commit still copies them. Lock a
window after the commit that applies the setting you want to keep, so that a
later commit copies the same values again. After any lock, secure software can
still write ``FW_CTRL`` (``COMMIT``, and ``LOCK`` itself), ``FW_LOCK``,
``FW_INT_STATUS``, ``FW_INT_ENABLE`` and ``FW_CLEAR``.

Refusal record and counts
~~~~~~~~~~~~~~~~~~~~~~~~~

``FWPORTn_REFUSED.COUNT`` counts the refused bursts of port ``n`` and stops at
65,535. ``FW_RECORD`` keeps the first refusal since reset or since the record
was last cleared, with its port, ID, direction and security, and
``FW_RECORD_ADDR_LO`` and ``FW_RECORD_ADDR_HI`` its AxADDR as the master gave
it. A refusal while ``FW_RECORD.VALID`` is 1 sets ``OVERFLOW`` and leaves the
record unchanged.

Writing ``FW_CLEAR`` with ``RECORD`` set clears ``VALID`` and ``OVERFLOW``, and
the other fields keep the last refusal until the next one is recorded. Writing
it with ``COUNTS`` set sets every count to 0. A refusal that reaches the record
or a count in the cycle of the clearing write is applied after the clear.

Each refusal also sets ``FW_INT_STATUS.REFUSED``, which you clear by writing 1
to it. An event in the cycle of the clearing write leaves the bit set. The
output ``fw_irq`` is high while ``REFUSED`` and ``FW_INT_ENABLE.REFUSED`` are
both 1. Both registers are secure, so non-secure software can neither mask nor
clear the interrupt, and the firewall has no bit in ``INT_STATUS``.

A refusal reaches the count, the record, ``REFUSED`` and ``fw_irq`` no later
than the edge of the burst's response handshake, so every read sampled after
that edge sees it. Within one port, refused reads reach the record in the order
of their AR handshakes and refused writes in the order of their AW handshakes.
Between ports, and between a read and a write of one port, the order is free.
When several refusals reach the record in the same cycle, it keeps the one of
the lowest port, and a read before a write of the same port, and the others set
``OVERFLOW``.

Reset
~~~~~

A reset of the block disables every window, sets its base, limit and access
bits to 0, clears every lock, the record, the counts and both firewall
interrupt registers, and sets every ``SETTLED`` bit. The default access bits of
port ``p``, shadow and active alike, take ``fw_default[4p + 3:4p]`` at every
edge of the reset, so the value at its last edge holds (see Clock and reset).
Within each group of four, bit 0 is secure read, bit 1 secure write, bit 2
non-secure read and bit 3 non-secure write. Tie ``fw_default`` to constants or
hold it stable around the end of reset.

With ``fw_default`` at all ones every port serves every burst, as a block
without firewalls does. With a value that refuses non-secure access, a
non-secure burst accepted in the first cycle after reset is refused, so a chip
can keep protected DRAM contents out of reach until secure firmware has
programmed the windows. Bursts held at the reset are dropped without a response
like any other request.

Firewall registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Use
   * - ``FW_CTRL``
     - ``0x1100``
     - ``COMMIT`` and the global ``LOCK``
   * - ``FW_LOCK``
     - ``0x1104``
     - One lock bit per window
   * - ``FW_STATUS``
     - ``0x1108``
     - ``SETTLED``, one bit per port
   * - ``FW_INT_STATUS``, ``FW_INT_ENABLE``
     - ``0x110c``, ``0x1110``
     - ``REFUSED`` status and enable of ``fw_irq``
   * - ``FW_CLEAR``
     - ``0x1114``
     - Clears of the record and of the counts
   * - ``FW_RECORD``, ``FW_RECORD_ADDR_LO``, ``FW_RECORD_ADDR_HI``
     - ``0x1118`` to ``0x1120``
     - First refusal since the last clear
   * - ``FWPORTn_DEFAULT``, ``FWPORTn_REFUSED``
     - ``0x1140 + 0x10 * n``, ``0x1144 + 0x10 * n``
     - Default access bits (shadow) and refusal count of port ``n``
   * - ``WINDOWn_BASE``, ``WINDOWn_LIMIT``, ``WINDOWn_CFG``
     - ``0x1200 + 0x10 * n`` and the next two words
     - Base page, limit page, access bits and enable of window ``n`` (shadow)

Every other address from ``0x1100`` to ``0x13ff`` is unmapped.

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

In the linear map, ``idx = L``.

In the tiled map, the AXI address is the raster address of a frame whose rows
are ``P`` lines apart. With ``o = L - base``, the map computes:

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
cycles for an enabled tiled setting that passes the checks needing no
division, and any other check takes 3 cycles. Checks of several regions run
one after another. While
a check runs, ``REGIONn_STATUS.READY`` is 0 and ``STATUS.DIV_BUSY`` is 1, and a
write that sets ``CTRL.ENABLE`` is refused. When the check ends, ``READY``
returns to 1 and ``CFG_ERR`` gives the result. A line in no region reports
region 0 as linear.

A refused region setting is the only configuration error. If
``REGIONn_STATUS.READY`` and ``CFG_ERR`` first hold 1 in cycle ``E``,
``INT_STATUS.CFG_ERR`` holds 1 from cycle ``E + 1``. A setting that passes its
check leaves ``INT_STATUS.CFG_ERR`` unchanged. A ``REGIONn_CFG`` write whose
access phase is before cycle ``E`` of a queued or running check of region n
discards that check's verdict and starts a new check, so only the last setting
can set ``INT_STATUS.CFG_ERR``. A write refused with ``PSLVERR``, such as a
static register written while the controller is enabled or stopping, is not a
configuration error and does not set it.

Address fields
~~~~~~~~~~~~~~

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

For example, with two ranks, 16 row bits and no region or fold, AXI address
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
data with ``dfi_rddata_valid`` in command order, two beats per valid phase, and
it must return each read-data phase no more than 28 cycles after its
``dfi_rddata_en`` phase. The block holds at most 32 reads per sub-channel
between their RD and their decoded line, and it does not hold back an RD for
room, so a later return loses reads. The block captures read data only by
``dfi_rddata_valid``, so a PHY that adds a fixed delay within this limit needs
no register change.

Timing rules
~~~~~~~~~~~~

Every DDR5 timing parameter is a register in tCK (``T_*``, reset values for
DDR5-4800). The block converts each into controller cycles with the phase
offset of the two commands of the rule (``cdiv(n) = ceil(n / 4)``, never below
0), so it meets every rule below, measured in tCK between the commands' phases.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Scope
     - Minimum distance in tCK
     - Cycles used by the block
   * - ACT
     - RD or WR
     - bank
     - ``T_RCD``
     - ``cdiv(RCD + 2)``
   * - ACT
     - PRE
     - bank
     - ``T_RAS``
     - ``cdiv(RAS)``
   * - ACT
     - ACT
     - bank
     - ``T_RC``
     - ``cdiv(RC)``
   * - PRE
     - ACT
     - bank
     - ``T_RP``
     - ``cdiv(RP)``
   * - ACT
     - ACT
     - rank, other bank group
     - ``T_RRD_S``
     - ``max(2, cdiv(RRD_S))``, or 4 when ``cdiv(RRD_S)`` is 3
   * - ACT
     - ACT
     - bank group
     - ``T_RRD_L``
     - ``max(4, cdiv(RRD_L))``
   * - First of five ACT
     - Fifth ACT
     - rank
     - ``T_FAW``
     - ``cdiv(FAW)``
   * - RD
     - RD
     - rank, other bank group
     - ``T_CCD_S``
     - ``max(2, cdiv(CCD_S))``
   * - RD
     - RD
     - bank group
     - ``T_CCD_L``
     - ``max(2, cdiv(CCD_L))``
   * - WR
     - WR
     - rank, other bank group
     - ``T_CCD_S``
     - ``max(2, cdiv(CCD_S))``
   * - WR
     - WR
     - bank group
     - ``T_CCD_L_WR``
     - ``max(2, cdiv(CCD_L_WR))``
   * - RD
     - WR
     - sub-channel
     - ``T_RDWR``
     - ``max(2, cdiv(RDWR))``
   * - WR
     - RD
     - rank, other bank group
     - ``CWL + 8 + T_WTR_S``
     - ``cdiv(CWL + 8 + WTR_S)``
   * - WR
     - RD
     - bank group
     - ``CWL + 8 + T_WTR_L``
     - ``cdiv(CWL + 8 + WTR_L)``
   * - RD
     - RD
     - other rank
     - ``8 + T_RTRS``
     - ``max(2, cdiv(8 + RTRS))``
   * - WR
     - WR
     - other rank
     - ``8 + T_RTRS``
     - ``max(2, cdiv(8 + RTRS))``
   * - WR
     - RD
     - other rank
     - ``CWL + 8 + T_RTRS - CL``
     - ``max(2, cdiv(CWL + 8 + RTRS - CL))``
   * - RD
     - PRE
     - bank
     - ``T_RTP``
     - ``cdiv(RTP - 2)``
   * - WR
     - PRE
     - bank
     - ``CWL + 8 + T_WR``
     - ``cdiv(CWL + 8 + WR - 2)``
   * - RD with ap
     - ACT
     - bank
     - ``T_RTP + T_RP``
     - ``cdiv(RTP + RP - 2)``
   * - WR with ap
     - ACT
     - bank
     - ``CWL + 8 + T_WR + T_RP``
     - ``cdiv(CWL + 8 + WR + RP - 2)``
   * - REFAB
     - Any
     - rank
     - ``T_RFC``
     - ``cdiv(RFC)``
   * - RFMAB
     - Any
     - rank
     - ``T_RFM``
     - ``cdiv(RFM)``
   * - REFSB
     - ACT, REFSB or RFMSB
     - bank index
     - ``T_RFCSB``
     - ``cdiv(RFCSB)``
   * - RFMSB
     - ACT, REFSB or RFMSB
     - bank index
     - ``T_RFMSB``
     - ``cdiv(RFMSB)``
   * - REFSB or RFMSB
     - ACT, REFSB or RFMSB
     - rank, other bank index
     - ``T_REFSBRD``
     - ``cdiv(REFSBRD)``
   * - REFSB
     - REFAB or RFMAB
     - rank
     - ``T_RFCSB``
     - ``cdiv(RFCSB)``
   * - RFMSB
     - REFAB or RFMAB
     - rank
     - ``T_RFMSB``
     - ``cdiv(RFMSB)``
   * - REFSB
     - PDE, SRE or MRW
     - rank
     - ``T_RFCSB``
     - ``cdiv(RFCSB)``
   * - RFMSB
     - PDE, SRE or MRW
     - rank
     - ``T_RFMSB``
     - ``cdiv(RFMSB)``
   * - MRW
     - Any (MRW included)
     - rank
     - ``max(T_MRD, T_MRW)``
     - ``max(cdiv(MRD), cdiv(MRW))``
   * - PDX
     - Any
     - rank
     - ``T_XP``
     - ``cdiv(XP)``
   * - SRX
     - Any
     - rank
     - ``T_XS``
     - ``cdiv(XS)``
   * - PDE
     - PDX
     - rank
     - ``max(T_PD, T_CPDED)``
     - ``max(cdiv(PD), cdiv(CPDED))``
   * - SRE
     - SRX
     - rank
     - ``max(T_CKSRE + T_CKSRX, T_CPDED)``
     - ``max(cdiv(CKSRE + CKSRX), cdiv(CPDED))``

REFAB, PDE, SRE and MRW are issued only when every bank of the rank has been
closed for at least ``T_RP``, and PDE and SRE also keep every distance that the
table gives to a following command of any kind. No command but PDX goes to a
rank between its PDE and PDX, and none but SRX between its SRE and SRX. REFSB
or RFMSB is issued only when every bank of its index in the rank has been
closed for at least ``T_RP`` (or the recovery of an auto-precharge, as for
ACT). An ACT that follows another ACT of its rank by two or three cycles goes
to another bank group, and only when ``cdiv(RRD_S)`` is at most 2 and the
four-activate window leaves room for an ACT two cycles after the first. Two
ACTs of one bank group are therefore at least 4 cycles apart, which is where
the 4 in the ``T_RRD_L`` row comes from. An ACT or PRE for a queued request is
shown at the earliest one cycle after the distances of the table allow it,
because the block decides it from readiness taken three cycles before the
command. Two ACTs of one bank group with nothing else holding them are
therefore ``max(4, cdiv(RRD_L) + 1)`` cycles apart. The distance to an ACT of
the rank in another bank group gets no such extra cycle, because the block
tests that distance and the four-activate window one stage later than the
other rules, against the ACTs already issued. Two ACTs of one rank in
different bank groups with nothing else holding them are therefore
``max(2, cdiv(RRD_S))`` cycles apart, or 4 when ``cdiv(RRD_S)`` is 3.
After a REFSB or RFMSB it waits ``cdiv(REFSBRD)`` cycles before any ACT, REFSB or
RFMSB of the rank, its own bank index included.

RD or WR with ``ap`` is issued only when a PRE to its bank in phase 2 of the
same cycle would be legal, because the DRAM's internal precharge must also meet
``T_RAS`` and the write recovery of earlier writes. That precharge follows the
RD by ``T_RTP`` and the WR by ``CWL + 8 + T_WR``, which is never earlier than
the PRE in phase 2 would be. The data bus carries one burst every
two cycles at most, so two column commands of one sub-channel are at least
8 tCK apart. ``CL`` must lie between 16 and 123 tCK and ``CWL`` between 16 and
83 tCK.

Commands also follow the bank state. ACT goes only to a closed bank, RD and WR
only to an open bank at its open row, and PRE only to an open bank. PREAB closes
every bank of the rank, and PRESB every open bank of its index in the rank.
PREAB and PRESB are issued only when a PRE in phase 2 of the same cycle would
be legal to every bank of the rank (PREAB) or of the bank index (PRESB),
counting an RD or WR in phase 0 of that cycle and a bank still closing by
auto-precharge.

Refresh
~~~~~~~

The block keeps a refresh debt per rank and bank index (bank ``b`` of every
bank group of the rank, eight banks). With ``REFRESH.ENABLE`` set, every debt
grows by one every ``floor(T_REFI / 4)`` cycles, counted from the cycle
scheduling first begins after reset. The interval count of a rank then runs in
every cycle, also while ``CTRL.ENABLE`` is 0, and pauses only while the rank is
in self-refresh. Unlike the other converted timing values, the interval has a
14-bit field and is never clamped, so every value of the 16-bit ``T_REFI``
register (up to 65,535 tCK, an interval of 16,383 cycles) takes effect as
written. A new ``T_REFI`` applies from the next interval of each rank. A REFAB
lowers the four debts of its rank by one, and a REFSB lowers the debt of its
own rank and bank index by one. ``REFRESH.SAME_BANK`` selects the command.
While ``GEOMETRY.TWO_RANKS`` is 0, rank 1 keeps no debt and receives no command.
A rank 1 that a stop parked in self-refresh before you cleared ``TWO_RANKS``
also receives no command and stays in self-refresh (see Reset and disable),
but as for any self-refresh it keeps the debts, the same-bank round and the
interval count that it had at its SRE. They go on from its SRX after you set
``TWO_RANKS`` again, so the postponement and pull-in limits hold across its
absence. A rank that you add with a ``GEOMETRY`` write while the block is
stopped, and that no stop parked, starts with a debt of 0 in every bank index
and, in same-bank mode, a new round. Its interval count waits at its start
until scheduling resumes and then runs from the cycle of the resume.
While ``REFRESH.ENABLE`` is 0, no refresh is issued, the debts are kept and the
interval count waits at its start.

In all-bank mode (``SAME_BANK`` 0) a rank is refreshed with REFAB as soon as no
queued request targets it, while its largest debt is at least 1 or its smallest
debt is above ``-PULLIN_MAX``. In the normal case the four debts are equal, so
this is one refresh owed per interval, pulled in up to ``PULLIN_MAX`` ahead when
the rank is idle and postponed under load. When the largest debt reaches
``POSTPONE_MAX`` the refresh is forced. The block then stops activating the
rank and issuing column commands to it, closes its banks with PREAB and issues
REFAB.

In same-bank mode (``SAME_BANK`` 1) each rank and bank index is refreshed on
its own with REFSB to that index. It is refreshed as soon as no queued request
targets one of its eight banks, while its debt is above ``-PULLIN_MAX``. When
its debt reaches ``POSTPONE_MAX`` the refresh is forced. Only the eight banks of
that index are affected. No ACT, RD or WR goes to them, open ones are closed
with PRESB, and the REFSB follows. The other bank indexes of the rank and the
other rank keep serving requests, subject to ``T_REFSBRD`` after the REFSB.

With ``POSTPONE_MAX`` 0 every refresh is forced at a debt of 0, so a debt can
reach -1 whatever ``PULLIN_MAX`` is.

REFSB visits the bank indexes of a rank in rounds. A REFSB goes only to an
index that has received the fewest REFSB commands of its rank since reset, so
every index is refreshed once before any index is refreshed again. The order
within a round is free. A REFAB does not count toward the round.

Because the debts grow together, the index that a round has not reached yet
always carries the largest debt, and a forced refresh never waits for the
round. A device model may therefore check, for every populated rank and bank
index, that the refreshes issued by cycle ``T`` after scheduling first begins
(a REFAB counts once for each of the four indexes of its rank, a REFSB for its
own index) number at least ``floor(T / floor(T_REFI / 4)) - POSTPONE_MAX``.
``T`` counts every cycle, those with ``CTRL.ENABLE`` at 0 included, and leaves
out only the cycles that the rank spends in self-refresh (see Refresh in
power-down and self-refresh). The bound is guaranteed while the refresh
interval ``floor(T_REFI / 4)`` is at least ``C_refresh`` of Starved requests,
taken for the refresh mode in use, and a shorter interval voids it. At the
reset timings this asks for a ``T_REFI`` of at least 1,352 tCK in same-bank
mode and 708 tCK in all-bank mode. After a stop that lowers ``POSTPONE_MAX``,
the bound uses the value from before the stop until the refreshes that the new
value forces have issued after the SRX (see Reset and disable).

The completion bound of Response order and ``W`` of Starved requests hold
while the refresh interval ``floor(T_REFI / 4)`` is at least ``C_refresh``
plus ``C_reopen`` of Starved requests, taken for the refresh mode in use, and a
shorter interval voids them. At the reset timings this asks for a ``T_REFI`` of
at least 1,624 tCK in same-bank mode and 980 tCK in all-bank mode. A stop that
lowers ``POSTPONE_MAX`` by ``k`` can leave a rank ``k + 1`` forced refreshes to
issue back to back after its SRX, and one more for each interval that ends
while it issues them. A request that waits across them is not held to ``W``. Such a request has passed the age cap and still waits for its
column command in a cycle in which a rank of its sub-channel owes them. A rank
owes them from the write until every one of its debts is below the new
``POSTPONE_MAX``.

A rank or bank index that has no queued request when a refresh becomes owed is
refreshed as soon as the timing rules and, in same-bank mode, the round allow,
in the first row command slot that is not picked for a queued request (see Row
command slot), whatever the other rank is doing. In all-bank mode its count
therefore falls at most one behind. In same-bank mode one busy bank index can
hold the idle indexes of its rank back by up to ``POSTPONE_MAX - 1`` intervals,
because the round sends no second REFSB to an index before the busy one has had
its first, and the busy index is forced at ``POSTPONE_MAX``. Power-down and
self-refresh change these rules as the section on them describes.

``REFRESH`` is a static register, so the mode can change only while
``CTRL.ENABLE`` is 0. The debts and the round are kept across a switch. After a
switch to all-bank mode the rank is refreshed on its largest debt, so a round
left incomplete is finished by the next REFAB, which also refreshes the indexes
that the round had already reached once more. Those indexes can then be up to
one refresh further ahead than ``PULLIN_MAX``. After a switch to same-bank mode
the round goes on where it stopped.

Chipkill ECC
------------

Burst layout
~~~~~~~~~~~~

A burst is 16 beats of 40 bits. Bits ``4d + 3`` to ``4d`` of a beat belong to
device ``d`` (0 to 9). A burst is eight Reed-Solomon (10,8) codewords over
GF(2^8). Symbol ``d`` of codeword ``k`` is device ``d``'s nibble in beat ``2k``
(low nibble) and beat ``2k + 1`` (high nibble). Devices 0 to 7 carry data,
and symbol ``d`` of codeword ``k`` is line byte ``8k + d``. Line byte ``n`` is
AXI byte ``n`` of the line. Devices 8 and 9 carry the check symbols ``p0`` and
``p1``.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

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
retired device ``r`` (see Device counts and retirement). A codeword is then
clean when both syndromes are 0, corrected only when the single-error rule
locates device ``r`` (the erased symbol is restored from ``S1``), and
uncorrectable otherwise. Any
error in a device other than ``r``, alone or beside an error in ``r``, is
therefore detected as uncorrectable, and is never corrected. Localization uses
the single-error rule alone, so a line with a retired device can still localize
a second device while the line itself is uncorrectable.

Poison
~~~~~~

A poisoned line has ``alpha^k`` XORed into both check symbols of codeword
``k``, which is ``0x01`` in codeword 0, ``0x02`` in codeword 1 and so on up to
``0x80`` in codeword 7. On an otherwise clean read every codeword is
uncorrectable, because ``S2 / S1 = alpha + 1 = alpha^25`` for any scale of the
pattern and matches no single-symbol error. This holds in erasure decoding too.

The pattern changes from codeword to codeword because the syndromes do not
depend on the data. With one pattern in every codeword, 9 of the 255 error
values of each device, added to the same symbol of every codeword, turn every
codeword of a poisoned line into a correction at another device, so the line
would return OKAY with undefined data and lose its poison. With the scaled
pattern, such an error on any one device leaves at most 3 of the 8 codewords
correctable, so the line stays uncorrectable. A device fault whose error value
changes from codeword to codeword in step with the pattern can still hide the
poison, as any error in more than one symbol of a codeword can be
miscorrected. A poisoned line is written only by a read-modify-write whose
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
only corrections are at the retired device has the verdict clean, because
erasure decoding corrects it on every read. It is not written back and is not
counted or logged for its verdict. The exemption covers the verdict only, so a
re-read line whose re-read is clean in this way is still logged and counted as
a re-read (see Error log and Error counters).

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
their per-ID order. The beats of a re-read line, the rest of its burst and the
later bursts of its ID wait for the re-read, while bursts of other ports pass.
Response order would also let bursts of other IDs of the port pass, but the
block returns the read bursts of a port in the order it accepted them, so they
wait as well. A re-read never takes a request past the completion bound.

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
It does not raise the retired device's count.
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

When you lower ``SCRUB_ROWS.LAST`` below the row in progress, the first scrub
line admitted two or more cycles after the access phase of the write ends the
walk. That line is still read at the old position, the walk counts as complete,
and the next line is the first line of row 0. Lowering ``LAST`` to the row in
progress lets the walk finish that row as usual.

While ``STATUS.RUNNING`` is 1 and ``SCRUB_CTRL.INTERVAL`` is not 0, the scrubber
gains one credit every ``INTERVAL`` cycles, and it offers a line to admission
while it holds a credit. Each admitted scrub line takes one credit, so at most
``floor(T / INTERVAL)`` scrub lines are admitted in ``T`` running cycles. The
credit count stops at 65,535 credits. Writing ``INTERVAL`` to 0 stops the
scrubber and clears its credits, and the walk keeps its position.

A scrub line is admitted at the lowest priority, after every port. Once its
credits reach ``SCRUB_CTRL.PROMOTE`` (0 never promotes), the scrubber is
promoted. Its lines then take part in the first admission class with lines past
the age cap, oldest first (see Urgency and weights), and they are starved
entries in the queue. Scrub lines obey the occupancy cap and the same-line order
like any other line.

A sub-channel reads at most one line every two cycles, so the scrubber cannot
go faster than that whatever its interval. Without port traffic and with
``REFRESH.ENABLE`` clear, a walk of ``n`` lines completes within
``n * max(INTERVAL, 2) + 64`` cycles of running after the write that sets
``INTERVAL``. Refresh and port traffic take bus cycles from the scrubber and
lengthen the walk. A scrubber that falls behind its credits is promoted and
keeps its place among the oldest lines.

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

A re-read line whose re-read is clean only through erasure decoding is logged
with ``VERDICT`` 0 and ``RETRIED`` 1. Its ``LOCALIZED``, ``DEVICE``,
``CODEWORD``, ``S1`` and ``S2`` describe that re-read as decoded, so they show
the retired device and its syndromes.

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
     - Verdict of the final read (0 clean, 1 corrected, 2 uncorrectable)
   * - ``RETRIED``
     - The first read was uncorrectable and the line was re-read
   * - ``LOCALIZED``, ``DEVICE``
     - The final read localized ``DEVICE``. Without ``LOCALIZED``, ``DEVICE``
       is the device located in the reported codeword, or 0.
   * - ``CODEWORD``, ``S1``, ``S2``
     - The lowest-numbered codeword with a syndrome that is not 0, and its
       syndromes (all 0 for a final read with both syndromes 0 in every
       codeword)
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
     - Re-read lines whose re-read was clean or corrected, including a re-read
       that is clean only through erasure decoding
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
     - A region setting is refused by its check (see Regions)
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

The error registers sit at ``0x0800`` to ``0x09ff``. None of them is static.
The register reference gives their fields and reset values.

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
one, up to 1,023. Only a refresh-management command to the bank (RFMAB of its
rank or RFMSB of its bank index) lowers it, by ``RAA_DECREMENT`` and not below zero. A
``RAA_DECREMENT`` of 0 acts as 1, so a bank blocked at ``RAA.BLOCK`` always
leaves its block after the refresh-management command. An
ordinary refresh leaves it unchanged, because otherwise a row activated just
below the first threshold in every refresh interval would collect activates
without any refresh-management event.

A bank requests refresh management in every cycle in which its counter is at
or above ``RAA.MANAGE``, and it is blocked in every cycle in which its counter is
at or above ``RAA.BLOCK``. Both are levels, so refresh-management commands
follow each other until every counter concerned is below the threshold again.
For example, with ``MANAGE`` 10 and ``RAA_DECREMENT`` 4, a bank at 15 on an idle
rank receives two RFMAB and ends at 7.

No ACT goes to a blocked bank. Its open row, normally opened by the ACT that
reached ``BLOCK``, first serves the queued requests that hit it, so that those
requests always get their column commands. Once no queued request hits the open
row of any blocked bank of the rank (in same-bank mode, of any blocked bank of
the bank index), the rank or index has a blocked refresh-management request,
which the rules below and the slot order serve ahead of ordinary traffic.
The request is raised at once, whatever the hits, while the oldest starved
request (see Starved requests) waits for an ACT to a blocked bank of the rank
or index, because those hits can wait on that request.

In all-bank mode, while a bank of a rank requests refresh management, the block
issues RFMAB to the rank as soon as no queued request targets it. For a blocked
request, the block stops issuing to the rank, closes it and issues RFMAB.

In same-bank mode the block uses RFMSB to the bank index of the bank instead,
and RFMSB lowers the counters of all eight banks of that index in the rank.
While a bank requests refresh management, RFMSB is issued as soon as no queued
request targets a bank of that index in the rank, after a PRESB if one of them
is open. For a blocked request, no ACT, RD or WR goes to the banks of its index
in the rank, open ones are closed with PRESB, and RFMSB follows. The rest of the
rank keeps working, subject to ``T_REFSBRD`` after the RFMSB.

In both modes no row receives more than ``RAA.BLOCK`` activates between two
refresh-management commands to its bank. A threshold of 0 turns its function
off, which is the reset value. Neither RFMAB nor RFMSB lowers a refresh debt,
and a mode switch lowers no counter. ``GEOMETRY.TWO_RANKS`` changes no counter
either. While it is 0, no bank of rank 1 requests refresh management or is
blocked, and when you set it again, the counters of rank 1 go on from the
values they had.

Each bank group also has an activation limiter. It counts the ACTs of the bank
group in sub-windows of ``HAMMER_WINDOW.SUB_CYCLES`` cycles and admits an ACT
only while the count of the current and the last eight sub-windows is below
``HAMMER_LIMIT.ACTS``. An ACT counts in the sub-window of the cycle in which it
issues, also in the last cycle of a sub-window. The first sub-window starts in
the cycle scheduling begins or resumes. A value of 0 in either register turns
the limiter off.
The limiter works independently of the four-activate window. Its sub-window
timer stops while an ALERT replay freezes the timing counters, so a replayed
activate counts in the sub-window of its original.

Row command slot
~~~~~~~~~~~~~~~~

Refresh, refresh management, power commands, run-time MRW and ordinary
traffic share the row command slot of a sub-channel. In every cycle the slot
takes the first of these that has a command ready, across both ranks:

#. a power command (PDE, PDX, SRE or SRX, with the PREAB before an entry) or a
   run-time MRW with its PREAB, for a rank that the power unit has taken,
#. a forced refresh of either rank, with its PREAB or PRESB,
#. a blocked refresh-management request of either rank, with its PREAB or
   PRESB,
#. ACT and PRE for queued requests,
#. owed and pulled-in refreshes and refresh management of idle banks, in
   otherwise empty slots,
#. PRE of an open bank with no queued request (see Closing idle rows), in
   otherwise empty slots.

The ACT or PRE of a queued request is picked one cycle before it is shown. The
pick is dropped when, in the cycle of the pick, the request's bank takes a PRE,
a PRESB of its bank index, a RD or a WR. The slot then stays empty for that
cycle, and neither the early ACT of a newly admitted line, an owed or
pulled-in refresh or refresh management, nor the PRE of an idle bank takes it.
A column command is withheld for one cycle in the same way when the row command
shown in the cycle of its pick closes its bank. Neither case holds back the oldest starved request longer
than the rules of Starved requests allow, because its own pick is dropped only
in cycles in which its command could not issue in any case.

No refresh or refresh-management command goes to a rank that the power unit
has taken. It takes a rank for an entry once the rank's target state is
power-down or self-refresh and the entry conditions of Entry and exit hold, for
an exit once an exit condition arises, and for a run-time MRW when that MRW is
next, and it gives the rank back after the exit or the MRW or when it gives up
the entry. The unit works on one rank of a sub-channel at a time (see Entry and
exit), so it takes an idle rank when its idle count reaches ``PD_IDLE`` (or
``SR_IDLE`` when ``PD_IDLE`` is 0) or, if it is busy with the other rank then,
when it is free again. An idle rank therefore pulls in refreshes only until it
is taken, and then enters with the debt it has. A refresh chosen just before
can still issue up to 4 cycles after the count reaches the timer or the unit
becomes free, not counting the frozen cycles of an ALERT replay, and the entry
command waits for it. A refresh that becomes owed before the entry command
issues makes the block give up the entry. A refresh
that becomes forced on a rank while a run-time MRW waits for it issues after
the MRW.

A forced refresh therefore outranks a blocked refresh-management request, which
outranks a write batch. While a refresh is forced or a refresh-management
request is blocked, on either rank, a write batch ends at once when a read of
the sub-channel waits in its queue, and no write batch starts while one waits.
A read that the full queue has not admitted yet does not count. Column commands
to the banks concerned have stopped already. Between two requests of the same
class the order is free.

Power-down and self-refresh
---------------------------

Each rank of each sub-channel enters and leaves power-down and self-refresh on
its own, driven by an idle count and the two timers ``PD_IDLE`` and ``SR_IDLE``
(controller cycles, shared by every rank). A timer of 0 turns its state off.
Both reset to 0, so power management is off after reset.

Idle count
~~~~~~~~~~

The idle count of a rank is 0 in every cycle in which the block is not
scheduling, in which a queue entry of the sub-channel targets the rank, or in
which a run-time MRW to the rank is waiting. In every other cycle it rises by
one, up to ``2^24 - 1``. A queue entry targets its rank from its admission until
it is freed, so the count is 0 in every cycle in which the block issues ACT, RD
or WR to the rank. The count keeps running in power-down and self-refresh and
through a wake-up for refresh.

The rank's target state is self-refresh when ``SR_IDLE`` is not 0 and the count
has reached ``SR_IDLE``, otherwise power-down when ``PD_IDLE`` is not 0 and the
count has reached ``PD_IDLE``, and otherwise active.

Entry and exit
~~~~~~~~~~~~~~

An active rank whose target is power-down or self-refresh enters it when it also
owes no refresh and none of its banks has a refresh-management request or a
blocked activate. In all-bank mode a rank owes a refresh while its largest debt
is 1 or more, and in same-bank mode while the debt of one of its bank indexes
has reached ``POSTPONE_MAX``. The block then stops
scheduling the rank and issues, in this order:

#. PREAB, when a bank of the rank is open,
#. PDE, or SRE when the target is self-refresh.

A rank in power-down whose target becomes self-refresh leaves with PDX and then
issues SRE. When a request for the rank arrives before the entry command has
issued, the block gives up the entry and schedules the request. The entry
command issues at most 8 cycles after the last timing rule that holds it back
allows it.

A rank leaves power-down with PDX when any of these holds:

* its idle count is 0 (a request is queued for it),
* its target is no longer power-down (a timer was written),
* it owes a refresh, or one of its banks has a refresh-management request,
* a run-time MRW for it is waiting.

A rank leaves self-refresh with SRX when its idle count is 0, when its target is
no longer self-refresh or when a run-time MRW for it is waiting. The exit command
issues at most 4 cycles after the condition arises and the minimum time in the
state allows it. The block works on the power state of one rank of a
sub-channel at a time. An entry or a run-time MRW that still waits for a timing
rule steps aside when the other rank needs an exit, and each bound grows by at
most 10 cycles for every power command or MRW that the block issues to the
other rank first. Both bounds leave out the cycles of a replay freeze (see
Clear word and replay). Between the entry and the exit command the block issues
no other command to the rank. Commands to the other rank and the other
sub-channel go on as usual.

The timing rules table gives every distance that these commands keep. In short,
PDE and SRE follow the last command of the rank by the rules of a refresh (every
bank closed for ``T_RP``, ``T_RFC`` after REFAB, ``T_RFCSB`` after REFSB,
``T_RFM`` after RFMAB and ``T_RFMSB`` after RFMSB), PDX follows PDE by
``max(T_PD, T_CPDED)``, SRX follows SRE by ``max(T_CKSRE + T_CKSRX, T_CPDED)``,
and the first command after PDX or SRX comes ``T_XP`` or ``T_XS`` later. A
read that wakes a rank therefore waits about 3 cycles plus ``cdiv(T_XP)`` more
than an idle read from power-down, and 3 cycles plus ``cdiv(T_XS)`` more from
self-refresh. A request that is admitted in the cycle the entry command issues
waits for the exit and is never issued before it.

``POWER_STATUS`` gives the state of each rank. It changes in the cycle after the
entry or exit command issues.

Refresh in power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In power-down the refresh debts of the rank grow as usual. When the rank owes a
refresh, it is woken with PDX and refreshed, in same-bank mode as a forced
refresh of that bank index. It enters power-down again as soon as the entry
conditions hold, which is normally right after the refresh, because the wake-up
does not clear its idle count.

In self-refresh the DRAM refreshes itself. Each rank has its own interval
count, which stops at its SRE and continues from the same value at its SRX. The
time in self-refresh therefore adds nothing to the debt, and the interval that
was running at SRE ends once its remaining cycles have passed after SRX. Each
stay may shift the intervals that follow by up to 2 cycles either way. A power
command that a replay sends again counts from its first showing, so a replayed
SRE or SRX can shift the intervals that follow by up to ``S`` cycles more (see
Clear word and replay). The debt
at SRE, including refreshes pulled in ahead (a negative debt), is carried
unchanged to SRX, so the postponement limit holds across self-refresh as DDR5
requires. The refresh-management counts of the banks are kept. A device model
may check, for each rank, that the refreshes issued by cycle ``T`` are at least
the number of intervals that the rank's count has completed by then, minus
``POSTPONE_MAX``.

Reset and disable
~~~~~~~~~~~~~~~~~

A reset of the block drives ``dfi_reset_n`` low, which resets the DRAM, so a
rank in power-down or self-refresh leaves that state with its contents lost.
After reset every rank is active. An access that arrives in the first cycle
after reset is held until scheduling begins and is then served normally.

Static registers, the timing registers among them, can change only while
``CTRL.ENABLE`` is 0. The block therefore times no DRAM command while you
change them, and it keeps the data safe in self-refresh instead. When you
clear ``ENABLE`` after scheduling has begun, the block stops scheduling queued
requests and brings every populated rank into self-refresh:

#. commands already chosen issue,
#. forced refreshes are served as usual, and so is refresh management for
   every blocked bank, without waiting for the row hits of its open row,
#. each rank in power-down leaves it with PDX,
#. a run-time MRW that still waits issues, before the SRE of its rank,
#. each rank is closed with PREAB when a bank of it is open, and SRE follows.

These commands keep every rule of the timing table with the register values
from before the stop. A rank already in self-refresh stays there. The debt at
SRE is carried as for any self-refresh, so the time that the rank then spends
in self-refresh adds nothing to it.

``STATUS.STOPPING`` is 1 from the write that clears ``ENABLE`` until every
populated rank of both sub-channels is in self-refresh, and a static register
refuses writes while it is 1 (see Registers). Poll it until it reads 0 before
you write a static register. Clearing ``ENABLE`` before scheduling has begun
issues nothing, and ``STOPPING`` is then 1 for one cycle.

While the block is stopped it issues no DRAM command. No rank leaves
self-refresh, whatever you write, and queued and newly accepted requests wait.
When you set ``ENABLE`` again, scheduling resumes and every populated rank in
self-refresh leaves it with SRX, because its idle count starts again from 0. The
SRX and everything after it use the registers as you left them, and the first
command to the rank keeps ``T_XS`` after its SRX. A refresh that the new
``REFRESH.POSTPONE_MAX`` makes forced is issued after the SRX.

When you clear ``GEOMETRY.TWO_RANKS`` while the block is stopped, rank 1 stays
in self-refresh and receives no SRX at the resume. It leaves self-refresh with
SRX at the first resume after you set ``TWO_RANKS`` again, like any parked
rank. Every access to rank 1 must have completed before you clear ``ENABLE``
for that write, because a request still queued for rank 1 is not served while
``TWO_RANKS`` is 0. A rank that you add while the block is stopped was never
parked, so it is active at the resume and receives no SRX.

Run-time mode-register writes
-----------------------------

While scheduling, you change a mode register by writing ``MRW_CMD``. Its bits 28
to 0 have the format of an MRW entry of the command list. For each selected
rank, rank 0 first, and each selected sub-channel, the block stops scheduling
the rank, waits for the commands already chosen to issue, issues PDX or SRX when
the rank is in power-down or self-refresh, issues PREAB when a bank of it is
open, and then issues the MRW. Scheduling of the rank resumes after the MRW,
with the MRW rows of the timing rules. The other rank is scheduled throughout.
``MRW_STATUS.BUSY`` is 1 from the write until the last MRW of the command has
issued.

A write to ``MRW_CMD`` is refused with ``PSLVERR`` and has no effect when
``MRW_STATUS.BUSY`` or ``INIT_STATUS.BUSY`` is 1, when the block is not
scheduling, when no rank or no sub-channel is selected, or when rank 1 is
selected while ``GEOMETRY.TWO_RANKS`` is 0.

Performance counters
--------------------

The block counts events per sub-channel and per port in 48-bit counters. A
counter that rises by one every cycle wraps after five days at 600 MHz, and
``LAT_SUM``, which rises by up to the number of outstanding read bursts per
cycle, after more than an hour. Every counter is 0 after reset.

You read a counter through its snapshot. Writing ``PERF_CTRL`` with
``SNAPSHOT`` set copies every counter into its snapshot in one cycle, and the
``_LO`` (bits 31 to 0) and ``_HI`` (bits 47 to 32) registers of a counter read
that copy. The snapshot of all counters is therefore consistent, and you can
read it at leisure while the counters run on. An event that reaches the DFI or
an AXI port up to 8 cycles before the write's access phase may fall after the
copy. This holds while ``STATUS.IDLE`` is 1 too, because refresh, refresh
management and power commands still issue in an idle block.

Setting ``PERF_CTRL.FREEZE`` stops every counter and clearing it lets them run.
Writing ``PERF_CTRL`` with ``CLEAR`` set sets every counter to 0. The snapshots
keep their values until the next ``SNAPSHOT``. A write with both ``CLEAR`` and
``SNAPSHOT`` set copies the values from before the clear. ``CYCLES`` counts
every cycle in which the counters are not frozen. The 8-cycle window of
``SNAPSHOT`` holds for ``CLEAR`` and ``FREEZE`` too, so an event up to 8 cycles
before the write's access phase may be counted after the clear or the change
of ``FREEZE``.

Sub-channel counters
~~~~~~~~~~~~~~~~~~~~

Counter ``k`` of sub-channel ``n`` (0 for A, 1 for B) is at
``0x0c80 + 0x80 * n + 8 * k`` (``_LO``) and 4 bytes above (``_HI``). A command
counts once, in the cycle it issues.

.. list-table::
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - ``RD``
     - RD commands
   * - 1
     - ``WR``
     - WR commands
   * - 2
     - ``ACT``
     - ACT commands
   * - 3
     - ``PRE``
     - PRE, PRESB and PREAB commands, one each
   * - 4
     - ``ROW_HIT``
     - RD and WR that are not the first column command to their bank since its
       ACT
   * - 5
     - ``ROW_MISS``
     - RD and WR that are the first column command to their bank since its ACT
   * - 6
     - ``TURN``
     - RD after a WR and WR after an RD, comparing each column command with the
       one before it on the sub-channel
   * - 7
     - ``REFAB``
     - REFAB commands
   * - 8
     - ``REFSB``
     - REFSB commands
   * - 9
     - ``RFM``
     - RFMAB and RFMSB commands
   * - 10
     - ``LIMIT``
     - Cycles in which the activation limiter blocks at least one bank group of
       the sub-channel
   * - 11
     - ``REPLAY``
     - ALERT replays started, counted on both sub-channels in the cycle of the
       clear word
   * - 12
     - ``DATA_PHASES``
     - Phases in which ``dfi_wrdata_en`` or ``dfi_rddata_en`` is high, so the
       data-bus utilization over ``c`` cycles is this count divided by ``4c``
   * - 13
     - ``PD_CYCLES``
     - For each rank, the cycles from its PDE to its PDX, counting the PDX
       cycle and not the PDE cycle. A PDE or PDX that a replay sends again
       counts from its first showing.
   * - 14
     - ``SR_CYCLES``
     - The same for SRE and SRX
   * - 15
     - ``MRW``
     - MRW commands, from the command list and from ``MRW_CMD``

``ROW_HIT`` plus ``ROW_MISS`` equals ``RD`` plus ``WR``. ``TURN`` counts a
column command only when there was one before it since reset, and ``CLEAR``
does not forget that last command.

Port counters
~~~~~~~~~~~~~

The counters of port ``p`` start at ``0x0d80 + 0x20 * p``.

.. list-table::
   :header-rows: 1

   * - Register
     - Counts
   * - ``RD_LINES``
     - Lines of the port admitted to a sub-channel queue as reads. Once the
       block is idle, this is the number of 64-byte lines that the port's read
       bursts with a memory access touch.
   * - ``WR_LINES``
     - Lines of the port admitted as writes, full or partial
   * - ``LAT_SUM``
     - The sum, over the read bursts of the port, of the cycles from the cycle
       its AR is accepted to the cycle its first R beat is accepted. Each
       cycle adds the number of read bursts accepted by then whose first beat
       has not been accepted before it, so a burst counts while the counter
       runs.
   * - ``LAT_MAX``
     - The largest such latency of a burst whose first R beat was accepted
       while the counter ran, saturating at 65,535 cycles. First beats are
       paired with ARs in the order the port accepted them, which is the order
       in which the block returns read bursts (see Re-read).

Every accepted read burst counts, including those answered with SLVERR or
DECERR. The average idle read latency of a port is ``LAT_SUM`` divided by its
number of read bursts, which software knows.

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

ALERT detection
~~~~~~~~~~~~~~~

The block acts on each falling edge of ``dfi_alert_n``, which is a phase on
which it is low after a phase on which it was high. For phase 0 the phase before
is phase 3 of the previous cycle, and in the first cycle after reset the phase
before counts as high. Further low phases are ignored until the signal has been
high again. The block ignores an edge in any cycle before the one in which it
shows its first DFI command after reset, and does not count it in
``REPLAY_ALERTS``, because no command can be at fault. It acts on an edge in
any phase of that cycle and after it. The block registers ``dfi_alert_n`` at its input, so it
sees an edge in the cycle after the edge's own cycle. In the rest of this
section, ``A`` is that later cycle and ``pA`` is the edge's phase. The bad phase
is tCK ``4(A - 1) + pA - L``, and ``cB`` is its cycle.

``L`` can be programmed from 1 to 64 tCK. A value of 0 acts as 1, and a value
above 64 acts as 64. The block stops in the cycle after ``A``. From cycle
``A + 1`` every DFI command phase of both sub-channels carries NOP until the
clear word, so the commands that the schedulers issue in cycle ``A + 1`` are
not shown. The schedulers are frozen from cycle ``A + 2``.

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
``3 + ceil(107 / 4) = 30`` cycles after the falling edge, within the
specification's limit of 64 cycles, and only NOP is shown between the clear
word and it. The schedulers resume after
the replay. The command that they would have issued in cycle ``A + 2`` appears
in cycle ``A + 2 + S``, and no new command follows it in the next cycle, because
the choices made while frozen are dropped. ACT and PRE for queued requests,
and the PRE of an idle bank, resume one cycle after the other commands, in
cycle ``A + 5 + S`` at the earliest. The timing counters of both
sub-channels are frozen for exactly ``S`` cycles, so a rule that held for an
original command also holds for its copy. Refresh interval counters keep running
during the replay. The bounds on power entry and exit in Entry and exit, and
"as soon as" in Refresh and Row-hammer management, count only cycles outside
cycles ``A + 1`` to ``A + 3 + S``. The power unit issues nothing in these
cycles, which are the frozen cycles, the cycle before them and the two after
them. A power command or run-time MRW that it chose before them and that has
not issued appears no earlier than cycle ``A + 4 + S``, and the rank's next
command keeps the timing rules from the cycle in which it appears.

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
``K = max(floor((L + 3) / 4) + 3, floor(CWL / 4))``, unless an ALERT discards it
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
cycle, and a new ALERT is counted and judged in the cycle after its own ``A``.
An ALERT whose own ``A`` is cycle ``A + S + K`` or earlier therefore counts as
consecutive, including an ALERT on a replayed command, and one whose own ``A``
is cycle ``A + 1 + S + K`` or later starts a new count.

An ALERT during a replay starts a new one. Its bad phase is found as above, and
its window holds every replayed command at or after the bad phase together
with every command of the old window that has not yet appeared again. The new
clear word follows in cycle ``A + 2`` of the new ALERT, and the new shift
applies to both the old window's remaining commands and everything after them.

Failed replay
~~~~~~~~~~~~~

An ALERT fails the replay when ``REPLAY_STATUS.CONSECUTIVE + 1``, as the count
reads in cycle ``A + 1``, is at least ``REPLAY_CFG.ALERT_LIMIT``. The DFI shows
no clear word and no replayed command. Until the next reset:

* every DFI command phase carries NOP from cycle ``A + 1``,
* the data enables of commands shown up to cycle ``A`` still appear as
  scheduled, and no other data enable is raised,
* read data on the DFI is ignored from cycle ``A + 1``,
* ``REPLAY_STATUS.FAILED`` reads 1 and ``INT_STATUS.REPLAY_FAIL`` is set in
  cycle ``A + 2``.

The discarded commands of the failing ALERT are still taken again in order,
with the freeze and the shift of a replay, but none of them is shown. This
completes every request that they belong to. The queues then keep draining at
full rate, so every request held anywhere in the block (in the AR and AW
queues, the staging buffers or the transaction queues) completes, and so does
every request accepted later. Once ``FAILED`` is 1, every R beat and every B
that a port presents carries SLVERR, and R data is 0. A beat already presented
when ``FAILED`` is set completes unchanged. Responses keep the per-ID order of
Response order. Every unacknowledged command is
completed this way, even one that may have reached the DRAM.

A read completed by a failed replay is a final error. The line is not read
again, and it is neither counted as an uncorrectable error nor logged (see
Actions).

Replay registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Offset
     - Use
   * - ``REPLAY_CFG`` (static)
     - ``0x0600``
     - The ALERT latency ``L`` in tCK (``ALERT_LATENCY``) and the number of
       consecutive ALERTs at which the replay fails (``ALERT_LIMIT``, where 0
       acts as 1)
   * - ``REPLAY_CLEAR`` (static)
     - ``0x0604``
     - Control word address (``ADDR``) and data (``DATA``) of the clear word
   * - ``REPLAY_STATUS``
     - ``0x0608``
     - ``FAILED``, ``CONSECUTIVE`` and ``ACTIVE``, which is 1 from an ALERT
       until its replay is complete
   * - ``REPLAY_ALERTS``
     - ``0x060c``
     - ALERT falling edges acted on, saturating
   * - ``REPLAY_COMMANDS``
     - ``0x0610``
     - Replayed commands of both sub-channels, saturating

The counters and the status are read-only and are cleared only by reset. The
register reference gives their fields and reset values. Any other address of
the window ``0x0600`` to ``0x07ff`` is unmapped.

Registers
---------

The register reference (chapter Registers of this user guide) lists every
register, field, reset value and access. It is generated from the register
description.

* Registers marked static (timing, geometry, refresh, region, fold, row-hammer
  thresholds and limiter, ``REPLAY_CFG`` and ``REPLAY_CLEAR``) can be written
  only while ``CTRL.ENABLE`` and ``STATUS.STOPPING`` are 0. A write to them
  while either is 1 is refused with ``PSLVERR`` and has no effect. An accepted
  write to a static register changes only the fields in its strobed byte lanes.
* An access to an unmapped address is refused with ``PSLVERR``, and a read of
  one returns 0. An address that is not a multiple of 4 is unmapped.
* A non-secure write (PPROT[1] = 1) to a register marked secure, and a write to
  a register that a firewall lock holds, are refused with ``PSLVERR`` and have
  no effect (see Secure registers and Locks).
* A write that sets ``CTRL.ENABLE`` while ``STATUS.DIV_BUSY`` is 1 is refused
  with ``PSLVERR``.
* The block takes ``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` in the setup
  phase, together with ``paddr``, because APB4 holds them stable through the
  access phase.
* Writes honour ``pstrb``, as APB4 requires. The Byte strobes section of the
  register reference gives the lanes that a write must strobe to change a
  field, and to make a trigger, a write-one-to-clear bit or a register whose
  write starts an action (``REGIONn_CFG``, ``RETIRE``, ``MRW_CMD``) act.
* A converted timing value that does not fit its 10-bit cycle field is clamped
  to 1023 cycles. The refresh interval ``floor(T_REFI / 4)`` is the exception,
  with a 14-bit field (see Refresh).
* Fields marked wo are triggers. Writing 1 acts once, and they read as 0.
* The initialization sequencer, the run-time MRW register and ``RETIRE``
  refuse the accesses that their sections list.

Conflicts
---------

The table lists where two requests or events can meet on one address or
resource, and what happens.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Two ports write one line in the same cycle
     - The sub-channel admits one per cycle, in the order set by Urgency and
       weights. Every later access sees the write admitted last.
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
       second admission stage. A younger read therefore never returns stale
       data.
   * - A refresh becomes due during a write batch
     - A forced refresh or a blocked refresh-management request, on either
       rank, ends the batch when a read of the sub-channel is queued. An owed
       refresh waits for idle banks.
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
   * - A request for a rank arrives while it enters power-down or self-refresh
     - Before the entry command, the entry is given up. From the cycle of the
       entry command on, the request waits for the exit and its timing.
   * - A refresh falls due in power-down
     - The rank leaves power-down and is refreshed, then enters again.
   * - A refresh interval ends in self-refresh
     - Nothing is owed for it, and the debt from before SRE is kept.
   * - ``CTRL.ENABLE`` is cleared while requests are queued
     - The requests wait, every rank enters self-refresh, and the requests are
       served after ``ENABLE`` is set again and their rank has left
       self-refresh.
   * - A run-time MRW meets queued requests for its rank
     - The MRW issues after the commands already chosen, and the requests
       follow it. The order against requests admitted while it waits is the
       MRW first.
   * - Two run-time MRWs or an MRW during the command list
     - The second write is refused.
   * - A firewall commit while bursts of the port are in flight
     - Each burst keeps the verdict of the setting in force in the cycle after
       its address handshake, and ``SETTLED`` shows when the older ones are done.
   * - A read and a write to one page are accepted by one port across a commit
     - Each is checked on its own handshake, so one can be served and the other
       refused.
   * - Refusals of several ports reach the record in one cycle
     - The lowest port is recorded, a read before a write, and ``OVERFLOW`` is
       set.
   * - A refusal meets a write to ``FW_CLEAR`` or to ``FW_INT_STATUS``
     - The refusal is applied after the clear.
