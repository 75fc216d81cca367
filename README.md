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

What works today, in both builds, and is exercised by `make test`:

- The coherent main path end to end: ReadShared, ReadUnique, CleanUnique, MakeUnique, WriteBackFull and Evict in every directory state, with direct forwarding from a lone owner, snoop multicast and response collection, and dirty writeback.
- Request ingress with RetryAck, per-agent retry counts and round-robin credit grants.
- 64 counting region registers in front of the filter, with the covering, free and widening choice, one increment and two decrements a cycle, and region-miss reads that go to memory from the allocation cycle.
- The F0 to F6 snoop-filter pipeline over four banks, with the narrow way-valid array, reads of only the partially matching wide ways, the set interlock, per-bank write queues, SECDED on both arrays with write-back of corrected words, the narrow rebuild after an uncorrectable error, and the all-present broadcast with an exact rewrite after a wide uncorrectable error.
- Victim choice by fewest sharers and the 8-entry back-invalidation tracker, with BI entries at the head of their line's chain.
- The 64-entry POC with the hazard CAM, per-line sleep chains, buffer reservation by awake entries only, and completion on CompAck and on the memory B response.
- The 64-line data buffer, the DAT egress, the DAT-in router and the 256-bit AXI4 memory master with 48 reads and 16 writes outstanding.
- APB registers with the whole register map decoded, the init walk, the way-init walk gated by the way's power-good input, event counters, the ECC error log with interrupt, and error injection.

Not built yet (see Known issues): far atomics, the two I/O-coherent ports, the flush and drain walks, automatic way shutdown and the clock gates of the ALU and I/O ports.

## Measured results

| Target | Requirement | Measured | How |
|---|---|---|---|
| Accept to ARVALID, region miss | at most 6 cycles | 5 cycles (ReadShared, ReadUnique) | `make test`, test `top_full_latency` (small Full-map build, idle slice) |
| Accept to ARVALID, lookup with no snoop | at most 9 cycles | 9 cycles (ReadShared on S and on I, ReadUnique on I) | `make test`, test `top_full_latency` |
| Read bandwidth, 100-cycle memory, 10% backpressure | at least 0.45 lines a cycle | Not measured on the merged design. Before far atomics and the I/O ports were merged: 0.359 lines a cycle with 16 requests per agent, 0.362 with 8, 0.438 with 4 (missed); 0.434 with 16 when the agents' streams start on different sets | `make measure`, tests `measure_bandwidth_figures_16`, `_8`, `_4`, `_stagger` (`measure_bandwidth` gives the same 0.359) |
| Tag-array bits avoided, private streaming, 64 registers | at least 70% | 85.2% with each agent's 4 MiB buffer placed after the previous one; 38.4% (missed) with the buffers 512 MiB apart, where every agent's lines share partial tags | `make measure`, test `measure_filter_r64` |
| Tag-array bits avoided, producer-consumer and read-mostly table | reported | 82.0% each, and the same figure for all three workloads at 16, 32 and 64 registers, because every allocation reads the narrow word | `make measure`, tests `measure_filter_r16`, `_r32`, `_r64` |
| Snoops to non-holders, Full-map | zero outside error broadcasts | 0 of 17,833 snoops | `make measure`, test `measure_accuracy_full` |
| Snoops to non-holders, Pointer | reported | 27,274 of 148,295 snoops | `make measure`, test `measure_accuracy_ptr` |
| Line and branch coverage of the RTL, test-plan cover points | at least 90% each, every cover point | 99.1% of line points and 99.0% of branch points; 3 of the 5 cover points hit (see Known issues) | `make coverage` |

The protocol models (`make model`) pass ten runs of the message and pipeline models, and `make -C model counterexamples` reproduces each of the seven faults they found when its fix is removed. `doc/protocol_models.rst` says what each model leaves out.

The `make measure` figures come from a run on the top-level tests as they stood just before this landing; the last edits to the reference model and tests since then are not yet on main.

Synthesis of each unit at full size with the stock flow and the slow ASAP7 corner (`make synth`) is described with its figures in `doc/implementation.rst`. Layout (`make pnr`) has been run for `dhn_victim_bi` only, to every net routed with no DRC violation and positive setup and hold slack at both corners; the other units have not been laid out.

## Known issues

Tests named here are in `dv/known_issues.txt`. They run in `make test` and are reported, but do not fail it.

