====================================
Duncannon-HN slice microarchitecture
====================================

The slice orders every coherent request for its eighth of memory, looks the
line up in an inclusive snoop filter and answers with data from memory, from
the owning agent or from its own buffer. What makes it different from the
prototype is the bank of 64 counting region registers in front of the filter,
and the split of the filter into a narrow per-set word and one wide SRAM per
way. Together they let most requests read no wide way at all, and many read
nothing. This document explains how the units do that, for someone about to
work on one of them. What the ports do is in the interface specification,
which wins wherever the two differ.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - Job
   * - Request ingress
     - ``dhn_ingress``
     - Takes one REQ flit a cycle, gives it a POC entry or a RetryAck, keeps
       per-agent retry counts and hands out PCrdGrants round-robin.
   * - Region filter
     - ``dhn_region_filter``
     - 64 registers of base, mask and 16-bit count. Two lookup ports, the
       choice of register for a new entry, and the one commit port.
   * - Filter pipeline
     - ``dhn_sf_pipe``
     - Four banks of narrow and wide arrays, SECDED, tag compare and the
       decision tables (F0 to F6).
   * - Victim selection and BI
     - ``dhn_victim_bi``
     - Picks the victim in a full set and runs the 8-entry back-invalidation
       tracker, which the drain and flush walks also use.
   * - Point-of-coherence queue
     - ``dhn_poc``
     - 64 transaction entries, the line CAM, the per-line sleep chains and
       the schedulers that feed the other units.
   * - Snoop engine
     - ``dhn_snoop``, ``dhn_dat_in``
     - One SNP flit per target, response counting, and steering of snoop and
       writeback data into the buffer.
   * - Memory master
     - ``dhn_mem_master``
     - AXI4, 256 bits, 48 reads and 16 writes outstanding, IDs are buffer
       lines.
   * - Atomics ALU
     - ``dhn_atomic_alu``
     - Add, swap, compare-swap, min and max on 32 or 64 bits.
   * - I/O port
     - ``dhn_io_port`` (two)
     - AXI4 slave, one line request per burst, strobe merge, in-order
       responses.
   * - Data buffer
     - ``dhn_data_buffer``, ``dhn_dat_egress``
     - 64 lines of 512 bits with byte enables, reservation and free list, and
       the DAT output.
   * - Power and maintenance
     - ``dhn_pm``
     - APB registers, walks, way power, clock-gate enables, ECC log and
       event counters.

The top, ``dhn_slice``, holds the link endpoints (``dhn_link_rx`` for REQ,
RSP and DAT in, ``dhn_link_tx`` for SNP, RSP and DAT out), the RSP output
arbiter between ingress and the POC, the RSP input split (SnpResp to the snoop
engine, CompAck to the POC) and the reset synchronizer. RAMs sit behind
``dhn_sram_1p`` and ``dhn_sram_1r1w``, clock gates behind ``dhn_clock_gate``
and synchronizers behind ``dhn_reset_sync``.

Life of a request
=================

Take a ReadShared from agent 3 for a line nobody holds. In cycle c0 the flit
leaves the REQ link FIFO and the ingress gives it an entry. In c1 the POC
writes the entry and, in the same cycle, compares the line with every active
POC entry (the CAM), with every BI entry, and with the region registers, and
asks the buffer for a line. The region and BI result is registered at the
end of c1 and reaches the entry in c2, so that the region match never shares
a cycle with the entry and memory-job logic. Nothing matches and no region
register covers the line, so the entry is awake, has a buffer line, and
learns in c2 that the line is unheld. It sends its memory read job at once
(AR request in c3, ARVALID in c4). It still goes through the pipeline once,
to allocate its directory entry, and CompData leaves only after that entry
is written and the data is in. An entry picked by F0 in c2 takes the
registered result directly.

