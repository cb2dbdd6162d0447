Codeword assembly
=================

``tnd_cw_assembly`` undoes the channel interleaver. It places the LLR stream of
a burst into the product-code matrix, fills shortened positions with the
known value, and stores the matrix as 4x4 tiles in one half of a ping-pong
memory. A full half is handed to the decoder, which reads tiles from it and
releases it when done. The unit has no multiplier.

Code geometry
-------------

The code entry copied into the job at its window open (``dec.code_entry`` of
``i_dec_wr``) gives the component code and the shortening. It is read from the
settings memory at the job of the queue head in the first idle cycle, so a
codeword starts one cycle after its first beat reaches the head.

============  ===============================  ==============================
Quantity      long_code = 1                    long_code = 0
============  ===============================  ==============================
N, K          64, 57                           32, 26
tiles T x T   16 x 16                          8 x 8
============  ===============================  ==============================

The matrix is N x N with rows R and columns C counted from 0 at the top left.
Rows 0..sr-1 and columns 0..sc-1 (sr = short_rows, sc = short_cols) are
shortened: they hold known zero bits, are not transmitted, and are stored as
+15. Information bits occupy rows sr..K-1 and columns sc..K-1, so the
systematic part of the transmitted matrix is its top-left (K-sr) x (K-sc)
block. Rows K..N-1 hold the column parity and columns K..N-1 the row parity.
The information bits are numbered row-major: bit b is at row sr + b div (K-sc),
column sc + b mod (K-sc). Every row and every column of the full matrix is a
codeword of the extended Hamming code. The burst carries
(N - sr)(N - sc) coded bits.

Channel interleaver
-------------------

The transmitted bits fill the tiles one tile at a time. With B = 8 for N = 64
and B = 6 for N = 32, step i = 0 .. T^2-1 visits tile t = bitrev_B(i) (the B
low bits of i in reverse order), which is tile row t div T and tile column
t mod T. Inside a tile the 16 positions are taken diagonal by diagonal:
slot j = 0..15 is row r = j mod 4 and column c = (j div 4 + r) mod 4 of the
tile, which is matrix position R = 4 (t div T) + r, C = 4 (t mod T) + c. A
shortened position (R < sr or C < sc) is skipped and does not take a bit. Every
other position takes the next bit of the stream.

The bits of the stream are the LLRs of the beats in order, ``llr[0]`` to
``llr[n_bits-1]`` of each beat. LLRs left over after the last position of the
matrix is filled are padding of the last symbol and are dropped, up to the
beat with ``last``. When ``last`` arrives before the matrix is full, every
remaining transmitted position receives 0.

Memory and tile format
----------------------

The memory holds two halves of 256 tiles. A tile is one 88-bit word: 80 data
bits and 8 SECDED check bits (``tnd_secded_enc`` of the 80 data bits) at bits
87:80. LLR index r*4 + c of the tile (row r, column c inside the tile) is at
data bits [5 idx + 4 : 5 idx]. The tile at tile row tr and tile column tc has
address tr * 16 + tc in both codes, so a 32 x 32 matrix uses the addresses
with tr, tc < 8 and leaves the rest as it was. Each half is one fakeram_256x64
(bits 63:0) and one fakeram7_256x32 (bits 87:64).

After reset both halves are written with zero codewords, one address a cycle
in both halves at once, so every word holds a valid codeword before the
first tile write. The clear takes 256 cycles, and ``o_init_done`` rises in
the cycle after it ends. Assembly starts no codeword before that, and the
decoder reads nothing before a codeword is handed over.

Operation
---------

Assembly waits for a free half and a beat. It takes ``job`` and ``code`` from
the first beat of the burst, writes every tile of the matrix in interleaver
order (a tile that holds no transmitted position is written all +15), and
then drops beats up to and including the one with ``last``. A completed tile
is written to the memory in the following cycle, and ``o_cw`` (half, job,
code, settings and their ``dbe``) is offered from the cycle after the last
write until ``i_cw_ready``. The half becomes busy with the transfer and free again with ``i_release`` and ``i_release_half``.
Filling starts in half 0 after reset and alternates. Up to four LLRs enter a
tile each cycle and at most one tile is written a cycle, so a beat that
crosses a tile boundary takes two cycles. A beat is taken into a two-entry
input queue whenever it has room. The queue keeps ``first``, ``last``, job,
code and ``n_bits`` of each beat in a triplicated queue and the four LLRs in
a plain one, so an upset can change one LLR but never the framing or the job
of a codeword.

