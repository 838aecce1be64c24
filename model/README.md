# Guwahati-SCL Reference Model

## 1. Model

The package `gwmodel` is the transaction-level reference model of the
decoder and encoder. It is written from the interface specification
(sections 3.1 to 3.8 and 5) and from 3GPP TS 38.212 as py3gpp implements
it. The reliability sequence, the sub-block interleaver pattern, the input
interleaver pattern and the CRC polynomials are read from py3gpp when the
model runs. Expected values in every unit and top-level test come from this
model.

The modules are listed in the following table.

| Module         | Contents                                                                  |
|----------------|---------------------------------------------------------------------------|
| `tables`       | Tables read from py3gpp, CRC remainder, CRC columns col(k), DCI residue S_1 |
| `params`       | `code_params` (N, rate matching, CRC, PC, segmentation), `fields_ok`, attempt list sizes and times, known bits of a segment |
| `construct`    | Frozen, information, PC and known leaves, node map, information table, params word, decode cycle count |
| `encoder`      | CRC attach with RNTI mask, input interleaver, PC bits, polar transform, bit selection, channel interleaver, segmentation, encoder compute time |
| `ratematch`    | Fixed-point rate recovery, and a floating-point recovery for the error-rate reference |
| `scl`          | List decoder (fixed point, wide integer or floating point), with or without node shortcuts, selection, and the same decoder over a batch of frames |
| `decoder`      | `decode` and `decode_cycles` for a whole job, both segments of UCI, attempt by attempt for an adaptive job |
| `job`          | Descriptor and result record words, predicted and actual finish of a segment |
| `cases`        | Case files of the core, construction and recovery testbenches             |
| `bler`         | AWGN error-rate sweep, fixed point against floating point                  |

The fixed-point decoder follows the specification bit for bit at every
list size from 1 to 16: 6-bit channel LLRs, 8-bit internal LLRs, 12-bit
path metrics and 20-bit absolute metrics, all saturating, ordering of candidates by (infinite flag,
metric, candidate index), normalization to slot 0 after every fork, and
selection of the lowest-numbered passing slot. The same code runs without
saturation on wide integers (equivalence test) and on floating point. The
floating-point CA-SCL (`scl.FLOAT`) uses min-sum F and the same path
metric, so the error-rate gap measures quantization alone. Every decode
result also carries `saturations`, the number of times a live path metric
was clipped at 2^12 - 1, and `peak_metric`, the largest unclipped live
metric of the decode. `scl.FLOAT_LLR`
uses the exact F and the exact path metric, and `scl.FLOAT_EXACT` the exact
F with the hardware-friendly metric.

`scl.decode_batch` runs one walk of the tree for a whole batch of frames of
the same code, with a leading frame axis on every per-path array, and then
selects per frame with the frame-by-frame code. It gives the same results
as `decode_segment` (test `model_batch`) and is about fifteen times faster
at 200 frames, so the error-rate sweep uses it.

## 2. Use

The package needs Python 3.11, NumPy and py3gpp 0.6.0 (`make setup`). Put
`model` on `PYTHONPATH`. The main calls are shown below.

```python
from gwmodel import decoder, encoder, params

bits = encoder.encode(0, payload, 432, rnti=0x4A3B)
result = decoder.decode(0, llr_bytes, 40, 432, 8, rntis=(0x4A3B,))
cycles = decoder.decode_cycles(0, 40, 432, (True, True, True))
```

The decode cycle count depends on the fork cost of the build, which
`construct.build`, `decoder.decode` and `decoder.decode_cycles` take as
`fork=` (default 3, `params.BUILDS[name]["fork"]` for a build). It does not
depend on L.

Shortcut enables are four flags in the order of CTRL bits 1 to 4 (Rate-0,
Rate-1, repetition, SPC), and three flags leave SPC off.
`construct.SHORTCUTS_ALL` sets bits 1 to 3, `construct.SHORTCUTS_SPC` all
four and `construct.SHORTCUTS_NONE` none.

`decode` returns `status`, `rnti_idx`, `metric`, `gap`, `payload` (A bits)
and `cycles` (D of segment 1), and `metric2`, `gap2` and `cycles2` for a
segmented UCI job.

A job with a first list size L_1 (descriptor word 0, bits [31:28]) is
decoded with `decode(..., first_list=L_1)` or `decode_adaptive(job_type,
llr_mem, a, e, L, L_1)`. Each segment is decoded with the fixed-point list
decoder at the list sizes of `params.attempt_lists(L_1, L)` in turn and
stops at the first attempt whose status is OK, which for DCI is a pass for
any RNTI entry. The result fields above are those of the last attempt, and
the keys of the following table are added. The value `first_list=0` (the
default) gives exactly the decode of a fixed-list job, with one attempt at
L. A nonzero L_1 that is not below L raises `ValueError`, because the block
rejects such a job with INVALID (`params.fields_ok(..., first_list=L_1)`).

| Key             | Segment 2       | Value                                                          |
|-----------------|-----------------|----------------------------------------------------------------|
| `list_used`     | `list_used2`    | List size of the last attempt (L for a fixed-list job)         |
| `attempt`       | `attempt2`      | Index k of the last attempt, from 1                             |
| `attempt_count` |                 | Attempt count a of the job                                      |
| `finish`        | `finish2`       | F_k - S = k D + 4 (k - 1)                                       |
| `worst`         | `worst2`        | D_w = a D + 4 (a - 1)                                           |

