Egress
======

``tnd_egress`` turns the job order into the switch stream. It takes one
``eg_job_t`` descriptor per burst in job order. For a burst with a codeword
(``payload`` = 1) it reads the hard decisions of the matching decoder result,
checks the CRC, stores the payload in the payload FIFO and keeps it (decoded)
or drops it (CRC failed). Every descriptor then gives one four-beat header,
followed by the payload when the burst decoded.

The unit has two halves joined by one record register. The front takes the
descriptor, pairs it with the decoder result, reads and packs the bits and
computes the CRC. The back sends the header and the payload on the AXI4-Stream
port. The front works on burst n+1 while the back sends burst n, so the
decoder's hard decisions are read while earlier payload is still leaving.

The record stays in the front until the back takes it, and in the back until
its last beat has left, however long the switch holds its ready low. Its
status, cause, payload length and beat count decide what the back sends and
how many FIFO beats it pops, so they are kept in triplicated registers.
Carrier, bank, plan_idx and slot name the burst and are triplicated as well.
The other header fields are single flip-flops.

Information bits
----------------

For the code entry that the job carries (``eg_job.code_entry``, copied at the
window open) with K = 57 (``long_code`` = 1)
or 26, sr = short_rows and sc = short_cols, the information block is rows sr to
K-1 by columns sc to K-1 of the decoded matrix (see the decoder page). Its
B = (K - sr) x (K - sc) bits are taken row by row, each row from column sc
upwards, as the stream i[0] to i[B-1]. The first P = B - 32 bits are the
payload and the last 32 are the CRC field. Code table entries must leave more
than 32 information bits.

CRC
---

The CRC is CRC-32 of IEEE 802.3 in its reflected form (polynomial 0x04C11DB7,
register shifted towards bit 0 with 0xEDB88320), initial value 0xFFFFFFFF and
final exclusive or 0xFFFFFFFF. It is computed over the payload bits i[0] to
i[P-1] in stream order, one bit a step: the register bit 0 is xored with the
stream bit, the register is shifted right by one, and 0xEDB88320 is xored in
when that xor was 1. For a payload whose length is a multiple of eight this is
the common byte-wise CRC-32 of the payload bytes (zlib ``crc32``).

The check passes when the CRC field holds the CRC least significant bit first:
i[P + b] equals bit b of the CRC for b = 0 to 31. The hardware runs the register
over all B bits and compares it with the residue 0xDEBB20E3, which is the same
condition.

Payload
-------

The payload bits are packed least significant bit first into bytes
(i[8n + b] is bit b of byte n) and the bytes into 64-bit beats in ascending
order (byte 0 in bits 7:0). Unused bits of the last byte and unused bytes of
the last beat are zero. The payload has ceil(P / 8) bytes in ceil(P / 64)
beats.

========================  =======  ==========  =====
Code (N, K)               sr, sc   P (bits)    Beats
========================  =======  ==========  =====
(64,57)^2                 0, 0     3,217       51
(32,26)^2                 0, 0     644         11
========================  =======  ==========  =====

Switch stream
-------------

A record is four header beats, then the payload beats when the status is
decoded. ``o_axis_tuser[0]`` is set on header beats, ``o_axis_tkeep`` is 0xFF
on every beat except the last payload beat, which has one bit set per valid
byte from bit 0 upwards. ``o_axis_tlast`` is on header beat 3 of a header-only
record and on the last payload beat otherwise.

``o_axis_tuser[1]`` is set on a payload beat that was read from the payload
FIFO with an uncorrectable error, and on every later beat of the record up to
``o_axis_tlast``. The header has already been sent at that point, so it cannot
carry the flag.

``o_axis_tvalid`` comes from a register and never depends on
``i_axis_tready``. Data, keep, last and user are held while ``o_axis_tvalid``
is high and ``i_axis_tready`` is low.

Header
~~~~~~

The header is ``hdr_t`` of ``tnd_pkg``, which follows the Header table of the
interface specification bit by bit, with beat 0 (bits 63:0) sent first. The
fields come from the descriptor (``snap.gain`` and ``snap.notch`` for gain,
notch0 and notch1) except the following.

