Test node
=========

Every tile has one test node (``fz_node``). It takes packets from its hub,
unpacks scan records into the tile's eight scan-in channels, sequences shift
and capture, compares the scan-out bits, keeps the per-stream counters, serves
register accesses and loads the tile's repair chain. It answers with response
packets on the hub's response port. This chapter gives the rules you see at the
node's hub and tile ports.

The node is built from these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fz_node_ingress``
     - three packet slots, the ready rule and the arrival order of stream packets
   * - ``fz_node_shifter``
     - stream markers, record unpacking, slot timing, capture windows, pause
       and the MBIST engine's marker hooks
   * - ``fz_node_phase``
     - the global cycle count and the capture phase match
   * - ``fz_node_capture``
     - the capture request and acknowledge handshake
   * - ``fz_node_compare``
     - masked compare, fail queue and fail log limit
   * - ``fz_node_regs``
     - node registers, read data and write acknowledges
   * - ``fz_node_repair``
     - repair field buffer and serial chain loader
   * - ``fz_node_resp``
     - response packetizer

The cluster tile drives each node's ``tile_x`` and ``tile_y`` inputs with its
tile coordinates, formed from the tile's router position ports, and they fill
the source address of every response. The
coordinates are inserted into the header as it leaves the node, never
registered. Synthesis builds the nodes of a cluster tile as one module, so a
registered copy of the coordinates was kept as flops with logic in every node,
also where a coordinate bit is a constant zero. The inputs stay ports, because
the top-level testbench builds the node once as a Verilator library for all
its instances.

For the same reason the boot table reaches the node as an input port. The
cluster tile drives ``boot_program`` with the table's program for the tile's
static type (``tile_sts.tile_type``), taken from the ``BOOT_TABLE`` parameter
that ``fz_top`` passes down, and the node runs it in a boot run (see the MBIST
chapter).

Packet slots
------------

The node holds three slots of eight flits each. A slot is filled from the head
flit to the tail flit and is used only once it holds the whole packet.

.. list-table::
   :header-rows: 1

   * - Class
     - Slot
   * - 1 scan data
     - data slot 0 or data slot 1, whichever is free
   * - 0 stream marker, 2, 3 and 4 register accesses
     - control slot
   * - 5 repair data
     - control slot, else a free data slot
   * - 6 and 7
     - none, the packet is consumed and dropped

``node_hub_ready`` is computed from the offered head: it is high when the
head's class has a free slot and stays high for the rest of that packet. A body
flit that arrives outside a packet is consumed and dropped. While the node is
in reset ``node_hub_ready`` is low, and the node takes flits from the second
cycle after its reset is released.

Scan data and markers keep their arrival order. A marker takes effect only
when every data packet that arrived before it has been unpacked, and an end
or pause marker only when every record before it has been shifted. The abort
marker of a scan stream is the exception (see End of a stream). Register packets in
the control slot are served one at a time, in arrival order, between the
packets of a stream.

Streams
-------

A stream starts when its setup marker reaches the head of the arrival order
and the node is idle. The node takes these fields from the marker:

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - mode
     - 0 scan, 1 MBIST (see MBIST streams below)
   * - divisor
     - cycles per shift slot. Values below 2 act as 2 and values above 16 act as 16.
   * - format
     - 24-bit compare records or 8-bit load-only records
   * - compare enable
     - compare of scan-out bits. Load-only streams never compare.
   * - shift count (S)
     - records per pattern. With 0 no capture window is ever started.
   * - capture window (W)
     - cycles in each capture window. With 0 no window is started.
   * - stream number
     - stream field of the stream's fail entries and done response

Setting up a stream clears its counters, the sticky fail and the sticky
capture error. The node also takes the harvested bit (``CONTROL`` bit 0) at
the setup marker, and a later write to the bit changes only the next stream.
In a scan stream of a node that is not harvested, ``scan_enable`` rises in the
cycle after the setup marker is taken and stays high until the stream ends,
except inside capture windows. It stays high in a pause.

Records are unpacked continuously across the stream's data packets, least
significant bit first. Bits that are left over when the stream ends are
dropped. Scan data that reaches the node while no stream is active is
consumed and dropped.

