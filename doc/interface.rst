Quezon-DMC interface specification
==================================

Quezon-DMC is a DDR5 memory controller for x8 registered DIMMs. You connect an
AXI4 host port, an APB register port and one DFI-style command-level PHY
interface per 40-bit subchannel. Each subchannel carries 32 data bits and 8
check bits per beat, from five x8 devices per rank. Host requests are split
into 64-byte lines, mapped to a subchannel, rank, bank group, bank, row and
column, queued, scheduled under the programmed DRAM timings and checked by a
(40,32) SECDED code on the way back.

This document specifies what you see at the ports and registers. It is the
reference for the testbench and the reference model. Where the RTL does not
meet a rule yet, the known-issues list of the README says so. The rule is
still part of the specification.

Builds
------

One top-level module, ``qz_dmc``, carries both builds as parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Meaning
   * - ``NUM_SUBCH``
     - 2
     - 1
     - Subchannels, each with its own PHY interface
   * - ``NUM_RANKS``
     - 2
     - 1
     - Ranks per subchannel
   * - ``AXI_DATA_W``
     - 512
     - 256
     - AXI data width in bits
   * - ``AXI_ID_W``
     - 6
     - 6
     - AXI ID width in bits
   * - Capacity
     - 32 GiB
     - 8 GiB
     - Addressable data, 8 GiB per rank and subchannel
   * - Peak data rate
     - 20.48 GB/s
     - 10.24 GB/s
     - One 64-byte line per two cycles per subchannel

No other combination of parameter values is supported. The AXI address is 40
bits wide in both builds.

There is one clock, ``i_clk`` (320 MHz in the reference flow). The DRAM command
clock runs at four times that rate (1280 MHz, DDR5-2560), so a controller cycle
holds four command phases and eight data beats per subchannel. A BL16 burst
occupies the data bus of its subchannel for two cycles.

Ports
-----

Every port is sampled or driven on the rising edge of ``i_clk``. Ports marked
*per subchannel* are packed arrays with ``NUM_SUBCH`` elements, element ``s``
belonging to subchannel ``s``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset of the whole block, APB included
   * - ``i_axi_aw*``
     - in
     - AXI4
     - ``awvalid``, ``awid``, ``awaddr``, ``awlen[7:0]``, ``awsize[2:0]``,
       ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``, ``awprot[2:0]``,
       ``awqos[3:0]``, ``awuser[0:0]``
   * - ``o_axi_awready``
     - out
     - 1
     -
   * - ``i_axi_w*``
     - in
     - AXI4
     - ``wvalid``, ``wdata``, ``wstrb``, ``wlast``
   * - ``o_axi_wready``
     - out
     - 1
     -
   * - ``o_axi_b*``
     - out
     - AXI4
     - ``bvalid``, ``bid``, ``bresp[1:0]``
   * - ``i_axi_bready``
     - in
     - 1
     -
   * - ``i_axi_ar*``
     - in
     - AXI4
     - ``arvalid``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
       ``arburst``, ``arlock``, ``arcache``, ``arprot``, ``arqos``
   * - ``o_axi_arready``
     - out
     - 1
     -
   * - ``o_axi_r*``
     - out
     - AXI4
     - ``rvalid``, ``rid``, ``rdata``, ``rresp[1:0]``, ``rlast``,
       ``ruser[0:0]``
   * - ``i_axi_rready``
     - in
     - 1
     -
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB control
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte address, bits [1:0] ignored
   * - ``i_apb_pwdata``
     - in
     - 32
     -
   * - ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 1 each
     -
   * - ``o_apb_prdata``
     - out
     - 32
     -
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``INT_STATUS & INT_ENABLE`` not zero
   * - ``i_adr_req``
     - in
     - 1
     - Asynchronous ADR request, synchronized inside
   * - ``o_adr_done``
     - out
     - 1
     - Every write accepted since the last reset is in DRAM, and every rank
       that the controller has brought out of self-refresh since the last
       reset is in self-refresh
   * - ``i_phy_init_done``
     - in
     - 1
     - The PHY has initialized the DRAM (or found it in self-refresh)
   * - ``o_phy_row_valid``
     - out
     - 1 per subchannel
     - A row command is placed in phase 0 of this cycle
   * - ``o_phy_row_cmd``
     - out
     - 4 per subchannel
     - Row command code, see `Row commands`_
   * - ``o_phy_row_rank``, ``o_phy_row_bg``, ``o_phy_row_bank``, ``o_phy_row_row``
     - out
     - 1, 3, 2, 16 per subchannel
     - Row command fields
   * - ``o_phy_col_valid``
     - out
     - 1 per subchannel
     - A column command is placed in phase 2 of this cycle
   * - ``o_phy_col_wr``
     - out
     - 1 per subchannel
     - 1 for WR, 0 for RD
   * - ``o_phy_col_ap``
     - out
     - 1 per subchannel
     - Auto-precharge
   * - ``o_phy_col_rank``, ``o_phy_col_bg``, ``o_phy_col_bank``, ``o_phy_col_col``
     - out
     - 1, 3, 2, 6 per subchannel
     - Column command fields. ``col`` is the burst column, device column
       address bits [9:4].
   * - ``o_phy_wrdata_valid``
     - out
     - 1 per subchannel
     - Write data valid
   * - ``o_phy_wrdata``
     - out
     - 320 per subchannel
     - Eight 40-bit beats
   * - ``i_phy_rddata_valid``
     - in
     - 1 per subchannel
     - Read data valid
   * - ``i_phy_rddata``
     - in
     - 320 per subchannel
     - Eight 40-bit beats

In the small build the rank fields are always 0.

Reset, enable and start-up
--------------------------

``i_rst_n`` resets the whole block, registers included, and a single cycle
with it low is enough. There is no second clock or reset domain. The only
asynchronous input, ``i_adr_req``, passes a two-flop synchronizer, so it takes
effect two or three cycles after it changes.

While ``i_rst_n`` is low, ``o_axi_awready``, ``o_axi_wready``,
``o_axi_arready``, ``o_axi_bvalid``, ``o_axi_rvalid``, ``o_apb_pready``,
``o_apb_pslverr``,
``o_phy_row_valid``, ``o_phy_col_valid``, ``o_phy_wrdata_valid`` and
``o_adr_done`` are low. APB accepts accesses from the first cycle after reset
ends. The AXI readies stay low until the controller runs.

You start the controller as follows:

1. Program the timing and configuration registers while ``CTRL.ENABLE`` is 0.
2. Write ``CTRL`` with ``ENABLE`` set and ``START_MODE`` chosen. The write
   gets ``PSLVERR`` and the controller stays disabled if ``T_WTR_S``,
   ``T_WTR_L`` or ``T_WR`` is too short for ``T_WL`` (see Timing registers).
3. The controller waits for ``i_phy_init_done``.
4. In the initialize mode (``START_MODE`` 0) the PHY has initialized the DRAM
   and every bank is closed. The controller runs at once.
5. In the resume mode (``START_MODE`` 1) the ranks are in self-refresh from an
   earlier ADR. The controller issues SRX to each rank, waits ``T_XS`` and then
   runs. This is how you read back the journal after a power loss. A reset
   that came in the middle of an ADR's SRE sequence can leave some ranks out
   of self-refresh. Name them in ``CTRL.AWAKE_RANKS`` and they get no SRX.
6. ``STATUS.RUNNING`` is set and the AXI readies may rise.

``START_MODE`` and ``AWAKE_RANKS`` act only at the enable that first starts
the controller after a reset. An enable after a disable continues with the
banks and ranks as they are.

An access can be presented in the first cycle after ``STATUS.RUNNING`` is set
and is served normally.

Read data that arrives on ``i_phy_rddata_valid`` while no read is outstanding
is dropped, together with the second cycle of its burst, and logged as stray
read data. This removes data of reads that were in flight when a reset came.
A second data cycle whose first cycle came during the reset is dropped alone
and may or may not give a record.

Clearing ``CTRL.ENABLE`` stops the acceptance of new AXI requests:
``o_axi_awready`` and ``o_axi_arready`` fall in the next cycle, and
``o_axi_wready`` stays available only for the W beats of writes whose AW was
already accepted. Requests already accepted complete, and ``STATUS.IDLE``
tells you when they have. Refresh continues, and so do the isolations, sweeps
and neighbor refreshes already requested. ``STATUS.ISOLATING`` and
``STATUS.RH_SWEEP`` show the first two, and no bit shows a neighbor refresh.
Once ``STATUS.IDLE`` reads 1 you can rewrite every timing register but
``T_WL`` while these run, with values that the DRAM meets, because their
later commands are timed by the new values. A wait that is running when its
register is rewritten may end by the old or the new value. ``T_WL`` places
the write data of every WR, and an isolation writes its line back, so rewrite
``T_WL`` only after a ``STATUS`` read that shows ``IDLE`` 1 and ``ISOLATING`` 0.

