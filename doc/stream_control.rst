Stream control and power governor
=================================

The controller turns your stream commands and data packets into stream traffic
in the mesh, charges every stream to the power budget before its first packet
leaves, and collects the responses that come back. Four units do this work.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``fz_stream_ctrl``
     - stream table, stream buffer, tester credits, pacing, injection into router (0,0)
   * - ``fz_governor``
     - tile table, tile sets and weights, admission, done counting, completion timeout
   * - ``fz_resp_sink``
     - takes every response flit from the mesh and dispatches it
   * - ``fz_repair_dist``
     - sends every tile its repair field at boot and raises repair-done

Life of a stream
----------------

You open a stream with an OPEN command, send its data packets against credits
and close it with a CLOSE command. The stream is queued at OPEN. Once its tile
set and weight are known and both fit, the governor admits it, and the
controller sends a setup marker into the mesh followed by the data packets as
the nodes can take them. After CLOSE, once the last data packet has left the
stream buffer, an end marker follows. Every tile of the set answers the end
marker with a done response, and when the last one is in, the stream is
released and a done event goes out on egress.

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
   * - ``PAUSING``, ``PAUSED``
     - 3, 4
     - reserved for the budget decrease (not built yet)
   * - ``DONE``
     - 5
     - every tile answered, released
   * - ``ERROR``
     - 6
     - completion timeout expired

A stream is free for a new OPEN in state ``FREE`` or ``DONE``, and in state
``ERROR`` once it has been released and its abort marker has left.

Commands
--------

Commands arrive as class 0 packets. An OPEN is accepted only when all of the
following hold:

* word 0 kind is 1 and the packet has exactly two payload words,
* the divisor is 2 to 16 and the mode is 0 (scan) or 1 (MBIST),
* the stream is free, no credit or event message of its previous use is still
  waiting for egress, and no abort marker of its previous use is still waiting
  for injection.

An accepted OPEN stores the rectangle, tile type, per-tile weight, mode,
format, compare enable, divisor, shift count and capture window, gives the
stream four packet credits and clears its statistics. A CLOSE is accepted when
word 0 kind is 2 and the stream is open and not yet closed. Any other command
is dropped and counted in ``ERR_BAD_COMMAND``. A dropped OPEN is also answered
with a rejected event, while a dropped CLOSE or unknown command is not.

Data packets
------------

A scan data packet (class 1) for a stream that is open and not closed is
stored in the stream's region of the stream buffer. Its header is rebuilt at
injection with the rectangle and type given at OPEN, so the addressing you send
with the data does not matter beyond the ingress checks. Data for a stream that
is not open, including data after its CLOSE, is dropped whole and counted in
``ERR_NO_STREAM``. Data may be sent before the stream is admitted and waits in
the buffer. Data for an MBIST stream is handled like scan data.

Credits
-------

Every stream owns a region of four packet slots. It starts with four credits
at OPEN, and a data packet uses one. A slot is freed, and its credit returned,
when the last word of its packet has been read from the buffer for injection.
Credits are returned in tester-credit responses (subtype 8) whose word 0 holds
the number of credits, from 1 to 4. Credits freed while an earlier credit
response of the stream waits for egress are added to it.

A data packet sent without a credit is held at ingress until its stream frees
a slot. Note that the port bridge delivers packets in order, so such a packet
stops every later ingress packet as well, and ``s_axis_tready`` falls once the
bridge's own buffer is full. If the stream has not been admitted yet, ingress
stays held until it is admitted and its first packet leaves. A tester that
keeps to its credits never sees this hold.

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
completion timeout expires.

.. list-table::
   :header-rows: 1

   * - Marker
     - Payload
   * - setup
     - word 0 as the OPEN word 0 with kind 1, word 1 as the OPEN word 1
   * - end
     - word 0 as the OPEN word 0 with kind 2
   * - abort
     - word 0 as the OPEN word 0 with kind 5

Markers carry the stream's OPEN rectangle and type. Kinds 3 and 4 (pause and
resume) are reserved for the budget decrease.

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
at 65,535. The governor computes tile sets and weights one stream at a time in
OPEN order, one grid row per cycle, so a stream's weight is known G + 3 cycles
after it reaches the head of that queue (19 cycles in the large build, 7 in the
small). The harvested bit is read at that time, so set it before you open a
stream that covers the tile.

Weights are computed only after repair-done. After every core reset the
distributor loads every tile and repair-done is raised when all tiles have
answered, so a stream opened in the first cycle after reset is queued and then
charged with the full tile table.

