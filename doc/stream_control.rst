Stream control and power governor
=================================

The controller turns your stream commands and data packets into stream traffic
in the mesh, charges every stream to the power budget before its first packet
leaves, and collects the responses that come back. Five units do this work.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``fz_stream_ctrl``
     - stream table, stream buffer, tester credits, pacing, injection into router (0,0)
   * - ``fz_governor``
     - tile table, tile sets and weights, admission, aging, budget decrease, pause and
       resume, done counting, completion timeout
   * - ``fz_resp_sink``
     - takes every response flit from the mesh and dispatches it
   * - ``fz_repair_dist``
     - sends every tile its repair field at boot and raises repair-done
   * - ``fz_boot_bist``
     - opens, bounds and counts the bands of the power-up memory test

The governor keeps the stream table itself and places each of its other
functions in a module of its own, each with a bound checker. The wide adders
and compares of the totals and of admission sit in ``fz_governor_fit``, which
has no registers and is placed inside ``fz_governor_totals``. It is a unit of
its own so that the equivalence proof can take it alone and leave it as a
black box in the rest of the governor. The totals checker covers its results.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``fz_governor_tiles``
     - tile table and busy-tile map
   * - ``fz_governor_weight``
     - tile-set size and weight of each opened stream, in OPEN order
   * - ``fz_governor_age``
     - age matrix and the age-ordered picks
   * - ``fz_governor_admit``
     - admission walk over the queued streams
   * - ``fz_governor_decrease``
     - pause, paused and resume picks
   * - ``fz_governor_release``
     - release of finished streams and of streams cleared by a state word write
   * - ``fz_governor_timeout``
     - completion timeout scan
   * - ``fz_governor_totals``
     - ``ADMITTED_WEIGHT``, ``PAUSING_WEIGHT``, the live budget and the pending decrease
   * - ``fz_governor_fit``
     - next totals and every weight compare against the live budget, for the
       totals and for admission

Life of a stream
----------------

You open a stream with an OPEN command, send its data packets against credits
and close it with a CLOSE command. The stream is queued at OPEN. Once its tile
set and weight are known and both fit, the governor admits it, and the
controller sends a setup marker into the mesh followed by the data packets as
the nodes can take them. After CLOSE, once the last data packet has left the
stream buffer, an end marker follows. Every tile of the set answers the end
marker with a done response, and when the last one is in, the stream is
released and a done event goes out on egress. When ``BUDGET`` is lowered, an
admitted stream may be paused and later resumed on the way.

.. list-table::
   :header-rows: 1

   * - State
     - Value
     - Meaning
   * - ``FREE``
     - 0
     - never opened since the last core reset
   * - ``QUEUED``
     - 1
     - opened, waiting for admission
   * - ``ADMITTED``
     - 2
     - charged to the budget, tiles held, packets flowing
   * - ``PAUSING``
     - 3
     - chosen to pause, its pause marker sent or on its way, tiles still answering
   * - ``PAUSED``
     - 4
     - every tile answered the pause marker or had sent done, tiles still held
   * - ``DONE``
     - 5
     - every tile answered, released
   * - ``ERROR``
     - 6
     - completion timeout expired

A stream is free for a new OPEN in state ``FREE`` or ``DONE``, and in state
``ERROR`` once it has been released and its abort marker has entered the
injection queue (see Injection).

Commands
--------

Commands arrive as class 0 packets. An OPEN is accepted only when all of the
following hold:

* word 0 kind is 1 and the packet has exactly two payload words,
* the divisor is 2 to 16 and the mode is 0 (scan) or 1 (MBIST),
* the stream is free, no credit or event message of its previous use is still
  waiting for egress, and no abort marker of its previous use is still waiting
  to enter the injection queue.

An accepted OPEN stores the rectangle, tile type, per-tile weight, mode,
format, compare enable, soft-repair flag, divisor, shift count and capture
window, gives the stream four packet credits and clears its statistics. The
boot flag of word 0 is stored clear, so only the bands of the power-up memory
test carry it. A CLOSE is accepted when
word 0 kind is 2 and the stream is open and not yet closed. Any other command
is dropped and counted in ``ERR_BAD_COMMAND``. A dropped OPEN is also answered
with a rejected event of its own, while a dropped CLOSE or unknown command is
not. Up to 15 rejected events of one stream can wait in the controller,
besides up to two that have been passed to egress and not yet taken. An OPEN
rejected while 15 wait gets no event, and only ``ERR_BAD_COMMAND`` counts it.

Data packets
------------

A scan data packet (class 1) for a stream that is open and not closed is
stored in the stream's region of the stream buffer. Its header is rebuilt at
injection with the rectangle and type given at OPEN, so the addressing you send
with the data does not matter beyond the ingress checks. Data for a stream that
is not open, including data after its CLOSE, is dropped whole and counted in
``ERR_NO_STREAM``. Data may be sent before the stream is admitted and waits in
the buffer. Data for an MBIST stream is handled like scan data.

A data packet can follow its OPEN directly. Its header then waits one cycle at
ingress, because the accepted OPEN clears the stream's slot pointers, pacing
model and injection counters in the cycle after the command completes, and a
slot taken in that cycle would be lost. The wait costs one cycle per OPEN and
no throughput otherwise.

