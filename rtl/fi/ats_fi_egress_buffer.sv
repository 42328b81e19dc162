// Egress cell buffer

module ats_fi_egress_buffer
  import ats_pkg::*;
  import ats_fi_egress_pkg::*;
#(
    parameter int EGRESS_CELLS = 4096
) (
    input logic clk,
    input logic rst_n,

    // Beat b of a write decided in cycle s, in cycle s + 1 + b
    input logic [BEATS_PER_CELL-1:0]                    slice_wr_en,
    input logic [BEATS_PER_CELL-1:0][CELL_ID_WIDTH-1:0] slice_wr_cell,
    input logic [BEATS_PER_CELL-1:0][   BEAT_WIDTH-1:0] slice_wr_data,

    // Reads granted in cycle s read slice b in cycle s + 1 + b
    input logic          [READ_STREAMS-1:0]                 grant_valid,
    input logic          [READ_STREAMS-1:0][PORT_WIDTH-1:0] grant_port,
    input logic          [READ_STREAMS-1:0][SLOT_WIDTH-1:0] grant_slot,
    input egress_visit_t [READ_STREAMS-1:0]                 grant_visit,

    // Beats read, one cycle after the slice access
    output logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0]                 ret_valid,
    output logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0][PORT_WIDTH-1:0] ret_port,
    output logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0][SLOT_WIDTH-1:0] ret_slot,
    output logic [READ_STREAMS-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] ret_data
);

  localparam int NUM_BANKS = EGRESS_CELLS / BANK_CELLS;

  typedef struct packed {
    logic                      valid;
    logic [BANK_WIDTH-1:0]     bank;
    logic [BANK_ROW_WIDTH-1:0] row;
    logic [PORT_WIDTH-1:0]     port;
    logic [SLOT_WIDTH-1:0]     slot;
  } read_t;

  read_t [READ_STREAMS-1:0][BEATS_PER_CELL-1:0] read_q;
  read_t [READ_STREAMS-1:0][BEATS_PER_CELL-1:0] done_q;
  logic [NUM_BANKS-1:0][BEATS_PER_CELL-1:0][BEAT_WIDTH-1:0] rdata;

  // Read trackers: stage b holds the read that accesses slice b this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      done_q <= '0;
    end else begin
      for (int stream = 0; stream < READ_STREAMS; stream++) begin
        if (grant_valid[stream] || read_q[stream] != '0) begin
          read_q[stream][0] <= '{
              valid: grant_valid[stream] && grant_visit[stream].data,
              bank: grant_visit[stream].cell_id[CELL_ID_WIDTH-1-:BANK_WIDTH],
              row: grant_visit[stream].cell_id[BANK_ROW_WIDTH-1:0],
              port: grant_port[stream],
              slot: grant_slot[stream]
          };
          for (int beat = 1; beat < BEATS_PER_CELL; beat++) begin
            read_q[stream][beat] <= read_q[stream][beat-1];
          end
        end
        if (read_q[stream] != '0 || done_q[stream] != '0) done_q[stream] <= read_q[stream];
      end
    end
  end

  // Slices: one access per bank and slice per cycle, because the write and the
  // reads that start together are in different banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    for (genvar beat = 0; beat < BEATS_PER_CELL; beat++) begin : gen_slice
      logic                      write_hit;
      logic [  READ_STREAMS-1:0] read_hit;
      logic                      enable;
      logic [BANK_ROW_WIDTH-1:0] row;

      assign write_hit = slice_wr_en[beat] &&
          slice_wr_cell[beat][CELL_ID_WIDTH-1-:BANK_WIDTH] == BANK_WIDTH'(bank);
      always_comb begin
        for (int stream = 0; stream < READ_STREAMS; stream++) begin
          read_hit[stream] = read_q[stream][beat].valid &&
              read_q[stream][beat].bank == BANK_WIDTH'(bank);
        end
      end
      assign enable = write_hit || read_hit != '0;

      always_comb begin
        row = '0;
        for (int stream = 0; stream < READ_STREAMS; stream++) begin
          if (read_hit[stream]) row = read_q[stream][beat].row;
        end
        if (write_hit) row = slice_wr_cell[beat][BANK_ROW_WIDTH-1:0];
      end

      ats_ram_1rw #(
          .DATA_WIDTH(BEAT_WIDTH),
          .DEPTH     (BANK_CELLS)
      ) u_slice (
          .clk  (clk),
          .en   (enable),
          .we   (write_hit),
          .addr (row),
          .wdata(slice_wr_data[beat]),
          .rdata(rdata[bank][beat])
      );
    end
  end

  // Return the beats with their tags
  always_comb begin
    for (int stream = 0; stream < READ_STREAMS; stream++) begin
      for (int beat = 0; beat < BEATS_PER_CELL; beat++) begin
        ret_valid[stream][beat] = done_q[stream][beat].valid;
        ret_port[stream][beat]  = done_q[stream][beat].port;
        ret_slot[stream][beat]  = done_q[stream][beat].slot;
        ret_data[stream][beat]  = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (done_q[stream][beat].bank == BANK_WIDTH'(bank))
            ret_data[stream][beat] = rdata[bank][beat];
        end
      end
    end
  end

endmodule
