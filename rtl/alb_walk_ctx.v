// Walk context

module alb_walk_ctx (
    clk,
    rst_n,
    start_valid,
    start_va,
    start_mode,
    start_root,
    start_s2mode,
    start_s2root,
    start_umode,
    start_lk,
    start_canon,
    start_inv,
    lk_grant,
    lk_answer,
    lk_hit,
    lk_level,
    lk_ppn,
    lk_gt,
    lk_perm,
    step_grant,
    step_addr,
    rsp_valid,
    rsp_status,
    rsp_data,
    beat_valid,
    beat_data,
    beat_err,
    retry_wake,
    chk_grant,
    chk_next,
    chk_leaf,
    chk_update,
    chk_fast,
    chk_direct,
    chk_fault,
    chk_ppn,
    chk_size,
    chk_perm,
    chk_next_level,
    chk_next_addr,
    chk_table,
    chk_sub,
    chk_rewalk,
    chk_rewalk_dirty_only,
    chk_resume,
    chk_gpa,
    chk_issue_addr,
    chk_rec_level,
    chk_rec_addr,
    hash_hit,
    hash_gpa,
    hash_turn,
    hash_pos,
    hash_restore_addr,
    line_valid,
    amo_grant,
    amo_accessed,
    amo_done,
    amo_ok,
    amo_err,
    out_grant,
    fill_pending,
    wait_poison,
    inv_hit,
    starve,
    snoop_hit,
    snoop_point,
    snoop_count,
    snoop_table,
    snoop_amo,
    replay,
    victim,
    wk_state,
    wk_free,
    wk_open,
    wk_closing,
    wk_rsp,
    wk_free_slots,
    wk_free_point,
    wk_count,
    wk_hrestore,
    wk_hrestore_pos,
    wk_chk_req,
    wk_step_req,
    wk_step_cand,
    wk_lk_req,
    wk_amo_req,
    wk_out_req,
    wk_va,
    wk_mode,
    wk_root,
    wk_s2mode,
    wk_s2root,
    wk_noncanon,
    wk_s2,
    wk_final,
    wk_gpa,
    wk_s1_level,
    wk_s1_perm,
    wk_s1_size,
    wk_s1_bare,
    wk_s2lk_pend,
    wk_upd_perm,
    wk_tbl_perm2,
    wk_rewalk,
    wk_rewalk_dirty_only,
    wk_amo_dirty,
    wk_level,
    wk_table,
    wk_addr,
    wk_pte,
    wk_arrive_err,
    wk_send,
    wk_kind,
    wk_res_fault,
    wk_res_ppn,
    wk_res_size,
    wk_res_perm,
    wk_res_level,
    wk_res_span,
    wk_res_perm2,
    wk_res_s2,
    wk_res_gpa,
    wk_res_addr,
    wk_leaf_level,
    wk_leaf_addr,
    wk_rs_valid,
    wk_fill_count,
    apply,
    wk_leave,
    ev_lookup,
    ev_lookup2,
    top,
    s2top,
    sub_start,
    wk_hash_ready
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_SEL = 3;

  input wire clk;
  input wire rst_n;

  // Start
  input wire start_valid;
  input wire [ALB_VA_W-1:0] start_va;
  input wire [ALB_S1MODE_W-1:0] start_mode;
  input wire [ALB_PPN_W-1:0] start_root;
  input wire [ALB_S2MODE_W-1:0] start_s2mode;
  input wire [ALB_PPN_W-1:0] start_s2root;
  input wire start_umode;
  input wire start_lk;
  input wire start_canon;
  input wire start_inv;

  // Walk-cache lookup
  input wire lk_grant;
  input wire lk_answer;
  input wire lk_hit;
  input wire [ALB_LEVEL_W-1:0] lk_level;
  input wire [ALB_PPN_W-1:0] lk_ppn;
  input wire lk_gt;
  input wire [ALB_PERM_W-1:0] lk_perm;

  // Line buffer
  input wire step_grant;
  input wire [ALB_PA_W-1:0] step_addr;
  input wire rsp_valid;
  input wire [ALB_LB_ST_W-1:0] rsp_status;
  input wire [ALB_PTE_W-1:0] rsp_data;
  input wire beat_valid;
  input wire [ALB_AXI_DATA_W-1:0] beat_data;
  input wire beat_err;
  input wire retry_wake;

  // Check stage
  input wire chk_grant;
  input wire chk_next;
  input wire chk_leaf;
  input wire chk_update;
  input wire chk_fast;
  input wire chk_direct;
  input wire [ALB_FAULT_W-1:0] chk_fault;
  input wire [ALB_PPN_W-1:0] chk_ppn;
  input wire [ALB_SIZE_W-1:0] chk_size;
  input wire [ALB_PERM_W-1:0] chk_perm;
  input wire [ALB_LEVEL_W-1:0] chk_next_level;
  // The next address is taken whole, its line and word fields by the engine
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ALB_PA_W-1:0] chk_next_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ALB_PPN_W-1:0] chk_table;
  input wire chk_sub;
  input wire chk_rewalk;
  input wire chk_rewalk_dirty_only;
  input wire chk_resume;
  input wire [ALB_VA_W-1:0] chk_gpa;
  input wire [ALB_PA_W-1:0] chk_issue_addr;
  input wire [ALB_LEVEL_W-1:0] chk_rec_level;
  input wire [ALB_PA_W-1:0] chk_rec_addr;

  // Hashed bucket outcome and line
  input wire hash_hit;
  input wire [ALB_PA_W-1:0] hash_gpa;
  input wire hash_turn;
  input wire [ALB_HPOS_W-1:0] hash_pos;
  input wire [ALB_PA_W-1:0] hash_restore_addr;
  input wire line_valid;

  // AtomicCompare, result and fill stages
  input wire amo_grant;
  input wire amo_accessed;
  input wire amo_done;
  input wire amo_ok;
  input wire amo_err;
  input wire out_grant;
  input wire fill_pending;
  input wire wait_poison;

  // Restart sources
  input wire inv_hit;
  input wire starve;
  input wire snoop_hit;
  input wire [ALB_RP_W-1:0] snoop_point;
  input wire [ALB_RC_W-1:0] snoop_count;
  input wire [ALB_PPN_W-1:0] snoop_table;
  input wire snoop_amo;
  input wire replay;
  input wire victim;

  // Walk status
  output wire [ST_W-1:0] wk_state;
  output reg wk_free;
  output reg wk_open;
  output wire wk_closing;
  output wire wk_rsp;
  output wire wk_free_slots;
  output wire [ALB_RP_W-1:0] wk_free_point;
  output wire [ALB_RC_W-1:0] wk_count;
  output wire wk_hrestore;
  output wire [ALB_HPOS_W-1:0] wk_hrestore_pos;
  output wire wk_chk_req;
  output wire wk_step_req;
  output wire wk_step_cand;
  output wire wk_lk_req;
  output wire wk_amo_req;
  output wire wk_out_req;

  // Walk request
  input wire [ALB_VA_W-1:0] wk_va;
  input wire [ALB_S1MODE_W-1:0] wk_mode;
  input wire [ALB_PPN_W-1:0] wk_root;
  input wire [ALB_S2MODE_W-1:0] wk_s2mode;
  input wire [ALB_PPN_W-1:0] wk_s2root;
  input wire wk_noncanon;

  // Sub-walk of the second stage
  output wire wk_s2;
  output wire wk_final;
  output wire [ALB_VA_W-1:0] wk_gpa;
  output wire [ALB_LEVEL_W-1:0] wk_s1_level;
  output wire [ALB_PERM_W-1:0] wk_s1_perm;
  output wire [ALB_SIZE_W-1:0] wk_s1_size;
  output wire wk_s1_bare;
  output reg wk_s2lk_pend;
  output wire [ALB_PERM_W-1:0] wk_upd_perm;
  output wire [ALB_PERM_W-1:0] wk_tbl_perm2;
  output reg wk_rewalk;
  output reg wk_rewalk_dirty_only;
  output reg wk_amo_dirty;

  // Walk progress
  output wire [ALB_LEVEL_W-1:0] wk_level;
  output wire [ALB_PPN_W-1:0] wk_table;
  output wire [ALB_PA_W-1:0] wk_addr;
  output reg [ALB_PTE_W-1:0] wk_pte;
  output wire wk_arrive_err;

  // Walk result
  output wire wk_send;
  output wire wk_kind;
  output wire [ALB_FAULT_W-1:0] wk_res_fault;
  output wire [ALB_PPN_W-1:0] wk_res_ppn;
  output wire [ALB_SIZE_W-1:0] wk_res_size;
  output wire [ALB_PERM_W-1:0] wk_res_perm;
  output wire [ALB_LEVEL_W-1:0] wk_res_level;
  output wire [ALB_SIZE_W-1:0] wk_res_span;
  output wire [ALB_PERM_W-1:0] wk_res_perm2;
  output wire wk_res_s2;
  output wire [ALB_GPA_W-1:0] wk_res_gpa;
  output wire [ALB_PA_W-1:0] wk_res_addr;
  output reg [ALB_LEVEL_W-1:0] wk_leaf_level;
  output reg [ALB_PA_W-1:0] wk_leaf_addr;
  output wire wk_rs_valid;

  // Walk-cache links
  input wire [1:0] wk_fill_count;
  output wire apply;
  output wire wk_leave;
  output wire ev_lookup;
  output wire ev_lookup2;
  output wire [ALB_LEVEL_W-1:0] top;
  output wire [ALB_LEVEL_W-1:0] s2top;
  output wire sub_start;
  output wire wk_hash_ready;

  reg wk_err;
  reg [ALB_PTE_W-1:0] wk_s1_pte;
  reg [ALB_PA_W-1:0] wk_s1_addr;
  reg [ALB_PERM_W-1:0] wk_s1_upd;
  reg [ALB_PPN_W-1:0] wk_s1_gppn;
  wire rewalk_done;
  reg wk_redir;
  wire st_free;
  wire st_check;
  wire st_result;
  wire nested;
  wire redirect;
  wire ev_hit;
  wire ev_beat;
  wire ev_amo_done;
  wire amo_fail;
  wire ev_line;
  wire [ALB_PTE_W-1:0] beat_half;
  wire [ALB_PTE_W-1:0] wk_arrive_pte;
  wire wk_hashed;
  wire hash_step;
  wire hash_closing;
  wire amo_close;
  wire close_read;
  wire close_arrive;
  wire close_hold;

  // Pending restart
  wire wk_ending;
  wire rq_ctx;
  wire [ALB_RP_W-1:0] wk_rs_point;
  wire [ALB_PPN_W-1:0] wk_rs_table;
  wire rs_bucket;
  wire rs_read;
  wire [ALB_LEVEL_W-1:0] rs_level;
  wire [ALB_PA_W-1:0] rs_gpa;

  // Start of a sub-walk after the first-stage lookup
  wire [ALB_LEVEL_W-1:0] lk_start_level;
  wire [ALB_PA_W-1:0] lk_table_gpa;

  // Second stage of the walk
  assign nested = (wk_s2mode != ALB_S2_BARE);

  // Qualify answers by state
  assign st_free = (wk_state == ST_FREE);
  assign st_check = (wk_state == ST_CHECK);
  assign st_result = (wk_state == ST_RESULT);
  assign ev_lookup = lk_answer && (wk_state == ST_LK_WAIT);
  assign ev_lookup2 = lk_answer && wk_s2lk_pend;
  assign redirect = ev_lookup2 && lk_hit;
  assign wk_rsp = rsp_valid && (wk_state == ST_LB_WAIT);
  assign ev_hit = wk_rsp && (rsp_status == ALB_LB_HIT) && !wk_redir && !redirect;
  assign ev_beat = beat_valid && !wk_redir && !redirect &&
                   ((wk_state == ST_BEAT) || (wk_rsp && (rsp_status == ALB_LB_WAIT)));
  // Drop an AtomicCompare's answer in the cycle that a restart is applied from its wait, since
  // the walk has then left that PTE and a compare failure would restart it from a stale point
  assign ev_amo_done = amo_done && (wk_state == ST_AMO_WAIT) && !apply;
  assign amo_fail = ev_amo_done && !amo_ok && !amo_err;

  // Take the PTE half named by bit 3 of the PTE address
  assign beat_half = wk_addr[HALF_SEL] ? beat_data[ALB_AXI_DATA_W-1:ALB_PTE_W] :
                                         beat_data[ALB_PTE_W-1:0];
  assign wk_arrive_pte = ev_beat ? beat_half : (ev_hit ? rsp_data : wk_pte);
  assign wk_arrive_err = ev_beat ? beat_err : (ev_hit ? 1'b0 : wk_err);

  // Close to joins when an error or a leaf-like PTE arrives, except the leaf of a guest table page
  assign wk_closing = hash_closing || (!hash_step && (ev_beat || ev_hit || st_check) &&
                      (wk_arrive_err || ((!wk_s2 || wk_final) && wk_arrive_pte[ALB_PTE_V] &&
                                         (wk_arrive_pte[ALB_PTE_R] || wk_arrive_pte[ALB_PTE_WRITE] ||
                                          wk_arrive_pte[ALB_PTE_X]))));

  // Check a hashed bucket only from the check state, where its compare outcome is held, and
  // close to joins there when the bucket holds a hit or the read failed
  assign wk_hashed = (wk_mode == ALB_S1_HASHED);
  assign hash_step = wk_hashed && !wk_s2;
  assign hash_closing = hash_step && st_check && (hash_hit || wk_err);
  assign wk_hash_ready = hash_step && st_check && !wk_rs_valid && !close_hold;
  assign ev_line = line_valid && (wk_state == ST_BEAT);

  // Tell the line buffer that a restart applied in the beat wait leaves it
  assign wk_leave = apply && (wk_state == ST_BEAT);

  // Request the shared stages; a redirected walk steps from the beat wait, replacing it, even
  // with a restart pending, because only a new read frees it from that wait
  assign wk_chk_req = !wk_rs_valid && !close_hold && !redirect && (hash_step ? (st_check && hash_turn) :
                                                                (st_check || ev_hit || ev_beat));
  assign wk_step_req = !redirect &&
                       ((!wk_rs_valid && (wk_state == ST_STEP)) || ((wk_state == ST_BEAT) && wk_redir) ||
                        (!wk_rs_valid && (wk_state == ST_LOOKUP) && wk_s2 && lk_grant));
  assign wk_lk_req = !wk_rs_valid && (wk_state == ST_LOOKUP) && !wk_noncanon;

  // Ask for the line-buffer request pick of the next cycle from registered state
  assign wk_step_cand = (!wk_rs_valid && (wk_state == ST_STEP)) || ((wk_state == ST_BEAT) && wk_redir);
  assign wk_amo_req = !wk_rs_valid && !close_hold && (wk_state == ST_AMO);
  assign wk_out_req = !wk_rs_valid && !close_hold && st_result;

  // Close to joins when the record names the walk for an AtomicCompare
  // Every request attached by then was accepted before the update can reach memory. The
  // qualifier is a flop, so the record's late answer meets one gate more here.
  assign amo_close = snoop_hit && snoop_amo;

  // Tell the restart control of every read and answer while a walk is closed by an update
  assign close_read = step_grant || lk_grant || (chk_grant && chk_fast) || ev_lookup || ev_lookup2;
  assign close_arrive = ev_beat || ev_hit;

  // Free and open flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_free <= 1'b1;
      wk_open <= 1'b0;
    end else begin
      wk_free <= !start_valid && st_free;
      if (start_valid) begin
        wk_open <= 1'b1;
      end else if (wk_closing || wk_ending || rq_ctx || amo_close) begin
        wk_open <= 1'b0;
      end
    end
  end

  // Latch an arriving PTE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_pte <= {ALB_PTE_W{1'b0}};
      wk_err <= 1'b0;
    end else if (rewalk_done) begin
      // The second-stage leaf may be checked in the cycle it arrives, so the restore goes first
      wk_pte <= wk_s1_pte;
      wk_err <= 1'b0;
    end else if (ev_beat || ev_hit) begin
      wk_pte <= wk_arrive_pte;
      wk_err <= wk_arrive_err;
    end else if (ev_line) begin
      wk_err <= 1'b0;
    end
  end

  // Keep the level and address of the first-stage leaf for the records of requests that fail it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_leaf_level <= {ALB_LEVEL_W{1'b0}};
      wk_leaf_addr  <= {ALB_PA_W{1'b0}};
    end else if (start_valid) begin
      wk_leaf_level <= {ALB_LEVEL_W{1'b0}};
      wk_leaf_addr  <= {ALB_PA_W{1'b0}};
    end else if (chk_grant && !wk_s2) begin
      wk_leaf_level <= chk_rec_level;
      wk_leaf_addr  <= chk_rec_addr;
    end
  end

  // Keep the first-stage leaf while its table page is walked again as a write
  assign rewalk_done = wk_rewalk && wk_s2 &&
                     ((chk_grant && chk_resume && !chk_direct) || (ev_amo_done && amo_ok));
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_rewalk <= 1'b0;
      wk_rewalk_dirty_only <= 1'b0;
      wk_s1_pte <= {ALB_PTE_W{1'b0}};
      wk_s1_addr <= {ALB_PA_W{1'b0}};
      wk_s1_upd <= {ALB_PERM_W{1'b0}};
      wk_s1_gppn <= {ALB_PPN_W{1'b0}};
    end else if (start_valid || apply || rewalk_done) begin
      wk_rewalk <= 1'b0;
    end else if (chk_grant && chk_rewalk) begin
      wk_rewalk <= 1'b1;
      wk_rewalk_dirty_only <= chk_rewalk_dirty_only;
      wk_s1_pte <= wk_arrive_pte;
      wk_s1_addr <= wk_addr;
      wk_s1_upd <= chk_perm;
      wk_s1_gppn <= chk_ppn;
    end
  end

  // Note an AtomicCompare that only sets D, and keep the note while an AXI error on it ends the walk
  // Its compare value then has A set. The second-stage D update of a guest table page takes the
  // note of the first-stage update that it serves instead. Any other answer, a restart or a new
  // walk clears the note.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_amo_dirty <= 1'b0;
    end else if (start_valid || apply || (ev_amo_done && !amo_err)) begin
      wk_amo_dirty <= 1'b0;
    end else if (amo_grant) begin
      wk_amo_dirty <= wk_rewalk ? wk_rewalk_dirty_only : amo_accessed;
    end
  end

  // Track the second-stage lookup that can still move a sub-walk deeper
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_s2lk_pend <= 1'b0;
      wk_redir <= 1'b0;
    end else if (start_valid || apply) begin
      wk_s2lk_pend <= 1'b0;
      wk_redir <= 1'b0;
    end else begin
      if (ev_lookup2) begin
        wk_s2lk_pend <= 1'b0;
      end else if ((chk_grant && (chk_sub || chk_rewalk) && chk_fast) || (lk_grant && wk_s2)) begin
        wk_s2lk_pend <= 1'b1;
      end
      if (redirect && ((wk_state == ST_BEAT) ||
                       ((wk_state == ST_LB_WAIT) && !(wk_rsp && (rsp_status != ALB_LB_WAIT))))) begin
        wk_redir <= 1'b1;
      end else if (wk_redir && (step_grant || (wk_rsp && (rsp_status != ALB_LB_WAIT)))) begin
        wk_redir <= 1'b0;
      end
    end
  end

  // Start a sub-walk
  assign sub_start = (chk_grant && (chk_sub || chk_rewalk)) || (lk_grant && wk_s2);

  // Restart and replay control
  alb_walk_restart u_restart (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .start_inv      (start_inv),
      .wk_state       (wk_state),
      .wk_send        (wk_send),
      .wk_kind        (wk_kind),
      .wk_fill_count  (wk_fill_count),
      .fill_pending   (fill_pending),
      .wait_poison    (wait_poison),
      .wk_s2lk_pend   (wk_s2lk_pend),
      .wk_redir       (wk_redir),
      .wk_hashed      (wk_hashed),
      .nested         (nested),
      .wk_s2          (wk_s2),
      .wk_final       (wk_final),
      .wk_s1_level    (wk_s1_level),
      .wk_level       (wk_level),
      .wk_table       (wk_table),
      .wk_upd_perm    (wk_upd_perm),
      .hash_pos       (hash_pos),
      .chk_grant      (chk_grant),
      .chk_direct     (chk_direct),
      .chk_rewalk       (chk_rewalk),
      .chk_sub        (chk_sub),
      .chk_next       (chk_next),
      .chk_resume     (chk_resume),
      .chk_perm       (chk_perm),
      .chk_next_level (chk_next_level),
      .chk_gpa        (chk_gpa[ALB_PA_W-1:0]),
      .out_grant      (out_grant),
      .ev_lookup      (ev_lookup),
      .lk_start_level (lk_start_level),
      .lk_table_gpa   (lk_table_gpa),
      .redirect       (redirect),
      .lk_gt          (lk_gt),
      .lk_perm        (lk_perm),
      .ev_amo_done    (ev_amo_done),
      .inv_hit        (inv_hit),
      .starve         (starve),
      .snoop_hit      (snoop_hit),
      .snoop_point    (snoop_point),
      .snoop_count    (snoop_count),
      .snoop_table    (snoop_table),
      .snoop_amo      (snoop_amo),
      .close_read     (close_read),
      .close_arrive   (close_arrive),
      .replay         (replay),
      .victim         (victim),
      .amo_fail       (amo_fail),
      .apply          (apply),
      .wk_ending      (wk_ending),
      .rq_ctx         (rq_ctx),
      .wk_rs_valid    (wk_rs_valid),
      .wk_rs_point    (wk_rs_point),
      .wk_rs_table    (wk_rs_table),
      .rs_bucket      (rs_bucket),
      .rs_read        (rs_read),
      .rs_level       (rs_level),
      .rs_gpa         (rs_gpa),
      .wk_hrestore    (wk_hrestore),
      .wk_hrestore_pos(wk_hrestore_pos),
      .wk_tbl_perm2   (wk_tbl_perm2),
      .wk_free_slots  (wk_free_slots),
      .wk_free_point  (wk_free_point),
      .wk_count       (wk_count),
      .close_hold     (close_hold)
  );

  // Walk state and result
  alb_walk_state u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (start_valid),
      .start_va         (start_va),
      .start_mode       (start_mode),
      .start_root       (start_root),
      .start_s2mode     (start_s2mode),
      .start_s2root     (start_s2root),
      .start_umode      (start_umode),
      .start_lk         (start_lk),
      .start_canon      (start_canon),
      .lk_grant         (lk_grant),
      .lk_hit           (lk_hit),
      .lk_level         (lk_level),
      .lk_ppn           (lk_ppn),
      .lk_gt            (lk_gt),
      .step_grant       (step_grant),
      .step_addr        (step_addr),
      .rsp_status       (rsp_status),
      .retry_wake       (retry_wake),
      .chk_grant        (chk_grant),
      .chk_next         (chk_next),
      .chk_leaf         (chk_leaf),
      .chk_update       (chk_update),
      .chk_fast         (chk_fast),
      .chk_direct       (chk_direct),
      .chk_fault        (chk_fault),
      .chk_ppn          (chk_ppn),
      .chk_size         (chk_size),
      .chk_perm         (chk_perm),
      .chk_next_level   (chk_next_level),
      .chk_next_addr    (chk_next_addr),
      .chk_table        (chk_table),
      .chk_sub          (chk_sub),
      .chk_rewalk         (chk_rewalk),
      .chk_resume       (chk_resume),
      .chk_gpa          (chk_gpa),
      .chk_issue_addr   (chk_issue_addr),
      .chk_rec_level    (chk_rec_level),
      .chk_rec_addr     (chk_rec_addr),
      .hash_gpa         (hash_gpa),
      .hash_restore_addr(hash_restore_addr),
      .amo_grant        (amo_grant),
      .amo_ok           (amo_ok),
      .amo_err          (amo_err),
      .out_grant        (out_grant),
      .wk_mode          (wk_mode),
      .wk_va            (wk_va),
      .wk_root          (wk_root),
      .wk_s2mode        (wk_s2mode),
      .wk_s2root        (wk_s2root),
      .wk_noncanon      (wk_noncanon),
      .wk_hashed        (wk_hashed),
      .nested           (nested),
      .wk_rewalk          (wk_rewalk),
      .wk_s1_addr       (wk_s1_addr),
      .wk_s1_upd        (wk_s1_upd),
      .wk_s1_gppn       (wk_s1_gppn),
      .wk_leaf_level    (wk_leaf_level),
      .wk_leaf_addr     (wk_leaf_addr),
      .wk_redir         (wk_redir),
      .wk_rsp           (wk_rsp),
      .ev_lookup        (ev_lookup),
      .ev_hit           (ev_hit),
      .ev_beat          (ev_beat),
      .ev_line          (ev_line),
      .ev_amo_done      (ev_amo_done),
      .redirect         (redirect),
      .apply            (apply),
      .wk_rs_point      (wk_rs_point),
      .wk_rs_table      (wk_rs_table),
      .rs_bucket        (rs_bucket),
      .rs_read          (rs_read),
      .rs_level         (rs_level),
      .rs_gpa           (rs_gpa),
      .wk_state         (wk_state),
      .wk_level         (wk_level),
      .wk_table         (wk_table),
      .wk_addr          (wk_addr),
      .wk_s2            (wk_s2),
      .wk_final         (wk_final),
      .wk_gpa           (wk_gpa),
      .wk_s1_level      (wk_s1_level),
      .wk_s1_perm       (wk_s1_perm),
      .wk_s1_size       (wk_s1_size),
      .wk_s1_bare       (wk_s1_bare),
      .wk_upd_perm      (wk_upd_perm),
      .top              (top),
      .s2top            (s2top),
      .lk_start_level   (lk_start_level),
      .lk_table_gpa     (lk_table_gpa),
      .wk_send          (wk_send),
      .wk_kind          (wk_kind),
      .wk_res_fault     (wk_res_fault),
      .wk_res_ppn       (wk_res_ppn),
      .wk_res_size      (wk_res_size),
      .wk_res_perm      (wk_res_perm),
      .wk_res_level     (wk_res_level),
      .wk_res_span      (wk_res_span),
      .wk_res_perm2     (wk_res_perm2),
      .wk_res_s2        (wk_res_s2),
      .wk_res_gpa       (wk_res_gpa),
      .wk_res_addr      (wk_res_addr)
  );

endmodule