A reset in mid-traffic loses every queued request and every response not yet
handed over. The DRAM keeps its contents, except that a line whose WR was
issued in the last ``T_WL + 1`` cycles before the reset is undefined, because
the WR reached the DRAM without all of its data. The DRAM must be initialized
by the PHY, or be in self-refresh, before the next enable. A reset also
clears ``DEV_MARK``. As after a power loss, write the saved marks back before
the enable, or read again a line that returned poison before its rank was
marked.

AXI behaviour
-------------

Write channel
~~~~~~~~~~~~~

AW and W are taken in order. Every burst type (INCR, WRAP and FIXED) and every
transfer size up to the data width is supported, with any ``awlen`` that AXI4
allows for the type. A narrow beat uses the byte lanes that its address
selects. Bytes whose ``wstrb`` bit is 0 are not written. An ``awsize`` wider
than the data bus is treated as the bus width. A burst that crosses a 4 KiB
boundary, which AXI forbids, wraps within its 4 KiB page. A line whose strobes
are all 0 is not sent to a write queue but still counts for the B.

Beats that fall in one 64-byte line are combined into one line write with a
64-bit byte strobe, and the lines of a write enter the write queue of their
subchannel in AW order. Within one burst a later beat wins over an earlier beat
in the same byte (this matters for FIXED bursts). The large build accepts one
W beat, so one line, per cycle.

B responses are returned in AW order, which is stricter than per-ID order. A B
is sent once every line of its write has entered a write queue. From that
cycle on, every read accepted by ``o_axi_arready`` returns the written data or
newer data.

A write whose first byte address, or any line of which, is at or above the
capacity (``CAPACITY`` register) gets ``BRESP`` DECERR and writes nothing. Its
W beats are still consumed. Exclusive writes (``awlock`` set) are treated as
normal writes and answered OKAY. ``awcache``, ``awprot`` and ``awqos`` are
ignored.

Persistent window and fences
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line is persistent when ``PERSIST_BASE <= addr[39:12] < PERSIST_LIMIT``. A
write is persistent when any of its lines is. Every accepted write, persistent
or not, is drained to DRAM by an ADR, so the window does not change which data
survives. ``PERSIST_COUNT`` counts every line write with a nonzero strobe of a
persistent write, so a line that one burst writes twice counts twice.

An AW with ``awuser[0]`` set is a fence. Its W beats (``awlen + 1`` of them)
are consumed and discarded and nothing is written. Its B (OKAY) is sent once
every persistent write accepted before it has entered a write queue. Because
lines enter the queues in AW order, this happens when the fence reaches the
head of the write path, and the fence B keeps its place in the AW order of B
responses.

Read channel
~~~~~~~~~~~~

Each AR burst is split into line requests, one per cycle. Every beat of a
FIXED read is its own line request. R data of one ID is
returned in AR order. Bursts of different IDs may interleave, but only at line
boundaries: the beats of one line are never interleaved with another line's.
A read whose first byte address, or any line of which, is at or above the
capacity returns DECERR on every beat with zero data. Exclusive reads are
answered OKAY. In the small build a line is two R beats.

A DECERR line takes no reorder tag. It is returned once every earlier line of
its ID has been returned, in a cycle in which no other line is read out.

A line whose data is uncorrectable, or stored poisoned, is returned with
``RRESP`` SLVERR and ``ruser[0]`` set on every beat that it serves. Its data is
undefined. Every other beat has ``ruser[0]`` clear.

The large build returns one line per cycle to a single ID reading sequential
lines, as long as ``i_axi_rready`` is high.

Ordering where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read accepted after the B of a write to the same bytes
     - The read returns that write's data or newer data
   * - Read accepted before the B of a write to the same bytes
     - Order is free. The read returns the old or the new line, never a mix
       within a byte
   * - Two writes to one line, the second accepted after the first's AW
     - The second write's bytes win where both wrote
   * - Two reads of one ID
     - R in AR order
   * - Reads of different IDs
     - Order is free between IDs, at line granularity
   * - Write after a fence
     - Order between the fence B and later writes follows AW order
   * - Partial write and a read of the same line
     - The read waits until the write's line is complete (old bytes filled by
       its RMW read) and is answered from the write queue
   * - Read and a write entry whose WR has issued
     - The read is answered from the write-queue entry until the entry is
       freed, and from DRAM after that. Both give the written data
   * - Host write to a line that the scrubber reads
     - The scrubber never writes host data. A corrected line is written back
       by an isolation, under its line block, so the host bytes win
   * - Host access to a line under isolation
     - RD and WR commands of host reads, host writes and RMW reads of the
       line wait until the isolation has restored the line. Reads answered
       from the write queue do not wait, because the entry holds newer data
       than the line under test
   * - Read and write accepted in the same cycle to one line
     - Order is free, because the write's B comes later
   * - Read answered from the write queue
     - The data holds every write acknowledged before the read was accepted and
       may hold bytes of later writes to the line
   * - ADR and reads answered from the write queue
     - Forwards continue during the drain and only DRAM-bound reads are held,
       so every write-queue entry can be freed
   * - Write to the line of a read that waits for an isolation
     - The read is answered from its next DRAM read or from the write queue,
       as any read accepted before the write's B

Address map
-----------

A 64-byte line is the unit of every request below the front end. The line
address ``L = addr >> 6`` is split from its least significant bit up:

.. list-table::
   :header-rows: 1

   * - Field
     - Large build bits of L
     - Small build bits of L
   * - Subchannel
     - [0]
     - none
   * - Bank group
     - [3:1]
     - [2:0]
   * - Bank
     - [5:4]
     - [4:3]
   * - Burst column
     - [11:6]
     - [10:5]
   * - Rank
     - [12]
     - none
   * - Row
     - [28:13]
     - [26:11]

With ``MAP.BG_HASH`` set, the bank group sent to the DRAM is the field above
XORed with row bits [2:0]. The map stays one-to-one. Consecutive lines
alternate subchannels and then walk the bank groups and banks, so a sequential
stream keeps many banks open on one row.

Beat and device layout
----------------------

A beat is 40 bits: bits [31:0] are data and bits [39:32] are check bits.
Device ``d`` (0 to 4) carries beat bits ``[8d+7:8d]``, so device 4 carries the
check bits. A line has 16 beats, and beat ``k`` carries line data bits
``[32k+31:32k]``, which are AXI bytes ``4k`` to ``4k+3`` of the line. On the
PHY data buses, beat ``j`` of a cycle is in bits ``[40j+39:40j]``. The first
cycle of a burst carries beats 0 to 7 and the second carries beats 8 to 15.
Phase ``p`` of a cycle carries beats ``2p`` and ``2p+1``.

PHY interface
-------------

Row commands
~~~~~~~~~~~~

At most one row command per subchannel per cycle, placed in phase 0.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Fields used
   * - 1
     - ACT
     - rank, bg, bank, row
   * - 2
     - PRE
     - rank, bg, bank
   * - 3
     - PREsb, precharge bank ``bank`` in every bank group
     - rank, bank
   * - 4
     - PREab, precharge every bank
     - rank
   * - 5
     - REFab
     - rank
   * - 6
     - REFsb, refresh bank ``bank`` in every bank group
     - rank, bank
   * - 7
     - SRE, self-refresh entry
     - rank
   * - 8
     - SRX, self-refresh exit
     - rank
   * - 9
     - PDE, power-down entry
     - rank
   * - 10
     - PDX, power-down exit
     - rank

Code 0 is never driven while ``o_phy_row_valid`` is high. Unused fields are
undefined.

Column commands
~~~~~~~~~~~~~~~

At most one column command (RD or WR, BL16) per subchannel per cycle, placed
in phase 2. With ``o_phy_col_ap`` set the bank is precharged automatically at
the earliest legal point.

Write data
~~~~~~~~~~

For a WR on the column port in cycle ``W``, ``o_phy_wrdata_valid`` is high in
cycles ``W + T_WL`` and ``W + T_WL + 1``, carrying beats 0 to 7 and 8 to 15.
The PHY aligns the data to the DRAM write latency. ``T_WL`` must be between 4
and 16.

Read data
~~~~~~~~~

The PHY returns the data of every RD in command order, as two consecutive
cycles of ``i_phy_rddata_valid`` (beats 0 to 7, then 8 to 15), after a latency
that the controller does not need to know. The PHY must not return data for a
RD earlier than the cycle after the RD. The controller can keep 32 RDs per
subchannel outstanding at the PHY.

Timing registers
----------------

