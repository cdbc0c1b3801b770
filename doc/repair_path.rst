Repair path
===========

Repair data reaches the tiles at every boot from sessions in the fuse array.
You program a session after an MBIST run: the compressor collects the new
repair fields of every tile, encodes them and the programmer appends them to
the array. At the next core reset the fuse reader walks the sessions, merges
them and the repair distributor loads every tile.

Session layout
--------------

A session is a run of consecutive fuse words. The first session starts at word
0 and each following session starts right after the last word of the one
before it. Blank words read as 0.

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - 0
     - header
   * - 1 to M
     - tile mask, bit t of the mask in bit ``t mod 32`` of word ``1 + t / 32``
       (M is 8 in the large build and 1 in the small build)
   * - M + 1 to L - 2
     - token words
   * - L - 1
     - CRC word

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - 31:24
     - start marker 0xa5
   * - 23
     - 0
   * - 22:12
     - copy of the length L
   * - 11:1
     - length L in words, header and CRC included
   * - 0
     - commit

The tile mask has bit t set when tile t's repair field is in the session. The
mask bits above the build's last tile (bits 16 to 31 in the small build) must
be 0, and the reader ignores them. The
byte stream of a session is the repair fields of the tiles in the mask in tile
order, 80 bytes each, byte k of a field being field bits ``8k + 7`` to ``8k``.
The CRC word is the CRC-32 with the reflected polynomial 0xedb88320, initial
value and final XOR 0xffffffff (the common Ethernet and zlib CRC), over the
mask and token words, each word taken as four bytes, bits 7:0 first.

Tokens
------

The token stream is a bit stream: bit b is bit ``b mod 32`` of token word
``b / 32``. Each token is a value sent least significant bit first. Bits after
the last token are 0.

.. list-table::
   :header-rows: 1

   * - Token
     - Bits
     - Value
   * - literal
     - 9
     - bit 0 is 0, bits 8:1 the byte
   * - match
     - 14
     - bit 0 is 1, bits 5:1 length minus 3, bits 13:6 distance minus 1

A match of length n at distance d copies n bytes, each from d bytes before it,
so a match may overlap the bytes it produces (distance 1 repeats one byte).
Matches are 3 to 34 bytes long and reach back at most 256 bytes, never before
the start of the session. The decoder stops after 80 bytes for every tile in
the mask.

The encoder chooses tokens in one pass. At each position the longest match of
the last 256 bytes is found, with the smallest distance among matches of equal
length, up to 34 bytes and the end of the session. A match shorter than three
bytes gives a literal. Otherwise the longest match starting one byte later is
found the same way, and if it is strictly longer the current byte is sent as a
literal and that later match is sent next, without looking one further byte
ahead. Otherwise the current match is sent. The reference model in
``dv/model/lz.py`` follows these rules and the encoder must match it bit for
bit.

Compressor
----------

When a session starts, the compressor reads the repair field of every tile in
tile order. Each tile is read by three unicast register reads of node
registers 0x60 to 0x66, 0x67 to 0x6d and 0x6e to 0x73 (word w of the field is
register 0x60 + w). A read carries the stream tag ``TAG_INTERNAL`` plus the
number (0 to 2) of the buffer slot that will hold the tile in tag bits 1:0,
so the response sink hands the read data to the compressor and never to
egress. Tag bits 4:2 hold a pass count that steps at every start of the
compressor, so an answer that arrives after its pass has ended is dropped.
The count wraps after eight passes, so an answer that comes back more than
seven passes late can be taken as data of the current pass.
Requests run at most two tiles ahead of the tile being encoded, and the three slots hold
those tiles. Responses of different tiles may arrive in any order. A word is
placed by the slot in its tag, the tile in its header and the address in aux,
and a response whose tile does not match its slot is dropped. Reads are
injected only after repair-done.

A tile whose field is all zero is left out of the mask and sends no bytes. The
bytes of the other tiles go to the encoder at one byte per cycle. The last
byte of a tile is held back until the next tile in the mask starts or every
tile has been read, so the final byte of the session can be marked.

