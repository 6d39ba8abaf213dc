Banbury-JB interface specification
==================================

Banbury-JB receives eCPRI IQ data messages on two MAC ports, holds them in a
shared buffer of 8,192 cells of 64 bytes and plays eight continuous sample
streams into the digital up-converter (DUC). Each stream is resampled by a
rational factor L/M on the way out. This document specifies everything that
can be seen at the ports and registers. It is the reference for the
transaction-level model and every test.

The packet side runs on ``clk_pkt_i`` (600 MHz nominal) and the radio side on
``clk_radio_i`` (491.52 MHz nominal). The two clocks are asynchronous. The
packet clock must run without pause and faster than the radio clock, because
the counts of radio-side events cross to the packet side one step per packet
cycle. All times in this document are counted in radio cycles unless a unit
is given.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk_pkt_i``
     - in
     - 1
     -
     - Packet clock
   * - ``rst_pkt_ni``
     - in
     - 1
     - async
     - Packet domain reset, active low
   * - ``clk_radio_i``
     - in
     - 1
     -
     - Radio clock
   * - ``rst_radio_ni``
     - in
     - 1
     - async
     - Radio domain reset, active low
   * - ``macN_tdata_i``
     - in
     - 64
     - pkt
     - AXI4-Stream data of MAC port N (N is 0 or 1). Byte 0 of the frame is bits 7:0 of the first beat
   * - ``macN_tkeep_i``
     - in
     - 8
     - pkt
     - Byte enables. All ones except on the last beat, where they are contiguous from bit 0
   * - ``macN_tlast_i``
     - in
     - 1
     - pkt
     - Last beat of a frame
   * - ``macN_tuser_i``
     - in
     - 1
     - pkt
     - FCS verdict, read on the last beat only. 1 means the MAC found a bad FCS
   * - ``macN_tvalid_i``
     - in
     - 1
     - pkt
     - Beat valid
   * - ``macN_tready_o``
     - out
     - 1
     - pkt
     - High from the fourth or fifth rising edge of ``clk_pkt_i`` after ``rst_pkt_ni`` rises until the next packet reset
   * - ``psel_i`` ... ``pslverr_o``
     - 
     - 
     - pkt
     - APB4 slave. ``paddr_i`` is 16 bits, data is 32 bits
   * - ``frame_pulse_i``
     - in
     - 1
     - radio
     - Radio frame pulse, high for one radio cycle
   * - ``tod_sec_i``
     - in
     - 48
     - radio
     - IEEE 1588 seconds, stable on the pulse cycle
   * - ``tod_nsec_i``
     - in
     - 32
     - radio
     - IEEE 1588 nanoseconds, stable on the pulse cycle
   * - ``duc_valid_o``
     - out
     - 8
     - radio
     - One strobe per stream. High for one cycle per output sample
   * - ``duc_i_o``, ``duc_q_o``
     - out
     - 8 x 16
     - radio
     - Signed I and Q of each stream, valid with its strobe
   * - ``irq_o``
     - out
     - 1
     - pkt
     - Level interrupt, high while any enabled status bit is set

The MAC ports deliver frames without their FCS. ``macN_tready_o`` never falls
while the packet domain is out of reset, because a MAC cannot be held off. The
packet reset is released through a synchronizer, so for the first cycles after
``rst_pkt_ni`` rises the port holds ``tready`` low and a MAC keeps its first
beat, as AXI4-Stream requires. Frames that arrive during a packet reset are
lost.

Both ports may deliver one beat per cycle at the same time, with frames of any
length from 60 bytes up back to back. At that rate no frame is lost or dropped
for lack of room inside the design. A frame is dropped only with one of the
parser outcomes below, and one that finds no free cell in the buffer is
counted as no cell. The internal queues and their bounds are given in the
design description (Banbury-JB design, section Queues at line rate).

Message format
--------------

Every frame is Ethernet II with at most one 802.1Q tag. The EtherType is at
bytes 12 and 13, or at bytes 16 and 17 when bytes 12 and 13 hold 0x8100. A
frame whose EtherType is not 0xAEFE is dropped and counted as not eCPRI. All
multi-byte fields are big endian. The destination address is not checked.

After the EtherType come the eCPRI common header, the IQ data message fields
and the section header of this radio.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Rule
   * - 0
     - 1
     - Revision (bits 7:4), reserved (3:1), C (0)
     - Revision must be 1 and C must be 0. Reserved bits are ignored
   * - 1
     - 1
     - Message type
     - Must be 0 (IQ data)
   * - 2
     - 2
     - Payload size
     - Bytes that follow the common header, 20 plus the sample bytes
   * - 4
     - 2
     - PC_ID
     - The eAxC ID, looked up in the port's eAxC table
   * - 6
     - 1
     - SEQ_ID sequence number
     - 8 bits, modulo 256 per stream
   * - 7
     - 1
     - E (bit 7) and subsequence (6:0)
     - E must be 1 and the subsequence 0, otherwise the message is a fragment
   * - 8
     - 2
     - Frame number
     - 16 bits
   * - 10
     - 2
     - Reserved
     - Ignored
   * - 12
     - 4
     - Sample index
     - Position of the first sample within its frame. Bits 31:24 must be 0
   * - 16
     - 2
     - Sample count
     - At least 1. A multiple of 12 for block floating point
   * - 18
     - 1
     - Packing
     - 0 for 16-bit, 1 for BFP9, 2 for BFP12. Must equal the stream's configured packing. A code above 2 is malformed, whatever the PC_ID
   * - 19
     - 5
     - Reserved
     - Ignored
   * - 24
     - 
     - Samples
     - Layout given by the packing

Offsets are counted from the first byte after the EtherType. The sample bytes
must be exactly 4 x count for 16-bit packing, 28 x count / 12 for BFP9 and
37 x count / 12 for BFP12. Bytes after the message are allowed only as padding
of a frame of 60 bytes. The Ethernet payload, from the byte after the
EtherType to the end of the frame, must not exceed 1,500 bytes.

With 16-bit packing each sample is 4 bytes: I then Q, each a signed 16-bit
big-endian value. With block floating point the samples come in groups of 12.
A group starts with one byte whose bits 3:0 hold a shift (bits 7:4 are
ignored), followed by 24 mantissas of 9 or 12 bits in the order I0, Q0, I1,
Q1 and so on, packed most significant bit first with no gaps. A sample is its
signed mantissa shifted left by the group's shift. The shift must not exceed
16 minus the mantissa width (7 for BFP9, 4 for BFP12), so every sample fits 16
bits.

Parser outcomes
~~~~~~~~~~~~~~~

Every frame that ends with ``tlast`` gets exactly one outcome, counted per
port. Where several apply, the first in this list wins.

.. list-table::
   :header-rows: 1

   * - Code
     - Outcome
     - Cause
   * - 1
     - Bad FCS
     - ``tuser`` was 1 on the last beat
   * - 6
     - Not eCPRI
     - EtherType is not 0xAEFE, or the frame ends before the EtherType
   * - 2
     - Malformed
     - A header rule above is broken, the frame ends early, the lengths disagree, the payload exceeds 1,500 bytes, or a BFP shift is too large
   * - 4
     - Fragmented
     - E is 0 or the subsequence is not 0, while REASSEMBLY is clear (see Fragment reassembly)
   * - 3
     - Unknown eAxC
     - No valid entry of the port's table holds the PC_ID
   * - 5
     - No cell
     - The buffer ran out of free cells while the payload was stored
   * - 0
     - Accepted
     - The message goes on to classification

A frame is counted as no cell only when no free cell is left for it. Free
cells wait for the ports in two queues of four, filled from the free lists,
and a port whose own queue is empty takes from the other one. When both ports
need a cell in the same cycle and only one is left, the port whose queue holds
it gets it. FREE_CELLS counts a returned cell from its return, but when the
buffer had no free cell, the returned cells reach the queues a few cycles
later, and a frame that needs a cell in those cycles is counted as no cell.

The eAxC table of a port has 16 entries. The lowest-numbered valid entry whose
eAxC ID equals the PC_ID gives the stream. A packing that differs from the
stream's configured packing is malformed.

