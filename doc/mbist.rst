MBIST and redundancy analysis
=============================

Every node runs a march test on up to 16 memories of its tile through the SRAM
test port, one memory at a time, and finds a repair for each failing memory
with the spare rows and columns that are still free. You write the program
and the geometry into node registers, then open an MBIST stream (mode 1) over
the tiles. The setup marker starts the engines and each node answers with a
done response when its last memory is tested.

Program registers
-----------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Contents
   * - 0x20 to 0x2f
     - ``MARCH_ELEMENT`` 0 to 15
     - bit 0 descending, bit 1 fast row, 4:2 operation count (1 to 6),
       6:5 operation 0, 8:7 operation 1 and so on to 16:15 operation 5
       (0 r0, 1 r1, 2 w0, 3 w1)
   * - 0x30
     - ``MBIST_CONTROL``
     - 4:0 element count (1 to 16), 6:5 background (0 solid,
       1 checkerboard, 2 row stripe, 3 column stripe), 31:16 memory enable
   * - 0x31
     - ``MBIST_STATUS``
     - read only: bit 0 busy, bit 1 paused, bit 2 a run has ended since the
       last start, bit 3 that run ended by an abort, 7:4 the memory under
       test. After the run they hold the last memory the run selected, which
       after an abort is the memory under test when the abort came. From a
       start until the first memory is selected they read 0.
   * - 0x32
     - ``MBIST_OPERATIONS``
     - read only: test port operations issued since the last start
   * - 0x40 to 0x4f
     - ``GEOMETRY`` 0 to 15
     - 6:0 width (1 to 72), 9:8 column address bits C (0 to 3),
       24:12 rows R (1 to 4096); R times 2^C is at most 4096
   * - 0x60 to 0x73
     - ``SIGNATURE`` words 0 to 19
     - the repair field of the last run, word w holding bits ``32w + 31``
       to ``32w``
   * - 0x74
     - ``SIGNATURE`` word 20
     - 15:0 tested memories, 31:16 failing memories, bit m for memory m
   * - 0x75
     - ``SIGNATURE`` word 21
     - 15:0 unrepairable memories, bit m for memory m, 31:16 zero

A written field outside its range is stored as the nearest limit: an operation
count of 0 as 1 and of 7 as 6, an element count of 0 as 1 and above 16 as 16, a
width of 0 as 1 and above 72 as 72, and R of 0 as 1 and above ``4096 / 2^C`` as
``4096 / 2^C``. Reserved bits read 0, and so do the addresses 0x33 to 0x3f and
0x50 to 0x5f. At reset every element holds one r0 in ascending fast-column
order, the control register selects one element, the solid background and no
memory, and every geometry is one row of one bit. Writes to 0x20 to 0x5f are
ignored while a run is active (``MBIST_STATUS`` bit 0), so a run always uses
the program it started with. A boot run (see below) neither reads nor locks
these registers, so writes during a boot run take effect. A signature read never clears the signature. It
is cleared by the next start and by reset.

Addresses
---------

A memory has R rows of 2^C words. Word address a is ``r * 2^C + c`` for row r
and column address c. In fast-column order the addresses of an ascending
element run from 0 to ``R * 2^C - 1``. In fast-row order they run with r
fastest: c from 0 to ``2^C - 1``, and for each c, r from 0 to R - 1. A
descending element runs the same sequence backwards.

Each element applies its operations in order at one address before it moves
to the next. Bit i of the background at row r and column address c is 0 for
solid, ``(r + c + i) mod 2`` for checkerboard, ``r mod 2`` for row stripe and
``i mod 2`` for column stripe. w0 writes the background, w1 its complement,
and r0 and r1 expect them. Bits at and above the width are written as 0 and
not compared. A read whose compared bits differ is a fail of row r with those
bits as its failing columns (IO indices).

The test port takes one operation per cycle. A read issued in cycle t
(``mem_read`` high) returns ``mem_rdata`` to be sampled at the end of cycle
``t + 2``. ``mem_select``, ``mem_addr`` and ``mem_wdata`` are meaningful only
while ``mem_read`` or ``mem_write`` is high, and ``mem_wdata`` is 0 for reads.

