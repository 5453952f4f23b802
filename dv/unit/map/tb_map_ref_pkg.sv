package tb_map_ref_pkg;

  import ppl_pkg::*;

  // write-backs of one entry after an error answer to its op's own map write
  localparam int unsigned RESTORE_TRIES = 4;

  // one map operation as the model sees it, from its pick to its result
  class op_rec;
    int unsigned seq;
    map_req_t req;
    entry_t pre;
    entry_t post;
    bit writes;
    bit written;
    map_rsp_t rsp;
    bit sevt_valid;
    slot_evt_t sevt;
    bit delta_valid;
    delta_t delta;
    bit frd_valid;
    bit resolved;
    bit error;
    entry_t ledger_before;
    bit write_error;
    bit write_taken;
    bit read_error;
    bit restore_ok;
    int unsigned restores_sent;
    int unsigned restores_refused;
    // superseded records this op changed, and their values before it
    int sup_slot;
    bit sup_slot_before;
    bit own_sup_before;

    function bit dump_commit();
      return req.op == MOP_COMMIT && req.src == MSRC_DUMP;
    endfunction

    function bit emits_sevt();
      if (error) begin
        return req.op == MOP_INSTALL || req.op == MOP_COMMIT;
      end
      return sevt_valid;
    endfunction

    function bit emits_delta();
      return !error && delta_valid;
    endfunction

    function bit emits_frd();
      return !error && frd_valid;
    endfunction
  endclass

  // one host command from its acceptance to its completion
  class host_cmd;
    int unsigned cmd_id;
    cmd_desc_t desc;
    int unsigned host_seq;
    logic [STATUS_W-1:0] static_status;
    bit admitted;
    bit pf_seen;
    bit fatal_seen;
    bit expect_set;
    cpl_t expected;
    int unsigned granted;
    int unsigned issued;
    int unsigned retired;
    bit trim_error;
    bit handed;
  endclass

  class map_ref;
    ppl_cfg_t cfg;
    int unsigned seg_shift;
    int unsigned errors;
    int unsigned checks;
    string last_error;

    entry_t map[];
    entry_t ledger[];
    bit superseded[];
    op_rec flight[int unsigned];
    op_rec by_lpa[int unsigned];
    op_rec rsp_q[$];
    op_rec sevt_q[$];
    op_rec delta_q[$];
    op_rec frd_q[$];
    op_rec read_q[$];
    int unsigned seq;

    host_cmd cmds[int unsigned];
    host_cmd order_q[$];
    host_cmd host_ops[$];
    host_cmd trims[$];
    int unsigned host_seq;

    map_req_t sent_commit[$];
    map_req_t sent_gc[$];
    map_req_t sent_replay[$];

    bit pf_active;
    bit fatal_mode;
    bit error_seen;
    int err_lpa;
    int err_seq;
    bit lock_held;
    int unsigned lock_seg;
    int unsigned chunk_limit;

    int unsigned ops_issued;
    int unsigned ops_retired;
    int unsigned cmds_completed;
    int unsigned deltas_seen;
    int unsigned sevts_seen;
    int unsigned count_by_op[8];
    int unsigned commit_hits;
    int unsigned commit_misses;
    int unsigned remap_hits;
    int unsigned remap_misses;
    int unsigned trim_tags;
    int unsigned inherits;
    int unsigned status_seen[16];
    int unsigned rec_drops;
    int unsigned read_skips;
    int unsigned dump_after_fatal;
    int unsigned written_after_fatal;
    int unsigned dump_in_range;
    int unsigned restores;
    int unsigned dump_hits;
    int unsigned dump_misses;
    int unsigned dump_foreign_hits;
    int unsigned dump_deltas;
    int unsigned dump_read_refused;
    int unsigned dump_write_refused;
    int unsigned host_commit_sup_hits;

    // entries whose every write-back was refused, with the two values they can hold
    entry_t lost_pre[int unsigned];
    entry_t lost_post[int unsigned];
    int unsigned lost_ops;

    function new(ppl_cfg_t c);
      cfg = c;
      seg_shift = $clog2(c.segment_entries);
      map = new[c.lpas];
      ledger = new[c.slots];
      foreach (ledger[i]) ledger[i] = ENTRY_UNMAPPED;
      superseded = new[c.slots];
      chunk_limit = 0;
      err_lpa = -1;
      err_seq = -1;
    endfunction

    function void fail(string message);
      errors++;
      last_error = message;
      if (errors <= 20) begin
        $display("ERROR model: %s at %0t", message, $time);
      end
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    // chunk bound, one log page of records unless the register is smaller
    function int unsigned chunk_max();
      int unsigned page_records;
      page_records = (LOG_PAGE_BYTES - TRAILER_BYTES) / (RECORD_W / 8);
      if (chunk_limit == 0 || chunk_limit > page_records) return page_records;
      return chunk_limit;
    endfunction

    function int unsigned seg_of(int unsigned lpa);
      return lpa >> seg_shift;
    endfunction

    // checks of a descriptor, in the order the specification lists them
    function logic [STATUS_W-1:0] static_status(cmd_desc_t d, bit mounted, bit owned, bit fatal);
      bit is_write;
      bit is_read;
      bit is_trim;
      longint unsigned trim_end;
      is_write = d.opcode == HOP_WRITE;
      is_read  = d.opcode == HOP_READ;
      is_trim  = d.opcode == HOP_TRIM;
      trim_end = longint'(d.lpa) + longint'(d.operand);
      if (!(is_write || is_read || is_trim)) return ST_BAD_OPCODE;
      if (!mounted) return ST_NOT_MOUNTED;
      if (pf_active) return ST_POWER_FAIL;
      if (fatal) return ST_FATAL;
      if (d.lpa >= cfg.lpas || (is_trim && trim_end > longint'(cfg.lpas))) return ST_LPA_RANGE;
      if ((is_write && d.stream >= cfg.host_streams) || (is_trim && d.operand == 0) ||
          (is_read && d.operand[31:UNIT_ADDR_W] != 0)) begin
        return ST_BAD_FIELD;
      end
      if (is_write && (d.operand >= cfg.slots || !owned)) return ST_BAD_SLOT;
      return ST_OK;
    endfunction

    function cpl_t host_cpl(int unsigned cmd_id, logic [STATUS_W-1:0] status);
      cpl_t c;
      c = '0;
      c.kind = CPL_HOST;
      c.status = status;
      c.cmd_id = cmd_id[CMD_ID_W-1:0];
      return c;
    endfunction

    // a descriptor has been accepted on the command port
    function logic [STATUS_W-1:0] host_accept(cmd_desc_t d, bit mounted, bit owned, bit fatal);
      host_cmd c;
      c = new();
      c.cmd_id = d.cmd_id;
      c.desc = d;
      c.host_seq = host_seq++;
      c.static_status = static_status(d, mounted, owned, fatal);
      c.pf_seen = pf_active;
      c.fatal_seen = fatal_mode;
      check(!cmds.exists(c.cmd_id), $sformatf("command id %0d reused while pending", c.cmd_id));
      cmds[c.cmd_id] = c;
      if (c.static_status != ST_OK) begin
        c.expect_set = 1'b1;
        c.expected   = host_cpl(c.cmd_id, c.static_status);
      end else if (d.opcode == HOP_TRIM) begin
        trims.push_back(c);
      end else begin
        order_q.push_back(c);
      end
      return c.static_status;
    endfunction

    function void power_fail();
      pf_active = 1'b1;
      foreach (cmds[i]) cmds[i].pf_seen = 1'b1;
    endfunction

    function void enter_fatal();
      fatal_mode = 1'b1;
      foreach (cmds[i]) cmds[i].fatal_seen = 1'b1;
    endfunction

    // energy admission granted
    function void adm_grant(logic [2:0] kind, logic [15:0] amount);
      host_cmd c;
      if (kind == ADM_HOST_WRITE || kind == ADM_HOST_READ) begin
        check(amount == 16'd1, "host admission amount is not one");
        if (order_q.size() == 0) begin
          fail("host admission granted with no command waiting");
          return;
        end
        c = order_q.pop_front();
        check(kind == ((c.desc.opcode == HOP_WRITE) ? ADM_HOST_WRITE : ADM_HOST_READ), $sformatf(
              "admission kind %0d for command %0d", kind, c.cmd_id));
        check(!pf_active, "host admission after power-fail");
        c.admitted = 1'b1;
        host_ops.push_back(c);
      end else if (kind == ADM_TRIM_CHUNK) begin
        int unsigned remaining;
        int unsigned want;
        c = chunk_trim();
        if (c == null) begin
          fail("trim chunk granted with no trim");
          return;
        end
        remaining = c.desc.operand - c.granted;
        want = (remaining < chunk_max()) ? remaining : chunk_max();
        check(amount == want, $sformatf("trim chunk %0d, expected %0d", amount, want));
        check(!pf_active, "trim chunk admitted after power-fail");
        c.granted += amount;
        c.admitted = 1'b1;
      end else begin
        fail($sformatf("admission kind %0d not expected from the command unit", kind));
      end
    endfunction

    // One trim expands at a time. Chunks go to the first trim not fully admitted and ops
    // to the first one with admitted lpas left, even if an older one waits to complete.
    function host_cmd chunk_trim();
      foreach (trims[i]) begin
        if (trims[i].granted < trims[i].desc.operand) return trims[i];
      end
      return null;
    endfunction

    function host_cmd op_trim();
      foreach (trims[i]) begin
        if (trims[i].issued < trims[i].granted) return trims[i];
      end
      return null;
    endfunction

    function bit in_trim_range(host_cmd t, int unsigned lpa);
      int unsigned next;
      int unsigned stop;
      next = t.desc.lpa + t.issued;
      stop = t.desc.lpa + t.desc.operand;
      // once a stop is due and the admitted chunk has gone out, the range may be dropped
      if ((pf_active || fatal_mode) && t.issued == t.granted) return 1'b0;
      return lpa >= next && lpa < stop;
    endfunction

    function bit same_req(map_req_t a, map_req_t b);
      map_req_t x;
      map_req_t y;
      x = a;
      y = b;
      x.hz = '0;
      y.hz = '0;
      return x == y;
    endfunction

    // an op has been handed to the map pipeline
    function void issue(map_req_t r);
      op_rec o;
      entry_t cur;
      int unsigned src_key;
      string tag;

      tag = $sformatf("op %0d lpa %0d src %0d hz %0d", r.op, r.lpa, r.src, r.hz);
      src_key = 0;
      ops_issued++;
      if (r.lpa >= cfg.lpas) begin
        fail({tag, ": lpa out of range"});
        return;
      end

      // source order
      case (r.src)
        MSRC_HOST: begin
          host_cmd c;
          if (host_ops.size() == 0) begin
            fail({tag, ": host op with no admitted command"});
            return;
          end
          c = host_ops.pop_front();
          check(
              r.op == ((c.desc.opcode == HOP_WRITE) ? MOP_INSTALL : MOP_LOOKUP) &&
                r.lpa == c.desc.lpa && r.cmd_id == c.cmd_id[CMD_ID_W-1:0],
              {tag, $sformatf(": host op does not match command %0d", c.cmd_id)});
          if (c.desc.opcode == HOP_WRITE) begin
            check(r.slot == slot_t'(c.desc.operand), {tag, ": install slot"});
          end else begin
            check(r.dest == unit_addr_t'(c.desc.operand), {tag, ": lookup destination"});
          end
          foreach (trims[i]) begin
            if (trims[i].host_seq < c.host_seq && in_trim_range(trims[i], r.lpa)) begin
              fail({tag, $sformatf(": host op inside the range of older trim %0d", trims[i].cmd_id)
                   });
            end
          end
          c.issued = 1;
        end
        MSRC_TRIM: begin
          host_cmd t;
          t = op_trim();
          if (t == null) begin
            fail({tag, ": trim op beyond its admitted chunks"});
            return;
          end
          if (!t.handed) begin
            t.handed = 1'b1;
            foreach (host_ops[i]) begin
              check(host_ops[i].host_seq > t.host_seq, {
                    tag, ": trim started before an older host op"});
            end
            foreach (order_q[i]) begin
              check(order_q[i].host_seq > t.host_seq, {tag, ": trim started before an older host op"
                    });
            end
          end
          check(
              r.op == MOP_TRIM && r.lpa == t.desc.lpa + t.issued &&
                r.cmd_id == t.cmd_id[CMD_ID_W-1:0],
              {tag, ": trim op out of sequence"});
          check(t.issued < t.granted, {tag, ": trim op beyond its admitted chunks"});
          check(r.trim_last == (t.issued + 1 == t.desc.operand), {tag, ": trim last flag"});
          t.issued++;
        end
        default: begin
          map_req_t want;
          if (r.src == MSRC_COMMIT || r.src == MSRC_DUMP) begin
            if (sent_commit.size() != 0) want = sent_commit.pop_front();
            else src_key = 1;
          end else if (r.src == MSRC_GC) begin
            if (sent_gc.size() != 0) want = sent_gc.pop_front();
            else src_key = 1;
          end else if (r.src == MSRC_REPLAY) begin
            if (sent_replay.size() != 0) want = sent_replay.pop_front();
            else src_key = 1;
          end else begin
            src_key = 1;
          end
          if (src_key != 0) begin
            fail({tag, ": internal op that no source sent"});
            return;
          end
          check(same_req(r, want), {tag, ": internal op out of order or changed"});
          foreach (trims[i]) begin
            if (trims[i].handed && trims[i].issued != 0 && in_trim_range(trims[i], r.lpa)) begin
              if (r.src == MSRC_DUMP) dump_in_range++;
              else fail({tag, ": internal op inside the range of the trim being expanded"});
            end
          end
        end
      endcase

      // hazards
      if (flight.exists(r.hz)) fail({tag, ": hazard entry already in flight"});
      if (by_lpa.exists(r.lpa)) fail({tag, ": a second op in flight on one lpa"});
      if (lock_held && seg_of(r.lpa) == lock_seg)
        fail({tag, ": op issued into the locked segment"});

      // the rules of each op
      cur = map[r.lpa];
      if (lost_pre.exists(r.lpa)) begin
        lost_pre.delete(r.lpa);
        lost_post.delete(r.lpa);
      end
      o = new();
      o.sup_slot = -1;
      o.seq = seq++;
      o.req = r;
      o.pre = cur;
      o.post = cur;
      o.rsp = '0;
      o.rsp.op = r.op;
      o.rsp.src = r.src;
      o.rsp.hz = r.hz;
      o.rsp.lpa = r.lpa;
      o.rsp.slot = r.slot;
      o.rsp.gc_slot = r.gc_slot;
      o.rsp.found = cur;
      o.rsp.cmd_id = r.cmd_id;
      o.rsp.trim_last = r.trim_last;
      o.sevt = '0;
      o.sevt.lpa = r.lpa;
      o.delta = '0;
      o.delta.lpa = r.lpa;
      count_by_op[r.op]++;

      case (r.op)
        MOP_LOOKUP: begin
          if (entry_is_tag(cur)) begin
            o.sevt_valid = 1'b1;
            o.sevt.kind  = SEV_PIN;
            o.sevt.slot  = entry_slot(cur);
          end else if (entry_is_ppa(cur)) begin
            o.frd_valid = 1'b1;
          end
        end
        MOP_INSTALL: begin
          o.writes = 1'b1;
          o.post = entry_from_tag(r.slot);
          o.rsp.applied = 1'b1;
          o.sevt_valid = 1'b1;
          o.sevt.kind = SEV_INSTALL;
          o.sevt.slot = r.slot;
          o.sevt.durable = cur;
          o.sevt.inherit = entry_is_tag(cur);
          o.sevt.superseded = entry_is_tag(cur) ? entry_slot(cur) : '0;
          if (entry_is_tag(cur)) inherits++;
          o.ledger_before = ledger[r.slot];
          ledger[r.slot]  = entry_is_tag(cur) ? ledger[entry_slot(cur)] : cur;
          o.own_sup_before = superseded[r.slot];
          superseded[r.slot] = 1'b0;
          if (entry_is_tag(cur)) begin
            o.sup_slot = entry_slot(cur);
            o.sup_slot_before = superseded[o.sup_slot];
            superseded[o.sup_slot] = 1'b1;
          end
        end
        MOP_COMMIT: begin
          bit hit;
          o.sevt_valid = 1'b1;
          o.sevt.slot  = r.slot;
          // a dump commit follows the write buffer's record of its slot, any other its own tag
          if (r.src == MSRC_DUMP) hit = !superseded[r.slot];
          else hit = cur == entry_from_tag(r.slot);
          if (r.src == MSRC_DUMP) begin
            if (!hit) dump_misses++;
            else if (cur != entry_from_tag(r.slot) && entry_is_tag(cur)) dump_foreign_hits++;
            if (hit) dump_hits++;
          end else if (hit && superseded[r.slot]) begin
            host_commit_sup_hits++;
          end
          if (hit) begin
            o.writes = 1'b1;
            o.post = r.ppa;
            o.rsp.applied = 1'b1;
            o.sevt.kind = SEV_COMMIT_HIT;
            o.delta_valid = 1'b1;
            o.delta.reason = (r.src == MSRC_DUMP) ? DR_DUMP : DR_COMMIT;
            o.delta.old_entry = ledger[r.slot];
            o.delta.new_entry = r.ppa;
            commit_hits++;
          end else begin
            o.sevt.kind = SEV_COMMIT_MISS;
            commit_misses++;
          end
        end
        MOP_REMAP: begin
          if (cur == r.expected) begin
            o.writes = 1'b1;
            o.post = r.ppa;
            o.rsp.applied = 1'b1;
            o.delta_valid = 1'b1;
            o.delta.reason = DR_REMAP;
            o.delta.old_entry = r.expected;
            o.delta.new_entry = r.ppa;
            remap_hits++;
          end else begin
            remap_misses++;
          end
        end
        MOP_GC_CHECK: begin
          o.rsp.applied = cur == r.expected;
        end
        MOP_TRIM: begin
          if (!entry_is_unmapped(cur)) begin
            o.writes = 1'b1;
            o.post = ENTRY_UNMAPPED;
            o.rsp.applied = 1'b1;
            o.delta.reason = DR_TRIM;
            o.delta.new_entry = ENTRY_UNMAPPED;
            if (entry_is_tag(cur)) begin
              o.sevt_valid = 1'b1;
              o.sevt.kind = SEV_TRIM_TAG;
              o.sevt.slot = entry_slot(cur);
              o.delta_valid = !entry_is_unmapped(ledger[entry_slot(cur)]);
              o.delta.old_entry = ledger[entry_slot(cur)];
              o.sup_slot = entry_slot(cur);
              o.sup_slot_before = superseded[o.sup_slot];
              superseded[o.sup_slot] = 1'b1;
              trim_tags++;
            end else begin
              o.delta_valid = 1'b1;
              o.delta.old_entry = cur;
            end
          end
        end
        MOP_REPLAY: begin
          o.writes = 1'b1;
          o.post = r.ppa;
          o.rsp.found = ENTRY_UNMAPPED;
          o.rsp.applied = 1'b1;
        end
        default: fail({tag, ": unknown op"});
      endcase

      map[r.lpa] = o.post;
      flight[r.hz] = o;
      by_lpa[r.lpa] = o;
      rsp_q.push_back(o);
      if (o.sevt_valid || r.op == MOP_INSTALL || r.op == MOP_COMMIT) sevt_q.push_back(o);
      if (o.delta_valid) delta_q.push_back(o);
      if (o.frd_valid) frd_q.push_back(o);
      if (r.op != MOP_REPLAY) read_q.push_back(o);
    endfunction

    // a DRAM read, in pick order, one per op that reads
    function op_rec dram_read(int unsigned first_lpa);
      op_rec o;
      if (read_q.size() == 0) begin
        fail($sformatf("DRAM read of lpa %0d with no op waiting to read", first_lpa));
        return null;
      end
      o = read_q.pop_front();
      check(o.req.lpa >= first_lpa && o.req.lpa < first_lpa + 8, $sformatf(
            "DRAM read of lpas %0d.. is not the beat of the next op, lpa %0d", first_lpa, o.req.lpa
            ));
      return o;
    endfunction

    // An error answer to an op's map read, with the data DRAM sent. A dump commit keeps its
    // outcome and reports the entry it was sent, and every other op fails.
    function void read_refused(op_rec o, entry_t sent);
      o.read_error = 1'b1;
      if (o.dump_commit()) begin
        o.rsp.found = sent;
        dump_read_refused++;
      end else begin
        err_seq = o.seq;
      end
    endfunction

    // a map entry was written in DRAM
    function void dram_write(int unsigned lpa, entry_t value);
      op_rec o;
      if (!by_lpa.exists(lpa)) begin
        fail($sformatf("DRAM write of lpa %0d with no op in flight", lpa));
        return;
      end
      o = by_lpa[lpa];
      // after an error answer to its own write, the op writes back what it found
      if (o.written && o.write_error) begin
        check(!o.dump_commit(), $sformatf(
              "write-back of lpa %0d after an error answer to a dump commit's write", lpa));
        check(value == o.pre, $sformatf(
              "write-back of lpa %0d value %h, the op found %h", lpa, value, o.pre));
        o.restores_sent++;
        check(o.restores_sent <= RESTORE_TRIES && !o.restore_ok, $sformatf(
              "write-back %0d of lpa %0d, %0d refused before it, answered OKAY before it %0d",
              o.restores_sent, lpa, o.restores_refused, o.restore_ok));
        restores++;
        return;
      end
      check(o.writes && !o.written && value == o.post, $sformatf(
            "DRAM write of lpa %0d value %h, op %0d expects %h (writes %0d written %0d)",
            lpa,
            value,
            o.req.op,
            o.post,
            o.writes,
            o.written
            ));
      if (o.req.op == MOP_COMMIT && !o.dump_commit()) begin
        check(o.pre == entry_from_tag(o.req.slot),
              "commit overwrote something other than its own tag");
      end
      if (o.dump_commit()) begin
        check(!superseded[o.req.slot], $sformatf(
              "dump commit of lpa %0d wrote for slot %0d, which the write buffer holds superseded",
              lpa, o.req.slot));
      end
      o.written = 1'b1;
    endfunction

    // a map result came out of the pipeline
    function void retire(map_rsp_t r);
      op_rec o;
      map_rsp_t e;
      ops_retired++;
      if (rsp_q.size() == 0) begin
        fail($sformatf("map result for lpa %0d with nothing in flight", r.lpa));
        return;
      end
      o = rsp_q.pop_front();
      e = o.rsp;
      o.resolved = 1'b1;
      o.error = r.error;
      if (r.error) begin
        check(fatal_mode, $sformatf("map result with error for lpa %0d outside fatal mode", r.lpa));
        check(
            r.op == e.op && r.src == e.src && r.hz == e.hz && r.lpa == e.lpa && r.cmd_id == e.cmd_id &&
              !r.applied,
            $sformatf("errored map result of lpa %0d does not match its op", r.lpa));
        check(r.src != MSRC_DUMP, $sformatf("dump op on lpa %0d retired with error", r.lpa));
        // an op whose write landed has changed its entry, so only its own error may drop it
        check(!o.written || o.write_error, $sformatf(
              "op %0d on lpa %0d dropped after its map write landed", o.req.op, r.lpa));
        check(!o.write_error || o.restore_ok || o.restores_refused == RESTORE_TRIES, $sformatf(
              "op %0d on lpa %0d retired after %0d refused write-backs, none answered OKAY",
              o.req.op, r.lpa, o.restores_refused));
        error_seen = 1'b1;
        // an errored op leaves the entry as it found it, whether or not DRAM took its write
        map[o.req.lpa] = o.pre;
        // unless every write-back was refused, when it holds what the op's own write left
        if (o.write_error && !o.restore_ok) begin
          lost_pre[o.req.lpa] = o.pre;
          lost_post[o.req.lpa] = o.post;
          lost_ops++;
          if (o.write_taken) map[o.req.lpa] = o.post;
        end
        if (o.req.op == MOP_INSTALL) begin
          ledger[o.req.slot] = o.ledger_before;
          superseded[o.req.slot] = o.own_sup_before;
        end
        if (o.sup_slot >= 0) superseded[o.sup_slot] = o.sup_slot_before;
      end else begin
        check(!error_seen || r.src == MSRC_DUMP || o.written, $sformatf(
              "map result for lpa %0d without error after an errored one", r.lpa));
        if (error_seen && r.src == MSRC_DUMP) dump_after_fatal++;
        if (fatal_mode && r.src != MSRC_DUMP && o.written) written_after_fatal++;
        check(r == e, $sformatf(
              "map result lpa %0d op %0d: got found %h applied %0d, expected found %h applied %0d (hz %0d/%0d)",
              r.lpa,
              r.op,
              r.found,
              r.applied,
              e.found,
              e.applied,
              r.hz,
              e.hz
              ));
        if (o.writes)
          check(o.written, $sformatf("op on lpa %0d retired before its DRAM write", r.lpa));
        // a refused dump commit write needs no write-back, so the entry keeps what DRAM did
        if (o.dump_commit() && o.write_error) begin
          dump_write_refused++;
          if (!o.write_taken) map[o.req.lpa] = o.pre;
        end
      end
      if (o.dump_commit()) begin
        check(!r.error, $sformatf("dump commit of lpa %0d retired with error", r.lpa));
        check(o.restores_sent == 0, $sformatf("dump commit of lpa %0d wrote its entry back",
                                              r.lpa));
      end else if (int'(o.seq) == err_seq || o.write_error) begin
        check(r.error, $sformatf(
              "the op that saw the DRAM error (lpa %0d) retired without error", r.lpa));
      end
      flight.delete(o.req.hz);
      if (by_lpa.exists(o.req.lpa) && by_lpa[o.req.lpa] == o) by_lpa.delete(o.req.lpa);

      // Records that were expected and will not come, and host reads that read no flash. A commit that
      // ends in error leaves its slot live, and the dump's commit of the slot still brings its record.
      if ((o.req.op == MOP_COMMIT || o.req.op == MOP_REMAP || o.req.op == MOP_TRIM) && !o.emits_delta() &&
          !(o.req.op == MOP_COMMIT && r.error)) begin
        rec_drops++;
      end
      if (o.req.src == MSRC_HOST && o.req.op == MOP_LOOKUP && !o.emits_frd()) read_skips++;

      // host results
      if (o.req.src == MSRC_HOST && cmds.exists(o.req.cmd_id)) begin
        host_cmd c;
        c = cmds[o.req.cmd_id];
        if (r.error) begin
          c.expect_set = 1'b1;
          c.expected   = host_cpl(c.cmd_id, ST_FATAL);
        end else if (o.req.op == MOP_INSTALL) begin
          c.expect_set = 1'b1;
          c.expected   = host_cpl(c.cmd_id, ST_OK);
        end else if (!entry_is_ppa(o.pre)) begin
          c.expect_set = 1'b1;
          c.expected = host_cpl(c.cmd_id, ST_OK);
          c.expected.unmapped = entry_is_unmapped(o.pre);
          c.expected.buffer_hit = entry_is_tag(o.pre);
          c.expected.slot = entry_is_tag(o.pre) ? entry_slot(o.pre) : '0;
        end
      end
      if (o.req.src == MSRC_TRIM && cmds.exists(o.req.cmd_id)) begin
        host_cmd t;
        t = cmds[o.req.cmd_id];
        t.retired++;
        if (r.error) t.trim_error = 1'b1;
      end
    endfunction

    function void slot_event(slot_evt_t ev);
      op_rec o;
      slot_evt_t e;
      sevts_seen++;
      while (sevt_q.size() != 0 && sevt_q[0].resolved && !sevt_q[0].emits_sevt())
      void'(sevt_q.pop_front());
      if (sevt_q.size() == 0 || !sevt_q[0].resolved) begin
        fail($sformatf(
             "slot event %0d for slot %0d with no retired op to explain it", ev.kind, ev.slot));
        return;
      end
      o = sevt_q.pop_front();
      e = o.sevt;
      if (o.error) begin
        e = '0;
        e.kind = SEV_ERROR;
        e.slot = o.req.slot;
        e.lpa = o.req.lpa;
      end
      check(ev.kind == e.kind && ev.slot == e.slot && ev.lpa == e.lpa, $sformatf(
            "slot event kind %0d slot %0d lpa %0d, expected kind %0d slot %0d lpa %0d",
            ev.kind,
            ev.slot,
            ev.lpa,
            e.kind,
            e.slot,
            e.lpa
            ));
      if (e.kind == SEV_INSTALL) begin
        check(ev.inherit == e.inherit, "install inherit flag");
        if (e.inherit) check(ev.superseded == e.superseded, "install superseded slot");
        else check(ev.durable == e.durable, "install durable value");
      end
    endfunction

    function void delta_out(delta_t d);
      op_rec o;
      deltas_seen++;
      while (delta_q.size() != 0 && delta_q[0].resolved && !delta_q[0].emits_delta())
      void'(delta_q.pop_front());
      if (delta_q.size() == 0 || !delta_q[0].resolved) begin
        fail($sformatf("delta for lpa %0d with no retired op to explain it", d.lpa));
        return;
      end
      o = delta_q.pop_front();
      if (d.reason == DR_DUMP) dump_deltas++;
      check(d == o.delta, $sformatf(
            "delta lpa %0d reason %0d old %h new %h, expected lpa %0d reason %0d old %h new %h",
            d.lpa,
            d.reason,
            d.old_entry,
            d.new_entry,
            o.delta.lpa,
            o.delta.reason,
            o.delta.old_entry,
            o.delta.new_entry
            ));
    endfunction

    function void flash_read(fl_req_hdr_t h, fl_req_unit_t u);
      op_rec o;
      ppa_t  p;
      while (frd_q.size() != 0 && frd_q[0].resolved && !frd_q[0].emits_frd())
      void'(frd_q.pop_front());
      if (frd_q.size() == 0 || !frd_q[0].resolved) begin
        fail("flash read with no retired lookup to explain it");
        return;
      end
      o = frd_q.pop_front();
      p = entry_ppa(o.pre);
      check(
          h.op == FOP_READ && h.die == p.die && h.block == p.sb && h.page == p.page &&
            h.unit_count == 5'd1 && h.op_id == o.req.cmd_id && !h.slc,
          $sformatf("flash read header for lpa %0d", o.req.lpa));
      check(u.addr == o.req.dest && u.unit == p.unit && !u.spare_valid, $sformatf(
            "flash read unit entry for lpa %0d", o.req.lpa));
    endfunction

    // the flash read status the testbench chose for a host read
    function void flash_status(int unsigned cmd_id, bit ok);
      host_cmd c;
      if (!cmds.exists(cmd_id)) begin
        fail($sformatf("flash status for unknown command %0d", cmd_id));
        return;
      end
      c = cmds[cmd_id];
      c.expect_set = 1'b1;
      c.expected = host_cpl(cmd_id, ok ? ST_OK : ST_MEDIA_ERROR);
    endfunction

    // a host completion was taken, and slot_back says whether a write's slot went back
    function bit host_complete(cpl_t got, output bit slot_back);
      host_cmd c;
      bit ok;
      int unsigned id;
      slot_back = 1'b0;
      id = got.cmd_id;
      status_seen[got.status]++;
      if (!cmds.exists(id)) begin
        fail($sformatf("completion for command %0d that is not pending", id));
        return 1'b0;
      end
      c  = cmds[id];
      ok = 1'b0;
      if (c.desc.opcode == HOP_TRIM && c.static_status == ST_OK) begin
        // a trim completes after the ops of its chunks have retired
        check(c.retired == c.issued, $sformatf("trim %0d completed with ops still in flight", id));
        if (got.status == ST_OK) begin
          ok = c.issued == c.desc.operand && !c.trim_error;
        end else if (got.status == ST_POWER_FAIL) begin
          ok = c.pf_seen && c.issued == c.granted && c.issued < c.desc.operand;
        end else if (got.status == ST_FATAL) begin
          ok = c.fatal_seen;
        end
        ok = ok && got.kind == CPL_HOST && !got.buffer_hit && !got.unmapped && got.slot == '0;
        foreach (trims[i]) begin
          if (trims[i] == c) begin
            trims.delete(i);
            break;
          end
        end
      end else begin
        if (c.expect_set && got == c.expected) ok = 1'b1;
        if (!c.admitted && c.pf_seen && got == host_cpl(
                id, ST_POWER_FAIL
            ) && c.static_status != ST_BAD_OPCODE && c.static_status != ST_NOT_MOUNTED) begin
          ok = 1'b1;
        end
        if (c.fatal_seen && got == host_cpl(
                id, ST_FATAL
            ) && c.static_status != ST_BAD_OPCODE && c.static_status != ST_NOT_MOUNTED &&
                c.static_status != ST_POWER_FAIL) begin
          ok = 1'b1;
        end
        if (c.desc.opcode == HOP_WRITE && c.static_status == ST_OK && !c.admitted) slot_back = 1'b1;
        if (!c.admitted) begin
          foreach (order_q[i]) begin
            if (order_q[i] == c) begin
              order_q.delete(i);
              break;
            end
          end
        end
        if (c.admitted && c.issued == 0)
          fail($sformatf("command %0d completed before its op was issued", id));
      end
      if (!ok) begin
        fail($sformatf(
             "completion of command %0d (opcode %0d): status %0d hit %0d unmapped %0d slot %0d, expected %s status %0d hit %0d unmapped %0d slot %0d",
             id,
             c.desc.opcode,
             got.status,
             got.buffer_hit,
             got.unmapped,
             got.slot,
             c.expect_set ? "" : "(none yet)",
             c.expected.status,
             c.expected.buffer_hit,
             c.expected.unmapped,
             c.expected.slot
             ));
      end
      checks++;
      cmds.delete(id);
      cmds_completed++;
      return ok;
    endfunction

    function int unsigned pending_cmds();
      return cmds.num();
    endfunction

    function bit idle();
      while (sevt_q.size() != 0 && sevt_q[0].resolved && !sevt_q[0].emits_sevt())
      void'(sevt_q.pop_front());
      while (delta_q.size() != 0 && delta_q[0].resolved && !delta_q[0].emits_delta())
      void'(delta_q.pop_front());
      while (frd_q.size() != 0 && frd_q[0].resolved && !frd_q[0].emits_frd())
      void'(frd_q.pop_front());
      return cmds.num() == 0 && rsp_q.size() == 0 && sevt_q.size() == 0 && delta_q.size() == 0 &&
          frd_q.size() == 0 && flight.num() == 0;
    endfunction

    function void report_idle();
      $display(
          "  model: %0d commands pending, %0d results, %0d slot events, %0d deltas, %0d reads, %0d in flight",
          cmds.num(), rsp_q.size(), sevt_q.size(), delta_q.size(), frd_q.size(), flight.num());
      foreach (cmds[i]) begin
        $display("    command %0d opcode %0d status %0d admitted %0d issued %0d expect %0d", i,
                 cmds[i].desc.opcode, cmds[i].static_status, cmds[i].admitted, cmds[i].issued,
                 cmds[i].expect_set);
      end
    endfunction

    // Reset drops everything in flight. An op whose result never came may or may not
    // have reached DRAM, so either value is accepted and DRAM is taken as the new start.
    function void reset(ref entry_t dram[]);
      int unsigned mismatches;
      mismatches = 0;
      for (int unsigned l = 0; l < cfg.lpas; l++) begin
        bit good;
        if (by_lpa.exists(l)) begin
          good = dram[l] == by_lpa[l].pre || dram[l] == by_lpa[l].post;
        end else if (lost_pre.exists(l)) begin
          good = dram[l] == lost_pre[l] || dram[l] == lost_post[l];
        end else begin
          good = dram[l] == map[l];
        end
        if (!good) begin
          mismatches++;
          if (mismatches <= 5) begin
            fail($sformatf("at reset, DRAM lpa %0d holds %h, model %h", l, dram[l], map[l]));
          end
        end
        map[l] = dram[l];
      end
      checks++;
      flight.delete();
      by_lpa.delete();
      rsp_q.delete();
      sevt_q.delete();
      delta_q.delete();
      frd_q.delete();
      read_q.delete();
      cmds.delete();
      order_q.delete();
      host_ops.delete();
      trims.delete();
      sent_commit.delete();
      sent_gc.delete();
      sent_replay.delete();
      pf_active = 1'b0;
      fatal_mode = 1'b0;
      error_seen = 1'b0;
      err_lpa = -1;
      err_seq = -1;
      lock_held = 1'b0;
      lost_pre.delete();
      lost_post.delete();
      foreach (superseded[s]) superseded[s] = 1'b0;
    endfunction

    function void compare_dram(ref entry_t dram[]);
      int unsigned mismatches;
      mismatches = 0;
      for (int unsigned l = 0; l < cfg.lpas; l++) begin
        if (lost_pre.exists(l) && (dram[l] == lost_pre[l] || dram[l] == lost_post[l])) continue;
        if (dram[l] != map[l]) begin
          mismatches++;
          if (mismatches <= 5)
            fail($sformatf("DRAM lpa %0d holds %h, model %h", l, dram[l], map[l]));
        end
      end
      checks++;
      if (mismatches > 5) fail($sformatf("%0d map entries differ", mismatches));
    endfunction

  endclass

endpackage
