Coverage
========

We measure line and branch coverage of the RTL in Verilator, because the
simulator measures none. ``make coverage`` runs every test listed in a
``tests.txt`` under ``dv/`` twice, first in the simulator and then in
Verilator through ``scripts/sim_verilator``. The coverage files of the tests
that pass in Verilator are merged with ``verilator_coverage``, and the
figures are printed per unit folder of ``rtl/``. The target is 90 % of the
lines and 90 % of the branches of the RTL, every exclusion with a written
reason, and every cover point of the test plan hit.

``make coverage COVERAGE_SIM_SUMMARY=build/tests/summary.json`` takes the
results of a finished ``make test`` instead of running the suite in the
simulator a second time. Without the variable ``make coverage`` runs both
simulators itself.

Coverage is not part of CI yet. Its last full run (below) missed the branch
target, its Verilator part took 78 minutes on a loaded machine, and it has
not been run on this revision since the testbench fixes that make every
test pass in Verilator, so we keep it out of CI until a run on the current
tree meets the target.

How it is measured
------------------

``scripts/sim_verilator`` takes the same arguments as the simulator wrapper
(``TOP FILELIST [ARGS...]``) and gives the same exit status: 0 for a pass, 1
for a failed run and 3 when the sources did not build. It builds with
``verilator --binary --timing --assert --coverage-line --coverage-user``,
without toggle coverage. The ``-G`` parameters and ``+define+`` macros of a
test are build options, and every other argument is a plusarg of the run.
One model is built for each testbench top, file list and set of build
options, and every test that shares them runs the same binary. The model is
built again only when a file in a folder that the file list reads has
changed. Each run writes its own ``coverage.dat``.

Verilator models two states and starts every variable at 0 (or at random
for a random start state), where the simulator starts it at X. An
asynchronous reset only acts on an edge in simulation, so where a reset
signal starts at 0 the flops behind it are not reset until the first clock
edge, and the port checker's ``a_reset_outputs`` sees their start values (for
example ``xs_tx`` at 0). This is a difference of the models, not of the chip,
whose reset acts on the level. The testbench tops therefore start ``rst_n``
high and force the output flop of each reset synchronizer of the top high
until ``rst_n`` falls, before the first clock edge. The synchronized reset
then falls as well, and every flop behind it is reset by that edge in both
simulators. A wrong output during reset still fails the assertion at the
first clock edge in both.

The simulator's ``+seed=N`` becomes ``+verilator+seed+N``. A random start
state (``+random_init=N`` with ``+random_init_scope=M``) becomes Verilator's
random reset with seed N. Every other run of the top-level testbenches
starts all variables at 1, because the reset synchronizer of the top shows no
falling edge when it starts at 0, and the flops behind it would then keep
their start values up to the first clock edge. The simulator starts them at
X, and X to 0 is a falling edge. The unit testbenches start at 0, because a
start at 1 gives the clock gate's testbench an edge of its gated clock at
time 0. Note that Verilator cannot limit it to module M, so
the testbench also starts from random values.

Verilator places a line point on each block of procedural statements and a
branch point on each arm of an ``if``, a ``case`` or a conditional operator
inside procedural code. A line is covered when a point that spans it was hit
in a passing test. Points are added up over every instance and parameter set
of a module, so a line counts as covered if either build reached it.
Continuous assignments carry no point, so modules made of them alone
(``tk_dpwm_gate``, ``tk_secded_dec`` and ``tk_sync_voted``) and the packages
of types and constants are not in the figures.

Verilator also counts no hit on a function arm that ends in ``return``, even
where the line above it counts every call. This shows in ``reciprocal()`` of
``tk_dpwm_offset`` and ``walk_next()`` of ``tk_scrub``. We have not excluded
these lines, so the figures of ``rtl/dpwm`` and ``rtl/scrub`` are slightly
low.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one range of lines
with its reason on each line. The three functions listed there build
constant reset codewords and parity masks, and run only at elaboration.

``make coverage`` fails in any of these cases:

* a test passes in the simulator and fails in Verilator, and
  ``dv/known_issues_verilator.txt`` does not list it
* a test passes in Verilator but wrote no coverage file
* an exclusion matches no coverage point
* a cover point was never hit
* the total line or branch coverage is below the target

It writes the merged data, a report with the uncovered lines and branches,
and the sources annotated with their counts to ``build/coverage/report/``.

Results
-------

A run of the CI script from a fresh clone of an earlier revision, on a tree that
still started every Verilator testbench at 1, measured 92.4 % of the lines
(3,216 of 3,480) and 89.8 % of the branches (916 of 1,020), so ``make
coverage`` failed on the branch target. Every cover point was hit. The
figures of ``rtl/redund`` (70.2 % and 65.2 %) are low because 79 tests of
the cross-strap unit failed in Verilator in that run and their coverage is
missing: every ``xs_core_*`` and two-controller ``top_xs_*`` test failed at
time 0 on its check of a single ``drive_oe``, and no ``xs_link_*`` test
built, because its file list did not read ``tk_pkg`` ahead of the
cross-strap sources. The unit testbenches now start at 0 and the file list
reads the package, and ``lib_clk_gate``, ``xs_core_holdoff`` and
``xs_link_crc`` then pass in Verilator. The two-controller top still starts
at 1 in that run and at 0 now, and has not been run in Verilator since.
The coverage run was not repeated on this revision, so coverage stays out
of CI, and the other units' figures of that run are close to the older ones
below. Since that run the testbench tops give Verilator a real reset edge
(see How it is measured), and a separate run of the whole list in
Verilator on an earlier revision of this work passed every test that passed
in the simulator except ``top_random_s3``; that run wrote no merged report.


The figures below were measured by ``make coverage`` on the whole test list
of 283 tests, with the three exclusions of ``dv/coverage_exclusions.txt``.
The run used a copy of the tree taken before the last changes to current
balance, the DPWM channel start, the voltage-loop operand selects and the
phase-manager reference test were made. In the older run all 270 tests that passed in Verilator were merged. Both totals meet the
target, and every cover point was hit.

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 22 12

   * - Unit
     - Lines
     - %
     - Branches
     - %
   * - ``rtl/balance``
     - 219 of 221
     - 99.1
     - 53 of 54
     - 98.1
   * - ``rtl/cfg``
     - 344 of 344
     - 100.0
     - 52 of 52
     - 100.0
   * - ``rtl/dpwm``
     - 214 of 228
     - 93.9
     - 72 of 74
     - 97.3
   * - ``rtl/lib``
     - 50 of 50
     - 100.0
     - 24 of 24
     - 100.0
   * - ``rtl/phase_mgr``
     - 347 of 347
     - 100.0
     - 127 of 128
     - 99.2
   * - ``rtl/protect``
     - 278 of 278
     - 100.0
     - 96 of 100
     - 96.0
   * - ``rtl/scrub``
     - 70 of 79
     - 88.6
     - 30 of 32
     - 93.8
   * - ``rtl/seq``
     - 154 of 156
     - 98.7
     - 62 of 62
     - 100.0
   * - ``rtl/telemetry``
     - 91 of 92
     - 98.9
     - 22 of 26
     - 84.6
   * - ``rtl/top``
     - 5 of 5
     - 100.0
     - 2 of 2
     - 100.0
   * - ``rtl/transient``
     - 83 of 89
     - 93.3
     - 31 of 32
     - 96.9
   * - ``rtl/vloop``
     - 246 of 248
     - 99.2
     - 82 of 84
     - 97.6
   * - Total
     - 2101 of 2137
     - 98.3
     - 653 of 670
     - 97.5

Note that these are lines and branches of procedural code only. The
continuous assignments, which carry much of the datapath, are not measured.

The eight cover properties of the bound checkers were all hit:
``c_wait_state`` and ``c_error`` of ``tk_apb_checker``, ``c_commit_waited``
and ``c_write_held`` of ``tk_cfg_checker``, ``c_read_behind_write``,
``c_scrub_dropped`` and ``c_overflow`` of ``tk_protect_log_checker``, and
``c_clear`` of ``tk_telemetry_checker``.

