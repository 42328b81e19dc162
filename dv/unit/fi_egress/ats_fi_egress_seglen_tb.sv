// Segment length refusal testbench

module ats_fi_egress_seglen_tb;

  import ats_pkg::*;

  localparam int NUM_FI = 4;
  localparam int VOQ_CELLS = 1024;
  localparam int EGRESS_CELLS = 4096;
  localparam int BUILDS = 2;
  localparam int PLANES[BUILDS] = '{4, 8};
  localparam int RANDOM_WRITES = 300;
  localparam logic [15:0] ADDR_SEG_LEN = 16'h100;
  localparam logic [15:0] ADDR_TOTAL_LIMIT = 16'h154;
  localparam logic [15:0] ADDR_MCAST_TOTAL_PAUSE = 16'h1C0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic [BUILDS-1:0]       psel;
  logic                    penable;
  logic                    pwrite;
  logic [15:0]             paddr;
  logic [31:0]             pwdata;
  logic [BUILDS-1:0][31:0] prdata;
  logic [BUILDS-1:0]       pready;
  logic [BUILDS-1:0]       pslverr;
  fi_cfg_t [BUILDS-1:0]    fi_cfg;

  // One CSR block per plane count, on a shared APB bus
  for (genvar build = 0; build < BUILDS; build++) begin : gen_build
    localparam int P = PLANES[build];

    logic                                    irq;
    pe_cfg_t                                 pe_cfg;
    logic                                    ctrl_enable;
    link_cfg_t         [                P-1:0] link_cfg;
    logic                                    req_valid;
    table_req_t                              req;
    logic              [               31:0] wdata_hi;
    logic                                    csr_init_done;

    ats_csr #(
        .IS_PE       (1'b0),
        .NUM_FI      (NUM_FI),
        .NUM_PLANES  (P),
        .NUM_LINKS   (P),
        .VOQ_CELLS   (VOQ_CELLS),
        .PE_CELLS    (64),
        .EGRESS_CELLS(EGRESS_CELLS)
    ) u_csr (
        .clk                (clk),
        .rst_n              (rst_n),
        .apb_psel           (psel[build]),
        .apb_penable        (penable),
        .apb_pwrite         (pwrite),
        .apb_paddr          (paddr),
        .apb_pwdata         (pwdata),
        .apb_pstrb          (4'hF),
        .apb_pprot          (3'd0),
        .apb_prdata         (prdata[build]),
        .apb_pready         (pready[build]),
        .apb_pslverr        (pslverr[build]),
        .irq                (irq),
        .fi_cfg             (fi_cfg[build]),
        .pe_cfg             (pe_cfg),
        .ctrl_enable        (ctrl_enable),
        .link_cfg           (link_cfg),
        .csr_table_req_valid(req_valid),
        .csr_table_req      (req),
        .csr_table_wdata_hi (wdata_hi),
        .csr_table_req_ready(1'b1),
        .table_csr_rsp_valid(1'b0),
        .table_csr_rsp      ('0),
        .table_csr_rdata_hi ('0),
        .init_done          (1'b1),
        .csr_init_done      (csr_init_done),
        .link_state         ('0),
        .link_events        ('0),
        .fi_voq_stat        ('0),
        .fi_host_stat       ('0),
        .fi_class_stat      ('0),
        .fi_plane_stat      ('0),
        .fi_chip_stat       ('0),
        .fi_errors          ('0),
        .pe_input_events    ('0),
        .pe_output_events   ('0),
        .pe_link_stat       ('0),
        .pe_class_stat      ('0),
        .pe_errors          ('0)
    );
  end

  int errors = 0;
  int refused = 0;
  int accepted = 0;
  int seed;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // APB master, one access at a time on the chosen block
  task automatic apb_access(int build, logic write, logic [15:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    psel = '0;
    psel[build] = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    #1;
    while (!pready[build]) begin
      waited++;
      if (waited > 8) begin
        fail($sformatf("no pready at 0x%04h", addr));
        break;
      end
      @(negedge clk);
      #1;
    end
    rdata = prdata[build];
    if (pslverr[build]) fail($sformatf("pslverr at 0x%04h", addr));
    @(negedge clk);
    psel = '0;
    penable = 1'b0;
  endtask

  task automatic apb_write(int build, logic [15:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_access(build, 1'b1, addr, data, unused);
  endtask

  task automatic apb_read(int build, logic [15:0] addr, output logic [31:0] data);
    apb_access(build, 1'b0, addr, '0, data);
  endtask

  // Model of the rule: two longest segments per plane (the length plus 38
  // cells of the packet that crosses it), 16 cells per plane of pause delay
  // and lost control beat, and 32 cells of margin must fit in what unicast and
  // the total pause threshold leave of the buffer
  function automatic bit fits(int planes, int length, int total_limit, int total_pause);
    int room;
    int reserve;
    room = EGRESS_CELLS - total_limit - total_pause;
    reserve = planes * (2 * (length + 38) + 16) + 32;
    return reserve <= room;
  endfunction

  int model_seg_len[BUILDS];
  int model_total_limit[BUILDS];
  int model_total_pause[BUILDS];

  task automatic check_seg_len(int build, string what);
    logic [31:0] data;
    apb_read(build, ADDR_SEG_LEN, data);
    if (int'(data) != model_seg_len[build]) begin
      fail($sformatf("%0d planes, %s: SEG_LEN reads %0d, model %0d", PLANES[build], what,
                     data, model_seg_len[build]));
    end
    if (int'(fi_cfg[build].seg_len_limit) != model_seg_len[build]) begin
      fail($sformatf("%0d planes, %s: segment length %0d to the packer, model %0d",
                     PLANES[build], what, fi_cfg[build].seg_len_limit, model_seg_len[build]));
    end
  endtask

  task automatic write_seg_len(int build, int length);
    apb_write(build, ADDR_SEG_LEN, 32'(length));
    if (fits(PLANES[build], length & 32'h7F, model_total_limit[build], model_total_pause[build]))
    begin
      model_seg_len[build] = length & 32'h7F;
      accepted++;
    end else begin
      refused++;
    end
    check_seg_len(build, $sformatf("write of %0d with TOTAL_LIMIT %0d and MCAST_TOTAL_PAUSE %0d",
                                   length, model_total_limit[build], model_total_pause[build]));
  endtask

  task automatic write_limits(int build, int total_limit, int total_pause);
    apb_write(build, ADDR_TOTAL_LIMIT, 32'(total_limit));
    apb_write(build, ADDR_MCAST_TOTAL_PAUSE, 32'(total_pause));
    model_total_limit[build] = total_limit & 32'h3FFF;
    model_total_pause[build] = total_pause & 32'hFFFF;
  endtask

  initial begin
    int lengths[$] = '{1, 16, 17, 18, 40, 64, 78, 79, 80, 127, 0, 16};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    psel = '0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    $display("segment length test, seed %0d", seed);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    for (int build = 0; build < BUILDS; build++) begin
      logic [31:0] data;
      model_seg_len[build] = 16;
      model_total_limit[build] = 2048;
      model_total_pause[build] = 1024;
      apb_read(build, ADDR_TOTAL_LIMIT, data);
      if (data != 32'd2048) fail($sformatf("TOTAL_LIMIT resets to %0d", data));
      apb_read(build, ADDR_MCAST_TOTAL_PAUSE, data);
      if (data != 32'd1024) fail($sformatf("MCAST_TOTAL_PAUSE resets to %0d", data));
      check_seg_len(build, "reset");

      // The reset values at eight planes admit 16 and no more
      $display("%0d planes: lengths at the reset limits", PLANES[build]);
      foreach (lengths[index]) write_seg_len(build, lengths[index]);
      if (PLANES[build] == 8 && !fits(8, 16, 2048, 1024)) fail("model refuses 16 at reset");
      if (PLANES[build] == 8 && fits(8, 17, 2048, 1024)) fail("model admits 17 at reset");

      // Room given back by a lower total pause threshold, then taken by unicast
      $display("%0d planes: lower total pause threshold", PLANES[build]);
      write_limits(build, 2048, 512);
      foreach (lengths[index]) write_seg_len(build, lengths[index]);
      $display("%0d planes: unicast limit near the buffer size", PLANES[build]);
      write_limits(build, 3500, 512);
      foreach (lengths[index]) write_seg_len(build, lengths[index]);
      write_limits(build, 4095, 4095);
      write_seg_len(build, 1);

      // Random limits and lengths
      $display("%0d planes: %0d random writes", PLANES[build], RANDOM_WRITES);
      for (int index = 0; index < RANDOM_WRITES; index++) begin
        if (index % 10 == 0) begin
          write_limits(build, int'($urandom_range(3000)), int'($urandom_range(3000)));
        end
        write_seg_len(build, int'($urandom_range(255)));
      end
      write_limits(build, 2048, 1024);
      write_seg_len(build, 16);
    end

    $display("%0d writes taken, %0d refused, %0d errors", accepted, refused, errors);
    if (accepted < 20 || refused < 20) fail("too few writes on one side of the rule");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
