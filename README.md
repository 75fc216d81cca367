# Duncannon-HN

Duncannon-HN is a directory home-node slice for a 64-core server processor, written in SystemVerilog. It orders every coherent request for its eighth of the address space, looks the line up in an inclusive 65,536-entry, 16-way snoop filter with SECDED, and answers from memory, from the owning agent or from its own data buffer. A bank of 64 counting region registers in front of the filter lets requests to lines that no agent holds skip the filter read.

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

Every feature is in both builds and runs in `make test`, except where Known issues says otherwise.

- Two builds of one RTL. Full-map tracks 16 agents with a presence vector and an owner, and Pointer tracks 64 agents with four 6-bit sharer pointers that overflow to a coarse vector of 16 groups of four.
- ReadShared, ReadUnique, CleanUnique, MakeUnique, WriteBackFull and Evict in every directory state, with direct forwarding from a lone owner, snoop multicast, response collection and dirty writeback.
- Far atomics (AtomicAdd, Swap, CompareSwap, signed and unsigned Min and Max, on 32 and 64 bits) executed at home after every holder is invalidated, in a four-stage ALU that takes one job a cycle.
- Two I/O-coherent AXI4 slave ports with INCR and WRAP bursts, narrow and unaligned transfers, partial writes merged over the owner's dirty data, same-port write order and up to eight bursts in flight per port.
- Request ingress with a 128-slot request queue, RetryAck only when it is full, and round-robin credit grants.
- 64 counting region registers in front of the filter. Every directory entry keeps the index of the register that counted it, and the commit port takes one increment and two decrements a cycle.
- The F0 to F6 filter pipeline over four banks, with a hashed set index, a narrow way-valid word with 6-bit partial tags, reads of only the matching wide ways, SECDED with write-back of corrected words, and the all-present broadcast after an uncorrectable error.
- Victim choice by fewest sharers and an 8-entry back-invalidation tracker.
- A 64-entry point-of-coherence queue with the line hazard CAM and per-line sleep chains, and a 64-slot CompAck table that takes over a read's line once its memory read has issued.
- A 64-line data buffer and a 256-bit AXI4 memory master with 48 reads and 16 writes outstanding.
- Power and maintenance over APB with init, flush, drain and way-init walks, way power-off and re-enable, automatic way shutdown between two watermarks with a way given back after a window of VICTIM_WM victims, clock gates of the ALU, the I/O ports, the walk engine and the BI tracker, an ECC error log with injection, a memory-error log and 45 event counters.

## Release status

The tree is not yet released. The ID register reads 0x44484E00 (VERSION 0x00), and release 1.0 will read VERSION 0x01. The tree contains the RTL of both builds with its file lists, the ASAP7 wrappers, the unit and top-level testbenches with the reference model, the protocol models, the formal proofs, the mutant table, the synthesis and layout setup, the register header and the specification in `doc/`.

In the runs that measure them at the shipped sizes, the tree meets the latency, read bandwidth (in both builds) and snoop accuracy targets of the requirements, and it misses the tag-read target (Measured results and Known issues). These release conditions of the requirements are not met yet, and each is in Known issues:

- Every unit meets its own composed port budgets at synthesis in both builds, but the whole slice has not been synthesized since five units were changed for them, two of them again for their layouts. At commit 40e7dac it met the 575 MHz clock in both builds (Full-map +88 ps, Pointer +79 ps).
- `make pnr` fails. Seven units meet every layout condition, the POC ends detailed routing with two violations, the region filter misses setup by 1 ps and the data buffer by 10 ps, and the memory master and the filter pipeline have no finished layout.

The later work of the requirements is not part of release 1.0:

- I/O stash into a chosen cluster's L2
- a remote-socket presence bit with ownership forwarding to a socket bridge
- background filter scrubbing with poison propagation
- per-partition filter way quotas
- proactive back-invalidation off the critical path

## Ports and parameters

The top is `dhn_slice`. The full port list, with every field of the flits, is in the interface specification (Ports and Flits).

| Port group | Ports | Use |
|---|---|---|
| Clock, reset, static | `clk_i`, `rst_ni`, `test_en_i`, `slice_id_i` | 575 MHz clock, active-low reset, scan enable, the PA[8:6] value that this slice owns |
| REQ in | `req_valid_i`, `req_flit_i`, `req_crd_o` | Requests from agents, with credits |
| SNP out | `snp_valid_o`, `snp_flit_o`, `snp_crd_i` | Snoops to agents |
| RSP in and out | `rsp_in_*`, `rsp_out_*` | SnpResp and CompAck from agents, and RetryAck, PCrdGrant, Comp and WbGrant to them |
| DAT in and out | `dat_in_*`, `dat_out_*` | Snoop and writeback data from agents, and CompData and AtomicData to them |
| Memory | `mem_req_o`, `mem_rsp_i` | AXI4 master, 256-bit data, 6-bit IDs |
| I/O | `io0_req_i`, `io0_rsp_o`, `io1_req_i`, `io1_rsp_o` | Two AXI4 slaves, 256-bit data, 4-bit IDs |
| Registers | `apb_req_i`, `apb_rsp_o`, `irq_o` | APB4 completer (12-bit address, 32-bit data) and a level interrupt |
| Way power | `way_power_off_o`, `way_power_good_i` | Power switch request and power-good of each filter way |