The arrival time of a message is the packet side's view of the radio time on
the cycle its last beat is accepted.

Fragment reassembly
-------------------

With the global REASSEMBLY bit set, the block takes IQ data messages that the
sender has split at the eCPRI layer and joins them again before they are
classed. A fragment is checked by the rules under Fragment format whether the
bit is set or not. With the bit clear (after a packet reset) a fragment that
passes them is dropped and counted per port as fragmented, as listed under
Parser outcomes, and one that breaks them is counted as malformed.

Fragment format
~~~~~~~~~~~~~~~

A fragment is an IQ data message whose E bit is 0 or whose subsequence is not
0. Every fragment of a message carries the same PC_ID and sequence number and
its own subsequence, 0 for the first fragment and one more for each fragment
after it. The last fragment has E = 1. A message has at most 32 fragments and
at most 8,191 samples.

Fragment 0 holds the section header at offsets 8 to 23, as an unfragmented
message does, and its sample bytes start at offset 24. Its payload size is 20
plus its sample bytes. Every later fragment holds sample bytes right after the
SEQ_ID field, from offset 8 on, and its payload size is 4 plus its sample
bytes. The sample bytes of the message are those of fragment 0, then of
fragment 1 and so on, and a fragment may end at any byte, inside a sample or
inside a block floating point group.

The parser checks a fragment as it checks a message, with these changes:

* Fragment 0 gets every section header rule except the rule that ties the
  sample bytes to the sample count and packing. Its sample count may be up to
  8,191, and a larger count is malformed.
* A later fragment has no section header, so only the rules of the common
  header, the IQ data fields and the frame length apply.
* A fragment whose subsequence is above 31, or that has no sample byte, is
  malformed.
* The payload size gives the sample bytes, and bytes after them are allowed
  only as padding of a frame of 60 bytes. The Ethernet payload must not exceed
  1,500 bytes, so a fragment holds at most 1,476 (fragment 0) or 1,492 sample
  bytes.
* The shift check of block floating point applies to the groups whose shift
  byte lies in fragment 0, because the parser knows the group boundaries only
  there. A shift byte in a later fragment is not checked. Its group's samples
  are bits 15:0 of the signed mantissa shifted left by the shift.

A fragment that passes is accepted (outcome 0) and goes to the reassembly
table. Its sample bytes are stored from byte 0 of a cell of their own, so each
fragment's last cell holds 1 to 64 bytes. The arrival time of a fragment is
the packet side's time on the cycle its last beat is accepted.

Reassembly table
~~~~~~~~~~~~~~~~

The table holds up to 16 messages in progress, shared by all streams. An
entry is found by stream and sequence number, and holds the subsequences
received, the last subsequence once a fragment with E = 1 has come, the
section header of fragment 0 and the arrival time of its first fragment, the
fragment that created it. Fragments and unfragmented messages of both ports
are taken one at a time in the order their last beats are accepted. Two
whose last beats are accepted within 4 packet cycles of each other on
different ports may be taken in either order.

Each stream keeps the newest sequence number seen on it, which starts unknown
and is forgotten when the stream stops. Sequence number s is newer than the
newest n when (s - n) mod 256 lies in 1 to 127, and it lies d = (n - s) mod
256 behind. Every unfragmented message and every fragment of a running stream
makes its sequence number the newest if it is newer or the newest is unknown.
As the newest moves, every entry of the stream that now lies 64 or more behind
it is dropped. Sequence numbers repeat every 256 messages, so without this
rule a lost fragment of message s could be completed by a fragment of message
s + 256.

A fragment of stream s with sequence number q and subsequence k is taken by
these rules, in this order. The first that applies wins.

.. list-table::
   :header-rows: 1

   * - Rule
     - Outcome
   * - Stream s is not running (not enabled, or stopping)
     - The fragment is dropped
   * - q lies 64 to 128 behind the newest sequence number of s
     - The fragment is dropped (stale)
   * - An entry (s, q) holds subsequence k
     - The fragment is dropped (duplicate)
   * - An entry (s, q) exists, and the fragment has E = 1 while the entry
       already has its last subsequence, or the fragment has E = 1 and the
       entry holds a subsequence above k, or the entry's last subsequence is
       below k
     - The entry is dropped with all its fragments and this one (malformed)
   * - An entry (s, q) exists
     - The fragment is added to it
   * - No entry (s, q) exists and all 16 entries are in use
     - The entry created earliest is dropped with all its fragments (table
       full), and the fragment creates a new entry in its place
   * - No entry (s, q) exists
     - The fragment creates a new entry

The rules act on the table as it stood before the fragment, so an entry that
the fragment's own sequence number leaves 64 or more behind is dropped beside
it and does not make room for it. A full table still drops its earliest
entry for the new one.

A dropped entry is freed over a few cycles while its chains go back to the
buffer, and its place can take a new message at once. A place can hold one
entry being freed beside a live one. If the earliest live entry's place is
still freeing an earlier entry, the earliest live entry whose place is free
of one is dropped instead. If there is none, the fragment of the new message
is dropped alone (table full) and counted as a dropped fragment. Both are
seen only after a stop or a burst of drops that frees many entries at once.

An entry is complete when it holds every subsequence from 0 to its last. Its
sample bytes must then be exactly 4 x count for 16-bit packing, 28 x count /
12 for BFP9 and 37 x count / 12 for BFP12, taken from fragment 0's section
header. If they are, the entry leaves the table as one message with fragment
0's frame number, sample index, sample count and packing and the arrival time
of the completing fragment, and from there it is classed and played like an
unfragmented message that arrived at that time. Otherwise the entry is
dropped with all its fragments (malformed).

A complete entry leaves the table at once, and its descriptor waits for its
last joins outside it (a few cycles). A copy of one of its fragments that
arrives after that starts a new entry, which the stale rule or the timeout
drops later.

An entry is also dropped with all its fragments

* when its sequence number falls 64 or more behind the newest of its stream,
  as above;
* when its stream stops, before the stop finishes (STREAM_STOPPED);
* when it is older than the reassembly timeout, that is when the packet
  side's time minus the arrival time of its first fragment exceeds
  REASSEMBLY_TIMEOUT. It is dropped within 64 radio cycles after that. A
  fragment of the entry that arrives in those 64 cycles may be added to it
  or dropped with it.

The timeout should be shorter than the time the sender needs for 64 messages
of the stream, so that an entry whose message is lost times out before its
sequence number comes round again, and longer than the spread of one
message's fragments. The reset value is 49,152 cycles (100 us).

Every dropped fragment and every fragment of a dropped entry frees its cells,
each cell exactly once. Unfragmented messages pass the table unchanged, even
when an entry holds fragments of the same sequence number.

.. list-table:: Reassembly counters of stream s
   :header-rows: 1

   * - Counter
     - Advances by one for
   * - REASSEMBLED
     - every complete entry that passes the length check and goes on to be
       classed
   * - FRAGMENTS_DROPPED
     - every fragment dropped alone: stream not running, stale, duplicate,
       or table full while every entry is being freed
   * - ENTRIES_DROPPED
     - every entry dropped: malformed, table full, behind the newest, stop or
       timeout. Each also sets IRQ_STATUS.REASSEMBLY_DROP

A fragment counts once in its port's accepted counter and at most once in the
counters above. A reassembled message then gets exactly one arrival class
like any message.

The path from the last beat of a message, or of the fragment that completes
it, to its slot in the sequence window stays within the guard G of Playout,
which is unchanged.

Short fragments
~~~~~~~~~~~~~~~

Unpack reads the cells of one stream one after another, so a stream whose
messages arrive in short fragments gets fewer samples from each read. While
n streams are running, each stream gets a cell at least every
T = max(23, 5.5 x n) packet cycles, which is 23 cycles for up to four streams
and 44 for eight. The stream's FIFO to the radio side covers a shortfall of
48 samples. Over any run of k consecutive cells that a stream plays, the
samples completed in them must be at least r x T x k - 48, where r is the
stream's input rate in samples per packet cycle (0.2048, 0.1024 and 0.0512 at
122.88, 61.44 and 30.72 Msps with the nominal 600 MHz packet clock).
Unfragmented messages always meet this, and so do fragments cut at the MTU.
A stream that breaks it can run its FIFO dry, and the aligner then sends
last-guard zeros, counts them and keeps every later sample on its cycle.

