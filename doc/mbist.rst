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
this run. Memories apply the repairs loaded in their chain, so repaired rows
and columns do not fail again.

The signature holds only new repairs, in the record format of the repair
field, rows in row 0 then row 1 and columns in column 0 then column 1. A
column is stored as its IO index plus 1. The exact rules of fail
collection and of the choice between covers are given in the chapter on the
test node.

Done response
-------------

The done response of an MBIST stream carries the memories tested in word 0,
0 in word 1, the failing memories in word 2, the unrepairable memories in word
3 and 0 in word 4. A harvested node tests nothing and answers with zero
counts.
