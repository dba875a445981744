// ============================================================================
// tg_mem_pkg.sv : Read port sizes and internal records
// ============================================================================

package tg_mem_pkg;
  import tg_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int PART_LINES = STREAM_LINES / READ_PORTS;
  localparam int PART_W = $clog2(PART_LINES);
  localparam int ORDER_DEPTH = STREAM_LINES / 4;
  localparam int ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int LAND_DEPTH = 4;
  localparam int LAND_CNT_W = $clog2(LAND_DEPTH + 1);
  localparam int LEN_W = $clog2(BURST_MAX);
  localparam int GEN_W = 2;
  localparam int GENS = 1 << GEN_W;
  localparam int FLIGHT_W = $clog2(READ_PORTS * PORT_TAGS + 1);
  localparam int TAG_CNT_W = $clog2(PORT_TAGS + 1);
  localparam int DIRECT_SRCS = READ_PORTS + 1;
  localparam int SRC_W = $clog2(DIRECT_SRCS + 1);
  localparam int SRC_CMD = READ_PORTS;
  localparam int SRC_STREAM = READ_PORTS + 1;
  localparam int STREAM_TOTAL = LANES * STREAMS;
  localparam int SID_W = (STREAM_TOTAL > 1) ? $clog2(STREAM_TOTAL) : 1;
  localparam int PAGE_LINES_W = 6;

  // ==========================================================================
  // Beat destinations
  // ==========================================================================
  typedef enum logic [1:0] {
    DEST_MISS   = 2'd0,
    DEST_CMD    = 2'd1,
    DEST_STREAM = 2'd2
  } dest_kind_e;

  typedef struct packed {
    dest_kind_e           kind;
    logic [BANK_W-1:0]    bank;
    logic [MSHR_W-1:0]    mshr;
    logic [CMD_TAG_W-1:0] slot;
    logic [SID_W-1:0]     sid;
    logic [GEN_W-1:0]     gen;
    logic [PART_W-1:0]    index;
  } dest_t;

  // ==========================================================================
  // Requests and beats
  // ==========================================================================
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [LEN_W-1:0]       len;
    logic [QID_W-1:0]       query;
    logic                   counted;
    dest_t                  dest;
  } port_req_t;

  typedef struct packed {
    logic [QID_W-1:0] query;
    logic             counted;
    dest_t            dest;
  } tag_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [LEN_W-1:0]       len;
    logic [QID_W-1:0]       query;
    logic                   counted;
  } ar_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0]            line;
    logic [LEN_W-1:0]                  len;
    logic [QID_W-1:0]                  query;
    logic [GEN_W-1:0]                  gen;
    logic [READ_PORTS-1:0]             ports;
    logic [READ_PORTS-1:0][PART_W-1:0] index;
  } stream_req_t;

  typedef struct packed {
    dest_t             dest;
    logic              last;
    logic              err;
    logic [LINE_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic              last;
    logic [GEN_W-1:0]  gen;
    logic [PART_W-1:0] index;
  } stream_beat_t;

endpackage
