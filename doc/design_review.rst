Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show with a failing case. A second review of the plan added the
cases D1 to D6, and the tests and the synthesis runs found V1 to V8 in
the design as built. The extension with the recovery engine, the scrubber,
the row-hammer tracker and the ADR drain with power-down was reviewed in the
same way before its RTL, which added E1 to E17. The fixes that followed a
reading of the built code (row ownership against a scheduler livelock,
per-rank power-down and targeted re-reads of waiting reads) were reviewed
the same way before their RTL, which added S1 to S5 and Q1 to Q5. The
reading of the built code itself gave C1 to C6. The
per-rank PHY idle of power-down and the pull-in rule were reviewed after
their RTL, which added P1 to P3. The row issue register, the registered
requests of refresh and power control and the settle registers of the
derived timing values were reviewed before their RTL, which added T1 to T9.
The ACT mask per rank with the tracker's count of the broadcast ACT, the
check of the write timings at enable and the head registers of the
front-end queues were reviewed before their RTL, which added U1 to U4.
The release RTL held the faults V9 to V17. Their fixes (the ADR request
that returns before the ranks are awake, the classification of one
failing bit and the removal of the known hard-fault release) were reviewed
before their RTL, which added W1 to W14. The RTL of those fixes held the
faults V18 to V21, and their fixes (requests from every uncorrectable pair,
the isolation entry kept for them, the release of a verified correction only
at its isolation's hard bit and the count of hard faults at the end of an
isolation) were reviewed before their RTL, which added X1 to X10.
Each row below gives the failing case in short, its severity,
the fix taken into the design or the specification, the test or run that
covers it and its result at the current RTL. A test named in the table is in
the test plan (the testbench README). A result of pass means that every test
and proof named in the row passed in the last CI run (``make test``, ``make
formal``), and a run outside CI gives its own result. A row whose fix was
taken out again says so.