Had the line matched an active entry, the new entry would have gone to sleep
at the tail of that line's chain. A chain is a linked list through the POC
entries, and only its head is awake. When the head completes it wakes the
next entry, which then reads the region registers again when it is issued,
because the region state may have changed while it slept. A region result is
kept only by an entry that is awake at allocation, since no other request for
its line can then be in flight.

Every region lookup is made together with a compare against the BI addresses,
and a match counts as a region hit. A line under back-invalidation is still
held by someone until its BI completes, so it must never look unheld.

The cycle between the allocation lookup and its use cannot make the result
wrong. A count that reaches zero in that cycle only leaves a hit that is no
longer needed, which costs a filter read and nothing else. A miss means that
no directory entry holds the line, so no victim choice can pick it before the
result lands, and a BI entry created in c1 holds the allocation off for that
cycle. A register that widens over the line in that cycle does so for another
line, which does not make ours held. An entry that sleeps at allocation
ignores the result and looks the registers up again when it wakes.

Filter pipeline
===============

An awake entry is issued into the pipeline, one operation a cycle across the
four banks.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - F0
     - Pick an operation (POC scheduler or walk) and check the set interlock.
   * - F1
     - Read the narrow word of the set.
   * - F2
     - Narrow SECDED, partial-tag compare, free-way vector, set-full flag.
   * - F3
     - Read the wide ways whose partial tag matched, or every enabled way for
       a victim search, a narrow uncorrectable error or a walk.
   * - F4
     - Wide SECDED, full tag compare, covering region search.
   * - F5
     - Decision: next directory state, victim, region commit, snoop, memory
       and grant plans to the POC. A victim holds F5 for a second cycle.
   * - F6
     - Write the wide way and the narrow word into the bank write queue.

Two operations on the same set are never in F1 to F6 together, so no stage
forwards directory state. The pipeline exports its locked sets (the sets in
F1 to F6 and in the bank write queues, ``6 + NumBanks x WriteQueueDepth``
lock slots) and the POC never issues into a locked set or into the set it
issued last cycle. Writes wait in a small queue per bank and take any cycle in
which their SRAM is not being read. A queued write keeps its set locked until
it is done.

The raw tags are compared in F4 while the syndrome is computed. An operation
whose syndrome is non-zero and correctable makes no decision. Its F6 writes
the corrected word back while the set is still locked, and then it replays.
Without that write it would read the same bad word again and replay forever.

An F5 result is one of four outcomes: proceed with the plan, replay, sleep
behind a BI entry (the line matched one that was created after this entry was
accepted), or wait (the BI tracker is full or every way of the set is
excluded) until any BI entry or any POC entry of the same set completes.

Entry formats
-------------

The narrow word of a set holds, for each way, a valid bit and the partial
tag tag[5:0], under one SECDED code (16 x 7 + 8 = 120 bits). The wide entry
is the authoritative copy. Every change of an entry, freeing included, is
written to its wide way, and the narrow word always equals what the wide
entries imply.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Wide field
     - Full-map
     - Pointer
   * - Tag (line[38:12])
     - 27
     - 27
   * - State (I, S, U, O)
     - 2
     - 2
   * - Sharers
     - 16-bit presence vector
     - coarse bit, 3-bit pointer count, four 6-bit pointers or a 16-bit
       group vector in the same 24 bits
   * - Owner
     - 4
     - 6
   * - Region register index
     - 6
     - 6
   * - Payload
     - 55
     - 69
   * - SECDED check bits
     - 7
     - 8
   * - Stored word
     - 62
     - 77

The wide payload is packed from bit 0 upwards in the order of the table
(tag, state, sharers, owner, region index), and in Pointer the sharers field
is the coarse bit, then the pointer count, then the 24 pointer or group bits.
The narrow slot of way *w* holds bits 7\ *w* to 7\ *w* + 6, the valid bit
lowest and the partial tag above it. The check bits sit above the payload in
both words. Only ``dhn_sf_entry_pack`` and ``dhn_sf_entry_unpack`` know the
bit order in the RTL.
The decoded form that leaves the pipeline is ``dhn_pkg::dir_info_t``, with
holders as a 64-bit agent vector in which a coarse group sets all four bits.

