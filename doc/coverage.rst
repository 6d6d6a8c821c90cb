Coverage
========

We measure line and branch coverage of the RTL in Verilator, because the
simulator measures none. ``make coverage`` runs every test listed in a
``tests.txt`` under ``dv/`` in Verilator through ``scripts/sim_verilator``,
merges the coverage files of the tests that pass with ``verilator_coverage``,
and prints the figures per unit folder of ``rtl/``. The target is 90 % of the
lines and 90 % of the branches of the RTL, every exclusion with a written
reason, and every cover property of the bound checkers hit.

Coverage is not part of CI yet. Its last full run met both totals but
failed on two tests that passed only in the simulator, and it was on the
RTL before the OV discharge of the protection part, so no full run has met
the target on this revision (see Results).

Running it
----------

``make coverage`` works in three steps:

#. Every Verilator model that the test lists need is built, the largest
   first, ``JOBS`` at a time with one compile job each.
#. Every test runs in Verilator, ``JOBS`` at a time, on the model of its
   testbench top.
#. ``scripts/coverage.py`` compares the results with those of the simulator,
   merges the coverage and writes the report.

A test must pass in both simulators. The results of the simulator come from
``COVERAGE_SIM_SUMMARY`` when it is given (``make test`` writes
``build/tests/summary.json``), and otherwise from a run of the whole list in
the simulator ahead of the first step. CI runs ``make test`` first and passes
its summary, so the suite runs once in each simulator::

   make test
   make coverage COVERAGE_SIM_SUMMARY=build/tests/summary.json

The summary is read only when the report is written. A missing or unreadable
summary fails the target.

One model is built for each testbench top, file list and set of build
options. The ``-G`` parameters and ``+define+`` macros of a test are build
options, and every other argument is a plusarg of the run, so the 600 tests
need 71 models: 25 of the top-level testbench (the two builds and one for
each set of upset paths), 15 of the two-controller testbench and 31 of the
unit testbenches. A model is built again only when a file in a folder that
its file list reads has changed or the build options of the script have. A
test that finds no model builds it itself, under a lock, so that
``run_tests.py`` can also run single tests in Verilator::

   python3 scripts/run_tests.py --sim scripts/sim_verilator --build build/ver \
       --jobs 2 --only top_load_step

Build options
~~~~~~~~~~~~~

``scripts/sim_verilator`` builds with ``verilator --binary --timing --assert
--coverage-line --coverage-user``, without toggle coverage. The file list is
written out with normalized absolute paths first, because Verilator names a
source by the path it was given and the nested lists would otherwise name
RTL files as ``dv/tests/../../rtl/...``. With these paths a configuration
file switches coverage off in every testbench folder, so that only ``rtl/``
and the checkers of ``dv/sva`` (which hold the cover properties) carry
counters.

The C++ is compiled at ``-O1``, and the slow (initialization) code at
``-O0``. Verilator turns every testbench process with a delay or an event
wait into a C++ coroutine, and the test sequence of a unit testbench becomes
one coroutine of 36,000 to 47,000 lines, which takes the compiler minutes at
``-O1``. A file that holds a coroutine of more than 10,000 lines is
therefore compiled at ``-O0`` as well. The top-level testbenches have no
such coroutine, so their models are compiled at ``-O1`` throughout. No
option tunes the code to the build machine.

Run time
~~~~~~~~

The figures below are CPU seconds of single builds and runs with two compile
jobs, on the shared machine at a load average between 12 and 80. We give CPU
time because the other users' load stretched the wall times by two to eight
times. Verilator's own front end takes about 13 s of a top-level build, and
the rest is the C++ compiler. The ``-Os`` build still had counters in the
testbench, which at ``-O1`` cost about 5 s of the build and up to 10 % of a
run.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Build or run (CPU seconds)
     - ``-Os``
     - ``-O1``
     - ``-O0``
     - as built
   * - Top-level model, large build
     - 245
     - 205
     - 113
     - as ``-O1``
   * - DPWM and phase manager unit models
     -
     - 330 together
     -
     - 79 and 74
   * - Transient unit model
     -
     -
     -
     - 52
   * - Two-controller model, large build
     -
     -
     -
     - 265
   * - ``top_startup_large`` (842 us)
     - 4.3
     - 3.1
     - 22.4
     - as ``-O1``
   * - ``top_load_step``
     -
     - 2.7
     - 17.2
     - as ``-O1``
   * - ``top_xs_handover_12a``, ``top_xs_death_12a``
     -
     -
     -
     - 7.2, 17.4
   * - ``dpwm_offsets``
     -
     - 2.7
     -
     - 10.3
   * - ``dpwm_width``
     -
     - 0.4
     -
     - 1.1

