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
     - Takes one REQ flit a cycle into the 128-slot request queue or answers
       RetryAck, feeds the POC from the queue in order, and hands out
       PCrdGrants round-robin.
   * - Region filter
     - ``dhn_region_filter``
     - 64 registers of base, mask and 16-bit count. Two lookup ports, the
       choice of register for a new entry, and the one commit port.
   * - Filter pipeline
     - ``dhn_sf_pipe``, ``dhn_sf_lookup``, ``dhn_sf_resolve``
     - Four banks of narrow and wide arrays, SECDED, tag compare and the
       decision tables (F0 to F6).
   * - Victim selection and BI
     - ``dhn_victim_bi``
     - Picks the victim in a full set and runs the 8-entry back-invalidation
       tracker, which the drain and flush walks also use.
   * - Point-of-coherence queue
     - ``dhn_poc``, ``dhn_poc_store``, ``dhn_poc_compack``
     - 64 transaction entries, the line CAM, the per-line sleep chains, the
       64-slot CompAck table and the schedulers that feed the other units.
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
arbiter between ingress and the POC, the DAT output arbiter between the egress
and the atomics ALU, the RSP input split (SnpResp to the snoop engine, CompAck
to the POC), the ALU's clock gate and the reset synchronizer. RAMs sit behind
``dhn_sram_1p`` and ``dhn_sram_1r1w``, clock gates behind ``dhn_clock_gate``
and synchronizers behind ``dhn_reset_sync``.

Nothing ever stalls the RSP input, so its receiver is built in the register
form of ``dhn_link_rx`` (``AlwaysPopped``). A flit is held for one cycle in a
plain register instead of the FIFO, and ``RspLinkDepth`` still sets the
credits that the receiver grants. The FIFO's read mux cost about 300 ps on
the CompAck path into the POC.

Life of a request
=================

Take a ReadShared from agent 3 for a line nobody holds. In cycle c0 the flit
leaves the REQ link FIFO and the ingress takes it into the request queue.
The queue is empty, so the flit goes straight into the allocation register
that feeds the POC. In c1 the POC writes the entry and compares the line
with every active POC entry (the CAM) and with every BI entry. In the same
cycle the region filter matches the line straight from the ingress's
allocation register and registers the result itself, so no path runs from
the ingress through the POC into the filter and back. Nothing matches in the
CAM, so the entry is awake. In c2 the POC reads the filter's registered
result and ORs in the BI compare that it registered in c1. No register
covers the line, so the entry takes the buffer line that the POC holds for
region misses and starts its memory read job at once (AR request in c3,
ARVALID in c4). It still goes through the pipeline once, to allocate
its directory entry. An entry picked by F0 in c2 carries only its BI compare
and a ``region_late`` flag in the operation, and the pipeline ORs in the
filter's registered result itself. Once F5 has decided, the entry hands its
line to a slot of the CompAck table while the read is still out, and the
entry is free for the next request. The memory master sends the CompData
from the buffer line when the data is in, and the slot keeps the line
ordered until agent 3's CompAck arrives.

The held line is one agent reservation made ahead. Whenever the POC's
register is empty and no entry waits in the reservation scheduler, it asks
the buffer's agent reservation port for a line, so the region miss never
waits on the buffer's answer in its own cycle. When the register is empty in
c2, the read waits for a line from the scheduler like any other read and
sends its memory job a few cycles later. Note that the held line counts
against the agents' floor like the line that the buffer picks ahead for F5.

The ingress's ready comes from POC registers only: the spare entry, the
agents' pool count in ``dhn_poc_io``, the source chosen a cycle ahead, and
a BI insertion. The POC takes a new BI entry into its chains a cycle after
the tracker reports it, so the cycle that closes the allocation stage for
the insertion is known from a register. A request allocated in the report
cycle is found by the insertion and sleeps behind the BI entry, just as a
request allocated a cycle earlier would. The ingress never sees a ready that
depends on its own valid or on another unit.

Most reads of a stream are not region misses, because a widened register
covers the lines just ahead of it. Such a read takes no buffer line at
allocation. It is issued in c2, F5 in c7 finds no directory entry, and the
pipeline sends the memory read itself, with the CompData's requester,
transaction and state, to the memory master. The memory master takes it with
the line that the buffer has picked ahead and the CompAck slot kept for this
path (ARVALID in c8). The POC hears of it in c8 with the registered F5
result, and the entry then hands its line to that slot and frees (see
Filter pipeline). We never hold a POC entry or a buffer line for a read that
is still waiting for F0.

Had the line matched an active entry, the new entry would have gone to sleep
at the tail of that line's chain. A chain is a linked list through the POC
entries, and only its head is awake. When the head completes it wakes the
next entry, which then reads the region registers again before it is issued,
because the region state may have changed while it slept. A region result is
kept only by an entry that is awake at allocation, since no other request for
its line can then be in flight. Woken sleepers, replays and I/O requests,
which have no latency budget, use the filter's second port. The POC sends
the line from a registered pick, registers the BI compare beside it, and
applies the filter's registered result to the entry a cycle later, two
cycles before the entry can issue.

Every region lookup is made together with a compare against the BI addresses,
and a match counts as a region hit. A line under back-invalidation is still
held by someone until its BI completes, so it must never look unheld.

The cycle between the allocation lookup and its use cannot make the result
wrong. A count that reaches zero in that cycle only leaves a hit that is no
longer needed, which costs a filter read and nothing else. A miss means that
no directory entry holds the line, so no victim choice can pick it before the
result lands, and a BI entry reported in c1 is inserted in c2 and finds the
new entry there. A register that widens over the line in that cycle does so
for another line, which does not make ours held. An entry that sleeps at allocation
ignores the result and looks the registers up again when it wakes.

Filter pipeline
===============

An awake entry is issued into the pipeline, one operation a cycle across the
four banks. ``dhn_sf_pipe`` issues operations and walks, keeps the set
interlock and holds the banks, ``dhn_sf_lookup`` covers F2 to F4, and
``dhn_sf_resolve`` covers F5 and F6.

A line's set is its low 12 bits XOR a hash of its tag (``dhn_pkg::set_of``),
whose bit map and purpose the interface specification gives (Addresses and
cycles). The two low bits of the hashed set pick the bank and the rest pick
the row, so line 0x1000 (set 0x9E3) is in bank 3, row 0x278. Without the
hash, the set interlock below would pass the aligned streams one at a time.
The POC hashes once, when it allocates an entry, and keeps the set beside the line.
The hash is five XOR2 levels deep (set bit 8 takes 17 tag bits and its own
line bit) and runs beside the CAM compare of the allocation cycle.
The set then travels with the operation (``pipe_op_t.set``), so F0, the lock
compares and the way-exclusion query never hash. The stored tag is the
unhashed line[38:12], which leaves the tag compare and the partial-tag fold
as they were. Only a line rebuilt from a stored tag and its set needs
``dhn_pkg::line_of`` to undo the XOR. F4 unpacks every way it read into a
``dir_info_t``, line included, so the entries that F5 offers to the victim
choice and moves into the BI tracker come straight from flops. F4 also
decodes the hit entry's holders for the F5 decision, and notes whether they
name the requester. For the rewrite pass it also works out whether the snoops
of the broadcast found no holder, one holder or only the owner, and it finds
the walk's lowest movable way and whether any way has a correctable error, so
F5 takes all of these from flops. Whether an allocation into a full set needs
a victim is known in F4, because it opens the BI tracker's clock gate
(``bi_wake_o``). That flag compares the tags of every bank ahead of the bank
select, against a copy of the request's tag that only its own bank loads,
because the selected words also feed the syndromes and the hit mux and would
reach the port too late.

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
     - Wide SECDED, full tag compare, BI line compare, unpack of every way.
   * - F5
     - Decision: next directory state, victim, snoop, memory and grant plans
       to the POC, and the memory read sent from F5. The covering region
       search runs in the region filter. A victim holds F5 for a second cycle.
   * - F6
     - Region commit from registers. Write the wide way and the narrow word
       into the bank write queue, with the new entry's register index.

Two operations on the same set are never in F1 to F6 together, so no stage
forwards directory state. The pipeline exports its locked sets (the sets in
F1 to F6 and in the bank write queues, ``6 + NumBanks x WriteQueueDepth``
lock slots) and the POC never issues into a locked set or into the set it
issued last cycle. Writes wait in a small queue per bank and take any cycle in
which their SRAM is not being read. A queued write keeps its set locked until
it is done. The head of each queue sits in a register, and its wide codeword
is copied into one register per way, loaded only when the head writes that
way. Each copy then drives the data pins of its own way's macros (four at full
size) rather than all 64 wide macros of the bank.

F0 takes one operation from the POC or one walk step from ``dhn_pm``. The
POC picks round-robin among its awake entries whose set was free in the
previous cycle's lock list and offers the winner with ``op_valid_o``, unless
its set is the one issued in the previous cycle. The pipeline's
``op_ready_o`` and ``walk_ready_o`` leave from registers of their own and
never follow ``op_valid_i`` or the walk port of the same cycle. A ready that
followed ``op_valid_i`` would make a round trip from the POC through the
pipeline and back within a cycle, and one that followed the walk port would
make a path from ``dhn_pm`` through F0 into the POC. When a walk and the POC
both wait they take turns. The pipeline counts the POC as waiting when it
offered an operation in the previous cycle that was not taken, so a walk
step that comes after a cycle with nothing offered goes first and the POC's
operation follows a cycle later. Under load the POC offers on every cycle,
so a pending walk alternates with operations. With no walk pending the ready
is high, so the latency of a lookup does not change.

