============
Verification
============

The slice is verified at two levels. The hardest units (the region filter,
the snoop-filter pipeline and the POC) have testbenches of their own, and the
other units have short directed unit tests. The top-level testbench drives the
whole slice through its ports with caching-agent models that keep real MOESI
state and data, a mesh model with link credits and backpressure, an AXI4
memory model and an APB master. Expected values come from a transaction-level
reference model (``dv/ref``) written from the interface specification, never
from the RTL.

Everything runs in Verilator 5.052 with assertions on, from random initial
state (``+verilator+rand+reset+2``) on fixed seeds. ``make test`` runs every
unit and top-level test and ends with ``N passed, N failed``. A test that
fails is listed in ``dv/known_issues.txt``, run and reported, and does not
fail the target. The README's Known issues section gives the reason for
each.

Top-level environment
=====================

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Job
   * - ``dv/tb/dhn_tb_top.sv``
     - Clock, reset and the power switches, with the checks of the reset
       values and of the first transfer on each link after a reset. The
       usual switch drops a way's power-good as soon as its power-off bit
       rises and raises it at random, 20 cycles after the bit falls on
       average, or later while a test holds it. A test can choose an ideal
       switch instead, which cuts a way's supply only in a cycle that the
       test names and only while the bit is high, and restores it 1,500
       cycles after the bit falls. A test can also hold ``test_en_i`` high through
       a reset, and the start-up checks then expect every first transfer
       two cycles earlier, because the flops leave reset at E1.
   * - ``dv/tb/dhn_tb_agent.sv``
     - One caching agent per agent number. Loads, stores, Evict on clean and
       WriteBackFull on dirty evictions, snoop answers from what it holds
       (including lines with an Evict or WriteBackFull in flight), CompAck,
       RetryAck and credited resends. Every line of data it receives is
       checked against the shadow memory.
   * - ``dv/tb/dhn_tb_mesh.sv``
     - Link credits on the six channels, random latency, agent-to-agent
       delivery of forwarded data, and backpressure that withholds readies
       and credit returns on a set fraction of cycles. A withheld credit is
       returned later, never lost.
   * - ``dv/tb/dhn_tb_axi_mem.sv``
     - Memory with random or fixed latency, reordering across IDs, ready
       backpressure, ARREADY held low for as long as a test asks, and
       SLVERR or DECERR by address. An AR or AW whose ID is still open is an
       error.
   * - ``dv/tb/dhn_tb_io.sv``
     - AXI4 master on each I/O port. INCR, WRAP and FIXED bursts of any size
       and start, exclusive accesses, ready backpressure, and random traffic
       from several workers at once. A burst cut off by a reset ends without
       a check.
   * - ``dv/ref``
     - Shadow memory, the expected holders of each line, the outcome of every
       request in every directory state, snoop accuracy and the completion
       bound of every accepted request.
   * - ``dv/checkers``
     - Invariants read through hierarchical references after the slice has
       settled: one writer or many readers, inclusion of every agent-held
       line in the directory or the BI tracker, and every region count equal
       to the entries and BI entries that point to its register, each entry
       covered by its register. After a reset they wait for the first REQ
       credit, because the directory holds old words until the init walk
       ends. Every word is checked with its SECDED code first. A damaged
       wide way is not decoded, and a held line with no clean entry must
       then share its set and partial tag with a damaged way and be covered
       by a valid region register. Counts may exceed their clean entries by
       at most one per damaged way in all, never fall below them, and an
       uncorrectable word in a set that the test did not name is an error.

Reference model
---------------

The reference model follows each line through the services of its requests
and BI entries, one at a time in line order. It checks each service against
the decision tables of the interface specification once that service and
every earlier one of its line have completed.

A memory write is matched to its cause by its line and the order of
services, never by its data. The slice has one memory transaction of a line
open at a time, so a write belongs to the line's open service. When that
service already has its request (a WbGrant, an AtomicData sent ahead of the
write, or the snoops of a BI entry), the write is checked at once against
the line as it was before the write, with the request's bytes merged or its
atomic applied. Otherwise the possible causes are the oldest accepted agent
request of the line and the oldest accepted write of each I/O port, kept to
those whose flow fits the service's snoops, memory read and strobes. A
single cause is checked at once. Two causes can remain, for example an
atomic and an I/O partial write that both met dirty data, and the
specification allows either order. The model then holds the write open
until the AtomicData or the I/O B response of one of them names it, and
checks the bytes against the line as it was before the write. Memory's new
value goes into the shadow meanwhile, so that later reads are checked
against it. A whole-line write that follows the memory read of a service
with no request yet is held in the same way, because it can be an atomic's
write in that service or a full I/O write that starts the next one after an
I/O read.

The completion bound of an agent request is checked when its service is
evaluated, because only then are the earlier services of its line known.
Its k is the count taken at acceptance plus the I/O bursts of its line that
were accepted after it and served before it. The model also keeps the
longest time an agent took from acceptance to completion for each k, and
every top-level test checks those times against the bound at its end.

Top-level tests
===============

