===============
Protocol models
===============

Two Murphi models check the coherence protocol of the slice and the filter
pipeline that reads and writes its state. They were written from the
architecture before the point-of-coherence queue, snoop engine and decision
logic, and what they found is in the interface specification or listed
below for the microarchitecture. The request queue and the CompAck table
were added to both before their own RTL, and so was the hand-off of a read
served from memory to the table at its memory read. Both are run with rumur by ``make
model`` (``make -C model``), which builds every run below into
``build/model``, compiles the generated C with ``cc -O2 -mcx16`` and fails on
any error, on a run that is not finished after five minutes, and on a run
that reports no states. ``make -C model counterexamples`` removes one fix at a
time and passes only if rumur reports the error that the fix prevents.

Message model
=============

``model/message.m`` has caching agents with real MOESI state and a data
value per line, the home with its directory, request queue, POC chains,
tracker, CompAck table, retry and credit grants, data-buffer lines,
back-invalidation, far atomics and one I/O port, and memory. The data value is one bit that every write inverts, and a
ghost copy holds the last written value of each line.

Agents send ReadShared, ReadUnique, CleanUnique, MakeUnique, WriteBackFull,
Evict and one far atomic that stands for all five, and store to lines they
hold in E or M. The I/O port sends line reads (SnpOnce), full-line writes and
partial writes, each its own request on its reserved entry. An agent keeps at
most one request outstanding, which the protocol allows per line and the
model narrows to one per agent to keep its size down.

Every channel is an unordered network. Nothing in the architecture needs
order within REQ, SNP, RSP or DAT, because the home keeps a line's hazard
until the CompAck and until the memory write's B response, and never has two
snoops of one line at one agent. Each network holds at most one message per
agent, line and channel, and a second one is an error, so the model also
checks that bound. Forwarded data goes from the snooped agent straight to the
requester. A credit grant may arrive before the RetryAck it answers.

The home serves the head of each line's chain. A decision is one atomic step
that reads and writes the directory and sends the snoops, and the responses,
data, CompAck and memory write B are separate events. A memory read returns at
once, since its line's data cannot change under the hazard. A snoop-filter
entry is modelled per line (state S, U or O, holders and owner) with a fixed
number of ways, so a full filter forces a back-invalidation. With one line,
the runs let a BI start whenever the line's entry is not recorded by an active
request, which is what an allocation to another line of the set may do.

Request queue and CompAck table
-------------------------------

Agent requests enter a request queue and leave it in arrival order for a
free agent entry, where they join the tail of their line's chain. A fresh
request is taken into the queue only if, after taking it, as many slots stay
free and unreserved as there are RetryAcks owed a grant. Otherwise it gets
RetryAck. A grant reserves a slot while one is free and unreserved, and the
resend always finds it. The model may give a grant to any agent that is owed
one. Agents are a scalarset and have no order, so this includes the
round-robin order but does not check it.

A read served from memory hands off when its memory read issues, which in
the model is the step that decides it or that takes its last snoop
response, so its directory write is done and no snoop is out. A free slot
takes the line, the grant and the buffer line, and the entry frees at once.
A separate rule later plays the data path. It reads memory, checks the
value against the ghost copy, sends the CompData and frees the buffer line.
Because the memory value is read only when the CompData is sent, a write
that reached memory between the hand-off and the data would show up as
stale data.

When any other entry has sent its grant and waits only for the CompAck, the
CompAck moves to a free slot of the CompAck table and the entry frees. The slot takes
the entry's place at the head of the line's chain. Requests that were asleep
behind the entry, and requests that arrive later, sleep until the CompAck,
and the line is treated as recorded, so it is never a victim. When the table
is full as the grant leaves, or as a read served from memory issues its
read, the entry waits for the CompAck itself and stays until it arrives,
because the grant carried the entry's ``home_txn``. An
entry whose CompData was forwarded also waits itself, and an Evict or a stale
WriteBackFull frees as its Comp leaves. The I/O port's requests do not pass
through the queue. Each takes the port's reserved entry.

A message that a state does not expect is an error (for example Comp to a
CleanUnique whose agent is in I, WbGrant to an agent that lost its line, or a
CompAck that matches neither a table slot nor a waiting entry). The
invariants are:

