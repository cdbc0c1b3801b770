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
   * - 23:12
     - 0
   * - 11:1
     - length L in words, header and CRC included
   * - 0
     - commit

The tile mask has bit t set when tile t's repair field is in the session. The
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

Programming a session
---------------------

The programmer writes the start marker first, then the token words as the
encoder produces them, then the tile mask, the CRC word and the length, and
the commit bit last. A session in which every repair field is zero is not
programmed. Every word is read back after it is programmed.

Booting
-------

At reset release the reader walks the headers from word 0. A blank header
ends the walk. An uncommitted session with a length is skipped. A header with
a wrong marker, with no length, or with a length that runs past the array
ends the walk and sets ``STATUS.boot_truncated``, and no later session is
appended. Each committed session is read whole and its CRC checked before any
of it is decoded. A session whose CRC fails is left out and
``STATUS.boot_bad_session`` is set.

The sessions are merged in array order. For every memory the row repairs of
all sessions are joined, and so are the column repairs. Where the union holds
more than two rows or more than two columns, the first two in session order
are kept and the memory is flagged in ``MERGE_FLAGS``. Every tile is then
loaded: with its merged field, or with zeros when no session holds it.
