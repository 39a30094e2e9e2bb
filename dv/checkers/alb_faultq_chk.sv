// Fault queue checker

module alb_faultq_chk #(
    parameter int PA_W = 56,
    parameter int IDX_W = 16,
    parameter int LOG2_W = 5,
    parameter int DATA_W = 256,
    parameter int STRB_W = 32,
    parameter int Q_N = 16,
    parameter int Q_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [LOG2_W-1:0] rg_fq_log2,
    input logic [IDX_W-1:0] rg_fq_head,
    input logic rg_fq_en,
    input logic rg_fq_ring_clr,
    input logic [IDX_W-1:0] fq_rg_tail,
    input logic fq_rg_ovf,
    input logic fq_rg_err,
    input logic fq_ax_wr_valid,
    input logic ax_fq_wr_ready,
    input logic [PA_W-1:0] fq_ax_wr_addr,
    input logic [DATA_W-1:0] fq_ax_wr_data,
    input logic fq_ax_wr_beats,
    input logic [STRB_W-1:0] fq_ax_wr_strb,
    input logic ax_fq_wr_done,
    input logic ax_fq_wr_err,
    input logic in_valid,
    input logic in_take,
    input logic [Q_W:0] q_live,
    input logic [Q_W:0] stale
);

  logic wr_take;
  logic b_ok;
  logic [IDX_W-1:0] mask;
  int writes_out;

  assign wr_take = fq_ax_wr_valid && ax_fq_wr_ready;
  assign b_ok = ax_fq_wr_done && !ax_fq_wr_err && (stale == '0);
  assign mask = ~({IDX_W{1'b1}} << rg_fq_log2);

  // Count writes handed to the memory master and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_out <= 0;
    end else begin
      writes_out <= writes_out + int'(wr_take) - int'(ax_fq_wr_done);
    end
  end

  // Hold the write and its payload until the memory master takes it
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (fq_ax_wr_valid && !ax_fq_wr_ready) |=>
      (fq_ax_wr_valid && $stable(
      {fq_ax_wr_addr, fq_ax_wr_data}
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Write exactly one record: two beats, every strobe, a 32-byte slot
  a_wr_shape :
  assert property (@(posedge clk) disable iff (!rst_n) fq_ax_wr_valid |->
      (fq_ax_wr_beats && (&fq_ax_wr_strb) && (fq_ax_wr_addr[4:0] == '0)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Answer only writes that were taken
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) ax_fq_wr_done |-> writes_out > 0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Never more records or writes in flight than the queue holds
  a_live :
  assert property (@(posedge clk) disable iff (!rst_n) q_live <= Q_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_writes :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= Q_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_stale :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stale) <= writes_out + int'(fq_ax_wr_valid))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Move the tail by one slot on an OKAY, to zero on a clear, and never otherwise
  a_tail_ok :
  assert property (@(posedge clk) disable iff (!rst_n) (b_ok && !rg_fq_ring_clr) |=>
      (fq_rg_tail == (($past(fq_rg_tail) + 1'b1) & $past(mask))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_tail_clr :
  assert property (@(posedge clk) disable iff (!rst_n) rg_fq_ring_clr |=> (fq_rg_tail == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_tail_still :
  assert property (@(posedge clk) disable iff (!rst_n) (!b_ok && !rg_fq_ring_clr) |=> $stable(
      fq_rg_tail
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) (fq_rg_tail & ~mask) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Flag a dropped record, and only then
  a_ovf :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && rg_fq_en && !rg_fq_ring_clr && !in_take) |=> fq_rg_ovf)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_ovf_only :
  assert property (@(posedge clk) disable iff (!rst_n) fq_rg_ovf |->
      $past(in_valid && rg_fq_en && !rg_fq_ring_clr && !in_take))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Drop a record only with 16 records queued or with no slot left past the queued ones
  logic [IDX_W:0] ring_claimed;

  assign ring_claimed = ((fq_rg_tail - rg_fq_head) & mask) + (IDX_W + 1)'(q_live);

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && rg_fq_en && !rg_fq_ring_clr && !in_take) |->
      ((q_live == Q_N) || (ring_claimed >= (IDX_W + 1)'(mask))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Flag an error on a write that counts, and ignore one on a write that is redone or cleared
  a_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_rg_err == $past(ax_fq_wr_done && ax_fq_wr_err && (stale == '0)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Start no write and raise no flag in reset
  logic in_reset_q = 1'b0;
  always_ff @(posedge clk) in_reset_q <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n && in_reset_q) |-> (!fq_ax_wr_valid && !fq_rg_ovf && !fq_rg_err))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end


  // Fault-ring overflow
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) fq_rg_ovf);

endmodule