The small builds (16 sets of 4 ways, 8 region registers) fill sets and
region registers within a few hundred requests, so back-invalidation and
widening happen in every run. The measurements use the shipped sizes and run
from ``make measure``. The short forms of the targets run in ``make test``
and fail when their target is missed.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it covers
   * - ``flows_read``, ``flows_write``
     - Every row of the decision table for read-type and write-type requests,
       both builds.
   * - ``evict_cross``, ``wb_cross``
     - An Evict crossing a snoop, and a WriteBackFull crossing every snoop type
       and a back-invalidation, with memory checked afterwards.
   * - ``victim_rs``
     - A back-invalidation victim with a ReadShared in flight for its line.
   * - ``region_widen``
     - A region count reaching zero in the cycle of a widening allocation,
       on the widened register and on another one. The last line of a
       register is back-invalidated while its holder keeps the snoop, and
       the widening request is sent over a range of cycles around the
       snoop's release.
   * - ``ecc_single``, ``ecc_double``
     - Correctable errors under traffic, and a wide double-bit error treated
       as all-present, broadcast, logged with an interrupt and rewritten.
   * - ``cx_buffer_starve``, ``cx_damaged_wbf``, ``cx_coarse_cleanunique``
     - The counterexamples of the protocol models.
   * - ``ptr_coarse``
     - Pointer overflow to the coarse vector and back.
   * - ``mix_coherent``, ``reset_coherent``
     - Random mixes of every built request type with backpressure on every
       channel, and resets in mid-traffic with an access in the first allowed
       cycle after each.
   * - ``mix``, ``reset_traffic``
     - Random mixes and resets in mid-traffic as above, with far atomics and
       random I/O bursts on both ports (every burst type, size and start,
       refused and exclusive bursts among them) and 10% ready backpressure
       on the I/O masters, held in runs of up to four cycles. Both builds
       for ``mix``.
   * - ``ptr64_mix``
     - The mix on the Pointer build with all 64 agents, the small sets and
       eight region registers, so that entries turn coarse, sets fill and
       back-invalidations run. It checks that coarse entries snooped
       non-holders.
   * - ``flows_atomic``
     - Every atomic opcode at 32 and 64 bits (Min and Max signed and
       unsigned, CompareSwap matching and missing) in every directory state,
       the requester a sharer or not and the owner clean or Modified, each
       at an unaligned offset with garbage in the unused operand bits. The
       old value must come back zero-extended, the next reader must see the
       new value, and the line must then be in I. Both builds.
   * - ``atomic_modified``
     - Three atomics queued on a line Modified in another agent while its
       snoop answer is held. The data comes from the owner and reaches
       memory.
   * - ``atomic_err``
     - SLVERR and DECERR on an atomic's memory read in states I and S. The
       error and the value read come back in AtomicData, memory is not
       written, and the line is in I. An atomic on dirty data reads nothing,
       and its write error is logged and raises WB_ERR.
   * - ``victim_atomic``, ``victim_ioread``
     - An atomic (with a ReadShared queued behind it) or an I/O read whose
       line becomes a back-invalidation victim, over a range of offsets, as
       in the first two cases of the design review.
   * - ``latency_atomic``
     - Accept to ARVALID of every atomic opcode on a region miss (6 cycles at
       most) and on a lookup with no snoop (9 at most). Both builds.
   * - ``flows_io``
     - I/O reads, full-line writes (also from eight narrow beats) and partial
       writes in every directory state on both ports. Holders keep their
       state after a read, and a write leaves the line in I. FIXED bursts
       get SLVERR, another slice's line and bursts leaving their line get
       DECERR, with no memory access or snoop, and exclusive accesses are
       performed and answered OKAY. Both builds.
   * - ``io_bursts``, ``io_bursts_queue``
     - INCR bursts of every size from aligned and unaligned starts and WRAP
       bursts of every size and length, written on one port and read back on
       the other, over lines that an agent holds Modified half of the time,
       then sixteen writes back to back with up to ``IoBufMax`` - 1 of them
       in flight per port (eight in ``io_bursts_queue``). B and R are held
       low on 20% of cycles, in runs of up to eight.
   * - ``io_order``
     - Runs of one ID on each port to one line and to a few lines, beside
       random I/O bursts on both ports with 20% backpressure and agent
       traffic. R and B come back in request order and writes of a port
       reach memory, and release their lines, in AW order.
   * - ``io_buffer``
     - Twenty line reads on each port, the first behind an agent request
       waiting on a held snoop, while agents fill the data buffer, as in the
       fourth case of the design review. Nothing may complete ahead of the
       first read, and all complete within the stated bound.
   * - ``io_write_bi``
     - An I/O write, full or partial and from each port, to a line that one
       agent holds, Modified or clean, and that becomes a back-invalidation
       victim. The write is sent over a range of cycles before and after the
       request that picks the victim, once as it comes, once with the
       owner's snoops held for a while, and twice queued behind a request
       whose CompAck is let go over the same range (another agent's
       ReadShared, or the owner's own load or store that brings the line
       into the last free way). Memory must
       hold the write over the line's latest data, each B must follow its
       memory write's B, and no agent may hold the line afterwards. Both
       builds.
   * - ``io_read_damaged``
     - An I/O read of a line whose entry has a wide double-bit error. It
       must be broadcast as SnpOnce, return the line and be logged, counted
       and signalled on ``irq_o``. After the holder's silent store, a second
       I/O read must be served by the rewritten entry and return the new
       data (finding M-4 of the protocol models).
   * - ``wb_cross_io``
     - I/O reads, full writes and partial writes meeting the owner's
       WriteBackFull, and I/O writes meeting a ReadUnique, over a range of
       offsets, with memory checked.
   * - ``reset_io``
     - Resets in mid-traffic with atomics and I/O on both ports, then a read
       on port 0 and a write on port 1 handshaken in the cycle of the first
       REQ credit.
   * - ``latency``
     - Accept to ARVALID on an idle slice of ReadShared and ReadUnique on a
       region miss (6 cycles at most) and on a lookup with no snoop (9 at
       most, ReadShared on S and I and ReadUnique on I). MakeUnique reads
       no memory on either path, and the test checks that no AR follows
       it. Both builds.
   * - ``latency_clean_unique``
     - Accept to ARVALID of a CleanUnique that is served as ReadUnique, on
       a region miss (6 cycles at most) and on a lookup of I (9 at most).
       The CleanUnique waits in the mesh while another agent takes the
       line with ReadUnique and evicts it, so it arrives at a line that
       nobody holds, after a reset so that its region register has freed.
       Both builds.
   * - ``measure_io_rate``
     - The line rate of I/O port 0 for 400 back-to-back full-line reads and
       then writes, with the 100-cycle memory, from ``make measure``. It
       prints the figure and checks every burst, but the specification sets
       no target for it.
   * - ``registers``
     - Every register of the map: its reset value in an access set up in
       cycle 1 after a reset, its value after the init walk, read-back of
       every writable bit, ECC_INJECT writes while an injection is armed
       and ARM clearing after the next directory write, writes to read-only
       and clear-type registers, ignored address bits and strobes,
       WAY_ENABLE writes that are ignored, and PSLVERR with read data 0 on
       every unmapped word.
   * - ``flush``
     - A flush of a quiet slice that holds dirty, shared and owned lines.
       Afterwards no narrow valid bit is set, every region count is zero, no
       agent holds a line, memory holds the latest value of every line,
       every region register is free, OCCUPANCY reads 0, BI_ENTRIES grew by
       the number of entries and FLUSH_DONE raised ``irq_o``. A second flush
       after traffic does the same.
   * - ``flush_traffic``
     - Both builds. A flush beside traffic that reaches only half the sets,
       while one agent holds anchor lines in the other half that only the
       walk can remove, then flushes under traffic over every set with
       snoops and CompAcks held back at random. Every line that had an entry
       when the flush started must have left the directory when
       STATUS.FLUSH_BUSY clears.
   * - ``drain_traffic``
     - Both builds. A way drains under traffic with held snoops and
       CompAcks. Every agent holds back its CompAcks as the drain starts and
       REVISIT_WAIT is long, so the walk passes over entries and the drain
       stays open. When the CompAcks go, traffic stops until the slice is
       quiet, and the invariants and OCCUPANCY are checked there. The drain
       must still be open at that point, because the walk comes back to the
       passed entries only after REVISIT_WAIT (4,000 cycles). Traffic then
       runs in bursts, with a check after each, until the way powers off,
       and the way takes no entry from 24 cycles after
       the WAY_ENABLE write (an allocation already past its way choice may
       still land). Afterwards the way holds no valid entry, WAY_DRAINS
       and later WAY_ENABLES have each counted one, and traffic goes on
       without the way.
   * - ``way_enable_late``, ``way_enable_never``
     - A drained way is enabled under traffic with its power-good held low
       for many times the way-init walk, or for good. Meanwhile the way is
       not enabled, STATUS.WAY_INIT_BUSY is set, the way's SRAM is not
       written and it takes no entry, and traffic completes. After
       power-good the way is enabled no sooner than the synchronizer and the
       walk allow, and it takes entries.
   * - ``auto_ways``
     - Automatic way control with occupancy that falls and rises. The
       controller steps down from the highest way to MIN_WAYS and back up
       from the lowest clear bit, rests where the rule of the interface
       specification says, and moves nothing while occupancy stays between
       the watermarks. OCCUPANCY is checked against the reference model at
       every rest.
   * - ``walk_grant``
     - A flush and a drain meet entries whose grant is outstanding, with the
       requester holding back its CompAck (design review DR-6). The walk
       must pass over them, finish the other sets, and come back after the
       CompAck, and FLUSH_BUSY or the way's DRAINING bit stays set until
       then.
   * - ``way_garbage``
     - A drained way's SRAM is filled with copies of real entries and random
       words while it is off, the way is enabled again, and a narrow
       double-bit error makes one set be rebuilt from the wide ways (design
       review DR-7). The invariants must hold afterwards.
   * - ``clock_gates``, ``clock_gates_units``
     - CLOCK_GATE switched at random under traffic, two flushes and a drain.
       While a unit's bit is 0 its GATED counter must not move, and on an
       idle slice every unit whose bit is 1 has its clock stopped for most
       cycles. The second test adds far atomics and I/O bursts to the
       traffic.
   * - ``reset_walks``
     - A reset of the slice during the init walk, a flush, a drain, a way
       waiting for power-good and the first cycles of the way-init walk. After
       each, an APB read set up in cycle 1 finds the reset values and the
       first REQ flit follows the first REQ credit.
   * - ``accuracy``
     - Short form of the snoop-accuracy target on the small Full-map build.
   * - ``tags_contiguous``, ``tags_apart``, ``tags_pages``
     - Short forms of the tag-read target at the shipped set count and 64
       region registers. Every agent streams 3,072 lines of its own 4 MiB
       buffer, placed after the previous agent's, 512 MiB apart, or as 4 KiB
       pages scattered at random. In each, at least 70% of the requests
       counted in REQ must have read no wide way (NO_WIDE over REQ, summed
       over the classes).
   * - ``measure_filter_r16``, ``_r32``, ``_r64``
     - The tag-read measurement at the shipped set count with 16, 32 and 64
       region registers, from ``make measure``. Every agent reads its whole
       4 MiB buffer in each of the three placements above, then the agents
       hand 4 KiB tiles round (producer-consumer) and read a 256 KiB table
       with 1% writes. Each workload prints REQ, NO_WIDE and NO_ARRAY per
       class and summed, the shares of requests that read no wide way and
       that read neither array, the tag-array bits avoided, and the
       fraction of coherent requests whose region lookup missed. The misses
       are counted by the testbench from the POC's registered region result
       (``u_poc.region_late_valid_q`` and ``region_late_hit_q``, through a
       hierarchical reference), against the requests that the reference
       model served. An entry that sleeps at allocation looks the registers
       up again when it wakes, which is not seen there, so it counts as a
       hit. With 64 registers every placement must reach 70% of requests
       with no wide way read.
   * - ``measure_filter_ptr_contiguous``, ``_apart``, ``_pages``
     - The same private streaming on the shipped Pointer build, one
       placement a run, with agents 0, 4, 8 and so on up to 60 streaming.
       Each run must reach the same 70%.
   * - ``queue_retry``
     - The request queue filled by every agent at once, so that RetryAcks,
       round-robin PCrdGrants and credited resends happen. Every RetryAck is
       checked against the queue rule, every grant against the round-robin
       order, and every retried agent must complete. Both builds.
   * - ``compack_order``
     - An agent holds back its CompAck while a second agent requests the
       line. No snoop or grant of the line may reach anyone before that
       CompAck. Both builds.
   * - ``compack_full``
     - More CompAcks held back than the table has slots, then released,
       with traffic completing after them.
   * - ``reset_queue``
     - Resets with the queue full and the table occupied, then an access in
       the first cycle after each reset, and one RetryAck per REQ flit
       beyond a full queue. Each fill starts with the agents' caches
       emptied, so that no load needs a WriteBackFull while WbData is held
       with the CompAcks.
   * - ``hash_set_fill``, ``hash_pair``
     - One hashed set filled with its victims forced, and two lines of
       different agents that hash to one set issued back to back. The lines
       are placed with the testbench's own set hash, written from the
       interface specification. Both builds.
   * - ``cx_table_hazard``, ``cx_table_chain``, ``cx_table_victim``, ``cx_table_ways``
     - The protocol models' CompAck table counterexamples MC-8 to MC-11
       (Test cases from the protocol models): a request meeting a
       line in the table, a request asleep behind an entry that frees into
       it, victim choice and walks with a line in the table, and an
       allocation waiting for ways that the table holds.
   * - ``handoff_sleep``, ``handoff_own_request``, ``handoff_ack_cycle``
     - Reads served from memory that hand their line to the CompAck table,
       with a 200-cycle memory and the CompData held in the mesh. Another
       agent's ReadShared, ReadUnique, MakeUnique or I/O read of the line
       must not be served, and its snoop must not reach the requester,
       before the CompAck. The requester's own Evict or WriteBackFull is let
       ahead of its CompAck by 80 cycles of extra RSP latency and must be
       answered after it. CompAcks as close to the hand-off as a 1-cycle
       mesh allows, after reads, MakeUnique, CleanUnique and snoop data,
       with another request queued behind. Both builds. The hand-off tests
       run as ``make test-top_full_handoff_<name>`` and
       ``make test-top_ptr_handoff_<name>``.
   * - ``handoff_victim_walk``, ``handoff_two_ways``
     - A victim choice, a flush and a drain meeting a way that a handed-off
       read fills, and the design review's DR-18 case with two ways
       enabled: both filled by handed-off reads, a third read of the set
       that must wait and then complete, and a drain of a slot's way that
       must finish after the CompAck. Both builds.
   * - ``handoff_reuse``
     - The design review's DR-19 case. A forwarded ReadShared, a forwarded
       ReadUnique and a read served from memory hold their CompAcks while
       another agent's reads of other lines go through every entry, once
       with the table free and once with every slot held by a third agent.
       No grant or snoop may carry the held number, which the test and the
       reference model both check. Both builds. The third agent's reads and
       MakeUniques are placed one to a set. With four of them in one set of
       the small builds, every way would hold a line whose CompAck is owed, and the traffic of that set would
       rightly wait until the end of the test.
   * - ``handoff_write_b``, ``handoff_slverr``
     - The design review's DR-20 case: an atomic, a partial I/O write on I
       and a partial I/O write merged over dirty data, each with B held 400
       cycles after the last W and another agent's read right behind. The
       read's AR must follow the B, and memory must match the shadow. Then
       SLVERR and DECERR on handed-off ReadShared and ReadUnique, whose
       CompData must carry the error and name a slot. Both builds.
   * - ``handoff_table_stream``, ``handoff_reset``
     - Streaming reads from every agent with CompAcks 150 cycles late, so
       every slot is owed and later grants name their entries, and resets
       with handed-off reads in flight, after which every idle read must
       name a slot again. Both builds.
   * - ``handoff_wb_shared``
     - The message model's finding M-8: a WriteBackFull held in the mesh
       while its line passes to another agent, is shared and written back,
       so that it meets an S entry and must get Comp I with memory
       unchanged. Both builds. The S entry has one sharer, so the test
       reaches the covergroup bin ``write_back_x_shared_one``.
   * - ``wb_shared_many``, ``wb_shared_coarse``
     - The same case with more readers. After A, agent 3 also reads the
       line from C before C writes it back, so B's WriteBackFull meets an S
       entry with two sharers (two pointers in Pointer). B must get one
       Comp I and no WbGrant, memory must not be written after C's
       write-back and must equal the shadow line, and the readers must keep
       the line. The reference model's entry must read S with exactly the
       readers before B's request arrives and after it, which shows that the
       case was built. ``wb_shared_coarse`` runs on Pointer only, with agents
       0, 3, 5 and 8 as readers. With C they are five holders, so the entry
       turns coarse and stays coarse in S after C's write-back, and B's own
       group bit is set although B is not the owner.
   * - ``handoff_entries_free``
     - Every agent entry taken by a read of a fresh line with a 1,500-cycle
       memory, then eight Evicts of lines that another agent holds. The
       Evicts must get their Comp before the first read's data can return,
       which needs the entries of the reads whose memory read has issued.
       A design that keeps a read's entry until its CompData leaves has
       none to give, so this is the test that fails without the hand-off.
       Both builds. Built with the RTL from before the hand-off, it failed
       on exactly that check (no Evict answered within 400 cycles, then
       every read completed), while the other eleven hand-off tests passed
       there too, because they check ordering rules that both designs
       keep. With the hand-off in the RTL, all twelve passed on the small
       Full-map build at seed 61 and on the small Pointer build at seed 62.
   * - ``bandwidth``, ``measure_bandwidth_*``
     - Steady streaming with every read followed by an Evict, the memory's
       ready signals and every agent's inputs held low on 10% of cycles, the
       occupancy monitor and the per-set occupancy. The monitor follows each
       read and Evict through the ports and reads only ``u_poc.compack_used``
       and ``u_ingress.queue_used`` inside the slice. ``top_full_bandwidth_short``
       (Full-map at 8 per agent) and ``top_ptr_bandwidth_short`` (Pointer at
       2 per agent) are its short forms in ``make test``, and both fail
       below 0.45 lines a cycle.
   * - ``io_odd_bursts``, ``coarse_ops``, ``ecc_walks``
     - Directed tests for covergroup bins: reserved burst types, sizes above
       the bus and writes with no strobe, coarse Pointer entries meeting
       Swap, CompareSwap, Max, an I/O read and both kinds of I/O write, an S
       entry of one sharer meeting a full-line I/O write, and errors found
       by the walks. The full set of coarse entries is checked in the
       narrow array to share its hashed set.
   * - ``region_freed``
     - A CleanUnique or an Evict waits behind another agent's atomic or I/O
       write that takes the line's only entry, so its region register frees.
       The holder keeps that request's snoop back until its own request is
       in. While it waits, another line takes the freed register, or takes
       it and fills the last one, or nothing happens, so the CleanUnique
       finds a miss, a widening or a reused register. It is served as
       ReadUnique and the agent takes CompData, and the Evict gets Comp.
       Both builds.
   * - ``snoop_crossing``
     - SnpShared from the error broadcast of a ReadShared crossing the
       holder's Evict and its WriteBackFull, after a wide double-bit error
       is injected into the line's entry, and an owner's Evict crossing the
       SnpOnce of an I/O read. The holder keeps the snoop back until its
       request is in. Both builds.
   * - ``auto_victims``
     - Automatic way control with occupancy far below LOW_WM x E while
       loads into one full set take a victim every few hundred cycles for
       three windows of 4,096 cycles. No way may drain. Once the loads stop,
       the highest way must drain between 16 cycles before and 256 cycles
       after the window has passed since the last BI snoop. Both builds.
   * - ``auto_victims_enable``
     - Automatic way control with MIN_WAYS one below the number of ways and
       VICTIM_WM = 2. The top way drains on occupancy alone, and loads into
       one full set then take victims with the way's power-good held low.
       The way must be asked for again, stay out of WAY_STATUS until its
       power-good and a way init walk, and count once in WAY_ENABLES. Once
       the victims stop it must stay on for five windows while occupancy is
       below LOW_WM x E and falls by half of NumSets, and it must drain
       again once occupancy has fallen NumSets entries below its level at
       the enable. Both builds.
   * - ``dr21_drain_damaged``
     - A wide double-bit error in the entry of a line that an agent holds
       Modified, then a drain of its way by software, and in a second phase
       automatic drains down to MIN_WAYS = 1 with the entry in the top way.
       Each drain must put the damaged way's WAY_ENABLE bit back, set
       WAY_DAMAGED and STATUS.WALK_DAMAGED, never power the way off, keep
       the entry and its register, and automatic mode must not choose the
       way again. Another agent then reads the line and gets the owner's
       data (design review DR-21). Both builds.
   * - ``dr21_flush_damaged``
     - The same damaged entry, with one clean line in every other set, met
       by a flush of a quiet slice. Afterwards WAY_DAMAGED holds the way,
       STATUS.WALK_DAMAGED is set, WAY_ENABLE is unchanged and no way
       changed power. The damaged entry must be the only valid entry, its
       register the only one in use, and the owner must still hold the line
       dirty. Another agent then reads the line and gets the owner's data.
       Both builds.
   * - ``dr23_direct_stream``
     - Reads of lines that nobody holds from every agent, with
       SKIP_DISABLE set so that each reads the directory and goes to
       memory, three lines to a set so that none takes a victim or sends a
       snoop, and the REQ flits on consecutive cycles. Four rounds repeat
       twice: no holds, CompAcks held in stretches of 100 to 400 cycles
       (the table runs full, so grants name entries), every agent's DAT
       input held with two-flit queues in the mesh (the agents' buffer
       share of ``BufLines`` - ``AgentBufFloor`` lines fills with read
       data), and both. Every request must get exactly one CompData, to
       its own requester and transaction, with data that matches the
       shadow memory, every line exactly one memory read, and the memory
       model rejects an AR whose ID is open (design review DR-23). Both
       builds.
   * - ``dr24_region_miss``
     - ReadShared, ReadUnique and every atomic opcode on a region miss,
       one at a time on an idle slice with the latency test's 6-cycle
       check, then in batches of ``NumRegions`` requests back to back from
       one agent and from every agent, some a few cycles apart. Then I/O
       reads of unheld lines, alone and eight at once beside agent reads,
       with every byte compared with the shadow memory. Every read and
       atomic must get exactly one CompData or AtomicData and every line
       exactly one memory read, and MEM_READS must match the AR handshakes.
       OCCUPANCY must be 0 at the end. The specification exposes no free
       count of the data buffer, so a buffer line that never comes back is
       not checked. The test prints the lines that hold read data while
       every DAT input is held, before and after, but that figure also
       depends on the POC entries and slots of delivered reads and varies
       by a line or two between seeds, so it is not checked (design review
       DR-24). Both builds.
   * - ``dr25_ar_stall``
     - Every agent streams 100 lines nobody holds (40 in Pointer) through
       a 24-line cache, so each read is followed by an Evict, while the
       memory model holds ARREADY low for 200 to 600 cycles at a time with
       50 to 300 cycles between. The first half has SKIP_DISABLE set so
       that every read looks the directory up. More reads than
       ``MaxReads`` must wait for memory at once, every request must get
       exactly one CompData with data that matches the shadow memory,
       every line exactly one memory read, and every request must complete
       within the completion bound (design review DR-25). Both builds.
   * - ``dr26_victim_pair``
     - A set with two ways enabled and both held, so that agent 0's read
       of a new line of it takes a victim, and agent 1's read of a line in
       an empty set, in another full set or in the same set, sent from two
       cycles before to two cycles after. Each case runs as ReadShared or
       ReadUnique, with region lookups and with SKIP_DISABLE set, first
       with the other ways switched off through WAY_ENABLE and then with
       automatic way control draining them on occupancy alone (MIN_WAYS
       2, VICTIM_WM 0). Both CompData must reach their own requester and
       transaction with their own line's data, each line must be read from
       memory once, and a BI snoop must show the victim (design review
       DR-26). Both builds.
   * - ``leaving_first``
     - An Evict from a UC owner or a WriteBackFull from a UD owner, and
       another agent's ReadShared, ReadUnique, MakeUnique or AtomicAdd of
       the same line sent 0 to 3 cycles apart, on an idle line and queued
       behind a third agent's ReadShared whose snoop the owner holds. Where
       the leaving request's REQ flit came first, it must be served first:
       its agent gets no snoop of the line after that flit, a WriteBackFull
       gets WbGrant, and a later ReadShared or ReadUnique is granted UC (SC
       for a ReadShared behind the held one). The same pairs in the other
       order must reach the crossings of the WriteBackFull with SnpUnique
       and SnpMakeInvalid and of the Evict with SnpUniqueFwd. The reference
       model does not hold Evicts and WriteBackFulls to the line order, so
       these checks are the test's own. Both builds.
   * - ``victim_pending``
     - The only holder of a back-invalidation victim, in SC, has a
       CleanUnique, a MakeUnique or an Evict in flight. With the BI snoop
       held at the holder until its request is in, the request must be
       served after the BI, as CleanUnique as ReadUnique on I, MakeUnique
       with no snoop, or Evict of a line not held, and the holder must then
       own the line dirty or not hold it. The same runs with the BI made by
       a flush and by a drain of the victim's way. A sweep of offsets
       without the hold lets an allocation's BI and the request race. Both
       builds.
   * - ``drain_stopped``
     - Every way of every set is filled and one set's entries keep their
       CompAcks owed, so a drain of the top way, and then of way 0, waits
       for its revisit with REVISIT_WAIT at 8,000. A flush asked for meanwhile must
       show FLUSH_BUSY and back-invalidate nothing outside the draining way
       while the drain runs. Setting the way's bit again must clear
       DRAIN_BUSY within 200 cycles, put the way back in WAY_STATUS.ENABLED,
       keep its held entry and never raise its ``way_power_off_o`` bit or
       count in WAY_DRAINS. After the CompAcks the flush must empty the
       directory, and a set filled to every way must take no victim and
       use the way. Both builds.
   * - ``skip_timing``
     - CTRL.SKIP_DISABLE written to 1 and back to 0 with an AtomicAdd of an
       uncovered line sent from 16 cycles before to 12 after the write.
       The atomic reads neither array only while region skipping is on,
       which the NO_ARRAY counter of the atomics class shows. One accepted
       4 or more cycles after the access phase must see the new value, one
       accepted 8 or more before it the old value. Both builds.
   * - ``io_turns``
     - 480 reads and full or half-line writes over 24 lines on both I/O
       ports, with 24 bursts queued per port so that each port stays full
       and both AR and AW wait for every free place, and agent stores to the
       same lines in the middle round. A port must not take AR twice while
       AW is offered through the first of them, or the reverse, and each
       port must see at least 20 such contested handshakes. Both builds.
   * - ``io_wake``
     - A full-line read and a full-line write offered alone on each I/O
       port after 300 idle cycles, with the port's CLOCK_GATE bit set and
       then clear. With the bit set the GATED counter of the port must count
       at least 200 of those cycles and the burst must be taken no later
       than three cycles after its valid rises, and with the bit clear no
       later than two. With the bit clear the counter
       must not move. Both builds.
   * - ``io_reserved``
     - Every agent entry and CompAck slot waits for a held CompAck and the
       request queue is full, as in ``queue_retry``. Two reads and two
       writes (one full, one partial) offered at once on each I/O port must
       all be answered within 6,000 cycles while every CompAck is still
       held, because each port has a transaction entry of its own, and no
       agent request may be served meanwhile. Both builds.
   * - ``handoff_takers``
     - A read of A served from memory hands its line to the CompAck table
       while its CompData waits in the mesh and memory takes 200 cycles.
       Another agent's AtomicAdd, CleanUnique or Evict, or an I/O full or
       partial write, is sent 0, 60 or 240 cycles after A's request (I/O
       writes from 60, because an I/O burst accepted before A is served
       may go either way), with the line in I, in S with two sharers, and
       in Pointer also coarse. Where the other request reached the slice
       after A's, the line must get no snoop, no second memory read, no
       memory write and no answer to the other request until A's CompAck,
       and an atomic or I/O write must leave A without the line. Both
       builds.

   * - ``way_power_cut``
     - A drained way's power-off bit rises while its power-good stays
       high, and the way is then set again in WAY_ENABLE. The ideal switch
       cuts the supply 1 to 9 cycles after the setup phase of that write,
       if the bit is still high then, and power comes back 1,500 cycles
       after the bit falls, when the way's rows take copies of other
       entries and random words. Where the supply was cut, WAY_STATUS.ENABLED
       must read 0 until NumSets/NumBanks cycles after power-good rose, and
       the way must take no entry and no write until then. Traffic over
       every set afterwards must use the way and pass the data checks and
       the invariants. Both builds.
   * - ``test_en_reset``
     - Resets of five cycles with ``test_en_i`` low, then twice held high
       and then low again, with agent and I/O traffic after each. The first
       RSP-in and DAT-in credit pulses must come in cycle 3 with
       ``test_en_i`` low and in cycle 1 with it high, because the reset
       synchronizer then passes ``rst_ni`` straight through. Both builds.
   * - ``bi_write_err``
     - A dirty line written back by a flush, by a victim choice and by a
       drain of its way, then by its owner's WriteBackFull, and a full-line
       I/O write of a line that nobody holds. The memory answers the write
       with DECERR and, in a second round, SLVERR. MEM_ERR_LOG must read
       0x0000000F or 0x0000000B with the line's address in MEM_ERR_ADDR_LO
       and MEM_ERR_ADDR_HI, IRQ_STATUS.WB_ERR must be set, and the I/O
       write's B must carry the memory's response. Both builds.
   * - ``first_lookup_counts``
     - With one way enabled, agent 0 holds line A and agent 1 reads line B
       of the same set, so A becomes the victim, and its BI snoop waits at
       agent 0. Agent 0's Evict or WriteBackFull of A, agent 2's AtomicAdd
       of A or a full-line I/O write of A follows 0 to 8 cycles later, and
       the REQ, NO_ARRAY and NO_WIDE counters of its class are read before
       and after. B does not share A's partial tag, so where A was
       back-invalidated with the request behind B, REQ and NO_WIDE must grow
       by 1. The sweep runs once with A alone in its region
       register, where NO_ARRAY may grow by 0 or 1, and once with every
       register also holding a line of agent 3, where it must not grow. In
       every case the growth must keep NO_ARRAY <= NO_WIDE <= REQ. Both
       builds.

