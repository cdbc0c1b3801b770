Formal proofs
=============

The formal proofs run in SymbiYosys on small builds, where a solver can cover
every input sequence that simulation would only sample. Each proof has a
harness under ``dv/formal`` that drives the unit from free inputs, constrained
only by the rules of its interface. Where the properties are invariants of a
unit, they sit in a property module that is bound into the unit and holds each
property twice: as an immediate assertion for SymbiYosys (under ``FORMAL``)
and as a concurrent assertion for simulation, so the same invariants are also
checked in the simulation tests listed under each proof.

An unbounded proof is a k-induction of the length given in its ``.sby`` file.
The base case checks that length from reset, and the induction step shows that
the properties hold after any run of that many cycles in which they held, from
any state. A bounded proof checks every input sequence from reset up to its
depth and nothing beyond it.

Running the proofs
------------------

You run every proof with ``make formal``, which calls ``dv/formal/run.sh``.
Each ``.sby`` file under ``dv/formal`` is one proof. It runs in
``build/formal/<proof>``, ``FORMAL_JOBS`` at a time, and its log goes to
``build/formal/<proof>.out``. Every proof uses one engine, so it takes one
core. The proofs start longest first, in the order of the processor times
under Results, so that a machine with two cores ends on short proofs. A proof
that is not in that list starts after the listed ones.

The script prints a line for each proof as it ends, with its verdict, its
kind and depth, its wall time, its processor time and the peak memory of its
largest process. The processor time is the user and system time of SymbiYosys
and of every process it waited for, which includes the solver. A proof that
is stopped by the script's own time limit shows only the processes that had
ended by then. The same lines
follow again as a summary, then the wall time of the run with the processor
time of all proofs, and a last line of the form ``N passed, N failed``. It
exits non-zero unless every proof passed.

Only a ``PASS`` that SymbiYosys writes counts as a pass. A proof that fails,
is undecided when its time limit expires, cannot start or writes no status is
a failure, and so is a missing tool or a name in ``FORMAL_ONLY`` that has no
``.sby`` file.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``FORMAL_TIMEOUT``
     - 600
     - time limit of each proof in seconds, unless its ``.sby`` file sets a
       longer ``timeout`` in its options
   * - ``FORMAL_JOBS``
     - 2
     - proofs run at the same time
   * - ``FORMAL_ONLY``
     - all
     - names of the proofs to run, separated by spaces
   * - ``FORMAL_WRAPPER``
     - none
     - command put in front of every proof, such as a job-slot wrapper of the
       host

For example, ``FORMAL_ONLY="fz_ra_cam fz_ra_cover" dv/formal/run.sh`` runs the
two redundancy analysis proofs.

Governor budget invariant
-------------------------

The budget invariant is split into parts that are each proved by k-induction
of length 1, so that no part needs the whole of the governor's arithmetic in
one query.

.. list-table::
   :header-rows: 1

   * - Proof
     - Asserts
     - Assumes
   * - ``fz_governor_structure``
     - the structural invariants
     - the interface rules only
   * - ``fz_governor_charged``
     - ``charged_wraps_sum``
     - the structural invariants, and the four totals invariants in the cycle
       before
   * - ``fz_governor_pausing``
     - ``pausing_wraps_sum``
     - as above
   * - ``fz_governor_both``
     - ``total_wraps_both``
     - as above
   * - ``fz_governor_live``
     - ``total_at_most_live``
     - as above
   * - ``fz_governor_budget``
     - ``budget``, ``total_in_live`` and the exact sums
     - the structural invariants and the four totals invariants in the same
       cycle

Taking a proved invariant as an assumption is sound, because it holds in every
reachable state. The four totals parts each take all four totals invariants as
held in the cycle before and show their own for the cycle after, so together
they show that the four hold after any cycle in which they held, which is
induction of length 1 for their conjunction. The budget is then read off them
in the same cycle. With all six passing, the budget invariant holds in every
reachable state of the proof configuration. ``fz_governor_totals_bmc`` checks
the budget, the exact sums and the totals from reset as a bounded check of 17
steps, with the structural invariants assumed, so a fault in the totals shows
up there as a trace from reset rather than only as a failed induction step.

The property module is bound into ``fz_governor`` and reads the stream table
there, the totals and live budget in ``fz_governor_totals``, the release pick
in ``fz_governor_release``, the admission pick in ``fz_governor_admit``, the
weight queue in ``fz_governor_queue`` and the timeout scan in
``fz_governor_timeout``. A release by completion and a release by a state word
write share one pick register, and a flag tells them apart. Each proof uses
one engine.

Proof configuration
~~~~~~~~~~~~~~~~~~~

Every governor proof runs on top of the small build with ``FZ_PROOF`` and
``FZ_PROOF_NARROW`` defined. ``FZ_PROOF`` gives the package four streams on a
2 x 2 tile grid, and ``FZ_PROOF_NARROW`` narrows the budget to 5 bits and the
tile weight to 2 bits. The other proofs that define ``FZ_PROOF``, such as the
mutant proofs, keep the builds' widths.

.. list-table::
   :header-rows: 1

   * - Size
     - Builds
     - Governor proofs
   * - streams
     - 64
     - 4
   * - tiles
     - 16 (small) or 256 (large)
     - 4
   * - budget and live budget
     - 16 bits
     - 5 bits
   * - tile weight
     - 8 bits
     - 2 bits
   * - admitted, pausing and total sums
     - 17 bits
     - 6 bits
   * - largest stream weight
     - 4,080 (small) or 65,280 (large)
     - 12

The governor takes every size and width from the package, so the proofs run
the same logic as the builds. The totals are the same adders and compares at
any width, and the narrow widths keep the property because every sum the
proof can reach fits them: four streams of the largest weight add up to 48,
which the 6-bit totals hold without a carry out. The solvers decide the sum
parts at these widths within their limits, while at the builds' widths the
three sum parts were undecided after 10 minutes (see the other runs below).
A budget of 4 bits is too narrow, because the 5-bit totals can then wrap, and
``fz_governor_live`` fails its induction step from such a state.

Every invariant below is stated per stream or per pair of streams and follows
a rule of the stream control chapter that is also stated per stream, so
nothing in them depends on the number of streams. The proofs do not cover
logic that only exists at the larger sizes and widths, such as the wider
one-hot encoders, the 64 x 64 age matrix and the carries of the wider budget
and totals.

Constraints and cuts
~~~~~~~~~~~~~~~~~~~~