* one writer or many readers, and at most one dirty owner,
* every valid copy holds the last written value, every read from memory
  returns it, and so do a merged partial write and an atomic's operand,
* inclusion: a held line is in the directory, under back-invalidation,
  covered by a damaged way, about to be invalidated by a snoop in flight, or
  granted its writeback,
* in Full-map, no snoop reaches an agent that holds nothing and has no Evict
  outstanding,
* an idle slice holds no entry, credit or buffer line, and memory is current
  when no agent holds the line dirty.

Progress is checked by a drain. At any point the model may stop new requests,
stores, BIs and errors. From then on every enabled rule consumes a message or
an entry, so the drain cannot loop, and rumur's deadlock check (no enabled
rule) fails any drained state that still has work. The drain ends only when
the slice is idle. We first used rumur's liveness property (an idle state is
reachable from every state). It passed on the first one-line run, but its
proof grew far past five minutes on the larger runs, so the drain replaced it.

Each run must also reach a list of cover points, and rumur fails a run that
misses one. They include an Evict and a WriteBackFull meeting each snoop type
and a BI, a stale WriteBackFull, a credit grant ahead of its RetryAck,
CleanUnique answered with data, a request waiting behind a BI, a coarse entry,
a rebuilt and a probed damaged entry, an atomic on a held line and a partial
write merged with owner data. For the queue and the table they include a
RetryAck from a full queue, a queued request waiting for an entry, a request
meeting a line in the table, a CompAck handed to the table with a request
asleep behind it, and an entry waiting for its own CompAck because the table
is full. For the hand-off they include a slot whose CompData is still to
come, a request asleep behind such a slot, and a requester's own next
request of the line accepted while its CompAck is still in the network. A
cover whose request or snoop type is switched off in a run is met
trivially.

Two more checks can be switched on. ``WB_SHARED`` makes a WriteBackFull an
error when it arrives at the home (1) or is decided (2) while the line's
entry is S, and ``FIX_WRITE_B`` = false lets an entry free while its memory
write is still in flight.

Pointer build
-------------

The Pointer build is modelled with one pointer and groups of two agents, so
the second holder turns an entry coarse. Two agents share a group and the
third is alone. A coarse entry keeps its group bits on Evict and writeback and
leaves coarse mode only when rewritten from an exact holder set.

Uncorrectable errors
--------------------

One uncorrectable error may hit the entry of a line. Its way then stays
valid and occupies a way for good, and the line is served by the broadcast
flows of the interface specification until a later request writes an exact
entry into the other way.

Pipeline model
==============

``model/pipeline.m`` is cycle-accurate from F0 to F6 with the narrow and
wide arrays, the two-register region filter and its commit port, the POC
entries with their line chains, the BI tracker and the write queue of one
bank, which holds one write per set because a queued write locks its set. One
rule is one clock cycle. In it, at most one request may be accepted, one
waiting POC entry, the BI entry or a CompAck table slot may complete (its
snoops and CompAck or memory write are in), and F0 picks any awake entry
whose set is not locked.
F0 never idles when an entry can issue.

Lines 0 to 4 map even lines to set 0 and odd lines to set 1, both in one
bank, with a one-bit partial tag, so two lines of a set can match the same
narrow slot. Region registers have a three-bit base and mask and a count that
saturates at two. Requests are reads that allocate, Evicts and atomics. The
agents are not modelled: a ghost bit per line says whether an agent may hold
it, set by an allocating decision and cleared by an Evict or atomic decision
or by BI completion. F3 reads and F4 compares, and the compare is modelled in
F4, which is the same because the set is locked.

When a decided read hands off and a CompAck table slot is free, the CompAck
moves to the slot and the entry frees. The pipeline does not tell a read
served from memory, which hands off at its memory read, from one whose grant
has left, because both are one event after F5 here. The slot keeps the
entry's place at the head of its line's chain and its recorded way, so the
way is excluded from victim choice until the CompAck arrives. The CompAck
wakes the next entry of the line and every entry of the set that was waiting
for a way. A read that finds the table full keeps its entry, and the model
folds its wait for the CompAck into its completion.