Known payload bits are given as the descriptor words, `decode(...,
known_mask=M, known_value=V)` with bit i of M and V for payload bit a_i.
Value bits outside the mask are ignored. A mask bit at or above A raises
`ValueError`, because the block rejects the job with INVALID
(`params.fields_ok(..., known_mask=M)`), and encode jobs ignore both words.
`params.known_of_segment(params, M, V, seg2)` gives the 33-bit mask and
value of a segment by CRC input index, shifted up by one in segment 1 of a
segmented job with a filler bit and zero in segment 2. `construct.build`
takes these 33-bit forms as `known_mask` and `known_value`, while
`decode_cycles(..., known_mask=M, known_value=V, seg2=False)` takes the
descriptor words. `decode` adds `mismatches`, the number of known bits at
which the chosen path's hard decision differed from the given value, and
`mismatches2` for segment 2 of a segmented job. Each attempt of an adaptive
job starts from zero counts, and the counts of the last attempt are
returned. Section 10 gives the rules.

`params` holds the attempt rules as `next_list(size, L)`,
`attempt_count(L_1, L)` (1 when L_1 is 0), `attempt_cycles(D, a)` for D_w
and `finish_offset(D, k)` for F_k - S. `job.descriptor_words(**fields)`
and `job.record_fields(words)` pack and unpack descriptor and record words
by the field names of the register header (`first_list`, `list_used`,
`list_used2` among them), and `job.predicted_finish(S, D, L_1, L)` and
`job.actual_finish(S, D, k)` give the finish cycles of a segment started
at cycle S. `job.admit(S, deadline, D, L_1, L)` returns the status at
admission (OK or DEADLINE), the first list size the job runs with and its
predicted finish. A job whose D_w misses the deadline while D meets it
runs as a fixed-list job at L, so the first list size returned is 0. For a
segmented job, `job.admit_segmented(S, deadline, D, L_1, L, second_start)`
takes the same decision for both segments on the later finish and returns
both starts and finishes. Without `second_start`, segment 2 runs on the
core of segment 1 and starts 4 cycles after its predicted finish.

The case generators are run as follows.

```
python3 -m gwmodel.cases core      --build handset   --count 40 --seed 1 --shortcuts all    --out DIR
python3 -m gwmodel.cases construct --build smallcell --count 40 --seed 1 --shortcuts random --out DIR
python3 -m gwmodel.cases recovery  --build smallcell --count 40 --seed 1 --out DIR
python3 -m gwmodel.cases core      --build layout    --count 40 --seed 1 --shortcuts random --out DIR
python3 -m gwmodel.cases core      --build l16       --count 40 --seed 1 --shortcuts spc    --out DIR
```

The option `--first-lists 1,2,4` makes the core cases adaptive, as
described in section 3.1.

The shortcut modes are `none`, `all` (CTRL bits 1 to 3), `random` (bits 1
to 3 drawn per case), `spc` (bits 1 to 4) and `spc_random` (bit 4 set, bits
1 to 3 drawn). The options `--n-log2 6,7,9` and `--list-sizes 1,2,8`
restrict the drawn codes and list sizes. The generator exits with status 1 when it cannot draw
the requested number of cases (a DCI code never has N = 32, for example).

The builds are held in `params.BUILDS` with the values of their build
packages, listed in the following table. Cases of a build use only its
decode types, N up to its largest decode N, L up to its list size limit and
the decode cycle count of its fork cost and the shortcut limit of its lane
count P. Without `--list-sizes`, the handset and small-cell builds draw L
from 1, 2, 4 and 8, the L=16 build from 1 to 16 and the layout build from
1 to 2.

| Build       | Decode types | Encode types | Largest N (decode, encode) | Cores | LMAX | P (lanes) | Fork cost |
|-------------|--------------|--------------|----------------------------|-------|------|-----------|-----------|
| `handset`   | DCI, PBCH    | UCI          | 512, 1024                  | 2     | 8    | 64        | 3         |
| `smallcell` | UCI          | DCI, PBCH    | 1024, 512                  | 2     | 8    | 64        | 3         |
| `l16`       | UCI          | DCI, PBCH    | 1024, 512                  | 2     | 16   | 64        | 4         |
| `layout`    | UCI          | DCI, PBCH    | 256, 128                   | 1     | 2    | 8         | 3         |

`fields_ok` takes the descriptor's 4-bit list field as `list_size`. The
values 1 to 15 are the list size, and 0 stands for 16 in a build whose list
size limit is 16 and is INVALID in every other build and without a build.
The size 16 itself is also accepted and read as field 0.
`params.list_field` and `params.list_size_of` convert between the two.

## 3. Case files

Every file holds one item per line, fields separated by single spaces, hex
without prefix and written most significant digit first. A 192-bit slot
write is the data field of `gw_pkg::slot_wr_t`.

### 3.1 Core cases (`core.txt`)

A core job is written as the following lines.

| Line                                               | Contents                                                       |
|----------------------------------------------------|----------------------------------------------------------------|
| `job <index>`                                      | Job number in the file                                         |
| `slot <s> half <h> list <L> rnti <count> <r0> <r1> <r2> <r3>` | Job slot (index mod 2), buffer half, list size, RNTI list (count 0 for PBCH and UCI) |
| `wr <mem> <addr> <data>`                           | Node map words (mem 0), information table words (mem 1), params word (mem 2) |
| `llr <group> <data>`                               | N/8 groups of eight 6-bit LLRs, LLR 0 in bits 5:0, code-bit order |
| `expect <status> <rnti_idx> <metric> <gap> <cycles> <a_seg>` | Metric 20-bit hex, gap 16-bit hex, D and a_seg in decimal |
| `adaptive <first> <list_used> <k> <a> <D>`         | Only with `--first-lists`, all decimal                         |
| `payload <hex>`                                    | a_seg bits, bit 0 is payload bit 0                              |
| `end`                                              | End of the job                                                 |