The encoder compares each incoming byte with the 256 bytes of its window in
one pipeline stage and registers the 256 results. The next stage keeps two
match-alive flags per distance, for a match starting at the token start and
one starting a byte later, and applies the parse rule above one byte per
cycle. The lowest alive distance is found by a two-stage priority encoder that
runs beside the parse, and each token waits two cycles for its distance. At the
end of a session the encoder needs about six cycles to flush its last tokens.
Tokens are packed into 32-bit words in stream order.

Programming a session
---------------------

A session that programs runs the compressor twice. The first pass (the check
pass) reads and encodes every tile as a dry run does, and nothing is written
to the array. The second pass (the programming pass) starts only when the
check pass has ended without a signature read timeout, and reads and encodes
every tile again from tile 0. A session in which every repair field is zero
ends as empty after the check pass and is not programmed.

In the programming pass the programmer writes the start marker first, then the
token words as the encoder produces them, then the tile mask, the CRC word, the
length and its copy, and the commit bit last. The mask words are reserved
behind the header while the tokens are written. The CRC is computed over the mask words and the token words read back
from the array. The first session after a core reset starts at the first free
word that the boot walk found, and each later one right after the session
before it.

Every word is verified by reading it back. Only the bits still to be set are
pulsed, one bit per pulse, lowest bit first. A bit that reads 0 but should be 1
is pulsed again, and the word is read again, up to ``FUSE_RETRY_LIMIT`` times
per word. The session is aborted without commit in these cases:

* a bit reads 1 that should be 0 (cause 1),
* a bit still reads 0 after the last retry (cause 2),
* a token word would land on the last word of the array, which the CRC needs
  (cause 3),
* a signature read timed out (cause 6, described below).

An aborted session still gets its length, so later walks skip it. The length
covers the header, the mask words and every token word up to and including
the one that failed, and at least the header, mask and one more word. A session cut off by
the array end gets the rest of the array. A failure while the length itself is
written leaves a session that the walk cannot skip, and the programmer then
refuses further sessions until the next core reset.

Signature read timeout
~~~~~~~~~~~~~~~~~~~~~~

A signature read is outstanding from the cycle its request is injected until
the last of its data words has reached the compressor. While at least one read
is outstanding, the compressor counts the cycles in which no read data word
arrives and clears the count at every word. After 4,096 such cycles in a row
(``COMP_READ_TIMEOUT``), the session ends with a read timeout, which takes
effect in the next cycle. A tile that never answers therefore ends the session
4,097 cycles after the later of its own request and the last data word of any
other read of the same pass. The count only runs while a read is outstanding,
so a programmer that holds the encoder back (a long ``FUSE_PULSE_WIDTH``)
never causes a timeout.

After a timeout the compressor sends no more reads, drops every later answer,
marks the byte it holds as the last one and lets the encoder finish. Its
remaining token words are taken by the programmer and discarded. The
programmer finishes the token word it is programming, programs no further
token word, and ends the session as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - What is programmed
   * - timeout in the check pass or in a dry run
     - nothing. ``PROG_SESSION_WORDS`` reads 0 and ``PROG_NEXT_FREE`` is
       unchanged.
   * - timeout in the programming pass before its first token word reached
       the programmer
     - nothing, as above.
   * - timeout in the programming pass after its first token word reached
       the programmer
     - the start marker, the token words whose programming had started, and
       the length and its copy. The mask words, the CRC word and the commit
       bit are never programmed. The length L covers the header, the mask
       words and those token words, and is at least the mask plus two words.
       ``PROG_SESSION_WORDS`` reads L and ``PROG_NEXT_FREE`` moves past it.

In every case ``PROG_STATUS`` reads ``done`` and ``aborted`` set, ``cause`` 6,
and ``committed``, ``empty`` and ``length_lost`` clear (``length_lost`` is set
if the length itself fails, as for any abort). ``PROG_SESSION_TILES`` reads 0.
``PROG_TOKEN_BITS`` and ``PROG_ENCODE_BYTES`` count what the encoder received
in the pass that timed out, up to the timeout. Every timeout adds one to
``ERR_READ_TIMEOUT``, also when the session had already been aborted for
another cause, in which case that first cause is kept. A session has at most
one timeout, because a timeout in the check pass ends the session.