``io_wake`` was written when the specification gave a gated port one cycle
to take a new burst. The I/O ports then came to open from a register after
two cycles of registered work, and the specification was changed with them
to two cycles, gated or not. On the merged tree the test measured two cycles
on a port whose clock ran and three on a stopped one, because the port's
address turn and room flags sit on the gated clock, which power and
maintenance turns on a cycle after the port reports work. The specification
now gives the stopped port three cycles (interface specification, I/O
ports), since the extra cycle is the price of stopping the clock and no
target depends on it, and the test checks both figures.

Seed sweep
==========

``make regress`` runs every random top-level test (the mixes, the resets in
traffic, the I/O order and burst tests, the walks under traffic, snoop
accuracy and the clock-gate run) on 20 seeds, reusing each test's build. It
is not part of CI. A failing seed becomes a test of its own with that seed
or a listed known issue.

The latest sweep ran on the tree with the read hand-off to the CompAck
table, the drain rule for damaged wide entries and the reference model's
8-bit ``home_txn`` keys. Each run used the binary, plusargs and 1,800 s
limit that ``make regress`` gives it, but the runs were started outside
make, Full-map first and seed by seed across the tests, so that they could
run while the Pointer builds compiled. The 64-agent Pointer build had not
finished compiling when the other runs ended, so ``top_ptr64_mix``
(``mix_wide``) was swept afterwards with ``make regress
REGRESS_TESTS=top_ptr64_mix`` on commit ``9af0886``. That commit adds to
the swept tree the model fix below, the register form of the RSP receiver,
the build settings of Build time, the testbench's start in reset for
gate-level runs and the closure tests.

.. list-table::
   :header-rows: 1
   :widths: 30 25 15 15 15

   * - Test
     - Build
     - Runs
     - Passed
     - Failed
   * - ``mix``, ``mix_coherent``, ``reset_coherent``, ``reset_io``,
       ``io_order``, ``io_bursts``, ``io_bursts_queue``, ``accuracy``,
       ``flush``, ``drain``, ``flush_traffic``, ``drain_traffic``,
       ``clock_gates_units``
     - Full-map, small
     - 260
     - 260
     - 0
   * - ``reset_traffic``
     - Full-map, small
     - 20
     - 19
     - 1 (seed 18, reference model)
   * - ``mix``, ``mix_coherent``, ``flush_traffic``, ``drain_traffic``
     - Pointer, small
     - 80
     - 80
     - 0
   * - ``mix_wide``
     - Pointer, 64 agents
     - 20
     - 20
     - 0

Seed 18 of ``reset_traffic`` failed in the reference model, and the design
was right. An I/O read of a line held in S by agent 3 alone issued its memory
read, and agent 3's CleanUnique of the same line was served after it and got
Comp UC. When the Comp UC left, the I/O read had not yet been answered at
its port, so its service had a memory read and no request attached. The model
attaches a grant to the latest open service of the line, and it took that
one. It then counted one memory read against the CleanUnique, which needs
none, and none against the I/O read. A Comp or WbGrant never follows a
memory read of its own request, so the model now passes over a service that
has one and opens a new service for the grant. The seed is kept as
``top_full_reset_traffic_seed18``. Without the fix it reports the same two
errors, and with it the test and all 20 seeds of ``reset_traffic`` pass.
The other top-level tests of ``make test`` on the small Full-map build were
run again with the fixed model and passed, except ``top_full_io_write_bi``,
which was not run.

Earlier sweeps found three faults of the reference model, kept as
``top_full_mix_seed1``, ``top_full_reset_traffic_seed17`` and
``top_full_io_order_seed17``, and a fault of the ``drain`` test. Its last
step fills one hashed set with lines of its own and drains a way, and the
traffic before it had left entries in that set, so the loads took victims
among the test's lines. The specification allows any valid entry with the
fewest holders as the victim, so the step now flushes first, checks that
filling the empty set allocates no BI entry (counter BI_ENTRIES), and
expects the drain to take one of its lines in a single BI entry.

A short seed check was run on the tree of the tests above (the RTL of
commit ``8e4e02f``) with ``make test-top_full_mix_seed1`` and ``make
test-top_ptr_mix`` at ``SEED=3`` and ``SEED=4``. ``SEED`` sets only
Verilator's seed, which changes the random initial state and not the
traffic, because each row gives its own ``+seed``, so each was also run
with ``PLUSARGS=+seed=3`` or ``+seed=4``, which comes ahead of the row's own
and changes the traffic as in the sweep. Seven of the eight runs passed.
``top_ptr_mix`` with ``+seed=3`` stopped on the POC assertion
``a_held_unshared`` on Verilator seeds 1, 3 and 4. From the same binaries,
with each row's plusargs and the seed given as ``+seed`` and Verilator seed,
the Pointer mix then ran seeds 5 to 11, 13 and 14 to 37 and the Full-map
mix seeds 14 to 37. Every Full-map run passed, and the Pointer mix stopped
on the same assertion on seeds 19 and 26 and passed the other 30.