Every DRAM timing is a register in controller cycles. A register value ``N``
means that the later command may be placed no earlier than ``N`` cycles after
the cycle of the earlier one. A command to a bank or rank is placed at least
two cycles after a row command to it, and two ACTs of a rank at least two
cycles apart, so the values 0 and 1 of a timing that starts at a row command
act as 2. ACTs of two ranks of a subchannel may come in consecutive cycles.
The device model checks the same constraints in DRAM clocks from the phase
positions (row commands at phase 0, column commands at phase 2).

``T_WTR_S``, ``T_WTR_L`` and ``T_WR`` count from the WR and include the
write latency, so they must reach past the write burst by the JEDEC minimums
tWTR_S (4 nCK), tWTR_L (16 nCK) and tWR (30 ns, 39 nCK), converted by the rule
below:

* ``T_WTR_S`` at least ``T_WL + 3``,
* ``T_WTR_L`` at least ``T_WL + 6``,
* ``T_WR`` at least ``T_WL + 13``.

A write to ``CTRL`` that sets ``ENABLE`` while one of these relations does not
hold gets ``PSLVERR`` and changes nothing, so the controller stays disabled
and never runs with such a set. The reference set lies exactly on the three
relations. A WR followed by a RD of another rank waits ``T_RTRS`` only, which
assumes a PHY whose read latency is longer than ``T_WL``.

To turn a JEDEC minimum of ``n`` DRAM clocks (``nCK``, with ``tCK`` = 0.78125
ns and each nanosecond value rounded up to whole clocks) into a register value:

.. list-table::
   :header-rows: 1

   * - Earlier command
     - Later command
     - Register value
   * - row
     - row
     - ``ceil(n / 4)``
   * - column
     - column
     - ``ceil(n / 4)``
   * - row
     - column
     - ``ceil((n - 2) / 4)``, at least 0
   * - column
     - row
     - ``ceil((n + 2) / 4)``

.. list-table::
   :header-rows: 1

   * - Register
     - Earlier to later command
     - JEDEC minimum in nCK
     - Reset value
   * - ``T_RCD``
     - ACT to RD or WR, same bank
     - tRCD 16 ns, 21
     - 5
   * - ``T_RP``
     - PRE, PREsb or PREab to ACT or REF of a bank it closed
     - tRP 16 ns, 21
     - 6
   * - ``T_RAS``
     - ACT to PRE, same bank
     - tRAS 32 ns, 41
     - 11
   * - ``T_RC``
     - ACT to ACT, same bank
     - tRC 48 ns, 62
     - 16
   * - ``T_RTP``
     - RD to PRE, same bank
     - tRTP 12
     - 4
   * - ``T_WR``
     - WR to PRE, same bank
     - CWL + 8 + tWR (30 ns) = 20 + 8 + 39 = 67
     - 18
   * - ``T_RRD_S``
     - ACT to ACT, same rank, other bank group
     - tRRD_S 8
     - 2
   * - ``T_RRD_L``
     - ACT to ACT, same rank, same bank group
     - tRRD_L 8
     - 2
   * - ``T_FAW``
     - fifth ACT after four ACTs of one rank
     - tFAW 32
     - 8
   * - ``T_CCD_S``
     - RD to RD or WR to WR, same rank, other bank group
     - tCCD_S 8
     - 2
   * - ``T_CCD_L``
     - RD to RD, same rank, same bank group
     - tCCD_L 8
     - 2
   * - ``T_CCD_L_WR``
     - WR to WR, same rank, same bank group
     - tCCD_L_WR 32
     - 8
   * - ``T_WTR_S``
     - WR to RD, same rank, other bank group
     - CWL + 8 + tWTR_S (4) = 32
     - 8
   * - ``T_WTR_L``
     - WR to RD, same rank, same bank group
     - CWL + 8 + tWTR_L (16) = 44
     - 11
   * - ``T_RTW``
     - RD to WR, any rank
     - CL - CWL + 8 + 2 = 12
     - 3
   * - ``T_RTRS``
     - RD to RD, WR to WR or WR to RD, other rank
     - 8 + tRTRS (2) = 10
     - 3
   * - ``T_RFC``
     - REFab to ACT or REF, same rank
     - tRFC1 295 ns, 378
     - 95
   * - ``T_RFCSB``
     - REFsb to ACT of a refreshed bank
     - tRFCsb 130 ns, 167
     - 42
   * - ``T_REFSBRD``
     - REFsb to ACT of another bank, or to another REFsb, same rank
     - tREFSBRD 30 ns, 39
     - 10
   * - ``T_XP``
     - PDX to any command, same rank
     - tXP 7.5 ns, 10
     - 3
   * - ``T_XS``
     - SRX to any command, same rank
     - tXS 305 ns, 391
     - 98
   * - ``T_CKSRE``
     - SRE to SRX, same rank
     - 20
     - 5
   * - ``T_CPDED``
     - PDE to PDX, same rank
     - 8
     - 2
   * - ``T_WL``
     - WR to first write-data cycle
     - CWL 20
     - 5
   * - ``T_REFI``
     - average refresh interval
     - tREFI 3.9 us
     - 1248

The reset values are the reference timing set: JEDEC DDR5 16 Gb x8 values at
the 1280 MHz command clock, with CL 22 and CWL 20, converted by the rule above.
The testbench publishes and uses this set.

A REFsb to a bank index that was refreshed before waits ``T_RFCSB``, and a
REFab after a REFsb waits ``T_RFCSB``. SRE requires every bank of the rank
closed, with ``T_RP`` and ``T_RFC`` or ``T_RFCSB`` met. The tFAW window counts
ACTs only.

Auto-precharge acts as a PRE placed at the earliest cycle that ``T_RTP`` (after
RD) or ``T_WR`` (after WR) and ``T_RAS`` allow, and ``T_RP`` counts from there
with no floor of two cycles. With ``T_RTP`` 0 and ``T_RAS`` met, that point is
the cycle of the RD.

Scheduling
----------

Each subchannel issues at most one row command and one column command per
cycle. The scheduler is FR-FCFS. Among requests of the current direction, the
oldest row hit whose timing allows a column command wins the column slot, and
the oldest request whose bank needs a row command wins the row slot. A bank
with pending hits to its open row is not precharged unless a request to it has
waited longer than ``STARVE_CAP`` cycles. A column command carries
auto-precharge when no other queued request hits its row and no scrub read
owns the row (see Row ownership). During an ADR drain the held host reads
count as hits neither for auto-precharge nor against a precharge, because
they cannot issue until the drain ends.

The direction switches to writes when the write queue holds ``WM_HIGH`` entries,
when no reads are waiting for DRAM, or when a write has waited longer than
``WRITE_AGE_CAP`` cycles. It switches back when the write queue falls to
``WM_LOW`` entries or when a read has waited longer than ``STARVE_CAP`` cycles.
The read of a partial write (its RMW read) is eligible in both directions and
is served first when a host read waits on that write.

The other requesters share the command slots in a fixed priority: a forced
refresh, then ADR drain work, row-hammer mitigation, ECC recovery, host
requests, scrub and power-down.

Row ownership
~~~~~~~~~~~~~

A row opened by an ACT of the read queue, the write queue or the scrubber
belongs to the request that opened it, named by its requester and its queue
entry. While the row belongs to the request, no PRE of the read queue, the
write queue or the scrubber goes to its bank, and no refresh below its
postponement limit precharges the bank. Without this rule two urgent requests
to other rows of one bank (for example a starved read and an RMW read that a
host read waits on) can precharge each other's row before its column command
whenever ``T_RCD`` is longer than ``T_RAS``, and neither ever issues.

The row stops belonging to the request in the first cycle in which one of
these holds:

* The request's column command has issued.
* The bank has closed. While the row belongs to a request, only a forced
  refresh, power control, the tracker or the recovery engine can close it.
  A host owner's own row hit keeps auto-precharge off the column commands of
  other requests to the row, and a row that a scrub read owns takes no
  auto-precharge from another request's column command.
* An ADR drain has started and the request is a host read or a scrub read,
  which the drain holds.
* ``T_RCD + T_MAX + 8`` cycles have passed since the ACT, where ``T_MAX`` is
  the longest programmed timing other than ``T_REFI``.

A turn of the direction does not end ownership, so a request that keeps its
row across a turn issues as soon as its direction comes back. The time limit
frees a bank whose request cannot use it yet, such as a write whose ACT
issued just before the direction turned to reads, or a partial write that a
later host write completes between its RMW read's ACT and the RMW read, and
which then waits for write mode as a full write.

Progress bound
~~~~~~~~~~~~~~

