=====================
Synthesis and layout
=====================

The slice is implemented on ASAP7 with the stock OpenROAD flow
(OpenROAD-flow-scripts), which lives outside the repository and is found
through ``$FLOW_HOME``. What is ours sits in ``syn/``: one flow configuration
(``config.mk``), one SDC (``constraint.sdc``), the make fragment ``syn.mk``
that the Makefile includes, and two short OpenSTA scripts, ``sta.tcl`` for
timing after synthesis and ``pnr_check.tcl`` for the sign-off check after
layout. The flow reads the RTL through ``rtl/asap7.f`` in place of
``rtl/common.f``, so arrays over 4,096 bits become fakeram and fakeregfile
macros and the clock gate becomes the platform's ICG cell. The gate-level
runs of a synthesized netlist are in ``dv/gate/``.

Running the flow
================

``make synth`` takes every unit, and then the whole slice (``dhn_slice``),
through the flow's Yosys synthesis (slang front end, ``abc_speed`` mapped at
the 1,739 ps clock) at full size, in both builds, and then times each netlist
with OpenSTA at the slow corner (SS, 0.63 V, 100 C). ``make synth-<unit>``
runs one unit, and ``make synth-dhn_slice`` the slice alone. After
everything has run, ``make synth-summary`` prints one line per unit and
configuration, and the target fails when a netlist is missing or has
negative setup slack. The Full-map slice has about 640,000 cells
(Whole slice), far more than the flow can place and route here, so the
slice is synthesized and timed but never laid out.

``make pnr`` runs each unit at 512 sets (``DhnFullPnrCfg``) through the whole
flow to a routed and reported design, and then checks it: every net routed,
no detailed-route DRC violation, and no negative setup or hold slack at the
slow (WC) or fast (BC) corner with extracted parasitics. Four units stay past
40,000 cells at 512 sets and are laid out at reduced sizes (Layout sizes).
After the layouts it runs ``make gate`` (Gate-level runs), because a release
needs both. ``make pnr-<unit>``
runs one unit, and ``make pnr-summary`` prints one line per unit from the
check summaries (routing, DRC count, the four slacks, cells, macros, area and
power at both corners). It fails when a unit has no summary, a summary lacks
a figure, or a unit misses one of the conditions. Both summary targets read
every line of every summary they list, and fail on a missing key, a repeated
key, a line they cannot parse, a summary of another top or configuration, and
an error line of the layout check, so a truncated summary never passes. None
of this runs in CI.

.. list-table::
   :header-rows: 1
   :widths: 18 26 56

   * - Variable
     - Default
     - Meaning
   * - ``SYN_UNITS``
     - all units and ``dhn_slice``
     - Tops for ``make synth``
   * - ``SYN_CFGS``
     - ``DhnFullCfg DhnPtrCfg``
     - Configurations from ``dhn_pkg`` for ``make synth``
   * - ``PNR_UNITS``
     - all units
     - Units for ``make pnr``
   * - ``PNR_CFG``
     - ``DhnFullPnrCfg``
     - Configuration for ``make pnr``
   * - ``PNR_CFG_<unit>``
     - ``DhnFullPnrReducedCfg`` for ``dhn_poc``, ``dhn_mem_master`` and
       ``dhn_region_filter``, and ``DhnFullPnrEightWayCfg`` for ``dhn_sf_pipe``
     - Configuration of one unit for ``make pnr``, in place of ``PNR_CFG``
   * - ``NUM_CORES``
     - 4
     - Threads given to OpenROAD

Each unit works in ``build/syn/<unit>/`` or ``build/pnr/<unit>/``, with the
flow's own ``logs``, ``reports`` and ``results`` folders there. Our reports go
to a folder named after the configuration beside them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``summary.txt``
     - Cells, flops, macros, area, worst slack of each path group and of the
       unit, with start, end and logic levels
   * - ``setup_paths.rpt``
     - The five worst paths of each group in full
   * - ``setup_ends.rpt``
     - The worst endpoints of each group
   * - ``ports.rpt``
     - Worst slack through each port, by bus
   * - ``check_setup.rpt``
     - Unclocked registers, ports without delays and loops (empty when
       clean)
   * - ``failing_paths.rpt``
     - Every endpoint with negative setup slack, with its worst path's slack,
       logic levels, start and end, and the instance (``u_*``) that each end
       sits in
   * - ``failing_cross_unit.rpt``
     - The same for paths that start in one instance and end in another,
       which in the slice are the paths between units
   * - ``worst_paths.rpt``
     - The 20 worst endpoints, in the same form
   * - ``cross_unit_paths.rpt``
     - The 50 worst endpoints whose worst path crosses units, failing or
       not, taken from the 20,000 worst endpoints
   * - ``WC_setup.rpt``, ``WC_power.rpt`` and the like
     - After layout, the worst paths and the power at each corner

``build/syn/summary.txt`` holds one line per unit and configuration, and
``build/pnr/summary.txt`` the table of ``make pnr-summary``.

A unit's top module is found by name under ``rtl/*/``, and its file list is
the ``.f`` file named after its folder (``rtl/pm/pm.f`` for ``dhn_pm``).

Constraints
===========

Every unit and the slice share one SDC. Each connection between two units
shares one period between the sender, the wire and the receiver, and the
three shares add up to at most a clock, so units that meet their own budgets
also meet the slice's clock across their ports. By default an output is
registered: the sender keeps 15% of the period (261 ps) for a flop's
clock-to-output and a little fan-out, the wire gets 10% (174 ps), and the
receiver sees its inputs at 25%. A connection whose sender is combinational
is listed in ``syn/port_splits.tcl`` with a sender and a receiver share, and
the SDC gives the sender an output delay of the period less its share and
the receiver an input delay of the period less its share. A port in several
rows takes the smallest share of its own side, so an output leaves in time
for its tightest receiver and an input is timed from its latest sender. The
SDC stops with an error when a row leaves the wire less than its 10% or
names a port that the unit lacks. A combinational path crosses at most one
unit boundary, so a chain through three units, or a round trip out of a unit
and back, is registered once. ``make sta-<unit>`` times an existing netlist
against the present constraints, because synthesis reads only the clock
period.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk_i``
     - 1,739 ps
     - 575 MHz
   * - Maximum input delay
     - 435 ps, or the period less the receiver's share of a split
     - A registered sender (15%) and the wire (10%)
   * - Maximum output delay
     - 1,478 ps, or the period less the sender's share of a split
     - An output leaves its flop within 15% of the period
   * - Minimum input delay
     - 20 ps
     - Hold that every receiver may count on after its own clock edge
   * - Minimum output delay
     - -40 ps
     - The receiver's 20 ps and 20 ps of clock skew between two units
   * - Reference of every port delay
     - Clock pin of one of the unit's flops
     - The flop across the port hangs off the same clock tree
   * - Input driver and output load
     - ``BUFx2``, 2.3 fF
     - About four gate inputs
   * - Case analysis ``test_en_i`` = 0
     -
     - Scan mode opens the clock gates and bypasses the reset synchronizer,
       and it is tied low in operation
   * - False path from ``way_power_good_i``
     -
     - The power switches answer asynchronously, and ``dhn_sync`` samples
       them

The port delays count from the clock pin of one of our own flops (the first
register that OpenSTA lists), not from the clock port. Before clock tree
synthesis the clock is ideal, so this changes nothing. After it, the
reference pin sits one insertion delay (140 to 160 ps at the fast corner in
the memory master) after the clock port, and so does the flop in the
neighbouring unit that launches or captures the data. Counted from the clock
port, every input would have needed that much hold padding. The first layout
of ``dhn_mem_master`` stopped in clock tree synthesis for that reason,
with 3,225 inputs to flops short of hold by up to 178 ps after 4,178 hold
buffers, when the repair hit its buffer limit. With the reference pin the
same placement has no hold violation after clock tree synthesis.

The hold budgets compose across a boundary. A sender must show that its
output holds for 40 ps after its own clock edge, and its receiver counts on
only 20 ps after its own. A flop's clock-to-output time at the fast corner
(32 ps for ``DFFHQNx1``) does not reach 40 ps alone, so the flow pads the
outputs that need it. The 20 ps between the two is the allowance for the
clock skew between two units. Each unit's run times its own flops against
its reference pin, so the allowance applies between reference pins. At both
corners the slice's clock tree must place the reference pin of a receiving
unit at most 20 ps later than that of the unit that sends to it. Because
data also flows the other way, the skew must stay within 20 ps in both
directions, and a receiver clocked up to 20 ps early takes its setup loss out
of the wire's 174 ps. A unit that meets hold at both corners with these
budgets then meets it at the slice under that skew.

