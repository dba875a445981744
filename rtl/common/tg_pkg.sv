// ============================================================================
// tg_pkg.sv : Tanager-WCOJ build parameters, fields and codes
// ============================================================================

`ifndef TG_LANES
`define TG_LANES 8
`endif
`ifndef TG_CTX_PER_LANE
`define TG_CTX_PER_LANE 32
`endif
`ifndef TG_BLOCK_IDS
`define TG_BLOCK_IDS 16
`endif
`ifndef TG_CACHE_KIB
`define TG_CACHE_KIB 512
`endif
`ifndef TG_STREAM_LINES
`define TG_STREAM_LINES 128
`endif

package tg_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================
  localparam int LANES         = `TG_LANES;
  localparam int CTX_PER_LANE  = `TG_CTX_PER_LANE;
  localparam int BLOCK_IDS     = `TG_BLOCK_IDS;
  localparam int LEVELS        = 6;
  localparam int CACHE_KIB     = `TG_CACHE_KIB;
  localparam int QUERIES       = 4;
  localparam int RELATIONS     = 8;
  localparam int ATOMS         = 4;
  localparam int CACHE_BANKS   = 16;
  localparam int CACHE_WAYS    = 8;
  localparam int CACHE_MSHRS   = 16;
  localparam int MSHR_WAITERS  = 4;
  localparam int READ_PORTS    = 4;
  localparam int PORT_TAGS     = 64;
  localparam int STREAM_LINES  = `TG_STREAM_LINES;
  localparam int STREAMS       = 2;
  localparam int RESULT_CREDITS = 2;
  localparam int SEEK_RATIO    = 16;
  localparam int CMD_READS     = 8;
  localparam int MAX_OPENS     = 4;
  localparam int GROUP_SLOTS   = 8;
  localparam int SPLIT_BEAT_W  = 256;
  localparam int WORK_LOG_W    = 6;

  // The lanes decode packed lists, so the command unit accepts them
  localparam bit PACKED_LISTS  = 1'b1;

  localparam int CTX_TOTAL     = LANES * CTX_PER_LANE;

  // Reorder window words and chunks admitted behind the head
  localparam int WINDOW_WORDS   = (CTX_TOTAL >= 256) ? 512 : (CTX_TOTAL >= 32) ? 128 : 64;
  localparam int HORIZON_CHUNKS = (CTX_TOTAL / 2 >= 4) ? CTX_TOTAL / 2 : 4;

  // Root chunks of an ordered query ahead of its first one not committed
`ifdef TG_ROOT_AHEAD
  localparam int ROOT_AHEAD_WANT = `TG_ROOT_AHEAD;