A tile that never answers times out in the check pass, so the array is left
untouched. Words are left behind only by a tile that answers the check pass
and then stops answering in the programming pass. Such a session has no commit
bit, so the boot walk skips it by its length and no tile is loaded from it, but
its token words stay in the array and use space.

The check pass adds the time of one dry run to every session that programs.
For the 3% repair case of the large build (99 tiles in the mask, 7,920 bytes)
it took 12,376 to 12,571 cycles over seeds 1 to 3, about 24 us at 533 MHz, in
a testbench whose tiles answer each read 2 to 60 cycles after it is taken
(``make test``, ``fuse_prog_large``). The boot time and the fuse image are not
affected.

A start is refused, and nothing is written, when the boot walk has not
finished (cause 5), when the walk ended at a header it could not pass (see
Booting) or a session of this boot lost its length (cause 4), or when fewer
words are free than a header, the mask and one token word need (cause 3). A
dry run encodes the session and counts its words without touching the fuse,
in every one of these cases.

A core reset during programming stops the session where it is. The session
keeps its marker and whatever else was written, and has no commit bit. If its
length was not yet written, the next walk stops there and flags it, and
programming is refused.

The reset drops ``fuse_prog_pulse`` at once, so a pulse in flight ends short
and the bit it was blowing can read either value afterwards. In a token or
mask word this does no harm, because the walk stops at the marker of a session
without a length. The fuse macro model of the testbench accepts a pulse cut
short by a core reset and leaves its bit at 0, or at 1 when the test asks for
it.

In a length bit the cut pulse matters, because a length that is only partly
written would send the next walk into token data. The length is therefore
stored twice, and both copies are written in full before the commit bit. A
reset that cuts the pulse of a length bit leaves the two copies different (or
both zero), and the walk treats the session as one that lost its length to a
power failure: it stops there, flags the session, and programming is refused.
The one exception is a cut pulse on the last bit of the copy that still leaves
the bit at 1. The copy is then complete, and the session is an uncommitted
session with a good length, which the walk skips.

Fuse macro timing
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Timing
   * - ``fuse_read_en``, ``fuse_read_addr``
     - one read per cycle, data on ``fuse_read_data`` exactly L cycles after
       the cycle of ``fuse_read_en``, with L from ``FUSE_READ_LATENCY`` (1 to
       15, 0 taken as 1) or ``FUSE_BOOT_READ_LATENCY`` (2) during the boot walk
   * - ``fuse_prog_pulse``, ``fuse_prog_addr``
     - ``fuse_prog_pulse`` high for exactly ``FUSE_PULSE_WIDTH`` cycles (0
       taken as 1) with ``fuse_prog_addr`` steady, bit address word * 32 +
       bit, and low for at least one cycle between pulses

The programmer never reads while a pulse is high, and the fuse ports are idle
while no session runs.

Programmer registers
--------------------

The registers sit at the start of the repair window. Every other address from
0x0400 to 0x04ff answers with an error, and so does a write to any register
but ``PROG_CONTROL``. All of them reset to 0.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0400
     - ``PROG_CONTROL``
     - RW
     - write: 0 ``start``, 1 ``dry_run``. read: 0 busy, 1 ``dry_run`` of the
       last start. A start while busy is ignored.
   * - 0x0404
     - ``PROG_STATUS``
     - RO
     - 0 ``busy``, 1 ``done``, 2 ``committed``, 3 ``aborted``, 4 ``refused``,
       5 ``empty``, 6 ``dry_run``, 7 ``blocked``, 11:8 ``cause``, 12
       ``length_lost``
   * - 0x0408
     - ``PROG_SESSION_WORDS``
     - RO
     - 10:0 words of the last session, as written in its header (would-be
       length for a dry run)
   * - 0x040c
     - ``PROG_TOKEN_BITS``
     - RO
     - 15:0 token bits of the last session, held at 0xffff when larger
   * - 0x0410
     - ``PROG_RETRIES``
     - RO
     - 31:0 bits pulsed again in the last session
   * - 0x0414
     - ``PROG_NEXT_FREE``
     - RO
     - 10:0 word where the next session starts, 0 until the boot walk ends
   * - 0x0418
     - ``PROG_ENCODE_BYTES``
     - RO
     - 31:0 bytes encoded in the last session
   * - 0x041c
     - ``PROG_ENCODE_CYCLES``
     - RO
     - 31:0 cycles in which the encoder had a byte offered or was finishing
   * - 0x0420
     - ``PROG_SESSION_TILES``
     - RO
     - 8:0 tiles in the last session's mask

