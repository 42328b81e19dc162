// PE multicast allowance

module ats_pe_mcast_allow
  import ats_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int PE_CELLS = 256,
    parameter int RECLAIM_IDLE = 2048
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic [  CELL_COUNT_WIDTH-1:0]                            cfg_mcast_cap,
    // link state and multicast cells seen by each input
    input  logic [         NUM_LINKS-1:0]                            link_allow_up,
    input  logic [         NUM_LINKS-1:0]                            input_allow_arrival,
    input  logic [         NUM_LINKS-1:0]                            input_allow_kept,
    // multicast rows given back and free rows, from the buffer
    input  logic [$clog2(PE_CELLS+1)-1:0]                            buffer_allow_freed,
    input  logic [$clog2(PE_CELLS+1)-1:0]                            buffer_allow_free_cells,
    // allowance per link
    output logic [         NUM_LINKS-1:0][   CREDIT_COUNT_WIDTH-1:0] allow_total,
    output logic [         NUM_LINKS-1:0][PE_MCAST_WINDOW_WIDTH-1:0] allow_outstanding,
    output logic [  CELL_COUNT_WIDTH-1:0]                            allow_committed
);

  localparam int LINK_INDEX_WIDTH = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int IDLE_WIDTH = $clog2(RECLAIM_IDLE + 1);
  localparam int DROP_WIDTH = $clog2(NUM_LINKS + 1);
  localparam int SUM_WIDTH = CELL_COUNT_WIDTH + 1;
  localparam logic [PE_MCAST_WINDOW_WIDTH-1:0] WINDOW_MAX = PE_MCAST_WINDOW_WIDTH'(PE_MCAST_WINDOW);

  logic [CREDIT_COUNT_WIDTH-1:0] total_q[NUM_LINKS];
  logic [PE_MCAST_WINDOW_WIDTH-1:0] outstanding_q[NUM_LINKS];
  logic [IDLE_WIDTH-1:0] idle_q[NUM_LINKS];
  logic [CELL_COUNT_WIDTH-1:0] committed_q;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] window_q;
  logic [LINK_INDEX_WIDTH-1:0] visit_q;
  logic [LINK_INDEX_WIDTH-1:0] decide_q;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] want_q;
  logic waiting_valid_q;
  logic [LINK_INDEX_WIDTH-1:0] waiting_q;
  logic blocked;
  logic [DROP_WIDTH-1:0] dropped_q;
  logic [DROP_WIDTH-1:0] extra_q;

  logic [NUM_LINKS-1:0] dec;
  logic [NUM_LINKS-1:0] dropped;
  logic [NUM_LINKS-1:0] extra;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] visit_outstanding;
  logic visit_dec;
  logic visit_up;
  logic visit_idle;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] want;
  logic [SUM_WIDTH-1:0] need;
  logic room;
  logic grant;
  logic reclaim;
  logic reclaim_idle;
  logic release_idle;
  logic [NUM_LINKS-1:0] draining_q;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] drain_amount_q[NUM_LINKS];
  logic denied;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] reclaim_amount;

  // Window of one input: at most half the cap, so two inputs can hold one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      window_q <= (cfg_mcast_cap[CELL_COUNT_WIDTH-1:1] >= (CELL_COUNT_WIDTH - 1)'(PE_MCAST_WINDOW)) ?
          WINDOW_MAX : PE_MCAST_WINDOW_WIDTH'(cfg_mcast_cap[CELL_COUNT_WIDTH-1:1]);
    end
  end

  // Every multicast cell of a link uses one cell of its allowance, and one
  // that is not kept gives its cell back to the pool. A kept cell beyond the
  // allowance (the rest of a segment whose allowance was taken back) is
  // added, so the pool always covers every held cell.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      dec[link] = input_allow_arrival[link] && (outstanding_q[link] != '0);
      dropped[link] = dec[link] && !input_allow_kept[link];
      extra[link] = input_allow_kept[link] && (outstanding_q[link] == '0);
    end
  end

  // Visit one link per cycle. The top-up it wants is registered, and the
  // decision follows in the next cycle. Arrivals in between only lower the
  // link's allowance, so the top-up never takes it above a window.
  assign want = (outstanding_q[visit_q] < window_q) ? window_q - outstanding_q[visit_q] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q <= '0;
      want_q   <= '0;
    end else begin
      decide_q <= visit_q;
      want_q   <= want;
    end
  end

  assign visit_outstanding = outstanding_q[decide_q];
  assign visit_dec = dec[decide_q];
  assign visit_up = link_allow_up[decide_q];
  assign visit_idle = (idle_q[decide_q] == IDLE_WIDTH'(RECLAIM_IDLE));
  assign need = SUM_WIDTH'(committed_q) + SUM_WIDTH'(want_q);
  assign room = (need <= SUM_WIDTH'(cfg_mcast_cap)) &&
      (need <= SUM_WIDTH'(buffer_allow_free_cells));

  // A link that finds no room waits, and no other link is given allowance
  // until it has its window, because small top-ups of busy links would
  // otherwise always come first.
  assign blocked = waiting_valid_q && (waiting_q != decide_q);

  // Take back the allowance of a link that left UP at once. A link idle for
  // long while another one waits first has its advertised total lowered,
  // and keeps its allowance for another idle time, because its FI may have
  // started a segment before it learnt of the lower total. The allowance
  // left then goes back to the pool, and the total is raised by the cells
  // used in between, so the FI's count and the PE's agree again.
  assign reclaim = !visit_up && (visit_outstanding != '0);
  assign reclaim_idle = visit_up && !draining_q[decide_q] && visit_idle && blocked &&
      (visit_outstanding != '0) && !visit_dec;
  assign release_idle = visit_up && draining_q[decide_q] && visit_idle && !visit_dec;
  assign reclaim_amount = visit_outstanding - PE_MCAST_WINDOW_WIDTH'(visit_dec);
  assign grant = visit_up && !blocked && !draining_q[decide_q] && !reclaim_idle &&
      (want_q != '0) && room;
  assign denied = visit_up && !blocked && !draining_q[decide_q] && (want_q != '0) && !room;

  // Link state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        total_q[link] <= '0;
        outstanding_q[link] <= '0;
        idle_q[link] <= '0;
        drain_amount_q[link] <= '0;
      end
      draining_q <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        logic visited;
        visited = (int'(decide_q) == link);
        if (visited && grant) begin
          total_q[link] <= total_q[link] + CREDIT_COUNT_WIDTH'(want_q);
          outstanding_q[link] <= outstanding_q[link] + want_q - PE_MCAST_WINDOW_WIDTH'(dec[link]);
        end else if (visited && (reclaim || release_idle)) begin
          outstanding_q[link] <= '0;
          draining_q[link] <= 1'b0;
          if (release_idle) begin
            total_q[link] <= total_q[link] +
                CREDIT_COUNT_WIDTH'(drain_amount_q[link] - outstanding_q[link]);
          end
        end else begin
          if (visited && reclaim_idle) begin
            total_q[link] <= total_q[link] - CREDIT_COUNT_WIDTH'(outstanding_q[link]);
            drain_amount_q[link] <= outstanding_q[link];
            draining_q[link] <= 1'b1;
          end
          if (dec[link]) outstanding_q[link] <= outstanding_q[link] - 1'b1;
        end
        if (input_allow_arrival[link] || (visited && (grant || reclaim_idle))) begin
          idle_q[link] <= '0;
        end else if (idle_q[link] != IDLE_WIDTH'(RECLAIM_IDLE)) begin
          idle_q[link] <= idle_q[link] + 1'b1;
        end
      end
    end
  end

  // Pool of cells held plus allowance outstanding. Gains come at once and
  // losses a cycle late, so the pool never reads below what it holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
      dropped_q <= '0;
      extra_q <= '0;
    end else begin
      logic [DROP_WIDTH-1:0] count;
      logic [DROP_WIDTH-1:0] count_extra;
      count = '0;
      count_extra = '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        count = count + DROP_WIDTH'(dropped[link]);
        count_extra = count_extra + DROP_WIDTH'(extra[link]);
      end
      dropped_q <= count;
      extra_q <= count_extra;
      committed_q <= committed_q + (grant ? CELL_COUNT_WIDTH'(want_q) : '0) +
          CELL_COUNT_WIDTH'(extra_q) -
          ((reclaim || release_idle) ? CELL_COUNT_WIDTH'(reclaim_amount) : '0) -
          CELL_COUNT_WIDTH'(dropped_q) - CELL_COUNT_WIDTH'(buffer_allow_freed);
    end
  end

  // Visit pointer and the waiting link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_q <= '0;
      waiting_valid_q <= 1'b0;
      waiting_q <= '0;
    end else begin
      visit_q <= (int'(visit_q) == NUM_LINKS - 1) ? '0 : visit_q + 1'b1;
      if (!waiting_valid_q && denied) begin
        waiting_valid_q <= 1'b1;
        waiting_q <= decide_q;
      end else if (waiting_valid_q && !blocked && (grant || !visit_up || want_q == '0)) begin
        waiting_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      allow_total[link] = total_q[link];
      allow_outstanding[link] = outstanding_q[link];
    end
  end

  assign allow_committed = committed_q;

endmodule
