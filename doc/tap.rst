Test access port
================

The TAP is an IEEE 1149.1 test access port in the ``tck`` domain. Besides
BYPASS and IDCODE it has two instructions of its own: one reaches the
controller registers, the other injects packets into the port bridge. Both
cross into the core clock through dual-clock FIFOs, so the TAP never waits on
the core and keeps working while the core is in reset.

Controller
----------

The controller is the standard sixteen-state machine. It samples ``tms`` and
``tdi`` on the rising edge of ``tck`` and changes ``tdo`` on the falling edge.
``tdo_en`` is high only in Shift-IR and Shift-DR, and ``tdo`` is low whenever
``tdo_en`` is low. Every register shifts least significant bit first, from
``tdi`` towards ``tdo``.

Test-Logic-Reset is entered when ``trst_n`` is low and after five rising edges
of ``tck`` with ``tms`` high, from any state. Both select IDCODE. Hold ``tms``
high while ``trst_n`` rises. The controller leaves reset on the third rising
edge after ``trst_n`` rises (two synchronizer stages and the controller's
retiming stage), so ``tms`` is first acted on at the fourth edge.

The instruction register is four bits wide. Capture-IR loads 0b0001, so the
first two bits shifted out are 1 and 0. A new instruction takes effect as the
controller leaves Update-IR. A data register is loaded in Capture-DR and acted
on as the controller leaves Update-DR.

Instructions
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Data register
     - Length
   * - 0x1
     - IDCODE
     - identification code
     - 32
   * - 0x8
     - REG_ACCESS
     - register access
     - 51
   * - 0x9
     - INJECT
     - packet injection
     - 34
   * - 0xf
     - BYPASS
     - bypass
     - 1
   * - every other code
     - BYPASS
     - bypass
     - 1

The bypass register captures 0. The identification code is 0x1465a001.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 31:28
     - version
     - 0x1
   * - 27:12
     - part number
     - 0x465a
   * - 11:1
     - manufacturer
     - 0x000
   * - 0
     - fixed
     - 1

Register access
---------------

REG_ACCESS reaches the controller registers of the register chapter with the
same addresses, as whole-word reads and writes. You start an access by
shifting in a request with the start bit set. The access runs while the
controller moves on, and you read its outcome from the capture of a later
scan. Each scan therefore shows the previous access and can start the next
one.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 50
     - ignored
     - error: the last access ended with an error
   * - 49
     - start: 1 starts the access at Update-DR
     - busy: an access is in flight
   * - 48
     - write: 1 write, 0 read
     - write bit of the last access started
   * - 47:32
     - byte address
     - byte address of the last access started
   * - 31:0
     - write data
     - read data of the last access

The captured read data is the register value for a read that ended without an
error, and 0 after a write or an error. Starting an access clears the error
bit and the read data. A start while busy is ignored, and so is its request,
so check that busy is 0 before you start the next access. After ``trst_n``
every captured bit is 0.

An access ends with the error bit set in these cases:

* the register file answers with an error, for the reasons given in the
  register chapter (an unknown or unaligned address, a write to a read-only
  register, or an error from a window),
* the core is in reset when the access starts; the access ends at once and
  nothing reaches the register file,
* the core is reset while the access is in flight; a write may or may not
  have taken effect.

The TAP sees the core through a synchronizer, so an access whose Update-DR
falls in the first four ``tck`` cycles after ``rst_n`` rises also ends with
the error bit set. From the sixth cycle on it reaches the register file.

When an APB request and a TAP request reach the register file in the same
cycle, APB is served first and the TAP access in the next cycle. With ``tck``
at 50 MHz and ``clk`` at 533 MHz, an access to a register below 0x0400 has
ended after four cycles in Run-Test/Idle, unless a window access or APB
traffic holds the register file. An access to a window takes as long as the
unit behind it, so poll the busy bit.

Packet injection
----------------