``-Os`` is Verilator's default and ``-O0`` makes the top-level tests six to
seven times slower, so ``-O1`` is the best of the three for the design. The
long test sequence at ``-O0`` halves the build of a unit model and makes a
test that spends its time in the testbench slower (``dpwm_offsets``). The 15
transient unit tests take 0.2 s of CPU together.

The builds dominate. A second run of ``make coverage JOBS=3`` on this
revision, at a load average of 4 to 47, built the 15 two-controller models
in 161 to 211 CPU seconds each (2,821 together) and 20 of the 25 top-level
models in 117 to 206 s each (3,416 together), before it was stopped with
36 models left and no test run. The large top-level model took
132 s there, against about 205 in the single build above, which ran with two
compile jobs at a higher load, so the CPU figures of the table are on the
high side. With these figures the 71 models take about 8,500 CPU seconds (25
top-level models at about 170, the two-controller models at 2,821 and 31
unit models at about 50), and the runs about 2,000 (the top-level tests at 3
to 5 s, the two-controller tests at 7 to 17 s and most unit tests at 1 s or
less). On a free machine with 8 cores the Verilator part of ``make
coverage`` should therefore take about 25 minutes. The largest model takes
under 4 minutes alone and is started first. This is an estimate, not a
measured run. Before the models were built ahead of the tests, every test
waited for the build of its model while holding its job, so the first eight
tests, which share one model, kept seven jobs waiting, and the 20 models of
the upset tests were each built when their test came up.

How it is measured
------------------

``scripts/sim_verilator`` takes the same arguments as the simulator wrapper
(``TOP FILELIST [ARGS...]``) and gives the same exit status: 0 for a pass, 1
for a failed run and 3 when the sources did not build. Each run writes its
own ``coverage.dat``, and a run that writes none fails.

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
random reset with seed N. Verilator cannot limit it to module M, so the
testbench also starts from random values. The random tests draw different
numbers in Verilator, since its generator is not the simulator's, and
measure slightly different figures in the two simulators.

Verilator places a line point on each block of procedural statements and a
branch point on each arm of an ``if``, a ``case`` or a conditional operator
inside procedural code. A line is covered when a point that spans it was hit
in a passing test. Points are added up over every instance and parameter set
of a module, so a line counts as covered if either build reached it.
Continuous assignments carry no point, so modules made of them alone
(``tk_dpwm_gate``, ``tk_secded_dec`` and ``tk_sync_voted``) and the packages
of types and constants are not in the figures.

Verilator also counts no hit on a function arm that ends in ``return``, and
counts every call on the function's last ``return`` instead. In
``walk_next()`` of ``tk_scrub``, for example, the ``else`` branch of the last
``if`` counts half the calls while every arm above it counts none. This
shows in ``reciprocal()`` of ``tk_dpwm_offset``, ``walk_next()`` of
``tk_scrub``, ``sat_err()`` of ``tk_vloop_avp`` and the first sample of an
average in ``tk_telemetry``. We have not excluded these lines, so the
figures of those units are slightly low.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage_exclusions.txt``, one a line as the
file, a piece of text in quotes and the reason. The text must be found on
exactly one line of the file, and the whole function, task, ``case`` or
``begin`` block that opens on that line is left out. The exclusions therefore
follow their code when lines are added or removed above it. An exclusion
whose text is no longer found, or found twice, or that covers no coverage
point, fails the target. The three exclusions of today are functions that
build constant reset codewords and parity masks, and run only at
elaboration:

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - File
     - Function
     - Reason
   * - ``rtl/cfg/tk_cfg_regs.sv``
     - ``reset_codeword()``
     - reset codewords of the register store
   * - ``rtl/cfg/tk_cfg_coef.sv``
     - ``reset_codeword()``
     - reset codewords of the coefficient store
   * - ``rtl/lib/tk_secded_enc.sv``
     - ``row_mask()``
     - parity masks of the encoder

Cover points
~~~~~~~~~~~~

The cover points are the labelled ``cover property`` statements of the
checkers in ``dv/sva``. The script reads their labels from the sources and
reports each one as hit or missed, so a cover property that no model binds is
reported as missing rather than left out.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Checker
     - Cover points
   * - ``tk_apb_checker``
     - ``c_wait_state``, ``c_error``
   * - ``tk_cfg_checker``
     - ``c_commit_waited``, ``c_write_held``
   * - ``tk_protect_log_checker``
     - ``c_read_behind_write``, ``c_scrub_dropped``, ``c_overflow``
   * - ``tk_redund_checker``
     - ``c_pulse``
   * - ``tk_telemetry_checker``
     - ``c_clear``