`dhn_slice` takes the configuration struct `CFG` (`dhn_pkg::dhn_cfg_t`) and the flit, AXI and APB types as parameters. `rtl/dhn_full.f` builds it with `DhnFullCfg` and `rtl/dhn_ptr.f` with `DhnPtrCfg`. The fields of the struct and the two shipped configurations are below.

| Field | Meaning | `DhnFullCfg` | `DhnPtrCfg` |
|---|---|---|---|
| `NumAgents` | Caching agents | 16 | 64 |
| `PointerDir` | Pointer directory format | 0 | 1 |
| `NumSets` | Filter sets | 4,096 | 4,096 |
| `NumWays` | Filter ways | 16 | 16 |
| `NumBanks` | Filter banks | 4 | 4 |
| `NumRegions` | Region registers | 64 | 64 |
| `PocEntries` | POC transaction entries | 64 | 64 |
| `ReqQueueDepth` | Request queue slots | 128 | 128 |
| `CompAckSlots` | CompAck table slots | 64 | 64 |
| `IoReservedEntries` | POC entries kept for the I/O ports | 2 | 2 |
| `BiEntries` | Back-invalidation entries | 8 | 8 |
| `BufLines` | Data buffer lines | 64 | 64 |
| `AgentBufFloor` | Buffer lines that agent requests leave free | 4 | 4 |
| `IoBufMax` | Bursts in flight per I/O port | 8 | 8 |
| `MaxReads` | Memory reads outstanding | 48 | 48 |
| `MaxWrites` | Memory writes outstanding | 16 | 16 |
| `ReqLinkDepth` | REQ receive buffer | 4 | 4 |
| `RspLinkDepth` | RSP receive buffer | 8 | 8 |
| `DatLinkDepth` | DAT receive buffer | 8 | 8 |
| `SnpCredits` | Most SNP credits held | 16 | 16 |
| `RspCredits` | Most RSP-out credits held | 16 | 16 |
| `DatCredits` | Most DAT-out credits held | 16 | 16 |
| `SnpQueueDepth` | Snoop job queue | 8 | 8 |
| `WriteQueueDepth` | Filter write queue per bank | 4 | 4 |

The package also holds `DhnFullPnrCfg`, `DhnFullPnrReducedCfg` and `DhnFullPnrEightWayCfg` for layout at 512 sets, and `DhnFullSmallCfg` and `DhnPtrSmallCfg`, the small sizes of the unit and top-level tests.

## Clocks and reset

The slice has one clock, `clk_i` at 575 MHz (1,739 ps), and one reset. `rst_ni` is asserted asynchronously, must stay low for at least four cycles, and is released through a two-flop synchronizer inside the slice. A reset always resets the whole slice. The filter's init walk then runs for 1,024 cycles at full size, and the first REQ credit and the I/O ready signals come only after it, while APB answers from the third cycle. `way_power_good_i` is asynchronous and synchronized by two flops. `test_en_i` opens every clock gate and passes `rst_ni` straight through the synchronizer for scan, and must be low in operation. The interface specification (Reset) gives the cycle of every first transfer.

## RAM, clock-gate and flop wrappers

Every RAM and clock gate, and every register copy that synthesis must keep apart, sits behind a wrapper. `rtl/common.f` lists the generic models, which simulate and synthesize anywhere, and `rtl/asap7.f` lists the same package and library with the ASAP7 wrappers in their place.

| Wrapper | Generic model | ASAP7 version |
|---|---|---|
| `dhn_sram_1p` | `rtl/common/dhn_sram_1p.sv`, one port, read data in the next cycle, a write returns the old word | `rtl/asap7/dhn_sram_1p.sv`, flops up to 4,096 bits, above that tiled from the fakeram macro of least area |
| `dhn_sram_1r1w` | `rtl/common/dhn_sram_1r1w.sv`, one read and one masked write port, read data in the next cycle, and a read of the word being written returns the old word | `rtl/asap7/dhn_sram_1r1w.sv`, flops up to 4,096 bits, above that tiled from fakeregfile macros with the mask spread onto their bit mask |
| `dhn_clock_gate` | `rtl/common/dhn_clock_gate.sv`, latch and AND gate | `rtl/asap7/dhn_clock_gate.sv`, the platform's `ICGx1_ASAP7_75t_R` cell |
| `dhn_keep_flop` | `rtl/common/dhn_keep_flop.sv`, a register cleared by reset | `rtl/asap7/dhn_keep_flop.sv`, one `DFFASRHQNx1_ASAP7_75t_R` cell a bit, which Yosys never merges with an identical copy |

