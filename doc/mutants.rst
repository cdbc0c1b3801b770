Mutant check
============

The mutant check plants one-line faults in the RTL and runs each against the
test that should catch it. The faults are deliberate test bugs. Each one is
applied to a copy of the sources under ``build/mutants/<row>/`` and never to
the product. The faults live in one table, ``dv/mutants/mutants.tsv``, with one
row per fault.

=========  ============================================================
Column     Meaning
=========  ============================================================
id         Row name (``M01`` and up), never reused
unit       Unit the line belongs to
kind       ``control`` or ``data``
file       Source file, relative to the repository root
line       Line number in the file at the commit of the draw
old        Text of the line, without its indentation
new        Text of the line with the fault
test       Name of the test manifest that should catch the fault
seed       Seed of that manifest on which the fault is run
simulator  ``default`` (the four-state simulator) or ``verilator``
waiver     Empty, a reason for a waiver, or ``equivalent:`` and a reason
=========  ============================================================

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

``--units`` limits a draw to the named units. Four rows each were drawn for
the governor and node (seed 3), the MBIST engine and redundancy analysis
(seed 4), the compressor and programmer (seed 5), the fuse reader (seed 6) and
the TAP (seed 7), as M32 to M51. M13 and M28 left the table when the node's
shifter was rewritten and M15 when the response sink's done words changed,
and M52, M53 (node) and M54 (response sink) were drawn in their place with
seeds 8 to 10.
M12, M16, M20 and M22 left when the router's multicast unit and the
governor's weight unit were rewritten, and M55 to M58 were drawn for the router
and governor with seeds 11 to 13. M01 and M02 left when stream intake started
holding a data packet behind its own OPEN and the register file began to
decode in the setup phase, and M59 (stream control) and M60 (register file)
were drawn in their place with seeds 14 and 15. ``dv/mutants/run.py M59 M60``
at commit ``12ccc2d`` killed both with their unit tests (``stream_ctrl`` and
``regs_large``).

Running the check
-----------------

``dv/mutants/run.py`` takes every row, or the rows named on its command line.
It extracts ``rtl/`` and ``dv/`` of the current commit once into
``build/mutants/source/``, and every row then gets a copy of only the files
that its catching test reads, in ``build/mutants/<row>/``. These are all of
``rtl/``, the folders of ``dv/`` that hold a file of the test's file list, the
case files named in the manifest's arguments and the test runner. The script
puts the new text on the row's line and refuses the row when the old text is
not on that line. A line that moved is followed when its old text stands once
in the file.

The mutated copy is then elaborated with slang at the test's own top and file
list, with the defines of its build, so that a fault that does not build is
never counted as a kill. slang reads every file with a time unit of 1 ns and
accepts a name used before its declaration, as the simulators do. slang
refuses the unmutated ``tb_fuse_reader``, whose module header holds a package
import and no port list. For such a test the check elaborates the test's RTL
files instead, with every module that nothing instantiates as a top. The
unmutated copy is elaborated only when the mutated one fails, to tell the two
cases apart, and a row whose files slang refuses both ways fails.

The catching test runs through ``dv/run_tests.py`` of the copy, on the row's
seed alone and on the row's simulator. ``default`` is the four-state simulator
of ``FZ_SIM_CMD``, which make exports from ``tools/``, so you run the script
through make. ``verilator`` builds a Verilator model of the copy before the
run. The script runs three rows at a time (``-j``).

A row that has an entry in ``RESET_LEVELS`` or an ``equivalent:`` waiver is
proved first, as described below, and its test runs only when the proof does
not pass. A fault that is proved equivalent cannot fail a test, so its test
run would not change the row's result.

=============  ===============================================================
Result         Meaning
=============  ===============================================================
killed         A run printed ``RESULT: FAIL`` (a failed check or the cycle
               watchdog) or its log names a failed assertion of the sources
survived       Every run passed
proved         The row's proof passed, see below
no build       slang refused the mutated design (not a kill)
line gone      The old text is not on the row's line (not a kill)
timeout        A run hit its wall-clock limit (not a kill)
unclassified   A run failed with no check, assertion or watchdog report
=============  ===============================================================

The closing line reads ``N passed, N failed``. Killed rows count as passed.
A proved row counts as neither. Every other row counts as failed, except a
survivor whose waiver column holds a reason (at most two rows may). The script
exits non-zero when anything failed.

Survivors that are still open are listed in ``dv/known_failures.txt`` as
``mutant:<row>`` with a reason. The script prints such a row as known and does
not count it as failed, and it reports a listed row that was killed. Only a
survivor can be known: a row that does not build, times out or is unclassified
still fails.