The slice's own ports keep the same budgets, counted from the reference pin
of the unit behind each port. The logic in ``dhn_slice`` outside the units
(the reset synchronizer, the link registers and the ALU's clock gate) has no
run of its own, so its hold at the unit boundaries is not shown. The BI
tracker is clocked from the clock gate inside power and maintenance
(``bi_clk_o``), whose delay neither unit's run balances against the other
units, so the tracker's skew to its neighbours is not shown either (Known
issues in the README).

``rst_ni`` keeps the port delays, because inside the slice it comes from the
reset synchronizer's flop. Until placement the reset net is unbuffered (one
net to every flop), so ``sta.tcl`` turns recovery and removal checks off and
times data pins only. The layout flow buffers the reset tree and times it
like any other path.

Connections between units
-------------------------

We listed every connection between the units in ``rtl/top/dhn_slice.sv`` and
classified both of its ends from the units' own netlists, with every input
of the unit set to arrive at the clock edge. An output counts as registered
when no input reaches it in the same cycle and it settles within the default
15%. An input counts as registered directly when it reaches no output and
leaves the receiver at least 85% of the period. ``dhn_poc`` and
``dhn_sf_pipe`` were not synthesized for this table. Their ends were
classified from the port cones of the elaborated RTL (Yosys, stopping at
flops and memories), so any logic between a flop and the port makes it
combinational there.

.. list-table::
   :header-rows: 1
   :widths: 50 16 16

   * - Connections
     - Between units
     - With top-level logic
   * - Registered sender
     - 103
     - 23
   * - Combinational on both sides
     - 58
     - 29
   * - Combinational sender, receiver registers it directly
     - 49
     - 12
   * - Constant (the memory master's write mask)
     - 1
     - 0
   * - All
     - 211
     - 64

Top-level logic means the link receivers and transmitters, the RSP and DAT
arbiters and the DAT-in router, which sit in ``dhn_slice`` and have no run of
their own. A link receiver's valid and a link transmitter's ready are a flop
and one gate, so they keep the default. Every other connection with a
combinational side has a row in ``syn/port_splits.tcl``, 83 between units
and 20 with top-level logic, except the nine whose sender is being
registered (marked below). The three connections between two pieces of
top-level logic have no row, because no unit's constraints would read it.
The pipeline's ``lock_set_o``, ``excl_set_o`` and ``walk_done_set_o``, the
ALU's ``done_valid_o`` and ``done_home_txn_o`` and the POC's ``mem_job_o``
lost their earlier rows, because the RTL drives them straight from flops.

The sender's share is its arrival in its own run, plus 3% and rounded up to
the next 5%, and the receiver gets the rest of the 90%. An output that
depends on an input in the same cycle was timed with that input at its own
row's delay, and its share was raised until the sender met it. Where the
sender is the POC or the pipeline, its share is its earlier row where there
is one, 65% for the POC's F0 pick (``op_o`` and ``op_valid_o``, 1,016 ps in
an earlier run, Results), and otherwise what the receiver's run leaves after
its required time with 3% to spare. The shares of the top-level arbiters
(35%) and of the DAT-in router (20%) are estimates: a registered valid, the
wire and a few gates, and a FIFO's read multiplexer.

In the table, Basis says where the sender's share comes from (its arrival,
an earlier row, an earlier run, an estimate, or what the receiver leaves).
Sender arrival is the latest time at which the output settles, and Receiver
required the latest time at which the input may arrive, in picoseconds after
the clock at the slow corner before placement. Both come from ``ports.rpt``
of ``make sta-<unit> SYN_CFGS=DhnFullCfg`` against this table, on the
netlists of ``make synth-<unit> SYN_CFGS=DhnFullCfg`` at commit ``8e4e02f``.
A required time includes the input's paths to outputs, also those being
registered, which is why ``buf_rd_ready_i`` of the ALU shows 34 ps. The
last two columns are the worst slack of any path through the connection in
``make synth SYN_UNITS=dhn_slice SYN_CFGS=DhnFullCfg`` and
``SYN_CFGS=DhnPtrCfg`` at commit ``8e4e02f``, read with OpenSTA as the worst
pin slack among the receiving unit's loads of the net between the two units.
They have ideal wires, so a connection needs 174 ps there to leave its wire
share. A row being registered has no split and keeps the default (15% and
75%) until its output comes from a flop. Not found marks a net that
synthesis renamed when it flattened a small unit, so it could not be
matched.

