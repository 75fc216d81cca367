=============
Design review
=============

The slice architecture was reviewed before design work began by reviewers
who had only the requirements and the plan, and who worked concrete cases
through it. A second review of the integration plan added five cases that
the interface specification had to settle, and a third review, after the
first bandwidth measurements, covered the hashed set index, the request
queue and the bandwidth budget. A fourth review covered the read hand-off,
a later one covered the walks over damaged entries, and the last covered
the timing changes of the whole slice. A fault that case 5 left open was
found later in the RTL and is given at the end. Every fault below was fixed
in the plan or in the specification, except DR-8, whose target is missed.
The last column names the test or run that covers it and its result, or says
what is not yet covered.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A holds X in M in a full set. R (ReadShared X from B) is awake but not
       issued. X is chosen as a victim and BI_X is created. S (ReadUnique X
       from C) sleeps behind R. R meets BI_X in F5 and sleeps. Either R and S
       wait on each other, or BI_X wakes both and S snoops B before B has
       its data.
     - Deadlock or data corruption
     - A new BI entry goes to the head of its line's chain. An operation that
       meets a BI entry in F5 sleeps in its place, and a completing BI entry
       wakes only the next entry of its chain.
     - Top-level test ``victim_rs`` (passes) and the exact sequence in the
       POC unit test ``poc_small`` (passes). The pipeline model is described
       in the protocol models document.
   * - DR-2
     - A holds L in M, the only entry of region register R. An atomic,
       ReadShared or I/O read for L is accepted, then L becomes a victim and
       R's count drops to zero. The region lookup misses, the request reads
       stale memory and never reaches the F5 BI check.
     - Data corruption
     - Every region lookup also compares the BI addresses and a match counts
       as a hit. A victim's count is decremented only when its BI entry
       completes.
     - Top-level tests ``victim_rs``, ``victim_atomic`` and
       ``victim_ioread`` (all pass). ``io_write_bi`` sends I/O writes at a
       line around its BI in both builds, with the owner dirty and clean
       (pass).
   * - DR-3
     - A holds X in M and sends WriteBackFull. An I/O read of X goes first
       with SnpOnce, and A returns the data and drops it as stale. The
       directory still lists A as owner, so the home sends WbGrant and waits
       for data A no longer has. SnpSharedFwd fails the same way.
     - Data loss or hang
     - The agent keeps writeback data until the home answers. Invalidating
       snoops remove it from the directory, so it then gets Comp. SnpOnce and
       SnpSharedFwd leave it the owner, so it gets WbGrant.
     - Top-level test ``wb_cross`` (passes), and the crossings in the message
       model.
   * - DR-4
     - One I/O port issues 57 line reads. The first sleeps behind an agent
       entry. The other 56 take every line that requests may use and hold it
       for in-order return, so the first never gets a line.
     - Deadlock
     - Each I/O port reserves buffer lines in its own request order, at most
       eight at a time, with one line per port kept for it alone.
     - Top-level test ``io_buffer`` (twenty reads per port, the first
       behind a held snoop).
   * - DR-5
     - A wide way has one flipped bit. The operation sees a non-zero
       syndrome, replays without writing, reads the same word again and
       replays again. Victim searches and walks stick on the same way.
     - Hang
     - F6 writes the corrected word back while the set is still locked, then
       the operation replays.
     - Top-level test ``ecc_single`` (passes) and the pipeline unit tests,
       which check the corrected word in the array afterwards (pass).
   * - DR-6
     - B's ReadShared adds B to L's entry and sends CompData. A flush or
       drain walk reaches L, moves it into a BI entry and snoops B before the
       data arrives. B answers I, the BI completes, then CompData arrives and
       B holds L untracked.
     - Data corruption
     - The walks skip ways recorded by an active POC entry, as victim choice
       does, and come back to them after that entry completes.
     - Top-level tests ``walk_grant`` (a flush and a drain meeting held
       CompAcks), ``flush_traffic``, ``drain`` and ``drain_traffic`` in
       both builds (pass).
   * - DR-7
     - Way 15 is drained, powered off and re-enabled without being
       initialized. A narrow double-bit error makes the set be rebuilt from
       the wide entries, and garbage in way 15 reads as a valid entry whose
       random region index is later decremented.
     - Data corruption through a broken region count
     - A re-enabled way is written with invalid entries before it takes
       allocations. The wide array is authoritative and every change of an
       entry, freeing included, is written to its wide way.
     - Top-level test ``way_garbage`` (drain, power-off, random words in
       the way, re-enable and a narrow double-bit error in that set, then
       the invariants) passes, and the ``pm_full`` unit test checks the
       way-init walk after re-enable.
   * - DR-8
     - On private streaming every read of an unheld line region-hits but
       matches no partial tag, and every Evict reads one wide way. Counting
       only wide reads gives 97% avoided at any number of region registers
       while the narrow word is read every time. Counted by accesses, no exact
       design can pass 57% on that workload.
     - Target missed
     - None in the design. The target is counted per request as the
       requirements state it. A request whose first lookup reads any wide
       way is one tag-array read, against one for every request, and we
       report beside it the share that read neither array and the
       tag-array bits avoided, at 16, 32 and 64 registers for all three
       workloads. The miss is listed under Known issues in the README.
     - With 64 registers, ``measure_filter_r64`` and
       ``measure_filter_ptr_contiguous``, ``_apart`` and ``_pages`` (``make
       measure``) measure 57.1% of requests with no wide way read on private
       streaming with contiguous and apart buffers in both builds, and
       51.3% (Full-map) and 51.1% (Pointer) as pages, at commit 152dc17.
       These four runs fail on the target, and so does the short form
       ``tags_pages`` (69.4%). The short forms ``tags_contiguous`` and
       ``tags_apart`` pass at 75.0% on their shorter streams, and
       ``measure_filter_r16`` and ``_r32`` report all three workloads and
       pass. The figures are in the microarchitecture document (Filtering
       as measured).
   * - DR-9
     - F0 held a pick over 64 entries, a 64:1 mux of the line and a
       64-register region match in series, about 2.6 ns against 1.64 ns.
     - Timing
     - The region match moves to the allocation cycle beside the CAM. F0
       only picks and checks the set interlock.
     - ``make synth`` per unit at full size. The region lookup round trip in
       the allocation cycle left about 58 ps before wires, so its result is
       now registered and applied a cycle later, and the region filter gets
       its own copy of the allocation choice. ``make synth-dhn_poc`` and
       ``make synth-dhn_region_filter`` then bounded the round trip at
       +223 ps (Full-map) and +184 ps (Pointer) before wires. The region
       filter now registers the lookup, so the match makes no round trip in
       one cycle, and at commit ``3853922`` the POC's ``region_line_o`` and
       ``region_hit_i`` meet their budgets (Synthesis and layout, Results).
   * - DR-10
     - A lookup with no snoop took 10 cycles (accept, allocation, F0, F1 to
       F5, buffer reservation, AR queue, ARVALID) against a budget of 9.
     - Target missed
     - Read-type requests reserve their buffer line at allocation, and F5
       writes the AR queue through a bypass, so ARVALID comes in c8. The
       bypass starts from the pipeline's ``direct_read`` flag, because the
       full decision and the POC's memory job do not fit one cycle together.
     - Top-level test ``latency``: 9 cycles for every lookup without a snoop
       and 5 on a region miss (passes).
   * - DR-11
     - F5 held the covering search, a 64-way find-first and the write
       enables, about 2.1 ns, with the victim move and decrement on top.
     - Timing
     - The covering search runs in F4 and F5 corrects it only against the
       previous cycle's commit. An operation with a victim holds F5 two
       cycles.
     - ``make synth-dhn_sf_pipe`` at full size at commit ``3853922``
       (between registers +574 ps in Full-map and +571 ps in Pointer at the
       slow corner, with its port misses in Synthesis and layout, Results),
       and the region filter
       unit test of a commit meeting the previous cycle's commit (passes).
   * - DR-12
     - DAT carries one flit a cycle. If 10% backpressure removes credit
       returns for good, it carries at best 0.45 lines a cycle, and start-up
       takes it below.
     - Target missed
     - A withheld credit is returned on a later cycle, so DAT carries 0.5
       lines a cycle and 48 outstanding reads (0.475) are the limit. The I/O
       ports keep one POC entry each, leaving 62 for agents.
     - Bandwidth measurement at full size (``make measure``, tests
       ``measure_bandwidth_aligned_8`` and ``measure_bandwidth_credit_stall``).
       With the backpressure at the memory's readies and behind the mesh's
       per-agent queues, DAT-out is not the limit at the target, and the
       variant with the slice's own credit returns withheld touches its
       0.45 ceiling (the microarchitecture document, Read bandwidth as
       measured).

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Entries that reserve a buffer line at allocation even while asleep.
       A run of same-line reads sleeping behind one head holds every line
       that agents may take, and the head, woken after a BI, cannot get one.
     - Deadlock
     - Only awake entries reserve a buffer line. An entry that sleeps at
       allocation reserves after it wakes, and one that goes back to sleep
       before its memory read is issued returns its line.
     - Top-level test ``cx_buffer_starve`` (passes) and finding M-1 of the
       message model.
   * - 2
     - Pointer build, coarse entry. R's copy was invalidated, but its group
       bit stays set. R's CleanUnique is answered with Comp, and R takes a
       unique grant on a line it no longer holds.
     - Data corruption
     - On a coarse entry CleanUnique is served as ReadUnique unless R is the
       recorded owner.
     - Top-level test ``cx_coarse_cleanunique`` in the Pointer build (passes)
       and finding M-2 of the message model.
   * - 3
     - An I/O burst whose PA[8:6] belongs to another slice is served on the
       local line with the same PA[47:9], which is a different line.
     - Data corruption
     - I/O ports take full physical addresses. The interconnect splits bursts
       at 64 bytes and routes on PA[8:6], and a port answers DECERR without
       any access when PA[8:6] differs from ``slice_id_i`` or a burst leaves
       its line. Agent requests use PA[47:9] only.
     - Top-level test ``flows_io``: another slice's line and a burst
       leaving its line get DECERR with no access or snoop (passes).
   * - 4
     - WriteBackFull meets a damaged entry and no clean hit. The home cannot
       tell whether R is still the owner. WbGrant to an agent that lost its
       data hangs, and Comp to a real owner loses the data.
     - Data loss or hang
     - The home sends SnpOnce to R and sends WbGrant only if R still reports
       the line dirty, otherwise Comp.
     - Top-level test ``cx_damaged_wbf`` (passes, with damaged-entry
       broadcasts left out of snoop accuracy as specified). Finding M-3 of
       the message model.
   * - 5
     - A way is re-enabled and its invalidation walk starts while its supply
       is still ramping, so the writes are lost and garbage entries remain.
     - Data corruption
     - Each way has a power-good input with a two-flop synchronizer. After
       its power-off bit clears, the way's invalidation walk starts only when
       power-good is seen, and the way takes no reads, writes or allocations
       until that walk ends.
     - Top-level tests ``way_enable_late`` and ``way_enable_never`` (power-good
       late or never, under traffic, pass) and the ``pm_full`` unit test.

