# Quezon-DMC

Quezon-DMC is a DDR5 memory controller for x8 registered DIMMs, written in
SystemVerilog. It takes AXI4 requests and APB register accesses on the host
side and drives one DFI-style command-level PHY interface per 40-bit
subchannel. Each beat is protected by a (40,32) Hsiao SECDED code whose
device blocks are invertible, so a marked device can be corrected as an
erasure. A recovery engine verifies every correction and finds and marks a
failing device by a pattern test on the failing line, a patrol scrubber walks
the whole capacity, a row-hammer tracker refreshes the neighbors of hot rows,
and an ADR request drains every accepted write and puts the DRAM into
self-refresh.

```
            AXI4 (512 or 256 bits)          APB            i_adr_req
                  |                          |                  |
        +---------v----------+         +-----v-----+       +----v-----+
        | front end          |<-config-| registers |       | ADR      |
        | address map, B     |         | error log |       | drain    |
        | order, reorder buf |         | counters  |       +----+-----+
        +----+----------^----+         +-----^-----+            |
   line req  |          | line data          | marks, records   |
        +----v----------+----+     one per subchannel           |
        | read queue         |<----------+   |                  |
        | write queue + RAM  |  block,   |   |                  |
        +---------+----------+  retry    |   |                  |
                  | candidates  +--------+---+-----+            |
        +---------v----------+  | recovery engine  |            |
        | scheduler, bank    |<-+ patrol scrubber  |            |
        | timing, refresh,   |<-+ row-hammer       |            |
        | power, self-refr.  |  | tracker          |            |
        +---------+----------+  +--------^---------+            |
                  | row and column       | decoded lines        |
        +---------v----------+           |                      |
        | PHY interface      +-----------+   <--- drain --------+
        | ECC encode, decode |
        +---------+----------+
                  v
        DFI-style PHY interface
```

| Build | AXI data | Subchannels | Ranks | Peak |
|---|---|---|---|---|
| Large | 512 bits | 2 | 2 | 20.48 GB/s |
| Small | 256 bits | 1 | 1 | 10.24 GB/s |

## Release

Release 1.0 was made at commit 95f075f, with the RTL of commit e0661b0. The
RTL here mends faults found in that release: an ADR request that returns a
few cycles after it fell could raise `o_adr_done` with a rank out of
self-refresh or hang the drain, a stuck cell with a transient flip in one
line marked a device, a correction that matched a known hard single-bit
fault was released although a dead device can give the same syndrome, the
device field of uncorrectable records, a missing stored-poison record and
assertions that fired after a reset of one cycle. It also mends faults that
those fixes left: the line of a dead device was never isolated while
corrected reads of lines with stuck cells kept the isolation queue busy, a
verified read released any correction, so a device that died just before it
was released as corrected data, the count of hard faults ran ahead of the
count of ended isolations, and the small build and two units missed the
clock with ideal clocks. The design review table gives each fault with its
fix and test (rows V9 to V21) and the reviews of the fixes (rows W1 to W14
and X1 to X10). Every feature of the requirements is in the RTL,
wired into `qz_dmc` and tested at the top level. The data corruption cases
that the review of the fixes found and that remain open stand in the Known
issues list, with every missed target.

The interface specification is in `doc/interface.rst`, the units and the
signals between them in `doc/microarchitecture.rst`, the design review table
in `doc/design_review.rst` and the ordering models in
`doc/ordering_models.rst`. Software sees the register map through
`include/qz_dmc_regs.h`. The test plan is `dv/tests/README.rst`, the mutation
flow `dv/mutants/README.rst`, and synthesis and layout are described in
`syn/README.rst`.

## Features

