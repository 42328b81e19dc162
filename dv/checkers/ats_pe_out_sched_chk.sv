// PE output scheduler checker

module ats_pe_out_sched_chk
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4
) (
    input logic                                      clk,
    // The shadow registers reset with the unit, and the assertions sample the same reset
    /* verilator lint_off SYNCASYNCNET */
    input logic                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the slot flag and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_t                                    frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_ready,
    input logic     [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_ready,
    input logic     [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_seg_end,
    input logic     [NUM_LINKS-1:0][NUM_CLASSES-1:0] paused,
    input logic     [NUM_LINKS-1:0]                  pick_valid,
    input pe_pick_t [NUM_LINKS-1:0]                  pick,
    input logic     [NUM_LINKS-1:0]                  pick_ready
);

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    logic phase_slot;
    logic take;
    int credit_q;
    int credit_now;
    logic seg_open_q;
    logic [CLASS_WIDTH-1:0] seg_class_q;

    assign phase_slot = frame.data_slot && int'(frame.data_slot_index) % 8 == out % 8;
    assign take = pick_valid[out] && pick_ready[out];

    // A phase slot earns one pick, and at most two can be held
    always_comb begin
      credit_now = credit_q + (phase_slot ? 1 : 0);
      if (credit_now > 2) credit_now = 2;
    end

    // Independent record of picks and open multicast segments
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= 0;
        seg_open_q <= 1'b0;
        seg_class_q <= '0;
      end else begin
        credit_q <= credit_now - (take ? 1 : 0);
        if (take && pick[out].mcast) begin
          seg_open_q  <= !mc_seg_end[out][pick[out].traffic_class];
          seg_class_q <= pick[out].traffic_class;
        end
      end
    end

    // One pick per eight data slots, with one saved pick at most
    a_pacing :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> credit_now > 0)
    else $error("pe_out_sched: output %0d picked beyond its pace", out);

    // Only a queue with cells
    a_pick_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid[out] |-> (pick[out].mcast ? mc_ready[out][pick[out].traffic_class] :
                                              uc_ready[out][pick[out].traffic_class]))
    else $error("pe_out_sched: output %0d picked an empty queue", out);

    // Strict classes go first
    a_strict_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid[out] && pick[out].traffic_class < 3'(FIRST_STRICT_CLASS) |->
            uc_ready[out][NUM_CLASSES-1:FIRST_STRICT_CLASS] == '0)
    else $error("pe_out_sched: output %0d passed over a strict class", out);

    a_class_7_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid[out] && pick[out].traffic_class == 3'd6 |-> !uc_ready[out][7])
    else $error("pe_out_sched: output %0d took class 6 before class 7", out);

    // Multicast: pause only between segments, and one segment at a time
    a_pause_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && pick[out].mcast && !seg_open_q |-> !paused[out][pick[out].traffic_class])
    else $error("pe_out_sched: output %0d started a paused multicast segment", out);

    a_segment_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && pick[out].mcast && seg_open_q |-> pick[out].traffic_class == seg_class_q)
    else $error("pe_out_sched: output %0d interleaved multicast segments", out);
  end

endmodule