.. list-table:: Least average sample bytes per cell of a long message
   :header-rows: 1

   * - Rate
     - Streams running
     - 16-bit
     - BFP9
     - BFP12
   * - 122.88 Msps
     - up to 4
     - 19
     - 11
     - 15
   * - 122.88 Msps
     - 8
     - 37
     - 22
     - 28
   * - 61.44 Msps
     - up to 4
     - 10
     - 6
     - 8
   * - 61.44 Msps
     - 8
     - 19
     - 11
     - 14
   * - 30.72 Msps
     - up to 4
     - 5
     - 3
     - 4
   * - 30.72 Msps
     - 8
     - 10
     - 6
     - 7

Time base
---------

The radio side counts frames. On every cycle in which ``frame_pulse_i`` is
high, the frame counter moves to the next frame, or to the value of a pending
frame number load, and that cycle becomes the epoch of the new frame. ToD is
captured on the same cycle. After a radio reset the counter holds 0xFFFF, so
the first pulse without a load starts frame 0.

The frame period P (register ``FRAME_PERIOD``) is the distance between
pulses in radio cycles. It is used to predict the epoch of a frame that has not
started yet as epoch(f) = epoch(f_now) + (f - f_now) x P, with the frame
distance taken modulo 2^16 as a signed number. A new P and a frame number load
are applied at the next pulse. Nothing in the design assumes 10 ms.

A stream's rate gives its cycles per input sample (cps): 4 for 122.88 Msps, 8
for 61.44 Msps and 16 for 30.72 Msps. A frame holds N_in = P / cps input
samples, numbered 0 to N_in - 1. Firmware must choose P as a multiple of
cps x M for every enabled stream, so that every frame starts on a resampler
block.

The air time of input sample n of frame f is

    air(f, n) = epoch(f) + n x cps + TA

where TA is the stream's timing advance. The packet side sees radio time
through a synchronizer, so its view lags the radio counter by 1 to 8 radio
cycles. A test that checks a classification keeps the arrival at least 64
radio cycles away from every boundary.

Arrival classes
---------------

Every accepted message gets exactly one class for its stream and bumps one
counter. The rules are taken in this order, and the first that applies wins.
The lead of a message is air(f, n) of its first sample minus its arrival
time, as a signed number.

.. list-table::
   :header-rows: 1

   * - Code
     - Class
     - Rule
   * - 5
     - Disabled
     - The stream is not running (not enabled, or stopping)
   * - 6
     - Misplaced
     - Sample index plus count exceeds N_in
   * - 1
     - Early
     - Lead greater than the early limit
   * - 2
     - Late
     - Lead less than the late limit
   * - 4
     - Outside
     - The sequence number falls outside the stream's sequence window
   * - 3
     - Duplicate
     - The sequence number's slot already holds a message
   * - 0
     - On time
     - The message is stored for playout

A lead exactly equal to the early limit or to the late limit is on time. Only
on-time messages keep their cells. Time is judged before sequence, so the
class of a message never depends on how far playout has got. N_in is taken
from the frame period of the latest epoch and the rate of the message's own
frame, which differs from CFG only around a switch (see Hitless switching).

Sequence window
~~~~~~~~~~~~~~~

Each stream has a window of 64 slots indexed by sequence number modulo 64,
with a head H. A sequence number s lies in the window when (s - H) mod 256 is
less than 64. A stream starts unanchored. The first on-time message with
sequence number s anchors it with H = s - 27, which leaves 27 slots for
lower sequence numbers that arrive after it and 36 for higher ones. A message in the window
whose slot is free is stored, otherwise it is a duplicate.

When playout releases or discards the message with sequence number s, its slot
is freed and H becomes s + 1. A stream whose window holds no message after
that becomes unanchored again, so a jump in sequence numbers after a long loss
re-anchors on the next on-time message.

At the performance point (369-sample messages at 122.88 Msps, 3 us each, a
window of 25 to 100 us and 75 us of jitter) up to 25 lower-numbered messages
can arrive after the anchoring one, and messages up to 100 us ahead, about 34
of them, can be stored before the head moves. A stream whose messages are
shorter than 100 us / 36, about 2.8 us, can therefore see on-time messages
classed outside after a re-anchor.

Playout
-------

Each running stream has a cursor, the next sample position to fill. It starts
at sample 0 of the arm frame. The positions of every frame from the arm frame
on are filled in order, each exactly once, either with a stored message or
with zeros. A position X is decided no earlier than its gate

    gate(X) = air(X) - late limit + G

where G = 128 radio cycles covers the path from a message's last beat to its
slot and the skew of the packet side's time view. An on-time message is
therefore always stored before its positions can be decided.

When the gate of the cursor has passed, playout looks at the stored message
with the lowest sequence number from the head:

* If it starts at the cursor, it is released whole and the cursor moves past it.
* If it starts before the cursor, its first sample has passed. It is discarded
  whole and counted.
* If it starts after the cursor, or no message is stored, the positions from
  the cursor up to the message, up to the end of the frame and up to the last
  position whose gate has passed become a zero run, at most 1,024 samples at a
  time. Zero-filled samples are counted.

Messages of one stream are expected to carry increasing sample positions in
sequence order. A message that overlaps positions already filled is discarded
as passed.

Decision time
~~~~~~~~~~~~~

Playout makes the decisions of a stream one at a time, each from the cursor:
a release, a zero run or the discard of a passed message. Decision k of a
stream starts at cursor c_k and is made on radio cycle t_k, the cycle by which
its zero-filled samples or its discard are counted and the sequence head has
moved. t_0 is the cycle in which the write that set ENABLE completed.

Playout holds a stream back while unpack holds two of its runs. A run leaves
unpack once its last sample has entered the stream's FIFO to the radio side,
which holds 64 samples. If the stream was not held back at any time between
t_(k-1) and t_k, decision k obeys

    gate(c_k) <= t_k <= max(gate(c_k) + 64, t_(k-1) + 56)

provided that no discarded message of any stream waited for the cell manager
to take its cells in that time. A zero run made on t_k covers at least every
position whose gate had passed by t_k - 48, up to the message, the frame end
and 1,024 samples as above. The bound holds for any number of running
streams, because playout serves them round-robin.

A stream that is held back decides as fast as the radio side takes its
samples. For any setup the enable checks allow, the gate of a position runs
at least LATE_MIN - G + D_align = 1,984 cycles ahead of the first strobe that
needs it, which is 124 samples at 30.72 Msps and more than the FIFO holds.
Every stream is therefore held back in steady state, and the bound above is
seen in practice only from the enable until the stream's FIFO first fills.
What holds in every case is the resampler's need. If a stream has sent no
last-guard zero up to the strobe of output y[j], where j is the larger of K
and ceil((X x L + D) / M), then input position X (counted from sample 0 of the
arm frame) was decided before that strobe.

Payload buffer protection
-------------------------

Every cell is stored as four words of 16 bytes, and every word carries 9 check
bits of a Hsiao single-error-correcting, double-error-detecting code. Word w
of a cell holds cell bytes 16 x w to 16 x w + 15, and bit 8 x b + i of the
word's data is bit i of cell byte 16 x w + b. Cell byte 0 is the first sample
byte of the message's first cell, byte 64 is the first of its second cell,
and so on. A fragment's sample bytes start at byte 0 of a cell of their own.
A message, and each fragment, holds one cell for every 64 sample bytes or
part of them, and no other cell. The 137-bit code word holds the data in bits
127:0 and check bit r in bit 128 + r. Check bit r is the XOR of every data bit whose column below
has bit r set. Every column has an odd weight of three or five, and every
column differs from the others and from the nine unit columns of the check
bits.

