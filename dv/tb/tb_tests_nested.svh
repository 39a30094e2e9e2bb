// Nested and hashed walk tests

  // Contexts of this group and the data GPA slots handed out per context
  ctx_t nctx[int unsigned];
  longint unsigned gpa_slot_1g[int unsigned];
  longint unsigned gpa_slot_512g[int unsigned];
  int unsigned model_disagreements;

  // Pages of the nested soak
  int unsigned npool_ctx[$];
  longint unsigned npool_va[$];
  int unsigned npool_size[$];

  // Guest-physical bucket pages of hashed tables under a second stage
  localparam longint unsigned HASH_GPA_BASE = 64'h0000_0000_1000_0000;
  longint unsigned next_hash_gpa = HASH_GPA_BASE;

  // Fault ring of the record checks
  localparam longint unsigned NESTED_FQ_BASE = 64'h0000_0000_00F0_0000;

  function automatic int unsigned s2_top_size(int unsigned s2mode);
    return s2mode == ALB_S2_SV39X4 ? ALB_SIZE_1G : ALB_SIZE_512G;
  endfunction

  function automatic int unsigned s1_top_size(int unsigned s1mode);
    return s1mode == ALB_S1_SV39 ? ALB_SIZE_1G : ALB_SIZE_512G;
  endfunction

  function automatic int unsigned gpa_width(int unsigned s2mode);
    case (s2mode)
      ALB_S2_SV39X4: return 41;
      ALB_S2_SV48X4: return 50;
      default: return 59;
    endcase
  endfunction

  function automatic int unsigned min_size(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  // Hand out a GPA slot of its own for one data mapping: 1 GiB slots below 512 GiB, 512 GiB slots above
  function automatic longint unsigned alloc_gpa(int unsigned id, int unsigned size, bit wide);
    if (!gpa_slot_1g.exists(id)) begin
      gpa_slot_1g[id] = 1;
      gpa_slot_512g[id] = 1;
    end
    if (size == ALB_SIZE_512G || wide) begin
      gpa_slot_512g[id]++;
      return (gpa_slot_512g[id] - 1) << 39;
    end
    gpa_slot_1g[id]++;
    return (gpa_slot_1g[id] - 1) << 30;
  endfunction

  // Address of a second-stage PTE slot, with every table above it created
  function automatic longint unsigned s2_slot(ctx_t c, longint unsigned gpa, int level);
    use_ctx(c);
    return pte_slot(c.s2root, top_level(c.s2mode), 1, 0, gpa, level);
  endfunction

  // Second-stage leaf of one size covering a GPA
  function automatic void s2_leaf(ctx_t c, longint unsigned gpa, int unsigned size, longint unsigned hppn,
                                  bit [7:0] flags);
    longint unsigned base;
    if (size == ALB_SIZE_64K) begin
      base = gpa & ~64'hFFFF;
      for (int k = 0; k < 16; k++)
        mem_write(s2_slot(c, base | (64'(k) << 12), 0), make_pte((hppn & ~64'hF) | 64'h8, flags) | (64'h1 << 63));
    end else begin
      mem_write(s2_slot(c, gpa, int'(level_of_size(size))), make_pte(hppn, flags));
    end
  endfunction

  // First-stage radix leaf, written without any second-stage mapping of its page
  function automatic void s1_leaf(ctx_t c, longint unsigned va, int unsigned size, longint unsigned gppn,
                                  bit [7:0] flags);
    longint unsigned base;
    if (size == ALB_SIZE_64K) begin
      base = va & ~64'hFFFF;
      for (int k = 0; k < 16; k++)
        mem_write(s1_slot(c, base | (64'(k) << 12), 0), make_pte((gppn & ~64'hF) | 64'h8, flags) | (64'h1 << 63));
    end else begin
      mem_write(s1_slot(c, va, int'(level_of_size(size))), make_pte(gppn, flags));
    end
  endfunction

  // Host page of a guest page, through the second stage's leaf of the given size
  function automatic longint unsigned s2_page(ctx_t c, longint unsigned gpa_ppn, int unsigned s2size,
                                              longint unsigned hppn);
    if (c.s2mode == 0) return gpa_ppn;
    return page_ppn(hppn, s2size, gpa_ppn << 12);
  endfunction

  // Queue a request after checking that the model gives the test's own result
  function automatic void nexpect(int unsigned client, int unsigned id, longint unsigned va, int unsigned acc,
                                  int unsigned fault, longint unsigned ppn, int unsigned size = 0,
                                  int unsigned span = 0);
    int unsigned model_fault;
    longint unsigned model_ppn;
    int unsigned model_size;
    int unsigned model_span;
    int unsigned model_perm;
    void'(alb_model_expect(id, va, acc, cycle_now, model_fault, model_ppn, model_size, model_span, model_perm));
    if (model_fault != fault || (fault == 0 && (model_ppn != ppn || model_size != size || model_span != span))) begin
      model_disagreements++;
      tb_fail($sformatf("model and test disagree: ctx %0d va %h acc %0d, test fault %0d ppn %h size %0d span %0d, model fault %0d ppn %h size %0d span %0d (%s)",
                        id, va, acc, fault, ppn, size, span, model_fault, model_ppn, model_size, model_span,
                        alb_model_last_error()));
    end
    if (knob("DRY", 0) == 0) send_expect(client, id, va, acc, fault, ppn);
  endfunction

  // Radix context whose first stage may run over a second stage
  function automatic ctx_t nested_ctx(int unsigned id, int unsigned s1mode, int unsigned s2mode, bit adue,
                                      bit umode);
    ctx_t c;
    c = new_radix_ctx(id, s1mode, s2mode, adue, umode);
    nctx[id] = c;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Hashed tables, with bucket pages in guest memory under a second stage

  function automatic longint unsigned hbucket(ctx_t c, longint unsigned index);
    return (c.hbase << 12) + 64 * index + (c.s2mode != 0 ? GUEST_OFFSET : 64'h0);
  endfunction

  function automatic ctx_t nested_hashed_ctx(int unsigned id, int unsigned s2mode, int unsigned hlog2,
                                             int unsigned hbound, int unsigned hnprobe, bit [14:0] horder,
                                             bit adue, bit umode);
    ctx_t c;
    int unsigned pages;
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
    pages = int'(((64'h1 << hlog2) + 64) * 64 + 4095) / 4096;
    if (s2mode == 0) begin
      c.hbase = next_hash >> 12;
      next_hash += 64'(pages + 1) * 4096;
    end else begin
      c.s2root = alloc_root(1, 0);
      c.hbase = next_hash_gpa >> 12;
      next_hash_gpa += 64'(pages + 1) * 4096;
      for (int unsigned p = 0; p < pages; p++)
        s2_leaf(c, (c.hbase + p) << 12, ALB_SIZE_4K, c.hbase + p + (GUEST_OFFSET >> 12), PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
    end
    for (int unsigned i = 0; i < pages * 512; i++) mem_write((c.hbase << 12) + (c.s2mode != 0 ? GUEST_OFFSET : 64'h0) + 8 * i, 0);
    write_ctx(id, c);
    nctx[id] = c;
    return c;
  endfunction

  function automatic longint unsigned hnext(ctx_t c, longint unsigned index);
    longint unsigned next;
    next = 0;
    for (int e = 0; e < 4; e++) next |= ((mem_read(hbucket(c, index) + 16 * e) >> 56) & 8'hFF) << (8 * e);
    return next;
  endfunction

  function automatic void hset_next(ctx_t c, longint unsigned index, longint unsigned next);
    longint unsigned addr;
    for (int e = 0; e < 4; e++) begin
      addr = hbucket(c, index) + 16 * e;
      mem_write(addr, (mem_read(addr) & 64'h00FF_FFFF_FFFF_FFFF) | (((next >> (8 * e)) & 8'hFF) << 56));
    end
  endfunction

  // Write one entry into a chosen bucket slot, keeping its NEXT byte
  function automatic void hput(ctx_t c, int unsigned ctxid, longint unsigned index, int e, longint unsigned va,
                               int unsigned size, longint unsigned ppn, bit [7:0] flags);
    longint unsigned addr;
    longint unsigned tag;
    addr = hbucket(c, index) + 16 * e;
    tag = (va & ((64'h1 << 57) - 1)) >> shift_of(size);
    mem_write(addr, (mem_read(addr) & 64'hFF00_0000_0000_0000) | 64'(flags) | (64'(size) << 8) |
                    ((ppn & 64'hFFF_FFFF_FFFF) << 12));
    mem_write(addr + 8, 64'(ctxid & 16'hFFFF) | ((tag & ((64'h1 << 45) - 1)) << 16));
  endfunction

  // Place an entry in its bucket or down its chain, growing the chain from overflow; returns the next overflow
  function automatic longint unsigned hinsert(ctx_t c, int unsigned ctxid, longint unsigned va, int unsigned size,
                                              longint unsigned ppn, bit [7:0] flags, longint unsigned overflow);
    longint unsigned index;
    longint unsigned next;
    index = hash_index(va, size, ctxid, c.hlog2);
    for (int hop = 0; hop < 64; hop++) begin
      for (int e = 0; e < 4; e++) begin
        if (!mem_read(hbucket(c, index) + 16 * e)) begin
          hput(c, ctxid, index, e, va, size, ppn, flags);
          return overflow;
        end
      end
      next = hnext(c, index);
      if (next[31]) begin
        index = next & 64'hFF_FFFF;
      end else begin
        hset_next(c, index, overflow | (64'h1 << 31));
        index = overflow;
        overflow++;
      end
    end
    tb_fail("builder: hashed chain too long");
    return overflow;
  endfunction

  // ---------------------------------------------------------------------------
  // Every first-stage mode over every second-stage mode

  // Map one page of a first-stage size over a second-stage size and queue requests for it
  task automatic matrix_page(int unsigned id, int unsigned s1size, int unsigned s2size, int unsigned slot,
                             inout longint unsigned overflow);
    ctx_t c;
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned gppn;
    longint unsigned hppn;
    longint unsigned req_va;
    longint unsigned off;
    int unsigned leaf;
    int unsigned size;
    bit [7:0] f1;
    bit [7:0] f2;
    c = nctx[id];
    f1 = PTE_V | PTE_RWX | PTE_AD | (c.umode ? PTE_U : 8'h0);
    f2 = PTE_V | PTE_RWX | PTE_U | PTE_AD;

    // Pick the VA and the guest page
    if (c.s1mode == ALB_S1_BARE) begin
      gpa = alloc_gpa(id, s2size, 0);
      va = gpa;
      leaf = s2size;
    end else begin
      if (s1size == ALB_SIZE_512G) va = 64'(slot + 1) << 39;
      else va = 64'(slot + 1) << 30;
      if (c.s1mode != ALB_S1_HASHED) va = canon(va, c.s1mode);
      gpa = c.s2mode != 0 ? alloc_gpa(id, s1size, s2size == ALB_SIZE_512G) : (rand_ppn(s1size) << 12);
      leaf = s1size;
    end
    gppn = gpa >> 12;
    if (s1size == ALB_SIZE_64K) gppn = (gppn & ~64'hF) | 64'h8;
    if (c.s1mode == ALB_S1_HASHED)
      overflow = hinsert(c, id, va, s1size, (gpa >> 12) & ~((64'h1 << (shift_of(s1size) - 12)) - 1), f1, overflow);
    else if (c.s1mode != ALB_S1_BARE) s1_leaf(c, va, s1size, gppn, f1);

    // Queue a request at the start, in the middle and at the end of the page
    hppn = rand_ppn(s2size);
    for (int k = 0; k < 3; k++) begin
      if (k == 0) off = 0;
      else if (k == 1) off = brand64() & ((64'h1 << shift_of(leaf)) - 1);
      else off = (64'h1 << shift_of(leaf)) - 1;
      req_va = va | off;
      gppn = c.s1mode == ALB_S1_BARE ? req_va >> 12 : page_ppn(gpa >> 12, s1size, req_va);
      if (c.s2mode != 0) s2_leaf(c, gppn << 12, s2size, hppn, f2);
      if (c.s1mode == ALB_S1_BARE) size = s2size;
      else if (c.s2mode == 0) size = s1size;
      else size = min_size(s1size, s2size);
      nexpect(rr_client(), id, req_va, k, 0, s2_page(c, gppn, s2size, hppn), size,
              c.s1mode == ALB_S1_BARE ? s2size : s1size);
    end
  endtask

  task automatic t_mode_matrix();
    int unsigned s1_only;
    bit hashed_s2;
    int unsigned id;
    int unsigned slot;
    int unsigned s1_sizes;
    int unsigned s2_sizes;
    longint unsigned overflow;
    ctx_t c;
    s1_only = knob("S1", 9);
    hashed_s2 = knob("HASHED_S2", 0) != 0;
    mem_setup(100, 1, 0, 0);
    bring_up();
    for (int unsigned s1 = 0; s1 <= ALB_S1_HASHED; s1++) begin
      if (s1_only != 9 && s1 != s1_only) continue;
      for (int unsigned s2 = 0; s2 <= ALB_S2_SV57X4; s2++) begin
        if (s1 == ALB_S1_HASHED && s2 != 0 && !hashed_s2) continue;
        id = s1 * 4 + s2;
        if (s1 == ALB_S1_HASHED) c = nested_hashed_ctx(id, s2, 5, 8, 5, {3'd4, 3'd3, 3'd2, 3'd1, 3'd0}, 0, s2 % 2);
        else c = nested_ctx(id, s1, s2, 0, s2 % 2);
        overflow = 64'h1 << 5;
        slot = 0;
        $display("[%0d] mode_matrix: first stage %0d over second stage %0d, context %0d", cycle_now, s1, s2, id);

        // Both stages bare
        if (s1 == 0 && s2 == 0) begin
          for (int k = 0; k < 4; k++) begin
            longint unsigned va;
            va = brand64() & 64'h00FF_FFFF_FFFF_FFFF;
            nexpect(rr_client(), id, va, k % 3, 0, va >> 12, ALB_SIZE_4K, ALB_SIZE_4K);
          end
          nexpect(rr_client(), id, 64'h0100_0000_0000_0000, ALB_ACC_READ, ALB_FAULT_ACCESS, 0);
          continue;
        end

        // Every pair of leaf sizes the two modes allow
        s1_sizes = s1 == 0 ? 1 : s1 == ALB_S1_SV39 ? 4 : 5;
        s2_sizes = s2 == 0 ? 1 : s2 == ALB_S2_SV39X4 ? 4 : 5;
        for (int unsigned a = 0; a < s1_sizes; a++)
          for (int unsigned b = 0; b < s2_sizes; b++) begin
            // Keep the 512 GiB guest slots inside a 41-bit GPA
            if (s2 == ALB_S2_SV39X4 && s1 != 0 && a == ALB_SIZE_512G && b == ALB_SIZE_64K) continue;
            matrix_page(id, a, b, slot, overflow);
            slot++;
          end

        // A GPA too wide for the second stage
        if (s1 == 0 && s2 != 0)
          nexpect(rr_client(), id, 64'h1 << gpa_width(s2), ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 0);
      end
    end
    wait_idle("mode_matrix");
    $display("mode_matrix: %0d contexts, %0d model disagreements", nctx.num(), model_disagreements);
  endtask

  // ---------------------------------------------------------------------------
  // Host and guest contexts that share ASID, VMID 0 and root (DR-15)

  task automatic t_host_guest_alias();
    ctx_t host;
    ctx_t guest;
    ctx_t other;
    longint unsigned va[$];
    longint unsigned host_ppn[$];
    longint unsigned guest_ppn[$];
    longint unsigned other_ppn[$];
    longint unsigned gpa;
    longint unsigned root_pa;
    int unsigned order;
    mem_setup(100, 1, 0, 0);
    bring_up();
    host = new_radix_ctx(0, ALB_S1_SV48, 0, 0, 0);
    host.asid = 16'h55;
    write_ctx(0, host);

    // Guests with the host's root PPN as their root GPA, over two second-stage roots
    guest = host;
    guest.s2mode = ALB_S2_SV48X4;
    guest.vmid = 0;
    guest.s2root = alloc_root(1, 0);
    other = guest;
    other.s2root = alloc_root(1, 0);
    root_pa = (host.s1root << 12) + GUEST_OFFSET;
    for (int unsigned i = 0; i < 512; i++) mem_write(root_pa + 8 * i, 0);
    s2_leaf(guest, host.s1root << 12, ALB_SIZE_4K, root_pa >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
    s2_leaf(other, host.s1root << 12, ALB_SIZE_4K, root_pa >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
    write_ctx(1, guest);
    write_ctx(2, other);
    nctx[0] = host;
    nctx[1] = guest;
    nctx[2] = other;

    // Same VAs in every context, different pages
    for (int p = 0; p < 16; p++) begin
      va.push_back(slot_va(ALB_S1_SV48, 64'(3 + p / 4)) + (64'(p % 4) << 21) + (64'(p) << 12));
      host_ppn.push_back(64'h10_0000 + 64'(p));
      s1_leaf(host, va[p], ALB_SIZE_4K, host_ppn[p], PTE_V | PTE_RWX | PTE_AD);
      gpa = 64'h1_0000 + 64'(p);
      s1_leaf(guest, va[p], ALB_SIZE_4K, gpa, PTE_V | PTE_RWX | PTE_AD);
      guest_ppn.push_back(64'h20_0000 + 64'(p));
      other_ppn.push_back(64'h30_0000 + 64'(p));
      s2_leaf(guest, gpa << 12, ALB_SIZE_4K, guest_ppn[p], PTE_V | PTE_RWX | PTE_U | PTE_AD);
      s2_leaf(other, gpa << 12, ALB_SIZE_4K, other_ppn[p], PTE_V | PTE_RWX | PTE_U | PTE_AD);
    end
    // The guest tables below the root are shared, so both guests see the same first stage
    use_ctx(other);
    for (int p = 0; p < 16; p++)
      for (int l = 3; l > 0; l--) begin
        longint unsigned table_gpa;
        table_gpa = (mem_read(s1_slot(guest, va[p], l)) >> 10) << 12;
        if (mem_read(s2_slot(other, table_gpa, 0)) == 0)
          s2_leaf(other, table_gpa, ALB_SIZE_4K, (table_gpa + GUEST_OFFSET) >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
      end

    // Each context warm in turn, then the others at once
    for (int round = 0; round < 3; round++) begin
      order = round;
      for (int k = 0; k < 3; k++) begin
        for (int p = 0; p < 16; p++) begin
          case ((order + k) % 3)
            0: nexpect(rr_client(), 0, va[p] | 64'h10, p % 3, 0, host_ppn[p], ALB_SIZE_4K, ALB_SIZE_4K);
            1: nexpect(rr_client(), 1, va[p] | 64'h20, p % 3, 0, guest_ppn[p], ALB_SIZE_4K, ALB_SIZE_4K);
            default: nexpect(rr_client(), 2, va[p] | 64'h30, p % 3, 0, other_ppn[p], ALB_SIZE_4K, ALB_SIZE_4K);
          endcase
        end
        wait_idle($sformatf("host_guest_alias round %0d context %0d", round, (order + k) % 3));
      end
    end
    for (int p = 0; p < 48; p++) begin
      int unsigned id;
      id = brand(3);
      nexpect(rr_client(), id, va[p % 16], ALB_ACC_READ, 0, id == 0 ? host_ppn[p % 16] : id == 1 ? guest_ppn[p % 16] :
              other_ppn[p % 16], ALB_SIZE_4K, ALB_SIZE_4K);
    end
    wait_idle("host_guest_alias mixed");
  endtask

  // ---------------------------------------------------------------------------
  // First-stage A/D update through a guest-table page whose second-stage D is clear (DR-19)

  // GPA of the first-stage leaf table that holds the PTE of a VA
  function automatic longint unsigned leaf_table_gpa(ctx_t c, longint unsigned va);
    return ((mem_read(s1_slot(c, va, 1)) >> 10) & 64'hFFF_FFFF_FFFF) << 12;
  endfunction

  task automatic t_nested_ad_guest_table();
    ctx_t c;
    ctx_t off;
    longint unsigned va[6];
    longint unsigned warm_va;
    longint unsigned table_gpa[6];
    longint unsigned s1[6];
    longint unsigned s2[6];
    longint unsigned s1_before[6];
    longint unsigned s2_before[6];
    bit [7:0] table_flags[6];
    bit [7:0] leaf_flags[6];
    int unsigned acc[6];
    int unsigned fault[6];
    longint unsigned t_sent;
    bit [31:0] tail;
    longint unsigned word[4];
    mem_setup(100, 1, 0, 0);
    bring_up();
    apb_write(ALB_REG_FQ_BASE_LO, 32'(NESTED_FQ_BASE));
    apb_write(ALB_REG_FQ_BASE_HI, 32'(NESTED_FQ_BASE >> 32));
    apb_write(ALB_REG_FQ_LOG2, 4);
    apb_write(ALB_REG_FQ_CTRL, 1);
    fq_own_base = NESTED_FQ_BASE;
    fq_own_log2 = 4;
    c = nested_ctx(0, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0);
    off = c;
    off.s2adue = 0;
    off.asid = 16'h77;
    off.vmid = 14'h77;
    write_ctx(1, off);
    nctx[1] = off;

    // Cases: leaf-table page D clear (read, write, warm read, update off), W clear, W clear with A set
    for (int k = 0; k < 6; k++) begin
      va[k] = slot_va(ALB_S1_SV39, 2) + (64'(k) << 21) + 64'h5000;
      leaf_flags[k] = PTE_V | PTE_RWX | (k == 5 ? PTE_A : 8'h0);
      s1_leaf(c, va[k], ALB_SIZE_4K, 64'h4_0000 + 64'(k), leaf_flags[k]);
      s2_leaf(c, (64'h4_0000 + 64'(k)) << 12, ALB_SIZE_4K, 64'h9_0000 + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
      table_gpa[k] = leaf_table_gpa(c, va[k]);
      s1[k] = s1_slot(c, va[k], 0);
      s2[k] = s2_slot(c, table_gpa[k], 0);
      table_flags[k] = k >= 4 ? PTE_V | PTE_R | PTE_U | PTE_AD : PTE_V | PTE_R | PTE_W | PTE_U | PTE_A;
      mem_write(s2[k], make_pte((table_gpa[k] + GUEST_OFFSET) >> 12, table_flags[k]));
      acc[k] = k == 1 ? ALB_ACC_WRITE : ALB_ACC_READ;
      fault[k] = k == 3 || k == 4 ? ALB_FAULT_GUEST_PAGE : 0;
    end
    warm_va = va[2] + 64'h1000;
    s1_leaf(c, warm_va, ALB_SIZE_4K, 64'h4_0010, PTE_V | PTE_RWX | PTE_AD);
    s2_leaf(c, 64'h4_0010 << 12, ALB_SIZE_4K, 64'h9_0010, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    for (int k = 0; k < 6; k++) begin
      s1_before[k] = mem_read(s1[k]);
      s2_before[k] = mem_read(s2[k]);
    end

    // Warm the guest-table translation of case 2 with a page that needs no update
    nexpect(0, 0, warm_va, ALB_ACC_READ, 0, 64'h9_0010, ALB_SIZE_4K, ALB_SIZE_4K);
    wait_idle("nested_ad_guest_table warm-up");
    t_sent = cycle_now;
    for (int k = 0; k < 6; k++)
      nexpect(k + 1, k == 3 ? 1 : 0, va[k], acc[k], fault[k], 64'h9_0000 + 64'(k), ALB_SIZE_4K, ALB_SIZE_4K);
    wait_idle("nested_ad_guest_table");

    // Records of the refused updates name the second-stage leaf of the table page
    tail = 0;
    for (int wait_round = 0; wait_round < 40 && tail < 2; wait_round++) begin
      wait_cycles(50);
      apb_read(ALB_REG_FQ_TAIL, tail);
    end
    if (tail != 2) tb_fail($sformatf("%0d fault records for 2 refused updates", tail));
    for (int unsigned i = 0; i < tail; i++) begin
      int unsigned k;
      for (int w = 0; w < 4; w++) word[w] = mem_read(NESTED_FQ_BASE + 32 * i + 8 * w);
      k = int'((word[0] >> 8) & 64'hF) - 1;
      if (k != 3 && k != 4) begin
        tb_fail($sformatf("fault record %0d names client %0d", i, k + 1));
        continue;
      end
      if (alb_model_check_record(k + 1, int'((word[0] >> 16) & 64'hFF), k == 3 ? 1 : 0, va[k], acc[k], t_sent,
                                 cycle_now, word[0], word[1], word[2], word[3]) != 0)
        tb_fail($sformatf("fault record %0d: %s", i, alb_model_last_error()));
      if (word[3] != s2[k])
        tb_fail($sformatf("fault record %0d of client %0d: ADDR %h, test expects %h", i, k + 1, word[3], s2[k]));
    end

    // Updates made where they pass, memory untouched where they fault
    for (int k = 0; k < 6; k++) begin
      longint unsigned want_s1;
      longint unsigned want_s2;
      want_s1 = s1_before[k];
      want_s2 = s2_before[k];
      if (fault[k] == 0 && k != 5) begin
        want_s1 |= 64'(PTE_A) | (acc[k] == ALB_ACC_WRITE ? 64'(PTE_D) : 64'h0);
        want_s2 |= 64'(PTE_D);
      end
      if (mem_read(s1[k]) != want_s1)
        tb_fail($sformatf("case %0d: first-stage leaf %h, expected %h", k, mem_read(s1[k]), want_s1));
      if (mem_read(s2[k]) != want_s2)
        tb_fail($sformatf("case %0d: second-stage leaf of the guest table %h, expected %h", k, mem_read(s2[k]),
                          want_s2));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Second-stage faults during guest table fetches, with their fault records

  task automatic t_nested_s2_fault_gpa();
    ctx_t c;
    ctx_t r;
    longint unsigned va[7];
    longint unsigned gpa[7];
    int unsigned ids[7];
    longint unsigned table_gpa;
    longint unsigned slot;
    bit [31:0] tail;
    int unsigned seen;
    longint unsigned word[4];
    longint unsigned t_sent;
    mem_setup(100, 1, 0, 0);
    bring_up();
    apb_write(ALB_REG_FQ_BASE_LO, 32'(NESTED_FQ_BASE));
    apb_write(ALB_REG_FQ_BASE_HI, 32'(NESTED_FQ_BASE >> 32));
    apb_write(ALB_REG_FQ_LOG2, 4);
    apb_write(ALB_REG_FQ_CTRL, 1);
    fq_own_base = NESTED_FQ_BASE;
    fq_own_log2 = 4;
    c = nested_ctx(0, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);
    r = nested_ctx(1, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);

    // Level-2, level-1 and level-0 guest tables with their second-stage leaf invalid
    va[0] = canon(64'h5 << 39, ALB_S1_SV48) | 64'h1234_5000;
    va[1] = slot_va(ALB_S1_SV48, 5) | 64'h0345_6000;
    va[2] = slot_va(ALB_S1_SV48, 6) | 64'h0067_8000;
    for (int k = 0; k < 3; k++) begin
      ids[k] = 0;
      s1_leaf(c, va[k], ALB_SIZE_4K, 64'h5_0000 + 64'(k), PTE_V | PTE_RWX | PTE_AD);
      s2_leaf(c, (64'h5_0000 + 64'(k)) << 12, ALB_SIZE_4K, 64'h8_0000 + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
      table_gpa = ((mem_read(s1_slot(c, va[k], 3 - k)) >> 10) & 64'hFFF_FFFF_FFFF) << 12;
      slot = s2_slot(c, table_gpa, 0);
      mem_write(slot, mem_read(slot) & ~64'h1);
      gpa[k] = table_gpa + 8 * ((va[k] >> (12 + 9 * (2 - k))) & 64'h1FF);
    end

    // Final page unmapped in the second stage
    va[3] = slot_va(ALB_S1_SV48, 7) | 64'h0001_2000;
    ids[3] = 0;
    s1_leaf(c, va[3], ALB_SIZE_4K, 64'h5_0100, PTE_V | PTE_RWX | PTE_AD);
    gpa[3] = 64'h5_0100 << 12;

    // First-stage pointer to a table GPA beyond 50 bits
    va[4] = slot_va(ALB_S1_SV48, 8) | 64'h0000_3000;
    ids[4] = 0;
    mem_write(s1_slot(c, va[4], 2), make_pte(64'h1 << 38, PTE_V));
    gpa[4] = (64'h1 << 50) + 8 * ((va[4] >> 21) & 64'h1FF);

    // Guest leaf without second-stage U on the final page, and the root of another context invalid
    va[5] = slot_va(ALB_S1_SV48, 9) | 64'h0000_4000;
    ids[5] = 0;
    s1_leaf(c, va[5], ALB_SIZE_4K, 64'h5_0200, PTE_V | PTE_RWX | PTE_AD);
    s2_leaf(c, 64'h5_0200 << 12, ALB_SIZE_4K, 64'h8_0200, PTE_V | PTE_RWX | PTE_AD);
    gpa[5] = 64'h5_0200 << 12;
    va[6] = slot_va(ALB_S1_SV48, 3) | 64'h0000_5000;
    ids[6] = 1;
    s1_leaf(r, va[6], ALB_SIZE_4K, 64'h5_0300, PTE_V | PTE_RWX | PTE_AD);
    slot = s2_slot(r, r.s1root << 12, 0);
    mem_write(slot, mem_read(slot) & ~64'h1);
    gpa[6] = (r.s1root << 12) + 8 * ((va[6] >> 39) & 64'h1FF);

    t_sent = cycle_now;
    for (int k = 0; k < 7; k++) nexpect(k, ids[k], va[k], ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 0);
    wait_idle("nested_s2_fault_gpa");

    // Records, when the fault queue writes them
    tail = 0;
    for (int wait_round = 0; wait_round < 40 && tail < 7; wait_round++) begin
      wait_cycles(50);
      apb_read(ALB_REG_FQ_TAIL, tail);
    end
    if (tail == 0) begin
      $display("nested_s2_fault_gpa: the fault queue wrote no record, so records are not checked");
      return;
    end
    seen = 0;
    for (int unsigned i = 0; i < tail; i++) begin
      int unsigned client;
      for (int w = 0; w < 4; w++) word[w] = mem_read(NESTED_FQ_BASE + 32 * i + 8 * w);
      client = int'((word[0] >> 8) & 64'hF);
      if (client >= 7) begin
        tb_fail($sformatf("fault record %0d names client %0d", i, client));
        continue;
      end
      seen++;
      if (alb_model_check_record(client, int'((word[0] >> 16) & 64'hFF), ids[client], va[client], ALB_ACC_READ, t_sent,
                                 cycle_now, word[0], word[1], word[2], word[3]) != 0)
        tb_fail($sformatf("fault record %0d: %s", i, alb_model_last_error()));
      if (word[2] != gpa[client] || word[0][6] != 1'b1)
        tb_fail($sformatf("fault record %0d of client %0d: S2 %0d GPA %h, test expects GPA %h", i, client,
                          word[0][6], word[2], gpa[client]));
    end
    if (seen != 7) tb_fail($sformatf("%0d fault records for 7 guest-page faults", seen));
  endtask

  // ---------------------------------------------------------------------------
  // Misaligned superpages at levels reached by skipping, in each stage

  task automatic t_nested_misaligned_skip();
    ctx_t a;
    ctx_t b;
    ctx_t n;
    longint unsigned va;
    longint unsigned gpa;
    mem_setup(100, 1, 0, 0);
    bring_up();
    a = nested_ctx(0, ALB_S1_SV48, ALB_S2_SV48X4, 0, 0);
    b = nested_ctx(1, ALB_S1_BARE, ALB_S2_SV48X4, 0, 0);
    n = nested_ctx(2, ALB_S1_SV39, ALB_S2_SV39X4, 0, 0);

    // First stage: warm pages and misaligned leaves beside them
    va = slot_va(ALB_S1_SV48, 3);
    s1_leaf(a, va, ALB_SIZE_4K, 64'h6_0000, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(a, va + (64'h5F << 21), ALB_SIZE_4K, 64'h6_0001, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(a, va + (64'h40 << 21), ALB_SIZE_2M, 64'h20_0100, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(a, va + (64'h48 << 21), ALB_SIZE_2M, 64'h20_0210, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(a, va + (64'h50 << 21), ALB_SIZE_2M, 64'h20_0000, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(a, slot_va(ALB_S1_SV48, 64), ALB_SIZE_1G, 64'h400_1000, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(a, slot_va(ALB_S1_SV48, 65), ALB_SIZE_4K, 64'h6_0002, PTE_V | PTE_RWX | PTE_AD);
    for (int k = 0; k < 3; k++)
      s2_leaf(a, (64'h6_0000 + 64'(k)) << 12, ALB_SIZE_4K, 64'h7_0000 + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(a, 64'h20_0000 << 12, ALB_SIZE_2M, 64'h30_0000, PTE_V | PTE_RWX | PTE_U | PTE_AD);

    // Second stage under a bare first stage: the same layout in GPA
    gpa = 64'h3 << 30;
    s2_leaf(b, gpa, ALB_SIZE_4K, 64'h7_1000, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(b, gpa + (64'h5F << 21), ALB_SIZE_4K, 64'h7_1001, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(b, gpa + (64'h40 << 21), ALB_SIZE_2M, 64'h20_0100, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(b, gpa + (64'h48 << 21), ALB_SIZE_2M, 64'h20_0210, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(b, gpa + (64'h50 << 21), ALB_SIZE_2M, 64'h20_0000, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(b, 64'd64 << 30, ALB_SIZE_1G, 64'h400_1000, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(b, 64'd65 << 30, ALB_SIZE_4K, 64'h7_1002, PTE_V | PTE_RWX | PTE_U | PTE_AD);

    // Second stage of a nested walk's final page
    va = slot_va(ALB_S1_SV39, 4);
    s1_leaf(n, va, ALB_SIZE_4K, 64'h4_0000, PTE_V | PTE_RWX | PTE_AD);
    s1_leaf(n, va + 64'h1000, ALB_SIZE_4K, 64'h4_0200, PTE_V | PTE_RWX | PTE_AD);
    s2_leaf(n, 64'h4_0000 << 12, ALB_SIZE_4K, 64'h7_2000, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    s2_leaf(n, 64'h4_0200 << 12, ALB_SIZE_2M, 64'h20_0100, PTE_V | PTE_RWX | PTE_U | PTE_AD);

    // Warm both walk caches down to the leaf tables
    va = slot_va(ALB_S1_SV48, 3);
    nexpect(0, 0, va, ALB_ACC_READ, 0, 64'h7_0000, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(1, 0, va + (64'h5F << 21), ALB_ACC_READ, 0, 64'h7_0001, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(2, 0, slot_va(ALB_S1_SV48, 65), ALB_ACC_READ, 0, 64'h7_0002, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(3, 1, gpa, ALB_ACC_READ, 0, 64'h7_1000, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(4, 1, gpa + (64'h5F << 21), ALB_ACC_READ, 0, 64'h7_1001, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(5, 1, 64'd65 << 30, ALB_ACC_READ, 0, 64'h7_1002, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(6, 2, slot_va(ALB_S1_SV39, 4), ALB_ACC_READ, 0, 64'h7_2000, ALB_SIZE_4K, ALB_SIZE_4K);
    wait_idle("nested_misaligned_skip warm-up");

    // Walks that start below the root and meet misaligned leaves
    nexpect(0, 0, va + (64'h40 << 21) + 64'h3000, ALB_ACC_READ, ALB_FAULT_PAGE, 0);
    nexpect(1, 0, va + (64'h48 << 21), ALB_ACC_EXEC, ALB_FAULT_PAGE, 0);
    nexpect(2, 0, va + (64'h50 << 21) + 64'h5000, ALB_ACC_READ, 0, 64'h30_0005, ALB_SIZE_2M, ALB_SIZE_2M);
    nexpect(3, 0, slot_va(ALB_S1_SV48, 64) + 64'h12_3000, ALB_ACC_READ, ALB_FAULT_PAGE, 0);
    nexpect(4, 1, gpa + (64'h40 << 21) + 64'h3000, ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 0);
    nexpect(5, 1, gpa + (64'h48 << 21), ALB_ACC_EXEC, ALB_FAULT_GUEST_PAGE, 0);
    nexpect(6, 1, gpa + (64'h50 << 21) + 64'h5000, ALB_ACC_READ, 0, 64'h20_0005, ALB_SIZE_2M, ALB_SIZE_2M);
    nexpect(7, 1, (64'd64 << 30) + 64'h12_3000, ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 0);
    nexpect(8, 2, slot_va(ALB_S1_SV39, 4) + 64'h1000, ALB_ACC_READ, ALB_FAULT_GUEST_PAGE, 0);
    wait_idle("nested_misaligned_skip");
  endtask

  // ---------------------------------------------------------------------------
  // Joins of nested and hashed walks

  task automatic joins_over(int unsigned ids[$], longint unsigned bases[$], int unsigned pages, string what);
    for (int p = 0; p < int'(pages); p++) begin
      for (int i = 0; i < ALB_NCLI; i++)
        foreach (ids[k]) begin
          send(i, ids[k], bases[k] + 64'(p) * 64'h20_0000 + 64'(i), brand(4));
          if (i % 4 == 0) send(i, ids[k], bases[k] + 64'(p) * 64'h20_0000, brand(3));
        end
      wait_cycles(brand(40));
    end
    wait_idle(what);
  endtask

  function automatic bit [7:0] join_flags(int p);
    return PTE_V | (p % 3 == 0 ? PTE_R : p % 3 == 1 ? PTE_R | PTE_W : PTE_RWX) | (p % 4 == 3 ? PTE_AD : 8'h0);
  endfunction

  task automatic t_nested_joins();
    ctx_t c[3];
    int unsigned ids[$];
    longint unsigned bases[$];
    bring_up();
    c[0] = nested_ctx(0, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0);
    c[1] = nested_ctx(1, ALB_S1_SV48, ALB_S2_SV57X4, 0, 0);
    c[2] = nested_ctx(2, ALB_S1_BARE, ALB_S2_SV48X4, 1, 0);
    for (int k = 0; k < 3; k++) begin
      ids.push_back(k);
      bases.push_back(k == 2 ? 64'h5 << 30 : slot_va(c[k].s1mode, 5));
    end
    for (int p = 0; p < 12; p++) begin
      for (int k = 0; k < 2; k++) begin
        s1_leaf(c[k], bases[k] + 64'(p) * 64'h20_0000, ALB_SIZE_4K, 64'h6_0000 + 64'(p), join_flags(p));
        s2_leaf(c[k], (64'h6_0000 + 64'(p)) << 12, ALB_SIZE_4K, 64'h9_0000 + 64'(p),
                PTE_V | PTE_RWX | PTE_U | (p % 2 == 0 ? PTE_AD : PTE_A));
      end
      s2_leaf(c[2], bases[2] + 64'(p) * 64'h20_0000, ALB_SIZE_4K, 64'h9_1000 + 64'(p), join_flags(p) | PTE_U);
    end
    joins_over(ids, bases, 12, "nested_joins");
  endtask

  task automatic t_hashed_joins();
    ctx_t c;
    int unsigned ids[$];
    longint unsigned bases[$];
    longint unsigned overflow;
    bring_up();
    c = nested_hashed_ctx(0, 0, 2, 8, 2, {12'd0, 3'd2}, 1, 0);
    overflow = 4;
    ids.push_back(0);
    bases.push_back(64'h0000_0012_0000_0000);
    for (int p = 0; p < 12; p++)
      overflow = hinsert(c, 0, bases[0] + 64'(p) * 64'h20_0000, ALB_SIZE_4K, 64'h6_0000 + 64'(p), join_flags(p), overflow);
    joins_over(ids, bases, 12, "hashed_joins");
  endtask

  // ---------------------------------------------------------------------------
  // Nested soak: random nested pages, faults, backpressure and reordering

  task automatic t_nested_soak();
    int unsigned modes[6][2];
    int unsigned count;
    int unsigned sent;
    int unsigned size;
    int unsigned s2size;
    longint unsigned va;
    longint unsigned gpa;
    ctx_t c;
    bit [7:0] f1;
    bit [7:0] f2;
    req_t r;
    int unsigned k;
    modes = '{'{1, 1}, '{2, 2}, '{3, 3}, '{2, 1}, '{0, 2}, '{1, 3}};
    mem_setup(100, 1, 1, 20);
    u_mem.r_gap_pct = knob("RGAP", 10);
    bring_up();
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 4);
      u_cli.slots[i] = 1 + brand(15);
      u_cli.drain_pct[i] = 30 + brand(70);
    end
    reset_block(4);
    configure(64, 1);
    for (int unsigned id = 0; id < 6; id++) begin
      c = nested_ctx(id, modes[id][0], modes[id][1], brand(2), brand(2));
      for (int p = 0; p < 40; p++) begin
        size = c.s1mode == ALB_S1_BARE ? ALB_SIZE_4K : brand(s1_top_size(c.s1mode) == ALB_SIZE_1G ? 4 : 5);
        s2size = brand(s2_top_size(c.s2mode) == ALB_SIZE_1G ? 4 : 5);
        gpa = alloc_gpa(id, size, s2size == ALB_SIZE_512G);
        if (c.s2mode == ALB_S2_SV39X4 && gpa >= (64'h1 << 41)) continue;
        va = c.s1mode == ALB_S1_BARE ? gpa : canon(64'(p + 1) << (size == ALB_SIZE_512G ? 39 : 30), c.s1mode);
        f1 = PTE_V | PTE_AD | (c.umode ^ (brand(100) < 5) ? PTE_U : 8'h0);
        case (brand(4))
          0: f1 |= PTE_R;
          1: f1 |= PTE_R | PTE_W;
          2: f1 |= PTE_X;
          default: f1 |= PTE_RWX;
        endcase
        if (brand(100) < 25) f1 &= ~PTE_D;
        if (brand(100) < 15) f1 &= ~PTE_A;
        if (brand(100) < 5) f1 &= ~PTE_V;
        f2 = PTE_V | PTE_RWX | PTE_U | PTE_AD;
        if (brand(100) < 20) f2 &= ~PTE_D;
        if (brand(100) < 10) f2 &= ~PTE_A;
        if (brand(100) < 5) f2 &= ~PTE_U;
        if (brand(100) < 5) f2 &= ~PTE_W;
        if (c.s1mode != ALB_S1_BARE) s1_leaf(c, va, size, (gpa >> 12) | (size == ALB_SIZE_64K ? 64'h8 : 64'h0), f1);
        // Back the GPAs of a few requests inside the page
        for (int q = 0; q < 3; q++) begin
          longint unsigned req_va;
          longint unsigned req_gpa;
          req_va = va | (q == 0 ? 64'h0 : brand64() & ((64'h1 << shift_of(size)) - 1) & ~64'hFFF);
          req_gpa = c.s1mode == ALB_S1_BARE ? req_va : (page_ppn(gpa >> 12, size, req_va) << 12);
          if (mem_read(s2_slot(c, req_gpa, int'(level_of_size(s2size)))) == 0)
            s2_leaf(c, req_gpa, s2size, rand_ppn(s2size), f2);
          npool_ctx.push_back(id);
          npool_va.push_back(req_va);
          npool_size.push_back(ALB_SIZE_4K);
        end
      end
    end

    // Report what the model gives for reads of the pool, so a world of faults shows
    begin
      int unsigned predicted[8];
      int unsigned model_fault;
      longint unsigned model_ppn;
      int unsigned model_size;
      int unsigned model_span;
      int unsigned model_perm;
      predicted = '{default: 0};
      foreach (npool_va[q]) begin
        void'(alb_model_expect(npool_ctx[q], npool_va[q], ALB_ACC_READ, cycle_now, model_fault, model_ppn, model_size,
                               model_span, model_perm));
        predicted[model_fault[2:0]]++;
      end
      $display("nested_soak: %0d pages, reads give %0d translations, %0d page, %0d guest-page faults", npool_va.size(),
               predicted[0], predicted[1], predicted[2]);
    end

    // Show the walk of one page on request, for a failure's report
    begin
      longint unsigned probe_va;
      int unsigned model_fault;
      longint unsigned model_ppn;
      int unsigned model_size;
      int unsigned model_span;
      int unsigned model_perm;
      int updates;
      if ($value$plusargs("PROBE_VA=%h", probe_va))
        for (int unsigned acc = 0; acc < 3; acc++) begin
          updates = alb_model_expect(knob("PROBE_CTX", 0), probe_va, acc, cycle_now, model_fault, model_ppn, model_size,
                                     model_span, model_perm);
          $display("nested_soak: ctx %0d va %h acc %0d gives fault %0d ppn %h size %0d span %0d perm %h with %0d updates (%s)",
                   knob("PROBE_CTX", 0), probe_va, acc, model_fault, model_ppn, model_size, model_span, model_perm,
                   updates, alb_model_last_error());
        end
    end

    // Random traffic, with a few unmapped and non-canonical VAs
    count = knob("N", 4000);
    sent = 0;
    while (sent < count) begin
      for (int i = 0; i < ALB_NCLI && sent < count; i++) begin
        if (u_cli.queue[i].size() < 4) begin
          k = brand(npool_va.size());
          r = '{default: 0};
          r.ctxid = 16'(npool_ctx[k]);
          r.va = npool_va[k] | (brand64() & 64'hFFF);
          r.acc = 2'(brand(100) < 3 ? 3 : brand(3));
          if (brand(100) < 4) r.va = brand(2) ? brand64() : (brand64() & 64'h0000_00FF_FFFF_F000);
          u_cli.push(i, r);
          sent++;
        end
      end
      @(posedge clk);
      if (sent % 1000 == 0) $display("[%0d] nested_soak: %0d of %0d requests queued", cycle_now, sent, count);
    end
    wait_idle("nested_soak");
    for (int f = 0; f < 8; f++) $display("nested_soak: %0d responses with fault %0d", u_cli.fault_count[f], f);
    for (int s = 0; s < 5; s++) $display("nested_soak: %0d translations of size %0d", u_cli.size_count[s], s);
  endtask

  // ---------------------------------------------------------------------------
  // Hashed chains: loops, the bound and the probe order

  task automatic t_hash_loop();
    ctx_t c;
    longint unsigned overflow;
    longint unsigned head;
    longint unsigned va;
    mem_setup(100, 1, 0, 0);
    bring_up();
    // Contexts 0 to 2: one bucket of 4 pages, a chain of three, and a loop at the end of it
    for (int unsigned id = 0; id < 3; id++) begin
      c = nested_hashed_ctx(id, 0, 0, 8, 2, {9'd0, 3'd2, 3'd0}, 1, 0);
      overflow = 1;
      for (int p = 0; p < 11; p++)
        overflow = hinsert(c, id, 64'(p + 1) << 12, ALB_SIZE_4K, 64'h100 + 64'(p), PTE_V | PTE_RWX | PTE_AD, overflow);
      // Loop back to the head, to the middle, and onto itself
      case (id)
        0: hset_next(c, 2, 64'h0 | (64'h1 << 31));
        1: hset_next(c, 2, 64'h1 | (64'h1 << 31));
        default: hset_next(c, 2, 64'h2 | (64'h1 << 31));
      endcase
      // A 2 MiB page on the chain that only the second probe would find
      head = hash_index(64'h4000_0000, ALB_SIZE_2M, id, 0);
      if (head != 0) tb_fail("hash_loop: HLOG2 0 gives a bucket other than 0");
      hput(c, id, 2, 3, 64'h4000_0000, ALB_SIZE_2M, 64'h20_0000, PTE_V | PTE_RWX | PTE_AD);
    end
    for (int unsigned id = 0; id < 3; id++) begin
      for (int p = 0; p < 11; p++)
        nexpect(rr_client(), id, (64'(p + 1) << 12) | 64'h80, p % 3, 0, 64'h100 + 64'(p), ALB_SIZE_4K, ALB_SIZE_4K);
      va = 64'h77 << 12;
      nexpect(rr_client(), id, va, ALB_ACC_READ, ALB_FAULT_HASH_CHAIN, 0);
      nexpect(rr_client(), id, 64'h4000_0000, ALB_ACC_WRITE, ALB_FAULT_HASH_CHAIN, 0);
    end
    wait_idle("hash_loop");
  endtask

  task automatic t_hash_bound();
    ctx_t c;
    longint unsigned index;
    longint unsigned va;
    mem_setup(100, 1, 0, 0);
    bring_up();
    // Context b: a chain of b + 1 buckets with one page in each. Every page hashes to the head,
    // because each VPN differs from the first by equal 3-bit chunks, which the fold cancels.
    for (int unsigned bound = 1; bound <= 8; bound++) begin
      c = nested_hashed_ctx(bound, 0, 3, bound, 1, 15'd0, 0, 0);
      va = 64'h0000_0001_2345_6000;
      index = hash_index(va, ALB_SIZE_4K, bound, 3);
      for (int hop = 0; hop <= int'(bound); hop++) begin
        longint unsigned page_va;
        page_va = va ^ ((64'(hop) | (64'(hop) << 3)) << 12);
        hput(c, bound, index, 3, page_va, ALB_SIZE_4K, 64'h1000 * bound + 64'(hop), PTE_V | PTE_RWX | PTE_AD);
        if (hop != int'(bound)) begin
          hset_next(c, index, (64'h8 + 64'(hop)) | (64'h1 << 31) | (64'(hop) << 24));
          index = 64'h8 + 64'(hop);
        end
      end
      for (int hop = 0; hop <= int'(bound); hop++) begin
        longint unsigned page_va;
        page_va = va ^ ((64'(hop) | (64'(hop) << 3)) << 12);
        if (hash_index(page_va, ALB_SIZE_4K, bound, 3) != hash_index(va, ALB_SIZE_4K, bound, 3))
          tb_fail($sformatf("hash_bound: page %h does not hash to the head of the chain", page_va));
        nexpect(rr_client(), bound, page_va | 64'h40, ALB_ACC_READ, hop < int'(bound) ? 0 : ALB_FAULT_HASH_CHAIN,
                64'h1000 * bound + 64'(hop), ALB_SIZE_4K, ALB_SIZE_4K);
      end
      // A miss that reads the whole chain
      nexpect(rr_client(), bound, va ^ (64'hB40 << 12), ALB_ACC_READ, ALB_FAULT_HASH_CHAIN, 0);
    end
    wait_idle("hash_bound");
  endtask

  task automatic t_hash_probe_order();
    ctx_t c;
    int unsigned id;
    int unsigned first;
    int unsigned second;
    longint unsigned va;
    longint unsigned ppn[5];
    longint unsigned overflow;
    bit [14:0] order;
    mem_setup(100, 1, 0, 0);
    bring_up();
    id = 0;
    va = 64'h0000_00A5_5A5A_5000;
    for (int s = 0; s < 5; s++) ppn[s] = rand_ppn(s) & ~((64'h1 << (shift_of(s) - 12)) - 1);

    // Every ordered pair of sizes, the page present at both
    for (int unsigned a = 0; a < 5; a++)
      for (int unsigned b = 0; b < 5; b++) begin
        if (a == b) continue;
        order = 15'(a) | (15'(b) << 3);
        c = nested_hashed_ctx(id, 0, 3, 4, 2, order, 0, 0);
        overflow = 8;
        overflow = hinsert(c, id, va & ~((64'h1 << shift_of(b)) - 1), b, ppn[b], PTE_V | PTE_R | PTE_W | PTE_AD, overflow);
        overflow = hinsert(c, id, va & ~((64'h1 << shift_of(a)) - 1), a, ppn[a], PTE_V | PTE_R | PTE_X | PTE_AD, overflow);
        nexpect(rr_client(), id, va, ALB_ACC_READ, 0, page_ppn(ppn[a], a, va), a, a);
        nexpect(rr_client(), id, va, ALB_ACC_WRITE, ALB_FAULT_PAGE, 0);
        id++;
      end

    // Five probes in rotated orders, the page present at every size
    for (int unsigned rot = 0; rot < 5; rot++) begin
      order = 0;
      for (int unsigned k = 0; k < 5; k++) order |= 15'((rot + k) % 5) << (3 * k);
      c = nested_hashed_ctx(id, 0, 3, 4, 5, order, 0, 0);
      overflow = 8;
      for (int unsigned s = 0; s < 5; s++)
        overflow = hinsert(c, id, va & ~((64'h1 << shift_of(s)) - 1), s, ppn[s], PTE_V | PTE_RWX | PTE_AD, overflow);
      nexpect(rr_client(), id, va, ALB_ACC_EXEC, 0, page_ppn(ppn[rot], rot, va), rot, rot);
      id++;
    end

    // A size that is present but not among the probed codes
    c = nested_hashed_ctx(id, 0, 3, 4, 2, {9'd0, 3'd3, 3'd0}, 0, 0);
    overflow = 8;
    overflow = hinsert(c, id, va & ~((64'h1 << 21) - 1), ALB_SIZE_2M, ppn[2], PTE_V | PTE_RWX | PTE_AD, overflow);
    nexpect(rr_client(), id, va, ALB_ACC_READ, ALB_FAULT_PAGE, 0);
    wait_idle("hash_probe_order");
  endtask

  // Hashed soak: random sizes, probe orders, chains and bad entries, with backpressure and reordering
  task automatic t_hashed_soak();
    ctx_t c;
    longint unsigned overflow;
    longint unsigned va;
    longint unsigned ppn;
    longint unsigned addr;
    int unsigned size;
    int unsigned count;
    int unsigned sent;
    int unsigned k;
    bit [14:0] order;
    bit [7:0] flags;
    int unsigned s2mode;
    req_t r;
    s2mode = knob("S2MODE", 0);
    mem_setup(100, 1, 1, 20);
    u_mem.r_gap_pct = knob("RGAP", 10);
    bring_up();
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 4);
      u_cli.slots[i] = 1 + brand(15);
      u_cli.drain_pct[i] = 30 + brand(70);
    end
    reset_block(4);
    configure(64, 1);
    for (int unsigned id = 0; id < 6; id++) begin
      // Shuffle the five size codes
      int unsigned codes[5];
      for (int s = 0; s < 5; s++) codes[s] = s;
      for (int s = 4; s > 0; s--) begin
        int unsigned j;
        int unsigned t;
        j = brand(s + 1);
        t = codes[s];
        codes[s] = codes[j];
        codes[j] = t;
      end
      order = 0;
      for (int s = 0; s < 5; s++) order |= 15'(codes[s]) << (3 * s);
      c = nested_hashed_ctx(id, s2mode, 2 + brand(4), 2 + brand(7), 3 + brand(3), order, brand(2), brand(2));
      overflow = 64'h1 << c.hlog2;

      // Under a second stage, leave D clear in some bucket pages, so first-stage updates set it
      if (s2mode != 0)
        for (longint unsigned p = 0; p < ((64'h1 << c.hlog2) + 64) * 64 / 4096 + 1; p++)
          if (brand(2))
            s2_leaf(c, (c.hbase + p) << 12, ALB_SIZE_4K, c.hbase + p + (GUEST_OFFSET >> 12),
                    PTE_V | PTE_R | PTE_W | PTE_U | PTE_A);
      for (int p = 0; p < 60; p++) begin
        size = brand(5);
        va = canon((brand64() & 64'h01FF_FFFF_FFFF_F000) & ~((64'h1 << shift_of(size)) - 1), ALB_S1_SV57);
        ppn = rand_ppn(size) & ~((64'h1 << (shift_of(size) - 12)) - 1);
        flags = PTE_V | PTE_AD | (c.umode ^ (brand(100) < 5) ? PTE_U : 8'h0);
        case (brand(4))
          0: flags |= PTE_R;
          1: flags |= PTE_R | PTE_W;
          2: flags |= PTE_X;
          default: flags |= PTE_RWX;
        endcase
        if (brand(100) < 20) flags &= ~PTE_D;
        if (brand(100) < 15) flags &= ~PTE_A;
        if (brand(100) < 3) flags = (flags & ~PTE_R) | PTE_W;
        // Give each guest page a slot of its own, mapped in most cases, with D clear in some
        if (s2mode != 0) begin
          ppn = alloc_gpa(id, size, 0) >> 12;
          if ((ppn >> (gpa_width(s2mode) - 12)) == 0 && brand(100) < 90)
            s2_leaf(c, ppn << 12, min_size(size, s2_top_size(s2mode)), rand_ppn(min_size(size, s2_top_size(s2mode))),
                    PTE_V | PTE_RWX | PTE_U | (brand(100) < 20 ? PTE_A : PTE_AD));
        end
        if (brand(100) < 3 && size != ALB_SIZE_4K) ppn |= 64'h1;
        overflow = hinsert(c, id, va, size, ppn, flags, overflow);
        // A reserved bit in a few entries
        if (brand(100) < 3) begin
          addr = 0;
          for (longint unsigned b = 0; b < overflow && addr == 0; b++)
            for (int e = 0; e < 4; e++)
              if (((mem_read(hbucket(c, b) + 16 * e + 8) >> 16) & ((64'h1 << 45) - 1)) ==
                  ((va & ((64'h1 << 57) - 1)) >> shift_of(size)) && addr == 0)
                addr = hbucket(c, b) + 16 * e;
          if (addr != 0) begin
            if (brand(2)) mem_write(addr, mem_read(addr) | (64'h1 << 11));
            else mem_write(addr + 8, mem_read(addr + 8) | (64'h1 << 62));
          end
        end
        npool_ctx.push_back(id);
        npool_va.push_back(va);
        npool_size.push_back(size);
      end
    end

    // Random traffic over the pages, with misses and non-canonical VAs
    count = knob("N", 4000);
    sent = 0;
    while (sent < count) begin
      for (int i = 0; i < ALB_NCLI && sent < count; i++) begin
        if (u_cli.queue[i].size() < 4) begin
          k = brand(npool_va.size());
          r = '{default: 0};
          r.ctxid = 16'(npool_ctx[k]);
          r.va = npool_va[k] | (brand64() & ((64'h1 << shift_of(npool_size[k])) - 1));
          r.acc = 2'(brand(100) < 3 ? 3 : brand(3));
          if (brand(100) < 5) r.va = brand(4) == 0 ? brand64() : canon(brand64(), ALB_S1_SV57);
          u_cli.push(i, r);
          sent++;
        end
      end
      @(posedge clk);
      if (sent % 1000 == 0) $display("[%0d] hashed_soak: %0d of %0d requests queued", cycle_now, sent, count);
    end
    wait_idle("hashed_soak");
    for (int f = 0; f < 8; f++) $display("hashed_soak: %0d responses with fault %0d", u_cli.fault_count[f], f);
    for (int s = 0; s < 5; s++) $display("hashed_soak: %0d translations of size %0d", u_cli.size_count[s], s);
  endtask

  // Address of the entry that holds a VA and size, searched down its chain
  function automatic longint unsigned hentry_addr(ctx_t c, int unsigned ctxid, longint unsigned va, int unsigned size);
    longint unsigned index;
    longint unsigned next;
    longint unsigned tag;
    index = hash_index(va, size, ctxid, c.hlog2);
    tag = (va & ((64'h1 << 57) - 1)) >> shift_of(size);
    for (int hop = 0; hop < 64; hop++) begin
      for (int e = 0; e < 4; e++)
        if (((mem_read(hbucket(c, index) + 16 * e + 8) >> 16) & ((64'h1 << 45) - 1)) == tag &&
            (mem_read(hbucket(c, index) + 16 * e + 8) & 64'hFFFF) == 64'(ctxid))
          return hbucket(c, index) + 16 * e;
      next = hnext(c, index);
      if (!next[31]) break;
      index = next & 64'hFF_FFFF;
    end
    return 0;
  endfunction

  // Hashed context with random 4 KiB and 2 MiB pages in the request pool, mapped in the second stage
  task automatic hashed_pool(int unsigned id, int unsigned s2mode, int unsigned pages);
    ctx_t c;
    int unsigned size;
    longint unsigned overflow;
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned ppn;
    c = nested_hashed_ctx(id, s2mode, 3, 4, 2, {9'd0, 3'(ALB_SIZE_2M), 3'(ALB_SIZE_4K)}, 1, 0);
    tb.ctxs[id] = c;
    overflow = 64'h1 << c.hlog2;
    for (int p = 0; p < int'(pages); p++) begin
      size = brand(2) ? ALB_SIZE_4K : ALB_SIZE_2M;
      va = (brand64() & 64'h00FF_FFFF_FFFF_F000) & ~((64'h1 << shift_of(size)) - 1);
      if (s2mode != 0) begin
        gpa = alloc_gpa(id, size, 0);
        ppn = gpa >> 12;
        s2_leaf(c, gpa, size, rand_ppn(size), PTE_V | PTE_RWX | PTE_U | (brand(2) ? PTE_AD : PTE_A));
      end else begin
        ppn = rand_ppn(size);
      end
      overflow = hinsert(c, id, va, size, ppn, PTE_V | PTE_RWX | (brand(2) ? PTE_AD : 8'h0), overflow);
      tb.pool_ctx.push_back(id);
      tb.pool_va.push_back(va);
      tb.pool_size.push_back(size);
    end
  endtask

  // Rewrites of hashed entries, of the second-stage leaves of bucket pages and of final pages, with
  // snoops, while hashed walks over a second stage and without one run
  task automatic t_hashed_snoop();
    ctx_t c;
    int unsigned s2mode;
    int unsigned size;
    longint unsigned overflow;
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned ppn;
    longint unsigned addr;
    s2mode = knob("S2MODE", 1);
    coh_bring_up(knob("LAT", 100), 1, 1, 10, 50);
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 3);
      u_cli.drain_pct[i] = 50 + brand(50);
    end
    u_snp.observe_pct = knob("OBSERVE", 3);
    coh_slot.delete();
    coh_word.delete();
    for (int unsigned id = 0; id < 3; id++) begin
      c = nested_hashed_ctx(id, id == 2 ? 0 : s2mode, 2 + brand(2), 3, 2, {9'd0, 3'(ALB_SIZE_2M), 3'(ALB_SIZE_4K)},
                            1, 0);
      tb.ctxs[id] = c;
      overflow = 64'h1 << c.hlog2;
      for (int p = 0; p < knob("PAGES", 10); p++) begin
        size = brand(2) ? ALB_SIZE_4K : ALB_SIZE_2M;
        va = (brand64() & 64'h00FF_FFFF_FFFF_F000) & ~((64'h1 << shift_of(size)) - 1);
        if (c.s2mode != 0) begin
          gpa = alloc_gpa(id, size, 0);
          ppn = gpa >> 12;
          s2_leaf(c, gpa, size, rand_ppn(size), PTE_V | PTE_RWX | PTE_U | (brand(2) ? PTE_AD : PTE_A));
          coh_slot.push_back(s2_slot(c, gpa, int'(level_of_size(size))));
          coh_word.push_back(mem_read(coh_slot[coh_slot.size() - 1]));
        end else begin
          ppn = rand_ppn(size);
        end
        overflow = hinsert(c, id, va, size, ppn, PTE_V | PTE_RWX | (brand(2) ? PTE_AD : 8'h0), overflow);
        addr = hentry_addr(c, id, va, size);
        if (addr != 0) begin
          coh_slot.push_back(addr);
          coh_word.push_back(mem_read(addr));
        end
        tb.pool_ctx.push_back(id);
        tb.pool_va.push_back(va);
        tb.pool_size.push_back(size);
      end
      if (c.s2mode != 0)
        for (longint unsigned p = 0; p < ((64'h1 << c.hlog2) + 64) * 64 / 4096 + 1; p++) begin
          coh_slot.push_back(s2_slot(c, (c.hbase + p) << 12, 0));
          coh_word.push_back(mem_read(coh_slot[coh_slot.size() - 1]));
        end
    end
    coh_done = 0;
    fork
      begin
        coh_traffic(knob("N", 3000), "hashed_snoop");
        coh_done = 1;
      end
      coh_rewriter(knob("RWGAP", 60));
    join
    wait_idle("hashed_snoop");
    u_snp.stream_pct = 0;
    u_snp.observe_pct = 0;
    agent_idle("hashed_snoop");
    for (int k = 0; k < 8; k++) $display("hashed_snoop: %0d responses with fault %0d", u_cli.fault_count[k], k);
    agent_report("hashed_snoop");
  endtask

  // Entries moved from overflow buckets into freed head slots while walks run
  task automatic t_hash_chain_compact();
    ctx_t c;
    longint unsigned overflow;
    longint unsigned va[$];
    longint unsigned ppn[$];
    int unsigned rounds;
    mem_setup(100, 1, 1, 10);
    bring_up();
    c = nested_hashed_ctx(0, 0, 0, 8, 1, 15'd0, 0, 0);
    overflow = 1;
    for (int p = 0; p < 22; p++) begin
      va.push_back(64'(p + 1) << 12);
      ppn.push_back(64'h300 + 64'(p));
      overflow = hinsert(c, 0, va[p], ALB_SIZE_4K, ppn[p], PTE_V | PTE_RWX | PTE_AD, overflow);
    end
    rounds = knob("ROUNDS", 6);

    // Each round frees one head slot by moving the entry to the tail of the chain, then moves it back
    for (int round = 0; round < int'(rounds); round++) begin
      for (int k = 0; k < 64; k++) begin
        int unsigned p;
        p = brand(22);
        send(rr_client(), 0, va[p] | 64'(brand(4096)), ALB_ACC_READ);
      end
      wait_cycles(200 + brand(200));
      begin
        longint unsigned lo;
        longint unsigned hi;
        int e;
        longint unsigned last;
        e = round % 4;
        last = 5;
        lo = mem_read(hbucket(c, 0) + 16 * e);
        hi = mem_read(hbucket(c, 0) + 16 * e + 8);
        // Copy to the last bucket's free slot first, so the page is always present
        mem_write(hbucket(c, last) + 16 * 3 + 8, hi);
        mem_write(hbucket(c, last) + 16 * 3, (mem_read(hbucket(c, last) + 16 * 3) & 64'hFF00_0000_0000_0000) |
                                              (lo & 64'h00FF_FFFF_FFFF_FFFF));
        mem_write(hbucket(c, 0) + 16 * e, mem_read(hbucket(c, 0) + 16 * e) & 64'hFF00_0000_0000_0000);
        wait_cycles(100 + brand(200));
        mem_write(hbucket(c, 0) + 16 * e + 8, hi);
        mem_write(hbucket(c, 0) + 16 * e, (mem_read(hbucket(c, 0) + 16 * e) & 64'hFF00_0000_0000_0000) |
                                          (lo & 64'h00FF_FFFF_FFFF_FFFF));
        mem_write(hbucket(c, last) + 16 * 3, mem_read(hbucket(c, last) + 16 * 3) & 64'hFF00_0000_0000_0000);
      end
    end
    wait_idle("hash_chain_compact");
  endtask

  // ---------------------------------------------------------------------------
  // Measurements

  // Cold Sv48 over Sv48x4, with A and D set and with A and D clear. Each guest table page and the
  // final page lie in their own 512 GiB region, eight root entries apart, so that no two
  // second-stage walks share a line and the walk makes all 24 dependent reads.
  task automatic t_perf_cold_nested();
    ctx_t c;
    longint unsigned va;
    longint unsigned gpa[5];
    longint unsigned pa[4];
    longint unsigned latency[2];
    int unsigned reads[2];
    bit [7:0] ad;
    mem_setup(100, 1, 0, 0);
    bring_up();
    for (int pass = 0; pass < 2; pass++) begin
      ad = pass == 0 ? PTE_AD : 8'h0;
      c = ctx_default();
      c.s1mode = ALB_S1_SV48;
      c.s2mode = ALB_S2_SV48X4;
      c.s1adue = 1;
      c.s2adue = 1;
      c.asid = 16'(pass + 2);
      c.vmid = 14'(pass + 2);
      c.s2root = alloc_root(1, 0);
      for (int k = 0; k < 5; k++) gpa[k] = 64'(1 + 8 * k + 64 * pass) << 39;
      c.s1root = gpa[0] >> 12;
      write_ctx(pass + 1, c);
      nctx[pass + 1] = c;
      va = slot_va(ALB_S1_SV48, 7) + 64'h1234_5000;
      for (int l = 3; l >= 0; l--) begin
        pa[3 - l] = alloc_pages(1, 1);
        s2_leaf(c, gpa[3 - l], ALB_SIZE_4K, pa[3 - l] >> 12, PTE_V | PTE_R | PTE_W | PTE_U | ad);
        if (l > 0) mem_write(pa[3 - l] + 8 * ((va >> (12 + 9 * l)) & 64'h1FF), make_pte(gpa[4 - l] >> 12, PTE_V));
        else mem_write(pa[3] + 8 * ((va >> 12) & 64'h1FF), make_pte(gpa[4] >> 12, PTE_V | PTE_RWX | ad));
      end
      s2_leaf(c, gpa[4], ALB_SIZE_4K, 64'h777, PTE_V | PTE_RWX | PTE_U | ad);
      reset_block(4);
      configure(64, 1);
      u_mem.ar_rise_addrs.delete();
      u_mem.ar_rise_cycles.delete();
      nexpect(0, pass + 1, va, ALB_ACC_READ, 0, 64'h777, ALB_SIZE_4K, ALB_SIZE_4K);
      wait_idle(pass == 0 ? "cold nested walk, A and D set" : "cold nested walk, A and D clear");
      latency[pass] = u_cli.fault_count[0] != 0 ? u_cli.last_latency[0] : 0;
      reads[pass] = u_mem.ar_rise_addrs.size();
      u_cli.clear_stats();
    end
    if (latency[0] == 0) begin
      tb_fail("perf_cold_nested: the cold walk returned no translation, so no latency is measured");
    end else begin
      $display("perf_cold_nested: %0d cycles from request handshake to response, A and D set, %0d reads (target 2600)",
               latency[0], reads[0]);
      if (latency[0] > 2600) tb_fail($sformatf("perf_cold_nested: %0d cycles misses the target of 2600", latency[0]));
    end
    if (latency[1] != 0)
      $display("perf_cold_nested: %0d cycles with A and D clear, %0d reads (no target)", latency[1], reads[1]);
    else
      tb_fail("perf_cold_nested: the walk with A and D clear returned no translation");
  endtask

  // Warm Sv48 over Sv57x4 walks make one dependent read in each stage (DR-14)
  task automatic t_perf_warm_sv57x4();
    ctx_t c;
    longint unsigned base;
    longint unsigned gbase;
    longint unsigned first;
    int unsigned walks;
    int unsigned s1_reads;
    int unsigned s2_reads;
    int unsigned other_reads;
    int unsigned steps;
    int unsigned bad;
    longint unsigned total_latency;
    walks = knob("WALKS", 32);
    mem_setup(100, 1, 0, 0);
    bring_up();
    c = nested_ctx(0, ALB_S1_SV48, ALB_S2_SV57X4, 1, 0);
    base = slot_va(ALB_S1_SV48, 9);
    gbase = 64'h0000_0123_4560_0000;
    for (int p = 0; p < 512; p++) begin
      s1_leaf(c, base + (64'(p) << 12), ALB_SIZE_4K, (gbase >> 12) + 64'(p), PTE_V | PTE_RWX | PTE_AD);
      s2_leaf(c, gbase + (64'(p) << 12), ALB_SIZE_4K, 64'h5_0000 + 64'(p), PTE_V | PTE_RWX | PTE_U | PTE_AD);
    end
    nexpect(0, 0, base, ALB_ACC_READ, 0, 64'h5_0000, ALB_SIZE_4K, ALB_SIZE_4K);
    wait_idle("perf_warm_sv57x4 warm-up");

    // One walk at a time, each on its own PTE lines in both stages. Reads issued landed one read
    // latency of the first read of a step belong to that step, so a read made beside another is
    // counted but not as a dependent one.
    s1_reads = 0;
    s2_reads = 0;
    other_reads = 0;
    steps = 0;
    bad = 0;
    total_latency = 0;
    for (int w = 1; w <= int'(walks) && w < 64; w++) begin
      int unsigned step_count;
      bit step_s1[4];
      bit step_s2[4];
      longint unsigned step_start;
      u_mem.ar_rise_addrs.delete();
      u_mem.ar_rise_cycles.delete();
      nexpect(0, 0, base + (64'(8 * w) << 12), ALB_ACC_READ, 0, 64'h5_0000 + 64'(8 * w), ALB_SIZE_4K, ALB_SIZE_4K);
      wait_idle("perf_warm_sv57x4 walk");
      total_latency += u_cli.last_latency[0];
      step_count = 0;
      step_s1 = '{default: 0};
      step_s2 = '{default: 0};
      step_start = 0;
      foreach (u_mem.ar_rise_addrs[i]) begin
        if (step_count == 0 || u_mem.ar_rise_cycles[i] >= step_start + u_mem.latency) begin
          step_count++;
          step_start = u_mem.ar_rise_cycles[i];
        end
        if (u_mem.ar_rise_addrs[i] >= GUEST_OFFSET) begin
          s1_reads++;
          if (step_count <= 4) step_s1[step_count-1] = 1;
        end else if (u_mem.ar_rise_addrs[i] >= TABLE_BASE && u_mem.ar_rise_addrs[i] < GUEST_TABLE_BASE) begin
          s2_reads++;
          if (step_count <= 4) step_s2[step_count-1] = 1;
        end else begin
          other_reads++;
        end
      end
      steps += step_count;
      if (step_count != 2 || !step_s1[0] || !step_s2[1]) begin
        bad++;
        foreach (u_mem.ar_rise_addrs[i])
          $display("perf_warm_sv57x4: walk %0d read %0d at %h, cycle %0d", w, i, u_mem.ar_rise_addrs[i], u_mem.ar_rise_cycles[i]);
      end
    end
    walks = walks < 63 ? walks : 63;
    $display("perf_warm_sv57x4: %0d warm walks, %.2f dependent reads per walk, %.2f first-stage and %.2f second-stage reads per walk, %0d other reads, %.1f cycles per walk",
             walks, real'(steps) / real'(walks), real'(s1_reads) / real'(walks), real'(s2_reads) / real'(walks),
             other_reads, real'(total_latency) / real'(walks));
    if (bad != 0)
      tb_fail($sformatf("perf_warm_sv57x4: %0d of %0d warm walks did not make one dependent first-stage read and then one second-stage read", bad, walks));
  endtask

  // Nested walks hitting the walk cache in both stages (DR-7, no target)
  task automatic t_nested_throughput();
    int unsigned modes[3][2];
    int unsigned tables;
    int unsigned walks;
    longint unsigned page_list[$];
    int unsigned page_ctx[$];
    longint unsigned base;
    longint unsigned gbase;
    ctx_t c;
    int unsigned k;
    modes = '{'{1, 1}, '{2, 2}, '{2, 3}};
    tables = knob("LEAF_TABLES", 12);
    walks = knob("WALKS", 4000);
    mem_setup(100, 1, 0, 0);
    bring_up();
    for (int m = 0; m < 3; m++) begin
      c = nested_ctx(m, modes[m][0], modes[m][1], 1, 0);
      base = slot_va(modes[m][0], 8);
      for (int t = 0; t < int'(tables) / 3; t++) begin
        gbase = (64'h1 << 32) + (64'(t) << 21);
        for (int p = 0; p < 512; p++) begin
          s1_leaf(c, base + (64'(t) << 21) + (64'(p) << 12), ALB_SIZE_4K, (gbase >> 12) + 64'(p), PTE_V | PTE_RWX | PTE_AD);
          s2_leaf(c, gbase + (64'(p) << 12), ALB_SIZE_4K, rand_ppn(0), PTE_V | PTE_RWX | PTE_U | PTE_AD);
          if (p != 0) begin
            page_list.push_back(base + (64'(t) << 21) + (64'(p) << 12));
            page_ctx.push_back(m);
          end
        end
        send(rr_client(), m, base + (64'(t) << 21), ALB_ACC_READ);
      end
    end
    wait_idle("nested_throughput warm-up");
    for (int i = page_list.size() - 1; i > 0; i--) begin
      longint unsigned tv;
      int unsigned tc;
      k = brand(i + 1);
      tv = page_list[i];
      page_list[i] = page_list[k];
      page_list[k] = tv;
      tc = page_ctx[i];
      page_ctx[i] = page_ctx[k];
      page_ctx[k] = tc;
    end
    if (walks > page_list.size()) walks = page_list.size();
    u_cli.clear_stats();
    for (int w = 0; w < int'(walks); w++) send(w % ALB_NCLI, page_ctx[w], page_list[w] | 64'(brand(4096)), brand(3));
    wait_idle("nested_throughput");
    if (u_cli.fault_count[0] != walks) tb_fail($sformatf("nested_throughput: %0d of %0d walks translated", u_cli.fault_count[0], walks));
    $display("nested_throughput: %.2f cycles per walk over %0d walks (no target)",
             real'(u_cli.last_rsp_cycle - u_cli.first_accept_cycle) / real'(walks), walks);
  endtask

  // ---------------------------------------------------------------------------
  // Snooped rewrites under nested radix walks

  // Note a word that the agent may rewrite, once
  function automatic void nsnoop_target(longint unsigned addr, ref bit noted[longint unsigned]);
    if (noted.exists(addr)) return;
    noted[addr] = 1;
    coh_slot.push_back(addr);
    coh_word.push_back(mem_read(addr));
  endfunction

  // Random nested radix traffic while the agent rewrites first-stage leaves and pointers, the
  // second-stage leaves of guest table pages and of final pages, and context entries. Pointers and
  // context entries are broken and put back by the coherence rewriter. Leaves switch between two
  // words that both translate: a first-stage leaf moves its page to another guest slot backed by the
  // second stage, a table page moves to a host copy whose leaves have X toggled, and a final page
  // moves to another host page.
  task automatic t_nested_snoop();
    int unsigned s1modes[$];
    int unsigned s2modes[$];
    bit noted[longint unsigned];
    bit table_noted[longint unsigned];
    longint unsigned table_pages[$];
    int unsigned table_ctx[$];
    ctx_t c;
    int unsigned size;
    int unsigned s2size;
    longint unsigned va;
    longint unsigned gpa;
    longint unsigned gpa_alt;
    longint unsigned slot;
    longint unsigned table_gpa;
    longint unsigned host;
    longint unsigned copy;
    longint unsigned word;
    longint unsigned req_va;
    longint unsigned req_gpa;
    bit [7:0] f1;
    bit [7:0] f2;
    if (knob("S2MODE", 0) != 0) begin
      s1modes = '{ALB_S1_SV39, ALB_S1_SV48, ALB_S1_SV57, ALB_S1_SV48};
      for (int m = 0; m < 4; m++) s2modes.push_back(knob("S2MODE", 0));
    end else begin
      s1modes = '{ALB_S1_SV39, ALB_S1_SV48, ALB_S1_SV57, ALB_S1_SV48, ALB_S1_SV39, ALB_S1_SV57};
      s2modes = '{ALB_S2_SV39X4, ALB_S2_SV48X4, ALB_S2_SV57X4, ALB_S2_SV39X4, ALB_S2_SV57X4, ALB_S2_SV48X4};
    end
    coh_bring_up(knob("LAT", 100), 1, 1, 10, 50);
    u_snp.snoop_always = knob("ALWAYS", 0) != 0;
    u_snp.observe_pct = knob("OBSERVE", 3);
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 3);
      u_cli.drain_pct[i] = 50 + brand(50);
    end
    coh_slot.delete();
    coh_word.delete();
    hs_word_addr.delete();
    hs_word_a.delete();
    hs_word_b.delete();
    hs_word_on_b.delete();

    // Build the contexts, noting the words to rewrite before any walk reads them
    for (int unsigned id = 0; id < s1modes.size(); id++) begin
      c = nested_ctx(id, s1modes[id], s2modes[id], brand(2), brand(2));
      tb.ctxs[id] = c;
      nsnoop_target(CTX_TABLE_BASE + 64 * 64'(id), noted);
      for (int p = 0; p < knob("PAGES", 10); p++) begin
        size = brand(s1_top_size(c.s1mode) == ALB_SIZE_1G ? 4 : 5);
        s2size = brand(s2_top_size(c.s2mode) == ALB_SIZE_1G ? 4 : 5);
        gpa = alloc_gpa(id, size, s2size == ALB_SIZE_512G);
        gpa_alt = alloc_gpa(id, size, s2size == ALB_SIZE_512G);
        if (c.s2mode == ALB_S2_SV39X4 && gpa_alt >= (64'h1 << 41)) continue;
        va = canon(64'(p + 1) << (size == ALB_SIZE_512G ? 39 : 30), c.s1mode);
        f1 = PTE_V | PTE_AD | (c.umode ? PTE_U : 8'h0);
        case (brand(8))
          0: f1 |= PTE_R;
          1: f1 |= PTE_R | PTE_W;
          2: f1 |= PTE_X;
          default: f1 |= PTE_RWX;
        endcase
        if (brand(100) < 15) f1 &= ~PTE_D;
        s1_leaf(c, va, size, (gpa >> 12) | (size == ALB_SIZE_64K ? 64'h8 : 64'h0), f1);

        // Leaf that moves the page to the other guest slot
        slot = s1_slot(c, va, int'(level_of_size(size)));
        word = mem_read(slot);
        hs_target(slot, word, word ^ make_pte((gpa ^ gpa_alt) >> 12, 8'h0));

        // Pointers above the leaf, and the table pages on the path
        for (int level = int'(level_of_size(size)); level <= top_level(c.s1mode); level++) begin
          slot = s1_slot(c, va, level);
          if (level > int'(level_of_size(size)) && brand(3) == 0) nsnoop_target(slot, noted);
          table_gpa = (slot - GUEST_OFFSET) & ~64'hFFF;
          if (!table_noted.exists(table_gpa) && brand(2) == 0) begin
            table_noted[table_gpa] = 1;
            table_pages.push_back(table_gpa);
            table_ctx.push_back(id);
          end
        end

        // Final pages of a few requests inside the page, backed in both guest slots
        for (int q = 0; q < 2; q++) begin
          req_va = va | (q == 0 ? 64'h0 : brand64() & ((64'h1 << shift_of(size)) - 1) & ~64'hFFF);
          for (int alt = 0; alt < 2; alt++) begin
            req_gpa = page_ppn((alt == 0 ? gpa : gpa_alt) >> 12, size, req_va) << 12;
            slot = s2_slot(c, req_gpa, int'(level_of_size(s2size)));
            if (mem_read(slot) != 0) continue;
            f2 = PTE_V | PTE_RWX | PTE_U | PTE_AD;
            if (brand(100) < 15) f2 &= ~PTE_D;
            s2_leaf(c, req_gpa, s2size, rand_ppn(s2size), f2);
            word = mem_read(slot);
            if (knob("BUILD_TRACE", 0) != 0)
              $display("nested_snoop: ctx %0d va %h size %0d first-stage flags %h, guest page %h (%s slot) size %0d second-stage leaf %h = %h",
                       id, req_va, size, f1, req_gpa, alt == 0 ? "first" : "other", s2size, slot, word);
            hs_target(slot, word, (word & ~make_pte(64'hFFF_FFFF_FFFF, 8'h0)) | make_pte(rand_ppn(s2size), 8'h0));
          end
          tb.pool_ctx.push_back(id);
          tb.pool_va.push_back(req_va);
          tb.pool_size.push_back(ALB_SIZE_4K);
        end
      end
      // One second-stage pointer above the guest table pages
      nsnoop_target(s2_slot(c, GUEST_TABLE_BASE, 1), noted);
    end

    // Table pages move to host copies with X toggled in their leaves, taken once every table is built
    foreach (table_pages[k]) begin
      c = nctx[table_ctx[k]];
      slot = s2_slot(c, table_pages[k], 0);
      word = mem_read(slot);
      host = ((word >> 10) & 64'hFFF_FFFF_FFFF) << 12;
      copy = alloc_pages(1, 1);
      for (int unsigned i = 0; i < 512; i++) begin
        longint unsigned pte;
        pte = mem_read(host + 8 * i);
        mem_write(copy + 8 * i, (pte[0] && pte[3:1] != 0) ? pte ^ 64'(PTE_X) : pte);
      end
      hs_target(slot, word, make_pte(copy >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD));
    end
    $display("nested_snoop: %0d contexts, %0d pages in the pool, %0d words to break, %0d words to switch",
             s1modes.size(), tb.pool_va.size(), coh_slot.size(), hs_word_addr.size());

    coh_done = 0;
    hs_traffic_done = 0;
    fork
      begin
        coh_traffic(knob("N", 3000), "nested_snoop");
        coh_done = 1;
        hs_traffic_done = 1;
      end
      coh_rewriter(knob("BREAKGAP", 300));
      hs_rewriter(knob("RWGAP", 40));
    join
    wait_idle("nested_snoop");
    u_snp.stream_pct = 0;
    u_snp.observe_pct = 0;
    agent_idle("nested_snoop");
    for (int k = 0; k < 8; k++) $display("nested_snoop: %0d responses with fault %0d", u_cli.fault_count[k], k);
    for (int s = 0; s < 5; s++) $display("nested_snoop: %0d translations of size %0d", u_cli.size_count[s], s);
    agent_report("nested_snoop");
    if (u_snp.invalidates_sent == 0) tb_fail("nested_snoop: no invalidating snoop was sent");
  endtask

  // Sweep monitor: first AR and first read beat of one line, and the last response
  localparam int NSW_IDS = 1 << ALB_AXI_ID_W;
  longint unsigned nsw_line;
  bit nsw_armed;
  longint unsigned nsw_ar_cycle;
  longint unsigned nsw_beat_cycle;
  longint unsigned nsw_read_line[NSW_IDS];
  int unsigned nsw_read_beats[NSW_IDS];
  longint unsigned nsw_last_read_beat;
  longint unsigned nsw_rsp_ppn;
  longint unsigned nsw_rsp_cycle;
  int unsigned nsw_rsp_fault;

  always @(posedge clk) begin
    if (m_axi_arvalid && m_axi_arready) begin
      nsw_read_line[m_axi_arid] = 64'(m_axi_araddr) >> 6;
      nsw_read_beats[m_axi_arid] = 0;
      if (nsw_armed && nsw_ar_cycle == 0 && (64'(m_axi_araddr) >> 6) == nsw_line) nsw_ar_cycle = cycle_now;
    end
    if (m_axi_rvalid && m_axi_rready && nsw_armed && nsw_beat_cycle == 0 && nsw_read_line[m_axi_rid] == nsw_line)
      nsw_beat_cycle = cycle_now;
    if (m_axi_rvalid && m_axi_rready) begin
      if (nsw_read_beats[m_axi_rid] == 0) nsw_last_read_beat = cycle_now;
      nsw_read_beats[m_axi_rid]++;
    end
    for (int i = 0; i < ALB_NCLI; i++)
      if (cl_rsp_valid[i]) begin
        nsw_rsp_ppn = 64'(cl_rsp_ppn[i*ALB_PPN_W+:ALB_PPN_W]);
        nsw_rsp_fault = int'(cl_rsp_fault[i*ALB_FAULT_W+:ALB_FAULT_W]);
        nsw_rsp_cycle = cycle_now;
      end
  end

  // Outcome of one cold walk of the sweep, times counted from the request's push
  typedef struct {
    longint unsigned ar;
    longint unsigned beat;
    longint unsigned ac;
    longint unsigned rsp;
    longint unsigned last_read;
    longint unsigned ppn;
    longint unsigned ppn_old;
    longint unsigned ppn_new;
    int unsigned fault;
    int unsigned reads;
  } nsw_result_t;

  // One cold walk of a fresh context. Kind 0 rewrites the first-stage pointer below the root, kind 1
  // the first-stage leaf, kind 2 the second-stage leaf of the page that holds the first-stage leaf
  // table and kind 3 the second-stage leaf of the final page, each so that the page moves. Kinds 0 to
  // 2 then rewrite a word that only the old path reads, so that a walk that kept the old line and read
  // that word afterwards returns a page that no image held. A negative delay makes no rewrite.
  task automatic nsw_walk(int unsigned id, int unsigned s1mode, int unsigned s2mode, int unsigned kind,
                          int delay, output nsw_result_t res);
    ctx_t c;
    longint unsigned va;
    longint unsigned gppn_old;
    longint unsigned gppn_new;
    longint unsigned gppn_bad;
    longint unsigned hppn_old;
    longint unsigned hppn_new;
    longint unsigned hppn_bad;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned follow_addr;
    longint unsigned follow_data;
    longint unsigned alt;
    longint unsigned slot;
    longint unsigned table_gpa;
    longint unsigned copy;
    longint unsigned start;
    int unsigned reads_before;
    int unsigned cr_before;
    int unsigned fault;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    int plevel;
    bit [7:0] f1;
    bit [7:0] f2;
    res = '{default: 0};
    c = nested_ctx(id, s1mode, s2mode, 0, 0);
    tb.ctxs[id] = c;
    va = 64'h0000_0012_3456_7000;
    f1 = PTE_V | PTE_RWX | PTE_AD;
    f2 = PTE_V | PTE_RWX | PTE_U | PTE_AD;
    gppn_old = alloc_gpa(id, ALB_SIZE_4K, 0) >> 12;
    gppn_new = alloc_gpa(id, ALB_SIZE_4K, 0) >> 12;
    gppn_bad = alloc_gpa(id, ALB_SIZE_4K, 0) >> 12;
    hppn_old = rand_ppn(ALB_SIZE_4K);
    hppn_new = rand_ppn(ALB_SIZE_4K);
    hppn_bad = rand_ppn(ALB_SIZE_4K);
    s1_leaf(c, va, ALB_SIZE_4K, gppn_old, f1);
    s2_leaf(c, gppn_old << 12, ALB_SIZE_4K, hppn_old, f2);
    s2_leaf(c, gppn_new << 12, ALB_SIZE_4K, hppn_new, f2);
    s2_leaf(c, gppn_bad << 12, ALB_SIZE_4K, hppn_bad, f2);
    follow_addr = 0;
    follow_data = 0;
    case (kind)
      0: begin
        // Pointer below the root, switched to a fresh subtree that maps the new guest page
        plevel = top_level(s1mode) - 1;
        addr = s1_slot(c, va, plevel);
        use_ctx(c);
        alt = alloc_guest_table();
        slot = plevel == 1 ? alt + GUEST_OFFSET + 8 * 64'(table_index(va, 0, 0, 0))
                           : pte_slot(alt >> 12, plevel - 1, 0, 1, va, 0);
        mem_write(slot, make_pte(gppn_new, f1));
        data = make_pte(alt >> 12, PTE_V);
        follow_addr = s1_slot(c, va, 0);
        follow_data = make_pte(gppn_bad, f1);
      end
      1: begin
        addr = s1_slot(c, va, 0);
        data = make_pte(gppn_new, f1);
        follow_addr = s2_slot(c, gppn_old << 12, 0);
        follow_data = make_pte(hppn_bad, f2);
      end
      2: begin
        // Leaf table page moved to a host copy whose entry maps the new guest page
        slot = s1_slot(c, va, 0);
        table_gpa = (slot - GUEST_OFFSET) & ~64'hFFF;
        copy = alloc_pages(1, 1);
        for (int unsigned i = 0; i < 512; i++) mem_write(copy + 8 * i, mem_read(table_gpa + GUEST_OFFSET + 8 * i));
        mem_write(copy + (slot & 64'hFFF), make_pte(gppn_new, f1));
        addr = s2_slot(c, table_gpa, 0);
        data = make_pte(copy >> 12, PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD);
        follow_addr = slot;
        follow_data = make_pte(gppn_bad, f1);
      end
      default: begin
        addr = s2_slot(c, gppn_old << 12, 0);
        data = make_pte(hppn_new, f2);
      end
    endcase
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, fault, res.ppn_old, size, span, perm));
    if (fault != 0 || res.ppn_old != hppn_old)
      tb_fail($sformatf("nested_snoop_sweep: model gives fault %0d ppn %h before the rewrite, the test built %h (%s)",
                        fault, res.ppn_old, hppn_old, alb_model_last_error()));

    // Arm the monitor on the rewritten line, send one read and rewrite after the delay
    nsw_line = addr >> 6;
    nsw_ar_cycle = 0;
    nsw_beat_cycle = 0;
    nsw_rsp_cycle = 0;
    nsw_armed = 1;
    reads_before = u_mem.reads_seen;
    cr_before = u_snp.cr_count;
    start = cycle_now;
    send(rr_client(), id, va | 64'h5A8, ALB_ACC_READ);
    fork
      begin
        if (delay >= 0) begin
          wait_cycles(delay);
          agent_write(addr, data);
          while (u_snp.cr_count == cr_before) @(posedge clk);
          res.ac = u_snp.last_ac_cycle - start;
          if (follow_addr != 0) agent_write(follow_addr, follow_data);
        end
      end
      wait_idle($sformatf("nested_snoop_sweep: context %0d", id));
    join
    agent_idle("nested_snoop_sweep");
    nsw_armed = 0;
    res.ar = nsw_ar_cycle == 0 ? 0 : nsw_ar_cycle - start;
    res.beat = nsw_beat_cycle == 0 ? 0 : nsw_beat_cycle - start;
    res.rsp = nsw_rsp_cycle - start;
    res.last_read = nsw_last_read_beat - start;
    res.ppn = nsw_rsp_ppn;
    res.fault = nsw_rsp_fault;
    res.reads = u_mem.reads_seen - reads_before;
    if (nsw_ar_cycle == 0) tb_fail($sformatf("nested_snoop_sweep: context %0d never read line %h", id, addr & ~64'h3F));
    void'(alb_model_expect(id, va, ALB_ACC_READ, cycle_now, fault, res.ppn_new, size, span, perm));
    if (delay >= 0 && (fault != 0 || res.ppn_new == res.ppn_old || res.ppn_new == hppn_bad))
      tb_fail($sformatf("nested_snoop_sweep: model gives fault %0d ppn %h after the rewrite, before it %h (%s)", fault,
                        res.ppn_new, res.ppn_old, alb_model_last_error()));
  endtask

  // Cold nested walks with one line rewritten at delays swept from before its read to after its use
  task automatic t_nested_snoop_sweep();
    int unsigned s1modes[2];
    int unsigned s2modes[2];
    string kind_name[4];
    nsw_result_t cal;
    nsw_result_t res;
    int unsigned id;
    int unsigned lat;
    int first;
    int last;
    int step;
    int delays[$];
    int unsigned walks[4];
    int unsigned before_read[4];
    int unsigned landed[4];
    int unsigned replayed[4];
    int unsigned stale[4];
    int unsigned total_landed;
    s1modes = '{ALB_S1_SV48, ALB_S1_SV39};
    s2modes = '{ALB_S2_SV48X4, ALB_S2_SV57X4};
    kind_name = '{"first-stage pointer", "first-stage leaf", "second-stage leaf of the leaf table page",
                  "second-stage leaf of the final page"};
    lat = knob("LAT", 30);
    coh_bring_up(lat, 0, 0, 0, 100);
    u_snp.snoop_always = 1;
    apb_write(ALB_REG_CTX_NUM, 4096);
    walks = '{default: 0};
    before_read = '{default: 0};
    landed = '{default: 0};
    replayed = '{default: 0};
    stale = '{default: 0};
    id = 0;
    for (int pair = 0; pair < 2; pair++)
      for (int unsigned kind = 0; kind < 4; kind++) begin
        // Time the line's read and the response on a walk without a rewrite
        nsw_walk(id, s1modes[pair], s2modes[pair], kind, -1, cal);
        id++;
        $display("nested_snoop_sweep: mode %0d over %0d, %s: line read at %0d, first beat at %0d, response at %0d, %0d reads",
                 s1modes[pair], s2modes[pair], kind_name[kind], cal.ar, cal.beat, cal.rsp, cal.reads);

        // Coarse delays from before the read to well after it, and every cycle around the first beat
        delays.delete();
        step = knob("STEP", 0) != 0 ? knob("STEP", 0) : (lat + 3) / 4;
        first = int'(cal.ar) - 2 * int'(lat);
        last = int'(cal.beat) + 3 * int'(lat);
        if (first < 0) first = 0;
        for (int d = first; d <= last; d += step) delays.push_back(d);
        for (int d = int'(cal.beat) - 4; d <= int'(cal.beat) + 6; d++) if (d >= 0) delays.push_back(d);
        if (int'(cal.rsp) > last) for (int d = int'(cal.rsp) - 6; d <= int'(cal.rsp) + 2; d += 2) delays.push_back(d);

        foreach (delays[k]) begin
          nsw_walk(id, s1modes[pair], s2modes[pair], kind, delays[k], res);
          id++;
          walks[kind]++;
          if (res.beat == 0 || res.ac <= res.beat) before_read[kind]++;
          if (res.beat != 0 && res.beat < res.ac && res.ac < res.rsp) begin
            landed[kind]++;
            if (res.fault == 0 && res.ppn == res.ppn_new) replayed[kind]++;
            if (res.fault == 0 && res.ppn == res.ppn_old) stale[kind]++;
            // The first beat of the walk's last read is its commit point at the latest
            if (res.fault == 0 && res.ppn == res.ppn_old && res.ac + 2 < res.last_read)
              tb_fail($sformatf("nested_snoop_sweep: context %0d, %s: AC at %0d after the line's data at %0d and before the last read's data at %0d, but the walk returned the old page %h",
                                id - 1, kind_name[kind], res.ac, res.beat, res.last_read, res.ppn));
          end
          if (knob("SWEEP_TRACE", 0) != 0)
            $display("nested_snoop_sweep: kind %0d delay %0d: read %0d beat %0d AC %0d last read %0d response %0d ppn %h (old %h new %h), %0d reads",
                     kind, delays[k], res.ar, res.beat, res.ac, res.last_read, res.rsp, res.ppn, res.ppn_old, res.ppn_new,
                     res.reads);
        end
      end

    // Totals per rewritten line
    total_landed = 0;
    for (int kind = 0; kind < 4; kind++) begin
      $display("nested_snoop_sweep: %s: %0d walks, %0d rewrites before the line's data, %0d inside the walk after its use, of which %0d returned the new page and %0d the old one",
               kind_name[kind], walks[kind], before_read[kind], landed[kind], replayed[kind], stale[kind]);
      total_landed += landed[kind];
      if (kind < 3 && landed[kind] == 0)
        tb_fail($sformatf("nested_snoop_sweep: no rewrite of the %s landed inside a walk", kind_name[kind]));
    end
    if (total_landed == 0) tb_fail("nested_snoop_sweep: no rewrite landed inside a walk");
    agent_report("nested_snoop_sweep");
  endtask

  // Start each test from an initial block of its own, so that every test is compiled as a
  // separate coroutine rather than inlined into one
  initial begin : run_mode_matrix
    wait (test_go);
    if (test_name == "mode_matrix") begin
      test_found = 1'b1;
      t_mode_matrix();
      test_done = 1'b1;
    end
  end

  initial begin : run_host_guest_alias
    wait (test_go);
    if (test_name == "host_guest_alias") begin
      test_found = 1'b1;
      t_host_guest_alias();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_ad_guest_table
    wait (test_go);
    if (test_name == "nested_ad_guest_table") begin
      test_found = 1'b1;
      t_nested_ad_guest_table();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_s2_fault_gpa
    wait (test_go);
    if (test_name == "nested_s2_fault_gpa") begin
      test_found = 1'b1;
      t_nested_s2_fault_gpa();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_misaligned_skip
    wait (test_go);
    if (test_name == "nested_misaligned_skip") begin
      test_found = 1'b1;
      t_nested_misaligned_skip();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_joins
    wait (test_go);
    if (test_name == "nested_joins") begin
      test_found = 1'b1;
      t_nested_joins();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_soak
    wait (test_go);
    if (test_name == "nested_soak") begin
      test_found = 1'b1;
      t_nested_soak();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_joins
    wait (test_go);
    if (test_name == "hashed_joins") begin
      test_found = 1'b1;
      t_hashed_joins();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_snoop
    wait (test_go);
    if (test_name == "hashed_snoop") begin
      test_found = 1'b1;
      t_hashed_snoop();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_soak
    wait (test_go);
    if (test_name == "hashed_soak") begin
      test_found = 1'b1;
      t_hashed_soak();
      test_done = 1'b1;
    end
  end

  initial begin : run_hash_loop
    wait (test_go);
    if (test_name == "hash_loop") begin
      test_found = 1'b1;
      t_hash_loop();
      test_done = 1'b1;
    end
  end

  initial begin : run_hash_bound
    wait (test_go);
    if (test_name == "hash_bound") begin
      test_found = 1'b1;
      t_hash_bound();
      test_done = 1'b1;
    end
  end

  initial begin : run_hash_probe_order
    wait (test_go);
    if (test_name == "hash_probe_order") begin
      test_found = 1'b1;
      t_hash_probe_order();
      test_done = 1'b1;
    end
  end

  initial begin : run_hash_chain_compact
    wait (test_go);
    if (test_name == "hash_chain_compact") begin
      test_found = 1'b1;
      t_hash_chain_compact();
      test_done = 1'b1;
    end
  end

  initial begin : run_perf_cold_nested
    wait (test_go);
    if (test_name == "perf_cold_nested") begin
      test_found = 1'b1;
      t_perf_cold_nested();
      test_done = 1'b1;
    end
  end

  initial begin : run_perf_warm_sv57x4
    wait (test_go);
    if (test_name == "perf_warm_sv57x4") begin
      test_found = 1'b1;
      t_perf_warm_sv57x4();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_throughput
    wait (test_go);
    if (test_name == "nested_throughput") begin
      test_found = 1'b1;
      t_nested_throughput();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_snoop
    wait (test_go);
    if (test_name == "nested_snoop") begin
      test_found = 1'b1;
      t_nested_snoop();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_snoop_sweep
    wait (test_go);
    if (test_name == "nested_snoop_sweep") begin
      test_found = 1'b1;
      t_nested_snoop_sweep();
      test_done = 1'b1;
    end
  end
