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
   |-- qz_adr             ADR state, drain and done across subchannels
   |-- qz_regs            APB registers, interrupt
   |   |-- qz_regs_log    error log and counters, buffer in qz_rec_buf
   |-- qz_fe              AXI front end
   |   |-- qz_addr_map    line address to subchannel, rank, bank group, bank, row, column (x2: AW and AR)
   |   |-- qz_axi_wr      AW and W to line writes, B
   |   |-- qz_axi_rd      AR to line reads, tags, R
   |   `-- qz_rob         reorder buffer, one RAM per subchannel
   `-- qz_subch           one per subchannel
       |-- qz_rq          read queue, forwarding, read return, waiting reads
       |-- qz_wq          write queue, merge pipeline, write-data RAM
       |-- qz_sched       command issue, direction, start-up, look-ahead hold-back
       |   |-- qz_sched_arb     checks and fixed priorities of the command slots
       |   |-- qz_bank_timing   per-bank and per-rank timing, bank table
       |   |-- qz_refresh       refresh machine, one per rank
       |   `-- qz_power         power-down, drain, self-refresh entry and exit
       |-- qz_recovery    isolation queue, line block, pattern test, marking
       |-- qz_scrub       patrol scrub reads
       |-- qz_rh          row-hammer tracker
       |   |-- qz_rh_count      count-min tables, one per rank
       |   |-- qz_rh_table      recent-aggressor table, one per rank
       |   `-- qz_rh_mitig      trigger queue, remap, neighbor refresh, sweep
       |-- qz_log_merge   records of recovery, write queue and tracker, buffer in qz_rec_buf
       `-- qz_phy_if      command ports, write-data delay, read FIFO
           |-- qz_ecc_enc
           `-- qz_ecc_dec

Units that grow past about 600 lines of logic are split along their natural
boundaries, and the split is named in the unit's section below.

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

``qz_axi_rd`` takes an AR burst into a two-entry queue and splits the burst
at its head into line segments, one segment per cycle. Each segment passes a
request register, which looks up the address map, takes a tag and offers the
line read. The burst's size (limited to the bus width), its wrap mask and
whether it wraps within one line are formed as the burst enters the queue.
The head entry is held in a register of its own. A push into an empty queue
loads it directly and a pop loads it from the entry behind, so a burst is
split in the cycle after its AR handshake, and the splitter starts from
registers. The splitter keeps the page offset of the next segment and the
number of beats left, less one. A segment that is not the last of its burst
ends at a line boundary, so the next address is the next line (within the
wrap mask of a wrapping burst) and does not wait for the segment's length.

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

Pending requests per rank
  Each queue counts its valid entries per rank and drives ``rank_pending``
  (one bit per rank) to the scheduler. The count of a rank goes up when an
  entry of that rank is inserted and down when one is freed, with the rank
  taken from the inserted line and from the freed entry, so no entry is
  searched. Each queue inserts and frees at most one entry per cycle. The bit is a register, loaded with whether the next count is
  nonzero. A read-queue entry counts from its insert to the cycle in which its
  line goes to the front end, waiting and forwarded reads included. A
  write-queue entry counts from its allocation to its retirement, so an issued
  WR keeps its rank pending until its forwards and its discarded RMW data are
  done. The write queue retires the lowest freeable slot, found by a doubling
  prefix rather than a chain, and counts it as the late free of the count,
  because the retirement waits on the lookup of the same cycle.

Scheduler and queues
--------------------

Each queue picks its own candidates with an age matrix, from look-ahead
eligibility vectors that give the state of the next cycle. A pick is
registered, so the scheduler sees it one cycle later and checks it again
against the exact eligibility of that cycle, which counts the waits of every
command picked before it, together with the mask of the row command in
``row_issue_r`` (see Row issue pipeline), so no programmed timing can be
violated. A queue excludes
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

A candidate register takes the address of its pick from the one-hot grant,
not through the encoded index, and keeps its index, address and open flag
until the next pick. Only its one-hot copy and its held flag follow the take,
so the take does not reach the address registers. A column candidate is
not offered in a cycle in which ``row_bcast`` closes or opens its bank, and is
not kept into the next cycle, so the next pick forms it again from the
updated row-hit bits. The assertions ``a_bcast_drop`` and ``a_bcast_reform``
of ``qz_queue_cand`` check both.

The row-hit bits follow ``row_bcast`` and the bank table follows the row
command at the same clock edge, so a hit bit and the open flag of its bank
always describe the same command. An entry inserted in the cycle of a
broadcast to its bank takes its bit from that broadcast, because the bank
table does not show the command yet.

Until ``qz_sched`` drives ``row_issue_r`` on ``row_bcast``, ``qz_subch``
registers the broadcast for the two queues, so the queues already see the
command of the previous cycle. The bank table and the tracker still take the
command in the cycle of its pick. In that state a hit counts one cycle after
the ACT opens the bank in the table. A stale hit of an entry whose bank was
closed by an auto-precharge and opened on another row can be picked in that
cycle, but its candidate is not offered, because the hit bit is clear by
then. The register must be removed when the scheduler's broadcast becomes a
register, or the queues see every row command two cycles late.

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
       another requester. ``can_pre`` is held low while the bank's row
       belongs to a request (see Requesters of the command slots), so a
       queue does not pick a PRE that the scheduler would refuse.
   * - ``row_bcast_valid``, ``row_bcast``
     - scheduler to queues
     - The row command in ``row_issue_r`` (``row_issue_t``), picked in the
       previous cycle. ACT sets the
       row-hit bit of entries of that bank whose row matches and clears the
       others. PRE, PREsb, PREab, REFab and REFsb clear the row-hit bits of the
       banks they close.
   * - ``bank_has_hit``
     - scheduler to queues
     - Registered OR of both queues' ``hit_any``, without the read queue's
       during a drain. A PRE candidate is formed only for a bank without
       pending hits, unless the candidate is urgent.
   * - ``hit_any``, ``hit_multi``
     - each queue to scheduler
     - Per bank, at least one and at least two DRAM-bound entries of this queue
       are row hits. The scheduler sets auto-precharge on a column command when
       no other entry of either queue hits that row (the read queue's entries
       are left out during a drain).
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
   * - ``rank_pending``
     - each queue to scheduler
     - One registered bit per rank, high while the queue holds a request for
       that rank, including reads that wait for an isolation and RMW reads.
       The scheduler takes them as ``i_rq_rank_pending`` and
       ``i_wq_rank_pending`` for power-down and pull-in refresh.

