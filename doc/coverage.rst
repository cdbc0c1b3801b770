Coverage
========

Line, branch and cover point coverage is measured with Verilator on the runs of
``make test``. The unit, mesh and small top-level tests run on models built
with coverage, and each passing run writes its counts. ``make coverage`` then
merges the counts of these runs and checks three targets: 90% of the RTL's
lines, 90% of its branches, and every cover point of the test plan hit at
least once. Only files under ``rtl/`` count. Testbenches, checkers and
Verilator's own library are left out. ``make ci`` runs it after ``make test``
in the same lane, and its checks count in the CI totals.

Each coverage run is also that test's run in ``make test``, so a test that
fails under Verilator fails the test suite, and a run that fails adds nothing
to the figures. The tests that run in the four-state simulator (see the test
plan) write no coverage, and the figures are measured without them.

Running it
----------

You measure coverage with::

   make test
   make coverage

``make coverage`` builds and runs nothing. It reads ``build/tests/results.json``,
which ``make test`` writes, prints a ``PASS`` or ``FAIL`` line for each check
and ends with ``N passed, N failed``. It exits with an error when any check
fails, and it fails when ``make test`` has not run, or ran only some tests
(``TEST_FLAGS`` with test names).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Meaning
   * - ``COVERAGE_PARTS``
     - The parts that ``make test`` builds with coverage and that ``make
       coverage`` measures: ``units`` (every unit manifest), ``mesh``
       (``mesh_small`` and ``mesh_large``), ``top_small`` and ``top_large``
       (the top-level manifests of each build). ``units mesh top_small``
       unless given. Give the same value to both targets.