Jobs are drawn at random from the build's decode types and sizes, encoded
by the model and sent through an AWGN channel at Eb/N0 of 0 to 5 dB above
the code rate, so CRC passes and failures both occur. A segmented UCI job
gives one of its segments. When at least 16 jobs are requested and N = 64
is allowed, the file opens with the two tie cases of section 7, each once
with the Rate-1 shortcut and once with the full tree (four jobs at N = 64
on a leaf pattern that is not a 3GPP one, leaves 0 and 1 frozen and leaves
2 and 3 information). When at least eight jobs are requested, the next
four are directed: all-zero LLRs, saturated LLRs with 10 % of the signs
flipped, and two jobs with LLRs of -1, 0 and +1 only (many metric ties).

In the modes `spc` and `spc_random` with at least 16 jobs, the tie cases are
followed by the SPC cases of section 7: the three node vectors of design
review SR-SPC-2, each once with SPC on and once with the full tree (N = 64,
leaf 0 frozen and leaves 1 to 3 information, so node N/4 is an SPC node
that sees the F of each residue class mod 4 of y), and in the handset build
four jobs of the SR-SPC-1 DCI code (A = 140, E = 864) with SPC on, at the
smallest and largest L and at high and low SNR.

With `--first-lists`, every job draws its first list size from the given
values below its L, or is a fixed-list job (first list size 0) when no
value fits and for about one job in eight. The `expect` and `payload`
lines then hold the result of the last attempt, and the cycles field of
`expect` is the finish offset k D + 4 (k - 1) from the start, while the
`adaptive` line gives D of one attempt. The tie and SPC cases stay
fixed-list. The Eb/N0 of the random jobs is drawn from 0 to 3 dB above the
code rate instead of 0 to 5 dB, and six in ten random jobs that would pass
at their first attempt out of several are dropped, as are half of those
failing at every attempt, so that later attempts occur often. Three files
of 60 jobs (small-cell build, L of 2, 4 and 8, first list sizes 1, 2 and 4,
seeds 3 to 5) held 74 jobs passing at attempt 1, 30 passing at a later
attempt, 29 failing at every attempt and 47 fixed-list jobs.

### 3.2 Construction cases (`construct.txt`)

A construction case is written as the following lines.

| Line                                                                  | Contents                                      |
|-----------------------------------------------------------------------|-----------------------------------------------|
| `case <index>`                                                        | Case number                                   |
| `req <target> <slot> <job_type> <a_len> <e_len> <sc_rate0> <sc_rate1> <sc_rep> <sc_spc>` | Request, target 0 or 1 (core) |
| `wr <mem> <addr> <data>`                                              | Expected slot writes                          |
| `cycles <D>`                                                          | Expected decode cycle count                   |
| `end`                                                                 | End of the case                               |

The writes are listed as node map (address order), information table
(address order) and params word. The testbench should compare them by
memory and address, because the specification leaves their order free.

### 3.3 Recovery cases (`recovery.txt`)

A recovery case is written as the following lines.

| Line                                                                  | Contents                                                |
|-----------------------------------------------------------------------|---------------------------------------------------------|
| `case <index>`                                                        | Case number                                             |
| `req <core> <half> <llr_addr> <e_len> <n_log2> <rm_mode> <ibil> <llr_shift>` | Request, address in hex                          |
| `mem <address> <beat>`                                                | 16-byte aligned memory beats, byte 0 in bits 7:0        |
| `expect <group> <data>`                                               | N/8 expected groups, as in the core cases               |
| `end`                                                                 | End of the case                                         |

The beats cover every byte from llr_addr to llr_addr + E - 1, and the bytes
outside that range are random. Half of the segmented small-cell cases
start at in_addr + E_r (segment 2), which is in general not 16-byte
aligned.

## 4. Slot memory layout

The node map holds every node of the tree, 3 bits each, entry 0 unused and
zero. Word a of the node map holds nodes 64 a to 64 a + 63, node 64 a + j
in bits 3 j + 2 to 3 j. A leaf entry holds the leaf kind in bits 1:0 and,
for a known leaf, its value in bit 2. Each inner node carries its own class after the shortcut rules, so
nodes below a shortcut node are marked as well, although the walker never
visits them. An information-table entry is `gw_pkg::info_entry_t` (39 bits)
in bits 38:0 of its 40-bit field, and bit 39 is zero. The entry of a CRC
bit has `payload` 0 and `payload_idx` 0. Bits 38 and 37 hold `known` and
`known_value`, which are 0 except in the entry of a known leaf. The params word is
`gw_pkg::slot_params_t` in bits 101:0, with `last_pc` 0 when the code has
no PC bits and `crc_expected` equal to S_1 for DCI and 0 otherwise.

## 5. Model choices where the specification is open

The following table lists the rules that the model applies where the
specification gives none. Each is also reported to the integrator.

| Item                                   | Model rule                                                                  |
|----------------------------------------|-----------------------------------------------------------------------------|
| Shortest E                             | INVALID unless E_r >= K + n_PC, below it no frozen set exists               |
| Repetition folding order (UCI)         | Order of the LLRs in memory (`arrival="selection"` gives the other order)   |
| N above the build's largest N          | INVALID, in `fields_ok` with a build given (list size above LMAX likewise)    |
| Shortcut size with fewer than 64 lanes | At most P leaves, the stages whose F and G sources are registers              |
| Status CRC_FAIL                        | Slot 0, RNTI index 0                                                         |
| Metric offset                          | Saturates at 2^20 - 1, like the absolute metric                              |
| PC register in Rate-1, repetition and SPC shortcuts | Rotated only, it is never read after the last PC position       |
| SPC shortcut with the exact path metric | Refused (`ValueError`), the rule is defined for the hardware-friendly metric |
| Known mask on a CRC or filler bit in `construct.build` | Ignored, only payload bits of the segment become known leaves   |