``done`` is set when a start has been answered, by a commit, an abort, a
refusal, an empty session or the end of a dry run, and cleared by the next
start. ``busy`` stays set through both passes of a session. ``blocked`` shows
that appending is refused now, because the walk ended at a header it could not
pass (see Booting) or a session of this boot lost its length. ``cause`` is 0 for a committed or empty session
and for a dry run that ends without a timeout, and otherwise holds the cause
numbers given above. ``length_lost`` is set when the length of a session could
not be written. ``PROG_TOKEN_BITS``, ``PROG_ENCODE_BYTES`` and ``PROG_ENCODE_CYCLES``
describe the last pass of the session, which is the programming pass unless
the session ended in its check pass. ``PROG_ENCODE_BYTES`` divided by
``PROG_ENCODE_CYCLES`` gives the encoder's bytes per cycle. The encoder waits
for the programmer when token words arrive faster than they are programmed, so only a dry run measures the
encoder alone.

Booting
-------

At reset release the reader walks the headers from word 0. A blank header
ends the walk. An uncommitted session with a length is skipped. A header with
a wrong marker, with no length, with two length copies that differ, with a
length shorter than the tile mask plus two words, or with a length that runs
past the array ends the walk and sets
``STATUS.boot_truncated``, and no later session is appended. Each committed session is read whole and its CRC checked before any
of it is decoded. A session whose CRC fails is left out and
``STATUS.boot_bad_session`` is set.

The sessions are merged in array order. For every memory the row repairs of
all sessions are joined, and so are the column repairs. Where the union holds
more than two rows or more than two columns, the first two in session order
are kept and the memory is flagged in ``MERGE_FLAGS``. Every tile is then
loaded: with its merged field, or with zeros when no session holds it.

Fuse reader
-----------

The reader owns the fuse read port from reset release until it has read the
last word it needs (``reader_busy``). It reads at the boot-time latency of two
cycles, one word a cycle, and makes two passes over the array.

The first pass walks the headers and reads every committed session whole,
computing the CRC of its mask and token words 32 bits a cycle. It keeps one
good bit per committed session and counts the sessions. No session is decoded
and no tile is loaded before this pass ends, so a bad last session never
reaches a tile.

The second pass walks the headers again and visits only the good sessions.
For each one it reads the tile mask and then feeds the token words to the
decoder through a small FIFO, reading ahead only as far as the FIFO has room.
Once a session's token words are used up it supplies zero words until the
session's bytes are all decoded, and it drops the words the decoder did not
need. The fuse port is given back when the token words of the last good
session have been read, and the programmer then gets the walk result
(``reader_prog_valid``, the next free word and whether appends are blocked).

Decoder
~~~~~~~

The decoder (``fz_lz_decoder``) takes one token a cycle from a 64-bit token
buffer. A literal gives one byte in its cycle. A match gives four bytes a
cycle, and its last cycle gives the remaining one to four. The history is the
last ``WINDOW`` bytes (256 in both builds) in four byte-wide banks of flops,
byte ``p`` in bank ``p mod 4``. The four source bytes of a cycle sit in four
different banks, so each bank is read once. For a distance of 1, 2 or 3 the
source bytes of the later lanes are being written in the same cycle, so lane
``i`` takes source byte ``i mod d`` instead, which repeats the pattern within
the word.

The decoder copes with a stream that a good CRC still lets through as
follows, and does not flag it. A source byte before the session start reads
as zero, a match is cut at the session's byte count, and token bits past the
session's token words read as zero. Every such stream is one that the encoder
never writes.