When it fails
~~~~~~~~~~~~~

``make coverage`` fails in any of these cases:

* a test passes in the simulator and fails in Verilator, and
  ``dv/known_issues_verilator.txt`` does not list it
* a test ran in only one of the two simulators, or either summary is missing
* a test passes in Verilator but wrote no coverage file
* an exclusion cannot be read, its text is not found on exactly one line, or
  it matches no coverage point
* a cover point is missing from the coverage data or was never hit
* the total line or branch coverage is below the target

It writes the merged data, a report with the uncovered lines and branches,
and the sources annotated with their counts to ``build/coverage/report/``.

Results
-------

The figures below come from one full run of ``make coverage JOBS=8
COVERAGE_SIM_SUMMARY=build/tests/summary.json`` on the RTL before the OV
discharge,
with the summary of a ``make test`` run of the same RTL (654 passed, 7
listed known issues). It built the 56 models that were not already cached
from an earlier, stopped run and ran the 661 tests in about 38 minutes on
the shared machine, at a load average of 5 to 48 while CI ran beside it.

651 tests passed in Verilator and their coverage was merged, with the three
exclusions of ``dv/coverage_exclusions.txt``. Both totals meet the target and
every cover point of the checkers was hit:

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 22 12

   * - Unit
     - Lines
     - %
     - Branches
     - %
   * - ``rtl/balance``
     - 469 of 471
     - 99.6
     - 109 of 112
     - 97.3
   * - ``rtl/cfg``
     - 394 of 394
     - 100.0
     - 54 of 54
     - 100.0
   * - ``rtl/dpwm``
     - 268 of 282
     - 95.0
     - 94 of 96
     - 97.9
   * - ``rtl/lib``
     - 50 of 50
     - 100.0
     - 24 of 24
     - 100.0
   * - ``rtl/phase_mgr``
     - 398 of 398
     - 100.0
     - 131 of 132
     - 99.2
   * - ``rtl/protect``
     - 319 of 319
     - 100.0
     - 96 of 100
     - 96.0
   * - ``rtl/redund``
     - 773 of 780
     - 99.1
     - 223 of 228
     - 97.8
   * - ``rtl/scrub``
     - 70 of 79
     - 88.6
     - 30 of 32
     - 93.8
   * - ``rtl/seq``
     - 271 of 273
     - 99.3
     - 93 of 94
     - 98.9
   * - ``rtl/telemetry``
     - 114 of 115
     - 99.1
     - 28 of 32
     - 87.5
   * - ``rtl/transient``
     - 130 of 132
     - 98.5
     - 42 of 42
     - 100.0
   * - ``rtl/vloop``
     - 303 of 305
     - 99.3
     - 106 of 108
     - 98.1
   * - Total
     - 3,559 of 3,598
     - 98.9
     - 1,030 of 1,054
     - 97.7

The target still failed, because two tests that pass in the simulator failed
in Verilator, where the random draws differ: ``top_ov_skip`` and
``top_xs_random_1``. Both were listed in ``dv/known_issues_verilator.txt``
with their causes after the run. The seven
handover tests of ``dv/known_issues.txt`` fail in both simulators, and
``top_random_s3`` was already listed. The low figures of ``rtl/scrub`` and
``rtl/telemetry`` are mostly function arms that end in ``return`` (see above)
and counters that saturate. The uncovered lines and branches are listed in
``build/coverage/report/report.txt`` of a run.

Since then the OV discharge changed protection, the DPWM's OV hold and the
sequencer's PREBIAS exit, and ``top_ov_skip`` passes in Verilator as well
(its output no longer parks above the OV threshold), so it is no longer
listed. ``top_xs_random_1`` is still listed. ``top_random_s3`` stays listed
with a new cause (its draw leaves the ±1 % band by 1.1 mV in Verilator), and
the new ``top_random_uv_margin`` fails in both simulators and is listed in
``dv/known_issues.txt``. The figures above are therefore not those of this
revision.

Coverage is therefore still not in CI. A run of ``make coverage JOBS=6`` on
this revision was not completed: on the shared machine, at a load average of
60 to 130, one two-controller model took 1,155 s of wall time for 159 s of
CPU, so the 71 models alone would have taken hours, and the build was
stopped. It is to go into ``.ci/run`` after ``make test``, with
``COVERAGE_SIM_SUMMARY=build/tests/summary.json``, once a full run on the
revision has met the target. From the CPU figures above the Verilator part
should take about 25 minutes on a free machine with 8 cores, which with the
rest of CI stays within its 90 minutes, but this has not been measured.
