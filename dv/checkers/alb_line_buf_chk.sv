// Table-line buffer checker

module alb_line_buf_chk #(
    parameter int WALK_N     = 16,
    parameter int WALK_W     = 4,
    parameter int LB_N       = 32,
    parameter int LB_W       = 5,
    parameter int LINE_W     = 50,
    parameter int PA_W       = 56,
    parameter int LINE_SHIFT = 6,
    parameter int TAG_W      = 5,
    parameter int BEATS      = 4
) (
    input logic clk,
    input logic rst_n,
    input logic we_lb_req_valid,
    input logic [WALK_W-1:0] we_lb_req_walk,
    input logic we_lb_req_keep,
    input logic lb_we_rsp_valid,
    input logic [WALK_W-1:0] lb_we_rsp_walk,
    input logic [1:0] lb_we_rsp_status,
    input logic lb_we_beat_valid,
    input logic [WALK_N-1:0] lb_we_beat_walks,
    input logic lb_ax_rd_valid,
    input logic ax_lb_rd_ready,
    input logic lb_r_valid_s0,
    input logic [LB_W-1:0] lb_r_line_s0,
    input logic lb_r_last_s0,
    input logic lb_r_err_s0,
    input logic [LB_N-1:0] lb_valid,
    input logic [LB_N-1:0] lb_fill,
    input logic lb_new_valid,
    input logic [LB_N-1:0] lb_new_oh,
    input logic [LB_N-1:0] lb_fill_q,
    input logic lb_retry_s1,
    input logic lb_r_full,
    input logic [WALK_N-1:0] lb_wait_v,
    input logic [LB_W-1:0] lb_wait_line[WALK_N],
    input logic [LB_N-1:0] lb_inv_apply,
    input logic [LINE_W-1:0] lb_tag[LB_N],
    input logic [WALK_N-1:0] lb_dlv_pend,
    input logic [LB_N-1:0] lb_dlv_pin,
    input logic lb_dlv_s1,
    input logic lb_valid_s1,
    input logic lb_req_s1,
    input logic lb_again,
    input logic lb_dlv_now_s1,
    input logic [1:0] lb_status_s1,
    input logic lb_we_line_valid,
    input logic [WALK_W-1:0] lb_we_line_walk,
    input logic lb_r_poison,
    input logic [PA_W-1:0] lb_ax_rd_addr,
    input logic [TAG_W-1:0] lb_ax_rd_tag,
    input logic ax_lb_inv_valid,
    input logic [LINE_W-1:0] ax_lb_inv_line,
    input logic sn_lb_inv_valid,
    input logic [LINE_W-1:0] sn_lb_inv_line,
    input logic cq_inv_all,
    input logic [WALK_N-1:0] we_lb_leave,
    input logic [WALK_N-1:0] lb_we_wait_poison,
    input logic [WALK_N-1:0] lb_we_take_s0,
    input logic [WALK_N-1:0] lb_req_walk_oh_s0,
    input logic [WALK_N-1:0] lb_dlv_pend_q,
    input logic [LB_W-1:0] lb_wait_at[WALK_N],
    input logic [(1<<TAG_W)-1:0] lb_r_sel_s0
);

  localparam int WAIT_LIMIT = 20000;

  // Line allocated for the previous cycle's request, applied in this cycle
  logic [LB_N-1:0] lb_alloc_oh;

  assign lb_alloc_oh = lb_new_valid ? lb_new_oh : '0;

  // Answer exactly two cycles after each request that is kept, and drop the others whole
  property p_answer_delay;
    @(posedge clk) disable iff (!rst_n) we_lb_req_valid ##1 we_lb_req_keep |=> lb_we_rsp_valid;
  endproperty
  a_answer_delay :
  assert property (p_answer_delay)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  property p_answer_walk;
    @(posedge clk) disable iff (!rst_n) we_lb_req_valid ##1 we_lb_req_keep |=> (lb_we_rsp_walk == $past(
        we_lb_req_walk, 2
    ));
  endproperty
  a_answer_walk :
  assert property (p_answer_walk)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  property p_no_stray_answer;
    @(posedge clk) disable iff (!rst_n) lb_we_rsp_valid |-> $past(
        we_lb_req_valid, 2
    ) && $past(
        we_lb_req_keep
    );
  endproperty
  a_no_stray_answer :
  assert property (p_no_stray_answer)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_req_s1 && !we_lb_req_keep |-> !lb_valid_s1 && !lb_new_valid && !lb_again)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) lb_req_s1 && !we_lb_req_keep);

  // Never evict a filling line
  a_no_evict_fill :
  assert property (@(posedge clk) disable iff (!rst_n) (lb_alloc_oh & lb_fill_q) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Allocate only when asked, and only one line
  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lb_alloc_oh))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A line is never valid and filling at once
  a_valid_fill :
  assert property (@(posedge clk) disable iff (!rst_n) (lb_valid & lb_fill) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // RETRY only when every line is filling or holds a queued bucket delivery
  a_retry_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_retry_s1 |-> (&$past(lb_fill | lb_dlv_pin)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A line becomes valid only after a clean burst of a whole line
  int burst_beats[LB_N];
  bit burst_bad  [LB_N];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LB_N; i++) begin
        burst_beats[i] <= 0;
        burst_bad[i]   <= 1'b0;
      end
    end else begin
      for (int i = 0; i < LB_N; i++) begin
        if (lb_alloc_oh[i]) begin
          burst_beats[i] <= 0;
          burst_bad[i]   <= 1'b0;
        end else if (lb_r_valid_s0 && (lb_r_line_s0 == i)) begin
          burst_beats[i] <= lb_r_last_s0 ? 0 : burst_beats[i] + 1;
          burst_bad[i]   <= lb_r_last_s0 ? 1'b0 : (burst_bad[i] || lb_r_err_s0);
          if (lb_r_last_s0) begin
            a_burst_len :
            assert (burst_beats[i] == BEATS - 1)
            else begin
              alb_chk_pkg::note_failure();
              $error("line %0d burst ended after %0d beats", i, burst_beats[i] + 1);
            end
          end
        end
        if (lb_r_full && (lb_r_line_s0 == i)) begin
          a_full_clean :
          assert (!burst_bad[i] && !lb_r_err_s0 && (burst_beats[i] == BEATS - 1))
          else begin
            alb_chk_pkg::note_failure();
            $error("line %0d made valid from a bad burst", i);
          end
        end
      end
    end
  end

  // Beats arrive only for filling lines
  a_beat_fill :
  assert property (@(posedge clk) disable iff (!rst_n) lb_r_valid_s0 |-> lb_fill[lb_r_line_s0])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // One fill per line: no two present lines share a tag. A valid line whose invalidation is
  // being applied is gone already for lookups.
  logic [LB_N-1:0] present;

  assign present = (lb_valid & ~lb_inv_apply) | lb_fill;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < LB_N; i++) begin
        for (int j = i + 1; j < LB_N; j++) begin
          a_one_copy :
          assert (!(present[i] && present[j] && (lb_tag[i] == lb_tag[j])))
          else begin
            alb_chk_pkg::note_failure();
            $error("lines %0d and %0d hold the same tag", i, j);
          end
        end
      end
    end
  end

  // One read per line at the memory port: a line is read only while no read of it is in
  // flight, and a tag is reused only after the last beat of its read
  logic rd_issue;
  logic [LINE_W-1:0] rd_issue_line;
  logic [LB_N-1:0] rd_open;
  logic [LINE_W-1:0] rd_line[LB_N];
  logic [LB_N-1:0] rd_poison;
  logic rd_dup;

  assign rd_issue = lb_ax_rd_valid && ax_lb_rd_ready;
  assign rd_issue_line = lb_ax_rd_addr[PA_W-1:LINE_SHIFT];

  always_comb begin
    rd_dup = 1'b0;
    for (int t = 0; t < LB_N; t++) begin
      if (rd_open[t] && rd_line[t] == rd_issue_line) rd_dup = 1'b1;
    end
  end

  // Poison a read in flight from an invalidation of its line in or after its issue cycle, or
  // from an error beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open <= '0;
      rd_poison <= '0;
    end else begin
      for (int t = 0; t < LB_N; t++) begin
        logic [LINE_W-1:0] line;
        logic inv;
        line = (rd_issue && lb_ax_rd_tag == t) ? rd_issue_line : rd_line[t];
        inv = cq_inv_all || (ax_lb_inv_valid && ax_lb_inv_line == line) ||
            (sn_lb_inv_valid && sn_lb_inv_line == line);
        if (rd_issue && lb_ax_rd_tag == t) begin
          rd_open[t] <= 1'b1;
          rd_line[t] <= rd_issue_line;
          rd_poison[t] <= inv;
        end else if (lb_r_valid_s0 && lb_r_last_s0 && lb_r_line_s0 == t) begin
          rd_open[t] <= 1'b0;
          rd_poison[t] <= 1'b0;
        end else if (rd_open[t]) begin
          rd_poison[t] <= rd_poison[t] || inv || (lb_r_valid_s0 && lb_r_line_s0 == t && lb_r_err_s0);
        end
      end
    end
  end

  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !rd_dup)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !rd_open[lb_ax_rd_tag])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Deliver no beat of a read after its poison; the walks of a beat are registered beside its data
  a_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_r_valid_s0 && rd_poison[lb_r_line_s0] |=> !lb_we_beat_valid && lb_we_beat_walks == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Every waiter is delivered or errored within a bound of the last read of its line that no
  // invalidation poisoned. A line rewritten faster than its fill keeps its waiters without end,
  // which the specification allows for walks whose own lines are rewritten.
  int wait_age[WALK_N];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WALK_N; w++) wait_age[w] <= 0;
    end else begin
      for (int w = 0; w < WALK_N; w++) begin
        wait_age[w] <= (lb_wait_v[w] && !rd_poison[lb_wait_line[w]]) ? wait_age[w] + 1 : 0;
        a_wait_bound :
        assert (wait_age[w] < WAIT_LIMIT)
        else begin
          alb_chk_pkg::note_failure();
          $error("walk %0d waits longer than %0d cycles", w, WAIT_LIMIT);
        end
      end
    end
  end

  // Read requests hold until taken
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ax_rd_valid && !ax_lb_rd_ready) |=> lb_ax_rd_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A walk either waits for beats or for a line delivery, and a delivery never shares the banks
  // with a hit
  a_dlv_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (lb_dlv_pend & lb_wait_v) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_dlv_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_dlv_s1 |-> !(lb_valid_s1 && (lb_status_s1 == 2'd0)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  // The registered pin of the queued deliveries names exactly the lines of the walks that wait
  // for a delivery
  logic [LB_N-1:0] dlv_pin_ref;
  always_comb begin
    dlv_pin_ref = '0;
    for (int w = 0; w < WALK_N; w++) begin
      if (lb_dlv_pend[w]) dlv_pin_ref[lb_wait_at[w]] = 1'b1;
    end
  end
  a_dlv_pin :
  assert property (@(posedge clk) disable iff (!rst_n) lb_dlv_pin == dlv_pin_ref)
  else begin
    alb_chk_pkg::note_failure();
    $error("delivery pin %h, queued lines %h", $sampled(lb_dlv_pin), $sampled(dlv_pin_ref));
  end

  logic [WALK_N-1:0] dlv_pend_q1;
  logic [WALK_N-1:0] dlv_pend_q2;
  always_ff @(posedge clk) begin
    dlv_pend_q1 <= lb_dlv_pend;
    dlv_pend_q2 <= dlv_pend_q1;
  end
  a_line_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_we_line_valid |-> dlv_pend_q2[lb_we_line_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A walk that left its wait takes no beat or line until it asks again
  logic [WALK_N-1:0] left_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) left_q <= '0;
    else left_q <= (left_q | we_lb_leave) & ~lb_req_walk_oh_s0;
  end
  a_left_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (left_q & (lb_wait_v | lb_dlv_pend_q)) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_left_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((left_q & lb_we_take_s0) == '0) && (!lb_we_beat_valid || ((left_q & lb_we_beat_walks) == '0)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_left_no_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_we_line_valid |-> !left_q[lb_we_line_walk])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Flag only a walk that waited on its line
  a_poison_flag :
  assert property (@(posedge clk) disable iff (!rst_n) (lb_we_wait_poison & ~$past(lb_wait_v)) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Select at most one read ID for the beat at the port, which the per-ID flags of the end of a
  // burst and of the line deliveries rely on
  a_one_id :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lb_r_sel_s0))
  else begin
    alb_chk_pkg::note_failure();
    $error("read IDs %b selected at once", lb_r_sel_s0);
  end

  // Record what happened
  c_leave :
  cover property (@(posedge clk) disable iff (!rst_n) (we_lb_leave & lb_wait_v & lb_we_wait_poison) != '0);
  c_leave_take :
  cover property (@(posedge clk) disable iff (!rst_n) (we_lb_leave & lb_we_take_s0) != '0);
  c_line :
  cover property (@(posedge clk) disable iff (!rst_n) lb_we_line_valid);
  c_again :
  cover property (@(posedge clk) disable iff (!rst_n) lb_again);
  c_line_now :
  cover property (@(posedge clk) disable iff (!rst_n) lb_valid_s1 && lb_dlv_now_s1);
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) lb_we_rsp_valid && (lb_we_rsp_status == 2'd2));
  c_poisoned_fill :
  cover property (@(posedge clk) disable iff (!rst_n) lb_r_valid_s0 && lb_r_poison);
  c_beat_many :
  cover property (@(posedge clk) disable iff (!rst_n) lb_we_beat_valid && !$onehot(
      lb_we_beat_walks
  ));

endmodule
