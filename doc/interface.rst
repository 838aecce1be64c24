==========================================
Guwahati-SCL Polar Codec: Interface
==========================================

1. Overview
===========

Guwahati-SCL decodes and encodes the polar-coded control channels of 5G NR.
The host places job descriptors in four rings in system memory, the
demodulator streams LLRs into buffers that the block keeps in the same
memory, and the block writes one result record and one completion entry per
job. Every decode runs on one of the decoder cores, two in the handset and
L=16 builds and three in the small-cell build, and finishes on a cycle that
the block computes before it commits the job. A job that cannot meet
its deadline is rejected and never runs.

A decode job can ask for an adaptive list size. It is then decoded first at
a small list size and, while no path passes its CRC, again at twice that
size, up to its list size L (section 3.7). Admission plans for the longest
series of attempts, or for one attempt at L when the longest series would
miss the deadline, and a job that passes early finishes early.

A decode job can also name payload bits that the host already knows, such
as the system frame number of the next PBCH (section 3.10). Every path of
the decoder is forced to those bits, which lowers the error rate at the
same list size and usually makes the decode somewhat longer.

Three shipping builds come from one RTL tree. They have the same ports
and register map and differ in the package values of the following table.
The L=16 build (BUILD[3:0] = 4) is the small-cell build with a list size
limit of 16, so every L from 1 to 16 is legal in it, and it keeps two
decoder cores. Its longer fork period makes every decode slower than in
the small-cell build, whatever the job's L (section 3.8).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Handset build
     - Small-cell build
     - L=16 build
   * - Decode job types
     - DCI (PDCCH), PBCH
     - UCI
     - UCI
   * - Encode job types
     - UCI
     - DCI, PBCH
     - DCI, PBCH
   * - Largest decode mother code
     - 512
     - 1024
     - 1024
   * - Largest encode mother code
     - 1024
     - 512
     - 512
   * - Decoder cores, list size limit, lanes per path
     - 2, 8, 64
     - 3, 8, 64
     - 2, 16, 64
   * - Decoder CRC width
     - 24
     - 11
     - 11
   * - Fork period C_fork (section 3.8)
     - 3
     - 3
     - 4

A fourth build (layout, BUILD[3:0] = 3) holds only ``gw_core`` with 8
lanes, a list size limit of 2 and a largest decode mother code of 128, for
the reduced layout. It decodes UCI as the small-cell build does, for codes
up to N = 128. Section 10 gives the legal range of every build value.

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
data returns in order as AXI requires. Several write bursts can be
outstanding on one ID as well, and their responses return in order. The
number of write bursts outstanding on one ID is free.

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
Every AR, AW and W request passes a register slice before the arbiter and
another after it, so a request appears on the port two cycles after its
requester offers it at the earliest. Memory latency does not enter the
decode or encode cycle counts (section 3.8).
A response of SLVERR or DECERR is a memory error for the requester that
issued the burst (section 7).

2.3 LLR stream
--------------

Each beat carries eight LLRs and the 4-bit tag in TUSER. TLAST marks the last
beat of a segment. All beats of a segment carry the same tag. A segment of a
tag of length E LLRs has ceil(E / 8) beats, and the unused LLRs of the last
beat are ignored.

TREADY is driven from a flop. The first beat of a segment is decided on its
own TUSER in the cycle it is offered, so TREADY is low in the first cycle a
first beat is offered (after reset and after every beat with TLAST), and it
rises in the next cycle only if the tag may take the segment (section 6.3).
While the tag may not, TREADY stays low and the decision is repeated every
cycle. Each segment therefore costs at least one cycle with TREADY low
between its first offer and its first beat. The source must hold TVALID
and TUSER steady while it waits, as AXI4-Stream requires, so the first beat
is taken in the cycle TREADY rises. Within a segment TREADY falls only when
the intake's two-beat buffer is full, which happens when its memory writes
or accumulate reads are held up.

2.4 Slot timer
--------------

``cycle_count_i`` is the time base for deadlines and finish cycles. All
comparisons are modulo 2^32: time a is later than time b when
(a - b) mod 2^32 is between 1 and 2^31 - 1. A deadline must lie less than
2^30 cycles after the cycle at which its descriptor enters the pending pool.
The slot strobe advances the slot counter register and flushes interrupt
coalescing (section 6.6).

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

E_r must be at least K plus the number of PC bits, because no frozen set
exists below that. The function ``code_params`` of ``gw_pkg`` holds these
derivations for the RTL. A field out of the ranges above gives status
INVALID.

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

The demodulator delivers each LLR as round(s 2y / sigma^2), saturated to
-128 to 127, with the fixed scale s = 4 and an LLR shift of 0 in the
descriptor. Here y is the received BPSK sample (+1 for code bit 0) and
sigma^2 is the noise variance per real dimension. A demodulator that scales
by 2^k s instead sets the LLR shift to k, which truncates the extra fraction
bits where the rule rounds them. The error-rate bound of the block applies
to LLRs delivered by this rule.

3.3 Rate recovery
-----------------

Rate recovery inverts the encoder's bit selection of TS 38.212 section
5.4.1.2 and the channel interleaver of section 5.4.1.3 (UCI only).
Repeated LLRs are summed with saturation to -31 to 31 in the order in which
they are stored in memory.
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

Node types are set per job by code construction. Every node of the map is
classified on its own, including nodes below a shortcut node, and entry 0
(there is no node 0) is 0. A leaf is frozen,
information, PC or known (section 3.10). An inner node that covers a known
leaf is ordinary. Any other inner node is Rate-0 when all its leaves are frozen,
Rate-1 when all its leaves are information bits, repetition when all its
leaves but the last are frozen and the last is an information bit,
single-parity-check (SPC) when it covers at least four leaves, its first
leaf is frozen and all its other leaves are information bits, and ordinary
otherwise. A two-leaf node of the SPC form is a repetition node. A node map
entry is 3 bits wide. An inner node's entry holds ``node_e`` of ``gw_pkg``
(0 ordinary, 1 Rate-0, 2 Rate-1, 3 repetition, 4 SPC). A leaf's entry
holds ``leaf_e`` in bits 1:0 (0 frozen, 1 information, 2 PC, 3 known) and
the value of a known leaf in bit 2, which is 0 for every other leaf.

A Rate-0, Rate-1, repetition or SPC node is decoded as one node operation
(a shortcut) only when all of the following hold:

- it covers at most 64 leaves, and at most P leaves (section 3.8) in a
  build with fewer lanes, and is not the root,
- the control register enables that node type,
- for Rate-1, repetition and SPC nodes, its first leaf comes after the last
  PC position of the code.

Any other node is walked as an ordinary node. Clearing all four shortcut
enables gives the full-tree walk.

The SPC type starts at four leaves because the shortcut is cheaper than the
walk from that size on. At m = 4 it costs 3 C_fork + 4 cycles (section
3.8), while the walk of its repetition and Rate-1 children costs at least
3 C_fork + 5, and the margin grows with m under every setting of the other
enables.

3.5 Path metrics and forks
--------------------------

Each path has a 12-bit metric PM and the decoder holds LMAX path slots,
8 in the handset and small-cell builds, 16 in the L=16 build and 2 in the
layout build. At the start of a job, slot 0 has PM = 0 and the other slots
are marked infinite. A job with list size L uses slots 0 to L - 1. Slots L
and above stay infinite and never take part.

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
   * - Known leaf of value v
     - u = v, PM += abs(alpha) when v differs from HD(alpha)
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
   * - SPC node of m leaves
     - parity flip at entry, then m - 1 forks on pairs of code bits (below);
       afterwards u = x G_m for the node

The alpha of a Rate-1 or SPC fork are the node LLRs of the path's ancestor
at node entry, so forks inside the node change only metrics and code bits.

At the entry of an SPC node each live path sets x_i = HD(alpha_i) for every
position i and finds the position p of the smallest abs(alpha_i), the lower
position when magnitudes are equal. When the x_i have odd parity, x_p is
flipped and PM += abs(alpha_p). Fork k (k = 0 to m - 2) then decides
position j = k when k < p and j = k + 1 otherwise, so p itself is never
forked and the number of forks does not depend on the data. Candidate bit 0
keeps x_j at penalty 0. Candidate bit 1 flips x_j and x_p together, at
penalty abs(alpha_j) + abs(alpha_p) when x_p equals HD(alpha_p) before the
fork and abs(alpha_j) - abs(alpha_p) when it does not. A survivor takes p,
alpha and x from its parent slot, so every path leaves the node with a word
of even weight.

Infinite slots keep their metric, are not charged by frozen, PC, known or
Rate-0 operations or by the SPC entry flip, and their candidates are ordered among
themselves by that metric and index. Slots L and above are left out of the sort. In every survivor map each of
them is its own parent with bit 0, and they stay infinite.