The inputs are free, with these constraints from the interface:

* reset is asserted in the first cycle and released after it,
* an OPEN names a stream in ``FREE`` or ``DONE``, or in ``ERROR`` after its
  release,
* repair-done stays set once it has been raised,
* a tile window request is held until it is answered.

Budget values, timeouts, done responses and end markers are otherwise
unconstrained, including done responses for streams that are not admitted and
end markers for streams that are still queued.

The registered budget target, pending flag and weight compares, and the
one-hots of the release and timeout picks, are not cut. They are tied to the
state they copy by the last seven structural invariants, without which the
induction step starts from states in which they disagree. The timeout's
registered state is only current if the join stage and the last stage never
hold the same stream, which follows from the order of the scan. The property
module therefore counts the cycles since reset (up to 7), ties the scan's
stream numbers to its index once the scan has filled, and shows that no stream
can be eligible before then.

The proofs' script cuts four groups of signals free: the completion timeout
flags, the pass counts of the aging rule, the outputs of the tile table and the
results of the weight unit. A cut signal can take any value in any cycle, which
includes every value the logic could give it, so a pass holds for the real
logic as well. The weight result is kept within the weight unit's own range,
the largest tile weight times the number of tiles (12 in the proofs), which the
simulation twin asserts on the real signal. The logic that changes the totals
is not cut. The cuts take the model from 793 to 396 flip-flop bits, counted
over the flattened model after the script, the harness and the property module
included.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``budget``
     - ``ADMITTED_WEIGHT + PAUSING_WEIGHT <= LIVE_BUDGET`` as seen by the
       register file
   * - ``total_in_live``
     - the admitted and pausing totals add up to at most the live budget
   * - ``total_is_sum``, ``charged_wraps_sum``
     - the admitted total equals the sum of the weights of streams in
       ``ADMITTED`` and of held streams in ``ERROR``, exactly and modulo the
       width of the total
   * - ``pausing_is_sum``, ``pausing_wraps_sum``
     - the pausing total equals the sum of the weights of streams in
       ``PAUSING``, exactly and modulo the width
   * - ``total_is_both``, ``total_wraps_both``
     - the total that admission compares equals the admitted plus the pausing
       total, exactly and modulo the width
   * - ``total_at_most_live``
     - the total that admission compares is at most the live budget
   * - ``complete_charged``
     - the picked weight of a valid release pick is its stream's weight, a
       stream picked by completion is charged, pausing or paused, and a stream
       picked by a state word write is held in ``ERROR``
   * - ``streams_placed``
     - a stream sits in at most one of the weight queue, the four stages of the
       weight pipeline and the admission list, and only while it is ``QUEUED``
   * - ``held_in_error``
     - a held stream is in ``ERROR``
   * - ``check_weight``
     - the weight checked against the budget is the stream's current weight
   * - ``queue_pointers``
     - the weight queue's pointers and count agree
   * - ``state_known``
     - every stream state is one of the seven defined codes
   * - ``age_order``
     - the age matrix orders every pair of opened streams one way and never
       both ways, so each age pick is one stream at most
   * - ``pick_weights``
     - the pause, paused, resume and admission picks are one stream at most,
       and each pause, paused and resume pick's registered weight, like the
       weight read for a timeout, is the weight of its stream while the stream
       is in the state the pick applies to
   * - ``weights_in_range``
     - every stream weight is within the weight unit's range
   * - ``one_change``
     - at most one of a pause, a resume and an admission applies in a cycle,
       which the totals rely on when they select among their sums
   * - ``target_copied``
     - the registered budget target is the ``BUDGET`` field of the register
       file one cycle earlier
   * - ``pending_current``
     - the registered pending flag is set exactly when the target is below the
       live budget
   * - ``weight_ok_current``
     - each stream's registered weight compare is set exactly when its weight
       is at most the live budget
   * - ``release_onehot``
     - the one-hot of a valid release pick is that of its stream number
   * - ``scan_current``
     - while the completion timeout's join stage holds an eligible stream, its
       one-hot is that of the last stage's stream, that stream is not the
       stream of a valid release pick, and it is admitted with its end marker
       injected or is pausing, with the registered pausing flag equal to its
       state
   * - ``scan_order``
     - once the timeout scan has filled, its five stages hold the five streams
       before the scan index, in order
   * - ``early_idle``
     - in the first cycles after reset the weight queue, the weight pipeline,
       the admission list, the admitted, pausing, paused and held streams and
       the eligible flag are empty, each for as long as its place in the
       pipeline allows

The seventeen from ``complete_charged`` on are the structural invariants. The
concurrent forms of every property are run in simulation by the
``governor_props_small`` test, which binds ``fz_governor_props`` into the
governor testbench of the small build (64 streams, 16 tiles) at the builds'
widths.

Router credits and flit order
-----------------------------

The router proofs all run the harness ``fz_router_formal``, whose parameter
``WATCH_PACKET`` selects what the sources put into the flits and what is
checked. It is clear in ``fz_router_credits`` and ``fz_router``, and set in
``fz_router_order`` and its reduced forms.

``fz_router_credits`` proves by k-induction of length 4 that, for every port
and VC of router (0,0) of a 2 x 2 mesh, the credits of the upstream sender plus
the flits in the input buffer, plus the credit in the router's credit register
(one cycle after the pop), equal the VC depth, and that the thermometer of
free downstream slots, plus the flits in the two output stages and in the
downstream sink, equals the depth too. It also proves that a wormhole VC
buffer requests an output only while it holds a flit. Without that invariant
the induction step starts from an empty buffer that requests, pops and is
refilled in the same cycle for as long as the trace lasts. The credit bound
(no sender or sink over its depth) follows from these equalities at any time
after reset, so the length of a trace no longer limits it. The harness's
sources send only with a credit and start a multicast head only with room for
the whole packet, and the sinks return a credit only for a flit they hold.

