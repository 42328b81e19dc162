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
    parameter  int unsigned EGRESS_CELLS = 4096,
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
    input  logic                                   init_done,
    output logic                                   csr_init_done,
    input  link_state_e       [         PORTS-1:0] link_state,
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
    input  pe_error_events_t                       pe_errors
);

  // Address map
  // Multicast cap at reset: the rows that unicast leaves at full load on
  // average (5/16 of the buffer) less one write in flight per link and 16
  localparam int unsigned MCAST_CAP_HEADROOM = NUM_LINKS + 16;
  localparam int unsigned MCAST_CAP_RESET = (PE_CELLS * 5 / 16 > MCAST_CAP_HEADROOM) ?
      PE_CELLS * 5 / 16 - MCAST_CAP_HEADROOM : 0;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_PARAMS = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_ERR_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_ERR_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_NODE_ID = 16'h0020;
  localparam logic [15:0] ADDR_LINK_ENABLE_LO = 16'h0024;
  localparam logic [15:0] ADDR_LINK_ENABLE_HI = 16'h0028;
  localparam logic [15:0] ADDR_LINK_CFG = 16'h002C;
  localparam logic [15:0] ADDR_REFRESH = 16'h0030;
  localparam logic [15:0] ADDR_TBL_ADDR = 16'h0200;
  localparam logic [15:0] ADDR_TBL_WDATA0 = 16'h0204;
  localparam logic [15:0] ADDR_TBL_WDATA1 = 16'h0208;
  localparam logic [15:0] ADDR_TBL_CMD = 16'h020C;
  localparam logic [15:0] ADDR_TBL_STATUS = 16'h0210;
  localparam logic [15:0] ADDR_TBL_RDATA0 = 16'h0214;
  localparam logic [15:0] ADDR_TBL_RDATA1 = 16'h0218;

  localparam int unsigned NUM_FI_REGS = 64;
  localparam int unsigned TABLE_TIMEOUT = 64;
  localparam int unsigned COUNTER_WAIT_CYCLES = 3;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic        access;
  logic        setup;
  logic        write_access;
  logic        read_access;
  logic [15:0] word_addr;

  assign access = apb_psel && apb_penable;
  assign setup = apb_psel && !apb_penable;
  assign write_access = access && apb_pwrite;
  assign read_access = access && !apb_pwrite;
  assign word_addr = {apb_paddr[15:2], 2'b00};

  // Unused APB inputs
  logic unused_apb;
  assign unused_apb = ^{apb_pprot, apb_paddr[1:0]};

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  logic                         ctrl_enable_q;
  logic [ CSR_ERR_BITS-1:0]    err_status_q;
  logic [ CSR_ERR_BITS-1:0]    err_enable_q;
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
      unit_reg_reset[7]   = 32'(MCAST_CAP_RESET);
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
      unit_reg_reset[20]      = 32'd44;
      unit_reg_mask[20]       = 32'h0000_3FFF;
      unit_reg_reset[21]      = 32'd2048;
      unit_reg_mask[21]       = 32'h0000_3FFF;
      unit_reg_reset[22]      = 32'd264;
      unit_reg_mask[22]       = 32'h0000_3FFF;
      unit_reg_present[22:18] = '1;
      // CLASS_LIMIT0 to 7 at 0x160
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        unit_reg_reset[24+class_index]   = 32'd2048;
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
      unit_reg_reset[42]    = 32'd768;
      unit_reg_reset[43]    = 32'd640;
      unit_reg_reset[44]    = 32'd1024;
      unit_reg_reset[45]    = 32'd8192;
      unit_reg_mask[45:42]  = {4{32'h0000_FFFF}};
      unit_reg_present[45:42] = '1;
      // STOP_MARGIN, STOP_HYSTERESIS, MCAST_TOTAL_PAUSE, MCAST_TOTAL_RESUME at 0x1B8
      unit_reg_reset[46]    = 32'd64;
      unit_reg_reset[47]    = 32'd32;
      unit_reg_reset[48]    = 32'd1024;
      unit_reg_reset[49]    = 32'd896;
      unit_reg_mask[49:46]  = {4{32'h0000_FFFF}};
      unit_reg_present[49:46] = '1;
    end
  end

  logic                           unit_hit;
  logic [$clog2(NUM_FI_REGS)-1:0] unit_index;

  assign unit_index = word_addr[2+:$clog2(NUM_FI_REGS)];
  assign unit_hit   = (word_addr[15:8] == 8'h01) && (32'(unit_index) < NUM_FI_REGS)
                      && unit_reg_present[unit_index];

  // Multicast room above the total pause threshold, kept a cycle behind the
  // registers, so the segment length check starts from a flop
  localparam int ROOM_WIDTH = 18;
  localparam int SEG_OVERRUN_CELLS = MAX_PACKET_CELLS - 2;
  localparam int PAUSE_FRAMES = 3;
  localparam int LOST_BEAT_FRAMES = 1;
  localparam int PLANE_RESERVE_EXTRA = 2 * SEG_OVERRUN_CELLS +
      (PAUSE_FRAMES + LOST_BEAT_FRAMES) * CELLS_PER_FRAME;
  localparam int COUNT_MARGIN_CELLS = 32;

  logic signed [ROOM_WIDTH-1:0] mcast_room_q;
  logic        [ROOM_WIDTH-1:0] seg_reserve;
  logic                         seg_len_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_room_q <= '0;
    end else if (!IS_PE) begin
      mcast_room_q <= ROOM_WIDTH'(EGRESS_CELLS) - ROOM_WIDTH'(unit_reg_q[21][13:0]) -
          ROOM_WIDTH'(unit_reg_q[48][15:0]);
    end
  end

  // Refuse a segment length whose two longest segments per plane, with the
  // pause delay, a lost control beat and the counting margin, do not fit in
  // that room
  assign seg_reserve = ROOM_WIDTH'(NUM_PLANES) *
      (ROOM_WIDTH'({apb_pwdata[SEG_LEN_WIDTH-1:0], 1'b0}) + ROOM_WIDTH'(PLANE_RESERVE_EXTRA)) +
      ROOM_WIDTH'(COUNT_MARGIN_CELLS);
  assign seg_len_refused = !IS_PE && (mcast_room_q < 0 || seg_reserve > ROOM_WIDTH'(mcast_room_q));

  // Write unit registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_reg_q <= unit_reg_reset;
    end else begin
      for (int index = 0; index < NUM_FI_REGS; index++) begin
        if (write_access && unit_hit && (32'(unit_index) == index) &&
            !(index == 0 && seg_len_refused)) begin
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
      refresh_q        <= 16'd4096;
      tbl_addr_q       <= '0;
      tbl_wdata0_q     <= '0;
      tbl_wdata1_q     <= '0;
    end else begin
      if (write_ctrl) ctrl_enable_q <= apb_pwdata[0];
      if (write_access && (word_addr == ADDR_ERR_ENABLE)) begin
        err_enable_q <= apb_pwdata[CSR_ERR_BITS-1:0];
      end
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

  // Error status, set by events and cleared by writing one. An event in the
  // cycle of the clearing write sets its bit again.
  logic [CSR_ERR_BITS-1:0] err_event;
  logic [CSR_ERR_BITS-1:0] err_set;
  logic [CSR_ERR_BITS-1:0] err_clear;

  always_comb begin
    err_set                 = err_event;
    err_set[CSR_ERR_TABLE] = tbl_refuse;
    err_clear               = write_err_status ? apb_pwdata[CSR_ERR_BITS-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
    end else if (write_err_status || (|err_set)) begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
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
  // Statistics
  // ---------------------------------------------------------------------------
  logic                      stats_hit;
  logic                      stats_wait;
  logic [APB_DATA_WIDTH-1:0] stats_data;
  logic                      stats_setup;
  logic                      stats_done;
  logic [               1:0] wait_count_q;
  logic                      counter_ready;

  assign stats_setup   = setup && !apb_pwrite;
  assign counter_ready = apb_pwrite || !stats_wait || (wait_count_q == 2'(COUNTER_WAIT_CYCLES));
  assign stats_done    = read_access && counter_ready;

  // Count the wait states of a counter read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (read_access && stats_wait) begin
      wait_count_q <= counter_ready ? '0 : wait_count_q + 2'd1;
    end
  end

  ats_csr_stats #(
      .IS_PE(IS_PE),
      .PORTS(PORTS)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_setup      (stats_setup),
      .read_done       (stats_done),
      .read_addr       (apb_paddr),
      .read_hit        (stats_hit),
      .read_wait       (stats_wait),
      .read_data       (stats_data),
      .link_events     (link_events),
      .fi_voq_stat     (fi_voq_stat),
      .fi_host_stat    (fi_host_stat),
      .fi_class_stat   (fi_class_stat),
      .fi_plane_stat   (fi_plane_stat),
      .fi_chip_stat    (fi_chip_stat),
      .fi_errors       (fi_errors),
      .pe_input_events (pe_input_events),
      .pe_output_events(pe_output_events),
      .pe_link_stat    (pe_link_stat),
      .pe_class_stat   (pe_class_stat),
      .pe_errors       (pe_errors),
      .err_event       (err_event),
      .init_done       (csr_init_done)
  );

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
    if (stats_hit) begin
      read_data = stats_data;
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
        ADDR_ERR_STATUS: read_data = 32'(err_status_q);
        ADDR_ERR_ENABLE: read_data = 32'(err_enable_q);
        ADDR_NODE_ID: read_data = IS_PE ? {29'd0, node_id_q[2:0]} : {26'd0, node_id_q};
        ADDR_LINK_ENABLE_LO: read_data = link_enable_lo_q;
        ADDR_LINK_ENABLE_HI: read_data = IS_PE ? link_enable_hi_q : 32'd0;
        ADDR_LINK_CFG: read_data = link_cfg_q;
        ADDR_REFRESH: read_data = {16'd0, refresh_q};
        16'h0040: read_data = link_state_word[0];
        16'h0044: read_data = link_state_word[1];
        16'h0048: read_data = link_state_word[2];
        16'h004C: read_data = link_state_word[3];
        ADDR_TBL_ADDR: read_data = {12'd0, tbl_addr_q};
        ADDR_TBL_WDATA0: read_data = tbl_wdata0_q;
        ADDR_TBL_WDATA1: read_data = tbl_wdata1_q;
        ADDR_TBL_CMD: read_data = '0;
        ADDR_TBL_STATUS: read_data = {30'd0, tbl_error_q, tbl_busy_q};
        ADDR_TBL_RDATA0: read_data = tbl_rdata0_q;
        ADDR_TBL_RDATA1: read_data = tbl_rdata1_q;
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

  assign apb_pready  = !access || counter_ready;
  assign apb_prdata  = stats_done && read_hit ? read_data : '0;
  assign apb_pslverr = access && counter_ready
                       && (apb_pwrite ? (!write_hit || (apb_pstrb != 4'hF)) : !read_hit);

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
