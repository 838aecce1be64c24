# LLR Page Pointer Proofs

## 1. Design

Every slot of `gw_scl` reads its LLRs of stage t from the page named by
`ptr_q[slot][t]`. A stage write gives every slot its own page, and a fork
copies the pointers of the parent. The checker `gw_scl_page_check` follows
the lineage of the data instead of the pointers. `held[s][p][t]` is set
while the path in slot s descends from the path that wrote page p of stage t
in the current job. A stage write sets `held[s][p][t]` for s = p only, a fork
hands every slot the row of its parent, and a job start clears it. A read
through a pointer whose page is outside the lineage of its slot, or of a
stage not yet written in the job, is an error.

The following files are placed in this folder.

| File                    | Contents                                            |
|-------------------------|-----------------------------------------------------|
| `gw_scl_page_check.sv`  | Lineage checker, bindable into `gw_scl`             |
| `gw_scl_page_bind.sv`   | Binds `gw_scl_page_check` into every `gw_scl`       |
| `gw_scl_formal.sv`      | `gw_scl` harness with a depth-first walk model      |
| `gw_scl.sby`            | Page pointer proofs                                 |

## 2. Properties

The properties below are checked in every cycle after reset.

| Property        | Statement                                                                   |
|-----------------|-----------------------------------------------------------------------------|
| `page_ram_live` | A memory stage read at the crossbar uses, for every slot, a page of its lineage |
| `page_reg_live` | A register stage read uses, for every slot, a page of its lineage           |
| `page_node_own` | A node operation reads, for every slot, its own page, written along its lineage |

## 3. Harness

The sby script cuts the walker outputs (`next_valid`, `next_op` and
`start_n_log2`), and the harness walks a code tree depth first in their
place. At every node it chooses freely between a split (F, the left child, G,
the right child) and a node operation (a leaf at stage 0, or Rate-0,
repetition or Rate-1 up to stage 6). The path manager answers every fork in
the cycle the datapath expects it, with a free survivor map. The walk model
limits Rate-1 nodes to stage 2 or below and N to 32 up to 512, so that a
bounded run reaches forks followed by reads of shared register and memory
stages. The covers reach a memory stage read by slot 1 through the page of
slot 0 (step 15), a G read through a copied pointer (step 11) and the first
memory stage read (step 7).

## 4. Proofs

The proofs are listed below, with the time of one run under `make formal`.

| Proof        | Size                        | Engine       | Kind              | Time |
|--------------|-----------------------------|--------------|-------------------|------|
| `gw_scl bmc` | L = 8, handset build        | abc bmc3     | bounded, depth 15 | 22 s |
| `gw_scl cover` | L = 8, handset build      | smtbmc yices | cover, depth 16   | 22 s |

The pointer proof is bounded. Depth 15 covers a job start, the root F,
memory stage reads (first reached at step 7) and forks followed by register
stage reads through copied pointers (step 11). The first memory stage read
through a copied pointer comes at step 15, so it lies just past the bound.
Depth 16 did not finish in 13 minutes with smtbmc yices. An unbounded
proof needs invariants that tie the walk model to the executor state and the
lineage to the pointers between a pointer reset and its write, which are not
written yet.

The checker also runs bound into the `gw_scl` unit testbench
(`formal_scl_page_list8`, list size 8, N = 32, 256, 512 and 1,024) against
the real walker.