The reset synchronizer (`dhn_reset_sync`) and the level synchronizer (`dhn_sync`) are generic flops in both lists. To move the slice to another process, we write the four wrappers again for that process's memory compiler, clock-gate cell and flop, with the same ports and the read and write behaviour of the generic models, and list them in a file list like `rtl/asap7.f`. The flow configuration must then name the new macros' LEF and Liberty files, as `syn/config.mk` does for ASAP7. The unit tests `common_sram_asap7` and `common_clock_reset_asap7` run the wrapper testbenches against our models of the ASAP7 macros, and the same testbenches can check a new version.

## Register header

`sw/dhn_regs.h` is a C header for software that drives the APB registers. It gives the byte offset of every register, the shift and mask of every field, the ID value and the reset values of the way, watermark, clock-gate and revisit registers, the request class and event counter numbers, and two macros (`DHN_FIELD`, `DHN_GET`) that pack and extract fields. It needs only `<stdint.h>`. Software includes it and adds the offsets to the base address at which the integrator places the slice's 4 KiB register space. The register map itself is in the interface specification (Registers).

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, GNU make, Python 3, a C++ compiler and ccache. `make model` needs the Debian package rumur, and the ASAP7 targets need the OpenROAD flow with its ASAP7 platform in `$FLOW_HOME`. CI runs `.ci/run`, which runs the six steps below at `-j` set to the number of cores and prints each step's wall and CPU time.

```
make -j8 lint
make -j8 test COVERAGE=1
make -j8 elab
make -j8 mutants COVERAGE=1
make -j8 formal
make coverage COVERAGE=1
```

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on each build, the common library and the ASAP7 wrappers, with every waiver and its reason in `rtl/lint/` | yes |
| `make test` | Every unit and top-level test with assertions on, from random initial state on fixed seeds, ending with `N passed, N failed` | yes |
| `make elab` | Yosys elaboration of each build, failing on an unintended latch, a combinational loop or an undriven or multiply driven net | yes |
| `make mutants` | The rows of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test | yes |
| `make formal` | SymbiYosys proofs of the common library, SECDED, the region filter, the buffer, the POC line chains, the ingress grants and the atomics ALU | yes |
| `make coverage` | Line, branch, cover-point and covergroup coverage against 90% | yes |
| `make measure` | The target measurements at the shipped sizes | no |
| `make regress` | The random top-level tests on 20 seeds | no |
| `make model` | The protocol models in rumur | no |
| `make synth` | ASAP7 synthesis and slow-corner timing of each unit and of the slice | no |
| `make pnr` | ASAP7 layout of each unit at 512 sets, four of them at reduced sizes, followed by `make gate` | no |
| `make gate` | Gate-level runs of the small Full-map netlist | no |

`make help` lists them. A single test runs as `make test-<name>` (on `SEED=1` unless given), a single mutant row as `make mutant-<row>` (`make mutant-m09`), and a test is added by listing it in the `Makefile.inc` beside its testbench. A test passes when its simulation exits cleanly and its last summary line reads `N passed, 0 failed` with N above zero. The verification document describes each target, what it leaves out, and the build settings that keep CI within its time (Build time).

The runs below were made on clean clones of main on an 8-core Linux virtual machine with 24 GB, with an empty HOME. The first column is commit 2a73e2d, on a machine that ran nothing else, and every step passed. The other two are earlier trees, before the direct read at F5, the composed port budgets and the registered unit outputs. The idle 8-core run had the machine to itself, on commit 1655dc7, and every step passed. The 2-core run was pinned to cores 0 and 1 while other work ran on the other six, on commit ca4505a. Every test, mutant row and proof passed there, and its coverage step failed on one bin (AtomicAdd on a coarse Pointer entry) that `top_ptr_coarse_ops` has reached since.