A fork forms two candidates per live slot p: candidate 2p takes bit 0 and
candidate 2p + 1 takes bit 1, each with PM plus its penalty, saturated at
4095. The candidates of infinite slots are infinite. The L best candidates
survive. Candidates are ordered by (infinite flag, metric, candidate index),
so ties go to the lower parent slot and then to bit 0. The decoder ranks
the 2 LMAX candidates of a fork down to LMAX slots, and the ranking is
exact in every build. The survivors and their order are the first L
entries of a full sort of the candidates, also where frozen, PC, Rate-0 or
SPC entry charges have left the slots out of metric order. The candidate
of rank r becomes slot r, so slot 0 holds the best path after every fork. The survivor
map gives, for every slot, its parent slot and its decided bit. It is applied
by every per-path state holder in the same cycle. After every fork the
metric of slot 0 is subtracted from every finite metric and added to the
job's metric offset. The absolute metric of a path is its PM plus the
offset.

Operations without a fork (frozen, PC and known leaves, Rate-0 and the SPC
entry flip) use the survivor map with each slot as its own parent.

3.6 Parity-check bits
---------------------

Each path keeps a 5-bit cyclic shift register y_0 to y_4, cleared at job
start. At every leaf position, in order, the register rotates (y_0 takes
y_1, y_1 takes y_2, y_2 takes y_3, y_3 takes y_4 and y_4 takes the old y_0).
Then, at an information or known leaf, y_0 becomes y_0 XOR u, and at a PC
leaf u is taken from y_0. A Rate-0 node of m leaves rotates the register m times.
Rate-1, repetition and SPC shortcuts occur only after the last PC position,
where the register is no longer needed.

3.7 CRC and selection
---------------------

Each path keeps an L_crc-bit syndrome (24 bits for CRC-24C, 11 or 6 bits for
UCI), cleared at job start and copied with the survivor map. Let the CRC
input bits be c_0 to c_(K-1) (payload then CRC bits) and let col(k) be the
residue of x^(K-1-k) modulo the CRC polynomial, so that the syndrome of a
received word is the XOR of col(k) over its ones. Bit i of a column is the
coefficient of x^i.

The information table of a job has K entries, one per information bit, in
decode order. An entry is the 39-bit ``info_entry_t`` of ``gw_pkg`` in the low bits of
its 40-bit field. Entries of CRC bits have payload 0 and payload index 0.
The known flag (bit 38) and the known value (bit 37) of an entry are set
only for a known leaf (section 3.10), and are 0 in every other entry. For an information leaf or a repetition node, the entry's column is
col(k) of the CRC input bit k that the leaf carries, after the input
interleaver (DCI and PBCH). For the m information leaves of a Rate-1
shortcut, entry j carries the column of code bit x_j, the XOR of col(k) over
the leaves whose u depends on x_j (the XOR over the columns of the leaves
selected by row j of G_m). At every decided bit the path's syndrome is XORed
with the entry's column when the decided bit is 1.

An SPC shortcut of m leaves takes m - 1 entries, for its code bits x_1 to
x_(m-1) in that order. Entry j - 1 of the node carries the column of x_j,
the XOR of col(k) over the information leaves selected by row j of G_m.
Row 0 selects only the frozen leaf 0, so the column of x_0 is always zero
and x_0 has no entry. After the node, the syndrome of each path is its
syndrome at node entry XORed with the columns of those code bits x_1 to
x_(m-1) that equal 1.

After the last node:

- for PBCH and UCI, a slot passes when its syndrome is zero;
- for DCI, the expected syndrome S_1 is the residue contributed by the 24
  leading ones, the XOR of x^(K+j) modulo the polynomial for j = 0 to 23.
  A slot passes for RNTI list entry r when its syndrome XOR S_1 has zero in
  bits 23 to 16 and equals RNTI r in bits 15 to 0.

The chosen slot is the passing finite slot with the lowest metric, ties
going to the lower slot number, and for DCI the first RNTI entry that it
passes for. Note that frozen leaves after the last fork can change the
metric order of the slots. When no slot passes, the status is CRC_FAIL and
the finite slot with the lowest metric is reported, with RNTI index 0. The
gap is the lowest metric among the other finite slots minus the metric of
the chosen slot, as a 16-bit two's complement value, and 32767 when no other
finite slot exists. The absolute metric saturates at 2^20 - 1.

The payload is the first A bits of the chosen path's CRC input bits in
transmit order, which undoes the input interleaver.

A decode job with a nonzero first list size L_1 (section 5.1) runs as a
series of attempts. Attempt 1 runs at list size L_1, and attempt j + 1 at
min(2 L_j, L), where L_j is the list size of attempt j. The attempt at L is
the last of the series, so a job has at most

  a = 1 + ceil(log2(L / L_1))

attempts. A job with L_1 = 3 and L = 8, for example, runs at 3, 6 and 8.
Every attempt is a complete decode by sections 3.4 to 3.7 with L_j in place
of L, started as a job is started. Slot 0 has PM = 0, the other slots are
infinite, the metric offset is 0, and the PC registers and syndromes are
cleared. All attempts run on the same core and use the same job slot, node
map, information table and recovered-LLR half, which the job holds until it
finishes. The shortcut enables therefore do not change between attempts.

An attempt passes when at least one finite slot passes after the last node,
for DCI for any entry of the RNTI list. The job ends at the first attempt
that passes, or at the attempt at L whether that one passes or not. The
result is the result of the last attempt alone, with its status, chosen
slot, RNTI index, metric, gap and payload taken by the rules above at its
list size. A job whose attempt at L fails therefore gets CRC_FAIL with the
best path of that attempt. A failed attempt below L leaves nothing in the
result. The record gives the list size of the last attempt (list_used,
section 5.3), from which the index k of the last attempt follows. A job with
L_1 = 0 has one attempt at L, so its list_used is L.

The gap is taken among the slots of the last attempt. A job that passes at
list size 1 therefore reports a gap of 32767, as a fixed-list job at L = 1
does, and a host that screens passes by their gap must use L_1 of 2 or
more. LLRs that hold no codeword, such as most candidates of a PDCCH blind
search, fail every attempt, so the CRC is checked on the slots of all
attempts (15 slots at L_1 = 1 and L = 8, against 8 for a fixed list). Such
a job passes with a probability of at most M r 2^-c, where M is the sum of
the L_j, r is the RNTI count (1 for PBCH and UCI) and c is the number of
checked CRC bits, against L r 2^-c with a fixed list. For CRC-6 UCI at
L = 8 and L_1 = 1 the bound is 15/64 against 8/64.

3.8 Decode cycle count
----------------------

A decode takes exactly D cycles from its start to the end of selection.
D is the cost of the root node plus the selection cost. The cost of a node
is given in the following table, where C_fork is the fork period of the
build (the cycles from one fork to the next operation), P is the number of
lanes of the build (64 in the handset, small-cell and L=16 builds, 8 in the
layout build) and an F or G operation whose source stage is s costs

  op(s) = max(1, 2^(s-1) / P) + 2 when s = n or s > log2 P,

  op(s) = 1 otherwise (source in registers).

.. list-table::
   :header-rows: 1

   * - Node
     - Cost in cycles
     - Handset, small-cell and layout builds (C_fork = 3)
     - L=16 build (C_fork = 4)
   * - Ordinary node at stage s
     - op(s) + cost(left child) + op(s) + cost(right child)
     - as in column 2
     - as in column 2
   * - Frozen, PC or known leaf
     - 1
     - 1
     - 1
   * - Information leaf
     - C_fork
     - 3
     - 4
   * - Rate-0 shortcut
     - 2
     - 2
     - 2
   * - Repetition shortcut
     - 2 + C_fork
     - 5
     - 6
   * - Rate-1 shortcut of m leaves
     - C_fork m + 1
     - 3 m + 1
     - 4 m + 1
   * - SPC shortcut of m leaves
     - C_fork (m - 1) + 4
     - 3 m + 1
     - 4 m
   * - Selection after the last node
     - 6
     - 6
     - 6

The cost depends on the code, the shortcut enables and the build (read in
BUILD[3:0]), but not on L or the data. It also depends on the known bits
of the job (section 3.10). Every information bit that is not known is
decided by one fork, so a decode in the L=16 build takes K cycles more than
the same decode in the small-cell build (K per segment), less one cycle for
every known leaf, also when its L is 8 or less. The rate-1/2
UCI code of N = 1,024 (A = 501, E = 1,024, K = 512) takes 2,617 cycles in
the L=16 build against 2,105 in the small-cell build, and 2,522 against
2,010 with the SPC shortcut enabled. A host that plans deadlines must use
the table of the build it runs on.

Known payload bits (section 3.10) usually lengthen the decode, because most
of them lie inside Rate-1, repetition and SPC nodes and each one that does
turns its node and the nodes above it into ordinary nodes. A known leaf in
a node that is ordinary anyway costs 1 cycle where its fork would cost
C_fork, so D can also shrink. The UCI code with A = 12 and E = 100 takes
155 cycles in the small-cell build with a zero mask and 146 with every
payload bit known. D of a job with known bits is that of its own mask, and
a host that plans deadlines must use it.
The following table gives D of named codes with a zero mask, with a_0 to
a_7 known (mask 0x0000_00FF), with a_0 to a_31 known, and the largest D of
any mask, with one mask that gives it. The largest D is found by a search
over the code tree that is exact, because D depends only on which leaves
are known. The table is produced by ``python3 -m gwmodel.known`` of the
reference model, and ``python3 -m gwmodel.known --brute-force`` compares
the search with every mask inside a set of 8 to 13 payload bits of each
named code and of smaller codes.