``fz_router_order`` checks that no flit of a packet is lost, repeated or
reordered. With ``WATCH_PACKET`` set, the harness drives the North, East, West
and Local inputs of router (0,0) from free sources that follow the same link
rules, and every output has a sink that returns credits at free times, so
every trace with back-pressure is included. One packet is watched. The
harness picks an input port, a VC and a flit index in reset, and the watched
packet is the first packet sent on that port and VC while a free input asks
for it. Bit 0 of the data marks the watched packet's head and its flit at the
watched index, and is clear in every other flit. Header coordinates are 0 or
1, which covers every route of router (0,0), because the router only compares
them with its own coordinates. A multicast head is sent only to an input where it has at
least one branch, as the XY tree does. An empty route would drop the packet,
which the first run of the proof showed.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``head_once``
     - the watched head leaves each output at most once, and only after it was
       sent
   * - ``head_framed``
     - the watched head carries the tail flag exactly when its length is 0
   * - ``body_in_order``
     - on an output that has sent the watched head, every later flit of the
       same output VC up to the tail belongs to the packet, in order: the mark
       is set on exactly the watched index and the tail on flit ``length``
   * - ``all_delivered``
     - whenever the router is empty (no flit in an input buffer, in stage 2 or
       on an output link), every output that sent the watched head has sent as
       many of its flits as the source has sent
   * - ``head_delivered``
     - whenever the router is empty and the watched head has been sent, it has
       left by at least one output

Because the port, the VC, the index and the packet are free, every flit of
every packet in every trace is checked. A flit that is lost, repeated or
replaced by a flit of another packet is the marked one in some trace, where
the mark arrives at the wrong place or not at all. A lost tail or an extra
flit also shows as a wrong tail or a wrong count once the router is empty,
and a head of another packet on the watched output VC breaks the order at
once.

The check is bounded at 7 steps from reset (steps 0 to 6). A flit sent in
the first cycle after reset is on an output link 3 cycles later, so the check
follows up to three flits of a packet through the router on each input, and
an empty router after a short packet. On a loaded machine step 7 was still
undecided after 5 minutes of solving with yices, and at the 10-minute limit
with ``abc bmc3``. The check runs on ``abc bmc3``, which took about half the
processor time of ``smtbmc yices`` at this depth.

Four reduced proofs take the same harness deeper. Each fixes the watched port
to Local, holds the North, East and West inputs idle and sends on one VC only,
while the sinks keep their free credits. The watched packet is then any packet
of that VC, so that another packet can go ahead of it on the same VC. ``abc``
runs ``scorr`` on the model first, which merges registers that are equal or
constant in every reachable state, and then ``bmc3``.

.. list-table::
   :header-rows: 1

   * - Proof
     - VC
     - Depth
     - Flits followed on one input
   * - ``fz_router_order_unicast``
     - unicast
     - 12
     - 8
   * - ``fz_router_order_escape``
     - escape
     - 12
     - 8
   * - ``fz_router_order_mcast``
     - multicast
     - 11
     - 7
   * - ``fz_router_order_resp``
     - response
     - 14
     - 10

The flits followed are those sent from step 1 on that reach an output link by
the last step when no sink holds back a credit. A depth of 12 therefore
carries one maximum-length packet through the router, and back-pressure
shortens that. Two maximum-length packets of one VC need about 20 steps, which
none of the proofs reaches. From step 8 on, each step takes two to three times
the solving time of the one before. In trial runs on a loaded machine the
unicast proof spent 215 s on steps 0 to 11 and the multicast proof 177 s on
steps 0 to 10, so by that rate one more step would take either proof past the
10-minute limit on a loaded machine. The reduced
harness with all four VCs on the Local input was still in frame 3 of ``abc
pdr`` (after ``scorr``) when it was stopped after about 5 minutes, and the
one-VC harnesses of the unicast and response VCs were in frames 5 and 6 after
8 minutes, so no unbounded form was reached either. A k-induction would need invariants that
place every flit of the watched packet in the input buffer, stage 2 or an
output link, and these have not been written.

``fz_router`` is the earlier form of the order check and stays beside it. It
runs the harness with ``WATCH_PACKET`` clear, as ``fz_router_credits`` does,
where the sources tag every body flit with its port, packet and place, and the
sinks check framing and order on every output VC at once. It is bounded at 8
steps and sets a time limit of 20 minutes of its own, because it takes more
than twice its time alone on a loaded machine.

Every router proof replaces the clock gates of the input ports by a
pass-through, so every input port is clocked every cycle. The gates are
covered by the router and mesh simulations only.

The router proofs run on these engines. Their times are listed under Results.

.. list-table::
   :header-rows: 1

   * - Proof
     - Kind
     - Depth
     - Engine
   * - ``fz_router_credits``
     - k-induction
     - 4
     - ``smtbmc yices``
   * - ``fz_router``
     - bounded
     - 8
     - ``abc bmc3``
   * - ``fz_router_order``
     - bounded
     - 7
     - ``abc bmc3``
   * - ``fz_router_order_unicast``
     - bounded
     - 12
     - ``abc scorr; dc2; bmc3``
   * - ``fz_router_order_escape``
     - bounded
     - 12
     - ``abc scorr; dc2; bmc3``
   * - ``fz_router_order_mcast``
     - bounded
     - 11
     - ``abc scorr; dc2; bmc3``
   * - ``fz_router_order_resp``
     - bounded
     - 14
     - ``abc scorr; dc2; bmc3``

The credit and framing properties are also the router link properties
(``fz_router_link_props``), which are bound into every router and run in
simulation by the ``mesh_props_small`` test (see below), together with the
request invariant (``p_request_held``). The router checker of the unit tests
asserts the credit bound and the framing as well. The ``router_order`` test
runs the harness with ``WATCH_PACKET`` set in simulation, with its concurrent
assertions.

Mesh delivery
-------------

Two proofs connect four ``fz_router`` instances as a 2 x 2 mesh (``MESH_X =
MESH_Y = 2``, ``SPAN = 1``) in the harness ``fz_mesh2x2_formal``. Every Local
input has a free injector that keeps a credit counter per VC as a link sender
does (the credit is registered once before it counts), sends whole packets on
each VC, starts a multicast head only with room for the whole packet, and
keeps header coordinates inside the mesh. Every Local output and the West
output of router (0,0) is a sink that accepts every flit and returns its
credit at once.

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
     - the watched flit leaves an exit it is addressed to within
       ``DELIVERY_BOUND`` (9) cycles of its injection
   * - ``credits``
     - no injector counter exceeds its VC depth
   * - ``edges``
     - nothing leaves an edge port without a neighbour, except the West port of
       router (0,0)

``fz_mesh2x2_traffic`` checks every property but ``delivered`` under free
traffic on every injector, with the router link properties bound into the four
routers as well. It is a bounded check of depth 7 from reset (steps 0 to 6),
which lets a flit injected in the first cycle after reset cross one router and
reach the next. Depth 8 was undecided after 5 minutes.