A row command and a column command never go to the same bank in one cycle, and
a column command never goes to a rank that receives PREab, REFab, SRE or PDE in
that cycle.

Scheduler to PHY interface
--------------------------

``qz_sched`` picks at most one row command and one column command per cycle.
The column command (``col_issue_t``) leaves in the cycle of its pick, and
``qz_phy_if`` registers it onto the PHY ports. The row command is registered
once, in ``row_issue_r`` at the scheduler's output, and ``qz_phy_if`` drives
the PHY's row fields from that register without a register of its own. Both
commands therefore reach the PHY ports one cycle after their pick, as they
would with a combinational row issue.

For a WR, ``qz_wq`` reads the slot's data in the cycle after the take and
presents ``wr_data_valid`` with ``wr_data`` (``wr_data_t``) exactly two cycles
after the take. ``qz_phy_if`` encodes it and sends it ``T_WL`` cycles after
the WR appears on the PHY port. The write entry is freed once its data has
been read out, no forward is pending and no RMW read of the slot is
outstanding.

Row issue pipeline
~~~~~~~~~~~~~~~~~~

The row pick, in cycle ``t``, ends at ``row_issue_r``. The row takes of the
queues (``rd_row_take``, ``wq_row_take``) are still given in cycle ``t``, so
a queue advances in the cycle of its pick. The tracker, the recovery engine
and the scrubber form their requests from the bank table and the tracker
tells its own ACTs from the broadcast, so their row takes (``rh_row_take``,
``rec_row_take``, ``scrub_row_take``) are registered and given in ``t + 1``,
beside ``row_bcast``. In ``t + 1`` such a requester still presents the
request that was picked, and the scheduler refuses it. Everything that
follows the row state of the DRAM takes the command from ``row_issue_r`` in
cycle ``t + 1`` and shows it from ``t + 2``:

* the bank table and the rank timing in ``qz_bank_timing`` and
  ``qz_rank_timing``, the refresh machines, the power control and the row
  owners of ``qz_sched_arb``;
* the row-hit bits of both queues (``row_bcast`` is ``row_issue_r``);
* the open-row table of ``qz_phy_if``;
* the tracker's activation counts.

The timing counters apply the command in ``row_issue_r`` to their registered
counts in cycle ``t + 1``, as they apply the registered column command of the
cycle before, so the eligibility of ``t + 1`` already counts its waits. The
open flag and row of the bank table change from ``t + 2``. A timing counter
that starts on a row command loads one less than the programmed value,
saturating at 0, so that the later command may be picked ``T`` cycles after
the row command's pick, as before. The timing counters of column commands
still start in the cycle of the column pick.

The refresh machines and power control follow their take from
``row_issue_r`` as well. Their requests are registers, loaded from the next
state and the bank table of the cycle before, and dropped in the cycle of
their take. A refresh machine asks for its REF after its precharge without
the bank table, because its banks stay reserved and closed, so its steps are
at least two cycles apart. A power request is also dropped in the cycle
after its take, in which the bank table does not yet show the command, so
its commands are at least three cycles apart. It is dropped as well when its
rank changes state without a take (a drain that starts or ends), because it
was formed from the old state.

In cycle ``t + 1`` the tables do not yet hold the command in ``row_issue_r``,
so the scheduler's issue check masks, in that cycle only:

* every row or column command to a bank that the registered command acts on
  (the bank of an ACT or PRE, the same bank of every group for PREsb and
  REFsb, every bank of the rank for PREab, REFab, SRE, SRX, PDE and PDX),
  where a rank-wide command, PREsb or REFsb is refused when the registered
  command acts on any of its banks;
* every ACT of the rank of a registered ACT, so the ACT picks of a rank
  are at least two cycles apart and the tracker counts each ACT of a rank
  before the next one of that rank is picked;
* every ACT and REFsb to the rank of a registered REFsb.

An ACT of the other rank may be picked in ``t + 1``. The tracker raises
``rh_mitig_only`` in the cycle in which ``row_bcast`` carries an ACT that may
still take the last place of its trigger queue, so such an ACT is refused
only when the registered ACT could trigger. The look-ahead ``can_act`` of a
rank is held low while a queue's row candidate asks for an ACT of that rank,
because that ACT would mask the rank in the cycle in which the new pick is
checked. The ACTs of the other rank stay in the look-ahead.

The mask is decoded from ``row_issue_r`` alone, a register, so it adds no
logic between a candidate and the pick. The earliest later command to the
same bank or rank comes two cycles after a row command, which every value of
``T_RCD``, ``T_RP``, ``T_RAS``, ``T_RC``, ``T_RRD_S``, ``T_RRD_L``, ``T_RFC``,
``T_RFCSB``, ``T_REFSBRD``, ``T_XP``, ``T_XS``, ``T_CKSRE`` and ``T_CPDED``
below 2 meets, so these values are served as 2 and none is refused.