Repair records and redundancy
-----------------------------

Each memory has two spare rows and two spare columns. Before a run the node
reads its tile's repair chain back (a full circular shift, so the chain keeps
its contents), and the rows and columns already in use there are not free for
this run. For memory m the free rows are 2 minus the number of set valid bits
among row 0 and row 1 of record m of the chain, and the free columns are 2
minus the number of nonzero column fields. Memories apply the repairs loaded in
their chain, so repaired rows and columns do not fail again.

The signature holds only new repairs, in the record format of the repair
field. A column is stored as its IO index plus 1.

Fail collection
~~~~~~~~~~~~~~~

Redundancy analysis keeps, for the memory under test, a fail CAM of 8 entries,
a list of must-repair rows and a list of must-repair columns (both empty at the
start of the memory) and an unrepairable flag (clear at the start). An entry
holds a row and a set of one or two columns. Let FR and FC be the memory's free
rows and free columns. Every fail (row r, set F of failing IO indices) is
applied in the order of the reads, by these steps:

#. The fail is ignored when the memory is already unrepairable or r is a
   must-repair row.
#. The must-repair columns are removed from F. The fail is ignored when F is
   then empty.
#. Let U be F together with the columns of the entry holding r, if there is
   one.
#. When U has more than FC columns, r becomes a must-repair row. If the list
   already holds FR rows, the memory is unrepairable instead. Otherwise r is
   appended to the list and the entry holding r, if any, is freed. The fail
   ends here.
#. Otherwise the entry holding r takes U as its columns. When no entry holds r,
   the free entry with the lowest index takes r and U. When no entry is free,
   the CAM has overflowed and the memory is unrepairable.
#. Each column of F that was not in the entry before this fail is counted: the
   number of valid entries that now hold it. Every such column whose count is
   above FR becomes a must-repair column, in increasing IO index. If the list
   would then hold more than FC columns, the memory is unrepairable. Otherwise
   the columns are appended and removed from every entry, and an entry left
   with no column is freed.

A fail of a row that is not in the CAM therefore becomes a must-repair row at
once when it has more than FC failing columns, and with FC equal to 0 every
failing row is must-repair. Entries are only freed in steps 4 and 6.

Cover
~~~~~

After the last read of the memory has been compared, the entries still in the
CAM are covered with the spares left, FR minus the must-repair rows and FC
minus the must-repair columns. A candidate is a set S of at most two valid
entries, whose rows are taken as spare rows. Its forced columns are the union
of the columns of the valid entries outside S. A candidate fits when S has no
more entries than the rows left and its forced columns are no more than the
columns left. Among the fitting candidates the one with the fewest spares in
total (entries of S plus forced columns) is taken, then the one with fewer
entries in S, then the one with the lowest entry index first, then the lowest
second entry index. The empty set is a candidate, so a memory whose CAM is
empty is covered by its must-repair spares alone. When no candidate fits, the
memory is unrepairable.

The record of a repairable memory lists the must-repair rows in the order they
became must-repair, then the rows of S in increasing entry index, as row 0 then
row 1 with their valid bits set. Its columns are the must-repair columns in the
order they became must-repair, then the forced columns in increasing IO index,
as column 0 then column 1. Unused row and column fields are 0. The record of an
unrepairable memory is 0, and so is the record of a memory without fails.

Run sequence
------------

A run starts at the setup marker of an MBIST stream. The program is that of
the registers, or that of the boot table for a boot run. The engine first reads
the repair chain back: the node raises ``repair_shift`` for 640 cycles with
``repair_si`` driven straight from ``repair_so`` and never raises
``repair_update``. The read-back waits while a repair load is shifting. The
enabled memories are then tested in increasing index, each with every element
of the program, and each is followed by its redundancy analysis. Disabled
memories are skipped and keep a zero record and zero status bits.