.. list-table::
   :header-rows: 1
   :widths: 5 31 7 27 20 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result
   * - R1
     - Two partial writes merge into one write-queue slot in consecutive
       cycles. The RAM has no write mask, so the second read-merge-write reads
       the word from before the first and writes the first write's bytes back
       stale.
     - high
     - Every writer of the write-data RAM passes one in-order read-merge-write
       pipeline with a same-slot bypass into the merge stage. B, forwarding and
       WR read-out use a word only after it has left the pipeline.
     - Write-queue testbench case "R1: byte writes at spacings 0..4 around an
       RMW fill". Write-queue pipeline model. Top-level tests
       ``same_line_spacing`` and ``order_bypass``.
     - Pass
   * - R2
     - A partial write waits for its RMW read, a read of the line waits for
       the merge, and the scheduler stays in read mode below the watermark. Or
       partial writes fill the queue and write mode has no eligible WR.
     - high
     - RMW reads are eligible in both directions and urgent when a host read
       waits on the entry. A write-age cap forces write mode.
     - Top-level tests ``r2_partial_under_reads`` and ``r2_partial_only_queue``,
       each with a cycle bound.
     - Pass
   * - R3
     - Refresh precharges one bank index bank group by bank group, and host
       ACTs reopen the first banks before REFsb is eligible, so the refresh
       debt passes its limit.
     - high
     - A forced refresh reserves its banks until the REF issues. PREsb is in
       the command set.
     - Scheduler testbench, saturating traffic to one bank index with
       same-bank and then all-bank refresh. Top-level tests
       ``r3_refresh_samebank`` and ``r3_refresh_allbank``, checked by the
       device model.
     - Pass
   * - R4
     - A row at the threshold triggers a neighbor refresh on every later ACT,
       because shared counters are never decremented, and the mitigations
       trigger each other.
     - high
     - A recent-aggressor table with exact counts takes over for rows that
       have triggered. W is sized for twice the peak ACTs per window.
     - Tracker unit testbench (``make test-rh``), victim limit checked on
       every ACT. Top-level tests ``rh_double_sided_long`` and
       ``rh_many_sided``, checked by the device model.
     - Pass
   * - R5
     - A read marked to forward from write entry E waits for the RAM read port
       while E is freed and reused for another line, and the forward returns
       the other line's data with OKAY.
     - high
     - Each write entry counts its pending forwards and is freed only when the
       count is zero.
     - Write-queue testbench case "R5: drain with read-backs while the RAM
       read port is busy". Both ordering models. Top-level tests
       ``r5_forward_reuse``, ``order_fwd_count`` and ``order_host_fwd_count``.
     - Pass
   * - R6
     - A mitigation holds a bank when ADR arrives, drain mode runs only writes,
       and a queued write to that bank never issues.
     - high
     - Drain mode runs pending and newly triggered neighbor refreshes first on
       a held bank, and the drain bound counts them.
     - Top-level test ``adr_during_mitigation``, with the drain bound printed
       beside the measured drain.
     - Pass
   * - R7
     - A stuck device disturbs one beat of a sparse line, the error aliases to
       a single-bit syndrome of another device, and wrong data returns as
       corrected.
     - high
     - A corrected line in a rank without a mark is provisional and is
       verified by the isolation test before release.
     - Top-level test ``r7_alias_stuck_device``: no aliased line returns as
       OKAY and the stuck device ends marked.
     - Pass
   * - R8
     - A device dies, an acknowledged partial write's RMW read fails during
       another line's isolation, the write is dropped, and after the mark the
       old data reads back clean.
     - high
     - Reads that fail during an isolation wait and read again. Full-strobe
       entries are always written. An RMW line still uncorrectable is written
       poisoned with the host bytes.
     - Top-level tests ``ecc_stored_poison`` (poisoned RMW),
       ``dead_device_random`` and ``two_failing_lines`` (reads that wait
       during an isolation recover), and the write-queue testbench's
       isolation cases.
     - Pass
   * - R9
     - A row takes almost the threshold of ACTs before and after a window
       reset, so its neighbors see nearly twice the threshold.
     - high
     - Counters keep the previous window's count, the estimate is the sum, and
       the window is at least tREFW. The device model tracks periodic refresh
       per bank.
     - Top-level tests ``rh_window_straddle`` and ``rh_window_collision``,
       with the device model's refresh window shortened as the test plan
       says. Tracker unit testbench, tests ``window_roll`` and
       ``epoch_wrap``.
     - Pass
   * - R10
     - A reset in mid-traffic leaves read data in flight that is matched to
       the first new read. After a power loss the ranks are in self-refresh
       and no SRX is sent.
     - high
     - AXI stays not ready until enable. Enable waits for PHY init complete.
       Read data with no read outstanding is dropped. The resume start mode
       sends SRX and waits tXS.
     - Top-level tests ``reset_mid_traffic``, ``start_first_cycle`` and
       ``adr_resume`` (ADR, power loss, resume start mode, journal read
       back).
     - Pass
   * - R11
     - With a tag waiting for its predecessor to finish and a registered flag,
       a single-ID sequential stream returns a line every other cycle.
     - high
     - A tag is eligible once its predecessor's last beat has left the RAM,
       and a two-line output FIFO absorbs RREADY.
     - Top-level test ``perf_seq_read`` (one ID, one line per cycle on R).
     - Pass
   * - D1
     - A read of a line with a soft error issues, a full write to the line is
       acknowledged and written, and the recovery of the earlier read restores
       the old corrected data over the acknowledged write.
     - high
     - Isolation first blocks the line and waits for its issued writes, then
       reads the line again and takes the verdict and saved data only from
       that read.
     - Top-level test ``iso_write_race``. Host ordering model, with its
       counterexample run that removes the wait for issued writes.
     - Pass
   * - D2
     - One stuck cell gives a corrected line, the pattern test fails in that
       device only, the device is marked, and erasure decoding later turns a
       single-bit error in another device into silent corruption.
     - high
     - A pattern test in which exactly one bit fails logs a hard
       single-bit fault and marks nothing (row V11).
     - Top-level tests ``ecc_case_a``, ``iso_stuck_check_flip``: a hard
       single-bit fault record, no mark, and a later single-bit error in
       another device corrected.
     - Pass
   * - D3
     - A line stored poisoned by a check-bit pattern loses the pattern when a
       device of its rank is marked later, and erasure decoding returns wrong
       data with OKAY.
     - high
     - A poisoned line is stored as the valid codeword of a fixed data
       signature, recognized after normal or erasure decoding.
     - ECC testbench (poison with a dead marked device). Top-level tests
       ``ecc_stored_poison`` and ``ecc_signature_write``.
     - Pass
   * - D4
     - A device dies before it is marked, an ADR drain skips isolation for a
       failed RMW read and writes the line poisoned, destroying bytes that
       erasure decoding could have rebuilt. A scrub entry can do the same.
     - high
     - Isolation finishes in drain mode and the RMW read is repeated with
       erasure decoding, inside the drain bound. Scrub entries without host
       bytes are discarded.
     - Top-level test ``adr_dead_device_rmw``: both writes read back after
       resume.
     - Pass
   * - D5
     - Once more than 16 rows reach the threshold, each eviction from the
       recent-aggressor table triggers the next, the bank stays held and an
       ADR drain never completes.
     - high
     - On overflow the evicted row's bank is refreshed row by row without
       triggering, then its counters and table entries are cleared, inside the
       drain bound.
     - Top-level test ``rh_table_overflow``. Tracker unit testbench, test
       ``table_overflow``. ``rh_table_overflow_long`` (outside CI) measured a
       whole sweep of 1.21 million cycles.
     - Pass; ``rh_table_overflow_long`` passed on the small build, sweep over
       after 1,210,244 cycles with no row missed
   * - D6
     - A slot whose RMW read is outstanding is completed by a host write,
       written and freed, reused by another line, and the late RMW data fills
       the new line's bytes.
     - high
     - A slot with an outstanding RMW read is not freed until that read has
       returned and been discarded.
     - Write-queue testbench, slot 5 case. Both ordering models. Top-level
       tests ``ecc_case_b``, ``order_rmw_hold`` and ``order_host_rmw_hold``.
     - Pass
   * - V1
     - A line whose data equals the poison signature reads as poison from DRAM
       but as clean data when the read is answered from the write queue.
     - medium
     - Forwarded lines are compared with the signature too.
     - Top-level test ``ecc_signature_write``.
     - Pass
   * - V2
     - ``STATUS.IDLE`` rises while the write data of the last WR is still
       waiting for ``T_WL``, so software that injects faults or changes
       timings after idle races the last write.
     - medium
     - Idle also requires the PHY interface to hold no command, no write data
       and no outstanding read.
     - Top-level tests ``idle_status`` and ``ecc_double_bit``.
     - Pass
   * - V3
     - The beats of a FIXED write were sent to the write queue one by one, so
       a concurrent read could see a middle beat's value, which is neither the
       old nor the new byte.
     - medium
     - The beats of a FIXED burst are combined into one line write.
     - Top-level tests ``fixed_write_combine`` and ``random_mix`` (seed 103).
     - Pass
   * - V4
     - An auto-precharge closes a bank without a row broadcast. A read whose
       row-hit bit stayed set waited for a RD that could not issue and never
       asked for its ACT, until a refresh cleared the bit.
     - high
     - A row-hit bit counts only while the bank table shows the bank open.
     - Top-level test ``ecc_retry_latency``.
     - Pass
   * - V5
     - A queue picked with the eligibility of the current cycle, so after
       every CAS no candidate was picked in the next cycle and reads issued
       one every three cycles (66.7% of peak).
     - high
     - Look-ahead eligibility for the picks, kept untaken candidates, and the
       exact check in the issue cycle.
     - Scheduler testbench case ``read_stream``. Top-level test
       ``perf_seq_read``.
     - Pass
   * - V6
     - The reorder-buffer pick, the scheduler's issue-to-timer path and the
       loop from the bank timers to the queue picks missed 3.125 ns in
       synthesis at the slow corner.
     - medium
     - The reorder pick is made one cycle ahead with a parallel-prefix round
       robin, issued commands reach the timing counters from registers, and
       the timing arithmetic and per-entry bank lookups left the pick path.
     - ``make synth-unit UNIT=qz_rob`` now meets the clock with 153.2 ps to
       spare. The whole build still misses on other paths (known issue,
       ``syn/README.rst``).
     - Meets alone by 153.2 ps at the release RTL
   * - E1
     - Line L is stored poisoned. A partial write to L merges over the
       signature after a clean RMW read, is written as normal data, and the
       other 56 signature bytes later read back with OKAY.
     - high
     - An RMW read that returns a stored-poisoned line poisons its entry, which
       is written as the signature with a stored-poison record and forwards
       poison.
     - Top-level test ``ecc_stored_poison`` (partial write over a poisoned
       line reads back as poison).
     - Pass
   * - E2
     - A dead device aliases to a single-bit correction of a device with a
       stuck cell. The pattern test fails both devices and the miscorrected
       data is written back and released as verified.
     - high
     - Several failing devices store the poison signature whatever step 2 gave.
     - Recovery unit testbench (``make test-recovery``), two failing devices.
     - Pass
   * - E3
     - A reset during the pattern steps leaves all zeros in the line, a valid
       codeword, so the line later reads as zero data with OKAY.
     - high
     - The pattern pair is data 0 with check byte 0x03 and its complement, each
       with a nonzero even-weight syndrome in every beat, checked against H by
       ``make test``.
     - Parity-check matrix proof (``make test``). Top-level test
       ``reset_states`` (reset during an isolation).
     - Pass
   * - E4
     - ADR during the resume start-up, after the first SRX and before RUNNING,
       raises o_adr_done at once with a rank out of self-refresh.
     - high
     - The shortcut for a controller that has not started applies only before
       its first command. After an SRX the drain waits T_XS and sends SRE.
     - Top-level test ``adr_special``.
     - Pass
   * - E5
     - Four host ACTs in four cycles each reach the threshold while the trigger
       queue shows five free places, because no verdict is out yet, and the
       queue overflows.
     - high
     - The free places are counted less the ACTs whose verdict is pending.
     - Tracker unit testbench, tests ``queue_pressure`` and ``cascade``, with
       the queue assertion.
     - Pass
   * - E6
     - Rows 8 and 4096 share both hashes. Once row 8 is in the table, row 4096
       starts above the threshold and never triggers under the wording "brings
       the estimate to".
     - high
     - A row not in the table triggers on any ACT after which its estimate is
       at least the threshold. h1 is the top nine row bits, so the hash pair is
       one-to-one.
     - Tracker unit testbench, test ``collisions``. Top-level test
       ``rh_decoy_flood``.
     - Pass
   * - E7
     - RH_THRESHOLD of 1 to 3 makes every neighbor refresh trigger more than it
       clears, so mitigation never ends and an ADR drain never finishes.
     - medium
     - Small values act as a minimum, now 24 with the trigger margin of V7.
     - Tracker unit testbench, test ``low_threshold``.
     - Pass
   * - E8
     - Pending sweeps of several banks make the drain far longer than the one
       sweep that the bound counted.
     - high
     - The drain finishes every running and pending sweep and the bound counts
       them all, with 32 per rank as the worst case.
     - Top-level test ``adr_during_mitigation``. The drain bound of the
       reference model counts every pending sweep.
     - Pass
   * - E9
     - A sweep takes 65,536 times T_RAS + T_RP plus the refreshes of the rank,
       not 65,536 times T_RC.
     - medium
     - The specification gives the sweep duration with both terms and the
       refresh stretch.
     - ``rh_table_overflow_long`` (outside CI) measured the sweep at 1.21
       million cycles.
     - ``rh_table_overflow_long`` passed on the small build, sweep over after
       1,210,244 cycles
   * - E10
     - The drain bound depends on the PHY read latency, which no register
       gives, and a drain can owe an isolation for every RMW read.
     - medium
     - The bound takes the PHY read latency as a property of the PHY and counts
       the running, the queued and one isolation per RMW read.
     - Top-level test ``adr_full_queue``, which prints the bound and its
       terms.
     - Pass
   * - E11
     - A registered PRE of the tracker whose bank a forced REFab closed is
       never taken and the bank stays held.
     - medium
     - Every requester forms its request again from the bank table each cycle,
       dropping a PRE of a closed bank and turning a column request back into
       an ACT.
     - Scheduler testbench (``make test-sched``) and tracker unit testbench.
     - Pass
   * - E12
     - Software marks device 1 during an isolation's pattern steps, and the
       isolation then marks device 3 over it.
     - medium
     - Before marking, the isolation reads the mark again and skips if one is
       set.
     - Recovery unit testbench.
     - Pass
   * - E13
     - A mark that takes effect between the two data cycles of a line mixes
       normal and erasure decoding and releases an aliased correction.
     - medium
     - The mark is sampled with the first data cycle and kept for the line.
     - PHY-interface testbench (``make test-phy-if``). Top-level test
       ``mark_in_flight``.
     - Pass
   * - E14
     - A line with a hard single-bit fault needs an isolation on every read, so
       a few such lines keep the isolation queue full and reads behind them get
       poison.
     - medium
     - A table of the last 16 hard single-bit faults per subchannel released
       a matching correction at once. The table was taken out again, because
       a dead device can alias to a known hard bit (row V12). The last entry
       of the isolation queue is now kept for lines read uncorrectable twice
       (row V18), so such reads no longer keep a dead device's line out, but
       every corrected read of a stuck line still costs an isolation, which
       is listed in the known issues.
     - Top-level tests ``ecc_case_a`` (an isolation for each corrected read)
       and ``iso_dead_device_load``.
     - Open
   * - E15
     - A reset between the SRE of two ranks leaves one rank in self-refresh and
       one awake, and neither start mode is legal.
     - medium
     - CTRL.AWAKE_RANKS names the ranks that get no SRX in the resume mode.
     - Top-level test ``adr_special``. Scheduler testbench, resume start with
       awake ranks.
     - Pass
   * - E16
     - RH_WINDOW equal to tREFW lets a victim see more than the threshold when
       refreshes are postponed and pulled in.
     - low
     - RH_WINDOW must be at least tREFW plus (POSTPONE + PULLIN) times T_REFI.
       The reset value meets it.
     - Specification only. The reset value of ``RH_WINDOW`` meets the rule.
     - Documents only
   * - E17
     - A reset clears the tracker while the DRAM keeps its rows, so a row can
       take almost twice the threshold across the reset.
     - low
     - The limit is specified to hold from tREFW after the tracker starts.
     - Specification only. Top-level tests that reset in mid-traffic keep
       their traffic away from rows near the threshold.
     - Documents only
   * - V7
     - A row at the threshold waits in the trigger queue while the queued
       refreshes of its neighbors activate it, or its bank waits for a sweep
       whose ordered pass activates it before its victims. Its victims then
       see up to two ACTs past the threshold (tracker unit testbench, threshold
       16, every seed).
     - high
     - The tracker triggers at RH_THRESHOLD minus 8, which covers the four
       neighbor refreshes and the sweep that can reach a waiting row, and
       thresholds below 24 act as 24 so the trigger point stays at 16 or more.
     - Tracker unit testbench (``make test-rh``), every test and seed, with
       the victim limit checked at RH_THRESHOLD.
     - Pass
   * - S1
     - A host read past STARVE_CAP and a write past WRITE_AGE_CAP go to other
       rows of one bank, with T_RCD 12 and T_RAS 11. The direction turns every
       cycle, which clears each owner one cycle after its ACT. The write then
       precharges the read's row before its RD, and the read precharges the
       write's row before its WR, every 34 cycles without end. An RMW read
       opened in write mode loses its row in read mode in the same way,
       although its RD is allowed there.
     - high
     - A turn of direction no longer ends ownership. Only the drain does, for
       host reads and scrub reads. The age limit frees a bank whose owner
       cannot use it.
     - Scheduler testbench cases ``rcd_over_ras_one_bank`` (fails on the design
       without ownership) and ``rcd_over_ras_turns`` (passes with and without
       the fix, so it does not tell them apart). Top-level tests
       ``livelock_rcd_ras`` and ``random_timing``. Assertion ``a_bank_progress`` per
       bank in ``qz_sched``.
     - Pass
   * - S2
     - An ADR finds a bank open on a row that a held host read hits, and the
       full write queue needs other rows of that bank. No write may precharge
       until it has waited WRITE_AGE_CAP cycles or a forced refresh closes the
       bank, and the drain runs past its printed bound.
     - medium
     - In drain mode the read queue's hits count neither for the precharge
       rule nor for auto-precharge.
     - Scheduler testbench case ``drain_behind_read_hit`` (a drain took about
       58,000 cycles before the fix and 614 after).
     - Pass
   * - S3
     - The scrubber owns a row and a host read to that row issues first. No
       queue entry hits the row, so the host RD carries auto-precharge and
       closes the scrubber's row. Repeated host reads keep the scrub read from
       ever reading and hold its round open.
     - low
     - A column command to a bank whose row the scrubber owns carries no
       auto-precharge.
     - No test of its own. The scrub tests pass.
     - Scrub tests pass
   * - S4
     - A read that has lost its row waits behind another row kept open by a
       write-queue hit until STARVE_CAP or WRITE_AGE_CAP runs out. That is up
       to 65,535 counted cycles, more than the progress bound whenever T_MAX is
       81 or less.
     - low
     - The bound adds the larger of the two caps once.
     - Specification only, with the progress assertion ``a_bank_progress``.
     - Documents and assertion; pass
   * - S5
     - The specification says that a new trigger needs 16 ACTs of one row. A
       decoy row whose hashed counters are already at the trigger point
       triggers on its first ACT and can close the row of the request that
       opened it.
     - low
     - The argument is restated: the triggering row then sits in the table,
       or its bank has been swept, so its next ACT does not trigger.
     - Specification only.
     - Documents only
   * - Q1
     - A read released with its verified bit by the isolation of its line reads
       again, gets an uncorrectable pair after a device fails and waits again.
       The bit is never cleared. After a later write to the line the stuck
       device aliases to a single-bit correction, and the next isolation end
       of another line releases the aliased data with OKAY.
     - high
     - The verified bit is cleared when an entry starts to wait and is set only
       by the isolation of its own line during that wait. Since row X3 a
       verified read's uncorrectable pair returns poison at once, so the case
       now ends there, and a later read of the line gets the isolation that
       marks the device.
     - Top-level test ``verified_rewait``, and the assertion in both queues
       that a correction is released only after an isolation of its line ended
       within its wait.
     - Pass
   * - Q2
     - A refused read is released by an unrelated isolation end, reads again
       and merges its request. Its refused bit is never cleared, so each
       further isolation end reads the line again and adds to CE_COUNT beyond
       the specified bound.
     - medium
     - The refused bit is cleared on every release and when the entry loads the
       request register. A release also clears the register's entry index.
     - Top-level tests ``ecc_single_bit`` (RDs per line and ``CE_COUNT``
       within the bound of the Waiting reads section) and ``iso_queue_full``.
     - Pass
   * - Q3
     - The isolation queue is full and drops a host request, but the recovery
       engine has no refusal output. The read waits for an isolation of its
       line that never comes, while other lines keep isolations running and
       the safeguard never fires.
     - high
     - The recovery engine raises iso_req_refused with ready for every dropped
       request, scrub requests in the drain included, and an assertion checks
       it.
     - Recovery-engine assertions ``a_refused_not_queued`` and
       ``a_taken_queued``, recovery testbench, top-level test
       ``iso_queue_full``.
     - Pass
   * - Q4
     - A WR read-out and a discarded RMW return free two write-queue slots in
       one cycle. A per-rank count that takes one decrement per cycle stays
       high, and its rank never enters power-down again.
     - medium
     - None needed. The case does not hold, because a queue frees at most one
       entry per cycle, which the specification now states.
     - Assertion that each rank's count equals the valid entries of that
       rank, in every test.
     - Pass
   * - Q5
     - The per-rank pending outputs drive power-down, but the power-down text
       of the same tree still has any request wake every rank.
     - low
     - The per-rank power-down text lands together with the per-rank pending
       outputs.
     - Both texts landed together. Top-level tests ``power_down`` and
       ``power_down_per_rank``, scheduler testbench case
       ``power_down_rank0_only``.
     - Pass
   * - P1
     - An ADR wakes rank 1, rank 0 drains for longer than PD_IDLE, and rank 1
       gets PDE again during the drain. A reset then leaves rank 1 in
       power-down, a state that the resume start mode cannot describe.
     - medium
     - None needed in the RTL, because power control requests no PDE while
       the drain runs. The specification now says so.
     - Power control's PDE condition. No test drives a reset in that state.
     - Not tested
   * - P2
     - After a WR to rank 1 the interface specification allowed a pull-in
       counted from the last read, the microarchitecture from the last host
       command.
     - low
     - The interface specification counts from the last host command, as the
       design does.
     - Specification only.
     - Documents only
   * - P3
     - The interface specification called a rank busy while a queued request
       asks for it, the microarchitecture while a candidate or row hit names
       it, so an owed refresh was placed differently.
     - low
     - The interface specification takes the microarchitecture's rule, which
       the design applies. The postponement limit holds either way.
     - Specification only. The refresh-debt proof of ``make formal``.
     - Proof passes (``make formal``)
   * - T1
     - ``REF.SAMEBANK`` set. A REFsb is picked in cycle ``t`` and an ACT of
       another bank index of the same rank in ``t + 1``, when the rank timing
       does not yet hold the REFsb. The PHY gets them one cycle apart against
       ``T_REFSBRD`` of 10.
     - medium
     - A REFsb in ``row_issue_r`` masks every ACT and REFsb of its rank in
       ``t + 1``.
     - Scheduler testbench ``row_floor_samebank`` (mask checks), top-level
       ``row_timing_floor`` (device-model floor and ``T_REFSBRD`` checks).
     - Pass
   * - T2
     - The tracker counts an ACT one cycle later than before, and the mask
       covered the ACT's own rank only. An ACT of the other rank in ``t + 1``
       can trigger while the trigger queue is short of room for the ACTs of a
       running neighbor refresh, which then turns into a sweep.
     - medium
     - The tracker raises ``rh_mitig_only`` also in the cycle in which the
       broadcast carries a counted ACT and three places of the trigger queue
       are used, so the ACT of ``t`` is counted before an ACT of either rank
       in ``t + 1`` is picked. The mask after a registered ACT covers the
       ACTs of its own rank only. (A first fix masked every ACT of the
       subchannel and cost the large build 3.8 points of
       ``perf_rand_read``.)
     - Tracker testbench case ``rank_pair_edge`` and assertion
       ``a_act_room``, scheduler testbench mask checks, top-level ``rh_*``
       tests with ``rh_two_rank_acts``, ``perf_rand_read``.
     - Pass
   * - T3
     - An ACT in ``row_issue_r`` is not yet in the bank table when a refresh
       turns forced in ``t + 1``. The refresh forms REFab without PREab and
       the REFab reaches the DRAM with a bank open. PDE has the same exposure.
     - high
     - REFab, REFsb, SRE and PDE are checked in the issue cycle against the
       bank table's open flags, which then hold the ACT.
     - Scheduler testbench, the scheduler checker bound in every top-level
       test (``a_ref_timing``), ``row_timing_floor``.
     - Pass
   * - T4
     - The tracker forms its next request from a bank table that still shows
       its own ACT as not issued, drops its own PRE as stale, and leaves a
       held bank open until a forced refresh.
     - high
     - The row takes of the tracker, the recovery engine and the scrubber are
       registered and given in ``t + 1`` with ``row_bcast``. Their next
       request is formed from a table that shows the command.
     - Top-level ``rh_*``, ``scrub_*`` and isolation tests, tracker
       assertion ``a_take_issued``.
     - Pass
   * - T5
     - The tracker tells its own sweep ACTs from the take. With the take a
       cycle before the broadcast, a host ACT could pass as a sweep ACT and
       go uncounted.
     - high
     - Fixed by the registered row takes of T4, which meet ``row_bcast`` in
       the same cycle as before.
     - Top-level ``rh_many_sided``, ``rh_decoy_flood``, ``rh_table_overflow``.
     - Pass
   * - T6
     - A kept read candidate in write mode passes its check but never issues
       and, if the row slot took the same-bank block from the checks, would
       hold every row command to its bank, in an ADR drain for good.
     - high
     - None needed. The row slot takes the same-bank block from the actual
       column takes, which follow the direction, the drain and the read
       credit.
     - Top-level ``adr_*`` and ``livelock_rcd_ras``.
     - Pass
   * - T7
     - A read queue's ACT picked in the cycle before ``drain`` rises sets its
       row owner from ``row_issue_r`` in the first drain cycle, so the owner
       survives into the drain and holds off the write queue's PREs.
     - low
     - Read and scrub owners stop counting from the first cycle of a drain and
       are not set during it.
     - Top-level ``reset_states`` (small build), ``adr_*``.
     - Pass
   * - T8
     - A settle chain behind the subchannel's entry registers settles one
       cycle after the enable is seen.
     - low
     - The scheduler picks nothing earlier than two cycles after the enable
       reaches it, with an assertion, and the specification says so.
     - Top-level ``pipeline_cases`` (timing write in the access before
       enable).
     - Pass
   * - T9
     - Five statements of the documents contradicted the change (the
       recovery engine's table after a take, exact eligibility, the row
       owners' set point, the latency note, the broadcast after an
       auto-precharge).
     - low
     - Restated.
     - Documents only.
     - Documents only
   * - V8
     - The tracker's request changes between a sweep and a neighbor refresh
       in the cycle in which its take arrives. The take was credited to the
       new request, so a sweep ACT was counted as the refresh's and the
       neighbor refresh moved on without its ACT. Found by the re-timed
       tracker testbench and the top-level ``rh_two_rank_sweep``.
     - high
     - The take is applied to the owner and command of the request of the
       pick cycle, kept in registers.
     - Tracker testbench (``make test-rh``), top-level ``rh_two_rank_sweep``,
       ``make adr-during-sweep`` (outside CI).
     - Pass; ``make adr-during-sweep`` passed on both builds
   * - U1
     - A push meets a pop while the AR queue holds one entry. A head register
       loaded from the slot behind the head would take that slot's old
       contents, because the push writes it only at the end of the cycle, so
       the splitter would serve a stale AR and never the new one.
     - high
     - The head register of the front-end FIFO loads on every pop and while
       the queue is empty, from the push data when the queue is empty or
       holds one entry, and from the storage otherwise. An assertion checks
       the head against a plain queue.
     - Front-end FIFO testbench (pushes and pops at one entry right after
       reset), top-level ``read_latency_idle``, ``bursts_all``,
       ``backpressure`` and ``random_mix``.
     - Pass
   * - U2
     - ``T_WL`` 13 and ``T_WTR_L`` 11. An RMW read follows a WR of its line
       before the write data reaches the DRAM and returns a mix of old and
       new bytes, which the partial write then writes back. A floor of
       ``T_WL + 3`` would still leave the read 4 nCK after the burst, where
       tWTR_L needs 16 nCK.
     - medium
     - The write of ``CTRL`` that sets ``ENABLE`` gets ``PSLVERR`` while
       ``T_WTR_S`` is below ``T_WL + 3``, ``T_WTR_L`` below ``T_WL + 6`` or
       ``T_WR`` below ``T_WL + 13``, the JEDEC minimums after the write burst.
       The controller always serves the programmed values.
     - Top-level ``timing_floor_wtr`` (refusal of each short set, then
       traffic exactly on the relations) and ``random_timing`` (odd seeds try
       a short set first), scheduler assertion ``a_write_timings``, device
       model rule ``WRFLOOR`` in every test.
     - Pass
   * - U3
     - Timing floors served by the scheduler would differ from the
       programmed values that the auto-precharge rule, the drain bound,
       ``T_MAX`` and the look-ahead flags name.
     - medium
     - None needed after U2, because the controller refuses such a set
       instead of serving a floor.
     - As U2.
     - Not applicable
   * - U4
     - With the ACT mask per rank, an ACT of rank 0 in ``t`` and of rank 1 in
       ``t + 1`` is legal, but the specification still asked for two cycles
       between any two ACTs of a subchannel.
     - low
     - The two-cycle floor between ACTs is stated per rank. The device model
       already checked it per rank.
     - Device-model self-test, top-level ``row_timing_floor`` and
       ``rh_two_rank_acts``.
     - Pass
   * - C1
     - With T_RCD longer than T_RAS, an urgent read's ACT and an urgent RMW
       read's PRE close each other's row before either column command,
       forever.
     - high
     - Row ownership (rows S1 to S5): a row opened by a host queue or the
       scrubber stays with its request until the column command, a drain or
       an age limit, and the specification gives the rule for every pair of
       requesters and a progress bound per bank.
     - Scheduler testbench ``rcd_over_ras_one_bank``, top-level tests
       ``livelock_rcd_ras`` and ``random_timing``, assertion
       ``a_bank_progress``.
     - Pass
   * - C2
     - Every waiting read of a subchannel is read again when any isolation
       ends. Forty flipped lines gave a CE_COUNT of 422.
     - medium
     - A waiting read is read again at the end of its own line's isolation,
       at an isolation's mark of its rank, or at any end once its request was
       refused (rows Q1 to Q3). The reference model and the host-ordering
       model follow the rule.
     - Top-level tests ``ecc_single_bit`` (RDs per line and CE_COUNT within
       the bound), ``iso_queue_full``, ``two_failing_lines``,
       ``dead_device_random``, ``make model``.
     - Pass
   * - C3
     - A rank enters power-down only when both queues of its subchannel are
       empty, and any request wakes every rank of the subchannel.
     - low
     - Each queue counts its requests per rank, and the PHY interface reports
       the reads and write data of each rank (rows Q4, Q5, P1).
     - Top-level tests ``power_down`` and ``power_down_per_rank``,
       scheduler testbench ``power_down_rank0_only``.
     - Pass
   * - C4
     - The isolation request register, the blocked-line flags, the candidate
       checks, the row issue and the record buffer are written several times.
     - low
     - Shared modules ``qz_iso_req_reg``, ``qz_blk_hit``, ``qz_queue_cand``,
       ``qz_rank_count``, ``qz_iso_wait`` and ``qz_rec_buf``, and one function
       for the row issue. The README lists what the duplicates tool still
       finds.
     - Every unit testbench and top-level test.
     - Pass
   * - C5
     - Assertions restate the expression they check, for example
       ``a_queue_no_overflow`` of the recovery engine and
       ``a_drain_idle_exact`` of the ADR unit, so they cannot fail.
     - low
     - Each is replaced by a property of the behaviour, such as a refused
       request that is not queued and a drain-idle that never rises while a
       write, an isolation or a mitigation is pending.
     - Every test, with the assertions on. Planted faults made the new
       assertions fire.
     - Pass
   * - C6
     - A drain may finish every running or pending overflow sweep, so its
       worst case reaches 95,928,218 cycles on the large build at the
       reference timing set.
     - medium
     - None. The bound is printed with and without sweeps, and the long
       worst case is listed among the known issues.
     - ``make test`` (model self-test with both bounds), ``make
       adr-during-sweep``.
     - Pass; ``make adr-during-sweep`` passed on both builds
   * - V9
     - The ADR request falls for two cycles after ``o_adr_done`` and rises
       again. The SRX of a rank is picked in the cycle the request returns,
       and ``o_adr_done`` rises in the next cycle with that rank out of
       self-refresh, because the power state steps two cycles after a pick.
       With a gap of one or three cycles a write accepted in the gap waits
       for a rank in self-refresh, which gets no SRX in a drain, and
       ``o_adr_done`` never rises.
     - high
     - A rank counts as in self-refresh only while no SRX to it is wanted,
       registered or taken. Acceptance stays stopped until every rank is
       out of self-refresh and past ``T_XS``. In a drain a rank in
       self-refresh gets SRX for drain work of its own, is drained and gets
       SRE again.
     - Top-level test ``adr_request_again``, scheduler testbench, proof of
       ``qz_adr``.
     - Pass
   * - V10
     - A power command left registered when the drain ends (PREab or SRE)
       can be taken after a gap of one cycle, while the state of its rank
       already says awake.
     - medium
     - A power request is dropped when its rank changes state without a
       take.
     - Top-level test ``adr_request_again``, scheduler testbench.
     - Pass
   * - V11
     - A stuck check bit and a transient flip of another device in one line.
       The read is uncorrectable, the pattern test fails only at the stuck
       cell, and the isolation marks its device. Erasure decoding then moves
       the next single-bit error of the rank into that device, and a read
       returns a wrong byte with OKAY.
     - high
     - Exactly one failing bit is a hard single-bit fault and marks nothing.
       A device is marked only when it fails at two or more bits.
     - Top-level tests ``iso_stuck_check_flip`` and
       ``iso_pattern_stuck_cell``, recovery testbench.
     - Pass
   * - V12
     - A known hard single-bit fault released its correction at once. A
       multi-bit error of a dead device in the same beat gives the same
       syndrome, so the read returned wrong data with OKAY.
     - high
     - The table of known hard faults and the release are removed. Every
       corrected line of an unmarked rank waits for an isolation of its line.
     - Top-level tests ``hard_bit_dead_alias`` and ``ecc_case_a``, write-queue
       testbench.
     - Pass
   * - V13
     - A line with one single-bit error in each of two beats gives type-2
       records that name the device of the first failing beat.
     - low
     - The decoder names device 0 for an uncorrectable line.
     - Top-level test ``ue_record_device``, ECC and PHY-interface
       testbenches.
     - Pass
   * - V14
     - An RMW read that returns a stored-poisoned line poisons its entry and
       the signature is written back, but no stored-poison record is logged.
     - low
     - The write queue logs a stored-poison record with the WR of a poisoned
       entry, through the merge buffer's second input.
     - Top-level test ``rmw_poison_record``, write-queue testbench.
     - Pass
   * - V15
     - After a reset of one cycle, ``a_row_issue_from_pick`` compares the
       reset ``row_issue_r`` with a pick formed before the reset and fires.
       Other assertions with ``$past`` had the same fault.
     - low
     - Every assertion whose past value can fall in a reset cycle also
       requires reset to have been high there.
     - Top-level test ``reset_one_cycle``.
     - Pass
   * - V16
     - A WR issued just before a reset reaches the DRAM without its data, so
       the DRAM stores whatever the PHY drives. The device model kept the old
       line, so a test could rely on contents that a real DRAM does not keep.
     - medium
     - The device model stores random data for such a write, and the
       reference model takes the line as undefined until its next full
       write.
     - Device-model self-test, top-level test ``reset_lost_write``.
     - Pass
   * - V17
     - The synthesis document said that a neighbour spends at most 625 ps of
       a path between units. Each unit may spend 2,440 ps at either end of
       such a path, so the budgets of the two ends do not add up.
     - medium
     - None in the design. The whole design is laid out at the small
       build's size, which times the paths between its units after layout.
       At the large build's size they are timed by its synthesis only.
     - ``make pnr`` (layout ``qz_dmc_small``)
     - Pass at the small build's size, open at the large build's (Known
       issues)
   * - W1
     - A dead device whose data in a line happens to be 0 and a transient
       flip of another device in that line. Step 2 corrects the flip, the
       pattern test marks the dead device, and the raw line written back
       keeps the flip, which erasure decoding then moves into the marked
       device.
     - high
     - When step 2 corrected a bit of another device, the corrected data is
       written back, or the poison signature when an error in the failing
       bits of the marked device in that beat gives the same syndrome (the
       same raw line arises from stuck lanes that alias to that bit). The
       same holds for a skipped result.
     - Recovery testbench, top-level tests ``r7_alias_stuck_device`` and
       ``mark_in_flight``.
     - Pass
   * - W2
     - A reset during step 3 leaves pattern A in a line, and the rank is
       marked later. Erasure decoding returns the pattern as corrected data
       with OKAY.
     - high
     - None. Listed in the known issues.
     - None
     - Open
   * - W3
     - A cell found stuck by an earlier isolation, then another device of the
       rank dies and is marked. Erasure decoding moves the stuck cell's error
       into the marked device, and the line returns wrong data with OKAY.
     - high
     - None. A degraded rank has no detection left for a second fault, as
       the specification states. Listed in the known issues.
     - None
     - Open
   * - W4
     - With the table of known hard faults gone, reads of lines with stuck
       cells can keep an isolation running most of the time. Poison pairs of
       a dead device in another rank then request no isolation, and that
       device may stay unmarked while the reads go on.
     - high
     - Every unverified uncorrectable pair requests an isolation, and the
       last free entry of the isolation queue is kept for such requests
       (row V18).
     - Top-level test ``iso_dead_device_load``.
     - Pass
   * - W5
     - Reads of five lines with stuck cells keep the isolation queue full.
       A refused read is read again at every isolation end and can be
       refused every time.
     - high
     - None. Listed in the known issues with the refused reads.
     - None
     - Open
   * - W6
     - The drain bound counts one read for each RMW read, but an RMW read can
       also be read again after its isolation, after an uncorrectable read,
       and at every isolation end while refused. A request that returns
       before the ranks are awake has no term for ``T_XS``.
     - medium
     - None. Listed in the known issues.
     - None
     - Open
   * - W7
     - In a drain a held host read could count as work that wakes a rank in
       self-refresh, so the rank would go through SRX and SRE without end.
     - medium
     - Only a queued write or RMW read, an isolation, a neighbor refresh or a
       sweep of the rank wakes it in a drain.
     - Top-level test ``adr_request_again``.
     - Pass
   * - W8
     - A rank re-enters self-refresh with no refresh since its SRX. Earlier
       DDR generations ask for one refresh between exit and re-entry.
     - medium
     - None. The rule was not checked against the DDR5 standard, and the
       device model does not check it. Listed in the known issues.
     - None
     - Open
   * - W9
     - The request falls while one subchannel is in self-refresh and the
       other idle. The idle one sends PDE, and a reset then leaves ranks in
       power-down and in self-refresh, a state neither start mode describes.
     - medium
     - No PDE from the rise of the request until acceptance resumes.
     - Top-level test ``adr_request_again``.
     - Pass
   * - W10
     - Two stuck check bits of device 4 mark it. Device 4's block is the
       identity, so a later single-bit data error anywhere in the rank is
       returned wrong with OKAY.
     - medium
     - None. Two or more failing bits of one device are taken as a failed
       device, and a degraded rank has no detection left. Listed in the
       known issues.
     - None
     - Open
   * - W11
     - A stuck cell and a transient flip in one line give the poison
       signature, although a decoder that took the stuck cell as an erasure
       could correct the line.
     - medium
     - None. The line verdict treats single-bit errors in two beats as
       uncorrectable, and the line returns poison, never wrong data.
     - ``iso_stuck_check_flip``
     - Open
   * - W12
     - The microarchitecture, the test plan and rows D2 and E14 still
       described the removed table.
     - medium
     - Updated with the change.
     - None
     - Done
   * - W13
     - A device dies between the end of an isolation and the verified
       re-read, and its error aliases to one bit. The re-read releases the
       wrong correction.
     - low
     - A verified read releases a correction only at its isolation's hard
       bit (row V19).
     - Top-level tests ``verified_dead_alias`` and
       ``verified_dead_alias_rmw``.
     - Pass
   * - W14
     - The cost of a read of a stuck line, the meaning of the hard-fault
       count and the order of records were not given.
     - low
     - The specification gives them (Provisional corrections, Isolation).
     - ``iso_stuck_check_flip``, ``hard_bit_dead_alias``
     - Pass
   * - V18
     - Reads of six to nine lines with stuck cells from ten AXI IDs keep an
       isolation running at all times. The uncorrectable pairs of a dead
       device in the other rank meet a running isolation every time, wait
       without a request and return poison, so the device is never marked.
     - high
     - Every unverified uncorrectable pair requests an isolation, and the last
       free entry of the isolation queue is kept for requests after an
       uncorrectable pair.
     - Top-level tests ``iso_dead_device_load``, recovery testbench.
     - Pass
   * - V19
     - A transient flip is isolated (result transient) and a device dies as
       the write-back reaches the DRAM, with an error that aliases to one bit
       of another device. The verified read returns the wrong correction
       with OKAY, and an RMW entry writes it back as a valid codeword.
     - high
     - A verified read releases a correction only at the hard single-bit
       fault that its isolation found at the bit step 2 corrected. Any other
       correction waits again, at most twice, and then returns poison or
       fills the entry poisoned. Row W13 is closed by this fix.
     - Top-level tests ``verified_dead_alias``, ``verified_dead_alias_rmw``
       and ``verified_hard_bit``, write-queue testbench.
     - Pass
   * - V20
     - The small build, ``qz_sched`` and ``qz_subch`` miss 3.125 ns with ideal
       clocks at the RTL of the V9 to V17 fixes.
     - medium
     - The reorder buffer links each entry to its successor, the arbiter
       checks the power-down entry apart from the urgent power commands, the
       read queue takes its column take and urgency off its late paths, and
       each bank registers its decode of the last column command. Both
       builds, ``qz_sched`` and ``qz_subch`` alone meet.
     - ``make synth-small``, ``make synth-large``, ``make synth-unit``.
     - Both builds meet
   * - V21
     - ``ISO_COUNT[31:16]`` steps a cycle after the classification, so a read
       during an isolation of a stuck line shows more hard-fault isolations
       than ended ones.
     - low
     - Both halves step in the release cycle, with the isolation-result
       record.
     - Top-level test ``iso_count_steps``, recovery testbench.
     - Pass
   * - X1
     - A stuck cell that matches its data is found by an isolation of a flip
       elsewhere in the line, or a WR sets the cell to its stuck value after
       the isolation. A device error that aliases to the stuck bit's column is
       then released at the hard bit with OKAY.
     - high
     - The hard bit is sent only when step 2 corrected that very bit, and a
       queue entry forgets it on a block of its line and, in the read queue,
       on a WR of its line.
     - Recovery and write-queue testbenches, top-level test
       ``verified_hard_bit``.
     - Pass
   * - X2
     - A stuck cell differs from its data and another device fails in the
       same beat with an error whose syndrome equals the stuck bit's column.
       The beat reads clean and the line returns wrong data with OKAY.
     - high
     - None in the design. The error has weight 4 or more, beyond what the
       code detects. The specification states the limit (Provisional
       corrections), and the known issues list it.
     - None
     - Open
   * - X3
     - Lines with two stuck cells in different devices read uncorrectable,
       are stored poisoned by their isolations and still read uncorrectable,
       so their pairs keep requesting isolations and compete for every entry
       with the line of a dead device.
     - high
     - A verified pair returns poison without a request. Other uncorrectable
       lines still compete with a dead device's line on equal terms for the
       last entry, which is listed in the known issues.
     - Top-level test ``verified_rewait``.
     - Pass
   * - X4
     - A line whose corrected data equals the poison signature could wait
       for isolations without end if it counted as a provisional correction.
     - high
     - The specification says that such a line returns poison and never
       waits, as the decoder already gives it the verdict poison. The waits
       after verified corrections are capped at two.
     - Top-level tests ``scrub_poison``, ``rmw_poison_record``.
     - Pass
   * - X5
     - A reset in mid-isolation leaves pattern A in a line that the host
       wrote long before, and erasure decoding of a later mark returns the
       pattern with OKAY.
     - high
     - None. The specification calls such a line undefined, and row W2 stays
       open in the known issues.
     - None
     - Open
   * - X6
     - A host read in flight at the start of a drain returns an uncorrectable
       pair and queues an isolation that the drain bound does not count.
     - medium
     - The engine refuses host requests in a drain, as it refuses scrub
       requests.
     - Recovery testbench.
     - Pass
   * - X7
     - A host rewrites a line with a stuck cell so that its stuck bit
       alternates, and each verified read is corrected again. The waits of
       corrected reads had no cap.
     - medium
     - A verified correction that is not released waits at most twice.
     - Top-level test ``verified_hard_bit``, write-queue testbench.
     - Pass
   * - X8
     - After a device is marked, the isolations still queued for lines of its
       rank block their lines and end as skipped.
     - low
     - None. The cost is a few isolations per mark, listed in the known
       issues.
     - None
     - Open
   * - X9
     - The hard single-bit fault record is logged at classification and the
       count steps at the release, so a read in between sees the record
       without the count.
     - low
     - The specification states that both halves step with the
       isolation-result record.
     - None
     - Done
   * - X10
     - Sentences of the changed text contradicted the microarchitecture (a
       pair with the request register busy), the scrubber's rules and each
       other, and left open when the hard bit is taken and dropped.
     - low
     - Rewritten in the specification and the microarchitecture.
     - None
     - Done