Credits
-------

Every stream owns a region of four packet slots. It starts with four credits
at OPEN, and a data packet uses one. A slot is freed, and its credit returned,
when the last word of its packet has been read from the buffer for injection.
Credits are returned in tester-credit responses (subtype 8) whose word 0 holds
the number of credits, from 1 to 4. Credits freed while an earlier credit
response of the stream has not yet been passed to egress are added to it.

A data packet sent without a credit is held at ingress until its stream frees a
slot. Note that the port bridge delivers stream packets in order. A held packet
of one or two payload words is taken whole into stream control, so the register
packets behind it go on up to the next stream packet, which waits with every
packet behind it. A longer held packet stops every later ingress packet.
``s_axis_tready`` falls once the bridge's own buffer is full. If the stream has
not been admitted yet, ingress stays held until it is admitted and its first
packet leaves. A tester that keeps to its credits never sees this hold.

Stream buffer
-------------

The stream buffer holds 2,048 words of payload in two single-port banks of
1,024 x 32, one for even and one for odd word addresses. Headers are not
stored, only each slot's length. Payload word w of slot k of stream s is at
bank row ``s * 16 + k * 4 + w / 2``, in the even bank when w is even.

Both banks are always accessed together at one row, and the cycles alternate
between a write cycle and a read cycle. The write side collects two payload
words (one for the last word of an odd-length packet) and writes the pair in a
write cycle. The read side reads a pair in a read cycle and sends the two words
over the next two cycles. A packet of n payload words takes n + 1 cycles at
ingress and at injection and needs ``ceil(n / 2)`` pair accesses, which is
never more than one access every second cycle, so reads and writes never meet
on a bank and both sides move one word per cycle. Pairs wait in a four-entry
queue for their write cycle. Its bound checker asserts that the queue never
refuses a pair. The first pair read of a packet is issued in the cycle its
header is queued for injection, so back-to-back 8-word packets leave without
a gap.

Injection
---------

The scheduler picks one packet per cycle, round-robin over the streams that
have something to send. For each stream the order is the setup marker after
admission, then its data packets in arrival order, then the end marker once
CLOSE has arrived and every slot is empty, then an abort marker if the
completion timeout expires. A pause and a resume (see Budget decrease) add
their markers into this order.

.. list-table::
   :header-rows: 1

   * - Marker
     - Payload
   * - setup
     - word 0 as the OPEN word 0 with kind 1, word 1 as the OPEN word 1
   * - end
     - word 0 as the OPEN word 0 with kind 2
   * - pause
     - word 0 as the OPEN word 0 with kind 3
   * - resume
     - word 0 as the OPEN word 0 with kind 4
   * - abort
     - word 0 as the OPEN word 0 with kind 5

Markers carry the stream's OPEN rectangle and type.

Abort markers are picked first. While any stream has an abort marker that can
be sent, the round-robin pick is made among those streams only, and every
setup marker and data packet waits. An abort marker can be sent once the
stream's setup marker has been picked, or at once if the stream has been
released before that. A stream that also waits to send its resume marker
sends the resume marker first.

The rule exists because a node does not compare the stream number of a marker
with the stream it runs. An abort marker stops whatever stream the node runs,
so the abort of a stream must reach each of its tiles before the setup marker
of any stream that is admitted onto one of them later. The governor requests
the abort when the stream goes to ``ERROR``, which is before either release (by
the last done response or by a write of 0 to the state word), and a tile of the
stream can be given to another stream only after the release. From the
release on, the abort marker can be sent, so it is picked ahead of that
stream's setup marker. Stream packets enter router (0,0) in the order they are
picked, and every multicast packet reaches a given tile on the same XY path
over the multicast VC, so the abort marker arrives first at every tile. A
node that has finished the stream ignores the marker, and one that still runs
it stops and answers with a done response. Each pending abort marker delays
the other streams by one pick, and at most one abort marker per stream number
can wait.

The injector reads the header and word 0 of a marker from the stream table
when it takes the marker from the scheduler, and places the finished marker in
its eight-word injection queue. An OPEN of the stream number is refused until
the abort marker has entered that queue, because an OPEN accepted earlier
would give the abort marker the new rectangle and type. The setup marker of the
reopened stream is picked only after its admission, so it follows the abort
marker on the link.

Each stream is paced so that no node ever holds more than its two data slots
of the stream. The controller models the consumption from the setup marker on:
one record (24 bits for compare records, 8 bits for load-only records) is
consumed every divisor cycles while bits are outstanding, and after every shift
count records no record is consumed for the capture window. Packet k (counting
from 0) is sent only once the model has consumed every bit of packet k - 2,
which is the time the node frees the slot that packet k will use. In the
controller this is the test that the outstanding bits are at or under the
payload bits of the last packet sent, so the first two packets leave at once.

The nodes start shifting when the first packet arrives, which is the mesh
latency after it was sent, and every later packet takes the same latency. The
rule therefore places packet k at the node no earlier than its slot frees, at
any distance, and about one packet time before it is needed. The packet time
of a full packet is 224 / R records (R the record bits) times the divisor,
plus the capture window once every shift count records. For example, a
compare stream with divisor 2 has a packet time of about 19 cycles, and a
load-only stream with divisor 16 one of 448 cycles. A packet therefore never
waits at the head of a hub's shared multicast input for a slot, and it cannot
hold up another stream's packets there.