The last payload word of a stream is completed with fill bits, and these can
form whole records (two 8-bit records after 114 load-only records, for
example). The node carries no record count, so it treats bits as fill by their
place. With S above 0, the bits left at the start of the second or a later
pattern are fill when they come from the last word of a data packet and are
fewer than 32 and fewer than S x R, where R is the record size in bits. Bits
that hold a whole pattern are always shifted. The node shifts fill only once a
whole data packet of the stream with payload is at the head of the arrival
order (a packet of length 0 does not count), and
drops it when the end, abort or setup marker comes first. A slot that waits
for that packet is a lost strobe. A last pattern that is cut short is
therefore shifted only when its records and the fill after them take at least
32 bits or S x R bits, whichever is fewer. With S at 0, fill that forms whole
records is shifted.

Shift slots
~~~~~~~~~~~

Slot timing starts with the stream's first record: the first slot comes as
soon as that record has been unpacked from its data packet, and no slot is
counted before it. Every further slot follows ``divisor`` cycles after the
previous one. In a slot with a record the
node drives the record's scan-in bits and raises ``shift_strobe`` for that one
cycle. The tile shifts at the rising edge that ends the cycle, and the node
samples ``scan_out`` at the same edge.

A slot in which no whole record is available is a lost strobe.
``shift_strobe`` stays low, the slot counts as a shift slot and a lost strobe,
and the record that arrives later is shifted in a later slot, so no record is
ever skipped. A lost strobe does not count toward the shift count, so it
lengthens the pattern by one slot.

With the fail queue held (see below) the slot is delayed by whole cycles
until the queue has room. A held cycle is neither a slot nor a lost strobe.

Capture windows
~~~~~~~~~~~~~~~

After every S strobes a capture window starts where the next slot would have
been, ``divisor`` cycles after the S-th strobe. ``scan_enable`` is low for the
W cycles of the window, and the first slot of the next pattern is taken in the
cycle after the window. Without lost strobes and holds a pattern therefore
lasts S x divisor + W cycles, whatever the capture offset.

Capture requests are staggered by a global phase, so that tiles whose windows
open at different cycles still capture apart. Every node counts clock cycles
from the release of its reset on the free-running clock, and cycle 0 is the
first cycle with ``rst_n`` high. All nodes leave reset in the same cycle, so
the count is the same in every node. ``CAPTURE_PERIOD`` sets the stagger
period P as a power of two, P = 2 to the power of ``CAPTURE_PERIOD`` (1 to
32,768 cycles), and ``CAPTURE_OFFSET`` modulo P is the node's phase. The
period resets to 2 cycles (``CAPTURE_PERIOD`` = 1), so from reset a window of
at least L + 2 cycles (L defined below) captures in every pattern. Write the period to every
node with one multicast write, and give the nodes that must capture apart
offsets that differ modulo P. With ``CAPTURE_PERIOD`` at 0 every cycle
matches, so the request rises in the first window cycle and the offset has no
effect.

Inside a window, with window cycle 0 the first cycle with ``scan_enable`` low:

* ``capture_req`` rises in the first window cycle whose global count modulo P
  equals ``CAPTURE_OFFSET`` modulo P and in which the handshake rule below
  allows it. A matching cycle that the rule does not allow is skipped, and the
  request waits for the next matching cycle.
* It falls in the cycle after the synchronized acknowledge is seen high.
* With ``CAPTURE_TIMEOUT`` T not zero, it falls after T cycles high when no
  acknowledge was seen, and the window counts one capture error.
* It is low again in the first cycle after the window. A window that ends
  without an acknowledge, including one in which no request rose, counts one
  capture error unless it already timed out.
* At most one request rises in a window.

Two nodes whose offsets differ modulo P therefore never raise ``capture_req``
in the same cycle, whatever the phase of their windows. A fail queue hold or a
longer path through the mesh moves a node's window but not the cycles in which
its request may rise.

Unless a handshake is still open, the request rises within the first P cycles
of the window. A window of at least P + L cycles, where L is the number of
cycles from the request to the synchronized acknowledge, captures in every
pattern. A shorter window captures only in the patterns whose window reaches
the node's phase in time, and counts a capture error in the others.