.. list-table::
   :header-rows: 1

   * - Code
     - Build
     - Shortcuts
     - D, zero mask
     - D, a_0 to a_7
     - D, a_0 to a_31
     - Largest D
     - Mask of the largest D
   * - PBCH, A = 32, E = 864, N = 512
     - handset
     - SPC off
     - 354
     - 380
     - 406
     - 433
     - 0x002E_0E93
   * - PBCH, A = 32, E = 864, N = 512
     - handset
     - SPC on
     - 335
     - 363
     - 399
     - 420
     - 0x202E_0E93
   * - DCI, A = 140, E = 864, N = 512
     - handset
     - SPC off
     - 777
     - 787
     - 810
     - 842
     - 0x6684_4201
   * - DCI, A = 140, E = 864, N = 512
     - handset
     - SPC on
     - 744
     - 757
     - 786
     - 812
     - 0x6684_4201
   * - UCI, A = 501, E = 1,024, N = 1,024
     - small-cell
     - SPC off
     - 2,105
     - 2,140
     - 2,156
     - 2,185
     - 0xC718_0223
   * - UCI, A = 501, E = 1,024, N = 1,024
     - small-cell
     - SPC on
     - 2,010
     - 2,047
     - 2,070
     - 2,093
     - 0xC718_0223
   * - UCI, A = 501, E = 1,024, N = 1,024
     - L=16
     - SPC off
     - 2,617
     - 2,644
     - 2,636
     - 2,686
     - 0xC718_0223
   * - UCI, A = 501, E = 1,024, N = 1,024
     - L=16
     - SPC on
     - 2,522
     - 2,551
     - 2,550
     - 2,594
     - 0xC718_0223

"Shortcuts" means the Rate-0, Rate-1 and repetition shortcuts enabled,
with the SPC shortcut off or on. For the same reason as above, the largest
D is not always reached with every bit known.

The budgets of the builds hold at the largest D of any mask. The DCI codes
of the 48-candidate blind search (A = 40 and 70 at E = 432 and 864) reach
at most D = 587 (577 with SPC), and PBCH 433. Two cores with 24 candidates
and two PBCH jobs each then take at most 24 (587 + 4) + 2 (433 + 4) =
15,058 decode and turnaround cycles per core, against the 48,000 cycles of
the blind search. The rate-1/2 UCI code of N = 1,024 takes at most 2,185
cycles in the small-cell build and 2,686 in the L=16 build, against 3,500.

The operands of the channel stage always pay the read latency, so N =
32 and N = 64 pay it at the root. Consecutive jobs on a core start at least
4 cycles apart (the turnaround).

Every attempt of an adaptive job takes exactly D cycles, because D does not
depend on the list size. When an attempt fails and is not the last, the
next one starts 4 cycles after the end of its selection (the restart gap).
Attempt j of a job started at S thus starts at S + (j - 1) (D + 4), and a
job whose last attempt is attempt k ends its selection at

  F_k = S + k D + 4 (k - 1).

Admission plans for all a attempts (section 6.5) with the worst-case decode
time

  D_w = a D + 4 (a - 1).

A job with L_1 = 0 has a = k = 1, so D_w = D and F_1 = S + D. The attempt
count a of the common settings is given in the following table. A first
list size that is not below L is refused (section 5.1).

.. list-table::
   :header-rows: 1

   * - First list size L_1
     - L = 2
     - L = 4
     - L = 8
     - L = 16 (L=16 build)
   * - 1
     - 2
     - 3
     - 4
     - 5
   * - 2
     - INVALID
     - 2
     - 3
     - 4
   * - 3
     - INVALID
     - 2
     - 3
     - 4
   * - 4
     - INVALID
     - INVALID
     - 2
     - 3
   * - 8
     - INVALID
     - INVALID
     - INVALID
     - 2

A job without a codeword always runs all its attempts, so a PDCCH blind
search with an adaptive list size can take up to a times as long as with a
fixed list, and the 48-candidate budget of the handset build holds for
fixed-list jobs. The rate-1/2 UCI code of N = 1,024 (D = 2,105 in the
small-cell build and 2,617 in the L=16 build) has D_w of at least 4,214
and 5,238 cycles, so with a deadline of 3,500 cycles after S it runs as a
fixed-list job (section 6.5). With L_1 = 1 and L = 16 its D_w is 13,101
cycles, and it finishes 2,617 cycles after S when its first attempt
passes.

The encoder's compute time, from its start to its finish, is 3 cycles plus,
for each segment,

  1 + floor(A_seg / 32) + (A_seg mod 32) + L_crc + I + R + 1 + X + 1 + O

cycles, where I is 21 for DCI and PBCH and 0 for UCI, R = max(1, N / 64),
X = max(1, n - 5), and O is ceil(E_seg / 64) for DCI and PBCH and G + 4
for UCI. The channel interleaver reads its triangle (side T, the smallest
T with T (T + 1) / 2 >= E_seg) column by column in groups of 16 rows, one
group per cycle, and its pipeline takes 4 more cycles to drain. With
T = 16 q + s (0 <= s < 16), the number of groups is

  G = sum over c = 0 to T - 1 of ceil((T - c) / 16) = (q + 1) (8 q + s).

Groups that lie wholly beyond E_seg still take their cycle. The functions
``op_cost`` and ``enc_cycles`` of ``gw_pkg`` hold these formulas.

3.9 Gating of idle path lanes
-----------------------------

Each core stops the clocks and holds the operands of the path-lane logic
that has no work in a cycle. A slot at or above the list size of the
running attempt is idle for the whole attempt, and every slot is idle
while the core runs no decode, traceback and turnaround included. Inside a
live slot, the lanes above the width of the current F or G operation
(2^(s-1) pairs at stage s) are idle, and so is every lane in a cycle
without F or G. Gating changes no decision, metric, record, payload, decode
cycle count or finish cycle, and the cost tables of section 3.8 are those
of release 1.3 in every build.

At every job start and every restart of an adaptive job, all LMAX slots
are initialized in the start cycle, whatever the list size. Slot 0 is
finite with metric 0, the other slots are infinite, and every PC register
and CRC syndrome is cleared. The sorter and the selection of section 3.7
take only the slots below the list size of the attempt into account. A
record therefore never depends on an earlier job or attempt on the same
core.

The stage LLR memories are read and written in column groups that hold
whole slots. A group whose slots are all idle gets no read or write
enable, and the memories keep their number of macros in every build.

CTRL bit 5 holds every path-lane clock of every core on. It is a debug
setting and is clear after reset. A write takes effect in the cores from
the second cycle after the cycle in which CTRL changes, at any time and
also while a decode runs. Records, payloads, finish cycles and counters
are the same with the bit set and clear.

3.10 Known payload bits
-----------------------

A decode job can give the values of up to 32 payload bits a_0 to a_31 in
descriptor words 10 and 11 (section 5.1). Construction then marks the
information leaves that carry those bits as known leaves, and the decoder
forces every path to their values. The job is decoded by sections 3.4 to
3.8 with the rules of this section added.

Known bits are located by CRC input index, which is the index c of the
CRC input bits c_0 to c_(K-1) of section 3.7. An information leaf carries
c = Pi(k) for DCI and PBCH, where k counts the information leaves in bit
order and Pi is the input interleaver, and c = k for UCI. Payload bit a_i
is at index c = i. In segment 1 of a segmented UCI job with a filler bit,
the filler is at c = 0 and a_i is at c = i + 1. Segment 2 of a segmented
job has no known bits, because such a job has A of at least 360, so a_0 to
a_31 all lie in segment 1. An information leaf is known when its c is the
index of a payload bit a_i whose mask bit i is set, and its value v is bit
i of known_value. A CRC bit, a PC leaf and the filler bit are never known,
whatever the mask. Note that the rule is applied to c, not to the payload
index of the information table, which is 0 for every CRC bit.

A known leaf keeps its information-table entry at its place in decode
order, with the payload flag, payload index and column of an information
leaf, and has the known flag set and v in the known value. Its node-map
entry holds leaf type 3 with v in bit 2 (section 3.4). The table keeps K
entries.

Every live path takes u = v at a known leaf and is charged abs(alpha) when
v differs from HD(alpha), with the saturating add of every metric charge.
alpha = 0 gives HD(alpha) = 0, so v = 1 is then charged 0 but counts as a
mismatch (below). The leaf makes
no fork and no sort, and every slot is its own parent in its survivor map.
From then on the leaf counts as a decided information bit of value v:

- the syndrome of every path is XORed with the entry's column when v is 1,
- the PC register takes y_0 XOR v (section 3.6),
- the leaf consumes its information-table entry,
- the leaf writes its path-memory row, with every slot its own parent and
  decided bit v.

The traceback therefore pairs rows with entries as after a fork, and the
payload returns v at a_i.

Each path also keeps a 6-bit mismatch count, the number of known leaves at
which v differed from HD(alpha). It is cleared at job start and at the
start of every attempt, copied with the survivor map like every other
per-path state, and it cannot exceed 32. The record reports the count of
the path whose metric and gap it reports (section 3.7), which is the chosen
slot on OK and the best-metric slot on CRC_FAIL (section 5.3). A pass with
a nonzero count passed its CRC on a path that disagreed with the channel at
a known bit, and a host can reject such a pass in place of the check of the
decoded fields that it makes without known bits.

No shortcut holds a known leaf, because an inner node that covers one is
ordinary (section 3.4). The decode is successive cancellation with a
frozen bit of value v at every known leaf, so the full-tree walk and the
shortcut walk give the same decisions and metrics with any mask, as they
do without one. A known leaf costs 1 cycle and a node that loses its
shortcut costs what the ordinary row of the cost table gives (section
3.8), so D depends on the mask. The shortest decode time of the pool's
deadline check (section 6.2) stays a lower bound for every mask, because
every child of the root still costs at least two cycles.

A zero mask marks no leaf. Construction then writes the node map,
information table and D of release 1.5 and takes its cycles, and the
decisions, metrics, payload, cycle counts and record are those of release
1.5 bit for bit. The step that marks known leaves runs before the
classification of section 3.4, and only for a nonzero mask.

4. Registers
============

4.1 Access
----------

All registers are 32 bits wide at the byte offsets below. Writes honour
WSTRB per byte. An access to an offset that is not in the map returns
SLVERR, with read data 0. Writes to read-only registers are ignored and
answered OKAY. The port takes one write (AW and W in either order) and one
read at a time. Reset values are zero except where stated.

4.2 Register map
----------------

The following table lists the registers. Ring r (r = 0 to 3) sits at
0x100 + 16 r and tag t (t = 0 to 15) at 0x200 + 16 t.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - 0x47575343
   * - 0x004
     - BUILD
     - RO
     - Build configuration (4.3)
   * - 0x008
     - CTRL
     - RW
     - Enable, shortcut enables, clock hold, ring enables (4.3)
   * - 0x00C
     - STATUS
     - RO
     - Ring halt bits, idle, pool occupancy (4.3)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [0] completion, [1] error
   * - 0x014
     - IRQ_MASK
     - RW
     - Same bits, 1 enables the cause
   * - 0x018
     - IRQ_COALESCE
     - RW
     - [7:0] completion threshold, 0 acts as 1
   * - 0x01C
     - ERR_STATUS
     - W1C
     - Sticky error bits (section 7)
   * - 0x020
     - ERR_DESC
     - RO
     - Address of the last descriptor whose fetch failed
   * - 0x024
     - ERR_RESULT
     - RO
     - Address of the last record whose write failed
   * - 0x028
     - ERR_TAG
     - RO
     - [3:0] tag of the last tag error
   * - 0x02C
     - POOL
     - RO
     - [4:0] pending pool occupancy
   * - 0x040
     - CNT_DONE
     - RC
     - Records with status OK or CRC_FAIL
   * - 0x044
     - CNT_CRC_FAIL
     - RC
     - Records with status CRC_FAIL
   * - 0x048
     - CNT_REJECT
     - RC
     - Records with status INVALID, DEADLINE, LLR_FETCH, LLR_TAG or MEM_ERR
   * - 0x04C
     - CNT_DEADLINE
     - RC
     - Records with status DEADLINE
   * - 0x050
     - CNT_MISS
     - RC
     - Jobs whose actual finish differed from the one their record gives
       (4.4)
   * - 0x054
     - CNT_BUSY0
     - RC
     - Cycles with core 0 busy
   * - 0x058
     - CNT_BUSY1
     - RC
     - Cycles with core 1 busy
   * - 0x05C
     - CNT_SLOT
     - RC
     - Slot strobes
   * - 0x060
     - CNT_BUSY2
     - RC
     - Cycles with core 2 busy, always 0 in a two-core build
   * - 0x100 + 16 r
     - RING_ADDR
     - RW
     - Ring base address, 64-byte aligned
   * - 0x104 + 16 r
     - RING_SIZE
     - RW
     - Entries, a power of two from 2 to 4096
   * - 0x108 + 16 r
     - RING_PROD
     - RW
     - Next entry the host will fill
   * - 0x10C + 16 r
     - RING_CONS
     - RO
     - Next entry the block will fetch
   * - 0x180
     - CPL_ADDR
     - RW
     - Completion ring base, 16-byte aligned
   * - 0x184
     - CPL_SIZE
     - RW
     - Entries, a power of two from 2 to 4096
   * - 0x188
     - CPL_PROD
     - RO
     - Next entry the block will write
   * - 0x18C
     - CPL_CONS
     - RW
     - Next entry the host will read
   * - 0x200 + 16 t
     - TAG_ADDR
     - RW
     - LLR buffer address, 16-byte aligned
   * - 0x204 + 16 t
     - TAG_LEN
     - RW
     - LLRs per segment, 1 to 8192
   * - 0x208 + 16 t
     - TAG_CFG
     - RW
     - [0] accumulate mode, [31] arm (write 1)
   * - 0x20C + 16 t
     - TAG_STATE
     - RO
     - Tag state (4.3)

RC counters are 32 bits, wrap around, and are cleared by a write of any
value.

4.3 Fields
----------

The multi-field registers are laid out as follows. BUILD[15:12] gives the
number of decoder cores (NUM_CORES), which is 3 in the small-cell build and
2 in the handset and L=16 builds.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - BUILD
     - [3:0], [7:4], [11:8], [15:12], [19:16], [27:20], [31:28]
     - Build (1 handset, 2 small-cell, 3 layout, 4 L=16), log2 of the
       largest decode N, log2 of the largest encode N, cores, list size
       limit (0 meaning 16), lanes, release (1 for version 1.0, 2 for
       version 1.1, 3 for version 1.2, 4 for version 1.3, 5 for version
       1.4, 6 for version 1.5, 7 for version 1.6)
   * - CTRL
     - [0]
     - Enable. Descriptor fetch and admission run only while it is set.
   * - CTRL
     - [1], [2], [3], [4]
     - Rate-0, Rate-1, repetition and SPC shortcut enables, taken by jobs
       constructed after the write. The two segments of a segmented UCI
       job are constructed separately, so a write between them gives the
       segments different settings
   * - CTRL
     - [5]
     - Path-lane clocks held on (section 3.9)
   * - CTRL
     - [11:8]
     - Ring enables, bit 8 + r for ring r
   * - STATUS
     - [3:0], [4], [12:8]
     - Ring r halted, idle (pool empty and no job in a core, the encoder
       or the result writer), pool occupancy
   * - TAG_STATE
     - [7:0], [8], [9], [10], [20:16]
     - Generation, armed, writing, error, readers

4.4 Access details
------------------

The following rules complete the register map.

- The low address bits of RING_ADDR [5:0], CPL_ADDR [3:0] and TAG_ADDR [3:0]
  read back as zero. RING_SIZE and CPL_SIZE hold 13 bits.
- TAG_CFG reads back bit 0 only. Bit 31 arms the tag only when byte lane 3
  is strobed. An arm with TAG_LEN of 0 or above 8192 is refused like an arm
  with readers.
- Reserved register bits read as zero, and so does TAG_CFG bit 31.
- A write to a counter clears it whatever its strobes.
- A W1C clear that meets a new event of the same bit in the same cycle
  leaves the bit set. The error interrupt cause sets when an ERR_STATUS bit
  goes from 0 to 1.
- Clearing a ring's enable discards descriptors that were fetched but not
  yet handed to the pool, and fetching restarts at RING_CONS. A memory error
  on a discarded fetch is ignored.
- RING_CONS and CPL_PROD advance when their transfer completes: CONS when
  the pool accepts the descriptor, PROD when the completion entry's write
  has its response. The CNT_DONE, CNT_CRC_FAIL, CNT_REJECT and CNT_DEADLINE
  counters count at that moment, and CNT_MISS when the record is assembled.
- CNT_MISS counts a job when the actual finish of a decode segment
  differs from its predicted finish minus (a - k) (D + 4), with a and k as
  in section 5.3, or when the actual finish of an encode job differs from
  its predicted finish.
- A core is busy from the start S of a job to its actual finish F_k
  (section 3.8), both included, so a job counts F_k - S + 1 busy cycles.
  The restart gaps of an adaptive job count as busy.
- A memory error on the completion entry's own write sets ERR_STATUS bit 5
  with the entry's address in ERR_RESULT, and PROD still advances.

5. Host memory formats
======================

Structures are little-endian. Word w of a structure is at byte offset 4 w
and beat b at byte offset 16 b. Reserved fields must be written as zero
and read as zero.