The bound on the lead is two packets: at any time the bits sent but not yet
consumed by the model are at most the payload of the last two packets.

Pacing is open-loop. A node that runs behind the model, because a full fail
queue holds its strobes, falls behind by that much, and its next packet then
waits at the hub input for a slot. A packet that waits on the link behind
other streams' packets arrives correspondingly later, and the fast stream
loses strobes when that wait exceeds one packet time.

Stream packets, the bridge's register packets (class 2 on VC 2, classes 3 and
4 on VC 0) and repair packets (class 5 on VC 0) share the link into router
(0,0) and are merged at packet boundaries, round-robin. A packet on VC 2 starts
only when the VC has room for all of it (12 credits at reset). A packet on
VC 0 sends each word when it has a credit (4 at reset).

Tile table
----------

The governor keeps one word per tile at ``REG_TILE_WINDOW + 4 * tile``, where
tile is ``ty * G + tx``. An access to a tile outside the build answers with an
error.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 3:0
     - type
     - RO
     - tile type from the tile's repair-loaded response
   * - 4
     - harvested
     - RW
     - tile is not charged to the budget
   * - 5
     - type valid
     - RO
     - a repair-loaded response has arrived since the last core reset

Admission
---------

The tile set of a stream is every tile inside its rectangle whose type is
valid and matches (type 15 matches every tile). Its weight is the per-tile
weight times the number of tiles of the set that are not harvested, saturated
at 65,535. The governor computes tile sets and weights in OPEN order in a
four-stage pipeline that takes one stream per cycle, so a stream's weight is
known 4 cycles after it reaches the head of that queue in both builds. The
harvested bit is read once, in the cycle after the stream leaves the queue, so
set it before you open a stream that covers the tile. A later change of the
bit changes neither the weight nor the tile set of a stream that is queued
with its weight known, admitted, pausing or paused; such a stream keeps the
weight it was given and is released with it. The change applies to every stream whose
weight is computed afterwards. A harvested tile stays in the tile set, so it
is still held by the stream and still sends its done response.

Weights are computed only after repair-done. After every core reset the
distributor loads every tile and repair-done is raised when all tiles have
answered, so a stream opened in the first cycle after reset is queued and then
charged with the full tile table.

Queued streams whose weight is known are examined in rounds, oldest first. In
every cycle the governor picks the oldest stream not yet examined in the round,
leaving out streams whose weight is over the budget that is left (the live
budget minus ``ADMITTED_WEIGHT`` and ``PAUSING_WEIGHT``) unless they are aged,
and checks the picked stream's tile set and weight two cycles later. A new
round starts after every admission, every release and every block by an aged
stream, and when no stream is left to pick. The oldest stream that fits after
a release is therefore admitted 3 cycles after the release. A stream is
admitted when all of the following hold:

* repair-done is set and no budget decrease is pending,
* no paused stream waits to resume (a paused stream whose weight is at or under
  the live budget),
* no tile of its set is held by a stream that is admitted, pausing, paused or
  in error and not yet released,
* ``ADMITTED_WEIGHT`` plus ``PAUSING_WEIGHT`` plus its weight is at or under
  the live budget.

A stream that does not fit is passed over, so younger streams that fit go
ahead of it. The age of a stream is its OPEN order, and it is used everywhere
below.

``ADMITTED_WEIGHT`` holds the admitted streams and the streams in error that
have not been released, ``PAUSING_WEIGHT`` the pausing streams. Paused streams
are in neither. Every cycle ``ADMITTED_WEIGHT`` plus ``PAUSING_WEIGHT`` is at
or under ``LIVE_BUDGET``.

Aging
-----

Each time a stream is admitted, every older stream that is still queued counts
one pass. A stream whose count has reached ``AGE_LIMIT`` is aged. When the
admission walk reaches an aged stream that it cannot admit, the walk starts
again from the oldest stream, so no younger stream is admitted until the aged
one fits. An admission that ages a stream starts the next round one cycle
later than usual, so the newly aged stream is seen as aged from the first pick
of that round. Two cases are exempt, and the stream is flagged instead of
blocking:

* its weight is over the live budget,
* a tile of its set is held by a paused stream.

A flag is set or cleared each time the walk examines the stream, and cleared
at admission. A paused stream whose weight is over the live budget is flagged
as well. ``STATUS.stream_flagged`` is set while any stream is flagged, and bit
9 of a stream's state word shows its own flag. ``AGE_LIMIT`` resets to 16, and
0 turns aging off. The count saturates at 255.

Budget decrease
---------------

The ``BUDGET`` register holds the target, and ``LIVE_BUDGET`` the budget that
admission and the invariant use. The governor reads ``BUDGET`` a cycle after
it changes. A target at or over the live budget is then taken at once, in the
next cycle. A lower target is taken in two phases, and
``STATUS.budget_pending`` is set until it is taken.