Arrays on ASAP7
---------------

The RAM wrapper keeps arrays of up to 4,096 bits in flops and tiles larger
ones from the fakeram macro that covers the shape with the least area. The
wide array is one ``dhn_sram_1p`` per way per bank, so a single way can be
read or written on its own.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Array
     - Shape per instance
     - Full size (4,096 sets)
     - Layout size (512 sets)
   * - Wide, Full-map
     - rows x 62, 64 instances
     - 1,024 x 62, four ``fakeram_256x64`` each
     - 128 x 62, one ``fakeram7_128x64`` each
   * - Wide, Pointer
     - rows x 77, 64 instances
     - 1,024 x 77, four ``fakeram_256x128`` each
     - 128 x 77, two ``fakeram7_128x64`` each
   * - Narrow
     - rows x 120, 4 instances
     - 1,024 x 120, four ``fakeram_256x128`` each
     - 128 x 120, two ``fakeram7_128x64`` each
   * - Data buffer
     - 64 x 256 with byte enables, 2 instances
     - four ``fakeregfile_64x64`` each
     - same
   * - Region registers, POC, BI
     - flops
     - flops
     - flops

fakeram has no write mask, which is fine because every filter write is a
whole word. The buffer needs byte enables, so it uses the 1R1W fakeregfile
with its bit mask.

Region filter
=============

Register *i* has ``valid_q[i]``, ``base_q[i]``, ``mask_q[i]`` (1 means the bit
must match) and ``count_q[i]``. It covers line L when it is valid and
``((L ^ base) & mask) == 0``. Testbenches read these four arrays by name for
the invariant check.

A new directory entry is counted under a register chosen by these rules, in
order:

#. the lowest-index valid register that covers the line and whose count is
   below 65,534,
#. otherwise the lowest free register, which takes base = L and an exact
   mask,
#. otherwise the register whose widening to cover L clears the fewest mask
   bits (popcount of ``mask & (base ^ L)``), lowest index on a tie, never one
   whose count is 65,531 or more when its operation leaves F1.

The limits sit below 65,535 on purpose. Up to four operations ahead of one in
F1 can commit to the same register before it reaches F5, and the operation in
F5 ahead of one in F4 can add one more, so a register chosen under these
limits can never be pushed past 65,535. The pipeline model found the overflow
that a limit of 65,535 allows (two back-to-back allocations in different sets
choosing a register one below saturation).

The covering search runs in F4 and the widening cost over F1 to F4, each from
the register state of its own cycle. F5 corrects the choice only against the
commit of the previous cycle. If the chosen register freed in that cycle it
is re-initialized for L, and a widened mask is always recomputed from the
register's current base and mask. A register that freed two or more cycles
earlier has already been seen by F4, so nothing older needs correcting.

The commit port takes one increment and two decrements a cycle (decrement 0
from F5, decrement 1 from a completing BI entry), possibly on the same
register. A register whose count reaches zero in that cycle frees, unless it
also takes the increment. A count is decremented in F5 when an entry leaves
the directory by an Evict, a WriteBackFull, an atomic or an I/O write, and
when a BI entry completes for a victim, drain or flush entry. A victim's
count is therefore still held while its BI runs, so its line stays covered.
The invariant is that each count equals the directory entries plus the active
BI entries that point to the register, and every such entry's line is covered
by it. A damaged way keeps its count until the next reset.

Victims and back-invalidation
=============================

When an allocation finds the set full, F3 reads every enabled way, and the
victim is chosen in the cycle after F5 (F5 holds two cycles). The candidates
are valid ways that are enabled, not draining, not damaged and not recorded
by an active POC entry. The POC returns the recorded ways of the set one cycle
after F3 asks. Among the candidates the one with the fewest holders wins (a
coarse group counts as four), with a rotating tie-break. F5 moves the victim
into a BI entry and writes the new entry into that way at once, so the
requester does not wait for the back-invalidation.

