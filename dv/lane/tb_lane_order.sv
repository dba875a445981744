// ============================================================================
// tb_lane_order.sv : Output unit model of ordered mode
// ============================================================================

package tb_lane_order_pkg;
  import tg_pkg::*;

  // Entries that a lane may have picked before it saw the head move: its
  // result queue, the charge register, the boundary's head register and the
  // registered head flag, for two lanes.
  localparam int HEAD_LAG = 2 * (4 + 3);

  class order_model;
    int          lanes;
    bit          ordered;
    bit          hold;
    int          order         [$];
    result_t     stored        [int] [$];
    bit          head_seen     [int];
    int          since_head;
    int          granted       [];
    int          reserved;
    int          errors;
    int          window_entries;
    int          grants;
    int          committed;
    bit          have_last;
    int unsigned last_key      [$];
    int unsigned last_group;

    function new(int lanes);
      this.lanes = lanes;
      granted    = new[lanes];
      errors     = 0;
      hold       = 1'b0;
      start(1'b0);
    endfunction

    // A new query in the slot: every window credit is dropped on both sides.
    function void start(bit ordered);
      this.ordered = ordered;
      order.delete();
      stored.delete();
      head_seen.delete();
      foreach (granted[l]) granted[l] = 0;
      reserved       = 0;
      since_head     = 0;
      window_entries = 0;
      grants         = 0;
      committed      = 0;
      have_last      = 1'b0;
      last_group     = 0;
      last_key.delete();
    endfunction

    function void append(int chunk);
      order.push_back(chunk);
    endfunction

    function void register(int chunk, int new_chunk);
      foreach (order[i]) begin
        if (order[i] == chunk) begin
          order.insert(i + 1, new_chunk);
          return;
        end
      end
      if (ordered) fail($sformatf("registration after chunk %0d, which is not in the order", chunk));
    endfunction

    function bit head_valid();
      return ordered && (order.size() > 0);
    endfunction

    function int head();
      return (order.size() > 0) ? order[0] : 0;
    endfunction

    function void fail(string what);
      $error("order model: %s", what);
      errors++;
    endfunction

    // Every chunk handed out was committed, and no window entry is left.
    function void check_drained(string name);
      if (ordered && ((order.size() != 0) || (stored.size() != 0))) begin
        fail($sformatf("%s: %0d chunks left in the order, %0d with stored entries", name,
                       order.size(), stored.size()));
      end
    endfunction

    // Returns 1 when the entry gives back a head credit.
    function bit take(int lane, result_t r);
      if (r.kind == RES_SPLIT) begin
        if (r.window) fail("registration sent as a window entry");
        register(r.chunk, r.new_chunk);
        return 1'b0;
      end
      if (!ordered) begin
        if (r.window) fail($sformatf("window entry of chunk %0d of an unordered query", r.chunk));
        return 1'b1;
      end
      since_head++;
      if (!r.window) begin
        if ((order.size() == 0) || (order[0] != r.chunk)) begin
          fail($sformatf("lane %0d: head entry of chunk %0d while the head is %0d", lane, r.chunk,
                         head()));
        end
        head_seen[r.chunk] = 1'b1;
        commit(r);
        return 1'b1;
      end
      window_entries++;
      if (granted[lane] == 0) begin
        fail($sformatf("lane %0d: window entry of chunk %0d without a window credit", lane,
                       r.chunk));
      end else begin
        granted[lane]--;
        reserved--;
      end
      if ((order.size() > 0) && (order[0] == r.chunk)) begin
        // Sent just before the lane saw its chunk become the head
        if (head_seen.exists(r.chunk) || (since_head > HEAD_LAG)) begin
          fail($sformatf("lane %0d: window entry from the head chunk %0d", lane, r.chunk));
        end
        commit(r);
      end else begin
        bit known;
        known = 1'b0;
        foreach (order[i]) if (order[i] == r.chunk) known = 1'b1;
        if (!known) fail($sformatf("window entry of chunk %0d, which is not in the order", r.chunk));
        stored[r.chunk].push_back(r);
        reserved++;
      end
      return 1'b0;
    endfunction

    // Window credits are granted only to a lane that waits, and only against
    // free space in the query's half of the window.
    function bit grant(int lane, bit waiting);
      if (ordered && waiting && !hold && (granted[lane] < WINDOW_CREDITS)
          && (reserved < WINDOW_WORDS / 2) && ($urandom_range(0, 3) != 0)) begin
        granted[lane]++;
        reserved++;
        grants++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Results in commit order: tuples rise, group keys never fall.
    local function void check_order(result_t r);
      committed++;
      if (r.kind == RES_BLOCK) begin
        for (int i = 0; i < BLOCK_IDS; i++) begin
          if (r.mask[i]) begin
            int unsigned key[$];
            bit          above;
            bit          decided;
            for (int v = 0; v < r.depth; v++) key.push_back(r.prefix[v]);
            key.push_back(r.keys[i]);
            above   = !have_last;
            decided = !have_last;
            for (int v = 0; v < key.size() && !decided; v++) begin
              if (v >= last_key.size() || key[v] != last_key[v]) begin
                above   = (v >= last_key.size()) || (key[v] > last_key[v]);
                decided = 1'b1;
              end
            end
            if (!above) fail($sformatf("tuple committed out of order after %p: %p", last_key, key));
            last_key  = key;
            have_last = 1'b1;
          end
        end
      end else if (r.kind == RES_GROUP) begin
        if (r.prefix[0] < last_group) begin
          fail($sformatf("group %0d committed after group %0d", r.prefix[0], last_group));
        end
        last_group = r.prefix[0];
      end
    endfunction

    local function void commit(result_t r);
      check_order(r);
      if (r.kind != RES_FINISH) return;
      void'(order.pop_front());
      since_head = 0;
      // The new head's stored entries drain in order before its live ones.
      while ((order.size() > 0) && stored.exists(order[0])) begin
        result_t list[$];
        bit      done;
        list = stored[order[0]];
        stored.delete(order[0]);
        reserved -= list.size();
        done = 1'b0;
        foreach (list[i]) begin
          check_order(list[i]);
          if (list[i].kind == RES_FINISH) done = 1'b1;
        end
        if (!done) break;
        void'(order.pop_front());
      end
    endfunction
  endclass

endpackage