.. list-table:: Column of data bit i (hex, bit r is check bit r)
   :header-rows: 1

   * - Data bits
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0
     - 0x007
     - 0x00B
     - 0x013
     - 0x023
     - 0x043
     - 0x083
     - 0x103
     - 0x00D
   * - 8
     - 0x015
     - 0x025
     - 0x045
     - 0x085
     - 0x105
     - 0x019
     - 0x029
     - 0x049
   * - 16
     - 0x089
     - 0x109
     - 0x031
     - 0x051
     - 0x091
     - 0x111
     - 0x061
     - 0x0A1
   * - 24
     - 0x121
     - 0x0C1
     - 0x141
     - 0x181
     - 0x00E
     - 0x016
     - 0x026
     - 0x046
   * - 32
     - 0x086
     - 0x106
     - 0x01A
     - 0x02A
     - 0x04A
     - 0x08A
     - 0x10A
     - 0x032
   * - 40
     - 0x052
     - 0x092
     - 0x112
     - 0x062
     - 0x0A2
     - 0x122
     - 0x0C2
     - 0x142
   * - 48
     - 0x182
     - 0x01C
     - 0x02C
     - 0x04C
     - 0x08C
     - 0x10C
     - 0x034
     - 0x054
   * - 56
     - 0x094
     - 0x114
     - 0x064
     - 0x0A4
     - 0x124
     - 0x0C4
     - 0x144
     - 0x184
   * - 64
     - 0x038
     - 0x058
     - 0x098
     - 0x118
     - 0x068
     - 0x0A8
     - 0x128
     - 0x0C8
   * - 72
     - 0x148
     - 0x188
     - 0x070
     - 0x0B0
     - 0x130
     - 0x0D0
     - 0x150
     - 0x190
   * - 80
     - 0x0E0
     - 0x160
     - 0x1A0
     - 0x1C0
     - 0x01F
     - 0x1E1
     - 0x03E
     - 0x1C3
   * - 88
     - 0x07C
     - 0x187
     - 0x0F8
     - 0x10F
     - 0x1F0
     - 0x02F
     - 0x1D1
     - 0x05E
   * - 96
     - 0x1A3
     - 0x0BC
     - 0x147
     - 0x178
     - 0x08F
     - 0x0F1
     - 0x11E
     - 0x1E2
   * - 104
     - 0x03D
     - 0x1C5
     - 0x07A
     - 0x18B
     - 0x0F4
     - 0x117
     - 0x1E8
     - 0x037
   * - 112
     - 0x1C9
     - 0x06E
     - 0x193
     - 0x0DC
     - 0x127
     - 0x1B8
     - 0x04F
     - 0x0F2
   * - 120
     - 0x11D
     - 0x1E4
     - 0x03B
     - 0x1C6
     - 0x079
     - 0x18D
     - 0x172
     - 0x097

The link and descriptor RAMs are not protected. Neither are the eAxC
tables, coefficients, FIFOs and other registers, which are flip-flops.

Reads and their outcomes
~~~~~~~~~~~~~~~~~~~~~~~~

A cell is read only by unpack, once, while its message is played out.
Cells of a message that the parser dropped, that was classed anything but
on time, or that playout discarded are freed unread, so an error in them is
never seen. On every read the four words are decoded separately. The
syndrome is the XOR of the stored check bits and the check bits computed from
the stored data.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Outcome
   * - Zero
     - No error. The word is used as stored
   * - Equal to a data column or a unit column
     - Single-bit error. The bit is inverted, the corrected word is used, and
       CORRECTED advances by one
   * - Any other nonzero value
     - Uncorrectable error (every double-bit error is one). UNCORRECTABLE
       advances by one, the error log takes the word if it is empty, and
       IRQ_STATUS.UNCORRECTABLE is set

A read of one cell can therefore advance each of the two counters by up to
four. IRQ_STATUS.CORRECTED is set by every corrected word.

An uncorrectable word poisons its 16 bytes. Every sample of which any bit
lies in a poisoned byte, and every sample of a block floating point group
whose shift byte is poisoned, enters the stream's FIFO as zero (I and Q both),
in its own position, and is counted in the stream's ECC_ZEROED counter when
it enters the FIFO. Samples enter the FIFO four at a time, in groups counted
from sample 0 of the arm frame, so the last one
to three samples of a message can be counted only with the next run of the
stream, and not at all if the stream stops first. Every
other sample of the message is decoded as usual, so the message keeps its
sample count and timing, and every input sample is still its message's value
or zero. With 16-bit packing a poisoned word zeroes exactly its four samples.
With BFP9 and BFP12 the bits of I and Q of pair j of a group lie in bits
8 + 2 x W x j to 8 + 2 x W x j + 2 x W - 1 of the group, counted from the most
significant bit of its shift byte, where W is the mantissa width, so a group
that straddles two words or two cells can lose samples to a poisoned word in
either. A poisoned byte that holds no sample bit, such as padding after the
last sample, zeroes nothing.

The decoder adds two packet cycles to every cell read, and a read is
answered within 18 packet cycles of unpack's request. Unpack needs at most
1.64 samples per packet cycle for eight streams and decodes four per packet
cycle, so with cells of 64 bytes the added latency costs no throughput and no
position is decided later than the bounds under Decision time allow. Short
cells of reassembled messages are limited as given under Short fragments.

A stop can cut reads short. A cell that unpack has asked for before the stop
reaches it is still read and decoded, and its words advance CORRECTED and
UNCORRECTABLE and can fill the error log, but none of its samples is sent or
counted in ECC_ZEROED. A cell of the stopping stream that unpack had not yet
asked for is freed unread. Which cells of a message in progress are read
when a stop meets it is therefore not specified, and only the totals of
messages that finish playing are exact.

Error log
~~~~~~~~~

The error log (register ECC_LOG) holds the first uncorrectable word decoded
since it was last cleared: the bank group and row of its cell (cell number
2 x row + group), the word number within the cell and its syndrome. Where one
cell read has several uncorrectable words, the lowest word number is logged.
Later uncorrectable words are counted but leave the log unchanged until
firmware clears it by writing 1 to ECC_LOG.VALID, after which the whole
register reads 0. A word that is decoded in the cycle in which the clearing
write completes (``pready_o`` high), or in one of the two cycles before it,
is logged after the clear.

Error injection
~~~~~~~~~~~~~~~

For firmware self-test, register ECC_INJECT makes exactly one flip of one
or two bits of one code word on its way into the buffer. An injection names
a port, a cell number within the frame (0 for the cell that holds sample
bytes 0 to 63), a word of that cell and one or two bit positions of the
137-bit code word. Writing ARM = 1 arms it for the next frame on that port:
the first frame whose first beat is accepted 4 or more packet cycles after
the write completes (a frame whose first beat comes 1 to 3 cycles after it
may be taken instead). The other port never applies it.

When that frame writes its cell with the named number, the named bits of
the named word are inverted after its check bits have been computed. ARM
then clears (the other fields of ECC_INJECT keep their values) and ECC_STATUS.INJECTED is set. If the frame ends before it
writes that cell, ARM clears and ECC_STATUS.MISSED is set. A frame that the
parser drops stops writing cells once its cause is found, so an injection
into a dropped frame can end either way. A frame classed disabled, or any
other class but on time, is freed unread, so a self-test needs an enabled
stream that receives the frame and plays it out.

A write of ARM = 1 is refused when ARM reads 1 in the setup cycle of the
write, when BIT_A is above 136, when CELL is above 23, or when DOUBLE is set
and BIT_B is above 136 or equals BIT_A. A write of ARM = 0 withdraws an
injection whose frame has not started, that is, whose first beat was not
accepted before the cycle in which the write completes. Once its frame has
started an injection cannot be withdrawn: ARM stays 1 until the flip is made or missed,
and the write only stores the other fields. If hardware clears ARM in the
cycle in which a write completes, a write of ARM = 1 is refused (ARM was
set in its setup cycle), a write of ARM = 0 completes with no other effect,
and the outcome of the injection is recorded in ECC_STATUS either way.

Radio side and output timing
----------------------------

Samples cross to the radio side in order, with sample 0 of every frame tagged.
The resampler computes the stream's output sequence y as defined under
Resampler, and the aligner applies the gain, rounds and saturates.

