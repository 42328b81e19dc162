// Resequencer order and loss proofs

module ats_formal_reseq
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FI = 1,
    parameter int NUM_PLANES = 4,
    parameter int EGRESS_CELLS = 64,
    parameter int LOSS_TIMEOUT = 2,
    // Cycles allowed beyond the loss timeout and two sweep periods
    parameter int SLACK = 16
) (
    input logic clk,

    // Sources: send the next number on a plane, or discard it
    input logic send_valid,
    input logic send_flow,
    input logic send_plane,
    input logic send_discard,

    // Planes: hand the oldest cell to the egress, or lose it
    input logic                     deliver_valid,
    input logic                     deliver_plane,
    input logic                     deliver_lose,
    input logic [CELL_ID_WIDTH-1:0] deliver_cell,

    // Source reports and the egress side
    input logic status_valid,
    input logic status_flow,
    input logic release_ready,
    input logic loss_ready
);

  localparam int MODEL_FLOWS = 2;
  localparam int MODEL_PLANES = 2;
  localparam int MODEL_CELLS = 8;
  localparam int PLANE_DEPTH = 2;
  localparam int SWEEP_PERIOD = NUM_FI * 8;
  localparam int BOUND = LOSS_TIMEOUT + 2 * SWEEP_PERIOD + SLACK;
  localparam int WAIT_WIDTH = $clog2(BOUND + 2);
  localparam int CELL_INDEX_WIDTH = $clog2(MODEL_CELLS);

  // Reset for the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Two planes enabled and up from reset
  fi_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.plane_enable = MAX_PLANES'(2'b11);
    cfg.loss_timeout = TIMER_WIDTH'(LOSS_TIMEOUT);
    cfg.mcast_timeout = TIMER_WIDTH'(64);
    cfg.total_limit = CREDIT_COUNT_WIDTH'(512);
  end

  // Model flows are classes 0 and 1 of source FI 0
  function automatic logic [FLOW_WIDTH-1:0] flow_index(input logic flow);
    return FLOW_WIDTH'({FI_ID_WIDTH'(0), CLASS_WIDTH'(flow)});
  endfunction

  // Source state and plane FIFOs
  logic [SEQ_WIDTH-1:0] send_seq_q[MODEL_FLOWS];
  logic [SEQ_WIDTH-1:0] report_seq_q[MODEL_FLOWS];
  logic report_valid_q[MODEL_FLOWS];
  logic [1:0] plane_count_q[MODEL_PLANES];
  logic [2:0] plane_rest_q[MODEL_PLANES];
  logic plane_flow_q[MODEL_PLANES][PLANE_DEPTH];
  logic [SEQ_WIDTH-1:0] plane_seq_q[MODEL_PLANES][PLANE_DEPTH];

  // Ghost cells held by the resequencer
  logic held_q[MODEL_CELLS];
  logic cell_flow_q[MODEL_CELLS];
  logic [SEQ_WIDTH-1:0] cell_seq_q[MODEL_CELLS];

  // Unit under proof
  logic init_done;
  logic cell_valid;
  reseq_cell_t arrival;
  logic release_valid;
  reseq_release_t release_out;
  logic loss_valid;
  credit_end_t loss;
  logic discard_valid;
  source_discard_t discard;
  source_status_t status;
  logic loss_declared;
  logic stale_drop;
  logic epoch_drop;
  logic mcast_timeout;

  ats_fi_reseq #(
      .NUM_FI      (NUM_FI),
      .NUM_PLANES  (NUM_PLANES),
      .EGRESS_CELLS(EGRESS_CELLS)
  ) u_reseq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .cfg                       (cfg),
      .plane_up                  ('1),
      .egress_reseq_cell_valid   (cell_valid),
      .egress_reseq_cell         (arrival),
      .reseq_egress_release_valid(release_valid),
      .reseq_egress_release_ready(release_ready),
      .reseq_egress_release      (release_out),
      .reseq_egress_loss_valid   (loss_valid),
      .reseq_egress_loss_ready   (loss_ready),
      .reseq_egress_loss         (loss),
      .credit_reseq_status_valid (status_valid && rst_n),
      .credit_reseq_status       (status),
      .credit_reseq_discard_valid(discard_valid),
      .credit_reseq_discard      (discard),
      .flush_valid               (1'b0),
      .flush_source              ('0),
      .flush_ready               (),
      .flush_active              (),
      .flush_active_source       (),
      .init_done                 (init_done),
      .discard_outside           (),
      .loss_declared             (loss_declared),
      .stale_drop                (stale_drop),
      .epoch_drop                (epoch_drop),
      .mcast_timeout             (mcast_timeout)
  );

  // Source actions
  logic send_now;
  logic discard_now;
  logic deliver_now;
  logic lose_now;
  logic deliver_flow;
  logic [SEQ_WIDTH-1:0] deliver_seq;
  logic [CELL_INDEX_WIDTH-1:0] deliver_index;

  assign send_now = rst_n && send_valid && !send_discard &&
      plane_count_q[send_plane] != 2'(PLANE_DEPTH);
  assign discard_now = rst_n && send_valid && send_discard;

  assign discard_valid = discard_now;
  always_comb begin
    discard = '0;
    discard.traffic_class = CLASS_WIDTH'(send_flow);
    discard.seq_a = send_seq_q[send_flow];
  end

  always_comb begin
    status = '0;
    status.traffic_class = CLASS_WIDTH'(status_flow);
    status.next_seq = send_seq_q[status_flow];
  end

  // Plane actions: the egress takes one cell a cycle, into a free cell number.
  // A plane link carries a cell in eight beats, so each plane hands over or
  // loses at most one cell in eight cycles.
  assign deliver_index = deliver_cell[CELL_INDEX_WIDTH-1:0];
  assign deliver_flow = plane_flow_q[deliver_plane][0];
  assign deliver_seq = plane_seq_q[deliver_plane][0];
  assign lose_now = rst_n && deliver_valid && deliver_lose && plane_count_q[deliver_plane] != '0 &&
      plane_rest_q[deliver_plane] == '0;
  assign deliver_now = rst_n && init_done && deliver_valid && !deliver_lose &&
      plane_count_q[deliver_plane] != '0 && plane_rest_q[deliver_plane] == '0 &&
      32'(deliver_cell) < MODEL_CELLS && !held_q[deliver_index];

  assign cell_valid = deliver_now;
  always_comb begin
    arrival = '0;
    arrival.cell_id = deliver_cell;
    arrival.plane = PLANE_ID_WIDTH'(deliver_plane);
    arrival.traffic_class = CLASS_WIDTH'(deliver_flow);
    arrival.seq = deliver_seq;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < MODEL_FLOWS; flow++) begin
        send_seq_q[flow] <= '0;
        report_seq_q[flow] <= '0;
        report_valid_q[flow] <= 1'b0;
      end
      for (int plane = 0; plane < MODEL_PLANES; plane++) begin
        plane_count_q[plane] <= '0;
        plane_rest_q[plane]  <= '0;
      end
    end else begin
      if (send_now || discard_now) send_seq_q[send_flow] <= send_seq_q[send_flow] + 1'b1;
      if (status_valid && init_done) begin
        report_seq_q[status_flow] <= send_seq_q[status_flow];
        report_valid_q[status_flow] <= 1'b1;
      end
      for (int plane = 0; plane < MODEL_PLANES; plane++) begin
        logic pop;
        logic push;
        logic [1:0] count;
        pop = (deliver_now || lose_now) && deliver_plane == plane[0];
        push = send_now && send_plane == plane[0];
        count = plane_count_q[plane];
        if (pop) begin
          plane_flow_q[plane][0] <= plane_flow_q[plane][1];
          plane_seq_q[plane][0] <= plane_seq_q[plane][1];
          count = count - 1'b1;
        end
        if (push) begin
          plane_flow_q[plane][count[0]] <= send_flow;
          plane_seq_q[plane][count[0]] <= send_seq_q[send_flow];
          count = count + 1'b1;
        end
        plane_count_q[plane] <= count;
        if (pop) begin
          plane_rest_q[plane] <= 3'd7;
        end else if (plane_rest_q[plane] != '0) begin
          plane_rest_q[plane] <= plane_rest_q[plane] - 1'b1;
        end
      end
    end
  end

  // Releases at the port and inside the release engine
  logic port_take;
  logic [CELL_INDEX_WIDTH-1:0] port_index;
  logic port_flow;
  logic pop_now;
  logic pop_stale;
  logic pop_flow;
  logic [SEQ_WIDTH-1:0] pop_seq;
  logic [CELL_INDEX_WIDTH-1:0] pop_index;
  logic skip_now;
  logic skip_flow;
  logic [SEQ_WIDTH-1:0] skip_seq;

  assign port_take = rst_n && release_valid && release_ready && release_out.has_cell;
  assign port_index = release_out.cell_id[CELL_INDEX_WIDTH-1:0];
  assign port_flow = release_out.index[0];

  assign pop_now = rst_n && u_reseq.u_release.release_valid;
  assign pop_stale = u_reseq.u_release.release_cell.drop;
  assign pop_flow = u_reseq.u_release.release_cell.index[0];
  assign pop_seq = u_reseq.u_release.release_seq;
  assign pop_index = u_reseq.u_release.release_cell.cell_id[CELL_INDEX_WIDTH-1:0];
  assign skip_now = rst_n && u_reseq.u_release.loss_push;
  assign skip_flow = u_reseq.u_release.act_flow[0];
  assign skip_seq = u_reseq.u_release.exit_state.expect_seq;

  // Ghost expected number per flow, and the last number seen at the port
  logic [SEQ_WIDTH-1:0] expect_q[MODEL_FLOWS];
  logic port_any_q[MODEL_FLOWS];
  logic [SEQ_WIDTH-1:0] port_seq_q[MODEL_FLOWS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < MODEL_CELLS; index++) held_q[index] <= 1'b0;
      for (int flow = 0; flow < MODEL_FLOWS; flow++) begin
        expect_q[flow] <= '0;
        port_any_q[flow] <= 1'b0;
      end
    end else begin
      if (port_take) held_q[port_index] <= 1'b0;
      if (deliver_now) begin
        held_q[deliver_index] <= 1'b1;
        cell_flow_q[deliver_index] <= deliver_flow;
        cell_seq_q[deliver_index] <= deliver_seq;
      end
      if (pop_now && !pop_stale) expect_q[pop_flow] <= expect_q[pop_flow] + 1'b1;
      if (skip_now) expect_q[skip_flow] <= expect_q[skip_flow] + 1'b1;
      if (port_take && !release_out.drop) begin
        port_any_q[port_flow] <= 1'b1;
        port_seq_q[port_flow] <= cell_seq_q[port_index];
      end
    end
  end

  // Wait of each flow on its expected number while a later cell is held and
  // the report is past the number. Cycles in which the output or loss FIFO
  // holds the engine back are not counted, because the bound assumes an
  // egress that takes what it is offered.
  logic waiting[MODEL_FLOWS];
  logic engine_free;
  logic [WAIT_WIDTH-1:0] wait_q[MODEL_FLOWS];

  always_comb begin
    for (int flow = 0; flow < MODEL_FLOWS; flow++) begin
      waiting[flow] = 1'b0;
      for (int index = 0; index < MODEL_CELLS; index++) begin
        if (held_q[index] && cell_flow_q[index] == flow[0] &&
            seq_after(cell_seq_q[index], expect_q[flow])) begin
          waiting[flow] = 1'b1;
        end
      end
      waiting[flow] = waiting[flow] && report_valid_q[flow] &&
          seq_after(report_seq_q[flow], expect_q[flow]);
    end
  end

  assign engine_free = u_reseq.u_release.release_allow && u_reseq.u_release.loss_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < MODEL_FLOWS; flow++) wait_q[flow] <= '0;
    end else begin
      for (int flow = 0; flow < MODEL_FLOWS; flow++) begin
        logic moved;
        moved = (pop_now && !pop_stale && pop_flow == flow[0]) ||
            (skip_now && skip_flow == flow[0]);
        if (moved || !waiting[flow]) begin
          wait_q[flow] <= '0;
        end else if (wait_q[flow] != WAIT_WIDTH'(BOUND + 1) && engine_free) begin
          wait_q[flow] <= wait_q[flow] + 1'b1;
        end
      end
    end
  end

  // Reachability targets, each run as a check that must fail: a release, a
  // declared loss, and a wait of a loss timeout and a sweep period
`ifdef REACH_RELEASE
  always @(posedge clk) if (rst_n) reach_target : assert (!pop_now);
`endif
`ifdef REACH_LOSS
  always @(posedge clk) if (rst_n) reach_target : assert (!skip_now);
`endif
`ifdef REACH_WAIT
  always @(posedge clk) begin
    if (rst_n) begin
      for (int flow = 0; flow < MODEL_FLOWS; flow++) begin
        assert (wait_q[flow] < WAIT_WIDTH'(LOSS_TIMEOUT + SWEEP_PERIOD));
      end
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // Only model flows and held cells leave the engine
      if (pop_now) begin
        a_pop_held : assert (32'(u_reseq.u_release.release_cell.cell_id) < MODEL_CELLS &&
            held_q[pop_index] && u_reseq.u_release.release_cell.index ==
            flow_index(cell_flow_q[pop_index]) && cell_seq_q[pop_index] == pop_seq);
      end

      // Each number is released or declared lost exactly once, in order
      if (pop_now && !pop_stale) begin
        a_pop_order : assert (pop_seq == expect_q[pop_flow]);
      end
      if (skip_now) begin
        a_skip_order : assert (skip_seq == expect_q[skip_flow] &&
            u_reseq.u_release.act_flow == flow_index(skip_flow));
        a_skip_reported : assert (report_valid_q[skip_flow] &&
            seq_after(report_seq_q[skip_flow], skip_seq));
      end
      a_one_event : assert (!(pop_now && skip_now));

      // A dropped cell is behind its flow
      if (pop_now && pop_stale) begin
        a_stale_behind : assert (seq_after(expect_q[pop_flow], pop_seq));
      end

      // At the port, every cell taken is held, and released numbers rise
      if (port_take) begin
        a_release_held : assert (32'(release_out.cell_id) < MODEL_CELLS && held_q[port_index] &&
            !release_out.mcast && release_out.index == flow_index(cell_flow_q[port_index]));
      end
      if (port_take && !release_out.drop && port_any_q[port_flow]) begin
        a_release_rise : assert (seq_after(cell_seq_q[port_index], port_seq_q[port_flow]));
        a_release_step : assert (release_out.gap ||
            cell_seq_q[port_index] == port_seq_q[port_flow] + 1'b1);
      end

      // A blocked number is released or declared lost within the bound
      for (int flow = 0; flow < MODEL_FLOWS; flow++) begin
        assert (wait_q[flow] <= WAIT_WIDTH'(BOUND));
      end
    end
  end

endmodule
