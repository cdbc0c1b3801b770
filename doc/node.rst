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
     - setup and end markers, record unpacking, slot timing and capture windows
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
marker only when every record before it has been shifted. Register packets in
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
capture error. ``scan_enable`` rises in the cycle after the setup marker is
taken and stays high until the stream ends, except inside capture windows.

Records are unpacked continuously across the stream's data packets, least
significant bit first. Bits that are left over when the stream ends are
dropped. Scan data that reaches the node while no stream is active is
consumed and dropped.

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
period P as a power of two, P = 2 to the power of ``CAPTURE_PERIOD`` (2 to
32,768 cycles), and ``CAPTURE_OFFSET`` modulo P is the node's phase. Write the period to every node with one multicast write, and give the
nodes that must capture apart offsets that differ modulo P.

Inside a window, with window cycle 0 the first cycle with ``scan_enable`` low:

* ``capture_req`` rises in the first window cycle whose global count modulo P
  equals ``CAPTURE_OFFSET`` modulo P. A matching cycle is skipped while the
  synchronized acknowledge of an earlier handshake is still high (that is,
  when ``capture_ack`` was high at the port three cycles before), and the
  request then waits for the next matching cycle.
* It falls in the cycle after the synchronized acknowledge is seen high.
* With ``CAPTURE_TIMEOUT`` T not zero, it falls after T cycles high when no
  acknowledge was seen, and the window counts one capture error.
* It is low again in the first cycle after the window. A window that ends
  without an acknowledge, including one in which no matching cycle came,
  counts one capture error unless it already timed out.

Two nodes whose offsets differ modulo P therefore never raise ``capture_req``
in the same cycle, whatever the phase of their windows. A fail queue hold or a
longer path through the mesh moves a node's window but not the cycles in which
its request may rise.

The request rises within the first P cycles of the window. A window of at
least P + L cycles, where L is the number of cycles from the request to the
synchronized acknowledge, captures in every pattern. A shorter window captures
only in the patterns whose window reaches the node's phase in time, and counts
a capture error in the others.

With ``CAPTURE_PERIOD`` at 0 the offset counts from the node's own window
instead. ``capture_req`` then rises in window cycle ``CAPTURE_OFFSET``, or
later while the synchronized acknowledge is still high, and a window whose
offset is at or past W counts one capture error. Note that under this rule two
nodes whose windows are skewed by their offset difference capture together.

The acknowledge passes a two-flop synchronizer, so it is seen two cycles after
it rises at the port. Every capture error sets the sticky capture error bit in
``STATUS``, and shifting goes on at the window's end in every case.

End of a stream
~~~~~~~~~~~~~~~

The stream ends at a slot in which no whole record is left and the end marker
is at the head of the arrival order. That slot is not counted, and
``scan_enable`` is low from that cycle on. A window that has started always
runs to its end first, so every group of S strobes is followed by its window
and the pattern count is the number of whole groups. A slot before the end
marker has arrived is a lost strobe.

An abort marker ends the stream at the next slot and drops the records that
are still buffered. A setup marker that reaches the head of the order during a
stream ends that stream like an end marker, and the new stream starts after
the done response.

When the stream has ended and every fail entry has left the node, the node
sends one done response:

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
marker.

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
     - bit 0 harvested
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
     - bit 0 sticky fail, bit 1 stream active, bit 2 sticky capture error, bit 3 repair chain loaded
   * - 0x06
     - ``SCRATCH``
     - RW
     - 0
     - no effect
   * - 0x07
     - ``CAPTURE_PERIOD``
     - RW
     - 0
     - log2 of the capture stagger period in 3:0, 0 for offsets counted from the window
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
left. The counters are 32 bits and wrap. The MBIST program and geometry
addresses (0x20 to 0x5f) and the signature (0x60 to 0x75) belong to the MBIST
engine and are given in the MBIST chapter.

A read is answered by one read-data response. A unicast write with its ack bit
set is answered by one write acknowledge after its last word has been written.
A multicast write is never acknowledged.

Repair chain
------------

