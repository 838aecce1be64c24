# LLR Page Pointer and Read Proofs

## 1. Design

Every slot of `gw_scl` reads its LLRs of stage t from the page named by
`ptr_q[slot][t]`. A stage write gives every slot its own page, and a fork
copies the pointers of the parent. The checker `gw_scl_page_check` follows
the lineage of the data instead of the pointers. `held[s][p][t]` is set
while the path in slot s descends from the path that wrote page p of stage t
in the current job. A stage write sets `held[s][p][t]` for s = p only, a fork
hands every slot the row of its parent, and a job start clears it. A read
through a pointer whose page is outside the lineage of its slot, or of a
stage not yet written in the job, is an error. Only the slots below the
list size of the running attempt (`slot_en_q`) are followed and checked,
because the other slots are clock gated and keep stale pointers.

The following files are placed in this folder.

| File                   | Contents                                       |
|------------------------|------------------------------------------------|
| `gw_scl_page_check.sv` | Lineage checker, bindable into `gw_scl`        |
| `gw_scl_page_bind.sv`  | Binds `gw_scl_page_check` into every `gw_scl`  |
| `gw_scl_formal.sv`     | `gw_scl` harness with a depth-first walk model |
| `gw_scl.sby`           | Page pointer and page read proofs              |
| `gw_scl_gate.sby`      | Clock gate enable proofs                       |

## 2. Properties

A stage is complete once it has been written in the current job, except
while it is pending, from the reset of its pointers to its first write when
the two fall in separate cycles (an F or G that reads the channel or a
memory stage). The properties below are checked in every cycle after reset.

| Property        | Statement                                                                       |
|-----------------|---------------------------------------------------------------------------------|
| `page_ptr_live` | For every slot, the pointer of every complete stage names a page of its lineage |
| `page_ram_live` | A memory stage read at the crossbar uses, for every slot, a page of its lineage |
| `page_reg_live` | A register stage read uses, for every slot, a page of its lineage               |
| `page_node_own` | A node operation reads, for every slot, its own page, written along its lineage |

## 3. Harness

The sby script cuts the walker outputs (`next_valid`, `next_op` and
`start_n_log2`). In the `prove` tasks any legal operation may follow any
other (F and G up to stage n, node operations up to stage 6, a leaf of any
of the four kinds at stage 0), and the harness asserts lemmas that tie the read pipeline, the
read issue decided a cycle ahead, the operation count and the pending stage
to the operation in flight. The root
F issues its first read in the start cycle and resets its pointers from
count 1 on, so at count 1 of an operation at node 1 the lemma on the
pointers of the stage being written holds only while that stage is complete
or pending. `prove` reads the handset build (N up to 512), `prove_small`
the small-cell build (N up to 1,024) and `prove_l16` the L=16 build (16
slots, N up to 1,024, a fork of four cycles). Only `page_ptr_live` is
asserted there, because the read properties also depend on the walk order.

In the `reads` and `cover` tasks the harness walks a code tree depth first
instead. At every node it chooses freely between a split (F, the left child,
G, the right child) and a node operation (a leaf at stage 0, or Rate-0,
repetition, Rate-1 or SPC up to stage 6). The `reads` tasks allow Rate-1 and
SPC nodes up to stage 6 (SPC nodes start at stage 2), as the walker does. The
`cover` task limits them to stage 2 and N to 32 up to 512, so that a short
trace reaches forks followed by reads of shared register and memory stages.
The covers reach a memory stage read by slot 1 through the page of slot 0
(step 15), a G read through a copied pointer (step 11) and the first memory
stage read (step 7). In both modes the path manager answers every fork in the
cycle the datapath expects it, with a free survivor map in which every live
slot has a live parent, as the path manager guarantees. The list size of a
job is free from 1 to LMAX. The walk tasks
assume `page_ptr_live`, which the `prove` tasks establish for every legal
operation order and so for every walk.