The cause was an I/O partial write whose entry kept naming its buffer line
after the release. The port frees its line in the cycle it releases the
write, and the entry retires a cycle or two later. In seed 3 the buffer had
no other free line, so the line went straight to the POC's held line for
region-miss reads while the write's entry still listed it. No unit read the
stale name, because a released write asks for nothing more, but the entry's
state was wrong and the assertion was right to stop. The entry now drops the
line with the release. The run is kept as ``top_ptr_mix_seed3``, and with the
fix it passes, as do seeds 19 and 26 (``make test-top_ptr_mix
PLUSARGS=+seed=19``).

Cover points
============

Each corner case below is a check of its test, so the test fails when the
corner is not reached.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Corner
     - Test
     - Observed as
   * - An Evict crossing a snoop
     - ``evict_cross``
     - The agent answers a snoop for a line whose Evict is outstanding
       (model crossing count).
   * - A back-invalidation victim with a request in flight
     - ``victim_rs``
     - A BI entry starts while a request of its line waits at the port
       (model crossing count).
   * - A count reaching zero in the cycle of a widening allocation
     - ``region_widen``
     - The region filter's commit port takes a widening increment while its
       decrements bring a count to zero, read through a hierarchical
       reference and counted. The test needs both forms: the count of the
       widened register itself, which then does not free, and that of
       another register, which frees.
   * - A far atomic to a line Modified in another cluster
     - ``atomic_modified``
     - The model's "Atomic U" flow after a store by another agent.
   * - A double-bit filter error
     - ``ecc_double``, ``cx_damaged_wbf``
     - A broadcast flow in the model, ECC_LOG, ECC_UNCORR_COUNT and
       ``irq_o``.
   * - A walk meeting a grant in flight
     - ``walk_grant``
     - FLUSH_BUSY or DRAINING still set while the CompAck is held, with every
       other entry already taken.
   * - A re-enabled way rebuilt after a narrow error
     - ``way_garbage``
     - ECC_LOG records a narrow uncorrectable error in the chosen set.
   * - Automatic shutdown hysteresis
     - ``auto_ways``
     - No way changes power while occupancy moves inside the band.
   * - A drained way given back for victims
     - ``auto_victims_enable``
     - WAY_ENABLE reads all ways again while loads into one full set take
       victims, WAY_ENABLES counts one enable, and no way changes power
       while occupancy stays within NumSets of its level at the enable.

Snoop accuracy is counted by the agents, which see every snoop that finds
them holding nothing with no Evict or WriteBackFull outstanding. The model
names the snoops of damaged-entry broadcasts, and those are left out, as the
interface specification says. Every top-level Full-map test checks that no
other snoop reached a non-holder.

Mutation testing
================

We plant one-line bugs in the RTL to check that the unit tests notice them.
These are deliberate test bugs. The table ``dv/mutants/mutants.tsv`` holds
73 mutants across the units, each with its file and line, old and new text,
kind and the test that must catch it. The first draw had 30 rows. Four of
them left the table when their lines were rewritten (the ingress's refusal
of atomics, the tied-off I/O admission and a line of the F5 memory bypass),
and a later draw added two rows each in the atomics ALU, the I/O port and
the POC. m09, m65 and m66 were taken out when the read hand-off rewrote
their lines, and are back at their present lines with the operators they
had, because none of the three lines is gone (see below). The I/O port has
no testbench of its own, so its rows name a top-level test (``draw.py
--test``). m34 survived ``top_full_io_bursts``
until the I/O masters held B and R ready low in runs, and is now killed by
it, and eqy proves m33 equivalent. A mutant is applied
only to a copy of ``rtl/`` and ``dv/`` under ``build/mutants/``, never to the
product.

The third draw added m37 to m76, 40 rows over the units that had few rows
so far. Files that were being rewritten at the time were left out with
``draw.py --files``, so the draw covers the I/O port, queue and data path,
the memory master, the snoop engine and DAT-in, the way control, registers
and walks of power and maintenance, the pipeline's banks, write queue and
lookup, the POC's atomics store and scheduler, the data buffer, victim
selection and the atomics ALU. ``run.sh -r m37-m76`` runs such a range of
rows alone. The results are below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 14 22 27

   * - Row
     - Line
     - Operator
     - Test
     - Result
   * - m37
     - ``dhn_io_data.sv:337``
     - ``ne_to_eq``
     - ``top_full_clock_gates_units``
     - killed by a failed check
   * - m38
     - ``dhn_io_pkg.sv:71``
     - ``one_to_zero``
     - ``top_full_io_bursts``
     - killed by a failed check
   * - m39
     - ``dhn_io_queue.sv:396``
     - ``and_to_or``
     - ``top_full_io_bursts``
     - killed by assertion ``a_written_write``
   * - m40
     - ``dhn_io_queue.sv:422``
     - ``or_to_and``
     - ``top_full_io_bursts``
     - killed by the watchdog
   * - m41
     - ``dhn_mem_master.sv:156``
     - ``one_to_zero``
     - ``mem_master``
     - killed by a failed check
   * - m42
     - ``dhn_mem_master.sv:178``
     - ``and_to_or``
     - ``mem_master``
     - killed by assertion ``a_no_lost_job``
   * - m43
     - ``dhn_mem_master.sv:246``
     - ``and_to_or``
     - ``mem_master``
     - killed by a failed check
   * - m44
     - ``dhn_mem_master.sv:644``
     - ``fill_zero_to_ones``
     - ``eqy``
     - equivalent (eqy)
   * - m45
     - ``dhn_dat_in.sv:64``
     - ``plus_to_minus``
     - ``eqy``
     - equivalent (eqy)
   * - m46
     - ``dhn_snoop.sv:167``
     - ``and_to_or``
     - ``snoop_engine``
     - killed by assertion ``a_no_overflow``
   * - m47
     - ``dhn_snoop.sv:359``
     - ``zero_to_one``
     - ``snoop_engine``
     - killed by a failed check
   * - m48
     - ``dhn_snoop.sv:383``
     - ``or_to_and``
     - ``snoop_engine``
     - killed by a failed check
   * - m49
     - ``dhn_snoop.sv:459``
     - ``bitand_to_bitor``
     - ``snoop_engine``
     - killed by a failed check
   * - m50
     - ``dhn_pm_regs.sv:358``
     - ``fill_zero_to_ones``
     - ``eqy``
     - equivalent (eqy)
   * - m51
     - ``dhn_pm_walk.sv:92``
     - ``eq_to_ne``
     - ``pm_full``
     - killed by a failed check
   * - m52
     - ``dhn_pm_walk.sv:209``
     - ``eq_to_ne``
     - ``pm_full``
     - killed by a failed check
   * - m53
     - ``dhn_pm_walk.sv:213``
     - ``one_to_zero``
     - ``pm_full``
     - killed by a failed check
   * - m54
     - ``dhn_pm_walk.sv:375``
     - ``bitor_to_bitand``
     - ``pm_full``
     - killed by a failed check
   * - m55
     - ``dhn_sf_banks.sv:229``
     - ``ne_to_eq``
     - ``sf_pipe_full``
     - killed by a failed check
   * - m56
     - ``dhn_sf_banks.sv:237``
     - ``one_to_zero``
     - ``sf_pipe_full``
     - killed by a failed check
   * - m57
     - ``dhn_sf_banks.sv:241``
     - ``zero_to_one``
     - ``sf_pipe_full``
     - killed by a failed check
   * - m58
     - ``dhn_sf_lookup.sv:116``
     - ``fill_zero_to_ones``
     - ``sf_pipe_full``
     - survived, waived
   * - m59
     - ``dhn_sf_lookup.sv:209``
     - ``fill_zero_to_ones``
     - ``sf_pipe_full``
     - killed by a failed check
   * - m60
     - ``dhn_poc_atomic.sv:55``
     - ``fill_zero_to_ones``
     - ``eqy``
     - equivalent (eqy)
   * - m61
     - ``dhn_poc_atomic.sv:83``
     - ``or_to_and``
     - ``poc_small``
     - killed by a failed check
   * - m62
     - ``dhn_poc_atomic.sv:103``
     - ``swap_arms``
     - ``poc_small``
     - killed by a failed check
   * - m63
     - ``dhn_poc_sched.sv:39``
     - ``drop_invert``
     - ``poc_small``
     - killed by assertion ``a_mem_still_wanted``
   * - m64
     - ``dhn_poc_sched.sv:62``
     - ``one_to_zero``
     - ``poc_small``
     - killed by assertion ``a_onehot_matches``
   * - m65
     - ``dhn_data_buffer.sv:224``
     - ``and_to_or``
     - ``buffer_data``
     - killed by assertion ``a_taken_count``
   * - m66
     - ``dhn_data_buffer.sv:250``
     - ``plus_to_minus``
     - ``buffer_data``
     - killed by a failed check
   * - m67
     - ``dhn_data_buffer.sv:252``
     - ``drop_invert``
     - ``buffer_data``
     - killed by assertion ``a_one_place``
   * - m68
     - ``dhn_data_buffer.sv:450``
     - ``eq_to_ne``
     - ``buffer_data``
     - killed by a failed check
   * - m69
     - ``dhn_victim_bi.sv:137``
     - ``swap_arms``
     - ``victim_bi``
     - killed by assertion ``a_cost_exact``
   * - m70
     - ``dhn_victim_bi.sv:400``
     - ``one_to_zero``
     - ``victim_bi``
     - killed by a failed check
   * - m71
     - ``dhn_victim_bi.sv:425``
     - ``ne_to_eq``
     - ``victim_bi``
     - killed by a failed check
   * - m72
     - ``dhn_victim_bi.sv:431``
     - ``and_to_or``
     - ``victim_bi``
     - killed by a failed check
   * - m73
     - ``dhn_atomic_alu.sv:122``
     - ``and_to_or``
     - ``atomic_alu``
     - killed by assertion ``a_accept_skid_empty``
   * - m74
     - ``dhn_atomic_alu.sv:110``
     - ``plus_to_minus``
     - ``atomic_alu``
     - killed by assertion ``a_write_held``
   * - m75
     - ``dhn_atomic_alu.sv:149``
     - ``and_to_or``
     - ``atomic_alu``
     - killed by assertion ``a_read_returns``
   * - m76
     - ``dhn_atomic_alu.sv:231``
     - ``swap_arms``
     - ``atomic_alu``
     - killed by a failed check


m09 is the BI tracker's full write strobe (``strb: '1`` turned into ``'0``
in ``dhn_victim_bi.sv``). m65 and m66 are the buffer's low-end stage refill
and its count of granted lines, on the lines that join the agent's grant and
the line picked ahead as ``agent_low``. Each of the three also ran alone,
with its baseline from ``make test`` (seed 1), and each was killed.

.. list-table::
   :header-rows: 1
   :widths: 7 30 14 22 27

   * - Row
     - Line
     - Target
     - Test
     - Result
   * - m09
     - ``dhn_victim_bi.sv:403``
     - ``make mutant-m09``
     - ``victim_bi``
     - killed by its check of the memory job's fields
   * - m65
     - ``dhn_data_buffer.sv:224``
     - ``make mutant-m65``
     - ``buffer_data``
     - killed by assertion ``a_taken_count``
   * - m66
     - ``dhn_data_buffer.sv:250``
     - ``make mutant-m66``
     - ``buffer_data``
     - killed by its check of ``unreserved_o``

m65 lets the low end refill an I/O stage while the BI tracker takes a line,
so the stage gets the line that the agent (by its grant or by the line
picked ahead) takes in the same cycle, or, when one line is left, the BI
tracker's line. The assertion ``a_taken_count`` then sees one line more
counted than taken. On a copy without that assertion, the free-list check
bound into the testbench (``a_one_place``) stopped the same run one cycle
later. m66 subtracts I/O port 0's grant from
the lines granted, so ``unreserved_o`` reads 2 where the testbench expects
0 once both ports have taken their staged lines. ``make -j2 mutants
MUTANT_UNITS="bi buffer" MUTANT_JOBS=2`` then ran the 13 rows of the two
units together, and all 13 were killed.

When the ALU came to drive every port from a register, the lines of m32,
m73 and m74 went away, and each has a direct successor. m32 now sets the
AtomicData output register to ones before its fields are loaded, and
``atomic_alu`` sees the ones in the fields that are not loaded. m73 was a
swap of the two counts whose larger one set the room, and the room is now
the flag ``ready_q`` from both counts, so the row turns its second ``&&``
into ``||``, and ``a_accept_skid_empty`` stops it. m74 turns the plus of the
write count into a minus, and ``a_write_held`` stops it. Each ran alone with
``make mutant-<row>``.

m77 was added with the round-robin pick of the memory master's CompData
jobs. It stops the pick's rotation, which makes the pick lowest-first again,
and ``mem_master`` kills it in its slow-DAT phase (a CompData passed over 22
times after its data was in). Its operator, ``stuck_at_zero``, is not in the
fixed list of ``dv/mutants/draw.py``. The row was written by hand because
the rotation's enable is a port connection that no listed operator changes,
so it is not one of the drawn rows.

