// ============================================================================
// gw_cfg_layout_pkg.sv : reduced build for the layout flow
// ============================================================================

package gw_cfg_pkg;

  localparam int unsigned BUILD_ID      = 3;
  localparam int unsigned NMAX_DEC      = 128;
  localparam int unsigned NMAX_ENC      = 128;
  localparam int unsigned NUM_CORES     = 1;
  localparam int unsigned LMAX          = 2;
  localparam int unsigned LANES         = 8;

  // cost-table entries that grow with the list size
  localparam int unsigned FORK_CYCLES   = 3;
  localparam int unsigned SELECT_CYCLES = 6;

  // job type enables, one bit per gw_pkg::job_type_e value
  localparam logic [7:0]  DEC_TYPES     = 8'b0000_0100;
  localparam logic [7:0]  ENC_TYPES     = 8'b0011_0000;

  // decoder CRC width (CRC-6 and CRC-11 for UCI)
  localparam int unsigned DEC_CRC_W     = 11;

  // Lowered from 4,096 so that the stage LLR, path row and information
  // memories stay fakeram macros at these sizes, as in the full builds.
  localparam int unsigned MACRO_MIN_BITS = 512;

endpackage
