Troilite-LL interface specification
===================================

Troilite-LL terminates eight full-duplex paths of a memory-pooling fabric.
A path carries 400-byte flits in a 64x64 extended-Hamming product code
over four PAM4 lanes. The block decodes each block with a cheap hard decoder
and sends the few blocks it cannot clean to one of two shared soft decoders.
It then checks each flit, puts the flits of each bundle back in order and
switches them between four bundles. Lost flits are replayed on another path
of the same bundle, and idle paths are parked to save power.

This document says what is seen at the top's ports and registers. A verifier
should be able to write the reference model and the top-level tests from it
without opening the RTL. Where two requests meet on one address or resource,
the outcome is given, or the order is stated to be free.

Everything runs on one clock at 533 MHz (1.876 ns) with one synchronous,
active-low reset. All numbers below are in cycles of that clock unless a unit
is given.

Parameters
----------

The top (``tro_top``) takes the sizes below. Units take the same parameters,
so the layout and the formal proofs build reduced copies from the same RTL.
The shared constants in ``rtl/tro_defs.vh`` give the defaults.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 10 48

   * - Parameter
     - Default
     - Layout
     - Formal
     - Meaning
   * - ``PATHS``
     - 8
     - 2
     - 2
     - Paths, each one full-duplex slice
   * - ``BUNDLES``
     - 4
     - 1
     - 1
     - Bundles of one to four paths
   * - ``STORE_SLOTS``
     - 512
     - 64
     - 16
     - Flit store payload slots
   * - ``REORDER_WINDOW``
     - 256
     - 32
     - 4
     - Reorder window per bundle and VC (BSN window)
   * - ``REPLAY_ENTRIES``
     - 32
     - 8
     - 4
     - Replay data entries per path
   * - ``ESC_ENTRIES``
     - 4
     - 4
     - 4
     - Escalation queue entries
   * - ``SOFT_DECODERS``
     - 2
     - 1
     - 2
     - Shared soft decoders

The formal proofs run on the replay buffer and the flit store alone, with
replay and reorder at 4 entries. The escalation and soft decoder sizes do not
matter to them. The layout column
is the size that the layout build uses when the whole block is too large to
place at full size. Sequence number widths, the PSN window of 64 and the
field positions stay the same at all sizes.

Ports
-----

Ports are flat vectors. Path p uses slice p of each per-path port, for
example ``s_rx_data[512*p +: 512]`` and ``phy_pwr_req[p]``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 16 54

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_rx_valid``
     - in
     - 8
     - One bit per path, qualifies all four lanes of the beat
   * - ``s_rx_data``
     - in
     - 8 x 512
     - Received hard bits, lane l of path p in bits 128l to 128l+127 of the
       path's slice
   * - ``s_rx_rel``
     - in
     - 8 x 1536
     - 3-bit reliability of each received bit
   * - ``m_tx_valid``
     - out
     - 8
     - Transmit beat valid per path
   * - ``m_tx_ready``
     - in
     - 8
     - Transmit beat accepted by the PHY
   * - ``m_tx_data``
     - out
     - 8 x 512
     - Transmit beat, same lane layout as ``s_rx_data``
   * - ``phy_pwr_req``
     - out
     - 8
     - PHY power request per path
   * - ``phy_pwr_ack``
     - in
     - 8
     - PHY power acknowledgment per path
   * - ``s_apb_psel``
     - in
     - 1
     - APB3 select
   * - ``s_apb_penable``
     - in
     - 1
     - APB3 enable (access phase)
   * - ``s_apb_pwrite``
     - in
     - 1
     - Write when high
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid while ``s_apb_pready`` is high in the access phase
   * - ``s_apb_pready``
     - out
     - 1
     - Transfer done
   * - ``s_apb_pslverr``
     - out
     - 1
     - Transfer error, valid with ``s_apb_pready``
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

The receive ports have no ready signal. A beat with ``s_rx_valid`` high is
taken in the cycle it is presented, or ignored where this document says so.
A transmit beat moves when ``m_tx_valid`` and ``m_tx_ready`` are both high.
While ``m_tx_valid`` is high and ``m_tx_ready`` is low, ``m_tx_data`` holds
its value and ``m_tx_valid`` stays high. The one exception is the end of a
path's stream: in the cycle in which ``phy_pwr_req`` of the path falls (the
path goes DOWN or STANDBY), ``m_tx_valid`` falls with it whatever
``m_tx_ready`` is, and the beat that was offered is dropped. A parking path
sends only control flits by then, and a path that goes DOWN replays its open
flits elsewhere, so nothing is lost.

The APB slave inserts one wait state into every transfer. In the first
cycle of the access phase (``s_apb_psel`` and ``s_apb_penable`` high)
``s_apb_pready`` is low, and in the second it is high, so a transfer always
takes three cycles. The wait state gives the address decode and the read
multiplexer a cycle of their own at 533 MHz. A write takes effect at the clock
edge that ends the access phase, and a read returns the register value of the
first cycle of the access phase, which for counters and interrupt bits
includes the events of the cycle before it. All outputs of the block are
driven from registers.

Reset
-----

The block has one clock domain, so a reset of that domain is the global
reset. There are two partial resets on top of it, both started by the
protocol: the path restart and the bundle initialization.

Global reset
~~~~~~~~~~~~

While ``rst_n`` is low the block ignores ``s_rx_valid``, drives
``m_tx_valid``, ``phy_pwr_req``, ``s_apb_pready``, ``s_apb_pslverr`` and
``irq`` low, and ignores the APB inputs. All registers and valid bits take
their reset values. RAM contents are left as they were, and no RAM word is
read before it is written again.

``rst_n`` is sampled at the rising edge of ``clk``. The first cycle after
reset is the first cycle with ``rst_n`` high, and the inputs are taken from
that cycle on:

* an APB setup phase in that cycle is followed by an access phase that
  completes with ``s_apb_pready`` high in its second cycle, and a read sees
  the reset value,
* ``s_rx_valid`` is ignored, because all paths start unpowered,
* ``m_tx_valid`` stays low until a path is enabled and powered.

A path's receive adapter takes beats from the first cycle in which
``phy_pwr_req`` and ``phy_pwr_ack`` of the path are both high.

After reset all paths are DOWN with their enable bits clear, and all bundles
are requesting initialization. Software programs the path configuration, the
route table and the other settings, then sets the enable bits. A path whose
enable bit is set comes up through the power handshake, lane lock and the
restart exchange. A bundle carries data only after its initialization
exchange.

Path restart
~~~~~~~~~~~~

A path restart clears the path's receive adapter, its hard decoder pipeline,
its receive PSN window and its transmit PSN window. The restart exchange that
follows sets a new epoch. It keeps the path's replay data entries, which can
still hold flits that are being replayed on other paths of the bundle, and it
keeps the health figure. The restart happens when the path enters DOWN. While
the path is DOWN its receive adapter ignores ``s_rx_valid`` and its link
transmit drives ``m_tx_valid`` low, so no port of the path takes a transfer
while the logic behind it is cleared. A DOWN path's replay memory stays
readable, so other paths can replay from it.

Entering STANDBY clears the receive adapter and the decoder pipeline in the
same way. The windows are already empty by then, and a path that wakes from
STANDBY runs the same restart exchange as one that comes back from DOWN.

Bundle initialization
~~~~~~~~~~~~~~~~~~~~~

Initialization puts both ends of a bundle back in step after one end was
reset. It zeroes the bundle's BSNs, credits and reorder windows at both ends
and discards the flits that were held for the bundle. Exactly-once delivery
holds between two initializations of a bundle. The exchange is given in
`Bundle initialization exchange`_.

PHY lanes
---------

A path beat is 512 bits on four lanes. Lane l (0 to 3) is beat bits 128l to
128l+127, and ``s_rx_rel`` bits 3i to 3i+2 are the reliability of beat bit i.
Reliability 0 is the least reliable and 7 the most. The block expects the
PHY to make it from the received amplitude y of a bit sent as +1 or -1 as
r = min(7, floor(6·abs(y))), so a noiseless bit reads 6, and the hard bit is
1 when y is below zero. The decoders use only r and the hard bit, so any PHY
that keeps this order of reliabilities works, but the soft decoding accuracy
figures assume this map. It was chosen by a sweep of the quantiser step and
of the decoder's channel-value map on the reference model: steps from a
sixth to a fifth of the amplitude with the map 2r+1 gave the lowest frame
error rates, and the coarser quarter step lost about a factor of two.

The PHY delivers blocks at the line rate, one every 10.3 cycles on average,
and never two within 8 cycles. Over any run, the first beats of k+1
consecutive blocks of a path span at least 9k-8 cycles, so blocks can follow
every 8 cycles for at most nine blocks before the average rate takes over.
Link receive's two frame buffers rely on this bound (see its part of the unit
interfaces document).

Alignment markers
~~~~~~~~~~~~~~~~~

Each path's transmit stream is a repeating period of one marker beat and
then 1,024 data beats (128 blocks of 8 beats). In the marker beat lane l
carries the 128-bit pattern of the table below (``TRO_AM_LANE<l>`` in
``rtl/tro_defs.vh``), bit i of the pattern in lane bit i. The first beat that
a path sends after it is powered is a marker beat. Reliabilities of a marker
beat are ignored.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Lane
     - Marker pattern
   * - 0
     - ``0x11D827977F8E666740651D7C0AA8B9B9``
   * - 1
     - ``0xEE5112E0A98B4ABE0DEBCBA7329A6925``
   * - 2
     - ``0x6C4513C9919DDF130465BAF8F0B46AF1``
   * - 3
     - ``0xE78986CD17AA49859D0EB3CC57424E1F``

Lanes arrive word-aligned, so the receive adapter compares whole 128-bit lane
words. A lane word matches its lane's marker when at most 8 of its 128 bits
differ from ``TRO_AM_LANE<l>``. Lane l matches only its own pattern.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Rule
   * - Lane lock
     - A lane locks when two matching words arrive exactly 1,025 valid beats
       apart on that lane. After lock the lane expects a marker every 1,025
       valid beats.
   * - Path lock
     - The path locks when all four lanes are locked and the latest lane's
       marker is at most 16 valid beats behind the earliest. With a larger
       skew all four lanes drop lock and search again.
   * - First block
     - The first block handed on is the one that starts on the first data
       beat after the marker that completed the path lock. Blocks then follow
       back to back, 128 to a period.
   * - Missed marker
     - A locked lane whose word at an expected marker position does not
       match counts a miss. A match clears the count. The expected position
       keeps its place either way.
   * - Loss of lock
     - Three consecutive misses on any lane (``TRO_AM_LOSS_MISSES``) drop the
       path lock. The block being assembled is dropped and the path goes
       DOWN.

``s_rx_valid`` qualifies all four lanes together. A beat with
``s_rx_valid`` low does not exist for the adapter. It advances no lane, no
marker spacing and no block. Gaps can fall anywhere, inside a block, inside a
marker period or on the marker beat itself, and a block split by gaps is
decoded as if its beats had been back to back. The skew between lanes is
counted in valid beats, so a gap never changes it.

