// PE unicast route table

module ats_pe_route_table
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // indirect access
    input  logic                    table_req_valid,
    input  table_req_t              table_req,
    output logic                    table_req_ready,
    output logic                    table_rsp_valid,
    output table_rsp_t              table_rsp,
    // lookups
    output pe_route_t  [MAX_FI-1:0] route_table
);

  localparam int INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;

  // One entry per destination FI, and a plane has one FI per link
  pe_route_t [NUM_LINKS-1:0] entry_q;
  logic rsp_valid_q;
  table_rsp_t rsp_q;

  logic hit;
  logic [INDEX_WIDTH-1:0] index;
  pe_route_t wentry;

  assign table_req_ready = 1'b1;

  // Only the route table lives here; other tables and indices read as zero
  assign hit = (table_req.table_id == TABLE_ROUTE) && (table_req.index < 16'(NUM_LINKS));
  assign index = table_req.index[INDEX_WIDTH-1:0];
  assign wentry = '{
          valid: table_req.wdata[PE_ROUTE_VALID_BIT],
          out_link: table_req.wdata[LINK_ID_WIDTH-1:0]
      };

  // Entries, FI d on link d after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int fi = 0; fi < NUM_LINKS; fi++)
      entry_q[fi] <= '{valid: 1'b1, out_link: LINK_ID_WIDTH'(fi)};
    end else begin
      if (table_req_valid && table_req.write && hit) entry_q[index] <= wentry;
    end
  end

  // Response one cycle after the request, showing the entry as it now stands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (table_req_valid || rsp_valid_q) rsp_valid_q <= table_req_valid;
      if (table_req_valid) begin
        rsp_q.rdata <= '0;
        if (hit) begin
          pe_route_t shown;
          shown = table_req.write ? wentry : entry_q[index];
          rsp_q.rdata[PE_ROUTE_VALID_BIT] <= shown.valid;
          rsp_q.rdata[LINK_ID_WIDTH-1:0]  <= shown.out_link;
        end
      end
    end
  end

  assign table_rsp_valid = rsp_valid_q;
  assign table_rsp = rsp_q;
  // FIs beyond the last link have no route
  always_comb begin
    route_table = '0;
    route_table[NUM_LINKS-1:0] = entry_q;
  end

endmodule
