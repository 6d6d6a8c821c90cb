Coverage
========

We measure line and branch coverage of the RTL in Verilator, because the
simulator measures none. ``make coverage`` runs every test listed in a
``tests.txt`` under ``dv/`` in Verilator through ``scripts/sim_verilator``,
merges the coverage of the tests that pass and reports it per unit folder of
``rtl/``. The target is 90 % of the lines and 90 % of the branches of the
RTL, every exclusion with a written reason, and every cover property of the
bound checkers hit.

Coverage is not part of CI, and it was not run on the current revision,
whose RTL and tests changed after the run below. That run met both totals and
hits every cover point, but it failed its target because 11 tests that pass
in the simulator failed in Verilator without a line in
``dv/known_issues_verilator.txt``. Seven of them were faults of the
testbench or a checker and pass in both simulators now: a checker whose
attempts Verilator does not cancel at a reset between two gated clock ticks
(``comp_random_1``, ``comp_random_3``), a parity upset that Verilator undoes
at the release of a one-cycle force and two counts that assumed the
simulator's random draws (``xs_mirror_parity``, ``_clean``, ``_age``), a
channel index outside the small build (``pm_xs_retired_small``) and a model
checker that took a sample's coefficient bank one cycle too early
(``top_bank_switch_small``). The other four are listed there with their
causes not traced in full. No full run has passed since, and coverage joins
CI once one does.

Measured figures
----------------

The last ``make coverage`` run, on an earlier revision, with the simulator's
summary of ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 22 12

   * - Unit
     - Lines
     - %
     - Branches
     - %
   * - ``rtl/balance``
     - 490 of 492
     - 99.6
     - 117 of 120
     - 97.5
   * - ``rtl/cfg``
     - 395 of 395
     - 100.0
     - 50 of 50
     - 100.0
   * - ``rtl/dpwm``
     - 279 of 291
     - 95.9
     - 102 of 104
     - 98.1
   * - ``rtl/lib``
     - 50 of 50
     - 100.0
     - 24 of 24
     - 100.0
   * - ``rtl/phase_mgr``
     - 391 of 391
     - 100.0
     - 133 of 134
     - 99.3
   * - ``rtl/protect``
     - 321 of 321
     - 100.0
     - 93 of 96
     - 96.9
   * - ``rtl/redund``
     - 878 of 890
     - 98.7
     - 259 of 266
     - 97.4
   * - ``rtl/scrub``
     - 69 of 78
     - 88.5
     - 28 of 30
     - 93.3
   * - ``rtl/seq``
     - 273 of 275
     - 99.3
     - 95 of 96
     - 99.0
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
     - 3,693 of 3,735
     - 98.9
     - 1,077 of 1,102
     - 97.7

The low figures of ``rtl/scrub`` and ``rtl/telemetry`` are mostly function
arms that end in ``return`` (see below) and counters that saturate. A run
lists the uncovered lines and branches in ``build/coverage/report/report.txt``.

Running it
----------

``make coverage`` works in three steps:

#. Every Verilator model that the test lists need is built, the largest
   first, ``JOBS`` at a time with one compile job each.
#. Every test runs in Verilator, ``JOBS`` at a time, on the model of its
   testbench top.
#. ``scripts/coverage.py`` compares the results with those of the simulator,
   merges the coverage and writes the report.

A test must pass in both simulators. The simulator's results come from
``COVERAGE_SIM_SUMMARY`` when it is given, and otherwise from a run of the
whole list in the simulator ahead of the first step. After ``make test`` the
summary of that run can be passed, so the suite runs once in each simulator::

   make test
   make coverage COVERAGE_SIM_SUMMARY=build/tests/summary.json

One model is built for each testbench top, file list and set of build
options. The ``-G`` parameters and ``+define+`` macros of a test are build
options, and every other argument is a plusarg of the run. A model is built
again only when a file in a folder that its file list reads has changed, or
the build options of the script have. The model builds take most of the
time of a run. A test that finds no model builds it itself, under a lock, so
single tests also run in Verilator::

   python3 scripts/run_tests.py --sim scripts/sim_verilator --build build/ver \
       --jobs 2 --only top_load_step

