Ordering models
===============

Two Murphi models check the ordering rules of the host side and the write
queue before the queue RTL is trusted. They are checked with Rumur. The host
ordering model (``dv/protocol/host_order.m``) follows requests as messages
between the front end, the queues, the isolation of a line and DRAM. The
write-queue pipeline model (``dv/protocol/wq_pipe.m``) follows the merge
pipeline and the write-data RAM cycle by cycle. Both stop at the first error
and print the trace that leads to it.

Running the models
------------------

``make model`` runs ``dv/protocol/run_models.sh``, which needs the Debian
package ``rumur`` and a C compiler. The script turns each model into C, compiles
it with ``-O2 -mcx16``, runs it with two threads and a limit of five minutes,
and ends with a line ``N passed, N failed``. It exits non-zero when a model
does not compile, fails a property or does not finish. Set
``MODEL_BUILD_DIR`` to keep the generated files and logs, otherwise they go to
a temporary folder.

.. code-block:: sh

   MODEL_BUILD_DIR=build/model dv/protocol/run_models.sh

Idle fields are undefined (a freed slot, an empty stage, a finished request),
so states that differ only in stale values are counted once. A state with no
enabled rule is reported as a deadlock.

.. list-table:: Results printed by ``make model``
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``host_order``
     - 7,850,303
     - 26,998,061
     - 157 s
     - pass
   * - ``host_order_queue`` (queue depth 1)
     - 7,919,999
     - 27,267,269
     - 167 s
     - pass
   * - ``host_order_queue_old_rule`` (queue depth 1, old re-read rule)
     - 8,715,509
     - 30,043,543
     - 169 s
     - pass
   * - ``wq_pipe``
     - 228,436
     - 759,518
     - 89 s
     - pass
   * - each run with one rule removed
     - under 1,200,000
     - under 2,800,000
     - 12 s or less
     - fails as expected

Most of the ``wq_pipe`` time is spent proving its liveness property after the
states have been explored (about 30 s), and the ``host_order`` runs also end
with the proof of their liveness property. The times were measured with two
threads on a machine whose eight cores carried a load of about 16. Before the
isolation was added the model had 3,327,538 states and ran in 43 s, about
77,000 states per second, which would put the present runs at about 100 s on a
machine without other load. The counterexample runs stop at their first error,
so their state counts vary with the order in which the two threads meet it.

Host ordering model
-------------------

Two AXI IDs send reads, full and partial writes, writes of both lines and
fences to two lines. Line A lies in the persistent window and line B does not.
A line has two byte groups (bytes 0 to 31 and 32 to 63), which is enough for
two partial writes to complete a line between them. Every write carries its
own version number, so a stale byte is seen as a smaller number.

The model contains:

* The front end. Lines enter the write queue in AW order, a write's B is sent
  once every line of it is queued, and a fence's B once every earlier
  persistent write is queued. R data leaves per ID in AR order through a chain
  of read tags.
* The write queue with two slots. A line write merges into the one unissued
  entry of its line or opens a new entry. A partial entry issues its RMW read,
  and the returned line fills the bytes that no write has set. An entry whose
  strobes become full needs no fill, and RMW data that returns for it is
  discarded. A complete entry issues its WR. An entry is freed when its data
  has left, no forward is pending and no RMW read is outstanding.
* The read queue with two tags. A read looks up the newest entry of its line.
  It is answered from a complete entry, waits on a partial one, and goes to
  DRAM when there is none.
* DRAM, which returns read data in command order. A WR issues first and its
  data reaches DRAM in a later step, and the entry is freed only after that.
  A host or RMW read of a line is issued only once the data of every earlier
  WR of the line has been sent, which stands for the write-to-read spacing of
  the scheduler.
* Read faults. A host read of either line, or an RMW read of line A, may
  return a line that is not clean (an uncorrectable line or a provisional
  correction). The read then requests an isolation of its line and waits, and
  a discarded RMW line is never faulted. Faults are not counted, so a read can
  fail again after every isolation.