| Step | Commit 2a73e2d, 8 cores, idle | Earlier tree, 8 cores, idle | Earlier tree, 2 cores |
|---|---|---|---|
| lint | 19 s (38 CPU s) | 22 s (49 CPU s) | 33 s (66 CPU s) |
| test | 840 s (4,790 CPU s) | 1,054 s (5,952 CPU s) | 3,203 s (6,344 CPU s) |
| elab | 33 s (71 CPU s) | 47 s (108 CPU s) | 51 s (96 CPU s) |
| mutants | 265 s (1,645 CPU s) | 280 s (2,170 CPU s) | 773 s (1,536 CPU s) |
| formal | 81 s (183 CPU s) | 35 s (102 CPU s) | 40 s (78 CPU s) |
| coverage | 8 s | 10 s | 7 s |
| total | 1,251 s | 1,453 s | 4,114 s |

## Measured results

The `make measure` runs and the short forms of `make test` below were run at commit 3853922. A figure from another tree names its commit.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Accept to ARVALID, region miss | at most 6 cycles | 5 cycles at the shipped sizes of both builds (ReadShared, ReadUnique), and 5 in both small builds for these, every atomic and a CleanUnique served as ReadUnique | `make measure`, tests `measure_latency_full`, `measure_latency_ptr`, and `make test`, tests `top_full_latency`, `top_ptr_latency`, `top_full_latency_atomic`, `top_ptr_latency_atomic`, `top_full_latency_clean_unique`, `top_ptr_latency_clean_unique` |
| Accept to ARVALID, lookup with no snoop | at most 9 cycles | 9 cycles at the shipped sizes of both builds (ReadShared on S and on I, ReadUnique on I), and 9 in both small builds for these, every atomic on I and a CleanUnique served as ReadUnique on I | as above |
| Read bandwidth, 100-cycle memory, 10% backpressure | at least 0.45 lines a cycle | 0.451 at 8 requests per agent with aligned buffers, 0.452 staggered, 0.451 at 16 aligned | `make measure`, tests `measure_bandwidth_aligned_8`, `_staggered_8`, `_aligned_16` |
| Read bandwidth, other Full-map runs | reported | 0.451 in the fill phases of the three runs above and in the fill run, and 0.451 in the short form. 0.392 at 4 per agent, aligned and staggered, and 0.450 with the slice's own credit returns withheld on 10% of cycles, which is its ceiling | `make measure`, tests `measure_bandwidth_aligned_4`, `_staggered_4`, `_fill`, `_credit_stall`, and `make test`, test `top_full_bandwidth_short` |
| Read bandwidth, Pointer, 64 agents, 100-cycle memory, 10% backpressure | at least 0.45 lines a cycle at 2 and 4 requests per agent | 0.451 at 2 per agent and 0.451 at 4 per agent, aligned, and 0.451 in the short form at 2 per agent | `make measure`, tests `measure_bandwidth_ptr_2`, `_ptr_4`, and `make test`, test `top_ptr_bandwidth_short` |
| Read bandwidth, Pointer, 64 agents at 8 | reported | 0.200, bound by retries on RSP-out (Known issues), and 0.451 in its fill phase | `make measure`, test `measure_bandwidth_ptr` |
| Most filter ways used in any set, streaming | reported | 9 of 16 (mean 7.97) with aligned buffers, 10 staggered, and 12 (mean 7.97) in Pointer with 64 aligned streams (Known issues) | `make measure`, tests `measure_bandwidth_aligned_8`, `_staggered_8`, `measure_bandwidth_ptr_2` |
| Tag reads avoided, private streaming, 64 registers (requests whose first lookup read no wide way) | at least 70% | 57.1% with contiguous buffers, 57.1% with buffers 512 MiB apart and 51.4% as 4 KiB pages in Full-map, and 57.1%, 57.1% and 51.2% in Pointer. The target is missed (Known issues) | `make measure`, tests `measure_filter_r64`, `measure_filter_ptr_contiguous`, `_apart`, `_pages` |
| Requests that read neither array, private streaming, 64 registers | reported | 0.0% in every placement of both builds, from the same runs | as above |
| Tag-array bits avoided, private streaming, 64 registers | reported beside the target, not the target | 85.2%, 85.2% and 84.2% in Full-map, and 87.6%, 87.6% and 86.6% in Pointer, from the same runs | as above |
| Tag reads avoided, short forms | at least 70% | 75.0% contiguous and 75.0% apart, which pass, and 69.3% as pages, which fails (Known issues). Each agent streams only 3,072 lines, so a quarter of the requests are Evicts against 43% over a whole buffer, and a pass here does not mean that the target is met | `make test`, tests `top_full_tags_contiguous`, `_apart`, `_pages` |
| Tag reads avoided, all workloads | reported at 16, 32 and 64 registers | With 64 registers 6.2% of requests read no wide way on producer-consumer and 5.0% on the read-mostly table (bits avoided 82.0% on both). The figures at 16 and 32 registers, the bit figures and the region misses are in the microarchitecture document (Filtering as measured) | `make measure`, tests `measure_filter_r16`, `_r32`, `_r64` |
| Snoops to non-holders, Full-map | 0 outside error broadcasts | 0 of 18,805 snoops. Every passing Full-map top-level test checks the same | `make measure`, test `measure_accuracy_full`, and `make test`, test `top_full_accuracy` |
| Snoops to non-holders, Pointer | reported | 20,174 of 140,923 snoops (14.3%) | `make measure`, test `measure_accuracy_ptr` |
| Line rate of one I/O port, 100-cycle memory | reported | 0.061 lines a cycle for reads and 0.060 for writes, bounded by the eight bursts a port may hold | `make measure`, test `measure_io_rate` |
| Line and branch coverage | at least 90% each, every cover point and bin | 97.2% of line points and 99.2% of branch points, all five cover points and all 553 reachable covergroup bins | `make coverage` in the CI run of commit 2a73e2d |
| Mutants | 30 one-line faults, at most two waived | 73 rows: 66 killed, 6 proved equivalent and m58 waived | `make mutants` in the CI run of commit 2a73e2d |
| Formal proofs | every proof passes | all 15 tasks of `dv/formal/proofs.sby` pass, the `atomic`, `poc` and `ingress` proofs bounded at depths 11, 10 and 16 | `make formal` in the CI run of commit 2a73e2d |
| Lint, test and elab time | about 10 minutes | 892 s on 8 idle cores at commit 2a73e2d, which misses (Known issues) | `.ci/run` |
| CI time, all six steps | half an hour | 1,251 s on 8 idle cores at commit 2a73e2d, and 1,453 s on 8 idle cores at commit 1655dc7 and 4,114 s on 2 at commit ca4505a | `.ci/run` |
| Seed sweep | every run passes | 379 of 380 runs passed on earlier trees, and the failure was a reference model fault, now fixed and kept as `top_full_reset_traffic_seed18`. The verification document (Seed sweep) names the commits | `make regress` |
| Protocol models | every run passes | all twelve runs pass, and each of the thirteen counterexamples returns when its fix is removed | `make model`, `make -C model counterexamples` |
| Gate-level runs | every check passes | both top-level tests on seeds 1 to 4 and the reset check from X pass at commit 5fca6fd | `make gate` |