The row command reaches the PHY in the same cycle as before. A read that
needs an ACT waits one cycle more for its row-hit bit, which matters only
when ``T_RCD`` is 2 or less: its column command is picked at
``t + max(T_RCD, 3)`` instead of ``t + max(T_RCD, 2)``. For the same reason
a requester's ACT after its PRE, and its PRE after its ACT, come at
``t + max(T, 3)`` for ``T_RP`` and ``T_RAS``, because it forms them from a
table that shows the earlier command from ``t + 2``. With the reference
timing set the read latency of an idle controller does not change.

Look-ahead vectors (``can_*``) and ``bank_state`` come from the table
registers. The vectors count the waits of the command in ``row_issue_r`` but,
like ``bank_state``, not its change of the open row. A candidate formed from
them is checked again in its issue cycle, when the tables hold the command. A queue drops its registered column candidate when
``row_bcast`` closes or opens the candidate's bank, and forms it again from
the updated row-hit bits. An auto-precharge closes a bank without a
broadcast, but the ACT that opens the bank again on another row is
broadcast in the cycle in which the mask refuses every command to the bank,
so a kept candidate is dropped before it can meet a different open row.
The tracker, the recovery engine and the scrubber rest in the cycle after
their take, so their next request is formed from a table that shows their
command.

Candidates before the arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbitration picks among registered candidates only: the queues'
candidate registers, the registered requests of the recovery engine, the
scrubber and the tracker, and registered requests of the refresh machines
and the power control. A candidate whose bank was closed, opened, held or
blocked in the cycle of its pick is refused by the check and formed again.
When a row candidate and a column candidate that both pass their checks name
the same bank, the column command issues and the row command waits. The row
slot takes this from the checks of the column candidates, not from the
column slot's priority mux. The take of each column candidate follows from
the check bits and the fixed priority alone, and each row request compares
its bank with the bank of every column candidate beside the checks, so only
the takes reach the row slot late. A refresh or power command that needs its
rank or bank index free of column commands is checked the same way. The
auto-precharge bit of each column candidate is also formed from its own bank,
and the column command selects the finished bit.

The registered request of power control is checked again at the pick
against the eligibility vectors and the mask of its cycle, and PDE, PREab
and SRE also against the column commands of the rank. A PDE is picked only
while its rank is still idle, because work for the rank can have arrived
since the request was formed.

No input of ``qz_sched`` reaches ``o_row_issue`` or ``o_row_bcast`` in one
cycle. The paths from an input to an output that remain are the takes and
the column command, which belong to the pick cycle, the look-ahead hold-back
of ``can_act``, ``can_rd`` and ``can_wr``, ``o_running``, which follows the
enable, and ``o_sr_done``, which follows the write queue's occupancy and
``drain``.

Derived timing values
~~~~~~~~~~~~~~~~~~~~~

Every value that the scheduler and the timing tables derive from the timing
registers is held in settle registers of the unit that uses it: the longest
timing ``T_MAX`` and the quiet limit of the pull-in refresh, the ownership
limit ``T_RCD + T_MAX + 8``, the bound of a forced refresh's wait, the sums
of the auto-precharge waits (``T_RTP + T_RP``, ``T_WR + T_RP``), the
one-less load values of the counters and the turnaround comparisons. No
path runs from a timing register through an adder into a command decision
in one cycle. A settle chain is at most two registers long.

The scheduler serves the programmed values. ``qz_regs`` refuses the write that
sets ``CTRL.ENABLE`` while ``T_WTR_S``, ``T_WTR_L`` or ``T_WR`` breaks its
relation to ``T_WL`` (see Timing registers in the interface specification).
It compares the four registers into a register of its own every cycle, so
the compare lags them by a cycle. The refusal is decided in the access phase
of the ``CTRL`` write from that register and from a register of the setup
phase that marks a write setting ``ENABLE``, so no APB input and no adder
lies on the path to ``PSLVERR``. A timing write commits at the end of its
access phase, and the setup phase of the next access follows one cycle later
at the earliest, so the compare read in the access phase always holds every
committed value. Because an enabled controller has ``T_WTR_S`` and
``T_WTR_L`` above 1, the look-ahead hold-back treats a WR as blocking every
RD of its rank. The assertion ``a_write_timings`` of ``qz_sched`` checks the
relations while the scheduler runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - First register
     - Second register
   * - ``qz_sched``
     - Longest timing of each of five groups, ``T_RCD``
     - ``T_MAX + 8`` (quiet limit), ``T_RCD + T_MAX + 8`` (ownership limit)
   * - ``qz_sched``
     - Turnaround flags (a ``T_CCD_*``, ``T_RTW`` or ``T_RTRS`` above 1) of
       the look-ahead hold-back
     -
   * - ``qz_bank_timing``
     - Every timing less one, ``T_RTP + T_RP - 1``, ``T_WR + T_RP - 1`` and
       the flags of the bank loads and auto-precharge waits
     -
   * - ``qz_rank_timing``
     -
     - Flags of every rank timing less one above 0 and above 1

The bound of a forced refresh's wait, which only the simulation checks use,
is summed in two register steps as well. The timing
registers are locked while ``CTRL.ENABLE`` is 1, and an APB access takes two
cycles, so every derived value has settled before the access that sets
``CTRL.ENABLE`` ends. Configuration inputs of ``qz_subch`` that come from
locked registers are registered once on entry. The scheduler picks its first
command no earlier than two cycles after the enable reaches it, so every
value two settle registers behind its timing inputs has settled, provided
the enable passes as many entry registers as the timing values.

