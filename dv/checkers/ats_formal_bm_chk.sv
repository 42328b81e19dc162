// VOQ buffer manager ownership and order checker

module ats_formal_bm_chk
  import ats_pkg::*;
#(
    parameter int NUM_FI = 64,
    parameter int VOQ_CELLS = 32768,
    parameter int NUM_QUEUES = NUM_FI * NUM_CLASSES + NUM_CLASSES
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 init_done,
    input logic [NUM_HOST_PORTS-1:0]                            pool_valid,
    input logic [NUM_HOST_PORTS-1:0][CELL_PTR_WIDTH-1:0]        pool_cell,
    input logic [NUM_HOST_PORTS-1:0]                            pool_pop,
    input logic [NUM_HOST_PORTS-1:0][CELL_COUNT_WIDTH-1:0]      pool_count,
    input logic [NUM_HOST_PORTS-1:0]                            link_valid,
    input packer_bm_link_t [NUM_HOST_PORTS-1:0]                 link,
    input logic                                                 splice_valid,
    // The multicast group is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input packer_bm_splice_t                                    splice,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                 rsp_valid,
    input dequeue_rsp_t                                         rsp,
    input logic                                                 free_valid,
    input cell_read_t                                           free
);

  localparam int PTR_WIDTH = $clog2(VOQ_CELLS);
  localparam int LANE_BITS = $clog2(NUM_HOST_PORTS);

  typedef enum logic [1:0] {
    OWNER_POOL   = 2'd0,
    OWNER_PACKER = 2'd1,
    OWNER_QUEUE  = 2'd2,
    OWNER_READ   = 2'd3
  } owner_e;

  typedef struct packed {
    logic [PTR_WIDTH-1:0] ptr;
    logic                 first;
    logic                 last;
  } entry_t;

  localparam int QUEUE_WIDTH = $clog2(NUM_QUEUES);

  function automatic logic [QUEUE_WIDTH-1:0] queue_index(voq_id_t voq);
    if (voq.mcast) return QUEUE_WIDTH'(NUM_FI * NUM_CLASSES + int'(voq.traffic_class));
    return QUEUE_WIDTH'(int'(voq.dst_fi) * NUM_CLASSES + int'(voq.traffic_class));
  endfunction

  // Ghost owners, next links and queue contents
  owner_e owner_q[VOQ_CELLS];
  logic [PTR_WIDTH-1:0] next_q[VOQ_CELLS];
  entry_t queue_q[NUM_QUEUES][$];
  int pool_owned[NUM_HOST_PORTS];

  // Check a spliced segment against the links the packer wrote
  logic splice_chain_ok;
  logic splice_owned_ok;

  // Cell k of a segment is its head k for the first BM_SUBLISTS cells, else
  // the link of cell k - BM_SUBLISTS
  function automatic logic [PTR_WIDTH-1:0] chain_cell(packer_bm_splice_t segment,
                                                      logic [PTR_WIDTH-1:0] earlier[$], int index);
    if (index < BM_SUBLISTS) return segment.head[index][PTR_WIDTH-1:0];
    return next_q[earlier[index-BM_SUBLISTS]];
  endfunction

  always_comb begin
    logic [PTR_WIDTH-1:0] cells[$];
    splice_chain_ok = 1'b1;
    splice_owned_ok = 1'b1;
    for (int index = 0; index < int'(splice.cells); index++) begin
      cells.push_back(chain_cell(splice, cells, index));
      if (owner_q[cells[index]] != OWNER_PACKER) splice_owned_ok = 1'b0;
    end
    for (int index = 0; index < BM_SUBLISTS && index < int'(splice.cells); index++) begin
      if (cells[int'(splice.cells)-1-index] != splice.tail[index][PTR_WIDTH-1:0]) splice_chain_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < VOQ_CELLS; index++) owner_q[index] <= OWNER_POOL;
      for (int queue = 0; queue < NUM_QUEUES; queue++) queue_q[queue].delete();
    end else begin
      if (free_valid) owner_q[free.cell_ptr[PTR_WIDTH-1:0]] <= OWNER_POOL;

      for (int lane = 0; lane < NUM_HOST_PORTS; lane++) begin
        if (pool_valid[lane] && pool_pop[lane]) owner_q[pool_cell[lane][PTR_WIDTH-1:0]] <= OWNER_PACKER;
        if (link_valid[lane]) next_q[link[lane].cell_ptr[PTR_WIDTH-1:0]] <= link[lane].next_ptr[PTR_WIDTH-1:0];
      end

      if (rsp_valid) begin
        logic [QUEUE_WIDTH-1:0] queue;
        queue = queue_index(rsp.voq);
        owner_q[rsp.cell_ptr[PTR_WIDTH-1:0]] <= OWNER_READ;
        if (queue_q[queue].size() != 0) void'(queue_q[queue].pop_front());
      end

      // Segment cells join the queue in chain order
      if (splice_valid) begin
        logic [PTR_WIDTH-1:0] cells[$];
        logic [QUEUE_WIDTH-1:0] queue;
        queue = queue_index(splice.voq);
        for (int index = 0; index < int'(splice.cells); index++) begin
          cells.push_back(chain_cell(splice, cells, index));
          owner_q[cells[index]] <= OWNER_QUEUE;
          queue_q[queue].push_back('{ptr: cells[index], first: index == 0,
                                     last: index == int'(splice.cells) - 1});
        end
      end
    end
  end

  // Cells held by each pool
  always_comb begin
    for (int lane = 0; lane < NUM_HOST_PORTS; lane++) pool_owned[lane] = 0;
    for (int index = 0; index < VOQ_CELLS; index++) begin
      if (owner_q[index] == OWNER_POOL) pool_owned[index % NUM_HOST_PORTS]++;
    end
  end

  // Expected head of the responding queue
  entry_t rsp_expected;
  logic rsp_queue_empty;

  always_comb begin
    logic [QUEUE_WIDTH-1:0] queue;
    queue = queue_index(rsp.voq);
    rsp_queue_empty = (queue_q[queue].size() == 0);
    rsp_expected = rsp_queue_empty ? '0 : queue_q[queue][0];
  end

  for (genvar lane = 0; lane < NUM_HOST_PORTS; lane++) begin : gen_lane
    a_pop_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_valid[lane] && pool_pop[lane] |-> pool_cell[lane][LANE_BITS-1:0] == LANE_BITS'(lane))
    else $error("bm ownership: port %0d popped cell %0d of another pool", lane, pool_cell[lane]);

    a_pop_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_valid[lane] && pool_pop[lane] |-> owner_q[pool_cell[lane][PTR_WIDTH-1:0]] == OWNER_POOL)
    else $error("bm ownership: port %0d popped cell %0d, which is not free", lane, pool_cell[lane]);

    a_pool_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done |-> int'(pool_count[lane]) == pool_owned[lane])
    else $error("bm ownership: pool %0d counts %0d, %0d cells free", lane, pool_count[lane],
                pool_owned[lane]);
  end

  a_splice_chain :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid |-> splice_chain_ok && splice_owned_ok)
  else $error("bm ownership: spliced segment is not a chain of cells held by the packer");

  a_rsp_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> owner_q[rsp.cell_ptr[PTR_WIDTH-1:0]] == OWNER_QUEUE)
  else $error("bm ownership: dequeued cell %0d is not queued", rsp.cell_ptr);

  a_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> !rsp_queue_empty && rsp.cell_ptr[PTR_WIDTH-1:0] == rsp_expected.ptr &&
      rsp.seg_start == rsp_expected.first && rsp.seg_end == rsp_expected.last)
  else $error("bm order: dequeued cell %0d, expected %0d", rsp.cell_ptr, rsp_expected.ptr);

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> owner_q[free.cell_ptr[PTR_WIDTH-1:0]] == OWNER_READ)
  else $error("bm ownership: freed cell %0d is not in read", free.cell_ptr);

endmodule