``fz_mesh2x2_delivery`` checks ``delivered`` alone, under quiet traffic: the
watched packet is the only packet in the mesh (the harness's ``quiet`` input
drops every other flit at the injectors). The bound follows from the pipeline.
A flit written into an input buffer at the end of cycle t is requested in
that edge, granted in cycle t + 1, read through the crossbar in cycle t + 2
and is on the output link in cycle t + 3, where the next router writes it. A
flit therefore leaves the exit 3 cycles per router after its injection, and
every path of the 2 x 2 mesh passes at most three routers (two hops and the
exit, or for a response from (1,1) the routers (0,1) and (0,0) and the West
port). The credit loop of 5 cycles (``CREDIT_LOOP``) is covered by the 5
credits of a wormhole VC, so a packet alone never waits for a credit, and a multicast head always
finds room for its packet in an empty mesh. The watched flit is thus on the
exit link 9 cycles after its injection, and ``delivered`` fails only for a
flit that is still unseen 10 cycles after it.

The quiet mesh keeps its reset state until the first flit arrives, so the
proof starts the watched packet in the first cycle after reset, and a packet
that starts later takes the same steps shifted in time. Its body flits are
then sent at free times. The check is bounded at 17 steps from reset (steps 0
to 16) and runs on ``abc bmc3``. ``delivered`` fires 10 steps after a late
flit's injection, so the proof shows the bound for every flit injected by step
6, which takes in the head and the first five body flits of a packet sent at
one flit a cycle. Only
``delivered`` is asserted, and in quiet traffic every head is the watched one,
which leaves the payload and the tag out of the proof. Delivery under
competing traffic is not shown (see the known gaps).

Both proofs run on one clock, with the clock gates replaced by a pass-through
as in the router proofs, so each step is one cycle. Each sets a time limit of
its own of 15 minutes to allow for a loaded machine, where the traffic proof
took over 9 minutes and the netlist export of the delivery proof alone took 3.
The traffic proof runs on ``smtbmc yices``.

LZ round trip
-------------

The round trip of ``fz_lz_encoder`` and ``fz_lz_decoder`` at an 8-byte window
is proved for every 12-byte message of full bytes, in two parts that meet at
the token stream. The harness ``fz_lz_roundtrip_formal`` feeds the message to
the encoder one byte a cycle from reset release, packs each token into the
fuse bit stream as it leaves the encoder (a literal in 9 bits, a match in 14,
bit 0 first), and starts the decoder on the packed words once the last token
is in. In the proofs the message is taken in the reset cycle and held, so
every message is covered without an assumption per cycle.

``fz_lz_roundtrip_encode`` checks the encoder's tokens against the message
with the properties of ``fz_lz_token_props``, which keeps the number of
message bytes the tokens have covered so far. It is a bounded check of depth
22, which reaches the bound below and every token before it.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``p_literal``
     - a literal equals the message byte at the current position
   * - ``p_distance``
     - a match reaches back at most to the first byte and at most 8 bytes
   * - ``p_copy``
     - every byte a match covers equals the byte its distance behind it
   * - ``p_reach``
     - no token covers bytes past the end of the message
   * - ``p_last``
     - the last-token flag is set exactly on the token that ends at byte 12
   * - ``p_one_session``
     - no token follows the last one
   * - ``p_ended``
     - the last token has been taken by 19 cycles after reset release
   * - ``p_at_reset``
     - until the decoder is first started or given a word, every register of
       the decoder but its history holds its reset value

``fz_lz_roundtrip_decode`` runs the same harness with its parameter
``FREE_STREAM`` set, which gives the decoder a free 128-bit stream in place of
the encoder's, started in the first cycle after reset. The harness reads the
stream one token a cycle and assumes that every token meets the four token
properties above for a free 12-byte message, that the tokens end at byte 12
and that the bits past the last token are zero, as the packing leaves them. It
then asserts that the decoder gives the message and has finished 18 cycles
after its start. The check is bounded at depth 21, which covers that bound.

Together the two parts give the round trip for every message. The encoder
part shows that the stream the encoder gives is one that the decoder part
allows, and ``p_at_reset`` shows that the idle cycles before the decoder's
start in the round trip leave it as it is after reset, apart from its
history, which the decoder part leaves free. The decoder is started at most
19 cycles after reset release and finishes at most 18 cycles after its start,
so the round trip ends within 37 cycles of reset release, which is inside the
40-cycle bound.

The simulation test ``lz_roundtrip`` runs the same harness on 3,000 random and
periodic messages per seed, with ``fz_lz_token_props`` and
``fz_lz_decoder_idle_props`` bound in and the round trip and the 40-cycle
bound asserted by ``fz_lz_roundtrip_checker``. The longest round trip seen
there is 36 cycles, and the longest encode 19 cycles. The decoder part's
assumption on the stream has no simulation form. In simulation the decoder
only sees streams that the encoder gave.

Redundancy analysis
-------------------

Redundancy analysis is proved at 4 rows and 5 IOs with 8 CAM entries, for any
number of fails in any order and timing and any free spares (0 to 2 rows and 0
to 2 columns). The proof is split where ``fz_node_ra_cam`` hands its state to
``fz_node_ra_cover``. Both harnesses take the sizes and the checks they share
from ``fz_ra_proof_pkg``.

``fz_ra_cam`` proves by k-induction of length 2 that the CAM state stands for
the fail map of the fails it has applied, in every cycle after the clear. The
harness ``fz_ra_cam_formal`` clears the CAM with free spares after reset and
then gives it nonzero fails in any cycle, back to back or apart. It follows
each fail through the CAM's pick and apply stages and adds it to its own fail
map in the cycle the CAM applies it. A free set of spare rows and columns,
taken in the reset cycle, stands for every possible cover. The properties are:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - state
     - unless the memory is marked unrepairable, the entries hold exactly the
       fails outside the must-repair rows and columns, no entry holds a
       must-repair row or column, each valid entry holds one row with one or
       two distinct columns, no two valid entries share a row, only entries 0
       to 3 are ever valid, and the must-repair lists are distinct and within
       the free spares
   * - cover
     - every cover of the fail map within the free spares holds every
       must-repair row and column, and a memory marked unrepairable has no
       cover
   * - pick stage
     - the pick stage holds the row, the four lowest failing IOs and the
       overflow flag of the fail in it
   * - apply stage
     - the apply stage holds the row and IOs of its fail, and its match
       results, with the writes of the fail ahead added, equal compares of the
       fail with the current CAM state

