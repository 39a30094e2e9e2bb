// Round-robin arbiter

module alb_rr_arb (
    clk,
    rst_n,
    req,
    advance,
    grant,
    grant_idx
);

  parameter N = 4;
  parameter N_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output reg [N-1:0] grant;
  output reg [N_W-1:0] grant_idx;

  reg [N-1:0] arb_mask;
  wire [N-1:0] arb_req_masked;
  integer i;

  assign arb_req_masked = req & arb_mask;

  // Pick the first request at or above the pointer, else the first overall
  always @(*) begin
    grant = {N{1'b0}};
    grant_idx = {N_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (req[i]) begin
        grant = {N{1'b0}};
        grant[i] = 1'b1;
        grant_idx = i[N_W-1:0];
      end
    end
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (arb_req_masked[i]) begin
        grant = {N{1'b0}};
        grant[i] = 1'b1;
        grant_idx = i[N_W-1:0];
      end
    end
  end

  // Move the pointer past the granted requester
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask <= {N{1'b1}};
    end else if (advance && (req != {N{1'b0}})) begin
      arb_mask <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