A BI entry reserves any free buffer line, snoops every holder with SnpUnique
(``home_txn`` = 64 plus its index), writes dirty data back, and completes when
the write has its B response or at once when there was no dirty data. Then
it decrements the region count, frees its buffer line and wakes the next
entry of its line chain, at whose head it was placed when it was created.

An entry accepted before the victim was chosen may still meet it later,
because POC entries learn their set and way only from their own lookup. Every
operation therefore checks the BI addresses in F5 and, on a match, goes back
to sleep in its place in the chain. The flush and drain walks use the same
candidate rules and come back to a way that an active POC entry had recorded.

Buffer and entry reservations
=============================

A data-buffer line is reserved before any data can arrive for it: before a
memory read is issued, before a WbGrant is sent and before a snoop that can
return data is sent.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Holder
     - Rule
   * - Agent read-type request (ReadShared, ReadUnique, CleanUnique, atomic)
     - Reserves at allocation if it is awake and more than ``AgentBufFloor``
       (10) lines are free, otherwise before it is next issued awake. An entry
       that sleeps at allocation reserves only after it wakes. An entry that
       goes back to sleep (behind a BI entry) before its memory read is
       issued returns its line. A forwarded read returns its line when the
       owner has forwarded.
   * - WriteBackFull whose requester is the owner
     - Reserves before its WbGrant, under the same floor.
   * - BI entry
     - Any free line, so a dirty victim can always be written back.
   * - I/O port
     - Up to ``IoBufMax`` (8) lines, taken in the port's own request order,
       and one line per port is kept for that port alone.

The rule that only awake entries hold lines matters. If sleeping entries
reserved at allocation, a burst of same-line requests could hold every agent
line while the head of their chain waits for one. The I/O rule follows the
same idea, because a port returns data in order and must be able to finish
its oldest request.

Of the 64 POC entries, one is kept for each I/O port and agents use at most
62. A RetryAck'd agent is owed a PCrdGrant, and grants are handed out
round-robin as entries free up. Each grant reserves its entry until the
agent resends with ``allow_retry`` = 0.

An entry is handed back to the ingress as soon as it waits only for its
CompAck, not when it retires. The PCrdGrant and the resend then travel while
the CompAck does, instead of after it, and an agent that reuses its request
slot on CompData finds an entry free instead of getting RetryAck. The POC
still allocates at most 62 agent entries, so a request that arrives before
the CompAck waits in the ingress's admission register for it. RetryAcks
queue in the ingress (four deep) apart from the REQ head, so a credited
resend behind a retried request is not held up by the RSP link.

Snoop engine, memory and data
=============================

The snoop engine takes jobs from the POC and from the BI tracker, round-robin,
and sends one SNP flit per target per cycle by a find-first over the target
vector. It counts responses per ``home_txn`` and, when the last is in,
reports the holders that kept the line and the one that kept it dirty. SnpResp
is always accepted. SnpRespData and WbData beats go into the buffer line that
was reserved for them, so DAT-in is always drained. A WbData flit carries
the POC entry index in ``home_txn``, and the DAT-in router reads that entry's
buffer line from the POC. A SnpRespData flit finds its line through the snoop
engine's record of the job.

The memory master turns a job into a whole-line AXI transaction in one cycle
(registered, bypassing an empty queue) with the buffer line as its ID. Read
beats are written into the buffer as they come, in any order. The DAT egress
reads a line out of the buffer and sends it as two flits, or one for
AtomicData, and frees the line when the job says so.

The atomics ALU runs in its own POC entry once every holder is invalidated
and the data is in the buffer. It is pipelined over read, compute and write
of the buffered line, and one 64-bit add fills its compute stage. The I/O
port merges a partial write over the owner's dirty data in the buffer with
the burst's byte strobes, and writes memory under the strobes when there is
no dirty data.

