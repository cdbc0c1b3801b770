Formal proofs
=============

The formal proofs run in SymbiYosys on small builds, where a solver can cover
every input sequence that simulation would only sample. Each proof has a
harness under ``dv/formal`` that drives the unit from free inputs, constrained
only by the rules of its interface. Where the properties are invariants of
the unit, they sit in a property module that is bound into the unit and holds
each property twice: as an immediate assertion for SymbiYosys (under
``FORMAL``) and as a concurrent assertion for simulation, so the same
invariants are also checked in the unit tests.

You run every proof with ``dv/formal/run.sh``. It runs each ``.sby`` file
under ``dv/formal`` in ``build/formal/<proof>``, prints one line per proof with
its verdict (``PASS``, ``FAIL`` or ``UNKNOWN``), its depth and its run time,
and exits non-zero unless every proof passed. A missing tool, a missing status
file or a time-out (``FORMAL_TIMEOUT``, 3,600 s by default) is reported as
``UNKNOWN`` and fails the run.

Governor budget invariant
-------------------------

``fz_governor_budget.sby`` proves that the charged total of the governor plus
``PAUSING_WEIGHT`` never exceeds ``LIVE_BUDGET``, for every sequence of stream
opens, end markers, done responses, budget writes, completion timeouts, state
word clears, repair-loaded responses and tile window accesses. It uses
property directed reachability (the ``abc pdr`` engine), which looks for an
inductive invariant by itself, so the proof is unbounded once it closes.
``fz_governor_budget_bmc.sby`` checks the same properties as a bounded check
of depth 20 from reset.

Both run with ``FZ_PROOF`` defined on top of the small build, which gives the
package four streams on a 2 x 2 tile grid (4 tiles). The governor takes every
size from the package, so the logic is the same as in the builds, with
narrower stream numbers, a 4-entry weight queue and a 4 x 4 age matrix. The
budget and weight widths are those of the builds. The model has 994 state bits.
Its inputs are free, with these constraints from the interface:

* reset is asserted in the first cycle and released after it,
* an OPEN names a stream in ``FREE`` or ``DONE``, or in ``ERROR`` after its
  release,
* repair-done stays set once it has been raised,
* a tile window request is held until it is answered.

Budget values, timeouts, done responses and end markers are otherwise
unconstrained, including done responses for streams that are not admitted
and end markers for streams that are still queued.

The budget invariant alone is not inductive, so the property module
``fz_governor_props`` also states the invariants that should make it so. All of
them are checked with it.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``budget``
     - ``ADMITTED_WEIGHT + PAUSING_WEIGHT <= LIVE_BUDGET`` as seen by the register file
   * - ``total_in_live``
     - the 17-bit charged total is at or under the live budget
   * - ``total_is_sum``
     - the charged total equals the sum of the weights of streams in ``ADMITTED``
       and of held streams in ``ERROR``
   * - ``complete_charged``
     - a stream picked for release is charged, pausing or paused and its picked
       weight is its weight, and a stream picked for release by a state word
       write is held in ``ERROR``
   * - ``streams_placed``
     - a stream sits in at most one of the weight queue, the four stages of the
       weight pipeline and the admission list, and only while it is ``QUEUED``
   * - ``held_in_error``
     - a held stream is in ``ERROR``
   * - ``check_weight``
     - the weight checked against the budget is the stream's current weight
   * - ``queue_pointers``
     - the weight queue's pointers and count agree

The concurrent forms are run in simulation by the ``governor_props_small``
test, which binds ``fz_governor_props`` into the governor testbench of the
small build.

Mesh delivery
-------------

``fz_mesh2x2_delivery.sby`` connects four ``fz_router`` instances as a 2 x 2
mesh (``MESH_X = MESH_Y = 2``, ``SPAN = 1``). Every Local input has a free
injector that keeps a credit counter per VC as a link sender does (the credit
is registered once before it counts), sends whole packets on each VC, starts a
multicast head only with room for the whole packet, and keeps header
coordinates inside the mesh. Every Local output and the West output of router
(0,0) is a sink that accepts every flit and returns its credit at once.

One packet is watched. It is the only packet whose header carries the watched
tag (stream field), and the tag, an exit router and a flit index are chosen
freely once per trace. The checks are:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``wrong_exit``
     - the watched head never leaves at an exit it is not addressed to
   * - ``duplicate``
     - the watched head leaves an exit at most once
   * - ``framing``
     - at the exit, the watched packet has its head first and its tail on flit
       ``length``, with no other flit of its output VC in between
   * - ``data``
     - the watched flit leaves with the data it was injected with
   * - ``delivered``
     - the watched flit leaves an exit it is addressed to within 24 cycles of
       its injection
   * - ``credits``
     - no injector counter exceeds its VC depth
   * - ``edges``
     - nothing leaves an edge port without a neighbour, except the West port of
       router (0,0)