Output sample 0 of frame f is strobed on ``duc_valid_o`` exactly
TA + D_align radio cycles after the cycle in which the pulse of frame f was
high, with D_align = 64. Output sample k of the frame follows on the cycle

    pulse(f) + TA + D_align + ceil(k x M x cps / L)

for k from 0 to N_out - 1, where N_out = N_in x L / M. Output sample k of frame
f is y[(f - arm) x N_out + k + K], where K is the stream's delay drop. The
valid strobe is low on every other cycle, before the arm frame and after
N_out samples until the next frame's first strobe. Across a switch each frame
uses the configuration of its own frame, as given under Hitless switching.

The stream plays zeros until its first on-time message: positions that no
message filled enter the resampler as zero samples.

Alignment and last guard
~~~~~~~~~~~~~~~~~~~~~~~~

At the first strobe of every frame the aligner checks that the next sample is
output sample 0 of that frame. A sample that is in the stream's output buffer
when its strobe comes is always sent. A strobe whose sample has not reached
the buffer sends a zero instead, flagged and counted as a last-guard zero,
and the stream then owes one sample. Owed samples are paid by dropping
computed samples as they reach the buffer, or by the resampler skipping a
whole block of M inputs without an engine cycle. At most 4,095 samples can be
owed, and a longer loss realigns at the next frame.

On every grant of a block or a skip the resampler tells the stream's aligner
that L outputs are on their way. The aligner asks for skips while the owed
samples exceed the samples in the buffer plus the outputs granted and not yet
in it, less the strobes due within the 16 cycles from a grant to the buffer,
ceil(16 x L / (M x cps)). A block that reaches the buffer one strobe too late
pays the zero sent in its place at once, so a strobe that finds the buffer
empty also asks for one skip. The resampler takes a skip only for a ready
block that has had to wait for the engine since the stream's last grant, so
a stream whose blocks are granted as soon as they are ready pays what it owes
by dropping computed samples and never skips. A skip asked for while the
owed samples exceed that cover by less than L (a short skip, which includes
the skip asked for by a strobe that found the buffer empty) is taken only
while the engine is full, that is when the resampler has granted a block or
a skip on each of the eight cycles before the one in which the block would be
skipped.
On an engine with idle cycles a stream whose ready block meets another
stream's request is granted a cycle or a few later and pays by dropping
computed samples, so no skip goes past what is owed. On a fully loaded engine
a stream catches up only through skips, and because a skip is a whole block
it is taken even when fewer than L samples are owed. The skipped outputs
beyond what is owed are then sent as last-guard zeros. This is the only case
in which a zero takes the place of a sample that would otherwise have been
sent. While fewer than L samples are owed, a block is granted between two skips.

Every strobe of a frame carries either its own output sample or a last-guard
zero. The strobes of a stream between cycles x and y inclusive, taken from the
cadence under Radio side and output timing, are written S(x, y) below.

Early pulse
    A pulse is early when it comes less than P cycles after the previous
    pulse, and late when it comes more than P cycles after it. Either counts
    one alignment error in every running stream. After an early pulse the
    previous frame (the cut frame) is cut at the new frame's first
    strobe S0 = pulse + TA + D_align. Every strobe of the cut frame before S0
    comes at its normal cycle and carries the same output as it would without
    the early pulse, and the strobes of the cut frame from S0 on do not occur.
    Let C be the number of outputs of the cut frame that are never strobed,
    N_out minus its strobes before S0, which is 0 for a pulse only a few
    cycles early.

Early pulse, exact case
    Let B = 32 - 2 x L - ceil(32 x L / (M x cps)). If the stream has sent no
    last-guard zero in the cut frame, the inputs of the cut frame and of the
    new frame's first blocks are already in the stream's FIFO, the block rates
    of the running streams add up to less than 491.52 MHz, no other frame
    pulse comes between the early pulse and S0, and 1 <= C <= B, then output sample 0 of the new frame
    is in the buffer at S0. The new frame then has exactly zero last-guard
    zeros, and its strobe k carries output k for every k. Where B is below 1,
    no early pulse is in this case.

Early pulse, other cases
    Otherwise the new frame's strobes from S0 on carry last-guard zeros until
    its samples reach the buffer. The inputs of the cut frame that the C
    outputs would have used are decided only at their gates, so they cannot
    be in the FIFO before those gates, and they still have to pass the FIFO
    to be skipped. Let S1 be the later of S0 and the gate of the cut frame's
    last input. Every strobe after cycle

        E = R + 2 x (M + 1) x ceil(C / L) + 160

    carries its output, so the new frame's last-guard zeros are at most
    S(S0, E). R is S1 when the stream is the only one running. Otherwise
    every cut stream refills through unpack at once, at one cell every T
    packet cycles (see Short fragments), and R is the first cycle by which
    T x n packet cycles have passed since S1. Here n counts the stream's
    cells that hold the cut frame's inputs from the first one that the C
    outputs need, together with those of the new frame up to the input that
    the strobe at R needs, with cells counted as under Payload buffer
    protection.

Underrun
    If the stream's FIFO offers the resampler no input from cycle a to cycle
    b, and keeps inputs ready from b on, the stream sends last-guard zeros
    only on strobes between a and

        E = b + ceil((b - a) x (M + 1) / (M x (cps - 1) - 1)) + 160

    so their number is at most S(a, E). Every strobe after E carries its
    output, at full engine load as well as with spare engine cycles. A stream
    that is the only one running takes no skip. The cycles a and b are those
    of the FIFO's read side and are not seen at the ports. No traffic at the
    ports makes a FIFO run dry, except fragments that break the rule under
    Short fragments, because playout decides every position well before the
    resampler needs it (see Decision time). For a stream that receives such
    fragments the ports show neither a nor b, so only its strobes before the
    gate of the first position of a message that breaks the rule are
    bounded.

The FIFO is refilled across the clock crossing in two or three radio cycles,
depending on the phase of the two clocks, so identical traffic can give
last-guard counts that differ by one for every refill after an underrun or a
flush. Exact counts are stated only where the inputs are already in the FIFO,
and a check of the bounds above takes S one strobe longer for every refill.

After a late pulse the valid strobe stays low after N_out samples until the
first strobe of the new frame. Only samples that are sent are checked for
saturation.

Resampler
---------