Power and maintenance
=====================

All walks go through the pipeline's walk port and take F0 when they have an
operation ready. The init walk writes every wide way and narrow word of all
four banks in parallel (NumSets/NumBanks cycles) after reset. REQ credits and
the I/O ready signals are held back until it finishes, while APB works from
the third cycle after reset.

A way is switched off in three steps: it stops taking allocations, the drain
walk issues one BI per valid entry, and when no valid entry is left its
``way_power_off_o`` bit rises. Turning it on is the reverse with one extra
step. The power-off bit clears, ``dhn_pm`` waits until that way's
``way_power_good_i`` bit has come through its two-flop synchronizer, and only
then does the walk engine write invalid entries into the way. The way stays
closed to reads, writes and allocations until that walk ends. Writing a way
whose supply is still ramping would leave random entries behind, which the
narrow rebuild after an uncorrectable error would later trust.

ECC errors are acted on only in ways whose narrow valid bit is set, except
while the narrow word itself is being rebuilt, so a powered-off way never
raises one.

Each clock gate's enable is computed one cycle ahead from pending work (ALU
jobs, I/O AXI valids and queued line requests, walk requests) and can be
forced on from APB.

Deadlock freedom
================

The argument rests on the four protocol rules and on the fact that no
resource a request waits for is itself waiting on a request.

* Snoop responses and snoop data are always sunk. Their buffer line is
  reserved before the snoop goes out, and SnpResp needs no space at all.
* A full POC answers RetryAck and owes a PCrdGrant. Grants go round-robin
  over agents with owed grants and each reserves an entry, so no agent
  starves.
* Memory reads issue only with a buffer line reserved, so the memory can
  always deliver its data.
* The snoop engine has its own queue and SNP credits and never waits on REQ.
  Agents return SNP credits without waiting on their own requests.
* A request admitted into an entry that still waits for its CompAck waits
  for that CompAck, which comes on RSP-in and never waits on REQ.

A POC entry waits only on memory, snoop responses, egress credits, a BI
entry, a buffer line or the entry ahead of it in its chain. Memory, agents
and egress credits answer by rule. A BI entry waits only on snoop responses
and memory. The chain is ordered by arrival with BI entries at its head, so
it has no cycle. Buffer lines are the one pool that could close a loop, and
the reservation rules above keep every holder able to finish: awake agent
entries only, with a floor that leaves lines for BI entries, and in-order
reservation for each I/O port with one line kept for its oldest request.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Path
     - Budget
   * - Accept to ARVALID, region miss
     - 6 cycles: accept (c0), allocation with CAM, region and BI compare and
       buffer reservation (c1), registered region result (c2), AR request
       (c3), ARVALID (c4), one cycle of margin for arbitration.
   * - Accept to ARVALID, lookup with no snoop
     - 9 cycles: accept (c0), allocation (c1), F0 pick (c2), F1 to F5 (c3 to
       c7) with the buffer already reserved, ARVALID from F5 through the
       bypassed AR queue (c8).
   * - Read bandwidth
     - 48 reads outstanding for about 101 cycles each give 0.475 lines a
       cycle against a target of 0.45. DAT-out carries at most 0.45 lines a
       cycle under the measurement, because the testbench returns at most one
       credit a cycle and withholds it on 10% of cycles. A withheld credit
       comes back later but its cycle is lost. 62 agent entries are the
       tighter limit: a line holds its entry for about 107 cycles of memory
       read, about 9 of directory pass ahead of it (almost every line of a
       stream hits a widened region register), and about 20 waiting for
       CompAck, about 140 cycles in all, which gives 0.44. 54 agent buffer
       lines held about 120 cycles give 0.45. The measured figures follow.
   * - Stage logic
     - About 20 gate levels at the slow corner. A 64-way 39-bit CAM compare,
       the region match and one 64-bit add each fit a stage. A pick over 64
       entries fills a stage alone. Widening cost and victim choice take two
       stages each.

