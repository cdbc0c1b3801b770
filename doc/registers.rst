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
clear) and RC (read, any write clears). Bits that a field does not use read as
zero and ignore writes.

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
     - see fields
     - 0 ``repair_done``, 1 ``budget_pending``, 2 ``admission_held``, 3 ``stream_flagged``, 4 ``stream_error``
   * - 0x000c
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - 0 stream error, 1 stream flagged, 2 ingress error, 3 egress drop, 4 repair done, 5 budget reached
   * - 0x0010
     - ``BUDGET``
     - RW
     - 0xffff
     - 15:0 power budget target
   * - 0x0014
     - ``LIVE_BUDGET``
     - RO
     - see fields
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
   * - 0x0400 to 0x07ff
     - repair window
     - unit
     - unit
     - compressor and fuse programmer
   * - 0x0800 to 0x0bff
     - tile window
     - unit
     - unit
     - one word per tile
   * - 0x1000 to 0x1fff
     - stream window
     - unit
     - unit
     - 64 bytes per stream

``STATUS``, ``LIVE_BUDGET``, ``ADMITTED_WEIGHT`` and ``PAUSING_WEIGHT`` show
the governor and repair path as they are in the cycle of the read. The budget
target resets to 0xffff, so every stream fits and you can run streams from
reset without software. Write the budget before you rely on the power limit.

Access rules
------------

A register access on APB takes no wait state. The register file samples the
request in the setup phase, and ``pready`` is high in the first access cycle.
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
counter. Events in the same cycle as the clearing write are kept, so the
counter then reads 1 or 2. An ingress packet that fails several checks is counted once, under the
first failing check in this order: class, coordinates, rectangle, tag, length.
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

Write a one to a bit to clear it. A cause that arrives in the same cycle as
the clearing write sets the bit again. A level that stays high does not set its
bit again after it has been cleared.

Checking the register file
--------------------------

The unit tests ``dv/regs/regs_large.test`` and ``dv/regs/regs_small.test``
check every value in this document against a model written in the testbench,
in both builds and from a random start state. They cover the reset values,
read and write of every register, every ``pslverr`` case, window forwarding
with a stretched ``ready``, APB and TAP in the same cycle, both counter
carries, counter saturation and clear, one error cause from both ingress
sources in consecutive cycles, the interrupt causes, a reset during a
window access and an access in the first cycle after reset. Saturation and the
cycle counter carry are reached by loading a count close to the limit into the
counter from the testbench.
