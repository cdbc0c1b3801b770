Fitzroy-PSN interface specification
====================================

Fitzroy-PSN carries scan patterns, register accesses and memory repair data
to the tiles of a many-core chip as 32-bit packets over a 2D mesh. You drive
it from three chip-side ports: an AXI4-Stream pair for the high-speed test
port, an APB4 register port and an IEEE 1149.1 TAP. On the other side every
tile has a test node that shifts its scan chains, compares the responses,
runs memory tests and loads the repair chain. This document gives what you
see at those ports, fully enough to verify the block from it. Its last four
chapters give the detailed rules of stream control, the test node, the
controller registers and the test access port.

Builds
------

Both builds come from the top module ``fz_top``. The small build is selected
by the define ``FZ_SMALL``. The parameter ``BOOT_TABLE`` of ``fz_top`` replaces
the build's table of the power-up memory test in simulation and must keep its
default in synthesis.

.. list-table::
   :header-rows: 1

   * - Build
     - Mesh
     - Nodes per router
     - Tiles
     - Tile grid
     - Fuse array
     - Stream table
   * - large
     - 8 x 8
     - 4
     - 256
     - 16 x 16
     - 1,024 x 32
     - 64
   * - small
     - 4 x 4
     - 1
     - 16
     - 4 x 4
     - 256 x 32
     - 64

A tile is addressed by its grid coordinates (tx, ty), four bits each. Its
index in the per-tile port arrays is ``ty * G + tx``, where G is the grid
width (16 or 4). A coordinate at or above G is outside the build.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Ports
   * - core
     - ``clk``, 533 MHz
     - ``rst_n``
     - AXI4-Stream, APB4, fuse macro, ``boot_test``, every tile port
   * - test access
     - ``tck``, up to 50 MHz
     - ``trst_n``
     - ``tms``, ``tdi``, ``tdo``, ``tdo_en``

Both resets are active low. They are asserted asynchronously, so every flop
of the domain is cleared as soon as the pin falls, and a reset asserted at
any time, also in mid-traffic, clears the controller and every cluster tile
at once. The release is synchronous and takes two steps: a two-stage
synchronizer at the top of the domain, and then one retiming flop at the
boundary of every block that is laid out on its own (each cluster tile and the
controller). Every block has the same single retiming stage, so the controller
and every node leave reset in the same cycle. The tile's capture acknowledge
is asynchronous to ``clk`` and passes a two-flop synchronizer.

A core reset returns every controller and node state to its reset value,
empties every buffer in the mesh, clears the stream table and starts the
repair boot again. Release timing is counted in rising edges of ``clk``, where
edge 1 is the first edge at which the synchronizer samples ``rst_n`` high. The
logic leaves reset at edge 3, and the first cycle after the core reset is the
cycle that begins at edge 3.

.. list-table::
   :header-rows: 1

   * - Port
     - From the fall of ``rst_n`` to edge 3
     - In the first cycle after the core reset
   * - ``s_axis_tready``
     - low
     - high, so a beat offered in that cycle is taken at edge 4
   * - ``m_axis_tvalid``
     - low
     - low, because egress is empty
   * - ``pready``
     - low
     - an access whose setup phase falls in that cycle is served as at any
       other time
   * - ``fuse_read_en``, ``fuse_prog_pulse``
     - low
     - may be active
   * - tile ``shift_strobe``, ``capture_req``, ``mem_read``, ``mem_write``,
       ``repair_shift``, ``repair_update``
     - low
     - may be active

The capture count of every node is 0 in the first cycle after the core
reset. Stream admission is held after every core reset until repair-done, so
a stream opened in that first cycle is queued, not refused. With
``boot_test`` high, stream packets taken in that cycle wait in the port bridge
until the power-up memory test ends, as described below, and
``s_axis_tready`` stays high until the bridge's 16-word buffer is full.

``trst_n`` takes the same path in the ``tck`` domain, a two-stage
synchronizer and one retiming flop at the controller's boundary. With edge 1
the first rising edge of ``tck`` at which ``trst_n`` is sampled high, the TAP
controller stays in Test-Logic-Reset through edge 3 and first acts on ``tms``
at edge 4. A TAP reset alone never holds ``s_axis_tready`` or ``pready`` low.

