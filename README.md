# Quezon-DMC

Quezon-DMC is a DDR5 memory controller for x8 registered DIMMs, written in
SystemVerilog. It takes AXI4 requests and APB register accesses on the host
side and drives one DFI-style command-level PHY interface per 40-bit
subchannel. Each beat is protected by a (40,32) Hsiao SECDED code whose
device blocks are invertible, so a marked device can be corrected as an
erasure.

```
            AXI4 (512 or 256 bits)          APB            i_adr_req
                  |                          |                  |
        +---------v----------+         +-----v-----+       +----v-----+
        | front end          |<-config-| registers |       | sync     |
        | address map, B     |         | error log |       +----------+
        | order, reorder buf |         +-----------+
        +----+----------^----+
   line req  |          | line data
        +----v----------+----+     one per subchannel
        | read queue         |
        | write queue + RAM  |
        +---------+----------+
                  | candidates
        +---------v----------+
        | scheduler, bank    |
        | timing, refresh    |
        +---------+----------+
                  | row and column commands
        +---------v----------+
        | PHY interface      |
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

## Features that work now

| Feature | Shown by (all run by `make test`) |
|---|---|
| AXI4 writes of every burst type and size, strobes, line merging, B in AW order, DECERR at or above capacity, exclusive accesses answered OKAY | `bursts_all`, `strobes`, `fixed_write_combine`, `decerr`, `exclusive` |
| Fences and the persistent window with its counter | `fences` |
| Reads split per line, per-ID order, reorder buffer with chains across subchannels, one line per cycle for a single ID | `perf_seq_read`, `random_mix`, `backpressure` |
| Address map with bank-group hashing | `map_hash` |
| Write queue: byte merge, one read-merge-write pipeline with bypass, RMW reads, forwarding, pending-forward counts, slot reuse | write-queue testbench, `same_line_spacing`, `r5_forward_reuse`, `order_*` |
| FR-FCFS scheduler with look-ahead picks, auto-precharge, watermarks, write-age and starvation caps, RMW reads in both directions | scheduler testbench, `r2_partial_under_reads`, `r2_partial_only_queue`, performance tests |
| Every DRAM timing as a register, checked in DRAM clocks by the device model | every top-level test |
| All-bank and same-bank refresh with postponement, pull-in and forced refresh that reserves its banks | scheduler testbench, `r3_refresh_samebank`, `r3_refresh_allbank` |
| SECDED encode and two-stage decode, retry of uncorrectable reads, poison on RRESP and RUSER, stored poison as a signature codeword, erasure decoding under a register-set device mark | ECC testbench, parity-check matrix proof, `ecc_*` |
| Registers, error log, counters and interrupt | `registers`, `ecc_single_bit`, `idle_status` |
| Reset in mid-traffic with stray read data dropped, initialize start mode | `reset_mid_traffic`, `start_first_cycle` |
| Resume start mode (SRX and tXS before running) | scheduler testbench only |

## Running the tests

```
make lint elab test mutants
```

This is the command that CI runs. `make lint` runs Verilator and slang on both
builds, `make elab` runs the synthesis tool's elaboration check on both builds
(no latch, loop, undriven or multiply driven net), `make test` runs the
parity-check matrix proof, the unit testbenches of the write queue, the
scheduler, the ECC decoder and the PHY interface, the harness self-test and
the top-level tests with the harness built by the simulator and by Verilator,
and ends with an `N passed, N failed` line. `make mutants` runs the mutant rows
of every unit whose tests pass. `make model` runs the two Murphi models (outside
CI, it needs the Debian package `rumur`). `make synth` and `make pnr` run
synthesis and layout (outside CI). The tools behind each step, and their
versions, are listed in `tools/README.rst`. The Python package `galois` is
installed by `make test` into a virtual environment in `build/`.

## Measured results

| Figure | Target | Large build | Small build | Make target |
|---|---|---|---|---|
| Sequential 64-byte reads, data-bus efficiency | 90% | 100.0% | 97.6% | `make test` (`perf_seq_read`) |
| Random reads across all banks, data-bus efficiency | 60% | 94.9% | 95.2% | `make test` (`perf_rand_read`) |
| Top-level tests | all pass | 75 passed, 0 failed (both builds together) | | `make test` (`test-top`) |
| Synthesis at the ASAP7 slow corner, 3.125 ns, worst setup slack with ideal clocks | 0 ps or more | -12.4 ps, 538,357 cells | see `syn/README.rst` | `make synth-large` |
| Same run, synthesis estimate with layout effects | 0 ps or more | +24 ps | | `make synth-large` |
| Write queue laid out to routing, setup and hold slack | 0 ps or more | +291.9 ps and +18.3 ps | | `make pnr PNR_UNIT=qz_wq` |
| Protocol models | all pass | 7 passed, 0 failed | | `make model` |

The performance tests use the reference timing set (the reset values of the
timing registers, JEDEC DDR5 16 Gb x8 values at 1280 MHz) with same-bank
refresh enabled, and print their figures beside the targets. The ADR drain
bound and the neighbor-refresh cost are not measured, because the ADR drain
and the row-hammer tracker are not built.

## Known issues

| Item | Reason |
|---|---|
| ECC recovery engine not built | Corrected lines are released at once, without the provisional isolation test, and no device is marked by hardware (only through `DEV_MARK`). Review findings R7, R8 (isolation part), D1 and D2 (isolation part) wait for it. |
| ADR drain not built | `i_adr_req` only stops the acceptance of new requests, and `o_adr_done` never rises. Review findings R6 and D4 wait for it. |
| Row-hammer tracker not built | No neighbor refresh is issued and the tracker registers have no effect. Review findings R4, R9 and D5 wait for it. |
| Patrol scrub and power-down not built | `SCRUB_INTERVAL` and `PD_IDLE` have no effect. SRE, PDE and PDX are never issued, so mutant M12 is waived. |
| Timing at 320 MHz | After two rounds of fixes the whole large build misses 3.125 ns by 12.4 ps in synthesis with ideal clocks (`make synth-large`), on one path of the reorder buffer (output FIFO read pointer to the pick candidate, 50 cells deep). The synthesis estimate with layout effects meets the clock with 24 ps to spare. |
| Resume start mode at the top level | Covered by the scheduler testbench only. A top-level test needs the ADR drain. |
| Refresh pull-in | Right after enable the controller pulls in refreshes while writes are already queued, which costs bandwidth at start-up. |
| Coverage, formal proofs, equivalence of netlists, gate-level test | Not run yet. The harness builds with Verilator for line and branch coverage, but no coverage target or threshold exists. |
| Layout | Only the write queue was laid out. The whole design (over 40,000 cells) has not been laid out at reduced size or unit by unit. |