* The isolation requests. One isolation runs at a time. A request for the
  line under isolation, or for a line already queued, merges with it. Any
  other request is queued when the queue has room and refused when it is
  full, and its read still waits. When an isolation ends, the oldest queued
  request starts.
* The isolation of a line. It blocks the line, so no host RD, WR or RMW read
  of it issues. It waits until the data of every WR of the line issued before
  the block has been sent, reads the line and keeps what that read returns.
  A clean isolation read ends the isolation with nothing to write. Otherwise
  the pattern test leaves a pattern in the line, and the write-back puts the
  saved line back. Forwards from the write queue continue during the block.
* The targeted re-read. When an isolation ends it releases the block and
  wakes the reads of its own line, and every read whose request was refused.
  A woken host read goes to DRAM again and a woken RMW read back to the
  queue. Any other waiting read goes on waiting for the isolation of its own
  line.
* An ADR. AW and AR stop, the front end queues what it holds, DRAM-bound host
  reads are held, every write is drained with its RMW read, and the running
  isolation finishes. The drain ends when the front end holds no write, every
  slot is free and no isolation runs, and DRAM is then checked. When ADR falls
  the held reads are issued and answered. Reads that waited for an isolation
  during the drain are held as well.

A message that its receiver does not expect is an error, for example read data
for a tag with no read outstanding or RMW data for a slot with no RMW read
outstanding. The model checks that:

* a read accepted after a write's B returns that write's bytes or newer ones;
* R data of one ID returns in AR order and B responses in AW order;
* a fence completes only after every earlier persistent write is queued;
* after ADR, DRAM holds the newest queued write of every byte, so every
  acknowledged write is there;
* a forward returns the data of its own line, and RMW data lands only in the
  entry that asked for it;
* an isolation never writes back a line older than the newest write that has
  reached DRAM, and no read returns the test pattern;
* isolation data arrives only for the isolation read that is outstanding;
* a line has at most one unissued entry;
* no read waits forever for an isolation: from every reachable state a state
  with no waiting host or RMW read can be reached (a liveness property);
* no state is stuck before every request has completed.

Write-queue pipeline model
--------------------------

The pipeline model runs one subchannel's write queue clock by clock with two
slots, two lines of two byte groups, three line writes and one host read.
Every cycle it chooses freely whether a WR is taken, an RMW read issues, RMW
data returns, a line write arrives and a read is looked up. The stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Action
   * - entry
     - line write transfer or fill
     - RAM read of the slot
   * - merge
     - next
     - merge the bytes over the RAM word or a bypassed word
   * - write
     - next
     - RAM write of the whole word
   * - done
     - next
     - holds the written word for the bypass

The RAM has one read and one write port and no write mask. A read and a write
of one address in the same cycle return the old word. The merge stage takes
its word from the write stage when that holds the same slot, else from the
done stage, else from the RAM. The RAM read port serves the WR read-out, then
the pipeline entry, then forwards. A returning fill enters ahead of a line
write, which waits (``wr_ready`` low) while the port is taken.

The model checks that the WR read-out returns exactly the bytes acknowledged
for the entry, that the entry taken by a WR holds the newest acknowledged byte
of its line, that a forward returns the data of its own line and nothing older
than what was acknowledged when the read was looked up, that RMW data lands
only in the slot of its own line, that the one-entry fill buffer never
overflows, and that every write reaches DRAM and the read completes.

What the models leave out
-------------------------

The host ordering model runs with three requests. With four it had explored
more than 35 million states after five minutes, with millions still queued, so
it was cut down. A write of both lines is always a full-line write, which took
the three-request run from 12.6 million states to 3.3 million before the
isolation was added. The isolation, its request queue and the targeted
re-read were added at the same size, and cut down as follows to the figure
above:

* The isolation queue holds four requests in the design and none in the
  main run (``ISO_QUEUE_DEPTH``). With two lines only a depth of 0 fills, so
  a request for the other line is refused while an isolation runs, which is
  the case of the wake-up at any isolation end. At that depth every waiting
  read belongs to the running line or was refused, and the old and the
  targeted rule wake the same reads. A second run at a depth of 1
  (``host_order_queue``) never refuses. There a read waits for a queued
  isolation of its own line while the other line's isolation ends, which is
  the case of the targeted wake-up, and a request merges with a queued one.