The acknowledge passes a two-flop synchronizer, so the synchronized
acknowledge of cycle n is ``capture_ack`` as it was at the port in cycle n - 2.
Every capture error sets the sticky capture error bit in ``STATUS``, and
shifting goes on at the window's end in every case.

Capture handshake
~~~~~~~~~~~~~~~~~

The request and acknowledge form a four-phase handshake. A handshake opens in
the cycle ``capture_req`` rises. It completes in the first cycle in which the
request is low and the synchronized acknowledge is low, after the
synchronized acknowledge has been high in at least one cycle since the rise.
An acknowledge that comes after the request fell (at a timeout or at the end
of the window) still completes the handshake, but it does not count as an
acknowledge of its window.

A request may rise in cycle r only when both of these hold:

* the synchronized acknowledge is low in cycle r - 1,
* the previous handshake has completed or been released in cycle r - 1 or
  earlier.

A late acknowledge that arrives before its handshake is released is therefore
never taken for a later request, also when it arrives after the next stream's
setup marker. A setup marker, an end marker and an abort marker leave an open
handshake open.

With T not zero, a handshake that has not completed T cycles after its request
fell is released. The release happens in the T-th cycle with the request low,
unless the handshake completes in that cycle, and counts one capture error in
``CAPTURE_ERRORS`` (done response word 4). A handshake in which the
acknowledge was seen but stays high for T cycles after the request fell is
released and counted the same way, although its window was acknowledged.
A handshake that is open when T is written is released in the first cycle in
which its request has been low for T cycles or more.
With T at 0 a handshake is never released and stays open until it completes
or the node is reset, across stream boundaries too. A clock controller that
never answers then gets one request and no further one, and every later
window counts a capture error.

With T not zero, a stream's done response waits until its handshake has
completed or been released, at most T cycles after the last request fell.
Every capture error of the stream is then counted in its own done response,
and no handshake is open when the next stream starts. With T at 0 the done
response does not wait.

The capture errors of a stream are thus:

.. list-table::
   :header-rows: 1

   * - Event
     - Errors
   * - window that ends without an acknowledge seen while its request was high
       (also when no request rose in it)
     - 1
   * - request timeout inside a window (instead of the error above)
     - 1
   * - release of a handshake that did not complete within T cycles after its
       request fell
     - 1

A window end and a release can fall in the same cycle, and then count 2.

End of a stream
~~~~~~~~~~~~~~~

The stream ends at a slot in which no whole record is left and the end marker
is at the head of the arrival order. That slot is not counted, and
``scan_enable`` is low from that cycle on. A window that has started always
runs to its end first, so every group of S strobes is followed by its window
and the pattern count is the number of whole groups. A slot before the end
marker has arrived is a lost strobe.

An abort marker ends the stream at the next slot and drops the records that
are still buffered. In a scan stream it does so as soon as it is in the
control slot, even with data packets or the end marker ahead of it in the
arrival order, because stream control sends it after a completion timeout and
you expect the tiles to stop. For this the node takes an end marker that
waits behind scan data out of the control slot at once. The end marker keeps
its place in the arrival order, and the slot is free for the abort marker or
for register packets, which can then be served before the stream ends. The
slot at which the abort takes effect is not counted, the data packets ahead
of the abort are dropped, and the done response follows as at an end marker.
A window that has started runs to its end first, and a paused stream ends at
once. A pause marker still holds the control slot while it waits, so an abort
behind it takes effect after the pause. A setup marker that reaches the head of the order during a
stream ends that stream like an end marker, and the new stream starts after
the done response.

When the stream has ended, every fail entry has left the node and the capture
handshake is closed (see Capture handshake), the node sends one done response:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - w0
     - shift slots (strobes and lost strobes)
   * - w1
     - lost strobes
   * - w2
     - failing slots, logged or not
   * - w3
     - overflows, failing slots that were not logged because of the limit
   * - w4
     - capture errors

The counters also stay readable in the node registers until the next setup
marker. The done response of an MBIST stream carries other words (see MBIST
streams below).