What was run
~~~~~~~~~~~~

Every test ran in both simulators. Of the 283 tests, 270 passed in both.
Twelve failed in both: ten ``pm_ref_*`` tests of the phase manager against
its reference model, ``top_prebias_high`` and ``top_swap_share_48a_ch4``. All but ``pm_ref_decisions_large_1`` and
``pm_ref_decisions_small_2`` were listed in ``dv/known_issues.txt`` when the
figures were measured. Their coverage is not in the figures.

In that run one test passed in the simulator and failed in Verilator.
In ``top_startup_random_init`` the reset synchronizer of the top started at
0, so no falling edge of the synchronized reset was seen, the flops behind
it kept their random values until the first clock edge, and
``a_reset_outputs`` failed at 6 ns. With ``--x-initial-edge`` the same
assertion failed at time 0 instead, and ``cfg_random_2`` failed as well, so
that option is not used. The testbench now gives the synchronized reset its
falling edge (see above), and the test passes in Verilator.

The random tests draw different numbers in Verilator, since its generator
is not the simulator's. The top-level random tests and the tests with ADC
noise therefore measure slightly different figures in the two simulators
(for example 24.76 mV against 24.79 mV of release overshoot in
``top_load_step``), and all of them pass in both.

Uncovered logic
~~~~~~~~~~~~~~~

The largest regions left are listed below, with line numbers of the
measured sources.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - File
     - Lines
     - Logic
   * - ``rtl/dpwm/tk_dpwm_offset.sv``
     - 57 to 64
     - arms of ``reciprocal()``, counted as zero by Verilator (see above)
   * - ``rtl/scrub/tk_scrub.sv``
     - 74 to 83
     - arms of ``walk_next()``, counted as zero by Verilator (see above)
   * - ``rtl/dpwm/tk_dpwm_offset.sv``
     - 74 to 75
     - an active count above the build's channel count, limited to it
   * - ``rtl/dpwm/tk_dpwm_offset.sv``
     - 130 to 131
     - the default arm of the offset sequencer, which no legal state reaches
   * - ``rtl/dpwm/tk_dpwm_guard.sv``
     - 64 to 65
     - a high channel whose minimum on-time is done and no dead time is
       pending, which then follows the channel's request
   * - ``rtl/transient/tk_transient.sv``
     - 188 to 189
     - handback with ``rearm_samples`` of 0, straight back to idle
   * - ``rtl/transient/tk_transient.sv``
     - 199 to 200
     - loss of ``active`` while the detector rearms
   * - ``rtl/transient/tk_transient.sv``
     - 209 to 210
     - the default arm of the state machine
   * - ``rtl/balance/tk_balance.sv``
     - 364 to 365
     - saturation of a per-phase average above the largest current code
   * - ``rtl/seq/tk_seq.sv``
     - 227 to 228
     - a pre-biased output measured below 0 mV, limited to 0
   * - ``rtl/vloop/tk_vloop_avp.sv``
     - 23 and 26
     - saturation of the load-line error in ``sat_err()``, where each arm
       ends in ``return``
   * - ``rtl/telemetry/tk_telemetry.sv``
     - 162
     - the first sample of an average, which also ends in ``return``

The uncovered branches outside these regions are single arms of
conditional operators and counters that saturate: the OV count and the retry
count of ``tk_protect`` (lines 262 and 277), the clear timer of
``tk_protect`` at its limit (line 329), the log's read pointer in
``tk_protect_log`` (line 66), ``tk_dpwm_guard`` line 75,
``tk_dpwm_master`` line 76, ``tk_phase_mgr`` line 683, ``count_up()`` of
``tk_scrub`` at its limit (line 89), and four arms of ``tk_telemetry``
(lines 137, 147, 161 and 203). The full list is in
``build/coverage/report/report.txt``.