The path's own transmitter never leaves gaps between blocks while it is up
(see `Transmit fill`_), but the PHY can still hold ``m_tx_ready`` low on any
beat, for at most 48 cycles in a row, and the receive side must accept gaps
from any partner. A frame held by such a stall keeps the credit counts and
link-state word it was started with, so the timing rules count the stall as
part of the frame's flight (see `Timing rules`_).

Code block
----------

A flit frame of 3,200 bits travels as one 4,096-bit block, a 64x64 array of
rows and columns that are each a codeword of the (64,57) extended Hamming
code.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Block position
     - Content
   * - Rows 0 to 55, columns 0 to 56 (row r, column c)
     - Frame bit 57r + c
   * - Row 56, columns 0 to 7
     - Frame bits 3192 to 3199
   * - Row 56, columns 8 to 56
     - The 49 shortened bits, sent as zero
   * - Columns 57 to 62 of rows 0 to 56
     - Hamming parity of the row
   * - Column 63 of rows 0 to 56
     - Even parity of columns 0 to 62 of the row
   * - Rows 57 to 63
     - Column parity, computed down each of the 64 columns in the same
       way as the row parity along a row

Frame bit k thus sits at row k/57 (integer division) and column k mod 57.

The component code is the (63,57) Hamming code with generator
g(x) = x^6 + x + 1, extended by an overall parity bit. Position j (0 to 62)
of a codeword is the coefficient of x^(62-j). For information bits in
positions 0 to 56, positions 57 to 62 hold the remainder of m(x)·x^6 divided
by g(x), where m(x) has the information bits as the coefficients of x^56
down to x^0. This is what galois's systematic BCH encoder gives for
BCH(63,57) over GF(2^6) built on x^6 + x + 1. Position 63 makes the number of
ones in the 64 positions even. Along a column, position j is row j.

The syndrome of a 64-bit word is 7 bits: the 6-bit remainder s(x) of its
positions 0 to 62 divided by g(x), and the parity of all 64 positions. A
single error at position j (0 to 62) gives s(x) = x^(62-j) mod g(x), so
each nonzero remainder points at one position. A word is a codeword
when its 7-bit syndrome is zero.

Beat b (0 to 7) of a block carries rows 8b to 8b+7. Row r takes beat bits
64(r mod 8) to 64(r mod 8)+63, with column c at beat bit 64(r mod 8)+c. Lane
0 thus carries rows 8b and 8b+1, and lane 3 rows 8b+6 and 8b+7.

Inside the block the encoder and decoders pass the frame as eight frame beats
of 456 bits, the 57 information bits of each of eight rows. Frame beat b is
frame bits 456b to 456b+455, except frame beat 7, which holds only frame bits
3192 to 3199 in its lowest bits. This is an aid for reading the RTL and is
not seen at the ports.

The shortened bits are certain. Both decoders replace the received bits of
the 49 shortened positions with zero before they decode, whatever arrived on
the line, and the soft decoder gives them the largest channel value (see
`Fixed-point values`_).

Hard decoding
-------------

A block is first decoded on its hard bits. The hard decoder makes two
row-then-column passes, so it sweeps the rows, the columns, the rows again
and the columns again. Each sweep applies this rule to each row (or
column):

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Syndrome of the word
     - Action
   * - Zero
     - None
   * - Overall parity odd, remainder nonzero
     - Flip the one position the remainder points at
   * - Overall parity odd, remainder zero
     - Flip position 63
   * - Overall parity even, remainder nonzero
     - None (double error detected)

A flip that would land on a shortened position is not made, and the word is
left as it is. After the fourth sweep the residual check computes the 7-bit
syndrome of all 64 rows and all 64 columns. If all are zero the block passes
and its frame goes on to the flit check. Otherwise the block is escalated to
the soft decoders (see `Escalation`_). A block whose syndromes are all zero on
arrival is never changed, by this rule or by the soft decoder.

The number of flips made in the four sweeps, saturated at 255, is the block's
corrected bit count. It feeds the path's health figure and its counter.

Soft decoding
-------------

