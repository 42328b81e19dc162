// VOQ cell buffer column checker

module ats_fi_voq_bm_column_chk #(
    parameter int BANKS = 8,
    parameter int WRITE_QUEUE_DEPTH = 2,
    parameter int COUNT_WIDTH = $clog2(WRITE_QUEUE_DEPTH + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] write_valid,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] write_ready,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] push,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] pop,
    input logic [ats_pkg::NUM_HOST_PORTS-1:0] issue,
    input logic [            COUNT_WIDTH-1:0] count      [ats_pkg::NUM_HOST_PORTS],
    input logic                               read_valid,
    input logic [                  BANKS-1:0] bank_read,
    input logic [                  BANKS-1:0] bank_write,
    input logic [          $clog2(BANKS)-1:0] issue_bank [ats_pkg::NUM_HOST_PORTS],
    input logic [                  BANKS-1:0] stage_load,
    input logic [                  BANKS-1:0] bank_open
);

  import ats_pkg::*;

  for (genvar lane = 0; lane < NUM_HOST_PORTS; lane++) begin : gen_lane
    // Queue bounds
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[lane] && !pop[lane] |-> count[lane] != COUNT_WIDTH'(WRITE_QUEUE_DEPTH))
    else $error("voq_bm column: port %0d write queue overflow", lane);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) pop[lane] |-> count[lane] != '0)
    else $error("voq_bm column: port %0d write queue underflow", lane);

    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        count[lane] <= COUNT_WIDTH'(WRITE_QUEUE_DEPTH))
    else $error("voq_bm column: port %0d queue count out of range", lane);

    a_accept_ready :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[lane] |-> write_ready[lane])
    else $error("voq_bm column: port %0d write while not ready", lane);

    // A write is never lost: it goes to its bank or waits in the queue
    a_write_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[lane] |-> issue[lane] || push[lane])
    else $error("voq_bm column: port %0d write dropped", lane);
  end

  // Two ports never win one bank
  for (genvar lane = 0; lane < NUM_HOST_PORTS; lane++) begin : gen_pair
    for (genvar other = lane + 1; other < NUM_HOST_PORTS; other++) begin : gen_other
      a_one_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue[lane] && issue[other] |-> issue_bank[lane] != issue_bank[other])
      else $error("voq_bm column: ports %0d and %0d write one bank", lane, other);
    end
  end

  // A bank serves the read or one write, never both
  a_bank_single :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == '0)
  else $error("voq_bm column: bank read and written in one cycle");

  // A write parks only in a bank whose parked write is gone or leaving
  a_stage_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_load & ~bank_open) == '0)
  else $error("voq_bm column: parked write overwritten");

  a_read_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_read))
  else $error("voq_bm column: two banks read");

  a_read_reaches_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> $onehot(bank_read))
  else $error("voq_bm column: read without a bank");

endmodule
