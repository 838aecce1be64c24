==========================================
Guwahati-SCL Polar Codec: Interface
==========================================

1. Overview
===========

Guwahati-SCL decodes and encodes the polar-coded control channels of 5G NR.
The host places job descriptors in four rings in system memory, the
demodulator streams LLRs into buffers that the block keeps in the same
memory, and the block writes one result record and one completion entry per
job. Every decode runs on one of two decoder cores and finishes on a cycle
that the block computes before it commits the job. A job that cannot meet
its deadline is rejected and never runs.

Two builds come from one RTL tree. They have the same ports and register
map and differ in the package values of the following table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Handset build
     - Small-cell build
   * - Decode job types
     - DCI (PDCCH), PBCH
     - UCI
   * - Encode job types
     - UCI
     - DCI, PBCH
   * - Largest decode mother code
     - 512
     - 1024
   * - Largest encode mother code
     - 1024
     - 512
   * - Decoder cores, list size limit, lanes per path
     - 2, 8, 64
     - 2, 8, 64
   * - Decoder CRC width
     - 24
     - 11

The block runs on one clock (``clk_i``, 384 MHz in the reference flow) and
one asynchronous active-low reset (``rst_ni``).

2. Ports
========

2.1 Port list
-------------

The top level is ``gw_top``. All ports are synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_axil_*``
     - sub
     - 32 data, 12 address
     - AXI4-Lite register port (AW, W, B, AR, R channels with PROT)
   * - ``m_axi_*``
     - man
     - 128 data, 32 address, 4 ID
     - AXI4 memory port (AW, W, B, AR, R channels; LEN, SIZE, BURST)
   * - ``s_axis_tdata_i``
     - in
     - 64
     - Eight signed 8-bit LLRs, LLR 0 in bits 7:0
   * - ``s_axis_tuser_i``
     - in
     - 4
     - LLR tag of the beat
   * - ``s_axis_tlast_i``, ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, in, out
     - 1 each
     - Segment end and handshake
   * - ``slot_strobe_i``
     - in
     - 1
     - One-cycle pulse at every slot boundary
   * - ``cycle_count_i``
     - in
     - 32
     - Free-running cycle count, incremented by one every clock cycle
   * - ``irq_o``
     - out
     - 1
     - Level interrupt

2.2 Memory port
---------------

The memory port issues INCR bursts of 16-byte beats (AxSIZE 4) that never
cross a 4 KB boundary. Each requester inside the block uses a fixed ID, given
in the following table. Several reads can be outstanding on one ID, and their
data returns in order as AXI requires. A requester never has more than one
write burst in progress.

.. list-table::
   :header-rows: 1

   * - ID
     - Requester
     - Channels
   * - 0
     - Descriptor fetch
     - read
   * - 1
     - LLR intake
     - read (accumulate mode) and write
   * - 2
     - Rate recovery
     - read
   * - 3
     - Encoder
     - read (payload) and write (coded bits)
   * - 4
     - Result writer
     - write

Requests are granted per channel in round-robin order. Once a write burst
is granted on AW, its W beats follow without beats of any other burst.
A response of SLVERR or DECERR is a memory error for the requester that
issued the burst (section 8).

2.3 LLR stream
--------------

Each beat carries eight LLRs and the 4-bit tag in TUSER. TLAST marks the last
beat of a segment. All beats of a segment carry the same tag. A segment of a
tag of length E LLRs has ceil(E / 8) beats, and the unused LLRs of the last
beat are ignored. The stream is held (TREADY low) at the first beat of a
segment while the tag is not ready to take it (section 6).

2.4 Slot timer
--------------

``cycle_count_i`` is the time base for deadlines and finish cycles. All
comparisons are modulo 2^32: time a is later than time b when
(a - b) mod 2^32 is between 1 and 2^31 - 1. A deadline must lie less than
2^30 cycles after the cycle at which its descriptor enters the pending pool.
The slot strobe advances the slot counter register and flushes interrupt
coalescing (section 7.3).

3. Decoding rules
=================

The decoder follows these rules bit for bit. The reference model and the
RTL implement them alike, so a decode gives the same decisions, metrics and
cycle count in both.

3.1 Code construction
---------------------

The code parameters follow 3GPP TS 38.212, sections 5.3.1, 5.4.1 and
6.3.1, with the reliability sequence, the sub-block interleaver pattern, the
input interleaver pattern and the CRC polynomials of that specification. The
job type fixes the link direction.

.. list-table::
   :header-rows: 1

   * - Job type
     - A (payload bits)
     - CRC
     - Input interleaver
     - n_max
     - Channel interleaver
   * - DCI
     - 12 to 140
     - CRC-24C, 24 leading ones, last 16 bits XOR RNTI
     - yes
     - 9
     - no
   * - PBCH
     - 32 (E = 864)
     - CRC-24C
     - yes
     - 9
     - no
   * - UCI
     - 12 to 1706
     - CRC-6 for A up to 19, CRC-11 from A = 20
     - no
     - 10
     - yes

