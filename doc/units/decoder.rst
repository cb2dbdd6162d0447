TPC decoder
===========

``tnd_tpc_decoder`` decodes one turbo product codeword at a time from the half
of the LLR ping-pong memory that codeword assembly hands over. Four SISO
engines run the Chase-Pyndiah algorithm on rows and then on columns, for up to
four full iterations, and leave the hard decisions in the extrinsic and
hard-decision RAM, where egress reads them. This page defines the code and the
fixed-point algorithm exactly, so that a bit-exact model can be written from it
alone, and then the schedule, the hand-over and the ports.

Component codes
---------------

Two component codes are used, selected by ``long_code`` of the code entry that
the codeword carries (``i_cw.dec.code_entry``, copied at the window open):

=========  ===  ===  ===  =========================  ================
long_code  N    K    m    generator polynomial g(x)  Hamming length n
=========  ===  ===  ===  =========================  ================
0          32   26   5    x^5 + x^2 + 1              31
1          64   57   6    x^6 + x + 1                63
=========  ===  ===  ===  =========================  ================

A component codeword is a vector of N bits c[0] to c[N-1]. Positions 0 to n-1
(n = N - 1) form a codeword of the cyclic Hamming code BCH(n, K) with generator
g(x), where position j holds the coefficient of x^(n-1-j) of the code
polynomial. Positions 0 to K-1 are the information bits and positions K to n-1
the parity bits, so the code is systematic with the message first. Position
N-1 is the overall parity bit, which makes the sum of all N bits even.

This is exactly the output of the Python package galois for ``galois.BCH(31,
26)`` and ``galois.BCH(63, 57)`` (both are systematic, and galois orders a
codeword from the highest power down): ``encode(message)`` returns c[0] to
c[n-1] with c[j] = message[j] for j < K, and the extended codeword appends
c[N-1] = c[0] xor ... xor c[n-1].

The parity-check matrix follows from the same definition. Column j of the
Hamming part, h(j), is the m-bit value of x^(n-1-j) mod g(x), with bit b
holding the coefficient of x^b. For N = 32, h(30) = 1, h(29) = 2, h(26) =
16, h(25) = 5 (x^5 = x^2 + 1) and h(0) = 18. For N = 64, h(62) = 1, h(56) = 3
(x^6 = x + 1) and h(0) = 33. A vector is a codeword
when the syndrome s = xor of h(j) over every j < n with c[j] = 1 is zero and
the parity p = xor of all N bits is zero. A nonzero syndrome equals h(j) for
exactly one j < n, because g(x) is primitive. That j is the error position
e(s) used below.

Product code
~~~~~~~~~~~~

The codeword is an N x N matrix C[r][c]. Every row (c as the position index)
and every column (r as the position index) is a component codeword. The
information bits are the top-left K x K block, and the parity bits fill the
last N - K rows and the last N - K columns.

A shortened code transmits N - short_rows rows and N - short_cols columns.
The rows 0 to short_rows - 1 and the columns 0 to short_cols - 1 are not
transmitted and are known to be zero. Codeword assembly fills every position of
those rows and columns with the LLR +15, the maximum-confidence zero. The
decoder itself does not read short_rows or short_cols: it decodes the whole
N x N matrix and treats shortened positions like any other. The information
bits that egress delivers are rows short_rows to K-1 by columns short_cols to
K-1 (see the egress page). This matches a galois shortened code, whose
``encode`` drops the leading message positions.

Soft values
-----------

An LLR is positive for bit 0. The hard decision of a value v is 1 when v < 0
and 0 otherwise (v = 0 decides 0). All quantities are integers in units of one
LLR step.

========  ===========  ==========  ===================================================
Quantity  Width        Range       Meaning
========  ===========  ==========  ===================================================
R         5, signed    -16 to +15  channel LLR from assembly, used as read
W         6, signed    -31 to +31  extrinsic value of the previous half-iteration
alpha     6, unsigned  0 to 63     weight a/32 (unsigned Q1.5)
beta      6, unsigned  0 to 63     extrinsic magnitude without a competitor, LLR steps
Rin       6, signed    -31 to +31  SISO input
metric M  8, unsigned  0 to 186    sum of at most six magnitudes
========  ===========  ==========  ===================================================