* RMW reads of line B do not fault. A run in which they did took 9.0 million
  states and 230 s, too close to the limit on a loaded machine, and with the
  device mark as well it had explored 11.8 million states after five minutes
  and was stopped.
* The device mark is left out, so is the wake-up of every waiting read of a
  rank when an isolation marks one of its devices. The other two wake-ups
  already end every wait, which the liveness property shows, so the mark can
  only end a wait earlier.
* A fault is a verdict only. The model has no data error, no retry count, no
  poison and no verified read, so a woken read can fail again. Steps 3 to 5
  of the isolation are one step that writes the pattern, followed by the
  write-back, and the isolation result is not modelled. The saved line is
  written back whatever the verdict.
* The model checks safety, deadlock and that a waiting read can always be
  read again. It does not check that a read which fails on every isolation
  ends, which the specification bounds with poison after the second wait, nor
  how often a read is issued again. The old rule, which reads every waiting
  read again at any isolation end, passes the model too (see
  `Counterexamples`_). Its cost in reads and in ``CE_COUNT`` is bounded by the
  top-level test ``ecc_single_bit``, as the section Re-read bound of the
  top-level test plan describes.

Both models leave out:

* ECC data, retry, poison, device marks and scrub (the scrub writer of the
  pipeline is not modelled). The pipeline model has no isolation;
* DECERR, bursts longer than one line per request, and the W channel apart
  from AW;
* the second subchannel and the second rank;
* scheduler priorities, watermarks, the write-age cap and the starvation cap.
  The scheduler picks any eligible command, so the models show that every
  request can complete, not that it completes within a bound (finding R2 of
  the design review needs its own test);
* the RMW read ages and the read-queue depth beyond two tags.

The host ordering model folds the WR data read-out into the WR issue, because
nothing merges into an issued entry. The pipeline model has no ADR and no
DRAM-bound host reads, lets a forward be requested in the cycle of its lookup,
and checks forward data at the RAM read instead of the fixed number of cycles
later at ``fwd_ret_valid``.

Decisions for the specification
-------------------------------

The models needed the rules below, which the architecture does not state.
Each must become a rule of the specification.

#. The write-data RAM returns the old word when one address is read and written
   in the same cycle. The merge pipeline therefore has a done stage after the
   write stage, and both bypass into the merge stage, the write stage first.
#. A slot has left the pipeline when no merge for it sits in the fill buffer,
   the merge stage or the write stage. ``fwd_ok`` and the WR candidate both
   require this, so the WR read-out needs no bypass.
#. A line write that arrives in the cycle of the WR take of its line's entry
   opens a new entry.
#. The lookup of a read sees the write queue as it was before the current
   cycle. A line write accepted in the same cycle is not found, which is
   allowed because that write's B comes later.
#. RMW data has no ready and the WR read-out has the RAM read port first, so
   ``qz_wq`` holds one fill in a buffer. A fill waits at most one cycle,
   because a WR take and a returned line each occupy two cycles. A waiting
   fill enters the pipeline ahead of line writes.
#. A fill writes the bytes that no line write had set when the fill entered
   the pipeline. Line writes that enter after it merge over it.
#. An RMW read issued in the cycle in which a line write fills the entry's
   strobes stays outstanding, and its data is discarded on return.
#. RMW data is routed by slot alone. Data for a slot with no RMW read
   outstanding is an assertion failure in ``qz_wq``.
#. B is sent at the line transfer into ``qz_wq``, not when the merge leaves
   the pipeline. The pipeline is in order and the lookup finds a line that is
   still in it. The ADR drain must wait until the pipeline is empty.
#. Forwards continue during the ADR drain, and only DRAM-bound host reads are
   held. The drain is complete when every write-queue slot is free. If forwards
   were held, an entry with a pending forward could never be freed.