A walk step first goes into a register in the pipeline, which takes a new
step whenever it is empty or its step is due to issue, so steps can still
come one a cycle. Whether the held step issues in the next cycle is decided
a cycle ahead and registered, together with both readies. The decision
checks the step against the present lock list and bank counts and against a
walk step that enters F1 in the present cycle, because an entry into F1 is
the only way in which the locks and counts can grow from one cycle to the
next. An operation that enters F1 in the same cycle is known too late for
the decision, so the step checks that entry's set and its own bank's ready
again when it issues. If either check fails, F0 stays idle for that cycle,
and a step that ``dhn_pm`` sends meanwhile waits in a spare place behind
the held one. A flush or drain pass needs its set unlocked and room in its
bank, an init row needs an empty pipeline, and a way init row needs neither,
so rows never wait in the spare place. A walk step issues no earlier than
the cycle after its handshake.

The raw tags are compared in F4 while the syndrome is computed. An operation
whose syndrome is non-zero and correctable makes no decision. Its F6 writes
the corrected word back while the set is still locked, and then it replays.
Without that write it would read the same bad word again and replay forever.

An F5 result is one of four outcomes: proceed with the plan, replay, sleep
behind a BI entry (the line matched one that was created after this entry was
accepted), or wait (the BI tracker is full or every way of the set is
excluded) until any BI entry or any POC entry of the same set completes.

F5 also reports every request pass to the event counters in
``pipe_event_t``, with whether it read the narrow word and how many wide ways
it read. NARROW_BITS and WIDE_BITS add up every pass, but NO_ARRAY and
NO_WIDE look only at the first pass of each request. Each POC entry has a
flag that is set at allocation and cleared when the entry issues, and the
flag travels with the operation as ``pipe_op_t.first_pass``. For example,
take an Evict whose line becomes a victim just before the Evict's first
pass. That pass reads the narrow word and no wide way, and the Evict sleeps
behind the BI entry. After the wake it is looked up again and finds no
covering region register, but that pass goes out with the flag clear, so the
Evict adds one to NO_WIDE and nothing to NO_ARRAY. Replays after a corrected
error and lookups after a wait are treated the same way.

Reads sent from F5
------------------

In the whole slice at the slow corner the decision took about 1,020 ps, and
the POC's memory job, CompAck claim and the memory master's read tracker
about 1,600 ps more (``make synth SYN_UNITS=dhn_slice`` at commit
``8d96b42``), so they cannot share F5, yet a lookup with no snoop must reach
ARVALID in c8. The pipeline therefore sends that memory read itself
(``direct_valid_o``, ``direct_job_o``), and no path runs from the F5
registers through the POC. The read is worked out from the F5 registers
alone (tag hit, ECC flags, BI match, free way and victim)
without the decision tables, on a lookup pass that proceeds, for these
requests:

* ReadShared, ReadUnique, CleanUnique or an atomic that misses the
  directory with no damaged way,
* ReadShared that hits an S entry.

A CleanUnique that misses comes from an agent that has lost the line, so it
is served as ReadUnique and reads like one. A CleanUnique that hits never
reads from F5, whether it gets Comp or is served as ReadUnique with snoops.

Each of them gets no snoop and a CompData or atomic grant with no memory
write. The granted state is UC for a miss and SC for ReadShared on S, and
``a_direct_read`` in ``dhn_sf_resolve`` checks both against the decision
tables in every test.

Everything the read needs travels with the operation or sits in a register
one unit away. The operation carries the requester, the transaction and the
line from F0, and a send bit (``direct``) that the POC sets only for an
agent read (ReadShared, ReadUnique, CleanUnique) or atomic whose entry has
no buffer line and no memory read planned, issued or done, and only on a
region hit. A region-miss read or atomic has already planned its read at
allocation, and an I/O read holds its port's line, so neither is ever sent
from F5. The memory master takes the
read when all of these hold in the cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Source
   * - A place in the memory master's F5 queue
     - ``pipe_room_q`` of the memory master, a register (the credit)
   * - A buffer line
     - The data buffer's picked-ahead line register (``ahead_valid_o``,
       ``ahead_idx_o``)
   * - A CompAck slot, for a read that hands off
     - The CompAck table's F5 spare, which the POC sends from its own copy
       of the spare register (``direct_slot_valid_o``, ``direct_slot_o``)
   * - No take in the cycle before
     - ``pipe_sent_q`` of the memory master

The memory master registers the take (``pipe_sent_o``), and the buffer line
and the slot are refilled at the edge after that flag. They still show the
used line and slot in the cycle of the flag, which is why the memory master
skips that cycle. Back-to-back reads from F5 therefore never share a line or
a slot, and the second of two reads in consecutive cycles reads through its
entry. A read that finds no place, no line or no slot is not sent either.
F5 never waits for any of them. A victim holds F5 for two cycles, and the
read leaves only in the second, when the result does.

The POC registers the F5 result and acts on it a cycle later, in the same
cycle as ``pipe_sent_o``, which names the line. An agent read that was sent
hands off at once: the entry keeps only the F5 spare as its slot, the slot
is bound to the entry, and the entry retires into it exactly as after any
other hand-off (see `CompAck table`_). An atomic that was sent
is not handed off. It keeps its entry and the line, and its read completes
to the entry like one the POC issued. A read that was not sent plans its
memory read in its entry and goes through the reservation and memory
schedulers. So does a read that gets no snoop but is not covered above (a
ReadUnique of its own U entry, a rewrite pass).

The memory master's assertions check that no AXI id and no ``home_txn`` is
issued twice while a read with it is out (``a_pipe_id_free``,
``a_pipe_txn_free``, ``a_read_txn_free``), and each POC entry's
``a_one_read`` checks that it has at most one memory read in its life,
which covers one per pass.

Entry formats
-------------

The narrow word of a set holds, for each way, a valid bit and the partial
tag, under one SECDED code (16 x 7 + 8 = 120 bits). The partial tag is the
whole tag folded into six bits by XOR (``dhn_sf_pkg::partial_tag``). Taking
only tag[5:0] would make lines that sit a power of two apart share it. For
example, per-agent buffers placed 512 MiB apart differ only from tag[8]
upwards, so every agent's lines of a set would match each other's slots, and
a lookup would read a wide way for nearly every request. The fold is formed
from a flop in F2 and F5, and from the raw wide word in F4 when the narrow word
is rebuilt. The wide entry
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
   * - Atomic operands
     - 64 x 136, 1 instance
     - three ``fakeregfile_64x64``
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

The commit leaves the pipeline from F6 registers, so the region filter's
count update never shares a cycle with the decision tables. To keep the
choice's timing against the commits exactly as the filter expects, the
pipeline presents the line to the filter from F2, and the filter's own
stages run one stage behind the lookup: the widening cost over F2 to F5 and
the covering search in F5, each from the register state of its own cycle.
The pipeline registers the choice as F5 leaves, and F6 commits it.

The limits sit below 65,535 on purpose. Up to four operations ahead of one in
F2 (those in F3 to F6) can commit to the same register before it reaches F6,
and the operation in F6 ahead of one in F5 can add one more, so a register
chosen under these limits can never be pushed past 65,535. The pipeline model
found the overflow that a limit of 65,535 allows (two back-to-back
allocations in different sets choosing a register one below saturation). The
filter always has a choice, because a register is refused only within a few
counts of saturation and the directory and the BI tracker cannot fill every
register that far. The pipeline's elaboration checks this for the
configuration, so no F5 outcome waits on the choice.

The commit corrects the choice only against the commit of the previous
cycle. If the chosen register freed in that cycle it is re-initialized for L,
and a widened mask is always recomputed from the register's current base and
mask. A register that freed two or more cycles earlier has already been seen
by the covering search, so nothing older needs correcting. The new entry's
register index comes back from the filter in F6. The F5 word leaves that
field zero, and the bank adds the index and its share of the SECDED check
bits as the write enters its queue, which the linear code allows.

The commit port takes one increment and two decrements a cycle (decrement 0
from F6, decrement 1 from a completing BI entry), possibly on the same
register. A register whose count reaches zero in that cycle frees, unless it
also takes the increment. Moving the commit from F5 to F6 changes no count
that anyone reads. The new entry's word enters its bank queue in the same
cycle as its increment, and its POC entry keeps the line's hazard at least
until the cycle after F6, because the POC takes the result a cycle late, so
no allocation can find the line unheld and uncovered in between. A later
decrement only keeps a register valid a cycle longer. A count is decremented
in F6 when an entry leaves
the directory by an Evict, a WriteBackFull, an atomic or an I/O write, and
when a BI entry completes for a victim, drain or flush entry. A victim's
count is therefore still held while its BI runs, so its line stays covered.
The invariant is that each count equals the directory entries plus the active
BI entries that point to the register, and every such entry's line is covered
by it. A damaged way keeps its count until the next reset, so with damaged
entries present a count can only be higher than the invariant says, by at
most one for each damaged entry, and never lower.

Filtering as measured
---------------------

The tag-read target is counted per request (interface specification,
Targets and their measurement). A request whose first lookup reads any wide
way is one tag-array read, so the figure is the share of requests that read
no wide way, NO_WIDE over REQ summed over the classes. Beside it we give the
share that read neither array (NO_ARRAY over REQ), the tag-array bits
avoided, 1 - (NARROW_BITS + WIDE_BITS) / BASELINE_BITS, which is not the
target, and the share of requests whose region lookup at allocation found
no covering register, which the testbench counts. All runs use the shipped
set count. In private streaming every agent reads its whole 4 MiB buffer
once, placed after the previous agent's, 512 MiB apart, or as 4 KiB pages
at random. The Pointer runs stream with agents 0, 4, 8 and so on up to 60.