| Feature | Shown by (all run by `make test`) |
|---|---|
| AXI4 writes of every burst type and size, strobes, line merging, B in AW order, DECERR at or above capacity, exclusive accesses answered OKAY | `bursts_all`, `strobes`, `fixed_write_combine`, `decerr`, `exclusive` |
| Fences and the persistent window with its counter | `fences`, `adr_fence` |
| Reads split per line, per-ID order, reorder buffer with chains across subchannels, one line per cycle for a single ID | `perf_seq_read`, `random_mix`, `backpressure` |
| Address map with bank-group hashing | `map_hash` |
| Write queue: byte merge, one read-merge-write pipeline with bypass, RMW reads, forwarding, pending-forward counts, slot reuse | write-queue testbench, `same_line_spacing`, `r5_forward_reuse`, `order_*` |
| FR-FCFS scheduler with look-ahead picks, auto-precharge, watermarks, write-age and starvation caps, RMW reads in both directions, fixed priorities of the refresh, ADR, tracker, recovery, host, scrub and power-down requesters | scheduler testbench, `r2_partial_under_reads`, `r2_partial_only_queue`, performance tests |
| Row ownership: a row opened by a host queue or the scrubber stays with its request until the column command, so every accepted timing set makes progress, with a progress bound per bank | scheduler testbench, `livelock_rcd_ras`, `random_timing` |
| Every DRAM timing as a register, checked in DRAM clocks by the device model, and an enable refused while `T_WTR_S`, `T_WTR_L` or `T_WR` is too short for `T_WL` | every top-level test, `timing_floor_wtr`, `random_timing` |
| All-bank and same-bank refresh with postponement, forced refresh that reserves its banks, and pull-in only on a truly idle rank | scheduler testbench, `r3_refresh_samebank`, `r3_refresh_allbank`, `startup_refresh` |
| SECDED encode and two-stage decode, retry of uncorrectable reads, poison on RRESP and RUSER, stored poison as a signature codeword | ECC testbench, parity-check matrix proof, `ecc_*` |
| Recovery engine: provisional corrections held until their line is verified and released only at the hard single-bit fault that the isolation found, isolation requests from every uncorrectable pair with the last queue entry kept for them, isolation with line block, wait for issued writes, pattern test, device marking by hardware only for two or more failing bits of one device, hard single-bit faults logged, reads that wait for an isolation and read again at the end of their own line's isolation, a mark of their rank, or any end once refused | recovery testbench, `r7_alias_stuck_device`, `iso_write_race`, `ecc_case_a`, `dead_device_random`, `two_failing_lines`, `ecc_single_bit`, `iso_queue_full`, `iso_reflip`, `verified_rewait`, host ordering model, `iso_stuck_check_flip`, `iso_pattern_stuck_cell`, `hard_bit_dead_alias`, `ue_record_device`, `rmw_poison_record`, `iso_dead_device_load`, `iso_count_steps`, `verified_dead_alias`, `verified_dead_alias_rmw`, `verified_hard_bit` |
| Erasure decoding of a marked rank, marks by software or hardware taking effect for reads in flight, partial writes merged over erasure-corrected bytes | `mark_in_flight`, `partial_write_marked_rank`, `ecc_stuck_lane_mark` |
| Patrol scrub over the whole capacity, with corrections and poison written by isolations only | scrub testbench, `scrub_corrects`, `scrub_host_race`, `scrub_finds_dead_device`, `scrub_poison` |
| Row-hammer tracker: count-min table in single-port RAMs, recent-aggressor table, neighbor refresh through the remap table, overflow sweep | tracker testbench, `rh_*` tests, checked by the device model's victim counts |
| ADR drain: acceptance stops, every accepted write drains with its RMW read, isolations and neighbor refreshes finish, PREab and SRE, done; resume after power loss | `adr_*` tests (`adr_request_again` for a request that returns before the ranks are awake), host ordering model, `adr_during_sweep` (outside CI) |
| Idle power-down per rank with PDE and PDX, each rank woken only by its own work | scheduler testbench, `power_down`, `power_down_per_rank` |
| Registers, error log with 12 record types, event counters and interrupts, all reached through the C header | `registers`, `registers_fields`, `idle_status`, the ECC and recovery tests |
| Reset in mid-traffic, in each controller state, and an access in the first cycle after it | `reset_mid_traffic`, `reset_states`, `reset_one_cycle`, `reset_lost_write`, `start_first_cycle` |
| Full-feature random traffic with errors, a device death, neighbor refreshes, scrub, power-down, ADR cycles with resume and resets | `random_all` |

## Running the tests

```
make lint elab test coverage formal mutants
```

This is the command that CI runs, through `.ci/run`, which runs the steps in
two lanes side by side to use every core (see below). `make lint` runs
Verilator and slang on both builds and checks that every RTL file is laid out
as `verible-verilog-format` lays it out. `make elab` runs the synthesis tool's
elaboration check on both builds (no latch, loop, undriven or multiply driven
net). `make test` runs the parity-check matrix proof (with the isolation
patterns), the unit testbenches of the ECC decoder, the PHY interface, the front-end FIFO, the
recovery engine, the write queue, the scrubber, the scheduler and the
row-hammer tracker, the self-tests of the harness and of the device model, and
the top-level tests with the harness built by the simulator and by Verilator.
It ends with an `N passed, N failed` line that counts tests: each unit
testbench, proof and self-test is one test, and each top-level run is one.
`SUITE_JOBS` sets how many test targets run at once (1 by default), and
`TB_JOBS` how many top-level runs and build jobs each harness uses.