5.1 Descriptor
--------------

A descriptor is 64 bytes. The fields are given in the following table.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - [3:0]
     - type
     - Job type (5.2)
   * - 0
     - [7:4]
     - list
     - List size L of a decode job (below)
   * - 0
     - [8]
     - tag_en
     - The job waits for an LLR tag generation
   * - 0
     - [12:9]
     - tag
     - LLR tag
   * - 0
     - [23:16]
     - gen
     - Tag generation that holds the job's LLRs
   * - 0
     - [26:24]
     - shift
     - LLR scale, arithmetic right shift 0 to 7
   * - 0
     - [31:28]
     - first_list
     - First list size L_1 of a decode job, 0 for a fixed list size (below)
   * - 1
     - [10:0]
     - A
     - Payload bits
   * - 1
     - [29:16]
     - E
     - Coded bits (rate-matched length), at most 8192
   * - 2
     - [15:0]
     - job_id
     - Host's identifier, returned in the record and completion
   * - 2
     - [18:16]
     - rnti_count
     - RNTI list length, 1 to 4 (DCI decode). Other jobs ignore the field.
   * - 3
     - [31:0]
     - deadline
     - Latest finish cycle
   * - 4
     - [31:0]
     - in_addr
     - LLRs (decode, one signed byte per LLR) or payload (encode),
       16-byte aligned
   * - 5
     - [31:0]
     - result_addr
     - Result record, 16-byte aligned
   * - 6
     - [31:0]
     - out_addr
     - Coded bits (encode), 16-byte aligned
   * - 8
     - [15:0], [31:16]
     - rnti0, rnti1
     - RNTI list (DCI decode), or the RNTI mask in rnti0 (DCI encode)
   * - 9
     - [15:0], [31:16]
     - rnti2, rnti3
     - RNTI list
   * - 10
     - [31:0]
     - known_mask
     - Known payload bits of a decode job, bit i for a_i (below)
   * - 11
     - [31:0]
     - known_value
     - Values of the known payload bits, bit i for a_i

In the L=16 build the list field value 0, which release 1.1 builds
reject, stands for L = 16. Every other value keeps its release 1.1
meaning, so a descriptor that a release 1.1 build accepts means the same
job in every build. A value of L above the build's list size limit gives
status INVALID, and encode jobs ignore the field. The list field of a
decode job gives L as in the following table.

.. list-table::
   :header-rows: 1

   * - Field value
     - Handset and small-cell builds
     - L=16 build
   * - 0
     - INVALID
     - L = 16
   * - 1 to 8
     - L = 1 to 8
     - L = 1 to 8
   * - 9 to 15
     - INVALID
     - L = 9 to 15

The first_list field selects the adaptive list size of section 3.7. The
value 0 gives a fixed list size, so a release 1.2 descriptor, which has
these bits zero, keeps its meaning. A value of 1 to 15 is L_1 and must be
less than the job's L, read from the list field as in the table above (list
field 0 counts as 16 in the L=16 build). A nonzero value that is not less
than L gives status INVALID. Bit 27 stays reserved, and encode jobs ignore
first_list.

The known_mask and known_value fields give payload bits that the host
knows before the decode (section 3.10). Bit i of known_value is the value
of a_i in the payload as the record returns it, which is the CRC input.
For PBCH that is the payload after the interleaving and scrambling of TS
38.212, sections 7.1.1 and 7.1.2, which the host applies. Bits of
known_value whose mask bit is clear are ignored. A decode job with a mask
bit at or above A gets status INVALID, so every mask is legal for A of 32
or more. Encode jobs ignore both words. The words were reserved up to
release 1.5, so a release 1.5 descriptor has a zero mask and keeps its
meaning.

Payloads and coded bits are packed bit i at byte i / 8, bit i mod 8. A
decode job's E LLRs are stored at in_addr, one byte each, in the order of
the received coded bits e_0 to e_(E-1). For a segmented UCI job the
LLRs of segment 2 follow those of segment 1 directly, at in_addr + E_r.

5.2 Job types
-------------

The job type field takes the following values. A type that the build does
not carry is rejected with INVALID.

.. list-table::
   :header-rows: 1

   * - Value
     - Job
     - Build
   * - 0
     - Decode DCI (PDCCH candidate)
     - handset
   * - 1
     - Decode PBCH
     - handset
   * - 2
     - Decode UCI (PUCCH, PUSCH)
     - small-cell, L=16
   * - 4
     - Encode DCI
     - small-cell, L=16
   * - 5
     - Encode PBCH
     - small-cell, L=16
   * - 6
     - Encode UCI
     - handset

5.3 Result record
-----------------

Every job gets one 32-byte record at result_addr. A decode job's payload
follows at result_addr + 32 in ceil(A / 128) beats, with unused bits zero.
A descriptor whose result_addr is not 16-byte aligned is rejected with
INVALID, and its record and completion entry use result_addr rounded down to
a multiple of 16. A rejected job gets a record with its status, type, segmented flag, ring,
job_id and A, every other field 0, and no payload. The record and the
payload are written as one stream from result_addr, split at 4 KB
boundaries. A segmented record takes its core from segment 1 and has RNTI
index 0. An encode job writes its ceil(E' / 128) beats of coded bits at
out_addr, with E' = E, or 2 E_r for a segmented UCI job, and unused bits
of the last beat zero. Its record has no payload. An encode job whose
payload fetch fails still runs to its predicted finish and writes no coded
bits. An encode record with MEM_ERR keeps its finish cycles and its
encoder cycle count in word 5.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0], [7:4], [8], [10:9], [11], [13:12], [15:14], [31:16]
     - status, type, core, RNTI index, segmented, ring, core_num, job_id
   * - 1
     - [31:0]
     - Predicted finish cycle
   * - 2
     - [31:0]
     - Actual finish cycle
   * - 3
     - [19:0], [24:20], [30:25]
     - Absolute metric of the chosen path, list size of the last attempt,
       mismatch count (segment 1)
   * - 4
     - [15:0]
     - Gap to the best other path, two's complement (segment 1)
   * - 5
     - [10:0], [31:16]
     - A, decode cycle count D (segment 1) or encoder cycle count
   * - 6
     - [19:0], [24:20], [30:25]
     - Absolute metric, list size of the last attempt and mismatch count,
       segment 2
   * - 7
     - [15:0], [31:16]
     - Gap and decode cycle count, segment 2

The core number of the job runs from 0 to NUM_CORES - 1 and is given in
core_num (word 0 [15:14]), which was reserved up to release 1.4. The
one-bit field core (word 0 [8]) holds bit 0 of the core number, so
software of release 1.3 still reads cores 0 and 1 where it did. Such
software reads core 2 as core 0. Both core fields are 0 in encode records.

The segmented flag (word 0 [11]) is 1 for a segmented UCI decode job, also
when the job is rejected with a status other than INVALID. It is 0 in
INVALID records and in every encode record.

The list size of the last attempt (list_used) is L for a fixed-list job,
16 included. It is 0 in the records of rejected and encode jobs, and word
6 is 0 in the record of a decode job that is not segmented. The cycle
counts of words 5 and 7 are D of one attempt.

The mismatch count (mismatches, word 3 [30:25], and mismatches2, word 6
[30:25]) is the count of section 3.10 of the reported path of the last
attempt of its segment. It is 0 for a job with a zero mask and in the
records of rejected and encode jobs. mismatches2 is taken from the decode
of segment 2, which has no known leaves, so it reads 0. Bit 31 of words 3
and 6 is reserved. A wrong known value gives the same outcomes as noise on
those bits. The job ends in CRC_FAIL, or rarely in a pass with a nonzero
mismatch count, and it takes its predicted time.

The predicted finish is S + D_w and the actual finish is F_k (section
3.8). Here a is the attempt count of L_1 and L, and k is the index of the
attempt at list_used in the series of section 3.7, so k = a when list_used
is L. For a record that is not segmented

  word 2 = word 1 - (a - k) (D + 4),

which reduces to word 2 = word 1 for a fixed-list job. The relation also
holds for a job that runs as a fixed-list job after the fallback of section
6.5, because its list_used is L and its predicted finish is S + D.

For a segmented UCI job the record covers both segments. Its status is OK
only when both pass. Its predicted and its actual finish are each the later
of the two segments' values, and its payload is segment 1 without the
filler bit followed by segment 2. The two segments use the same L_1, and
each runs its own attempts, so their list_used values can differ.

5.4 Completion entry
--------------------

The block writes a 16-byte completion entry for every record, after all
writes of the record and its payload have been acknowledged. The completion
ring is full when CPL_PROD + 1 equals CPL_CONS modulo CPL_SIZE, so the
block writes at most CPL_SIZE - 1 entries that the host has not given
back.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0], [19:16], [23:20], [25:24]
     - job_id, status, type, ring
   * - 1
     - [15:0]
     - Ring index of the descriptor
   * - 2
     - [31:0]
     - result_addr
   * - 3
     - [31:0]
     - Actual finish cycle

