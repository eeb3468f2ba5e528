module aw_top_cov (
    aw_ctl_if ctl,
    aw_axis_if fa_if,
    aw_axis_if fb_if,
    aw_axis_if rr_if,
    aw_axis_if ord_if,
    aw_axis_if exe_if,
    aw_axis_if me_if,
    aw_axis_if ses_if,
    aw_axis_if rtx_if,
    aw_apb_if apb_if,
    aw_commit_if cm_if
);
  localparam int CHANNELS = 32;
  localparam int CLIENTS = 64;
  localparam int SESSIONS = 64;
  localparam int CLASSES = 8;
  localparam int WINDOW = 1024;
  localparam longint FORGED_WAIT = 8192;
  localparam longint HISTORY = 65536;

  localparam bit [2:0] OP_QUOTE = 3'd1;
  localparam bit [7:0] REASON_QUOTE = 8'h06;
  localparam bit [7:0] REASON_STALE = 8'h08;
  localparam bit [7:0] REASON_EXPOSURE = 8'h0C;
  localparam bit [7:0] EVENT_RESYNC = 8'h04;
  localparam bit [7:0] CAUSE_WATERMARK = 8'h06;

  typedef bit [7:0] frame_bytes_t[64];

  // requirements corner cases
  covergroup cg_corner with function sample (int corner);
    option.per_instance = 1;
    cp_corner: coverpoint corner {
      bins session_change_in_recovery = {1};
      bins watermark_resync_in_merge = {2};
      bins order_at_quote_cross = {3};
      bins order_at_gap_threshold = {4};
      bins release_and_reserve_at_limit = {5};
      bins forged_far_future_one_line = {6};
    }
  endgroup

  covergroup cg_kill with function sample (bit [7:0] scope, bit [7:0] cause);
    option.per_instance = 1;
    cp_kill: coverpoint {scope[1:0], cause[2:0]} {
      bins global_apb = {5'b00_001};
      bins client_apb = {5'b01_001};
      bins channel_apb = {5'b10_001};
      bins instrument_apb = {5'b11_001};
      bins global_pin0 = {5'b00_010};
      bins client_pin0 = {5'b01_010};
      bins channel_pin0 = {5'b10_010};
      bins instrument_pin0 = {5'b11_010};
      bins global_pin1 = {5'b00_011};
      bins client_pin1 = {5'b01_011};
      bins channel_pin1 = {5'b10_011};
      bins instrument_pin1 = {5'b11_011};
      bins global_lines_down = {5'b00_100};
      bins client_reject_rate = {5'b01_101};
      bins global_reset = {5'b00_110};
    }
  endgroup

  covergroup cg_reject with function sample (bit [7:0] reason);
    option.per_instance = 1;
    cp_reason: coverpoint reason {
      bins malformed = {8'h01};
      bins session = {8'h02};
      bins killed = {8'h03};
      bins unknown = {8'h04};
      bins halted = {8'h05};
      bins quote = {8'h06};
      bins epoch = {8'h07};
      bins stale = {8'h08};
      bins collar = {8'h09};
      bins max_qty = {8'h0A};
      bins rate = {8'h0B};
      bins exposure = {8'h0C};
    }
  endgroup

  covergroup cg_resync with function sample (bit [7:0] cause);
    option.per_instance = 1;
    cp_cause: coverpoint cause {
      bins retries_exhausted = {1};
      bins gap_too_large = {2};
      bins no_gap_slot = {3};
      bins hole_records = {4};
      bins accepted_claim = {5};
      bins watermark = {6};
      bins lines_below_e = {7};
    }
  endgroup

  covergroup cg_counter with function sample (int index);
    option.per_instance = 1;
    cp_counter: coverpoint index {bins counter[] = {[0 : 63]};}
  endgroup

  covergroup cg_event with function sample (bit [7:0] code);
    option.per_instance = 1;
    cp_code: coverpoint code {
      bins kill_latched = {8'h01};
      bins rearm_accepted = {8'h02};
      bins rearm_refused = {8'h03};
      bins resync = {8'h04};
      bins line_down = {8'h05};
      bins line_up = {8'h06};
      bins gap_declared = {8'h07};
      bins gap_closed = {8'h08};
      bins report_refused = {8'h09};
      bins mass_cancel_sent = {8'h0A};
      bins hole_not_recorded = {8'h0B};
    }
  endgroup

  covergroup cg_threshold with function sample (int crossing);
    option.per_instance = 1;
    cp_crossing: coverpoint crossing {
      bins class_threshold[] = {[0 : 7]};
      bins line_timeout_a = {8};
      bins line_timeout_b = {9};
      bins line_timeout_stale = {10};
    }
  endgroup

  covergroup cg_stall with function sample (int output_port);
    option.per_instance = 1;
    cp_output: coverpoint output_port {
      bins m_me = {0};
      bins m_ses = {1};
      bins m_rtx = {2};
    }
  endgroup

  covergroup cg_reset with function sample (int step);
    option.per_instance = 1;
    cp_step: coverpoint step {
      bins reset_in_traffic = {0};
      bins apb_access_first_cycle = {1};
      bins stream_offered_first_cycle = {2};
    }
  endgroup

  cg_corner corner_cov = new;
  cg_kill kill_cov = new;
  cg_reject reject_cov = new;
  cg_resync resync_cov = new;
  cg_counter counter_cov = new;
  cg_event event_cov = new;
  cg_threshold threshold_cov = new;
  cg_stall stall_cov = new;
  cg_reset reset_cov = new;

  // register shadows
  bit [31:0] class_thresh[CLASSES];
  bit [31:0] line_timeout;
  bit [15:0] inst_addr;
  bit [10:0] inst_cfg;
  bit [5:0] session_client[SESSIONS];
  bit [31:0] limit_lo_held;
  bit [63:0] limit[CLIENTS];
  int inst_class[int];
  int inst_chan[int];

  // feed state seen on the lines
  bit [31:0] chan_session[CHANNELS];
  bit [63:0] chan_max_seq[CHANNELS];
  bit chan_seen[CHANNELS];
  bit [63:0] line_max_seq[2][CHANNELS];
  bit line_seen[2][CHANNELS];
  longint last_reveal[CHANNELS];
  longint last_frame[CHANNELS];
  bit [3:0] chan_epoch[CHANNELS];

  // outstanding request per channel
  bit rtx_open[CHANNELS];
  bit [31:0] rtx_session[CHANNELS];
  bit [63:0] rtx_first[CHANNELS];
  bit [63:0] rtx_last[CHANNELS];
  bit [3:0] rtx_epoch[CHANNELS];
  bit rtx_other_session[CHANNELS];
  bit rtx_merging[CHANNELS];
  bit resync_in_merge[CHANNELS];
  bit watermark_resync[CHANNELS];

  // forged candidates
  int forged_chan[$];
  int forged_line[$];
  bit [63:0] forged_seq[$];
  longint forged_deadline[$];

  // exposure shadow
  bit [63:0] exposure[CLIENTS];
  longint release_cycle[$];
  int release_client[$];
  bit [63:0] release_amount[$];
  int same_cycle_client[longint];
  longint same_cycle_keys[$];

  // quote commits by cycle
  int quote_inst[longint][$];
  longint quote_cycles[$];

  // event ring reads
  bit evt_code_valid;
  bit evt_data_valid;
  bit evt_done;
  bit [7:0] evt_code;
  bit [31:0] evt_data;

  // stream capture
  frame_bytes_t line_bytes[3];
  int line_beats[3];
  bit line_error[3];
  frame_bytes_t me_bytes;
  int me_beats;
  frame_bytes_t ses_bytes;
  int ses_beats;
  frame_bytes_t rtx_bytes;
  int rtx_beats;
  frame_bytes_t exe_bytes;
  int exe_beats;
  bit exe_keep_bad;

  bit rst_seen;
  int edges_since_release = 2;
  bit rst_n_last;
  bit traffic_last;

  function automatic bit [63:0] field(frame_bytes_t bytes, int offset, int size);
    bit [63:0] value = '0;
    for (int i = size - 1; i >= 0; i--) value = (value << 8) | 64'(bytes[offset+i]);
    return value;
  endfunction

  function automatic void capture(ref frame_bytes_t bytes, input int beat, input bit [63:0] data);
    if (beat < 8) for (int i = 0; i < 8; i++) bytes[beat*8+i] = data[8*i+:8];
  endfunction

  // cycle of a decision time; ptp_time steps 2.56 ns per cycle from ps_base
  function automatic longint cycle_of(longint unsigned time_ns);
    longint unsigned ps = time_ns * 1000;
    longint unsigned cycle;
    if (ps < ctl.ps_base) return -1;
    cycle = (ps - ctl.ps_base + 2559) / 2560;
    if ((ctl.ps_base + cycle * 2560) / 1000 != time_ns) return -1;
    return longint'(cycle);
  endfunction

  function automatic void clear_state();
    foreach (class_thresh[k]) class_thresh[k] = 32'd1_000_000;
    line_timeout = 32'd1_000_000;
    inst_addr = '0;
    inst_cfg = '0;
    limit_lo_held = '0;
    foreach (session_client[s]) session_client[s] = '0;
    foreach (limit[c]) limit[c] = '0;
    foreach (exposure[c]) exposure[c] = '0;
    inst_class.delete();
    inst_chan.delete();
    for (int c = 0; c < CHANNELS; c++) begin
      chan_seen[c] = 0;
      line_seen[0][c] = 0;
      line_seen[1][c] = 0;
      last_reveal[c] = -1;
      last_frame[c] = -1;
      rtx_open[c] = 0;
      resync_in_merge[c] = 0;
      watermark_resync[c] = 0;
    end
    forged_chan.delete();
    forged_line.delete();
    forged_seq.delete();
    forged_deadline.delete();
    release_cycle.delete();
    release_client.delete();
    release_amount.delete();
    same_cycle_client.delete();
    same_cycle_keys.delete();
    quote_inst.delete();
    quote_cycles.delete();
    evt_code_valid = 0;
    evt_data_valid = 0;
    evt_done = 0;
    for (int l = 0; l < 3; l++) line_beats[l] = 0;
    me_beats = 0;
    ses_beats = 0;
    rtx_beats = 0;
    exe_beats = 0;
  endfunction

  function automatic void check_merge_corner(int c);
    if (resync_in_merge[c] && watermark_resync[c]) corner_cov.sample(2);
  endfunction

  // feed frames on lines A, B and recovery
  function automatic void feed_frame(int line, frame_bytes_t bytes, int beats, longint cycle);
    int offset = (bytes[12] == 8'h81 && bytes[13] == 8'h00) ? 4 : 0;
    int chan;
    bit [31:0] session;
    bit [63:0] seq;
    if (beats * 8 < 58 + offset || bytes[42+offset] != 8'd1) return;
    chan = bytes[43+offset];
    if (chan >= CHANNELS) return;
    session = 32'(field(bytes, 46 + offset, 4));
    seq = field(bytes, 50 + offset, 8);

    if (line == 2) begin
      if (rtx_open[chan] && session == rtx_session[chan] && seq >= rtx_first[chan] && seq <= rtx_last[chan])
        rtx_merging[chan] = 1;
      return;
    end

    if (rtx_open[chan] && session != rtx_session[chan]) rtx_other_session[chan] = 1;

    // a confirming copy on the other line ends a forged candidate
    for (int i = forged_chan.size() - 1; i >= 0; i--)
      if (forged_chan[i] == chan && forged_line[i] != line && seq + WINDOW >= forged_seq[i]) begin
        forged_chan.delete(i);
        forged_line.delete(i);
        forged_seq.delete(i);
        forged_deadline.delete(i);
      end

    if (!chan_seen[chan] || session != chan_session[chan]) begin
      chan_seen[chan] = 1;
      chan_session[chan] = session;
      chan_max_seq[chan] = seq;
      line_seen[0][chan] = 0;
      line_seen[1][chan] = 0;
    end else if (chan_max_seq[chan] < ~64'(WINDOW) && seq >= chan_max_seq[chan] + WINDOW) begin
      if (!line_seen[1-line][chan] || seq >= line_max_seq[1-line][chan] + WINDOW) begin
        forged_chan.push_back(chan);
        forged_line.push_back(line);
        forged_seq.push_back(seq);
        forged_deadline.push_back(cycle + FORGED_WAIT);
      end
      return;
    end else if (seq > chan_max_seq[chan]) begin
      if (seq > chan_max_seq[chan] + 1) last_reveal[chan] = longint'(ctl.ptp_time);
      chan_max_seq[chan] = seq;
    end
    if (!line_seen[line][chan] || seq > line_max_seq[line][chan]) line_max_seq[line][chan] = seq;
    line_seen[line][chan] = 1;
    last_frame[chan] = longint'(ctl.ptp_time);
  endfunction

  function automatic void rtx_frame(frame_bytes_t bytes, int beats);
    int chan = bytes[43];
    bit [63:0] count = field(bytes, 44, 2);
    if (beats != 8 || chan >= CHANNELS || count == 0) return;
    rtx_open[chan] = 1;
    rtx_session[chan] = 32'(field(bytes, 46, 4));
    rtx_first[chan] = field(bytes, 50, 8);
    rtx_last[chan] = rtx_first[chan] + count - 1;
    rtx_epoch[chan] = chan_epoch[chan];
    rtx_other_session[chan] = 0;
    rtx_merging[chan] = 0;
  endfunction

  function automatic void commit_record(longint cycle);
    int chan = cm_if.chan;
    if (cm_if.op == OP_QUOTE) begin
      if (!quote_inst.exists(cycle)) quote_cycles.push_back(cycle);
      quote_inst[cycle].push_back(int'(cm_if.inst));
    end
    if (rtx_open[chan]) begin
      if (cm_if.epoch != rtx_epoch[chan]) begin
        if (rtx_other_session[chan]) corner_cov.sample(1);
        if (rtx_merging[chan]) begin
          resync_in_merge[chan] = 1;
          check_merge_corner(chan);
        end
        rtx_open[chan] = 0;
      end else if (cm_if.seq >= rtx_last[chan]) rtx_open[chan] = 0;
    end
    chan_epoch[chan] = cm_if.epoch;
  endfunction

  // releases applied up to an cycle, in cycle order
  function automatic void apply_releases(longint cycle);
    while (release_cycle.size() != 0 && release_cycle[0] <= cycle) begin
      int client = release_client[0];
      if (release_amount[0] <= exposure[client]) exposure[client] -= release_amount[0];
      release_cycle.pop_front();
      release_client.pop_front();
      release_amount.pop_front();
    end
  endfunction

  function automatic void exe_report(frame_bytes_t bytes, int beats, bit keep_bad, longint cycle);
    int client = bytes[2];
    bit zero = 1;
    for (int i = 3; i < 8; i++) if (bytes[i] != 0) zero = 0;
    if (beats != 4 || keep_bad || bytes[0] != 8'h30 || bytes[1] != 8'd32 || client >= CLIENTS || !zero)
      return;
    release_cycle.push_back(cycle + 6);
    release_client.push_back(client);
    release_amount.push_back(field(bytes, 8, 8));
    same_cycle_client[cycle+6] = client;
    same_cycle_keys.push_back(cycle + 6);
  endfunction

  // order outcomes against the decision time they carry
  function automatic void order_outcome(bit accepted, bit [7:0] reason, int inst, int client, bit [63:0] notional,
                                        longint unsigned decided);
    longint sample_cycle = cycle_of(decided);
    longint decision = sample_cycle + 8;
    int quoted[$];
    int chan;
    int cls;
    longint age;
    longint threshold;
    if (sample_cycle < 0) return;

    // quote written in the order's sample cycle
    if (!accepted && reason == REASON_QUOTE && quote_inst.exists(sample_cycle + 1)) begin
      quoted = quote_inst[sample_cycle+1];
      foreach (quoted[i]) if (quoted[i] == inst) corner_cov.sample(3);
    end

    // release and reservation of one client at one decision point
    if (accepted || reason == REASON_EXPOSURE) begin
      bit [63:0] prior;
      bit same = same_cycle_client.exists(decision) && same_cycle_client[decision] == client;
      if (accepted) begin
        apply_releases(decision - 1);
        prior = exposure[client];
        apply_releases(decision);
        if (same && {1'b0, prior} + {1'b0, notional} > {1'b0, limit[client]}) corner_cov.sample(5);
        exposure[client] += notional;
      end else if (same) corner_cov.sample(5);
    end

    // threshold crossings seen by orders
    if (!inst_class.exists(inst)) return;
    chan = inst_chan[inst];
    cls = inst_class[inst];
    if (!accepted && reason == REASON_STALE && last_frame[chan] >= 0 &&
        longint'(decided) - last_frame[chan] >= longint'(line_timeout))
      threshold_cov.sample(10);
    if (last_reveal[chan] < 0) return;
    age = longint'(decided) - last_reveal[chan];
    threshold = (class_thresh[cls] < 1000) ? 1000 : longint'(class_thresh[cls]);
    if (!accepted && reason == REASON_STALE && age >= threshold && age < threshold + 3) begin
      threshold_cov.sample(cls);
      corner_cov.sample(4);
    end
  endfunction

  function automatic void me_message(frame_bytes_t bytes, int beats);
    if (beats != 8) return;
    if (bytes[0] == 8'h10) kill_cov.sample(bytes[2], bytes[3]);
    else if (bytes[0] >= 8'd1 && bytes[0] <= 8'd3)
      order_outcome(1, 8'h00, int'(field(bytes, 4, 4)), bytes[32], field(bytes, 48, 8), field(bytes, 40, 8));
  endfunction

  function automatic void ses_message(frame_bytes_t bytes, int beats, bit [5:0] session);
    if (beats != 4 || bytes[0] != 8'h20) return;
    reject_cov.sample(bytes[2]);
    order_outcome(0, bytes[2], int'(field(bytes, 4, 4)), session_client[session], '0, field(bytes, 16, 8));
  endfunction

  function automatic void event_entry();
    if (!evt_code_valid || !evt_data_valid || evt_done) return;
    evt_done = 1;
    if (evt_code == EVENT_RESYNC) begin
      resync_cov.sample(evt_data[15:8]);
      if (evt_data[15:8] == CAUSE_WATERMARK) begin
        watermark_resync[evt_data[4:0]] = 1;
        check_merge_corner(int'(evt_data[4:0]));
      end
    end
    if (evt_code == 8'h05 && evt_data[1:0] == 2'd0) threshold_cov.sample(8);
    if (evt_code == 8'h05 && evt_data[1:0] == 2'd1) threshold_cov.sample(9);
  endfunction

  function automatic void apb_write(bit [15:0] addr, bit [31:0] data);
    if (addr == 16'h0020) line_timeout = data;
    if (addr == 16'h0080) inst_addr = data[15:0];
    if (addr == 16'h0098) inst_cfg = data[10:0];
    if (addr == 16'h009C && data == 32'd2) begin
      inst_class[int'(inst_addr)] = int'(inst_cfg[10:8]);
      inst_chan[int'(inst_addr)] = int'(inst_cfg[4:0]);
    end
    if (addr == 16'h009C && data == 32'd3) begin
      inst_class.delete(int'(inst_addr));
      inst_chan.delete(int'(inst_addr));
    end
    if (addr >= 16'h0400 && addr < 16'h0480 && addr[3:0] == 4'h8) class_thresh[addr[6:4]] = data;
    if (addr >= 16'h0800 && addr < 16'h0900 && addr[1:0] == 2'd0) session_client[addr[7:2]] = data[5:0];
    if (addr >= 16'h2000 && addr < 16'h2400 && addr[3:0] == 4'h0) limit_lo_held = data;
    if (addr >= 16'h2000 && addr < 16'h2400 && addr[3:0] == 4'h4) limit[addr[9:4]] = {data, limit_lo_held};
    if (addr == 16'h0A14) begin
      evt_code_valid = 0;
      evt_data_valid = 0;
      evt_done = 0;
    end
  endfunction

  function automatic void apb_read(bit [15:0] addr, bit [31:0] data);
    if (addr >= 16'h0100 && addr < 16'h0200 && addr[1:0] == 2'd0 && data != 0) counter_cov.sample(int'(addr[7:2]));
    if (addr == 16'h0A0C) begin
      evt_code = data[7:0];
      evt_code_valid = 1;
      event_cov.sample(data[7:0]);
      event_entry();
    end
    if (addr == 16'h0A10) begin
      evt_data = data;
      evt_data_valid = 1;
      event_entry();
    end
  endfunction

  initial clear_state();

  always @(posedge ctl.clk) begin
    longint cycle;
    bit traffic;
    cycle = longint'(ctl.cycle);
    traffic = fa_if.tvalid || fb_if.tvalid || rr_if.tvalid || ord_if.tvalid || exe_if.tvalid || me_if.tvalid ||
        ses_if.tvalid || rtx_if.tvalid;

    // reset in traffic and the first cycle after it
    if (ctl.rst_n === 1'b0) begin
      if (rst_n_last === 1'b1 && traffic_last) reset_cov.sample(0);
      rst_seen = 1;
      edges_since_release = 0;
      clear_state();
    end else if (ctl.rst_n === 1'b1 && rst_seen && edges_since_release < 2) begin
      // the release lands between edges, so the first whole cycle after it ends at the second edge
      edges_since_release++;
      if (apb_if.psel === 1'b1) reset_cov.sample(1);
      if (fa_if.tvalid === 1'b1 || fb_if.tvalid === 1'b1 || rr_if.tvalid === 1'b1 || ord_if.tvalid === 1'b1 ||
          exe_if.tvalid === 1'b1)
        reset_cov.sample(2);
    end
    rst_n_last = ctl.rst_n;
    traffic_last = traffic;

    if (ctl.rst_n === 1'b1) begin
      // back-pressure on the outputs
      if (me_if.tvalid === 1'b1 && me_if.tready === 1'b0) stall_cov.sample(0);
      if (ses_if.tvalid === 1'b1 && ses_if.tready === 1'b0) stall_cov.sample(1);
      if (rtx_if.tvalid === 1'b1 && rtx_if.tready === 1'b0) stall_cov.sample(2);

      // APB accesses
      if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1 && apb_if.pslverr !== 1'b1) begin
        if (apb_if.pwrite === 1'b1) apb_write(apb_if.paddr, apb_if.pwdata);
        else apb_read(apb_if.paddr, apb_if.prdata);
      end

      // commit records
      if (cm_if.valid === 1'b1) commit_record(cycle);
      while (quote_cycles.size() != 0 && quote_cycles[0] + HISTORY < cycle) begin
        quote_inst.delete(quote_cycles[0]);
        quote_cycles.pop_front();
      end
      while (same_cycle_keys.size() != 0 && same_cycle_keys[0] + HISTORY < cycle) begin
        same_cycle_client.delete(same_cycle_keys[0]);
        same_cycle_keys.pop_front();
      end

      // feed lines
      if (fa_if.tvalid === 1'b1 && fa_if.tready === 1'b1) begin
        capture(line_bytes[0], line_beats[0], fa_if.tdata);
        line_error[0] = (line_beats[0] == 0 ? 1'b0 : line_error[0]) | fa_if.tuser[0];
        line_beats[0]++;
        if (fa_if.tlast) begin
          if (!line_error[0]) feed_frame(0, line_bytes[0], line_beats[0], cycle);
          line_beats[0] = 0;
        end
      end
      if (fb_if.tvalid === 1'b1 && fb_if.tready === 1'b1) begin
        capture(line_bytes[1], line_beats[1], fb_if.tdata);
        line_error[1] = (line_beats[1] == 0 ? 1'b0 : line_error[1]) | fb_if.tuser[0];
        line_beats[1]++;
        if (fb_if.tlast) begin
          if (!line_error[1]) feed_frame(1, line_bytes[1], line_beats[1], cycle);
          line_beats[1] = 0;
        end
      end
      if (rr_if.tvalid === 1'b1 && rr_if.tready === 1'b1) begin
        capture(line_bytes[2], line_beats[2], rr_if.tdata);
        line_error[2] = (line_beats[2] == 0 ? 1'b0 : line_error[2]) | rr_if.tuser[0];
        line_beats[2]++;
        if (rr_if.tlast) begin
          if (!line_error[2]) feed_frame(2, line_bytes[2], line_beats[2], cycle);
          line_beats[2] = 0;
        end
      end

      // forged candidates that no other line confirmed
      while (forged_deadline.size() != 0 && forged_deadline[0] <= cycle) begin
        corner_cov.sample(6);
        forged_chan.pop_front();
        forged_line.pop_front();
        forged_seq.pop_front();
        forged_deadline.pop_front();
      end

      // execution reports
      if (exe_if.tvalid === 1'b1 && exe_if.tready === 1'b1) begin
        capture(exe_bytes, exe_beats, exe_if.tdata);
        exe_keep_bad = (exe_beats == 0 ? 1'b0 : exe_keep_bad) | (exe_if.tkeep != 8'hFF);
        exe_beats++;
        if (exe_if.tlast) begin
          exe_report(exe_bytes, exe_beats, exe_keep_bad, cycle);
          exe_beats = 0;
        end
      end

      // outputs
      if (me_if.tvalid === 1'b1 && me_if.tready === 1'b1) begin
        capture(me_bytes, me_beats, me_if.tdata);
        me_beats++;
        if (me_if.tlast) begin
          me_message(me_bytes, me_beats);
          me_beats = 0;
        end
      end
      if (ses_if.tvalid === 1'b1 && ses_if.tready === 1'b1) begin
        capture(ses_bytes, ses_beats, ses_if.tdata);
        ses_beats++;
        if (ses_if.tlast) begin
          ses_message(ses_bytes, ses_beats, ses_if.tuser[5:0]);
          ses_beats = 0;
        end
      end
      if (rtx_if.tvalid === 1'b1 && rtx_if.tready === 1'b1) begin
        capture(rtx_bytes, rtx_beats, rtx_if.tdata);
        rtx_beats++;
        if (rtx_if.tlast) begin
          rtx_frame(rtx_bytes, rtx_beats);
          rtx_beats = 0;
        end
      end
    end
  end
endmodule
