// Hashed, fault-record and fault-queue burst tests

  // Bucket pages under a second stage, each backed by a host page of its own, scattered
  localparam longint unsigned HS_GPA_BASE = 64'h0000_0000_3000_0000;
  localparam longint unsigned HS_HOST_BASE = 64'h0000_0000_6000_0000;
  longint unsigned hs_next_gpa = HS_GPA_BASE;
  longint unsigned hs_next_host = HS_HOST_BASE;
  longint unsigned hs_host_of[longint unsigned];

  // Fault records that a test derives from the specification, matched by context and VA
  typedef struct {
    bit [15:0] ctxid;
    longint unsigned va;
    int unsigned cause;
    bit s2;
    int unsigned level;
    longint unsigned gpa;
    longint unsigned addr;
    string what;
  } hs_rec_t;

  hs_rec_t hs_recs[$];
  int unsigned hs_s2_modes[$];

  // Second-stage modes of a run: +S2MODE=1 to 3 picks one, 0 runs all three. +S2BARE=1 runs the
  // same walks without a second stage, which checks the tests themselves on single-stage tables.
  function automatic void hs_pick_modes();
    int unsigned only;
    only = knob("S2MODE", 0);
    hs_s2_modes.delete();
    if (knob("S2BARE", 0) != 0) begin
      hs_s2_modes.push_back(ALB_S2_BARE);
      return;
    end
    for (int unsigned m = ALB_S2_SV39X4; m <= ALB_S2_SV57X4; m++)
      if (only == 0 || only == m) hs_s2_modes.push_back(m);
  endfunction

  function automatic int unsigned hs_s2_sizes(int unsigned s2mode);
    return s2mode == ALB_S2_SV39X4 ? 4 : 5;
  endfunction

  function automatic longint unsigned hs_size_mask(int unsigned size);
    return (64'h1 << (shift_of(size) - 12)) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Hashed tables whose bucket pages the second stage maps one by one

  function automatic ctx_t hs_ctx(int unsigned id, int unsigned s2mode, int unsigned hlog2, int unsigned hbound,
                                  int unsigned hnprobe, bit [14:0] horder, bit adue, bit umode,
                                  int unsigned pages = 0);
    ctx_t c;
    longint unsigned host;
    longint unsigned gpage;
    c = ctx_default();
    c.s1mode = ALB_S1_HASHED;
    c.s2mode = 2'(s2mode);
    c.s1adue = adue;
    c.s2adue = adue;
    c.umode = umode;
    c.asid = 16'(id + 1);
    c.vmid = 14'(s2mode != 0 ? id + 1 : 0);
    c.hlog2 = hlog2;
    c.hbound = hbound;
    c.hnprobe = hnprobe;
    c.horder = horder;
    if (pages == 0) pages = int'(((64'h1 << hlog2) + 64) * 64 / 4096) + 1;
    if (s2mode != 0) begin
      c.s2root = alloc_root(1, 0);
      c.hbase = hs_next_gpa >> 12;
      hs_next_gpa += 64'(pages + 1) * 4096;
    end else begin
      c.hbase = next_hash >> 12;
      next_hash += 64'(pages + 1) * 4096;
    end

    // Back each bucket page by its own host page, out of order
    for (int unsigned p = 0; p < pages; p++) begin
      gpage = c.hbase + 64'(p);
      if (s2mode != 0) begin
        host = hs_next_host + 64'(pages - 1 - p) * 8192;
        hs_host_of[gpage] = host >> 12;
        s2_leaf(c, gpage << 12, ALB_SIZE_4K, host >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
      end else begin
        host = gpage << 12;
      end
      for (int unsigned i = 0; i < 512; i++) mem_write(host + 8 * i, 0);
    end
    if (s2mode != 0) hs_next_host += 64'(pages + 1) * 8192;
    write_ctx(id, c);
    nctx[id] = c;
    return c;
  endfunction

  function automatic longint unsigned hs_bucket_gpa(ctx_t c, longint unsigned index);
    return (c.hbase << 12) + 64 * index;
  endfunction

  // Host address of a bucket
  function automatic longint unsigned hs_bucket(ctx_t c, longint unsigned index);
    longint unsigned gpa;
    gpa = hs_bucket_gpa(c, index);
    if (c.s2mode == 0) return gpa;
    if (!hs_host_of.exists(gpa >> 12)) begin
      tb_fail($sformatf("hashed builder: bucket %0d at GPA %h lies outside the table", index, gpa));
      return 0;
    end
    return (hs_host_of[gpa >> 12] << 12) | (gpa & 64'hFFF);
  endfunction

  function automatic longint unsigned hs_next(ctx_t c, longint unsigned index);
    longint unsigned next;
    next = 0;
    for (int e = 0; e < 4; e++) next |= ((mem_read(hs_bucket(c, index) + 16 * e) >> 56) & 8'hFF) << (8 * e);
    return next;
  endfunction

  // Snoop every bucket line of a chain after a backdoor rewrite, because the block may hold them
  task automatic hs_snoop_chain(ctx_t c, longint unsigned index);
    longint unsigned next;
    for (int hop = 0; hop < 64; hop++) begin
      u_snp.snoop(hs_bucket(c, index), 1);
      next = hs_next(c, index);
      if (!next[31]) break;
      index = next & 64'hFF_FFFF;
    end
    while (u_snp.busy() != 0) @(posedge clk);
  endtask

  function automatic void hs_set_next(ctx_t c, longint unsigned index, longint unsigned next);
    longint unsigned addr;
    for (int e = 0; e < 4; e++) begin
      addr = hs_bucket(c, index) + 16 * e;
      mem_write(addr, (mem_read(addr) & 64'h00FF_FFFF_FFFF_FFFF) | (((next >> (8 * e)) & 8'hFF) << 56));
    end
  endfunction

  // Low and high words of an entry, with a NEXT byte of zero
  function automatic longint unsigned hs_low(longint unsigned ppn, int unsigned size, bit [7:0] flags);
    return 64'(flags) | (64'(size) << 8) | ((ppn & 64'hFFF_FFFF_FFFF) << 12);
  endfunction

  function automatic longint unsigned hs_high(int unsigned ctxid, longint unsigned va, int unsigned size);
    return 64'(ctxid & 16'hFFFF) | ((((va & ((64'h1 << 57) - 1)) >> shift_of(size)) & ((64'h1 << 45) - 1)) << 16);
  endfunction

  // Write one entry into a bucket slot, keeping its NEXT byte; returns the entry's host address
  function automatic longint unsigned hs_put(ctx_t c, int unsigned ctxid, longint unsigned index, int e,
                                             longint unsigned va, int unsigned size, longint unsigned ppn,
                                             bit [7:0] flags);
    longint unsigned addr;
    addr = hs_bucket(c, index) + 16 * e;
    mem_write(addr, (mem_read(addr) & 64'hFF00_0000_0000_0000) | hs_low(ppn, size, flags));
    mem_write(addr + 8, hs_high(ctxid, va, size));
    return addr;
  endfunction

  // Place an entry in its bucket or down its chain, growing the chain from overflow
  function automatic longint unsigned hs_insert(ctx_t c, int unsigned ctxid, longint unsigned va, int unsigned size,
                                                longint unsigned ppn, bit [7:0] flags, inout longint unsigned overflow);
    longint unsigned index;
    longint unsigned next;
    index = hash_index(va, size, ctxid, c.hlog2);
    for (int hop = 0; hop < 64; hop++) begin
      for (int e = 0; e < 4; e++)
        if (!mem_read(hs_bucket(c, index) + 16 * e)) return hs_put(c, ctxid, index, e, va, size, ppn, flags);
      next = hs_next(c, index);
      if (next[31]) begin
        index = next & 64'hFF_FFFF;
      end else begin
        hs_set_next(c, index, overflow | (64'h1 << 31));
        index = overflow;
        overflow++;
      end
    end
    tb_fail("hashed builder: chain too long");
    return 0;
  endfunction

  // Guest page of a hashed entry and the second-stage leaf over the VA's page. Returns the entry's PPN
  // and gives the host PPN that the response must carry.
  function automatic longint unsigned hs_guest_page(int unsigned id, longint unsigned va, int unsigned s1size,
                                                    int unsigned s2size, bit [7:0] f2,
                                                    output longint unsigned host_ppn);
    ctx_t c;
    longint unsigned gppn;
    longint unsigned req_gppn;
    longint unsigned hppn;
    c = nctx[id];
    if (c.s2mode == 0) begin
      gppn = rand_ppn(s1size) & ~hs_size_mask(s1size);
      host_ppn = page_ppn(gppn, s1size, va);
      return gppn;
    end
    gppn = alloc_gpa(id, s1size, s2size == ALB_SIZE_512G) >> 12;
    req_gppn = page_ppn(gppn, s1size, va);
    hppn = rand_ppn(s2size);
    s2_leaf(c, req_gppn << 12, s2size, hppn, f2);
    host_ppn = s2_page(c, req_gppn, s2size, hppn);
    return gppn;
  endfunction

  function automatic int unsigned hs_rsp_size(ctx_t c, int unsigned s1size, int unsigned s2size);
    return c.s2mode == 0 ? s1size : min_size(s1size, s2size);
  endfunction

  function automatic int unsigned hs_rand_s2size(ctx_t c);
    if (c.s2mode == 0) return ALB_SIZE_4K;
    return brand(hs_s2_sizes(c.s2mode));
  endfunction

  // Order of five size codes, rotated
  function automatic bit [14:0] hs_rotated(int unsigned rot);
    bit [14:0] order;
    order = 0;
    for (int unsigned k = 0; k < 5; k++) order |= 15'((rot + k) % 5) << (3 * k);
    return order;
  endfunction

  // ---------------------------------------------------------------------------
  // Fault records checked field by field against the specification

  function automatic void hs_expect_record(int unsigned ctxid, longint unsigned va, int unsigned cause, bit s2,
                                           int unsigned level, longint unsigned gpa, longint unsigned addr,
                                           string what);
    hs_rec_t r;
    r.ctxid = 16'(ctxid);
    r.va = va & ~64'hFFF;
    r.cause = cause;
    r.s2 = s2;
    r.level = level;
    r.gpa = gpa;
    r.addr = addr;
    r.what = what;
    hs_recs.push_back(r);
  endfunction

  // Read the ring from slot 0 to FQ_TAIL and match every expected record
  task automatic hs_check_ring(string what);
    bit [31:0] tail;
    longint unsigned word[4];
    longint unsigned slot_addr;
    int matched[$];
    int found;
    int unsigned checked;
    apb_read(ALB_REG_FQ_TAIL, tail);
    for (int k = 0; k < hs_recs.size(); k++) matched.push_back(0);
    checked = 0;
    for (int unsigned s = 0; s < tail; s++) begin
      slot_addr = fq_base + 32 * 64'(s);
      for (int w = 0; w < 4; w++) word[w] = mem_read(slot_addr + 8 * w);
      found = -1;
      foreach (hs_recs[k])
        if (found < 0 && matched[k] == 0 && 64'(hs_recs[k].ctxid) == ((word[0] >> 32) & 64'hFFFF) &&
            hs_recs[k].va == word[1])
          found = k;
      if (found < 0) continue;
      matched[found] = 1;
      checked++;
      if (word[0][3:0] != hs_recs[found].cause || word[0][6] != hs_recs[found].s2 ||
          word[0][14:12] != hs_recs[found].level || word[2] != hs_recs[found].gpa || word[3] != hs_recs[found].addr ||
          word[0][7] != 0 || word[0][15] != 0 || word[0][31:24] != 0 || word[0][63:48] != 0)
        tb_fail($sformatf("%s: %s: record %016h %016h %016h %016h, expected cause %0d S2 %0d level %0d GPA %h ADDR %h",
                          what, hs_recs[found].what, word[0], word[1], word[2], word[3], hs_recs[found].cause,
                          hs_recs[found].s2, hs_recs[found].level, hs_recs[found].gpa, hs_recs[found].addr));
    end
    foreach (hs_recs[k])
      if (!matched[k])
        tb_fail($sformatf("%s: %s: no record for context %0d VA %h in the ring", what, hs_recs[k].what,
                          hs_recs[k].ctxid, hs_recs[k].va));
    $display("[%0d] %s: %0d of %0d records checked against the specification", cycle_now, what, checked,
             hs_recs.size());
    hs_recs.delete();
  endtask

  // Queue a request whose fault the test derives, and its record
  function automatic void hs_fault(int unsigned id, longint unsigned va, int unsigned acc, int unsigned cause,
                                   bit s2, int unsigned level, longint unsigned gpa, longint unsigned addr,
                                   string what);
    nexpect(rr_client(), id, va, acc, cause, 0);
    hs_expect_record(id, va, cause, s2, level, gpa, addr, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Hashed over a second stage: chains up to the bound, bucket pages translated one by one

  task automatic t_hashed_s2_chain();
    ctx_t c;
    int unsigned id;
    longint unsigned index;
    longint unsigned va;
    longint unsigned page_va;
    longint unsigned gppn;
    longint unsigned hppn;
    int unsigned s2size;
    hs_pick_modes();
    mem_setup(100, 1, 0, 0);
    bring_up(128);
    foreach (hs_s2_modes[m]) begin
      for (int unsigned bound = 1; bound <= 8; bound++) begin
        id = hs_s2_modes[m] * 10 + bound;
        // Ten bucket pages: the chain's overflow buckets each lie in a page of its own
        c = hs_ctx(id, hs_s2_modes[m], 3, bound, 1, 15'd0, 0, id % 2, 10);
        va = 64'h0000_0001_2345_6000;
        index = hash_index(va, ALB_SIZE_4K, id, 3);
        $display("[%0d] hashed_s2_chain: second stage %0d, HBOUND %0d, context %0d", cycle_now, hs_s2_modes[m],
                 bound, id);
        for (int hop = 0; hop <= int'(bound); hop++) begin
          page_va = va ^ ((64'(hop) | (64'(hop) << 3)) << 12);
          s2size = hs_rand_s2size(c);
          gppn = hs_guest_page(id, page_va, ALB_SIZE_4K, s2size, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn);
          // A decoy of another context ahead of the page in every bucket
          void'(hs_put(c, id + 1, index, 0, page_va, ALB_SIZE_4K, gppn ^ 64'h1, PTE_V | PTE_RWX | PTE_AD |
                       (c.umode ? PTE_U : 8'h0)));
          void'(hs_put(c, id, index, 3, page_va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD | (c.umode ? PTE_U : 8'h0)));
          if (hop != int'(bound)) begin
            hs_set_next(c, index, (64'(64 * (hop + 1) + hop)) | (64'h1 << 31) | (64'(hop + 1) << 24));
            index = 64 * (hop + 1) + hop;
          end
          if (hash_index(page_va, ALB_SIZE_4K, id, 3) != hash_index(va, ALB_SIZE_4K, id, 3))
            tb_fail($sformatf("hashed_s2_chain: page %h does not hash to the head of the chain", page_va));
          if (hop < int'(bound))
            nexpect(rr_client(), id, page_va | 64'h40, brand(3), 0, hppn, min_size(ALB_SIZE_4K, s2size),
                    ALB_SIZE_4K);
          else nexpect(rr_client(), id, page_va | 64'h40, ALB_ACC_READ, ALB_FAULT_HASH_CHAIN, 0);
        end
        // A miss that reads the whole chain
        nexpect(rr_client(), id, va ^ (64'hB40 << 12), ALB_ACC_READ, ALB_FAULT_HASH_CHAIN, 0);
      end
    end
    wait_idle("hashed_s2_chain");
  endtask

  // Every probe order with the page present at two sizes, and five sizes in rotated orders
  task automatic t_hashed_s2_probe_order();
    ctx_t c;
    int unsigned id;
    longint unsigned va;
    longint unsigned overflow;
    longint unsigned gppn_a;
    longint unsigned gppn_b;
    longint unsigned hppn_a;
    longint unsigned hppn_b;
    longint unsigned gppn[5];
    longint unsigned hppn[5];
    int unsigned s2size_a;
    int unsigned s2size_b;
    int unsigned s2sizes[5];
    bit [14:0] order;
    hs_pick_modes();
    mem_setup(100, 1, knob("INTERLEAVE", 0), 0);
    bring_up(128);
    va = 64'h0000_00A5_5A5A_5000;
    foreach (hs_s2_modes[m]) begin
      id = 32 * m;
      $display("[%0d] hashed_s2_probe_order: second stage %0d", cycle_now, hs_s2_modes[m]);
      for (int unsigned a = 0; a < 5; a++)
        for (int unsigned b = 0; b < 5; b++) begin
          if (a == b) continue;
          order = 15'(a) | (15'(b) << 3);
          c = hs_ctx(id, hs_s2_modes[m], 3, 4, 2, order, 0, 0);
          overflow = 8;
          s2size_a = hs_rand_s2size(c);
          s2size_b = hs_rand_s2size(c);
          gppn_b = hs_guest_page(id, va, b, s2size_b, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn_b);
          gppn_a = hs_guest_page(id, va, a, s2size_a, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn_a);
          void'(hs_insert(c, id, va & ~((64'h1 << shift_of(b)) - 1), b, gppn_b, PTE_V | PTE_R | PTE_W | PTE_AD,
                          overflow));
          void'(hs_insert(c, id, va & ~((64'h1 << shift_of(a)) - 1), a, gppn_a, PTE_V | PTE_R | PTE_X | PTE_AD,
                          overflow));
          nexpect(rr_client(), id, va, ALB_ACC_READ, 0, hppn_a, hs_rsp_size(c, a, s2size_a), a);
          nexpect(rr_client(), id, va, ALB_ACC_WRITE, ALB_FAULT_PAGE, 0);
          id++;
        end
      for (int unsigned rot = 0; rot < 5; rot++) begin
        c = hs_ctx(id, hs_s2_modes[m], 3, 4, 5, hs_rotated(rot), 0, 0);
        overflow = 8;
        for (int unsigned s = 0; s < 5; s++) begin
          s2sizes[s] = hs_rand_s2size(c);
          gppn[s] = hs_guest_page(id, va, s, s2sizes[s], PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn[s]);
          void'(hs_insert(c, id, va & ~((64'h1 << shift_of(s)) - 1), s, gppn[s], PTE_V | PTE_RWX | PTE_AD, overflow));
        end
        nexpect(rr_client(), id, va, ALB_ACC_EXEC, 0, hppn[rot], hs_rsp_size(c, rot, s2sizes[rot]), rot);
        id++;
      end
    end
    wait_idle("hashed_s2_probe_order");
  endtask

  // ---------------------------------------------------------------------------
  // Guest-page faults of hashed walks, with their records

  task automatic t_hashed_s2_faults();
    ctx_t c;
    int unsigned id;
    longint unsigned va;
    longint unsigned index;
    longint unsigned gpa;
    longint unsigned slot;
    longint unsigned gppn;
    longint unsigned hppn;
    longint unsigned overflow;
    longint unsigned wide;
    hs_pick_modes();
    fq_bring_up(8);
    alb_model_set_error_records(1);
    foreach (hs_s2_modes[m]) begin
      $display("[%0d] hashed_s2_faults: second stage %0d", cycle_now, hs_s2_modes[m]);
      id = 10 * hs_s2_modes[m];

      // Bucket page that the second stage maps invalid, without U, without R, and with A clear
      for (int k = 0; k < 4; k++) begin
        c = hs_ctx(id, hs_s2_modes[m], 2, 4, 1, 15'd0, 0, 0);
        va = 64'h0000_0000_0040_0000 + 64'(k) * 64'h1000;
        index = hash_index(va, ALB_SIZE_4K, id, 2);
        gpa = hs_bucket_gpa(c, index);
        slot = s2_slot(c, gpa, 0);
        case (k)
          0: mem_write(slot, 0);
          1: mem_write(slot, make_pte(hs_host_of[gpa >> 12], PTE_V | PTE_R | PTE_W | PTE_AD));
          2: mem_write(slot, make_pte(hs_host_of[gpa >> 12], PTE_V | PTE_X | PTE_U | PTE_AD));
          default: mem_write(slot, make_pte(hs_host_of[gpa >> 12], PTE_V | PTE_R | PTE_W | PTE_U | PTE_D));
        endcase
        gppn = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn);
        void'(hs_put(c, id, index, 0, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD));
        hs_fault(id, va, brand(3), ALB_FAULT_GUEST_PAGE, 1, 0, gpa, slot,
                 $sformatf("bucket page with second-stage leaf %0d", k));
        id++;
      end

      // The second bucket of a chain in a guest page that the second stage leaves unmapped
      c = hs_ctx(id, hs_s2_modes[m], 2, 4, 1, 15'd0, 0, 0, 4);
      va = 64'h0000_0000_0080_0000;
      index = hash_index(va, ALB_SIZE_4K, id, 2);
      for (int e = 0; e < 4; e++)
        void'(hs_put(c, id, index, e, va ^ (64'(e + 1) << 24), ALB_SIZE_4K, 64'h100 + 64'(e), PTE_V | PTE_RWX | PTE_AD));
      hs_set_next(c, index, (64'h1 << 31) | 64'd130);
      gpa = hs_bucket_gpa(c, 130);
      slot = s2_slot(c, gpa, 0);
      mem_write(slot, 0);
      hs_fault(id, va, ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 1, 0, gpa, slot, "second bucket of a chain unmapped");
      id++;
      // Keep each group of faults within the block's queue of record writes
      wait_idle("guest-page faults on bucket fetches");
      fq_drain("guest-page faults on bucket fetches");

      // First-stage faults under the second stage carry no GPA: a hit entry without W for a write,
      // found at its host address, and a miss on every size
      c = hs_ctx(id, hs_s2_modes[m], 2, 4, 2, {9'd0, 3'd2, 3'd0}, 0, 0);
      va = 64'h0000_0000_00A0_0000;
      index = hash_index(va, ALB_SIZE_4K, id, 2);
      gppn = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn);
      void'(hs_put(c, id + 1, index, 0, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD));
      slot = hs_put(c, id, index, 1, va, ALB_SIZE_4K, gppn, PTE_V | PTE_R | PTE_AD);
      hs_fault(id, va, ALB_ACC_WRITE, ALB_FAULT_PAGE, 0, 0, 0, slot, "hit entry without W under a second stage");
      hs_fault(id, va + 64'h1000, ALB_ACC_READ, ALB_FAULT_PAGE, 0, 0, 0, 0, "miss under a second stage");
      id++;

      // A table base too wide for the second stage
      if (hs_s2_modes[m] != ALB_S2_SV57X4) begin
        c = hs_ctx(id, hs_s2_modes[m], 2, 4, 1, 15'd0, 0, 0);
        wide = 64'h1 << (gpa_width(hs_s2_modes[m]) - 12);
        c.hbase = c.hbase | wide;
        write_ctx(id, c);
        nctx[id] = c;
        va = 64'h0000_0000_00C0_0000;
        index = hash_index(va, ALB_SIZE_4K, id, 2);
        hs_fault(id, va, ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 1, 0, (c.hbase << 12) + 64 * index, 0,
                 "bucket GPA too wide");
        id++;
      end
      wait_idle("first-stage faults and a wide table base");
      fq_drain("first-stage faults and a wide table base");

      // Final page: unmapped, W clear for a write, A clear with update off, and a GPA too wide
      c = hs_ctx(id, hs_s2_modes[m], 2, 8, 1, 15'd0, 0, 0);
      overflow = 4;
      for (int k = 0; k < 4; k++) begin
        // A PPN past the second-stage width does not fit the entry under Sv57x4
        if (k == 3 && hs_s2_modes[m] == ALB_S2_SV57X4) continue;
        va = 64'h0000_0000_0100_0000 + 64'(k) * 64'h1000;
        gppn = alloc_gpa(id, ALB_SIZE_4K, 0) >> 12;
        if (k == 3) gppn = 64'h1 << (gpa_width(hs_s2_modes[m]) - 12);
        void'(hs_insert(c, id, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD, overflow));
        slot = 0;
        case (k)
          0: begin
            slot = s2_slot(c, gppn << 12, 0);
            mem_write(slot, 0);
          end
          1: begin
            slot = s2_slot(c, gppn << 12, 0);
            mem_write(slot, make_pte(64'h5_5000, PTE_V | PTE_R | PTE_X | PTE_U | PTE_AD));
          end
          2: begin
            slot = s2_slot(c, gppn << 12, 0);
            mem_write(slot, make_pte(64'h5_5001, PTE_V | PTE_RWX | PTE_U));
          end
          default: ;
        endcase
        hs_fault(id, va | 64'h123, k == 1 ? ALB_ACC_WRITE : ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 1, 0, gppn << 12, slot,
                 $sformatf("final page case %0d", k));
      end
      id++;
      wait_idle("guest-page faults on final pages");
      fq_drain("guest-page faults on final pages");
    end
    wait_idle("hashed_s2_faults");
    fq_drain("hashed_s2_faults");
    hs_check_ring("hashed_s2_faults");
  endtask

  // ---------------------------------------------------------------------------
  // A/D update of hashed entries under a second stage

  task automatic t_hashed_s2_ad();
    ctx_t c;
    int unsigned id;
    longint unsigned va;
    longint unsigned index;
    longint unsigned gpa;
    longint unsigned slot;
    longint unsigned entry;
    longint unsigned gppn;
    longint unsigned hppn;
    longint unsigned final_slot;
    bit [7:0] f1;
    int unsigned acc;
    int unsigned cause;
    longint unsigned entries[$];
    longint unsigned entry_bits[$];
    longint unsigned s2_slots[$];
    hs_pick_modes();
    fq_bring_up(8);
    foreach (hs_s2_modes[m]) begin
      $display("[%0d] hashed_s2_ad: second stage %0d", cycle_now, hs_s2_modes[m]);
      id = 12 * hs_s2_modes[m];
      // Case k: bit 0 selects a write, bit 1 S2ADUE clear, bit 2 the bucket page's W clear, and
      // case 8 and up a final page with A clear
      for (int k = 0; k < 10; k++) begin
        c = hs_ctx(id, hs_s2_modes[m], 2, 4, 1, 15'd0, 1, 0);
        if (k[1]) begin
          c.s2adue = 0;
          write_ctx(id, c);
          nctx[id] = c;
        end
        va = 64'h0000_0000_0200_0000 + 64'(k) * 64'h1000;
        acc = k[0] ? ALB_ACC_WRITE : ALB_ACC_READ;
        index = hash_index(va, ALB_SIZE_4K, id, 2);
        gpa = hs_bucket_gpa(c, index);
        slot = s2_slot(c, gpa, 0);
        // The bucket page's second-stage D is clear, and W too for case bit 2
        if (k < 8)
          mem_write(slot, make_pte(hs_host_of[gpa >> 12], PTE_V | PTE_R | PTE_U | PTE_A | (k[2] ? 8'h0 : PTE_W)));
        gppn = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K,
                             k < 8 ? (PTE_V | PTE_RWX | PTE_U | PTE_A) : (PTE_V | PTE_RWX | PTE_U), hppn);
        final_slot = s2_slot(c, (gppn << 12), 0);
        f1 = k < 8 ? (PTE_V | PTE_RWX) : (PTE_V | PTE_RWX | PTE_AD);
        entry = hs_put(c, id, index, 1, va, ALB_SIZE_4K, gppn, f1);
        if (k < 8) begin
          // A first-stage update needs the bucket page's second-stage W, and its D set or set by update
          cause = k[2] || k[1] ? ALB_FAULT_GUEST_PAGE : 0;
          nexpect(rr_client(), id, va, acc, cause, hppn, ALB_SIZE_4K, ALB_SIZE_4K);
          if (cause == 0) begin
            entries.push_back(entry);
            entry_bits.push_back(acc == ALB_ACC_WRITE ? 64'(PTE_AD) : 64'(PTE_A));
            s2_slots.push_back(slot);
          end
        end else begin
          // Final page with A clear, and D clear for a write: S2ADUE on for case 8, off for case 9
          if (k == 9) begin
            c.s2adue = 0;
            write_ctx(id, c);
            nctx[id] = c;
          end
          nexpect(rr_client(), id, va, acc, k == 9 ? ALB_FAULT_GUEST_PAGE : 0, hppn, ALB_SIZE_4K, ALB_SIZE_4K);
          if (k == 8) begin
            entries.push_back(final_slot);
            entry_bits.push_back(64'(PTE_A));
            s2_slots.push_back(0);
          end
        end
        id++;
      end
    end
    wait_idle("hashed_s2_ad");

    // The updates are in memory: the entry's A and D, and the bucket page's second-stage D
    foreach (entries[k]) begin
      if ((mem_read(entries[k]) & entry_bits[k]) != entry_bits[k])
        tb_fail($sformatf("hashed_s2_ad: word at %h reads %h, expected bits %h set", entries[k], mem_read(entries[k]),
                          entry_bits[k]));
      if (s2_slots[k] != 0 && (mem_read(s2_slots[k]) & 64'(PTE_D)) == 0)
        tb_fail($sformatf("hashed_s2_ad: second-stage leaf %h of a bucket page reads %h, expected D set", s2_slots[k],
                          mem_read(s2_slots[k])));
    end
    fq_drain("hashed_s2_ad");
    $display("hashed_s2_ad: %0d AtomicCompares, %0d updates checked in memory", u_mem.amos_seen, entries.size());
  endtask

  // ---------------------------------------------------------------------------
  // Joins of hashed walks under a second stage, over entries with A and D clear

  task automatic t_hashed_s2_joins();
    ctx_t c;
    int unsigned ids[$];
    longint unsigned bases[$];
    longint unsigned overflow;
    longint unsigned hppn;
    longint unsigned gppn;
    hs_pick_modes();
    bring_up();
    foreach (hs_s2_modes[m]) begin
      c = hs_ctx(m, hs_s2_modes[m], 2, 8, 2, {12'd0, 3'd2}, 1, 0);
      overflow = 4;
      ids.push_back(m);
      bases.push_back(64'h0000_0012_0000_0000 + (64'(m) << 32));
      for (int p = 0; p < 12; p++) begin
        gppn = hs_guest_page(m, bases[m] + 64'(p) * 64'h20_0000, ALB_SIZE_4K, ALB_SIZE_4K,
                             PTE_V | PTE_RWX | PTE_U | (p % 2 == 0 ? PTE_AD : PTE_A), hppn);
        void'(hs_insert(c, m, bases[m] + 64'(p) * 64'h20_0000, ALB_SIZE_4K, gppn, join_flags(p), overflow));
      end
    end
    joins_over(ids, bases, 12, "hashed_s2_joins");
  endtask

  // ---------------------------------------------------------------------------
  // Snoops on bucket lines and on second-stage PTE lines of hashed walks

  longint unsigned hs_word_addr[$];
  longint unsigned hs_word_a[$];
  longint unsigned hs_word_b[$];
  bit hs_word_on_b[$];
  bit hs_traffic_done;

  function automatic void hs_target(longint unsigned addr, longint unsigned a, longint unsigned b);
    hs_word_addr.push_back(addr);
    hs_word_a.push_back(a);
    hs_word_b.push_back(b);
    hs_word_on_b.push_back(0);
  endfunction

  task automatic hs_rewriter(int unsigned gap_max);
    int unsigned k;
    while (!hs_traffic_done && !rw_over()) begin
      wait_cycles(1 + brand(gap_max));
      while (u_snp.pending.size() > 8 && !hs_traffic_done) @(posedge clk);
      if (hs_traffic_done || rw_over()) break;
      rw_count++;
      k = brand(hs_word_addr.size());
      hs_word_on_b[k] = !hs_word_on_b[k];
      agent_write(hs_word_addr[k], hs_word_on_b[k] ? hs_word_b[k] : hs_word_a[k]);
    end
    if (rw_stopped_at == 0) rw_stopped_at = cycle_now;
  endtask

  task automatic t_hashed_s2_snoop();
    ctx_t c;
    int unsigned ids[$];
    longint unsigned pages_va[$];
    int unsigned pages_ctx[$];
    int unsigned pages_size[$];
    longint unsigned overflow;
    longint unsigned gppn;
    longint unsigned hppn;
    longint unsigned va;
    longint unsigned entries[$];
    longint unsigned gpa;
    longint unsigned slot;
    longint unsigned copy;
    longint unsigned word;
    int unsigned size;
    int unsigned s2size;
    int unsigned count;
    int unsigned sent;
    bit [7:0] flags;
    hs_pick_modes();
    coh_bring_up(knob("LAT", 60), 1, knob("INTERLEAVE", 1), knob("BP", 10), 50);
    u_snp.snoop_always = knob("ALWAYS", 0) != 0;
    foreach (hs_s2_modes[m]) begin
      c = hs_ctx(m, hs_s2_modes[m], 2, 8, 5, hs_rotated(brand(5)), 1, 0);
      overflow = 4;
      for (int p = 0; p < 24; p++) begin
        size = brand(hs_s2_modes[m] == ALB_S2_SV39X4 ? 4 : 5);
        va = (64'(p + 1) << 39 | (brand64() & 64'h7F_FFFF_F000)) & ~((64'h1 << shift_of(size)) - 1);
        if (hs_s2_modes[m] == ALB_S2_SV39X4 && size == ALB_SIZE_512G) size = ALB_SIZE_1G;
        s2size = hs_rand_s2size(c);
        flags = PTE_V | PTE_RWX | (brand(3) == 0 ? PTE_A : PTE_AD);
        gppn = hs_guest_page(m, va, size, s2size, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn);
        entries.push_back(hs_insert(c, m, va, size, gppn, flags, overflow));
        // Second-stage leaf of the final page: another host page
        if (c.s2mode != 0 && s2size != ALB_SIZE_64K) begin
          slot = s2_slot(c, page_ppn(gppn, size, va) << 12, int'(level_of_size(s2size)));
          hs_target(slot, mem_read(slot), mem_read(slot) ^ (64'h1 << 40));
        end
        // Requests stay inside the second-stage leaf, which may be smaller than the entry's page
        pages_va.push_back(va);
        pages_ctx.push_back(m);
        pages_size.push_back(min_size(size, s2size));
      end
      // Entry words, taken once the chains are complete: X and A/D toggled, or V cleared
      foreach (entries[k]) begin
        word = mem_read(entries[k]);
        case (brand(3))
          0: hs_target(entries[k], word, word ^ 64'(PTE_X));
          1: hs_target(entries[k], word, word & ~64'(PTE_V));
          default: hs_target(entries[k], word, word | 64'(PTE_AD));
        endcase
      end
      entries.delete();

      // Second-stage leaf of each bucket page, switched to a copy whose entries have X toggled
      for (int unsigned p = 0; p < 2 && c.s2mode != 0; p++) begin
        gpa = (c.hbase + 64'(p)) << 12;
        slot = s2_slot(c, gpa, 0);
        copy = hs_next_host;
        hs_next_host += 8192;
        for (int unsigned i = 0; i < 512; i++) begin
          word = mem_read((hs_host_of[gpa >> 12] << 12) + 8 * i);
          mem_write(copy + 8 * i, (i % 2 == 0 && word[0]) ? word ^ 64'(PTE_X) : word);
        end
        hs_target(slot, mem_read(slot), make_pte(copy >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD));
      end
    end

    // Random requests over the pages while the agent rewrites
    count = knob("N", 3000);
    sent = 0;
    hs_traffic_done = 0;
    rw_start();
    fork
      begin
        while (sent < count || u_cli.pending_requests() != 0) begin
          for (int i = 0; i < ALB_NCLI && sent < count; i++)
            if (u_cli.queue[i].size() < 4) begin
              int unsigned k;
              k = brand(pages_va.size());
              send(i, pages_ctx[k], pages_va[k] | (brand64() & ((64'h1 << shift_of(pages_size[k])) - 1)), brand(3));
              sent++;
              if (sent % 1000 == 0) $display("[%0d] hashed_s2_snoop: %0d of %0d requests queued", cycle_now, sent, count);
            end
          @(posedge clk);
        end
        hs_traffic_done = 1;
      end
      hs_rewriter(knob("RWGAP", 300));
      rw_settle("hashed_s2_snoop");
    join
    wait_idle("hashed_s2_snoop");
    rw_report("hashed_s2_snoop");
    agent_idle("hashed_s2_snoop");
    for (int k = 0; k < 8; k++) $display("hashed_s2_snoop: %0d responses with fault %0d", u_cli.fault_count[k], k);
    agent_report("hashed_s2_snoop");
    if (u_snp.invalidates_sent == 0) tb_fail("hashed_s2_snoop: no invalidating snoop was sent");
  endtask

  // A cold walk reads its page's head bucket, finds four other entries and follows the chain. At
  // swept delays after the head's read, the head line (or the line of its page's second-stage leaf)
  // is rewritten so that its entry 0 maps the page to another guest page. A walk that consumed the
  // line before the rewrite replays from its first probe.
  task automatic t_hashed_s2_snoop_sweep();
    ctx_t c;
    int unsigned id;
    int unsigned kinds;
    longint unsigned va;
    longint unsigned gppn;
    longint unsigned hppn;
    longint unsigned gppn_new;
    longint unsigned hppn_new;
    longint unsigned overflow;
    longint unsigned head;
    longint unsigned gpa;
    longint unsigned slot;
    longint unsigned copy;
    longint unsigned word;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned reads_before;
    int unsigned newer;
    int unsigned replays;
    hs_pick_modes();
    coh_bring_up(knob("LAT", 40), 0, 0, 0, 0);
    apb_write(ALB_REG_CTX_NUM, 256);
    id = 0;
    newer = 0;
    replays = 0;
    foreach (hs_s2_modes[m]) begin
      kinds = hs_s2_modes[m] != 0 ? 2 : 1;
      for (int unsigned kind = 0; kind < kinds; kind++)
        for (int d = 0; d <= knob("SWEEP", 60); d += knob("STEP", 4)) begin
          c = hs_ctx(id, hs_s2_modes[m], 2, 4, 1, 15'd0, 0, 0);
          va = 64'h0000_0000_0123_4000;
          overflow = 4;
          gppn = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn);
          gppn_new = hs_guest_page(id, va, ALB_SIZE_4K, ALB_SIZE_4K, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn_new);
          // Entry 0 of the head names the page but is invalid, and three decoys fill the rest
          head = hash_index(va, ALB_SIZE_4K, id, 2);
          void'(hs_put(c, id, head, 0, va, ALB_SIZE_4K, gppn_new, PTE_RWX | PTE_AD));
          for (int e = 1; e < 4; e++) void'(hs_put(c, id + 1, head, e, va, ALB_SIZE_4K, 64'h1, PTE_V | PTE_R | PTE_AD));
          void'(hs_insert(c, id, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD, overflow));
          if (kind == 0) begin
            addr = hs_bucket(c, head);
            data = mem_read(addr) | 64'(PTE_V);
          end else begin
            // The head's page moves to a copy whose entry 0 is valid
            gpa = hs_bucket_gpa(c, head);
            slot = s2_slot(c, gpa, 0);
            copy = hs_next_host;
            hs_next_host += 8192;
            for (int unsigned i = 0; i < 512; i++) begin
              word = mem_read((hs_host_of[gpa >> 12] << 12) + 8 * i);
              if ((hs_host_of[gpa >> 12] << 12) + 8 * i == hs_bucket(c, head)) word |= 64'(PTE_V);
              mem_write(copy + 8 * i, word);
            end
            addr = slot;
            data = make_pte(copy >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
          end
          u_snp.beat_op = u_snp.make_op(addr >> 6, 1);
          u_snp.beat_op.has_write = 1;
          u_snp.beat_op.addr = addr & ~64'h7;
          u_snp.beat_op.data = data;
          u_snp.beat_line = addr >> 6;
          u_snp.beat_index = 0;
          u_snp.beat_delay = d;
          u_snp.beat_armed = 1;
          reads_before = u_mem.reads_seen;
          send(rr_client(), id, va | 64'(brand(4096)), brand(3));
          wait_idle("hashed_s2_snoop_sweep");
          agent_idle("hashed_s2_snoop_sweep");
          if (u_snp.beat_armed) tb_fail($sformatf("hashed_s2_snoop_sweep: context %0d never read line %h", id, addr & ~64'h3F));
          if (u_cli.last_rsp_cycle > u_snp.last_cr_cycle) newer++;
          // A replay reads the rewritten line again
          if (u_mem.reads_seen - reads_before > (kind == 0 ? 3 : 4) + (c.s2mode != 0 ? 2 * top_level(c.s2mode) + 2 : 0))
            replays++;
          id++;
        end
    end
    $display("hashed_s2_snoop_sweep: %0d walks answered after the rewrite's CR, %0d with extra reads", newer, replays);
    if (newer == 0) tb_fail("hashed_s2_snoop_sweep: no rewrite landed before a response");
    agent_report("hashed_s2_snoop_sweep");
  endtask

  // ---------------------------------------------------------------------------
  // INVAL and SYNC in the middle of hashed walks over a second stage

  task automatic t_hashed_s2_inval();
    ctx_t c;
    longint unsigned overflow;
    longint unsigned gppn;
    longint unsigned hppn;
    longint unsigned va[$];
    longint unsigned entry[$];
    int unsigned owner[$];
    int unsigned scope;
    int unsigned id;
    int unsigned k;
    hs_pick_modes();
    cmd_bring_up(knob("LAT", 100), 4);
    foreach (hs_s2_modes[m]) begin
      c = hs_ctx(m, hs_s2_modes[m], 3, 8, 3, {6'd0, 3'd2, 3'd1, 3'd0}, 1, 0);
      cctx[m] = c;
      overflow = 8;
      for (int p = 0; p < 16; p++) begin
        va.push_back(64'h0000_0033_0000_0000 + (64'(m) << 34) + 64'(p) * 64'h20_0000);
        owner.push_back(m);
        gppn = hs_guest_page(m, va[va.size() - 1], ALB_SIZE_4K, ALB_SIZE_4K, PTE_V | PTE_RWX | PTE_U | PTE_AD, hppn);
        entry.push_back(hs_insert(c, m, va[va.size() - 1], ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | (p % 2 ? PTE_A : PTE_AD),
                                  overflow));
      end
    end
    for (int round = 0; round < knob("ROUNDS", 8); round++) begin
      // Cold or warm walks from every client, then the INVAL and SYNC while they run
      for (int i = 0; i < ALB_NCLI; i++)
        for (int j = 0; j < 3; j++) begin
          k = brand(va.size());
          send(i, owner[k], va[k] | 64'(brand(4096)), brand(3));
        end
      wait_cycles(100 + brand(knob("INVAL_AT", 600)));
      id = brand(hs_s2_modes.size());
      scope = round % 5;
      if (scope == ALB_SCOPE_ALL) begin
        // A PPN changed without a snoop, made visible by INVAL ALL: every request is accepted by now
        while (u_cli.pending_requests() != 0) @(posedge clk);
        k = brand(entry.size());
        mem_write(entry[k], mem_read(entry[k]) ^ (64'h1 << 12));
      end
      case (scope)
        ALB_SCOPE_VA: cmd_inval_ctx(ALB_SCOPE_VA, id, va[brand(16) + 16 * id]);
        ALB_SCOPE_ASID: cmd_inval_ctx(ALB_SCOPE_ASID, id);
        ALB_SCOPE_VMID: cmd_inval(ALB_SCOPE_VMID, 0, 0, cctx[id].vmid, 0);
        ALB_SCOPE_CTX: cmd_inval_ctx(ALB_SCOPE_CTX, id);
        default: cmd_inval(ALB_SCOPE_ALL, 0, 0, 0, 0);
      endcase
      cmd_sync(1, round % 2);
      cmd_publish();
      cmd_wait($sformatf("INVAL scope %0d and SYNC in the middle of hashed walks", scope), 20000);
      wait_idle("hashed walks over a second stage");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fault records of every hashed fault cause

  task automatic t_hashed_fq_records();
    ctx_t c;
    int unsigned id;
    longint unsigned va;
    longint unsigned index;
    longint unsigned overflow;
    longint unsigned addr;
    longint unsigned line;
    bit [14:0] order;
    fq_bring_up(8);
    alb_model_set_error_records(1);
    u_mem.forced_error_beat = -1;

    // Context 0: five probed sizes, an empty table, so every probe misses
    order = hs_rotated(brand(5));
    c = hs_ctx(0, 0, 4, 8, 5, order, 0, 0);
    for (int k = 0; k < 6; k++)
      hs_fault(0, (brand64() & 64'h00FF_FFFF_FFFF_F000), brand(4) % 3, ALB_FAULT_PAGE, 0, 0, 0, 0,
               "miss on every size");
    // A VA that is not canonical for 57 bits
    hs_fault(0, 64'h0200_0000_0000_5000, ALB_ACC_READ, ALB_FAULT_PAGE, 0, 0, 0, 0, "non-canonical VA");
    // Keep each group of faults within the block's queue of record writes, which bursts test apart
    wait_idle("hashed misses");
    fq_drain("hashed misses");

    // Context 1: HBOUND 3 with a chain of four buckets, and a loop back to the head
    c = hs_ctx(1, 0, 2, 3, 1, 15'd0, 0, 0);
    va = 64'h0000_0000_0055_5000;
    index = hash_index(va, ALB_SIZE_4K, 1, 2);
    hs_set_next(c, index, (64'h1 << 31) | 64'd8);
    hs_set_next(c, 8, (64'h1 << 31) | 64'd9);
    hs_set_next(c, 9, (64'h1 << 31) | 64'd10);
    void'(hs_put(c, 1, 10, 2, va, ALB_SIZE_4K, 64'h777, PTE_V | PTE_RWX | PTE_AD));
    hs_fault(1, va, ALB_ACC_READ, ALB_FAULT_HASH_CHAIN, 0, 0, 0, hs_bucket(c, 9), "chain over HBOUND");
    c = hs_ctx(2, 0, 2, 8, 1, 15'd0, 0, 0);
    va = 64'h0000_0000_0066_6000;
    index = hash_index(va, ALB_SIZE_4K, 2, 2);
    hs_set_next(c, index, (64'h1 << 31) | 64'd8);
    hs_set_next(c, 8, (64'h1 << 31) | 64'd9);
    hs_set_next(c, 9, (64'h1 << 31) | index);
    hs_fault(2, va, ALB_ACC_WRITE, ALB_FAULT_HASH_CHAIN, 0, 0, 0, hs_bucket(c, 9), "loop back to the head");

    // Context 3: entry check faults, each found at its entry. The hit is placed in entry 2 behind a
    // decoy of another context.
    c = hs_ctx(3, 0, 3, 8, 2, {9'd0, 3'd2, 3'd0}, 0, 1);
    overflow = 8;
    for (int k = 0; k < 10; k++) begin
      longint unsigned ppn;
      int unsigned size;
      bit [7:0] flags;
      int unsigned acc;
      string what;
      size = k == 3 ? ALB_SIZE_2M : ALB_SIZE_4K;
      va = (64'h0000_0000_4000_0000 + 64'(k) * 64'h40_0000) | (size == ALB_SIZE_2M ? 64'h1_3000 : 64'h0);
      ppn = 64'h1_0000 + 64'(k) * 64'h200;
      flags = PTE_V | PTE_RWX | PTE_U | PTE_AD;
      acc = ALB_ACC_READ;
      case (k)
        0: begin
          flags = PTE_V | PTE_W | PTE_U | PTE_AD;
          what = "W without R";
        end
        1: what = "reserved bit 11";
        2: what = "reserved bits 127:125";
        3: begin
          ppn = ppn | 64'h1;
          what = "misaligned 2 MiB PPN";
        end
        4: begin
          flags = PTE_V | PTE_R | PTE_U | PTE_AD;
          acc = ALB_ACC_WRITE;
          what = "write to a read-only page";
        end
        5: begin
          flags = PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD;
          acc = ALB_ACC_EXEC;
          what = "execute without X";
        end
        6: begin
          flags = PTE_V | PTE_RWX | PTE_AD;
          what = "U clear for a user context";
        end
        7: begin
          flags = PTE_V | PTE_RWX | PTE_U | PTE_D;
          what = "A clear with update off";
        end
        8: begin
          flags = PTE_V | PTE_RWX | PTE_U | PTE_A;
          acc = ALB_ACC_WRITE;
          what = "D clear for a write with update off";
        end
        default: begin
          flags = PTE_RWX | PTE_U | PTE_AD;
          what = "V clear, a miss";
        end
      endcase
      index = hash_index(va, size, 3, 3);
      // Fill entries 0 and 1 of the head so that the hit lands in entry 2
      void'(hs_put(c, 4, index, 0, va, size, ppn, PTE_V | PTE_RWX | PTE_U | PTE_AD));
      if (!mem_read(hs_bucket(c, index) + 16)) void'(hs_put(c, 4, index, 1, va, size, ppn, PTE_V | PTE_R | PTE_AD));
      addr = hs_insert(c, 3, va, size, ppn, flags, overflow);
      if (k == 1) mem_write(addr, mem_read(addr) | (64'h1 << 11));
      if (k == 2) mem_write(addr + 8, mem_read(addr + 8) | (64'h1 << 61));
      hs_snoop_chain(c, index);
      hs_fault(3, va, acc, ALB_FAULT_PAGE, 0, 0, 0, k == 9 ? 64'h0 : addr, what);
      if (k == 4) begin
        wait_idle("hashed entry checks");
        fq_drain("hashed entry checks");
      end
    end

    // Context 5: AXI error on a bucket read, on each beat of the line, at the head and down a chain
    c = hs_ctx(5, 0, 3, 8, 1, 15'd0, 0, 0);
    overflow = 8;
    for (int k = 0; k < 8; k++) begin
      va = 64'h0000_0000_8000_0000 + 64'(k) * 64'h1000;
      index = hash_index(va, ALB_SIZE_4K, 5, 3);
      if (k >= 4) begin
        // Three entries ahead of it, so the page lies in the next bucket of the chain
        for (int e = 0; e < 4; e++)
          if (!mem_read(hs_bucket(c, index) + 16 * e))
            void'(hs_put(c, 6, index, e, va, ALB_SIZE_4K, 64'h1, PTE_V | PTE_R | PTE_AD));
      end
      void'(hs_insert(c, 5, va, ALB_SIZE_4K, 64'h2_0000 + 64'(k), PTE_V | PTE_RWX | PTE_AD, overflow));
    end
    for (int k = 0; k < 8; k++) begin
      va = 64'h0000_0000_8000_0000 + 64'(k) * 64'h1000;
      index = hash_index(va, ALB_SIZE_4K, 5, 3);
      line = k < 4 ? hs_bucket(c, index) : hs_bucket(c, hs_next(c, index) & 64'hFF_FFFF);
      u_mem.read_error[line >> 6] = 1;
      u_mem.forced_error_beat = k % 4;
      send_expect(rr_client(), 5, va, ALB_ACC_READ, ALB_FAULT_ACCESS, 0);
      hs_expect_record(5, va, ALB_FAULT_ACCESS, 0, 0, 0, line, $sformatf("AXI error on beat %0d of bucket %h", k % 4, line));
      wait_idle("bucket read error");
      u_mem.read_error.delete(line >> 6);
      // The line is not kept, so the walk reads it again and translates
      send_now(rr_client(), 5, va, ALB_ACC_READ);
      wait_idle("bucket read again");
    end
    u_mem.forced_error_beat = -1;

    wait_idle("hashed_fq_records");
    fq_drain("hashed_fq_records");
    hs_check_ring("hashed_fq_records");
    check_reg(ALB_REG_FQ_STATUS, 32'h3, 0, "FQ_STATUS after the hashed records");
  endtask

  // ---------------------------------------------------------------------------
  // DR-13: a chain compacted through the snoop port while walks of five sizes run

  task automatic hs_move(ctx_t c, longint unsigned from, longint unsigned to);
    longint unsigned lo;
    longint unsigned hi;
    lo = mem_read(from);
    hi = mem_read(from + 8);
    // Copy first, then clear the old slot, so that every image holds the page
    agent_write(to + 8, hi);
    agent_write(to, (mem_read(to) & 64'hFF00_0000_0000_0000) | (lo & 64'h00FF_FFFF_FFFF_FFFF));
    agent_idle("chain move copy");
    agent_write(from, mem_read(from) & 64'hFF00_0000_0000_0000);
    agent_idle("chain move clear");
  endtask

  task automatic t_hash_compact_snooped();
    ctx_t c;
    longint unsigned va[$];
    int unsigned vsize[$];
    longint unsigned ppn;
    longint unsigned overflow;
    longint unsigned slots[$];
    longint unsigned from;
    longint unsigned to;
    int unsigned pages;
    int unsigned moves;
    int unsigned gap;
    int unsigned count;
    int unsigned sent;
    bit done;
    coh_bring_up(knob("LAT", 100), 1, 1, knob("BP", 10), 50);
    u_snp.snoop_always = 1;
    // One bucket, so every size probes the same chain of eight
    c = hs_ctx(0, 0, 0, 8, 5, hs_rotated(seed % 5), 0, 0);
    overflow = 1;
    pages = 30;
    for (int p = 0; p < int'(pages); p++) begin
      vsize.push_back(p % 5);
      va.push_back((64'(p + 1) << 40 | 64'(p) << 30) & ~((64'h1 << shift_of(p % 5)) - 1));
      ppn = (64'h40_0000 + 64'(p) * 64'h10_0000) & ~hs_size_mask(p % 5);
      void'(hs_insert(c, 0, va[p], vsize[p], ppn, PTE_V | PTE_RWX | PTE_AD, overflow));
    end
    // Thirty entries in a chain of eight buckets, two slots free
    for (int b = 0; b < 8; b++)
      for (int e = 0; e < 4; e++) slots.push_back(hs_bucket(c, b) + 16 * e);
    if (overflow != 8) tb_fail($sformatf("hash_compact_snooped: chain of %0d buckets, expected 8", overflow));

    // Walks of every page from every client, while entries move up and down the chain
    count = knob("N", 2000);
    sent = 0;
    done = 0;
    moves = 0;
    fork
      begin
        while (sent < count || u_cli.pending_requests() != 0) begin
          for (int i = 0; i < ALB_NCLI && sent < count; i++)
            if (u_cli.queue[i].size() < 4) begin
              int unsigned k;
              k = brand(va.size());
              send(i, 0, va[k] | (brand64() & ((64'h1 << shift_of(vsize[k])) - 1)), brand(3));
              sent++;
              if (sent % 1000 == 0) $display("[%0d] hash_compact_snooped: %0d of %0d requests queued", cycle_now, sent, count);
            end
          @(posedge clk);
        end
        done = 1;
      end
      begin
        while (!done) begin
          // Move a valid entry from a later bucket into a free slot of an earlier one, or back down
          from = 0;
          to = 0;
          for (int tries = 0; tries < 64 && (from == 0 || to == 0); tries++) begin
            int unsigned a;
            int unsigned b;
            a = brand(32);
            b = brand(32);
            if (a / 4 == b / 4) continue;
            if ((mem_read(slots[a]) & 64'h1) != 0 && (mem_read(slots[b]) & 64'h1) == 0) begin
              from = slots[a];
              to = slots[b];
            end
          end
          if (from != 0) begin
            hs_move(c, from, to);
            moves++;
            if (knob("TRACE", 0) != 0)
              $display("[%0d] move %0d: %0d reads, %0d answered, %0d snoops", cycle_now, moves, u_mem.reads_seen,
                       u_cli.total_answered, u_snp.invalidates_sent);
          end
          // Leave the walks time to finish, because a walk whose lines are rewritten without pause
          // has no progress guarantee
          gap = knob("RWGAP", 1500) / 2 + brand(knob("RWGAP", 1500));
          for (int w = 0; w < int'(gap) && !done; w++) @(posedge clk);
        end
      end
    join
    wait_idle("hash_compact_snooped");
    agent_idle("hash_compact_snooped");
    $display("hash_compact_snooped: %0d entries moved through the snoop port", moves);
    for (int k = 0; k < 8; k++) $display("hash_compact_snooped: %0d responses with fault %0d", u_cli.fault_count[k], k);
    // Every image holds every page, so no walk may miss
    if (u_cli.fault_count[ALB_FAULT_PAGE] != 0 || u_cli.fault_count[ALB_FAULT_HASH_CHAIN] != 0)
      tb_fail("hash_compact_snooped: a walk missed a page that every image holds");
    if (moves < 10) tb_fail($sformatf("hash_compact_snooped: only %0d moves", moves));
    agent_report("hash_compact_snooped");
  endtask

  // ---------------------------------------------------------------------------
  // Fault-queue bursts with a slow write channel

  task automatic t_fq_burst();
    bit [31:0] status;
    int unsigned rounds;
    fq_bring_up(6);
    u_mem.write_latency = knob("WLAT", 100);
    fault_world();
    fq_drop_ok = 0;
    rounds = knob("ROUNDS", 4);
    for (int round = 0; round < int'(rounds); round++) begin
      // Sixteen faults within a few cycles, one per client
      for (int i = 0; i < ALB_NCLI; i++) send(i, 0, FQ_UNMAPPED_VA | 64'(round * 16 + i) << 12, brand(3));
      wait_idle("burst of 16 faults");
      fq_drain($sformatf("burst %0d", round), 1, 5000);
    end
    if (fq_dropped != 0) tb_fail($sformatf("fq_burst: %0d records dropped from bursts of 16 with room in the ring", fq_dropped));
    if (fq_records != 16 * rounds) tb_fail($sformatf("fq_burst: %0d records written, expected %0d", fq_records, 16 * rounds));
    apb_read(ALB_REG_FQ_STATUS, status);
    if (status[ALB_FQ_STATUS_OVF]) tb_fail("fq_burst: FQ_STATUS.OVF set with room in the ring");
  endtask

  task automatic t_fq_burst_ring_full();
    int unsigned count;
    fq_bring_up(3);
    u_mem.write_latency = knob("WLAT", 100);
    fault_world();
    fq_drop_ok = 1;
    count = knob("N", 24);
    for (int k = 0; k < int'(count); k++) send(k % ALB_NCLI, 0, FQ_UNMAPPED_VA | 64'(k) << 12, brand(3));
    wait_idle("burst longer than the ring");
    fq_drain("burst longer than the ring", 0, 3000);
    check_reg(ALB_REG_FQ_TAIL, 32'hFFFF, 7, "FQ_TAIL of a full ring of 8 slots");
    check_reg(ALB_REG_FQ_STATUS, 32'h3, 32'h1, "FQ_STATUS.OVF after the burst");
    if (fq_records != 7) tb_fail($sformatf("fq_burst_ring_full: %0d records in a ring that holds 7", fq_records));
    if (u_cli.total_answered != count) tb_fail($sformatf("fq_burst_ring_full: %0d of %0d requests answered", u_cli.total_answered, count));
  endtask

  // ---------------------------------------------------------------------------
  // A walk that misses on a line while a snoop of it waits for its CR

  task automatic t_held_line_miss();
    ctx_t c;
    longint unsigned va;
    longint unsigned leaf;
    longint unsigned ac_cycle;
    longint unsigned cr_cycle;
    longint unsigned ar_cycle;
    int unsigned answered;
    int unsigned client;
    int unsigned hold;
    int unsigned rounds;
    int unsigned held_reads;
    coh_bring_up(knob("LAT", 40), 1, 0, 0, 0);
    u_snp.snoop_always = 1;
    c = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    rounds = knob("ROUNDS", 12);
    hold = knob("HOLD", 400);
    held_reads = 0;
    // Build every round's tables first, because the block may hold the lines of the root
    for (int round = 0; round < int'(rounds); round++) begin
      va = slot_va(1, 64'(2 + round)) + 64'h1000;
      map_page(c, va, ALB_SIZE_4K, 64'h5000 + 64'(round), PTE_V | PTE_RWX | PTE_AD);
      map_page(c, va + 64'h10000, ALB_SIZE_4K, 64'h6000 + 64'(round), PTE_V | PTE_RWX | PTE_AD);
    end
    for (int round = 0; round < int'(rounds); round++) begin
      va = slot_va(1, 64'(2 + round)) + 64'h1000;
      leaf = s1_slot(c, va, 0);

      // Warm the pointers with a page of the same leaf table in another line
      send_now(rr_client(), 0, va + 64'h10000, ALB_ACC_READ);
      wait_idle("held_line_miss warm-up");

      // Hold the CR of a rewrite of the leaf's line, then walk into that line
      u_snp.cr_ready_pct = 0;
      agent_write(leaf, make_pte(64'h7000 + 64'(round), PTE_V | PTE_RWX | PTE_AD));
      wait_ac("held_line_miss");
      ac_cycle = u_snp.last_ac_cycle;
      wait_cycles(round % 8);
      client = rr_client();
      answered = u_cli.answered[client];
      send_expect(client, 0, va, ALB_ACC_READ, 0, 64'h7000 + 64'(round));
      wait_cycles(hold);
      if (u_cli.answered[client] != answered)
        tb_fail($sformatf("held_line_miss: round %0d answered while its leaf line was held", round));
      foreach (u_mem.ar_rise_addrs[i])
        if (u_mem.ar_rise_cycles[i] > ac_cycle + 1 && (u_mem.ar_rise_addrs[i] >> 6) == (leaf >> 6))
          tb_fail($sformatf("held_line_miss: read of held line %h raised at %0d, AC at %0d", leaf & ~64'h3F,
                            u_mem.ar_rise_cycles[i], ac_cycle));

      // Release the CR: the read follows it and returns the new PTE
      u_snp.cr_ready_pct = 100;
      wait_idle("held_line_miss check");
      cr_cycle = u_snp.last_cr_cycle;
      ar_cycle = 0;
      foreach (u_mem.ar_rise_addrs[i])
        if (ar_cycle == 0 && u_mem.ar_rise_cycles[i] > ac_cycle && (u_mem.ar_rise_addrs[i] >> 6) == (leaf >> 6))
          ar_cycle = u_mem.ar_rise_cycles[i];
      if (ar_cycle == 0) tb_fail($sformatf("held_line_miss: round %0d read no leaf line", round));
      else if (ar_cycle <= cr_cycle) tb_fail($sformatf("held_line_miss: leaf read at %0d, CR at %0d", ar_cycle, cr_cycle));
      else held_reads++;
      $display("[%0d] held_line_miss: round %0d, request %0d cycles after the AC, leaf read %0d cycles after the CR",
               cycle_now, round, round % 8, ar_cycle - cr_cycle);
      agent_idle("held_line_miss");
    end
    $display("held_line_miss: %0d walks missed on a held line and read it after its CR", held_reads);
    agent_report("held_line_miss");
  endtask

  // Start each test from an initial block of its own
  initial begin : run_hashed_s2_chain
    wait (test_go);
    if (test_name == "hashed_s2_chain") begin
      test_found = 1'b1;
      t_hashed_s2_chain();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_probe_order
    wait (test_go);
    if (test_name == "hashed_s2_probe_order") begin
      test_found = 1'b1;
      t_hashed_s2_probe_order();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_faults
    wait (test_go);
    if (test_name == "hashed_s2_faults") begin
      test_found = 1'b1;
      t_hashed_s2_faults();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_ad
    wait (test_go);
    if (test_name == "hashed_s2_ad") begin
      test_found = 1'b1;
      t_hashed_s2_ad();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_joins
    wait (test_go);
    if (test_name == "hashed_s2_joins") begin
      test_found = 1'b1;
      t_hashed_s2_joins();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_snoop
    wait (test_go);
    if (test_name == "hashed_s2_snoop") begin
      test_found = 1'b1;
      t_hashed_s2_snoop();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_snoop_sweep
    wait (test_go);
    if (test_name == "hashed_s2_snoop_sweep") begin
      test_found = 1'b1;
      t_hashed_s2_snoop_sweep();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_s2_inval
    wait (test_go);
    if (test_name == "hashed_s2_inval") begin
      test_found = 1'b1;
      t_hashed_s2_inval();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_fq_records
    wait (test_go);
    if (test_name == "hashed_fq_records") begin
      test_found = 1'b1;
      t_hashed_fq_records();
      test_done = 1'b1;
    end
  end

  initial begin : run_hash_compact_snooped
    wait (test_go);
    if (test_name == "hash_compact_snooped") begin
      test_found = 1'b1;
      t_hash_compact_snooped();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_burst
    wait (test_go);
    if (test_name == "fq_burst") begin
      test_found = 1'b1;
      t_fq_burst();
      test_done = 1'b1;
    end
  end

  initial begin : run_fq_burst_ring_full
    wait (test_go);
    if (test_name == "fq_burst_ring_full") begin
      test_found = 1'b1;
      t_fq_burst_ring_full();
      test_done = 1'b1;
    end
  end

  initial begin : run_held_line_miss
    wait (test_go);
    if (test_name == "held_line_miss") begin
      test_found = 1'b1;
      t_held_line_miss();
      test_done = 1'b1;
    end
  end