The chain must hold the read-back's contents until the run ends, because
redundancy analysis counts the spares used there as taken. A repair load that
becomes ready during the stream (its three parts in) is therefore held from
the setup marker until the stream's done response has left the node, whether
it arrives during the read-back, during the memory tests and their analysis,
in a pause or after the done pulse. The signature and the done response are
those of a run without the load, and the repair-loaded response comes after
the done response. A pause, resume or abort marker is not delayed by a held
load, because the repair packets leave their slots as they arrive. The
repair chain section of the test node chapter gives the load itself.

.. list-table::
   :header-rows: 1

   * - Interval
     - Cycles
   * - setup marker pulse to the first operation on the port
     - 647, of which 640 are the read-back
   * - first operation of a memory to the first operation of the next
     - N + 14
   * - last operation of a run to the done pulse
     - 14, or 656 with the soft-repair flag
   * - pause marker pulse during operations to the paused pulse
     - 10

N is the number of operations of the memory, ``R * 2^C`` times the sum of the
operation counts of the program's elements. The 14 cycles of overhead are a
fixed drain of 8 cycles that covers the read latency and the compare and fail
CAM pipeline, 4 cycles of cover evaluation and 2 cycles to select and load the
next memory. Neither depends on where the memory's last read falls.

Boot and soft-repair runs
-------------------------

Two flags of the setup marker's word 0 change a run.

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Effect
   * - 23
     - boot
     - The run uses the boot table's program for the tile's static type
       (``tile_sts.tile_type``): its memory enable, background, element count,
       elements and geometries. The program registers are neither read nor
       written, and writes to them are taken during the run, so a program
       that you write at any time stays intact for your own streams.
   * - 22
     - soft repair
     - After the last memory, the new repairs are written into the repair
       chain, as below. A tester's MBIST stream may set this flag, and the
       run then uses the program registers.

The boot flag is set only by the power-up memory test of the stream control
chapter. Everything else about a run is the same with either flag: the chain
read-back, the free spares, the memory tests, redundancy analysis, the
signature, ``MBIST_STATUS`` and ``MBIST_OPERATIONS``.

With the soft-repair flag, the engine shifts the repair chain once around
after the cover of the last memory. It raises ``repair_shift`` for 640
cycles, and ``repair_si`` carries ``repair_so`` except in the bits where a new
repair is written. In the next cycle it pulses ``repair_update`` once, and the
done pulse follows in the cycle after that. The shift and the update take
place even when no memory has a new repair.

Each new repair of memory m goes into record m of the chain by this slot rule:

* The rows of the memory's signature record, row 0 then row 1, each when its
  valid bit is set, go into the lowest row slot of the chain record whose
  valid bit is clear, row 0 before row 1. The slot's row is written and its
  valid bit set.
* The columns of the signature record, column 0 then column 1, each when
  nonzero, go into the lowest column slot of the chain record that is zero,
  column 0 before column 1.

Redundancy analysis uses only the spares that the read-back showed free, so
every new repair finds a slot. A memory that is unrepairable, has no fails, is
disabled or was not tested keeps its record bit for bit. A chain loaded by the
fuse boot holds each memory's rows and columns packed to the front, so the
slot rule appends the new repairs as the fuse merge appends a later session's.
The signature keeps only the new repairs. A compressor session taken before the
next MBIST run programs them, and the following fuse boot loads the same chain
contents.

A memory is soft-repaired when at least one new repair was written into its
record. A harvested node tests nothing, does not shift the chain and answers
with zero counts.

Pause, resume and abort
-----------------------

A pause marker stops the engine before the next test port operation. The
operations already issued are compared and applied to the fail CAM, and the
node then answers with one paused pulse. Address, element, operation,
background, fail CAM and the failing flag are kept, so a resume marker
continues with the operation that would have come next and the fail map is
that of an unpaused run. The resumed operation reaches the port two cycles
after the resume marker. A pause that arrives while no operation is due (during
the read-back, a drain, a cover or memory selection) takes effect before the
next operation. When no memory is left to test the pause is dropped and the
done response follows instead.