Each result line gives the row's wall time and the processor time of its
steps (copy, elaboration, test and proof), counted over the tools and every
process they wait for. The line before the closing line sums them for the run.

=====================  =====================================================
Option                 Effect
=====================  =====================================================
``-j N``               rows run at once (default 3)
``--seeds N``          run the first N seeds of the manifest, or every seed
                       with ``all``, instead of the row's seed
``--simulator S``      run every row on ``default`` or ``verilator``
``--record-seeds``     write the first killing seed of each killed row into
                       the seed column
``--prune``            remove the rows that did not build or whose line is
                       gone, with a comment line giving the reason
``--budget S``         wall-clock limit of one row in seconds (default 1200)
``--out DIR``          folder of the copies (default ``build/mutants``)
=====================  =====================================================

``make mutants`` runs the script and logs to ``build/checks/mutants.log``.
Its totals are counted in ``make ci``.

Choosing the seed and simulator
-------------------------------

A killed row runs on one seed of its test's manifest that kills it. Where
several seeds kill it, the first one is kept unless another costs at least a
quarter less processor time. A proved row names the manifest's first seed,
which its test runs on only when the proof fails. The waived row M44 runs on
the first seed of its manifest, on which it survives. A new row from ``draw.py`` takes the
first seed and the default simulator. When its first seed does not kill it,
run it with ``--seeds all --record-seeds`` to find and record a seed that does.

The simulator of a row is the one that took less processor time for the row
on its seed, copy and elaboration included. A row whose kill depends on
four-state values (an X that a check or assertion sees) keeps the default
simulator.

Proving survivors equivalent
----------------------------

``dv/mutants/prove.py`` proves a row equivalent in one of two ways. A fault
that leaves the reset state alone is proved with the Yosys ``equiv`` passes.
The script reads the module and its mutated copy with ``read_slang`` at the
default parameters and the defines of the catching test's build, matches their
state by name and runs ``equiv_simple`` and ``equiv_induct``. M19 and M29 are
proved this way.

Every other proved row is proved from reset, in one or more steps that the
table ``RESET_LEVELS`` at the top of the script lists. A step elaborates the
original and the mutated sources of one module in the small build, starts
every flop at its reset value and builds a Yosys ``miter -equiv`` of the two
copies with shared inputs, reset included, so a reset in mid-traffic is
covered. The miter asserts that every output bit is equal in every cycle.
Flops without a reset start at zero in both copies, undefined constants are
zero in both, and the clock gate is held open in both, because the proof has
one clock. A step passes only when its engine reports a proof within 900 s,
the limit of the mutant runner. A counterexample, an undecided answer or a
time-out fails the step.

The asynchronous resets are mapped to synchronous ones before the miter is
built (``dv/mutants/equiv/sync_reset_map.v``), so a low reset loads the reset
values at the next clock edge. The default model of the formal tools instead
forces each flop's output to its reset value while the reset is low, and an
induction step could then start from any state hidden behind that reset.
Both models give the same outputs from the first cycle after the reset.
Every output bit is compared, because no undefined bit is left in either copy
when the miter is built.

=====================  ==========================================================
Option of a step       Effect
=====================  ==========================================================
engine ``pdr``         ABC's property directed reachability, the default
engine ``induction``   k-induction with Yices at the step's depth
engine ``dprove``      ABC's sequential equivalence flow on an AIGER miter
exposed                every flop is made an output and compared too, which
                       makes the claim close to inductive
qualified output       the output is compared only while a condition holds
ignored input          the second copy reads a free value of its own on that
                       input while a condition is false
environment            both copies see an input only while a condition holds
invariant              a condition on the original that the proof must show
                       in every cycle, and that the engine may then use
reader step            both copies are unchanged, so only the ignored inputs
                       differ
assertion step         the immediate assertions of a wrapper from
                       ``dv/mutants/equiv/`` are proved on the original
multiclock             every clock is a free input (``multiclock on``)
reduced                both copies are built with ``FZ_PROOF``, the proof
                       configuration of the package (2 x 2 mesh, 4 streams)
parameters             module parameters of the step, such as ``WINDOW``
RAM cut                both copies read the same free data from the named RAM
                       instances, and the proof compares what each RAM would
                       act on instead: enable and write always, the address
                       while enabled and the write data while writing
cone                   only the watched wires of the module are compared, fed
                       by its cut wires as inputs, and the rest of the module
                       is removed
=====================  ==========================================================