How it is measured
------------------

``scripts/sim_verilator`` takes the same arguments as the simulator wrapper
(``TOP FILELIST [ARGS...]``) and gives the same exit status: 0 for a pass, 1
for a failed run and 3 when the sources did not build. Each run writes its
own ``coverage.dat``, and a run that writes none fails.

It builds with ``verilator --binary --timing --assert --coverage-line
--coverage-user``, without toggle coverage. The file list is written out with
normalized absolute paths first, so that a configuration file can switch
coverage off in every testbench folder and only ``rtl/`` and the checkers of
``dv/sva`` carry counters. The C++ is compiled at ``-O1`` and the
initialization code at ``-O0``. A file that holds a testbench coroutine of
more than 10,000 lines is compiled at ``-O0`` too, because the compiler takes
minutes over the long test sequence of a unit testbench at ``-O1``.

Verilator places a line point on each block of procedural statements and a
branch point on each arm of an ``if``, a ``case`` or a conditional operator
inside procedural code. A line is covered when a point that spans it is hit
in a passing test. Points are added up over every instance and parameter set
of a module, so a line counts as covered if either build reaches it.
Continuous assignments carry no point, so modules made of them alone
(``tk_dpwm_gate``, ``tk_secded_dec`` and ``tk_sync_voted``) and the packages
are not in the figures.

Verilator counts no hit on a function arm that ends in ``return``, and counts
every call on the function's last ``return`` instead. This shows in
``reciprocal()`` of ``tk_dpwm_offset``, ``walk_next()`` of ``tk_scrub``,
``sat_err()`` of ``tk_vloop_avp`` and the first sample of an average in
``tk_telemetry``. These lines are not excluded, so the figures of those units
are slightly low.

Verilator models two states and starts every variable at 0, and an
asynchronous reset acts only on an edge in simulation. A reset that starts
at 0 would therefore leave the flops behind it unreset until the first clock
edge, where the port checker's ``a_reset_outputs`` would see their start
values. The testbench tops start ``rst_n`` high and force the output flops
of the three copies of each reset synchronizer high until ``rst_n`` falls, so the synchronized reset
falls with an edge in both simulators. A wrong output during reset
fails the assertion at the first clock edge.

The simulator's ``+seed=N`` becomes ``+verilator+seed+N``, and a random start
state (``+random_init=N``) becomes Verilator's random reset with seed N, which
applies to the testbench as well. Verilator's random generator is not the
simulator's, so the random tests draw other numbers there and measure
slightly different figures.

Exclusions
----------

Exclusions are listed in ``dv/coverage_exclusions.txt``, one a line as the
file, a piece of text in quotes and the reason. The text must be found on
exactly one line of the file, and the whole function, task, ``case`` or
``begin`` block that opens on that line is left out, so an exclusion follows
its code when lines move. Only code that cannot run in simulation is
excluded. The three exclusions are functions that build constant reset
codewords and parity masks and run only at elaboration:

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
------------

The cover points are the labelled ``cover property`` statements of the
checkers in ``dv/sva``. The script reads their labels from the sources and
reports each one as hit or missed, so a cover property that no model binds is
reported as missing.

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
-------------

``make coverage`` fails in any of these cases:

* a test passes in the simulator and fails in Verilator, and
  ``dv/known_issues_verilator.txt`` does not list it
* a test ran in only one of the two simulators, or either summary is missing
  or unreadable
* a test passes in Verilator but wrote no coverage file
* an exclusion cannot be read, its text is not found on exactly one line, or
  it matches no coverage point
* a cover point is missing from the coverage data or is never hit
* the total line or branch coverage is below the target

It writes the merged data, a report with the uncovered lines and branches,
and the sources annotated with their counts to ``build/coverage/report/``.