In the first phase, admission and resumes stop. While ``ADMITTED_WEIGHT`` is
over the target, the youngest admitted stream that may pause moves to
``PAUSING``, one stream per cycle. Its weight moves from ``ADMITTED_WEIGHT`` to
``PAUSING_WEIGHT``. A scan stream whose end marker has been sent may not pause
and stays charged until it is done. An MBIST stream may pause at any time
before it is done. Streams in error are never paused, and neither is a stream
with an empty tile set, because no tile would answer its pause marker and its
paused event could leave ahead of its admitted or resumed event. The first
stream moves
at most 4 cycles after ``BUDGET`` changes.

The scheduler sends no more data of a pausing stream and sends its pause
marker after its last data packet. If the setup marker has not left yet, the
pause marker follows it. A scan stream whose end marker was already picked
when the pause came gets no pause marker, and its done responses answer the
pause.

In the second phase the governor waits for answers. A pausing stream becomes
``PAUSED`` when every tile of its set has either answered the pause marker with
a paused response or sent its done response, before or after the pause (a
finished node ignores pause and resume markers, and a harvested node answers
at once). Its weight then leaves ``PAUSING_WEIGHT``, and a paused event is
sent. A pausing stream whose last done response arrives after its end marker
is done and released instead.

The live budget takes the target, and ``budget_pending`` clears, 1 cycle after
``ADMITTED_WEIGHT`` plus ``PAUSING_WEIGHT`` is at or under the target. A new
target written while a decrease is pending starts over from the current
state: a target at or over the live budget is taken at once, and the streams
that are already pausing go on to pause. Streams are never paused once the
pending decrease is over.

Resume
------

Without a pending decrease, the oldest paused stream whose weight is at or
under the live budget is resumed once ``ADMITTED_WEIGHT`` plus
``PAUSING_WEIGHT`` plus its weight fits under the live budget and its paused
event has left on egress. Its weight returns to ``ADMITTED_WEIGHT``. While such
a stream waits, no queued stream is admitted, and a younger paused stream does
not overtake it. Resumes take at least 2 cycles each. A paused stream over the
live budget waits, is flagged and holds back nothing.

A resumed stream sends its resume marker before anything else, then its data
from the first packet not yet sent, and its end marker when it is due. Its
weight is the one computed at OPEN, whatever the harvested bits say now.

What you see during a decrease
------------------------------

The table lists what you observe at the ports and registers when you lower
``BUDGET`` below ``ADMITTED_WEIGHT`` and raise it again later.

.. list-table::
   :header-rows: 1

   * - Step
     - Ports and registers
   * - write of the lower target
     - ``STATUS.budget_pending`` set from the second cycle after ``BUDGET``
       changes, ``LIVE_BUDGET`` unchanged, no stream admitted
   * - streams chosen
     - ``ADMITTED_WEIGHT`` falls and ``PAUSING_WEIGHT`` rises by each chosen
       stream's weight, youngest first, one stream per cycle; their state
       words read 3
   * - pause markers
     - one per chosen stream on the multicast VC after its last data packet
       (none for a scan stream whose end marker was already picked)
   * - answers
     - each chosen stream's state word reads 4 once its tiles have answered,
       ``PAUSING_WEIGHT`` falls by its weight and a paused event leaves egress
   * - target reached
     - ``LIVE_BUDGET`` equals ``BUDGET``, ``budget_pending`` clears and the
       budget-reached interrupt cause is set
   * - raise
     - ``LIVE_BUDGET`` follows at once; paused streams are resumed oldest
       first, each with a resume marker on the link and then a resumed event,
       their state words read 2 and ``ADMITTED_WEIGHT`` rises; queued streams
       are admitted after them

The paused-cycle word of a stream counts every cycle in which its state word
reads 3 or 4.

Bound on the decrease
---------------------

The time from a write of a lower target to the live budget taking it is
bounded when no stream in error holds weight or waits to send its abort
marker, no stream times out before the target is taken, and the multicast VC
into router (0,0) is not held by the mesh. With n streams to pause, H the
largest hop count from router (0,0) to a tile of those streams, N the number
of their tiles, R the record bits, D the divisor, S the shift count and W the
capture window of the slowest of them, and B the bound on the other responses
given below, it is at most

``T = (4 + n) + (40 + 2n) + 3H + (ceil(448 / R) * D + ceil(ceil(448 / R) / S) * W) + 3H + N + B + 4``

cycles. The terms are the choice of the pausing streams, the wait of the pause
marker on the link (the eight-word injection queue, two queued descriptors
of eight words, one packet of each other link source and the markers of the
other chosen streams), the mesh latency to the farthest tile at 3 cycles per
hop, the records a node may still hold (pacing keeps
at most two packets, 448 bits, ahead of it), their capture windows, the way
back, one cycle per paused response at the response sink, the other
responses, and the governor's own latency. An MBIST node stops at its next
operation boundary instead of shifting. A scan stream whose end marker was
out stays charged until done, which is bounded by the same drain term.

Every response shares one VC into router (0,0), and the sink takes one flit
per cycle, so each response flit that the sink takes before the last paused
response puts that response back by at most one cycle. You compute the bound
B on those flits from your own settings:

``B = 3F + 6M + Q``

