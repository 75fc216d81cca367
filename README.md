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

## Measured results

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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, GNU make and a C++ compiler, and for `make model` the Debian package rumur. The ASAP7 checks read the platform's Liberty files from the OpenROAD flow in `$FLOW_HOME`.

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on each build and on the common library. Every waiver is in `rtl/lint/` with its reason. `make test` builds and runs every unit and top-level test with assertions on and ends with a line `N passed, N failed`. `make elab` elaborates each build in Yosys and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net. The one intended latch is in the clock gate model. `make model` runs the protocol models and is not part of CI.

A test is added by listing it in a `Makefile.inc` beside its testbench (in `dv/unit/<unit>/` or `dv/tests/`). The variables are described at the top of the Makefile. A test passes when its simulation exits cleanly and its last summary line reads `N passed, 0 failed` with N above zero. Tests run from random initial state on a fixed seed (`SEED=1` by default).
