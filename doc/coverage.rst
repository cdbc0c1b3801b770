Coverage
========

Line, branch and cover point coverage is measured with Verilator. ``make
coverage`` builds every testbench again with coverage, runs it on the seeds of
its manifests, merges the coverage data of every passing run and checks three
targets: 90% of the RTL's lines, 90% of its branches, and every cover point of
the test plan hit at least once. Only files under ``rtl/`` count. Testbenches,
checkers and Verilator's own library are left out. ``make ci`` runs it beside
the other checks, and its checks count in the CI totals.

These runs are also the test suite's runs under Verilator. Each run must pass
as under the default simulator, so a test that fails only under Verilator
fails the coverage target.

Running it
----------

You run the whole measurement with::

   make coverage

It prints a ``PASS`` or ``FAIL`` line for each check and ends with
``N passed, N failed``. It exits with an error when any check fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Meaning
   * - ``COVERAGE_PARTS``
     - The parts to run: ``units`` (every unit manifest), ``mesh``
       (``mesh_small`` and ``mesh_large``), ``top_small`` and ``top_large``
       (the top-level manifests of each build). Every part runs unless given.
   * - ``COVERAGE_JOBS``
     - Model builds and runs at once, 2 unless given.
   * - ``COVERAGE_BUILD_JOBS``
     - Verilation threads and C++ compile jobs of each model build, 4 unless
       given.
   * - ``COVERAGE_BUILD_WRAPPER``
     - A command that every model build runs under, such as ``nice -n 5``.
       Empty unless given.

All parts go to one run of the test runner, which starts the builds and runs
with the longest manifest timeouts first and queues a model's runs as soon as
its build ends. The large build's top-level model and its long runs therefore
start first, and the unit models fill the other jobs.

These are the checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Passes when
   * - ``runs_<part>``
     - Every run of the part passed or is listed in ``dv/known_failures.txt``,
       and the runner gave a result for each run and its closing totals. A
       build that fails or a run that fails or times out fails the part.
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

``verilator``, ``verilator_coverage`` and ``lcov`` (Debian package ``lcov``)
must be on the path, and a missing one fails the target. ``.ci/run`` installs
``lcov``. The results go to ``build/coverage``. The runs and models are in
``build/coverage/runs``, ``report.txt`` holds the figures of every file and
every cover point, and ``annotate`` holds the RTL sources with the count of
each point, where a line marked ``%000000`` was never reached.
``dv/coverage/run.py --measure-only`` measures the runs already in that folder
again, for example after a change to the exclusions. ``--only NAME ...`` runs
only the named manifests of the chosen parts, for a quick look at the points
that a new test reaches. Such a run misses the other tests' points and cover
points, so its figures do not count. ``missed.txt`` lists every line and
branch point that no run reached, with its file, line, kind and arm.

How it is measured
------------------

The test runner builds each coverage model with ``--coverage`` in a folder of
its own, one for each testbench, file list and build, with the build options
of the test plan's Verilator chapter plus ``--coverage-line`` and
``--coverage-user``. The cover modules of ``dv/coverage/cover.f`` are added to
these builds only, and the top-level model's node and tile core libraries are
built with coverage too.
Each run writes ``coverage.dat`` in its run folder, and its timeout is three
times the manifest's, because coverage slows the model down. Only passing runs
are merged, so a failing run and a listed known failure add nothing.

Verilator places a line point on every block of statements and on every
``case`` item, and a branch point on each arm of every ``if`` and ``?:``,
with the ``else`` arm counted even where the source has none. The data is
merged with ``verilator_coverage --write``. Each RTL point then has its
instance path replaced by its module name, and the parameter suffix is taken
off, so that a second ``verilator_coverage --write`` merges every instance
of a module in every testbench into one point. A line or branch is therefore
covered when any instance of its module reaches it.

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

``make ci`` first writes the case of the diagnosis subset, which both the tests
and the coverage runs read. It then runs four lanes side by side, prints every
line of a lane behind the lane's name and closes with the totals of every
part. A lane's parts run one after another.

.. list-table::
   :header-rows: 1
   :widths: 16 34 16 34

   * - Lane
     - Parts
     - Jobs on 8 cores and 24 GB
     - Priority
   * - coverage
     - ``make coverage``, every part
     - 5 builds or runs, 4 compile jobs in each build
     - ``nice -n 5``
   * - formal
     - ``make formal``
     - 2 proofs
     - normal
   * - test
     - ``make test``, then ``make mutants``
     - 2 runs, then 2 mutants
     - normal
   * - lint
     - ``make lint``, then ``make elab``
     - 2 checks
     - ``nice -n 5``

Each lane's jobs scale with ``nproc`` and with the memory in
``/proc/meminfo``, and the smaller of the two scaled figures is used, with at
least one job. On 2 cores every lane runs one job. The proofs, mutants and
tests keep the normal priority because each of them has a time limit of its
own, which a lower priority could turn into a failure. The coverage runs have
three times their manifests' limits and the lint has none, so those two lanes
give way.

