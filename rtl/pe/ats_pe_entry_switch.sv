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

  typedef struct packed {
    logic [LINK_INDEX_WIDTH-1:0] out_link;
    ctrl_entry_t                 entry;
  } routed_entry_t;

  logic [NUM_LINKS-1:0] in_valid;
  logic [NUM_LINKS-1:0] in_pop;
  routed_entry_t [NUM_LINKS-1:0] in_head;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] grant_to_input;

  // Input side: look up the destination FI and queue the entry
  logic [MAX_LINKS-1:0] up_all;

  assign up_all = MAX_LINKS'(link_switch_up);

  for (genvar in = 0; in < NUM_LINKS; in++) begin : gen_input
    // Only the destination is read here
    /* verilator lint_off UNUSEDSIGNAL */
    addr_entry_t body;
    /* verilator lint_on UNUSEDSIGNAL */
    pe_route_t route;
    logic routable;
    logic push;
    logic push_ready;
    routed_entry_t push_data;
    // Occupancy is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(INPUT_DEPTH+1)-1:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign body = addr_entry_t'(link_switch_entry[in].body);
    assign route = route_switch_table[body.dst_fi];
    assign routable = link_switch_entry[in].entry_type[3] && route.valid &&
        (int'(route.out_link) < NUM_LINKS) && up_all[route.out_link];
    assign push = link_switch_entry_valid[in] && routable;
    assign push_data = '{
            out_link: LINK_INDEX_WIDTH'(route.out_link),
            entry: link_switch_entry[in]
        };

    assign switch_route_drop[in] = link_switch_entry_valid[in] && !routable;
    assign switch_overflow_drop[in] = push && !push_ready;

    ats_fifo_flop #(
        .WIDTH($bits(routed_entry_t)),
        .DEPTH(INPUT_DEPTH)
    ) u_input_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (push_ready),
        .in_data  (push_data),
        .out_valid(in_valid[in]),
        .out_ready(in_pop[in]),
        .out_data (in_head[in]),
        .count    (queue_count)
    );

    always_comb begin
      in_pop[in] = 1'b0;
      for (int out = 0; out < NUM_LINKS; out++) in_pop[in] = in_pop[in] | grant_to_input[out][in];
    end
  end

  // Output side: one entry per cycle into each output queue
  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    logic [NUM_LINKS-1:0] req;
    logic take;
    logic [LINK_INDEX_WIDTH-1:0] take_index;
    logic queue_ready;
    logic queue_out_valid;
    logic queue_out_ready;
    // Occupancy is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(OUTPUT_DEPTH+1)-1:0] queue_count;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int in = 0; in < NUM_LINKS; in++) begin
        req[in] = in_valid[in] && (int'(in_head[in].out_link) == out);
      end
    end

    if (NUM_LINKS <= ARB_GROUP) begin : gen_flat
      logic [NUM_LINKS-1:0] gnt;
      logic gnt_valid;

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
      // it is taken only while it still requests this output
      logic gnt_valid;

      ats_arb_rr_tree #(
          .N    (NUM_LINKS),
          .GROUP(ARB_GROUP)
      ) u_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (req),
          .advance  (take),
          .stall    (1'b0),
          .gnt_valid(gnt_valid),
          .gnt_index(take_index)
      );

      assign take = gnt_valid && req[take_index];
      always_comb begin
        grant_to_input[out] = '0;
        grant_to_input[out][take_index] = take;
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
        .in_data  (in_head[take_index].entry),
        .out_valid(queue_out_valid),
        .out_ready(queue_out_ready),
        .out_data (switch_link_entry[out]),
        .count    (queue_count)
    );
  end

endmodule