A qualified output stands for a field that its interface leaves undefined
while its valid is low, such as a request's address while the request is not
valid. The fault may change the field then, so the proof compares it only
while the valid is high. A reader step follows, at the one module that reads
the field, and shows that the reader's outputs and flops do not depend on the
field while the valid is low. Together the two steps show that the fault does
not reach the parent. Which module reads a field was found by reading the
parent's connections, and the script names it in the step.

A cone step proves the glue logic between two modules inside a parent that
is too large for a miter. The wires between the glue and its neighbours are
cut, so they become inputs of the step, and the wires it drives are watched.
Each cut input may be ignored under the condition that a step at the
neighbour proves, and each watched output is qualified by the condition that
the next step takes as given.

An environment condition stands for a property of a neighbour, and an
assertion step proves that property on the neighbour. M47 uses both: the
merge is proved with the decoder's valid held low until the merge's first
start, and ``fz_lz_decoder_idle`` proves that the decoder raises no valid
before its first start.

A qualified flop of an exposed step only adds a claim. The ports are compared
in every cycle whatever the condition, so a wrong condition makes the proof
fail and never hides a difference. A counterexample of a step that is not
qualified means that the fault is visible at that module's ports.

You run the proofs of some rows with::

   python3 dv/mutants/prove.py M20 M53

and try a step at another module with ``--top``, ``--build``, ``--engine``,
``--qualify``, ``--ignore``, ``--reader``, ``--expose`` and ``--multiclock``.
Each step leaves its files in ``build/mutants/proofs/<row>_<module>/``.

The mutant runner proves every row that has an entry in ``RESET_LEVELS`` or
an ``equivalent:`` waiver in the row's job, so the proofs share the ``-j``
jobs with the tests. The proofs of one run share one copy of the unmutated
RTL. Steps with the same module and elaboration options (build, parameters,
``FZ_PROOF``, cut and watched wires, cone and exposed flops) elaborate the
unmutated module once per run, because the qualified outputs, ignored inputs
and invariants change only the wrapper. A reader step compares the unmutated
module with itself, so its second copy is the first one renamed. Nothing is
kept from one run to the next.
The steps tried for rows that are not proved yet are kept in
``OPEN_LEVELS``. The runner skips them, and ``prove.py`` runs them when you
name their rows. A proved row is listed with the waived rows and counts as
neither passed nor failed. A row whose proof fails, is undecided or does not
run then runs its test, and counts as failed when the test does not kill it,
unless it is listed in ``dv/known_failures.txt``.

Results
-------

The ten survivors of the last check and the two waived rows were worked at
commit ``1eebed7`` and later, and M07, M34 and M35 were closed at ``e4dead2``. Each proof below was run with
``dv/mutants/prove.py`` and a limit of 600 s per step, and each kill with
``dv/mutants/run.py`` on the row alone. The times are those of single runs on
a shared machine.

=====  ====================================================================
Row    Result
=====  ====================================================================
M49    killed by ``tap`` (2 of 550 checks failed), see below
M57    killed by ``top_reset_values_small`` (16 tile words read 0x0f in the
       first cycle after reset)
M39    proved, and no longer waived: ``fz_node_mbist_engine`` with the memory
       select compared only while an operation is issued and the free spares
       only while the analysis is cleared (49 s), then the readers
       ``fz_node_mbist_data`` (7 s) and ``fz_node_ra_cam`` (37 s)
M42    proved at ``fz_lz_encoder`` with ``WINDOW`` 4, the smallest window
       that elaborates, every flop compared and the compare register only
       while the parse stage is valid (69 s)
M30    proved at ``fz_stream_inject`` on the reduced build (145 s), then the
       reader ``fz_stream_buffer`` with both banks cut (15 s)
M46    proved at ``fz_fuse_merge`` on the reduced build with the merge RAM
       cut and the next tile compared only while its valid is set (245 s)
M47    proved: the decoder raises no valid before its first start (6 s),
       ``fz_fuse_merge`` on the reduced build with the decoder's valid held
       low until the first start and the decoder ready flop tied to the byte
       count once started (65 s, run by ``dv/mutants/prove.py M47`` at
       commit ``fcd5fef``, where that ready became a flop), and the reader ``fz_lz_decoder`` with
       ``WINDOW`` 4 ignores ``out_ready`` without a valid (29 s)
M32    proved at ``fz_governor`` on the reduced build with the error stream
       compared only with its valid (133 s), then the reader
       ``fz_stream_msg`` (4 s)
M34    proved at ``fz_governor`` on the reduced build by 1-induction, with
       every flop compared, the flag compared only for streams outside
       FREE and the invariants below (129 s)
