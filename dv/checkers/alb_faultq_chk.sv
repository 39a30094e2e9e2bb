// Fault queue checker

module alb_faultq_chk #(
    parameter int PA_W = 56,
    parameter int IDX_W = 16,
    parameter int LOG2_W = 5,
    parameter int DATA_W = 256,
    parameter int STRB_W = 32,
    parameter int Q_N = 16,
    parameter int Q_W = 4,
    parameter int STAG_W = 14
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
    input logic [Q_W:0] places,
    input logic [Q_N-1:0] ent_live,
    input logic [Q_N-1:0] ent_prq,
    input logic [Q_N-1:0] ent_iss,
    input logic [Q_N*Q_N-1:0] ent_age,
    input logic [Q_W-1:0] alloc_slot,
    input logic [Q_W:0] bq_wr,
    input logic [Q_W:0] bq_rd,
    input logic [Q_N-1:0] bq_drop,
    input logic pb_fq_rec_valid,
    input logic pb_fq_rec_prq,
    input logic pb_fq_prq_ovf,
    input logic fq_pb_prq_room,
    input logic fq_pb_prq_err_valid,
    input logic [STAG_W-1:0] fq_pb_prq_err_stag,
    input logic [PA_W-1:0] rg_fq_base,
    input logic [PA_W-1:0] rg_prq_base,
    input logic [LOG2_W-1:0] rg_prq_log2,
    input logic [IDX_W-1:0] rg_prq_head,
    input logic rg_prq_en,
    input logic rg_prq_ring_clr,
    input logic [IDX_W-1:0] fq_rg_prq_tail,
    input logic fq_rg_prq_ovf,
    input logic fq_rg_prq_err,
    input logic fq_rg_prq_busy,
    input logic in_prq,
    input logic rd_prq,
    input logic rd_drop
);

  logic wr_take;
  logic b_ok;
  logic [IDX_W-1:0] mask;
  int writes_out;

  assign wr_take = fq_ax_wr_valid && ax_fq_wr_ready;
  logic b_own;
  logic prq_b_ok;
  logic [IDX_W-1:0] prq_mask;

  // Sort the B responses by the oldest owed write
  assign b_own = ax_fq_wr_done && !rd_drop;
  assign b_ok = b_own && !ax_fq_wr_err && !rd_prq;
  assign prq_b_ok = b_own && !ax_fq_wr_err && rd_prq;
  assign mask = ~({IDX_W{1'b1}} << rg_fq_log2);
  assign prq_mask = ~({IDX_W{1'b1}} << rg_prq_log2);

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
  assert property (@(posedge clk) disable iff (!rst_n) places <= Q_N)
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

  // Owe a B for every write loaded and not yet answered, dropped or not
  logic [Q_W:0] owed;
  logic [Q_N-1:0] owed_mask;
  logic [Q_N-1:0] owed_live;

  assign owed = bq_wr - bq_rd;
  always_comb begin
    owed_mask = '0;
    for (int k = 0; k < Q_N; k++) begin
      owed_mask[(int'(bq_rd[Q_W-1:0]) + k) % Q_N] = k < int'(owed);
    end
  end
  assign owed_live = owed_mask & ~bq_drop;

  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owed <= Q_N) && (int'(owed) == writes_out + int'(fq_ax_wr_valid)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Count as places in use the records queued and the writes owed that are not dropped
  a_places :
  assert property (@(posedge clk) disable iff (!rst_n) int'(places) == $countones(ent_live))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_places_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(places) == $countones(ent_live & ~ent_iss) + $countones(owed_live))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_issued_live :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_iss & ~ent_live) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Give the lowest free place to the next record
  function automatic logic [Q_W-1:0] lowest_free(input logic [Q_N-1:0] live);
    lowest_free = '0;
    for (int k = Q_N - 1; k >= 0; k--) begin
      if (!live[k]) lowest_free = k[Q_W-1:0];
    end
  endfunction

  a_alloc_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_slot == lowest_free(ent_live))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Take a new record only into a free place
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> !ent_live[alloc_slot])
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Order every two live records by age, one older than the other
  function automatic bit ages_total(logic [Q_N-1:0] live, logic [Q_N*Q_N-1:0] age);
    for (int a = 0; a < Q_N; a++) begin
      for (int b = a + 1; b < Q_N; b++) begin
        if (live[a] && live[b] && (age[a*Q_N+b] == age[b*Q_N+a])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) ages_total(ent_live, ent_age))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Free the place of a dropped record at the next edge, whatever writes are owed ahead of it
  logic b_bad;
  assign b_bad = b_own && ax_fq_wr_err;

  a_drop_prq_free :
  assert property (@(posedge clk) disable iff (!rst_n) (!rg_prq_en || rg_prq_ring_clr) |=>
      ((ent_live & ent_prq) == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_drop_clr_free :
  assert property (@(posedge clk) disable iff (!rst_n) rg_fq_ring_clr |=> ((ent_live & ~ent_prq) == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_drop_en_free :
  assert property (@(posedge clk) disable iff (!rst_n) (!rg_fq_en && !b_bad) |=>
      ((ent_live & ~ent_prq & ~ent_iss) == '0))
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

  // Move the page-request tail by the same rules
  a_prq_tail_ok :
  assert property (@(posedge clk) disable iff (!rst_n) (prq_b_ok && !rg_prq_ring_clr) |=>
      (fq_rg_prq_tail == (($past(fq_rg_prq_tail) + 1'b1) & $past(prq_mask))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_tail_clr :
  assert property (@(posedge clk) disable iff (!rst_n) rg_prq_ring_clr |=> (fq_rg_prq_tail == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_tail_still :
  assert property (@(posedge clk) disable iff (!rst_n) (!prq_b_ok && !rg_prq_ring_clr) |=> $stable(
      fq_rg_prq_tail
  ))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) (fq_rg_prq_tail & ~prq_mask) == '0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Flag a dropped fault record, and only then
  a_ovf :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_prq && rg_fq_en && !rg_fq_ring_clr && !in_take) |=> fq_rg_ovf)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_ovf_only :
  assert property (@(posedge clk) disable iff (!rst_n) fq_rg_ovf |->
      $past(in_valid && !in_prq && rg_fq_en && !rg_fq_ring_clr && !in_take))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Pass the pending buffer's page-request overflow to its flag
  a_prq_ovf :
  assert property (@(posedge clk) disable iff (!rst_n) fq_rg_prq_ovf == $past(pb_fq_prq_ovf))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Take a page-request record presented while room was reported, unless its ring is turned off
  a_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pb_fq_rec_valid && pb_fq_rec_prq && fq_pb_prq_room) |=>
      (in_take || !rg_prq_en || rg_prq_ring_clr))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Report room only while the ring is on
  a_room_on :
  assert property (@(posedge clk) disable iff (!rst_n) fq_pb_prq_room |-> rg_prq_en)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Send each new write to the ring that its PR bit names, and give fault records no stall tag
  logic wr_new;
  logic [PA_W-1:0] wr_base;
  logic [LOG2_W-1:0] wr_log2;
  logic [PA_W:0] wr_off;

  logic wr_held_q;
  logic [PA_W-1:0] fq_base_q;
  logic [PA_W-1:0] prq_base_q;
  logic [LOG2_W-1:0] fq_log2_q;
  logic [LOG2_W-1:0] prq_log2_q;

  // Keep the ring setup of the load cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held_q <= 1'b0;
    end else begin
      wr_held_q <= fq_ax_wr_valid && !ax_fq_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    fq_base_q  <= rg_fq_base;
    prq_base_q <= rg_prq_base;
    fq_log2_q  <= rg_fq_log2;
    prq_log2_q <= rg_prq_log2;
  end

  assign wr_new = fq_ax_wr_valid && !wr_held_q;
  assign wr_base = fq_ax_wr_data[7] ? prq_base_q : fq_base_q;
  assign wr_log2 = fq_ax_wr_data[7] ? prq_log2_q : fq_log2_q;
  assign wr_off = {1'b0, fq_ax_wr_addr} - {1'b0, wr_base};

  a_wr_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(rst_n) && wr_new) |->
      ((wr_off >> 5) < ((PA_W + 1)'(1) << wr_log2)))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_fault_no_stag :
  assert property (@(posedge clk) disable iff (!rst_n) (fq_ax_wr_valid && !fq_ax_wr_data[7]) |->
      (fq_ax_wr_data[61:48] == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Drop a record only with 16 records queued or with no slot left past the queued ones
  logic [IDX_W:0] ring_claimed;

  assign ring_claimed = ((fq_rg_tail - rg_fq_head) & mask) + (IDX_W + 1)'(places);

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_prq && rg_fq_en && !rg_fq_ring_clr && !in_take) |->
      ((places == Q_N) || (ring_claimed >= (IDX_W + 1)'(mask))))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Flag an error on a write that counts, and ignore one on a write that is redone or cleared
  a_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_rg_err == $past(b_own && ax_fq_wr_err && !rd_prq))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_rg_prq_err == $past(b_own && ax_fq_wr_err && rd_prq))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_err_report :
  assert property (@(posedge clk) disable iff (!rst_n) fq_pb_prq_err_valid == fq_rg_prq_err)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Keep the page-request ring busy while one of its records is registered or queued
  a_prq_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && in_prq) |-> fq_rg_prq_busy)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Start no write and raise no flag in reset
  logic in_reset_q = 1'b0;
  always_ff @(posedge clk) in_reset_q <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n && in_reset_q) |-> (!fq_ax_wr_valid && !fq_rg_ovf &&
      !fq_rg_err && !fq_rg_prq_ovf && !fq_rg_prq_err && !fq_pb_prq_err_valid && !fq_pb_prq_room))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end


  // Fault-ring overflow
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) fq_rg_ovf);

  // Page-request record written, its write error and its report, and its overflow
  c_prq_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      fq_ax_wr_valid && ax_fq_wr_ready && fq_ax_wr_data[7]);
  c_prq_err :
  cover property (@(posedge clk) disable iff (!rst_n) fq_pb_prq_err_valid);
  c_prq_ovf :
  cover property (@(posedge clk) disable iff (!rst_n) fq_rg_prq_ovf);

  // Room refused while the ring is on
  c_prq_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) rg_prq_en && !fq_pb_prq_room);

  // Record not yet loaded dropped while a write that counts is owed ahead of it
  c_drop_behind_owed :
  cover property (@(posedge clk) disable iff (!rst_n) (owed_live != '0) &&
      ((!rg_prq_en && ((ent_live & ent_prq & ~ent_iss) != '0)) ||
       ((!rg_fq_en || rg_fq_ring_clr) && ((ent_live & ~ent_prq & ~ent_iss) != '0))));

  // Ring turned off with page-request records queued
  c_prq_disable_queued :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(rg_prq_en) && fq_rg_prq_busy);

endmodule