The configuration is the burst's copy in the codeword descriptor
(``i_cw.dec``), taken in the cycle the codeword is accepted and held for the
whole codeword. ``cfg.alpha`` and ``cfg.beta`` hold eight
entries each, entry h in bits 6h+5 to 6h, for half-iteration h = 0 to 7.
Entry 0 of alpha is never used, because the first half-iteration has no
extrinsic input. A beta value above 31 acts as 31.

Schedule
--------

Half-iteration h = 0, 1, 2, ... alternates between a row pass (h even) and a
column pass (h odd). The number of full iterations I is ``cfg.max_iter``, where
0 counts as 1 and values above 4 count as 4, so at most 2I half-iterations
run. Each half-iteration decodes every one of the N rows (or columns) once,
with the same extrinsic input for all of them: every vector reads the extrinsic
values written by half-iteration h-1, never those of half-iteration h.

SISO input
~~~~~~~~~~

For each position of a vector, with a = alpha entry h:

* half-iteration 0: Rin = R,
* later half-iterations: q = floor((a x abs(W) + 16) / 32), scaled = q with the
  sign of W (0 when W = 0), Rin = clamp(R + scaled, -31, +31).

Within a vector, position j is the column index of a row and the row index of a
column. Y[j] is the hard decision of Rin[j] and A[j] = abs(Rin[j]) (0 to 31).

Syndrome and least reliable positions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input syndrome s is the xor of h(j) over j < n with Y[j] = 1, and the
input parity p is the xor of Y[0] to Y[N-1].

The four least reliable positions L0 to L3 are the first four positions of the
list of all N positions (N-1 included) sorted by A[j] ascending, with equal
values ordered by position ascending. L0 is the least reliable. The four are
distinct.

Test patterns
~~~~~~~~~~~~~

Test pattern t = 0 to 15 flips Li for every bit i set in t (bit 0 selects L0).
Each pattern gives one candidate codeword as follows.

1. Start from Y with the pattern's positions flipped. The syndrome becomes s
   xor h(Li) for every flipped Li < n (flipping position N-1 leaves the
   syndrome unchanged), and the parity becomes p xor (number of flipped
   positions mod 2).
2. Hamming correction: when the syndrome is nonzero, flip position e(s) and
   invert the parity. e(s) is always below n.
3. Extended parity: when the parity is now odd, flip position N-1.

Flipping a position twice restores it (for example e(s) equal to a flipped Li,
or N-1 both in the pattern and set by step 3). The candidate Z_t is Y with the
positions of its flip set F_t inverted, where F_t is the set of positions
flipped an odd number of times. Every candidate is a codeword.

The metric of a candidate is M_t = sum of A[j] over j in F_t, the total
reliability of the positions where the candidate differs from Y.

Decision and competitors
~~~~~~~~~~~~~~~~~~~~~~~~

The decision D is the candidate with the smallest metric. Among equal metrics
the lowest pattern number t wins. M_D is its metric.

For each position j the competitor metric Mc[j] is the smallest M_t over the
candidates with Z_t[j] different from D[j]. Only the metric matters, so ties
need no rule. A position has no competitor when every candidate agrees with D
there.

Extrinsic output
~~~~~~~~~~~~~~~~

With d = +1 when D[j] = 0 and d = -1 when D[j] = 1, and b = beta entry h:

* with a competitor: W[j] = clamp(d x (Mc[j] - M_D) - Rin[j], -31, +31),
* without a competitor: W[j] = d x min(b, 31).

The hard decision written for position j is D[j]. The values W of half-iteration
h are the extrinsic input of half-iteration h+1.

Early stop and result
~~~~~~~~~~~~~~~~~~~~~

When ``cfg.early_stop`` is set, decoding ends after half-iteration h if the
hard-decision matrix written by h has a zero syndrome and even parity in every
row and every column. The vectors of the pass's own direction are codewords by
construction, so the check is made on the other direction. The check is made
after every half-iteration, row passes included.

Decoding otherwise ends after half-iteration 2I-1. The result is the hard
decisions of the last half-iteration run, and ``o_done.iterations`` is
floor(h_last / 2) + 1, the number of full iterations started (1 to 4).