Merge
~~~~~

Decoded bytes are packed into 40-bit records, sixteen per tile. Every record
passes the merge, whose old record is the merge RAM's entry when the tile's
valid flop is set and zero otherwise. Merging with a zero record packs the
new record's rows and columns to the front and drops a repeated entry, as the
reference model does.

Every good session but the last good one is written into the merge RAM. The first session
that holds a tile sets the tile's valid flop and writes all sixteen records
without reading the RAM, one record a cycle. A later session that holds the
tile again reads each old record and writes the merged one, two cycles a
record. Sessions are merged one after the other, each one's last write
before the next one's first read.

The last good session is decoded, merged on the fly and streamed to the
distributor. Its tiles and the tiles whose valid flop is set are sent in
increasing order, 20 words each, through a 32-word FIFO. A tile of the last
session whose valid flop is set has its old records read from the RAM as its
new ones arrive, and a tile that only the RAM holds is read from the RAM. The
distributor loads every tile that is not sent with zeros. A single-session
image never touches the RAM, and the RAM is never cleared.

A memory whose union holds more than two rows or two columns keeps the first
two of each in session order and is flagged. Its flag stays set until the
next core reset and is read in ``MERGE_FLAGS``.

Boot time
~~~~~~~~~

The reader-level test measures reset release to repair-done with the
reader, the distributor, a fuse array model at the boot-time latency and a
repair-loaded response 760 cycles after each tile's last repair packet, which
stands for the mesh latency both ways and the 640-bit chain shift. The
injection port takes one flit every cycle in these runs.

.. list-table::
   :header-rows: 1

   * - Case, large build
     - Image
     - Reset release to repair-done
     - Measured by
   * - 123 of 4,096 memories repaired, one session
     - 8,384 bits
     - 6,962 cycles
     - ``make test`` (``fuse_reader_budget_one_large``)
   * - 82 then 41 memories repaired, two sessions
     - 9,216 bits
     - 8,784 cycles
     - ``make test`` (``fuse_reader_budget_two_large``)

The limits are 16,384 bits and 12,000 cycles. In the two-session case the
first session is decoded into the merge RAM before the first repair flit
leaves, at cycle 2,136.

Reader registers
~~~~~~~~~~~~~~~~

The reader answers the addresses 0x0500 to 0x07ff of the repair window. Every
register is read-only and reads its value in the cycle of the read. A write,
an unaligned address or an address that is not listed below is answered with
an error. Counts and the next free word are final once ``walk_checked`` is
set, and ``MERGE_FLAGS`` is final once ``loaded`` is set.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Address
     - Name
     - Fields
   * - 0x0500
     - ``BOOT_STATUS``
     - 0 ``walk_checked`` (every header walked and every committed session's
       CRC checked), 1 ``fuse_released`` (the reader has given back the fuse
       read port), 2 ``loaded`` (every merged field has been passed to the
       distributor), 3 ``bad_session``, 4 ``truncated``, 5 ``merge_flagged``
   * - 0x0504
     - ``BOOT_SESSIONS``
     - 7:0 committed sessions, 15:8 sessions loaded (CRC good), 23:16
       sessions with a bad CRC, 31:24 uncommitted sessions skipped
   * - 0x0508
     - ``BOOT_NEXT_FREE``
     - 10:0 (8:0 in the small build) the word after the last session walked,
       where the next session is appended, 31 appends blocked, because the
       walk ended at a header it could not pass (see Booting)
   * - 0x050c
     - ``BOOT_READ_WORDS``
     - 15:0 words read to check CRCs (every committed session, header and
       CRC word included), 31:16 fuse words read by the reader in both passes
   * - 0x0600 + 4k
     - ``MERGE_FLAGS``
     - 15:0 flagged memories of tile 2k, 31:16 of tile 2k + 1, bit m for
       memory m. k runs from 0 to 127 in the large build and 0 to 7 in the
       small build.

Bits 3, 4 and 5 of ``BOOT_STATUS`` are also ``STATUS.boot_bad_session``,
``STATUS.boot_truncated`` and ``STATUS.merge_flagged``.