The pick and apply stage properties are what make the induction go through
with back-to-back fails. Without them the induction step starts from stage
registers that disagree with the state.

``fz_ra_cover`` starts the cover on a free CAM state, held through the cover
as the CAM holds it, and checks the verdict and the record in the cycle the
cover is done, as a bounded check of depth 7. The harness
``fz_ra_cover_formal`` takes a free fail map and a free set of spare rows and
columns, and assumes the state property for the map and the cover property
for that set. It asserts that an unrepairable verdict leaves the set short of
a cover of the map within the free spares, which the solver checks for every
set, and that a repairable record covers the map with no more than the free
spares. Since a repairable record is itself a cover, the two together give
repairable exactly when a cover exists.

The CAM proof takes the state at every cycle after the clear, so it covers the
state at the cover's start whatever the fails were. The cover proof then
covers every state the CAM proof allows, which gives the verdict for any
number of fails.

The bound checker of the MBIST tests (``dv/mbist/fz_node_mbist_checker.sv``)
asserts the verdict and the record against an exhaustive search in
simulation. ``fz_ra_cam_props`` holds the state, pick stage and apply stage
properties as concurrent assertions and is bound into the CAM of the
redundancy analysis testbench by the ``ra_props`` test, at 12-bit rows and 72
IOs. It keeps its own map of the applied fails. The cover property and the
limit of entries 0 to 3, which holds only at 4 rows, are not checked there.

Simulation twins
----------------

.. list-table::
   :header-rows: 1

   * - Proof
     - Concurrent assertions
     - Simulation test
   * - governor proofs
     - ``fz_governor_props``
     - ``governor_props_small``
   * - ``fz_router_credits``, ``fz_router``
     - ``fz_router_link_props`` (``p_credits_exact``, ``p_buffers_exact``,
       ``p_request_held``, ``p_framing``), and the router checker of the unit
       tests, whose testbenches also check order within each packet
     - ``mesh_props_small``, the router tests
   * - ``fz_router_order``
     - ``fz_router_formal`` with ``WATCH_PACKET`` set (``p_head_once``,
       ``p_head_framed``, ``p_body_in_order``, ``p_all_delivered``,
       ``p_head_delivered``)
     - ``router_order``
   * - ``fz_mesh2x2_traffic``, ``fz_mesh2x2_delivery``
     - ``fz_mesh2x2_formal`` (``p_wrong_exit``, ``p_duplicate``,
       ``p_framing``, ``p_data``, ``p_delivered``, ``p_credits``,
       ``p_edges``), and ``fz_router_link_props`` at every router
     - ``mesh2x2_props_small``, ``mesh_props_small``
   * - ``fz_lz_roundtrip_encode``
     - ``fz_lz_token_props``, ``fz_lz_decoder_idle_props``
     - ``lz_roundtrip``
   * - ``fz_lz_roundtrip_decode``
     - ``fz_lz_roundtrip_checker`` (round trip and bound), on streams the
       encoder gave
     - ``lz_roundtrip``
   * - ``fz_ra_cover``
     - the MBIST checker
     - the MBIST tests
   * - ``fz_ra_cam``: state, pick stage, apply stage
     - ``fz_ra_cam_props`` (``p_state``, ``p_pick``, ``p_apply``)
     - ``ra_props``
   * - ``fz_ra_cam``: cover
     - none
     - none

``mesh_props_small`` runs the small mesh testbench (``tb_mesh``, seeds 1 to 3)
with ``fz_router_link_props`` bound into every router.

The order and delivery harnesses hold their properties in both forms, so the
simulation runs the same expressions as the proof. ``router_order`` drives
``fz_router_formal`` with ``WATCH_PACKET`` set from ``tb_router_order`` for
300 episodes per seed. Each episode resets the router, picks the watched port,
VC and index, runs 150 cycles of random traffic with the sinks returning
credits half of the time, then finishes the open packets with every credit
returned until the router is empty, where the two delivery checks apply.
``mesh2x2_props_small`` drives ``fz_mesh2x2_formal`` from ``tb_mesh2x2_props``
for 400 episodes per seed, every second one in quiet traffic, with the watched
tag kept off every other header. Both use the real clock gates. The watched
packet is what keeps the properties to one expression each, so the simulation
checks one packet per episode.

Results
-------

The times below were measured by ``dv/formal/run.sh`` with ``FORMAL_JOBS=2``,
the script that ``make formal`` runs, on an 8-core machine shared with other
jobs at a load average of 16 to 21. Under that load a proof's wall time was
about one and a half times its processor time, so the processor time is the
figure to compare between runs. The run took 996 s of wall time and 1,285 s
of processor time in all, and ended with 20 passed and 0 failed. The largest
peak memory of a single process was 1,705 MB (``fz_mesh2x2_delivery``).

.. list-table::
   :header-rows: 1

   * - Proof
     - Kind
     - Depth
     - Engine
     - Processor time
     - Wall time
   * - ``fz_mesh2x2_traffic``
     - bounded
     - 7
     - ``smtbmc yices``
     - 192 s
     - 316 s
   * - ``fz_mesh2x2_delivery``
     - bounded
     - 17
     - ``abc bmc3``
     - 192 s
     - 299 s
   * - ``fz_router_order_resp``
     - bounded
     - 14
     - ``abc scorr; dc2; bmc3``
     - 135 s
     - 211 s
   * - ``fz_router_order_unicast``
     - bounded
     - 12
     - ``abc scorr; dc2; bmc3``
     - 101 s
     - 150 s
   * - ``fz_lz_roundtrip_decode``
     - bounded
     - 21
     - ``smtbmc bitwuzla``
     - 101 s
     - 158 s
   * - ``fz_router_order_escape``
     - bounded
     - 12
     - ``abc scorr; dc2; bmc3``
     - 92 s
     - 146 s
   * - ``fz_router``
     - bounded
     - 8
     - ``abc bmc3``
     - 78 s
     - 117 s
   * - ``fz_router_order_mcast``
     - bounded
     - 11
     - ``abc scorr; dc2; bmc3``
     - 76 s
     - 110 s
   * - ``fz_router_order``
     - bounded
     - 7
     - ``abc bmc3``
     - 68 s
     - 102 s
   * - ``fz_governor_pausing``
     - k-induction
     - 1
     - ``smtbmc bitwuzla``
     - 46 s
     - 71 s
   * - ``fz_governor_charged``
     - k-induction
     - 1
     - ``smtbmc bitwuzla``
     - 43 s
     - 67 s
   * - ``fz_governor_totals_bmc``
     - bounded
     - 17
     - ``smtbmc yices``
     - 42 s
     - 63 s
   * - ``fz_ra_cam``
     - k-induction
     - 2
     - ``smtbmc bitwuzla``
     - 31 s
     - 47 s
   * - ``fz_ra_cover``
     - bounded
     - 7
     - ``smtbmc bitwuzla``
     - 25 s
     - 40 s
   * - ``fz_router_credits``
     - k-induction
     - 4
     - ``smtbmc yices``
     - 23 s
     - 28 s
   * - ``fz_lz_roundtrip_encode``
     - bounded
     - 22
     - ``smtbmc bitwuzla``
     - 18 s
     - 25 s
   * - ``fz_governor_both``
     - k-induction
     - 1
     - ``smtbmc bitwuzla``
     - 14 s
     - 20 s
   * - ``fz_governor_live``
     - k-induction
     - 1
     - ``smtbmc bitwuzla``
     - 3 s
     - 6 s
   * - ``fz_governor_structure``
     - k-induction
     - 1
     - ``smtbmc yices``
     - 3 s
     - 5 s
   * - ``fz_governor_budget``
     - k-induction
     - 1
     - ``smtbmc bitwuzla``
     - 2 s
     - 4 s

