# ============================================================================
# gw_scl.sby : LLR page pointer and page read proofs
# ============================================================================

[tasks]
prove
prove_small
prove_l16
reads
reads_small
reads_l16
cover

[options]
reads: mode prove
reads: depth 4
reads_small: mode prove
reads_small: depth 4
reads_l16: mode prove
reads_l16: depth 4
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 4
prove_small: mode prove
prove_small: depth 4
prove_l16: mode prove
prove_l16: depth 4

[engines]
reads: smtbmc bitwuzla
reads_small: smtbmc bitwuzla
reads_l16: smtbmc bitwuzla
cover: smtbmc yices
prove: smtbmc bitwuzla
prove_small: smtbmc bitwuzla
prove_l16: smtbmc bitwuzla

[script]
reads: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal -G RATE1_MAX=6
reads_small: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal -G RATE1_MAX=6 -G N_LOG2_MAX=10
reads_l16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal -G RATE1_MAX=6 -G N_LOG2_MAX=10
cover: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal
prove: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal -G WALK=0 -G RATE1_MAX=6
prove_small: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal -G WALK=0 -G RATE1_MAX=6 -G N_LOG2_MAX=10
prove_l16: read_slang -D SYNTHESIS -D FORMAL -I rtl/common rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_pkg.sv rtl/common/gw_clk_gate.sv rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1r1w.sv rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl.sv formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_formal.sv --top gw_scl_formal -G WALK=0 -G RATE1_MAX=6 -G N_LOG2_MAX=10
cutpoint gw_scl_formal/w:u_scl.next_valid gw_scl_formal/w:u_scl.next_op gw_scl_formal/w:u_scl.start_n_log2
prep -top gw_scl_formal

[files]
rtl/common/gw_cfg_handset_pkg.sv rtl/common/gw_cfg_handset_pkg.sv
rtl/common/gw_cfg_smallcell_pkg.sv rtl/common/gw_cfg_smallcell_pkg.sv
rtl/common/gw_cfg_l16_pkg.sv rtl/common/gw_cfg_l16_pkg.sv
rtl/common/gw_pkg.sv rtl/common/gw_pkg.sv
rtl/common/gw_assert.svh rtl/common/gw_assert.svh
rtl/common/gw_clk_gate.sv rtl/common/gw_clk_gate.sv
rtl/common/gw_ram_1p.sv rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_1r1w.sv rtl/common/gw_ram_1r1w.sv
rtl/scl/gw_scl_pkg.sv rtl/scl/gw_scl_pkg.sv
rtl/scl/gw_scl_walk.sv rtl/scl/gw_scl_walk.sv
rtl/scl/gw_scl_chan.sv rtl/scl/gw_scl_chan.sv
rtl/scl/gw_scl_sram.sv rtl/scl/gw_scl_sram.sv
rtl/scl/gw_scl_regs.sv rtl/scl/gw_scl_regs.sv
rtl/scl/gw_scl_lanes.sv rtl/scl/gw_scl_lanes.sv
rtl/scl/gw_scl_node.sv rtl/scl/gw_scl_node.sv
rtl/scl/gw_scl_spc.sv rtl/scl/gw_scl_spc.sv
rtl/scl/gw_scl_psum.sv rtl/scl/gw_scl_psum.sv
rtl/scl/gw_scl.sv rtl/scl/gw_scl.sv
formal/scl/gw_scl_page_check.sv formal/scl/gw_scl_page_check.sv
formal/scl/gw_scl_formal.sv formal/scl/gw_scl_formal.sv
