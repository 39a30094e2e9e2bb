// Line-buffer beat checker

module alb_lb_beat_chk #(
    parameter int WALK_N = 16,
    parameter int LB_N   = 32,
    parameter int LB_W   = 5,
    parameter int LINE_W = 50,
    parameter int TAG_W  = 5
) (
    input logic clk,
    input logic rst_n,
    input logic m_axi_rvalid,
    input logic [TAG_W-1:0] m_axi_rid,
    input logic lb_r_valid_s0,
    input logic [LB_W-1:0] lb_r_line_s0,
    input logic lb_r_last_s0,
    input logic lb_r_good,
    input logic lb_r_bad,
    input logic lb_r_full,
    input logic [WALK_N-1:0] lb_take_s0,
    input logic [WALK_N-1:0] lb_beat_walks,
    input logic [WALK_N-1:0] lb_we_beat_walks,
    input logic lb_late_s0,
    input logic [WALK_N-1:0] lb_req_walk_oh_s0,
    input logic [WALK_N-1:0] we_lb_leave,
    input logic lb_conv_s1,
    input logic [WALK_N-1:0] lb_wait_v,
    input logic [LB_W-1:0] lb_wait_line[WALK_N],
    input logic [WALK_N-1:0] lb_wait_bucket,
    input logic [WALK_N-1:0] lb_dlv_new,
    input logic lb_dlv_now_s0,
    input logic [LB_N-1:0] lb_inv_hit,
    input logic [LB_N-1:0] lb_inv_hit_q,
    input logic [LB_N-1:0] lb_inv_keep_q,
    input logic [LB_N-1:0] lb_inv_apply,
    input logic [LB_N-1:0] lb_poison,
    input logic ax_lb_inv_valid,
    input logic sn_lb_inv_valid,
    input logic cq_inv_all,
    input logic we_lb_req_valid,
    input logic [LINE_W-1:0] lb_req_line_s0,
    input logic lb_new_valid,
    input logic [LINE_W-1:0] lb_new_line,
    input logic lb_match_fill_s0
);

  // Every walk that takes a beat waits on its line
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < WALK_N; w++) begin
        if (lb_take_s0[w]) begin
          a_take_waiter :
          assert (lb_wait_v[w] && (lb_wait_line[w] == lb_r_line_s0))
          else begin
            alb_chk_pkg::note_failure();
            $error("walk %0d takes a beat of line %0d without waiting on it", w, lb_r_line_s0);
          end
        end
      end
    end
  end

  // The walks of a beat reach the walk engine in the next cycle, beside the beat's data, less a
  // walk that left its wait by a request or a leave in the beat's cycle
  a_walks_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_we_beat_walks == ($past(lb_beat_walks) & ~$past(lb_req_walk_oh_s0) & ~$past(we_lb_leave)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A beat whose line an invalidation hit in an earlier cycle is taken by no walk and ends no
  // line as valid
  a_poison_earlier :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_r_valid_s0 && ((lb_inv_hit_q[lb_r_line_s0] && !lb_inv_keep_q[lb_r_line_s0]) ||
                        lb_poison[lb_r_line_s0])
      |-> !lb_r_good && !lb_r_bad && !lb_r_full && (lb_beat_walks == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // An invalidation in the cycle of a beat still lets the beat reach its waiters, which the
  // record of consumed lines replays, but a last beat then leaves its line not valid
  a_poison_s0_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_r_valid_s0 && lb_r_last_s0 && lb_inv_hit[lb_r_line_s0] |-> !lb_r_full)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // A probe of the line allocated in the same cycle attaches to it, so no line is allocated twice
  a_probe_new_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      we_lb_req_valid && lb_new_valid && (lb_req_line_s0 == lb_new_line) |-> lb_match_fill_s0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Record what happened
  logic r_valid_q;
  logic [TAG_W-1:0] r_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_id_q <= '0;
    end else begin
      r_valid_q <= lb_r_valid_s0;
      r_id_q <= m_axi_rid;
    end
  end

  c_attach_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) lb_late_s0);
  c_attach_s1 :
  cover property (@(posedge clk) disable iff (!rst_n) lb_conv_s1);
  c_two_walks :
  cover property (@(posedge clk) disable iff (!rst_n) lb_r_good && !$onehot0(lb_take_s0));
  c_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n) lb_r_bad && (lb_take_s0 != '0));
  c_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_r_valid_s0 && r_valid_q && (m_axi_rid != r_id_q));
  c_bucket_last :
  cover property (@(posedge clk) disable iff (!rst_n) lb_r_full && ((lb_dlv_new & lb_wait_bucket) != '0));
  c_bucket_now :
  cover property (@(posedge clk) disable iff (!rst_n) lb_dlv_now_s0);
  c_poison_s0_snoop :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_r_good && sn_lb_inv_valid && lb_inv_hit[lb_r_line_s0] && (lb_beat_walks != '0));
  c_poison_s0_amo :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_r_good && ax_lb_inv_valid && lb_inv_hit[lb_r_line_s0] && (lb_beat_walks != '0));
  c_poison_s0_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_r_good && lb_r_last_s0 && lb_inv_hit[lb_r_line_s0]);
  c_poison_s0_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_r_good && cq_inv_all && (lb_beat_walks != '0));
  c_probe_new_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      we_lb_req_valid && lb_new_valid && (lb_req_line_s0 == lb_new_line));

endmodule
