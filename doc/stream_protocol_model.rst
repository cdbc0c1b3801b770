Stream protocol model
=====================

The messages between the governor, the injection scheduler and the nodes
were model-checked in Murphi before the pause logic was written. The model,
``dv/model_check/fz_stream_protocol.m``, holds two nodes and two streams: a
scan stream over both nodes and an MBIST stream over node 1, so the two tile
sets share one node. It checks the budget invariant, that no stream is
released while a node of it still runs, that every paused stream is resumed
or aborted, and that the protocol never deadlocks.

What the model holds
--------------------

The governor keeps the state of each stream (queued, admitted, pausing,
paused, done, error and held), the number of done responses still expected,
the number of tiles that still have to answer a pause, the live budget and the
target. The scan stream weighs 2 and the MBIST stream 3. The target starts at
3, the tester may write it twice to any value from 1 to 3, and then writes it
back to 3. The two streams are opened in either order, and node 0 may be
harvested.

The rules are the steps of the specification, each one atomic:

* A raise of the target raises the live budget at once.
* While the target is under the live budget and the admitted total is over
  the target, the youngest admitted stream that may pause moves to pausing.
  A scan stream whose end marker is out may not pause, an MBIST stream may.
  The tiles that still have to answer are those that have not sent done.
* The live budget takes the target once admitted plus pausing fit under it.
* A pausing stream whose every tile has answered becomes paused.
* Without a pending decrease, the oldest paused stream within the live budget
  resumes when it fits. While such a stream waits, no queued stream is
  admitted. A paused stream over the live budget neither resumes nor blocks.
* A queued stream is admitted when its tiles are free and it fits. A stream
  passed over once is aged and blocks younger streams, unless it is over the
  live budget or needs a tile of a paused stream.
* The completion timeout may fire at any time for an admitted stream whose end
  marker is out, and for a pausing stream. The stream goes to error and an
  abort marker is wanted.
* The scheduler sends the setup marker, the two data packets of the scan
  stream, the end marker (picked and injected in two steps, so a pause can be
  chosen between them), the pause marker, the resume marker and the abort
  marker. Each is appended to the ordered queue of every node of the set.
* A node takes its queue in order. It answers a pause marker with a paused
  response when it runs, ignores pause and resume markers once it has sent
  done, and answers an end or abort marker with done. An MBIST node sends
  done when its engine finishes after the end marker. A harvested node never
  runs the engine and sends done at the end marker.
* Responses of a node reach the governor in order.
* When both streams are over and every queue is empty, the model starts again.

A message that a state does not expect is an error: a setup marker to a node
that already has the stream or runs another stream, a data packet or end
marker to a node that does not run the stream, a pause marker to a paused
node, a resume marker to a running node, an abort marker to a node that never
had the stream, a done response for a stream that expects none, and a paused
response for a stream that is not pausing or in error.

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - How it is checked
   * - admitted plus pausing at or under the live budget
     - invariant
   * - no stream released while a node of it still runs
     - invariant: a done or released error stream has no running or paused
       node
   * - a paused stream has no running node
     - invariant
   * - every paused stream is resumed or aborted
     - liveness: from every state a state without a paused stream is
       reachable
   * - every stream finishes
     - liveness
   * - no deadlock
     - the checker's search for a state without a successor

Each case the model was built for must be reached. These are cover
properties, and a cover that is never hit fails the run: the scan stream
paused, the MBIST stream paused, a timeout while pausing, a pause chosen while
the end marker is on its way, an aged stream flagged, a pause marker reaching
a finished node, and a harvested node answering a pause marker.

Decisions
---------

Writing the model forced these rules, which the RTL follows.

* A tile that has already sent done counts as having answered the pause. The
  count of tiles to answer is taken when the stream starts pausing, and a done
  response while pausing counts as an answer.
* A pausing stream whose last done response arrives completes and is
  released, whether or not it had become paused.
* The scheduler decides on the pause marker from its own end-marker flag. A
  scan stream whose end marker was picked before the pause gets no pause
  marker, and its done responses answer the pause.
* Paused streams within the live budget resume before any queued stream is
  admitted, oldest first, and only while no decrease is pending.
* A paused stream over the live budget does not hold back queued streams, and
  an aged stream that needs a tile of a paused stream does not block.
* The completion timeout also runs for a pausing stream, so a tile that never
  answers a pause cannot hold the live budget up. The abort marker may follow
  any marker once the setup marker is out.

What the model leaves out
-------------------------

* Time and the pipelines of the governor and scheduler. The one-per-cycle
  rates, the credit and pacing rules and the two data slots of a node are
  covered by the unit tests.
* Weights and budgets are scaled to 2, 3 and 1 to 3.
* The MBIST stream has one node, so a finished MBIST node and a paused one in
  the same stream do not meet in the model. The governor test covers that case
  (phase 8 of ``governor_small`` and ``governor_large``).
* Data of the MBIST stream, register packets, repair packets, reset and the
  release by a state word write.
* Egress. Events are not modelled.

Result
------

The figures below are from one run of ``make model``'s commands (rumur
2025.02.02) on a machine shared with other jobs. Every cover was hit.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - stream protocol model
     - 443,856
     - 1,527,752
     - 21 s
     - No error found

The first complete run stopped with a full node queue, after a timeout of the
MBIST stream left its markers queued at node 1 while the scan stream sent its
own. The queue of the model was too short for two streams (six entries), which
is a fault of the model, and it now holds eight. A run with two data packets
and sticky cover flags took 194 s for 16.3 million states, so the covers were
rewritten as conditions on the state.

No counterexample against the protocol as specified was found. To show that
the model can fail, two deliberate faults were planted, each in a copy of the
model, and both were caught.

.. list-table:: Deliberate model faults
   :header-rows: 1

   * - Fault
     - Result
   * - an aged stream blocks younger streams and paused streams even when it
       needs a tile of a paused stream (the rule of the first plan)
     - deadlock after 21,775 states: the scan stream is aged, the MBIST stream
       is paused on node 1, the budget is back at 3 and nothing can move
   * - a paused stream resumes only when its weight is under the live budget
     - deadlock after 4,395 states

The first of these is the case of the design review's finding R5, and it is
replayed by phase 7 of the governor test. A third copy, in which done
responses did not count as pause answers and the timeout did not run while
pausing, found no error, because in this model a finished node always
implies an end marker that is out, and the stream then completes. Phase 8 of
the governor test covers the MBIST case in which it matters.

Running the model
-----------------

``make model`` runs every model in ``dv/model_check``, this one included, as
described in the mesh flow-control model chapter. The liveness properties were
not shown to fail by a planted fault; the two planted faults above were caught
by the deadlock search first.