Once a host request has opened its bank, its column command issues within
``(RQ_DEPTH + WQ_DEPTH + 1) * (6 * T_MAX + 16) + max(STARVE_CAP,
WRITE_AGE_CAP)`` counted cycles, with
``RQ_DEPTH`` and ``WQ_DEPTH`` the entries of the read queue and the write
queue of a subchannel (64 each). The request may lose its row and open it
again in that time. Every cycle is counted except one in which:

* a column command issues, to any bank,
* the request's column command is not allowed or may not be: a host read in
  write mode or during an ADR drain, a write-queue request in read mode while
  the write queue offers no RMW read, a host read or a write-queue request
  (which may be an RMW read) while the PHY has no read credit, or any request
  while an isolation blocks a line of the subchannel,
* its bank is held by the tracker or the recovery engine, or reserved by a
  forced refresh, or its rank is held by power control.

A forced refresh takes a rank at most once per ``T_REFI``, so the bound
assumes ``T_REFI`` longer than ``T_WR + T_RP + T_RFC + T_RCD + T_MAX + 8``
(with ``REF.SAMEBANK``, ``T_WR + 4 * (T_RP + T_RFCSB) + T_RCD + T_MAX + 8``).
With a shorter ``T_REFI`` refresh alone fills the rank, and the refresh debt
limit cannot hold either.

Requesters that close a row
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every requester that can close a row under a request that waits for it
lets that request progress, by the rule in the table.

.. list-table::
   :header-rows: 1

   * - Requester that closes the row
     - Rule that prevents a livelock
   * - Another host request, of either queue
     - Row ownership. A request can close the row only after the owner's
       column command, which is progress, or once the owner can no longer
       use it. Each round therefore serves a request, and the oldest request
       to the bank is served once the older ones are.
   * - Scrub read
     - Row ownership applies to the scrubber as to the host queues, so a
       scrub read and a host request never undo each other. A scrub read
       closes a row with pending hits only after it has waited
       ``STARVE_CAP`` cycles.
   * - Forced refresh
     - It reserves its banks, closes them once and issues its REF, after
       which the reservation ends. It takes a rank at most once per
       ``T_REFI``, so a request that loses its row opens it again and has the
       rest of the interval for its column command.
   * - Refresh below its postponement limit
     - It precharges no bank whose row belongs to a request or is held, and
       it runs only in a pause of the rank's work.
   * - ADR drain
     - Host reads and scrub reads stop, lose their rows and no longer count
       as hits, so a held read keeps no bank from the drain's writes. The
       drain issues writes and RMW reads under row ownership. PREab and SRE
       come only when no write, isolation or neighbor refresh is left, so
       they close no row that a request waits for.
   * - Row-hammer mitigation
     - The tracker holds its bank from the trigger to its last PRE and no
       other requester opens it meanwhile. A neighbor refresh ends after four
       ACT and PRE pairs, and a sweep after 65,536. After its trigger a row is
       in the recent-aggressor table with a count of 0, or its bank has been
       swept, so the next ACT of the request that lost its row does not
       trigger again.
   * - Recovery engine
     - It holds the bank of the isolated line, so no lower requester opens
       or closes it and a lower requester's column command to it carries no
       auto-precharge. An isolation is a fixed sequence of reads and writes
       of one line, so the hold ends.
   * - Power control
     - PDE goes only to a rank with every bank closed and no request
       pending. PREab and SRE of an ADR come after the drain has finished.

Read latency
~~~~~~~~~~~~

An idle controller answers a single-line read of a closed bank within the
figures below, under the reference timing set. Idle means running with no
other request in flight, and with no refresh, power-down or self-refresh
command of any rank within ``T_RFC + T_RP + 16`` cycles before the AR
handshake or during the read. The figures count controller cycles from the AR
handshake and leave out ``L``, the PHY read latency from the RD on the column
port to the first cycle of its data on ``i_phy_rddata_valid``.

.. list-table::
   :header-rows: 1

   * - Build
     - AR handshake to the first R beat
     - AR handshake to RLAST
   * - Large
     - ``20 + L``
     - ``20 + L``
   * - Small
     - ``20 + L``
     - ``21 + L``

The figures were measured by the top-level test ``read_latency_idle`` on the
RTL before the row issue register (Microarchitecture, Scheduler to PHY
interface), with the harness built by ``make tb-build VERILATE=verilator``,
which is the harness of ``make test-top-verilator`` without coverage. They are
the medians of its reads at ``L`` of 8 cycles, and every read took the same
time. The row issue register adds no cycle to them under the reference timing
set. With ``T_RCD`` of 2 or less a read that needs an ACT may take one cycle
more.

Refresh
-------

Each rank counts ``T_REFI`` and keeps a refresh debt. A new ``T_REFI`` takes
effect at the end of the interval in progress. Refresh is postponed while the
rank is busy, up to ``REF.POSTPONE`` intervals, pulled in by up to
``REF.PULLIN`` intervals while the rank is idle, and forced when the debt
reaches the postponement limit. The debt never exceeds ``REF.POSTPONE + 1``.
A rank is busy while a candidate or a row hit of the queues, or another
requester, names it, and for 15 cycles after that. A refresh that is owed but not forced goes in
any such pause. A pull-in needs a rank that is truly idle: neither queue holds
a request for it, the write queue of its subchannel is empty, and the rank has
been quiet since start-up and since its last host command for 8 cycles more
than the longest programmed timing. A pull-in gives way as soon as a request arrives,
also between its precharge and its REF.

With ``REF.SAMEBANK`` clear, a refresh is a REFab after every bank of the rank
is precharged. With ``REF.SAMEBANK`` set, a refresh interval is served by four
REFsb commands, to bank index 0, 1, 2 and 3 in turn, each after a PREsb of that
bank index (or with the bank index already closed). A forced refresh reserves
its banks (the rank for REFab, the bank index for REFsb), and no requester
below it activates a reserved bank until the REF has issued. A refresh below
its postponement limit does not precharge a bank whose row belongs to a
request (see Row ownership) or that the tracker or the recovery engine holds.

ECC
---

Code
~~~~

Every beat is a (40,32) Hsiao SECDED codeword. The columns of the
parity-check matrix ``H`` (8 x 40) are listed below, one per beat bit, with
row ``i`` of ``H`` in bit ``i`` of each column. The check-bit columns form the
identity, the data columns are distinct and of odd weight, each device's
eight columns form an invertible 8 x 8 matrix over GF(2), and the code has
minimum distance 4. ``make test`` proves both properties.

The syndrome of a beat is ``s = H r`` for the received beat ``r``, so a
single-bit error gives the column of its bit as the syndrome.

========  ============  ======  ======
Beat bit  Bit           Device  Column
========  ============  ======  ======
0         data bit 0    0       0x61
1         data bit 1    0       0x46
2         data bit 2    0       0x70
3         data bit 3    0       0x0D
4         data bit 4    0       0xE0
5         data bit 5    0       0xB0
6         data bit 6    0       0x1A
7         data bit 7    0       0xA8
8         data bit 8    1       0x26
9         data bit 9    1       0xC8
10        data bit 10   1       0xA1
11        data bit 11   1       0xC2
12        data bit 12   1       0x58
13        data bit 13   1       0x43
14        data bit 14   1       0x16
15        data bit 15   1       0x4C
16        data bit 16   2       0x45
17        data bit 17   2       0x8C
18        data bit 18   2       0x91
19        data bit 19   2       0x1C
20        data bit 20   2       0x85
21        data bit 21   2       0x62
22        data bit 22   2       0x92
23        data bit 23   2       0x07
24        data bit 24   3       0x52
25        data bit 25   3       0x0B
26        data bit 26   3       0x38
27        data bit 27   3       0x32
28        data bit 28   3       0xA4
29        data bit 29   3       0x19
30        data bit 30   3       0x25
31        data bit 31   3       0x89
32        check bit 0   4       0x01
33        check bit 1   4       0x02
34        check bit 2   4       0x04
35        check bit 3   4       0x08
36        check bit 4   4       0x10
37        check bit 5   4       0x20
38        check bit 6   4       0x40
39        check bit 7   4       0x80
========  ============  ======  ======

Normal decoding
~~~~~~~~~~~~~~~

In a rank without a marked device a beat is clean when ``s`` is 0, has a
single-bit error when ``s`` equals a column of ``H`` (that bit is flipped), and
is uncorrectable otherwise. The line verdict is taken over its 16 beats:

.. list-table::
   :header-rows: 1

   * - Verdict
     - Condition
   * - clean
     - Every syndrome is 0
   * - corrected
     - Exactly one beat had a single-bit error and no beat is uncorrectable
   * - uncorrectable
     - Any beat is uncorrectable, or more than one beat had a single-bit error

Erasure decoding
~~~~~~~~~~~~~~~~