The node keeps the 640-bit repair field in a buffer of 20 words. Each repair
packet writes its payload words at its word offset (0, 7 or 14) and frees its
slot. A repair packet with any other offset is consumed and dropped, and a
second packet with the same offset overwrites the first. When all three parts
have arrived, in any order, the node shifts the field into the chain, bit 0
first, with ``repair_shift`` high for 640 consecutive cycles. It raises
``repair_update`` for one cycle right after the last shift and then sends a
repair-loaded response with stream field 0 and the tile type in aux 3:0. A
repair packet that arrives during the shift waits in its slot until the
response has been sent. Before an MBIST run the node also reads the chain
back by shifting it round once, as the MBIST chapter describes. Repair packets
are still copied into the buffer during the read-back, and the load starts when
the read-back has ended.

Clock gating and reset
----------------------

The node's clock gate is enabled while the node holds or is receiving a
packet, runs a stream, writes registers, loads the repair chain or has a
response to send. The slot storage, the ready logic, the acknowledge
synchronizer and the capture phase counter run on the free-running clock. A gated node keeps every tile
output steady.

A node reset clears every slot, the arrival order, the stream, the fail queue,
the repair buffer's progress and every register to the reset values above,
and drives every tile output low. A stream or repair load that was running is
abandoned without a response, and the node shifts again only after the next
setup marker.

Limits of this release
----------------------

* ``CAPTURE_PERIOD`` resets to 0, which keeps offsets counted from each
  node's own window. Until you write a period, tiles whose windows are skewed
  can capture together.
* The capture phase assumes that every node leaves reset in the same clock
  cycle, as it does from the single reset synchronizer at the top. A reset
  tree that releases nodes in different cycles shifts their phases.
* Pause and resume markers are consumed and have no effect, and no paused
  response is sent.
* The harvested bit is stored and read back but does not yet stop shifting,
  capture or logging.
* Two markers in a row inside a stream (a pause and a resume marker, for
  example) pass the control slot one after the other, and the data packets
  behind them wait for the second one. At small divisors this loses strobes,
  which the node test shows at divisor 3.
* The MBIST engine, redundancy analysis and the repair chain read-back are
  built, but MBIST markers do not yet reach the engine. An MBIST setup marker
  runs as a stream without records and ends with a done response of zero
  counts.

Verification
------------

``make test`` runs the node test (``dv/node/node.test``) on five seeds. Its
testbench drives packets at the hub port and attaches the tile model with its
clock controller and repair chain. Expected values come from a model in the
testbench that is written from the rules in this chapter. It covers double
buffering at every divisor from 2 to 16 with the exact slot and window timing,
load-only streams, random packet sizes and gaps, staggered capture offsets, a
clock controller that never answers, answers late or answers after the window
or timeout, capture at the global phase for periods of 2 to 64 cycles and
windows shorter than the period, random masks, the fail log limit, fail queue holds under response
backpressure, starved streams with lost strobes, register reads and
acknowledged, multicast, read-only and unmapped writes, repair packets in all
six arrival orders with the chain contents checked, and reset in mid-stream
followed by an access in the first cycle after it. It also sends pause,
resume and abort markers, a setup marker that ends the stream before it,
scan data and markers without a stream, response and spare-class packets, a
multicast write without data and a repair packet at an unknown offset. 
A second node on the same clock and reset runs the same streams in the
stagger cases. Its windows are skewed against the first node's by a start
delay equal to the offset difference (8 cycles at period 16, and 6 cycles at
period 8 for two routers of mesh distance), by fail queue holds that leave a
skew used as the offset difference, and by random holds together with a start
delay. The testbench counts cycles from reset release on its own and checks
that every request rise is the one the phase rule gives for its window, and
that the two nodes never raise their requests in the same cycle. The bound
checker ``fz_node_checker`` holds the concurrent assertions, among them that a
request rises only at the global phase of its offset. The test also builds and
runs under Verilator.

Every seed starts ``fz_node`` from random flop values (the manifest's
``random_state`` key).