The result writer takes records in the order of the cycles in which they
become ready (section 9). The ready cycle of each kind of record is given
in the following table, where the signals named are the inputs of the
result writer inside gw_top.

.. list-table::
   :header-rows: 1

   * - Record
     - Ready cycle
   * - Decode job
     - The cycle after the core delivers the last payload beat of the job
       (``core_pay_valid`` with ``core_pay_last``)
   * - Segmented decode job
     - The cycle after the later of the last payload beats of its two
       segments
   * - Encode job
     - The cycle after the encoder reports the job's status
       (``enc_res_valid``), which it does once every write of its coded bits
       has been acknowledged, or right after its finish when it writes none
   * - Rejected job
     - The second cycle after the scheduler hands the record to the result
       writer (``res_job_valid``). That is the third cycle after the job
       leaves the pool (section 6.2), plus one cycle for every job record
       queued ahead of it in the scheduler.

The payload beats follow the traceback of the chosen path, whose length
depends on the code. The ready cycle of a decode record is therefore not a
fixed number of cycles after its actual finish.

The ready cycle of a rejected job is not a fixed number of cycles after its
descriptor fetch either. A job rejected with DEADLINE on entry is ready in
the eighth cycle after its descriptor enters the pool at the earliest. Before
that, the descriptor can wait for room on its ring behind the jobs ahead
of it (section 6.2), and the rejected job can wait in the pool for the
reject queue (section 7).

5.5 Status codes
----------------

The status field takes the following values.

.. list-table::
   :header-rows: 1

   * - Value
     - Name
     - Meaning
   * - 0
     - OK
     - Decoded with a passing CRC, or encoded
   * - 1
     - CRC_FAIL
     - No path of the last attempt passed, and its best-metric path is
       reported
   * - 2
     - INVALID
     - A descriptor field is out of range or the type is not in the build
   * - 3
     - DEADLINE
     - The job could not finish by its deadline and never ran
   * - 4
     - LLR_FETCH
     - A memory error hit the recovery of the job's LLRs
   * - 5
     - LLR_TAG
     - The tag generation has passed, or the tag is in error
   * - 6
     - MEM_ERR
     - A memory error hit the encoder's payload fetch or output write

6. Job flow
===========

6.1 Descriptor rings
--------------------

Ring 0 has the highest priority. The ring is empty when RING_CONS equals
RING_PROD, and the host keeps one entry unused. While CTRL.enable and the
ring's enable bit are set, the block fetches entry RING_CONS from
RING_ADDR + 64 RING_CONS whenever the ring is not empty and the pending pool
has room for that ring, serving rings with work in priority order. While
that descriptor waits to enter the pool, the entry after it can be fetched
as well (section 6.2). RING_CONS advances when the descriptor has entered
the pool.

6.2 Pending pool
----------------

The pool holds 16 jobs. Each ring is guaranteed two entries and the other
eight are shared, so waiting jobs on one ring cannot lock out another. A
ring has room while it holds fewer than two jobs or fewer than eight shared
entries are taken.

Each ring has two descriptor buffers, so up to two fetched descriptors per
ring wait outside the pool. A fetch is issued only while its ring has room,
but a descriptor of a higher-priority ring can take that room before the
fetched one is handed over. Descriptors of one ring enter in ring order,
and one descriptor enters every second cycle at most, from the ring of
highest priority that has both a fetched descriptor and room. A descriptor
whose ring has room enters in the second cycle after the latest of the
last beat of its fetch, the entry of the descriptor ahead of it on its ring
and the cycle in which a job left the pool to make that room, unless a
descriptor of a higher-priority ring enters first. While a ring holds two
jobs and the shared entries are all taken, its next descriptor waits until
a job of the same ring leaves the pool by admission or rejection, or until
a shared entry frees.

On entry the code parameters are derived (section 3.1). A descriptor with a
field out of range, a list size above the build's limit, a first list size
not below L or a known bit at or above A included (section 5.1), or with a
deadline 2^30 cycles or more after the current cycle, is rejected with
INVALID. Every job in the
pool, in every cycle, is compared with the current cycle plus 8 (the
admission latency) plus the shortest decode time of its N, 2 op(n) + 10
cycles (or the encoder's compute time for an encode job). A job that can no longer finish by its deadline is
rejected with DEADLINE at once, whether it has just arrived or has waited
for its tag. The check of a new job starts in the fourth cycle after its
entry, once its parameters are derived, so a job that is already late when
it enters is rejected in that cycle. A rejected job leaves the pool in the
next cycle at the earliest, under the conditions of section 7. The
rejection is decided in the cycle in which the job leaves the pool, and
the ready cycle of its record counts from there (section 5.4).

6.3 LLR tags and generations
----------------------------

The intake keeps 16 tags. Each tag has a buffer address, a length, a mode,
an 8-bit generation and the flags armed, writing and error. The intake
takes TAG_ADDR, TAG_LEN and the mode of TAG_CFG when the tag is armed, so
a write to them counts from the next arm. An arm keeps the tag's
generation, and a tag stays armed until reset. A stream segment on an
armed tag is written to the tag's buffer (overwrite mode) or added to it
with saturation to -128 to 127 (accumulate mode). The handshake
of the first beat sets writing, which TAG_STATE shows from the next cycle,
and retires the current generation. When every write of the segment has its OKAY response, the
generation advances by one and writing clears. In this section the value
of a flag or generation in cycle c is the value TAG_STATE shows in cycle c.

A decode descriptor with tag_en names a tag t and a generation g. Let
d = (g - generation of t) mod 256, read as a signed 8-bit number. The job
is eligible when d = 0 and the tag is armed, not writing and not in error.
It is rejected with LLR_TAG when d < 0, when d = 0 and the tag is writing,
or when the tag is in error, whatever d. Otherwise, while d > 0 or the tag
is not armed, it waits.
A job without tag_en is eligible at once. The scheduler applies these rules
in cycle c to the tag's state of cycle c - 1.

The readers of tag t are the decode jobs on t with d = 0 that have not yet
finished rate recovery. The reader count of cycle c counts every such job
that is in the pool in cycle c, a descriptor included in the cycle it
enters the pool, with d taken against the generation of cycle c - 1.
TAG_STATE shows the reader count of the previous cycle.

The intake decides on a first beat in every cycle in which TVALID is high
and no segment is open, from the beat's TUSER tag t. It opens the segment
in cycle c when all of the following hold:

- tag t is armed in cycle c,
- tag t is not writing in any of the cycles c - 3 to c,
- the reader count of tag t of cycle c - 2 is zero,
- no arm of tag t is waiting or applied in cycle c,
- the intake has packed every beat of its previous segment into memory
  beats and has fewer than four segments whose write bursts it has not
  yet all requested.

TREADY is then high in cycle c + 1, in which the first beat is taken. When
tag t is not armed in cycle c and no arm of t is waiting or applied in c,
the segment is opened for dropping instead, with the same timing. Otherwise
TREADY stays low in c + 1 and the decision is made again. A segment is open
from the cycle after its decision up to and including the cycle in which
its TLAST beat is taken, and the next first beat is decided in the cycle
after that at the earliest. The three cycles in which a tag stays closed
after writing clears let the reader count take in the jobs that the new
generation makes readers, because the count reaches the intake through
two registers.

The rule closes the race between a new reader and a segment that is about
to open. A job that becomes a reader of tag t in cycle r (it enters the
pool in r, or in r the scheduler first sees the generation that makes its
d zero) holds every segment of t that has not been decided by cycle r + 1,
until its rate recovery has finished. A segment of t decided in cycle
r + 1 or earlier is not held by that job. If that segment retires the
job's generation, the job finds its tag writing, or its generation passed,
before it can be selected, and it is rejected with LLR_TAG. LLRs are
therefore never changed under a job that still needs them.

An arm of tag t is waiting from the cycle after the later of the AW and W
handshakes of its TAG_CFG write up to and including the cycle in which it
is applied, and TAG_STATE shows it from the cycle after that. An arm is
refused when, in the cycle it is applied, the tag has a segment open
(including a segment being dropped), is writing, or had a non-zero reader
count two cycles earlier. An arm and a first beat of the same tag that
meet therefore resolve in favour of the arm. The beat waits, and it is
decided again in the cycle after the arm is applied, with the tag as the
arm left it. A segment decided before the arm started waiting is not held
by the arm, and the arm is refused if that segment is still open or
writing when the arm is applied.

A segment with a length or memory error keeps its generation. Writing still
clears after its last response, and the error flag stays until the tag is
armed again. Bytes past TAG_LEN are never written, and after an early TLAST
the remaining beats of the segment's bursts are written with all strobes
off.

6.4 Selection, recovery sharing and job slots
---------------------------------------------

Among the eligible jobs that can be placed now (a matching half, or a free
half and job slot) the scheduler picks the lowest ring number, then the
earliest deadline, then the oldest. A job that cannot be placed yet does not
hold back one that can. The job's recovery key is its LLR
address, tag, generation, E, N, rate-matching mode, channel-interleaver flag
and LLR shift. Each core has two recovered-LLR buffer halves, each free,
loading, full or in error, with a count of sharers. A job whose key matches
a loading or full half that has at least one sharer joins it and runs on
that core. A loading half whose sharers have all finished or been rejected
is never joined, and it becomes free when its load is complete. A job joins a half
when it is bound to the core, which needs a free job slot there, so at most
two jobs share a half at a time. A job that is not yet bound is not a sharer,
and an error on the half does not touch it. A half
becomes free again after its last sharer has finished or been rejected and
its load is complete.

A job that joins no half is placed on a core that has both a free job slot
and a free half, and rate recovery fills that half. A core is free now when
it has no unfinished admitted job and no bound job waiting for admission.
The candidate cores are ranked in the following order:

1. cores that are free now,
2. cores with no bound job waiting, by the predicted finish of their
   unfinished admitted job (the job admitted last), earlier first,
3. cores with a bound job waiting.

Every tie goes to the lowest core number. A job that has finished or has
not been admitted is never compared, so placement does not depend on the
absolute value of cycle_count_i. The same jobs are placed on the same cores
whether the count starts at 0 or at 0x9000_0000. The rule is the same for
two and three cores. In a two-core build it differs from release 1.4 only
when core 0 has a bound job waiting and core 1 has none but is not free
now, where release 1.4 took core 0 and this release takes core 1.

Jobs posted together on an idle block therefore start on different cores,
so two such jobs run at once in a two-core build and three in the
three-core build. The two segments of a segmented job can run on two cores
at once in the same way.

Each core has two job slots. Code construction fills a slot with the job's
node map, information table and parameters and returns the decode cycle
count D (section 3.8).

6.5 Prediction and admission
----------------------------

A job is admitted when its half is full, its slot is constructed and a
result slot is reserved for it. Its predicted start S is the later of the
current cycle plus 8 and the predicted finish of the previous job admitted
on the same core plus 4. The previous finish counts only while that job has
not finished. The predicted finish is F = S + D_w, with the worst-case
decode time D_w of section 3.8 (D for a fixed-list job). An adaptive job
with S + D_w later than its deadline, but S + D not, runs as a fixed-list
job with one attempt at L instead, so F = S + D and its list_used is L. A
job with S + D later than its deadline is rejected with DEADLINE and never
runs. Otherwise the core starts the job in the cycle in which
cycle_count_i equals S, and the selection of its last attempt completes in
the cycle in which cycle_count_i equals F_k. That cycle is the job's
actual finish. It equals F for a fixed-list job and for an adaptive job
that runs all its attempts. D follows the cost table of the build (section
3.8), so a job that meets its deadline in the small-cell build can be
rejected with DEADLINE in the L=16 build, whatever its L. The traceback of
the chosen path and the result writes come after it and are not part of
the timed decode.

The result writer has RES_SLOTS result slots, 4 in a two-core build and 8
in the three-core build. A job without a reserved result slot is never
admitted. Eight slots let every core of the three-core build hold one
running and one admitted job, each with its own reserved slot.

While the job admitted last on a core is an unfinished adaptive job, the
next job for that core is held and not admitted. The hold ends when that
job finishes, or a few cycles before the current cycle plus 8 reaches its
predicted finish plus 4, whichever comes first. A held job therefore never
starts later than it would without the hold, and after an early finish it
is admitted with the finished job no longer counted. A held job does not
hold back a job that can be placed on another core. A job that runs as a
fixed-list job after the fallback above holds no other job.

A restart never meets a scheduler start on one core. While a job is
unfinished, the next job on its core is given an S of at least its
predicted finish plus 4, which lies after every restart of it, and once
the job has finished it has no restart left.

The two segments of a segmented UCI job are admitted in one decision, when
both are ready. Each segment has its own D and D_w. The later of their
predicted finishes is checked against the deadline, and both are admitted
or both are rejected with one record. When that check fails with D_w and
passes with D in its place, both segments run as fixed-list jobs. Segment 2
on the same core as segment 1 is admitted in the same decision, so it keeps
its S when segment 1 finishes early, and the core stays idle until then.

An encode job's payload is fetched and its frozen set constructed before
admission. S is the later of the current cycle plus 8 and the previous
encode finish plus 4, and F = S plus the encoder's compute time (section
3.8). The coded bits are written after F.