For a stream with ratio L/M (coprime, each from 1 to 8), phase φ (0 to
M - 1) and coefficient set h with T taps (1 to 48, 18-bit signed, 17 fraction
bits), let D = p x L with p = floor((L - 1) x M / L), and let h' be h preceded
by D + φ zeros. The output sequence is the exact integer sequence

    y = upfirdn(h', x, L, M)

where x is the stream's input sample sequence from sample 0 of the arm frame
on, with x = 0 before it, computed separately for I and Q. Each output is an
exact sum of 16 x 18-bit products.

The phase gives a timing advance finer than a radio cycle. Output n is taken
from polyphase branch (nM - D - φ) mod L, which is φ samples of the
interpolated rate later than at phase 0, so the stream's waveform leaves
φ x cps / L radio cycles later. At 3/2 from 122.88 Msps one step of φ is 4/3
radio cycles, half an output sample, and at 5/4 it is a quarter of an output
sample. With M = 1 every interpolated sample is an output, so only φ = 0
exists. The phase changes which branch an output is taken from, not when a
block is computed, so the strobes, the cadence, K, the receive window, the
engine budget and the skip rules are the same at every phase. Firmware splits
a wanted delay into TA (whole radio cycles), K (whole output samples) and φ.
For example, h = (1, 2, 3) at 3/2 gives D = 3, and an impulse at input 0
gives y = (0, 0, 2, 0, 0) at φ = 0 and y = (0, 0, 1, 3, 0) at φ = 1.

The aligner forms v = y x g, where g is the stream's 18-bit unsigned gain
(0x20000 is unity), rounds v / 2^34 once to the nearest integer with ties to
even, and saturates the result to -32,768 to 32,767. Each saturated sample is
counted.

The sum of the block rates of all running streams, (491.52 MHz / cps) / M per
stream, must not exceed 491.52 MHz, and no stream may produce more than one
output per radio cycle (L <= M x cps). A stream with an armed switch counts
at its largest rate (see Engine budget).

Stream control
--------------

A stream is configured while it is stopped, then enabled. Enabling checks the
configuration and is refused with PSLVERR when any of these holds:

* L or M is 0 or above 8, or L and M are not coprime.
* Rate or packing is not one of the listed codes.
* The coefficient set has a tap count outside 1 to 48.
* The phase φ is not below M, or T + φ exceeds 48 (the shifted set must fit
  the 48 taps of the engine).
* L > M x cps (more than one output per radio cycle).
* The block rates of all streams that are not stopped (a stopping stream
  counts until STREAM_STOPPED shows it stopped), plus this one, exceed
  491.52 MHz, where a stream with an armed switch counts at its largest rate
  (see Engine budget).
* P is not a multiple of cps x M.
* The late limit is below LATE_MIN = 2,048 cycles, or the early limit is not above the late limit.
* The late limit is below LATE_MIN + K x M x cps / L, so the delay drop K would
  need a position before its gate. The check is L x (late limit - LATE_MIN) >= K x M x cps.
* TA + D_align is not below P.
* The arm frame is not between 2 and 32,767 frames ahead of ``FRAME_NOW``.
* The stream is not stopped, or STATUS.BUSY is set.

Clearing ENABLE starts a stop. The stream's arrivals are classed disabled at
once, its queued and stored messages are discarded and their cells freed, its
radio side is cleared and its strobe stays low. The strobe falls within 8
radio cycles after the write that clears ENABLE completes, and every strobe
until then carries its exact sample, never a last-guard zero.
``STREAM_STOPPED`` shows when the stop has finished, typically within a few
microseconds. Configuration writes and a new enable are refused until then.

If the radio side receives the enable after the arm frame's pulse has passed,
the stream never starts. The arm-missed status bit and interrupt are set, and
the stream is stopped as if ENABLE had been cleared. A pulse that comes 4 or
more radio cycles after the enabling write completes is seen. One that comes
earlier may be missed.

A stop also cancels an armed switch (see Hitless switching).

Hitless switching
-----------------

A running stream can change its rate, L, M, coefficient set, phase and gain
at a frame boundary that firmware names, without a stop, a new arm or a gap in its
strobes. The other streams are not affected. Packing, K, TA, the early and
late limits and the eAxC ID are not switched. Changing any of those still
takes a stop and a new enable. K is kept across a switch, so a coefficient set
meant for switching should have the same delay in output samples as the set
it replaces. Firmware pads it with leading zero taps where needed.

Firmware writes the new values into PENDING_CFG and PENDING_GAIN, then writes
SWITCH with the switch frame S and ARM set. The arm is checked and either
refused with PSLVERR or accepted, and from then on frame S and every later
frame of the stream use the pending values. When the switch is taken, the
pending values are copied into CFG and GAIN, SWITCH.ARM falls and
STATUS.SWITCH_DONE and the SWITCH_DONE interrupt status are set. One switch per
stream can be armed at a time. The next one can be armed once the first has
been taken, for any frame that the checks allow.

Arm checks
~~~~~~~~~~

The write of SWITCH with ARM set is refused when any of these holds. The
checks use the stream's kept fields (packing, K, limits, TA) with the pending
rate, L, M, coefficient set and phase, and d(x) stands for the frame distance
(x - FRAME_NOW) mod 2^16 taken as a signed 16-bit number.

* The stream is not running (not enabled, or stopping), or a switch is
  already armed.
* L or M is 0 or above 8, or they are not coprime, or the rate code is not
  one of the listed codes, or the pending coefficient set has a tap count
  outside 1 to 48.
* The pending φ is not below the pending M, or the pending set's tap count
  plus the pending φ exceeds 48.
* L > M x cps, or P is not a multiple of cps x M.
* L x (late limit - LATE_MIN) < K x M x cps.
* d(S) is not between 2 and 32,767.
* The stream's arm frame has not started yet (FRAME_NOW has not been equal to
  ARM_FRAME since the enable) and d(S) <= d(ARM_FRAME).
* The receive window of sample 0 of frame S has opened, that is
  T >= epoch(FRAME_NOW) + d(S) x P + TA - early limit, where T is the packet
  side's view of radio time when the write is checked and epoch(FRAME_NOW)
  is the epoch of the latest pulse seen by the packet side.
* The engine budget below would be exceeded.

The arm write may take up to eight cycles (``pready_o`` low) while these are
computed. A test keeps the arm at least 64 radio cycles away from the window
boundary. Because the window of frame S has not opened at the arm, every
message of frame S or later that was classified before the arm was early
under either rate, or misplaced.

Engine budget
~~~~~~~~~~~~~

Across a switch a stream needs up to three block rates: the old one, the new
one, and the rate of the K output samples at the end of frame S - 1 that come
from new blocks at the old strobe spacing. In blocks per radio cycle these are

    r_old = 1 / (M_old x cps_old)
    r_new = 1 / (M_new x cps_new)
    r_junction = L_old / (M_old x cps_old x L_new)

A running stream with an armed switch counts at max(r_old, r_new,
r_junction) in every budget check, and any other stream that is not stopped
at its own block rate. The arm is refused when the sum over all streams that
are not stopped, with the arming stream at its largest rate, exceeds one block
per radio cycle (491.52 MHz). An enable is refused when the sum over all
streams that are not stopped, counted the same way, plus the new stream's
block rate exceeds it. The sum
follows a take or a cancel within eight packet cycles, and a stream counts
at its largest rate until then. For
example, a switch of the coefficient set or of the phase alone, or a switch
from 3/2 at 122.88 Msps to 3/1 at 61.44 Msps, keeps all three rates at 1/8
and is allowed on a full engine.
A switch from 4/1 at 30.72 Msps to 3/2 at 122.88 Msps counts at 1/8.

Write protection
~~~~~~~~~~~~~~~~

While a switch is armed, writes to the stream's PENDING_CFG and PENDING_GAIN
are refused, and the coefficient set named by PENDING_CFG is protected like a
set in use: writes to its taps and its tap count are refused. SWITCH itself
is refused while armed. A write of SWITCH with ARM clear is always refused,
because firmware cannot withdraw an armed switch. PENDING_CFG and
PENDING_GAIN can be written at any other time, also while the stream is
stopped.

Packet side across the switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From the arm on, the rate of each message is taken from its own frame f. Air
time, N_in(f) = P / cps(f) and the misplaced check all use it. For a running
stream:

1. If a switch is armed and d(f) >= d(S), the pending rate.
2. Otherwise, if a kept boundary B satisfies d(f) < d(B), the rate in force
   before the earliest such boundary.
3. Otherwise the rate in CFG.

The stream keeps the last two boundaries of its taken switches, each with the
rate in force before it, so a late message of frame S - 1 is still judged by
its own rate after a second switch. A message older than both is judged by the
rate before the older one. A boundary is kept from the cycle in which its
switch is taken and dropped once (FRAME_NOW - B) mod 2^16 lies between 16,384
and 32,767, so a current frame is never compared with a boundary across the
wrap of the frame number. A third switch drops the oldest boundary, and a
stop drops both.

Playout fills every frame f from the arm on with N_in(f) positions and gates
them with the air time of that frame's rate. The position of sample 0 of
frame S carries a switch flag beside the frame tag, whether a message or a
zero run fills it. The flag travels with the sample through the sample FIFO
to the resampler, so a switch happens even if every message of frame S is
lost. Reorder is not changed.