Review of the hashed set index and the bandwidth budget
=======================================================

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-13
     - 16 agents with 8 requests each and full caches. Every new request is
       retried once, so a line costs four REQ flits and five RSP flits, which
       caps the slice at 0.25 lines a cycle.
     - Target missed
     - A request queue of 128 slots ahead of the POC, bypassed when empty,
       with RetryAck only when it is full. An Evict's Comp needs no CompAck.
     - Bandwidth runs (``make measure``, ``measure_bandwidth_aligned_8``
       and the others), which retry no REQ flit at 4 and 8 per agent (the
       microarchitecture document, Read bandwidth as measured).
       ``queue_retry`` (queue full, RetryAck, round-robin grants and
       resends, both builds, passes), ``reset_queue`` (passes), the message
       model's queue runs (pass), and the ingress fairness proof of ``make
       formal`` (bounded, depth 16, passes).
   * - DR-14
     - At 0.45 lines a cycle, reads, granted resends and Evicts waiting for
       their CompAck need more than the 62 agent entries.
     - Target missed
     - A read-type entry frees when its CompData or Comp leaves, and a
       CompAck table of 64 slots keeps the line's hazard. A read served from
       memory hands its line to a slot as soon as its memory read has
       issued, and the memory master sends its CompData from the buffer. An
       Evict's entry frees at its Comp.
     - ``compack_order``, ``compack_full``, ``cx_table_hazard``,
       ``cx_table_chain``, ``cx_table_victim`` and ``cx_table_ways`` (pass
       on the small Full-map build with the hand-off), findings M-5 to M-7
       and P-3 below, and the POC unit test
       ``poc_full``, which fills all 64 slots (passes). At the shipped
       Full-map size the three ``top_full_tags_*`` runs of ``make test``
       hand off every read served from memory, with no request open longer
       than 654 cycles, and pass every check except the tag-read target in
       ``top_full_tags_pages`` (DR-8). With the hand-off, the bandwidth runs
       meet the target at 8 and 16 per agent (``measure_bandwidth_aligned_8``
       and the others, the microarchitecture document, Read bandwidth as
       measured).
   * - DR-15
     - With buffers 4 MiB apart the tag bits that separate agents flipped
       only low set bits, so streams filled half the sets on all 16 ways,
       automatic shutdown drained ways, and most allocations needed a victim.
     - Target missed
     - The set hash lets low tag bits flip high set bits, the partial tag
       stays a fold of the unhashed tag, and automatic shutdown drains no way
       until 4,096 cycles have passed without a victim. A settled window of
       4,096 cycles with VICTIM_WM victims or more gives a way back, and a
       floor keeps it on until occupancy has fallen by NumSets entries.
     - Per-set occupancy of the aligned streaming run, with no victims
       (``measure_bandwidth_aligned_8``, the microarchitecture document,
       Read bandwidth as measured). ``hash_set_fill`` and ``hash_pair`` on
       both builds (pass), the ``pm_full`` unit test of the victim window
       and of the victim enable (passes), ``auto_victims`` and
       ``auto_victims_enable`` on both small builds (pass), and
       ``measure_auto_ways_streaming`` (``make measure``, passes with 0
       victims in the last 3,700 lines at 10 ways).
   * - DR-16
     - A buffer line reserved at allocation is held about 116 cycles, so
       0.45 needs 52 of the 54 agent lines.
     - Target at risk
     - A lookup-path read that F5 sends straight to memory takes its buffer
       line at F5, from a line that the buffer has picked ahead. It waits in
       its entry when none is free, and so does a read whose snoop can return
       data. Agent requests keep a floor of four free lines
       (``AgentBufFloor``).
     - ``buffer_data`` for the line picked ahead and the floor, and
       ``measure_latency_full`` (``make measure``), where a lookup with no
       snoop still takes 9 cycles from accept to ARVALID at the shipped
       Full-map size. The buffer lines that the ports show in use during
       the bandwidth runs are in the microarchitecture document (Read
       bandwidth as measured).
   * - DR-17
     - The link returns at most one credit a cycle, so withholding the
       slice's own credit returns on 10% of cycles makes 0.45 a ceiling.
     - Target unreachable as measured
     - Backpressure is applied at the memory model's ready signals and at
       each agent's own inputs behind the mesh's per-agent queues. The
       credit-withholding variant is reported with its ceiling.
     - Both variants in ``make measure`` (``measure_bandwidth_aligned_8``
       and ``measure_bandwidth_credit_stall``). The first meets the target
       and the second touches its 0.45 ceiling (the microarchitecture
       document, Read bandwidth as measured).
   * - Not adopted
     - F0 could issue two operations of one set on consecutive cycles
       because the lock vector is registered.
     - None
     - The POC keeps out the set it issued in the previous cycle, and every
       entry carries its hashed set.
     - ``hash_pair`` issues two lines of different agents that hash to one
       set back to back, on both builds (passes), and the assertion
       ``a_issue_new_set`` of ``dhn_poc_issue`` runs in every test.