Pause and resume
~~~~~~~~~~~~~~~~

A pause marker takes effect at a slot in which no whole record is left and the
pause marker is at the head of the arrival order, so every record that arrived
before the marker has been shifted. That slot is not counted, and neither is
any slot of the pause. The bits of a record that is split across the marker
are kept. A window that has started runs to its end first, so a pause never
falls between a group's last strobe and its window. The node then sends one
paused response (subtype 5, stream field of the stream, no payload) once every
fail entry of the records before the marker has left. ``STATUS`` bit 4 is high
for the pause.

A resume marker ends the pause. Slot timing then restarts as at the start of
a stream: the next slot comes as soon as the next whole record has been
unpacked, and every further slot follows ``divisor`` cycles after the previous
one. The record, pattern and shift-cycle count, the group position before the
next window and every counter continue where they stopped, so the shifted
data, the fail entries and the done response equal those of a stream without
the pause. Only the slot cycles after the resume move.

A pause and a resume marker sent back to back cost no strobe, because the
cycles in which the resume marker and the data packet behind it pass the
control and data slots belong to the pause. The node test checks that the
first strobe after such a resume comes within 40 cycles of the pause slot.

Other markers in a pause:

* an end or abort marker ends the stream at once and a setup marker ends it
  like an end marker,
* a second pause marker is consumed and has no effect,
* scan data waits until the resume.

A resume marker outside a pause, and a pause or resume marker that reaches a
node with no stream (a node that has already sent its done response), is
consumed and has no effect. A pause marker that reaches the head while the
previous paused response has not left waits for it, and a slot held that way
is not lost.

Harvested nodes
~~~~~~~~~~~~~~~

A stream set up while ``CONTROL`` bit 0 is set runs harvested. The node
consumes every packet addressed to it and never shifts, captures, logs or
runs MBIST, so ``scan_enable``, ``shift_strobe``, ``capture_req`` and the SRAM
test port stay idle. It drops the stream's data packets, answers a pause
marker with a paused response at once, ignores a resume marker outside a pause
and sends a done response with all five words 0 when the end or abort marker
reaches the head. Register accesses and the repair chain work as usual on a
harvested node.

MBIST streams
~~~~~~~~~~~~~

A setup marker with mode 1 starts an MBIST stream. It has no records, so
``scan_enable`` stays low and scan data that reaches the node is dropped. The
node drives the engine through one-cycle pulses and follows its answers:

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``shifter_mbist_start``
     - to the engine
     - in the cycle after a setup marker with mode 1 is taken, not on a
       harvested node
   * - ``shifter_mbist_pause``
     - to the engine
     - a pause marker was taken while the engine runs
   * - ``shifter_mbist_resume``
     - to the engine
     - a resume marker was taken while the engine is paused
   * - ``shifter_mbist_abort``
     - to the engine
     - an abort marker was taken while the engine runs or is paused
   * - ``mbist_shifter_paused``
     - from the engine
     - the engine stopped at an operation boundary
   * - ``mbist_shifter_done``
     - from the engine
     - the run has ended, with ``mbist_tested_count``,
       ``mbist_failed_count`` and ``mbist_unrepairable_count`` valid in the
       same cycle

The done response of an MBIST stream is sent when the engine has reported
done and the end or abort marker has reached the head of the arrival order,
whichever comes last. Markers of the stream that follow the end marker (a
pause or an abort) are still taken while the engine runs. The words are:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - w0
     - memories tested
   * - w1
     - memories soft-repaired, 0 without the soft-repair flag
   * - w2
     - failing memories
   * - w3
     - unrepairable memories
   * - w4
     - 0

A pause marker while the engine runs is passed on, and the node sends its
paused response when the engine answers that it stopped. If the engine ends
its run instead, the node answers with the paused response when the end marker
has not been reached yet, and with the done response alone when it has. A
pause marker after the engine has finished, before the end marker, is answered
at once. While the node waits for the engine's answer to a pause, the markers
behind the pause marker wait.