Decoder reads
-------------

A read with ``i_rd_en`` returns the tile of half ``i_rd_half`` at address
``i_rd_addr`` on ``o_rd_data`` exactly two cycles later, corrected by SECDED,
with ``o_rd_sbe`` and ``o_rd_dbe`` in the same cycle. The decoder reads
every tile once in each pass, so it counts these errors itself, on the
reads of a codeword's first pass, and they are not pulsed on ``o_prot``. The decoder reads only a half that has been
handed over and not yet released, and assembly writes only a free half, so
reads and writes never meet in one macro.

Scrub visits
------------

The scrubber's request on ``i_scrub`` names one word, with the half in
address bit 8 and the tile address in bits 7:0. The visit (``tnd_scrub_visit``)
reads the word in a cycle in which neither a tile write nor a decoder read
uses that half, and checks it in the next cycle with a SECDED decoder of its
own, so the decoder's read path is not shared. A single-bit error is counted
and the corrected word is written back in a later cycle with no tile write
to either half and no decoder read of that half, because the write-back uses
the tile write's encoder. A tile write of the visited word after the scrub
read cancels the write-back, and the newer tile stays. A visit that has not
found the port free within 64 cycles, for its read or its write-back, ends
without a count. A single error is reported on ``o_scrub_evt`` when its
write-back is written. A double error is left to the decoder's read, which
counts it, and the visit reports nothing. The error bits reach
only the visit's state and data registers, and the write-back is driven from
those registers in a later cycle.

Ports
-----

===============  =====  ==========================================================
Port             Dir    Description
===============  =====  ==========================================================
i_llr            in     LLR beats, valid/ready
o_llr_ready      out    input queue has room
o_cw             out    full half, valid/ready with i_cw_ready
i_release        in     pulse, half i_release_half is free again
i_dec_wr         in     pulse: decoder settings and code entry of a job granted at its window open
i_rd_en          in     tile read
i_rd_half        in     half of the read
i_rd_addr        in     tile address of the read
o_rd_data        out    tile, two cycles after the read
o_rd_sbe         out    corrected single error in that tile
o_rd_dbe         out    uncorrectable error in that tile
i_scrub          in     scrub visit request, held until o_scrub_done
o_scrub_done     out    pulse, the visit has ended
o_scrub_evt      out    sbe and dbe pulses of the visit, tmr_err of its state
o_prot           out    tmr_err; sbe, dbe and fatal of the settings memory at the hand-over
o_init_done      out    high from the cycle after the clear, 257 cycles after reset
===============  =====  ==========================================================

During reset ``o_llr_ready`` is low, ``o_cw`` is not valid and both halves are
free.

Decoder settings
----------------

The burst's decoder settings (``dec_cfg_t``: code entry, ``max_iter``,
``early_stop``, ``alpha``, ``beta``, 113 bits) are written into a 128-entry
settings memory (two ``fakeregfile_128x64``, 8 check bits) at the job's
address when the job is granted at its window open (``i_dec_wr``, from
``job_req.dec``). The memory is read at the job of the queue head while idle
and at the job being filled after that, and ``o_cw.dec`` carries the entry
read. Errors are reported once, in the cycle the codeword is handed over. A
single error is corrected and pulses ``o_prot.sbe``.

A double error at the first read (the one that starts the codeword) leaves
the geometry unknown. Assembly then writes no tile, drops the burst's beats up
to and including the one with ``last`` and offers the half as usual. A double
error at either read sets ``o_cw.dbe`` and pulses ``o_prot.dbe`` and
``o_prot.fatal`` once at the hand-over, and ``o_cw.dec`` then carries the
fixed settings in place of the row:

=================  =====
Field              Value
=================  =====
long_code          0
short_rows, cols   0
max_iter           1
early_stop         0
alpha, beta        0
=================  =====

The decoder carries ``o_cw.dbe`` to ``ctrl`` of its result, and egress drops
the burst with cause 6 (``doc/units/decoder.rst``, ``doc/units/egress.rst``). The memory is not cleared or scrubbed, because a row is
read only after its job's grant has written it. A job number is granted
again only after egress has taken the job, so an entry is never rewritten
while its burst is decoded.
