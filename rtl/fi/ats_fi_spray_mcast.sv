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
    input  logic        [   NUM_PLANES-1:0]                         healthy,
    input  logic        [   NUM_PLANES-1:0]                         session,
    input  logic        [   NUM_PLANES-1:0][            NUM_FI-1:0] reach,
    input  logic        [   NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] allow_total,
    input  logic        [   NUM_PLANES-1:0]                         queue_room,
    input  logic        [   NUM_PLANES-1:0]                         plane_first_sent,
    input  logic        [   NUM_PLANES-1:0][     SEG_LEN_WIDTH-1:0] plane_first_cells,
    output logic        [   NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] mcast_wanted,
    output logic        [   NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] mcast_sent,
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
  localparam int QUEUED_WIDTH = 6;
  localparam int ROOM_WIDTH = SEG_LEN_WIDTH + 1;
  localparam int CLASS_INDEX_WIDTH = $clog2(NUM_CLASSES);

  logic [           NUM_FI-1:0]                         matters;
  logic [       NUM_PLANES-1:0]                         usable;
  logic [       NUM_PLANES-1:0]                         usable_q;
  logic [       NUM_PLANES-1:0]                         map_q;
  logic [       NUM_PLANES-1:0]                         map_prev_q;
  logic [      COUNT_WIDTH-1:0]                         usable_count;
  logic [       NUM_PLANES-1:0][       COUNT_WIDTH-1:0] usable_rank;
  logic [       NUM_PLANES-1:0]                         ranked_q;
  logic [       NUM_PLANES-1:0][       COUNT_WIDTH-1:0] rank_q;
  logic [      COUNT_WIDTH-1:0]                         ranked_count_q;
  logic [      HASH_VALUES-1:0][       PLANE_WIDTH-1:0] usable_table;
  logic [       NUM_PLANES-1:0]                         staged_q;
  logic [      HASH_VALUES-1:0][       PLANE_WIDTH-1:0] staged_table_q;
  logic [      HASH_VALUES-1:0][       PLANE_WIDTH-1:0] map_table_q;
  logic [      EPOCH_WIDTH-1:0]                         epoch_q;
  logic [      TIMER_WIDTH-1:0]                         timer_q;
  logic                                                 map_change;
  logic [      NUM_CLASSES-1:0][       PLANE_WIDTH-1:0] class_plane_q;
  logic [      NUM_CLASSES-1:0][       GROUP_WIDTH-1:0] class_group_q;
  logic [      NUM_CLASSES-1:0]                         class_valid_q;
  logic [      NUM_CLASSES-1:0]                         was_open_q;
  logic [       NUM_PLANES-1:0]                         session_q;
  logic [      NUM_CLASSES-1:0][     SEG_LEN_WIDTH-1:0] class_cells_q;
  logic [      NUM_CLASSES-1:0]                         open_q;
  logic [      NUM_CLASSES-1:0][       PLANE_WIDTH-1:0] open_plane_q;
  logic [      NUM_CLASSES-1:0][       EPOCH_WIDTH-1:0] open_epoch_q;
  logic [      NUM_CLASSES-1:0][     SEG_LEN_WIDTH-1:0] open_left_q;
  logic [       NUM_PLANES-1:0]                         plane_busy;
  logic [                  1:0]                         guard_q;
  logic [       NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] started_q;
  logic [       NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] report_q;
  logic [       NUM_PLANES-1:0][CREDIT_COUNT_WIDTH-1:0] wanted_q;
  logic [       NUM_PLANES-1:0][      QUEUED_WIDTH-1:0] queued_q;
  logic [      NUM_CLASSES-1:0]                         reg_q;
  logic [      NUM_CLASSES-1:0][       PLANE_WIDTH-1:0] reg_plane_q;
  logic [      NUM_CLASSES-1:0][     SEG_LEN_WIDTH-1:0] reg_cells_q;
  logic [      NUM_CLASSES-1:0][CREDIT_COUNT_WIDTH-1:0] reg_end_q;
  logic [      NUM_CLASSES-1:0]                         reg_ready;
  logic [      NUM_CLASSES-1:0]                         reg_take;
  logic [       NUM_PLANES-1:0]                         plane_take;
  logic [       NUM_PLANES-1:0][     SEG_LEN_WIDTH-1:0] plane_take_cells;
  logic [       NUM_PLANES-1:0]                         plane_take_q;
  logic [       NUM_PLANES-1:0]                         plane_take_late_q;
  logic                                                 drop_valid_q;
  logic [      PLANE_WIDTH-1:0]                         drop_plane_q;
  logic [    SEG_LEN_WIDTH-1:0]                         drop_cells_q;
  logic [       NUM_PLANES-1:0][     SEG_LEN_WIDTH-1:0] plane_take_cells_q;
  logic [       NUM_PLANES-1:0][        ROOM_WIDTH-1:0] room_q;
  logic [      NUM_CLASSES-1:0]                         covered_q;
  logic [      NUM_CLASSES-1:0]                         reg_stale;
  logic                                                 drop_valid;
  logic [CLASS_INDEX_WIDTH-1:0]                         drop_class;
  logic [      PLANE_WIDTH-1:0]                         drop_plane;
  logic                                                 map_settled;
  logic [      PLANE_WIDTH-1:0]                         start_plane;
  logic [    SEG_LEN_WIDTH-1:0]                         left;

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

  // Rank of every usable plane, then the plane of every hash value under
  // the usable set, each registered
  always_comb begin
    usable_count = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      usable_rank[p] = usable_count;
      usable_count   = usable_count + COUNT_WIDTH'(usable_q[p]);
    end
    for (int h = 0; h < HASH_VALUES; h++) begin
      usable_table[h] = '0;
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (ranked_q[p] && rank_q[p] == COUNT_WIDTH'(REMAINDER[ranked_count_q][h])) begin
          usable_table[h] = PLANE_WIDTH'(p);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked_q       <= '0;
      rank_q         <= '0;
      ranked_count_q <= '0;
    end else begin
      ranked_q       <= usable_q;
      rank_q         <= usable_rank;
      ranked_count_q <= usable_count;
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
      staged_q       <= ranked_q;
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

  // Plane of each class's head segment, one cycle after its group shows. The
  // registrations take the head as it was then, beside its plane, because
  // the head comes late from the scheduler. The guard after a start and the
  // cycle after a segment closes cover the cycle by which the copy lags. The
  // counts follow the session a cycle late, for the same reason, and a start
  // takes the session as it is.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_plane_q <= '0;
      class_group_q <= '0;
      class_valid_q <= '0;
      class_cells_q <= '0;
      was_open_q    <= '0;
      session_q     <= '0;
    end else begin
      was_open_q <= open_q;
      session_q  <= session;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_group_q[c] <= head[c].group;
        class_plane_q[c] <= map_table_q[group_hash(head[c].group)];
        class_valid_q[c] <= head[c].valid;
        class_cells_q[c] <= head[c].cells;
      end
    end
  end

  // Register each class's head segment as wanted on its plane once its
  // plane is settled, one class per plane and cycle, lowest class first. A
  // plane takes a registration only while its wanted count stays within one
  // longest segment of the ALLOW total, so every grant, which covers the
  // wanted count up to that much, ends on a segment boundary. A registration
  // ends when the segment starts, or is given up when the head leaves or the
  // map moves it to another plane, one per cycle.
  assign map_settled = (map_prev_q == map_q) && (map_q != '0);

  always_comb begin
    drop_valid = 1'b0;
    drop_class = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      reg_ready[c] = class_valid_q[c] && !open_q[c] && !was_open_q[c] && !reg_q[c] &&
          (guard_q == '0) &&
          map_settled && session_q[class_plane_q[c]] &&
          !plane_take_q[class_plane_q[c]] && !plane_take_late_q[class_plane_q[c]] &&
          ({1'b0, class_cells_q[c]} <= room_q[class_plane_q[c]]);
      reg_stale[c] = reg_q[c] && !open_q[c] && session_q[reg_plane_q[c]] && (!class_valid_q[c] ||
          (map_settled &&
           class_plane_q[c] != reg_plane_q[c]));
      if (reg_stale[c]) begin
        drop_valid = 1'b1;
        drop_class = CLASS_INDEX_WIDTH'(c);
      end
    end
    // Compare the classes pairwise, so the choice is flat
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_take[c] = reg_ready[c];
      for (int lower = 0; lower < c; lower++) begin
        if (reg_ready[lower] && class_plane_q[lower] == class_plane_q[c]) reg_take[c] = 1'b0;
      end
    end
    for (int p = 0; p < NUM_PLANES; p++) begin
      plane_take[p] = 1'b0;
      plane_take_cells[p] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (reg_take[c] && class_plane_q[c] == PLANE_WIDTH'(p)) begin
          plane_take[p] = 1'b1;
          plane_take_cells[p] = plane_take_cells[p] | class_cells_q[c];
        end
      end
    end
  end

  assign drop_plane = reg_plane_q[drop_class];

  // Registration room and coverage, registered. A registration reaches the
  // wanted count a cycle later and the room a cycle after that, so a plane
  // takes no registration in the two cycles after one. A class is covered
  // from the second cycle of its registration, and a total only grows within
  // a session, so a stale value only delays a start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q             <= '0;
      drop_valid_q       <= 1'b0;
      drop_plane_q       <= '0;
      drop_cells_q       <= '0;
      plane_take_q       <= '0;
      plane_take_late_q  <= '0;
      plane_take_cells_q <= '0;
      covered_q          <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        logic [CREDIT_COUNT_WIDTH-1:0] ahead;
        ahead = wanted_q[p] - allow_total[p];
        room_q[p] <= (ahead > CREDIT_COUNT_WIDTH'(PE_MCAST_WINDOW)) ? '0 :
            ROOM_WIDTH'(CREDIT_COUNT_WIDTH'(PE_MCAST_WINDOW) - ahead);
      end
      plane_take_q <= plane_take;
      plane_take_late_q <= plane_take_q;
      drop_valid_q <= drop_valid;
      drop_plane_q <= drop_plane;
      drop_cells_q <= reg_cells_q[drop_class];
      plane_take_cells_q <= plane_take_cells;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        covered_q[c] <= reg_q[c] && !count_ahead(reg_end_q[c], allow_total[reg_plane_q[c]]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_q       <= '0;
      reg_plane_q <= '0;
      reg_cells_q <= '0;
      reg_end_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (reg_take[c]) begin
          reg_q[c]       <= 1'b1;
          reg_plane_q[c] <= class_plane_q[c];
          reg_cells_q[c] <= class_cells_q[c];
          reg_end_q[c]   <= wanted_q[class_plane_q[c]] + CREDIT_COUNT_WIDTH'(class_cells_q[c]);
        end else if ((alloc_valid && alloc_start && alloc_class == CLASS_WIDTH'(c)) ||
                     (drop_valid && drop_class == CLASS_INDEX_WIDTH'(c)) ||
                     (reg_q[c] && !session_q[reg_plane_q[c]])) begin
          reg_q[c] <= 1'b0;
        end
      end
    end
  end

  // Counts of the link session on each plane, all zero out of session.
  // Started counts every segment given the plane and, a cycle late, every
  // registration given up. Sent counts first cells as they leave for the link, and takes
  // the started count whenever no started segment is left to leave, so a
  // registration given up is reported only behind the segments started
  // before it. The PE settles its count from the sent count, so a segment
  // still queued here must not be in it. The allocation's valid comes late
  // from the scheduler's commit, so both outcomes of a start are formed
  // ahead and the valid only selects between them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      report_q  <= '0;
      queued_q  <= '0;
      wanted_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_PLANES; p++) begin
        logic start;
        logic given_up;
        logic [QUEUED_WIDTH-1:0] queued_idle;
        logic [QUEUED_WIDTH-1:0] queued_start;
        logic [CREDIT_COUNT_WIDTH-1:0] started_idle;
        logic [CREDIT_COUNT_WIDTH-1:0] started_start;
        logic [CREDIT_COUNT_WIDTH-1:0] report_sent;
        logic [CREDIT_COUNT_WIDTH-1:0] report_idle;
        logic [CREDIT_COUNT_WIDTH-1:0] report_start;
        start = alloc_valid && alloc_start && start_plane == PLANE_WIDTH'(p);
        given_up = drop_valid_q && drop_plane_q == PLANE_WIDTH'(p);

        // Form both outcomes
        queued_idle = queued_q[p] - QUEUED_WIDTH'(plane_first_sent[p]);
        queued_start = queued_q[p] + 1'b1 - QUEUED_WIDTH'(plane_first_sent[p]);
        started_idle = started_q[p] + (given_up ? CREDIT_COUNT_WIDTH'(drop_cells_q) : '0);
        started_start = started_idle + CREDIT_COUNT_WIDTH'(alloc_cells);
        report_sent = plane_first_sent[p] ?
            report_q[p] + CREDIT_COUNT_WIDTH'(plane_first_cells[p]) : report_q[p];
        report_idle = (queued_idle == '0) ? started_idle : report_sent;
        report_start = (queued_start == '0) ? started_start : report_sent;

        // Select by the start
        if (!session_q[p]) begin
          started_q[p] <= '0;
          report_q[p]  <= '0;
          queued_q[p]  <= '0;
          wanted_q[p]  <= '0;
        end else begin
          started_q[p] <= start ? started_start : started_idle;
          queued_q[p]  <= start ? queued_start : queued_idle;
          report_q[p]  <= start ? report_start : report_idle;
          if (plane_take_q[p]) begin
            wanted_q[p] <= wanted_q[p] + CREDIT_COUNT_WIDTH'(plane_take_cells_q[p]);
          end
        end
      end
    end
  end

  assign mcast_wanted = wanted_q;
  assign mcast_sent   = report_q;

  // One open segment per multicast queue, and at most one per plane, so the
  // cells of two segments never mix on a link. A start waits for its
  // registration and for the ALLOW total to reach the registration's end,
  // and the next start waits two cycles for the counts to settle.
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
        mcast_ok[c] = head[c].valid && (class_group_q[c] == head[c].group) && map_settled &&
            (guard_q == '0) && session[plane] && reg_q[c] && (reg_plane_q[c] == plane) &&
            !plane_busy[plane] && queue_room[plane] &&
            covered_q[c];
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
