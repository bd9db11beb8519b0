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
| Every DRAM timing as a register, checked in DRAM clocks by the device model | every top-level test |
| All-bank and same-bank refresh with postponement, forced refresh that reserves its banks, and pull-in only on a truly idle rank | scheduler testbench, `r3_refresh_samebank`, `r3_refresh_allbank`, `startup_refresh` |
| SECDED encode and two-stage decode, retry of uncorrectable reads, poison on RRESP and RUSER, stored poison as a signature codeword | ECC testbench, parity-check matrix proof, `ecc_*` |
| Recovery engine: provisional corrections held until their line is verified, isolation with line block, wait for issued writes, pattern test, device marking by hardware, hard single-bit faults logged and remembered, reads that wait for an isolation and read again | recovery testbench, `r7_alias_stuck_device`, `iso_write_race`, `ecc_case_a`, `dead_device_random`, `two_failing_lines`, host ordering model |
| Erasure decoding of a marked rank, marks by software or hardware taking effect for reads in flight, partial writes merged over erasure-corrected bytes | `mark_in_flight`, `partial_write_marked_rank`, `ecc_stuck_lane_mark` |
| Patrol scrub over the whole capacity, with corrections and poison written by isolations only | scrub testbench, `scrub_corrects`, `scrub_host_race`, `scrub_finds_dead_device` |
| Row-hammer tracker: count-min table in single-port RAMs, recent-aggressor table, neighbor refresh through the remap table, overflow sweep | tracker testbench, `rh_*` tests, checked by the device model's victim counts |
| ADR drain: acceptance stops, every accepted write drains with its RMW read, isolations and neighbor refreshes finish, PREab and SRE, done; resume after power loss | `adr_*` tests, host ordering model |
| Idle power-down with PDE and PDX | scheduler testbench, `power_down` |
| Registers, error log with 12 record types, event counters and interrupts, all reached through the C header | `registers`, `registers_fields`, `idle_status`, the ECC and recovery tests |
| Reset in mid-traffic, in each controller state, and an access in the first cycle after it | `reset_mid_traffic`, `reset_states`, `start_first_cycle` |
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
patterns), the unit testbenches of the ECC decoder, the PHY interface, the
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
CI, it needs the Debian package `rumur`). The long test variants
(`random_all_long`, `rh_table_overflow_long`, `perf_rh_cost_long`) run outside
CI, as the test plan says. `make synth` and `make pnr` run synthesis and
layout (outside CI). The tools behind each step, and their versions, are
listed in `tools/README.rst`. The Python package `galois` is installed by
`make test` into a virtual environment in `build/`.

In CI, one lane runs `make cover-units`, `make test` and then `make
coverage`, and the other runs `make lint`, `make elab`, `make formal` and
`make mutants`. Each lane gets half of the cores that `nproc` reports. The log
of each step is kept in `build/ci`.

## Measured results

| Figure | Target | Large build | Small build | Make target |
|---|---|---|---|---|
| Sequential 64-byte reads, data-bus efficiency | 90% | 100.0% | 97.6% | `make test` (`perf_seq_read`) |
| Random reads across all banks, data-bus efficiency | 60% | 95.3% | 95.3% | `make test` (`perf_rand_read`) |
| ADR drain of full write queues, random banks: measured against the bound | within the bound | 1,109 of 24,663 cycles | 1,014 of 17,671 cycles | `make test` (`adr_full_queue`) |
| ADR drain of full write queues, one bank per subchannel | within the bound | 2,595 of 24,663 cycles | 2,656 of 17,671 cycles | `make test` (`adr_full_queue`) |
| Neighbor-refresh cost, random traffic at the default threshold | 3% at most | 0.000% (0 refreshes in 25,000 cycles) | 0.000% | `make test` (`perf_rh_cost`) |
| First 5,000 cycles after enable with writes queued, data-bus efficiency from running | no pull-in while work waits | 67.7%, no pull-in | 80.5%, no pull-in | `make test` (`startup_refresh`) |
| Top-level test runs | all pass | 280 passed, 0 failed (both builds, both harness builds) | | `make test` (`test-top`, `test-top-verilator`) |
| Synthesis at the ASAP7 slow corner, 3.125 ns, worst setup slack with ideal clocks | 0 ps or more | -333.6 ps, 654,873 cells | -291.3 ps, 280,667 cells | `make synth-large`, `make synth-small` |
| Same runs, synthesis estimate with layout effects | 0 ps or more | +74 ps | +16 ps | `make synth-large`, `make synth-small` |
| Write queue laid out to routing, setup and hold slack (before the latest write-queue changes) | 0 ps or more | +291.9 ps and +18.3 ps | | `make pnr PNR_UNIT=qz_wq` |
| Protocol models | all pass | 8 passed, 0 failed | | `make model` |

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
| Timing at 320 MHz | After two rounds of fixes neither build meets 3.125 ns with ideal clocks. The large build misses by 333.6 ps (best figure 99.0 ps, on an earlier state of the write-queue fixes) on the path from the write queue's row candidate through the scheduler's row slot and the row broadcast to the row-hit bits of both queues, 51 cells deep. The small build misses by 291.3 ps from the timing registers to the scheduler's quiet limit. The synthesis estimate with layout effects meets the clock on both builds. `syn/README.rst` lists every failing path. |
| Neighbor-refresh cost over a whole window | Not measured. The CI run covers 0.24% of a window, and `perf_rh_cost_long` (21 million cycles) was not run. |
| Scheduler livelock under unusual timings | With `T_RCD` longer than `T_RAS`, an urgent read's ACT and an urgent RMW read's PRE can close each other's row forever. No JEDEC timing set does this, and the scheduler testbench keeps clear of it. Not fixed. |
| Re-reads at every isolation end | Every waiting read of a subchannel is read again when any isolation ends, and each re-read is logged. Forty flipped lines gave a `CE_COUNT` of 422. This follows the specification, but a burst of errors costs bandwidth and inflates the counters. |
| Power-down per subchannel | The queues do not report per rank, so a rank enters power-down only when both queues of its subchannel are empty, and any request wakes every rank of the subchannel. |
| Reference model after an isolation | The reference model keeps a line's injected flips after an isolation has rewritten the line, so a test must not flip a repaired line again. No test does. |
| Light isolation load in `random_all` | The full-feature random test sees one to three isolations per subchannel, and its scrub walk never reaches the rows that carry its traffic. |
| Repeated logic | The candidate checks of the read queue and of the write-queue picks, the isolation request registers of both queues and the scrubber, and the record buffers of the log merge and the error log repeat each other's code. They are candidates for shared modules. |
| CI time | A clean run of `make lint elab test mutants` took 38.5 minutes of wall time on an 8-core machine, above the half hour that CI aims at. Most of it is the two harness builds and the mutant rows with top-level tests. |
| Coverage, formal proofs, equivalence of netlists, gate-level test | Not run. The harness builds with Verilator for line and branch coverage, but no coverage target or threshold exists. |
| Layout | Only the write queue was laid out, before the latest write-queue changes. The whole design (over 40,000 cells) has not been laid out at reduced size or unit by unit. |