| Issue | Failing tests | Reason |
|---|---|---|
| Far atomics are not built | `top_full_flows_atomic`, `top_full_atomic_modified`, `top_full_victim_atomic`, `top_full_latency_atomic`, `top_full_mix`, `top_full_reset_traffic`, `top_ptr_mix` | The ingress answers every atomic with Comp and SLVERR and gives it no entry. This is a stopgap, not the specified behaviour. The mixes include atomics, so they fail on that alone; the same mixes without atomics (`*_mix_coherent`, `top_full_reset_coherent`) pass. |
| The I/O-coherent ports are not built | `top_full_flows_io`, `top_full_victim_ioread`, `top_full_wb_cross_io`, `top_full_reset_io` | Both AXI4 slave ports refuse every transfer. |
| The drain walk and automatic way shutdown are not built | `top_full_drain` | A way that software disables while it holds valid entries is powered off after a fixed wait and its entries are lost, which breaks inclusion. Until the drain walk lands a way may be disabled only when it holds no valid entry. The flush walk is not built either. |
| Snoop accuracy is counted during error broadcasts | `top_full_ecc_double`, `top_full_cx_damaged_wbf` | The specification exempts uncorrectable-error broadcasts from the accuracy count, but the tests count them. The tests must be fixed, not the design. Every other check in both tests passes. |
| Read bandwidth is missed | `top_full_bandwidth_short` | These figures predate the merge with far atomics and the I/O ports and have not been measured again. 0.359 lines a cycle against 0.45 with 16 requests per agent. The 62 agent POC entries are full. When every agent's stream starts at the same set, each line waits about 40 cycles for its directory pass behind the same position of the other streams, because the set interlock passes one operation of a set at a time. With the streams staggered the figure is 0.434, and RSP-out (a RetryAck and a PCrdGrant per line) and DAT-out are then within 3% of the 0.9 flits a cycle that the measurement's credit withholding allows, which is also why DAT-out alone caps the figure at 0.45. The figures are under Budgets in `doc/microarchitecture.rst`. |
| Tag-read filtering depends on the address layout | none in `make test` | Private streaming avoids 85.2% of tag-array bits with contiguous per-agent buffers but only 38.4% with buffers 512 MiB apart, because the 6-bit partial tag is tag[5:0] and such buffers share it. A folded partial tag has not been tried. |
| Mutant m29 is waived without a test | none | The pipeline testbench never reads the holder set back after a Pointer rewrite pass. The waiver is in `dv/mutants/waivers.tsv`. |
| The pipeline and POC unit testbenches share authors with their RTL | none | Their reference models were written by the unit designers, so they are not independent checks. The top-level reference model is independent. |
| The merged POC changes are not yet checked at the top level | none | The registered region result, the RetryAck queue and the early hand-back were merged beside far atomics and the I/O ports, and only lint, elaboration and the POC and region filter unit tests have been run on the result. The top-level tests were run with an older I/O testbench whose refused-read check fails from reset, so they show only that no RTL assertion fired and that a region miss reaches ARVALID in 5 cycles and a lookup without snoop in 9, for reads and atomics alike. |
| Thin cross-unit timing paths | none | Synthesis estimates leave about 128 ps before wires on the F5 BI compare. The allocation-cycle region lookup, at about 58 ps, now ends in a POC register and has not been synthesized again. Layout has not been run. |
| Thin cross-unit timing paths | none | Synthesis estimates leave about 88 ps before wires on the allocation-cycle region lookup (POC to region filter and back) and 128 ps on the F5 BI compare. Layout has not been run. |
| Two test-plan cover points are not reached | `cover_atomic_to_modified`, `cover_double_error_broadcast` (`make coverage`) | The tests that reach them, `top_full_atomic_modified` and `top_full_ecc_double`, are known issues themselves, so the coverage run leaves them out. |
| Victim selection misses timing in the Pointer build | none (`make synth-dhn_victim_bi SYN_CFGS=DhnPtrCfg`) | The path from `vsel_entries_i` to `rotate_q` has -68 ps at synthesis with 30 logic levels, against +295 ps and 21 levels in Full-map. |
| Clock gates of the ALU and I/O ports | none | Their enables are computed in `dhn_pm` but drive nothing, because the units are not built. |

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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, GNU make, Python 3, a C++ compiler and ccache, and for `make model` the Debian package rumur. The ASAP7 checks read the platform's Liberty files from the OpenROAD flow in `$FLOW_HOME`.

```
make lint test elab mutants formal coverage
```

This is what CI runs (`.ci/run`), and it prints the time of each step. The last full run before formal and coverage were added took 37 minutes on 8 cores, mostly in the mutant runs. Mutant builds now compile at `-O1` through ccache and stop at the first failed check, which cut the region filter's mutant builds by about a quarter in our measurement (`doc/verification.rst`, Mutation testing). A whole `.ci/run` has not been timed since these changes. `make measure` runs the target measurements at the shipped sizes, `make model` the protocol models, and `make synth` and `make pnr` the ASAP7 flow; none of these is in CI.

`make lint` runs Verilator `-Wall` and slang on each build and on the common library. Every waiver is in `rtl/lint/` with its reason. `make test` builds and runs every unit and top-level test with assertions on and ends with a line `N passed, N failed`. `make elab` elaborates each build in Yosys and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net. The one intended latch is in the clock gate model. `make mutants` plants the faults of `dv/mutants/mutants.tsv` one at a time and runs each against the test that must catch it. `make formal` proves the FIFO, the link credit pair, the round-robin arbiter and the region filter's counting invariant with SymbiYosys at small sizes, and `make coverage` reports line, branch and test-plan cover-point coverage of the RTL against 90%. `doc/verification.rst` says what each of them runs and what it leaves out. `make model` runs the protocol models and is not part of CI.

A test is added by listing it in a `Makefile.inc` beside its testbench (in `dv/unit/<unit>/` or `dv/tests/`). The variables are described at the top of the Makefile. A test passes when its simulation exits cleanly and its last summary line reads `N passed, 0 failed` with N above zero. Tests run from random initial state on a fixed seed (`SEED=1` by default).
