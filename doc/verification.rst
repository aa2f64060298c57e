Verification
============

The design is checked by self-checking tests that compare it with one
transaction-level reference model in C, written from the specification. The
SystemVerilog testbench drives the top level from a trace synthesizer and a
list of host operations per scenario, and compares every trigger, link frame,
record, register read and the interrupt with the model over DPI.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make model-test``
     - Known-answer checks of the reference model (CRC-8, NCO table, IQ
       correction, discriminator, early decision and short end-to-end cases)
   * - ``make nco-test``
     - NCO bit-exact against an independent NumPy model, and the spur level
       measured with a NumPy FFT
   * - ``make tb-test``
     - Top-level scenarios on fixed seeds, from random initial state, with the
       bound checkers' assertions on

Mutants
-------

The table ``dv/mutants/mutants.tsv`` lists 30 one-line faults. These are
deliberate test bugs: each is applied only to a copy of the repository and
never to the product. The lines were drawn once with ``shuf`` by
``scripts/mutants.py draw``, 15 in control logic and 15 in the arithmetic
datapath, and each fault was taken from a fixed list of operators. Each row
names the test that must catch it. ``scripts/mutants.py run`` applies each
selected row to a copy, rebuilds the testbench at a reduced size and runs that
test. Only a failure of the test, or the testbench's cycle watchdog, counts as
a kill. A build error or a wall-clock time-out does not. Rows marked ``yes`` in
the ``ci`` column run in CI.

Top-level scenarios
-------------------

Each scenario of ``make tb-test`` is a named list of host operations and
stimulus settings in ``dv/stim/``. The scenarios cover ordinary operation
(``one_tone``, ``eight_tones``, ``feedback``), the corner cases of the
requirements (``cable_delay``, ``early_first_cycle``, ``result_timeout``,
``swap_mid_shot``, ``band_edge``, ``gap_final_cycle``), one scenario per review
finding (see the review table), the targets (``feedback_latency``,
``early_latency``, ``accuracy_low``, ``accuracy_mid``, ``accuracy_high``), the
link, capture and fault mix, and directed cases that close gaps found by
mutation and coverage. ``make tb-test-ends`` runs the suite, without the three
accuracy runs, on NUM_TONES 1, MAX_WINDOW 64 and 512 and NUM_PEERS 0.

Coverage
--------

``make coverage`` builds the top-level testbench with Verilator line, branch
and user coverage into ``build/coverage/``, runs every top-level scenario of
the default build as a separate process, eight at a time, and merges the data
with ``verilator_coverage``. ``dv/coverage/report.py`` then reports the lines
and branches of each RTL file in ``rtl/eqr.f`` and in total. The testbench and
the bound checkers under ``rtl/sva/`` are not counted. A line or branch is
counted once over all instances of its module, and a line is covered only when
every block that Verilator places on it has run.

The target fails when any of the following holds:

* the total is below 90% of lines or of branches (files below 90% are listed
  to point at the gaps);
* a cover property in the bound checkers is never hit;
* a scenario fails or leaves no coverage data, or the data cannot be read;
* an exclusion no longer matches its code, matches no point, or was executed.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, with the
file, the line or range (and the branch arm when only one arm is excluded), the
text expected on the first line, and the reason. Only code that the default
build cannot reach is excluded. Note that Verilator does not count the arms of
an ``if`` in a function when those arms end in ``return``, so functions are
written with a result variable and a single ``return``.

Proofs
------

``make formal`` runs the SymbiYosys proofs in ``formal/`` at NUM_TONES 2,
MAX_WINDOW 64 and NUM_PEERS 1, each with a limit of 360 s. A proof that errors,
times out or stays undecided is a failure.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Engine
     - Result
   * - ``link_rxq``
     - receive queue order, no loss or duplicate, marks after CRC and overflow
       drops, a good frame at the head 2 cycles after the port
     - smtbmc yices, k-induction
     - unbounded, passes
   * - ``seq_results``
     - a WAIT is clean only on a result with its own full shot id written after
       the latest MEASURE; a slot of another id reports LOST
     - abc pdr
     - unbounded, passes
   * - ``seq_wait``
     - a WAIT never waits past its timeout, a result at the timeout wins, the
       timeout path executes exactly t + 2 cycles after the WAIT started
     - smtbmc yices, k-induction
     - unbounded, passes
   * - ``stream_records``
     - one record per enabled tone per armed shot, in shot and tone order,
       null records with their cause, each IQ beat from its own result, the
       shot reported done after its last beat, and no record held back more
       than 2 cycles once its result or null window is in
     - smtbmc bitwuzla, bounded
     - bounded at depth 11, passes. One shot of both tones needs 9 steps from
       reset to its ``shot_done`` (``stream_records_reach``), and the two
       further steps allow a late result, a null window or the next shot. The
       first shot id is all ones, so the second shot crosses the wrap to zero.
       A full shot queue and the wrap of the queue pointers are beyond this
       depth and are checked in simulation only.
   * - ``stream_records_reach``
     - a shot of both tones reaches ``shot_done`` within 9 steps of reset, so
       that the depth of ``stream_records`` holds a whole shot
     - smtbmc bitwuzla, cover
     - cover reached in step 8, passes

Each proved property is also written as concurrent SVA in the unit's bound
checker, so it runs in every simulation.

Mutant results
--------------

All 30 rows were run with ``scripts/mutants.py run`` at NUM_TONES 2,
MAX_WINDOW 64 and NUM_PEERS 1. 20 were killed by the test first named in their
row. Of the ten that survived, seven (M05, M06, M11, M13, M14, M21 and M28) were
killed by scenarios written or chosen for them, which now stand in their rows.
The remaining three are handled as follows.

.. list-table::
   :header-rows: 1

   * - Row
     - Outcome
     - Reason
   * - M17
     - proved equivalent (``scripts/mutants.py equiv --id M17 --top
       eqr_acq_front``)
     - The clamp returns the lower limit either way when the value equals it.
   * - M07
     - waived
     - The fault leaves the program memory fetch running for one cycle after
       an abort. The sequencer has left the running state by then, and START
       reloads the fetch address and clears the instruction register, so no
       port sees the difference.
   * - M08
     - waived
     - The fault keeps the stored end of the previous window across a timebase
       jump inside the front. The sequencer flushes the front two cycles after
       every jump, and the flush recomputes the stored end from the windows
       that survive, so the block never acts on the stale end.

Rows marked ``yes`` in the ``ci`` column are the killed rows, and ``make
mutants`` runs them in CI.
