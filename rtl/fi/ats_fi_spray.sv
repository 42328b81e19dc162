// Spray allocator and plane queues

module ats_fi_spray
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int MCAST_QUEUE_DEPTH = 8,
    parameter int ALLOC_DEPTH = 16,
    parameter int READ_LATENCY = BM_READ_LATENCY,
    parameter int QUEUE_DEPTH = NUM_FI - (NUM_FI + NUM_PLANES - 1) / NUM_PLANES
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  frame_t                                                   frame,
    // Only the epoch interval is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fi_cfg_t                                                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // VOQ scheduler
    input  logic                                                     sched_spray_alloc_valid,
    input  spray_alloc_t                                             sched_spray_alloc,
    input  mcast_head_t   [ NUM_CLASSES-1:0]                         sched_spray_mcast_head,
    output logic          [ NUM_CLASSES-1:0]                         spray_sched_mcast_ok,
    input  logic                                                     sched_spray_desc_valid,
    // The plane, type and epoch come from the allocation record, so the
    // descriptor's own copies are only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_desc_t                                               sched_spray_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [      NUM_FI-1:0]                         spray_sched_room,
    output logic          [PLANE_ID_WIDTH:0]                         spray_sched_planes_up,
    output logic                                                     spray_sched_discard_valid,
    output discard_note_t                                            spray_sched_discard,
    // Entry hub
    output logic                                                     spray_hub_cut_valid,
    output mcast_cut_t                                               spray_hub_cut,
    // VOQ buffer manager
    output logic          [  NUM_PLANES-1:0]                         spray_bm_read_valid,
    output cell_read_t    [  NUM_PLANES-1:0]                         spray_bm_read,
    input  logic          [  NUM_PLANES-1:0]                         bm_spray_beat_valid,
    input  cell_beat_t    [  NUM_PLANES-1:0]                         bm_spray_beat,
    output logic                                                     spray_bm_free_valid,
    output cell_read_t                                               spray_bm_free,
    // Plane links
    input  link_state_e   [  NUM_PLANES-1:0]                         link_spray_state,
    input  logic          [  NUM_PLANES-1:0]                         link_spray_cell_ready,
    input  link_local_t   [  NUM_PLANES-1:0]                         link_spray_local,
    output logic          [  NUM_PLANES-1:0]                         spray_link_beat_valid,
    output cell_beat_t    [  NUM_PLANES-1:0]                         spray_link_beat,
    output logic          [  NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] spray_link_mcast_wanted,
    output logic          [  NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] spray_link_mcast_sent,
    // Error status
    output logic                                                     spray_csr_queue_over
);

  localparam int PLANE_WIDTH = $clog2(NUM_PLANES);
  localparam int FI_WIDTH = $clog2(NUM_FI);
  localparam int QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam int MCAST_COUNT_WIDTH = $clog2(MCAST_QUEUE_DEPTH + 1);
  localparam int RESERVE_WIDTH = $clog2(ALLOC_DEPTH + 1);
  localparam int OCCUPANCY_WIDTH = $clog2(QUEUE_DEPTH + ALLOC_DEPTH + 1);
  localparam int MCAST_OCCUPANCY_WIDTH = $clog2(MCAST_QUEUE_DEPTH + ALLOC_DEPTH + 1);
  localparam int IN_FLIGHT_DEPTH = (READ_LATENCY + 15) / 8 + 1;
  localparam int QUEUE_ENTRY_WIDTH = $bits(spray_entry_t);

  typedef struct packed {
    logic [PLANE_WIDTH-1:0] plane;
    logic                   mcast;
    logic [EPOCH_WIDTH-1:0] epoch;
  } pending_t;

  localparam int PENDING_WIDTH = $bits(pending_t);

  if (NUM_FI < 4 || NUM_FI > MAX_FI) begin : gen_fi_check
    $error("ats_fi_spray needs NUM_FI from 4 to 64");
  end
  if (NUM_PLANES != 4 && NUM_PLANES != 8) begin : gen_planes_check
    $error("ats_fi_spray needs 4 or 8 planes");
  end

  logic          [           NUM_PLANES-1:0]                         link_up;
  logic          [           NUM_PLANES-1:0]                         purge_q;
  logic          [           NUM_PLANES-1:0]                         healthy;
  logic          [           NUM_PLANES-1:0]                         session;
  logic          [           NUM_PLANES-1:0]                         first_sent;
  logic          [           NUM_PLANES-1:0][     SEG_LEN_WIDTH-1:0] first_cells;
  logic          [           NUM_PLANES-1:0][            NUM_FI-1:0] reach;
  logic          [           NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total;
  logic          [               NUM_FI-1:0][        NUM_PLANES-1:0] mask_q;
  logic          [         PLANE_ID_WIDTH:0]                         planes_up_q;
  logic          [         PLANE_ID_WIDTH:0]                         healthy_count;

  logic                                                              unicast_alloc;
  logic                                                              mcast_alloc;
  logic          [          PLANE_WIDTH-1:0]                         unicast_plane;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                              unicast_alloc_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [               NUM_FI-1:0][       PLANE_WIDTH-1:0] next_plane;
  logic          [               NUM_FI-1:0]                         next_valid;
  logic          [          PLANE_WIDTH-1:0]                         mcast_plane;
  logic          [          EPOCH_WIDTH-1:0]                         mcast_epoch;
  logic          [          EPOCH_WIDTH-1:0]                         epoch;

  pending_t                                                          pending_in;
  pending_t                                                          pending_out;
  logic          [        PENDING_WIDTH-1:0]                         pending_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                              pending_in_ready;
  logic                                                              pending_out_valid;
  logic          [$clog2(ALLOC_DEPTH+1)-1:0]                         pending_count;
  /* verilator lint_on UNUSEDSIGNAL */
  spray_entry_t                                                      arrival_entry;

  logic          [           NUM_PLANES-1:0][     RESERVE_WIDTH-1:0] unicast_reserved_q;
  logic          [           NUM_PLANES-1:0][     RESERVE_WIDTH-1:0] mcast_reserved_q;
  logic          [           NUM_PLANES-1:0][ QUEUE_COUNT_WIDTH-1:0] unicast_count;
  logic          [           NUM_PLANES-1:0][ MCAST_COUNT_WIDTH-1:0] mcast_count;
  logic          [           NUM_PLANES-1:0]                         unicast_room;
  logic          [           NUM_PLANES-1:0]                         mcast_room;
  logic          [           NUM_PLANES-1:0]                         unicast_empty;
  logic          [           NUM_PLANES-1:0]                         mcast_empty;

  logic          [           NUM_PLANES-1:0]                         unicast_push;
  logic          [           NUM_PLANES-1:0]                         mcast_push;
  logic          [           NUM_PLANES-1:0]                         unicast_pop;
  logic          [           NUM_PLANES-1:0]                         mcast_pop;
  logic          [           NUM_PLANES-1:0]                         unicast_avail;
  logic          [           NUM_PLANES-1:0]                         mcast_avail;
  spray_entry_t  [           NUM_PLANES-1:0]                         unicast_head;
  spray_entry_t  [           NUM_PLANES-1:0]                         mcast_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [           NUM_PLANES-1:0]                         unicast_push_ready;
  logic          [           NUM_PLANES-1:0]                         mcast_push_ready;
  logic          [           NUM_PLANES-1:0]                         unicast_pop_valid;
  logic          [           NUM_PLANES-1:0]                         mcast_pop_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [           NUM_PLANES-1:0]                         free_valid;
  cell_read_t    [           NUM_PLANES-1:0]                         free;
  logic          [           NUM_PLANES-1:0]                         discard_valid;
  discard_note_t [           NUM_PLANES-1:0]                         discard;
  logic          [           NUM_PLANES-1:0]                         cut_valid;
  mcast_cut_t    [           NUM_PLANES-1:0]                         cut;

  // Plane health: link UP, and no queue left to purge since it last went down
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      link_up[p]     = (link_spray_state[p] == LINK_UP);
      reach[p]       = link_spray_local[p].reachable[NUM_FI-1:0];
      allow_total[p] = link_spray_local[p].allow_total;
      healthy[p]     = link_up[p] && !purge_q[p];
      session[p]     = healthy[p] && link_spray_local[p].peer_up;
      first_cells[p] = mcast_head[p].stamp.seg_len;
    end
  end

  always_comb begin
    healthy_count = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      healthy_count = healthy_count + (PLANE_ID_WIDTH + 1)'(healthy[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q     <= '1;
      mask_q      <= '0;
      planes_up_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        purge_q[p] <= !link_up[p] || (purge_q[p] && !(unicast_empty[p] && mcast_empty[p]));
      end
      for (int d = 0; d < NUM_FI; d++) begin
        for (int p = 0; p < NUM_PLANES; p++) mask_q[d][p] <= healthy[p] && reach[p][d];
      end
      planes_up_q <= healthy_count;
    end
  end

  assign spray_sched_planes_up = planes_up_q;

  // Per-destination allocators
  assign unicast_alloc = sched_spray_alloc_valid && !sched_spray_alloc.mcast;
  assign mcast_alloc = sched_spray_alloc_valid && sched_spray_alloc.mcast;

  ats_fi_spray_alloc #(
      .NUM_DST   (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .healthy_mask(mask_q),
      .alloc_valid (unicast_alloc),
      .alloc_dst   (sched_spray_alloc.dst_fi[FI_WIDTH-1:0]),
      .alloc_plane (unicast_plane),
      .alloc_ok    (unicast_alloc_ok),
      .next_plane  (next_plane),
      .next_valid  (next_valid)
  );

  // Room counts descriptors given a plane but not yet arrived, so it is exact
  // for the next allocation
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      unicast_room[p] = (OCCUPANCY_WIDTH'(unicast_count[p]) + OCCUPANCY_WIDTH'(unicast_reserved_q[p]))
          < OCCUPANCY_WIDTH'(QUEUE_DEPTH);
      mcast_room[p] = (MCAST_OCCUPANCY_WIDTH'(mcast_count[p]) +
          MCAST_OCCUPANCY_WIDTH'(mcast_reserved_q[p])) < MCAST_OCCUPANCY_WIDTH'(MCAST_QUEUE_DEPTH);
      unicast_empty[p] = (unicast_count[p] == '0) && (unicast_reserved_q[p] == '0);
      mcast_empty[p] = (mcast_count[p] == '0) && (mcast_reserved_q[p] == '0);
    end
    for (int d = 0; d < NUM_FI; d++) begin
      spray_sched_room[d] = next_valid[d] && unicast_room[next_plane[d]];
    end
  end

  // Multicast plane map and allowance
  ats_fi_spray_mcast #(
      .NUM_FI    (NUM_FI),
      .NUM_PLANES(NUM_PLANES)
  ) u_mcast (
      .clk               (clk),
      .rst_n             (rst_n),
      .epoch_min_interval(cfg.epoch_min_interval),
      .healthy           (healthy),
      .session           (session),
      .reach             (reach),
      .allow_total       (allow_total),
      .queue_room        (mcast_room),
      .plane_first_sent  (first_sent),
      .plane_first_cells (first_cells),
      .mcast_wanted      (spray_link_mcast_wanted),
      .mcast_sent        (spray_link_mcast_sent),
      .head              (sched_spray_mcast_head),
      .mcast_ok          (spray_sched_mcast_ok),
      .alloc_valid       (mcast_alloc),
      .alloc_class       (sched_spray_alloc.traffic_class),
      .alloc_start       (sched_spray_alloc.seg_start),
      .alloc_cells       (sched_spray_alloc.seg_cells),
      .alloc_plane       (mcast_plane),
      .alloc_epoch       (mcast_epoch),
      .epoch             (epoch)
  );

  // Planes given but not yet filled, in order
  assign pending_in.plane = sched_spray_alloc.mcast ? mcast_plane : unicast_plane;
  assign pending_in.mcast = sched_spray_alloc.mcast;
  assign pending_in.epoch = sched_spray_alloc.mcast ? mcast_epoch : epoch;

  ats_fifo_flop #(
      .WIDTH(PENDING_WIDTH),
      .DEPTH(ALLOC_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sched_spray_alloc_valid),
      .in_ready (pending_in_ready),
      .in_data  (pending_in),
      .out_valid(pending_out_valid),
      .out_ready(sched_spray_desc_valid),
      .out_data (pending_out_data),
      .count    (pending_count)
  );

  assign pending_out = pending_t'(pending_out_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unicast_reserved_q <= '0;
      mcast_reserved_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        logic unicast_up;
        logic unicast_down;
        logic mcast_up;
        logic mcast_down;
        unicast_up = unicast_alloc && (unicast_plane == PLANE_WIDTH'(p));
        unicast_down = sched_spray_desc_valid && !pending_out.mcast &&
            (pending_out.plane == PLANE_WIDTH'(p));
        mcast_up = mcast_alloc && (mcast_plane == PLANE_WIDTH'(p));
        mcast_down = sched_spray_desc_valid && pending_out.mcast &&
            (pending_out.plane == PLANE_WIDTH'(p));
        if (unicast_up != unicast_down) begin
          unicast_reserved_q[p] <= unicast_up ? unicast_reserved_q[p] + 1'b1
                                              : unicast_reserved_q[p] - 1'b1;
        end
        if (mcast_up != mcast_down) begin
          mcast_reserved_q[p] <= mcast_up ? mcast_reserved_q[p] + 1'b1 : mcast_reserved_q[p] - 1'b1;
        end
      end
    end
  end

  // Write the arriving descriptor into its plane's queue
  assign arrival_entry.cell_ptr = sched_spray_desc.cell_ptr;
  assign arrival_entry.mcast = pending_out.mcast;
  assign arrival_entry.dst_fi = sched_spray_desc.dest[FI_ID_WIDTH-1:0];
  assign arrival_entry.traffic_class = sched_spray_desc.traffic_class;
  assign arrival_entry.stamp.seq = sched_spray_desc.seq;
  assign arrival_entry.stamp.epoch = pending_out.epoch;
  assign arrival_entry.stamp.seg_len = sched_spray_desc.seg_len;

  for (genvar p = 0; p < NUM_PLANES; p++) begin : gen_plane
    assign unicast_push[p] = sched_spray_desc_valid && !pending_out.mcast &&
        (pending_out.plane == PLANE_WIDTH'(p));
    assign mcast_push[p] = sched_spray_desc_valid && pending_out.mcast &&
        (pending_out.plane == PLANE_WIDTH'(p));

    ats_fi_spray_queue #(
        .WIDTH(QUEUE_ENTRY_WIDTH),
        .DEPTH(QUEUE_DEPTH)
    ) u_unicast (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(unicast_push[p]),
        .push_data (arrival_entry),
        .push_ready(unicast_push_ready[p]),
        .pop_slot  (unicast_pop[p]),
        .pop_valid (unicast_pop_valid[p]),
        .pop_data  (unicast_head[p]),
        .avail     (unicast_avail[p]),
        .count     (unicast_count[p])
    );

    ats_fi_spray_queue #(
        .WIDTH(QUEUE_ENTRY_WIDTH),
        .DEPTH(MCAST_QUEUE_DEPTH)
    ) u_mcast_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(mcast_push[p]),
        .push_data (arrival_entry),
        .push_ready(mcast_push_ready[p]),
        .pop_slot  (mcast_pop[p]),
        .pop_valid (mcast_pop_valid[p]),
        .pop_data  (mcast_head[p]),
        .avail     (mcast_avail[p]),
        .count     (mcast_count[p])
    );

    ats_fi_spray_plane #(
        .PLANE          (p),
        .IN_FLIGHT_DEPTH(IN_FLIGHT_DEPTH)
    ) u_plane (
        .clk          (clk),
        .rst_n        (rst_n),
        .frame        (frame),
        .link_up      (link_up[p]),
        .cell_ready   (link_spray_cell_ready[p]),
        .purge        (purge_q[p]),
        .unicast_avail(unicast_avail[p]),
        .unicast_entry(unicast_head[p]),
        .unicast_pop  (unicast_pop[p]),
        .mcast_avail  (mcast_avail[p]),
        .mcast_entry  (mcast_head[p]),
        .mcast_pop    (mcast_pop[p]),
        .read_valid   (spray_bm_read_valid[p]),
        .read         (spray_bm_read[p]),
        .beat_valid   (bm_spray_beat_valid[p]),
        .beat         (bm_spray_beat[p]),
        .tx_beat_valid(spray_link_beat_valid[p]),
        .tx_beat      (spray_link_beat[p]),
        .free_valid   (free_valid[p]),
        .free         (free[p]),
        .discard_valid(discard_valid[p]),
        .discard      (discard[p]),
        .cut_valid    (cut_valid[p]),
        .cut          (cut[p]),
        .first_sent   (first_sent[p])
    );
  end

  // Releases and discards come from one plane per cycle, by the plane phases
  always_comb begin
    spray_bm_free_valid = 1'b0;
    spray_bm_free = '0;
    spray_sched_discard_valid = 1'b0;
    spray_sched_discard = '0;
    spray_hub_cut_valid = 1'b0;
    spray_hub_cut = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      spray_bm_free_valid = spray_bm_free_valid || free_valid[p];
      if (free_valid[p]) spray_bm_free = spray_bm_free | free[p];
      spray_sched_discard_valid = spray_sched_discard_valid || discard_valid[p];
      if (discard_valid[p]) spray_sched_discard = spray_sched_discard | discard[p];
      spray_hub_cut_valid = spray_hub_cut_valid || cut_valid[p];
      if (cut_valid[p]) spray_hub_cut = spray_hub_cut | cut[p];
    end
  end

  // Report an arrival that finds its plane queue full. The room check at
  // allocation keeps the queues within their bound, so this only marks a
  // broken bound, and the arrival is lost.
  logic queue_over;
  logic queue_over_q;

  assign queue_over = ((unicast_push & ~unicast_push_ready) | (mcast_push & ~mcast_push_ready)) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_over_q <= 1'b0;
    end else begin
      if (queue_over || queue_over_q) queue_over_q <= queue_over;
    end
  end

  assign spray_csr_queue_over = queue_over_q;

endmodule