m44, m50 and m60 set a struct to a default whose every field is then
assigned, like m33, so their test is ``eqy`` and eqy proves them
equivalent. Three rows survived their first test (m37, m45 and m58). m58 changes the exact pointer set
that the Full-map lookup ties to zero. Its only reader, ``exact_holders``,
ignores the set unless the directory is Pointer, and in the Pointer build the
line is not elaborated, so no output of the slice can change. eqy cannot
prove it at ``dhn_sf_lookup`` because the set is an output there, and a
proof over the flattened ``dhn_sf_pipe`` did not finish in 15 minutes, so
m58 is waived with that reason.

m37 survived ``top_full_io_bursts``. It keeps the I/O data path's busy
signal asserted while the port is idle, so the only effect is that the
port's clock is never stopped, which no data check can see. Its test is
now ``top_full_clock_gates_units``, whose idle check finds the port's clock
running through 400 idle cycles. ``dv/mutants/held.tsv`` lists rows held out
of ``make mutants`` until they have been settled, each with its reason, and
is empty. A held row is reported by ``run.sh`` and never counted as killed.

m45 survived ``snoop_dat_in``. It turns the BI slot of a home transaction
from ``home_txn - 64 + PocEntries`` into ``home_txn - 64 - PocEntries``,
and the slot index has ``clog2(PocEntries + BiEntries)`` bits, so both give
the same slot whenever PocEntries is half the index range, which holds at
every shipped size. eqy proves it equivalent at the default parameters, and
its test is now ``eqy``.

The new rows ran on a machine loaded to 15 to 40 by other work, three at a
time. Under that load a top-level row took about 10 minutes (the
``top_full_io_bursts`` build and run, and 21 for m40, which ran to the
watchdog), a pipeline, POC or maintenance row
about 4 to 5 minutes, and a memory, buffer or atomics row
between half a minute and 2 minutes. The 21 simulated rows took 6,140 s of
build and run time in all, and each eqy proof about 2 minutes. For
comparison, ``make mutants`` had taken 328 s for the first 32 rows on an
idle 8-core machine, on an earlier tree. The four top-level rows are most of
the new cost. The whole table took 265 s in the idle 8-core CI run of
commit 2a73e2d.

``dv/mutants/draw.py <unit> <count>`` draws lines with ``shuf``, whose random
source comes from ``dv/mutants/seed``, so a draw can be repeated. A line is
eligible when one operator applies to it: ``&&`` and ``||`` swapped, ``==``
and ``!=`` swapped, ``<`` to ``<=`` and back, ``+`` and ``-`` swapped,
``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped, ``!`` or ``~``
dropped, ``|`` and ``&`` swapped, ``^`` to ``|``, or the arms of ``?:``
swapped. Assertions, parameters, generate conditions and reset branches are
left out. A condition, or a line that drives a one-bit signal or a state
register, counts as control logic, and half the table is control. Rows are
only appended, and a row is removed only when its mutant does not build or
its line is gone.

``make mutants`` runs ``dv/mutants/run.sh`` on the units in ``MUTANT_UNITS``,
and ``make mutant-<row>`` runs one row the same way (``make mutant-m09``).
Each test must first pass on the unchanged tree, because a test that already
fails would kill every mutant. A test that passed in ``make test`` on this
tree counts, provided that its result is newer than every file of ``rtl/``,
``dv/`` and the Makefile. Any other test first runs on an unchanged copy. A mutant is killed when a check, an assertion or the
testbench cycle watchdog fails, and survives when the test passes. A build
error or a wall-clock time-out is not counted as a kill. A survivor gets a
new test, or is proved equivalent, or is waived in ``dv/mutants/waivers.tsv``
with its reason (at most two). A row whose test is ``eqy`` is proved rather
than simulated. ``run.sh`` has eqy compare the mutated module with the
original at its default parameters, with every module below it as a black
box, and counts the row as equivalent only when eqy proves it. The module's
outputs are compared by temporal induction to depth 2, which is enough for
the combinational rows we prove this way: ``m22``, a ``>`` turned into
``>=`` where both arms are equal when the operands are, and ``m33``,
``m44``, ``m50`` and ``m60``, a default that every field overwrites. Note
that the
testbenches of the common
library, the region filter and victim selection have no cycle watchdog, so a
mutant that hangs them ends as a time-out.

Most of the time of a mutant goes into compiling its simulator, so a mutant
copy builds its test exactly as ``make test`` builds it, with the same
options and the same ``COVERAGE`` setting (CI gives ``COVERAGE=1`` to both).
Verilator then writes the same C++ for every part of the model that the
mutated line does not reach, and ccache serves those files from the test
step's build, so only the few files that changed are compiled again. A
top-level row gains as much when its line leaves the model's header as it
was, which the I/O rows that we tried on the coverage build did (see Build
time). The unchanged copies
all run before the first mutant, so that their builds are in the cache even
when no test step has run before. After ``make test`` with the same
``COVERAGE`` setting there are none to run, and the cache already holds
every build. Each simulation gets ``+stop_on_fail``,
which makes a unit testbench's ``check`` function end the run with
``$fatal`` at the first failed check, so a killed mutant does not run its
test to the end. The top-level testbench has no such switch, and a top-level
row runs until its test ends or its watchdog fires. Rows run ``nproc`` at a
time (``MUTANT_JOBS``). Under ``make -j`` they share make's job slots with
their compilers (see Build time), and otherwise each build compiles on two
jobs. ``run.sh`` leaves the
user, system and wall seconds of each row in ``<row>.time`` beside the row's
folder.

On the common library's three rows, after ``make test`` had built their
tests, the three unchanged copies and the three mutants took 28 CPU seconds
in all, against 83 for building and running the three tests, and 25 of the
28 compiler calls were served by ccache. Before this, the mutant builds were
compiled at ``-O1`` with Verilator's own file merging, so they reused little
beyond the run-time library, and ``make mutants`` took 1,373 s of a
2,668 s CI run on an idle 8-core machine, on an earlier tree.

Far-atomics unit test
=====================

``atomic_spec`` checks ``dhn_atomic_alu`` against the function that the
``atomic`` proof uses (``dv/formal/dhn_atomic_spec_pkg.sv``), and it was
written from the interface specification without reading the ALU's RTL. Its
buffer model returns read data a cycle after the grant and applies the
ALU's byte-masked writes. Each job gets a free line and POC entry, and the
offsets run through 0 to 63 in turn. Old values and operands are random or
taken from a list of corners (the signed and unsigned boundaries, a carry
into bit 32, 32-bit wrap), and compare values are equal, one bit off or
random, with random upper halves for 32-bit operations. A tenth of the jobs
carry a failed read and must write nothing. The test runs 1,500 cycles at
full rate, 3,000 with light backpressure and a reset in mid-traffic followed
by a job in the first cycle after it, and 6,000 under heavy backpressure,
then drains. It fails if a case of its fixed list is never reached. The last
run took 5,406 jobs.

Memory master unit test
=======================

``mem_master`` drives ``dhn_mem_master`` at the small Full-map size against
an AXI slave model that reorders, interleaves and stalls, with reads handed
off at issue or in flight and a reset in mid-traffic. Every handed-off read
must leave as exactly one CompData job with the fields it was handed and the
data of its line. A last phase of 4,000 cycles hands off every read while
the DAT egress takes a job on only a fifth of the cycles, so that finished
reads pile up in the ready bits. From the cycle a read's last beat is in,
at most ``BufLines`` (16) other CompData jobs may leave before its own. The
test fails if no read was passed over at least 8 times, because the phase
would then prove nothing. In ``make test-mem_master`` the most was 15. The
same testbench built against the earlier lowest-first pick saw a read
passed over 557 times and failed 71 checks.

Formal proofs
=============

``make formal`` runs SymbiYosys on the common library, the SECDED codec, the
region filter, the data buffer's free list, the POC's line chains, the
ingress's credit grants and the atomics ALU, at small sizes. These carry the
rules that random simulation is most likely to miss: a lost credit, a
reordered entry, a miscounted register, a line handed out twice, two requests
of one line running at once, a starved agent, an uncorrected bit, or a wrong
result for one offset and operand pair. Each proof is a task of
``dv/formal/proofs.sby``. A wrapper (``*_formal.sv``) drives the block's
inputs freely, with reset in the first cycle only, and a checker
(``*_check.sv``) watches the block's ports, and where needed a few of its
registers, keeping the little state that its properties need. Assumptions in
the wrapper stand for the rest of the slice, and each is commented there.

The same checker runs as concurrent SVA in Verilator under ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Tests
   * - ``dhn_fifo_check``, ``dhn_rr_arb_check``, ``dhn_link_check``
     - ``common_fifo``, ``common_rr_arb``, ``common_link``
   * - ``dhn_secded_check``
     - ``common_secded_formal``, which drives the proof's wrapper at all
       three widths with random words, every single flip and random pairs
   * - ``dhn_region_check``, ``dhn_buffer_check``
     - Bound into every region filter of ``region_filter`` and every data
       buffer of ``buffer_data``
   * - ``dhn_poc_check``, ``dhn_ingress_check``
     - Bound into the POC, where the line-chain checker sees both the entry
       table and the CompAck table, and into the ingress, in ``poc_small``,
       ``poc_ptr_small`` and ``poc_full``
   * - ``dhn_atomic_check``
     - ``atomic_spec``, one tracked job at a time, picked at random

Yosys reads the RTL through ``read_slang``, which takes immediate assertions
and clocked ``assert property`` statements of one expression. The checkers
are written in that form (``assert property (@(posedge clk_i) !rst_ni ||
...)``), and the RTL's own end-of-module assertions, which use implication
and sampled-value functions, are left out of the proofs.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Proof
     - Block and size
     - Properties
   * - ``fifo``, ``fifo_one``
     - ``dhn_fifo``, depth 3 and 1, 4-bit data, with flush
     - ``count_o`` equals pushes less pops. The FIFO is ready exactly when
       not full and valid exactly when not empty, so it never overflows or
       underflows. An entry chosen by a free input leaves after exactly the
       entries that were ahead of it, with its own data, so nothing is
       lost, duplicated or reordered.
   * - ``link``, ``link_one``, ``link_popped``
     - ``dhn_link_tx`` into ``dhn_link_rx``, depth 3 with 4 sender credits
       and depth 1 with 1, credits returned through a channel that may hold
       them back. ``link_popped`` is the depth 3 pair with the receiver in
       its register form (``AlwaysPopped``), popped in every cycle.
     - The sender is ready exactly while it holds a credit. A flit arrives
       only when the receiver has a free slot. The credits at the sender and
       in the channel, the flit on the link and the flits in the receiver
       never add up to more than the depth. After depth + 2 idle cycles with
       the receiver enabled and popping and the channel passing credits on,
       every credit is back at the sender. Flits leave in order with their
       data.
   * - ``rr_arb``, ``rr_arb_four``
     - ``dhn_rr_arb`` with 5 and 4 requesters
     - The grant is one-hot, goes to a requester, is given exactly when
       anyone requests, and matches ``gnt_idx_o``. A requester that keeps
       its request is passed over by fewer than N advances.
   * - ``region``
     - ``dhn_region_filter`` with 2 registers, its own F1 to F4 choice and
       a free F5 stage in front of the commit port, lines kept to 4 bits
     - Each count equals the increments less the decrements that reached its
       register, one increment and two decrements a cycle, and a register is
       valid exactly while its count is non-zero. A line counted under a
       register stays covered by it until that register's count next comes
       back to zero. With decrements only for registers that hold entries,
       this is the counting invariant: every entry points to a valid register
       that matches its address.
   * - ``buffer``
     - ``dhn_data_buffer`` reservations with 4 lines and an agent floor of
       one, frees of held lines only
     - Every line is in exactly one place: the free vector, an I/O port's
       staged line, or held by a requester. A grant never hands out a held
       line, no line is granted twice in one cycle, the two staged lines
       differ, and ``unreserved_o`` equals the lines not held. The free and
       staged lines add up to ``unreserved_o``, and ``unreserved_o`` plus the
       held lines to the total.
   * - ``secded_narrow``, ``secded_full``, ``secded_ptr``
     - ``dhn_secded_enc`` into ``dhn_secded_dec`` at the widths of the
       arrays: the narrow word (112 data bits) and the wide entry of each
       build (``dir_payload_w``, 55 bits in Full-map and 69 in Pointer), with
       up to two bits flipped at free positions of the codeword
     - A clean word decodes to itself with neither error flag. Any single
       flipped bit, check bits included, is corrected and raises only
       ``single_err_o``. Any two flipped bits raise only ``double_err_o``.
   * - ``atomic``
     - ``dhn_atomic_alu`` with a buffer model that returns read data a cycle
       after the grant, free readies on the buffer and DAT ports, four buffer
       lines, and jobs held until taken, each on its own line and
       ``home_txn``. Only the tracked job has non-zero operands and line data
     - A job chosen by a free input is compared with the specification's
       function (``dv/formal/dhn_atomic_spec_pkg.sv``) for any opcode, size,
       signedness, offset and operands. Its AtomicData carries the old value
       and the job's header, its line at ``done_valid_o`` is the old line with
       only the operand's bytes replaced by the new value, a job whose read
       failed writes nothing, nothing is written after done, done and
       AtomicData come once each, and the three output requests stay stable
       while stalled. The job also finishes within 16 cycles in which every
       output is ready (``a_bounded``), which only ``atomic_spec`` can reach,
       because it lies beyond the proof's depth.
   * - ``poc``
     - ``dhn_poc_store`` with 4 entries and 2 BI entries, lines of one bit,
       and models of the BI tracker and of two CompAck slots
     - No two entries of one line are heads, that is valid with no entry, BI
       entry or CompAck slot ahead of them, and no entry is a head while a
       slot holds its line. Every entry that has a predecessor is linked from
       exactly one entry, BI entry or slot, so every sleeper has something
       that will wake it (``a_prev_linked``). Every chain link of an entry, a
       BI entry or a slot points to a valid entry of the same line that has a
       predecessor. A BI entry counts as linked through the cycle of its
       completion, in which it wakes its next entry. ``dhn_poc_entry`` keeps
       an entry with a predecessor asleep (``has_prev_i``), which this proof
       does not cover.
   * - ``ingress``
     - ``dhn_ingress`` with 3 agents and a 2-slot request queue, agents that
       resend only on a grant they hold and keep at most 4 RetryAcks
       unanswered
     - Every PCrdGrant goes to an agent that is owed one after its RetryAck,
       and an agent that is owed a grant sees fewer than 3 grants go to
       other agents before its own, which is the round-robin order of the
       interface specification.