A TAP reset returns the TAP controller to Test-Logic-Reset and abandons a
half-shifted injection packet. If part of it has reached the port bridge, the
bridge drops that part and counts one in ``ERR_TAP_ABANDON``. The core keeps running. A core reset alone empties the
injection FIFO and fails a TAP register access that is in flight with its
error bit, and the TAP stays usable. The chapter on the test access port
gives both cases bit by bit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - core clock and reset
   * - ``boot_test``
     - in
     - 1
     - power-up memory test strap, high to run the test after the repair boot
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``, ``s_axis_tlast``
     - in, out, in, in
     - 1, 1, 32, 1
     - ingress packets, one word per beat, TLAST on the last word
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``, ``m_axis_tlast``
     - out, in, out, out
     - 1, 1, 32, 1
     - egress packets
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 request, synchronous to ``clk``
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS`` and ``CONTROL.irq_enable``
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``
     - in
     - 1
     - TAP
   * - ``tdo``, ``tdo_en``
     - out
     - 1
     - TAP data out and its enable
   * - ``fuse_read_en``, ``fuse_read_addr``
     - out
     - 1, 10 (small 8)
     - fuse word read request
   * - ``fuse_read_data``
     - in
     - 32
     - fuse word, valid from the programmed latency after the request
   * - ``fuse_prog_pulse``, ``fuse_prog_addr``
     - out
     - 1, 15 (small 13)
     - program pulse and bit address (word * 32 + bit)
   * - ``tile_ctl[i]``
     - out
     - ``fz_tile_ctl_t``
     - node outputs to tile i
   * - ``tile_sts[i]``
     - in
     - ``fz_tile_sts_t``
     - tile i outputs to its node

The fields of the tile structures are listed below, most significant first.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tile_ctl.scan_in``
     - 8
     - scan-in channels 7..0
   * - ``tile_ctl.scan_enable``
     - 1
     - shift mode of the tile's scan cells
   * - ``tile_ctl.shift_strobe``
     - 1
     - the chains shift at a rising edge where this is high
   * - ``tile_ctl.capture_req``
     - 1
     - capture request to the tile's clock controller
   * - ``tile_ctl.mem_select``
     - 4
     - SRAM under test
   * - ``tile_ctl.mem_addr``
     - 12
     - SRAM word address
   * - ``tile_ctl.mem_wdata``
     - 72
     - SRAM write data
   * - ``tile_ctl.mem_read``, ``tile_ctl.mem_write``
     - 1, 1
     - SRAM read and write enables
   * - ``tile_ctl.repair_si``
     - 1
     - repair chain serial input
   * - ``tile_ctl.repair_shift``
     - 1
     - the repair chain shifts at a rising edge where this is high
   * - ``tile_ctl.repair_update``
     - 1
     - one-cycle pulse that applies the chain contents
   * - ``tile_sts.scan_out``
     - 8
     - last cell of each chain
   * - ``tile_sts.capture_ack``
     - 1
     - capture acknowledge, asynchronous
   * - ``tile_sts.mem_rdata``
     - 72
     - SRAM read data, sampled at the end of the second cycle after
       ``mem_read`` (cycle t + 2 for a read in cycle t)
   * - ``tile_sts.repair_so``
     - 1
     - repair chain serial output
   * - ``tile_sts.tile_type``
     - 4
     - static tile type

Port timing
-----------

The core ports are synchronous to ``clk``, and their times count from the
rising edge of ``clk`` at the flops inside the chip that drive or take the
port, after the clock tree, not from the edge at the ``clk`` pin. The logic
on your side of a core port must therefore sit on a clock tree that the chip
balances with the tree of Fitzroy-PSN, so that both sides see the same edge.
The budgets below hold at the 1.876 ns period at the slow and the fast corner.

