// PE buffer write lanes

module ats_pe_buffer_write
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int LANES = 1,
    parameter int CELL_GROUPS = 4,
    parameter int GROUP_INDEX_WIDTH = 2,
    parameter int ROW_WIDTH = 6,
    parameter int PTR_WIDTH = GROUP_INDEX_WIDTH + ROW_WIDTH,
    parameter int OPENS_WIDTH = 4,
    parameter int PHASE_WIDTH = 3,
    parameter int OUTPUT_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [PHASE_WIDTH-1:0] phase_now,
    // cell starts, beats and verdicts, per input link
    input logic [NUM_LINKS-1:0] ingress_buffer_start_valid,
    input pe_cell_desc_t [NUM_LINKS-1:0] ingress_buffer_start,
    input logic [NUM_LINKS-1:0][BEAT_WIDTH-1:0] ingress_buffer_beat,
    input logic [NUM_LINKS-1:0] ingress_buffer_good,
    output logic [NUM_LINKS-1:0] buffer_ingress_full_drop,
    output logic [NUM_LINKS-1:0] buffer_ingress_mcast_room,
    input logic [NUM_LINKS-1:0] ingress_buffer_mcast_open,
    // rows for the lanes' writes
    output logic [LANES-1:0] lane_write,
    output pe_cell_desc_t [LANES-1:0] lane_desc,
    input logic [LANES-1:0] lane_grant,
    input logic [LANES-1:0][GROUP_INDEX_WIDTH-1:0] lane_group,
    input logic [LANES-1:0][ROW_WIDTH-1:0] lane_row,
    input logic [LANES-1:0] lane_drop,
    // beat of every lane at every slice
    output logic [BEATS_PER_CELL-1:0][LANES-1:0][BEAT_WIDTH-1:0] lane_beat,
    // writes in flight, for the bound checker
    output logic [LANES-1:0][BEATS_PER_CELL-1:0] write_valid,
    // finished writes: unicast links, releases of bad cells and segments
    output logic [LANES-1:0] commit_link,
    output pe_cell_desc_t [LANES-1:0] commit_desc,
    output logic [LANES-1:0][PTR_WIDTH-1:0] commit_ptr,
    output logic [CELL_GROUPS-1:0] release_valid,
    output logic [CELL_GROUPS-1:0][ROW_WIDTH-1:0] release_row,
    output logic [LANES-1:0] mc_release,
    output logic [LANES-1:0] commit_open,
    output logic [LANES-1:0][GROUP_WIDTH-1:0] commit_group,
    output logic [LANES-1:0] commit_close,
    output logic [LANES-1:0] commit_whole,
    output pe_mcast_seg_t [LANES-1:0] commit_seg,
    output logic [LANES-1:0][OUTPUT_INDEX_WIDTH-1:0] lane_input_q,
    // segment room and admissions per lane
    input logic [LANES-1:0] repl_lane_room,
    output logic [LANES-1:0][OPENS_WIDTH-1:0] lane_opens,
    // next pointer writes: unicast links from the queues, or segment appends
    input logic [LANES-1:0] queue_link_valid,
    input logic [LANES-1:0][PTR_WIDTH-1:0] queue_link_ptr,
    input logic [LANES-1:0][PTR_WIDTH-1:0] queue_link_next,
    output logic [LANES-1:0] link_valid,
    output logic [LANES-1:0][PTR_WIDTH-1:0] link_ptr,
    output logic [LANES-1:0][PTR_WIDTH-1:0] link_next
);

  localparam int PHASES = 1 << PHASE_WIDTH;

  // Lanes: in a data slot of phase p, lane j carries input p + 8j
  logic [LANES-1:0] lane_req;
  logic [LANES-1:0] lane_close;
  logic [LANES-1:0] lane_mcast;
  pe_cell_desc_t [LANES-1:0] lane_entry_desc;
  logic [LANES-1:0] lane_enter;
  logic [LANES-1:0][PTR_WIDTH-1:0] lane_ptr;

  // Phase of the start of the write at each slice
  logic [PHASE_WIDTH-1:0] beat_phase_q[BEATS_PER_CELL];

  // Writes in flight, linked or released once their last beat is in
  logic [LANES-1:0][BEATS_PER_CELL-1:0] write_valid_q;
  pe_cell_desc_t write_desc_q[LANES][BEATS_PER_CELL];
  logic [LANES-1:0][BEATS_PER_CELL-1:0] write_cut_q;
  logic [PTR_WIDTH-1:0] write_ptr_q[LANES][BEATS_PER_CELL];
  logic [LANES-1:0] lane_good;

  // Open segment of every input, and of the input each lane commits next
  logic [PTR_WIDTH-1:0] chain_head_q[NUM_LINKS];
  logic [PTR_WIDTH-1:0] chain_tail_q[NUM_LINKS];
  logic [SEG_LEN_WIDTH-1:0] chain_count_q[NUM_LINKS];
  logic [LANES-1:0][SEG_LEN_WIDTH-1:0] chain_before;
  logic [PTR_WIDTH-1:0] sel_head_q[LANES];
  logic [PTR_WIDTH-1:0] sel_tail_q[LANES];
  logic [SEG_LEN_WIDTH-1:0] sel_count_q[LANES];
  logic [LANES-1:0] chain_append;
  logic [LANES-1:0][PTR_WIDTH-1:0] chain_head_after;
  logic [LANES-1:0][SEG_LEN_WIDTH-1:0] chain_count_after;
  logic [LANES-1:0] chain_link;
  logic [LANES-1:0][PTR_WIDTH-1:0] chain_link_ptr;

  // Gather the inputs that start in this slot. An input starts only in its
  // own phase slot, so the lane takes the OR of its inputs and the frame
  // stays off this path.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_req[lane]  = 1'b0;
      lane_desc[lane] = '0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS && ingress_buffer_start_valid[phase+PHASES*lane]) begin
          lane_req[lane]  = 1'b1;
          lane_desc[lane] = lane_desc[lane] | ingress_buffer_start[phase+PHASES*lane];
        end
      end
    end
  end

  // A close marker takes no row. A multicast cell that finds no row goes
  // down the write pipeline as a close marker, so that its segment still
  // closes.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_close[lane] = lane_req[lane] && lane_desc[lane].close_only;
      lane_write[lane] = lane_req[lane] && !lane_desc[lane].close_only;
      lane_mcast[lane] = lane_desc[lane].mcast;
      lane_entry_desc[lane] = lane_desc[lane];
      if (lane_drop[lane]) lane_entry_desc[lane].close_only = 1'b1;
    end
  end

  assign lane_enter = lane_grant | lane_close | (lane_drop & lane_mcast);

  // Hand drops back to their inputs, and count the segments each lane admits
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_opens[lane] = '0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS) begin
          buffer_ingress_full_drop[phase+PHASES*lane] = ingress_buffer_start_valid[phase+PHASES*lane]
              && lane_drop[lane];
          buffer_ingress_mcast_room[phase+PHASES*lane] = repl_lane_room[lane];
          lane_opens[lane] = lane_opens[lane] +
              OPENS_WIDTH'(ingress_buffer_mcast_open[phase+PHASES*lane]);
        end
      end
      lane_ptr[lane] = {lane_group[lane], lane_row[lane]};
    end
  end

  // Track the phase behind each slice so the beats can be steered. The
  // phase moves every cycle, so the shift has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int beat = 0; beat < BEATS_PER_CELL; beat++) beat_phase_q[beat] <= '0;
    end else begin
      beat_phase_q[0] <= phase_now;
      for (int beat = 1; beat < BEATS_PER_CELL; beat++) beat_phase_q[beat] <= beat_phase_q[beat-1];
    end
  end

  // Beat of every lane at every slice
  always_comb begin
    for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_beat[beat][lane] = '0;
        for (int phase = 0; phase < PHASES; phase++) begin
          if (phase + PHASES * lane < NUM_LINKS && int'(beat_phase_q[beat]) == phase) begin
            lane_beat[beat][lane] = ingress_buffer_beat[phase+PHASES*lane];
          end
        end
      end
    end
  end

  // Write pipeline; the verdict of a cell comes with its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
      write_cut_q   <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
          write_desc_q[lane][beat] <= '0;
          write_ptr_q[lane][beat]  <= '0;
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_enter[lane] || write_valid_q[lane] != '0) begin
          write_valid_q[lane] <= {write_valid_q[lane][BEATS_PER_CELL-2:0], lane_enter[lane]};
        end
        if (lane_enter[lane]) begin
          write_desc_q[lane][0] <= lane_entry_desc[lane];
          write_cut_q[lane][0]  <= lane_close[lane];
          write_ptr_q[lane][0]  <= lane_ptr[lane];
        end
        for (int beat = 1; beat < BEATS_PER_CELL; beat++) begin
          if (write_valid_q[lane][beat-1]) begin
            write_desc_q[lane][beat] <= write_desc_q[lane][beat-1];
            write_cut_q[lane][beat]  <= write_cut_q[lane][beat-1];
            write_ptr_q[lane][beat]  <= write_ptr_q[lane][beat-1];
          end
        end
      end
    end
  end

  // Link a good unicast cell into its queue, append a good multicast cell
  // to its input's segment, and release the row of a bad cell. A close
  // marker or the last cell of a segment hands the segment to replication.
  always_comb begin
    release_valid = '0;
    mc_release = '0;
    for (int group = 0; group < CELL_GROUPS; group++) release_row[group] = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [PTR_WIDTH-1:0] ptr;
      logic valid;
      logic row;
      pe_cell_desc_t desc;
      valid = write_valid_q[lane][BEATS_PER_CELL-1];
      desc = write_desc_q[lane][BEATS_PER_CELL-1];
      row = valid && !desc.close_only;
      lane_good[lane] = 1'b0;
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase + PHASES * lane < NUM_LINKS && int'(beat_phase_q[BEATS_PER_CELL-1]) == phase) begin
          lane_good[lane] = ingress_buffer_good[phase+PHASES*lane];
        end
      end
      ptr = write_ptr_q[lane][BEATS_PER_CELL-1];
      commit_link[lane] = row && lane_good[lane] && !desc.mcast;
      commit_desc[lane] = desc;
      commit_ptr[lane] = ptr;
      if (row && !lane_good[lane]) begin
        release_valid[ptr[PTR_WIDTH-1:ROW_WIDTH]] = 1'b1;
        release_row[ptr[PTR_WIDTH-1:ROW_WIDTH]] = ptr[ROW_WIDTH-1:0];
        mc_release[lane] = desc.mcast;
      end

      // Segment of the committing input
      chain_before[lane] = desc.seg_first ? '0 : sel_count_q[lane];
      chain_append[lane] = row && lane_good[lane] && desc.mcast;
      chain_head_after[lane] = (chain_before[lane] == '0) ? ptr : sel_head_q[lane];
      chain_count_after[lane] = chain_before[lane] + SEG_LEN_WIDTH'(chain_append[lane]);
      chain_link[lane] = chain_append[lane] && (chain_before[lane] != '0);
      chain_link_ptr[lane] = sel_tail_q[lane];
      // A segment opens at its first cell, which looks its group up, and
      // closes at its last cell or a close marker. A segment that a marker
      // closes never completed, so it is freed whole.
      commit_open[lane] = valid && desc.mcast && desc.seg_first;
      commit_group[lane] = desc.group;
      commit_close[lane] = valid && desc.mcast && desc.seg_last;
      commit_whole[lane] = !write_cut_q[lane][BEATS_PER_CELL-1];
      commit_seg[lane] = '{
          head: 12'(chain_head_after[lane]),
          cells: chain_count_after[lane],
          group: desc.group,
          traffic_class: desc.traffic_class
      };
    end
  end

  // Segment of the input that commits in the next cycle, read a cycle
  // early. An input commits at most once in eight cycles, so its segment
  // does not change in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_input_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        sel_head_q[lane]  <= '0;
        sel_tail_q[lane]  <= '0;
        sel_count_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [OUTPUT_INDEX_WIDTH-1:0] next_input;
        next_input = OUTPUT_INDEX_WIDTH'(int'(beat_phase_q[BEATS_PER_CELL-2]) + PHASES * lane);
        lane_input_q[lane] <= next_input;
        sel_head_q[lane]   <= chain_head_q[next_input];
        sel_tail_q[lane]   <= chain_tail_q[next_input];
        sel_count_q[lane]  <= chain_count_q[next_input];
      end
    end
  end

  // Open segment of every input, as a chain of its good cells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int input_index = 0; input_index < NUM_LINKS; input_index++) begin
        chain_head_q[input_index]  <= '0;
        chain_tail_q[input_index]  <= '0;
        chain_count_q[input_index] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_valid_q[lane][BEATS_PER_CELL-1] && write_desc_q[lane][BEATS_PER_CELL-1].mcast) begin
          chain_count_q[lane_input_q[lane]] <= write_desc_q[lane][BEATS_PER_CELL-1].seg_last ? '0 :
              chain_count_after[lane];
          chain_head_q[lane_input_q[lane]] <= chain_head_after[lane];
          if (chain_append[lane]) chain_tail_q[lane_input_q[lane]] <= commit_ptr[lane];
        end
      end
    end
  end

  // Next pointer writes: a lane links either its unicast cell into a queue
  // or its multicast cell behind its segment's tail
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      link_valid[lane] = queue_link_valid[lane] || chain_link[lane];
      link_ptr[lane]   = chain_link[lane] ? chain_link_ptr[lane] : queue_link_ptr[lane];
      link_next[lane]  = chain_link[lane] ? commit_ptr[lane] : queue_link_next[lane];
    end
  end

  assign write_valid = write_valid_q;

endmodule
