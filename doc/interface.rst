============================
Duncannon-HN slice interface
============================

A Duncannon-HN slice is the home node for one eighth of the physical address
space. Caching agents reach it through a mesh over four credit-based channels
(REQ, SNP, RSP and DAT), memory sits behind one 256-bit AXI4 master port, two
I/O-coherent masters reach it through AXI4 slave ports, and software sees it
through an APB4 register block. This document says what the slice does at
those ports. It is written so that the reference model and the testbench can
be built from it without reading the RTL, and where it and the RTL disagree,
this document decides which one is fixed.

The same RTL is built two ways. Full-map tracks 16 agents with a presence
vector. Pointer tracks 64 agents with four sharer pointers that overflow to a
coarse vector of 16 groups of four agents. Both builds have 4,096 sets of 16
ways. All sizes below come from the configuration struct ``dhn_pkg::dhn_cfg_t``
and are quoted for the shipped configurations ``DhnFullCfg`` and
``DhnPtrCfg``. Type, field and enumeration names are those of ``dhn_pkg``.

Addresses and cycles
====================

Physical addresses (PA) are 48 bits and lines are 64 bytes. The mesh
interleaves lines over the eight slices on PA[8:6], so a slice works on the
39-bit slice-local line number PA[47:9] (``dhn_pkg::LineW``). Every address
the slice drives is rebuilt as ``{line, slice_id_i, 6'b0}``.

The tag is line[38:12] (PA[47:21]). The set index is line[11:0] (PA[20:9])
XOR a 12-bit hash of the tag, and the filter bank is set[1:0] of the hashed
index. Tag bit *i* flips the set bits given by bits [31:20] of the low 32 bits
of (*i* + 1) x 0x9E3779B1 (``dhn_pkg::set_hash``). The hash is linear, so the
line comes back from the tag and the hashed set by the same XOR
(``dhn_pkg::line_of``). For example, line 0x1000 (tag 1, PA[20:9] zero) is in
set 0x9E3. Without the hash, buffers a multiple of 2 MiB apart would put the
same position of every stream into one set. Because the low tag bits flip high
set bits too, 16 streams with buffers 4 MiB apart fill the sets about evenly.
The table gives the mask for each tag bit at 4,096 sets.

.. list-table:: Set hash masks at 4,096 sets
   :header-rows: 1
   :widths: 20 20

   * - Tag bit
     - Set bits flipped
   * - 0
     - 9E3
   * - 1
     - 3C6
   * - 2
     - DAA
   * - 3
     - 78D
   * - 4
     - 171
   * - 5
     - B54
   * - 6
     - 538
   * - 7
     - F1B
   * - 8
     - 8FF
   * - 9
     - 2E2
   * - 10
     - CC6
   * - 11
     - 6A9
   * - 12
     - 08D
   * - 13
     - A70
   * - 14
     - 454
   * - 15
     - E37
   * - 16
     - 81A
   * - 17
     - 1FE
   * - 18
     - BE1
   * - 19
     - 5C5
   * - 20
     - FA8
   * - 21
     - 98C
   * - 22
     - 36F
   * - 23
     - D53
   * - 24
     - 736
   * - 25
     - 11A
   * - 26
     - AFD

A configuration with fewer sets uses the same rule with its own widths: the
tag is line[38:SetW] and tag bit *i* flips the set bits given by bits
[31:32-SetW] of (*i* + 1) x 0x9E3779B1. At 16 sets, for example, tag bit 0
flips set bits 0x9. The partial tag of the narrow array (see `Filter
ECC`_) folds the tag without the hash, so two lines of one set share a
partial tag no more often than chance.

We count cycles after a reset as follows. Edge E1 is the first rising edge of
``clk_i`` at which ``rst_ni`` is sampled high, and cycle *k* is the clock
period that starts at edge E\ *k*. A signal driven in cycle *k* is sampled by
its receiver at edge E\ *k+1*. Latencies are differences between the cycles
in which two signals are high.

Ports
=====

The slice is ``dhn_slice``. Its parameters are ``CFG`` (a ``dhn_cfg_t``) and
the flit, AXI and APB types, which default to the ``dhn_pkg`` structs listed
below. Every port is synchronous to ``clk_i`` except ``rst_ni`` and
``way_power_good_i``.

.. list-table:: Clock, reset and static inputs
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk_i``
     - in
     - logic
     - The only clock, 575 MHz.
   * - ``rst_ni``
     - in
     - logic
     - Active-low reset. Assertion is asynchronous, release is synchronized
       inside the slice by two flops.
   * - ``test_en_i``
     - in
     - logic
     - Scan test enable. It forces every clock gate open and makes the reset
       synchronizer pass ``rst_ni`` straight through. It must be low in
       functional operation.
   * - ``slice_id_i``
     - in
     - [2:0]
     - The value of PA[8:6] that this slice owns. It must be stable from
       before ``rst_ni`` rises until the next reset.

.. list-table:: Agent channels
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Use
   * - ``req_valid_i``
     - in
     - logic
     - A REQ flit is present.
   * - ``req_flit_i``
     - in
     - ``req_flit_t``
     - REQ flit.
   * - ``req_crd_o``
     - out
     - logic
     - One REQ credit returned to the mesh.
   * - ``snp_valid_o``
     - out
     - logic
     - An SNP flit is present.
   * - ``snp_flit_o``
     - out
     - ``snp_flit_t``
     - SNP flit.
   * - ``snp_crd_i``
     - in
     - logic
     - One SNP credit returned to the slice.
   * - ``rsp_in_valid_i``
     - in
     - logic
     - An RSP flit from an agent is present.
   * - ``rsp_in_flit_i``
     - in
     - ``rsp_flit_t``
     - RSP flit (SnpResp, CompAck).
   * - ``rsp_in_crd_o``
     - out
     - logic
     - One RSP-in credit returned to the mesh.
   * - ``rsp_out_valid_o``
     - out
     - logic
     - An RSP flit to an agent is present.
   * - ``rsp_out_flit_o``
     - out
     - ``rsp_flit_t``
     - RSP flit (RetryAck, PCrdGrant, Comp, WbGrant).
   * - ``rsp_out_crd_i``
     - in
     - logic
     - One RSP-out credit returned to the slice.
   * - ``dat_in_valid_i``
     - in
     - logic
     - A DAT flit from an agent is present.
   * - ``dat_in_flit_i``
     - in
     - ``dat_flit_t``
     - DAT flit (SnpRespData, WbData).
   * - ``dat_in_crd_o``
     - out
     - logic
     - One DAT-in credit returned to the mesh.
   * - ``dat_out_valid_o``
     - out
     - logic
     - A DAT flit to an agent is present.
   * - ``dat_out_flit_o``
     - out
     - ``dat_flit_t``
     - DAT flit (CompData, AtomicData).
   * - ``dat_out_crd_i``
     - in
     - logic
     - One DAT-out credit returned to the slice.

.. list-table:: Memory, I/O, APB and power ports
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Use
   * - ``mem_req_o``
     - out
     - ``mem_axi_req_t``
     - AXI4 master towards memory, AW, W, AR channels and the B and R
       ready signals.
   * - ``mem_rsp_i``
     - in
     - ``mem_axi_rsp_t``
     - AXI4 master, B and R channels and the AW, W and AR ready signals.
   * - ``io0_req_i``, ``io1_req_i``
     - in
     - ``io_axi_req_t``
     - AXI4 slave ports 0 and 1, request side.
   * - ``io0_rsp_o``, ``io1_rsp_o``
     - out
     - ``io_axi_rsp_t``
     - AXI4 slave ports 0 and 1, response side.
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 completer, request side (12-bit address, 32-bit data).
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 completer, ``rdata``, ``ready`` and ``slverr``.
   * - ``irq_o``
     - out
     - logic
     - Level interrupt, high while any enabled bit of IRQ_STATUS is set.
   * - ``way_power_off_o``
     - out
     - [NumWays-1:0]
     - Bit *w* high asks the integrator to switch off the power of filter
       way *w* in all four banks. Driven straight from a flop, so it does
       not glitch.
   * - ``way_power_good_i``
     - in
     - [NumWays-1:0]
     - Bit *w* high says way *w* is powered. Asynchronous, synchronized by two
       flops. The switch of way *w* answers ``way_power_off_o`` as `Way
       power`_ describes. Where there are no power switches, connect each bit
       to the inverse of the same bit of ``way_power_off_o``.

Link layer
==========

Each of the six agent channels is a one-way link with credits. The receiver
owns a buffer and hands the sender one credit per slot. The sender holds a
counter of credits, drives ``valid`` for exactly one cycle per flit and only
while it holds a credit, and spends one credit for each flit. The receiver
returns at most one credit a cycle, as a one-cycle pulse on ``crd``, once the
slot is free again. There is no ready signal, and a flit that is driven is
taken.

After a reset both sides start with no credits. Each receiver then returns
all of its initial credits, one a cycle on consecutive cycles. The slice's
receive buffers have the depths below, and its send counters hold at most the
numbers below. The environment's own receive buffers for SNP, RSP-out and
DAT-out must therefore hold at least one and at most that many flits.

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 45

   * - Channel
     - Configuration field
     - Shipped value
     - First credit
   * - REQ in
     - ``ReqLinkDepth``
     - 4
     - After the init walk, see `Reset`_.
   * - RSP in
     - ``RspLinkDepth``
     - 8
     - Cycle 3.
   * - DAT in
     - ``DatLinkDepth``
     - 8
     - Cycle 3.
   * - SNP out
     - ``SnpCredits``
     - 16 at most
     - Counted from cycle 2 on.
   * - RSP out
     - ``RspCredits``
     - 16 at most
     - Counted from cycle 2 on.
   * - DAT out
     - ``DatCredits``
     - 16 at most
     - Counted from cycle 2 on.

The environment must not pulse ``snp_crd_i``, ``rsp_out_crd_i`` or
``dat_out_crd_i`` before cycle 3, because a pulse sampled while the slice is
still in reset is lost. The testbench may delay any credit return by any
number of cycles (that is how it applies backpressure), but it must return
every credit eventually.

The slice always sinks RSP and DAT flits from agents, and agents must always
sink RSP, DAT and SNP flits from the slice. An agent returns SNP credits
without waiting on any request of its own, because snoops must never wait
behind requests.

Flits
=====

The flits are packed structs. The first field listed is the most significant.
Agent numbers (``src``, ``node``, ``tgt``, ``fwd_tgt``) are 6 bits wide in
both builds. In Full-map only agents 0 to 15 exist.

``req_flit_t`` (197 bits), agent to slice:

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``src``
     - 6
     - Requesting agent.
   * - ``txn``
     - 8
     - The agent's transaction number. It is unique among the agent's
       outstanding requests and is returned in every response to the request.
   * - ``op``
     - 4
     - ``req_op_e``, see `Requests`_.
   * - ``addr``
     - 48
     - Physical address. The slice uses PA[47:9] and ignores PA[8:6]. PA[5:0]
       is used only by atomics.
   * - ``allow_retry``
     - 1
     - 1 on a first send. 0 on a resend that spends a credit grant.
   * - ``atomic_wide``
     - 1
     - Atomics only. 1 for a 64-bit operand, 0 for 32 bits.
   * - ``atomic_signed``
     - 1
     - AtomicMin and AtomicMax only. 1 compares as two's complement.
   * - ``operand``
     - 64
     - Atomics only. The add value, swap value, the value stored by a
       successful CompareSwap, or the Min or Max operand. A 32-bit operation
       uses bits [31:0].
   * - ``compare``
     - 64
     - AtomicCompare only. The value that memory must hold for the swap to
       happen. A 32-bit operation uses bits [31:0].

``snp_flit_t`` (79 bits), slice to agent:

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``tgt``
     - 6
     - Snooped agent.
   * - ``home_txn``
     - 8
     - Home transaction (``HomeTxnW``). 0 to 63 is a POC entry, 64 to 71 a
       back-invalidation entry (``BiTxnBase`` plus its index) and 72 to 135 a
       slot of the CompAck table (``CompAckTxnBase`` plus the slot, see
       `Retry and credit grants`_). A snoop carries a POC or BI entry, and
       the answer carries it back.
   * - ``op``
     - 3
     - ``snp_op_e``, see `Snoops`_.
   * - ``addr``
     - 48
     - ``{line, slice_id_i, 6'b0}``.
   * - ``fwd_tgt``
     - 6
     - Forwarding snoops only. The requester that gets the data.
   * - ``fwd_txn``
     - 8
     - Forwarding snoops only. The requester's ``txn``. Zero otherwise, as is
       ``fwd_tgt``.

``rsp_flit_t`` (31 bits), both directions:

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``node``
     - 6
     - The target agent when the slice sends, the source agent when it
       receives.
   * - ``op``
     - 3
     - ``rsp_op_e``, see `Responses`_.
   * - ``txn``
     - 8
     - The request's ``txn`` in RetryAck, Comp and WbGrant. Zero in PCrdGrant,
       SnpResp and CompAck.
   * - ``home_txn``
     - 8
     - See the response table.
   * - ``state``
     - 3
     - ``line_state_e``. The granted state in Comp, the agent's state after
       the snoop in SnpResp, ``StI`` otherwise.
   * - ``fwded``
     - 1
     - SnpResp only. 1 when the agent sent the data to ``fwd_tgt``. 0 in
       every other flit.
   * - ``err``
     - 2
     - ``resp_err_e``. ``RespOkay`` in every RSP flit of this protocol.

``dat_flit_t`` (287 bits), both directions:

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Field
     - Bits
     - Meaning
   * - ``node``
     - 6
     - The target agent when sent by the slice or forwarded by an agent, the
       source agent when received by the slice.
   * - ``op``
     - 2
     - ``dat_op_e``, see `Responses`_.
   * - ``txn``
     - 8
     - The request's ``txn`` in CompData and AtomicData (the forwarding
       snoop's ``fwd_txn`` in forwarded CompData). The agent's ``txn`` of its
       WriteBackFull in WbData. Zero in SnpRespData.
   * - ``home_txn``
     - 8
     - See the response table.
   * - ``beat``
     - 1
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63.
   * - ``state``
     - 3
     - The granted state in CompData, the agent's state after the snoop in
       SnpRespData, ``StI`` in AtomicData. The slice ignores it in WbData.
   * - ``pass_dirty``
     - 1
     - SnpRespData only. 1 when the agent hands the responsibility for dirty
       data to the home. 0 in every other flit.
   * - ``err``
     - 2
     - ``resp_err_e``. In CompData and AtomicData the memory's response for
       the line. Agents drive ``RespOkay``, and the slice ignores it in what
       it receives.
   * - ``data``
     - 256
     - Little-endian, byte *i* of the half line in bits [8i+7:8i].

A line always moves as two DAT flits, beat 0 first, except AtomicData, which
is one flit with ``beat`` = 0. Both flits of a line carry the same header.
The two flits need not be on consecutive cycles, and flits of other lines may
come between them.

Line and directory states
=========================

Agents keep MOESI state per line. The slice names the states as below when it
grants them and when agents report them.

.. list-table::
   :header-rows: 1
   :widths: 15 10 10 65

   * - ``line_state_e``
     - Code
     - MOESI
     - Meaning
   * - ``StI``
     - 0
     - I
     - Not held.
   * - ``StSC``
     - 1
     - S
     - Shared clean. Other agents may hold it, memory or an owner has the data.
   * - ``StUC``
     - 2
     - E
     - Unique clean. Writable without asking the home.
   * - ``StUD``
     - 3
     - M
     - Unique dirty.
   * - ``StSD``
     - 4
     - O
     - Shared dirty. This agent is the owner and must write the line back.

Codes 5 to 7 are never used. The directory keeps one of four states per line.

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - ``dir_state_e``
     - Code
     - Meaning
   * - ``DirI``
     - 0
     - No entry. No agent holds the line.
   * - ``DirS``
     - 1
     - One or more agents hold it in SC, memory is up to date.
   * - ``DirU``
     - 2
     - Exactly one agent (the recorded owner) holds it in UC or UD. The slice
       cannot tell which.
   * - ``DirO``
     - 3
     - The recorded owner holds it in SD, or in SC if it was clean when a
       ReadShared was forwarded from it. Other holders have SC. Memory may be
       stale.

The directory is exact in Full-map. It may still list an agent whose Evict is
on its way to the home, because that Evict is ordered behind the request that
is being served. In Pointer an entry with more than four holders turns
coarse. It then holds one bit per group of four agents (agents 4g to 4g+3 form
group g), and every agent of a set group counts as a holder. A coarse entry
never clears a group bit on an Evict, because another agent of the group may
still hold the line. It goes back to pointer mode only when it is rewritten
from an exact holder set, which happens after every flow that invalidates all
holders but the requester and after an error broadcast. The owner is recorded
exactly in both builds.

Requests
========

.. list-table::
   :header-rows: 1
   :widths: 22 8 25 45

   * - ``req_op_e``
     - Code
     - Agent state when sent
     - Purpose
   * - ``ReqReadShared``
     - 0
     - I
     - Read for sharing.
   * - ``ReqReadUnique``
     - 1
     - I
     - Read with write permission.
   * - ``ReqCleanUnique``
     - 2
     - SC or SD
     - Write permission for a copy it holds.
   * - ``ReqMakeUnique``
     - 3
     - I or SC
     - Write permission without data. The agent will write all 64 bytes.
   * - ``ReqWriteBackFull``
     - 4
     - UD or SD
     - Dirty eviction.
   * - ``ReqEvict``
     - 5
     - UC or SC
     - Clean eviction.
   * - ``ReqAtomicAdd``
     - 6
     - I or SC
     - Far atomic, new = old + operand, modulo the operand size.
   * - ``ReqAtomicSwap``
     - 7
     - I or SC
     - Far atomic, new = operand.
   * - ``ReqAtomicCompare``
     - 8
     - I or SC
     - Far CompareSwap, new = operand if old = compare, else old.
   * - ``ReqAtomicMin``
     - 9
     - I or SC
     - Far atomic, new = the smaller of old and operand.
   * - ``ReqAtomicMax``
     - 10
     - I or SC
     - Far atomic, new = the larger of old and operand.

The agent states in the table apply to the first send of a request. Codes 11
to 15 are never sent on REQ. Codes 12 to 14 name the line requests
that the I/O ports make inside the slice. The agent rules are as follows.

* An agent has at most one request outstanding per line. A request is
  outstanding from its REQ flit until its last response has been received and
  answered (CompAck sent, WbData sent, or AtomicData received).
* Agents send Evict on every clean eviction and WriteBackFull on every dirty
  one, so the directory stays exact.
* A line with an Evict outstanding is no longer held. A line with a
  WriteBackFull outstanding keeps its state (UD or SD) and its data until the
  home answers, but the agent may not write it.
* An agent that sends an atomic from SC keeps the copy, unused, until the
  home's SnpUnique invalidates it like any other holder's.
* An atomic operand sits at byte offset PA[5:0] and is aligned to its size.
  The slice ignores PA[1:0] of a 32-bit and PA[2:0] of a 64-bit atomic.
  Values are little-endian, and the returned old value sits in
  ``data[63:0]``, zero-extended for 32 bits, with ``data[255:64]`` zero.

Snoops
======

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - ``snp_op_e``
     - Code
     - Sent for
   * - ``SnpOnce``
     - 0
     - I/O reads of an owned line, error broadcasts for I/O reads, and a
       WriteBackFull that meets a damaged entry.
   * - ``SnpShared``
     - 1
     - Error broadcasts for ReadShared.
   * - ``SnpUnique``
     - 2
     - Invalidation with data return (ReadUnique, CleanUnique, atomics,
       partial I/O writes, back-invalidation).
   * - ``SnpMakeInvalid``
     - 3
     - Invalidation without data (MakeUnique, full-line I/O writes).
   * - ``SnpSharedFwd``
     - 4
     - ReadShared of a line in U or O, to the owner only.
   * - ``SnpUniqueFwd``
     - 5
     - ReadUnique of a line in U, to the owner only.

An agent answers every snoop from the state it has when the snoop arrives,
whatever requests of its own are outstanding. The table gives the answer and
the state after the snoop. SnpResp goes on RSP and SnpRespData on DAT as two
flits, both to the home with the snoop's ``home_txn``. "Pending WB" is a line
whose WriteBackFull is outstanding, and it behaves like a line in its current
state (UD or SD) until the home answers the WriteBackFull. "Pending Evict" is
a line whose Evict is outstanding.

.. list-table:: Required agent behaviour
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Snoop
     - UD (also pending WB)
     - SD (also pending WB)
     - UC or SC
     - I or pending Evict
   * - SnpOnce
     - SnpRespData UD, pass_dirty 0, stays UD
     - SnpRespData SD, pass_dirty 0, stays SD
     - SnpResp with its own state (UC or SC), state kept
     - SnpResp I
   * - SnpShared
     - SnpRespData SD, pass_dirty 0, goes SD
     - SnpRespData SD, pass_dirty 0, stays SD
     - SnpResp SC, goes SC
     - SnpResp I
   * - SnpUnique
     - SnpRespData I, pass_dirty 1, goes I
     - SnpRespData I, pass_dirty 1, goes I
     - SnpResp I, goes I
     - SnpResp I
   * - SnpMakeInvalid
     - SnpResp I, data dropped, goes I
     - SnpResp I, data dropped, goes I
     - SnpResp I, goes I
     - SnpResp I
   * - SnpSharedFwd
     - CompData SC to ``fwd_tgt``, SnpResp SD fwded 1, goes SD
     - CompData SC to ``fwd_tgt``, SnpResp SD fwded 1, stays SD
     - CompData SC to ``fwd_tgt``, SnpResp SC fwded 1, goes SC
     - SnpResp I, fwded 0
   * - SnpUniqueFwd
     - CompData UD to ``fwd_tgt``, SnpResp I fwded 1, goes I
     - CompData UD to ``fwd_tgt``, SnpResp I fwded 1, goes I
     - CompData UC to ``fwd_tgt``, SnpResp I fwded 1, goes I
     - SnpResp I, fwded 0

A forwarded CompData is two DAT flits from the snooped agent to ``fwd_tgt``
with ``node`` = ``fwd_tgt``, ``txn`` = ``fwd_txn``, ``home_txn`` = the
snoop's ``home_txn``, ``pass_dirty`` = 0 and ``err`` = ``RespOkay``. It
travels through the mesh and never reaches the slice. The requester answers
it with CompAck to the home like any CompData. The forwarding agent may send
its SnpResp before, between or after the two flits.

A line with a WriteBackFull pending that loses its copy to SnpUnique,
SnpMakeInvalid or SnpUniqueFwd answers later snoops with SnpResp I and still
waits for the home's answer, which will then be Comp. A line that keeps its
copy (SnpOnce, SnpShared, SnpSharedFwd) gets WbGrant and sends its current
data. The home alone decides that a WriteBackFull is stale. A stale
WriteBackFull can meet its line in any directory state, S included. For
example, B's WriteBackFull waits in the mesh while C takes the line from B
with SnpUniqueFwd, A reads it from C and C writes it back, so the entry is S
with A alone when B's request arrives. It gets Comp I, and nothing is
written.

Responses
=========

.. list-table::
   :header-rows: 1
   :widths: 18 7 7 18 50

   * - Opcode
     - Ch
     - Code
     - ``home_txn``
     - Meaning
   * - ``RspRetryAck``
     - RSP
     - 0
     - 0
     - No entry for the request. After a PCrdGrant, resend it unchanged
       with ``allow_retry`` = 0, even if a snoop has changed the line's
       state meanwhile.
   * - ``RspPCrdGrant``
     - RSP
     - 1
     - 0
     - One request queue slot is reserved for this agent.
   * - ``RspComp``
     - RSP
     - 2
     - POC entry or CompAck slot
     - Completion without data. ``state`` is ``StUC`` or ``StUD`` for
       CleanUnique and MakeUnique, ``StI`` for Evict and for a stale
       WriteBackFull.
   * - ``RspWbGrant``
     - RSP
     - 3
     - POC entry
     - Send the WriteBackFull data now. The entry index is the data buffer
       identifier that both WbData flits must carry.
   * - ``RspCompAck``
     - RSP
     - 4
     - as received
     - From the requester, after CompData and after a Comp that grants UC
       or UD.
   * - ``RspSnpResp``
     - RSP
     - 5
     - the snoop's
     - Snoop answer without data. ``state`` is the state after the snoop.
   * - ``DatCompData``
     - DAT
     - 0
     - POC entry or CompAck slot, or the snoop's when forwarded
     - Line data with the granted state, two flits.
   * - ``DatSnpRespData``
     - DAT
     - 1
     - the snoop's
     - Snoop answer with data, two flits.
   * - ``DatWbData``
     - DAT
     - 2
     - the WbGrant's
     - WriteBackFull data, two flits.
   * - ``DatAtomicData``
     - DAT
     - 3
     - POC entry
     - Old value of a far atomic, one flit. No CompAck.

Every CompData, forwarded or not, and every Comp that grants UC or UD is
answered with exactly one CompAck that carries the ``home_txn`` it came with.
An agent sends CompAck for CompData only when both flits have arrived. A Comp
with ``StI`` (Evict, stale WriteBackFull), WbGrant, AtomicData, RetryAck and
PCrdGrant are not acknowledged. A WriteBackFull ends at the agent
when its second WbData flit is sent, and the line is then I.

Transaction flows
=================

The home serves the requests for one line one at a time. A request is served
in two steps. The lookup reads the region registers and, where needed, the
directory, and decides what to do from the directory state. Then the snoops,
memory accesses and responses of that decision run, and the request
completes. The next request for the same line is looked up only after that.
A line that no region register covers has no directory entry and is served
as state I. In the tables R is the requester, "holders" are the agents the
entry lists (every agent of a set group in a coarse entry), and "owner" is the
recorded owner.

Agent requests
--------------

.. list-table::
   :header-rows: 1
   :widths: 14 14 24 26 22

   * - Request
     - Directory
     - Snoops
     - Data and grant
     - Directory after
   * - ReadShared
     - I
     - none
     - memory read, CompData UC
     - U, owner R
   * - ReadShared
     - S
     - none
     - memory read, CompData SC
     - S, R added
   * - ReadShared
     - U or O
     - SnpSharedFwd to the owner, ``fwd_tgt`` = R
     - the owner forwards CompData SC. If it answers SnpResp I with
       ``fwded`` = 0, memory read and CompData SC from the home
     - O, same owner, R added
   * - ReadUnique
     - I
     - none
     - memory read, CompData UC
     - U, owner R
   * - ReadUnique
     - U, owner not R
     - SnpUniqueFwd to the owner, ``fwd_tgt`` = R
     - the owner forwards CompData UD or UC. If it answers SnpResp I with
       ``fwded`` = 0, memory read and CompData UC from the home
     - U, owner R
   * - ReadUnique
     - S or O
     - SnpUnique to every holder but R
     - after the last response, CompData UD with the data of a SnpRespData
       that had ``pass_dirty`` = 1, otherwise memory read and CompData UC
     - U, owner R
   * - CleanUnique
     - S or O, R a holder
     - SnpUnique to every holder but R
     - after the last response, Comp UD if R was the owner or a response had
       ``pass_dirty`` = 1 (its data is dropped), otherwise Comp UC
     - U, owner R
   * - CleanUnique
     - any other case
     - served as ReadUnique
     - CompData UC or UD
     - U, owner R
   * - MakeUnique
     - any
     - SnpMakeInvalid to every holder but R
     - after the last response, Comp UD
     - U, owner R
   * - WriteBackFull
     - U or O, R the owner
     - none
     - WbGrant, two WbData flits from R, memory write of the line
     - R removed, O becomes S, I if no holder is left
   * - WriteBackFull
     - R not the owner
     - none
     - Comp I, nothing is written
     - unchanged
   * - Evict
     - R a holder
     - none
     - Comp I
     - R removed, O becomes S if R was the owner, I if no holder is left
   * - Evict
     - R not a holder
     - none
     - Comp I
     - unchanged
   * - Atomic
     - I
     - none
     - memory read, ALU, AtomicData, memory write
     - I
   * - Atomic
     - S, U or O
     - SnpUnique to every holder, R included
     - the data of a SnpRespData with ``pass_dirty`` = 1, otherwise memory
       read, then ALU, AtomicData and memory write
     - I

In Pointer a coarse entry is served the same way with two differences.
CleanUnique counts R as a holder only if R is the recorded owner, so any other
CleanUnique on a coarse entry is served as ReadUnique, because a set group bit
does not prove that R still holds the line. An Evict, or a WriteBackFull that
removes the owner, leaves every group bit as it is. A pointer-mode entry that
gets a fifth holder turns coarse, with the group bits of all five. The flows
that end in "U, owner R" rewrite the entry from an exact holder set, so it
leaves coarse mode.

The grant is sent only when its data, where there is any, and every snoop
response are in. The requester answers CompData and Comp UC or UD with
CompAck. Memory writes are whole lines with every strobe set. An atomic whose
memory read returns an error writes nothing, see `Errors`_.

A forwarded read completes when both the owner's SnpResp and the requester's
CompAck have arrived. These two may come in either order.

I/O line requests
-----------------

Each I/O burst becomes one line request (see `I/O ports`_). These requests
never get a directory entry of their own.

.. list-table::
   :header-rows: 1
   :widths: 16 14 24 28 18

   * - Request
     - Directory
     - Snoops
     - Data
     - Directory after
   * - I/O read
     - I or S
     - none
     - memory read
     - unchanged
   * - I/O read
     - U or O
     - SnpOnce to the owner
     - the data of its SnpRespData, or a memory read if it answered SnpResp
     - unchanged
   * - I/O full-line write
     - any
     - SnpMakeInvalid to every holder
     - memory write of the line
     - I
   * - I/O partial write
     - I
     - none
     - memory write under the burst's strobes
     - I
   * - I/O partial write
     - S, U or O
     - SnpUnique to every holder
     - if a SnpRespData had ``pass_dirty`` = 1, the burst's bytes are merged
       over its data and the whole line is written, otherwise memory write
       under the burst's strobes
     - I

A full-line write is one whose strobes cover all 64 bytes of the line.

Completion
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outcome
     - The request completes when
   * - CompData or Comp UC or UD from the home
     - every snoop response and the CompAck are in
   * - Forwarded CompData
     - the owner's SnpResp and the requester's CompAck are in
   * - WbGrant
     - both WbData flits are in and the memory write has its B response
   * - Comp I (Evict, stale WriteBackFull)
     - the Comp has been sent
   * - Atomic
     - AtomicData has been sent and the memory write, if any, has its B
       response
   * - I/O read
     - every snoop response and the line's data are in
   * - I/O write
     - the memory write has its B response and every earlier write of the
       same port has completed

Because the next request of a line is looked up only after this, a snoop
never overtakes a grant, a memory read never overtakes a memory write of the
same line, and the slice never has two memory transactions for one line
outstanding. Note that an atomic's AtomicData and an I/O write's place in
its port's order do not end the line's hazard. A read of the line that is
accepted right after an atomic reads memory only after the atomic's write
has its B response, however long the memory holds B back. The slice may free
a transaction entry before its request completes and leave the line to the
CompAck table (see `CompAck table`_), which changes none of these outcomes. An agent never has two snoops for one line outstanding (a snoop
is outstanding from its SNP flit until the home has its whole answer).

Back-invalidation
-----------------

When a request needs a new entry in a full set, the slice moves a victim entry
out of the set into a back-invalidation (BI) entry and reuses its way at
once. The BI entry sends SnpUnique to every holder of the victim, with
``home_txn`` = 64 plus the BI index, writes dirty data from a SnpRespData with
``pass_dirty`` = 1 back to memory, and completes when the last response is in
and the write, if any, has its B response. The same happens to every entry of
a way being drained and to every entry during a flush.

The victim is a valid entry of the set with the fewest holders, counting a
coarse group as four. An entry whose line has a request past its lookup and
not yet complete is never chosen, nor is an entry in a draining way or a
damaged way (see `Errors`_). A request whose CompAck is owed has not
completed, so its line is excluded until the CompAck arrives. Ties are
broken by a rotating pointer. When every way of the set is excluded, the
request that needs the way waits. It goes on when a request of that set
completes, a CompAck of that set arrives or a BI entry completes, so a set
whose ways are all held for CompAcks is served once one of them arrives. The
testbench should not predict the victim. It checks that each BI entry snoops
exactly the holders the directory listed for that line and nothing else.

A BI entry goes ahead of every request of its line that has not yet been
looked up, and those requests wait until it completes. Such a request then
finds no entry and is served as state I, or as a region miss.

Retry and credit grants
=======================

The ingress takes one REQ flit a cycle into a request queue of
``ReqQueueDepth`` (128) slots ahead of the transaction entries. Requests leave
the queue for free entries in the order they were accepted, and an empty
queue is bypassed, so an idle slice gives a request its entry in the cycle
after its flit. The slice has ``PocEntries`` (64) transaction entries, of
which ``IoReservedEntries`` (2) belong to the I/O ports, one each, so agent
requests hold at most 62 entries at once. An I/O port uses its own entry for
its first line request in flight and takes each further one from the
agents' 62, only while at least two of those stay free.

A request with ``allow_retry`` = 1 is taken into the queue only if, after
taking it, at least as many queue slots stay free and unreserved as there are
RetryAcks still owed a PCrdGrant. Otherwise it gets RetryAck and nothing else
happens to it. Every RetryAck is followed, sooner or later, by exactly one
PCrdGrant to the same agent, and each PCrdGrant reserves one queue slot for
that agent. When a slot is free and not reserved, the next grant goes to the
first agent after the one granted last, in increasing agent number and
wrapping around, that is owed a grant. With 16 agents that each keep at most
8 requests outstanding, Evicts included, the queue and the agents' entries
hold every request, so Full-map answers no RetryAck.

An agent must answer every PCrdGrant by resending one of its retried requests
with ``allow_retry`` = 0, and may send ``allow_retry`` = 0 only in that case.
Such a request always gets the reserved slot. A retried request takes its
place in the line order when its resend is accepted, not when it was first
sent.

The slice sends RetryAck before the PCrdGrant that answers it, but the mesh
does not keep RSP flits in order, so an agent can see a PCrdGrant before its
RetryAck. It must count such a grant and use it for the next request that is
retried.

CompAck table
-------------

A request whose only remaining work is to wait for its CompAck does not keep
its transaction entry for that wait. A CompAck table of ``CompAckSlots`` (64)
slots keeps the line's place instead, and the entry is free for another
request. A slot holds its line exactly as the entry would have. Every later
request of the line is served only after the CompAck has arrived, whether it
was already waiting when the entry freed or is accepted later, the line is
never chosen as a victim, and the drain and flush walks pass over it until
then. A request therefore completes at the ports as given in `Completion`_
whichever of the two holds its CompAck.

A read whose data comes from memory hands its line to the table early. Once
its directory write is done, no snoop of it is outstanding and its memory
read has been issued, the entry frees. The CompData is then sent from the
data buffer when the read data is in, with the memory's error in ``err``,
and it names the slot. The table below gives the point at which each kind of
request lets its entry go.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Request and outcome
     - The entry frees when
     - The CompAck names
   * - CompData with memory data (ReadShared on I or S, ReadUnique on I, and
       any read whose snoops returned no data)
     - its directory write is done, its snoops are answered and its memory
       read has issued
     - a slot
   * - CompData with snoop data, Comp UC or UD
     - the CompData or Comp has left
     - a slot
   * - Forwarded CompData
     - the owner's SnpResp and the CompAck are both in
     - the entry
   * - Atomic, I/O write, granted WriteBackFull
     - the memory write has its B response
     - no CompAck
   * - Evict, stale WriteBackFull
     - the Comp I has left
     - no CompAck
   * - I/O read
     - its data is in
     - no CompAck

A slot is taken at the moment the number that the CompAck will carry is
fixed, and that number names it.
For a read served from memory that is when its memory read issues, and
otherwise it is when the CompData or Comp leaves. From then on the number
never changes. When no slot is free at that moment, the grant names the
entry instead (0 to 63), and the entry keeps its place until its own
CompAck. A forwarding snoop carries the entry's number to the owner, which
puts it in the forwarded CompData, so a forwarded read always keeps its
entry until its CompAck.

The testbench should not predict which grants name a slot while CompAcks
are owed, but a read on an idle slice always finds a slot free and names
it. What the testbench can check is the following.

* A CompData or Comp from the home carries a POC entry below ``PocEntries``
  or a slot from 72 to 71 + ``CompAckSlots``, never a BI entry. A forwarded
  CompData carries the forwarding snoop's POC entry.
* A number whose CompAck is still owed is carried by no grant or snoop of
  another request until that CompAck has arrived. A handed-off
  read's entry may be reused at once, because its CompAck names a slot. For
  example, entry 5 can send SnpUnique for another line while slot 77 still
  waits for the CompAck of the read that entry 5 served.
* A line whose CompAck is owed gets no snoop, memory read or grant of
  another request or of a BI entry until the CompAck has arrived.

An agent only returns the ``home_txn`` it was given, so the table is seen at
the ports only in those numbers and as fewer RetryAcks.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Meeting point
     - Outcome
   * - Same line, agent requests
     - Served in the order of their accepted REQ flits on ``req_valid_i``
       (a RetryAck'd flit has no place until its resend). A request that
       waits in the request queue already has its place.
   * - Same line, I/O and agent requests
     - Served one at a time in the order they enter the slice's queue, which
       the ports do not show. An accepted REQ flit can wait in the request
       queue for a free entry, and an I/O burst for its buffer line or its
       last W beat, while the other goes ahead. The order between an I/O
       burst and an agent request of one line is therefore free whenever
       both have been accepted and neither has been served, and the result
       is that of one of the two orders. Agent requests keep their own order
       around the burst. For example, a request that waits in the request
       queue can be served after an I/O read whose AR came later.
   * - Same line, back-invalidation
     - As in `Back-invalidation`_. A BI entry never runs beside a request
       that has been looked up and has not completed, and a request whose
       CompAck is in the CompAck table has not completed.
   * - Same line, CompAck owed
     - Every later request of the line is served after the CompAck has
       arrived, also while the CompData of a handed-off read still waits for
       memory. Its snoops therefore reach the requester only after the whole
       grant. The requester's own Evict or WriteBackFull can reach the slice
       ahead of its CompAck, because REQ and RSP are not ordered, and is then
       served as if it had come after it (Comp I with R removed, or
       WbGrant).
   * - CompAck and hand-off
     - A CompAck is taken in any cycle after the last flit of its grant has
       left, including the cycle in which its entry hands the line to the
       table. The outcome is the same.
   * - Same set, ways held for CompAcks
     - A request that needs a way waits as in `Back-invalidation`_ while
       every way of the set is held by requests in progress (CompAcks owed
       included) or by damaged entries. A drain or flush walk that passes
       over such a way comes back to it after the CompAck and finishes.
   * - Same transaction number
     - No two outstanding transactions carry the same ``home_txn`` (see
       `CompAck table`_). Which number a grant carries is free within that
       rule.
   * - Same set, other lines
     - No order. Which entry becomes a victim is free within the rule of
       `Back-invalidation`_.
   * - Same agent, other lines
     - No order. Responses to one agent come in any order.
   * - Same data-buffer line
     - Not visible at the ports, except that an AXI ID on the memory port is
       never reused until its transaction has completed.
   * - Same I/O port
     - R bursts come back in AR order and B responses in AW order, whatever
       their IDs. Writes become visible in AW order. A read and a write that
       are in flight together are not ordered.
   * - The two I/O ports
     - Not ordered against each other.
   * - Same region register
     - Not visible at the ports. Counts and register state follow the
       Region filter section of the microarchitecture document.
   * - RetryAck and PCrdGrant
     - As in `Retry and credit grants`_. Which waiting agent gets the next
       free queue slot is fixed by the round-robin order.
   * - Snoop and request of one agent
     - An agent answers a snoop from its state at that moment, whatever it
       has outstanding. A CleanUnique whose copy is snooped away is served as
       ReadUnique, and the agent must accept CompData for it.
   * - APB writes and traffic
     - A register write takes effect within 4 cycles of its access phase.
       Traffic keeps running during a flush, a drain and a way init.

I/O ports
=========

Each I/O port is an AXI4 slave with 256-bit data and 4-bit IDs. It accepts
INCR and WRAP bursts with narrow and unaligned transfers, and it takes full
physical addresses. The system interconnect splits bursts at 64-byte
boundaries and routes them to slices on PA[8:6], so every burst lies within
one line and is served as one line request of the flows above. The port
checks each burst and answers without any access or snoop in these cases, in
this order:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Burst
     - Response
   * - ``burst`` = FIXED or the reserved value 3, ``size`` above 5, or WRAP
       with a length other than 2, 4, 8 or 16 beats
     - SLVERR on every R beat, or on B
   * - A byte outside one 64-byte line, or PA[8:6] not equal to
       ``slice_id_i``
     - DECERR on every R beat, or on B
   * - ``lock`` = 1 (exclusive)
     - Performed as a normal access and answered OKAY, never EXOKAY

The W beats of a refused write are taken and dropped, and refused bursts keep
their place in the port's response order. The R beats of a refused read
carry zero data. ``cache``, ``prot`` and ``qos`` are ignored. A port may
hold ``w_ready`` low until the write's AW handshake, and W strobes outside a
beat's own byte lanes are ignored.

A port holds at most ``IoBufMax`` (8) bursts that have not been answered,
refused ones included, and keeps ``aw_ready`` and ``ar_ready`` low while it
is full. A write is answered at its B handshake and a read at the handshake
of its last R beat, so a response that is waiting for ``b_ready`` or
``r_ready`` still holds its place. When both AR and AW are offered it takes them in turn. A port
with nothing in flight takes a new burst two cycles after its valid rises.
With CLOCK_GATE.IO0 (IO1) set and the port's clock stopped, it still takes
a burst on the address channel of its last burst (AW after reset) two cycles
after its valid rises, and a burst on the other channel three cycles after.
For example, with CLOCK_GATE = 0xF and port 0 idle for 40 cycles and its
GATED_IO0 counter rising every cycle, an AR that follows an AR is taken two
cycles after ``ar_valid`` rises, and an AR that follows an AW three cycles
after.
A burst may wait one cycle more while
the other address channel holds the turn.

An R beat carries the whole aligned 32-byte half of the line that holds the
transfer, so lanes outside the transfer carry line data too. A write applies
its beats in order, so where two beats write the same byte the later one
wins. ``aw_ready``, ``w_ready`` and ``ar_ready`` stay low until the init walk
has finished.

Memory port
===========

Every memory transaction moves one whole line. The fields of ``mem_ax_t``
are driven as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Value
   * - ``id``
     - A data-buffer line, 0 to ``BufLines`` - 1. The IDs of all outstanding
       reads and writes are different.
   * - ``addr``
     - ``{line, slice_id_i, 6'b0}``
   * - ``len``
     - 1 (two beats)
   * - ``size``
     - 5 (32 bytes)
   * - ``burst``
     - INCR (2'b01)
   * - ``lock``
     - 0
   * - ``cache``
     - 4'b0011
   * - ``prot``
     - 0
   * - ``qos``
     - 0

The read of a line whose entry has handed it to the CompAck table is
served like any other. Its R beats go to the data buffer, and the CompData
leaves from there, so the slice takes the R beats whatever the state of the
POC. The slice never has a read and a write of one line, or two writes,
outstanding together, so an AR for a line is issued only after the B
response of that line's last write.

Beat 0 carries bytes 0 to 31. W beats follow the order of their AWs and
``last`` marks the second beat. Every strobe is set except in the partial
I/O write without dirty data, which carries the burst's strobes. At most
``MaxReads`` (48) reads are outstanding from AR handshake to last R beat, and
at most ``MaxWrites`` (16) writes from AW handshake to B. R beats may come
back in any order and interleaved between IDs. The slice may hold ``r_ready``
and ``b_ready`` low. The memory must never answer EXOKAY.
A write can wait behind reads that ARREADY holds back, so the memory must
not hold ARREADY low until a write arrives.

Errors
======

Filter ECC
----------

Both filter arrays carry SECDED. The narrow array holds, per set, a valid bit
and a 6-bit partial tag for each way. Bit *i* of the partial tag is the XOR of
every tag bit *j* with *j* mod 6 = *i*, over all 27 tag bits at full size. The
wide array holds the full entries. An error is acted on only in the narrow word itself and in wide ways
whose narrow valid bit is set, and it is counted and logged as given in
`Registers`_.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - What happens
   * - Correctable, either array
     - The word is corrected, written back and the operation is redone. The
       ports see only a few extra cycles of latency. Each injected single
       error is counted exactly once.
   * - Uncorrectable, narrow word
     - The operation reads every enabled way and rebuilds the narrow word from
       the wide entries. The ports see only extra latency.
   * - Uncorrectable, wide way
     - See below. The way is damaged and stays so until the next reset.

A damaged way is one whose wide word cannot be corrected. It stays valid,
keeps its region count and is never chosen as a victim, so every line of its
set that shares its partial tag stays covered. A request whose partial tag
matches a damaged way and that finds no error-free way holding its line
treats the line as held by every agent. In Full-map these snoops do not count
against snoop accuracy.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Request
     - Flow on a damaged entry
   * - ReadShared
     - SnpShared to every agent but R. CompData SC if any other agent still
       holds the line after the snoop, UC otherwise, with the data of a
       SnpRespData or from memory.
   * - ReadUnique, CleanUnique
     - SnpUnique to every agent, R included. CompData UD with the data of a
       SnpRespData that had ``pass_dirty`` = 1, otherwise CompData UC from
       memory.
   * - MakeUnique
     - SnpMakeInvalid to every agent, R included, then Comp UD.
   * - Atomic, I/O partial write
     - SnpUnique to every agent, then as in the normal flow.
   * - I/O full-line write
     - SnpMakeInvalid to every agent, then as in the normal flow.
   * - I/O read
     - SnpOnce to every agent. Data from a SnpRespData, otherwise memory.
   * - WriteBackFull
     - SnpOnce to R alone. If R answers SnpRespData (it still holds the line
       dirty), WbGrant and the normal writeback follow. If it answers
       SnpResp, Comp I.
   * - Evict
     - Comp I, no snoop.

After the responses, the slice writes an exact entry for the line into
another way of the set, from the states the agents reported and the grant.
An agent that reports UC or UD, or a requester granted UC or UD, becomes the
owner of a U entry. Otherwise an agent that reports SD becomes the owner of an
O entry. Otherwise any holders form an S entry. With no holder no entry is
written. WriteBackFull and Evict write nothing. Later requests for that line
hit the exact entry and take the normal flows.

A flush or drain walk that meets a damaged way cannot tell which line it
holds, so it keeps the entry valid, sends no snoop for it and decrements no
region register. A count that leaks this way only keeps its register from
freeing, whereas a wrong decrement could free a register that still covers
a held line. The walk moves every other entry as usual, records the way in
WAY_DAMAGED and ends with STATUS.WALK_DAMAGED set. `Way power`_ gives what
happens to the way afterwards.

Memory errors
-------------

The error of a line read is the worse of its two R beats (DECERR over SLVERR
over OKAY). It goes back in the ``err`` field of both CompData flits, of the
AtomicData flit, or of every R beat of an I/O read, and the grant and the
directory change as if there were no error. This holds for a read that has
already handed its line to the CompAck table (see `CompAck table`_), and
the CompAck is still required. An atomic whose read failed
returns the old value that was read, with the error, and does not write
memory. A write error goes back in the B response of an I/O write, and the
directory changes as if there were no error. What memory holds for a line
whose write failed is undefined. The slice does not retry the write, and a
later read returns what memory returns. Every
memory error, read or write, is recorded in the memory-error log, and every
write error sets IRQ_STATUS.WB_ERR.

Other errors
------------

An APB access to an address that the register map does not list gets
PSLVERR, reads return 0 and writes do nothing. Agent behaviour that this
document forbids (a request in a state the request table does not allow, two
requests for one line, ``allow_retry`` = 0 without a grant, a flit without a
credit, a CompAck that was not asked for) has no defined outcome. The
slice's assertions flag the ones it can see.

Reset
=====

The slice has one clock and one reset, so a reset always resets the whole
slice. ``rst_ni`` must be held low for at least four clock cycles. Its fall
takes effect at once, and its rise passes through a two-flop synchronizer,
so the slice's flops leave reset at edge E3. While ``rst_ni`` is low and in
cycles 1 and 2 every output is at its reset value.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Outputs
     - Reset value
   * - ``snp_valid_o``, ``rsp_out_valid_o``, ``dat_out_valid_o``
     - 0
   * - ``req_crd_o``, ``rsp_in_crd_o``, ``dat_in_crd_o``
     - 0
   * - ``mem_req_o`` valids and ``r_ready``, ``b_ready``
     - 0
   * - I/O ``aw_ready``, ``w_ready``, ``ar_ready``, ``b_valid``, ``r_valid``
     - 0
   * - ``apb_rsp_o``
     - ``ready``, ``slverr`` and ``rdata`` 0
   * - ``irq_o``, ``way_power_off_o``
     - 0

Payload fields are undefined while their valid is low. After reset each port
starts as follows.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Port
     - First transfer
   * - APB
     - ``ready`` is low in cycles 1 and 2. An access whose setup phase is in
       cycle 1 completes in cycle 3, with the one wait state that every
       access takes (Registers).
   * - RSP in, DAT in
     - The first credit pulse is in cycle 3 and the rest of the initial
       credits follow on consecutive cycles.
   * - SNP, RSP and DAT out
     - Credit pulses from cycle 3 on are counted. The slice sends nothing
       before it holds a credit.
   * - REQ in, I/O ports
     - After the init walk. The first REQ credit pulse comes no earlier than
       cycle NumSets/NumBanks + 1 and no later than cycle NumSets/NumBanks +
       32 (1,025 to 1,056 at full size), provided every bit of
       ``way_power_good_i`` is high from cycle 1. The other ReqLinkDepth - 1
       credits follow on consecutive cycles, and an I/O port takes a burst
       that it was offered during the init walk in the same cycle as the
       first REQ credit.
   * - Memory port
     - The slice starts no memory transaction before the init walk ends.

The init walk starts only when the synchronized ``way_power_good_i`` is all
ones, and it writes an invalid entry and narrow word into every way of every
set, four banks in parallel. STATUS.INIT_DONE is set in the cycle of the first
REQ credit pulse.

With ``test_en_i`` high, ``rst_ni`` passes around the synchronizer, so the
flops leave reset at edge E1 and the outputs hold their reset values only
while ``rst_ni`` is low. Every cycle in the table above then comes two cycles
earlier, except for APB. For example, the first RSP-in and DAT-in credit
pulses are in cycle 1, and at full size the first REQ credit pulse comes in
cycles 1,023 to 1,054. An APB access whose setup phase is in cycle 1 still
takes its wait state and completes in cycle 3.

A reset in mid-traffic loses every transaction, credit, directory entry and
region register, and it returns every register to its reset value. The link
partners, the agents, the memory, the I/O masters and the way power switches
must be reset with the slice. Agents drop every line of this slice without
writing it back, and the memory keeps its contents, except that a write whose
B response had not been received may or may not have happened. After the
reset, memory contents are the reference for every line.

Way power
=========

Software or the automatic controller chooses which filter ways are enabled
through WAY_ENABLE. Clearing a bit starts a drain of that way. The way takes
no more allocations but is still looked up, and the drain walk
back-invalidates each of its entries. An entry whose line has a request past
its lookup and not yet complete is passed over and visited again, in rounds
REVISIT_WAIT cycles apart, until that request has completed. When the way
holds no valid entry and the walk's last writes have reached the array, its
``way_power_off_o`` bit goes high. From then on the way is neither read nor
written, and its contents are lost.

The power-off bit and the way's ``way_power_good_i`` bit form a four-phase
handshake with the way's power switch:

#. The slice raises ``way_power_off_o[w]`` at the end of the drain.
#. The switch cuts the supply of way *w*, or decides not to, and lowers
   ``way_power_good_i[w]``.
#. Once the WAY_ENABLE bit is set again and power-good has been seen low
   through the two-flop synchronizer, the slice clears the power-off bit.
#. The switch restores the supply and raises power-good. Once that rise has
   been seen, the walk engine writes invalid entries into the way in every
   set (NumSets/NumBanks cycles, 1,024 at full size), and the way then takes
   allocations again.

The way takes no reads, writes or allocations from the power-off until that
walk ends. Setting the bit of a way that is still draining stops the drain,
and the way takes allocations again with the entries it still holds.
Clearing the bit of a way that waits for power-good leaves its power-off bit
low until power-good has been seen high, and the way then goes back to
power-off without a way init walk.

The slice changes the power-off bit only after power-good has answered its
present value, so a power-good level from before a change of the bit never
counts, and the switch may take any number of cycles to act. For way *w*,
with cycle F a cycle in which ``way_power_off_o[w]`` falls and cycle P the
first cycle from F on in which ``way_power_good_i[w]`` is high:

- ``way_power_off_o[w]`` falls in cycle *k* only if ``way_power_good_i[w]``
  was low in cycle *k* - 3 and the bit was high in cycles *k* - 3 to
  *k* - 1. It rises in cycle *k* only if power-good was high in cycle
  *k* - 3 and the bit was low in cycles *k* - 3 to *k* - 1.
- The way init walk writes its first row no earlier than cycle P + 3, and
  WAY_STATUS.ENABLED[w] reads 1 no earlier than cycle P + 3 +
  NumSets/NumBanks.

The switch must keep these rules for way *w*:

- Power-good is low in every cycle from the first cycle of a cut of the
  supply until the supply is fully back. It does not glitch.
- Power-good falls only in a cycle in which ``way_power_off_o[w]`` is high,
  and rises only in a cycle in which the bit is low.
- While the bit is high, power-good must fall at some point, and while it is
  low, power-good must rise once the supply is back. The slice sets no time
  limit on either.

For example, an ideal switch cuts the supply in cycle C while the power-off
bit is high and lowers power-good in the same cycle, then restores the supply
1,500 cycles after the bit falls. The bit then falls in cycle C + 3 at the
earliest, and at full size WAY_STATUS.ENABLED[w] reads 1 no earlier than
cycle C + 3 + 1,500 + 1,027. Connecting each bit of ``way_power_good_i`` to
the inverse of ``way_power_off_o`` also keeps the rules. Power-good then
falls in the cycle in which the bit rises and rises in the cycle in which it
falls, so a way comes back as soon as its bit is set and its way init walk
has run.

A switch that never lowers power-good keeps the power-off bit high and the way
closed, and so does a power-good input tied high. Power-good falling while the
power-off bit is low breaks these rules. The slice then goes on using the way,
WAY_POWER.POWER_GOOD shows the fall, and the contents of the way are
undefined.

The phases of a way that is powered off or on its way back read as follows.
WAY_STATUS.ENABLED and WAY_STATUS.DRAINING are 0 in each of them, and
WAY_POWER.POWER_GOOD shows the synchronized power-good.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Phase
     - ``way_power_off_o[w]``
     - Counts in STATUS.WAY_INIT_BUSY
     - Allows a settled cycle
   * - Powered off, WAY_ENABLE bit clear
     - 1
     - No
     - Yes
   * - Powered off, bit set, power-good not yet seen low
     - 1
     - Yes
     - No
   * - Waiting for power-good to be seen high, bit set or clear
     - 0
     - Yes
     - No
   * - Way init walk queued or running
     - 0
     - Yes
     - No

A reset clears ``way_power_off_o`` at once, so it can end a handshake in any
phase, and the power switches are reset with the slice (Reset). A switch in
reset begins no cut, even one that it had decided on before, and it restores
the supply of a way that it has cut, with power-good low until the supply is
back. The synchronizer leaves reset low and first samples
``way_power_good_i`` at edge E3, and the init walk starts only when every
bit has been seen high, so the init walk never writes a way whose supply is
not back.

A drain cannot empty a way that holds a damaged entry. When the drain walk
has passed every set, the slice sets that way's WAY_ENABLE bit again, and the
way takes allocations with the entries it still holds, as if software had set
the bit during the drain. It is not powered off, and no way init walk runs
over it, so the damaged entry stays valid and keeps covering its lines. The
way's WAY_DAMAGED bit is set, and the walk ends with STATUS.WALK_DAMAGED set.
The other ways of the same drain end as usual. STATUS.DRAIN_BUSY clears only
after the way is back in WAY_STATUS.ENABLED, so software that reads
DRAIN_BUSY = 0 finds WAY_ENABLE, WAY_STATUS, WAY_DAMAGED and
STATUS.WALK_DAMAGED already updated. If software writes WAY_ENABLE in the
cycle in which the slice sets the bit again, the bit is set after the write.
Software may clear the bit again, and the drain then runs and ends the same
way.

For example, suppose way 15 holds a damaged entry and 40 clean ones, and
software writes 0x7FFF to WAY_ENABLE. The drain back-invalidates the 40
clean entries, WAY_ENABLE reads 0xFFFF again, WAY_STATUS reads 0x0000FFFF,
WAY_DAMAGED reads 0x8000 and STATUS.WALK_DAMAGED is 1. An agent that held
the damaged entry's line still holds it, and a later request for that line
takes the damaged-entry flow of `Filter ECC`_.

A flush walk back-invalidates every valid entry of every enabled or draining
way, except damaged entries, and comes back to entries whose line has a
request in progress by the same rule as a drain. Traffic goes on meanwhile,
so entries created behind the walk stay. STATUS.FLUSH_BUSY clears, and
IRQ_STATUS.FLUSH_DONE is set, when the walk has passed every set and its BI
entries have completed. With no traffic the directory then holds no valid
entry except damaged ones, every region register that no damaged entry
points to is free, and the registers that damaged entries point to keep one
count for each of them. A flush that met a damaged entry sets its way's
WAY_DAMAGED bit and ends with STATUS.WALK_DAMAGED set, and its ways keep
taking allocations throughout.

The walks (init, flush, drain and way init) run one at a time, in the order
they were asked for. Drains asked for by one write to WAY_ENABLE form one
walk, and so do way inits whose power-good is seen in the same cycle. A
write to WAY_ENABLE that would leave no way enabled is ignored, and so is a
write while CTRL.AUTO_WAYS is set.

In automatic mode (CTRL.AUTO_WAYS = 1) the controller acts whenever no walk
is running or queued and every way is where WAY_ENABLE puts it, so no way is
draining or waiting for its switch. We call such a cycle settled. A way whose
switch does not answer therefore stops the controller. Let E be the
number of set bits of WAY_ENABLE, N the value of OCCUPANCY and F the
controller's floor, described below. In a settled cycle the controller takes
the first of these actions whose conditions hold, and no other:

#. If a victim window that held at least VICTIM_WM victims ended two cycles
   earlier (its last cycle is *k* - 2 for an action in cycle *k*), VICTIM_WM
   is not 0 and E < NumWays, it sets the lowest clear bit and sets F to E + 1.
#. If N < LOW_WM x E, E > MIN_WAYS, E > F, no allocation has taken a victim
   in the last 4,096 cycles, and some set bit of WAY_ENABLE has its
   WAY_DAMAGED bit clear, it clears the highest such bit.
#. If N > HIGH_WM x E and E < NumWays, it sets the lowest clear bit.

A way in WAY_DAMAGED is therefore never chosen for draining again until a
reset, though it still counts in E. Values of MIN_WAYS below 1 act as 1.
LOW_WM and HIGH_WM are entries per enabled way, and software must keep LOW_WM
below HIGH_WM. For example, with LOW_WM = 10, HIGH_WM = 20 and MIN_WAYS = 12,
an occupancy of 100 drains ways 15, 14, 13 and 12 one after the other. An
occupancy of 241 then brings way 12 back, and the controller stays at 13 ways
while N is between 130 and 260.

When an allocation takes a victim in cycle *k*, the controller clears no bit
in cycles *k* + 1 to *k* + 4,096. After a reset the controller acts as if the
last victim was more than 4,096 cycles ago. A victim does not stop a drain
that has already begun.

Low occupancy does not mean that the sets in use have room, so the controller
also counts the victims that allocations take, over victim windows of 4,096
settled cycles in a row with AUTO_WAYS set. A window begins in the first such
cycle and again in the cycle after each window ends. A cycle that is not
settled, or in which AUTO_WAYS is 0, abandons the window in progress, so a
window never counts the victims taken while a way drains or comes back. A
window that ends with VICTIM_WM victims or more shows that the enabled ways
are too few for the sets in use, and the first action gives one way back. The
way then powers up and is initialized exactly as after a software enable.

The floor F keeps the controller from draining that way again while the load
is the same. F is 0 after reset. It returns to 0 when AUTO_WAYS is cleared,
and when N is at most the value of OCCUPANCY in the cycle of the enable that
set F, minus NumSets (one way of entries). For example, at the shipped size
with LOW_WM = 4,096, HIGH_WM = 0xFFFF and MIN_WAYS = 1, a steady stream that
keeps just under 32,768 entries lets the controller drain to 8 ways. If the sets
in use need 9 ways, allocations take victims from then on, the next window
passes VICTIM_WM, and way 8 comes back with F = 9. The controller then stays
at 9 ways until N falls by 4,096 entries. Software that sets the ways
directly is not affected by victims or by F.

WAY_DRAINS counts ways whose power-off bit rose at the end of a drain, and
WAY_ENABLES counts ways that were enabled again after their way init walk.

Registers
=========

The registers sit on the APB4 port, 32 bits wide at word addresses within a
4 KiB space. Address bits [1:0], ``strb`` and ``prot`` are ignored, so every
write writes the whole register. Reserved bits read 0 and ignore writes.
Writes to read-only registers are ignored without an error. Only addresses
outside the map get PSLVERR.

Every access takes exactly one wait state: ``ready`` is low in the first
cycle of the access phase and high in the second. A read returns the
register as it was in the first cycle of the access phase, and a write takes
effect at the edge that ends the access phase. For example, a read whose
setup phase is in cycle 10 samples the register in cycle 11 and completes
in cycle 12.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 22 10 16 40

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x44484E00
     - Identity and version
   * - 0x004
     - BUILD0
     - RO
     - see fields
     - Agents, ways, region registers, directory kind
   * - 0x008
     - BUILD1
     - RO
     - see fields
     - Sets, queue entries, buffer lines
   * - 0x010
     - CTRL
     - RW
     - 0
     - Flush start, region-skip disable, automatic way control
   * - 0x014
     - STATUS
     - RO
     - 0
     - Walk state
   * - 0x020
     - WAY_ENABLE
     - RW
     - all ways
     - Ways that should be enabled
   * - 0x024
     - WAY_STATUS
     - RO
     - 0
     - Ways enabled and ways draining
   * - 0x028
     - WAY_POWER
     - RO
     - 0
     - Power-off outputs and synchronized power-good inputs
   * - 0x02C
     - WAY_DAMAGED
     - RO
     - 0
     - Ways in which a walk found a damaged entry
   * - 0x030
     - LOW_WM
     - RW
     - 0
     - Drain watermark, entries per enabled way
   * - 0x034
     - HIGH_WM
     - RW
     - 0xFFFF
     - Enable watermark, entries per enabled way
   * - 0x038
     - MIN_WAYS
     - RW
     - 1
     - Fewest ways the automatic controller leaves enabled
   * - 0x03C
     - OCCUPANCY
     - RO
     - 0
     - Valid directory entries
   * - 0x040
     - CLOCK_GATE
     - RW
     - 0xF
     - Clock-gate enables
   * - 0x044
     - REVISIT_WAIT
     - RW
     - 0x40
     - Cycles between revisit rounds of a flush or drain walk
   * - 0x048
     - VICTIM_WM
     - RW
     - 0x10
     - Victims in one window that bring a way back
   * - 0x050
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables
   * - 0x060
     - ECC_LOG
     - RO, W1C
     - 0
     - First logged filter ECC error
   * - 0x064
     - ECC_CORR_COUNT
     - RO, WC
     - 0
     - Correctable errors
   * - 0x068
     - ECC_UNCORR_COUNT
     - RO, WC
     - 0
     - Uncorrectable errors
   * - 0x06C
     - ECC_INJECT
     - RW
     - 0
     - Error injection
   * - 0x070
     - MEM_ERR_LOG
     - RO, W1C
     - 0
     - First logged memory error
   * - 0x074
     - MEM_ERR_ADDR_LO
     - RO
     - 0
     - Its line's address, PA[31:0]
   * - 0x078
     - MEM_ERR_ADDR_HI
     - RO
     - 0
     - Its line's address, PA[47:32] in bits [15:0]
   * - 0x080
     - COUNTER_CTRL
     - RW
     - 0
     - Counter freeze and clear
   * - 0x100 to 0x264
     - counters
     - RO
     - 0
     - 45 event counters of 64 bits

Access types are RO (read only), RW (read and write), W1C (writing 1 clears
the bit), W1S (writing 1 starts an action and the bit reads 0) and WC (any
write clears the register).

.. list-table:: Fields
   :header-rows: 1
   :widths: 18 18 10 10 44

   * - Register
     - Field
     - Bits
     - Access
     - Meaning
   * - ID
     - IDENT
     - 31:8
     - RO
     - 0x44484E (ASCII "DHN")
   * - ID
     - VERSION
     - 7:0
     - RO
     - 0x00 before release 1.0, which will read 0x01
   * - BUILD0
     - AGENTS
     - 7:0
     - RO
     - ``NumAgents`` (16 or 64)
   * - BUILD0
     - WAYS
     - 12:8
     - RO
     - ``NumWays`` (16)
   * - BUILD0
     - REGIONS
     - 23:16
     - RO
     - ``NumRegions`` (64)
   * - BUILD0
     - POINTER
     - 24
     - RO
     - 1 in the Pointer build, 0 in Full-map
   * - BUILD1
     - SETS
     - 15:0
     - RO
     - ``NumSets`` (4,096)
   * - BUILD1
     - POC_ENTRIES
     - 23:16
     - RO
     - ``PocEntries`` (64)
   * - BUILD1
     - BUF_LINES
     - 31:24
     - RO
     - ``BufLines`` (64)
   * - CTRL
     - FLUSH
     - 0
     - W1S
     - Start a flush walk. Ignored before INIT_DONE and while a flush is
       running or queued.
   * - CTRL
     - SKIP_DISABLE
     - 1
     - RW
     - While 1, every region lookup reports a hit, so every request reads
       the directory. Region counting goes on as usual.
   * - CTRL
     - AUTO_WAYS
     - 2
     - RW
     - Automatic way shutdown, see `Way power`_.
   * - STATUS
     - INIT_DONE
     - 0
     - RO
     - The init walk has finished.
   * - STATUS
     - FLUSH_BUSY
     - 1
     - RO
     - A flush walk is running or queued.
   * - STATUS
     - DRAIN_BUSY
     - 2
     - RO
     - A drain walk is running or queued.
   * - STATUS
     - WAY_INIT_BUSY
     - 3
     - RO
     - A way is waiting for power-good or has its way init walk queued or
       running, or its WAY_ENABLE bit is set while it is still powered off.
   * - STATUS
     - WALK_DAMAGED
     - 4
     - RO
     - The last flush or drain walk to end left a damaged entry in place.
       Written at the end of every flush or drain walk, before its
       FLUSH_BUSY or DRAIN_BUSY clears, and cleared by reset.
   * - WAY_ENABLE
     - WAYS
     - NumWays-1:0
     - RW
     - Bit *w* set asks for way *w* to be enabled. Reset value all ones.
   * - WAY_STATUS
     - ENABLED
     - 15:0
     - RO
     - Way takes allocations (powered, initialized and not draining).
   * - WAY_STATUS
     - DRAINING
     - 31:16
     - RO
     - Way is draining or queued for a drain, or drained and waiting for
       the end of its walk.
   * - WAY_POWER
     - POWER_OFF
     - 15:0
     - RO
     - The value of ``way_power_off_o``.
   * - WAY_POWER
     - POWER_GOOD
     - 31:16
     - RO
     - ``way_power_good_i`` after its synchronizer.
   * - WAY_DAMAGED
     - WAYS
     - 15:0
     - RO
     - Bit *w* is set when a flush or drain walk meets a damaged entry in way
       *w*, and only a reset clears it. A damaged entry that only requests
       have met does not set it.
   * - LOW_WM
     - VALUE
     - 15:0
     - RW
     - Entries per enabled way
   * - HIGH_WM
     - VALUE
     - 15:0
     - RW
     - Entries per enabled way
   * - MIN_WAYS
     - VALUE
     - 4:0
     - RW
     - Ways
   * - OCCUPANCY
     - VALUE
     - 16:0
     - RO
     - Valid entries in the directory arrays, damaged ways included and BI
       entries excluded.
   * - CLOCK_GATE
     - ALU, IO0, IO1, WALK
     - 0, 1, 2, 3
     - RW
     - 1 lets the gate of the atomics ALU, I/O port 0, I/O port 1, or the
       walk engine and the BI tracker stop its clock when idle. 0 keeps that
       clock running.
   * - REVISIT_WAIT
     - VALUE
     - 15:0
     - RW
     - Cycles a flush or drain walk waits before it visits again the sets
       it passed over for held entries, counted from the first such set or
       from the end of the previous round. 0 starts the next round at once.
   * - VICTIM_WM
     - VALUE
     - 15:0
     - RW
     - Victims in one victim window that make the automatic controller
       enable a way, see `Way power`_. 0 turns that rule off. The reset
       value of 16 is just under 1% of the allocations that a window holds
       at the read bandwidth target.
   * - IRQ_STATUS
     - ECC_CORR
     - 0
     - W1C
     - A correctable filter error was seen.
   * - IRQ_STATUS
     - ECC_UNCORR
     - 1
     - W1C
     - An uncorrectable filter error was seen.
   * - IRQ_STATUS
     - WB_ERR
     - 2
     - W1C
     - A memory write got SLVERR or DECERR.
   * - IRQ_STATUS
     - FLUSH_DONE
     - 3
     - W1C
     - A flush walk has finished.
   * - IRQ_ENABLE
     - ECC_CORR, ECC_UNCORR, WB_ERR, FLUSH_DONE
     - 0, 1, 2, 3
     - RW
     - ``irq_o`` is high while a bit is set in both IRQ_STATUS and
       IRQ_ENABLE, following them at most one cycle later. A cause that is
       set in the cycle of a W1C write stays set.
   * - ECC_LOG
     - VALID
     - 0
     - W1C
     - A record is held. Writing 1 clears the whole register.
   * - ECC_LOG
     - UNCORR
     - 1
     - RO
     - The record is of an uncorrectable error.
   * - ECC_LOG
     - WIDE
     - 2
     - RO
     - 1 for the wide array, 0 for the narrow array.
   * - ECC_LOG
     - WAY
     - 7:4
     - RO
     - Way of a wide error, 0 for a narrow one.
   * - ECC_LOG
     - SET
     - 31:16
     - RO
     - Set index (the bank is its two low bits).
   * - ECC_CORR_COUNT
     - VALUE
     - 31:0
     - RO, WC
     - Correctable errors seen, saturating.
   * - ECC_UNCORR_COUNT
     - VALUE
     - 31:0
     - RO, WC
     - Uncorrectable errors seen, saturating.
   * - ECC_INJECT
     - ARM
     - 0
     - RW
     - Write 1 to arm. It reads 1 until the injection has happened, and
       meanwhile a write with ARM clear changes nothing, so an armed
       injection cannot be withdrawn. A write with ARM set is ignored as
       well, so WIDE and DOUBLE keep the kind that was armed.
   * - ECC_INJECT
     - WIDE
     - 1
     - RW
     - 1 injects into the wide array, 0 into the narrow array.
   * - ECC_INJECT
     - DOUBLE
     - 2
     - RW
     - 1 flips two bits, 0 flips one.
   * - MEM_ERR_LOG
     - VALID
     - 0
     - W1C
     - A record is held. Writing 1 clears the log and both address
       registers.
   * - MEM_ERR_LOG
     - WRITE
     - 1
     - RO
     - 1 for a write, 0 for a read.
   * - MEM_ERR_LOG
     - RESP
     - 3:2
     - RO
     - The AXI response (2 SLVERR, 3 DECERR), for a read the worse of its
       two beats.
   * - COUNTER_CTRL
     - FREEZE
     - 0
     - RW
     - While 1 no counter changes.
   * - COUNTER_CTRL
     - CLEAR
     - 1
     - W1S
     - Sets every counter to 0.

MEM_ERR_ADDR_LO and MEM_ERR_ADDR_HI hold the address of the line whose read
or write failed, with bits [5:0] 0. For a partial I/O write this is the
line that holds the burst, not the burst's address.

Both logs keep the first error seen while VALID is 0, with one exception. An
uncorrectable filter error replaces a held record of a correctable one. The
two ECC counts go up on every detection, so a damaged way is counted again by
every lookup that reads it. An armed injection inverts bit 0, or bits 0 and 1,
of the next word written into the chosen array, by any operation or walk, and
then ARM clears. Note that an injected error in a wide way whose narrow valid
bit is clear is never seen.

ECC_LOG, MEM_ERR_LOG, the ECC counts and IRQ_STATUS show an error some
cycles after the R beat or B response that carries it, or after the lookup
that meets it, and the number of cycles is free.

Event counters
--------------

Counter *n* has its low word at 0x100 + 8\ *n* and its high word at
0x104 + 8\ *n*. Counters wrap at 2\ :sup:`64`. To read a consistent value,
software freezes the counters or reads high, low and high again. Walk reads
are never counted.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - *n*
     - Name
     - Counts
   * - 0
     - CYCLES
     - Clock cycles. Unless the counters have been frozen or cleared, a read
       whose setup phase is in cycle *k* returns *k* - 1.
   * - 1 + *c*
     - REQ\_\ *class*
     - Requests of class *c* that got an entry. A RetryAck'd flit is not
       counted, its accepted resend is.
   * - 10 + *c*
     - NO_ARRAY\_\ *class*
     - Requests of class *c* whose first lookup read neither array. The
       first lookup is the request's first pass through the filter
       pipeline, whatever that pass decides. A request whose first pass
       meets a correctable filter error is counted by that pass, and the
       lookup redone after the correction is not counted. Nor is a lookup
       made again after the request waited behind a BI entry, for a way or
       for a free BI entry. A request that reaches the slice while a BI
       entry of its line is in flight is counted by its first pass, which
       may come before or after its wait, so whether it counts is free.
   * - 19 + *c*
     - NO_WIDE\_\ *class*
     - Requests of class *c* whose first lookup read no wide way (the
       NO_ARRAY ones included).
   * - 28
     - NARROW_BITS
     - Narrow word bits read by request lookups, every pass included (120 a
       read at 16 ways).
   * - 29
     - WIDE_BITS
     - Wide word bits read by request lookups, every pass included (62 a way
       in Full-map, 77 in Pointer).
   * - 30
     - BASELINE_BITS
     - NumWays wide words for every request counted in REQ (992 a request in
       Full-map, 1,232 in Pointer).
   * - 31
     - SNOOPS
     - SNP flits sent.
   * - 32
     - RETRY_ACKS
     - RetryAck flits sent.
   * - 33
     - CREDIT_GRANTS
     - PCrdGrant flits sent.
   * - 34
     - BI_ENTRIES
     - BI entries allocated, for victims, drains and flushes.
   * - 35
     - DAT_FLITS_OUT
     - DAT flits sent.
   * - 36
     - MEM_READS
     - AR handshakes on the memory port.
   * - 37
     - MEM_WRITES
     - AW handshakes on the memory port.
   * - 38
     - WAY_DRAINS
     - Ways powered off at the end of a drain.
   * - 39
     - WAY_ENABLES
     - Ways enabled again after their way init walk.
   * - 40 + *g*
     - GATED\_\ *unit*
     - Cycles in which the clock of unit *g* was stopped: 0 atomics ALU,
       1 I/O port 0, 2 I/O port 1, 3 walk engine, 4 BI tracker. Cycles with
       ``test_en_i`` high are not counted.

The class number *c* is that of ``req_class_e``: 0 ReadShared, 1 ReadUnique,
2 CleanUnique, 3 MakeUnique, 4 WriteBackFull, 5 Evict, 6 atomics, 7 I/O read,
8 I/O write. A narrow word holds NumWays x 7 data bits plus their check bits,
and a wide word is ``dhn_pkg::dir_payload_w`` plus its check bits.

Completion bound
================

Every accepted request completes within the bound below, provided the
environment keeps the rules of this document. Let

* Lm be the longest time the memory takes from an AR or AW handshake to the
  last R beat or the B handshake, ready stalls included,
* Ls the longest time an agent takes from a SNP flit to the last flit of its
  answer reaching the slice,
* Lc the longest time a requester takes from the last flit of a grant to its
  CompAck or last WbData flit reaching the slice, the longest time an agent
  takes from a PCrdGrant to its resend reaching the slice, and the longest
  delay of any credit return,
* k the number of requests and BI entries ahead of the request on its line
  when it is accepted. For an I/O burst, k also counts the earlier bursts of
  the same port that have not completed. For an agent request, k also counts
  every request ahead of it in the request queue when it is accepted, and
  the I/O bursts of its line that are served before it although they were
  accepted after it (see `Where requests meet`_).

The request completes, and its last response leaves the slice, within T
cycles::

  T = (k + 1) * (3 Lm + 2 Ls + Lc + 2 NumAgents + 512)
      + 4 Lm + 2 Ls + 4 NumSets/NumBanks + 4096

counted from its acceptance (the cycle of its accepted REQ flit, or of the AR or
last W handshake of an I/O burst). For example, with Lm = 200, Ls = 60 and
Lc = 20 in Full-map, a request with nothing ahead of it completes within
10,396 cycles.

A PCrdGrant follows its RetryAck within T for k = 2 j NumAgents, where j is
the number of PCrdGrants owed to that agent when the RetryAck is sent, its
own included. Grants go round-robin, so at most j NumAgents grants are sent
up to and including this one, and each waits at most for one resend and for
one queued request to be given an entry.

Targets and their measurement
=============================

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Target
     - Required
     - Measurement
   * - Tag reads avoided
     - 70% on private streaming with 64 region registers
     - Counted per request. A request whose first lookup reads any wide way
       is one tag-array read, and the baseline is one tag-array read for
       every request counted in REQ. The figure is the sum of
       NO_WIDE\_\ *c* over the sum of REQ\_\ *c*, taken over all nine
       classes for the run, with the counters cleared at its start. It is
       reported for private streaming, producer-consumer and the
       read-mostly table, at 16, 32 and 64 region registers, together with
       the share that read neither array (NO_ARRAY\_\ *c* over
       REQ\_\ *c*, summed the same way), both ratios for every class, and
       the tag-array bits avoided, 1 - (NARROW_BITS + WIDE_BITS) /
       BASELINE_BITS. The bit figure is reported beside the target and is
       not the target.
   * - Read bandwidth
     - 0.45 lines a cycle
     - Steady streaming at 8 requests outstanding per agent (aligned and
       staggered) and at 16 (aligned), and in the Pointer build, whose
       agents are single cores, at 2 and 4 per agent (aligned), which keep
       the same numbers of requests in flight. Every agent's cache is already full and it reads lines that nobody holds in
       order, so every read is followed by the Evict of an older line. The
       agents' buffers are 4 MiB apart (aligned), or that plus 67 lines per
       agent (staggered). The memory answers each read 100 cycles after its
       AR handshake and holds ARREADY, AWREADY and WREADY low on a random
       10% of cycles. Every agent holds its own inputs low on a random 10%
       of cycles behind a per-agent queue of 8 flits in the mesh, and the
       mesh returns the slice's credits as flits leave its slice-side queue.
       Lines are counted as CompData flit pairs sent over 20,000 cycles.
   * - Accept to ARVALID
     - 6 cycles on a region miss, 9 on a lookup with no snoop
     - On an idle slice, the cycle in which ``ar_valid`` first goes high for
       the line minus the cycle of its REQ flit on ``req_valid_i``. A lookup
       with no snoop is a region hit whose directory state needs no snoop
       (I, or S for ReadShared).
   * - Snoop accuracy
     - 0 in Full-map
     - Snoops that reach an agent holding the line in I with no Evict or
       WriteBackFull outstanding for it. Damaged-entry broadcasts are left
       out. Pointer reports the same count as its overshoot.

The workloads use one agent per cluster, each holding this slice's share of
a 1 MiB L2 (2,048 lines). In Pointer, whose agents are single cores, these
are agents 0, 4, 8 and so on up to 60. Private streaming reads this slice's
share of 4 MiB per agent (8,192 lines, in order). Producer-consumer hands
4 KiB tiles from one agent to the next. The read-mostly table is 256 KiB
read by every agent, with 1% writes.