Read return
-----------

``qz_phy_if`` pushes ``{src, idx, rank}`` for every RD it sends and pops one
entry for every returned line. Read data that arrives while the FIFO is empty
is dropped. ``qz_ecc_dec`` decodes eight beats per cycle in two stages and
delivers one ``dec_line_t`` per line, with its verdict, to ``qz_rq`` (source
``SRC_HOST``, ``idx`` is the tag) and ``qz_wq`` (source ``SRC_RMW``, ``idx`` is
the slot). A host line whose verdict is uncorrectable on its first read is
read once more by the same entry. A line that is uncorrectable on both reads,
or stored poisoned, is returned with poison. The error fields of a line name
its lowest beat with a nonzero syndrome, that syndrome and the device of the
correction, and ``err_device`` is 0 for an uncorrectable verdict.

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


Requesters of the command slots
-------------------------------

Besides the two queues, four requesters reach the DRAM through ``qz_sched``.
Each presents a registered request and forms it again every cycle from the
bank table until its take, so a PRE whose bank a higher requester has closed
is dropped and a column request whose bank is no longer open on its row turns
back into an ACT request. A neighbor row counts as refreshed once its ACT
has issued. The scheduler checks every request against the exact
eligibility of its cycle and, for a column request, also checks that the
bank is open on the request's row.

.. list-table::
   :header-rows: 1

   * - Requester
     - Row port
     - Column port
     - Other signals to the scheduler
   * - ``qz_power``
     - inside ``qz_sched``: PREab, SRE, SRX, PDE, PDX
     - none
     - ``rank_asleep``: no command of any other requester to the rank
   * - ``qz_rh``
     - ``rh_row`` (``aux_row_t``, ACT or PRE)
     - none
     - ``rh_act_block`` per bank, ``rh_mitig_only``
   * - ``qz_recovery``
     - ``rec_row`` (ACT or PRE)
     - ``rec_col`` (``aux_col_t``, RD or WR, ``raw``)
     - ``rec_hold`` (valid and bank)
   * - ``qz_scrub``
     - ``scrub_row`` (ACT or PRE)
     - ``scrub_col`` (RD)
     - none

The row slot goes, highest first, to SRX of start-up, a forced refresh, the
power control when it wakes or puts a rank to sleep for ADR (PDX, PREab,
SRE, SRX), the tracker, the recovery engine, the host queues, the scrubber,
a non-forced refresh and PDE. The column slot goes to the recovery engine,
then the host queues, then the scrubber. A held bank (``rh_act_block``,
``rec_hold``) takes no ACT or PRE from a lower requester, and a column
command of a lower requester to a held bank carries no auto-precharge, so a
held bank stays as its owner left it. The tracker also holds the bank of
every other requester's ACT from the cycle after its broadcast until its
verdict, four cycles later. It has opened no row there, so a column command
to such a bank keeps its auto-precharge, and ``qz_sched_arb`` follows these
ACTs itself to tell this hold from the others. Without this, the read that
follows an ACT at the reference ``T_RCD`` would always lose its
auto-precharge, because the broadcast comes a cycle after the pick.
``rh_mitig_only`` stops the ACTs of
every requester but the tracker. The scheduler tells each requester its take
with ``*_take`` and gives the tracker every issued ACT through the row
broadcast.

Drain mode (``i_drain``) forces write mode, refuses host RD, ACT and PRE of
the read queue, and refuses scrub requests. RMW reads and everything above
the host in priority go on.

``qz_sched_arb`` keeps the owner of every bank's open row (see Row ownership
in the interface specification) in registers per bank: the requester (read
queue, write queue or scrubber), the entry index of the queue's candidate and
an age count. The ACT of one of these requesters sets them from
``row_issue_r``, with the requester and entry index registered at its take. They
clear in the cycle after the owner's column take (the same requester and
index, to the same bank), after the bank state shows the bank closed, while
``drain`` is high for a read or scrub owner, which is then not set either and
no longer counts from the first cycle of the drain, and when the age reaches
``T_RCD + T_MAX + 8``. ``qz_sched`` registers the longest timing and forms the
limit from it a cycle later. The owned bits stop the PREs of the host queues
and the scrubber in the issue check, mask ``can_pre`` and count as held banks
for a refresh below its postponement limit. A scrub-owned bit also keeps
auto-precharge off the column commands of other requesters to the bank. Only
registered bits reach the slot checks, so ownership adds no logic between a
candidate and the row issue.

The ACT spacing of the tracker (no ACT of a rank in the cycle after another)
is applied in ``qz_bank_timing`` as a floor of 2 on ``T_RRD_S`` and
``T_RRD_L``.

Recovery engine
---------------

``qz_recovery`` takes isolation requests on three ports, from ``qz_rq``,
``qz_wq`` and ``qz_scrub`` (``iso_req_t`` with valid and ready, fixed
priority RMW, host, scrub), merges a request equal to a queued or running
line, and queues the rest in a four-entry FIFO. A request whose line is queued
or running is taken at once. Of the other requests, the one of highest
priority is taken in each cycle. It is queued if the FIFO has room and
dropped otherwise. The last free entry is kept for requests whose ``uncorr``
bit is set, which a queue sets after an uncorrectable pair, so a request
without it is queued only while two or more entries are free. In its release cycle the running line no longer merges, so
a read that starts to wait in that cycle gets an isolation of its own.

A request that is taken but neither queued nor merged is refused. Each port
has a refused output for this, which is high in the cycle of the take, beside
the port's ready:

.. list-table::
   :header-rows: 1

   * - Output
     - Port
     - High when
   * - ``o_rmw_req_refused``
     - ``qz_wq``
     - the request is taken with the FIFO full, or with one entry free and
       ``uncorr`` clear
   * - ``o_host_req_refused``
     - ``qz_rq``
     - as for ``qz_wq``, or in drain mode
   * - ``o_scrub_req_refused``
     - ``qz_scrub``
     - as for ``qz_wq``, or in drain mode

A refused line is neither queued nor running in the next cycle, so no
isolation follows from that request. A refusal can fall in a release cycle,
in which ``iso_done`` is also high. That ``iso_done`` belongs to an isolation
that started before the refusal, and the three or four queued lines still
give at least one more ``iso_done`` after it. A scrub request refused in drain
mode has no isolation to wait for.

The engine runs one isolation at a time as a sequence of steps, each of which
issues one command pair or waits:

.. list-table::
   :header-rows: 1

   * - Step
     - Action
   * - ``BLOCK``
     - drive ``blk`` with the line, log isolation start, wait ``T_WL + 2``
   * - ``READ``
     - RD with normal decoding, keep the raw line (640 bits), the corrected
       data (512 bits), the verdict and the corrected beat and bit
   * - ``ZERO_WR``, ``ZERO_RD``
     - raw WR of pattern A, raw RD, sum up the failing bits of each device
   * - ``ONE_WR``, ``ONE_RD``
     - the same with the complement of pattern A
   * - ``CLASSIFY``
     - the result table of the specification, ``mark_set`` if one device
       fails at two or more bits
   * - ``RESTORE``
     - WR of the corrected data, the poison signature or the saved raw line
   * - ``RELEASE``
     - log the result, drop ``blk``, pulse ``iso_done`` with the line and
       ``iso_bit`` with the hard single-bit fault

A raw read returns on ``dec_line`` with source ``SRC_RECOVERY`` and its
beats on ``raw_line``. The engine owns one outstanding command at a time,
so the result always belongs to the step that waits for it. It drives
``rec_hold`` for the line's bank from ``READ`` to the take of the
``RESTORE`` WR, waits for read data included. Its requests are formed from
the bank table of the previous cycle, and none is presented in the cycle
after a take, so that the table already shows the command. Its row take
comes a cycle after the pick, with the command in ``row_issue_r``. ``iso_busy`` is
high while an isolation runs or is queued, from the cycle after a request is
queued to the release, and the queues read it to choose between poison and
waiting. ``iso_done`` is high in the release cycle, in which ``blk`` is
already low. In drain mode the engine goes on until its FIFO is empty and
refuses new host and scrub requests, and ``o_idle`` also waits for the write data of
the last WR. A reset clears the FIFO and the step.

The engine is split in two. ``qz_recovery`` holds the request ports, the
FIFO, the steps, the command requests and the records.
``qz_recovery_data`` holds the saved line, the pattern-test summary and the
write-data pipeline.

The pattern test keeps no map of failing bits. In the cycle a pattern line
returns, one OR tree per data cycle of 8 beats and per device reduces the
64 bits that differ from the pattern to a summary: any bit failed, two or
more failed, and the beat and lane of the first. The summaries of both data
cycles are registered, and in the next cycle they are merged with each other
and with the summary of the first read-back. A device whose only failing
bits in both read-backs sit at the same position has one failing bit. The
summary of the second read-back is merged in the first cycle of
``CLASSIFY``, and the result is decided in the second.

The step also keeps the failing bits of the beat that ``READ`` corrected.
For the one failing device ``d`` it multiplies the corrected syndrome by the
inverse block of ``d``. If the correction lies outside ``d`` and every bit of
that product is a failing lane of ``d`` in that beat, an error of ``d`` could
have caused the syndrome, and the line is stored poisoned. If it lies
outside ``d`` otherwise, the corrected data is written back. The log record
of a hard single-bit fault takes the device, beat and ``H`` column of the
failing bit from the summary.

In the release cycle ``iso_bit`` carries the beat and the ``H`` column of the
failing bit when the result is a hard single-bit fault at the very bit that
step 2 corrected, and a column of 0 otherwise. The hard-fault event of ``ISO_COUNT`` is raised in the same cycle
as the isolation-end event, so both halves of the count step together.

The queues release a corrected line of a rank without a mark only after an
isolation of that line, and only when the read corrected the bit that
``iso_bit`` gave at the end of that isolation, whatever faults earlier
isolations found in it. A read-queue entry forgets that bit when the write
queue takes a WR of its line (``wr_issue``, the taken candidate's line, a
cycle later) or ``blk`` names its line. A write-queue entry forgets it on
``blk`` alone, because no other WR of its line can issue while its RMW read
is outstanding.

Waiting reads in the queues
---------------------------

A read-queue entry and the RMW state of a write-queue entry gain a waiting
state, a refused bit, a verified bit and the hard bit of the isolation that
verified it (beat and ``H`` column, 12 bits, column 0 for none). A decoded line whose verdict asks for
an isolation sends the request through the queue's request register, if that
is free, and puts the entry into the waiting state in the same cycle. Starting
a wait clears the verified bit, so a verification of an earlier wait never
releases a correction. The register keeps the index of the entry that loaded
it, with a valid bit that is cleared when the engine takes the request or the
entry leaves its wait. A new wait sets the refused bit when the register is
busy, and clears it otherwise. The bit is also set when the
recovery engine raises ``iso_req_refused`` with its ready while the register
holds the entry's request, and it is cleared when the entry leaves the wait.
``blk`` removes entries of the blocked line from the column picks one cycle
after it appears, and the scheduler refuses a host column request on the
blocked line in the first cycle, so the block is exact. A read-queue entry counts its waits after uncorrectable pairs and after
unreleased verified corrections in one 2-bit count, and a write-queue entry
its waits after unreleased verified corrections, for the rule that a third
wait is not started (poison, or a fill poisoned). An uncorrectable pair of a
read-queue entry returns poison at once only when it loads the request
register while ``iso_busy`` is low. With the register busy the entry waits,
refused, as when an isolation runs. A verified entry's uncorrectable pair
returns poison and loads no request.