A soft decoder decodes the received block again from the line's hard bits and
reliabilities, which wait in the path's soft hold memory. It does not see the
hard decoder's corrections. The steps are Pyndiah's Chase-based turbo
decoding, taken step by step as listed in the turbo decoding reference (Jego
and Gross, "Turbo Decoding of Product Codes based on the Modified Adaptive
Belief Propagation Algorithm", ISIT 2007, section II.B). Their modified
adaptive belief propagation is not used. The arithmetic below is the bit-exact
definition that the fixed-point model and the RTL share.

Fixed-point values
~~~~~~~~~~~~~~~~~~

Soft values are signed integers. A positive value favours bit 0 and a negative
value favours bit 1. The hard decision of a value x is 1 when x < 0 and 0
otherwise, so zero decides 0. The sign d of a bit is +1 for 0 and -1 for 1.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Value
     - Range
     - Definition
   * - Channel value R
     - -15 to 15
     - Magnitude 2r+1 from the reliability r, sign d of the hard bit. The
       shortened positions hold R = +15.
   * - Extrinsic value W
     - -15 to 15
     - Written by each half-iteration, zero before the first. Held at zero
       in the shortened positions.
   * - Soft input R'
     - -15 to 15
     - R' = sat(R + scale(alpha, W))
   * - Metric
     - 0 to 960
     - Sum of abs(R') over the positions where a word differs from the hard
       decisions of R'

sat() clamps to -15..15, so -16 does not occur. LLRs are 5 bits and channel
magnitudes 4 bits. scale(a, W) is sign(W) · floor((a · abs(W) + 4) / 8) with a
in eighths, which rounds half away from zero.

The alpha and beta tables are Pyndiah's (R. Pyndiah, "Near-optimum decoding
of product codes: block turbo codes", IEEE Transactions on Communications,
vol. 46, no. 8, 1998), quantized to eighths of the signal amplitude, which is
the unit of R.

Half-iteration h runs from 1 to 8. Odd half-iterations decode the 64 rows and
even ones the 64 columns.

.. list-table::
   :header-rows: 1
   :widths: 28 9 9 9 9 9 9 9 9

   * - Half-iteration h
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - alpha(h)
     - 0.2
     - 0.3
     - 0.5
     - 0.7
     - 0.9
     - 1.0
     - 1.0
     - 1.0
   * - alpha(h) in eighths
     - 2
     - 2
     - 4
     - 6
     - 7
     - 8
     - 8
     - 8
   * - beta(h)
     - 0.2
     - 0.4
     - 0.6
     - 0.8
     - 1.0
     - 1.0
     - 1.0
     - 1.0
   * - beta(h) in eighths
     - 2
     - 3
     - 5
     - 6
     - 8
     - 8
     - 8
     - 8

Half-iteration h writes W(h) using beta(h). Half-iteration h+1 reads
R' = sat(R + scale(alpha(h), W(h))), and half-iteration 1 reads R' = R.
alpha(8) is never applied because no half-iteration follows the eighth.

One row or column
~~~~~~~~~~~~~~~~~

Each SISO step takes the 64 values R' of one row (or column) and works as
follows.

1. Least reliable positions. Find the Lr = 4 positions with the smallest
   abs(R'), ordered p0 to p3 from least to more reliable. Equal magnitudes are
   ordered by position, lower first. Shortened positions never take part.
2. Test vectors. Y is the hard decision of R'. Test vector t (0 to 15) is Y
   with position p_i flipped for each bit i that is set in t. Test vector 0
   is Y itself.
3. Algebraic decoding. For each test vector compute the 6-bit remainder of
   positions 0 to 62. If it is nonzero, flip the position it points at. Then
   recompute position 63 as the even parity of positions 0 to 62. The result
   is candidate t, always a (64,57) codeword. A candidate with a one in a
   shortened position is discarded.
4. Metrics. The metric of candidate t is the sum of abs(R'_j) over the
   positions j where the candidate differs from Y.
5. Decided word. D is the surviving candidate with the smallest metric. On
   equal metrics the lower test vector number wins.
6. Concurrent words. For each position j, the concurrent word is the
   surviving candidate of smallest metric whose bit j differs from D's bit j.
7. Extrinsic information. With d_j the sign of D's bit j:

   * if position j has a concurrent word C,
     W_j = sat(d_j · (metric(C) - metric(D)) - R'_j), computed at full width
     and then saturated,
   * otherwise W_j = d_j · beta(h). As in Pyndiah's paper, beta is the
     extrinsic value itself here, not a reliability from which R' is
     subtracted.

   W_j of a shortened position is written as zero.

If no candidate survives step 3, which can only happen in row 56 or in a
column that crosses the shortened bits, D is Y and all W_j of that word are
zero.

Schedule, early stop and output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the first half-iteration the decoder checks the 7-bit syndromes of the
received hard bits (shortened bits zero). If all 128 are zero it outputs the
block unchanged. The hard decoder does not escalate such a block, but the rule
keeps a clean block from being altered.

After half-iteration h the decided words of its 64 rows (or columns) form the
64x64 hard decision matrix. If all rows and columns of that matrix have zero
syndromes, the decoder stops and the block succeeds. If the syndromes are
not all zero after half-iteration 8 (four global iterations), the block fails
and is dropped.

On success the output frame is the hard decision matrix's information part,
rows 0 to 56 and columns 0 to 56 in the frame order of `Code block`_. The
shortened positions are always zero (their R' is +15, the largest LLR). The
frame then goes through the soft flit check like any other frame.

Each decoder takes 8 cycles to load a block, at most 32 cycles for each
half-iteration and 8 cycles to unload, so a block occupies a decoder for at
most 272 cycles (256 for the eight half-iterations). Early stop frees the
decoder sooner.

Escalation
----------

A block that fails its residual check asks the escalation queue for an entry.
The queue has 4 entries (``ESC_ENTRIES``) shared by all paths. Requests of
several paths in one cycle are served round robin. A request that finds all
entries taken is refused at once, and the block counts as an overflow. The
line is not held back.

A granted block is copied from its path's soft hold memory into the entry,
using the free cycles of the hold bank. New blocks always win the hold
memory, so a copy that cannot finish before its hold slot is written again is
abandoned, and the block counts as an overflow. A path restart abandons every
escalation of the path whose copy has not finished, whether it still waits
for the queue or is being copied, and each of these blocks counts as an
overflow too. A block whose copy has finished goes on to its soft result.
The queue copies one block at a time, in the order of the grants.

Of the escalations that arrive in one cycle, the first two in the round robin
are sure to reach a decoder at the PHY's fastest sustained rate, a block every
9 cycles on every path, and only the first at the line rate. Both counts hold
when the escalations find free entries and no other copy in progress. The
line rate is the harder case. It lets a path's blocks follow 8 cycles apart,
which shortens the hold time of the second copy, and it can place idle cycles
where they slow the first copy. Later escalations of the cycle reach a decoder
only when the line leaves them enough hold time.

The queue hands its entries to the soft decoders oldest first. A soft decoder
result goes through the soft flit check, which writes the flit store directly
and tells the path's link receive in one cycle. An escalation ends once, with
a result, a refusal, an abandoned copy or a soft failure, and each of these
ends the block's pending state.

Flit frame
----------

The frame is 3,200 bits: a 64-bit header, a 3,072-bit payload of six 512-bit
slots, a 32-bit link-state word and a 32-bit CRC. Field names below are the
suffixes of the ``TRO_HDR_*``, ``TRO_LS_*`` and ``TRO_CTL_*`` macros in
``rtl/tro_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Frame bits
     - Part
     - Content
   * - 0 to 63
     - Header
     - See `Header`_
   * - 64 + 512s to 575 + 512s
     - Slot s (0 to 5)
     - Payload of a data flit, or the control content
   * - 3136 to 3167
     - Link-state word
     - See `Link-state word`_
   * - 3168 to 3199
     - CRC
     - See `Byte order and CRC`_

Byte order and CRC
~~~~~~~~~~~~~~~~~~

Frame byte j (0 to 399) is frame bits 8j to 8j+7, and frame bit 8j+i is bit i
of byte j. The CRC is the CRC-32 of bytes 0 to 395 exactly as zlib's
``crc32`` computes it, stored little-endian in bytes 396 to 399, so CRC bit i
is frame bit 3168+i. A receiver may instead run ``crc32`` over all 400 bytes
and compare with the residue 0x2144DF1C (``TRO_CRC_RESIDUE``). Both checks
accept the same frames.

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``KIND``
     - 1:0
     - 0 data flit, 1 control flit. Values 2 and 3 are not sent.
   * - ``EPOCH``
     - 2
     - Transmit epoch of the sending path
   * - ``PSN``
     - 9:3
     - PSN of a data flit, or the next PSN the path will use in a control
       flit
   * - ``BSN``
     - 19:10
     - BSN of a data flit on its bundle and VC, zero in a control flit
   * - ``VC``
     - 20
     - 0 request, 1 response, zero in a control flit
   * - ``DEST``
     - 24:21
     - Destination node, zero in a control flit
   * - ``ACK_PATH``
     - 26:25
     - Bundle position of the path that the ACK record describes
   * - ``ACK_EPOCH``
     - 27
     - That path's epoch as the receiver sees it
   * - ``ACK_BASE``
     - 34:28
     - Oldest PSN not received on that path
   * - ``ACK_NAK``
     - 35
     - Loss of ``ACK_BASE`` confirmed
   * - ``ACK_CHUNK``
     - 38:36
     - Which eight PSNs of the window ``ACK_MAP`` covers
   * - ``ACK_MAP``
     - 46:39
     - Bit i set when PSN ``ACK_BASE`` + 8·``ACK_CHUNK`` + i has been
       received
   * - ``CREDIT_VC``
     - 47
     - VC of the credit count
   * - ``CREDIT_COUNT``
     - 57:48
     - Cumulative credits granted to the partner for that VC of this bundle
   * - ``RX_HEALTH``
     - 61:58
     - Bit p set when the sender sees its receive direction on the bundle's
       position p as degraded
   * - ``RESERVED``
     - 63:62
     - Sent as zero, ignored

For example, a data flit with epoch 1, PSN 5, BSN 700, VC 1 and destination 9,
which carries the record of position 2 (epoch 0, base 120, no NAK, chunk 3,
map 0x81), request credits 1,000 and receive health 0b0100, has the header
0x13E840B7853AF02C, sent as bytes 2C F0 3A 85 B7 40 E8 13.

A flit, data or control, carries one ACK record and one credit count in
its header. A path alternates ``CREDIT_VC`` between 0 and 1 from one flit to
the next. Which record a header carries, and which chunk, is free, as long as
the record is the current one for that position when the flit is built.
When no position of the bundle has a record, the header carries the path's
own position with ``ACK_BASE``, ``ACK_NAK`` and ``ACK_MAP`` zero.

Link-state word
~~~~~~~~~~~~~~~

The link-state word tells the partner how the sender sees each path of the
bundle. Bundle position p (0 to 3) owns the 4-bit group at word bits 4p to
4p+3.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Word bits
     - Meaning
   * - ``PARK``
     - 4p
     - The sender intends to park position p
   * - ``TX_STATE``
     - 4p+2 : 4p+1
     - Transmit state of position p at the sender: 0 DOWN, 1 UP,
       2 DRAINING, 3 DRAINED
   * - ``RESTART``
     - 4p+3
     - Position p is in its restart exchange at the sender
   * - ``COUNTER``
     - 23:16
     - Change counter, incremented by one (modulo 256) each time any other
       field of the word changes
   * - ``PSN_LOW``
     - 30:24
     - ``PSN_LOW`` of the path that carries this flit at the sender
       (Replay buffer)
   * - ``INIT``
     - 31
     - The sender is initializing the bundle

``PSN_LOW`` can change from flit to flit and does not bump the counter. A
position whose path is not configured at the sender shows DOWN.

For example, position 0 up, position 1 draining with park intent, counter 5
and PSN_LOW 17 give the word 0x11050052.

Control flits
~~~~~~~~~~~~~

A control flit uses no PSN and no BSN, and carries no payload. Its slots hold
the bundle's four ACK records with full maps, and an info word. Offsets are
counted from the first payload bit (frame bit 64). Bits not listed are
zero.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Field
     - Payload offset
     - Meaning
   * - ``REC_VALID``
     - 128p
     - Record for position p present
   * - ``REC_EPOCH``
     - 128p + 1
     - Epoch of position p as the receiver sees it
   * - ``REC_BASE``
     - 128p + 8 : 128p + 2
     - Oldest PSN not received
   * - ``REC_NAK``
     - 128p + 9
     - Loss of the base confirmed
   * - ``REC_MAP``
     - 128p + 73 : 128p + 10
     - Bit i set when PSN base + i has been received
   * - ``CREDIT_REQ``
     - 512 + 9 : 512
     - Cumulative credits for the request VC
   * - ``CREDIT_RSP``
     - 512 + 25 : 512 + 16
     - Cumulative credits for the response VC
   * - ``NEXT_PSN``
     - 512 + 38 : 512 + 32
     - Next PSN of the sending path
   * - ``BUNDLE``
     - 512 + 41 : 512 + 40
     - Bundle of the sending path
   * - ``POSITION``
     - 512 + 43 : 512 + 42
     - Bundle position of the sending path
   * - ``RESTART_REQ``
     - 512 + 44
     - Restart exchange request on this path
   * - ``RESTART_ACK``
     - 512 + 45
     - Restart request of the partner accepted on this path, for the epoch
       in the record of the path's position
   * - ``INIT_REQ``
     - 512 + 46
     - Bundle initialization request
   * - ``INIT_ACK``
     - 512 + 47
     - Partner's initialization request accepted and done
   * - ``EPOCH``
     - 512 + 48
     - Transmit epoch of the sending path, equal to the header's

A position whose path at the receiver is DOWN or STANDBY, or has not
accepted a restart request of the partner since it last left DOWN or STANDBY,
has ``REC_VALID`` zero and the rest of its record zero. A parked path thus
sends no record, and one that wakes sends none until it accepts the partner's
new request. From the accept on, the record carries the accepted epoch, so it also
tells the partner which request a ``RESTART_ACK`` answers. Bit 0 of a map is
always zero, since the base is by definition not received.

Link protocol
-------------

Each bundle has one to four paths, and each path has a fixed position (0 to
3) in its bundle, set by software. Both ends must give a path the same bundle
and position. Paths are full duplex, and the two directions of a path keep
separate sequence state.

Sequence numbers
~~~~~~~~~~~~~~~~

A data flit gets a 7-bit path sequence number (PSN) from the path it is
sent on, and a 10-bit bundle sequence number (BSN) from its bundle and VC.
The PSN finds losses on one path. The BSN puts flits from the paths of a
bundle back in order and finds duplicates. A replay gets a new PSN on the
path it goes out on, and keeps its BSN.

Sequence comparisons are modular. For an n-bit number, let D = (a - b) mod 2^n.
Then a is newer than b when D lies in 1 to 2^(n-1) - 1, and older otherwise,
unless D is zero. The wrap-aware maximum of a and b is a when a is newer, and
b otherwise. ACK bases, credit counts and link-state counters are merged
this way, because a value can arrive late on another path. A ``PSN_LOW`` is
compared with the receive window's base instead (see `Receive window and ACK
records`_).

Which flits update what
~~~~~~~~~~~~~~~~~~~~~~~

A flit is taken only when it passes the CRC and its ``KIND`` is 0 or 1. What
it updates then depends on how it was decoded.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Content
     - Hard-decoded flit
     - Soft-decoded data flit
     - Soft-decoded control flit
   * - Payload to the flit store
     - Yes (data)
     - Yes
     - No
   * - PSN marks the path window
     - Yes (data, current epoch)
     - Yes, when its epoch is current
     - No
   * - ACK record, credit count, ``RX_HEALTH``, ``PSN_LOW``
     - Yes, when its epoch is current
     - Ignored
     - Ignored
   * - Link-state word
     - Yes
     - Ignored
     - Ignored
   * - Control content
     - Yes (control)
     - n/a
     - Ignored

A soft-decoded flit reaches link receive up to about 1,100 cycles after it was
sent. Its ACK record, credits and link-state word would win a wrap-aware
maximum wrongly, so they are dropped as if they had been lost on the line.

Receive window and ACK records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver keeps, for each path that is up, the path's receive epoch, a
base and a 64-entry map of received PSNs.

* A data flit whose epoch is the receive epoch marks its PSN received once the
  flit store has stored or discarded it. Its ``PSN_LOW`` is applied first, so
  that its own PSN is already inside the window when it is marked. A flit that the store drops as over
  credit is not marked. A PSN outside the 64 entries from the base is not
  marked, and its flit is still offered to the flit store. This happens to a
  soft result whose flit the sender has already replayed elsewhere.
* The base is the oldest PSN that has not been received. A ``PSN_LOW`` from
  1 to 63 ahead of the base moves the base up to it, and any other
  ``PSN_LOW`` is ignored. The map always covers the 64 PSNs from the base.
* The record of a path carries the receive epoch, the base, the map and the
  NAK bit. The NAK bit is set when a PSN newer than the base has been received,
  or the newest control flit on the path showed a next PSN newer than the base,
  and no block of the path is pending. A next PSN counts as newer only while
  (next PSN - base) mod 128 lies from 1 to 64, because a full window with a
  replay can put it exactly 64 ahead, and it stops counting once the base
  reaches it.
* The sender applies a record of its path only when the record's base lies
  from its ``PSN_LOW`` to its next PSN, both included, and then takes as
  acknowledged by the base only the PSNs from ``PSN_LOW`` up to the base. A
  record outside that range is stale and is ignored.

A block is pending from the cycle its residual check fails until link
receive gets the soft flit check's result for it, or the escalation ends
without one: the queue refused it, its copy was abandoned, or the soft
decoder failed. A path never leaves DOWN while any of its blocks is pending.
A path that is DOWN has no receive epoch, so a soft result that arrives for
it marks nothing and its flit only goes to the flit store, as a result from
an old epoch would.

A header carries one record and one chunk of eight map bits. A control flit
carries all four records with full maps. ACK records of any path can travel
on any path of the bundle, so losing the flit that carries one loses nothing.

Replay buffer
~~~~~~~~~~~~~

The sender keeps, for each path, 32 data entries (``REPLAY_ENTRIES``) and a
64-entry PSN window from its ``PSN_LOW``. A PSN entry is open from the time
its flit is sent until it is closed by an ACK, a NAK, a timeout or the path
going down.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Rule
   * - New flit on path p
     - Takes a free data entry of p and a PSN entry of p, and only when at
       least one more PSN entry of p stays free afterwards. That last entry
       is kept for replays.
   * - Replay on path q
     - Takes any free PSN entry of q, and no data entry. The PSN entry points
       at the original data entry and becomes the data's current
       transmission.
   * - Generation
     - Each data entry has a generation count. Each PSN entry copies the
       count of the data entry it points at. Freeing a data entry bumps its
       count.
   * - ACK
     - A record applies to path p only when its epoch is p's transmit epoch.
       PSN x is acknowledged when its map bit is set or x is older than the
       base. The PSN entry closes. When its generation matches, the data
       entry is freed.
   * - NAK
     - Acts on the PSN entry of the record's base. If the entry is open, its
       generation matches and it is the data's current transmission, the
       data entry is marked for replay. The PSN entry closes in any case.
   * - Timeout
     - A timer per path runs while a PSN entry of the path is open and
       starts again whenever ``PSN_LOW`` moves. On expiry each open entry of
       the path is handled as a NAK would handle it, and all of them close.
       That includes the entries of flits that the path's link transmit has
       taken and not yet started. Such a flit still goes out on its own path
       and can also be replayed on another, and the receiver discards the
       copy that arrives second as a duplicate.
   * - Path goes DOWN
     - Handled as a timeout, at once. The marks sit in the data entries, so
       they survive the path's restart.
   * - Several events in one cycle
     - All ACK records for one path that arrive in one cycle, its NAKs, its
       timer expiry and the path going DOWN are merged into one update. An
       entry acknowledged in that update is freed and not marked. NAK,
       timeout and DOWN on one entry mark it once.
   * - Reuse
     - A data entry freed in one cycle can be taken by a new flit from the
       next cycle on.
   * - ``PSN_LOW``
     - The oldest PSN that the sender still holds on the path: its oldest
       open PSN entry or the oldest flit taken for the path and not yet
       started on the line, whichever is older, or its next PSN when there
       is neither. A flit whose entry a timeout has closed thus keeps
       ``PSN_LOW`` at its PSN until it starts, so ``PSN_LOW`` never passes
       the PSN that a control flit names. It moves on as entries close and
       flits start, which lets the receiver move its base past a flit that
       was replayed elsewhere.

A data entry is freed only by an ACK with a matching generation. The one
exception is a bundle initialization or a bundle timeout, which discards the
bundle's flits and counts them. Payload stays in the RAM of the path that
first sent the flit, also while another path replays it.

A marked data entry is replayed ahead of any new flit. It goes on the usable
path of the bundle with the lowest health figure, other than the path of its
current transmission. An ACTIVE path wins over a DEGRADED one, and then the
lower figure H wins. The scheduler reads H from a register that the path
manager updates, so a choice may use a figure up to two cycles old. Ties go
round robin over the bundle's positions: among the tied paths, the first
position after the one that took the bundle's last replay wins. When the path of its
current transmission is the only usable one, the replay goes out on it. When
no path is usable, the entry waits. When the only other path is STANDBY, the
replay goes out on the original path if it is usable, and the standby path is
woken. A chosen path without a free PSN entry delays the replay until one
frees. A replay assigned to a path that goes DOWN in the same cycle is not
sent, and its data entry stays marked for the next choice.

Each path offers its marked data entries for replay one at a time, in round
robin over the entry numbers. The next offer is the first marked entry after
the entry offered last, counting upward and wrapping from the highest entry
to entry 0. After a reset entry 0 counts as the one offered last. An entry
that is marked again therefore waits behind every entry already marked, and
a marked entry is offered after at most ``REPLAY_ENTRIES`` - 1 (31) offers of
other entries have been taken, however often those are marked again. For
example, with entry 30 offered last and entries 2, 5 and 31 marked, the
offers go to 31, then 2. If the replay of 31 is NAKed while 2 is on offer,
31 is marked again and goes after 5.

Timeouts and received NAKs are counted on the path whose PSN entry timed out
or was NAKed, and a replay on the path that sends it.

Credits and BSNs
~~~~~~~~~~~~~~~~

Credits are cumulative 10-bit counts per bundle and VC, granted by the
receiving end. The sender keeps the wrap-aware maximum G of the counts it has
seen, the next BSN n and its oldest unacknowledged BSN u (the oldest BSN of
the bundle and VC that still holds a data entry, or n when none does). It may
send a new flit with BSN n only when n is older than G and (n - u) mod 1024
is below 512. A new flit uses one credit, and a replay uses none.

A count is merged into G only from a hard-decoded flit whose link-state word
counter is newer than or equal to the newest applied one, checked before the
word itself is applied, and never while the bundle is requesting. The
control flit with ``INIT_ACK`` that ends requesting loads G with its count.
A flit sent before the partner initialized the bundle thus cannot raise the
fresh count.

The receiving end grants a credit only against a free flit store slot. Each
bundle and VC has a reservation of at least one slot, the remaining slots are
shared, and no bundle and VC holds more than ``REORDER_WINDOW`` slots.
Shared slots follow demand. A bundle and VC gets one only while its credits
granted and not yet used by a stored flit are fewer than 16 plus the number
of its flits stored in the previous epoch of 128 cycles. The count of unused
credits takes a grant one cycle late, so one more shared credit can follow
the one that reaches the limit. A VC in use is thus lent about as many
credits as it stores in 128 cycles, which covers the credit loop. An
initialization of the bundle sets the limit back to 16 and starts the count
of stored flits again, so flits stored before it never raise the limit. The
store keeps ``PATHS`` + 1 slots (nine)
that are never granted, one per writer, so a streamed write always finds a
slot before its flit is classified. A slot is freed, and its credit returned by a higher count, when
the output's link transmit has read the flit, or when the flit is discarded
at release. A duplicate or over-credit flit frees its slot without a credit.

The number of unused credits that a partner can hold on one VC follows
from these rules. Let U be the store's count for a bundle and VC (credits
granted and not yet used by a stored flit), R its reservation (``RESERVE``)
and S the flits of that bundle and VC stored in one epoch.

* A reserved credit is granted only while the bundle and VC holds fewer than
  R slots, so it never lifts U above R.
* A shared credit is granted only while U is below 16 plus the S of the
  previous epoch. A bundle and VC gets at most one credit a cycle and the
  count sees it a cycle late, so U reaches at most 17 + S.
* S is bounded by the writers at the line rate. The first beats of 17
  consecutive blocks of a path span at least 136 cycles (see `PHY lanes`_),
  so their last beats span at least 135, and a block is decoded a fixed
  time after its last beat. At most 16 blocks of a path thus finish
  decoding in an epoch. Link receive holds at most two frames from before
  the epoch waiting for the store. Each soft decoder spends at least one
  32-cycle half-iteration on a block, so the two finish at most 8 blocks in
  an epoch, and at most one result of each waits for the soft flit check
  across the start of the epoch. A bundle of P paths therefore stores at
  most 18P + 10 flits of one VC in an epoch.

The partner's own count, G - n, is never above U, because U also counts
grants still on their way to the partner and flits still on their way to
the store. A partner thus holds at most max(R, 27 + 18P) unused credits on
one VC, that is 45 for a bundle of one path, 63 for two and 99 for four with
the default reservation of 16. The bound holds while the VC is busy and
after it falls idle. Credits are never taken back, so a partner keeps what
it was lent while busy, and for up to two epochs after its last flit the
store goes on lending against the flits stored while it was busy. Only a
VC that has carried nothing since its bundle was initialized holds at most
max(R, 17).

Flit store
~~~~~~~~~~

The flit store classifies each arriving data flit by
d = (BSN - head) mod 1024, where head is the next BSN to release on the
flit's bundle and VC.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - d
     - Outcome
   * - below ``REORDER_WINDOW`` (256), entry empty
     - Stored. Path ACK.
   * - below ``REORDER_WINDOW``, entry full
     - Duplicate, discarded, counted. Path ACK.
   * - ``REORDER_WINDOW`` to 511
     - Beyond the granted credit, dropped, counted, interrupt. No path ACK.
   * - 512 to 1023
     - Old duplicate, discarded, counted. Path ACK.

Flits are released strictly in BSN order per bundle and VC. The flit at the
head is released in the cycle after it is committed, while its last beats
may still be written, so the output can read it at once. Release looks up
``DEST`` in the route table. A flit whose route entry is not valid, or whose
output bundle has no enabled path, is discarded at release, counted and
raises an interrupt, and its credit is returned.

Order and exactly-once delivery hold per source bundle and VC for each
destination. Flits of different sources, or of different VCs, meet at an
output in any order.

Switch
~~~~~~

The switch grants one flit per cycle over all outputs. For each output it
serves responses first. While requests wait, they get at least one grant in
every eight for that output. Among sources with flits for one output and VC
the order is round robin, and a test must treat it as free. A grant gives the
flit the next BSN of the output bundle and VC. The flit keeps its ``DEST``,
``VC`` and payload. An output and VC with no credit, or with 512 BSNs
outstanding, gets no grant, and this never blocks the other VC.

Multipath scheduler
~~~~~~~~~~~~~~~~~~~

A path is usable when its state is ACTIVE or DEGRADED and its transmit state
is UP. A new flit can go on a usable path that has a free data entry and a
free PSN entry beyond the one kept for replays, and a replay on a usable path
with any free PSN entry. The scheduler puts each new flit of a bundle on a
usable path, in proportion to the path weights of the ``WEIGHTS`` register.
The exact order is free. Over 1,024 new flits of a
bundle whose usable set does not change, each path's share must be within 10%
of its weight share. With no path that can take it, the flit waits.

Transmit fill
~~~~~~~~~~~~~

Once a path is powered and its transmitter is on (see `Path states`_), it
sends a marker and then blocks back to back. At each block boundary it sends,
in this order of preference: a replay assigned to it, a new data flit, or a
control flit. ``m_tx_valid`` thus stays high from the first marker until the
path goes DOWN or STANDBY, and only ``m_tx_ready`` can stretch the stream. A
data flit that is ready waits at most for the rest of one control flit and a
marker beat, which the latency budget carries (see `Latency and
throughput`_).

Because every block time without a data flit carries a control flit, control
flits need no timer of their own, and a waiting data flit is never held back
for one. Under continuous data traffic the rotating map chunks cover the whole
window every eight flits and the credit field alternates between the VCs.
During a restart or initialization exchange a path sends only
control flits.

Link-state word and change counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each end keeps one link-state word per bundle and sends it in all flits on
the paths of the bundle, with the carrying path's ``PSN_LOW``. It bumps
``COUNTER`` by one whenever another field changes, and holds each value for
at least 16 cycles, merging changes that come sooner. Every field of the word,
``RESTART`` and ``INIT`` included, keeps each value for those 16 cycles too. With that rule a word
delayed by up to 112 cycles of skew between paths is still ordered correctly.

The receiver keeps the newest counter it has applied for the bundle.

* A word whose counter is newer than or equal to the newest is applied, and
  its counter becomes the newest. A counter c is newer than the newest n when
  (c - n) mod 256 is between 1 and 127. An equal counter normally repeats the
  word already applied, and applying it again changes nothing. A hard-decoded
  word is at most 112 cycles old and 256 counter values take at least 4,096
  cycles, so an equal counter on a different word can only mean that the
  sender has moved on by 256 values, and that word is the newer one.
* A word with ``RESTART`` set for the position of the path that carried it, or
  with ``INIT`` set, is applied whatever its counter, and its counter becomes
  the newest. This lets one end be reset alone.
* Any other word is ignored, except its ``PSN_LOW``, which is still applied
  to the carrying path's receive window.

Applying a word updates the partner's park intent, transmit state and restart
flag for all positions.

A receiver that missed 128 or more counter steps would take newer words as
older. That takes at least 128 x 16 - 112 = 1,936 cycles without an applied
word. While a path of the bundle is up, the receive silence rule (see `Going
down`_) takes it DOWN after at most ``SILENCE_LIMIT`` cycles without a
hard-decoded flit, and ``SILENCE_LIMIT`` cannot be set above 1,023. When no
path of the bundle is up, the next word applied comes from a restart exchange
and carries ``RESTART``, which is applied whatever its counter. So a receiver
never misses 128 steps.

Restart exchange
~~~~~~~~~~~~~~~~

A path restart sets the epoch and the PSNs of both directions. It runs when a
path wakes, both from DOWN and from STANDBY, on control flits of that path
only.

1. Once powered, each end sends control flits with ``RESTART_REQ`` set, its
   configured ``BUNDLE`` and ``POSITION``, and a new transmit epoch, which is
   its previous epoch inverted (the first exchange after reset uses 1). The
   link-state word shows ``RESTART`` for the path's position.
2. On a hard-decoded control flit of the path with ``RESTART_REQ`` set, an end
   compares ``BUNDLE`` and ``POSITION`` with its own configuration. On a
   mismatch the path goes DOWN, the mismatch is counted and raises an
   interrupt. On a match the end takes ``EPOCH`` as the receive epoch, clears
   the receive window with base 0, and sets ``RESTART_ACK`` in its control
   flits on the path. If the end had already accepted a request of the other
   epoch in this exchange, the partner has gone DOWN since and lost the
   end's epoch. The end then forgets the answer it has seen (step 3) and
   sets ``RESTART_REQ`` and the ``RESTART`` flag again, unless the same flit
   carries a new answer.
3. An end sees the partner's answer on a hard-decoded control flit of the
   path with ``RESTART_ACK`` set, whose record for the path's own position
   is present and carries the end's new transmit epoch. It then clears
   ``RESTART_REQ`` and the ``RESTART`` flag, but keeps sending
   ``RESTART_ACK`` while the partner shows ``RESTART``.
4. An end that has accepted the partner's request, has seen its answer,
   and then receives a flit on the path with ``RESTART`` clear for that
   position, finishes. The flit that carries the answer with ``RESTART``
   already clear finishes it by itself. Its transmit state becomes UP and
   its first data flit uses PSN 0.

A path that has finished and then receives, on that path, a link-state word
with ``RESTART`` set for its own position goes DOWN and starts again. Since
the partner clears the flag before the path finishes, such a word always
belongs to a new restart.

``RESTART_ACK`` carries no epoch of its own, and an end keeps sending it
while the partner shows ``RESTART``, which a partner that went DOWN and came
back shows again. A ``RESTART_ACK`` sent for the previous request can thus
reach the new exchange, and an end that took it would stop requesting before
the partner had taken the new epoch. The record of the path's position
tells the two apart, because it carries the epoch that the partner accepted
and the new epoch is the previous one inverted. A ``RESTART_ACK`` whose
record is missing or carries the other epoch is ignored, and the end goes on
requesting. The record follows the accept a cycle after ``RESTART_ACK``
does, so the first control flit after an accept can carry ``RESTART_ACK``
without it. That flit is ignored and the next one is taken.

For example, end A of a path went DOWN at cycle 1,000 while the partner,
end B, still answered A's request of epoch 0, with flights of 240 cycles,
``RESTART_HOLDOFF`` at 260, ``SILENCE_LIMIT`` at 1,023 and a PHY power-up
of 20 cycles. A is powered again by cycle 1,280 and locks from cycle 2,305
at the earliest, after two markers. B's silence timer last restarted at cycle 1,240 and takes its path
DOWN at 2,263, so the control flits that B sends from 2,065 to 2,263 reach
A in its new exchange of epoch 1. Each carries ``RESTART_ACK`` with the
record epoch 0 and is ignored. With the defaults (1,024 and 512) no such
flit reaches A at all.

Bundle initialization exchange
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bundle at each end is in one or more of three conditions: requesting,
answering, or running when it is neither.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Rule
   * - Global reset
     - All bundles are requesting, with BSNs, credits and reorder windows
       zero.
   * - Requesting
     - ``INIT`` is set in the bundle's link-state words and ``INIT_REQ`` in
       its control flits. Requesting ends when a control
       flit with ``INIT_ACK`` arrives on the bundle.
   * - ``INIT`` arrives, not answering, no guard, no block of the bundle
       pending
     - The end initializes the bundle: it zeroes the BSNs, credits and
       reorder windows, discards and counts the flits it holds for the
       bundle (in the store, in the output queues and in the replay data
       entries of the bundle's paths), and becomes answering.
   * - Answering
     - ``INIT_ACK`` is set in the control flits of the bundle. Answering
       ends when a hard-decoded flit of the bundle arrives with ``INIT``
       clear, or a hard-decoded data flit arrives whatever its ``INIT``, and
       a guard of 1,024 cycles starts. The partner sends data only once it
       has seen ``INIT_ACK``, but its word keeps ``INIT`` for the 16 cycles
       of the hold, so its first data flits can still show it. Answering
       also ends, without a guard, when every path of the bundle is DOWN.
   * - Guard
     - ``INIT`` words are ignored for the bundle. Words sent before the
       partner stopped requesting can still arrive on other paths, and must
       not start a second initialization.
   * - Data
     - Flows on the bundle only while it is running. An end sends no new
       data flit on a bundle that is requesting or answering, even with
       credits in hand, because a partner that has not yet seen
       ``INIT_ACK`` would discard the flit and acknowledge its PSN. A data flit that
       arrives while the bundle is not running is discarded and counted with
       the initialization discards. The flit that ends answering is applied
       first and then taken as data. A soft-decoded data flit is written to
       its store slot over several cycles. It is kept only if its bundle was
       running in every cycle from the one in which its slot is granted to
       the commit, with no initialization or bundle timeout in between.
       Otherwise it is discarded with its slot and counted with the
       initialization discards, since its BSN belongs to the bundle's
       previous numbering.

When an end initializes a bundle, and at a bundle timeout, it also closes
every open PSN entry of the bundle's paths, without replaying them, and
``PSN_LOW`` of each of those paths moves to its next PSN. The partner's
receive window then moves past the closed PSNs, as it does after a replay on
another path. The PSN numbering goes on, so no restart exchange is needed.

A flit for the bundle that a link transmit has already taken, and that has
not started on the line, is not sent. It is counted with the replay data
entries of its path, not with the flits in the store. Its store slot is
freed only by the read that the link transmit still makes, as for any other
flit, so a slot that the initialization frees is never read afterwards. For
example, a flit taken by path 1 two cycles before the initialization, whose
read is granted three cycles after it, is read from a slot that still holds
it, is not sent and is counted once, with the data entries. A data flit
whose first beat has started goes out whole.

The PSN that such a flit was given goes to the path's next data flit, and
``PSN_LOW`` and the next PSN move to it. A control flit thus always shows the
PSN of the path's next data flit, and every frame that starts after the
initialization, up to that data flit, shows ``PSN_LOW`` equal to its PSN. For
example, a control flit of path 0 shows next PSN 58 while flit 58 waits for
its payload. The initialization drops flit 58, and the next data flit of
path 0 carries PSN 58.

A partner that is really reset again keeps requesting until it is answered,
so the guard only delays a genuine second initialization. An ``INIT`` that
arrives while a block of the bundle is pending is ignored for the same
reason, because the block's late soft result carries a BSN of the old
numbering and would land in the fresh reorder window. A reset partner
takes every path of the bundle DOWN, so ending answering there lets its new
request be answered. After an end is
reset alone, its paths restart and the partner's paths see ``RESTART`` and
restart with them. The partner then initializes the bundle on the first
``INIT`` it receives.

Timing rules
~~~~~~~~~~~~

The link protocol relies on a few orderings in time that no sequence number
checks. Software must keep them when it changes the defaults.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Rule
     - Default
     - What breaks otherwise
   * - ``REPLAY_TIMEOUT`` exceeds the round trip plus the longest soft-decode
       hold, about 1,100 cycles
     - 1,200
     - A flit in flight or in the partner's soft decoder is replayed, and its
       pending NAK hold-back is bypassed
   * - ``RESTART_HOLDOFF`` exceeds the longest flight of a flit on any path
       of the bundle, about 240 cycles with skew, and the spread between
       the times the paths of a bundle go DOWN when the partner is reset
     - 1,024
     - A restarted path meets a flit or word from before its DOWN, which the
       one-bit epoch and the change counter cannot tell apart, or one path
       restarts before the last one goes DOWN, so ``INIT_ACK`` is never
       cleared
   * - The longest soft-decode hold is shorter than the time the bundle
       needs to send 512 BSNs, about 1,300 cycles on four paths
     - n/a
     - A late soft result is no longer classified as in the window or as an
       old duplicate
   * - A path whose replay timer keeps expiring goes DOWN, through
       ``DOWN_TIMEOUTS`` or the health figure
     - 4 timeouts
     - Once the sender's PSNs run 64 or more ahead of the receiver's base,
       the receive window never catches up and the path only times out
   * - A stall of ``m_tx_ready`` counts as part of its frame's flight. The
       flights of a bundle's paths, stalls included, differ by at most 112
       cycles, and the longest stays about 240 cycles. The PHY therefore
       holds ``m_tx_ready`` low for at most 48 cycles in a row, which leaves
       64 cycles for the skew of the lines
     - n/a
     - A link-state word arrives later than the change counter's ordering
       allows, and a stale park intent or transmit state is applied

Path states
-----------

The path manager keeps one state per path (``TRO_PSTATE_*``).

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 62

   * - State
     - Code
     - ``phy_pwr_req``
     - Meaning
   * - DOWN
     - 0
     - low
     - Not enabled, or restarting after a fault. Nothing is sent or
       received.
   * - WAKING
     - 1
     - high
     - Waiting for the power acknowledgment, lane lock and the restart
       exchange
   * - ACTIVE
     - 2
     - high
     - Carries new flits with the ACTIVE weight
   * - DEGRADED
     - 3
     - high
     - Carries new flits with the DEGRADED weight
   * - DRAINING
     - 4
     - high
     - Takes no new flits and empties, then parks by agreement or returns
   * - STANDBY
     - 5
     - low
     - Parked, clock-gated

The transmit state in the link-state word follows the path state: DOWN for
DOWN and WAKING, UP for ACTIVE and DEGRADED, DRAINING while draining, and
DRAINED once DRAINING has emptied and in STANDBY.

Health figure
~~~~~~~~~~~~~

Each path has a 16-bit health figure H, zero after reset. A higher figure is
a worse path. It is updated once for each block that the path's hard decoder
finishes::

    x = corrected + E * escalated + N * naks + T * timeouts
    H = min(65535, H - ((H + 2^S - 1) >> S) + x)

where corrected is the block's corrected bit count, escalated is 1 when the
block failed its residual check, naks is the number of times the path's NAK
bit went from clear to set at this end since the last update, as
``NAK_SENT`` counts them, timeouts is the number of replay
timer expiries of the path since the last update, and S, E, N and T come from
``HEALTH_CFG``. In steady state H is about 2^S times the mean of x. The decay
is rounded up, so blocks with x = 0 bring H down to zero. With S = 6, for
example, a figure of 63 falls by 1 a block and is zero after 63 clean blocks.
A path that receives no blocks keeps its figure.

Own view and partner view
~~~~~~~~~~~~~~~~~~~~~~~~~

Each path has an own-degraded flag. It is set when H stays above
``DEGRADE_ENTER`` for ``HEALTH_HOLD`` consecutive cycles, and cleared when H
stays below ``DEGRADE_LEAVE`` for that long. Entering DOWN sets it, so a path
that restarts comes back DEGRADED until its figure recovers. A path that
wakes from STANDBY keeps its flag. The end reports the flag of the path at
bundle position p in ``RX_HEALTH`` bit p of its headers.

The partner-degraded flag of a path is bit p of ``RX_HEALTH`` in the newest
hard-decoded header of the bundle. A usable path is DEGRADED when either flag
is set, and ACTIVE otherwise, so a noisy direction is weighted down at the end
that sends into it.

Going down
~~~~~~~~~~

A path goes DOWN at once from any other state when:

* its enable bit is cleared,
* it loses lock,
* it keeps lock but no block of the path passes the hard flit check for
  ``SILENCE_LIMIT`` consecutive cycles (receive silence, see below),
* its power acknowledgment times out,
* H exceeds ``HEALTH_DOWN`` while the path is ACTIVE, DEGRADED or
  DRAINING (H only falls as blocks arrive, so a path that restarts with a
  high figure is not sent back DOWN before it carries traffic),
* ``DOWN_TIMEOUTS`` consecutive replay timer expiries happen on it with no
  ACK for the path in between,
* the restart exchange finds a bundle or position mismatch,
* it is up and a link-state word on it shows ``RESTART`` for its position,
* it stays WAKING for ``WAKE_TIMEOUT`` cycles.

Every powered end sends blocks back to back, so a locked path whose line
carries no good block for a long time has a fault that lane lock does not
see (a partner that stopped sending but still drives markers, or a line so
noisy that every block escalates). The silence timer of a path runs from the
cycle it gains lock, restarts at every block of the path that passes the
hard-decoded flit check (data or control, CRC good, any epoch), and stops while
the path has no lock. When it reaches ``SILENCE_LIMIT`` the path goes DOWN and
its open entries are marked for replay, as for a lock loss. A soft-decoded
block does not restart the timer, because its link-state word is ignored.
Receive silence is counted in the path's ``DOWN`` counter and raises the
``PATH_DOWN`` interrupt like any other entry into DOWN.

Entering DOWN restarts the path and drops ``phy_pwr_req``. The path leaves
DOWN for WAKING when it is enabled, ``phy_pwr_ack`` is low, ``RESTART_HOLDOFF``
cycles have passed since it entered DOWN, and none of its blocks is pending.

Power handshake
~~~~~~~~~~~~~~~

``phy_pwr_req`` and ``phy_pwr_ack`` are a four-phase handshake. After
``phy_pwr_req`` rises, ``phy_pwr_ack`` must rise within ``POWER_TIMEOUT``
cycles, and after it falls the acknowledgment must fall within the same time.
A rise timeout takes the path DOWN. It is taken at most two cycles after
``POWER_TIMEOUT`` cycles have passed from the first cycle with
``phy_pwr_req`` high. A fall timeout is counted and raises the interrupt, and
the path waits for the acknowledgment to fall before it raises the request
again. The path is powered while both are high. Its receive
adapter then searches for lock, and its transmitter sends markers and blocks.
In all other cases the adapter ignores ``s_rx_valid`` and ``m_tx_valid`` is
low.

Load, parking and waking
~~~~~~~~~~~~~~~~~~~~~~~~

Each end counts, per bundle, the new data flits it sends in fixed windows of
1,024 cycles. The load is low when that count is below ``LOAD_LOW`` times the
number of usable paths, and high when it is above ``LOAD_HIGH`` times that
number. The ``LEADER`` register marks one end of each bundle as its leader,
and software must program it opposite at the two ends.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Step
     - Rule
   * - Leader parks
     - After ``PARK_HOLD`` consecutive low windows, with two or more usable
       paths and no path of the bundle DRAINING, the leader picks the usable
       path with the highest H (ties go to the lower position), shows
       ``PARK`` for it and moves it to DRAINING.
   * - Follower agrees
     - A follower that applies a word with ``PARK`` for a usable path, while
       its load is not high and the path is not its last usable one, shows
       ``PARK`` for it and moves it to DRAINING. Otherwise it keeps showing
       UP.
   * - Drained
     - A DRAINING path is drained when its PSN window is empty and none of
       its data entries is in use. Its transmit state becomes DRAINED. A
       path thus never parks while its replay buffer holds the only copy of
       a flit.
   * - Park
     - A drained path parks (STANDBY) when a word shows ``PARK`` and DRAINED
       for it and is applied with a counter newer than the newest counter at
       the moment the path became drained. The end that drains second may
       already have applied the partner's last such word, and the partner,
       once parked, sends no newer one. So a drained path also parks when the
       newest applied word still shows ``PARK`` and DRAINED for it after
       this end has itself shown ``PARK`` and DRAINED for 256 cycles, more
       than twice the age a word can reach.
   * - Cancel
     - A DRAINING path returns to ACTIVE or DEGRADED, clearing ``PARK``, when
       ``DRAIN_LIMIT`` cycles pass after it entered DRAINING without parking,
       when a wake condition holds, or when the partner, having shown
       ``PARK`` for it, shows ``PARK`` clear again.
   * - Wake
     - A STANDBY path goes to WAKING when an applied word shows ``PARK`` clear
       for it, or when this end wakes it. An end wakes one parked path of the
       bundle, the one with the lowest H, when the load is high or the
       bundle's output backlog exceeds ``BACKLOG_LIMIT`` flits. It wakes all
       parked paths of the bundle at once when the bundle's last usable path
       leaves ACTIVE or DEGRADED, and it wakes a parked path that a replay
       needs.
   * - Last path
     - The last usable path of a bundle is never moved to DRAINING.

Bundle timeout
~~~~~~~~~~~~~~

A bundle timer counts the cycles in which the bundle has no usable path and
no WAKING path. It pauses while a path is WAKING and clears when a path
becomes usable. When it reaches ``BUNDLE_TIMEOUT`` the end discards and
counts the flits queued for the bundle at the switch outputs and in its
replay data entries (their credits are returned), raises the interrupt, and
makes the bundle requesting, so the next path that comes up initializes it.
One cycle later the end also initializes the bundle on its own side, as a
global reset would: it zeroes the bundle's BSNs, credits and reorder windows
and discards the flits held in those windows, counted as initialization
discards. The partner zeroes its side when it answers the request, so both
ends start the bundle again from BSN 0.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - Residual syndrome after the hard passes
     - Escalated. Refused or abandoned when no entry or hold time is left
       or when its path restarts, counted as an overflow. The loss is then
       NAKed through the gap.
   * - Soft decoding ends with nonzero syndromes
     - Dropped, counted as a soft failure, NAKed through the gap
   * - CRC mismatch, or ``KIND`` 2 or 3, after either decoder
     - Whole flit dropped with its piggybacked fields, counted as a CRC
       error, NAKed through the gap
   * - Soft-decoded control flit
     - Discarded
   * - Hard-decoded flit of an old epoch
     - Offered to the flit store. Its link-state word is applied, and its
       PSN, ``PSN_LOW``, ACK record, credit count and ``RX_HEALTH`` are
       ignored.
   * - Duplicate BSN
     - Discarded, path ACK sent, counted
   * - Data flit beyond the granted credit
     - Dropped, no path ACK, counted, interrupt
   * - No valid route, or output bundle with no enabled path
     - Discarded at release, credit returned, counted, interrupt
   * - Bundle timeout
     - Queued flits discarded and counted, interrupt, bundle reinitialized
   * - Link-state word older than the newest applied
     - Ignored, except ``PSN_LOW``
   * - Bundle or position mismatch in the restart exchange
     - Path DOWN, counted, interrupt
   * - Lock loss, receive silence, power rise timeout, H over
       ``HEALTH_DOWN``, repeated timeouts, wake timeout
     - Path DOWN, open entries marked for replay, restart after the hold-off
   * - Power fall timeout
     - Counted, interrupt
   * - Partner initializes a bundle that holds flits
     - Held flits discarded and counted, interrupt
   * - Counter saturates
     - Stays at its maximum, interrupt
   * - APB access to an unmapped or unaligned address
     - ``s_apb_pslverr`` high, no register changes, read data zero
   * - APB write of an invalid value (see `Registers`_)
     - ``s_apb_pslverr`` high, no register changes

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Meeting
     - Outcome
   * - Several ACK records for one path, its NAKs, its timer expiry and the
       path going DOWN in one cycle, or a NAK and a timeout on one entry
     - One merged update, as the replay buffer rules give it (see `Replay
       buffer`_)
   * - Commit and release of one slot
     - Release follows commit by one cycle, and the output may read the slot
       while its last beats are written. A freed slot can be given to a new
       write from the next cycle.
   * - Several writers on one store group
     - A flit occupies one address across the six banks of a group, one beat
       per bank on consecutive cycles. Each group starts at most one transfer
       a cycle. Writes win a start over reads. Writers are served earliest
       deadline first, alternating between the two groups while both have
       free slots, and all in the other group when one is full. A request
       raised by seven cycles after the writer's grant G is granted by
       G + 9, and any other request within nine cycles of the cycle it is
       raised. Link receive holds two frames for that.
   * - Flit and its replay, or a soft result and its replay, in one store
       cycle
     - Order free. Exactly one copy is stored and the other is a duplicate.
   * - Two paths request the last escalation entry
     - Round robin. The loser is refused.
   * - Both soft decoders finish in one cycle
     - The soft flit check takes one result and the other waits. Order
       free.
   * - ACK frees a data entry while another path is reading it for a replay
     - The entry goes to no new flit until the read ends. The replay goes out
       whole and the flit store discards it as a duplicate.
   * - APB write and hardware update of one counter
     - The counter takes the written value plus that cycle's increment,
       saturated.
   * - APB write-one-to-clear and hardware set of one interrupt bit
     - The bit stays set.
   * - APB write and hardware update of one status field
     - Status fields are read-only, so the write is ignored.
   * - Credit count for one VC on several paths in one cycle
     - Wrap-aware maximum of all of them
   * - Link-state words on several paths in one cycle
     - Taken in path order, lowest path first, each against the newest
       counter left by the one before
   * - Replay and new flit for one path
     - Replay first
   * - Request and response flits for one output
     - Response first, requests get one grant in eight while they wait

Latency and throughput
----------------------

The fast path runs from the last beat of a block at ``s_rx`` to the first
beat of the same flit at ``m_tx``, with no contention and the output path up.
The requirement is 48 cycles. The pipeline must stay at or under 37 cycles,
because a flit can find a control flit just started on its output path and
wait up to 11 more cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Stage
     - Cycles
     - Sustained rate
   * - Receive adapter: input register, deskew, assembly
     - 3
     - one beat a cycle
   * - Hard decoder: end of row pass, second pass, final pass with residual
       check
     - 22
     - one block every 8 cycles
   * - Link receive: CRC end, commit of the streamed slot
     - 2
     - one block every 8 cycles
   * - Flit store: release
     - 1
     - nine writers and eight readers, one start per group a cycle
   * - Switch: output arbitration and BSN
     - 2
     - one grant a cycle (0.78 needed)
   * - Multipath scheduler: path choice
     - 1
     - one choice a cycle
   * - Link transmit: payload read, header, first rows
     - 4
     - one block every 8 cycles
   * - Encoder: row parity, lane striping, output register
     - 2
     - one beat a cycle
   * - Pipeline total
     - 37
     -
   * - Wait behind a control flit already on the wire
     - up to 11
     -

A path delivers a block every 10.3 cycles on average at line rate, and up to
one every 8 cycles in a burst. The two soft decoders together take one block
per 136 cycles, about one block in 100 at full load. Blocks beyond that are
refused and replayed.

Registers
---------

The register block is an APB3 slave with 12-bit byte addresses and 32-bit
registers on word addresses. ``sw/tro_regs.h`` gives the same map as C
macros. Every register of the map is built, and the units that drive its
status fields and counters are joined at the top.

Access rules
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Access
     - Rule
   * - RO
     - Read-only. A write is ignored and completes without error.
   * - RW
     - Read and write. Bits that no field names read as zero and ignore
       writes.
   * - W1C
     - A read returns the bits. Writing one clears a bit, writing zero leaves
       it.
   * - Counter
     - 32 bits, read and write, zero after reset. Hardware adds its events
       and saturates at 0xFFFFFFFF. A write loads the written value, plus any
       increment of the same cycle, saturated.

An access to an address that is not in the map, or with ``s_apb_paddr[1:0]``
not zero, completes with ``s_apb_pslverr`` high, changes nothing and reads
zero. A write that a register below refuses also completes with
``s_apb_pslverr`` high and changes nothing. A write takes effect from the
cycle after the access phase. Settings are read by the hardware continuously,
so a new threshold or table entry applies to the next decision that uses it.

Register map
~~~~~~~~~~~~

p is a path (0 to 7), b a bundle (0 to 3), v a VC (0 request, 1 response),
n a destination node (0 to 15) and d a soft decoder (0 or 1).

.. list-table::
   :header-rows: 1
   :widths: 18 22 10 16 12 22

   * - Address
     - Name
     - Access
     - Reset
     - RTL
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x54524C4C
     - built
     - Identification
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00000100
     - built
     - Version
   * - 0x008
     - ``SIZES``
     - RO
     - 0x00204248
     - built
     - Top parameters
   * - 0x00C
     - ``STORE_SIZES``
     - RO
     - 0x01000200
     - built
     - Flit store parameters
   * - 0x010
     - ``LEADER``
     - RW
     - 0x00000000
     - built
     - Leader end per bundle
   * - 0x014
     - ``IRQ_RAW``
     - RO
     - 0x00000000
     - built
     - Latched interrupt events
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - built
     - Interrupt enables
   * - 0x01C
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - built
     - Enabled interrupt events
   * - 0x020
     - ``ESC_STATUS``
     - RO
     - 0x00000000
     - built
     - Escalation queue occupancy
   * - 0x024
     - ``ESC_REFUSED``
     - Counter
     - 0x00000000
     - built
     - Escalations refused by a full queue
   * - 0x028 + 4d
     - ``SOFT_STATUS[d]``
     - RO
     - 0x00000000
     - built
     - Soft decoder state and last block
   * - 0x040 + 4p
     - ``PATH_CFG[p]``
     - RW
     - 0x00000000
     - built
     - Path enable, bundle and position
   * - 0x060 + 4p
     - ``PATH_STATUS[p]``
     - RO
     - 0x00000000
     - built
     - Path state, lock and health
   * - 0x080 + 4n
     - ``ROUTE[n]``
     - RW
     - 0x00000000
     - built
     - Output bundle of destination n
   * - 0x0C0 + 8b + 4v
     - ``RESERVE[b][v]``
     - RW
     - 0x00000010
     - built
     - Reserved flit store slots
   * - 0x0E0 + 4b
     - ``BUNDLE_STATUS[b]``
     - RO
     - 0x00000100
     - built
     - Bundle paths, initialization and load
   * - 0x100
     - ``HEALTH_CFG``
     - RW
     - 0x40201006
     - built
     - Health figure shift and weights
   * - 0x104
     - ``DEGRADE``
     - RW
     - 0x00200040
     - built
     - Own-degraded thresholds
   * - 0x108
     - ``HEALTH_DOWN``
     - RW
     - 0x00044000
     - built
     - Down threshold and timeout count
   * - 0x10C
     - ``HEALTH_HOLD``
     - RW
     - 0x00000400
     - built
     - Hold time of the degrade thresholds
   * - 0x110
     - ``LOAD``
     - RW
     - 0x00005028
     - built
     - Load thresholds
   * - 0x114
     - ``PARK_HOLD``
     - RW
     - 0x00000004
     - built
     - Low windows before parking
   * - 0x118
     - ``DRAIN_LIMIT``
     - RW
     - 0x00001000
     - built
     - Longest drain before cancel
   * - 0x11C
     - ``BACKLOG_LIMIT``
     - RW
     - 0x00000040
     - built
     - Backlog that wakes a path
   * - 0x120
     - ``WEIGHTS``
     - RW
     - 0x00000110
     - built
     - Scheduler weights
   * - 0x124
     - ``REPLAY_TIMEOUT``
     - RW
     - 0x000004B0
     - built
     - Replay timer
   * - 0x128
     - ``BUNDLE_TIMEOUT``
     - RW
     - 0x00010000
     - built
     - Bundle timer
   * - 0x12C
     - ``POWER_TIMEOUT``
     - RW
     - 0x00002000
     - built
     - PHY power handshake limit
   * - 0x130
     - ``WAKE_TIMEOUT``
     - RW
     - 0x00008000
     - built
     - Longest WAKING time
   * - 0x134
     - ``RESTART_HOLDOFF``
     - RW
     - 0x00000400
     - built
     - Time in DOWN before a restart
   * - 0x138
     - ``SILENCE_LIMIT``
     - RW
     - 0x00000200
     - built
     - Receive silence limit
   * - 0x200 + 0x40p + 4i
     - ``PATH_CNT[p][i]``
     - Counter
     - 0x00000000
     - built
     - Path counters, i from 0 to 14
   * - 0x400 + 0x20b + 4i
     - ``BUNDLE_CNT[b][i]``
     - Counter
     - 0x00000000
     - built
     - Bundle counters, i from 0 to 4
   * - 0x500 + 4p
     - ``PATH_QUEUE[p]``
     - RO
     - 0x00000000
     - built
     - Pending blocks and replay occupancy
   * - 0x540 + 8b + 4v
     - ``BACKLOG[b][v]``
     - RO
     - 0x00000000
     - built
     - Switch backlog per output bundle and VC
   * - 0x580 + 8p + 4i
     - ``RX_CNT[p][i]``
     - Counter
     - 0x00000000
     - built
     - Receive adapter counters, i 0 or 1

All other addresses are unmapped, including 0x23C + 0x40p, 0x414 to
0x41C + 0x20b, 0x030 to 0x03C and 0x13C.

Identification and sizes
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 22 12 44

   * - Register
     - Field
     - Bits
     - Content
   * - ``ID``
     - ``ID``
     - 31:0
     - 0x54524C4C, ASCII "TRLL"
   * - ``VERSION``
     - ``MAJOR``
     - 15:8
     - 1
   * - ``VERSION``
     - ``MINOR``
     - 7:0
     - 0
   * - ``SIZES``
     - ``PATHS``
     - 3:0
     - ``PATHS`` parameter
   * - ``SIZES``
     - ``BUNDLES``
     - 7:4
     - ``BUNDLES`` parameter
   * - ``SIZES``
     - ``SOFT_DECODERS``
     - 11:8
     - ``SOFT_DECODERS`` parameter
   * - ``SIZES``
     - ``ESC_ENTRIES``
     - 15:12
     - ``ESC_ENTRIES`` parameter
   * - ``SIZES``
     - ``REPLAY_ENTRIES``
     - 23:16
     - ``REPLAY_ENTRIES`` parameter
   * - ``STORE_SIZES``
     - ``STORE_SLOTS``
     - 15:0
     - ``STORE_SLOTS`` parameter
   * - ``STORE_SIZES``
     - ``REORDER_WINDOW``
     - 31:16
     - ``REORDER_WINDOW`` parameter

The reset values in the map are those of the default parameters.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 10 12 38

   * - Register
     - Field
     - Bits
     - Reset
     - Content
   * - ``LEADER``
     - ``LEADER``
     - 3:0
     - 0
     - Bit b set when this end leads bundle b
   * - ``PATH_CFG[p]``
     - ``ENABLE``
     - 0
     - 0
     - Path in use. Clearing it takes the path DOWN.
   * - ``PATH_CFG[p]``
     - ``BUNDLE``
     - 5:4
     - 0
     - Bundle of the path
   * - ``PATH_CFG[p]``
     - ``POSITION``
     - 9:8
     - 0
     - Position of the path in its bundle
   * - ``ROUTE[n]``
     - ``BUNDLE``
     - 1:0
     - 0
     - Output bundle for destination n
   * - ``ROUTE[n]``
     - ``VALID``
     - 8
     - 0
     - Entry valid
   * - ``RESERVE[b][v]``
     - ``SLOTS``
     - 8:0
     - 16
     - Flit store slots reserved for bundle b and VC v

``PATH_CFG`` refuses a write that changes ``BUNDLE`` or ``POSITION`` while the
path is not DOWN or has a pending block, and a write that would give two
enabled paths the same bundle and position. ``RESERVE`` refuses a value of
zero, a value above ``REORDER_WINDOW``, and a value that brings the sum of all
reservations above ``STORE_SLOTS`` - ``PATHS`` - 1. A route change applies to
flits released after the write.

Health and power settings
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 10 12 38

   * - Register
     - Field
     - Bits
     - Reset
     - Content
   * - ``HEALTH_CFG``
     - ``SHIFT``
     - 3:0
     - 6
     - S, the figure's time constant is 2^S blocks
   * - ``HEALTH_CFG``
     - ``ESC_WEIGHT``
     - 15:8
     - 16
     - E, added per escalated block
   * - ``HEALTH_CFG``
     - ``NAK_WEIGHT``
     - 23:16
     - 32
     - N, added per NAK set
   * - ``HEALTH_CFG``
     - ``TIMEOUT_WEIGHT``
     - 31:24
     - 64
     - T, added per replay timer expiry
   * - ``DEGRADE``
     - ``ENTER``
     - 15:0
     - 64
     - ``DEGRADE_ENTER``
   * - ``DEGRADE``
     - ``LEAVE``
     - 31:16
     - 32
     - ``DEGRADE_LEAVE``
   * - ``HEALTH_DOWN``
     - ``THRESHOLD``
     - 15:0
     - 16384
     - ``HEALTH_DOWN``
   * - ``HEALTH_DOWN``
     - ``TIMEOUTS``
     - 19:16
     - 4
     - ``DOWN_TIMEOUTS``
   * - ``HEALTH_HOLD``
     - ``CYCLES``
     - 19:0
     - 1,024
     - ``HEALTH_HOLD``
   * - ``LOAD``
     - ``LOW``
     - 7:0
     - 40
     - ``LOAD_LOW``, flits per usable path and window
   * - ``LOAD``
     - ``HIGH``
     - 15:8
     - 80
     - ``LOAD_HIGH``, flits per usable path and window
   * - ``PARK_HOLD``
     - ``WINDOWS``
     - 7:0
     - 4
     - ``PARK_HOLD``
   * - ``DRAIN_LIMIT``
     - ``CYCLES``
     - 19:0
     - 4,096
     - ``DRAIN_LIMIT``
   * - ``BACKLOG_LIMIT``
     - ``FLITS``
     - 9:0
     - 64
     - ``BACKLOG_LIMIT``, flits waiting in the switch for the bundle
   * - ``WEIGHTS``
     - ``ACTIVE``
     - 4:0
     - 16
     - Weight of an ACTIVE path
   * - ``WEIGHTS``
     - ``DEGRADED``
     - 12:8
     - 1
     - Weight of a DEGRADED path
   * - ``REPLAY_TIMEOUT``
     - ``CYCLES``
     - 15:0
     - 1,200
     - Replay timer, above the round trip plus the longest soft-decode hold
   * - ``BUNDLE_TIMEOUT``
     - ``CYCLES``
     - 23:0
     - 65,536
     - ``BUNDLE_TIMEOUT``
   * - ``POWER_TIMEOUT``
     - ``CYCLES``
     - 19:0
     - 8,192
     - ``POWER_TIMEOUT``
   * - ``WAKE_TIMEOUT``
     - ``CYCLES``
     - 19:0
     - 32,768
     - ``WAKE_TIMEOUT``
   * - ``RESTART_HOLDOFF``
     - ``CYCLES``
     - 19:0
     - 1,024
     - ``RESTART_HOLDOFF``
   * - ``SILENCE_LIMIT``
     - ``CYCLES``
     - 9:0
     - 512
     - ``SILENCE_LIMIT``, cycles without a hard-decoded block before a
       locked path goes DOWN


A write that sets any of these fields to zero is refused: ``ESC_WEIGHT``,
``NAK_WEIGHT``, ``TIMEOUT_WEIGHT``, both ``WEIGHTS`` fields, ``HEALTH_HOLD``,
``PARK_HOLD``, ``DRAIN_LIMIT``, ``REPLAY_TIMEOUT``, ``BUNDLE_TIMEOUT``,
``POWER_TIMEOUT``, ``WAKE_TIMEOUT``, ``RESTART_HOLDOFF`` and
``SILENCE_LIMIT``. Zero is accepted in ``HEALTH_DOWN.TIMEOUTS``, where it
turns the consecutive-timeout rule off. Expiries are still counted while it
is zero, so a value written later applies to the run of expiries since the
last ACK. With the default weights a DEGRADED path carries one seventeenth of
a two-path bundle's new flits, under the 10% that the bad-path requirement
asks.

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 46

   * - Register
     - Field
     - Bits
     - Content
   * - ``PATH_STATUS[p]``
     - ``STATE``
     - 2:0
     - Path state code
   * - ``PATH_STATUS[p]``
     - ``LOCK``
     - 3
     - Path lock
   * - ``PATH_STATUS[p]``
     - ``LANE_LOCK``
     - 7:4
     - Lock of each lane
   * - ``PATH_STATUS[p]``
     - ``TX_STATE``
     - 9:8
     - Own transmit state
   * - ``PATH_STATUS[p]``
     - ``PARTNER_TX_STATE``
     - 11:10
     - Partner's transmit state from the newest applied word
   * - ``PATH_STATUS[p]``
     - ``PARK``
     - 12
     - Own park intent
   * - ``PATH_STATUS[p]``
     - ``PARTNER_PARK``
     - 13
     - Partner's park intent
   * - ``PATH_STATUS[p]``
     - ``OWN_DEGRADED``
     - 14
     - Own-degraded flag
   * - ``PATH_STATUS[p]``
     - ``PARTNER_DEGRADED``
     - 15
     - Partner-degraded flag
   * - ``PATH_STATUS[p]``
     - ``HEALTH``
     - 31:16
     - Health figure H
   * - ``BUNDLE_STATUS[b]``
     - ``USABLE``
     - 3:0
     - Bit set for every usable position
   * - ``BUNDLE_STATUS[b]``
     - ``PARKED``
     - 7:4
     - Bit set for every STANDBY position
   * - ``BUNDLE_STATUS[b]``
     - ``REQUESTING``
     - 8
     - Initialization requested
   * - ``BUNDLE_STATUS[b]``
     - ``ANSWERING``
     - 9
     - Answering the partner's initialization
   * - ``BUNDLE_STATUS[b]``
     - ``LOAD``
     - 25:16
     - New flits sent in the last complete window

All bundles are requesting after reset, which gives ``BUNDLE_STATUS`` its
reset value of 0x00000100.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 46

   * - Register
     - Field
     - Bits
     - Content
   * - ``ESC_STATUS``
     - ``OCCUPANCY``
     - 2:0
     - Escalation queue entries that hold a block, from the grant of the copy to the end of the decoder load
   * - ``SOFT_STATUS[d]``
     - ``BUSY``
     - 0
     - The decoder holds a block, from its first load cycle to its last unload cycle
   * - ``SOFT_STATUS[d]``
     - ``HALF_ITERATIONS``
     - 7:4
     - Half-iterations run on the last block the decoder finished, 1 to 8, zero before the first
   * - ``PATH_QUEUE[p]``
     - ``PENDING``
     - 2:0
     - Blocks of the path in the escalation queue or a soft decoder
   * - ``PATH_QUEUE[p]``
     - ``REPLAY_DATA``
     - 13:8
     - Data entries of the path's replay buffer in use
   * - ``PATH_QUEUE[p]``
     - ``REPLAY_PSN``
     - 22:16
     - Open PSN entries of the path's replay buffer
   * - ``BACKLOG[b][v]``
     - ``FLITS``
     - 9:0
     - Flits released to output bundle b and VC v that the switch scheduler has not yet granted

Status registers are sampled. A read returns the value of the first cycle of
the access phase, so a test compares it with its own count only where the
count cannot change around that cycle, or allows for the events of the
cycles around it.


Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - i
     - Path counter
     - Counts
   * - 0
     - ``CORRECTED``
     - Sum of the corrected bit counts of the path's blocks
   * - 1
     - ``ESCALATED``
     - Blocks that failed the residual check
   * - 2
     - ``OVERFLOW``
     - Escalations refused by the queue or abandoned during the copy,
       including those that a restart of the path abandons
   * - 3
     - ``SOFT_OK``
     - Soft decodings that ended with zero syndromes
   * - 4
     - ``SOFT_FAIL``
     - Soft decodings that ended with nonzero syndromes
   * - 5
     - ``CRC_ERROR``
     - Frames dropped by either flit check, including bad ``KIND``
   * - 6
     - ``NAK_SENT``
     - Times the path's NAK bit went from clear to set at this end
   * - 7
     - ``NAK_RECEIVED``
     - NAKs that marked a data entry of the path for replay
   * - 8
     - ``REPLAY``
     - Replays sent on the path
   * - 9
     - ``TIMEOUT``
     - Replay timer expiries
   * - 10
     - ``DOWN``
     - Entries into DOWN
   * - 11
     - ``MISMATCH``
     - Restart exchanges refused for bundle or position
   * - 12
     - ``POWER_TIMEOUT``
     - Power handshake timeouts, rise or fall
   * - 13
     - ``FLIT_RX``
     - Data flits of the path stored by the flit store
   * - 14
     - ``FLIT_TX``
     - Data flits sent on the path, new and replayed

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - i
     - Bundle counter
     - Counts
   * - 0
     - ``DUPLICATE``
     - Duplicates discarded, both kinds
   * - 1
     - ``OVER_CREDIT``
     - Flits dropped beyond the granted credit
   * - 2
     - ``UNROUTED``
     - Flits from the bundle discarded at release
   * - 3
     - ``TIMEOUT_DISCARD``
     - Flits for the bundle discarded by the bundle timeout
   * - 4
     - ``INIT_DISCARD``
     - Flits discarded when the partner initialized the bundle

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - i
     - Receive adapter counter
     - Counts
   * - 0
     - ``DESKEW_ERROR``
     - Times all four lanes were locked but the latest lane's marker was more
       than 16 valid beats behind the earliest, so the lanes dropped lock
   * - 1
     - ``LOCK_LOSS``
     - Times the path lock was dropped after three consecutive missed markers

``ESC_REFUSED`` counts escalation requests of all paths that found every
queue entry taken. A copy abandoned after it was granted is not a refusal.
Both are counted in the path's ``OVERFLOW`` counter.

Every escalation ends once, so on every path ``ESCALATED`` equals the sum of
``SOFT_OK``, ``SOFT_FAIL`` and ``OVERFLOW`` whenever none of the path's blocks
is pending (``PATH_QUEUE.PENDING`` reads 0), as long as software has written
none of these counters and none has saturated.

A counter may see several events in one cycle (two store classifications, for
example) and adds all of them. ``CRC_ERROR`` and ``FLIT_RX`` of one path can
take an event from the path's own flit check and one from the soft decoders'
flit check in the same cycle.

``FLIT_TX`` counts a data flit when link transmit starts its frame, and
``REPLAY`` counts a replay when link transmit takes it, so both count a flit
that its path's DOWN cuts off, even before its first beat reaches
``m_tx_data``. Such a flit is replayed and counted again on the path that
sends it.

Interrupts
~~~~~~~~~~

``IRQ_RAW`` latches the events below, whatever ``IRQ_ENABLE`` holds.
``IRQ_STATUS`` reads ``IRQ_RAW`` and ``IRQ_ENABLE`` combined by AND, and a
write of one to an ``IRQ_STATUS`` bit clears that bit of ``IRQ_RAW``, enabled
or not. ``irq`` is high in the cycle after any ``IRQ_STATUS`` bit is set, and
low in the cycle after the last one clears.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Name
     - Set when
   * - 0
     - ``OVER_CREDIT``
     - A flit is dropped beyond the granted credit
   * - 1
     - ``UNROUTED``
     - A flit is discarded at release
   * - 2
     - ``BUNDLE_TIMEOUT``
     - A bundle times out, also when it has no flit to discard
   * - 3
     - ``PATH_DOWN``
     - A path enters DOWN from another state
   * - 4
     - ``MISMATCH``
     - A restart exchange finds a bundle or position mismatch
   * - 5
     - ``POWER_TIMEOUT``
     - A power handshake times out
   * - 6
     - ``INIT_DISCARD``
     - The partner's initialization discards held flits
   * - 7
     - ``SATURATED``
     - A counter's value becomes 0xFFFFFFFF from a lower one, by events or by
       a write. It is not raised again while the counter stays there.