.. list-table::
   :header-rows: 1
   :widths: 12 30 10 12 12 12 12

   * - Build
     - Workload
     - Registers
     - No wide way
     - Neither array
     - Bits avoided
     - Region misses
   * - Full-map
     - Private streaming, contiguous
     - 64
     - 57.1%
     - 0.0%
     - 85.2%
     - 0.09%
   * - Full-map
     - Private streaming, 512 MiB apart
     - 64
     - 57.1%
     - 0.0%
     - 85.2%
     - 0.09%
   * - Full-map
     - Private streaming, 4 KiB pages
     - 64
     - 51.4%
     - 0.0%
     - 84.2%
     - 0.05%
   * - Full-map
     - Producer-consumer
     - 64
     - 6.2%
     - 0.0%
     - 82.0%
     - 5.37%
   * - Full-map
     - Read-mostly table
     - 64
     - 5.0%
     - 0.0%
     - 82.0%
     - 1.19%
   * - Full-map
     - Private streaming, contiguous
     - 32
     - 57.1%
     - 0.0%
     - 85.2%
     - 0.06%
   * - Full-map
     - Private streaming, 512 MiB apart
     - 32
     - 57.1%
     - 0.0%
     - 85.2%
     - 0.06%
   * - Full-map
     - Private streaming, 4 KiB pages
     - 32
     - 51.2%
     - 0.0%
     - 84.3%
     - 0.04%
   * - Full-map
     - Producer-consumer
     - 32
     - 6.2%
     - 0.0%
     - 82.0%
     - 5.08%
   * - Full-map
     - Read-mostly table
     - 32
     - 4.9%
     - 0.0%
     - 82.0%
     - 0.63%
   * - Full-map
     - Private streaming, contiguous
     - 16
     - 57.1%
     - 0.0%
     - 85.2%
     - 0.04%
   * - Full-map
     - Private streaming, 512 MiB apart
     - 16
     - 57.1%
     - 0.0%
     - 85.2%
     - 0.04%
   * - Full-map
     - Private streaming, 4 KiB pages
     - 16
     - 51.0%
     - 0.0%
     - 84.2%
     - 0.04%
   * - Full-map
     - Producer-consumer
     - 16
     - 6.2%
     - 0.0%
     - 82.0%
     - 2.64%
   * - Full-map
     - Read-mostly table
     - 16
     - 4.8%
     - 0.0%
     - 82.0%
     - 0.48%
   * - Pointer
     - Private streaming, contiguous
     - 64
     - 57.1%
     - 0.0%
     - 87.6%
     - 0.08%
   * - Pointer
     - Private streaming, 512 MiB apart
     - 64
     - 57.1%
     - 0.0%
     - 87.6%
     - 0.09%
   * - Pointer
     - Private streaming, 4 KiB pages
     - 64
     - 51.2%
     - 0.0%
     - 86.6%
     - 0.06%

The Full-map rows come from ``make measure``, tests ``measure_filter_r64``,
``_r32`` and ``_r16``, and the Pointer rows from
``measure_filter_ptr_contiguous``, ``_apart`` and ``_pages``, all at commit
3853922. Every 64-register run misses the 70% target on private streaming
and fails, and the 32 and 16 register runs, which carry no target, pass.

No request of any run read neither array. The region registers miss on at
most 6% of the requests here, and a read that misses still reads the narrow
word, because it allocates an entry. The wide reads that are avoided are
avoided by the narrow way-valid word. In the contiguous and apart
placements every ReadShared of a line that nobody holds matched no partial
tag and read no wide way, and every Evict read the one wide way of its
line. An agent's 2,048-line cache is full after its first 2,048 reads, and
from then on every read brings an Evict, so a buffer of 8,192 lines makes
8,192 reads and 6,144 Evicts and 57.1% is the most these runs can reach. As
4 KiB pages with 64 registers, 10.4% of the reads also read a wide way,
through a partial-tag match or the victim of a fuller set. On
producer-consumer and the read-mostly table most requests find their line
held and read its wide way.

The narrow word is read for every request and costs 120 of the 992 baseline
bits in Full-map and of the 1,232 in Pointer, so the bit figure cannot pass
87.9% (Full-map) or 90.3% (Pointer) this way.

Victims and back-invalidation
=============================

When an allocation finds the set full, F3 reads every enabled way, and the
victim is chosen in the cycle after F5 (F5 holds two cycles). The candidates
are valid ways that are enabled, not draining, not damaged and not recorded
by an active POC entry. The POC returns the recorded ways of the set one cycle
after F3 asks. Among the candidates the one with the fewest holders wins (a
coarse group counts as four), with a rotating tie-break. In the Pointer build
we count the pointers of a precise entry in three bits, or the groups of a
coarse one, rather than the 64 decoded holder bits, because the count decides
whether the pick fits its cycle. F5 moves the victim into a BI entry and
writes the new entry into that way at once, so the requester does not wait
for the back-invalidation.

A BI entry reserves any free buffer line, snoops every holder with SnpUnique
(``home_txn`` = 64 plus its index), writes dirty data back, and completes when
the write has its B response or at once when there was no dirty data. Then
it decrements the region count, frees its buffer line and wakes the next
entry of its line chain, at whose head it was placed when it was created.

A new BI entry goes into the lowest idle slot of the tracker. The allocation
comes late in F5, out of the decision, so it drives only a few control
flops: the slot's state and valid bit, the buffer request, the free flag
and the valid bit of the new-entry notice to the POC. The line, holders and
region of the lowest idle slot load the directory entry that F5 offers in
every cycle, allocation or not, which keeps the decision off the load
enables of the field flops. A BI entry's line is therefore defined only
while its valid bit is set, and every reader (the F4 compare and the POC's
CAM) masks it with that bit. The notice's index and line are read only with
its valid bit, for the same reason.

An entry accepted before the victim was chosen may still meet it later,
because POC entries learn their set and way only from their own lookup. Every
operation therefore checks the BI addresses, and F5 sends one that matches
back to sleep in its place in the chain. The lines are compared in F4 and the
match is registered into F5, where it is masked with the entries' valid bits
in every cycle that F5 holds, so an entry that completes in between no longer
counts. An entry allocated in between cannot match. Every BI entry comes from
the operation in F5 (its victim or walked entry, of its own set), and the
interlock keeps that set apart from the set in F4.

The flush and drain walks use the same candidate rules and come back to a way
that an active POC entry had recorded.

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
     - A region miss that is awake at allocation takes the line that the POC
       holds, in the cycle its region result lands, since its memory read
       leaves at once. A read sent from F5 takes the line picked ahead. Every
       other read, including one whose snoop can return data, keeps its
       decision and waits for a line from the reservation scheduler, which
       costs no replay, and so does a read that F5 could not send. A read that
       the owner forwards takes none, and one whose owner cannot forward gets
       its line for the fallback read the same way. An entry
       that goes back to sleep before its memory read is issued returns its
       line.
   * - WriteBackFull whose requester is the owner
     - Reserves before its WbGrant.
   * - BI entry
     - Any free line, so a dirty victim can always be written back.
   * - I/O port
     - Up to ``IoBufMax`` (8) lines, taken in the port's own request order,
       and one line per port is kept for that port alone.

Agent requests take a line only while more than ``AgentBufFloor`` (4) lines
are unreserved. At the target the agents' reads hold about 52 lines, each
for about 115 cycles from the memory read to the last DAT flit, which leaves
room for the floor and nothing more, so with memory the bound the buffer
sits at its floor and some reads wait at F5 for a line.

The buffer offers its lines from a free vector held in flops, and a requester
takes an offered line by asking for it in the same cycle. The buffer only
registers the take, and the line leaves the free vector and the counts at the
next edge. In the cycle between, the line is masked out of the free vector and
left out of the count flags, so the next offer is already another line. A
request from another unit therefore ends in the buffer at a flop, and no
offer, count or flag waits on it. This matters most for the allocation stage,
whose request comes after the POC's I/O pick, CAM and region compare. The
offered lines are searched from the free vector and the settling lines at the
start of the cycle. The count flags and the unreserved count are found at the
edge before, for both outcomes of the agent's request and for every number of
released lines, and the request and the releases only pick among them. No
request or release from another unit therefore meets a search of the free
vector.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Requester
     - Offer
     - Take
   * - Agent port of the POC
     - The lowest free line, while more than ``AgentBufFloor`` lines are
       unreserved and at least two are free
     - ``agent_rsv_req_i`` while ``agent_rsv_gnt_o`` is high. The offer does
       not depend on the request.
   * - Line picked ahead
     - The second lowest free line, loaded when the register is empty or
       being taken, while more than ``AgentBufFloor`` + 1 lines are
       unreserved and at least three are free
     - ``ahead_take_i``, which loads the next line at the same edge
   * - BI tracker
     - The highest free line, granted only while it asks
     - ``bi_rsv_req_i`` while ``bi_rsv_gnt_o`` is high
   * - I/O port
     - Its staged line, refilled one port a cycle from a line no other offer
       holds
     - ``io_rsv_req_i`` while ``io_rsv_gnt_o`` is high. The stage is refilled
       in the next cycle, so a port takes at most one line every other cycle.

The agent offer always leaves one free line beside it for the BI tracker, and
the line picked ahead is an agent reservation made early, counted against the
floor when it is loaded. F5 only has to take the registered index, so the
lookup keeps its 9-cycle budget. Note that one agent line is therefore
always reserved while the buffer is more than one line above its floor. The
BI grant is the one grant that answers its request in the same cycle,
because the tracker requires that it never sees a grant it did not ask for.
Its request comes from the tracker's state flops through a few gates.