## Synthesis and layout

`make synth` synthesizes and times every unit at full size in both builds against its composed port budgets, and then the whole slice in both builds. It fails on a missing or unparsed report or on any negative setup slack. `make pnr` lays out every unit, one at a time, and then runs `make gate`. It fails when a unit is not routed, is left with a DRC violation or has negative setup or hold slack at either corner, and when a gate-level run fails. Both run for hours. The reported `make synth` took about 2.4 hours, and each layout below took from under half an hour to over two hours on a shared 8-core machine. Per-unit settings in `syn/syn.mk` change only the floorplan and flow: the region filter and the POC keep half of each routing layer from the global router (`PNR_ROUTE_ADJUST_<unit>`), without which their detailed routing had not converged, and the data buffer repairs hold 5 ps past zero.

Units are laid out at 512 sets. Four units stay past 40,000 cells at that size, so `make pnr` lays them out at a reduced size from the same configuration struct and SDC (`PNR_CFG_<unit>` in `syn/syn.mk`), and `make synth` times their full size. The reduced sizes keep every path of the unit and shrink only the number of entries, registers, lines or ways.

| Unit | Layout configuration | Reduced to | Cells at full size | Cells at layout size |
|---|---|---|---|---|
| `dhn_poc` | `DhnFullPnrReducedCfg` | 8 entries, 8 CompAck slots, 32 buffer lines, 24 reads and 8 writes | 206,796 | 34,822 |
| `dhn_mem_master` | `DhnFullPnrReducedCfg` | 32 buffer lines, 24 reads and 8 writes outstanding | 56,078 | 37,503 |
| `dhn_region_filter` | `DhnFullPnrReducedCfg` | 16 region registers | 97,275 | 20,412 |
| `dhn_sf_pipe` | `DhnFullPnrEightWayCfg` | 8 ways | 112,569 | 46,088 |

The cell counts come from synthesis in Full-map, and the implementation document (Synthesis and layout, Layout) gives the commit of each. The rows below are the layout figures, each with the commit it ran on. Every unit's RTL and constraints are unchanged since its row was laid out, and the memory master and the filter pipeline have no finished layout of their present RTL.

