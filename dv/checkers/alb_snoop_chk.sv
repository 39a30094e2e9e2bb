// Snoop unit checker

module alb_snoop_chk #(
    parameter int PA_W = 56,
    parameter int LINE_W = 50,
    parameter int LINE_SHIFT = 6,
    parameter int HOLD_N = 4,
    parameter int FIRST_AGE = 3,
    parameter int CASCADE_CYCLES = 11,
    parameter int CTXID_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ac_valid,
    input logic ac_ready,
    input logic [PA_W-1:0] ac_addr,
    input logic ac_kind,
    input logic cr_valid,
    input logic cr_ready,
    input logic wc_busy,
    input logic inv_valid,
    input logic [LINE_W-1:0] inv_line,
    input logic [PA_W-1:0] cc_base,
    input logic pb_inv_valid,
    input logic [CTXID_W-1:0] pb_inv_ctxid,
    input logic [HOLD_N-1:0] win_valid,
    input logic [HOLD_N*LINE_W-1:0] win_line,
    input logic ar_valid,
    input logic ar_ready,
    input logic [PA_W-1:0] ar_addr
);

  typedef struct {
    bit inv;
    logic [LINE_W-1:0] line;
    bit applied;
    int age;
    bit idle_seen;
    int waited;
  } snoop_t;

  snoop_t chk_q[$];
  logic ac_fire;
  logic cr_fire;
  logic [LINE_W-1:0] ac_line;
  logic [LINE_W-1:0] ar_line;
  logic ar_new;
  logic ar_fire_q;
  logic ar_valid_q;
  logic [LINE_W-1:0] held_q[$];
  int chk_held;
  logic chk_unheld;
  logic chk_head_inv;
  logic chk_head_cleared;
  int chk_head_waited;
  logic chk_apply_q;
  logic [LINE_W-1:0] chk_apply_line_q;
  logic [LINE_W-1:0] chk_table_offset;
  logic chk_table_q;
  logic [CTXID_W-1:0] chk_ctxid_q;

  assign ac_fire = ac_valid && ac_ready;
  assign cr_fire = cr_valid && cr_ready;
  assign ac_line = ac_addr[PA_W-1:LINE_SHIFT];
  assign ar_line = ar_addr[PA_W-1:LINE_SHIFT];
  assign chk_table_offset = ac_line - cc_base[PA_W-1:LINE_SHIFT];

  // A read is new in the cycle its valid rises or follows a handshake, and was chosen in the
  // cycle before
  assign ar_new = ar_valid && (!ar_valid_q || ar_fire_q);

  // Count the held lines and find any without a window
  always_comb begin
    chk_held = 0;
    chk_unheld = 1'b0;
    foreach (chk_q[i]) begin
      if (chk_q[i].inv) begin
        bit seen;
        seen = 1'b0;
        for (int w = 0; w < HOLD_N; w++) begin
          if (win_valid[w] && (win_line[w*LINE_W+:LINE_W] == chk_q[i].line)) seen = 1'b1;
        end
        chk_held++;
        if (!seen) chk_unheld = 1'b1;
      end
    end
  end

  // Describe the snoop at the head, the next to get its CR
  always_comb begin
    chk_head_inv = 1'b0;
    chk_head_cleared = 1'b0;
    chk_head_waited = 0;
    if (chk_q.size() != 0) begin
      chk_head_inv = chk_q[0].inv;
      chk_head_cleared = chk_q[0].applied &&
          (chk_q[0].idle_seen || chk_q[0].age > CASCADE_CYCLES);
      chk_head_waited = chk_q[0].waited;
    end
  end

  // Check reset outputs on every edge in reset after the first
  logic chk_in_reset;
  always @(posedge clk) begin
    chk_in_reset <= !rst_n;
    if (!rst_n && chk_in_reset) begin
      a_reset_quiet : assert (!ac_ready && !cr_valid && (win_valid == '0))
      else begin
        alb_chk_pkg::note_failure();
        $error("snoop port active in reset");
      end
    end
  end

  // Scoreboard of snoops from AC to CR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_q.delete();
      held_q.delete();
      ar_valid_q <= 1'b0;
      ar_fire_q  <= 1'b0;
      chk_apply_q <= 1'b0;
      chk_apply_line_q <= '0;
      chk_table_q <= 1'b0;
      chk_ctxid_q <= '0;
    end else begin
      snoop_t s;
      snoop_t done;
      ar_valid_q <= ar_valid;
      ar_fire_q  <= ar_valid && ar_ready;
      chk_apply_q <= ac_fire && ac_kind;
      chk_apply_line_q <= ac_line;
      chk_table_q <= chk_table_offset[LINE_W-1:CTXID_W] == '0;
      chk_ctxid_q <= chk_table_offset[CTXID_W-1:0];

      // A new read never names a line held in the cycle it was chosen, which starts in the cycle
      // after the AC handshake
      if (ar_new) begin
        foreach (held_q[i]) begin
          a_no_read : assert (held_q[i] != ar_line)
          else begin
            alb_chk_pkg::note_failure();
            $error("read issued to held line %h", ar_line);
          end
        end
      end

      // Take the lines held in this cycle, each with a window for the memory master
      held_q.delete();
      foreach (chk_q[i]) begin
        if (chk_q[i].inv) begin
          bit seen;
          seen = 1'b0;
          for (int w = 0; w < HOLD_N; w++) begin
            if (win_valid[w] && (win_line[w*LINE_W+:LINE_W] == chk_q[i].line)) seen = 1'b1;
          end
          a_window : assert (seen)
          else begin
            alb_chk_pkg::note_failure();
            $error("held line %h has no window", chk_q[i].line);
          end
          held_q.push_back(chk_q[i].line);
        end
      end

      // The application follows each invalidating AC by one cycle
      if (inv_valid) begin
        bit found;
        found = 1'b0;
        foreach (chk_q[i]) begin
          if (!found && chk_q[i].inv && !chk_q[i].applied) begin
            a_apply_line : assert (chk_q[i].line == inv_line)
            else begin
              alb_chk_pkg::note_failure();
              $error("applied line %h, expected %h", inv_line, chk_q[i].line);
            end
            chk_q[i].applied = 1'b1;
            found = 1'b1;
          end
        end
        a_apply_any : assert (found)
        else begin
          alb_chk_pkg::note_failure();
          $error("application without a snoop");
        end
      end

      // Age the applied snoops and note an idle walk cache after the first cycles
      foreach (chk_q[i]) begin
        if (chk_q[i].applied) begin
          if (chk_q[i].age >= FIRST_AGE && !wc_busy) chk_q[i].idle_seen = 1'b1;
          chk_q[i].age++;
        end
        chk_q[i].waited++;
      end

      // CR in AC order, only after application and the end of the cascade
      if (cr_fire) begin
        a_cr_any : assert (chk_q.size() > 0)
        else begin
          alb_chk_pkg::note_failure();
          $error("CR without a snoop");
        end
        if (chk_q.size() > 0) begin
          done = chk_q.pop_front();
          if (done.inv) begin
            a_cr_applied : assert (done.applied && (done.idle_seen || done.age > CASCADE_CYCLES))
            else begin
              alb_chk_pkg::note_failure();
              $error("CR of line %h before application (age %0d)", done.line, done.age);
            end
          end
        end
      end
      if (ac_fire) begin
        s.inv = ac_kind;
        s.line = ac_line;
        s.applied = 1'b0;
        s.age = 0;
        s.idle_seen = 1'b0;
        s.waited = 0;
        chk_q.push_back(s);
      end
    end
  end

  // Handshake rules
  a_cr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid && !cr_ready |=> cr_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_held >= HOLD_N) |-> !ac_ready)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) chk_held <= HOLD_N)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_cr_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |-> chk_q.size() > 0)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Hold the line of every invalidating snoop from the cycle after AC through its CR
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_unheld)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Apply each invalidating snoop in the cycle after its AC, and nothing else
  a_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid == chk_apply_q && (!inv_valid || inv_line == chk_apply_line_q))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Apply a snoop of a context-table line to the pending buffer with the context of the line
  a_apply_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_inv_valid == (chk_apply_q && chk_table_q) &&
      (!pb_inv_valid || pb_inv_ctxid == chk_ctxid_q))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Raise CR for an invalidating snoop only after its application and cascade
  a_cr_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_valid && chk_head_inv |-> chk_head_cleared)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Raise CR at the head at once for an observe snoop and within 13 cycles of AC otherwise
  a_cr_observe :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_q.size() != 0 && !chk_head_inv |-> cr_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_cr_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_q.size() != 0 && chk_head_waited + 1 >= CASCADE_CYCLES + 2 |-> cr_valid)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

endmodule