6.6 Interrupts
--------------

IRQ_STATUS[0] sets when the count of completion entries written since it
last set reaches IRQ_COALESCE, or at a slot strobe when the count is at
least one. The count is compared with IRQ_COALESCE in every cycle, so
lowering IRQ_COALESCE to or below the entries already counted sets the bit
at once. IRQ_STATUS[1] sets when any bit of ERR_STATUS sets. irq_o is high
while any bit of IRQ_STATUS AND IRQ_MASK is set.

7. Errors
=========

The following table gives the effect of every error.

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
     - ERR_STATUS bit
   * - Invalid descriptor field or job type, including a list size above
       the build's limit, a first list size not below L and a known bit at
       or above A (decode jobs)
     - Record with INVALID
     - none
   * - Deadline unreachable at pool entry, while waiting or at admission
     - Record with DEADLINE
     - none
   * - Memory error on a descriptor fetch
     - Ring halted, ERR_DESC holds the address, error interrupt. Clearing
       the ring enable clears the halt, and enabling it retries the entry.
     - 0
   * - Memory error on an LLR fetch
     - Outstanding beats drained and discarded, the owner and every sharer
       of the half get LLR_FETCH, the half frees after the last of them
     - 1
   * - Tag length mismatch, segment on an unarmed tag
     - Tag in error, jobs on it get LLR_TAG, rest of the segment dropped
     - 2
   * - Intake memory error
     - Tag in error, jobs on it get LLR_TAG
     - 3
   * - Arming a tag with readers, a segment in progress or a TAG_LEN of 0
       or above 8192
     - Write refused, ERR_TAG holds the tag
     - 4
   * - Memory error on a record, payload or completion write
     - ERR_RESULT holds the address, record dropped
     - 5
   * - Memory error on an encoder fetch or write
     - Record with MEM_ERR
     - 6
   * - RING_ADDR or RING_SIZE write while the ring's enable bit is set,
       whatever CTRL.enable, or CPL_ADDR or CPL_SIZE write while
       CTRL.enable is set
     - Write ignored
     - 7
   * - All paths of the last attempt fail CRC
     - Record with CRC_FAIL and the best-metric payload of that attempt
     - none

A full completion ring stalls the result writer, which holds its result
slots and so stops admission. How many jobs are still admitted after the
ring becomes full is free, and nothing is dropped.

The records of rejected jobs wait for the result writer in a queue of four
entries. An entry is taken in the cycle in which the job leaves the pool
and can be taken again from the second cycle after the writer takes its
record. One entry is kept for the DEADLINE record that an admission in
progress can still produce. A rejected job therefore leaves the pool in the
first cycle in which at least two entries are free, no admission commits
and the scheduler's record queue has three free places, and rejected jobs
leave one per cycle, lowest pool entry first. While all four entries are
taken, no job is admitted. The record of an admitted job never waits
behind a rejected one on its way to the result writer, which then writes
records in the order of section 9.

Rate recovery reads up to four jobs ahead. It accepts up to four requests
behind the job that loads and issues the reads of each as soon as the reads
of the one before it are out, all on one read ID, so the beats return in
read order and a beat belongs to the oldest job that is still owed beats.
A memory error on a beat puts that beat's job in error and stops all reads.
The jobs ahead of it already have all their beats and finish normally. Once
the failed job is the oldest, every beat still due, those of later jobs
included, is accepted and discarded until no burst is outstanding, the
failed job is reported with LLR_FETCH, and every later job is read again
from its first beat. None of their beats read before the error is used.

8. Reset
========

rst_ni resets the whole block: every unit returns to idle, every queue
empties, tags become unarmed with generation 0, and all registers return to
their reset values. rst_ni is also the reset of the three AXI interfaces, so
the host's register port, the memory and its interconnect, and the stream
source must be reset with the block, as the AXI protocol requires. The block
has one reset domain, so no part of it can be reset alone.

A job that is in a core when rst_ni falls is lost with every other job in
the block, and no record or completion entry is written for it. This holds
for an adaptive job in any attempt and in a restart gap.

While rst_ni is low and for two cycles after it rises, the register port,
the memory port and the stream accept nothing and issue nothing (all READY
and VALID outputs low). The first transfer offered after that is accepted
normally. On the stream, counting as cycle 1 the first cycle at whose end
rst_ni is sampled high, a first beat offered in cycle 3 or later is decided
in the cycle it is offered, and TREADY can rise in the next cycle (section
2.3).

9. Concurrent requests
======================