Review of the read hand-off
===========================

The third measurement gave 0.444 lines a cycle at 8 per agent, with the
agents' 62 POC entries and their buffer lines both full while memory's 48
reads were not. The revised plan hands a read served from memory to the
CompAck table once its memory read has issued, reserves a lookup-path read's
buffer line at F5 from a line picked ahead, lowers the agents' buffer floor
to four lines and grows the table to 64 slots. One reviewer read the
requirements and the revised plan and worked the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-18
     - A set has two enabled ways, and two reads fill them and hand off. A
       third read of the set finds both ways excluded as slot ways and
       sleeps for a BI or same-set completion. Both CompAcks free their
       slots and nothing wakes it. A walk that passed over a slot's way
       waits for the same event.
     - Hang
     - A freed slot counts as a completion in its set. It wakes the set's
       sleepers that wait for a victim, and the walk comes back to its way.
     - ``top_full_handoff_two_ways`` and ``top_full_handoff_victim_walk``
       (pass with the hand-off in the RTL), and the ``top_ptr_handoff_*``
       runs on Pointer (pass).
   * - DR-19
     - The owner forwards CompData carrying entry E's number. E is freed
       at its CompData and reused by a request that waits for its own
       CompAck, and the forwarded read's CompAck is taken as that
       request's. A handed-off read that found the table full had the same
       fault.
     - Data corruption and hang
     - A slot is taken when the number that the CompAck will carry is fixed
       (with the memory read for a handed-off read), and that number names
       the slot. A forwarded read keeps its entry until its CompAck, and an
       entry that finds the table full keeps its place until its own
       CompAck.
     - ``top_full_handoff_reuse`` and ``top_full_handoff_table_stream``
       (pass with the hand-off in the RTL), the POC unit test ``poc_full``
       with all 64 slots held (passes), and the ``top_ptr_handoff_*`` runs
       on Pointer (pass).
   * - DR-20
     - An AtomicAdd on an unheld line writes memory and returns the old
       value. Its entry was freed at the AtomicData and its line released
       before B, and a ReadShared of the line read memory before the write
       had landed.
     - Data corruption
     - An entry with a memory write outstanding (atomic, I/O write, merged
       line) frees only after the write's B response.
     - ``top_full_handoff_write_b`` (passes with the hand-off in the RTL)
       and the ``top_ptr_handoff_*`` runs on Pointer (pass).