M35    proved by the same step with the MBIST flag (135 s)
M07    proved in six steps, see below
M44    waived, timing only (see the waiver column)
=====  ====================================================================

The reduced build is ``FZ_PROOF`` in the small build, with a 2 x 2 mesh and
4 streams. It was used where the step at the full small build did not finish
within 300 s in the earlier runs. The governor rows were worked after the
governor was split into modules at ``9004805``. Their lines stayed in
``rtl/fz_governor.sv`` and only their numbers changed, as the table's comment
lines record.

M34 and M35 change the reset value of a stream's end-marker and MBIST flags.
Both flags are loaded by the OPEN that takes the stream out of FREE, and the
governor reads them only for streams in ADMITTED, PAUSING or PAUSED. The flag
is therefore compared only for streams outside FREE, and the proof must show
that no stream leaves FREE without an OPEN. Earlier tries failed from
unreachable states in which a stale pick named a FREE stream. The step now
proves, with the miter, that every pick and pipeline entry that can move a
stream names a stream outside FREE. These are the admission list, the four
weight stages, the live entries of the weight queue (with its pointers and
count kept consistent), the pause, paused and resume picks, the registered
release pick and an eligible timeout. Each of them is set only from a stream
that is already outside FREE, and a stream returns to FREE only at a reset,
so together they hold by induction of length 1.

M07 changes the reset value of the register file's window request, so the
address, write and data fields read all ones until the first window access.
The valid of each window's request still resets low, because no window is
selected before that access. The steps follow the request to each of its
readers and the response back.

=======================  =============================================  ======
Step                     Claim                                          Time
=======================  =============================================  ======
``fz_regs``, mutated     request fields equal while valid, with the     15 s
                         repair response free unless it is read
``fz_governor_tiles``    ignores its request fields while not valid     2 s
``fz_stream_stats``      ignores its request fields while not valid     194 s
``fz_fuse_regs``         ignores its request fields while not valid,    3 s
                         and its response is equal in ready while
                         valid and in error and data while also ready
``fz_fuse_prog``         ignores its request fields while not valid     178 s
``fz_ctrl``, cone        the repair window's select and split give an   17 s
                         equal response under the same conditions
=======================  =============================================  ======

The register file reads the repair response only while its request is valid,
and its error and data only while it is also ready, so the first step takes
the response as free at every other time. The fuse reader loads its read data
and error from the address in every cycle, which is why its response is
qualified in the same way. The first step also proves that the window's busy
flag and the valid bit of the unmutated request agree. Without that invariant
the induction starts from a busy window with a low valid, in which the
response would be read although it is free. It proves as well that at most
one of the three window select flops is set, because the answer of the
window in flight is the OR of the responses that those flops select. The
cone step at ``fz_ctrl`` takes the register file's split of the repair
window (``regs_repair_reader``) as a cut wire, which the first step proves
equal in every cycle. The steps took 13 s, 1 s, 96 s, 2 s, 60 s and 6 s in
``dv/mutants/prove.py M07`` at commit ``ce7e09c``, after the window select
became one flop per window and the split moved into the register file. Every step runs on the small
build, the first at its full size and the other five with ``FZ_PROOF``, and
each is decided by induction of length 1.

M49 changes the clear of the TAP injection path's pending abandon flag while
the core is not ready (line 145), not its reset value. The counterexample of
the proof at ``fz_tap`` starts in the reset state with ``trst_n`` high, which
is the state right after ``trst_n``. The mutant sets the flag in the two
``tck`` cycles before the core-ready flag rises. It then captures a free
count of 0, pushes an abandon entry that the core side discards because no
packet is open, and captures a free count of 15 until the pop has crossed
back, which differs at ``tdo``.
This is a real difference, not an effect of the proof's first cycle. After
``trst_n`` the TAP cannot reach the injection register in time, because the
instruction resets to IDCODE, but after a core reset it can. The ``tap`` test
now captures the injection status at 48 offsets after a core reset and
checks that the free count reads 0 or 16 while nothing is pushed, which kills
the mutant. The unmutated TAP passes, so the RTL needed no change.

M57 and M39 were approached through the reset values that software can read.
The register chapter now gives the reset value of every tile table word, the
stream window and the MBIST registers. ``top_reset_values_small`` and
``_large`` read ``STATUS`` and one tile word in the first cycle after each of
several core resets, and the MBIST unit test reads every MBIST register after
reset. The type field of M57 is visible there. M39 is not, because
``MBIST_STATUS`` bits 7:4 now come from a copy of the memory under test, and
the row was proved equivalent instead.