An abort marker is passed on to a running or paused engine, which ends its run
at the next operation boundary with a done pulse. The done response follows
that pulse, so an engine is never released while it still runs. An abort
after the engine has finished sends the done response at once with the
engine's counts. A setup marker that reaches the head of an MBIST stream ends
it like an end marker, once the engine has finished.

Compare and fail log
--------------------

In a compare stream with compare enabled, channel c of a slot fails when its
sampled ``scan_out`` bit differs from expected bit c and mask bit c is set. A
slot with at least one failing channel is a failing slot. It increments the
fail counter and sets the sticky fail.

While fewer than ``FAIL_LIMIT`` entries have been logged in the stream, a
failing slot puts a fail entry into the node's four-entry fail queue:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - w0
     - pattern number p, for records p x S to p x S + S - 1 (0 when S is 0)
   * - w1
     - shift cycle inside the pattern in bits 31:16 (the record number modulo 65,536 when S is 0), failing channels in bits 7:0

Past the limit a failing slot only increments the overflow counter. The node
holds the next slot while the log is still open and the queue, counting the
entry of the slot being compared, is full. Fail entries are therefore never
dropped inside the node. A ``FAIL_LIMIT`` of 0 disables logging and never
holds a slot. One fail entry takes four cycles of the response port (three
flits and one cycle to pick the next response), so with responses taken at
once a stream is held only while it fails more often than once every four
cycles.

Registers
---------

Registers are 32 bits wide. A read returns the register's value in the cycle
its flit is sent, so a multi-word read is not a snapshot. Multi-word accesses
wrap from address 255 to 0. A read of an address that is not listed returns 0,
and a write to it, or to a read-only register, is ignored.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x00
     - ``ID``
     - RO
     - tile type
     - tile type in 3:0, from the tile's static input
   * - 0x01
     - ``CONTROL``
     - RW
     - 0
     - bit 0 harvested, taken at each setup marker
   * - 0x02
     - ``CAPTURE_OFFSET``
     - RW
     - 0
     - window cycle of the capture request in 15:0
   * - 0x03
     - ``CAPTURE_TIMEOUT``
     - RW
     - 0
     - cycles of request before a timeout in 15:0, 0 for none
   * - 0x04
     - ``FAIL_LIMIT``
     - RW
     - 0xffff
     - fail entries logged per stream in 15:0
   * - 0x05
     - ``STATUS``
     - RO
     - 0
     - bit 0 sticky fail, bit 1 stream active, bit 2 sticky capture error, bit 3 repair chain loaded, bit 4 stream paused
   * - 0x06
     - ``SCRATCH``
     - RW
     - 0
     - no effect
   * - 0x07
     - ``CAPTURE_PERIOD``
     - RW
     - 1
     - log2 of the capture stagger period in 3:0
   * - 0x08
     - ``SHIFT_SLOTS``
     - RO
     - 0
     - shift slots of the current or last stream
   * - 0x09
     - ``LOST_STROBES``
     - RO
     - 0
     - lost strobes
   * - 0x0a
     - ``FAILS``
     - RO
     - 0
     - failing slots
   * - 0x0b
     - ``OVERFLOWS``
     - RO
     - 0
     - failing slots not logged
   * - 0x0c
     - ``CAPTURE_ERRORS``
     - RO
     - 0
     - capture errors
   * - 0x0d
     - ``PATTERNS``
     - RO
     - 0
     - whole patterns shifted

``STATUS`` bit 1 is high from the setup marker until the done response has
left, and bit 4 from the pause slot until the resume marker is taken. The
counters of an MBIST stream stay 0. The counters are 32 bits and wrap. The
MBIST program and geometry addresses (0x20 to 0x5f) and the signature (0x60 to
0x75) belong to the MBIST engine and are given in the MBIST chapter.

A read is answered by one read-data response. A unicast write with its ack bit
set is answered by one write acknowledge after its last word has been written.
A multicast write is never acknowledged.

Repair chain
------------