Review of the walks over damaged entries
========================================

The error rule for walks was revised so that a flush or drain leaves an
entry with an uncorrectable wide word in place, and one reviewer worked the
revised rule through way control.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-21
     - A way holds a wide word with a double-bit error for a line that an
       agent holds in M. The drain walk keeps the entry, the way ends
       powered but disabled, and the re-enable writes it with invalid
       entries. The region count leaks, and another agent's ReadUnique
       misses and is granted the line from memory.
     - Data corruption
     - A drain that cannot empty a way sets its WAY_ENABLE bit again, so
       the way takes allocations with its contents and never gets a way
       init walk. The way is recorded in WAY_DAMAGED, the walk ends with
       STATUS.WALK_DAMAGED set, and automatic mode does not choose the way
       again until a reset.
     - Top-level test ``top_full_ecc_walks`` (passes), the ``pm_full`` and
       ``pm_ptr`` unit tests (pass: a drain of a damaged way by software,
       a second drain of it, and automatic mode passing over it), and
       top-level test ``top_full_dr21_drain_damaged``, which is written
       from the interface specification on its own and passes with this
       fix, as does ``top_ptr_dr21_drain_damaged``, the same test on Pointer.
       ``dr21_flush_damaged`` covers a flush over the same entry on both
       builds (passes).

