// Round-robin arbiter

module ats_arb_rr #(
    parameter int N = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    output logic [          N-1:0] gnt,
    output logic [INDEX_WIDTH-1:0] gnt_index,
    output logic                   gnt_valid
);

  // Requesters at or after the pointer
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic [N-1:0] above_gnt;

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

  // Encode the winner
  always_comb begin
    gnt_index = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) gnt_index = gnt_index | INDEX_WIDTH'(i);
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

  // Move the pointer past a taken grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else begin
      if (advance && gnt_valid) mask_q <= above_gnt;
    end
  end

endmodule