Read bandwidth as measured
--------------------------

The figures below are means over the 20,000-cycle window of the bandwidth
test, from the testbench's occupancy monitor (``make measure``, tests
``measure_bandwidth_figures_16``, ``_8``, ``_4`` and ``_stagger``). Every
agent streams through lines that nobody holds, and in the first three
columns every agent's stream starts at the same set. The last column has 16
requests per agent with each agent's stream starting 67 sets after the
previous agent's.

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 12 12

   * - Figure
     - 16
     - 8
     - 4
     - 16, staggered
   * - Lines a cycle
     - 0.359
     - 0.362
     - 0.438
     - 0.434
   * - POC entries active
     - 60.81
     - 61.39
     - 61.56
     - 60.10
   * - POC entries reserved for a granted resend
     - 7.18
     - 6.65
     - 0.00
     - 9.60
   * - Agent entries free or waiting only for CompAck, unreserved
     - 0.36
     - 0.36
     - 8.31
     - 0.43
   * - Entries awaiting their directory pass
     - 14.50
     - 14.73
     - 3.97
     - 2.79
   * - Entries held off by a locked set
     - 8.90
     - 9.05
     - 0.80
     - 0.00
   * - Entries with a memory read pending
     - 37.89
     - 38.23
     - 46.98
     - 46.72
   * - Entries waiting only for CompAck
     - 7.07
     - 7.14
     - 8.88
     - 8.76
   * - Region hits among awake allocations
     - 0.995
     - 0.992
     - 0.995
     - 0.992
   * - Buffer lines held by POC entries
     - 51.92
     - 52.41
     - 51.42
     - 50.30
   * - Buffer lines held through the DAT egress
     - 1.13
     - 1.15
     - 1.56
     - 1.55
   * - Buffer lines unreserved (floor 10)
     - 10.95
     - 10.45
     - 11.02
     - 12.15
   * - Memory reads outstanding
     - 36.74
     - 37.07
     - 45.40
     - 45.11
   * - REQ flits a cycle
     - 0.725
     - 0.725
     - 0.438
     - 0.876
   * - RSP-out flits a cycle
     - 0.725
     - 0.725
     - 0.000
     - 0.876
   * - DAT-out flits a cycle
     - 0.718
     - 0.724
     - 0.877
     - 0.869
   * - Fraction of REQ flits retried
     - 0.505
     - 0.501
     - 0.000
     - 0.504
   * - Cycles the REQ head waits
     - 0.217
     - 0.218
     - 0.553
     - 0.113

A grant can name an entry that still waits for its CompAck, so the active and
reserved entries can add up to more than 62.

With every stream starting at the same set, the POC is full and a line holds
its entry for about 170 cycles, of which about 40 go to waiting for its
directory pass. Grants go round-robin over the agents, so consecutive
admissions are the same position in every agent's stream and fall into one
set, and the set interlock lets one operation of a set at a time through F1
to F6 and its queued write. Staggering the streams removes that wait, and the
figure at 16 requests per agent rises to 0.434. There the entries are full,
RSP-out carries a RetryAck and a PCrdGrant for every line (0.88 flits a
cycle) and DAT-out 0.87 flits a cycle, all close to their limits. At 4
requests per agent nothing is retried, because the entry that an agent's
next request needs is already handed back while the CompAck is in flight.
The buffer floor is reached in every column, but only once the entries are
full, so lowering it would not raise the figure, and it stays at ten.

Before the RetryAck queue and the early hand-back, the same test gave 0.333
lines a cycle at 16 requests per agent, with the REQ head waiting in 18% of
cycles (a retried head waiting for the RSP register) and about 6 entries
reserved for resends. The RetryAck queue alone brought those waits under 1%
but the figure only to 0.334, because the entries were the limit.
