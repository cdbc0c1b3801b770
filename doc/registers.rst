Controller registers
====================

The controller's registers are 32 bits wide at byte addresses on the APB4
port. The same register file is reached from the TAP register-access
instructions. Addresses below 0x0400 are held in the register file itself.
Three windows pass an access on to the unit that owns it: the repair path, the
tile table and the stream table. The C header ``sw/fz_regs.h`` gives every
address, field and reset value below. It is generated from the RTL by
``sw/gen_fz_regs.py``, and ``make lint`` fails when the committed header and
the RTL disagree.

Register map
------------

Access types are RO (read only), RW (read and write), W1C (read, write one to
clear), W1S (read, write one to set) and RC (read, any write clears). Bits that
a field does not use read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x465a0100 (small build 0x465a0101)
     - 31:16 block code 0x465a, 15:8 version 0x01, 0 small build
   * - 0x0004
     - ``CONTROL``
     - RW
     - 0x0
     - 0 ``irq_enable``
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x4
     - 0 ``repair_done``, 1 ``budget_pending``, 2 ``admission_held``, 3 ``stream_flagged``, 4 ``stream_error``,
       5 ``boot_bad_session``, 6 ``boot_truncated``, 7 ``merge_flagged``, 8 ``prog_busy``
   * - 0x000c
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - 0 stream error, 1 stream flagged, 2 ingress error, 3 egress drop, 4 repair done, 5 budget reached,
       6 boot test done
   * - 0x0010
     - ``BUDGET``
     - RW
     - 0xffff
     - 15:0 power budget target
   * - 0x0014
     - ``LIVE_BUDGET``
     - RO
     - 0xffff
     - 15:0 budget in force
   * - 0x0018
     - ``ADMITTED_WEIGHT``
     - RO
     - 0x0
     - 15:0 weight of the admitted streams
   * - 0x001c
     - ``PAUSING_WEIGHT``
     - RO
     - 0x0
     - 15:0 weight of the streams that are pausing
   * - 0x0020
     - ``AGE_LIMIT``
     - RW
     - 0x10
     - 7:0 admissions a queued stream may be passed over
   * - 0x0024
     - ``STREAM_TIMEOUT``
     - RW
     - 0x00100000
     - 31:0 completion timeout in cycles
   * - 0x0028
     - ``CYCLE_LO``
     - RO
     - 0x0
     - 31:0 cycle counter, low word
   * - 0x002c
     - ``CYCLE_HI``
     - RO
     - 0x0
     - 31:0 cycle counter, high word as latched by the last ``CYCLE_LO`` read
   * - 0x0030
     - ``WEIGHT_ACC_LO``
     - RO
     - 0x0
     - 31:0 admitted-weight accumulator, low word
   * - 0x0034
     - ``WEIGHT_ACC_HI``
     - RO
     - 0x0
     - 31:0 accumulator high word as latched by the last ``WEIGHT_ACC_LO`` read
   * - 0x0040
     - ``FUSE_READ_LATENCY``
     - RW
     - 0x2
     - 3:0 fuse read latency in cycles
   * - 0x0044
     - ``FUSE_PULSE_WIDTH``
     - RW
     - 0x42a (1066)
     - 15:0 fuse program pulse width in cycles
   * - 0x0048
     - ``FUSE_RETRY_LIMIT``
     - RW
     - 0x3
     - 3:0 program retries per word
   * - 0x0050
     - ``BOOT_TEST_STATUS``
     - RO
     - 0x0 (0x3 with ``boot_test`` high)
     - 0 ``enabled``, 1 ``running``, 2 ``done``, 3 ``aborted``, 4 ``expired``,
       5 ``closed``, 6 ``unrepairable``
   * - 0x0054
     - ``BOOT_TEST_TILES``
     - RO
     - 0x0
     - 15:0 tiles tested, 31:16 tiles untested
   * - 0x0058
     - ``BOOT_TEST_REPAIRS``
     - RO
     - 0x0
     - 15:0 tiles soft-repaired, 31:16 tiles with an unrepairable memory
   * - 0x005c
     - ``BOOT_TEST_FIRST_TILE``
     - RO
     - 0x0
     - 7:0 index of the first unrepairable tile (``ty * G + tx``), 31 valid
   * - 0x0060
     - ``BOOT_TEST_CONTROL``
     - W1S
     - 0x0
     - 0 ``abort``
   * - 0x0080
     - ``ERR_BAD_LENGTH``
     - RC
     - 0x0
     - 31:0 ingress packets whose TLAST and length field disagree
   * - 0x0084
     - ``ERR_BAD_CLASS``
     - RC
     - 0x0
     - 31:0 ingress packets of class 5, 6 or 7
   * - 0x0088
     - ``ERR_BAD_COORD``
     - RC
     - 0x0
     - 31:0 ingress packets with a tile coordinate outside the build
   * - 0x008c
     - ``ERR_BAD_RECT``
     - RC
     - 0x0
     - 31:0 ingress packets with tx0 > tx1 or ty0 > ty1
   * - 0x0090
     - ``ERR_BAD_COMMAND``
     - RC
     - 0x0
     - 31:0 stream commands refused by stream control
   * - 0x0094
     - ``ERR_NO_STREAM``
     - RC
     - 0x0
     - 31:0 scan data for a stream that is not open
   * - 0x0098
     - ``ERR_BAD_TAG``
     - RC
     - 0x0
     - 31:0 tester reads and acknowledged writes with a reserved tag
   * - 0x009c
     - ``ERR_TAP_ABANDON``
     - RC
     - 0x0
     - 31:0 TAP injection packets abandoned at the port bridge
   * - 0x00a0
     - ``ERR_EGRESS_DROP``
     - RC
     - 0x0
     - 31:0 response packets dropped because egress was full
   * - 0x00a4
     - ``ERR_READ_TIMEOUT``
     - RC
     - 0x0
     - 31:0 programming sessions ended by a signature read timeout
   * - 0x0400
     - ``PROG_CONTROL``
     - RW
     - 0x0
     - 0 ``start`` (reads busy), 1 ``dry_run``
   * - 0x0404
     - ``PROG_STATUS``
     - RO
     - 0x0
     - 0 ``busy``, 1 ``done``, 2 ``committed``, 3 ``aborted``, 4
       ``refused``, 5 ``empty``, 6 ``dry_run``, 7 ``blocked``, 11:8
       ``cause``, 12 ``length_lost``
   * - 0x0408
     - ``PROG_SESSION_WORDS``
     - RO
     - 0x0
     - 10:0 words of the last session
   * - 0x040c
     - ``PROG_TOKEN_BITS``
     - RO
     - 0x0
     - 15:0 token bits of the last session
   * - 0x0410
     - ``PROG_RETRIES``
     - RO
     - 0x0
     - 31:0 bits pulsed again in the last session
   * - 0x0414
     - ``PROG_NEXT_FREE``
     - RO
     - 0x0
     - 10:0 first word of the next session
   * - 0x0418
     - ``PROG_ENCODE_BYTES``
     - RO
     - 0x0
     - 31:0 bytes encoded in the last session
   * - 0x041c
     - ``PROG_ENCODE_CYCLES``
     - RO
     - 0x0
     - 31:0 encoder cycles of the last session
   * - 0x0420
     - ``PROG_SESSION_TILES``
     - RO
     - 0x0
     - 8:0 tiles in the last session
   * - 0x0424 to 0x04ff
     - repair window
     - none
     - none
     - answers with an error
   * - 0x0500 to 0x07ff
     - repair window
     - unit
     - unit
     - fuse reader, listed below
   * - 0x0800 to 0x0bff
     - tile window
     - unit
     - 0x0
     - one word per tile, listed below
   * - 0x1000 to 0x1fff
     - stream window
     - unit
     - 0x0
     - 64 bytes per stream, listed below

