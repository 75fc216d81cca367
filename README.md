# Duncannon-HN

Duncannon-HN is a directory home-node slice for a 64-core server processor. It orders every coherent request for its eighth of the address space, looks the line up in an inclusive 65,536-entry, 16-way snoop filter with SECDED, and answers from memory, from the owning agent or from its own data buffer. A bank of 64 counting region registers in front of the filter lets requests to lines that no agent holds skip the filter read. The slice comes in two builds of the same RTL: Full-map (16 agents, presence vector) and Pointer (64 agents, four sharer pointers with a coarse overflow vector).

## Block diagram

```
 REQ in ──► ingress ──► POC (64, CAM, sleep chains) ◄── io_port x2 ◄── AXI4 slaves
              │            │   ▲        │        │
        RetryAck/grant     ▼   │        ▼        ▼
              │      region filter   snoop ──► SNP out
              │      + sf_pipe ──► victim_bi      ▲ RSP in
              ▼            │                      │
           RSP out ◄── egress ◄── data buffer ◄── DAT in, memory R
                           DAT out ◄──┘   └──► mem_master ──► AXI4 master
            dhn_pm (APB) ── walks into sf_pipe, counters from every unit
```

## Features

Everything below is in both builds and is exercised by `make test`, except where Known issues says otherwise.

- The coherent main path end to end: ReadShared, ReadUnique, CleanUnique, MakeUnique, WriteBackFull and Evict in every directory state, with direct forwarding from a lone owner, snoop multicast and response collection, and dirty writeback.
- Far atomics (AtomicAdd, Swap, CompareSwap, signed and unsigned Min and Max, on 32 and 64 bits), run at home in the request's own POC entry after every holder is invalidated, in a four-stage ALU that takes one job a cycle behind its own clock gate. The old value returns in one AtomicData flit and the whole line is written back. A failed memory read returns the value read with its error and writes nothing.
- Two I/O-coherent AXI4 slave ports with INCR and WRAP bursts within a line at every size, unaligned starts and byte strobes, SLVERR and DECERR refusals with no access, exclusive accesses answered OKAY, R in AR order and B in AW order with writes visible in AW order, partial writes merged over the owner's dirty data in the buffer, up to eight bursts in flight per port, one reserved POC entry and one kept buffer line per port, and a clock gate per port.
- Request ingress with a 128-slot request queue ahead of the POC, bypassed when empty, RetryAck only when the queue is full, a RetryAck queue apart from the REQ head, and round-robin credit grants that each reserve a queue slot.
- 64 counting region registers in front of the filter, with the covering, free and widening choice, one increment and two decrements a cycle, and region-miss reads that go to memory from the cycle after allocation (the region result is registered).
- The F0 to F6 snoop-filter pipeline over four banks (`dhn_sf_pipe`, `dhn_sf_lookup`, `dhn_sf_resolve`), with a set index hashed from the tag once at POC allocation and carried with the operation, the narrow way-valid array and its 6-bit partial tag folded from all 27 tag bits, reads of only the partially matching wide ways, per-way copies of the write data, the set interlock, per-bank write queues, SECDED on both arrays with write-back of corrected words, the narrow rebuild after an uncorrectable error, and the all-present broadcast with an exact rewrite after a wide uncorrectable error.
- Victim choice by fewest sharers and the 8-entry back-invalidation tracker on its own gated clock, with BI entries at the head of their line's chain and the BI line compare in F4.
- The 64-entry POC with the hazard CAM, per-line sleep chains, buffer reservation by awake entries only, and completion on the memory B response. A 64-slot CompAck table keeps a line's hazard after its entry is freed, so an entry waits for its CompAck only when the table is full or the owner forwarded the data. A read served from memory hands its line to the table as soon as its memory read has issued, and the memory master sends its CompData from the data buffer.
- The 64-line data buffer, the DAT egress, the DAT-in router and the 256-bit AXI4 memory master with 48 reads and 16 writes outstanding.
- Power and maintenance over APB: the whole register map, the init, flush, drain and way-init walks run one at a time in the order asked for, with entries of active requests revisited every REVISIT_WAIT cycles, a drained way powered off only once empty, way re-enable after power-good, automatic way shutdown between LOW_WM and HIGH_WM with hysteresis, held off while allocations take victims, clock gates of the ALU, the I/O ports, the walk engine and the BI tracker with gated-cycle counters, the ECC error log with interrupt, error injection, and 45 event counters. `sw/dhn_regs.h` is the register header.

## Measured results

