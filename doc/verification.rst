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
unit and top-level test and ends with ``N passed, N failed``. Tests that fail
today because a feature is not built yet are listed in
``dv/known_issues.txt``, run and reported, and do not fail the target. The
README's Known issues section gives the reason for each.

Top-level environment
=====================

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Job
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
       backpressure and SLVERR or DECERR by address.
   * - ``dv/ref``
     - Shadow memory, the expected holders of each line, the outcome of every
       request in every directory state, snoop accuracy and the completion
       bound of every accepted request.
   * - ``dv/checkers``
     - Invariants read through hierarchical references after the slice has
       settled: one writer or many readers, inclusion of every agent-held
       line in the directory or the BI tracker, and every region count equal
       to the entries and BI entries that point to its register, each entry
       covered by its register.

Top-level tests
===============

The small builds (16 sets of 4 ways, 8 region registers) fill sets and
region registers within a few hundred requests, so back-invalidation and
widening happen in every run. The measurements use the shipped sizes and run
from ``make measure``.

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
     - A region count reaching zero in the cycle of a widening allocation.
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
   * - ``flush``, ``drain``
     - Flushes under traffic while one agent holds back its CompAcks, and a
       drain under traffic with power-off, a late power-good, the way init
       walk and a narrow rebuild, each followed by the invariant check.
   * - ``mix``, ``reset_traffic``, ``*_atomic``, ``*_io``
     - The same with far atomics and the I/O ports, which are not built yet.
       These are known issues.
   * - ``latency``
     - Accept to ARVALID on an idle slice.

Mutation testing
================

We plant one-line bugs in the RTL to check that the unit tests notice them.
These are deliberate test bugs. The table ``dv/mutants/mutants.tsv`` holds
30 mutants across the units, each with its file and line, old and new text,
kind and the test that must catch it. A mutant is applied only to a copy of
``rtl/`` and ``dv/`` under ``build/mutants/``, never to the product.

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

``make mutants`` runs ``dv/mutants/run.sh`` on the units in ``MUTANT_UNITS``.
Each test first runs on an unchanged copy, because a test that already fails
would kill every mutant. A mutant is killed when a check, an assertion or the
testbench cycle watchdog fails, and survives when the test passes. A build
error or a wall-clock time-out is not counted as a kill. A survivor gets a
new test, or is shown equivalent and waived in ``dv/mutants/waivers.tsv``
with its reason (at most two). Note that the testbenches of the common
library, the region filter and victim selection have no cycle watchdog, so a
mutant that hangs them ends as a time-out.
