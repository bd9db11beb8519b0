Microarchitecture
=================

This document describes the units of Quezon-DMC and the signals between them.
What is visible at the ports and registers is specified in the interface
specification, which takes precedence where the two differ. Types named here
are declared in ``qz_pkg``.

Unit map
--------

.. code-block:: text

   qz_dmc
   |-- qz_sync            i_adr_req synchronizer
   |-- qz_regs            APB registers, error log, interrupt
   |-- qz_fe              AXI front end
   |   |-- qz_addr_map    line address to subchannel, rank, bank group, bank, row, column (x2: AW and AR)
   |   |-- qz_axi_wr      AW and W to line writes, B
   |   |-- qz_axi_rd      AR to line reads, tags, R
   |   `-- qz_rob         reorder buffer, one RAM per subchannel
   `-- qz_subch           one per subchannel
       |-- qz_rq          read queue, forwarding, read return
       |-- qz_wq          write queue, merge pipeline, write-data RAM
       |-- qz_sched       command arbitration and issue, direction, start-up
       |   |-- qz_bank_timing   per-bank and per-rank timing, bank table
       |   `-- qz_refresh       refresh machine, one per rank
       `-- qz_phy_if      command ports, write-data delay, read FIFO
           |-- qz_ecc_enc
           `-- qz_ecc_dec

Every unit is clocked by ``i_clk`` and reset by the synchronous active-low
``i_rst_n``. Valid and ready pairs follow the AXI rule: a transfer happens in a
cycle where both are high, and a valid, once raised, holds its payload until the
transfer.

Front end to subchannel
-----------------------

For each subchannel ``s`` the front end drives three channels.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Type
     - Meaning
   * - ``wr_valid``, ``wr_ready``, ``wr_line``
     - front end to ``qz_wq``
     - ``wr_line_t``
     - One line write with its 64-bit strobe. Lines are offered in AW order
       across subchannels. The transfer is the point at which the line counts
       as queued for B and fence purposes.
   * - ``rd_valid``, ``rd_ready``, ``rd_line``
     - front end to ``qz_rq``
     - ``rd_line_t``
     - One line read. The tag is allocated by the reorder buffer of the
       subchannel and is also the read-queue slot, so the read queue keeps no
       free list. A tag is never reused before its line has been read out of
       the reorder RAM, so its slot is always free when the tag is issued.
   * - ``ret_valid``, ``ret``
     - ``qz_rq`` to front end
     - ``rd_ret_t``
     - One line of read data for a tag, with its poison flag. There is no
       ready. At most one line per cycle. The reorder RAM write port is
       dedicated to this channel.

Read queue and write queue
--------------------------

Lookup
  In the cycle a read is inserted, ``qz_rq`` presents its address on
  ``lookup_valid`` and ``lookup_addr``. ``qz_wq`` answers in the same cycle with
  ``lookup_hit`` and ``lookup_slot``, naming the newest entry of that line
  (issued or not). On a hit ``qz_wq`` increments the pending-forward count of
  the slot in that cycle. A line accepted by ``qz_wq`` in an earlier cycle is
  always found, also while its data is still in the merge pipeline.

Forward readiness
  ``fwd_ok[WQ_DEPTH-1:0]`` is high for a slot whose strobes are complete (full,
  or filled by its RMW read) and whose last merge has left the merge pipeline.

Forward
  ``qz_rq`` raises ``fwd_req_valid`` with ``fwd_req_slot`` and ``fwd_req_tag``
  for a read whose slot has ``fwd_ok``. ``qz_wq`` accepts with ``fwd_req_ready``
  when the RAM read port is free, decrements the pending-forward count, and
  returns ``fwd_ret_valid``, ``fwd_ret_tag``, ``fwd_ret_poison`` and
  ``fwd_ret_data`` a fixed number of cycles later. ``qz_rq`` must hold room for
  the returned line before it raises the request.

RAM read-port priority in ``qz_wq``
  WR read-out, then the merge pipeline, then forwards.

Scheduler and queues
--------------------

Each queue picks its own candidates with an age matrix, from look-ahead
eligibility vectors that give the state of the next cycle. A pick is
registered, so the scheduler sees it one cycle later and checks it again
against the exact eligibility of that cycle, which includes every command
issued before it, so no programmed timing can be violated. A queue excludes
its registered candidate from the next pick, and keeps an untaken candidate
while the next pick finds nothing, so a request is never passed over only
because it was picked in the cycle of a blocking command. A row-hit bit counts
only while the bank table shows its bank open, because an auto-precharge
closes a bank without a row broadcast.

A pick runs in one cycle, from the timing counters through the eligibility
vectors and the age matrix into the candidate registers. To fit the clock, the
timing unit compares the programmed timings with the idle limits apart from
the command decode, and no eligibility bit waits on an adder. The busy marks
of the write-queue merge pipeline are registered, and a queue looks up the bank
state of its registered candidate with the address held in the candidate,
which is the entry's own address while the entry is live.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``bank_state[NUM_BANK_IDX-1:0]``
     - timing to queues
     - Open flag and open row of every bank, indexed ``{rank, bg, bank}``.
   * - ``can_act``, ``can_pre``, ``can_rd``, ``can_wr``
     - timing to queues
     - One bit per bank, a look-ahead. High when the command to that bank
       would meet every bank and rank timing in the next cycle, given every
       command issued before this cycle. A command issued in this cycle is not
       counted, and the scheduler's check in the issue cycle catches it.
       ``can_act``, ``can_rd`` and ``can_wr`` are also held low where a
       registered candidate that can issue in this cycle would block the
       command, so that a younger request cannot overtake an older one.
       ``can_rd`` and ``can_wr`` also require an open bank. ``can_act``
       requires a closed bank that is not reserved by refresh or held by
       another requester.
   * - ``row_bcast_valid``, ``row_bcast``
     - scheduler to queues
     - The row command issued in this cycle (``row_issue_t``). ACT sets the
       row-hit bit of entries of that bank whose row matches and clears the
       others. PRE, PREsb, PREab, REFab and REFsb clear the row-hit bits of the
       banks they close.
   * - ``bank_has_hit``
     - scheduler to queues
     - Registered OR of both queues' ``hit_any``. A PRE candidate is formed
       only for a bank without pending hits, unless the candidate is urgent.
   * - ``hit_any``, ``hit_multi``
     - each queue to scheduler
     - Per bank, at least one and at least two DRAM-bound entries of this queue
       are row hits. The scheduler sets auto-precharge on a column command when
       no other entry of either queue hits that row.
   * - ``rd_col_cand``, ``rd_row_cand``
     - ``qz_rq`` to scheduler
     - ``col_cand_t`` and ``row_cand_t``. ``urgent`` is set when the entry has
       waited longer than the starvation cap.
   * - ``wr_col_cand``, ``rmw_col_cand``, ``wq_row_cand``
     - ``qz_wq`` to scheduler
     - WR of a complete entry, RD of an RMW entry, and the oldest row command
       needed by an entry eligible in the current direction (RMW entries in
       both directions). ``urgent`` on an RMW candidate means a host read waits
       on the entry. ``urgent`` on a WR means it has waited longer than the
       write-age cap.
   * - ``*_take``
     - scheduler to the queue
     - The registered candidate of that port issues in this cycle.
   * - ``write_mode``
     - scheduler to queues
     - Current direction.
   * - queue status
     - queues to scheduler
     - ``qz_rq``: number of DRAM-bound reads and ``starved``. ``qz_wq``:
       occupancy and ``aged``.

A row command and a column command never go to the same bank in one cycle, and
a column command never goes to a rank that receives PREab, REFab, SRE or PDE in
that cycle.

Scheduler to PHY interface
--------------------------

``qz_sched`` drives ``row_issue`` (``row_issue_t``, ``ROW_NOP`` when idle) and
``col_issue`` (``col_issue_t``) in the cycle of issue. ``qz_phy_if`` registers
them onto the PHY ports. For a WR, ``qz_wq`` reads the slot's data in the
cycle after the take and presents ``wr_data_valid`` with ``wr_data``
(``wr_data_t``) exactly two cycles after the take. ``qz_phy_if`` encodes it and
sends it ``T_WL`` cycles after the WR appears on the PHY port. The write entry
is freed once its data has been read out, no forward is pending and no RMW read
of the slot is outstanding.

Read return
-----------

``qz_phy_if`` pushes ``{src, idx, rank}`` for every RD it sends and pops one
entry for every returned line. Read data that arrives while the FIFO is empty
is dropped. ``qz_ecc_dec`` decodes eight beats per cycle in two stages and
delivers one ``dec_line_t`` per line, with its verdict, to ``qz_rq`` (source
``SRC_HOST``, ``idx`` is the tag) and ``qz_wq`` (source ``SRC_RMW``, ``idx`` is
the slot). A host line whose verdict is uncorrectable on its first read is
read once more by the same entry. A line that is uncorrectable on both reads,
or stored poisoned, is returned with poison.

Write-queue pipeline rules
--------------------------

The ordering models (see Ordering models, Decisions for the specification)
fixed the internal rules of the write queue that the architecture left open.
The write-data RAM returns the old word when one address is read and written
in one cycle, so the merge pipeline keeps a done stage after its write stage
and both bypass into the merge stage. A slot has left the pipeline when no
merge for it sits in the fill buffer, the merge stage or the write stage, and
both ``fwd_ok`` and the WR candidate wait for that. RMW data has no ready, so
one fill is held in a buffer and enters the pipeline ahead of line writes. A
fill writes only the bytes that no line write had set when it entered. A line
write that arrives in the cycle of its entry's WR take opens a new entry. An
RMW read issued in the cycle in which a line write completes the strobes stays
outstanding, and its data is discarded on return. The read lookup sees the
queue as it was before the current cycle.

