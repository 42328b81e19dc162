// PE core testbench with an FI-side link on every port

// The model updates its queues in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_core_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;
  import ats_link_tb_pkg::cell_crc;

`ifdef ATS_PE_TB_LINKS
  localparam int NUM_LINKS = `ATS_PE_TB_LINKS;
`else
  localparam int NUM_LINKS = 4;
`endif
  localparam int PE_CELLS = 64 * NUM_LINKS;
  localparam int PLANE = 2;
  localparam int MAX_CYCLES = 200000;
  localparam int CELL_BITS = BEATS_PER_CELL * BEAT_WIDTH;
  localparam int MAX_DELAY = 4;
  localparam int UNROUTED_FI = 50;
  localparam int REFRESH = 200;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  logic [NUM_LINKS-1:0] fi_rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // PE
  pcs_beat_t [NUM_LINKS-1:0] pe_pcs_tx;
  pcs_beat_t [NUM_LINKS-1:0] pcs_pe_rx;
  logic [NUM_LINKS-1:0] lock;
  pe_cfg_t cfg;
  logic table_req_valid;
  table_req_t table_req;
  logic table_req_ready;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic [31:0] table_wdata_hi;
  logic [31:0] table_rdata_hi;
  logic pe_rst_n_sync;
  logic init_done;
  link_state_e [NUM_LINKS-1:0] pe_state;
  link_events_t [NUM_LINKS-1:0] pe_link_events;
  pe_input_events_t [NUM_LINKS-1:0] input_events;
  pe_output_events_t [NUM_LINKS-1:0] output_events;
  pe_class_stat_t [NUM_LINKS-1:0] class_stat;

  // FI side
  frame_t [NUM_LINKS-1:0] fi_frame;
  pcs_beat_t [NUM_LINKS-1:0] fi_pcs_tx;
  pcs_beat_t [NUM_LINKS-1:0] pcs_fi_rx;
  logic [NUM_LINKS-1:0] fi_cell_ready;
  logic [NUM_LINKS-1:0] fi_beat_valid;
  cell_beat_t [NUM_LINKS-1:0] fi_beat;
  logic [NUM_LINKS-1:0] next_beat_valid;
  cell_beat_t [NUM_LINKS-1:0] next_beat;
  logic [NUM_LINKS-1:0] cell_armed;
  logic [NUM_LINKS-1:0] fi_entry_valid;
  ctrl_entry_t [NUM_LINKS-1:0] fi_entry;
  logic [NUM_LINKS-1:0] fi_entry_ready;
  logic [NUM_LINKS-1:0] fi_rx_valid;
  cell_beat_t [NUM_LINKS-1:0] fi_rx_beat;
  logic [NUM_LINKS-1:0] fi_rx_good;
  logic [NUM_LINKS-1:0] fi_rx_entry_valid;
  ctrl_entry_t [NUM_LINKS-1:0] fi_rx_entry;
  link_local_t [NUM_LINKS-1:0] fi_rx_local;
  link_state_e [NUM_LINKS-1:0] fi_state;

  // Model
  tb_random rng;
  int errors;
  longint cycle;
  bit traffic_on;
  bit entries_on;
  int load_percent;
  int entry_percent;
  int bad_percent;
  logic [CELL_BITS-1:0] flow_q[NUM_LINKS][NUM_LINKS][NUM_CLASSES][$];
  ctrl_entry_t entry_q[NUM_LINKS][NUM_LINKS][$];
  bit lossy_q[NUM_LINKS];
  bit route_valid[NUM_LINKS];
  int seq_q[NUM_LINKS][NUM_LINKS][NUM_CLASSES];
  int cells_sent;
  int cells_received;
  int cells_lost;
  int bad_sent;
  int entries_sent;
  int entries_received;
  int entries_bad_sent;
  int entry_lost;
  int received_per_fi[NUM_LINKS];
  int received_by_class[NUM_LINKS][NUM_CLASSES];
  int sent_by_class[NUM_LINKS][NUM_CLASSES];

  // Event totals from the PE
  int header_drops;
  int down_drops;
  int full_drops;
  int elastic_drops;
  int entry_route_drops;
  int entry_overflow_drops;
  int entry_queue_drops;
  int discards;

  // Senders
  int send_beat[NUM_LINKS];
  logic [CELL_BITS-1:0] send_data[NUM_LINKS];

  // Beat 0 of an armed cell in the ready cycle, later beats from the register
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (cell_armed[link] && fi_cell_ready[link]) begin
        fi_beat_valid[link] = 1'b1;
        fi_beat[link] = '{sop: 1'b1, eop: 1'b0, data: send_data[link][BEAT_WIDTH-1:0]};
      end else begin
        fi_beat_valid[link] = next_beat_valid[link];
        fi_beat[link] = next_beat[link];
      end
    end
  end
  int recv_beat[NUM_LINKS];
  logic [CELL_BITS-1:0] recv_data[NUM_LINKS];

  // PCS delay lines
  pcs_beat_t to_pe_pipe[NUM_LINKS][MAX_DELAY];
  pcs_beat_t to_fi_pipe[NUM_LINKS][MAX_DELAY];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_pe_core #(
      .NUM_LINKS(NUM_LINKS),
      .PE_CELLS (PE_CELLS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_n_sync     (pe_rst_n_sync),
      .pe_pcs_tx      (pe_pcs_tx),
      .pcs_pe_rx      (pcs_pe_rx),
      .pcs_pe_lock    (lock),
      .cfg            (cfg),
      .table_req_valid(table_req_valid),
      .table_req      (table_req),
      .table_wdata_hi (table_wdata_hi),
      .table_req_ready(table_req_ready),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp      (table_rsp),
      .table_rdata_hi (table_rdata_hi),
      .init_done      (init_done),
      .link_state     (pe_state),
      .link_events    (pe_link_events),
      .input_events   (input_events),
      .output_events  (output_events),
      .class_stat     (class_stat)
  );

  // FI n sits on link n of this plane, with its own frame
  for (genvar link = 0; link < NUM_LINKS; link++) begin : gen_fi
    link_cfg_t fi_cfg;
    // The FI side is a stimulus, so its identity and events are not read
    /* verilator lint_off UNUSEDSIGNAL */
    peer_identity_t peer;
    link_events_t events;
    /* verilator lint_on UNUSEDSIGNAL */

    ats_frame_timer u_frame_timer (
        .clk            (clk),
        .rst_n          (fi_rst_n[link]),
        .frame_cycle    (fi_frame[link].frame_cycle),
        .control_slot   (fi_frame[link].control_slot),
        .data_slot      (fi_frame[link].data_slot),
        .data_slot_index(fi_frame[link].data_slot_index)
    );

    assign fi_cfg = '{
            enable: 1'b1,
            is_pe: 1'b0,
            node_id: FI_ID_WIDTH'(link),
            plane_id: PLANE_ID_WIDTH'(PLANE),
            link_id: LINK_ID_WIDTH'(PLANE),
            check_peer: 1'b1,
            expect_node_id: '0,
            expect_plane_id: PLANE_ID_WIDTH'(PLANE),
            crc_error_limit: 8'd4,
            crc_error_window: 16'd2000,
            refresh_interval: 16'(REFRESH)
        };

    ats_link u_fi_link (
        .clk           (clk),
        .rst_n         (fi_rst_n[link]),
        .frame         (fi_frame[link]),
        .cfg           (fi_cfg),
        .link_pcs_tx   (fi_pcs_tx[link]),
        .pcs_link_rx   (pcs_fi_rx[link]),
        .pcs_link_lock (lock[link]),
        .tx_cell_ready (fi_cell_ready[link]),
        .tx_beat_valid (fi_beat_valid[link]),
        .tx_beat       (fi_beat[link]),
        .tx_entry_valid(fi_entry_valid[link]),
        .tx_entry      (fi_entry[link]),
        .tx_entry_ready(fi_entry_ready[link]),
        .tx_local      ('0),
        .rx_beat_valid (fi_rx_valid[link]),
        .rx_beat       (fi_rx_beat[link]),
        .rx_cell_good  (fi_rx_good[link]),
        .rx_entry_valid(fi_rx_entry_valid[link]),
        .rx_entry      (fi_rx_entry[link]),
        .rx_local      (fi_rx_local[link]),
        .peer          (peer),
        .state         (fi_state[link]),
        .events        (events)
    );
  end

  // PCS: a fixed delay per link, nothing while the lock is down
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      int delay;
      delay = 1 + link % (MAX_DELAY - 1);
      pcs_pe_rx[link] = lock[link] ? to_pe_pipe[link][delay] : '0;
      pcs_fi_rx[link] = lock[link] ? to_fi_pipe[link][delay] : '0;
    end
  end

  always @(posedge clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int stage = MAX_DELAY - 1; stage > 0; stage--) begin
        to_pe_pipe[link][stage] <= to_pe_pipe[link][stage-1];
        to_fi_pipe[link][stage] <= to_fi_pipe[link][stage-1];
      end
      to_pe_pipe[link][0] <= fi_pcs_tx[link];
      to_fi_pipe[link][0] <= pe_pcs_tx[link];
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic bit all_up();
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (pe_state[link] != LINK_UP || fi_state[link] != LINK_UP) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A cell from FI src: random payload, header fields the PE reads and the
  // end-to-end CRC
  function automatic logic [CELL_BITS-1:0] make_cell(int src, int dst, int class_index,
                                                     cell_type_e cell_type);
    logic [CELL_BITS-1:0] data;
    cell_header_t header;
    for (int index = 0; index < BEATS_PER_CELL; index++)
    data[index*BEAT_WIDTH+:BEAT_WIDTH] = rng.bits256();
    header = '0;
    header.cell_type = cell_type;
    header.traffic_class = CLASS_WIDTH'(class_index);
    header.src_fi = FI_ID_WIDTH'(src);
    header.dest = DEST_WIDTH'(dst);
    if (dst < NUM_LINKS) begin
      header.seq = SEQ_WIDTH'(seq_q[src][dst][class_index]);
      seq_q[src][dst][class_index]++;
    end
    header.crc = '0;
    data[CHUNK_WIDTH-1:0] = header;
    data[HEADER_CRC_LSB+:32] = cell_crc(data);
    return data;
  endfunction

  // Match a received cell, CRC included, to the head of its flow; a lossy
  // flow may skip
  function automatic void receive_cell(int fi, logic [CELL_BITS-1:0] data);
    cell_header_t header;
    int src;
    int class_index;
    bit found;
    header = cell_header_t'(data[CHUNK_WIDTH-1:0]);
    src = int'(header.src_fi);
    class_index = int'(header.traffic_class);
    if (int'(header.dest) != fi || src >= NUM_LINKS || header.cell_type != CELL_UNICAST) begin
      fail($sformatf(
           "FI %0d: cell for %0d from %0d of type %0d", fi, header.dest, src, header.cell_type));
      return;
    end
    found = 1'b0;
    while (flow_q[src][fi][class_index].size() != 0) begin
      logic [CELL_BITS-1:0] expected;
      expected = flow_q[src][fi][class_index].pop_front();
      if (expected == data) begin
        found = 1'b1;
        break;
      end
      if (!(lossy_q[src] || lossy_q[fi])) begin
        fail($sformatf(
             "FI %0d: flow from %0d class %0d out of order or corrupt (seq %0d, expected %0d)",
             fi,
             src,
             class_index,
             header.seq,
             expected[36:25]
             ));
        return;
      end
      cells_lost++;
    end
    if (!found)
      fail($sformatf(
           "FI %0d: unexpected cell from %0d class %0d seq %0d", fi, src, class_index, header.seq));
    cells_received++;
    received_per_fi[fi]++;
    if (found) received_by_class[fi][class_index]++;
  endfunction

  function automatic void receive_entry(int fi, ctrl_entry_t entry);
    addr_entry_t body;
    int src;
    bit found;
    body = addr_entry_t'(entry.body);
    src  = int'(body.src_fi);
    if (int'(body.dst_fi) != fi || src >= NUM_LINKS) begin
      fail($sformatf("FI %0d: entry for %0d from %0d", fi, body.dst_fi, src));
      return;
    end
    found = 1'b0;
    while (entry_q[src][fi].size() != 0) begin
      ctrl_entry_t expected;
      expected = entry_q[src][fi].pop_front();
      if (expected == entry) begin
        found = 1'b1;
        break;
      end
      if (!(lossy_q[src] || lossy_q[fi])) begin
        fail($sformatf(
             "FI %0d: entry from %0d out of order or corrupt (got %h, expected %h, %0d more waiting)",
             fi,
             src,
             entry,
             expected,
             entry_q[src][fi].size()
             ));
        return;
      end
      entry_lost++;
    end
    if (!found) fail($sformatf("FI %0d: unexpected entry from %0d", fi, src));
    entries_received++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (!rst_n || !fi_rst_n[link]) continue;

      // PE events
      if (input_events[link].header_drop) header_drops++;
      if (input_events[link].down_drop) down_drops++;
      if (input_events[link].full_drop) full_drops++;
      if (input_events[link].elastic_drop) elastic_drops++;
      if (input_events[link].entry_route_drop) entry_route_drops++;
      if (input_events[link].entry_overflow_drop) entry_overflow_drops++;
      if (output_events[link].entry_drop) entry_queue_drops++;
      if (output_events[link].cell_discarded) discards++;
      if (class_stat[link].sent_valid) sent_by_class[link][int'(class_stat[link].sent_class)]++;

      // Cells arriving at FI link, kept only with a good verdict
      if (fi_rx_valid[link]) begin
        if (fi_rx_beat[link].sop) recv_beat[link] = 0;
        recv_data[link][recv_beat[link]*BEAT_WIDTH+:BEAT_WIDTH] = fi_rx_beat[link].data;
        recv_beat[link]++;
        if (fi_rx_beat[link].eop) begin
          if (recv_beat[link] != BEATS_PER_CELL) fail($sformatf("FI %0d: short cell", link));
          else if (fi_rx_good[link]) receive_cell(link, recv_data[link]);
          else if (!lossy_q[link]) fail($sformatf("FI %0d: bad cell on a loss-free link", link));
          recv_beat[link] = 0;
        end
      end
      if (fi_rx_entry_valid[link]) receive_entry(link, fi_rx_entry[link]);

      // Entry taken by FI link
      if (fi_entry_valid[link] && fi_entry_ready[link]) begin
        addr_entry_t body;
        body = addr_entry_t'(fi_entry[link].body);
        if (int'(body.dst_fi) < NUM_LINKS && route_valid[int'(body.dst_fi)]) begin
          entry_q[link][int'(body.dst_fi)].push_back(fi_entry[link]);
        end else begin
          entries_bad_sent++;
        end
        entries_sent++;
      end

      // Cell sender: a cell is armed, its beat 0 goes out in the link's ready
      // cycle, and beats 1 to 7 follow back to back
      next_beat_valid[link] <= 1'b0;
      if (cell_armed[link] && fi_cell_ready[link]) begin
        cell_armed[link] <= 1'b0;
        send_beat[link] = 1;
      end
      if (send_beat[link] >= 1) begin
        next_beat_valid[link] <= 1'b1;
        next_beat[link] <= '{
            sop: send_beat[link] == 0,
            eop: send_beat[link] == BEATS_PER_CELL - 1,
            data: send_data[link][send_beat[link]*BEAT_WIDTH+:BEAT_WIDTH]
        };
        send_beat[link]++;
        if (send_beat[link] == BEATS_PER_CELL) send_beat[link] = -1;
      end else if (traffic_on && !cell_armed[link] && send_beat[link] < 0 && rng.chance(
              load_percent
          )) begin
        int dst;
        int class_index;
        class_index = int'(rng.range(0, NUM_CLASSES - 1));
        if (rng.chance(bad_percent)) begin
          // Unrouted destination or a reserved type: the PE must drop it
          send_data[link] = rng.chance(50) ? make_cell(link, UNROUTED_FI, class_index, CELL_UNICAST)
              : make_cell(link, 0, class_index, CELL_RSVD);
          bad_sent++;
        end else begin
          dst = int'(rng.range(0, NUM_LINKS - 1));
          send_data[link] = make_cell(link, dst, class_index, CELL_UNICAST);
          if (route_valid[dst]) begin
            flow_q[link][dst][class_index].push_back(send_data[link]);
            cells_sent++;
          end else begin
            bad_sent++;
          end
        end
        cell_armed[link] <= 1'b1;
      end

      // Entry sender
      if (!fi_entry_valid[link] || fi_entry_ready[link]) begin
        fi_entry_valid[link] <= 1'b0;
        if (entries_on && fi_state[link] == LINK_UP && rng.chance(entry_percent)) begin
          addr_entry_t body;
          ctrl_entry_t entry;
          body.dst_fi = rng.chance(5) ? FI_ID_WIDTH'(UNROUTED_FI) :
              FI_ID_WIDTH'(rng.range(0, NUM_LINKS - 1));
          body.src_fi = FI_ID_WIDTH'(link);
          body.traffic_class = CLASS_WIDTH'(rng.next());
          body.flags = 3'(rng.next());
          body.payload = {2'(rng.next()), 32'(rng.next())};
          entry.entry_type = rng.chance(50) ? ENTRY_REQUEST : ENTRY_STATUS;
          entry.body = body;
          fi_entry_valid[link] <= 1'b1;
          fi_entry[link] <= entry;
        end
      end
    end
  end

  initial begin
    #1;
    wait (cycle >= longint'(MAX_CYCLES));
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic table_write(int index, logic [31:0] wdata);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '{write: 1'b1, table_id: TABLE_ROUTE, index: 16'(index), wdata: wdata};
    do @(posedge clk); while (!table_req_ready);
    @(negedge clk);
    table_req_valid = 1'b0;
  endtask

  task automatic table_read(int index, output logic [31:0] rdata);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '{write: 1'b0, table_id: TABLE_ROUTE, index: 16'(index), wdata: '0};
    do @(posedge clk); while (!table_req_ready);
    @(negedge clk);
    table_req_valid = 1'b0;
    while (!table_rsp_valid) @(negedge clk);
    rdata = table_rsp.rdata;
  endtask

  // Group table: member mask of FIs 0 to 31 in the low word, 32 to 63 in the high word
  task automatic group_access(bit write, int index, logic [63:0] wmask, output logic [63:0] rmask);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '{write: write, table_id: TABLE_GROUP, index: 16'(index), wdata: wmask[31:0]};
    table_wdata_hi = wmask[63:32];
    do @(posedge clk); while (!table_req_ready);
    @(negedge clk);
    table_req_valid = 1'b0;
    while (!table_rsp_valid) @(negedge clk);
    rmask = {table_rdata_hi, table_rsp.rdata};
  endtask

  task automatic check_group_table();
    logic [63:0] model[int];
    logic [63:0] rmask;
    int indices[$];
    indices = '{0, 1, NUM_GROUPS - 1};
    repeat (13) indices.push_back(int'(rng.range(2, NUM_GROUPS - 2)));
    foreach (indices[index]) begin
      group_access(1'b0, indices[index], '0, rmask);
      if (rmask != '0) fail($sformatf("group %0d reads %h after reset", indices[index], rmask));
    end
    foreach (indices[index]) begin
      logic [63:0] wmask;
      logic [255:0] wide;
      wide = rng.bits256();
      wmask = wide[63:0];
      model[indices[index]] = wmask;
      group_access(1'b1, indices[index], wmask, rmask);
      if (rmask != wmask) fail($sformatf("group %0d write answered %h", indices[index], rmask));
    end
    foreach (indices[index]) begin
      group_access(1'b0, indices[index], '0, rmask);
      if (rmask != model[indices[index]]) begin
        fail($sformatf("group %0d reads %h, wrote %h", indices[index], rmask,
                       model[indices[index]]));
      end
    end
    $display("[%0d] group table: %0d entries written and read back", cycle, model.num());
  endtask

  task automatic wait_up(string name, int limit);
    int waited;
    waited = 0;
    while (!all_up() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_up()) fail($sformatf("%s: links not up after %0d cycles", name, limit));
    else $display("[%0d] %s: every link up after %0d cycles", cycle, name, waited);
  endtask

  // Every FI that is up must see exactly the PE outputs that are up
  task automatic check_reach(string name);
    logic [MAX_FI-1:0] expected;
    expected = '0;
    for (int link = 0; link < NUM_LINKS; link++)
      expected[link] = (pe_state[link] == LINK_UP) && route_valid[link];
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (fi_state[link] == LINK_UP && fi_rx_local[link].reachable != expected) begin
        fail($sformatf(
             "%s: FI %0d sees reach %h, expected %h",
             name,
             link,
             fi_rx_local[link].reachable,
             expected
             ));
      end
    end
  endtask

  function automatic int outstanding();
    int total;
    total = 0;
    for (int src = 0; src < NUM_LINKS; src++) begin
      for (int dst = 0; dst < NUM_LINKS; dst++) begin
        if (lossy_q[src] || lossy_q[dst]) continue;
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++)
        total += flow_q[src][dst][class_index].size();
        total += entry_q[src][dst].size();
      end
    end
    return total;
  endfunction

  task automatic drain(string name);
    int waited;
    traffic_on = 1'b0;
    entries_on = 1'b0;
    waited = 0;
    while (outstanding() != 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    run(200);
    if (outstanding() != 0)
      fail($sformatf("%s: %0d cells or entries never arrived", name, outstanding()));
  endtask

  // On loss-free links every cell counted as sent by class arrives at its FI
  task automatic check_class_counts(string name);
    int total;
    total = 0;
    for (int fi = 0; fi < NUM_LINKS; fi++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        total += sent_by_class[fi][class_index];
        if (sent_by_class[fi][class_index] != received_by_class[fi][class_index]) begin
          fail($sformatf(
               "%s: output %0d class %0d counted %0d cells sent, FI received %0d",
               name,
               fi,
               class_index,
               sent_by_class[fi][class_index],
               received_by_class[fi][class_index]
               ));
        end
      end
    end
    $display("[%0d] %s: %0d cells sent by class match the FIs", cycle, name, total);
  endtask

  initial begin
    logic [31:0] rdata;
    int kill;
    rng = new(plusarg_seed(5));
    errors = 0;
    cycle = 0;
    traffic_on = 1'b0;
    entries_on = 1'b0;
    load_percent = 0;
    entry_percent = 0;
    bad_percent = 0;
    table_req_valid = 1'b0;
    table_req = '0;
    table_wdata_hi = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      send_beat[link] = -1;
      recv_beat[link] = 0;
      lossy_q[link] = 1'b0;
      route_valid[link] = 1'b0;
      received_per_fi[link] = 0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        received_by_class[link][class_index] = 0;
        sent_by_class[link][class_index] = 0;
      end
      next_beat_valid[link] = 1'b0;
      next_beat[link] = '0;
      cell_armed[link] = 1'b0;
      fi_entry_valid[link] = 1'b0;
      fi_entry[link] = '0;
      for (int stage = 0; stage < MAX_DELAY; stage++) begin
        to_pe_pipe[link][stage] = '0;
        to_fi_pipe[link][stage] = '0;
      end
    end
    cfg = '0;
    cfg.plane_id = PLANE_ID_WIDTH'(PLANE);
    cfg.link_enable = '1;
    cfg.check_peer = 1'b1;
    cfg.crc_error_limit = 8'd4;
    cfg.crc_error_window = 16'd2000;
    cfg.refresh_interval = 16'(REFRESH);
    cfg.out_weight = {6{8'd1}};
    lock = '1;
    rst_n = 1'b0;
    fi_rst_n = '0;
    $display("ats_pe_core_tb: %0d links, %0d cells", NUM_LINKS, PE_CELLS);

    // Resets: the FIs leave reset at different times, so their frames differ
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      @(negedge clk);
      fi_rst_n[link] = 1'b1;
      repeat (int'(rng.range(0, 20))) @(negedge clk);
    end
    while (!init_done) @(negedge clk);

    // Routes: FI d on link d from reset; an FI past the last link has no entry
    for (int fi = 0; fi < NUM_LINKS; fi++) begin
      table_read(fi, rdata);
      if (rdata != (32'h8000_0000 | 32'(fi)))
        fail($sformatf("route %0d reads %h after reset", fi, rdata));
      route_valid[fi] = 1'b1;
    end
    table_write(UNROUTED_FI, 32'h8000_0001);
    table_read(UNROUTED_FI, rdata);
    if (rdata != '0) fail($sformatf("route %0d reads %h", UNROUTED_FI, rdata));
    check_group_table();

    // Training
    wait_up("training", 3000);
    run(REFRESH * 2);
    check_reach("after training");

    // Unicast and control traffic between every pair
    $display("[%0d] traffic", cycle);
    load_percent = 60;
    entry_percent = 3;
    bad_percent = 2;
    traffic_on = 1'b1;
    entries_on = 1'b1;
    run(6000);
    drain("traffic");
    $display("[%0d] traffic: %0d cells sent, %0d received, %0d bad; %0d entries sent, %0d received",
             cycle, cells_sent, cells_received, bad_sent, entries_sent, entries_received);
    if (cells_received != cells_sent) fail("traffic: cell count differs");
    if (header_drops != bad_sent)
      fail($sformatf("traffic: %0d header drops for %0d bad cells", header_drops, bad_sent));
    if (entry_route_drops != entries_bad_sent) begin
      fail($sformatf(
           "traffic: %0d entry route drops for %0d unrouted entries",
           entry_route_drops,
           entries_bad_sent
           ));
    end
    for (int fi = 0; fi < NUM_LINKS; fi++) begin
      if (received_per_fi[fi] == 0) fail($sformatf("traffic: FI %0d received nothing", fi));
    end
    if (entries_received == 0) fail("traffic: no entry switched");
    check_class_counts("traffic");

    // An FI without a route: its cells and entries are dropped, no FI reaches it
    $display("[%0d] route of FI 1 removed", cycle);
    table_write(1, 32'h0000_0001);
    route_valid[1] = 1'b0;
    run(REFRESH * 2);
    check_reach("route removed");
    traffic_on = 1'b1;
    entries_on = 1'b1;
    run(2000);
    drain("route removed");
    table_write(1, 32'h8000_0001);
    route_valid[1] = 1'b1;
    run(REFRESH * 2);
    check_reach("route back");
    if (header_drops != bad_sent)
      fail($sformatf("route removed: %0d header drops for %0d bad cells", header_drops, bad_sent));
    check_class_counts("route removed");
    if (entry_route_drops != entries_bad_sent) begin
      fail($sformatf(
           "route removed: %0d entry drops for %0d unrouted entries",
           entry_route_drops,
           entries_bad_sent
           ));
    end

    // A link goes down in mid-traffic and comes back
    kill = NUM_LINKS - 1;
    $display("[%0d] link %0d down in mid-traffic", cycle, kill);
    traffic_on = 1'b1;
    entries_on = 1'b1;
    run(1000);
    lossy_q[kill] = 1'b1;
    @(negedge clk);
    lock[kill] = 1'b0;
    run(REFRESH * 2);
    if (pe_state[kill] != LINK_DOWN) fail("down: PE link did not go down");
    check_reach("link down");
    run(500);
    @(negedge clk);
    lock[kill] = 1'b1;
    wait_up("recovery", 3000);
    run(REFRESH * 2);
    check_reach("after recovery");
    run(1000);
    drain("down");
    $display("[%0d] down: %0d cells sent, %0d received, %0d lost, %0d down drops, %0d discards",
             cycle, cells_sent, cells_received, cells_lost, down_drops, discards);
    if (down_drops + discards == 0) fail("down: no cell dropped for the down link");

    if (full_drops != 0 || elastic_drops != 0)
      fail($sformatf("%0d full and %0d elastic drops", full_drops, elastic_drops));
    if (entry_overflow_drops != 0 || entry_queue_drops != 0) begin
      fail($sformatf("%0d input and %0d output entry drops", entry_overflow_drops, entry_queue_drops
           ));
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
