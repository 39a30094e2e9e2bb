// Page-request queue tests

  // Rings in memory: the page-request ring, and a second base whose writes always err
  localparam longint unsigned PRQ_RING_BASE = 64'h0000_0000_007C_0000;
  localparam longint unsigned PRQ_RING_SPAN = 64'h0000_0000_0002_0000;
  localparam longint unsigned PRQ_ERR_BASE = 64'h0000_0000_0076_0000;
  localparam longint unsigned PRQ_ERR_SPAN = 64'h0000_0000_0001_0000;

  // Request states
  localparam int unsigned PRQ_NONE = 0;
  localparam int unsigned PRQ_STALLED = 1;
  localparam int unsigned PRQ_RETRY = 2;
  localparam int unsigned PRQ_STORED = 3;
  localparam int unsigned PRQ_AGAIN = 4;

  // What software does with a page request
  localparam int unsigned PRQ_ACT_HOLD = 0;
  localparam int unsigned PRQ_ACT_FIX = 1;
  localparam int unsigned PRQ_ACT_RETRY = 2;
  localparam int unsigned PRQ_ACT_ABORT = 3;
  localparam int unsigned PRQ_ACT_TERM = 4;
  localparam int unsigned PRQ_ACT_RANDOM = 5;

  // Releases, for the cover points
  localparam int unsigned PRQ_REL_RETRY = 1;
  localparam int unsigned PRQ_REL_ABORT = 2;
  localparam int unsigned PRQ_REL_TERM = 3;
  localparam int unsigned PRQ_REL_ERROR = 4;
  localparam int unsigned PRQ_REL_DISABLE = 5;

  // Pages of each context: unmapped, read-only, A clear, reserved bit, mapped
  localparam int unsigned PRQ_PAGES = 64;
  localparam int unsigned PRQ_K_RO = 36;
  localparam int unsigned PRQ_K_NOA = 44;
  localparam int unsigned PRQ_K_RSVD = 52;
  localparam int unsigned PRQ_K_MAPPED = 56;
  localparam int unsigned PRQ_HASHED_CTX = 4;
  localparam int unsigned PRQ_PLAIN_CTX = 2;

  typedef struct {
    int unsigned state;
    int unsigned stag;
    bit has_stag;
    longint unsigned w0;
    longint unsigned w1;
    longint unsigned w2;
    longint unsigned w3;
    longint unsigned walk_from;
    longint unsigned accept;
    longint unsigned aw_cycle;
    int unsigned stalls;
    int unsigned rel;
    bit in_inbox;
    bit race;
  } prq_req_t;

  typedef struct {
    int unsigned client;
    int unsigned tag;
    bit [15:0] ctxid;
    bit [63:0] va;
    bit [1:0] acc;
    longint unsigned t_accept;
    longint unsigned t_rsp;
    int unsigned fault;
    bit late_ok;
    bit ovf_open;
    bit ovf_term;
    bit rec_seen;
  } prq_done_t;

  prq_req_t prq_req[int unsigned];
  prq_done_t prq_done[$];
  int unsigned prq_inbox[$];
  int unsigned prq_held[$];
  int prq_gen_seen[int unsigned];
  int unsigned prq_gen_disables[int unsigned];
  longint unsigned prq_last_w0[int unsigned];
  longint unsigned prq_last_w1[int unsigned];
  longint unsigned prq_term_cycle[int unsigned];
  int unsigned prq_term_open[int unsigned];
  longint unsigned prq_fix_slot[longint unsigned];
  longint unsigned prq_fix_pte[longint unsigned];
  longint unsigned prq_fix_slot2[longint unsigned];
  longint unsigned prq_fix_pte2[longint unsigned];

  // Ring and register state as software wrote it
  bit prq_active;
  longint unsigned prq_base;
  int unsigned prq_log2;
  int unsigned prq_head_sw;
  int unsigned prq_tail_exp;
  int unsigned prq_limit_sw = ALB_PRQ_LIMIT_RESET;
  bit prq_en_sw;
  longint unsigned prq_en_cycle;
  longint unsigned prq_disable_cycle;

  // Policy of the running test
  bit prq_refuse_ok;
  bit prq_ovf_strict = 1;
  int unsigned prq_action = PRQ_ACT_HOLD;
  int unsigned prq_poll = 40;
  bit prq_verbose = 1;
  longint unsigned prq_rng = 64'h5DEE_CE66_D1CE_4E5D;

  // Counts
  int unsigned prq_refusals;
  int unsigned prq_ovf_maybe;
  int unsigned prq_n_ovf_resolved;
  int unsigned prq_errs_unflagged;
  int unsigned prq_n_stalls;
  int unsigned prq_n_refused;
  int unsigned prq_n_recerr;
  int unsigned prq_n_late;
  int unsigned prq_n_rewrites;
  int unsigned prq_n_ring;
  int unsigned prq_n_rel[8];
  int unsigned prq_n_max_stalled;
  int unsigned prq_n_limit_hits;

  function automatic int unsigned prq_draw(int unsigned n);
    if (n == 0) return 0;
    prq_rng = xs_step(prq_rng);
    return int'(prq_rng % n);
  endfunction

  function automatic int unsigned prq_key(int unsigned client, int unsigned tag);
    return client * 256 + tag;
  endfunction

  function automatic int unsigned prq_mask();
    return (1 << prq_log2) - 1;
  endfunction

  function automatic bit prq_owns(longint unsigned addr);
    return prq_active && ((addr >= PRQ_RING_BASE && addr < PRQ_RING_BASE + PRQ_RING_SPAN) ||
                          (addr >= PRQ_ERR_BASE && addr < PRQ_ERR_BASE + PRQ_ERR_SPAN));
  endfunction

  function automatic int unsigned prq_stalled();
    int unsigned n;
    n = 0;
    foreach (prq_req[k]) if (prq_req[k].state == PRQ_STALLED) n++;
    return n;
  endfunction

  function automatic string prq_words(longint unsigned w0, longint unsigned w1, longint unsigned w2,
                                      longint unsigned w3);
    return $sformatf("%016h %016h %016h %016h", w0, w1, w2, w3);
  endfunction

  // A TERM of the context applied since the request's walk began, or published and not yet
  // known to be applied, because the command ring may hold it behind a SYNC
  function automatic bit prq_term_since(int unsigned ctxid, longint unsigned from);
    return prq_term_open.exists(ctxid) || (prq_term_cycle.exists(ctxid) && prq_term_cycle[ctxid] >= from);
  endfunction

  // Whether the ring was disabled, or enabled late, since the request's walk began
  function automatic bit prq_off_since(longint unsigned from);
    return !prq_en_sw || prq_en_cycle >= from || prq_disable_cycle >= from;
  endfunction

  // ---------------------------------------------------------------------------
  // Record writes at the AXI port

  function automatic void prq_take_data(mon_write_t w);
    longint unsigned w0;
    longint unsigned w1;
    longint unsigned w2;
    longint unsigned w3;
    if (w.len != 1 || w.burst != ALB_AXI_BURST_INCR || w.strb0 != 16'hFFFF || w.strb1 != 16'hFFFF ||
        w.addr[4:0] != 0)
      tb_fail($sformatf("page-request record write at %h: AWLEN %0d AWBURST %0d WSTRB %h %h", w.addr, w.len,
                        w.burst, w.strb0, w.strb1));
    w0 = w.data0[63:0];
    w1 = w.data0[127:64];
    w2 = w.data1[63:0];
    w3 = w.data1[127:64];
    prq_take_written(w0, w1, w2, w3, w.aw_cycle);
  endfunction

  // Check a record as the block wrote it and note its request stalled
  function automatic void prq_take_written(longint unsigned w0, longint unsigned w1, longint unsigned w2,
                                           longint unsigned w3, longint unsigned aw_cycle);
    int unsigned client;
    int unsigned tag;
    int unsigned key;
    int unsigned stag;
    int unsigned index;
    int unsigned gen;
    bit [1:0] acc;
    req_t r;
    prq_req_t p;
    int rc;
    client = 32'(w0[11:8]);
    tag = 32'(w0[23:16]);
    stag = 32'(w0[61:48]);
    index = stag & 63;
    gen = stag >> 6;
    key = prq_key(client, tag);
    if (!w0[7]) tb_fail($sformatf("page-request record with PR clear: %s", prq_words(w0, w1, w2, w3)));

    // The same record written again one slot lower after a write error
    if (prq_req.exists(key) && prq_req[key].has_stag && prq_req[key].stag == stag) begin
      if (prq_req[key].w0 != w0 || prq_req[key].w1 != w1 || prq_req[key].w2 != w2 || prq_req[key].w3 != w3)
        tb_fail($sformatf("page-request record of STAG %h written again as %s, first as %s", stag,
                          prq_words(w0, w1, w2, w3),
                          prq_words(prq_req[key].w0, prq_req[key].w1, prq_req[key].w2, prq_req[key].w3)));
      prq_n_rewrites++;
      return;
    end
    if (prq_last_w0.exists(index) && prq_gen_seen[index] == int'(gen) && prq_last_w0[index] == w0 &&
        prq_last_w1[index] == w1) begin
      prq_n_rewrites++;
      return;
    end
    prq_check_gen(index, gen, w0, w1);

    r = u_cli.out_req[client][tag];
    // The reserved access code is handled as a read, and the record may show either code
    acc = r.acc == 3 && w0[5:4] == 0 ? 2'd0 : r.acc;
    if (!u_cli.out_valid[client][tag] || r.ctxid != w0[47:32] || (r.va & ~64'hFFF) != w1 || w0[5:4] != acc) begin
      prq_take_late(w0, w1, w2, w3);
      return;
    end
    if (!prq_req.exists(key)) begin
      p = '{default: 0};
      p.state = PRQ_NONE;
      p.walk_from = u_cli.out_cycle[client][tag];
      p.accept = u_cli.out_cycle[client][tag];
      prq_req[key] = p;
    end
    p = prq_req[key];
    if (p.state == PRQ_STALLED) begin
      tb_fail($sformatf("client %0d tag %0d: second page-request record (STAG %h) while stalled with STAG %h", client,
                        tag, stag, p.stag));
      return;
    end

    // Check the fields against the walk since the request's walk began
    rc = alb_model_check_prq_record(client, tag, r.ctxid, r.va, r.acc, p.walk_from, cycle_now, w0, w1, w2, w3);
    if (rc != 0 && r.acc == 3)
      rc = alb_model_check_prq_record(client, tag, r.ctxid, r.va, 0, p.walk_from, cycle_now, w0, w1, w2, w3);
    if (rc != 0) tb_fail(alb_model_last_error());
    if (p.state == PRQ_STORED || p.state == PRQ_AGAIN) begin
      prq_n_late++;
      return;
    end
    if (p.state == PRQ_RETRY) prq_note_early(key, cycle_now);

    // Stall tag: the entry is held by no other stalled request, and its generation moved by one
    foreach (prq_req[k])
      if (k != key && prq_req[k].state == PRQ_STALLED && (prq_req[k].stag & 63) == index)
        tb_fail($sformatf("STAG %h of client %0d tag %0d names the entry of stalled client %0d tag %0d (STAG %h)",
                          stag, client, tag, k / 256, k % 256, prq_req[k].stag));
    if (p.has_stag && (p.stag & 63) != index)
      tb_fail($sformatf("client %0d tag %0d stalled again in entry %0d, first in entry %0d", client, tag, index,
                        p.stag & 63));
    if (p.has_stag && gen != ((p.stag >> 6) + 1) % 256)
      tb_fail($sformatf("client %0d tag %0d stalled again with generation %0d after %0d", client, tag, gen,
                        p.stag >> 6));
    p.stag = stag;
    p.has_stag = 1;
    p.w0 = w0;
    p.w1 = w1;
    p.w2 = w2;
    p.w3 = w3;
    p.stalls++;
    p.in_inbox = 0;
    p.aw_cycle = aw_cycle;

    // A stall that a TERM or a ring disable may already have released
    if (prq_term_since(r.ctxid, p.walk_from)) begin
      p.state = PRQ_STORED;
      p.rel = PRQ_REL_TERM;
      if (prq_term_open.exists(r.ctxid)) prq_wait_slot[key] = prq_term_slot[r.ctxid];
      u_cli.prq_stored[client][tag] = 1;
      u_cli.prq_stored_fault[client][tag] = w0[3:0];
    end else if (prq_off_since(p.walk_from)) begin
      p.state = PRQ_AGAIN;
      p.rel = PRQ_REL_DISABLE;
      u_cli.prq_from[client][tag] = prq_disable_cycle;
    end else begin
      p.state = PRQ_STALLED;
      u_cli.prq_hold[client][tag] = 1;
    end
    prq_req[key] = p;
    prq_n_stalls++;
    if (prq_verbose)
      $display("[%0d] page request: client %0d tag %0d ctx %0d va %h acc %0d cause %0d STAG %h (entry %0d generation %0d)",
               cycle_now, client, tag, r.ctxid, r.va, r.acc, w0[3:0], stag, index, gen);
    if (prq_stalled() > prq_n_max_stalled) prq_n_max_stalled = prq_stalled();
    if (prq_stalled() > prq_limit_sw)
      tb_fail($sformatf("%0d requests stalled, PRQ_LIMIT %0d", prq_stalled(), prq_limit_sw));
  endfunction

  // Every stall of an entry advances its generation by one. A ring disable drops the queued
  // records, so each disable since the entry's last record may hide one stall of it.
  int unsigned prq_n_gen_checked;

  function automatic void prq_check_gen(int unsigned index, int unsigned gen, longint unsigned w0,
                                        longint unsigned w1);
    int unsigned step;
    int unsigned hidden;
    if (prq_gen_seen.exists(index)) begin
      step = (gen + 256 - 32'(prq_gen_seen[index])) % 256;
      hidden = prq_gen_disables.exists(index) ? prq_gen_disables[index] : 0;
      if (step == 0 || step > 1 + hidden)
        tb_fail($sformatf("entry %0d stalled with generation %0d after %0d, with %0d ring disables since",
                          index, gen, prq_gen_seen[index], hidden));
      prq_n_gen_checked++;
    end
    prq_gen_seen[index] = int'(gen);
    prq_gen_disables[index] = 0;
    prq_last_w0[index] = w0;
    prq_last_w1[index] = w1;
  endfunction

  // A record of a request that was answered or released before its record was seen
  function automatic void prq_take_late(longint unsigned w0, longint unsigned w1, longint unsigned w2,
                                        longint unsigned w3);
    int rc;
    // Take the answers logged at this edge first. A RESUME or STALL_TERM may answer the request
    // while its record is still being written, and the client can log that answer at the edge
    // that completes the record, ahead of the process that moves the log to the answered list.
    prq_take_responses();
    for (int k = prq_done.size() - 1; k >= 0; k--) begin
      if (prq_done[k].client == w0[11:8] && prq_done[k].tag == w0[23:16] && prq_done[k].ctxid == w0[47:32] &&
          (prq_done[k].va & ~64'hFFF) == w1) begin
        if (!prq_done[k].late_ok) begin
          tb_fail($sformatf("page-request record %s of client %0d tag %0d, answered at %0d with no release that explains it",
                            prq_words(w0, w1, w2, w3), prq_done[k].client, prq_done[k].tag, prq_done[k].t_rsp));
          return;
        end
        prq_done[k].rec_seen = 1;
        // The reserved access code is handled as a read, and the record may show either code
        rc = alb_model_check_prq_record(prq_done[k].client, prq_done[k].tag, prq_done[k].ctxid, prq_done[k].va,
                                        prq_done[k].acc, prq_done[k].t_accept, cycle_now, w0, w1, w2, w3);
        if (rc != 0 && prq_done[k].acc == 3)
          rc = alb_model_check_prq_record(prq_done[k].client, prq_done[k].tag, prq_done[k].ctxid, prq_done[k].va,
                                          0, prq_done[k].t_accept, cycle_now, w0, w1, w2, w3);
        if (rc != 0) tb_fail(alb_model_last_error());
        prq_n_late++;
        return;
      end
    end
    tb_fail($sformatf("page-request record %s names no request", prq_words(w0, w1, w2, w3)));
  endfunction

  // B of a record write: an error sends a still stalled request to walk again
  function automatic void prq_take_resp(mon_write_t w, logic [1:0] resp);
    int unsigned key;
    int unsigned stag;
    longint unsigned w0;
    w0 = w.data0[63:0];
    key = prq_key(32'(w0[11:8]), 32'(w0[23:16]));
    stag = 32'(w0[61:48]);
    // A write issued before a disable moves no tail and flags no error
    if (w.aw_cycle <= prq_disable_cycle) return;
    if (resp != ALB_AXI_RESP_OKAY) begin
      prq_n_recerr++;
      prq_errs_unflagged++;
      if (prq_req.exists(key) && prq_req[key].has_stag && prq_req[key].stag == stag &&
          prq_req[key].state == PRQ_STALLED) begin
        prq_req[key].state = PRQ_AGAIN;
        prq_req[key].rel = PRQ_REL_ERROR;
        prq_req[key].walk_from = cycle_now;
        u_cli.prq_hold[key / 256][key % 256] = 0;
        u_cli.prq_from[key / 256][key % 256] = cycle_now;
      end else if (prq_req.exists(key) && prq_req[key].has_stag && prq_req[key].stag == stag &&
                   prq_wait_slot.exists(key)) begin
        // The error meets a published command for the entry, and either may release it first
        prq_req[key].race = 1;
        prq_wait_slot.delete(key);
      end
      if (prq_verbose) $display("[%0d] page-request record of STAG %h at %h: write error", cycle_now, stag, w.addr);
      return;
    end
    if (w.addr == prq_base + 32 * 64'(prq_tail_exp)) prq_tail_exp = (prq_tail_exp + 1) & prq_mask();
  endfunction

  // Fault records written again to their slots after a page-request record write error
  longint unsigned prq_fq_w0[longint unsigned];
  longint unsigned prq_fq_w1[longint unsigned];
  int unsigned prq_n_fq_rewrites;

  // Fault records of answers by ABORT or STALL_TERM: the page-request record without PR and STAG
  longint unsigned prq_stored_w0[int unsigned];
  longint unsigned prq_stored_w1[int unsigned];
  longint unsigned prq_stored_w2[int unsigned];
  longint unsigned prq_stored_w3[int unsigned];
  int unsigned prq_n_stored_records;

  function automatic bit prq_fq_rewrite(mon_write_t w, logic [1:0] resp);
    longint unsigned a;
    int unsigned key;
    a = w.addr;
    if (!prq_active) return 0;
    key = prq_key(32'(w.data0[11:8]), 32'(w.data0[23:16]));
    if (prq_stored_w0.exists(key) && prq_stored_w1[key] == w.data0[127:64]) begin
      if (prq_stored_w0[key] != w.data0[63:0] || prq_stored_w2[key] != w.data1[63:0] ||
          prq_stored_w3[key] != w.data1[127:64])
        tb_fail($sformatf("fault record %s of an answer by ABORT or STALL_TERM, the stored fault is %s",
                          prq_words(w.data0[63:0], w.data0[127:64], w.data1[63:0], w.data1[127:64]),
                          prq_words(prq_stored_w0[key], prq_stored_w1[key], prq_stored_w2[key], prq_stored_w3[key])));
      prq_n_stored_records++;
      prq_stored_w0.delete(key);
      // The stored fault stands whatever INVALs came since the stall, so the model's walk over a
      // later image must not judge it, and the words checked above are all that the record needs
      foreach (u_cli.fault_log[k])
        if (u_cli.fault_log[k].client == key / 256 && u_cli.fault_log[k].tag == key % 256) begin
          u_cli.fault_log[k].loose = 1;
          u_cli.fault_log[k].acc = w.data0[5:4];
          break;
        end
    end
    if (prq_fq_w0.exists(a) && prq_fq_w0[a] == w.data0[63:0] && prq_fq_w1[a] == w.data0[127:64] &&
        a != fq_base + 32 * 64'(fq_tail_exp)) begin
      prq_n_fq_rewrites++;
      return 1;
    end
    if (resp == ALB_AXI_RESP_OKAY) begin
      prq_fq_w0[a] = w.data0[63:0];
      prq_fq_w1[a] = w.data0[127:64];
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Responses

  function automatic void prq_take_responses();
    prq_rsp_t e;
    int unsigned key;
    int unsigned state;
    int unsigned rel;
    bit late_ok;
    bit race;
    bit ovf_open;
    bit ovf_term;
    while (u_cli.prq_rsp_log.size() != 0) begin
      e = u_cli.prq_rsp_log.pop_front();
      key = prq_key(e.client, e.tag);
      state = prq_req.exists(key) ? prq_req[key].state : PRQ_NONE;
      rel = prq_req.exists(key) ? prq_req[key].rel : 0;
      race = prq_req.exists(key) && prq_req[key].race;
      late_ok = 0;
      ovf_open = 0;
      ovf_term = 0;
      prq_note_early(key, e.t_rsp);
      if (rel != 0) prq_n_rel[rel]++;
      if (e.stored && prq_req.exists(key) && prq_req[key].has_stag && e.fault != ALB_FAULT_NONE) begin
        prq_stored_w0[key] = prq_req[key].w0 & ~(64'h3FFF << 48) & ~64'h80;
        prq_stored_w1[key] = prq_req[key].w1;
        prq_stored_w2[key] = prq_req[key].w2;
        prq_stored_w3[key] = prq_req[key].w3;
      end
      if (e.stored || state == PRQ_STORED || state == PRQ_AGAIN) begin
        late_ok = 1;
      end else if (e.must_stall) begin
        // A stall that a TERM, a ring disable or a record write error may explain, or a refusal:
        // the records still to come decide, and otherwise PRQ_STATUS.OVF may show either
        if (race || prq_term_since(e.ctxid, e.t_from) || prq_off_since(e.t_from)) begin
          late_ok = 1;
          ovf_open = 1;
          ovf_term = !race && !prq_off_since(e.t_from);
        end else begin
          // Refused a stall: by the limit, the ring's room or the record queue, and OVF must show it
          prq_refusals++;
          prq_n_refused++;
          if (prq_stalled() >= prq_limit_sw) begin
            prq_n_limit_hits++;
          end
          if (!prq_refuse_ok)
            tb_fail($sformatf("client %0d tag %0d ctx %0d va %h acc %0d: recoverable fault %0d of a STALL context answered at %0d, not stalled (%0d stalled)",
                              e.client, e.tag, e.ctxid, e.va, e.acc, e.fault, e.t_rsp, prq_stalled()));
          else if (prq_verbose)
            $display("[%0d] client %0d tag %0d: stall refused, fault %0d answered", cycle_now, e.client, e.tag,
                     e.fault);
        end
      end
      prq_done.push_back('{e.client, e.tag, e.ctxid, e.va, e.acc, e.t_accept, e.t_rsp, e.fault, late_ok, ovf_open,
                           ovf_term, 0});
      if (prq_done.size() > 1024) begin
        if (prq_done[0].ovf_open && !prq_done[0].rec_seen) prq_ovf_maybe++;
        void'(prq_done.pop_front());
      end
      if (prq_req.exists(key)) prq_req.delete(key);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_cli.prq_watch) prq_take_responses();
  end

  // ---------------------------------------------------------------------------
  // Software: registers, ring reader and service

  // Drop the state that a reset of the block takes away
  function automatic void prq_state_clear();
    prq_req.delete();
    prq_inbox.delete();
    prq_held.delete();
    prq_gen_seen.delete();
    prq_gen_disables.delete();
    prq_last_w0.delete();
    prq_last_w1.delete();
    for (int unsigned e = 0; e < ALB_PEND_N; e++) prq_gen_seen[e] = 0;
    prq_term_cycle.delete();
    prq_term_open.delete();
    prq_term_slot.delete();
    prq_marks.delete();
    prq_marks_published = 0;
    prq_wait_slot.delete();
    prq_early_at.delete();
    prq_early_slot.delete();
    prq_ovf_maybe = 0;
    foreach (prq_done[k]) prq_done[k].ovf_open = 0;
    prq_stored_w0.delete();
    u_cli.prq_rsp_log.delete();
    prq_head_sw = 0;
    prq_tail_exp = 0;
    prq_refusals = 0;
    prq_errs_unflagged = 0;
    prq_limit_sw = ALB_PRQ_LIMIT_RESET;
    prq_en_sw = 0;
    prq_en_cycle = cycle_now;
    prq_disable_cycle = cycle_now;
  endfunction

  task automatic prq_enable(bit on);
    apb_write(ALB_REG_PRQ_CTRL, 32'(on));
    if (prq_verbose) $display("[%0d] PRQ_CTRL.EN written with %0d, %0d stalled", cycle_now, on, prq_stalled());
    if (!on && prq_en_sw) begin
      prq_disable_cycle = cycle_now;
      for (int unsigned e = 0; e < ALB_PEND_N; e++)
        prq_gen_disables[e] = prq_gen_disables.exists(e) ? prq_gen_disables[e] + 1 : 1;
      // Every stalled request walks again with stalling suppressed
      foreach (prq_req[k])
        if (prq_req[k].state == PRQ_STALLED) begin
          prq_req[k].state = PRQ_AGAIN;
          prq_req[k].rel = PRQ_REL_DISABLE;
          prq_req[k].walk_from = cycle_now;
          u_cli.prq_hold[k / 256][k % 256] = 0;
          u_cli.prq_from[k / 256][k % 256] = cycle_now;
        end
      prq_inbox.delete();
    end
    if (on && !prq_en_sw) prq_en_cycle = cycle_now;
    prq_en_sw = on;
  endtask

  task automatic prq_set_limit(int unsigned limit);
    apb_write(ALB_REG_PRQ_LIMIT, 32'(limit));
    prq_limit_sw = limit > ALB_PRQ_LIMIT_MAX ? ALB_PRQ_LIMIT_MAX : limit;
  endtask

  // Program the ring while it is disabled and idle
  task automatic prq_setup(longint unsigned base, int unsigned log2, bit enable = 1);
    bit [31:0] status;
    longint unsigned start;
    // Base and size are taken only once the writes of a disabled ring are answered
    start = cycle_now;
    do apb_read(ALB_REG_PRQ_STATUS, status);
    while (status[ALB_PRQ_STATUS_BUSY] && cycle_now - start < 10000);
    if (status[ALB_PRQ_STATUS_BUSY]) tb_fail("PRQ_STATUS.BUSY still set 10000 cycles after the ring was disabled");
    for (int unsigned k = 0; k < (4 << log2); k++) mem_write(base + 8 * k, 0);
    apb_write(ALB_REG_PRQ_BASE_LO, 32'(base) & ALB_BASE_LO_MASK);
    apb_write(ALB_REG_PRQ_BASE_HI, 32'(base >> 32) & ALB_BASE_HI_MASK);
    apb_write(ALB_REG_PRQ_LOG2, log2);
    check_reg(ALB_REG_PRQ_BASE_LO, ALB_BASE_LO_MASK, 32'(base), "PRQ_BASE_LO written while disabled and idle");
    check_reg(ALB_REG_PRQ_LOG2, 32'h1F, log2, "PRQ_LOG2 written while disabled and idle");
    apb_write(ALB_REG_IRQ_ENABLE, 32'hF);
    prq_base = base;
    prq_log2 = log2;
    prq_head_sw = 0;
    prq_tail_exp = 0;
    prq_active = 1;
    u_cli.prq_watch = 1;
    if (enable) prq_enable(1);
  endtask

  // Read the records from PRQ_HEAD to PRQ_TAIL, check each one and move the head
  task automatic prq_read_ring();
    bit [31:0] tail;
    bit [31:0] irq;
    longint unsigned addr;
    apb_read(ALB_REG_PRQ_TAIL, tail);
    if (tail > prq_mask()) tb_fail($sformatf("PRQ_TAIL %0d beyond a ring of %0d slots", tail, 1 << prq_log2));
    tail &= prq_mask();
    if (tail == prq_head_sw) return;
    apb_read(ALB_REG_IRQ_STATUS, irq);
    if (!irq[ALB_IRQ_PRQ])
      tb_fail($sformatf("IRQ_STATUS %h: PRQ clear with PRQ_HEAD %0d and PRQ_TAIL %0d", irq, prq_head_sw, tail));
    else if (irq_prq !== 1'b1)
      tb_fail($sformatf("irq_prq %b with IRQ_STATUS.PRQ and IRQ_ENABLE.PRQ set", irq_prq));
    while (prq_head_sw != tail) begin
      addr = prq_base + 32 * 64'(prq_head_sw);
      prq_take_ring(mem_read(addr), mem_read(addr + 8), mem_read(addr + 16), mem_read(addr + 24));
      prq_head_sw = (prq_head_sw + 1) & prq_mask();
      prq_n_ring++;
    end
    apb_write(ALB_REG_PRQ_HEAD, prq_head_sw);
  endtask

  // One record read from the ring
  function automatic void prq_take_ring(longint unsigned w0, longint unsigned w1, longint unsigned w2,
                                        longint unsigned w3);
    int unsigned key;
    int unsigned stag;
    key = prq_key(32'(w0[11:8]), 32'(w0[23:16]));
    stag = 32'(w0[61:48]);
    if (!w0[7]) tb_fail($sformatf("page-request ring record with PR clear: %s", prq_words(w0, w1, w2, w3)));
    if (!prq_req.exists(key) || !prq_req[key].has_stag || prq_req[key].stag != stag) begin
      // Its request may have been answered by a release that came before the record
      foreach (prq_done[k])
        if (prq_done[k].client == w0[11:8] && prq_done[k].tag == w0[23:16] && (prq_done[k].va & ~64'hFFF) == w1 &&
            prq_done[k].late_ok)
          return;
      tb_fail($sformatf("page-request ring slot %0d holds %s, which names no stalled request", prq_head_sw,
                        prq_words(w0, w1, w2, w3)));
      return;
    end
    if (prq_req[key].w0 != w0 || prq_req[key].w1 != w1 || prq_req[key].w2 != w2 || prq_req[key].w3 != w3)
      tb_fail($sformatf("page-request ring slot %0d holds %s, written as %s", prq_head_sw, prq_words(w0, w1, w2, w3),
                        prq_words(prq_req[key].w0, prq_req[key].w1, prq_req[key].w2, prq_req[key].w3)));
    // A record in the ring names a request still stalled when it was written again after an error
    // whose first response was ignored, or written after the ring was enabled again. One written
    // before a disable names a released request.
    if (prq_req[key].state == PRQ_AGAIN && u_cli.out_valid[key / 256][key % 256] &&
        (prq_req[key].rel == PRQ_REL_ERROR ||
         (prq_req[key].rel == PRQ_REL_DISABLE && prq_req[key].aw_cycle > prq_disable_cycle))) begin
      prq_req[key].state = PRQ_STALLED;
      prq_req[key].rel = 0;
      u_cli.prq_hold[key / 256][key % 256] = 1;
      u_cli.prq_from[key / 256][key % 256] = 0;
    end
    if ((prq_req[key].state == PRQ_STALLED || prq_req[key].state == PRQ_STORED) && !prq_req[key].in_inbox) begin
      prq_req[key].in_inbox = 1;
      prq_inbox.push_back(key);
    end
  endfunction

  // Fix of a page: the PTE that maps it, written through the snoop agent as the host would
  function automatic longint unsigned prq_fix_key(int unsigned ctxid, longint unsigned va);
    return (64'(ctxid) << 48) | ((va >> 12) & 64'hFFFF_FFFF_FFFF);
  endfunction

  function automatic bit prq_fix_page(int unsigned ctxid, longint unsigned va);
    longint unsigned fk;
    fk = prq_fix_key(ctxid, va);
    if (!prq_fix_slot.exists(fk)) return 0;
    // The word without V first, so that no walk sees half an entry
    if (prq_fix_slot2.exists(fk)) begin
      u_snp.rewrite(prq_fix_slot2[fk], prq_fix_pte2[fk]);
      prq_fix_slot2.delete(fk);
      prq_fix_pte2.delete(fk);
    end
    u_snp.rewrite(prq_fix_slot[fk], prq_fix_pte[fk]);
    prq_fix_slot.delete(fk);
    prq_fix_pte.delete(fk);
    return 1;
  endfunction

  // Release marks in ring order: a request key, or the context of a STALL_TERM, with the slot of
  // its command. A mark is applied when its command is published and confirmed by the first read
  // of CMDQ_HEAD that has passed the command, because the release takes effect at the head move.
  typedef struct {
    int unsigned kind;
    int unsigned key;
    int unsigned slot;
  } prq_mark_t;

  prq_mark_t prq_marks[$];
  int unsigned prq_marks_published;

  // Requests that a published command will release, by the command's slot, and the answers or new
  // records of such requests seen before a head read showed that command passed
  int unsigned prq_wait_slot[int unsigned];
  longint unsigned prq_early_at[int unsigned];
  int unsigned prq_early_slot[int unsigned];
  int unsigned prq_term_slot[int unsigned];

  // Last head read that had not passed the published marks, or the tail write
  longint unsigned prq_head_unpassed;
  int unsigned prq_n_head_reads;
  int unsigned prq_n_confirmed;
  int unsigned prq_n_early_checked;

  function automatic void prq_mark(int unsigned kind, int unsigned key, int unsigned slot);
    prq_marks.push_back('{kind, key, slot});
  endfunction

  // Commands that software writes into the command ring, with their marks
  function automatic void prq_put_resume(int unsigned key, bit abort);
    int unsigned slot;
    slot = ring_tail_sw;
    cmd_page_resume(prq_req.exists(key) ? prq_req[key].stag : 0, abort);
    prq_mark(abort ? PRQ_REL_ABORT : PRQ_REL_RETRY, key, slot);
  endfunction

  function automatic void prq_put_term(int unsigned ctxid);
    int unsigned slot;
    slot = ring_tail_sw;
    cmd_stall_term(ctxid);
    prq_mark(PRQ_REL_TERM, ctxid, slot);
  endfunction

  // Whether a command slot lies in the span that the head passed in one read
  function automatic bit prq_slot_passed(int unsigned slot, int unsigned from, int unsigned passed);
    return ((slot - from) & ring_mask()) < passed;
  endfunction

  // Queue the commands that serve one request
  function automatic void prq_serve(int unsigned key, int unsigned action);
    req_t r;
    int unsigned stag;
    if (!prq_req.exists(key)) return;
    r = u_cli.out_req[key / 256][key % 256];
    stag = prq_req[key].stag;
    // A request that a TERM may have answered is ended by ABORT, which is ignored if it was
    if (prq_req[key].state == PRQ_STORED) action = PRQ_ACT_ABORT;
    if (prq_req[key].state != PRQ_STALLED && prq_req[key].state != PRQ_STORED) return;
    if (action == PRQ_ACT_RANDOM) begin
      case (prq_draw(20))
        0, 1, 2, 3, 4, 5, 6, 7: action = PRQ_ACT_FIX;
        8, 9, 10: action = PRQ_ACT_RETRY;
        11, 12, 13, 14, 15: action = PRQ_ACT_ABORT;
        16, 17: action = PRQ_ACT_TERM;
        default: action = PRQ_ACT_HOLD;
      endcase
      if (action == PRQ_ACT_RETRY && prq_req[key].stalls >= 3) action = PRQ_ACT_ABORT;
      if (action == PRQ_ACT_FIX && !prq_fix_slot.exists(prq_fix_key(r.ctxid, r.va))) action = PRQ_ACT_ABORT;
    end
    case (action)
      PRQ_ACT_FIX: begin
        if (prq_fix_page(r.ctxid, r.va)) begin
          cmd_inval_ctx(ALB_SCOPE_VA, r.ctxid, r.va);
          cmd_sync(1, 0);
        end
        prq_put_resume(key, 0);
      end
      PRQ_ACT_RETRY: prq_put_resume(key, 0);
      PRQ_ACT_ABORT: prq_put_resume(key, 1);
      PRQ_ACT_TERM: prq_put_term(r.ctxid);
      default: begin
        // Held until the next service
        prq_held.push_back(key);
      end
    endcase
  endfunction

  // Apply the marks of the commands just published
  function automatic void prq_mark_released();
    int unsigned key;
    int unsigned client;
    int unsigned tag;
    for (int unsigned m = prq_marks_published; m < prq_marks.size(); m++) begin
      key = prq_marks[m].key;
      client = key / 256;
      tag = key % 256;
      if (prq_marks[m].kind == PRQ_REL_TERM) begin
        prq_term_apply(key, prq_marks[m].slot);
      end else if (prq_marks[m].kind == PRQ_REL_RETRY) begin
        if (prq_req.exists(key) && prq_req[key].state == PRQ_STALLED) begin
          prq_req[key].state = PRQ_RETRY;
          prq_req[key].rel = PRQ_REL_RETRY;
          prq_req[key].walk_from = cycle_now;
          prq_req[key].in_inbox = 0;
          u_cli.prq_hold[client][tag] = 0;
          u_cli.prq_from[client][tag] = cycle_now;
          prq_wait_slot[key] = prq_marks[m].slot;
        end
      end else if (prq_req.exists(key) && (prq_req[key].state == PRQ_STALLED || prq_req[key].state == PRQ_STORED)) begin
        // A request that a TERM may have answered already can be answered at any time
        if (prq_req[key].state == PRQ_STALLED) begin
          prq_req[key].rel = PRQ_REL_ABORT;
          prq_wait_slot[key] = prq_marks[m].slot;
        end
        prq_req[key].state = PRQ_STORED;
        u_cli.prq_hold[client][tag] = 0;
        u_cli.prq_stored[client][tag] = 1;
        u_cli.prq_stored_fault[client][tag] = prq_req[key].w0[3:0];
      end
    end
    prq_marks_published = prq_marks.size();
  endfunction

  function automatic void prq_term_apply(int unsigned ctxid, int unsigned slot);
    if (prq_verbose) $display("[%0d] STALL_TERM of context %0d published", cycle_now, ctxid);
    // A stall seen later is released by the first of the context's TERMs still open
    if (!prq_term_open.exists(ctxid)) prq_term_slot[ctxid] = slot;
    prq_term_open[ctxid] = prq_term_open.exists(ctxid) ? prq_term_open[ctxid] + 1 : 1;
    foreach (prq_req[k])
      if (prq_req[k].state == PRQ_STALLED && u_cli.out_req[k / 256][k % 256].ctxid == ctxid) begin
        prq_req[k].state = PRQ_STORED;
        prq_req[k].rel = PRQ_REL_TERM;
        u_cli.prq_hold[k / 256][k % 256] = 0;
        u_cli.prq_stored[k / 256][k % 256] = 1;
        u_cli.prq_stored_fault[k / 256][k % 256] = prq_req[k].w0[3:0];
        prq_wait_slot[k] = slot;
      end
  endfunction

  // A release seen before its command was applied: an answer, or a retried request's new record
  function automatic void prq_note_early(int unsigned key, longint unsigned at);
    if (!prq_wait_slot.exists(key)) return;
    if (prq_req.exists(key) && prq_req[key].race) return;
    prq_early_at[key] = at;
    prq_early_slot[key] = prq_wait_slot[key];
    prq_wait_slot.delete(key);
  endfunction

  // Confirm a mark once a head read has passed its command
  function automatic void prq_confirm(prq_mark_t m, longint unsigned at);
    int unsigned key;
    key = m.key;
    if (m.kind == PRQ_REL_TERM) begin
      prq_term_cycle[key] = at;
      if (prq_term_open.exists(key)) begin
        if (prq_term_open[key] <= 1) begin
          prq_term_open.delete(key);
        end else begin
          prq_term_open[key]--;
          foreach (prq_marks[n])
            if (n + 1 < prq_marks_published && prq_marks[n].kind == PRQ_REL_TERM && prq_marks[n].key == key) begin
              prq_term_slot[key] = prq_marks[n].slot;
              break;
            end
        end
      end
    end else if (m.kind == PRQ_REL_RETRY && prq_req.exists(key) && prq_req[key].state == PRQ_RETRY &&
                 prq_wait_slot.exists(key) && prq_wait_slot[key] == m.slot) begin
      // The retried walk starts after the last read that had not passed the command
      prq_req[key].walk_from = prq_head_unpassed;
      if (u_cli.out_valid[key / 256][key % 256] && u_cli.prq_from[key / 256][key % 256] != 0)
        u_cli.prq_from[key / 256][key % 256] = prq_head_unpassed;
    end
    foreach (prq_wait_slot[k])
      if (prq_wait_slot[k] == m.slot) prq_wait_slot.delete(k);
    prq_n_confirmed++;
  endfunction

  // One read of CMDQ_HEAD: answers before it to requests whose command it has not passed are
  // early, and the marks that it passed are confirmed
  task automatic prq_read_head();
    bit [31:0] head;
    int unsigned from;
    int unsigned passed;
    longint unsigned at;
    from = ring_head_seen;
    apb_read(ALB_REG_CMDQ_HEAD, head);
    at = cycle_now;
    // Take the responses of the read's last edge first
    #1;
    prq_take_responses();
    head &= 32'(ring_mask());
    passed = (32'(head) - from) & ring_mask();
    prq_n_head_reads++;
    foreach (prq_early_at[k]) begin
      prq_n_early_checked++;
      if (!prq_slot_passed(prq_early_slot[k], from, passed))
        tb_fail($sformatf("client %0d tag %0d released at %0d, before CMDQ_HEAD passed its command in slot %0d (head %0d at %0d)",
                          k / 256, k % 256, prq_early_at[k], prq_early_slot[k], head, at));
    end
    prq_early_at.delete();
    prq_early_slot.delete();
    while (prq_marks_published != 0 && prq_slot_passed(prq_marks[0].slot, from, passed)) begin
      prq_confirm(prq_marks.pop_front(), at);
      prq_marks_published--;
    end
    prq_head_unpassed = at;
    poll_head = head;
    poll_pending = 1;
    while (poll_pending) @(posedge clk);
  endtask

  // Read the head back to back until it has passed every published command
  task automatic prq_follow_head(string what, int unsigned timeout = 20000);
    longint unsigned start;
    bit [31:0] status;
    start = cycle_now;
    while (!cmd_stalled && ring_head_seen != ring_tail_pub) begin
      if (cycle_now - start > timeout) begin
        cmd_stalled = 1;
        apb_read(ALB_REG_CMDQ_STATUS, status);
        tb_fail($sformatf("%s: commands not completed in %0d cycles, head %0d tail %0d, CMDQ_STATUS %h", what,
                          timeout, ring_head_seen, ring_tail_pub, status));
        break;
      end
      prq_read_head();
      if (irq_cmd) apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_CMD);
    end
    // A stopped command ring confirms nothing, so the marks are dropped as they were taken
    while (prq_marks_published != 0) begin
      prq_confirm(prq_marks.pop_front(), cycle_now);
      prq_marks_published--;
    end
    $display("[%0d] %s: commands completed up to slot %0d, %0d SYNCs so far", cycle_now, what, ring_head_seen,
             syncs_done);
  endtask

  // Publish the queued commands, apply their marks and follow the head past them
  task automatic prq_publish(string what);
    if (prq_marks.size() == 0 && ring_tail_sw == ring_tail_pub) return;
    // The host's page-table writes are made before the INVAL is published
    while (u_snp.writes_waiting() != 0) @(posedge clk);
    cmd_publish();
    prq_head_unpassed = cycle_now;
    prq_mark_released();
    prq_follow_head(what);
  endtask

  // Serve every request read from the ring
  task automatic prq_serve_inbox(int unsigned action);
    int unsigned keys[$];
    keys = prq_inbox;
    foreach (prq_held[k]) keys.push_back(prq_held[k]);
    prq_inbox.delete();
    prq_held.delete();
    foreach (keys[k]) begin
      prq_serve(keys[k], action);
      // Keep the command ring well clear of full
      if (((ring_tail_sw - ring_head_seen) & ring_mask()) > (ring_mask() / 2)) prq_publish("page-request service");
    end
    prq_publish("page-request service");
  endtask

  // One step of the software agent: wait for irq_prq or the poll period, read the ring, serve
  task automatic prq_step();
    for (int unsigned c = 0; c < prq_poll; c++) begin
      @(posedge clk);
      if (irq_prq === 1'b1) break;
    end
    prq_read_ring();
    if (prq_action != PRQ_ACT_HOLD && prq_inbox.size() + prq_held.size() != 0) prq_serve_inbox(prq_action);
    if (cycle_now - u_cli.last_progress > watchdog_cycles - 200 && !prq_dumped) begin
      prq_dumped = 1;
      prq_dump();
    end
  endtask

  bit prq_dumped;

  // Show the page-request state of every request the testbench follows
  function automatic void prq_dump();
    foreach (prq_req[k])
      $display("  page-request state: client %0d tag %0d ctx %0d va %h state %0d STAG %h stalls %0d release %0d inbox %b",
               k / 256, k % 256, u_cli.out_req[k / 256][k % 256].ctxid, u_cli.out_req[k / 256][k % 256].va,
               prq_req[k].state, prq_req[k].stag, prq_req[k].stalls, prq_req[k].rel, prq_req[k].in_inbox);
    $display("  page-request ring: head %0d, %0d in the inbox, %0d held, %0d stalled", prq_head_sw, prq_inbox.size(),
             prq_held.size(), prq_stalled());
  endfunction

  // Run the agent until every request is answered
  task automatic prq_wait_idle(string what, int unsigned timeout = 100000);
    longint unsigned start;
    start = cycle_now;
    while ((u_cli.total_outstanding != 0 || u_cli.pending_requests() != 0) && cycle_now - start < timeout &&
           !fatal_seen)
      prq_step();
    if (u_cli.total_outstanding != 0 || u_cli.pending_requests() != 0)
      tb_fail($sformatf("%s: %0d requests outstanding after %0d cycles, %0d stalled", what,
                        u_cli.total_outstanding, timeout, prq_stalled()));
    // Let the response log of the last edge be taken
    wait_cycles(2);
    $display("[%0d] %s: done, %0d responses so far, %0d stalls, %0d refused, %0d errors", cycle_now, what,
             u_cli.total_answered, prq_n_stalls, prq_n_refused, errors);
  endtask

  // Wait until a number of stalls in all have been seen at the port and read from the ring
  task automatic prq_wait_stalls(int unsigned stalls, string what, int unsigned timeout = 20000);
    longint unsigned start;
    start = cycle_now;
    while ((prq_n_stalls < stalls || prq_stalled_unserved() != 0) && cycle_now - start < timeout) prq_step();
    if (prq_n_stalls < stalls)
      tb_fail($sformatf("%s: %0d stalls seen, %0d expected", what, prq_n_stalls, stalls));
    else if (prq_stalled_unserved() != 0)
      tb_fail($sformatf("%s: %0d stalled requests not read from the ring", what, prq_stalled_unserved()));
  endtask

  function automatic int unsigned prq_stalled_unserved();
    int unsigned n;
    n = 0;
    foreach (prq_req[k]) if (prq_req[k].state == PRQ_STALLED && !prq_req[k].in_inbox) n++;
    return n;
  endfunction

  // Read the ring until every stalled request's record has been read
  task automatic prq_collect(string what);
    prq_wait_stalls(0, what);
  endtask

  // Wait until every outstanding request is stalled, so that no answer is on its way
  task automatic prq_settle(string what, int unsigned timeout = 20000);
    longint unsigned start;
    start = cycle_now;
    while ((u_cli.total_outstanding != prq_stalled() || u_cli.pending_requests() != 0) && cycle_now - start < timeout)
      @(posedge clk);
    if (u_cli.total_outstanding != prq_stalled() || u_cli.pending_requests() != 0)
      tb_fail($sformatf("%s: %0d requests outstanding, %0d stalled, after %0d cycles", what, u_cli.total_outstanding,
                        prq_stalled(), timeout));
    wait_cycles(50);
  endtask

  // PRQ_STATUS against the refused stalls and record write errors seen, then W1C
  // Settle the answers whose stall was open: a record seen later shows a stall, and a TERM that
  // answered a stall leaves a record unless a ring disable dropped it, so without one it was a refusal
  function automatic void prq_resolve_ovf();
    foreach (prq_done[k])
      if (prq_done[k].ovf_open) begin
        prq_done[k].ovf_open = 0;
        prq_n_ovf_resolved++;
        if (prq_done[k].rec_seen) continue;
        if (prq_done[k].ovf_term && prq_disable_cycle < prq_done[k].t_rsp) begin
          prq_refusals++;
          prq_n_refused++;
          if (!prq_refuse_ok)
            tb_fail($sformatf("client %0d tag %0d ctx %0d va %h: recoverable fault answered at %0d after a STALL_TERM, with no page-request record",
                              prq_done[k].client, prq_done[k].tag, prq_done[k].ctxid, prq_done[k].va, prq_done[k].t_rsp));
          else if (prq_verbose)
            $display("[%0d] client %0d tag %0d: answered after a STALL_TERM with no page-request record, a refused stall",
                     cycle_now, prq_done[k].client, prq_done[k].tag);
        end else begin
          prq_ovf_maybe++;
        end
      end
  endfunction

  task automatic prq_check_flags(string what, bit clear = 1);
    bit [31:0] status;
    bit [31:0] top;
    bit [31:0] irq;
    longint unsigned start;
    // Every page-request record is written before the records are judged
    start = cycle_now;
    apb_read(ALB_REG_PRQ_STATUS, status);
    while (status[ALB_PRQ_STATUS_BUSY] && cycle_now - start < 20000) apb_read(ALB_REG_PRQ_STATUS, status);
    if (status[ALB_PRQ_STATUS_BUSY]) tb_fail($sformatf("%s: PRQ_STATUS.BUSY set 20000 cycles after the traffic", what));
    prq_resolve_ovf();
    apb_read(ALB_REG_STATUS, top);
    apb_read(ALB_REG_IRQ_STATUS, irq);
    $display("[%0d] %s: PRQ_STATUS %h, %0d stalls refused, %0d answers that may be refusals and %0d record write errors since the last check",
             cycle_now, what, status, prq_refusals, prq_ovf_maybe, prq_errs_unflagged);
    if (prq_refusals != 0 && !status[ALB_FQ_STATUS_OVF])
      tb_fail($sformatf("%s: %0d stalls refused with PRQ_STATUS.OVF clear", what, prq_refusals));
    if (prq_refusals == 0 && status[ALB_FQ_STATUS_OVF] && (prq_ovf_strict || prq_ovf_maybe == 0))
      tb_fail($sformatf("%s: PRQ_STATUS.OVF set with no stall refused", what));
    if (prq_errs_unflagged != 0 && !status[ALB_FQ_STATUS_ERR])
      tb_fail($sformatf("%s: %0d record write errors with PRQ_STATUS.ERR clear", what, prq_errs_unflagged));
    if (prq_errs_unflagged != 0 && !irq[ALB_IRQ_ERROR])
      tb_fail($sformatf("%s: record write errors with IRQ_STATUS.ERROR clear (%h)", what, irq));
    if (prq_errs_unflagged == 0 && status[ALB_FQ_STATUS_ERR])
      tb_fail($sformatf("%s: PRQ_STATUS.ERR set with no record write error", what));
    if (top[ALB_STATUS_PRQ_OVF] != status[ALB_FQ_STATUS_OVF] || top[ALB_STATUS_PRQ_ERR] != status[ALB_FQ_STATUS_ERR])
      tb_fail($sformatf("%s: STATUS %h does not copy PRQ_STATUS %h", what, top, status));
    if (clear && (status & 32'h3) != 0) begin
      apb_write(ALB_REG_PRQ_STATUS, status & 32'h3);
      if (status[ALB_FQ_STATUS_ERR]) apb_write(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_ERROR);
      check_reg(ALB_REG_PRQ_STATUS, 32'h3, 0, $sformatf("%s: PRQ_STATUS after the W1C", what));
    end
    if (clear) begin
      prq_refusals = 0;
      prq_ovf_maybe = 0;
      prq_errs_unflagged = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // World

  function automatic longint unsigned prq_va(int unsigned id, int unsigned k);
    if (id == PRQ_HASHED_CTX) return 64'h0000_0000_3000_0000 + 64'(k) * 64'h1000;
    return slot_va(cctx[id].s1mode == ALB_S1_SV48 ? 2 : 1, 64'(8 + id)) + 64'(k) * 64'h1000;
  endfunction

  function automatic longint unsigned prq_ppn(int unsigned id, int unsigned k);
    return 64'h5_0000 + 64'(id) * 64'h100 + 64'(k);
  endfunction

  // Pages below a pointer with V clear, in contexts 0 and 3
  localparam int unsigned PRQ_HOLE_PAGES = 16;

  function automatic longint unsigned prq_hole_va(int unsigned id, int unsigned k);
    return slot_va(cctx[id].s1mode == ALB_S1_SV48 ? 2 : 1, 64'(20 + id)) + 64'(k) * 64'h1000;
  endfunction

  // Build the tables under the hole in fresh pages, so that one pointer write maps every page
  function automatic void prq_build_hole(int unsigned id);
    longint unsigned tbl;
    longint unsigned slot;
    longint unsigned pte;
    longint unsigned hole_slot;
    longint unsigned hole_pte;
    longint unsigned fresh;
    longint unsigned va;
    int top;
    va = prq_hole_va(id, 0);
    top = top_level(cctx[id].s1mode);
    tbl = cctx[id].s1root << 12;
    hole_slot = 0;
    for (int l = top; l > 0; l--) begin
      slot = tbl + 8 * table_index(va, l, top, 0);
      pte = hole_slot == 0 ? mem_read(slot) : 0;
      if (hole_slot == 0 && pte[0]) begin
        tbl = ((pte >> 10) & 64'hFFF_FFFF_FFFF) << 12;
      end else begin
        fresh = alloc_pages(1, 1);
        if (hole_slot == 0) begin
          hole_slot = slot;
          hole_pte = make_pte(fresh >> 12, PTE_V);
        end else begin
          mem_write(slot, make_pte(fresh >> 12, PTE_V));
        end
        tbl = fresh;
      end
    end
    for (int unsigned k = 0; k < PRQ_HOLE_PAGES; k++) begin
      mem_write(tbl + 8 * table_index(prq_hole_va(id, k), 0, top, 0),
                make_pte(prq_ppn(id, 64 + k), PTE_V | PTE_RWX | PTE_AD));
      prq_fix_slot[prq_fix_key(id, prq_hole_va(id, k))] = hole_slot;
      prq_fix_pte[prq_fix_key(id, prq_hole_va(id, k))] = hole_pte;
    end
  endfunction

  // Hashed entries that a fix adds, each in a free place of its bucket
  function automatic void prq_plan_hashed();
    ctx_t c;
    int unsigned used[longint unsigned];
    longint unsigned index;
    longint unsigned addr;
    longint unsigned va;
    c = cctx[PRQ_HASHED_CTX];
    for (int unsigned k = 0; k < PRQ_PAGES; k++) begin
      va = prq_va(PRQ_HASHED_CTX, k);
      index = hash_index(va, ALB_SIZE_4K, PRQ_HASHED_CTX, c.hlog2);
      if (!used.exists(index)) used[index] = 0;
      if (used[index] >= 4) continue;
      addr = bucket_addr(c, index) + 16 * 64'(used[index]);
      used[index]++;
      prq_fix_slot[prq_fix_key(PRQ_HASHED_CTX, va)] = addr;
      prq_fix_pte[prq_fix_key(PRQ_HASHED_CTX, va)] = 64'(PTE_V | PTE_RWX | PTE_AD) | (64'(ALB_SIZE_4K) << 8) |
          (prq_ppn(PRQ_HASHED_CTX, k) << 12);
      prq_fix_slot2[prq_fix_key(PRQ_HASHED_CTX, va)] = addr + 8;
      prq_fix_pte2[prq_fix_key(PRQ_HASHED_CTX, va)] = 64'(PRQ_HASHED_CTX) | ((va >> 12) << 16);
    end
  endfunction

  // Contexts 0, 1 and 3 stall (1 is nested), 2 does not, and 4 is hashed and stalls
  function automatic void prq_world();
    bit [7:0] flags;
    longint unsigned va;
    cctx[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    cctx[1] = new_radix_ctx(1, ALB_S1_SV39, ALB_S2_SV39X4, 0, 0);
    cctx[2] = new_radix_ctx(2, ALB_S1_SV48, 0, 0, 0);
    cctx[3] = new_radix_ctx(3, ALB_S1_SV48, 0, 0, 0);
    cctx[PRQ_HASHED_CTX] = new_hashed_ctx(PRQ_HASHED_CTX, 6, 2, 1, 15'h0, 0, 0);
    for (int unsigned id = 0; id <= PRQ_HASHED_CTX; id++) begin
      cctx[id].stall = id != PRQ_PLAIN_CTX;
      write_ctx(id, cctx[id]);
    end
    prq_fix_slot.delete();
    prq_fix_pte.delete();
    prq_fix_slot2.delete();
    prq_fix_pte2.delete();
    for (int unsigned id = 0; id < PRQ_HASHED_CTX; id++)
      for (int unsigned k = 0; k < PRQ_PAGES; k++) begin
        va = prq_va(id, k);
        if (k < PRQ_K_RO) flags = PTE_RWX | PTE_AD;
        else if (k < PRQ_K_NOA) flags = PTE_V | PTE_R | PTE_AD;
        else if (k < PRQ_K_RSVD) flags = PTE_V | PTE_R | PTE_W;
        else flags = PTE_V | PTE_RWX | PTE_AD;
        map_page(cctx[id], va, ALB_SIZE_4K, prq_ppn(id, k), flags);
        if (k >= PRQ_K_RSVD && k < PRQ_K_MAPPED) mem_write(s1_slot(cctx[id], va, 0), make_pte(prq_ppn(id, k), flags) | (64'h1 << 54));
        if (k < PRQ_K_RSVD) begin
          prq_fix_slot[prq_fix_key(id, va)] = s1_slot(cctx[id], va, 0);
          prq_fix_pte[prq_fix_key(id, va)] = make_pte(prq_ppn(id, k), PTE_V | PTE_RWX | PTE_AD);
        end
      end
    // The holes come last, so that no later table build fills their pointers
    prq_build_hole(0);
    prq_build_hole(3);
    prq_plan_hashed();
  endfunction

  // Reset, program the block, both rings and the world
  task automatic prq_bring_up(int unsigned log2, int unsigned action, bit [ALB_NCLI-1:0] hold_mask = '0);
    cmd_bring_up(knob("LAT", 20), 6, hold_mask);
    prq_rng = xs_seed(seed, 91);
    fq_setup(8);
    fq_drop_ok = 0;
    fq_records = 0;
    fq_dropped = 0;
    fq_write_errors = 0;
    prq_state_clear();
    prq_world();
    prq_setup(PRQ_RING_BASE, log2);
    prq_action = action;
    prq_refuse_ok = 0;
    prq_ovf_strict = 1;
    u_cli.quiet = knob("QUIET", 1) != 0;
    prq_verbose = knob("PRQV", 1) != 0;
  endtask

  // Close a test: every request answered, records drained, flags as the traffic explains them
  task automatic prq_finish(string what);
    prq_action = PRQ_ACT_ABORT;
    prq_wait_idle({what, ": final service"});
    fq_drain(what);
    prq_check_flags(what);
    $display("[%0d] %s: %0d stalls (%0d read from the ring), %0d refused, %0d record write errors, %0d late records, %0d rewritten, at most %0d stalled",
             cycle_now, what, prq_n_stalls, prq_n_ring, prq_n_refused, prq_n_recerr, prq_n_late, prq_n_rewrites,
             prq_n_max_stalled);
    $display("[%0d] %s: answers after RETRY %0d, ABORT %0d, STALL_TERM %0d, record write error %0d, ring disable %0d, %0d stored-fault records checked",
             cycle_now, what, prq_n_rel[PRQ_REL_RETRY], prq_n_rel[PRQ_REL_ABORT], prq_n_rel[PRQ_REL_TERM],
             prq_n_rel[PRQ_REL_ERROR], prq_n_rel[PRQ_REL_DISABLE], prq_n_stored_records);
    $display("[%0d] %s: %0d head reads confirmed %0d releases, %0d answers or records judged against the head, %0d generation steps checked, %0d open answers settled",
             cycle_now, what, prq_n_head_reads, prq_n_confirmed, prq_n_early_checked, prq_n_gen_checked,
             prq_n_ovf_resolved);
  endtask

  // Key of the stalled request of a client and VA, or -1
  function automatic int prq_find(int unsigned client, longint unsigned va);
    foreach (prq_req[k])
      if (k / 256 == client && prq_req[k].has_stag && (u_cli.out_req[k / 256][k % 256].va & ~64'hFFF) == (va & ~64'hFFF))
        return int'(k);
    return -1;
  endfunction

  task automatic prq_expect_stalled(int unsigned n, string what);
    if (prq_stalled() != n) tb_fail($sformatf("%s: %0d requests stalled, expected %0d", what, prq_stalled(), n));
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // Serve every request in the inbox with one action, and wait for the answers
  task automatic prq_serve_all(int unsigned action, string what);
    prq_serve_inbox(action);
    prq_action = PRQ_ACT_HOLD;
  endtask

  // Each recoverable fault stalls, software maps the page, INVAL and SYNC, RESUME RETRY translates
  task automatic t_prq_retry();
    bit [31:0] value;
    int unsigned id;
    int unsigned answered;
    bit hole;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 6; round++) begin
      id = round % 2 == 0 ? 0 : round % 4 == 1 ? 1 : 3;
      // One pointer maps every page of a hole, so each hole faults once
      hole = round == 0 || round == 3;
      send(round, id, prq_va(id, round), round % 3 == 2 ? ALB_ACC_EXEC : ALB_ACC_READ);
      send(round + 6, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_WRITE);
      send(round + 10, id, prq_va(id, PRQ_K_NOA + round), ALB_ACC_READ);
      send(15, PRQ_HASHED_CTX, prq_va(PRQ_HASHED_CTX, round), ALB_ACC_READ);
      if (hole) send(14, id, prq_hole_va(id, round), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + (hole ? 5 : 4), "stalls of a round");
      prq_expect_stalled(hole ? 5 : 4, "stalled in the round");
      apb_read(ALB_REG_STATUS, value);
      if (!value[ALB_STATUS_BUSY]) tb_fail("STATUS.BUSY clear with requests stalled");
      check_reg(ALB_REG_PRQ_HEAD, 32'hFFFF, prq_head_sw, "PRQ_HEAD after the reads");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_PRQ, 0, "IRQ_STATUS.PRQ with every record read");
      if (irq_prq === 1'b1) tb_fail("irq_prq high with every record read");

      // Faults that are never recoverable are answered meanwhile
      answered = u_cli.total_answered;
      send(13, id, prq_va(id, PRQ_K_RSVD + round % 4), ALB_ACC_READ);
      send(13, id, canon(64'h0000_4000_0000_0000, cctx[id].s1mode) ^ 64'h0000_8000_0000_0000, ALB_ACC_READ);
      send(12, PRQ_PLAIN_CTX, prq_va(PRQ_PLAIN_CTX, round), ALB_ACC_READ);
      prq_settle("faults that do not stall");
      if (u_cli.total_answered - answered != 3) tb_fail("a fault that does not stall was not answered");
      prq_expect_stalled(hole ? 5 : 4, "still stalled before any command");
      prq_serve_all(PRQ_ACT_FIX, "map and retry");
      prq_wait_idle("retried requests");

      // The same pages translate at once
      answered = u_cli.total_answered;
      send(round, id, prq_va(id, round), ALB_ACC_READ);
      send(round + 6, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_WRITE);
      send(15, PRQ_HASHED_CTX, prq_va(PRQ_HASHED_CTX, round), ALB_ACC_READ);
      prq_wait_idle("requests to the mapped pages");
      prq_check_flags("after the round");
    end
    if (prq_n_rel[PRQ_REL_RETRY] != 26) tb_fail($sformatf("%0d answers after RETRY, 26 expected", prq_n_rel[PRQ_REL_RETRY]));
    if (u_cli.fault_count[ALB_FAULT_PAGE] != 18) tb_fail($sformatf("%0d page faults answered, 18 expected", u_cli.fault_count[ALB_FAULT_PAGE]));
    prq_finish("prq_retry");
  endtask

  // RESUME ABORT answers the stored fault, and never stalls again
  task automatic t_prq_abort();
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned id = 0; id < 5; id++) begin
        if (id == PRQ_PLAIN_CTX) continue;
        send(id, id, prq_va(id, round), ALB_ACC_READ);
        if (id != PRQ_HASHED_CTX) send(id + 5, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_WRITE);
      end
      // Faults that are not recoverable and faults of the context without STALL are answered
      send(12, 0, prq_va(0, PRQ_K_RSVD + round), ALB_ACC_READ);
      send(13, PRQ_PLAIN_CTX, prq_va(PRQ_PLAIN_CTX, round), ALB_ACC_READ);
      send(14, 3, 64'h0000_8000_0000_0000, ALB_ACC_READ);
      prq_wait_stalls(7 * (round + 1), "stalls to abort");
      prq_settle("answers of the faults that do not stall");
      prq_expect_stalled(7, "stalled before the aborts");
      prq_serve_all(PRQ_ACT_ABORT, "abort");
      prq_wait_idle("aborted requests");
      prq_check_flags("after the aborts");
    end
    if (prq_n_rel[PRQ_REL_ABORT] != 28) tb_fail($sformatf("%0d answers after ABORT, 28 expected", prq_n_rel[PRQ_REL_ABORT]));
    prq_finish("prq_abort");
  endtask

  // STALL_TERM answers only the stalled requests of the named context
  task automatic t_prq_term();
    int unsigned answered0;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        send(k, 0, prq_va(0, round * 3 + k), ALB_ACC_READ);
        send(k + 3, 1, prq_va(1, round * 3 + k), ALB_ACC_READ);
        send(k + 6, 3, prq_va(3, PRQ_K_RO + k), ALB_ACC_WRITE);
        send(k + 9, PRQ_HASHED_CTX, prq_va(PRQ_HASHED_CTX, round * 3 + k), ALB_ACC_READ);
      end
      prq_wait_stalls(12 * (round + 1), "stalls of four contexts");
      prq_expect_stalled(12, "stalled before the TERM");

      // TERM of context 3 answers its three, and the others stay
      answered0 = u_cli.total_answered;
      prq_put_term(3);
      prq_publish("STALL_TERM of context 3");
      prq_settle("answers of context 3");
      if (u_cli.total_answered - answered0 != 3)
        tb_fail($sformatf("STALL_TERM of context 3 answered %0d requests, 3 expected", u_cli.total_answered - answered0));
      wait_cycles(300);
      prq_expect_stalled(9, "stalled after the TERM of context 3");

      // TERM of a context with nothing stalled, then of the hashed context
      prq_put_term(PRQ_PLAIN_CTX);
      prq_put_term(PRQ_HASHED_CTX);
      prq_publish("STALL_TERM of contexts 2 and 4");
      prq_settle("answers of context 4");
      prq_expect_stalled(6, "stalled after the TERM of context 4");

      // The rest by TERM of context 0 and ABORT of context 1
      prq_put_term(0);
      prq_publish("STALL_TERM of context 0");
      prq_settle("answers of context 0");
      prq_expect_stalled(3, "stalled after the TERM of context 0");
      prq_serve_all(PRQ_ACT_ABORT, "abort of context 1");
      prq_wait_idle("context 1");
      prq_check_flags("after the TERMs");
    end
    if (prq_n_rel[PRQ_REL_TERM] != 27) tb_fail($sformatf("%0d answers after STALL_TERM, 27 expected", prq_n_rel[PRQ_REL_TERM]));
    prq_finish("prq_term");
  endtask

  // Stale generations and tags of entries that are not stalled are ignored, commands act in ring order
  task automatic t_prq_stale_tag();
    int key;
    int unsigned stag;
    int unsigned old;
    int unsigned stalls;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 4; round++) begin
      send(round, 0, prq_va(0, round), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 1, "first stall");
      key = prq_find(round, prq_va(0, round));
      if (key < 0) begin
        tb_fail("stalled request not found");
        break;
      end
      old = prq_req[key].stag;

      // RETRY without a fix stalls it again with the next generation
      prq_inbox.delete();
      prq_serve(key, PRQ_ACT_RETRY);
      stalls = prq_n_stalls;
      prq_publish("RETRY to refault");
      prq_wait_stalls(stalls + 1, "second stall");
      stag = prq_req[key].stag;

      // The old generation, the next one, tags of other entries and a TERM of a quiet context
      cmd_page_resume(old, 1);
      cmd_page_resume(old, 0);
      cmd_page_resume((((stag >> 6) + 1) % 256) << 6 | (stag & 63), 1);
      cmd_page_resume((stag & ~32'h3F) | (((stag & 63) + 1 + round) % 64), 1);
      cmd_page_resume((stag & ~32'h3F) | (((stag & 63) + 32) % 64), 0);
      prq_put_term(3);
      prq_publish("stale tags");
      wait_cycles(500);
      prq_expect_stalled(1, "stalled after the stale tags");
      check_reg(ALB_REG_CMDQ_STATUS, 32'(1) << ALB_CMDQ_STATUS_ERR, 0, "CMDQ_STATUS after the stale tags");

      // The right tag works, and a second command for the same entry behind it is ignored
      prq_inbox.delete();
      case (round)
        0: begin
          prq_serve(key, PRQ_ACT_FIX);
          prq_put_resume(key, 1);
        end
        1: begin
          prq_put_resume(key, 1);
          prq_put_resume(key, 0);
        end
        2: begin
          prq_put_term(0);
          prq_put_resume(key, 0);
        end
        default: begin
          prq_put_resume(key, 1);
          prq_put_term(0);
        end
      endcase
      prq_publish("right tag");
      prq_wait_idle("request released by its tag");
      prq_check_flags("after the stale tags");
    end
    prq_finish("prq_stale_tag");
  endtask

  // LOG2 limits and the room of a small ring: refused stalls are answered with OVF
  task automatic t_prq_ring_full();
    int unsigned stalls;
    int unsigned refused;
    int unsigned room;
    prq_bring_up(6, PRQ_ACT_HOLD);

    // LOG2 stores the nearest limit, and base and size stay while the ring is enabled
    check_reg(ALB_REG_PRQ_LOG2, 32'h1F, 6, "PRQ_LOG2 as written");
    apb_write(ALB_REG_PRQ_LOG2, 2);
    check_reg(ALB_REG_PRQ_LOG2, 32'h1F, 6, "PRQ_LOG2 written while enabled");
    prq_enable(0);
    apb_write(ALB_REG_PRQ_LOG2, 0);
    check_reg(ALB_REG_PRQ_LOG2, 32'h1F, ALB_PRQ_LOG2_MIN, "PRQ_LOG2 written with 0");
    apb_write(ALB_REG_PRQ_LOG2, 20);
    check_reg(ALB_REG_PRQ_LOG2, 32'h1F, ALB_PRQ_LOG2_MAX, "PRQ_LOG2 written with 20");

    for (int unsigned round = 0; round < 4; round++) begin
      // Eight at once into a ring of 2 or 4 slots that software does not read
      prq_enable(0);
      prq_setup(PRQ_RING_BASE, round % 2 == 0 ? 1 : 2);
      check_reg(ALB_REG_PRQ_TAIL, 32'hFFFF, 0, "PRQ_TAIL after the LOG2 write");
      room = (1 << prq_log2) - 1;
      prq_refuse_ok = 1;
      stalls = prq_n_stalls;
      refused = prq_n_refused;
      for (int unsigned k = 0; k < 8; k++) send(k, k % 2 == 0 ? 0 : 3, prq_va(k % 2 == 0 ? 0 : 3, round * 8 + k), ALB_ACC_READ);
      prq_settle("stalls into a full ring");
      $display("[%0d] ring of %0d slots: %0d stalled, %0d refused", cycle_now, 1 << prq_log2, prq_n_stalls - stalls,
               prq_n_refused - refused);
      if (prq_n_stalls - stalls != room)
        tb_fail($sformatf("%0d stalls into an empty ring of %0d slots, %0d expected", prq_n_stalls - stalls,
                          1 << prq_log2, room));
      if (prq_n_refused - refused != 8 - (prq_n_stalls - stalls))
        tb_fail($sformatf("%0d refused of 8, %0d stalled", prq_n_refused - refused, prq_n_stalls - stalls));
      check_reg(ALB_REG_PRQ_TAIL, 32'hFFFF, room, "PRQ_TAIL of a full ring");
      prq_check_flags("refused by the ring's room");

      // A fault of the context without STALL leaves OVF clear
      send(8, PRQ_PLAIN_CTX, prq_va(PRQ_PLAIN_CTX, round), ALB_ACC_READ);
      prq_settle("fault of a context without STALL");
      prq_check_flags("fault of a context without STALL");

      // Read the ring and serve: then the next fault stalls and OVF stays clear
      prq_refuse_ok = 0;
      prq_collect("read the ring");
      prq_serve_all(round % 2 == 0 ? PRQ_ACT_ABORT : PRQ_ACT_FIX, "release");
      prq_wait_idle("released");
      send(9, 1, prq_va(1, 30 + round), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 1, "stall after the ring was read");
      prq_serve_all(PRQ_ACT_FIX, "fix");
      prq_wait_idle("fixed");
      prq_check_flags("after the ring was read");
    end
    prq_finish("prq_ring_full");
  endtask

  // A record queue full of fault records refuses stalls
  task automatic t_prq_queue_full();
    int unsigned refused;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 2; round++) begin
      refused = prq_n_refused;
      if (round == 0) begin
        // STALL_TERM of 20 stalled requests writes 20 fault records behind a long write latency
        // In batches, so that the record queue takes every page request
        for (int unsigned batch = 0; batch < 2; batch++) begin
          for (int unsigned k = 0; k < 10; k++) send(k + 6 * batch, 3, prq_va(3, batch * 10 + k), ALB_ACC_READ);
          prq_wait_stalls(prq_n_stalls + 10, "stalls to terminate");
        end
        u_mem.write_latency = 1500;
        prq_refuse_ok = 1;
        fq_drop_ok = 1;
        prq_put_term(3);
        prq_publish("STALL_TERM of 20");
      end else begin
        // Faults of a context without STALL do the same
        u_mem.write_latency = 1500;
        prq_refuse_ok = 1;
        fq_drop_ok = 1;
        for (int unsigned k = 0; k < 24; k++) send(k % ALB_NCLI, PRQ_PLAIN_CTX, prq_va(PRQ_PLAIN_CTX, k), ALB_ACC_READ);
      end
      wait_cycles(300);
      for (int unsigned k = 0; k < 6; k++) send(k, k % 2 == 0 ? 0 : 1, prq_va(k % 2 == 0 ? 0 : 1, round * 6 + k), ALB_ACC_READ);
      prq_settle("faults into a full record queue", 40000);
      while (u_mem.wr_busy[ALB_WR_ID] != 0) @(posedge clk);
      $display("[%0d] record queue full: %0d refused", cycle_now, prq_n_refused - refused);
      if (prq_n_refused == refused) tb_fail("no stall refused with the record queue full");
      prq_check_flags("refused by the record queue");
      u_mem.write_latency = knob("WLAT", 20);
      prq_action = PRQ_ACT_FIX;
      prq_wait_idle("stalled requests");
      prq_action = PRQ_ACT_HOLD;
      prq_refuse_ok = 0;
      fq_drain("fault records", 1, 20000);
      fq_drop_ok = 0;

      // With the queue empty the next fault stalls and OVF stays clear
      send(3, 0, prq_va(0, 20 + round), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 1, "stall with an empty queue");
      prq_serve_all(PRQ_ACT_ABORT, "abort");
      prq_wait_idle("aborted");
      prq_check_flags("with the queue empty");
    end
    prq_finish("prq_queue_full");
  endtask

  // PRQ_LIMIT bounds the stalled requests, the rest answered with OVF
  task automatic t_prq_limit();
    int unsigned stalls;
    prq_bring_up(6, PRQ_ACT_HOLD);
    check_reg(ALB_REG_PRQ_LIMIT, 32'h7F, ALB_PRQ_LIMIT_RESET, "PRQ_LIMIT at reset");
    prq_set_limit(100);
    check_reg(ALB_REG_PRQ_LIMIT, 32'h7F, ALB_PRQ_LIMIT_MAX, "PRQ_LIMIT written with 100");
    for (int unsigned round = 0; round < 3; round++) begin
      prq_set_limit(round == 0 ? 3 : round == 1 ? 1 : 5);
      prq_refuse_ok = 1;
      stalls = prq_n_stalls;
      for (int unsigned k = 0; k < 8; k++) send(k, k % 3 == 0 ? 1 : 0, prq_va(k % 3 == 0 ? 1 : 0, round * 8 + k), ALB_ACC_READ);
      prq_settle("stalls up to the limit");
      if (prq_n_stalls - stalls != prq_limit_sw)
        tb_fail($sformatf("%0d stalls with PRQ_LIMIT %0d and room in the ring", prq_n_stalls - stalls, prq_limit_sw));
      prq_check_flags("refused by the limit");

      // A lower limit releases nothing, and the next fault is refused
      if (round == 2) begin
        prq_set_limit(2);
        wait_cycles(300);
        prq_expect_stalled(5, "stalled after the limit was lowered");
        send(9, 3, prq_va(3, 30), ALB_ACC_READ);
        prq_settle("fault above the lowered limit");
        prq_check_flags("refused by the lowered limit");
      end
      prq_collect("read the ring");
      prq_serve_all(round == 1 ? PRQ_ACT_FIX : PRQ_ACT_ABORT, "release");
      prq_refuse_ok = 0;
      prq_wait_idle("released");
    end

    // Limit 0 stalls nothing, 32 and 64 take as many
    prq_set_limit(0);
    prq_refuse_ok = 1;
    for (int unsigned k = 0; k < 4; k++) send(k, 3, prq_va(3, k), ALB_ACC_READ);
    prq_settle("limit 0");
    prq_expect_stalled(0, "limit 0");
    prq_check_flags("refused by limit 0");
    for (int unsigned round = 0; round < 2; round++) begin
      prq_set_limit(round == 0 ? 32 : 64);
      stalls = prq_n_stalls;
      prq_refuse_ok = round == 0;
      // In batches of 8, so that only the limit refuses
      for (int unsigned k = 0; k < (round == 0 ? 36 : 40); k++) begin
        send(k % ALB_NCLI, 3, prq_va(3, k), ALB_ACC_WRITE);
        if (k % 8 == 7) begin
          prq_settle("a batch of stalls");
          prq_collect("read the ring");
        end
      end
      prq_settle("stalls up to a large limit", 40000);
      if (prq_n_stalls - stalls != (round == 0 ? 32 : 40))
        tb_fail($sformatf("%0d stalls with PRQ_LIMIT %0d", prq_n_stalls - stalls, prq_limit_sw));
      $display("[%0d] PRQ_LIMIT %0d: %0d stalled, %0d refused", cycle_now, prq_limit_sw, prq_n_stalls - stalls, prq_refusals);
      prq_check_flags("large limit");
      prq_action = PRQ_ACT_ABORT;
      prq_wait_idle("released");
      prq_action = PRQ_ACT_HOLD;
      prq_refuse_ok = 0;
    end
    prq_finish("prq_limit");
  endtask

  // Record write errors: the request walks again and is answered, ERR and IRQ_STATUS.ERROR set
  task automatic t_prq_rec_error();
    longint unsigned line;
    bit [31:0] tail;
    int unsigned answered;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 3; round++) begin
      apb_read(ALB_REG_PRQ_TAIL, tail);
      line = (prq_base + 32 * 64'(tail)) >> 6;
      u_mem.write_error[line] = 1;
      answered = u_cli.total_answered;
      send(round, 0, prq_va(0, round * 4), ALB_ACC_READ);
      wait_cycles(50);
      send(round + 4, 1, prq_va(1, round * 4 + 1), ALB_ACC_READ);
      send(round + 8, 3, prq_va(3, round * 4 + 2), ALB_ACC_READ);
      prq_settle("records into an erring line");
      u_mem.write_error.delete(line);
      if (prq_n_recerr == 0) tb_fail("no record write error");
      if (irq_error !== 1'b1) tb_fail("irq_error low after a record write error");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_ERROR, 32'(1) << ALB_IRQ_ERROR, "IRQ_STATUS.ERROR");
      $display("[%0d] %0d record write errors so far, %0d answered, %0d stalled", cycle_now, prq_n_recerr,
               u_cli.total_answered - answered, prq_stalled());
      prq_check_flags("record write error");
      prq_collect("read the ring");
      prq_serve_all(PRQ_ACT_FIX, "fix");
      prq_wait_idle("after the error");
    end

    // A base whose every write errs: each stall is answered after its error, and none loops
    prq_enable(0);
    for (longint unsigned a = PRQ_ERR_BASE; a < PRQ_ERR_BASE + (64'd32 << 4); a += 64) u_mem.write_error[a >> 6] = 1;
    prq_setup(PRQ_ERR_BASE, 4);
    answered = u_cli.total_answered;
    for (int unsigned k = 0; k < 8; k++) send(k, k % 2 == 0 ? 0 : 3, prq_va(k % 2 == 0 ? 0 : 3, 20 + k), ALB_ACC_READ);
    prq_wait_idle("faults with a ring that always errs", 20000);
    if (u_cli.total_answered - answered != 8) tb_fail("a request with an erring record was not answered");
    check_reg(ALB_REG_PRQ_TAIL, 32'hFFFF, 0, "PRQ_TAIL of a ring that always errs");
    prq_check_flags("ring that always errs");
    prq_enable(0);
    wait_cycles(100);
    for (longint unsigned a = PRQ_ERR_BASE; a < PRQ_ERR_BASE + (64'd32 << 4); a += 64) u_mem.write_error.delete(a >> 6);
    prq_setup(PRQ_RING_BASE, 6);
    send(2, 0, prq_va(0, 30), ALB_ACC_READ);
    prq_wait_stalls(prq_n_stalls + 1, "stall into a good ring");
    prq_finish("prq_rec_error");
  endtask

  // The page is mapped, INVAL and SYNC complete, then the record write errs: the new translation
  task automatic t_prq_rec_error_inval();
    longint unsigned line;
    bit [31:0] tail;
    int key;
    int unsigned id;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 3; round++) begin
      id = round == 1 ? 1 : 0;
      apb_read(ALB_REG_PRQ_TAIL, tail);
      line = (prq_base + 32 * 64'(tail)) >> 6;
      u_mem.write_error[line] = 1;
      u_mem.write_latency = 3000;
      send(round, id, prq_va(id, round), ALB_ACC_READ);
      while (prq_find(round, prq_va(id, round)) < 0) @(posedge clk);
      key = prq_find(round, prq_va(id, round));
      if (!prq_fix_page(id, prq_va(id, round))) tb_fail("no fix for the page");
      while (u_snp.writes_waiting() != 0) @(posedge clk);
      cmd_inval_ctx(ALB_SCOPE_VA, id, prq_va(id, round));
      cmd_sync(0, 1);
      cmd_publish();
      cmd_wait("INVAL and SYNC before the record write error");
      if (!prq_req.exists(key) || prq_req[key].state != PRQ_STALLED)
        tb_fail("the record write ended before the SYNC completed, so the test shows nothing");
      prq_wait_idle("request after its record write error", 20000);
      u_mem.write_latency = 20;
      u_mem.write_error.delete(line);
      if (prq_done.size() == 0 || prq_done[$].fault != 0)
        tb_fail($sformatf("answer after the record write error: fault %0d, the new translation expected",
                          prq_done.size() != 0 ? prq_done[$].fault : 99));
      prq_check_flags("record write error after the INVAL");
    end
    prq_finish("prq_rec_error_inval");
  endtask

  // Clearing PRQ_CTRL.EN sends every stalled request and queued record's request to walk again
  task automatic t_prq_ring_disable();
    bit [31:0] status;
    int unsigned answered;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 3; round++) begin
      answered = u_cli.total_answered;
      u_mem.write_latency = round == 0 ? 20 : 600;
      for (int unsigned k = 0; k < 6; k++) send(k, k % 2 == 0 ? 0 : 1, prq_va(k % 2 == 0 ? 0 : 1, round * 6 + k), ALB_ACC_READ);
      if (round == 0) prq_wait_stalls(prq_n_stalls + 6, "stalls before the disable");
      else while (prq_n_stalls < 6 * round + 2) @(posedge clk);

      // Base and size stay while the ring is enabled
      apb_write(ALB_REG_PRQ_BASE_LO, 32'(PRQ_ERR_BASE));
      check_reg(ALB_REG_PRQ_BASE_LO, ALB_BASE_LO_MASK, 32'(prq_base), "PRQ_BASE_LO written while enabled");
      prq_enable(0);
      apb_read(ALB_REG_PRQ_STATUS, status);
      $display("[%0d] PRQ_STATUS %h after the disable", cycle_now, status);
      if (status[ALB_PRQ_STATUS_BUSY]) begin
        apb_write(ALB_REG_PRQ_BASE_LO, 32'(PRQ_ERR_BASE));
        apb_write(ALB_REG_PRQ_LOG2, 3);
        check_reg(ALB_REG_PRQ_BASE_LO, ALB_BASE_LO_MASK, 32'(prq_base), "PRQ_BASE_LO written while busy");
        check_reg(ALB_REG_PRQ_LOG2, 32'h1F, prq_log2, "PRQ_LOG2 written while busy");
      end else if (round != 0) begin
        tb_fail("PRQ_STATUS.BUSY clear with record writes in flight");
      end
      prq_wait_idle("requests after the disable", 20000);
      if (u_cli.total_answered - answered != 6) tb_fail("a request was not answered after the disable");
      do apb_read(ALB_REG_PRQ_STATUS, status); while (status[ALB_PRQ_STATUS_BUSY]);
      u_mem.write_latency = 20;
      prq_check_flags("after the disable");

      // Idle and disabled: a new base and size are taken, and the ring works again
      prq_setup(round % 2 == 0 ? PRQ_RING_BASE + 64'h1_0000 : PRQ_RING_BASE, 5);
      check_reg(ALB_REG_PRQ_BASE_LO, ALB_BASE_LO_MASK, 32'(prq_base), "PRQ_BASE_LO written while idle");
      check_reg(ALB_REG_PRQ_HEAD, 32'hFFFF, 0, "PRQ_HEAD after the LOG2 write");
      check_reg(ALB_REG_PRQ_TAIL, 32'hFFFF, 0, "PRQ_TAIL after the LOG2 write");
      send(9, 3, prq_va(3, round), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 1, "stall after the ring was moved");
      prq_serve_all(PRQ_ACT_FIX, "fix");
      prq_wait_idle("fixed");
    end
    prq_finish("prq_ring_disable");
  endtask

  // A read and a write joined on a leaf that refuses only the write: only the write stalls
  task automatic t_prq_join_mixed();
    int unsigned stalls;
    int unsigned id;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 8; round++) begin
      id = round % 3 == 2 ? 1 : round % 3 == 1 ? 3 : 0;
      stalls = prq_n_stalls;
      if (round % 2 == 0) begin
        send(round, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_READ);
        send(round + 8, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_WRITE);
      end else begin
        send(round, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_WRITE);
        send(round + 8, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_READ);
        send(round, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_EXEC);
      end
      prq_settle("joined requests");
      // The execute of a read-only page stalls as well
      if (prq_n_stalls - stalls != 1 + round % 2)
        tb_fail($sformatf("%0d stalls of the joined requests, %0d expected", prq_n_stalls - stalls, 1 + round % 2));
      prq_collect("read the ring");
      prq_serve_all(PRQ_ACT_FIX, "fix the write");
      prq_wait_idle("write after its fix");
    end

    // A pointer with V clear stalls every joined request in its own entry
    for (int unsigned round = 0; round < 4; round++) begin
      id = round % 2 == 0 ? 0 : 3;
      stalls = prq_n_stalls;
      send(round, id, prq_hole_va(id, round), ALB_ACC_READ);
      send(round + 4, id, prq_hole_va(id, round), ALB_ACC_WRITE);
      send(round + 8, id, prq_hole_va(id, round) + 64'h8, ALB_ACC_READ);
      prq_settle("joined requests under a pointer with V clear");
      if (prq_n_stalls - stalls != 3) tb_fail($sformatf("%0d stalls of three joined requests, 3 expected", prq_n_stalls - stalls));
      prq_collect("read the ring");
      prq_serve_all(round < 2 ? PRQ_ACT_ABORT : PRQ_ACT_FIX, "release");
      prq_wait_idle("released");
    end
    prq_check_flags("joined requests");
    prq_finish("prq_join_mixed");
  endtask

  // A retried request that faults again stalls again with the next generation
  task automatic t_prq_refault();
    int key;
    int unsigned id;
    int unsigned stalls;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 4; round++) begin
      id = round % 2 == 0 ? 0 : 1;
      send(round, id, prq_va(id, round), ALB_ACC_READ);
      send(round + 4, id, prq_va(id, PRQ_K_RO + round), ALB_ACC_WRITE);
      prq_wait_stalls(prq_n_stalls + 2, "first stalls");
      for (int unsigned again = 0; again < 3; again++) begin
        stalls = prq_n_stalls;
        prq_serve_all(PRQ_ACT_RETRY, "retry without a fix");
        prq_wait_stalls(stalls + 2, "stalls again");
      end
      key = prq_find(round, prq_va(id, round));
      if (key < 0 || prq_req[key].stalls != 4) tb_fail("a request did not stall four times");
      prq_serve_all(PRQ_ACT_FIX, "fix");
      prq_wait_idle("fixed");
      prq_check_flags("refaults");
    end
    prq_finish("prq_refault");
  endtask

  // INVAL and SYNC with stalled requests: SYNC does not wait for them
  task automatic t_prq_sync();
    longint unsigned ack;
    longint unsigned took;
    longint unsigned start;
    int unsigned stalls;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned k = 0; k < 5; k++) send(k, k % 2 == 0 ? 0 : 3, prq_va(k % 2 == 0 ? 0 : 3, round * 5 + k), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 5, "stalls before the SYNC");
      wait_cycles(100);
      mon_sync_w_count = 0;
      mon_irq_cmd_rise = 0;
      cmd_inval(round % 2 == 0 ? ALB_SCOPE_ALL : ALB_SCOPE_CTX, 0, cctx[0].asid, 0, 0);
      cmd_sync(round < 2, round >= 2);
      cmd_publish();
      cmd_wait("SYNC with requests stalled", 5000);
      ack = mon_last_ack_edge;
      took = round < 2 ? mon_sync_w_cycle - ack : mon_irq_cmd_rise - ack;
      $display("[%0d] SYNC with %0d stalled: %0d cycles after the last ack", cycle_now, prq_stalled(), took);
      if ((round < 2 && mon_sync_w_count == 0) || (round >= 2 && mon_irq_cmd_rise == 0))
        tb_fail("SYNC did not complete with requests stalled");
      else if (took > 64) tb_fail($sformatf("SYNC completed %0d cycles after the last ack, 64 at most", took));
      prq_expect_stalled(5, "stalled after the SYNC");

      // A SYNC behind RESUMEs completes without waiting for the retried requests, which stall again
      stalls = prq_n_stalls;
      prq_serve_inbox(PRQ_ACT_RETRY);
      prq_wait_stalls(stalls + 5, "stalls again");
      start = cycle_now;
      stalls = prq_n_stalls;
      foreach (prq_inbox[k]) prq_put_resume(prq_inbox[k], 0);
      prq_inbox.delete();
      cmd_sync(1, 0);
      prq_publish("SYNC behind RESUMEs");
      $display("[%0d] SYNC behind 5 RESUMEs completed in %0d cycles", cycle_now, cycle_now - start);
      prq_wait_stalls(stalls + 5, "stalls after the SYNC");

      // ABORT after an INVAL answers with the stored fault, mapped or not
      for (int unsigned k = 0; k < 2; k++) void'(prq_fix_page(k % 2 == 0 ? 0 : 3, prq_va(k % 2 == 0 ? 0 : 3, round * 5 + k)));
      while (u_snp.writes_waiting() != 0) @(posedge clk);
      cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      cmd_sync(1, 0);
      prq_publish("INVAL ALL before the releases");
      prq_serve_all(round % 2 == 0 ? PRQ_ACT_FIX : PRQ_ACT_ABORT, "release");
      prq_wait_idle("released");
    end
    prq_check_flags("SYNC");
    prq_finish("prq_sync");
  endtask

  // A client that frees no response slot still stalls, and the other clients go on
  task automatic t_prq_no_credit();
    int unsigned answered;
    prq_bring_up(6, PRQ_ACT_HOLD, 16'h0020);
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned k = 0; k < 4; k++) send(5, k % 2 == 0 ? 0 : 1, prq_va(k % 2 == 0 ? 0 : 1, round * 4 + k), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 4, "stalls of the client without credits");
      answered = u_cli.total_answered;
      for (int unsigned k = 0; k < 24; k++) send(k % 4, k % 3 == 0 ? PRQ_PLAIN_CTX : 0, prq_va(k % 3 == 0 ? PRQ_PLAIN_CTX : 0, PRQ_K_MAPPED + k % 8), ALB_ACC_READ);
      for (int unsigned k = 0; k < 3; k++) send(6 + k, 3, prq_va(3, round * 3 + k), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 3, "stalls of other clients");
      while (u_cli.total_answered - answered < 24) prq_step();
      prq_serve_all(PRQ_ACT_FIX, "release");
      wait_cycles(500);
      if (u_cli.answered[5] != 0 && round == 0) tb_fail("client 5 answered without a response credit");
      release_credits();
      prq_wait_idle("after the credits");
      for (int i = 0; i < ALB_NCLI; i++) u_cli.hold[i] = i == 5;
    end
    release_credits();
    prq_check_flags("no credit");
    prq_finish("prq_no_credit");
  endtask

  // CTRL.EN cleared with requests stalled: nothing is released, and a RETRY gets a disabled fault
  task automatic t_prq_ctrl_en();
    int key;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned k = 0; k < 3; k++) send(k, k == 1 ? 3 : 0, prq_va(k == 1 ? 3 : 0, round * 3 + k), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 3, "stalls");
      apb_write(ALB_REG_CTRL, 0);
      wait_cycles(400);
      prq_expect_stalled(3, "stalled with CTRL.EN clear");
      send(6, 0, prq_va(0, 40 + round), ALB_ACC_READ);
      prq_settle("request with CTRL.EN clear");
      key = prq_find(0, prq_va(0, round * 3));
      if (key >= 0) prq_serve(key, PRQ_ACT_RETRY);
      key = prq_find(1, prq_va(3, round * 3 + 1));
      if (key >= 0) prq_serve(key, PRQ_ACT_ABORT);
      prq_put_term(0);
      prq_publish("releases with CTRL.EN clear");
      prq_wait_idle("released with CTRL.EN clear");
      if (u_cli.fault_count[ALB_FAULT_DISABLED] != 2 * (round + 1))
        tb_fail($sformatf("%0d disabled faults, %0d expected", u_cli.fault_count[ALB_FAULT_DISABLED], 2 * (round + 1)));
      apb_write(ALB_REG_CTRL, 1);
      prq_check_flags("CTRL.EN");
    end
    prq_finish("prq_ctrl_en");
  endtask

  // Reset in mid-stall, then a register access and a request in the first cycle after it
  task automatic t_prq_reset();
    req_t r;
    bit [31:0] value;
    prq_bring_up(6, PRQ_ACT_HOLD);
    for (int unsigned round = 0; round < 3; round++) begin
      u_mem.write_latency = round == 1 ? 400 : 20;
      for (int unsigned k = 0; k < 4; k++) send(k, k % 2 == 0 ? 0 : 1, prq_va(k % 2 == 0 ? 0 : 1, round * 4 + k), ALB_ACC_READ);
      while (prq_n_stalls < 4 * round + 2 + (round == 1 ? 0 : 2)) @(posedge clk);
      wait_cycles(brand(20));

      // Reset alone, with the request and the register write armed for the first cycle
      r = '{default: 0};
      r.ctxid = 0;
      r.va = prq_va(0, 50);
      r.acc = ALB_ACC_READ;
      u_cli.armed[2] = 1;
      u_cli.armed_req[2] = r;
      #2;
      rst_n = 1'b0;
      alb_model_dut_reset(cycle_now);
      for (int i = 0; i < ALB_NCLI; i++) u_cli.limit[i] = ALB_CCFG_LIMIT_RESET;
      for (int i = 0; i < ALB_NCLI; i++) u_cli.queue[i].delete();
      prq_state_clear();
      prq_active = 0;
      u_mem.write_latency = 20;
      repeat (3 + brand(3)) @(posedge clk);
      rst_n <= 1'b1;
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b1;
      apb_paddr <= ALB_REG_PRQ_LIMIT;
      apb_pwdata <= 32'd7;
      apb_pstrb <= 4'hF;
      @(posedge clk);
      apb_penable <= 1'b1;
      @(posedge clk);
      if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0)
        tb_fail($sformatf("PRQ_LIMIT write in the first cycle: PREADY %b PSLVERR %b", apb_pready, apb_pslverr));
      alb_model_reg_write(32'(ALB_REG_PRQ_LIMIT), 7, cycle_now);
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      prq_limit_sw = 7;
      check_reg(ALB_REG_PRQ_LIMIT, 32'h7F, 7, "PRQ_LIMIT written in the first cycle");
      check_reg(ALB_REG_PRQ_LOG2, 32'h1F, ALB_PRQ_LOG2_RESET, "PRQ_LOG2 after reset");
      check_reg(ALB_REG_PRQ_HEAD, 32'hFFFF, 0, "PRQ_HEAD after reset");
      check_reg(ALB_REG_PRQ_TAIL, 32'hFFFF, 0, "PRQ_TAIL after reset");
      check_reg(ALB_REG_PRQ_CTRL, 32'h1, 0, "PRQ_CTRL after reset");
      check_reg(ALB_REG_PRQ_STATUS, 32'h7, 0, "PRQ_STATUS after reset");
      check_reg(ALB_REG_PRQ_BASE_LO, 32'hFFFF_FFFF, 0, "PRQ_BASE_LO after reset");
      check_reg(ALB_REG_PRQ_BASE_HI, 32'hFFFF_FFFF, 0, "PRQ_BASE_HI after reset");
      check_reg(ALB_REG_IRQ_STATUS, 32'(1) << ALB_IRQ_PRQ, 0, "IRQ_STATUS.PRQ after reset");
      apb_read(ALB_REG_STATUS, value);
      if (value[ALB_STATUS_PRQ_OVF] || value[ALB_STATUS_PRQ_ERR]) tb_fail($sformatf("STATUS %h after reset", value));
      wait_idle("request of the first cycle");

      // Program again: stalls work
      configure(64, 1);
      cmdq_setup(6);
      fq_setup(8);
      prq_setup(PRQ_RING_BASE, 6);
      for (int unsigned k = 0; k < 3; k++) send(k + 4, 3, prq_va(3, round * 3 + k), ALB_ACC_READ);
      prq_wait_stalls(prq_n_stalls + 3, "stalls after reset");
      prq_serve_all(PRQ_ACT_FIX, "fix");
      prq_wait_idle("after reset");
      prq_check_flags("after reset");
    end
    prq_finish("prq_reset");
  endtask

  // Random traffic over contexts with and without STALL, served at random
  task automatic t_prq_random();
    int unsigned id;
    int unsigned k;
    int unsigned rounds;
    longint unsigned line;
    prq_bring_up(3 + prq_draw(4), PRQ_ACT_RANDOM);
    rounds = knob("ROUNDS", 6);
    prq_refuse_ok = 1;
    prq_ovf_strict = 0;
    prq_verbose = knob("PRQV", 0) != 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      prq_set_limit(4 + prq_draw(40));
      for (int unsigned n = 0; n < 60; n++) begin
        id = prq_draw(5);
        k = prq_draw(PRQ_PAGES);
        send(prq_draw(ALB_NCLI), id, prq_va(id, k), prq_draw(4));
        if (prq_draw(8) == 0) repeat (prq_draw(3)) prq_step();
      end
      // Now and then a record write error at the tail, or the ring disabled for a while
      if (knob("PRQERR", 1) != 0 && prq_draw(3) == 0) begin
        line = (prq_base + 32 * 64'(prq_tail_exp)) >> 6;
        u_mem.write_error[line] = 1;
        repeat (10) prq_step();
        u_mem.write_error.delete(line);
      end
      if (knob("PRQDIS", 1) != 0 && prq_draw(3) == 0) begin
        prq_enable(0);
        wait_cycles(prq_draw(300));
        prq_enable(1);
      end

      // Unmap some fixed pages again, so that faults keep coming
      for (int unsigned n = 0; n < 8; n++) begin
        id = prq_draw(4);
        k = prq_draw(PRQ_K_RO);
        if (!prq_fix_slot.exists(prq_fix_key(id, prq_va(id, k)))) begin
          prq_fix_slot[prq_fix_key(id, prq_va(id, k))] = s1_slot(cctx[id], prq_va(id, k), 0);
          prq_fix_pte[prq_fix_key(id, prq_va(id, k))] = make_pte(prq_ppn(id, k), PTE_V | PTE_RWX | PTE_AD);
          u_snp.rewrite(s1_slot(cctx[id], prq_va(id, k), 0), make_pte(prq_ppn(id, k), PTE_RWX | PTE_AD));
        end
      end
      prq_wait_idle("random round", 200000);
      fq_drain("random round", 1, 20000);
      prq_check_flags("random round");
    end
    prq_finish("prq_random");
  endtask

  // Start each test from an initial block of its own, as the other groups do
  initial begin : run_prq_retry
    wait (test_go);
    if (test_name == "prq_retry") begin
      test_found = 1'b1;
      t_prq_retry();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_abort
    wait (test_go);
    if (test_name == "prq_abort") begin
      test_found = 1'b1;
      t_prq_abort();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_term
    wait (test_go);
    if (test_name == "prq_term") begin
      test_found = 1'b1;
      t_prq_term();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_stale_tag
    wait (test_go);
    if (test_name == "prq_stale_tag") begin
      test_found = 1'b1;
      t_prq_stale_tag();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_ring_full
    wait (test_go);
    if (test_name == "prq_ring_full") begin
      test_found = 1'b1;
      t_prq_ring_full();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_queue_full
    wait (test_go);
    if (test_name == "prq_queue_full") begin
      test_found = 1'b1;
      t_prq_queue_full();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_limit
    wait (test_go);
    if (test_name == "prq_limit") begin
      test_found = 1'b1;
      t_prq_limit();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_rec_error
    wait (test_go);
    if (test_name == "prq_rec_error") begin
      test_found = 1'b1;
      t_prq_rec_error();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_rec_error_inval
    wait (test_go);
    if (test_name == "prq_rec_error_inval") begin
      test_found = 1'b1;
      t_prq_rec_error_inval();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_ring_disable
    wait (test_go);
    if (test_name == "prq_ring_disable") begin
      test_found = 1'b1;
      t_prq_ring_disable();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_join_mixed
    wait (test_go);
    if (test_name == "prq_join_mixed") begin
      test_found = 1'b1;
      t_prq_join_mixed();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_refault
    wait (test_go);
    if (test_name == "prq_refault") begin
      test_found = 1'b1;
      t_prq_refault();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_sync
    wait (test_go);
    if (test_name == "prq_sync") begin
      test_found = 1'b1;
      t_prq_sync();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_no_credit
    wait (test_go);
    if (test_name == "prq_no_credit") begin
      test_found = 1'b1;
      t_prq_no_credit();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_ctrl_en
    wait (test_go);
    if (test_name == "prq_ctrl_en") begin
      test_found = 1'b1;
      t_prq_ctrl_en();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_reset
    wait (test_go);
    if (test_name == "prq_reset") begin
      test_found = 1'b1;
      t_prq_reset();
      test_done = 1'b1;
    end
  end

  initial begin : run_prq_random
    wait (test_go);
    if (test_name == "prq_random") begin
      test_found = 1'b1;
      t_prq_random();
      test_done = 1'b1;
    end
  end