Choice of engines
~~~~~~~~~~~~~~~~~

Each proof was run on its former engine and on one or more engines that keep
its kind, on the same machine two runs at a time, at a load average of 20 to
40. Each run was ``sby -f`` on a copy of the proof's ``.sby`` file with only
the ``[engines]`` line changed, under ``/usr/bin/time``. A run of another
engine was given a limit on the processor time of each of its processes
(``prlimit --cpu``), or in a few early runs a wall-time limit, as given below.
An engine that reached its limit had used at least two thirds of the kept
engine's processor time, so it could not be faster by the margin below. The
two LZ decoder runs are the exception, and both had covered two thirds of the
steps or fewer when they were stopped. An engine replaced the former one only where
it took at least a third less processor time and at least 10 s less, because
smaller differences are within the scatter of a shared machine and of the few
seconds of model preparation. The times are user and system time, model
preparation included. Where a proof has no row for the engine it kept, that
engine's time is the one in the table above.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Result
   * - ``fz_mesh2x2_traffic``
     - ``smtbmc yices`` (kept)
     - PASS in 195 s
   * - ``fz_mesh2x2_traffic``
     - ``smtbmc bitwuzla``
     - PASS in 194 s
   * - ``fz_mesh2x2_traffic``
     - ``btor btormc``
     - stopped at its 150 s limit in bound 5 of 0 to 6
   * - ``fz_mesh2x2_delivery``
     - ``abc bmc3`` (kept)
     - PASS in 193 s
   * - ``fz_mesh2x2_delivery``
     - ``btor btormc``
     - stopped at its 150 s limit in bound 12 of 0 to 16
   * - ``fz_router_order_resp``
     - ``abc scorr; dc2; bmc3`` (kept)
     - PASS in 117 s
   * - ``fz_router_order_unicast``
     - ``abc scorr; dc2; bmc3`` (kept)
     - PASS in 94 s
   * - ``fz_router_order_unicast``
     - ``abc bmc3``
     - PASS in 71 s
   * - ``fz_router_order_escape``
     - ``abc scorr; dc2; bmc3`` (kept)
     - PASS in 93 s
   * - ``fz_router_order_escape``
     - ``abc bmc3``
     - PASS in 80 s
   * - ``fz_router_order_mcast``
     - ``abc scorr; dc2; bmc3`` (kept)
     - PASS in 85 s
   * - ``fz_lz_roundtrip_decode``
     - ``smtbmc bitwuzla`` (kept)
     - PASS in 90 s
   * - ``fz_lz_roundtrip_decode``
     - ``smtbmc boolector``
     - stopped by a wall-time limit of 300 s in step 13 of 0 to 20, processor time not recorded
   * - ``fz_lz_roundtrip_decode``
     - ``btor btormc``
     - stopped at its 60 s limit in bound 11 of 0 to 20
   * - ``fz_router``
     - ``smtbmc yices`` (former)
     - PASS in 161 s
   * - ``fz_router``
     - ``abc bmc3`` (chosen)
     - PASS in 73 s
   * - ``fz_router``
     - ``abc scorr; dc2; bmc3``
     - stopped at its 55 s limit, 105 s in all
   * - ``fz_router``
     - ``btor btormc``
     - stopped by a wall-time limit of 400 s in bound 4 of 0 to 7, after 173 s
   * - ``fz_router_order``
     - ``smtbmc yices`` (former)
     - PASS in 122 s
   * - ``fz_router_order``
     - ``abc bmc3`` (chosen)
     - PASS in 68 s
   * - ``fz_router_order``
     - ``btor btormc``
     - stopped by a wall-time limit of 140 s in bound 6 (the last), after 66 s
   * - ``fz_governor_pausing``
     - ``smtbmc bitwuzla`` (kept)
     - PASS in 52 s
   * - ``fz_governor_pausing``
     - ``smtbmc yices``
     - stopped at its 41 s limit
   * - ``fz_governor_charged``
     - ``smtbmc bitwuzla`` (kept)
     - PASS in 43 s
   * - ``fz_governor_charged``
     - ``smtbmc yices``
     - stopped at its 34 s limit
   * - ``fz_governor_totals_bmc``
     - ``smtbmc boolector``
     - stopped at its 50 s limit in step 16 (the last)
   * - ``fz_ra_cam``
     - ``smtbmc yices``
     - stopped at its 60 s limit
   * - ``fz_ra_cover``
     - ``smtbmc yices``
     - stopped at its 45 s limit in step 6 (the last)
   * - ``fz_lz_roundtrip_encode``
     - ``smtbmc yices``
     - stopped at its 20 s limit in step 16 of 0 to 21
   * - ``fz_governor_both``
     - ``smtbmc bitwuzla`` (kept)
     - PASS in 10 s
   * - ``fz_governor_both``
     - ``smtbmc yices``
     - PASS in 8 s
   * - ``fz_router_credits``
     - ``smtbmc bitwuzla``
     - stopped at its 15 s limit, 38 s in all
   * - ``fz_governor_live``
     - ``smtbmc bitwuzla`` (kept)
     - PASS in 3 s
   * - ``fz_governor_live``
     - ``smtbmc yices``
     - PASS in 3 s
   * - ``fz_governor_budget``
     - ``smtbmc bitwuzla`` (kept)
     - PASS in 3 s
   * - ``fz_governor_budget``
     - ``smtbmc yices``
     - PASS in 2 s

