// ============================================================================
// tg_common_bind.sv : Checker binds for the shared wrappers
// ============================================================================

bind tg_fifo tg_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

// The skid buffer is checked as a FIFO of two words without a count
bind tg_skid tg_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (2),
    .COUNTED(1'b0)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (2'd0)
);

bind tg_ram_1p tg_ram_chk #(
    .WORDS(WORDS)
) u_ram_chk (
    .clk   (clk),
    .enable(ce),
    .addr  (addr)
);

bind tg_ram_1r1w tg_ram_chk #(
    .WORDS(WORDS)
) u_write_chk (
    .clk   (clk),
    .enable(we),
    .addr  (waddr)
);

bind tg_ram_1r1w tg_ram_chk #(
    .WORDS(WORDS)
) u_read_chk (
    .clk   (clk),
    .enable(re),
    .addr  (raddr)
);
