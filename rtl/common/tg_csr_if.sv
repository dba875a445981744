// ============================================================================
// tg_csr_if.sv : Register settings out, unit status in
// ============================================================================

interface tg_csr_if
  import tg_pkg::*;
();
  // Settings
  logic                              enable;
  logic [ADDR_W-1:0]                 desc_base;
  logic [4:0]                        desc_log2;
  logic [31:0]                       desc_prod;
  logic [ADDR_W-1:0]                 cmpl_base;
  logic [4:0]                        cmpl_log2;
  logic [31:0]                       cmpl_cons;
  logic [QUERIES-1:0][31:0]          out_cons;
  logic [QUERIES-1:0]                abort;
  logic                              invalidate;

  // Register unit counters
  logic [QUERIES-1:0][COUNT_W-1:0]   q_cycles;
  logic [QUERIES-1:0][COUNT_W-1:0]   q_reads;

  // Command unit status
  logic [31:0]                       desc_cons;
  logic [31:0]                       cmpl_prod;
  qstate_e [QUERIES-1:0]             q_state;
  status_e [QUERIES-1:0]             q_status;
  logic [QUERIES-1:0][15:0]          q_tag;
  logic                              cmpl_event;
  logic                              fatal;

  // Output unit status
  logic [QUERIES-1:0][31:0]          out_prod;
  logic [QUERIES-1:0][COUNT_W-1:0]   q_count;

  // Cache and lane status
  logic                              invalidate_busy;
  logic [LANES-1:0]                  lane_busy;

  modport regs  (output enable, desc_base, desc_log2, desc_prod, cmpl_base, cmpl_log2, cmpl_cons,
                        out_cons, abort, invalidate, q_cycles, q_reads,
                 input  desc_cons, cmpl_prod, q_state, q_status, q_tag, cmpl_event, fatal,
                        out_prod, q_count, invalidate_busy, lane_busy);
  modport cmd   (input  enable, desc_base, desc_log2, desc_prod, cmpl_base, cmpl_log2, cmpl_cons,
                        q_cycles, q_reads, out_prod, invalidate_busy,
                 output desc_cons, cmpl_prod, q_state, q_status, q_tag, cmpl_event, fatal);
  modport out   (input  out_cons, abort, output out_prod, q_count);
  modport err   (input  abort);
  modport cache (input  invalidate, output invalidate_busy);
endinterface
