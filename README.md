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
- Power and maintenance over APB: the whole register map, the init, flush, drain and way-init walks run one at a time in the order asked for, with entries of active requests revisited every REVISIT_WAIT cycles, a drained way powered off only once empty, way re-enable after power-good, automatic way shutdown between LOW_WM and HIGH_WM with hysteresis, held off while allocations take victims, clock gates of the ALU, the I/O ports, the walk engine and the BI tracker with gated-cycle counters, the ECC error log with interrupt, error injection, and 45 event counters. A flush or drain that meets an uncorrectable wide entry keeps it and its region count, records the way in WAY_DAMAGED and ends with STATUS.WALK_DAMAGED set, and a drain that cannot empty its way for that reason gives the way back to allocation with its contents. `sw/dhn_regs.h` is the register header.

## Measured results

| Target | Requirement | Measured | How |
|---|---|---|---|
| Accept to ARVALID, region miss | at most 6 cycles | 5 cycles (ReadShared, ReadUnique) at the shipped sizes of both builds with the request queue bypassed, and 5 in the small Full-map and Pointer builds of `make test`. Every atomic took 5 cycles in `make test` | `make measure`, tests `measure_latency_full`, `measure_latency_ptr`; `make test`, tests `top_full_latency`, `top_ptr_latency`, `top_full_latency_atomic` |
| Accept to ARVALID, lookup with no snoop | at most 9 cycles | 9 cycles (ReadShared on S and on I, ReadUnique on I) at the shipped sizes of both builds, and 9 in the small Full-map and Pointer builds of `make test`. Every atomic on I took 9 cycles in `make test`. `measure_latency_full` and `measure_latency_ptr` gave the same figures, and 5 cycles on a region miss, after the POC started its F5 memory job from the pipeline's `direct_read` flag | `make measure`, tests `measure_latency_full`, `measure_latency_ptr`; `make test`, tests `top_full_latency`, `top_ptr_latency`, `top_full_latency_atomic` |
| Read bandwidth in steady streaming, 100-cycle memory, 10% backpressure | at least 0.45 lines a cycle at 8 requests per agent (aligned and staggered buffers) and at 16 (aligned) | Met. 0.451 lines a cycle at 8 per agent with aligned buffers, 0.452 staggered and 0.451 at 16 aligned, with no other error reported. Reported beside them: 0.396 at 4 per agent aligned and 0.397 staggered, where each agent's read and Evict take about 122 and 12 cycles at the slice's ports, 0.451 in the fill phase without Evicts, and 0.451 with the slice's own credit returns withheld on 10% of cycles (that variant's ceiling is 0.45). The short form gave 0.451, and 0.452 once the POC started its F5 memory job from the pipeline's `direct_read` flag. The target runs have not been repeated since that change. Pointer (64 agents at 8 per agent, 512-line caches) gave 0.200 lines a cycle at commit 227884d with no other error reported, and 0.451 in its fill phase. Half of its REQ flits were retried and RSP-out carried a flit on every cycle (`doc/microarchitecture.rst`, Read bandwidth as measured) | `make measure`, tests `measure_bandwidth_aligned_8`, `_staggered_8`, `_aligned_16`, `_aligned_4`, `_staggered_4`, `_fill`, `_credit_stall`, `_ptr`; `make test`, test `top_full_bandwidth_short` |
| Most filter ways used in any set, aligned streaming | reported | 9 of 16 (mean 7.97), 10 with staggered buffers, by the specification's set hash over the lines the agents hold | `make measure`, tests `measure_bandwidth_aligned_8`, `_staggered_8` |
| Tag-array bits avoided, private streaming, 64 registers | at least 70% | 85.2% with each agent's whole 4 MiB buffer after the previous one, 85.2% with the buffers 512 MiB apart, 84.3% as 4 KiB pages scattered at random, with the set hash. The short forms (3,072 lines per agent) gave 86.3%, 86.3% and 85.6% | `make measure`, test `measure_filter_r64`; `make test`, tests `top_full_tags_contiguous`, `_apart`, `_pages` |
| Tag-array bits avoided, all three workloads at 16, 32 and 64 registers | reported | Before the set hash, at 64, 32 and 16 registers alike, 85.2% on private streaming contiguous and 512 MiB apart, 84.3% to 84.4% as pages, and 82.0% on producer-consumer and the read-mostly table. The region lookup missed for at most 0.14% of private-streaming requests, 3.4% to 5.4% of producer-consumer requests and 0.4% to 1.1% of table requests (table in `doc/microarchitecture.rst`, Region filter). With the set hash, the 64-register run gave 82.0% on both of the other workloads, with region misses of 0.1% on private streaming, 5.3% on producer-consumer and 0.9% on the table, and passes. At commit 227884d, with the set hash, the queue and the read hand-off, the 32-register run passed with 85.2% on private streaming contiguous and apart and 84.4% as pages, 82.0% on producer-consumer and the table, and region misses of 0.06%, 0.06%, 0.04%, 4.44% and 0.41%. The 16-register run passed with 85.2%, 85.2% and 84.2% on private streaming, 82.0% on the other two, and region misses of 0.05%, 0.04%, 0.03%, 3.27% and 0.27%. Both were built with Verilator's gate pass on (see below) | `make measure`, tests `measure_filter_r16`, `_r32`, `_r64` |
| Snoops to non-holders, Full-map | zero outside error broadcasts | 0 of 19,067 snoops with the set hash, the queue and the table in. The short form and every passing Full-map top-level test check the same | `make measure`, test `measure_accuracy_full`; `make test`, test `top_full_accuracy` |
| Snoops to non-holders, Pointer | reported | 20,378 of 141,222 snoops (14.4%) at commit 227884d, with the read hand-off, and the run passed with no other error. It took 501 CPU seconds and 730 s on a shared machine, within the test's own limit of 3,600 s. Before the hand-off it gave 19,995 of 140,288 (14.3%) | `make measure`, test `measure_accuracy_ptr` |
| Line rate of one I/O port, back-to-back full lines, 100-cycle memory | reported | 0.068 lines a cycle for reads and 0.063 for writes (400 lines each), bounded by the eight bursts a port may hold, each held about 118 cycles for a read and 127 for a write | `make measure`, test `measure_io_rate` |
| Line and branch coverage of the RTL, test-plan cover points and covergroup bins | at least 90% each, every cover point and bin | 96.6% of line points and 99.1% of branch points (Verilator's points, 18 and 4 excluded with reasons in `dv/coverage/exclusions.tsv`), all five cover points, and all 550 reachable covergroup bins (27 more are unreachable, each with its reason in the same file), in the coverage step of the idle 8-core `.ci/run` of the present tree | `make coverage` in the last `.ci/run` (the passing top-level tests of both small builds and six unit tests, from its test step); `make coverage COVERAGE=1` with `COVERAGE_TESTS` set to the 22 tests |

With the read hand-off in the RTL, `measure_latency_full` and `measure_latency_ptr` gave 5 cycles on a region miss and 9 on a lookup with no snoop at the shipped sizes of both builds, and `top_full_latency`, `top_full_latency_atomic` and `top_ptr_latency` gave the same in the small builds. `measure_accuracy_ptr` and `measure_bandwidth_ptr` were run at the shipped Pointer size at commit 227884d, which holds the hand-off, and both passed with the figures above. On that commit the Makefile turned Verilator's gate pass off in every build, and the shipped Full-map models do not compile that way, because Verilator 5.052 then writes C++ for one POC entry that the compiler rejects. The pass is now off only in the three small top-level builds. Built with the pass on (`EXTRA_SIM_FLAGS=-fgate`) at the same commit, `measure_filter_r16` and `measure_filter_r32` passed in 1,083 s and 1,061 s. `measure_filter_r64` and the Full-map bandwidth runs were not part of these reruns.

The protocol models (`make model`) pass twelve runs of the message and pipeline models with the request queue, the CompAck table and the hand-off of reads served from memory, and `make -C model counterexamples` reproduces each of the thirteen faults they have found when its fix is removed. The message model also found that a stale WriteBackFull can meet an S entry (finding M-8), which the specification now answers. `doc/protocol_models.rst` gives the state counts and times, says which runs predate the model's last two edits, and says what each model leaves out.

The seed sweep (`make regress`: 19 random top-level tests on 20 seeds in the two small builds and the 64-agent Pointer build, 380 runs) was run on the tree with the read hand-off, and 379 runs passed. The one failure, seed 18 of `reset_traffic`, was a fault of the reference model, now fixed and kept as `top_full_reset_traffic_seed18`. The 64-agent runs were made on a later commit than the others (`doc/verification.rst`, Seed sweep).

Synthesis of each unit at full size with the stock flow and the slow ASAP7 corner (`make synth`) is described with its figures in `doc/implementation.rst`, for both builds where it says so. `make synth` also synthesizes and times the whole slice. The Full-map slice with the read hand-off missed the 1,739 ps clock by 1,090 ps at the slow corner, on 8,072 endpoints whose paths all start at the POC's I/O pick, and by 891 ps with the present rule for the line picked ahead at F5, on paths that start at the pipeline's F5 result register. The Pointer slice has not been run (`doc/implementation.rst`, Whole slice). Layout (`make pnr`) has been completed for `dhn_mem_master` with the present SDC but before the read hand-off changed it (19,816 cells, every net routed, no DRC violation, setup +411 ps and hold +37 ps at the slow corner, +859 ps and +38 ps at the fast one), for `dhn_dat_egress`, also before the hand-off (5,002 cells, every net routed, no DRC violation, setup +612 ps and hold +60 ps at the slow corner, +1,024 ps and +42 ps at the fast one), and for `dhn_victim_bi` before the set hash and the present SDC. The first layout of `dhn_ingress` routed cleanly and met setup at both corners but missed hold at the fast corner by 1 ps, so the flow now repairs hold 20 ps past zero. With that margin the ingress (4,064 cells and the request queue's four macros) routed every net with no DRC violation, setup +619 ps and hold +45 ps at the slow corner, +895 ps and +18 ps at the fast one. `dhn_io_port` (15,582 cells) routed every net with no DRC violation, setup +307 ps and hold +20 ps at the slow corner, +800 ps and +27 ps at the fast one. `dhn_pm` (31,434 cells) routed every net with no DRC violation, setup +16 ps and hold +16 ps at the slow corner, +405 ps and +9 ps at the fast one. The other units have not been laid out. `make gate` runs two top-level tests on a generic gate-level netlist of the small Full-map build, and both are listed under Known issues until they pass with the level reset.

## Known issues

Tests named here are in `dv/known_issues.txt`. They run in `make test` and are reported, but do not fail it.

| Issue | Failing tests | Reason |
|---|---|---|
| Eleven of the twelve hand-off tests also pass without the hand-off | none | Built with the RTL from before the read hand-off, only `top_full_handoff_entries_free` failed. The other hand-off tests check that later requests, walks, victims, resets and errors keep the line order around a CompAck that is owed, which the earlier design kept as well by holding the entry until the CompData left. They guard the hand-off against ordering faults, but only `handoff_entries_free` shows that the hand-off itself takes place. |
| The whole Full-map slice has not met 575 MHz at synthesis | none | `make synth SYN_UNITS=dhn_slice SYN_CFGS=DhnFullCfg` gives -1,090 ps against the 1,739 ps clock at the slow corner before placement, on 8,072 endpoints that all start at `chosen_q` of the POC's I/O pick and run through F5's use of the buffer's same-cycle reservation grant into the memory job and the CompAck spares (5,710 of them end in the memory master's read tracker). F5 now leaves the picked buffer line alone while the reservation scheduler holds the entry, which brought the POC alone to +70 ps and the slice to -891 ps, with every path then starting at the pipeline's F5 result register. That change was out for a while because `top_full_reset_queue` failed with it, but the fault was in the test (`doc/implementation.rst`, Whole slice). These are two attempts. Since then the POC starts its memory job and CompAck claim at F5 from the pipeline's `direct_read` flag, which comes from the F5 registers without the decision, so the decision no longer runs into the memory job. The slice has not been synthesized with that change. The Pointer slice has not been synthesized (`doc/implementation.rst`, Whole slice). |
| The completion bound is checked against the longest answers seen so far | none | The testbench checks every request against the specification's completion bound with Lm, Ls and Lc taken as the longest times seen up to that request's completion, while the specification takes them over the whole run. A request that completes just after a long hold of CompAcks or WbData ends can therefore be reported before the held answers are counted, which is a false failure and never a missed one. `top_full_reset_queue` showed this once, before its queue fills started from empty caches. |
| Pointer read bandwidth collapses into retries at 8 requests per agent | none (`measure_bandwidth_ptr` reports the figure and passes) | The shipped Pointer build has 64 agents, so 8 requests per agent put up to 512 requests in flight against 62 agent POC entries and 128 queue slots. Once the caches are full, more credit grants are owed than there are free queue slots, so every new request is retried although the queue holds 0.4 requests on average. Half of the REQ flits are retried, and RSP-out is busy on every cycle with 0.400 RetryAcks, 0.400 credit grants and 0.200 Evict completions, which caps the rate at 0.200 lines a cycle (`make measure`, at commit 227884d). The fill phase without Evicts reaches 0.451. The target runs are Full-map runs, so this is no target miss, but retries feed on themselves under this load. Every check of the run passed, and the longest request took 671 cycles, so it is neither a hang nor a data fault. |
| Automatic way control lets victims rise under streaming | `measure_auto_ways_streaming` (`make measure`) | At the shipped size with aligned streaming, the watermarks set to drain on occupancy alone (LOW_WM = 4,096, HIGH_WM = 0xFFFF, MIN_WAYS = 1) and the last 8,192 cycles of 150,000 measured, automatic mode drained 8 ways and then saw 2,339 victims in 2,491 lines, against 0 in 3,637 lines with every way on, and the test fails its check that victims do not rise. Every read, snoop and completion bound of the run was correct (645,415 checks). The test saw every drain start with no victim in the 4,096 cycles before it, as the interface specification requires (Way power), but the hashed sets need up to 9 ways under this stream (Measured results), so the victims begin only after the drain to 8 ways has begun, and a victim neither stops a drain that has begun nor enables a way. We read this as the rule of the specification rather than a fault of the RTL, so either the rule or the test's expectation must change. At the top level of the small builds, `auto_victims` passes (`doc/verification.rst`, Closure). |
| Lint, test and elab take about 19 minutes on 8 cores | none | On an idle 8-core machine the three steps took 1,123 s (lint 22 s, test 1,054 s, elab 47 s) against an aim of about ten minutes, and the whole of `.ci/run` took 1,453 s, within its half hour. With two cores the whole run took 4,114 s, within its 90 minutes (Building and testing). Most of the test step is the compile of the four top-level builds (485 to 596 s of wall time each in the 8-core run) and the two `io_write_bi` runs of 356 and 401 s that follow their builds. These are the figures after two rounds of build changes (a fork per top-level test and split functions, then the gate pass and the testbench's optimization level). Cutting further would need fewer or cheaper top-level builds, or a shorter `io_write_bi`. |
| The reference model matches memory writes to requests by their data | none | A full-line memory write is matched to the I/O write or writeback that it carries by comparing data. An atomic whose result equals the line's value could therefore be taken for an I/O write whose bytes happen to match, and a lost merge would then go unseen. No run has shown it, and no test builds it. |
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
make -j8 mutants COVERAGE=1
make -j8 formal
make coverage COVERAGE=1
```

This is what CI runs (`.ci/run`, with `-j` set to the number of cores), and it prints the wall and CPU time of each step and the costliest builds and test runs. `COVERAGE=1` builds the coverage tests of `make test` with coverage on, so that `make coverage` only merges and reports their data. Without it, `make coverage` builds and runs those tests again on its own. `make mutants COVERAGE=1` builds each mutant exactly as the test step built its test, so ccache serves every generated file that the mutated line leaves unchanged, and a unit test stops at its first failed check. A test that passed in `make test` on the unchanged tree serves as its own baseline, and under `make -j` the mutant copies and their compilers share make's job slots (`doc/verification.rst`, Build time and Mutation testing).

Both CI figures below were measured on clean clones of main on an 8-core Linux virtual machine with 24 GB.

| Step | 8 cores, `.ci/run` | 2 cores, `taskset -c 0,1 .ci/run` |
|---|---|---|
| lint | 22 s (49 CPU s) | 33 s (66 CPU s) |
| test | 1,054 s (5,952 CPU s) | 3,203 s (6,344 CPU s) |
| elab | 47 s (108 CPU s) | 51 s (96 CPU s) |
| mutants | 280 s (2,170 CPU s) | 773 s (1,536 CPU s) |
| formal | 35 s (102 CPU s) | 40 s (78 CPU s) |
| coverage | 10 s | 7 s |
| total | 1,453 s | 4,114 s |

The 8-core run had the machine to itself, with a paused layout holding memory but no core, and ran on commit 1655dc7, which has the RTL and tests of the present tree. Every step passed: 146 tests, every mutant row killed or proved equivalent except the waived m58, every proof, and coverage of 96.6% of line points, 99.1% of branch points and all 550 reachable bins. An earlier 8-core run on commit 0c099e4 took 1,297 s, with `top_full_reset_queue` failing on an RTL change that has since been taken out. The 2-core run was pinned to cores 0 and 1 while other work ran on the other six cores. It ran on commit ca4505a, which has the RTL of the present tree, and every test, mutant row and proof passed. Its coverage step failed on one bin, AtomicAdd on a coarse Pointer entry, which `top_ptr_coarse_ops` now reaches. Both totals are within their aims (30 and 90 minutes). Lint, test and elab together took 1,123 s on 8 cores, against an aim of about ten minutes.

The builds are fast because every top-level test runs in a fork of its own and large generated functions are split, which took the small Full-map build from 541 to 247 CPU seconds and the 64-agent Pointer build from over half an hour to 438 (`doc/verification.rst`, Build time). Two more build settings keep CI within its time, and neither changes what a test checks. Verilator's gate optimization is turned off (`-fno-gate`) in the three small top-level builds, because it took 210 of the 257 s of the small Full-map front end, which runs on one core before any C++ can compile. The generated files that define nothing but coroutines hold the timed testbench code, mostly the test bodies, and nearly half of a top-level model's C++. They compile at `-O0` instead of `-Os` (`dv/verilated_opt.mk`), and the slice's own files keep `-Os`. With a cold cache, on the shared machine at a load average of 10 to 30, the small Full-map coverage build took 1,119 CPU seconds before these changes and 712 after. The test bodies run slower, so `top_full_mix_coherent` took 8.5 CPU seconds against 6.9 side by side, with the same log. The longest run, `top_full_io_write_bi`, took 398 CPU seconds on the loaded machine against 261 at `-Os` in an earlier run that was not side by side, and it lengthens the chain of the test step by about as much. `doc/verification.rst` (Build time) gives the measurements behind these settings. `make measure` runs the target measurements at the shipped sizes, `make model` the protocol models, and `make synth` and `make pnr` the ASAP7 flow; none of these is in CI.

`make lint` runs Verilator `-Wall` and slang on each build and on the common library. Every waiver is in `rtl/lint/` with its reason. `make test` builds and runs every unit and top-level test with assertions on and ends with a line `N passed, N failed`. `make elab` elaborates each build in Yosys and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net. The one intended latch is in the clock gate model. `make mutants` plants the faults of `dv/mutants/mutants.tsv` one at a time and runs each against the test that must catch it. `make formal` proves the FIFO, the link credit pair, the round-robin arbiter, the region filter's counting invariant, the buffer's free list and accounting and the SECDED codec at the arrays' widths with SymbiYosys at small sizes, and checks the POC's line chains, the ingress's grant fairness and the atomics ALU against the specification's function to a stated depth, and `make coverage` reports line, branch and test-plan cover-point coverage of the RTL against 90%. `doc/verification.rst` says what each of them runs and what it leaves out. `make model` runs the protocol models and is not part of CI.

A test is added by listing it in a `Makefile.inc` beside its testbench (in `dv/unit/<unit>/` or `dv/tests/`). The variables are described at the top of the Makefile. A test passes when its simulation exits cleanly and its last summary line reads `N passed, 0 failed` with N above zero. Tests run from random initial state on a fixed seed (`SEED=1` by default).