The router's input ports are clocked through ``fz_clk_gate``, so the proof
runs with ``multiclock on`` and a formal clock (``fz_mesh2x2_clock.v``) to keep
the gating as built. Each clock cycle takes two solver steps. The proof is a
bounded check of depth 60 steps (30 cycles), so the delivery bound is checked
only for flits injected in the first few cycles after reset.

These properties have no concurrent twin in a simulation checker yet, because
the watched packet is chosen by the solver.

LZ round trip
-------------

``fz_lz_roundtrip.sby`` feeds a free 12-byte message, held constant from reset
release, into ``fz_lz_encoder`` at an 8-byte window, packs its tokens into the
fuse bit stream and decodes that stream with ``fz_lz_decoder`` at the same
window. Two one-expression assertions are checked:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - round trip
     - once the decoder has given 12 bytes and is idle, they equal the message
   * - bound
     - 40 cycles after reset release the decoder has given all 12 bytes

The check is bounded at 44 steps, which covers the 40-cycle bound after the
reset cycle, so every message is decoded in full within the depth. The
harness ``fz_lz_roundtrip_formal`` holds the message and the packing. Its
bound checker ``fz_lz_roundtrip_checker`` states both properties as concurrent
assertions, which the ``lz_roundtrip`` test runs on 3,000 random and periodic
messages per seed. The longest round trip seen there is 36 cycles.

Results
-------

The table gives the results of the runs made so far, on a machine shared with
other jobs, so the times are long. A run that stops at its time-out is
undecided and is reported as ``UNKNOWN``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Depth
     - Result
     - Time
   * - ``fz_governor_budget``
     - 4 streams, 4 tiles (``FZ_PROOF``)
     - unbounded (``abc pdr``)
     - UNKNOWN: of the ten assertions only ``queue_pointers`` was proved
       (frame 6). The others, ``budget`` among them, were still open when the
       run was stopped after 20 minutes.
     - over 20 min
   * - ``fz_governor_budget_bmc``
     - 4 streams, 4 tiles (``FZ_PROOF``)
     - bounded, 20 steps
     - UNKNOWN: steps 0 to 17 passed with yices, step 18 was still undecided
       when the run was stopped after 15 minutes
     - over 15 min
   * - ``fz_mesh2x2_delivery``
     - 2 x 2 mesh, all four VCs
     - bounded, 60 steps (30 cycles)
     - UNKNOWN: not run at this depth. A run at 40 steps reached step 17
       (8 cycles) without a failure before its 25-minute time-out, which is too
       short for any delivery bound to be checked.
     - over 25 min

   * - ``fz_lz_roundtrip``
     - 8-byte window, 12-byte messages
     - bounded, 44 steps
     - UNKNOWN: steps 0 to 29 passed with yices, step 30 was still undecided
       when the run was stopped after 50 minutes. The run used the encoder of the compressor's tree,
       which this tree does not hold yet. A run with bitwuzla had reached
       step 30 after 40 minutes when it was stopped by the machine.
     - over 50 min

Known gaps
----------

* The governor proof has not closed, so the budget invariant is shown only
  for the first 18 steps after reset (steps 0 to 17), at four streams and four
  tiles. A k-induction run of depth 3 at the same size, with the same
  properties, passed its base case and failed its induction step on
  ``held_in_error`` from a start state that reset cannot reach, so the listed
  invariants are not yet inductive. An earlier bounded run with 64 streams, on
  the governor before its admission walk and weight pipeline were changed,
  reached step 6.
* The LZ round trip is checked for the first 29 steps only, which is shorter
  than the longest round trip seen in simulation (36 cycles), so the proof
  does not cover every message yet.
* The mesh properties have no concurrent twin in a simulation checker,
  because the watched packet is chosen by the solver.
* The weight queue of ``fz_governor_weight`` (an ``fz_fifo``) refuses a push
  until its first clock edge after reset, and the weight unit does not look
  at the refusal. An OPEN in the first cycle after reset would then be queued
  in the stream table but never weighed. This was found by reading the RTL
  and has not been run. The budget proof allows it.

Proofs not built yet
--------------------

The one-write-one-read banking of ``fz_stream_buffer`` (no refused pair, and
read data equal to the data last written at that address) has no harness yet
and is not run.
