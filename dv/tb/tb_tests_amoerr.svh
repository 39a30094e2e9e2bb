// Joins on a failed AtomicCompare

  int unsigned amoerr_cases;
  int unsigned amoerr_faults;

  // Queue one request with the model's result, turned into an access fault where its own walk updates the erring word
  function automatic void amoerr_expect(string what, int unsigned client, int unsigned id, longint unsigned va,
                                        int unsigned acc, longint unsigned err_word, int unsigned want);
    int unsigned fault;
    longint unsigned ppn;
    int unsigned size;
    int unsigned span;
    int unsigned perm;
    int updates;
    updates = alb_model_expect(id, va, acc, cycle_now, fault, ppn, size, span, perm);
    for (int i = 0; i < updates; i++)
      if (alb_model_update_word(i) == (err_word & ~64'h7)) begin
        fault = ALB_FAULT_ACCESS;
        ppn = 0;
      end
    $display("[%0d] %s: client %0d acc %0d va %h, %0d updates, expects fault %0d ppn %h", cycle_now, what, client,
             acc, va, updates, fault, ppn);

    // Check that the model gives the case its intended outcome
    if (fault != want)
      tb_fail($sformatf("%s: model gives fault %0d for acc %0d, the case expects fault %0d (%s)", what, fault, acc,
                        want, alb_model_last_error()));
    if (fault == ALB_FAULT_ACCESS) amoerr_faults++;
    send_expect(client, id, va, acc, fault, ppn);
  endfunction

  // Send a read, a write and an execute on one page together while AtomicCompares to one word fail
  task automatic amoerr_case(string what, int unsigned id, longint unsigned va, longint unsigned err_word,
                             bit [1:0] resp, bit a_set, bit [2:0][3:0] want);
    int unsigned first_client;
    int unsigned acc[3];
    longint unsigned word_before;
    int unsigned sent_before;
    int errors_before;
    string name;
    name = $sformatf("%s, %s, SLVERR on %s", what, a_set ? string'("A set") : string'("A clear"),
                     resp == 2'b11 ? string'("R and B") : resp[0] ? string'("R") : string'("B"));
    $display("[%0d] join_amo_error: round %0d: %s, erring word %h", cycle_now, amoerr_cases, name, err_word);

    // Fail every AtomicCompare to the word's line
    word_before = mem_read(err_word);
    sent_before = u_mem.amo_errors_sent;
    errors_before = errors;
    u_mem.write_error[err_word >> 6] = 1;
    u_mem.amo_error_resp = resp;

    // Rotate the access types over the clients, so that each type starts the walk in some round
    first_client = (3 * amoerr_cases) % (ALB_NCLI - 2);
    for (int k = 0; k < 3; k++) acc[k] = (k + amoerr_cases) % 3;
    for (int k = 0; k < 3; k++)
      amoerr_expect(name, first_client + k, id, va + 64'h40 * k, acc[k], err_word, int'(want[acc[k]]));
    wait_idle(name);
    fq_drain(name);

    // Check that the error was seen and that memory kept the word
    if (u_mem.amo_errors_sent == sent_before) tb_fail($sformatf("%s: no AtomicCompare to %h was made", name, err_word));
    if (mem_read(err_word) != word_before)
      tb_fail($sformatf("%s: word %h reads %h after the failed AtomicCompare, expected %h", name, err_word,
                        mem_read(err_word), word_before));
    u_mem.write_error.delete(err_word >> 6);
    u_mem.amo_error_resp = 2'b11;
    // Report the round. With A clear, a single failed AtomicCompare shows that the three shared one walk
    $display("[%0d] join_amo_error: round %0d: %s: %s, %0d errors, %0d failed AtomicCompares", cycle_now,
             amoerr_cases, name, errors == errors_before ? "pass" : "FAIL", errors - errors_before,
             u_mem.amo_errors_sent - sent_before);
    amoerr_cases++;
  endtask

  // Expected fault per access type when every type passes the leaf: only those that need the update fail
  function automatic bit [2:0][3:0] amoerr_plain(bit a_set);
    bit [2:0][3:0] want;
    want[ALB_ACC_READ] = a_set ? 4'(ALB_FAULT_NONE) : 4'(ALB_FAULT_ACCESS);
    want[ALB_ACC_WRITE] = 4'(ALB_FAULT_ACCESS);
    want[ALB_ACC_EXEC] = a_set ? 4'(ALB_FAULT_NONE) : 4'(ALB_FAULT_ACCESS);
    return want;
  endfunction

  // The same with one access type refused by the leaf and given its own fault
  function automatic bit [2:0][3:0] amoerr_refused(bit a_set, int unsigned refused, int unsigned fault);
    bit [2:0][3:0] want;
    want = amoerr_plain(a_set);
    want[refused] = 4'(fault);
    return want;
  endfunction

  function automatic bit bucket_taken(longint unsigned used[$], longint unsigned index);
    foreach (used[i]) if (used[i] == index) return 1;
    return 0;
  endfunction

  task automatic t_join_amo_error();
    ctx_t c;
    ctx_t h;
    ctx_t n;
    longint unsigned va;
    longint unsigned gppn;
    longint unsigned table_gpa;
    longint unsigned table_slot;
    longint unsigned final_slot;
    longint unsigned index;
    longint unsigned used[$];
    int unsigned kind;
    bit a_set;
    bit [1:0] resp;
    int unsigned group;
    string stages;
    string case_what[$];
    int unsigned case_id[$];
    longint unsigned case_va[$];
    longint unsigned case_word[$];
    bit [1:0] case_resp[$];
    bit case_a_set[$];
    bit [2:0][3:0] case_want[$];
    longint unsigned hppn;
    bit [7:0] s1_flags;
    bit [7:0] s2_flags;
    bit [7:0] table_flags;
    int unsigned refused;
    int unsigned id;
    group = knob("GROUP", 0);
    // Keep going through every round, so that a run shows each failing one
    if (!$test$plusargs("ERRLIMIT")) error_limit = 200;
    mem_setup(100, 1, 0, 0);
    bring_up();
    fq_setup(5);
    fq_drop_ok = 0;
    alb_model_set_error_records(knob("STRICT_RECORDS", 1));
    u_mem.verbose = 1;
    amoerr_cases = 0;
    amoerr_faults = 0;

    // Build every table before the first request, because the testbench's own writes are not snooped

    // Map single-stage Sv39 pages with the leaf's D clear, and with A clear too
    c = new_radix_ctx(0, ALB_S1_SV39, 0, 1, 0);
    for (int k = 0; k < 5 && group inside {0, 1}; k++) begin
      a_set = k < 3;
      resp = k == 0 || k == 3 ? 2'b01 : k == 1 || k == 4 ? 2'b10 : 2'b11;
      va = slot_va(ALB_S1_SV39, 3) + (64'(k) << 21) + 64'h5000;
      map_page(c, va, ALB_SIZE_4K, 64'h7_0000 + 64'(k), PTE_V | PTE_RWX | (a_set ? PTE_A : 8'h0));
      case_what.push_back("sv39");
      case_id.push_back(0);
      case_va.push_back(va);
      case_word.push_back(s1_slot(c, va, 0));
      case_resp.push_back(resp);
      case_a_set.push_back(a_set);
      case_want.push_back(amoerr_plain(a_set));
    end

    // Map single-stage hashed entries, each in a bucket of its own
    h = nested_hashed_ctx(1, 0, 4, 2, 1, 15'(ALB_SIZE_4K), 1, 0);
    va = 64'h0000_0000_9000_0000;
    for (int k = 0; k < 3 && group inside {0, 2}; k++) begin
      a_set = k < 2;
      resp = k == 1 ? 2'b10 : 2'b01;
      while (bucket_taken(used, hash_index(va, ALB_SIZE_4K, 1, h.hlog2))) va += 64'h1000;
      index = hash_index(va, ALB_SIZE_4K, 1, h.hlog2);
      used.push_back(index);
      hput(h, 1, index, 0, va, ALB_SIZE_4K, 64'h8_0000 + 64'(k), PTE_V | PTE_RWX | (a_set ? PTE_A : 8'h0));
      case_what.push_back("hashed");
      case_id.push_back(1);
      case_va.push_back(va);
      case_word.push_back(hbucket(h, index));
      case_resp.push_back(resp);
      case_a_set.push_back(a_set);
      case_want.push_back(amoerr_plain(a_set));
      va += 64'h4_0000;
    end

    // Map Sv39 over Sv39x4 and Sv48 over Sv48x4, each page in a leaf table page of its own
    for (int m = 0; m < 2; m++) begin
      stages = m == 0 ? "sv39 over sv39x4" : "sv48 over sv48x4";
      n = m == 0 ? nested_ctx(2, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0) : nested_ctx(3, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);
      for (int k = 0; k < (m == 0 ? 9 : 4) && group inside {0, 3 + m}; k++) begin
        kind = k % 3;
        if (m == 0) begin
          a_set = k < 6;
          resp = (k / 3) % 2 == 0 ? 2'b01 : 2'b10;
          if (k >= 6) resp = k == 7 ? 2'b10 : 2'b01;
        end else begin
          a_set = k < 3;
          resp = k == 1 ? 2'b01 : k == 3 ? 2'b11 : 2'b10;
        end
        va = slot_va(m == 0 ? ALB_S1_SV39 : ALB_S1_SV48, 2) + (64'(k) << 21) + 64'h3000;
        gppn = 64'h5_0000 + 64'(16 * m + k);

        // Leave one update to make: first-stage D (and A) through a table page with D clear, or final-page D (and A)
        if (kind < 2) begin
          s1_leaf(n, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | (a_set ? PTE_A : 8'h0));
          s2_leaf(n, gppn << 12, ALB_SIZE_4K, 64'hA_0000 + 64'(16 * m + k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
        end else begin
          s1_leaf(n, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD);
          s2_leaf(n, gppn << 12, ALB_SIZE_4K, 64'hA_0000 + 64'(16 * m + k),
                  PTE_V | PTE_RWX | PTE_U | (a_set ? PTE_A : 8'h0));
        end
        table_gpa = leaf_table_gpa(n, va);
        table_slot = s2_slot(n, table_gpa, 0);
        final_slot = s2_slot(n, gppn << 12, 0);
        mem_write(table_slot, make_pte((table_gpa + GUEST_OFFSET) >> 12,
                                       kind < 2 ? PTE_V | PTE_R | PTE_W | PTE_U | PTE_A :
                                           PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD));
        case_id.push_back(2 + m);
        case_va.push_back(va);
        case_resp.push_back(resp);
        case_a_set.push_back(a_set);
        case_want.push_back(amoerr_plain(a_set));
        case (kind)
          0: begin
            case_what.push_back({stages, ", first-stage update"});
            case_word.push_back(s1_slot(n, va, 0));
          end
          1: begin
            case_what.push_back({stages, ", second-stage update of the table page"});
            case_word.push_back(table_slot);
          end
          default: begin
            case_what.push_back({stages, ", second-stage update of the final page"});
            case_word.push_back(final_slot);
          end
        endcase
      end
    end

    // Refuse one joined request at the final page's second-stage leaf, whose A update fails (GROUP 5)
    for (int m = 0; m < 2; m++) begin
      stages = m == 0 ? "sv39 over sv39x4" : "sv48 over sv48x4";
      id = 4 + m;
      n = m == 0 ? nested_ctx(id, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0) : nested_ctx(id, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);
      for (int k = 0; k < 4 && group inside {0, 5}; k++) begin
        refused = k < 2 ? ALB_ACC_EXEC : ALB_ACC_WRITE;
        resp = k % 2 == 0 ? 2'b01 : 2'b10;
        va = slot_va(m == 0 ? ALB_S1_SV39 : ALB_S1_SV48, 2) + (64'(k) << 21) + 64'h3000;
        gppn = 64'h6_0000 + 64'(16 * m + k);
        s2_flags = PTE_V | PTE_R | PTE_U | (refused == ALB_ACC_EXEC ? PTE_W : PTE_X);
        s1_leaf(n, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | PTE_AD);
        s2_leaf(n, gppn << 12, ALB_SIZE_4K, 64'hB_0000 + 64'(16 * m + k), s2_flags);
        table_gpa = leaf_table_gpa(n, va);
        mem_write(s2_slot(n, table_gpa, 0), make_pte((table_gpa + GUEST_OFFSET) >> 12,
                                                      PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD));
        case_what.push_back({stages, ", second-stage update of the final page, ",
                             refused == ALB_ACC_EXEC ? "X clear there" : "W clear there"});
        case_id.push_back(id);
        case_va.push_back(va);
        case_word.push_back(s2_slot(n, gppn << 12, 0));
        case_resp.push_back(resp);
        case_a_set.push_back(0);
        case_want.push_back(amoerr_refused(0, refused, ALB_FAULT_GUEST_PAGE));
      end
    end

    // Refuse one joined request at the first-stage leaf, whose update fails (GROUP 6): Sv39 first
    c = new_radix_ctx(6, ALB_S1_SV39, 0, 1, 0);
    for (int k = 0; k < 3 && group inside {0, 6}; k++) begin
      refused = k == 1 ? ALB_ACC_WRITE : ALB_ACC_EXEC;
      a_set = k == 2;
      resp = k == 0 ? 2'b01 : k == 1 ? 2'b10 : 2'b11;
      s1_flags = PTE_V | PTE_R | (refused == ALB_ACC_EXEC ? PTE_W : PTE_X) | (a_set ? PTE_A : 8'h0);
      va = slot_va(ALB_S1_SV39, 5) + (64'(k) << 21) + 64'h5000;
      map_page(c, va, ALB_SIZE_4K, 64'h7_1000 + 64'(k), s1_flags);
      case_what.push_back(refused == ALB_ACC_EXEC ? "sv39, X clear" : "sv39, W clear");
      case_id.push_back(6);
      case_va.push_back(va);
      case_word.push_back(s1_slot(c, va, 0));
      case_resp.push_back(resp);
      case_a_set.push_back(a_set);
      case_want.push_back(amoerr_refused(a_set, refused, ALB_FAULT_PAGE));
    end

    // Refuse one at an entry of a single-stage hashed table
    h = nested_hashed_ctx(7, 0, 4, 2, 1, 15'(ALB_SIZE_4K), 1, 0);
    used.delete();
    va = 64'h0000_0000_9100_0000;
    for (int k = 0; k < 2 && group inside {0, 6}; k++) begin
      refused = k == 0 ? ALB_ACC_EXEC : ALB_ACC_WRITE;
      resp = k == 0 ? 2'b10 : 2'b01;
      while (bucket_taken(used, hash_index(va, ALB_SIZE_4K, 7, h.hlog2))) va += 64'h1000;
      index = hash_index(va, ALB_SIZE_4K, 7, h.hlog2);
      used.push_back(index);
      hput(h, 7, index, 0, va, ALB_SIZE_4K, 64'h8_1000 + 64'(k),
           PTE_V | PTE_R | (refused == ALB_ACC_EXEC ? PTE_W : PTE_X));
      case_what.push_back(refused == ALB_ACC_EXEC ? "hashed, X clear" : "hashed, W clear");
      case_id.push_back(7);
      case_va.push_back(va);
      case_word.push_back(hbucket(h, index));
      case_resp.push_back(resp);
      case_a_set.push_back(0);
      case_want.push_back(amoerr_refused(0, refused, ALB_FAULT_PAGE));
      va += 64'h4_0000;
    end

    // Refuse one at the first-stage leaf of Sv39 over Sv39x4 and Sv48 over Sv48x4, failing either update
    for (int m = 0; m < 2; m++) begin
      stages = m == 0 ? "sv39 over sv39x4" : "sv48 over sv48x4";
      id = 8 + m;
      n = m == 0 ? nested_ctx(id, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0) : nested_ctx(id, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);
      for (int k = 0; k < 4 && group inside {0, 6}; k++) begin
        refused = k % 2 == 1 ? ALB_ACC_WRITE : ALB_ACC_EXEC;
        resp = k % 2 == 1 ? 2'b10 : 2'b01;
        table_flags = PTE_V | PTE_R | PTE_W | PTE_U | (k == 0 ? PTE_AD : PTE_A);
        va = slot_va(m == 0 ? ALB_S1_SV39 : ALB_S1_SV48, 2) + (64'(k) << 21) + 64'h3000;
        gppn = 64'h6_0100 + 64'(16 * m + k);
        s1_leaf(n, va, ALB_SIZE_4K, gppn, PTE_V | PTE_R | (refused == ALB_ACC_EXEC ? PTE_W : PTE_X));
        s2_leaf(n, gppn << 12, ALB_SIZE_4K, 64'hB_0100 + 64'(16 * m + k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
        table_gpa = leaf_table_gpa(n, va);
        table_slot = s2_slot(n, table_gpa, 0);
        mem_write(table_slot, make_pte((table_gpa + GUEST_OFFSET) >> 12, table_flags));
        case_what.push_back($sformatf("%s, %s, table page D %s, %s", stages,
                                      refused == ALB_ACC_EXEC ? "first-stage X clear" : "first-stage W clear",
                                      k == 0 ? "set" : "clear",
                                      k >= 2 ? "second-stage update of the table page" : "first-stage update"));
        case_id.push_back(id);
        case_va.push_back(va);
        case_word.push_back(k >= 2 ? table_slot : s1_slot(n, va, 0));
        case_resp.push_back(resp);
        case_a_set.push_back(0);
        case_want.push_back(amoerr_refused(0, refused, ALB_FAULT_PAGE));
      end
    end

    // Fail the hit entry's update of a hashed table over Sv39x4 and over Sv48x4 (GROUP 7)
    for (int m = 0; m < 2; m++) begin
      stages = m == 0 ? "hashed over sv39x4" : "hashed over sv48x4";
      id = 10 + m;
      h = nested_hashed_ctx(id, m == 0 ? ALB_S2_SV39X4 : ALB_S2_SV48X4, 4, 2, 1, 15'(ALB_SIZE_4K), 1, 0);
      used.delete();
      va = 64'h0000_0000_9200_0000;
      for (int k = 0; k < 5 && group inside {0, 7}; k++) begin
        resp = k % 2 == 0 ? 2'b01 : 2'b10;
        a_set = k >= 3;
        refused = k == 2 ? ALB_ACC_WRITE : ALB_ACC_EXEC;
        s1_flags = k == 0 || k == 4 ? PTE_V | PTE_RWX : PTE_V | PTE_R | (refused == ALB_ACC_EXEC ? PTE_W : PTE_X);
        if (k == 3) s1_flags |= PTE_A;
        if (k == 4) s1_flags |= PTE_AD;
        s2_flags = k == 4 ? PTE_V | PTE_R | PTE_W | PTE_U : PTE_V | PTE_RWX | PTE_U | PTE_AD;
        while (bucket_taken(used, hash_index(va, ALB_SIZE_4K, id, h.hlog2))) va += 64'h1000;
        index = hash_index(va, ALB_SIZE_4K, id, h.hlog2);
        used.push_back(index);
        gppn = 64'h6_0200 + 64'(16 * m + k);
        hppn = 64'hB_0200 + 64'(16 * m + k);
        hput(h, id, index, 0, va, ALB_SIZE_4K, gppn, s1_flags);
        s2_leaf(h, gppn << 12, ALB_SIZE_4K, hppn, s2_flags);
        case_id.push_back(id);
        case_va.push_back(va);
        case_resp.push_back(resp);
        case_a_set.push_back(a_set);
        case (k)
          0: begin
            case_what.push_back({stages, ", entry update"});
            case_word.push_back(hbucket(h, index));
            case_want.push_back(amoerr_plain(0));
          end
          1, 2, 3: begin
            case_what.push_back({stages, ", entry update, ", refused == ALB_ACC_EXEC ? "X clear" : "W clear"});
            case_word.push_back(hbucket(h, index));
            case_want.push_back(amoerr_refused(a_set, refused, ALB_FAULT_PAGE));
          end
          default: begin
            case_what.push_back({stages, ", second-stage update of the final page, X clear there"});
            case_word.push_back(s2_slot(h, gppn << 12, 0));
            case_want.push_back(amoerr_refused(0, refused, ALB_FAULT_GUEST_PAGE));
          end
        endcase
        va += 64'h4_0000;
      end
    end

    // Fail a first-stage update made at once, the table page's second-stage D already set (GROUP 8)
    for (int m = 0; m < 2; m++) begin
      stages = m == 0 ? "sv39 over sv39x4" : "sv48 over sv48x4";
      id = 12 + m;
      n = m == 0 ? nested_ctx(id, ALB_S1_SV39, ALB_S2_SV39X4, 1, 0) : nested_ctx(id, ALB_S1_SV48, ALB_S2_SV48X4, 1, 0);
      for (int k = 0; k < 4 && group inside {0, 8}; k++) begin
        a_set = k == 3;
        resp = k == 1 ? 2'b10 : k == 2 ? 2'b11 : 2'b01;
        va = slot_va(m == 0 ? ALB_S1_SV39 : ALB_S1_SV48, 2) + (64'(k) << 21) + 64'h3000;
        gppn = 64'h6_0300 + 64'(16 * m + k);
        s1_leaf(n, va, ALB_SIZE_4K, gppn, PTE_V | PTE_RWX | (a_set ? PTE_A : 8'h0));
        s2_leaf(n, gppn << 12, ALB_SIZE_4K, 64'hB_0300 + 64'(16 * m + k), PTE_V | PTE_RWX | PTE_U | PTE_AD);
        table_gpa = leaf_table_gpa(n, va);
        mem_write(s2_slot(n, table_gpa, 0), make_pte((table_gpa + GUEST_OFFSET) >> 12,
                                                      PTE_V | PTE_R | PTE_W | PTE_U | PTE_AD));
        case_what.push_back({stages, ", first-stage update, table page D set"});
        case_id.push_back(id);
        case_va.push_back(va);
        case_word.push_back(s1_slot(n, va, 0));
        case_resp.push_back(resp);
        case_a_set.push_back(a_set);
        case_want.push_back(amoerr_plain(a_set));
      end
    end

    // Run the rounds
    foreach (case_va[k])
      amoerr_case(case_what[k], case_id[k], case_va[k], case_word[k], case_resp[k], case_a_set[k], case_want[k]);

    $display("[%0d] join_amo_error: %0d rounds, %0d access faults expected, %0d seen, %0d AtomicCompare errors sent",
             cycle_now, amoerr_cases, amoerr_faults, u_cli.fault_count[ALB_FAULT_ACCESS], u_mem.amo_errors_sent);
    if (u_cli.fault_count[ALB_FAULT_ACCESS] != amoerr_faults)
      tb_fail($sformatf("%0d access faults, expected %0d", u_cli.fault_count[ALB_FAULT_ACCESS], amoerr_faults));
    alb_model_set_error_records(0);
  endtask

  initial begin : run_join_amo_error
    wait (test_go);
    if (test_name == "join_amo_error") begin
      test_found = 1'b1;
      t_join_amo_error();
      test_done = 1'b1;
    end
  end