| Target | Requirement | Measured | How |
|---|---|---|---|
| Accept to ARVALID, region miss | at most 6 cycles | 5 cycles (ReadShared, ReadUnique) at the shipped sizes of both builds with the request queue bypassed, and 5 in the small Full-map and Pointer builds of `make test`. Every atomic took 5 cycles in `make test` | `make measure`, tests `measure_latency_full`, `measure_latency_ptr`; `make test`, tests `top_full_latency`, `top_ptr_latency`, `top_full_latency_atomic` |
| Accept to ARVALID, lookup with no snoop | at most 9 cycles | 9 cycles (ReadShared on S and on I, ReadUnique on I) at the shipped sizes of both builds, and 9 in the small Full-map and Pointer builds of `make test`. Every atomic on I took 9 cycles in `make test` | `make measure`, tests `measure_latency_full`, `measure_latency_ptr`; `make test`, tests `top_full_latency`, `top_ptr_latency`, `top_full_latency_atomic` |
| Read bandwidth in steady streaming, 100-cycle memory, 10% backpressure | at least 0.45 lines a cycle at 4 and 8 requests per agent | Missed. 0.444 lines a cycle at 8 per agent with aligned buffers and 0.443 staggered, 0.394 at 4 per agent with either. Reported beside them: 0.441 at 16 per agent, 0.451 in the fill phase without Evicts, and 0.442 with the slice's own credit returns withheld on 10% of cycles (98.1% of that variant's 0.45 ceiling). The short form gave 0.442. These runs predate the reference model's knowledge of the CompAck table and also reported its errors on `home_txn` (see `doc/microarchitecture.rst`, Read bandwidth as measured). Pointer was not run | `make measure`, tests `measure_bandwidth_aligned_8`, `_staggered_8`, `_aligned_4`, `_staggered_4`, `_aligned_16`, `_fill`, `_credit_stall`; `make test`, test `top_full_bandwidth_short` (a listed known issue) |
| Most filter ways used in any set, aligned streaming | reported | 9 of 16 (mean 7.98), 10 with staggered buffers, by the specification's set hash over the lines the agents hold | `make measure`, tests `measure_bandwidth_aligned_8`, `_staggered_8` |
| Tag-array bits avoided, private streaming, 64 registers | at least 70% | 85.2% with each agent's whole 4 MiB buffer after the previous one, 85.2% with the buffers 512 MiB apart, 84.3% as 4 KiB pages scattered at random, with the set hash. The short forms (3,072 lines per agent) gave 86.3%, 86.3% and 85.6% | `make measure`, test `measure_filter_r64`; `make test`, tests `top_full_tags_contiguous`, `_apart`, `_pages` |
| Tag-array bits avoided, all three workloads at 16, 32 and 64 registers | reported | Before the set hash, at 64, 32 and 16 registers alike, 85.2% on private streaming contiguous and 512 MiB apart, 84.3% to 84.4% as pages, and 82.0% on producer-consumer and the read-mostly table. The region lookup missed for at most 0.14% of private-streaming requests, 3.4% to 5.4% of producer-consumer requests and 0.4% to 1.1% of table requests (table in `doc/microarchitecture.rst`, Region filter). With the set hash, the 64-register run gave 82.0% on both of the other workloads, with region misses of 0.1% on private streaming, 5.3% on producer-consumer and 0.9% on the table, and passes. With the set hash and the request queue, the 32-register run passed with 85.2% on private streaming contiguous and apart and 84.2% as pages, 82.0% on producer-consumer and the table, and region misses of 0.06%, 0.06%, 0.04%, 4.0% and 0.62%. The 16-register run passed before the set hash and has not been rerun since | `make measure`, tests `measure_filter_r16`, `_r32`, `_r64` |
| Snoops to non-holders, Full-map | zero outside error broadcasts | 0 of 19,067 snoops with the set hash, the queue and the table in. The short form and every passing Full-map top-level test check the same | `make measure`, test `measure_accuracy_full`; `make test`, test `top_full_accuracy` |
| Snoops to non-holders, Pointer | reported | 19,995 of 140,288 snoops (14.3%) with the set hash and the request queue. Under `make measure` the run reached the 600 s limit and failed (Known issues), so the figure comes from its binary and arguments run again with a longer limit, where it passed | `make measure`, test `measure_accuracy_ptr` |
| Line rate of one I/O port, back-to-back full lines, 100-cycle memory | reported | 0.068 lines a cycle for reads and 0.063 for writes (400 lines each), bounded by the eight bursts a port may hold, each held about 118 cycles for a read and 127 for a write | `make measure`, test `measure_io_rate` |
| Line and branch coverage of the RTL, test-plan cover points and covergroup bins | at least 90% each, every cover point and bin | 96.5% of line points and 99.0% of branch points (Verilator's points, 18 and 4 excluded with reasons in `dv/coverage/exclusions.tsv`), all five cover points, and 532 of 550 covergroup bins (27 more are unreachable, each with its reason in the same file). The 18 bins missed are listed known issues | `make coverage` in the last `.ci/run` (the passing top-level tests of both small builds and six unit tests, from its test step) |

`measure_latency_ptr` and `measure_accuracy_ptr` were rerun at the shipped Pointer size, and `measure_filter_r32` at the shipped Full-map size, on the design with the request queue, the set hash and the drain test's flush, before the drain rule for damaged wide entries changed the power and maintenance unit and before the hand-off of reads served from memory. They have not been repeated on the present tree.

The protocol models (`make model`) pass twelve runs of the message and pipeline models, with the request queue and the CompAck table in both, and `make -C model counterexamples` reproduces each of the eleven faults they have found when its fix is removed. Every run passed on this tree. Three of the older counterexample cases (`case_coarse`, `case_ecc_grant`, `case_rebuild`) were not repeated after a late change to three cover conditions, which does not change any run's result. `doc/protocol_models.rst` gives the state counts and times and says what each model leaves out.

Synthesis of each unit at full size with the stock flow and the slow ASAP7 corner (`make synth`) is described with its figures in `doc/implementation.rst`, for both builds where it says so. `make synth` now also synthesizes and times the whole slice, which has not finished a run yet. Layout (`make pnr`) has been completed for `dhn_mem_master` with the present RTL and SDC (19,816 cells, every net routed, no DRC violation, setup +411 ps and hold +37 ps at the slow corner, +859 ps and +38 ps at the fast one), and for `dhn_victim_bi` before the set hash and the present SDC. The other units have not been laid out. `make gate` runs two top-level tests on a generic gate-level netlist of the small Full-map build, and both are listed under Known issues until they pass with the level reset.

## Known issues

Tests named here are in `dv/known_issues.txt`. They run in `make test` and are reported, but do not fail it.

| Issue | Failing tests | Reason |
|---|---|---|
| Read bandwidth is missed | `top_full_bandwidth_short` | 0.444 lines a cycle at 8 requests per agent with aligned buffers, 0.443 staggered and 0.394 at 4 per agent, against 0.45 (`make measure`). At 8 the POC's 62 agent entries (61.1 in use) and the 54 agent buffer lines (53.6) are full together, each held about 138 and 121 cycles a line, about 21 of them before the directory pass ends. Reserving a lookup-path read's line after its pass, and about five more agent entries or 10 cycles less per entry, would give margin. At 4 the agents' own places are the limit. This is the third attempt: the RetryAck queue and the early hand-back took 0.333 to 0.359 under the old measurement, and the request queue, the CompAck table and the set hash reach 0.444 under the steady-streaming measurement. The full runs were made before the reference model knew the CompAck slots and reported its false `home_txn` errors beside the figures, and Pointer was not run. `doc/microarchitecture.rst`, Read bandwidth as measured, has the occupancy table. |
| The seed sweep finds failing seeds | none | `make regress` ran 19 random top-level tests on 20 seeds each (380 runs), and 221 passed. Most failures (all 40 of Pointer and 103 of Full-map) were the check of outputs under reset, which started one edge too early for flops behind a clock gate from random initial state. That check now starts at the third edge of a reset, and the 119 failing Full-map runs were rerun with it: 103 pass. Of the 16 that still failed, seed 1 of `mix` and seed 17 of `reset_traffic` and of `io_order` were faults of the reference model and now pass as `top_full_mix_seed1`, `top_full_reset_traffic_seed17` and `top_full_io_order_seed17`. In the first two an I/O partial write was merged over dirty owner data that already held the written byte, so the memory write carried the line's latest value and the model did not count it as the I/O write. In the third the model gave the next request's snoops to an I/O read that had completed but not yet sent its R beats. The other 13 were seeds of `drain`, whose last step loaded its lines into a set that earlier traffic had left partly full, so the loads could take the test's own lines as victims. That was a fault of the test, which now flushes first. The other random tests of the sweep, in both small builds and the 64-agent Pointer build, were then run on seeds 1 to 20 with the corrected check (220 runs), and all passed (`doc/verification.rst`, Seed sweep). Its eight I/O tests (seven in Full-map and the Pointer `mix`) were not part of that run. |
| Covergroup bins not reached | none | In the last `.ci/run`, 18 of 550 reachable bins were not hit. Since then `top_ptr_coarse_ops`, `region_freed` and `snoop_crossing` have reached 12 of them on both small builds, as each test's own coverage data shows, but `make coverage` has not been rerun. The five `cg_ecc` walk bins are hit by `top_full_ecc_walks`, which now passes (a coverage build of that test alone). The two still missed are listed by name in `dv/known_issues.txt`. A WriteBackFull meeting an S entry (`write_back_x_shared_one`, `_many`) is not reached, and we believe no flow can reach it, which a review should confirm. The four bins that were lost with the set hash and the request queue (CompareSwap and Max on a coarse entry, a full-line I/O write on S with one sharer, a partial I/O write on a coarse entry) were never built by a directed test. The mixes reached them by chance (the Pointer mix now meets each atomic on a coarse entry zero to two times), and `top_ptr_coarse_ops` now builds each of them. |
| `measure_auto_ways_streaming` has not been run since its last change | none | It measures automatic way control under aligned streaming at the shipped size. At the top level of the small builds, `auto_victims` keeps victims coming over three windows with occupancy below the low watermark and checks that no way drains until the window has passed after the last one. |
| A drain over a damaged wide entry does not end as specified | `top_full_dr21_drain_damaged`, `top_ptr_dr21_drain_damaged` | The specification (Way power) now asks that a drain that cannot empty a way because of a damaged wide entry set the way's WAY_ENABLE bit again, record the way in WAY_DAMAGED and end with STATUS.WALK_DAMAGED set, and that automatic mode never choose that way again until a reset (design review DR-21). The RTL on main predates this. After a software drain of the damaged way, WAY_ENABLE keeps the bit clear and WAY_STATUS shows the way draining while STATUS.DRAIN_BUSY reads 0, and WAY_DAMAGED answers PSLVERR. In automatic mode with MIN_WAYS = 1 the controller passes over the damaged way and drains all the others (WAY_ENABLE 0x1 where 0x8 is expected). The line's data and the invariants were right in both phases, because the damaged way was never powered off. Both tests pass (417 and 429 checks) on the RTL change that implements the rule, which has not reached main yet. |
| Gate-level runs have no result with a level reset | `gate_full_flows_read`, `gate_full_mix` (`make gate`) | Seeds 1 and 2 of both runs failed the reset-value check. From random initial state the synchronized reset can start low, so a zero-delay flop resets only at a clock edge, and the I/O ports' flops behind their clock gates reset one edge after the check began. Real flops reset on the level. The gate build now takes Verilator's `--x-initial-edge`, which resets every such flop at time zero, and checks from the first edge of a reset. With it, seeds 1 to 4 of both runs fail only on errors printed at time zero (9 to 28 each), because the option also fires the testbench's clocked monitors once then, before the first reset, and they see the netlist's random outputs. No reset-value failure was printed after time zero. The Icarus run from X (`gate-reset`) has no result, because Icarus has not finished compiling the netlist. |
| The Pointer accuracy measurement outruns its time limit | `measure_accuracy_ptr` (`make measure`) | The run needs 667 s of CPU time (250,053 cycles at the shipped Pointer size), and the test has no time limit of its own, so the default of 600 s of wall time stops it before it prints. On a shared machine it took 1,547 s. Its binary and arguments run alone with a 3,000 s limit passed every check (1,250,133). A limit of its own in `dv/tests/Makefile.inc`, as the tag-read runs have, would settle it. |
| Lint, test and elab may take over ten minutes | none | The last measured run took 1,221 s for the three steps on an idle 8-core machine, before the build changes. We estimate 8 to 10 minutes now, which has not been measured (Building and testing). The estimate assumes that the shipped-size runs (`top_full_tags_*`, `top_full_bandwidth_short`) are no longer than `top_full_io_write_bi`, which we did not time. Most of the test step is the compile of the four top-level builds, and the two `io_write_bi` runs of up to 4 million cycles follow the compile of their builds. |
| The model's completion bound leaves out overtaking I/O bursts | none | The specification's bound for an agent request counts the I/O bursts of its line that are served before it although they were accepted after it. The reference model's watchdog counts only what was ahead at acceptance, so it is stricter than the specification and could report a correct but slow request. It has not done so in any run. |
| The pipeline and POC unit testbenches share authors with their RTL | none | Their reference models were written by the unit designers, so they are not independent checks. The top-level reference model checks both units independently. The ALU has a second unit test, `atomic_spec`, written from the interface specification without reading the ALU's RTL. |

## Repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog RTL, one module per file, with the file lists `dhn_full.f`, `dhn_ptr.f`, `common.f` and `asap7.f` |
| rtl/common/ | Shared library: SECDED, FIFO, round-robin arbiter, link credit endpoints, RAM, clock-gate and reset wrappers |
| rtl/asap7/ | ASAP7 versions of the RAM and clock-gate wrappers, which map large arrays onto the platform's fakeram and fakeregfile macros |
| dv/ | Unit testbenches (dv/unit), top-level tests (dv/tests), testbench components and our models of the ASAP7 macros |
| doc/ | Specification in reStructuredText |
| model/ | Protocol models for rumur |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, GNU make, Python 3, a C++ compiler and ccache, and for `make model` the Debian package rumur. The ASAP7 checks read the platform's Liberty files from the OpenROAD flow in `$FLOW_HOME`.

```
make -j8 lint
make -j8 test COVERAGE=1
make -j8 elab
make mutants COVERAGE=1
make -j8 formal
make coverage COVERAGE=1
```

This is what CI runs (`.ci/run`, with `-j` set to the number of cores), and it prints the wall and CPU time of each step and the costliest builds and test runs. `COVERAGE=1` builds the coverage tests of `make test` with coverage on, so that `make coverage` only merges and reports their data. Without it, `make coverage` builds and runs those tests again on its own. `make mutants COVERAGE=1` builds each mutant exactly as the test step built its test, so ccache serves every generated file that the mutated line leaves unchanged, and a unit test stops at its first failed check (`doc/verification.rst`, Build time and Mutation testing).

The last run of `.ci/run` on a clean clone on an idle 8-core machine, before the build changes described in `doc/verification.rst` (Build time), passed every step in 2,668 s, and its mutant step killed or proved equivalent every row of the table but the waived m58. Since then every mutant is built like its test, so that a unit mutant recompiles only the generated files that its line changes, and the longest tests start first. We could not measure the whole run again on an idle machine. A run on 2 cores (`taskset -c 0,1 .ci/run`) shared the machine with seven other engineers' builds and a layout, at a load average of 20 to 40. Its lint step took about two minutes, and we stopped it after 43 minutes, in which it had used 1,916 CPU seconds (three quarters of one core) and was still compiling the first two top-level builds. The estimates below take the CPU seconds of single builds, runs and mutant rows measured under that load, divide them by three for the load (the small Full-map build took 709 CPU seconds against 247 on a quieter machine), and add the front ends and the longest run, which do not spread over cores.

| Step | Idle, 8 cores, before | Estimate, idle, 8 cores | Estimate, idle, 2 cores |
|---|---|---|---|
| lint | 27 s | 27 s | 1 min |
| test | 1,141 s | 7 to 9 min | 27 to 30 min |
| elab | 53 s | 53 s | 1.5 min |
| mutants | 1,373 s | 6 to 8 min | 25 to 30 min |
| formal | 61 s | 1 min | 1 min |
| coverage | 6 s | 6 s | 6 s |
| total | 2,668 s | 16 to 20 min | 55 to 65 min |

The builds are fast because every top-level test runs in a fork of its own and large generated functions are split, which took the small Full-map build from 541 to 247 CPU seconds and the 64-agent Pointer build from over half an hour to 438 (`doc/verification.rst`, Build time). `make measure` runs the target measurements at the shipped sizes, `make model` the protocol models, and `make synth` and `make pnr` the ASAP7 flow; none of these is in CI.

`make lint` runs Verilator `-Wall` and slang on each build and on the common library. Every waiver is in `rtl/lint/` with its reason. `make test` builds and runs every unit and top-level test with assertions on and ends with a line `N passed, N failed`. `make elab` elaborates each build in Yosys and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net. The one intended latch is in the clock gate model. `make mutants` plants the faults of `dv/mutants/mutants.tsv` one at a time and runs each against the test that must catch it. `make formal` proves the FIFO, the link credit pair, the round-robin arbiter, the region filter's counting invariant, the buffer's free list and accounting and the SECDED codec at the arrays' widths with SymbiYosys at small sizes, and checks the POC's line chains, the ingress's grant fairness and the atomics ALU against the specification's function to a stated depth, and `make coverage` reports line, branch and test-plan cover-point coverage of the RTL against 90%. `doc/verification.rst` says what each of them runs and what it leaves out. `make model` runs the protocol models and is not part of CI.

A test is added by listing it in a `Makefile.inc` beside its testbench (in `dv/unit/<unit>/` or `dv/tests/`). The variables are described at the top of the Makefile. A test passes when its simulation exits cleanly and its last summary line reads `N passed, 0 failed` with N above zero. Tests run from random initial state on a fixed seed (`SEED=1` by default).