The FIFO, link, arbiter, region, buffer and SECDED proofs are unbounded.
The SECDED tasks are combinational, and ``abc collapse`` builds BDDs of their
outputs before ``pdr``, because the encoder and decoder form their parity
sums in different orders and neither a SAT solver nor ``pdr`` alone gets
through that at these widths. The ``atomic``, ``poc`` and ``ingress`` proofs
are bounded. ``pdr`` left the POC and ingress tasks undecided after 20
minutes, and the ALU's data path is too wide for it, so we check them by BMC
from reset to a stated depth.

.. list-table::
   :header-rows: 1
   :widths: 18 22 18 42

   * - Proof
     - Engine
     - Depth
     - What the depth reaches
   * - ``atomic``
     - ``smtbmc bitwuzla``
     - 11 cycles
     - A tracked job first finishes in cycle 9, because the ALU's ports
       leave from registers, so the proof covers jobs taken in the first two
       cycles after reset with any stalls that still let them finish, behind
       jobs taken earlier.
   * - ``poc``
     - ``abc bmc3``
     - 10 cycles
     - Nine cycles after reset of any mix of allocations, BI entries,
       retirements, slot hand-offs and CompAcks, enough to build and undo a
       chain of every entry. A run to depth 20 had reached only step 13
       after about 10 minutes, so the depth stays at 10.
   * - ``ingress``
     - ``abc bmc3``
     - 16 cycles
     - An agent passed over by two grants, the most the order allows, is
       first reachable in cycle 11 (cover ``c_passed_over``), so a third
       grant to others would show within the depth.

The process times below are those that SymbiYosys reported in a
``make -j3 formal`` run on a machine shared with other builds, on an earlier
tree. That run passed its 14 tasks in 125 CPU seconds, the longest being
``region`` at 63. ``link_popped`` was added later, and its time comes from a
run of its own. In the idle 8-core CI run of commit 2a73e2d, ``make
formal`` passed all 15 tasks in 81 s (183 CPU seconds).

.. list-table::
   :header-rows: 1
   :widths: 26 34 20 20

   * - Proof
     - Engine
     - Depth
     - CPU seconds
   * - ``fifo``, ``fifo_one``
     - ``abc pdr``
     - unbounded
     - 1, 0
   * - ``link``, ``link_one``, ``link_popped``
     - ``abc pdr``
     - unbounded
     - 4, 0, 1
   * - ``rr_arb``, ``rr_arb_four``
     - ``abc pdr``
     - unbounded
     - 0, 0
   * - ``region``
     - ``abc pdr``
     - unbounded
     - 63
   * - ``buffer``
     - ``abc pdr``
     - unbounded
     - 5
   * - ``secded_narrow``, ``secded_full``, ``secded_ptr``
     - ``abc collapse; strash; pdr``
     - unbounded
     - 3, 1, 2
   * - ``atomic``
     - ``smtbmc bitwuzla``
     - 8 cycles
     - 30
   * - ``poc``
     - ``abc bmc3``
     - 10 cycles
     - 5
   * - ``ingress``
     - ``abc bmc3``
     - 16 cycles
     - 11

The target fails on any status other than PASS, on a model with no assertion
in it, and on a proof that runs past ``FORMAL_TIMEOUT`` (900 s). The proofs do
fail when they should. The FIFO occupancy mutant (m02), the link credit
mutant (m03), the region target mutant (m07), the buffer index mutant (m25)
and a commit that drops the decrements of an incrementing register each give
a counterexample, and so does a credit-return bound of depth + 1 at depth 3.
A third bit flipped into the decoder's input when both flip positions are
equal, and a single flip expected to raise ``double_err_o``, each fail the
SECDED proof. An ingress whose grant arbiter never advances fails
``a_bounded_wait`` at cycle 13, and a function that compares AtomicMin as
signed whatever the request says fails ``a_line`` at cycle 6. A POC
entry table whose hand-off forgets a newcomer of the same cycle (the
``retire_tail_match`` term dropped from ``handoff_next_valid_o``) fails
``a_prev_linked`` at step 7.

The ALU proof keeps the operands and line data of untracked jobs at zero,
which keeps the solver's work to one job's arithmetic. A leak of another
job's data into the tracked one still shows, since the tracked values can be
anything else. The tracked job's line is compared with the function applied
to the old value in its own AtomicData, while ``a_flit`` holds that old value
to the function of the line. Splitting the two keeps the solver from
matching the ALU's word select against ours under a 64-bit add, which
otherwise took minutes per cycle of depth. ``atomic_spec`` checks every job
against the whole function without these limits.

The POC proof covers the entry table against models of its neighbours,
and its two CompAck slots are the wrapper's model. The RTL CompAck table is
checked against the same properties only by simulation, in the POC unit
tests. The
region proof checks the filter against the choice pipeline as we model it in
the wrapper, not against ``dhn_sf_pipe`` itself. The snoop-filter pipeline,
the snoop engine, the memory master and the I/O ports are not proved
formally. They are checked by simulation only, by the unit tests and the
top-level invariant checkers.

Gate-level runs
===============

``make gate`` runs a synthesized netlist of the small Full-map build
(``DhnFullSmallCfg``) under the top-level testbench, outside CI. How the
netlist is made, what it leaves out and the results of every run are in
Synthesis and layout (Gate-level runs). Here we describe what the testbench
does with it.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Run
     - Simulator and netlist
     - What it checks
   * - ``gate_full_flows_read``
     - Verilator, flat
     - ``top_full_flows_read`` with its arguments, from random initial state
   * - ``gate_full_mix``
     - Verilator, flat
     - ``top_full_mix`` with its arguments, from random initial state
   * - ``gate_reset``
     - Icarus, hierarchical
     - every control output known at the end of reset and for 200 cycles
       after it, from all-X

The netlist replaces ``dhn_slice`` behind a shell with the same ports
(``dv/gate/dhn_slice.sv``), so the tests drive and watch it as they do the
RTL. Everything the testbench checks at the ports is checked as in an RTL
run: the agents' reads against the reference model's shadow memory, the
protocol and credit checks, the completion bound and the reset values. The
define ``DHN_TB_GATE`` leaves out what reads RTL state, which is the
invariant checker, the measurement binds and the region lookup count. A test
that asks for an invariant check names it in the log instead, and any other
read of slice state stops the run (``dv/gate/dhn_check_paths.svh``).

``make gate`` runs both tests on every seed in ``GATE_SEEDS`` (1 to 4 by
default) from one build, two at a time (``GATE_JOBS``), and writes each run
to ``build/gate/runs/<test>.<seed>/``. The seed sets both Verilator's random
initial state and the test's stimulus (``+seed``), in place of the fixed
seed that the RTL test uses. ``make test-gate_full_mix SEED=<n>`` runs one
test on one seed.

Level reset
-----------

Every top-level test checks the slice's control outputs during reset and in
cycles 0 to 2 after it. They are the valids of SNP, RSP and DAT out, the
credits of REQ, RSP and DAT in, the valids and readies of the memory port and
of both I/O ports, the whole APB response, ``irq_o`` and ``way_power_off_o``,
and each must be 0. In the gate runs the check starts at the first clock edge
that samples ``rst_ni`` low, which is what flops with a level-sensitive reset
give. The RTL builds start it at the third edge of a reset, for the reason
below.

A netlist flop is an ``always @(posedge clk or negedge rst)`` block, and in a
zero-delay simulator it resets only on an edge. From random initial state the
slice's synchronized reset can start low, and then the fall of ``rst_ni``
makes no edge on it. Such flops reset at their first clock edge, and the I/O
ports' flops behind their clock gates one edge later still, although a real
flop would already sit at its reset value. The gate build therefore defines
``DHN_TB_LEVEL_RESET``, which starts ``rst_n`` low at time zero, and takes
Verilator's ``--x-initial-edge``, which gives every signal the edge that an
event-driven simulator gives on X to 0 or 1 at time zero. Every flop then
resets at time zero, and every later reset is a real edge.

Note that the option fires every clocked block once at time zero, a
``posedge clk`` block included, although ``clk`` starts at 0 (Verilator
5.052). The testbench's monitors are in their reset branches then, because
``rst_n`` is already low. The reset-value check skips that time-zero pass,
because it is not a clock edge and the flops reset by it have not updated
yet. The blocks that wait on a named event (the agents' final checks and the
wide-array scramble of ``dv/gate/dhn_check_paths.svh``) do so in a process,
so that the option does not fire them.

The check samples at clock edges of a zero-delay run, so it says nothing
about the time between the assertion of ``rst_ni`` and the next edge, nor
about glitches. Payload fields (flits, addresses, read data) are not checked
under reset. We have not run a netlist with a planted reset fault through
the Verilator gate build, because each build takes over half an hour. The
check itself is the one that RTL builds run, started earlier.

Reset from X in Icarus
----------------------

``gate_reset`` (``make gate-reset``) runs the netlist in Icarus from all-X
with every input idle and every way powered. It asserts ``rst_ni`` for 10
cycles, releases it, and checks that every control output is known (0 or 1)
at the end of reset and in each of the next 200 cycles. The bits checked are
the link valids and credits, ``irq_o``, ``way_power_off_o``, the valid and
ready bits of the memory and both I/O ports, and the APB ``ready``.
``dv/gate/dhn_gate_controls.sv`` picks those bits out of the bus structs,
because Icarus cannot read ``dhn_pkg``. The run checks that the outputs are
known, not that they are 0. Icarus is four-state and resets on the edge from
X to 0, so this run does not need the time-zero edge that Verilator is given.
We checked that the run can fail on a copy of the Icarus netlist in which the
REQ credit flop resets to X. It reported ``req_crd`` unknown at the end of
reset and in cycles 0 and 1 (198 passed, 3 failed).

Coverage
========

``make coverage`` builds a set of tests with Verilator line coverage and
cover points (``--coverage-line --coverage-user``) in
``build/coverage/`` (or takes their data from a ``make test COVERAGE=1``
run, see Build time), merges their data with ``verilator_coverage`` and
writes ``build/coverage/report.txt``, with an annotated copy of the sources
in ``build/coverage/annotated/``. The figures count the line and branch
points that Verilator places in the files of ``rtl/dhn_full.f`` and
``rtl/dhn_ptr.f``. A point that appears in several instances counts once,
and is hit when any instance hits it. The target is 90% of each.

The tests are every top-level test of the two small builds
(``top_full_small`` and ``top_ptr_small``) that is not a listed known issue,
and the unit tests ``region_filter``, ``poc_small``, ``sf_pipe_full``,
``sf_pipe_ptr``, ``pm_full`` and ``common_fifo``, which reach error,
saturation and flush paths that the slice tests do not.
``COVERAGE_BUILDS`` and ``COVERAGE_UNIT_TESTS`` change the choice. Note that
Verilator places one line point per block of statements and one branch
point per arm of an ``if``, ``case`` or ``?:``, so the figures count blocks
and arms rather than source lines.

The cover points of the test plan are ``cover property`` statements in
``dv/coverage/``, bound into the slice, the POC and the region filter for
the coverage builds only.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - Counted when
   * - ``cover_evict_crossing_snoop``
     - An Evict arrives from an agent that still owes the response to a
       snoop of the same line.
   * - ``cover_bi_victim_inflight``
     - A new back-invalidation entry is created for a line that has an
       entry in the POC.
   * - ``cover_zero_with_widen``
     - A region register is widened by an allocation in the same cycle in
       which a decrement brings a count to zero.
   * - ``cover_atomic_to_modified``
     - Dirty snoop data arrives from one agent for a line with a far
       atomic of another agent waiting.
   * - ``cover_double_error_broadcast``
     - The pipeline sends a broadcast decision after an uncorrectable error
       in a wide way was reported to the error log.