The whole table was then run with ``dv/mutants/run.py -j 1`` in two halves,
M03 to M35 at commit ``2460aca`` and M36 to M60 at ``f1210dd``, with the
simulator command of ``make mutants``. The RTL is the same at both commits.

.. list-table::
   :header-rows: 1

   * - Result
     - M03 to M35
     - M36 to M60
   * - killed
     - 16
     - 18
   * - proved equivalent
     - 6
     - 6
   * - waived
     - 0
     - 1
   * - known survivors
     - 3
     - 0
   * - closing line
     - 16 passed, 0 failed
     - 18 passed, 0 failed
   * - wall-clock time
     - 1,075 s
     - 717 s

In that run 34 of the 50 rows were killed, 12 were proved equivalent (M19,
M21, M26, M29, M30, M32, M38, M39, M42, M46, M47 and M53), M44 was waived and
M07, M34 and M35 survived as known survivors. The halves took 1,792 s
together at one job. The time of ``make mutants`` at ``-j 3`` was not
measured.

After the governor gained its queue module, M32 to M35, M57 and M58 were run
again at commit ``e3d59b3`` with ``-j 2``. M33, M57 and M58 were killed, M32
was proved again, M34 and M35 survived as known, and the run closed with
``3 passed, 0 failed`` after 192 s.

M07, M34 and M35 were then run with ``dv/mutants/run.py -j 1 M07 M34 M35`` at
commit ``e4dead2``, after the governor's timing change had moved their lines.
Each survived its test (2 seeds) and was proved again in the same run, and the
times in the tables above are from that run. The run closed with
``0 passed, 0 failed`` in under 14 minutes, because a proved row counts as
neither. With the earlier runs, 34 of the 50 rows are killed, 15 are proved
equivalent and M44 is waived, and no row is left as a known survivor.

The response sink then sent its credit from a flop, and M54's line
(``ctrl_mesh_credit[flit_q.vc] = 1'b1;``) left the file, so
``dv/mutants/run.py --prune M54`` removed the row. ``draw.py --count 1 --seed
16 --units resp_sink --kind control`` drew M61 in its place, the reset value of
the new credit register, and ``resp_sink`` killed it (2 of 8,248 checks
failed). The table still has 50 rows: 34 killed, 15 proved equivalent and M44
waived.

The router's request loop was then shortened for timing (commit ``876c62f``),
and the default of M21's line (``alloc_output_vc[o] = '0;``) now reaches the
VC that an output grants. Its proof at ``fz_router_alloc`` finds a
difference from reset, and ``router_random_2x2`` kills it (20 errors, in the
``.ci/run`` of commit ``ce7e09c``). The table has 35 killed rows, 14 proved
equivalent and M44 waived.

The seed and simulator columns were added at commit ``4cb5a2d``. Every killed
row was run alone on every seed of its test's manifest with the four-state
simulator, and every seed killed every row. The table names the first seed
of each row except M03 (seed 5), M25 (2), M48 (3) and M59 (2), which took a
quarter less processor time on that seed. Every row names the default
simulator. Verilator models of the small top-level testbench were built for
M17 and M57 on one core each. Its two module libraries took 35 s each, and
the model itself had compiled half of its 165 C++ files after 7 minutes,
when the builds were stopped. The four-state simulator ran those rows in 27 s
and 54 s of processor time. The costliest unit row took 6 s, less than the
compile of one module library, so no unit row was built in Verilator.

Processor time
~~~~~~~~~~~~~~

The check was timed at commit ``4cb5a2d`` on a machine shared with other
jobs, so the figures are processor time (user and system time of the tools
and every process they wait for) and not wall time. The earlier runner, which
copied all of ``rtl/`` and ``dv/`` for each row, elaborated the whole build
of the catching test and ran its first two seeds, was given the same count
and run in two processes of one job each. The runner of this chapter was run
by ``make mutants MUTANT_JOBS=2``.

============  =========  =========
Step          Earlier    Now
============  =========  =========
copy          5 s        1 s
elaboration   102 s      17 s
test runs     400 s      167 s
proofs        714 s      763 s
total         1,221 s    947 s
============  =========  =========

Both runs closed with 34 killed, 15 proved equivalent and M44 waived. The
proofs did not get cheaper. Their shared elaborations save a few seconds,
and the solvers' own time varied from run to run on the shared machine (M26
took 10 s in the earlier run and 18 s in this one, M30 76 s and 107 s). The
top-level rows (M17, M33 and M57) now take 4 s each to elaborate instead of
1 s, because their testbench, tile models and checkers are elaborated too.
The whole ``make mutants MUTANT_JOBS=2`` took 930 s of user and 26 s of
system time, and 696 s of wall time.