Review of the slice timing
==========================

The whole slice missed its clock at synthesis on paths from the pipeline's
F5 registers through the POC's result handling into the memory master,
while every unit met its own constraints. The plan now has the pipeline
send the memory read of a lookup-path read itself, gives the memory master
a credited queue for those reads, and looks the region registers up from
the ingress's allocation register. One reviewer read the change for
failures in operation, at limits and at mode changes. The tests below are
written from the interface specification. They passed on the RTL in which the
POC still sent every memory read, which keeps the same rules, and they run in
``make test`` on the present RTL, in which the memory master takes the F5
read.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-22
     - The unit constraints gave each neighbour 20% of the clock on every
       port, so a sender could spend 80% of the cycle before its output and
       the receiver 80% after its input. The F5 result, the POC's handling
       and the memory master's tracker together took about 2,050 ps against
       1,739.
     - Timing
     - Every port has a budget whose sender share, wire share and receiver
       share add up to at most a clock, with registered outputs by default
       and explicit splits for connections that are combinational on both
       sides (``syn/constraint.sdc``, ``syn/port_splits.tcl``).
     - ``make synth SYN_UNITS=dhn_slice`` at commit ``40e7dac``: the
       whole slice meets the clock with no failing endpoint in both builds
       (Full-map +88 ps, Pointer +79 ps). Every combinational connection
       has a split, and ``make synth-<unit>`` at commit ``3853922`` (the BI
       tracker at ``40e7dac``) met it in every unit run except the data buffer (-625 ps), the POC
       (-279 and -284 ps) and the pipeline (-795 and -778 ps). Those three
       now meet it too (``make synth-<unit>`` at commits ``8d13cc0``,
       ``e28acb6`` and ``5fca6fd``), and the slice has not been synthesized
       again since ``40e7dac``.
   * - DR-23
     - Read A leaves F5 with buffer line 12 and slot 3 while read B, in F4
       in the same cycle, copies the same line and slot from context staged
       during F4, and leaves with them a cycle later.
     - Data corruption
     - Nothing is copied at F4. The memory master takes the buffer's
       picked-ahead line and the CompAck table's slot register for this
       path, both refilled at the edge after the read is sent, and a read
       that finds either empty goes through its entry.
     - Top-level tests ``top_full_dr23_direct_stream`` and
       ``top_ptr_dr23_direct_stream`` (pass): lookup-path reads on
       consecutive cycles with the table and the buffer share run out,
       one CompData per request checked against the shadow memory, and
       the memory model rejecting an AR whose ID is open.
   * - DR-24
     - A region-miss ReadShared issues its memory read in c3, its
       allocation pass reaches F5 with a miss and a free way, and the
       pipeline sends a second read. Atomics on a region miss do the same,
       and an I/O read would land in an agent's buffer line.
     - Data corruption
     - The operation carries a send bit, set at F0 only for an entry with
       no memory read planned, issued or done and no buffer line, and an
       I/O read carries its port's own line.
     - Top-level tests ``top_full_dr24_region_miss`` and
       ``top_ptr_dr24_region_miss`` (pass): region-miss reads and every
       atomic alone and back to back with one data grant and one memory
       read per request, and I/O reads checked against the shadow memory.
       The specification exposes no free count of the data buffer, so a
       lost buffer line is not checked.
   * - DR-25
     - 48 reads are out and the read queue is full when F5 sends a direct
       read. The job is dropped or takes the cycle of a POC job, the entry
       retires into its slot, and no AR ever carries the line.
     - Hang
     - The memory master gives the pipeline registered credits for a queue
       of its own and takes POC, BI and pipeline jobs in the same cycle. A
       read without a credit goes through its entry.
     - Top-level tests ``top_full_dr25_ar_stall`` and
       ``top_ptr_dr25_ar_stall`` (pass): streaming with ARREADY held low
       for 200 to 600 cycles at a time, every request within the
       completion bound. The memory master unit test with all three
       sources on every cycle belongs to the new memory master and is not
       written yet.
   * - DR-26
     - Read A holds F5 for two cycles for its victim, read B of another
       agent enters F4 and is staged over A's context, and A's read leaves
       with B's requester and transaction.
     - Data corruption and hang
     - Requester, transaction and line travel with the operation from F0
       and the granted state comes from the F5 registers. Anything kept in
       a register holds through both F5 cycles.
     - Top-level tests ``top_full_dr26_victim_pair`` and
       ``top_ptr_dr26_victim_pair`` (pass): a full set with two ways left
       on by software and by automatic way control, and a second agent's
       read on the cycles around the one that takes the victim, with the
       requester, transaction and data of every CompData checked.
   * - DR-27
     - With every path registered as the one-boundary rule asks,
       allocation needs four unit crossings in one cycle, and the region
       miss reaches ARVALID in c7 and the lookup in c9.
     - Target missed (latency)
     - The region registers are looked up from the ingress's register and
       the result is registered in the region filter, a region-miss read
       takes a line picked ahead, and the ingress admits against a
       registered free-entry count.
     - Top-level tests ``top_full_latency``, ``top_ptr_latency``,
       ``top_full_latency_atomic`` and ``top_ptr_latency_atomic`` (pass):
       ReadShared, ReadUnique and every atomic on both paths in the small
       builds, and MakeUnique with no memory read, and
       ``top_full_latency_clean_unique`` and ``top_ptr_latency_clean_unique``
       (pass): a CleanUnique served as ReadUnique on both paths. The
       shipped sizes are measured by
       ``make measure`` (``measure_latency_full``, ``measure_latency_ptr``),
       which was not run for this table.