| Unit | Configuration | Cells | Routing, DRC | Setup WC, BC (ps) | Hold WC, BC (ps) | Run |
|---|---|---|---|---|---|---|
| `dhn_ingress` | `DhnFullPnrCfg` | 4,349 and 4 macros | every net, no violation | +19, +145 | +38, +18 | commit 72257d2, 5.4 GB peak |
| `dhn_region_filter` | `DhnFullPnrReducedCfg` | 30,002 | every net, no violation | -1, +128 | +44, +26 | commit c73993d, 12.1 GB peak |
| `dhn_sf_pipe` | `DhnFullPnrEightWayCfg` | 46,088 and 68 macros at synthesis, commit 5633763 | not finished |  |  | commit 367444e with half of each layer kept from the global router, which ended after two hours with 3,048 overflows |
| `dhn_victim_bi` | `DhnFullPnrCfg` | 11,625 | every net, no violation | +37, +163 | +33, +15 | commit 5ac2a04, 5.2 GB peak, with setup repaired 20 ps past zero |
| `dhn_poc` | `DhnFullPnrReducedCfg` | 37,885 | every net, 2 violations | +47, +166 | +18, +17 | commit 2f14cfd, 12.1 GB peak |
| `dhn_snoop` | `DhnFullPnrCfg` | 22,606 | every net, no violation | +23, +103 | +31, +18 | commit a8b3e7b, 8.2 GB peak |
| `dhn_mem_master` | `DhnFullPnrReducedCfg` | 37,503 at synthesis | not finished |  |  | commit c73993d, stopped at 70% of the first detailed-routing iteration with 4,724 violations, when memory ran short beside the POC's layout |
| `dhn_atomic_alu` | `DhnFullPnrCfg` | 10,454 | every net, no violation | +18, +173 | +41, +19 | commit 786d4aa, 3.9 GB peak |
| `dhn_io_port` | `DhnFullPnrCfg` | 17,818 | every net, no violation | +1, +166 | +47, +10 | commit 0d32c5e, 6.5 GB peak |
| `dhn_data_buffer` | `DhnFullPnrCfg` | 7,294 and 8 macros | every net, no violation | -10, +51 | +5, +3 | commit 8d13cc0, 3.9 GB peak, hold repaired 5 ps past zero |
| `dhn_dat_egress` | `DhnFullPnrCfg` | 6,371 | every net, no violation | +38, +112 | +46, +18 | commit 08f2b57, 2.7 GB peak |
| `dhn_pm` | `DhnFullPnrCfg` | 32,426 | every net, no violation | +11, +92 | +31, +14 | commit 73e9020, 10.5 GB peak |

Seven units meet every condition of `make pnr`: the ingress, the BI tracker, the snoop engine, the ALU, the I/O port, the DAT egress and power and maintenance. The POC meets timing but ends detailed routing with two spacing violations at its `clk_i` pin, the region filter misses setup by 1 ps, and the data buffer misses setup by 10 ps. The memory master and the filter pipeline have no finished layout, so `make pnr` fails (Known issues). `make gate`, which `make pnr` runs last, passed at commit 5fca6fd and has not been run since the POC's keep mask and the data buffer's read select were changed.

Every unit meets its composed port budgets in both builds at full size, each at the commit that the implementation document gives (Synthesis and layout, Results), with the thinnest margins in the pipeline (+15 ps Full-map, +12 ps Pointer). A plain `make synth` has not been run on the present tree. The whole slice was last synthesized at commit 40e7dac, where it met the clock in both builds (Full-map +88 ps, Pointer +79 ps, no failing endpoint), before five units were changed for their budgets, two of them again for their layouts.

## Known issues

Tests named here are in `dv/known_issues.txt`. They run in `make test` or `make measure` and are reported, but do not fail the target.

