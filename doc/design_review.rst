Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show with a failing case. A second review of the plan added the
cases D1 to D6. Each row below gives the failing case in short, its severity,
the fix taken into the design or the specification, and the test or run that
covers it. A test named in the last column is in the test plan (the testbench
README); where it does not exist yet, or cannot run because its unit is not
built, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 7 30 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two partial writes merge into one write-queue slot in consecutive
       cycles. The RAM has no write mask, so the second read-merge-write reads
       the word from before the first and writes the first write's bytes back
       stale.
     - high
     - Every writer of the write-data RAM passes one in-order read-merge-write
       pipeline with a same-slot bypass into the merge stage. B, forwarding and
       WR read-out use a word only after it has left the pipeline.
     - Write-queue testbench, merge spacing 0 to 4 with an RMW fill between.
       Write-queue pipeline model. Top-level test ``same_line_spacing``.
   * - R2
     - A partial write waits for its RMW read, a read of the line waits for
       the merge, and the scheduler stays in read mode below the watermark. Or
       partial writes fill the queue and write mode has no eligible WR.
     - high
     - RMW reads are eligible in both directions and urgent when a host read
       waits on the entry. A write-age cap forces write mode.
     - Top-level tests ``r2_partial_under_reads`` and ``r2_all_partial``, each
       with a cycle bound.
   * - R3
     - Refresh precharges one bank index bank group by bank group, and host
       ACTs reopen the first banks before REFsb is eligible, so the refresh
       debt passes its limit.
     - high
     - A forced refresh reserves its banks until the REF issues. PREsb is in
       the command set.
     - Scheduler testbench, saturating traffic to one bank index. Top-level
       test ``r3_refresh_debt``, checked by the device model.
   * - R4
     - A row at the threshold triggers a neighbor refresh on every later ACT,
       because shared counters are never decremented, and the mitigations
       trigger each other.
     - high
     - A recent-aggressor table with exact counts takes over for rows that
       have triggered. W is sized for twice the peak ACTs per window.
     - Not built. Planned test ``rh_double_sided_long``.
   * - R5
     - A read marked to forward from write entry E waits for the RAM read port
       while E is freed and reused for another line, and the forward returns
       the other line's data with OKAY.
     - high
     - Each write entry counts its pending forwards and is freed only when the
       count is zero.
     - Write-queue testbench, drain with read-backs while the read port is
       busy. Write-queue pipeline model. Top-level test ``r5_forward_reuse``.
   * - R6
     - A mitigation holds a bank when ADR arrives, drain mode runs only writes,
       and a queued write to that bank never issues.
     - high
     - Drain mode runs pending and newly triggered neighbor refreshes first on
       a held bank, and the drain bound counts them.
     - Not built. Planned test ``adr_during_mitigation``.
   * - R7
     - A stuck device disturbs one beat of a sparse line, the error aliases to
       a single-bit syndrome of another device, and wrong data returns as
       corrected.
     - high
     - A corrected line in a rank without a mark is provisional and is
       verified by the isolation test before release.
     - Not built. Until the recovery engine exists, corrected lines are
       released at once (known issue). Planned test ``r7_alias_stuck_device``.
   * - R8
     - A device dies, an acknowledged partial write's RMW read fails during
       another line's isolation, the write is dropped, and after the mark the
       old data reads back clean.
     - high
     - Reads that fail during an isolation wait and read again. Full-strobe
       entries are always written. An RMW line still uncorrectable is written
       poisoned with the host bytes.
     - Poisoned RMW: top-level test ``ecc_rmw_poison``. Isolation part not
       built.
   * - R9
     - A row takes almost the threshold of ACTs before and after a window
       reset, so its neighbors see nearly twice the threshold.
     - high
     - Counters keep the previous window's count, the estimate is the sum, and
       the window is at least tREFW. The device model tracks periodic refresh
       per bank.
     - Not built. Planned test ``rh_window_straddle``.
   * - R10
     - A reset in mid-traffic leaves read data in flight that is matched to
       the first new read. After a power loss the ranks are in self-refresh
       and no SRX is sent.
     - high
     - AXI stays not ready until enable. Enable waits for PHY init complete.
       Read data with no read outstanding is dropped. The resume start mode
       sends SRX and waits tXS.
     - Top-level tests ``reset_mid_traffic`` and ``resume_start``.
   * - R11
     - With a tag waiting for its predecessor to finish and a registered flag,
       a single-ID sequential stream returns a line every other cycle.
     - high
     - A tag is eligible once its predecessor's last beat has left the RAM,
       and a two-line output FIFO absorbs RREADY.
     - Top-level tests ``r11_single_id_stream`` and ``perf_seq_read``.
   * - D1
     - A read of a line with a soft error issues, a full write to the line is
       acknowledged and written, and the recovery of the earlier read restores
       the old corrected data over the acknowledged write.
     - high
     - Isolation first blocks the line and waits for its issued writes, then
       reads the line again and takes the verdict and saved data only from
       that read.
     - Not built. Rule in the specification (ECC, isolation). Planned test
       ``iso_write_race``.
   * - D2
     - One stuck cell gives a corrected line, the pattern test fails in that
       device only, the device is marked, and erasure decoding later turns a
       single-bit error in another device into silent corruption.
     - high
     - A pattern test that fails only at the corrected bit logs a hard
       single-bit fault and releases the data without a mark.
     - Rule in the specification. Top-level test ``ecc_stuck_cell_no_mark``
       runs now and checks that no mark is set. The isolation part is not
       built.
   * - D3
     - A line stored poisoned by a check-bit pattern loses the pattern when a
       device of its rank is marked later, and erasure decoding returns wrong
       data with OKAY.
     - high
     - A poisoned line is stored as the valid codeword of a fixed data
       signature, recognized after normal or erasure decoding.
     - ECC testbench (poison with a dead marked device). Top-level test
       ``ecc_poison_after_mark``.
   * - D4
     - A device dies before it is marked, an ADR drain skips isolation for a
       failed RMW read and writes the line poisoned, destroying bytes that
       erasure decoding could have rebuilt. A scrub entry can do the same.
     - high
     - Isolation finishes in drain mode and the RMW read is repeated with
       erasure decoding, inside the drain bound. Scrub entries without host
       bytes are discarded.
     - Not built. Rule in the specification (ADR). Planned test
       ``adr_dead_device_rmw``.
   * - D5
     - Once more than 16 rows reach the threshold, each eviction from the
       recent-aggressor table triggers the next, the bank stays held and an
       ADR drain never completes.
     - high
     - On overflow the evicted row's bank is refreshed row by row without
       triggering, then its counters and table entries are cleared, inside the
       drain bound.
     - Not built. Rule in the specification (row-hammer tracker). Planned test
       ``rh_table_overflow``.
   * - D6
     - A slot whose RMW read is outstanding is completed by a host write,
       written and freed, reused by another line, and the late RMW data fills
       the new line's bytes.
     - high
     - A slot with an outstanding RMW read is not freed until that read has
       returned and been discarded.
     - Write-queue testbench case ``late_rmw_fill``. Top-level test
       ``late_rmw_fill``.