=============  ===================================================================
Field          Value
=============  ===================================================================
status         the descriptor's status; for a codeword 0 (decoded) or 1 (CRC failed),
               3 (dropped) when ``i_done.ctrl`` is set
cause          the descriptor's cause; 6 when ``i_done.ctrl`` drops the codeword
crc_ok         1 when the CRC check passed and the codeword is kept, else 0
iterations     ``i_done.iterations`` for a codeword kept or failed, else 0
dbe            the descriptor's dbe, or ``i_done.dbe``, or a hard-decision read error
payload_bytes  ceil(P / 8) when decoded, else 0
magic          0xA5
=============  ===================================================================

A codeword whose result carries ``i_done.ctrl`` was decoded with fixed
settings in place of a broken settings row. It is read and rewound like a
burst dropped after its hand-over to decoding, and its header also carries
zero in ``timing_offset``, ``freq_offset`` and ``esn0``.

Statistics
~~~~~~~~~~

``o_hdr_evt`` pulses once per header, in the cycle after its first beat is
loaded into the output register, with the header's status and cause.

Hand-over with the decoder
--------------------------

A payload descriptor waits for ``i_done`` and takes it with ``o_done_ready``.
The decoder results arrive in job order, so the next result always belongs to
the next payload descriptor. The front then waits until the FIFO has room for
the whole payload, and reads the hard decisions of tile rows floor(sr / 4) to
floor((K - 1) / 4), columns floor(sc / 4) to floor((K - 1) / 4). A tile row is
read on consecutive cycles into one of two line buffers. The next tile row is
read as soon as a line buffer is free, so tile rows are read in ascending order
and a buffer empties in 16 cycles at most. ``o_hd_release`` pulses when the
data of the last read has arrived. The decoder uses this order to overwrite
decisions right behind egress (see the decoder page).

Payload FIFO
------------

The FIFO holds 128 beats of 64 bits with 8 SECDED check bits in two
fakeram7_128x64 macros on one port. It has three pointers: write, commit and
read. The front writes past the commit pointer. A passed CRC moves the commit
pointer to the write pointer, a failed CRC moves the write pointer back to the
commit pointer, so a failed burst leaves nothing behind. The back reads only
committed beats, through a four-beat look-ahead buffer that keeps the stream
going at one beat a cycle. A write has priority over a read in the same cycle.
A corrected single error is counted on ``o_prot.sbe``, a double error on
``o_prot.dbe`` and on the beat as described above.

A scrubber visit checks its word only if the word holds a beat written and
not yet read, from the read pointer up to the write pointer, so words never
written since reset are never read. A visit of any other word ends at once.
The scrub read and the write-back of a corrected single error take cycles in
which the FIFO neither writes nor reads, and a beat write of the visited word
after the scrub read cancels the write-back. A single error is reported on
``o_scrub_evt`` with its write-back. A double error is left to the beat's read
and the visit reports nothing.

Ports
-----

=====================  ===  ==================================================
Port                   Dir  Meaning
=====================  ===  ==================================================
i_job, o_job_ready     in   descriptors in job order (valid/ready)
i_done, o_done_ready   in   decoder results in job order (valid/ready)
o_hd_rd_en, _addr      out  hard-decision tile read
i_hd_rd_data, _dbe     in   16 decisions, two cycles after the read
o_hd_release           out  last read of the codeword has arrived, pulse
o_axis_*               out  switch stream, 64 bits, tkeep, tlast, tuser[1:0]
i_axis_tready          in   switch ready
o_hdr_evt              out  status and cause per header, pulse
i_scrub, o_scrub_done  in   scrubber visit of one payload FIFO word
o_scrub_evt            out  sbe and dbe pulses of the scrub check
o_prot                 out  tmr_err, sbe and dbe pulses
o_init_done            out  1 once reset has ended, see below
=====================  ===  ==================================================

During reset ``o_job_ready``, ``o_done_ready`` and ``o_axis_tvalid`` are low.
``o_init_done`` is 1 from the cycle after the first clock edge at which
``i_rst_n`` is sampled 1, and descriptors and results are taken only from then
on.