.. list-table::
   :header-rows: 1
   :widths: 22 22 8 10 9 9 10 10

   * - Sender
     - Receiver
     - Shares
     - Basis
     - Sender arrival
     - Receiver required
     - Full-map slice
     - Pointer slice
   * - ``dhn_ingress.req_ready_o``
     - ``dhn_link_rx.pop_ready_i``
     - 40 / 50
     - arrival
     - 565
     - top level
     - +982
     - +987
   * - ``dhn_victim_bi.bi_free_o``
     - ``dhn_pm.bi_free_i``
     - 15 / 75
     - being registered
     - 1,352
     - 1,704
     - +723
     - +329
   * - ``dhn_victim_bi.bi_free_o``
     - ``dhn_sf_pipe.bi_free_i``
     - 15 / 75
     - being registered
     - 1,352
     - not run
     - +723
     - +329
   * - ``dhn_sf_pipe.bank_ready_o``
     - ``dhn_poc.bank_ready_i``
     - 45 / 45
     - earlier row
     - not run
     - not run
     - +822
     - +818
   * - ``dhn_victim_bi.mem_job_o``
     - ``dhn_mem_master.bi_job_i``
     - 30 / 60
     - arrival
     - 439
     - -301
     - +466
     - +253
   * - ``dhn_sf_pipe.bi_alloc_o``
     - ``dhn_victim_bi.bi_alloc_i``
     - 75 / 15
     - earlier row
     - not run
     - 1,632
     - +865
     - +806
   * - ``dhn_sf_pipe.bi_alloc_valid_o``
     - ``dhn_pm.bi_alloc_i``
     - 55 / 35
     - earlier row
     - not run
     - 1,598
     - +800
     - +441
   * - ``dhn_sf_pipe.bi_alloc_valid_o``
     - ``dhn_victim_bi.bi_alloc_valid_i``
     - 55 / 35
     - earlier row
     - not run
     - 39
     - +621
     - +242
   * - ``dhn_sf_pipe.bi_wake_o``
     - ``dhn_pm.bi_wake_i``
     - 55 / 35
     - earlier row
     - not run
     - 1,595
     - not found
     - not found
   * - ``dhn_sf_pipe.choose_advance_o``
     - ``dhn_region_filter.choose_advance_i``
     - 35 / 55
     - earlier row
     - not run
     - 1,387
     - +1,088
     - +1,100
   * - ``dhn_sf_pipe.choose_valid_o``
     - ``dhn_region_filter.choose_valid_i``
     - 80 / 10
     - receiver
     - not run
     - 1,678
     - +1,546
     - +1,546
   * - ``dhn_sf_pipe.direct_job_o``
     - ``dhn_mem_master.pipe_job_i``
     - 55 / 35
     - receiver
     - not run
     - 1,202
     - +960
     - +928
   * - ``dhn_sf_pipe.direct_valid_o``
     - ``dhn_mem_master.pipe_job_valid_i``
     - 55 / 35
     - receiver
     - not run
     - 1,232
     - +747
     - +692
   * - ``dhn_sf_pipe.ecc_event_o``
     - ``dhn_pm.ecc_event_i``
     - 40 / 50
     - earlier row
     - not run
     - 1,704
     - +1,201
     - +1,112
   * - ``dhn_sf_pipe.entry_alloc_o``
     - ``dhn_pm.entry_alloc_i``
     - 55 / 35
     - earlier row
     - not run
     - 1,703
     - +961
     - +585
   * - ``dhn_sf_pipe.entry_free_o``
     - ``dhn_pm.entry_free_i``
     - 60 / 30
     - earlier row
     - not run
     - 1,704
     - +863
     - +530
   * - ``dhn_sf_pipe.inject_done_o``
     - ``dhn_pm.inject_done_i``
     - 55 / 35
     - earlier row
     - not run
     - 1,664
     - +728
     - +809
   * - ``dhn_sf_pipe.op_ready_o``
     - ``dhn_poc.op_ready_i``
     - 15 / 75
     - being registered
     - not run
     - not run
     - +283
     - +441
   * - ``dhn_sf_pipe.pipe_event_o``
     - ``dhn_pm.pipe_event_i``
     - 55 / 35
     - earlier row
     - not run
     - 1,589
     - +770
     - +424
   * - ``dhn_sf_pipe.result_o``
     - ``dhn_poc.result_i``
     - 55 / 35
     - earlier row
     - not run
     - not run
     - +698
     - +459
   * - ``dhn_sf_pipe.result_valid_o``
     - ``dhn_poc.result_valid_i``
     - 25 / 65
     - earlier row
     - not run
     - not run
     - +1,324
     - +1,162
   * - ``dhn_sf_pipe.vsel_entries_o``
     - ``dhn_victim_bi.vsel_entries_i``
     - 23 / 67
     - earlier row
     - not run
     - 784
     - +627
     - +72
   * - ``dhn_sf_pipe.vsel_valid_o``
     - ``dhn_victim_bi.vsel_valid_i``
     - 40 / 50
     - earlier row
     - not run
     - 1,522
     - +1,322
     - +1,329
   * - ``dhn_sf_pipe.walk_done_damaged_o``
     - ``dhn_pm.walk_done_damaged_i``
     - 80 / 10
     - receiver
     - not run
     - 1,704
     - +1,529
     - +1,507
   * - ``dhn_sf_pipe.walk_done_held_o``
     - ``dhn_pm.walk_done_held_i``
     - 25 / 65
     - earlier row
     - not run
     - 1,704
     - +1,352
     - +1,293
   * - ``dhn_sf_pipe.walk_done_remaining_o``
     - ``dhn_pm.walk_done_remaining_i``
     - 45 / 45
     - earlier row
     - not run
     - 1,703
     - +1,150
     - +1,120
   * - ``dhn_sf_pipe.walk_done_valid_o``
     - ``dhn_pm.walk_done_valid_i``
     - 25 / 65
     - earlier row
     - not run
     - 1,704
     - +1,427
     - +1,433
   * - ``dhn_sf_pipe.walk_ready_o``
     - ``dhn_pm.walk_ready_i``
     - 15 / 75
     - being registered
     - not run
     - 1,090
     - +418
     - +441
   * - ``dhn_data_buffer.agent_rsv_gnt_o``
     - ``dhn_poc.buf_rsv_gnt_i``
     - 30 / 60
     - arrival
     - 439
     - not run
     - +887
     - +928
   * - ``dhn_data_buffer.agent_rsv_idx_o``
     - ``dhn_poc.buf_rsv_idx_i``
     - 50 / 40
     - arrival
     - 758
     - not run
     - +688
     - +696
   * - ``dhn_data_buffer.bi_rsv_gnt_o``
     - ``dhn_victim_bi.buf_rsv_gnt_i``
     - 60 / 30
     - arrival
     - 905
     - 1,480
     - +870
     - +786
   * - ``dhn_data_buffer.bi_rsv_idx_o``
     - ``dhn_victim_bi.buf_rsv_idx_i``
     - 50 / 40
     - arrival
     - 780
     - 1,653
     - +930
     - +912
   * - ``dhn_data_buffer.rd_data_o``
     - ``dhn_atomic_alu.buf_rd_data_i``
     - 20 / 70
     - arrival
     - 289
     - 1,560
     - +1,288
     - +1,288
   * - ``dhn_data_buffer.rd_data_o``
     - ``dhn_dat_egress.buf_rd_data_i``
     - 20 / 70
     - arrival
     - 289
     - 1,656
     - +1,382
     - +1,382
   * - ``dhn_data_buffer.rd_data_o``
     - ``dhn_io_port.rd_data_i``
     - 20 / 70
     - arrival
     - 289
     - 1,653
     - +1,375
     - +1,375
   * - ``dhn_data_buffer.rd_data_o``
     - ``dhn_mem_master.buf_rd_data_i``
     - 20 / 70
     - arrival
     - 289
     - 1,653
     - +1,376
     - +1,374
   * - ``dhn_data_buffer.rd_ready_o``
     - ``dhn_atomic_alu.buf_rd_ready_i``
     - 70 / 20
     - arrival
     - 1,135
     - 34
     - +82
     - +50
   * - ``dhn_data_buffer.rd_ready_o``
     - ``dhn_dat_egress.buf_rd_ready_i``
     - 70 / 20
     - arrival
     - 1,135
     - 1,534
     - +634
     - +598
   * - ``dhn_data_buffer.rd_ready_o``
     - ``dhn_io_port.rd_ready_i``
     - 70 / 20
     - arrival
     - 1,135
     - 1,428
     - +538
     - +518
   * - ``dhn_data_buffer.rd_ready_o``
     - ``dhn_mem_master.buf_rd_ready_i``
     - 70 / 20
     - arrival
     - 1,135
     - 1,356
     - +634
     - +522
   * - ``dhn_data_buffer.wr_ready_o``
     - ``dhn_atomic_alu.buf_wr_ready_i``
     - 60 / 30
     - arrival
     - 988
     - 1,309
     - +451
     - +467
   * - ``dhn_data_buffer.wr_ready_o``
     - ``dhn_dat_in.buf_wr_ready_i``
     - 60 / 30
     - arrival
     - 988
     - top level
     - +540
     - +519
   * - ``dhn_data_buffer.wr_ready_o``
     - ``dhn_io_port.wr_ready_i``
     - 60 / 30
     - arrival
     - 988
     - 94
     - -674
     - -713
   * - ``dhn_data_buffer.wr_ready_o``
     - ``dhn_mem_master.buf_wr_ready_i``
     - 60 / 30
     - arrival
     - 988
     - 1,360
     - +540
     - +519
   * - ``dhn_mem_master.bi_job_ready_o``
     - ``dhn_victim_bi.mem_job_ready_i``
     - 15 / 75
     - being registered
     - 1,425
     - 1,385
     - +290
     - +317
   * - ``dhn_mem_master.buf_rd_idx_o``
     - ``dhn_data_buffer.rd_idx_i``
     - 30 / 60
     - arrival
     - 389
     - 1,504
     - +1,082
     - +1,082
   * - ``dhn_mem_master.buf_wr_beat_o``
     - ``dhn_data_buffer.wr_beat_i``
     - 20 / 70
     - arrival
     - 292
     - 751
     - -568
     - -522
   * - ``dhn_mem_master.buf_wr_data_o``
     - ``dhn_data_buffer.wr_data_i``
     - 30 / 60
     - arrival
     - 437
     - 1,601
     - +1,129
     - +1,130
   * - ``dhn_mem_master.buf_wr_idx_o``
     - ``dhn_data_buffer.wr_idx_i``
     - 35 / 55
     - arrival
     - 531
     - 1,513
     - +1,104
     - +1,061
   * - ``dhn_mem_master.mem_req_o``
     - ``dhn_pm.mem_read_i``
     - 30 / 60
     - arrival
     - 389
     - 1,678
     - +1,210
     - +1,210
   * - ``dhn_mem_master.mem_req_o``
     - ``dhn_pm.mem_write_i``
     - 30 / 60
     - arrival
     - 389
     - 1,678
     - +1,210
     - +1,210
   * - ``dhn_mem_master.poc_job_ready_o``
     - ``dhn_poc.mem_job_ready_i``
     - 15 / 75
     - being registered
     - 1,005
     - not run
     - +284
     - +84
   * - ``dhn_snoop.bi_job_ready_o``
     - ``dhn_victim_bi.snoop_job_ready_i``
     - 45 / 45
     - arrival
     - 666
     - 1,348
     - +1,013
     - +918
   * - ``dhn_snoop.poc_job_ready_o``
     - ``dhn_poc.snoop_job_ready_i``
     - 35 / 55
     - arrival
     - 541
     - not run
     - +1,151
     - +1,108
   * - ``dhn_snoop.snp_flit_o``
     - ``dhn_link_tx.send_data_i``
     - 30 / 60
     - arrival
     - 418
     - top level
     - +1,294
     - +1,288
   * - ``dhn_atomic_alu.buf_rd_beat_o``
     - ``dhn_data_buffer.rd_beat_i``
     - 30 / 60
     - arrival
     - 472
     - 1,015
     - +378
     - +380
   * - ``dhn_atomic_alu.buf_rd_idx_o``
     - ``dhn_data_buffer.rd_idx_i``
     - 30 / 60
     - arrival
     - 472
     - 1,504
     - +1,156
     - +1,156
   * - ``dhn_atomic_alu.buf_rd_valid_o``
     - ``dhn_data_buffer.rd_valid_i``
     - 45 / 45
     - arrival
     - 684
     - 1,038
     - +180
     - +196
   * - ``dhn_atomic_alu.buf_wr_beat_o``
     - ``dhn_data_buffer.wr_beat_i``
     - 30 / 60
     - arrival
     - 426
     - 751
     - -674
     - -713
   * - ``dhn_atomic_alu.buf_wr_data_o``
     - ``dhn_data_buffer.wr_data_i``
     - 35 / 55
     - arrival
     - 536
     - 1,601
     - +1,016
     - +1,012
   * - ``dhn_atomic_alu.buf_wr_idx_o``
     - ``dhn_data_buffer.wr_idx_i``
     - 35 / 55
     - arrival
     - 497
     - 1,513
     - +988
     - +996
   * - ``dhn_atomic_alu.buf_wr_mask_o``
     - ``dhn_data_buffer.wr_mask_i``
     - 35 / 55
     - arrival
     - 518
     - 1,385
     - +854
     - +858
   * - ``dhn_atomic_alu.buf_wr_valid_o``
     - ``dhn_data_buffer.wr_valid_i``
     - 25 / 65
     - arrival
     - 334
     - 767
     - -588
     - -530
   * - ``dhn_atomic_alu.busy_o``
     - ``dhn_pm.cg_work_i``
     - 20 / 70
     - arrival
     - 281
     - 1,679
     - +1,374
     - +1,405
   * - ``dhn_atomic_alu.dat_flit_o``
     - ``dhn_link_tx.send_data_i``
     - 30 / 60
     - arrival
     - 424
     - top level
     - +1,221
     - +1,221
   * - ``dhn_atomic_alu.dat_flit_o``
     - ``dhn_poc.alu_sent_txn_i``
     - 30 / 60
     - arrival
     - 424
     - not run
     - +1,108
     - +1,104
   * - ``dhn_atomic_alu.job_ready_o``
     - ``dhn_poc.alu_job_ready_i``
     - 15 / 75
     - being registered
     - 1,618
     - not run
     - +82
     - +50
   * - ``dhn_io_port.free_valid_o``
     - ``dhn_data_buffer.free_valid_i``
     - 25 / 65
     - arrival
     - 313
     - 1,171
     - +719
     - +801
   * - ``dhn_io_port.rd_beat_o``
     - ``dhn_data_buffer.rd_beat_i``
     - 35 / 55
     - arrival
     - 542
     - 1,015
     - +82
     - +50
   * - ``dhn_io_port.rd_idx_o``
     - ``dhn_data_buffer.rd_idx_i``
     - 35 / 55
     - arrival
     - 551
     - 1,504
     - +949
     - +949
   * - ``dhn_io_port.rd_valid_o``
     - ``dhn_data_buffer.rd_valid_i``
     - 35 / 55
     - arrival
     - 496
     - 1,038
     - +111
     - +108
   * - ``dhn_io_port.rsv_req_o``
     - ``dhn_data_buffer.io_rsv_req_i``
     - 25 / 65
     - arrival
     - 360
     - 1,668
     - +1,276
     - +1,327
   * - ``dhn_io_port.work_o``
     - ``dhn_pm.cg_work_i``
     - 40 / 50
     - arrival
     - 611
     - 1,679
     - not found
     - not found
   * - ``dhn_poc.alloc_ready_o``
     - ``dhn_ingress.alloc_ready_i``
     - 55 / 35
     - receiver
     - not run
     - 1,256
     - +1,007
     - +989
   * - ``dhn_poc.alloc_ready_o``
     - ``dhn_pm.accept_valid_i``
     - 80 / 10
     - receiver
     - not run
     - 1,677
     - +1,254
     - +1,201
   * - ``dhn_poc.alu_work_o``
     - ``dhn_pm.cg_work_i``
     - 80 / 10
     - receiver
     - not run
     - 1,679
     - +1,284
     - +1,281
   * - ``dhn_poc.buf_free_idx_o``
     - ``dhn_data_buffer.free_idx_i``
     - 70 / 20
     - receiver
     - not run
     - 1,485
     - +980
     - +981
   * - ``dhn_poc.buf_free_valid_o``
     - ``dhn_data_buffer.free_valid_i``
     - 50 / 40
     - receiver
     - not run
     - 1,171
     - +446
     - +489
   * - ``dhn_poc.buf_rsv_req_o``
     - ``dhn_data_buffer.agent_rsv_req_i``
     - 80 / 10
     - receiver
     - not run
     - 1,677
     - +1,051
     - +1,149
   * - ``dhn_poc.dat_job_o``
     - ``dhn_dat_egress.job_i``
     - 80 / 10
     - receiver
     - not run
     - 1,635
     - +697
     - +700
   * - ``dhn_poc.excl_ways_o``
     - ``dhn_sf_pipe.excl_ways_i``
     - 45 / 45
     - none
     - not run
     - not run
     - +1,379
     - +1,365
   * - ``dhn_poc.io_read_done_o``
     - ``dhn_io_port.read_done_i``
     - 70 / 20
     - receiver
     - not run
     - 1,495
     - +828
     - +795
   * - ``dhn_poc.io_read_done_valid_o``
     - ``dhn_io_port.read_done_valid_i``
     - 70 / 20
     - receiver
     - not run
     - 1,511
     - +886
     - +747
   * - ``dhn_poc.io_req_ready_o``
     - ``dhn_io_port.line_req_ready_i``
     - 70 / 20
     - receiver
     - not run
     - 1,487
     - +1,234
     - +1,235
   * - ``dhn_poc.io_write_done_o``
     - ``dhn_io_port.write_done_i``
     - 70 / 20
     - receiver
     - not run
     - 1,508
     - +781
     - +815
   * - ``dhn_poc.io_write_done_valid_o``
     - ``dhn_io_port.write_done_valid_i``
     - 70 / 20
     - receiver
     - not run
     - 1,522
     - +865
     - +874
   * - ``dhn_poc.keep_mask_o``
     - ``dhn_dat_in.snp_query_keep_i``
     - 80 / 10
     - receiver
     - not run
     - top level
     - +593
     - +561
   * - ``dhn_poc.late_handoff_o``
     - ``dhn_mem_master.late_i``
     - 50 / 40
     - receiver
     - not run
     - 1,143
     - +377
     - +451
   * - ``dhn_poc.late_handoff_valid_o``
     - ``dhn_mem_master.late_valid_i``
     - 60 / 30
     - receiver
     - not run
     - 1,282
     - +484
     - +580
   * - ``dhn_poc.mem_done_line_o``
     - ``dhn_pm.mem_err_line_i``
     - 80 / 10
     - receiver
     - not run
     - 1,625
     - +1,116
     - +1,121
   * - ``dhn_poc.op_o``
     - ``dhn_sf_pipe.op_i``
     - 65 / 25
     - earlier run
     - not run
     - not run
     - +678
     - +705
   * - ``dhn_poc.op_valid_o``
     - ``dhn_sf_pipe.op_valid_i``
     - 65 / 25
     - earlier run
     - not run
     - not run
     - +283
     - +441
   * - ``dhn_poc.region_line_o``
     - ``dhn_region_filter.lookup_line_i``
     - 45 / 45
     - receiver
     - not run
     - 1,065
     - +495
     - +495
   * - ``dhn_poc.rsp_flit_o``
     - ``dhn_link_tx.send_data_i``
     - 80 / 10
     - receiver
     - not run
     - top level
     - +635
     - +633
   * - ``dhn_poc.snoop_job_o``
     - ``dhn_snoop.poc_job_i``
     - 80 / 10
     - receiver
     - not run
     - 1,649
     - +1,096
     - +1,107
   * - ``dhn_poc.wb_query_buf_o``
     - ``dhn_dat_in.wb_query_buf_i``
     - 80 / 10
     - receiver
     - not run
     - top level
     - +805
     - +807
   * - ``dhn_dat_egress.dat_flit_o``
     - ``dhn_link_tx.send_data_i``
     - 25 / 65
     - arrival
     - 327
     - top level
     - not found
     - not found
   * - ``dhn_dat_egress.job_ready_o``
     - ``dhn_poc.dat_job_ready_i``
     - 15 / 75
     - being registered
     - 540
     - not run
     - +674
     - +717
   * - ``dhn_dat_egress.mem_job_ready_o``
     - ``dhn_mem_master.dat_job_ready_i``
     - 40 / 50
     - arrival
     - 591
     - 1,432
     - +1,058
     - +1,139
   * - ``dhn_pm.init_done_o``
     - ``dhn_link_rx.enable_i``
     - 25 / 65
     - arrival
     - 299
     - top level
     - +1,404
     - +1,385
   * - ``dhn_pm.walk_o``
     - ``dhn_sf_pipe.walk_i``
     - 15 / 75
     - being registered
     - 285
     - not run
     - +533
     - +586
   * - ``dhn_dat_in.buf_wr_valid_o``
     - ``dhn_data_buffer.wr_valid_i``
     - 20 / 70
     - estimate
     - top level
     - 767
     - -438
     - -433
   * - ``dhn_dat_in.keep_idx_o``
     - ``dhn_poc.keep_idx_i``
     - 20 / 70
     - estimate
     - top level
     - not run
     - not found
     - not found
   * - ``dhn_dat_in.wb_query_idx_o``
     - ``dhn_poc.wb_query_idx_i``
     - 20 / 70
     - estimate
     - top level
     - not run
     - not found
     - not found
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_atomic_alu.dat_ready_i``
     - 35 / 55
     - estimate
     - top level
     - 1,507
     - +1,169
     - +1,142
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_dat_egress.dat_ready_i``
     - 35 / 55
     - estimate
     - top level
     - 1,536
     - not found
     - not found
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_ingress.rsp_ready_i``
     - 35 / 55
     - estimate
     - top level
     - 1,289
     - +1,028
     - +975
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_pm.credit_grant_i``
     - 35 / 55
     - estimate
     - top level
     - 1,678
     - +1,393
     - +1,393
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_pm.retry_ack_i``
     - 35 / 55
     - estimate
     - top level
     - 1,678
     - +1,393
     - +1,393
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_poc.alu_sent_valid_i``
     - 35 / 55
     - estimate
     - top level
     - not run
     - not found
     - not found
   * - ``dhn_rr_arb.gnt_o``
     - ``dhn_poc.rsp_ready_i``
     - 35 / 55
     - estimate
     - top level
     - not run
     - +799
     - +762
   * - ``dhn_rr_arb.valid_o``
     - ``dhn_pm.dat_out_i``
     - 35 / 55
     - estimate
     - top level
     - 1,678
     - not found
     - not found

