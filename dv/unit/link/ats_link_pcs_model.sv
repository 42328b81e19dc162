// PCS model with latency, beat faults, lock loss and beat injection

module ats_link_pcs_model
  import ats_pkg::*;
#(
    parameter int MAX_LATENCY = 64
) (
    input  logic            clk,
    input  logic            rst_n,
    input  int              latency,
    input  pcs_beat_t       in_beat,
    output pcs_beat_t       out_beat,
    output logic            out_lock,
    output logic            out_fault,
    input  logic            force_unlock,
    input  logic            silence,
    input  logic            corrupt_cell_arm,
    input  logic      [2:0] corrupt_cell_beat,
    input  logic            corrupt_control_arm,
    input  logic            drop_cell_arm,
    input  logic      [2:0] drop_cell_beat,
    input  logic            inject_on,
    input  pcs_beat_t       inject_beat,
    output int              faults_done
);

  pcs_beat_t line_q[MAX_LATENCY];
  logic fault_line_q[MAX_LATENCY];
  logic fault_now;
  logic corrupt_cell_pending;
  logic [2:0] corrupt_cell_index;
  logic corrupt_control_pending;
  logic drop_cell_pending;
  logic [2:0] drop_cell_index;
  logic [2:0] in_cell_beat;
  logic [2:0] cell_count_q;
  pcs_beat_t faulted;

  // Apply a pending fault to the beat entering the line
  always_comb begin
    faulted   = in_beat;
    fault_now = 1'b0;
    if (in_beat.valid && in_beat.control && corrupt_control_pending) begin
      faulted.data[17] = !faulted.data[17];
      fault_now = 1'b1;
    end
    if (in_beat.valid && !in_beat.control) begin
      if (corrupt_cell_pending && in_cell_beat == corrupt_cell_index &&
          (in_beat.sop || corrupt_cell_index != 0)) begin
        faulted.data[200] = !faulted.data[200];
        fault_now = 1'b1;
      end
      if (drop_cell_pending && in_cell_beat == drop_cell_index) begin
        faulted   = '0;
        fault_now = 1'b1;
      end
    end
  end

  always_comb begin
    in_cell_beat = in_beat.sop ? 3'd0 : cell_count_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrupt_cell_pending <= 1'b0;
      corrupt_cell_index <= '0;
      corrupt_control_pending <= 1'b0;
      drop_cell_pending <= 1'b0;
      drop_cell_index <= '0;
      cell_count_q <= '0;
      faults_done <= 0;
      for (int i = 0; i < MAX_LATENCY; i++) begin
        line_q[i] <= '0;
        fault_line_q[i] <= 1'b0;
      end
    end else begin
      if (in_beat.valid && !in_beat.control) cell_count_q <= in_cell_beat + 3'd1;
      if (corrupt_cell_arm) begin
        corrupt_cell_pending <= 1'b1;
        corrupt_cell_index   <= corrupt_cell_beat;
      end else if (corrupt_cell_pending && in_beat.valid && !in_beat.control &&
                   in_cell_beat == corrupt_cell_index && (in_beat.sop || corrupt_cell_index != 0)) begin
        corrupt_cell_pending <= 1'b0;
        faults_done <= faults_done + 1;
      end
      if (corrupt_control_arm) begin
        corrupt_control_pending <= 1'b1;
      end else if (corrupt_control_pending && in_beat.valid && in_beat.control) begin
        corrupt_control_pending <= 1'b0;
        faults_done <= faults_done + 1;
      end
      if (drop_cell_arm) begin
        drop_cell_pending <= 1'b1;
        drop_cell_index   <= drop_cell_beat;
      end else if (drop_cell_pending && in_beat.valid && !in_beat.control &&
                   in_cell_beat == drop_cell_index) begin
        drop_cell_pending <= 1'b0;
        faults_done <= faults_done + 1;
      end
      line_q[0] <= faulted;
      fault_line_q[0] <= fault_now;
      for (int i = 1; i < MAX_LATENCY; i++) begin
        line_q[i] <= line_q[i-1];
        fault_line_q[i] <= fault_line_q[i-1];
      end
    end
  end

  // Output after the programmed latency, or the injected stream
  always_comb begin
    out_fault = 1'b0;
    if (inject_on) begin
      out_beat = inject_beat;
    end else if (latency < 1) begin
      out_beat  = faulted;
      out_fault = fault_now;
    end else begin
      out_beat  = line_q[latency-1];
      out_fault = fault_line_q[latency-1];
    end
    if (silence || force_unlock) out_beat = '0;
  end

  assign out_lock = !force_unlock;

endmodule