A waiting entry becomes a first read again in the cycle after one of these:

.. list-table::
   :header-rows: 1

   * - Event
     - Entries released
     - Verified bit
   * - ``iso_done`` names a line
     - waiting entries of that line
     - set, with the hard bit from ``iso_bit``
   * - ``mark_set`` names a rank
     - waiting entries of that rank
     - unchanged
   * - ``iso_done`` of any line
     - waiting entries with the refused bit set, and the entry whose request
       is refused in this cycle
     - set on a line match
   * - ``iso_busy`` low and the request register empty
     - every waiting entry
     - unchanged

The last row is a safeguard that never releases an entry while every refusal
is reported, because the end of an accepted request's isolation comes before
``iso_busy`` falls. It keeps an entry from waiting forever if a request is
ever dropped without ``iso_req_refused``.

Only the waiting entries take the verified bit, so it always means that an
isolation of the line ended after the read was issued. A verified read whose
verdict is corrected under normal decoding is released only when its beat
and syndrome equal the entry's hard bit. Otherwise it waits again and sends a
new request, which clears the verified bit, as for a first corrected read. An entry that decides
to wait in a cycle in which one of the first three events would release it
would miss the event, so it is read again at once instead, with its verified
bit set on a line match. Its request is still sent. An ``iso_done`` of another line in that
cycle does not release an entry whose request goes to the register, because
its own isolation is still to come. A request that is still in the register
when the isolation of its line ends leaves its entry released by the line
match, and when the request is taken later it only adds an isolation of the
line. Its index is no longer valid then, so a late refusal sets no refused
bit. The recovery engine merges no request into a running isolation in its
release cycle, so a merged request always sees the end of the isolation it
joined. A refusal in the cycle of an ``iso_done`` releases its entry at once,
because the refused bit would only be set a cycle later. The read
queue chooses between poison and waiting for an uncorrectable pair with
``iso_busy`` of the cycle in which the second line returns. Waiting read-queue
entries are not DRAM-bound, so they count neither for the direction nor for
starvation, but they keep the queue from being empty.

The write queue judges an RMW line when it returns, against the entry's
strobes at the start of that cycle. A retry or a wait clears the outstanding
read at once, and a fill passes the fill buffer as before, where it is dropped
if a host write has made the entry full meanwhile. A host write can also make
a waiting entry full, so its WR issues without the old line, and the entry
leaves its wait when it retires. A line that is stored-poisoned, or
uncorrectable twice after an isolation of its line, fills the entry poisoned.
The WR of a poisoned entry writes the poison signature, and in the cycle of
its data the write queue sends a stored-poison record of the line to the log
merge. A full-line write that clears the poison before the WR leaves no
record. The command picks of the write queue (eligibility, age
matrix and candidate registers) are split into ``qz_wq_pick``.

The queues and the scrubber share these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Used by
     - Holds
   * - ``qz_queue_cand``
     - ``qz_rq``, ``qz_wq_pick``
     - One registered candidate with its one-hot copy, and its check against
       the entry flags and the bank table in the next cycle
   * - ``qz_blk_hit``
     - ``qz_rq``, ``qz_wq``
     - The blocked-line flag of every entry
   * - ``qz_iso_req_reg``
     - ``qz_rq``, ``qz_wq``, ``qz_scrub``
     - The isolation request register
   * - ``qz_iso_wait``
     - ``qz_rq``, ``qz_wq``, ``qz_scrub``
     - The refused bits, the register's entry index, the release of
       waiting entries, and the hard bit of each verified entry with its
       match against the deciding read (the scrubber ties the hard-bit
       inputs off)
   * - ``qz_rank_count``
     - ``qz_rq``, ``qz_wq``
     - The per-rank counts and ``rank_pending``

PHY interface
-------------

The column issue carries a ``raw`` bit. For a raw WR the PHY interface takes
the recovery engine's 640-bit beats unchanged. For a WR of the recovery
engine without ``raw`` it encodes the engine's data. The recovery engine
presents its write data two cycles after the take, as the write queue does.
The read FIFO entry keeps ``raw``, and the decoder passes the received beats
of a recovery read on ``raw_line`` beside ``dec_line``. ``dec_line`` carries
the rank and whether the line was erasure-decoded, so a queue tells a
provisional correction from an erasure correction.

Patrol scrub
------------

``qz_scrub`` counts ``SCRUB_INTERVAL``, keeps one line position per rank and,
when the interval ends, requests one read per rank through ``scrub_row`` and
``scrub_col``. Its row candidate is an ACT when the bank is closed and a PRE
when it is open on another row and no queue has hits there. Decoded lines of
source ``SRC_SCRUB`` return to it. It retries an uncorrectable line once and
requests isolations as the specification says. A new interval does not start
before the previous reads have ended, so at most one read per rank is
outstanding.

The last count of the interval and the flag that the interval is 0 are
held in settle registers, so a new ``SCRUB_INTERVAL`` takes effect one cycle
after it reaches the scrubber.