The last two columns come from commit ``8e4e02f``, when the whole slice
still missed the clock on the I/O ports' responses and, in Pointer, on the
region decrement. Whole slice gives the figures of commit ``40e7dac``.

Paths through two boundaries
----------------------------

These outputs still depend on an input in the same cycle, so a path through
them crosses two unit boundaries against the rule above, or a round trip
leaves a unit and comes back. The rows above cover them so that the units'
constraints compose, but each needs a register on one side. The POC and
pipeline rows come from a Yosys check of which outputs depend on which
inputs in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 24 26 30

   * - Unit
     - Output
     - Inputs of the same cycle
     - Path
   * - ``dhn_data_buffer``
     - ``wr_ready_o``, ``rd_ready_o``
     - ``wr_valid_i``, ``wr_beat_i``, ``rd_valid_i``, ``rd_beat_i``
     - Round trip of every writer and reader
   * - ``dhn_data_buffer``
     - ``bi_rsv_gnt_o``
     - ``bi_rsv_req_i``
     - Round trip of the BI tracker
   * - ``dhn_snoop``
     - ``poc_job_ready_o``, ``bi_job_ready_o``
     - ``poc_job_valid_i``, ``bi_job_valid_i``
     - BI tracker, snoop engine and POC, because both jobs share one pick
   * - ``dhn_poc``
     - ``late_handoff_valid_o``
     - ``mem_done_valid_i``, ``mem_done_i``
     - Round trip of the memory master, which no longer holds a read in the
       cycle it reports that read's completion
   * - ``dhn_poc``
     - ``mem_done_line_o``
     - ``mem_done_i``
     - Memory master, POC and power and maintenance (the error log)
   * - ``dhn_poc``
     - ``keep_mask_o``, ``wb_query_buf_o``
     - ``keep_idx_i``, ``wb_query_idx_i``
     - Round trips of the DAT-in router
   * - ``dhn_sf_pipe``
     - ``result_o``, ``direct_valid_o``, ``bi_alloc_valid_o``,
       ``entry_alloc_o``, ``entry_free_o``, ``pipe_event_o``
     - ``bi_valid_i``
     - BI tracker, pipeline and POC, BI tracker, memory master or power and
       maintenance
   * - ``dhn_sf_pipe``
     - ``bi_alloc_o``, ``result_o``
     - ``vsel_way_onehot_i``
     - Round trip of victim selection, and on into the POC
   * - ``dhn_sf_pipe``
     - ``bi_wake_o``
     - ``way_enable_i``, ``way_draining_i``, ``excl_ways_i``
     - Power and maintenance or POC, pipeline and power and maintenance

