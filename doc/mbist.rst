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
     - read only, defined by the engine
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
     - 15:0 tested memories, 31:16 failing memories
   * - 0x75
     - ``SIGNATURE`` word 21
     - 15:0 unrepairable memories, 31:16 zero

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
``t + 2``.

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

Done response
-------------

The done response of an MBIST stream carries the memories tested in word 0,
0 in word 1, the failing memories in word 2, the unrepairable memories in word
3 and 0 in word 4. A harvested node tests nothing and answers with zero
counts.
