// Register file checker

module alb_regs_chk #(
    parameter int ADDR_W = 12,
    parameter int NCLI   = 16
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
    input logic irq_error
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
      12'h060, 12'h064, 12'h070:
      mapped = 1'b1;
      default: mapped = (offset >= 12'h080) && (offset < 12'h080 + 12'(4 * NCLI));
    endcase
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
    (!rst_n && in_reset_q) |-> (!apb_pready && !apb_pslverr && !irq_cmd && !irq_fault && !irq_error))
  else begin
    alb_chk_pkg::note_failure();
    $error;
  end

endmodule
