Mutant check
============

The mutant check plants one-line faults in the RTL and runs each against the
test that should catch it. The faults are deliberate test bugs. Each one is
applied to a copy of the sources under ``build/mutants/<row>/`` and never to
the product. The faults live in one table, ``dv/mutants/mutants.tsv``, with one
row per fault.

========  ============================================================
Column    Meaning
========  ============================================================
id        Row name (``M01`` and up), never reused
unit      Unit the line belongs to
kind      ``control`` or ``data``
file      Source file, relative to the repository root
line      Line number in the file at the commit of the draw
old       Text of the line, without its indentation
new       Text of the line with the fault
test      Name of the test manifest that should catch the fault
waiver    Empty, a reason for a waiver, or ``equivalent:`` and a reason
========  ============================================================

Drawing the lines
-----------------

``dv/mutants/draw.py`` draws the lines from the committed RTL of the units
(``fz_port_*``, ``fz_regs*``, ``fz_stream_*``, ``fz_governor*``,
``fz_resp_sink*``, ``fz_repair_dist*``, ``fz_router*``, ``fz_hub*`` and
``fz_node*``). The package, the primitives, checker and bind files are left
out. A line is a candidate when it holds a statement that one of the operators
below can change. Comments, strings, declarations, port lists, assertions and
the blocks that only checkers see are skipped, and so are loop headers and
reset conditions, because a fault there breaks elaboration or every test at
once.

A line is ``control`` when it is a branch condition or a select, or when it
drives a handshake, state, enable or similar signal. Every other line is
``data``. Half of a draw comes from each kind. The script sorts the candidates
of each kind, draws them with ``shuf`` reading a fixed byte stream made from
the seed, and picks the operator of each line from a hash of its place and
text, out of the operators that match it.

=====================  ======================================
Operator               Change
=====================  ======================================
``eq_to_ne``           ``==`` to ``!=``
``ne_to_eq``           ``!=`` to ``==``
``and_to_or``          ``&&`` to ``||``
``or_to_and``          ``||`` to ``&&``
``le_to_lt``           ``<=`` (a comparison) to ``<``
``ge_to_gt``           ``>=`` to ``>``
``lt_to_le``           ``<`` to ``<=``
``gt_to_ge``           ``>`` to ``>=``
``add_to_sub``         binary ``+`` to ``-``
``sub_to_add``         binary ``-`` to ``+``
``bitand_to_or``       binary ``&`` to ``|``
``bitor_to_and``       binary ``|`` to ``&``
``xor_to_or``          binary ``^`` to ``|``
``drop_not``           remove a ``!``
``drop_invert``        remove a ``~``
``one_to_zero``        ``1'b1`` to ``1'b0``
``zero_to_one``        ``1'b0`` to ``1'b1``
``fill_zero_to_one``   ``'0`` to ``'1``
``fill_one_to_zero``   ``'1`` to ``'0``
=====================  ======================================

The 30 rows were drawn once, with seed 1, and the table was committed before
any run. A later draw only adds rows, and the comment lines at the top of the
table record each draw and its commit. A row leaves the table only when its
fault does not build or its line is gone, and the table keeps a comment line
with the reason. M27 left this way because its line moved, and M31 was drawn
in its place with ``--count 1 --kind data --seed 2``.

Running the check
-----------------

``dv/mutants/run.py`` takes every row, or the rows named on its command line.
For each one it extracts ``rtl/`` and ``dv/`` of the current commit into
``build/mutants/<row>/``, puts the new text on the given line and refuses the
row when the old text is not on that line. It removes every other test
manifest from the copy, keeps the first two seeds of the catching test
(``--seeds`` changes this), elaborates the build of that test with slang and
then runs the test through ``dv/run_tests.py``. It takes the simulator command
from ``FZ_SIM_CMD``, so you run it through make, which exports that variable
from ``tools/``. It runs three rows at a time (``-j``).

=============  ===============================================================
Result         Meaning
=============  ===============================================================
killed         A run printed ``RESULT: FAIL`` (a failed check or the cycle
               watchdog) or its log names a failed assertion of the sources
survived       Every run passed
no build       slang refused the mutated design (not a kill)
line gone      The old text is not on the row's line (not a kill)
timeout        A run hit its wall-clock limit (not a kill)
unclassified   A run failed with no check, assertion or watchdog report
=============  ===============================================================

The closing line reads ``N passed, N failed``. Killed rows count as passed.
Every other row counts as failed, except a survivor whose waiver column holds
a reason (at most two rows may) or an ``equivalent:`` entry whose proof passes
again in the same run. The script exits non-zero when anything failed. Give
``--prune`` to remove the rows that did not build or whose line is gone.

``dv/mutants/prove.py`` proves a row equivalent with the Yosys ``equiv``
passes. It reads the module and its mutated copy with ``read_slang`` at the
default parameters and the defines of the catching test's build, matches
their state by name and runs ``equiv_simple`` and ``equiv_induct``. Because
the state is matched, a fault that changes a reset value is never proved by
this script, even when the value is never observed.

Results
-------

The check was run at commit ``48dd4d7`` with ``python3 dv/mutants/run.py``
and the simulator command of the Makefile. The ``mutants`` make target is not
in the Makefile yet. Each row ran its test on the first two seeds only. The
Verilator build of the tests and the further seeds were not run.

===  ===========  =======  ===========================
Row  Unit         Kind     Result
===  ===========  =======  ===========================
M01  stream_ctrl  control  killed
M02  regs         control  survived
M03  hub          control  killed
M04  stream_ctrl  control  survived
M05  hub          control  killed
M06  stream_ctrl  control  killed
M07  regs         control  survived
M08  regs         control  survived
M09  stream_ctrl  control  killed
M10  resp_sink    control  killed
M11  stream_ctrl  control  survived
M12  router       control  killed
M13  node         control  killed
M14  port_bridge  control  killed
M15  resp_sink    control  survived
M16  router       data     survived
M17  stream_ctrl  data     survived
M18  regs         data     killed
M19  port_bridge  data     survived, proved equivalent
M20  governor     data     survived
M21  router       data     survived
M22  governor     data     survived
M23  stream_ctrl  data     killed
M24  port_bridge  data     killed
M25  stream_ctrl  data     killed
M26  port_bridge  data     survived
M28  node         data     killed
M29  router       data     survived, proved equivalent
M30  stream_ctrl  data     survived
M31  hub          data     killed
===  ===========  =======  ===========================

Of the 30 rows, 15 were killed and 15 survived. Two survivors (M19 and M29)
were proved equivalent by ``dv/mutants/prove.py``. No row failed to build,
timed out or was left unclassified, so the run closed with
``15 passed, 13 failed``.

The other 13 survivors are open, and each needs a new test or a proof. M02,
M04, M08, M11 and M16 change behaviour that a directed case can reach (the
LO/HI latch with time between the reads, the VC of bridge packets, the first
word of the tile window, bridge flits while a stream sends, and a multicast
head with exactly enough credit). M07, M15, M17, M20, M22, M26 and M30 change
a reset value that is overwritten before use in the cases the tests run. They
may be equivalent from reset, which the matched-state proof cannot show. M21
changes ``alloc_output_vc`` only while ``alloc_output_valid`` is low, which the
router's output stage ignores, so it needs a proof at the router level.