.. list-table::
   :header-rows: 1

   * - Term
     - Counts
   * - F
     - for every stream that is open at the write (opened and not released,
       queued and paused streams included) and sends compare records with
       compare enabled, and for every tile of its set, the smaller of the
       node's ``FAIL_LIMIT`` and the record slots of the stream's data
       (32 bits per payload word divided by R, rounded down)
   * - M
     - the tiles of those open streams, of any mode, whose CLOSE is sent before
       the target is taken
   * - Q
     - the response flits of the register packets that are not answered at
       the write or are sent before the target is taken: one per write
       acknowledge, and one plus the words read per read

A fail entry is three flits and a done response six. A node logs at most
``FAIL_LIMIT`` fail entries in a stream and at most one per slot, and sends
its done response only after the end marker, which follows the CLOSE. Queued
and paused streams are counted because one can still be admitted or resumed
in the cycles before the governor reads ``BUDGET``. No stream is admitted or
resumed after that while the decrease is pending, and a released stream has
no response left in the mesh. With ``FAIL_LIMIT`` at its reset value of
65,535, F can reach 65,535 for each tile, so set the limit to the fail
entries you need before you lower the budget. With ``FAIL_LIMIT`` at 0, no
stream closed and no register packet unanswered, B is 0.

For example, three compare streams (R = 24) at divisor 4 that cover the 256
tiles of the large build between them, with a shift count of 100, no capture
window, ``FAIL_LIMIT`` at 0 and no stream closed or register packet sent, give
T = 7 + 46 + 42 + 76 + 42 + 256 + 0 + 4 = 473 cycles. With a ``FAIL_LIMIT`` of
3 in every node, F is 768 and T is 473 + 2,304 = 2,777 cycles.

The governor's own terms were measured by ``make test`` (``governor_small``
and ``governor_large``, phase 6): the first stream moved to pausing 3 cycles
after ``BUDGET`` changed and the second in the next cycle, and the live budget
took the target 3 cycles after the last paused response reached the governor.
The top-level budget tests check the whole bound, with B computed from the
settings of each run.

Done and timeout
----------------

Every tile of the set, harvested or not, sends one done response for the
stream. When the last one has arrived and the end marker has been sent, the
stream goes to ``DONE``, its tiles and weight are released and a done event is
sent. A stream with an empty tile set is done when its end marker has been
sent.

The completion timeout runs only while nothing is left to inject: for an
admitted stream from its end marker, or from its last resume if that came
later, and for a pausing stream from the cycle it was chosen to pause. A
paused stream is not timed. If the stream is not done, or not paused,
``STREAM_TIMEOUT`` cycles later, it goes to ``ERROR``, an error event is sent
and an abort marker follows its last marker. A pausing stream that times out
moves its weight back to ``ADMITTED_WEIGHT``, so a pending decrease waits for
its tiles to answer the abort. Streams are checked one per cycle in turn and
the check is pipelined over five cycles, so the error is raised between 1 and
70 cycles after the timeout expires. The check takes the stream's state a
cycle before it acts. If the stream is picked to pause, to become paused or to
resume in that cycle, or is released, or its end marker or OPEN arrives, the
check is put off to the stream's next turn, 64 cycles later (4 in the small
build). A ``STREAM_TIMEOUT`` of 0 disables the check.

A node that receives the abort marker stops the stream and answers with its
done response, and a node that had already finished ignores the marker. The
stream keeps its tokens, its tiles and its number until every tile of its set
has sent its done response, or until a core reset. It is then released
without another event. Its tokens stay in ``ADMITTED_WEIGHT`` all that time,
so nodes that are still running stay charged and their tiles cannot be given
to another stream, and a late done response can never be counted for a
reopened stream.

Writing 0 to its state word releases a stream in error at once. Use it only
for a tile table that names a tile the stream never reached, because the
tokens and tiles are given back while the nodes that did get the stream may
still be running. The abort marker is sent even when this release comes first,
and the stream number cannot be opened again until the marker has entered the
injection queue. A node that was still running answers the abort marker with a
done response that carries the stream number. If the number has been opened
again and admitted by then, that response is counted for the new stream, so
after this release you should open a different stream number while any node
of the released stream may still be running.

Events
------

Events and credits leave on egress as controller-made responses and wait for
egress room rather than being dropped.

.. list-table::
   :header-rows: 1

   * - Event
     - Sent when
   * - admitted (1)
     - the last word of the stream's setup marker has gone into router (0,0)
   * - paused (2)
     - the stream became ``PAUSED``
   * - resumed (3)
     - the last word of the stream's resume marker has gone into router (0,0)
   * - done (4)
     - the stream is released after its last done response
   * - error (5)
     - the completion timeout expired
   * - rejected (6)
     - an OPEN was dropped, one event per OPEN

The admitted event of a stream therefore leaves egress at least 2 cycles after
the setup marker's last word was on the link into router (0,0), and the same
holds for a resumed event and its resume marker. A stream is resumed only
after its paused event has left egress, so the events of one stream leave in
the order admitted, then paused and resumed in pairs, then done or error. A
message has left egress once its last beat has been taken on the egress port,
with ``m_axis_tvalid`` and ``m_axis_tready`` both high. A message in the
port's output register has not left.
Within one stream, waiting messages leave in the order admitted, credit,
resumed, paused, rejected, then done or error. Streams are served round-robin,
so messages of different streams leave in no fixed order.