`make coverage` reports line and branch coverage of the RTL, per module and in
total, and the cover points of the test plan, and fails when the total line or
branch figure is below 90% or a cover point is missed. The Verilator harness
of `make test` is built with coverage, so the top-level share comes from the
Verilator run of `make test`, and `make coverage` runs that suite again only
when its counts are missing or older than the harness. The unit testbenches
are built again with Verilator for their share (`make cover-units`), because
the simulator counts no coverage. The report is in `build/cover/report.txt`,
the annotated sources in `build/cover/annotated`, and the exclusions, each
with its reason, in `dv/cover/exclusions.txt`. The test plan lists the cover
points.

`make formal` runs the formal proofs. `make mutants` runs the mutant rows of
every unit whose tests pass. `make model` runs the two Murphi models (outside
CI, it needs the Debian package `rumur`). The long runs run outside CI, as the test plan says, on a harness of
their own built without coverage (`make tb-long`): `make random-long`
(`random_all_long` on both builds), `make adr-during-sweep`, `make perf-rh`
(two whole `RH_WINDOW`s), `make rh-overflow-long` (`rh_table_overflow_long`)
and `make formal-long`. On the release RTL, `make random-long` passed seed 53
on both builds (1,051,009 and 1,080,115 cycles), `make adr-during-sweep`
passed on both builds, and `rh_table_overflow_long` passed on the small build
(a whole bank sweep in 1,210,244 cycles, no row missed). `make perf-rh LONG_BUILD=small` ran both windows with no mitigation pair, and
`make perf-rh` on the large build was stopped after one whole window with
none. `make formal-long` was not run as a whole. The tools behind each step, and their versions, are
listed in `tools/README.rst`. The Python package `galois` is installed by
`make test` into a virtual environment in `build/`.

In CI, one lane runs `make cover-units`, `make test` and then `make
coverage`, and the other runs `make lint`, `make elab`, `make formal` and
`make mutants`. Each lane gets half of the cores that `nproc` reports. The log
of each step is kept in `build/ci`.

## Synthesis and layout

`make synth` synthesizes both builds at the ASAP7 slow corner and fails when
either misses the 320 MHz clock with ideal clocks. `make pnr` then lays out
every block with the stock OpenROAD flow from one `config.mk` and one SDC,
checks each layout (every net routed, no router or antenna violation, no
negative setup or hold slack at the slow and the fast corner, timed at the
SDC's clock) and proves each routed netlist equal to its RTL. Both run
outside CI and need `FLOW_HOME`. The large build is far past 40,000 cells, so
`make pnr` lays out:

- the whole design at the small build's size (one subchannel, one rank,
  256-bit AXI), which times the paths between the units
- `qz_subch` alone at the large build's two ranks
- every unit alone at its full size (17 units, down to `qz_power` and
  `qz_adr`), `qz_rob` at its default 8-bit `META_W` (at the front end's
  22 bits it is laid out inside `qz_fe` and `qz_dmc_small`)

It then runs `make gate-test` (two top-level tests on the small build's
synthesized netlist) and `make gate-reset` (reset from X, every control
output known), and fails if any layout, proof or gate-level run fails.
`PNR_JOBS` layouts run at a time (3 by default, about two cores each). The
proofs of the two largest take about 12 GB of memory each and take turns,
and the run needs about 25 GB of free disk. On an 8-core machine `make synth`
took 314 s and `make pnr` 2,237 s. `syn/README.rst` gives the targets, the
constraints and the figures.

## Formal proofs

```
make formal
```

`make formal` runs the proof jobs of `dv/formal/jobs.txt` with SymbiYosys,
four at a time (`FORMAL_JOBS`), and ends with an `N passed, N failed` line. A
job passes only when the proof tool reports a pass for it. A counterexample,
an engine that gives up, an error or a run longer than `FORMAL_TIMEOUT` (420
s) fails the target. Each property is written twice in its checker under
`dv/formal/`: as an immediate assertion for the proof, and as a concurrent
assertion that runs in simulation. The checkers are bound to their units by
`bind` and compiled with the top-level harness and with the write-queue,
recovery and scheduler testbenches, so every test checks them too. A proof
harness (`fv_*.sv`) drives each unit at its ports with the assumptions given
below, and a trace it finds can be read from `build/formal/<job>/engine_0`.
The times in the table are from one run of `make formal FORMAL_JOBS=3` on the
RTL of commit f4daf7a, on a shared 8-core machine that also ran layouts and
simulations, in which all ten jobs passed.

