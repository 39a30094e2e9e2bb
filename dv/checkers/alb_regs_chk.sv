// Register file checker

module alb_regs_chk #(
    parameter int ADDR_W = 12,
    parameter int NCLI   = 16,
    parameter int PA_W   = 56,
    parameter int LOG2_W = 5,
    parameter int IDX_W  = 16,
    parameter int LIMIT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ADDR_W-1:0] apb_paddr,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq_cmd,
    input logic irq_fault,
    input logic irq_error,
    input logic irq_prq,
    input logic [PA_W-1:0] rg_prq_base,
    input logic [LOG2_W-1:0] rg_prq_log2,
    input logic [IDX_W-1:0] rg_prq_head,
    input logic [IDX_W-1:0] fq_rg_prq_tail,
    input logic rg_prq_en,
    input logic rg_prq_ring_clr,
    input logic [LIMIT_W-1:0] rg_pb_prq_limit,
    input logic fq_rg_prq_busy
);

  logic access;
  logic mapped;
  logic [ADDR_W-1:0] offset;

  assign access = apb_psel && apb_penable;
  assign offset = {apb_paddr[ADDR_W-1:2], 2'b00};

  // Offsets of the register map
  always_comb begin
    case (offset)
      12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h020, 12'h024, 12'h028, 12'h02C,
      12'h030, 12'h034, 12'h038, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058,
      12'h060, 12'h064, 12'h070, 12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC, 12'h0D0, 12'h0D4, 12'h0D8,
      12'h0DC:
      mapped = 1'b1;
      default: mapped = (offset >= 12'h080) && (offset < 12'h080 + 12'(4 * NCLI));
    endcase

    // Decode no register at an offset with bits 1:0 set
    if (apb_paddr[1:0] != 2'b00) mapped = 1'b0;
  end

  // Every access phase follows a setup phase with the same offset and direction, which the
  // register file decodes from flops
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) (access && $past(
      rst_n
  )) |-> ($past(
      apb_psel && !apb_penable
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  )))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // No wait states, for every transfer whose setup phase was out of reset
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (access && $past(rst_n)) |-> apb_pready)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Error exactly for unmapped offsets, and only in an access phase
  a_slverr_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) (access && $past(
      rst_n
  ) && !mapped) |-> apb_pslverr)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  a_slverr_only_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> (access && !mapped))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Outputs quiet in reset, from the second edge on, since the first may see the state before it
  logic in_reset_q = 1'b0;

  always_ff @(posedge clk) in_reset_q <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk)
    (!rst_n && in_reset_q) |-> (!apb_pready && !apb_pslverr && !irq_cmd && !irq_fault && !irq_error &&
        !irq_prq && !rg_prq_ring_clr))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Keep the page-request ring's base and size while it is on or busy
  logic prq_cfg_write;

  assign prq_cfg_write = access && apb_pwrite && ((offset == 12'h0C0) || (offset == 12'h0C4) ||
      (offset == 12'h0C8));

  a_prq_cfg_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prq_cfg_write && (rg_prq_en || fq_rg_prq_busy)) |=>
      ($stable(rg_prq_base) && !rg_prq_ring_clr) ##1 $stable(rg_prq_log2))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Empty the ring only a cycle after a size write, and move the head to zero with the tail
  a_prq_clr_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rg_prq_ring_clr |->
      $past(access && apb_pwrite && (offset == 12'h0C8) && !rg_prq_en && !fq_rg_prq_busy))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end
  a_prq_clr_head :
  assert property (@(posedge clk) disable iff (!rst_n) rg_prq_ring_clr |=> (rg_prq_head == '0))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Stall limit never above 64
  a_prq_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rg_pb_prq_limit <= LIMIT_W'(64))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Page-request interrupt follows head and tail
  a_irq_prq_off :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(rst_n) && $past(rg_prq_head == fq_rg_prq_tail))
      |-> !irq_prq)
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

  // Page-request interrupt, and a write refused by the ring's state
  c_irq_prq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_prq);
  c_prq_cfg_closed :
  cover property (@(posedge clk) disable iff (!rst_n) prq_cfg_write && (rg_prq_en || fq_rg_prq_busy));

endmodule