Response sink
-------------

The sink takes one response flit per cycle from router (0,0) and returns its
credit in the next cycle.

.. list-table::
   :header-rows: 1

   * - Response
     - Outcome
   * - fail entry
     - to egress when the whole packet fits, else dropped, counted in
       ``ERR_EGRESS_DROP`` and in the stream's egress drops
   * - read data, tag 0 to 31
     - to egress into room the bridge reserved for it, or, once the read
       timeout has given that room back, to egress when it fits, else
       dropped and counted in ``ERR_EGRESS_DROP``
   * - read data, tag 32 to 63
     - discarded (no unit reads inside the controller yet)
   * - write acknowledge
     - to egress when it fits, else dropped and counted in ``ERR_EGRESS_DROP``
   * - done
     - counted by the governor, sums added to the stream statistics
   * - repair loaded
     - fills the tile's type, counted for repair-done
   * - paused
     - counted by the governor as the tile's answer to a pause marker
   * - other subtypes
     - discarded

Stream window
-------------

Each stream has 16 words at ``REG_STREAM_WINDOW + 64 * stream + 4 * word``.
Counters are cleared at OPEN, and a stream not opened since the last core
reset reads 0 in words 5 to 10. Words 12 to 15 read 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Meaning
   * - 0
     - state
     - 2:0 state, 3 closed (kept until the next OPEN), 4 end marker sent, 7:5 buffered packets, 8 held in
       error, 9 flagged, 24:16 done responses still expected
   * - 1
     - packets injected
     - data packets sent into the mesh
   * - 2
     - flits injected
     - words of those packets, headers included
   * - 3
     - admitted cycles
     - cycles from admission to release, pauses included, or to now before the release
   * - 4
     - paused cycles
     - cycles in ``PAUSING`` or ``PAUSED`` since OPEN
   * - 5
     - shift slots
     - sum of done word 0
   * - 6
     - lost strobes
     - sum of done word 1
   * - 7
     - fails
     - sum of done word 2
   * - 8
     - overflows
     - sum of done word 3
   * - 9
     - egress drops
     - fail entries of the stream dropped at egress
   * - 10
     - capture errors
     - sum of done word 4
   * - 11
     - charged weight
     - the weight computed for the stream

The window is read-only except for word 0 of a stream in error that has not
been released, where writing 0 releases the stream. Any other write answers
with an error.

Repair distribution
-------------------

After every core reset the distributor sends each tile, in tile order, its
640-bit repair field as three unicast repair packets with the field's words 0
to 6, 7 to 13 and 14 to 19. It takes the fields from the fuse reader as 20
words per tile, tiles in increasing order. A tile that the reader does not
send is loaded with zeros once the reader reports the end of its image, which
is also what a blank fuse array gives. Repair-done is raised when
as many repair-loaded responses as there are tiles have arrived. A packet is
offered to the link only when all of it has been built, so the link is never
held by a half-built repair packet.

Power-up memory test
--------------------

With the ``boot_test`` strap high at reset release, ``fz_boot_bist`` tests the
memories of every tile after the repair boot. It divides the tile grid into
bands of whole rows and runs one internal MBIST stream per band. The bands
are queued together and admitted by the governor like tester streams, under a
budget of their own, so that the power-up test never draws more than the
build allows.

Build constants
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
     - Meaning
   * - ``BOOT_BAND_ROWS``
     - 2
     - 1
     - tile rows per band
   * - ``BOOT_BANDS`` (B)
     - 8
     - 4
     - bands, stream numbers 0 to B - 1
   * - ``BOOT_BAND_TILES`` (n)
     - 32
     - 4
     - tiles per band
   * - ``BOOT_WEIGHT``
     - 8
     - 8
     - per-tile weight of a band in the build's table
   * - ``BOOT_BUDGET``
     - 512
     - 64
     - limit on the admitted and pausing weight of the bands

The boot table gives a per-tile weight and, for each of the 16 tile types, a
memory enable, a background, an element count, 16 march elements and 16
geometries, each field in the format of the node register that holds it
(``MBIST_CONTROL``, ``MARCH_ELEMENT`` and ``GEOMETRY``). The build's table
(``BUILD_BOOT_TABLE`` in ``fz_pkg``) gives every tile type March B with a
solid background over 16 memories of 1,024 rows of four 72-bit words. Its
five elements are w0 ascending, then r0 w1 r1 w0 r0 w1 ascending, r1 w0 w1
ascending, r1 w0 w1 w0 descending and r0 w1 w0 descending, all in fast-column
order. The parameter ``BOOT_TABLE`` of ``fz_top`` replaces the table
in simulation, so that a test can shrink the memories, and synthesis builds
the build's table only. Elaboration refuses a table with a field outside the
range of its register, a weight of 0, or a band whose weight (n times the
per-tile weight) is over ``BOOT_BUDGET``.

Sequence
~~~~~~~~

