// Statistics counters and error events

module ats_csr_stats
  import ats_pkg::*;
#(
    parameter  bit          IS_PE            = 1'b0,
    parameter  int unsigned PORTS            = 8,
    localparam int unsigned PORT_INDEX_WIDTH = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Counter reads
    input  logic                                   read_setup,
    input  logic                                   read_done,
    input  logic              [APB_ADDR_WIDTH-1:0] read_addr,
    output logic                                   read_hit,
    output logic                                   read_wait,
    output logic              [APB_DATA_WIDTH-1:0] read_data,
    // Events
    input  link_events_t      [         PORTS-1:0] link_events,
    input  fi_voq_stat_t                           fi_voq_stat,
    input  fi_host_stat_t     [NUM_HOST_PORTS-1:0] fi_host_stat,
    input  fi_class_stat_t                         fi_class_stat,
    input  fi_plane_stat_t    [         PORTS-1:0] fi_plane_stat,
    input  fi_chip_stat_t                          fi_chip_stat,
    input  fi_error_events_t                       fi_errors,
    input  pe_input_events_t  [         PORTS-1:0] pe_input_events,
    input  pe_output_events_t [         PORTS-1:0] pe_output_events,
    input  pe_link_stat_t     [         PORTS-1:0] pe_link_stat,
    input  pe_class_stat_t    [         PORTS-1:0] pe_class_stat,
    input  pe_error_events_t                       pe_errors,
    output logic              [  CSR_ERR_BITS-1:0] err_event,
    output logic                                   init_done
);

  localparam int unsigned COUNTER_WIDTH = 64;
  localparam int unsigned LINK_FIELDS = IS_PE ? 13 : 7;
  localparam int unsigned LINK_AMOUNT_WIDTH = IS_PE ? 3 : 2;
  localparam int unsigned CLASS_FIELDS = 6;
  localparam int unsigned HOST_FIELDS = 8;
  localparam int unsigned VOQ_KINDS = 3;
  localparam int unsigned PE_CLASS_KINDS = 3;
  localparam int unsigned PE_CLASS_FIELDS = PE_CLASS_KINDS * NUM_CLASSES;
  localparam int unsigned QUEUE_INDEX_WIDTH = $clog2(CSR_QUEUES);

  // Blocks that a read can address
  typedef enum logic [2:0] {
    BLOCK_LINK     = 3'd0,
    BLOCK_CLASS    = 3'd1,
    BLOCK_HOST     = 3'd2,
    BLOCK_VOQ      = 3'd3,
    BLOCK_PE_CLASS = 3'd4,
    BLOCK_CHIP     = 3'd5
  } block_e;

  // ---------------------------------------------------------------------------
  // Register the events
  // ---------------------------------------------------------------------------
  link_events_t      [         PORTS-1:0] link_events_q;
  fi_voq_stat_t                           fi_voq_q;
  fi_host_stat_t     [NUM_HOST_PORTS-1:0] fi_host_q;
  fi_class_stat_t                         fi_class_q;
  logic              [   NUM_CLASSES-1:0] fi_paused_prev_q;
  fi_plane_stat_t    [         PORTS-1:0] fi_plane_q;
  fi_chip_stat_t                          fi_chip_q;
  fi_error_events_t                       fi_errors_q;
  pe_input_events_t  [         PORTS-1:0] pe_input_q;
  pe_output_events_t [         PORTS-1:0] pe_output_q;
  pe_link_stat_t     [         PORTS-1:0] pe_link_q;
  pe_class_stat_t    [         PORTS-1:0] pe_class_q;
  pe_error_events_t                       pe_errors_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_events_q    <= '0;
      fi_voq_q         <= '0;
      fi_host_q        <= '0;
      fi_class_q       <= '0;
      fi_paused_prev_q <= '0;
      fi_plane_q       <= '0;
      fi_chip_q        <= '0;
      fi_errors_q      <= '0;
      pe_input_q       <= '0;
      pe_output_q      <= '0;
      pe_link_q        <= '0;
      pe_class_q       <= '0;
      pe_errors_q      <= '0;
    end else begin
      link_events_q    <= link_events;
      fi_voq_q         <= IS_PE ? '0 : fi_voq_stat;
      fi_host_q        <= IS_PE ? '0 : fi_host_stat;
      fi_class_q       <= IS_PE ? '0 : fi_class_stat;
      fi_paused_prev_q <= fi_class_q.paused;
      fi_plane_q       <= IS_PE ? '0 : fi_plane_stat;
      fi_chip_q        <= IS_PE ? '0 : fi_chip_stat;
      fi_errors_q      <= IS_PE ? '0 : fi_errors;
      pe_input_q       <= IS_PE ? pe_input_events : '0;
      pe_output_q      <= IS_PE ? pe_output_events : '0;
      pe_link_q        <= IS_PE ? pe_link_stat : '0;
      pe_class_q       <= IS_PE ? pe_class_stat : '0;
      pe_errors_q      <= IS_PE ? pe_errors : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode the counter address
  // ---------------------------------------------------------------------------
  logic   [15:0] addr;
  logic          addr_counter;
  logic          addr_legacy;
  logic          addr_chip;
  logic          addr_high;
  block_e        addr_block;
  logic   [ 9:0] addr_index;
  logic   [ 4:0] addr_field;
  logic   [ 1:0] addr_kind;

  assign addr = 16'(read_addr);

  always_comb begin
    addr_counter = 1'b0;
    addr_legacy  = 1'b0;
    addr_chip    = 1'b0;
    addr_high    = addr[2];
    addr_block   = BLOCK_LINK;
    addr_index   = '0;
    addr_field   = '0;
    addr_kind    = '0;

    // Chip counters
    if (addr[15:4] == 12'h030 && addr[3:2] != 2'd3) begin
      addr_chip  = (addr[3:2] == 2'd2) || (addr[3:2] == 2'd0 && !IS_PE)
                   || (addr[3:2] == 2'd1 && IS_PE);
      addr_block = BLOCK_CHIP;
      addr_field = {3'd0, addr[3:2]};
    end

    // Low words of four link counters at the first map's addresses
    if (addr[15:10] == 6'b0000_01) begin
      addr_index  = {4'd0, addr[9:4]};
      addr_legacy = 32'(addr[9:4]) < PORTS;
      addr_block  = BLOCK_LINK;
      unique case (addr[3:2])
        2'd0: addr_field = 5'd0;
        2'd1: addr_field = 5'd1;
        2'd2: addr_field = 5'd4;
        default: addr_field = 5'd5;
      endcase
    end

    // Link counters at 0x1000 + 128 x link + 8 x field
    if ((addr[15:12] == 4'h1) || (addr[15:12] == 4'h2)) begin
      addr_index   = {4'd0, addr[13], addr[11:7]};
      addr_field   = {1'b0, addr[6:3]};
      addr_block   = BLOCK_LINK;
      addr_counter = (32'(addr_index) < PORTS) && (32'(addr_field) < LINK_FIELDS);
    end

    if (!IS_PE) begin
      // Class counters at 0x3000 + 64 x class + 8 x field
      if (addr[15:9] == 7'b0011_000) begin
        addr_index   = {7'd0, addr[8:6]};
        addr_field   = {2'd0, addr[5:3]};
        addr_block   = BLOCK_CLASS;
        addr_counter = 32'(addr_field) < CLASS_FIELDS;
      end

      // Host port counters at 0x3200 + 64 x port + 8 x field
      if (addr[15:8] == 8'h32) begin
        addr_index   = {8'd0, addr[7:6]};
        addr_field   = {2'd0, addr[5:3]};
        addr_block   = BLOCK_HOST;
        addr_counter = 1'b1;
      end

      // VOQ counters at 0x8000 + 0x2000 x kind + 8 x queue
      if (addr[15] && addr[14:13] != 2'd3) begin
        addr_index   = addr[12:3];
        addr_kind    = addr[14:13];
        addr_block   = BLOCK_VOQ;
        addr_counter = 32'(addr[12:3]) < CSR_QUEUES;
      end
    end else begin
      // Output and class counters at 0x4000 + 0x1000 x kind + 64 x output + 8 x class
      if (addr[15:14] == 2'b01 && addr[13:12] != 2'd3) begin
        addr_index   = {4'd0, addr[11:6]};
        addr_field   = {addr[13:12], addr[5:3]};
        addr_block   = BLOCK_PE_CLASS;
        addr_counter = 32'(addr[11:6]) < PORTS;
      end
    end
  end

  // Register the decoded read of a low word or a first-map address in the
  // setup phase, and start it in the first access cycle
  logic                   start;
  logic                   start_q;
  block_e                 block_q;
  logic                   legacy_q;
  logic   [          9:0] index_q;
  logic   [          4:0] field_q;
  logic   [          1:0] kind_q;
  logic                   request_link;
  logic                   request_class;
  logic                   request_host;
  logic                   request_pe_class;
  logic   [VOQ_KINDS-1:0] start_voq;

  assign start = read_setup && ((addr_counter && !addr_high) || addr_legacy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      block_q  <= BLOCK_LINK;
      legacy_q <= 1'b0;
      index_q  <= '0;
      field_q  <= '0;
      kind_q   <= '0;
    end else begin
      start_q <= start;
      if (start) begin
        block_q  <= addr_block;
        legacy_q <= addr_legacy;
        index_q  <= addr_index;
        field_q  <= addr_field;
        kind_q   <= addr_kind;
      end
    end
  end

  // Counter arrays register their read themselves, from the setup phase
  assign request_link     = start && (addr_block == BLOCK_LINK);
  assign request_class    = start && (addr_block == BLOCK_CLASS);
  assign request_host     = start && (addr_block == BLOCK_HOST);
  assign request_pe_class = start && (addr_block == BLOCK_PE_CLASS);
  always_comb begin
    for (int kind = 0; kind < VOQ_KINDS; kind++) begin
      start_voq[kind] = start_q && (block_q == BLOCK_VOQ) && (32'(kind_q) == kind);
    end
  end

  assign read_hit = addr_counter || addr_legacy || addr_chip;

  // Events and starts that one variant leaves unused
  logic unused_variant;
  assign unused_variant = ^{addr[1:0], pe_class_q, request_pe_class, request_class, request_host,
                            start_voq, fi_class_q, fi_paused_prev_q, fi_voq_q, index_q, field_q};
  assign read_wait = (addr_counter && !addr_high) || addr_legacy;

  // ---------------------------------------------------------------------------
  // Counter blocks
  // ---------------------------------------------------------------------------
  logic [COUNTER_WIDTH-1:0] link_value;
  logic [COUNTER_WIDTH-1:0] class_value;
  logic [COUNTER_WIDTH-1:0] host_value;
  logic [COUNTER_WIDTH-1:0] pe_class_value;
  logic [VOQ_KINDS-1:0][COUNTER_WIDTH-1:0] voq_value;
  logic link_init_done;
  logic class_init_done;
  logic host_init_done;
  logic pe_class_init_done;
  logic [VOQ_KINDS-1:0] voq_init_done;

  // Link counters
  localparam int unsigned ALL_LINK_FIELDS = 13;

  logic [PORTS-1:0][ALL_LINK_FIELDS-1:0][LINK_AMOUNT_WIDTH-1:0] link_amount_all;
  logic [PORTS-1:0][    LINK_FIELDS-1:0][LINK_AMOUNT_WIDTH-1:0] link_amount;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int field = 0; field < LINK_FIELDS; field++) begin
        link_amount[port][field] = link_amount_all[port][field];
      end
    end
  end

  always_comb begin
    link_amount_all = '0;
    for (int port = 0; port < PORTS; port++) begin
      link_amount_all[port][0] = LINK_AMOUNT_WIDTH'(link_events_q[port].cell_sent);
      link_amount_all[port][1] = LINK_AMOUNT_WIDTH'(link_events_q[port].cell_received);
      link_amount_all[port][2] = LINK_AMOUNT_WIDTH'(link_events_q[port].control_sent);
      link_amount_all[port][3] = LINK_AMOUNT_WIDTH'(link_events_q[port].control_received);
      link_amount_all[port][4] = LINK_AMOUNT_WIDTH'(link_events_q[port].crc_error);
      link_amount_all[port][5] = LINK_AMOUNT_WIDTH'(link_events_q[port].went_down);
      if (IS_PE) begin
        link_amount_all[port][6] = LINK_AMOUNT_WIDTH'(link_events_q[port].entry_dropped)
            + LINK_AMOUNT_WIDTH'(pe_input_q[port].entry_route_drop)
            + LINK_AMOUNT_WIDTH'(pe_input_q[port].entry_overflow_drop)
            + LINK_AMOUNT_WIDTH'(pe_output_q[port].entry_drop);
        link_amount_all[port][7] = LINK_AMOUNT_WIDTH'(pe_input_q[port].header_drop);
        link_amount_all[port][8] = LINK_AMOUNT_WIDTH'(pe_input_q[port].elastic_drop);
        link_amount_all[port][9] = LINK_AMOUNT_WIDTH'(pe_input_q[port].down_drop);
        link_amount_all[port][10] = LINK_AMOUNT_WIDTH'(pe_input_q[port].full_drop);
        link_amount_all[port][11] = LINK_AMOUNT_WIDTH'(pe_link_q[port].mcast_no_allowance_drop);
        link_amount_all[port][12] = LINK_AMOUNT_WIDTH'(pe_link_q[port].pause_received);
      end else begin
        link_amount_all[port][6] = LINK_AMOUNT_WIDTH'(link_events_q[port].entry_dropped)
            + LINK_AMOUNT_WIDTH'(fi_plane_q[port].entry_overflow);
      end
    end
  end

  ats_csr_counters #(
      .ENTRIES      (PORTS),
      .FIELDS       (LINK_FIELDS),
      .AMOUNT_WIDTH (LINK_AMOUNT_WIDTH),
      .COUNTER_WIDTH(COUNTER_WIDTH)
  ) u_link_counters (
      .clk               (clk),
      .rst_n             (rst_n),
      .event_amount      (link_amount),
      .read_request      (request_link),
      .read_request_index(addr_index[PORT_INDEX_WIDTH-1:0]),
      .read_request_field(addr_field[$clog2(LINK_FIELDS)-1:0]),
      .read_value        (link_value),
      .init_done         (link_init_done)
  );

  if (!IS_PE) begin : gen_fi
    localparam int unsigned CLASS_AMOUNT_WIDTH = 3;
    localparam int unsigned HOST_AMOUNT_WIDTH = CSR_BYTES_WIDTH;

    // Class counters
    logic [NUM_CLASSES-1:0][CLASS_FIELDS-1:0][CLASS_AMOUNT_WIDTH-1:0] class_amount;

    always_comb begin
      class_amount = '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_amount[class_index][0] = CLASS_AMOUNT_WIDTH'(fi_class_q.cell_delivered[class_index]);
        for (int port = 0; port < NUM_HOST_PORTS; port++) begin
          class_amount[class_index][1] += CLASS_AMOUNT_WIDTH'(
              fi_host_q[port].out_beat && fi_host_q[port].out_last
              && (32'(fi_host_q[port].out_class) == class_index));
        end
        class_amount[class_index][2] = CLASS_AMOUNT_WIDTH'(
            fi_class_q.paused[class_index] && !fi_paused_prev_q[class_index]);
        class_amount[class_index][3] =
            CLASS_AMOUNT_WIDTH'(fi_class_q.packet_discarded[class_index]);
        class_amount[class_index][4] = CLASS_AMOUNT_WIDTH'(fi_class_q.loss_declared[class_index]);
        class_amount[class_index][5] = CLASS_AMOUNT_WIDTH'(fi_class_q.mcast_dropped[class_index]);
      end
    end

    ats_csr_counters #(
        .ENTRIES      (NUM_CLASSES),
        .FIELDS       (CLASS_FIELDS),
        .AMOUNT_WIDTH (CLASS_AMOUNT_WIDTH),
        .COUNTER_WIDTH(COUNTER_WIDTH)
    ) u_class_counters (
        .clk               (clk),
        .rst_n             (rst_n),
        .event_amount      (class_amount),
        .read_request      (request_class),
        .read_request_index(addr_index[CLASS_WIDTH-1:0]),
        .read_request_field(addr_field[$clog2(CLASS_FIELDS)-1:0]),
        .read_value        (class_value),
        .init_done         (class_init_done)
    );

    // Host port counters
    logic [NUM_HOST_PORTS-1:0][HOST_FIELDS-1:0][HOST_AMOUNT_WIDTH-1:0] host_amount;

    always_comb begin
      host_amount = '0;
      for (int port = 0; port < NUM_HOST_PORTS; port++) begin
        host_amount[port][0] = HOST_AMOUNT_WIDTH'(fi_host_q[port].in_beat
                                                  && fi_host_q[port].in_last);
        host_amount[port][1] = fi_host_q[port].in_beat ? fi_host_q[port].in_bytes : '0;
        host_amount[port][2] = HOST_AMOUNT_WIDTH'(fi_host_q[port].out_beat
                                                  && fi_host_q[port].out_last);
        host_amount[port][3] = fi_host_q[port].out_beat ? fi_host_q[port].out_bytes : '0;
        host_amount[port][4] = HOST_AMOUNT_WIDTH'(fi_host_q[port].drop);
        host_amount[port][5] = HOST_AMOUNT_WIDTH'(fi_host_q[port].drop
                                                  && fi_host_q[port].drop_reason == DROP_SHORT);
        host_amount[port][6] = HOST_AMOUNT_WIDTH'(fi_host_q[port].drop
                                                  && fi_host_q[port].drop_reason == DROP_LONG);
        host_amount[port][7] = HOST_AMOUNT_WIDTH'(fi_host_q[port].drop
            && fi_host_q[port].drop_reason == DROP_MALFORMED);
      end
    end

    ats_csr_counters #(
        .ENTRIES      (NUM_HOST_PORTS),
        .FIELDS       (HOST_FIELDS),
        .AMOUNT_WIDTH (HOST_AMOUNT_WIDTH),
        .COUNTER_WIDTH(COUNTER_WIDTH)
    ) u_host_counters (
        .clk               (clk),
        .rst_n             (rst_n),
        .event_amount      (host_amount),
        .read_request      (request_host),
        .read_request_index(addr_index[HOST_PORT_WIDTH-1:0]),
        .read_request_field(addr_field[$clog2(HOST_FIELDS)-1:0]),
        .read_value        (host_value),
        .init_done         (host_init_done)
    );

    // VOQ counters: enqueued, dequeued and dropped cells
    logic [VOQ_KINDS-1:0]                        voq_valid;
    logic [VOQ_KINDS-1:0][QUEUE_INDEX_WIDTH-1:0] voq_index;
    logic [VOQ_KINDS-1:0][    SEG_LEN_WIDTH-1:0] voq_amount;

    assign voq_valid = {fi_voq_q.drop_valid, fi_voq_q.dequeue_valid, fi_voq_q.enqueue_valid};
    assign voq_index = {
      QUEUE_INDEX_WIDTH'(fi_voq_q.drop_queue),
      QUEUE_INDEX_WIDTH'(fi_voq_q.dequeue_queue),
      QUEUE_INDEX_WIDTH'(fi_voq_q.enqueue_queue)
    };
    assign voq_amount = {fi_voq_q.drop_cells, SEG_LEN_WIDTH'(1), fi_voq_q.enqueue_cells};

    for (genvar kind = 0; kind < VOQ_KINDS; kind++) begin : g_voq
      ats_csr_count_bank #(
          .DEPTH        (CSR_QUEUES),
          .AMOUNT_WIDTH (SEG_LEN_WIDTH),
          .COUNTER_WIDTH(COUNTER_WIDTH)
      ) u_voq_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .event_valid (voq_valid[kind]),
          .event_index (voq_index[kind]),
          .event_amount(voq_amount[kind]),
          .read_valid  (start_voq[kind]),
          .read_index  (index_q[QUEUE_INDEX_WIDTH-1:0]),
          .read_value  (voq_value[kind]),
          .init_done   (voq_init_done[kind])
      );
    end

    assign pe_class_value     = '0;
    assign pe_class_init_done = 1'b1;
  end else begin : gen_pe
    // Output and class counters: cells sent, threshold refusals, unicast full drops
    logic [PORTS-1:0][PE_CLASS_FIELDS-1:0][PE_STAT_AMOUNT_WIDTH-1:0] pe_class_amount;

    always_comb begin
      pe_class_amount = '0;
      for (int port = 0; port < PORTS; port++) begin
        pe_class_amount[port][{
          2'd0, pe_class_q[port].sent_class
        }] = PE_STAT_AMOUNT_WIDTH'(pe_class_q[port].sent_valid);
        pe_class_amount[port][{
          2'd1, pe_class_q[port].refused_class
        }] = pe_class_q[port].refused_valid ? pe_class_q[port].refused_cells : '0;
        pe_class_amount[port][{
          2'd2, pe_class_q[port].full_drop_class
        }] = pe_class_q[port].full_drop_valid ? pe_class_q[port].full_drop_cells : '0;
      end
    end

    ats_csr_counters #(
        .ENTRIES      (PORTS),
        .FIELDS       (PE_CLASS_FIELDS),
        .AMOUNT_WIDTH (PE_STAT_AMOUNT_WIDTH),
        .COUNTER_WIDTH(COUNTER_WIDTH)
    ) u_pe_class_counters (
        .clk               (clk),
        .rst_n             (rst_n),
        .event_amount      (pe_class_amount),
        .read_request      (request_pe_class),
        .read_request_index(addr_index[PORT_INDEX_WIDTH-1:0]),
        .read_request_field(addr_field[$clog2(PE_CLASS_FIELDS)-1:0]),
        .read_value        (pe_class_value),
        .init_done         (pe_class_init_done)
    );

    assign class_value     = '0;
    assign host_value      = '0;
    assign voq_value       = '0;
    assign class_init_done = 1'b1;
    assign host_init_done  = 1'b1;
    assign voq_init_done   = '1;
  end

  assign init_done = link_init_done && class_init_done && host_init_done && pe_class_init_done
                     && (&voq_init_done);

  // ---------------------------------------------------------------------------
  // Chip counters
  // ---------------------------------------------------------------------------
  localparam int unsigned DROP_SUM_WIDTH = $clog2(4 * PORTS + 8);

  logic [DROP_SUM_WIDTH-1:0] packet_drops;
  logic [DROP_SUM_WIDTH-1:0] header_drops;
  logic [DROP_SUM_WIDTH-1:0] entry_drops;
  logic [DROP_SUM_WIDTH-1:0] packet_drops_q;
  logic [DROP_SUM_WIDTH-1:0] header_drops_q;
  logic [DROP_SUM_WIDTH-1:0] entry_drops_q;
  logic [              31:0] pkt_drop_q;
  logic [              31:0] hdr_drop_q;
  logic [              31:0] entry_drop_q;

  // Count every source, so that drops in one cycle each count
  always_comb begin
    packet_drops = '0;
    header_drops = '0;
    entry_drops  = '0;
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      packet_drops += DROP_SUM_WIDTH'(fi_host_q[port].drop);
    end
    for (int port = 0; port < PORTS; port++) begin
      header_drops += DROP_SUM_WIDTH'(pe_input_q[port].header_drop
                                      || pe_input_q[port].elastic_drop);
      header_drops += DROP_SUM_WIDTH'(pe_input_q[port].down_drop);
      entry_drops += DROP_SUM_WIDTH'(link_amount[port][6]);
    end
    entry_drops += DROP_SUM_WIDTH'(fi_chip_q.entry_no_plane);
    entry_drops += DROP_SUM_WIDTH'(fi_chip_q.credit_entry_dropped);
    entry_drops += DROP_SUM_WIDTH'(fi_chip_q.grant_dropped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_drops_q <= '0;
      header_drops_q <= '0;
      entry_drops_q  <= '0;
      pkt_drop_q     <= '0;
      hdr_drop_q     <= '0;
      entry_drop_q   <= '0;
    end else begin
      packet_drops_q <= packet_drops;
      header_drops_q <= header_drops;
      entry_drops_q  <= entry_drops;
      pkt_drop_q     <= pkt_drop_q + 32'(packet_drops_q);
      hdr_drop_q     <= hdr_drop_q + 32'(header_drops_q);
      entry_drop_q   <= entry_drop_q + 32'(entry_drops_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  logic any_down;
  logic any_crc;
  logic any_header;
  logic any_full;
  logic any_down_drop;
  logic any_mcast;
  logic any_malformed;

  always_comb begin
    any_down      = 1'b0;
    any_crc       = 1'b0;
    any_header    = 1'b0;
    any_full      = 1'b0;
    any_down_drop = 1'b0;
    any_mcast     = pe_errors_q.mcast_room_drop;
    any_malformed = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      any_down |= link_events_q[port].went_down;
      any_crc |= link_events_q[port].crc_error;
      any_header |= pe_input_q[port].header_drop || pe_input_q[port].elastic_drop;
      any_full |= pe_input_q[port].full_drop;
      any_down_drop |= pe_input_q[port].down_drop;
      any_mcast |= pe_link_q[port].mcast_no_allowance_drop;
    end
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      any_malformed |= fi_host_q[port].drop && (fi_host_q[port].drop_reason == DROP_MALFORMED);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_event <= '0;
    end else if (IS_PE) begin
      err_event <= {
        4'd0,
        any_mcast,
        pe_errors_q.crc_limit,
        1'b0,
        any_down_drop,
        any_full,
        entry_drops != '0,
        any_crc,
        any_down,
        any_header
      };
    end else begin
      err_event <= {
        fi_errors_q.credit_violation,
        fi_errors_q.plane_queue_over,
        fi_errors_q.mcast_room_drop,
        fi_errors_q.reassembly_timeout,
        any_malformed,
        fi_errors_q.crc_limit,
        1'b0,
        fi_errors_q.quiet_drop,
        fi_errors_q.loss_declared,
        entry_drops != '0,
        any_crc,
        any_down,
        packet_drops != '0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [             31:0] snapshot_q;
  logic [COUNTER_WIDTH-1:0] block_value;

  always_comb begin
    unique case (block_q)
      BLOCK_CLASS:    block_value = class_value;
      BLOCK_HOST:     block_value = host_value;
      BLOCK_PE_CLASS: block_value = pe_class_value;
      BLOCK_VOQ: begin
        block_value = '0;
        for (int kind = 0; kind < VOQ_KINDS; kind++) begin
          if (32'(kind_q) == kind) block_value = voq_value[kind];
        end
      end
      default:        block_value = link_value;
    endcase
  end

  // Capture the whole counter when its low word is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (read_done && read_wait && !legacy_q) begin
      snapshot_q <= block_value[63:32];
    end
  end

  always_comb begin
    read_data = '0;
    if (addr_chip) begin
      unique case (addr_field[1:0])
        2'd0: read_data = pkt_drop_q;
        2'd1: read_data = hdr_drop_q;
        default: read_data = entry_drop_q;
      endcase
    end else if (addr_counter && addr_high) begin
      read_data = snapshot_q;
    end else if (read_wait) begin
      read_data = block_value[31:0];
    end
  end

endmodule
