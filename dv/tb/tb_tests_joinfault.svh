// Joins on a refused first-stage update

  // Send a read, a write and an execute on one page together, so that they share a walk
  task automatic join_fault_case(string what, int unsigned first_client, int unsigned id, longint unsigned va,
                                 bit a_set, longint unsigned ppn, longint unsigned s1_addr,
                                 longint unsigned s2_addr);
    longint unsigned s1_before;
    longint unsigned s2_before;
    int unsigned other_fault;
    s1_before = mem_read(s1_addr);
    s2_before = mem_read(s2_addr);
    other_fault = a_set ? 0 : ALB_FAULT_GUEST_PAGE;
    $display("[%0d] join_fault: %s, first-stage A %0d", cycle_now, what, a_set);
    nexpect(first_client, id, va, ALB_ACC_READ, other_fault, ppn, ALB_SIZE_4K, ALB_SIZE_4K);
    nexpect(first_client + 1, id, va + 64'h74, ALB_ACC_WRITE, ALB_FAULT_GUEST_PAGE, 0);
    nexpect(first_client + 2, id, va + 64'h80, ALB_ACC_EXEC, other_fault, ppn, ALB_SIZE_4K, ALB_SIZE_4K);
    wait_idle(what);
    fq_drain(what);

    // Check that the refused update left both leaves as they were
    if (mem_read(s1_addr) != s1_before)
      tb_fail($sformatf("%s: first-stage leaf %h, expected %h", what, mem_read(s1_addr), s1_before));
    if (mem_read(s2_addr) != s2_before)
      tb_fail($sformatf("%s: second-stage leaf of the table page %h, expected %h", what, mem_read(s2_addr),
                        s2_before));
  endtask

  task automatic t_join_fault();
    ctx_t c;
    ctx_t off;
    ctx_t h;
    longint unsigned va[4];
    longint unsigned table_gpa;
    longint unsigned s2[4];
    longint unsigned hva[2];
    longint unsigned bucket_gpa;
    longint unsigned overflow;
    longint unsigned gpf_before;
    mem_setup(100, 1, 0, 0);
    bring_up();
    fq_setup(5);
    fq_drop_ok = 0;
    gpf_before = u_cli.fault_count[ALB_FAULT_GUEST_PAGE];

    // Build Sv39 over Sv39x4, with and without second-stage update
    c = nested_ctx(0, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0);
    off = c;
    off.s2adue = 0;
    off.asid = 16'h77;
    off.vmid = 14'h77;
    write_ctx(1, off);
    nctx[1] = off;

    // Map one page per case, each in a leaf table page of its own
    for (int k = 0; k < 4; k++) begin
      va[k] = slot_va(ALB_S1_SV39, 2) + (64'(k) << 21) + 64'h3000;
      s1_leaf(c, va[k], ALB_SIZE_4K, 64'h5_0000 + 64'(k), PTE_V | PTE_RWX | (k % 2 == 0 ? PTE_A : 8'h0));
      s2_leaf(c, (64'h5_0000 + 64'(k)) << 12, ALB_SIZE_4K, 64'hA_0000 + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
      table_gpa = leaf_table_gpa(c, va[k]);
      s2[k] = s2_slot(c, table_gpa, 0);
      // Clear W of the table page where update is on, and D where it is off
      mem_write(s2[k], make_pte((table_gpa + GUEST_OFFSET) >> 12,
                                k < 2 ? PTE_V | PTE_R | PTE_U | PTE_AD : PTE_V | PTE_R | PTE_W | PTE_U | PTE_A));
    end
    for (int k = 0; k < 4; k++)
      join_fault_case(k < 2 ? "radix, table page W clear" : "radix, table page D clear, S2ADUE clear",
                      1 + 3 * k, k < 2 ? 0 : 1, va[k], k % 2 == 0, 64'hA_0000 + 64'(k), s1_slot(c, va[k], 0),
                      s2[k]);

    // Build hashed over Sv48x4 with second-stage update off, and clear D of its bucket pages
    h = nested_hashed_ctx(2, ALB_S2_SV48X4, 4, 2, 1, 15'(ALB_SIZE_4K), 1, 0);
    h.s2adue = 0;
    write_ctx(2, h);
    nctx[2] = h;
    overflow = 64'h10;
    // Keep the two entries in buckets of their own, so each case checks one entry word
    hva[0] = 64'h0000_0000_9000_0000;
    hva[1] = hva[0] + 64'h4_0000;
    while (hash_index(hva[1], ALB_SIZE_4K, 2, h.hlog2) == hash_index(hva[0], ALB_SIZE_4K, 2, h.hlog2))
      hva[1] += 64'h1000;
    for (int k = 0; k < 2; k++) begin
      overflow = hinsert(h, 2, hva[k], ALB_SIZE_4K, 64'h6000 + 64'(k), PTE_V | PTE_RWX | (k == 0 ? PTE_A : 8'h0),
                         overflow);
      s2_leaf(h, (64'h6000 + 64'(k)) << 12, ALB_SIZE_4K, 64'hB_0000 + 64'(k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
    end
    for (int p = 0; p < 2; p++)
      s2_leaf(h, (h.hbase + 64'(p)) << 12, ALB_SIZE_4K, h.hbase + 64'(p) + (GUEST_OFFSET >> 12),
              PTE_V | PTE_R | PTE_W | PTE_U | PTE_A);
    for (int k = 0; k < 2; k++) begin
      bucket_gpa = (h.hbase << 12) + 64 * hash_index(hva[k], ALB_SIZE_4K, 2, h.hlog2);
      join_fault_case("hashed, bucket page D clear, S2ADUE clear", 13, 2, hva[k], k == 0, 64'hB_0000 + 64'(k),
                      hbucket(h, hash_index(hva[k], ALB_SIZE_4K, 2, h.hlog2)),
                      s2_slot(h, bucket_gpa, 0));
    end

    // Check that every refused case raised its faults
    if (u_cli.fault_count[ALB_FAULT_GUEST_PAGE] - gpf_before != 12)
      tb_fail($sformatf("%0d guest-page faults, expected 12", u_cli.fault_count[ALB_FAULT_GUEST_PAGE] - gpf_before));
  endtask

  initial begin : run_join_fault
    wait (test_go);
    if (test_name == "join_fault") begin
      test_found = 1'b1;
      t_join_fault();
      test_done = 1'b1;
    end
  end
