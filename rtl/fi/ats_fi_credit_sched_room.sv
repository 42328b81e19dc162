// Credit scheduler counts and rooms

module ats_fi_credit_sched_room
  import ats_pkg::*;
  import ats_fi_credit_sched_pkg::*;
#(
    parameter int NUM_PLANES = 8
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // Only the credit limits of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fi_cfg_t                                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [ NUM_PLANES-1:0]                       link_up,
    // credit given back
    input  logic                                            return_valid,
    input  logic    [CLASS_WIDTH-1:0]                       return_class,
    input  logic    [        CNT-1:0]                       return_amount,
    input  logic                                            release_valid,
    input  logic    [CLASS_WIDTH-1:0]                       release_class,
    input  logic    [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] egress_credit_occupancy,
    // decision of the check stage, with its class one-hot
    input  logic                                            decide_grant,
    input  logic                                            decide_flush,
    input  logic                                            decide_take_req,
    input  logic    [        CNT-1:0]                       decide_amount,
    input  logic    [        CNT-1:0]                       decide_req_amount,
    input  logic    [        CNT-1:0]                       decide_end_amount,
    input  logic    [        CNT-1:0]                       decide_release,
    input  logic    [NUM_CLASSES-1:0]                       decide_class,
    // rooms and limits for the next decision
    output logic    [ ROOM_WIDTH-1:0]                       pool_room,
    output logic    [ ROOM_WIDTH-1:0]                       total_room,
    output logic    [NUM_CLASSES-1:0][      ROOM_WIDTH-1:0] class_room,
    output logic    [NUM_CLASSES-1:0][             CNT-1:0] static_limit,
    output logic                                            limit_wake,
    output logic                                            count_underflow
);

  // Accounting
  logic [USED_WIDTH-1:0] pool_used_q;
  logic [NUM_CLASSES-1:0][USED_WIDTH-1:0] class_out_q;
  logic signed [ROOM_WIDTH-1:0] pool_room_q;
  logic signed [ROOM_WIDTH-1:0] total_room_q;
  logic signed [ROOM_WIDTH-1:0] class_room_q[NUM_CLASSES];
  logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] occupancy_q;
  logic [CELL_COUNT_WIDTH+2:0] occupancy_sum_q;
  logic release_pool_valid_q;
  logic [CNT:0] release_pool_q;
  logic [NUM_CLASSES-1:0][CNT:0] release_class_q;

  // Pool of the UP plane links
  localparam int POOL_WIDTH = CNT + $clog2(NUM_PLANES + 1);
  logic [$clog2(NUM_PLANES+1)-1:0] links_up_q;
  logic [POOL_WIDTH-1:0] pool_limit_q;

  // Count the UP plane links and scale the pool by them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      links_up_q   <= '0;
      pool_limit_q <= '0;
    end else begin
      logic [$clog2(NUM_PLANES+1)-1:0] count;
      count = '0;
      for (int plane = 0; plane < NUM_PLANES; plane++) count = count + link_up[plane];
      links_up_q   <= count;
      pool_limit_q <= POOL_WIDTH'(cfg.credit_pool) * POOL_WIDTH'(links_up_q);
    end
  end

  // Wake every parked flow for a while after a limit or the pool changes.
  // The wake outlasts the two steps of the static limits and the checks
  // already past them, so a check that read the old limit cannot park a
  // flow after its wake.
  localparam int LIMIT_WAKE_CYCLES = 8;
  typedef struct packed {
    logic [POOL_WIDTH-1:0]           pool;
    logic [CNT-1:0]                  total;
    logic [CNT-1:0]                  cap;
    logic [NUM_CLASSES-1:0][CNT-1:0] class_limit;
  } limit_set_t;

  limit_set_t limit_now;
  limit_set_t limit_seen_q;
  logic [3:0] limit_wake_count_q;

  assign limit_now = '{
          pool: pool_limit_q,
          total: cfg.total_limit,
          cap: cfg.source_cap,
          class_limit: cfg.class_limit
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_seen_q       <= '0;
      limit_wake_count_q <= '0;
    end else begin
      if (limit_now != limit_seen_q) begin
        limit_seen_q       <= limit_now;
        limit_wake_count_q <= 4'(LIMIT_WAKE_CYCLES);
      end else if (limit_wake_count_q != '0) begin
        limit_wake_count_q <= limit_wake_count_q - 1'b1;
      end
    end
  end

  assign limit_wake = limit_wake_count_q != '0;

  // Lowest of the pool, the total limit, the source cap and the class limit,
  // per class, taken from the configuration in two steps
  logic [CNT-1:0] shared_limit_q;
  logic [NUM_CLASSES-1:0][CNT-1:0] own_limit_q;
  logic [NUM_CLASSES-1:0][CNT-1:0] static_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_limit_q <= '0;
      own_limit_q    <= '0;
      static_limit_q <= '0;
    end else begin
      shared_limit_q <= (POOL_WIDTH'(cfg.total_limit) < pool_limit_q) ? cfg.total_limit :
          CNT'(pool_limit_q);
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        own_limit_q[traffic_class] <= (cfg.class_limit[traffic_class] < cfg.source_cap) ?
            cfg.class_limit[traffic_class] : cfg.source_cap;
        static_limit_q[traffic_class] <= (own_limit_q[traffic_class] < shared_limit_q) ?
            own_limit_q[traffic_class] : shared_limit_q;
      end
    end
  end

  assign static_limit = static_limit_q;

  // Releases and occupancy, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pool_valid_q <= 1'b0;
      release_pool_q       <= '0;
      release_class_q      <= '0;
      occupancy_q          <= '0;
      occupancy_sum_q      <= '0;
    end else begin
      logic [CELL_COUNT_WIDTH+2:0] sum;
      release_pool_valid_q <= return_valid || release_valid;
      if (return_valid || release_valid || release_pool_valid_q) begin
        release_pool_q <= (return_valid ? (CNT + 1)'(return_amount) : '0) +
            (CNT + 1)'(release_valid);
        for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
          release_class_q[traffic_class] <=
              ((return_valid && return_class == CLASS_WIDTH'(traffic_class)) ?
               (CNT + 1)'(return_amount) : '0) +
              (CNT + 1)'(release_valid && release_class == CLASS_WIDTH'(traffic_class));
        end
      end
      if (occupancy_q != egress_credit_occupancy) occupancy_q <= egress_credit_occupancy;
      sum = '0;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        sum = sum + (CELL_COUNT_WIDTH + 3)'(occupancy_q[traffic_class]);
      end
      if (sum != occupancy_sum_q) occupancy_sum_q <= sum;
    end
  end

  // Counts and rooms. The part of each room that does not depend on the
  // decision is summed alongside it, and the decision only subtracts.
  logic        [ USED_WIDTH-1:0]                 delta;
  logic        [ ROOM_WIDTH-1:0]                 room_change;
  logic signed [ ROOM_WIDTH-1:0]                 pool_room_base;
  logic signed [ ROOM_WIDTH-1:0]                 total_room_base;
  logic signed [ ROOM_WIDTH-1:0]                 class_room_base [NUM_CLASSES];
  logic        [ USED_WIDTH-1:0]                 pool_used_base;
  logic        [NUM_CLASSES-1:0][USED_WIDTH-1:0] class_out_base;

  always_comb begin
    delta = '0;
    if (decide_grant) delta = USED_WIDTH'(decide_amount);
    else if (decide_flush) delta = -USED_WIDTH'(decide_release);
  end

  // The rooms add the negated delta, chosen from values negated ahead of the
  // decision, in a prefix adder. A plain subtract after the decision became a
  // ripple chain and missed the clock.
  function automatic logic [ROOM_WIDTH-1:0] sum_tree(input logic [ROOM_WIDTH-1:0] a,
                                                     input logic [ROOM_WIDTH-1:0] b);
    logic [ROOM_WIDTH-1:0] carry_generate;
    logic [ROOM_WIDTH-1:0] carry_propagate;
    carry_generate  = a & b;
    carry_propagate = a ^ b;
    for (int step = 1; step < ROOM_WIDTH; step *= 2) begin
      for (int i = ROOM_WIDTH - 1; i >= step; i--) begin
        carry_generate[i]  = carry_generate[i] || (carry_propagate[i] && carry_generate[i-step]);
        carry_propagate[i] = carry_propagate[i] && carry_propagate[i-step];
      end
    end
    return (a ^ b) ^ {carry_generate[ROOM_WIDTH-2:0], 1'b0};
  endfunction

  always_comb begin
    logic [ROOM_WIDTH-1:0] req_taken;
    logic [ROOM_WIDTH-1:0] end_taken;
    req_taken   = -ROOM_WIDTH'(decide_req_amount);
    end_taken   = -ROOM_WIDTH'(decide_end_amount);
    room_change = '0;
    if (decide_grant) room_change = decide_take_req ? req_taken : end_taken;
    else if (decide_flush) room_change = ROOM_WIDTH'(decide_release);
  end

  always_comb begin
    logic [USED_WIDTH-1:0] release_pool;
    release_pool = release_pool_valid_q ? USED_WIDTH'(release_pool_q) : '0;
    pool_used_base = pool_used_q - release_pool;
    pool_room_base = $signed(ROOM_WIDTH'(pool_limit_q)) - $signed(ROOM_WIDTH'(pool_used_q)) +
        $signed(ROOM_WIDTH'(release_pool));
    total_room_base = $signed(ROOM_WIDTH'(cfg.total_limit)) - $signed(ROOM_WIDTH'(pool_used_q)) -
        $signed(ROOM_WIDTH'(occupancy_sum_q)) + $signed(ROOM_WIDTH'(release_pool));
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      logic [USED_WIDTH-1:0] class_release;
      class_release = release_pool_valid_q ? USED_WIDTH'(release_class_q[traffic_class]) : '0;
      class_out_base[traffic_class] = class_out_q[traffic_class] - class_release;
      class_room_base[traffic_class] = $signed(ROOM_WIDTH'(cfg.class_limit[traffic_class])) -
          $signed(ROOM_WIDTH'(class_out_q[traffic_class])) -
          $signed(ROOM_WIDTH'(occupancy_q[traffic_class])) + $signed(ROOM_WIDTH'(class_release));
    end
  end

  // Only the class of the decided flow takes the change, so it is summed once
  // for that class, which keeps the decision's fan-out small. Its count after
  // a grant of either target or a flush is summed alongside the decision,
  // which then only selects one.
  logic        [USED_WIDTH-1:0] decided_out;
  logic signed [ROOM_WIDTH-1:0] decided_room;

  always_comb begin
    logic        [USED_WIDTH-1:0] out_base;
    logic        [USED_WIDTH-1:0] out_req;
    logic        [USED_WIDTH-1:0] out_end;
    logic        [USED_WIDTH-1:0] out_flush;
    logic signed [ROOM_WIDTH-1:0] room_base;
    out_base  = '0;
    room_base = '0;
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      if (decide_class[traffic_class]) begin
        out_base  = out_base | class_out_base[traffic_class];
        room_base = room_base | class_room_base[traffic_class];
      end
    end
    out_req = out_base + USED_WIDTH'(decide_req_amount);
    out_end = out_base + USED_WIDTH'(decide_end_amount);
    out_flush = out_base - USED_WIDTH'(decide_release);
    decided_out = out_base;
    if (decide_grant) decided_out = decide_take_req ? out_req : out_end;
    else if (decide_flush) decided_out = out_flush;
    decided_room = sum_tree(room_base, room_change);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_used_q  <= '0;
      class_out_q  <= '0;
      pool_room_q  <= '0;
      total_room_q <= '0;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        class_room_q[traffic_class] <= '0;
      end
    end else begin
      pool_used_q  <= pool_used_base + delta;
      pool_room_q  <= sum_tree(pool_room_base, room_change);
      total_room_q <= sum_tree(total_room_base, room_change);
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        if (decide_class[traffic_class]) begin
          class_out_q[traffic_class]  <= decided_out;
          class_room_q[traffic_class] <= decided_room;
        end else begin
          class_out_q[traffic_class]  <= class_out_base[traffic_class];
          class_room_q[traffic_class] <= class_room_base[traffic_class];
        end
      end
    end
  end

  assign pool_room  = pool_room_q;
  assign total_room = total_room_q;
  always_comb begin
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      class_room[traffic_class] = class_room_q[traffic_class];
    end
  end

  // Flag a pool or class count below zero, which only lost conservation causes
  logic class_below_zero;

  always_comb begin
    class_below_zero = 1'b0;
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      class_below_zero |= class_out_q[traffic_class][USED_WIDTH-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_underflow <= 1'b0;
    else count_underflow <= pool_used_q[USED_WIDTH-1] || class_below_zero;
  end

endmodule