Since the table was first drawn, the BI tracker, the memory master, power
and maintenance, the ALU, the DAT egress and the I/O ports drive every
output from a register, the region filter registers its choice and
increment index, the DAT-in router keeps its own table of snoop buffer
lines, the pipeline sends the region increment and decrement from F6
registers and holds a walk in a register of its own before it issues, and
the POC registers memory completions and its I/O accept count.

Units against the table
-----------------------

Every unit run of Results is timed against this table, and every unit meets
it in both builds (Results).

Reading the synthesis timing
============================

Timing after synthesis has no wires and no buffer trees beyond what abc
inserted. It is optimistic on long nets and pessimistic on nets with many
loads, because a net that drives 64 macro pins is seen as one gate into
320 fF. ``summary.txt`` counts the nets with more than 32 loads, and a path
through one of them should be judged by its logic, not its slack.

Paths are grouped by where they start and end (``reg2reg``, ``in2reg``,
``reg2out``, ``in2out``, and ``to_mem`` and ``from_mem`` for macro pins).
The port budgets are estimates until the slice is timed as a whole, so
``reg2reg`` is the figure to trust. Each port is timed against its own
side's share of the Constraints table, so a path from one unit into another
has at least the sum of the slacks that ``ports.rpt`` lists for its two
ends, plus the wire's 174 ps. For example, at commit ``a48e001`` the F0 pick leaves the POC on
``op_o`` with +38 ps and meets the pipeline's ``op_i`` with +288 ps, so the
path has at least 38 + 288 + 174 = +500 ps before wires.

Results
=======

Measured by ``make synth`` at commit ``3853922`` (``dhn_victim_bi`` at
commit ``40e7dac``, ``dhn_data_buffer`` by
``make synth-dhn_data_buffer`` at commit ``8d13cc0``, ``dhn_dat_egress``
and ``dhn_mem_master`` at commit ``3a39870``, ``dhn_poc`` at commit
``e28acb6``, ``dhn_atomic_alu`` at commit ``a48e001``, and ``dhn_sf_pipe`` at commit
``5fca6fd``) at the slow corner before placement and against the port
budgets of Constraints. These commits hold the present RTL of the units they
time. Slacks are in picoseconds and
area is in square micrometres, macros included. Full-map:

.. list-table::
   :header-rows: 1
   :widths: 20 10 8 8 10 10 10 24

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area
     - Worst slack
     - reg2reg slack
     - Worst path (levels)
   * - ``dhn_ingress``
     - 2,423
     - 483
     - 4
     - 1,472
     - +118
     - +1,013
     - ``alloc_valid_o`` register to its port (2)
   * - ``dhn_poc``
     - 206,796
     - 17,971
     - 3
     - 26,526
     - +28
     - +582
     - ``u_out.u_mem.valid_o`` register to ``mem_job_valid_o`` (3)
   * - ``dhn_sf_pipe``
     - 112,569
     - 11,402
     - 272
     - 213,015
     - +15
     - +482
     - ``u_resolve.hold_o`` register to ``inject_done_o`` (19)
   * - ``dhn_region_filter``
     - 97,275
     - 7,151
     - 0
     - 12,993
     - +18
     - +490
     - ``choice_o`` register to its port (4)
   * - ``dhn_victim_bi``
     - 9,477
     - 1,281
     - 0
     - 1,307
     - +83
     - +831
     - ``mem_job_o`` register to its port (3)
   * - ``dhn_snoop``
     - 20,855
     - 3,428
     - 0
     - 2,928
     - +68
     - +859
     - ``bi_job_valid_i`` to ``poc_job_ready_o`` (3)
   * - ``dhn_mem_master``
     - 56,078
     - 9,229
     - 0
     - 7,696
     - +35
     - +752
     - ``buf_rd_beat_o`` register to its port (4)
   * - ``dhn_data_buffer``
     - 5,608
     - 283
     - 8
     - 2,432
     - +47
     - +796
     - ``agent_settle_q`` register to ``bi_rsv_idx_o`` (17)
   * - ``dhn_dat_egress``
     - 5,930
     - 1,327
     - 0
     - 909
     - +76
     - +1,279
     - ``job_i`` into the head's line register (2)
   * - ``dhn_atomic_alu``
     - 10,246
     - 2,057
     - 0
     - 1,498
     - +50
     - +1,015
     - ``buf_rd_ready_i`` into the read skid (6)
   * - ``dhn_io_port``
     - 16,763
     - 3,229
     - 0
     - 2,371
     - +14
     - +923
     - ``rd_ready_i`` into the R beat count (6)
   * - ``dhn_pm``
     - 28,536
     - 4,813
     - 0
     - 4,101
     - +60
     - +351
     - ``mem_err_line_i`` into the error log (3)

Pointer:

.. list-table::
   :header-rows: 1
   :widths: 20 10 8 8 10 10 10 24

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area
     - Worst slack
     - reg2reg slack
     - Worst path (levels)
   * - ``dhn_ingress``
     - 5,869
     - 965
     - 4
     - 1,956
     - +111
     - +859
     - ``alloc_ready_i`` into the stored count (7)
   * - ``dhn_poc``
     - 228,185
     - 21,091
     - 3
     - 29,493
     - +43
     - +574
     - ``awake_o`` register of an entry to ``op_o`` (21)
   * - ``dhn_sf_pipe``
     - 133,998
     - 14,406
     - 272
     - 391,073
     - +12
     - +420
     - ``u_lookup.f5_o`` register to ``entry_alloc_o`` (20)
   * - ``dhn_region_filter``
     - 97,275
     - 7,151
     - 0
     - 12,993
     - +18
     - +490
     - ``choice_o`` register to its port (4)
   * - ``dhn_victim_bi``
     - 14,872
     - 1,281
     - 0
     - 1,973
     - +31
     - +727
     - ``vsel_entries_i`` to the ``vsel_way_onehot_o`` register (24)
   * - ``dhn_snoop``
     - 44,887
     - 7,532
     - 0
     - 6,334
     - +68
     - +788
     - ``bi_job_valid_i`` to ``poc_job_ready_o`` (3)
   * - ``dhn_mem_master``
     - 56,078
     - 9,229
     - 0
     - 7,696
     - +35
     - +752
     - ``buf_rd_beat_o`` register to its port (4)
   * - ``dhn_data_buffer``
     - 5,608
     - 283
     - 8
     - 2,432
     - +47
     - +796
     - ``agent_settle_q`` register to ``bi_rsv_idx_o`` (17)
   * - ``dhn_dat_egress``
     - 5,930
     - 1,327
     - 0
     - 909
     - +76
     - +1,279
     - ``job_i`` into the head's line register (2)
   * - ``dhn_atomic_alu``
     - 10,246
     - 2,057
     - 0
     - 1,498
     - +50
     - +1,015
     - ``buf_rd_ready_i`` into the read skid (6)
   * - ``dhn_io_port``
     - 16,763
     - 3,229
     - 0
     - 2,371
     - +14
     - +923
     - ``rd_ready_i`` into the R beat count (6)
   * - ``dhn_pm``
     - 28,537
     - 4,815
     - 0
     - 4,101
     - +60
     - +202
     - ``mem_err_line_i`` into the error log (3)

Every unit meets its budgets in both builds. ``dhn_region_filter``,
``dhn_mem_master``, ``dhn_dat_egress``, ``dhn_atomic_alu``, ``dhn_io_port``
and ``dhn_data_buffer`` do not depend on the directory format and give the
same netlist in both builds. The thinnest margins are the pipeline's
(+15 ps in Full-map and +12 ps in Pointer, on ``inject_done_o`` and
``entry_alloc_o``), and in Pointer its ``vsel_valid_o`` has +10 ps against
its row. The pipeline sends ``op_ready_o`` and ``walk_ready_o`` from
registers of their own, decides a walk's issue a cycle ahead from a walk held
in its own register, and drives ``lock_set_o``, ``excl_set_o``,
``vsel_entries_o`` and the BI entry from flops. F4 works out what F5 needs
from the hit entry (the holder count, the lone holder, the lowest movable way
and the way of an ECC event), and the victim flag of ``bi_wake_o`` compares
the tags in every bank before the bank select.

The memory master finds a late hand-off of the read at its buffer write port
by comparing the buffer line of ``late_i`` with the beat's registered id,
and it decides whether a read completes to the POC or to the BI tracker from
the read's ``home_txn`` alone. ``late_i`` therefore reaches only the POC
completion valid, the hand-off error valid and the per-id ready and hand-off
bits. It has +217 ps in Full-map and +238 ps in ``DhnFullPnrReducedCfg``,
the size at which the unit is laid out, against +6 ps and -33 ps through
16 and 15 levels at commit ``6044a02``. At that size the unit has 37,503
cells, and its worst path is the ``buf_rd_beat_o`` register to its port
(+26 ps). The unit's other paths below +60 ps are the ``buf_rd_valid_o``
output (+43 ps), and in Full-map ``poc_job_i`` into the tracker at the job
pick (+48 ps) and ``pipe_job_valid_i`` into the read address register
(+57 ps).

The DAT egress loads a job slot straight from ``job_i`` or ``mem_job_i``
under enables that are registered beside the readies, and the line of the
head job has a register of its own for ``buf_rd_idx_o``. ``job_i`` passes
two gates on its way to a flop, and the buffer's read ready, the next
latest input, has +84 ps.

The POC builds its memory job into a register at the edge where the memory
scheduler's winner loads, and the CompAck table claims the job's spare slot
in that same cycle, so ``mem_job_o`` leaves from flops with the default 15%
(+125 ps in Full-map, +135 ps in Pointer at commit ``a48e001``). The memory
master's ``poc_job_i`` then arrives at 25% of the period, and a run of the
memory master timed that way at commit ``a48e001`` gave +513 ps on
``poc_job_i``. With the ALU's registered ``done_valid_o`` and
``done_home_txn_o`` at the default too, ``alu_done_valid_i`` has +946 and
+937 ps. At commit ``e28acb6`` the POC's worst path is the memory job's
valid register to ``mem_job_valid_o`` in Full-map (+28 ps) and an entry's
wake flag to ``op_o`` in Pointer (+43 ps).

Each POC entry decodes its own I/O strobe slot into a one-hot over the two
ports' 16 slots, so the snooped ``keep_idx_i`` only picks that one-hot, which
gates the 16 strobe masks into ``keep_mask_o``. Before, the index chose the
entry's port and slot, which then steered a 16-way mux over the whole
strobe store, and the POC's layout ended 9 ps short on this path after
global routing. The path has +190 ps in Full-map at commit ``e28acb6``. At
the reduced size that ``make pnr`` lays out (``DhnFullPnrReducedCfg``),
``make synth-dhn_poc`` gives 34,822 cells with +67 ps at that commit.

Each wide way keeps its own copy of the bank write queue's head codeword,
so a write data net drives the four macros of one way rather than the 64 of
a bank, and the worst path into a macro pin (``to_mem``) has +839 ps in
Full-map and +645 ps in Pointer. The copies (16 ways of 62 bits in each of
four banks, 3,968 flops in Full-map) are over a third of the pipeline's
flops. At 512 sets each bank has only 16 wide macros, so ``make pnr`` does
not show the full-size fan-out.

The back-invalidation line compare runs in F4, and F5 only masks the
registered match with ``bi_valid_i``. In the pipeline's run ``bi_valid_i``
has +56 ps and ``bi_line_i`` +841 ps, and the tracker's ``bi_valid_o`` has
+154 ps.

The region match of the allocation cycle makes no round trip within a
cycle. The region filter registers the line it is given and answers from
the register (``lookup_line_i`` +120 ps, ``lookup_hit_o`` +154 ps), and the
POC's ``region_line_o`` and ``region_hit_i`` have +163 and +655 ps in
Full-map and +165 and +666 ps in Pointer.