.. list-table::
   :header-rows: 1

   * - Ports
     - Dir
     - Settled by
     - Changes no earlier than
   * - AXI4-Stream inputs (``s_axis_tvalid``, ``s_axis_tdata``,
       ``s_axis_tlast``, ``m_axis_tready``), APB4 request, ``fuse_read_data``,
       ``boot_test``, ``tile_sts`` except ``capture_ack``
     - in
     - 469 ps after the edge
     - 40 ps after the edge
   * - AXI4-Stream outputs, APB4 response, ``irq``, fuse read and program
       outputs, ``tile_ctl``
     - out
     - 1,407 ps after the edge (469 ps before the next edge)
     - 20 ps after the edge
   * - ``tms``, ``tdi``
     - in
     - 4,000 ps after the falling edge of ``tck``
     - 500 ps after the falling edge of ``tck``
   * - ``tdo``, ``tdo_en``
     - out
     - 4,000 ps before the rising edge of ``tck``
     - 200 ps after the rising edge of ``tck``

The times of the TAP ports count from the edges of ``tck`` at its pin. ``tck``
needs no phase relation to ``clk``, because every crossing between the two
clocks lies inside the controller. ``rst_n`` and ``trst_n`` are asserted
asynchronously and need no timing against either clock, and neither does
``tile_sts.capture_ack``, which passes a synchronizer.

Packets
-------

Every packet is a header word and up to seven payload words. The header is
the same at ingress, inside the mesh and at egress.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:29
     - class
     - see the class table
   * - 28:26
     - length
     - payload words (packet words minus one)
   * - 25:6
     - addressing
     - multicast or unicast form, by class
   * - 5:0
     - stream
     - stream number, or a tag for register accesses

.. list-table::
   :header-rows: 1

   * - Class
     - Name
     - Addressing
     - Sent by
   * - 0
     - stream
     - multicast
     - tester (command to the controller), controller (marker in the mesh)
   * - 1
     - scan data
     - multicast
     - tester
   * - 2
     - multicast register write
     - multicast
     - tester
   * - 3
     - unicast register write
     - unicast
     - tester
   * - 4
     - unicast register read
     - unicast
     - tester, controller
   * - 5
     - repair data
     - unicast
     - controller only
   * - 6
     - response
     - unicast
     - nodes and controller, seen at egress
   * - 7
     - spare
     - none
     - never accepted

The multicast form selects every tile inside an inclusive rectangle whose
type matches. Type 15 matches every tile.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 25:22
     - tx0
   * - 21:18
     - ty0
   * - 17:14
     - tx1
   * - 13:10
     - ty1
   * - 9:6
     - tile type

The unicast form names one tile and carries a 12-bit field whose meaning
depends on the class.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 25:22
     - tx
   * - 21:18
     - ty
   * - 17:6
     - class field

Register accesses
~~~~~~~~~~~~~~~~~

Node registers are 32 bits wide at word addresses 0 to 255. Classes 3 and 4
use this class field:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 17
     - ack
     - class 3 only: answer with a write acknowledge
   * - 16:14
     - count
     - class 4 only: words to read minus one
   * - 13:6
     - addr
     - first register address

A class 3 packet writes its payload words to ``addr``, ``addr + 1`` and so on.
A class 4 packet has no payload and is answered by a read-data response that
carries ``count + 1`` words from consecutive addresses. A class 2 packet uses
the multicast form, so payload word 0 holds the first register address in
bits 7:0 and the data words follow it. It has at least two payload words and
is never acknowledged.

The stream field of a register access is your tag and comes back in its
response. Tags 32 to 63 are reserved for reads made inside the controller,
and a tester read or acknowledged write that uses one is dropped at ingress.

Responses
~~~~~~~~~

A response carries the source tile in tx and ty (0 and 0 for responses made
by the controller) and this class field:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 17:14
     - subtype
   * - 13:6
     - aux

