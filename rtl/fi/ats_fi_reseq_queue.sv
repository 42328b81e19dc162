// Resequencer loaded flow queue

module ats_fi_reseq_queue
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New heads, links and skips that the queued flows take in
    input reseq_head_set_t   [              1:0] sets,
    input logic                                  link_now_en,
    input logic              [CELL_ID_WIDTH-1:0] link_now_tail,
    input reseq_skip_merge_t                     merge,

    // Loaded flow, and the take of the head entry by the active slot. The
    // link flags of the loaded flow's read heads come a cycle after the push.
    input logic                               push,
    input reseq_flow_state_t                  push_state,
    input logic              [MAX_PLANES-1:0] push_late,
    input logic              [MAX_PLANES-1:0] late_linked,
    input logic                               take,

    // Head entry, as held and with this cycle's new heads, and its pick
    output logic              [                  1:0]                 count,
    output logic              [RESEQ_QUEUE_DEPTH-1:0][FLOW_WIDTH-1:0] flows,
    output reseq_flow_state_t                                         head,
    output reseq_flow_state_t                                         head_merged,
    output reseq_pick_t                                               head_pick,
    output logic              [    CELL_ID_WIDTH-1:0]                 head_cell,
    output logic              [        SEQ_WIDTH-1:0]                 head_seq,
    output logic                                                      head_linked,
    output logic                                                      skip_queued
);

  localparam int QUEUE_DEPTH = RESEQ_QUEUE_DEPTH;

  reseq_flow_state_t                  queue_q       [QUEUE_DEPTH];
  reseq_marks_t                       queue_marks_q [QUEUE_DEPTH];
  logic              [MAX_PLANES-1:0] late_q        [QUEUE_DEPTH];
  logic              [           1:0] queue_count_q;
  reseq_flow_state_t                  entries       [QUEUE_DEPTH];

  // Add the late link flags to the entry pushed in the last cycle
  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      entries[entry] = queue_q[entry];
      entries[entry].head_linked = queue_q[entry].head_linked | (late_q[entry] & late_linked);
    end
  end

  assign count = queue_count_q;
  assign head  = entries[0];

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : gen_flows
    assign flows[entry] = queue_q[entry].flow;
  end

  // Pick the head entry from its marks, so the pick needs no sequence compare
  assign head_merged = reseq_merge_heads(entries[0], sets);
  assign head_pick   = reseq_pick_of(queue_marks_q[0].due, queue_marks_q[0].behind);

  always_comb begin
    head_cell   = '0;
    head_seq    = '0;
    head_linked = 1'b0;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (head_pick.onehot[plane]) begin
        head_cell   = head_cell | queue_q[0].head_cell[plane];
        head_seq    = head_seq | queue_q[0].head_seq[plane];
        head_linked = head_linked | entries[0].head_linked[plane];
      end
    end
  end

  // Look for a skip in any queued flow
  always_comb begin
    skip_queued = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      skip_queued = skip_queued || (2'(entry) < queue_count_q && queue_q[entry].skip);
    end
  end

  // Shift out a take, push a loaded flow behind the rest, and let every
  // entry take in new heads, links and a merged skip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        queue_q[entry]       <= '0;
        queue_marks_q[entry] <= '0;
        late_q[entry]        <= '0;
      end
    end else begin
      reseq_flow_state_t shifted[QUEUE_DEPTH];
      reseq_marks_t shifted_marks[QUEUE_DEPTH];
      logic [MAX_PLANES-1:0] shifted_late[QUEUE_DEPTH];
      logic [1:0] next_count;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        shifted[entry] =
            reseq_note_link(reseq_merge_heads(entries[entry], sets), link_now_en, link_now_tail);
        shifted_marks[entry] = reseq_merge_marks(queue_marks_q[entry], queue_q[entry], sets);
        shifted_late[entry] = '0;
        if (merge.valid && queue_q[entry].flow == merge.flow) begin
          shifted[entry].skip     = 1'b1;
          shifted[entry].skip_seq = merge.skip_seq;
        end
      end
      next_count = queue_count_q;
      if (take) begin
        for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++) begin
          shifted[entry]       = shifted[entry+1];
          shifted_marks[entry] = shifted_marks[entry+1];
        end
        next_count = next_count - 1'b1;
      end
      if (push) begin
        shifted[next_count]       = reseq_note_link(push_state, link_now_en, link_now_tail);
        shifted_marks[next_count] = reseq_marks_of(push_state);
        shifted_late[next_count]  = push_late;
        next_count                = next_count + 1'b1;
      end
      if (queue_count_q != '0 || push) begin
        queue_count_q <= next_count;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          queue_q[entry]       <= shifted[entry];
          queue_marks_q[entry] <= shifted_marks[entry];
          late_q[entry]        <= shifted_late[entry];
        end
      end
    end
  end

endmodule