With `page_ptr_live` proven, a read is correct whenever it targets a complete
stage, so the read proofs only concern the walk order. The harness asserts
walk invariants that make them inductive. The operation in flight is the one
that led the walk model to its state. While no G is waiting it is an F or G
one stage above the next node, and while a G or the end of the walk waits it
is the node operation of the current stage. Every stage between the next node and the
channel is complete, and so is the stage of a node operation while it runs.
A node operation at count 0 finds every slot's own page in its lineage. The
open right branches lie between the next node and the channel, none lies
below the waiting G, and all of them are open when the end waits. The lemmas
on the read pipeline are those of the `prove` tasks.

## 4. Proofs

The proofs are listed below, with the time of one run under `make formal`.
The pointer proofs use bitwuzla, because smtbmc yices took 216 s and 385 s
for them on a loaded machine, more than ten times as long as bitwuzla.

| Proof                      | Size                                         | Engine          | Kind                 | Time |
|----------------------------|----------------------------------------------|-----------------|----------------------|------|
| `gw_scl prove`             | L = 8, handset, any legal operation order    | smtbmc bitwuzla | k-induction, depth 4 | 18 s |
| `gw_scl prove_small`       | L = 8, small-cell, any legal operation order | smtbmc bitwuzla | k-induction, depth 4 | 21 s |
| `gw_scl reads`             | L = 8, handset, depth-first walk             | smtbmc bitwuzla | k-induction, depth 4 | 19 s |
| `gw_scl reads_small`       | L = 8, small-cell, depth-first walk          | smtbmc bitwuzla | k-induction, depth 4 | 20 s |
| `gw_scl prove_l16`         | L = 16, any legal operation order            | smtbmc bitwuzla | k-induction, depth 4 | 57 s |
| `gw_scl reads_l16`         | L = 16, depth-first walk                     | smtbmc bitwuzla | k-induction, depth 4 | 50 s |
| `gw_scl cover`             | L = 8, depth-first walk                      | smtbmc yices    | cover, depth 16      | 39 s |
| `gw_scl_gate gates`        | L = 8, handset, free inputs                  | smtbmc bitwuzla | k-induction, depth 1 | 46 s |
| `gw_scl_gate gates_layout` | L = 2, layout build, free inputs             | smtbmc bitwuzla | k-induction, depth 1 | 3 s  |

Both the pointer and the read properties hold without bound. A copy of the
tree whose F and G operations end one cycle before their last write fails
the `reads` proof on the read pipeline lemmas. The page tags inside `gw_scl`
and the read properties in `formal_scl_page_list8` also check the walk order
in simulation.

The checker also runs bound into the `gw_scl` unit testbench
(`formal_scl_page_list8`, list size 8, N = 32, 256, 512 and 1,024) against
the real walker.

## 5. Clock gate enables

Every clock gated bank of `gw_scl` and its submodules has per-slot data
enables, and its gate enable must be set whenever one of them is. Each
module states this rule for its own banks as immediate assertions under
`FORMAL`, beside the `GW_ASSERT_NEVER` checks that simulation runs. The
tasks of `gw_scl_gate.sby` read `gw_scl` alone as the top, with every input
and every register free, so the rule holds in any state. Because the rule is
combinational in the state, k-induction closes at depth 1. The tasks prove
every such assertion in the datapath, those of `gw_scl_psum`, `gw_scl_node`
and `gw_scl_spc` included. The assertions of the datapath top and its
registers are the following.

| Assertion      | Module        | Bank                                                             |
|----------------|---------------|------------------------------------------------------------------|
| `ptr_gate_f`   | `gw_scl`      | Page pointers, per slot                                          |
| `opnd_gate_f`  | `gw_scl`      | Crossbar operands and beta, per slot and group of 8 lanes        |
| `node_gate_f`  | `gw_scl`      | Node LLR copy, per slot                                          |
| `stage_gate_f` | `gw_scl_regs` | Stage registers, per slot and stage (stages 0 to 2 share a gate) |

The L=16 build is left out. The same task took 186 s there, most of it in
elaboration, and its banks come from the same generate loops as in the
handset build.