The test runner Verilates a model and then compiles its C++ with make, rather
than through Verilator's ``--build``, so that Verilator's own memory (3.0 GB
for the large top-level coverage model) is free during the compile, which is
the longer step.

The large build's Verilator lint peaks at about 6.4 GB. In CI it waits until
8 GB are free (``LINT_LARGE_MEMORY_GB``), for 30 minutes at most, so that it
does not meet the largest coverage builds and the large-build simulations at
their peaks. The other lint checks go ahead on the lane's second job meanwhile.
Each ``CI_*_JOBS`` variable of the Makefile can be set on the command line to
override its share.

Results
-------

Two measurements were made on the RTL and tests of commit ``94b4988``. The
first ran ``make coverage COVERAGE_PARTS=units`` end to end with the coverage
flow of commit ``a4bff88``. The second added the small build's top-level
manifests, run by the test runner with the same options, and was measured
with ``dv/coverage/run.py --measure-only --parts "units top_small"`` and the
exclusions of commit ``9e7db2d``. Its cover modules still counted from time
0, before the change that counts only after the first reset, so only its
line and branch figures are given here.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - Units
     - Units and small top level
     - Target
   * - Lines
     - 98.9% (5,070 of 5,125)
     - 99.3% (5,133 of 5,171)
     - 90%
   * - Branch arms
     - 97.7% (1,601 of 1,638)
     - 98.6% (1,636 of 1,660)
     - 90%
   * - Cover point groups
     - 16 of 17 hit
     - not counted
     - every group

In the units measurement the ``response_subtype`` group misses a paused
response from the mesh and a write acknowledge at egress, which only the
top-level tests send. The target therefore ended with ``19 passed, 1 failed``.

The file figures of the second measurement follow. Every file not listed is
at 100% for both figures, and ``fz_node.sv`` and ``fz_router_route.sv`` hold
line points only.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branch arms
   * - ``fz_compressor.sv``
     - 98.6% of 74
     - 29 of 30
   * - ``fz_fuse_merge.sv``
     - 100% of 185
     - 75 of 76
   * - ``fz_fuse_prog.sv``
     - 91.7% of 288
     - 71 of 84
   * - ``fz_fuse_walk.sv``
     - 100% of 176
     - 49 of 52
   * - ``fz_fuse_word.sv``
     - 100% of 59
     - 17 of 18
   * - ``fz_governor_weight.sv``
     - 100% of 62
     - 17 of 18
   * - ``fz_node_mbist_engine.sv``
     - 98.5% of 136
     - 46 of 46
   * - ``fz_node_ra_cam.sv``
     - 100% of 242
     - 53 of 54
   * - ``fz_regs.sv``
     - 96.4% of 249
     - 51 of 52
   * - ``fz_stream_ingress.sv``
     - 99.1% of 114
     - 48 of 50
   * - ``fz_stream_stats.sv``
     - 99.2% of 130
     - 38 of 38

The lines that no test reaches are listed in the known issues chapter. The
parts took these times on a machine shared with other jobs, with two jobs at
once.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Part
     - Result
     - Wall time
   * - ``units``
     - 31 models, 169 runs passed
     - 1,603 s in the first measurement, of which the largest builds took
       1,039 s (``tb_node``), 393 s (``tb_router_4x4``), 226 s and 213 s
       (``tb_governor``). The same part took 2,082 s earlier under a heavier
       load.
   * - ``top_small``
     - 61 runs, 59 passed, seeds 3 and 4 of ``top_random_state_small``
       failed as under plain Verilator at the time (since fixed, see the
       known issues)
     - 1,424 s for the model, most of it spent waiting for a build slot
       (Verilation 175 s, C++ 470 s), and 282 s for the runs
   * - ``mesh``
     - not measured, its builds waited for a build slot until they were
       stopped
     - none
   * - merge and report
     - figures, report and annotated sources
     - 3 s to 6 s

These figures are from the flow before the parts were joined into one runner
and before the large build's top-level part was added. No run of every part
together has been made yet, so the figures of a whole run, and whether every
cover point is hit with the top-level parts, are not known.

On the RTL of commit ``507eaeb``, with the governor split into its decrease,
release, timeout, totals and queue modules, a quick check with
``dv/coverage/run.py --parts units --only fz_fifo governor_small`` passed its 8
runs. Every governor file reached 100% of its lines and every branch arm
except the saturated product of ``fz_governor_weight.sv`` (17 of 18), the hole
already listed in the known issues. It took 339 s of wall time and 338 s of
processor time on a loaded machine.

Small top-level part
--------------------

