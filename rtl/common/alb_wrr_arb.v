// Weighted round-robin arbiter

module alb_wrr_arb (
    clk,
    rst_n,
    req,
    weight,
    advance,
    grant,
    grant_idx
);

  parameter N = 4;
  parameter N_W = 2;
  parameter WEIGHT_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire [N*WEIGHT_W-1:0] weight;
  input wire advance;
  output wire [N-1:0] grant;
  output wire [N_W-1:0] grant_idx;

  reg [N_W-1:0] wrr_owner;
  reg [WEIGHT_W-1:0] wrr_used;
  reg wrr_owner_v;
  wire [N-1:0] wrr_rr_grant;
  wire [N_W-1:0] wrr_rr_idx;
  wire wrr_keep;
  wire [WEIGHT_W-1:0] wrr_weight_owner;
  wire [WEIGHT_W-1:0] wrr_weight_new;
  wire wrr_rr_advance;

  assign wrr_weight_owner = weight[wrr_owner*WEIGHT_W+:WEIGHT_W];
  assign wrr_weight_new = weight[wrr_rr_idx*WEIGHT_W+:WEIGHT_W];

  // Keep the owner while it requests and has grants left
  assign wrr_keep = wrr_owner_v && req[wrr_owner] && (wrr_used < wrr_weight_owner);
  assign grant = wrr_keep ? ({{(N - 1) {1'b0}}, 1'b1} << wrr_owner) : wrr_rr_grant;
  assign grant_idx = wrr_keep ? wrr_owner : wrr_rr_idx;
  assign wrr_rr_advance = advance && !wrr_keep;

  alb_rr_arb #(
      .N  (N),
      .N_W(N_W)
  ) u_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .advance  (wrr_rr_advance),
      .grant    (wrr_rr_grant),
      .grant_idx(wrr_rr_idx)
  );

  // Count grants of the current owner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_owner <= {N_W{1'b0}};
      wrr_used <= {WEIGHT_W{1'b0}};
      wrr_owner_v <= 1'b0;
    end else if (advance && (req != {N{1'b0}})) begin
      if (wrr_keep) begin
        wrr_used <= wrr_used + 1'b1;
      end else begin
        wrr_owner <= wrr_rr_idx;
        wrr_owner_v <= (wrr_weight_new > {{(WEIGHT_W - 1) {1'b0}}, 1'b1});
        wrr_used <= {{(WEIGHT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

endmodule