| Issue | Failing tests | Reason |
|---|---|---|
| The tag-read target is missed on private streaming | `measure_filter_r64`, `measure_filter_ptr_contiguous`, `measure_filter_ptr_apart`, `measure_filter_ptr_pages`, `top_full_tags_pages` | With 64 region registers 57.1% of the requests read no wide way with contiguous buffers and with buffers 512 MiB apart, in both builds, and 51.4% (Full-map) and 51.2% (Pointer) as 4 KiB pages, against 70%. In the contiguous and apart runs every ReadShared read no wide way and every Evict read the wide way of its line. Once an agent's 2,048-line cache is full, every read brings an Evict, so a buffer of 8,192 lines gives 8,192 reads and 6,144 Evicts, and 57.1% is the most these runs can reach. No request read neither array, although the testbench saw 122 to 212 region misses in each run of about 229,000 requests, because a read that misses the registers still reads the narrow word to allocate its entry. As 4 KiB pages, 10.4% (Full-map) and 10.5% (Pointer) of the reads also read a wide way, through a partial-tag match or a victim. The short forms `top_full_tags_contiguous` and `_apart` reach 75.0% and pass only because their streams are shorter. NO_WIDE counts a request by its first lookup, so a request whose later lookup, after a sleep or replay, reads a wide way still counts as avoided, which can only raise the figure. |
| Eleven of the twelve hand-off tests also pass without the hand-off | none | Built with the RTL from before the read hand-off, only `top_full_handoff_entries_free` failed. The other eleven check that requests, walks, victims, resets and errors keep the line order around an owed CompAck, which the earlier design kept too, so they guard the hand-off against ordering faults but do not show that it takes place. |
| `make pnr` fails | none | Seven units meet every condition of `make pnr` (Synthesis and layout). The POC is routed at commit 2f14cfd and meets setup and hold at both corners, but detailed routing ends with two metal-5 spacing violations at the die edge between the `clk_i` pin and the `result_i[76]` and `result_i[77]` pins beside it, placed one track apart. The region filter is routed cleanly at commit c73993d but misses setup by 1 ps at the slow corner, on 20 gates from `dec_index_i` to the `choice_o` register. The data buffer is routed cleanly at commit 8d13cc0 but misses setup by 10 ps at the slow corner, from a macro's read data to `rd_data_o`, after the macro's 218 ps clock-to-output. The memory master was stopped at 70% of its first detailed-routing iteration (4,724 violations) when memory ran short beside the POC's layout. The filter pipeline's global routing ended with 3,048 overflows when half of each layer was kept from it, and it has not been run with the platform's quarter on its present RTL. |
| The whole slice has not been synthesized on the present RTL | none | `make synth-dhn_slice` last ran at commit 40e7dac, where both builds met the clock with no failing endpoint. Since then the POC, the pipeline, the data buffer, the DAT egress and the memory master were changed so that each meets its own port budgets, and the POC and the data buffer again for their layouts, and a plain `make synth` has not been run on the present tree. Outputs that still depend on an input of the same cycle, so that a path through them crosses two unit boundaries, are listed in the implementation document (Paths through two boundaries). |
| A victim may wait a cycle with one BI entry free | none | The BI tracker registers `bi_free_o`, and the pipeline registers it again, so the flag must promise room two cycles ahead. It is set with two free entries, or with one while it is low, counting entries that complete in the next cycle. With exactly one free entry and none completing it therefore alternates, and a victim can wait a cycle that it did not wait before. No test measures how often. |
| The F5 read is taken only on every other cycle | none | The memory master takes a read from F5 only when no F5 read was taken in the previous cycle, because the picked-ahead buffer line and the F5 CompAck slot reload at the edge after a take. The second of two lookup reads in consecutive cycles therefore reads through its entry. The bandwidth runs meet the target (Measured results). |
| Pointer read bandwidth collapses into retries at 8 requests per agent | none (`measure_bandwidth_ptr` reports the figure and passes) | 64 agents at 8 requests put up to 512 requests in flight against about 254 places in the slice (62 agent POC entries, 128 queue slots and 64 CompAck slots). Once the caches are full, more credit grants are owed than there are free places, so in steady state every request is retried once although the queue holds 0.4 requests on average. Each line then costs five RSP-out flits (a RetryAck and a PCrdGrant for the read and for its Evict, and the Evict's Comp), and RSP-out carries one flit a cycle, so the run cannot pass 0.2 lines a cycle. It measures 0.200 with RSP-out busy on every cycle. The Pointer target is set at 2 and 4 per agent, which carry the same requests in flight as Full-map at 8 and 16 and meet it, so this is no target miss. Every check of the run passed and the longest request took 670 cycles, so it is neither a hang nor a data fault. |
| 64 aligned streams fill the Pointer sets unevenly | none | In the Pointer bandwidth runs the agents hold 7.97 lines a set, but 1,537 sets hold 12 and 1,566 hold 4, against at most 9 or 10 with 16 Full-map streams. No set passes 12 of the 16 ways, so no allocation takes a victim with every way on, but with four or more ways drained the fullest sets would take victims at that occupancy. No test measures it. |
| A way that victims brought back stays on while occupancy holds | none | Once automatic mode has enabled a way for victims, its floor holds until OCCUPANCY falls NumSets entries below its value at that enable (interface specification, Way power). A load whose set conflicts ease while its occupancy stays the same keeps the extra way powered. That costs power and nothing else, and clearing and setting CTRL.AUTO_WAYS drops the floor. No test measures how long such a way stays on. |
| Lint, test and elab take about 15 minutes on 8 cores | none | The three steps took 892 s at commit 2a73e2d on an idle 8-core machine, against an aim of about ten minutes. The whole CI took 1,251 s there and meets its half hour. Most of the test step is the compile of the five top-level builds (the two small ones, the 64-agent Pointer one and the two shipped ones for the short bandwidth runs) and the two `io_write_bi` runs that follow their builds (verification document, Build time). Cutting further needs fewer or cheaper top-level builds, or a shorter `io_write_bi`. |
| The completion bound is checked against the longest answers seen so far | none | The testbench checks every request against the specification's completion bound with Lm, Ls and Lc taken as the longest times seen up to that request's completion, while the specification takes them over the whole run. A request that completes just after a long hold of CompAcks or WbData ends can therefore be reported before the held answers are counted. That is a false failure and never a missed one. `top_full_reset_queue` showed it once, before its queue fills started from empty caches. |
| The reference model lets Evicts and WriteBackFulls change their place in the line order | none | The model checks that agent requests of one line are served in the order of their REQ flits, except Evicts and WriteBackFulls, whose Comp I it cannot place exactly. A slice that served a later request ahead of an accepted Evict or WriteBackFull would pass the random tests. `leaving_first` checks that order at the ports for the cases it builds, and passes on both small builds. |
| The reference model accepts a broadcast for any request once a wide double-bit error has been injected | none | After an uncorrectable wide injection the model accepts either the normal flow or the damaged-entry broadcast for every later request until the next reset, because it does not track which lines share a partial tag with the damaged way. A broadcast of a line that does not share one would pass the ECC tests. |
| The tests of the slice timing review pass without the direct read | none | `dr23_direct_stream`, `dr24_region_miss`, `dr25_ar_stall` and `dr26_victim_pair` pass on the RTL in which the POC sends every memory read, which keeps the same rules, so they check the pipeline's direct read and the memory master's credited queue once those are in, but do not show that reads take that path. |
| A data-buffer line that never comes back is not detected | none | The interface specification exposes no free count of the data buffer. `dr24_region_miss` prints the lines that hold read data while every DAT input is held, before and after its I/O reads, but that figure depends on the POC entries and CompAck slots that delivered reads keep and varies by one or two lines between seeds (11 to 13 in Full-map, 10 to 11 in Pointer), so it is not checked. A lost line shows only as lower throughput. |
| Hold across unit boundaries is not shown for the slice's own logic or the BI clock | none | Every unit is laid out with inputs counted from 20 ps and outputs held for 40 ps after its reference pin, which compose under 20 ps of skew between units (implementation document, Constraints). The logic in `dhn_slice` outside the units (the reset synchronizer, the link registers and the ALU's clock gate) has no layout or timing run of its own, and the BI tracker is clocked through the clock gate in power and maintenance (`bi_clk_o`), whose delay no run balances against the other units. No slice-level clock tree has been built to show the 20 ps. |
| The kept seeds may no longer replay their cases | none | `top_full_mix_seed1`, `top_full_reset_traffic_seed17` and `_seed18`, `top_full_io_order_seed17` and `top_ptr_mix_seed3` were kept for faults that they once found. The testbench's ideal power switch and test-enable control changed the random stream of every fixed seed (`mix_seed1` now runs 102,256 checks against 101,610 before), so these tests still pass but may no longer build the case they were kept for. |
| A failed partial I/O write has no top-level test | none | The interface specification gives the line's address as the logged address of every failed read or write, a partial I/O write included, and says that the slice does not retry a failed write. `bi_write_err` and `atomic_err` make only full-line writes fail. The power and maintenance unit test checks that the address registers read the line with bits [5:0] 0, so for a partial write the logged address follows from the log's format, not from a run. |
| Nine tests of the testbench top have no make target | none | `dhn_tb_top` holds `random`, `reset_mid_traffic`, `io_tieoff`, `apb_basic`, `latency`, `mem_errors`, `private_streaming`, `producer_consumer` and `read_mostly`, which no `Makefile.inc` lists, so `make test` never runs them. Their checks, such as the logged address of a failed read in `mem_errors`, are therefore not part of any result here. |
| The pipeline and POC unit testbenches share authors with their RTL | none | Their reference models were written by the unit designers, so they are not independent checks. The top-level reference model checks both units independently, and the ALU has a second unit test, `atomic_spec`, written from the interface specification. |

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, with the file lists `dhn_full.f`, `dhn_ptr.f`, `common.f` and `asap7.f` |
| `rtl/common/` | SECDED, FIFO, round-robin arbiter, link credit endpoints, RAM, clock-gate and synchronizer wrappers |
| `rtl/asap7/` | ASAP7 versions of the RAM, clock-gate and flop wrappers |
| `dv/` | Unit testbenches (`dv/unit`), top-level tests (`dv/tests`, with the test cases in `dv/tests/cases`), the reference model, checkers, coverage, proofs, mutants, gate-level shell and our models of the ASAP7 macros |
| `doc/` | Specification in reStructuredText |
| `model/` | Protocol models for rumur |
| `syn/` | Flow configuration, SDC and timing scripts for the OpenROAD flow |
| `sw/` | Register header |
