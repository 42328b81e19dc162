// Egress port and class queues

module ats_fi_egress_queue
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int EGRESS_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Descriptors from reassembly
    input  logic            enqueue_valid,
    output logic            enqueue_ready,
    input  egress_enqueue_t enqueue,

    // Non-empty queues of every host port
    output logic [NUM_HOST_PORTS-1:0][NUM_CLASSES-1:0] nonempty,

    // Dequeue by one host port per cycle, answered in the next cycle
    input  logic                           dequeue_valid,
    input  logic         [QUEUE_WIDTH-1:0] dequeue_queue,
    output logic                           response_valid,
    output logic         [ PORT_WIDTH-1:0] response_port,
    output desc_id_t                       response_id,
    output egress_desc_t                   response_desc
);

  localparam int DESC_DEPTH = 2 * EGRESS_CELLS;
  localparam int CELL_INDEX_WIDTH = $clog2(EGRESS_CELLS);
  localparam int DESC_INDEX_WIDTH = CELL_INDEX_WIDTH + 1;

  // RAM banks of up to 1,024 descriptors, each with its own address nets
  localparam int BANKS = (DESC_DEPTH > 1024) ? DESC_DEPTH / 1024 : 1;
  localparam int BANK_ROWS = DESC_DEPTH / BANKS;
  localparam int ROW_WIDTH = $clog2(BANK_ROWS);
  localparam int BANK_SEL_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic     [ NUM_QUEUES-1:0] valid_q;
  desc_id_t [ NUM_QUEUES-1:0] head_q;
  desc_id_t [ NUM_QUEUES-1:0] tail_q;
  logic     [ NUM_QUEUES-1:0] pending_q;
  logic     [ NUM_QUEUES-1:0] single_q;
  logic     [QUEUE_WIDTH-1:0] pending_queue_q;
  desc_id_t                   link_rd;
  logic                       push;
  logic                       pop;
  logic                       pop_last;
  logic                       push_to_popped;
  logic                       link_wr_en;

  function automatic logic [DESC_INDEX_WIDTH-1:0] index_of(input desc_id_t id);
    return {id.discard, id.cell_id[CELL_INDEX_WIDTH-1:0]};
  endfunction

  function automatic logic [BANK_SEL_WIDTH-1:0] bank_of(input logic [DESC_INDEX_WIDTH-1:0] index);
    return (BANKS > 1) ? BANK_SEL_WIDTH'(index >> ROW_WIDTH) : '0;
  endfunction

  logic                                   enqueue_q;
  logic            [     QUEUE_WIDTH-1:0] enqueue_target_q;
  desc_id_t                               enqueue_id_q;
  logic            [      NUM_QUEUES-1:0] enqueue_queue_q;
  logic            [           BANKS-1:0] desc_wr_sel_q;
  logic            [           BANKS-1:0][ROW_WIDTH-1:0] desc_wr_row_q;
  logic            [           BANKS-1:0] link_wr_sel_q;
  egress_desc_t    [           BANKS-1:0] desc_wr_data_q;
  desc_id_t        [           BANKS-1:0] link_wr_data_q;
  logic            [           BANKS-1:0][ROW_WIDTH-1:0] link_wr_row_q;
  logic            [DESC_INDEX_WIDTH-1:0] rd_index;
  logic            [  BANK_SEL_WIDTH-1:0] rd_bank;
  logic            [  BANK_SEL_WIDTH-1:0] rd_bank_q;
  logic            [           BANKS-1:0] rd_banks_q;
  logic            [           BANKS-1:0][$bits(egress_desc_t)-1:0] desc_bank_rd;
  logic            [           BANKS-1:0][$bits(desc_id_t)-1:0] link_bank_rd;
  desc_id_t                               enqueue_tail;
  logic                                   push_valid;

  // Every descriptor is taken, and is registered before it is linked
  assign enqueue_ready = 1'b1;

  // Look up the tail of the queue a cycle ahead, past the push in flight
  assign enqueue_tail = (enqueue_q && enqueue_target_q == enqueue.target) ?
      enqueue_id_q : tail_q[enqueue.target];

  // Register the descriptor. The queue is kept one-hot for the head and tail
  // updates, and each RAM bank has write address and data registers of its
  // own, zero for the other banks, because the pins of the RAM macros are a
  // heavy load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enqueue_q       <= 1'b0;
      enqueue_target_q <= '0;
      enqueue_id_q    <= '0;
      enqueue_queue_q <= '0;
      desc_wr_sel_q   <= '0;
      desc_wr_row_q   <= '0;
      desc_wr_data_q  <= '0;
      link_wr_sel_q   <= '0;
      link_wr_row_q   <= '0;
      link_wr_data_q  <= '0;
    end else begin
      if (enqueue_valid || enqueue_q) begin
        enqueue_q       <= enqueue_valid;
        enqueue_queue_q <= enqueue_valid ? NUM_QUEUES'(1) << enqueue.target : '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          desc_wr_sel_q[bank] <= enqueue_valid &&
              bank_of(index_of(enqueue.id)) == BANK_SEL_WIDTH'(bank);
          desc_wr_row_q[bank] <= (enqueue_valid &&
              bank_of(index_of(enqueue.id)) == BANK_SEL_WIDTH'(bank)) ?
              ROW_WIDTH'(index_of(enqueue.id)) : '0;
          desc_wr_data_q[bank] <= (enqueue_valid &&
              bank_of(index_of(enqueue.id)) == BANK_SEL_WIDTH'(bank)) ? enqueue.desc : '0;
        end
      end
      if (enqueue_valid) begin
        enqueue_target_q <= enqueue.target;
        enqueue_id_q    <= enqueue.id;
        for (int bank = 0; bank < BANKS; bank++) begin
          link_wr_sel_q[bank] <= bank_of(index_of(enqueue_tail)) == BANK_SEL_WIDTH'(bank);
          link_wr_row_q[bank] <= (bank_of(index_of(enqueue_tail)) == BANK_SEL_WIDTH'(bank)) ?
              ROW_WIDTH'(index_of(enqueue_tail)) : '0;
          link_wr_data_q[bank] <= (bank_of(index_of(enqueue_tail)) == BANK_SEL_WIDTH'(bank)) ?
              enqueue.id : '0;
        end
      end
    end
  end

  assign push = enqueue_q;
  assign push_valid = |(valid_q & enqueue_queue_q);
  assign pop = dequeue_valid && valid_q[dequeue_queue];

  // A queue with one descriptor empties on a pop, and a push to it in the same
  // cycle starts it again. Whether the head is the tail is kept as a flag, to
  // keep the compare off the dequeue path.
  assign pop_last = pop && single_q[dequeue_queue] && !pending_q[dequeue_queue];
  assign push_to_popped = pop && enqueue_queue_q[dequeue_queue];
  assign link_wr_en = push_valid && !(push_to_popped && pop_last);

  // Descriptors and links, indexed by descriptor identity, in banks. The
  // read address is held at zero in the banks not read.
  assign rd_index = index_of(head_q[dequeue_queue]);
  assign rd_bank  = bank_of(rd_index);

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic                 rd_sel;
    logic [ROW_WIDTH-1:0] rd_row;

    assign rd_sel = rd_bank == BANK_SEL_WIDTH'(bank);
    assign rd_row = rd_sel ? ROW_WIDTH'(rd_index) : '0;

    // The walks take the descriptor only in the cycle of the response
    ats_ram_1r1w #(
        .DATA_WIDTH($bits(egress_desc_t)),
        .DEPTH     (BANK_ROWS),
        .HOLD_READ (1'b0)
    ) u_desc_ram (
        .clk    (clk),
        .rd_en  (pop && rd_sel),
        .rd_addr(rd_row),
        .rd_data(desc_bank_rd[bank]),
        .wr_en  (push && desc_wr_sel_q[bank]),
        .wr_addr(desc_wr_row_q[bank]),
        .wr_data(desc_wr_data_q[bank])
    );

    ats_ram_1r1w #(
        .DATA_WIDTH($bits(desc_id_t)),
        .DEPTH     (BANK_ROWS)
    ) u_link_ram (
        .clk    (clk),
        .rd_en  (pop && !pop_last && rd_sel),
        .rd_addr(rd_row),
        .rd_data(link_bank_rd[bank]),
        .wr_en  (link_wr_en && link_wr_sel_q[bank]),
        .wr_addr(link_wr_row_q[bank]),
        .wr_data(link_wr_data_q[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q  <= '0;
      rd_banks_q <= '0;
    end else begin
      if (pop) begin
        rd_bank_q  <= rd_bank;
        rd_banks_q <= BANKS'(1) << rd_bank;
      end
    end
  end

  // Select the descriptor bank one-hot
  always_comb begin
    response_desc = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      response_desc = response_desc |
          ({$bits(egress_desc_t){rd_banks_q[bank]}} & desc_bank_rd[bank]);
    end
  end
  assign link_rd = link_bank_rd[rd_bank_q];

  // Queue heads and tails. After a pop the next head comes from the link RAM
  // one cycle later. Pops of one queue are four cycles apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= '0;
      single_q        <= '0;
      head_q          <= '0;
      tail_q          <= '0;
      pending_q       <= '0;
      pending_queue_q <= '0;
    end else begin
      if (pending_q != '0) begin
        head_q[pending_queue_q]    <= link_rd;
        single_q[pending_queue_q]  <= link_rd == tail_q[pending_queue_q];
        pending_q[pending_queue_q] <= 1'b0;
      end
      if (pop) begin
        if (pop_last) begin
          valid_q[dequeue_queue] <= 1'b0;
        end else begin
          pending_q[dequeue_queue] <= 1'b1;
          pending_queue_q          <= dequeue_queue;
        end
      end
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (enqueue_queue_q[queue]) begin
          tail_q[queue]   <= enqueue_id_q;
          single_q[queue] <= 1'b0;
          if (!valid_q[queue] || (push_to_popped && pop_last)) begin
            valid_q[queue]  <= 1'b1;
            single_q[queue] <= 1'b1;
            head_q[queue]   <= enqueue_id_q;
          end
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        nonempty[port][traffic_class] = valid_q[port*NUM_CLASSES+traffic_class];
      end
    end
  end

  // Answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
      response_port  <= '0;
      response_id    <= '0;
    end else begin
      if (pop || response_valid) response_valid <= pop;
      if (pop) begin
        response_port <= dequeue_queue[QUEUE_WIDTH-1-:PORT_WIDTH];
        response_id   <= head_q[dequeue_queue];
      end
    end
  end

endmodule
