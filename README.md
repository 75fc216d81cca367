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
- The 64-entry POC with the hazard CAM, per-line sleep chains, buffer reservation by awake entries only, and completion on the memory B response. A 32-slot CompAck table keeps a line's hazard after its entry is freed, so an entry waits for its CompAck only when the table is full or the owner forwarded the data.
- The 64-line data buffer, the DAT egress, the DAT-in router and the 256-bit AXI4 memory master with 48 reads and 16 writes outstanding.
- Power and maintenance over APB: the whole register map, the init, flush, drain and way-init walks run one at a time in the order asked for, with entries of active requests revisited every REVISIT_WAIT cycles, a drained way powered off only once empty, way re-enable after power-good, automatic way shutdown between LOW_WM and HIGH_WM with hysteresis, held off while allocations take victims, clock gates of the ALU, the I/O ports, the walk engine and the BI tracker with gated-cycle counters, the ECC error log with interrupt, error injection, and 45 event counters. `sw/dhn_regs.h` is the register header.

## Measured results

| Target | Requirement | Measured | How |
|---|---|---|---|
| Accept to ARVALID, region miss | at most 6 cycles | 5 cycles in both builds (ReadShared, ReadUnique). Every atomic took 5 cycles in the last `make test` run, not repeated here | `make measure`, tests `measure_latency_full`, `measure_latency_ptr` (shipped sizes, idle slice); `make test`, test `top_full_latency_atomic` |
| Accept to ARVALID, lookup with no snoop | at most 9 cycles | 9 cycles in both builds (ReadShared on S and on I, ReadUnique on I). Every atomic on I took 9 cycles in the last `make test` run | `make measure`, tests `measure_latency_full`, `measure_latency_ptr`; `make test`, test `top_full_latency_atomic` |
| Read bandwidth, 100-cycle memory, 10% backpressure | at least 0.45 lines a cycle | Missed. 0.354 lines a cycle with 16 requests per agent, 0.357 with 8, 0.439 with 4, and 0.435 with 16 when the agents' streams start on different sets. The short form gave 0.346 over 5,000 cycles with 16 requests per agent in the last `make test` run | `make measure`, tests `measure_bandwidth`, `measure_bandwidth_figures_16`, `_8`, `_4`, `_stagger`; `make test`, test `top_full_bandwidth_short` (a listed known issue) |
| Tag-array bits avoided, private streaming, 64 registers | at least 70% | 85.2% with each agent's whole 4 MiB buffer after the previous one, 85.2% with the buffers 512 MiB apart, 84.4% as 4 KiB pages scattered at random. The short forms, with 3,072 lines per agent, gave 86.3%, 86.3% and 85.7% in the last `make test` run | `make measure`, test `measure_filter_r64`; `make test`, tests `top_full_tags_contiguous`, `_apart`, `_pages` |
| Tag-array bits avoided, all three workloads at 16, 32 and 64 registers | reported | At 64, 32 and 16 registers alike, 85.2% on private streaming contiguous and 512 MiB apart, 84.3% to 84.4% as pages, and 82.0% on producer-consumer and the read-mostly table. The region lookup missed for at most 0.14% of private-streaming requests, 3.4% to 5.4% of producer-consumer requests and 0.4% to 1.1% of table requests (table in `doc/microarchitecture.rst`, Region filter). All three runs pass | `make measure`, tests `measure_filter_r16`, `_r32`, `_r64` |
| Snoops to non-holders, Full-map | zero outside error broadcasts | 0 of 19,079 snoops. The short form and every passing Full-map top-level test check the same | `make measure`, test `measure_accuracy_full`; `make test`, test `top_full_accuracy` |
| Snoops to non-holders, Pointer | reported | 19,622 of 140,602 snoops (14.0%) | `make measure`, test `measure_accuracy_ptr` |
| Line rate of one I/O port, back-to-back full lines, 100-cycle memory | reported | 0.068 lines a cycle for reads and 0.063 for writes (400 lines each), bounded by the eight bursts a port may hold, each held about 118 cycles for a read and 127 for a write | `make measure`, test `measure_io_rate` |
| Line and branch coverage of the RTL, test-plan cover points | at least 90% each, every cover point | 99.5% of line points and 99.2% of branch points (Verilator's points, 18 and 4 excluded with reasons in `dv/coverage/exclusions.tsv`), and all five cover points hit | `make coverage` (the passing top-level tests of both small builds and six unit tests, from the test step of `.ci/run`) |

The protocol models (`make model`) pass ten runs of the message and pipeline models, and `make -C model counterexamples` reproduces each of the seven faults they found when its fix is removed. `doc/protocol_models.rst` says what each model leaves out. The models are unchanged and their ten runs passed again on this tree.

Synthesis of each unit at full size with the stock flow and the slow ASAP7 corner (`make synth`) is described with its figures in `doc/implementation.rst`, for both builds where it says so. Layout (`make pnr`) has been run for `dhn_victim_bi` only, to every net routed with no DRC violation and positive setup and hold slack at both corners. The other units have not been laid out.

## Known issues

Tests named here are in `dv/known_issues.txt`. They run in `make test` and are reported, but do not fail it.

| Issue | Failing tests | Reason |
|---|---|---|
| Read bandwidth is missed | `top_full_bandwidth_short` | 0.346 lines a cycle in the short form against 0.45, and 0.354 in the full run (`make measure`), with 16 requests per agent. The 62 agent POC entries are full. When every agent's stream starts at the same set, each line waits about 40 cycles for its directory pass behind the same position of the other streams, because the set interlock passes one operation of a set at a time. With the streams staggered the figure is 0.435. A receiver returns at most one credit a cycle and the measurement withholds it on 10% of cycles, so DAT-out carries at most 0.9 flits, which is 0.45 lines, a cycle. The target therefore has no margin as measured. Two attempts (a RetryAck queue and the early hand-back of entries waiting for CompAck) took the figure from 0.333 to 0.359. |
| Lint, test and elab take slightly over ten minutes | none | In the last run of `.ci/run` on a clean clone on 8 cores, lint took 20 s, the test step 575 s and elab 35 s, 10.5 minutes against an aim of about ten. Most of the test step is the compile of the five top-level builds. The whole run took 998 s, within its half-hour aim. |
| The model's completion bound leaves out overtaking I/O bursts | none | The specification's bound for an agent request counts the I/O bursts of its line that are served before it although they were accepted after it. The reference model's watchdog counts only what was ahead at acceptance, so it is stricter than the specification and could report a correct but slow request. It has not done so in any run. |
| The pipeline, POC and ALU unit testbenches share authors with their RTL | none | Their reference models were written by the unit designers, so they are not independent checks. The top-level reference model is independent. |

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
make mutants
make -j8 formal
make coverage COVERAGE=1
```

This is what CI runs (`.ci/run`, with `-j` set to the number of cores), and it prints the time of each step. `COVERAGE=1` builds the coverage tests of `make test` with coverage on, so that `make coverage` only merges and reports their data. Without it, `make coverage` builds and runs those tests again on its own. Mutant builds compile at `-O1` through ccache and stop at the first failed check, which cut the region filter's mutant builds by about a quarter in our measurement (`doc/verification.rst`, Mutation testing).

In the last run of `.ci/run`, on a clean clone on an otherwise idle 8-core machine, lint took 20 s, the test step 575 s, elab 35 s, the mutants 328 s, formal 33 s and coverage 3 s, 998 s in all. Lint, test and elab together stay slightly above the ten-minute aim. The builds are fast because every top-level test runs in a fork of its own and large generated functions are split, which took the small Full-map build from 541 to 247 CPU seconds and the 64-agent Pointer build from over half an hour to 438 (`doc/verification.rst`, Build time). `make measure` runs the target measurements at the shipped sizes, `make model` the protocol models, and `make synth` and `make pnr` the ASAP7 flow; none of these is in CI.

`make lint` runs Verilator `-Wall` and slang on each build and on the common library. Every waiver is in `rtl/lint/` with its reason. `make test` builds and runs every unit and top-level test with assertions on and ends with a line `N passed, N failed`. `make elab` elaborates each build in Yosys and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net. The one intended latch is in the clock gate model. `make mutants` plants the faults of `dv/mutants/mutants.tsv` one at a time and runs each against the test that must catch it. `make formal` proves the FIFO, the link credit pair, the round-robin arbiter and the region filter's counting invariant with SymbiYosys at small sizes, and `make coverage` reports line, branch and test-plan cover-point coverage of the RTL against 90%. `doc/verification.rst` says what each of them runs and what it leaves out. `make model` runs the protocol models and is not part of CI.

A test is added by listing it in a `Makefile.inc` beside its testbench (in `dv/unit/<unit>/` or `dv/tests/`). The variables are described at the top of the Makefile. A test passes when its simulation exits cleanly and its last summary line reads `N passed, 0 failed` with N above zero. Tests run from random initial state on a fixed seed (`SEED=1` by default).