The stalls and bypasses are those of the architecture and no others: the set
interlock, F5 held for a second cycle by a victim, writes that wait for a
cycle with no array read, replay after a correctable error (with the
corrected word written back in F6) and after a saturated register, sleep on a
BI match in F5, and the wait for a BI, same-set or CompAck table completion
when every way is excluded. The checks are:

* each register count equals the entries and BI entries pointing to it, a
  free register has none, and every entry and BI entry is covered by its
  register (checked for a set once its F6 write has landed),
* the narrow word equals what the wide entries imply, and a line has at most
  one entry,
* two operations of one set are never in F1 to F6 together,
* F5 never finds a line unheld (region miss or no tag hit) while an agent may
  hold it (DR-2),
* F5 decides a line's requests in arrival order, never has two decided
  requests of one line (DR-1), and never decides a request of a line whose
  CompAck is in the table,
* after new requests stop, no awake request goes 16 cycles without a
  decision while nothing else is outstanding, which catches a lost wake-up
  and a replay loop (DR-1, DR-5).

Its cover points are a count reaching zero in the cycle of an increment and of
a widening of the same register, a widened register, a BI created ahead of an
awake request with another request asleep behind it, an operation sent back
to sleep by a BI in F5, a replay at a saturated register, a corrected
word written back, a request asleep on a line in the table, and an allocation
waiting because a way is held for a CompAck.

Runs
====

The full sizes do not finish in five minutes, so each run enables only what it
checks. Every message run has one request queue slot and one CompAck table
slot. Every run below passed in ``make model`` on the present tree, with
the hand-off in the model. The times are the checker's own, on a shared
eight-core machine with a load average of about 20, and generating and
compiling each checker added about a minute there.

.. list-table::
   :header-rows: 1
   :widths: 16 50 17 17

   * - Run
     - Size and requests
     - States
     - Time
   * - message_line
     - three agents, one line, one entry, every agent request except
       MakeUnique and the atomic, BI at any time
     - 1,604,806
     - 40 s
   * - message_chain
     - three agents, one line, two entries, ReadShared, ReadUnique,
       MakeUnique, WriteBackFull and Evict, BI at any time
     - 1,815,375
     - 54 s
   * - message_io
     - three agents, one line, one entry, ReadShared, ReadUnique,
       WriteBackFull and every I/O request, BI at any time
     - 1,687,814
     - 45 s
   * - message_atomic
     - as message_io with Evict, the atomic and I/O reads only, no BI
     - 1,885,289
     - 44 s
   * - message_pointer
     - message_line in the Pointer build, no BI
     - 2,423,170
     - 73 s
   * - message_ecc
     - two agents, one line, two ways, one entry, one uncorrectable error, no
       atomic or I/O write
     - 468,252
     - 10 s
   * - message_two_lines
     - two agents, two lines, one filter way, one entry, ReadShared and
       WriteBackFull, BI only by allocation
     - 1,274,813
     - 41 s
   * - message_table
     - two agents, two lines, two filter ways, one entry, ReadShared,
       ReadUnique, CleanUnique and WriteBackFull, no BI
     - 2,316,381
     - 68 s
   * - pipeline_regions
     - lines 0, 2 and 1 in two sets, two entries, reads and Evicts, no CompAck
       table
     - 1,283,506
     - 119 s
   * - pipeline_victims
     - lines 0 and 2 in one set of one way, three entries, reads and Evicts
     - 513,396
     - 77 s
   * - pipeline_widening
     - lines 0, 2 and 4 in one set of one way, two entries, reads only
     - 407,889
     - 40 s
   * - pipeline_errors
     - lines 0 and 2 in one set, two entries, reads, Evicts and atomics,
       one correctable error
     - 262,914
     - 32 s

RetryAck needs more agents than entries and queue slots together, so
message_chain never sends one, and the runs with one entry do. The queue and
the table made the earlier runs too large, and these were cut to fit: the
three-agent run with every request lost MakeUnique, which message_chain
keeps, the I/O run lost Evict, which message_atomic keeps, and the atomic
and Pointer runs lost BI. pipeline_regions runs without the table, because
the table changes no count. The table fills only in message_table. With one
filter way, as in message_two_lines, a line in the table is never a victim,
so no other line can allocate until its CompAck.