On the RTL of commit ``507eaeb`` the small build's top-level part was run
with ``dv/coverage/run.py --parts top_small --only`` and its 37 manifests
other than ``diag_subset``, three jobs at a time, on a loaded 8-core machine.
``diag_subset`` was left out because its case is written by the synthesis
step of ``make diag-subset``, which was not run. The 8 runs of
``top_random_mix_small`` failed because the runner did not yet put the seed
in their case file name. They were run again on the same model after that
fix, and all 71 runs were then measured with ``--measure-only``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Small top-level part
     - Target
   * - Lines
     - 97.8% (5,164 of 5,279)
     - 90%
   * - Branch arms
     - 96.3% (1,688 of 1,752)
     - 90%
   * - Cover point groups
     - 16 of 17 hit
     - every group
   * - Runs
     - 71 of 71 passed
     - every run

The ``reset_in_packet`` group misses ``cover_reset_ingress_packet`` and
``cover_reset_tap_packet``, a reset inside an ingress packet on ``s_axis`` and
inside a TAP packet at the bridge. No top-level test resets the core in those
two places. The port bridge's unit tests reset it in mid-packet, but the
units part was not measured with this part, so it is not known whether they
hit these two points. The model built in 1,011 s (Verilation 114 s, C++
897 s on 3 jobs, part of the C++ kept from an earlier stopped build) with a
peak of 0.8 GB, and the runs took 2,084 s. The whole part used 2,266 s of
processor time.

These files of the part are below 100% in either figure. The node's files are
counted through its library.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branch arms
   * - ``fz_compressor.sv``
     - 98.6% of 74
     - 28 of 30
   * - ``fz_fuse_merge.sv``
     - 98.9% of 185
     - 73 of 76
   * - ``fz_fuse_prog.sv``
     - 87.5% of 288
     - 67 of 84
   * - ``fz_fuse_regs.sv``
     - 78.8% of 66
     - 15 of 16
   * - ``fz_fuse_walk.sv``
     - 98.3% of 176
     - 47 of 52
   * - ``fz_fuse_word.sv``
     - 100% of 59
     - 17 of 18
   * - ``fz_governor_release.sv``
     - 94.7% of 57
     - 12 of 16
   * - ``fz_governor_totals.sv``
     - 92.6% of 54
     - 28 of 30
   * - ``fz_governor_weight.sv``
     - 100% of 62
     - 17 of 18
   * - ``fz_lz_decoder.sv``
     - 99.0% of 98
     - 27 of 28
   * - ``fz_lz_encoder.sv``
     - 94.8% of 232
     - 41 of 42
   * - ``fz_port_egress.sv``
     - 99.0% of 101
     - 41 of 44
   * - ``fz_port_ingress.sv``
     - 98.3% of 116
     - 24 of 24
   * - ``fz_regs.sv``
     - 94.0% of 281
     - 82 of 92
   * - ``fz_resp_sink.sv``
     - 100% of 87
     - 27 of 28
   * - ``fz_stream_ingress.sv``
     - 96.5% of 115
     - 46 of 50
   * - ``fz_tap_access.sv``
     - 89.7% of 39
     - 9 of 10
   * - ``fz_tap_ctrl.sv``
     - 95.7% of 47
     - 42 of 46
   * - ``fz_tap_inject.sv``
     - 88.0% of 75
     - 23 of 26

Large top-level model
---------------------

The large build's top-level coverage model was built once, with
``dv/coverage/run.py --parts top_large -j 3 --build-jobs 3`` on the RTL of
commit ``ebe9e75``, on an 8-core machine that other jobs loaded to a load
average of about 55. The node and tile core libraries built in 93 s and 80 s.
Verilation of the model took 446 s of processor time and 18 minutes of wall
time, with a peak of 3.05 GB, and wrote 710 C++ files. The host then killed
Verilator, which was waiting for its compile to end, while the machine was
out of memory, after 95 of the 710 files had been compiled. The model was not
run. This led to the separate compile step of the test runner. The plain
model of the same testbench had built in 676 s and 1,311 s on loaded machines
with a peak of 2.7 GB (see the known issues), and its runs took 21 s to 621 s.

CI time
-------

``make ci`` runs the ``units``, ``mesh`` and ``top_small`` parts. The large
build's top-level part is left out of CI, because its model alone takes about
half an hour to build and run and did not fit in memory beside the other CI
parts on a loaded machine. Its modules are those of the small build at the
large parameters, and the large parameters are run by the unit and mesh parts
(``hub_large``, ``governor_large``, ``regs_large``, ``mesh_large`` and the
other ``_large`` unit manifests). Run it with ``make coverage
COVERAGE_PARTS=top_large``.

The lanes take their jobs from the machine's cores and memory, so a machine
with 2 cores runs every lane on one job. The wall time of a whole ``.ci/run``
is given in the README's results table with the commit it was measured on.
In that run (commit 2658661, unloaded 8-core machine) the coverage lane took
3,800 s beside the other three lanes and reached 99.3% of lines and 98.6% of
branch arms.

