// Restart and replay control of a walk

module alb_walk_restart (
    clk,
    rst_n,
    start_valid,
    start_inv,
    wk_state,
    wk_send,
    wk_kind,
    wk_fill_count,
    fill_pending,
    wait_poison,
    wk_s2lk_pend,
    wk_redir,
    wk_hashed,
    nested,
    wk_s2,
    wk_final,
    wk_s1_level,
    wk_level,
    wk_table,
    wk_upd_perm,
    hash_pos,
    chk_grant,
    chk_direct,
    chk_rewalk,
    chk_sub,
    chk_next,
    chk_resume,
    chk_perm,
    chk_next_level,
    chk_gpa,
    out_grant,
    ev_lookup,
    lk_start_level,
    lk_table_gpa,
    redirect,
    lk_gt,
    lk_perm,
    ev_amo_done,
    inv_hit,
    starve,
    snoop_hit,
    snoop_point,
    snoop_count,
    snoop_table,
    snoop_amo,
    close_read,
    close_arrive,
    replay,
    victim,
    amo_fail,
    apply,
    wk_ending,
    rq_ctx,
    wk_rs_valid,
    wk_rs_point,
    wk_rs_table,
    rs_bucket,
    rs_read,
    rs_level,
    rs_gpa,
    wk_hrestore,
    wk_hrestore_pos,
    wk_tbl_perm2,
    wk_free_slots,
    wk_free_point,
    wk_count,
    close_hold
);

  // The shared include files define more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "alb_params.vh"
  `include "alb_fields.vh"
  `include "alb_walk_states.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LEVEL_N = 5;
  localparam [ALB_RP_W:0] POINT_NONE = {1'b1, {ALB_RP_W{1'b0}}};

  input wire clk;
  input wire rst_n;

  // Start and walk status
  input wire start_valid;
  input wire start_inv;
  input wire [ST_W-1:0] wk_state;
  input wire wk_send;
  input wire wk_kind;
  input wire [1:0] wk_fill_count;
  input wire fill_pending;
  input wire wait_poison;
  input wire wk_s2lk_pend;
  input wire wk_redir;
  input wire wk_hashed;
  input wire nested;
  input wire wk_s2;
  input wire wk_final;
  input wire [ALB_LEVEL_W-1:0] wk_s1_level;
  input wire [ALB_LEVEL_W-1:0] wk_level;
  input wire [ALB_PPN_W-1:0] wk_table;
  input wire [ALB_PERM_W-1:0] wk_upd_perm;
  input wire [ALB_HPOS_W-1:0] hash_pos;

  // Walk events
  input wire chk_grant;
  input wire chk_direct;
  input wire chk_rewalk;
  input wire chk_sub;
  input wire chk_next;
  input wire chk_resume;
  input wire [ALB_PERM_W-1:0] chk_perm;
  input wire [ALB_LEVEL_W-1:0] chk_next_level;
  input wire [ALB_PA_W-1:0] chk_gpa;
  input wire out_grant;
  input wire ev_lookup;
  input wire [ALB_LEVEL_W-1:0] lk_start_level;
  input wire [ALB_PA_W-1:0] lk_table_gpa;
  input wire redirect;
  input wire lk_gt;
  input wire [ALB_PERM_W-1:0] lk_perm;
  input wire ev_amo_done;

  // Restart sources
  input wire inv_hit;
  input wire starve;
  input wire snoop_hit;
  input wire [ALB_RP_W-1:0] snoop_point;
  input wire [ALB_RC_W-1:0] snoop_count;
  input wire [ALB_PPN_W-1:0] snoop_table;
  input wire snoop_amo;
  input wire close_read;
  input wire close_arrive;
  input wire replay;
  input wire victim;
  input wire amo_fail;

  // Pending restart and the tables kept for it
  output wire apply;
  output wire wk_ending;
  output wire rq_ctx;
  output reg wk_rs_valid;
  output reg [ALB_RP_W-1:0] wk_rs_point;
  output reg [ALB_PPN_W-1:0] wk_rs_table;
  output wire rs_bucket;
  output wire rs_read;
  output wire [ALB_LEVEL_W-1:0] rs_level;
  output wire [ALB_PA_W-1:0] rs_gpa;
  output wire wk_hrestore;
  output wire [ALB_HPOS_W-1:0] wk_hrestore_pos;
  output reg [ALB_PERM_W-1:0] wk_tbl_perm2;

  // Record release and restart count
  output wire wk_free_slots;
  output wire [ALB_RP_W-1:0] wk_free_point;
  output reg [ALB_RC_W-1:0] wk_count;
  output wire close_hold;

  reg [ALB_RP_W-1:0] rc_last_point;
  reg [ALB_RP_W-1:0] rc_prev_point;
  wire [ALB_RC_W-1:0] rc_age;
  wire snoop_fresh;
  wire snoop_take;
  wire snoop_match;
  wire close_now;
  wire close_ok;
  wire close_redo;
  reg wk_close;
  reg close_line;
  reg close_dirty;
  reg close_seen;
  reg [ALB_RP_W-1:0] close_point;
  reg [ALB_PPN_W-1:0] close_table;
  wire st_free;
  wire st_check;
  reg [ALB_PA_W-1:0] rs_level_gpa;
  reg [ALB_PERM_W-1:0] rs_level_perm2;
  wire st_result;
  wire st_beat;
  wire beat_poison;
  wire rq_leave;
  wire quiet;
  wire rq_accept;
  wire rq_lookup;
  wire rq_promote;
  wire rq_new;
  wire rq_below;
  reg [ALB_RP_W:0] rq_best;
  reg [ALB_PPN_W-1:0] rq_table;
  wire [ALB_RP_W-1:0] snoop_eff;
  wire [ALB_RP_W-1:0] amo_point;
  wire [ALB_RP_W-1:0] hash_read_point;
  wire [ALB_RP_W-1:0] rs_step;
  wire restart_any;

  // Table of each first-stage level, as a GPA, and its second-stage leaf bits
  reg [ALB_PA_W-1:0] lv_gpa[0:LEVEL_N-1];
  reg [ALB_PERM_W-1:0] lv_perm2[0:LEVEL_N-1];
  integer lv;

  // Restart points of the sub-walk that translates a first-stage table, and of its read
  function [ALB_RP_W-1:0] sub_point;
    input [ALB_LEVEL_W-1:0] level;
    begin
      sub_point = ALB_RP_FIRST + {{(ALB_RP_W - ALB_LEVEL_W - 1) {1'b0}}, 3'd4 - level, 1'b0};
    end
  endfunction

  function [ALB_RP_W-1:0] read_point;
    input [ALB_LEVEL_W-1:0] level;
    begin
      read_point = sub_point(level) + 1'b1;
    end
  endfunction

  // Qualify by state
  assign st_free = (wk_state == ST_FREE);
  assign st_check = (wk_state == ST_CHECK);
  assign st_result = (wk_state == ST_RESULT);
  assign st_beat = (wk_state == ST_BEAT);

  // Let a walk leave the beat wait of a poisoned fill for its context lookup
  // Such a fill gives it no beat before the line is read again, and the line buffer drops the
  // walk from its waiters when the restart is applied. A restart at a later point still waits for
  // the data, because the walk goes on from its own state.
  assign beat_poison = st_beat && wait_poison && !wk_redir;

  // Restart only with no answer or fill outstanding; an AtomicCompare is not waited for
  assign quiet = ((wk_state == ST_LOOKUP) || (wk_state == ST_STEP) || (wk_state == ST_RETRY) ||
                  st_check || (wk_state == ST_AMO) || (wk_state == ST_AMO_WAIT) || st_result ||
                  (beat_poison && (wk_rs_point == ALB_RP_CTX))) &&
                 (wk_fill_count == 2'd0) && !fill_pending && !wk_s2lk_pend && !wk_redir;
  assign apply = wk_rs_valid && quiet;
  assign wk_ending = (chk_grant && chk_direct) || (out_grant && wk_send);

  // A REDO waiting to leave takes no further restart, nor does a walk in the cycle that its
  // restart from the context lookup is applied, because a later point would win and keep the
  // old context
  assign rq_accept = !st_free && !wk_ending && !(st_result && wk_send && (wk_kind == KIND_REDO)) &&
                     !(apply && (wk_rs_point == ALB_RP_CTX));
  // Send the walk back to its context lookup, as an INVAL does, for a restart of any kind while
  // dispatch waits for a free walk context, and move a pending restart there too
  // A walk whose own lines are rewritten without end would otherwise hold its walk context
  // from requests that nobody writes. The REDO hands its requests back to dispatch.
  // A walk that waits on a poisoned fill takes such a restart too, since a line rewritten faster
  // than its fill would hold the walk there for good.
  assign rq_promote = starve && wk_rs_valid && !apply && (wk_rs_point != ALB_RP_CTX);
  assign rq_leave = starve && beat_poison && !(wk_rs_valid && (wk_rs_point == ALB_RP_CTX));
  assign rq_lookup = inv_hit ||
                     (starve && (snoop_take || replay || victim || amo_fail || close_redo)) ||
                     rq_promote || rq_leave;
  assign rq_new = rq_accept && (inv_hit || snoop_take || replay || victim || amo_fail ||
                                rq_promote || rq_leave || close_redo);

  // Tell a new restart from the context lookup from each request on its own
  // The context lookup is the lowest point, so the merged point is that point exactly when one
  // of the requests names it, and the late snoop then needs no merge ahead of this. A walk
  // kept at an AtomicCompare's issue is already closed to joins, so its kept point is left out.
  assign rq_ctx = rq_new && (rq_lookup || (wk_rs_valid && !apply && (wk_rs_point == ALB_RP_CTX)) ||
                             (amo_fail && (amo_point == ALB_RP_CTX)) ||
                             (snoop_take && (snoop_eff == ALB_RP_CTX)));

  // Replay a hashed bucket under a second stage from the sub-walk of its page, whose translation
  // the walk no longer holds once it has moved on
  assign hash_read_point = ALB_RP_FIRST + {hash_pos, 1'b1};
  assign snoop_eff = (wk_hashed && nested && (snoop_point != ALB_RP_FINAL) &&
                      (snoop_point >= ALB_RP_FIRST) && snoop_point[0]) ?
                     {snoop_point[ALB_RP_W-1:1], 1'b0} : snoop_point;
  assign amo_point = (wk_s2 && wk_final) ? ALB_RP_FINAL :
                     wk_hashed ? (wk_s2 ? (hash_read_point - 1'b1) : hash_read_point) :
                     wk_s2 ? sub_point(wk_s1_level) : read_point(wk_level);

  // Merge restart requests, earliest point first
  always @(*) begin
    rq_best  = POINT_NONE;
    rq_table = wk_rs_table;
    if (wk_rs_valid && !apply) begin
      rq_best = {1'b0, wk_rs_point};
    end
    if (amo_fail && ({1'b0, amo_point} < rq_best)) begin
      rq_best  = {1'b0, amo_point};
      rq_table = wk_table;
    end
    if (wk_close && ({1'b0, close_point} < rq_best)) begin
      rq_best  = {1'b0, close_point};
      rq_table = close_table;
    end
    if (snoop_take && ({1'b0, snoop_eff} < rq_best)) begin
      rq_best  = {1'b0, snoop_eff};
      rq_table = snoop_table;
    end
    if ((replay || victim) && ({1'b0, ALB_RP_START} < rq_best)) begin
      rq_best = {1'b0, ALB_RP_START};
    end
    if (rq_lookup) begin
      rq_best = {1'b0, ALB_RP_CTX};
    end
  end

  // Compare each new request with the applied point on its own
  // The snoop and the victim arrive late, and a compare of the merged point would follow theirs.
  assign rq_below = (amo_fail && (amo_point < wk_rs_point)) ||
                    (snoop_take && (snoop_eff < wk_rs_point)) ||
                    (wk_close && (close_point < wk_rs_point)) ||
                    ((replay || victim) && (ALB_RP_START < wk_rs_point)) ||
                    (rq_lookup && (ALB_RP_CTX < wk_rs_point));

  // Release record slots at a restart request, again when it is applied, and at the end
  // A walk can still read between the request and the application, and the slots of those reads
  // belong to the pass that the restart abandons.
  assign wk_free_slots = wk_ending || rq_new || apply;
  assign wk_free_point = wk_ending ? ALB_RP_CTX :
                         (apply && !(rq_accept && rq_below)) ? wk_rs_point :
                         rq_best[ALB_RP_W-1:0];

  // Drop a snoop match made before a restart at or before its point
  // The compare reads the slots two cycles after the count it carries, so up to two restarts can
  // come between. Such a restart frees the matched slot and reads the line again after the CR.
  assign rc_age = wk_count - snoop_count;
  assign snoop_fresh = (rc_age == 2'd0) ||
                       ((rc_age == 2'd1) && (snoop_point < rc_last_point)) ||
                       ((rc_age == 2'd2) && (snoop_point < rc_last_point) &&
                        (snoop_point < rc_prev_point));
  assign snoop_match = snoop_hit && snoop_fresh;

  // Keep the walk going instead of replaying it when an AtomicCompare names it
  // The walk then holds memory's values from before the update, so it may end only if it reads
  // nothing more. A walk that reads again is restarted at its end, at the earliest point where
  // it took the line, as is any other restart of it. A walk that waits for the line at its
  // current point has taken nothing from it yet, and the one answer that it waits for is
  // either value.
  assign close_ok = !wk_rs_valid && !st_free && !wk_s2lk_pend && !wk_redir &&
                    (!(st_beat || (wk_state == ST_LB_WAIT)) || (snoop_eff == amo_point));
  assign close_now = snoop_match && snoop_amo && close_ok;
  assign snoop_take = snoop_match && !(snoop_amo && close_ok);

  // Decode the pending restart point into a level, or a hashed bucket, and a read or a sub-walk
  assign rs_step = wk_rs_point - ALB_RP_FIRST;
  assign rs_bucket = wk_hashed && (wk_rs_point >= ALB_RP_FIRST) && (wk_rs_point != ALB_RP_FINAL);
  assign rs_read = rs_step[0];
  assign rs_level = 3'd4 - rs_step[ALB_LEVEL_W:1];
  assign wk_hrestore = apply && rs_bucket;
  assign wk_hrestore_pos = rs_step[ALB_HPOS_W:1];
  assign restart_any = apply && (wk_rs_point != ALB_RP_CTX) && (wk_rs_point != ALB_RP_START);
  assign rs_gpa = rs_level_gpa;

  // Read the restart level by constant indexes, level 4 for any code past it, so that no read
  // leaves the arrays
  always @(*) begin
    case (rs_level)
      3'd0: begin
        rs_level_gpa = lv_gpa[0];
        rs_level_perm2 = lv_perm2[0];
      end
      3'd1: begin
        rs_level_gpa = lv_gpa[1];
        rs_level_perm2 = lv_perm2[1];
      end
      3'd2: begin
        rs_level_gpa = lv_gpa[2];
        rs_level_perm2 = lv_perm2[2];
      end
      3'd3: begin
        rs_level_gpa = lv_gpa[3];
        rs_level_perm2 = lv_perm2[3];
      end
      default: begin
        rs_level_gpa = lv_gpa[4];
        rs_level_perm2 = lv_perm2[4];
      end
    endcase
  end

  // Count restarts and the end, keeping the points of the last two
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_count <= {ALB_RC_W{1'b0}};
      rc_last_point <= ALB_RP_CTX;
      rc_prev_point <= ALB_RP_CTX;
    end else if (wk_free_slots) begin
      wk_count <= wk_count + 1'b1;
      rc_last_point <= wk_free_point;
      rc_prev_point <= rc_last_point;
    end
  end

  // Pending restart and the tables kept for it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_rs_valid <= 1'b0;
      wk_rs_point <= ALB_RP_CTX;
      wk_rs_table <= {ALB_PPN_W{1'b0}};
    end else if (start_valid) begin
      wk_rs_valid <= start_inv;
      wk_rs_point <= ALB_RP_CTX;
    end else begin
      wk_rs_valid <= rq_accept && (rq_new || (wk_rs_valid && !apply));
      wk_rs_point <= rq_best[ALB_RP_W-1:0];
      wk_rs_table <= rq_table;
    end
  end

  // Hold the close until the walk ends or a restart takes its point, and note any read since
  // other than the one answer awaited at the close
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_close    <= 1'b0;
      close_line  <= 1'b0;
      close_dirty <= 1'b0;
      close_point <= ALB_RP_CTX;
      close_table <= {ALB_PPN_W{1'b0}};
    end else if (start_valid || wk_ending || rq_new) begin
      wk_close    <= 1'b0;
      close_line  <= 1'b0;
      close_dirty <= 1'b0;
    end else begin
      if (close_now) begin
        wk_close <= 1'b1;
        if (!wk_close || (snoop_eff < close_point)) begin
          close_point <= snoop_eff;
          close_table <= snoop_table;
        end
      end
      if (close_now && !wk_close) begin
        close_line  <= (st_beat || (wk_state == ST_LB_WAIT)) && !close_arrive;
        close_dirty <= close_read || close_seen;
      end else if (wk_close) begin
        if (close_arrive) begin
          close_line <= 1'b0;
        end
        if (close_read || (close_arrive && !close_line)) begin
          close_dirty <= 1'b1;
        end
      end
    end
  end

  // Note a read or an answer one cycle back, since the record names a walk two cycles after the
  // issue and a read in the cycle between may already return a line written after the update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_seen <= 1'b0;
    end else begin
      close_seen <= close_read || close_arrive;
    end
  end

  // Restart a walk that has read since its close before it checks, updates or answers
  // A REDO answer hands its requests back, so it leaves as it is.
  assign close_hold = wk_close && close_dirty;
  assign close_redo = close_hold && (st_check || (wk_state == ST_AMO) ||
                                     (st_result && !(wk_send && (wk_kind == KIND_REDO))));

  // Keep the second-stage leaf bits of the current first-stage table page
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_tbl_perm2 <= {ALB_PERM_W{1'b0}};
    end else if (restart_any && rs_read && !rs_bucket && (wk_rs_point != ALB_RP_FINAL)) begin
      wk_tbl_perm2 <= rs_level_perm2;
    end else if (redirect && lk_gt) begin
      wk_tbl_perm2 <= lk_perm;
    end else if (chk_grant && chk_resume) begin
      wk_tbl_perm2 <= chk_perm;
    end else if (ev_amo_done && wk_s2 && !wk_final) begin
      wk_tbl_perm2 <= wk_upd_perm;
    end
  end

  // Keep the table GPA and the second-stage leaf bits of each first-stage level for a replay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lv = 0; lv < LEVEL_N; lv = lv + 1) begin
        lv_gpa[lv]   <= {ALB_PA_W{1'b0}};
        lv_perm2[lv] <= {ALB_PERM_W{1'b0}};
      end
    end else begin
      if (ev_lookup && nested) begin
        lv_gpa[lk_start_level] <= lk_table_gpa;
      end else if (chk_grant && !chk_direct && !chk_rewalk && chk_sub && chk_next) begin
        lv_gpa[chk_next_level] <= chk_gpa[ALB_PA_W-1:0];
      end
      if (redirect && lk_gt) begin
        lv_perm2[wk_s1_level] <= lk_perm;
      end else if (chk_grant && chk_resume) begin
        lv_perm2[wk_s1_level] <= chk_perm;
      end else if (ev_amo_done && wk_s2 && !wk_final) begin
        lv_perm2[wk_s1_level] <= wk_upd_perm;
      end
    end
  end

endmodule