The node keeps the 640-bit repair field in a buffer of 20 words. Each repair
packet writes its payload words at its word offset (0, 7 or 14) and frees its
slot. A repair packet with any other offset is consumed and dropped, and a
second packet with the same offset overwrites the first. When all three parts
have arrived, in any order, the node loads the chain: it shifts the field in,
bit 0 first, with ``repair_shift`` high for 640 consecutive cycles, raises
``repair_update`` for one cycle right after the last shift and then sends a
repair-loaded response with stream field 0 and the tile type in aux 3:0.
``STATUS`` bit 3 is set with the update. A repair packet that arrives during
the shift waits in its slot until the response has been sent. Before an
MBIST run the node also reads the chain back by shifting it round once, as
the MBIST chapter describes.

A load never starts while an MBIST stream is active, that is from the cycle
after its setup marker is taken until its done response has left the node
(``STATUS`` bit 1). The chain then keeps the contents that the run read back
until the run, its redundancy analysis and its signature are complete, so
redundancy analysis never assigns a spare that a load has used meanwhile.
Only the load is held. Repair packets are still copied into the buffer and
free their slots, so the stream's pause, resume and abort markers reach the
node as usual, and a part that arrives twice during the hold is overwritten
as above. The held load starts when ``STATUS`` bit 1 falls, with the buffer as
it is then.

What you see for a repair load sent to a node while its MBIST stream is
active:

* the signature and the done response are those of a run without the load,
* the done response comes first, and the repair-loaded response follows
  after the 640 shift cycles of the load,
* a later MBIST run reads back the loaded chain.

A load that has started before the setup marker of an MBIST stream is taken
runs to its end, and the run's read-back waits for it (see the MBIST chapter),
so the read-back sees the loaded chain. The load is held the same way on a
harvested node, which runs no MBIST but keeps its stream active until the
end marker.

A node reset during the hold clears the buffer's progress, so the held load
is dropped without a response and nothing reaches the chain. After the reset
the three parts must be sent again, as the repair boot after every core reset
does.

Clock gating and reset
----------------------

The node's clock gate is enabled while the node holds or is receiving a
packet, runs a stream, writes registers, loads the repair chain, has a
response to send or has a capture handshake open. A late acknowledge therefore
completes its handshake also after the stream has ended, and with
``CAPTURE_TIMEOUT`` at 0 a clock controller that never answers keeps the node
clock running until the node is reset. The slot storage, the ready logic, the
acknowledge synchronizer and the capture phase counter run on the
free-running clock. A gated node keeps every tile output steady.

A node reset clears every slot, the arrival order, the stream, the fail queue,
the capture handshake, the repair buffer's progress and every register to the
reset values above, and drives every tile output low. A stream, a repair load
or a held repair load that was running or paused is abandoned without a
response, and the node shifts again only after the next setup marker.

Limits of this release
----------------------

* The capture phase assumes that every node leaves reset in the same clock
  cycle. It does, because every cluster tile retimes the core reset in one
  stage, and ``fz_mesh_checker`` asserts it. A reset tree that released nodes
  in different cycles would shift their phases.
* A handshake that was released, or that a node reset closed, does not wait
  for its acknowledge. A clock controller that answers later than T cycles
  after the request fell, or that keeps answering across a node reset, is
  outside the handshake's timing, and its acknowledge can be taken for the
  next request.

Verification
------------

``make test`` runs the node test (``dv/node/node.test``) on five seeds. Its
testbench drives packets at the hub port and attaches the tile model with its
clock controller and repair chain. Expected values come from a model in the
testbench that is written from the rules in this chapter. It covers double
buffering at every divisor from 2 to 16 with the exact slot and window timing,
load-only streams, random packet sizes and gaps, packets of each size
from one to seven words in both record formats at divisor 2 without a lost
strobe, staggered capture offsets, a
clock controller that never answers, answers late or answers after the window
or timeout, capture at the global phase for periods of 1 to 64 cycles and
windows shorter than the period, random masks, the fail log limit, fail queue holds under response
backpressure, starved streams with lost strobes, register reads and
acknowledged, multicast, read-only and unmapped writes, repair packets in all
six arrival orders with the chain contents checked, and reset in mid-stream
followed by an access in the first cycle after it. It also sends pause,
resume and abort markers, a setup marker that ends the stream before it,
scan data and markers without a stream, response and spare-class packets, a
multicast write without data and a repair packet at an unknown offset.