#. When the newest entry of a line is freed while an older entry of that line
   still waits for a forward, a new read of the line goes to DRAM. That is
   correct because the newer entry's WR was issued after the older one's and
   DRAM applies writes in command order.
#. A forward may return bytes of writes accepted after its read, never bytes
   older than the newest write acknowledged before the read.
#. A write of several lines is acknowledged when its last line is transferred,
   and a fence is acknowledged when it is the oldest write or fence without a
   B.
#. An isolation must not issue its read until the data of every WR of its
   line issued before the block has been sent. The block alone is not enough
   once the isolation's own commands skip the write-to-read spacing, because
   the read then returns the line from before the write and the write-back
   puts it back over an acknowledged write.
#. A write-queue entry whose RMW read waits for an isolation and whose
   strobes are then filled by a later write needs no read again. Its WR waits
   for the block to be released like any other access.
#. A read that waited for an isolation is issued to DRAM again, and the
   write queue is not searched again. DRAM then holds at least every write
   acknowledged before the read was accepted, because such a write had left
   the write queue before the read found no entry of its line.
#. The ADR drain ends only when no isolation runs and no RMW read waits for
   one, because the running isolation must finish and the waiting RMW read
   is issued again when it ends. Host reads released by the end of an
   isolation during the drain are held with the other DRAM-bound reads.

Counterexamples
---------------

Each rule below was removed in one run to show that it matters. The switches
(``BYPASS_RULE``, ``FWD_COUNT_RULE``, ``RMW_HOLD_RULE``, ``ISO_WAIT_RULE`` and
``REFUSED_REREAD_RULE``) are constants of the models and exist only for these
runs. They are not options of the design. A run can stop at a deadlock
instead of the message listed, when the two threads reach a read that waits
forever before the wrong data, and ``run_models.sh`` accepts both.
``run_models.sh`` makes each variant, expects the failure and counts it as
passed. Each trace is written up as a test case for the top-level and
write-queue tests.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Model
     - What goes wrong
     - Case file
   * - Same-slot bypass into the merge stage
     - ``wq_pipe``
     - A merge two cycles after another into the same slot reads the word from
       before the first merge and writes it back, so acknowledged bytes are
       lost.
     - ``dv/tests/cases/order_bypass.txt``
   * - Pending-forward count
     - ``wq_pipe``
     - A slot is freed while a forward waits for the RAM read port, is reused
       by another line, and the forward returns that line's data.
     - ``dv/tests/cases/order_fwd_count.txt``
   * - Pending-forward count
     - ``host_order``
     - A read waits on a partial entry, the entry is written and freed, and the
       slot is reused before the forward.
     - ``dv/tests/cases/order_host_fwd_count.txt``
   * - No free while an RMW read is outstanding
     - ``wq_pipe``
     - An entry filled by a later write is written and freed before its RMW
       data returns. The data arrives for a free or reused slot.
     - ``dv/tests/cases/order_rmw_hold.txt``
   * - No free while an RMW read is outstanding
     - ``host_order``
     - As above, at the message level.
     - ``dv/tests/cases/order_host_rmw_hold.txt``
   * - Wait for the writes issued before the block
     - ``host_order``
     - A WR of the line issues, a host read of the line fails and the block
       starts before the WR data is sent. The isolation read returns the line
       from before the write, the write lands, and the write-back puts the old
       bytes over the acknowledged write.
     - ``dv/tests/cases/order_iso_wait.txt``, covered by the top-level tests
       ``iso_write_race`` and ``adr_during_isolation``
   * - Re-read after any isolation end once a request was refused
     - ``host_order``
     - An RMW read of line A fails while the isolation of line B runs, and
       its request is refused. The isolation of B ends and wakes only the
       reads of B, so the RMW read waits forever and the write never drains
       (reported as a deadlock).
     - no case file, covered by the top-level test ``iso_queue_full``

A last run (``host_order_queue_old_rule``) sets ``TARGETED_REREAD_RULE``
false at a queue depth of 1, which restores the old rule of reading every
waiting read again at any isolation end. It must pass, and does, because the
model checks safety and progress and not the number of reads.