message_atomic was cut to no BI after its earlier form (BI at any time)
passed once with 3,967,127 states in 244 s and then failed to finish in five
minutes on a second run under a higher load. message_two_lines lost
ReadUnique when the hand-off was added. With it, the run passed once in
265 s (3,329,710 states) and then did not finish in five minutes, so two
lines are now checked with ReadShared, stores and WriteBackFull only, and
SnpUniqueFwd is met in the one-line runs. pipeline_regions, which the
hand-off does not change, passed in 270 s after one run that did not finish
in five minutes at a load average of 45, so it has little margin on a busy
machine.

Left out
--------

* Three agents with two lines together. Two lines multiply the one-line
  space roughly twentyfold, so the two-line run has two agents and four
  requests, and the one-line runs start BIs on their own.
* More than one outstanding request per agent, and more than two POC
  entries for agents. An agent may send its next request while its last
  CompAck is still on its way, so it can have both in flight.
* A choice among several victims. The victim runs have one way per set, so
  the victim is always the one valid way unless it is excluded, and the
  fewest-sharers rule and its tie-break are not exercised.
* Real sharer counts in the pipeline model (an entry stands for its holders)
  and uncorrectable errors there (the message model has them).
* Drain and flush walks, way shutdown and the init walk. They use the same
  exclusions as victim choice, which the models check only for victims.
* Bank write-queue depth. With two sets in a bank the queue never fills.
  At full size a bank whose F1 and F3 read every cycle starves its queue, so
  the RTL must stop issuing into a bank whose queue is full.
* Memory and snoop data contents beyond one bit, strobes, memory errors and
  the I/O ports' ordering of several bursts.
* SnpOnce and SnpShared to a clean holder return data in the model, where the
  specification answers SnpResp. The data equals memory, so the checks are
  the same.
* A request queue of more than one slot, and a CompAck table of more than
  one slot. One slot already fills the queue, and with two lines it also
  fills the table.
* BI in the Pointer build and beside atomics, and Evict in the I/O run (see
  above).
* The round-robin order of grants and starvation under steady load. New
  requests stop in a drain, so the drain proves that every owed grant is
  given and every queued request is served, but not that an agent is served
  while others keep sending.
* An I/O port's line requests beyond its reserved entry, which take agent
  entries past the request queue.
* The numbers that grants carry. A CompAck is matched to its slot or entry
  by agent and line, which is what a ``home_txn`` gives as long as no
  number is reused while its CompAck is owed. That rule (a forwarded read
  and a read that found the table full keep their entry) is checked by the
  reference model at the ports, not here.
* The time between a hand-off and its CompData. The model lets any number
  of steps pass, which covers a slow memory, but a CompAck can never come
  in the same step as the hand-off of a read served from memory, because
  its CompData has not left yet.

Decisions
=========

The architecture left these open, and the models settled them. The interface
specification states all fourteen.

#. CompAck follows CompData and Comp UC or UD only. The Comp of an Evict or a
   stale WriteBackFull, WbGrant and AtomicData need none.
#. ReadShared on a U or O entry writes "O, same owner, requester added" in F5,
   before the snoop goes out. The owner may then hold the line clean (it was
   E), so an agent in S must be able to forward on SnpSharedFwd, and an Evict
   from the owner turns O into S.
#. An owner whose Evict is outstanding answers SnpSharedFwd, SnpUniqueFwd and
   SnpOnce with SnpResp I, and the home reads memory, which is current because
   the line was clean.
#. CleanUnique from a holder gets Comp UD when it was the owner or a snoop
   returned dirty data (that data is dropped), otherwise Comp UC.
#. An agent accepts CompData as the answer to its CleanUnique whether or not
   it still holds the line (the lost-line and coarse cases).
#. A fresh request is taken into the request queue only if as many slots
   stay free and unreserved as there are RetryAcks still owed a grant.
