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

Survivors that are still open are listed in ``dv/known_failures.txt`` as
``mutant:<row>`` with a reason. The script prints such a row as known and does
not count it as failed, and it reports a listed row that was killed. Only a
survivor can be known: a row that does not build, times out or is unclassified
still fails. ``--out`` moves the copies to another folder.

``make mutants`` runs the script at ``-j 3`` on the first two seeds of each
test and logs to ``build/checks/mutants.log``. Its totals are counted in
``make ci``.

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
=====================  ==========================================================

A qualified output stands for a field that its interface leaves undefined
while its valid is low, such as a request's address while the request is not
valid. The fault may change the field then, so the proof compares it only
while the valid is high. A reader step follows, at the one module that reads
the field, and shows that the reader's outputs and flops do not depend on the
field while the valid is low. Together the two steps show that the fault does
not reach the parent. Which module reads a field was found by reading the
parent's connections, and the script names it in the step.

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

The mutant runner proves every survivor that has an entry in
``RESET_LEVELS`` or an ``equivalent:`` waiver, right after its test has
passed. The steps tried for rows that are not proved yet are kept in
``OPEN_LEVELS``. The runner skips them, and ``prove.py`` runs them when you
name their rows. A proved row counts as passed. A row whose proof fails, is undecided
or does not run counts as failed, unless it is listed in
``dv/known_failures.txt``.

Results
-------

The nineteen survivors of the check at ``ef3b2cf`` were worked at commit
``105fa93`` and later. Each proof step below was run once with
``dv/mutants/prove.py`` and a limit of 300 s, in the small build. The
mutant runner itself was run only on single rows.

=====  ===============================================================
Row    Result
=====  ===============================================================
M17    killed by ``top_stream_reset_state_small`` (130 failed checks)
M33    killed by ``top_payload_small`` (an error event for stream 0)
M21    proved: ``fz_router_alloc`` with the output VC compared only
       while its output is valid (2 s), then the reader
       ``fz_router_output`` (7 s)
M38    proved: ``fz_node_mbist_data`` with ``mem_wdata`` compared only
       while ``mem_read`` or ``mem_write`` is high (7 s)
M53    proved: ``fz_node_regs`` with the response length compared only
       for a read request (6 s), then the reader ``fz_node_resp``
       (3 s)
M39    not equivalent, waiver proposed (see the known issues chapter)
M44    timing only, waiver proposed (see the known issues chapter)
M07    undecided at ``fz_regs`` after 300 s, reader steps not run
M20    undecided at ``fz_governor_weight`` after 300 s
M22    undecided at ``fz_governor`` after 300 s (induction with every
       flop compared)
M26    proved: ``fz_port_merge`` with every flop compared and
       ``to_stream_q`` compared inside a packet (18 s)
M30    undecided at ``fz_stream_inject`` after 300 s, with and without
       every flop compared
M32    no answer: the AIGER miter of ``fz_governor`` took 160 s and
       4 GB to write
M34    undecided at ``fz_governor`` after 300 s
M35    undecided at ``fz_governor`` after 300 s
M42    undecided at ``fz_lz_encoder`` after 300 s
M46    induction failed at depth 2 at ``fz_fuse_merge``, no answer by
       property directed reachability
M47    decoder step proved (3 s), merge step undecided after 300 s
M49    counterexample at ``fz_tap`` with both clocks free, not
       analysed
=====  ===============================================================

The last full check ran at commit ``ef3b2cf`` with ``make mutants`` over the
50 rows. 29 were killed, M19 and M29 were proved equivalent, and 19 survive.
The 19 are listed as known in ``dv/known_failures.txt`` and in the known
issues chapter, each with its reason. No row is waived.

The first check was run at commit ``ec81586`` with ``make mutants`` (the first two
seeds of each test, three rows at a time). The Verilator build of the tests
was not run.

===  ===========  =======  ============================================
Row  Unit         Kind     Result
===  ===========  =======  ============================================
M01  stream_ctrl  control  killed (stream_ctrl)
M02  regs         control  killed (regs_large, high word latch)
M03  hub          control  killed (hub_large)
M04  stream_ctrl  control  killed (stream_ctrl, bridge packet VC)
M05  hub          control  killed (hub_large)
M06  stream_ctrl  control  killed (stream_ctrl)
M07  regs         control  survived, open
M08  regs         control  killed (regs_large, window edges)
M09  stream_ctrl  control  killed (stream_ctrl)
M10  resp_sink    control  killed (resp_sink)
M11  stream_ctrl  control  killed (stream_ctrl, bridge beside a stream)
M12  router       control  killed (router_mcast_rect_2x2)
M13  node         control  killed (node)
M14  port_bridge  control  killed (port_bridge_large)
M15  resp_sink    control  survived, open
M16  router       data     killed (router_mcast_rect_2x2, exact credit)
M17  stream_ctrl  data     survived, open
M18  regs         data     killed (regs_large)
M19  port_bridge  data     survived, proved equivalent
M20  governor     data     survived, open
M21  router       data     survived, open
M22  governor     data     survived, open
M23  stream_ctrl  data     killed (stream_ctrl)
M24  port_bridge  data     killed (port_bridge_large)
M25  stream_ctrl  data     killed (stream_ctrl)
M26  port_bridge  data     survived, open
M28  node         data     killed (node)
M30  stream_ctrl  data     survived, open
M31  hub          data     killed (hub_large)
===  ===========  =======  ============================================

The run closed with ``20 passed, 1 failed`` in 113 s of wall-clock time. The
one failure was M29, whose line had moved (``line gone``). M29 was then
removed from the table with ``--prune``, so 29 rows remain. Of those, 20 were
killed, M19 was proved equivalent again, and eight survivors are open and
listed as known in ``dv/known_failures.txt``. No row is waived.

M02, M04, M08, M11 and M16 were killed by new directed checks. The expected
values come from the register, stream control and router chapters: the high
word latched at the low read with a carry and a write between the reads, the
repair window ending below ``0x0800``, class 2 on VC 2 and classes 3 and 4 on
VC 0, every bridge flit on the link once while a stream sends, and a
multicast head leaving with exactly 8 credits for an 8-flit packet.

The proof from reset gave a counterexample at the module's ports for M07
(``fz_regs``), M15 (``fz_resp_sink``), M22 (``fz_governor_weight``) and M30
(``fz_stream_inject``). In each case the outputs differ only in fields that
are undefined while their valid is low, so no test can expect a value there.
The proofs at the parents that would mask them, M17 at ``fz_stream_ctrl`` and
M20 and M22 at ``fz_governor``, were not run. The proofs of M20 at
``fz_governor_weight``, M21 at ``fz_router`` and M26 at ``fz_port_merge`` had
not finished when the table was written and were stopped.
