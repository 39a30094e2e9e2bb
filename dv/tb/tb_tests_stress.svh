// Random top-level stress test

  // Classes of the words that the rewriting agent changes
  localparam int unsigned ST_LEAF = 0;
  localparam int unsigned ST_PTR = 1;
  localparam int unsigned ST_S2TBL = 2;
  localparam int unsigned ST_HLO = 3;
  localparam int unsigned ST_HHI = 4;
  localparam int unsigned ST_CTX0 = 5;
  localparam int unsigned ST_CTX1 = 6;
  localparam int unsigned ST_CTX2 = 7;
  localparam int unsigned ST_CLASSES = 8;

  typedef struct {
    longint unsigned addr;
    int unsigned cls;
    longint unsigned good;
    longint unsigned orig;
    longint unsigned twin;
    bit has_twin;
    bit broken;
  } st_target_t;

  st_target_t st_tgt[$];
  int unsigned st_tgt_index[longint unsigned];
  int unsigned st_broken_q[$];
  longint unsigned st_line_last[longint unsigned];

  // Pages of the requests: a base VA and the mask of the offsets drawn inside it
  int unsigned st_pool_ctx[$];
  longint unsigned st_pool_va[$];
  longint unsigned st_pool_mask[$];
  ctx_t st_ctx[int unsigned];

  bit st_done;
  bit st_trace;
  bit st_keep_writable;
  int unsigned st_rewrites[ST_CLASSES];
  int unsigned st_restores;
  int unsigned st_skipped;
  int unsigned st_invals[5];
  int unsigned st_syncs;
  int unsigned st_dups;
  int unsigned st_holds;

  // Knobs added after the first seeds were listed. They draw from a stream of their own, so that
  // with +NEW=0 a listed seed builds and runs exactly as it did before them.
  longint unsigned st_rng;
  bit st_ctx_rw;
  bit st_chain_rw;
  bit st_fq;
  bit st_wide_va;
  int unsigned st_bad_ctx_pct;
  longint unsigned st_ctx_rng;

  // Stream of the context IDs, apart so that the other draws of a seed stay as they were
  function automatic int unsigned st_draw_ctx(int unsigned n);
    if (n == 0) return 0;
    st_ctx_rng = xs_step(st_ctx_rng);
    return int'(st_ctx_rng % n);
  endfunction
  int unsigned st_ctx_inval_pct;
  int unsigned st_ctx_dirty[$];
  int unsigned st_ctx_invals;
  int unsigned st_chain_breaks;

  function automatic int unsigned st_draw(int unsigned n);
    if (n == 0) return 0;
    st_rng = xs_step(st_rng);
    return int'(st_rng % n);
  endfunction

  function automatic string st_class_name(int unsigned cls);
    case (cls)
      ST_LEAF: return "leaf";
      ST_PTR: return "pointer";
      ST_S2TBL: return "s2 table leaf";
      ST_HLO: return "hashed entry";
      ST_HHI: return "hashed tag";
      ST_CTX0: return "context word 0";
      ST_CTX1: return "context word 1";
      default: return "context word 2";
    endcase
  endfunction

  // Note a word that the agent may change, with the word that it holds now
  function automatic void st_target(longint unsigned addr, int unsigned cls);
    st_target_t t;
    if (st_tgt_index.exists(addr)) return;
    t = '{default: 0};
    t.addr = addr;
    t.cls = cls;
    t.good = mem_read(addr);
    t.orig = t.good;
    st_tgt_index[addr] = st_tgt.size();
    st_tgt.push_back(t);
  endfunction

  // Copy of the table that a pointer names, so that the pointer can be switched between the two.
  // Leaves of a host table get other PPNs in the copy. A guest table is copied as it is.
  function automatic void st_twin(longint unsigned addr, ctx_t c, bit guest);
    longint unsigned word;
    longint unsigned from;
    longint unsigned to;
    longint unsigned flip;
    longint unsigned entry;
    int unsigned k;
    word = mem_read(addr);
    if (!word[0] || word[3:1] != 0 || !st_tgt_index.exists(addr)) return;
    from = ((word >> 10) & 64'hFFF_FFFF_FFFF) << 12;
    if (guest) begin
      use_ctx(c);
      to = alloc_guest_table();
      from += GUEST_OFFSET;
    end else begin
      to = alloc_pages(1, 1);
    end
    flip = guest ? 0 : 64'(1 + brand(255)) << 37;
    for (int i = 0; i < 512; i++) begin
      entry = mem_read(from + 8 * 64'(i));
      if (entry[0] && entry[3:1] != 0) entry ^= flip;
      mem_write((guest ? to + GUEST_OFFSET : to) + 8 * 64'(i), entry);
    end
    k = st_tgt_index[addr];
    st_tgt[k].twin = (word & ~(64'hFFF_FFFF_FFFF << 10)) | ((to >> 12) << 10);
    st_tgt[k].has_twin = 1;
  endfunction

  function automatic void st_pool_add(int unsigned id, longint unsigned va, longint unsigned mask);
    st_pool_ctx.push_back(id);
    st_pool_va.push_back(va);
    st_pool_mask.push_back(mask);
  endfunction

  function automatic bit [7:0] st_flags(bit umode);
    bit [7:0] f;
    int unsigned k;
    f = PTE_V | PTE_AD;
    k = brand(100);
    if (k < 55) f |= PTE_RWX;
    else if (k < 70) f |= PTE_R | PTE_X;
    else if (k < 85) f |= PTE_R | PTE_W;
    else if (k < 95) f |= PTE_R;
    else f |= PTE_X;
    if (umode ^ (brand(100) < 2)) f |= PTE_U;
    if (brand(2)) f |= PTE_G;
    if (brand(100) < 25) f &= ~PTE_D;
    if (brand(100) < 12) f &= ~PTE_A;
    if (brand(100) < 2) f &= ~PTE_V;
    return f;
  endfunction

  function automatic bit [7:0] st_s2_flags();
    bit [7:0] f;
    f = PTE_V | PTE_RWX | PTE_U | PTE_AD;
    if (brand(100) < 15) f &= ~PTE_D;
    if (brand(100) < 10) f &= ~PTE_A;
    if (brand(100) < 2) f &= ~PTE_W;
    if (brand(100) < 2) f &= ~PTE_U;
    return f;
  endfunction

  // Context flags: each stage's A/D update on or off, and the privilege
  function automatic ctx_t st_flags_ctx(int unsigned id, ctx_t c);
    c.s1adue = brand(100) < 70;
    c.s2adue = brand(100) < 70;
    c.umode = brand(2);
    write_ctx(id, c);
    return c;
  endfunction

  // Radix context, single stage or over a second stage, with a bare first stage too
  task automatic st_radix_ctx(int unsigned id, int unsigned s1mode, int unsigned s2mode, int unsigned pages);
    ctx_t c;
    int unsigned size;
    int unsigned s2size;
    int unsigned level;
    int unsigned top;
    int unsigned ptr_level;
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned req_va;
    longint unsigned req_gpa;
    longint unsigned guest_before;
    longint unsigned slot512;
    longint unsigned mask;
    longint unsigned pick;
    bit [7:0] f1;
    guest_before = next_guest;
    c = nested_ctx(id, s1mode, s2mode, 0, 0);
    c = st_flags_ctx(id, c);
    nctx[id] = c;
    st_ctx[id] = c;
    slot512 = 1;
    for (int unsigned p = 0; p < pages; p++) begin
      // Page size, with Svnapot and every superpage of the mode
      if (s1mode == ALB_S1_BARE) size = ALB_SIZE_4K;
      else if (brand(100) < 12 && s1mode != ALB_S1_SV39) size = ALB_SIZE_512G;
      else size = brand(4);
      f1 = st_flags(c.umode);
      mask = (64'h1 << shift_of(size)) - 1;
      if (s2mode == ALB_S2_BARE) begin
        if (size == ALB_SIZE_512G) begin
          va = canon(slot512 << 39, s1mode);
          slot512++;
        end else begin
          va = canon((64'(p + 1) << 30) | (brand64() & 64'h3FFF_FFFF & ~mask), s1mode);
        end
        map_page(c, va, size, rand_ppn(size), f1);
        level = level_of_size(size);
        pick = size == ALB_SIZE_64K ? va | (64'(brand(16)) << 12) : va;
        st_target(s1_slot(c, pick, int'(level)), ST_LEAF);
        top = top_level(s1mode);
        if (level < top) begin
          ptr_level = level + 1 + brand(top - level);
          st_target(s1_slot(c, va, int'(ptr_level)), ST_PTR);
          if (ptr_level == level + 1 && brand(2)) st_twin(s1_slot(c, va, int'(ptr_level)), c, 0);
        end
        st_pool_add(id, va, mask);
      end else begin
        s2size = brand(s2_top_size(s2mode) == ALB_SIZE_1G ? 4 : 5);
        gpa = alloc_gpa(id, size, s2size == ALB_SIZE_512G);
        if (gpa + (64'h1 << shift_of(size)) > (64'h1 << gpa_width(s2mode))) continue;
        va = s1mode == ALB_S1_BARE ? gpa : canon(64'(p + 1) << (size == ALB_SIZE_512G ? 39 : 30), s1mode);
        if (s1mode != ALB_S1_BARE) begin
          s1_leaf(c, va, size, (gpa >> 12) | (size == ALB_SIZE_64K ? 64'h8 : 64'h0), f1);
          level = level_of_size(size);
          st_target(s1_slot(c, va, int'(level)), ST_LEAF);
          top = top_level(s1mode);
          if (level < top) begin
            ptr_level = level + 1 + brand(top - level);
            st_target(s1_slot(c, va, int'(ptr_level)), ST_PTR);
            if (ptr_level == level + 1 && brand(3) == 0) st_twin(s1_slot(c, va, int'(ptr_level)), c, 1);
          end
        end

        // Back a few 4 KiB pages of the page in the second stage
        for (int q = 0; q < 2 + int'(brand(2)); q++) begin
          req_va = va | (q == 0 ? 64'h0 : brand64() & mask & ~64'hFFF);
          req_gpa = s1mode == ALB_S1_BARE ? req_va : (page_ppn(gpa >> 12, size, req_va) << 12);
          if (mem_read(s2_slot(c, req_gpa, int'(level_of_size(s2size)))) == 0)
            s2_leaf(c, req_gpa, s2size, rand_ppn(s2size), st_s2_flags());
          st_target(s2_slot(c, req_gpa, int'(level_of_size(s2size))), ST_LEAF);
          top = top_level(s2mode);
          if (level_of_size(s2size) < top && brand(3) == 0)
            st_target(s2_slot(c, req_gpa, int'(level_of_size(s2size)) + 1 + int'(brand(top - level_of_size(s2size)))),
                      ST_PTR);
          st_pool_add(id, req_va, 64'h0);
        end
      end
    end

    // Second-stage leaves of the guest table pages
    if (s2mode != ALB_S2_BARE)
      for (longint unsigned g = guest_before; g < next_guest; g += 4096)
        if (mem_read(s2_slot(c, g, 0)) != 0) st_target(s2_slot(c, g, 0), ST_S2TBL);
    st_target(CTX_TABLE_BASE + 64 * 64'(id), ST_CTX0);
    st_target(CTX_TABLE_BASE + 64 * 64'(id) + 8, ST_CTX1);
  endtask

  // Hashed context, over a second stage or not, with chains from small bucket arrays
  task automatic st_hashed_ctx(int unsigned id, int unsigned s2mode, int unsigned pages);
    ctx_t c;
    int unsigned size;
    int unsigned sizes[$];
    int unsigned hlog2;
    bit [14:0] horder;
    longint unsigned overflow;
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned ppn;
    longint unsigned entry;
    longint unsigned bucket;
    int unsigned bucket_pages;
    bit [7:0] f1;
    sizes = '{ALB_SIZE_4K, ALB_SIZE_64K, ALB_SIZE_2M};
    for (int k = 2; k > 0; k--) begin
      int unsigned j;
      int unsigned keep;
      j = brand(k + 1);
      keep = sizes[k];
      sizes[k] = sizes[j];
      sizes[j] = keep;
    end
    if (brand(3) == 0) sizes.push_back(ALB_SIZE_1G);
    horder = '0;
    foreach (sizes[k]) horder[3*k+:3] = 3'(sizes[k]);
    hlog2 = 1 + brand(3);
    c = nested_hashed_ctx(id, s2mode, hlog2, 6 + brand(3), sizes.size(), horder, 0, 0);
    c = st_flags_ctx(id, c);
    nctx[id] = c;
    st_ctx[id] = c;
    overflow = 64'h1 << hlog2;
    for (int unsigned p = 0; p < pages; p++) begin
      size = sizes[brand(sizes.size())];
      va = (brand64() & 64'h00FF_FFFF_FFFF_F000) & ~((64'h1 << shift_of(size)) - 1);
      if (s2mode != ALB_S2_BARE) begin
        gpa = alloc_gpa(id, size, 0);
        ppn = gpa >> 12;
        s2_leaf(c, gpa, size, rand_ppn(size), st_s2_flags());
        st_target(s2_slot(c, gpa, int'(level_of_size(size))), ST_LEAF);
      end else begin
        ppn = rand_ppn(size == ALB_SIZE_64K ? ALB_SIZE_4K : size) & (size == ALB_SIZE_64K ? ~64'hF : ~64'h0);
      end
      f1 = st_flags(c.umode);
      overflow = hinsert(c, id, va, size, ppn, f1, overflow);
      entry = hentry_addr(c, id, va, size);
      if (entry == 0) continue;
      st_target(entry, ST_HLO);
      st_target(entry + 8, ST_HHI);
      bucket = entry & ~64'h3F;
      if (mem_read(bucket + 48) >> 63) st_target(bucket + 48, ST_HLO);
      if (st_chain_rw && mem_read(bucket + 48) >> 63) st_target(bucket, ST_HLO);
      st_pool_add(id, va, (64'h1 << shift_of(size)) - 1);
    end
    if (s2mode != ALB_S2_BARE) begin
      bucket_pages = int'((((64'h1 << hlog2) + 64) * 64 + 4095) / 4096);
      for (int unsigned p = 0; p < bucket_pages; p++) st_target(s2_slot(c, (c.hbase + p) << 12, 0), ST_S2TBL);
    end
    st_target(CTX_TABLE_BASE + 64 * 64'(id), ST_CTX0);
    st_target(CTX_TABLE_BASE + 64 * 64'(id) + 8, ST_CTX1);
  endtask

  // ---------------------------------------------------------------------------
  // Agents of the run

  // Queue one rewrite through the snooping agent
  function automatic void st_write(int unsigned k, longint unsigned data, string what);
    longint unsigned addr;
    addr = st_tgt[k].addr;
    st_line_last[addr >> 6] = cycle_now;
    if (st_trace)
      $display("[%0d] stress: %s %s at %h: %h to %h", cycle_now, what, st_class_name(st_tgt[k].cls), addr,
               mem_read(addr), data);
    agent_write(addr, data);
  endfunction

  function automatic bit st_line_free(longint unsigned addr, int unsigned line_gap);
    longint unsigned line;
    line = addr >> 6;
    return !st_line_last.exists(line) || cycle_now - st_line_last[line] >= 64'(line_gap);
  endfunction

  // Change one word: a lasting change of its value, or a broken word put back by a later pick
  function automatic void st_change(int unsigned k);
    longint unsigned good;
    longint unsigned bad;
    bit breaks;
    good = st_tgt[k].good;
    bad = good;
    breaks = 0;
    case (st_tgt[k].cls)
      ST_LEAF: begin
        case (brand(8))
          0: bad = good & ~64'h1;
          // PPN bits 34:27, which keep every page size aligned
          1: bad = good ^ (64'(1 + brand(255)) << 37);
          2: bad = good ^ 64'(PTE_X);
          3: bad = good ^ 64'(PTE_W);
          4: good &= ~64'(PTE_AD);
          5: good &= ~64'(PTE_D);
          6: good |= 64'(PTE_AD);
          default: good = st_tgt[k].orig;
        endcase
        breaks = bad != st_tgt[k].good;
      end
      ST_PTR: begin
        if (st_tgt[k].has_twin && brand(2)) begin
          good = good == st_tgt[k].twin ? st_tgt[k].orig : st_tgt[k].twin;
        end else begin
          bad = brand(2) ? good & ~64'h1 : good | 64'(PTE_A);
          breaks = 1;
        end
      end
      // With +GTW the guest table and bucket pages keep W and D, so that no first-stage update faults
      ST_S2TBL: begin
        case (brand(6))
          0: begin
            bad = good & ~64'h1;
            breaks = 1;
          end
          1: begin
            bad = st_keep_writable ? good : good & ~64'(PTE_W);
            breaks = 1;
          end
          2: begin
            bad = good & ~64'(PTE_A);
            breaks = 1;
          end
          3: if (!st_keep_writable) good &= ~64'(PTE_D);
          4: good |= 64'(PTE_AD);
          default: good = st_tgt[k].orig;
        endcase
      end
      ST_HLO: begin
        // Entry 0 carries the low byte of the next bucket's index, which is sent elsewhere for a
        // while, so that the chain may loop, run over its bound or leave the bucket pages
        if (st_chain_rw && st_tgt[k].addr[5:4] == 2'd0 && st_draw(3) == 0) begin
          bad = good ^ (64'(1 + st_draw(255)) << 56);
          breaks = 1;
          st_chain_breaks++;
        end else if (st_tgt[k].addr[5:4] == 2'd3 && good[63] && brand(3) == 0) begin
          // Entry 3 carries the chain's valid bit, which is cut and later put back
          bad = good & ~(64'h1 << 63);
          breaks = 1;
        end else begin
          case (brand(7))
            0: bad = good & ~64'h1;
            1: bad = good ^ (64'(1 + brand(255)) << 39);
            2: bad = good ^ 64'(PTE_X);
            3: good &= ~64'(PTE_AD);
            4: good &= ~64'(PTE_D);
            5: good |= 64'(PTE_AD);
            default: good = st_tgt[k].orig;
          endcase
          breaks = bad != st_tgt[k].good;
        end
      end
      ST_HHI: begin
        bad = brand(2) ? good ^ (64'h1 << 16) : good ^ 64'h1;
        breaks = 1;
      end
      // Context fields are changed for a while and put back, and a root is switched to its copy
      ST_CTX0: begin
        if (st_ctx_rw && st_draw(2)) begin
          case (st_draw(4))
            0: bad = good & ~64'h1;
            1: bad = (good & ~64'hE) | (64'(5 + st_draw(3)) << ALB_CTX_S1MODE_LO);
            default:
              if (st_tgt[k].has_twin) good = good == st_tgt[k].twin ? st_tgt[k].orig : st_tgt[k].twin;
              else bad = good & ~64'h1;
          endcase
          breaks = bad != st_tgt[k].good;
          st_ctx_dirty.push_back(int'((st_tgt[k].addr - CTX_TABLE_BASE) >> 6));
        end else begin
          bad = good ^ (64'h1 << (brand(2) ? ALB_CTX_S1ADUE : ALB_CTX_S2ADUE));
          breaks = 1;
        end
      end
      ST_CTX1: begin
        if (st_ctx_rw && st_draw(2)) begin
          if (st_tgt[k].has_twin && st_draw(2)) good = good == st_tgt[k].twin ? st_tgt[k].orig : st_tgt[k].twin;
          else bad = good | (64'h1 << (ALB_CTX_RSVD0 - 64));
          breaks = bad != st_tgt[k].good;
          st_ctx_dirty.push_back(int'((st_tgt[k].addr - CTX_TABLE_BASE) >> 6));
        end else begin
          bad = good ^ (64'h1 << (ALB_CTX_UMODE - 64));
          breaks = 1;
        end
      end
      // Hashed bound and probe count: a short bound gives chain faults, and 0 a context fault
      default: begin
        case (st_draw(4))
          0: bad = (good & ~(64'hF << ALB_CTX_HBOUND_LO)) | (64'(1 + st_draw(2)) << ALB_CTX_HBOUND_LO);
          1: bad = good & ~(64'hF << ALB_CTX_HBOUND_LO);
          2: bad = (good & ~(64'h7 << ALB_CTX_HNPROBE_LO)) | (64'h1 << ALB_CTX_HNPROBE_LO);
          default: bad = (good & ~(64'h7 << ALB_CTX_HNPROBE_LO)) | (64'(6 + st_draw(2)) << ALB_CTX_HNPROBE_LO);
        endcase
        breaks = bad != good;
        st_ctx_dirty.push_back(int'((st_tgt[k].addr - CTX_TABLE_BASE) >> 6));
      end
    endcase
    st_rewrites[st_tgt[k].cls]++;
    if (breaks) begin
      st_tgt[k].broken = 1;
      st_broken_q.push_back(k);
      st_write(k, bad, "break");
    end else begin
      st_tgt[k].good = good;
      st_write(k, good, "change");
    end
  endfunction

  // Rewrites at random times, never two to one line closer than line_gap cycles. Broken words are
  // put back first while more than a tenth of the words are broken.
  task automatic st_rewriter(int unsigned gap_max, int unsigned line_gap);
    int unsigned k;
    int free_at;
    bit found;
    while (!st_done) begin
      wait_cycles(1 + brand(gap_max));
      while (u_snp.pending.size() > 4 && !st_done) @(posedge clk);
      if (st_done) break;
      free_at = -1;
      foreach (st_broken_q[b])
        if (free_at < 0 && st_line_free(st_tgt[st_broken_q[b]].addr, line_gap)) free_at = b;
      if (free_at >= 0 && (brand(2) == 0 || st_broken_q.size() > st_tgt.size() / 10)) begin
        k = st_broken_q[free_at];
        st_broken_q.delete(free_at);
        st_tgt[k].broken = 0;
        st_restores++;
        st_write(k, st_tgt[k].good, "restore");
        continue;
      end
      if (st_broken_q.size() > st_tgt.size() / 10) begin
        st_skipped++;
        continue;
      end
      found = 0;
      for (int tries = 0; tries < 8 && !found; tries++) begin
        k = brand(st_tgt.size());
        found = !st_tgt[k].broken && st_line_free(st_tgt[k].addr, line_gap);
      end
      if (found) st_change(k);
      else st_skipped++;
    end
  endtask

  // One request over the pool, or a few unmapped and non-canonical ones
  function automatic req_t st_request();
    req_t r;
    int unsigned k;
    int unsigned mode;
    r = '{default: 0};
    k = brand(st_pool_va.size());
    r.ctxid = 16'(st_pool_ctx[k]);
    mode = brand(100);
    r.acc = 2'(mode < 50 ? ALB_ACC_READ : mode < 78 ? ALB_ACC_WRITE : mode < 97 ? ALB_ACC_EXEC : 3);
    r.va = st_pool_va[k] | (brand64() & st_pool_mask[k]) | (brand64() & 64'hFFF);
    if (brand(100) < 3) begin
      mode = st_ctx[st_pool_ctx[k]].s1mode;
      r.va = mode >= ALB_S1_SV39 && mode <= ALB_S1_SV57 ? canon(brand64(), mode) : brand64() & 64'h00FF_FFFF_FFFF_FFFF;
      if (brand(100) < 20) r.va = brand64();
      // Keep VA bits 63:59 clear under a bare first stage, where they make a GPA too wide even for Sv57x4
      if (!st_wide_va && mode == ALB_S1_BARE) r.va &= 64'h07FF_FFFF_FFFF_FFFF;
    end
    // Context IDs of entries with V clear, and beyond CTX_NUM
    if (st_bad_ctx_pct != 0 && st_draw_ctx(100) < st_bad_ctx_pct)
      r.ctxid = 16'(9 + st_draw_ctx(st_draw_ctx(2) ? 55 : 300));
    return r;
  endfunction

  // Requests from every client, with copies of one page from other clients and other access types
  task automatic st_traffic(int unsigned count, int unsigned dup_pct);
    int unsigned sent;
    int unsigned copies;
    int unsigned other;
    req_t r;
    req_t d;
    sent = 0;
    while (sent < count || u_cli.pending_requests() != 0) begin
      for (int i = 0; i < ALB_NCLI && sent < count; i++) begin
        if (u_cli.queue[i].size() < 3) begin
          r = st_request();
          u_cli.push(i, r);
          sent++;
          if (brand(100) < dup_pct) begin
            copies = 1 + brand(3);
            for (int c = 0; c < int'(copies); c++) begin
              other = brand(ALB_NCLI);
              d = r;
              d.acc = 2'(brand(4));
              d.va = (r.va & ~64'hFFF) | (brand64() & 64'hFFF);
              u_cli.push(other, d);
              st_dups++;
            end
          end
          if (sent % 1000 == 0) $display("[%0d] stress: %0d of %0d requests queued", cycle_now, sent, count);
        end
      end
      @(posedge clk);
    end
  endtask

  // Response credits held back by a few clients at a time
  task automatic st_credit_stalls(int unsigned hold_max);
    int unsigned i;
    while (!st_done) begin
      wait_cycles(100 + brand(1500));
      if (st_done || hold_max == 0) break;
      i = brand(ALB_NCLI);
      u_cli.hold[i] = 1;
      st_holds++;
      fork
        begin
          int unsigned client;
          client = i;
          wait_cycles(50 + brand(hold_max));
          u_cli.hold[client] = 0;
        end
      join_none
    end
  endtask

  // INVALs of every scope and SYNCs from the ring, published at random times
  task automatic st_commands(int unsigned gap_max, int unsigned sync_pct);
    int unsigned scope;
    int unsigned id;
    int unsigned k;
    int unsigned pick;
    int unsigned used;
    longint unsigned va;
    ctx_t c;
    int unsigned ids[$];
    foreach (st_ctx[i]) ids.push_back(i);
    while (!st_done) begin
      wait_cycles(brand(gap_max));
      if (st_done) break;
      // Read the fault records written so far, on the one thread that drives the APB port
      if (fq_active) fq_consume();
      used = (ring_tail_sw - ring_head_seen) & ring_mask();
      if (used > 40) begin
        cmd_wait("stress commands", 400000);
        continue;
      end
      // INVAL by context of the contexts whose entries were rewritten
      while (st_ctx_dirty.size() != 0 && used < 48) begin
        id = st_ctx_dirty.pop_front();
        if (st_draw(100) >= st_ctx_inval_pct) continue;
        c = st_ctx[id];
        cmd_inval(ALB_SCOPE_CTX, id, c.asid, c.s2mode != ALB_S2_BARE ? c.vmid : 0, 0);
        st_invals[ALB_SCOPE_CTX]++;
        st_ctx_invals++;
        used++;
      end
      for (int n = 0; n < 1 + int'(brand(4)); n++) begin
        k = brand(100);
        scope = k < 35 ? ALB_SCOPE_VA : k < 55 ? ALB_SCOPE_ASID : k < 70 ? ALB_SCOPE_VMID : k < 92 ? ALB_SCOPE_CTX :
            ALB_SCOPE_ALL;
        id = ids[brand(ids.size())];
        c = st_ctx[id];
        va = brand64();
        if (scope == ALB_SCOPE_VA) begin
          // A VA of one of the context's pages, most of the time
          for (int tries = 0; tries < 16; tries++) begin
            pick = brand(st_pool_va.size());
            if (st_pool_ctx[pick] == id) begin
              va = st_pool_va[pick] | (brand64() & st_pool_mask[pick]);
              break;
            end
          end
        end
        cmd_inval(scope, id, c.asid, c.s2mode != ALB_S2_BARE ? c.vmid : 0, va);
        st_invals[scope]++;
      end
      if (brand(100) < sync_pct) begin
        cmd_sync(brand(2), brand(2));
        st_syncs++;
      end
      cmd_publish();
      if (brand(2)) cmd_wait("stress commands", 400000);
    end
    cmd_sync(1, 0);
    st_syncs++;
    cmd_publish();
    cmd_wait("stress final SYNC", 400000);
  endtask

  // Copies of a context's roots, for the switches of its entry. A host first-stage root gets other
  // PPNs in its leaves, a guest one is copied as it is, and so is the 16 KiB second-stage root.
  function automatic void st_root_twins(int unsigned id);
    ctx_t c;
    bit guest;
    longint unsigned from;
    longint unsigned to;
    longint unsigned flip;
    longint unsigned entry;
    longint unsigned addr;
    int unsigned k;
    c = st_ctx[id];
    guest = c.s2mode != ALB_S2_BARE;
    addr = CTX_TABLE_BASE + 64 * 64'(id);
    if (c.s1mode >= ALB_S1_SV39 && c.s1mode <= ALB_S1_SV57 && st_tgt_index.exists(addr)) begin
      if (guest) begin
        use_ctx(c);
        to = alloc_guest_table();
      end else begin
        to = alloc_pages(1, 1);
      end
      from = space_pa(c.s1root << 12, guest);
      flip = guest ? 0 : 64'(1 + st_draw(255)) << 37;
      for (int i = 0; i < 512; i++) begin
        entry = mem_read(from + 8 * 64'(i));
        if (entry[0] && entry[3:1] != 0) entry ^= flip;
        mem_write(space_pa(to, guest) + 8 * 64'(i), entry);
      end
      // The root PPNs fit word 0, so one word switches the root
      if (((to >> 12) >> 26) == (c.s1root >> 26)) begin
        k = st_tgt_index[addr];
        st_tgt[k].twin = (st_tgt[k].orig & ~(64'h3FF_FFFF << ALB_CTX_S1ROOT_LO)) |
            (((to >> 12) & 64'h3FF_FFFF) << ALB_CTX_S1ROOT_LO);
        st_tgt[k].has_twin = 1;
      end
    end
    if (guest && st_tgt_index.exists(addr + 8)) begin
      to = alloc_pages(4, 4);
      for (int i = 0; i < 2048; i++) mem_write(to + 8 * 64'(i), mem_read((c.s2root << 12) + 8 * 64'(i)));
      k = st_tgt_index[addr + 8];
      st_tgt[k].twin = (st_tgt[k].orig & ~(64'hFFF_FFFF_FFFF << (ALB_CTX_S2ROOT_LO - 64))) |
          ((to >> 12) << (ALB_CTX_S2ROOT_LO - 64));
      st_tgt[k].has_twin = 1;
    end
    if (c.s1mode == ALB_S1_HASHED) st_target(addr + 16, ST_CTX2);
  endfunction

  // Print the words of one walk as the image stands now, for a failure's report
  function automatic void st_s2_path(ctx_t c, longint unsigned gpa, string what);
    longint unsigned tbl;
    longint unsigned slot;
    longint unsigned pte;
    int top;
    if (c.s2mode == ALB_S2_BARE) return;
    top = top_level(c.s2mode);
    tbl = c.s2root << 12;
    for (int l = top; l >= 0; l--) begin
      slot = tbl + 8 * table_index(gpa, l, top, 1);
      pte = mem_read(slot);
      $display("stress probe: %s gpa %h s2 level %0d at %h holds %h", what, gpa, l, slot, pte);
      if (!pte[0] || pte[3:1] != 0) return;
      tbl = ((pte >> 10) & 64'hFFF_FFFF_FFFF) << 12;
    end
  endfunction

  function automatic void st_probe(int unsigned id, longint unsigned va);
    ctx_t c;
    longint unsigned tbl;
    longint unsigned slot;
    longint unsigned pte;
    int top;
    c = st_ctx[id];
    if (c.s1mode == ALB_S1_HASHED) begin
      for (int p = 0; p < 2; p++) st_s2_path(c, (c.hbase + 64'(p)) << 12, "bucket page");
      return;
    end
    if (c.s1mode == ALB_S1_BARE) begin
      st_s2_path(c, va & ~64'hFFF, "page");
      return;
    end
    top = top_level(c.s1mode);
    tbl = c.s1root << 12;
    for (int l = top; l >= 0; l--) begin
      slot = tbl + 8 * table_index(va, l, top, 0);
      st_s2_path(c, slot & ~64'hFFF, $sformatf("table of s1 level %0d", l));
      pte = mem_read(space_pa(slot, c.s2mode != 0));
      $display("stress probe: ctx %0d va %h s1 level %0d at %h holds %h", id, va, l, space_pa(slot, c.s2mode != 0), pte);
      if (!pte[0] || pte[3:1] != 0) begin
        st_s2_path(c, page_ppn((pte >> 10) & 64'hFFF_FFFF_FFFF, l == 0 ? (pte[63] ? 1 : 0) : l + 1, va) << 12, "page");
        return;
      end
      tbl = ((pte >> 10) & 64'hFFF_FFFF_FFFF) << 12;
    end
  endfunction

  // Show the requests and responses of the probed page
  bit st_probe_on;
  int unsigned st_probe_ctx;
  longint unsigned st_probe_page;
  bit st_probe_tag[ALB_NCLI][256];

  always @(posedge clk) begin
    if (rst_n && st_probe_on) begin
      for (int i = 0; i < ALB_NCLI; i++) begin
        if (cl_rsp_valid[i] && st_probe_tag[i][cl_rsp_tag[i*ALB_TAG_W+:ALB_TAG_W]]) begin
          st_probe_tag[i][cl_rsp_tag[i*ALB_TAG_W+:ALB_TAG_W]] = 0;
          $display("[%0d] stress probe: client %0d tag %0d answered fault %0d ppn %h size %0d span %0d perm %h", cycle_now, i,
                   cl_rsp_tag[i*ALB_TAG_W+:ALB_TAG_W], cl_rsp_fault[i*ALB_FAULT_W+:ALB_FAULT_W],
                   cl_rsp_ppn[i*ALB_PPN_W+:ALB_PPN_W], cl_rsp_size[i*ALB_SIZE_W+:ALB_SIZE_W],
                   cl_rsp_span[i*ALB_SIZE_W+:ALB_SIZE_W], cl_rsp_perm[i*ALB_PERM_W+:ALB_PERM_W]);
        end
        if (cl_req_valid[i] && cl_req_ready[i] && cl_req_ctxid[i*ALB_CTXID_W+:ALB_CTXID_W] == st_probe_ctx &&
            (cl_req_va[i*ALB_VA_W+:ALB_VA_W] >> 12) == st_probe_page) begin
          st_probe_tag[i][cl_req_tag[i*ALB_TAG_W+:ALB_TAG_W]] = 1;
          $display("[%0d] stress probe: client %0d tag %0d accepted va %h acc %0d", cycle_now, i,
                   cl_req_tag[i*ALB_TAG_W+:ALB_TAG_W], cl_req_va[i*ALB_VA_W+:ALB_VA_W], cl_req_acc[i*ALB_ACC_W+:ALB_ACC_W]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The test

  task automatic t_stress();
    int unsigned pages;
    int unsigned s2pick;
    int unsigned lat;
    bit new_knobs;
    cmd_bring_up(30, 6);
    st_rng = xs_seed(seed, 77);
    st_trace = knob("TRACE", 0) != 0;
    st_keep_writable = knob("GTW", 0) != 0;
    u_cli.quiet = !st_trace;
    watchdog_cycles = 64'(knob("WDOG", 60000));

    // Memory latency, reordering, interleaving and backpressure
    lat = 10 + brand(140);
    mem_setup(lat, 1, brand(2), brand(25));
    u_mem.r_gap_pct = knob("RGAP", brand(20));
    u_mem.sample_at_ar_pct = knob("SAMPLE", brand(60));
    u_mem.amo_latency = knob("AMOLAT", brand(3) == 0 ? 5 + brand(300) : -1);
    u_mem.amo_b_extra = knob("AMOB", brand(4) == 0 ? brand(200) : 0);

    // AXI errors on table reads, context fetches and AtomicCompares, and context and chain rewrites
    new_knobs = knob("NEW", 1) != 0;
    u_mem.read_err_pct = knob("RERR", new_knobs && st_draw(3) == 0 ? 1 + st_draw(3) : 0);
    u_mem.amo_err_pct = knob("AERR", new_knobs && st_draw(3) == 0 ? 5 + st_draw(20) : 0);
    u_mem.decerr_pct = knob("DECERR", st_draw(101));
    u_mem.err_junk = knob("ERRJUNK", st_draw(2)) != 0;
    u_mem.amo_err_word = knob("AERRLINE", 0) == 0;
    st_ctx_rw = knob("CTXRW", new_knobs && st_draw(2) != 0) != 0;
    st_chain_rw = knob("CHAINRW", new_knobs && st_draw(2) != 0) != 0;
    st_ctx_inval_pct = knob("CTXINVAL", 50 + st_draw(51));
    st_fq = knob("FQ", new_knobs && st_draw(2) != 0) != 0;
    u_mem.verbose = knob("MEMTRACE", 0) != 0;
    st_wide_va = knob("WIDEVA", 1) != 0;
    st_ctx_rng = xs_seed(seed, 78);
    st_bad_ctx_pct = knob("BADCTX", new_knobs && st_draw_ctx(3) == 0 ? 1 + st_draw_ctx(3) : 0);

    // Snooping agent
    u_snp.seed = seed;
    u_snp.quiet = !st_trace;
    u_snp.cr_ready_pct = knob("CRRDY", brand(3) == 0 ? 40 + brand(60) : 100);
    u_snp.cr_stall_max = knob("CRSTALL", brand(12));
    u_snp.observe_pct = knob("OBSERVE", brand(5));
    u_snp.stream_pct = knob("STREAM", brand(8));
    u_snp.snoop_always = knob("ALWAYS", brand(8) == 0) != 0;

    // Clients: credits, drain rates, request gaps, limits, weights and slow acks
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", brand(6));
      u_cli.drain_pct[i] = 20 + brand(81);
      u_cli.release_pct[i] = 40 + brand(61);
      u_cli.sd_delay_min[i] = brand(4);
      u_cli.sd_delay_max[i] = brand(4) == 0 ? knob("SDMAX", 200) * 4 : brand(knob("SDMAX", 200));
    end
    u_cli.sd_ready_pct = knob("SDREADY", 30 + brand(70));
    u_cli.sd_stray_pct = knob("STRAY", brand(3));
    // Credit buffers of 1 to 15 slots, which take effect at the reset
    for (int i = 0; i < ALB_NCLI; i++) u_cli.slots[i] = 1 + brand(15);
    reset_block(4);
    configure(64, 1);
    cmdq_setup(6);
    for (int i = 0; i < ALB_NCLI; i++) client_cfg(i, 1 + brand(15), 1 + brand(4));
    // Fault ring of 8 to 256 records, each checked against the model
    if (st_fq) fq_setup(knob("FQLOG2", 3 + st_draw(6)));

    // Contexts of every mode, each stage's A/D update on or off
    pages = knob("PAGES", 10);
    st_radix_ctx(0, ALB_S1_SV39, ALB_S2_BARE, pages);
    st_radix_ctx(1, ALB_S1_SV48, ALB_S2_BARE, pages);
    st_radix_ctx(2, ALB_S1_SV57, ALB_S2_BARE, pages);
    st_radix_ctx(3, ALB_S1_SV39, 1 + brand(3), pages);
    st_radix_ctx(4, ALB_S1_SV48, 1 + brand(3), pages);
    st_radix_ctx(5, ALB_S1_SV57, 1 + brand(3), pages);
    s2pick = 1 + brand(3);
    st_radix_ctx(6, ALB_S1_BARE, s2pick, pages);
    st_hashed_ctx(7, ALB_S2_BARE, pages);
    st_hashed_ctx(8, 1 + brand(3), pages);
    if (st_ctx_rw) foreach (st_ctx[i]) st_root_twins(i);
    foreach (st_ctx[i])
      $display("stress: context %0d s1mode %0d s2mode %0d s1adue %0d s2adue %0d umode %0d", i, st_ctx[i].s1mode,
               st_ctx[i].s2mode, st_ctx[i].s1adue, st_ctx[i].s2adue, st_ctx[i].umode);
    $display("stress: %0d pages, %0d words to rewrite, latency %0d, interleave %0d, backpressure %0d%%, read sampled at AR %0d%%",
             st_pool_va.size(), st_tgt.size(), u_mem.latency, u_mem.interleave, u_mem.ar_stall_pct,
             u_mem.sample_at_ar_pct);
    $display("stress: read errors %0d%%, AtomicCompare errors %0d%% (%s), DECERR %0d%%, junk data %0d, context rewrites %0d, chain rewrites %0d, INVAL after a context rewrite %0d%%, fault ring %0d, bad context IDs %0d%%",
             u_mem.read_err_pct, u_mem.amo_err_pct, u_mem.amo_err_word ? "by word" : "by line", u_mem.decerr_pct,
             u_mem.err_junk, st_ctx_rw, st_chain_rw, st_ctx_inval_pct, st_fq ? 1 << fq_log2 : 0, st_bad_ctx_pct);

    // Show what reads of the pool give before any rewrite
    for (int unsigned id = 0; id < 9; id++) begin
      int unsigned predicted[8];
      int unsigned model_fault;
      longint unsigned model_ppn;
      int unsigned model_size;
      int unsigned model_span;
      int unsigned model_perm;
      predicted = '{default: 0};
      foreach (st_pool_va[q])
        if (st_pool_ctx[q] == id) begin
          void'(alb_model_expect(id, st_pool_va[q], ALB_ACC_READ, cycle_now, model_fault, model_ppn, model_size,
                                 model_span, model_perm));
          predicted[model_fault[2:0]]++;
          if (st_trace && model_fault != 0) $display("stress: ctx %0d va %h read: %s", id, st_pool_va[q], alb_model_last_error());
        end
      $display("stress: context %0d, reads of its pages give %0d translations, %0d page, %0d guest-page, %0d chain faults",
               id, predicted[0], predicted[1], predicted[2], predicted[5]);
    end

    begin
      longint unsigned probe_va;
      if ($value$plusargs("PROBE_VA=%h", probe_va)) begin
        st_probe(knob("PROBE_CTX", 0), probe_va);
        st_probe_ctx = knob("PROBE_CTX", 0);
        st_probe_page = probe_va >> 12;
        st_probe_on = 1;
      end
    end

    // Traffic, rewrites, commands and credit stalls together
    st_done = 0;
    fork
      begin
        st_traffic(knob("N", 1500), knob("DUP", 10));
        st_done = 1;
      end
      st_rewriter(knob("RWGAP", 40), knob("LINEGAP", 400));
      st_commands(knob("CMDGAP", 600), knob("SYNCPCT", 70));
      st_credit_stalls(knob("HOLD", 1500));
    join
    for (int i = 0; i < ALB_NCLI; i++) u_cli.hold[i] = 0;
    wait_idle("stress");
    if (fq_active) fq_drain("stress");
    u_snp.stream_pct = 0;
    u_snp.observe_pct = 0;
    agent_idle("stress");
    agent_report("stress");
    for (int k = 0; k < 7; k++) $display("stress: %0d responses with fault %0d", u_cli.fault_count[k], k);
    for (int k = 0; k < 5; k++) $display("stress: %0d translations of size %0d", u_cli.size_count[k], k);
    for (int k = 0; k < int'(ST_CLASSES); k++) $display("stress: %0d rewrites of class %s", st_rewrites[k], st_class_name(k));
    $display("stress: %0d restores, %0d picks skipped for the line gap, %0d request copies, %0d credit holds",
             st_restores, st_skipped, st_dups, st_holds);
    $display("stress: INVALs by scope VA %0d ASID %0d VMID %0d context %0d all %0d, %0d SYNCs, %0d completed",
             st_invals[0], st_invals[1], st_invals[2], st_invals[3], st_invals[4], st_syncs, syncs_done);
    $display("stress: %0d results dropped by the client TLBs, %0d shootdowns at most open", u_cli.tlb_dropped,
             mon_sd_max_open);
    $display("stress: %0d read errors and %0d AtomicCompare errors sent, %0d INVALs by context after a context rewrite, %0d chain pointers sent elsewhere",
             u_mem.random_read_errors, u_mem.random_amo_errors, st_ctx_invals, st_chain_breaks);
    if (u_cli.total_answered == 0) tb_fail("stress: no response");
  endtask

  initial begin : run_stress
    wait (test_go);
    if (test_name == "stress") begin
      test_found = 1'b1;
      t_stress();
      test_done = 1'b1;
    end
  end
