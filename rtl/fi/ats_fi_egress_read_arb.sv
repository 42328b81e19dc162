// Egress buffer read choice

module ats_fi_egress_read_arb
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // One pending cell visit per host port
    input logic          [NUM_HOST_PORTS-1:0] req_valid,
    input egress_visit_t [NUM_HOST_PORTS-1:0] req_visit,

    // Up to two visits chosen a cycle ahead of their start, in different banks
    output logic          [READ_STREAMS-1:0]                 tent_valid_q,
    output logic          [READ_STREAMS-1:0][PORT_WIDTH-1:0] tent_port_q,
    output egress_visit_t [READ_STREAMS-1:0]                 tent_visit_q
);

  logic [    PORT_WIDTH-1:0] pointer_q;
  logic [NUM_HOST_PORTS-1:0] eligible;
  logic                      first_valid;
  logic [    PORT_WIDTH-1:0] first_port;
  logic                      second_valid;
  logic [    PORT_WIDTH-1:0] second_port;

  // A port whose visit is already chosen waits for its outcome
  always_comb begin
    eligible = req_valid;
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      if (tent_valid_q[stream]) eligible[tent_port_q[stream]] = 1'b0;
    end
  end

  // First choice from the rotating pointer, second from after the first, in
  // another bank when both read data
  always_comb begin
    first_valid  = 1'b0;
    first_port   = '0;
    second_valid = 1'b0;
    second_port  = '0;
    for (int step = NUM_HOST_PORTS - 1; step >= 0; step--) begin
      logic [PORT_WIDTH-1:0] port;
      port = pointer_q + PORT_WIDTH'(step);
      if (eligible[port]) begin
        first_valid = 1'b1;
        first_port  = port;
      end
    end
    for (int step = NUM_HOST_PORTS - 1; step >= 1; step--) begin
      logic [PORT_WIDTH-1:0] port;
      port = first_port + PORT_WIDTH'(step);
      if (first_valid && eligible[port] &&
          !(req_visit[port].data && req_visit[first_port].data &&
            req_visit[port].cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH] ==
                req_visit[first_port].cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH])) begin
        second_valid = 1'b1;
        second_port  = port;
      end
    end
  end

  // The pointer moves every cycle, so it has no enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q    <= '0;
      tent_valid_q <= '0;
      tent_port_q  <= '0;
      tent_visit_q <= '0;
    end else begin
      pointer_q <= pointer_q + 1'b1;
      if (first_valid || tent_valid_q != '0) tent_valid_q <= {second_valid, first_valid};
      if (first_valid) begin
        tent_port_q[0]  <= first_port;
        tent_visit_q[0] <= req_visit[first_port];
      end
      if (second_valid) begin
        tent_port_q[1]  <= second_port;
        tent_visit_q[1] <= req_visit[second_port];
      end
    end
  end

endmodule
