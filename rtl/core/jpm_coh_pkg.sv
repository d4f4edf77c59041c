// Snoop filter types

package jpm_coh_pkg;

  import jpm_pkg::*;

  // Only the filter reads these, so a build without it leaves them unused
  /* verilator lint_off UNUSEDPARAM */

  // Tag width at one set, the widest the filter needs
  localparam int COH_TAG_MAX_W = PLINE_W;

  // Lookups a slice queues ahead of its pipeline
  localparam int COH_QUEUE_DEPTH = 4;

  // Cycles between patrol lookups of a slice
  localparam int COH_PATROL_CYCLES = 1024;

  // Banks of a host's snoop queue, one per slice, so every slice can queue a snoop a cycle
  localparam int COH_SNOOP_BANKS = NUM_AXI;

  // One way of a set, with the tag at its widest
  typedef struct packed {
    logic                     valid;
    logic                     evict;    // evicting, and reserved for its waiting tracker
    logic                     excl;
    host_mask_t               holders;
    logic [COH_TAG_MAX_W-1:0] tag;
  } coh_way_t;

  localparam int COH_WAY_FLAGS_W = 3 + NUM_HOSTS;
  /* verilator lint_on UNUSEDPARAM */

  // A decided snoop on its way to the port
  typedef struct packed {
    trk_id_t trk;
    logic    excl;   // the filter recorded the snooped host E
    dline_t  dline;
  } coh_snoop_entry_t;

  // A line found by a sweep, jpm_coh to a sweep tracker
  typedef struct packed {
    dline_t            dline;
    logic [HOST_W-1:0] host;
    shx_idx_t          shx;
    logic              leave;
  } sweep_entry_t;

  // Port line address, device line bits 3:2 removed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PLINE_W-1:0] coh_pline(input dline_t dline);
    return {dline[DLINE_W-1:4], dline[1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Device line of a port line address in slice
  function automatic dline_t coh_dline(input logic [PLINE_W-1:0] pline, input logic [1:0] slice);
    return {pline[PLINE_W-1:2], slice, pline[1:0]};
  endfunction

endpackage