`else
  localparam int ROOT_AHEAD_WANT = WINDOW_WORDS * 3 / 4 / 96;
`endif
  localparam int ROOT_AHEAD = (ROOT_AHEAD_WANT < 1) ? 1 :
      (ROOT_AHEAD_WANT > CTX_TOTAL / 2) ? CTX_TOTAL / 2 : ROOT_AHEAD_WANT;
  localparam int CACHE_LINES   = CACHE_KIB * 1024 / 64;
  localparam int CACHE_SETS    = CACHE_LINES / (CACHE_BANKS * CACHE_WAYS);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int ADDR_W        = 48;
  localparam int LINE_BYTES    = 64;
  localparam int LINE_W        = 512;
  localparam int LINE_IDS      = 16;
  localparam int LINE_ADDR_W   = ADDR_W - 6;
  localparam int KEY_W         = 32;
  localparam int BOUND_W       = 33;
  localparam int POS_W         = 40;
  localparam int COUNT_W       = 64;
  localparam int QID_W         = 2;
  localparam int EPOCH_W       = 4;
  localparam int CHUNK_W       = 16;
  localparam int LANE_W        = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int CTX_W         = (CTX_PER_LANE > 1) ? $clog2(CTX_PER_LANE) : 1;
  localparam int CTX_CNT_W     = $clog2(CTX_PER_LANE + 1);
  localparam int CTX_TOTAL_W   = $clog2(CTX_TOTAL + 1);
  localparam int LEVEL_W       = 3;
  localparam int REL_W         = 3;
  localparam int ATOM_W        = 2;
  localparam int SLOT_W        = $clog2(BLOCK_IDS);
  localparam int BANK_W        = $clog2(CACHE_BANKS);
  localparam int WAY_W         = $clog2(CACHE_WAYS);
  localparam int MSHR_W        = $clog2(CACHE_MSHRS);
  localparam int PORT_W        = $clog2(READ_PORTS);
  localparam int AXI_ID_W      = $clog2(PORT_TAGS);
  localparam int LANE_TAG_W    = CTX_W + 1;
  localparam int STREAM_W      = $clog2(STREAMS);
  localparam int BURST_MAX     = 8;
  localparam int CMD_TAG_W     = $clog2(CMD_READS);
  localparam int GROUP_W       = $clog2(GROUP_SLOTS);
  localparam int STATUS_W      = 4;
  localparam int FAULT_W       = 5;
  localparam int AXIL_ADDR_W   = 12;

  // ==========================================================================
  // Result forms and opcodes
  // ==========================================================================
  typedef enum logic [7:0] {
    OP_JOIN = 8'h01
  } opcode_e;

  typedef enum logic [1:0] {
    FORM_TUPLES  = 2'd0,
    FORM_COUNT   = 2'd1,
    FORM_GROUPED = 2'd2
  } form_e;

  // ==========================================================================
  // Completion status and descriptor fault codes
  // ==========================================================================
  typedef enum logic [STATUS_W-1:0] {
    ST_OK         = 4'd0,
    ST_LIMIT      = 4'd1,
    ST_ABORTED    = 4'd2,
    ST_MEM_ERROR  = 4'd3,
    ST_WRITE_ERROR = 4'd4,
    ST_LIST_ORDER = 4'd5,
    ST_BOUNDS     = 4'd6,
    ST_DESC_FAULT = 4'd7
  } status_e;

  typedef enum logic [FAULT_W-1:0] {
    FAULT_NONE      = 5'd0,
    FAULT_OPCODE    = 5'd1,
    FAULT_FORM      = 5'd2,
    FAULT_NVARS     = 5'd3,
    FAULT_NREL      = 5'd4,
    FAULT_PLAN      = 5'd5,
    FAULT_ATOM_REL  = 5'd6,
    FAULT_ATOM_SRC  = 5'd7,
    FAULT_ATOM_COUNT = 5'd8,
    FAULT_RING      = 5'd9,
    FAULT_LIMIT     = 5'd10,
    FAULT_ALIGN     = 5'd11,
    FAULT_RANGE     = 5'd12,
    FAULT_READ      = 5'd13,
    FAULT_MASK      = 5'd14,
    FAULT_OPENS     = 5'd15,
    FAULT_FORMAT    = 5'd16
  } fault_e;

  // ==========================================================================
  // Plan records
  // ==========================================================================
  typedef struct packed {
    logic [ADDR_W-1:0]  off_base;
    logic [ADDR_W-1:0]  nbr_base;
    logic [BOUND_W-1:0] n;
    logic [POS_W-1:0]   e;
    logic               is_packed;
  } rel_t;

  typedef struct packed {
    logic [REL_W-1:0]   rel;
    logic [LEVEL_W-1:0] src;
  } atom_t;

  typedef struct packed {
    logic [2:0]                natoms;
    atom_t [ATOMS-1:0]         atoms;
    logic [LEVELS-1:0]         gt_mask;
    logic [LEVELS-1:0]         lt_mask;
    logic [LEVELS-1:0]         ne_mask;
    logic                      has_label;
    logic [ADDR_W-1:0]         label_base;
    logic [BOUND_W-1:0]        label_n;
  } var_t;

  typedef struct packed {
    form_e               form;
    logic                ordered;
    logic [LEVEL_W-1:0]  nvars;
    logic [3:0]          nrel;
    logic [COUNT_W-1:0]  limit;
    logic [BOUND_W-1:0]  root_lo;
    logic [BOUND_W-1:0]  root_hi;
    logic [ADDR_W-1:0]   out_base;
    logic [4:0]          out_log2;
    logic [15:0]         tag;
  } query_t;

  typedef enum logic [1:0] {
    PLAN_QUERY = 2'd0,
    PLAN_REL   = 2'd1,
    PLAN_VAR   = 2'd2
  } plan_kind_e;

  typedef struct packed {
    plan_kind_e          kind;
    logic [QID_W-1:0]    query;
    logic [2:0]          index;
    query_t              qrec;
    rel_t                rrec;
    var_t                vrec;
  } plan_wr_t;

  // ==========================================================================
  // Line reads, lane to cache
  // ==========================================================================
  typedef enum logic [1:0] {
    RSP_OK     = 2'd0,
    RSP_RETRY  = 2'd1,
    RSP_MEMERR = 2'd2
  } rsp_e;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [QID_W-1:0]       query;
    logic [LANE_TAG_W-1:0]  tag;
  } line_req_t;

  typedef struct packed {
    logic [LANE_TAG_W-1:0]  tag;
    rsp_e                   status;
    logic [LINE_W-1:0]      data;
  } line_rsp_t;

  // ==========================================================================
  // Cache misses and fills, cache to memory
  // ==========================================================================
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [QID_W-1:0]       query;
    logic [BANK_W-1:0]      bank;
    logic [MSHR_W-1:0]      mshr;
  } miss_t;

  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [MSHR_W-1:0]      mshr;
    logic                   err;
    logic [LINE_W-1:0]      data;
  } fill_t;

  // ==========================================================================
  // Command reads and stream prefetch
  // ==========================================================================
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [QID_W-1:0]       query;
    logic                   counted;
    logic [CMD_TAG_W-1:0]   tag;
  } cmd_rd_req_t;

  typedef struct packed {
    logic [CMD_TAG_W-1:0]   tag;
    logic                   err;
    logic [LINE_W-1:0]      data;
  } cmd_rd_rsp_t;

  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic [QID_W-1:0]       query;
    logic [LINE_ADDR_W-1:0] line;
    logic [POS_W-1:0]       lines;
  } stream_open_t;

  typedef struct packed {
    logic [STREAM_W-1:0]    stream;
    logic                   err;
    logic [LINE_W-1:0]      data;
  } stream_data_t;

  typedef struct packed {
    logic [QID_W-1:0]       query;
    logic [3:0]             lines;
  } read_count_t;

  // ==========================================================================
  // Work items, lane results and credits
  // ==========================================================================
  // A split item carries no range, and its hand-over follows as beats
  typedef struct packed {
    logic [QID_W-1:0]       query;
    logic [EPOCH_W-1:0]     epoch;
    logic [CHUNK_W-1:0]     chunk;
    logic                   split;
    logic                   group_valid;
    logic [GROUP_W-1:0]     group;
    logic [BOUND_W-1:0]     lo;
    logic [BOUND_W-1:0]     hi;
  } work_t;

  typedef enum logic [2:0] {
    RES_BLOCK  = 3'd0,
    RES_COUNT  = 3'd1,
    RES_FINISH = 3'd2,
    RES_SPLIT  = 3'd3,
    RES_GROUP  = 3'd4
  } result_kind_e;

  // RES_SPLIT registers new_chunk after chunk. RES_GROUP reports the count of
  // root key prefix[0], and group names its slot when the key is shared. An
  // entry of an ordered query sent against a window credit has window set.
  typedef struct packed {
    result_kind_e                          kind;
    logic                                  window;
    logic [QID_W-1:0]                      query;
    logic [EPOCH_W-1:0]                    epoch;
    logic [CHUNK_W-1:0]                    chunk;
    logic [CHUNK_W-1:0]                    new_chunk;
    logic                                  group_valid;
    logic                                  group_first;
    logic [GROUP_W-1:0]                    group;
    logic [LEVEL_W-1:0]                    depth;
    logic [LEVELS-2:0][KEY_W-1:0]          prefix;
    logic [BLOCK_IDS-1:0][KEY_W-1:0]       keys;
    logic [BLOCK_IDS-1:0]                  mask;
    logic [COUNT_W-1:0]                    count;
  } result_t;

  typedef struct packed {
    logic [QID_W-1:0]       query;
    logic [CHUNK_W-1:0]     chunk;
  } finish_t;

  // ==========================================================================
  // Range splits
  // ==========================================================================
  typedef struct packed {
    logic [QID_W-1:0]       query;
    logic [EPOCH_W-1:0]     epoch;
    logic [CHUNK_W-1:0]     chunk;
    logic                   group_valid;
    logic [GROUP_W-1:0]     group;
    logic [LANE_W-1:0]      target;
  } split_req_t;

  typedef struct packed {
    logic [QID_W-1:0]       query;
    logic                   accepted;
    logic                   group_used;
  } split_rep_t;

  typedef struct packed {
    logic [QID_W-1:0]       query;
    logic [GROUP_W-1:0]     group;
  } group_free_t;

  typedef struct packed {
    logic [LANE_W-1:0]       target;
    logic                    last;
    logic [SPLIT_BEAT_W-1:0] data;
  } split_beat_t;

  // ==========================================================================
  // Errors
  // ==========================================================================
  typedef struct packed {
    logic [QID_W-1:0]       query;
    status_e                code;
    logic [ADDR_W-1:0]      addr;
  } err_event_t;

  // ==========================================================================
  // Output write port requests from the command unit
  // ==========================================================================
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_W-1:0]      data;
  } record_wr_t;

  typedef struct packed {
    logic [COUNT_W-1:0]     count;
    logic                   limit_hit;
    logic                   aborted;
    logic                   write_err;
    logic [ADDR_W-1:0]      err_addr;
  } flush_rsp_t;

  // ==========================================================================
  // Query slot states
  // ==========================================================================
  typedef enum logic [2:0] {
    QS_FREE     = 3'd0,
    QS_LOAD     = 3'd1,
    QS_RUN      = 3'd2,
    QS_DRAIN    = 3'd3,
    QS_FLUSH    = 3'd4,
    QS_RECORD   = 3'd5
  } qstate_e;

endpackage
