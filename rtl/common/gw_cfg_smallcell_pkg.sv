// ============================================================================
// gw_cfg_smallcell_pkg.sv : small-cell build configuration
// ============================================================================

package gw_cfg_pkg;

  localparam int unsigned BUILD_ID      = 2;
  localparam int unsigned NMAX_DEC      = 1024;
  localparam int unsigned NMAX_ENC      = 512;
  localparam int unsigned NUM_CORES     = 3;
  localparam int unsigned LMAX          = 8;
  localparam int unsigned LANES         = 64;

  // cost-table entries that grow with the list size
  localparam int unsigned FORK_CYCLES   = 3;
  localparam int unsigned SELECT_CYCLES = 6;

  // job type enables, one bit per gw_pkg::job_type_e value
  localparam logic [7:0]  DEC_TYPES     = 8'b0000_0100;
  localparam logic [7:0]  ENC_TYPES     = 8'b0011_0000;

  // decoder CRC width (CRC-6 and CRC-11 for UCI)
  localparam int unsigned DEC_CRC_W     = 11;

  // arrays above this size are tiled from fakeram macros in the layout flow
  localparam int unsigned MACRO_MIN_BITS = 4096;

endpackage
