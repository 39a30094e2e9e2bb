// Hashed step unit test

module tb_hash_step;

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SEEN_N = ALB_HASH_BOUND_MAX - 1;
  localparam int RANDOM_FOLDS = 4000;
  localparam int RANDOM_LINES = 4000;
  localparam int RANDOM_STEPS = 4000;

  // Design ports
  logic [ALB_LINE_BITS-1:0] hc_line;
  logic [ALB_VA_W-1:0] hc_va;
  logic [ALB_SIZE_W-1:0] hc_size;
  logic [ALB_CTXID_W-1:0] hc_ctxid;
  logic hc_hit;
  logic [1:0] hc_sel;
  logic [ALB_PTE_W-1:0] hc_entry;
  logic hc_rsvd;
  logic hc_next_v;
  logic [ALB_HASH_IDX_W-1:0] hc_next_index;
  logic hs_err;
  logic hs_hit;
  logic [ALB_PTE_W-1:0] hs_entry;
  logic hs_rsvd;
  logic hs_next_v;
  logic [ALB_HASH_IDX_W-1:0] hs_next_index;
  logic [ALB_HASH_IDX_W-1:0] hs_index;
  logic [SEEN_N*ALB_HASH_IDX_W-1:0] hs_seen;
  logic [3:0] hs_count;
  logic [2:0] hs_probe;
  logic [ALB_PPN_W-1:0] hs_hbase;
  logic [ALB_PPN_W-ALB_HASH_IDX_W+5:0] hs_hrun;
  logic [4:0] hs_hlog2;
  logic [3:0] hs_hbound;
  logic [2:0] hs_hnprobe;
  logic [14:0] hs_horder;
  logic [ALB_CTXID_W-1:0] hs_ctxid;
  logic [ALB_VA_W-1:0] hs_va;
  logic [2:0] hs_acc;
  logic hs_umode;
  logic hs_adue;
  logic hs_next;
  logic hs_new_probe;
  logic [ALB_HASH_IDX_W-1:0] hs_to_index;
  logic [ALB_PA_W-1:0] hs_to_addr;
  logic hs_leaf;
  logic [ALB_FAULT_W-1:0] hs_fault;
  logic hs_update;
  logic [ALB_PERM_W-1:0] hs_new_perm;
  logic hs_pass;
  logic [ALB_PPN_W-1:0] hs_ppn;
  logic [ALB_SIZE_W-1:0] hs_size;

  alb_hash_step u_dut (
      .hc_line      (hc_line),
      .hc_va        (hc_va),
      .hc_size      (hc_size),
      .hc_ctxid     (hc_ctxid),
      .hc_hit       (hc_hit),
      .hc_sel       (hc_sel),
      .hc_entry     (hc_entry),
      .hc_rsvd      (hc_rsvd),
      .hc_next_v    (hc_next_v),
      .hc_next_index(hc_next_index),
      .hs_err       (hs_err),
      .hs_hit       (hs_hit),
      .hs_entry     (hs_entry),
      .hs_rsvd      (hs_rsvd),
      .hs_next_v    (hs_next_v),
      .hs_next_index(hs_next_index),
      .hs_index     (hs_index),
      .hs_seen      (hs_seen),
      .hs_count     (hs_count),
      .hs_probe     (hs_probe),
      .hs_hbase     (hs_hbase),
      .hs_hrun      (hs_hrun),
      .hs_hlog2     (hs_hlog2),
      .hs_hbound    (hs_hbound),
      .hs_hnprobe   (hs_hnprobe),
      .hs_horder    (hs_horder),
      .hs_ctxid     (hs_ctxid),
      .hs_va        (hs_va),
      .hs_acc       (hs_acc),
      .hs_umode     (hs_umode),
      .hs_adue      (hs_adue),
      .hs_next      (hs_next),
      .hs_new_probe (hs_new_probe),
      .hs_to_index  (hs_to_index),
      .hs_to_addr   (hs_to_addr),
      .hs_leaf      (hs_leaf),
      .hs_fault     (hs_fault),
      .hs_update    (hs_update),
      .hs_new_perm  (hs_new_perm),
      .hs_pass      (hs_pass),
      .hs_ppn       (hs_ppn),
      .hs_size      (hs_size)
  );

  // Random numbers from one seeded generator
  longint unsigned rng_state = 64'd1;

  function automatic longint unsigned rnd64();
    rng_state = rng_state * 64'h5851_F42D_4C95_7F2D + 64'h1405_7B7E_F767_814F;
    return rng_state ^ (rng_state >> 29);
  endfunction

  function automatic int unsigned rnd(input int unsigned n);
    return int'(rnd64() % 64'(n));
  endfunction

  // Scoreboard
  int passes = 0;
  int fails = 0;

  // Keep the run of set upper base bits beside the base, as the walk's registers do
  always_comb begin
    hs_hrun[0] = 1'b1;
    for (int b = 1; b < $bits(hs_hrun); b++) hs_hrun[b] = hs_hrun[b-1] && hs_hbase[ALB_HASH_IDX_W-6+b-1];
  end

  task automatic check(input bit ok, input string what);
    if (ok) passes++;
    else begin
      fails++;
      if (fails <= 20) $display("FAIL: %s", what);
    end
  endtask

  // Reference: VA shift of a size code
  function automatic int unsigned shift_of(input int unsigned size);
    case (size)
      0: return 12;
      1: return 16;
      2: return 21;
      3: return 30;
      default: return 39;
    endcase
  endfunction

  // Reference: fold(x) is the XOR of the HLOG2-bit chunks of x from bit 0
  function automatic longint unsigned fold(input longint unsigned x, input int unsigned hlog2);
    longint unsigned r;
    longint unsigned mask;
    if (hlog2 == 0) return 0;
    mask = (64'h1 << hlog2) - 1;
    r = 0;
    while (x != 0) begin
      r = r ^ (x & mask);
      x = x >> hlog2;
    end
    return r;
  endfunction

  function automatic longint unsigned vpn_of(input longint unsigned va, input int unsigned size);
    return (va & ((64'h1 << 57) - 1)) >> shift_of(size);
  endfunction

  function automatic longint unsigned index_of(input longint unsigned va, input int unsigned size,
                                               input int unsigned ctxid, input int unsigned hlog2);
    return fold(vpn_of(va, size), hlog2) ^ fold(64'(ctxid), hlog2);
  endfunction

  // Build an entry
  function automatic logic [127:0] entry(input bit v, input logic [7:0] flags,
                                         input int unsigned size, input longint unsigned ppn,
                                         input logic [7:0] next, input int unsigned ctxid,
                                         input longint unsigned tag, input logic [2:0] rsvd);
    logic [127:0] e;
    e = '0;
    e[7:0] = flags;
    e[0] = v;
    e[10:8] = 3'(size);
    e[55:12] = 44'(ppn);
    e[63:56] = next;
    e[79:64] = 16'(ctxid);
    e[124:80] = 45'(tag);
    e[127:125] = rsvd;
    return e;
  endfunction

  // Drive the step inputs to a quiet miss with no chain and no further probe
  task automatic step_idle();
    hs_err = 0;
    hs_hit = 0;
    hs_entry = '0;
    hs_rsvd = 0;
    hs_next_v = 0;
    hs_next_index = '0;
    hs_index = '0;
    hs_seen = '0;
    hs_count = '0;
    hs_probe = '0;
    hs_hbase = '0;
    hs_hlog2 = '0;
    hs_hbound = 4'd1;
    hs_hnprobe = 3'd1;
    hs_horder = '0;
    hs_ctxid = '0;
    hs_va = '0;
    hs_acc = 3'b001;
    hs_umode = 0;
    hs_adue = 0;
  endtask

  // Ask for the first bucket of the next probe, which folds VA and context ID
  task automatic fold_case(input longint unsigned va, input int unsigned size,
                           input int unsigned ctxid, input int unsigned hlog2,
                           input longint unsigned hbase, input longint unsigned want,
                           input string what);
    step_idle();
    hs_va = va;
    hs_ctxid = 16'(ctxid);
    hs_hlog2 = 5'(hlog2);
    hs_hbase = 44'(hbase);
    hs_probe = 3'd0;
    hs_hnprobe = 3'd2;
    hs_horder = {9'd0, 3'(size), 3'd0};
    #1;
    check(hs_next && hs_new_probe && hs_fault == ALB_FAULT_NONE,
          $sformatf("%s: next probe not taken", what));
    check(hs_to_index == 24'(want), $sformatf("%s: index %h, expected %h", what, hs_to_index, want));
    check(hs_to_addr == 56'((hbase << 12) + 64 * want),
          $sformatf("%s: bucket address %h, expected %h", what, hs_to_addr,
                    (hbase << 12) + 64 * want));
  endtask

  // Fold against the worked example and the reference
  task automatic test_fold();
    longint unsigned va;
    int unsigned size;
    int unsigned ctxid;
    int unsigned hlog2;
    $display("test: index fold");
    fold_case(64'h0000_0012_3456_7000, 0, 16'h0123, 10, 44'h0, 64'h087, "example at 4 KiB");
    fold_case(64'h0000_0012_3456_7000, 2, 16'h0123, 10, 44'h0, 64'h0A5, "example at 2 MiB");
    fold_case(64'h0000_0012_3456_7000, 0, 16'h0123, 10, 44'h8_0000, 64'h087, "example with base");
    check(index_of(64'h0000_0012_3456_7000, 0, 16'h0123, 10) == 64'h087, "reference example");
    // Bases whose low bits carry into runs of set upper bits, up to the wrap of the base
    fold_case(64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20, 44'h3_FFFF, index_of(
              64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20), "carry out of the low base bits");
    fold_case(64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20, 44'h7FF_FFFF_FFFF, index_of(
              64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20), "carry through the upper base bits");
    fold_case(64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20, 44'hFFF_FFFF_FFFF, index_of(
              64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20), "carry past the top of the base");
    fold_case(64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20, 44'hF0F_0FFF_FFFF, index_of(
              64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, 20), "carry into a short run");
    for (int h = 0; h <= ALB_HASH_LOG2_MAX; h++) begin
      fold_case(64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, h, 44'h123, index_of(
                64'hFFFF_FFFF_FFFF_F000, 0, 16'hFFFF, h), $sformatf("all ones, HLOG2 %0d", h));
    end
    for (int n = 0; n < RANDOM_FOLDS; n++) begin
      va = rnd64();
      size = rnd(5);
      ctxid = rnd(65536);
      hlog2 = rnd(ALB_HASH_LOG2_MAX + 1);
      fold_case(va, size, ctxid, hlog2, rnd64() & 44'hFFF_FFFF_FFFF, index_of(va, size, ctxid, hlog2
                ), $sformatf("random fold va %h size %0d ctx %h HLOG2 %0d", va, size, ctxid, hlog2));
    end
  endtask

  // Compare one line
  task automatic compare_case(input logic [127:0] ents[4], input longint unsigned va,
                              input int unsigned size, input int unsigned ctxid, input string what);
    int want;
    longint unsigned tag;
    logic [31:0] pointer;
    tag = vpn_of(va, size);
    want = -1;
    for (int e = 3; e >= 0; e--) begin
      if (ents[e][0] && ents[e][10:8] == 3'(size) && ents[e][79:64] == 16'(ctxid) &&
          ents[e][124:80] == 45'(tag))
        want = e;
    end
    pointer = {ents[3][63:56], ents[2][63:56], ents[1][63:56], ents[0][63:56]};
    hc_line = {ents[3], ents[2], ents[1], ents[0]};
    hc_va = va;
    hc_size = 3'(size);
    hc_ctxid = 16'(ctxid);
    #1;
    check(hc_hit == (want >= 0), $sformatf("%s: hit %0d, expected entry %0d", what, hc_hit, want));
    if (want >= 0) begin
      check(hc_sel == 2'(want), $sformatf("%s: entry %0d, expected %0d", what, hc_sel, want));
      check(hc_entry == ents[want][63:0], $sformatf("%s: low word %h", what, hc_entry));
      check(hc_rsvd == (ents[want][127:125] != 0), $sformatf("%s: reserved flag", what));
    end
    check(hc_next_v == pointer[31] && hc_next_index == pointer[23:0],
          $sformatf("%s: pointer %0d %h, expected %h", what, hc_next_v, hc_next_index, pointer));
  endtask

  // Entry compare with one field off at a time, and several hits
  task automatic test_compare();
    logic [127:0] ents[4];
    longint unsigned va;
    longint unsigned tag;
    int unsigned size;
    int unsigned ctxid;
    int hit_at;
    int off;
    $display("test: entry compare and overflow pointer");
    va = 64'h0000_0012_3456_7000;
    for (int e = 0; e < 4; e++) ents[e] = '0;
    ents[2] = entry(1, 8'h0F, 0, 64'h1234, 8'h00, 16'h0123, vpn_of(va, 0), 3'd0);
    compare_case(ents, va, 0, 16'h0123, "single hit in entry 2");
    ents[1] = ents[2];
    ents[1][127] = 1'b1;
    compare_case(ents, va, 0, 16'h0123, "two hits take entry 1");
    ents[0] = ents[2];
    ents[0][0] = 1'b0;
    compare_case(ents, va, 0, 16'h0123, "invalid entry 0 is skipped");
    compare_case(ents, va, 2, 16'h0123, "other size misses");
    compare_case(ents, va, 0, 16'h0124, "other context misses");
    compare_case(ents, va + 64'h1000, 0, 16'h0123, "other page misses");
    // Pointer bytes ride in every entry whatever its state
    ents[0][63:56] = 8'h56;
    ents[1][63:56] = 8'h34;
    ents[2][63:56] = 8'h12;
    ents[3][63:56] = 8'h80;
    compare_case(ents, va, 0, 16'h0123, "pointer gathered");
    for (int n = 0; n < RANDOM_LINES; n++) begin
      va = rnd64();
      size = rnd(5);
      ctxid = rnd(4);
      tag = vpn_of(va, size);
      hit_at = rnd(6) - 1;
      for (int e = 0; e < 4; e++) begin
        ents[e] = {rnd64(), rnd64()};
        ents[e][10:8] = 3'(rnd(5));
        if (e == hit_at || rnd(4) == 0) begin
          ents[e] = entry(1, 8'(rnd64()), size, rnd64(), 8'(rnd64()), ctxid, tag, 3'(rnd(8) == 0 ? rnd(8) : 0));
          off = rnd(8);
          if (e != hit_at) begin
            case (off)
              0: ents[e][0] = 1'b0;
              1: ents[e][10:8] = 3'((size + 1) % 5);
              2: ents[e][79:64] = ents[e][79:64] ^ (16'h1 << rnd(16));
              3: ents[e][124:80] = ents[e][124:80] ^ (45'h1 << rnd(45));
              default: ;
            endcase
          end
        end
      end
      compare_case(ents, va, size, ctxid, $sformatf("random line %0d", n));
    end
  endtask

  // Chain bound, loops and the probe order
  task automatic test_chain();
    logic [ALB_HASH_IDX_W-1:0] seen[SEEN_N];
    int unsigned count;
    int unsigned bound;
    bit loop;
    bit over;
    bit more;
    $display("test: chain pointer, bound, loop and probe order");
    // Follow a pointer while under the bound
    step_idle();
    hs_hbound = 4'd3;
    hs_index = 24'h10;
    hs_next_v = 1;
    hs_next_index = 24'h22;
    hs_hbase = 44'h400;
    #1;
    check(hs_next && !hs_new_probe && hs_to_index == 24'h22, "first chain step");
    check(hs_to_addr == 56'h40_0880, $sformatf("chain bucket address %h", hs_to_addr));
    // The bound counts the bucket just read
    hs_count = 4'd2;
    hs_seen = {120'd0, 24'h11, 24'h12};
    #1;
    check(!hs_next && hs_fault == ALB_FAULT_HASH_CHAIN, "chain over the bound");
    // Pointer back to the bucket just read
    hs_count = 4'd0;
    hs_next_index = 24'h10;
    #1;
    check(!hs_next && hs_fault == ALB_FAULT_HASH_CHAIN, "chain to itself");
    // Pointer back to an earlier bucket of this probe
    hs_hbound = 4'd8;
    hs_count = 4'd2;
    hs_next_index = 24'h12;
    #1;
    check(!hs_next && hs_fault == ALB_FAULT_HASH_CHAIN, "loop to an earlier bucket");
    // A stale list slot past the count is no loop
    hs_count = 4'd1;
    hs_seen = {120'd0, 24'h12, 24'h11};
    #1;
    check(hs_next && hs_fault == ALB_FAULT_NONE, "slot past the count ignored");
    // No pointer and no further size is a page fault
    step_idle();
    hs_probe = 3'd1;
    hs_hnprobe = 3'd2;
    #1;
    check(!hs_next && hs_fault == ALB_FAULT_PAGE, "miss on the last size");
    // An AXI error wins over everything
    hs_err = 1;
    hs_hit = 1;
    hs_next_v = 1;
    #1;
    check(!hs_next && !hs_leaf && hs_fault == ALB_FAULT_ACCESS, "bucket read error");
    // Random chains against the rule
    for (int n = 0; n < RANDOM_STEPS; n++) begin
      step_idle();
      bound = 1 + rnd(8);
      count = rnd(bound);
      hs_hbound = 4'(bound);
      hs_count = 4'(count);
      hs_index = 24'(rnd(16));
      for (int s = 0; s < SEEN_N; s++) begin
        seen[s] = 24'(rnd(16));
        hs_seen[s*ALB_HASH_IDX_W+:ALB_HASH_IDX_W] = seen[s];
      end
      hs_next_v = rnd(4) != 0;
      hs_next_index = 24'(rnd(16));
      hs_hnprobe = 3'(1 + rnd(5));
      hs_probe = 3'(rnd(hs_hnprobe));
      hs_horder = 15'(rnd64());
      loop = (hs_next_index == hs_index);
      for (int s = 0; s < SEEN_N; s++) if (s < count && seen[s] == hs_next_index) loop = 1;
      over = (count + 1 >= bound);
      more = (hs_probe + 1 < hs_hnprobe);
      #1;
      if (hs_next_v) begin
        check(hs_next == !(loop || over) && !hs_new_probe,
              $sformatf("random chain %0d: next %0d (loop %0d, over %0d)", n, hs_next, loop, over));
        check(hs_fault == ((loop || over) ? ALB_FAULT_HASH_CHAIN : ALB_FAULT_NONE),
              $sformatf("random chain %0d: fault %0d", n, hs_fault));
      end else begin
        check(hs_next == more && hs_new_probe == more,
              $sformatf("random end of chain %0d: next %0d, more %0d", n, hs_next, more));
        check(hs_fault == (more ? ALB_FAULT_NONE : ALB_FAULT_PAGE),
              $sformatf("random end of chain %0d: fault %0d", n, hs_fault));
      end
    end
  endtask

  // Leaf checks of the hit entry
  task automatic leaf_case(input logic [127:0] ent, input longint unsigned va,
                           input logic [2:0] acc, input bit umode, input bit adue,
                           input string what);
    int unsigned size;
    longint unsigned ppn;
    int unsigned low;
    bit bad;
    bit user_ok;
    bit pass_any;
    bit pass_w;
    logic [7:0] perm;
    size = ent[10:8];
    ppn = ent[55:12];
    low = shift_of(size) - 12;
    bad = (ent[2] && !ent[1]) || ent[11] || (ent[127:125] != 0) ||
          ((ppn & ((64'h1 << low) - 1)) != 0);
    user_ok = ent[4] == umode;
    pass_w = acc[1] && ent[2] && user_ok;
    pass_any = (acc[0] && ent[1] && user_ok) || pass_w || (acc[2] && ent[3] && user_ok);
    perm = ent[7:0];
    if (adue) perm = perm | (pass_any ? 8'h40 : 8'h00) | (pass_w ? 8'h80 : 8'h00);
    step_idle();
    hs_hit = 1;
    hs_entry = ent[63:0];
    hs_rsvd = ent[127:125] != 0;
    hs_va = va;
    hs_acc = acc;
    hs_umode = umode;
    hs_adue = adue;
    #1;
    check(hs_leaf == !bad && !hs_next, $sformatf("%s: leaf %0d, expected %0d", what, hs_leaf, !bad));
    check(hs_fault == (bad ? ALB_FAULT_PAGE : ALB_FAULT_NONE), $sformatf("%s: fault %0d", what, hs_fault));
    if (!bad) begin
      check(hs_ppn == 44'((ppn & ~((64'h1 << low) - 1)) | ((va >> 12) & ((64'h1 << low) - 1))),
            $sformatf("%s: PPN %h", what, hs_ppn));
      check(hs_size == 3'(size), $sformatf("%s: size %0d", what, hs_size));
      check(hs_new_perm == perm, $sformatf("%s: perm %h, expected %h", what, hs_new_perm, perm));
      check(hs_update == (adue && ((pass_any && !ent[6]) || (pass_w && !ent[7]))),
            $sformatf("%s: update %0d", what, hs_update));
      check(hs_pass == pass_any, $sformatf("%s: pass %0d, expected %0d", what, hs_pass, pass_any));
    end else begin
      check(hs_ppn == '0 && hs_new_perm == '0 && hs_size == '0, $sformatf("%s: fault fields", what));
    end
  endtask

  task automatic test_leaf();
    logic [127:0] ent;
    longint unsigned va;
    $display("test: leaf checks of the hit entry");
    va = 64'h0000_0012_3456_7000;
    ent = entry(1, 8'hCF, 0, 64'h1234, 8'h00, 0, 0, 3'd0);
    leaf_case(ent, va, 3'b001, 0, 1, "4 KiB leaf");
    ent = entry(1, 8'h05, 0, 64'h1234, 8'h00, 0, 0, 3'd0);
    leaf_case(ent, va, 3'b010, 0, 1, "W without R");
    ent = entry(1, 8'h0F, 0, 64'h1234, 8'h00, 0, 0, 3'd0);
    ent[11] = 1'b1;
    leaf_case(ent, va, 3'b001, 0, 1, "bit 11 set");
    ent = entry(1, 8'h0F, 0, 64'h1234, 8'h00, 0, 0, 3'd4);
    leaf_case(ent, va, 3'b001, 0, 1, "bit 127 set");
    ent = entry(1, 8'h0F, 1, 64'h1238, 8'h00, 0, 0, 3'd0);
    leaf_case(ent, va, 3'b001, 0, 1, "misaligned 64 KiB");
    ent = entry(1, 8'h0F, 2, 64'h1200, 8'h00, 0, 0, 3'd0);
    leaf_case(ent, va, 3'b011, 0, 1, "2 MiB leaf with a write");
    ent = entry(1, 8'h0F, 4, 64'h1_0000_0000, 8'h00, 0, 0, 3'd0);
    leaf_case(ent, va, 3'b100, 0, 0, "512 GiB leaf without update");
    for (int n = 0; n < RANDOM_STEPS; n++) begin
      ent = entry(1, 8'(rnd64()), rnd(5), rnd(4) == 0 ? rnd64() : (rnd64() << 27), 8'(rnd64()), 0, 0,
                  3'(rnd(6) == 0 ? rnd(8) : 0));
      ent[11] = rnd(8) == 0;
      leaf_case(ent, rnd64(), 3'(1 + rnd(7)), rnd(2), rnd(2), $sformatf("random leaf %0d", n));
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'd1;
    $display("hash_step: seed %0d", seed);
    test_fold();
    test_compare();
    test_chain();
    test_leaf();
    $display("hash_step: %0d checks passed, %0d failed", passes, fails);
    if (fails != 0) $fatal(1, "hash_step failed");
    $finish;
  end

endmodule