Protocol model findings
=======================

The protocol models confirmed cases 1, 2 and 4 above and found more faults
in the plan, recorded here in the same form. M-5 to M-7 and P-3 were found
when the request queue and the CompAck table were added to the models, and
M-8 when the hand-off of reads at their memory read was added.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - M-4
     - After a wide uncorrectable error, the entry is rebuilt from SnpOnce
       answers, and an agent that answered in E is recorded as a sharer. It
       later stores silently, and the next I/O read returns stale memory.
     - Data corruption
     - An agent that answers UC or UD becomes the owner of a U entry in the
       rewrite.
     - Run ``case_rebuild`` of ``make -C model counterexamples`` (the fault
       returns without the fix), and top-level test ``io_read_damaged``: an
       I/O read of the damaged entry, a silent store by the agent that
       answered UC, and a second I/O read that must return the new data
       (passes).
   * - P-1
     - Two back-to-back allocations in different sets both choose a register
       one below its maximum count, and the second increment overflows it.
       At full size the count wraps and the register can free while entries
       still point to it.
     - Data corruption
     - A register is chosen only while its count leaves room for every
       commit that can land ahead of the operation (below 65,534 when
       covering, below 65,531 when widened).
     - Run ``case_saturation`` of ``make -C model counterexamples``, and the
       saturation run of the ``region_filter`` unit test (passes).
   * - M-5
     - A's MakeUnique has its Comp in flight and its entry freed into the
       CompAck table, then B requests the line. SnpSharedFwd overtakes A's
       Comp, and B keeps a stale shared copy beside a writer.
     - Data corruption
     - A new request of a line in the table sleeps until that CompAck.
     - Run ``case_table_hazard`` of ``make -C model counterexamples``, and
       top-level test ``cx_table_hazard`` (passes).
   * - M-6
     - B's request already sleeps behind A's entry when the entry frees into
       the table, and is woken by the hand-off.
     - Data corruption
     - The slot takes the entry's place at the head of the chain, and only
       the CompAck wakes the next entry.
     - Run ``case_table_chain``, and test ``cx_table_chain`` (passes).
   * - M-7
     - A line whose CompAck is in the table is chosen as a victim. The BI
       snoop overtakes A's CompData, and A holds a line with no entry.
     - Data corruption
     - A slot keeps the entry's way out of victim choice, and the drain and
       flush walks pass over it until the CompAck.
     - Run ``case_table_victim``, and test ``cx_table_victim`` (passes).
   * - P-3
     - A read waits because every way of its set is held, one of them by a
       table slot, and the slot's CompAck does not wake it.
     - Hang
     - A CompAck leaving the table also wakes the set's waiting allocations.
     - Run ``case_table_wake``, and test ``cx_table_ways`` (passes).
   * - M-8
     - B's WriteBackFull waits in the network while C takes the line with
       SnpUniqueFwd, A reads it from C and C writes it back. B's request
       then meets an S entry, which we had believed no flow could reach.
     - None
     - None needed. B is not the owner, so it gets Comp I and nothing is
       written. The specification now gives the case.
     - Run ``case_wb_shared`` of ``make -C model counterexamples`` (the
       property fails as expected), and test ``handoff_wb_shared`` on both
       builds.