``STATUS``, ``LIVE_BUDGET``, ``ADMITTED_WEIGHT`` and ``PAUSING_WEIGHT`` show
the governor and repair path as they are in the cycle of the read. After a core
reset ``STATUS`` reads 0x4: admission is held until repair-done, and every
other bit is clear until its event. ``admission_held`` clears when
``repair_done`` sets, and ``prog_busy`` is set while the fuse programmer runs
a session. The budget
target resets to 0xffff, so every stream fits and you can run streams from
reset without software. Write the budget before you rely on the power limit.

Power-up memory test registers
------------------------------

The registers at 0x0050 to 0x0060 report the power-up memory test of the
stream control chapter. A core reset returns them to the values in the map,
where ``BOOT_TEST_STATUS`` reads 0x3 from the first cycle after the reset when
``boot_test`` was high at edge 3, and 0x0 otherwise. With the strap low they
keep reading 0, and a write to ``BOOT_TEST_CONTROL`` has no effect.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``enabled``
     - ``boot_test`` was high at the last reset release
   * - ``running``
     - the sequence has not ended, set from the reset release with the strap
       high and cleared when the sequence ends
   * - ``done``
     - the sequence has ended and every band has been released
   * - ``aborted``
     - the sequence was ended by ``BOOT_TEST_CONTROL.abort``
   * - ``expired``
     - the sequence was ended by its cycle limit
   * - ``closed``
     - at least one band was closed untested because its weight was over the
       live budget
   * - ``unrepairable``
     - at least one tile reported an unrepairable memory, and
       ``BOOT_TEST_FIRST_TILE`` is valid
   * - ``abort``
     - write 1 while ``running`` is set to end the sequence. The bit then reads
       1 until the next core reset. A write while ``running`` is clear, and a
       write of 0, has no effect.

