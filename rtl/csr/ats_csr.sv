// CSR and statistics

module ats_csr
  import ats_pkg::*;
#(
    parameter  bit          IS_PE      = 1'b0,
    parameter  int unsigned NUM_FI     = 64,
    parameter  int unsigned NUM_PLANES = 8,
    parameter  int unsigned NUM_LINKS  = 64,
    parameter  int unsigned VOQ_CELLS  = 32768,
    parameter  int unsigned PE_CELLS   = 4096,
    localparam int unsigned PORTS      = IS_PE ? NUM_LINKS : NUM_PLANES
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // APB4 slave
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic         [APB_ADDR_WIDTH-1:0] apb_paddr,
    input  logic         [APB_DATA_WIDTH-1:0] apb_pwdata,
    input  logic         [               3:0] apb_pstrb,
    input  logic         [               2:0] apb_pprot,
    output logic         [APB_DATA_WIDTH-1:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,
    output logic                              irq,
    // Configuration
    output fi_cfg_t                           fi_cfg,
    output pe_cfg_t                           pe_cfg,
    output logic                              ctrl_enable,
    output link_cfg_t    [         PORTS-1:0] link_cfg,
    // Indirect tables
    output logic                              csr_table_req_valid,
    output table_req_t                        csr_table_req,
    output logic         [              31:0] csr_table_wdata_hi,
    input  logic                              csr_table_req_ready,
    input  logic                              table_csr_rsp_valid,
    input  table_rsp_t                        table_csr_rsp,
    input  logic         [              31:0] table_csr_rdata_hi,
    // Status and events
    input  logic                              init_done,
    output logic                              csr_init_done,
    input  link_state_e  [         PORTS-1:0] link_state,
    input  link_events_t [         PORTS-1:0] link_events,
    input  logic         [  CSR_ERR_BITS-1:0] err_event,
    input  logic                              count_pkt_drop,
    input  logic                              count_hdr_drop,
    input  logic                              count_entry_drop
);

  // Address map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_PARAMS = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_ERR_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_NODE_ID = 12'h020;
  localparam logic [11:0] ADDR_LINK_ENABLE_LO = 12'h024;
  localparam logic [11:0] ADDR_LINK_ENABLE_HI = 12'h028;
  localparam logic [11:0] ADDR_LINK_CFG = 12'h02C;
  localparam logic [11:0] ADDR_REFRESH = 12'h030;
  localparam logic [11:0] ADDR_TBL_ADDR = 12'h200;
  localparam logic [11:0] ADDR_TBL_WDATA0 = 12'h204;
  localparam logic [11:0] ADDR_TBL_WDATA1 = 12'h208;
  localparam logic [11:0] ADDR_TBL_CMD = 12'h20C;
  localparam logic [11:0] ADDR_TBL_STATUS = 12'h210;
  localparam logic [11:0] ADDR_TBL_RDATA0 = 12'h214;
  localparam logic [11:0] ADDR_TBL_RDATA1 = 12'h218;
  localparam logic [11:0] ADDR_PKT_DROP = 12'h300;
  localparam logic [11:0] ADDR_HDR_DROP = 12'h304;
  localparam logic [11:0] ADDR_ENTRY_DROP = 12'h308;

  localparam int unsigned NUM_FI_REGS = 64;
  localparam int unsigned TABLE_TIMEOUT = 64;
  localparam int unsigned COUNTER_KINDS = 4;
  localparam int unsigned COUNTER_ENTRIES = PORTS * COUNTER_KINDS;
  localparam int unsigned COUNTER_INDEX_WIDTH = $clog2(COUNTER_ENTRIES);
  localparam int unsigned PRE_COUNT_WIDTH = 10;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic        access;
  logic        setup;
  logic        write_access;
  logic        read_access;
  logic [11:0] word_addr;

  assign access = apb_psel && apb_penable;
  assign setup = apb_psel && !apb_penable;
  assign write_access = access && apb_pwrite;
  assign read_access = access && !apb_pwrite;
  assign word_addr = {apb_paddr[11:2], 2'b00};

  // Unused APB inputs
  logic unused_apb;
  assign unused_apb = ^{apb_pprot, apb_paddr[APB_ADDR_WIDTH-1:12], apb_paddr[1:0]};

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  logic                         ctrl_enable_q;
  logic [            6:0]       err_status_q;
  logic [            6:0]       err_enable_q;
  logic [            5:0]       node_id_q;
  logic [           31:0]       link_enable_lo_q;
  logic [           31:0]       link_enable_hi_q;
  logic [           31:0]       link_cfg_q;
  logic [           15:0]       refresh_q;
  logic [           19:0]       tbl_addr_q;
  logic [           31:0]       tbl_wdata0_q;
  logic [           31:0]       tbl_wdata1_q;
  logic [           31:0]       tbl_rdata0_q;
  logic [           31:0]       tbl_rdata1_q;
  logic                         tbl_busy_q;
  logic                         tbl_error_q;
  logic                         tbl_req_pending_q;
  logic                         tbl_read_q;
  logic [            6:0]       tbl_timer_q;
  logic [           31:0]       pkt_drop_q;
  logic [           31:0]       hdr_drop_q;
  logic [           31:0]       entry_drop_q;

  // Unit registers 0x100 to 0x1DC, one word each
  logic [NUM_FI_REGS-1:0][31:0] unit_reg_q;
  logic [NUM_FI_REGS-1:0][31:0] unit_reg_reset;
  logic [NUM_FI_REGS-1:0][31:0] unit_reg_mask;
  logic [NUM_FI_REGS-1:0]       unit_reg_present;

  // Reset values and field masks of the unit registers
  always_comb begin
    unit_reg_reset   = '0;
    unit_reg_mask    = '0;
    unit_reg_present = '0;
    if (IS_PE) begin
      for (int weight = 0; weight < NUM_WEIGHTED_CLASSES; weight++) begin
        unit_reg_reset[weight]   = 32'd1;
        unit_reg_mask[weight]    = 32'h0000_00FF;
        unit_reg_present[weight] = 1'b1;
      end
      unit_reg_reset[6]   = 32'h0024_9249;
      unit_reg_mask[6]    = 32'h00FF_FFFF;
      unit_reg_present[6] = 1'b1;
      unit_reg_reset[7]   = 32'(PE_CELLS / 4);
      unit_reg_mask[7]    = 32'h0000_FFFF;
      unit_reg_present[7] = 1'b1;
    end else begin
      // SEG_LEN, IDLE_CLOSE, VOQ_ALPHA
      unit_reg_reset[0]   = 32'd16;
      unit_reg_mask[0]    = 32'h0000_007F;
      unit_reg_reset[1]   = 32'd512;
      unit_reg_mask[1]    = 32'h0000_FFFF;
      unit_reg_reset[2]   = 32'd1;
      unit_reg_mask[2]    = 32'h0000_0007;
      unit_reg_present[2:0] = '1;
      // CLASS_THRESHOLD0 to 7 at 0x110
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        unit_reg_reset[4+class_index]   = 32'(VOQ_CELLS);
        unit_reg_mask[4+class_index]    = 32'h0000_FFFF;
        unit_reg_present[4+class_index] = 1'b1;
      end
      // SCHED_WEIGHT0 to 5 at 0x130
      for (int weight = 0; weight < NUM_WEIGHTED_CLASSES; weight++) begin
        unit_reg_reset[12+weight]   = 32'd1;
        unit_reg_mask[12+weight]    = 32'h0000_00FF;
        unit_reg_present[12+weight] = 1'b1;
      end
      // REQUEST_WINDOW, GRANT_LIFETIME, CREDIT_POOL, TOTAL_LIMIT, SOURCE_CAP
      unit_reg_reset[18]      = 32'd128;
      unit_reg_mask[18]       = 32'h0000_3FFF;
      unit_reg_reset[19]      = 32'd2048;
      unit_reg_mask[19]       = 32'h0000_FFFF;
      unit_reg_reset[20]      = 32'd352;
      unit_reg_mask[20]       = 32'h0000_3FFF;
      unit_reg_reset[21]      = 32'd512;
      unit_reg_mask[21]       = 32'h0000_3FFF;
      unit_reg_reset[22]      = 32'd176;
      unit_reg_mask[22]       = 32'h0000_3FFF;
      unit_reg_present[22:18] = '1;
      // CLASS_LIMIT0 to 7 at 0x160
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        unit_reg_reset[24+class_index]   = 32'd512;
        unit_reg_mask[24+class_index]    = 32'h0000_3FFF;
        unit_reg_present[24+class_index] = 1'b1;
      end
      // LOSS_TIMEOUT, MCAST_TIMEOUT, PORT_MAP at 0x180
      unit_reg_reset[32]      = 32'd4096;
      unit_reg_mask[32]       = 32'h0000_FFFF;
      unit_reg_reset[33]      = 32'd4096;
      unit_reg_mask[33]       = 32'h0000_FFFF;
      unit_reg_reset[34]      = 32'h0000_00E4;
      unit_reg_mask[34]       = 32'h0000_00FF;
      unit_reg_present[34:32] = '1;
      // EGRESS_WEIGHT0 to 5 at 0x190
      for (int weight = 0; weight < NUM_WEIGHTED_CLASSES; weight++) begin
        unit_reg_reset[36+weight]   = 32'd1;
        unit_reg_mask[36+weight]    = 32'h0000_00FF;
        unit_reg_present[36+weight] = 1'b1;
      end
      // MCAST_PAUSE, MCAST_RESUME, EPOCH_MIN, QUIET_TIME at 0x1A8
      unit_reg_reset[42]    = 32'd384;
      unit_reg_reset[43]    = 32'd256;
      unit_reg_reset[44]    = 32'd1024;
      unit_reg_reset[45]    = 32'd8192;
      unit_reg_mask[45:42]  = {4{32'h0000_FFFF}};
      unit_reg_present[45:42] = '1;
      // STOP_MARGIN, STOP_HYSTERESIS, MCAST_TOTAL_PAUSE, MCAST_TOTAL_RESUME at 0x1B8
      unit_reg_reset[46]    = 32'd64;
      unit_reg_reset[47]    = 32'd32;
      unit_reg_reset[48]    = 32'd576;
      unit_reg_reset[49]    = 32'd448;
      unit_reg_mask[49:46]  = {4{32'h0000_FFFF}};
      unit_reg_present[49:46] = '1;
    end
  end

  logic                           unit_hit;
  logic [$clog2(NUM_FI_REGS)-1:0] unit_index;

  assign unit_index = word_addr[2+:$clog2(NUM_FI_REGS)];
  assign unit_hit   = (word_addr[11:8] == 4'h1) && (32'(unit_index) < NUM_FI_REGS)
                      && unit_reg_present[unit_index];

  // Write unit registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_reg_q <= unit_reg_reset;
    end else begin
      for (int index = 0; index < NUM_FI_REGS; index++) begin
        if (write_access && unit_hit && (32'(unit_index) == index)) begin
          unit_reg_q[index] <= apb_pwdata & unit_reg_mask[index];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Common registers
  // ---------------------------------------------------------------------------
  logic write_ctrl;
  logic write_err_status;
  logic write_tbl_cmd;
  logic table_known;
  logic table_index_ok;
  logic tbl_start;
  logic tbl_refuse;

  assign write_ctrl = write_access && (word_addr == ADDR_CTRL);
  assign write_err_status = write_access && (word_addr == ADDR_ERR_STATUS);
  assign write_tbl_cmd = write_access && (word_addr == ADDR_TBL_CMD) && (apb_pwdata[1:0] != 2'b00);

  // Table checks
  always_comb begin
    table_known    = 1'b0;
    table_index_ok = 1'b0;
    unique case (tbl_addr_q[19:16])
      4'd0: begin
        table_known    = IS_PE;
        table_index_ok = 32'(tbl_addr_q[15:0]) < NUM_LINKS;
      end
      4'd1: begin
        table_known    = IS_PE;
        table_index_ok = 32'(tbl_addr_q[15:0]) < NUM_GROUPS;
      end
      4'd2: begin
        table_known    = !IS_PE;
        table_index_ok = 32'(tbl_addr_q[15:0]) < NUM_FI * NUM_CLASSES;
      end
      default: ;
    endcase
  end

  assign tbl_refuse = write_tbl_cmd && (tbl_busy_q || !table_known || !table_index_ok
                                        || !init_done || !csr_init_done
                                        || (apb_pwdata[1:0] == 2'b11));
  assign tbl_start = write_tbl_cmd && !tbl_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q    <= 1'b0;
      err_enable_q     <= '0;
      node_id_q        <= '0;
      link_enable_lo_q <= '1;
      link_enable_hi_q <= '1;
      link_cfg_q       <= 32'h0400_0800;
      refresh_q        <= 16'd256;
      tbl_addr_q       <= '0;
      tbl_wdata0_q     <= '0;
      tbl_wdata1_q     <= '0;
    end else begin
      if (write_ctrl) ctrl_enable_q <= apb_pwdata[0];
      if (write_access && (word_addr == ADDR_ERR_ENABLE)) err_enable_q <= apb_pwdata[6:0];
      if (write_access && (word_addr == ADDR_NODE_ID)) node_id_q <= apb_pwdata[5:0];
      if (write_access && (word_addr == ADDR_LINK_ENABLE_LO)) link_enable_lo_q <= apb_pwdata;
      if (write_access && (word_addr == ADDR_LINK_ENABLE_HI) && IS_PE) begin
        link_enable_hi_q <= apb_pwdata;
      end
      if (write_access && (word_addr == ADDR_LINK_CFG)) begin
        link_cfg_q <= apb_pwdata & 32'hFFFF_FF01;
      end
      if (write_access && (word_addr == ADDR_REFRESH)) refresh_q <= apb_pwdata[15:0];
      if (write_access && (word_addr == ADDR_TBL_ADDR)) tbl_addr_q <= apb_pwdata[19:0];
      if (write_access && (word_addr == ADDR_TBL_WDATA0)) tbl_wdata0_q <= apb_pwdata;
      if (write_access && (word_addr == ADDR_TBL_WDATA1)) tbl_wdata1_q <= apb_pwdata;
    end
  end

  // Error status, set by events and cleared by writing one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
    end else if (write_err_status || (|err_event) || tbl_refuse) begin
      err_status_q <= (err_status_q & ~(write_err_status ? apb_pwdata[6:0] : 7'd0))
                      | err_event | {tbl_refuse, 6'd0};
    end
  end

  assign irq = |(err_status_q & err_enable_q);

  // ---------------------------------------------------------------------------
  // Table command engine
  // ---------------------------------------------------------------------------
  logic tbl_timeout;

  assign tbl_timeout = tbl_busy_q && (tbl_timer_q == 7'(TABLE_TIMEOUT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q        <= 1'b0;
      tbl_error_q       <= 1'b0;
      tbl_req_pending_q <= 1'b0;
      tbl_read_q        <= 1'b0;
      tbl_timer_q       <= '0;
      tbl_rdata0_q      <= '0;
      tbl_rdata1_q      <= '0;
    end else begin
      if (write_tbl_cmd) begin
        tbl_error_q <= tbl_refuse;
      end else if (tbl_timeout) begin
        tbl_error_q <= 1'b1;
      end

      if (tbl_start) begin
        tbl_busy_q        <= 1'b1;
        tbl_req_pending_q <= 1'b1;
        tbl_read_q        <= apb_pwdata[1];
        tbl_timer_q       <= '0;
      end else if (tbl_busy_q) begin
        if (csr_table_req_valid && csr_table_req_ready) tbl_req_pending_q <= 1'b0;
        if (table_csr_rsp_valid || tbl_timeout) begin
          tbl_busy_q        <= 1'b0;
          tbl_req_pending_q <= 1'b0;
        end
        tbl_timer_q <= tbl_timer_q + 7'd1;
      end

      if (tbl_busy_q && table_csr_rsp_valid && tbl_read_q) begin
        tbl_rdata0_q <= table_csr_rsp.rdata;
        tbl_rdata1_q <= table_csr_rdata_hi;
      end
    end
  end

  assign csr_table_req_valid    = tbl_req_pending_q;
  assign csr_table_req.write    = !tbl_read_q;
  assign csr_table_req.table_id = table_id_e'(tbl_addr_q[19:16]);
  assign csr_table_req.index    = tbl_addr_q[15:0];
  assign csr_table_req.wdata    = tbl_wdata0_q;
  assign csr_table_wdata_hi     = tbl_wdata1_q;

  // ---------------------------------------------------------------------------
  // Chip counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_drop_q   <= '0;
      hdr_drop_q   <= '0;
      entry_drop_q <= '0;
    end else begin
      if (count_pkt_drop) pkt_drop_q <= pkt_drop_q + 32'd1;
      if (count_hdr_drop) hdr_drop_q <= hdr_drop_q + 32'd1;
      if (count_entry_drop) entry_drop_q <= entry_drop_q + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Link counters: flop pre-counts flushed into a RAM by read-modify-write
  // ---------------------------------------------------------------------------
  logic [    COUNTER_ENTRIES-1:0]                      counter_event;
  logic [    COUNTER_ENTRIES-1:0][PRE_COUNT_WIDTH-1:0] pre_count_q;
  logic [COUNTER_INDEX_WIDTH-1:0]                      flush_index_q;
  logic [COUNTER_INDEX_WIDTH-1:0]                      flush_index_s1_q;
  logic [    PRE_COUNT_WIDTH-1:0]                      flush_amount_s1_q;
  logic                                                flush_valid_s1_q;
  logic                                                flush_read;
  logic                                                counter_setup;
  logic [COUNTER_INDEX_WIDTH-1:0]                      counter_setup_index;
  logic [COUNTER_INDEX_WIDTH-1:0]                      ram_rd_addr;
  logic                                                ram_rd_en;
  logic [                   31:0]                      ram_rd_data;
  logic                                                ram_wr_en;
  logic [COUNTER_INDEX_WIDTH-1:0]                      ram_wr_addr;
  logic [                   31:0]                      ram_wr_data;
  logic                                                sweep_active_q;
  logic [COUNTER_INDEX_WIDTH-1:0]                      sweep_index_q;
  logic [                   31:0]                      counter_read_value;
  logic                                                bypass_s1_q;
  logic [                   31:0]                      bypass_data_s1_q;
  logic [COUNTER_INDEX_WIDTH-1:0]                      counter_read_index_q;

  // Map events to counter entries (entry = 4 * link + kind)
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      counter_event[4*port+0] = link_events[port].cell_sent;
      counter_event[4*port+1] = link_events[port].cell_received;
      counter_event[4*port+2] = link_events[port].crc_error;
      counter_event[4*port+3] = link_events[port].went_down;
    end
  end

  // Decode a counter read in the APB setup phase
  assign counter_setup = setup && !apb_pwrite && (apb_paddr[11:10] == 2'b01)
                         && (32'(apb_paddr[9:4]) < PORTS);
  assign counter_setup_index = COUNTER_INDEX_WIDTH'({apb_paddr[9:4], apb_paddr[3:2]});

  // The APB read takes the RAM port in its setup phase and the flush waits
  assign flush_read = !sweep_active_q && !counter_setup;
  // A read of the entry being written takes the written value instead
  assign ram_rd_en = (counter_setup && !(ram_wr_en && (ram_wr_addr == counter_setup_index)))
      || flush_read;
  assign ram_rd_addr = counter_setup ? counter_setup_index : flush_index_q;

  // Flush pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_index_q     <= '0;
      flush_index_s1_q  <= '0;
      flush_amount_s1_q <= '0;
      flush_valid_s1_q  <= 1'b0;
    end else begin
      flush_valid_s1_q <= flush_read;
      if (flush_read) begin
        flush_index_s1_q <= flush_index_q;
        flush_amount_s1_q <= pre_count_q[flush_index_q];
        flush_index_q <= (32'(flush_index_q) == COUNTER_ENTRIES - 1) ? '0 : flush_index_q + 1'b1;
      end
    end
  end

  // Pre-counts: add events, hand the count to the flush when it is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_count_q <= '0;
    end else begin
      for (int entry = 0; entry < COUNTER_ENTRIES; entry++) begin
        if (flush_read && (32'(flush_index_q) == entry)) begin
          pre_count_q[entry] <= PRE_COUNT_WIDTH'(counter_event[entry]);
        end else if (counter_event[entry]) begin
          pre_count_q[entry] <= pre_count_q[entry] + 1'b1;
        end
      end
    end
  end

  // Clear sweep after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == COUNTER_ENTRIES - 1) sweep_active_q <= 1'b0;
    end
  end

  assign csr_init_done = !sweep_active_q;
  assign ram_wr_en     = sweep_active_q || flush_valid_s1_q;
  assign ram_wr_addr   = sweep_active_q ? sweep_index_q : flush_index_s1_q;
  assign ram_wr_data   = sweep_active_q ? '0 : ram_rd_data + 32'(flush_amount_s1_q);

  ats_ram_1r1w #(
      .DATA_WIDTH(32),
      .DEPTH     (COUNTER_ENTRIES)
  ) u_counter_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // A flush write to the entry read in the same cycle is forwarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_s1_q          <= 1'b0;
      bypass_data_s1_q     <= '0;
      counter_read_index_q <= '0;
    end else if (counter_setup) begin
      bypass_s1_q          <= ram_wr_en && (ram_wr_addr == counter_setup_index);
      bypass_data_s1_q     <= ram_wr_data;
      counter_read_index_q <= counter_setup_index;
    end
  end

  assign counter_read_value = (bypass_s1_q ? bypass_data_s1_q : ram_rd_data)
                             + 32'(pre_count_q[counter_read_index_q]);

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [31:0] read_data;
  logic        read_hit;
  logic [31:0] link_state_word[4];

  always_comb begin
    for (int word = 0; word < 4; word++) begin
      link_state_word[word] = '0;
      for (int slot = 0; slot < 16; slot++) begin
        if (16 * word + slot < PORTS) begin
          link_state_word[word][2*slot+:2] = link_state[16*word+slot];
        end
      end
    end
  end

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    if (word_addr[11:10] == 2'b01) begin
      read_hit  = 32'(word_addr[9:4]) < PORTS;
      read_data = counter_read_value;
    end else if (unit_hit) begin
      read_data = unit_reg_q[unit_index];
    end else begin
      unique case (word_addr)
        ADDR_ID: read_data = {16'h4154, IS_PE ? 8'd2 : 8'd1, 8'd1};
        ADDR_PARAMS:
        read_data = IS_PE ? {16'(PE_CELLS / 64), 8'd0, 8'(NUM_LINKS)}
                          : {16'(VOQ_CELLS / 64), 4'd0, 4'(NUM_PLANES), 8'(NUM_FI)};
        ADDR_CTRL: read_data = {31'd0, ctrl_enable_q};
        ADDR_STATUS: read_data = {31'd0, init_done && csr_init_done};
        ADDR_ERR_STATUS: read_data = {25'd0, err_status_q};
        ADDR_ERR_ENABLE: read_data = {25'd0, err_enable_q};
        ADDR_NODE_ID: read_data = IS_PE ? {29'd0, node_id_q[2:0]} : {26'd0, node_id_q};
        ADDR_LINK_ENABLE_LO: read_data = link_enable_lo_q;
        ADDR_LINK_ENABLE_HI: read_data = IS_PE ? link_enable_hi_q : 32'd0;
        ADDR_LINK_CFG: read_data = link_cfg_q;
        ADDR_REFRESH: read_data = {16'd0, refresh_q};
        12'h040: read_data = link_state_word[0];
        12'h044: read_data = link_state_word[1];
        12'h048: read_data = link_state_word[2];
        12'h04C: read_data = link_state_word[3];
        ADDR_TBL_ADDR: read_data = {12'd0, tbl_addr_q};
        ADDR_TBL_WDATA0: read_data = tbl_wdata0_q;
        ADDR_TBL_WDATA1: read_data = tbl_wdata1_q;
        ADDR_TBL_CMD: read_data = '0;
        ADDR_TBL_STATUS: read_data = {30'd0, tbl_error_q, tbl_busy_q};
        ADDR_TBL_RDATA0: read_data = tbl_rdata0_q;
        ADDR_TBL_RDATA1: read_data = tbl_rdata1_q;
        ADDR_PKT_DROP: begin
          read_data = pkt_drop_q;
          read_hit  = !IS_PE;
        end
        ADDR_HDR_DROP: begin
          read_data = hdr_drop_q;
          read_hit  = IS_PE;
        end
        ADDR_ENTRY_DROP: read_data = entry_drop_q;
        default: read_hit = 1'b0;
      endcase
    end
  end

  // Writable addresses
  logic write_hit;

  always_comb begin
    unique case (word_addr)
      ADDR_CTRL, ADDR_ERR_STATUS, ADDR_ERR_ENABLE, ADDR_NODE_ID, ADDR_LINK_ENABLE_LO,
      ADDR_LINK_CFG, ADDR_REFRESH, ADDR_TBL_ADDR, ADDR_TBL_WDATA0, ADDR_TBL_WDATA1,
      ADDR_TBL_CMD:
      write_hit = 1'b1;
      ADDR_LINK_ENABLE_HI: write_hit = IS_PE;
      default: write_hit = unit_hit;
    endcase
  end

  assign apb_pready  = 1'b1;
  assign apb_prdata  = read_access && read_hit ? read_data : '0;
  assign apb_pslverr = access && (apb_pwrite ? (!write_hit || (apb_pstrb != 4'hF)) : !read_hit);

  // ---------------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------------
  assign ctrl_enable = ctrl_enable_q;

  always_comb begin
    fi_cfg                   = '0;
    fi_cfg.node_id           = node_id_q;
    fi_cfg.plane_enable      = link_enable_lo_q[MAX_PLANES-1:0];
    fi_cfg.check_peer        = link_cfg_q[0];
    fi_cfg.crc_error_limit   = link_cfg_q[15:8];
    fi_cfg.crc_error_window  = link_cfg_q[31:16];
    fi_cfg.refresh_interval  = refresh_q;
    fi_cfg.seg_len_limit     = unit_reg_q[0][SEG_LEN_WIDTH-1:0];
    fi_cfg.idle_close_cycles = unit_reg_q[1][15:0];
    fi_cfg.voq_alpha_shift   = unit_reg_q[2][2:0];
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      fi_cfg.class_threshold[class_index] = unit_reg_q[4+class_index][15:0];
      fi_cfg.class_limit[class_index]     = unit_reg_q[24+class_index][13:0];
    end
    for (int weight = 0; weight < NUM_WEIGHTED_CLASSES; weight++) begin
      fi_cfg.sched_weight[weight]  = unit_reg_q[12+weight][7:0];
      fi_cfg.egress_weight[weight] = unit_reg_q[36+weight][7:0];
    end
    fi_cfg.request_window = unit_reg_q[18][13:0];
    fi_cfg.grant_lifetime = unit_reg_q[19][15:0];
    fi_cfg.credit_pool    = unit_reg_q[20][13:0];
    fi_cfg.total_limit    = unit_reg_q[21][13:0];
    fi_cfg.source_cap     = unit_reg_q[22][13:0];
    fi_cfg.loss_timeout   = unit_reg_q[32][15:0];
    fi_cfg.mcast_timeout  = unit_reg_q[33][15:0];
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      fi_cfg.port_map[port] = unit_reg_q[34][2*port+:2];
    end
    fi_cfg.mcast_pause_threshold  = unit_reg_q[42][15:0];
    fi_cfg.mcast_resume_threshold = unit_reg_q[43][15:0];
    fi_cfg.epoch_min_interval     = unit_reg_q[44][15:0];
    fi_cfg.quiet_time             = unit_reg_q[45][15:0];
    fi_cfg.stop_margin                  = unit_reg_q[46][15:0];
    fi_cfg.stop_hysteresis              = unit_reg_q[47][15:0];
    fi_cfg.mcast_total_pause_threshold  = unit_reg_q[48][15:0];
    fi_cfg.mcast_total_resume_threshold = unit_reg_q[49][15:0];
    if (IS_PE) fi_cfg = '0;
  end

  always_comb begin
    pe_cfg                  = '0;
    pe_cfg.plane_id         = node_id_q[PLANE_ID_WIDTH-1:0];
    pe_cfg.link_enable      = {link_enable_hi_q, link_enable_lo_q};
    pe_cfg.check_peer       = link_cfg_q[0];
    pe_cfg.crc_error_limit  = link_cfg_q[15:8];
    pe_cfg.crc_error_window = link_cfg_q[31:16];
    pe_cfg.refresh_interval = refresh_q;
    for (int weight = 0; weight < NUM_WEIGHTED_CLASSES; weight++) begin
      pe_cfg.out_weight[weight] = unit_reg_q[weight][7:0];
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      pe_cfg.alpha_shift[class_index] = unit_reg_q[6][3*class_index+:3];
    end
    pe_cfg.mcast_cap   = unit_reg_q[7][15:0];
    if (!IS_PE) pe_cfg = '0;
  end

  // Per-link configuration
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      link_cfg[port] = '0;
      link_cfg[port].enable           = ctrl_enable_q
                                        && (port < 32 ? link_enable_lo_q[port % 32]
                                                      : link_enable_hi_q[port % 32]);
      link_cfg[port].is_pe = IS_PE;
      link_cfg[port].node_id = IS_PE ? '0 : node_id_q;
      link_cfg[port].plane_id = IS_PE ? node_id_q[PLANE_ID_WIDTH-1:0] : PLANE_ID_WIDTH'(port);
      link_cfg[port].link_id = LINK_ID_WIDTH'(port);
      link_cfg[port].check_peer = link_cfg_q[0];
      link_cfg[port].expect_node_id = IS_PE ? FI_ID_WIDTH'(port) : '0;
      link_cfg[port].expect_plane_id  = IS_PE ? node_id_q[PLANE_ID_WIDTH-1:0]
                                              : PLANE_ID_WIDTH'(port);
      link_cfg[port].crc_error_limit = link_cfg_q[15:8];
      link_cfg[port].crc_error_window = link_cfg_q[31:16];
      link_cfg[port].refresh_interval = refresh_q;
    end
  end

endmodule