.. list-table::
   :header-rows: 1

   * - Subtype
     - Name
     - Stream field
     - aux
     - Payload
   * - 0
     - fail entry
     - stream
     - 0
     - w0 pattern number, w1 shift cycle in 31:16 and failing channels in 7:0
   * - 1
     - read data
     - tag
     - first address
     - the words read
   * - 2
     - write acknowledge
     - tag
     - first address
     - none
   * - 3
     - done
     - stream
     - 0
     - for a scan stream w0 shift slots, w1 lost strobes, w2 failing slots,
       w3 overflows and w4 capture errors, for an MBIST stream w0 memories
       tested, w1 memories soft-repaired, w2 failing memories, w3
       unrepairable memories and w4 0
   * - 4
     - repair loaded
     - 0
     - tile type in 3:0
     - none
   * - 5
     - paused
     - stream
     - 0
     - none
   * - 8
     - tester credit
     - stream
     - 0
     - w0 packet credits returned
   * - 9
     - stream event
     - stream
     - event
     - none

Fail entries, read data, write acknowledges, tester credits and stream events
leave on egress. Done, paused and repair-loaded responses are consumed inside
the controller and their counts appear in the per-stream statistics.

.. list-table::
   :header-rows: 1

   * - Event
     - Name
     - Meaning
   * - 1
     - admitted
     - the stream has been charged to the budget and its setup marker is sent
   * - 2
     - paused
     - every node of the stream has stopped after a budget decrease
   * - 3
     - resumed
     - the stream is shifting again
   * - 4
     - done
     - every tile of the stream has sent its done response
   * - 5
     - error
     - the completion timeout expired
   * - 6
     - rejected
     - an OPEN named a stream that is not free, or carried a bad command word

Streams
-------

A stream is a scan or MBIST run over a set of tiles. You open it with an OPEN
command, send its data packets against credits and close it with a CLOSE
command. A command is a class 0 packet whose addressing is the stream's
rectangle and tile type and whose stream field is the stream number (0 to 63).

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:28
     - kind
     - 1 OPEN, 2 CLOSE
   * - 0
     - 27:26
     - mode
     - 0 scan, 1 MBIST
   * - 0
     - 25
     - format
     - 0 compare records of 24 bits, 1 load-only records of 8 bits
   * - 0
     - 24
     - compare enable
     - 0 disables the compare of every record
   * - 0
     - 23
     - boot
     - set only in the setup markers of the power-up memory test. An OPEN
       with this bit set is accepted and stored with the bit clear.
   * - 0
     - 22
     - soft repair
     - in an MBIST stream, write the new repairs into the repair chain after
       the last memory (see the MBIST chapter). A scan stream ignores it.
   * - 0
     - 20:16
     - divisor
     - one shift slot every divisor cycles, 2 to 16
   * - 0
     - 7:0
     - weight
     - power tokens per tile
   * - 1
     - 31:16
     - capture window
     - cycles in each capture window
   * - 1
     - 15:0
     - shift count
     - records shifted per pattern

An OPEN has two payload words and a CLOSE has one (word 0 with kind 2). Scan
data packets are class 1 with the stream's number. Their addressing is
checked like any multicast header, and the controller sends them into the
mesh with the addressing given at OPEN.

Records
~~~~~~~

A compare record is 24 bits: scan-in in bits 7:0, expected in 15:8 and mask
in 23:16, with bit c of each field belonging to channel c. A load-only record
is the 8 scan-in bits alone. Records are packed least significant bit first
and without gaps over every payload word of every data packet of a stream.
Bit b of the stream is bit ``b mod 32`` of payload word ``b / 32``, counting
payload words across packets, so a record may span two packets. Bits after
the last whole record are ignored.

Records ``p * S`` to ``p * S + S - 1`` form pattern p, where S is the shift
count. Pattern numbers and shift cycles in fail entries count from 0 at the
stream's first record.

Credits
~~~~~~~

Every stream starts with four packet credits at OPEN. A data packet uses one
credit. The controller returns credits in tester-credit responses as packets
leave its stream buffer, and may return several in one response. With credits,
ingress never waits on a stream that waits for admission or is paused. A data
packet sent without a credit is held until a credit of its stream is returned.
A held packet of one or two payload words is taken whole into stream control,
so the register packets behind it go on up to the next stream packet, which
waits with every packet behind it. A longer held packet stays in the port
bridge, and every later ingress packet waits behind it. The bridge buffers 16
ingress words, and ``s_axis_tready`` falls once those are taken. A data packet
for a stream that is not open is dropped and counted in ``ERR_NO_STREAM``.

