// PE output scheduler

module ats_pe_out_sched
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Only the slot flag and phase are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                                frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] cfg_out_weight,
    // queue state per output link
    input  logic     [           NUM_LINKS-1:0][ NUM_CLASSES-1:0] buffer_sched_uc_ready,
    input  logic     [           NUM_LINKS-1:0][ NUM_CLASSES-1:0] buffer_sched_mc_ready,
    input  logic     [           NUM_LINKS-1:0][ NUM_CLASSES-1:0] buffer_sched_mc_seg_end,
    // multicast pause received on each output link
    input  logic     [           NUM_LINKS-1:0][ NUM_CLASSES-1:0] link_sched_paused,
    // picks
    output logic     [           NUM_LINKS-1:0]                   sched_buffer_pick_valid,
    output pe_pick_t [           NUM_LINKS-1:0]                   sched_buffer_pick,
    input  logic     [           NUM_LINKS-1:0]                   buffer_sched_pick_ready
);

  localparam int PHASES = 8;
  localparam int PHASE_WIDTH = $clog2(PHASES);
  localparam int WEIGHTED_INDEX_WIDTH = $clog2(NUM_WEIGHTED_CLASSES);
  localparam logic [1:0] MAX_TOKENS = 2'd2;

  for (genvar out = 0; out < NUM_LINKS; out++) begin : gen_output
    localparam logic [PHASE_WIDTH-1:0] PHASE = PHASE_WIDTH'(out % PHASES);

    logic phase_slot;
    logic [1:0] tokens_q;
    logic [2:0] tokens_sum;
    logic [1:0] tokens_added;
    logic seg_active_q;
    logic [NUM_CLASSES-1:0] seg_member_q;
    logic [NUM_CLASSES-1:0] last_mc_q;

    logic [NUM_CLASSES-1:0] uc_eligible;
    logic [NUM_CLASSES-1:0] mc_eligible;
    logic [NUM_CLASSES-1:0] class_eligible;
    logic allowed;
    logic take;
    logic strict_pick;
    logic [CLASS_WIDTH-1:0] pick_class;
    logic pick_mc;

    // The one-hot grant is not needed beside the index
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NUM_WEIGHTED_CLASSES-1:0] wrr_gnt;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WEIGHTED_INDEX_WIDTH-1:0] wrr_index;
    logic wrr_valid;

    // One pick per eight data slots, counted from this output's phase slot.
    // One unused pick can be saved, so the output's two prefetch cells can
    // run one cell ahead of its link.
    assign phase_slot = frame.data_slot && (frame.data_slot_index[PHASE_WIDTH-1:0] == PHASE);
    assign tokens_sum = {1'b0, tokens_q} + 3'(phase_slot);
    assign tokens_added = (tokens_sum > 3'(MAX_TOKENS)) ? MAX_TOKENS : tokens_sum[1:0];
    assign allowed = (tokens_added != '0);

    // Multicast waits for a segment boundary: while a segment is open only
    // its own class may send multicast, and pause is looked at only between
    // segments. The open segment's class is kept one-hot to keep a compare
    // off the pick.
    always_comb begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        uc_eligible[class_index] = buffer_sched_uc_ready[out][class_index];
        if (seg_active_q) begin
          mc_eligible[class_index] = buffer_sched_mc_ready[out][class_index] &&
              seg_member_q[class_index];
        end else begin
          mc_eligible[class_index] = buffer_sched_mc_ready[out][class_index] &&
              !link_sched_paused[out][class_index];
        end
      end
    end

    assign class_eligible = uc_eligible | mc_eligible;

    // Weighted classes
    ats_arb_wrr #(
        .N           (NUM_WEIGHTED_CLASSES),
        .WEIGHT_WIDTH(WEIGHT_WIDTH)
    ) u_wrr (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (class_eligible[NUM_WEIGHTED_CLASSES-1:0]),
        .weight   (cfg_out_weight),
        .advance  (take && !strict_pick),
        .gnt      (wrr_gnt),
        .gnt_index(wrr_index),
        .gnt_valid(wrr_valid)
    );

    // Strict classes first, the highest class number wins
    always_comb begin
      strict_pick = 1'b0;
      pick_class  = CLASS_WIDTH'(wrr_index);
      for (int class_index = FIRST_STRICT_CLASS; class_index < NUM_CLASSES; class_index++) begin
        if (class_eligible[class_index]) begin
          strict_pick = 1'b1;
          pick_class  = CLASS_WIDTH'(class_index);
        end
      end
    end

    // Unicast and multicast take turns within a class
    assign pick_mc = mc_eligible[pick_class] &&
        (!uc_eligible[pick_class] || !last_mc_q[pick_class]);

    assign sched_buffer_pick_valid[out] = allowed && (strict_pick || wrr_valid);
    assign sched_buffer_pick[out].mcast = pick_mc;
    assign sched_buffer_pick[out].traffic_class = pick_class;
    assign take = sched_buffer_pick_valid[out] && buffer_sched_pick_ready[out];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tokens_q <= '0;
        seg_active_q <= 1'b0;
        seg_member_q <= '0;
        last_mc_q <= '0;
      end else begin
        if (take || phase_slot) tokens_q <= tokens_added - 2'(take);
        if (take && pick_mc) begin
          seg_active_q <= !buffer_sched_mc_seg_end[out][pick_class];
          seg_member_q <= NUM_CLASSES'(1) << pick_class;
        end
        if (take && (uc_eligible[pick_class] && mc_eligible[pick_class])) begin
          last_mc_q[pick_class] <= pick_mc;
        end
      end
    end
  end

endmodule
