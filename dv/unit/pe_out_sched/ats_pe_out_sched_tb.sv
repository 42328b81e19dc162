// PE output scheduler testbench

// The model updates its queues in order inside one clocked process
/* verilator lint_off BLKSEQ */
module ats_pe_out_sched_tb;
  import ats_pkg::*;
  import ats_common_tb_pkg::*;

  localparam int NUM_LINKS = 4;
  localparam int PHASES = 8;
  localparam int MAX_CYCLES = 400000;
  localparam int BACKLOG = 1000000;

  logic clk;
  // Checkers sample the reset synchronously in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  frame_t frame;

  logic [NUM_WEIGHTED_CLASSES-1:0][WEIGHT_WIDTH-1:0] weight;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] uc_ready;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_ready;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] mc_seg_end;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] paused;
  logic [NUM_LINKS-1:0] pick_valid;
  pe_pick_t [NUM_LINKS-1:0] pick;
  logic [NUM_LINKS-1:0] pick_ready;

  // Queue model per output and class
  tb_random rng;
  int errors;
  longint cycle;
  int uc_count[NUM_LINKS][NUM_CLASSES];
  int mc_segments[NUM_LINKS][NUM_CLASSES][$];
  int arrival_percent[NUM_CLASSES];
  bit mc_refill[NUM_CLASSES];
  int ready_percent;
  int ready_hold[NUM_LINKS];
  logic [NUM_LINKS-1:0] ready_q;
  int phase_hold_percent;
  logic [NUM_LINKS-1:0] phase_hold_q;
  logic [NUM_LINKS-1:0] phase_now;

  // Measurements
  int uc_picks[NUM_LINKS][NUM_CLASSES];
  int mc_picks[NUM_LINKS][NUM_CLASSES];
  int total_picks[NUM_LINKS];
  int held_slots[NUM_LINKS];
  int open_class[NUM_LINKS];
  int pick_credit[NUM_LINKS];
  bit last_both_mc[NUM_LINKS][NUM_CLASSES];
  bit last_both_valid[NUM_LINKS][NUM_CLASSES];
  int frames;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ats_frame_timer u_frame_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_cycle    (frame.frame_cycle),
      .control_slot   (frame.control_slot),
      .data_slot      (frame.data_slot),
      .data_slot_index(frame.data_slot_index)
  );

  ats_pe_out_sched #(
      .NUM_LINKS(NUM_LINKS)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .frame                  (frame),
      .cfg_out_weight         (weight),
      .buffer_sched_uc_ready  (uc_ready),
      .buffer_sched_mc_ready  (mc_ready),
      .buffer_sched_mc_seg_end(mc_seg_end),
      .link_sched_paused      (paused),
      .sched_buffer_pick_valid(pick_valid),
      .sched_buffer_pick      (pick),
      .buffer_sched_pick_ready(pick_ready)
  );

  // Queue state seen by the scheduler
  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        uc_ready[out][class_index] = uc_count[out][class_index] != 0;
        mc_ready[out][class_index] = mc_segments[out][class_index].size() != 0;
        mc_seg_end[out][class_index] = mc_ready[out][class_index] &&
            mc_segments[out][class_index][0] == 1;
      end
    end
  end

  // Hold the buffer back in some of an output's phase slots
  always_comb begin
    for (int out = 0; out < NUM_LINKS; out++) begin
      phase_now[out] = frame.data_slot && (int'(frame.data_slot_index) % PHASES) == (out % PHASES);
    end
  end

  assign pick_ready = ready_q & ~(phase_now & phase_hold_q);

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  function automatic void clear_model();
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        uc_count[out][class_index] = 0;
        mc_segments[out][class_index].delete();
        uc_picks[out][class_index] = 0;
        mc_picks[out][class_index] = 0;
        last_both_valid[out][class_index] = 1'b0;
      end
      total_picks[out] = 0;
      held_slots[out]  = 0;
      open_class[out]  = -1;
      pick_credit[out] = 0;
      ready_hold[out]  = 0;
    end
    frames = 0;
  endfunction

  function automatic void clear_counts();
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        uc_picks[out][class_index] = 0;
        mc_picks[out][class_index] = 0;
      end
      total_picks[out] = 0;
      held_slots[out]  = 0;
    end
    frames = 0;
  endfunction

  // Check one taken pick against the rules, then consume the cell
  function automatic void take(int out, pe_pick_t taken);
    int class_index;
    bit both;
    class_index = int'(taken.traffic_class);
    both = uc_count[out][class_index] != 0 && mc_segments[out][class_index].size() != 0 &&
        (open_class[out] == class_index || (open_class[out] < 0 && !paused[out][class_index]));

    // Strict classes first, then any backlogged weighted class
    for (
        int higher = NUM_CLASSES - 1; higher > class_index && higher >= FIRST_STRICT_CLASS; higher--
    ) begin
      if (uc_count[out][higher] != 0)
        fail($sformatf("output %0d: class %0d sent ahead of class %0d", out, class_index, higher));
    end

    // Alternation when both kinds wait in this class
    if (both) begin
      if (last_both_valid[out][class_index] && last_both_mc[out][class_index] == taken.mcast) begin
        fail($sformatf(
             "output %0d class %0d: unicast and multicast did not alternate", out, class_index));
      end
      last_both_valid[out][class_index] = 1'b1;
      last_both_mc[out][class_index] = taken.mcast;
    end

    if (taken.mcast) begin
      if (mc_segments[out][class_index].size() == 0) begin
        fail($sformatf("output %0d: multicast pick of empty class %0d", out, class_index));
        return;
      end
      if (open_class[out] >= 0 && open_class[out] != class_index) begin
        fail($sformatf(
             "output %0d: class %0d multicast inside a class %0d segment",
             out,
             class_index,
             open_class[out]
             ));
      end
      if (open_class[out] < 0 && paused[out][class_index]) begin
        fail($sformatf("output %0d: paused class %0d started a segment", out, class_index));
      end
      mc_segments[out][class_index][0]--;
      if (mc_segments[out][class_index][0] == 0) begin
        void'(mc_segments[out][class_index].pop_front());
        open_class[out] = -1;
      end else begin
        open_class[out] = class_index;
      end
      mc_picks[out][class_index]++;
    end else begin
      if (uc_count[out][class_index] == 0) begin
        fail($sformatf("output %0d: unicast pick of empty class %0d", out, class_index));
        return;
      end
      uc_count[out][class_index]--;
      uc_picks[out][class_index]++;
    end
    total_picks[out]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
      phase_hold_q <= '0;
    end else begin
      bit phase_slot;
      cycle++;
      if (frame.control_slot) frames++;
      for (int out = 0; out < NUM_LINKS; out++) begin
        phase_slot = frame.data_slot && (int'(frame.data_slot_index) % PHASES) == (out % PHASES);
        // Each phase slot earns one pick, and at most two are saved
        if (phase_slot && pick_credit[out] < 2) pick_credit[out]++;
        if (pick_valid[out] && pick_ready[out]) begin
          if (pick_credit[out] == 0)
            fail($sformatf("output %0d: pick beyond one per eight data slots", out));
          else pick_credit[out]--;
          take(out, pick[out]);
          ready_hold[out] = int'(rng.range(1, 3));
        end

        // The buffer side is busy for a few cycles after each pick
        if (ready_hold[out] > 0) ready_hold[out]--;
        ready_q[out] <= (ready_hold[out] == 0) && rng.chance(ready_percent);
        if (phase_slot && phase_hold_q[out]) held_slots[out]++;
        phase_hold_q[out] <= (phase_hold_percent != 0) && rng.chance(phase_hold_percent);

        // Arrivals
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (uc_count[out][class_index] < BACKLOG && rng.chance(
                  arrival_percent[class_index]
              )) begin
            uc_count[out][class_index]++;
          end
          if (mc_refill[class_index] && mc_segments[out][class_index].size() < 2) begin
            mc_segments[out][class_index].push_back(int'(rng.range(1, 5)));
          end
        end
      end
    end
  end

  initial begin
    #1;
    wait (cycle >= longint'(MAX_CYCLES));
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  function automatic void set_backlog(int class_index, int cells);
    for (int out = 0; out < NUM_LINKS; out++) uc_count[out][class_index] = cells;
  endfunction

  // Every backlogged weighted class must get its weight in cells per round
  function automatic void check_shares(string name, int active_mask);
    int weight_sum;
    weight_sum = 0;
    for (int class_index = 0; class_index < NUM_WEIGHTED_CLASSES; class_index++) begin
      if (active_mask[class_index])
        weight_sum += (weight[class_index] == 0) ? 1 : int'(weight[class_index]);
    end
    for (int out = 0; out < NUM_LINKS; out++) begin
      int weighted_total;
      weighted_total = 0;
      for (int class_index = 0; class_index < NUM_WEIGHTED_CLASSES; class_index++) begin
        weighted_total += uc_picks[out][class_index];
      end
      for (int class_index = 0; class_index < NUM_WEIGHTED_CLASSES; class_index++) begin
        int  effective;
        real expected;
        real measured;
        effective = (weight[class_index] == 0) ? 1 : int'(weight[class_index]);
        expected  = active_mask[class_index] ? real'(effective) / real'(weight_sum) : 0.0;
        measured  = real'(uc_picks[out][class_index]) / real'(weighted_total);
        if (out == 0) begin
          $display("  %s: class %0d weight %0d share %0.4f expected %0.4f", name, class_index,
                   weight[class_index], measured, expected);
        end
        if (measured > expected + 0.01 || measured < expected - 0.01) begin
          fail($sformatf(
               "%s: output %0d class %0d share %0.4f, expected %0.4f",
               name,
               out,
               class_index,
               measured,
               expected
               ));
        end
      end
    end
  endfunction

  task automatic scenario_weights();
    $display("[%0d] weights", cycle);
    weight = {8'd6, 8'd5, 8'd4, 8'd3, 8'd2, 8'd1};
    ready_percent = 70;
    for (int class_index = 0; class_index < NUM_WEIGHTED_CLASSES; class_index++)
      set_backlog(class_index, BACKLOG);
    clear_counts();
    run(33 * 600);
    check_shares("weights", 6'b111111);

    // A weight of zero counts as one, and an idle class takes no share
    weight = {8'd8, 8'd0, 8'd4, 8'd2, 8'd1, 8'd1};
    set_backlog(1, 0);
    run(100);
    clear_counts();
    run(33 * 600);
    check_shares("weights with class 1 idle", 6'b111101);
    for (int class_index = 0; class_index < NUM_WEIGHTED_CLASSES; class_index++)
      set_backlog(class_index, 0);
  endtask

  task automatic scenario_pacing();
    $display("[%0d] pacing", cycle);
    weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    ready_percent = 100;
    set_backlog(3, BACKLOG);
    run(200);
    clear_counts();
    run(33 * 200);
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (total_picks[out] < 4 * frames - 1 || total_picks[out] > 4 * frames + 1) begin
        fail($sformatf(
             "pacing: output %0d took %0d picks in %0d frames", out, total_picks[out], frames));
      end
    end
    $display("  pacing: %0d picks in %0d frames on output 0", total_picks[0], frames);
    set_backlog(3, 0);
  endtask

  // A phase slot in which the buffer is not ready leaves its turn saved, so
  // a backlogged output still takes one cell per eight data slots
  task automatic scenario_phase_hold();
    int hold_percent[2] = '{50, 100};
    $display("[%0d] phase hold", cycle);
    weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    ready_percent = 100;
    set_backlog(3, BACKLOG);
    foreach (hold_percent[step]) begin
      phase_hold_percent = hold_percent[step];
      run(200);
      clear_counts();
      run(33 * 200);
      for (int out = 0; out < NUM_LINKS; out++) begin
        if (held_slots[out] < frames) begin
          fail($sformatf("phase hold: output %0d held in only %0d phase slots of %0d frames", out,
                         held_slots[out], frames));
        end
        if (total_picks[out] < 4 * frames - 1 || total_picks[out] > 4 * frames + 1) begin
          fail($sformatf("phase hold: output %0d took %0d picks in %0d frames, %0d phase slots held",
                         out, total_picks[out], frames, held_slots[out]));
        end
      end
      $display("  phase hold %0d%%: %0d picks in %0d frames on output 0, %0d phase slots held",
               phase_hold_percent, total_picks[0], frames, held_slots[0]);
    end
    phase_hold_percent = 0;
    set_backlog(3, 0);
  endtask

  task automatic scenario_strict();
    $display("[%0d] strict", cycle);
    weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    ready_percent = 90;
    // Class 7 trickles in, class 6 and the weighted classes are backlogged
    arrival_percent[7] = 3;
    set_backlog(6, BACKLOG);
    set_backlog(0, BACKLOG);
    set_backlog(4, BACKLOG);
    clear_counts();
    run(33 * 300);
    for (int out = 0; out < NUM_LINKS; out++) begin
      if (uc_picks[out][0] != 0 || uc_picks[out][4] != 0) begin
        fail($sformatf("strict: output %0d served weighted classes behind class 6", out));
      end
      if (uc_picks[out][7] == 0 || uc_count[out][7] > 3) begin
        fail($sformatf(
             "strict: output %0d class 7 not served first (%0d sent, %0d waiting)",
             out,
             uc_picks[out][7],
             uc_count[out][7]
             ));
      end
    end
    $display("  strict: class 7 %0d, class 6 %0d on output 0", uc_picks[0][7], uc_picks[0][6]);
    arrival_percent[7] = 0;
    set_backlog(7, 0);
    set_backlog(6, 0);
    run(100);
    clear_counts();
    run(33 * 100);
    check_shares("after strict", 6'b010001);
    set_backlog(0, 0);
    set_backlog(4, 0);
  endtask

  task automatic scenario_mcast();
    int sent_before;
    int at_pause;
    int rest;
    int waited;
    $display("[%0d] multicast", cycle);
    weight = {8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    ready_percent = 80;
    set_backlog(2, BACKLOG);
    set_backlog(3, BACKLOG);
    mc_refill[2] = 1'b1;
    mc_refill[3] = 1'b1;
    clear_counts();
    run(33 * 200);
    // Alternation is checked pick by pick; both kinds must have moved
    for (int out = 0; out < NUM_LINKS; out++) begin
      for (int class_index = 2; class_index <= 3; class_index++) begin
        if (mc_picks[out][class_index] < 20 || uc_picks[out][class_index] < 20) begin
          fail($sformatf(
               "mcast: output %0d class %0d unicast %0d multicast %0d",
               out,
               class_index,
               uc_picks[out][class_index],
               mc_picks[out][class_index]
               ));
        end
      end
    end

    // Pause class 2 while output 0 is inside a class 2 segment: exactly the
    // rest of that segment is sent, then only unicast moves
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(open_class[0] == 2 && mc_segments[0][2].size() != 0 && mc_segments[0][2][0] > 1) &&
               waited < 20000);
    if (waited >= 20000) fail("mcast: no class 2 segment with cells left to pause in");
    at_pause = mc_picks[0][2];
    rest = mc_segments[0][2][0];
    paused = '0;
    for (int out = 0; out < NUM_LINKS; out++) paused[out][2] = 1'b1;
    run(33 * 10);
    sent_before = mc_picks[0][2];
    run(33 * 100);
    if (mc_picks[0][2] != sent_before) fail("mcast: paused class kept sending multicast");
    if (mc_picks[0][2] - at_pause != rest) begin
      fail($sformatf(
           "mcast: %0d cells sent after the pause, the open segment had %0d left",
           mc_picks[0][2] - at_pause,
           rest
           ));
    end
    $display("  mcast: pause inside a segment with %0d cells left, %0d sent after it", rest,
             mc_picks[0][2] - at_pause);
    if (mc_picks[0][3] == 0) fail("mcast: unpaused class starved");
    paused = '0;
    sent_before = mc_picks[0][2];
    run(33 * 50);
    if (mc_picks[0][2] == sent_before) fail("mcast: class did not resume after pause");
    $display("  mcast: class 2 uc %0d mc %0d, class 3 uc %0d mc %0d on output 0", uc_picks[0][2],
             mc_picks[0][2], uc_picks[0][3], mc_picks[0][3]);
    mc_refill[2] = 1'b0;
    mc_refill[3] = 1'b0;
  endtask

  initial begin
    string test;
    rng = new(plusarg_seed(11));
    errors = 0;
    cycle = 0;
    weight = '0;
    paused = '0;
    ready_percent = 100;
    phase_hold_percent = 0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      arrival_percent[class_index] = 0;
      mc_refill[class_index] = 1'b0;
    end
    rst_n = 1'b0;
    clear_model();
    if (!$value$plusargs("test=%s", test)) test = "all";
    $display("ats_pe_out_sched_tb: %0d links, test %s", NUM_LINKS, test);
    reset_dut();

    if (test == "all" || test == "weights") scenario_weights();
    if (test == "all" || test == "pacing") scenario_pacing();
    if (test == "phase_hold") scenario_phase_hold();
    if (test == "all" || test == "strict") scenario_strict();
    if (test == "all" || test == "mcast") scenario_mcast();

    // Reset in mid-traffic, then the shares hold again
    $display("[%0d] reset in mid-traffic", cycle);
    weight = {8'd2, 8'd2, 8'd2, 8'd2, 8'd1, 8'd3};
    mc_refill[5] = 1'b1;
    set_backlog(0, BACKLOG);
    set_backlog(5, BACKLOG);
    run(500);
    reset_dut();
    mc_refill[5] = 1'b0;
    set_backlog(0, BACKLOG);
    set_backlog(1, BACKLOG);
    clear_counts();
    run(33 * 300);
    check_shares("after reset", 6'b000011);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