Queued streams whose weight is known are kept in OPEN order and examined one
per cycle, oldest first, starting again from the oldest after every admission.
A stream is admitted when all of the following hold:

* repair-done is set and no budget decrease is pending,
* no tile of its set is held by an admitted stream or by a stream in error
  that has not been released,
* the charged total plus its weight is at or under the live budget.

A stream that does not fit is passed over, so younger streams that fit go
ahead of it. Aging (``AGE_LIMIT``) is not built yet.

The charged total (``ADMITTED_WEIGHT``) holds admitted streams and streams in
error that have not been released. Raising ``BUDGET`` raises the live budget at
once. Lowering it stops admission until the charged total is at or under the
new value, and the live budget then takes it. Until pausing is built, this
happens only as streams finish. Every cycle the charged total plus
``PAUSING_WEIGHT`` is at or under ``LIVE_BUDGET``.

Done and timeout
----------------

Every tile of the set, harvested or not, sends one done response for the
stream. When the last one has arrived and the end marker has been sent, the
stream goes to ``DONE``, its tiles and weight are released and a done event is
sent. A stream with an empty tile set is done when its end marker has been
sent.

The completion timeout runs once the end marker has been sent. If the stream
is not done ``STREAM_TIMEOUT`` cycles later, it goes to ``ERROR``, an error
event is sent and an abort marker follows its end marker. Streams are checked
one per cycle in turn, so the error is raised between 1 and 67 cycles after
the timeout expires. A ``STREAM_TIMEOUT`` of 0 disables the check.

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
and the stream number cannot be opened again until the marker has left.

Events
------

Events and credits leave on egress as controller-made responses and wait for
egress room rather than being dropped.

.. list-table::
   :header-rows: 1

   * - Event
     - Sent when
   * - admitted (1)
     - the stream's setup marker is queued for injection
   * - done (4)
     - the stream is released after its last done response
   * - error (5)
     - the completion timeout expired
   * - rejected (6)
     - an OPEN was dropped

Within one stream, waiting messages leave in the order admitted, credit,
rejected, then done or error. Streams are served round-robin, so messages of
different streams leave in no fixed order. Several rejected OPENs of one stream
that wait for egress together are answered by one rejected event.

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
     - to egress into room the bridge reserved for it
   * - read data, tag 32 to 63
     - discarded (no unit reads inside the controller yet)
   * - write acknowledge
     - to egress when it fits, else dropped and counted in ``ERR_EGRESS_DROP``
   * - done
     - counted by the governor, sums added to the stream statistics
   * - repair loaded
     - fills the tile's type, counted for repair-done
   * - paused and other subtypes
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
       error, 24:16 done responses still expected
   * - 1
     - packets injected
     - data packets sent into the mesh
   * - 2
     - flits injected
     - words of those packets, headers included
   * - 3
     - admitted cycles
     - cycles from admission to release, or to now while charged
   * - 4
     - paused cycles
     - reads 0 until pausing is built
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
send is loaded with zeros once the reader reports the end of its image. Until
the fuse reader is built, the image is empty and every tile is loaded with
zeros, which is also what a blank fuse array gives. Repair-done is raised when
as many repair-loaded responses as there are tiles have arrived. A packet is
offered to the link only when all of it has been built, so the link is never
held by a half-built repair packet.

Not built yet
-------------

* Pause and resume markers, the two-phase budget decrease and paused cycles.
* Aging and the flagged status bit.
* The TAP (``tdo`` and ``tdo_en`` are held low), the fuse path (the repair
  window answers every access with an error) and reads made inside the
  controller.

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
       computed from a node-time schedule
   * - ``governor_small``, ``governor_large``
     - admission held until repair-done for a stream opened right after reset,
       charged weight, age order, weight fit, disjoint tile sets, harvested
       tiles, a stream above the budget passed over, done release, timeout
       with abort and late done responses, release by a state word write, a
       timed-out stream of weight 60 holding off a stream of weight 80 under a
       budget of 100 until its last done response, random streams against the
       budget invariant
   * - ``resp_sink``
     - egress with room, full egress dropping fail entries and acknowledges,
       reserved read data kept, drop counts per stream, done sums,
       repair-loaded responses, one credit per flit

The buffer's one word per cycle was measured by ``make test`` (``stream_ctrl``,
phase 4) at 1.000 words per cycle at ingress and on the link, with router
(0,0) modelled as reading each word at once. The repair distributor and the
controller wrapper have no test of their own yet.
