// Egress descriptor walk for one host port

module ats_fi_egress_walk
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] egress_weight,

    // Queues of this port, and the dequeue slot (one cycle in four)
    input  logic         [NUM_CLASSES-1:0] nonempty,
    input  logic                           dequeue_slot,
    output logic                           dequeue_valid,
    output logic         [CLASS_WIDTH-1:0] dequeue_class,
    input  logic                           response_valid,
    input  desc_id_t                       response_id,
    input  egress_desc_t                   response_desc,

    // Chain read slot (one cycle in two), answered in the next cycle
    input  logic                     chain_slot,
    output logic                     chain_rd_en,
    output logic [CELL_ID_WIDTH-1:0] chain_rd_cell,
    input  logic [CELL_ID_WIDTH-1:0] chain_rd_next,

    // Cell visit to the read arbiter, held until granted
    input  logic          slot_free,
    output logic          visit_valid,
    output egress_visit_t visit,
    input  logic          visit_granted,

    output logic run_done
);

  // Class choice
  logic        [  CLASS_WIDTH-1:0] current_q;
  logic signed [DEFICIT_WIDTH-1:0] deficit_q     [NUM_WEIGHTED_CLASSES];
  logic                            asked_q;
  logic                            want;
  logic                            choose_valid;
  logic        [  CLASS_WIDTH-1:0] choose_class;
  logic                            advance;
  logic        [  CLASS_WIDTH-1:0] advance_class;
  logic [NUM_WEIGHTED_CLASSES-1:0] weighted_after;

  // Descriptors: one being walked and one fetched ahead
  localparam int LOOK_DEPTH = 3;

  logic                             next_valid_q;
  // A discard shows in the descriptor itself
  /* verilator lint_off UNUSEDSIGNAL */
  desc_id_t                         next_id_q;
  /* verilator lint_on UNUSEDSIGNAL */
  egress_desc_t                     next_desc_q;
  logic                             walk_valid_q;
  logic         [CELL_ID_WIDTH-1:0] walk_last_q;
  // The first cell is taken into the lookahead, and the run size only counts
  // for the class choice
  /* verilator lint_off UNUSEDSIGNAL */
  egress_desc_t                     walk_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             first_q;
  logic         [CELL_ID_WIDTH-1:0] look_q        [LOOK_DEPTH];
  logic         [              1:0] look_count_q;
  logic         [CELL_ID_WIDTH-1:0] look_head;
  logic         [CELL_ID_WIDTH-1:0] look_tail;
  logic signed  [DEFICIT_WIDTH-1:0] current_deficit;
  logic                             chain_asked_q;
  logic                             charge_q;
  logic                             last;
  logic                             load_walk;
  logic                             pop;
  logic                             push;

  // -------------------------------------------------------------------------
  // Class choice: 7 then 6 strictly, then deficit round robin over 0 to 5 with
  // the deficit in chunks. A class whose turn ends moves the choice on by one
  // class per cycle.
  // -------------------------------------------------------------------------
  function automatic logic signed [DEFICIT_WIDTH-1:0] quantum(
      input logic [WEIGHT_WIDTH-1:0] weight);
    logic [WEIGHT_WIDTH-1:0] scaled;
    scaled = (weight == '0) ? WEIGHT_WIDTH'(1) : weight;
    return DEFICIT_WIDTH'({scaled, DRR_QUANTUM_SHIFT'(0)});
  endfunction

  // Add in a prefix network, because a ripple carry through the deficit
  // after the class match does not meet the clock
  function automatic logic [DEFICIT_WIDTH-1:0] prefix_sum(input logic [DEFICIT_WIDTH-1:0] a,
                                                          input logic [DEFICIT_WIDTH-1:0] b,
                                                          input logic carry_in);
    logic [DEFICIT_WIDTH-1:0] carry_generate;
    logic [DEFICIT_WIDTH-1:0] carry_propagate;
    carry_generate     = a & b;
    carry_propagate    = a ^ b;
    carry_generate[0]  = carry_generate[0] | (carry_propagate[0] & carry_in);
    for (int step = 1; step < DEFICIT_WIDTH; step *= 2) begin
      for (int index = DEFICIT_WIDTH - 1; index >= step; index--) begin
        carry_generate[index] = carry_generate[index] |
            (carry_propagate[index] & carry_generate[index-step]);
        carry_propagate[index] = carry_propagate[index] & carry_propagate[index-step];
      end
    end
    return (a ^ b) ^ {carry_generate[DEFICIT_WIDTH-2:0], carry_in};
  endfunction

  assign want = !next_valid_q && !asked_q;

  // Deficit of the current class, read without an index past the six
  always_comb begin
    current_deficit = '0;
    for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) begin
      if (current_q == CLASS_WIDTH'(index)) current_deficit = deficit_q[index];
    end
  end

  // Lowest weighted class of a set
  function automatic logic [CLASS_WIDTH-1:0] first_class(
      input logic [NUM_WEIGHTED_CLASSES-1:0] classes);
    logic [CLASS_WIDTH-1:0] index;
    index = '0;
    for (int class_index = NUM_WEIGHTED_CLASSES - 1; class_index >= 0; class_index--) begin
      if (classes[class_index]) index = CLASS_WIDTH'(class_index);
    end
    return index;
  endfunction

  // Weighted classes after the current one, so the turn passes in rotation
  always_comb begin
    weighted_after = '0;
    for (int class_index = 0; class_index < NUM_WEIGHTED_CLASSES; class_index++) begin
      weighted_after[class_index] = nonempty[class_index] && CLASS_WIDTH'(class_index) > current_q;
    end
  end

  always_comb begin
    choose_valid  = 1'b0;
    choose_class  = '0;
    advance       = 1'b0;
    advance_class = current_q;
    if (nonempty[7]) begin
      choose_valid = 1'b1;
      choose_class = 3'd7;
    end else if (nonempty[6]) begin
      choose_valid = 1'b1;
      choose_class = 3'd6;
    end else if (nonempty[NUM_WEIGHTED_CLASSES-1:0] != '0) begin
      if (nonempty[current_q] && current_deficit > 0) begin
        choose_valid = 1'b1;
        choose_class = current_q;
      end else begin
        advance = 1'b1;
        advance_class = (weighted_after != '0) ? first_class(weighted_after) :
            first_class(nonempty[NUM_WEIGHTED_CLASSES-1:0]);
      end
    end
  end

  assign dequeue_valid = want && dequeue_slot && choose_valid;
  assign dequeue_class = choose_class;

  // Charge a response's chunks a cycle late, from the registered
  // descriptor, to keep the descriptor RAM and its fan-out to every walk off
  // the deficit. The walk asks for nothing while the descriptor waits in
  // next_desc_q, so no choice sees the deficit before its charge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
      asked_q   <= 1'b0;
      charge_q  <= 1'b0;
      for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) deficit_q[index] <= '0;
    end else begin
      if (dequeue_valid || response_valid) asked_q <= dequeue_valid;
      charge_q <= response_valid;
      for (int index = 0; index < NUM_WEIGHTED_CLASSES; index++) begin
        if (want && !choose_valid && advance) begin
          if (!nonempty[current_q] && current_q == CLASS_WIDTH'(index)) deficit_q[index] <= '0;
          // Add each class's own quantum, so the sum does not wait for the choice
          if (advance_class == CLASS_WIDTH'(index)) begin
            deficit_q[index] <= deficit_q[index] + quantum(egress_weight[index]);
          end
        end
        if (charge_q && !next_desc_q.discard &&
            next_desc_q.user.traffic_class == CLASS_WIDTH'(index)) begin
          deficit_q[index] <= prefix_sum(deficit_q[index], ~DEFICIT_WIDTH'(next_desc_q.chunks),
                                         1'b1);
        end
      end
      if (want && !choose_valid && advance) current_q <= advance_class;
    end
  end

  // -------------------------------------------------------------------------
  // Walk: one visit per cell, from the first cell to the descriptor's own. The
  // chain is read ahead of the visits, one link per chain slot.
  // -------------------------------------------------------------------------
  assign look_head = look_q[0];
  always_comb begin
    look_tail = '0;
    for (int index = 0; index < LOOK_DEPTH; index++) begin
      if (32'(look_count_q) == index + 1) look_tail = look_q[index];
    end
  end
  assign last = walk_last_q == look_head;
  assign pop = visit_granted;
  assign load_walk = next_valid_q && (!walk_valid_q || (pop && last));
  assign push = chain_asked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_id_q    <= '0;
      next_desc_q  <= '0;
    end else begin
      if (response_valid || load_walk) next_valid_q <= response_valid;
      if (response_valid) begin
        next_id_q   <= response_id;
        next_desc_q <= response_desc;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q  <= 1'b0;
      walk_last_q   <= '0;
      walk_desc_q   <= '0;
      first_q       <= 1'b0;
      look_count_q  <= '0;
      chain_asked_q <= 1'b0;
      for (int entry = 0; entry < LOOK_DEPTH; entry++) look_q[entry] <= '0;
    end else begin
      if (chain_rd_en || chain_asked_q) chain_asked_q <= chain_rd_en;
      if (load_walk || (pop && last)) walk_valid_q <= load_walk;
      if (load_walk) begin
        walk_last_q  <= next_id_q.cell_id;
        walk_desc_q  <= next_desc_q;
        first_q      <= 1'b1;
        look_q[0]    <= next_desc_q.first_cell;
        look_count_q <= 2'd1;
      end else if (pop || push) begin
        logic [CELL_ID_WIDTH-1:0] shifted[LOOK_DEPTH];
        logic [1:0] count;
        for (int entry = 0; entry < LOOK_DEPTH; entry++) shifted[entry] = look_q[entry];
        count = look_count_q;
        if (pop) begin
          for (int entry = 0; entry < LOOK_DEPTH - 1; entry++) shifted[entry] = shifted[entry+1];
          count = count - 1'b1;
          first_q <= 1'b0;
        end
        if (push) begin
          shifted[count] = chain_rd_next;
          count = count + 1'b1;
        end
        for (int entry = 0; entry < LOOK_DEPTH; entry++) look_q[entry] <= shifted[entry];
        look_count_q <= count;
      end
    end
  end

  // Read the link of the newest cell while it is not the descriptor's last
  assign chain_rd_en = walk_valid_q && chain_slot && !chain_asked_q && look_count_q != '0 &&
      32'(look_count_q) < LOOK_DEPTH && look_tail != walk_last_q && !(pop && last);
  assign chain_rd_cell = look_tail;

  // A visit waits until its cell's link has been read, so a cell freed by its
  // visit has had its link read
  assign visit_valid = walk_valid_q && look_count_q != '0 && (last || look_count_q >= 2'd2) &&
      (slot_free || walk_desc_q.discard);

  assign visit = '{
          cell_id: look_head,
          lo: first_q ? walk_desc_q.first_chunk : '0,
          hi: last ? walk_desc_q.last_chunk : CHUNK_INDEX_WIDTH'(LAST_CHUNK),
          free: last ? walk_desc_q.free_last : 1'b1,
          data: !walk_desc_q.discard,
          run_start: first_q && !walk_desc_q.discard,
          first_len: walk_desc_q.first_len,
          user: walk_desc_q.user
      };

  assign run_done = pop && last;

endmodule
