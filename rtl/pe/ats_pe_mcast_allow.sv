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
    input  logic [         NUM_LINKS-1:0][        SEG_LEN_WIDTH-1:0] input_allow_charge,
    input  logic [         NUM_LINKS-1:0]                            input_allow_reserve,
    input  logic [         NUM_LINKS-1:0][        SEG_LEN_WIDTH-1:0] input_allow_release,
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
  localparam int DROP_WIDTH = $clog2(NUM_LINKS * 2 * PE_MCAST_WINDOW + 1);
  localparam int SUM_WIDTH = CELL_COUNT_WIDTH + 1;
  localparam logic [PE_MCAST_WINDOW_WIDTH-1:0] WINDOW_MAX = PE_MCAST_WINDOW_WIDTH'(PE_MCAST_WINDOW);

  logic [CREDIT_COUNT_WIDTH-1:0] total_q[NUM_LINKS];
  logic [PE_MCAST_WINDOW_WIDTH-1:0] outstanding_q[NUM_LINKS];
  logic [IDLE_WIDTH-1:0] idle_q[NUM_LINKS];
  logic [CELL_COUNT_WIDTH-1:0] committed_q;
  logic [CELL_COUNT_WIDTH-1:0] cap_q;
  logic [LINK_INDEX_WIDTH-1:0] visit_q;
  logic [LINK_INDEX_WIDTH-1:0] decide_q;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] want_q;
  logic waiting_valid_q;
  logic [LINK_INDEX_WIDTH-1:0] waiting_q;
  logic blocked;
  logic [DROP_WIDTH-1:0] dropped_q;
  logic [SEG_LEN_WIDTH-1:0] charge_q[NUM_LINKS];
  logic [NUM_LINKS-1:0] reserve_q;
  logic [SEG_LEN_WIDTH-1:0] release_q[NUM_LINKS];

  logic [PE_MCAST_WINDOW_WIDTH-1:0] dec[NUM_LINKS];
  logic [PE_MCAST_WINDOW_WIDTH:0] dropped[NUM_LINKS];
  logic [PE_MCAST_WINDOW_WIDTH-1:0] visit_outstanding;
  logic [PE_MCAST_WINDOW_WIDTH-1:0] visit_dec;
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

  // Raise a cap below one window to one window, so that the longest segment
  // can still be admitted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= CELL_COUNT_WIDTH'(PE_MCAST_WINDOW);
    end else begin
      cap_q <= (cfg_mcast_cap < CELL_COUNT_WIDTH'(PE_MCAST_WINDOW)) ?
          CELL_COUNT_WIDTH'(PE_MCAST_WINDOW) : cfg_mcast_cap;
    end
  end

  // Register the charges and returns of the inputs, which come late in the
  // cycle from the header check. A link's next first cell comes at least
  // eight cycles later, so it always sees its own charge applied.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= '0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        charge_q[link]  <= '0;
        release_q[link] <= '0;
      end
    end else begin
      reserve_q <= input_allow_reserve;
      for (int link = 0; link < NUM_LINKS; link++) begin
        charge_q[link]  <= input_allow_charge[link];
        release_q[link] <= input_allow_release[link];
      end
    end
  end

  // A charge takes what the link holds, up to the charge. A charge that an
  // admitted segment reserves stays in the pool until the segment gives
  // back what its kept cells did not use. Any other charge leaves the pool
  // at once.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      dec[link] = (charge_q[link] < outstanding_q[link]) ? charge_q[link] : outstanding_q[link];
      dropped[link] = (reserve_q[link] ? '0 : {1'b0, dec[link]}) + {1'b0, release_q[link]};
    end
  end

  // Visit one link per cycle. The top-up it wants is registered, and the
  // decision follows in the next cycle. Arrivals in between only lower the
  // link's allowance, so the top-up never takes it above a window.
  assign want = (outstanding_q[visit_q] < WINDOW_MAX) ? WINDOW_MAX - outstanding_q[visit_q] : '0;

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
  assign room = (need <= SUM_WIDTH'(cap_q)) && (need <= SUM_WIDTH'(buffer_allow_free_cells));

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
      (visit_outstanding != '0) && (visit_dec == '0);
  assign release_idle = visit_up && draining_q[decide_q] && visit_idle && (visit_dec == '0);
  assign reclaim_amount = visit_outstanding - visit_dec;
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
          outstanding_q[link] <= outstanding_q[link] + want_q - dec[link];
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
          if (dec[link] != '0) outstanding_q[link] <= outstanding_q[link] - dec[link];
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
      dropped_q   <= '0;
    end else begin
      logic [DROP_WIDTH-1:0] count;
      count = '0;
      for (int link = 0; link < NUM_LINKS; link++) count = count + DROP_WIDTH'(dropped[link]);
      dropped_q <= count;
      committed_q <= committed_q + (grant ? CELL_COUNT_WIDTH'(want_q) : '0) -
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