At repair-done ``fz_boot_bist`` opens the bands in B consecutive cycles, band
b first in age order before band b + 1. Band b is stream b. It covers tile rows
``b * BOOT_BAND_ROWS`` to ``b * BOOT_BAND_ROWS + BOOT_BAND_ROWS - 1`` across
the whole grid with tile type 15, and runs in mode 1 (MBIST) with the table's
per-tile weight. Its word 0 carries the boot flag (bit 23) and the soft-repair
flag (bit 22), divisor 2 and kind 1, and its word 1 is 0. Each band is closed
as soon as it is opened, so its end marker follows its setup marker. A band
sends no data, and no register packet is sent for the test.

The governor admits bands as it admits tester streams, oldest first and under
the same tile, pause and resume rules, except that every weight compare uses
the smaller of ``LIVE_BUDGET`` and ``BOOT_BUDGET`` in place of the live
budget. Every cycle of the sequence, ``ADMITTED_WEIGHT`` plus
``PAUSING_WEIGHT`` is at or under that smaller value. A budget decrease pauses
bands like any MBIST stream, and each node halts at an operation boundary.

A band can be closed untested, so that the sequence always ends:

* a queued band whose weight is over ``LIVE_BUDGET`` when the admission walk
  examines it is released without a setup marker, whatever its age,
* a paused band whose weight is over ``LIVE_BUDGET`` is aborted. Its abort
  marker is sent and it is released when every tile has sent its done
  response.

Either case sets ``BOOT_TEST_STATUS.closed``, and the state word of the band
reads ``DONE`` with its flagged bit (9) set.

Bands have no completion timeout, whatever ``STREAM_TIMEOUT`` holds. The
whole sequence is bounded instead by a cycle limit L, computed at elaboration
as twice the bound T below with k = 1 and with P the program time of the
slowest tile type in the table. When L cycles have passed since repair-done,
the sequence is ended as by an abort and ``BOOT_TEST_STATUS.expired`` is set.

A write of 1 to ``BOOT_TEST_CONTROL.abort`` while the sequence has not ended
removes every band that has not been admitted (it is released without a setup
marker) and sends the abort marker of every admitted, pausing or paused band.
Nodes that have finished ignore the marker and keep their new repairs. The
sequence ends with ``BOOT_TEST_STATUS.aborted`` set when every band is
released, so no band marker reaches a node after that. A write before
repair-done ends the sequence at once with ``aborted`` set and no band is
opened, so stream packets no longer wait for a repair boot that does not
complete (a tile that never answers its repair packets).

Stream control gives bands no credits and sends no stream event for them, and
their done responses are consumed in the controller. The stream window shows
each band as a stream, with the sums of its done words in words 5 to 8.

Counts
~~~~~~

``fz_boot_bist`` counts every tile once, from the done response of its band:

.. list-table::
   :header-rows: 1

   * - Count
     - A tile is counted when
   * - tested
     - its done response reports as many memories tested (w0) as its type's
       program enables
   * - untested
     - it is not tested, including every tile of a band released without a
       setup marker and every harvested tile
   * - soft-repaired
     - its done response reports at least one memory soft-repaired (w1)
   * - unrepairable
     - its done response reports at least one unrepairable memory (w3)

The lowest tile index among the unrepairable tiles is kept as the first
unrepairable tile. When the sequence ends, tested plus untested equals the
number of tiles. The sequence ends in the cycle after the last band is
released. ``BOOT_TEST_STATUS.running`` then clears, ``done`` sets, the
boot-test-done interrupt cause is set, and the stream packets that wait in the
port bridge go on.

Sequence time
~~~~~~~~~~~~~

The program time of tile type t, from the node's setup marker pulse to its
done pulse, is

``P = 647 + sum over the enabled memories m of (N_m + 14) + 641``

cycles, where ``N_m = R_m * 2^C_m`` times the sum of the operation counts of
the program's elements (see the MBIST chapter). The terms are the chain
read-back and the first memory's selection, each memory with its drain, cover
and the next selection, and the soft-repair shift of 640 cycles with the
update pulse.

With a live budget that does not change during the sequence and no harvested
tile, ``k = floor(min(LIVE_BUDGET, BOOT_BUDGET) / (n * weight))`` bands run at
once. For k of at least 1, the time from the rise of ``STATUS.repair_done`` to
the rise of ``BOOT_TEST_STATUS.done`` is at most

``T = (B + 8) + ceil(B / k) * (P + 6H + 6kn + 40) + 2``

cycles, and at least ``ceil(B / k)`` times the program time of the fastest
tile type in the grid. P is the program time of the slowest tile type in the
grid and H the largest hop count from router (0,0) to a tile (14 in the large
build and 6 in the small one). The terms are the opening and weighing of the
bands, and for each wave of k bands its program, the setup markers' way out
and the done responses' way back at 3 cycles per hop, the six flits of each
done response at the response sink, and 40 cycles for the admission after a
release, the markers on the link into router (0,0), the node's marker and
response handling and the release. The last term is the end of the sequence.
For k of 0 every band is closed untested, and the sequence ends at most
8B + 16 cycles after repair-done.

For the build's table, P is 1,115,624 cycles. Computed from the formula with
``LIVE_BUDGET`` at its reset value, T is 4,464,546 cycles (8.4 ms at 533 MHz)
in the large build (k = 2) and 2,231,510 cycles in the small one (k = 2), and
L is 17,855,076 and 8,925,820 cycles. These figures have not been measured.

Verification
------------