An abort marker stops the engine at the same boundary, or at once while it is
paused, and the done response follows. With the soft-repair flag, an abort
taken before the chain shift has started skips the shift and the update, so
the chain keeps the contents it read back and no memory is soft-repaired. An
abort marker that arrives during the shift waits until the update pulse, so
the chain is never left half-written by an abort. The memory whose operations were cut
short is discarded: it is not marked tested and its record stays 0. A memory
whose last operation was issued before the abort completes with its record. An
abort during the read-back lets the read-back finish, so the chain keeps its
contents.

The engine answers only the markers of a run. Pause, resume and abort markers
while it is idle are ignored, as is a second setup marker during a run. A
resume marker that arrives before the engine has paused is ignored. A node
that has finished its run therefore ignores the stream's later markers.
``mbist_busy`` stays high from the setup marker to the done pulse, paused
time included, so the node clock runs while the engine waits for a resume.

Done response
-------------

The done response of an MBIST stream carries the memories tested in word 0,
the memories soft-repaired in word 1 (0 without the soft-repair flag), the
failing memories in word 2, the unrepairable memories in word 3 and 0 in word
4. A memory is failing when at least one of its reads had a
compared bit that differed, whether or not redundancy analysis used the fail.
A harvested node tests nothing and answers with zero counts.

Reset
-----

A core reset ends a run without a done response, clears the program to its
reset values and clears the signature. It also drops a repair load that was
held for the run, without a repair-loaded response. A reset during the read-back leaves the
chain rotated by the bits shifted so far, and a reset during the soft-repair
shift leaves it rotated and partly rewritten without an update pulse. The repair
boot that follows every core reset reloads every chain and pulses
``repair_update``, so neither has a lasting effect and a half-shifted chain is
never applied.

Verification
------------

``dv/mbist/mbist.test`` runs the unit testbench on three seeds under the
simulator and under Verilator. It drives ``fz_node_mbist`` together with the
chain loader's read-back, a 640-bit chain model and sixteen memories of its own
with stuck-at cells, whole rows and whole columns, which apply the repairs held
in the chain. Its model, written from this chapter, gives every test port
operation (memory, address, direction and write data), every fail entering
redundancy analysis, every record and the signature, and an exhaustive search
over spare columns checks each verdict of that model. The runs cover every
background, every address order, must-repair rows and columns, a CAM overflow,
a memory with no cover, spares used before the run (both rows used and one new
fail taking a column, and every spare used), faults inside repaired rows and
columns, random geometries up to a full 4,096-word memory, a pause and resume
at a random operation, an abort, the signature read twice and its clearing at
the next start, ``MBIST_STATUS`` after every run, pause and resume after done, and reset in mid-run followed by
a register write in the first cycle after it. The interval table above is
checked cycle for cycle.

``dv/mbist/ra.test`` drives the fail CAM and the cover directly, on three seeds
under the simulator and under Verilator. Its model, also written from this
chapter, applies every fail and covers the entries left. After the last fail of
each memory the test compares the CAM's entries and must-repair lists with the
model, and after the cover it compares the verdict and the record. Each seed
runs five directed memories, 3,000 random memories and a reset with fails in
flight followed by a memory that starts in the first cycle after it. The fails
of a random memory come from a few rows and IOs and mostly arrive on
consecutive cycles, so that a fail often meets the entry, the must-repair row
or the must-repair column that the fail just ahead of it wrote.

A bound checker (``dv/mbist/fz_node_mbist_checker.sv``) asserts in simulation
that every verdict equals an exhaustive search of the memory's fail map and
that every record covers that map with the free spares. The same property is
checked with SymbiYosys (``dv/formal/fz_ra.sby``, run by ``make formal``) on
the fail CAM and cover at 4 rows and 5 IOs for up to five fails with any free
spares, as a bounded check of depth 13 from reset. That depth reaches the
verdict for up to four fails, and the proof does not yet cover five (see the
formal proofs chapter).