These were not run: ``abc pdr`` on any unbounded proof, ``abc bmc3`` on the
LZ decoder, the mesh traffic, the redundancy cover and the reduced response and
multicast order proofs, boolector outside the two rows above, ``btor btormc``
on the remaining bounded proofs, and the ``--nopresat`` and ``--nounroll``
forms of ``smtbmc``. ``fz_governor_structure`` was run on its own engine only.

Other runs
~~~~~~~~~~

Other runs made while the proofs were set up and later brought up to date with
the RTL, on the same machine:

.. list-table::
   :header-rows: 1

   * - Proof
     - Setting
     - Result
   * - ``fz_governor_structure``
     - without the invariants of the registered target, pending flag, weight
       compares and one-hots
     - FAIL in the induction step in 1 s (``streams_placed``, from a release
       one-hot with two bits set), base case passed
   * - ``fz_governor_charged``, ``pausing``
     - ``scan_current`` also allowing a stream held in ``ERROR``, without
       ``scan_order`` and ``early_idle``
     - FAIL in the induction step in 2 s, from a pausing stream that is held in
       ``ERROR`` and timed out again, base case passed
   * - ``fz_governor_charged``, ``pausing``, ``both``
     - the builds' widths, exact sums, yices and bitwuzla, 10 min each
     - undecided
   * - ``fz_governor_charged``, ``pausing``, ``both``
     - the builds' widths, modular sums, yices and bitwuzla, 10 min each
     - undecided
   * - all governor totals together
     - the builds' widths, ``abc pdr``, 10 min
     - undecided at frame 4
   * - ``fz_governor_both``
     - the builds' widths, every event and weight cut free, 5 min
     - undecided
   * - ``fz_governor_totals_bmc``
     - the builds' widths, 40 steps, yices
     - steps 0 to 16 in 31 s, step 17 undecided after 3 min
   * - governor totals against one register per stream (a harness of
       ``fz_governor_totals`` alone, not kept)
     - the builds' widths, k-induction, bitwuzla and yices, 10 min each
     - undecided
   * - ``fz_governor_charged``
     - an 8-bit budget and 4-bit tile weights, yices
     - undecided after 2 min, when the run was stopped
   * - ``fz_governor_charged``, ``pausing``, ``both``, ``live``
     - a 4-bit budget and 2-bit tile weights, bitwuzla
     - charged PASS in 145 s, pausing in 59 s, both in 319 s, live FAIL in
       the induction step (pausing weights that wrap the 5-bit totals)
   * - ``fz_governor_charged``, ``pausing``, ``both``, ``live``,
       ``budget``, ``structure``
     - the proof widths, on the governor before its last timing changes
     - PASS in 31 s, 31 s, 327 s, 2 s, 2 s and 2 s
   * - ``fz_governor_structure``
     - the proof widths, without the admission pick in ``pick_weights``
     - FAIL in the induction step (``check_weight``, from an admission pick
       with two bits set), base case passed
   * - ``fz_governor_charged``, ``pausing``
     - the proof widths, ``scan_current`` without the release pick
     - FAIL in the induction step, from a timeout and a release of the same
       stream in one cycle, base case passed
   * - ``fz_governor_charged``
     - an admission that drops the release of the same cycle from the
       admitted total, in a copy of ``fz_governor_totals`` (a deliberate test
       bug)
     - FAIL in the induction step (``charged_wraps_sum``).
       ``fz_governor_totals_bmc`` on the same copy fails at step 13
       (``total_is_sum``, ``total_is_both``)
   * - ``fz_governor_pausing``
     - a pause and a paused move in one cycle that leave the paused weight in
       the pausing total, in a copy (a deliberate test bug)
     - FAIL in the induction step (``pausing_wraps_sum``)
   * - ``fz_governor_live``
     - the live budget taking a lower target at once, in a copy (a
       deliberate test bug)
     - FAIL in the induction step (``total_at_most_live``)
   * - ``fz_governor_totals_bmc``
     - the proof widths, 60 steps, yices, beside another proof
     - steps 0 to 17 in 375 s, step 18 undecided at the 10-minute limit
   * - ``fz_governor_totals_bmc``
     - the proof widths, 60 steps, bitwuzla, beside another proof
     - steps 0 to 17 in 351 s, step 18 undecided at the 10-minute limit
   * - ``fz_governor_totals_bmc``
     - the proof widths, 40 steps, ``abc bmc3``, beside another proof
     - frames 0 to 16 in 139 s of solving, each about three times as slow
       as the one before, and frame 17 undecided when the run was stopped
       26 s later
   * - ``fz_lz_roundtrip_encode``
     - encode bound of 18 cycles in place of 19
     - FAIL (``p_ended``)
   * - ``fz_lz_roundtrip_encode``
     - the token properties reading the match distance one byte too far, in a
       copy (a deliberate test bug)
     - FAIL at step 11 (``p_copy``)
   * - ``fz_lz_roundtrip_encode``
     - ``abc bmc3``
     - step 17 reached in 76 s, each step about twice as slow as the one
       before
   * - ``fz_lz_roundtrip_decode``
     - decode bound of 20 cycles, depth 22
     - PASS in 516 s
   * - ``fz_lz_roundtrip_decode``
     - yices
     - step 11 undecided after 1 min
   * - old ``fz_ra`` (CAM and cover from reset in one harness)
     - 14 steps, a free cover in place of the search, bitwuzla or ``abc
       bmc3``
     - undecided at step 13 after 5 min with bitwuzla, and at step 12 after 4
       min with ``abc bmc3``
   * - ``fz_ra_cam``
     - bounded from reset, 10 steps, ``abc bmc3``
     - step 8 undecided after 1 min, when the run was stopped
   * - ``fz_ra_cam``
     - the fail ahead's must-repair row left out of ``row_is_must``, in a copy
       of ``fz_node_ra_cam`` (a deliberate test bug)
     - FAIL in the induction step (apply stage property); ``ra_props`` on the
       same copy fails ``p_apply`` and ``p_state``
   * - ``fz_ra_cam``
     - a column made must-repair only past the free rows rather than at them,
       in a copy (a deliberate test bug)
     - PASS. The change only leaves more columns to the cover, which finds
       them, so the verdict does not change
   * - ``fz_ra_cover``
     - a candidate taken to fit only with fewer rows than are left, in a copy
       of ``fz_node_ra_cover`` (a deliberate test bug)
     - FAIL at step 6 (an unrepairable verdict with a cover)
   * - ``fz_ra_cover``
     - without the limit of entries 0 to 3 in the state property
     - undecided after 5 min with bitwuzla and after 2 min with ``abc bmc3``
   * - ``fz_router_credits``
     - without the request invariant
     - FAIL in the induction step from an unreachable state (an empty buffer
       that requests), base case passed
   * - ``fz_ra``
     - 14 steps, ``abc bmc3``
     - steps 0 to 12 in 168 s, step 13 undecided after 10 min
   * - ``fz_lz_roundtrip``
     - 44 steps, yices and bitwuzla, bytes of 0 to 15
     - step 31 reached in 257 s in the full run and in 156 s alone, and
       undecided at 300 s both times
   * - ``fz_lz_roundtrip``
     - 44 steps, ``abc bmc3``
     - not run, the model has undefined bits the engine refuses
   * - ``fz_mesh2x2_traffic``
     - 8 steps, yices (then named ``fz_mesh2x2_delivery``)
     - step 7 undecided at 300 s (steps 0 to 6 in 90 s)
   * - ``fz_mesh2x2_traffic``
     - 12 steps, yices
     - step 7 reached at 145 s, undecided at 300 s
   * - ``fz_mesh2x2_traffic``
     - 30 steps, ``abc bmc3``
     - the netlist export for the engine did not finish within 400 s
   * - ``fz_router_order``
     - a multicast head allowed into an input where it has no branch
     - FAIL at step 3: the router drops such a packet, so the harness now
       sends a multicast head only where it has a branch
   * - ``fz_router_order``
     - 8 steps, yices
     - steps 0 to 6 in 3 min, step 7 undecided after another 5 min
   * - ``fz_router_order``
     - 8 steps, ``abc bmc3``
     - frames 0 to 6 in 56 s of solving, frame 7 undecided at the 10-minute
       limit
   * - ``fz_router_order``
     - unbounded, ``abc pdr``
     - undecided at frame 5 after 8 minutes of solving
   * - ``fz_mesh2x2_delivery``
     - quiet traffic with the watched packet starting at any step, 20 steps,
       yices, with the tag compare still in the proof
     - steps 0 to 12 in 4 min, step 13 undecided 3 min later when stopped
   * - ``fz_mesh2x2_delivery``
     - as above with the start in the first cycle after reset
     - steps 0 to 16 within the 10-minute limit, step 17 undecided
   * - ``fz_mesh2x2_delivery``
     - the same at 16 steps, run again
     - steps 0 to 13 in 4.5 min, step 14 undecided at the 10-minute limit
   * - ``fz_mesh2x2_delivery``
     - as now, 16 steps, ``abc bmc3``
     - PASS in 296 s
   * - ``fz_mesh2x2_delivery``
     - as now, 20 steps, ``abc bmc3``
     - frames 0 to 18 (19 steps) within the 10-minute limit, frame 19
       undecided
   * - ``fz_mesh2x2_delivery``
     - as now, 19 steps, ``abc bmc3``, in a run of five proofs
     - frames 0 to 17 in 15 min, frame 18 undecided at the limit