Memories
--------

The LLR memory belongs to assembly. A tile address is tile_row x 16 +
tile_col (0 to 255, tile rows and columns 0 to N/4 - 1 used). LLR r x 4 + c of
the tile, for matrix position (4 x tile_row + r, 4 x tile_col + c), is at bits
5(r x 4 + c) + 4 down to 5(r x 4 + c) of ``i_llr_rd_data``, two cycles after
``o_llr_rd_en``.

The extrinsic and hard-decision RAM has the same addresses, one word a tile, in
four fakeregfile_128x64 macros (256 x 128, 1R1W):

=======  ====================================================
Bits     Content
=======  ====================================================
95:0     W of tile position q = r x 4 + c at bits 6q+5 to 6q
111:96   hard decision of tile position q at bit 96 + q
119:112  SECDED check bits of bits 111:0 (``tnd_secded_enc``)
127:120  zero
=======  ====================================================

Every word is written by every half-iteration before the next one reads it, so
the RAM needs no clearing.

Architecture
------------

A row pass reads the tiles of one tile row in tile-column order, one a cycle,
and gives engine e row e of each tile (four LLRs). A column pass reads the tiles
of one tile column in tile-row order and gives engine e column e of each tile.
A line (four rows or four columns) takes one 16-cycle slot: N/4 read cycles
then idle cycles.

Each engine is a three-stage pipeline with a new vector every slot. The load
stage forms Rin, keeps the running four least reliable positions, the syndrome
and the parity, and stores Rin. The test stage evaluates one pattern a cycle
and keeps the best candidate, the two best metrics of distinct Hamming
correction positions, the best metric per value of each Li and of the parity
flip, and a table of the best metric per correction position. The output stage
forms D, Mc and W for four positions a cycle. The four engines run in lockstep,
so their outputs form one tile a cycle, which is written with its SECDED bits.

Each engine keeps Rin of three vectors in flops, one word of four values
and 6 SECDED check bits a group. The test stage reads and corrects the value
at each pattern's correction position. The value at the parity position
(the last position of the vector) is the same for every pattern, so its
magnitude is taken from the load stage's input when the last group is loaded
and held in a register beside the test context. The output stage reads every
group of a vector once, corrects it and reports a single-bit error on
``o_prot.sbe``. A double-bit error there is pulsed on ``o_prot.dbe`` and sets
``dbe`` in the codeword's result.

The read of a tile and the write of its result are 24 + N/4 cycles apart (40
for N = 64). A pass's reads begin 26 cycles after the previous pass began its
last line (N = 64: 266 cycles a pass), which is the earliest point at which the
first line of the new direction never reads a tile that the previous pass has
not yet written. The early stop check is complete before the next pass's first
write, and the lines of that pass already started are dropped if decoding
stops.

Hand-over
---------

``o_cw_ready`` is high when the decoder can start a codeword: it is idle, or
the last pass of the current codeword has issued its last line. A codeword is
accepted when ``i_cw.valid`` and ``o_cw_ready`` are both high. All LLR reads of
it use ``o_llr_rd_half`` = ``i_cw.half``. ``o_release`` pulses for one cycle,
with ``o_release_half`` giving the half, once the last LLR read of the
codeword has returned.

``o_done`` is raised when every write of the last half-iteration has been made,
and held until ``i_done_ready``. ``o_done.job`` is ``i_cw.job``,
``o_done.dbe`` is set when ``i_cw.dbe`` was set or when an LLR read or an
extrinsic RAM read of a line whose results were written reported a double-bit
error. ``o_done.ctrl`` is ``i_cw.dbe``, which marks a codeword
decoded with the fixed settings of codeword assembly in place of a broken
settings row.

Egress reads the hard decisions on ``i_hd_rd_en`` and ``i_hd_rd_addr`` (tile
address as above). ``o_hd_rd_data`` bit r x 4 + c is the decision of tile
position (r, c), and ``o_hd_rd_dbe`` flags an uncorrectable word, both two
cycles after the request. Egress pulses ``i_hd_release`` once its last read has
returned, and reads only between the ``o_done`` handshake and that pulse.