Only reads sent from F5 use the line picked ahead. The memory master reads
the registered index directly and takes the line with ``pipe_sent_o``, a
cycle after the read, so no path leaves the buffer and comes back in one
cycle.
``buffer_data`` checks every offer and take, takes in consecutive cycles, the
picked line and the floor against a model of the reservations, and
``make formal-buffer`` proves the free list with the settling lines at four
lines. With the takes registered, ``measure_latency_full`` of ``make
measure`` at commit 3853922 gives 5 cycles from accept to ARVALID for a
region miss and 9 for a lookup with no snoop at the shipped Full-map size,
and ``top_full_bandwidth_short`` of ``make test`` on the same commit gives
0.451 lines a cycle.

The rule that only awake entries hold lines matters. If sleeping entries
reserved at allocation, a burst of same-line requests could hold every agent
line while the head of their chain waits for one. The I/O rule follows the
same idea, because a port returns data in order and must be able to finish
its oldest request.

Of the 64 POC entries, one is kept for each I/O port and agents use at most
62. ``dhn_poc_io`` counts the agents' pool, and a port takes a further entry
from it only while at least two of the 62 are free, so the request queue
always gets the next entry that frees when the pool is nearly full.

Request queue
=============

Under overload a request waits in the ingress instead of being retried. A
retry costs a RetryAck and a PCrdGrant on RSP-out and a resend on REQ-in, and
a streamed line already needs a read and an Evict on REQ-in, so the links
cannot carry many. The queue has ``ReqQueueDepth`` (128) slots, enough for
16 agents with 8 requests each, so Full-map answers no RetryAck in normal
operation.

A slot is any of the three places a queued flit can be. The allocation
register holds the oldest request and offers it to the POC, the read
register of the queue RAM holds the next one, and the rest wait in the RAM
(``dhn_sram_1r1w``, 128 x 197 bits, four ``fakeregfile_128x64`` on ASAP7).
A flit that arrives while nothing older waits and the allocation register is
free or being taken goes straight into that register. That bypass is what
keeps the idle latencies of the budgets. Any other flit is written into the
RAM, which is read as soon as its read register is empty or being emptied,
so the queue moves one request a cycle once it is running. A flit accepted
in c0 that goes into the RAM reaches the allocation stage in c3 at the
earliest instead of c1, which only happens under load.

The ingress keeps three counts: ``queue_used`` (slots holding a request),
the slots reserved by PCrdGrants whose resend has not come, and the slots
that are free and unreserved. From the last count and the RetryAcks still
owed a grant it decides whether a request with ``allow_retry`` = 1 is queued
or gets RetryAck, by the rule of the interface specification (Retry and
credit grants). RetryAcks
wait in a four-deep queue apart from the REQ head, so a credited resend
behind a retried request is not held up by the RSP link. A grant goes out
when a slot is free and unreserved, round-robin over the agents that are
owed one, and the resend then takes the reserved slot without any check.
Grants take the RSP register ahead of RetryAcks, so a stream of retries
cannot hold them off.

The queue never looks at the line. The CAM, the region lookup and the BI
compare are made when the request is in the allocation register and the POC
takes it, so a request that waits in the queue has its
place in the line order from the cycle it was accepted, but is looked up
against the state it finds when it leaves. The testbench reads
``u_ingress.queue_used`` to report the queue's occupancy.

CompAck table
=============

A read-type request has nothing left to do once its grant has gone out,
except that its line must stay ordered until the CompAck comes back, so that
a later snoop of the line cannot overtake the data. A read served from memory
is done even earlier, once its memory read is out, because the data path can
send its CompData alone. The CompAck table (``dhn_poc_compack``,
``CompAckSlots`` = 64) keeps the line's place in both cases, so the entry
can be freed. The Budgets section gives how many slots a stream holds at
the target.

Slot *s* is named by ``home_txn`` = 72 + *s* (``CompAckTxnBase``), so
``home_txn`` is 8 bits (``HomeTxnW``) and runs to 135. A slot is taken when
the number that the CompAck will carry is fixed, and it keeps that number
until the CompAck. Three paths can take one.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Path
     - Takes a slot
   * - DAT
     - When a CompData with snoop data, or with memory data the entry
       received itself, leaves.
   * - RSP
     - When a Comp that grants UC or UD leaves.
   * - Memory
     - When a read leaves for memory whose entry had made its F5 decision,
       had no snoop outstanding and owed a CompData from memory when the
       job was loaded into the memory job register. The job then carries
       ``home_txn`` = 72 + *s* with the requester, the transaction and the
       granted state. This covers a read that waited for its line or for the
       snoops of its pass. In a cycle with no memory job, a read already in
       flight (a region miss, or a read that left without a slot) that has
       made its decision sends the same fields to the memory master instead,
       unless the memory master reports its completion in that cycle.

   * - F5
     - When the memory master takes a read sent from F5. The slot is the F5
       spare, and it is bound to the entry a cycle later, with the
       registered result.

The table keeps two spare slots for the three paths above, refilled from
the free slots in the cycle after they are taken. A DAT or RSP job that
needs a slot claims a spare when it is presented. The memory job leaves the
POC from a register, so it claims its spare in the cycle it is loaded, one
cycle before it is presented. New claims go DAT first, then RSP, then a read
in flight, then the memory job, so a memory job never leaves a grant without
a slot. A job that waits keeps its claim, with or without a slot, so its
``home_txn`` never changes. A read whose F5 decision lands in the very
cycle its memory job is loaded goes without a slot and hands off later,
while in flight. When no spare is
left, the read stays in its entry, and its grant names the entry, which then
waits for its own CompAck. For example, with four slots and agent 1 holding
back its CompAcks, four reads of fresh lines take all four slots, and the
fifth read's CompData names its entry. A forwarded read
always keeps its entry, because the forwarding snoop carries the entry's
number and the owner puts it in the CompData.

A third spare is kept for reads sent from F5. It takes the highest free
slot, while the other two take the lowest, and it fills only while both of
the others are loaded. When one of them runs empty, the F5 spare gives its
slot back, so a table that fills up can still name every slot. The memory
master may take the spare in the cycle it is withdrawn, so the slot goes
back to the free slots a cycle later unless that take binds it.

After its slot is taken the entry has nothing left but the CompAck, and it
retires through the normal retirement scheduler. Instead of waking the next
entry of its chain it hands its place to the slot, which takes the entry's
line, its recorded way, its next pointer and its tail flag. A newcomer that
joins the chain in that same cycle is linked behind the slot. The slot's
line is compared at allocation like the entries' and BI lines, so a later
request of the line sleeps behind the slot, and its recorded way stays
excluded from victim choice and from the walks, as the entry's was.

For a handed-off read the memory master keeps the CompData's fields per AXI
ID. When the last R beat is written into the buffer it sets the ID's ready
bit, a round-robin pick over the ready IDs loads one into a job register,
and the DAT egress takes that job beside the POC's, round-robin. The pick
must be fair. The buffer hands out its lowest free line first, so the low
IDs come back ready again and again while DAT-out is busy, and a
lowest-first pick left a read on a high ID waiting for as long as the stream
lasted (over 100,000 cycles in ``top_full_tags_apart`` of ``make test`` on
an earlier tree). With the round-robin pick a ready read waits for at most
one load of every other ID and the one job already in the register. With
it, the three ``top_full_tags_*`` runs of ``make test`` at commit 3853922
finish every read, and the longest request was open 680 cycles with
contiguous buffers, 658 with buffers apart and 640 as pages, against the
testbench bound of 100,000. The read's worst response goes in ``err``, and
an error is also sent to the memory-error log with the line. R never waits
for DAT-out, because the ready bits hold every finished read, and the line
was reserved before the read left. The egress frees the line after the
second flit.

The CompAck frees the slot and wakes the next entry of the chain, which then
looks the region registers up again as any woken entry does. A freed slot
also counts as a completion in its set, so sleepers that wait for a victim
try again, and a walk that passed over its way comes back to it when it
revisits the set. A CompAck can reach a slot before its entry has retired,
for example when the retirement scheduler is busy. The table then passes it
on to the entry, which retires in the ordinary way. A CompAck in the very
cycle the entry retires is handled the same way, and no hand-off takes
place.

Evict, WriteBackFull, atomics and I/O requests take no slot. The interface
specification (CompAck table) gives the point at which each kind of request
frees its entry, and an entry with a memory write outstanding keeps its line
until the write's B response.

The testbench reads ``u_poc.compack_used`` (slots bound to a grant or a
memory job, whether or not their entry has retired) for the occupancy
figures.

The table and the hand-off are exercised at three levels. The POC unit test
``poc_full`` fills all 64 slots and checks that later grants name their
entries, that a request of a line in the table sleeps until its CompAck, and
that the requester's own Evict of that line waits for it as well. The
``mem_master`` unit test hands off reads at issue and in flight under a
reordering AXI slave and checks that a ready CompData is overtaken at most
once for each buffer line. At the top level the ``handoff_*`` tests build
the design review's DR-18 to DR-20 cases on the small Full-map build, and
each ``top_full_tags_*`` run streams 49,152 reads served from memory through
the shipped Full-map size. Every check of these passes at commit 2a73e2d,
except the tag-read target in ``top_full_tags_pages``, which is a known
issue.

Snoop engine, memory and data
=============================

