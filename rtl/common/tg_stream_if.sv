// ============================================================================
// tg_stream_if.sv : Lane stream prefetch and stream buffer reads
// ============================================================================

interface tg_stream_if
  import tg_pkg::*;
();
  logic                      open_valid;
  logic                      open_ready;
  stream_open_t              open;
  logic [STREAMS-1:0]        close;
  logic [STREAMS-1:0]        data_valid;
  logic [STREAMS-1:0]        data_ready;
  logic [STREAMS-1:0]        data_err;
  logic [STREAMS-1:0][LINE_W-1:0] data;

  modport lane (output open_valid, open, close, data_ready,
                input  open_ready, data_valid, data_err, data);
  modport mem  (input  open_valid, open, close, data_ready,
                output open_ready, data_valid, data_err, data);
  modport mon  (input  open_valid, open, open_ready, close, data_valid, data_ready, data_err, data);
endinterface
