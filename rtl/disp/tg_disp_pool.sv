// ============================================================================
// tg_disp_pool.sv : Split chunk identifiers and group slots of one query
// ============================================================================

module tg_disp_pool
  import tg_pkg::*;
#(
    parameter  int IDS  = 256,
    localparam int ID_W = $clog2(IDS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   take,
    input  logic                   take_group,
    input  logic                   free_valid,
    input  logic [       ID_W-1:0] free_id,
    input  logic                   release_valid,
    input  logic [       ID_W-1:0] release_id,
    input  logic                   group_release_valid,
    input  logic [    GROUP_W-1:0] group_release,
    input  logic                   group_free_valid,
    input  logic [    GROUP_W-1:0] group_free,
    output logic                   spare_valid,
    output logic [       ID_W-1:0] spare_id,
    output logic                   group_any,
    output logic [    GROUP_W-1:0] group_pick,
    output logic [GROUP_SLOTS-1:0] group_used
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int ROW_BITS = (IDS < 16) ? IDS : 16;
  localparam int ROWS = IDS / ROW_BITS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int BIT_W = $clog2(ROW_BITS);

  if ((1 << ID_W) != IDS) begin : g_ids_check
    $error("tg_disp_pool: IDS must be a power of two");
  end

  // ==========================================================================
  // Identifiers in use
  // ==========================================================================
  logic [     IDS-1:0] used;
  logic [    ROWS-1:0] row_free;
  logic                pick_valid;
  logic [   ROW_W-1:0] pick_row;
  logic                read_valid;
  logic [   ROW_W-1:0] read_row;
  logic [ROW_BITS-1:0] read_free;
  logic                row_found;
  logic [    ROWS-1:0] row_hot;
  logic [   ROW_W-1:0] row_pick;
  logic                bit_found;
  logic [ROW_BITS-1:0] bit_hot;
  logic [   BIT_W-1:0] bit_pick;
  logic                fill;
  logic [    ID_W-1:0] fill_id;
  logic [     IDS-1:0] set_mask;
  logic [     IDS-1:0] clear_mask;

  // Rows with a free identifier, a cycle old
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_free <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        row_free[r] <= !(&used[r*ROW_BITS+:ROW_BITS]);
      end
    end
  end

  tg_first_set #(
      .WIDTH(ROWS)
  ) u_row_pick (
      .set  (row_free),
      .found(row_found),
      .hot  (row_hot),
      .index(row_pick)
  );

  tg_first_set #(
      .WIDTH(ROW_BITS)
  ) u_bit_pick (
      .set  (read_free),
      .found(bit_found),
      .hot  (bit_hot),
      .index(bit_pick)
  );

  // ==========================================================================
  // Spare refill
  // ==========================================================================
  // The spare is refilled in three steps: a row with a free identifier, that
  // row's free bits, and the lowest of them. Only this path marks identifiers
  // used and only one refill runs at a time, so a row seen free stays free;
  // a row found full anyway is simply tried again.
  assign fill    = read_valid && bit_found;

  if (ROWS > 1) begin : g_rows
    assign fill_id = ID_W'({read_row, bit_pick});
  end else begin : g_one_row
    // A single row has nothing to select
    logic unused_row;
    assign unused_row = ^read_row;
    assign fill_id    = ID_W'(bit_pick);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pick_valid  <= 1'b0;
      read_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      pick_valid <= !spare_valid && !pick_valid && !read_valid && row_found;
      read_valid <= pick_valid;
      if (take) begin
        spare_valid <= 1'b0;
      end else if (fill) begin
        spare_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pick_row <= row_pick;
    read_row <= pick_row;
    if (fill) begin
      spare_id <= fill_id;
    end
  end

  if (ROWS > 1) begin : g_row_read
    logic [ROWS-1:0][ROW_BITS-1:0] used_rows;

    assign used_rows = used;

    always_ff @(posedge clk) begin
      read_free <= ~used_rows[pick_row];
    end
  end else begin : g_one_read
    always_ff @(posedge clk) begin
      read_free <= ~used;
    end
  end

  always_comb begin
    set_mask   = '0;
    clear_mask = '0;
    if (fill) begin
      set_mask[fill_id] = 1'b1;
    end
    if (free_valid) begin
      clear_mask[free_id] = 1'b1;
    end
    if (release_valid) begin
      clear_mask[release_id] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      used <= '0;
    end else begin
      used <= (used & ~clear_mask) | set_mask;
    end
  end

  // ==========================================================================
  // Group slots
  // ==========================================================================
  logic [GROUP_SLOTS-1:0] group_unused;
  logic [GROUP_SLOTS-1:0] group_hot;
  logic [GROUP_SLOTS-1:0] group_set;
  logic [GROUP_SLOTS-1:0] group_clear;
  logic                   unused_hot;

  assign group_unused = ~group_used;

  tg_first_set #(
      .WIDTH(GROUP_SLOTS)
  ) u_group_pick (
      .set  (group_unused),
      .found(group_any),
      .hot  (group_hot),
      .index(group_pick)
  );

  assign unused_hot = ^{row_hot, bit_hot, group_hot};

  always_comb begin
    group_set   = '0;
    group_clear = '0;
    if (take_group) begin
      group_set[group_pick] = 1'b1;
    end
    if (group_release_valid) begin
      group_clear[group_release] = 1'b1;
    end
    if (group_free_valid) begin
      group_clear[group_free] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_used <= '0;
    end else begin
      group_used <= (group_used & ~group_clear) | group_set;
    end
  end

endmodule
