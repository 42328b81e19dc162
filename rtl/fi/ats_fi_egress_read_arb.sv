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

  // Find every pair of ports whose data visits fall in one bank
  logic [NUM_HOST_PORTS-1:0][NUM_HOST_PORTS-1:0] same_bank;

  always_comb begin
    for (int port = 0; port < NUM_HOST_PORTS; port++) begin
      for (int other = 0; other < NUM_HOST_PORTS; other++) begin
        same_bank[port][other] = req_visit[port].data && req_visit[other].data &&
            req_visit[port].cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH] ==
                req_visit[other].cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH];
      end
    end
  end

  // First choice from the rotating pointer
  always_comb begin
    first_valid = 1'b0;
    first_port  = '0;
    for (int step = NUM_HOST_PORTS - 1; step >= 0; step--) begin
      logic [PORT_WIDTH-1:0] port;
      port = pointer_q + PORT_WIDTH'(step);
      if (eligible[port]) begin
        first_valid = 1'b1;
        first_port  = port;
      end
    end
  end

  // Second choice from after the first, in another bank when both read data.
  // It is found for every possible first port at once and then selected, so
  // the bank compare does not wait for the first choice.
  logic [NUM_HOST_PORTS-1:0]                 after_valid;
  logic [NUM_HOST_PORTS-1:0][PORT_WIDTH-1:0] after_port;

  always_comb begin
    for (int first = 0; first < NUM_HOST_PORTS; first++) begin
      after_valid[first] = 1'b0;
      after_port[first]  = '0;
      for (int step = NUM_HOST_PORTS - 1; step >= 1; step--) begin
        logic [PORT_WIDTH-1:0] port;
        port = PORT_WIDTH'(first) + PORT_WIDTH'(step);
        if (eligible[port] && !same_bank[first][port]) begin
          after_valid[first] = 1'b1;
          after_port[first]  = port;
        end
      end
    end
  end

  assign second_valid = first_valid && after_valid[first_port];
  assign second_port  = after_port[first_port];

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
