// Walk-cache unit testbench

module tb_walk_cache;

  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int N = ALB_WC_N;
  localparam int PART_SIZE = ALB_WC_SETS * ALB_WC_WAYS;
  localparam int WAYS = ALB_WC_WAYS;
  localparam int HIGH_WALK = ALB_WALK_N / 2;
  localparam int SETTLE = 14;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic we_wc_lk_valid;
  logic [ALB_WALK_W-1:0] we_wc_lk_walk;
  logic we_wc_lk_stage;
  logic [ALB_S1MODE_W-1:0] we_wc_lk_mode;
  logic [ALB_ASID_W-1:0] we_wc_lk_asid;
  logic [ALB_VMID_W-1:0] we_wc_lk_vmid;
  logic [ALB_PPN_W-1:0] we_wc_lk_root;
  logic [ALB_S2MODE_W-1:0] we_wc_lk_s2mode;
  logic [ALB_PPN_W-1:0] we_wc_lk_s2root;
  logic [ALB_VA_W-1:0] we_wc_lk_addr;
  logic we_wc_lk_gt_ok;
  logic wc_we_lk_valid;
  logic [ALB_WALK_W-1:0] wc_we_lk_walk;
  logic wc_we_lk_hit;
  logic [ALB_LEVEL_W-1:0] wc_we_lk_level;
  logic [ALB_PPN_W-1:0] wc_we_lk_ppn;
  logic [ALB_WC_W-1:0] wc_we_lk_index;
  logic wc_we_lk_gt;
  logic [ALB_PERM_W-1:0] wc_we_lk_perm;
  logic [ALB_SIZE_W-1:0] wc_we_lk_size;
  logic we_wc_fill_valid;
  logic [ALB_WALK_W-1:0] we_wc_fill_walk;
  logic [ALB_WC_PART_W-1:0] we_wc_fill_part;
  logic [ALB_LEVEL_W-1:0] we_wc_fill_level;
  logic we_wc_fill_stage;
  logic [ALB_S1MODE_W-1:0] we_wc_fill_mode;
  logic [ALB_ASID_W-1:0] we_wc_fill_asid;
  logic [ALB_VMID_W-1:0] we_wc_fill_vmid;
  logic [ALB_PPN_W-1:0] we_wc_fill_root;
  logic [ALB_S2MODE_W-1:0] we_wc_fill_s2mode;
  logic [ALB_PPN_W-1:0] we_wc_fill_s2root;
  logic [ALB_VA_W-1:0] we_wc_fill_addr;
  logic [ALB_PPN_W-1:0] we_wc_fill_ppn;
  logic [ALB_PERM_W-1:0] we_wc_fill_perm;
  logic [ALB_SIZE_W-1:0] we_wc_fill_size;
  logic [ALB_LINE_W-1:0] we_wc_fill_line;
  logic we_wc_fill_parent_v;
  logic [ALB_WC_W-1:0] we_wc_fill_parent;
  logic we_wc_fill_gt_v;
  logic [ALB_WC_W-1:0] we_wc_fill_gt;
  logic wc_we_fill_done;
  logic [ALB_WALK_W-1:0] wc_we_fill_walk;
  logic wc_we_fill_ok;
  logic [ALB_WC_W-1:0] wc_we_fill_index;
  logic we_wc_rel_valid;
  logic [ALB_WALK_W-1:0] we_wc_rel_walk;
  logic [ALB_WALK_N-1:0] wc_we_replay;
  logic cq_inv_valid;
  logic [ALB_SCOPE_W-1:0] cq_inv_scope;
  logic [ALB_ASID_W-1:0] cq_inv_asid;
  logic [ALB_VMID_W-1:0] cq_inv_vmid;
  logic [ALB_VA_W-1:0] cq_inv_va;
  logic [ALB_CTXID_W-1:0] cq_inv_ctxid;
  logic sn_wc_inv_valid;
  logic [ALB_LINE_W-1:0] sn_wc_inv_line;
  logic wc_busy;
  logic snoop_cr = 1'b0;
  int unsigned snoop_open = 0;

  alb_walk_cache dut (
      .clk(clk),
      .rst_n(rst_n),
      .we_wc_lk_valid(we_wc_lk_valid),
      .we_wc_lk_walk(we_wc_lk_walk),
      .we_wc_lk_stage(we_wc_lk_stage),
      .we_wc_lk_mode(we_wc_lk_mode),
      .we_wc_lk_asid(we_wc_lk_asid),
      .we_wc_lk_vmid(we_wc_lk_vmid),
      .we_wc_lk_root(we_wc_lk_root),
      .we_wc_lk_s2mode(we_wc_lk_s2mode),
      .we_wc_lk_s2root(we_wc_lk_s2root),
      .we_wc_lk_addr(we_wc_lk_addr),
      .we_wc_lk_gt_ok(we_wc_lk_gt_ok),
      .wc_we_lk_valid(wc_we_lk_valid),
      .wc_we_lk_walk(wc_we_lk_walk),
      .wc_we_lk_hit(wc_we_lk_hit),
      .wc_we_lk_level(wc_we_lk_level),
      .wc_we_lk_ppn(wc_we_lk_ppn),
      .wc_we_lk_index(wc_we_lk_index),
      .wc_we_lk_gt(wc_we_lk_gt),
      .wc_we_lk_perm(wc_we_lk_perm),
      .wc_we_lk_size(wc_we_lk_size),
      .we_wc_fill_valid(we_wc_fill_valid),
      .we_wc_fill_walk(we_wc_fill_walk),
      .we_wc_fill_part(we_wc_fill_part),
      .we_wc_fill_level(we_wc_fill_level),
      .we_wc_fill_stage(we_wc_fill_stage),
      .we_wc_fill_mode(we_wc_fill_mode),
      .we_wc_fill_asid(we_wc_fill_asid),
      .we_wc_fill_vmid(we_wc_fill_vmid),
      .we_wc_fill_root(we_wc_fill_root),
      .we_wc_fill_s2mode(we_wc_fill_s2mode),
      .we_wc_fill_s2root(we_wc_fill_s2root),
      .we_wc_fill_addr(we_wc_fill_addr),
      .we_wc_fill_ppn(we_wc_fill_ppn),
      .we_wc_fill_perm(we_wc_fill_perm),
      .we_wc_fill_size(we_wc_fill_size),
      .we_wc_fill_line(we_wc_fill_line),
      .we_wc_fill_parent_v(we_wc_fill_parent_v),
      .we_wc_fill_parent(we_wc_fill_parent),
      .we_wc_fill_gt_v(we_wc_fill_gt_v),
      .we_wc_fill_gt(we_wc_fill_gt),
      .wc_we_fill_done(wc_we_fill_done),
      .wc_we_fill_walk(wc_we_fill_walk),
      .wc_we_fill_ok(wc_we_fill_ok),
      .wc_we_fill_index(wc_we_fill_index),
      .we_wc_rel_valid(we_wc_rel_valid),
      .we_wc_rel_walk(we_wc_rel_walk),
      .wc_we_replay(wc_we_replay),
      .cq_inv_valid(cq_inv_valid),
      .cq_inv_scope(cq_inv_scope),
      .cq_inv_asid(cq_inv_asid),
      .cq_inv_vmid(cq_inv_vmid),
      .cq_inv_va(cq_inv_va),
      .cq_inv_ctxid(cq_inv_ctxid),
      .sn_wc_inv_valid(sn_wc_inv_valid),
      .sn_wc_inv_line(sn_wc_inv_line),
      .wc_busy(wc_busy)
  );


  // ---------------------------------------------------------------------------
  // Reference model of the walk cache, from its interface description

  typedef bit [ALB_WALK_W-1:0] walk_t;
  typedef bit [ALB_WALK_N-1:0] walks_t;
  typedef bit [ALB_WC_W-1:0] index_t;
  typedef bit [ALB_WC_WAY_W-1:0] way_t;

  typedef struct {
    bit stage;
    bit [2:0] mode;
    bit [1:0] s2mode;
    bit [15:0] asid;
    bit [13:0] vmid;
    bit [43:0] root;
    bit [43:0] s2root;
    bit [63:0] addr;
  } key_t;

  typedef struct {
    walk_t walk;
    bit [2:0] part;
    bit [2:0] level;
    key_t key;
    bit [43:0] ppn;
    bit [7:0] perm;
    bit [2:0] size;
    bit [49:0] line;
    bit parent_v;
    index_t parent;
    bit gt_v;
    index_t gt;
  } fill_t;

  typedef struct {
    bit hit;
    bit [2:0] level;
    index_t index;
    bit gt;
    bit [43:0] ppn;
    bit [7:0] perm;
    bit [2:0] size;
    walk_t walk;
  } lk_rsp_t;

  typedef struct {
    bit ok;
    index_t index;
    walk_t walk;
  } fill_rsp_t;

  bit m_valid[N];
  bit [2:0] m_level[N];
  key_t m_key[N];
  bit [43:0] m_ppn[N];
  bit [7:0] m_perm[N];
  bit [2:0] m_size[N];
  bit [49:0] m_line[N];
  bit m_pv[N];
  index_t m_par[N];
  bit m_gv[N];
  index_t m_gt[N];
  walks_t m_pin[N];
  walks_t m_fill_pin[N];
  walks_t m_lost;
  way_t m_rr[ALB_WC_PARTS * ALB_WC_SETS];
  walks_t m_replaying;
  walks_t m_replay_exp;

  int stat_hit[5];
  int stat_fill[2];
  int stat_replace;
  int stat_dup;
  int stat_replay;
  int checks_passed = 0;
  int checks_failed = 0;
  int cycle = 0;
  bit verbose = 0;

  lk_rsp_t exp_lk[int];
  fill_rsp_t exp_fill[int];
  walks_t obs_replay;

  int obs_replay_dup;

  // Count one check
  function automatic void check(bit cond, string what);
    if (cond) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit is_s2(int p);
    return p >= 4;
  endfunction

  // Level of the table an entry points to
  function automatic int level_of(int p, int level);
    case (p)
      0: return 3;
      1: return 2;
      2: return 1;
      3: return 0;
      4: return (level == 3) ? 3 : 2;
      5: return 1;
      6: return 0;
      default: return 0;
    endcase
  endfunction

  // Lowest VPN bit of the prefix of a depth
  function automatic int prefix_lo(int p, int level);
    if (p == 7) return 0;
    return 9 * (level_of(p, level) + 1);
  endfunction

  function automatic bit [51:0] prefix(bit [63:0] addr, int p, int level);
    bit [51:0] vpn = addr[63:12];
    return vpn >> prefix_lo(p, level);
  endfunction

  function automatic int set_of(bit [63:0] addr, int p, int level);
    return int'(prefix(addr, p, level) & 52'h3);
  endfunction

  // Tag compare of an entry against a key at the entry's depth
  function automatic bit tag_eq(int e, key_t k);
    int   p = e / PART_SIZE;
    key_t t = m_key[e];
    if (prefix(t.addr, p, m_level[e]) != prefix(k.addr, p, m_level[e])) return 0;
    if (t.vmid != k.vmid || t.s2root != k.s2root) return 0;
    if (is_s2(p)) return t.mode[1:0] == k.mode[1:0];
    return t.mode == k.mode && t.s2mode == k.s2mode && t.asid == k.asid && t.root == k.root;
  endfunction

  // Lookup: deepest hit among the partitions of the stage
  function automatic lk_rsp_t m_lookup(key_t k, bit gt_ok, walk_t walk);
    lk_rsp_t r;
    int order[$];
    int lvl[$];
    r = '{default: 0};
    r.walk = walk;
    if (k.stage) begin
      if (gt_ok) begin
        order.push_back(7);
        lvl.push_back(0);
      end
      order.push_back(6);
      lvl.push_back(0);
      order.push_back(5);
      lvl.push_back(1);
      order.push_back(4);
      lvl.push_back(2);
      order.push_back(4);
      lvl.push_back(3);
    end else begin
      order = '{3, 2, 1, 0};
      lvl   = '{0, 1, 2, 3};
    end
    foreach (order[j]) begin
      for (int e = order[j] * PART_SIZE; e < (order[j] + 1) * PART_SIZE; e++) begin
        if (m_valid[e] && (order[j] != 4 || m_level[e] == lvl[j]) && tag_eq(e, k)) begin
          r.hit = 1;
          r.index = index_t'(e);
          r.level = (order[j] == 7) ? 3'd0 : lvl[j][2:0];
          r.gt = (order[j] == 7);
          r.ppn = m_ppn[e];
          r.perm = r.gt ? m_perm[e] : 8'h0;
          r.size = r.gt ? m_size[e] : 3'h0;
          m_pin[e][walk] = 1'b1;
          return r;
        end
      end
    end
    return r;
  endfunction

  // An entry is held when a walk pins it or anything linked below it
  function automatic bit m_held(int e);
    if (!m_valid[e]) return 0;
    if ((m_pin[e] | m_fill_pin[e]) != 0) return 1;
    for (int c = 0; c < N; c++) begin
      if (m_valid[c] && ((m_pv[c] && m_par[c] == e) || (m_gv[c] && m_gt[c] == e)))
        if (m_held(c)) return 1;
    end
    return 0;
  endfunction

  // Invalidate an entry and everything linked below it
  function automatic void m_kill(int e);
    if (!m_valid[e]) return;
    m_valid[e] = 0;
    m_replay_exp |= m_pin[e] & ~m_replaying;
    m_replaying |= m_pin[e];
    m_lost |= m_fill_pin[e];
    m_pin[e] = 0;
    m_fill_pin[e] = 0;
    for (int c = 0; c < N; c++) begin
      if (m_valid[c] && ((m_pv[c] && m_par[c] == e) || (m_gv[c] && m_gt[c] == e))) m_kill(c);
    end
  endfunction

  // Drop the children of a replaced entry
  function automatic void m_kill_children(int e);
    for (int c = 0; c < N; c++) begin
      if (m_valid[c] && ((m_pv[c] && m_par[c] == e) || (m_gv[c] && m_gt[c] == e))) m_kill(c);
    end
  endfunction

  function automatic int parent_part_ok(fill_t f);
    int pp = f.parent / PART_SIZE;
    if (!f.parent_v) return 1;
    case (f.part)
      1: return pp == 0;
      2: return pp == 1;
      3: return pp == 2;
      4: return pp == 4 && f.level == 2 && m_level[f.parent] == 3;
      5: return pp == 4 && m_level[f.parent] == 2;
      6: return pp == 5;
      7: return pp == 4 || pp == 5 || pp == 6;
      default: return 0;
    endcase
  endfunction

  function automatic int m_find_dup(fill_t f);
    key_t k = f.key;
    for (int e = f.part * PART_SIZE; e < (f.part + 1) * PART_SIZE; e++) begin
      if (m_valid[e] && m_level[e] == level_of(f.part, f.level) && tag_eq(e, k)) return e;
    end
    return -1;
  endfunction

  // Whether a fill goes to a full set without an identical entry
  function automatic bit m_fill_needs_victim(fill_t f);
    int base = f.part * PART_SIZE + set_of(f.key.addr, f.part, f.level) * WAYS;
    if (m_find_dup(f) >= 0) return 0;
    for (int w = 0; w < WAYS; w++) if (!m_valid[base+w]) return 0;
    return 1;
  endfunction

  // Fill
  function automatic fill_rsp_t m_fill(fill_t f);
    fill_rsp_t r;
    int dup;
    int idx = -1;
    int base;
    r.ok = 0;
    r.index = 0;
    r.walk = f.walk;
    if (m_replaying[f.walk] || m_lost[f.walk]) return r;
    if (f.key.stage != is_s2(f.part)) return r;
    if (f.parent_v && (!m_valid[f.parent] || !parent_part_ok(f))) return r;
    if (!f.parent_v && f.part == 4 && f.level == 2 && 0) return r;
    if (f.gt_v && (is_s2(f.part) || f.gt / PART_SIZE != 7 || !m_valid[f.gt])) return r;
    dup  = m_find_dup(f);
    base = f.part * PART_SIZE + set_of(f.key.addr, f.part, f.level) * WAYS;
    if (dup >= 0) begin
      stat_dup++;
      idx = dup;
    end else begin
      for (int w = WAYS - 1; w >= 0; w--) if (!m_valid[base+w]) idx = base + w;
      if (idx < 0) begin
        int s = base / WAYS;
        if (verbose)
          for (int w = 0; w < WAYS; w++)
          $display("    way %0d: model pin %h held %0d", base + w, m_pin[base+w], m_held(base + w));
        for (int j = WAYS - 1; j >= 0; j--) begin
          int w = (m_rr[s] + j) % WAYS;
          if (!m_held(base + w) && !(f.parent_v && f.parent == base + w)) idx = base + w;
        end
        if (idx < 0) return r;
        stat_replace++;
        m_rr[s] = way_t'((idx - base) + 1);
        m_kill_children(idx);
        m_pin[idx] = 0;
        m_fill_pin[idx] = 0;
      end
    end
    m_valid[idx] = 1;
    m_level[idx] = 3'(level_of(f.part, f.level));
    m_key[idx] = f.key;
    m_ppn[idx] = f.ppn;
    m_perm[idx] = f.perm;
    m_size[idx] = f.size;
    m_line[idx] = f.line;
    m_pv[idx] = f.parent_v && f.part != 0;
    m_par[idx] = f.parent;
    m_gv[idx] = f.gt_v;
    m_gt[idx] = f.gt;
    m_fill_pin[idx][f.walk] = 1;
    r.ok = 1;
    r.index = index_t'(idx);
    return r;
  endfunction

  // INVAL by scope
  function automatic void m_inval(int scope, bit [15:0] asid, bit [13:0] vmid, bit [63:0] va);
    bit hit[N];
    for (int e = 0; e < N; e++) begin
      int p = e / PART_SIZE;
      hit[e] = 0;
      if (!m_valid[e]) continue;
      case (scope)
        ALB_SCOPE_VA:
        hit[e] = !is_s2(p) && m_key[e].asid == asid && m_key[e].vmid == vmid &&
            prefix(m_key[e].addr, p, m_level[e]) == prefix(va, p, m_level[e]);
        ALB_SCOPE_ASID, ALB_SCOPE_CTX:
        hit[e] = !is_s2(p) && m_key[e].asid == asid && m_key[e].vmid == vmid;
        ALB_SCOPE_VMID: hit[e] = m_key[e].vmid == vmid;
        default: hit[e] = 1;
      endcase
    end
    for (int e = 0; e < N; e++) if (hit[e]) m_kill(e);
  endfunction

  // Snoop by source line
  function automatic void m_snoop(bit [49:0] line);
    bit hit[N];
    for (int e = 0; e < N; e++) hit[e] = m_valid[e] && m_line[e] == line;
    for (int e = 0; e < N; e++) if (hit[e]) m_kill(e);
  endfunction

  function automatic void m_release(int walk);
    for (int e = 0; e < N; e++) begin
      m_pin[e][walk] = 0;
      m_fill_pin[e][walk] = 0;
    end
    m_replaying[walk] = 0;
    m_lost[walk] = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver

  bit drv_lk;
  key_t drv_lk_key;
  bit drv_lk_gt_ok;
  walk_t drv_lk_walk;
  bit drv_fill;
  fill_t drv_fill_req;
  bit drv_rel;
  walk_t drv_rel_walk;

  task automatic idle_inputs();
    we_wc_lk_valid = 0;
    we_wc_fill_valid = 0;
    we_wc_rel_valid = 0;
    cq_inv_valid = 0;
    sn_wc_inv_valid = 0;
  endtask

  // Run one cycle with the requests set up in drv_*
  task automatic step();
    // Apply the model in order: release, lookup, fill
    if (drv_rel) m_release(drv_rel_walk);
    if (drv_rel && verbose) $display("  model release cycle %0d walk %0d", cycle, drv_rel_walk);
    we_wc_rel_valid = drv_rel;
    we_wc_rel_walk  = drv_rel_walk;
    we_wc_lk_valid  = drv_lk;
    if (drv_lk) begin
      we_wc_lk_walk   = drv_lk_walk;
      we_wc_lk_stage  = drv_lk_key.stage;
      we_wc_lk_mode   = drv_lk_key.mode;
      we_wc_lk_asid   = drv_lk_key.asid;
      we_wc_lk_vmid   = drv_lk_key.vmid;
      we_wc_lk_root   = drv_lk_key.root;
      we_wc_lk_s2mode = drv_lk_key.s2mode;
      we_wc_lk_s2root = drv_lk_key.s2root;
      we_wc_lk_addr   = drv_lk_key.addr;
      we_wc_lk_gt_ok  = drv_lk_gt_ok;
      exp_lk[cycle+2] = m_lookup(drv_lk_key, drv_lk_gt_ok, drv_lk_walk);
      if (verbose)
        $display(
            "  model lookup cycle %0d walk %0d hit %0d idx %0d",
            cycle,
            drv_lk_walk,
            exp_lk[cycle+2].hit,
            exp_lk[cycle+2].index
        );
    end
    we_wc_fill_valid = drv_fill;
    if (drv_fill) begin
      we_wc_fill_walk = drv_fill_req.walk;
      we_wc_fill_part = drv_fill_req.part;
      we_wc_fill_level = drv_fill_req.level;
      we_wc_fill_stage = drv_fill_req.key.stage;
      we_wc_fill_mode = drv_fill_req.key.mode;
      we_wc_fill_asid = drv_fill_req.key.asid;
      we_wc_fill_vmid = drv_fill_req.key.vmid;
      we_wc_fill_root = drv_fill_req.key.root;
      we_wc_fill_s2mode = drv_fill_req.key.s2mode;
      we_wc_fill_s2root = drv_fill_req.key.s2root;
      we_wc_fill_addr = drv_fill_req.key.addr;
      we_wc_fill_ppn = drv_fill_req.ppn;
      we_wc_fill_perm = drv_fill_req.perm;
      we_wc_fill_size = drv_fill_req.size;
      we_wc_fill_line = drv_fill_req.line;
      we_wc_fill_parent_v = drv_fill_req.parent_v;
      we_wc_fill_parent = drv_fill_req.parent;
      we_wc_fill_gt_v = drv_fill_req.gt_v;
      we_wc_fill_gt = drv_fill_req.gt;
      exp_fill[cycle+2] = m_fill(drv_fill_req);
      if (verbose)
        $display(
            "  model fill cycle %0d walk %0d part %0d ok %0d idx %0d",
            cycle,
            drv_fill_req.walk,
            drv_fill_req.part,
            exp_fill[cycle+2].ok,
            exp_fill[cycle+2].index
        );
    end
    drv_lk   = 0;
    drv_fill = 0;
    drv_rel  = 0;
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  task automatic idle(int n);
    repeat (n) step();
  endtask

  // Compare the answers at every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (exp_lk.exists(cycle)) begin
        lk_rsp_t x;
        x = exp_lk[cycle];
        check(wc_we_lk_valid === 1'b1 && wc_we_lk_walk === x.walk, "lookup answer present");
        check(wc_we_lk_hit === x.hit, $sformatf("lookup hit %0d expected %0d", wc_we_lk_hit, x.hit
              ));
        if (x.hit) begin
          check(wc_we_lk_index === x.index && wc_we_lk_level === x.level && wc_we_lk_gt === x.gt,
                $sformatf(
                "lookup index %0d level %0d gt %0d, expected %0d %0d %0d",
                wc_we_lk_index,
                wc_we_lk_level,
                wc_we_lk_gt,
                x.index,
                x.level,
                x.gt
                ));
          check(wc_we_lk_ppn === x.ppn, "lookup ppn");
          if (x.gt) check(wc_we_lk_perm === x.perm && wc_we_lk_size === x.size, "lookup perm size");
        end
        exp_lk.delete(cycle);
      end else begin
        check(wc_we_lk_valid === 1'b0, "no lookup answer expected");
      end
      if (exp_fill.exists(cycle)) begin
        fill_rsp_t x;
        x = exp_fill[cycle];
        check(wc_we_fill_done === 1'b1 && wc_we_fill_walk === x.walk, "fill answer present");
        check(wc_we_fill_ok === x.ok, $sformatf("fill ok %0d expected %0d", wc_we_fill_ok, x.ok));
        if (x.ok)
          check(wc_we_fill_index === x.index, $sformatf(
                "fill index %0d expected %0d", wc_we_fill_index, x.index));
        exp_fill.delete(cycle);
      end else begin
        check(wc_we_fill_done === 1'b0, "no fill answer expected");
      end
      if (wc_we_lk_valid && wc_we_lk_hit) stat_hit[wc_we_lk_gt?4 : wc_we_lk_level]++;
      if (wc_we_fill_done) stat_fill[wc_we_fill_ok]++;
      stat_replay += $countones(wc_we_replay);
      if ((wc_we_replay & obs_replay) != 0) obs_replay_dup++;
      obs_replay |= wc_we_replay;
    end
  end

  always @(posedge clk) if (rst_n) cycle++;
  always @(posedge clk) if (rst_n && sn_wc_inv_valid) snoop_open++;

  // Wait for the cascade and compare the replay pulses with the model
  task automatic settle_and_check_replay(string what);
    idle(2);
    while (wc_busy) idle(1);
    idle(SETTLE);
    // Answer the snoops presented since the last settle, for the descent checker
    while (snoop_open != 0) begin
      snoop_cr = 1;
      idle(1);
      snoop_cr = 0;
      snoop_open--;
    end
    check(obs_replay == m_replay_exp, $sformatf(
          "%s: replay pulses %h expected %h", what, obs_replay, m_replay_exp));
    check(obs_replay_dup == 0, $sformatf("%s: no repeated replay pulse", what));
    obs_replay = 0;
    obs_replay_dup = 0;
    m_replay_exp = 0;
  endtask

  task automatic do_inval(int scope, bit [15:0] asid, bit [13:0] vmid, bit [63:0] va);
    cq_inv_valid = 1;
    cq_inv_scope = 3'(scope);
    cq_inv_asid = asid;
    cq_inv_vmid = vmid;
    cq_inv_va = va;
    cq_inv_ctxid = 16'h55;
    m_inval(scope, asid, vmid, va);
    @(posedge clk);
    #1;
    idle_inputs();
    settle_and_check_replay($sformatf("inval scope %0d", scope));
  endtask

  task automatic do_snoop(bit [49:0] line);
    sn_wc_inv_valid = 1;
    sn_wc_inv_line  = line;
    m_snoop(line);
    @(posedge clk);
    #1;
    idle_inputs();
    settle_and_check_replay("snoop");
  endtask

  task automatic lookup(key_t k, bit gt_ok, int walk);
    drv_lk = 1;
    drv_lk_key = k;
    drv_lk_gt_ok = gt_ok;
    drv_lk_walk = walk_t'(walk);
    step();
  endtask

  task automatic fill(fill_t f);
    drv_fill = 1;
    drv_fill_req = f;
    step();
  endtask

  task automatic release_walk(int walk);
    drv_rel = 1;
    drv_rel_walk = walk_t'(walk);
    step();
  endtask

  // Model index of the valid entry read from a line
  function automatic int find_line(bit [49:0] line);
    for (int e = 0; e < N; e++) if (m_valid[e] && m_line[e] == line) return e;
    return 0;
  endfunction

  // Last answers of the model, for directed expectations
  function automatic lk_rsp_t peek_lookup(key_t k, bit gt_ok);
    lk_rsp_t r;
    walks_t save[N];
    foreach (m_pin[e]) save[e] = m_pin[e];
    r = m_lookup(k, gt_ok, 0);
    foreach (m_pin[e]) m_pin[e] = save[e];
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers

  function automatic key_t ctx_key(bit [2:0] mode, bit [15:0] asid, bit [13:0] vmid,
                                   bit [43:0] root, bit [1:0] s2mode, bit [43:0] s2root,
                                   bit [63:0] va);
    key_t k;
    k.stage  = 0;
    k.mode   = mode;
    k.asid   = asid;
    k.vmid   = vmid;
    k.root   = root;
    k.s2mode = s2mode;
    k.s2root = s2root;
    k.addr   = va;
    return k;
  endfunction

  function automatic key_t s2_key(bit [1:0] s2mode, bit [13:0] vmid, bit [43:0] s2root,
                                  bit [63:0] gpa);
    key_t k;
    k.stage  = 1;
    k.mode   = {1'b0, s2mode};
    k.asid   = 0;
    k.vmid   = vmid;
    k.root   = 0;
    k.s2mode = 0;
    k.s2root = s2root;
    k.addr   = gpa;
    return k;
  endfunction

  function automatic fill_t mk_fill(int walk, int part, int level, key_t k, bit [43:0] ppn,
                                    bit [49:0] line, bit pv, int parent, bit gv, int gt);
    fill_t f;
    f.walk = walk_t'(walk);
    f.part = 3'(part);
    f.level = 3'(level);
    f.key = k;
    f.ppn = ppn;
    f.perm = 8'(ppn);
    f.size = 3'(ppn);
    f.line = line;
    f.parent_v = pv;
    f.parent = index_t'(parent);
    f.gt_v = gv;
    f.gt = index_t'(gt);
    return f;
  endfunction

  // Virtual address from the table indexes of levels 3 to 0
  function automatic bit [63:0] va_of(int i3, int i2, int i1, int i0);
    return (64'(i3) << 39) | (64'(i2) << 30) | (64'(i1) << 21) | (64'(i0) << 12);
  endfunction

  task automatic reset_all(int idle_after = 2);
    rst_n = 0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    foreach (m_valid[e]) begin
      m_valid[e] = 0;
      m_pin[e]   = 0;
      m_fill_pin[e] = 0;
    end
    foreach (m_rr[s]) m_rr[s] = 0;
    m_replaying = 0;
    m_lost = 0;
    m_replay_exp = 0;
    obs_replay = 0;
    obs_replay_dup = 0;
    exp_lk.delete();
    exp_fill.delete();
    idle(idle_after);
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests

  task automatic test_deepest();
    key_t k;
    lk_rsp_t r;
    $display("test: deepest hit across partitions");
    reset_all();
    k = ctx_key(ALB_S1_SV57, 16'h11, 14'h0, 44'h100, 2'd0, 44'h0,
                va_of(1, 2, 3, 4) | (64'h5 << 48));
    fill(mk_fill(0, 0, 3, k, 44'h200, 50'h10, 0, 0, 0, 0));
    idle(2);
    fill(mk_fill(0, 1, 2, k, 44'h201, 50'h11, 1, find_line(50'h10), 0, 0));
    idle(2);
    fill(mk_fill(0, 2, 1, k, 44'h202, 50'h12, 1, find_line(50'h11), 0, 0));
    idle(2);
    fill(mk_fill(0, 3, 0, k, 44'h203, 50'h13, 1, find_line(50'h12), 0, 0));
    idle(3);
    r = peek_lookup(k, 0);
    check(r.hit && r.level == 0 && r.ppn == 44'h203, "model: deepest is level 0");
    lookup(k, 0, 1);
    k.addr = va_of(1, 2, 3, 9) | (64'h5 << 48);
    lookup(k, 0, 1);
    k.addr = va_of(1, 2, 7, 9) | (64'h5 << 48);
    r = peek_lookup(k, 0);
    check(r.hit && r.level == 1, "model: level 1 for another level-1 index");
    lookup(k, 0, 1);
    k.addr = va_of(1, 6, 7, 9) | (64'h5 << 48);
    lookup(k, 0, 1);
    k.addr = va_of(3, 6, 7, 9) | (64'h5 << 48);
    r = peek_lookup(k, 0);
    check(r.hit && r.level == 3, "model: level 3 pointer");
    lookup(k, 0, 1);
    k.addr = va_of(3, 6, 7, 9) | (64'h6 << 48);
    lookup(k, 0, 1);

    // second stage: depth 3 and 2 share a partition, guest tables end the lookup
    k = s2_key(ALB_S2_SV57X4, 14'h7, 44'h900, va_of(1, 2, 3, 4) | (64'h2 << 48));
    fill(mk_fill(2, 4, 3, k, 44'h300, 50'h20, 0, 0, 0, 0));
    idle(2);
    fill(mk_fill(2, 4, 2, k, 44'h301, 50'h21, 1, find_line(50'h20), 0, 0));
    idle(2);
    fill(mk_fill(2, 5, 1, k, 44'h302, 50'h22, 1, find_line(50'h21), 0, 0));
    idle(2);
    r = peek_lookup(k, 1);
    check(r.hit && r.level == 1 && r.ppn == 44'h302, "model: stage-2 level 1");
    lookup(k, 1, 2);
    fill(mk_fill(2, 6, 0, k, 44'h303, 50'h23, 1, find_line(50'h22), 0, 0));
    idle(2);
    fill(mk_fill(2, 7, 0, k, 44'h304, 50'h24, 1, find_line(50'h23), 0, 0));
    idle(2);
    r = peek_lookup(k, 1);
    check(r.hit && r.gt && r.ppn == 44'h304, "model: guest-table hit");
    lookup(k, 1, 2);
    lookup(k, 0, 2);
    k.addr = va_of(3, 2, 3, 4) | (64'h2 << 48);
    r = peek_lookup(k, 1);
    check(r.hit && r.level == 3, "model: stage-2 depth-3 hit");
    lookup(k, 1, 2);
    idle(4);
    release_walk(0);
    release_walk(1);
    release_walk(2);
    idle(4);
  endtask

  task automatic test_alias();
    key_t single;
    key_t nested;
    key_t other_root;
    lk_rsp_t r;
    $display("test: host and guest tags do not alias");
    reset_all();
    single = ctx_key(ALB_S1_SV48, 16'h3, 14'h9, 44'h400, ALB_S2_BARE, 44'h0, va_of(1, 1, 1, 1));
    nested = ctx_key(ALB_S1_SV48, 16'h3, 14'h9, 44'h400, ALB_S2_SV48X4, 44'h800, va_of(1, 1, 1, 1));
    other_root = nested;
    other_root.s2root = 44'h801;
    fill(mk_fill(0, 1, 2, single, 44'h500, 50'h30, 0, 0, 0, 0));
    idle(3);
    r = peek_lookup(nested, 0);
    check(!r.hit, "model: nested misses the single-stage entry");
    lookup(nested, 0, 1);
    lookup(single, 0, 1);
    fill(mk_fill(1, 1, 2, nested, 44'h501, 50'h31, 0, 0, 0, 0));
    idle(3);
    lookup(nested, 0, 1);
    lookup(single, 0, 1);
    lookup(other_root, 0, 1);
    r = peek_lookup(nested, 0);
    check(r.hit && r.ppn == 44'h501, "model: nested hits its own entry");
    idle(3);
    release_walk(0);
    release_walk(1);
    idle(2);
  endtask

  // Build A -> B -> C for one VA in an Sv48 context and return the indexes
  task automatic build_chain(key_t k, int walk, bit [49:0] line_base, output int a, output int b,
                             output int c);
    fill(mk_fill(walk, 1, 2, k, 44'h600, line_base, 0, 0, 0, 0));
    idle(2);
    a = find_line(line_base);
    fill(mk_fill(walk, 2, 1, k, 44'h601, line_base + 1, 1, a, 0, 0));
    idle(2);
    b = find_line(line_base + 1);
    fill(mk_fill(walk, 3, 0, k, 44'h602, line_base + 2, 1, b, 0, 0));
    idle(2);
    c = find_line(line_base + 2);
  endtask

  task automatic test_parent_replace_cascade();
    key_t k;
    key_t other;
    lk_rsp_t r;
    int a, b, c;
    $display("test: replacing a parent removes its children");
    reset_all();
    k = ctx_key(ALB_S1_SV48, 16'h5, 14'h0, 44'h700, ALB_S2_BARE, 44'h0, va_of(2, 4, 8, 3));
    build_chain(k, 0, 50'h1000, a, b, c);
    lookup(k, 0, 1);
    release_walk(0);
    release_walk(1);
    idle(SETTLE);
    // fill B's set with unpinned Sv39 pointers from the root
    for (int i = 1; i <= WAYS; i++) begin
      other =
          ctx_key(ALB_S1_SV39, 16'h9, 14'h0, 44'h710, ALB_S2_BARE, 44'h0, va_of(0, 4 * i, 0, 0));
      idle(SETTLE);
      fill(mk_fill(3, 2, 1, other, 44'h620 + 44'(i), 50'h2000 + 50'(i), 0, 0, 0, 0));
      release_walk(3);
    end
    idle(SETTLE);
    check(!m_valid[b] || m_line[b] != 50'h1001, "model: B replaced");
    check(!m_valid[c], "model: C removed with B");
    r = peek_lookup(k, 0);
    check(r.hit && r.level == 2, "model: lookup falls back to A");
    lookup(k, 0, 4);
    idle(4);
    release_walk(4);
    idle(2);
  endtask

  task automatic test_snoop_chain();
    key_t k;
    int a, b, c;
    lk_rsp_t r;
    $display("test: snoop in the middle of a chain");
    reset_all();
    k = ctx_key(ALB_S1_SV48, 16'h6, 14'h0, 44'h720, ALB_S2_BARE, 44'h0, va_of(1, 3, 5, 7));
    build_chain(k, 0, 50'h3000, a, b, c);
    release_walk(0);
    lookup(k, 0, 5);
    idle(4);
    do_snoop(50'h3001);
    check(m_valid[a] && !m_valid[b] && !m_valid[c], "model: B and C gone, A kept");
    r = peek_lookup(k, 0);
    check(r.hit && r.level == 2, "model: lookup hits A");
    lookup(k, 0, 6);
    // a replaying walk cannot fill until released
    fill(mk_fill(5, 2, 1, k, 44'h611, 50'h3001, 1, a, 0, 0));
    idle(3);
    release_walk(5);
    release_walk(6);
    fill(mk_fill(5, 2, 1, k, 44'h611, 50'h3001, 1, a, 0, 0));
    idle(4);
    release_walk(5);
    idle(2);
  endtask

  // A second-stage snoop cascades through the guest-table translation to first-stage entries
  task automatic test_gt_cascade();
    key_t k;
    key_t g;
    int p3, p2, p1, p0, t, s3, s2;
    lk_rsp_t r;
    $display("test: cascade from a second-stage pointer through a guest-table link");
    reset_all();
    g = s2_key(ALB_S2_SV48X4, 14'h9, 44'h990, va_of(5, 6, 7, 8));
    fill(mk_fill(3, 4, 3, g, 44'h700, 50'h5000, 0, 0, 0, 0));
    idle(2);
    p3 = find_line(50'h5000);
    fill(mk_fill(3, 4, 2, g, 44'h701, 50'h5001, 1, p3, 0, 0));
    idle(2);
    p2 = find_line(50'h5001);
    fill(mk_fill(3, 5, 1, g, 44'h702, 50'h5002, 1, p2, 0, 0));
    idle(2);
    p1 = find_line(50'h5002);
    fill(mk_fill(3, 6, 0, g, 44'h703, 50'h5003, 1, p1, 0, 0));
    idle(2);
    p0 = find_line(50'h5003);
    fill(mk_fill(3, 7, 0, g, 44'h704, 50'h5004, 1, p0, 0, 0));
    idle(2);
    t = find_line(50'h5004);
    k = ctx_key(ALB_S1_SV48, 16'h33, 14'h9, 44'h5_0000, ALB_S2_SV48X4, 44'h990, va_of(1, 2, 3, 4));
    fill(mk_fill(3, 0, 3, k, 44'h710, 50'h6000, 0, 0, 1, t));
    idle(2);
    s3 = find_line(50'h6000);
    fill(mk_fill(3, 1, 2, k, 44'h711, 50'h6001, 1, s3, 1, t));
    idle(2);
    s2 = find_line(50'h6001);
    check(m_valid[t] && m_valid[s3] && m_valid[s2], "model: guest-table and linked first-stage entries");
    r = peek_lookup(g, 1);
    check(r.hit && r.gt && r.ppn == 44'h704, "model: guest-table hit");
    lookup(g, 1, 4);
    lookup(g, 0, 4);
    lookup(k, 0, 4);
    idle(4);
    release_walk(3);
    release_walk(4);
    idle(2);
    do_snoop(50'h5002);
    idle(8);
    check(m_valid[p3] && m_valid[p2] && !m_valid[p1] && !m_valid[p0] && !m_valid[t] && !m_valid[s3] &&
          !m_valid[s2], "model: cascade reaches the first stage through the guest-table link");
    r = peek_lookup(k, 0);
    check(!r.hit, "model: first-stage lookup misses after the cascade");
    lookup(k, 0, 5);
    lookup(g, 1, 5);
    idle(4);
    release_walk(5);
    idle(2);
  endtask

  task automatic test_scopes();
    key_t k1;
    key_t k2;
    key_t k3;
    key_t g;
    int a, b, c;
    $display("test: every INVAL scope");
    for (int scope = 0; scope < 5; scope++) begin
      reset_all();
      k1 = ctx_key(ALB_S1_SV48, 16'h1, 14'h4, 44'h800, ALB_S2_SV48X4, 44'h880, va_of(1, 2, 3, 4));
      k2 = k1;
      k2.addr = va_of(1, 2, 9, 4);
      k3 = ctx_key(ALB_S1_SV48, 16'h2, 14'h4, 44'h810, ALB_S2_SV48X4, 44'h880, va_of(1, 2, 3, 4));
      g = s2_key(ALB_S2_SV48X4, 14'h4, 44'h880, va_of(0, 1, 1, 1));
      build_chain(k1, 0, 50'h4000, a, b, c);
      fill(mk_fill(0, 3, 0, k2, 44'h640, 50'h4010, 1, b, 0, 0));
      build_chain(k3, 1, 50'h4100, a, b, c);
      fill(mk_fill(2, 4, 2, g, 44'h650, 50'h4200, 0, 0, 0, 0));
      idle(3);
      lookup(k1, 0, 3);
      lookup(k2, 0, 4);
      lookup(k3, 0, 5);
      lookup(g, 1, 6);
      idle(4);
      if (scope == ALB_SCOPE_VMID) do_inval(scope, 16'h0, 14'h4, 64'h0);
      else do_inval(scope, 16'h1, 14'h4, k1.addr);
      lookup(k1, 0, 7);
      lookup(k2, 0, 7);
      lookup(k3, 0, 7);
      lookup(g, 1, 7);
      idle(4);
      for (int w = 0; w < 8; w++) release_walk(w);
      idle(2);
    end
  endtask

  task automatic test_pinning();
    key_t k;
    int   pinned_idx;
    $display("test: pinning and release");
    reset_all();
    // a set of pinned ways, then one more fill is dropped
    for (int i = 0; i < WAYS; i++) begin
      k = ctx_key(ALB_S1_SV39, 16'h7, 14'h0, 44'h900, ALB_S2_BARE, 44'h0, va_of(0, 4 * i, 0, 0));
      fill(mk_fill(1, 2, 1, k, 44'h700 + 44'(i), 50'h5000 + 50'(i), 0, 0, 0, 0));
    end
    idle(SETTLE);
    k.addr = va_of(0, 40, 0, 0);
    fill(mk_fill(2, 2, 1, k, 44'h710, 50'h5010, 0, 0, 0, 0));
    idle(SETTLE);
    // a lookup pin on one way survives a stream of fills
    k.addr = va_of(0, 8, 0, 0);
    lookup(k, 0, 3);
    pinned_idx = exp_lk[cycle+1].index;
    release_walk(1);
    for (int i = 0; i < 12; i++) begin
      k.addr = va_of(0, 44 + 4 * i, 0, 0);
      idle(SETTLE);
      fill(mk_fill(2, 2, 1, k, 44'h720 + 44'(i), 50'h5020 + 50'(i), 0, 0, 0, 0));
      release_walk(2);
    end
    idle(SETTLE);
    check(m_valid[pinned_idx] && m_line[pinned_idx] == 50'h5002, "model: pinned way kept");
    // release frees it
    release_walk(3);
    for (int i = 0; i < 8; i++) begin
      k.addr = va_of(0, 100 + 4 * i, 0, 0);
      idle(SETTLE);
      fill(mk_fill(2, 2, 1, k, 44'h740 + 44'(i), 50'h5040 + 50'(i), 0, 0, 0, 0));
      release_walk(2);
    end
    idle(SETTLE);
    check(!m_valid[pinned_idx] || m_line[pinned_idx] != 50'h5002, "model: released way replaced");
  endtask

  // Back-to-back replacements next to a fresh lookup pin
  task automatic test_pin_burst();
    key_t  k;
    fill_t f;
    $display("test: fills in the cycles right after a lookup pin");
    reset_all();
    k = ctx_key(ALB_S1_SV48, 16'h12, 14'h0, 44'hd00, ALB_S2_BARE, 44'h0, 0);
    for (int i = 0; i < WAYS; i++) begin
      k.addr = va_of(0, 0, 4 * i, 0);
      fill(mk_fill(1, 3, 0, k, 44'h900 + 44'(i), 50'h9000 + 50'(i), 0, 0, 0, 0));
    end
    release_walk(1);
    idle(SETTLE);
    k.addr = va_of(0, 0, 0, 0);
    drv_lk = 1;
    drv_lk_key = k;
    drv_lk_gt_ok = 0;
    drv_lk_walk = 5;
    k.addr = va_of(0, 0, 64, 0);
    fill(mk_fill(6, 3, 0, k, 44'h910, 50'h9010, 0, 0, 0, 0));
    for (int i = 1; i < WAYS + 1; i++) begin
      k.addr = va_of(0, 0, 64 + 4 * i, 0);
      fill(mk_fill(6, 3, 0, k, 44'h910 + 44'(i), 50'h9010 + 50'(i), 0, 0, 0, 0));
    end
    idle(3);
    check(m_valid[find_line(50'h9000)] && m_line[find_line(50'h9000)] == 50'h9000,
          "model: lookup-pinned way kept through the burst");
    release_walk(5);
    release_walk(6);
    idle(2);
  endtask

  // Reset in the middle of traffic, then use the cache in the first cycle after it
  task automatic test_reset();
    key_t k;
    $display("test: reset under traffic and access right after reset");
    reset_all();
    k = ctx_key(ALB_S1_SV48, 16'h21, 14'h0, 44'he00, ALB_S2_BARE, 44'h0, va_of(1, 2, 3, 4));
    fill(mk_fill(1, 1, 2, k, 44'ha00, 50'ha000, 0, 0, 0, 0));
    drv_lk = 1;
    drv_lk_key = k;
    drv_lk_gt_ok = 0;
    drv_lk_walk = 2;
    fill(mk_fill(1, 3, 0, k, 44'ha01, 50'ha001, 0, 0, 0, 0));
    reset_all(0);
    lookup(k, 0, 3);
    fill(mk_fill(4, 1, 2, k, 44'ha02, 50'ha002, 0, 0, 0, 0));
    lookup(k, 0, 3);
    idle(3);
    release_walk(3);
    release_walk(4);
    idle(2);
  endtask

  task automatic test_dup_and_fence();
    key_t k;
    $display("test: duplicate-free fill and INVAL fence");
    reset_all();
    k = ctx_key(ALB_S1_SV48, 16'h8, 14'h0, 44'ha00, ALB_S2_BARE, 44'h0, va_of(3, 3, 3, 3));
    fill(mk_fill(1, 1, 2, k, 44'h800, 50'h6000, 0, 0, 0, 0));
    fill(mk_fill(2, 1, 2, k, 44'h801, 50'h6000, 0, 0, 0, 0));
    idle(2);
    lookup(k, 0, 3);
    idle(3);
    // a fill in the same cycle as an INVAL is dropped
    k.addr = va_of(3, 4, 3, 3);
    drv_fill = 1;
    drv_fill_req = mk_fill(4, 1, 2, k, 44'h802, 50'h6001, 0, 0, 0, 0);
    cq_inv_valid = 1;
    cq_inv_scope = ALB_SCOPE_ASID;
    cq_inv_asid = 16'h99;
    cq_inv_vmid = 14'h0;
    cq_inv_va = 0;
    cq_inv_ctxid = 0;
    m_inval(ALB_SCOPE_ASID, 16'h99, 14'h0, 64'h0);
    exp_fill[cycle+2] = '{ok: 0, index: 0, walk: walk_t'(4)};
    we_wc_fill_valid = 1;
    we_wc_fill_walk = 4;
    we_wc_fill_part = 1;
    we_wc_fill_level = 2;
    we_wc_fill_stage = 0;
    we_wc_fill_mode = k.mode;
    we_wc_fill_asid = k.asid;
    we_wc_fill_vmid = k.vmid;
    we_wc_fill_root = k.root;
    we_wc_fill_s2mode = k.s2mode;
    we_wc_fill_s2root = k.s2root;
    we_wc_fill_addr = k.addr;
    we_wc_fill_ppn = 44'h802;
    we_wc_fill_perm = 0;
    we_wc_fill_size = 0;
    we_wc_fill_line = 50'h6001;
    we_wc_fill_parent_v = 0;
    we_wc_fill_gt_v = 0;
    drv_fill = 0;
    @(posedge clk);
    #1;
    idle_inputs();
    settle_and_check_replay("fence");
    lookup(k, 0, 3);
    idle(3);
    // the same with a snoop of the fill's own line
    drv_fill = 0;
    sn_wc_inv_valid = 1;
    sn_wc_inv_line = 50'h6001;
    m_snoop(50'h6001);
    we_wc_fill_valid  = 1;
    we_wc_fill_walk   = 4;
    exp_fill[cycle+2] = '{ok: 0, index: 0, walk: walk_t'(4)};
    @(posedge clk);
    #1;
    idle_inputs();
    settle_and_check_replay("snoop fence");
    lookup(k, 0, 3);
    idle(3);
    for (int w = 0; w < 8; w++) release_walk(w);
    idle(2);
  endtask

  task automatic test_replay();
    key_t k;
    key_t g;
    key_t h;
    int a, b, c;
    int gi;
    $display("test: replay pulses");
    reset_all();
    // a nested chain whose tables were read through a guest-table translation
    g = s2_key(ALB_S2_SV39X4, 14'h2, 44'hb80, va_of(0, 0, 2, 5));
    fill(mk_fill(HIGH_WALK, 7, 0, g, 44'hc00, 50'h7000, 0, 0, 0, 0));
    idle(2);
    gi = find_line(50'h7000);
    k  = ctx_key(ALB_S1_SV39, 16'h4, 14'h2, 44'hb00, ALB_S2_SV39X4, 44'hb80, va_of(0, 1, 2, 3));
    fill(mk_fill(HIGH_WALK, 2, 1, k, 44'hc01, 50'h7001, 0, 0, 1, gi));
    idle(2);
    h = k;
    h.addr = va_of(0, 1, 2, 9);
    lookup(h, 0, HIGH_WALK + 1);
    lookup(h, 0, HIGH_WALK + 2);
    release_walk(HIGH_WALK);
    idle(3);
    // the guest-table line is rewritten: both walks replay once
    do_snoop(50'h7000);
    lookup(h, 0, HIGH_WALK + 3);
    idle(3);
    for (int w = HIGH_WALK; w < HIGH_WALK + 4; w++) release_walk(w);
    idle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Random test

  key_t ctx_pool[4];
  key_t s2_pool[2];
  bit [49:0] line_pool[64];

  function automatic bit [63:0] rand_va();
    return va_of($urandom_range(0, 5), $urandom_range(0, 11), $urandom_range(0, 11),
                 $urandom_range(0, 5)) | (64'($urandom_range(0, 1)) << 48);
  endfunction

  function automatic int rand_valid_in(int p);
    int cand[$];
    for (int e = p * PART_SIZE; e < (p + 1) * PART_SIZE; e++) if (m_valid[e]) cand.push_back(e);
    if (cand.size() == 0) return p * PART_SIZE + $urandom_range(0, PART_SIZE - 1);
    return cand[$urandom_range(0, cand.size()-1)];
  endfunction

  function automatic fill_t rand_fill();
    fill_t f;
    key_t k;
    int p = $urandom_range(0, 7);
    int level;
    int pp;
    if (p < 4) begin
      k = ctx_pool[$urandom_range(0, 3)];
      level = 3 - p;
    end else begin
      k = s2_pool[$urandom_range(0, 1)];
      level = (p == 4) ? $urandom_range(2, 3) : (p == 5) ? 1 : 0;
    end
    k.addr = rand_va();
    f = mk_fill(
        $urandom_range(
            0, ALB_WALK_N - 1
        ),
        p,
        level,
        k,
        44'($urandom),
        line_pool[$urandom_range(
            0, 63
        )],
        0,
        0,
        0,
        0
    );
    // link to a parent of the right partition most of the time
    if ($urandom_range(0, 9) < 8) begin
      case (p)
        1: pp = 0;
        2: pp = 1;
        3: pp = 2;
        5: pp = 4;
        6: pp = 5;
        7: pp = 4 + $urandom_range(0, 2);
        4: pp = (level == 2) ? 4 : -1;
        default: pp = -1;
      endcase
      if (pp >= 0) begin
        f.parent_v = 1;
        f.parent   = index_t'(rand_valid_in(pp));
      end
    end
    if ($urandom_range(0, 29) == 0) begin
      f.parent_v = 1;
      f.parent   = index_t'($urandom);
    end
    // a stage that disagrees with the partition drops the fill
    if ($urandom_range(0, 49) == 0) f.key.stage = !f.key.stage;
    if (p < 4 && k.s2mode != 0 && $urandom_range(0, 1)) begin
      f.gt_v = 1;
      f.gt   = index_t'(rand_valid_in(7));
    end
    return f;
  endfunction

  task automatic test_random(int ops);
    $display("test: random lookups and fills against the model, %0d operations", ops);
    reset_all();
    stat_hit = '{default: 0};
    stat_fill = '{default: 0};
    stat_replace = 0;
    stat_dup = 0;
    stat_replay = 0;
    ctx_pool[0] = ctx_key(ALB_S1_SV39, 16'h1, 14'h0, 44'h100, ALB_S2_BARE, 44'h0, 0);
    ctx_pool[1] = ctx_key(ALB_S1_SV48, 16'h1, 14'h0, 44'h100, ALB_S2_BARE, 44'h0, 0);
    ctx_pool[2] = ctx_key(ALB_S1_SV57, 16'h2, 14'h3, 44'h200, ALB_S2_SV48X4, 44'h300, 0);
    ctx_pool[3] = ctx_key(ALB_S1_SV48, 16'h1, 14'h3, 44'h100, ALB_S2_SV57X4, 44'h301, 0);
    s2_pool[0] = s2_key(ALB_S2_SV48X4, 14'h3, 44'h300, 0);
    s2_pool[1] = s2_key(ALB_S2_SV57X4, 14'h3, 44'h301, 0);
    foreach (line_pool[i]) line_pool[i] = 50'h8000 + 50'(i);
    for (int n = 0; n < ops; n++) begin
      int kind = $urandom_range(0, 399);
      if (n % 1000 == 0) $display("  random: %0d operations, %0d checks passed", n, checks_passed);
      if (kind < 2) begin
        do_snoop(line_pool[$urandom_range(0, 63)]);
      end else if (kind < 3) begin
        key_t c = ctx_pool[$urandom_range(0, 3)];
        do_inval($urandom_range(0, 5), c.asid, c.vmid, rand_va());
      end else begin
        bit want_fill = $urandom_range(0, 1);
        bit want_lk = $urandom_range(0, 2) != 0;
        if (want_fill) begin
          drv_fill_req = rand_fill();
          // a replacement waits until pins and cascades have settled, and runs alone
          if (m_fill_needs_victim(drv_fill_req)) begin
            idle(SETTLE);
            want_lk = 0;
          end
          drv_fill = 1;
        end
        if (want_lk) begin
          if ($urandom_range(0, 2) == 0) begin
            drv_lk_key = s2_pool[$urandom_range(0, 1)];
          end else begin
            drv_lk_key = ctx_pool[$urandom_range(0, 3)];
          end
          drv_lk_key.addr = rand_va();
          // look up the key of a cached entry half of the time
          if ($urandom_range(0, 1)) begin
            int e = $urandom_range(0, N - 1);
            if (m_valid[e]) begin
              drv_lk_key = m_key[e];
              if ($urandom_range(0, 1)) drv_lk_key.addr[20:12] = 9'($urandom_range(0, 5));
            end
          end
          drv_lk_gt_ok = $urandom_range(0, 1);
          drv_lk_walk = walk_t'($urandom_range(0, ALB_WALK_N - 1));
          drv_lk = 1;
        end
        // a release frees ancestors over a few cycles, so it does not share a replacement's step
        if ($urandom_range(0, 3) == 0 && !(drv_fill && m_fill_needs_victim(drv_fill_req))) begin
          drv_rel = 1;
          drv_rel_walk = walk_t'($urandom_range(0, ALB_WALK_N - 1));
        end
        begin
          bit was_victim = drv_fill && m_fill_needs_victim(drv_fill_req);
          step();
          if (was_victim) idle(SETTLE);
        end
      end
    end
    idle(SETTLE);
    settle_and_check_replay("random");
    $display("  random: hits at level 0..3 %0d %0d %0d %0d, guest-table %0d", stat_hit[0],
             stat_hit[1], stat_hit[2], stat_hit[3], stat_hit[4]);
    $display("  random: fills ok %0d dropped %0d, updates %0d, replacements %0d, replays %0d",
             stat_fill[1], stat_fill[0], stat_dup, stat_replace, stat_replay);
    check(
        stat_replace > 0 && stat_fill[0] > 0 && stat_dup > 0 && stat_replay > 0 && stat_hit[4] > 0,
        "random: replacement, drop, update, replay and guest-table hit all seen");
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    int seed;
    int ops;
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("OPS=%d", ops) && !$value$plusargs("ops=%d", ops)) ops = 4000;
    verbose = $test$plusargs("verbose");
    $display("walk_cache: seed %0d, %0d random operations, %0d walks, %0d entries of %0d ways", seed,
             ops, ALB_WALK_N, N, WAYS);
    void'($urandom(seed));
    drv_lk   = 0;
    drv_fill = 0;
    drv_rel  = 0;
    test_deepest();
    test_alias();
    test_parent_replace_cascade();
    test_snoop_chain();
    test_scopes();
    test_pinning();
    test_pin_burst();
    test_reset();
    test_dup_and_fence();
    test_gt_cascade();
    test_replay();
    test_random(ops);
    // Count the failed assertions of the bound checkers
    checks_failed += alb_chk_pkg::failures();
    $display("walk_cache: %0d checks passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "walk_cache: failures");
    $finish;
  end

endmodule
