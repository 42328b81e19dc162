// Spray multicast plane choice

module ats_fi_spray_mcast
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int NUM_PLANES = 8,
    parameter int PLANE_WIDTH = $clog2(NUM_PLANES)
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic        [  TIMER_WIDTH-1:0]                         epoch_min_interval,
    input  logic        [   NUM_PLANES-1:0]                         link_up,
    input  logic        [   NUM_PLANES-1:0]                         link_down,
    input  logic        [   NUM_PLANES-1:0]                         healthy,
    input  logic        [   NUM_PLANES-1:0][            NUM_FI-1:0] reach,
    input  logic        [   NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total,
    input  logic        [   NUM_PLANES-1:0]                         queue_room,
    input  mcast_head_t [  NUM_CLASSES-1:0]                         head,
    output logic        [  NUM_CLASSES-1:0]                         mcast_ok,
    input  logic                                                    alloc_valid,
    input  logic        [  CLASS_WIDTH-1:0]                         alloc_class,
    input  logic                                                    alloc_start,
    input  logic        [SEG_LEN_WIDTH-1:0]                         alloc_cells,
    output logic        [  PLANE_WIDTH-1:0]                         alloc_plane,
    output logic        [  EPOCH_WIDTH-1:0]                         alloc_epoch,
    output logic        [  EPOCH_WIDTH-1:0]                         epoch
);

  localparam int COUNT_WIDTH = $clog2(NUM_PLANES + 1);
  localparam int HASH_WIDTH = 3;
  localparam int HASH_VALUES = 1 << HASH_WIDTH;
  localparam int COUNT_VALUES = 1 << COUNT_WIDTH;
  localparam logic [1:0] START_GUARD = 2'd2;

  logic [       NUM_FI-1:0]                         matters;
  logic [   NUM_PLANES-1:0]                         usable;
  logic [   NUM_PLANES-1:0]                         usable_q;
  logic [   NUM_PLANES-1:0]                         map_q;
  logic [   NUM_PLANES-1:0]                         map_prev_q;
  logic [  COUNT_WIDTH-1:0]                         usable_count;
  logic [   NUM_PLANES-1:0][       COUNT_WIDTH-1:0] usable_rank;
  logic [  HASH_VALUES-1:0][       PLANE_WIDTH-1:0] usable_table;
  logic [   NUM_PLANES-1:0]                         staged_q;
  logic [  HASH_VALUES-1:0][       PLANE_WIDTH-1:0] staged_table_q;
  logic [  HASH_VALUES-1:0][       PLANE_WIDTH-1:0] map_table_q;
  logic [  EPOCH_WIDTH-1:0]                         epoch_q;
  logic [  TIMER_WIDTH-1:0]                         timer_q;
  logic                                             map_change;
  logic [  NUM_CLASSES-1:0][       PLANE_WIDTH-1:0] class_plane_q;
  logic [  NUM_CLASSES-1:0][       GROUP_WIDTH-1:0] class_group_q;
  logic [  NUM_CLASSES-1:0]                         open_q;
  logic [  NUM_CLASSES-1:0][       PLANE_WIDTH-1:0] open_plane_q;
  logic [  NUM_CLASSES-1:0][       EPOCH_WIDTH-1:0] open_epoch_q;
  logic [  NUM_CLASSES-1:0][     SEG_LEN_WIDTH-1:0] open_left_q;
  logic [   NUM_PLANES-1:0]                         plane_busy;
  logic [              1:0]                         guard_q;
  logic [   NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] sent_q;
  logic [   NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] avail_q;
  logic [  PLANE_WIDTH-1:0]                         start_plane;
  logic [SEG_LEN_WIDTH-1:0]                         left;

  // Fold a group into three bits
  function automatic logic [HASH_WIDTH-1:0] group_hash(input logic [GROUP_WIDTH-1:0] group);
    return group[2:0] ^ group[5:3] ^ group[8:6] ^ group[11:9];
  endfunction

  // Remainder of each hash value by each plane count, as a constant table
  function automatic logic [COUNT_VALUES-1:0][HASH_VALUES-1:0][HASH_WIDTH-1:0] remainder_table();
    for (int count = 0; count < COUNT_VALUES; count++) begin
      for (int hash = 0; hash < HASH_VALUES; hash++) begin
        remainder_table[count][hash] = (count == 0 || count > NUM_PLANES) ? HASH_WIDTH'(hash) : HASH_WIDTH'(hash % count);
      end
    end
  endfunction

  localparam logic [COUNT_VALUES-1:0][HASH_VALUES-1:0][HASH_WIDTH-1:0] REMAINDER = remainder_table();

  // A plane carries multicast when it reaches every FI that any healthy plane
  // reaches, so one absent FI does not stop multicast
  always_comb begin
    matters = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (healthy[p]) matters = matters | reach[p];
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      usable[p] = healthy[p] && ((reach[p] | ~matters) == '1);
    end
  end

  // Plane of every hash value under the usable set, staged a cycle
  always_comb begin
    usable_count = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      usable_rank[p] = usable_count;
      usable_count   = usable_count + COUNT_WIDTH'(usable_q[p]);
    end
    for (int h = 0; h < HASH_VALUES; h++) begin
      usable_table[h] = '0;
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (usable_q[p] && usable_rank[p] == COUNT_WIDTH'(REMAINDER[usable_count][h])) begin
          usable_table[h] = PLANE_WIDTH'(p);
        end
      end
    end
  end

  // Take a new map, and a new epoch with it, at most once per interval
  assign map_change = (staged_q != map_q) && (timer_q >= epoch_min_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usable_q       <= '0;
      staged_q       <= '0;
      staged_table_q <= '0;
      map_q          <= '0;
      map_table_q    <= '0;
      map_prev_q     <= '0;
      epoch_q        <= '0;
      timer_q        <= '1;
    end else begin
      usable_q       <= usable;
      staged_q       <= usable_q;
      staged_table_q <= usable_table;
      map_prev_q     <= map_q;
      if (map_change) begin
        map_q       <= staged_q;
        map_table_q <= staged_table_q;
        epoch_q     <= epoch_q + 1'b1;
        timer_q     <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  assign epoch = epoch_q;

  // Plane of each class's head segment, one cycle after its group shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_plane_q <= '0;
      class_group_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_group_q[c] <= head[c].group;
        class_plane_q[c] <= map_table_q[group_hash(head[c].group)];
      end
    end
  end

  // Allowance left on each plane. A DOWN link takes the total it last
  // advertised as used, because the PE takes the allowance back when its link
  // leaves UP. A TRAINING link keeps a total that grows, since the PE link
  // may already be UP and have given a window, and takes one that falls
  // behind, which a restarted PE advertises.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q  <= '0;
      avail_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        logic [CREDIT_COUNT_WIDTH-1:0] diff;
        diff = allow_total[p] - sent_q[p];
        avail_q[p] <= diff[CREDIT_COUNT_WIDTH-1] ? '0 : diff;
        if (link_down[p] || (!link_up[p] && diff[CREDIT_COUNT_WIDTH-1])) begin
          sent_q[p] <= allow_total[p];
        end else if (alloc_valid && alloc_start && start_plane == PLANE_WIDTH'(p)) begin
          sent_q[p] <= sent_q[p] + CREDIT_COUNT_WIDTH'(alloc_cells);
        end
      end
    end
  end

  // One open segment per multicast queue, and at most one per plane, so the
  // cells of two segments never mix on a link. A start waits for the
  // allowance to cover the whole segment, and the next start waits two cycles
  // for the allowance to settle.
  always_comb begin
    plane_busy = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (open_q[c]) plane_busy[open_plane_q[c]] = 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [PLANE_WIDTH-1:0] plane;
      plane = class_plane_q[c];
      if (open_q[c]) begin
        mcast_ok[c] = queue_room[open_plane_q[c]];
      end else begin
        mcast_ok[c] = head[c].valid && (class_group_q[c] == head[c].group) &&
            (map_prev_q == map_q) && (map_q != '0) && (guard_q == '0) && healthy[plane] &&
            !plane_busy[plane] && queue_room[plane] &&
            (avail_q[plane] >= CREDIT_COUNT_WIDTH'(head[c].cells));
      end
    end
  end

  assign start_plane = class_plane_q[alloc_class];
  assign alloc_plane = alloc_start ? start_plane : open_plane_q[alloc_class];
  assign alloc_epoch = alloc_start ? epoch_q : open_epoch_q[alloc_class];
  assign left = alloc_start ? alloc_cells - 1'b1 : open_left_q[alloc_class] - 1'b1;

  // Open segments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      open_plane_q <= '0;
      open_epoch_q <= '0;
      open_left_q  <= '0;
      guard_q      <= '0;
    end else begin
      if (alloc_valid) begin
        open_q[alloc_class]      <= (left != '0);
        open_left_q[alloc_class] <= left;
      end
      if (alloc_valid && alloc_start) begin
        open_plane_q[alloc_class] <= start_plane;
        open_epoch_q[alloc_class] <= epoch_q;
      end
      if (alloc_valid && alloc_start) guard_q <= START_GUARD;
      else if (guard_q != '0) guard_q <= guard_q - 1'b1;
    end
  end

endmodule
