// Arbiter testbench

module ats_arb_tb
  import ats_common_tb_pkg::*;
;

  localparam int MAX_CYCLES = 200000;
  localparam int WRR_N = 5;
  localparam int WEIGHT_WIDTH = 4;
  localparam int TREE_A_N = 80;
  localparam int TREE_B_N = 40;
  localparam int TREE_C_N = 512;
  localparam int GROUP = 16;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int errors;
  int checks;
  tb_random rng;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Round-robin arbiters
  logic [0:0] rr1_req;
  logic rr1_advance;
  logic [0:0] rr1_gnt;
  logic [0:0] rr1_index;
  logic rr1_valid;

  ats_arb_rr #(
      .N(1)
  ) u_rr1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rr1_req),
      .advance  (rr1_advance),
      .gnt      (rr1_gnt),
      .gnt_index(rr1_index),
      .gnt_valid(rr1_valid)
  );

  logic [4:0] rr5_req;
  logic rr5_advance;
  logic [4:0] rr5_gnt;
  logic [2:0] rr5_index;
  logic rr5_valid;

  ats_arb_rr #(
      .N(5)
  ) u_rr5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rr5_req),
      .advance  (rr5_advance),
      .gnt      (rr5_gnt),
      .gnt_index(rr5_index),
      .gnt_valid(rr5_valid)
  );

  logic [15:0] rr16_req;
  logic rr16_advance;
  logic [15:0] rr16_gnt;
  logic [3:0] rr16_index;
  logic rr16_valid;

  ats_arb_rr #(
      .N(16)
  ) u_rr16 (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rr16_req),
      .advance  (rr16_advance),
      .gnt      (rr16_gnt),
      .gnt_index(rr16_index),
      .gnt_valid(rr16_valid)
  );

  // Weighted arbiter
  logic [WRR_N-1:0] wrr_req;
  logic [WRR_N-1:0][WEIGHT_WIDTH-1:0] wrr_weight;
  logic wrr_advance;
  logic [WRR_N-1:0] wrr_gnt;
  logic [2:0] wrr_index;
  logic wrr_valid;

  ats_arb_wrr #(
      .N           (WRR_N),
      .WEIGHT_WIDTH(WEIGHT_WIDTH)
  ) u_wrr (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (wrr_req),
      .weight   (wrr_weight),
      .advance  (wrr_advance),
      .gnt      (wrr_gnt),
      .gnt_index(wrr_index),
      .gnt_valid(wrr_valid)
  );

  // Tree arbiters
  logic [TREE_A_N-1:0] tree_a_req;
  logic tree_a_advance;
  logic tree_a_stall;
  logic tree_a_valid;
  logic [6:0] tree_a_index;

  ats_arb_rr_tree #(
      .N    (TREE_A_N),
      .GROUP(GROUP)
  ) u_tree_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (tree_a_req),
      .advance  (tree_a_advance),
      .stall    (tree_a_stall),
      .gnt_valid(tree_a_valid),
      .gnt_index(tree_a_index)
  );

  logic [TREE_B_N-1:0] tree_b_req;
  logic tree_b_advance;
  logic tree_b_stall;
  logic tree_b_valid;
  logic [5:0] tree_b_index;

  ats_arb_rr_tree #(
      .N    (TREE_B_N),
      .GROUP(GROUP)
  ) u_tree_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (tree_b_req),
      .advance  (tree_b_advance),
      .stall    (tree_b_stall),
      .gnt_valid(tree_b_valid),
      .gnt_index(tree_b_index)
  );

  logic [TREE_C_N-1:0] tree_c_req;
  logic tree_c_advance;
  logic tree_c_stall;
  logic tree_c_valid;
  logic [8:0] tree_c_index;

  ats_arb_rr_tree #(
      .N    (TREE_C_N),
      .GROUP(GROUP)
  ) u_tree_c (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (tree_c_req),
      .advance  (tree_c_advance),
      .stall    (tree_c_stall),
      .gnt_valid(tree_c_valid),
      .gnt_index(tree_c_index)
  );

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Round-robin reference: first requester from the pointer on
  function automatic int rr_expected(int n, logic [15:0] req, int pointer);
    for (int k = 0; k < n; k++) begin
      int i;
      i = (pointer + k) % n;
      if (req[i]) return i;
    end
    return -1;
  endfunction

  // Exact behaviour of one round-robin arbiter under random traffic
  task automatic check_rr(int n, int cycles);
    int pointer;
    int expected;
    int grants;
    logic [15:0] req;
    logic advance;
    pointer = 0;
    grants  = 0;
    $display("rr%0d: random traffic against the reference", n);
    repeat (cycles) begin
      @(negedge clk);
      req = 16'(rng.next()) & 16'((1 << n) - 1);
      if (rng.chance(20)) req = '0;
      advance = rng.chance(70);
      case (n)
        1: begin
          rr1_req = req[0:0];
          rr1_advance = advance;
        end
        5: begin
          rr5_req = req[4:0];
          rr5_advance = advance;
        end
        default: begin
          rr16_req = req;
          rr16_advance = advance;
        end
      endcase
      #1;
      expected = rr_expected(n, req, pointer);
      checks++;
      case (n)
        1: begin
          if (rr1_valid !== (expected >= 0) || (expected >= 0 && (rr1_index !== 1'(expected) || rr1_gnt !== 1'b1)))
            fail($sformatf("rr1: grant %b, expected %0d", rr1_gnt, expected));
        end
        5: begin
          if (rr5_valid !== (expected >= 0) || (expected >= 0 && (rr5_index !== 3'(expected) || rr5_gnt !== 5'(1 << expected))))
            fail($sformatf("rr5: grant %b index %0d, expected %0d", rr5_gnt, rr5_index, expected));
        end
        default: begin
          if (rr16_valid !== (expected >= 0) || (expected >= 0 && (rr16_index !== 4'(expected) || rr16_gnt !== 16'(1 << expected))))
            fail($sformatf("rr16: grant %b index %0d, expected %0d", rr16_gnt, rr16_index, expected
                 ));
        end
      endcase
      if (advance && expected >= 0) begin
        pointer = (expected + 1) % n;
        grants++;
      end
    end
    if (grants < cycles / 5) fail($sformatf("rr%0d: only %0d grants", n, grants));
  endtask

  // Equal shares with every requester asking
  task automatic check_rr16_fairness(int rounds);
    int count[16];
    $display("rr16: fairness with all requesting");
    foreach (count[i]) count[i] = 0;
    repeat (16 * rounds) begin
      @(negedge clk);
      rr16_req = '1;
      rr16_advance = 1'b1;
      #1;
      count[rr16_index]++;
    end
    foreach (count[i]) begin
      checks++;
      if (count[i] != rounds)
        fail($sformatf("rr16: requester %0d got %0d of %0d", i, count[i], rounds));
    end
    @(negedge clk);
    rr16_advance = 1'b0;
  endtask

  // Weighted shares, weight 0 counting as 1
  function automatic int effective_weight(logic [WEIGHT_WIDTH-1:0] weight);
    return (weight == 0) ? 1 : int'(weight);
  endfunction

  task automatic wrr_shares(int rounds, string label);
    int count[WRR_N];
    int sum;
    sum = 0;
    foreach (count[i]) begin
      count[i] = 0;
      sum += effective_weight(wrr_weight[i]);
    end
    repeat (sum * rounds) begin
      @(negedge clk);
      wrr_req = '1;
      wrr_advance = 1'b1;
      #1;
      count[wrr_index]++;
    end
    foreach (count[i]) begin
      int expected;
      int weight;
      weight   = effective_weight(wrr_weight[i]);
      expected = weight * rounds;
      checks++;
      $display("wrr %s: requester %0d weight %0d got %0d of %0d grants, expected %0d", label, i,
               wrr_weight[i], count[i], sum * rounds, expected);
      if (count[i] < expected - weight || count[i] > expected + weight)
        fail($sformatf("wrr %s: requester %0d share %0d, expected %0d", label, i, count[i], expected
             ));
    end
  endtask

  // Exact behaviour of the weighted arbiter under random traffic
  task automatic check_wrr_random(int cycles);
    int pointer;
    int holder;
    int used;
    int limit;
    bit in_turn;
    int winner;
    int turn_used;
    int turn_limit;
    logic advance;
    logic [WRR_N-1:0] req;
    pointer = 0;
    in_turn = 0;
    holder  = 0;
    used    = 0;
    limit   = 0;
    $display("wrr: random traffic against the reference");
    repeat (cycles) begin
      @(negedge clk);
      req = WRR_N'(rng.next());
      advance = rng.chance(60);
      if (rng.chance(3)) begin
        for (int i = 0; i < WRR_N; i++) begin
          wrr_weight[i] = WEIGHT_WIDTH'(rng.range(0, 5));
        end
      end
      wrr_req = req;
      wrr_advance = advance;
      #1;
      winner = -1;
      for (int k = 0; k < WRR_N; k++) begin
        if (winner < 0 && req[(pointer+k)%WRR_N]) winner = (pointer + k) % WRR_N;
      end
      checks++;
      if (wrr_valid !== (winner >= 0) || (winner >= 0 && (wrr_index !== 3'(winner) || wrr_gnt !== WRR_N'(1 << winner))))
        fail($sformatf("wrr: grant %0d, expected %0d", wrr_index, winner));
      if (advance && winner >= 0) begin
        if (in_turn && winner == holder) begin
          turn_used  = used;
          turn_limit = limit;
        end else begin
          turn_used  = 0;
          turn_limit = effective_weight(wrr_weight[winner]);
        end
        if (turn_used + 1 >= turn_limit) begin
          pointer = (winner + 1) % WRR_N;
          in_turn = 0;
        end else begin
          pointer = winner;
          in_turn = 1;
        end
        holder = winner;
        used   = turn_used + 1;
        limit  = turn_limit;
      end
    end
  endtask

  // Equal shares per group and per member, one grant a cycle
  task automatic tree_shares(bit second, int rounds);
    int count  [TREE_A_N];
    int n;
    int grants;
    int size;
    int groups;
    n = second ? TREE_B_N : TREE_A_N;
    groups = (n + GROUP - 1) / GROUP;
    $display("tree%0d: fairness with all requesting", n);
    foreach (count[i]) count[i] = 0;
    grants = 0;
    @(negedge clk);
    if (second) tree_b_req = '1;
    else tree_a_req = '1;
    @(negedge clk);
    repeat (groups * GROUP * rounds) begin
      if (second) tree_b_advance = 1'b1;
      else tree_a_advance = 1'b1;
      #1;
      if (second ? tree_b_valid : tree_a_valid) begin
        count[second?int'(tree_b_index) : int'(tree_a_index)]++;
        grants++;
      end
      @(negedge clk);
    end
    tree_a_advance = 1'b0;
    tree_b_advance = 1'b0;
    tree_a_req = '0;
    tree_b_req = '0;
    checks++;
    if (grants != groups * GROUP * rounds)
      fail($sformatf("tree%0d: %0d grants in %0d cycles", n, grants, groups * GROUP * rounds));
    for (int i = 0; i < n; i++) begin
      int expected;
      size = (n - (i / GROUP) * GROUP < GROUP) ? n - (i / GROUP) * GROUP : GROUP;
      expected = rounds * GROUP / size;
      checks++;
      if (count[i] < expected - 1 || count[i] > expected + 1)
        fail($sformatf("tree%0d: requester %0d got %0d, expected %0d", n, i, count[i], expected));
    end
  endtask

  // Random sticky requests with drops, stalls and stale grants
  task automatic check_tree_random(int cycles);
    localparam int BOUND = GROUP * ((TREE_C_N + GROUP - 1) / GROUP);
    logic [TREE_C_N-1:0] req;
    int waited[TREE_C_N];
    int taken;
    int stale;
    int worst;
    req   = '0;
    taken = 0;
    stale = 0;
    worst = 0;
    foreach (waited[i]) waited[i] = 0;
    $display("tree%0d: random traffic, bound %0d grants", TREE_C_N, BOUND);
    repeat (cycles) begin
      logic stall;
      logic advance;
      @(negedge clk);
      stall = rng.chance(10);
      advance = rng.chance(80);
      tree_c_stall = stall;
      tree_c_advance = advance;
      #1;
      if (tree_c_valid && advance && !stall) begin
        taken++;
        if (!req[tree_c_index]) begin
          stale++;
        end else begin
          if (waited[tree_c_index] > worst) worst = waited[tree_c_index];
          req[tree_c_index] = 1'b0;
          waited[tree_c_index] = 0;
        end
        foreach (waited[i]) begin
          if (req[i]) waited[i]++;
          if (waited[i] > BOUND) begin
            fail($sformatf("tree%0d: requester %0d passed over %0d times", TREE_C_N, i, waited[i]));
            waited[i] = 0;
          end
        end
      end
      // New requests and rare withdrawals
      for (int i = 0; i < TREE_C_N; i++) begin
        if (!req[i] && rng.chance(2)) req[i] = 1'b1;
        else if (req[i] && rng.chance(1)) begin
          req[i] = 1'b0;
          waited[i] = 0;
        end
      end
      @(posedge clk);
      #1 tree_c_req = req;
    end
    $display("tree%0d: %0d grants taken, %0d stale, longest wait %0d grants", TREE_C_N, taken,
             stale, worst);
    checks++;
    if (taken < cycles / 2 || stale == 0) fail("tree: expected activity missing");
    tree_c_req = '0;
    tree_c_advance = 1'b0;
    tree_c_stall = 1'b0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rng = new(plusarg_seed(1));
    rr1_req = '0;
    rr1_advance = 1'b0;
    rr5_req = '0;
    rr5_advance = 1'b0;
    rr16_req = '0;
    rr16_advance = 1'b0;
    wrr_req = '0;
    wrr_advance = 1'b0;
    tree_a_req = '0;
    tree_a_advance = 1'b0;
    tree_a_stall = 1'b0;
    tree_b_req = '0;
    tree_b_advance = 1'b0;
    tree_b_stall = 1'b0;
    tree_c_req = '0;
    tree_c_advance = 1'b0;
    tree_c_stall = 1'b0;
    wrr_weight[0] = 4'd1;
    wrr_weight[1] = 4'd2;
    wrr_weight[2] = 4'd3;
    wrr_weight[3] = 4'd4;
    wrr_weight[4] = 4'd0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    $display("reset released");

    // Round robin
    check_rr(1, 200);
    check_rr(5, 2000);
    check_rr(16, 3000);
    check_rr16_fairness(20);

    // Weighted round robin, with a weight change in mid-run
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    $display("wrr: shares with weights 1 2 3 4 0");
    wrr_shares(40, "first");
    // Change the weights seven grants into a round
    repeat (7) begin
      @(negedge clk);
      wrr_advance = 1'b1;
    end
    @(negedge clk);
    wrr_weight[0] = 4'd5;
    wrr_weight[1] = 4'd1;
    wrr_weight[2] = 4'd0;
    wrr_weight[3] = 4'd2;
    wrr_weight[4] = 4'd7;
    wrr_advance   = 1'b0;
    $display("wrr: weights changed to 5 1 0 2 7 in mid-round");
    wrr_shares(1, "settle");
    wrr_shares(40, "second");
    @(negedge clk);
    wrr_advance = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    check_wrr_random(4000);

    // Trees
    tree_shares(1'b0, 20);
    tree_shares(1'b1, 20);
    check_tree_random(6000);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks < 1000) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
  end

endmodule