Admission and power
~~~~~~~~~~~~~~~~~~~

A stream is charged to the power budget before its setup marker leaves, and
its tile set must not overlap a stream that is already charged. Every cycle,
the admitted and pausing totals together are at or under the live budget. The
admission order, the weight of a tile set, the completion timeout and the
stream events are given in the chapter on stream control below.

Repair field
------------

The repair field of a tile is 640 bits: sixteen 40-bit records, record m in
bits ``40m + 39`` to ``40m``.

.. list-table::
   :header-rows: 1

   * - Record bits
     - Field
   * - 39
     - row 1 valid
   * - 38:27
     - row 1
   * - 26
     - row 0 valid
   * - 25:14
     - row 0
   * - 13:7
     - column 1 (0 unused, else IO index plus 1)
   * - 6:0
     - column 0

The controller sends each tile three repair packets with the field's words 0
to 6, 7 to 13 and 14 to 19 (class 5, class field = first word offset).
Repair-done is reached when every tile has sent its repair-loaded response.
A repair packet that reaches a node while an MBIST stream is active there is
stored, but the node loads its chain only after it has sent that stream's done
response, so the repair-loaded response follows the done response.
How a node shifts, captures, compares and loads its repair chain is given in
the chapter on the test node below.

Mesh
----

The mesh carries every packet on one of four virtual channels, whose depths
are fixed.

.. list-table::
   :header-rows: 1

   * - VC
     - Depth
     - Switching
     - Routing
   * - 0 unicast adaptive
     - 5 flits
     - wormhole
     - any productive direction, the one with more free credits
   * - 1 unicast escape
     - 5 flits
     - wormhole
     - XY
   * - 2 multicast
     - 13 flits
     - virtual cut-through
     - XY tree over the rectangle
   * - 3 response
     - 5 flits
     - wormhole
     - XY to router (0,0), then West to the controller

A unicast head that finds no adaptive credit in any productive direction takes
the escape VC in its XY direction, and at the next router it may return to the
adaptive VC. The choice is made again in every cycle the head waits. A
multicast head leaves on a branch only when that branch has room for the whole
packet, each branch sends the flits as it wins, and a buffer slot is freed when
every branch has sent its flit. An output VC belongs to one packet from head to
tail. A unicast destination beyond the mesh edge, which ingress never passes,
is routed to the nearest edge router. A hop takes three cycles, and a hub that
holds its multicast input stalls every branch of the tree behind it.

Every cluster tile is one module for every position. Its router and hub read
the router position from two input ports (``mesh_tile_router_x`` and
``mesh_tile_router_y``), which ``fz_mesh`` ties to constants. The hub forms
the tile coordinates of its nodes from them (the router position times the
span of 2 in the large build and 1 in the small one, plus the node's column or
row), and the router forms from them the tiles it serves and which of its
neighbours exist. A position outside the build's mesh is not defined.

Router pipeline
~~~~~~~~~~~~~~~

A router has two stages. In stage 1 each input picks one of its VCs by round
robin, and each output then picks one of the inputs that bid for it, also by
round robin. A multicast VC can win several outputs in one cycle. In stage 2
the granted flit is read through the crossbar into the output register that
drives the link, and the downstream router writes the link straight into its
VC buffer.

Stage 1 reads only registers. Each input VC holds its bid (the outputs it
wants and the output VC) in a register, and each output holds the credits of
its VCs as room flags, one flag for each flit of room in the downstream
buffer. Both are computed one cycle ahead, from the registered state and the
changes that the current cycle's grants, arriving flits and returned credits
make. A body flit bids when its output VC has room for one flit. A wormhole
head bids only for an output VC that no other packet holds and that has room
for one flit. A multicast head bids on a branch only when that branch's VC is
not held and has room for the whole packet.