The counts are final when ``done`` is set. Before that they hold the tiles
counted so far. The first unrepairable tile is the one with
the lowest index among the tiles that have reported an unrepairable memory.
``aborted`` and ``expired`` are never both set. The boot-test-done interrupt
cause (bit 6) is set when ``done`` rises.

Fuse reader registers
---------------------

The fuse reader answers 0x0500 to 0x07ff. Every register is RO and reset by a
core reset. A write, or an address not listed here, is answered with an
error. The counts and the next free word are final once
``BOOT_STATUS.walk_checked`` is set, and the merge flags once
``BOOT_STATUS.loaded`` is set. The boot walk and merge rules are in the repair
path chapter.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 8 54

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0500
     - ``BOOT_STATUS``
     - RO
     - 0x0
     - 0 ``walk_checked`` (every header walked and every committed session's
       CRC checked), 1 ``fuse_released`` (the reader has given back the fuse
       read port), 2 ``loaded`` (every merged field has been passed to the
       distributor), 3 ``bad_session``, 4 ``truncated``, 5 ``merge_flagged``
   * - 0x0504
     - ``BOOT_SESSIONS``
     - RO
     - 0x0
     - 7:0 committed sessions, 15:8 sessions loaded (CRC good), 23:16
       sessions with a bad CRC, 31:24 uncommitted sessions skipped
   * - 0x0508
     - ``BOOT_NEXT_FREE``
     - RO
     - 0x0
     - 10:0 (8:0 in the small build) the word after the last session walked,
       where the next session is appended, 31 appends blocked by a session
       without a good length (none, or two copies that differ)
   * - 0x050c
     - ``BOOT_READ_WORDS``
     - RO
     - 0x0
     - 15:0 words read to check CRCs (every committed session, header and
       CRC word included), 31:16 fuse words read by the reader in both passes
   * - 0x0600 + 4k
     - ``MERGE_FLAGS``
     - RO
     - 0x0
     - 15:0 flagged memories of tile 2k, 31:16 of tile 2k + 1, bit m for
       memory m, k from 0 to 127 (0 to 7 in the small build)

Reset values in the windows and the nodes
-----------------------------------------

A core reset returns the words of both windows to the values below, and a node
reset returns the node's registers to theirs. Software can read every one of
them before the unit has done anything else. The node registers 0x00 to 0x0d
reset to the values of the node chapter.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Register
     - Reset
     - Fields at reset
   * - tile table word (0x0800 + 4 * tile)
     - 0x0
     - type 0, harvested 0 and type valid 0 until the tile's repair-loaded
       response arrives
   * - stream window, words 0 to 15
     - 0x0
     - state ``FREE`` with every flag, count and counter 0, until the
       stream's first OPEN
   * - ``MARCH_ELEMENT`` 0 to 15 (node 0x20 to 0x2f)
     - 0x4
     - one r0, ascending, fast column
   * - ``MBIST_CONTROL`` (node 0x30)
     - 0x1
     - one element, solid background, no memory enabled
   * - ``MBIST_STATUS`` (node 0x31)
     - 0x0
     - not busy, not paused, no run ended, no abort, and memory under test
       (7:4) 0 until the first memory of the first run is selected
   * - ``MBIST_OPERATIONS`` (node 0x32)
     - 0x0
     - no test port operation issued
   * - ``GEOMETRY`` 0 to 15 (node 0x40 to 0x4f)
     - 0x1001
     - one row of one bit, no column address bits
   * - ``SIGNATURE`` words 0 to 21 (node 0x60 to 0x75)
     - 0x0
     - empty repair field, no memory tested