The data buffer searches its free vector for the offered lines at the start
of the cycle, so the POC's reservation request and its releases arrive late
without meeting a search. The request only reaches the take flop, which
picks the count flags found for both outcomes, and a pair of request flops,
which pick the unreserved count (``agent_rsv_req_i`` +106 ps against the
POC's 10%). A release only reaches the free vector and picks among counts
found for every number of releases (``free_idx_i`` +81 ps against 20% and
``free_valid_i`` +119 ps against 40%). The offers leave within their rows
(``agent_rsv_idx_o`` +80 ps against 50% and ``agent_rsv_gnt_o`` +212 ps
against 30%). These port figures are from commit ``a7bbeef``, before the
read beat select was copied per slice, which does not touch the logic of
these ports.

Whole slice
===========

``make synth-dhn_slice`` synthesizes the slice from ``rtl/dhn_full.f`` or
``rtl/dhn_ptr.f`` with the macros and times it like a unit. Before placement
every net is ideal, so the unit port budgets play no part inside the slice,
and a path between two units is timed whole. The slice's own ports get the
default budget of ``syn/constraint.sdc`` (inputs arrive at 25% of the clock,
outputs leave by 15%). The slack of each path group goes to ``summary.txt``
as for a unit, and ``failing_paths.rpt`` and ``failing_cross_unit.rpt`` list
every failing endpoint, the second only those whose path starts in one unit
and ends in another.

The flow's abc mapping of the flattened slice had not finished after 105
minutes, so the slice keeps its hierarchy (``SYNTH_HIERARCHICAL`` with a keep
size of 2,000 NAND2 equivalents in ``syn/config.mk``) and abc maps one module
at a time. The runs below took 31 minutes in each build with
``NUM_CORES=6``, beside smaller builds, with a peak of 4.0 GB (Full-map)
and 4.6 GB (Pointer).

Measured by ``make synth-dhn_slice`` at commit ``40e7dac`` (slow corner,
before placement, data pins only). Since then the POC, the pipeline, the
data buffer, the DAT egress and the memory master have been changed for
their port budgets, and the slice has not been synthesized again.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Full-map
     - Pointer
   * - Cells
     - 638,568
     - 719,039
   * - Flops
     - 70,295
     - 79,739
   * - Macros
     - 287
     - 287
   * - Area (um2, macros included)
     - 284,326
     - 470,489
   * - Worst slack, ``reg2reg`` (ps)
     - +242
     - +177
   * - Worst slack, ``in2reg`` (ps)
     - +154
     - +79
   * - Worst slack, ``reg2out`` (ps)
     - +88
     - +88
   * - Worst slack, ``to_mem`` (ps)
     - +551
     - +626
   * - Worst slack, ``from_mem`` (ps)
     - +486
     - +480
   * - Failing endpoints, all and crossing units
     - 0 and 0
     - 0 and 0

Both builds meet the clock. The worst path of the Full-map slice is
``mem_req_o`` from the memory master's ``running_q`` (+88 ps, 3 levels), and
between registers it is the POC's I/O pick into an entry's lookup flag
(+242 ps, 32 levels). The worst path of the Pointer slice is the APB request
into the event counters (+79 ps, 18 levels), and between registers it is
the pipeline's F5 wide register into the BI tracker's victim pick (+177 ps,
33 levels).

Layout
======

The layout flow uses the same configuration and SDC at 512 sets. The die is
sized for 40% utilization, macros get a 2 um halo, and hold is repaired after
clock tree synthesis to 20 ps past zero, because the repair sees estimated
wires and the ingress's first layout ended 1 ps short of hold at a macro's
address pin once routed. The data buffer repairs to 5 ps past zero instead
(``PNR_HOLD_MARGIN_dhn_data_buffer``), because its first layout stopped in
clock tree synthesis when the repair reached its buffer limit after 1,187
hold buffers on the write data and mask pins of its eight macros, and a
repair to zero ended 1 ps short on a mask pin once routed. Pins are
placed one track apart, because a unit has thousands of ports on a small die
(2,914 on ``dhn_victim_bi``, whose die is 59 um square). The detailed router
then needs extra iterations to clear the spacing between neighbouring pins at
the die edge.

The region filter and the POC keep half of each routing layer's tracks from
the global router (``PNR_ROUTE_ADJUST_<unit>`` in ``syn/syn.mk``, which
``syn/fastroute.tcl`` applies), where the platform keeps a quarter. With a
quarter, both left over 10,000 violations after the detailed router's first
iteration, most of them metal-2 end-of-line keep-outs at cell pins, while
global routing showed no overflow. With half, the region filter's first
iteration left 7,048 on the same floorplan and the POC's 8,266. The region
filter also takes a die sized for 30% and two sites of padding on each side
of every cell (``PNR_UTIL_dhn_region_filter`` and
``PNR_PAD_dhn_region_filter``). The filter pipeline keeps the platform's
quarter, because with half its global routing ended with 3,048 overflows.

``pnr_check.tcl`` takes routing from the routed database, the DRC count from
the router's own metric after its last iteration (``5_2_route.json``), and
power from OpenSTA with its default activity on inputs and registers, so the
power figures compare units rather than predict a workload.

Layout sizes
------------

Eight units stay under 40,000 cells in ``DhnFullPnrCfg`` and are laid out in
it. The units that do not depend on the set count (ingress, ALU, I/O port,
data buffer and DAT egress) are then at their full size, and the snoop
engine, the BI tracker and power and maintenance differ from it only in the
widths that follow the sets. The other four are laid out at the reduced sizes
below. Each keeps every path of its unit and has fewer entries, registers,
lines or ways, and ``make synth`` times its full size (Results).

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 15 15

   * - Unit
     - Configuration
     - Reduced to
     - Cells, full size
     - Cells, layout size
   * - ``dhn_poc``
     - ``DhnFullPnrReducedCfg``
     - 8 entries, 8 CompAck slots, 32 buffer lines, 24 reads and 8 writes
     - 206,796 (``e28acb6``)
     - 34,822 (``e28acb6``)
   * - ``dhn_mem_master``
     - ``DhnFullPnrReducedCfg``
     - 32 buffer lines, 24 reads and 8 writes outstanding
     - 56,078 (``3a39870``)
     - 37,503 (``3a39870``)
   * - ``dhn_region_filter``
     - ``DhnFullPnrReducedCfg``
     - 16 region registers
     - 97,275 (``3853922``)
     - 20,412 (``a3ad964``)
   * - ``dhn_sf_pipe``
     - ``DhnFullPnrEightWayCfg``
     - 8 ways
     - 112,569 (``5fca6fd``)
     - 46,088 (``5633763``)

At 16 POC entries and 8 CompAck slots the POC had 61,508 cells, so it takes
8 entries. The memory master keeps 32 buffer lines, because at 16 lines the
path from ``late_i`` to the ``poc_done_o`` register, then its worst, was
shorter than at full size, and the layout would no longer have shown it as it
is. The pipeline
at 512 sets had 77,740 cells with 16 ways, 51,608 with two banks and 45,335
with 8 ways, so it keeps its four banks and loses half its ways.

Layout results
--------------

Each row below was measured by ``make pnr-<unit>`` with extracted
parasitics, and the README's layout table gives the same rows. Slacks are
in picoseconds, WC then BC. Power is in each run's ``summary.txt``. Every
unit's RTL and constraints are unchanged since its run. The memory master
and the filter pipeline have no finished layout of their present RTL. The
data buffer's row ran on a tree whose RTL and flow settings for that unit
are those of commit ``8d13cc0``.

.. list-table::
   :header-rows: 1
   :widths: 14 14 12 11 10 9 30

   * - Unit
     - Configuration
     - Cells
     - Routing, DRC
     - Setup
     - Hold
     - Run
   * - ``dhn_ingress``
     - ``DhnFullPnrCfg``
     - 4,349 and 4 macros
     - every net, no violation
     - +19, +145
     - +38, +18
     - commit 72257d2, 5.4 GB peak
   * - ``dhn_region_filter``
     - ``DhnFullPnrReducedCfg``
     - 30,002
     - every net, no violation
     - -1, +128
     - +44, +26
     - commit c73993d, 12.1 GB peak
   * - ``dhn_sf_pipe``
     - ``DhnFullPnrEightWayCfg``
     - 46,088 and 68 macros at synthesis, commit 5633763
     - not finished
     - none
     - none
     - commit 367444e with half of each layer kept from the global router, which ended after two hours with 3,048 overflows
   * - ``dhn_victim_bi``
     - ``DhnFullPnrCfg``
     - 11,625
     - every net, no violation
     - +37, +163
     - +33, +15
     - commit 5ac2a04, 5.2 GB peak, with setup repaired 20 ps past zero
   * - ``dhn_poc``
     - ``DhnFullPnrReducedCfg``
     - 37,885
     - every net, 2 violations
     - +47, +166
     - +18, +17
     - commit 2f14cfd, 12.1 GB peak
   * - ``dhn_snoop``
     - ``DhnFullPnrCfg``
     - 22,606
     - every net, no violation
     - +23, +103
     - +31, +18
     - commit a8b3e7b, 8.2 GB peak
   * - ``dhn_mem_master``
     - ``DhnFullPnrReducedCfg``
     - 37,503 at synthesis
     - not finished
     - none
     - none
     - commit c73993d, stopped at 70% of the first detailed-routing iteration with 4,724 violations, when memory ran short beside the POC's layout
   * - ``dhn_atomic_alu``
     - ``DhnFullPnrCfg``
     - 10,454
     - every net, no violation
     - +18, +173
     - +41, +19
     - commit 786d4aa, 3.9 GB peak
   * - ``dhn_io_port``
     - ``DhnFullPnrCfg``
     - 17,818
     - every net, no violation
     - +1, +166
     - +47, +10
     - commit 0d32c5e, 6.5 GB peak
   * - ``dhn_data_buffer``
     - ``DhnFullPnrCfg``
     - 7,294 and 8 macros
     - every net, no violation
     - -10, +51
     - +5, +3
     - commit 8d13cc0, 3.9 GB peak, hold repaired 5 ps past zero
   * - ``dhn_dat_egress``
     - ``DhnFullPnrCfg``
     - 6,371
     - every net, no violation
     - +38, +112
     - +46, +18
     - commit 08f2b57, 2.7 GB peak
   * - ``dhn_pm``
     - ``DhnFullPnrCfg``
     - 32,426
     - every net, no violation
     - +11, +92
     - +31, +14
     - commit 73e9020, 10.5 GB peak

Seven units meet every condition: the ingress, the BI tracker, the snoop
engine, the ALU, the I/O port, the DAT egress and power and maintenance. The
other five do not, so ``make pnr`` fails. The POC, the region filter and the
data buffer come within a few violations or picoseconds of the conditions,
and the memory master and the filter pipeline have no finished layout.

The data buffer is routed without a violation and meets hold, but misses
setup by 10 ps at the slow corner, from a macro's read data to
``rd_data_o``. The port's row gives the buffer 20% of the clock (348 ps),
and the macro's clock-to-output alone takes 218 ps, which leaves too little
for the bank select, the output buffer and the wire to the pin. In its
earlier layout (commit 26a2771, -56 ps) the worst path started at the read
beat register, one flop a port that selected the bank of all 256 bits, so
each 32-bit slice now has its own copy in ``dhn_keep_flop`` (RAM, clock-gate
and flop wrappers in the README), which synthesis cannot merge.

The region filter is routed without a violation and meets hold, but misses
setup by 1 ps at the slow corner, on a path of 20 gates from
``dec_index_i`` to the ``choice_o`` register, whose capture clock arrives
16 ps earlier than the reference pin of the input delay. It converged in
five detailed-routing iterations (7,048, 760, 326, 8 and 0 violations).

The POC meets setup and hold at both corners (+47 and +166 ps, +18 and
+17 ps), but detailed routing ended with two violations:
metal-5 spacing at the die edge between the ``clk_i`` pin and the
neighbouring ``result_i[76]`` and ``result_i[77]`` pins, which the pin
placer set one track apart. The router went from 8,266 violations after
its first iteration to 953, 592, 26 and 6, and then held two until its
last iteration.
Its estimated worst setup slack after global routing was +25 ps, against
-9 ps on ``keep_mask_o`` before each entry decoded its strobe slot (Results).
Keeping ``clk_i`` clear of its neighbours at pin placement would probably
remove the two, but that has not been tried.

The memory master was stopped at 70% of its first detailed-routing
iteration with 4,724 violations, when the machine's memory ran short with
the POC's layout beside it. Its estimated worst setup slack after global
routing was +2 ps. An earlier run on the same RTL, with the POC's memory job
row still in place, reached no violation in detailed routing, but its
timing check was not kept.

The filter pipeline has no finished layout. With half of each layer kept
from the global router, global routing ended after two hours with 3,048
overflows, most of them on metals 5 to 7, although
average use was 39%. It now keeps the platform's quarter, and has not been
run that way on its present RTL. The earlier layouts in
``DhnFullPnrCfg`` (77,740 cells) did not finish either.

The BI tracker repairs setup 20 ps past zero
(``PNR_SETUP_MARGIN_dhn_victim_bi``), because the hold buffers on its
outputs are added after the setup repair of clock tree synthesis. Its worst
setup path at the slow corner is a ``bi_line_o`` register to its port
(+37 ps), and its worst hold path at the slow corner is ``bi_alloc_i`` into
the new-entry line register (+33 ps).

The whole slice is synthesized and timed but not laid out (Whole slice).

Gate-level runs
===============

We simulate a synthesized netlist of the small Full-map build
(``DhnFullSmallCfg``: 4 agents, 16 sets of 4 ways, 16 POC entries, 8 region
registers) to show that synthesis keeps the meaning of the RTL and that the
slice leaves reset cleanly from an unknown state. ``make gate`` synthesizes
the netlist, runs ``gate_full_flows_read`` and ``gate_full_mix`` on it in
Verilator on each seed of ``GATE_SEEDS``, and runs ``gate_reset`` in Icarus.
None of it is part of CI. How the testbench drives the netlist and models a
level reset is described in Verification (Gate-level runs).

Netlist
-------

The netlist comes from Yosys's generic ``synth`` script, not from the
OpenROAD flow. Yosys reads the RTL through ``rtl/dhn_full.f`` with
``read_slang``, ``SYNTHESIS`` defined and assertions ignored, and register
initial values are removed as the ASAP7 flow removes them. The cells are
Yosys's own gates and flops (``$_NAND_``, ``$_MUX_``, ``$_DFFE_PN0P_`` and so
on), written out as Verilog expressions and ``always`` blocks, and no ASAP7
cell is used. The generic RAM wrapper becomes flops, and each clock gate
becomes its latch and AND gate. The small build needs no macros in ASAP7
either, because every array is within the wrapper's 4,096 flop bits (the
largest is a data-buffer bank of 16 lines of 256 bits).

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 14 12 20

   * - Netlist
     - Synthesis
     - Cells
     - Flops
     - Latches
     - Used by
   * - Flat
     - ``synth -flatten``
     - 187,057
     - 46,076
     - 5
     - Verilator runs
   * - Hierarchical
     - ``synth``, 174 modules
     - 202,169
     - 49,007
     - 5
     - ``gate_reset``