Each rank is idle, wants a read, has one out, or waits after an isolation
request. A round sets every rank to want a read. The requests are formed again
each cycle from the bank table and registered, the lowest rank first on each
port, and a port rests for one cycle after its take. The row take comes a
cycle after the pick, with the command in ``row_issue_r``. A PRE waits for the
queues' hits (``bank_has_hit``) until the rank has wanted its read for more
than ``STARVE_CAP`` cycles. The column request is dropped in the cycle of a
matching ``blk``, and both requests are dropped in every cycle of drain mode
or a disable. A returned line is matched to its rank by ``dec_line.rank``.
``o_pass`` is a one-cycle pulse after the wrap of the last rank.

A rank whose line asks for an isolation loads the request register if it is
free and waits. The register keeps the rank that loaded it. When the recovery
engine takes the request without ``iso_req_refused``, the rank goes on to its
next line. A rank that found the register busy, or whose request is refused,
sets its refused bit and keeps waiting. A waiting rank wants its line again
after an ``iso_done`` while its refused bit is set, or after a ``mark_set`` of
its rank, and goes on to its next line after an ``iso_done`` of its own line.
A refused rank goes idle at the same line when scrubbing stops. A waiting rank
keeps the round open, so the next round starts only after its wait.

Row-hammer tracker
------------------

``qz_rh_count`` keeps, per rank and hash, one single-port RAM of 2,048 words
behind ``qz_ram_sp``. A word holds the eight counters of eight consecutive
hash values of one bank (bank in address bits [10:6], hash bits [8:3] in
[5:0], hash bits [2:0] select the counter), and a counter is 16 + 16 + 2
bits, so a word is 272 bits. The pipeline of one ACT is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - ``t``
     - ACT issued, hashes computed from the broadcast row
   * - ``t + 1``
     - RAM read of both hashes
   * - ``t + 2``
     - epoch update and increment of the selected counter, RAM write; sums
       registered
   * - ``t + 3``
     - minimum of the sums, recent-aggressor table lookup registered
   * - ``t + 4``
     - compare with the threshold, table update, trigger

An ACT every two cycles per rank keeps the read of one ACT out of the write
cycle of the previous one. Two ACTs to one counter two cycles apart see each
other because the write of ``t + 2`` precedes the read of ``t + 3``. The
ACT-block bit of a bank is set from the ACT until its verdict at ``t + 4``,
and from a trigger until its neighbor refresh ends. The trigger point that
the compare of ``t + 4`` uses (``RH_THRESHOLD`` less 8) is registered in
``qz_rh``, which keeps its subtraction off the path of the verdict. It follows
a write of the register a cycle later, which no ACT can see, because the
register is locked while the controller runs. After reset the tables
are cleared by writing the 2,048 words, and ``o_ready`` holds the scheduler
in its idle state until then.

``qz_rh_table`` holds 16 entries per rank in flops and is searched in
parallel. ``qz_rh_mitig`` holds the trigger queue, the remap lookups, the
neighbor sequence (up to four ACT and PRE pairs) and the sweep (a row
counter per running sweep, a 32-bit pending mask per rank, and the pending
sweeps in request order with their rows for the record). After the last PRE of
a sweep the tracker writes the bank's words by stealing RAM cycles in which no
ACT of the rank is counted, and then clears the bank's table entries in a
cycle without a lookup of that rank. The bank is held until then.

The window counter starts when reset ends, and an ACT at ``t`` is counted in
the epoch of ``t + 2``. The sweep requests of a verdict are registered and
join the pending list one cycle later, so the eviction choice and the list
update fall in separate cycles. The tracker tells its own sweep ACTs from the
take, which comes with the broadcast of the ACT, so a tracker ACT is never
issued without its take.

The take in ``t + 1`` refers to the request shown in the pick cycle ``t``.
The registered request is formed again in ``t + 1`` and can pass there from
the sweep to a starting neighbor refresh, which comes first, or back. The
tracker therefore keeps the owner and the command of the request of the cycle
before in ``picked_sweep_r`` and ``picked_act_r`` and applies a take to them,
not to the request it shows in the take's cycle.

Mitigation-only flag
~~~~~~~~~~~~~~~~~~~~

The trigger queue holds eight triggers. Its used places are the queued
triggers, the running one included until its last PRE, and the ACTs in
stages ``t + 1`` to ``t + 4`` of the count pipeline, whose verdicts are still
pending. ``o_mitig_only`` stops the ACTs of every requester but the tracker
in the cycle of their pick. It is asserted in these cases:

.. list-table::
   :header-rows: 1

   * - Used places
     - ``row_bcast`` in the same cycle
   * - 4 or more
     - any command or none
   * - exactly 3
     - a counted ACT, that is an ACT of any requester but the sweep

The scheduler picks an ACT in the cycle before its broadcast, and the ACT in
``row_bcast`` enters the count pipeline a cycle after the broadcast. The
second case counts it as a possible trigger already in its broadcast cycle.
Without it, an ACT of another rank could be picked while the queue shows
three used places and the ACT of the cycle before is still in ``row_bcast``.
Both would be counted, and a running neighbor refresh would find three free
places for its four ACTs. A trigger of its last ACT would then find the queue
full and turn into a sweep. With both cases, every ACT of another requester
enters the count pipeline with at most three places used before it.

Both terms are decoded from registers: the broadcast from ``row_issue_r`` and
the tracker's own row take, and the used places from the queue count and the
valid bits of the count pipeline. The flag is therefore still formed in a
few gates after registers and reaches the scheduler early in the cycle.

Two assertions check the flag at the broadcast of an ACT of another
requester: ``a_mitig_only`` in ``qz_rh`` that the flag was low in the cycle
before (the pick cycle), and ``a_act_room`` in ``qz_rh_mitig`` that at most
three places are used before the ACT is counted.

Power control and ADR
---------------------

