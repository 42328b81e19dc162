// Scheduler issue and sequence stamping

module ats_fi_voq_sched_issue
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int DEQ_LATENCY = BM_DEQ_LATENCY,
    parameter int INFO_DEPTH = 4,
    parameter int OUT_DEPTH = 4,
    parameter int NUM_UNICAST = NUM_FI * NUM_CLASSES,
    parameter int NUM_QUEUES = NUM_UNICAST + NUM_CLASSES,
    parameter int QUEUE_WIDTH = $clog2(NUM_QUEUES),
    parameter int UNICAST_WIDTH = $clog2(NUM_UNICAST),
    parameter int MEMBER_WIDTH = $clog2(NUM_FI + 1),
    parameter int PICK_COPIES = 6
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Only the data slot flag is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                              frame,
    /* verilator lint_on UNUSEDSIGNAL */
    // Selection
    input  logic                                                pick_valid,
    input  logic         [  PICK_COPIES-1:0][  CLASS_WIDTH-1:0] pick_class,
    // The multicast member is known by its flag, so a unicast width suffices
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  PICK_COPIES-1:0][ MEMBER_WIDTH-1:0] pick_member,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  PICK_COPIES-1:0]                    pick_mcast,
    output logic                                                refund,
    // Credit balances
    output logic         [UNICAST_WIDTH-1:0]                    check_voq,
    input  logic                                                check_nonzero,
    input  logic                                                check_one,
    output logic                                                take_valid,
    input  logic         [              4:0]                    hold_valid,
    input  logic         [              4:0][UNICAST_WIDTH-1:0] hold_voq,
    // Spray
    input  logic         [       NUM_FI-1:0]                    room,
    input  logic         [  NUM_CLASSES-1:0]                    mcast_ok,
    output logic                                                alloc_valid,
    output spray_alloc_t                                        alloc,
    output mcast_head_t  [  NUM_CLASSES-1:0]                    mcast_head,
    output logic                                                desc_valid,
    output cell_desc_t                                          desc,
    // Multicast heads
    input  logic                                                head_load_valid,
    input  logic         [  CLASS_WIDTH-1:0]                    head_load_class,
    input  logic         [SEG_LEN_WIDTH-1:0]                    head_load_cells,
    input  logic         [  GROUP_WIDTH-1:0]                    head_load_group,
    output logic         [  NUM_CLASSES-1:0]                    head_valid,
    output logic         [  NUM_CLASSES-1:0]                    mcast_ready,
    output logic                                                head_done_valid,
    output logic         [  QUEUE_WIDTH-1:0]                    head_done_voq,
    // Buffer manager
    output logic                                                deq_valid,
    output dequeue_req_t                                        deq,
    output voq_id_t                                             deq_read_voq,
    input  logic                                                rsp_valid,
    // The response's queue is only compared by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  dequeue_rsp_t                                        rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Flags and reports
    output logic                                                used_set_valid,
    output logic                                                exhaust_valid,
    output logic         [UNICAST_WIDTH-1:0]                    issue_voq,
    output logic                                                seq_write_valid,
    output logic         [UNICAST_WIDTH-1:0]                    seq_write_voq,
    output logic         [    SEQ_WIDTH-1:0]                    seq_write_next,
    output logic         [  NUM_UNICAST-1:0]                    seq_valid,
    input  logic                                                seq_clear_valid,
    input  logic         [UNICAST_WIDTH-1:0]                    seq_clear_voq
);

  typedef struct packed {
    logic [QUEUE_WIDTH-1:0]   queue_index;
    logic                     mcast;
    logic [FI_ID_WIDTH-1:0]   dst_fi;
    logic [CLASS_WIDTH-1:0]   traffic_class;
    logic [GROUP_WIDTH-1:0]   group;
    logic [SEQ_WIDTH-1:0]     seq;
    logic [SEG_LEN_WIDTH-1:0] seg_len;
  } info_t;

  localparam int INFO_WIDTH = $bits(info_t);
  localparam int DESC_WIDTH = $bits(cell_desc_t);

  // Copies of the pick by reader
  localparam int COPY_HEAD = 0;
  localparam int COPY_CHECK = 1;
  localparam int COPY_SEQ = 2;
  localparam int COPY_DEQUEUE = 3;
  localparam int COPY_ALLOC = 4;
  localparam int COPY_READ = 5;

  if (PICK_COPIES != 6) begin : gen_copy_check
    $error("ats_fi_voq_sched_issue needs six copies of the pick");
  end

  // A stamp waits in the info FIFO from S4 until its answer. With a commit in
  // every cycle, a latency of L finds L - 1 stamps there when the next one
  // comes, and the FIFO takes none while full, even as one leaves.
  if (DEQ_LATENCY < 2 || DEQ_LATENCY > INFO_DEPTH) begin : gen_latency_check
    $error("ats_fi_voq_sched_issue needs a dequeue latency from 2 to INFO_DEPTH");
  end

  logic [   NUM_CLASSES-1:0]                    head_valid_q;
  logic [   NUM_CLASSES-1:0][SEG_LEN_WIDTH-1:0] head_cells_q;
  logic [   NUM_CLASSES-1:0][SEG_LEN_WIDTH-1:0] head_left_q;
  logic [   NUM_CLASSES-1:0][  GROUP_WIDTH-1:0] head_group_q;

  logic [   CLASS_WIDTH-1:0]                    head_class;
  logic                                         mcast_pick;
  logic [   CLASS_WIDTH-1:0]                    seq_class;
  logic                                         seq_mcast;
  logic [   CLASS_WIDTH-1:0]                    deq_class;
  logic                                         deq_mcast;
  logic [   CLASS_WIDTH-1:0]                    alloc_class;
  logic                                         alloc_mcast;
  logic [$clog2(NUM_FI)-1:0]                    dst_index;
  logic [   QUEUE_WIDTH-1:0]                    queue_index;
  logic                                         held;
  logic                                         commit;
  logic                                         first_cell;

  // ---------------------------------------------------------------------------
  // Commit: the state check after selection
  // ---------------------------------------------------------------------------
  assign head_class = pick_class[COPY_HEAD];
  assign mcast_pick = pick_mcast[COPY_HEAD];
  assign check_voq = UNICAST_WIDTH'({pick_member[COPY_CHECK], pick_class[COPY_CHECK]});
  assign seq_class = pick_class[COPY_SEQ];
  assign seq_mcast = pick_mcast[COPY_SEQ];
  assign queue_index = seq_mcast ? QUEUE_WIDTH'(NUM_UNICAST + int'(seq_class))
                           : QUEUE_WIDTH'({pick_member[COPY_SEQ], seq_class});
  assign deq_class = pick_class[COPY_DEQUEUE];
  assign deq_mcast = pick_mcast[COPY_DEQUEUE];
  assign alloc_class = pick_class[COPY_ALLOC];
  assign alloc_mcast = pick_mcast[COPY_ALLOC];

  always_comb begin
    held = 1'b0;
    for (int i = 0; i < 5; i++) held = held || (hold_valid[i] && hold_voq[i] == check_voq);
  end

  // A unicast pick needs credit and room on its plane, a multicast pick the
  // spray's consent for its segment
  assign dst_index = $clog2(NUM_FI)'(pick_member[COPY_HEAD]);
  assign take_valid = pick_valid && !mcast_pick && room[dst_index] && !held;
  assign first_cell = (head_left_q[head_class] == head_cells_q[head_class]);
  assign commit = mcast_pick ? (pick_valid && head_valid_q[head_class] && mcast_ok[head_class])
                             : (take_valid && check_nonzero);
  assign refund = pick_valid && !commit;

  // The allocation's multicast flag is the commit's own, so that the spray's
  // multicast valid reduces to the multicast commit in synthesis and leaves
  // the unicast room and credit checks out of its cone
  assign alloc_valid = commit;
  assign alloc.mcast = mcast_pick;
  assign alloc.dst_fi = alloc_mcast ? '0 : FI_ID_WIDTH'(pick_member[COPY_ALLOC]);
  assign alloc.traffic_class = alloc_class;
  assign alloc.seg_start = mcast_pick && first_cell;
  assign alloc.seg_cells = head_cells_q[head_class];

  assign deq_valid = commit;
  assign deq.voq.mcast = deq_mcast;
  assign deq.voq.dst_fi = deq_mcast ? '0 : FI_ID_WIDTH'(pick_member[COPY_DEQUEUE]);
  assign deq.voq.traffic_class = deq_class;

  // The same queue for the buffer manager's head reads
  assign deq_read_voq.mcast = pick_mcast[COPY_READ];
  assign deq_read_voq.dst_fi = pick_mcast[COPY_READ] ? '0 : FI_ID_WIDTH'(pick_member[COPY_READ]);
  assign deq_read_voq.traffic_class = pick_class[COPY_READ];

  assign used_set_valid = commit && !mcast_pick;
  assign exhaust_valid = commit && !mcast_pick && check_one;
  assign issue_voq = check_voq;

  // Multicast head segments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      head_cells_q <= '0;
      head_left_q  <= '0;
      head_group_q <= '0;
    end else begin
      if (commit && mcast_pick) begin
        head_left_q[head_class] <= head_left_q[head_class] - 1'b1;
        if (head_left_q[head_class] == SEG_LEN_WIDTH'(1)) head_valid_q[head_class] <= 1'b0;
      end
      if (head_load_valid) begin
        head_valid_q[head_load_class] <= 1'b1;
        head_cells_q[head_load_class] <= head_load_cells;
        head_left_q[head_load_class]  <= head_load_cells;
        head_group_q[head_load_class] <= head_load_group;
      end
    end
  end

  assign head_done_valid = commit && mcast_pick && (head_left_q[head_class] == SEG_LEN_WIDTH'(1));
  assign head_done_voq = queue_index;
  assign head_valid = head_valid_q;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mcast_head[c].valid = head_valid_q[c];
      mcast_head[c].group = head_group_q[c];
      mcast_head[c].cells = head_cells_q[c];
      mcast_ready[c] = head_valid_q[c] && mcast_ok[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence numbers, read at commit and stamped a cycle later
  // ---------------------------------------------------------------------------
  logic  [      NUM_QUEUES-1:0] seq_known_q;
  logic  [(1<<QUEUE_WIDTH)-1:0] seq_known_padded;
  logic  [       SEQ_WIDTH-1:0] seq_rdata;
  logic                         stamp_valid_q;
  info_t                        stamp_q;
  logic                         stamp_known_q;
  logic                         stamp_forward_q;
  logic  [       SEQ_WIDTH-1:0] stamp_forward_seq_q;
  logic  [       SEQ_WIDTH-1:0] seq;
  info_t                        stamped;

  ats_ram_1r1w #(
      .DATA_WIDTH(SEQ_WIDTH),
      .DEPTH     (NUM_QUEUES)
  ) u_seq (
      .clk    (clk),
      .rd_en  (commit && !(stamp_valid_q && stamp_q.queue_index == queue_index)),
      .rd_addr(queue_index),
      .rd_data(seq_rdata),
      .wr_en  (stamp_valid_q),
      .wr_addr(stamp_q.queue_index),
      .wr_data(seq + 1'b1)
  );

  assign seq_known_padded = (1 << QUEUE_WIDTH)'(seq_known_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid_q   <= 1'b0;
      stamp_known_q   <= 1'b0;
      stamp_forward_q <= 1'b0;
      seq_known_q     <= '0;
    end else begin
      stamp_valid_q   <= commit;
      stamp_known_q   <= seq_known_padded[queue_index];
      stamp_forward_q <= commit && stamp_valid_q && (stamp_q.queue_index == queue_index);
      if (stamp_valid_q) seq_known_q[stamp_q.queue_index] <= 1'b1;
      if (seq_clear_valid) seq_known_q[QUEUE_WIDTH'(seq_clear_voq)] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      stamp_q.queue_index   <= queue_index;
      stamp_q.mcast         <= seq_mcast;
      stamp_q.dst_fi        <= seq_mcast ? '0 : FI_ID_WIDTH'(pick_member[COPY_SEQ]);
      stamp_q.traffic_class <= seq_class;
      stamp_q.group         <= head_group_q[head_class];
      stamp_q.seq           <= '0;
      stamp_q.seg_len       <= (mcast_pick && first_cell) ? head_cells_q[head_class] : '0;
      stamp_forward_seq_q   <= seq + 1'b1;
    end
  end

  // Back-to-back cells of one queue_index take the number just written
  assign seq = stamp_forward_q ? stamp_forward_seq_q : stamp_known_q ? seq_rdata : '0;

  always_comb begin
    stamped     = stamp_q;
    stamped.seq = seq;
  end

  assign seq_write_valid = stamp_valid_q && !stamp_q.mcast;
  assign seq_write_voq = UNICAST_WIDTH'(stamp_q.queue_index);
  assign seq_write_next = seq + 1'b1;
  assign seq_valid = seq_known_q[NUM_UNICAST-1:0];

  // ---------------------------------------------------------------------------
  // Dequeue responses and descriptors
  // ---------------------------------------------------------------------------
  // Occupancy and the queue of each response are watched by the bound
  // checker, which proves these FIFOs never overflow or run dry
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  info_in_ready;
  logic                                  info_out_valid;
  info_t                                 info;
  logic                                  out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [          INFO_WIDTH-1:0] info_out_data;
  cell_desc_t                            built;
  logic                                  out_valid;
  logic       [          DESC_WIDTH-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(INFO_DEPTH+1)-1:0] info_count;
  logic       [ $clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ats_fifo_flop #(
      .WIDTH(INFO_WIDTH),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stamp_valid_q),
      .in_ready (info_in_ready),
      .in_data  (stamped),
      .out_valid(info_out_valid),
      .out_ready(rsp_valid),
      .out_data (info_out_data),
      .count    (info_count)
  );

  assign info = info_t'(info_out_data);

  always_comb begin
    built.cell_ptr      = rsp.cell_ptr;
    built.cell_type     = info.mcast ? CELL_MCAST : CELL_UNICAST;
    built.traffic_class = info.traffic_class;
    built.dest          = info.mcast ? info.group : DEST_WIDTH'(info.dst_fi);
    built.seq           = info.seq;
    built.epoch         = '0;
    built.seg_len       = info.seg_len;
    built.seg_start     = rsp.seg_start;
    built.seg_end       = rsp.seg_end;
  end

  // One descriptor per data slot toward the spray
  ats_fifo_flop #(
      .WIDTH(DESC_WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid),
      .in_ready (out_in_ready),
      .in_data  (built),
      .out_valid(out_valid),
      .out_ready(frame.data_slot),
      .out_data (out_data),
      .count    (out_count)
  );

  assign desc_valid = out_valid && frame.data_slot;
  assign desc = cell_desc_t'(out_data);

endmodule
