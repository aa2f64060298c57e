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
