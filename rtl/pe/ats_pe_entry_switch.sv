// PE control entry switch

module ats_pe_entry_switch
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int INPUT_DEPTH = 4,
    parameter int OUTPUT_DEPTH = 8
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // addressed entries received on each link
    input  logic        [NUM_LINKS-1:0] link_switch_entry_valid,
    input  ctrl_entry_t [NUM_LINKS-1:0] link_switch_entry,
    // routes and output link state
    input  pe_route_t   [   MAX_FI-1:0] route_switch_table,
    input  logic        [NUM_LINKS-1:0] link_switch_up,
    // entries to send on each link
    output logic        [NUM_LINKS-1:0] switch_link_entry_valid,
    output ctrl_entry_t [NUM_LINKS-1:0] switch_link_entry,
    input  logic        [NUM_LINKS-1:0] link_switch_entry_ready,
    // drops per input (no route or output down, input queue full) and per output
    output logic        [NUM_LINKS-1:0] switch_route_drop,
    output logic        [NUM_LINKS-1:0] switch_overflow_drop,
    output logic        [NUM_LINKS-1:0] switch_queue_drop
);

  localparam int LINK_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int ARB_GROUP = 16;
  localparam int INPUT_COUNT_WIDTH = $clog2(INPUT_DEPTH + 1);
  localparam int BODY_DEPTH = INPUT_DEPTH - 1;
  localparam int BODY_INDEX_WIDTH = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;
  localparam logic [BODY_INDEX_WIDTH-1:0] LAST_BODY = BODY_INDEX_WIDTH'(BODY_DEPTH - 1);

  typedef struct packed {
    logic [LINK_INDEX_WIDTH-1:0] out_link;
    ctrl_entry_t                 entry;
  } routed_entry_t;

  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0] in_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_LINKS-1:0] in_pop;
  ctrl_entry_t [NUM_LINKS-1:0] in_head;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] in_request;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] grant_to_input;

  // Input side: look up the destination FI and queue the entry
  logic [MAX_LINKS-1:0] up_all;

  assign up_all = MAX_LINKS'(link_switch_up);

  // Check the route of every FI once, beside the lookups of the inputs
  logic [MAX_FI-1:0] route_ok;

  always_comb begin
    for (int fi = 0; fi < MAX_FI; fi++) begin
      route_ok[fi] = route_switch_table[fi].valid &&
          (int'(route_switch_table[fi].out_link) < NUM_LINKS) &&
          up_all[route_switch_table[fi].out_link];
    end
  end

  for (genvar in = 0; in < NUM_LINKS; in++) begin : gen_input
    // Only the destination is read here
    /* verilator lint_off UNUSEDSIGNAL */
    addr_entry_t body;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LINK_ID_WIDTH-1:0] route_link;
    logic routable;
    logic push;
    logic push_ready;
    routed_entry_t push_data;
    logic [INPUT_COUNT_WIDTH-1:0] count_q;
    logic accept;
    logic to_head;
    logic body_valid;
    routed_entry_t body_data;
    logic head_free;
    ctrl_entry_t pop_entry;
    logic [NUM_LINKS-1:0] push_request;
    logic [NUM_LINKS-1:0] accept_request;
    logic [NUM_LINKS-1:0] body_request;
    logic [NUM_LINKS-1:0] pop_request;
    ctrl_entry_t head_q;
    logic [NUM_LINKS-1:0] head_request_q;
    routed_entry_t body_q[BODY_DEPTH];
    logic [BODY_INDEX_WIDTH-1:0] body_write_q;
    logic [BODY_INDEX_WIDTH-1:0] body_read_q;
    logic entry_valid_q;
    logic push_q;
    ctrl_entry_t entry_q;
    logic [LINK_INDEX_WIDTH-1:0] out_link_q;
    logic [NUM_LINKS-1:0] route_request;
    logic emptied;
    logic [NUM_LINKS-1:0] pass_request_q;

    // Look up the route of each received entry, check it, and register the
    // entry with its route, because the lookup and the queue control behind
    // it are too long for one cycle. A route changed in that cycle may still
    // steer the entry.
    assign body = addr_entry_t'(link_switch_entry[in].body);
    assign route_link = route_switch_table[body.dst_fi].out_link;
    assign routable = link_switch_entry[in].entry_type[3] && route_ok[body.dst_fi];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid_q <= 1'b0;
        push_q        <= 1'b0;
      end else begin
        entry_valid_q <= link_switch_entry_valid[in];
        push_q        <= link_switch_entry_valid[in] && routable;
      end
    end

    always_ff @(posedge clk) begin
      if (link_switch_entry_valid[in]) begin
        entry_q <= link_switch_entry[in];
        out_link_q <= LINK_INDEX_WIDTH'(route_link);
      end
    end

    assign push = push_q;
    assign push_data = '{
            out_link: out_link_q,
            entry: entry_q
        };

    // Register the drop flags, which only count, to keep the route lookup
    // off the statistics inputs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        switch_route_drop[in]    <= 1'b0;
        switch_overflow_drop[in] <= 1'b0;
      end else begin
        switch_route_drop[in]    <= entry_valid_q && !push_q;
        switch_overflow_drop[in] <= push && !push_ready;
      end
    end

    // Keep the queue head in its own register with its output decoded, so
    // the arbiters start from flops. The rest of the queue sits behind it,
    // and together they hold INPUT_DEPTH entries, as one FIFO would. This
    // needs an INPUT_DEPTH of two or more.
    assign push_ready = (count_q != INPUT_COUNT_WIDTH'(INPUT_DEPTH));
    assign accept = push && push_ready;
    assign to_head = (count_q == '0) || (in_pop[in] && count_q == INPUT_COUNT_WIDTH'(1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        if (accept != in_pop[in]) count_q <= accept ? count_q + 1'b1 : count_q - 1'b1;
      end
    end

    // Rest of the queue. The input is written into the free slot behind a
    // taken head in every cycle that the queue has room, accepted or not,
    // also when it moves straight to the head, so that the write waits
    // neither for the route lookup nor for the arbiters. The write pointer
    // moves only for an entry that stays behind the head.
    always_ff @(posedge clk) begin
      for (int slot = 0; slot < BODY_DEPTH; slot++) begin
        if (push_ready && count_q != '0 && body_write_q == BODY_INDEX_WIDTH'(slot)) begin
          body_q[slot] <= push_data;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        body_write_q <= '0;
        body_read_q  <= '0;
      end else begin
        if (accept && !to_head) begin
          body_write_q <= (body_write_q == LAST_BODY) ? '0 : body_write_q + 1'b1;
        end
        if (in_pop[in] && body_valid) begin
          body_read_q <= (body_read_q == LAST_BODY) ? '0 : body_read_q + 1'b1;
        end
      end
    end

    assign body_valid = (count_q > INPUT_COUNT_WIDTH'(1));

    always_comb begin
      body_data = '0;
      for (int slot = 0; slot < BODY_DEPTH; slot++) begin
        if (body_read_q == BODY_INDEX_WIDTH'(slot)) body_data = body_q[slot];
      end
    end

    // Refill the head from the rest of the queue, or straight from the
    // input. An empty head takes the input in every cycle, because it is
    // not read until the count says it holds an entry. The outputs of both
    // sources are decoded ahead, so the pop from the arbiters only selects.
    // The request flags are zero while the queue is empty, so the arbiters
    // need no valid flag, which would load every output.
    assign head_free = (count_q == '0);
    assign pop_entry = body_valid ? body_data.entry : push_data.entry;

    always_comb begin
      for (int out = 0; out < NUM_LINKS; out++) begin
        push_request[out] = (int'(push_data.out_link) == out);
        body_request[out] = (int'(body_data.out_link) == out);
      end
    end
    assign accept_request = accept ? push_request : '0;

    // A pop of an empty queue takes the entry passing by, which leaves the
    // head empty
    assign pop_request = body_valid ? body_request : (head_free ? '0 : accept_request);

    // An entry that finds the queue empty requests its output straight from
    // the input register, so the head adds no cycle. Its request is decoded
    // from the lookup and registered, so the arbiters still start from
    // flops. Taken there, it counts in and out at once and never reaches the
    // head.
    always_comb begin
      for (int out = 0; out < NUM_LINKS; out++) begin
        route_request[out] = link_switch_entry_valid[in] && routable &&
            (int'(route_link) == out);
      end
    end

    // Check that the queue will be empty. With the arbiter trees the pop is
    // left out, because its load here misses the clock at 64 links, so an
    // entry that arrives as the last one leaves goes through the head.
    if (NUM_LINKS <= ARB_GROUP) begin : gen_pass_on_pop
      assign emptied = in_pop[in] ? (head_free || (count_q == INPUT_COUNT_WIDTH'(1) && !push)) :
                                    (head_free && !push);
    end else begin : gen_pass_when_empty
      assign emptied = head_free && !push;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_request_q <= '0;
      end else begin
        pass_request_q <= emptied ? route_request : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (in_pop[in]) begin
        head_q <= pop_entry;
      end else if (head_free) begin
        head_q <= push_data.entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_request_q <= '0;
      end else begin
        if (in_pop[in]) begin
          head_request_q <= pop_request;
        end else if (head_free) begin
          head_request_q <= accept_request;
        end
      end
    end

    assign in_valid[in] = (count_q != '0) || push;
    assign in_head[in] = head_free ? entry_q : head_q;
    assign in_request[in] = head_request_q | pass_request_q;

    always_comb begin
      in_pop[in] = 1'b0;
      for (int out = 0; out < NUM_LINKS; out++) in_pop[in] = in_pop[in] | grant_to_input[out][in];
    end
  end

  // Output side: one entry per cycle into each output queue
  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    logic [NUM_LINKS-1:0] req;
    logic take;
    ctrl_entry_t take_entry;
    logic queue_ready;
    logic queue_out_valid;
    logic queue_out_ready;
    // Occupancy is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(OUTPUT_DEPTH+1)-1:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int in = 0; in < NUM_LINKS; in++) begin
        req[in] = in_request[in][out];
      end
    end

    if (NUM_LINKS <= ARB_GROUP) begin : gen_flat
      logic [NUM_LINKS-1:0] gnt;
      logic gnt_valid;
      // The one-hot grant steers the data instead
      /* verilator lint_off UNUSEDSIGNAL */
      logic [LINK_INDEX_WIDTH-1:0] take_index;
      /* verilator lint_on UNUSEDSIGNAL */

      ats_arb_rr #(
          .N(NUM_LINKS)
      ) u_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (req),
          .advance  (gnt_valid),
          .gnt      (gnt),
          .gnt_index(take_index),
          .gnt_valid(gnt_valid)
      );

      assign take = gnt_valid;
      assign grant_to_input[out] = gnt;
    end else begin : gen_tree
      // The registered winner may have been served since it was chosen, so
      // it is taken only while it still requests this output, which the
      // tree checks in its group
      logic gnt_valid;
      logic [LINK_INDEX_WIDTH-1:0] take_index;

      ats_arb_rr_tree #(
          .N         (NUM_LINKS),
          .GROUP     (ARB_GROUP),
          .CHECK_HELD(1'b1)
      ) u_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (req),
          .advance  (take),
          .stall    (1'b0),
          .gnt_valid(gnt_valid),
          .gnt_index(take_index)
      );

      assign take = gnt_valid;
      always_comb begin
        for (int in = 0; in < NUM_LINKS; in++) begin
          grant_to_input[out][in] = take && (int'(take_index) == in);
        end
      end
    end

    // Select the winner's entry by the one-hot grant, which skips encoding
    // the winner and decoding it again
    always_comb begin
      take_entry = '0;
      for (int in = 0; in < NUM_LINKS; in++) begin
        if (grant_to_input[out][in]) take_entry = take_entry | in_head[in];
      end
    end

    // Queue toward the link. Entries left in it when the link leaves UP are
    // flushed without a count, because they would be stale on the next UP.
    assign switch_queue_drop[out] = take && !queue_ready;
    assign queue_out_ready = link_switch_entry_ready[out] || !link_switch_up[out];
    assign switch_link_entry_valid[out] = queue_out_valid && link_switch_up[out];

    ats_fifo_flop #(
        .WIDTH($bits(ctrl_entry_t)),
        .DEPTH(OUTPUT_DEPTH)
    ) u_output_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (take),
        .in_ready (queue_ready),
        .in_data  (take_entry),
        .out_valid(queue_out_valid),
        .out_ready(queue_out_ready),
        .out_data (switch_link_entry[out]),
        .count    (queue_count)
    );
  end

endmodule