These are the checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Passes when
   * - ``test_results``
     - Fails alone, when ``make test`` left no results or ran only some tests.
   * - ``runs_<part>``
     - ``make test`` built the part with coverage, every run of the part
       passed or is listed in ``dv/known_failures.txt``, every run of the
       part's manifests has a result, and every passing Verilator run wrote
       its counts.
   * - ``counts_<part>``
     - Every run of the part counted its clock cycles, and no point of any
       instance counted more than 8,192 times the cycles of its run.
   * - ``exclusions``
     - Every entry of ``dv/coverage/exclusions.txt`` names exactly one line
       of the current RTL.
   * - ``line_coverage``
     - The line figure is at least 90%.
   * - ``branch_coverage``
     - The branch figure is at least 90%.
   * - ``cover_<group>``
     - Every cover point of the group is built into a model and hit (see the
       test plan's cover points).

``verilator_coverage`` and ``lcov`` (Debian package ``lcov``) must be on the
path, and a missing one fails the target. ``.ci/run`` installs ``lcov``. The
results go to ``build/coverage``. ``report.txt`` holds the figures of every
file and every cover point, ``annotate`` holds the RTL sources with the count
of each point, where a line marked ``%000000`` was never reached, and
``missed.txt`` lists every line and branch point that no run reached, with its
file, line, kind and arm. ``dv/coverage/run.py --results FILE`` measures the
runs of another run folder.

How it is measured
------------------

The test runner builds each coverage model with ``--coverage`` in a folder of
its own, one for each testbench, file list and build, with the build options
of the test plan's Verilator chapter plus ``--coverage-line`` and
``--coverage-user``. The cover modules of ``dv/coverage/cover.f`` are added to
these builds only, and the top-level model's node and tile core libraries are
built with coverage too. Each run writes ``coverage.dat`` in its run folder,
and its timeout is three times the manifest's, because coverage slows the
model down.

A coverage model has its own main loop (``dv/coverage/fz_coverage_main.cpp``)
in place of Verilator's ``--main``. It writes the counts of every instance
apart, and it writes them before the final blocks run. Verilator's own main
writes them after the final blocks, and the final block of a library's
wrapper deletes the library's model, whose counters the coverage file then
reads from freed memory. Every node counter of the top-level runs read 12 to
35 billion in that way.

The coverage step reads each run's file and holds every point of every
instance against the run's clock cycles. ``dv/coverage/fz_coverage_cycles.sv``
is bound to the core clock of each testbench (both clocks of the
asynchronous FIFO's testbench) and counts its rising edges in a cover point.
The cycles of a run are that count, the larger one where there are two. A
point may count up to 8,192 times the cycles of its run, because one counter
serves every copy of a statement in an instance. These classes of points
count more than once a cycle in honest runs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Class
     - Highest count per cycle
     - Example
   * - Flop blocks in a generate loop, one counter for every copy
     - 4,099
     - ``fz_governor_age.sv`` line 39, 64 x 64 copies
   * - Bodies of ``for`` loops, one count for every pass
     - 1,536
     - ``fz_lz_encoder.sv`` line 140
   * - Latches and combinational blocks, evaluated on both clock edges and
       on inputs driven between edges
     - 6 (clock gate), 2 (arbiter)
     - ``fz_clk_gate.sv`` line 13, ``fz_rr_arb.sv`` line 22

The bound is twice the highest honest figure. A library counter read from
freed memory held 0.75 to 2.2 billion (the merged top-level figures divided by
16 nodes), which the bound catches in every run of the top-level part, whose
runs last 1,466 to 58,231 cycles. In a run of more than 524,288 cycles the
bound passes every value of a 32-bit counter, so such a run is not checked in
effect. Only unit runs are that long (``port_bridge_large`` lasts 1,060,744
cycles).

Verilator places a line point on every block of statements and on every
``case`` item, and a branch point on each arm of every ``if`` and ``?:``,
with the ``else`` arm counted even where the source has none. Each RTL point
then has its instance path replaced by its module name, and the parameter
suffix is taken off, so that every instance of a module in every testbench
adds to one point, and ``verilator_coverage --write`` merges them. A line or
branch is therefore covered when any instance of its module reaches it.

The line figure is that of ``lcov --summary`` on the tracefile that
``verilator_coverage --write-info`` writes, in which a source line counts as
reached when a point on it was reached. A file of instances and plain
assignments holds no point and is not counted, and ``report.txt`` names
such files. The branch figure is the ``branch``
figure of ``verilator_coverage --report summary``. lcov's own branch count is
not used, because the tracefile repeats an arm's point on every line of the
arm.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists the lines that cannot be reached by
design, each with its reason. An entry gives the file, the exact text of the
line without its indentation, and the reason. Every point on that line is
left out of both figures. Because the entry names the text and not the line
number, it follows the line when the file changes. An entry whose text matches
no line, or more than one, fails the ``exclusions`` check. Reachable code is
never excluded. A line that the tests miss but could reach is listed as a hole
in the known issues chapter instead.

CI schedule
-----------

``make ci`` runs four lanes side by side, prints every line of a lane behind
the lane's name, and closes with the wall and processor time of each lane and
the totals of every part. A lane's parts run one after another. The processor
time of a lane is the user and system time of every process it waited for,
which bash's ``times`` reports.

.. list-table::
   :header-rows: 1
   :widths: 14 40 22 24

   * - Lane
     - Parts
     - Jobs on 8 cores and 24 GB
     - Priority
   * - test
     - ``make test``, then ``make coverage``
     - 5 builds or runs, 3 compile jobs in each build
     - normal
   * - formal
     - ``make formal``
     - 2 proofs
     - normal
   * - mutants
     - ``make mutants``
     - 1 mutant
     - normal
   * - lint
     - ``make lint``, then ``make elab``
     - 1 check
     - ``nice -n 5``

Each lane's jobs scale with the cores that ``make`` is given (``nproc``,
which follows ``taskset``) and with the memory in ``/proc/meminfo``, and the
smaller of the two scaled figures is used, with at least one job. On 2 cores
every lane runs one job. The lint lane gives way because it has no time
limit. Each ``CI_*_JOBS`` variable of the Makefile can be set on the command
line to override its share.

The test runner takes the longest items first. The case of the diagnosis
subset is made first, on one job, and the large top-level model is built
beside it. The large model's runs, whose manifests have the longest
timeouts, start as soon as it is built, ahead of the shorter unit builds and
runs.

The large build's Verilator lint peaks at about 6.4 GB. In CI it waits until
8 GB are free (``LINT_LARGE_MEMORY_GB``), for 30 minutes at most, so that it
does not meet the large top-level model's build at its peak.

Results
-------

``make test`` and ``make coverage`` were run on the RTL of commit ``4cb5a2d``
with the runner of commit ``7db5327`` (unit models at ``-O1``, the diagnosis
subset under Verilator), three jobs at a time on an 8-core machine
shared with other jobs. Every run passed except the listed
``top_continuity_heavy_large``, and every check of ``make coverage`` passed
(25 passed, 0 failed).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Units, mesh and small top level
     - Target
   * - Lines
     - 99.1% (5,195 of 5,241)
     - 90%
   * - Branch arms
     - 97.8% (1,690 of 1,728)
     - 90%
   * - Cover point groups
     - 16 of 16 hit
     - every group
   * - Runs with coverage
     - 247 of 264 (17 in the default simulator)
     - every run

The node's files reach 100% of their lines and branch arms, but for 98.5% of
the lines of ``fz_node_mbist_engine.sv``. Most node points are reached by the
node's unit testbench, which builds the node flat. Measured with ``make
coverage COVERAGE_PARTS=top_small`` alone, from the honest counts of the node
library, the top-level runs reach these node figures, where every point read
as reached before the fix.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branch arms
   * - ``fz_node_capture.sv``
     - 90.0% of 20
     - 6 of 6
   * - ``fz_node_ingress.sv``
     - 100% of 64
     - 19 of 20
   * - ``fz_node_mbist_engine.sv``
     - 98.5% of 136
     - 46 of 46
   * - ``fz_node_regs.sv``
     - 98.8% of 83
     - 12 of 12
   * - ``fz_node_shifter.sv``
     - 98.3% of 235
     - 73 of 74
   * - Other node files
     - 100%
     - 100%

In the merged figures ``cover_divisor_2`` now counts 200 hits and
``cover_divisor_16`` 48, against 2,798,014,973,612 and 25,371,146,836 (one run)
before.