When device ``m`` of a rank is marked (``DEV_MARK``), every read of that rank is
decoded as an erasure of device ``m``. A beat with ``s`` = 0 is clean. Otherwise
the error in device ``m``'s byte is ``inverse(H_m) s``, where ``H_m`` is device
``m``'s block, and it is corrected. The line is corrected when any beat was.
A degraded rank has no detection left for a second fault.

A log record names the lowest beat with a nonzero syndrome and its syndrome.
Its device field is the device of the flipped bit for a single-bit
correction, the marked device for an erasure correction, and 0 for an
uncorrectable line. Every field is 0 for a clean line. The decode mode is
chosen with the first data cycle of a line and kept for its second cycle and
its verdict, so a line whose first data cycle comes after the mark is
decoded with the new mark, reads in flight included.

Stored poison
~~~~~~~~~~~~~

A poisoned line is stored as the ordinary encoding of a fixed 512-bit signature
whose beat ``k`` data word is ``(0x9E3779B9 * (k + 1)) mod 2^32``. After normal
or erasure decoding, a line whose data equals the signature is returned as
poison, also when the data equals it only after a correction, so such a line
never waits for an isolation. The signature is a valid codeword, so a poisoned line stays poisoned
when a device of its rank fails and is marked later. A host write of exactly
the signature reads back as poison. A full-line write replaces a poisoned line.

Retry and poison
~~~~~~~~~~~~~~~~

A host read whose line is uncorrectable is read once more. If the second read
is also uncorrectable (an uncorrectable pair), the read requests an isolation
of the line. If the request is sent while no isolation runs or is queued in
its subchannel, the line is returned with poison. Otherwise the read waits and
reads again, as in `Waiting reads`_, so that a mark set by its own isolation
or by one ahead of it can still recover the data. A host read waits at most
twice in all, after uncorrectable pairs and after verified corrections that
are not released (`Provisional corrections`_). The pair that would start a
third wait returns poison, and still requests an isolation. A verified read
whose pair is uncorrectable returns poison and requests nothing, because the
isolation of its line has already ended.

An RMW read whose line is uncorrectable twice requests an isolation and waits
for it. A verified RMW read that is uncorrectable twice requests nothing and
fills its entry poisoned, as below. An RMW read that returns a stored-poisoned line makes its entry
poisoned: the line is written as the poison signature with a stored-poison
record, and a read answered from the entry returns poison. The poison stays
until a full-line write replaces it. A partial write whose old line is still uncorrectable after an
isolation of that line has ended is merged over the best-effort old bytes and
stored poisoned, so acknowledged bytes are never silently replaced by stale
data. The record of type stored poison names the line.

Provisional corrections
~~~~~~~~~~~~~~~~~~~~~~~

A corrected line in a rank without a marked device is provisional, because a
multi-bit error inside one device can alias to the single-bit syndrome of
another device. Its data is not released. The read requests an isolation of
its line, waits for it, and reads again. A corrected line is released in two
cases only:

* Its rank has a marked device (erasure decoding).
* The read is verified (see `Waiting reads`_), the isolation that verified
  it had the result hard single-bit fault at the very bit that its step 2
  read corrected, and the read corrected exactly that bit (the same beat and
  the same column of ``H``). The read forgets that bit when a WR to its line
  issues, or another isolation of its line starts, after that isolation
  ended.

Every other correction is new, also that of a verified read. A verified read
whose correction is not released requests an isolation and waits again. It
waits in this way at most twice. A host read counts these waits together
with those of `Retry and poison`_ and returns poison when a third would
follow. An RMW read then fills its entry poisoned.

A stuck cell that differs from its data gives the same bit in every read,
and an error of another device in that beat changes the syndrome, so the
correction that the isolation found is released only while the cell and the
data are as the isolation saw them. A hard single-bit fault found by an
earlier isolation, before the read started waiting, releases nothing,
because a multi-bit error of another device can give the same syndrome in
the same beat while the stuck cell holds its written value. Host reads and
RMW reads follow these rules. A scrub read releases no data (see `Patrol
scrub`_). Every corrected read of a line whose stuck bit differs from its
data costs an isolation.

A beat with a stuck cell that differs from its data has no detection left for
a failing device in that beat. An error of another device whose syndrome
equals the stuck bit's column cancels it, and the beat reads clean. Such an
error has weight 4 or more, beyond what the code detects.

A host read of a line whose stuck bit differs from its data, in a rank without a mark and
with no other isolation in its subchannel, is read from DRAM five times (the
first read and the verified read of the read queue, the step 2 read and the
two pattern reads), and ``CE_COUNT`` grows by 3, because the verified read is
corrected again.

Waiting reads
~~~~~~~~~~~~~

A read that waits for an isolation keeps its read-queue or write-queue entry
and its tag. It is issued again as a new first read when one of these events
happens in its subchannel:

* The isolation of its own line ends. The read is then marked verified, and
  it keeps the hard single-bit fault of that isolation, if the fault is the
  bit that step 2 corrected, for the release rule of `Provisional
  corrections`_. A read that starts a new wait is no longer verified and
  keeps no bit.
* An isolation sets a device mark in its rank. The read that follows is
  erasure-decoded.
* Any isolation ends, when the read's isolation request was refused.

Other isolation ends leave the read waiting. Reads to the line blocked by the
next isolation wait for that block as any other access does.

The isolation queue of a subchannel holds four requests. A request for a line
that is already queued, or whose isolation runs, is merged with it. The last
free entry is kept for requests after an uncorrectable pair (of a host read,
an RMW read or a scrub read). These requests are refused:

* a request after a corrected read that finds only one entry free;
* any request that finds the queue full;
* a host or scrub request during an ADR drain;
* a request that finds the request register of its queue still holding an
  earlier request (it is never sent).

A refused read still waits. Because a refusal means that isolations are
queued, or a request is in the register, the next isolation end comes, and
the read is issued again and asks again. A host read refused in a drain reads
again after the drain. Nothing is dropped and no read waits for an isolation
that never comes. Corrected reads of lines with stuck cells, however many,
fill at most three entries. The line of a dead device competes for the last
entry only with other lines read uncorrectable twice, so it reaches the queue
at its next uncorrectable pair unless one of those, or a busy request
register, takes the entry first.

You can check the cost of a flipped bit against these bounds. A host read of a
line with a transient single-bit flip, in a rank that stays without a mark, is
read from DRAM twice by the read queue while no other isolation of its
subchannel runs or is queued: the first read, whose corrected verdict requests
the isolation, and the read after the isolation, which is clean and verified.
The isolation adds its step 2 read and its two raw pattern reads. ``CE_COUNT``
grows by exactly 2, for the first read and for the step 2 read. Other
isolations in the subchannel change nothing while the request is queued or
merged. Each isolation end that the read sees while its request stands
refused adds at most one read and 1 to ``CE_COUNT``.

Isolation
~~~~~~~~~

One isolation runs at a time per subchannel, in request order. The isolation
of line ``L`` in rank ``r`` runs in this order:

1. Block ``L``. From the cycle the block starts, no RD or WR of a host read,
   host write, RMW read or scrub read to ``L`` is issued. Then wait ``T_WL +
   2`` cycles, so that the data of every WR to ``L`` issued before the block
   has been sent. A log record of type isolation start names ``L``.
2. Read ``L`` with normal decoding. If rank ``r`` has meanwhile been marked,
   or the verdict is clean, skip to step 5 with nothing to write (result
   skipped or clean). Otherwise keep the raw 640-bit line, the corrected data
   and, for a single-bit correction, the beat and bit that were corrected.
3. Write the raw pattern A to ``L`` with ECC bypassed, read it back raw, then
   do the same with its complement. Pattern A has data 0 and check byte 0x03
   in every beat. Both patterns have a nonzero even-weight syndrome in every
   beat (``make test`` checks this against ``H``), so a line left with a
   pattern by a reset reads as uncorrectable while its rank has no marked
   device, and as data once a device of the rank is marked. Every bit is
   written once as 0 and once as 1. A bit fails when it differs from the
   pattern in either read-back, and a device fails when any bit of its lanes
   in any of the 16 beats fails.
4. Classify:

   .. list-table::
      :header-rows: 1

      * - Pattern test
        - Result
        - Write-back in step 5
      * - No device fails
        - transient
        - the corrected data, or the poison signature if step 2 was
          uncorrectable
      * - Exactly one bit fails
        - hard single-bit fault, logged, nothing marked
        - the corrected data, or the poison signature if step 2 was
          uncorrectable
      * - One device fails at two or more bits
        - device marked for rank ``r``
        - the raw line saved in step 2, unchanged, if step 2 was
          uncorrectable or corrected a bit of this device. If it corrected a
          bit of another device, the corrected data, or the poison signature
          when an error in the failing bits of this device in that beat
          could give the same syndrome
      * - Two or more devices fail
        - several devices, nothing marked
        - the poison signature, because the correction of step 2 cannot be
          trusted

   Before a mark is set, the valid bit of the rank's mark is read again. If
   software or another isolation has set it since step 2, the result is
   skipped, nothing is marked, and the line is written back as for a marked
   device. Erasure decoding of a raw line would move a corrected bit of
   another device into the marked device, and a correction that the failing
   device can also explain leaves no way to tell which data is right.