Known gaps
----------

* The governor budget invariant is proved unbounded only at the proof widths,
  a 5-bit budget and 2-bit tile weights with 6-bit totals, on four streams
  and four tiles. The carries of the budget and totals above those bits and
  stream weights above 12 are not reached. At the
  builds' widths the three sum parts (``fz_governor_charged``,
  ``fz_governor_pausing``, ``fz_governor_both``) were undecided after 10
  minutes with bitwuzla and with yices, and no governor proof runs at those
  widths now, so there the invariant rests on the ``governor_props_small``
  simulation and the totals checker's assertions (``a_total_width``,
  ``a_total_sum``) in simulation.
* The bounded governor check covers 17 steps from reset. At the proof widths
  yices and bitwuzla each reached 18 steps in about 6 minutes beside another
  proof, and the 19th was undecided at 10 minutes. The depth stays at 17
  to keep a margin to the 600 s limit on a loaded machine.
* The governor proofs cut the completion timeout, the aging counts, the tile
  table and the weight results free, and run at four streams and four tiles.
* The router's flit order is a bounded check, of 8 steps in ``fz_router``
  and 7 in ``fz_router_order``, which carries about one packet per input
  through the router. It does not reach two 8-flit packets of every VC, which
  needs about 20 steps (16 flits on one input at one flit a cycle, plus the
  3-cycle pipeline). The watched-packet check at 8 steps was undecided (see
  the runs above), and ``abc pdr`` on it was undecided at frame 5 after 8
  minutes of solving, when it was stopped. An induction would need invariants that tie every
  buffer slot, both output stages and the output VC owners to the watched
  packet's place in its stream.
* The router and mesh proofs replace the clock gates by a pass-through.
* Mesh delivery is shown only for the watched packet alone in the mesh, with
  the bound of 9 cycles that the pipeline gives. Under free traffic no bound
  is shown. In the ``mesh2x2_props_small`` simulation under busy traffic a
  watched flit waited up to 111 cycles (seed 3), far beyond the former bound
  of 24. A multicast head waits for room for its whole packet without bidding,
  so a stream of short multicast packets from another input that keeps the
  downstream buffer from draining could hold it back without limit. This
  comes from reading the RTL and has not been run.
* ``fz_mesh2x2_traffic`` is bounded at 7 steps, so its checks cover one
  router hop of a flit injected in the first cycle after reset.
* Redundancy analysis is proved at 4 rows, 5 IOs and 8 entries only. At 4
  rows no more than 4 entries are ever valid, so the cover's candidates that
  hold entries 4 to 7 are not reached. The CAM's cover property (every cover
  holds the must-repair rows and columns) has no simulation form.
* The LZ decoder part allows only streams whose tokens a correct encoder may
  give, and has no simulation form of that assumption. Both LZ parts run at
  an 8-byte window and 12-byte messages only.

Proofs not built yet
--------------------

The one-write-one-read banking of ``fz_stream_buffer`` (no refused pair, and
read data equal to the data last written at that address) has no harness yet
and is not run.