Access rules
------------

A register access on APB takes no wait state. The register file samples and
decodes the request in the setup phase and acts on it in the access phase.
``pready`` is high in the first access cycle, and a write takes effect at the
end of the cycle after the one in which it was served (for APB, the access
cycle). A read served in that cycle, which can only come from the other
requester, already returns the written value, so the order of service is
kept.
A window access holds ``pready`` low until the owning unit answers, and
completes in the cycle after that answer. While the core is in reset
``pready`` is low. An access whose setup phase falls in the first cycle after
reset is served normally.

The access fails with ``pslverr`` and has no effect in these cases:

* the address is not in the map above, or is not a multiple of four,
* a write to an RO register,
* a write whose ``pstrb`` is not 0b1111, to any register or window,
* a window access that its unit answers with an error.

``pprot`` is ignored, and so is ``pstrb`` on a read.

The TAP reaches the same registers with whole-word writes. When an APB request
and a TAP request arrive in the same cycle, APB is served first and the TAP
access in the next cycle. A window access from either side holds the other
until it completes.

A window receives the request as the full byte address, with the write flag
and the write data. Only one window request is open at a time, and it is held
until the unit raises ``ready`` for one cycle.

Counters
--------

The cycle counter counts every core clock cycle after reset. The admitted
weight accumulator adds ``ADMITTED_WEIGHT`` every cycle, so the ratio of the
two gives the average admitted weight. Both are 64 bits wide. Read the low
word first: that read latches the high word of the same cycle, and the next
read of the high word returns it. APB and TAP each have their own latch.

The error counters saturate at 0xffffffff. A write of any value clears a
counter. Events from the setup cycle of the clearing write on are kept, so a
counter read right after the clear holds only those. An ingress packet that
fails several checks is counted once, under the first failing check in this
order: class, coordinates, rectangle, tag, length.
A tester read whose count field is 7 asks for eight words, which no response
packet can carry, and is counted in ``ERR_BAD_LENGTH``.

The test port and the TAP have their own ingress checks. When both report the
same cause in one cycle, the counter adds two in that cycle, so no event is
lost or delayed.

Interrupts
----------

``irq`` is high while ``CONTROL.irq_enable`` is set and any ``IRQ_STATUS``
bit is set. It follows a change of either one cycle later.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - stream error
     - ``STATUS.stream_error`` rises
   * - 1
     - stream flagged
     - ``STATUS.stream_flagged`` rises
   * - 2
     - ingress error
     - any ingress error counter counts
   * - 3
     - egress drop
     - ``ERR_EGRESS_DROP`` counts
   * - 4
     - repair done
     - ``STATUS.repair_done`` rises
   * - 5
     - budget reached
     - ``STATUS.budget_pending`` falls
   * - 6
     - boot test done
     - ``BOOT_TEST_STATUS.done`` rises

Write a one to a bit to clear it. A cause that arrives in the setup or access
cycle of the clearing write sets the bit again. A level that stays high does
not set its bit again after it has been cleared.

Checking the register file
--------------------------

The unit tests ``dv/regs/regs_large.test`` and ``dv/regs/regs_small.test``
check every value in this document against a model written in the testbench,
in both builds and from a random start state. They cover the reset values,
read and write of every register, every ``pslverr`` case, window forwarding
with a stretched ``ready``, APB and TAP in the same cycle, a read by one
requester in the cycle after a write by the other, both counter
carries, counter saturation and clear, one error cause from both ingress
sources in consecutive cycles, the interrupt causes, a reset during a
window access and an access in the first cycle after reset. Saturation and the
cycle counter carry are reached by loading a count close to the limit into the
counter from the testbench.

The reset values of the windows are read at the top level by
``dv/top/top_reset_values_small.test`` and ``_large.test``. Each core reset
there is followed by one read in the first cycle after it, of ``STATUS`` or of
a tile table word, and the stream window is read before any stream is opened.
The MBIST unit test ``dv/mbist/mbist.test`` reads every MBIST register after
reset and ``MBIST_STATUS`` again after a reset in mid-run.
