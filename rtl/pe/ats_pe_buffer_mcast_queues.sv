// PE buffer multicast segment queues

module ats_pe_buffer_mcast_queues
  import ats_pkg::*;
#(
    parameter int NUM_OUTPUTS = 4,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = 9,
    parameter int ENTRY_COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    // one segment entry from replication on every member output
    input logic [NUM_OUTPUTS-1:0] repl_queue_members,
    input logic [CLASS_WIDTH-1:0] repl_queue_class,
    input pe_mcast_entry_t repl_queue_entry,
    // cells taken and whole entries finished, per output
    input logic [NUM_OUTPUTS-1:0] output_queue_cell,
    input logic [NUM_OUTPUTS-1:0] output_queue_pop,
    input logic [NUM_OUTPUTS-1:0][CLASS_WIDTH-1:0] output_queue_class,
    // queue state per output and class
    output pe_mcast_entry_t [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0] queue_mc_head,
    output logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0] queue_mc_nonempty,
    output logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][ENTRY_COUNT_WIDTH-1:0] queue_mc_entries,
    output logic [NUM_OUTPUTS-1:0][NUM_CLASSES-1:0][COUNT_WIDTH-1:0] queue_mc_cells
);

  localparam int SLOT_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  if ((1 << SLOT_WIDTH) != DEPTH) begin : gen_size_check
    $error("ats_pe_buffer_mcast_queues: the depth must be a power of two");
  end

  for (genvar out = 0; out < NUM_OUTPUTS; out++) begin : gen_output
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
      pe_mcast_entry_t entry_q[DEPTH];
      logic [SLOT_WIDTH-1:0] rd_q;
      logic [SLOT_WIDTH-1:0] wr_q;
      logic [ENTRY_COUNT_WIDTH-1:0] entries_q;
      logic [COUNT_WIDTH-1:0] cells_q;
      logic push;
      logic pop;
      logic take_cell;

      assign push = repl_queue_members[out] && (int'(repl_queue_class) == class_index);
      assign pop = output_queue_pop[out] && (int'(output_queue_class[out]) == class_index);
      assign take_cell = output_queue_cell[out] && (int'(output_queue_class[out]) == class_index);

      // Entries
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int slot = 0; slot < DEPTH; slot++) entry_q[slot] <= '0;
          rd_q <= '0;
          wr_q <= '0;
          entries_q <= '0;
        end else begin
          if (push) begin
            entry_q[wr_q] <= repl_queue_entry;
            wr_q <= wr_q + 1'b1;
          end
          if (pop) rd_q <= rd_q + 1'b1;
          if (push || pop)
            entries_q <= entries_q + ENTRY_COUNT_WIDTH'(push) - ENTRY_COUNT_WIDTH'(pop);
        end
      end

      // Cells still to send, for the dynamic threshold
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cells_q <= '0;
        end else begin
          if (push || take_cell) begin
            cells_q <= cells_q + (push ? COUNT_WIDTH'(repl_queue_entry.cells) : '0) -
                COUNT_WIDTH'(take_cell);
          end
        end
      end

      assign queue_mc_head[out][class_index] = entry_q[rd_q];
      assign queue_mc_nonempty[out][class_index] = (entries_q != '0);
      assign queue_mc_entries[out][class_index] = entries_q;
      assign queue_mc_cells[out][class_index] = cells_q;
    end
  end

endmodule