| Property | Unit | Proof | Time |
|---|---|---|---|
| Acceptance is stopped while the ADR request is high, in the drain and while any rank is in self-refresh or within `T_XS` of its SRX, `o_adr_done` after a drain needs every rank settled in self-refresh in the cycle before, `o_adr_done` rises only after a request in the cycle before, drain-idle rises only after `DRAIN_SETTLE` idle cycles and always after them in drain, and `o_adr_done` follows within 2 cycles of every subchannel idle and in self-refresh | `qz_adr` | Full proof by induction, 2 subchannels | 3 s |
| The refresh debt, counted at the ports from enable (a REFsb counts a quarter interval), never exceeds `REF.POSTPONE + 1` intervals | `qz_refresh` | Bounded, 72 cycles, `T_REFI` 31 to 33 (the specification's lower limit on `T_REFI` with every timing at the two-cycle floor is 30), postponement and pull-in up to 1, the harness's bank table and mask following the row issue register | 217 s |
| No command breaks a programmed bank or rank timing of the timing table (an observer of the commands in the order the PHY sees them, `o_row_issue` and a register of `o_col_issue`, that also models auto-precharge, power-down and self-refresh), and no row and column command collide in one cycle | `qz_sched` | Bounded, 12 cycles, 1 rank, a fixed scaled timing set, requests to 4 banks on 2 rows | 131 s |
| A watched request of the read queue (`progress`) or of the write queue (`progress_wq`) gets its column command within the progress bound of the specification with no request served ahead of it, 48 counted cycles from its arrival at this timing set (see Progress of the livelock fix) | `qz_sched` | Bounded, 56 cycles, 1 rank, 2 banks with 2 rows, `T_RCD` 5 above `T_RAS` 2 | 231 s and 177 s |
| A line is written once for all lines merged into it, write data follows its take by 2 cycles with the last accepted value of the tracked byte, a WR goes to the open row, an unwritten line is found by a lookup and keeps the queue busy, and a slot with an RMW read out keeps its line and gets no second RMW read | `qz_wq` | Bounded, 8 cycles, one free tracked line and byte, lines to 2 columns of 4 banks on 2 rows, clean RMW data, no forward and no isolation | 192 s |
| Lines of one ID leave in request order, none lost, duplicated or reordered, DECERR lines included | `qz_rob` | Bounded, 12 cycles, 2 subchannels, 4 IDs, one free tracked ID with up to 4 lines out | 47 s |
| B responses follow AW order, none without an outstanding write or before the last W beat of its write, and a B is held until its handshake | `qz_axi_wr` | Bounded, 10 cycles, 256-bit data, 4 IDs, up to 3 writes out, bursts of 1 to 4 full beats | 18 s |
| Isolations start in request order, end only while running, take at most one new line per cycle, and drop only the lines that the refusal rule names (any line at a full queue, a line without `uncorr` with one entry free, a host or scrub line in drain), each with its refused output high; the line block is on the running line and low in the release cycle, covers every column command of the engine, one device mark at most is set per isolation, and the hard-fault event and a nonzero `iso_bit` come only in the release cycle of a hard single-bit result | `qz_recovery` | Bounded, 10 cycles, drain low, requests to 8 lines, every bank open, `T_WL` 1, zero read data so that the data path folds away | 24 s |

With the checkers bound, `make test-wq` ended with `4015304 passed, 0
failed`, `make test-sched` with `22 passed, 0 failed` and `make
test-recovery` with `618822 passed, 0 failed` over its four seeds, with no
assertion failure. The small build's lines of the top-level test list ran on the Verilator
harness with every checker bound and ended with `70 passed, 0 failed` (one
line belongs to the simulator's harness). The large build and the
simulator's harness were not run with the checkers.

The cover task of each job file shows what the CI depth reaches. At their
CI depths the scheduler issues column commands, the write queue takes the WR
of a tracked line with its tracked byte set, the reorder buffer returns a
tracked line with another one behind it, and the refresh debt reaches its
limit. The recovery engine does not end an isolation within 10 cycles, so
the release, order-of-end and mark properties are checked there only in
simulation, by the recovery testbench and the top-level tests.

`make formal-long` runs the jobs deeper (20 cycles for the scheduler and the
reorder buffer, 14 for the write queue, 16 for the write channel, 24 for the
recovery engine and 136 for the refresh machine) and the cover tasks. It is
outside CI because it takes longer than CI allows, and it was not run as a
whole.

The R beats of `qz_axi_rd` have no checker of their own; their per-ID order
rests on the reorder buffer's proof and the reference model of the top-level
tests. The refresh debt is checked at the refresh machine, not at the
scheduler's ports. The recovery properties in drain mode are proved by the
task `drain` of `dv/formal/qz_recovery.sby` (bounded, 10 cycles, no scrub
request while the drain is high), which passed in 36 s in the same run.
Each request port of that harness carries its own source, as the queues and
the scrubber drive it, because the engine refuses host and scrub requests in
the drain by their source field.

### Progress of the livelock fix

The tasks `progress` and `progress_wq` of `dv/formal/qz_sched.sby` prove the
progress bound of the scheduler's livelock fix (see Progress bound in the
interface specification) for one watched request of the read queue and of the
write queue (a WR or an RMW read). The harness follows the request at the
ports of `qz_sched`. It arrives in a running cycle, and its wait is counted
as the specification counts it: every cycle except one in which a column
command issues or the request's direction does not allow it. The count starts
at the arrival, so it also includes the wait for the bank before the
request's ACT, which the specification does not count. The proof checks that
the count never exceeds `(AHEAD + 1) * (6 * T_MAX + 16) + CAP` cycles before
the request's column command. This is the specification's bound with the two
queue depths replaced by the number of requests that the harness lets go
ahead (`AHEAD`, set to 0) and both caps set to `CAP` (2 cycles).

The timing set of these tasks has `T_RCD` 5 above `T_RAS` 2, the case of the
livelock, so `T_MAX` is 5 and the bound is 48 counted cycles. A `T_RCD` below 5
would not exercise the ownership rule, because a host PRE is held off for 3
cycles after every ACT and the request's column command then comes first. A
request that arrives in the first running cycle (step 3) and is never served
exceeds the bound at step 54, so the depth of 56 cycles covers the whole bound
for a request that arrives in the first two running cycles. A request that
arrives later is checked only up to the depth. The task `progress_cover`
shows that a watched request reaches half the bound (24 counted cycles, at
step 30) and that one is served after a quarter of it (step 32), so the
assumptions leave room for long waits. On the shared machine under a load of
about 15, `dv/formal/run_formal.sh --jobs 2` passed the two progress tasks
together in 142 s and 151 s, and `progress_cover` with the scheduler's `bmc`
task in 150 s and 67 s. With the registered row issue, `make formal
FORMAL_JOBS=2` passed all ten jobs, the two progress tasks in 105 s and 93 s.

| Setting | Value in the progress tasks |
|---|---|
| Ranks, banks, rows | 1 rank, banks 0 and 4 (bank groups 0 and 1), rows 0 and 1, column 0, entries 0 and 1 of each queue |
| Timing set | `T_RCD` 5, `T_RP` 2, `T_RAS` 2, `T_RC` 4, `T_WR` 2, `T_RRD_S` 2, `T_RRD_L` 2, `T_FAW` 4, `T_CCD_L` 2, `T_CCD_L_WR` 2, `T_WTR_L` 2, `T_RTW` 2, `T_RFC` 2, `T_RFCSB` 2, `T_REFSBRD` 2, `T_XP` 2, `T_XS` 2, `T_CKSRE` 2, `T_PD` 2, all others 1, `T_REFI` 1,000 |
| Tied off | No ADR, read credit and PHY initialization always given, both queues report work for the rank, no tracker, recovery or scrub request and no line block |
| Candidates | Formed from the look-ahead vectors of the cycle before (an ACT for a closed bank with `can_act`, a PRE for a bank open on another row with `can_pre` and, unless urgent, no pending hit, a column command for a bank open on its row with `can_rd` or `can_wr`), withdrawn when their bank opens or closes, and otherwise kept until taken or until a row broadcast names their bank |
| Watched request | Entry 0 on row 1 of bank 0, the oldest request of the subchannel. Its queue offers its next command whenever the look-ahead allows it and shows its row hit while its row is open. No request is urgent and neither queue is starved or aged before it has waited `CAP` cycles. From then on it is urgent and its own queue presses (`starved` for a read, `aged` without `starved` for the write queue) |
| Other requests | No other request gets a column command, or an ACT to the watched bank, while the request waits (`AHEAD` 0). Both queues may otherwise precharge and activate both banks, so only the ownership rule keeps a lower request from closing the watched row |

Because `T_REFI` is longer than the depth, no refresh falls within it, and the
ranks never power down. The scheduler's own `a_bank_progress_formal` is part
of the proof, but its bound at this timing set is 5,936 counted cycles, far
beyond the depth, so it cannot fail there. Requests served ahead of the
watched one, the specification's bound at full queue depths and the reference
timing set, refresh, power-down, the ADR drain, the holds of the tracker, the
recovery engine and isolations, the scrubber and a second rank are left to
simulation, where `a_bank_progress` checks the bound in every scheduler and
top-level test.

## Measured results

Each row names the RTL it was measured on. The current RTL is that of
commit bbc4297. The rows of `make test`, `make coverage`, `make formal` and
`make mutants` come from one run of `.ci/run` on a clean clone of commit
76a0620 with an empty home folder, which passed in 47.8 minutes on an 8-core
machine. The RTL of that commit differs from the current one only in the
write queue, which now takes the line of its stored-poison record from the
register of the taken WR. At the current commit the whole top-level list ran
again on the Verilator harness (102 passed on the small build and 106 on the
large build, 0 failed), `make lint` was clean and `make test-wq` passed, and
the test helpers that the three recovery tests share moved into one header.
A later run of `.ci/run` on a clean clone of commit cd06f88, with the same RTL
and tests as the current commit, passed in 30.0 minutes with the same counts
(`make test` 426 passed, coverage 100.0% of lines and 99.2% of branches with
96 of 96 cover points, formal 10 of 10, mutants 59 of 59 killed); its
performance figures were not compared with the rows. The synthesis, layout and gate-level rows come from `make synth` and then
`make pnr` on a clean checkout of commit cd06f88, whose RTL is that of commit
bbc4297.

| Figure | Target | Large build | Small build | Make target |
|---|---|---|---|---|
| Sequential 64-byte reads, data-bus efficiency | 90% | 100.0% | 97.3% | `make test` (`perf_seq_read`) |
| Random reads across all banks, data-bus efficiency | 60% | 95.3% | 94.6% | `make test` (`perf_rand_read`) |
| Read latency of an idle controller, AR handshake to the first R beat and to RLAST, PHY read latency 8 | 20 + 8 and 20 + 8 (large), 20 + 8 and 21 + 8 (small) cycles, as before the row issue register | 28 and 28 cycles | 28 and 29 cycles | `make test` (`read_latency_idle`) |
| ADR drain of full write queues, random banks: measured against the bound | within the bound | 279 of 24,663 cycles | 302 of 17,671 cycles | `make test` (`adr_full_queue`) |
| ADR drain of full write queues, one bank per subchannel | within the bound | 2,564 of 24,663 cycles | 2,565 of 17,671 cycles | `make test` (`adr_full_queue`) |
| ADR drain bound at the reference timing set, no sweep pending and every sweep pending | | 54,502 and 95,928,218 cycles | 44,296 and 42,928,414 cycles | `make test` (`test-model`) |
| ADR drain with one sweep running and one waiting, release RTL | within the bound | 2,401,503 of 3,011,953 cycles | 2,395,119 of 2,689,968 cycles | `make adr-during-sweep` (not run on the current RTL) |
| Neighbor-refresh cost, random traffic at the default threshold | 3% at most | 0.000% (0 refreshes in 25,000 cycles) | 0.000% | `make test` (`perf_rh_cost`) |
| Neighbor-refresh cost over whole `RH_WINDOW`s (10,240,000 cycles each), random traffic at the default threshold, release RTL | 3% at most | 0.000%, no mitigation pair in 10,250,000 cycles, one whole window (the run was stopped there, see Known issues) | 0.000%, no mitigation pair in two whole windows (20,480,000 cycles), data bus 81.2% busy | `make perf-rh`, `make perf-rh LONG_BUILD=small` (not run on the current RTL) |
| First 5,000 cycles after enable with writes queued, data-bus efficiency from running | no pull-in while work waits | 67.7%, no pull-in | 80.5%, no pull-in | `make test` (`startup_refresh`) |
| Top-level test runs | all pass | 206 passed, 0 failed on the simulator's harness and 208 passed, 0 failed on the Verilator harness (both builds); `make test` 426 passed, 0 failed | | `make test` (`test-top`, `test-top-verilator`) |
| Line and branch coverage of the RTL, cover points | 90%, 90%, every point | 100.0% of lines (2,180), 99.2% of branches (1,307 of 1,318), 96 of 96 cover points | | `make coverage` |
| Formal proofs | all pass | 10 of 10 jobs passed (one full proof, nine bounded) | | `make formal` |
| Mutant rows | every row killed, proved equivalent or waived | 59 of 59 CI rows killed; 1 more proved equivalent, 1 waived (M75) | | `make mutants` |
| Synthesis at the ASAP7 slow corner, 3.125 ns, worst setup slack with ideal clocks | 0 ps or more | +41.3 ps, 706,511 cells | +192.8 ps, 299,260 cells | `make synth` (314 s) |
| Same runs, synthesis estimate with layout effects | 0 ps or more | +8 ps | +13 ps | `make synth` |
| Units synthesized alone, worst setup slack with ideal clocks | 0 ps or more | every unit meets, the least `qz_rh` by 13.0 ps and `qz_subch` by 23.6 ps (table in `syn/README.rst`) | | `make pnr` |
| Layouts, routed and proved equal to their RTL | every net routed, no router DRC or antenna violation, no negative setup or hold slack at WC or BC, equivalent | 19 of 19 pass. The whole design at the small build's size gives +453.4 ps setup at WC and +9.9 ps hold at BC (363,427 cells), and `qz_subch` at two ranks +240.6 ps and +15.5 ps (451,675 cells). Of the 17 units alone, `qz_wq` has the least setup margin, +321.3 ps at WC (table in `syn/README.rst`) | | `make pnr` (2,237 s) |
| Gate-level runs of the small build's netlist | pass | | `perf_seq_read` and `random_mix` pass, every control output known after reset from X | `make pnr` (`make gate-test`, `make gate-reset`) |
| Protocol models (not RTL) | all pass | 11 passed, 0 failed | | `make model` |

The performance tests use the reference timing set (the reset values of the
timing registers, JEDEC DDR5 16 Gb x8 values at 1280 MHz) with same-bank
refresh enabled, and print their figures beside the targets. The ADR drain
bound comes from the reference model, which derives it from the programmed
timings, and `adr_full_queue` prints it with its terms. The neighbor-refresh
cost run covers 0.24% of one `RH_WINDOW`, so it shows that random traffic does
not trigger, not the cost over a whole window. `rh_table_overflow_long`, run
once on the small build outside CI, measured a whole bank sweep at 1.21
million cycles.

## Known issues

| Item | Reason |
|---|---|
| Neighbor-refresh cost of the large build over two windows | `make perf-rh` on the large build runs at about 2,850 cycles per second and takes about two hours for its two windows. On the release RTL it was stopped after 10,250,000 cycles, one whole window, with no mitigation pair. Both windows of the large build ran on the RTL of commit fc314a8, before the row issue register, with no mitigation pair (0.000%, data bus 77.2% busy). The small build ran both windows on the release RTL. |
| ADR drain with every sweep pending | The specification lets a drain finish every running or pending overflow sweep. At the reference timing set the reference model's worst-case drain bound is 54,502 cycles with no sweep pending and 95,928,218 cycles (about 300 ms at 320 MHz) with every sweep pending on the large build (44,296 and 42,928,414 cycles on the small build), which can outlast a platform's hold-up time. `make adr-during-sweep`, with one sweep running and one waiting, measured 2,401,503 cycles against its bound of 3,011,953 on the large build. The drain is not shortened. |
| Data corruption: a pattern left by a reset, then a mark | A reset during step 3 of an isolation leaves pattern A in the line, whose data is then lost and which the specification calls undefined. The pattern reads as uncorrectable under normal decoding, but once a device of the rank is marked, by a later isolation or by saved marks written back after the reset, erasure decoding returns it as data with OKAY (W2, X5). Not mended. |
| Data corruption: a second fault in a degraded rank | A degraded rank has no detection left for a second fault, as the specification states. A cell found stuck by an earlier isolation, or a transient flip, in a rank whose other device is marked later is moved into the marked device and returned wrong with OKAY (W3). Two stuck cells of one device in one line mark that device, after which every later single-bit error of the rank is handled this way (W10). In an unmarked rank, a stuck cell that differs from its data and an error of another device in the same beat whose syndrome equals the stuck bit's column cancel, so the beat reads clean (X2, an error of weight 4 or more, beyond the code). Not mended. |
| Lines with stuck cells cost an isolation on every corrected read | No table of known hard faults releases a correction, so every corrected read of a line whose stuck cell differs from its data waits for an isolation (five DRAM reads). Reads of a few such lines can keep three of the four isolation entries full. A refused corrected read is read again at every isolation end and has no bound on its refusals (W5). The last entry is kept for lines read uncorrectable twice, so the line of a dead device gets in, but it competes there on equal terms with other uncorrectable lines, such as lines with stuck cells in two devices, whose isolations store poison and which still read uncorrectable (X3). After a device is marked, the isolations still queued for lines of its rank run and end as skipped (X8). |
| Drain bound without re-reads | The reference model's drain bound counts one read per RMW read. The verified read after an isolation, the second read of an uncorrectable pair, the reads of a refused request, the up to two further isolations and reads of an RMW read whose verified correction is not released, and the `T_XS` of a request that returns before the ranks are awake are not counted (W6). No test has exceeded the bound. |
| Refresh between SRX and SRE | A rank that leaves self-refresh in an ADR gap and is drained again gets SRE with no refresh after its SRX. Earlier DDR generations ask for one refresh there. The rule was not checked against the DDR5 standard, and the device model does not check it (W8). |
| Refused reads in a burst of corrections | A corrected read whose isolation request finds three of the four isolation entries used (the last is kept for lines read uncorrectable twice) is read again at every isolation end of its subchannel, as the specification says. A burst of more corrected lines than the queue holds therefore still costs about one re-read per refused read and isolation. `iso_queue_full` checks that such reads end with their data, not their count. |
| Progress bound in formal | The proof tasks `progress` and `progress_wq` cover the bound for one watched request with none served ahead of it, at a small timing set (48 counted cycles, depth 56). The specification's bound at full queue depths is at least about 2,000 counted cycles at any timing set, beyond a bounded proof, so it is checked in simulation only (`a_bank_progress`), and an inductive proof was not tried. |
| Reviews after the RTL | The per-rank PHY idle of power-down and the pull-in rule that waits for the rank's own queued requests were reviewed after their RTL (rows P1 to P3), not before it. |
| Scheduler testbench and per-rank PHY idle | The scheduler testbench models the PHY as one quiet flag per subchannel and drives it to every rank, so the per-rank PHY idle is tested at the top level only (`power_down_per_rank`). |
| Repeated logic | The checker of the front-end FIFO keeps a plain queue whose pointer steps repeat those of the FIFO's storage, so that it stays independent of what it checks. The duplicates tool, run over `rtl/` after the shared modules went in, still pairs the handshake assertions of the read and write queues (each unit checks its own ports, so its unit testbench stands alone), the candidate fills of the read queue and the write-queue picks (the column and row candidate types differ), the port lists that `qz_dmc` repeats from the front end, and the address queues of the two AXI channels. |
| CI time | A clean run of `.ci/run` (all six steps, in two lanes) on commit cd06f88 took 30.0 minutes of wall time on an 8-core machine. Counted from the start of its lane, the checks lane ended `make lint` at 36 s, `make elab` at 39 s, `make formal` at 205 s and `make mutants` at 1,151 s, and the test lane ended `make cover-units` at 349 s, `make test` at 1,791 s and `make coverage` at 1,797 s. An earlier run of the same tests on a busier machine took 47.8 minutes. This is at the half hour that CI aims at, and a 2-core machine would take well over an hour. The run needs about 3 GB of disk. |
| Netlists after layout not simulated | The equivalence checker proved the routed netlist of every layout equal to its RTL (RAM macros at their pins, and in 8 of the 19 layouts with the x of the RTL free), and the gate-level runs passed on the small build's synthesized netlist (`make pnr`). The large build's netlist and the netlists after layout were not simulated, and no DRC or LVS beyond the router's own checks was run. |
| Layout of the large build as one block | The sign-off paragraph of the Quezon-DMC requirements allows a block past 40,000 cells to be laid out at reduced sizes or unit by unit. `make pnr` lays out the whole design at the small build's size, `qz_subch` at the large build's two ranks and every unit alone at full size, `qz_rob` at its default 8-bit `META_W` (at the front end's 22 bits it is laid out inside `qz_fe` and `qz_dmc_small`). The large build (706,511 cells in synthesis) was not laid out as one block, so the paths between its two subchannels, and between the front end and the subchannels at 512 bits, are timed only by `make synth-large` with ideal clocks. The equivalence proofs of the two largest layouts (363,427 and 451,675 cells) took about 12 GB each, so a proof of the large build in one piece was not tried on the 24 GB machine. A unit laid out alone sees a port budget of 625 ps on every port, so its own sign-off does not cover the wires between units. |
| RAM assertions from an unknown start | The assertions of the RAM wrappers and models have no reset condition, so in a four-state run from X they fire in the first reset cycle. `make gate-reset` turns the design's assertions off until reset ends. |