UCI payloads with A of at least 1013, or with A of at least 360 and E of at
least 1088, are split into two segments of ceil(A / 2) bits each with
E_r = floor(E / 2), and a leading zero filler bit in the first segment when A
is odd. K is the segment payload plus the CRC length. UCI payloads of 12 to
19 bits carry three parity-check (PC) bits, one of them placed by row weight
when E - K + 3 > 192.

N follows TS 38.212 section 5.3.1.2 with n_min = 5. Repetition is used when
E >= N, puncturing when E < N and 16 K <= 7 E, and shortening otherwise. The
pre-frozen positions for puncturing and shortening follow section 5.4.1.1.

The function ``code_params`` of ``gw_pkg`` holds these derivations for the
RTL. A field out of the ranges above gives status INVALID.

3.2 Fixed point
---------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Range
   * - LLR in memory and on the stream
     - 8 bits signed
     - -128 to 127
   * - Channel LLR after recovery
     - 6 bits signed
     - -31 to 31
   * - Internal LLR (stages below N)
     - 8 bits signed
     - -127 to 127
   * - Path metric
     - 12 bits unsigned
     - 0 to 4095
   * - Absolute path metric in the result
     - 20 bits unsigned
     - 0 to 1048575

Every addition saturates to its range. A channel LLR is the memory LLR
shifted right arithmetically by the descriptor's LLR shift (0 to 7) and then
saturated to -31 to 31.

3.3 Rate recovery
-----------------

Rate recovery inverts the encoder's bit selection of TS 38.212 section
5.4.1.2 and the channel interleaver of section 5.4.1.3 (UCI only).
Repeated LLRs are summed with saturation to -31 to 31 in order of arrival.
Punctured positions get LLR 0 and shortened positions get +31. The sub-block
deinterleaver then gives the channel LLRs y_0 to y_(N-1) in the order of the
polar code bits.

3.4 Tree, node types and operations
-----------------------------------

The decoder walks the binary code tree in successive-cancellation order.
Node v (v = 1 to 2N - 1) has its children at 2v and 2v + 1, the root is
node 1 at stage n = log2 N, and leaf i is node N + i at stage 0. A node at
stage s covers 2^s leaves.

The LLRs of a node at stage s are alpha_0 to alpha_(2^s - 1). The hard
decision HD(x) is 1 when x < 0 and 0 otherwise.

.. list-table::
   :header-rows: 1

   * - Operation
     - Rule
   * - F
     - alpha_l(i) = sgn(a) sgn(b) min(abs(a), abs(b)) with a = alpha_i,
       b = alpha_(i + 2^(s-1)), sgn(x) = -1 for x < 0 and +1 otherwise
   * - G
     - alpha_r(i) = sat(b + a) when beta_l(i) = 0 and sat(b - a) when
       beta_l(i) = 1
   * - Combine
     - beta(i) = beta_l(i) XOR beta_r(i) and beta(i + 2^(s-1)) = beta_r(i)

Node types are set per job by code construction. A leaf is frozen,
information or PC. An inner node is Rate-0 when all its leaves are frozen,
Rate-1 when all its leaves are information bits, repetition when all its
leaves but the last are frozen and the last is an information bit, and
ordinary otherwise. A Rate-0, Rate-1 or repetition node is decoded as one
node operation (a shortcut) only when all of the following hold:

- it covers at most 64 leaves and is not the root,
- the control register enables that node type,
- for Rate-1 and repetition nodes, its first leaf comes after the last PC
  position of the code.

Any other node is walked as an ordinary node. Clearing all three shortcut
enables gives the full-tree walk.

3.5 Path metrics and forks
--------------------------

Each path has a 12-bit metric PM and the decoder holds LMAX = 8 path slots.
At the start of a job, slot 0 has PM = 0 and the other slots are marked
infinite. A job with list size L uses slots 0 to L - 1. Slots L and above stay
infinite and never take part.

A leaf or node operation charges PM with the hardware-friendly penalty, the
sum of abs(alpha_i) over the positions i where the chosen code bit differs
from HD(alpha_i).

.. list-table::
   :header-rows: 1

   * - Operation
     - Effect on each live path
   * - Frozen leaf
     - u = 0, PM += abs(alpha) when alpha < 0
   * - PC leaf
     - u = path's PC bit, PM += abs(alpha) when u differs from HD(alpha)
   * - Information leaf
     - fork on u
   * - Rate-0 node
     - beta all zero, PM += sum of abs(alpha_i) over alpha_i < 0
   * - Repetition node
     - fork on one bit b, beta all equal to b, candidate penalty is the sum
       of abs(alpha_i) over the positions where b differs from HD(alpha_i)
   * - Rate-1 node of m leaves
     - m forks in code-bit order x_0 to x_(m-1), each on x_j with penalty
       abs(alpha_j) when x_j differs from HD(alpha_j); afterwards
       u = x G_m for the node