The credit for a freed slot is registered at the router or hub that frees it
and reaches the upstream side in the cycle after the grant, where it enters
the room flags. Every signal between two cluster tiles, and between the
controller and router (0,0), therefore leaves its block from a flop (the
controller's response credit through one decode gate after it). The
credit loop is 5 cycles, so a 5-flit VC carries one flit per cycle, and the
13-flit multicast VC (one 8-flit packet plus the loop) carries back-to-back
8-flit packets without a gap. The controller's injection credits and the
hub's multicast input take the same depths.

Errors at ingress
-----------------

Every ingress packet is checked whole before it is used. A bad packet is
dropped and counted by cause, and ``s_axis_tready`` stays high while it
drains.

.. list-table::
   :header-rows: 1

   * - Case
     - Counter
   * - TLAST earlier or later than the length field says
     - ``ERR_BAD_LENGTH``
   * - class 5, 6 or 7
     - ``ERR_BAD_CLASS``
   * - a tile coordinate outside the build
     - ``ERR_BAD_COORD``
   * - a rectangle with tx0 > tx1 or ty0 > ty1
     - ``ERR_BAD_RECT``
   * - a reserved tag on a read or acknowledged write
     - ``ERR_BAD_TAG``
   * - a command with an unknown kind, OPEN of a stream in use, CLOSE of a free stream
     - ``ERR_BAD_COMMAND``
   * - scan data for a stream that is not open
     - ``ERR_NO_STREAM``

Egress backpressure
-------------------

The controller sinks every response flit from the mesh in the cycle it
arrives. Fail entries, read data and write acknowledges wait in a 64-word
egress buffer. A fail entry that does not fit is dropped whole and counted in
``ERR_EGRESS_DROP`` and in the stream's egress drops. A write acknowledge that
does not fit is dropped and counted in ``ERR_EGRESS_DROP`` as well. Tester
credits and stream events wait for egress and are never dropped. A complete
fail log therefore needs a tester that keeps egress drained.

A tester read is sent into the mesh only after room for its response (its
count plus two words) has been reserved, so read data that arrives before
the read timeout below is never dropped.
Register packets (classes 2, 3 and 4) from both ingress sources wait for this
in a 16-word queue of their own, in the order they were taken, so a read that
waits for room holds the register packets behind it but never stream commands
or scan data. When the queue is full, the next register packet waits at
ingress and holds the packets behind it on its port.

Every read of a tile inside the build is answered while the core stays out of
reset. A read is lost only when its node never answers, for example a node
that is broken or not clocked. When reads are outstanding and no read data
has arrived for 1,048,576 cycles, the bridge gives back the room of every
outstanding read. Read data that arrives after that takes free egress room
like a fail entry, and is dropped whole and counted in ``ERR_EGRESS_DROP``
when there is none.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - packets of one stream (commands and data)
     - kept in ingress order up to the nodes
   * - unicast packets to one tile
     - may arrive in any order, so each is self-contained
   * - multicast register writes and stream markers
     - kept in ingress order at every node they reach
   * - APB and TAP register accesses in the same cycle
     - APB is served first, the TAP access in the next cycle
   * - register packets of both ingress sources
     - kept in the order the bridge took them, up to the mesh
   * - stream data and a register read that waits for egress room
     - the stream data passes the read
   * - a register read of a node during a stream
     - served between packets of the stream, in no fixed order against its data
   * - fail entries of one node
     - leave egress in the order the node logged them
   * - responses of different nodes
     - leave egress in no fixed order

Pause, abort and repair boot
----------------------------

The budget decrease, MBIST and the fuse path are specified here ahead of
their logic, so that the rules below hold from the start.

A pausing stream becomes paused when every tile of its set has either sent its
done response or answered the pause marker with a paused response. A node that
has finished the stream ignores its pause and resume markers. A harvested node
answers pause markers of scan and MBIST streams at once.

When the completion timeout of a stream expires, the stream is marked error,
an error event is sent and an abort marker follows the stream's last packet.
A node that receives the abort marker stops the stream (at the next operation
boundary for MBIST) and sends its done response. The stream's tokens, tiles and
stream number stay held until every tile of its set has sent that done
response, or until a core reset, so a late done response can never be counted
for a reopened stream. Writing 0 to the state word of a stream in error
releases it at once, for a tile table that names a tile the stream never
reached.

With a capture timeout set, a node's done response can come up to that many
cycles after the stream's last capture window, because it waits for the
capture handshake to close.

At boot the fuse reader first walks every committed session and reads it whole
to check its CRC. A session whose CRC fails is excluded from the boot and
flagged in ``STATUS``, and none of its repairs reach a tile. Decoding starts
only after this walk.

The merge of several sessions keeps one valid bit per tile, cleared by every
core reset. A tile's records read as zero while its bit is clear, and the
first session that contains the tile writes all sixteen of its records, so
the merge RAM is never cleared word by word at boot.

The session format, the boot walk, the merge and the fuse reader's registers
are given in the repair path chapter below.

Power-up memory test
--------------------

With the ``boot_test`` strap high, every core reset is followed by a test of
the memories of every tile and a repair of what it finds, without software and
without a tester. The fuse boot runs first, as after every core reset. At
repair-done the controller opens one internal MBIST stream, called a band, for
each group of tile rows. Each node runs the boot table's program for its own
tile type, and then writes the new repairs into the spares that the fuse
repair left free in its repair chain. The fuse array is never programmed. The
repairs stay in the chains until the next core reset, and every core reset
runs the whole sequence again. The sequence ends when every band has been
released, and ``BOOT_TEST_STATUS.done`` and the boot-test-done interrupt cause
are then set.

The controller takes ``boot_test`` at every rising edge of ``clk`` while the
core is in reset, and keeps the value taken at edge 3 until the next core
reset. Hold the strap steady from edge 1 to edge 3. A change at any other
time has no effect until the next core reset. With the strap low at edge 3,
nothing of this section happens, every boot-test register reads 0 and the
design behaves as without the feature.

Bands are internal streams. They send no tester credits and no stream events
to egress, and nothing in the sequence waits on egress, APB, the TAP or
ingress, so the sequence completes with ``m_axis_tready`` low from reset and no
tester attached. From the first cycle after a core reset with the strap high
until the sequence ends, every stream packet (class 0 and class 1) waits in the
port bridge, from the AXI4-Stream port and from the TAP alike, together with
every packet behind it on the same port. ``s_axis_tready`` falls once the
bridge's buffer is full, and the TAP injection FIFO fills and then drops
pushed words as the TAP chapter describes. Register packets ahead of a waiting
stream packet are sent, and APB and TAP register accesses are served
throughout. Tester streams therefore never share the stream table, the aging
count or the stream numbers with the bands.

.. list-table::
   :header-rows: 1

   * - Event during the sequence
     - Effect
   * - core reset (``rst_n`` low) during the fuse boot, a band's MBIST run or
       the chain shift
     - Everything starts again: the stream table, the bands and every
       boot-test register return to their reset values, the strap is taken
       again at the release and the fuse boot reloads every repair chain. A
       node cut off in its MBIST run sends no done response. A node cut off in
       the middle of its chain shift never pulses ``repair_update``, and the
       fuse boot reloads the chain and pulses it, so the half-shifted
       contents are never applied. The waiting stream packets are lost with the bridge's
       contents.
   * - TAP reset (``trst_n`` low or five ``tms``-high cycles)
     - No effect on the sequence. The TAP is reset as the TAP chapter
       describes, and a stream packet that already waits whole in the bridge
       is still delivered after the sequence ends.
   * - write of 1 to ``BOOT_TEST_CONTROL.abort``
     - Bands not yet admitted are removed, the running bands are aborted,
       and the sequence ends with ``BOOT_TEST_STATUS.aborted`` set once every
       band is released. Chains of tiles that finished keep their new repairs.
   * - budget decrease
     - Bands pause and resume like tester streams.

The sequence, its timing and the budget rules are given in the stream control
chapter, the node's part in the MBIST chapter and the registers in the
register chapter.

.. include:: stream_control.rst

.. include:: node.rst

.. include:: mbist.rst

.. include:: repair_path.rst

.. include:: registers.rst

.. include:: tap.rst