Icarus looks up a scope's signals and events one at a time for every flop
that it compiles, and it had not compiled the flat netlist when stopped after
55 minutes. So ``gate_reset`` takes the same synthesis with the module hierarchy kept
(``read_slang --keep-hierarchy``). It has more cells and flops because no
logic is shared or removed across module ports. ``dv/gate/group_flops.py``
then writes each module's flops that share a clock and reset as one
``always`` block, which changes no cell.

Results
-------

The table gives the results of ``make gate`` at commit ``5fca6fd``, with
``GATE_SEEDS`` at its default of 1 to 4. Times are wall-clock on a machine
shared with layouts and synthesis runs. The POC's keep mask (``e28acb6``)
and the data buffer's read select (``8d13cc0``) have changed since, and
``make gate`` has not been run on them.

.. list-table::
   :header-rows: 1
   :widths: 30 10 35 25

   * - Run
     - Seed
     - Checks
     - Time
   * - ``gate_full_flows_read``
     - 1
     - 262 passed, 0 failed
     - 2 s
   * - ``gate_full_flows_read``
     - 2
     - 262 passed, 0 failed
     - 2 s
   * - ``gate_full_flows_read``
     - 3
     - 258 passed, 0 failed
     - 2 s
   * - ``gate_full_flows_read``
     - 4
     - 263 passed, 0 failed
     - 3 s
   * - ``gate_full_mix``
     - 1
     - 102074 passed, 0 failed
     - 14 s
   * - ``gate_full_mix``
     - 2
     - 101878 passed, 0 failed
     - 12 s
   * - ``gate_full_mix``
     - 3
     - 104885 passed, 0 failed
     - 13 s
   * - ``gate_full_mix``
     - 4
     - 101168 passed, 0 failed
     - 12 s
   * - ``gate_reset`` (Icarus, from X)
     - none
     - 201 passed, 0 failed
     - not timed

Each ``gate_full_mix`` run issued 7,200 operations and named its three
invariant checks as left out. ``gate_reset`` simulates 10 cycles of reset and
200 after it. No run has failed a check, so none has shown a difference
between the simulation and the synthesis semantics of the RTL.

Before the level reset was modelled, when ``SEED`` changed only the initial
state, seeds 1 and 2 of ``gate_full_flows_read`` and seed 1 of
``gate_full_mix`` failed the reset-value check on the I/O ports' outputs at
the second edge of the first reset. That was the zero-delay effect described
in Verification (Gate-level runs), not a fault of the netlist. The first
runs with ``--x-initial-edge`` still started ``rst_n`` high, and failed only
on errors printed at time zero, when the option fired the port monitors
before the first reset and they saw the netlist's random outputs. Starting
``rst_n`` low keeps the monitors in their reset branches then, and removed
those failures.

What the runs leave out
-----------------------

The runs are zero-delay, so no timing is checked (no SDF, no setup or hold,
no glitches on the gated clocks). They use generic cells, so the ASAP7 cell
mapping and its Liberty functions, the ICG cell that replaces our clock gate
in the flow, and the fakeram and fakeregfile macros of the larger builds are
not simulated. Verilator is two-state, so the Verilator runs start from
random values rather than X, and only ``gate_reset`` starts from X. The
Pointer and full-size builds, the other top-level tests, the invariant
checks and coverage are not run at gate level. The flat and hierarchical
netlists are two syntheses of the same RTL, and neither is compared formally
with the RTL.

What has been run and what has not
==================================

The rows of the two unit tables come from ``make synth-<unit>`` runs at the
commits named in Results, each of which holds the present RTL of the unit it
times. A plain ``make synth`` has not been run on the present tree, and the
whole slice was last synthesized at commit ``40e7dac``, before the POC, the
pipeline, the data buffer, the DAT egress and the memory master were changed
for their budgets, and the POC and the data buffer again for their layouts.
``make pnr-<unit>`` has been run to the end on ten units, each at the
commit of its row. Seven meet every condition, the POC, the region filter
and the data buffer miss narrowly, and the memory master and the filter
pipeline have no finished layout of their present RTL (Layout). A plain ``make pnr`` has not been run. ``make gate`` has been run
on seeds 1 to 4 at commit ``5fca6fd``, and both top-level tests and the
Icarus reset check pass (Gate-level runs). It has not been run since the
POC's keep mask and the data buffer's read select were changed. No layout
has been checked with KLayout DRC or LVS, and no gate-level run has used the
ASAP7 netlist or any timing.
