// Tests, included in module tb

  localparam int unsigned R = ALB_ACC_READ;
  localparam int unsigned W = ALB_ACC_WRITE;
  localparam int unsigned X = ALB_ACC_EXEC;

  ctx_t ctxs[int unsigned];

  // Pages of the random tests
  int unsigned pool_ctx[$];
  longint unsigned pool_va[$];
  int unsigned pool_size[$];
  int unsigned next_client;

  function automatic int unsigned rr_client();
    next_client = (next_client + 1) % ALB_NCLI;
    return next_client;
  endfunction

  function automatic int unsigned mode_of(string name);
    case (name)
      "sv39": return ALB_S1_SV39;
      "sv48": return ALB_S1_SV48;
      "sv57": return ALB_S1_SV57;
      default: begin
        tb_fail($sformatf("unknown mode %s", name));
        return ALB_S1_SV39;
      end
    endcase
  endfunction

  function automatic string mode_name(int unsigned mode);
    case (mode)
      ALB_S1_SV39: return "sv39";
      ALB_S1_SV48: return "sv48";
      ALB_S1_SV57: return "sv57";
      default: return "other";
    endcase
  endfunction

  // Reset, program the registers and set default agents
  task automatic bring_up(int unsigned ctx_num = 64, bit enable = 1);
    client_setup(0, 15, 100, 100);
    reset_block(8);
    configure(ctx_num, enable);
  endtask

  // VA of 1 GiB slot k for a mode, canonical
  function automatic longint unsigned slot_va(int unsigned mode, longint unsigned k);
    return canon(k << 30, mode);
  endfunction

  // Map a page and note it for random requests
  function automatic void pool_map(int unsigned id, longint unsigned va, int unsigned size,
                                   bit [7:0] flags);
    map_page(ctxs[id], va, size, rand_ppn(size), flags);
    pool_ctx.push_back(id);
    pool_va.push_back(va);
    pool_size.push_back(size);
  endfunction

  // Random request over the page pool
  function automatic req_t pool_request(int unsigned unmapped_pct);
    req_t r;
    int unsigned k;
    int unsigned mode;
    r = '{default: 0};
    k = brand(pool_va.size());
    r.ctxid = 16'(pool_ctx[k]);
    r.acc = 2'(brand(100) < 3 ? 3 : brand(3));
    r.va = pool_va[k] | (brand64() & ((64'h1 << shift_of(pool_size[k])) - 1));
    mode = ctxs[pool_ctx[k]].s1mode;
    if (brand(100) < unmapped_pct) begin
      if (mode >= 1 && mode <= 3) r.va = canon(brand64(), mode);
      else r.va = brand64() & 64'h00FF_FFFF_FFFF_FFFF;
      if (brand(100) < 10) r.va = brand64();
    end
    return r;
  endfunction

  // A world of contexts with random pages and some faulty ones
  task automatic build_random_world(int unsigned pages_per_ctx, bit with_faults);
    bit [7:0] flags;
    int unsigned size;
    int unsigned mode;
    longint unsigned va;
    int unsigned used[int unsigned];
    longint unsigned slot;
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    ctxs[1] = new_radix_ctx(1, ALB_S1_SV48, 0, 0, 1);
    ctxs[2] = new_radix_ctx(2, ALB_S1_SV57, 0, 1, 1);
    ctxs[3] = new_radix_ctx(3, ALB_S1_SV39, 0, 0, 0);
    ctxs[4] = ctx_default();
    ctxs[4].umode = 1;
    write_ctx(4, ctxs[4]);
    pool_ctx.push_back(4);
    pool_va.push_back(64'h0000_1234_5678_9000);
    pool_size.push_back(ALB_SIZE_1G);
    ctxs[5] = ctx_default();
    ctxs[5].v = 0;
    write_ctx(5, ctxs[5]);
    pool_ctx.push_back(5);
    pool_va.push_back(64'h0000_0000_4000_0000);
    pool_size.push_back(ALB_SIZE_4K);
    for (int unsigned id = 0; id < 4; id++) begin
      mode = ctxs[id].s1mode;
      used.delete();
      for (int unsigned p = 0; p < pages_per_ctx; p++) begin
        // One leaf or a run of 4 KiB pages per 1 GiB slot, a few 512 GiB pages
        if (mode != ALB_S1_SV39 && brand(100) < 4) begin
          slot = 64'(brand(200) + 8);
          if (used.exists(32'(slot + 100000))) continue;
          used[32'(slot + 100000)] = 1;
          va = canon(slot << 39, mode);
          size = ALB_SIZE_512G;
        end else begin
          slot = 64'(brand(500) + 1);
          if (used.exists(32'(slot))) continue;
          used[32'(slot)] = 1;
          size = brand(4);
          va = slot_va(mode, slot) | ((brand64() & 64'h3FFF_FFFF) & ~((64'h1 << shift_of(size)) - 1));
        end
        flags = PTE_V | PTE_A | PTE_D;
        case (brand(6))
          0: flags |= PTE_R;
          1: flags |= PTE_R | PTE_W;
          2: flags |= PTE_X;
          3: flags |= PTE_R | PTE_X;
          default: flags |= PTE_RWX;
        endcase
        if (ctxs[id].umode ^ (brand(100) < 5)) flags |= PTE_U;
        if (brand(2)) flags |= PTE_G;
        if (brand(100) < 30) flags &= ~PTE_D;
        if (brand(100) < 20) flags &= ~PTE_A;
        if (with_faults && brand(100) < 8) begin
          case (brand(3))
            0: flags &= ~PTE_V;
            1: flags = (flags & ~PTE_R) | PTE_W;
            default: flags = flags;
          endcase
        end
        if (size == ALB_SIZE_4K) begin
          for (int unsigned k = 0; k < 1 + brand(12); k++)
            pool_map(id, (va & ~64'h1F_FFFF) | (64'((va >> 12) + k) & 64'h1FF) << 12, size, flags);
        end else begin
          pool_map(id, va, size, flags);
        end
        if (with_faults && brand(100) < 4) begin
          // Misaligned or reserved-bit leaf in the same slot
          longint unsigned fault_va;
          fault_va = slot_va(mode, slot) ^ (64'h1 << 29);
          if (size != ALB_SIZE_1G && size != ALB_SIZE_512G) begin
            mem_write(s1_slot(ctxs[id], fault_va, 1),
                      make_pte(rand_ppn(ALB_SIZE_4K) | 64'h1, PTE_V | PTE_RWX | PTE_AD) |
                      (brand(2) ? 64'h1 << 54 : 64'h0));
            pool_ctx.push_back(id);
            pool_va.push_back(fault_va & ~64'h1F_FFFF);
            pool_size.push_back(ALB_SIZE_2M);
          end
        end
      end
    end
  endtask

  // Random traffic over the pool
  task automatic random_traffic(int unsigned count, int unsigned unmapped_pct, string what);
    int unsigned sent;
    sent = 0;
    while (sent < count) begin
      for (int i = 0; i < ALB_NCLI && sent < count; i++) begin
        if (u_cli.queue[i].size() < 4) begin
          u_cli.push(i, pool_request(unmapped_pct));
          sent++;
        end
      end
      @(posedge clk);
      if (sent % 1000 == 0) $display("[%0d] %s: %0d of %0d requests queued", cycle_now, what, sent, count);
    end
    wait_idle(what);
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests

  task automatic t_smoke();
    longint unsigned va;
    longint unsigned ppn;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 8; p++) begin
      va = 64'h0000_0000_4000_0000 + 64'(p) * 4096;
      ppn = 64'h12340 + 64'(p);
      map_page(ctxs[0], va, ALB_SIZE_4K, ppn, PTE_V | PTE_RWX | PTE_AD);
    end
    for (int i = 0; i < ALB_NCLI; i++)
      for (int k = 0; k < 4; k++) begin
        va = 64'h0000_0000_4000_0000 + 64'((i + k) % 8) * 4096 + 64'h123;
        send_expect(i, 0, va, k % 3, 0, 64'h12340 + 64'((i + k) % 8));
      end
    wait_idle("smoke");
  endtask

  task automatic t_page_sizes();
    longint unsigned va;
    longint unsigned ppn;
    longint unsigned off;
    int unsigned mode;
    bit [7:0] flags;
    bring_up();
    for (int unsigned id = 0; id < 3; id++) begin
      mode = id + 1;
      ctxs[id] = new_radix_ctx(id, mode, 0, 0, id == 1);
      flags = PTE_V | PTE_RWX | PTE_AD | (id == 1 ? PTE_U : 8'h0);
      for (int unsigned size = 0; size <= 4; size++) begin
        if (size == ALB_SIZE_512G && mode == ALB_S1_SV39) continue;
        va = size == ALB_SIZE_512G ? canon(64'h5 << 39, mode) : slot_va(mode, 64'(size + 3));
        ppn = rand_ppn(size);
        map_page(ctxs[id], va, size, ppn, flags);
        for (int k = 0; k < 4; k++) begin
          off = k == 0 ? 0 : (brand64() & ((64'h1 << shift_of(size)) - 1));
          if (k == 3) off = (64'h1 << shift_of(size)) - 1;
          send_expect(rr_client(), id, va | off, k % 3, 0, page_ppn(ppn, size, va | off));
        end
      end
      // Negative half of the address space
      va = canon(64'h1 << (mode == 1 ? 38 : mode == 2 ? 47 : 56), mode) | (64'h7 << 30);
      ppn = rand_ppn(ALB_SIZE_2M);
      map_page(ctxs[id], va, ALB_SIZE_2M, ppn, flags);
      send_expect(rr_client(), id, va | 64'h1_5000, R, 0, page_ppn(ppn, ALB_SIZE_2M, va | 64'h1_5000));
    end
    // A leaf at level 4 of Sv57
    mem_write(s1_slot(ctxs[2], 64'h9 << 48, 4), make_pte(0, PTE_V | PTE_RWX | PTE_AD | PTE_U));
    send_expect(rr_client(), 2, 64'h9 << 48, R, ALB_FAULT_PAGE, 0);
    wait_idle("page_sizes");
  endtask

  task automatic t_napot();
    longint unsigned va;
    longint unsigned ppn;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    va = 64'h0000_0000_8123_0000;
    ppn = 64'h4_5678;
    map_page(ctxs[0], va, ALB_SIZE_64K, ppn, PTE_V | PTE_RWX | PTE_AD);
    for (int k = 0; k < 16; k++) send_expect(rr_client(), 0, va | (64'(k) << 12), k % 3, 0, (ppn & ~64'hF) | 64'(k));
    // N with PPN[3:0] other than 1000, N at level 1, N on a non-leaf
    va = 64'h0000_0000_8124_0000;
    mem_write(s1_slot(ctxs[0], va, 0), make_pte(64'h4_5670, PTE_V | PTE_RWX | PTE_AD) | (64'h1 << 63));
    send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
    va = 64'h0000_0000_C000_0000;
    mem_write(s1_slot(ctxs[0], va, 1), make_pte(64'h4_5608, PTE_V | PTE_RWX | PTE_AD) | (64'h1 << 63));
    send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
    va = 64'h0000_0001_0000_0000;
    void'(s1_slot(ctxs[0], va, 0));
    mem_write(s1_slot(ctxs[0], va, 1), mem_read(s1_slot(ctxs[0], va, 1)) | (64'h1 << 63));
    send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
    wait_idle("napot");
  endtask

  // Every PTE check, each on its own 1 GiB slot
  task automatic t_faults();
    longint unsigned va;
    longint unsigned slot;
    int unsigned n;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 0, 0);
    ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, 0, 0, 1);
    ctxs[2] = new_radix_ctx(2, ALB_S1_SV48, 0, 0, 0);
    ctxs[3] = new_radix_ctx(3, ALB_S1_SV57, 0, 0, 0);
    n = 1;

    // Leaf checks at levels 0, 1 and 2
    for (int level = 0; level < 3; level++) begin
      longint unsigned base_ppn;
      base_ppn = level == 0 ? 64'h1000 : level == 1 ? 64'h20_0000 : 64'h400_0000;
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_R | PTE_X | PTE_AD));
      send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_W | PTE_AD));
      send_expect(rr_client(), 0, va, W, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_RWX | PTE_AD) | (64'h1 << (54 + level)));
      send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_RWX | PTE_AD) | (64'h1 << (61 + level % 2)));
      send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_X | PTE_AD));
      send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
      send_expect(rr_client(), 0, va, X, 0, page_ppn(base_ppn, level == 0 ? 0 : level + 1, va));
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_R | PTE_AD));
      send_expect(rr_client(), 0, va, W, ALB_FAULT_PAGE, 0);
      send_expect(rr_client(), 0, va, X, ALB_FAULT_PAGE, 0);
      send_expect(rr_client(), 0, va, 3, 0, page_ppn(base_ppn, level == 0 ? 0 : level + 1, va));
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_RWX | PTE_AD | PTE_U));
      send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[1], va, level), make_pte(base_ppn, PTE_V | PTE_RWX | PTE_AD));
      send_expect(rr_client(), 1, va, R, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_RWX | PTE_D));
      send_expect(rr_client(), 0, va, X, ALB_FAULT_PAGE, 0);
      va = slot_va(1, 64'(n++));
      mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn, PTE_V | PTE_RWX | PTE_A));
      send_expect(rr_client(), 0, va, W, ALB_FAULT_PAGE, 0);
      send_expect(rr_client(), 0, va, R, 0, page_ppn(base_ppn, level == 0 ? 0 : level + 1, va));
      if (level != 0) begin
        va = slot_va(1, 64'(n++));
        mem_write(s1_slot(ctxs[0], va, level), make_pte(base_ppn | 64'h1 << (level * 9 - 1), PTE_V | PTE_RWX | PTE_AD));
        send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
      end
    end

    // Non-leaf checks
    va = slot_va(1, 64'(n++));
    void'(s1_slot(ctxs[0], va, 0));
    mem_write(s1_slot(ctxs[0], va, 0), make_pte(64'h5000, PTE_V));
    send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
    for (int k = 0; k < 6; k++) begin
      va = slot_va(1, 64'(n++));
      map_page(ctxs[0], va, ALB_SIZE_4K, 64'h6000, PTE_V | PTE_RWX | PTE_AD);
      slot = s1_slot(ctxs[0], va, 1);
      case (k)
        0: mem_write(slot, mem_read(slot) | PTE_A);
        1: mem_write(slot, mem_read(slot) | PTE_D);
        2: mem_write(slot, mem_read(slot) | PTE_U);
        3: mem_write(slot, mem_read(slot) | (64'h1 << 63));
        4: mem_write(slot, mem_read(slot) | (64'h1 << 61));
        default: mem_write(slot, mem_read(slot) | (64'h1 << 60));
      endcase
      send_expect(rr_client(), 0, va, R, ALB_FAULT_PAGE, 0);
    end

    // Unmapped and non-canonical addresses
    send_expect(rr_client(), 0, slot_va(1, 400), R, ALB_FAULT_PAGE, 0);
    send_expect(rr_client(), 0, 64'h0000_0040_0000_0000, R, ALB_FAULT_PAGE, 0);
    send_expect(rr_client(), 0, 64'hFFFF_FFBF_FFFF_F000, R, ALB_FAULT_PAGE, 0);
    send_expect(rr_client(), 2, 64'h0000_8000_0000_0000, R, ALB_FAULT_PAGE, 0);
    send_expect(rr_client(), 2, 64'h0001_0000_0000_0000, R, ALB_FAULT_PAGE, 0);
    send_expect(rr_client(), 3, 64'h0100_0000_0000_0000, X, ALB_FAULT_PAGE, 0);
    send_expect(rr_client(), 3, 64'h8000_0000_0000_0000, W, ALB_FAULT_PAGE, 0);
    wait_idle("faults");
  endtask

  // Misaligned superpages reached by a walk-cache skip
  task automatic t_misaligned_skip();
    longint unsigned va;
    longint unsigned ppn;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV48, 0, 0, 0);
    ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, 0, 0, 0);
    // Build everything first, so that no table line changes after it is read
    for (int unsigned id = 0; id < 2; id++) begin
      va = slot_va(ctxs[id].s1mode, 3);
      map_page(ctxs[id], va, ALB_SIZE_4K, 64'h7000, PTE_V | PTE_RWX | PTE_AD);
      mem_write(s1_slot(ctxs[id], va + (64'h40 << 21), 1), make_pte(64'h20_0100, PTE_V | PTE_RWX | PTE_AD));
      mem_write(s1_slot(ctxs[id], va + (64'h48 << 21), 1), make_pte(64'h20_0210, PTE_V | PTE_RWX | PTE_AD));
      mem_write(s1_slot(ctxs[id], va + (64'h50 << 21), 1), make_pte(64'h20_0000, PTE_V | PTE_RWX | PTE_AD));
      map_page(ctxs[id], slot_va(ctxs[id].s1mode, 3) + (64'h5F << 21), ALB_SIZE_4K, 64'h7001, PTE_V | PTE_RWX | PTE_AD);
      if (id == 0) begin
        mem_write(s1_slot(ctxs[id], slot_va(2, 64), 2), make_pte(64'h400_1000, PTE_V | PTE_RWX | PTE_AD));
        map_page(ctxs[id], slot_va(2, 65), ALB_SIZE_4K, 64'h7002, PTE_V | PTE_RWX | PTE_AD);
      end
    end
    // Warm the walk cache down to the leaf tables
    for (int unsigned id = 0; id < 2; id++) begin
      send_expect(rr_client(), id, slot_va(ctxs[id].s1mode, 3), R, 0, 64'h7000);
      send_expect(rr_client(), id, slot_va(ctxs[id].s1mode, 3) + (64'h5F << 21), R, 0, 64'h7001);
    end
    send_expect(rr_client(), 0, slot_va(2, 65), R, 0, 64'h7002);
    wait_idle("misaligned_skip warm-up");
    // Walks that start below the root and meet misaligned leaves
    for (int unsigned id = 0; id < 2; id++) begin
      va = slot_va(ctxs[id].s1mode, 3);
      send_expect(rr_client(), id, va + (64'h40 << 21) + 64'h3000, R, ALB_FAULT_PAGE, 0);
      send_expect(rr_client(), id, va + (64'h48 << 21), X, ALB_FAULT_PAGE, 0);
      send_expect(rr_client(), id, va + (64'h50 << 21) + 64'h5000, R, 0, 64'h20_0005);
    end
    send_expect(rr_client(), 0, slot_va(2, 64) + 64'h12_3000, R, ALB_FAULT_PAGE, 0);
    wait_idle("misaligned_skip");
  endtask

  // A/D update, and a compare that fails because another agent rewrote the PTE
  task automatic t_ad_update();
    longint unsigned va;
    longint unsigned pte;
    longint unsigned slot;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < 6; p++) map_page(ctxs[0], slot_va(1, 2) + 64'(p) * 64'h8000, ALB_SIZE_4K, 64'h100 + 64'(p), PTE_V | PTE_RWX);
    map_page(ctxs[0], slot_va(1, 3), ALB_SIZE_2M, 64'h20_0000, PTE_V | PTE_RWX);
    map_page(ctxs[0], slot_va(1, 4), ALB_SIZE_1G, 64'h400_0000, PTE_V | PTE_RWX | PTE_A);
    // Pages of the compare-failure step, built before any table line is read
    for (int p = 0; p < 3; p++) map_page(ctxs[0], slot_va(1, 10 + 64'(p)), ALB_SIZE_4K, 64'h300 + 64'(p), PTE_V | PTE_RWX);
    send_expect(0, 0, slot_va(1, 2), R, 0, 64'h100);
    send_expect(1, 0, slot_va(1, 2) + 64'h8000, W, 0, 64'h101);
    send_expect(2, 0, slot_va(1, 2) + 64'h10000, X, 0, 64'h102);
    send_expect(3, 0, slot_va(1, 3) + 64'h3000, W, 0, 64'h20_0003);
    send_expect(4, 0, slot_va(1, 4) + 64'h5000, W, 0, 64'h400_0005);
    send_expect(5, 0, slot_va(1, 4) + 64'h6000, R, 0, 64'h400_0006);
    wait_idle("ad_update first pass");
    // The image must hold the updates
    slot = s1_slot(ctxs[0], slot_va(1, 2), 0);
    if ((mem_read(slot) & 64'hC0) != 64'h40) tb_fail($sformatf("read left PTE %h", mem_read(slot)));
    slot = s1_slot(ctxs[0], slot_va(1, 2) + 64'h8000, 0);
    if ((mem_read(slot) & 64'hC0) != 64'hC0) tb_fail($sformatf("write left PTE %h", mem_read(slot)));
    slot = s1_slot(ctxs[0], slot_va(1, 4), 2);
    if ((mem_read(slot) & 64'hC0) != 64'hC0) tb_fail($sformatf("write left 1 GiB PTE %h", mem_read(slot)));
    send_expect(6, 0, slot_va(1, 2), W, 0, 64'h100);
    wait_idle("ad_update second pass");

    // Rewrite the PTE after the block reads its line and before its AtomicCompare
    for (int p = 0; p < 3; p++) begin
      va = slot_va(1, 10 + 64'(p));
      slot = s1_slot(ctxs[0], va, 0);
      pte = mem_read(slot);
      u_mem.flip_addr = slot;
      u_mem.flip_data = (pte & ~(64'hFFF_FFFF_FFFF << 10)) | ((64'h900 + 64'(p)) << 10);
      u_mem.flip_armed = 1;
      send_expect(7 + p, 0, va + 64'h10, p == 1 ? R : W, 0, 64'h900 + 64'(p));
      wait_idle("ad_update compare failure");
      if (u_mem.flip_armed) tb_fail("the PTE line was never read, no rewrite was made");
      if ((mem_read(slot) & 64'hC0) == 0) tb_fail($sformatf("rewritten PTE not updated: %h", mem_read(slot)));
    end
    if (u_mem.amo_mismatches < 3)
      tb_fail($sformatf("%0d AtomicCompares failed their compare, 3 expected", u_mem.amo_mismatches));
  endtask

  // Duplicate misses from many clients with mixed access types
  task automatic t_joins();
    longint unsigned va;
    bit [7:0] flags;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    ctxs[1] = new_radix_ctx(1, ALB_S1_SV48, 0, 0, 0);
    for (int p = 0; p < 12; p++) begin
      flags = PTE_V | (p % 3 == 0 ? PTE_R : p % 3 == 1 ? PTE_R | PTE_W : PTE_RWX);
      map_page(ctxs[0], slot_va(1, 5) + 64'(p) * 64'h20_0000, ALB_SIZE_4K, 64'h500 + 64'(p), flags);
      map_page(ctxs[1], slot_va(2, 5) + 64'(p) * 64'h20_0000, ALB_SIZE_4K, 64'h600 + 64'(p), flags | PTE_A);
    end
    for (int p = 0; p < 12; p++) begin
      for (int i = 0; i < ALB_NCLI; i++) begin
        send(i, 0, slot_va(1, 5) + 64'(p) * 64'h20_0000 + 64'(i), brand(4));
        if (i % 4 == 0) send(i, 0, slot_va(1, 5) + 64'(p) * 64'h20_0000, brand(3));
        send(i, 1, slot_va(2, 5) + 64'(p) * 64'h20_0000, brand(3));
      end
      wait_cycles(brand(40));
    end
    wait_idle("joins");
  endtask

  // Response credits held back and returned slowly, and credits beyond 15
  task automatic t_credits();
    int unsigned done_before;
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    ctxs[1] = ctx_default();
    write_ctx(1, ctxs[1]);
    for (int p = 0; p < 64; p++) map_page(ctxs[0], slot_va(1, 1) + 64'(p) * 4096, ALB_SIZE_4K, 64'h800 + 64'(p), PTE_V | PTE_RWX | PTE_AD);

    // One slot and a slow drain
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.drain_pct[i] = 5;
      u_cli.slots[i] = i % 2 == 0 ? 1 : 2;
    end
    reset_block(4);
    configure(64, 1);
    for (int k = 0; k < 20; k++)
      for (int i = 0; i < ALB_NCLI; i++) send(i, k % 2, slot_va(1, 1) + 64'(brand(64)) * 4096, brand(3));
    wait_idle("credits slow drain");

    // Half of the clients hold every credit while the others run
    client_setup(0, 15, 100, 100);
    for (int i = 0; i < ALB_NCLI / 2; i++) u_cli.hold[i] = 1;
    for (int i = 0; i < ALB_NCLI; i++) u_cli.extra_pulses[i] = i % 3 == 0 ? 6 : 0;
    reset_block(4);
    configure(64, 1);
    for (int i = 0; i < ALB_NCLI / 2; i++) u_cli.hold[i] = 1;
    for (int k = 0; k < 8; k++)
      for (int i = 0; i < ALB_NCLI; i++) send(i, k % 2, slot_va(1, 1) + 64'(brand(64)) * 4096, brand(3));
    done_before = 0;
    wait_cycles(4000);
    for (int i = ALB_NCLI / 2; i < ALB_NCLI; i++) begin
      if (u_cli.answered[i] < 8 + 20) tb_fail($sformatf("client %0d got %0d of its responses while others held credits", i, u_cli.answered[i] - 20));
    end
    for (int i = 0; i < ALB_NCLI / 2; i++) begin
      if (u_cli.out_count[i] == 0 && u_cli.queue[i].size() != 0) tb_fail($sformatf("client %0d idle with requests queued", i));
    end
    for (int i = 0; i < ALB_NCLI; i++) u_cli.hold[i] = 0;
    wait_idle("credits held back");
    for (int i = 0; i < ALB_NCLI; i++) u_cli.extra_pulses[i] = 0;
  endtask

  // Weighted round-robin shares with every client saturating intake
  task automatic t_wrr();
    int unsigned weight[ALB_NCLI];
    int unsigned start_count[ALB_NCLI];
    int unsigned got[ALB_NCLI];
    int unsigned total;
    int unsigned weight_sum;
    real share;
    real expected;
    int unsigned window;
    bring_up();
    ctxs[0] = ctx_default();
    write_ctx(0, ctxs[0]);
    weight_sum = 0;
    for (int i = 0; i < ALB_NCLI; i++) begin
      weight[i] = i % 5;
      client_cfg(i, 15, weight[i]);
      weight_sum += weight[i] == 0 ? 1 : weight[i];
    end
    for (int i = 0; i < ALB_NCLI; i++)
      for (int k = 0; k < 600; k++) send(i, 0, 64'(brand64() & 64'h00FF_FFFF_FFFF_F000), brand(3));
    wait_cycles(300);
    for (int i = 0; i < ALB_NCLI; i++) start_count[i] = u_cli.accepted[i];
    window = 2000;
    wait_cycles(window);
    total = 0;
    for (int i = 0; i < ALB_NCLI; i++) begin
      got[i] = u_cli.accepted[i] - start_count[i];
      total += got[i];
    end
    $display("wrr: %0d acceptances in %0d cycles", total, window);
    for (int i = 0; i < ALB_NCLI; i++) begin
      share = real'(got[i]) / real'(total);
      expected = real'(weight[i] == 0 ? 1 : weight[i]) / real'(weight_sum);
      $display("wrr: client %0d weight %0d share %.4f expected %.4f", i, weight[i], share, expected);
      if (share < expected * 0.8 || share > expected * 1.2)
        tb_fail($sformatf("client %0d share %.4f outside 20%% of %.4f", i, share, expected));
    end
    wait_idle("wrr");
  endtask

  // Both stages bare
  task automatic t_bare();
    longint unsigned va;
    bring_up();
    ctxs[0] = ctx_default();
    ctxs[1] = ctx_default();
    ctxs[1].umode = 1;
    write_ctx(0, ctxs[0]);
    write_ctx(1, ctxs[1]);
    for (int k = 0; k < 200; k++) begin
      va = brand64() & 64'h00FF_FFFF_FFFF_FFFF;
      if (k % 5 == 0) va |= 64'(brand(255) + 1) << 56;
      send_expect(rr_client(), k % 2, va, brand(4), va[63:56] != 0 ? ALB_FAULT_ACCESS : 0, va[55:12]);
    end
    wait_idle("bare");
  endtask

  // CTRL.EN clear, then set, then cleared under traffic
  task automatic t_disabled();
    // Requests before any register is written
    client_setup(0, 15, 100, 100);
    reset_block(8);
    for (int k = 0; k < 16; k++) send_expect(k, k % 3, 64'h0000_0000_4000_0000, R, ALB_FAULT_DISABLED, 0);
    wait_idle("disabled out of reset");
    bring_up(64, 0);
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    map_page(ctxs[0], slot_va(1, 1), ALB_SIZE_2M, 64'h20_0000, PTE_V | PTE_RWX | PTE_AD);
    for (int k = 0; k < 64; k++) send_expect(rr_client(), 0, slot_va(1, 1) + 64'(k) * 4096, R, ALB_FAULT_DISABLED, 0);
    wait_idle("disabled");
    apb_write(ALB_REG_CTRL, 1);
    for (int k = 0; k < 32; k++) send_expect(rr_client(), 0, slot_va(1, 1) + 64'(k) * 4096, R, 0, 64'h20_0000 + 64'(k));
    wait_idle("enabled");
    for (int k = 0; k < 200; k++) send(rr_client(), 0, slot_va(1, 1) + 64'(k) * 4096, brand(3));
    wait_cycles(30);
    apb_write(ALB_REG_CTRL, 0);
    wait_idle("disabled under traffic");
    for (int k = 0; k < 16; k++) send_expect(rr_client(), 0, slot_va(1, 1), R, ALB_FAULT_DISABLED, 0);
    wait_idle("disabled again");
  endtask

  // Bad context entries and IDs
  task automatic t_ctx_fault();
    ctx_t c;
    bring_up(12);
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    map_page(ctxs[0], slot_va(1, 1), ALB_SIZE_1G, 64'h400_0000, PTE_V | PTE_RWX | PTE_AD);
    for (int unsigned id = 1; id < 12; id++) begin
      c = ctxs[0];
      case (id)
        1: c.v = 0;
        2: c.s1mode = 5;
        3: c.s1mode = 7;
        4: c.rsvd = 1;
        5: begin c.s1mode = ALB_S1_HASHED; c.hlog2 = 25; c.hbound = 1; c.hnprobe = 1; end
        6: begin c.s1mode = ALB_S1_HASHED; c.hlog2 = 4; c.hbound = 0; c.hnprobe = 1; end
        7: begin c.s1mode = ALB_S1_HASHED; c.hlog2 = 4; c.hbound = 9; c.hnprobe = 1; end
        8: begin c.s1mode = ALB_S1_HASHED; c.hlog2 = 4; c.hbound = 2; c.hnprobe = 0; end
        9: begin c.s1mode = ALB_S1_HASHED; c.hlog2 = 4; c.hbound = 2; c.hnprobe = 6; end
        10: begin c.s1mode = ALB_S1_HASHED; c.hlog2 = 4; c.hbound = 2; c.hnprobe = 2; c.horder = 15'o0050; end
        default: c.s1mode = 6;
      endcase
      write_ctx(id, c);
    end
    for (int k = 0; k < 3; k++) begin
      for (int unsigned id = 1; id < 12; id++) send_expect(rr_client(), id, slot_va(1, 1), R, ALB_FAULT_CONTEXT, 0);
      send_expect(rr_client(), 12, slot_va(1, 1), R, ALB_FAULT_CONTEXT, 0);
      send_expect(rr_client(), 4000, slot_va(1, 1), R, ALB_FAULT_CONTEXT, 0);
      send_expect(rr_client(), 16'hFFFF, slot_va(1, 1), W, ALB_FAULT_CONTEXT, 0);
      send_expect(rr_client(), 0, slot_va(1, 1) + 64'h1234_5000, W, 0, 64'h400_0000 + 64'h1234_5);
      wait_cycles(brand(200));
    end
    wait_idle("ctx_fault");
  endtask

  // AXI errors on context, table and AtomicCompare accesses
  task automatic t_axi_err();
    longint unsigned err_addr[3];
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    ctxs[1] = new_radix_ctx(1, ALB_S1_SV48, 0, 1, 0);
    for (int s = 1; s <= 4; s++) map_page(ctxs[0], slot_va(1, 64'(s * 16)), ALB_SIZE_4K, 64'h900 + 64'(s), PTE_V | PTE_RWX | (s == 4 ? 8'h0 : PTE_AD));
    map_page(ctxs[1], slot_va(2, 3), ALB_SIZE_4K, 64'h990, PTE_V | PTE_RWX | PTE_AD);
    // Errors on a level 2, a level 1 and a level 0 table line, one AtomicCompare and one context entry
    err_addr[0] = s1_slot(ctxs[0], slot_va(1, 16), 2);
    err_addr[1] = s1_slot(ctxs[0], slot_va(1, 32), 1);
    err_addr[2] = s1_slot(ctxs[0], slot_va(1, 48), 0);
    for (int k = 0; k < 3; k++) u_mem.read_error[err_addr[k] >> 6] = 1;
    u_mem.write_error[s1_slot(ctxs[0], slot_va(1, 64), 0) >> 6] = 1;
    u_mem.read_error[(CTX_TABLE_BASE + 64) >> 6] = 1;
    u_mem.error_every_beat = knob("ERR_EVERY_BEAT", 0) != 0;
    u_mem.forced_error_beat = knob("ERR_BEAT", -1);
    u_mem.verbose = 1;

    // The walk that caused a table read fails only when the error is on the first beat
    send_err(0, 0, slot_va(1, 16), R, err_addr[0], 0, 64'h901);
    send_err(1, 0, slot_va(1, 32), R, err_addr[1], 0, 64'h902);
    send_err(2, 0, slot_va(1, 48), W, err_addr[2], 0, 64'h903);
    send_expect(3, 0, slot_va(1, 64), R, ALB_FAULT_ACCESS, 0, 1);
    send_err(4, 1, slot_va(2, 3), R, CTX_TABLE_BASE + 64, 1, 0);
    wait_idle("axi_err injected");
    foreach (mem_err_reads[line])
      $display("axi_err: line %h read %0d times with an error, last from beat %0d", line << 6,
               mem_err_reads[line], mem_err_beat[line]);
    u_mem.read_error.delete();
    u_mem.write_error.delete();
    send_expect(5, 0, slot_va(1, 16), R, 0, 64'h901);
    send_expect(6, 0, slot_va(1, 32), R, 0, 64'h902);
    send_expect(7, 0, slot_va(1, 48), W, 0, 64'h903);
    send_expect(8, 0, slot_va(1, 64), R, 0, 64'h904);
    send_expect(9, 1, slot_va(2, 3), R, 0, 64'h990);
    wait_idle("axi_err cleared");
    axi_err_waiters();
  endtask

  // Two walks wait on a table line whose read another walk caused, then an error beat arrives
  task automatic axi_err_waiters();
    longint unsigned base;
    longint unsigned line;
    int unsigned index[4];
    int unsigned first_beat;
    int unsigned waited;
    req_t r;
    base = slot_va(1, 80);
    index = '{0, 10, 12, 8};
    for (int k = 0; k < 4; k++)
      map_page(ctxs[0], base + 64'(index[k]) * 4096, ALB_SIZE_4K, 64'h9A0 + 64'(index[k]), PTE_V | PTE_RWX | PTE_AD);

    // Warm the walk cache down to the leaf table through a page in another line
    send_expect(10, 0, base, R, 0, 64'h9A0);
    wait_idle("axi_err waiters warm-up");

    // The read of the line starts at the beat of the walk that causes it
    line = s1_slot(ctxs[0], base + 64'(index[1]) * 4096, 0);
    u_mem.read_error[line >> 6] = 1;
    send_err(11, 0, base + 64'(index[1]) * 4096, R, line, 0, 64'h9A0 + 64'(index[1]));
    waited = 0;
    while (!mem_err_reads.exists(line >> 6) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!mem_err_reads.exists(line >> 6)) tb_fail("axi_err: the line of the waiting walks was never read");
    first_beat = (index[1] % 8) / 2;
    for (int k = 2; k < 4; k++) begin
      r = '{default: 0};
      r.ctxid = 0;
      r.va = base + 64'(index[k]) * 4096;
      r.acc = 2'(R);
      r.err_check = 1;
      r.err_waiter = 1;
      r.err_pos = ((index[k] % 8) / 2 + 4 - first_beat) % 4;
      r.err_line = line >> 6;
      r.check_ppn = 1;
      r.exp_ppn = 44'(64'h9A0 + 64'(index[k]));
      u_cli.push(10 + k, r);
    end
    wait_idle("axi_err waiters");
    if (mem_err_reads[line >> 6] != 1)
      tb_fail($sformatf("axi_err: %0d reads of the line that three walks missed on, expected 1",
                        mem_err_reads[line >> 6]));
    u_mem.read_error.delete();
  endtask

  // Random traffic with reordering, interleaving and backpressure everywhere
  task automatic t_reorder_bp();
    mem_setup(100, 1, 1, 40);
    u_mem.r_gap_pct = knob("RGAP", 20);
    bring_up();
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 6);
      u_cli.slots[i] = 1 + brand(15);
      u_cli.drain_pct[i] = 20 + brand(80);
      u_cli.release_pct[i] = 30 + brand(70);
    end
    reset_block(4);
    configure(64, 1);
    build_random_world(40, 1);
    random_traffic(knob("N", 3000), 5, "reorder_bp");
  endtask

  // Reset in the middle of traffic, and a request in the first cycle after it
  task automatic t_reset_mid();
    bring_up();
    build_random_world(30, 0);
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 600; k++) u_cli.push(k % ALB_NCLI, pool_request(5));
      wait_cycles(100 + brand(600));
      $display("[%0d] reset with %0d outstanding", cycle_now, u_cli.total_outstanding);
      for (int i = 0; i < ALB_NCLI; i++) u_cli.queue[i].delete();
      u_cli.drive_in_reset = 1;
      send_expect(0, 0, slot_va(1, 1), R, ALB_FAULT_DISABLED, 0);
      send_expect(1, 1, slot_va(2, 1), W, ALB_FAULT_DISABLED, 0);
      reset_block(3 + brand(5));
      u_cli.drive_in_reset = 0;
      wait_idle("first requests after reset");

      // The second edge after reset takes one of the requests held across it
      if (first_accept_after_release != release_cycle + 1)
        tb_fail($sformatf("first request after reset accepted at %0d, expected %0d", first_accept_after_release,
                          release_cycle + 1));
      configure(64, 1);
      random_traffic(500, 5, "traffic after reset");
    end
  endtask

  // Start from a random state: the run itself is plain random traffic
  task automatic t_random_init();
    bring_up();
    build_random_world(20, 1);
    random_traffic(knob("N", 1000), 5, "random_init");
  endtask

  task automatic t_soak();
    mem_setup(100, 1, 1, 10);
    bring_up();
    for (int i = 0; i < ALB_NCLI; i++) begin
      u_cli.gap_max[i] = knob("GAP", 3);
      u_cli.drain_pct[i] = 50 + brand(50);
    end
    build_random_world(80, 1);
    random_traffic(knob("N", 10000), 5, "soak");
    for (int k = 0; k < 8; k++) $display("soak: %0d responses with fault %0d", u_cli.fault_count[k], k);
    for (int k = 0; k < 5; k++) $display("soak: %0d translations of size %0d", u_cli.size_count[k], k);
  endtask

  // Walks whose walk cache hits the pointer to the leaf table
  task automatic t_throughput();
    string mode_arg;
    int unsigned modes[$];
    int unsigned tables;
    int unsigned walks;
    longint unsigned page_list[$];
    int unsigned page_ctx[$];
    longint unsigned base;
    real per_walk[2];
    int unsigned id;
    int unsigned k;
    mode_arg = knob_s("MODE", "sv39");
    if (mode_arg == "mix") modes = '{ALB_S1_SV39, ALB_S1_SV48, ALB_S1_SV57};
    else modes.push_back(mode_of(mode_arg));
    tables = knob("LEAF_TABLES", 24);
    walks = knob("WALKS", 20000);
    mem_setup(100, 1, 0, 0);
    bring_up();
    for (int pass = 0; pass < 2; pass++) begin
      page_list.delete();
      page_ctx.delete();
      for (int m = 0; m < modes.size(); m++) begin
        id = pass * 4 + m;
        ctxs[id] = new_radix_ctx(id, modes[m], 0, 1, 0);
        base = slot_va(modes[m], 64'(8 + pass));
        for (int t = 0; t < int'(tables) / modes.size(); t++) begin
          for (int p = 0; p < 512; p++) begin
            map_page(ctxs[id], base + (64'(t) << 21) + (64'(p) << 12), ALB_SIZE_4K, rand_ppn(0),
                     PTE_V | PTE_RWX | (pass == 0 ? PTE_AD : 8'h0));
            if (p != 0) begin
              page_list.push_back(base + (64'(t) << 21) + (64'(p) << 12));
              page_ctx.push_back(id);
            end
          end
          send(rr_client(), id, base + (64'(t) << 21), R);
        end
      end
      wait_idle("throughput warm-up");
      // Shuffle the pages, each used once per pass over the list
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
      if (walks > page_list.size())
        $display("throughput: %0d walks over %0d distinct pages, so some pages are walked twice", walks,
                 page_list.size());
      u_cli.clear_stats();
      for (int w = 0; w < int'(walks); w++)
        send(w % ALB_NCLI, page_ctx[w % page_list.size()], page_list[w % page_list.size()] | 64'(brand(4096)), brand(3));
      wait_idle(pass == 0 ? "throughput, A and D set" : "throughput, A and D clear");
      per_walk[pass] = real'(u_cli.last_rsp_cycle - u_cli.first_accept_cycle) / real'(walks);
    end
    $display("throughput %s: %.2f cycles per walk (target 8), %.2f with A and D clear, %0d walks each", mode_arg,
             per_walk[0], per_walk[1], walks);
    if (per_walk[0] > 8.0) tb_fail($sformatf("throughput %.2f cycles/walk misses the target of 8", per_walk[0]));
  endtask

  // Cold single-stage latency and the path to the first context fetch
  task automatic t_latency();
    longint unsigned va;
    longint unsigned accept;
    longint unsigned first_ar;
    mem_setup(100, 1, 0, 0);
    bring_up();
    for (int unsigned m = 1; m <= 3; m++) begin
      ctxs[m] = new_radix_ctx(m, m, 0, 1, 0);
      va = slot_va(m, 7) + 64'h1234_5000;
      map_page(ctxs[m], va, ALB_SIZE_4K, 64'h777, PTE_V | PTE_RWX | PTE_AD);
      reset_block(4);
      configure(64, 1);
      u_mem.ar_rise_cycles.delete();
      u_mem.ar_rise_addrs.delete();
      send_expect(0, m, va, R, 0, 64'h777);
      wait_idle("cold walk");
      accept = u_cli.last_accept_cycle[0];
      first_ar = 0;
      foreach (u_mem.ar_rise_cycles[i])
        if (first_ar == 0 && u_mem.ar_rise_cycles[i] >= accept && u_mem.ar_rise_addrs[i] >= CTX_TABLE_BASE &&
            u_mem.ar_rise_addrs[i] < CTX_TABLE_END)
          first_ar = u_mem.ar_rise_cycles[i];
      if (first_ar == 0) tb_fail($sformatf("latency %s: no context fetch seen after the request", mode_name(m)));
      $display("latency %s: cold walk %0d cycles from request handshake to response", mode_name(m),
               u_cli.last_latency[0]);
      $display("latency %s: %0d cycles from request handshake to ARVALID of the first context fetch",
               mode_name(m), first_ar - accept);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Second stage and hashed tables

  task automatic t_nested();
    int unsigned s2;
    longint unsigned va;
    longint unsigned gppn;
    s2 = knob("S2MODE", ALB_S2_SV48X4);
    mem_setup(100, 1, 0, 0);
    bring_up();
    ctxs[0] = new_radix_ctx(0, s2 == ALB_S2_SV39X4 ? ALB_S1_SV39 : ALB_S1_SV48, s2, 1, 1);
    va = slot_va(ctxs[0].s1mode, 5) + 64'h3456_7000;
    gppn = 64'h0_1234;
    map_page(ctxs[0], va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD | PTE_U);
    for (int p = 0; p < 32; p++)
      map_page(ctxs[0], slot_va(ctxs[0].s1mode, 6) + 64'(p) * 64'h20_0000, p % 4 == 0 ? ALB_SIZE_2M : ALB_SIZE_4K,
               p % 4 == 0 ? 64'h1_0000 + 64'(p) * 512 : 64'h3000 + 64'(p), PTE_V | PTE_RWX | PTE_U | (p % 3 == 0 ? 8'h0 : PTE_AD));
    send_expect(0, 0, va, R, 0, ((gppn << 12) + GUEST_OFFSET) >> 12);
    wait_idle("cold nested walk");
    if (u_cli.fault_count[0] == 0) begin
      tb_fail("cold nested walk returned no translation, so its latency is not measured");
    end else begin
      $display("cold nested latency: %0d cycles (target 2600)", u_cli.last_latency[0]);
      if (u_cli.last_latency[0] > 2600) tb_fail("cold nested latency misses the target of 2600");
    end
    for (int p = 0; p < 32; p++) send(rr_client(), 0, slot_va(ctxs[0].s1mode, 6) + 64'(p) * 64'h20_0000, brand(3));
    wait_idle("nested walks");
  endtask

  // Bare first stage over a second stage, and second-stage faults
  task automatic t_nested_faults();
    longint unsigned gpa;
    longint unsigned slot;
    mem_setup(100, 1, 0, 0);
    bring_up();
    // Bare over Sv39x4
    ctxs[0] = new_radix_ctx(0, ALB_S1_BARE, ALB_S2_SV39X4, 1, 0);
    gpa = 64'h0000_0123_4560_0000;
    s2_map(gpa, 1, 64'h8_0000, PTE_V | PTE_RWX | PTE_U | PTE_AD);
    send_expect(0, 0, gpa + 64'h5000, R, 0, 64'h8_0005);
    send_expect(1, 0, 64'h0000_0200_0000_0000, R, ALB_FAULT_GUEST_PAGE, 0);
    // Second-stage leaf without U
    gpa = 64'h0000_0000_0040_0000;
    s2_map(gpa, 0, 64'h8_1000, PTE_V | PTE_RWX | PTE_AD);
    send_expect(2, 0, gpa, R, ALB_FAULT_GUEST_PAGE, 0);
    // Guest table page whose second-stage PTE is invalid
    ctxs[1] = new_radix_ctx(1, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0);
    map_page(ctxs[1], slot_va(1, 3), ALB_SIZE_4K, 64'h3000, PTE_V | PTE_RWX | PTE_AD);
    use_ctx(ctxs[1]);
    slot = pte_slot(ctxs[1].s2root, 2, 1, 0, ctxs[1].s1root << 12, 0);
    mem_write(slot, mem_read(slot) & ~64'h1);
    send_expect(3, 1, slot_va(1, 3), R, ALB_FAULT_GUEST_PAGE, 0);
    wait_idle("nested faults");
  endtask

  task automatic t_hashed();
    longint unsigned overflow;
    longint unsigned va;
    longint unsigned rva;
    longint unsigned ppn;
    int unsigned size;
    mem_setup(100, 1, 0, 0);
    bring_up();
    // Probe 4 KiB, 2 MiB, 64 KiB, 1 GiB and 512 GiB
    ctxs[0] = new_hashed_ctx(0, 6, 8, 5, {3'd4, 3'd3, 3'd1, 3'd2, 3'd0}, 1, 0);
    overflow = 64'(1 << 6);
    for (int p = 0; p < 120; p++) begin
      size = brand(5);
      va = (brand64() & 64'h00FF_FFFF_FFFF_F000) & ~((64'h1 << shift_of(size)) - 1);
      va = canon(va, ALB_S1_SV57);
      ppn = rand_ppn(size) & ~((64'h1 << (shift_of(size) - 12)) - 1);
      hash_insert(ctxs[0], 0, va, size, ppn, PTE_V | PTE_RWX | (p % 2 == 0 ? PTE_AD : 8'h0), overflow);
      rva = va | (brand64() & ((64'h1 << shift_of(size)) - 1));
      send_expect(rr_client(), 0, rva, brand(3), 0, page_ppn(ppn, size, rva));
    end
    send_expect(rr_client(), 0, 64'h0000_0000_DEAD_B000, R, ALB_FAULT_PAGE, 0);
    wait_idle("hashed");
  endtask

  // Chains over the bound and looping chains
  task automatic t_hashed_chain();
    longint unsigned overflow;
    longint unsigned va;
    longint unsigned index;
    mem_setup(100, 1, 0, 0);
    bring_up();
    ctxs[0] = new_hashed_ctx(0, 0, 3, 1, {12'd0, 3'd0}, 1, 0);
    overflow = 1;
    // Every entry lands in bucket 0, so the chain grows by one bucket per four entries
    for (int p = 0; p < 14; p++) hash_insert(ctxs[0], 0, 64'(p + 1) << 12, ALB_SIZE_4K, 64'h100 + 64'(p), PTE_V | PTE_RWX | PTE_AD, overflow);
    for (int p = 0; p < 12; p++) send_expect(rr_client(), 0, 64'(p + 1) << 12, R, 0, 64'h100 + 64'(p));
    send_expect(rr_client(), 0, 64'(13) << 12, R, ALB_FAULT_HASH_CHAIN, 0);
    send_expect(rr_client(), 0, 64'h99 << 12, R, ALB_FAULT_HASH_CHAIN, 0);
    wait_idle("hashed chain bound");
    // Loop: bucket 2 points back to bucket 1
    ctxs[1] = new_hashed_ctx(1, 0, 8, 1, {12'd0, 3'd0}, 1, 0);
    overflow = 1;
    for (int p = 0; p < 12; p++) hash_insert(ctxs[1], 1, 64'(p + 1) << 12, ALB_SIZE_4K, 64'h200 + 64'(p), PTE_V | PTE_RWX | PTE_AD, overflow);
    index = 2;
    bucket_set_next(ctxs[1], index, 64'h1 | (64'h1 << 31));
    send_expect(rr_client(), 1, 64'h77 << 12, R, ALB_FAULT_HASH_CHAIN, 0);
    send_expect(rr_client(), 1, 64'h5 << 12, R, 0, 64'h204);
    va = 64'h0;
    wait_idle("hashed chain loop");
  endtask

  // ---------------------------------------------------------------------------
  // Joins, enable changes and the first cycle after reset

  // A write and a read join on a leaf with R set and W, A and D clear, under hardware update
  task automatic t_join_ad_update();
    int unsigned pages;
    longint unsigned va;
    longint unsigned slot[$];
    longint unsigned original[$];
    longint unsigned after;
    int unsigned write_client;
    int unsigned read_client;
    req_t r;
    pages = knob("PAGES", 8);
    bring_up();
    ctxs[0] = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int p = 0; p < int'(pages); p++) begin
      va = slot_va(1, 2) + 64'(p) * 64'h8000;
      map_page(ctxs[0], va, ALB_SIZE_4K, 64'h100 + 64'(p), PTE_V | PTE_R);
      slot.push_back(s1_slot(ctxs[0], va, 0));
      original.push_back(mem_read(slot[p]));
    end

    // Send each pair in one cycle, the write first on even pages, and some reads a little later
    for (int p = 0; p < int'(pages); p++) begin
      va = slot_va(1, 2) + 64'(p) * 64'h8000;
      write_client = (2 * p + p % 2) % ALB_NCLI;
      read_client = (2 * p + 1 - p % 2) % ALB_NCLI;
      send_expect(write_client, 0, va, W, ALB_FAULT_PAGE, 0);
      r = '{default: 0};
      r.ctxid = 0;
      r.va = va | 64'h80;
      r.acc = 2'(R);
      r.check_fault = 1;
      r.exp_fault = ALB_FAULT_NONE;
      r.check_ppn = 1;
      r.exp_ppn = 44'(64'h100 + 64'(p));
      r.amo_check = 1;
      r.amo_addr = slot[p];
      if (p % 4 == 3) begin
        fork
          automatic int unsigned client = read_client;
          automatic req_t delayed = r;
          begin
            wait_cycles(1 + brand(20));
            u_cli.push(client, delayed);
          end
        join_none
      end else begin
        u_cli.push(read_client, r);
      end
    end
    wait_cycles(30);
    wait_idle("join_ad_update");

    // Only A is set, because the write failed its check
    for (int p = 0; p < int'(pages); p++) begin
      after = mem_read(slot[p]);
      if (after != (original[p] | 64'(PTE_A)))
        tb_fail($sformatf("page %0d: PTE %h after the join, expected %h", p, after, original[p] | 64'(PTE_A)));
    end
    if (u_mem.amos_seen != pages || u_mem.amo_mismatches != 0)
      tb_fail($sformatf("%0d AtomicCompares (%0d mismatched), expected %0d", u_mem.amos_seen,
                        u_mem.amo_mismatches, pages));
  endtask

  // CTRL.EN cleared and set again under traffic
  task automatic t_inval_ctrl_en();
    bit done;
    int unsigned toggles;
    bring_up();
    for (int i = 0; i < ALB_NCLI; i++) u_cli.gap_max[i] = knob("GAP", 2);
    build_random_world(30, 1);
    done = 0;
    toggles = 0;
    fork
      begin
        random_traffic(knob("N", 3000), 5, "inval_ctrl_en");
        done = 1;
      end
      begin
        while (!done) begin
          wait_cycles(50 + brand(300));
          if (done) break;
          apb_write(ALB_REG_CTRL, 0);
          toggles++;
          $display("[%0d] inval_ctrl_en: CTRL.EN cleared", cycle_now);
          wait_cycles(10 + brand(150));
          apb_write(ALB_REG_CTRL, 1);
          $display("[%0d] inval_ctrl_en: CTRL.EN set", cycle_now);
        end
      end
    join
    apb_write(ALB_REG_CTRL, 1);
    $display("inval_ctrl_en: %0d disabled faults and %0d translations over %0d clears of CTRL.EN",
             u_cli.fault_count[ALB_FAULT_DISABLED], u_cli.fault_count[0], toggles);
    if (toggles < 2 || u_cli.fault_count[ALB_FAULT_DISABLED] == 0 || u_cli.fault_count[0] == 0)
      tb_fail("inval_ctrl_en: traffic did not meet both values of CTRL.EN");

    // Every later request is dispatched with EN set
    u_cli.clear_stats();
    random_traffic(500, 5, "inval_ctrl_en after the last set");
    if (u_cli.fault_count[ALB_FAULT_DISABLED] != 0)
      tb_fail($sformatf("%0d disabled faults with CTRL.EN set", u_cli.fault_count[ALB_FAULT_DISABLED]));
  endtask

  // Reset in mid-traffic, then a request and an APB read from the first cycle after it
  task automatic t_first_cycle_after_reset();
    req_t r;
    int unsigned client;
    bit [11:0] addr;
    bit [31:0] expected;
    longint unsigned first_edge;
    bring_up();
    build_random_world(20, 0);
    for (int round = 0; round < knob("ROUNDS", 4); round++) begin
      for (int k = 0; k < 400; k++) u_cli.push(k % ALB_NCLI, pool_request(5));
      wait_cycles(50 + brand(400));
      $display("[%0d] reset with %0d outstanding", cycle_now, u_cli.total_outstanding);
      for (int i = 0; i < ALB_NCLI; i++) u_cli.queue[i].delete();

      // Assert reset between edges, drop every valid, then hold the credit lines across the end
      #2;
      rst_n = 1'b0;
      alb_model_dut_reset(cycle_now);
      for (int i = 0; i < ALB_NCLI; i++) u_cli.limit[i] = ALB_CCFG_LIMIT_RESET;
      repeat (2) @(posedge clk);
      u_cli.drive_in_reset = 1;
      repeat (brand(4)) @(posedge clk);

      // Release at an edge, where the client raises its valid, and drive the APB setup phase
      client = brand(ALB_NCLI);
      r = '{default: 0};
      r.ctxid = 16'(brand(4));
      r.va = slot_va(1, 1);
      r.acc = 2'(brand(3));
      r.check_fault = 1;
      r.exp_fault = ALB_FAULT_DISABLED;
      @(negedge clk);
      u_cli.armed_req[client] = r;
      u_cli.armed[client] = 1;
      @(posedge clk);
      rst_n <= 1'b1;
      case (round % 3)
        0: begin
          addr = ALB_REG_ID;
          expected = ALB_ID_VALUE;
        end
        1: begin
          addr = 12'(ALB_REG_CLIENT_CFG0 + 4 * client);
          expected = 32'(ALB_CCFG_WEIGHT_RESET) << ALB_CCFG_WEIGHT_LO | 32'(ALB_CCFG_LIMIT_RESET);
        end
        default: begin
          addr = ALB_REG_CLIENT_EN;
          expected = 32'(ALB_CLIENT_EN_RESET);
        end
      endcase
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_paddr <= addr;

      // First edge: every ready is still low
      @(posedge clk);
      first_edge = cycle_now;
      apb_penable <= 1'b1;

      // Second edge: the access phase and the request complete
      @(posedge clk);
      if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== expected)
        tb_fail($sformatf("APB read of %h at the second edge after reset: PREADY %b PSLVERR %b data %h, expected 1 0 %h",
                          addr, apb_pready, apb_pslverr, apb_prdata, expected));
      if (cl_req_valid[client] !== 1'b1 || cl_req_ready[client] !== 1'b1)
        tb_fail($sformatf("client %0d: request not accepted at the second edge after reset (valid %b ready %b)",
                          client, cl_req_valid[client], cl_req_ready[client]));
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      $display("[%0d] reset released at %0d: APB read of %h and client %0d request done at the second edge",
               cycle_now, first_edge - 1, addr, client);
      u_cli.drive_in_reset = 0;
      wait_idle("request from the first cycle after reset");
      if (u_cli.last_accept_cycle[client] != first_edge + 1)
        tb_fail($sformatf("client %0d: request accepted at %0d, expected %0d", client,
                          u_cli.last_accept_cycle[client], first_edge + 1));
      configure(64, 1);
      random_traffic(400, 5, "traffic after reset");
    end
  endtask

  // Start each test from an initial block of its own, so that every test is compiled as a
  // separate coroutine rather than inlined into one
  initial begin : run_smoke
    wait (test_go);
    if (test_name == "smoke") begin
      test_found = 1'b1;
      t_smoke();
      test_done = 1'b1;
    end
  end

  initial begin : run_page_sizes
    wait (test_go);
    if (test_name == "page_sizes") begin
      test_found = 1'b1;
      t_page_sizes();
      test_done = 1'b1;
    end
  end

  initial begin : run_napot
    wait (test_go);
    if (test_name == "napot") begin
      test_found = 1'b1;
      t_napot();
      test_done = 1'b1;
    end
  end

  initial begin : run_faults
    wait (test_go);
    if (test_name == "faults") begin
      test_found = 1'b1;
      t_faults();
      test_done = 1'b1;
    end
  end

  initial begin : run_misaligned_skip
    wait (test_go);
    if (test_name == "misaligned_skip") begin
      test_found = 1'b1;
      t_misaligned_skip();
      test_done = 1'b1;
    end
  end

  initial begin : run_ad_update
    wait (test_go);
    if (test_name == "ad_update") begin
      test_found = 1'b1;
      t_ad_update();
      test_done = 1'b1;
    end
  end

  initial begin : run_joins
    wait (test_go);
    if (test_name == "joins") begin
      test_found = 1'b1;
      t_joins();
      test_done = 1'b1;
    end
  end

  initial begin : run_credits
    wait (test_go);
    if (test_name == "credits") begin
      test_found = 1'b1;
      t_credits();
      test_done = 1'b1;
    end
  end

  initial begin : run_wrr
    wait (test_go);
    if (test_name == "wrr") begin
      test_found = 1'b1;
      t_wrr();
      test_done = 1'b1;
    end
  end

  initial begin : run_bare
    wait (test_go);
    if (test_name == "bare") begin
      test_found = 1'b1;
      t_bare();
      test_done = 1'b1;
    end
  end

  initial begin : run_disabled
    wait (test_go);
    if (test_name == "disabled") begin
      test_found = 1'b1;
      t_disabled();
      test_done = 1'b1;
    end
  end

  initial begin : run_ctx_fault
    wait (test_go);
    if (test_name == "ctx_fault") begin
      test_found = 1'b1;
      t_ctx_fault();
      test_done = 1'b1;
    end
  end

  initial begin : run_axi_err
    wait (test_go);
    if (test_name == "axi_err") begin
      test_found = 1'b1;
      t_axi_err();
      test_done = 1'b1;
    end
  end

  initial begin : run_reorder_bp
    wait (test_go);
    if (test_name == "reorder_bp") begin
      test_found = 1'b1;
      t_reorder_bp();
      test_done = 1'b1;
    end
  end

  initial begin : run_reset_mid
    wait (test_go);
    if (test_name == "reset_mid") begin
      test_found = 1'b1;
      t_reset_mid();
      test_done = 1'b1;
    end
  end

  initial begin : run_random_init
    wait (test_go);
    if (test_name == "random_init") begin
      test_found = 1'b1;
      t_random_init();
      test_done = 1'b1;
    end
  end

  initial begin : run_soak
    wait (test_go);
    if (test_name == "soak") begin
      test_found = 1'b1;
      t_soak();
      test_done = 1'b1;
    end
  end

  initial begin : run_throughput
    wait (test_go);
    if (test_name == "throughput") begin
      test_found = 1'b1;
      t_throughput();
      test_done = 1'b1;
    end
  end

  initial begin : run_latency
    wait (test_go);
    if (test_name == "latency") begin
      test_found = 1'b1;
      t_latency();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested
    wait (test_go);
    if (test_name == "nested") begin
      test_found = 1'b1;
      t_nested();
      test_done = 1'b1;
    end
  end

  initial begin : run_nested_faults
    wait (test_go);
    if (test_name == "nested_faults") begin
      test_found = 1'b1;
      t_nested_faults();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed
    wait (test_go);
    if (test_name == "hashed") begin
      test_found = 1'b1;
      t_hashed();
      test_done = 1'b1;
    end
  end

  initial begin : run_hashed_chain
    wait (test_go);
    if (test_name == "hashed_chain") begin
      test_found = 1'b1;
      t_hashed_chain();
      test_done = 1'b1;
    end
  end

  initial begin : run_join_ad_update
    wait (test_go);
    if (test_name == "join_ad_update") begin
      test_found = 1'b1;
      t_join_ad_update();
      test_done = 1'b1;
    end
  end

  initial begin : run_inval_ctrl_en
    wait (test_go);
    if (test_name == "inval_ctrl_en") begin
      test_found = 1'b1;
      t_inval_ctrl_en();
      test_done = 1'b1;
    end
  end

  initial begin : run_first_cycle_after_reset
    wait (test_go);
    if (test_name == "first_cycle_after_reset") begin
      test_found = 1'b1;
      t_first_cycle_after_reset();
      test_done = 1'b1;
    end
  end