The next codeword's first row pass reads no extrinsic values, so egress reads
the previous codeword's decisions through the free read port while that pass
runs. Until ``i_hd_release``, the decoder starts line (tile row) k of the first
row pass, for k below N/4 - 1, only once egress has issued a read in tile row k
or above. The last line of the first pass and every line of later passes wait
for ``i_hd_release``. Egress reads tile rows in ascending order and the tiles of
one tile row on consecutive cycles, so the line's first write, 24 + N/4 cycles
later, finds tile row k already read. Egress never needs the last tile row,
which holds only parity bits.

A read request from egress while the decoder reads the RAM itself cannot
occur under this rule, and an assertion checks it.

Errors
------

Words of the extrinsic RAM are SECDED-decoded on every read, by the decoder
and for egress. A single-bit error is corrected, and a double-bit error is
used uncorrected. LLR tiles come corrected from assembly with their flags.
Every flag of a line's reads sets ``sbe`` or ``dbe`` in the codeword's
result.

Each error is counted once on ``o_prot``:

* An extrinsic RAM word read by a line counts when the line writes its
  results, which replace the word. A line that an early stop drops writes
  nothing and counts nothing, and egress reads the word later.
* An extrinsic RAM word read by egress counts at the read.
* An LLR tile counts on the reads of the codeword's first pass, which read
  every tile once. Later passes read the same words and do not count them.
* A Rin store group counts when the output stage reads it, once a vector.

A line carries the number of single-bit and double-bit errors of its reads
(up to 32 each) to its write. The decoder adds the errors of a cycle (a line
written, an egress read and the four Rin stores) to two pending counts of up
to 255, and pulses ``o_prot.sbe`` and ``o_prot.dbe`` once a cycle while
their count is not zero. A count that would pass 255 stays at 255.

Timing
------

For a (64,57)^2 codeword at four full iterations with early stop off, the eight
passes take 7 x 266 + 256 + 40 = 2,158 cycles from the first read to the last
write. The figures below were measured in the unit smoke testbench, with
``tnd_egress`` reading the decisions and the switch always ready.

=================================================  ======
Case                                               Cycles
=================================================  ======
(64,57)^2, 4 iterations, accepted to ``o_done``    2,159
(64,57)^2, 4 iterations, ``o_done`` to ``o_done``  2,161
=================================================  ======

Ports
-----

=======================  ===  =======================================
Port                     Dir  Meaning
=======================  ===  =======================================
i_cfg                    in   not used (settings come with ``i_cw``)
i_cw, o_cw_ready         in   codeword hand-over (valid/ready)
o_release, _half         out  LLR half no longer needed, pulse
o_llr_rd_*               out  tile read of the LLR memory
i_llr_rd_data, _sbe/dbe  in   tile, two cycles after the read
o_done, i_done_ready     out  job, iterations, dbe (valid/ready)
i_hd_rd_en, _addr        in   hard-decision tile read by egress
o_hd_rd_data, _dbe       out  16 decisions, two cycles after the read
i_hd_release             in   egress has read the codeword, pulse
i_scrub, o_scrub_done    in   scrubber visit of one RAM word
o_scrub_evt              out  sbe, dbe pulses of the scrub check
o_prot                   out  tmr_err, sbe, dbe pulses, one error a cycle
o_init_done              out  1 once the RAM is cleared, see below
=======================  ===  =======================================

During reset ``o_cw_ready`` is low and ``o_done`` is not valid. After reset
every word of the extrinsic and hard-decision RAM is written with a zero
codeword, one a cycle from the first clock edge at which ``i_rst_n`` is sampled
1, so the scrubber never finds an error in a word no codeword has reached.
``o_cw_ready`` rises after the 256th edge and the earliest accepted codeword is
taken at the 257th. ``o_init_done`` follows one cycle later.

A scrubber visit reads its word in a cycle in which neither the passes nor
egress read the RAM, and writes back a corrected single error in a cycle
without a tile write. A tile write of the visited word after the scrub read
cancels the write-back. A single error is reported on ``o_scrub_evt`` with its
write-back, apart from the functional reads' ``o_prot``. A double error is
left to the reads of the passes and egress, and the visit reports nothing.