Two streams run back to back whose last words end in fill at a pattern
boundary (114 load-only records with S = 38, then 15 compare records with S =
5). The test checks that exactly 114 and 15 records are strobed in order and
that each done response counts that many slots beyond its lost strobes. An
abort marker is sent behind the end marker of a 336-record load-only stream
at divisor 16. It gets into the node when the node holds the last two data
packets, and the test checks that at least 25 records are left unshifted,
that the strobes carry the first records in order, that the done response
follows within 88 cycles and counts the strobes, that nothing is strobed or
answered afterwards and that a new stream then runs as usual.

The pause cases run at every divisor from 2 to 16 with the pause held for 20
to 200 cycles. At the paused response the test checks that exactly the records
before the marker have been shifted, that every fail entry of those records
has arrived, and that ``SHIFT_SLOTS``, ``LOST_STROBES``, ``FAILS`` and
``STATUS`` read as the model gives. It checks that nothing is strobed and no
capture request rises in the pause, and that the whole stream has no lost
strobe and the same fail entries, counters and capture windows as without the
pause. Pause and resume markers back to back run three times each at divisors
2 and 3 with no lost strobe. Further cases send pause and resume markers to a
node that has finished its stream and right behind an end marker (no
response), run a harvested node through a scan stream and an MBIST stream
(no scan enable, strobe, capture request or SRAM port activity, paused
response within 12 cycles, done with zero counts, every packet consumed),
place a late acknowledge inside the next window in three settings and after a
timeout, and reset the node in a pause. After each reset a stream runs at the
reset capture period without writing it.

The capture model in the testbench follows the handshake rules above from the
recorded acknowledge at the port, across windows and streams, and gives every
request rise and the capture errors of each done response, releases included.
Further capture cases send a late acknowledge that comes after the timeout and
before the release (the next window waits for it, nothing is released), one
that comes after the release (released and counted), and late acknowledges
across a stream boundary. Without a timeout the last request of a stream is
answered 600 to 750 cycles late, and the test checks that the next stream's
first request rises only after that acknowledge has been seen low. With a
timeout the done response is checked to wait for the late acknowledge, or for
the release when the acknowledge comes later than the timeout.

Repair loads are sent to a node while its MBIST stream runs a w0, r0 program
on one memory of 512 rows with a stuck row: during the read-back, during the
memory test, after the engine has finished but before the end marker, and
during the memory test followed by a node reset. The load uses every spare of
that memory. In each case the test checks the done counts and the signature
against the record that the redundancy rules give with every spare free, that
the chain keeps its contents and is not updated until the done response, that
the repair-loaded response follows the done response and that the chain then
holds the loaded field. After the reset no load and no response comes, and two
parts sent afterwards start no load.

The MBIST cases run against the engine as built (start, done counts taken
from its done pulse, a pause answered after it finished) and against an
engine whose outputs the testbench forces: pause answered at a boundary,
resume, end before done, abort while running, abort behind the end marker,
abort while paused, a finish
while a pause waits, and a pause after the end marker answered by the done
response alone. Every hook pulse is checked to last one cycle.

A second node on the same clock and reset runs the same streams in the
stagger cases. Its windows are skewed against the first node's by a start
delay equal to the offset difference (8 cycles at period 16, and 6 cycles at
period 8 for two routers of mesh distance), by fail queue holds that leave a
skew used as the offset difference, and by random holds together with a start
delay. The testbench counts cycles from reset release on its own and checks
that every request rise is the one the phase rule gives for its window, and
that the two nodes never raise their requests in the same cycle. The bound
checker ``fz_node_checker`` holds the concurrent assertions, among them that a
request rises only at the global phase of its offset and never while an
earlier handshake is open (followed at the port, apart from the design), that
the repair chain neither shifts nor updates between the read-back and the end
of an MBIST stream, that a paused stream counts no slot, that
harvested and MBIST streams leave the scan port idle and that the engine hooks
are single pulses. The test also builds and runs under Verilator.

Every seed starts ``fz_node`` from random flop values (the manifest's
``random_state`` key).