The functional coverage model is a set of covergroups in ``dv/coverage/``.
They are bound into the two small top-level builds only
(``COVERAGE_MODEL`` in ``dv/coverage/Makefile.inc``), because a unit test
drives its unit alone and would count cases that the slice never produces.
A case that can be seen at the ports of the slice (flits, AXI, APB) is
sampled there, and any other at named signals of the unit that decides it.
Verilator's ``get_coverage()`` returns 0 and it ignores ``binsof``, so the
crosses are plain and ``dv/coverage/report.py`` reads every bin from the
merged coverage file.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Covergroup
     - Sampled at
     - Bins
   * - ``cg_request``
     - F5 of ``dhn_sf_resolve``, the lookup pass of a request that proceeds
     - Each request opcode (11 from agents, 3 from the I/O ports) by the
       directory state it found (I, S with one holder, S with several, U, O,
       coarse Pointer entry), and by its region outcome (miss, hit, widened
       register, a register reused after it was freed)
   * - ``cg_atomic_state``
     - The same, far atomics only
     - Each atomic by I, S, U held by the requester, U held by another
       agent, and O
   * - ``cg_outcome``
     - F5, every request pass
     - Proceed, replay, a request meeting its own line under BI, and a full
       set with no victim
   * - ``cg_ecc``
     - The F5 error report
     - Narrow or wide array, single or double error, found by a request or
       by a walk
   * - ``cg_snoop_answer``
     - SNP out, RSP and DAT in
     - Each snoop type by each answer the agent rules allow (with data,
       without, forwarded)
   * - ``cg_snoop_crossing``
     - SNP out, REQ, RSP and DAT in
     - Each snoop type answered while the agent has an Evict or a
       WriteBackFull of the line outstanding
   * - ``cg_retry``
     - REQ and RSP out
     - RetryAck, PCrdGrant and the resend with ``allow_retry`` = 0, per agent
   * - ``cg_ack_wait``, ``cg_early_release``
     - RSP and DAT, ``dhn_poc_store``
     - CompData, Comp UC or UD and forwarded CompData, whose entries wait for
       the CompAck, and an entry that waits only for its CompAck handed back
       to the ingress
   * - ``cg_atomic``
     - REQ
     - Each atomic by 32 or 64 bits by signed or unsigned compare
   * - ``cg_chain``, ``cg_behind_bi``
     - POC allocation
     - Line chain depth of 1, 2, 3 and 4 or more, and a request accepted while
       its line is under BI
   * - ``cg_victim``, ``cg_tracker``
     - ``dhn_victim_bi``, on its own clock
     - Victims with one holder, several, or a coarse entry, clean or written
       back, and every BI entry busy
   * - ``cg_floor``, ``cg_memory``
     - ``dhn_data_buffer``, memory AXI
     - An agent reservation held at the buffer floor, and ``MaxReads`` reads
       or ``MaxWrites`` writes outstanding
   * - ``cg_io_burst``
     - I/O AR and AW
     - Port by direction, and direction by size (1 to 32 bytes, or above
       5), length (1, 2, 3 to 8, 9 or more beats), burst type and alignment
   * - ``cg_io_strobe``, ``cg_io_response``, ``cg_io_full``
     - I/O W, B and last R
     - Writes with every lane, some or no lane strobed, OKAY, SLVERR and
       DECERR per port and direction, and a port holding ``IoBufMax`` bursts
       (4 in the small builds, 8 shipped)
   * - ``cg_walk``, ``cg_auto_ways``, ``cg_inject``
     - ``dhn_pm``
     - Init, flush, drain and way-init walks that ran with no request
       accepted, with requests, or into a reset, automatic shutdown and
       re-enable, and injection of each error into each array
   * - ``cg_register``
     - APB
     - Every register read and written, unmapped words, and PSLVERR on a
       read and on a write

The directory state and the region outcome are two crosses rather than one,
because a region miss always finds state I and only the four allocating
requests can widen or take a register. I/O bursts meet the directory states
in ``cg_request`` through their line requests. The request queue and the
CompAck table came after the covergroups, and a full queue and a CompAck
table hit or full have no bins yet. The directed tests ``queue_retry``,
``compack_full`` and ``cx_table_hazard`` build those cases.

A figure under 90%, a cover point with no hit or a bin with no hit is
printed as a ``MISS`` line, and the target fails. A bin is named in full,
for example ``cg_walk.x_kind_condition.drain_x_reset``. A missing cover point
or covergroup, a test that fails in the coverage build or a report that
cannot be made fails it as well. CI accepts a miss only when its name
(``coverage_line``, ``coverage_branch``, the cover point's name or the bin's
name) is listed in ``dv/known_issues.txt`` and under Known issues in the
README. Every point left out of the figures is listed in
``dv/coverage/exclusions.tsv`` with its reason, and so is every bin that no
legal traffic can reach (a ``bin`` row with a name pattern). The report fails
when such a row matches no bin.

Coverage does not include toggle, expression or state coverage, the
testbench, the ASAP7 wrappers, or the shipped-size builds that ``make
measure`` uses.

The coverage step of the CI run of commit 2a73e2d passed
with the figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Result
   * - Line points
     - 90%
     - 97.2%, with 18 points excluded
   * - Branch points
     - 90%
     - 99.2%, with 4 points excluded
   * - Cover points of the test plan
     - every one
     - all five hit
   * - Covergroup bins
     - every reachable bin
     - all 553 reachable bins hit, 27 more unreachable

Every excluded point and unreachable bin is listed with its reason in
``dv/coverage/exclusions.tsv``.

Closure
=======

A release needs every feature and no known data corruption or hang. The
table gives each item that was open at the last coverage run or that the
documents called done, the test or proof that shows it, and what we saw
when we ran it on an earlier tree. Every top-level test here but the
measurement ran in the coverage builds of ``top_full_small`` and ``top_ptr_small`` (``make test-<name>
COVERAGE=1``), whose C++ was compiled at ``-O0`` (the generated makefile's
``OPT_FAST`` and ``OPT_SLOW``) to fit the build into a loaded machine, and
with a wall-clock limit of 3,000 s, and the ``drain`` sweep reused the same
build. The cycle watchdogs and every check were unchanged. A bin named in
the table was read from the test's own ``coverage.dat``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Test or proof
     - Result
   * - A stale WriteBackFull meeting an S entry with more than one sharer
       (bin ``cg_request.x_op_state.write_back_x_shared_many``)
     - ``top_full_wb_shared_many``, ``top_ptr_wb_shared_many``,
       ``top_ptr_wb_shared_coarse``
     - All three passed. The bin was hit once by each ``wb_shared_many``
       test. The coarse test hit ``write_back_x_coarse`` twice (the owner's
       write-back and the stale one). ``top_full_handoff_wb_shared`` and
       ``top_ptr_handoff_wb_shared`` passed as well and hit
       ``write_back_x_shared_one``.
   * - Walks over damaged entries (design review DR-21)
     - ``top_full_dr21_drain_damaged``, ``top_ptr_dr21_drain_damaged``, and
       the new ``top_full_dr21_flush_damaged``, ``top_ptr_dr21_flush_damaged``
     - All four passed. ``top_full_ecc_walks`` passed too.
   * - The I/O write ordering seeds
     - ``top_full_mix_seed1``, ``top_full_reset_traffic_seed17``
     - Both passed (102,823 and 40,075 checks).
   * - The I/O read seed
     - ``top_full_io_order_seed17``
     - Passed (20,135 checks).
   * - The ``drain`` seeds
     - ``top_full_drain`` (seed 18), and seeds 1 to 20 with ``make regress
       REGRESS_TESTS=top_full_drain``
     - Seed 18 passed (18,448 checks), and the sweep passed all 20 seeds,
       the 13 that failed before the test's flush among them.
   * - The POC proof's predecessor property (``a_prev_linked``, every entry
       with a predecessor is linked from exactly one entry, BI entry or slot)
     - ``make formal-poc``
     - Passed, 42 properties bounded at depth 10 (abc bmc3), in 9 s.
   * - The four bins lost after the set hash (CompareSwap and Max on a
       coarse Pointer entry, a full-line I/O write on S with one sharer, a
       partial I/O write on a coarse entry)
     - ``top_ptr_coarse_ops``
     - Passed. ``atomic_compare_x_coarse``, ``atomic_max_x_coarse``,
       ``io_write_full_x_shared_one`` and ``io_write_part_x_coarse`` of
       ``cg_request.x_op_state`` were hit once each.
   * - A CleanUnique or an Evict whose region register was freed, reused or
       widened while it waited
     - ``top_full_region_freed``, ``top_ptr_region_freed``
     - Both passed. Each hit ``clean_unique_x_miss`` twice,
       ``clean_unique_x_widened`` and ``clean_unique_x_reused`` once and
       ``evict_x_miss`` twice (``cg_request.x_op_region``).
   * - SnpShared crossing an Evict or a WriteBackFull, and an owner's Evict
       meeting the SnpOnce of an I/O read
     - ``top_full_snoop_crossing``, ``top_ptr_snoop_crossing``
     - Both passed. Each hit ``shared_x_evict``, ``shared_x_write_back`` and
       ``once_x_evict`` of ``cg_snoop_crossing.x_snoop_request`` once.
   * - Victims holding off an automatic drain
     - ``top_full_auto_victims``, ``top_ptr_auto_victims``
     - Both passed. 32 victims came at most 435 cycles apart (426 in
       Pointer) with no drain, and the top way drained 4,094 cycles after
       the last BI snoop (4,092 in Pointer), against a window of 4,096.
   * - ``measure_auto_ways_streaming`` at the shipped size
     - ``make measure``, test ``measure_auto_ways_streaming``
     - Failed on its last check before automatic mode could give ways back.
       With every way on, the window saw 0 victims in 3,637 lines.
       Automatic mode then started 8 drains, each with no victim in the
       4,096 cycles before it, and stopped at 8 enabled ways, where the last
       window saw 2,339 victims in 2,491 lines. With the VICTIM_WM rule at
       its reset value of 16 the test passed, with 719,002 checks and none
       of the reads, snoops or completion bounds wrong. It saw 0 victims in
       3,697 lines with every way on, the same 8 drains, 1,934 victims
       outside the drains while the controller gave back two ways, 10 ways
       enabled at the end, and 0 victims in the last 3,700 lines. The test
       requires no more victims per line than with every way on. This run
       predates the move of the victim count onto registered inputs, which
       shifts each window by one cycle, and has not been repeated.
   * - Victims bringing a drained way back, and the floor after it
     - ``top_full_auto_victims_enable``, ``top_ptr_auto_victims_enable``,
       and ``test_auto_victim_enable`` of the ``pm_full`` and ``pm_ptr``
       unit tests
     - All four passed. In ``top_full_auto_victims_enable`` the top way
       was asked for again after 8 victims in 3,232 cycles and stayed on
       with OCCUPANCY at 25 against 33 at the enable. Built with the RTL
       from before the rule, ``top_full_auto_victims_enable`` fails (WAY_ENABLE
       still 7 after 41 victims in 16,438 cycles, and VICTIM_WM refused with
       PSLVERR), and so does ``pm_full``. With the floor term taken out of
       the drain condition in a copy of the RTL, both fail on their floor
       checks (the top-level test saw way 3 drain again with OCCUPANCY at
       25 against 33 at the enable).

The items were found on the tree as follows. The tests are named in
``dv/tests/Makefile.inc``, the proof in ``dv/formal/proofs.sby`` (task
``poc``, property ``a_prev_linked`` of ``dv/formal/dhn_poc_check.sv``), and
the four bins lost after the set hash in the ``coarse_ops`` row of Top-level
tests. A flush over a damaged entry had no test of its own, because
``ecc_walks`` flushes over an injected wide double-bit error but checks only
ECC_LOG and the invariants. ``dr21_flush_damaged`` was added for it.

We also merged the 22 top-level runs of the table with ``make coverage
COVERAGE=1 COVERAGE_TESTS="..."``. They hit 432 of the 550 reachable bins,
with 93.8% of line points and 97.4% of branch points, and none of the bins
named above was missed. The target fails on such a subset, as expected. The
whole coverage run of the suite was made afterwards in the idle 8-core CI
run of commit 2a73e2d, and passed (Coverage).

Build time
==========

Most of the time of ``make test`` goes into compiling the C++ that
Verilator generates, and the top-level builds take the longest. Verilator
inlines a task at every call, and the top-level tests are all called from
one initial block, so they used to end up in a single C++ coroutine of about
174,000 lines (a 13.7 MB file in the small Full-map build and 32 MB with 64
agents), on which one compiler process spent most of the build. Every test
is now called inside a ``fork ... join`` of its own, which Verilator
compiles as a separate function, and the tests spread over many files that
compile in parallel. Functions that are not coroutines, such as large always
blocks of the slice, are split past 3,000 statements
(``--output-split-cfuncs``, ``SIM_SPLIT`` in the Makefile).

Neither change alters a simulation. Each of the 41 tests of the small
Full-map build printed the same log, line for line, from the build of the
previous tree and from the new one, and so did the region filter's unit
test. Simulation time stayed within the scatter of the shared machine.

The builds below were compiled from a clean build folder, with
``VERILATOR_JOBS`` as given, on the 8-core machine while other
builds were running (at times two of ours side by side), so the wall-clock
times are loose and the CPU times are the firmer figure. The figures
before the change come from the tree just before it, and both columns were
measured on an earlier tree than the present one.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Build
     - Before
     - After
   * - ``top_full_small``
     - 541 CPU s, 590 s on 2 jobs
     - 247 CPU s, 241 s on 2 jobs
   * - ``top_ptr_small``
     - 1,040 CPU s, 868 s on 2 jobs
     - 272 CPU s, 311 s on 1 job
   * - ``top_full``
     - 993 CPU s, 781 s on 2 jobs
     - 375 CPU s, 385 s on 1 job
   * - ``top_ptr64_small``
     - stopped after more than 30 minutes
     - 438 CPU s, 358 s on 2 jobs
   * - ``region_filter``
     - 138 CPU s, 160 s on 1 job
     - 102 CPU s, 216 s on 1 job

