package tb_lve_pid_classifier_pkg;

  import lve_pkg::*;

  localparam int WAYS = 4;
  localparam int SLOTS = 2;
  localparam int STASH = 8;
  localparam int LATENCY = 3;
  localparam int NEIGHBOURS = 6;  // updates share each resident's row

  typedef logic [PORT_ID_W-1:0] port_id_t;
  typedef logic [CLS_ROW_W-1:0] row_t;

  // H3 CONSTANTS
  // Taken from the table in the interface document, not from the package.
  localparam logic [7:0] Q[WAYS][PORT_ID_W] = '{
      '{
          8'h3a,
          8'hc5,
          8'h71,
          8'h9e,
          8'h2d,
          8'hb4,
          8'h58,
          8'he7,
          8'h16,
          8'hab,
          8'h4f,
          8'hd2,
          8'h83,
          8'h6c,
          8'hf9,
          8'h25
      },
      '{
          8'hd1,
          8'h4b,
          8'ha6,
          8'h1f,
          8'he8,
          8'h73,
          8'h9c,
          8'h35,
          8'hca,
          8'h57,
          8'h2e,
          8'hb9,
          8'h64,
          8'hf3,
          8'h08,
          8'h8d
      },
      '{
          8'h6f,
          8'hb2,
          8'h19,
          8'hc4,
          8'h7d,
          8'h26,
          8'he1,
          8'h5a,
          8'ha3,
          8'h3e,
          8'hd5,
          8'h48,
          8'h97,
          8'h0b,
          8'h7c,
          8'hf6
      },
      '{
          8'h94,
          8'h2f,
          8'hdb,
          8'h63,
          8'h0e,
          8'hc7,
          8'h35,
          8'ha8,
          8'h51,
          8'hec,
          8'h8a,
          8'h1d,
          8'hbf,
          8'h42,
          8'he5,
          8'h79
      }
  };

  // Extra rule a response must meet, beside agreeing with the model.
  typedef enum int {
    RULE_NONE,
    RULE_HIT,
    RULE_DUP
  } rule_e;

  // RANDOM NUMBERS
  // A private xorshift generator keeps a run reproducible from its printed seed.
  class rng;
    local longint unsigned state;

    function new(int unsigned seed);
      state = {32'h9e3779b9, seed} | 64'd1;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned n);
      return next() % n;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // TRANSACTIONS
  class request;
    lve_cls_op_e op;
    port_id_t port_id;
    lve_cls_entry_t entry;
    row_t row;
    rule_e rule;

    function new(lve_cls_op_e op, port_id_t port_id, lve_cls_entry_t entry = '0, row_t row = '0,
                 rule_e rule = RULE_NONE);
      this.op = op;
      this.port_id = port_id;
      this.entry = entry;
      this.row = row;
      this.rule = rule;
    endfunction
  endclass

  class response;
    logic hit;
    lve_cls_entry_t entry;
    lve_result_e result;
    logic in_stash;
    logic [1:0] way;
    row_t row;

    function new();
      hit = 1'b0;
      entry = '0;
      result = RES_OK;
      in_stash = 1'b0;
      way = '0;
      row = '0;
    endfunction

    function bit same(response other);
      return hit === other.hit && entry === other.entry && result === other.result &&
          in_stash === other.in_stash && way === other.way && row === other.row;
    endfunction

    function string show();
      return $sformatf(
          "%s hit %b entry {v %b id %h onu %0d bc %b enc %b} stash %b way %0d row %0d",
          result.name(),
          hit,
          entry.valid,
          entry.port_id,
          entry.onu,
          entry.bcast,
          entry.encrypt,
          in_stash,
          way,
          row
      );
    endfunction
  endclass

  // TABLE MODEL
  // A table of fewer rows uses the low bits of the same hash.
  class table_model #(
      int ROWS = 256
  );
    lve_cls_entry_t rows[WAYS][ROWS][SLOTS];
    lve_cls_entry_t stash[STASH];
    int unsigned model_errors;

    function new();
      model_errors = 0;
      for (int w = 0; w < WAYS; w++) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int e = 0; e < SLOTS; e++) begin
            rows[w][r][e] = '0;
          end
        end
      end
      for (int s = 0; s < STASH; s++) begin
        stash[s] = '0;
      end
    endfunction

    static function row_t hash(int way, port_id_t port_id);
      row_t row = '0;
      for (int i = 0; i < PORT_ID_W; i++) begin
        if (port_id[i]) row = row ^ Q[way][i];
      end
      return row_t'(int'(row) % ROWS);
    endfunction

    // Location of a port ID: way and slot in its row, or a stash index.
    function bit find(port_id_t port_id, output int way, output int slot, output int index);
      int found_count = 0;
      way   = -1;
      slot  = -1;
      index = -1;
      for (int w = 0; w < WAYS; w++) begin
        row_t r = hash(w, port_id);
        for (int e = 0; e < SLOTS; e++) begin
          if (rows[w][r][e].valid && rows[w][r][e].port_id == port_id) begin
            found_count++;
            way  = w;
            slot = e;
          end
        end
      end
      for (int s = 0; s < STASH; s++) begin
        if (stash[s].valid && stash[s].port_id == port_id) begin
          found_count++;
          index = s;
        end
      end
      if (found_count > 1) begin
        model_errors++;
        $error("model holds %0d entries for port ID %h", found_count, port_id);
      end
      return found_count > 0;
    endfunction

    function bit present(port_id_t port_id);
      int way, slot, index;
      return find(port_id, way, slot, index);
    endfunction

    function bit in_stash(port_id_t port_id);
      int way, slot, index;
      void'(find(port_id, way, slot, index));
      return index >= 0;
    endfunction

    function void located(response rsp, port_id_t port_id, int way, int slot, int index);
      rsp.hit = 1'b1;
      if (index >= 0) begin
        rsp.entry = stash[index];
        rsp.in_stash = 1'b1;
        rsp.row = row_t'(index);
      end else begin
        rsp.entry = rows[way][hash(way, port_id)][slot];
        rsp.way   = 2'(way);
        rsp.row   = hash(way, port_id);
      end
    endfunction

    function response apply(request req);
      response rsp = new();
      int way, slot, index;
      bit found = find(req.port_id, way, slot, index);
      lve_cls_entry_t fresh;

      fresh = req.entry;
      fresh.valid = 1'b1;
      fresh.port_id = req.port_id;

      case (req.op)
        CLS_LOOKUP: begin
          if (found) located(rsp, req.port_id, way, slot, index);
        end

        CLS_READ: begin
          if (found) located(rsp, req.port_id, way, slot, index);
          else rsp.result = RES_CLS_MISSING;
        end

        CLS_INSERT: begin
          if (found) begin
            located(rsp, req.port_id, way, slot, index);
            rsp.result = RES_CLS_DUP;
          end else begin
            int best = -1;
            int best_load = SLOTS;
            for (int w = 0; w < WAYS; w++) begin
              row_t r = hash(w, req.port_id);
              int   load = int'(rows[w][r][0].valid) + int'(rows[w][r][1].valid);
              if (load < best_load) begin
                best = w;
                best_load = load;
              end
            end
            if (best >= 0) begin
              row_t r = hash(best, req.port_id);
              int   e = rows[best][r][0].valid ? 1 : 0;
              rows[best][r][e] = fresh;
              rsp.entry = fresh;
              rsp.way = 2'(best);
              rsp.row = r;
            end else begin
              int free = -1;
              for (int s = STASH - 1; s >= 0; s--) begin
                if (!stash[s].valid) free = s;
              end
              if (free >= 0) begin
                stash[free] = fresh;
                rsp.entry = fresh;
                rsp.in_stash = 1'b1;
                rsp.row = row_t'(free);
              end else begin
                rsp.result = RES_CLS_FULL;
              end
            end
          end
        end

        CLS_DELETE: begin
          if (!found) begin
            rsp.result = RES_CLS_MISSING;
          end else begin
            located(rsp, req.port_id, way, slot, index);
            if (index >= 0) stash[index] = '0;
            else rows[way][hash(way, req.port_id)][slot] = '0;
          end
        end

        CLS_MODIFY: begin
          if (!found) begin
            rsp.result = RES_CLS_MISSING;
          end else begin
            if (index >= 0) stash[index] = fresh;
            else rows[way][hash(way, req.port_id)][slot] = fresh;
            located(rsp, req.port_id, way, slot, index);
          end
        end

        CLS_CLEAR: begin
          for (int w = 0; w < WAYS; w++) begin
            for (int e = 0; e < SLOTS; e++) begin
              rows[w][req.row][e] = '0;
            end
          end
          if (int'(req.row) < STASH) stash[int'(req.row)] = '0;
          rsp.row = req.row;
        end

        default: begin
          model_errors++;
          $error("model got an unknown op %0d", req.op);
        end
      endcase
      return rsp;
    endfunction

    // Every port ID held, rows first.
    function void held(ref port_id_t ids[$]);
      ids.delete();
      for (int w = 0; w < WAYS; w++) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int e = 0; e < SLOTS; e++) begin
            if (rows[w][r][e].valid) ids.push_back(rows[w][r][e].port_id);
          end
        end
      end
      for (int s = 0; s < STASH; s++) begin
        if (stash[s].valid) ids.push_back(stash[s].port_id);
      end
    endfunction
  endclass

  class pending;
    request req;
    response expected;
    int unsigned cycle;
  endclass

  // ENVIRONMENT
  class env #(
      int ROWS = 256
  );
    localparam int TABLE_SIZE = WAYS * ROWS * SLOTS + STASH;

    typedef table_model#(ROWS) model_t;

    virtual tb_lve_pid_classifier_if vif;
    string name;
    model_t model;
    rng random;
    int unsigned seed;
    int unsigned passed;
    int unsigned failed;
    int unsigned stash_inserts;
    int unsigned resident_misses;
    pending queue[$];
    response last_expected;

    function new(virtual tb_lve_pid_classifier_if vif, int unsigned seed, string name);
      this.vif = vif;
      this.seed = seed;
      this.name = name;
      model = new();
      random = new(seed);
      passed = 0;
      failed = 0;
      stash_inserts = 0;
      resident_misses = 0;
    endfunction

    function void fail(string what);
      failed++;
      $error("%s seed %0d cycle %0d: %s", name, seed, vif.cycle, what);
    endfunction

    // CHECKING
    function void check_response();
      pending  item;
      response seen;

      if ($isunknown(vif.rsp_valid)) fail("rsp_valid_o is unknown");
      while (queue.size() > 0 && queue[0].cycle + LATENCY < vif.cycle) begin
        item = queue.pop_front();
        fail($sformatf(
             "no response to %s %h issued in cycle %0d",
             item.req.op.name(),
             item.req.port_id,
             item.cycle
             ));
      end
      if (vif.rsp_valid !== 1'b1) return;
      if (queue.size() == 0 || queue[0].cycle + LATENCY != vif.cycle) begin
        fail("response without a request three cycles earlier");
        return;
      end

      item = queue.pop_front();
      seen = new();
      seen.hit = vif.rsp_hit;
      seen.entry = vif.rsp_entry;
      seen.result = vif.rsp_result;
      seen.in_stash = vif.rsp_in_stash;
      seen.way = vif.rsp_way;
      seen.row = vif.rsp_row;

      if (seen.same(item.expected)) begin
        passed++;
      end else begin
        fail($sformatf(
             "%s %h: expected %s, seen %s",
             item.req.op.name(),
             item.req.port_id,
             item.expected.show(),
             seen.show()
             ));
      end

      case (item.req.rule)
        RULE_HIT: begin
          if (seen.hit === 1'b1) begin
            passed++;
          end else begin
            resident_misses++;
            fail($sformatf(
                 "resident %h missed during updates: expected a hit, seen %s",
                 item.req.port_id,
                 seen.show()
                 ));
          end
        end
        RULE_DUP: begin
          if (seen.result === RES_CLS_DUP) passed++;
          else
            fail(
                $sformatf(
                "insert of present %h: expected RES_CLS_DUP, seen %s", item.req.port_id, seen.show()
                ));
        end
        default: begin
        end
      endcase

      if (item.req.op == CLS_INSERT && seen.result === RES_OK && seen.in_stash === 1'b1) begin
        stash_inserts++;
      end
    endfunction

    // DRIVING
    // Inputs change on the falling edge, and responses are read there too.
    task send(request req);
      pending item = new();
      @(negedge vif.clk);
      check_response();
      while (vif.req_ready !== 1'b1) begin
        vif.req_valid = 1'b0;
        @(negedge vif.clk);
        check_response();
      end
      vif.req_valid = 1'b1;
      vif.req_op = req.op;
      vif.req_port_id = req.port_id;
      vif.req_entry = req.entry;
      vif.req_row = req.row;
      item.req = req;
      item.expected = model.apply(req);
      item.cycle = vif.cycle;
      queue.push_back(item);
      last_expected = item.expected;
    endtask

    task idle(int cycles);
      repeat (cycles) begin
        @(negedge vif.clk);
        check_response();
        vif.req_valid = 1'b0;
      end
    endtask

    task drain();
      idle(LATENCY + 2);
      if (queue.size() != 0) fail($sformatf("%0d responses still owed", queue.size()));
    endtask

    // STIMULUS HELPERS
    function lve_cls_entry_t random_fields();
      lve_cls_entry_t entry;
      entry = lve_cls_entry_t'(random.next());
      entry.valid = random.chance(50);
      return entry;
    endfunction

    function int pick_index(int size);
      return int'(random.below(size));
    endfunction

    function port_id_t absent_id();
      port_id_t id;
      do id = port_id_t'(random.next()); while (model.present(id));
      return id;
    endfunction

    // Nonzero port IDs that hash to row 0 of a way, so that XOR with one
    // keeps the row of that way.
    function void same_row_masks(int way, int count, ref port_id_t masks[$]);
      port_id_t mask = port_id_t'(random.next());
      masks.delete();
      while (masks.size() < count) begin
        mask = mask + 1;
        if (mask != 0 && model_t::hash(way, mask) == 0) masks.push_back(mask);
      end
    endfunction

    task insert(port_id_t id, rule_e rule = RULE_NONE);
      request req = new(CLS_INSERT, id, random_fields(), '0, rule);
      send(req);
    endtask

    task sweep();
      for (int r = 0; r < ROWS; r++) begin
        request req = new(CLS_CLEAR, port_id_t'(random.next()), '0, row_t'(r));
        send(req);
      end
      drain();
    endtask

    task random_op(ref port_id_t pool[$], ref port_id_t last);
      request req;
      port_id_t id;
      int pick = random.below(100);

      if (random.chance(30)) id = last;
      else if (random.chance(5)) id = port_id_t'(random.next());
      else id = pool[pick_index(pool.size())];
      last = id;

      if (pick < 30) begin
        req = new(CLS_INSERT, id, random_fields());
      end else if (pick < 50) begin
        req = new(CLS_DELETE, id);
      end else if (pick < 64) begin
        req = new(CLS_MODIFY, id, random_fields());
      end else if (pick < 78) begin
        req = new(CLS_READ, id);
      end else if (pick < 98) begin
        req = new(CLS_LOOKUP, id);
      end else if (random.chance(50)) begin
        req = new(CLS_CLEAR, id, '0, row_t'(random.below(STASH)));
      end else begin
        req = new(CLS_CLEAR, id, '0, model_t::hash(random.below(WAYS), id));
      end
      send(req);
    endtask

    // TESTS
    task test_random_mix(int ops);
      port_id_t pool [$];
      port_id_t masks[$];
      port_id_t last;

      sweep();
      for (int w = 0; w < WAYS; w++) begin
        port_id_t base = port_id_t'(random.next());
        pool.push_back(base);
        same_row_masks(w, 8, masks);
        foreach (masks[i]) pool.push_back(base ^ masks[i]);
      end
      last = pool[0];
      for (int i = 0; i < ops; i++) random_op(pool, last);
      drain();
      $display("%s random mix: %0d ops on %0d port IDs", name, ops, pool.size());
    endtask

    task test_fill_and_churn(int ops);
      port_id_t held_ids[$];
      port_id_t pool[$];
      port_id_t last;
      int fulls = 0;
      int tries = 0;
      int stash_dups = 0;

      sweep();
      while (fulls < 16 && tries < 2 * TABLE_SIZE) begin
        insert(absent_id());
        if (last_expected.result == RES_CLS_FULL) fulls++;
        tries++;
      end
      drain();
      model.held(held_ids);
      $display("%s fill: %0d entries held after %0d inserts, %0d refused as full", name,
               held_ids.size(), tries, fulls);
      if (held_ids.size() < TABLE_SIZE * 3 / 4) begin
        fail($sformatf("fill reached only %0d entries", held_ids.size()));
      end else begin
        passed++;
      end

      // Every entry of the full table is found, and absent port IDs are not
      foreach (held_ids[i]) begin
        request req = new(CLS_LOOKUP, held_ids[i], '0, '0, RULE_HIT);
        send(req);
      end
      for (int i = 0; i < 64; i++) begin
        request req = new(CLS_LOOKUP, absent_id());
        send(req);
      end
      drain();

      // Duplicates of stash and row residents, back to back
      foreach (held_ids[i]) begin
        if (model.in_stash(held_ids[i])) begin
          insert(held_ids[i], RULE_DUP);
          stash_dups++;
        end else if (random.chance(3)) begin
          insert(held_ids[i], RULE_DUP);
        end
      end
      drain();
      if (stash_dups == STASH) passed++;
      else fail($sformatf("expected a full stash of %0d, found %0d", STASH, stash_dups));

      // Churn near capacity
      for (int i = 0; i < 64; i++) pool.push_back(held_ids[pick_index(held_ids.size())]);
      for (int s = 0; s < STASH; s++) pool.push_back(model.stash[s].port_id);
      for (int i = 0; i < 24; i++) pool.push_back(absent_id());
      last = pool[0];
      for (int i = 0; i < ops; i++) random_op(pool, last);
      drain();
      $display("%s churn: %0d ops near capacity", name, ops);
    endtask

    task test_thousand(int count);
      port_id_t ids[$];
      bit chosen[port_id_t];
      int unsigned start;

      sweep();
      start = stash_inserts;
      while (ids.size() < count) begin
        port_id_t id = port_id_t'(random.next());
        if (!chosen.exists(id)) begin
          chosen[id] = 1'b1;
          ids.push_back(id);
        end
      end
      foreach (ids[i]) insert(ids[i]);
      drain();
      $display("%s %0d inserts: %0d went to the stash", name, count, stash_inserts - start);

      foreach (ids[i]) begin
        request req = new(CLS_LOOKUP, ids[i], '0, '0, RULE_HIT);
        send(req);
      end
      for (int i = 0; i < count; i++) begin
        request req = new(CLS_LOOKUP, absent_id());
        send(req);
      end
      drain();
    endtask

    // Residents share their rows with a stream of inserts, deletes and
    // modifies, and a lookup of a resident follows each update at one and
    // two cycles.
    task test_hitless(int residents, int rounds);
      port_id_t ids[$];
      port_id_t neighbours[$];
      port_id_t masks[$];
      int start = resident_misses;

      sweep();
      for (int i = 0; i < residents; i++) begin
        port_id_t id = absent_id();
        ids.push_back(id);
        insert(id);
      end
      drain();

      foreach (ids[i]) begin
        int way, slot, index;
        void'(model.find(ids[i], way, slot, index));
        same_row_masks(way, NEIGHBOURS, masks);
        foreach (masks[m]) neighbours.push_back(ids[i] ^ masks[m]);
      end

      for (int n = 0; n < rounds; n++) begin
        int i;
        int choice;
        port_id_t other;
        request update;
        request look;

        i = int'(random.below(residents));
        choice = i * NEIGHBOURS + int'(random.below(NEIGHBOURS));
        other = neighbours[choice];
        choice = int'(random.below(4));
        case (choice)
          0: update = new(CLS_INSERT, other, random_fields());
          1: update = new(CLS_DELETE, other);
          2: update = new(CLS_MODIFY, other, random_fields());
          default: update = new(CLS_MODIFY, ids[i], random_fields());
        endcase
        send(update);
        look = new(CLS_LOOKUP, ids[i], '0, '0, RULE_HIT);
        send(look);
        look = new(CLS_LOOKUP, ids[i], '0, '0, RULE_HIT);
        send(look);
      end
      drain();

      foreach (ids[i]) begin
        request req = new(CLS_READ, ids[i], '0, '0, RULE_HIT);
        send(req);
      end
      drain();
      $display("%s hitless: %0d rounds over %0d residents, %0d misses", name, rounds, residents,
               resident_misses - start);
    endtask

    task test_duplicates();
      port_id_t id;

      sweep();
      id = absent_id();
      insert(id);
      insert(id, RULE_DUP);
      insert(id, RULE_DUP);
      idle(1);
      insert(id, RULE_DUP);
      idle(4);
      insert(id, RULE_DUP);
      begin
        request req = new(CLS_DELETE, id);
        send(req);
      end
      insert(id);
      insert(id, RULE_DUP);
      drain();
    endtask

  endclass

endpackage
