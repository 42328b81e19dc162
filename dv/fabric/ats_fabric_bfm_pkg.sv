// Fabric testbench bus-functional models

package ats_fabric_bfm_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;

  // AXI4-Stream host that sends packets to an FI port
  class ats_fab_host_source;
    string name;
    int fi;
    int port;
    virtual ats_axis_if vif;
    ats_fab_random rng;
    ats_fab_ingress_listener listener;
    ats_fab_traffic traffic;
    ats_fab_packet queue[$];

    // Offered rate in beats per thousand cycles, and idle cycles between packets
    int rate_permille;
    int gap_min;
    int gap_max;
    bit stopped;

    // Scheduled offer time, in cycles
    real offer_time;
    int tokens;
    bit busy;
    bit starved;
    virtual ats_fabric_ctrl_if ctrl;

    // Edges after rst_n rises before the port may act, for a model of the
    // fabric side of a port
    int reset_hold;
    int out_of_reset;

    // Scheduled offers, kept for throughput. With offer_ahead set, the
    // traffic is offered on a fixed schedule at rate_permille whether or not
    // the port takes it, waits in the host until the port does, and is sent
    // at up to one transfer per cycle.
    bit offer_ahead;
    bit log_offers;

    // With back_to_back set, a packet may start in the cycle after the last
    // transfer of the one before, so single-transfer packets can fill every
    // cycle. Otherwise one idle cycle follows every packet.
    bit back_to_back;
    local bit sent_last;
    longint offer_log_cycle[$];
    int offer_log_bytes[$];
    local ats_fab_packet deferred;

    int packets_sent;
    int packets_aborted;
    longint beats_sent;
    longint bytes_offered;

    // Stop vector handling. A host that honours the stop acts on the vector
    // as it was stop_delay cycles ago, and holds back only the packets whose
    // destination and class bit is set; the others overtake them.
    bit honour_stop;
    int stop_delay;
    int pending_limit;
    ats_fab_packet pending[$];
    logic [STOP_BITS-1:0] stop_history[$];
    logic [STOP_BITS-1:0] stop_seen;
    longint stop_cycles;

    // Backpressure met: cycles with tvalid high and tready low, and the
    // longest run of them
    longint ready_wait_cycles;
    int ready_wait_run;
    int ready_wait_longest;

    function new(string name, int fi, int port, virtual ats_axis_if vif,
                 virtual ats_fabric_ctrl_if ctrl, longint unsigned seed);
      this.name = name;
      this.fi = fi;
      this.port = port;
      this.vif = vif;
      this.ctrl = ctrl;
      rng = new(seed);
      rate_permille = 1000;
      offer_time = 0.0;
      starved = 1'b1;
      pending_limit = 4096;
    endfunction

    function void clear_stop_record();
      stop_seen = '0;
      stop_cycles = 0;
      ready_wait_cycles = 0;
      ready_wait_run = 0;
      ready_wait_longest = 0;
    endfunction

    // Stop vector as the host sees it after its reaction time
    function logic [STOP_BITS-1:0] stop_view();
      if (stop_history.size() == 0) return '0;
      return stop_history[0];
    endfunction

    function bit held_back(ats_fab_packet pkt);
      logic [STOP_BITS-1:0] view;
      view = stop_view();
      return honour_stop && view[pkt.stop_bit()] === 1'b1;
    endfunction

    // Bytes scheduled in [from, to_cycle)
    function longint offered_between(longint from, longint to_cycle);
      longint total;
      total = 0;
      foreach (offer_log_cycle[i])
      if (offer_log_cycle[i] >= from && offer_log_cycle[i] < to_cycle) total += offer_log_bytes[i];
      return total;
    endfunction

    function void send(ats_fab_packet pkt);
      queue.push_back(pkt);
    endfunction

    function void start_offers();
      offer_ahead = 1'b1;
      deferred = null;
      offer_time  = real'(ctrl.cycle);
    endfunction

    // Queue every packet whose scheduled offer time has come
    local function void offer_due();
      while (offer_time <= real'(ctrl.cycle)) begin
        ats_fab_packet pkt;
        if (deferred != null) begin
          pkt = deferred;
          deferred = null;
        end else begin
          pkt = traffic.next(fi, port, ctrl.cycle);
          if (pkt == null) return;

          // Keep the idle time ahead of the packet, and hold it until its turn
          if (pkt.idle_beats > 0) begin
            offer_time += real'(pkt.idle_beats) * 1000.0 / real'(rate_permille);
            if (offer_time > real'(ctrl.cycle)) begin
              deferred = pkt;
              return;
            end
          end
        end
        pkt.offer_cycle = longint'(offer_time);
        offer_time += real'(pkt.beats()) * 1000.0 / real'(rate_permille);
        bytes_offered += pkt.length;
        if (log_offers) begin
          offer_log_cycle.push_back(pkt.offer_cycle);
          offer_log_bytes.push_back(pkt.length);
        end
        queue.push_back(pkt);
      end
    endfunction

    function bit idle();
      return queue.size() == 0 && pending.size() == 0 && !busy;
    endfunction

    // Drop what is queued, and abandon the packet on the wire
    function void flush();
      queue.delete();
      pending.delete();
    endfunction

    local function void tick();
      tokens += offer_ahead ? 1000 : rate_permille;
      if (tokens > 2000) tokens = 2000;
    endfunction

    local task next_edge();
      logic [STOP_BITS-1:0] stop_now;
      @(posedge vif.clk);
      tick();
      if (offer_ahead && traffic != null) offer_due();
      out_of_reset = vif.rst_n ? out_of_reset + 1 : 0;

      // Record the stop vector and the backpressure met
      stop_now = vif.stop;
      stop_history.push_back(stop_now);
      while (stop_history.size() > stop_delay + 1) void'(stop_history.pop_front());
      if (vif.rst_n && (^stop_now) !== 1'bx) begin
        stop_seen |= stop_now;
        if (stop_now != '0) stop_cycles++;
      end
      if (vif.rst_n && vif.tvalid && !vif.tready) begin
        ready_wait_cycles++;
        ready_wait_run++;
        if (ready_wait_run > ready_wait_longest) ready_wait_longest = ready_wait_run;
      end else ready_wait_run = 0;
    endtask

    local function ats_fab_packet pull();
      if (queue.size() > 0) return queue.pop_front();
      if (traffic != null && !offer_ahead) return traffic.next(fi, port, ctrl.cycle);
      return null;
    endfunction

    // Packets of one destination and class keep their order, because a
    // packet is passed over only when its own stop bit is set
    local function ats_fab_packet take();
      ats_fab_packet pkt;
      if (!honour_stop && pending.size() == 0) return pull();
      while (pending.size() < pending_limit) begin
        pkt = pull();
        if (pkt == null) break;
        pending.push_back(pkt);
      end
      foreach (pending[i]) begin
        if (!held_back(pending[i])) begin
          pkt = pending[i];
          pending.delete(i);
          return pkt;
        end
      end
      return null;
    endfunction

    task run();
      vif.tvalid <= 1'b0;
      vif.tlast  <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tuser  <= '0;
      forever begin
        ats_fab_packet pkt;
        if (!(back_to_back && sent_last)) next_edge();
        sent_last = 1'b0;
        if (!vif.rst_n || out_of_reset < reset_hold || stopped) continue;
        pkt = take();
        if (pkt == null) begin
          starved = 1'b1;
          continue;
        end
        busy = 1'b1;

        // The schedule restarts only after the source ran out of packets, so
        // a source held back by tready falls behind it
        if (!offer_ahead) begin
          if (starved && offer_time < real'(ctrl.cycle)) offer_time = real'(ctrl.cycle);

          // A timed pattern stamps its own offer time
          if (pkt.offer_cycle < 0) pkt.offer_cycle = longint'(offer_time);
          offer_time += real'(pkt.beats()) * 1000.0 / real'(rate_permille);
          bytes_offered += pkt.length;
          if (log_offers) begin
            offer_log_cycle.push_back(pkt.offer_cycle);
            offer_log_bytes.push_back(pkt.length);
          end
        end
        starved = 1'b0;
        if (gap_max > 0) begin
          int gap;
          gap = rng.range(gap_min, gap_max);
          offer_time += real'(gap);
          repeat (gap) next_edge();
        end
        transmit(pkt);
        busy = 1'b0;
      end
    endtask

    // Send the transfers of one packet. A reset of the FI ends the packet.
    local task transmit(ats_fab_packet pkt);
      int count;
      count = pkt.beats();
      for (int b = 0; b < count; b++) begin
        while (tokens < 1000) begin
          next_edge();
          if (!vif.rst_n) begin
            abort(pkt);
            return;
          end
        end

        // Raise no transfer while the FI is in reset, because a transfer
        // raised then could only be withdrawn without a handshake
        if (!vif.rst_n) begin
          abort(pkt);
          return;
        end
        tokens -= 1000;
        vif.tvalid <= 1'b1;
        vif.tdata  <= pkt.beat_data(b);
        vif.tkeep  <= pkt.beat_keep(b);
        vif.tlast  <= (b == count - 1);
        vif.tuser  <= pkt.user();
        do begin
          next_edge();
          if (!vif.rst_n) begin
            abort(pkt);
            return;
          end
        end while (!vif.tready);
        if (b == 0) pkt.first_cycle = ctrl.cycle;
        beats_sent++;
        vif.tvalid <= 1'b0;
        vif.tlast  <= 1'b0;
      end
      pkt.done_cycle = ctrl.cycle;
      sent_last = 1'b1;
      packets_sent++;
      if (listener != null) listener.packet_sent(pkt);
    endtask

    local function void abort(ats_fab_packet pkt);
      vif.tvalid <= 1'b0;
      vif.tlast  <= 1'b0;
      packets_aborted++;
    endfunction
  endclass

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_ON_OFF,
    READY_NEVER
  } ready_mode_e;

  // Legs of the credit loop, timed at the FIs' plane link and host ports.
  // A cycle is the one in which the receiving chip or host samples the beat.
  // Flows are keyed 512 x destination + 8 x source + class, as in the lanes.
  // The cells a source sends are charged to its grants in order, and the
  // cells it returns (STATUS ret_total) to the oldest grant, so the wait at
  // the source is exact only while no credit is returned.
  class ats_fab_loop_probe;
    static ats_fab_loop_probe probe;

    // Samples, kept while measuring
    bit measuring;
    longint request_leg[$];
    longint grant_leg[$];
    longint source_leg[$];
    longint cell_leg[$];
    longint egress_leg[$];
    longint round_trip[$];
    longint credit_loop[$];
    longint unmatched_cells;

    // Newest totals seen leaving and arriving, by flow
    local int request_out[int];
    local int request_in[int];
    local int grant_out[int];
    local int grant_in[int];
    local int returned[int];

    // Requests and grants on their way, and requests waiting for an answer
    local int request_total[int][$];
    local longint request_left[int][$];
    local int grant_total[int][$];
    local longint grant_left[int][$];
    local int answer_target[int][$];
    local longint answer_left[int][$];

    // Grants at the source with cells still to send
    local int grant_cells[int][$];
    local longint grant_arrival[int][$];
    local longint grant_issue[int][$];
    local bit grant_started[int][$];

    // Cells in flight by flow and sequence number, and the latest cell
    // arrival of every packet not yet delivered
    local longint cell_sent_at[longint];
    local longint cell_issue[longint];
    local longint packet_arrival[int unsigned];

    static function bit ahead(int value, int base);
      return ((value - base) & 16'h3FFF) inside {[1 : 8191]};
    endfunction

    local function void keep(ref longint samples[$], input longint value);
      if (measuring) samples.push_back(value);
    endfunction

    // A control beat that an FI sends on an up link
    function void control_sent(int fi, logic [255:0] data, longint cycle);
      for (int k = 0; k < 4; k++) begin
        ctrl_entry_t entry;
        addr_entry_t addressed;
        entry = data[56*k+:56];
        addressed = entry.body;
        if (int'(entry.entry_type) < 8 || addressed.flags != '0) continue;
        case (int'(entry.entry_type))
          8: request_sent(addressed, cycle);
          9: status_sent(addressed);
          10: grant_sent(addressed, cycle);
          default: ;
        endcase
      end
    endfunction

    // A control beat that an FI receives on a down link
    function void control_arrived(int fi, logic [255:0] data, longint cycle);
      for (int k = 0; k < 4; k++) begin
        ctrl_entry_t entry;
        addr_entry_t addressed;
        entry = data[56*k+:56];
        addressed = entry.body;
        if (int'(entry.entry_type) < 8 || addressed.flags != '0) continue;
        if (int'(entry.entry_type) == 8) request_arrived(addressed, cycle);
        else if (int'(entry.entry_type) == 10) grant_arrived(addressed, cycle);
      end
    endfunction

    local function void request_sent(addr_entry_t addressed, longint cycle);
      request_payload_t request;
      int flow;
      int total;
      request = addressed.payload;
      flow = 512 * int'(addressed.dst_fi) + 8 * int'(addressed.src_fi) + int'(addressed.traffic_class);
      total = int'(request.req_total);
      if (request_out.exists(flow) && !ahead(total, request_out[flow])) return;
      request_out[flow] = total;
      request_total[flow].push_back(total);
      request_left[flow].push_back(cycle);

      answer_target[flow].push_back(total);
      answer_left[flow].push_back(cycle);
    endfunction

    local function void request_arrived(addr_entry_t addressed, longint cycle);
      request_payload_t request;
      int flow;
      int total;
      request = addressed.payload;
      flow = 512 * int'(addressed.dst_fi) + 8 * int'(addressed.src_fi) + int'(addressed.traffic_class);
      total = int'(request.req_total);
      if (request_in.exists(flow) && !ahead(total, request_in[flow])) return;
      request_in[flow] = total;
      while (request_total[flow].size() > 0 && !ahead(request_total[flow][0], total)) begin
        if (request_total[flow][0] == total) keep(request_leg, cycle - request_left[flow][0]);
        void'(request_total[flow].pop_front());
        void'(request_left[flow].pop_front());
      end
    endfunction

    // The sender of a grant is the destination, and dst_fi its source
    local function void grant_sent(addr_entry_t addressed, longint cycle);
      grant_payload_t grant;
      int flow;
      int total;
      grant = addressed.payload;
      flow = 512 * int'(addressed.src_fi) + 8 * int'(addressed.dst_fi) + int'(addressed.traffic_class);
      total = int'(grant.grant_total);
      if (grant_out.exists(flow) ? !ahead(total, grant_out[flow]) : total == 0) return;
      grant_out[flow] = total;
      grant_total[flow].push_back(total);
      grant_left[flow].push_back(cycle);
    endfunction

    local function void grant_arrived(addr_entry_t addressed, longint cycle);
      grant_payload_t grant;
      int flow;
      int total;
      int previous;
      longint issue;
      grant = addressed.payload;
      flow = 512 * int'(addressed.src_fi) + 8 * int'(addressed.dst_fi) + int'(addressed.traffic_class);
      total = int'(grant.grant_total);
      previous = grant_in.exists(flow) ? grant_in[flow] : 0;
      if (!ahead(total, previous)) return;
      grant_in[flow] = total;

      // Leg from the destination
      issue = -1;
      while (grant_total[flow].size() > 0 && !ahead(grant_total[flow][0], total)) begin
        if (grant_total[flow][0] == total) begin
          issue = grant_left[flow][0];
          keep(grant_leg, cycle - issue);
        end
        void'(grant_total[flow].pop_front());
        void'(grant_left[flow].pop_front());
      end

      // Requests whose total it reaches
      while (answer_target[flow].size() > 0 && !ahead(answer_target[flow][0], total)) begin
        keep(round_trip, cycle - answer_left[flow][0]);
        void'(answer_target[flow].pop_front());
        void'(answer_left[flow].pop_front());
      end

      // Cells it gives the source
      grant_cells[flow].push_back((total - previous) & 16'h3FFF);
      grant_arrival[flow].push_back(cycle);
      grant_issue[flow].push_back(issue);
      grant_started[flow].push_back(1'b0);
    endfunction

    // Cells a source gives back, charged to its oldest grants
    local function void status_sent(addr_entry_t addressed);
      status_payload_t status;
      int flow;
      int total;
      int count;
      status = addressed.payload;
      flow = 512 * int'(addressed.dst_fi) + 8 * int'(addressed.src_fi) + int'(addressed.traffic_class);
      total = int'(status.ret_total);
      if (!returned.exists(flow)) begin
        returned[flow] = total;
        return;
      end
      if (!ahead(total, returned[flow])) return;
      count = (total - returned[flow]) & 16'h3FFF;
      returned[flow] = total;
      while (count > 0 && grant_cells[flow].size() > 0) begin
        int taken;
        taken = count < grant_cells[flow][0] ? count : grant_cells[flow][0];
        grant_cells[flow][0] -= taken;
        count -= taken;
        if (grant_cells[flow][0] == 0) drop_grant(flow);
      end
    endfunction

    local function void drop_grant(int flow);
      void'(grant_cells[flow].pop_front());
      void'(grant_arrival[flow].pop_front());
      void'(grant_issue[flow].pop_front());
      void'(grant_started[flow].pop_front());
    endfunction

    static function longint cell_key(header_fields_t h);
      return 4096 * longint'(512 * h.dest + 8 * h.src_fi + h.traffic_class) + h.seq;
    endfunction

    // Beat 0 of a unicast cell that an FI sends on an up link
    function void cell_sent(int fi, logic [127:0] header, longint cycle);
      header_fields_t h;
      int flow;
      longint key;
      h = decode_header(header);
      if (h.cell_type != 1) return;
      flow = 512 * h.dest + 8 * h.src_fi + h.traffic_class;
      key = cell_key(h);
      cell_sent_at[key] = cycle;
      cell_issue.delete(key);
      if (grant_cells[flow].size() == 0) begin
        unmatched_cells++;
        return;
      end
      if (!grant_started[flow][0]) begin
        grant_started[flow][0] = 1'b1;
        keep(source_leg, cycle - grant_arrival[flow][0]);
        if (grant_issue[flow][0] >= 0) cell_issue[key] = grant_issue[flow][0];
      end
      grant_cells[flow][0]--;
      if (grant_cells[flow][0] == 0) drop_grant(flow);
    endfunction

    // A whole unicast cell that an FI receives on a down link, by the cycle of its beat 0
    function void cell_arrived(int fi, ats_fab_cell_record record, longint cycle);
      header_fields_t h;
      int unsigned ids[$];
      longint key;
      h = record.header();
      if (h.cell_type != 1) return;
      key = cell_key(h);
      if (cell_sent_at.exists(key)) begin
        keep(cell_leg, cycle - cell_sent_at[key]);
        cell_sent_at.delete(key);
      end
      if (cell_issue.exists(key)) begin
        keep(credit_loop, cycle - cell_issue[key]);
        cell_issue.delete(key);
      end
      record.chunk_ids(ids);
      foreach (ids[i]) packet_arrival[ids[i]] = cycle;
    endfunction

    // First transfer of a packet at a host port
    function void packet_left(ats_fab_rx_packet rx);
      int unsigned id;
      id = rx.id();
      if (!packet_arrival.exists(id)) return;
      keep(egress_leg, rx.first_cycle - packet_arrival[id]);
      packet_arrival.delete(id);
    endfunction

    // Requests sent that no grant has answered yet
    function int unanswered();
      int count;
      count = 0;
      foreach (answer_target[flow]) count += answer_target[flow].size();
      return count;
    endfunction

    static function longint mean(longint samples[$]);
      longint sum;
      if (samples.size() == 0) return 0;
      sum = 0;
      foreach (samples[i]) sum += samples[i];
      return (sum + samples.size() / 2) / samples.size();
    endfunction

    static function longint smallest(longint samples[$]);
      longint low[$];
      low = samples.min();
      return low.size() > 0 ? low[0] : 0;
    endfunction

    static function string leg_line(string leg, longint samples[$]);
      return $sformatf(
          "loop: %s: %0d samples, min %0d, mean %0d, p99 %0d, max %0d", leg, samples.size(),
          smallest(samples), mean(samples), percentile(samples, 99), percentile(samples, 100));
    endfunction

    function void report(string title);
      $display("[%s] loop legs in cycles", title);
      $display(leg_line("request, source up link to destination down", request_leg));
      $display(leg_line("grant, destination up link to source down", grant_leg));
      $display(leg_line("grant arrival to its first cell sent", source_leg));
      $display(leg_line("cell, source up link to destination down", cell_leg));
      $display(leg_line("last cell arrival to the packet at its port", egress_leg));
      $display(leg_line("round trip, request sent to the grant of its total", round_trip));
      $display(leg_line("credit loop, grant sent to its first cell in", credit_loop));
      $display($sformatf("loop: %0d requests unanswered, %0d cells sent beyond the grants seen",
                         unanswered(), unmatched_cells));
    endfunction
  endclass

  // AXI4-Stream host that takes packets from an FI port
  class ats_fab_host_sink;
    string name;
    int fi;
    int port;
    virtual ats_axis_if vif;
    ats_fab_random rng;
    ats_fab_egress_listener listener;

    ready_mode_e mode;
    int ready_permille;
    int on_cycles;
    int off_cycles;

    ats_fab_rx_packet current;
    virtual ats_fabric_ctrl_if ctrl;
    int phase;
    int reset_hold;
    int out_of_reset;
    int packets_received;
    int packets_cut;
    longint beats_received;
    longint bytes_received;

    // Bytes of every transfer, by the source host port in its tuser
    // (4 times the source FI plus the port)
    longint bytes_by_source[256];

    function new(string name, int fi, int port, virtual ats_axis_if vif,
                 virtual ats_fabric_ctrl_if ctrl, longint unsigned seed);
      this.name = name;
      this.fi = fi;
      this.port = port;
      this.vif = vif;
      this.ctrl = ctrl;
      rng = new(seed);
      mode = READY_ALWAYS;
      ready_permille = 1000;
      on_cycles = 1;
      off_cycles = 0;
    endfunction

    function void set_ready(ready_mode_e mode, int permille = 1000, int on_cycles = 1,
                            int off_cycles = 0);
      this.mode = mode;
      this.ready_permille = permille;
      this.on_cycles = on_cycles;
      this.off_cycles = off_cycles;
    endfunction

    local function bit next_ready();
      case (mode)
        READY_ALWAYS: return 1'b1;
        READY_NEVER:  return 1'b0;
        READY_RANDOM: return rng.chance(ready_permille);
        default: begin
          phase = (phase + 1) % (on_cycles + off_cycles);
          return phase < on_cycles;
        end
      endcase
    endfunction

    local function void count_source_bytes(host_tx_user_t user, logic [63:0] keep);
      bytes_by_source[PORTS*user.src_fi+user.src_port] += $countones(keep);
    endfunction

    task run();
      vif.tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (current != null) packets_cut++;
          current = null;
        end else if (vif.tvalid && vif.tready) begin
          if (current == null) begin
            current = new(fi, port);
            current.first_cycle = ctrl.cycle;
            current.user = vif.tuser;
          end
          current.add(vif.tdata, vif.tkeep, vif.tlast);
          beats_received++;
          count_source_bytes(vif.tuser, vif.tkeep);
          if (vif.tlast) begin
            current.last_cycle = ctrl.cycle;
            packets_received++;
            bytes_received += current.length;
            if (listener != null) listener.packet_received(current);
            if (ats_fab_loop_probe::probe != null) ats_fab_loop_probe::probe.packet_left(current);
            current = null;
          end
        end
        out_of_reset = vif.rst_n ? out_of_reset + 1 : 0;
        vif.tready <= (out_of_reset >= reset_hold) ? next_ready() : 1'b0;
      end
    endtask
  endclass

  // APB4 master with register and table tasks. Every task starts and ends on
  // a rising edge of the clock, so accesses run back to back.
  class ats_fab_apb_master;
    string name;
    virtual ats_apb_if vif;
    int timeout_cycles;
    int errors;
    int accesses;

    function new(string name, virtual ats_apb_if vif);
      this.name = name;
      this.vif = vif;
      timeout_cycles = 64;
    endfunction

    function void idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    local function void fail(string text);
      errors++;
      $display("APB %s: %s", name, text);
    endfunction

    task access (bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                 output bit slverr);
      int waited;

      // Setup phase
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : 32'h0;
      vif.pstrb <= write ? 4'hF : 4'h0;
      vif.pprot <= 3'b000;
      @(posedge vif.clk);

      // Access phase
      vif.penable <= 1'b1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.pready && waited < timeout_cycles);
      if (!vif.pready) fail($sformatf("no pready at 0x%03h after %0d cycles", addr, waited));
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      accesses++;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(logic [15:0] addr, logic [31:0] data);
      logic [31:0] rdata;
      bit slverr;
      access (1'b1, addr, data, rdata, slverr);
      if (slverr) fail($sformatf("pslverr on write of 0x%08h to 0x%03h", data, addr));
    endtask

    task read(logic [15:0] addr, output logic [31:0] data);
      bit slverr;
      access (1'b0, addr, 32'h0, data, slverr);
      if (slverr) fail($sformatf("pslverr on read of 0x%03h", addr));
    endtask

    // Read and compare under a mask
    task expect_read(logic [15:0] addr, logic [31:0] value, logic [31:0] mask = '1);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (value & mask))
        fail($sformatf(
             "read 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value, mask
             ));
    endtask

    // Read to_cycle the masked value matches; ok is 0 after max_reads reads
    task poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, int max_reads,
              output bit ok);
      logic [31:0] data;
      ok = 1'b0;
      for (int i = 0; i < max_reads; i++) begin
        read(addr, data);
        if ((data & mask) == (value & mask)) begin
          ok = 1'b1;
          return;
        end
      end
    endtask

    // Table command, waiting for BUSY to clear; returns the ERROR bit
    task table_command(int table_id, int index, bit write_entry, logic [31:0] data0,
                       logic [31:0] data1, output bit error);
      logic [31:0] status;
      write(REG_TBL_ADDR, {12'h0, 4'(table_id), 16'(index)});
      if (write_entry) begin
        write(REG_TBL_WDATA0, data0);
        write(REG_TBL_WDATA1, data1);
      end
      write(REG_TBL_CMD, write_entry ? 32'h1 : 32'h2);
      for (int i = 0; i < 48; i++) begin
        read(REG_TBL_STATUS, status);
        if (!status[0]) break;
      end
      if (status[0]) fail($sformatf("table %0d entry %0d still busy", table_id, index));
      error = status[1];
    endtask

    task table_write(int table_id, int index, logic [31:0] data0, logic [31:0] data1 = 0);
      bit error;
      table_command(table_id, index, 1'b1, data0, data1, error);
      if (error) fail($sformatf("table %0d entry %0d write refused", table_id, index));
    endtask

    task table_read(int table_id, int index, output logic [31:0] data0, output logic [31:0] data1);
      bit error;
      table_command(table_id, index, 1'b0, 0, 0, error);
      if (error) fail($sformatf("table %0d entry %0d read refused", table_id, index));
      read(REG_TBL_RDATA0, data0);
      read(REG_TBL_RDATA1, data1);
    endtask
  endclass

  typedef enum int {
    CELL_PASS,
    CELL_DROP,
    CELL_CORRUPT,
    CELL_HOLD
  } cell_action_e;

  // Cell rule of a link model: the first unicast cell that matches is
  // dropped or held. A field of -1, or a packet id of 0, matches anything.
  // One rule may be given to several lanes, and it still acts on one cell.
  class ats_fab_cell_rule;
    cell_action_e action;
    int src_fi;
    int dest;
    int traffic_class;
    int seq;
    int unsigned packet_id;
    int hold_cycles;

    // Later cells of the held cell's flow on the same lane wait behind it,
    // so the plane keeps the flow's order
    bit follow;

    bit fired;
    longint fired_cycle;
    longint released_cycle;
    int fired_seq;
    string fired_on;

    function new(cell_action_e action, int src_fi, int dest, int traffic_class, int seq = -1,
                 int unsigned packet_id = 0, int hold_cycles = 0, bit follow = 1'b0);
      this.action = action;
      this.src_fi = src_fi;
      this.dest = dest;
      this.traffic_class = traffic_class;
      this.seq = seq;
      this.packet_id = packet_id;
      this.hold_cycles = hold_cycles;
      this.follow = follow;
      fired_cycle = -1;
      released_cycle = -1;
      fired_seq = -1;
    endfunction

    function bit applies_to(header_fields_t h, logic [31:0] first_word);
      if (fired || h.cell_type != 1) return 1'b0;
      if (src_fi >= 0 && h.src_fi != src_fi) return 1'b0;
      if (dest >= 0 && h.dest != dest) return 1'b0;
      if (traffic_class >= 0 && h.traffic_class != traffic_class) return 1'b0;
      if (seq >= 0 && h.seq != seq) return 1'b0;
      if (packet_id != 0 && first_word != packet_id) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Session entry rule of a link model: session entries from src_fi to
  // dst_fi whose ACK flag equals ack are taken out of the control beats. The
  // rule arms at the first such entry on any lane it is given to and acts
  // for window cycles from then, or for ever with a window of 0.
  class ats_fab_entry_rule;
    int src_fi;
    int dst_fi;
    bit ack;
    longint window;
    longint first_cycle;
    longint dropped_cycles[$];

    function new(int src_fi, int dst_fi, bit ack, longint window = 0);
      this.src_fi = src_fi;
      this.dst_fi = dst_fi;
      this.ack = ack;
      this.window = window;
      first_cycle = -1;
    endfunction

    function bit applies_to(ctrl_entry_t entry, longint cycle);
      addr_entry_t addressed;
      entry_flags_t flags;
      if (!session_entry(entry)) return 1'b0;
      addressed = entry.body;
      flags = addressed.flags;
      if (int'(addressed.src_fi) != src_fi || int'(addressed.dst_fi) != dst_fi) return 1'b0;
      if (flags.ack != ack) return 1'b0;
      if (first_cycle < 0) first_cycle = cycle;
      if (window > 0 && cycle >= first_cycle + window) return 1'b0;
      dropped_cycles.push_back(cycle);
      return 1'b1;
    endfunction
  endclass

  // Grant check over the addressed entries the FIs send. Every non-zero
  // GRANT total must be a request total or segment end that its source sent
  // to that destination in its current or previous session. A source's
  // session count moves on at a session entry without ACK, which is only
  // sent at the start of a SYNC phase, so the check never sees a session
  // change that did not happen, and a missed one only widens the values
  // allowed.
  class ats_fab_credit_monitor;
    int source_session[int];
    bit source_syncing[int];
    bit values[string][int];
    int requests_seen;
    int grants_checked;
    int violations;

    local function string flow_key(int src, int dst, int traffic_class, int session);
      return $sformatf("%0d/%0d/%0d/%0d", src, dst, traffic_class, session);
    endfunction

    local function int session_of(int pair);
      if (!source_session.exists(pair)) begin
        source_session[pair] = 0;
        source_syncing[pair] = 1'b0;
      end
      return source_session[pair];
    endfunction

    function void entry(longint cycle, int entry_type, addr_entry_t addressed);
      entry_flags_t flags;
      int src;
      int dst;
      int traffic_class;
      int pair;
      int session;
      flags = addressed.flags;
      src = int'(addressed.src_fi);
      dst = int'(addressed.dst_fi);
      traffic_class = int'(addressed.traffic_class);
      pair = 64 * src + dst;
      session = session_of(pair);

      // Session entries start a source session; flagged others are dropped
      if (flags.sync) begin
        if (entry_type == 9 && traffic_class == 0 && !flags.ack && !source_syncing[pair]) begin
          source_session[pair] = session + 1;
          source_syncing[pair] = 1'b1;
        end
        return;
      end
      if (flags.ack) return;

      if (entry_type == 8) begin
        request_payload_t request;
        string key;
        request = addressed.payload;
        source_syncing[pair] = 1'b0;
        key = flow_key(src, dst, traffic_class, session);
        values[key][int'(request.req_total)] = 1'b1;
        values[key][int'(request.seg_end)] = 1'b1;
        requests_seen++;
      end else if (entry_type == 10) begin
        grant_payload_t grant;
        int total;
        int current;
        bit found;

        // The sender is the destination; the grant is for its source dst
        grant = addressed.payload;
        total = int'(grant.grant_total);
        if (total == 0) return;
        current = session_of(64 * dst + src);
        found = 1'b0;
        for (int s = current - 1; s <= current; s++) begin
          string key;
          key = flow_key(dst, src, traffic_class, s);
          if (values.exists(key) && values[key].exists(total)) found = 1'b1;
        end
        grants_checked++;
        if (!found) begin
          violations++;
          if (violations <= 10)
            $display(
                "ERROR: [%0d] fi%0d granted fi%0d class %0d a total of %0d, which is no request total or segment end that fi%0d sent",
                cycle, src, dst, traffic_class, total, dst);
        end
      end
    endfunction
  endclass

  // One direction of a PCS link: a delay line with fault knobs
  class ats_fab_lane;
    string name;
    virtual ats_pcs_if vif;
    int latency;

    // Knobs, each counted down as it acts
    int drop_cells;
    int drop_controls;
    int corrupt_cells;
    int corrupt_beat;
    int corrupt_controls;
    int corrupt_straddle;

    // Corrupt one control beat in every corrupt_control_every, while non-zero
    int corrupt_control_every;
    local int control_countdown;
    int drop_seq;
    int drop_seq_dest;

    // Lock is low and beats are lost while the receiving cycle is in
    // [lock_low_from, lock_low_until)
    longint lock_low_from;
    longint lock_low_until;

    int cells_in;
    longint chunks_in;
    int controls_in;
    int cells_dropped;
    int cells_corrupted;
    int cells_cut;
    int controls_dropped;
    int controls_corrupted;
    int beats_blanked;
    int beats_out;
    ats_fab_cell_record faulted[$];

    // Cells by class, and the entries of every control beat sent. Control
    // beats and their addressed entries are also kept by cycle modulo the
    // 33-cycle frame, where the control slots stand out as the one residue
    // that has a beat in every frame.
    int cells_by_class[8];
    longint entries_addressed;
    longint entries_local;
    longint entries_empty;
    longint controls_at[33];
    longint addressed_at[33];
    longint full_at[33];

    // Return total of the last STATUS entry seen, by destination, source
    // and class
    int status_ret_total[int];

    // Credit state of every unicast flow as the links carry it, shared by
    // all lanes and keyed 512 x destination + 8 x source + class: the newest
    // request, grant and return totals, and the data cells seen leaving
    // their source and arriving at their destination
    bit is_up;
    static int flow_req_total[int];
    static int flow_grant_total[int];
    static int flow_ret_total[int];
    static longint flow_cells_sent[int];
    static longint flow_cells_arrived[int];

    // Multicast cells seen, whether the last one left its segment open, and
    // the lengths of the segments started
    int mcast_cells_in;
    bit mcast_open;
    int mcast_segment_lengths[int];

    // Cell rules, the held cells waiting to go back on the line, and the
    // frame residues at which the sender has started cells
    ats_fab_cell_rule rules[$];
    int cells_held;
    local ats_fab_cell_record held[$];
    local longint held_due[$];
    local ats_fab_cell_rule held_rule[$];
    local ats_fab_cell_rule matched_rule;
    local int follow_flow;
    local bit start_residue[33];

    // Lock windows beyond the first
    local longint down_from[$];
    local longint down_until[$];

    // Session entries of one source are taken out of the control beats and
    // put into an empty entry of a later beat once they are due
    int delay_session_src;
    int delay_session_dst;
    int delay_session_cycles;
    int entries_delayed;
    local ctrl_entry_t delayed_entry[$];
    local longint delayed_due[$];

    // Session entry rules, and cells put on the line by the test
    ats_fab_entry_rule entry_rules[$];
    int entries_dropped;
    int cells_injected;
    local ats_fab_cell_record injected[$];

    // Records for the tests: entries by sender and receiver FI (64 times
    // the source plus the destination), the first HELLO after hello_mark
    // that shows the link out of DOWN, intact unicast cells passed on by
    // destination, and a log of unicast cells
    ats_fab_credit_monitor monitor;
    longint session_cycles[int][$];
    bit session_acks[int][$];
    longint plain_last[int];

    // The first flag-free entry per pair from plain_mark on, and its type
    longint plain_mark;
    longint plain_first[int];
    int plain_first_type[int];
    longint hello_mark;
    longint hello_active_first;
    int cells_passed_to[64];
    bit log_cells;
    longint logged_cycle[$];
    int logged_flow[$];
    int logged_seq[$];

    // Link ends, and the receiver of the cells that enter and leave the PE
    int fi;
    int plane;
    ats_fab_cell_listener cell_listener;

    local pcs_beat_t line_beat[$];
    local int line_tag[$];
    local longint line_cycle[$];
    local ats_fab_cell_record inflight[int];
    local ats_fab_cell_record current;
    local cell_action_e action;
    local int next_tag;
    local bit was_locked = 1'b1;
    virtual ats_fabric_ctrl_if ctrl;

    function new(string name, virtual ats_pcs_if vif, virtual ats_fabric_ctrl_if ctrl,
                 int latency = 16);
      this.name = name;
      this.vif = vif;
      this.ctrl = ctrl;
      this.latency = latency;
      corrupt_beat = 1;
      drop_seq = -1;
      drop_seq_dest = -1;
      lock_low_from = -1;
      lock_low_until = -1;
      follow_flow = -1;
      delay_session_src = -1;
      delay_session_dst = -1;
      hello_mark = -1;
      hello_active_first = -1;
      plain_mark = -1;
    endfunction

    function bit locked_at(longint at);
      if (at >= lock_low_from && at < lock_low_until) return 1'b0;
      foreach (down_from[i]) if (at >= down_from[i] && at < down_until[i]) return 1'b0;
      return 1'b1;
    endfunction

    function void set_down(longint from, longint to_cycle);
      lock_low_from  = from;
      lock_low_until = to_cycle;
    endfunction

    // Lock low at some cycle of [from, to_cycle]
    function bit lock_lost_between(longint from, longint to_cycle);
      if (lock_low_from >= 0 && lock_low_from <= to_cycle && lock_low_until > from) return 1'b1;
      foreach (down_from[i]) if (down_from[i] <= to_cycle && down_until[i] > from) return 1'b1;
      return 1'b0;
    endfunction

    // Add a lock window, keeping the others
    function void add_down(longint from, longint to_cycle);
      down_from.push_back(from);
      down_until.push_back(to_cycle);
    endfunction

    static function int flow_of(header_fields_t h);
      return 512 * h.src_fi + 8 * h.dest + h.traffic_class;
    endfunction

    function int held_count();
      return held.size();
    endfunction

    // Let every held cell go at the next room on the line
    function void release_all();
      foreach (held_due[i]) held_due[i] = 0;
    endfunction

    // A cell holding one packet's tail and the next packet's head
    static function bit straddles(header_fields_t h);
      int last_end;
      if (!h.cont || h.num_ends == 0 || h.num_ends > 4) return 1'b0;
      last_end = h.end_chunk[h.num_ends-1];
      return h.num_chunks > last_end + 1;
    endfunction

    local function void report(ats_fab_cell_record record, string fault);
      if (record.reported) return;
      record.reported = 1'b1;
      record.fault = fault;
      faulted.push_back(record);
    endfunction

    // A cut cell never arrives, so a corruption already on it no longer counts
    local function void cut(ats_fab_cell_record record, string fault);
      if (record.fault == "dropped" || record.fault.substr(0, 2) == "cut") return;
      if (record.fault == "corrupted") cells_corrupted--;
      cells_cut++;
      if (record.reported) record.fault = fault;
      else report(record, fault);
    endfunction

    local function cell_action_e choose(header_fields_t h, logic [31:0] first_word);
      matched_rule = null;
      if (follow_flow >= 0 && h.cell_type == 1 && flow_of(h) == follow_flow) return CELL_HOLD;
      foreach (rules[i]) begin
        if (rules[i].applies_to(h, first_word)) begin
          rules[i].fired = 1'b1;
          rules[i].fired_cycle = ctrl.cycle;
          rules[i].fired_seq = h.seq;
          rules[i].fired_on = name;
          matched_rule = rules[i];
          return rules[i].action;
        end
      end
      if (drop_cells > 0) begin
        drop_cells--;
        return CELL_DROP;
      end
      if (drop_seq >= 0 && h.cell_type == 1 && h.seq == drop_seq &&
          (drop_seq_dest < 0 || h.dest == drop_seq_dest)) begin
        drop_seq = -1;
        return CELL_DROP;
      end
      if (corrupt_cells > 0) begin
        corrupt_cells--;
        return CELL_CORRUPT;
      end
      if (corrupt_straddle > 0 && straddles(h)) begin
        corrupt_straddle--;
        return CELL_CORRUPT;
      end
      return CELL_PASS;
    endfunction

    // Sort the entries of a control beat as the sender built it
    local function void count_entries(logic [255:0] data, longint cycle);
      int residue;
      int addressed_count;
      residue = int'(cycle % 33);
      addressed_count = 0;
      for (int k = 0; k < 4; k++) begin
        ctrl_entry_t entry;
        addr_entry_t addressed;
        int key;
        int pair;
        entry = data[56*k+:56];
        if (int'(entry.entry_type) == 0) begin
          entries_empty++;
          continue;
        end
        if (int'(entry.entry_type) < 8) begin
          entries_local++;
          if (entry.entry_type == ENTRY_HELLO) note_hello(entry, cycle);
          continue;
        end
        entries_addressed++;
        addressed_count++;
        addressed = entry.body;
        pair = 64 * int'(addressed.src_fi) + int'(addressed.dst_fi);
        if (session_entry(entry)) begin
          entry_flags_t flags;
          flags = addressed.flags;
          session_cycles[pair].push_back(cycle);
          session_acks[pair].push_back(flags.ack);
        end
        else if (addressed.flags == '0) begin
          plain_last[pair] = cycle;
          if (plain_mark >= 0 && cycle >= plain_mark && !plain_first.exists(pair)) begin
            plain_first[pair] = cycle;
            plain_first_type[pair] = int'(entry.entry_type);
          end
        end
        if (monitor != null) monitor.entry(cycle, int'(entry.entry_type), addressed);
        note_flow_entry(int'(entry.entry_type), addressed);
        if (int'(entry.entry_type) != 9) continue;
        key = 512 * int'(addressed.dst_fi) + 8 * int'(addressed.src_fi) +
            int'(addressed.traffic_class);
        status_ret_total[key] = status_payload(addressed.payload);
      end
      controls_at[residue]++;
      addressed_at[residue] += addressed_count;
      if (addressed_count >= 3) full_at[residue]++;
    endfunction

    local function void note_hello(ctrl_entry_t entry, longint cycle);
      hello_body_t hello;
      hello = entry.body;
      if (hello_mark >= 0 && hello_active_first < 0 && cycle >= hello_mark &&
          hello.state != LINK_DOWN)
        hello_active_first = cycle;
    endfunction

    // Take the chosen session entries out of a control beat and put due
    // ones into its empty entries, with the beat CRC made good again
    local function logic [255:0] delay_entries(logic [255:0] data, longint cycle);
      bit changed;
      changed = 1'b0;
      for (int k = 0; k < 4; k++) begin
        ctrl_entry_t entry;
        addr_entry_t addressed;
        entry = data[56*k+:56];
        addressed = entry.body;
        if (delay_session_src < 0 || !session_entry(entry)) continue;
        if (int'(addressed.src_fi) != delay_session_src) continue;
        if (delay_session_dst >= 0 && int'(addressed.dst_fi) != delay_session_dst) continue;
        delayed_entry.push_back(entry);
        delayed_due.push_back(cycle + delay_session_cycles);
        entries_delayed++;
        data[56*k+:56] = '0;
        changed = 1'b1;
      end
      for (int k = 0; k < 4; k++) begin
        ctrl_entry_t entry;
        entry = data[56*k+:56];
        if (delayed_entry.size() == 0 || delayed_due[0] > cycle) break;
        if (entry.entry_type != ENTRY_NONE) continue;
        data[56*k+:56] = delayed_entry.pop_front();
        void'(delayed_due.pop_front());
        changed = 1'b1;
      end
      if (changed) data[255:224] = control_crc(data);
      return data;
    endfunction

    // Take out the session entries that a rule names, with the beat CRC
    // made good again
    local function logic [255:0] drop_entries(logic [255:0] data, longint cycle);
      bit changed;
      changed = 1'b0;
      for (int k = 0; k < 4; k++) begin
        ctrl_entry_t entry;
        entry = data[56*k+:56];
        foreach (entry_rules[r]) begin
          if (entry_rules[r].applies_to(entry, cycle)) begin
            data[56*k+:56] = '0;
            entries_dropped++;
            changed = 1'b1;
            break;
          end
        end
      end
      if (changed) data[255:224] = control_crc(data);
      return data;
    endfunction

    // Queue a cell built by the test for the far end
    function void inject_cell(logic [255:0] beats[8]);
      ats_fab_cell_record record;
      record = new();
      record.beats = beats;
      record.cycle = ctrl.cycle;
      injected.push_back(record);
    endfunction

    function int injected_waiting();
      return injected.size();
    endfunction

    // Put the oldest injected cell on the line in eight idle slots, which
    // may hold one control beat between them. The far end frames cells by
    // valid and sop only, so any slot may start it.
    local function void release_injected();
      int slots[$];
      int controls;
      if (injected.size() == 0 || held.size() > 0) return;
      if (line_beat.size() < 9 || line_beat[0].valid) return;
      controls = 0;
      for (int i = 0; i < line_beat.size() && slots.size() < 8; i++) begin
        if (line_beat[i].valid && !line_beat[i].control) return;
        if (!line_beat[i].valid) slots.push_back(i);
        else if (++controls > 1) return;
      end
      if (slots.size() < 8) return;
      foreach (slots[b]) begin
        pcs_beat_t beat;
        beat = '0;
        beat.valid = 1'b1;
        beat.sop = (b == 0);
        beat.data = injected[0].beats[b];
        line_beat[slots[b]] = beat;
        line_tag[slots[b]] = -1;
      end
      void'(injected.pop_front());
      cells_injected++;
    endfunction

    // Put the oldest held cell back on the line once it is due, which is
    // its hold time after it would have left the line. It takes
    // the place of idle beats and starts at a frame residue where the sender
    // has started cells, so the far end sees the sender's phase, and it may
    // hold one control beat as a cell that straddles the control slot does.
    local function void release_held(longint cycle);
      int slots[$];
      int controls;
      ats_fab_cell_record record;
      ats_fab_cell_rule rule;
      if (held.size() == 0 || cycle < held_due[0] || held[0].beats_in < 8) return;
      if (line_beat.size() < 9 || line_beat[0].valid) return;
      if (!start_residue[int'(line_cycle[0]%33)]) return;
      controls = 0;
      for (int i = 0; i < line_beat.size() && slots.size() < 8; i++) begin
        if (line_beat[i].valid && !line_beat[i].control) return;
        if (!line_beat[i].valid) slots.push_back(i);
        else if (++controls > 1) return;
      end
      if (slots.size() < 8) return;
      record = held.pop_front();
      void'(held_due.pop_front());
      rule = held_rule.pop_front();
      foreach (slots[b]) begin
        pcs_beat_t beat;
        beat = '0;
        beat.valid = 1'b1;
        beat.sop = (b == 0);
        beat.data = record.beats[b];
        line_beat[slots[b]] = beat;
        line_tag[slots[b]] = record.tag;
      end
      if (rule != null) rule.released_cycle = cycle;
      if (held.size() == 0) follow_flow = -1;
    endfunction

    local function void count_passed(ats_fab_cell_record record);
      header_fields_t h;
      h = record.header();
      if (h.cell_type == 1 && h.dest < 64) cells_passed_to[h.dest]++;
    endfunction

    // Forget every flow, for a fabric that restarts its sessions
    static function void clear_flows();
      flow_req_total.delete();
      flow_grant_total.delete();
      flow_ret_total.delete();
      flow_cells_sent.delete();
      flow_cells_arrived.delete();
    endfunction

    // Keep a cumulative 14-bit total only when it moves ahead
    static function void advance_total(ref int totals[int], input int key, input int value);
      if (!totals.exists(key) || ((value - totals[key]) & 16'h3FFF) inside {[1 : 8191]})
        totals[key] = value;
    endfunction

    local function void note_flow_entry(int entry_type, addr_entry_t addressed);
      request_payload_t request;
      status_payload_t status;
      grant_payload_t grant;
      int source;
      int destination;
      int key;
      if (entry_type == 10) begin
        source      = int'(addressed.dst_fi);
        destination = int'(addressed.src_fi);
      end else begin
        source      = int'(addressed.src_fi);
        destination = int'(addressed.dst_fi);
      end
      key = 512 * destination + 8 * source + int'(addressed.traffic_class);
      case (entry_type)
        8: begin
          request = addressed.payload;
          advance_total(flow_req_total, key, int'(request.req_total));
        end
        9: begin
          status = addressed.payload;
          advance_total(flow_ret_total, key, int'(status.ret_total));
        end
        10: begin
          grant = addressed.payload;
          advance_total(flow_grant_total, key, int'(grant.grant_total));
        end
        default: ;
      endcase
    endfunction

    local function int status_payload(logic [33:0] payload);
      status_payload_t status;
      status = payload;
      return int'(status.ret_total);
    endfunction

    // Take the beat the sender drives now, and drive the one due at the far end
    function void step();
      pcs_beat_t beat;
      pcs_beat_t out;
      int tag;
      int out_tag;
      bit lock;
      longint cycle;

      cycle = ctrl.cycle;
      beat  = vif.tx_beat;
      tag   = -1;

      // Cell beats and their faults
      if (beat.valid && !beat.control) begin
        if (beat.sop) begin
          header_fields_t h;
          h = decode_header(beat.data[127:0]);
          if (!is_up && cell_listener != null) cell_listener.cell_sent(fi, plane, beat.data[127:0], cycle);
          if (is_up && ats_fab_loop_probe::probe != null)
            ats_fab_loop_probe::probe.cell_sent(fi, beat.data[127:0], cycle);
          current = new();
          current.tag = next_tag++;
          current.cycle = cycle;
          inflight[current.tag] = current;
          cells_in++;
          chunks_in += h.num_chunks;
          if (h.cell_type == 1) begin
            int key;
            key = 512 * h.dest + 8 * h.src_fi + h.traffic_class;
            if (is_up) begin
              if (!flow_cells_sent.exists(key)) flow_cells_sent[key] = 0;
              flow_cells_sent[key]++;
            end else begin
              if (!flow_cells_arrived.exists(key)) flow_cells_arrived[key] = 0;
              flow_cells_arrived[key]++;
            end
          end
          cells_by_class[h.traffic_class]++;
          if (h.cell_type == 2) begin
            mcast_cells_in++;
            mcast_open = !h.seg_end;
            if (h.seg_start) begin
              if (!mcast_segment_lengths.exists(h.seg_len)) mcast_segment_lengths[h.seg_len] = 0;
              mcast_segment_lengths[h.seg_len]++;
            end
          end
          start_residue[int'(cycle%33)] = 1'b1;
          if (log_cells && h.cell_type == 1) begin
            logged_cycle.push_back(cycle);
            logged_flow.push_back(flow_of(h));
            logged_seq.push_back(h.seq);
          end
          action = choose(h, beat.data[159:128]);
          if (action == CELL_DROP) begin
            cells_dropped++;
            report(current, "dropped");
          end else if (action == CELL_CORRUPT) begin
            cells_corrupted++;
            report(current, "corrupted");
          end else if (action == CELL_HOLD) begin
            cells_held++;
            held.push_back(current);
            held_rule.push_back(matched_rule);
            if (matched_rule == null) held_due.push_back(cycle);
            else begin
              held_due.push_back(cycle + matched_rule.hold_cycles + latency);
              if (matched_rule.follow) follow_flow = flow_of(h);
            end
          end
        end
        if (current != null && current.beats_in < 8) begin
          current.beats[current.beats_in] = beat.data;
          tag = current.tag;
          if (action == CELL_DROP) beat = '0;
          else if (action == CELL_HOLD) begin
            beat = '0;
            tag  = -1;
          end else if (action == CELL_CORRUPT && current.beats_in == corrupt_beat)
            beat.data[160] = !beat.data[160];
          current.beats_in++;
          if (current.beats_in == 8) current = null;
        end
      end else if (beat.valid && beat.control) begin
        controls_in++;
        count_entries(beat.data, cycle);
        if (is_up && ats_fab_loop_probe::probe != null)
          ats_fab_loop_probe::probe.control_sent(fi, beat.data, cycle);
        if (entry_rules.size() > 0) beat.data = drop_entries(beat.data, cycle);
        if (delay_session_src >= 0 || delayed_entry.size() > 0)
          beat.data = delay_entries(beat.data, cycle);
        if (corrupt_control_every > 0) begin
          control_countdown++;
          if (control_countdown >= corrupt_control_every) begin
            control_countdown = 0;
            corrupt_controls++;
          end
        end
        if (drop_controls > 0) begin
          drop_controls--;
          controls_dropped++;
          beat = '0;

          // A dropped pause beat leaves an idle cycle inside the cell, which
          // cuts it at the far end
          if (current != null && current.beats_in > 0)
            cut(current, "cut by a dropped control beat");
        end else if (corrupt_controls > 0) begin
          corrupt_controls--;
          controls_corrupted++;
          beat.data[5] = !beat.data[5];
        end
      end

      // Delay line
      line_beat.push_back(beat);
      line_tag.push_back(tag);
      line_cycle.push_back(cycle);
      out = '0;
      out_tag = -1;
      while (line_beat.size() > latency) begin
        void'(line_beat.pop_front());
        void'(line_tag.pop_front());
        void'(line_cycle.pop_front());
      end
      if (line_beat.size() == latency) begin
        release_held(cycle);
        release_injected();
        out = line_beat.pop_front();
        out_tag = line_tag.pop_front();
        void'(line_cycle.pop_front());
      end

      // Lock window, judged at the cycle the far end samples
      lock = locked_at(cycle + 1);
      if (was_locked && !lock && cell_listener != null) cell_listener.link_lost(fi, plane, cycle + 1);
      was_locked = lock;
      if (!lock && out.valid) begin
        beats_blanked++;
        out = '0;
        if (out_tag >= 0 && inflight.exists(out_tag)) cut(inflight[out_tag], "cut by lock loss");
      end
      if (out.valid) beats_out++;

      // Time what reaches an FI by the cycle it samples the beat, one after this
      if (!is_up && out.valid && out.control && ats_fab_loop_probe::probe != null)
        ats_fab_loop_probe::probe.control_arrived(fi, out.data, cycle + 1);
      if (out_tag >= 0 && inflight.exists(out_tag)) begin
        if (inflight[out_tag].beats_out == 0) inflight[out_tag].first_out = cycle + 1;
        inflight[out_tag].beats_out++;
        if (inflight[out_tag].beats_out == 8) begin
          if (inflight[out_tag].fault == "") begin
            count_passed(inflight[out_tag]);
            if (is_up && cell_listener != null)
              cell_listener.cell_arrived(fi, plane, inflight[out_tag], cycle);
            if (!is_up && ats_fab_loop_probe::probe != null)
              ats_fab_loop_probe::probe.cell_arrived(fi, inflight[out_tag], inflight[out_tag].first_out);
          end
          inflight.delete(out_tag);
        end
      end
      vif.rx_beat <= out;
      vif.rx_lock <= lock;
    endfunction

    task run();
      vif.rx_beat <= '0;
      vif.rx_lock <= locked_at(ctrl.cycle + 1);
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask

    function string counts();
      return $sformatf(
          "%s: %0d cells in, %0d dropped, %0d corrupted, %0d cut; %0d control beats, %0d dropped, %0d corrupted; %0d beats blanked",
          name,
          cells_in,
          cells_dropped,
          cells_corrupted,
          cells_cut,
          controls_in,
          controls_dropped,
          controls_corrupted,
          beats_blanked
      );
    endfunction
  endclass

endpackage
