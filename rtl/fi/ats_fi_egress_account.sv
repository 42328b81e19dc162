// Egress occupancy, pause and credit ends

module ats_fi_egress_account
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int EGRESS_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic [  CELL_COUNT_WIDTH-1:0] pause_threshold,
    input logic [  CELL_COUNT_WIDTH-1:0] resume_threshold,
    input logic [  CELL_COUNT_WIDTH-1:0] total_pause_threshold,
    input logic [  CELL_COUNT_WIDTH-1:0] total_resume_threshold,
    input logic [CREDIT_COUNT_WIDTH-1:0] total_limit,

    // Cells written and freed
    input logic                           written_valid_in,
    input logic                           written_mcast_in,
    input logic         [CLASS_WIDTH-1:0] written_class_in,
    input logic         [ READ_STREAMS:0] free_valid_in,
    input egress_free_t [ READ_STREAMS:0] free_cell_in,

    // Multicast cells of open packets
    input logic                   mcast_open_add_in,
    input logic [CLASS_WIDTH-1:0] mcast_open_add_class_in,
    input logic [            5:0] mcast_open_sub_in,
    input logic [CLASS_WIDTH-1:0] mcast_open_sub_class_in,

    // Credit ends from the write and from declared losses
    input  logic        write_end_valid_in,
    input  credit_end_t write_end_in,
    input  logic        loss_valid,
    output logic        loss_ready,
    input  credit_end_t loss,

    output logic                                                credit_end_valid,
    output credit_end_t                                         credit_end,
    output logic        [NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] unicast_held,
    output logic                                                mcast_full,
    output logic        [NUM_CLASSES-1:0]                       paused
);

  logic                                              written_valid;
  logic                                              written_mcast;
  logic [     CLASS_WIDTH-1:0]                       written_class;
  logic [      READ_STREAMS:0]                       free_valid;
  egress_free_t [READ_STREAMS:0]                     free_cell;
  logic                                              mcast_open_add;
  logic [     CLASS_WIDTH-1:0]                       mcast_open_add_class;
  logic [                 5:0]                       mcast_open_sub;
  logic [     CLASS_WIDTH-1:0]                       mcast_open_sub_class;
  logic                                              write_end_valid;
  credit_end_t                                       write_end;
  logic [     NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] unicast_q;
  logic [CELL_COUNT_WIDTH-1:0]                       mcast_held_q;
  logic [     NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_held_q;
  logic [     NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_open_q;
  logic [     NUM_CLASSES-1:0][CELL_COUNT_WIDTH-1:0] class_complete;
  logic [CELL_COUNT_WIDTH-1:0]                       mcast_cap;
  logic [     NUM_CLASSES-1:0]                       paused_q;
  logic                                              total_paused_q;

  // Events are registered before they are counted. A write's credit end is
  // delayed with it, so a cell is never between the credit count and the
  // held count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid        <= 1'b0;
      written_mcast        <= 1'b0;
      written_class        <= '0;
      free_valid           <= '0;
      free_cell            <= '0;
      mcast_open_add       <= 1'b0;
      mcast_open_add_class <= '0;
      mcast_open_sub       <= '0;
      mcast_open_sub_class <= '0;
      write_end_valid      <= 1'b0;
      write_end            <= '0;
    end else begin
      if (written_valid_in || written_valid) begin
        written_valid <= written_valid_in;
        written_mcast <= written_mcast_in;
        written_class <= written_class_in;
      end
      if (free_valid_in != '0 || free_valid != '0) begin
        free_valid <= free_valid_in;
        free_cell  <= free_cell_in;
      end
      if (mcast_open_add_in || mcast_open_sub_in != '0 || mcast_open_add || mcast_open_sub != '0)
      begin
        mcast_open_add       <= mcast_open_add_in;
        mcast_open_add_class <= mcast_open_add_class_in;
        mcast_open_sub       <= mcast_open_sub_in;
        mcast_open_sub_class <= mcast_open_sub_class_in;
      end
      if (write_end_valid_in || write_end_valid) begin
        write_end_valid <= write_end_valid_in;
        write_end       <= write_end_in;
      end
    end
  end

  // Unicast cells held per class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unicast_q <= '0;
    end else begin
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        logic [CELL_COUNT_WIDTH-1:0] count;
        count = unicast_q[traffic_class];
        if (written_valid && !written_mcast && written_class == CLASS_WIDTH'(traffic_class)) begin
          count = count + 1'b1;
        end
        for (int index = 0; index <= READ_STREAMS; index++) begin
          if (free_valid[index] && !free_cell[index].mcast &&
              free_cell[index].traffic_class == CLASS_WIDTH'(traffic_class)) begin
            count = count - 1'b1;
          end
        end
        if (count != unicast_q[traffic_class]) unicast_q[traffic_class] <= count;
      end
    end
  end

  // Multicast cells held, in all and per class, and those of packets not yet
  // complete per class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_held_q <= '0;
      class_held_q <= '0;
      class_open_q <= '0;
    end else begin
      logic [CELL_COUNT_WIDTH-1:0] held;
      held = mcast_held_q;
      if (written_valid && written_mcast) held = held + 1'b1;
      for (int index = 0; index <= READ_STREAMS; index++) begin
        if (free_valid[index] && free_cell[index].mcast) held = held - 1'b1;
      end
      if (held != mcast_held_q) mcast_held_q <= held;
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        logic [CELL_COUNT_WIDTH-1:0] count;
        logic [CELL_COUNT_WIDTH-1:0] open;
        count = class_held_q[traffic_class];
        if (written_valid && written_mcast && written_class == CLASS_WIDTH'(traffic_class)) begin
          count = count + 1'b1;
        end
        for (int index = 0; index <= READ_STREAMS; index++) begin
          if (free_valid[index] && free_cell[index].mcast &&
              free_cell[index].traffic_class == CLASS_WIDTH'(traffic_class)) begin
            count = count - 1'b1;
          end
        end
        if (count != class_held_q[traffic_class]) class_held_q[traffic_class] <= count;
        open = class_open_q[traffic_class];
        if (mcast_open_add && mcast_open_add_class == CLASS_WIDTH'(traffic_class)) begin
          open = open + 1'b1;
        end
        if (mcast_open_sub_class == CLASS_WIDTH'(traffic_class)) begin
          open = open - CELL_COUNT_WIDTH'(mcast_open_sub);
        end
        if (open != class_open_q[traffic_class]) class_open_q[traffic_class] <= open;
      end
    end
  end

  // Multicast may hold what the unicast limit leaves of the buffer
  assign mcast_cap = (CELL_COUNT_WIDTH'(total_limit) >= CELL_COUNT_WIDTH'(EGRESS_CELLS)) ? '0 :
      CELL_COUNT_WIDTH'(EGRESS_CELLS) - CELL_COUNT_WIDTH'(total_limit);
  // The full flag is registered, so a write decides on the count of the
  // cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_full <= 1'b0;
    end else begin
      if (mcast_full != (mcast_held_q >= mcast_cap)) mcast_full <= mcast_held_q >= mcast_cap;
    end
  end

  // Pause a multicast class above the threshold of its cells of complete
  // packets, resume it below the lower one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused_q <= '0;
    end else begin
      for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
        if (!paused_q[traffic_class] && class_complete[traffic_class] > pause_threshold) begin
          paused_q[traffic_class] <= 1'b1;
        end else if (paused_q[traffic_class] && class_complete[traffic_class] < resume_threshold) begin
          paused_q[traffic_class] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int traffic_class = 0; traffic_class < NUM_CLASSES; traffic_class++) begin
      class_complete[traffic_class] =
          (class_held_q[traffic_class] >= class_open_q[traffic_class]) ?
          class_held_q[traffic_class] - class_open_q[traffic_class] : '0;
    end
  end

  // Pause every multicast class above the total threshold, which counts the
  // cells of open segments too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_paused_q <= 1'b0;
    end else begin
      if (!total_paused_q && mcast_held_q > total_pause_threshold) total_paused_q <= 1'b1;
      else if (total_paused_q && mcast_held_q < total_resume_threshold) total_paused_q <= 1'b0;
    end
  end

  assign paused = paused_q | {NUM_CLASSES{total_paused_q}};
  assign unicast_held = unicast_q;

  // Credit ends: a loss waits for a cycle without a write
  assign loss_ready = !write_end_valid;
  assign credit_end_valid = write_end_valid || loss_valid;
  assign credit_end = write_end_valid ? write_end : loss;

endmodule
