// Weighted round-robin arbiter

module ats_arb_wrr #(
    parameter int N = 4,
    parameter int WEIGHT_WIDTH = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [          N-1:0]                   req,
    input  logic [          N-1:0][WEIGHT_WIDTH-1:0] weight,
    input  logic                                     advance,
    output logic [          N-1:0]                   gnt,
    output logic [INDEX_WIDTH-1:0]                   gnt_index,
    output logic                                     gnt_valid
);

  // Turn state
  logic [N-1:0] mask_q;
  logic [N-1:0] holder_q;
  logic in_turn_q;
  logic [WEIGHT_WIDTH-1:0] used_q;
  logic [WEIGHT_WIDTH-1:0] limit_q;

  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic [N-1:0] above_gnt;
  logic [WEIGHT_WIDTH-1:0] gnt_weight;
  logic [WEIGHT_WIDTH-1:0] turn_limit;
  logic [WEIGHT_WIDTH-1:0] turn_used;
  logic continuing;
  logic last_grant;
  logic take;

  assign masked_req = req & mask_q;

  // Pick the first requester from the pointer on, else the first overall
  always_comb begin
    logic masked_seen;
    logic plain_seen;
    masked_seen = 1'b0;
    plain_seen  = 1'b0;
    for (int i = 0; i < N; i++) begin
      masked_gnt[i] = masked_req[i] && !masked_seen;
      plain_gnt[i]  = req[i] && !plain_seen;
      masked_seen   = masked_seen || masked_req[i];
      plain_seen    = plain_seen || req[i];
    end
  end

  assign gnt = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign gnt_valid = (req != '0);

  // Encode the winner and look up its weight
  always_comb begin
    gnt_index  = '0;
    gnt_weight = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_index  = gnt_index | INDEX_WIDTH'(i);
        gnt_weight = gnt_weight | weight[i];
      end
    end
  end

  // Positions after the winner
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < N; i++) begin
      above_gnt[i] = seen;
      seen = seen || gnt[i];
    end
  end

  // Weight 0 counts as 1 so that no requester starves. The limit is taken at
  // the first grant of a turn, so a weight change waits for the next round.
  assign continuing = in_turn_q && ((gnt & holder_q) != '0);
  assign turn_limit = continuing ? limit_q : ((gnt_weight == '0) ? WEIGHT_WIDTH'(1) : gnt_weight);
  assign turn_used = continuing ? used_q : '0;
  assign last_grant = ({1'b0, turn_used} + 1'b1) >= {1'b0, turn_limit};
  assign take = advance && gnt_valid;

  // Stay on the winner until its turn is used up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q    <= '1;
      holder_q  <= '0;
      in_turn_q <= 1'b0;
      used_q    <= '0;
      limit_q   <= '0;
    end else begin
      if (take) begin
        mask_q    <= last_grant ? above_gnt : (above_gnt | gnt);
        holder_q  <= gnt;
        in_turn_q <= !last_grant;
        used_q    <= turn_used + 1'b1;
        limit_q   <= turn_limit;
      end
    end
  end

endmodule
