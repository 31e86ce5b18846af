// Types shared by the postsync modules
package scv_ps_pkg;
  import scv_pkg::*;

  localparam int unsigned N_2K = 1 << FFT_LOG2_2K;
  localparam int unsigned N_8K = 1 << FFT_LOG2_8K;
  localparam int unsigned MAP_DEPTH = N_2K + N_8K;
  localparam int unsigned MAP_AW = $clog2(MAP_DEPTH);
  localparam int unsigned MAP_W = $bits(scv_map_entry_t);
  localparam int unsigned CPL_DEPTH = CP_LIST_2K + CP_LIST_8K;
  localparam int unsigned CPL_AW = $clog2(CPL_DEPTH);
  localparam int unsigned CPL_W = CARRIER_W + 1;
  localparam int unsigned TPS_DEPTH = (CARRIERS_8K >= 128) ? 128 : CARRIERS_8K;
  localparam int unsigned STORE_AW = $clog2(CP_LIST_8K + TPS_DEPTH);
  localparam int unsigned LIST_W = $clog2(CP_LIST_8K + 1);

  typedef enum logic [1:0] {
    PASS_SEARCH,
    PASS_PILOT,
    PASS_DRAIN
  } pass_e;

  // One buffer read of any pass, as it travels with the request
  typedef struct packed {
    pass_e                       pass;
    logic [CARRIER_W-1:0]        carrier;
    logic [CARRIER_W-1:0]        bin;
    logic [STORE_AW-1:0]         store_index;
    scv_map_entry_t              map;
    logic                        band_start;
    logic                        last;
    logic                        first;
    logic                        dummy;
    logic signed [INT_OFS_W-1:0] shift;
  } hdr_t;

  // One rotated cell or pilot after the response pipeline
  typedef struct packed {
    pass_e                pass;
    logic [CARRIER_W-1:0] carrier;
    logic [STORE_AW-1:0]  store_index;
    scv_map_entry_t       map;
    logic                 last;
    logic                 first;
  } post_t;

endpackage
