// Scheduler flag set with a round-robin scanner

module ats_fi_voq_sched_set #(
    parameter int N = 520,
    parameter int SETS = 2,
    parameter int INDEX_WIDTH = $clog2(N)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [       SETS-1:0]                  set_valid,
    input  logic [       SETS-1:0][INDEX_WIDTH-1:0] set_index,
    output logic                                    pick_valid,
    output logic [INDEX_WIDTH-1:0]                  pick_index,
    input  logic                                    pick_take,
    output logic [          N-1:0]                  flags
);

  localparam int WORD = 16;
  localparam int WORDS = (N + WORD - 1) / WORD;
  localparam int WORD_INDEX_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int PADDED = WORDS * WORD;

  logic [                    PADDED-1:0] flags_q;
  logic [                    PADDED-1:0] set_mask;
  logic [                    PADDED-1:0] clear_mask;
  logic [(1<<WORD_INDEX_WIDTH)*WORD-1:0] flags_padded;
  logic [          WORD_INDEX_WIDTH-1:0] word_q;
  logic [                           3:0] low_q;
  logic [                      WORD-1:0] word;
  logic [                      WORD-1:0] ahead;
  logic [                           3:0] first_index;
  logic [          WORD_INDEX_WIDTH-1:0] next_word;

  always_comb begin
    set_mask = '0;
    for (int s = 0; s < SETS; s++) begin
      if (set_valid[s]) set_mask[set_index[s]] = 1'b1;
    end
  end

  // First flag at or after the pointer, within the pointer's word
  assign flags_padded = ((1 << WORD_INDEX_WIDTH) * WORD)'(flags_q);
  assign word = flags_padded[word_q*WORD+:WORD];

  always_comb begin
    for (int i = 0; i < WORD; i++) ahead[i] = word[i] && (4'(i) >= low_q);
    first_index = '0;
    for (int i = WORD - 1; i >= 0; i--) if (ahead[i]) first_index = 4'(i);
  end

  assign pick_valid = (ahead != '0);
  assign pick_index = INDEX_WIDTH'({word_q, first_index});
  assign next_word  = (word_q == WORD_INDEX_WIDTH'(WORDS - 1)) ? '0 : word_q + 1'b1;

  always_comb begin
    clear_mask = '0;
    if (pick_valid && pick_take) clear_mask[pick_index] = 1'b1;
  end

  // Step past each offered flag whether taken or not, so that one flag the
  // taker cannot serve yet blocks nobody. A set in the cycle of the take wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
      word_q  <= '0;
      low_q   <= '0;
    end else begin
      flags_q <= (flags_q & ~clear_mask) | set_mask;
      if (!pick_valid || first_index == 4'(WORD - 1)) begin
        word_q <= next_word;
        low_q  <= '0;
      end else begin
        low_q <= first_index + 1'b1;
      end
    end
  end

  assign flags = flags_q[N-1:0];

endmodule