Radio side across the switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every frame starts on a resampler block under both configurations, so the last
block of the old configuration ends on the sample before the flag. The block
whose first input carries the flag and every later block use the new L, M,
coefficient set, phase and gain. The input history is kept, so the first new
blocks read old inputs. Let y1 be the old configuration's output
sequence up to the block before the flag, and y2 the outputs of the new blocks
from the flag on:

    y2[m] = u[m + L_new x j' / M_new],   u = upfirdn(h'_new, x', L_new, M_new)

where x' is x preceded by z zeros, z = (-j) mod M_new, j is the index of the
flagged sample in x and j' = j + z, and h'_new is the new set preceded by
D + φ zeros of the new configuration. Each output is an exact sum of 16 x 18-bit
products as before.

The output positions run on without a break. The last K output samples of
frame S - 1 are y2[0] to y2[K - 1], and output sample k of frame S is
y2[K + k]. Gain, rounding and saturation follow the configuration of the
block that computed the sample, so y2[0] to y2[K - 1] already take the new
gain. Every frame f emits N_out(f) = N_in(f) x L(f) / M(f) samples with the
configuration of its own frame, and the cadence of frame f uses that
configuration:

    pulse(f) + TA + D_align + ceil(k x M(f) x cps(f) / L(f))

So the spacing changes at the first strobe of frame S, not at its pulse, and
the last strobes of frame S - 1 after the pulse of frame S keep the old
spacing. With several switches the outputs chain the same way, and output
sample k of frame f is z[n(f) + k + K], where z is y1 followed by y2 (and so
on) and n(f) is the sum of N_out over the frames from the arm frame up to
f - 1.

The radio side takes the switch at the later of two cycles: the first strobe
of frame S, and the landing of the flagged block in the stream's output
buffer, 16 radio cycles after the block's grant. The wait for the landing is
needed because blocks granted before the flagged one read the old gain and L
when they land. The flagged block carries the frame tag of frame S, and a
tagged block is never skipped, so it always has a grant. Its grant comes
after its M inputs have entered the resampler, which is at least M + 1
radio cycles after the flagged sample is offered at the read side of the
stream's sample FIFO. When every input of the flagged block is in the FIFO
well ahead of frame S, as in normal operation, the take is the first strobe
of frame S. SWITCH_DONE is set,
CFG, GAIN and SWITCH.ARM change and the kept boundary is added on the packet
side within 64 radio cycles after that, all in one packet cycle.
PENDING_CFG, PENDING_GAIN and the frame in SWITCH keep their values after a
take or a cancel.

Around the switch, skips and last-guard zeros work per block. The skip
request's count of strobes due within 16 cycles uses the spacing of the
cadence in force, and grant notices carry the L of the granted block. The
bounds of Alignment and last guard hold for an underrun or an early pulse
around frame S when they are evaluated with L, M and cps of whichever
configuration gives the later E. The exact early-pulse case applies only to
a pulse whose cut frame and new frame have the same rate, L, M, phase, coefficient
set and gain.

Stop and reset
~~~~~~~~~~~~~~

A stop cancels an armed switch: clearing ENABLE, the stop after a missed arm
frame and the stop after a radio reset. From the cycle in which the stop
starts, SWITCH.ARM reads 0 and STATUS.SWITCH_CANCELLED is set. CFG and GAIN
keep the values from before the arm, and the stream's kept boundaries are
dropped. If a stop and the taken switch reach the registers in the same
cycle, the take counts (CFG and GAIN show the new values and SWITCH_DONE is
set) and the stop goes on. A packet reset
clears every switch register with the rest. A new enable starts with no kept
boundary.

Resets
------

A packet reset clears the buffer, every stream, all registers and counters.
While it is asserted, ``macN_tready_o`` and ``pready_o`` are low. The radio
side sees the packet reset through a synchronizer and drops every
``duc_valid_o`` strobe within four radio cycles. After the reset every stream
is stopped.

A radio reset clears the time base, the sample FIFOs and the resampler and
aligner. ``duc_valid_o`` is low while it is asserted. The packet side sees it
through a synchronizer, stops every running stream, frees their cells and sets
the radio-reset interrupt status. ``STATUS.BUSY`` is set and enables are
refused from the fourth packet cycle after ``rst_radio_ni`` falls, while the
radio side is in reset and until every stream has stopped.
This holds also when the packet side is reset during a radio reset. Because
the packet side takes the radio side to be in reset until its synchronizer has
seen otherwise, ``STATUS.BUSY`` can read 1 in the first four packet cycles
after a packet reset alone.
A radio reset that is already asserted when the packet reset ends is not
reported, so a reset of both domains together raises no interrupt. Until the first pulse after the radio
reset the packet side keeps its last epoch. The packet side sends the current
``FRAME_PERIOD`` again when the radio side leaves reset, and any frame number
load that was pending is lost. A FRAME_LOAD write is refused from the
packet side's first sight of a radio reset until STATUS.BUSY clears, so a
load that is taken always reaches the radio side unless a later radio reset
meets it. A FRAME_PERIOD write in that time is taken unless STATUS.UPDATE
is set, and the radio side gets its value with the resend or after it. This resend also follows a packet reset and
power-up. It sets STATUS.UPDATE within 11 radio cycles plus 4 packet cycles
after the later reset ends (18 packet cycles at the nominal clocks).
Firmware that waits for STATUS to read 0 after that has neither write
refused.

Registers
---------

Registers are 32 bits wide at word addresses. A write whose ``pstrb_i`` is not
all ones, a write to a read-only register, and any access to an unmapped
address (including one with ``paddr_i[1:0]`` not zero) complete with PSLVERR
and change nothing (reads return 0). A refused write also changes nothing.
Reserved bits are ignored on write and read as 0. ``pready_o`` may be held low
for up to 8 cycles. ``pprot_i`` is ignored. An access whose setup cycle falls
inside a packet reset is answered once the reset has ended.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x42424A14
     - Bits 31:8 hold the block's letters BBJ in ASCII, bits 7:4 the major
       release and bits 3:0 the minor release (1.4 here)
   * - 0x0004
     - FRAME_PERIOD
     - RW
     - 4,915,200
     - Bits 23:0: P in radio cycles, applied at the next pulse. Refused while any stream is not stopped, while STATUS.UPDATE is set, or if below 1,024
   * - 0x0008
     - FRAME_LOAD
     - RW
     - 0
     - Bits 15:0: frame number given to the next pulse. Refused while any stream is not stopped, while STATUS.UPDATE or STATUS.BUSY is set, or while the packet side sees the radio side in reset
   * - 0x000C
     - FRAME_NOW
     - RO
     - 0xFFFF
     - Bits 15:0: frame number of the latest pulse seen by the packet side
   * - 0x0010
     - TOD_SEC_LO
     - RO
     - 0
     - ToD seconds 31:0 captured at the latest pulse
   * - 0x0014
     - TOD_SEC_HI
     - RO
     - 0
     - Bits 15:0: ToD seconds 47:32, from the same capture as the latest read of TOD_SEC_LO
   * - 0x0018
     - TOD_NSEC
     - RO
     - 0
     - ToD nanoseconds, from the same capture as the latest read of TOD_SEC_LO
   * - 0x001C
     - STATUS
     - RO
     - 0
     - Bit 0 BUSY (stopping after a radio reset), bit 1 UPDATE (a period or load is on its way to the radio side)
   * - 0x0020
     - FREE_CELLS
     - RO
     - 8,192
     - Bits 13:0: free cells
   * - 0x0024
     - HIGH_WATER
     - RW
     - 0
     - Bits 13:0: most cells in use since the last write. Any write sets it to the cells in use now
   * - 0x0028
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt status bits below, each set by its event and cleared by writing 1
   * - 0x002C
     - IRQ_ENABLE
     - RW
     - 0
     - Same bit layout. ``irq_o`` = OR of IRQ_STATUS AND IRQ_ENABLE
   * - 0x0030
     - STREAM_STOPPED
     - RO
     - 0xFF
     - Bit s is 1 when stream s is stopped. A stream counts as not stopped from the write that enables it until its stop has finished
   * - 0x0034
     - ECC_LOG
     - RW
     - 0
     - First uncorrectable word since the last clear (see Error log). Bits
       8:0 syndrome, 10:9 word, 22:11 row, 23 bank group, 31 VALID. Writing
       1 to bit 31 clears the log, and every other write changes nothing
   * - 0x0038
     - ECC_INJECT
     - RW
     - 0
     - Error injection (see Error injection). Bits 7:0 BIT_A, 15:8 BIT_B, 16
       DOUBLE (flip BIT_B as well), 18:17 WORD, 23:19 CELL, 24 PORT, 31 ARM
   * - 0x003C
     - ECC_STATUS
     - W1C
     - 0
     - Bit 0 INJECTED (the armed flip was made), bit 1 MISSED (the frame ended
       before the named cell). Each is sticky and cleared by writing 1
   * - 0x0040
     - REASSEMBLY
     - RW
     - 0
     - Bit 0 ENABLE: fragments are reassembled (see Fragment reassembly).
       Refused while any stream is not stopped
   * - 0x0044
     - REASSEMBLY_TIMEOUT
     - RW
     - 49,152
     - Bits 23:0: reassembly timeout in radio cycles. Refused if below 1,024.
       Applies to every entry from the cycle after the write

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - RADIO_RESET
     - The radio domain was reset
   * - 1
     - ALIGN_ERROR
     - Any stream counted an alignment error
   * - 2
     - ARM_MISSED
     - Any stream missed its arm frame
   * - 3
     - NO_CELL
     - A frame was dropped for lack of free cells
   * - 4
     - SATURATION
     - Any stream saturated a sample
   * - 5
     - LAST_GUARD
     - Any stream sent a last-guard zero
   * - 6
     - UNCORRECTABLE
     - A word read from the buffer had an uncorrectable error
   * - 7
     - CORRECTED
     - A word read from the buffer had a single-bit error, which was corrected
   * - 8
     - SWITCH_DONE
     - Any stream took an armed switch
   * - 9
     - REASSEMBLY_DROP
     - Any stream dropped a reassembly entry

Each status bit is set within 8 packet cycles of its event, and ``irq_o``
follows one packet cycle later when the bit is enabled. A frame's event is
the cycle in which its last beat is accepted, and RADIO_RESET's is the fall
of ``rst_radio_ni``. An event of the radio side is counted from the end of
its radio cycle, which is the strobe of the sample for SATURATION and
LAST_GUARD and the first strobe of the frame for ALIGN_ERROR. ARM_MISSED
comes at most 6 radio cycles after the enabling write completes, and
SWITCH_DONE follows the bound under Hitless switching.

Reading TOD_SEC_LO latches bits 47:32 of the seconds it returns and the
nanoseconds of the same capture, and TOD_SEC_HI and TOD_NSEC return the
latched values from then on. Software reads TOD_SEC_LO first, so the three
words stay consistent when a frame pulse falls between the reads. Until
TOD_SEC_LO has been read once after a packet reset, TOD_SEC_HI and TOD_NSEC
return the live values. This latch is separate from the latch of the
counters.

eAxC tables
~~~~~~~~~~~

Entry e of port p is at 0x0100 + 0x40 x p + 4 x e (RW, reset 0). Bits 15:0
hold the eAxC ID, bits 18:16 the stream and bit 31 marks the entry valid. A
change applies to frames whose header is parsed after the write.

Coefficient sets
~~~~~~~~~~~~~~~~

The tap count of set c is at 0x0200 + 4 x c (RW, bits 5:0, reset 0). Tap t of
set c is at 0x1000 + 0x100 x c + 4 x t (RW, bits 17:0, signed, reset 0) for t
from 0 to 47. A coefficient reads back as its 18 bits, not sign-extended. Both are refused while a stream that is not stopped uses the set, or
while a stream with an armed switch names the set in PENDING_CFG.

Stream registers
~~~~~~~~~~~~~~~~

Stream s has its registers at 0x0400 + 0x40 x s. Writes to offsets 0x00 to
0x14 are refused unless the stream is stopped. Writes to 0x20 and 0x24 are
refused while the stream's switch is armed, and writes to 0x28 follow the arm
checks under Hitless switching. A taken switch changes the rate, L, M,
coefficient set and phase fields of CFG and the whole of GAIN.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Description
   * - 0x00
     - CFG
     - 0x00000110
     - Bits 1:0 rate (0 122.88, 1 61.44, 2 30.72 Msps), 3:2 packing, 7:4 L, 11:8 M, 14:12 coefficient set, 21:16 K,
       26:24 phase φ
   * - 0x04
     - EARLY_LIMIT
     - 0
     - Bits 23:0, radio cycles
   * - 0x08
     - LATE_LIMIT
     - 0
     - Bits 23:0, radio cycles
   * - 0x0C
     - TIMING_ADVANCE
     - 0
     - Bits 23:0, radio cycles
   * - 0x10
     - ARM_FRAME
     - 0
     - Bits 15:0
   * - 0x14
     - GAIN
     - 0x20000
     - Bits 17:0, unsigned, 17 fraction bits
   * - 0x18
     - ENABLE
     - 0
     - Bit 0. Writing 1 enables after the checks above, writing 0 starts a stop
   * - 0x1C
     - STATUS
     - 0x1
     - Bit 0 STOPPED (RO), bit 1 ALIGN_ERROR, bit 2 ARM_MISSED, bit 3
       SWITCH_DONE and bit 4 SWITCH_CANCELLED (sticky, write 1 to clear)
   * - 0x20
     - PENDING_CFG
     - 0x00000110
     - Switch values, with the fields of CFG: bits 1:0 rate, 7:4 L, 11:8 M,
       14:12 coefficient set, 26:24 phase φ. Other bits are reserved
   * - 0x24
     - PENDING_GAIN
     - 0x20000
     - Bits 17:0, gain after the switch
   * - 0x28
     - SWITCH
     - 0
     - Bits 15:0 switch frame S, bit 31 ARM. Writing ARM set arms the switch
       after the arm checks. ARM reads 1 until the switch is taken or
       cancelled, and bits 15:0 read the frame of the latest arm

Counters
~~~~~~~~

Every counter is 48 bits wide, counts from 0 after a packet reset and wraps.
The low word is at the counter's address and the high word (bits 15:0) 4 bytes
above it. Reading the low word latches the high word of the same counter,
which the next read of that counter's high word returns. There is one latch,
so reading the high word of any other counter returns its live value. Counter
writes are refused.

Counter c of stream s is at 0x2000 + 0x100 x s + 8 x c.

.. list-table::
   :header-rows: 1

   * - c
     - Counts
   * - 0 to 6
     - Arrivals of the class with that code
   * - 7
     - Zero-filled samples
   * - 8
     - Messages discarded at playout as passed, or by a stop
   * - 9
     - Last-guard zeros
   * - 10
     - Saturated samples
   * - 11
     - Alignment errors
   * - 12
     - Samples zeroed by an uncorrectable word (ECC_ZEROED)
   * - 13
     - Messages reassembled (REASSEMBLED)
   * - 14
     - Fragments dropped alone (FRAGMENTS_DROPPED)
   * - 15
     - Reassembly entries dropped (ENTRIES_DROPPED)

Counter c of port p is at 0x2800 + 0x40 x p + 8 x c, where c is the parser
outcome code.

The buffer's words decoded with a corrected single-bit error are counted in
CORRECTED at 0x2900, and those with an uncorrectable error in UNCORRECTABLE
at 0x2908.

Requests that meet
------------------

* Messages are classed in the order in which their last beats are
  accepted, except that two on different ports within 4 packet cycles of
  each other may be classed in either order. A reassembled message is placed
  by the last beat of its completing fragment, but it waits for its joins, so
  its order against messages whose last beats come after that is not
  specified. The order decides which message anchors a stream. Two copies of
  one message, one on each port, give one on-time and one duplicate, and
  which copy is stored follows the same rule.
* A register write and a counter event in the same cycle never lose the event.
* An arrival whose last beat is accepted after the cycle in which ENABLE is
  cleared is classed disabled, or dropped if it is a fragment. One that ends
  up to 32 packet cycles before it may be classed either way, and a fragment
  that ends then may be dropped or taken.
* A fragment that completes an entry and the drop of that entry by timeout,
  by a stop or behind the newest sequence number never both happen. Either
  the message leaves complete or every fragment is freed with the entry.
* Class events are not reported in arrival order, even within one stream.
  Only the counter totals are specified.
* A coefficient or configuration write is either refused or complete before the
  enable that uses it.
* A write is checked against the registers as they stand before its last
  cycle, so a write in the cycle in which a switch is taken is checked as if
  the switch were still armed.
* A stop and a switch taken in the same cycle count as a taken switch
  followed by the stop.
