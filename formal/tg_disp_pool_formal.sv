// ============================================================================
// tg_disp_pool_formal.sv : Proof harness of the chunk identifier pool
// ============================================================================

module tg_disp_pool_formal
  import tg_pkg::*;
#(
    parameter  int IDS  = 32,
    localparam int ID_W = $clog2(IDS)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               take_in,
    input logic               take_group_in,
    input logic               free_valid,
    input logic [   ID_W-1:0] free_id,
    input logic               release_valid,
    input logic [   ID_W-1:0] release_id,
    input logic               group_release_valid,
    input logic [GROUP_W-1:0] group_release,
    input logic               group_free_valid,
    input logic [GROUP_W-1:0] group_free
);

  localparam int ROW_BITS = (IDS < 16) ? IDS : 16;

  typedef enum logic [1:0] {
    O_POOL  = 2'd0,
    O_SPARE = 2'd1,
    O_OUT   = 2'd2
  } owner_e;

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign checking = started && rst_n;

  // ==========================================================================
  // Pool
  // ==========================================================================
  logic                   take;
  logic                   take_group;
  logic                   spare_valid;
  logic [       ID_W-1:0] spare_id;
  logic                   group_any;
  logic [    GROUP_W-1:0] group_pick;
  logic [GROUP_SLOTS-1:0] group_used;

  // The dispatcher hands out the spare only while it is valid, and a group
  // slot only while one is free.
  assign take       = take_in && spare_valid;
  assign take_group = take_group_in && take && group_any;

  tg_disp_pool #(
      .IDS(IDS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (clear),
      .take               (take),
      .take_group         (take_group),
      .free_valid         (free_valid),
      .free_id            (free_id),
      .release_valid      (release_valid),
      .release_id         (release_id),
      .group_release_valid(group_release_valid),
      .group_release      (group_release),
      .group_free_valid   (group_free_valid),
      .group_free         (group_free),
      .spare_valid        (spare_valid),
      .spare_id           (spare_id),
      .group_any          (group_any),
      .group_pick         (group_pick),
      .group_used         (group_used)
  );

  // ==========================================================================
  // Owner of one tracked identifier and one tracked group slot
  // ==========================================================================
  // An identifier is in the pool, held as the spare, or out with a split
  // request or a running chunk. Only its holder returns it, once, by a free
  // or a release. The marks have no reset and hold their values.
  logic   [   ID_W-1:0] mark;
  logic   [GROUP_W-1:0] mark_group;
  owner_e               owner;
  logic                 group_out;
  logic                 mark_back;
  logic                 group_back;

  always_ff @(posedge clk) begin
    mark       <= mark;
    mark_group <= mark_group;
  end

  assign mark_back = (free_valid && (free_id == mark)) || (release_valid && (release_id == mark));
  assign group_back = (group_release_valid && (group_release == mark_group)) ||
      (group_free_valid && (group_free == mark_group));

  always_comb begin
    if (checking) begin
      assume (!(free_valid && release_valid && (free_id == release_id)));
      assume (!(group_release_valid && group_free_valid && (group_release == group_free)));
      assume (!mark_back || (owner == O_OUT));
      assume (!group_back || group_out);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      owner     <= O_POOL;
      group_out <= 1'b0;
    end else begin
      if (u_dut.fill && (u_dut.fill_id == mark)) begin
        owner <= O_SPARE;
      end else if (take && (spare_id == mark)) begin
        owner <= O_OUT;
      end else if (mark_back) begin
        owner <= O_POOL;
      end
      if (take_group && (group_pick == mark_group)) begin
        group_out <= 1'b1;
      end else if (group_back) begin
        group_out <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (checking) begin
      // The refill takes only an identifier that nobody holds
      assert (!(u_dut.fill && (u_dut.fill_id == mark)) || (owner == O_POOL));
      assert (!(take_group && (group_pick == mark_group)) || !group_out);
      assert ((owner == O_SPARE) == (spare_valid && (spare_id == mark)));
      assert (u_dut.used[mark] == (owner != O_POOL));
      assert (group_used[mark_group] == group_out);

      // Invariants of the three-step refill
      assert (!u_dut.read_valid || !u_dut.read_free[32'(mark) % ROW_BITS] ||
              (32'(u_dut.read_row) != 32'(mark) / ROW_BITS) || (owner == O_POOL));
      assert (!(u_dut.pick_valid || u_dut.read_valid) || !spare_valid);
      assert (!(u_dut.pick_valid && u_dut.read_valid));
      assert (!(u_dut.fill && spare_valid));
    end
  end

endmodule
