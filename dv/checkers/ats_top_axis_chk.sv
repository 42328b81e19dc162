// Host stream checker

module ats_top_axis_chk #(
    parameter bit EGRESS = 1'b1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [511:0] tdata,
    input logic [ 63:0] tkeep,
    input logic         tlast,
    input logic [ 15:0] tuser
);

  logic [1:0] reset_sync_q;
  logic in_packet_q;
  int bytes_q;
  int bytes_now;
  int keep_count;
  logic keep_contiguous;
  logic [15:0] user_q;

  // Judge the ports in reset only after one clock edge with rst_n low,
  // since a random start state reaches the flops behind them at that edge
  logic reset_seen_q = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  // Track the chip's synchronized reset, released two edges after rst_n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_sync_q <= '0;
    else reset_sync_q <= {reset_sync_q[0], 1'b1};
  end

  always_comb begin
    keep_count = 0;
    for (int i = 0; i < 64; i++) keep_count += int'(tkeep[i]);
    keep_contiguous = (keep_count == 64) || (tkeep == ((64'd1 << keep_count) - 64'd1));
    bytes_now = bytes_q + keep_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      bytes_q <= 0;
      user_q <= '0;
    end else if (tvalid && tready) begin
      in_packet_q <= !tlast;
      bytes_q <= tlast ? 0 : bytes_now;
      if (!in_packet_q) user_q <= tuser;
    end
  end

  // Hold a transfer until it is taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("axis: tvalid dropped before tready");

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $error("axis: transfer changed before tready");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready}))
  else $error("axis: tvalid or tready unknown");

  // Nothing is taken while the logic behind the port is in reset
  if (EGRESS) begin : g_egress
    a_quiet_in_reset :
    assert property (@(posedge clk) reset_seen_q && !reset_sync_q[1] |-> !tvalid)
    else $error("axis: tvalid toward the host during reset");

    a_payload_known :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
        {tkeep, tlast, tuser}
    ))
    else $error("axis: egress transfer has unknown sideband");

    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tkeep != '0 && keep_contiguous)
    else $error("axis: egress tkeep %h is zero or not contiguous", $sampled(tkeep));

    a_keep_full_mid :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> tkeep == '1)
    else $error("axis: egress non-last transfer without full tkeep");

    a_no_gaps :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && tready && !tlast |=> tvalid)
    else $error("axis: egress packet has a gap");

    a_user_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tuser[15:12] == '0)
    else $error("axis: egress tuser bits 15:12 are %h", $sampled(tuser[15:12]));

    a_user_steady :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_packet_q |-> tuser == user_q)
    else $error("axis: egress tuser changed inside a packet");

    a_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        tvalid && tready && tlast |-> bytes_now >= 64 && bytes_now <= 9216)
    else $error("axis: egress packet of %0d bytes", $sampled(bytes_now));

    // Packets by length, class and cast
    covergroup cg_packet @(posedge clk iff (rst_n && tvalid && tready && tlast));
      cp_length: coverpoint bytes_now {
        bins shortest = {64};
        bins short_sizes = {[65 : 255]};
        bins mid_sizes = {[256 : 2047]};
        bins long_sizes = {[2048 : 9215]};
        bins longest = {9216};
      }
      cp_class: coverpoint tuser[2:0];
      cp_mcast: coverpoint tuser[11];
      x_length_class: cross cp_length, cp_class;
    endgroup

    cg_packet packet_cov = new();

    a_length_bound :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> bytes_now <= 9216)
    else $error("axis: egress packet longer than 9,216 bytes");
  end else begin : g_ingress
    a_closed_in_reset :
    assert property (@(posedge clk) reset_seen_q && !reset_sync_q[1] |-> !tready)
    else $error("axis: tready toward the host during reset");
  end

  // Cover points
  c_transfer_held :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready ##1 tvalid && tready);

  c_packet_end :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tlast);

endmodule