The following table gives the outcome where two requests meet on one
register, tag or resource in the same cycle.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - RING_PROD written while the block decides a fetch from that ring
     - The fetch decision uses the old value and the new one counts from
       the next cycle. The order is free.
   * - RING_ADDR or RING_SIZE written while the ring's enable bit is set
     - Ignored, ERR_STATUS bit 7
   * - Tag armed while it has readers or a segment in progress
     - Refused, ERR_STATUS bit 4 (cycles in section 6.3)
   * - First beat of a segment while the tag has readers
     - Beat held (TREADY low) until the reader count of two cycles
       earlier is zero (section 6.3)
   * - First beat offered in the cycle after a TLAST beat, on any tag
     - TREADY low in that cycle. The beat is decided on its own tag and
       taken one cycle later at the earliest.
   * - Arm of a tag waiting or applied in the cycle a first beat of that
       tag is offered
     - The beat waits. It is decided again in the cycle after the arm is
       applied, with the new configuration.
   * - Arm of a tag applied in the cycle after the tag's segment is
       decided
     - The segment is open, the arm is refused, ERR_STATUS bit 4
   * - Job becoming a reader of a tag in cycle r while a first beat of
       that tag is offered
     - A segment decided in cycle r + 1 or earlier goes ahead, and a job
       whose generation it retires is rejected with LLR_TAG. A segment not
       yet decided in r + 1 is held until the job has finished recovery.
   * - Segment finishing while a descriptor naming the new generation enters
       the pool
     - The job becomes eligible no earlier than the second cycle in which
       TAG_STATE shows the new generation
   * - Two jobs with the same recovery key
     - They share one half and one recovery. The order of their decodes
       follows selection.
   * - Completion ring full
     - The result writer waits, nothing is dropped
   * - Memory error on a shared recovery
     - Every sharer gets LLR_FETCH, other halves are not affected
   * - Two requesters on one memory channel
     - Round robin per channel. The order is free.
   * - W1C write to IRQ_STATUS or ERR_STATUS in the cycle a bit sets
     - The new event wins and the bit stays set
   * - CTRL bit 5 written while a decode runs
     - The core's gating follows the new value from the second cycle
       after the write. The job's record and finish do not change.
   * - Restart of an adaptive job and a scheduler start on the same core
     - Cannot occur (section 6.5)
   * - Several results ready at the result writer in the same cycle
     - Records are written in the order in which they became ready
       (section 5.4). Records that became ready in the same cycle go by
       the lowest core number, then the lower job slot, then the encoder,
       then the reject queue. A segmented record becomes ready when both
       segments are complete and takes the place of its segment 1.
       Completion entries follow the order of the records. From the cycle
       in which a record becomes ready, the result writer takes at most
       2 NUM_CORES + 5 records ahead of it (11 with three cores, 9 with
       two), counting the record that the writer holds in that cycle. At
       most 2 NUM_CORES + 5 + RES_SLOTS completion entries of other records
       (19 and 13) are written from that cycle up to its own entry.
   * - Early finish of an adaptive job while the next job for its core
       waits for admission
     - The next job is held until the finish (section 6.5), so its S
       never counts the finished job

10. Build parameters
====================

A build is set by its package ``gw_cfg_pkg`` and by a few values of the
shared packages and units. The following table gives each value in the
four builds and the range in which the RTL may be built. Values marked
unused do not reach ``gw_core``, the only unit of the layout build.

.. list-table::
   :header-rows: 1

   * - Value
     - Handset
     - Small cell
     - L=16
     - Layout
     - Legal range
   * - Lanes per path (LANES)
     - 64
     - 64
     - 64
     - 8
     - Power of two from 8 to 64, and at least NMAX_DEC / 16. A channel
       buffer row holds at least one group of 8 LLRs in each half, and a
       stage memory has a 4-bit row index, so a stage spans at most 16
       rows. Wider lanes were not examined.
   * - List size limit (LMAX)
     - 8
     - 8
     - 16
     - 2
     - 1, 2, 4, 8 or 16. The candidate sorter and the selection reduce
       in halving trees, so the limit is a power of two. A slot index is
       3 bits wide up to LMAX = 8 and 4 bits wide at 16.
   * - Fork period (FORK_CYCLES)
     - 3
     - 3
     - 4
     - 3
     - 3 or 4 for LMAX up to 8, and 4 at LMAX = 16, where the sort of 32
       candidates needs a fourth pipeline stage. It is C_fork of the cost
       table (section 3.8).
   * - Selection cost (SELECT_CYCLES)
     - 6
     - 6
     - 6
     - 6
     - 6
   * - Largest decode N (NMAX_DEC)
     - 512
     - 1,024
     - 1,024
     - 128
     - Power of two. In ``gw_top`` it is 512 or 1,024, and 1,024 when UCI
       decoding is enabled, because the descriptor check does not compare
       N with NMAX_DEC and so the limit must cover the largest code of
       every enabled decode type. ``gw_core`` alone takes 32 to 1,024.
   * - Largest encode N (NMAX_ENC)
     - 1,024
     - 512
     - 512
     - 128, unused
     - 512 or 1,024, and 1,024 when UCI encoding is enabled, for the same
       reason.
   * - Decoder cores (NUM_CORES)
     - 2
     - 3
     - 2
     - unused
     - 2 or 3 in ``gw_top``, whose elaboration stops with an error at 1
       and 4. The core number is 2 bits wide (CORE_W) in every build, and
       the record holds it in core_num (section 5.3).
   * - Job types (DEC_TYPES, ENC_TYPES)
     - Decode DCI and PBCH, encode UCI
     - Decode UCI, encode DCI and PBCH
     - Decode UCI, encode DCI and PBCH
     - Decode UCI
     - Any set of the types of section 5.2. A job of a disabled type is
       rejected with INVALID.
   * - Decoder CRC width (DEC_CRC_W)
     - 24
     - 11
     - 11
     - 11
     - 24 when DCI or PBCH decoding is enabled, otherwise 11 or 24. It is
       the width of the CRC column of the information table.
   * - Build number (BUILD_ID)
     - 1
     - 2
     - 4
     - 3
     - 1 to 15, read in BUILD[3:0]
   * - Macro threshold in bits (MACRO_MIN_BITS)
     - 4,096
     - 4,096
     - 4,096
     - 512
     - Any. It only chooses which ``gw_ram_1p`` arrays are built from
       macros in the layout flow.
   * - Pending pool entries (POOL_SIZE)
     - 16
     - 16
     - 16
     - unused
     - 4 POOL_RSVD to 30. The reserved entries of the four rings must fit,
       and the pool occupancy and a tag's reader count, which also counts
       an arriving job, are 5 bits wide.
   * - Reserved pool entries per ring (POOL_RSVD)
     - 2
     - 2
     - 2
     - unused
     - 1 to POOL_SIZE / 4. Without a reserved entry a ring can be locked
       out (section 6.2).
   * - Recovery read FIFO (``gw_recovery_fetch`` FIFO_DEPTH)
     - 32
     - 32
     - 32
     - unused
     - Power of two from 8 (one read burst, reserved before it is issued)
   * - Intake accumulate-read FIFO (``gw_intake_pack`` READ_DEPTH)
     - 32
     - 32
     - 32
     - unused
     - Power of two from 16 (one read burst, reserved before it is issued)
   * - Intake write FIFO (``gw_intake_write`` DATA_DEPTH)
     - 32
     - 32
     - 32
     - unused
     - Power of two from 32. A write burst of 16 beats is requested only
       when all its beats are queued, and the queue keeps 2 beats of
       margin.
   * - Result slots (RES_DEPTH) and live records (RES_LIVE)
     - 4, 4
     - 8, 8
     - 4, 4
     - unused
     - RES_SLOTS only, which is 4 with two cores and 8 with three (the
       job slots of all cores rounded up to a power of two). The two are
       sized together and other values were not examined.
   * - Rings, tags, job slots per core, halves per core
     - 4, 16, 2, 2
     - 4, 16, 2, 2
     - 4, 16, 2, 2
     - 2 job slots and halves
     - Fixed by the register map (section 4.2) and the descriptor and
       record fields (section 5)

The FIFO depths are powers of two because their pointers wrap. The other
FIFOs of the block are sized inside their units from the values above.

Lanes, list size limit, fork period, the two largest N and the pool sizes
outside their ranges stop elaboration with an error, and so does a core
count other than 2 or 3 in ``gw_top``. ``make elab`` elaborates
``gw_top``, or ``gw_core`` for the decoder values, with slang at the ends of every range
above and just outside them (``scripts/corners.py``), and lints the
``gw_core`` corners with Verilator. Just outside the list size and fork
period ranges it elaborates LMAX = 3, LMAX = 32, LMAX = 16 with a fork
period of 3, and fork periods of 2 and 5. It elaborates ``gw_top`` with
2 and 3 cores and checks that 1 and 4 cores are refused. The
FIFO depths are elaborated in their own units. Only the four builds are
simulated, so the other values of each range are checked by elaboration
alone.

The adaptive list size adds no build value. A job has at most
log2 LMAX + 1 attempts, which is 5 at LMAX = 16 and fits the 3-bit attempt
count of ``gw_pkg`` (ATTEMPT_W). With LMAX = 1 only first list size 0 is
legal.