#. Snoop responses report the state the agent keeps (I, SC, UC, UD, SD), and
   a rebuilt entry makes a UC or UD holder the owner of a U entry.
#. A PCrdGrant may reach the agent before the RetryAck it answers, and the
   agent keeps the credit for its next retried request.
#. A request of a line whose CompAck is in the table waits for that CompAck,
   whether it was asleep behind the entry when the entry freed or arrived
   later (M-5, M-6).
#. A line whose CompAck is in the table is never a victim, and the walks
   pass over it (M-7).
#. The CompAck goes to the table only if a slot is free as the grant leaves.
   An entry that missed the table waits for its own CompAck and never moves
   to the table later, because its grant carried the entry's ``home_txn``.
   Forwarded CompData keeps its entry until the CompAck.
#. A read served from memory hands off when its memory read issues, with its
   directory written and its snoops answered. The slot keeps the line, the
   grant and the buffer line until the data path has sent the CompData, and
   the line until the CompAck. A read whose forwarding snoop was answered
   without data hands off the same way, because no CompAck will come on the
   snoop's number.
#. An entry with a memory write outstanding frees only after its B response
   (the design review's DR-20, reproduced as ``case_write_b``).
#. A stale WriteBackFull can meet an S entry and gets Comp I (M-8).

These are for the microarchitecture:

#. The model takes the way for a rebuilt entry in the lookup of the
   broadcast request, so the rebuild never needs a way after the snoops. If
   the RTL finds the way in its second pass instead, that pass must be able
   to take a victim like any allocation.
#. F5 replays an allocation whose chosen register has reached 65,535 through
   the previous cycle's commit (finding P-1).
#. A table slot keeps its line's recorded way excluded until the CompAck, and
   the CompAck wakes both the next entry of the line and the allocations of
   the set that wait for a way (finding P-3).

Findings
========

Each finding is a counterexample that rumur printed with its fix removed
(``make -C model counterexamples``). The fixed models pass the runs given
in `Runs`_.
The same cases are written as top-level tests in the test-case list.

**M-1. Sleeping reads starve a WriteBackFull of buffer lines.** Two agents,
one line, one agent buffer line, and entries reserve a line at allocation
even when they sleep. B reads X with ReadUnique, gets UC and writes it. B's
WriteBackFull is accepted and sleeps behind the ReadUnique, whose CompAck is
still outstanding. The CompAck arrives and the WriteBackFull is at the head.
A's ReadUnique for X is accepted, sleeps behind it and takes the free buffer
line. The WriteBackFull needs a line for its WbGrant and never gets one, and
rumur reports a deadlock. Fix: only an entry that is awake at allocation
reserves a line. A woken entry reserves before it is issued, and an entry
sent back to sleep by a BI returns its line.

**M-2. CleanUnique on a coarse entry grants a line the requester has lost.**
Pointer build. A holds X in SC and sends CleanUnique, which is delayed. A
ReadUnique from another agent invalidates A with SnpUnique. A's group
neighbour then reads X with ReadShared, the entry turns coarse and A's group
bit is set again. A's CleanUnique sees its group bit, snoops the others and
answers Comp with no data to A, which is in I. Had the owner written X in
between, its data would be lost. Fix: on a coarse entry CleanUnique counts
the requester as a holder only if it is the recorded owner, and is otherwise
served as ReadUnique.

**M-3. WriteBackFull on a damaged entry.** One line with an uncorrectable
error in its way and no clean way. (a) A holds X in UD after MakeUnique and
sends WriteBackFull. The entry is damaged before the lookup. Answering Comp
makes A drop the only copy. (b) B holds X in UD and sends WriteBackFull. A's
ReadUnique goes first and takes X by SnpUniqueFwd, and B keeps only its stale
writeback data. The entry is damaged. Answering WbGrant would let B's stale
data overwrite A's line. Fix: SnpOnce to the requester alone, WbGrant if it
answers with dirty data, Comp otherwise.

**M-4. A rebuilt entry lost a clean unique holder.** B holds X in UC as its
only holder, and the entry is damaged. An I/O read broadcasts SnpOnce, B
answers UC and then writes X silently (UC to UD). If the rebuild records B as
a sharer in an S entry, the next I/O read goes to memory and returns stale
data. Fix: the rebuild records a UC or UD holder as the owner of a U entry.

**P-1. Two back-to-back allocations overflow a region count.** Register 0
covers lines 1 and 2 and has count one below saturation. Reads of line 2
(set 0) and line 1 (set 1) issue in consecutive cycles, and both F4 stages
choose register 0. The first F5 takes the count to saturation, and the second
F5 takes it past. At full size the 16-bit count wraps, and the register frees
while entries point to it. Fix: F5 checks the chosen register's count after
the previous cycle's commit and replays the operation if it is saturated.

**P-2. A correctable error without write-back replays forever.** This is the
design review's DR-5 case, and the model shows it without the fix: the
operation sees the same syndrome on every replay, and the watchdog fires. The
fix (F6 writes the corrected word back before the replay) passes.

**M-5. A request overtakes a CompAck held in the table.** Two agents, one
line. A sends MakeUnique X and B sends ReadShared X. A's MakeUnique is
decided, Comp UD goes to A and the entry frees into the table. If the table
is left out of the allocation compare, B's ReadShared is decided at once and
sends SnpSharedFwd to A, the owner in the directory. The snoop reaches A
before its Comp, and A answers that it holds nothing. The home then reads
memory for B while A takes the Comp, goes to M and writes, so B keeps a stale
shared copy beside a writer. Fix: a request of a line in the table sleeps
until the CompAck.

**M-6. The handoff wakes the request behind it.** As M-5, but B's request
is already asleep behind A's entry when the entry frees into the table. If
freeing the entry wakes the next entry of the chain, as a completion does,
B's request is decided before A's CompAck and the same snoop overtakes A's
grant. Fix: the table slot takes the entry's place at the head of the chain,
and only the CompAck wakes the next entry.

**M-7. A back-invalidation overtakes a CompAck held in the table.** One
line, BI at any time. A's ReadUnique X gets CompData and its entry frees
into the table. If victim choice only excludes ways recorded by active POC
entries, X can be chosen, and the BI entry's SnpUnique reaches A before its
CompData. A answers that it holds nothing, the BI entry completes and frees
X's entry, and A then installs X with no directory entry, which breaks
inclusion. Fix: a line in the table is never a victim, and the drain and
flush walks pass over it.

**P-3. A CompAck from the table does not wake a waiting allocation.** One
set of one way. A read of line 2 is decided, and its CompAck goes to the
table, which keeps its way excluded. A read of line 0 of the same set finds
every way excluded and waits for a BI entry or a same-set POC entry to
complete. The CompAck of line 2 arrives, but neither event ever comes, so the
read of line 0 never issues again and the watchdog fires. Fix: a CompAck that
frees a table slot wakes the set's waiting allocations as well as the next
entry of its line.

**M-8. A WriteBackFull meets an S entry.** We added the property that no
WriteBackFull reaches the home while its line's entry is S, because no test
had reached that case and we believed no flow could. rumur found one at once
(``case_wb_shared``, with the check on arrival and with it at the decision).
B holds X in M and sends WriteBackFull, which is retried and resent late. C's
ReadUnique takes X from B by SnpUniqueFwd, A's ReadShared is forwarded from
C, which keeps it in SD, and C's own WriteBackFull makes the entry S with A
alone. B's WriteBackFull then finds S. B is no longer the owner, so it gets
Comp I and writes nothing, which is the specified flow. Nothing had to be
fixed. The specification now gives this case, and the top-level test
``handoff_wb_shared`` builds it with B's REQ flit held in the mesh.

**DR-20 in the model.** With ``FIX_WRITE_B`` = false, an atomic's entry frees
while its memory write is in flight. A second atomic of the line reads
memory before that write lands, and rumur reports stale memory data
(``case_write_b``).

The design review's DR-1, DR-2 and DR-3 cases pass in the fixed models. The
message runs reach an Evict and a WriteBackFull meeting every snoop type
(SnpOnce, SnpShared, SnpSharedFwd, SnpUnique, SnpUniqueFwd, SnpMakeInvalid)
and a BI, as their cover points show.
