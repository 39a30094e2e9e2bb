// Memory master checker

module alb_axi_master_chk #(
    parameter int ID_W = 6,
    parameter int ADDR_W = 56,
    parameter int DATA_W = 128,
    parameter int STRB_W = 16,
    parameter int LINE_W = 50,
    parameter int LINE_SHIFT = 6,
    parameter int WALK_N = 16,
    parameter int WALK_W = 4,
    parameter int RD_IDS = 32,
    parameter int WALK_IDS = 28,
    parameter int WR_ID = 32,
    parameter int WIN_N = 4,
    parameter int PLAIN_N = 16
) (
    input logic clk,
    input logic rst_n,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic m_axi_rlast,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [5:0] m_axi_awatop,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [DATA_W-1:0] m_axi_wdata,
    input logic [STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic lb_ax_rd_valid,
    input logic ax_lb_rd_ready,
    input logic [ADDR_W-1:0] lb_ax_rd_addr,
    input logic cc_ax_rd_valid,
    input logic ax_cc_rd_ready,
    input logic [ADDR_W-1:0] cc_ax_rd_addr,
    input logic cq_ax_rd_valid,
    input logic ax_cq_rd_ready,
    input logic [ADDR_W-1:0] cq_ax_rd_addr,
    input logic ax_lb_r_valid,
    input logic ax_lb_r_last,
    input logic we_ax_amo_valid,
    input logic [$clog2(RD_IDS):0] ax_walk_ids,
    input logic [RD_IDS-1:0] ax_id_busy,
    input logic ax_we_amo_ready,
    input logic [WALK_W-1:0] we_ax_amo_walk,
    input logic [ADDR_W-1:0] we_ax_amo_addr,
    input logic ax_we_amo_done,
    input logic [WALK_W-1:0] ax_we_amo_done_walk,
    input logic ax_lb_inv_valid,
    input logic [LINE_W-1:0] ax_lb_inv_line,
    input logic sn_ax_ac_inv,
    input logic [WIN_N-1:0] sn_ax_win_valid,
    input logic [WIN_N*LINE_W-1:0] sn_ax_win_line,
    input logic cq_ax_wr_valid,
    input logic ax_cq_wr_ready,
    input logic ax_cq_wr_done,
    input logic ax_cq_wr_err,
    input logic fq_ax_wr_valid,
    input logic ax_fq_wr_ready,
    input logic ax_fq_wr_done,
    input logic ax_fq_wr_err,
    input logic ax_lb_r_err,
    input logic ax_cc_r_valid,
    input logic ax_cc_r_err,
    input logic ax_cq_r_valid,
    input logic ax_cq_r_err,
    input logic ax_we_amo_done_err
);

  // Hold AXI payloads until the handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_arvalid && !m_axi_arready) |=>
      (m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awatop}
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Keep rready and bready high from the first cycle after reset
  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (m_axi_rready && m_axi_bready))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Keep rready and bready low in reset
  a_rready_reset :
  assert property (@(posedge clk) (!rst_n && !$isunknown({m_axi_rready, m_axi_bready})) |->
      (!m_axi_rready && !m_axi_bready))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Line reads are four 16-byte beats
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_arlen == 8'd3) && (m_axi_arsize == 3'd4) && (m_axi_arid < RD_IDS))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Track IDs in use
  bit rd_out[RD_IDS];
  bit amo_r_out[RD_IDS];
  bit amo_b_out[RD_IDS];
  int rd_beats[RD_IDS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RD_IDS; i++) begin
        rd_out[i] <= 1'b0;
        amo_r_out[i] <= 1'b0;
        amo_b_out[i] <= 1'b0;
        rd_beats[i] <= 0;
      end
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        a_ar_id_free :
        assert (!rd_out[m_axi_arid] && !amo_r_out[m_axi_arid] && !amo_b_out[m_axi_arid])
        else begin
          alb_chk_pkg::note_failure();
          $error("read ID %0d issued while in use", m_axi_arid);
        end
        rd_out[m_axi_arid]   <= 1'b1;
        rd_beats[m_axi_arid] <= 0;
      end
      if (m_axi_awvalid && m_axi_awready && (m_axi_awid != WR_ID)) begin
        a_aw_id_free :
        assert ((m_axi_awid < RD_IDS) && !rd_out[m_axi_awid] && !amo_r_out[m_axi_awid] &&
                !amo_b_out[m_axi_awid])
        else begin
          alb_chk_pkg::note_failure();
          $error("AtomicCompare ID %0d issued while in use", m_axi_awid);
        end
        amo_r_out[m_axi_awid] <= 1'b1;
        amo_b_out[m_axi_awid] <= 1'b1;
      end
      if (m_axi_rvalid) begin
        a_r_known :
        assert ((m_axi_rid < RD_IDS) && (rd_out[m_axi_rid] || amo_r_out[m_axi_rid]))
        else begin
          alb_chk_pkg::note_failure();
          $error("R beat for ID %0d not outstanding", m_axi_rid);
        end
        if (rd_out[m_axi_rid]) begin
          a_r_four :
          assert (m_axi_rlast == (rd_beats[m_axi_rid] == 3))
          else begin
            alb_chk_pkg::note_failure();
            $error("read ID %0d: last on beat %0d", m_axi_rid, rd_beats[m_axi_rid] + 1);
          end
          rd_beats[m_axi_rid] <= rd_beats[m_axi_rid] + 1;
          if (m_axi_rlast) rd_out[m_axi_rid] <= 1'b0;
        end else if (amo_r_out[m_axi_rid]) begin
          a_r_amo_last :
          assert (m_axi_rlast)
          else begin
            alb_chk_pkg::note_failure();
            $error("AtomicCompare ID %0d: R without last", m_axi_rid);
          end
          amo_r_out[m_axi_rid] <= 1'b0;
        end
      end
      if (m_axi_bvalid && (m_axi_bid != WR_ID)) begin
        a_b_known :
        assert ((m_axi_bid < RD_IDS) && amo_b_out[m_axi_bid])
        else begin
          alb_chk_pkg::note_failure();
          $error("B for ID %0d not outstanding", m_axi_bid);
        end
        if (m_axi_bid < RD_IDS) amo_b_out[m_axi_bid] <= 1'b0;
      end
    end
  end

  // Count IDs held by the line buffer and AtomicCompares
  int walk_ids;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ids <= 0;
    end else begin
      walk_ids <= walk_ids + int'(lb_ax_rd_valid && ax_lb_rd_ready) +
          int'(we_ax_amo_valid && ax_we_amo_ready) - int'(ax_lb_r_valid && ax_lb_r_last) -
          int'(ax_we_amo_done);
      a_walk_ids :
      assert (walk_ids <= WALK_IDS)
      else begin
        alb_chk_pkg::note_failure();
        $error("%0d line-buffer and AtomicCompare IDs held", walk_ids);
      end
    end
  end

  // Leave the last free ID and the last walk ID to an AtomicCompare that waits, so that reads
  // never hold it off
  a_amo_walk_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (we_ax_amo_valid && lb_ax_rd_valid && ax_lb_rd_ready) |-> (int'(ax_walk_ids) + 1 < WALK_IDS))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_amo_free_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      (we_ax_amo_valid && ((lb_ax_rd_valid && ax_lb_rd_ready) || (cc_ax_rd_valid && ax_cc_rd_ready) ||
                           (cq_ax_rd_valid && ax_cq_rd_ready))) |-> ($countones(~ax_id_busy) >= 2))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Invalidate the line of every AtomicCompare in the cycle after its issue, and only then
  logic amo_issue_q;
  logic [LINE_W-1:0] amo_issue_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amo_issue_q <= 1'b0;
      amo_issue_line_q <= '0;
    end else begin
      a_issue_inv :
      assert (ax_lb_inv_valid == amo_issue_q && (!amo_issue_q || (ax_lb_inv_line == amo_issue_line_q)))
      else begin
        alb_chk_pkg::note_failure();
        $error("line invalidation does not follow the AtomicCompare issued");
      end
      amo_issue_q <= we_ax_amo_valid && ax_we_amo_ready;
      amo_issue_line_q <= we_ax_amo_addr[ADDR_W-1:LINE_SHIFT];
    end
  end

  // Issue no AtomicCompare in the cycle of an invalidating snoop's AC handshake
  a_amo_not_at_ac :
  assert property (@(posedge clk) disable iff (!rst_n) sn_ax_ac_inv |-> !ax_we_amo_ready)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Track AtomicCompares from acceptance to completion
  bit amo_busy[WALK_N];
  logic [LINE_W-1:0] amo_line[WALK_N];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WALK_N; i++) begin
        amo_busy[i] <= 1'b0;
        amo_line[i] <= '0;
      end
    end else begin
      if (ax_we_amo_done) begin
        a_done_busy :
        assert (amo_busy[ax_we_amo_done_walk])
        else begin
          alb_chk_pkg::note_failure();
          $error("AtomicCompare done for idle walk %0d", ax_we_amo_done_walk);
        end
        amo_busy[ax_we_amo_done_walk] <= 1'b0;
      end
      if (we_ax_amo_valid && ax_we_amo_ready) begin
        a_amo_one :
        assert (!amo_busy[we_ax_amo_walk])
        else begin
          alb_chk_pkg::note_failure();
          $error("second AtomicCompare issued for walk %0d", we_ax_amo_walk);
        end
        amo_busy[we_ax_amo_walk] <= 1'b1;
        amo_line[we_ax_amo_walk] <= we_ax_amo_addr[ADDR_W-1:LINE_SHIFT];
      end
    end
  end

  // Issue no read to a held line
  function automatic bit held(input logic [LINE_W-1:0] line);
    bit h;
    h = 1'b0;
    for (int i = 0; i < WALK_N; i++) begin
      if (amo_busy[i] && !(ax_we_amo_done && (ax_we_amo_done_walk == i)) && (amo_line[i] == line))
        h = 1'b1;
    end
    for (int i = 0; i < WIN_N; i++) begin
      if (sn_ax_win_valid[i] && (sn_ax_win_line[i*LINE_W+:LINE_W] == line)) h = 1'b1;
    end
    return h;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      a_lb_not_held :
      assert (!(lb_ax_rd_valid && ax_lb_rd_ready && held(lb_ax_rd_addr[ADDR_W-1:LINE_SHIFT])))
      else begin
        alb_chk_pkg::note_failure();
        $error("line-buffer read issued to a held line");
      end
      a_cc_not_held :
      assert (!(cc_ax_rd_valid && ax_cc_rd_ready && held(cc_ax_rd_addr[ADDR_W-1:LINE_SHIFT])))
      else begin
        alb_chk_pkg::note_failure();
        $error("context read issued to a held line");
      end
      a_cq_not_held :
      assert (!(cq_ax_rd_valid && ax_cq_rd_ready && held(cq_ax_rd_addr[ADDR_W-1:LINE_SHIFT])))
      else begin
        alb_chk_pkg::note_failure();
        $error("command read issued to a held line");
      end
    end
  end

  // Record the port of each plain write in issue order
  localparam int PLAIN_RING = 2 * (PLAIN_N + 1);

  bit plain_fq[PLAIN_RING];
  int plain_taken;
  int plain_answered;
  int plain_cq_out;
  int plain_fq_out;
  int plain_aw;
  bit b_plain_q;
  bit b_fq_q;
  bit b_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_taken <= 0;
      plain_answered <= 0;
      plain_cq_out <= 0;
      plain_fq_out <= 0;
      plain_aw <= 0;
      b_plain_q <= 1'b0;
      b_fq_q <= 1'b0;
      b_err_q <= 1'b0;
    end else begin
      if (cq_ax_wr_valid && ax_cq_wr_ready) begin
        a_plain_one_port :
        assert (!(fq_ax_wr_valid && ax_fq_wr_ready))
        else begin
          alb_chk_pkg::note_failure();
          $error("plain writes taken from both ports in one cycle");
        end
        plain_fq[plain_taken%PLAIN_RING] <= 1'b0;
      end
      if (fq_ax_wr_valid && ax_fq_wr_ready) plain_fq[plain_taken%PLAIN_RING] <= 1'b1;
      plain_taken <= plain_taken + int'((cq_ax_wr_valid && ax_cq_wr_ready) ||
                                        (fq_ax_wr_valid && ax_fq_wr_ready));
      plain_aw <= plain_aw + int'(m_axi_awvalid && m_axi_awready && (m_axi_awid == WR_ID));

      // Pass each plain B to the port of the oldest unanswered plain write
      b_plain_q <= 1'b0;
      if (m_axi_bvalid && m_axi_bready && (m_axi_bid == WR_ID)) begin
        a_plain_b_owed :
        assert (plain_answered < plain_aw)
        else begin
          alb_chk_pkg::note_failure();
          $error("plain B with no plain write outstanding");
        end
        b_plain_q <= 1'b1;
        b_fq_q <= plain_fq[plain_answered%PLAIN_RING];
        b_err_q <= m_axi_bresp[1];
        plain_answered <= plain_answered + 1;
      end
      // Keep the fault records to PLAIN_N and the SYNC write to a slot of its own
      plain_cq_out <= plain_cq_out + int'(cq_ax_wr_valid && ax_cq_wr_ready) -
          int'(m_axi_bvalid && m_axi_bready && (m_axi_bid == WR_ID) && !plain_fq[plain_answered%PLAIN_RING]);
      plain_fq_out <= plain_fq_out + int'(fq_ax_wr_valid && ax_fq_wr_ready) -
          int'(m_axi_bvalid && m_axi_bready && (m_axi_bid == WR_ID) && plain_fq[plain_answered%PLAIN_RING]);
      a_plain_out :
      assert (plain_fq_out <= PLAIN_N && plain_cq_out <= 1)
      else begin
        alb_chk_pkg::note_failure();
        $error("%0d fault records and %0d SYNC writes outstanding", plain_fq_out, plain_cq_out);
      end
    end
  end

  // Answer each plain write on its own port, in issue order
  a_plain_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ax_cq_wr_done || ax_fq_wr_done) == b_plain_q)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_plain_b_port :
  assert property (@(posedge clk) disable iff (!rst_n) b_plain_q |->
      (ax_fq_wr_done == b_fq_q) && (ax_cq_wr_done == !b_fq_q))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_plain_b_err :
  assert property (@(posedge clk) disable iff (!rst_n) b_plain_q |->
      ((b_fq_q ? ax_fq_wr_err : ax_cq_wr_err) == b_err_q))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  c_plain_full :
  cover property (@(posedge clk) disable iff (!rst_n) plain_taken - plain_answered == PLAIN_N);

  c_walk_ids_full :
  cover property (@(posedge clk) disable iff (!rst_n) walk_ids == WALK_IDS);


  // Error responses on each kind of read
  c_table_read_err :
  cover property (@(posedge clk) disable iff (!rst_n) ax_lb_r_valid && ax_lb_r_err);
  c_context_read_err :
  cover property (@(posedge clk) disable iff (!rst_n) ax_cc_r_valid && ax_cc_r_err);
  c_command_read_err :
  cover property (@(posedge clk) disable iff (!rst_n) ax_cq_r_valid && ax_cq_r_err);
  c_amo_err :
  cover property (@(posedge clk) disable iff (!rst_n) ax_we_amo_done && ax_we_amo_done_err);

endmodule
