// FI credit loop latency probe

module ats_fabric_latency_probe
  import ats_pkg::*;
#(
    parameter int NUM_PLANES = 8
) (
    input logic                                   clk,
    input logic                                   core_rst_n,
    input fi_cfg_t                                cfg,
    input pcs_beat_t   [NUM_PLANES-1:0]           pcs_fi_rx,
    input pcs_beat_t   [NUM_PLANES-1:0]           fi_pcs_tx,
    input logic        [NUM_PLANES-1:0]           link_rx_entry_valid,
    input ctrl_entry_t [NUM_PLANES-1:0]           link_rx_entry,
    input logic                                   hub_credit_entry_valid,
    input ctrl_entry_t                            hub_credit_entry,
    input logic                                   credit_hub_entry_valid,
    input ctrl_entry_t                            credit_hub_entry,
    input logic                                   hub_credit_entry_ready,
    input logic        [NUM_PLANES-1:0]           hub_link_entry_valid,
    input ctrl_entry_t [NUM_PLANES-1:0]           hub_link_entry,
    input logic                                   hub_sched_entry_valid,
    input ctrl_entry_t                            hub_sched_entry,
    input logic                                   sched_hub_entry_valid,
    input ctrl_entry_t                            sched_hub_entry,
    input logic                                   hub_sched_entry_ready,
    input logic        [NUM_PLANES-1:0]           link_rx_beat_valid,
    input cell_beat_t  [NUM_PLANES-1:0]           link_rx_beat,
    input logic                                   egress_credit_end_valid,
    input credit_end_t                            egress_credit_end
);

  longint cycle;
  logic on;
  // Release of a credit end into the room registers, and the cycle after,
  // when the pool room shows it
  logic [1:0] release_seen;
  logic [1:0][$bits(credit_end_t)-1:0] release_flow;

  initial on = $test$plusargs("latency_probe");

  always_ff @(posedge clk) cycle <= (cycle === 'x) ? 0 : cycle + 1;

  function automatic string entry_text(ctrl_entry_t entry);
    addr_entry_t body;
    body = addr_entry_t'(entry.body);
    return $sformatf("type=%0d dst=%0d src=%0d class=%0d payload=%0h", entry.entry_type,
                     body.dst_fi, body.src_fi, body.traffic_class, body.payload);
  endfunction

  // Log each event with its cycle
  always_ff @(posedge clk) begin
    if (on && core_rst_n) begin
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        if (pcs_fi_rx[plane].valid && pcs_fi_rx[plane].control) begin
          for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
            ctrl_entry_t entry;
            entry = ctrl_entry_t'(pcs_fi_rx[plane].data[j*ENTRY_WIDTH+:ENTRY_WIDTH]);
            if (entry.entry_type inside {ENTRY_REQUEST, ENTRY_GRANT, ENTRY_STATUS})
              $display("LAT fi=%0d t=%0d ev=wire_in plane=%0d %s", cfg.node_id, cycle, plane,
                       entry_text(entry));
          end
        end
        if (fi_pcs_tx[plane].valid && fi_pcs_tx[plane].control) begin
          for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
            ctrl_entry_t entry;
            entry = ctrl_entry_t'(fi_pcs_tx[plane].data[j*ENTRY_WIDTH+:ENTRY_WIDTH]);
            if (entry.entry_type inside {ENTRY_REQUEST, ENTRY_GRANT})
              $display("LAT fi=%0d t=%0d ev=wire_out plane=%0d %s", cfg.node_id, cycle, plane,
                       entry_text(entry));
          end
        end
        if (pcs_fi_rx[plane].valid && !pcs_fi_rx[plane].control && pcs_fi_rx[plane].sop) begin
          cell_header_t header;
          header = cell_header_t'(pcs_fi_rx[plane].data[$bits(cell_header_t)-1:0]);
          if (header.cell_type == CELL_UNICAST)
            $display("LAT fi=%0d t=%0d ev=cell_in plane=%0d src=%0d class=%0d seq=%0d",
                     cfg.node_id, cycle, plane, header.src_fi, header.traffic_class, header.seq);
        end
        if (link_rx_entry_valid[plane])
          $display("LAT fi=%0d t=%0d ev=link_rx plane=%0d %s", cfg.node_id, cycle, plane,
                   entry_text(link_rx_entry[plane]));
        if (hub_link_entry_valid[plane])
          $display("LAT fi=%0d t=%0d ev=hub_tx plane=%0d %s", cfg.node_id, cycle, plane,
                   entry_text(hub_link_entry[plane]));
      end
      if (hub_credit_entry_valid)
        $display("LAT fi=%0d t=%0d ev=hub_credit %s", cfg.node_id, cycle,
                 entry_text(hub_credit_entry));
      if (credit_hub_entry_valid && hub_credit_entry_ready)
        $display("LAT fi=%0d t=%0d ev=credit_out %s", cfg.node_id, cycle,
                 entry_text(credit_hub_entry));
      if (sched_hub_entry_valid && hub_sched_entry_ready)
        $display("LAT fi=%0d t=%0d ev=sched_out %s", cfg.node_id, cycle,
                 entry_text(sched_hub_entry));
      if (hub_sched_entry_valid)
        $display("LAT fi=%0d t=%0d ev=hub_sched %s", cfg.node_id, cycle,
                 entry_text(hub_sched_entry));
      if (egress_credit_end_valid)
        $display("LAT fi=%0d t=%0d ev=credit_end src=%0d class=%0d", cfg.node_id, cycle,
                 egress_credit_end.src_fi, egress_credit_end.traffic_class);
      if (release_seen[1])
        $display("LAT fi=%0d t=%0d ev=pool src=%0d class=%0d", cfg.node_id, cycle,
                 release_flow[1][$bits(credit_end_t)-1:CLASS_WIDTH],
                 release_flow[1][CLASS_WIDTH-1:0]);
    end
  end

  // Follow a release to the pool room register
  always_ff @(posedge clk) begin
    release_seen[0] <= u_credit_sched.u_end.release_valid;
    release_flow[0] <= $bits(credit_end_t)'(u_credit_sched.u_end.release_flow);
    release_seen[1] <= release_seen[0];
    release_flow[1] <= release_flow[0];
  end

endmodule

bind ats_fi_top ats_fabric_latency_probe #(.NUM_PLANES(NUM_PLANES)) u_latency_probe (.*);