5. Write back as the table says (the poison signature and the corrected data
   with normal encoding, the saved raw line with ECC bypassed), log the
   result, release the block and broadcast the end of the isolation to the
   waiting reads.

A mark set by an isolation is the same state that ``DEV_MARK`` shows and
software can write. It sets ``STATUS.DEGRADED`` and ``INT_STATUS.DEGRADED``
and gives a log record of type device marked. Every line of the rank that
returns from the next cycle on, reads in flight included, is erasure-decoded.
An isolation never replaces an existing mark of its rank, because step 2
skips a marked rank. A write of the poison signature logs a record of type
stored poison, or of type scrub poison for an isolation that the scrubber
requested.

An isolation counts as requested by the scrubber when a scrub request queued
it, even if host or RMW requests are merged into it later. Every record of an
isolation names its line. The isolation-result record also carries the
result code, and the device when one was marked. The hard single-bit fault
record carries the device and beat of the failing bit, and its column of
``H`` as the syndrome. ``ISO_COUNT[31:16]`` counts the isolations whose
result is a hard single-bit fault. Both halves of ``ISO_COUNT`` step in the
cycle of the isolation-result record, after the hard single-bit fault
record. Such an isolation logs its records in the
order isolation start, hard single-bit fault, stored poison (or scrub poison)
if it writes the poison signature, and isolation result. A step 2 verdict of stored poison counts as clean,
because the line already reads as poison, so nothing is written.

A reset stops an isolation at once. The line is then undefined, as is a line
whose WR data a reset cut off (see `Reset, enable and start-up`_). It holds
the pattern of step 3 or the data of the step it had reached, and its
waiting reads are lost with the rest of the queues. An ADR lets a running isolation and the queued ones finish
before the drain ends. A host or scrub request that arrives during the drain
is refused, so the drain runs only the isolations that were running or queued
when it started and those of RMW reads.

Patrol scrub
~~~~~~~~~~~~

With ``SCRUB_INTERVAL`` not zero, each subchannel reads, once every
``SCRUB_INTERVAL`` cycles, the next line of each of its ranks. A scrub read
has the lowest priority of every requester and takes no queue entry. The
scrub position of a rank walks the burst column first, then the bank, the
bank group and the row, over every row below the capacity (two rows per MiB
in the large build, eight in the small build), and wraps to row 0. Each wrap
of the last rank of a subchannel counts one scrub pass.

A scrub read that is clean ends there. An uncorrectable scrub read is read
once more. A corrected scrub read in a rank without a mark, and a scrub read
uncorrectable twice, request an isolation. The isolation writes the line
back corrected (log record scrub correction) or stores it poisoned (log
record scrub poison). The scrubber itself never writes, so host bytes are
never overwritten by scrub data. In a marked rank a corrected scrub read is
only logged. A scrub read whose isolation request is queued or merged ends
there, and the isolation takes care of the line. A scrub read whose request is
refused waits as a refused host read does: it reads its line again when any
isolation of the subchannel ends or an isolation sets a mark in its rank, and
ends without another read when the isolation of its own line ends. A scrub
read to a line under isolation waits for the block. Scrub reads stop during an
ADR drain and while ``CTRL.ENABLE`` is 0.

The reads of all ranks start together as a round. A round starts when
``SCRUB_INTERVAL`` cycles have passed since the previous round started and
every read of that round has ended, so slow reads delay the next round
rather than overlap it. The first round starts ``SCRUB_INTERVAL`` cycles
after ``CTRL.ENABLE`` is set. The count starts again when ``CTRL.ENABLE`` is
cleared and holds during an ADR drain. A scrub read that has not been issued
when scrubbing stops, or that waits after a refused request, is forgotten,
and its line is read in the next round. A retry that has not been issued when
scrubbing stops is dropped, and its line is visited again on the next pass. A
scrub read whose bank is open on another row for host requests waits until
it has waited more than ``STARVE_CAP`` cycles, and then precharges the bank.

Row-hammer tracker
------------------

Every ACT of a subchannel, mitigation ACTs included, is counted in a
count-min table of two hashes by 512 counters per bank, one table per rank
and hash. The hashes of row ``r`` (16 bits) are:

