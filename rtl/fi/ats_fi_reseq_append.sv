// Resequencer unicast append

module ats_fi_reseq_append
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int NUM_PLANES = 8,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS),
    parameter int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    parameter int LIST_WIDTH = FLOW_INDEX_WIDTH + PLANE_INDEX_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Unicast cells written into the egress buffer; the multicast fields are
    // not used here
    input logic        cell_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input reseq_cell_t in_cell,
    /* verilator lint_on UNUSEDSIGNAL */

    // Expected number of the cell's flow, read for the release engine
    output logic                        expect_rd_en,
    output logic [FLOW_INDEX_WIDTH-1:0] expect_rd_flow,

    // List storage
    output logic                     tail_rd_en,
    output logic [   LIST_WIDTH-1:0] tail_rd_list,
    input  logic [CELL_ID_WIDTH-1:0] tail_rd_cell,
    output logic                     tail_wr_en,
    output logic [   LIST_WIDTH-1:0] tail_wr_list,
    output logic [CELL_ID_WIDTH-1:0] tail_wr_cell,
    output logic                     node_wr_en,
    output logic [CELL_ID_WIDTH-1:0] node_wr_cell,
    output logic [CELL_ID_WIDTH-1:0] link_note_tail,
    output logic [CELL_ID_WIDTH-1:0] node_wr_next,
    output logic [    SEQ_WIDTH-1:0] node_wr_seq,
    output logic                     link_clear_en,
    output logic [CELL_ID_WIDTH-1:0] link_clear_cell,
    output logic [FLOW_INDEX_WIDTH-1:0] busy_rd_flow,
    input  logic [      NUM_PLANES-1:0] busy_rd,
    input  logic                     busy_clear_en,
    input  logic [   LIST_WIDTH-1:0] busy_clear_list,

    // New heads: port 0 for a cell into an empty list, port 1 for a repair
    output logic [          1:0]                        head_set_en,
    output logic [          1:0][ FLOW_INDEX_WIDTH-1:0] head_set_flow,
    output logic [          1:0][PLANE_INDEX_WIDTH-1:0] head_set_plane,
    output logic [          1:0][       NUM_PLANES-1:0] head_set_onehot,
    output logic [          1:0][    CELL_ID_WIDTH-1:0] head_set_cell,
    output logic [          1:0][        SEQ_WIDTH-1:0] head_set_seq,

    // Pop of a list's last cell two cycles ago
    input  logic                     pop_last_q,
    input  logic [CELL_ID_WIDTH-1:0] pop_last_cell_q
);

  // Link history entry
  typedef struct packed {
    logic                              valid;
    logic [CELL_ID_WIDTH-1:0]          tail;
    logic [FLOW_INDEX_WIDTH-1:0] flow;
    logic [PLANE_INDEX_WIDTH-1:0]      plane;
    logic [CELL_ID_WIDTH-1:0]          cell_id;
    logic [SEQ_WIDTH-1:0]              seq;
  } link_op_t;

  logic     [ FLOW_INDEX_WIDTH-1:0] in_flow;
  logic     [PLANE_INDEX_WIDTH-1:0] in_plane;
  logic                             a0_valid_q;
  logic     [    CELL_ID_WIDTH-1:0] a1_tail_q;
  logic     [    CELL_ID_WIDTH-1:0] a1_note_q;
  logic     [ FLOW_INDEX_WIDTH-1:0] a0_flow_q;
  logic     [PLANE_INDEX_WIDTH-1:0] a0_plane_q;
  logic     [    CELL_ID_WIDTH-1:0] a0_cell_q;
  logic     [        SEQ_WIDTH-1:0] a0_seq_q;
  logic                             a1_valid_q;
  logic     [       NUM_PLANES-1:0] a1_busy_q;
  logic     [       NUM_PLANES-1:0] a0_busy;
  logic                             a1_busy;
  logic     [ FLOW_INDEX_WIDTH-1:0] a1_flow_q;
  logic     [PLANE_INDEX_WIDTH-1:0] a1_plane_q;
  logic     [    CELL_ID_WIDTH-1:0] a1_cell_q;
  logic     [        SEQ_WIDTH-1:0] a1_seq_q;
  logic                             a2_valid_q;
  logic     [       LIST_WIDTH-1:0] a2_list_q;
  logic     [    CELL_ID_WIDTH-1:0] a2_cell_q;
  logic     [ FLOW_INDEX_WIDTH-1:0] a0_flow;
  logic     [PLANE_INDEX_WIDTH-1:0] a0_plane;
  logic                             a1_link;
  link_op_t                         link_now;
  link_op_t                         link_q1;
  link_op_t                         link_q2;
  logic                             repair_q1;
  logic                             repair_q2;
  // A repair needs the linked cell, not the tail it was linked to
  /* verilator lint_off UNUSEDSIGNAL */
  link_op_t                         repair;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_flow = FLOW_INDEX_WIDTH'({in_cell.src_fi, in_cell.traffic_class});
  assign in_plane = PLANE_INDEX_WIDTH'(in_cell.plane);

  // Read the tail a cycle ahead of A0, as the cell arrives, so that its data
  // is registered before it reaches the many loads of A1. The address is
  // taken straight from the input registers, with no gate that the heavy
  // load of the RAM pins would slow.
  assign tail_rd_en = cell_valid;
  assign tail_rd_list = {in_flow, in_plane};

  // Register the cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid_q <= 1'b0;
      a0_flow_q  <= '0;
      a0_plane_q <= '0;
      a0_cell_q  <= '0;
      a0_seq_q   <= '0;
    end else begin
      if (cell_valid || a0_valid_q) a0_valid_q <= cell_valid;
      if (cell_valid) begin
        a0_flow_q  <= in_flow;
        a0_plane_q <= in_plane;
        a0_cell_q  <= in_cell.cell_id;
        a0_seq_q   <= in_cell.seq;
      end
    end
  end

  // Stage A0: take the tail and look up the flow's expected number
  assign a0_flow = a0_flow_q;
  assign a0_plane = a0_plane_q;
  assign expect_rd_en = a0_valid_q;
  assign expect_rd_flow = a0_flow_q;

  // The new tail's own link is cleared in A1, from a decode made in A0
  assign link_clear_en = a0_valid_q;
  assign link_clear_cell = a0_cell_q;

  // Busy flags of the flow's lists as they will stand in A1: the flags, then
  // this cycle's new heads and lists emptied, a new head winning. A1 picks
  // the plane.
  assign busy_rd_flow = a0_flow;

  always_comb begin
    a0_busy = busy_rd;
    if (busy_clear_en && busy_clear_list[LIST_WIDTH-1:PLANE_INDEX_WIDTH] == a0_flow) begin
      a0_busy[busy_clear_list[PLANE_INDEX_WIDTH-1:0]] = 1'b0;
    end
    for (int port = 0; port < 2; port++) begin
      if (head_set_en[port] && head_set_flow[port] == a0_flow) begin
        a0_busy = a0_busy | head_set_onehot[port];
      end
    end
  end

  assign a1_busy = a1_busy_q[a1_plane_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
      a1_busy_q  <= '0;
      a1_flow_q  <= '0;
      a1_plane_q <= '0;
      a1_cell_q  <= '0;
      a1_seq_q   <= '0;
      a1_tail_q  <= '0;
      a1_note_q  <= '0;
      a2_valid_q <= 1'b0;
      a2_list_q  <= '0;
      a2_cell_q  <= '0;
    end else begin
      if (a0_valid_q || a1_valid_q) a1_valid_q <= a0_valid_q;
      if (a0_valid_q) begin
        a1_busy_q  <= a0_busy;
        a1_flow_q  <= a0_flow;
        a1_plane_q <= a0_plane;
        a1_cell_q  <= a0_cell_q;
        a1_seq_q   <= a0_seq_q;
        a1_tail_q  <= tail_rd_cell;
      end
      // A second copy of the tail for the release engine's compares, zero
      // when idle so that synthesis keeps it apart, splits the load
      if (a0_valid_q || a1_valid_q) a1_note_q <= a0_valid_q ? tail_rd_cell : '0;
      if (a1_valid_q || a2_valid_q) a2_valid_q <= a1_valid_q;
      if (a1_valid_q) begin
        a2_list_q <= {a1_flow_q, a1_plane_q};
        a2_cell_q <= a1_cell_q;
      end
    end
  end

  // Stage A1: link behind the tail, or start an empty list
  assign a1_link = a1_valid_q && a1_busy;

  // The tail is written in A2. The next append to the list reads it no
  // earlier than eight cycles later.
  assign tail_wr_en = a2_valid_q;
  assign tail_wr_list = a2_list_q;
  assign tail_wr_cell = a2_cell_q;
  assign node_wr_en = a1_link;
  assign node_wr_cell = a1_tail_q;
  assign link_note_tail = a1_note_q;
  assign node_wr_next = a1_cell_q;
  assign node_wr_seq = a1_seq_q;

  assign link_now = '{
          valid: a1_link,
          tail: a1_tail_q,
          flow : a1_flow_q,
          plane: a1_plane_q,
          cell_id: a1_cell_q,
          seq: a1_seq_q
      };

  // Stage A2: a link made onto a cell that the release engine popped as its
  // list's last, in the same cycle or the next, is redone as a new head. Two
  // appends to one list are at least eight cycles apart, so no other append
  // can meet the list meanwhile.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q1 <= '0;
      link_q2 <= '0;
    end else begin
      if (link_now.valid || link_q1.valid) link_q1 <= link_now;
      if (link_q1.valid || link_q2.valid) link_q2 <= link_q1;
    end
  end

  assign repair_q1 = pop_last_q && link_q1.valid && link_q1.tail == pop_last_cell_q;
  assign repair_q2 = pop_last_q && link_q2.valid && link_q2.tail == pop_last_cell_q;
  assign repair = repair_q1 ? link_q1 : link_q2;


  // New heads, registered so that the release engine merges them from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_set_en     <= '0;
      head_set_flow   <= '0;
      head_set_plane  <= '0;
      head_set_onehot <= '0;
      head_set_cell   <= '0;
      head_set_seq    <= '0;
    end else begin
      head_set_en[0] <= a1_valid_q && !a1_busy;
      head_set_en[1] <= repair_q1 || repair_q2;
      if (a1_valid_q && !a1_busy) begin
        head_set_flow[0]  <= a1_flow_q;
        head_set_plane[0] <= a1_plane_q;
        head_set_onehot[0] <= NUM_PLANES'(1) << a1_plane_q;
        head_set_cell[0]  <= a1_cell_q;
        head_set_seq[0]   <= a1_seq_q;
      end
      if (repair_q1 || repair_q2) begin
        head_set_flow[1]  <= repair.flow;
        head_set_plane[1] <= repair.plane;
        head_set_onehot[1] <= NUM_PLANES'(1) << repair.plane;
        head_set_cell[1]  <= repair.cell_id;
        head_set_seq[1]   <= repair.seq;
      end
    end
  end

endmodule