The alpha of a Rate-1 fork are the node LLRs of the path's ancestor at node
entry, so forks inside the node change only metrics and code bits.

A fork forms two candidates per live slot p: candidate 2p takes bit 0 and
candidate 2p + 1 takes bit 1, each with PM plus its penalty, saturated at
4095. The candidates of infinite slots are infinite. The L best candidates
survive. Candidates are ordered by (infinite flag, metric, candidate index),
so ties go to the lower parent slot and then to bit 0. The candidate of rank r
becomes slot r, so slot 0 holds the best path after every fork. The survivor
map gives, for every slot, its parent slot and its decided bit. It is applied
by every per-path state holder in the same cycle. After every fork the
metric of slot 0 is subtracted from every finite metric and added to the
job's metric offset. The absolute metric of a path is its PM plus the
offset.

Operations without a fork (frozen, PC and Rate-0) use the survivor map
with each slot as its own parent.

3.6 Parity-check bits
---------------------

Each path keeps a 5-bit cyclic shift register y_0 to y_4, cleared at job
start. At every leaf position, in order, the register rotates (y_0 takes
y_1, y_1 takes y_2, y_2 takes y_3, y_3 takes y_4 and y_4 takes the old y_0).
Then, at an information leaf, y_0 becomes y_0 XOR u, and at a PC leaf u is
taken from y_0. A Rate-0 node of m leaves rotates the register m times.
Rate-1 and repetition shortcuts occur only after the last PC position, where
the register is no longer needed.

3.7 CRC and selection
---------------------

Each path keeps an L_crc-bit syndrome (24 bits for CRC-24C, 11 or 6 bits for
UCI), cleared at job start and copied with the survivor map. Let the CRC
input bits be c_0 to c_(K-1) (payload then CRC bits) and let col(k) be the
residue of x^(K-1-k) modulo the CRC polynomial, so that the syndrome of a
received word is the XOR of col(k) over its ones. Bit i of a column is the
coefficient of x^i.

The information table of a job has one entry per decided bit in decode
order. For an information leaf or a repetition node, the entry's column is
col(k) of the CRC input bit k that the leaf carries, after the input
interleaver (DCI and PBCH). For the m information leaves of a Rate-1
shortcut, entry j carries the column of code bit x_j, the XOR of col(k) over
the leaves whose u depends on x_j (the XOR over the columns of the leaves
selected by row j of G_m). At every decided bit the path's syndrome is XORed
with the entry's column when the decided bit is 1.

After the last node:

- for PBCH and UCI, a slot passes when its syndrome is zero;
- for DCI, the expected syndrome S_1 is the residue contributed by the 24
  leading ones, the XOR of x^(K+j) modulo the polynomial for j = 0 to 23.
  A slot passes for RNTI list entry r when its syndrome XOR S_1 has zero in
  bits 23 to 16 and equals RNTI r in bits 15 to 0.

The chosen slot is the lowest-numbered finite slot that passes, and for DCI
the first RNTI entry that it passes for. When no slot passes the status is
CRC_FAIL and slot 0 is reported. The gap is the metric of the best other
finite slot minus the metric of the chosen slot, as a 16-bit two's
complement value, and 32767 when no other finite slot exists.

The payload is the first A bits of the chosen path's CRC input bits in
transmit order, which undoes the input interleaver.

3.8 Decode cycle count
----------------------

A decode takes exactly D cycles from its start to the end of selection.
D is the cost of the root node plus the selection cost. The cost of a node is
given in the following table, where P = 64 is the number of lanes and an F
or G operation whose source stage is s costs

  op(s) = max(1, 2^(s-1) / P) + 2 when s = n or s > log2 P,

  op(s) = 1 otherwise (source in registers).

.. list-table::
   :header-rows: 1

   * - Node
     - Cost in cycles
   * - Ordinary node at stage s
     - op(s) + cost(left child) + op(s) + cost(right child)
   * - Frozen leaf or PC leaf
     - 1
   * - Information leaf
     - 3
   * - Rate-0 shortcut
     - 2
   * - Repetition shortcut
     - 5
   * - Rate-1 shortcut of m leaves
     - 3 m + 1
   * - Selection after the last node
     - 6

The cost depends on the code and the shortcut enables but not on L or the
data. The operands of the channel stage always pay the read latency, so N =
32 and N = 64 pay it at the root. Consecutive jobs on a core start at least
4 cycles apart (the turnaround).

The encoder's compute time is, per segment, 8 + ceil(A_seg / 32) + R +
n R + ceil(E_seg / 64) cycles with R = max(1, N / 64) rows, doubled for two
segments, plus 4. The functions ``op_cost`` and ``enc_cycles`` of ``gw_pkg``
hold these formulas.