Each unit test runs under ``make test`` with its seeds and compares the design
against a model written from this chapter. The bound checkers of the four units
run in every test.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``stream_ctrl``
     - word order and header rewrite, markers, credits, hold without credit,
       data for streams that are not open, bad commands and rejected events,
       one word per cycle into and out of the buffer with eight streams, pacing
       rate within 5 %, statistics words, abort marker, reopen, a command in the
       first cycle after reset, an abort marker kept through a release in the
       next cycle with the link stalled and an OPEN refused until it leaves,
       injection times of a slow and a fast stream against the slot rule
       computed from a node-time schedule, a pause marker after the last
       injected packet and no data until the resume marker, the paused event
       held on egress holding the resume, messages counted at the egress
       port, a paused event held on the port with ``TREADY`` low holding the
       resume until it is taken, a done event on the port refusing an OPEN of
       its stream, no pause marker for a scan stream
       whose end marker is out, an MBIST stream paused after its end marker,
       a pause chosen before the setup marker could leave and no admitted
       event until it left, three rejected OPENs giving three events, and
       four data packets of each size from one to seven words sent right
       behind their OPEN, every packet injected in order, and the abort marker
       of a released stream reaching a modelled node at tile (0,0) ahead of
       the setup marker of a stream admitted there later, with three streams
       on other tiles holding the link (release by a state word write, by the
       last done response, and the number reused over a slow link), the
       newer stream taking every packet and ending at its own end marker
   * - ``governor_small``, ``governor_large``
     - admission held until repair-done for a stream opened right after reset,
       charged weight, age order, weight fit, disjoint tile sets, harvested
       tiles, a stream above the budget passed over, done release, timeout
       with abort and late done responses, release by a state word write, a
       timed-out stream of weight 60 holding off a stream of weight 80 under a
       budget of 100 until its last done response, random streams against the
       budget invariant, two-phase decrease with three admitted streams
       (youngest first, one per cycle, live budget kept until admitted plus
       pausing fit), a raise during a pending decrease, resume order ahead of
       a queued stream and behind a held paused event, paused cycles, the
       design review's case R5 (an aged stream needing a tile of a younger
       paused stream), aging flags, a scan stream with its end marker out
       never paused, an MBIST pause with a finished and a harvested tile, a
       timeout while pausing, a harvested bit changed for a queued and an
       admitted stream, a core reset while pausing followed by an OPEN, a
       stream aged while an older one was queued blocking younger streams, the
       older of two streams that fit admitted after a release, an OPEN in the
       first cycle after a core reset weighed and admitted, and at every
       admission no older aged stream passed over unless it is exempt, an
       admission that ages a stream holding back the younger streams behind
       it, and a stream with an empty tile set under budget writes of 0 and
       0xffff with its events in order
   * - ``resp_sink``
     - egress with room, full egress dropping fail entries and acknowledges,
       reserved read data kept, drop counts per stream, done sums,
       repair-loaded responses, one credit per flit

Data packets of one or two payload words once lost a stream's first packet.
The port bridge passes on whole checked packets only, so such a packet sent
right behind its OPEN reaches stream control in the cycle after the OPEN's
last word. Its slot was taken in the cycle in which the open result cleared
the stream's slots, so the second packet overwrote the first and the tiles
started at the second packet's first record. The stream's count of used
slots went out of step as well, and with other streams beside it (seed 8 of
``top_random_mix_small``) unknown values reached the controller's arbiters.
``top_short_packets_small`` and that seed showed the fault, and both pass
with the one-cycle wait described under Data packets. The bound checker
asserts that no slot is taken while its stream's open result is applied, that
every grant finds a written packet and that every freed slot was taken.

A stream admitted onto a tile of a timed-out stream once lost its data. The
scheduler picked round-robin among all requests, so when the link was held
and the timed-out stream was released before its abort marker could leave,
the newer stream's setup marker could be picked first. Its node then took the
setup marker, ended the newer stream at the abort marker with a normal done
response and dropped the rest of its data. Without the abort-first rule the
first two cases of phase 12 of ``stream_ctrl`` fail on every seed, and without
the number hold the third one does. The bound checker asserts both rules.

The buffer's one word per cycle was measured by ``make test`` (``stream_ctrl``,
phase 4) at 1.000 words per cycle at ingress and on the link, with router
(0,0) modelled as reading each word at once. The repair distributor and the
controller wrapper have no test of their own yet.

The governor model in the testbench checks every admission, pause, paused
event and resume against the rules above in every test, and compares
``ADMITTED_WEIGHT``, ``PAUSING_WEIGHT``, ``LIVE_BUDGET`` and
``budget_pending`` with its own values every cycle. The governor takes an
OPEN from the first cycle after a core reset, and its bound checker asserts
that the weight queue takes every OPEN. The governor tests drive an OPEN in
that cycle (phase 13) and check that it is weighed and admitted once
repair-done is set.

The protocol between governor, scheduler and nodes is also model-checked in
Murphi, as the stream protocol model chapter describes. The budget invariant
is stated for SymbiYosys in ``fz_governor_props`` (admitted plus pausing at or
under the live budget, with the totals equal to the sums over the stream
states) and run in simulation by ``governor_props_small``. The results of
``make formal`` for the governor are listed in the known issues.