INJECT sends packets into the port bridge one 32-bit word per scan. Each word
goes into a 16-word FIFO that crosses into the core clock. The bridge checks
TAP packets like AXI4-Stream packets and merges the two sources at packet
boundaries with round-robin. Errors found in TAP packets are counted in the
same ingress error counters.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured
   * - 33
     - push: 1 sends the word at Update-DR
     - discarding: the rest of the current packet is being dropped
   * - 32
     - last: the word ends its packet
     - open: a packet has been started and not ended (0 while discarding)
   * - 31:16
     - word bits 31:16
     - dropped words since ``trst_n``, saturating at 65,535
   * - 15:8
     - word bits 15:8
     - 0
   * - 7:0
     - word bits 7:0
     - free words in the FIFO, 0 to 16

A scan with push at 0 sends nothing and only reads the status. The FIFO
passes words on as soon as the bridge takes them. One more word waits at the
bridge, so a stalled bridge holds 17 words before the FIFO is full.

The TAP cannot hold the tester back, so a word pushed when the free count is 0
is dropped and counted. A dropped word takes the rest of its packet with it:

* unless the dropped word has last set, the words after it are dropped and
  counted too, up to and including the next word with last set, and
  discarding is 1 until then,
* if the dropped word is not the first of its packet, the words of the packet
  already sent are abandoned at the bridge, which drops them and counts one in
  ``ERR_TAP_ABANDON``. The abandon waits for a free FIFO word, and the free
  count reads 0 until it has gone.

A packet never reaches the mesh with a word missing.

Resets
------

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``trst_n`` low
     - Test-Logic-Reset with IDCODE selected. Every captured bit of the
       access register returns to 0, and so do the open and discarding bits
       and the dropped-word count. The injection FIFO is emptied. A word that already waits at the bridge is
       still delivered. If the bridge then holds part of a packet, it drops
       that packet and counts one in ``ERR_TAP_ABANDON``. A register access
       that has reached the core still completes there, and its answer is
       discarded.
   * - five ``tms``-high cycles
     - Test-Logic-Reset with IDCODE selected. Nothing else changes: an open
       packet stays open and an access in flight completes.
   * - ``rst_n`` low
     - The injection FIFO is emptied and the bridge loses any part of a
       packet it held, without a count. If a packet was open, discarding is
       set, and its remaining words are dropped and counted. While the core is
       in reset the free count reads 0 and every pushed word is dropped and
       counted. A register access ends with the error bit set, as above. The
       controller, the instruction and the data registers keep working.

Checking the TAP
----------------

The unit test ``dv/tap/tap.test`` (``make test TEST_FLAGS=tap``) drives
``tck`` at 50 MHz against ``clk`` at 533 MHz and compares the TAP with a state
machine model written from the standard, a register file model and a bridge
model. It covers ``tdo`` and ``tdo_en`` with ``trst_n`` low from the start,
every state transition, the five-``tms`` reset from every state, IDCODE after
both resets, the IR capture value, BYPASS and every
unused code, reads, writes, refused and ignored accesses, accesses while the
core is in reset and around its release, packet order with last and abandon,
the FIFO full case with its drop count, ``trst_n`` during an access and during
an injection packet, and ``rst_n`` while the TAP shifts. Bound checkers hold
the FIFO and crossing handshakes.

Notes
-----

Every reset synchronizer gates its output with its own input, so the output
is low whenever the input is low, also before the first clock edge. In silicon
the gate changes nothing, because flops with an asynchronous reset that is low
from power-up are held in reset. A simulation model of those flops reacts only
to the falling edge of the reset, and a ``trst_n`` that is low from the start
of simulation has none. Started from random values, as under Verilator, the
stages could hold 1, and the TAP and both dual-clock FIFOs then ran unreset
until the first ``tck`` edge, where their checkers saw Gray pointers out of
step. The flops behind a synchronizer whose output is low from the start still
keep their start values until their first clock edge. The TAP's checker and
the test-clock side of the FIFOs' checkers are held off by the low reset until
then. The core-clock side of the FIFOs' checkers runs once the core leaves
reset, so with ``trst_n`` low and ``tck`` idle from the start of a two-state
simulation it can fire against test-clock pointers that kept their start
values.

The controller gates ``tdo`` and ``tdo_en`` with its reset in the same way, so
both are low whenever ``trst_n`` is low. Their flops change on the falling
edge of ``tck``, and a reset that is low from the start of simulation gives
them no edge, so they would show their start values until the first falling
edge of ``tck``.
