// Resequencer list storage

module ats_fi_reseq_store
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int NUM_FLOWS = 512,
    parameter int NUM_PLANES = 8,
    parameter int EGRESS_CELLS = 4096,
    parameter int FLOW_INDEX_WIDTH = $clog2(NUM_FLOWS),
    parameter int PLANE_INDEX_WIDTH = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1,
    parameter int LIST_WIDTH = FLOW_INDEX_WIDTH + PLANE_INDEX_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Tails, owned by the append pipeline
    input  logic                     tail_rd_en,
    input  logic [   LIST_WIDTH-1:0] tail_rd_list,
    output logic [CELL_ID_WIDTH-1:0] tail_rd_cell,
    input  logic                     tail_wr_en,
    input  logic [   LIST_WIDTH-1:0] tail_wr_list,
    input  logic [CELL_ID_WIDTH-1:0] tail_wr_cell,

    // Links, written by the append pipeline
    input logic                     node_wr_en,
    input logic [CELL_ID_WIDTH-1:0] node_wr_cell,
    input logic [CELL_ID_WIDTH-1:0] node_wr_next,
    input logic [    SEQ_WIDTH-1:0] node_wr_seq,
    input logic                     link_clear_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CELL_ID_WIDTH-1:0] link_clear_cell,
    /* verilator lint_on UNUSEDSIGNAL */

    // New list heads (first cell into an empty list), two ports on different planes
    input logic [1:0]                        head_set_en,
    input logic [1:0][ FLOW_INDEX_WIDTH-1:0] head_set_flow,
    input logic [1:0][PLANE_INDEX_WIDTH-1:0] head_set_plane,
    input logic [1:0][    CELL_ID_WIDTH-1:0] head_set_cell,
    input logic [1:0][        SEQ_WIDTH-1:0] head_set_seq,

    // List state lookups
    input  logic [FLOW_INDEX_WIDTH-1:0] busy_rd_flow,
    output logic [      NUM_PLANES-1:0] busy_rd,
    input  logic [FLOW_INDEX_WIDTH-1:0] sweep_flow,
    output logic [      NUM_PLANES-1:0] sweep_busy,

    // Head load for the release engine, data one cycle after the request and
    // the link flags of those heads one cycle after the data
    input  logic                                           head_rd_en,
    input  logic [FLOW_INDEX_WIDTH-1:0]                    head_rd_flow,
    output logic [      NUM_PLANES-1:0]                    head_rd_valid,
    output logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] head_rd_cell,
    output logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] head_rd_seq,
    output logic [      NUM_PLANES-1:0]                    head_late_linked,

    // Head write-back of a flow leaving the release engine
    input logic                                           head_wb_en,
    input logic [FLOW_INDEX_WIDTH-1:0]                    head_wb_flow,
    input logic [      NUM_PLANES-1:0][CELL_ID_WIDTH-1:0] head_wb_cell,
    input logic [      NUM_PLANES-1:0][    SEQ_WIDTH-1:0] head_wb_seq,
    input logic [      NUM_PLANES-1:0]                    head_wb_keep,

    // Pops by the release engine. The chain read follows the list popped last
    // cycle at its new head, the pick read any other head. Cell numbers are
    // sized for eight banks, so their top bits can be unused.
    input  logic                     chain_rd_en,
    input  logic                     chain_pop,
    input  logic                     pick_rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CELL_ID_WIDTH-1:0] pick_rd_cell,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CELL_ID_WIDTH-1:0] node_rd_next,
    output logic [    SEQ_WIDTH-1:0] node_rd_seq,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CELL_ID_WIDTH-1:0] refill_cell,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     refill_linked,
    input  logic                     refill_keep,
    output logic                     refill_late_linked,
    input  logic                     busy_clear_en,
    input  logic [   LIST_WIDTH-1:0] busy_clear_list
);

  localparam int NUM_LISTS = NUM_FLOWS * NUM_PLANES;
  localparam int CELL_INDEX_WIDTH = $clog2(EGRESS_CELLS);
  localparam int HEAD_WIDTH = CELL_ID_WIDTH + SEQ_WIDTH;

  logic [NUM_FLOWS-1:0][NUM_PLANES-1:0] busy_q;
  logic [NUM_FLOWS-1:0][NUM_PLANES-1:0] fresh_q;
  logic [EGRESS_CELLS-1:0] link_q;

  localparam int FLOW_GROUPS = NUM_FLOWS / 8;
  localparam int CELL_GROUPS = EGRESS_CELLS / 64;

  // Node RAM banks of up to 1,024 cells
  localparam int NODE_BANKS = (EGRESS_CELLS > 1024) ? EGRESS_CELLS / 1024 : 1;
  localparam int NODE_BANK_CELLS = EGRESS_CELLS / NODE_BANKS;
  localparam int NODE_ROW_WIDTH = $clog2(NODE_BANK_CELLS);
  localparam int NODE_BANK_WIDTH = (NODE_BANKS > 1) ? $clog2(NODE_BANKS) : 1;

  // Flag clears, decoded in two parts a cycle after their request
  logic                    fresh_clear_q;
  logic [FLOW_GROUPS-1:0]  fresh_clear_high_q;
  logic [7:0]              fresh_clear_low_q;
  logic [NUM_PLANES-1:0]   fresh_keep_q;
  logic                    link_clear_q;
  logic [CELL_GROUPS-1:0]  link_clear_high_q;
  logic [63:0]             link_clear_low_q;
  logic                    link_set_q;
  logic [CELL_INDEX_WIDTH-1:0] link_set_cell_q;
  logic [CELL_GROUPS-1:0]  link_set_high_q;
  logic [63:0]             link_set_low_q;

  logic [NUM_PLANES-1:0] fresh_sel_q;
  logic [NUM_PLANES-1:0] busy_sel_q;
  logic [NUM_PLANES-1:0] forward_sel_q;
  logic [NUM_PLANES-1:0][HEAD_WIDTH-1:0] forward_head_q;
  logic [NUM_PLANES-1:0][HEAD_WIDTH-1:0] set_head_rd;
  logic [NUM_PLANES-1:0][HEAD_WIDTH-1:0] wb_head_rd;

  // Plane of each list index
  function automatic logic [LIST_WIDTH-1:0] list_of(input logic [FLOW_INDEX_WIDTH-1:0] flow,
                                                    input logic [PLANE_INDEX_WIDTH-1:0] plane);
    return {flow, plane};
  endfunction

  // Tails
  ats_ram_1r1w #(
      .DATA_WIDTH(CELL_ID_WIDTH),
      .DEPTH     (NUM_LISTS)
  ) u_tail_ram (
      .clk    (clk),
      .rd_en  (tail_rd_en),
      .rd_addr(tail_rd_list),
      .rd_data(tail_rd_cell),
      .wr_en  (tail_wr_en),
      .wr_addr(tail_wr_list),
      .wr_data(tail_wr_cell)
  );

  // Links, in two copies of four banks. The chain copy is read at the new
  // head that the last pop's link gave, straight from the read data, and the
  // pick copy at a head held in registers. The chain read is made whenever a
  // new head may be popped, before its number and its link flag are known,
  // which keeps the compares and the link flag lookup out of the loop from
  // the read data to the read address. Each bank has its own read address,
  // held at zero while another bank is read, which keeps the load of the
  // macro address pins on one net small.
  localparam int NODE_COPIES = 2;
  localparam int CHAIN_COPY = 0;
  localparam int PICK_COPY = 1;

  logic [NODE_COPIES-1:0][NODE_BANKS-1:0][HEAD_WIDTH-1:0] node_bank_rd;
  logic [NODE_COPIES-1:0][CELL_ID_WIDTH-1:0]              node_copy_cell;
  logic [NODE_COPIES-1:0]                                 node_copy_en;
  logic [NODE_COPIES-1:0][NODE_BANKS-1:0]                 node_rd_sel_q;
  logic [NODE_BANK_WIDTH-1:0]                             node_wr_bank;
  logic                                                   chain_collide;

  if (NODE_BANKS > 1) begin : gen_node_bank_sel
    assign node_wr_bank = node_wr_cell[CELL_INDEX_WIDTH-1-:NODE_BANK_WIDTH];
  end else begin : gen_node_bank_one
    assign node_wr_bank = '0;
  end

  // Skip a chain read of the cell whose link is written in this cycle. That
  // head has no link yet, so its data is never used.
  assign chain_collide = node_wr_en &&
      node_wr_cell[CELL_INDEX_WIDTH-1:0] == node_rd_next[CELL_INDEX_WIDTH-1:0];

  assign node_copy_cell[CHAIN_COPY] = node_rd_next;
  assign node_copy_en[CHAIN_COPY] = chain_rd_en && !chain_collide;
  assign node_copy_cell[PICK_COPY] = pick_rd_cell;
  assign node_copy_en[PICK_COPY] = pick_rd_en;

  for (genvar copy = 0; copy < NODE_COPIES; copy++) begin : gen_node_copy
    logic [NODE_BANK_WIDTH-1:0] rd_bank;

    if (NODE_BANKS > 1) begin : gen_rd_bank
      assign rd_bank = node_copy_cell[copy][CELL_INDEX_WIDTH-1-:NODE_BANK_WIDTH];
    end else begin : gen_rd_bank_one
      assign rd_bank = '0;
    end

    for (genvar bank = 0; bank < NODE_BANKS; bank++) begin : gen_node_bank
      logic                      rd_sel;
      logic [NODE_ROW_WIDTH-1:0] rd_row;

      assign rd_sel = rd_bank == NODE_BANK_WIDTH'(bank);
      assign rd_row = rd_sel ? node_copy_cell[copy][NODE_ROW_WIDTH-1:0] : '0;

      ats_ram_1r1w #(
          .DATA_WIDTH(HEAD_WIDTH),
          .DEPTH     (NODE_BANK_CELLS)
      ) u_node_ram (
          .clk    (clk),
          .rd_en  (node_copy_en[copy] && rd_sel),
          .rd_addr(rd_row),
          .rd_data(node_bank_rd[copy][bank]),
          .wr_en  (node_wr_en && node_wr_bank == NODE_BANK_WIDTH'(bank)),
          .wr_addr(node_wr_cell[NODE_ROW_WIDTH-1:0]),
          .wr_data({node_wr_next, node_wr_seq})
      );

      // Choose the copy and bank of the next cycle's data: the chain copy
      // when the pop took the chained head, else the pick copy
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          node_rd_sel_q[copy][bank] <= 1'b0;
        end else begin
          if (chain_rd_en || pick_rd_en) begin
            node_rd_sel_q[copy][bank] <= rd_sel &&
                (chain_pop == (copy == CHAIN_COPY));
          end
        end
      end
    end
  end

  // Take the chosen bank's data as an AND-OR of registered selects
  always_comb begin
    logic [HEAD_WIDTH-1:0] word;
    word = '0;
    for (int copy = 0; copy < NODE_COPIES; copy++) begin
      for (int bank = 0; bank < NODE_BANKS; bank++) begin
        word = word | (node_bank_rd[copy][bank] & {HEAD_WIDTH{node_rd_sel_q[copy][bank]}});
      end
    end
    {node_rd_next, node_rd_seq} = word;
  end

  // Set a link from the old tail, and clear the new tail's own link, each in
  // the cycle after its request from a decode registered in two parts. The
  // set lands a cycle after the node write, so the reads below take a set in
  // flight by compare. A set and a clear of one cell that land together were
  // requested together, and the clear wins as it did when the set went
  // first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_clear_q      <= 1'b0;
      link_clear_high_q <= '0;
      link_clear_low_q  <= '0;
      link_set_q        <= 1'b0;
      link_set_cell_q   <= '0;
      link_set_high_q   <= '0;
      link_set_low_q    <= '0;
    end else begin
      if (node_wr_en || link_set_q) link_set_q <= node_wr_en;
      if (node_wr_en) begin
        link_set_cell_q <= node_wr_cell[CELL_INDEX_WIDTH-1:0];
        for (int index = 0; index < CELL_GROUPS; index++) begin
          link_set_high_q[index] <= ({6'b0, node_wr_cell[CELL_INDEX_WIDTH-1:0]} >> 6) ==
              (CELL_INDEX_WIDTH + 6)'(index);
        end
        for (int index = 0; index < 64; index++) begin
          link_set_low_q[index] <= node_wr_cell[5:0] == 6'(index);
        end
      end
      if (link_clear_en || link_clear_q) link_clear_q <= link_clear_en;
      if (link_clear_en) begin
        for (int index = 0; index < CELL_GROUPS; index++) begin
          link_clear_high_q[index] <= ({6'b0, link_clear_cell[CELL_INDEX_WIDTH-1:0]} >> 6) ==
              (CELL_INDEX_WIDTH + 6)'(index);
        end
        for (int index = 0; index < 64; index++) begin
          link_clear_low_q[index] <= link_clear_cell[5:0] == 6'(index);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= '0;
    end else begin
      for (int index = 0; index < EGRESS_CELLS; index++) begin
        if (link_clear_q && link_clear_high_q[index/64] && link_clear_low_q[index%64]) begin
          link_q[index] <= 1'b0;
        end else if (link_set_q && link_set_high_q[index/64] && link_set_low_q[index%64]) begin
          link_q[index] <= 1'b1;
        end
      end
    end
  end

  // Links behind a popped list's next head, at once and from a register a
  // cycle later
  logic [CELL_INDEX_WIDTH-1:0] refill_cell_q;

  assign refill_linked = link_q[refill_cell[CELL_INDEX_WIDTH-1:0]] ||
      (link_set_q && link_set_cell_q == refill_cell[CELL_INDEX_WIDTH-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_cell_q <= '0;
    end else begin
      if (refill_keep) refill_cell_q <= refill_cell[CELL_INDEX_WIDTH-1:0];
    end
  end

  assign refill_late_linked = link_q[refill_cell_q] ||
      (link_set_q && link_set_cell_q == refill_cell_q);

  // Look up the loaded heads' link flags a cycle after their read, from
  // registers, because the lookup behind the head RAM data does not meet the
  // clock. A link made in the cycle of the read is noted by the engine.
  logic                                             head_rd_en_q;
  logic [NUM_PLANES-1:0][CELL_INDEX_WIDTH-1:0]      late_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_rd_en_q <= 1'b0;
      late_cell_q  <= '0;
    end else begin
      if (head_rd_en || head_rd_en_q) head_rd_en_q <= head_rd_en;
      if (head_rd_en_q) begin
        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          late_cell_q[plane] <= head_rd_cell[plane][CELL_INDEX_WIDTH-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      head_late_linked[plane] = link_q[late_cell_q[plane]] ||
          (link_set_q && link_set_cell_q == late_cell_q[plane]);
    end
  end

  // Fresh flags of a written-back flow are cleared a cycle after the write,
  // but for lists that got a new head since the flow left. The flow is not
  // loaded in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_clear_q      <= 1'b0;
      fresh_clear_high_q <= '0;
      fresh_clear_low_q  <= '0;
      fresh_keep_q       <= '0;
    end else begin
      if (head_wb_en || fresh_clear_q) fresh_clear_q <= head_wb_en;
      if (head_wb_en) begin
        fresh_keep_q <= head_wb_keep;
        for (int index = 0; index < FLOW_GROUPS; index++) begin
          fresh_clear_high_q[index] <= ({3'b0, head_wb_flow} >> 3) == (FLOW_INDEX_WIDTH + 3)'(index);
        end
        for (int index = 0; index < 8; index++) begin
          fresh_clear_low_q[index] <= head_wb_flow[2:0] == 3'(index);
        end
      end
    end
  end

  // Busy and fresh flags per list. A set wins over a clear of the same list,
  // because the set is a newer cell.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      fresh_q <= '0;
    end else begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        for (int plane = 0; plane < NUM_PLANES; plane++) begin
          logic set;
          set = 1'b0;
          for (int port = 0; port < 2; port++) begin
            set = set || (head_set_en[port] && head_set_flow[port] == FLOW_INDEX_WIDTH'(flow) &&
                          head_set_plane[port] == PLANE_INDEX_WIDTH'(plane));
          end
          if (set) begin
            busy_q[flow][plane]  <= 1'b1;
            fresh_q[flow][plane] <= 1'b1;
          end else begin
            if (busy_clear_en && busy_clear_list == list_of(
                    FLOW_INDEX_WIDTH'(flow), PLANE_INDEX_WIDTH'(plane)
                )) begin
              busy_q[flow][plane] <= 1'b0;
            end
            if (fresh_clear_q && !fresh_keep_q[plane] && fresh_clear_high_q[flow/8] &&
                fresh_clear_low_q[flow%8]) begin
              fresh_q[flow][plane] <= 1'b0;
            end
          end
        end
      end
    end
  end

  assign busy_rd = busy_q[busy_rd_flow];
  assign sweep_busy = busy_q[sweep_flow];

  // Head banks: A holds heads set by appends, R heads written back by the
  // release engine, and the fresh flag says which one is newer
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : gen_bank
    logic set_en;
    logic [HEAD_WIDTH-1:0] set_data;
    logic [FLOW_INDEX_WIDTH-1:0] set_flow;
    logic set_hit;

    always_comb begin
      set_en   = 1'b0;
      set_data = '0;
      set_flow = '0;
      for (int port = 0; port < 2; port++) begin
        if (head_set_en[port] && head_set_plane[port] == PLANE_INDEX_WIDTH'(plane)) begin
          set_en   = 1'b1;
          set_data = {head_set_cell[port], head_set_seq[port]};
          set_flow = head_set_flow[port];
        end
      end
    end

    // Forward a set of the flow being read in the same cycle
    assign set_hit = set_en && head_rd_en && (set_flow == head_rd_flow);

    ats_ram_1r1w #(
        .DATA_WIDTH(HEAD_WIDTH),
        .DEPTH     (NUM_FLOWS)
    ) u_set_ram (
        .clk    (clk),
        .rd_en  (head_rd_en && !set_hit),
        .rd_addr(head_rd_flow),
        .rd_data(set_head_rd[plane]),
        .wr_en  (set_en),
        .wr_addr(set_flow),
        .wr_data(set_data)
    );

    ats_ram_1r1w #(
        .DATA_WIDTH(HEAD_WIDTH),
        .DEPTH     (NUM_FLOWS)
    ) u_wb_ram (
        .clk    (clk),
        .rd_en  (head_rd_en),
        .rd_addr(head_rd_flow),
        .rd_data(wb_head_rd[plane]),
        .wr_en  (head_wb_en),
        .wr_addr(head_wb_flow),
        .wr_data({head_wb_cell[plane], head_wb_seq[plane]})
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_sel_q[plane]    <= 1'b0;
        busy_sel_q[plane]     <= 1'b0;
        forward_sel_q[plane]  <= 1'b0;
        forward_head_q[plane] <= '0;
      end else begin
        if (head_rd_en) begin
          fresh_sel_q[plane]    <= fresh_q[head_rd_flow][plane];
          busy_sel_q[plane]     <= busy_q[head_rd_flow][plane] || set_hit;
          forward_sel_q[plane]  <= set_hit;
          forward_head_q[plane] <= set_data;
        end
      end
    end

    assign {head_rd_cell[plane], head_rd_seq[plane]} =
        forward_sel_q[plane] ? forward_head_q[plane] :
        fresh_sel_q[plane] ? set_head_rd[plane] : wb_head_rd[plane];
    assign head_rd_valid[plane] = busy_sel_q[plane];
  end

endmodule