Way power handshake
===================

The fix of case 5 gave each way a synchronized power-good input, but let a
level from before the power-off count as the supply being back. The fix
below changed the specification (Way power) and the port connection for a
slice without power switches.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 26 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-28
     - Way *w* is drained and its power-off bit rises before its switch
       acts. Software sets the WAY_ENABLE bit again, and the switch cuts the
       supply in the cycle before the request falls. The synchronizer still
       shows power-good high, so the way init walk writes the unpowered way
       and the way takes allocations from 1,038 cycles after the request
       fell, while power-good stays low until 1,500 cycles after it fell.
       The lost writes leave random words behind valid narrow bits.
     - Data corruption
     - The power-off bit and power-good form a four-phase handshake, and
       the bit changes only after power-good has answered its present value.
       It stays high until power-good has been seen low, and a way that
       waits for power-good is initialized, or sent back off, only once
       power-good has been seen high. Only levels sampled after the last
       change of the bit count. The power switches are reset with the
       slice, and a slice without switches connects power-good to the
       inverse of the power-off bit.
     - The ``pm_full`` and ``pm_ptr`` unit tests (pass). An ideal switch of
       one way cuts the supply in each cycle from two before to nine after
       the setup of the write that sets the bit again, does not answer at
       all, and meets a WAY_ENABLE clear long before and in the cycles
       around the return of power-good and a reset in each phase. On the
       RTL without the fix both tests fail, with walk rows and lookups in
       the unpowered way when the cut is one cycle before the old request
       fell. The top-level tests ``way_enable_late``, ``way_enable_never``,
       ``auto_ways``, ``auto_victims``, ``auto_victims_enable``,
       ``reset_walks`` and ``way_garbage`` pass on Full-map, and
       ``auto_victims``, ``auto_victims_enable`` and ``drain_traffic`` on
       Pointer, with the testbench's switches answering as the
       specification requires.