## 6. Tests

The script tests below are listed in `dv/model/tests.toml`. Each runs in
well under a minute, except `model_known_equivalence`, which takes about
two minutes.

| Test                | Checks                                                                                   |
|---------------------|------------------------------------------------------------------------------------------|
| `model_py3gpp`      | CRC of all three polynomials, information sets, 28 DCI and PBCH codewords at N = 512 and E >= 512, UCI at N = 512 before the channel interleaver |
| `model_roundtrip`   | Hand-derived 38.212 cases, clean-channel encode and decode in every rate-matching mode, with PC bits and segmentation, wrong RNTI |
| `model_equivalence` | Shortcut walk against full-tree walk on 320 random codes (N = 32 to 1024) at every L from 1 to 16, at least 12 tie-free decodes per L, and the two directed tie cases |
| `model_cases`       | Every generator, read back and re-derived (core jobs decoded from the file's own tables, adaptive core jobs attempt by attempt, construction checked against the shortcut rules and a real codeword, known entries and leaves checked against the segment's mask and values, recovery recomputed through the encoder's forward mapping), in all four builds, with N, L and the cycle count checked against each build's limits, fork cost and P |
| `model_batch`       | `decode_batch` against `decode_segment` on 208 frames of six codes from -1 to 4 dB, fixed point at L up to 16 and every shortcut setting (SPC included) with the saturation counts, and both floating-point decoders |
| `model_spc`         | SPC shortcut against the full-tree walk on random codes and on single nodes at every L from 1 to 16, the SR-SPC-2 vectors and rejected rules, the SR-SPC-1 entry count, the node rules and the cost against the walk (section 7) |
| `model_builds`      | `params.BUILDS` against the values of every build package (fork and selection cost included), the build limits in `fields_ok`, and op(s) for each P |
| `model_adaptive`    | Attempt counts of the common settings (first list size 1, 2, 3, 4 and 8 at L of 2 to 16) and every attempt sequence up to 16, D_w and F_k against a cycle timeline, descriptor and record fields against the register header, the first-list INVALID rule in every build, 192 noisy DCI, PBCH and UCI decodes (segmented included) against fixed-list decodes at every attempt, CRC_FAIL at L when no attempt passes, the adaptive counts of the error-rate sweep against frame-by-frame decodes, and the l16 D and D_w |
| `model_known_construct` | Construction, node map, table and D with a zero mask against a table written by the release 1.5 model (600 codes, 80 decodes), SR-KB-1 and SR-KB-2, a_0 and a_31 with a filler bit, known entries, packing and cost on 128 codes, per-segment forms, the mask INVALID rule and the descriptor and record words |
| `model_known_equivalence` | Shortcut walk against full-tree walk with random masks and values on 1,200 codes (DCI, PBCH, UCI, UCI with PC bits, segmented UCI) at every L from 1 to 16, SPC on and off, mismatch counts included |
| `model_known_decode` | Directed known leaves, clean-channel decodes with correct and wrong values in every number format, adaptive and segmented, every live slot's metric and count replayed along its own decisions, batch against single frames |
| `model_known_times` | Worst-mask search of `gwmodel.known` against construction and against every mask of small codes, and the decode-time table of PBCH, one DCI and the rate-1/2 UCI code at N = 1,024 with the budgets at the largest D |
| `model_l16`         | List field encoding in `fields_ok` for every build (SR-L16-1), the cost table at fork 4, the decode time of section 8 against 3,500 cycles (SR-L16-3), selection and gap over 16 slots, batch against single frames at every L from 1 to 16, frames passing on slots 8 to 15, and the saturation count |

py3gpp 0.6.0 encodes only with N = 2^nmax and rate-matches only by
repetition, without the channel interleaver and without PC bits. It
therefore cannot check puncturing, shortening, N below 512, the UCI channel
interleaver, PC bits or segmentation. These are covered by the round trips
(encoder against an independent decoder path on a clean channel), by
hand-derived cases of TS 38.212 (triangular interleaver for E = 5,
pre-frozen sets for N = 32 with E = 20 and E = 28, PC register rule,
segmentation and n_PC_wm thresholds), and by the recovery read-back, which
inverts the encoder's forward mapping.

## 7. Shortcut equivalence

At wide integer widths (32-bit channel, 52-bit internal and 60-bit metric,
LLRs rounded from continuous values at 2^12 per unit), the shortcut walk
and the full-tree walk give the same decisions, metrics, syndromes and
results on every decode in which no fork met two equal candidate metrics.
Decodes with such a tie are counted and listed apart. L runs through 1
to 16 in turn, codes above L = 8 are UCI codes of the L=16 build, and
further codes are drawn for any L with fewer than 12 tie-free decodes. The
test command (`python3 dv/model/check_equivalence.py --codes 320
--per-list 12 --seed 5`) gave 301 tie-free decodes (17 to 20 per L) without
a mismatch, and 19 tie-affected decodes, none of which differed. With the
specification's tie rule at production widths the two directed cases give
the results in the following table.

| L | Node alpha | Shortcut walk (x, metric)     | Full-tree walk (x, metric)     |
|---|------------|-------------------------------|--------------------------------|
| 1 | (0, -3)    | (0, 1), 0                     | (1, 1), 0                      |
| 2 | (3, 3)     | (0, 0), 0 and (0, 1), 3       | (0, 0), 0 and (1, 0), 3        |

The SPC shortcut is checked by `model_spc` in the same way. Every code is
decoded with SPC on (the other enables drawn at random) and with the full
tree, at L drawn from 1 to 16 (UCI codes of the L=16 build above L = 8),
and the codes are drawn until every node size m of 4 to 64 and every L of
1 to 16 occurs in at least three tie-free decodes. High-rate DCI codes are
added so that the handset build also decodes a 64-leaf SPC node at each of
its list sizes. A decode counts as tie-affected when
a fork met two equal candidate metrics in either walk or when two positions
shared the smallest magnitude at an SPC entry. A second part enters single
SPC nodes of 4 to 64 leaves with random lists of one to L live paths and
compares the shortcut with a full-tree walk of the node's leaves written in
the test from the decoding rules. Ties become more frequent as L grows, so
a node size and L with fewer than 20 tie-free cases after 40 draws gets up
to 40 more. The test command (`python3
dv/model/check_spc.py --codes 240 --per-pair 3 --node-cases 40 --seed 7`)
gave the figures in the following table.

| Part                       | Tie-free cases | Mismatches | Tie-affected (differing) |
|----------------------------|----------------|------------|--------------------------|
| Random codes, every build  | 283            | 0          | 59 (1)                   |
| Single nodes, m 4 to 64    | 2,875          | 0          | 334 (25)                 |

The three node vectors of design review SR-SPC-2 give the lists below
(word x_0 to x_3, absolute metric), in the full tree, with the rule of the
specification and with the rejected rule named in the last column. On
2,000 random tie-free single-path nodes (m 4 to 16, L 1 to 16) the rule of
the specification never differed from the tree, while the rejected rules
differed in 1,262 (code-bit order, last bit by parity), 1,018 (forks on
positions 0 to m - 2) and 1,863 cases (penalty abs(alpha_j) only).

| L | Node alpha     | Full tree and specified rule              | Rejected rule                              |
|---|----------------|-------------------------------------------|--------------------------------------------|
| 1 | (1, 3, 4, -2)  | 1001, 1                                   | 0000, 2 (code-bit order, parity last)      |
| 2 | (1, 5, 6, 2)   | 0000, 0 and 1001, 3                       | 0000, 0 and 1100, 6 (forks on 0 to m - 2)  |
| 4 | (1, 2, 3, 5)   | 0000, 0; 1100, 3; 1010, 4; 0110, 5        | 0000, 0; 1100, 2; 1010, 3; 1001, 5 (penalty abs(alpha_j) only) |

With integer LLRs the position tie-break cannot match the tree in every
case. At L = 1 the node alpha (-6, 4, 4, 8) gives 1100 at metric 4 with SPC
on and 1010 at metric 4 in the full tree, and the tie is flagged. The DCI
code of design review SR-SPC-1 (A = 140, K = 164, E = 864, N = 512,
repetition, no PC) has 12 SPC shortcut nodes (seven of 4 leaves, three of
8 and two of 16) and 164 information entries with SPC on or off. Across the
eight settings of the other enables, an SPC node of m leaves costs the walk
14 to 16 cycles at m = 4 and 206 to 316 at m = 64, against 3 m + 1 (13 and
193) for the shortcut, so the shortcut is cheaper from m = 4 on.

## 8. Decode time in the L=16 build

The decode time D is the same at every L, because the cost table holds no
term in L. In the L=16 build every fork costs 4 cycles instead of 3, so the
rate-1/2 UCI code with N = 1,024 (A = 501, K = 512, E = 1,024) pays 512
cycles more than in the small-cell build, one per information bit. The
figures are given in the following table. They were computed with the
command below and are checked against the 3,500-cycle limit of design
review SR-L16-3 by `model_l16`, which also decodes a noisy codeword of this
code at L = 8 and L = 16 with fork 4 and compares the D of both results.

```
PYTHONPATH=model python3 -c "from gwmodel import construct as con, decoder; \
  print([decoder.decode_cycles(2, 501, 1024, flags, fork=fork) \
         for fork in (3, 4) for flags in (con.SHORTCUTS_ALL, con.SHORTCUTS_SPC)])"
```

| Build       | Fork cost | L         | D, Rate-0, Rate-1 and repetition | D, SPC as well | Limit |
|-------------|-----------|-----------|----------------------------------|----------------|-------|
| `smallcell` | 3         | 1 to 8    | 2,105                            | 2,010          | 3,500 |
| `l16`       | 4         | 8 and 16  | 2,617                            | 2,522          | 3,500 |

Without shortcuts the same code takes 4,706 cycles in the L=16 build
(4,194 in the small-cell build), so the limit is met only with the node
shortcuts on.

## 9. Error-rate sweep

### 9.1 Method

`make bler` runs `python3 -m gwmodel.bler` on two codes, a DCI with A = 100
(K = 124, E = N = 512) and a UCI with A = 501 (K = 512, E = N = 1024). Every
frame carries a random payload, is encoded by the model, sent as BPSK over
AWGN at the given Eb/N0 (Es/N0 = Eb/N0 A / E) and decoded by the three
decoders of the following table, all at the same list size L and on the
same frames. L is 8 unless `BLER_L` is set.

| Name    | Decoder                                                                                                       |
|---------|---------------------------------------------------------------------------------------------------------------|
| `fixed` | The model at the specified widths (6-bit channel, 8-bit internal, 12-bit metric), node shortcuts on, memory LLRs from the demodulator rule of the interface specification (section 3.2, s = 4, LLR shift 0) and fixed-point rate recovery |
| `float` | Reference: CA-SCL, min-sum F, exact G, hardware-friendly path metric, float64 LLRs 2y / sigma^2, floating-point rate recovery, node shortcuts on, same CRC, selection, list and tie rule |
| `exact` | CA-SCL, exact F = 2 atanh(tanh(a/2) tanh(b/2)), exact G, path metric ln(1 + exp(-(1 - 2u) alpha)), float64 LLRs, full-tree walk, same CRC, selection, list and tie rule |

A frame is in error when the status is not OK or the payload differs. Each
point runs until every decoder has at least 100 frame errors, or 60,000
frames. The Eb/N0 at 1 % BLER is interpolated linearly in log BLER between
the two points that bracket it. The requirement is a gap of at most 0.25 dB
between `fixed` and `float`. Because the reference uses min-sum F, the gap
to `exact` is reported beside it.

`make bler BLER_L=16` runs the sweep at L = 16 (`--list 16`) on points
about 0.1 to 0.2 dB lower, because the longer list reaches 1 % BLER
earlier, and writes `build/bler/l16/`. The points were chosen from a short
pilot run at 1.3 to 2.1 dB (N = 512) and 1.2 to 1.8 dB (N = 1024).

`make bler BLER_SPC=1` runs the same sweep with the SPC shortcut on in the
`fixed` and `float` decoders (`--spc`) and writes `spc/` below the folder
of its list size.

For every `fixed` point the sweep also counts the frames in which a live
path metric was clipped at 2^12 - 1, the clip events and the largest
unclipped live metric (`metric saturation` lines of the report, keys
`fixed@4:sat_frames`, `:sat_events` and `:peak` in the summary).

The sweep decodes batches of 200 frames with `scl.decode_batch`, which
gives the same results as the frame-by-frame decoder (test `model_batch`,
and once on 416 further frames of the same six codes). `--report` prints
the table of an earlier summary again. The sweep is run outside CI.

### 9.2 Results at L = 8

The figures below were measured by `make bler` (3 processes, s = 4). The
run decoded 89,200 frames in 906 s of CPU and wrote its summary to
`build/bler/summary.json`.

| N    | Eb/N0 (dB) | Frames | `fixed` errors | `float` errors | `exact` errors |
|------|------------|--------|----------------|----------------|----------------|
| 512  | 1.60       | 2,600  | 113            | 114            | 102            |
| 512  | 1.80       | 5,000  | 112            | 116            | 107            |
| 512  | 2.00       | 10,200 | 106            | 113            | 101            |
| 512  | 2.20       | 21,000 | 114            | 107            | 101            |
| 1024 | 1.40       | 2,200  | 133            | 134            | 104            |
| 1024 | 1.55       | 5,200  | 132            | 132            | 106            |
| 1024 | 1.70       | 10,400 | 126            | 123            | 105            |
| 1024 | 1.85       | 32,600 | 121            | 126            | 102            |

The Eb/N0 at 1 % BLER and the gaps are given in the following table. Every
crossing lies between two points with at least 100 errors.

| N    | `fixed` (dB) | `float` (dB) | `exact` (dB) | Gap to `float` (target 0.25 dB) | Gap to `exact` |
|------|--------------|--------------|--------------|---------------------------------|----------------|
| 512  | 2.012        | 2.026        | 1.997        | -0.015 dB                       | 0.014 dB       |
| 1024 | 1.724        | 1.723        | 1.701        | 0.002 dB                        | 0.023 dB       |

The fixed-point model therefore meets the 0.25 dB bound at both lengths.
With the SPC shortcut on in `fixed` and `float` (`make bler BLER_SPC=1
BLER_PROCESSES=2`, 88,200 frames in 300 s of CPU,
`build/bler/spc/summary.json`) the crossings were 2.009 dB (`fixed`) and
2.026 dB (`float`) at N = 512, a gap of -0.017 dB, and 1.723 dB and
1.722 dB at N = 1024, a gap of 0.001 dB, without a clipped path metric.
A negative gap means that the fixed point reached 1 % at a lower Eb/N0 than
the reference on these frames. With about 100 errors per point, the BLER of each point is known to about
plus or minus 20 % (two standard deviations), which moves a single crossing
by about 0.05 dB at N = 512 and 0.03 dB at N = 1024. The decoders see the
same frames and mostly fail on the same ones, so the gap is known better
than either crossing, but figures of a few hundredths of a dB should be
read as "small" rather than as exact values.

### 9.3 Results at L = 16

The figures below were measured by `make bler BLER_L=16 BLER_PROCESSES=2`
(s = 4, SPC off). The run decoded 137,800 frames in 844 s of CPU and wrote
its summary to `build/bler/l16/summary.json`.

| N    | Eb/N0 (dB) | Frames | `fixed` errors | `float` errors | `exact` errors |
|------|------------|--------|----------------|----------------|----------------|
| 512  | 1.50       | 3,800  | 115            | 111            | 103            |
| 512  | 1.70       | 7,600  | 115            | 113            | 103            |
| 512  | 1.90       | 15,400 | 117            | 113            | 103            |
| 512  | 2.10       | 36,000 | 115            | 108            | 101            |
| 1024 | 1.35       | 2,600  | 120            | 118            | 104            |
| 1024 | 1.50       | 8,000  | 129            | 122            | 100            |
| 1024 | 1.65       | 18,000 | 127            | 125            | 102            |
| 1024 | 1.80       | 46,400 | 127            | 126            | 102            |

The Eb/N0 at 1 % BLER and the gaps are given in the following table. Every
crossing lies between two points with at least 100 errors.

| N    | `fixed` (dB) | `float` (dB) | `exact` (dB) | Gap to `float` (target 0.25 dB) | Gap to `exact` |
|------|--------------|--------------|--------------|---------------------------------|----------------|
| 512  | 1.820        | 1.812        | 1.786        | 0.008 dB                        | 0.034 dB       |
| 1024 | 1.587        | 1.580        | 1.542        | 0.006 dB                        | 0.044 dB       |

With the SPC shortcut on in `fixed` and `float` (`make bler BLER_L=16
BLER_SPC=1 BLER_PROCESSES=2`, 137,800 frames in 891 s of CPU,
`build/bler/l16/spc/summary.json`) every point ended within 200 frames of
its count with SPC off and with at most two frame errors more or fewer per
decoder. The crossings were 1.820 dB
(`fixed`) and 1.813 dB (`float`) at N = 512 and 1.587 dB and 1.580 dB at
N = 1024, gaps of 0.007 dB at both lengths, again without a clipped path
metric.

The fixed-point model meets the 0.25 dB bound at L = 16 as well, and L = 16
gains about 0.19 dB (N = 512) and 0.14 dB (N = 1024) over L = 8 at 1 %
BLER. The remarks on the accuracy of section 9.2 apply here too.

No path metric was clipped in any of the 137,800 frames. The largest live
metric rose from 260 at the lowest point to 391 at the highest, against
the limit of 4,095, so the 12-bit path metric is wide enough at L = 16.
On high-SNR frames (20 dB, 40 frames per code and L) the largest live
metric reached 3,968 at L = 8 and L = 16 alike, still without a clip. The
margin is small there, but a clipped path is then at least 4,095 behind
slot 0 and is chosen only when no better path passes the CRC.

### 9.4 Demodulator scale

The scale s of the demodulator rule was chosen from a sweep of the fixed
point over s, with every s and the reference on the same frames, at a point
near 2 to 3 % BLER of each code.

```
python3 -m gwmodel.bler --n 512 1024 --points 512:1.8 1024:1.55 --decoders fixed float \
  --scale 1 2 3 4 6 8 --min-errors 1000000 --max-frames 20000 --out build/bler/scale.json
```

The frame errors of 20,000 frames per code are listed in the following
table, with the floating-point reference on the same frames.

| N    | Eb/N0 (dB) | s = 1 | s = 2 | s = 3 | s = 4 | s = 6 | s = 8 | `float` |
|------|------------|-------|-------|-------|-------|-------|-------|---------|
| 512  | 1.80       | 711   | 507   | 457   | 432   | 437   | 446   | 427     |
| 1024 | 1.55       | 752   | 557   | 525   | 506   | 530   | 639   | 513     |

Below s = 3 the 6-bit channel LLRs are too coarse, and at s = 8 those of
the rate-1/2 code often saturate at 31. The rule uses s = 4, which gave the
fewest errors at both lengths. An earlier `make bler` run at s = 3 gave
gaps of 0.004 dB (N = 512) and 0.007 dB (N = 1024) to `float`.

### 9.5 Adaptive list size

`make bler BLER_FIRST=1` adds the decoder `adaptive`, the fixed-point
model with first list size 1 (`--first-list 1`), and drops `exact`. It
decodes the same frames as `fixed` and `float`. Because its attempt at L
gives exactly the result of `fixed`, it takes that result and decodes only
the smaller attempts of the frames that have not yet passed. Beside the
frame errors, every point reports the mean number of attempts per frame
and the number of frames that passed an attempt below L with a wrong
payload. The run writes `first1/` below the folder of its list size.

The figures below were measured with the following commands (2 processes,
s = 4). The runs decoded 78,400 frames in 139 s of CPU at L = 8 and
120,000 frames in 434 s at L = 16.

```
make bler BLER_FIRST=1 BLER_PROCESSES=2 BLER_MINUTES=20
make bler BLER_FIRST=1 BLER_L=16 BLER_PROCESSES=2 BLER_MINUTES=20
```

The frame errors, the mean attempt count and the early wrong passes are
given in the following table.

| L  | N    | Eb/N0 (dB) | Frames | `fixed` | `float` | `adaptive` | Attempts per frame | Early wrong passes |
|----|------|------------|--------|---------|---------|------------|--------------------|--------------------|
| 8  | 512  | 1.60       | 2,400  | 103     | 102     | 103        | 1.655              | 0                  |
| 8  | 512  | 1.80       | 4,600  | 101     | 102     | 101        | 1.465              | 0                  |
| 8  | 512  | 2.00       | 9,600  | 100     | 106     | 100        | 1.322              | 0                  |
| 8  | 512  | 2.20       | 19,800 | 108     | 102     | 106        | 1.217              | 0                  |
| 8  | 1024 | 1.40       | 1,800  | 110     | 111     | 109        | 1.872              | 0                  |
| 8  | 1024 | 1.55       | 4,000  | 106     | 104     | 106        | 1.613              | 1                  |
| 8  | 1024 | 1.70       | 8,400  | 103     | 103     | 104        | 1.423              | 1                  |
| 8  | 1024 | 1.85       | 27,800 | 105     | 108     | 108        | 1.264              | 5                  |
| 16 | 512  | 1.50       | 3,600  | 111     | 107     | 111        | 1.779              | 0                  |
| 16 | 512  | 1.70       | 7,000  | 105     | 102     | 103        | 1.585              | 0                  |
| 16 | 512  | 1.90       | 14,200 | 105     | 101     | 105        | 1.408              | 0                  |
| 16 | 512  | 2.10       | 34,600 | 108     | 101     | 108        | 1.278              | 0                  |
| 16 | 1024 | 1.35       | 2,400  | 109     | 111     | 108        | 2.082              | 2                  |
| 16 | 1024 | 1.50       | 6,600  | 107     | 101     | 111        | 1.728              | 9                  |
| 16 | 1024 | 1.65       | 13,400 | 101     | 101     | 103        | 1.499              | 3                  |
| 16 | 1024 | 1.80       | 38,200 | 103     | 102     | 106        | 1.320              | 8                  |

The Eb/N0 at 1 % BLER and the gaps are given in the following table. Every
crossing lies between two points with at least 100 errors.

| L  | N    | `fixed` (dB) | `float` (dB) | `adaptive` (dB) | `adaptive` to `float` (target 0.25 dB) | `adaptive` to `fixed` |
|----|------|--------------|--------------|-----------------|----------------------------------------|-----------------------|
| 8  | 512  | 2.013        | 2.026        | 2.012           | -0.014 dB                              | -0.000 dB             |
| 8  | 1024 | 1.726        | 1.727        | 1.728           | 0.001 dB                               | 0.002 dB              |
| 16 | 512  | 1.815        | 1.805        | 1.812           | 0.007 dB                               | -0.002 dB             |
| 16 | 1024 | 1.595        | 1.590        | 1.600           | 0.009 dB                               | 0.005 dB              |

The adaptive decoder therefore meets the 0.25 dB bound at both lengths and
both list sizes. Its only loss against `fixed` comes from frames that pass
the 11-bit CRC of the UCI code at a small list size with a wrong payload,
which stay well below 10 % of the errors. The 24-bit CRC of the DCI code
gave none.

### 9.6 False passes on noise-only input

With `BLER_FIRST` set, `make bler` also decodes `BLER_NOISE` frames
(default 40,000) of Gaussian noise without a codeword for each of three
codes, at the noise level of Eb/N0 = 2 dB, and counts the frames that
`fixed` and `adaptive` report as OK. With M slots checked (M = L for
`fixed` and the sum of the attempt list sizes for `adaptive`) and c CRC
bits, the union bound M 2^-c and the estimate 1 - (1 - 2^-c)^M of the
interface specification (section 3.7) are reported beside each rate. The
L = 8 run above gave the rates of the following table, with the union
bound.

| Code                      | CRC bits | `fixed` passes | `adaptive` passes | `fixed` bound (M = 8) | `adaptive` bound (M = 15) |
|---------------------------|----------|----------------|-------------------|-----------------------|---------------------------|
| UCI, A = 12, E = 256      | 6        | 4,833 (12.1 %) | 5,167 (12.9 %)    | 12.5 %                | 23.4 %                    |
| UCI, A = 501, E = 1,024   | 11       | 142 (0.355 %)  | 252 (0.630 %)     | 0.391 %               | 0.732 %                   |
| DCI, A = 100, E = 512     | 24       | 0              | 0                 | 4.8e-7                | 8.9e-7                    |

The estimates are 11.8 % and 21.0 % (CRC-6) and 0.390 % and 0.730 %
(CRC-11). The CRC-11 code comes close to its adaptive bound, while the
CRC-6 code stays near its fixed-list rate. Its
lists at L = 8 hold most of the paths of the smaller attempts, so the
syndromes checked by successive attempts are far from independent. The
adaptive decoder passes every frame that `fixed` passes, because it runs
the attempt at L whenever the smaller attempts fail.

## 10. Known payload bits

A known leaf is an information leaf whose CRC input index c is a payload
bit of the segment with its mask bit set. For DCI and PBCH, c is the input
interleaver index of the leaf. CRC bits, PC bits and the filler bit never
become known. Construction marks the known leaves before classification,
and every inner node above a known leaf stays ordinary, so no shortcut
holds one. A known leaf costs one cycle and keeps its information-table
entry at its place in decode order.

In every decoder of `scl` (fixed point, wide integer, the three
floating-point decoders, the shortcut and full-tree walks and
`decode_batch`), every path takes u = v at a known leaf of value v and is
charged abs(alpha) when v differs from the hard decision, which is 1 only
for alpha below zero. No fork takes place. The leaf then acts as a decided
information bit: the syndrome takes its column when v is 1, the PC
register takes y_0 XOR v and the payload returns v. Each path counts the
known leaves at which v differed from its hard decision, and the count is
copied with the survivor map. The result reports the count of the chosen
slot.

The decode cycle count D of the PBCH code (A = 32, E = 864) is given in the
following table for each shortcut setting, without known bits and with all
32 payload bits known (fork cost 3).

| Shortcut enables (Rate-0, Rate-1, REP, SPC) | D, no known bits | D, 32 known bits |
|---------------------------------------------|------------------|------------------|
| 1110                                        | 354              | 406              |
| 1111                                        | 335              | 399              |
| 0000                                        | 1,690            | 1,626            |

With only a_0 known and the enables 1110, repetition node 94 becomes
ordinary and D grows from 354 to 361, as design review SR-KB-2 gives.

The test `model_known_equivalence` (command in `dv/model/tests.toml`)
marked 17,171 known leaves, which made 30,165 nodes ordinary, and gave 1,092
tie-free decodes without a difference between the walks and 108
tie-affected decodes, none of which differed. In `model_known_decode`,
every one of 300 clean-channel decodes with correct values returned the
payload with a count of 0. With every known value inverted, 116 of 120
jobs ended with CRC_FAIL and the other 4 passed with a nonzero count.
