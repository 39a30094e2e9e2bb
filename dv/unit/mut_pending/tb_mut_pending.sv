// Pending buffer INVAL span test


module tb_mut_pending;

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SETTLE = 80;
  localparam int RSP_LIMIT = 400;
  localparam logic [ALB_ASID_W-1:0] ASID = 16'h0123;
  localparam logic [ALB_VMID_W-1:0] VMID = 14'h0045;
  localparam logic [ALB_PERM_W-1:0] PERM_RWXAD = 8'hCF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Design ports
  logic in_pb_valid;
  logic [ALB_CLI_W-1:0] in_pb_client;
  logic [ALB_CTXID_W-1:0] in_pb_ctxid;
  logic [ALB_VA_W-1:0] in_pb_va;
  logic [ALB_ACC_W-1:0] in_pb_acc;
  logic [ALB_TAG_W-1:0] in_pb_tag;
  logic pb_in_full;
  logic [ALB_NCLI-1:0] pb_in_rsp_sent;
  logic rg_pb_en;
  logic pb_cc_lk_valid;
  logic cc_pb_lk_ready;
  logic [ALB_CTXID_W-1:0] pb_cc_lk_ctxid;
  logic [ALB_PEND_W-1:0] pb_cc_lk_entry;
  logic cc_pb_lk_rsp_valid;
  logic [ALB_PEND_W-1:0] cc_pb_lk_rsp_entry;
  logic [1:0] cc_pb_lk_rsp_status;
  logic [ALB_CTXB_W-1:0] cc_pb_lk_rsp_ctx;
  logic cc_pb_fill_valid;
  logic [ALB_CTXID_W-1:0] cc_pb_fill_ctxid;
  logic cc_pb_fill_fault;
  logic [ALB_CTXB_W-1:0] cc_pb_fill_ctx;
  logic [ALB_WALK_N-1:0] we_pb_free;
  logic pb_we_start_valid;
  logic [ALB_WALK_W-1:0] pb_we_start_walk;
  logic [ALB_CTXID_W-1:0] pb_we_start_ctxid;
  logic [ALB_VA_W-1:0] pb_we_start_va;
  logic [ALB_ACC_W-1:0] pb_we_start_acc;
  logic [ALB_CTXB_W-1:0] pb_we_start_ctx;
  logic [ALB_WALK_N-1:0] we_pb_open;
  logic pb_we_join_valid;
  logic [ALB_WALK_W-1:0] pb_we_join_walk;
  logic [ALB_ACC_W-1:0] pb_we_join_acc;
  logic we_pb_join_ok;
  logic we_pb_res_valid;
  logic [ALB_WALK_W-1:0] we_pb_res_walk;
  logic we_pb_res_kind;
  logic [ALB_FAULT_W-1:0] we_pb_res_fault;
  logic [ALB_PPN_W-1:0] we_pb_res_ppn;
  logic [ALB_SIZE_W-1:0] we_pb_res_size;
  logic [ALB_SIZE_W-1:0] we_pb_res_span;
  logic [ALB_PERM_W-1:0] we_pb_res_perm;
  logic [ALB_PERM_W-1:0] we_pb_res_perm2;
  logic [ALB_GPA_W-1:0] we_pb_res_gpa;
  logic [ALB_LEVEL_W-1:0] we_pb_res_level;
  logic [ALB_NCLI-1:0] cl_rsp_valid;
  logic [ALB_NCLI*ALB_TAG_W-1:0] cl_rsp_tag;
  logic [ALB_NCLI*ALB_FAULT_W-1:0] cl_rsp_fault;
  logic [ALB_NCLI*ALB_PPN_W-1:0] cl_rsp_ppn;
  logic [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_size;
  logic [ALB_NCLI*ALB_SIZE_W-1:0] cl_rsp_span;
  logic [ALB_NCLI*ALB_PERM_W-1:0] cl_rsp_perm;
  logic [ALB_NCLI-1:0] cl_rsp_credit;
  logic cq_inv_valid;
  logic [ALB_SCOPE_W-1:0] cq_inv_scope;
  logic [ALB_CTXID_W-1:0] cq_inv_ctxid;
  logic [ALB_ASID_W-1:0] cq_inv_asid;
  logic [ALB_VMID_W-1:0] cq_inv_vmid;
  logic [ALB_VA_W-1:0] cq_inv_va;
  logic pb_rg_busy;

  // Fault records, not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic pb_fq_rec_valid;
  logic [ALB_CLI_W-1:0] pb_fq_rec_client;
  logic [ALB_TAG_W-1:0] pb_fq_rec_tag;
  logic [ALB_CTXID_W-1:0] pb_fq_rec_ctxid;
  logic [ALB_VA_W-1:0] pb_fq_rec_va;
  logic [ALB_ACC_W-1:0] pb_fq_rec_acc;
  logic [ALB_FAULT_W-1:0] pb_fq_rec_cause;
  logic [ALB_LEVEL_W-1:0] pb_fq_rec_level;
  logic pb_fq_rec_s2;
  logic [ALB_GPA_W-1:0] pb_fq_rec_gpa;
  logic [ALB_PA_W-1:0] pb_fq_rec_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  alb_pending u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_pb_valid        (in_pb_valid),
      .in_pb_client       (in_pb_client),
      .in_pb_ctxid        (in_pb_ctxid),
      .in_pb_va           (in_pb_va),
      .in_pb_acc          (in_pb_acc),
      .in_pb_tag          (in_pb_tag),
      .pb_in_full         (pb_in_full),
      .pb_in_rsp_sent     (pb_in_rsp_sent),
      .rg_pb_en           (rg_pb_en),
      .pb_cc_lk_valid     (pb_cc_lk_valid),
      .cc_pb_lk_ready     (cc_pb_lk_ready),
      .pb_cc_lk_ctxid     (pb_cc_lk_ctxid),
      .pb_cc_lk_entry     (pb_cc_lk_entry),
      .cc_pb_lk_rsp_valid (cc_pb_lk_rsp_valid),
      .cc_pb_lk_rsp_entry (cc_pb_lk_rsp_entry),
      .cc_pb_lk_rsp_status(cc_pb_lk_rsp_status),
      .cc_pb_lk_rsp_ctx   (cc_pb_lk_rsp_ctx),
      .cc_pb_fill_valid   (cc_pb_fill_valid),
      .cc_pb_fill_ctxid   (cc_pb_fill_ctxid),
      .cc_pb_fill_fault   (cc_pb_fill_fault),
      .cc_pb_fill_retry   (1'b0),
      .cc_pb_fill_ctx     (cc_pb_fill_ctx),
      .we_pb_free         (we_pb_free),
      .pb_we_starve       (),
      .pb_we_start_valid  (pb_we_start_valid),
      .pb_we_start_walk   (pb_we_start_walk),
      .pb_we_start_ctxid  (pb_we_start_ctxid),
      .pb_we_start_va     (pb_we_start_va),
      .pb_we_start_acc    (pb_we_start_acc),
      .pb_we_start_ctx    (pb_we_start_ctx),
      .we_pb_open         (we_pb_open),
      .pb_we_join_valid   (pb_we_join_valid),
      .pb_we_join_walk    (pb_we_join_walk),
      .pb_we_join_acc     (pb_we_join_acc),
      .we_pb_join_ok      (we_pb_join_ok),
      .we_pb_res_valid    (we_pb_res_valid),
      .we_pb_res_walk     (we_pb_res_walk),
      .we_pb_res_kind     (we_pb_res_kind),
      .we_pb_res_fault    (we_pb_res_fault),
      .we_pb_res_ppn      (we_pb_res_ppn),
      .we_pb_res_size     (we_pb_res_size),
      .we_pb_res_span     (we_pb_res_span),
      .we_pb_res_perm     (we_pb_res_perm),
      .we_pb_res_perm2    (we_pb_res_perm2),
      .we_pb_res_gpa      (we_pb_res_gpa),
      .we_pb_res_level    (we_pb_res_level),
      .cl_rsp_valid       (cl_rsp_valid),
      .cl_rsp_tag         (cl_rsp_tag),
      .cl_rsp_fault       (cl_rsp_fault),
      .cl_rsp_ppn         (cl_rsp_ppn),
      .cl_rsp_size        (cl_rsp_size),
      .cl_rsp_span        (cl_rsp_span),
      .cl_rsp_perm        (cl_rsp_perm),
      .cl_rsp_credit      (cl_rsp_credit),
      .cq_inv_valid       (cq_inv_valid),
      .cq_inv_scope       (cq_inv_scope),
      .cq_inv_ctxid       (cq_inv_ctxid),
      .cq_inv_asid        (cq_inv_asid),
      .cq_inv_vmid        (cq_inv_vmid),
      .cq_inv_va          (cq_inv_va),
      .sn_pb_inv_valid    (1'b0),
      .sn_pb_inv_ctxid    ('0),
      .pb_rg_busy         (pb_rg_busy),
      .we_pb_res_s2       (1'b0),
      .we_pb_res_addr     ({ALB_PA_W{1'b0}}),
      .we_pb_res_leaf_level({ALB_LEVEL_W{1'b0}}),
      .we_pb_res_leaf_addr({ALB_PA_W{1'b0}}),
      .we_pb_res_write_only(1'b0),
      .rg_pb_ctx_base     ({ALB_PA_W{1'b0}}),
      .rg_pb_ctx_num      (17'd0),
      .pb_fq_rec_valid    (pb_fq_rec_valid),
      .pb_fq_rec_client   (pb_fq_rec_client),
      .pb_fq_rec_tag      (pb_fq_rec_tag),
      .pb_fq_rec_ctxid    (pb_fq_rec_ctxid),
      .pb_fq_rec_va       (pb_fq_rec_va),
      .pb_fq_rec_acc      (pb_fq_rec_acc),
      .pb_fq_rec_cause    (pb_fq_rec_cause),
      .pb_fq_rec_level    (pb_fq_rec_level),
      .pb_fq_rec_s2       (pb_fq_rec_s2),
      .pb_fq_rec_gpa      (pb_fq_rec_gpa),
      .pb_fq_rec_addr     (pb_fq_rec_addr),
      .we_pb_res_recov    (1'b0),
      .rg_prq_en          (1'b0),
      .rg_pb_prq_limit    (7'd32),
      .cq_pb_rel_valid    (1'b0),
      .cq_pb_rel_kind     (ALB_REL_RETRY),
      .cq_pb_rel_stag     ({ALB_STAG_W{1'b0}}),
      .cq_pb_rel_ctxid    ({ALB_CTXID_W{1'b0}}),
      .fq_pb_prq_room     (1'b0),
      .fq_pb_prq_err_valid(1'b0),
      .fq_pb_prq_err_stag ({ALB_STAG_W{1'b0}}),
      .pb_fq_rec_prq      (),
      .pb_fq_rec_stag     (),
      .pb_fq_prq_ovf      ()
  );


  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // Context table of the model: context 0 is Sv39 and context 1 is Sv48
  function automatic logic [ALB_CTXB_W-1:0] ctx_bundle(logic [ALB_CTXID_W-1:0] ctxid);
    logic [ALB_CTXB_W-1:0] bundle;
    bundle = '0;
    bundle[ALB_CTX_V] = 1'b1;
    bundle[ALB_CTX_S1MODE_HI:ALB_CTX_S1MODE_LO] = (ctxid == 0) ? ALB_S1_SV39 : ALB_S1_SV48;
    bundle[ALB_CTX_S1ADUE] = 1'b1;
    bundle[ALB_CTX_S2ADUE] = 1'b1;
    bundle[ALB_CTX_ASID_HI:ALB_CTX_ASID_LO] = ASID;
    bundle[ALB_CTX_VMID_HI:ALB_CTX_VMID_LO] = VMID;
    bundle[ALB_CTX_S1ROOT_HI:ALB_CTX_S1ROOT_LO] = 44'h100 + 44'(ctxid);
    return bundle;
  endfunction

  // Leaf that the walk-engine model reports for each page
  logic [ALB_PPN_W-1:0] page_ppn[logic [ALB_CTXID_W+ALB_VPN_W-1:0]];
  logic [ALB_SIZE_W-1:0] page_span[logic [ALB_CTXID_W+ALB_VPN_W-1:0]];
  int page_starts[logic [ALB_CTXID_W+ALB_VPN_W-1:0]];

  function automatic logic [ALB_CTXID_W+ALB_VPN_W-1:0] page_key(logic [ALB_CTXID_W-1:0] ctxid,
                                                                logic [ALB_VA_W-1:0] va);
    return {ctxid, va[ALB_VA_W-1:ALB_PAGE_SHIFT]};
  endfunction

  // Context-cache model: every lookup hits, answered two cycles after it is accepted
  logic lookup_valid_d;
  logic [ALB_PEND_W-1:0] lookup_entry_d;
  logic [ALB_CTXID_W-1:0] lookup_ctxid_d;

  always @(posedge clk) begin
    if (!rst_n) begin
      cc_pb_lk_ready <= 1'b0;
      cc_pb_lk_rsp_valid <= 1'b0;
      lookup_valid_d <= 1'b0;
    end else begin
      cc_pb_lk_ready <= 1'b1;
      lookup_valid_d <= pb_cc_lk_valid && cc_pb_lk_ready;
      lookup_entry_d <= pb_cc_lk_entry;
      lookup_ctxid_d <= pb_cc_lk_ctxid;
      cc_pb_lk_rsp_valid <= lookup_valid_d;
      cc_pb_lk_rsp_entry <= lookup_entry_d;
      cc_pb_lk_rsp_status <= 2'd0;
      cc_pb_lk_rsp_ctx <= ctx_bundle(lookup_ctxid_d);
    end
  end

  assign cc_pb_fill_valid = 1'b0;
  assign cc_pb_fill_ctxid = '0;
  assign cc_pb_fill_fault = 1'b0;
  assign cc_pb_fill_ctx   = '0;

  // Walk-engine model: a walk reports DONE a fixed time after its start and takes no joins
  localparam int WALK_CYCLES = 12;
  bit walk_busy[ALB_WALK_N];
  int walk_left[ALB_WALK_N];
  logic [ALB_CTXID_W-1:0] walk_ctxid[ALB_WALK_N];
  logic [ALB_VA_W-1:0] walk_va[ALB_WALK_N];

  assign we_pb_open = '0;
  assign we_pb_join_ok = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      we_pb_free <= '1;
      we_pb_res_valid <= 1'b0;
      for (int w = 0; w < ALB_WALK_N; w++) walk_busy[w] = 1'b0;
    end else begin
      bit sent;
      logic [ALB_WALK_N-1:0] free_next;

      // Report one finished walk a cycle
      sent = 1'b0;
      we_pb_res_valid <= 1'b0;
      for (int w = 0; w < ALB_WALK_N; w++) begin
        if (walk_busy[w] && walk_left[w] > 0) walk_left[w]--;
        if (walk_busy[w] && walk_left[w] == 0 && !sent) begin
          logic [ALB_CTXID_W+ALB_VPN_W-1:0] key;
          sent = 1'b1;
          key = page_key(walk_ctxid[w], walk_va[w]);
          we_pb_res_valid <= 1'b1;
          we_pb_res_walk <= ALB_WALK_W'(w);
          we_pb_res_kind <= 1'b0;
          we_pb_res_fault <= ALB_FAULT_NONE;
          we_pb_res_ppn <= page_ppn[key];
          we_pb_res_size <= page_span[key];
          we_pb_res_span <= page_span[key];
          we_pb_res_perm <= PERM_RWXAD;
          we_pb_res_perm2 <= 8'hFF;
          we_pb_res_gpa <= '0;
          we_pb_res_level <= '0;
          walk_busy[w] = 1'b0;
        end
      end

      // Start walks
      if (pb_we_start_valid) begin
        int w;
        logic [ALB_CTXID_W+ALB_VPN_W-1:0] key;
        w = int'(pb_we_start_walk);
        check(!walk_busy[w], "walk started in a busy walk context");
        walk_busy[w] = 1'b1;
        walk_left[w] = WALK_CYCLES;
        walk_ctxid[w] = pb_we_start_ctxid;
        walk_va[w] = pb_we_start_va;
        key = page_key(pb_we_start_ctxid, pb_we_start_va);
        if (page_starts.exists(key)) page_starts[key]++;
        else page_starts[key] = 1;
      end

      for (int w = 0; w < ALB_WALK_N; w++) free_next[w] = !walk_busy[w];
      we_pb_free <= free_next;
    end
  end

  // Client responses
  logic [ALB_NCLI-1:0] got_valid;
  logic [ALB_PPN_W-1:0] got_ppn[ALB_NCLI];
  logic [ALB_TAG_W-1:0] got_tag[ALB_NCLI];
  logic [ALB_FAULT_W-1:0] got_fault[ALB_NCLI];
  logic [ALB_SIZE_W-1:0] got_span[ALB_NCLI];
  logic [ALB_PERM_W-1:0] got_perm[ALB_NCLI];

  always @(posedge clk) begin
    if (!rst_n) begin
      got_valid <= '0;
    end else begin
      for (int c = 0; c < ALB_NCLI; c++) begin
        if (cl_rsp_valid[c]) begin
          got_valid[c] <= 1'b1;
          got_tag[c] <= cl_rsp_tag[c*ALB_TAG_W+:ALB_TAG_W];
          got_fault[c] <= cl_rsp_fault[c*ALB_FAULT_W+:ALB_FAULT_W];
          got_ppn[c] <= cl_rsp_ppn[c*ALB_PPN_W+:ALB_PPN_W];
          got_span[c] <= cl_rsp_span[c*ALB_SIZE_W+:ALB_SIZE_W];
          got_perm[c] <= cl_rsp_perm[c*ALB_PERM_W+:ALB_PERM_W];
        end
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Send one request through the intake port
  task automatic send(int client, logic [ALB_CTXID_W-1:0] ctxid, logic [ALB_VA_W-1:0] va,
                      logic [ALB_TAG_W-1:0] tag);
    @(posedge clk);
    while (pb_in_full) @(posedge clk);
    in_pb_valid <= 1'b1;
    in_pb_client <= ALB_CLI_W'(client);
    in_pb_ctxid <= ctxid;
    in_pb_va <= va;
    in_pb_acc <= ALB_ACC_READ;
    in_pb_tag <= tag;
    @(posedge clk);
    in_pb_valid <= 1'b0;
  endtask

  // Invalidate by VA, with VMID 0 as the effective VMID of a single-stage context
  task automatic inval_va(logic [ALB_VA_W-1:0] va);
    @(posedge clk);
    cq_inv_valid <= 1'b1;
    cq_inv_scope <= ALB_SCOPE_VA;
    cq_inv_ctxid <= '0;
    cq_inv_asid <= ASID;
    cq_inv_vmid <= '0;
    cq_inv_va <= va;
    @(posedge clk);
    cq_inv_valid <= 1'b0;
  endtask

  task automatic give_credit(int client);
    @(posedge clk);
    cl_rsp_credit[client] <= 1'b1;
    @(posedge clk);
    cl_rsp_credit[client] <= 1'b0;
  endtask

  // A done entry whose response is held for want of credits must go back to
  // dispatch when an INVAL by VA hits its span page, here at the far end of the
  // page from the request, and its response must come from the new walk.
  task automatic span_case(string name, int client, logic [ALB_CTXID_W-1:0] ctxid,
                           logic [ALB_SIZE_W-1:0] span, logic [ALB_VA_W-1:0] va,
                           logic [ALB_VA_W-1:0] inv_va);
    logic [ALB_CTXID_W+ALB_VPN_W-1:0] key;
    logic [ALB_TAG_W-1:0] tag;
    int t;
    key = page_key(ctxid, va);
    tag = ALB_TAG_W'(8'h40 + client);
    page_ppn[key] = 44'hA_0000 + 44'(client);
    page_span[key] = span;
    $display("mut_pending: %s", name);
    send(client, ctxid, va, tag);
    wait_cycles(SETTLE);
    check(page_starts.exists(key) && page_starts[key] == 1, $sformatf("%s: walk started once",
                                                                      name));
    check(!got_valid[client], $sformatf("%s: no response without a credit", name));

    // Rewrite the page and invalidate it
    page_ppn[key] = 44'hB_0000 + 44'(client);
    inval_va(inv_va);
    wait_cycles(SETTLE);
    check(page_starts[key] == 2, $sformatf("%s: entry walked again after the INVAL (%0d walks)",
                                           name, page_starts[key]));

    // Let the response out and check that it is the new one
    give_credit(client);
    t = 0;
    while (!got_valid[client] && t < RSP_LIMIT) begin
      @(posedge clk);
      t++;
    end
    check(got_valid[client], $sformatf("%s: response sent once a credit arrives", name));
    if (got_valid[client]) begin
      check(got_tag[client] == tag, $sformatf("%s: tag", name));
      check(got_fault[client] == ALB_FAULT_NONE, $sformatf("%s: no fault", name));
      check(got_ppn[client] == page_ppn[key], $sformatf(
            "%s: ppn %h, expected %h from the walk after the INVAL", name, got_ppn[client],
            page_ppn[key]));
      check(got_span[client] == span, $sformatf("%s: span", name));
      check(got_perm[client] == PERM_RWXAD, $sformatf("%s: perm", name));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("mut_pending: seed %0d", seed);
    rg_pb_en = 1'b1;
    in_pb_valid = 1'b0;
    cq_inv_valid = 1'b0;
    cq_inv_scope = '0;
    cq_inv_ctxid = '0;
    cq_inv_asid = '0;
    cq_inv_vmid = '0;
    cq_inv_va = '0;
    cl_rsp_credit = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(4);

    // One case per span size, each on its own client
    span_case("4 KiB span, INVAL on the same page", 0, 16'd0, ALB_SIZE_4K,
              64'h0000_0000_1234_5000, 64'h0000_0000_1234_5FF8);
    span_case("64 KiB span, INVAL at the last 4 KiB page", 1, 16'd0, ALB_SIZE_64K,
              64'h0000_0000_2340_0000, 64'h0000_0000_2340_F000);
    span_case("2 MiB span, INVAL at the last 64 KiB", 2, 16'd0, ALB_SIZE_2M,
              64'h0000_0000_3460_0000, 64'h0000_0000_347F_0000);
    span_case("1 GiB span, INVAL at the last 2 MiB", 3, 16'd0, ALB_SIZE_1G,
              64'h0000_0000_4000_1000, 64'h0000_0000_7FE0_0000);
    span_case("512 GiB span, INVAL at the last 1 GiB", 4, 16'd1, ALB_SIZE_512G,
              64'h0000_0080_0000_2000, 64'h0000_00FF_C000_0000);

    wait_cycles(20);
    check(!pb_rg_busy, "busy clear when idle");
    // Count the failed assertions of the bound checkers
    failed += alb_chk_pkg::failures();
    $display("mut_pending: %0d checks passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mut_pending: failures");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #2000000;
    $display("mut_pending: watchdog expired");
    $fatal(1, "mut_pending: watchdog");
  end

endmodule
