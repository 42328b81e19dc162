// Egress checker

module ats_fi_egress_chk
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_PLANES   = 8,
    parameter int EGRESS_CELLS = 4096
) (
    input logic clk,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done,

    // Plane links and staging
    input logic       [NUM_PLANES-1:0] beat_valid,
    input cell_beat_t [NUM_PLANES-1:0] beat,
    input logic       [NUM_PLANES-1:0] stage_in_ready,

    // Host ports
    input logic          [NUM_HOST_PORTS-1:0]                      tvalid,
    input logic          [NUM_HOST_PORTS-1:0]                      tready,
    input logic          [NUM_HOST_PORTS-1:0][HOST_DATA_WIDTH-1:0] tdata,
    input logic          [NUM_HOST_PORTS-1:0][HOST_KEEP_WIDTH-1:0] tkeep,
    input logic          [NUM_HOST_PORTS-1:0]                      tlast,
    input host_tx_user_t [NUM_HOST_PORTS-1:0]                      tuser,
    input logic                                                    gap_error,

    // Buffer cells
    input logic                              alloc_valid,
    input logic                              alloc_spare_valid,
    input logic                              alloc_ok,
    input logic          [CELL_ID_WIDTH-1:0] alloc_cell,
    input logic          [ READ_STREAMS-1:0] grant_valid,
    input egress_visit_t [ READ_STREAMS-1:0] grant_visit,
    input logic          [   READ_STREAMS:0] free_valid,
    input egress_free_t  [   READ_STREAMS:0] free_cell,

    // Reassembly and occupancy
    input logic [            4:0]                       enqueue_count,
    input logic [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] unicast_held,
    input logic [CELL_COUNT_WIDTH-1:0]                  mcast_held
);

  localparam int CELL_INDEX_WIDTH = $clog2(EGRESS_CELLS);

  // The helper takes a whole cell number and uses its bank bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_WIDTH-1:0] bank_of(input logic [CELL_ID_WIDTH-1:0] cell_id);
    return cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // -------------------------------------------------------------------------
  // Host ports
  // -------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_HOST_PORTS; port++) begin : gen_port
    logic [HOST_KEEP_WIDTH-1:0] keep;
    logic                       in_packet_q;

    assign keep = tkeep[port];

    ats_common_handshake_chk #(
        .WIDTH(HOST_DATA_WIDTH + HOST_KEEP_WIDTH + 1 + $bits(host_tx_user_t))
    ) u_axi_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(tvalid[port]),
        .ready(tready[port]),
        .data ({tdata[port], tkeep[port], tlast[port], tuser[port]})
    );

    // Keep is contiguous from byte 0, and whole on every transfer but the last
    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid[port] |-> keep[0] && ((keep & (keep + 1'b1)) == '0))
    else $error("egress: port %0d keep %h not contiguous", port, keep);

    a_keep_whole :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid[port] && !tlast[port] |-> &keep)
    else $error("egress: port %0d short transfer before the last", port);

    a_user_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid[port] |-> tuser[port].reserved == '0)
    else $error("egress: port %0d tuser reserved bits set", port);

    // A packet goes without gaps once its first transfer is valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_packet_q <= 1'b0;
      end else begin
        if (tvalid[port] && tready[port]) in_packet_q <= !tlast[port];
      end
    end

    a_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n) in_packet_q |-> tvalid[port])
    else $error("egress: port %0d gap inside a packet", port);

    a_user_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid[port] && tready[port] && !tlast[port] |=> $stable(
        tuser[port]
    ))
    else $error("egress: port %0d tuser changed inside a packet", port);
  end

  a_no_gap_event :
  assert property (@(posedge clk) disable iff (!rst_n) !gap_error)
  else $error("egress: gap error");

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> tvalid == '0)
  else $error("egress: host transfer during initialization");

  // -------------------------------------------------------------------------
  // Plane links: cells of eight beats, never refused by the staging
  // -------------------------------------------------------------------------
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_plane
    logic [BEAT_INDEX_WIDTH:0] beat_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else begin
        if (beat_valid[plane]) begin
          beat_q <= (beat_q == (BEAT_INDEX_WIDTH + 1)'(BEATS_PER_CELL - 1)) ? '0 : beat_q + 1'b1;
        end
      end
    end

    a_staging_room :
    assert property (@(posedge clk) disable iff (!rst_n) beat_valid[plane] |-> stage_in_ready[plane])
    else $error("egress: plane %0d staging full", plane);

    a_cell_framing :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[plane] |-> beat[plane].sop == (beat_q == '0) &&
                              beat[plane].eop == (beat_q == (BEAT_INDEX_WIDTH + 1)'(BEATS_PER_CELL - 1)))
    else $error("egress: plane %0d beat out of its cell framing", plane);

    a_cell_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid[plane] && !beat[plane].eop |-> ##[1:2] beat_valid[plane])
    else $error("egress: plane %0d cell beats more than one cycle apart", plane);
  end

  // -------------------------------------------------------------------------
  // Buffer cells: allocated once, freed once, read only while held, and the
  // write and the reads that start together use different banks
  // -------------------------------------------------------------------------
  logic [EGRESS_CELLS-1:0] held_q;
  logic                    write_now;
  logic                    alloc_new;

  assign write_now = alloc_valid && alloc_ok;
  assign alloc_new = write_now && !alloc_spare_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int index = 0; index <= READ_STREAMS; index++) begin
        if (free_valid[index]) held_q[free_cell[index].cell_id[CELL_INDEX_WIDTH-1:0]] <= 1'b0;
      end
      if (alloc_new) held_q[alloc_cell[CELL_INDEX_WIDTH-1:0]] <= 1'b1;
    end
  end

  a_alloc_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_new |-> !held_q[alloc_cell[CELL_INDEX_WIDTH-1:0]])
  else $error("egress: cell %0d allocated twice", alloc_cell);

  a_spare_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_now && alloc_spare_valid |-> held_q[alloc_cell[CELL_INDEX_WIDTH-1:0]])
  else $error("egress: spare cell %0d not held", alloc_cell);

  for (genvar index = 0; index <= READ_STREAMS; index++) begin : gen_free
    a_free_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[index] |-> held_q[free_cell[index].cell_id[CELL_INDEX_WIDTH-1:0]])
    else $error("egress: cell %0d freed while not held", free_cell[index].cell_id);
  end

  a_frees_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(free_valid[0] && free_valid[1] && free_cell[0].cell_id == free_cell[1].cell_id) &&
      !(free_valid[0] && free_valid[2] && free_cell[0].cell_id == free_cell[2].cell_id) &&
      !(free_valid[1] && free_valid[2] && free_cell[1].cell_id == free_cell[2].cell_id))
  else $error("egress: one cell freed twice in a cycle");

  for (genvar stream = 0; stream < READ_STREAMS; stream++) begin : gen_stream
    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid[stream] |-> held_q[grant_visit[stream].cell_id[CELL_INDEX_WIDTH-1:0]])
    else $error("egress: cell %0d read while not held", grant_visit[stream].cell_id);

    a_bank_apart_from_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid[stream] && grant_visit[stream].data && write_now |->
            bank_of(
        grant_visit[stream].cell_id
    ) != bank_of(
        alloc_cell
    ))
    else $error("egress: read and write start in bank %0d together", bank_of(alloc_cell));
  end

  a_read_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid == '1 && grant_visit[0].data && grant_visit[1].data |->
          bank_of(
      grant_visit[0].cell_id
  ) != bank_of(
      grant_visit[1].cell_id
  ))
  else $error("egress: two reads start in one bank");

  // -------------------------------------------------------------------------
  // Reassembly and counters
  // -------------------------------------------------------------------------
  a_enqueue_room :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue_count <= 5'd16)
  else $error("egress: enqueue FIFO over its depth");

  // Count the cells held, from the allocations and frees themselves
  int held_count_q;
  int frees_now;

  always_comb begin
    frees_now = 0;
    for (int index = 0; index <= READ_STREAMS; index++) frees_now += int'(free_valid[index]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= 0;
    end else begin
      held_count_q <= held_count_q + int'(alloc_new) - frees_now;
    end
  end

  a_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) held_count_q <= EGRESS_CELLS)
  else $error("egress: %0d cells held, above the %0d of the buffer", held_count_q, EGRESS_CELLS);

  a_counts_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(unicast_held[0]) + 32'(unicast_held[1]) + 32'(unicast_held[2]) + 32'(unicast_held[3]) +
       32'(unicast_held[4]) + 32'(unicast_held[5]) + 32'(unicast_held[6]) +
       32'(unicast_held[7]) + 32'(mcast_held)) <= EGRESS_CELLS)
  else $error("egress: unicast and multicast counts above the buffer size");

endmodule