``qz_power`` is part of ``qz_sched``. Per rank it keeps an idle counter and a
state (awake, power-down, precharging for self-refresh, self-refresh). PDE
is its lowest request and PDX, PREab, SRE and SRX rank just below a forced
refresh. It drives ``rank_asleep`` to the scheduler's other requesters and
pauses the refresh machine of a rank in self-refresh, which restarts with no
debt after SRX. The waits of ``T_XP``, ``T_XS``, ``T_CKSRE``, ``T_CPDED`` and
``T_PD`` are counted in ``qz_rank_timing``, so the eligibility vectors stay
exact, and the vectors of a rank that ``qz_power`` holds are low.

Outside a drain a rank in self-refresh asks for SRX once ``T_CKSRE`` allows.
In a drain it asks only when its own drain work wakes it: a write-queue entry
or candidate of the rank, or a request or held bank of the tracker or the
recovery engine. Held host reads and scrub requests do not wake it, because
the rank would get SRX again after every SRE. The wake is registered, so no
candidate reaches ``o_sr_done`` in one cycle, and a registered SRX that a
drain does not need is withdrawn at the port of ``qz_power``. The scheduler
therefore checks an SRX against its timing only. ``o_sr_done`` counts a rank
only while it is in self-refresh for ``T_CKSRE`` and no SRX to it is wanted,
registered, or taken and not yet stepped, so ``o_adr_done``, a register
behind it, is never high in the cycle of an SRX pick or the cycle after.
``o_awake`` is high while every rank is awake or in power-down and each rank
that has left self-refresh has passed ``T_XS``. It follows ``rank_ready``
through a register, because ``rank_ready`` allows a pick whose command
reaches the PHY a cycle later, and the readies must not rise before ``T_XS``
has passed at the PHY.

The queues report per rank whether they hold a request for it
(``rank_pending``), so power control sees the host work of each rank. A
rank is idle for power-down only while neither queue has a request pending
for it, no other requester names the rank, its banks are closed, no refresh
of the rank is requested or owed, and ``qz_phy_if`` reports no read of the
rank in flight and no write data of the rank pending (``phy_rank_idle``, a
count of reads in flight and a shift register of WRs per rank). A rank in
power-down wakes when a queue reports a request for it, a candidate or row
hit names it, another requester names it, or a refresh is owed, so a request
wakes only the rank it needs. An owed
refresh goes when no candidate or row hit has named the rank for 15 cycles.
A pull-in is kept off while either queue reports a request for the rank, the
write queue holds an entry, or a candidate or row hit names the rank, and
until the rank has been quiet for 8 cycles more than the longest programmed
timing, counted from start-up and from its last host command. The quiet time
alone does not cover a read that waits for the direction to turn while
requests of another rank hold the read queue's row candidate, so the
per-rank report is needed as well. A pull-in gives up its precharged banks
when work arrives, so a pulled-in REF never waits in front of a request.

``qz_sched_arb`` holds the checks of every request against the eligibility of
its cycle, the held banks, the blocked line and the fixed priorities of both
slots, and forms the issued commands. ``qz_sched`` keeps the start-up, the
direction, the rank activity and the look-ahead hold-back.
``qz_adr`` in ``qz_dmc`` registers the synchronized request, stops the
front end's acceptance, drives ``drain`` to every subchannel, and raises
``o_adr_done`` when every subchannel reports its ranks in self-refresh for
``T_CKSRE``. A subchannel starts its SRE sequence only when ``qz_adr`` tells
it that the front end holds no write and its own write queue, PHY write
pipeline, recovery engine and tracker are idle.

The front end holds no write when its AW queue and line buffer are empty
(``o_wr_idle``). For the PHY write pipeline ``qz_adr`` takes the subchannel's
``o_phy_idle``, the PHY interface's idle, which also waits for reads in
flight. The subchannel's drain-idle must then hold for eight cycles
(``DRAIN_SETTLE``), so that an uncorrectable read that has just left the PHY
interface reaches the recovery engine with its isolation request before the
SRE sequence starts. Drain-idle must never rise while a write, an isolation
or a neighbor refresh or sweep of the subchannel is pending anywhere, in the
front end, a queue's isolation request register or a held bank of the
tracker included, and ``qz_dmc`` asserts this against the state of those
units. ``qz_adr``
decides at the rising edge of the synchronized request whether the controller
has started, which it has once any command is on the PHY ports or a write was
accepted. An ADR before that start holds the enable to the subchannels low
until the request falls, so no start-up command goes out during it.
Acceptance stops in the first cycle in which the synchronized request is
high, and ``drain`` follows one cycle later from a register. Acceptance stays
stopped while ``drain`` is high and until every subchannel reports
``o_awake``. The same stop (``adr_hold``) goes to every subchannel, where it
keeps each rank from counting as idle for power-down.

Log merge
---------

``qz_log_merge`` takes the records of ``qz_recovery``, ``qz_wq`` and
``qz_rh`` of one subchannel (at most one each per cycle), queues them in a
four-entry buffer, and offers one per cycle to the log after the record of
``qz_phy_if``, which has no buffer. The log takes two records per subchannel
per cycle. The stored-poison record of the write queue comes with the WR of
its entry, which issues only after the fill, so it reaches the log after the
poison-read record of the RMW read.

The buffer is ``qz_rec_buf``, which the error log in ``qz_regs_log`` also uses
with 16 entries and the log's pop. It stores the records of one cycle in input
order while it has room, a pop of the same cycle included, and reports the
rest as lost. ``qz_regs`` decodes a read of ``LOG_DATA0`` or ``LOG_DATA1`` in
the setup phase and selects the head record in the access phase, so no APB
input reaches the log entries in one cycle.
