// Snoop and walk-cache descent checker

module alb_snoop_wc_chk #(
    parameter int WC_N = 256,
    parameter int WC_W = 8,
    parameter int WALK_N = 16,
    parameter int LINE_W = 50,
    // A unit testbench may fill from a snooped line after the snoop, as from a read after the
    // write, so only fills requested up to the snoop's cycle count there
    parameter bit FRESH_AFTER_SNOOP = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic snoop_valid,
    input logic snoop_inv,
    input logic [LINE_W-1:0] snoop_line,
    input logic cr_fire,
    input logic fill_valid,
    input logic [LINE_W-1:0] fill_line,
    input logic fill_parent_v,
    input logic [WC_W-1:0] fill_parent,
    input logic fill_gt_v,
    input logic [WC_W-1:0] fill_gt,
    input logic fill_done,
    input logic fill_ok,
    input logic [WC_W-1:0] fill_index,
    input logic [WALK_N-1:0] replay,
    input logic [WC_N-1:0] wc_valid,
    input logic [WC_N*WALK_N-1:0] wc_pins
);

  typedef struct {
    bit inv;
    logic [LINE_W-1:0] line;
    longint unsigned ac_cycle;
  } snoop_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    longint unsigned cycle;
    bit parent_v;
    logic [WC_W-1:0] parent;
    bit gt_v;
    logic [WC_W-1:0] gt;
  } fill_t;

  // Each entry as the fills built it: its line, the cycle of its fill request and its links
  fill_t entry[WC_N];
  longint unsigned write_cycle[WC_N];
  bit entry_v[WC_N];
  fill_t fill_pipe[2];
  bit fill_pipe_v[2];
  snoop_t snoop_q[$];
  longint unsigned replay_cycle[WALK_N];
  longint unsigned cycle;
  int unsigned crs_checked;
  int unsigned entries_checked;

  // Show the path of an entry through its links, for the messages
  function automatic string path(int e, int depth);
    string text;
    if (depth > 12) return " ...";
    text = $sformatf(" %0d (valid %0b, line %h, written in cycle %0d)", e, wc_valid[e], entry[e].line,
                     write_cycle[e]);
    if (entry[e].parent_v) text = {text, ", parent", path(int'(entry[e].parent), depth + 1)};
    if (entry[e].gt_v) text = {text, ", guest table", path(int'(entry[e].gt), depth + 1)};
    return text;
  endfunction

  // Find whether an entry was built from a line through its links, to the deepest cascade
  function automatic bit descends(int e, logic [LINE_W-1:0] line, longint unsigned snoop_cycle, int depth);
    if (!entry_v[e] || depth > 12) return 1'b0;
    if (entry[e].line == line && (!FRESH_AFTER_SNOOP || entry[e].cycle <= snoop_cycle)) return 1'b1;
    if (entry[e].parent_v && descends(int'(entry[e].parent), line, snoop_cycle, depth + 1)) return 1'b1;
    if (entry[e].gt_v && descends(int'(entry[e].gt), line, snoop_cycle, depth + 1)) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < WC_N; e++) entry_v[e] = 1'b0;
      fill_pipe_v[0] <= 1'b0;
      fill_pipe_v[1] <= 1'b0;
      snoop_q.delete();
      for (int w = 0; w < WALK_N; w++) replay_cycle[w] = 0;
      cycle = 1;
    end else begin
      cycle++;

      // Note replays
      for (int w = 0; w < WALK_N; w++) if (replay[w]) replay_cycle[w] = cycle;

      // Record a fill in the cycle after its entry was written, before the CR check of this cycle
      // reads wc_valid, which already shows the new entry
      if (fill_done && fill_ok && fill_pipe_v[1]) begin
        entry[fill_index] = fill_pipe[1];
        entry_v[fill_index] = 1'b1;
        write_cycle[fill_index] = cycle;
      end

      // Check the descendants of the snoop answered now
      if (cr_fire) begin
        a_cr_owed :
        assert (snoop_q.size() != 0)
        else begin
          alb_chk_pkg::note_failure();
          $error("CR with no snoop outstanding");
        end
        if (snoop_q.size() != 0) begin
          snoop_t s;
          s = snoop_q.pop_front();
          if (s.inv) begin
            crs_checked++;
            for (int e = 0; e < WC_N; e++) begin
              if (descends(e, s.line, s.ac_cycle, 0)) begin
                entries_checked++;
                a_cr_no_valid_descendant :
                assert (!wc_valid[e])
                else begin
                  alb_chk_pkg::note_failure();
                  $error("CR of line %h (AC in cycle %0d) with walk-cache entry %0d still valid, built from that line:%s",
                            s.line, s.ac_cycle, e, path(e, 0));
                end
                for (int w = 0; w < WALK_N; w++) begin
                  a_cr_pins_replayed :
                  assert (!wc_pins[e*WALK_N+w] || (replay_cycle[w] >= s.ac_cycle))
                  else begin
                    alb_chk_pkg::note_failure();
                    $error("CR of line %h with walk-cache entry %0d pinned by walk %0d, which was not replayed",
                              s.line, e, w);
                  end
                end
              end
            end
          end
        end
      end

      // Take new snoops in order, invalidating or not
      if (snoop_valid) snoop_q.push_back('{inv: snoop_inv, line: snoop_line, ac_cycle: cycle});

      a_fill_answer :
      assert (!fill_done || fill_pipe_v[1])
      else begin
        alb_chk_pkg::note_failure();
        $error("walk-cache fill answered with no fill two cycles earlier");
      end
      fill_pipe[1] <= fill_pipe[0];
      fill_pipe_v[1] <= fill_pipe_v[0];
      fill_pipe[0] <= '{line: fill_line, cycle: cycle, parent_v: fill_parent_v, parent: fill_parent,
                        gt_v: fill_gt_v, gt: fill_gt};
      fill_pipe_v[0] <= fill_valid;
    end
  end

  final begin
    $display("alb_snoop_wc_chk: %0d CRs of invalidating snoops checked against %0d walk-cache entries built from their lines",
             crs_checked, entries_checked);
  end

endmodule
