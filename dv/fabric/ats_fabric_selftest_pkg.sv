// Fabric testbench self-test models

package ats_fabric_selftest_pkg;
  import ats_pkg::*;
  import ats_fabric_pkg::*;
  import ats_fabric_bfm_pkg::*;
  import ats_fabric_sb_pkg::*;

  typedef enum int {
    PLANT_NONE,
    PLANT_CORRUPT,
    PLANT_DROP,
    PLANT_DUPLICATE,
    PLANT_SWAP,
    PLANT_PORT,
    PLANT_USER,
    PLANT_FI,
    PLANT_EXPOSED_DROP
  } plant_e;

  // Store-and-forward stand-in for the fabric, built on the drop and delivery
  // rules read from the raw transfers, with one planted fault at a time
  class ats_fab_loopback extends ats_fab_egress_listener;
    ats_fab_model config_model;
    ats_fab_host_source out[$];
    int drops[8];
    int forwarded;
    plant_e plant;
    int plant_at;
    ats_fab_raw_packet held;
    int held_target;
    ats_fab_raw_packet planted_packet;

    function new(ats_fab_model config_model);
      this.config_model = config_model;
      plant = PLANT_NONE;
      plant_at = -1;
      held_target = -1;
    endfunction

    function void packet_received(ats_fab_rx_packet rx);
      int dest;
      bit mcast;
      int targets[$];
      dest  = int'(rx.user[15:4]);
      mcast = rx.user[3];

      // Drop rules, from the transfers as seen
      if (rx.keep_zero || rx.keep_hole || rx.mid_partial || rx.length < 64 || rx.length > 9216 ||
          (!mcast && dest >= config_model.num_fi)) begin
        drops[rx.fi]++;
        return;
      end
      if (!mcast) targets.push_back(dest);
      else if (config_model.group_members.exists(dest))
        for (int fi = 0; fi < config_model.num_fi; fi++)
        if (config_model.group_members[dest][fi]) targets.push_back(fi);

      foreach (targets[i]) begin
        int fi;
        int port;
        logic [15:0] user;
        ats_fab_raw_packet copy;
        fi   = targets[i];
        port = int'(config_model.port_map[fi][2*rx.port+:2]);
        user = {4'h0, mcast, 2'(rx.port), 6'(rx.fi), rx.user[2:0]};
        if (forwarded == plant_at) begin
          case (plant)
            PLANT_USER: user[9] = !user[9];
            PLANT_PORT: port = (port + 1) % PORTS;
            PLANT_FI: fi = (fi + 1) % config_model.num_fi;
            default: ;
          endcase
        end
        copy = new(rx, user);
        if (forwarded == plant_at) begin
          case (plant)
            PLANT_CORRUPT: copy.raw_data[0][100] = !copy.raw_data[0][100];
            PLANT_DROP, PLANT_EXPOSED_DROP: begin
              planted_packet = copy;
              forwarded++;
              continue;
            end
            PLANT_DUPLICATE: out[fi*PORTS+port].send(copy);
            PLANT_SWAP: begin
              held = copy;
              held_target = fi * PORTS + port;
              forwarded++;
              continue;
            end
            default: ;
          endcase
        end
        out[fi*PORTS+port].send(copy);
        if (held != null && held_target == fi * PORTS + port) begin
          out[held_target].send(held);
          held = null;
        end
        forwarded++;
      end
    endfunction
  endclass

  // Framed beat source standing in for a chip's link transmitter
  class ats_fab_pcs_sender;
    virtual ats_pcs_if vif;
    virtual ats_fabric_ctrl_if ctrl;
    ats_fab_random rng;
    int phase;
    longint origin;
    int cells_to_send;
    int straddle_every;
    int next_seq;
    int extra_control_permille;

    // With session_src set, entry 0 of every session_every-th control beat
    // is a session entry from that FI to FI 1 with session_flags, numbered
    // in its payload
    int session_src;
    int session_every;
    logic [2:0] session_flags;
    int sessions_sent;
    longint session_sent_at[int];

    logic [255:0] cell_data[8];
    int cell_beat;
    int cells_sent;
    int controls_sent;
    pcs_beat_t sent_beat[longint];

    function new(virtual ats_pcs_if vif, virtual ats_fabric_ctrl_if ctrl, int phase,
                 longint unsigned seed);
      this.vif = vif;
      this.ctrl = ctrl;
      this.phase = phase;
      rng = new(seed);
      cell_beat = -1;
      extra_control_permille = 100;
      session_src = -1;
      session_every = 1;
      session_flags = 3'b001;
    endfunction

    function logic [255:0] control_beat();
      logic [255:0] data;
      data = '0;
      for (int k = 0; k < 4; k++) begin
        logic [55:0] entry;
        entry = {4'(rng.range(0, 11)), 20'(rng.next()), rng.next()};
        data[56*k+:56] = entry;
      end
      if (session_src >= 0 && controls_sent % session_every == 0) begin
        addr_entry_t session;
        session = '0;
        session.dst_fi = 6'd1;
        session.src_fi = 6'(session_src);
        session.flags = session_flags;
        session.payload = 34'(sessions_sent);
        data[55:0] = {ENTRY_STATUS, 52'(session)};
        session_sent_at[sessions_sent] = ctrl.cycle;
        sessions_sent++;
      end
      data[255:224] = control_crc(data);
      return data;
    endfunction

    // A cell_data with a valid header; some hold a tail and the next head
    function void make_cell();
      logic [127:0] h;
      int chunks;
      bit straddle;
      straddle = straddle_every > 0 && (cells_sent % straddle_every) == straddle_every - 1;
      h = '0;
      h[1:0] = 2'd1;
      h[4:2] = 3'(rng.range(0, 7));
      h[10:5] = 6'(rng.range(0, 3));
      h[12:11] = 2'(rng.range(0, 3));
      h[24:13] = 12'(rng.range(0, 3));
      h[36:25] = 12'(next_seq);
      next_seq = (next_seq + 1) % 4096;
      if (straddle) begin
        h[48] = 1'b1;
        h[52:49] = 4'd10;
        h[55:53] = 3'd1;
        h[59:56] = 4'd5;
        h[63:60] = 4'd7;
      end else begin
        chunks = rng.range(1, 15);
        h[48] = 1'b0;
        h[52:49] = 4'(chunks);
        h[55:53] = 3'd1;
        h[59:56] = 4'(chunks - 1);
        h[63:60] = 4'(rng.range(0, 15));
      end
      cell_data[0] = {rng.next(), rng.next(), rng.next(), rng.next(), h};
      for (int b = 1; b < 8; b++) for (int w = 0; w < 8; w++) cell_data[b][32*w+:32] = rng.next();
      cell_data[0][127:96] = cell_crc(cell_data);
    endfunction

    function void step();
      pcs_beat_t beat;
      int frame_cycle;
      beat = '0;
      frame_cycle = int'((ctrl.cycle - origin) % 33);
      if (ctrl.cycle >= origin) begin
        if (frame_cycle == 32) begin
          beat.valid = 1'b1;
          beat.control = 1'b1;
          beat.sop = 1'b1;
          beat.data = control_beat();
          controls_sent++;
        end else if (cell_beat >= 0) begin
          beat.valid = 1'b1;
          beat.data  = cell_data[cell_beat];
          cell_beat  = (cell_beat == 7) ? -1 : cell_beat + 1;
        end else if (frame_cycle % 8 == phase && cells_to_send > 0) begin
          make_cell();
          cells_to_send--;
          cells_sent++;
          beat.valid = 1'b1;
          beat.sop   = 1'b1;
          beat.data  = cell_data[0];
          cell_beat  = 1;
        end else if (rng.chance(extra_control_permille)) begin
          beat.valid = 1'b1;
          beat.control = 1'b1;
          beat.sop = 1'b1;
          beat.data = control_beat();
          controls_sent++;
        end
      end
      if (beat.valid) sent_beat[ctrl.cycle] = beat;
      vif.tx_beat <= beat;
    endfunction

    task run();
      vif.tx_beat <= '0;
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask
  endclass

  // Link receiver: frames cells from the bits and checks their CRCs. An idle
  // cycle, a second control beat, a sop or lock loss cuts a cell.
  class ats_fab_pcs_receiver;
    virtual ats_pcs_if vif;
    virtual ats_fabric_ctrl_if ctrl;
    logic [255:0] cell_data[8];
    int cell_beat;
    int cell_controls;
    int cells_good;
    int cells_bad_crc;
    int cells_cut;
    int controls_good;
    int controls_bad_crc;
    int stray_beats;
    logic [127:0] good_headers[$];
    longint good_cycles[$];
    pcs_beat_t seen_beat[longint];
    bit seen_lock[longint];

    function new(virtual ats_pcs_if vif, virtual ats_fabric_ctrl_if ctrl);
      this.vif  = vif;
      this.ctrl = ctrl;
      cell_beat = -1;
    endfunction

    function void step();
      pcs_beat_t beat;
      beat = vif.rx_beat;
      seen_lock[ctrl.cycle] = vif.rx_lock;
      if (beat.valid) seen_beat[ctrl.cycle] = beat;
      if (!vif.rx_lock) begin
        if (cell_beat >= 0) cells_cut++;
        cell_beat = -1;
        return;
      end
      if (!beat.valid) begin
        if (cell_beat >= 0) cells_cut++;
        cell_beat = -1;
        return;
      end
      if (beat.control) begin
        if (beat.data[255:224] == control_crc(beat.data)) controls_good++;
        else controls_bad_crc++;
        if (cell_beat >= 0) begin
          cell_controls++;
          if (cell_controls > 1) begin
            cells_cut++;
            cell_beat = -1;
          end
        end
        return;
      end
      if (beat.sop) begin
        if (cell_beat >= 0) cells_cut++;
        cell_beat = 0;
        cell_controls = 0;
      end else if (cell_beat < 0) begin
        stray_beats++;
        return;
      end
      cell_data[cell_beat] = beat.data;
      cell_beat++;
      if (cell_beat == 8) begin
        if (cell_data[0][127:96] == cell_crc(cell_data)) begin
          cells_good++;
          good_headers.push_back(cell_data[0][127:0]);
          good_cycles.push_back(ctrl.cycle);
        end else cells_bad_crc++;
        cell_beat = -1;
      end
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        step();
      end
    endtask
  endclass

  // Hand-computed cases for the reference model, one per line
  class ats_fab_model_cases;
    int errors;
    int cases;

    local function void fail(int line, string text);
      errors++;
      $display("MODEL CASE line %0d: %s", line, text);
    endfunction

    static function packet_kind_e kind_of(string name, output bit ok);
      ok = 1'b1;
      case (name)
        "good": return PKT_GOOD;
        "short": return PKT_SHORT;
        "long": return PKT_LONG;
        "keep_zero": return PKT_KEEP_ZERO;
        "keep_hole": return PKT_KEEP_HOLE;
        "mid_partial": return PKT_MID_PARTIAL;
        "bad_dest": return PKT_BAD_DEST;
        default: begin
          ok = 1'b0;
          return PKT_GOOD;
        end
      endcase
    endfunction

    // Split a line into words
    static function void words_of(string text, ref string words[$]);
      string word;
      words.delete();
      word = "";
      for (int i = 0; i < text.len(); i++) begin
        byte c;
        c = text[i];
        if (c == 8'd35) break;
        if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else word = {word, string'(c)};
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    function int run(string path);
      int file;
      int line;
      string text;
      string words[$];
      ats_fab_model model;
      ats_fab_scoreboard sb;
      file = $fopen(path, "r");
      if (file == 0) begin
        fail(0, $sformatf("cannot open %s", path));
        return errors;
      end
      model = new(4, 4);
      sb = new("cases", model);
      line = 0;
      while ($fgets(
          text, file
      ) > 0) begin
        line++;
        words_of(text, words);
        if (words.size() == 0) continue;
        case (words[0])
          "num_fi": model.num_fi = words[1].atoi();
          "port_map": model.port_map[words[1].atoi()] = 8'(words[2].atohex());
          "group":
          model.group_members[words[1].atoi()] = {32'(words[3].atohex()), 32'(words[2].atohex())};
          "packet": check_packet(line, model, words);
          "cells": check_cells(line, model, words);
          "oq": check_oq(line, sb, words);
          default: fail(line, $sformatf("unknown line '%s'", words[0]));
        endcase
      end
      $fclose(file);
      return errors;
    endfunction

    // packet SRC_FI SRC_PORT CLASS u|m DEST LENGTH KIND -> drop | FI:PORT ...
    local function void check_packet(int line, ats_fab_model model, ref string words[$]);
      ats_fab_packet pkt;
      packet_kind_e kind;
      string reason;
      int fis[$];
      string got;
      string want;
      bit ok;
      if (words.size() < 10 || words[8] != "->") begin
        fail(line, "malformed packet line");
        return;
      end
      kind = kind_of(words[7], ok);
      if (!ok) begin
        fail(line, $sformatf("unknown kind %s", words[7]));
        return;
      end
      pkt = new(
          words[1].atoi(),
          words[2].atoi(),
          words[3].atoi(),
          words[4] == "m",
          words[5].atoi(),
          words[6].atoi(),
          kind
      );
      got = "";
      if (!model.accepts(pkt, reason)) got = "drop";
      else begin
        model.targets(pkt, fis);
        foreach (fis[i])
        got = {
          got,
          (i > 0) ? " " : "",
          $sformatf("%0d:%0d", fis[i], model.egress_port(fis[i], pkt.src_port))
        };
        if (fis.size() == 0) got = "none";
      end
      want = "";
      for (int i = 9; i < words.size(); i++) want = {want, (i > 9) ? " " : "", words[i]};
      cases++;
      if (got != want) fail(line, $sformatf("model gives '%s', case expects '%s'", got, want));
    endfunction

    // cells LENGTH ... -> COUNT
    local function void check_cells(int line, ats_fab_model model, ref string words[$]);
      int lengths[$];
      int i;
      i = 1;
      while (i < words.size() && words[i] != "->") begin
        lengths.push_back(words[i].atoi());
        i++;
      end
      if (i + 1 >= words.size()) begin
        fail(line, "malformed cells line");
        return;
      end
      cases++;
      if (model.cells_for(lengths) != words[i+1].atoi())
        fail(line, $sformatf(
             "model gives %0d cells, case expects %s", model.cells_for(lengths), words[i+1]));
    endfunction

    // oq DONE_CYCLE LENGTH -> IDEAL_LATENCY, all to FI 0 port 0 in order
    local function void check_oq(int line, ats_fab_scoreboard sb, ref string words[$]);
      ats_fab_packet pkt;
      if (words.size() != 5 || words[3] != "->") begin
        fail(line, "malformed oq line");
        return;
      end
      pkt = new(1, 0, 0, 1'b0, 0, words[2].atoi());
      pkt.done_cycle = words[1].atoi();
      sb.packet_sent(pkt);
      cases++;
      if (sb.copies[pkt.id][0].ideal_latency != words[4].atoi())
        fail(line, $sformatf(
             "ideal switch gives %0d cycles, case expects %s",
             sb.copies[pkt.id][0].ideal_latency,
             words[4]
             ));
    endfunction
  endclass

endpackage