The snoop engine takes jobs from the POC and from the BI tracker, round-robin,
and sends one SNP flit per target per cycle by a find-first over the target
vector, into an output queue whose head is a register of its own. It
counts responses per ``home_txn`` and, when the last is in, reports the
holders that kept the line and the one that kept it dirty. SnpResp is always
accepted. SnpRespData and WbData beats go into the buffer line that was
reserved for them, so DAT-in is always drained. A WbData flit carries the POC
entry index in ``home_txn``, and the DAT-in router reads that entry's buffer
line from the POC. For SnpRespData the router keeps its own table of the
jobs' lines, by ``home_txn``, which the snoop engine fills from a register as
each job starts and which is cleared by the job's completion. A job starts
at least three cycles before any answer to it can arrive.

The memory master turns a job into a whole-line AXI transaction in one cycle
(registered, bypassing an empty queue) with the buffer line as its ID. The
POC and the BI tracker each have a two-place job queue (``JobQueueDepth``),
and each port's ready is its own queue's room, a register, so neither sender
waits on the other or on the AXI channels in its cycle. A job that finds its
queue empty goes straight to a round-robin pick between the two queue heads,
so an idle master still puts it on the bus in the next cycle. A read sent
from F5 is taken beside them in the same cycle into a four-place queue of
its own (``PipeQueueDepth``), which goes first onto the read channel and is
bypassed when the channel is idle. The pipeline cannot hold a read, so the
memory master takes one only with a place free in a registered count
(``pipe_room_q``), and otherwise the read goes through its entry. Its
tracker fields (``home_txn``, requester, transaction, state) are written a
cycle after the take, before its first beat can return, to keep the F5
registers off the tracker. A queued read's fields are written at the pick.
The POC counts a read as issued once its queue has taken it, so it may hand
the read off while it still waits there. The hand-off then writes the id's
fields first, and the pick leaves them in place.

Every AXI output leaves from a register: AR and AW from the channel
registers, W from a register behind the beat queue that an arriving beat
enters directly when the queue is empty, and RREADY and BREADY from queue
flags. The read beat at the buffer's write port sits in a register in the
same way, and the per-id state is updated through a one-hot copy of its id,
so the port does not wait behind the id decode. Read
beats are written into the buffer as they come, in any order. A completion
goes to the POC or the BI tracker, except for a handed-off read, whose
CompData the memory master queues itself (see `CompAck table`_). The POC
takes a completion into a register and acts on it a cycle later, so no job,
response or I/O completion that it sends depends on the memory master in the
same cycle. The one exception is the late hand-off of a read already in
flight, which is withheld in the cycle the memory master reports that read's
completion, because by then the read no longer exists there. The DAT
egress takes jobs from the POC and from the memory master, reads a line out
of the buffer and sends it as two flits, or one for AtomicData, and frees
the line when the job says so.

The I/O port merges a partial write over the owner's dirty data in the buffer with
the burst's byte strobes, and writes memory under the strobes when there is
no dirty data. The POC reads each slot's strobes from a copy that it
registers every cycle. A port settles a burst's strobes before it issues the
burst's line request and reuses the slot only after the POC releases the
write, and the entry uses them only after its pipeline pass, so the copy
matches wherever it is read (``a_strobe_settled``).

Far atomics
===========

An atomic is an ordinary POC entry that happens to end in the ALU instead of
in a grant. It is accepted like a read, and on a region miss takes the POC's
held buffer line and sends its memory read as soon as the registered region
result lands, a cycle after allocation, so it meets the same latency budgets
as ReadShared. The test ``top_full_latency_atomic`` of ``make test`` checks
them. Its
pass through the pipeline plans ``GrantAtomic``: SnpUnique to every holder,
the requester included, and the entry is freed from the directory and its
region count decremented in F5. Once the snoop responses are in, the line's
current data is in the entry's buffer line, either from a SnpRespData with
``pass_dirty`` set or from a memory read that the entry issues then, as a
ReadUnique would.

The operands (operand, compare value, size, signedness and PA[5:0]) are
written into a RAM indexed by the POC entry when the entry is allocated
(``dhn_poc_atomic``). 64 entries of 136 bits would be 8,704 flops, so the RAM
sits behind ``dhn_sram_1r1w`` and maps onto three ``fakeregfile_64x64`` on
ASAP7. An entry whose data is in asks for the ALU, a round-robin scheduler
picks one entry a cycle, and its operands are read into the job register that
the ALU sees a cycle later.

The ALU (``dhn_atomic_alu``) is four stages deep and takes one job a cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Read
     - Read the flit of the buffer line that holds the operand (PA[5]).
   * - Select
     - Pick the 64-bit word at PA[4:3] or the 32-bit word at PA[4:2].
   * - Compute
     - The 64-bit add, the equality compare and the 65-bit signed or
       unsigned compare, side by side.
   * - Write
     - Choose the new value and queue the buffer write and the AtomicData.

Every port of the ALU leaves from a register, because the unit budgets give
an output only the clock-to-output of a flop. The job ready is a room flag
settled at the edge before, so it never waits on the job's valid or on the
buffer's read grant. A taken job goes to an issue register that drives the
buffer read, or to a one-job skid behind it while the read waits for its
grant, and the ready stays low while the skid is full. The write and its
completion, and the AtomicData, leave from output registers that a result
enters straight from the write stage when its queue is empty. Against the
first version the read leaves a cycle later and ``done_valid_o`` two cycles
later, and the ALU still takes one job a cycle.

We sized the compute stage for one 64-bit add, which fills a stage at the
slow corner. Synthesis of the ALU alone (``make synth-dhn_atomic_alu``, slow
corner, before placement, commit ``3853922``) leaves +1,015 ps on the path
from the operands to the sum, and the worst port path has +50 ps (Synthesis
and layout, Results).

The buffer write repeats the new value across the flit and enables only the
operand's 4 or 8 bytes, so nothing shifts the data. Read data comes back from
the buffer without a handshake, so a job is taken only while both output
queues (five slots each) have room for it and every job between the intake
and the output registers. Jobs to different lines overlap freely. Two jobs
never touch the same line, because each belongs to its own entry, and an
entry holds the line's hazard.

The old value leaves as a one-flit AtomicData straight from the ALU, zero
extended for 32 bits, and shares the DAT link with the egress through a
round-robin arbiter. The entry then writes the whole line to memory. When the
memory read returned SLVERR or DECERR the job carries that error in
AtomicData, skips the buffer write, and the entry writes nothing. The entry
completes, and wakes the next request for the line, only when AtomicData has
been sent and the write, if any, has its B response, so the next request sees
the new value.

The ALU runs on its own clock from ``dhn_clock_gate``, enabled by bit 0 of
``dhn_pm``'s gate enables. Its work bit is high while any entry asks for the
ALU, the scheduler or job register holds a job, or the ALU has anything in
flight. ``dhn_pm`` registers the enable, so the gate opens the cycle after
work appears. The job register fills no earlier than the cycle after the
entry asks, so the gated ALU is already clocked when its first job arrives,
and assertions in ``dhn_slice`` check that it is clocked whenever it holds or
is offered work.

I/O ports
=========

Each port (``dhn_io_port``) is an AXI4 slave on its own gated clock, made of
a line-request queue (``dhn_io_queue``) and the W and R data paths
(``dhn_io_data``). The interconnect has already split bursts at line
boundaries, so every burst becomes exactly one line request.

The queue has ``IoBufMax`` (8) slots, which reads and writes take in the
order the port accepts them, AR and AW taking turns when both are offered.
A refused burst also takes a slot, so that it keeps its place in the
response order, but it gets no buffer line and no line request. Pointers
walk the slots in order, one slot a cycle each, and step over slots that are
not their kind. A slot is reused only when every pointer has passed it.
A slot is passed as soon as its response is queued, while the master may
still be holding ``b_ready`` or ``r_ready`` low, so the queue also counts
bursts from acceptance to their B or last R handshake and takes no new burst
while that count is at ``IoBufMax``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Pointer
     - Job
   * - reserve
     - Takes a buffer line for each burst from the buffer's line staged for
       this port, so lines are reserved in request order.
   * - W data
     - Hands the oldest write that has its line to the W path, which writes
       each beat into that line under its strobes.
   * - issue
     - Sends the line request to the POC from a register: ``ReqIoRead``,
       ``ReqIoWriteFull`` when the burst's strobes cover all 64 bytes, else
       ``ReqIoWritePart``. A write waits until its last beat is in the buffer.
   * - read
     - Hands a read whose data is in the buffer to the R path, in AR order.
   * - release
     - Releases a write whose memory write has its B response to the POC, in
       AW order, and frees its buffer line.
   * - B
     - Answers a released write on B, in AW order.

