// ============================================================================
// tb_lane_order.sv : Output unit model of ordered mode
// ============================================================================

package tb_lane_order_pkg;
  import tg_pkg::*;

  localparam int WIN_SHARE = WINDOW_WORDS * 3 / 4;
  localparam int WIN_ADMIT = WIN_SHARE * 3 / 4;

  typedef struct {
    int lane;
    int ctx;
    int query;
    int chunk;
    int due;
  } request_t;

  typedef struct {
    int lane;
    int ctx;
    bit granted;
    int at;
    int race;
  } answer_t;

  // A refusal raced by the admission of its chunk
  typedef struct {
    int lane;
    int ctx;
    int chunk;
    int broadcast;
    int at;
    int lead;
    bit asked_again;
  } race_t;

  class order_model;
    int          lanes;
    bit          ordered;
    bit          live;
    int          now;
    int          errors;

    // Test controls
    bit          hold;
    bit          grant_gone;
    int          hold_max;
    bit          race;
    int          share;
    int          horizon_limit;

    // Chunk order, horizon and window
    int          order         [$];
    bit          admitted      [int];
    result_t     stored        [int] [$];
    bit          head_seen     [int];
    int          unused        [string];
    int          reserved;

    // Requests, answers and broadcasts
    request_t    held          [$];
    answer_t     answers       [$];
    int          broadcast_at  [int];
    bit          answer_valid  [];
    bit          answer_granted[];
    int          answer_ctx    [];
    bit          horizon_valid;
    int          horizon_chunk;
    race_t       races         [$];

    // Counts
    int          window_entries;
    int          head_window_entries;
    int          requests;
    int          grants;
    int          refusals;
    int          delays;
    int          race_refusals;
    int          race_leads    [int];
    int          asked_again;
    int          committed;
    bit          have_last;
    int unsigned last_key      [$];
    int unsigned last_group;

    function new(int lanes);
      this.lanes     = lanes;
      answer_valid   = new[lanes];
      answer_granted = new[lanes];
      answer_ctx     = new[lanes];
      errors         = 0;
      now            = 0;
      hold           = 1'b0;
      grant_gone     = 1'b0;
      hold_max       = 8;
      race           = 1'b0;
      start(1'b0);
    endfunction

    // A new query in the slot. Requests still held belong to the old query
    // and are refused as the slot controls show it gone.
    function void start(bit ordered);
      this.ordered = ordered;
      order.delete();
      admitted.delete();
      stored.delete();
      head_seen.delete();
      unused.delete();
      races.delete();
      race_leads.delete();
      for (int lead = -1; lead <= 3; lead++) race_leads[lead] = 0;
      reserved       = 0;
      share          = ($urandom_range(0, 1) == 0) ? 4 : WIN_SHARE - 2;
      horizon_limit  = $urandom_range(1, HORIZON_CHUNKS);
      window_entries = 0;
      head_window_entries = 0;
      requests       = 0;
      grants         = 0;
      refusals       = 0;
      delays         = 0;
      race_refusals  = 0;
      asked_again    = 0;
      committed      = 0;
      have_last      = 1'b0;
      last_group     = 0;
      last_key.delete();
    endfunction

    function void fail(string what);
      $error("order model: %s", what);
      errors++;
    endfunction

    local function string key(int lane, int chunk);
      return $sformatf("%0d:%0d", lane, chunk);
    endfunction

    function bit head_valid();
      return ordered && (order.size() > 0);
    endfunction

    function int head();
      return (order.size() > 0) ? order[0] : 0;
    endfunction

    local function int position(int chunk);
      foreach (order[i]) if (order[i] == chunk) return i;
      return -1;
    endfunction

    // ========================================================================
    // Order and horizon
    // ========================================================================
    // Admissions go out one a cycle, in the first free cycle from the one
    // asked for.
    local function void admit(int chunk, int at);
      admitted[chunk] = 1'b1;
      while (broadcast_at.exists(at)) at++;
      broadcast_at[at] = chunk;
    endfunction

    // The admitted chunks are always the head and the chunks after it
    local function void check_horizon();
      bit gap;
      gap = 1'b0;
      foreach (order[i]) begin
        if (!admitted.exists(order[i])) gap = 1'b1;
        else if (gap) fail($sformatf("chunk %0d admitted behind a gap in the horizon", order[i]));
      end
    endfunction

    function void append(int chunk);
      order.push_back(chunk);
      if (order.size() == 1) admit(chunk, now);
    endfunction

    function void register(int chunk, int new_chunk);
      int i;
      i = position(chunk);
      if (i < 0) begin
        if (ordered) fail($sformatf("registration after chunk %0d, which is not in the order", chunk));
        return;
      end
      order.insert(i + 1, new_chunk);
      if (admitted.exists(chunk)) admit(new_chunk, now);
    endfunction

    // In race mode a chunk enters the horizon only as the head or as the
    // chunk of a raced refusal.
    local function void advance(bit force_one);
      int next;
      next = -1;
      foreach (order[i]) begin
        if (!admitted.exists(order[i])) begin
          next = i;
          break;
        end
      end
      if (next < 1) return;
      if (force_one || ((next - 1 < horizon_limit) && (reserved < WIN_ADMIT))) begin
        admit(order[next], now);
      end
    endfunction

    // ========================================================================
    // Window requests
    // ========================================================================
    function void request(int lane, int query, int chunk, int ctx);
      request_t r;
      requests++;
      foreach (held[i]) begin
        if ((held[i].lane == lane) && (held[i].query == query)) begin
          fail($sformatf("lane %0d: second request of query %0d while one is held", lane, query));
        end
      end
      foreach (answers[i]) begin
        if ((answers[i].lane == lane) && (answers[i].ctx == ctx)) begin
          fail($sformatf("lane %0d: request of context %0d before its answer", lane, ctx));
        end
      end
      foreach (races[i]) begin
        if ((races[i].lane == lane) && (races[i].ctx == ctx) && (races[i].chunk == chunk)
            && !races[i].asked_again) begin
          races[i].asked_again = 1'b1;
          asked_again++;
        end
      end
      r.lane  = lane;
      r.ctx   = ctx;
      r.query = query;
      r.chunk = chunk;
      r.due   = now + $urandom_range(0, 2);
      held.push_back(r);
    endfunction

    local function void answer(request_t r, bit granted, int at, int race = -1);
      answer_t a;
      a.lane    = r.lane;
      a.ctx     = r.ctx;
      a.granted = granted;
      a.at      = at;
      a.race    = race;
      answers.push_back(a);
      if (granted) begin
        grants++;
        reserved++;
        unused[key(r.lane, r.chunk)]++;
      end else begin
        refusals++;
      end
    endfunction

    // One held request is decided a cycle. A refusal is checked ahead of the
    // room, so a request whose chunk has become the head is always refused.
    local function void decide();
      int       ready[$];
      int       pick;
      request_t r;
      foreach (held[i]) if (held[i].due <= now) ready.push_back(i);
      if (ready.size() == 0) return;
      pick = ready[$urandom_range(0, ready.size() - 1)];
      r = held[pick];
      if (!live || !ordered || (r.query != 0)) begin
        // A grant decided in the cycle of a kill reaches the lane after it
        held.delete(pick);
        answer(r, grant_gone, now);
      end else if ((order.size() > 0) && (order[0] == r.chunk)) begin
        held.delete(pick);
        answer(r, 1'b0, now);
      end else if (!admitted.exists(r.chunk)) begin
        int i;
        int lead;
        held.delete(pick);
        lead = (race_refusals == 0) ? 1 : $urandom_range(0, 3) - 1;
        i = position(r.chunk);
        if (i < 0) fail($sformatf("lane %0d: request for chunk %0d, which is not in the order",
                                  r.lane, r.chunk));
        // The admission goes out from one cycle after the refusal to two
        // cycles ahead of it. The chunks between the horizon and the raced
        // one are admitted first, so the horizon stays without a gap.
        if (race && (i > 0) && ($urandom_range(0, 1) == 0)
            && !broadcast_at.exists(now + 3 - lead)) begin
          race_t rc;
          rc.lane        = r.lane;
          rc.ctx         = r.ctx;
          rc.chunk       = r.chunk;
          rc.at          = now + 3;
          rc.broadcast   = now + 3 - lead;
          rc.lead        = lead;
          rc.asked_again = 1'b0;
          races.push_back(rc);
          race_refusals++;
          broadcast_at[rc.broadcast] = r.chunk;
          for (int j = 1; j < i; j++) if (!admitted.exists(order[j])) admit(order[j], now);
          admitted[r.chunk] = 1'b1;
          answer(r, 1'b0, rc.at, races.size() - 1);
        end else begin
          answer(r, 1'b0, now);
        end
      end else if (hold || (reserved >= share) || ($urandom_range(0, 3) == 0)) begin
        held[pick].due = now + $urandom_range(1, hold_max);
        delays++;
      end else begin
        held.delete(pick);
        answer(r, 1'b1, now + $urandom_range(0, 1));
      end
    endfunction

    // Called once a cycle, between the clock edges, after the lanes' requests
    // of the cycle. The outputs are driven at the next edge.
    function void step(bit live);
      this.live = live;
      now++;
      if (!live) begin
        foreach (unused[k]) reserved -= unused[k];
        unused.delete();
      end
      decide();
      if (!race && ($urandom_range(0, 1) == 0)) advance(1'b0);

      foreach (answer_valid[l]) answer_valid[l] = 1'b0;
      for (int i = 0; i < answers.size(); i++) begin
        if ((answers[i].at <= now) && !answer_valid[answers[i].lane]) begin
          answer_valid[answers[i].lane]   = 1'b1;
          answer_granted[answers[i].lane] = answers[i].granted;
          answer_ctx[answers[i].lane]     = answers[i].ctx;
          if ((answers[i].race >= 0) && (answers[i].race < races.size())) begin
            races[answers[i].race].at   = now;
            races[answers[i].race].lead = now - races[answers[i].race].broadcast;
            race_leads[races[answers[i].race].lead]++;
          end
          answers.delete(i);
          i--;
        end
      end
      horizon_valid = broadcast_at.exists(now);
      if (horizon_valid) begin
        horizon_chunk = broadcast_at[now];
        broadcast_at.delete(now);
      end
      check_horizon();
    endfunction

    // Every request was answered and nothing is held for the slot.
    function bit idle();
      return (held.size() == 0) && (answers.size() == 0);
    endfunction

    // Every chunk handed out was committed, no window entry is left and no
    // grant is left unused.
    function void check_drained(string name);
      int left;
      left = 0;
      foreach (unused[k]) left += unused[k];
      if (ordered && ((order.size() != 0) || (stored.size() != 0))) begin
        fail($sformatf("%s: %0d chunks left in the order, %0d with stored entries", name,
                       order.size(), stored.size()));
      end
      if (left != 0) fail($sformatf("%s: %0d window grants left unused", name, left));
    endfunction

    // ========================================================================
    // Entries
    // ========================================================================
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
      if (!live) return 1'b0;
      if (!unused.exists(key(lane, r.chunk)) || (unused[key(lane, r.chunk)] == 0)) begin
        fail($sformatf("lane %0d: window entry of chunk %0d without a window credit", lane,
                       r.chunk));
      end else begin
        unused[key(lane, r.chunk)]--;
        if (unused[key(lane, r.chunk)] == 0) unused.delete(key(lane, r.chunk));
      end
      // A grant that met a head change is spent on the next entry, which is
      // still ahead of every head entry of its chunk.
      if ((order.size() > 0) && (order[0] == r.chunk)) begin
        if (head_seen.exists(r.chunk)) begin
          fail($sformatf("lane %0d: window entry of chunk %0d after its head entries", lane,
                         r.chunk));
        end
        reserved--;
        head_window_entries++;
        commit(r);
      end else begin
        if (position(r.chunk) < 0) begin
          fail($sformatf("window entry of chunk %0d, which is not in the order", r.chunk));
        end else if (!admitted.exists(r.chunk)) begin
          fail($sformatf("window entry of chunk %0d, which is not admitted", r.chunk));
        end
        stored[r.chunk].push_back(r);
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

    // The head's finish moves the head on. The new head is admitted if it
    // was not, and its stored entries drain in order before its live ones.
    local function void commit(result_t r);
      check_order(r);
      if (r.kind != RES_FINISH) return;
      admitted.delete(order[0]);
      void'(order.pop_front());
      while (order.size() > 0) begin
        result_t list[$];
        bit      done;
        if (!admitted.exists(order[0])) admit(order[0], now);
        if (!stored.exists(order[0])) break;
        list = stored[order[0]];
        stored.delete(order[0]);
        reserved -= list.size();
        done = 1'b0;
        foreach (list[i]) begin
          check_order(list[i]);
          if (list[i].kind == RES_FINISH) done = 1'b1;
        end
        if (!done) break;
        admitted.delete(order[0]);
        void'(order.pop_front());
      end
    endfunction
  endclass

endpackage