``top_ptr_bandwidth_short`` needs the Pointer build at the shipped size
(``top_ptr``), which ``make test`` did not compile before, because the
bandwidth depends on the shipped POC, queue, table and buffer sizes. At
commit 10d1b48 that build took 879 CPU seconds (1,252 s of wall time under
``make -j3`` at a load average of about 23), against 751 CPU seconds for
``top_full`` compiled beside it, and the run itself took 20 CPU seconds
(30 s), against 11 for ``top_full_bandwidth_short``. The test step
therefore gains about 900 CPU seconds. How much of that reaches the wall
time of CI on 8 cores has not been measured, since the build runs beside
the other top-level builds.

Two later settings cut the small Full-map coverage build from 1,119 to 712
CPU seconds, each measured with a cold cache on the shared machine at a load
average of 10 to 30. Verilator's gate optimization spent 210 of the 257 s of
that front end, which runs on one core before any C++ compiles, and it
inlined only 365 signals. We turn it off (``-fno-gate``) in the three small
top-level builds (``SIM_NO_GATE_BUILDS``), and the C++ grows by 0.3%. The
other builds keep the pass, because without it Verilator 5.052 writes an
unnamed ``VlEvent`` member into the class of the POC entry in the shipped
Full-map configurations (``top_full``, ``top_full_r16``, ``top_full_r32``)
and in the small POC unit builds, and that C++ does not compile. The other setting is in ``dv/verilated_opt.mk``, which the make
that Verilator runs reads after the model's own makefile. A generated file
that defines coroutines and nothing else holds timed testbench code, mostly
the test bodies, and it is compiled at ``-O0`` against the slow-path
precompiled header instead of ``-Os``. In the small Full-map build these are
27 of the 202 files and 443 of the 936 CPU seconds of the compiler, and at
``-O0`` they took 138. The slice's files keep ``-Os``, because the
simulation spends its time there.

The test bodies run slower at ``-O0``. Run side by side on the same machine,
``top_full_mix_coherent`` took 8.4 to 8.7 CPU seconds against 6.7 to 7.1.
``top_full_io_write_bi`` took 261 CPU seconds at ``-Os``, and it was not run
side by side at ``-O0``. Later, alone on the coverage build at a load
average of 20 to 24, it took 398 CPU seconds and passed, so this longest run
of the suite is probably about half as slow again, which lengthens the chain
of the test step (see below). In the idle 8-core run of commit 1655dc7 it
took 355 CPU seconds, and the Pointer one 401. The setting therefore gains
little on 8 cores, where the longer chain takes back most of what it saves, and more on
2 cores, where the work counts most. The
unit test ``region_filter`` has two such files, and it took 42.6 CPU seconds
against 42.9. The gate setting costs no run time that we could see, because
the mix test took 8.4 CPU seconds with the ``-O0`` test bodies alone and 8.5
to 8.7 with both settings. The logs of these runs were the same line for
line with and without the two settings.

Under ``make -j``, the make that Verilator runs for each model takes its
jobs from the same pool as the outer make instead of ``VERILATOR_JOBS`` of
its own, so that a top-level build can use the cores that the unit builds
leave idle. The top-level tests come first in the list of ``make test``, so
their builds start first, and the tests given a longer time-out come first
among them. These are the two ``io_write_bi`` tests, whose runs of up to 4
million cycles are the longest of the suite and bound the step on many
cores. A plain ``make test`` compiles each model on ``VERILATOR_JOBS`` (2)
cores.

Every make builds a model the same way, with each generated file on its own
(``--output-groups 0``). Verilator would otherwise merge the files into as
many as it has build jobs, and a one-line RTL change would recompile a whole
merged file. The region filter row m04 changes 7 of the 38 generated files
of its model. A top-level row gains little, because Verilator moves a
variable between the model's header and a function's locals when a change
alters its uses, and every file includes the header. The I/O queue row m34
changes 7 of the 96 files of the small Full-map model (without coverage),
the header among them, so it compiles nearly the whole model again. Keeping
every variable in the header (``-fno-localize``) left m34 with 2 changed
files, but in that build the I/O ports of the small Full-map model answered
no request, and ``top_full_mix``, ``top_full_reset_traffic``,
``top_full_io_bursts`` and ``top_full_clock_gates_units`` failed on their
progress checks and watchdogs, so we do not use it. The cause is a Verilator
fault. Verilator 5.052 inlines an automatic task into the process that calls
it and relies on this pass to turn the task's variables, and the variables a
``fork`` captures, into locals of that process. Without the pass they stay
in the header, so every process started from one ``fork ... join_none`` loop
shares a single copy. The I/O traffic workers all take the last worker's
number, which is past the workers in use, and none of them starts a burst.
The I/O job workers share one port number and the state of one burst (its
ID, start and ticket). A small module with a loop of four forked calls to an
automatic task that waits two clocks shows the same fault in 5.052, with
every call seeing the last call's argument. The mutants depend on
the separate files (see Mutation testing). Keeping the files apart changes
no simulation. The logs of ``top_full_mix``, ``top_full_reset_traffic``,
``top_full_io_bursts``, ``top_full_clock_gates_units`` and
``top_full_flows_read`` were the same line for line as from the build with 8
merged files.

``make test COVERAGE=1`` compiles the builds of the coverage tests with
coverage on, and ``make coverage COVERAGE=1`` then merges and reports the
data of that run instead of building and running the same tests again. The
coverage build of the small Full-map model took 320 CPU seconds against 247
without coverage. Its top-level simulations ran about a fifth to a half
slower, which matters little because they are short
(``top_full_mix_coherent`` took 4.8 CPU seconds against 3.9), and the two
tests that we compared printed the same logs with coverage on as without
it. On 3 of the 8 cores of the shared machine, on an earlier tree,
``make -j3 test COVERAGE=1`` took 1,466 s (2,880 CPU seconds), and ``make
coverage COVERAGE=1`` after it took 4 s.

Mutants run unit by unit in the order of ``MUTANT_UNITS``. The I/O rows
come first, because they build the small Full-map model, and then the units
with the most generated C++ (region filter 16.9 MB, snoop-filter pipeline
8.6 MB, memory master 8.3 MB, POC 7.5 MB, power and maintenance 5.1 MB), so
that their long builds do not come last. In CI the unchanged copies find
every generated file of their tests in the cache that the test step filled,
and each mutant compiles only what its line changes.

The figures below were taken on an earlier tree, before the read hand-off,
on the shared 8-core machine while other builds and a layout kept its load
average between 20 and 40, so
they are CPU seconds (user and system), which the load inflates less than
wall time. The small Full-map build took 709 CPU seconds there against 247
in the table above, so we take the load to inflate CPU time about
threefold.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Measurement
     - CPU seconds
   * - Small Full-map build from a clean folder, files merged into 8 groups
     - 709
   * - Verilator's front end alone on the same model
     - 131
   * - The model's two precompiled headers
     - 21
   * - The smallest generated file with the precompiled header
     - 0.8
   * - The 57 runs of the small Full-map tests (``top_full_io_write_bi``
       238, ``top_full_region_widen`` 39, every other run under 10)
     - 404
   * - ``victim_bi`` build and run with coverage
     - 56
   * - Its unchanged copy after that, and its seven mutants
     - 5 and 9 to 44, 111 in all
   * - The region filter's unchanged copy and m04, built the old way
       (``-O1``, merged files)
     - 364

So compiling the top-level models is most of ``make test``, and the runs are
short beside it except the two ``io_write_bi`` tests. A top-level mutant
still compiles nearly a whole model. Keeping every generated file on its own
costs the precompiled header once per file, which adds about 150 CPU seconds
to the small Full-map coverage build (197 files) under this load. In the
``victim_bi`` share, 107 of 128 compiler calls were served from the cache,
and ``victim_bi`` killed all seven mutants as before (m69 by the assertion
``a_cost_exact``, the others by failed checks).

CI runs its six steps one after another (``.ci/run``), each at ``make -j``
with the number of cores that ``nproc`` reports, so ``taskset -c 0,1
.ci/run`` runs every step at ``-j2``. The mutant step runs under ``make -j``
too. ``run.sh`` then takes a job slot from make's jobserver for every copy
after the first and gives it back when the copy ends, and the make in each
copy draws its compiler jobs from the same slots. A step therefore never
runs more compilers than it has cores, and a large model takes the cores
that small ones leave idle. Before this, each of ``nproc`` copies compiled
on ``VERILATOR_JOBS`` (2) of its own, which is twice the cores. The only
work outside the slots is the second thread of Verilator's front end.

The mutant step also used to build and run every test named by a row on an
unchanged copy before any mutant started, to show that the test passes
without the fault. Those are 17 tests, among them ``top_full_io_bursts`` and
``top_full_clock_gates_units`` on the small Full-map model, so the step
waited for a whole front end and run of that model before its first mutant.
``make mutants`` now hands ``run.sh`` the build folder of ``make test``
(``-p``), and a test whose result there is PASS and newer than every file in
``rtl/``, ``dv/`` and the Makefile counts as its own baseline. The mutant
copies are built exactly as the test was, so the run is the same one. A test
that did not pass there, or a tree edited since, gets its unchanged copy as
before. The unchanged copy of ``victim_bi`` took 5.4 CPU seconds under the
load described below. Those of ``top_full_io_bursts`` and
``top_full_clock_gates_units`` took 44 and 42 CPU seconds (82 s and 79 s at
a load average of 15 to 18), and every mutant used to wait for them. With
its baseline taken from ``make test``, ``make -j2 mutants MUTANT_UNITS=bi
COVERAGE=1`` killed all seven ``victim_bi`` rows as before (``m69`` by the
assertion ``a_cost_exact``, the others by failed checks) in 63 CPU seconds
and 109 s, with never more than two compilers or simulations running at
once.

Where the time goes was measured on an earlier tree on the shared 8-core
machine at a load average of 20 to 24, with about a fifth of its time stolen
by the host. The figures are therefore inflated by the load as described
above, the wall times most. The cache started empty, and the three front
ends in the table ran side by side at ``make -j3``. The other rows come from
a second run, which built the small Full-map model and four unit tests at
``make -j3``.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Work
     - CPU seconds
     - Wall seconds
   * - Front end of the small Full-map coverage model (203 files, 61.7 MB)
     - 40
     - 153
   * - C++ of that model, on 3 jobs
     - 831
     - 1,139
   * - Front end of the small Pointer coverage model (211 files, 71.6 MB)
     - 50
     - 190
   * - Front end of the shipped Full-map model (117 files, 72.5 MB)
     - 73
     - 272
   * - ``top_full_io_write_bi`` run
     - 398
     - 557
   * - ``victim_bi`` build with coverage, first unit build to finish
     - 69
     - 235
   * - ``common_fifo`` build, which also compiled Verilator's library
     - 47
     - 180
   * - ``make mutants`` for the three ``common`` rows, baselines from
       ``make test``
     - 37
     - 160

Per build, Verilator's front end runs on one core and takes a few percent of
the CPU time (1.8 of the 69 CPU seconds of ``victim_bi``), the C++ spreads
over every core that is free and takes the rest, and the runs are short
beside it, except the two ``io_write_bi`` runs. Nothing is compiled twice in
``make test COVERAGE=1``, because the coverage report reads the data of the
test step. The mutant step runs a front end on every copy, and a unit row
then compiles only the files that its line changes (``m01`` to ``m03`` took
6, 17 and 14 CPU seconds with their runs). We ran the front end alone on the
mutated copies of three I/O rows and compared the files it wrote with those
of the test step. Each row left the model's header as it was and changed few
files: ``m34`` and ``m37`` two of the 257 generated files (1.4 and 1.3 MB of
C++), and ``m38`` one (0.7 MB). An I/O row therefore costs a front end of
the small Full-map model, a cache lookup for each of its files, a few files
of C++ and the run, and not the whole model that ``m34`` compiled in the
build without coverage described above. Run in full, ``m34`` took 52 CPU
seconds and was killed by the assertion ``a_b_stable``, and ``m37`` took 56
and was killed by a failed check.

The longest chain of the test step is the front end of a small top-level
model, then its C++, then its ``io_write_bi`` run. In the mutant step it is
an I/O row or an eqy proof, and the I/O rows run first. The other steps are
short.

Both runs of ``.ci/run`` on clean clones gave the figures below. The 8-core
run, of commit 1655dc7, had the machine to itself, and the 2-core run, of
commit ca4505a, was pinned to two cores while other work ran on the other
six.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Step
     - 8 cores, wall (CPU)
     - 2 cores, wall (CPU)
   * - lint
     - 22 s (49 s)
     - 33 s (66 s)
   * - test
     - 1,054 s (5,952 s)
     - 3,203 s (6,344 s)
   * - elab
     - 47 s (108 s)
     - 51 s (96 s)
   * - mutants
     - 280 s (2,170 s)
     - 773 s (1,536 s)
   * - formal
     - 35 s (102 s)
     - 40 s (78 s)
   * - coverage
     - 10 s (10 s)
     - 7 s
   * - total
     - 1,453 s
     - 4,114 s

We had estimated the test step from the CPU seconds of a loaded run divided
by 3 to 4.3, which gave 1,850 to 2,550 idle CPU seconds. The idle run took
5,952, so CPU seconds under load on this machine are not inflated by a fixed
ratio, and only a measured idle run counts. On 2 cores the test step is
close to W/2, and on 8 cores it is about W/6, because the four top-level
builds (485 to 596 s of wall time each on 8 cores) and the two ``io_write_bi`` runs
after them leave cores idle at the end.
