// ============================================================================
// tg_lane_pkg.sv : Lane operation, seek and compare types
// ============================================================================

package tg_lane_pkg;
  import tg_pkg::*;

  // ==========================================================================
  // Block geometry
  // ==========================================================================
  localparam int BLK_W        = POS_W - SLOT_W;
  localparam int BLOCKS_LINE  = LINE_IDS / BLOCK_IDS;
  localparam int SUB_W        = (BLOCKS_LINE > 1) ? $clog2(BLOCKS_LINE) : 1;
  localparam int STEP_W       = 5;
  localparam int CNT_IDS_W    = $clog2(BLOCK_IDS + 1);

  // ==========================================================================
  // Galloping seek
  // ==========================================================================
  typedef enum logic [1:0] {
    SEEK_CHECK  = 2'd0,
    SEEK_GALLOP = 2'd1,
    SEEK_BINARY = 2'd2
  } seek_phase_e;

  typedef enum logic [1:0] {
    SEEK_FOUND = 2'd0,
    SEEK_END   = 2'd1,
    SEEK_NEXT  = 2'd2
  } seek_result_e;

  typedef struct packed {
    seek_phase_e        phase;
    logic [STEP_W-1:0]  step;
    logic [BLK_W-1:0]   origin;
    logic [BLK_W-1:0]   lo;
    logic [BLK_W-1:0]   span;
    logic [BLK_W-1:0]   probe_a;
    logic [BLK_W-1:0]   probe_b;
    logic               pair;
  } seek_state_t;

  typedef struct packed {
    seek_state_t        state;
    logic [BOUND_W-1:0] target;
    logic [POS_W-1:0]   from_pos;
    logic [POS_W-1:0]   end_pos;
  } seek_in_t;

  typedef struct packed {
    seek_result_e                    result;
    logic [POS_W-1:0]                pos;
    logic                            prior_valid;
    logic [KEY_W-1:0]                prior_key;
    seek_state_t                     next;
    logic [BLOCK_IDS-1:0][KEY_W-1:0] keys_a;
    logic [BLOCK_IDS-1:0]            valid_a;
    logic [BLOCK_IDS-1:0]            ge_a;
  } seek_out_t;

  // ==========================================================================
  // Block compare
  // ==========================================================================
  typedef struct packed {
    logic [BLOCK_IDS-1:0][KEY_W-1:0] cand;
    logic [BLOCK_IDS-1:0]            unres;
    logic [BLK_W-1:0]                block;
    logic [POS_W-1:0]                from_pos;
    logic [POS_W-1:0]                end_pos;
  } isect_in_t;

  typedef struct packed {
    logic [BLOCK_IDS-1:0] match;
    logic [BLOCK_IDS-1:0] resolved;
    logic                 next_valid;
    logic [KEY_W-1:0]     next_key;
    logic                 list_end;
    logic [KEY_W-1:0]     last_key;
  } isect_out_t;

endpackage