.. code-block:: text

   h0(r) = r[8:0] ^ {2'b00, r[15:9]}
   h1(r) = r[15:7]

The pair of hashes is one-to-one on the row, so two rows never share both
counters.

Each counter holds the count of the current window, the count of the previous
window and a two-bit epoch tag. The epoch advances every ``RH_WINDOW`` cycles,
counted from the end of reset, without touching the counters. An ACT in cycle
``t`` is counted in the epoch of cycle ``t + 2``. A counter whose tag is one
epoch old is read as a current count of 0 with the stored current count as
the previous one, and an older counter is read as 0 and 0. A counter left
alone for four windows is read as current, which can only overcount. Counts
saturate at 65,535. The estimate of a row is the minimum over both hashes of the sum of
both counts, after this ACT is counted.

The size follows from the reset values. A bank takes at most one ACT per
``T_RC`` (16 cycles), 640,000 ACTs in the default ``RH_WINDOW`` of 10,240,000
cycles. 512 counters times the default ``RH_THRESHOLD`` of 4,096 is
2,097,152, more than twice that peak, so random traffic rarely brings a
counter near the threshold. ``RH_WINDOW`` must be at least tREFW (8,192 times
``T_REFI``) plus ``(REF.POSTPONE + REF.PULLIN)`` times ``T_REFI``, because
postponed and pulled-in refreshes stretch the time between two refreshes of a
row. The reset value meets this. A smaller value is used as written, but a row
can then see more than the threshold between two refreshes. 0 stops the
epoch. A reset clears the tracker, so the limit holds from tREFW after the
tracker has started, by which time periodic refresh has refreshed every
row.

Each rank has a recent-aggressor table of 16 entries, each holding a bank, a
row and the exact count of that row's own ACTs since its last neighbor
refresh. For a row in the table the exact count replaces the estimate.

The tracker triggers eight ACTs early, at the trigger point ``RH_THRESHOLD -
8``. Between its trigger and the refresh of its victims a row can still be
activated by the queued neighbor refreshes of the four rows around it and by
one sweep, so the margin keeps every victim at or below ``RH_THRESHOLD``. An
ACT of a row not in the table after which its estimate is at least the
trigger point enters the row with count 0 and triggers a neighbor refresh.
The ACT that brings the exact count to the trigger point resets it to 0 and
triggers. An ``RH_THRESHOLD`` of 0 turns triggering off, and values 1 to 23
act as 24, so the trigger point is at least 16. A neighbor refresh adds four
ACTs, and a cascade of triggers dies out only when a trigger removes more
counts than it adds.

A neighbor refresh of row ``R`` maps ``R`` through the remap table to its
physical row ``P`` (an entry whose logical row is ``R``, or ``P = R``). For
each of ``P - 2``, ``P - 1``, ``P + 1`` and ``P + 2`` that lies in 0 to
65,535, the row address sent is the logical row of an entry whose physical
row is that row, or the row itself when no entry names it as a logical row.
A physical row that only a remapped-away logical row would name is skipped.
Where several valid entries name the same row, the lowest index wins.
Each is activated and precharged, in that order. From the ACT that triggers
until the last of its PREs, no other requester activates that bank, and the
bank of every queued trigger is held in the same way. Triggers wait in a
queue of eight per subchannel and run one at a time, oldest first. While the
queue's free places, less the ACTs whose verdict is still pending, are fewer
than five, only mitigation ACTs are issued in the subchannel, so the ACTs of a
running refresh always find room for what they trigger.

When a row must enter a full table, the entry with the lowest exact count
(lowest index on a tie) is evicted and its bank is swept. The bank is held
from the eviction, every row 0 to 65,535 is activated and precharged once
without being counted, and the bank's table entries are then cleared and its
counters set to a count of one in the current window. The count of one stands
for the uncounted ACT that the sweep gave each row, which its neighbors have
seen. A trigger that finds the trigger queue full is turned into a sweep of
its bank in the same way. A bank that waits for its sweep, or is under it,
takes no new trigger and no new table entry, because the sweep refreshes every
row of it. The row whose entry forces an eviction is the exception: it enters
the table and triggers, also when the evicted entry is of its own bank. A
sweep takes 65,536 times ``max(T_RC, T_RAS + T_RP)`` cycles, with ``T_RAS`` and
``T_RP`` counted as at least 3 there, stretched by the refreshes of the rank
by ``T_REFI / (T_REFI - T_RFC - T_RP)``. At the reference timing that is about
1.21 million cycles (3.8 ms). Other banks keep working. Sweeps of a subchannel
run one at a time, oldest first. A sweep gives a log record of type
row-hammer sweep with the evicted row (or the trigger's row for a full queue)
when it starts. ``STATUS.RH_SWEEP`` is set while a sweep runs or waits.

The tracker counts one ACT per rank every two cycles, so an ACT of a rank is
never issued in the cycle after another ACT of that rank, whatever
``T_RRD_S`` and ``T_RRD_L`` hold. An ACT to a bank waits until the tracker has
counted the previous ACT to that bank. After a reset the tracker clears its
tables in 2,048 cycles, and ``STATUS.RUNNING`` does not rise before that.

ADR drain
---------

``i_adr_req`` passes the synchronizer and then holds the controller in ADR
while it is high. In ADR:

1. ``o_axi_awready`` and ``o_axi_arready`` fall in the next cycle and stay
   low. W beats of writes whose AW was accepted are still taken, and every
   line of an accepted write enters its write queue. B and R responses keep
   flowing.
2. Each subchannel enters drain mode. It issues every queued write with its
   RMW read, forced refreshes and every pending or newly triggered neighbor
   refresh and sweep, and finishes the running and the queued isolations.
   Queued host reads that need DRAM are held. Reads answered from the write
   queue still complete. No scrub read starts, and a scrub read in flight is
   dropped after its data returns.
3. When the front end holds no write, every write queue is empty, every WR
   has sent its data, and no isolation, neighbor refresh or sweep is left, the
   subchannel precharges each rank that has a bank open (PREab), and issues
   SRE to each rank once ``T_RP`` and ``T_RFC`` or ``T_RFCSB`` allow. A rank in
   power-down leaves it first.
4. ``o_adr_done``, ``STATUS.ADR_DONE`` and ``INT_STATUS.ADR_DONE`` rise when
   every rank of every subchannel has been in self-refresh for ``T_CKSRE``
   cycles.

When the synchronized ``i_adr_req`` falls, ``o_adr_done`` falls in the next
cycle and the drain stops wherever it is. Each rank in self-refresh gets SRX
once ``T_CKSRE`` has passed since its SRE. Acceptance stays stopped until
every rank of every subchannel is out of self-refresh and ``T_XS`` has passed
since its SRX, and the AXI readies then rise again if ``CTRL.ENABLE`` is 1.
Until then the ranks that are awake work as outside an ADR. They serve the
held reads, refresh and scrub, but no rank gets PDE. A rank leaving
self-refresh starts with no refresh debt.

A request that rises again before acceptance resumes starts a new drain with
the ranks as they are. A rank that has left self-refresh waits ``T_XS``, is
drained and gets SRE again. An SRX that was already requested when the
request came back may still go out, and its rank is then drained again in the
same way. A rank still in self-refresh gets SRX in the drain only for work
that the drain must finish, which is a queued write or RMW read of that rank,
an isolation of a line of that rank, or a neighbor refresh or sweep of that
rank. Held host reads and scrub reads never wake it. At the ports,
``o_adr_done`` is low in the cycle before an SRX reaches the PHY and stays low
until every rank has been in self-refresh for ``T_CKSRE`` again, and no
command is on the PHY ports while ``o_adr_done`` is high.

Special cases:

* ADR while the controller has not started (it has sent no command and
  accepted no write since the last reset) raises ``o_adr_done`` two cycles
  after the synchronized request and sends no command, so ranks that a reset
  left awake stay awake. Once the controller runs, every rank of every
  subchannel is put into self-refresh, also the ranks of a subchannel that
  has had no request, so that a later resume finds every rank in
  self-refresh. Once the resume start mode has sent its first SRX, an ADR
  waits ``T_XS`` and sends SRE to every rank that is out of self-refresh
  before ``o_adr_done`` rises. An enable written during such an ADR takes
  effect when ``i_adr_req`` falls.
* ADR while ``CTRL.ENABLE`` is 0 but requests are still in flight drains as
  above.
* A reset during an ADR ends it. ``o_adr_done`` is low during reset, and
  after reset the case above applies while ``i_adr_req`` stays high.
* A reset while ranks sit in self-refresh leaves them there. You then enable
  with ``START_MODE`` 1 (resume) to send SRX, as after a power loss.

The drain time, from ``i_adr_req`` to ``o_adr_done``, is bounded by the
programmed timings and the PHY's read latency, which the controller does not
know and the bound takes as a property of the PHY. The reference model
derives the bound from the write queue depth, the RMW reads, the
turnarounds, the refreshes that fall due, the neighbor refreshes that the
drain ACTs can trigger, every sweep that is running or pending when the drain
starts (the drain finishes them, and the worst case is 32 per rank), the
isolations that must finish (the running one, the four queued and one for
each RMW read of the write queue), PREab and SRE, and the testbench prints it
with its terms beside the measured time.

Each term is counted serially at its worst case: every write to a new row of
one bank (``max(T_RC, T_RCD + T_WR + T_RP)``), every RMW read waiting for its
data, each isolation as three reads and three writes of its line, each
neighbor refresh as four ACT and PRE pairs after ``T_WR + T_RP``, each sweep
as 65,536 such pairs stretched by refresh, and every refresh as ``T_WR +
T_RP + T_RFC`` (four REFsb with ``REF.SAMEBANK``), for ``REF.POSTPONE + 1 +
REF.PULLIN`` refreshes per rank plus one per ``T_REFI`` of the drain. The test
plan gives the terms in full.

Power-down
----------

With ``PD_IDLE`` not zero, a rank with no queued request, no request of any
other requester, no read of its own in flight at the PHY, no write data of its
own pending and every bank closed, for ``PD_IDLE`` consecutive cycles, is sent PDE once ``T_RP`` and
``T_RFC`` or ``T_RFCSB`` allow. The rank leaves power-down by PDX, no earlier
than ``T_CPDED`` and ``T_PD`` after PDE, as soon as any requester needs it, a
refresh falls due, or an ADR starts. No command goes to the rank for ``T_XP``
after PDX. A rank in power-down does not pull refreshes in. No PDE is sent
from the rise of the synchronized ``i_adr_req`` until acceptance resumes after
it, so at any reset every rank is either awake or in self-refresh.

Each queue reports for every rank whether it holds a request for that rank,
including reads that wait for an isolation and RMW reads. A rank enters
power-down only when neither queue of its subchannel holds a request for it,
and a queued request wakes only the rank it needs. The other requesters name
their rank in the same way. The PHY interface counts the reads in flight of
each rank, and takes a rank's write data as pending until 18 cycles (the
largest ``T_WL`` plus 2) after its last WR. A refresh that is owed also keeps
a rank out of power-down.

Registers
---------

Registers are 32 bits wide at 12-bit byte addresses. ``o_apb_pready`` is high
in every cycle from the second cycle after reset ends, so every access takes
two cycles, also one whose setup phase is the first cycle after reset. A read
returns the value that the register holds in the cycle of its setup phase.
``LOG_DATA0`` and ``LOG_DATA1`` are the exception and return the oldest record
of the cycle of the access phase. An access to an address not listed reads 0
and gets ``PSLVERR``. A write to a register marked *locked* while
``CTRL.ENABLE`` is 1 gets ``PSLVERR`` and changes nothing, and so does a write
that sets ``CTRL.ENABLE`` while the write timings break their relations to
``T_WL`` (see Timing registers). Reserved bits read 0. A write to a read-only
register is ignored without ``PSLVERR``.

The following rules complete the table:

* ``CAPACITY`` reads back the value written. Only values up to the build
  maximum take effect.
* A ``DEV_MARK`` write that names device 5 or above in a byte of a built rank
  whose valid bit is set gets ``PSLVERR`` and changes nothing. Bytes of ranks
  or subchannels that are not built read 0 and ignore writes, and so do their
  ``CE_COUNT`` and ``UE_COUNT``.
* ``INT_STATUS.DEGRADED`` is set when the valid bit of any mark goes from 0 to
  1, whether software or the recovery engine sets it. ``STATUS.DEGRADED``
  follows the valid bits. A mark that the recovery engine sets in the cycle of
  a ``DEV_MARK`` write wins for its byte.
* Every line read from DRAM whose verdict is not clean gives one log record,
  RMW reads and retries included. ``CE_COUNT`` counts corrected records and
  ``UE_COUNT`` uncorrectable and poison-read records, also those lost to
  overflow. ``INT_STATUS.UE`` is set by uncorrectable, poison-read,
  stored-poison and scrub-poison records. Stray read data gives a record but
  no interrupt. ``INT_STATUS.ISOLATION`` is set by isolation-result records
  and ``INT_STATUS.RH_SWEEP`` by row-hammer sweep records.
* Records of the recovery engine, the write queue and the tracker of one
  subchannel pass a merge buffer of four records ahead of the log. A record
  that finds it full is lost, counted in ``LOG_STATUS`` and sets
  ``INT_STATUS.LOG_OVERFLOW``, as a record lost at the log does.
* The event counters at 0x180 and above count every event, also those whose
  record was lost, and saturate.
* A field of ``LOG_DATA0`` or ``LOG_DATA1`` that the record type does not
  name reads 0. The bank group of a record is the one sent to the DRAM, so
  with ``MAP.BG_HASH`` set it is the hashed one.
* Records that arrive in one cycle are stored in subchannel order. A
  ``LOG_POP`` in the same cycle frees room for an arriving record. A pop of an
  empty log does nothing.
* An event in the cycle of its ``INT_STATUS`` clear leaves the bit set.
* ``CTRL.START_MODE`` reads back the last value written. ``CTRL.AWAKE_RANKS``
  does the same for built ranks and reads 0 for the others. Both are sampled
  when ``ENABLE`` rises.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x515A0001
     - Block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [3:0] subchannels, [7:4] ranks per subchannel, [15:8] AXI data width in
       bytes, [23:16] AXI ID width
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``START_MODE`` (0 initialize, 1 resume, sampled when
       ``ENABLE`` rises), [7:4] ``AWAKE_RANKS`` (bit ``2s + r``: in the resume
       mode this rank is not in self-refresh and gets no SRX)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0, apart from the live bits ``INIT_DONE`` (``i_phy_init_done``) and
       ``IDLE`` (1 while the front end, the read and write queues and the PHY
       interface hold no request and no data)
     - [0] ``RUNNING``, [1] ``INIT_DONE``, [2] ``IDLE``, [3] ``ADR_ACTIVE``,
       [4] ``ADR_DONE``, [5] ``ISOLATING`` (an isolation runs or is queued),
       [6] ``RH_SWEEP`` (a sweep runs or waits), [11:8] ``DEGRADED``, [15:12]
       ``POWER_DOWN``, [19:16] ``SELF_REFRESH``, each bit ``2s + r``
   * - 0x010
     - ``MAP``
     - RW, locked
     - 0
     - [0] ``BG_HASH``
   * - 0x014
     - ``CAPACITY``
     - RW, locked
     - build maximum
     - [19:0] capacity in MiB (32768 large, 8192 small). Larger values act as
       the maximum.
   * - 0x018
     - ``PERSIST_BASE``
     - RW, locked
     - 0
     - [27:0] first 4 KiB page of the persistent window
   * - 0x01C
     - ``PERSIST_LIMIT``
     - RW, locked
     - 0
     - [27:0] first 4 KiB page after the window
   * - 0x020
     - ``REF``
     - RW, locked
     - 0x00000440
     - [0] ``SAMEBANK``, [7:4] ``POSTPONE``, [11:8] ``PULLIN``
   * - 0x024
     - ``SCHED_WM``
     - RW, locked
     - 0x00001030
     - [6:0] ``WM_HIGH``, [14:8] ``WM_LOW``
   * - 0x028
     - ``SCHED_CAP``
     - RW, locked
     - 0x04000100
     - [15:0] ``STARVE_CAP``, [31:16] ``WRITE_AGE_CAP``
   * - 0x02C
     - ``PD_IDLE``
     - RW, locked
     - 0
     - [15:0] idle cycles before power-down, 0 disables
   * - 0x030
     - ``SCRUB_INTERVAL``
     - RW, locked
     - 0
     - Cycles between patrol-scrub reads, 0 disables
   * - 0x034
     - ``RH_THRESHOLD``
     - RW, locked
     - 4096
     - [15:0] activations between neighbor refreshes, 0 turns the tracker's
       triggers off, 1 to 23 act as 24
   * - 0x038
     - ``RH_WINDOW``
     - RW, locked
     - 0x009C4000
     - Counter reset window in cycles (32 ms at 320 MHz)
   * - 0x03C
     - ``PERSIST_COUNT``
     - RO
     - 0
     - Line writes of persistent writes (see Persistent window and fences),
       wraps
   * - 0x040 to 0x0A0
     - ``T_*``
     - RW, locked
     - see `Timing registers`_
     - In this order: ``T_RCD``, ``T_RP``, ``T_RAS``, ``T_RC``, ``T_RTP``,
       ``T_WR``, ``T_RRD_S``, ``T_RRD_L``, ``T_FAW``, ``T_CCD_S``, ``T_CCD_L``,
       ``T_CCD_L_WR``, ``T_WTR_S``, ``T_WTR_L``, ``T_RTW``, ``T_RTRS``,
       ``T_RFC``, ``T_RFCSB``, ``T_REFSBRD``, ``T_XP``, ``T_XS``, ``T_CKSRE``,
       ``T_CPDED``, ``T_WL`` in [7:0], then ``T_REFI`` in [15:0] at 0x0A0
   * - 0x0A4
     - ``T_PD``
     - RW, locked
     - 3
     - [7:0] minimum time in power-down, PDE to PDX (tPD 10 nCK)
   * - 0x0C0
     - ``DEV_MARK``
     - RW
     - 0
     - Byte ``2s + r``: [3] valid, [2:0] marked device of subchannel ``s``,
       rank ``r``
   * - 0x0C4
     - ``INT_STATUS``
     - RW1C
     - 0
     - [0] ``CE`` corrected line, [1] ``UE`` poison returned or stored, [2]
       ``DEGRADED`` device marked, [3] ``LOG_OVERFLOW``, [4] ``ADR_DONE``,
       [5] ``ISOLATION`` isolation ended, [6] ``RH_SWEEP`` sweep started
   * - 0x0C8
     - ``INT_ENABLE``
     - RW
     - 0
     - Same bits as ``INT_STATUS``
   * - 0x0D0
     - ``LOG_STATUS``
     - RO
     - 0
     - [4:0] records held (up to 16), [23:16] records lost to overflow,
       saturating
   * - 0x0D4
     - ``LOG_POP``
     - WO
     -
     - Any write removes the oldest record
   * - 0x0D8
     - ``LOG_DATA0``
     - RO
     - 0
     - Oldest record: [3:0] type, [4] subchannel, [5] rank, [8:6] device,
       [12:9] beat, [20:13] syndrome, [23:21] isolation result. Types: 1
       corrected, 2 uncorrectable, 3 poison read, 4 stored poison, 5 stray
       read data, 6 isolation start, 7 isolation result, 8 device marked
       (device field), 9 hard single-bit fault (device, beat and syndrome of
       the bit), 10 scrub correction, 11 scrub poison, 12 row-hammer sweep
       (rank, bank group, bank and row). Results: 0 clean, 1 transient, 2 hard
       single-bit fault, 3 device marked (device field), 4 several devices, 5
       skipped
   * - 0x0DC
     - ``LOG_DATA1``
     - RO
     - 0
     - Oldest record: [15:0] row, [18:16] bank group, [20:19] bank, [26:21]
       burst column
   * - 0x0E0 to 0x0EC
     - ``CE_COUNT``
     - RO
     - 0
     - Corrected lines of subchannel ``s``, rank ``r`` at 0x0E0 + 4 (2s + r),
       saturating
   * - 0x0F0 to 0x0FC
     - ``UE_COUNT``
     - RO
     - 0
     - Uncorrectable lines, same layout
   * - 0x100 to 0x17C
     - ``RH_REMAP``
     - RW, locked
     - 0
     - 16 entries of two words: [31] valid and [15:0] logical row at 0x100 +
       8i, [15:0] physical row at 0x104 + 8i
   * - 0x180, 0x184
     - ``ISO_COUNT``
     - RO
     - 0
     - Isolations ended in subchannel ``s`` at 0x180 + 4s: [15:0] all,
       [31:16] those with result hard single-bit fault
   * - 0x188, 0x18C
     - ``SCRUB_COUNT``
     - RO
     - 0
     - Subchannel ``s`` at 0x188 + 4s: [15:0] scrub passes, [31:16] scrub
       corrections and scrub poisons
   * - 0x190, 0x194
     - ``RH_MITIG_COUNT``
     - RO
     - 0
     - [31:0] neighbor refreshes completed in subchannel ``s`` at 0x190 + 4s
   * - 0x198
     - ``RH_SWEEP_COUNT``
     - RO
     - 0
     - Sweeps started, [15:0] subchannel 0, [31:16] subchannel 1

The C header ``include/qz_dmc_regs.h`` gives the same map.