In the POC an I/O line request is an entry like any other, with the port in
its ``src`` field and the slot in ``txn``. ``dhn_poc_io`` picks the request
for the single allocation stage round-robin among the ingress and the two
ports. The allocation stage feeds the CAM, whose path has no room for an
arbiter, so the choice is made a cycle ahead into a register. Only a request that is already waiting can be chosen, which means
a port gets the stage at most every other cycle, and the ingress keeps it
whenever no port is chosen. A port's first entry in use is its reserved one,
and it takes further entries from the agents' pool by the rule of `Buffer and
entry reservations`_, so a port never takes the last entry from the request
queue and an agent never starves a port.

The entry already holds the port's buffer line. The allocation lookup reads
the ingress's register, so an I/O request looks the region registers up
through the second port, as a woken sleeper does, and is issued two or three
cycles after allocation. A read that misses goes to memory from F5. On a hit
F5 plans ``GrantIo``: a SnpOnce to the
owner, and a memory read unless the owner returned its data. The read
completes when the data is in the buffer, and its retirement tells the port
the slot and the memory error. The line stays with the port, which frees it
after the last R beat has been read out.

A write snoops first (SnpMakeInvalid for a full line, SnpUnique for a
partial one) and then writes memory. Snoop data for a partial write is
written into the buffer under the complement of the burst's strobes
(``dhn_dat_in`` gets that mask through the POC), so the merge happens in
place and the whole line is written. Without dirty data the memory job
carries the burst's own strobes. The B response goes straight to the port,
and the entry keeps its line hazard until the port releases it. Take two
writes of port 0, A to line X and then B to line Y, where Y's memory write
finishes first. B's entry waits until A's has been released, so no request
can see the new Y before the new X.

An R beat reads the whole 32-byte half of the line that holds it, one buffer
read a beat, from a request register. Its data lands in a stage and goes to
the R output register, or to a four-beat FIFO behind it, whose room is
counted when the beat enters the request register. A W beat is written from
a one-beat stage under its strobes, limited to the beat's own byte lanes,
and the slot's 64-bit strobe mask collects them. A one-beat skid behind the
stage takes a beat while the stage waits for the buffer, so W ready comes
from registers alone. It also waits a cycle after a write's last beat, while
the queue moves to the next write. Both paths keep one beat a cycle within a
burst, so a port moves at most half a line a cycle.
The real limit is the eight bursts a port may hold. A read is held from its
AR handshake to its last R beat and a write from its AW handshake to its B,
and each burst needs one memory round trip, which averages about 104 cycles
with the 100-cycle memory. Test ``measure_io_rate`` of ``make measure`` at
commit 3853922 gives 0.061 lines a cycle for back-to-back full-line reads
(about 130 cycles held each) and 0.060 for writes (about 133 cycles, because
the W beats come before the line request and the release before the B).

The port reports work (a valid on AW, W or AR, or anything in flight) from a
register, ``work_o``, and ``dhn_pm`` registers that into the gate enable. The
gate is therefore on in every cycle whose work_o of the cycle before was set.
The ports' readies rise only when the port has had work in each of the two
cycles before and the init walk has ended, all held in registers on the free
clock, so neither the gate enable nor the test enable reaches ``axi_rsp_o``.
Two cycles of work mean that the gate is on in the cycle of a handshake and
in the cycle after it, when the burst first shows as work of its own. An
idle gated port therefore takes a new burst two cycles after its valid
rises. One address channel holds a registered turn and sees the ready, and
the turn passes to the other channel when that one is left waiting. The
ports' valids are offered during the init walk in the test of the first
transfer, so the first ready still comes with the first REQ credit.

Power and maintenance
=====================

``dhn_pm`` holds the APB registers, the walk engine, way control, the
automatic way controller, the event counters and the clock-gate enables. All
walks go through the pipeline's walk port and take F0 when they have an
operation ready, taking turns with the POC when both wait.

Walk engine
-----------

The init walk writes every wide way and narrow word of all four banks in
parallel (NumSets/NumBanks cycles) after reset. REQ credits and the I/O ready
signals are held back until it finishes, while APB works from the third cycle
after reset. A way init walk writes invalid wide entries into the ways it
covers in the same row order. Neither kind enters F1, because the rows go
straight to the arrays in the cycle after F0.

A flush or drain walk hands the pipeline one set per pass, with the ways the
pass covers (every readable way for a flush, the draining ways for a drain).
The pass reads the narrow word and the covered valid ways, and F5 moves at
most one way into the BI tracker, because the tracker takes one entry a
cycle. F5 reports back, for the set, the valid ways it did not move, the ways
it passed over because an active POC entry recorded them (held), and the
damaged ways. The engine sorts each result into one of two small queues:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Queue
     - Use
   * - Retry
     - Sets with ways the pipeline could still move. They are sent again,
       held ways included, as soon as the BI tracker has a free entry, ahead
       of everything else.
   * - Revisit
     - Sets whose only remaining entries are held. They go back in rounds.
       A round takes the sets that were waiting when it began and starts
       REVISIT_WAIT cycles after the previous one has sent its last set, so
       a held entry is visited again a few times while its request
       completes, not every cycle.

The sweep sends set 0 to NumSets - 1 when neither queue has a set to send.
Passes in flight plus sets in both queues never exceed eight, so a returning
pass always finds room. A sweep that meets eight held sets stops until a
round has cleared some of them.

A damaged way is never movable, because F4 flags its double error and F5
builds the walk's move from the movable ways only, so no BI entry is made
for it and no decrement can follow. F5 reports it in the damaged vector
instead, the engine does not retry it, and it ORs every damaged vector of the
walk into one mask, which it hands to way control together with the
passes-done pulse. We leave the entry where it is on purpose. Its line is
unknown, so any snoop or decrement would be a guess, and a guess that frees
the wrong register lets a later request of a held line skip the directory.

A set with k movable entries therefore takes k passes, and a flush of a full
directory is limited by the BI tracker rather than by the walk: eight entries
in flight, each a snoop round trip plus a memory write when dirty. A line
allocated into a set behind the sweep stays valid, except in the rare case
where it lands in a way that is waiting for a revisit, which moves whatever
that way holds when the round comes.

When the sweep has passed every set and both queues are empty, the engine
waits three cycles, so that the last pass's write has left F6 and any read
whose mask F2 formed before the walk's ways closed has been done. It then
records which bank write-queue slots are occupied and which BI entries are
active, and waits until each of them has been empty once. Queue slots keep
their position, so a slot that has been empty has written its row. The walk
ends there, which is when STATUS.FLUSH_BUSY clears for a flush and when the
drained ways power off for a drain. Later victims do not delay the end,
because only the entries present at the snapshot are waited for.

Rows and passes leave the engine through an output register with one spare
place behind it. The engine issues whenever the spare place is free, which
is known from a register, and ``walk_ready_i`` only moves the two places.
While the pipeline takes a walk every cycle the spare stays empty and a row
or set goes out every cycle. After the last row of an init or way init walk,
the three settle cycles count only once both places are empty. The last row
may then still wait in the pipeline's walk register, for at most three
cycles, because a victim stall never lasts two cycles in a row and the turn
comes back to the walk after one operation. Its write therefore lands by the
first fence cycle, and way control enables a way at least two cycles after
that. The pipeline asserts both the bound and that a way init row never
writes an enabled way.
``init_done_o`` leaves from a flop of its own, a cycle after the engine's
flag, because the engine's flag also fans out to way control. STATUS.INIT_DONE
follows that flop, so it still rises with the first REQ credit.

Way control
-----------

Each way is in one of the states below. Ways in the first four are read by
lookups (``way_enable_o`` towards the pipeline), the three draining states
take no allocations and are never chosen as victims (``way_draining_o``),
and only a fenced, powered-off or returning way is closed to reads and
writes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Meaning
   * - On
     - Enabled, WAY_STATUS.ENABLED.
   * - Drain queued
     - WAY_ENABLE cleared, waiting for its turn in the walk order.
   * - Draining
     - Its drain walk is running. Setting its bit again returns it to On.
   * - Held
     - The drain found a damaged entry. The way stays readable and takes no
       allocations for two cycles, while its WAY_ENABLE bit is set again,
       and then goes to On.
   * - Fenced
     - The drain has moved every entry out. The way is closed and waits for
       the end of the walk.
   * - Off
     - ``way_power_off_o`` is high. The way leaves for Power wait once its
       WAY_ENABLE bit is set and the switch has answered with power-good
       low.
   * - Power wait
     - ``way_power_off_o`` is low, waiting for power-good to rise. A way
       whose WAY_ENABLE bit is cleared meanwhile stays here until then and
       goes to Off without a way init walk.
   * - Init queued
     - Power is good, waiting for its turn.
   * - Initializing
     - Its way init walk is running. It goes to On at the end of the walk.

Writing a way whose supply is still ramping would leave random entries behind,
which the narrow rebuild after an uncorrectable error would later trust, so a
returning way is written only after power-good. ECC errors are acted on only
in ways whose narrow valid bit is set, except while the narrow word itself is
being rebuilt, so a powered-off way never raises one.

The two-flop synchronizer shows power-good as it was two cycles earlier, and a
switch may cut the supply at any time while the request is up. If we left Off
as soon as the bit was set and trusted the synchronized level, a switch that
cut the supply in the cycle before the request fell would still be seen
powered for two cycles, and the way init walk would write an unpowered way. So
way control changes a power-off bit only after power-good has answered its
present value, in both directions, and it keeps each bit for two more cycles.
A low power-good counts as the answer to a raised bit only if the bit was
already high when that level was sampled, and a high one counts as the supply
being back only if the bit was already low. Because a way that waits for
power-good keeps its bit low even when it is no longer wanted, a low level
left over from an earlier power-off can never answer a new request, and a
switch that acts many cycles after it sees the bit cannot cut a way that has
been brought back.

A drain that ends with a way in the damaged mask sends that way to Held
rather than Fenced. Held asks the register block to set the way's WAY_ENABLE
bit, and the way returns to On through the usual path for a bit that is set
during a drain, with all its entries and without a way init walk. Writing
invalid entries over it would erase the damaged entry while its agent may
still hold the line, and another agent's ReadUnique would then miss and be
granted the line from memory. Way control counts Held as busy in STATUS.DRAIN_BUSY and as unsettled
for the automatic controller, so neither software nor the controller sees
the way half returned. DRAIN_BUSY also stays set until a drain walk ends
even when WAY_ENABLE has already brought all its ways back, so it never
clears before the walk's result is in the registers. At the same
passes-done pulse the register block
ORs the mask into WAY_DAMAGED and writes STATUS.WALK_DAMAGED, for a flush as
well as a drain. Both are reset only by ``rst_ni``, whose init walk is the
only thing that clears a damaged word.

Walk requests wait in one slot per way and one for the flush. An age matrix
records, for each waiting slot, which other slots were already waiting when
it joined, and the walk engine takes the oldest slots when it is idle. The
lowest of the oldest decides the kind, and every oldest slot of that kind
goes along, so drains asked for by one write share a walk. A slot that is
cancelled (its way enabled again before its drain starts, or disabled before
its way init starts) simply leaves the matrix.

Automatic way control
---------------------

``dhn_pm_auto`` registers LOW_WM x E and HIGH_WM x E (16 by 5 bits each) and
compares them with OCCUPANCY in the next cycle. It acts only while way
control reports that every way is where WAY_ENABLE puts it and no flush is
queued or running, and it changes one bit of WAY_ENABLE. The change unsettles
the ways in the next cycle, so the controller never acts twice on one
occupancy figure, and the products, one cycle behind WAY_ENABLE, are never
used stale. On occupancy the hysteresis comes from the gap between the two
watermarks. With LOW_WM = 10 and HIGH_WM = 20, a slice at 13 ways holds
between 130 and 260 entries, drains a way below 130 and adds one above 260.

Low occupancy does not mean the sets in use have room. Streams can fill every
way of the sets they touch while most other sets are empty, and a drain then
turns most allocations into victim choices. So the controller also needs
4,096 cycles (``dhn_pm_pkg::VictimWindow``) without a victim before it drains.
F5 reports each victim it moves in ``pipe_event_t.victim``, which clears a
13-bit counter in ``dhn_pm_auto``, and the counter saturates at the window.
It leaves reset full, because no allocation has taken a victim yet, so an
idle slice drains as before. Adding ways is not held back by victims.

A quiet window before each drain is not enough on its own. Under aligned
streaming at the shipped size, occupancy allows 8 ways while the hashed sets
need 9 or more, so every drain starts with no victim in sight and the victims
begin only after the last one. We therefore count victims as well. A 13-bit
cycle counter and a 13-bit victim counter run while the controller could act
and clear whenever it cannot, and at the end of each 4,096-cycle window the
count is compared with VICTIM_WM into a one-cycle flag. The victim report
reaches ``dhn_pm_auto`` late in the cycle, after the F5 decision, so it is
registered together with that cycle's AUTO_WAYS and settled state, and both
counters run one cycle behind. The flag is therefore up in the second cycle
after the window's last cycle. No drain can slip in between, because the
window's victims keep the quiet counter short of 4,096 until then. The flag
wins over a drain and sets the lowest clear bit of WAY_ENABLE, so the way
comes back through the usual power-good wait and way init walk. Way control
stays unsettled for the whole return, so the victims taken before the way can
allocate never count toward a second enable.

An enable for victims also loads a floor of E + 1 ways and the occupancy of
that cycle. Without the floor the quiet window would come round 4,096 cycles
after the way returned, the controller would drain it again, and the slice
would swing between 8 and 9 ways and lose lines to victims on every swing.
The floor is dropped when occupancy has fallen NumSets entries below the
recorded value, which takes a real change of load, or when software clears
AUTO_WAYS. A drain down to the floor from above it (after a HIGH_WM enable)
is still allowed.

The controller picks the highest way that is enabled and not in WAY_DAMAGED.
Without that mask a way with a damaged entry would be chosen again at once,
since the failed drain puts its bit back and occupancy stays low, and the
controller would drain it over and over. A way in the mask still counts
toward E and MIN_WAYS, and when every enabled way is in it the controller
drains nothing.

Clock gates
-----------

Each gate's enable is a flop, set from the work its unit will have in the
next cycle or from a CLOCK_GATE bit of 0, so a unit takes work in the first
cycle its gate opens.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Gate
     - Enable
   * - Atomics ALU, I/O ports
     - The unit's ``cg_work_i`` bit, driven by the unit from its pending jobs,
       AXI valids and queued line requests.
   * - Walk engine
     - A walk in progress or queued, or a done pulse still to clear.
   * - BI tracker
     - An active BI entry, an allocation in this cycle, or ``bi_wake_o`` of
       the pipeline, which is high while F4 holds a walk pass or an
       operation that will need a victim and during the victim stall.

Counters 40 to 44 count the cycles in which each gate was closed.

Deadlock freedom
================

The argument rests on the four protocol rules and on the fact that no
resource a request waits for is itself waiting on a request.

* Snoop responses and snoop data are always sunk. Their buffer line is
  reserved before the snoop goes out, and SnpResp needs no space at all.
* REQ flits are always sunk, into the request queue or answered with
  RetryAck. A queued request waits only for a POC entry, and entries free
  without waiting on REQ. A RetryAck owes a PCrdGrant, grants go
  round-robin over the agents that are owed one, and each reserves a queue
  slot for the resend, so no agent starves.
* Memory reads issue only with a buffer line reserved, so the memory can
  always deliver its data.
* The snoop engine has its own queue and SNP credits and never waits on REQ.
  Agents return SNP credits without waiting on their own requests.
* CompAcks are always sunk, into their CompAck slot or their entry. A slot
  waits only for its CompAck, which comes on RSP-in and never waits on REQ.
  When the table is full the entry waits for the CompAck itself, which is
  the same wait.
* A handed-off read's CompData waits only on DAT-out and on at most one
  CompData of every other buffer line. Its data lands in a line reserved
  before the read left, and R is always taken.

A POC entry waits only on memory, snoop responses, egress credits, a BI
entry, a buffer line or the entry or CompAck slot ahead of it in its chain.
Memory, agents and egress credits answer by rule. A BI entry waits only on
snoop responses and memory. The chain is ordered by arrival with BI entries
at its head, so it has no cycle. A slot only ever takes the place of the
entry it came from, and no BI entry is placed ahead of it, because its way
is excluded from victim choice and from the walks. Buffer lines are the one pool that could close a loop, and
the reservation rules above keep every holder able to finish: awake agent
entries only, with a floor that leaves lines for BI entries, and in-order
reservation for each I/O port with one line kept for its oldest request. A
read that waits at F5 for a line waits only for lines that free without any
request, because every agent line frees after its memory access and DAT
flits.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Path
     - Budget
   * - Accept to ARVALID, region miss
     - 6 cycles: accept (c0), allocation with CAM and BI compare while the
       region filter matches the allocation register (c1), registered region
       result and the held buffer line (c2), AR request (c3), ARVALID (c4),
       one cycle of margin for arbitration.
   * - Accept to ARVALID, lookup with no snoop
     - 9 cycles: accept (c0), allocation (c1), F0 pick (c2), F1 to F5 (c3 to
       c7), the read sent from F5 with the line picked ahead, ARVALID through
       the bypassed F5 queue of the memory master (c8).
   * - Read bandwidth
     - 48 reads outstanding for about 103 cycles each give 0.466 lines a
       cycle against a target of 0.45, so a read must always be waiting to
       issue AR. DAT-out carries 0.5 lines a cycle under the measurement,
       which applies its backpressure at the memory's readies and behind the
       mesh's per-agent queues, not at the slice's own credit returns. A
       streamed line holds its POC entry only for its directory pass and its
       wait for a memory read (about 25 cycles, and about 15 for its Evict),
       a CompAck slot for about 125 cycles and a buffer line for about 115.
       At 0.45 that is about 18 entries, 56 slots and 52 buffer lines, so the
       entries and the buffer have room for the queueing at F0 and DAT-out,
       which each run about 90% busy.
   * - Stage logic
     - About 20 gate levels at the slow corner. A 64-way 39-bit CAM compare,
       the region match and one 64-bit add each fit a stage. A pick over 64
       entries fills a stage alone. Widening cost and victim choice take two
       stages each.

Read bandwidth as measured
--------------------------

We measure read bandwidth in steady streaming, as the interface
specification defines it (Targets and their measurement). Each of the 16
agents holds 2,048 lines, its share of a 1 MiB L2. The mesh keeps a queue of
8 flits per agent and channel and returns the slice's credits one a cycle
per channel, so one agent's stall reaches the slice only once that agent's
queue is full. The 20,000-cycle window starts 2,000 cycles after the last
cache has filled.

The test is ``bandwidth``. ``make measure`` runs the target at 8 requests
per agent (``measure_bandwidth_aligned_8`` and ``_staggered_8``) and at 16
(``_aligned_16``), and beside them 4 per agent (``_aligned_4``,
``_staggered_4``), the slice's own credit returns withheld on a random 10%
of cycles (``_credit_stall``) and the fill phase alone (``_fill``). The
Pointer build runs the target at 2 and 4 requests per agent, aligned
(``measure_bandwidth_ptr_2`` and ``_ptr_4``), and reports 8 per agent
(``_ptr``). Each run also gives its own fill phase, before the first Evict.
The Full-map figures below are from ``make measure`` at commit 3853922, and
the short forms from ``make test`` on the same commit. The reference model
checks every flit of these runs, and none of them reported an error.

The occupancy figures come from the ports. The testbench follows each read
from its REQ flit to the AR of its line, from there to the last R beat on
that AXI ID, then to its second CompData flit and to the CompAck that
returns the CompData's ``home_txn``, and each Evict from its REQ flit to its
Comp. Only two named signals are read inside the slice, ``u_poc.compack_used``
and ``u_ingress.queue_used``. Flit and retry rates also come from the event
counters, which agree with the ports. The round trips are taken at the
slice's ports, so the mesh and the agents add to them.

.. list-table:: Steady streaming over 20,000 cycles, Full-map
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - Figure
     - Aligned, 8
     - Staggered, 8
     - Aligned, 16
     - Aligned, 4
     - Staggered, 4
     - Credits withheld
   * - Lines a cycle (target 0.45 at 8 and 16)
     - 0.451
     - 0.452
     - 0.451
     - 0.392
     - 0.392
     - 0.450
   * - Lines a cycle in the fill phase, no Evicts
     - 0.451
     - 0.451
     - 0.451
     - 0.451
     - 0.451
     - 0.449
   * - Reads accepted with no AR yet
     - 57.0
     - 57.0
     - 118.5
     - 4.5
     - 4.4
     - 53.0
   * - Reads at memory, AR to last R (at most 48)
     - 46.6
     - 46.6
     - 46.6
     - 40.4
     - 40.4
     - 46.4
   * - Reads with data in and CompData not yet sent
     - 4.1
     - 4.1
     - 4.1
     - 3.3
     - 3.3
     - 8.8
   * - Reads granted with CompAck owed
     - 6.2
     - 6.2
     - 6.3
     - 5.4
     - 5.4
     - 6.2
   * - CompAck slots in use, ``compack_used`` (of 64)
     - 60.0
     - 60.1
     - 60.1
     - 49.7
     - 49.7
     - 62.0
   * - Grants naming a POC entry in the window
     - 24
     - 21
     - 20
     - 0
     - 0
     - 10
   * - Evicts accepted with Comp not yet sent
     - 7.2
     - 7.1
     - 68.0
     - 5.0
     - 5.0
     - 6.7
   * - Request queue slots in use, ``queue_used`` (of 128)
     - 2.5
     - 2.4
     - 122.2
     - 0.8
     - 0.8
     - 1.6
   * - Read round trip at the ports (cycles)
     - 238.7
     - 238.4
     - 373.7
     - 122.8
     - 122.8
     - 240.5
   * - Evict round trip at the ports (cycles)
     - 15.9
     - 15.8
     - 149.8
     - 12.7
     - 12.7
     - 14.9
   * - REQ-in flits a cycle
     - 0.903
     - 0.903
     - 0.974
     - 0.784
     - 0.784
     - 0.900
   * - RSP-out flits a cycle
     - 0.451
     - 0.452
     - 0.595
     - 0.392
     - 0.392
     - 0.450
   * - DAT-out flits a cycle (counter)
     - 0.902
     - 0.903
     - 0.903
     - 0.784
     - 0.784
     - 0.900
   * - Retried share of agent REQ flits (counter)
     - 0
     - 0
     - 7.4%
     - 0
     - 0
     - 0
   * - BI entries (counter)
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Most ways used in any set
     - 9
     - 10
     - 9
     - 9
     - 10
     - 9

At 8 requests per agent the slice carries 0.451 lines a cycle with aligned
buffers and 0.452 with staggered ones, and 0.451 at 16, which meets the
target in all three runs. Memory is the bound, as planned. It holds 46.6
of its 48 reads on average, and about 54 more reads wait in their entries
for a memory read slot (57.0 accepted without an AR, 2.5 of them still in
the request queue). DAT-out is busy on 90% of cycles. Nothing is retried at
8 per agent, and no allocation took a victim.

The CompAck slots can be split by what the ports show. A handed-off read
takes its slot when its memory job leaves the POC, shortly before its AR
handshake, and keeps it until its CompAck. At 8 per agent the reads at
memory (46.6), the reads whose data is in (4.1) and the CompAcks owed to a
slot (6.2) add up to 56.9 of the 60.0 slots in use. The other 3.1 belong to
memory jobs that wait for ARREADY or for the AR queue. The table is close to
full at the target, and 24 of about 9,000 grants in the window found no slot
and named their entry, which then waited for its own CompAck.

The data buffer's lines are seen at the ports by their AXI IDs. A read holds
its line from before its AR to its second CompData flit, so at 8 per agent
46.6 lines are held by reads at memory and 4.1 through the DAT egress, and
no write is outstanding. The other 13.3 lines are free, picked ahead or
reserved by reads that have not yet issued their AR, and the ports cannot
tell these apart.

At 4 requests per agent the agents are the limit, at 0.392 lines a cycle.
The request queue is nearly empty and fewer than 5 reads wait for an AR.
Each line takes one of an agent's four places for its read and one for its
Evict. The slice's share of the two round trips is 122.8 and 12.7 cycles,
and the 64 places give 64 / 0.392 = 163 cycles of agent time per line, so
about 28 cycles belong to the mesh and the agents.

With 16 per agent the request queue is full (122 of 128 slots), 7.4% of REQ
flits are retried, and the extra requests only wait longer (a read's round
trip rises to 374 cycles) while the figure stays at 0.451. Withholding the
slice's own credit returns on 10% of cycles gives 0.450 lines a cycle, which
is the ceiling of that variant as the testbench computes it.

The fill phase alone (``measure_bandwidth_fill``) gives 0.451 lines a
cycle, and the short form in ``make test`` (``top_full_bandwidth_short``,
256-line caches and a 5,000-cycle window) gives 0.451.

Pointer's 64 agents are single cores, each with a 512-line cache, so they
hold the same 32,768 lines as the 16 Full-map agents. At 2 requests per
agent they keep 128 requests in flight, like Full-map at 8, and at 4 they
keep 256, like Full-map at 16. The table below comes from
``measure_bandwidth_ptr_2``, ``_ptr_4`` and ``_ptr`` at commit 3853922.
All three runs passed and the reference model reported no error (336,814,
541,482 and 529,083 checks).

.. list-table:: Steady streaming over 20,000 cycles, Pointer, 64 agents
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Aligned, 2
     - Aligned, 4
     - Aligned, 8
   * - Lines a cycle (target 0.45 at 2 and 4)
     - 0.451
     - 0.451
     - 0.200
   * - Lines a cycle in the fill phase, no Evicts
     - 0.451
     - 0.451
     - 0.451
   * - Reads accepted with no AR yet
     - 57.1
     - 118.3
     - 5.2
   * - Reads at memory, AR to last R (at most 48)
     - 46.6
     - 46.6
     - 23.4
   * - Reads with data in and CompData not yet sent
     - 4.1
     - 4.1
     - 2.0
   * - Reads granted with CompAck owed
     - 6.2
     - 6.2
     - 2.7
   * - CompAck slots in use, ``compack_used`` (of 64)
     - 60.1
     - 60.1
     - 28.8
   * - Grants naming a POC entry in the window
     - 18
     - 24
     - 0
   * - Evicts accepted with Comp not yet sent
     - 7.3
     - 68.1
     - 6.3
   * - Request queue slots in use, ``queue_used`` (of 128)
     - 2.5
     - 122.1
     - 0.4
   * - Read round trip at the ports (cycles)
     - 238.7
     - 373.5
     - 141.3
   * - Evict round trip at the ports (cycles)
     - 16.1
     - 150.0
     - 17.6
   * - REQ-in flits a cycle
     - 0.903
     - 0.973
     - 0.800
   * - RSP-out flits a cycle
     - 0.451
     - 0.592
     - 1.000
   * - RetryAck and PCrdGrant flits a cycle (counters)
     - 0 and 0
     - 0.071 and 0.071
     - 0.400 and 0.400
   * - DAT-out flits a cycle (counter)
     - 0.903
     - 0.902
     - 0.400
   * - Retried share of agent REQ flits (counter)
     - 0
     - 7.3%
     - 50.0%
   * - BI entries (counter)
     - 0
     - 0
     - 0
   * - Most ways used in any set
     - 12
     - 12
     - 12

At 2 and 4 per agent Pointer meets the target with 0.451 lines a cycle in
both runs, and its occupancy is within a few tenths of Full-map at 8 and 16.
Memory is the bound in both runs. It holds 46.6 of its 48 reads,
the CompAck table 60 of its 64 slots, and DAT-out is busy on 90% of cycles.
At 2 per agent nothing is retried and about 55 reads wait in their POC
entries for a memory read slot (57.1 accepted without an AR, 2.5 of them in
the request queue). At 4 per agent the 256 requests exceed the 254 places
of the slice (62 agent entries, 128 queue slots and 64 CompAck slots), so
the queue stays nearly full, 7.3% of REQ flits are retried and the extra
requests only wait longer, as in Full-map at 16. The short form in ``make
test`` (``top_ptr_bandwidth_short``, 2 per agent with 64-line caches and a
5,000-cycle window, on the same build) gives 0.451.

At 8 per agent the 64 agents can keep 512 requests outstanding, about twice
the 254 places. Once the caches are full and the Evicts join the stream,
more PCrdGrants are owed than there are free places, and in steady state
every request is retried once, although the queue holds 0.4 requests on
average. Each line then costs five RSP-out flits: a RetryAck and a
PCrdGrant for the read, the same for its Evict, and the Evict's Comp (the
read's CompData goes on DAT-out). RSP-out carries one flit a cycle, so the
run cannot pass 0.2 lines a cycle, and it measures 0.200 with RSP-out busy
on every cycle (RetryAck 0.400, PCrdGrant 0.400 and Comp 0.200 a cycle).
That ceiling belongs to the retry rule of the interface specification
(Retry and credit grants) under this load, not to a fault, because the
reference model found none and the longest request took 705 cycles. The
run is reported beside the targets.

With 64 aligned streams the agents hold 7.97 lines a set, but the set hash
spreads them less evenly than 16 streams. In the run at 2 per agent 1,530
sets hold 12 lines and 1,550 hold 4, and no set holds more than 12, so no
allocation took a victim with all 16 ways on.

The Full-map agents of the aligned run at 8 hold 32,645 lines at the end of the
window, 7.97 a set. By the specification's set hash, which the test computes
itself, no set holds more than 9 of them, and 10 in the staggered run.

Before the read hand-off, on an earlier tree, the same runs gave 0.444
lines a cycle at 8 per agent. The 62 agent entries were then full, each held
about 138 cycles a line, because a read kept its entry through its memory
read.
